# =============================================================================
# cpd.sdc : clock and port delays, picoseconds
# =============================================================================

set clk_period    3000
set in_delay_max  600
set in_delay_min  50
set out_delay_max 600
set out_delay_min 0

create_clock -name clk -period $clk_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]
