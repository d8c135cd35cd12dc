TESTS += fastcmd
fastcmd_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/control/control.f dv/unit/fastcmd/fastcmd_tb.f
fastcmd_TOP   := tb_fastcmd
fastcmd_SEEDS := 1 2 3
fastcmd_DUT   := oq_fastcmd
