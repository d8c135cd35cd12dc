TESTS += merge
merge_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/periphery/sorter.f dv/common/upset.f dv/unit/merge/merge_tb.f
merge_TOP   := tb_merge
merge_SEEDS := 1 2 3
merge_DUT   := oq_merge

# 72 inputs, whose tree has branches of unequal size
TESTS += merge_uneven
merge_uneven_FILES := dv/unit/merge/uneven.f rtl/pkg/pkg.f rtl/common/common.f rtl/periphery/sorter.f dv/common/upset.f dv/unit/merge/merge_tb.f
merge_uneven_TOP   := tb_merge
merge_uneven_SEEDS := $(shell seq 1 40)
merge_uneven_DUT   := oq_merge
