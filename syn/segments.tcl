# =============================================================================
# segments.tcl : admission path segments of one unit netlist
# =============================================================================

# Run through OpenSTA with COU_TOP (cou_axi_port, cou_qos or cou_maint),
# COU_NETLIST, COU_LIBS and COU_SDC set as for report_timing.tcl. Each
# segment is its budget less the worst slack, half the period at a port and
# the whole period between registers, so a segment that ends at a register
# includes its setup time.

foreach lib $::env(COU_LIBS) {
  read_liberty $lib
}
read_verilog $::env(COU_NETLIST)
link_design $::env(COU_TOP)
read_sdc $::env(COU_SDC)

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# The slot field of req_t (bits 24 to 32 of each 58-bit request) is payload
# and never reaches the grant, so the request ports are split around it.
set req_bits 58
set slot_low 24
set slot_high 32

proc request_bits {pattern want_slot} {
  global req_bits slot_low slot_high
  set ports {}
  foreach port [concat [all_inputs] [all_outputs]] {
    if {![regexp "^${pattern}\\\[(\[0-9\]+)\\\]\$" [get_full_name $port] -> index]} {
      continue
    }
    set bit [expr {$index % $req_bits}]
    set is_slot [expr {$bit >= $slot_low && $bit <= $slot_high}]
    if {$is_slot == $want_slot} {
      lappend ports $port
    }
  }
  return $ports
}

proc data_pins {pattern} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    return {}
  }
  return [get_pins -quiet -of_objects $cells -filter "direction == input && name == D"]
}

proc segment {label budget from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts [format "%-42s %s" $label "no such pins"]
    return
  }
  set paths [find_timing_paths -path_delay max -from $from -to $to -sort_by_slack]
  if {[llength $paths] == 0} {
    puts [format "%-42s %s" $label "no path"]
    return
  }
  set worst [lindex $paths 0]
  set slack [get_property $worst slack]
  puts [format "%-42s %8.1f %8.1f  %s -> %s" $label [expr {$budget - $slack}] $slack \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
}

# -----------------------------------------------------------------------------
# Segments
# -----------------------------------------------------------------------------
set half [expr {1876.0 / 2}]
set reg_clocks [all_registers -clock_pins]
set reg_data   [all_registers -data_pins]

puts [format "%-42s %8s %8s  %s" segment delay_ps slack_ps path]
if {$::env(COU_TOP) eq "cou_axi_port"} {
  set grant [get_ports i_req_grant*]
  segment "clock to o_req, slot field"         $half $reg_clocks [request_bits o_req 1]
  segment "clock to o_req, other fields"       $half $reg_clocks [request_bits o_req 0]
  segment "clock to o_req_valid"               $half $reg_clocks [get_ports o_req_valid*]
  segment "i_req_grant to any register"        $half $grant $reg_data
  segment "i_req_grant to return-space flags"  $half $grant [concat \
    [data_pins *u_rsv.col_fits_r*] [data_pins *u_rsv.row_fits_r*] \
    [data_pins *u_rsv.park_ok_r*] [data_pins *u_rsv.rsv_ok_r*]]
  segment "i_req_grant to admission position"  $half $grant [concat \
    [data_pins *u_rsv.adm_pos_r*] [data_pins *u_rsv.row_count_r*]]
  segment "i_req_grant to admitted rows"       $half $grant [concat \
    [data_pins *u_rsv.row_pos_r*] [data_pins *u_rsv.row_id_r*] \
    [data_pins *u_rsv.row_burst_r*] [data_pins *u_rsv.row_tail_end_r*]]
  segment "i_req_grant to burst table slots"   $half $grant [data_pins *u_rd.tbl_slot_r*]
  segment "i_req_grant to read burst flags"    $half $grant [concat \
    [data_pins *u_rd.slot_set_r*] [data_pins *u_rd.adm_all_r*] [data_pins *u_rd.started_r*]]
  segment "i_req_grant to queue head"          $half $grant [data_pins *u_fifo.*head*]
  segment "i_req_grant to queue pointers"      $half $grant [concat \
    [data_pins *g_queue*u_fifo.rd_ptr_r*] [data_pins *g_queue*u_fifo.count_r*]]
  segment "i_req_grant to write grant register" $half $grant [data_pins *u_wr.grant_*]
  segment "register to register"               1876.0 $reg_clocks $reg_data
} elseif {$::env(COU_TOP) eq "cou_maint"} {
  set grant [get_ports i_req_grant*]
  segment "i_req_grant to any register"        $half $grant $reg_data
  segment "i_req_grant to training state"      $half $grant [data_pins *u_train.state_r*]
  segment "i_req_grant to maintenance ports"   $half $grant [data_pins *u_port.*]
} elseif {$::env(COU_TOP) eq "cou_qos"} {
  set grant [get_ports o_req_grant*]
  set valid [get_ports i_req_valid*]
  segment "i_req, other fields, to o_req_grant" 0.0   [request_bits i_req 0] $grant
  segment "i_req, slot field, to o_req_grant"   0.0   [request_bits i_req 1] $grant
  segment "i_req_valid to o_req_grant"          0.0   $valid $grant
  segment "i_req, other fields, to a register"  $half [request_bits i_req 0] $reg_data
  segment "i_req_valid to a register"           $half $valid $reg_data
} else {
  puts "no segments for $::env(COU_TOP)"
  exit 1
}
