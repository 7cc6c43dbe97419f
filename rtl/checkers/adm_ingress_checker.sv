// Bound assertions for adm_ingress
`include "adm_defs.vh"

module adm_ingress_checker #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4
) (
    input logic clk,
    input logic rst,
    input logic [`ADM_TIME_W-1:0] timestamp,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic commit_valid,
    input logic [GROUP_W-1:0] commit_group,
    input logic commit_clear,
    input logic event_valid,
    input logic [GROUP_W-1:0] event_group,
    input logic [`ADM_SEQ_W-1:0] event_seq,
    input logic [`ADM_STATE_W-1:0] event_state,
    input logic drop_valid,
    input logic [`ADM_CAUSE_W-1:0] drop_cause,
    input logic spec_open,
    input logic [GROUP_W-1:0] spec_group,
    input logic [`ADM_SPEC_ID_W-1:0] spec_id,
    input logic [`ADM_ENTRY_W-1:0] spec_entry,
    input logic [`ADM_PRICE_W-1:0] spec_price,
    input logic [`ADM_QTY_W-1:0] spec_qty,
    input logic [`ADM_TIME_W-1:0] spec_arrival,
    input logic spec_arrival_aged,
    input logic resolve_valid,
    input logic [`ADM_SPEC_ID_W-1:0] resolve_id,
    input logic resolve_commit,
    input logic [`ADM_SEQ_W-1:0] resolve_seq,
    input logic [`ADM_STATE_W-1:0] launch_lookup_state,
    input logic [`ADM_STATE_W-1:0] status_lookup_state,
    input logic tail_expected_reg,
    input logic head_spec_reg,
    input logic [GROUP_W-1:0] head_group_reg,
    input logic head_beat,
    input logic spec_start,
    input logic [`ADM_TIME_W-1:0] head_arrival_reg,
    input logic head_arrival_aged_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) rst |-> !s_axis_tready);
  a_ready_high_out_of_reset :
  assert property (disable iff (1'b0) !rst |-> s_axis_tready);
  a_quiet_after_reset :
  assert property (disable iff (1'b0)
                   rst |=> !commit_valid && !event_valid && !drop_valid && !spec_open &&
                   !resolve_valid);
  a_no_packet_after_reset :
  assert property (disable iff (1'b0) rst |=> !tail_expected_reg && !head_spec_reg);

  default disable iff (rst || rst_sampled);

  // Arrival ages against the full cycle count since reset. An arrival is
  // aged exactly when the present 2^16-cycle block is at least two blocks
  // after the arrival's own.
  localparam BLOCK_SHIFT = `ADM_SERVICE_W;
  logic [47:0] epoch;
  logic [63:0] head_cycle;
  logic [63:0] spec_cycle;
  wire [63:0] now_cycle = {epoch, timestamp[BLOCK_SHIFT-1:0]};

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch <= '0;
      head_cycle <= '0;
      spec_cycle <= '0;
    end else begin
      if (&timestamp[BLOCK_SHIFT-1:0]) begin
        epoch <= epoch + 1'b1;
      end
      if (head_beat) begin
        head_cycle <= now_cycle;
      end
      if (spec_start) begin
        spec_cycle <= now_cycle;
      end
    end
  end

  a_head_arrival_stamp :
  assert property (head_arrival_reg == head_cycle[`ADM_TIME_W-1:0]);
  a_head_arrival_aged :
  assert property (head_arrival_aged_reg ==
                   ((now_cycle >> BLOCK_SHIFT) >= (head_cycle >> BLOCK_SHIFT) + 2));
  a_spec_arrival_stamp :
  assert property (spec_arrival == spec_cycle[`ADM_TIME_W-1:0]);
  a_spec_arrival_aged :
  assert property (spec_arrival_aged ==
                   ((now_cycle >> BLOCK_SHIFT) >= (spec_cycle >> BLOCK_SHIFT) + 2));

  // Commits, events and drops
  a_commit_spacing :
  assert property (commit_valid |=> !commit_valid);
  a_commit_is_event :
  assert property (commit_valid |-> event_valid && (event_group == commit_group));
  a_clear_with_commit :
  assert property (commit_clear |-> commit_valid);
  a_commit_not_drop :
  assert property (commit_valid |-> !drop_valid);
  a_gap_event :
  assert property (event_valid && !commit_valid |->
                   drop_valid && (drop_cause == `ADM_CAUSE_GAP) &&
                   (event_state == `ADM_STATE_STALE));
  a_gap_has_event :
  assert property (drop_valid && (drop_cause == `ADM_CAUSE_GAP) |-> event_valid);
  a_commit_state :
  assert property (commit_valid |-> (event_state == `ADM_STATE_LIVE) ||
                   (event_state == `ADM_STATE_SYNC));
  a_commit_group_range :
  assert property (commit_valid |-> int'(commit_group) < GROUPS);
  a_drop_cause :
  assert property (drop_valid |-> drop_cause <= `ADM_CAUSE_UNROUTED);
  a_event_after_tail :
  assert property (event_valid |-> $past(s_axis_tvalid && s_axis_tready && s_axis_tlast));

  // States
  a_launch_state_legal :
  assert property (launch_lookup_state != 2'd3);
  a_status_state_legal :
  assert property (status_lookup_state != 2'd3);

  // Speculation
  a_spec_fields_stable :
  assert property (spec_open && !resolve_valid |=> spec_open && $stable(
      spec_id
  ) && $stable(
      spec_group
  ) && $stable(
      spec_entry
  ) && $stable(
      spec_price
  ) && $stable(
      spec_qty
  ) && $stable(
      spec_arrival
  ));
  a_resolve_while_open :
  assert property (resolve_valid |-> spec_open && (resolve_id == spec_id));
  a_close_after_resolve :
  assert property (resolve_valid |=> !spec_open || (spec_id == $past(spec_id) + 1'b1));
  a_spec_id_step :
  assert property (spec_open && !$past(spec_open) |-> spec_id == $past(spec_id) + 1'b1);
  a_spec_closes_on_resolve :
  assert property (spec_open && !$past(spec_open) |-> !$past(resolve_valid));
  a_resolve_commit :
  assert property (resolve_valid && resolve_commit |->
                   commit_valid && (commit_group == spec_group) && (resolve_seq == event_seq));
  a_commit_resolves_spec :
  assert property (commit_valid && $past(head_spec_reg) |-> resolve_valid && resolve_commit);
  a_open_packet_spec :
  assert property (head_spec_reg |-> tail_expected_reg && spec_open &&
                   (spec_group == head_group_reg));

endmodule

bind adm_ingress adm_ingress_checker #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_adm_ingress_checker (
    .clk(clk),
    .rst(rst),
    .timestamp(timestamp),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .commit_valid(commit_valid),
    .commit_group(commit_group),
    .commit_clear(commit_clear),
    .event_valid(event_valid),
    .event_group(event_group),
    .event_seq(event_seq_reg),
    .event_state(event_state_reg),
    .drop_valid(drop_valid),
    .drop_cause(drop_cause),
    .spec_open(spec_open),
    .spec_group(spec_group),
    .spec_id(spec_id),
    .spec_entry(spec_entry),
    .spec_price(spec_price),
    .spec_qty(spec_qty),
    .spec_arrival(spec_arrival),
    .spec_arrival_aged(spec_arrival_aged),
    .resolve_valid(resolve_valid),
    .resolve_id(resolve_id),
    .resolve_commit(resolve_commit),
    .resolve_seq(resolve_seq),
    .launch_lookup_state(launch_lookup_state),
    .status_lookup_state(status_lookup_state),
    .tail_expected_reg(tail_expected_reg),
    .head_spec_reg(head_spec_reg),
    .head_group_reg(head_group_reg),
    .head_beat(head_beat),
    .spec_start(spec_start),
    .head_arrival_reg(head_arrival_reg),
    .head_arrival_aged_reg(head_arrival_aged_reg)
);
