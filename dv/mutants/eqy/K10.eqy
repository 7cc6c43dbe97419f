# The wider zero padding of release_counted only widens the sum, and the
# result is cut back to the same COUNT_W bits.
# Proved on the allocator at 2 groups and 16 leaves.

[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_book_alloc.v
chparam -set GROUPS 2 -set LEAF_BITS 4 adm_book_alloc
prep -top adm_book_alloc

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_book_alloc.v
chparam -set GROUPS 2 -set LEAF_BITS 4 adm_book_alloc
prep -top adm_book_alloc

[strategy sat]
use sat
depth 1
