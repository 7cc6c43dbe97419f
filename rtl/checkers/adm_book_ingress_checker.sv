// Bound assertions for adm_book_ingress
`include "adm_book_defs.vh"
`include "adm_book_hash.vh"

module adm_book_ingress_checker #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12
) (
    input logic clk,
    input logic rst,
    input logic s_axis_feed_tready,
    input logic slot_phase,
    input logic msg_valid,
    input logic [`BOOK_MSG_W-1:0] msg,
    input logic sweep_valid,
    input logic [BUCKET_BITS-1:0] sweep_addr,
    input logic [1:0] order_credit_return,
    input logic level_credit_return,
    input logic order_report_valid,
    input logic [`BOOK_GROUP_W-1:0] order_report_group,
    input logic [`BOOK_CODE_W-1:0] order_report_code,
    input logic level_report_valid,
    input logic [`BOOK_GROUP_W-1:0] level_report_group,
    input logic [`BOOK_CODE_W-1:0] level_report_code,
    input logic count_valid,
    input logic [`BOOK_CODE_W-1:0] count_code,
    input logic depth_req_valid,
    input logic depth_req_ready,
    input logic [`BOOK_GROUP_W-1:0] depth_req_group,
    input logic [`BOOK_ENTRY_W-1:0] depth_req_entry,
    input logic [7:0] depth_req_level,
    input logic [GROUPS*`BOOK_STATE_W-1:0] group_state,
    input logic sweep_busy,
    input logic [`BOOK_CREDIT_W-1:0] credit_reg,
    input logic beat_valid_reg,
    input logic skid_valid_reg,
    input logic wait_valid_reg,
    input logic [`BOOK_MSG_W-1:0] wait_msg_reg,
    input logic beat_tail,
    input logic beat_stall,
    input logic validate,
    input logic v_send,
    input logic v_clear,
    input logic epoch_wait,
    input logic epoch_reuse,
    input logic [`BOOK_GROUP_W-1:0] head_group_reg,
    input logic [GROUPS-1:0] report_stale
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam EPOCH_W = `BOOK_EPOCH_W;
  localparam COUNT_W = `BOOK_CREDIT_W + 2;
  localparam [COUNT_W-1:0] CREDIT_FULL = `BOOK_LVL_FIFO_DEPTH;
  localparam SINCE_W = BUCKET_BITS + 3;
  localparam [SINCE_W-1:0] SWEEP_CYCLES = 1 << BUCKET_BITS;
  localparam [SINCE_W-1:0] CLOSED_CYCLES = (1 << BUCKET_BITS) + 2;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Cycles since reset fell, saturating
  logic [SINCE_W-1:0] since_reset_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      since_reset_reg <= '0;
    end else if (!since_reset_reg[SINCE_W-1]) begin
      since_reset_reg <= since_reset_reg + 1'b1;
    end
  end

  // Message fields
  wire [`BOOK_KIND_W-1:0] kind = msg[`BOOK_MSG_KIND];
  wire [GROUP_W-1:0] group = msg[`BOOK_MSG_GROUP];
  wire [`BOOK_ENTRY_W-1:0] entry = msg[`BOOK_MSG_ENTRY];
  wire [`BOOK_SIDE_W-1:0] side_index = msg[`BOOK_MSG_SIDE_INDEX];
  wire [`BOOK_ID_W-1:0] id = msg[`BOOK_MSG_ID];
  wire [`BOOK_HASH_W-1:0] hash0 = msg[`BOOK_MSG_HASH0];
  wire [`BOOK_HASH_W-1:0] hash1 = msg[`BOOK_MSG_HASH1];
  wire [EPOCH_W-1:0] epoch = msg[`BOOK_MSG_EPOCH];
  wire [1:0] credits = msg[`BOOK_MSG_CREDITS];
  wire is_message = msg_valid && (kind == `BOOK_KIND_MESSAGE);
  wire is_event = msg_valid && (kind == `BOOK_KIND_EVENT);
  wire is_scrub = msg_valid && (kind == `BOOK_KIND_SCRUB);
  wire is_depth = msg_valid && (kind == `BOOK_KIND_DEPTH);
  wire is_clear = is_message && msg[`BOOK_MSG_CLEAR];

  function automatic logic error_code(input logic [`BOOK_CODE_W-1:0] code);
    return (code >= `BOOK_CODE_DUPLICATE_ID) && (code <= `BOOK_CODE_LEVEL_FULL);
  endfunction

  // Bucket index, written out again from the specification's rule: the
  // matrix parity, then group bit k into index bit BUCKET_BITS-1-k
  function automatic logic [`BOOK_HASH_W-1:0] reference_hash(
      input logic [63:0] key, input logic [GROUP_W-1:0] owner, input logic [767:0] rows);
    logic [`BOOK_HASH_W-1:0] result;
    result = '0;
    for (int row = 0; row < BUCKET_BITS; row++) begin
      result[row] = ^(key & rows[64*row+:64]);
    end
    for (int k = 0; k < GROUP_W && k < BUCKET_BITS; k++) begin
      result[BUCKET_BITS-1-k] ^= owner[k];
    end
    return result;
  endfunction

  // Credits outstanding past the issue register, and the epochs as the
  // order stage sees them
  logic [COUNT_W-1:0] outstanding_reg;
  logic [`BOOK_HASH_W-1:0] scrub_expected_reg;
  logic [EPOCH_W-1:0] epoch_seen_reg[GROUPS];
  logic [EPOCH_W-1:0] mark_seen_reg[GROUPS];
  logic [EPOCH_W-1:0] oldest_seen_reg[GROUPS];
  wire scrub_last = is_scrub && (hash0 == `BOOK_HASH_W'((1 << BUCKET_BITS) - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= '0;
      scrub_expected_reg <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        epoch_seen_reg[g]  <= '0;
        mark_seen_reg[g]   <= '0;
        oldest_seen_reg[g] <= '0;
      end
    end else begin
      outstanding_reg <= outstanding_reg + COUNT_W'(msg_valid ? credits : 2'd0) -
          COUNT_W'(order_credit_return) - COUNT_W'(level_credit_return);
      if (is_scrub) begin
        scrub_expected_reg <= scrub_last ? '0 : scrub_expected_reg + 1'b1;
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (is_clear && (int'(group) == g)) begin
          epoch_seen_reg[g] <= epoch;
        end
        if (scrub_last) begin
          oldest_seen_reg[g] <= mark_seen_reg[g];
          mark_seen_reg[g]   <= epoch_seen_reg[g];
        end
      end
    end
  end

  // Groups STALE now, and groups that a report makes STALE at the next edge
  // (a new snapshot start of the same group in the same cycle wins)
  logic state_illegal;
  logic [GROUPS-1:0] stale_groups;
  logic [GROUPS-1:0] report_expected;
  logic [GROUPS-1:0] report_at_clear;
  always_comb begin
    state_illegal = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      state_illegal = state_illegal || (group_state[2*g+:2] == 2'd3);
      stale_groups[g] = group_state[2*g+:2] == `BOOK_STATE_STALE;
      report_expected[g] = report_stale[g] && !(validate && v_clear && (int'(head_group_reg) == g));
      report_at_clear[g] = validate && v_clear && (int'(head_group_reg) == g) &&
          ((order_report_valid && (int'(order_report_group) == g) &&
            error_code(order_report_code)) ||
          (level_report_valid && (int'(level_report_group) == g) && error_code(level_report_code)));
    end
  end

  // Reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) rst |-> !s_axis_feed_tready);
  a_phase_low_after_reset :
  assert property (disable iff (1'b0) rst |=> !slot_phase);
  a_quiet_after_reset :
  assert property (disable iff (1'b0)
                   rst |=> !msg_valid && !count_valid && !depth_req_ready && !beat_valid_reg &&
                   !skid_valid_reg && !wait_valid_reg);
  a_busy_after_reset :
  assert property (disable iff (1'b0) rst |=> sweep_busy && (credit_reg == CREDIT_FULL[3:0]));

  default disable iff (rst || rst_sampled);

  // Reset sweep
  a_sweep_window :
  assert property (sweep_valid == (since_reset_reg < SWEEP_CYCLES));
  a_sweep_address :
  assert property (sweep_valid |-> SINCE_W'(sweep_addr) == since_reset_reg);
  a_busy_window :
  assert property (sweep_busy == (since_reset_reg < CLOSED_CYCLES));
  a_closed_in_sweep :
  assert property (since_reset_reg < CLOSED_CYCLES |-> !s_axis_feed_tready);
  a_no_message_in_sweep :
  assert property (sweep_busy |-> !msg_valid);
  a_ready_when_free :
  assert property (!sweep_busy && !skid_valid_reg && !depth_req_valid |-> s_axis_feed_tready);

  // Slots
  a_phase_toggles :
  assert property (slot_phase |=> !slot_phase);
  a_phase_rises :
  assert property (!slot_phase |=> slot_phase);
  a_message_in_read_cycle :
  assert property (msg_valid |-> !slot_phase);
  a_scrubber_fills_slots :
  assert property (!$past(rst) && !$past(sweep_busy) && !slot_phase |-> msg_valid);

  // Message bus
  a_message_group :
  assert property (is_message || is_event |-> int'(group) < GROUPS);
  a_message_entry :
  assert property (is_message |-> entry < `BOOK_ENTRIES);
  a_message_side_index :
  assert property (is_message |-> int'(side_index) == int'(group) * `BOOK_ENTRIES + int'(entry));
  a_message_credits :
  assert property (is_message |->
                   credits == ((msg[`BOOK_MSG_OPCODE] == `BOOK_OPC_MODIFY) ? 2'd2 : 2'd1));
  a_message_level :
  assert property (is_message |-> msg[`BOOK_MSG_LEVEL] == 8'd0);
  a_message_hash :
  assert property (is_message |-> (hash0 == reference_hash(
      id, group, `BOOK_HASH0_ROWS
  )) && (hash1 == reference_hash(
      id, group, `BOOK_HASH1_ROWS
  )));
  a_message_live :
  assert property (is_message && msg[`BOOK_MSG_EVENT] |-> msg[`BOOK_MSG_STATE] == `BOOK_STATE_LIVE);
  a_event_fields :
  assert property (is_event |-> msg[`BOOK_MSG_EVENT] && (msg[`BOOK_MSG_STATE] == `BOOK_STATE_STALE) &&
                   (credits == 2'd1) && !msg[`BOOK_MSG_CLEAR]);
  a_scrub_fields :
  assert property (is_scrub |-> (hash0 == hash1) && (credits == 2'd0) &&
                   (hash0 == scrub_expected_reg));
  a_depth_fields :
  assert property (is_depth |-> depth_req_ready && (credits == 2'd1) &&
                   (group == depth_req_group) && (entry == depth_req_entry) &&
                   (msg[`BOOK_MSG_LEVEL] == depth_req_level) &&
                   (int'(side_index) == int'(group) * `BOOK_ENTRIES + int'(entry)));

  // Epochs
  a_clear_epoch_step :
  assert property (is_clear |-> epoch == epoch_seen_reg[group] + 1'b1);
  a_message_epoch :
  assert property ((is_message && !msg[`BOOK_MSG_CLEAR]) || is_event |->
                   epoch == epoch_seen_reg[group]);
  a_epoch_not_reused :
  assert property (is_clear |-> epoch != oldest_seen_reg[group]);
  a_epoch_wait_reason :
  assert property (epoch_wait |-> v_clear && epoch_reuse);

  // Credits
  a_credit_range :
  assert property (credit_reg <= CREDIT_FULL[3:0]);
  a_credit_covered :
  assert property (msg_valid |-> $past(credit_reg) >= 4'(credits));
  a_credit_exact :
  assert property (COUNT_W'(credit_reg) + outstanding_reg + COUNT_W'(msg_valid ? credits : 2'd0) ==
                   CREDIT_FULL);

  // Beat pipeline
  a_skid_fills_on_stall :
  assert property (skid_valid_reg && !$past(skid_valid_reg) |-> $past(beat_stall));
  a_stall_reason :
  assert property (beat_stall |-> epoch_wait || wait_valid_reg);
  a_tail_not_blocked :
  assert property (beat_tail && !wait_valid_reg && !epoch_wait |-> validate);
  a_wait_issues :
  assert property (wait_valid_reg && slot_phase && (credit_reg >= 4'(wait_msg_reg[`BOOK_MSG_CREDITS]))
                   |=> msg_valid && (msg == $past(
      wait_msg_reg
  )));
  a_wait_held :
  assert property (wait_valid_reg && !(slot_phase &&
                   (credit_reg >= 4'(wait_msg_reg[`BOOK_MSG_CREDITS]))) |=>
                   wait_valid_reg && (wait_msg_reg == $past(
      wait_msg_reg
  )));
  a_message_per_slot :
  assert property (v_send && !wait_valid_reg && (credit_reg >= 4'd2) |->
                   ##[1:2] msg_valid && ((kind == `BOOK_KIND_MESSAGE) || (kind == `BOOK_KIND_EVENT)));

  // Depth reads
  a_no_feed_during_depth :
  assert property (depth_req_valid |-> !s_axis_feed_tready);
  a_depth_ready_with_message :
  assert property (depth_req_ready |-> depth_req_valid && is_depth);
  a_depth_behind_messages :
  assert property (depth_req_ready |-> !wait_valid_reg && !beat_tail);

  // Counts and states
  a_count_code :
  assert property (count_valid |-> (count_code <= `BOOK_CODE_UPSTREAM) ||
                   (count_code == `BOOK_CODE_UNROUTED));
  a_count_from_beat :
  assert property (count_valid |-> $past(beat_valid_reg));
  a_state_legal :
  assert property (!state_illegal);
  a_state_change_cause :
  assert property (group_state != $past(
      group_state
  ) |-> $past(
      validate || order_report_valid || level_report_valid
  ));
  a_report_stale :
  assert property (report_expected != '0 |=> ($past(report_expected) & ~stale_groups) == '0);
  a_report_at_clear_ignored :
  assert property (report_at_clear != '0 |=> ($past(report_at_clear) & stale_groups) == '0);

endmodule

bind adm_book_ingress adm_book_ingress_checker #(
    .GROUPS(GROUPS),
    .BUCKET_BITS(BUCKET_BITS)
) u_adm_book_ingress_checker (
    .clk(clk),
    .rst(rst),
    .s_axis_feed_tready(s_axis_feed_tready),
    .slot_phase(slot_phase),
    .msg_valid(msg_valid),
    .msg(msg),
    .sweep_valid(sweep_valid),
    .sweep_addr(sweep_addr),
    .order_credit_return(order_credit_return),
    .level_credit_return(level_credit_return),
    .order_report_valid(order_report_valid),
    .order_report_group(order_report_group),
    .order_report_code(order_report_code),
    .level_report_valid(level_report_valid),
    .level_report_group(level_report_group),
    .level_report_code(level_report_code),
    .count_valid(count_valid),
    .count_code(count_code),
    .depth_req_valid(depth_req_valid),
    .depth_req_ready(depth_req_ready),
    .depth_req_group(depth_req_group),
    .depth_req_entry(depth_req_entry),
    .depth_req_level(depth_req_level),
    .group_state(group_state),
    .sweep_busy(sweep_busy),
    .credit_reg(credit_reg),
    .beat_valid_reg(beat_valid_reg),
    .skid_valid_reg(skid_valid_reg),
    .wait_valid_reg(wait_valid_reg),
    .wait_msg_reg(wait_msg_reg),
    .beat_tail(beat_tail),
    .beat_stall(beat_stall),
    .validate(validate),
    .v_send(v_send),
    .v_clear(v_clear),
    .epoch_wait(epoch_wait),
    .epoch_reuse(epoch_reuse),
    .head_group_reg(head_group_reg),
    .report_stale(report_stale)
);
