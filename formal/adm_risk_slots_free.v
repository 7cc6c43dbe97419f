// Slot table with free records, codes and flags, for proofs of the pipeline alone
`include "adm_risk_defs.vh"

module adm_risk_slots #(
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
    input wire [`RISK_INSTR_W-1:0] rd_instr,
    input wire rd_side,
    input wire [`RISK_QTY_W-1:0] rd_qty,

    input wire decide_pass,

    output wire [`RISK_SLOT_W-1:0] pre0_state,
    output wire pre0_pend,
    output wire [`RISK_QTY_W-1:0] pre0_leaves,
    output wire [`RISK_QTY_W-1:0] pre0_pending_qty,
    output wire pre0_fits,
    output wire [`RISK_SLOT_W-1:0] pre1_state,
    output wire pre1_pend,
    output wire [`RISK_QTY_W-1:0] pre1_leaves,
    output wire [`RISK_QTY_W-1:0] pre1_pending_qty,
    output wire pre1_fits,

    output wire [`RISK_REASON_W-1:0] slot_code,
    output wire rep_release,
    output wire rep_unexpected,
    output wire rep_overfill
);

  // Outputs are left undriven, and the proof script makes each of them free
  // in every cycle.

endmodule
