# The mutated prepare_leg1_reg lasts one cycle after reset, when prepare holds
# no order and no second leg, so the compare ignores it and the leg is neither
# written nor forwarded.
# Proved on the exposure alone at 2 groups.
# Only ports and registers are matched, and the names below stay
# unmatched so that the proof starts from reset.
# The forwarded legs of fetch are matched as well. They never differ, and as
# cut points they keep the second leg out of a loop.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_risk_exposure.v
chparam -set GROUPS 2 -set SLOTS 4 adm_risk_exposure
prep -top adm_risk_exposure

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_risk_exposure.v
chparam -set GROUPS 2 -set SLOTS 4 adm_risk_exposure
prep -top adm_risk_exposure

[match *]
nodefault
gold-nomatch prepare_leg1_reg
gold-nomatch decide_leg1_with_reg
gold-nomatch decide_leg1_without_reg
gold-nomatch prepare_order_reg
gold-nomatch prepare_two_reg
gold-nomatch decide_two_reg
gold-match fetch_leg0
gold-match fetch_leg1
gold-match *_reg
gold-match *_reg?*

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
