# Power grid of lrs_switch

# supply pins
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VDD} -inst_pattern {.*u_sram} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*u_sram} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*u_sram} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cells
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {core} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {core} -layer {Metal1} -width {0.44} -followpins -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal1} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {TopMetal2} -width {2.2} -pitch {75.6} -offset {13.6} \
  -extend_to_core_ring
add_pdn_connect -grid {core} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {core} -layers {TopMetal1 TopMetal2}

# SRAM macros
# The macros bring VDD!, VDDARRAY! and VSS! up as Metal4 columns. VDD! reaches the whole
# height in four columns only, and the rest of it fills a band of 30 um to 39 um along the
# pin edge, so the Metal5 pitch stays under that band to put a VDD stripe across it in
# either orientation.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -halo {2.0} \
  -cells {RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist
    RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_8192x32_c4}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {1.6} -spacing {2.0} -pitch {24.0} \
  -offset {4.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
