// Hash matrices of the order table, written by adm_book_hash.py. Do not edit.
// Row i of a matrix gives bit i of the bucket index: the parity of the
// order ID masked by the row. Row 0 is the lowest 64 bits of each constant.
`ifndef ADM_BOOK_HASH_VH
`define ADM_BOOK_HASH_VH

`define BOOK_HASH0_ROWS 768'h42421561cde8c898f14898ccf78c5610904b89eba96a928bf98700510f8f3136b75ae8fc7656409ef8d37329249b4051376a250bafb4803a7968d8daccf020136998836a2a93e00bf070d0f857c5c007853d4e4af80c50022c62e4cf599c8001
`define BOOK_HASH1_ROWS 768'hdc24b3716a19cc811001635969c8b5ab649b1181d599a36960489f412dc2415223dcd3b9db11b0d566c346ade084c0648da1efd61e0b403d709afbe3ff209011e45c00fc47f5700b6b316134c5fee005af908b0253faf002030b18b45aa41001

`endif
