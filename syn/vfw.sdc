# ============================================================================
# vfw.sdc : clock and port constraints, ASAP7 units (ps)
# ============================================================================

set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# MAC and host interfaces register their outputs and inputs, so a third of
# the cycle is left to each side.
set io_max 580
set io_min 50
set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset is synchronized inside, so its input arrival has no timing
# relation to the clock.
set_false_path -from [get_ports rst_n]
