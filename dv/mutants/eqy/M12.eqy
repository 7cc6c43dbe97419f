[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_qual.v
prep -top adm_qual

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_qual.v
prep -top adm_qual

# The mutated reset value and the valid bit that guards it stay inside one
# partition, so the proof runs from reset instead of from a free cut point
[match *]
gold-nomatch s1_valid_reg
gold-nomatch launch_pass_reg

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 4
engine abc pdr
