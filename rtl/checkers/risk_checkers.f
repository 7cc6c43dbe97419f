rtl/checkers/adm_risk_intake_checker.sv
rtl/checkers/adm_risk_ref_checker.sv
rtl/checkers/adm_risk_slots_checker.sv
rtl/checkers/adm_risk_exposure_checker.sv
rtl/checkers/adm_risk_check_checker.sv
rtl/checkers/adm_risk_egress_checker.sv
rtl/checkers/adm_risk_csr_checker.sv
rtl/checkers/adm_risk_top_checker.sv
rtl/checkers/adm_risk_stage_checker.sv
