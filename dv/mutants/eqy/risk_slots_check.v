// Slot table and decide stage of the gate, joined as in adm_risk_top
`include "adm_risk_defs.vh"

module adm_risk_slots_check #(
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

    // Transaction in the read stage
    input wire rd_valid,
    input wire [`RISK_KIND_W-1:0] rd_kind,
    input wire [`RISK_ORDER_DATA_W-1:0] rd_beat,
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

    // Configuration, kill, reference and throttle
    input wire [`RISK_CFG_W-1:0] cfg_data,
    input wire control_kill,
    input wire kill_sync,
    input wire [`RISK_PRICE_W-1:0] lk_bid_price,
    input wire [`RISK_PRICE_W-1:0] lk_ask_price,
    input wire lk_bid_valid,
    input wire lk_ask_valid,
    input wire thr_write,
    input wire [`RISK_GROUP_FIELD_W-1:0] thr_group,
    input wire [`RISK_BURST_W-1:0] thr_burst,
    input wire [`RISK_PERIOD_W-1:0] thr_period,

    // Exposure results, free here
    input wire position_ok,
    input wire saturated,

    // Slot records for the exposure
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

    // Decision and events
    output wire decide_pass,
    output wire dec_valid,
    output wire [1:0] dec_port,
    output wire [`RISK_ORDER_DATA_W-1:0] dec_data,
    output wire ev_valid,
    output wire [`RISK_KIND_W-1:0] ev_kind,
    output wire [`RISK_OP_W-1:0] ev_op,
    output wire [`RISK_GROUP_FIELD_W-1:0] ev_group,
    output wire ev_pass,
    output wire [`RISK_REASON_W-1:0] ev_reason,
    output wire ev_release,
    output wire ev_unexpected,
    output wire ev_overfill,
    output wire ev_saturated
);

  wire [`RISK_REASON_W-1:0] slot_code;
  wire rep_release;
  wire rep_unexpected;
  wire rep_overfill;

  adm_risk_slots #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_slots (
      .clk(clk),
      .rst(rst),
      .rd_valid(rd_valid),
      .rd_kind(rd_kind),
      .rd_op(rd_op),
      .rd_exec_type(rd_exec_type),
      .rd_done(rd_done),
      .rd_format(rd_format),
      .rd_malformed(rd_malformed),
      .rd_slot(rd_slot),
      .rd_group(rd_group),
      .rd_instr(rd_instr),
      .rd_side(rd_side),
      .rd_qty(rd_qty),
      .decide_pass(decide_pass),
      .pre0_state(pre0_state),
      .pre0_pend(pre0_pend),
      .pre0_leaves(pre0_leaves),
      .pre0_pending_qty(pre0_pending_qty),
      .pre0_fits(pre0_fits),
      .pre1_state(pre1_state),
      .pre1_pend(pre1_pend),
      .pre1_leaves(pre1_leaves),
      .pre1_pending_qty(pre1_pending_qty),
      .pre1_fits(pre1_fits),
      .slot_code(slot_code),
      .rep_release(rep_release),
      .rep_unexpected(rep_unexpected),
      .rep_overfill(rep_overfill)
  );

  adm_risk_check #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_check (
      .clk(clk),
      .rst(rst),
      .rd_valid(rd_valid),
      .rd_kind(rd_kind),
      .rd_beat(rd_beat),
      .rd_op(rd_op),
      .rd_format(rd_format),
      .rd_malformed(rd_malformed),
      .rd_group(rd_group),
      .rd_instr(rd_instr),
      .rd_side(rd_side),
      .rd_qty(rd_qty),
      .cfg_data(cfg_data),
      .control_kill(control_kill),
      .kill_sync(kill_sync),
      .lk_bid_price(lk_bid_price),
      .lk_ask_price(lk_ask_price),
      .lk_bid_valid(lk_bid_valid),
      .lk_ask_valid(lk_ask_valid),
      .thr_write(thr_write),
      .thr_group(thr_group),
      .thr_burst(thr_burst),
      .thr_period(thr_period),
      .slot_code(slot_code),
      .rep_release(rep_release),
      .rep_unexpected(rep_unexpected),
      .rep_overfill(rep_overfill),
      .position_ok(position_ok),
      .saturated(saturated),
      .decide_pass(decide_pass),
      .dec_valid(dec_valid),
      .dec_port(dec_port),
      .dec_data(dec_data),
      .ev_valid(ev_valid),
      .ev_kind(ev_kind),
      .ev_op(ev_op),
      .ev_group(ev_group),
      .ev_pass(ev_pass),
      .ev_reason(ev_reason),
      .ev_release(ev_release),
      .ev_unexpected(ev_unexpected),
      .ev_overfill(ev_overfill),
      .ev_saturated(ev_saturated)
  );

endmodule
