# rd_leg0_buy_reg keeps its reset value only until the first transaction is
# taken, and the exposure and decide stages are empty until then, so no
# compare or leg write uses the direction.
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
gold-nomatch u_intake.rd_leg0_buy_reg
gold-nomatch u_intake.rd_valid_reg
gold-nomatch u_exposure.fetch_leg0_buy_reg
gold-nomatch u_exposure.prepare_leg0_buy_reg
gold-nomatch u_exposure.decide_leg0_buy_reg
gold-nomatch u_exposure.prepare_offset0_reg
gold-nomatch u_exposure.prepare_offset1_reg
gold-nomatch u_exposure.fetch_legs_reg
gold-nomatch u_exposure.fetch_order_reg
gold-nomatch u_exposure.fetch_report_reg
gold-nomatch u_exposure.fetch_adjust_reg
gold-nomatch u_exposure.fetch_two_reg
gold-nomatch u_exposure.prepare_legs_reg
gold-nomatch u_exposure.prepare_order_reg
gold-nomatch u_exposure.prepare_report_reg
gold-nomatch u_exposure.prepare_adjust_reg
gold-nomatch u_exposure.prepare_two_reg
gold-nomatch u_exposure.decide_legs_reg
gold-nomatch u_exposure.decide_two_reg
gold-nomatch u_exposure.decide_order_reg
gold-nomatch u_exposure.decide_report_reg
gold-nomatch u_exposure.decide_adjust_reg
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
