# =============================================================================
# pdn_lane_block.tcl : power grid of the binning lane as a hard block
# =============================================================================

# The lane keeps its grid on M1, M2 and M5, so that M6 and M7 stay free for
# the power straps and the wiring of etn_binning above it. The M5 straps are
# the block's power pins, and the straps of etn_binning join them from M6.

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
# Standard cell grid
# -----------------------------------------------------------------------------
# Same M5 pitch and offset as the platform grid, which the RAM slots of
# syn/binning_macros.tcl follow
define_pdn_grid -name {lane} -voltage_domains {CORE} -pins {M5}
add_pdn_stripe -grid {lane} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {lane} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {lane} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_connect -grid {lane} -layers {M1 M2}
add_pdn_connect -grid {lane} -layers {M2 M5}

# -----------------------------------------------------------------------------
# Step RAMs
# -----------------------------------------------------------------------------
define_pdn_grid -name {lane_rams} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {lane_rams} -layers {M4 M5}
