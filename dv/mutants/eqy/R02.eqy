# The mutated reset value of prepare_kill_reg lasts one cycle. It reaches only
# decide_early_reg and decide_clean_reg of an empty decide stage, whose valid
# and checked bits are low then.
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
gold-nomatch u_check.prepare_kill_reg
gold-nomatch u_check.decide_early_reg
gold-nomatch u_check.decide_clean_reg
gold-nomatch u_check.prepare_valid_reg
gold-nomatch u_check.prepare_checked_reg
gold-nomatch u_check.decide_valid_reg
gold-nomatch u_check.decide_checked_reg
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
