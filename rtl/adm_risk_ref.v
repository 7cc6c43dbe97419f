// Reference feed receiver and reference table
//
// The receiver pairs each head beat of the update stream with its tail and
// registers the tail together with its group's sequence row. In the next cycle
// it validates the packet, runs the group's STALE/SYNC/LIVE state machine and
// writes the outcome to the group row, the quote valid bits and the price RAMs.
// Lookups from the read stage get the direct bid and ask of one instrument one
// cycle later, valid only while the group is LIVE.
`include "adm_risk_defs.vh"

module adm_risk_ref #(
    parameter GROUPS = 16
) (
    input wire clk,
    input wire rst,

    // Update stream
    input wire s_axis_ref_tvalid,
    output wire s_axis_ref_tready,
    // Bit 63 of a head and bits 63:35 of a tail are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RISK_REF_DATA_W-1:0] s_axis_ref_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axis_ref_tlast,
    input wire [`RISK_REF_DEST_W-1:0] s_axis_ref_tdest,

    // Lookup
    input wire lk_valid,
    input wire [`RISK_GROUP_FIELD_W-1:0] lk_group,
    input wire [`RISK_INSTR_W-1:0] lk_instr,
    output wire [`RISK_PRICE_W-1:0] lk_bid_price,
    output wire [`RISK_PRICE_W-1:0] lk_ask_price,
    output wire lk_bid_valid,
    output wire lk_ask_valid,

    // Group states and drops
    output wire [2*GROUPS-1:0] ref_state,
    output wire ref_drop_valid,
    output wire [`RISK_GROUP_FIELD_W-1:0] ref_drop_group
);

  localparam GROUP_W = `RISK_GROUP_FIELD_W;
  localparam ENTRY_W = `RISK_INSTR_W + 1;
  localparam ENTRIES = 2 * `RISK_INSTRUMENTS;
  localparam TABLE_DEPTH = GROUPS << `RISK_INSTR_W;
  localparam ADDR_W = $clog2(TABLE_DEPTH);
  localparam [GROUP_W:0] GROUP_LIMIT = GROUPS[GROUP_W:0];
  localparam [`RISK_SEQ_W-1:0] SEQ_NEXT = 1;

  integer g;

  // Group rows and quote valid bits
  reg [`RISK_REF_STATE_W-1:0] state_reg[0:GROUPS-1];
  reg [GROUPS-1:0] history_reg;
  reg [`RISK_SEQ_W-1:0] last_event_reg[0:GROUPS-1];
  reg [ENTRIES-1:0] quote_valid_reg[0:GROUPS-1];

  // Open packet
  reg tail_expected_reg;
  reg [GROUP_W-1:0] head_group_reg;
  reg head_unrouted_reg;
  reg head_bad_instr_reg;
  reg head_snapshot_reg;
  reg [`RISK_INSTR_W-1:0] head_instr_reg;
  reg head_side_reg;
  reg [`RISK_PRICE_W-1:0] head_price_reg;
  reg head_present_reg;

  // Registered tail and the group row fetched with it
  reg check_valid_reg;
  reg [`RISK_SEQ_W-1:0] check_seq_reg;
  reg check_framing_bad_reg;
  reg check_error_reg;
  reg check_start_reg;
  reg check_end_reg;
  reg [`RISK_REF_STATE_W-1:0] row_state_reg;
  reg row_history_reg;
  reg [`RISK_SEQ_W-1:0] row_last_event_reg;

  // Drops. We hold the drop of a broken packet or a lone tail for one cycle,
  // so every drop leaves two edges after its beat and two never meet.
  reg early_drop_reg;
  reg [GROUP_W-1:0] early_drop_group_reg;
  reg drop_valid_reg;
  reg [GROUP_W-1:0] drop_group_reg;

  // Lookup results
  reg lk_bid_valid_reg;
  reg lk_ask_valid_reg;

  // Beat decode
  wire beat = s_axis_ref_tvalid && !rst;
  wire head_beat = beat && !s_axis_ref_tlast;
  wire tail_beat = beat && s_axis_ref_tlast && tail_expected_reg;
  wire lone_beat = beat && s_axis_ref_tlast && !tail_expected_reg;
  wire break_beat = head_beat && tail_expected_reg;

  wire beat_unrouted = {1'b0, s_axis_ref_tdest} >= GROUP_LIMIT;
  wire [`RISK_INSTR_W-1:0] beat_instr = s_axis_ref_tdata[`RISK_HEAD_INSTR];

  // Row of the open packet's group
  reg [`RISK_REF_STATE_W-1:0] fetch_state;
  reg fetch_history;
  reg [`RISK_SEQ_W-1:0] fetch_last_event;

  always @(*) begin
    fetch_state = `RISK_REF_STALE;
    fetch_history = 1'b0;
    fetch_last_event = {`RISK_SEQ_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (head_group_reg == g[GROUP_W-1:0]) begin
        fetch_state = state_reg[g];
        fetch_history = history_reg[g];
        fetch_last_event = last_event_reg[g];
      end
    end
  end

  // Sequence compare in serial arithmetic
  wire [`RISK_SEQ_W-1:0] seq_distance = check_seq_reg - row_last_event_reg;
  wire in_sequence = seq_distance == SEQ_NEXT;
  wire after_last_event = (seq_distance != {`RISK_SEQ_W{1'b0}}) && !seq_distance[`RISK_SEQ_W-1];
  wire snapshot_new = !row_history_reg || after_last_event;

  // Outcome of a registered tail
  reg check_commit;
  reg check_gap;
  reg [`RISK_REF_STATE_W-1:0] check_state;

  always @(*) begin
    check_commit = 1'b0;
    check_gap = 1'b0;
    check_state = row_state_reg;

    if (head_unrouted_reg || check_framing_bad_reg || check_error_reg) begin
      check_commit = 1'b0;
    end else if (check_start_reg) begin
      if (snapshot_new) begin
        check_commit = 1'b1;
        check_state  = check_end_reg ? `RISK_REF_LIVE : `RISK_REF_SYNC;
      end
    end else if (row_state_reg == `RISK_REF_STALE) begin
      check_commit = 1'b0;
    end else if (in_sequence) begin
      check_commit = 1'b1;
      if (check_end_reg) begin
        check_state = `RISK_REF_LIVE;
      end
    end else if (after_last_event) begin
      check_gap   = 1'b1;
      check_state = `RISK_REF_STALE;
    end
  end

  wire commit = check_valid_reg && check_commit;
  wire clear = commit && check_start_reg;
  wire group_event = check_valid_reg && (check_commit || check_gap);
  wire check_drop = check_valid_reg && !check_commit && !head_unrouted_reg;

  // Framing and head capture
  always @(posedge clk) begin
    if (rst) begin
      tail_expected_reg <= 1'b0;
      head_group_reg <= {GROUP_W{1'b0}};
      head_unrouted_reg <= 1'b0;
      head_bad_instr_reg <= 1'b0;
      head_snapshot_reg <= 1'b0;
      head_instr_reg <= {`RISK_INSTR_W{1'b0}};
      head_side_reg <= 1'b0;
      head_price_reg <= {`RISK_PRICE_W{1'b0}};
      head_present_reg <= 1'b0;
    end else if (head_beat) begin
      tail_expected_reg <= 1'b1;
      head_group_reg <= s_axis_ref_tdest;
      head_unrouted_reg <= beat_unrouted;
      head_bad_instr_reg <= beat_instr > `RISK_INSTR_MAX;
      head_snapshot_reg <= s_axis_ref_tdata[`RISK_HEAD_SNAPSHOT];
      head_instr_reg <= beat_instr;
      head_side_reg <= s_axis_ref_tdata[`RISK_HEAD_SIDE];
      head_price_reg <= s_axis_ref_tdata[`RISK_HEAD_PRICE];
      head_present_reg <= s_axis_ref_tdata[`RISK_HEAD_QTY] != {`RISK_QTY_W{1'b0}};
    end else if (tail_beat) begin
      tail_expected_reg <= 1'b0;
    end
  end

  // Tail register. The group row is current here because the previous tail
  // of any group was written back at least one edge earlier.
  always @(posedge clk) begin
    if (rst) begin
      check_valid_reg <= 1'b0;
      check_seq_reg <= {`RISK_SEQ_W{1'b0}};
      check_framing_bad_reg <= 1'b0;
      check_error_reg <= 1'b0;
      check_start_reg <= 1'b0;
      check_end_reg <= 1'b0;
      row_state_reg <= `RISK_REF_STALE;
      row_history_reg <= 1'b0;
      row_last_event_reg <= {`RISK_SEQ_W{1'b0}};
    end else begin
      check_valid_reg <= tail_beat;
      if (tail_beat) begin
        check_seq_reg <= s_axis_ref_tdata[`RISK_TAIL_SEQ];
        check_framing_bad_reg <= (s_axis_ref_tdest != head_group_reg) || head_bad_instr_reg;
        check_error_reg <= s_axis_ref_tdata[`RISK_TAIL_ERROR];
        check_start_reg <= head_snapshot_reg && s_axis_ref_tdata[`RISK_TAIL_SNAP_START];
        check_end_reg <= head_snapshot_reg && s_axis_ref_tdata[`RISK_TAIL_SNAP_END];
        row_state_reg <= fetch_state;
        row_history_reg <= fetch_history;
        row_last_event_reg <= fetch_last_event;
      end
    end
  end

  // Group rows and quote valid bits, written one edge after the tail
  always @(posedge clk) begin
    if (rst) begin
      history_reg <= {GROUPS{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        state_reg[g] <= `RISK_REF_STALE;
        last_event_reg[g] <= {`RISK_SEQ_W{1'b0}};
        quote_valid_reg[g] <= {ENTRIES{1'b0}};
      end
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (head_group_reg == g[GROUP_W-1:0]) begin
          if (group_event) begin
            history_reg[g] <= 1'b1;
            state_reg[g] <= check_state;
            last_event_reg[g] <= check_seq_reg;
          end
          if (clear) begin
            quote_valid_reg[g] <= {ENTRIES{1'b0}};
          end
          if (commit) begin
            quote_valid_reg[g][{head_instr_reg, head_side_reg}] <= head_present_reg;
          end
        end
      end
    end
  end

  // Price tables, one RAM per side at address {group, instrument}
  // Below 16 groups the top group bits address nothing, since a routed
  // group never sets them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUP_W+`RISK_INSTR_W-1:0] write_index = {head_group_reg, head_instr_reg};
  wire [GROUP_W+`RISK_INSTR_W-1:0] read_index = {lk_group, lk_instr};
  /* verilator lint_on UNUSEDSIGNAL */
  wire price_write = commit && head_present_reg;

  adm_risk_ram #(
      .WIDTH(`RISK_PRICE_W),
      .DEPTH(TABLE_DEPTH)
  ) u_bid_ram (
      .clk(clk),
      .wr_en(price_write && (head_side_reg == 1'b0)),
      .wr_addr(write_index[ADDR_W-1:0]),
      .wr_data(head_price_reg),
      .rd_en(lk_valid),
      .rd_addr(read_index[ADDR_W-1:0]),
      .rd_data(lk_bid_price)
  );

  adm_risk_ram #(
      .WIDTH(`RISK_PRICE_W),
      .DEPTH(TABLE_DEPTH)
  ) u_ask_ram (
      .clk(clk),
      .wr_en(price_write && (head_side_reg == 1'b1)),
      .wr_addr(write_index[ADDR_W-1:0]),
      .wr_data(head_price_reg),
      .rd_en(lk_valid),
      .rd_addr(read_index[ADDR_W-1:0]),
      .rd_data(lk_ask_price)
  );

  // Lookup of the valid bits, sampled at the edge that samples the RAM
  // address, so both see the same set of commits
  reg [(1<<ENTRY_W)-1:0] lookup_quotes;
  reg lookup_live;

  always @(*) begin
    lookup_quotes = {(1 << ENTRY_W) {1'b0}};
    lookup_live   = 1'b0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (lk_group == g[GROUP_W-1:0]) begin
        lookup_quotes[ENTRIES-1:0] = quote_valid_reg[g];
        lookup_live = state_reg[g] == `RISK_REF_LIVE;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lk_bid_valid_reg <= 1'b0;
      lk_ask_valid_reg <= 1'b0;
    end else begin
      lk_bid_valid_reg <= lk_valid && lookup_live && lookup_quotes[{lk_instr, 1'b0}];
      lk_ask_valid_reg <= lk_valid && lookup_live && lookup_quotes[{lk_instr, 1'b1}];
    end
  end

  // Drops
  always @(posedge clk) begin
    if (rst) begin
      early_drop_reg <= 1'b0;
      early_drop_group_reg <= {GROUP_W{1'b0}};
      drop_valid_reg <= 1'b0;
      drop_group_reg <= {GROUP_W{1'b0}};
    end else begin
      early_drop_reg <= (break_beat && !head_unrouted_reg) || (lone_beat && !beat_unrouted);
      if (break_beat) begin
        early_drop_group_reg <= head_group_reg;
      end else if (lone_beat) begin
        early_drop_group_reg <= s_axis_ref_tdest;
      end

      drop_valid_reg <= check_drop || early_drop_reg;
      if (check_drop) begin
        drop_group_reg <= head_group_reg;
      end else if (early_drop_reg) begin
        drop_group_reg <= early_drop_group_reg;
      end
    end
  end

  // Outputs
  genvar state_group;
  generate
    for (state_group = 0; state_group < GROUPS; state_group = state_group + 1) begin : g_state
      assign ref_state[2*state_group+:2] = state_reg[state_group];
    end
  endgenerate

  assign s_axis_ref_tready = !rst;
  assign lk_bid_valid = lk_bid_valid_reg;
  assign lk_ask_valid = lk_ask_valid_reg;
  assign ref_drop_valid = drop_valid_reg;
  assign ref_drop_group = drop_group_reg;

endmodule
