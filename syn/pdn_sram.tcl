# Power grid with SRAM macros

# Tie the macro supplies to the core nets
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground

# Build the platform grid
source $::env(PLATFORM_DIR)/pdn.tcl

# Strap the macro pins on Metal4 up to the core grid on TopMetal1. The 10 um
# pitch puts at least one stripe of each net across the 21 um tall
# VDDARRAY! pins of the two-port macro.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -default \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_stripe -grid {sram} -layer {Metal5} -width {1.6} -spacing {1.6} \
  -pitch {10.0} -offset {4.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
