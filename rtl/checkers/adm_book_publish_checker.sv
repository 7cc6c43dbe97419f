// Bound assertions for adm_book_publish
`include "adm_book_defs.vh"

module adm_book_publish_checker #(
    parameter GROUPS = 16
) (
    input logic clk,
    input logic rst,
    input logic slot_phase,
    input logic top_valid,
    input logic [`BOOK_GROUP_W-1:0] top_group,
    input logic [`BOOK_ENTRY_W-1:0] top_entry,
    input logic [`BOOK_SIDE_W-1:0] top_side_index,
    input logic [`BOOK_PRICE_W-1:0] top_price,
    input logic [`BOOK_QTY_W-1:0] top_qty,
    input logic top_present,
    input logic event_valid,
    input logic [`BOOK_GROUP_W-1:0] event_group,
    input logic [`BOOK_EVENT_W-1:0] event_kind,
    input logic m_axis_tob_tvalid,
    input logic m_axis_tob_tready,
    input logic [`BOOK_TOB_DATA_W-1:0] m_axis_tob_tdata,
    input logic m_axis_tob_tlast,
    input logic [`BOOK_TOB_DEST_W-1:0] m_axis_tob_tdest,
    input logic [GROUPS-1:0] publish_enable,
    input logic republish_valid,
    input logic [GROUPS-1:0] republish_mask,
    input logic seq_write_valid,
    input logic [`BOOK_GROUP_W-1:0] seq_write_group,
    input logic [`BOOK_SEQ_W-1:0] seq_write_value,
    input logic [GROUPS*`BOOK_ENTRIES-1:0] present_reg,
    input logic [GROUPS*`BOOK_ENTRIES-1:0] dirty_reg,
    input logic [GROUPS*`BOOK_STATE_W-1:0] view_reg,
    input logic [GROUPS-1:0] gap_reg,
    input logic [GROUPS-1:0] snap_active_reg,
    input logic [GROUPS*`BOOK_ENTRY_W-1:0] snap_entry_reg,
    input logic [GROUPS-1:0] work_reg,
    input logic pick_fire,
    input logic pick_read,
    input logic top_write,
    input logic [`BOOK_GROUP_W-1:0] a_group_reg,
    input logic [`BOOK_ENTRY_W-1:0] pick_entry,
    input logic a_gap_reg,
    input logic a_snap_reg,
    input logic [`BOOK_SEQ_W-1:0] pick_seq,
    input logic [1:0] outstanding_reg,
    input logic p_valid_reg,
    input logic spare_valid_reg,
    input logic m_valid_reg
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam ENTRIES = `BOOK_ENTRIES;
  localparam ENTRY_W = `BOOK_ENTRY_W;
  localparam SEQ_W = `BOOK_SEQ_W;
  localparam SIDES = GROUPS * ENTRIES;
  localparam DATA_W = `BOOK_TOB_DATA_W;
  localparam PICKS = 4;
  localparam [ENTRY_W-1:0] LAST_ENTRY = ENTRIES - 1;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge, so that a one-cycle
  // reset driven just after the edge still disables the checks
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Enables as of the last edge, all clear after reset
  logic [GROUPS-1:0] enable_sampled;
  always_ff @(posedge clk) enable_sampled <= rst ? '0 : publish_enable;

  wire head_take = m_axis_tob_tvalid && m_axis_tob_tready && !m_axis_tob_tlast;
  wire tail_take = m_axis_tob_tvalid && m_axis_tob_tready && m_axis_tob_tlast;

  // Shadow of the top table and its present bits
  logic [`BOOK_TOP_W-1:0] shadow_word[SIDES];
  logic [SIDES-1:0] shadow_present;
  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_present <= '0;
    end else begin
      if (top_valid) begin
        shadow_present[top_side_index] <= top_present;
        shadow_word[top_side_index] <= {top_qty, top_price};
      end
      if (event_valid && (event_kind == `BOOK_EVENT_CLEAR)) begin
        for (int e = 0; e < ENTRIES; e++) begin
          shadow_present[int'(event_group)*ENTRIES+e] <= 1'b0;
        end
      end
    end
  end

  // Picks in flight, with the beats they must produce. The first pick of a
  // group after an OUT_SEQ write counts from the written value, and every
  // other pick from the update sent before it.
  logic [DATA_W-1:0] pick_head[PICKS];
  logic [DATA_W-1:0] pick_tail[PICKS];
  logic [GROUP_W-1:0] pick_group[PICKS];
  logic [PICKS-1:0] pick_rebased;
  logic [SEQ_W-1:0] pick_base[PICKS];
  logic [GROUPS-1:0] rebase_pending;
  logic [SEQ_W-1:0] rebase_value[GROUPS];
  logic [2:0] pick_count;
  logic [1:0] pick_rd;
  logic [1:0] pick_wr;
  logic [DATA_W-1:0] expect_head;
  logic [DATA_W-1:0] expect_tail;

  always_comb begin
    int side;
    side = int'(a_group_reg) * ENTRIES + int'(pick_entry);
    expect_head = '0;
    expect_tail = '0;
    if (!a_gap_reg) begin
      if (shadow_present[side]) begin
        expect_head[`BOOK_TOB_PRICE] = shadow_word[side][`BOOK_TOP_PRICE];
        expect_head[`BOOK_TOB_QTY]   = shadow_word[side][`BOOK_TOP_QTY];
      end
      expect_head[`BOOK_TOB_INSTR] = pick_entry[ENTRY_W-1:1];
      expect_head[`BOOK_TOB_SIDE] = pick_entry[0];
      expect_head[`BOOK_TOB_SNAPSHOT] = a_snap_reg;
      expect_tail[`BOOK_TOB_START] = a_snap_reg && (pick_entry == '0);
      expect_tail[`BOOK_TOB_END] = a_snap_reg && (pick_entry == LAST_ENTRY);
    end
    expect_tail[`BOOK_TOB_SEQ] = pick_seq;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pick_count <= '0;
      pick_rd <= '0;
      pick_wr <= '0;
      rebase_pending <= '0;
    end else begin
      if (pick_fire) begin
        pick_head[pick_wr] <= expect_head;
        pick_tail[pick_wr] <= expect_tail;
        pick_group[pick_wr] <= a_group_reg;
        pick_rebased[pick_wr] <= rebase_pending[a_group_reg];
        pick_base[pick_wr] <= rebase_value[a_group_reg];
        pick_wr <= pick_wr + 1'b1;
        rebase_pending[a_group_reg] <= 1'b0;
      end
      // A write in the cycle of a pick reaches only the picks after it
      if (seq_write_valid) begin
        rebase_pending[seq_write_group] <= 1'b1;
        rebase_value[seq_write_group]   <= seq_write_value;
      end
      if (tail_take) begin
        pick_rd <= pick_rd + 1'b1;
      end
      pick_count <= pick_count + 3'(pick_fire) - 3'(tail_take);
    end
  end

  // Output sequence kept apart from the design's, written after the pick
  logic [SEQ_W-1:0] seq_shadow[GROUPS];
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < GROUPS; g++) begin
        seq_shadow[g] <= '0;
      end
    end else begin
      if (pick_fire) begin
        seq_shadow[a_group_reg] <= seq_shadow[a_group_reg] + (a_gap_reg ? 32'd2 : 32'd1);
      end
      if (seq_write_valid) begin
        seq_shadow[seq_write_group] <= seq_write_value;
      end
    end
  end

  // Shadow of each group's output sequence
  logic [SEQ_W-1:0] sent_seq[GROUPS];
  logic [GROUPS-1:0] seq_known;
  logic [GROUPS-1:0] in_snapshot;
  logic [GROUPS-1:0] broken_snapshot;
  logic [ENTRY_W-1:0] snapshot_entry[GROUPS];
  logic [DATA_W-1:0] head_seen;

  wire [GROUP_W-1:0] tail_group = m_axis_tob_tdest;
  wire [SEQ_W-1:0] tail_seq = m_axis_tob_tdata[`BOOK_TOB_SEQ];
  wire gap_shape = (head_seen[61:0] == '0) && !head_seen[`BOOK_TOB_SNAPSHOT];
  wire [SEQ_W-1:0] last_seq = sent_seq[tail_group];
  wire old_step_ok = !seq_known[tail_group] || (tail_seq == last_seq + 1'b1) ||
      (gap_shape && (tail_seq == last_seq + 2'd2));
  wire [SEQ_W-1:0] tail_base = pick_base[pick_rd];
  wire rebase_step_ok = (tail_seq == tail_base + 1'b1) ||
      (gap_shape && (tail_seq == tail_base + 2'd2));
  wire seq_step_ok = pick_rebased[pick_rd] ? rebase_step_ok : old_step_ok;

  always_ff @(posedge clk) begin
    if (rst) begin
      seq_known <= '0;
      in_snapshot <= '0;
      broken_snapshot <= '0;
    end else begin
      if (head_take) begin
        head_seen <= m_axis_tob_tdata;
      end
      if (tail_take) begin
        sent_seq[tail_group]  <= tail_seq;
        seq_known[tail_group] <= 1'b1;
        if (head_seen[`BOOK_TOB_SNAPSHOT]) begin
          snapshot_entry[tail_group] <= {head_seen[`BOOK_TOB_INSTR], head_seen[`BOOK_TOB_SIDE]};
        end
      end
      // Updates picked before a disable still go out, and the group may then
      // resume with changes before its republish
      broken_snapshot <= broken_snapshot | ~publish_enable;
      if (tail_take) begin
        in_snapshot[tail_group] <= head_seen[`BOOK_TOB_SNAPSHOT] && !m_axis_tob_tdata[`BOOK_TOB_END];
        if (head_seen[`BOOK_TOB_SNAPSHOT] && m_axis_tob_tdata[`BOOK_TOB_START]) begin
          broken_snapshot[tail_group] <= !publish_enable[tail_group];
        end
      end
    end
  end

  // Expected view, present and dirty bits
  logic present_match;
  logic dirty_in_view;
  always_comb begin
    present_match = (present_reg == shadow_present);
    dirty_in_view = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      if ((|dirty_reg[g*ENTRIES+:ENTRIES]) &&
          ((view_reg[g*`BOOK_STATE_W+:`BOOK_STATE_W] != `BOOK_STATE_LIVE) || !enable_sampled[g])) begin
        dirty_in_view = 1'b0;
      end
    end
  end

  // Reset
  a_tvalid_low_in_reset :
  assert property (disable iff (1'b0) rst |-> !m_axis_tob_tvalid);
  a_reset_state :
  assert property (disable iff (1'b0)
                   rst |=> (present_reg == '0) && (dirty_reg == '0) && (gap_reg == '0) &&
                   (snap_active_reg == '0) && (outstanding_reg == '0) && !p_valid_reg);

  default disable iff (rst || rst_sampled);

  // Inputs and the RAM schedule
  a_top_in_write_cycle :
  assert property (top_valid |-> slot_phase);
  a_top_side_index :
  assert property (top_valid |->
                   int'(top_side_index) == int'(top_group) * ENTRIES + int'(top_entry));
  a_top_entry_range :
  assert property (top_valid |-> (top_entry <= LAST_ENTRY) && (int'(top_group) < GROUPS));
  a_event_group_range :
  assert property (event_valid |-> int'(event_group) < GROUPS);
  a_ram_read_cycle :
  assert property (pick_read |-> !slot_phase && !top_write);
  a_ram_write_cycle :
  assert property (top_write |-> slot_phase);
  a_pick_read_cycle :
  assert property (pick_fire |-> !slot_phase);
  a_pick_enabled :
  assert property (pick_fire |-> publish_enable[a_group_reg]);

  // Stream handshake
  a_stable_while_stalled :
  assert property (m_axis_tob_tvalid && !m_axis_tob_tready |=> m_axis_tob_tvalid && $stable(
      m_axis_tob_tdata
  ) && $stable(
      m_axis_tob_tlast
  ) && $stable(
      m_axis_tob_tdest
  ));
  a_tail_follows_head :
  assert property (head_take |=> m_axis_tob_tvalid && m_axis_tob_tlast &&
                   (m_axis_tob_tdest == $past(
      m_axis_tob_tdest
  )));
  a_head_after_tail :
  assert property (tail_take |=> !m_axis_tob_tvalid || !m_axis_tob_tlast);
  a_reserved_zero :
  assert property (m_axis_tob_tvalid |->
                   (m_axis_tob_tlast ? (m_axis_tob_tdata[63:34] == '0) : !m_axis_tob_tdata[63]));

  // Output buffer
  a_outstanding_range :
  assert property (outstanding_reg <= 2'd2);
  a_outstanding_count :
  assert property (3'(outstanding_reg) == pick_count);
  a_spare_no_overflow :
  assert property (!(p_valid_reg && spare_valid_reg));
  a_spare_behind_beat :
  assert property (spare_valid_reg |-> m_valid_reg);

  // Beats against the pick and the shadow table
  a_head_matches_pick :
  assert property (m_axis_tob_tvalid && !m_axis_tob_tlast |->
                   (pick_count != '0) && (m_axis_tob_tdata == pick_head[pick_rd]) &&
                   (m_axis_tob_tdest == pick_group[pick_rd]));
  a_tail_matches_pick :
  assert property (m_axis_tob_tvalid && m_axis_tob_tlast |->
                   (pick_count != '0) && (m_axis_tob_tdata == pick_tail[pick_rd]) &&
                   (m_axis_tob_tdest == pick_group[pick_rd]));

  // Sequences and snapshots, seen at the port
  a_pick_sequence :
  assert property (pick_fire |-> pick_seq == seq_shadow[a_group_reg] + (a_gap_reg ? 32'd2 : 32'd1));
  a_sequence_step :
  assert property (tail_take |-> seq_step_ok);
  a_start_on_entry_zero :
  assert property (tail_take && head_seen[`BOOK_TOB_SNAPSHOT] |->
                   m_axis_tob_tdata[`BOOK_TOB_START] ==
                   ({head_seen[`BOOK_TOB_INSTR], head_seen[`BOOK_TOB_SIDE]} == '0));
  a_end_on_last_entry :
  assert property (tail_take && head_seen[`BOOK_TOB_SNAPSHOT] |->
                   m_axis_tob_tdata[`BOOK_TOB_END] ==
                   ({head_seen[`BOOK_TOB_INSTR], head_seen[`BOOK_TOB_SIDE]} == LAST_ENTRY));
  a_snapshot_in_order :
  assert property (tail_take && head_seen[`BOOK_TOB_SNAPSHOT] &&
                   !m_axis_tob_tdata[`BOOK_TOB_START] |->
                   in_snapshot[tail_group] &&
                   ({head_seen[`BOOK_TOB_INSTR], head_seen[`BOOK_TOB_SIDE]} ==
                    snapshot_entry[tail_group] + 1'b1));
  a_snapshot_not_interleaved :
  assert property (tail_take && !head_seen[`BOOK_TOB_SNAPSHOT] && in_snapshot[tail_group] &&
                   !broken_snapshot[tail_group] |->
                   gap_shape && (m_axis_tob_tdata[33:32] == '0));
  a_flags_only_on_snapshot :
  assert property (tail_take && !head_seen[`BOOK_TOB_SNAPSHOT] |-> m_axis_tob_tdata[33:32] == '0);

  // Group state rules
  a_present_shadow :
  assert property (present_match);
  a_dirty_only_live_enabled :
  assert property (dirty_in_view);
  a_disabled_keeps_nothing :
  assert property (((gap_reg | snap_active_reg | work_reg) & ~enable_sampled) == '0);

  // Clears, enables and republishes. The view checked one cycle later is the
  // one after this cycle's event.
  logic [GROUPS-1:0] clear_of_live;
  logic [GROUPS-1:0] gap_kept;
  logic [GROUPS-1:0] enable_set;
  logic [GROUPS-1:0] republished;
  logic [GROUPS-1:0] view_live;
  logic [GROUPS-1:0] restarted;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      view_live[g] = view_reg[g*`BOOK_STATE_W+:`BOOK_STATE_W] == `BOOK_STATE_LIVE;
      clear_of_live[g] = event_valid && (event_kind == `BOOK_EVENT_CLEAR) &&
          (int'(event_group) == g) && view_live[g] && publish_enable[g];
      gap_kept[g] = gap_reg[g] && publish_enable[g] &&
          !(pick_fire && a_gap_reg && (int'(a_group_reg) == g));
      enable_set[g] = publish_enable[g] && !enable_sampled[g];
      republished[g] = republish_valid && republish_mask[g] && publish_enable[g];
      restarted[g] = snap_active_reg[g] && (snap_entry_reg[g*ENTRY_W+:ENTRY_W] == '0) &&
          (dirty_reg[g*ENTRIES+:ENTRIES] == '0);
    end
  end

  a_clear_of_live_sends_gap :
  assert property (clear_of_live != '0 |=> ($past(clear_of_live) & ~gap_reg) == '0);
  a_gap_kept_until_sent :
  assert property (gap_kept != '0 |=> ($past(gap_kept) & ~gap_reg) == '0);
  a_enable_of_live_snapshots :
  assert property (enable_set != '0 |=> ($past(enable_set) & view_live & ~restarted) == '0);
  a_enable_of_other_sends_gap :
  assert property (enable_set != '0 |=> ($past(enable_set) & ~view_live & ~gap_reg) == '0);
  a_republish_restarts :
  assert property (republished != '0 |=> ($past(republished) & view_live & ~restarted) == '0);

  // Idle latency, top write to head beat
  wire idle = (work_reg == '0) && (outstanding_reg == '0) && !m_axis_tob_tvalid;
  a_idle_latency :
  assert property (top_valid && idle && publish_enable[top_group] && !event_valid &&
                   (view_reg[top_group*`BOOK_STATE_W+:`BOOK_STATE_W] == `BOOK_STATE_LIVE) ##1
                   (!event_valid && !republish_valid && $stable(
      publish_enable
  )) [* 4] |=> m_axis_tob_tvalid && !m_axis_tob_tlast);

endmodule

bind adm_book_publish adm_book_publish_checker #(
    .GROUPS(GROUPS)
) u_adm_book_publish_checker (
    .clk(clk),
    .rst(rst),
    .slot_phase(slot_phase),
    .top_valid(top_valid),
    .top_group(top_group),
    .top_entry(top_entry),
    .top_side_index(top_side_index),
    .top_price(top_price),
    .top_qty(top_qty),
    .top_present(top_present),
    .event_valid(event_valid),
    .event_group(event_group),
    .event_kind(event_kind),
    .m_axis_tob_tvalid(m_axis_tob_tvalid),
    .m_axis_tob_tready(m_axis_tob_tready),
    .m_axis_tob_tdata(m_axis_tob_tdata),
    .m_axis_tob_tlast(m_axis_tob_tlast),
    .m_axis_tob_tdest(m_axis_tob_tdest),
    .publish_enable(publish_enable),
    .republish_valid(republish_valid),
    .republish_mask(republish_mask),
    .seq_write_valid(seq_write_valid),
    .seq_write_group(seq_write_group),
    .seq_write_value(seq_write_value),
    .present_reg(present_reg),
    .dirty_reg(dirty_reg),
    .view_reg(view_reg),
    .gap_reg(gap_reg),
    .snap_active_reg(snap_active_reg),
    .snap_entry_reg(snap_entry_reg),
    .work_reg(work_reg),
    .pick_fire(pick_fire),
    .pick_read(pick_read),
    .top_write(top_write),
    .a_group_reg(a_group_reg),
    .pick_entry(pick_entry),
    .a_gap_reg(a_gap_reg),
    .a_snap_reg(a_snap_reg),
    .pick_seq(pick_seq),
    .outstanding_reg(outstanding_reg),
    .p_valid_reg(p_valid_reg),
    .spare_valid_reg(spare_valid_reg),
    .m_valid_reg(m_valid_reg)
);
