# Order-book builder timing constraints, ASAP7 units (ps, fF)

set clock_period 1667
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold takes less uncertainty than setup. Launch and capture share one edge
# on a hold check, and the period jitter in the setup figure drops out. We
# keep 25 ps for the skew between our clock port and the registers outside
# the block, which the layout cannot see.
set_clock_uncertainty -hold 25 [get_clocks clk]

# Port budgets
#
# The builder is taken as one block between the feed handler, the engine and
# the register bus. Their registers see the clock when it reaches our clock
# port, and every delay below counts from that port, so our own clock tree
# lies inside the block's share of each path.
#
# The maximum is the budget outside the block, about a third of the period.
# It covers the outside flop's clock-to-output on an input, or its setup on
# an output, plus the wires to it.
set outside_max 550

# Fastest clock-to-output of DFFHQNx1 at the fast corner (5 ps clock slew,
# 0.72 fF), with no wire delay outside
set clock_to_q_fast 32

# Largest hold time of DFFHQNx1 to DFFHQNx3 at the fast corner, for clock
# slews up to 40 ps and data slews up to 80 ps
set hold_fast 17

set data_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay -max $outside_max -clock clk $data_inputs
set_input_delay -min $clock_to_q_fast -clock clk $data_inputs
set_output_delay -max $outside_max -clock clk [all_outputs]
set_output_delay -min [expr {-$hold_fast}] -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset before placement
#
# Until placement the reset is one net with no buffers and a load on nearly
# every register, and its delay says nothing about the finished block. While
# the registers have no library cells yet, as in synthesis, we leave the
# paths from rst into registers untimed. Its paths to the outputs stay timed.
set library_registers [get_cells -quiet -hierarchical -filter {ref_name =~ DFF*}]
if {[llength $library_registers] == 0} {
  set_false_path -from [get_ports rst] -to [all_registers -data_pins]
}
