rtl/checkers/adm_ingress_checker.sv
rtl/checkers/adm_store_checker.sv
rtl/checkers/adm_sched_checker.sv
rtl/checkers/adm_net_checker.sv
rtl/checkers/adm_qual_checker.sv
rtl/checkers/adm_conflate_checker.sv
rtl/checkers/adm_csr_checker.sv
rtl/checkers/adm_top_checker.sv
