# rd_slot_reg keeps its reset value only until the first transaction is taken,
# and every stage behind the intake is empty until then. The slot number goes
# to the slot RAM, the in-use flops and the forwarding compares, which all wait
# for a valid or touch bit.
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
gold-nomatch u_intake.rd_slot_reg
gold-nomatch u_intake.rd_valid_reg
gold-nomatch u_slots.fetch_slot_reg
gold-nomatch u_slots.prepare_slot_reg
gold-nomatch u_slots.decide_slot_reg
gold-nomatch u_slots.write_slot_reg
gold-nomatch u_slots.fetch_in_use_reg
gold-nomatch u_slots.slot_in_use_reg
gold-nomatch u_slots.fetch_old_hit_reg
gold-nomatch u_slots.fetch_valid_reg
gold-nomatch u_slots.fetch_touch_reg
gold-nomatch u_slots.fetch_order_reg
gold-nomatch u_slots.fetch_report_reg
gold-nomatch u_slots.prepare_valid_reg
gold-nomatch u_slots.prepare_touch_reg
gold-nomatch u_slots.prepare_order_reg
gold-nomatch u_slots.prepare_report_reg
gold-nomatch u_slots.prepare_forward0_reg
gold-nomatch u_slots.prepare_forward1_reg
gold-nomatch u_slots.decide_valid_reg
gold-nomatch u_slots.decide_touch_reg
gold-nomatch u_slots.decide_report_reg
gold-nomatch u_slots.write_en_reg
gold-nomatch u_check.fetch_valid_reg
gold-nomatch u_check.prepare_valid_reg
gold-nomatch u_check.decide_valid_reg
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
