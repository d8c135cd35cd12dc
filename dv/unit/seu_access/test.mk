TESTS += seu_access
seu_access_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/seu/seu.f dv/unit/seu_access/seu_access_tb.f
seu_access_TOP   := tb_seu_access
seu_access_SEEDS := 1 2 3
seu_access_DUT   := oq_seu
