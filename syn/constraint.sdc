# =============================================================================
# constraint.sdc : Courante-HBMC clocks, port delays and exceptions
# =============================================================================

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries. The same file serves the full design and the unit runs, so
# ports and clocks that a unit does not have are skipped.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The APB clock is timed at the highest i_pclk frequency of the interface
# specification, 533 MHz, which is also the core clock.
set core_period 1876
set apb_period  1876

# cou_addr_map has no clock of its own. It is timed against a virtual core
# clock, so that its ports can carry the delays of the registers around it.
set core_clock_port [get_ports -quiet i_clk]
if {[llength $core_clock_port] > 0} {
  create_clock -name core_clk -period $core_period $core_clock_port
} else {
  create_clock -name core_clk -period $core_period
}

set apb_clock_port [get_ports -quiet i_pclk]
if {[llength $apb_clock_port] > 0} {
  create_clock -name apb_clk -period $apb_period $apb_clock_port

  # The APB and core clocks are unrelated. Every control signal between them
  # passes a cou_sync_2ff synchronizer. The request fields and the response
  # travel beside it and are sampled two periods of the receiving clock
  # after the synchronizer first sees the handshake change, so every path
  # between the clocks is limited to one receiving period, without clock
  # latency, and hold is not checked. OpenSTA has no -datapath_only, and
  # -ignore_clock_latency gives the same check.
  set_max_delay -ignore_clock_latency -from [get_clocks apb_clk] -to [get_clocks core_clk] \
    $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks apb_clk] \
    $apb_period
  set_false_path -hold -from [get_clocks apb_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks apb_clk]
}

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set clock_ports [list $core_clock_port]
if {[llength $apb_clock_port] > 0} {
  lappend clock_ports $apb_clock_port
}

# APB ports as named on the block and on cou_apb_cdc
set apb_input_names  {i_apb_* i_prst_n i_psel i_penable i_pwrite i_paddr* i_pwdata*}
set apb_output_names {o_apb_* o_prdata* o_pready o_pslverr}

proc matches_any {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set apb_inputs  [get_ports -quiet $apb_input_names]
set apb_outputs [get_ports -quiet $apb_output_names]

set core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "i_clk" && $name ne "i_pclk" && ![matches_any $name $apb_input_names]} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![matches_any [get_full_name $port] $apb_output_names]} {
    lappend core_outputs $port
  }
}

# -----------------------------------------------------------------------------
# Maximum port delays
# -----------------------------------------------------------------------------
# Half the period on each side of a port: a path that leaves one unit and
# enters the next then meets the clock whenever both units meet their own
# budget.
set io_fraction 0.5

set core_io_max [expr {$core_period * $io_fraction}]
set apb_io_max  [expr {$apb_period * $io_fraction}]

if {[llength $core_inputs] > 0} {
  set_input_delay  -max $core_io_max -clock core_clk $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -max $core_io_max -clock core_clk $core_outputs
}
if {[llength $apb_inputs] > 0} {
  set_input_delay  -max $apb_io_max  -clock apb_clk $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max $apb_io_max  -clock apb_clk $apb_outputs
}

# -----------------------------------------------------------------------------
# Minimum port delays
# -----------------------------------------------------------------------------
# Every input, the resets included, leaves a register of a neighbouring unit
# whose clock comes through the same tree as the clock of this unit's own
# registers. It cannot change before that register's clock arrives plus its
# clock-to-output delay. The flow times with propagated clocks from clock
# tree synthesis on, so a minimum input delay of zero would launch the input
# at the ideal edge while the capturing register sees the whole tree.
#
# OpenSTA takes one port delay for both corners. The insertion delay is the
# earliest clock arrival of the unit's own tree at BC, so the check at WC,
# where both trees are slower, is pessimistic by their difference.
# set_clock_latency -source cannot model this, because OpenSTA adds it both
# to the launch of an input and to the capture at the register. A reference
# pin on a register clock would follow each corner, but OpenSTA keeps one
# reference pin for the minimum and maximum delays of a port, and the
# maximum delays must stay relative to the ideal edge.
#
# The clock-to-output delay is that of a DFFHQNx1 with an INVx1 on the
# output load below at BC with an ideal clock edge, 45.3 ps. A DFFHQx4, the
# flop of the cou_apb_cdc netlist, takes 46.9 ps.
set clock_to_output 45.3

# Earliest clock arrival at a register or RAM macro at BC in ps, from
# report_clock_latency on the unit's clock tree before timing repair
# (placement parasitics) or on the routed unit (the .tree report of make
# pnr), whichever is earlier. A unit that is not listed, such as
# cou_addr_map, which has no clock, takes the clock-to-output delay alone.
set tree_insertion {
  cou_apb_cdc     {core_clk 38.3 apb_clk 42.7}
  cou_cmd_arb     {core_clk 36.7}
  cou_drift       {core_clk 79.5}
  cou_maint_port  {core_clk 67.1}
  cou_phy_if      {core_clk 62.6}
  cou_qos_deficit {core_clk 83.9}
  cou_rdpath      {core_clk 135.4}
  cou_refresh     {core_clk 53.2}
  cou_regs        {core_clk 81.3}
  cou_timing      {core_clk 104.6}
  cou_train_store {core_clk 99.7}
  cou_wbuf        {core_clk 246.7}
}

set unit_name ""
foreach variable {COU_TOP DESIGN_NAME} {
  if {[info exists ::env($variable)]} {
    set unit_name $::env($variable)
    break
  }
}
set unit_trees {}
if {[dict exists $tree_insertion $unit_name]} {
  set unit_trees [dict get $tree_insertion $unit_name]
}

proc earliest_change {clock_name} {
  global unit_trees clock_to_output
  set insertion 0.0
  if {[dict exists $unit_trees $clock_name]} {
    set insertion [dict get $unit_trees $clock_name]
  }
  return [expr {$insertion + $clock_to_output}]
}

# An output must not change before the time at which the receiving unit
# takes its inputs to change. Each unit uses its own tree for both, which
# holds in the block only while the trees of neighbouring units start their
# registers no earlier than this unit's own tree.
set core_change [earliest_change core_clk]
set apb_change  [earliest_change apb_clk]

if {[llength $core_inputs] > 0} {
  set_input_delay  -min $core_change            -clock core_clk $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -min [expr {-$core_change}] -clock core_clk $core_outputs
}
if {[llength $apb_inputs] > 0} {
  set_input_delay  -min $apb_change             -clock apb_clk $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -min [expr {-$apb_change}]  -clock apb_clk $apb_outputs
}

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_inputs $apb_inputs]
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------
# Unit budgets
# -----------------------------------------------------------------------------
# Half the period on each port leaves nothing for a path that passes through
# a unit. A unit that is combinational from input to output by design takes
# the budget that its neighbours leave it in the block instead. An input
# arrives when the driving unit's register reaches the port, and an output
# must leave in time for the receiving unit's path to its register. Delays
# are those of the neighbours' unit runs of make synth (syn/synth.sh, the
# .ports report of each top), at the slow corner before placement. A port
# whose neighbour has no such figure keeps half the period.
set unit_budgets 0

proc unit_input_delay {delay ports} {
  set_input_delay -max $delay -clock core_clk [get_ports $ports]
}
proc unit_output_delay {delay ports} {
  set_output_delay -max $delay -clock core_clk [get_ports $ports]
}

if {$unit_name eq "cou_cmd_arb"} {
  set unit_budgets 1

  # Offers of cou_row_gen, straight from its offer registers
  unit_input_delay 152.4 {i_rg_act_cmd*}
  unit_input_delay 160.9 {i_rg_col_cmd*}
  unit_input_delay 108.3 {i_rg_col_first}
  unit_input_delay 110.4 {i_rg_seq_active}

  # Offers of cou_col_sched, which leave col_offer_r and row_offer_r with no
  # logic, as the offers of cou_row_gen do, so they take the latest of those.
  # The unit runs of cou_col_sched report only its worst output.
  set flop_offer 160.9
  unit_input_delay $flop_offer {i_col_cmd* i_row_cmd*}

  # The work flag is an OR of two registers of cou_col_sched, not reported
  # alone, so it takes the unit's worst register-to-output delay (reg_to_out
  # +387.7 ps in the cou_col_sched unit run)
  unit_input_delay 550.3 {i_col_work}

  # cou_refresh offer and sweep flag
  set ref_offer 406.9
  unit_input_delay $ref_offer {i_ref_cmd*}
  unit_input_delay 112.9 {i_swept}

  # The MRS offer of cou_maint is a state compare ANDed with the
  # pseudo-channel, the construct of the refresh offer, and takes its delay
  # because cou_maint has no per-port figure
  unit_input_delay $ref_offer {i_mrs_cmd*}

  # Legality table and bank state of cou_timing, straight from its
  # registers (o_legal 107.4 ps, o_bank_open 165.7 ps, o_bank_row_path
  # 169.0 ps in the cou_timing unit run)
  unit_input_delay 107.4 {i_legal*}
  unit_input_delay 165.7 {i_bank_open*}
  unit_input_delay 169.0 {i_bank_row_path*}

  # Issued commands reach cou_timing (669.8 ps), cou_refresh (179.9 ps),
  # cou_row_gen (504.9 ps) and cou_phy_if (144.8 ps). The budget keeps
  # 798.0 ps, set when cou_timing's worst input-to-register delay (in_to_reg
  # +140.0 ps, from i_timing) stood for i_issued, which covers all four.
  unit_output_delay 798.0 {o_issued* o_issued_row_path*}

  # Grants to cou_row_gen and cou_refresh, and the recovery flag
  unit_output_delay 461.9 {o_rg_act_grant}
  unit_output_delay 770.0 {o_rg_col_grant}
  unit_output_delay 325.1 {o_ref_grant}
  unit_output_delay 211.2 {o_recovered}
}

if {$unit_name eq "cou_addr_map"} {
  set unit_budgets 1

  # The AR and AW fields come straight from the block's AXI ports, which
  # keep the half-period input delay of the block.
  unit_input_delay $core_io_max {i_addr* i_len* i_size* i_burst* i_user*}

  # The partition leaves a register of cou_regs_cfg with no logic
  # (reg_to_out to o_partition, 111.1 ps, in the cou_regs_cfg unit run).
  unit_input_delay 111.1 {i_partition*}

  # Every decode output is written into an AR or AW skid-buffer entry of
  # cou_axi_port through the entry's write-enable mux (in_to_reg of i_data,
  # 85.6 ps, in the cou_axi_port_fifo unit run).
  unit_output_delay 85.6 {o_pc o_row o_error o_pieces*}
}
