[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_net_spread_lane.v gold/rtl/adm_net_tree.v
prep -top adm_net_spread_lane

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_net_spread_lane.v gate/rtl/adm_net_tree.v
prep -top adm_net_spread_lane

# The variable's value after the loop is never used
[match *]
gold-nomatch side

# Registers close in the quick SAT step. The 42-way operand selects time
# out there and go to the word-level solver.
[strategy sat]
use sat
depth 1
timeout 10

[strategy smt]
use sby
depth 1
engine smtbmc bitwuzla
xprop off
