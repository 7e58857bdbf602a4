# =============================================================================
# pnr_check.tcl : routed layout checks at both corners
# =============================================================================

# Run by pnr.sh through the flow's run target, which exports the platform
# and design variables. Writes one line of KEY=VALUE pairs to COU_REPORT
# and the timing detail beside it. A missing result or an empty path list
# is written as such and judged a failure by pnr.sh.

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set out     [open $::env(COU_REPORT) w]

read_db $results/6_final.odb
read_sdc $::env(COU_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set drc_file $reports/5_route_drc.rpt
if {[file exists $drc_file]} {
  set text [read [open $drc_file]]
  set drc [regexp -all -line {^\s*violation type:} $text]
} else {
  set drc missing
}

# -----------------------------------------------------------------------------
# Area
# -----------------------------------------------------------------------------
set dbu      [[ord::get_db_tech] getDbUnitsPerMicron]
set core     [$block getCoreArea]
set core_um2 [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_um2 0.0
set cells    0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set cell_um2 [expr {$cell_um2 + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
# The worst path over all paths decides the verdict. The worst path of each
# class (as in report_timing.tcl) is written beside it for the report.
set macro_clocks [get_pins -quiet -hierarchical {*/rclk */wclk}]
set macro_inputs [get_pins -quiet -hierarchical {*/wen_in */waddr_in* */wdata_in* */wmask_in* */ren_in */raddr_in*}]
set reg_starts   [concat [all_registers -clock_pins] $macro_clocks]
set reg_ends     [concat [all_registers -data_pins] $macro_inputs]
set data_inputs  {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {i_clk i_pclk}} {
    lappend data_inputs $port
  }
}
set classes [list \
  all        {} \
  reg_to_reg [list -from $reg_starts -to $reg_ends] \
  in_to_reg  [list -from $data_inputs -to $reg_ends] \
  reg_to_out [list -from $reg_starts -to [all_outputs]] \
  in_to_out  [list -from $data_inputs -to [all_outputs]]]

set detail [open $::env(COU_REPORT).paths w]
set timing {}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach {class filter} $classes {
      # A unit without registers (cou_addr_map) has no register classes
      set empty 0
      foreach {option objects} $filter {
        if {[llength $objects] == 0} {
          set empty 1
        }
      }
      if {$empty} {
        set ends {}
      } else {
        set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack {*}$filter]
      }
      if {[llength $ends] == 0} {
        set slack none
      } else {
        set worst [lindex $ends 0]
        set slack [format "%.1f" [get_property $worst slack]]
        puts $detail [format "%-3s %-5s %-10s %8s %s -> %s" $corner $check $class $slack \
          [get_full_name [get_property $worst startpoint]] \
          [get_full_name [get_property $worst endpoint]]]
      }
      if {$class eq "all"} {
        lappend timing "${check}_$corner=$slack"
      }
    }
  }
}
close $detail

# Clock tree latency per corner, beside the tree figures of the minimum
# port delays in constraint.sdc
set tree [open $::env(COU_REPORT).tree w]
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner
  puts $tree "corner $corner\n[sta::redirect_string_end]"
}
close $tree

puts $out [format "cells=%d cell_um2=%.1f core_um2=%.1f util=%.1f signal_nets=%d unrouted=%d drc=%s %s" \
  $cells $cell_um2 $core_um2 [expr {100.0 * $cell_um2 / $core_um2}] $signal_nets $unrouted $drc [join $timing " "]]
close $out
