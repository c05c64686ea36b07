source $::env(SCRIPTS_DIR)/util.tcl

# The platform's grid for a run with blocks, whose macro grid reaches only M5 and M6. The
# RAM macros have their power pins on M4, so they get a macro grid of their own, as in the
# platform's default grid.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELLS
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# MACROS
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
  define_pdn_grid -macro -cells [dict keys $blocks] \
    -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)" \
    -voltage_domains {CORE} -name {blocks}
  add_pdn_connect -grid {blocks} -layers {M5 M6}
}

if {[dict size $memories] > 0} {
  define_pdn_grid -macro -cells [dict keys $memories] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name {memories}
  add_pdn_connect -grid {memories} -layers {M4 M5}
}
