rtl/checkers/adm_book_ingress_checker.sv
rtl/checkers/adm_book_orders_checker.sv
rtl/checkers/adm_book_levels_checker.sv
rtl/checkers/adm_book_alloc_checker.sv
rtl/checkers/adm_book_publish_checker.sv
rtl/checkers/adm_book_csr_checker.sv
rtl/checkers/adm_book_top_checker.sv
