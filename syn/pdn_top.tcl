source $::env(SCRIPTS_DIR)/util.tcl

# The grid of the top level. M8 straps run across the whole die, over the units, and meet the
# M7 power pins of every unit. In the channels between units the straps come down to the
# rails of the top level's own cells.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# CHANNELS AND STRAPS
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M8}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.3}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
  -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {2.7}
add_pdn_stripe -grid {top} -layer {M8} -width {0.32} -spacing {0.16} -pitch {10.8} \
  -offset {2.7}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}
add_pdn_connect -grid {top} -layers {M7 M8}

# UNITS
set units {}
foreach macro [find_macros] {
  dict set units [[$macro getMaster] getName] 1
}
if {[dict size $units] > 0} {
  define_pdn_grid -macro -cells [dict keys $units] -halo {0.5 0.5 0.5 0.5} \
    -voltage_domains {CORE} -name {units}
  add_pdn_connect -grid {units} -layers {M7 M8}
}
