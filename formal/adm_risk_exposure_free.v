// Exposure with a free position result, for proofs that hold for any limits
`include "adm_risk_defs.vh"

module adm_risk_exposure #(
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

    input wire rd_valid,
    input wire [`RISK_KIND_W-1:0] rd_kind,
    input wire [`RISK_OP_W-1:0] rd_op,
    input wire [`RISK_EXEC_W-1:0] rd_exec_type,
    input wire rd_done,
    input wire [`RISK_REASON_W-1:0] rd_format,
    input wire rd_malformed,
    input wire [$clog2(SLOTS)-1:0] rd_slot,
    input wire [`RISK_GROUP_FIELD_W-1:0] rd_group,
    input wire [`RISK_QTY_W-1:0] rd_qty,
    input wire rd_two_legs,
    input wire [`RISK_EXP_W-1:0] rd_leg0_exp,
    input wire [`RISK_EXP_W-1:0] rd_leg1_exp,
    input wire rd_leg0_buy,
    input wire [`RISK_ADJ_W-1:0] rd_adjust,

    input wire [`RISK_CFG_W-1:0] cfg_data,

    input wire [`RISK_SLOT_W-1:0] pre0_state,
    input wire pre0_pend,
    input wire [`RISK_QTY_W-1:0] pre0_leaves,
    input wire [`RISK_QTY_W-1:0] pre0_pending_qty,
    input wire pre0_fits,
    input wire [`RISK_SLOT_W-1:0] pre1_state,
    input wire pre1_pend,
    input wire [`RISK_QTY_W-1:0] pre1_leaves,
    input wire [`RISK_QTY_W-1:0] pre1_pending_qty,
    input wire pre1_fits,

    input wire decide_pass,

    input wire [`RISK_GROUP_FIELD_W-1:0] pos_rd_group,
    input wire [`RISK_EXP_W-1:0] pos_rd_exp,

    output wire position_ok,
    output wire saturated,

    output wire [ `RISK_POS_W-1:0] pos_rd_position,
    output wire [`RISK_OPEN_W-1:0] pos_rd_buy,
    output wire [`RISK_OPEN_W-1:0] pos_rd_sell
);

  // Outputs are left undriven, and the proof script makes each of them free
  // in every cycle.

endmodule
