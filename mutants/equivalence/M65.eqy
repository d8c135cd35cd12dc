# =============================================================================
# M65.eqy : pixel against its copy with the M65 line
# =============================================================================

# The samples and the flag they gate stay inside one partition, so the proof
# sees that a sample reset high holds off any hit until the flag is loaded

[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/pkg/oq_pkg.sv @ROOT@/rtl/common/oq_voter.sv @ROOT@/rtl/common/oq_tmr_reg.sv @ROOT@/rtl/matrix/oq_pixel.sv --top oq_pixel
prep -flatten -top oq_pixel

[gate]
read_slang -D SYNTHESIS @ROOT@/rtl/pkg/oq_pkg.sv @ROOT@/rtl/common/oq_voter.sv @ROOT@/rtl/common/oq_tmr_reg.sv @GATE@ --top oq_pixel
prep -flatten -top oq_pixel

[match *]
gold-nomatch discriminator_r
gate-nomatch discriminator_r
gold-nomatch sample_r
gate-nomatch sample_r
gold-nomatch previous_r
gate-nomatch previous_r
gold-nomatch rise
gate-nomatch rise

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
