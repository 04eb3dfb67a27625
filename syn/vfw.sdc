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
# neighbours at its ports, so its port delays count from a virtual clock
# that the layout aligns with the clock tree. Each border shares one period
# between its two sides, evenly unless the unit's budget below says
# otherwise. The reset is timed like the other inputs, since a unit takes
# it from the engine's synchronizer.
proc vfw_unit_ports {clock_period io_min} {
  create_clock -name clk_ports -period $clock_period
  set unit_half 870
  set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

  set_input_delay  -max $unit_half -clock clk_ports $data_inputs
  set_input_delay  -min $io_min    -clock clk_ports $data_inputs
  set_output_delay -max $unit_half -clock clk_ports [all_outputs]
  set_output_delay -min $io_min    -clock clk_ports [all_outputs]

  # Ports on a path through a unit without a register take a third of the
  # period (vfw_budgets.sdc, from make pnr-crossings). A unit that holds the
  # logic between parts takes a third at every port that faces a part,
  # because its paths from one part to the next cross it.
  source [file join $::env(VFW_SDC_DIR) vfw_budgets.sdc]

  set unit_name $::env(VFW_SDC_UNIT)
  if {[dict exists $unit_budgets $unit_name]} {
    foreach {port direction delay} [dict get $unit_budgets $unit_name] {
      set bits [get_ports -quiet [list $port ${port}\[*\]]]
      if {[llength $bits] == 0} {
        continue
      }
      if {$direction eq "input"} {
        set_input_delay -max $delay -clock clk_ports $bits
      } else {
        set_output_delay -max $delay -clock clk_ports $bits
      }
    }
  }

  set part_inputs  [get_ports -quiet part_*_in\[*\]]
  set part_outputs [get_ports -quiet part_*_out\[*\]]
  if {[llength $part_inputs] > 0} {
    set_input_delay -max 580 -clock clk_ports $part_inputs
  }
  if {[llength $part_outputs] > 0} {
    set_output_delay -max 580 -clock clk_ports $part_outputs
  }
}

if {[info exists ::env(VFW_SDC_UNIT)]} {
  vfw_unit_ports $clock_period $io_min
} else {
  vfw_engine_ports $io_min
}
