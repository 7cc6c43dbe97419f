// Order-book builder widths, fields, codes and internal buses
`ifndef ADM_BOOK_DEFS_VH
`define ADM_BOOK_DEFS_VH

// Arithmetic
`define BOOK_PRICE_W 32
`define BOOK_QTY_W 24
`define BOOK_LQTY_W 38
`define BOOK_QTY_MAX 24'hffffff
`define BOOK_SEQ_W 32
`define BOOK_ID_W 64

// Groups, instruments and entries (the engine's numbering)
`define BOOK_GROUP_W 4
`define BOOK_INSTRUMENTS 21
`define BOOK_ENTRIES 42
`define BOOK_INSTR_W 5
`define BOOK_ENTRY_W 6
`define BOOK_SIDE_BID 1'b0
`define BOOK_SIDE_ASK 1'b1

// Book side index, group * 42 + entry
`define BOOK_SIDE_W 10

// Order table
`define BOOK_WAYS 4
`define BOOK_WAY_W 2
`define BOOK_STASH 16
`define BOOK_STASH_W 4
`define BOOK_EPOCH_W 6
`define BOOK_HASH_W 12
`define BOOK_ORDER_COUNT_W 15
`define BOOK_ORDER_CAPACITY 15'd16384

// Order record, as stored in a bucket way and in the stash
`define BOOK_REC_W 137
`define BOOK_REC_VALID 136
`define BOOK_REC_EPOCH 135:130
`define BOOK_REC_GROUP 129:126
`define BOOK_REC_ENTRY 125:120
`define BOOK_REC_ID 119:56
`define BOOK_REC_PRICE 55:24
`define BOOK_REC_QTY 23:0

// Level tree
`define BOOK_LEAF_LEVELS 16
`define BOOK_ROOT_LEAVES 16
`define BOOK_LEVEL_W 70
`define BOOK_LEVEL_PRICE 69:38
`define BOOK_LEVEL_QTY 37:0
`define BOOK_COUNT_W 5
`define BOOK_LEAF_ROW_W 1120
`define BOOK_ROOT_ENTRY_W 85
`define BOOK_DEPTH_W 9
`define BOOK_LEAF_COUNT_W 11
`define BOOK_LEAF_CAPACITY 11'd1024

// Root entry: leaf pointer, level count, first level. The pointer field is
// 10 bits at every size, with the unused high bits zero.
`define BOOK_ROOT_PTR 84:75
`define BOOK_ROOT_COUNT 74:70
`define BOOK_ROOT_FIRST 69:0
`define BOOK_ROOT_FIRST_PRICE 69:38
`define BOOK_ROOT_FIRST_QTY 37:0
`define BOOK_ROOT_ROW_W 1365
`define BOOK_ROOT_NLEAVES 1364:1360

// Top table entry: published price and saturated quantity
`define BOOK_TOP_W 56
`define BOOK_TOP_PRICE 31:0
`define BOOK_TOP_QTY 55:32

// Opcodes of a feed message
`define BOOK_OPC_W 3
`define BOOK_OPC_ADD 3'd0
`define BOOK_OPC_MODIFY 3'd1
`define BOOK_OPC_DELETE 3'd2
`define BOOK_OPC_EXECUTE 3'd3
`define BOOK_OPC_MARK 3'd4

// Feed head beat (TLAST low)
`define BOOK_FEED_DATA_W 128
`define BOOK_FEED_DEST_W 4
`define BOOK_HEAD_ID 63:0
`define BOOK_HEAD_PRICE 95:64
`define BOOK_HEAD_QTY 119:96
`define BOOK_HEAD_OPCODE 122:120
`define BOOK_HEAD_SNAPSHOT 123

// Feed tail beat (TLAST high)
`define BOOK_TAIL_SEQ 31:0
`define BOOK_TAIL_START 32
`define BOOK_TAIL_END 33
`define BOOK_TAIL_ERROR 34
`define BOOK_TAIL_ENTRY 40:35
`define BOOK_TAIL_INSTR 40:36
`define BOOK_TAIL_SIDE 35

// Output update, the engine's s_axis format
`define BOOK_TOB_DATA_W 64
`define BOOK_TOB_DEST_W 4
`define BOOK_TOB_PRICE 31:0
`define BOOK_TOB_QTY 55:32
`define BOOK_TOB_INSTR 60:56
`define BOOK_TOB_SIDE 61
`define BOOK_TOB_SNAPSHOT 62
`define BOOK_TOB_SEQ 31:0
`define BOOK_TOB_START 32
`define BOOK_TOB_END 33
`define BOOK_TOB_ERROR 34

// Group state, the engine's codes
`define BOOK_STATE_W 2
`define BOOK_STATE_STALE 2'd0
`define BOOK_STATE_SYNC 2'd1
`define BOOK_STATE_LIVE 2'd2

// Counted cases. Codes 0 to 9 have a counter per group, code 10 is global.
`define BOOK_CODE_W 4
`define BOOK_CODE_GAP 4'd0
`define BOOK_CODE_DUPLICATE 4'd1
`define BOOK_CODE_STALE 4'd2
`define BOOK_CODE_FRAMING 4'd3
`define BOOK_CODE_UPSTREAM 4'd4
`define BOOK_CODE_DUPLICATE_ID 4'd5
`define BOOK_CODE_UNKNOWN_ID 4'd6
`define BOOK_CODE_OVER_EXECUTE 4'd7
`define BOOK_CODE_ORDER_FULL 4'd8
`define BOOK_CODE_LEVEL_FULL 4'd9
`define BOOK_CODE_UNROUTED 4'd10
`define BOOK_GROUP_CODES 10
`define BOOK_CODES 11
`define BOOK_COUNTER_W 16

// Message bus, ingress to the order stage
`define BOOK_KIND_W 2
`define BOOK_KIND_MESSAGE 2'd0
`define BOOK_KIND_SCRUB 2'd1
`define BOOK_KIND_DEPTH 2'd2
`define BOOK_KIND_EVENT 2'd3

`define BOOK_MSG_W 189
`define BOOK_MSG_KIND 1:0
`define BOOK_MSG_OPCODE 4:2
`define BOOK_MSG_GROUP 8:5
`define BOOK_MSG_ENTRY 14:9
`define BOOK_MSG_SIDE_INDEX 24:15
`define BOOK_MSG_ID 88:25
`define BOOK_MSG_PRICE 120:89
`define BOOK_MSG_QTY 144:121
`define BOOK_MSG_HASH0 156:145
`define BOOK_MSG_HASH1 168:157
`define BOOK_MSG_EPOCH 174:169
`define BOOK_MSG_CLEAR 175
`define BOOK_MSG_EVENT 176
`define BOOK_MSG_STATE 178:177
`define BOOK_MSG_LEVEL 186:179
`define BOOK_MSG_CREDITS 188:187

// Level entry bus, order stage to the level stage
`define BOOK_OP_W 2
`define BOOK_OP_NONE 2'd0
`define BOOK_OP_ADD 2'd1
`define BOOK_OP_SUB 2'd2
`define BOOK_OP_DEPTH 2'd3

`define BOOK_LVL_W 89
`define BOOK_LVL_OP 1:0
`define BOOK_LVL_GROUP 5:2
`define BOOK_LVL_ENTRY 11:6
`define BOOK_LVL_SIDE_INDEX 21:12
`define BOOK_LVL_PRICE 53:22
`define BOOK_LVL_QTY 77:54
`define BOOK_LVL_LEVEL 61:54
`define BOOK_LVL_CLEAR 78
`define BOOK_LVL_EVENT 79
`define BOOK_LVL_STATE 81:80
`define BOOK_LVL_LAST 82
`define BOOK_LVL_EPOCH 88:83

// Level FIFO between the order and level stages
`define BOOK_LVL_FIFO_DEPTH 8
`define BOOK_CREDIT_W 4

// Publisher events from the level stage
`define BOOK_EVENT_W 2
`define BOOK_EVENT_CLEAR 2'd0
`define BOOK_EVENT_LIVE 2'd1
`define BOOK_EVENT_STALE 2'd2

// Leaf prefetch queue
`define BOOK_PREFETCH 4
`define BOOK_PREFETCH_W 3

// AXI4-Lite
`define BOOK_AXIL_ADDR_W 12
`define BOOK_AXIL_DATA_W 32

`endif
