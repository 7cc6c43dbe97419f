// Adamite-IPE shared widths, fields and states
`ifndef ADM_DEFS_VH
`define ADM_DEFS_VH

// Quote arithmetic
`define ADM_PRICE_W 32
`define ADM_QTY_W 24
`define ADM_SUM_W 34
`define ADM_SEQ_W 32
`define ADM_PRICE_MAX 32'sh7fffffff
`define ADM_PRICE_MIN 32'sh80000000

// Instruments and entries
`define ADM_EXPIRATIONS 6
`define ADM_OUTRIGHTS 6
`define ADM_SPREADS 15
`define ADM_INSTRUMENTS 21
`define ADM_ENTRIES 42
`define ADM_INSTR_W 5
`define ADM_ENTRY_W 6
`define ADM_EXP_W 3
`define ADM_SIDE_BID 1'b0
`define ADM_SIDE_ASK 1'b1

// Physical layout: six rows of seven banks, one row per network cycle
`define ADM_ROWS 6
`define ADM_BANKS 7
`define ADM_ROW_W 3
`define ADM_BANK_W 3
`define ADM_SPREAD_LANES 5
`define ADM_OUTRIGHT_CANDS 25
`define ADM_SPREAD_CANDS 5

// Book entry as stored: quantity above price
`define ADM_BOOK_W 56

// Result of a network lane and of qual
`define ADM_GEN_W 2
`define ADM_LEGS_W 2
`define ADM_PATH_W 5

// Group state
`define ADM_STATE_W 2
`define ADM_STATE_STALE 2'd0
`define ADM_STATE_SYNC 2'd1
`define ADM_STATE_LIVE 2'd2

// Per-group configuration
`define ADM_COUNT_W 3
`define ADM_GENLIM_W 2
`define ADM_WEIGHT_W 4
`define ADM_MASK_W 21
`define ADM_COUNT_RESET 3'd6
`define ADM_GENLIM_RESET 2'd2
`define ADM_WEIGHT_RESET 4'd1
`define ADM_MASK_RESET 21'h1fffff

// Speculation identifier, cycle stamp and service time. The stamp is one
// bit wider than the service time, and that bit tells the two halves of its
// range apart for the aged bit of an arrival (adm_arrival.vh).
`define ADM_SPEC_ID_W 4
`define ADM_TIME_W 17
`define ADM_SERVICE_W 16

// Launch slot and load timing (cycles)
`define ADM_SLOT_CYCLES 6
`define ADM_LOAD_CYCLES 7

// Drop causes
`define ADM_CAUSE_W 3
`define ADM_CAUSE_DUPLICATE 3'd0
`define ADM_CAUSE_GAP 3'd1
`define ADM_CAUSE_STALE 3'd2
`define ADM_CAUSE_ERROR 3'd3
`define ADM_CAUSE_FRAMING 3'd4
`define ADM_CAUSE_UNROUTED 3'd5

// s_axis head beat (TLAST low)
`define ADM_AXIS_DATA_W 64
`define ADM_AXIS_DEST_W 4
`define ADM_HEAD_PRICE 31:0
`define ADM_HEAD_QTY 55:32
`define ADM_HEAD_INSTR 60:56
`define ADM_HEAD_SIDE 61
`define ADM_HEAD_SNAPSHOT 62

// s_axis tail beat (TLAST high)
`define ADM_TAIL_SEQ 31:0
`define ADM_TAIL_SNAP_START 32
`define ADM_TAIL_SNAP_END 33
`define ADM_TAIL_ERROR 34

// m_axis quote beat
`define ADM_QUOTE_W 128
`define ADM_QUOTE_PRICE 31:0
`define ADM_QUOTE_QTY 55:32
`define ADM_QUOTE_INSTR 60:56
`define ADM_QUOTE_SIDE 61
`define ADM_QUOTE_DELETE 62
`define ADM_QUOTE_GROUP 67:64
`define ADM_QUOTE_INSTANCE 71:68
`define ADM_QUOTE_GEN 73:72
`define ADM_QUOTE_LEGS 75:74
`define ADM_QUOTE_STAMP 127:96

// AXI4-Lite
`define ADM_AXIL_ADDR_W 12
`define ADM_AXIL_DATA_W 32
`define ADM_RESP_OKAY 2'b00
`define ADM_RESP_SLVERR 2'b10

// Register map
`define ADM_REG_ID 12'h000
`define ADM_REG_INFO 12'h004
`define ADM_REG_UNROUTED 12'h008
`define ADM_REG_GROUP_BASE 12'h100
`define ADM_REG_GROUP_STRIDE 12'h040
`define ADM_REG_CFG 6'h00
`define ADM_REG_BID_MASK 6'h04
`define ADM_REG_ASK_MASK 6'h08
`define ADM_REG_STATE 6'h0c
`define ADM_REG_EXPECTED 6'h10
`define ADM_REG_LAST 6'h14
`define ADM_REG_SLOTS 6'h18
`define ADM_REG_WORST 6'h1c
`define ADM_REG_DUPLICATES 6'h20
`define ADM_REG_GAPS 6'h24
`define ADM_REG_STALE 6'h28
`define ADM_REG_ERRORS 6'h2c
`define ADM_REG_FRAMING 6'h30
`define ADM_REG_SQUASHES 6'h34
`define ADM_ID_VALUE 32'h41444d10

// CFG register fields
`define ADM_CFG_COUNT 2:0
`define ADM_CFG_GENLIM 5:4
`define ADM_CFG_WEIGHT 11:8

`endif
