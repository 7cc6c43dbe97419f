// Top table and top-of-book publisher
//
// The level stage writes each book side's new best into the top table and we
// mark the side dirty while its group is LIVE and enabled. In a write cycle we
// choose a group round robin and latch its work, and in the read cycle we pick
// its gap, next snapshot entry or next dirty side, read the top table and take
// the sequence. The beats are formed when the read returns and wait in a
// two-update output buffer, so a stalled m_axis_tob only leaves work in the
// dirty bits.
`include "adm_book_defs.vh"

module adm_book_publish #(
    parameter GROUPS = 16
) (
    input wire clk,
    input wire rst,
    input wire slot_phase,

    // Top table writes and events from the level stage
    input wire top_valid,
    input wire [`BOOK_GROUP_W-1:0] top_group,
    input wire [`BOOK_ENTRY_W-1:0] top_entry,
    // Reduced sizes need fewer row bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOOK_SIDE_W-1:0] top_side_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BOOK_PRICE_W-1:0] top_price,
    input wire [`BOOK_QTY_W-1:0] top_qty,
    input wire top_present,
    input wire event_valid,
    input wire [`BOOK_GROUP_W-1:0] event_group,
    input wire [`BOOK_EVENT_W-1:0] event_kind,

    // Top-of-book updates
    output wire m_axis_tob_tvalid,
    input wire m_axis_tob_tready,
    output wire [`BOOK_TOB_DATA_W-1:0] m_axis_tob_tdata,
    output wire m_axis_tob_tlast,
    output wire [`BOOK_TOB_DEST_W-1:0] m_axis_tob_tdest,

    // Registers
    input wire [GROUPS-1:0] publish_enable,
    input wire republish_valid,
    input wire [GROUPS-1:0] republish_mask,
    input wire seq_write_valid,
    input wire [`BOOK_GROUP_W-1:0] seq_write_group,
    input wire [`BOOK_SEQ_W-1:0] seq_write_value,
    output wire [GROUPS*`BOOK_SEQ_W-1:0] out_seq
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam ENTRIES = `BOOK_ENTRIES;
  localparam ENTRY_W = `BOOK_ENTRY_W;
  localparam SEQ_W = `BOOK_SEQ_W;
  localparam STATE_W = `BOOK_STATE_W;
  localparam DATA_W = `BOOK_TOB_DATA_W;
  localparam SIDES = GROUPS * ENTRIES;
  localparam ADDR_W = $clog2(SIDES);
  localparam [ENTRY_W-1:0] LAST_ENTRY = ENTRIES - 1;
  localparam integer LAST_GROUP = GROUPS - 1;
  localparam [ADDR_W-1:0] ROW_STEP = ENTRIES;

  // Updates picked and not yet sent, at most two
  localparam OUTSTANDING_W = 2;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 2;

  // Lowest set bit, by doubling steps so that no chain is built
  function automatic [ENTRIES-1:0] lowest_entry;
    input [ENTRIES-1:0] bits;
    reg [ENTRIES-1:0] fill;
    integer step;
    begin
      fill = bits;
      for (step = 1; step < ENTRIES; step = step * 2) begin
        fill = fill | (fill << step);
      end
      lowest_entry = bits & ~(fill << 1);
    end
  endfunction

  function automatic [GROUPS-1:0] lowest_group;
    input [GROUPS-1:0] bits;
    reg [GROUPS-1:0] fill;
    integer step;
    begin
      fill = bits;
      for (step = 1; step < GROUPS; step = step * 2) begin
        fill = fill | (fill << step);
      end
      lowest_group = bits & ~(fill << 1);
    end
  endfunction

  function automatic [ENTRY_W-1:0] encode_entry;
    input [ENTRIES-1:0] onehot;
    integer i;
    begin
      encode_entry = {ENTRY_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (onehot[i]) begin
          encode_entry = encode_entry | i[ENTRY_W-1:0];
        end
      end
    end
  endfunction

  function automatic [GROUP_W-1:0] encode_group;
    input [GROUPS-1:0] onehot;
    integer i;
    begin
      encode_group = {GROUP_W{1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        if (onehot[i]) begin
          encode_group = encode_group | i[GROUP_W-1:0];
        end
      end
    end
  endfunction

  // Per-group state
  reg [GROUPS*STATE_W-1:0] view_reg;
  reg [GROUPS*STATE_W-1:0] view_next;
  reg [GROUPS*SEQ_W-1:0] out_seq_reg;
  reg [GROUPS*SEQ_W-1:0] out_seq_next;
  reg [GROUPS-1:0] gap_reg;
  reg [GROUPS-1:0] gap_next;
  reg [GROUPS-1:0] snap_active_reg;
  reg [GROUPS-1:0] snap_active_next;
  reg [GROUPS*ENTRY_W-1:0] snap_entry_reg;
  reg [GROUPS*ENTRY_W-1:0] snap_entry_next;
  reg [GROUPS*ENTRY_W-1:0] last_entry_reg;
  reg [GROUPS*ENTRY_W-1:0] last_entry_next;
  reg [GROUPS-1:0] enable_seen_reg;
  reg [GROUPS-1:0] work_reg;
  reg [GROUPS-1:0] work_next;
  reg [GROUP_W-1:0] last_served_reg;

  // Per-side state, indexed group * 42 + entry
  reg [SIDES-1:0] dirty_reg;
  reg [SIDES-1:0] dirty_next;
  reg [SIDES-1:0] present_reg;
  reg [SIDES-1:0] present_next;

  // Group choice, latched in the write cycle for the pick
  reg a_valid_reg;
  reg [GROUP_W-1:0] a_group_reg;
  reg [GROUPS-1:0] a_onehot_reg;
  reg a_gap_reg;
  reg a_snap_reg;
  reg [ENTRY_W-1:0] a_snap_entry_reg;
  reg [ENTRIES-1:0] a_dirty_reg;
  reg [ENTRIES-1:0] a_after_reg;
  reg [ENTRIES-1:0] a_present_reg;
  reg [ADDR_W-1:0] a_base_reg;
  reg [SEQ_W-1:0] a_seq_reg;

  // Picked update, waiting for the top table word
  reg p_valid_reg;
  reg [GROUP_W-1:0] p_group_reg;
  reg [ENTRY_W-1:0] p_entry_reg;
  reg p_gap_reg;
  reg p_snap_reg;
  reg p_present_reg;
  reg [SEQ_W-1:0] p_seq_reg;

  // Output buffer
  reg m_valid_reg;
  reg m_last_reg;
  reg [DATA_W-1:0] m_data_reg;
  reg [GROUP_W-1:0] m_dest_reg;
  reg [DATA_W-1:0] tail_data_reg;
  reg spare_valid_reg;
  reg [DATA_W-1:0] spare_head_reg;
  reg [DATA_W-1:0] spare_tail_reg;
  reg [GROUP_W-1:0] spare_dest_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;

  // Decoded requests
  wire top_write = top_valid;
  wire [`BOOK_TOP_W-1:0] top_word;
  wire [`BOOK_TOP_W-1:0] top_rd_data;
  wire [ADDR_W-1:0] top_addr = top_side_index[ADDR_W-1:0];
  wire event_clear = event_valid && (event_kind == `BOOK_EVENT_CLEAR);
  wire event_live = event_valid && (event_kind == `BOOK_EVENT_LIVE);
  wire event_stale = event_valid && (event_kind == `BOOK_EVENT_STALE);
  wire [GROUPS-1:0] enable_rise = publish_enable & ~enable_seen_reg;

  assign top_word[`BOOK_TOP_PRICE] = top_price;
  assign top_word[`BOOK_TOP_QTY]   = top_qty;

  // Pick, read cycle
  // Gap first, then the next snapshot entry, then the first dirty side after
  // the last one sent, wrapping to the lowest.
  wire [ENTRIES-1:0] dirty_after = a_dirty_reg & a_after_reg;
  wire [ENTRIES-1:0] dirty_after_first = lowest_entry(dirty_after);
  wire [ENTRIES-1:0] dirty_first = lowest_entry(a_dirty_reg);
  wire [ENTRIES-1:0] dirty_onehot = (|dirty_after) ? dirty_after_first : dirty_first;
  reg [ENTRIES-1:0] snap_onehot;
  reg [ENTRIES-1:0] pick_onehot;
  wire pick_has_work = a_gap_reg || a_snap_reg || (|a_dirty_reg);
  wire pick_room = outstanding_reg < OUTSTANDING_MAX;
  wire pick_fire = a_valid_reg && !slot_phase && pick_has_work && pick_room &&
      (|(publish_enable & a_onehot_reg));
  wire [ENTRY_W-1:0] pick_entry = encode_entry(pick_onehot);
  wire pick_present = |(pick_onehot & a_present_reg);
  wire [SEQ_W-1:0] pick_seq = a_seq_reg + (a_gap_reg ? 32'd2 : 32'd1);
  wire pick_read = pick_fire && !a_gap_reg;
  wire [ADDR_W-1:0] pick_addr = a_base_reg + {{(ADDR_W - ENTRY_W) {1'b0}}, pick_entry};

  always @* begin : pick_select
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      snap_onehot[e] = (a_snap_entry_reg == e[ENTRY_W-1:0]);
    end
    if (a_gap_reg) begin
      pick_onehot = {ENTRIES{1'b0}};
    end else if (a_snap_reg) begin
      pick_onehot = snap_onehot;
    end else begin
      pick_onehot = dirty_onehot;
    end
  end

  // Top table
  // Writes come only in write cycles and reads only in read cycles, so the
  // port is never asked for both.
  adm_book_ram #(
      .WIDTH(`BOOK_TOP_W),
      .DEPTH(SIDES)
  ) u_top_table (
      .clk(clk),
      .en(top_write || pick_read),
      .we(top_write),
      .addr(top_write ? top_addr : pick_addr),
      .wr_data(top_word),
      .rd_data(top_rd_data)
  );

  // Fresh snapshots. A rising enable or a republish restarts a group that is
  // LIVE once this cycle's event has applied. Both update blocks use it, so it
  // is worked out here from the event alone.
  reg [GROUPS-1:0] restart;

  always @* begin : restart_scan
    integer g;
    reg [STATE_W-1:0] view;
    for (g = 0; g < GROUPS; g = g + 1) begin
      view = view_reg[g*STATE_W+:STATE_W];
      if (event_valid && (event_group == g[GROUP_W-1:0])) begin
        if (event_kind == `BOOK_EVENT_CLEAR) begin
          view = `BOOK_STATE_SYNC;
        end else if (event_kind == `BOOK_EVENT_LIVE) begin
          view = `BOOK_STATE_LIVE;
        end else if (event_kind == `BOOK_EVENT_STALE) begin
          view = `BOOK_STATE_STALE;
        end
      end
      restart[g] = publish_enable[g] && (view == `BOOK_STATE_LIVE) &&
          (enable_rise[g] || (republish_valid && republish_mask[g]));
    end
  end

  // Per-side next state: top write, then pick, then event, then registers
  always @* begin : side_update
    integer g;
    integer e;
    dirty_next   = dirty_reg;
    present_next = present_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (top_write && (top_group == g[GROUP_W-1:0]) && (top_entry == e[ENTRY_W-1:0])) begin
          present_next[g*ENTRIES+e] = top_present;
          if ((view_reg[g*STATE_W+:STATE_W] == `BOOK_STATE_LIVE) && publish_enable[g]) begin
            dirty_next[g*ENTRIES+e] = 1'b1;
          end
        end
        if (pick_fire && (a_group_reg == g[GROUP_W-1:0]) && pick_onehot[e]) begin
          dirty_next[g*ENTRIES+e] = 1'b0;
        end
        if (event_valid && (event_group == g[GROUP_W-1:0])) begin
          dirty_next[g*ENTRIES+e] = 1'b0;
        end
        if (event_clear && (event_group == g[GROUP_W-1:0])) begin
          present_next[g*ENTRIES+e] = 1'b0;
        end
        if (restart[g] || !publish_enable[g]) begin
          dirty_next[g*ENTRIES+e] = 1'b0;
        end
      end
    end
  end

  // Per-group next state, in the same order, then register writes
  always @* begin : group_update
    integer g;
    reg [STATE_W-1:0] view;
    reg group_event;
    reg group_pick;
    view_next = view_reg;
    out_seq_next = out_seq_reg;
    gap_next = gap_reg;
    snap_active_next = snap_active_reg;
    snap_entry_next = snap_entry_reg;
    last_entry_next = last_entry_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      view = view_reg[g*STATE_W+:STATE_W];
      group_pick = pick_fire && (a_group_reg == g[GROUP_W-1:0]);
      group_event = event_valid && (event_group == g[GROUP_W-1:0]);

      // Pick
      if (group_pick) begin
        out_seq_next[g*SEQ_W+:SEQ_W] = pick_seq;
        if (a_gap_reg) begin
          gap_next[g] = 1'b0;
        end else begin
          last_entry_next[g*ENTRY_W+:ENTRY_W] = pick_entry;
        end
        if (!a_gap_reg && a_snap_reg) begin
          snap_entry_next[g*ENTRY_W+:ENTRY_W] = a_snap_entry_reg + 1'b1;
          if (a_snap_entry_reg == LAST_ENTRY) begin
            snap_active_next[g] = 1'b0;
          end
        end
      end

      // Event. A clear of a LIVE view takes away the book the engine quotes
      // from, so it sends a gap. A gap already waiting is kept.
      if (group_event && event_clear) begin
        view_next[g*STATE_W+:STATE_W] = `BOOK_STATE_SYNC;
        snap_active_next[g] = 1'b0;
        if (view == `BOOK_STATE_LIVE) begin
          gap_next[g] = 1'b1;
        end
      end
      if (group_event && event_live) begin
        view_next[g*STATE_W+:STATE_W] = `BOOK_STATE_LIVE;
        snap_active_next[g] = 1'b1;
        snap_entry_next[g*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end
      if (group_event && event_stale) begin
        view_next[g*STATE_W+:STATE_W] = `BOOK_STATE_STALE;
        if (view != `BOOK_STATE_STALE) begin
          gap_next[g] = 1'b1;
          snap_active_next[g] = 1'b0;
        end
      end

      // Registers
      if (enable_rise[g] && (view_next[g*STATE_W+:STATE_W] != `BOOK_STATE_LIVE)) begin
        gap_next[g] = 1'b1;
      end
      if (restart[g]) begin
        snap_active_next[g] = 1'b1;
        snap_entry_next[g*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end
      if (seq_write_valid && (seq_write_group == g[GROUP_W-1:0])) begin
        out_seq_next[g*SEQ_W+:SEQ_W] = seq_write_value;
      end
      if (!publish_enable[g]) begin
        gap_next[g] = 1'b0;
        snap_active_next[g] = 1'b0;
      end

      work_next[g] = gap_next[g] || snap_active_next[g] || (|dirty_next[g*ENTRIES+:ENTRIES]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      view_reg <= {GROUPS{`BOOK_STATE_STALE}};
      out_seq_reg <= {(GROUPS * SEQ_W) {1'b0}};
      gap_reg <= {GROUPS{1'b0}};
      snap_active_reg <= {GROUPS{1'b0}};
      snap_entry_reg <= {(GROUPS * ENTRY_W) {1'b0}};
      last_entry_reg <= {GROUPS{LAST_ENTRY}};
      enable_seen_reg <= {GROUPS{1'b0}};
      work_reg <= {GROUPS{1'b0}};
      dirty_reg <= {SIDES{1'b0}};
      present_reg <= {SIDES{1'b0}};
    end else begin
      view_reg <= view_next;
      out_seq_reg <= out_seq_next;
      gap_reg <= gap_next;
      snap_active_reg <= snap_active_next;
      snap_entry_reg <= snap_entry_next;
      last_entry_reg <= last_entry_next;
      enable_seen_reg <= publish_enable;
      work_reg <= work_next;
      dirty_reg <= dirty_next;
      present_reg <= present_next;
    end
  end

  // Group choice, write cycle
  // The latched work is taken from the next state, so it already holds this
  // cycle's top write, event and register writes. Nothing changes it again
  // before the pick, which comes ahead of the read cycle's own changes.
  reg [GROUPS-1:0] served_and_below;
  wire [GROUPS-1:0] work_after = work_reg & ~served_and_below;
  wire [GROUPS-1:0] work_after_first = lowest_group(work_after);
  wire [GROUPS-1:0] work_first = lowest_group(work_reg);
  wire [GROUPS-1:0] choice_onehot = (|work_after) ? work_after_first : work_first;
  wire choose = slot_phase && (|work_reg);

  reg [ENTRIES-1:0] choice_dirty;
  reg [ENTRIES-1:0] choice_present;
  reg [ENTRIES-1:0] choice_after;
  reg [ENTRY_W-1:0] choice_last;
  reg [ENTRY_W-1:0] choice_snap_entry;
  reg choice_gap;
  reg choice_snap;
  reg [ADDR_W-1:0] choice_base;
  reg [SEQ_W-1:0] choice_seq;

  always @* begin : served_scan
    integer g;
    for (g = 0; g < GROUPS; g = g + 1) begin
      served_and_below[g] = (g[GROUP_W-1:0] <= last_served_reg);
    end
  end

  always @* begin : choice_mux
    integer g;
    integer e;
    reg [ADDR_W-1:0] base;
    choice_dirty = {ENTRIES{1'b0}};
    choice_present = {ENTRIES{1'b0}};
    choice_last = {ENTRY_W{1'b0}};
    choice_snap_entry = {ENTRY_W{1'b0}};
    choice_gap = 1'b0;
    choice_snap = 1'b0;
    choice_base = {ADDR_W{1'b0}};
    choice_seq = {SEQ_W{1'b0}};
    base = {ADDR_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (choice_onehot[g]) begin
        choice_dirty = choice_dirty | dirty_next[g*ENTRIES+:ENTRIES];
        choice_present = choice_present | present_next[g*ENTRIES+:ENTRIES];
        choice_last = choice_last | last_entry_next[g*ENTRY_W+:ENTRY_W];
        choice_snap_entry = choice_snap_entry | snap_entry_next[g*ENTRY_W+:ENTRY_W];
        choice_gap = choice_gap | gap_next[g];
        choice_snap = choice_snap | snap_active_next[g];
        choice_base = choice_base | base;
        choice_seq = choice_seq | out_seq_next[g*SEQ_W+:SEQ_W];
      end
      base = base + ROW_STEP;
    end
    for (e = 0; e < ENTRIES; e = e + 1) begin
      choice_after[e] = (e[ENTRY_W-1:0] > choice_last);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      last_served_reg <= LAST_GROUP[GROUP_W-1:0];
    end else begin
      a_valid_reg <= choose;
      if (pick_fire) begin
        last_served_reg <= a_group_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (choose) begin
      a_group_reg <= encode_group(choice_onehot);
      a_onehot_reg <= choice_onehot;
      a_gap_reg <= choice_gap;
      a_snap_reg <= choice_snap;
      a_snap_entry_reg <= choice_snap_entry;
      a_dirty_reg <= choice_dirty;
      a_after_reg <= choice_after;
      a_present_reg <= choice_present;
      a_base_reg <= choice_base;
      a_seq_reg <= choice_seq;
    end
  end

  // Picked update
  always @(posedge clk) begin
    if (rst) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= pick_fire;
    end
  end

  always @(posedge clk) begin
    if (pick_fire) begin
      p_group_reg <= a_group_reg;
      p_entry_reg <= pick_entry;
      p_gap_reg <= a_gap_reg;
      p_snap_reg <= a_snap_reg && !a_gap_reg;
      p_present_reg <= pick_present;
      p_seq_reg <= pick_seq;
    end
  end

  // Beats
  reg [DATA_W-1:0] form_head;
  reg [DATA_W-1:0] form_tail;

  always @* begin
    form_head = {DATA_W{1'b0}};
    form_tail = {DATA_W{1'b0}};
    if (!p_gap_reg && p_present_reg) begin
      form_head[`BOOK_TOB_PRICE] = top_rd_data[`BOOK_TOP_PRICE];
      form_head[`BOOK_TOB_QTY]   = top_rd_data[`BOOK_TOP_QTY];
    end
    form_head[`BOOK_TOB_INSTR] = p_entry_reg[ENTRY_W-1:1];
    form_head[`BOOK_TOB_SIDE] = p_entry_reg[0];
    form_head[`BOOK_TOB_SNAPSHOT] = p_snap_reg;
    form_tail[`BOOK_TOB_SEQ] = p_seq_reg;
    form_tail[`BOOK_TOB_START] = p_snap_reg && (p_entry_reg == {ENTRY_W{1'b0}});
    form_tail[`BOOK_TOB_END] = p_snap_reg && (p_entry_reg == LAST_ENTRY);
  end

  // Output buffer
  // The beat register sends the head and then the tail of one update, and a
  // spare register holds a second update formed while the first is stalled.
  // A pick needs fewer than two updates outstanding, so the spare never
  // overflows.
  wire beat_done = m_valid_reg && m_axis_tob_tready;
  wire tail_done = beat_done && m_last_reg;
  wire pair_free = !m_valid_reg || tail_done;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      spare_valid_reg <= 1'b0;
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, pick_fire} -
          {{(OUTSTANDING_W - 1) {1'b0}}, tail_done};
      if (pair_free) begin
        m_valid_reg <= spare_valid_reg || p_valid_reg;
        spare_valid_reg <= spare_valid_reg && p_valid_reg;
      end else begin
        spare_valid_reg <= spare_valid_reg || p_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (pair_free && spare_valid_reg) begin
      m_last_reg <= 1'b0;
      m_data_reg <= spare_head_reg;
      m_dest_reg <= spare_dest_reg;
      tail_data_reg <= spare_tail_reg;
    end else if (pair_free && p_valid_reg) begin
      m_last_reg <= 1'b0;
      m_data_reg <= form_head;
      m_dest_reg <= p_group_reg;
      tail_data_reg <= form_tail;
    end else if (beat_done) begin
      m_last_reg <= 1'b1;
      m_data_reg <= tail_data_reg;
    end
    if (p_valid_reg && !(pair_free && !spare_valid_reg)) begin
      spare_head_reg <= form_head;
      spare_tail_reg <= form_tail;
      spare_dest_reg <= p_group_reg;
    end
  end

  // Outputs
  assign m_axis_tob_tvalid = m_valid_reg && !rst;
  assign m_axis_tob_tdata = m_data_reg;
  assign m_axis_tob_tlast = m_last_reg;
  assign m_axis_tob_tdest = m_dest_reg;
  assign out_seq = out_seq_reg;

endmodule
