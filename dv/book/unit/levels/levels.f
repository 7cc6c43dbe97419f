+incdir+rtl
rtl/adm_book_ram.v
rtl/adm_book_levels.v
rtl/adm_book_levels_fifo.v
rtl/adm_book_levels_choose.v
rtl/adm_book_levels_compare.v
rtl/adm_book_levels_leaf.v
rtl/adm_book_levels_root.v
rtl/checkers/adm_book_levels_checker.sv
dv/book/unit/levels/adm_book_levels_alloc_stub.sv
dv/book/unit/levels/adm_book_levels_tb.sv
