# At the unit bench's size of 4 groups. The RAMs are identical on both sides
# and are read as black boxes.
[gold]
read_verilog -sv -I gold/rtl -lib gold/rtl/adm_ram_1r1w.v
read_verilog -sv -I gold/rtl gold/rtl/adm_conflate.v
chparam -set GROUPS 4 adm_conflate
prep -top adm_conflate

[gate]
read_verilog -sv -I gate/rtl -lib gate/rtl/adm_ram_1r1w.v
read_verilog -sv -I gate/rtl gate/rtl/adm_conflate.v
chparam -set GROUPS 4 adm_conflate
prep -top adm_conflate

[strategy sat]
use sat
depth 1
