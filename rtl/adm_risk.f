+incdir+rtl
rtl/adm_ram_1r1w.v
rtl/adm_risk_ram.v
rtl/adm_risk_sync.v
rtl/adm_risk_fifo.v
rtl/adm_risk_intake.v
rtl/adm_risk_ref.v
rtl/adm_risk_slots.v
rtl/adm_risk_exposure.v
rtl/adm_risk_check.v
rtl/adm_risk_egress.v
rtl/adm_risk_csr.v
rtl/adm_risk_top.v
