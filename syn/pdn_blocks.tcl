# Power grid of a block that holds laid-out blocks as macros
#
# The macro blocks bring their own ring and straps on M4 and M5 and keep
# their routing below M6, so our M6 straps cross them and drop onto their M5
# pins. The fakeram macros have their supply pins on M4 and take our M5
# straps, as in the platform's grid for a plain block.

# supply nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# rails, straps and ring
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

# macros, split by the layer of their supply pins
set block_masters {}
set ram_masters {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {[lsearch -exact $::env(PNR_MACRO_BLOCKS) $master] >= 0} {
    dict set block_masters $master 1
  } else {
    dict set ram_masters $master 1
  }
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
if {[dict size $block_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $block_masters] \
    -halo "$halo_x $halo_y $halo_x $halo_y" -voltage_domains {CORE} -name {block_grid}
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}
if {[dict size $ram_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $ram_masters] \
    -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} -name {ram_grid}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
