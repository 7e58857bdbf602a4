# =============================================================================
# cts_tree.tcl : clock latency of the tree before timing repair
# =============================================================================

# Run by pnr.sh through the flow's run target on the snapshot that the
# clock tree step writes before its timing repair (CTS_SNAPSHOTS), with
# placement parasitics. Writes report_clock_latency per corner to
# COU_REPORT, beside the routed figures of pnr_check.tcl.

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

read_db $::env(RESULTS_DIR)/4_1_pre_repair_hold_setup.odb
read_sdc $::env(COU_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set tree [open $::env(COU_REPORT) w]
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner
  puts $tree "corner $corner\n[sta::redirect_string_end]"
}
close $tree
