# =============================================================================
# constraint.sdc : Courante-HBMC clocks, port delays and exceptions
# =============================================================================

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries. The same file serves the full design and the unit runs, so
# ports and clocks that a unit does not have are skipped.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 1876
set apb_period  10000

create_clock -name core_clk -period $core_period [get_ports i_clk]

set apb_clock_port [get_ports -quiet i_pclk]
if {[llength $apb_clock_port] > 0} {
  create_clock -name apb_clk -period $apb_period $apb_clock_port

  # The APB and core clocks are unrelated. Every control signal between them
  # passes a cou_sync_2ff synchronizer, and the request fields and read data
  # that travel beside it are held stable by the request/acknowledge protocol
  # until the far side has sampled them, so no path between the clocks is timed.
  set_clock_groups -asynchronous -group core_clk -group apb_clk
}

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set clock_ports [list [get_ports i_clk]]
if {[llength $apb_clock_port] > 0} {
  lappend clock_ports $apb_clock_port
}

set apb_inputs  [get_ports -quiet {i_apb_* i_prst_n}]
set apb_outputs [get_ports -quiet {o_apb_*}]

set core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "i_clk" && $name ne "i_pclk" && ![string match i_apb_* $name] && $name ne "i_prst_n"} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![string match o_apb_* [get_full_name $port]]} {
    lappend core_outputs $port
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Half the period on each side of a port: a path that leaves one unit and
# enters the next then meets the clock whenever both units meet their own
# budget. The minimum delays of zero check hold against a neighbour that
# changes its output at the clock edge.
set io_fraction 0.5

set core_io_max [expr {$core_period * $io_fraction}]
set apb_io_max  [expr {$apb_period * $io_fraction}]

if {[llength $core_inputs] > 0} {
  set_input_delay  -max $core_io_max -clock core_clk $core_inputs
  set_input_delay  -min 0            -clock core_clk $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -max $core_io_max -clock core_clk $core_outputs
  set_output_delay -min 0            -clock core_clk $core_outputs
}
if {[llength $apb_inputs] > 0} {
  set_input_delay  -max $apb_io_max  -clock apb_clk $apb_inputs
  set_input_delay  -min 0            -clock apb_clk $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max $apb_io_max  -clock apb_clk $apb_outputs
  set_output_delay -min 0            -clock apb_clk $apb_outputs
}

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_inputs $apb_inputs]
set_load 3.898 [all_outputs]
