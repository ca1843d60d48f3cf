# ============================================================================
# constraint.sdc
# Instance timing at 450 MHz, ASAP7 units (ps)
# ============================================================================
current_design tnx_top

set clk_period    2222
set in_max        [expr $clk_period * 0.30]
set in_min        [expr $clk_period * 0.05]
set out_max       [expr $clk_period * 0.30]
set out_min       [expr $clk_period * 0.05]

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset tree is unbuffered before placement; its timing is checked after
# clock tree synthesis
set_input_delay -max $in_max -clock clk [get_ports rst_n]
set_input_delay -min $in_min -clock clk [get_ports rst_n]
