[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_net_spread_lane.v gold/rtl/adm_net_tree.v
prep -top adm_net_spread_lane

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_net_spread_lane.v gate/rtl/adm_net_tree.v
prep -top adm_net_spread_lane

# Both quantity operands of the minimum stay inside one partition, because
# the mutated default only meets a first operand of 0
[match *]
gold-nomatch second_qty_next
gold-nomatch second_qty_reg
gold-nomatch first_qty_reg

# Registers and the minimum close in the quick SAT step. The 42-way operand
# selects time out there and go to the word-level solver.
[strategy sat]
use sat
depth 2
timeout 10

[strategy smt]
use sby
depth 2
engine smtbmc bitwuzla
