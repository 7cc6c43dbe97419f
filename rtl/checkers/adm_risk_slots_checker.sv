// Bound assertions for adm_risk_slots
`include "adm_risk_defs.vh"

module adm_risk_slots_checker #(
    parameter SLOTS  = 1024,
    parameter FULL_W = `RISK_REC_W + 1
) (
    input logic clk,
    input logic rst,
    input logic [SLOTS-1:0] slot_in_use_reg,
    input logic [`RISK_SLOT_W-1:0] pre0_state,
    input logic pre0_pend,
    input logic [`RISK_QTY_W-1:0] pre0_leaves,
    input logic [`RISK_QTY_W-1:0] pre0_pending_qty,
    input logic pre0_fits,
    input logic [`RISK_SLOT_W-1:0] pre1_state,
    input logic pre1_pend,
    input logic [`RISK_QTY_W-1:0] pre1_leaves,
    input logic [`RISK_QTY_W-1:0] pre1_pending_qty,
    input logic pre1_fits,
    input logic prepare_valid_reg,
    input logic prepare_forward1_reg,
    input logic prepare_order_reg,
    input logic [`RISK_OP_W-1:0] prepare_op_reg,
    input logic [`RISK_EXEC_W-1:0] prepare_exec_type_reg,
    input logic decide_valid_reg,
    input logic decide_touch_reg,
    input logic decide_report_reg,
    input logic decide_pass,
    input logic ahead_pass_reg,
    input logic [FULL_W-1:0] decide_after,
    input logic write_en_reg,
    input logic [FULL_W-1:0] write_record_reg,
    input logic [`RISK_REASON_W-1:0] slot_code,
    input logic rep_release,
    input logic rep_unexpected,
    input logic rep_overfill
);

  localparam IN_USE = `RISK_REC_W;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the flops saw it at the last edge, so that a one-cycle reset
  // still disables the properties that look one cycle back
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Reset
  a_in_use_clear_after_reset :
  assert property (disable iff (1'b0) rst |=> slot_in_use_reg == '0);
  a_no_write_after_reset :
  assert property (disable iff (1'b0) rst |=> !write_en_reg && !decide_valid_reg);

  default disable iff (rst || rst_sampled);

  // Decision of the transaction in decide, seen against its record before
  logic [`RISK_SLOT_W-1:0] before0_state;
  logic [`RISK_SLOT_W-1:0] before1_state;
  logic before0_pend;
  logic before1_pend;
  logic was_new;
  logic [`RISK_EXEC_W-1:0] exec_type;
  logic [`RISK_SLOT_W-1:0] before_state;
  logic before_pend;
  logic [`RISK_SLOT_W-1:0] after_state;
  logic effect;

  always_ff @(posedge clk) begin
    before0_state <= pre0_state;
    before1_state <= pre1_state;
    before0_pend <= pre0_pend;
    before1_pend <= pre1_pend;
    was_new <= prepare_order_reg && (prepare_op_reg == `RISK_OP_NEW);
    exec_type <= prepare_exec_type_reg;
  end

  assign before_state = ahead_pass_reg ? before1_state : before0_state;
  assign before_pend  = ahead_pass_reg ? before1_pend : before0_pend;

  always_comb begin
    if (!decide_after[IN_USE]) after_state = `RISK_SLOT_FREE;
    else if (decide_after[`RISK_REC_CLOSING]) after_state = `RISK_SLOT_CLOSING;
    else after_state = `RISK_SLOT_OPEN;
  end
  assign effect = decide_touch_reg && (decide_report_reg || decide_pass);

  // Legal transitions
  a_open_only_by_new :
  assert property (effect && (before_state == `RISK_SLOT_FREE) &&
                   (after_state != `RISK_SLOT_FREE) |->
                   was_new && !decide_report_reg && (after_state == `RISK_SLOT_OPEN));
  a_closing_only_from_pending :
  assert property (effect && (after_state == `RISK_SLOT_CLOSING) &&
                   (before_state != `RISK_SLOT_CLOSING) |->
                   decide_report_reg && (before_state == `RISK_SLOT_OPEN) && before_pend);
  a_closing_frees_on_answer :
  assert property (effect && (before_state == `RISK_SLOT_CLOSING) &&
                   (after_state == `RISK_SLOT_FREE) |->
                   decide_report_reg && ((exec_type == `RISK_EXEC_REPLACED) ||
                   (exec_type == `RISK_EXEC_REJECTED)));
  a_closing_never_reopens :
  assert property (effect && (before_state == `RISK_SLOT_CLOSING) |->
                   after_state != `RISK_SLOT_OPEN);
  a_release_frees :
  assert property (rep_release |-> effect && (after_state == `RISK_SLOT_FREE) &&
                   (before_state != `RISK_SLOT_FREE));

  // Records
  a_closing_has_pending_0 :
  assert property (prepare_valid_reg && (pre0_state == `RISK_SLOT_CLOSING) |-> pre0_pend);
  a_closing_has_pending_1 :
  assert property (prepare_valid_reg && (pre1_state == `RISK_SLOT_CLOSING) |-> pre1_pend);
  a_closing_written_pending :
  assert property (write_en_reg && write_record_reg[IN_USE] &&
                   write_record_reg[`RISK_REC_CLOSING] |-> write_record_reg[`RISK_REC_PEND]);
  a_free_record_zero :
  assert property (write_en_reg && !write_record_reg[IN_USE] |-> write_record_reg == '0);
  a_fits_not_free :
  assert property (prepare_valid_reg |->
                   (!pre0_fits || (pre0_state != `RISK_SLOT_FREE)) &&
                   (!pre1_fits || (pre1_state != `RISK_SLOT_FREE)));
  a_candidates_equal :
  assert property (prepare_valid_reg && !prepare_forward1_reg |->
                   (pre0_state == pre1_state) && (pre0_pend == pre1_pend) &&
                   (pre0_leaves == pre1_leaves) && (pre0_pending_qty == pre1_pending_qty) &&
                   (pre0_fits == pre1_fits));

  a_report_ahead_candidates_equal :
  assert property (prepare_valid_reg && prepare_forward1_reg && decide_report_reg |->
                   (pre0_state == pre1_state) && (pre0_pend == pre1_pend) &&
                   (pre0_leaves == pre1_leaves) && (pre0_pending_qty == pre1_pending_qty) &&
                   (pre0_fits == pre1_fits));

  // Results
  a_report_takes_effect :
  assert property (decide_valid_reg && decide_report_reg |-> decide_pass);
  a_report_no_code :
  assert property (decide_report_reg |-> slot_code == `RISK_REASON_NONE);
  a_flags_on_reports :
  assert property (!decide_report_reg |-> !rep_release && !rep_unexpected && !rep_overfill);
  a_release_not_unexpected :
  assert property (rep_release |-> !rep_unexpected);
  a_write_after_touch :
  assert property (write_en_reg |-> $past(decide_touch_reg));

endmodule

bind adm_risk_slots adm_risk_slots_checker #(
    .SLOTS(SLOTS)
) u_adm_risk_slots_checker (
    .clk(clk),
    .rst(rst),
    .slot_in_use_reg(slot_in_use_reg),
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
    .prepare_valid_reg(prepare_valid_reg),
    .prepare_forward1_reg(prepare_forward1_reg),
    .prepare_order_reg(prepare_order_reg),
    .prepare_op_reg(prepare_op_reg),
    .prepare_exec_type_reg(prepare_exec_type_reg),
    .decide_valid_reg(decide_valid_reg),
    .decide_touch_reg(decide_touch_reg),
    .decide_report_reg(decide_report_reg),
    .decide_pass(decide_pass),
    .ahead_pass_reg(ahead_pass_reg),
    .decide_after(decide_after),
    .write_en_reg(write_en_reg),
    .write_record_reg(write_record_reg),
    .slot_code(slot_code),
    .rep_release(rep_release),
    .rep_unexpected(rep_unexpected),
    .rep_overfill(rep_overfill)
);
