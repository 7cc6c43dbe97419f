// Bound assertions for adm_risk_check
`include "adm_risk_defs.vh"

module adm_risk_check_checker #(
    parameter GROUPS = 16
) (
    input logic clk,
    input logic rst,
    input logic decide_valid,
    input logic [`RISK_KIND_W-1:0] decide_kind,
    input logic [`RISK_OP_W-1:0] decide_op,
    input logic [`RISK_REASON_W-1:0] decide_format,
    input logic decide_malformed,
    input logic [`RISK_ORDER_DATA_W-1:0] decide_beat,
    input logic [`RISK_REASON_W-1:0] reason,
    input logic [`RISK_REASON_W-1:0] slot_code,
    input logic rep_unexpected,
    input logic decide_pass,
    input logic dec_valid,
    input logic [1:0] dec_port,
    input logic [`RISK_ORDER_DATA_W-1:0] dec_data,
    input logic ev_valid,
    input logic [`RISK_KIND_W-1:0] ev_kind,
    input logic [`RISK_OP_W-1:0] ev_op,
    input logic ev_pass,
    input logic [`RISK_REASON_W-1:0] ev_reason,
    input logic ev_release,
    input logic ev_unexpected,
    input logic ev_overfill,
    input logic [GROUPS*`RISK_BURST_W-1:0] tokens,
    input logic [GROUPS*`RISK_BURST_W-1:0] burst,
    input logic [GROUPS*`RISK_PERIOD_W-1:0] period,
    input logic [GROUPS-1:0] take_group,
    input logic [GROUPS-1:0] refill
);

  localparam int BURST_W = `RISK_BURST_W;
  localparam int PERIOD_W = `RISK_PERIOD_W;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the flops saw it at the last edge. A one-cycle reset driven
  // just after an edge has already fallen when the tick is sampled, so we
  // also disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  default disable iff (rst || rst_sampled);

  wire decide_order = decide_valid && (decide_kind == `RISK_KIND_ORDER);
  wire decide_cancel = decide_order && (decide_op == `RISK_OP_CANCEL);

  // Reset
  a_quiet_after_reset :
  assert property (disable iff (1'b0) rst |=> !dec_valid && !ev_valid);

  // Transactions that always pass
  a_cancel_passes :
  assert property (decide_cancel |-> decide_pass && (reason == `RISK_REASON_NONE));
  a_exec_passes :
  assert property (decide_valid && (decide_kind == `RISK_KIND_EXEC) |-> decide_pass);
  a_adjust_passes :
  assert property (decide_valid && (decide_kind == `RISK_KIND_ADJUST) |-> decide_pass);
  a_no_pass_when_empty :
  assert property (!decide_valid |-> !decide_pass);

  // Reasons
  a_format_wins :
  assert property (decide_order && (decide_format != `RISK_REASON_NONE) |->
                   !decide_pass && (reason == decide_format));
  a_format_code_range :
  assert property (decide_order |-> decide_format <= `RISK_REASON_SLOT_RANGE);
  a_cancel_no_format :
  assert property (decide_cancel |-> decide_format == `RISK_REASON_NONE);
  a_slot_code_after_format :
  assert property (decide_order && !decide_cancel && (decide_format == `RISK_REASON_NONE) &&
                   (slot_code != `RISK_REASON_NONE) |-> !decide_pass && (reason == slot_code));
  a_pass_has_no_reason :
  assert property (ev_valid |-> ev_pass == (ev_reason == `RISK_REASON_NONE));
  a_reason_range :
  assert property (ev_valid |-> ev_reason <= `RISK_REASON_THROTTLE);
  a_event_not_order_passes :
  assert property (ev_valid && (ev_kind != `RISK_KIND_ORDER) |-> ev_pass);
  a_event_cancel_passes :
  assert property (ev_valid && (ev_kind == `RISK_KIND_ORDER) && (ev_op == `RISK_OP_CANCEL) |->
                   ev_pass);
  a_malformed_unexpected :
  assert property (decide_valid && (decide_kind == `RISK_KIND_EXEC) && decide_malformed |->
                   rep_unexpected);

  // Decision register
  a_event_follows_decide :
  assert property (decide_valid |=> ev_valid);
  a_event_only_after_decide :
  assert property (ev_valid |-> $past(decide_valid));
  a_no_beat_for_adjust :
  assert property (ev_valid && (ev_kind == `RISK_KIND_ADJUST) |-> !dec_valid);
  a_beat_with_event :
  assert property (dec_valid |-> ev_valid && (ev_kind != `RISK_KIND_ADJUST));
  a_beat_for_others :
  assert property (ev_valid && (ev_kind != `RISK_KIND_ADJUST) |-> dec_valid);
  a_port_of_exec :
  assert property (dec_valid && (ev_kind == `RISK_KIND_EXEC) |-> dec_port == 2'd2);
  a_port_of_order :
  assert property (dec_valid && (ev_kind == `RISK_KIND_ORDER) |-> dec_port == (ev_pass ? 2'd0 : 2'd1));
  a_passed_beat_unchanged :
  assert property (dec_valid && (dec_port == 2'd0) |-> dec_data == $past(decide_beat));
  a_reject_beat :
  assert property (dec_valid && (dec_port == 2'd1) |->
                   (dec_data[`RISK_REJECT_REASON] == ev_reason) &&
                   (dec_data[`RISK_REJECT_TAG] == $past(
      decide_beat[`RISK_ORDER_TAG]
  )) && (dec_data[`RISK_REJECT_SLOT] == $past(
      decide_beat[`RISK_ORDER_SLOT]
  )) && (dec_data[`RISK_REJECT_OP] == $past(
      decide_beat[`RISK_ORDER_OP]
  )) && (dec_data[`RISK_REJECT_GROUP] == $past(
      decide_beat[`RISK_ORDER_GROUP]
  )) && (dec_data[`RISK_ORDER_DATA_W-1:`RISK_REJECT_DATA_W] == '0) && (dec_data[63:61] == 3'd0) &&
      (dec_data[55:52] == 4'd0) && !dec_data[47] && (dec_data[43:42] == 2'd0));
  a_exec_beat :
  assert property (dec_valid && (dec_port == 2'd2) |-> (dec_data[26:0] == $past(
      decide_beat[26:0]
  )) && (dec_data[`RISK_EXEC_DATA_W-1:32] == $past(
      decide_beat[`RISK_EXEC_DATA_W-1:32]
  )) && (dec_data[`RISK_FLAG_RELEASE] == ev_release) &&
      (dec_data[`RISK_FLAG_UNEXPECTED] == ev_unexpected) &&
      (dec_data[`RISK_FLAG_OVERFILL] == ev_overfill) &&
      (dec_data[`RISK_ORDER_DATA_W-1:`RISK_EXEC_DATA_W] == '0));

  // Token buckets
  for (genvar g = 0; g < GROUPS; g++) begin : group_bucket
    wire [BURST_W-1:0] group_tokens = tokens[g*BURST_W+:BURST_W];
    wire [BURST_W-1:0] group_burst = burst[g*BURST_W+:BURST_W];
    wire group_on = period[g*PERIOD_W+:PERIOD_W] != '0;

    a_tokens_within_burst :
    assert property (group_tokens <= group_burst);
    a_take_needs_token :
    assert property (take_group[g] |-> group_tokens != '0);
    a_take_only_when_on :
    assert property (take_group[g] |-> group_on);
    a_refill_only_when_on :
    assert property (refill[g] |-> group_on);
  end

  a_one_take :
  assert property ($onehot0(take_group));
  a_take_with_pass :
  assert property (|take_group |-> decide_pass && decide_order && !decide_cancel);

endmodule

bind adm_risk_check adm_risk_check_checker #(
    .GROUPS(GROUPS)
) u_adm_risk_check_checker (
    .clk(clk),
    .rst(rst),
    .decide_valid(decide_valid_reg),
    .decide_kind(decide_kind_reg),
    .decide_op(decide_op_reg),
    .decide_format(decide_format_reg),
    .decide_malformed(decide_malformed_reg),
    .decide_beat(decide_beat_reg),
    .reason(reason),
    .slot_code(slot_code),
    .rep_unexpected(rep_unexpected),
    .decide_pass(decide_pass),
    .dec_valid(dec_valid),
    .dec_port(dec_port),
    .dec_data(dec_data),
    .ev_valid(ev_valid),
    .ev_kind(ev_kind),
    .ev_op(ev_op),
    .ev_pass(ev_pass),
    .ev_reason(ev_reason),
    .ev_release(ev_release),
    .ev_unexpected(ev_unexpected),
    .ev_overfill(ev_overfill),
    .tokens(tokens_reg),
    .burst(burst_reg),
    .period(period_reg),
    .take_group(take_group),
    .refill(refill)
);
