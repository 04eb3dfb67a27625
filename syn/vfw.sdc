# ============================================================================
# vfw.sdc : clock and port constraints, ASAP7 units (ps)
# ============================================================================

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

set io_min 50

# ============================================================================
# Engine ports
# ============================================================================

# MAC and host interfaces register their outputs and inputs, so a third of
# the cycle is left to each side. The engine's reset is synchronized inside,
# so its input arrival has no timing relation to the clock.
proc vfw_engine_ports {io_min} {
  set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
  set_input_delay  -max 580 -clock clk $data_inputs
  set_input_delay  -min $io_min -clock clk $data_inputs
  set_output_delay -max 580 -clock clk [all_outputs]
  set_output_delay -min $io_min -clock clk [all_outputs]
  set_false_path -from [get_ports rst_n]
}

# ============================================================================
# Unit ports
# ============================================================================

# A unit laid out alone (VFW_SDC_UNIT names it) meets the registers of its
# neighbours at its ports. Each border shares one period between its two
# sides, evenly unless the unit's budget below says otherwise. The reset is
# timed like the other inputs, since a unit takes it from the engine's
# synchronizer.
#
# Port delays count from the clock pin of one of the unit's own registers,
# in the corner being timed. The port clock that the layout aligns with the
# tree has one latency for all corners, so a check against it paired a
# launch in one corner with a capture in the other. A unit without
# registers keeps the port clock.
proc vfw_unit_ports {clock_period io_min} {
  create_clock -name clk_ports -period $clock_period
  set unit_half 870
  set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

  set reference [lindex [all_registers -clock_pins] 0]
  if {$reference ne ""} {
    set port_clock [list -clock clk -reference_pin $reference]
  } else {
    set port_clock [list -clock clk_ports]
  }

  set_input_delay  -max $unit_half {*}$port_clock $data_inputs
  set_output_delay -max $unit_half {*}$port_clock [all_outputs]

  # Ports on a path that crosses units without a register take the share
  # of the period that vfw_budgets.sdc gives them (make pnr-crossings). The
  # ports that a unit between parts gets from the cut of its parts are
  # budgeted there in the same way.
  source [file join $::env(VFW_SDC_DIR) vfw_budgets.sdc]

  set unit_name $::env(VFW_SDC_UNIT)
  if {[dict exists $unit_budgets $unit_name]} {
    foreach {port direction delay} [dict get $unit_budgets $unit_name] {
      set bits [get_ports -quiet [list $port ${port}\[*\]]]
      if {[llength $bits] == 0} {
        continue
      }
      if {$direction eq "input"} {
        set_input_delay -max $delay {*}$port_clock $bits
      } else {
        set_output_delay -max $delay {*}$port_clock $bits
      }
    }
  }

  set_input_delay  -min $io_min {*}$port_clock -add_delay $data_inputs
  set_output_delay -min $io_min {*}$port_clock -add_delay [all_outputs]
}

if {[info exists ::env(VFW_SDC_UNIT)]} {
  vfw_unit_ports $clock_period $io_min
} else {
  vfw_engine_ports $io_min
}
