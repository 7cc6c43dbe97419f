+incdir+rtl
rtl/adm_book_ram.v
rtl/adm_book_orders.v
rtl/checkers/adm_book_orders_checker.sv
dv/book/unit/orders/adm_book_orders_tb.sv
