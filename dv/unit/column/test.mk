TESTS += column
column_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/matrix/matrix.f dv/unit/column/column_tb.f
column_TOP   := tb_column
column_SEEDS := 1 2 3
column_DUT   := oq_column

TESTS += column8
column8_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/matrix/matrix.f dv/unit/column/column_tb.f
column8_TOP   := tb_column8
column8_SEEDS := 1 2 3
column8_DUT   := oq_column
