[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_ingress.v
prep -top adm_ingress
memory_map

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_ingress.v
prep -top adm_ingress
memory_map

# The flag is read only through the sequence compare of a tail, and a tail
# needs tail_expected_reg, which only a head sets. The flag, that register
# and everything between them and the outcome registers stay unmatched, so
# the proof runs from reset instead of from a free tail or compare result.
[match *]
gold-nomatch head_forward_commit_reg
gold-nomatch tail_expected_reg
gold-nomatch tail_beat
gold-nomatch group_expected
gold-nomatch in_sequence
gold-nomatch tail_commit
gold-nomatch tail_clear
gold-nomatch tail_gap
gold-nomatch tail_drop
gold-nomatch tail_cause
gold-nomatch tail_state

[strategy sat]
use sat
depth 2
timeout 10

[strategy pdr]
use sby
depth 4
engine abc pdr
