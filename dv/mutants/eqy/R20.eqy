# The mutated prepare_order_reg lasts one cycle after reset, when the opcode and
# report bits of prepare hold their reset values too. The record, code and flags
# built then sit in an empty decide stage, whose valid and checked bits are low,
# and then in the write register, which is neither forwarded nor written without
# a touch bit. The exposure reads slot records only through the pre0 and pre1
# outputs, which are compared here.
# Proved on the slot table and the decide stage, joined as in the gate, at 2
# groups and 4 slots.
# Only ports, registers and RAM words are matched, and the names below stay
# unmatched so that the proof starts from reset.
# The records and fit bits of prepare are matched as well. They never differ,
# and as cut points they keep the decided record out of a loop.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_ram_1r1w.v gold/rtl/adm_risk_ram.v
read_verilog -sv -I gold/rtl gold/rtl/adm_risk_slots.v gold/rtl/adm_risk_check.v
read_verilog -sv -I gold/rtl risk_slots_check.v
chparam -set GROUPS 2 -set SLOTS 4 adm_risk_slots_check
prep -flatten -top adm_risk_slots_check
memory_map

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_ram_1r1w.v gate/rtl/adm_risk_ram.v
read_verilog -sv -I gate/rtl gate/rtl/adm_risk_slots.v gate/rtl/adm_risk_check.v
read_verilog -sv -I gate/rtl risk_slots_check.v
chparam -set GROUPS 2 -set SLOTS 4 adm_risk_slots_check
prep -flatten -top adm_risk_slots_check
memory_map

[match *]
nodefault
gold-nomatch u_slots.prepare_order_reg
gold-nomatch u_slots.prepare_op_reg
gold-nomatch u_slots.prepare_report_reg
gold-nomatch u_slots.decide_after0_reg
gold-nomatch u_slots.decide_after1_reg
gold-nomatch u_slots.decide_code0_reg
gold-nomatch u_slots.decide_code1_reg
gold-nomatch u_slots.write_record_reg
gold-nomatch u_slots.fetch_old_record_reg
gold-nomatch u_slots.prepare_touch_reg
gold-nomatch u_slots.decide_touch_reg
gold-nomatch u_slots.write_en_reg
gold-nomatch u_slots.fetch_old_hit_reg
gold-nomatch u_slots.prepare_forward0_reg
gold-nomatch u_slots.prepare_forward1_reg
gold-nomatch u_slots.fetch_valid_reg
gold-nomatch u_check.prepare_checked_reg
gold-nomatch u_check.decide_checked_reg
gold-nomatch u_check.prepare_valid_reg
gold-nomatch u_check.decide_valid_reg
gold-match u_slots.record0
gold-match u_slots.record1
gold-match u_slots.fits0
gold-match u_slots.fits1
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
