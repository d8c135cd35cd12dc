TESTS += fastcmd
fastcmd_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/control/control.f dv/unit/fastcmd/fastcmd_tb.f
fastcmd_TOP   := tb_fastcmd
fastcmd_SEEDS := 1 2 3
fastcmd_DUT   := oq_fastcmd

# Commands in the first crossings after a bx reset alone, and after both
# resets with ready held low for the time the crossing FIFO takes to open
TESTS += fastcmd_reset_commands
fastcmd_reset_commands_FILES := $(fastcmd_FILES)
fastcmd_reset_commands_TOP   := tb_fastcmd
fastcmd_reset_commands_SEEDS := 1
fastcmd_reset_commands_DUT   := oq_fastcmd
fastcmd_reset_commands_ARGS  := +reset_commands

# TRIGGER, BCR and ECR in the last two crossings before bx resets of one,
# two, three and seven cycles
TESTS += fastcmd_tail_commands
fastcmd_tail_commands_FILES := $(fastcmd_FILES)
fastcmd_tail_commands_TOP   := tb_fastcmd
fastcmd_tail_commands_SEEDS := 1 2 3
fastcmd_tail_commands_DUT   := oq_fastcmd
fastcmd_tail_commands_ARGS  := +tail_commands
