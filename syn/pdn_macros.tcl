# Power grid for units with SRAM macros: the kit's standard cell grid, and
# Metal5 stripes over each macro that join its Metal4 supply pins

source $::env(PLATFORM_DIR)/pdn.tcl

# Macro supplies
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Macro grid
define_pdn_grid -macro -cells {RM_IHPSG13_.*} -name sram_grid -voltage_domains {CORE} \
  -grid_over_boundary
add_pdn_stripe -grid sram_grid -layer Metal5 -width 2.81 -pitch 20.0 -offset 5.0 -starts_with POWER
add_pdn_connect -grid sram_grid -layers {Metal4 Metal5}
add_pdn_connect -grid sram_grid -layers {Metal5 TopMetal1}
