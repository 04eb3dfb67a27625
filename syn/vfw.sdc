# ============================================================================
# vfw.sdc : clock and port constraints, ASAP7 units (ps)
# ============================================================================

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# A unit laid out alone (VFW_SDC_UNIT set) meets the registers of its
# neighbours at its ports, so its port delays count from a virtual clock
# that the layout aligns with the clock tree. The engine's own ports meet
# the MACs and count from the clock input.
if {[info exists ::env(VFW_SDC_UNIT)]} {
  create_clock -name clk_ports -period $clock_period
  set port_clock clk_ports
} else {
  set port_clock clk
}

# MAC and host interfaces register their outputs and inputs, so a third of
# the cycle is left to each side.
set io_max 580
set io_min 50
set data_inputs  [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $io_max -clock $port_clock $data_inputs
set_input_delay  -min $io_min -clock $port_clock $data_inputs
set_output_delay -max $io_max -clock $port_clock [all_outputs]
set_output_delay -min $io_min -clock $port_clock [all_outputs]

# The engine's reset is synchronized inside, so its input arrival has no
# timing relation to the clock. A unit takes its reset from that
# synchronizer, so there it is timed like the other inputs.
if {![info exists ::env(VFW_SDC_UNIT)]} {
  set_false_path -from [get_ports rst_n]
}
