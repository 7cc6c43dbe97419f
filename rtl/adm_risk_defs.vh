// Risk gate widths, fields, codes and register map
`ifndef ADM_RISK_DEFS_VH
`define ADM_RISK_DEFS_VH

// Order arithmetic
`define RISK_PRICE_W 32
`define RISK_QTY_W 24
`define RISK_QTY_MAX 24'hffffff
`define RISK_TAG_W 32
`define RISK_BAND_W 32
`define RISK_LIMIT_W 32
`define RISK_BOUND_W 34
`define RISK_OPEN_W 34
`define RISK_POS_W 40
`define RISK_POS_MAX 40'sh7fffffffff
`define RISK_POS_MIN 40'sh8000000000
`define RISK_ADJ_W 32
`define RISK_CMP_W 42

// Instruments, expirations and fixed field widths
`define RISK_INSTRUMENTS 21
`define RISK_INSTR_MAX 5'd20
`define RISK_INSTR_W 5
`define RISK_EXP_W 3
`define RISK_EXPIRATIONS 6
`define RISK_GROUP_FIELD_W 4
`define RISK_SLOT_FIELD_W 10
`define RISK_SIDE_BUY 1'b0
`define RISK_SIDE_SELL 1'b1

// Order opcodes
`define RISK_OP_W 3
`define RISK_OP_NEW 3'd1
`define RISK_OP_REPLACE 3'd2
`define RISK_OP_CANCEL 3'd3

// Execution report types
`define RISK_EXEC_W 2
`define RISK_EXEC_FILL 2'd0
`define RISK_EXEC_OUT 2'd1
`define RISK_EXEC_REPLACED 2'd2
`define RISK_EXEC_REJECTED 2'd3

// Transaction kinds inside the pipeline
`define RISK_KIND_W 2
`define RISK_KIND_ORDER 2'd0
`define RISK_KIND_EXEC 2'd1
`define RISK_KIND_ADJUST 2'd2

// Slot states
`define RISK_SLOT_W 2
`define RISK_SLOT_FREE 2'd0
`define RISK_SLOT_OPEN 2'd1
`define RISK_SLOT_CLOSING 2'd2

// Reject reasons, in priority order
`define RISK_REASON_W 5
`define RISK_REASONS 18
`define RISK_REASON_NONE 5'd0
`define RISK_REASON_OPCODE 5'd1
`define RISK_REASON_GROUP 5'd2
`define RISK_REASON_INSTRUMENT 5'd3
`define RISK_REASON_ZERO_QTY 5'd4
`define RISK_REASON_SLOT_RANGE 5'd5
`define RISK_REASON_SLOT_BUSY 5'd6
`define RISK_REASON_NOT_OPEN 5'd7
`define RISK_REASON_MISMATCH 5'd8
`define RISK_REASON_PENDING 5'd9
`define RISK_REASON_KILL 5'd10
`define RISK_REASON_GROUP_KILL 5'd11
`define RISK_REASON_DISABLED 5'd12
`define RISK_REASON_MAX_QTY 5'd13
`define RISK_REASON_COLLAR 5'd14
`define RISK_REASON_NO_REF 5'd15
`define RISK_REASON_POSITION 5'd16
`define RISK_REASON_THROTTLE 5'd17

// s_axis_order and m_axis_order beat
`define RISK_ORDER_DATA_W 128
`define RISK_ORDER_PRICE 31:0
`define RISK_ORDER_QTY 55:32
`define RISK_ORDER_INSTR 60:56
`define RISK_ORDER_SIDE 61
`define RISK_ORDER_OP 66:64
`define RISK_ORDER_GROUP 71:68
`define RISK_ORDER_SLOT 81:72
`define RISK_ORDER_TAG 127:96

// m_axis_reject beat
`define RISK_REJECT_DATA_W 64
`define RISK_REJECT_TAG 31:0
`define RISK_REJECT_SLOT 41:32
`define RISK_REJECT_OP 46:44
`define RISK_REJECT_GROUP 51:48
`define RISK_REJECT_REASON 60:56

// s_axis_exec and m_axis_exec beat
`define RISK_EXEC_DATA_W 64
`define RISK_EXEC_QTY 23:0
`define RISK_EXEC_DONE 24
`define RISK_EXEC_TYPE 26:25
`define RISK_EXEC_FLAGS 31:27
`define RISK_EXEC_SLOT 41:32
`define RISK_EXEC_GROUP 51:48
`define RISK_EXEC_INSTR 60:56
`define RISK_EXEC_SIDE 61

// Gate flags in the m_axis_exec beat
`define RISK_FLAG_W 5
`define RISK_FLAG_RELEASE 27
`define RISK_FLAG_UNEXPECTED 28
`define RISK_FLAG_OVERFILL 29
`define RISK_FLAG_SATURATED 30
`define RISK_FLAG_MALFORMED 31

// s_axis_ref, the engine's two-beat update
`define RISK_REF_DATA_W 64
`define RISK_REF_DEST_W 4
`define RISK_HEAD_PRICE 31:0
`define RISK_HEAD_QTY 55:32
`define RISK_HEAD_INSTR 60:56
`define RISK_HEAD_SIDE 61
`define RISK_HEAD_SNAPSHOT 62
`define RISK_TAIL_SEQ 31:0
`define RISK_TAIL_SNAP_START 32
`define RISK_TAIL_SNAP_END 33
`define RISK_TAIL_ERROR 34
`define RISK_SEQ_W 32

// Reference feed group states
`define RISK_REF_STATE_W 2
`define RISK_REF_STALE 2'd0
`define RISK_REF_SYNC 2'd1
`define RISK_REF_LIVE 2'd2

// Throttle
`define RISK_BURST_W 8
`define RISK_PERIOD_W 16

// Output FIFOs
`define RISK_FIFO_DEPTH 8

// AXI4-Lite
`define RISK_AXIL_ADDR_W 12
`define RISK_AXIL_DATA_W 32
`define RISK_RESP_OKAY 2'b00
`define RISK_RESP_SLVERR 2'b10

// Register map, global block
`define RISK_REG_ID 12'h000
`define RISK_REG_INFO 12'h004
`define RISK_REG_CONTROL 12'h008
`define RISK_REG_STATUS 12'h00c
`define RISK_REG_IRQ_ENABLE 12'h010
`define RISK_REG_CANCELS 12'h014
`define RISK_REG_REPORTS 12'h018
`define RISK_REG_OVERFILLS 12'h01c
`define RISK_REG_UNEXPECTED 12'h020
`define RISK_REG_SATURATIONS 12'h024
`define RISK_REG_POS_SELECT 12'h030
`define RISK_REG_POS_ADJUST 12'h034
`define RISK_REG_POS_LO 12'h038
`define RISK_REG_POS_HI 12'h03c
`define RISK_REG_BUY_LO 12'h040
`define RISK_REG_BUY_HI 12'h044
`define RISK_REG_SELL_LO 12'h048
`define RISK_REG_SELL_HI 12'h04c
`define RISK_REG_REASON_BASE 12'h080
`define RISK_ID_VALUE 32'h52534b31

// Register map, per-group block at GROUP_BASE + group * GROUP_STRIDE
`define RISK_REG_GROUP_BASE 12'h100
`define RISK_REG_GROUP_STRIDE 12'h040
`define RISK_REG_G_CTRL 6'h00
`define RISK_REG_G_MASK 6'h04
`define RISK_REG_G_MAX_QTY 6'h08
`define RISK_REG_G_BAND 6'h0c
`define RISK_REG_G_LONG 6'h10
`define RISK_REG_G_SHORT 6'h14
`define RISK_REG_G_THROTTLE 6'h18
`define RISK_REG_G_REF_STATE 6'h1c
`define RISK_REG_G_PASSED 6'h20
`define RISK_REG_G_REJECTED 6'h24
`define RISK_REG_G_REF_DROPS 6'h28

// CONTROL, STATUS and register fields
`define RISK_CONTROL_KILL 0
`define RISK_CONTROL_KILL_ON_ERROR 1
`define RISK_STATUS_OVERFILL 0
`define RISK_STATUS_UNEXPECTED 1
`define RISK_STATUS_SATURATED 2
`define RISK_STATUS_KILL_IN 3
`define RISK_STATUS_W 3
`define RISK_G_CTRL_KILL 0
`define RISK_G_CTRL_REF_REQUIRED 1
`define RISK_THROTTLE_BURST 7:0
`define RISK_THROTTLE_PERIOD 31:16
`define RISK_POS_SELECT_GROUP 3:0
`define RISK_POS_SELECT_EXP 10:8

// Group configuration as carried in the pipeline: ctrl, mask, max
// quantity, band, long limit, short limit
`define RISK_CFG_W (2 + 21 + 24 + 32 + 32 + 32)
`define RISK_CFG_KILL 0
`define RISK_CFG_REF_REQUIRED 1
`define RISK_CFG_MASK 22:2
`define RISK_CFG_MAX_QTY 46:23
`define RISK_CFG_BAND 78:47
`define RISK_CFG_LONG 110:79
`define RISK_CFG_SHORT 142:111

// Slot record as stored in the slot RAM (the in-use bit is a flop)
`define RISK_REC_W 60
`define RISK_REC_CLOSING 0
`define RISK_REC_PEND 1
`define RISK_REC_GROUP 5:2
`define RISK_REC_INSTR 10:6
`define RISK_REC_SIDE 11
`define RISK_REC_LEAVES 35:12
`define RISK_REC_PENDING_QTY 59:36

`endif
