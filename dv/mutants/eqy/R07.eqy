# In the first cycle after reset the decide stage is empty and each pair of
# candidates that ahead_pass_reg picks from holds equal reset values, or is
# read only with a leg, report or adjustment bit that is low then.
# Proved on the exposure alone at 2 groups.
# Only ports and registers are matched, and the names below stay
# unmatched so that the proof starts from reset.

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
gold-nomatch ahead_pass_reg
gold-nomatch decide_ok0_reg
gold-nomatch decide_ok1_reg
gold-nomatch decide_open0_reg
gold-nomatch decide_open1_reg
gold-nomatch decide_legs_reg
gold-nomatch decide_two_reg
gold-nomatch decide_report_reg
gold-nomatch decide_adjust_reg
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
