# times in ps, loads in fF, as in the standard-cell libraries

create_clock -name clk -period 3125 [get_ports i_clk]

# The neighbouring units are launched and captured by the same chip clock tree as this one, so the port delays
# count from a virtual clock that arrives with the insertion delay estimated for a neighbour's registers. Counted
# from the ideal edge instead, the 50 ps minimum lies 300 ps and more ahead of the registers' clock and hold
# repair buffers every input bit.
create_clock -name clk_ports -period 3125
set_clock_latency -source 350 [get_clocks clk_ports]

# the same estimate for the unit's own clock until its tree is built, after which the tree's delays count
set_clock_latency 350 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

# port budget of the whole decoder: a fifth of the period on each side
set_input_delay -clock clk_ports -max 625 $inputs
set_input_delay -clock clk_ports -min 50 $inputs
set_output_delay -clock clk_ports -max 625 $outputs
set_output_delay -clock clk_ports -min 50 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

set_max_transition 320 [current_design]
