# =============================================================================
# hold_repair.tcl : buffer limit of the flow's timing repair
# =============================================================================

# Sourced before clock tree synthesis and global routing for the units named
# in config.mk. Many registered ports of cou_phy_if need a hold buffer
# against the minimum port delays of its own tree, more buffers than the
# resizer's default of a fifth of the instances.
rename repair_timing_helper cou_repair_timing_helper

proc repair_timing_helper {args} {
  cou_repair_timing_helper {*}$args -max_buffer_percent $::env(COU_MAX_BUFFER_PERCENT)
}
