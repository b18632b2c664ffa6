# times in ps, loads in fF, as in the standard-cell libraries

create_clock -name clk -period 3125 [get_ports i_clk]

# The neighbouring units hang on the same chip clock tree as this one, so their registers see about the delay that
# this unit's own registers see, and at the fast corner that delay is about 0.6 of the slow one's. The port delays
# therefore count from the clock at one register of this unit, which is the tree's delay at each corner once the
# tree is built and the ideal edge before. One fixed latency for both corners (350 ps on a virtual clock) left
# outputs short of hold at the fast corner and buffered inputs whose tree came late at the slow one.
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend register_clocks [get_full_name $pin]
}
set neighbour_clock [get_pins [lindex [lsort $register_clocks] 0]]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

# setup: a fifth of the period at each port, which does not add up across a boundary, so the whole-design
# synthesis and not the unit layouts times the paths between units
set_input_delay -clock clk -reference_pin $neighbour_clock -max 625 $inputs
set_output_delay -clock clk -reference_pin $neighbour_clock -max 625 $outputs

# Hold at a boundary between units: an input may change 50 ps after the clock at the earliest, and an output of
# -50 makes the driving unit hold its data that long, so both sides of the boundary check the same 50 ps.
set_input_delay -clock clk -reference_pin $neighbour_clock -min 50 $inputs
set_output_delay -clock clk -reference_pin $neighbour_clock -min -50 $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

set_max_transition 320 [current_design]
