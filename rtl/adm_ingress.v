// Update framing, validation and per-group state machine
//
// Ingress pairs each head beat with its tail, validates the packet and runs
// the group's STALE/SYNC/LIVE state machine, giving one commit, event or drop
// in the cycle after the tail. The group's state row is fetched when the head
// arrives, so the tail cycle holds only the sequence compare and the outcome.
// A qualifying head for a LIVE group opens a speculation that the tail (or
// the beat that breaks the packet) resolves.
`include "adm_defs.vh"

module adm_ingress #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4
) (
    input wire clk,
    input wire rst,
    input wire [`ADM_TIME_W-1:0] timestamp,

    // Update stream
    input wire s_axis_tvalid,
    output wire s_axis_tready,
    // Bit 63 is reserved on both beats and is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ADM_AXIS_DATA_W-1:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axis_tlast,
    input wire [`ADM_AXIS_DEST_W-1:0] s_axis_tdest,

    // Commits
    output wire commit_valid,
    output wire [GROUP_W-1:0] commit_group,
    output wire [`ADM_ENTRY_W-1:0] commit_entry,
    output wire [`ADM_PRICE_W-1:0] commit_price,
    output wire [`ADM_QTY_W-1:0] commit_qty,
    output wire commit_clear,

    // Group events
    output wire event_valid,
    output wire [GROUP_W-1:0] event_group,
    output wire [`ADM_TIME_W-1:0] event_arrival,
    output wire event_arrival_aged,

    // Drops
    output wire drop_valid,
    output wire [GROUP_W-1:0] drop_group,
    output wire [`ADM_CAUSE_W-1:0] drop_cause,

    // Speculation
    output wire spec_open,
    output wire [GROUP_W-1:0] spec_group,
    output wire [`ADM_SPEC_ID_W-1:0] spec_id,
    output wire [`ADM_ENTRY_W-1:0] spec_entry,
    output wire [`ADM_PRICE_W-1:0] spec_price,
    output wire [`ADM_QTY_W-1:0] spec_qty,
    output wire [`ADM_TIME_W-1:0] spec_arrival,
    output wire spec_arrival_aged,
    output wire resolve_valid,
    output wire [`ADM_SPEC_ID_W-1:0] resolve_id,
    output wire resolve_commit,
    output wire [`ADM_SEQ_W-1:0] resolve_seq,

    // Lookups
    input wire [GROUP_W-1:0] launch_lookup_group,
    output wire [`ADM_STATE_W-1:0] launch_lookup_state,
    output wire [`ADM_SEQ_W-1:0] launch_lookup_seq,
    input wire [GROUP_W-1:0] status_lookup_group,
    output wire [`ADM_STATE_W-1:0] status_lookup_state,
    output wire [`ADM_SEQ_W-1:0] status_lookup_expected,
    output wire [`ADM_SEQ_W-1:0] status_lookup_last
);

  localparam [`ADM_INSTR_W-1:0] LAST_INSTR = `ADM_INSTRUMENTS - 1;
  localparam [`ADM_AXIS_DEST_W:0] DEST_LIMIT = GROUPS[`ADM_AXIS_DEST_W:0];

  integer g;

  `include "adm_arrival.vh"

  // Sign of a - b in serial arithmetic, from a tree of less-than and equal
  // pairs, because a subtract of the port's sequence is built as a ripple
  // chain and misses the clock
  function automatic seq_before;
    input [`ADM_SEQ_W-1:0] a;
    input [`ADM_SEQ_W-1:0] b;
    reg [`ADM_SEQ_W-1:0] less;
    reg [`ADM_SEQ_W-1:0] equal;
    integer span;
    integer low;
    begin
      less = ~a & b;
      equal = ~(a ^ b);
      less[`ADM_SEQ_W-1] = 1'b0;
      equal[`ADM_SEQ_W-1] = 1'b1;
      for (span = 1; span < `ADM_SEQ_W; span = span * 2) begin
        for (low = 0; low + span < `ADM_SEQ_W; low = low + 2 * span) begin
          less[low]  = less[low+span] | (equal[low+span] & less[low]);
          equal[low] = equal[low+span] & equal[low];
        end
      end
      seq_before = a[`ADM_SEQ_W-1] ^ b[`ADM_SEQ_W-1] ^ less[0];
    end
  endfunction

  // Per-group tables
  reg [`ADM_STATE_W-1:0] state_reg[0:GROUPS-1];
  reg [GROUPS-1:0] history_reg;
  reg [`ADM_SEQ_W-1:0] expected_reg[0:GROUPS-1];
  reg [`ADM_SEQ_W-1:0] last_commit_reg[0:GROUPS-1];
  reg [`ADM_SEQ_W-1:0] last_event_reg[0:GROUPS-1];

  // Open packet
  reg tail_expected_reg;
  reg [`ADM_AXIS_DEST_W-1:0] head_dest_reg;
  reg [GROUP_W-1:0] head_group_reg;
  reg head_unrouted_reg;
  reg head_bad_instr_reg;
  reg head_snapshot_reg;
  reg head_spec_reg;
  reg [`ADM_ENTRY_W-1:0] head_entry_reg;
  reg [`ADM_PRICE_W-1:0] head_price_reg;
  reg [`ADM_QTY_W-1:0] head_qty_reg;
  reg [`ADM_TIME_W-1:0] head_arrival_reg;
  reg head_arrival_aged_reg;

  // Group row fetched with the head
  reg [`ADM_STATE_W-1:0] head_state_reg;
  reg head_history_reg;
  reg [`ADM_SEQ_W-1:0] head_expected_reg;
  reg [`ADM_SEQ_W-1:0] head_last_event_reg;
  reg head_forward_reg;
  reg head_forward_commit_reg;

  // Outcome of the last beat
  reg commit_valid_reg;
  reg commit_clear_reg;
  reg event_valid_reg;
  reg [`ADM_SEQ_W-1:0] event_seq_reg;
  reg [`ADM_STATE_W-1:0] event_state_reg;
  reg [`ADM_SEQ_W-1:0] event_expected_reg;
  reg drop_valid_reg;
  reg [GROUP_W-1:0] drop_group_reg;
  reg [`ADM_CAUSE_W-1:0] drop_cause_reg;

  // Speculation
  reg spec_open_reg;
  reg [GROUP_W-1:0] spec_group_reg;
  reg [`ADM_SPEC_ID_W-1:0] spec_id_reg;
  reg [`ADM_ENTRY_W-1:0] spec_entry_reg;
  reg [`ADM_PRICE_W-1:0] spec_price_reg;
  reg [`ADM_QTY_W-1:0] spec_qty_reg;
  reg [`ADM_TIME_W-1:0] spec_arrival_reg;
  reg spec_arrival_aged_reg;
  reg resolve_valid_reg;
  reg resolve_commit_reg;
  reg [`ADM_SEQ_W-1:0] resolve_seq_reg;

  // Beat decode
  wire beat = s_axis_tvalid && s_axis_tready;
  wire head_beat = beat && !s_axis_tlast;
  wire tail_beat = beat && s_axis_tlast && tail_expected_reg;
  wire lone_beat = beat && s_axis_tlast && !tail_expected_reg;
  wire break_beat = head_beat && tail_expected_reg;

  wire [GROUP_W-1:0] beat_group = s_axis_tdest[GROUP_W-1:0];
  wire beat_unrouted = {1'b0, s_axis_tdest} >= DEST_LIMIT;
  wire [`ADM_INSTR_W-1:0] beat_instr = s_axis_tdata[`ADM_HEAD_INSTR];
  wire beat_bad_instr = beat_instr > LAST_INSTR;
  wire beat_snapshot = s_axis_tdata[`ADM_HEAD_SNAPSHOT];

  // Group row for a head, with the event of this cycle forwarded because the
  // table only takes it at the end of the cycle. The two sequences of such an
  // event are taken from the event registers in the tail cycle instead,
  // which is safe because only a tail changes them. The expected sequence is
  // forwarded only after a commit. After a gap the group is STALE, and a
  // STALE group never compares against it.
  wire head_forward = event_valid_reg && (head_group_reg == beat_group);
  wire [`ADM_STATE_W-1:0] fetch_state;
  wire fetch_history;

  assign fetch_state   = head_forward ? event_state_reg : state_reg[beat_group];
  assign fetch_history = head_forward ? 1'b1 : history_reg[beat_group];

  wire [`ADM_SEQ_W-1:0] event_next_expected = event_seq_reg + 1'b1;

  wire spec_start = head_beat && !beat_snapshot && !beat_bad_instr && !beat_unrouted &&
                    (fetch_state == `ADM_STATE_LIVE) && !(break_beat && head_spec_reg);

  // Tail fields
  wire [`ADM_SEQ_W-1:0] tail_seq = s_axis_tdata[`ADM_TAIL_SEQ];
  wire tail_error = s_axis_tdata[`ADM_TAIL_ERROR];
  wire snapshot_start = head_snapshot_reg && s_axis_tdata[`ADM_TAIL_SNAP_START];
  wire snapshot_end = head_snapshot_reg && s_axis_tdata[`ADM_TAIL_SNAP_END];
  wire framing_bad = (s_axis_tdest != head_dest_reg) || head_bad_instr_reg;

  // Serial sequence compare
  wire [`ADM_SEQ_W-1:0] group_expected = head_forward_commit_reg ? event_expected_reg
                                                                 : head_expected_reg;
  wire [`ADM_SEQ_W-1:0] group_last_event = head_forward_reg ? event_seq_reg : head_last_event_reg;
  wire in_sequence = tail_seq == group_expected;
  wire after_last_event = (tail_seq != group_last_event) && !seq_before(
      tail_seq, group_last_event
  );
  wire old_sequence = !after_last_event;
  wire snapshot_new = !head_history_reg || after_last_event;

  // Outcome of a tail
  reg tail_commit;
  reg tail_clear;
  reg tail_gap;
  reg tail_drop;
  reg [`ADM_CAUSE_W-1:0] tail_cause;
  reg [`ADM_STATE_W-1:0] tail_state;

  always @(*) begin
    tail_commit = 1'b0;
    tail_clear = 1'b0;
    tail_gap = 1'b0;
    tail_drop = 1'b0;
    tail_cause = `ADM_CAUSE_FRAMING;
    tail_state = head_state_reg;

    if (head_unrouted_reg) begin
      tail_drop  = 1'b1;
      tail_cause = `ADM_CAUSE_UNROUTED;
    end else if (framing_bad) begin
      tail_drop  = 1'b1;
      tail_cause = `ADM_CAUSE_FRAMING;
    end else if (tail_error) begin
      tail_drop  = 1'b1;
      tail_cause = `ADM_CAUSE_ERROR;
    end else if (snapshot_start) begin
      if (snapshot_new) begin
        tail_commit = 1'b1;
        tail_clear  = 1'b1;
        tail_state  = snapshot_end ? `ADM_STATE_LIVE : `ADM_STATE_SYNC;
      end else begin
        tail_drop  = 1'b1;
        tail_cause = `ADM_CAUSE_DUPLICATE;
      end
    end else if (head_state_reg == `ADM_STATE_STALE) begin
      tail_drop  = 1'b1;
      tail_cause = `ADM_CAUSE_STALE;
    end else if (in_sequence) begin
      tail_commit = 1'b1;
      if (snapshot_end) begin
        tail_state = `ADM_STATE_LIVE;
      end
    end else if (old_sequence) begin
      tail_drop  = 1'b1;
      tail_cause = `ADM_CAUSE_DUPLICATE;
    end else begin
      tail_gap   = 1'b1;
      tail_drop  = 1'b1;
      tail_cause = `ADM_CAUSE_GAP;
      tail_state = `ADM_STATE_STALE;
    end
  end

  // Framing and head capture
  always @(posedge clk) begin
    if (rst) begin
      tail_expected_reg <= 1'b0;
      head_dest_reg <= {`ADM_AXIS_DEST_W{1'b0}};
      head_group_reg <= {GROUP_W{1'b0}};
      head_unrouted_reg <= 1'b0;
      head_bad_instr_reg <= 1'b0;
      head_snapshot_reg <= 1'b0;
      head_spec_reg <= 1'b0;
      head_entry_reg <= {`ADM_ENTRY_W{1'b0}};
      head_price_reg <= {`ADM_PRICE_W{1'b0}};
      head_qty_reg <= {`ADM_QTY_W{1'b0}};
      head_arrival_reg <= {`ADM_TIME_W{1'b0}};
      head_state_reg <= `ADM_STATE_STALE;
      head_history_reg <= 1'b0;
      head_expected_reg <= {`ADM_SEQ_W{1'b0}};
      head_last_event_reg <= {`ADM_SEQ_W{1'b0}};
      head_forward_reg <= 1'b0;
      head_forward_commit_reg <= 1'b0;
    end else if (head_beat) begin
      tail_expected_reg <= 1'b1;
      head_dest_reg <= s_axis_tdest;
      head_group_reg <= beat_group;
      head_unrouted_reg <= beat_unrouted;
      head_bad_instr_reg <= beat_bad_instr;
      head_snapshot_reg <= beat_snapshot;
      head_spec_reg <= spec_start;
      head_entry_reg <= {beat_instr, s_axis_tdata[`ADM_HEAD_SIDE]};
      head_price_reg <= s_axis_tdata[`ADM_HEAD_PRICE];
      head_qty_reg <= s_axis_tdata[`ADM_HEAD_QTY];
      head_arrival_reg <= timestamp;
      head_state_reg <= fetch_state;
      head_history_reg <= fetch_history;
      head_expected_reg <= expected_reg[beat_group];
      head_last_event_reg <= last_event_reg[beat_group];
      head_forward_reg <= head_forward;
      head_forward_commit_reg <= head_forward && commit_valid_reg;
    end else if (tail_beat) begin
      tail_expected_reg <= 1'b0;
      head_spec_reg <= 1'b0;
    end
  end

  // Commit, event and drop outputs
  always @(posedge clk) begin
    if (rst) begin
      commit_valid_reg <= 1'b0;
      commit_clear_reg <= 1'b0;
      event_valid_reg <= 1'b0;
      event_seq_reg <= {`ADM_SEQ_W{1'b0}};
      event_state_reg <= `ADM_STATE_STALE;
      event_expected_reg <= {`ADM_SEQ_W{1'b0}};
      drop_valid_reg <= 1'b0;
      drop_group_reg <= {GROUP_W{1'b0}};
      drop_cause_reg <= `ADM_CAUSE_FRAMING;
    end else begin
      commit_valid_reg <= tail_beat && tail_commit;
      commit_clear_reg <= tail_beat && tail_clear;
      event_valid_reg  <= tail_beat && (tail_commit || tail_gap);
      drop_valid_reg   <= (tail_beat && tail_drop) || break_beat || lone_beat;

      if (tail_beat) begin
        event_seq_reg   <= tail_seq;
        event_state_reg <= tail_state;
      end
      event_expected_reg <= event_next_expected;

      if (tail_beat) begin
        drop_group_reg <= head_group_reg;
        drop_cause_reg <= tail_cause;
      end else if (break_beat) begin
        drop_group_reg <= head_group_reg;
        drop_cause_reg <= head_unrouted_reg ? `ADM_CAUSE_UNROUTED : `ADM_CAUSE_FRAMING;
      end else if (lone_beat) begin
        drop_group_reg <= beat_group;
        drop_cause_reg <= beat_unrouted ? `ADM_CAUSE_UNROUTED : `ADM_CAUSE_FRAMING;
      end
    end
  end

  // Table update at the end of the event cycle, so lookups see an event only
  // from the cycle after it is signalled
  always @(posedge clk) begin
    if (rst) begin
      history_reg <= {GROUPS{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        state_reg[g] <= `ADM_STATE_STALE;
        expected_reg[g] <= {`ADM_SEQ_W{1'b0}};
        last_commit_reg[g] <= {`ADM_SEQ_W{1'b0}};
        last_event_reg[g] <= {`ADM_SEQ_W{1'b0}};
      end
    end else if (event_valid_reg) begin
      history_reg[head_group_reg] <= 1'b1;
      state_reg[head_group_reg] <= event_state_reg;
      last_event_reg[head_group_reg] <= event_seq_reg;
      expected_reg[head_group_reg] <= event_next_expected;
      if (commit_valid_reg) begin
        last_commit_reg[head_group_reg] <= event_seq_reg;
      end
    end
  end

  // Speculation open and resolve
  always @(posedge clk) begin
    if (rst) begin
      spec_open_reg <= 1'b0;
      spec_group_reg <= {GROUP_W{1'b0}};
      spec_id_reg <= {`ADM_SPEC_ID_W{1'b0}};
      spec_entry_reg <= {`ADM_ENTRY_W{1'b0}};
      spec_price_reg <= {`ADM_PRICE_W{1'b0}};
      spec_qty_reg <= {`ADM_QTY_W{1'b0}};
      spec_arrival_reg <= {`ADM_TIME_W{1'b0}};
      resolve_valid_reg <= 1'b0;
      resolve_commit_reg <= 1'b0;
      resolve_seq_reg <= {`ADM_SEQ_W{1'b0}};
    end else begin
      if (spec_start) begin
        spec_open_reg <= 1'b1;
        spec_group_reg <= beat_group;
        spec_id_reg <= spec_id_reg + 1'b1;
        spec_entry_reg <= {beat_instr, s_axis_tdata[`ADM_HEAD_SIDE]};
        spec_price_reg <= s_axis_tdata[`ADM_HEAD_PRICE];
        spec_qty_reg <= s_axis_tdata[`ADM_HEAD_QTY];
        spec_arrival_reg <= timestamp;
      end else if (resolve_valid_reg) begin
        spec_open_reg <= 1'b0;
      end

      resolve_valid_reg  <= (tail_beat || break_beat) && head_spec_reg;
      resolve_commit_reg <= tail_beat && tail_commit;
      if (tail_beat) begin
        resolve_seq_reg <= tail_seq;
      end
    end
  end

  // Arrival ageing. A head and a speculation stamp the present cycle, which
  // is never aged.
  always @(posedge clk) begin
    if (rst) begin
      head_arrival_aged_reg <= 1'b0;
      spec_arrival_aged_reg <= 1'b0;
    end else begin
      head_arrival_aged_reg <= !head_beat && adm_arrival_aged(
          head_arrival_aged_reg, head_arrival_reg, timestamp
      );
      spec_arrival_aged_reg <= !spec_start && adm_arrival_aged(
          spec_arrival_aged_reg, spec_arrival_reg, timestamp
      );
    end
  end

  // Lookups
  assign launch_lookup_state = state_reg[launch_lookup_group];
  assign launch_lookup_seq = last_event_reg[launch_lookup_group];
  assign status_lookup_state = state_reg[status_lookup_group];
  assign status_lookup_expected = expected_reg[status_lookup_group];
  assign status_lookup_last = last_commit_reg[status_lookup_group];

  // Outputs
  assign s_axis_tready = !rst;

  assign commit_valid = commit_valid_reg;
  assign commit_group = head_group_reg;
  assign commit_entry = head_entry_reg;
  assign commit_price = head_price_reg;
  assign commit_qty = head_qty_reg;
  assign commit_clear = commit_clear_reg;

  assign event_valid = event_valid_reg;
  assign event_group = head_group_reg;
  assign event_arrival = head_arrival_reg;
  assign event_arrival_aged = head_arrival_aged_reg;

  assign drop_valid = drop_valid_reg;
  assign drop_group = drop_group_reg;
  assign drop_cause = drop_cause_reg;

  assign spec_open = spec_open_reg;
  assign spec_group = spec_group_reg;
  assign spec_id = spec_id_reg;
  assign spec_entry = spec_entry_reg;
  assign spec_price = spec_price_reg;
  assign spec_qty = spec_qty_reg;
  assign spec_arrival = spec_arrival_reg;
  assign spec_arrival_aged = spec_arrival_aged_reg;
  assign resolve_valid = resolve_valid_reg;
  assign resolve_id = spec_id_reg;
  assign resolve_commit = resolve_commit_reg;
  assign resolve_seq = resolve_seq_reg;

endmodule
