# Qual alone is not equivalent, because a row other than 0 could arrive
# first after reset. We prove it with the network's row timing in front,
# as qual is connected in the engine, and keep that timing unmatched.
[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_net_launch.v gold/rtl/adm_qual.v qual_in_network.v
prep -flatten -top adm_qual_in_network

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_net_launch.v gate/rtl/adm_qual.v qual_in_network.v
prep -flatten -top adm_qual_in_network

[match *]
gold-nomatch u_qual.s1_valid_reg
gold-nomatch u_qual.launch_pass_reg
gold-nomatch u_launch.*
gold-nomatch u_qual.outright_valid
gold-nomatch u_qual.outright_row
gold-nomatch u_qual.row_start
gold-nomatch row_valid
gold-nomatch row_number

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
depth 4
engine abc pdr
