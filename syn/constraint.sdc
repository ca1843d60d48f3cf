# ============================================================================
# constraint.sdc
# Instance and unit timing at 450 MHz, ASAP7 units (ps)
# ============================================================================

set clk_period    2222
set in_max        [expr $clk_period * 0.30]
set in_min        [expr $clk_period * 0.05]
set out_max       [expr $clk_period * 0.30]
set out_min       [expr $clk_period * 0.05]

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

# Port reference
# The port delays are taken from the clock at one register of the design, not
# from the ideal clock. In the instance, every port of a unit meets a register
# of a neighbour on the same clock tree, so after clock tree synthesis an ideal
# reference would fail every directly registered input on hold by the whole
# insertion delay.
set reference   [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -max $in_max  -clock clk -reference_pin $reference $data_inputs
set_input_delay  -min $in_min  -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $out_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $reference [all_outputs]

# The reset tree is unbuffered before placement; its timing is checked after
# clock tree synthesis
set_input_delay  -max $in_max  -clock clk -reference_pin $reference [get_ports rst_n]
set_input_delay  -min $in_min  -clock clk -reference_pin $reference [get_ports rst_n]
