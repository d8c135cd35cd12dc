# =============================================================================
# pdn_top.tcl : power grid of oq_top over the column macros
# =============================================================================

# -----------------------------------------------------------------------------
# Nets
# -----------------------------------------------------------------------------

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Standard-cell grid
# -----------------------------------------------------------------------------

define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M7}

add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54}  -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54}  -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12}  -spacing {0.072} -pitch {5.4}  -offset {0.300}
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4}  -offset {0.513}
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.000}

add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}
add_pdn_connect -grid {core} -layers {M6 M7}

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

source $::env(SCRIPTS_DIR)/util.tcl

# RAM macros have their supply pins on M4, and the columns on M6
set ram_masters    {}
set column_masters {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {[string match fakeram* $master]} {
    lappend ram_masters $master
  } else {
    lappend column_masters $master
  }
}

if {[llength $ram_masters] > 0} {
  define_pdn_grid -name {rams} -voltage_domains {CORE} -macro \
    -cells [lsort -unique $ram_masters] -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
if {[llength $column_masters] > 0} {
  define_pdn_grid -name {columns} -voltage_domains {CORE} -macro \
    -cells [lsort -unique $column_masters] -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {columns} -layers {M6 M7}
}
