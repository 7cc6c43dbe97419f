// Bound assertions for adm_risk_ref
`include "adm_risk_defs.vh"

module adm_risk_ref_checker #(
    parameter GROUPS = 16
) (
    input logic clk,
    input logic rst,
    input logic s_axis_ref_tvalid,
    input logic s_axis_ref_tready,
    input logic s_axis_ref_tlast,
    input logic lk_valid,
    input logic [`RISK_GROUP_FIELD_W-1:0] lk_group,
    input logic lk_bid_valid,
    input logic lk_ask_valid,
    input logic [2*GROUPS-1:0] ref_state,
    input logic ref_drop_valid,
    input logic [`RISK_GROUP_FIELD_W-1:0] ref_drop_group,
    input logic check_valid_reg,
    input logic commit,
    input logic clear,
    input logic check_drop,
    input logic early_drop_reg,
    input logic tail_expected_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Group states
  logic state_illegal;
  logic lookup_live;

  always_comb begin
    state_illegal = 1'b0;
    lookup_live   = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (ref_state[2*g+:2] == 2'd3) state_illegal = 1'b1;
      if ((int'(lk_group) == g) && (ref_state[2*g+:2] == `RISK_REF_LIVE)) lookup_live = 1'b1;
    end
  end

  // Reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) rst |-> !s_axis_ref_tready);
  a_ready_high_out_of_reset :
  assert property (disable iff (1'b0) !rst |-> s_axis_ref_tready);
  a_stale_after_reset :
  assert property (disable iff (1'b0) rst |=> (ref_state == '0) && !tail_expected_reg);
  a_quiet_after_reset :
  assert property (disable iff (1'b0)
                   rst |=> !check_valid_reg && !ref_drop_valid && !lk_bid_valid && !lk_ask_valid);

  default disable iff (rst || rst_sampled);

  // States and lookups
  a_state_legal :
  assert property (!state_illegal);
  a_state_moves_after_tail :
  assert property (!$stable(ref_state) && !$past(rst) |-> $past(check_valid_reg));
  a_lookup_only_live :
  assert property (lk_bid_valid || lk_ask_valid |-> $past(lk_valid && lookup_live));

  // Packets
  a_check_after_tail :
  assert property (check_valid_reg |-> $past(s_axis_ref_tvalid && s_axis_ref_tlast));
  a_clear_commits :
  assert property (clear |-> commit);
  a_commit_not_drop :
  assert property (commit |-> !check_drop);

  // Drops, one per beat at most, two edges after it
  a_one_drop_source :
  assert property (!(check_drop && early_drop_reg));
  a_drop_after_beat :
  assert property (ref_drop_valid |-> $past(s_axis_ref_tvalid && s_axis_ref_tready, 2));
  a_drop_group_range :
  assert property (ref_drop_valid |-> int'(ref_drop_group) < GROUPS);

endmodule

bind adm_risk_ref adm_risk_ref_checker #(
    .GROUPS(GROUPS)
) u_adm_risk_ref_checker (
    .clk(clk),
    .rst(rst),
    .s_axis_ref_tvalid(s_axis_ref_tvalid),
    .s_axis_ref_tready(s_axis_ref_tready),
    .s_axis_ref_tlast(s_axis_ref_tlast),
    .lk_valid(lk_valid),
    .lk_group(lk_group),
    .lk_bid_valid(lk_bid_valid),
    .lk_ask_valid(lk_ask_valid),
    .ref_state(ref_state),
    .ref_drop_valid(ref_drop_valid),
    .ref_drop_group(ref_drop_group),
    .check_valid_reg(check_valid_reg),
    .commit(commit),
    .clear(clear),
    .check_drop(check_drop),
    .early_drop_reg(early_drop_reg),
    .tail_expected_reg(tail_expected_reg)
);
