# =============================================================================
# report_timing.tcl : setup timing of one synthesized netlist
# =============================================================================

# Run by synth.sh through OpenSTA with COU_TOP, COU_NETLIST, COU_LIBS,
# COU_SDC and COU_REPORT set, and COU_BLACK_BOXES for a partial top. The
# netlist carries no wires and no clock tree, so the figures are an estimate
# ahead of placement.

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
proc env_var_or_empty {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return ""
}

foreach lib $::env(COU_LIBS) {
  read_liberty $lib
}
read_verilog $::env(COU_NETLIST)
link_design $::env(COU_TOP)
read_sdc $::env(COU_SDC)

# -----------------------------------------------------------------------------
# Path classes
# -----------------------------------------------------------------------------
# Registers include the RAM macros, which are found by their clock pins. The
# synchronous resets are reported apart because before placement they fan
# out unbuffered to every flop, which no later stage leaves in place.
set macro_clocks [get_pins -quiet -hierarchical {*/rclk */wclk}]
set macro_inputs [get_pins -quiet -hierarchical {*/wen_in */waddr_in* */wdata_in* */wmask_in* */ren_in */raddr_in*}]

set reg_starts [concat [all_registers -clock_pins] $macro_clocks]
set reg_ends   [concat [all_registers -data_pins] $macro_inputs]

set reset_inputs [get_ports -quiet {i_rst_n i_prst_n}]
set data_inputs  {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ni {i_clk i_pclk i_rst_n i_prst_n}} {
    lappend data_inputs $port
  }
}

set classes [list \
  reg_to_reg [list -from $reg_starts -to $reg_ends] \
  in_to_reg  [list -from $data_inputs -to $reg_ends] \
  reg_to_out [list -from $reg_starts -to [all_outputs]] \
  in_to_out  [list -from $data_inputs -to [all_outputs]] \
  reset      [list -from $reset_inputs]]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
set summary [open $::env(COU_REPORT).summary w]
sta::redirect_file_begin $::env(COU_REPORT).paths
report_units

foreach {class filter} $classes {
  if {[llength [lindex $filter 1]] == 0} {
    puts $summary [format "%-10s %s" $class "no-such-path"]
    continue
  }
  set ends [find_timing_paths -path_delay max -sort_by_slack {*}$filter]
  if {[llength $ends] == 0} {
    puts $summary [format "%-10s %s" $class "unconstrained"]
    continue
  }
  set worst [lindex $ends 0]
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end   [get_full_name [get_property $worst endpoint]]
  set fails [llength [find_timing_paths -path_delay max -endpoint_path_count 1 \
    -group_path_count 100000 -slack_max -0.001 {*}$filter]]
  puts $summary [format "%-10s %10.1f %6d %s -> %s" $class $slack $fails $start $end]

  puts "Class $class"
  report_checks -path_delay max -sort_by_slack -fields {fanout slew cap} -digits 1 {*}$filter
}

report_tns -digits 1
report_wns -digits 1

# Every failing endpoint of the classes other than reset, worst path each
set failing [open $::env(COU_REPORT).failing w]
foreach {class filter} $classes {
  if {$class eq "reset" || [llength [lindex $filter 1]] == 0} {
    continue
  }
  foreach path_end [find_timing_paths -path_delay max -endpoint_path_count 1 \
                      -group_path_count 100000 -slack_max -0.001 -sort_by_slack {*}$filter] {
    puts $failing [format "%-10s %8.1f %s -> %s" $class [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
close $failing

# Nets the flow buffers only after placement show up here
report_check_types -max_slew -max_capacitance -violators -digits 1
sta::redirect_file_end
close $summary

# -----------------------------------------------------------------------------
# Port delays of a unit
# -----------------------------------------------------------------------------
# For each core port of a unit: the latest arrival at an output from a
# register, and the delay from an input to a register including setup. Both
# are the port budget less the slack, and set the port delays that a
# neighbouring unit is laid out with. A unit with budgets of its own in the
# constraint file has no half-period budget to subtract from, so it is left
# out.
if {$::env(COU_TOP) ne "cou_hbmc" && [info exists core_io_max] && !$unit_budgets} {
  array set port_delay {}
  foreach port [concat $data_inputs [all_outputs]] {
    set name [get_full_name $port]
    if {[string match *apb* $name] || [regexp {^[io]_p(clk|rst_n|sel|enable|write|addr|wdata|rdata|ready|slverr)\M} $name]} {
      continue
    }
    regsub {\[[0-9]+\]$} $name {} bus
    if {[get_property $port direction] eq "input"} {
      set key "in  $bus"
      set ends [find_timing_paths -path_delay max -from $port -to $reg_ends]
    } else {
      set key "out $bus"
      set ends [find_timing_paths -path_delay max -from $reg_starts -to $port]
    }
    if {![info exists port_delay($key)]} {
      set port_delay($key) none
    }
    if {[llength $ends] > 0} {
      set delay [expr {$core_io_max - [get_property [lindex $ends 0] slack]}]
      if {$port_delay($key) eq "none" || $delay > $port_delay($key)} {
        set port_delay($key) $delay
      }
    }
  }
  set ports [open $::env(COU_REPORT).ports w]
  foreach key [lsort [array names port_delay]] {
    if {$port_delay($key) eq "none"} {
      puts $ports [format "%-36s %8s" $key none]
    } else {
      puts $ports [format "%-36s %8.1f" $key $port_delay($key)]
    }
  }
  close $ports
}

# -----------------------------------------------------------------------------
# Worst endpoint per unit of the full design
# -----------------------------------------------------------------------------
# Units are told apart by the first u_ instance in the endpoint name, and
# paths from the resets are left out. The pseudo-channel back end (u_pc)
# holds only wiring, so an endpoint below it goes to the u_ instance one
# level down. Only the worst endpoint_limit endpoints of each clock are
# searched, and a unit that does not appear among them is listed as such.
if {$::env(COU_TOP) eq "cou_hbmc"} {
  set endpoint_limit 100000
  set back_end       u_pc
  set units [open $::env(COU_REPORT).units w]
  array set unit_worst {}
  foreach path_end [find_timing_paths -path_delay max -endpoint_path_count 1 \
                      -group_path_count $endpoint_limit -sort_by_slack \
                      -from [concat $reg_starts $data_inputs]] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set unit top
    foreach {match name} [regexp -all -inline {(?:^|[./])(u_[a-z0-9_]+)} $end] {
      set unit $name
      if {$name ne $back_end} {
        break
      }
    }
    if {![info exists unit_worst($unit)]} {
      set unit_worst($unit) [format "%-14s %10.1f %s -> %s" $unit \
        [get_property $path_end slack] $start $end]
    }
  }
  set expected {u_apb_cdc u_regs u_axi_port u_qos u_maint u_col_sched u_row_gen u_refresh u_timing u_cmd_arb u_wbuf u_rdpath u_phy_if}
  foreach unit [lsort -unique [concat $expected [array names unit_worst]]] {
    set module "cou_[string range $unit 2 end]"
    if {$module in [env_var_or_empty COU_BLACK_BOXES]} {
      puts $units [format "%-14s %s" $unit "black box, not timed"]
    } elseif {[info exists unit_worst($unit)]} {
      puts $units $unit_worst($unit)
    } else {
      puts $units [format "%-14s %s" $unit "not among the worst $endpoint_limit endpoints of each clock"]
    }
  }
  close $units
}
