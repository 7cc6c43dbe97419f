+incdir+rtl
rtl/adm_book_ram.v
rtl/adm_book_ingress.v
rtl/adm_book_orders.v
rtl/adm_book_levels.v
rtl/adm_book_levels_fifo.v
rtl/adm_book_levels_choose.v
rtl/adm_book_levels_compare.v
rtl/adm_book_levels_leaf.v
rtl/adm_book_levels_root.v
rtl/adm_book_alloc.v
rtl/adm_book_publish.v
rtl/adm_book_csr.v
rtl/adm_book_top.v
