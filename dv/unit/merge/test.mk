TESTS += merge
merge_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/periphery/sorter.f dv/unit/merge/merge_tb.f
merge_TOP   := tb_merge
merge_SEEDS := 1 2 3
merge_DUT   := oq_merge
