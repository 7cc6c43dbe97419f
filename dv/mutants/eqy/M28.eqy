# The loop variable side is set from the row's target before every use,
# and its value after the loop is never read. All five lanes are compared,
# and only registers and ports are matched, so each partition is one
# register stage with the operand select in front of it. The fine
# optimization turns the entry index products into constant slices, which
# the quick SAT step then closes.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_net_spread_lane.v gold/rtl/adm_net_tree.v lanes.v
prep -flatten -top adm_lanes
opt_expr -fine
wreduce
peepopt
opt -full

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_net_spread_lane.v gate/rtl/adm_net_tree.v lanes.v
prep -flatten -top adm_lanes
opt_expr -fine
wreduce
peepopt
opt -full

[match *]
nodefault
gold-match *_reg
gold-match *_reg?*

[strategy sat]
use sat
depth 1
timeout 60

[strategy pdr]
use sby
depth 2
engine abc pdr
