# The lanes sit behind the row select held to the image rows, which
# row_range.sby proves for the launch row counter, and the mutated default
# serves only rows 6 and 7. Only registers and ports are matched, so each
# partition is one register stage with the select in front of it, and the
# tree's register arrays are matched by element. The fine optimization turns
# the entry index products into constant slices, which the quick SAT step
# then closes.
# Relies on row_range.sby

[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_net_spread_lane.v gold/rtl/adm_net_tree.v lanes_in_range.v
prep -flatten -top adm_lanes_in_range
opt_expr -fine
wreduce
peepopt
opt -full

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_net_spread_lane.v gate/rtl/adm_net_tree.v lanes_in_range.v
prep -flatten -top adm_lanes_in_range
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
