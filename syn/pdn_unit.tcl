source $::env(SCRIPTS_DIR)/util.tcl

# The grid of a unit. The platform's default grid ends on M6 under the unit's own wiring on
# M7, where the top level cannot reach it, so M7 carries straps as the power pins that the
# top level connects to from M8.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELLS
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.3}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
  -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {2.7}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# MACROS
# The RAM macros have their power pins on M4. A sub-unit placed as a block has the
# platform's block grid, with its pins on M5 under the unit's M6 straps.
set blocks {}
set memories {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {[string match fake* $master]} {
    dict set memories $master 1
  } else {
    dict set blocks $master 1
  }
}

if {[dict size $blocks] > 0} {
  set halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
  define_pdn_grid -macro -cells [dict keys $blocks] -halo "$halo $halo" \
    -voltage_domains {CORE} -name {blocks}
  add_pdn_connect -grid {blocks} -layers {M5 M6}
}

if {[dict size $memories] > 0} {
  define_pdn_grid -macro -cells [dict keys $memories] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name {memories}
  add_pdn_connect -grid {memories} -layers {M4 M5}
}
