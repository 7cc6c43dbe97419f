// Conflation tables and quote egress
//
// Every qualified result is compared with the last value sent for its entry
// and written as the latest value, and the entry is dirty when the two
// differ. Egress picks a dirty group round robin, then the next dirty entry of
// that group after the one it sent last, reads the latest value and queues it
// as one beat. The pick is the send: it clears the dirty bit and the value read
// becomes the last value sent, and is bypassed into the result compare until
// the last-sent RAM holds it.
`include "adm_defs.vh"

module adm_conflate #(
    parameter GROUPS  = 16,
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input wire clk,
    input wire rst,
    input wire [3:0] instance_id,

    // Qualified rows
    input wire qual_valid,
    // Rows are placed by qual_row, so the first flag is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire qual_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire qual_last,
    input wire [`ADM_ROW_W-1:0] qual_row,
    input wire [GROUP_W-1:0] qual_group,
    input wire [`ADM_SEQ_W-1:0] qual_stamp,
    input wire [`ADM_BANKS-1:0] qual_present,
    input wire [`ADM_BANKS*`ADM_PRICE_W-1:0] qual_price,
    input wire [`ADM_BANKS*`ADM_QTY_W-1:0] qual_qty,
    input wire [`ADM_BANKS*`ADM_GEN_W-1:0] qual_gen,
    input wire [`ADM_BANKS*`ADM_LEGS_W-1:0] qual_legs,

    // Quote stream
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output reg [`ADM_QUOTE_W-1:0] m_axis_tdata,
    output wire m_axis_tlast
);

  `include "adm_entry_map.vh"

  localparam ENTRIES = `ADM_ENTRIES;
  localparam BANKS = `ADM_BANKS;
  // A group owns eight words, so the address is the group and row side by
  // side. Rows 6 and 7 are never used, and the macros hold 128 words anyway.
  localparam ADDR_W = GROUP_W + `ADM_ROW_W;
  localparam DEPTH = 1 << ADDR_W;
  localparam FLAGS = GROUPS * ENTRIES;

  // Stored value is legs, generation, quantity and price, with the stamp above it in the latest RAM
  localparam VALUE_W = `ADM_PRICE_W + `ADM_QTY_W + `ADM_GEN_W + `ADM_LEGS_W;
  localparam LATEST_W = VALUE_W + `ADM_SEQ_W;

  // Output queue behind the output register
  localparam SKID_DEPTH = 4;
  localparam SKID_PTR_W = 2;
  localparam CAPACITY = SKID_DEPTH + 1;
  localparam CREDIT_W = 3;
  localparam BEAT_W = `ADM_SEQ_W + VALUE_W + 1 + `ADM_ENTRY_W + GROUP_W;

  // Every bit at or above a set bit, by doubling steps so that no chain is built
  function automatic [127:0] fill_up;
    input [127:0] bits;
    integer step;
    begin
      fill_up = bits;
      for (step = 1; step < 128; step = step * 2) begin
        fill_up = fill_up | (fill_up << step);
      end
    end
  endfunction

  function automatic [127:0] lowest_one;
    input [127:0] bits;
    begin
      lowest_one = bits & ~(fill_up(bits) << 1);
    end
  endfunction

  // Latest-value and last-sent flags, indexed group * 42 + entry
  reg [FLAGS-1:0] dirty_reg;
  reg [FLAGS-1:0] latest_valid_reg;
  reg [FLAGS-1:0] sent_valid_reg;

  // RAM buses
  wire [BANKS*VALUE_W-1:0] sent_rd_data;
  wire [BANKS*LATEST_W-1:0] latest_rd_data;
  reg [BANKS-1:0] latest_rd_en;
  reg [BANKS-1:0] sent_wr_en;

  // Result path, stage 1: read last sent
  reg r1_valid_reg;
  reg [GROUP_W-1:0] r1_group_reg;
  reg [`ADM_ROW_W-1:0] r1_row_reg;
  reg [ADDR_W-1:0] r1_addr_reg;
  reg [`ADM_SEQ_W-1:0] r1_stamp_reg;
  reg [BANKS-1:0] r1_present_reg;
  reg [BANKS*VALUE_W-1:0] r1_value_reg;
  reg [BANKS-1:0] r1_sent_valid_reg;
  reg [BANKS-1:0] r1_hit_d_reg;
  reg [BANKS-1:0] r1_hit_e_reg;

  wire [ADDR_W-1:0] qual_addr = {qual_group, qual_row};

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= qual_valid;
    end
  end

  always @(posedge clk) begin : r1_group_scan
    integer b;
    r1_group_reg   <= qual_group;
    r1_row_reg     <= qual_row;
    r1_addr_reg    <= qual_addr;
    r1_stamp_reg   <= qual_stamp;
    r1_present_reg <= qual_present;
    for (b = 0; b < BANKS; b = b + 1) begin
      r1_value_reg[b*VALUE_W+:VALUE_W] <= {
        qual_legs[b*`ADM_LEGS_W+:`ADM_LEGS_W],
        qual_gen[b*`ADM_GEN_W+:`ADM_GEN_W],
        qual_qty[b*`ADM_QTY_W+:`ADM_QTY_W],
        qual_price[b*`ADM_PRICE_W+:`ADM_PRICE_W]
      };
    end
  end

  // Egress stages (declared here for the bypass)
  reg a_valid_reg;
  reg [GROUP_W-1:0] a_group_reg;
  reg [GROUPS-1:0] a_onehot_reg;
  reg c_valid_reg;
  reg [GROUP_W-1:0] c_group_reg;
  reg [`ADM_ENTRY_W-1:0] c_entry_reg;
  reg [`ADM_ROW_W-1:0] c_row_reg;
  reg [`ADM_BANK_W-1:0] c_bank_reg;
  wire [ADDR_W-1:0] c_addr = {c_group_reg, c_row_reg};
  reg d_valid_reg;
  reg [GROUP_W-1:0] d_group_reg;
  reg [`ADM_ENTRY_W-1:0] d_entry_reg;
  reg [`ADM_ROW_W-1:0] d_row_reg;
  reg [`ADM_BANK_W-1:0] d_bank_reg;
  reg [ADDR_W-1:0] d_addr_reg;
  reg d_present_reg;
  reg [LATEST_W-1:0] read_word;
  reg [VALUE_W-1:0] read_value;
  reg [VALUE_W-1:0] e_value_reg;

  // Bypass and sent flags, looked up with the row in qual
  // The last-sent RAM is written two cycles after the pick, so a pick now in
  // C reaches the compare as the RAM output (D) and a pick now in D as the
  // word being written (E). The pick cannot take this row's group now or in
  // the next cycle, so the sent flags read here stay valid for the compare.
  wire [(1<<`ADM_ENTRY_W)-1:0] qual_sent_valid = {
    {((1 << `ADM_ENTRY_W) - ENTRIES) {1'b0}}, sent_valid_reg[qual_group*ENTRIES+:ENTRIES]
  };
  reg [`ADM_ENTRY_W-1:0] qual_entry;
  reg [BANKS-1:0] qual_entry_sent;
  reg [BANKS-1:0] qual_hit_d;
  reg [BANKS-1:0] qual_hit_e;

  always @* begin : qual_entry_scan
    integer b;
    qual_entry = {`ADM_ENTRY_W{1'b0}};
    qual_entry_sent = {BANKS{1'b0}};
    qual_hit_d = {BANKS{1'b0}};
    qual_hit_e = {BANKS{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      qual_entry = adm_place_entry(qual_row, b[`ADM_BANK_W-1:0]);
      qual_entry_sent[b] = qual_sent_valid[qual_entry];
      qual_hit_d[b] = c_valid_reg && (c_group_reg == qual_group) && (c_row_reg == qual_row) &&
          (c_bank_reg == b[`ADM_BANK_W-1:0]);
      qual_hit_e[b] = d_valid_reg && (d_group_reg == qual_group) && (d_row_reg == qual_row) &&
          (d_bank_reg == b[`ADM_BANK_W-1:0]);
    end
  end

  always @(posedge clk) begin
    r1_sent_valid_reg <= qual_entry_sent;
    r1_hit_d_reg <= qual_hit_d;
    r1_hit_e_reg <= qual_hit_e;
  end

  // Result path, stage 2: compare and write
  reg [  BANKS-1:0] result_differs;
  reg [VALUE_W-1:0] compare_value;
  reg [VALUE_W-1:0] result_value;

  always @* begin : result_differs_scan
    integer b;
    result_differs = {BANKS{1'b0}};
    compare_value  = {VALUE_W{1'b0}};
    result_value   = {VALUE_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      result_value = r1_value_reg[b*VALUE_W+:VALUE_W];
      if (r1_hit_d_reg[b]) begin
        compare_value = latest_rd_data[b*LATEST_W+:VALUE_W];
      end else if (r1_hit_e_reg[b]) begin
        compare_value = e_value_reg;
      end else begin
        compare_value = sent_rd_data[b*VALUE_W+:VALUE_W];
      end
      result_differs[b] = (r1_present_reg[b] != r1_sent_valid_reg[b]) ||
          (r1_present_reg[b] && (result_value != compare_value));
    end
  end

  // Egress group pick (A)
  // A group with a row in the compare stage, other than its last, is left
  // out. A group whose last row is being compared is offered even before its
  // dirty bits show, so a launch that changes only row 5 is not a cycle late.
  // The entry pick checks both result stages again and drops a pick that
  // finds the group busy or clean.
  // Both compare-stage masks are decoded from qual one cycle early, and the
  // pointer is one-hot, so that the pick starts from flops.
  reg [GROUPS-1:0] compare_busy_reg;
  reg [GROUPS-1:0] compare_closing_reg;
  reg [GROUPS-1:0] rr_last_reg;
  reg [GROUPS-1:0] group_dirty;
  reg [GROUPS-1:0] group_eligible;
  reg [GROUPS-1:0] group_above;
  // Only the low bits of the 128-bit helpers are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [127:0] group_fill;
  reg [127:0] group_first;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [GROUPS-1:0] group_onehot;
  reg [GROUP_W-1:0] group_pick;
  reg [CREDIT_W-1:0] reserved_reg;
  wire room = ({1'b0, reserved_reg} + {{CREDIT_W{1'b0}}, a_valid_reg}) < CAPACITY;

  always @(posedge clk) begin : compare_busy_scan
    integer g;
    if (rst) begin
      compare_busy_reg <= {GROUPS{1'b0}};
      compare_closing_reg <= {GROUPS{1'b0}};
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        compare_busy_reg[g] <= qual_valid && !qual_last && (qual_group == g[GROUP_W-1:0]);
        compare_closing_reg[g] <= qual_valid && qual_last && (qual_group == g[GROUP_W-1:0]);
      end
    end
  end

  // Picks are made while m_axis is ready, or when egress holds nothing at
  // all. A stalled port therefore gets one beat, so valid never waits for
  // ready, and no further value is committed until the port moves again.
  wire egress_idle = (reserved_reg == {CREDIT_W{1'b0}}) && !a_valid_reg;
  wire a_fire = room && (m_axis_tready || egress_idle) && (group_eligible != {GROUPS{1'b0}});

  // The eligible set is searched twice over, first above the pointer and then
  // from group 0, so one lowest-one search covers the wrap
  always @* begin : group_dirty_scan
    integer g;
    group_dirty = {GROUPS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_dirty[g] = |dirty_reg[g*ENTRIES+:ENTRIES];
    end
    group_eligible = (group_dirty | compare_closing_reg) & ~compare_busy_reg;
    group_fill = fill_up({{(128 - GROUPS) {1'b0}}, rr_last_reg});
    group_above = group_fill[GROUPS-1:0] << 1;
    group_first =
        lowest_one({{(128 - 2 * GROUPS) {1'b0}}, group_eligible, group_eligible & group_above});
    group_onehot = group_first[GROUPS-1:0] | group_first[2*GROUPS-1:GROUPS];
    group_pick = {GROUP_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (group_onehot[g]) begin
        group_pick = group_pick | g[GROUP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      rr_last_reg <= {1'b1, {(GROUPS - 1) {1'b0}}};
    end else begin
      a_valid_reg <= a_fire;
      if (a_fire) begin
        rr_last_reg <= group_onehot;
      end
    end
  end

  always @(posedge clk) begin
    if (a_fire) begin
      a_group_reg  <= group_pick;
      a_onehot_reg <= group_onehot;
    end
  end

  // Egress entry pick (B)
  // Every group's dirty entries above its last sent one are found before the
  // group select, so the select is the only step between the flops and the
  // search.
  reg [`ADM_ENTRY_W-1:0] last_entry_reg[0:GROUPS-1];
  reg [FLAGS-1:0] dirty_upper;
  reg [ENTRIES-1:0] pick_dirty;
  reg [ENTRIES-1:0] pick_upper;
  reg [ENTRIES-1:0] pick_latest;

  always @* begin : dirty_upper_scan
    integer e;
    integer g;
    dirty_upper = {FLAGS{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        dirty_upper[g*ENTRIES+e] = dirty_reg[g*ENTRIES+e] &&
            (e[`ADM_ENTRY_W-1:0] > last_entry_reg[g]);
      end
    end
  end

  always @* begin : pick_dirty_scan
    integer g;
    pick_dirty  = {ENTRIES{1'b0}};
    pick_upper  = {ENTRIES{1'b0}};
    pick_latest = {ENTRIES{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (a_onehot_reg[g]) begin
        pick_dirty  = pick_dirty | dirty_reg[g*ENTRIES+:ENTRIES];
        pick_upper  = pick_upper | dirty_upper[g*ENTRIES+:ENTRIES];
        pick_latest = pick_latest | latest_valid_reg[g*ENTRIES+:ENTRIES];
      end
    end
  end

  wire pick_busy = (qual_valid && (qual_group == a_group_reg)) ||
      (r1_valid_reg && (r1_group_reg == a_group_reg));
  /* verilator lint_off UNUSEDSIGNAL */
  reg [127:0] entry_first;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENTRIES-1:0] entry_onehot;
  reg [`ADM_ENTRY_W-1:0] pick_entry;
  reg [`ADM_ROW_W-1:0] pick_row;
  reg [`ADM_BANK_W-1:0] pick_bank;
  wire b_fire = a_valid_reg && !pick_busy && (pick_dirty != {ENTRIES{1'b0}});

  always @* begin : entry_first_scan
    integer e;
    entry_first = lowest_one({{(128 - 2 * ENTRIES) {1'b0}}, pick_dirty, pick_upper});
    entry_onehot = entry_first[ENTRIES-1:0] | entry_first[2*ENTRIES-1:ENTRIES];
    pick_entry = {`ADM_ENTRY_W{1'b0}};
    pick_row = {`ADM_ROW_W{1'b0}};
    pick_bank = {`ADM_BANK_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (entry_onehot[e]) begin
        pick_entry = pick_entry | e[`ADM_ENTRY_W-1:0];
        pick_row   = pick_row | adm_entry_row(e[`ADM_ENTRY_W-1:0]);
        pick_bank  = pick_bank | adm_entry_bank(e[`ADM_ENTRY_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin : last_entry_scan
    integer g;
    if (rst) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        last_entry_reg[g] <= ENTRIES[`ADM_ENTRY_W-1:0] - 1'b1;
      end
    end else if (b_fire) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (a_onehot_reg[g]) begin
          last_entry_reg[g] <= pick_entry;
        end
      end
    end
  end

  // Flags
  // Results and picks never touch one group in one cycle, because the pick
  // skips a group with a row in either result stage.
  reg [`ADM_ENTRY_W-1:0] flag_entry;
  reg [`ADM_BANK_W-1:0] flag_bank;
  reg flag_result;
  reg flag_pick;
  reg [FLAGS-1:0] dirty_next;
  reg [FLAGS-1:0] latest_valid_next;
  reg [FLAGS-1:0] sent_valid_next;

  always @* begin : dirty_scan
    integer e;
    integer g;
    dirty_next = dirty_reg;
    latest_valid_next = latest_valid_reg;
    sent_valid_next = sent_valid_reg;
    flag_entry = {`ADM_ENTRY_W{1'b0}};
    flag_bank = {`ADM_BANK_W{1'b0}};
    flag_result = 1'b0;
    flag_pick = 1'b0;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        flag_entry = e[`ADM_ENTRY_W-1:0];
        flag_bank = adm_entry_bank(flag_entry);
        flag_result = r1_valid_reg && (r1_group_reg == g[GROUP_W-1:0]) &&
            (r1_row_reg == adm_entry_row(flag_entry));
        flag_pick = b_fire && a_onehot_reg[g] && entry_onehot[e];
        if (flag_result) begin
          dirty_next[g*ENTRIES+e] = result_differs[flag_bank];
          latest_valid_next[g*ENTRIES+e] = r1_present_reg[flag_bank];
        end else if (flag_pick) begin
          dirty_next[g*ENTRIES+e] = 1'b0;
          sent_valid_next[g*ENTRIES+e] = latest_valid_reg[g*ENTRIES+e];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dirty_reg        <= {FLAGS{1'b0}};
      latest_valid_reg <= {FLAGS{1'b0}};
      sent_valid_reg   <= {FLAGS{1'b0}};
    end else begin
      dirty_reg        <= dirty_next;
      latest_valid_reg <= latest_valid_next;
      sent_valid_reg   <= sent_valid_next;
    end
  end

  // Latest read (C) and beat out of the RAM (D, E)
  // The presence flag is taken with the pick. No result for the picked group
  // is written in the pick cycle or the one after it, so it matches the word
  // read in C.
  reg  c_present_reg;
  wire pick_present = |(entry_onehot & pick_latest);

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_fire;
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    c_group_reg   <= a_group_reg;
    c_entry_reg   <= pick_entry;
    c_row_reg     <= pick_row;
    c_bank_reg    <= pick_bank;
    d_group_reg   <= c_group_reg;
    d_entry_reg   <= c_entry_reg;
    d_row_reg     <= c_row_reg;
    d_bank_reg    <= c_bank_reg;
    d_addr_reg    <= c_addr;
    c_present_reg <= pick_present;
    d_present_reg <= c_present_reg;
    e_value_reg   <= read_value;
  end

  always @* begin : latest_rd_en_scan
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      latest_rd_en[b] = c_valid_reg && (c_bank_reg == b[`ADM_BANK_W-1:0]);
      sent_wr_en[b]   = d_valid_reg && (d_bank_reg == b[`ADM_BANK_W-1:0]);
    end
  end

  always @* begin : read_word_scan
    integer b;
    read_word = {LATEST_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (d_bank_reg == b[`ADM_BANK_W-1:0]) begin
        read_word = latest_rd_data[b*LATEST_W+:LATEST_W];
      end
    end
    read_value = read_word[VALUE_W-1:0];
  end

  // A delete carries zeros but keeps the stamp of the launch that removed it
  wire [BEAT_W-1:0] push_beat = {
    read_word[LATEST_W-1:VALUE_W],
    d_present_reg ? read_value : {VALUE_W{1'b0}},
    !d_present_reg,
    d_entry_reg,
    d_group_reg
  };
  wire push = d_valid_reg;

  // RAM banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      adm_ram_1r1w #(
          .WIDTH(LATEST_W),
          .DEPTH(DEPTH)
      ) u_latest (
          .clk(clk),
          .wr_en(r1_valid_reg),
          .wr_addr(r1_addr_reg),
          .wr_data({r1_stamp_reg, r1_value_reg[bank*VALUE_W+:VALUE_W]}),
          .rd_en(latest_rd_en[bank]),
          .rd_addr(c_addr),
          .rd_data(latest_rd_data[bank*LATEST_W+:LATEST_W])
      );

      adm_ram_1r1w #(
          .WIDTH(VALUE_W),
          .DEPTH(DEPTH)
      ) u_sent (
          .clk(clk),
          .wr_en(sent_wr_en[bank]),
          .wr_addr(d_addr_reg),
          .wr_data(latest_rd_data[bank*LATEST_W+:VALUE_W]),
          .rd_en(qual_valid),
          .rd_addr(qual_addr),
          .rd_data(sent_rd_data[bank*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  // Output register and skid queue
  // Picks reserve a place before the RAM read, so the queue never overflows
  // however long m_axis stalls.
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_beat_reg;
  reg [BEAT_W-1:0] skid_mem_reg[0:SKID_DEPTH-1];
  reg [SKID_PTR_W-1:0] skid_wr_ptr_reg;
  reg [SKID_PTR_W-1:0] skid_rd_ptr_reg;
  reg [SKID_PTR_W:0] skid_count_reg;

  wire pop = m_axis_tvalid && m_axis_tready;
  wire out_load = !out_valid_reg || pop;
  wire skid_empty = (skid_count_reg == {(SKID_PTR_W + 1) {1'b0}});
  wire skid_take = out_load && !skid_empty;
  wire push_direct = out_load && skid_empty && push;
  wire skid_put = push && !push_direct;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg   <= 1'b0;
      skid_wr_ptr_reg <= {SKID_PTR_W{1'b0}};
      skid_rd_ptr_reg <= {SKID_PTR_W{1'b0}};
      skid_count_reg  <= {(SKID_PTR_W + 1) {1'b0}};
      reserved_reg    <= {CREDIT_W{1'b0}};
    end else begin
      if (out_load) begin
        out_valid_reg <= skid_take || push_direct;
      end
      if (skid_put) begin
        skid_wr_ptr_reg <= skid_wr_ptr_reg + 1'b1;
      end
      if (skid_take) begin
        skid_rd_ptr_reg <= skid_rd_ptr_reg + 1'b1;
      end
      skid_count_reg <= skid_count_reg + {{SKID_PTR_W{1'b0}}, skid_put} -
          {{SKID_PTR_W{1'b0}}, skid_take};
      reserved_reg <= reserved_reg + {{(CREDIT_W - 1) {1'b0}}, b_fire} -
          {{(CREDIT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (skid_put) begin
      skid_mem_reg[skid_wr_ptr_reg] <= push_beat;
    end
    if (skid_take) begin
      out_beat_reg <= skid_mem_reg[skid_rd_ptr_reg];
    end else if (push_direct) begin
      out_beat_reg <= push_beat;
    end
  end

  // Quote beat
  wire [`ADM_SEQ_W-1:0] out_stamp;
  wire [VALUE_W-1:0] out_value;
  wire out_delete;
  wire [`ADM_ENTRY_W-1:0] out_entry;
  wire [GROUP_W-1:0] out_group;

  assign {out_stamp, out_value, out_delete, out_entry, out_group} = out_beat_reg;

  // Valid is forced low in the first cycle of a reset, before the register clears
  assign m_axis_tvalid = out_valid_reg && !rst;
  assign m_axis_tlast = 1'b1;

  always @* begin
    m_axis_tdata = {`ADM_QUOTE_W{1'b0}};
    m_axis_tdata[`ADM_QUOTE_PRICE] = out_value[`ADM_PRICE_W-1:0];
    m_axis_tdata[`ADM_QUOTE_QTY] = out_value[`ADM_PRICE_W+:`ADM_QTY_W];
    m_axis_tdata[`ADM_QUOTE_INSTR] = out_entry[`ADM_ENTRY_W-1:1];
    m_axis_tdata[`ADM_QUOTE_SIDE] = out_entry[0];
    m_axis_tdata[`ADM_QUOTE_DELETE] = out_delete;
    m_axis_tdata[64+:GROUP_W] = out_group;
    m_axis_tdata[`ADM_QUOTE_INSTANCE] = instance_id;
    m_axis_tdata[`ADM_QUOTE_GEN] = out_value[`ADM_PRICE_W+`ADM_QTY_W+:`ADM_GEN_W];
    m_axis_tdata[`ADM_QUOTE_LEGS] = out_value[`ADM_PRICE_W+`ADM_QTY_W+`ADM_GEN_W+:`ADM_LEGS_W];
    m_axis_tdata[`ADM_QUOTE_STAMP] = out_stamp;
  end

endmodule
