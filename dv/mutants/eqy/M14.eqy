[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_qual.v
prep -top adm_qual

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_qual.v
prep -top adm_qual

[strategy sat]
use sat
depth 1
