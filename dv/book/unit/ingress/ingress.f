+incdir+rtl
rtl/adm_book_ingress.v
rtl/checkers/adm_book_ingress_checker.sv
dv/book/unit/ingress/adm_book_ingress_tb.sv
