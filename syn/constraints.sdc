current_design bl_d2d

set clk_period 2500
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# every port faces a register of the neighbouring block in the same clock
# domain. The maximum delays give each side 40% of the period (1000 ps) for
# its clock-to-q and wiring. The minimum input delay is the fastest
# clock-to-q of a launching flop (50 ps). The minimum output delay is minus
# the hold time of a capturing flop (20 ps), so an output must not change
# until 20 ps after the edge.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max 1000 $data_inputs
set_input_delay -clock i_clk -min 50 $data_inputs
set_output_delay -clock i_clk -max 1000 [all_outputs]
set_output_delay -clock i_clk -min -20 [all_outputs]
