# Risk gate timing constraints, ASAP7 units (ps, fF)

set clock_period 1667
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold takes less uncertainty than setup. Launch and capture share one edge
# on a hold check, and the period jitter in the setup figure drops out. We
# keep 25 ps for the skew between our reference flop (below) and the
# registers outside the block, which the layout cannot see.
set_clock_uncertainty -hold 25 [get_clocks clk]

# Port budgets
#
# These constraints treat the gate as one block. Its ports face the strategy
# logic, order entry, the feed and the register bus, whose registers hang on
# the chip's clock tree. The chip balances that tree to the insertion delay
# that our timing model publishes, as it would for any macro, so those
# registers see the clock when our own do, within the clock uncertainty. We
# let the clock pin of one of our flops stand for them, and every delay below
# counts from it. The insertion delay then follows the corner, and hold
# repair has none to pad the inputs against. The specification states this
# as a rule for the integrator, with the window the chip must match at each
# corner. Before the clock tree is built the clock is ideal and the pin adds
# nothing. Synthesis has no flops yet and takes the delays from the clock
# port.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [list -reference_pin $pin]
    break
  }
}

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

set_input_delay -max $outside_max -clock clk {*}$reference $data_inputs
set_input_delay -min $clock_to_q_fast -clock clk {*}$reference $data_inputs
set_output_delay -max $outside_max -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$hold_fast}] -clock clk {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset before placement
#
# Until placement the reset is one net with no buffers and a load on nearly
# every register, and its delay says nothing about the finished block. The
# layout builds a tree for it and times it like any other input. While the
# registers have no library cells yet, as in synthesis, we leave the paths
# from rst into registers untimed. Its paths to the outputs stay timed.
set library_registers [get_cells -quiet -hierarchical -filter {ref_name =~ DFF*}]
if {[llength $library_registers] == 0} {
  set_false_path -from [get_ports rst] -to [all_registers -data_pins]
}

# Asynchronous kill
#
# kill_in comes from outside the clock domain and reaches nothing but the
# first flop of its two-flop synchronizer. It has no timing relation to clk,
# and that flop may go metastable for the second one to resolve. The path is
# not timed.
set_false_path -from [get_ports kill_in]
