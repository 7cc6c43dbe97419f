# A POS_SELECT write outside the groups or expirations is refused, so the
# selected leg is always in the table and the value for a leg outside it is
# never read.
# Proved on the whole gate at 2 groups and 4 slots.
# Only ports, registers and RAM words are matched, and the names below stay
# unmatched so that the proof starts from reset.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_ram_1r1w.v gold/rtl/adm_risk_*.v
chparam -set GROUPS 2 -set SLOTS 4 adm_risk_top
prep -flatten -top adm_risk_top
memory_map

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_ram_1r1w.v gate/rtl/adm_risk_*.v
chparam -set GROUPS 2 -set SLOTS 4 adm_risk_top
prep -flatten -top adm_risk_top
memory_map

[match *]
nodefault
gold-nomatch u_csr.pos_select_group_reg
gold-nomatch u_csr.pos_select_exp_reg
gold-match *_reg
gold-match *_reg?*
gold-match *u_ram.mem?*

[strategy sat]
use sat
depth 1
timeout 60

[strategy flush]
use sat
depth 6
timeout 300

[strategy pdr]
use sby
depth 4
engine abc pdr
