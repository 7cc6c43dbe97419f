[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_csr.v
prep -top adm_csr

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_csr.v
prep -top adm_csr

# The mutated reset value, the strobe that guards it and the read data it
# selects stay inside one partition, so the proof runs from reset instead of
# from a free cut point
[match *]
gold-nomatch read_id_reg
gold-nomatch read_busy_reg
gold-nomatch read_data
gold-nomatch read_ok

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
depth 4
engine abc pdr
