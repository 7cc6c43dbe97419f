# Adamite-IPE timing constraints, ASAP7 units (ps, fF)

set clock_period 1667
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold takes less uncertainty than setup. Launch and capture share one edge,
# so the period jitter in the setup figure drops out. What is left is skew
# that the propagated clock cannot see, between the flop that stands for a
# neighbour register (below) and the real one on the top's tree. In the unit
# layouts the register clock pins of one unit spread over at most 23 ps at
# the fast corner (adm_conflate), so we take 25 ps. The slow corner spreads
# up to 35 ps, and its own hold slack must cover the other 10 ps. The hold
# margin of the layout's repair comes on top.
set_clock_uncertainty -hold 25 [get_clocks clk]

# Neighbour register
#
# Every port of a unit faces a register of another unit on the same clock
# tree, register to register through the top. We let the clock pin of one of
# our own flops stand for that register, so the port delays below count from
# the clock at a leaf of the tree and not from the clock port. The insertion
# delay then follows the corner and the unit. In the unit layouts it runs
# from 50 to 200 ps at the fast corner and from 80 to 360 ps at the slow one,
# too far apart for one fixed figure. This holds only if the top balances
# the trees of all units at their registers, with what is left over inside
# the clock uncertainty. Before the clock tree is built the clock is ideal
# and the pin adds nothing. Synthesis has no flops yet and takes the same
# delays from the clock port.
set neighbour_clock {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set neighbour_clock $pin
    break
  }
}

# The whole engine takes the same form. Its ports face the feed handler and
# the strategy logic on the chip's tree, and the chip balances that tree to
# the insertion delay that our timing model publishes, as it would for any
# macro. The registers outside our ports then see the clock within the clock
# uncertainty of our reference flop, and hold repair has no insertion delay
# to pad the inputs against. The specification states this as a rule for
# the integrator, with the window the chip must match at each corner.
set reference {}
if {$neighbour_clock ne ""} {
  set reference [list -reference_pin $neighbour_clock]
}

# Port budgets from the neighbour's clock pin
#
# The maximum is the budget outside the block, about a third of the period.
# It holds the wires through the top and the neighbour's clock-to-output on
# an input or its setup on an output. For DFFHQNx1 at the slow corner these
# are 122 ps (40 ps clock slew, 5.76 fF) and 34 ps (slews as for the hold
# time below).
set outside_max 550

# Fastest clock-to-output of DFFHQNx1 at the fast corner (5 ps clock slew,
# 0.72 fF), with no wire delay through the top
set clock_to_q_fast 32

# Largest hold time of DFFHQNx1 to DFFHQNx3 at the fast corner, for clock
# slews up to 40 ps (the layouts reach 38 ps) and data slews up to 80 ps
set hold_fast 17

set data_inputs [delete_from_list [all_inputs] $clock_port]

set_input_delay -max $outside_max -clock clk {*}$reference $data_inputs
set_input_delay -min $clock_to_q_fast -clock clk {*}$reference $data_inputs
set_output_delay -max $outside_max -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$hold_fast}] -clock clk {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
