// Order table of the book builder
//
// Every message reads its two buckets in O0, compares the eight records and
// the stash with its group and ID in O1, decides and builds the new rows in
// O2 and writes them back in O3. The next message reads in this one's O2, so
// in O1 it takes the row being written instead of the RAM word when it reads
// the same bucket. Group epochs, dead bits, order counts and the stash are
// flops that change at the end of O2, in time for the next message's O1.
`include "adm_book_defs.vh"

module adm_book_orders #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12
) (
    input wire clk,
    input wire rst,

    // Messages from the ingress, one per read cycle at most
    input wire msg_valid,
    input wire [`BOOK_MSG_W-1:0] msg,

    // Reset sweep of both banks
    input wire sweep_valid,
    input wire [BUCKET_BITS-1:0] sweep_addr,

    // Level entries
    output wire lvl_valid,
    output wire [`BOOK_LVL_W-1:0] lvl,
    output wire [1:0] credit_return,

    // Error and drop reports
    output wire report_valid,
    output wire [`BOOK_GROUP_W-1:0] report_group,
    output wire [`BOOK_EPOCH_W-1:0] report_epoch,
    output wire [`BOOK_CODE_W-1:0] report_code,

    // Ceilings and counts per group
    input  wire [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_ceiling,
    output wire [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_count
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam GROUP_SLOTS = 1 << GROUP_W;
  localparam EPOCH_W = `BOOK_EPOCH_W;
  localparam COUNT_W = `BOOK_ORDER_COUNT_W;
  localparam REC_W = `BOOK_REC_W;
  localparam WAYS = `BOOK_WAYS;
  localparam ROW_W = WAYS * REC_W;
  localparam STASH = `BOOK_STASH;
  localparam ID_W = `BOOK_ID_W;
  localparam PRICE_W = `BOOK_PRICE_W;
  localparam QTY_W = `BOOK_QTY_W;
  localparam ENTRY_W = `BOOK_ENTRY_W;
  localparam LVL_W = `BOOK_LVL_W;
  localparam DEPTH = 1 << BUCKET_BITS;

  // Record fields as offsets, for part selects on a row
  localparam REC_VALID = `BOOK_REC_VALID;
  localparam REC_ENTRY_LO = 120;
  localparam REC_PRICE_LO = 24;
  localparam REC_QTY_LO = 0;

  // ---------------------------------------------------------------------
  // O0: message fields and bucket reads

  wire [`BOOK_KIND_W-1:0] in_kind = msg[`BOOK_MSG_KIND];
  wire [BUCKET_BITS-1:0] in_hash0 = msg[`BOOK_MSG_HASH0];
  wire [BUCKET_BITS-1:0] in_hash1 = msg[`BOOK_MSG_HASH1];
  wire in_scrub = in_kind == `BOOK_KIND_SCRUB;
  wire in_lookup = (in_kind == `BOOK_KIND_MESSAGE) && (msg[`BOOK_MSG_OPCODE] != `BOOK_OPC_MARK);
  wire in_read = msg_valid && (in_lookup || in_scrub);

  // A scrub walks bucket hash0 of both banks
  wire [BUCKET_BITS-1:0] in_addr0 = in_hash0;
  wire [BUCKET_BITS-1:0] in_addr1 = in_scrub ? in_hash0 : in_hash1;

  // O1 registers
  reg s1_valid_reg;
  reg s1_read_reg;
  reg [`BOOK_KIND_W-1:0] s1_kind_reg;
  reg [`BOOK_OPC_W-1:0] s1_opcode_reg;
  reg [GROUP_W-1:0] s1_group_reg;
  reg [ENTRY_W-1:0] s1_entry_reg;
  reg [`BOOK_SIDE_W-1:0] s1_side_index_reg;
  reg [ID_W-1:0] s1_id_reg;
  reg [PRICE_W-1:0] s1_price_reg;
  reg [QTY_W-1:0] s1_qty_reg;
  reg [EPOCH_W-1:0] s1_epoch_reg;
  reg s1_clear_reg;
  reg s1_event_reg;
  reg [`BOOK_STATE_W-1:0] s1_state_reg;
  reg [7:0] s1_level_reg;
  reg [1:0] s1_credits_reg;
  reg [BUCKET_BITS-1:0] s1_addr0_reg;
  reg [BUCKET_BITS-1:0] s1_addr1_reg;
  reg s1_same0_reg;
  reg s1_same1_reg;

  // O2 registers
  reg s2_valid_reg;
  reg [`BOOK_KIND_W-1:0] s2_kind_reg;
  reg [`BOOK_OPC_W-1:0] s2_opcode_reg;
  reg [GROUP_W-1:0] s2_group_reg;
  reg [ENTRY_W-1:0] s2_entry_reg;
  reg [`BOOK_SIDE_W-1:0] s2_side_index_reg;
  reg [ID_W-1:0] s2_id_reg;
  reg [PRICE_W-1:0] s2_price_reg;
  reg [QTY_W-1:0] s2_qty_reg;
  reg [EPOCH_W-1:0] s2_epoch_reg;
  reg s2_clear_reg;
  reg s2_event_reg;
  reg [`BOOK_STATE_W-1:0] s2_state_reg;
  reg [7:0] s2_level_reg;
  reg [1:0] s2_credits_reg;
  reg [BUCKET_BITS-1:0] s2_addr0_reg;
  reg [BUCKET_BITS-1:0] s2_addr1_reg;
  reg [ROW_W-1:0] s2_row0_reg;
  reg [ROW_W-1:0] s2_row1_reg;
  reg [WAYS-1:0] s2_match0_reg;
  reg [WAYS-1:0] s2_match1_reg;
  reg [STASH-1:0] s2_stash_match_reg;
  reg s2_hit_reg;
  reg [PRICE_W-1:0] s2_hit_price_reg;
  reg [QTY_W-1:0] s2_hit_qty_reg;
  reg [ENTRY_W-1:0] s2_hit_entry_reg;
  reg [WAYS-1:0] s2_insert0_reg;
  reg [WAYS-1:0] s2_insert1_reg;
  reg [STASH-1:0] s2_stash_insert_reg;
  reg s2_table_full_reg;
  reg [STASH-1:0] s2_stash_drop_reg;
  reg s2_ceiling_full_reg;
  reg s2_dead_reg;
  reg [EPOCH_W-1:0] s2_group_epoch_reg;
  reg [WAYS-1:0] s2_stale0_reg;
  reg [WAYS-1:0] s2_stale1_reg;

  // O3 registers: row writes and outputs
  reg s3_write0_reg;
  reg s3_write1_reg;
  reg [BUCKET_BITS-1:0] s3_addr0_reg;
  reg [BUCKET_BITS-1:0] s3_addr1_reg;
  reg [ROW_W-1:0] s3_row0_reg;
  reg [ROW_W-1:0] s3_row1_reg;
  reg lvl_valid_reg;
  reg [LVL_W-1:0] lvl_reg;
  reg second_valid_reg;
  reg [LVL_W-1:0] second_reg;
  reg [1:0] credit_return_reg;
  reg report_valid_reg;
  reg [GROUP_W-1:0] report_group_reg;
  reg [EPOCH_W-1:0] report_epoch_reg;
  reg [`BOOK_CODE_W-1:0] report_code_reg;

  // Group state and stash
  reg [EPOCH_W-1:0] epoch_reg[0:GROUPS-1];
  reg [GROUPS-1:0] dead_reg;
  reg [COUNT_W-1:0] count_reg[0:GROUPS-1];
  reg [STASH-1:0] stash_valid_reg;
  reg [REC_W-1:0] stash_rec_reg[0:STASH-1];

  // Banks. A read in O0 and a write in O3 never meet, because messages
  // come in read cycles only. The sweep owns both banks while it runs.
  wire [ROW_W-1:0] bank0_rd_data;
  wire [ROW_W-1:0] bank1_rd_data;
  wire bank0_en = sweep_valid || in_read || s3_write0_reg;
  wire bank1_en = sweep_valid || in_read || s3_write1_reg;
  wire bank0_we = sweep_valid || s3_write0_reg;
  wire bank1_we = sweep_valid || s3_write1_reg;
  wire [BUCKET_BITS-1:0] bank0_addr = sweep_valid ? sweep_addr :
      s3_write0_reg ? s3_addr0_reg : in_addr0;
  wire [BUCKET_BITS-1:0] bank1_addr = sweep_valid ? sweep_addr :
      s3_write1_reg ? s3_addr1_reg : in_addr1;
  wire [ROW_W-1:0] bank0_wr_data = sweep_valid ? {ROW_W{1'b0}} : s3_row0_reg;
  wire [ROW_W-1:0] bank1_wr_data = sweep_valid ? {ROW_W{1'b0}} : s3_row1_reg;

  adm_book_ram #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH)
  ) u_bank0 (
      .clk(clk),
      .en(bank0_en),
      .we(bank0_we),
      .addr(bank0_addr),
      .wr_data(bank0_wr_data),
      .rd_data(bank0_rd_data)
  );

  adm_book_ram #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH)
  ) u_bank1 (
      .clk(clk),
      .en(bank1_en),
      .we(bank1_we),
      .addr(bank1_addr),
      .wr_data(bank1_wr_data),
      .rd_data(bank1_rd_data)
  );

  // The message now in O2 writes in our O1. Its write enable is only known
  // at the end of this cycle, so we register the bucket match alone.
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_read_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= msg_valid;
      s1_read_reg  <= in_read;
    end
    if (msg_valid) begin
      s1_kind_reg <= msg[`BOOK_MSG_KIND];
      s1_opcode_reg <= msg[`BOOK_MSG_OPCODE];
      s1_group_reg <= msg[`BOOK_MSG_GROUP];
      s1_entry_reg <= msg[`BOOK_MSG_ENTRY];
      s1_side_index_reg <= msg[`BOOK_MSG_SIDE_INDEX];
      s1_id_reg <= msg[`BOOK_MSG_ID];
      s1_price_reg <= msg[`BOOK_MSG_PRICE];
      s1_qty_reg <= msg[`BOOK_MSG_QTY];
      s1_epoch_reg <= msg[`BOOK_MSG_EPOCH];
      s1_clear_reg <= msg[`BOOK_MSG_CLEAR];
      s1_event_reg <= msg[`BOOK_MSG_EVENT];
      s1_state_reg <= msg[`BOOK_MSG_STATE];
      s1_level_reg <= msg[`BOOK_MSG_LEVEL];
      s1_credits_reg <= msg[`BOOK_MSG_CREDITS];
      s1_addr0_reg <= in_addr0;
      s1_addr1_reg <= in_addr1;
      s1_same0_reg <= in_addr0 == s2_addr0_reg;
      s1_same1_reg <= in_addr1 == s2_addr1_reg;
    end
  end

  // ---------------------------------------------------------------------
  // O1: forwarding, compares and occupied counts

  wire s1_clear = (s1_kind_reg == `BOOK_KIND_MESSAGE) && s1_clear_reg;

  wire [ROW_W-1:0] row0 = (s1_same0_reg && s3_write0_reg) ? s3_row0_reg : bank0_rd_data;
  wire [ROW_W-1:0] row1 = (s1_same1_reg && s3_write1_reg) ? s3_row1_reg : bank1_rd_data;

  // Group epochs as this message sees them, with its own clear applied.
  // Groups past GROUPS read zero and hold no records.
  reg [GROUP_SLOTS*EPOCH_W-1:0] epoch_view;
  integer g;
  always @(*) begin
    epoch_view = {GROUP_SLOTS * EPOCH_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      epoch_view[g*EPOCH_W+:EPOCH_W] = epoch_reg[g];
    end
    if (s1_clear) begin
      epoch_view[s1_group_reg*EPOCH_W+:EPOCH_W] = s1_epoch_reg;
    end
  end

  // Bucket records
  wire [WAYS-1:0] live0;
  wire [WAYS-1:0] live1;
  wire [WAYS-1:0] match0;
  wire [WAYS-1:0] match1;
  wire [WAYS-1:0] stale0;
  wire [WAYS-1:0] stale1;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [  REC_W-1:0] rec0 = row0[way*REC_W+:REC_W];
      wire [  REC_W-1:0] rec1 = row1[way*REC_W+:REC_W];
      wire [GROUP_W-1:0] group0 = rec0[`BOOK_REC_GROUP];
      wire [GROUP_W-1:0] group1 = rec1[`BOOK_REC_GROUP];

      assign live0[way] = rec0[REC_VALID] &&
          (rec0[`BOOK_REC_EPOCH] == epoch_view[group0*EPOCH_W+:EPOCH_W]);
      assign live1[way] = rec1[REC_VALID] &&
          (rec1[`BOOK_REC_EPOCH] == epoch_view[group1*EPOCH_W+:EPOCH_W]);
      assign match0[way] = s1_read_reg && live0[way] && (group0 == s1_group_reg) &&
          (rec0[`BOOK_REC_ID] == s1_id_reg);
      assign match1[way] = s1_read_reg && live1[way] && (group1 == s1_group_reg) &&
          (rec1[`BOOK_REC_ID] == s1_id_reg);
      assign stale0[way] = rec0[REC_VALID] && !live0[way];
      assign stale1[way] = rec1[REC_VALID] && !live1[way];
    end
  endgenerate

  // Stash records. Entries of a cleared group leave the stash with the
  // clear, so a valid entry is always live.
  wire [STASH-1:0] stash_group_same;
  wire [STASH-1:0] stash_match;

  genvar slot;
  generate
    for (slot = 0; slot < STASH; slot = slot + 1) begin : g_stash
      assign stash_group_same[slot] = stash_rec_reg[slot][`BOOK_REC_GROUP] == s1_group_reg;
      assign stash_match[slot] = stash_valid_reg[slot] && stash_group_same[slot] && !s1_clear &&
          (stash_rec_reg[slot][`BOOK_REC_ID] == s1_id_reg);
    end
  endgenerate

  wire [STASH-1:0] stash_drop = s1_clear ? (stash_valid_reg & stash_group_same) : {STASH{1'b0}};
  wire [STASH-1:0] stash_free = ~stash_valid_reg | stash_drop;
  wire [STASH-1:0] stash_first_free = stash_free & (~stash_free + {{(STASH - 1) {1'b0}}, 1'b1});

  // Hit record
  wire hit = (|match0) || (|match1) || (|stash_match);
  reg [PRICE_W-1:0] hit_price;
  reg [QTY_W-1:0] hit_qty;
  reg [ENTRY_W-1:0] hit_entry;
  integer r;
  always @(*) begin
    hit_price = {PRICE_W{1'b0}};
    hit_qty   = {QTY_W{1'b0}};
    hit_entry = {ENTRY_W{1'b0}};
    for (r = 0; r < WAYS; r = r + 1) begin
      hit_price = hit_price | ({PRICE_W{match0[r]}} & row0[r*REC_W+REC_PRICE_LO+:PRICE_W]) |
          ({PRICE_W{match1[r]}} & row1[r*REC_W+REC_PRICE_LO+:PRICE_W]);
      hit_qty = hit_qty | ({QTY_W{match0[r]}} & row0[r*REC_W+REC_QTY_LO+:QTY_W]) |
          ({QTY_W{match1[r]}} & row1[r*REC_W+REC_QTY_LO+:QTY_W]);
      hit_entry = hit_entry | ({ENTRY_W{match0[r]}} & row0[r*REC_W+REC_ENTRY_LO+:ENTRY_W]) |
          ({ENTRY_W{match1[r]}} & row1[r*REC_W+REC_ENTRY_LO+:ENTRY_W]);
    end
    for (r = 0; r < STASH; r = r + 1) begin
      hit_price = hit_price | ({PRICE_W{stash_match[r]}} & stash_rec_reg[r][`BOOK_REC_PRICE]);
      hit_qty   = hit_qty | ({QTY_W{stash_match[r]}} & stash_rec_reg[r][`BOOK_REC_QTY]);
      hit_entry = hit_entry | ({ENTRY_W{stash_match[r]}} & stash_rec_reg[r][`BOOK_REC_ENTRY]);
    end
  end

  // Occupied counts and the place for an insert: the bucket with fewer
  // live records, bank 0 on a tie, lowest free way
  wire [2:0] occupied0 = {2'b00, live0[0]} + {2'b00, live0[1]} + {2'b00, live0[2]} +
      {2'b00, live0[3]};
  wire [2:0] occupied1 = {2'b00, live1[0]} + {2'b00, live1[1]} + {2'b00, live1[2]} +
      {2'b00, live1[3]};
  wire use_bank1 = occupied1 < occupied0;
  wire both_full = (&live0) && (&live1);
  wire [WAYS-1:0] free0_first = ~live0 & (live0 + {{(WAYS - 1) {1'b0}}, 1'b1});
  wire [WAYS-1:0] free1_first = ~live1 & (live1 + {{(WAYS - 1) {1'b0}}, 1'b1});
  wire [WAYS-1:0] insert0 = use_bank1 ? {WAYS{1'b0}} : free0_first;
  wire [WAYS-1:0] insert1 = use_bank1 ? free1_first : {WAYS{1'b0}};
  wire [STASH-1:0] stash_insert = both_full ? stash_first_free : {STASH{1'b0}};
  wire table_full = both_full && !(|stash_free);

  // Group checks. A clear zeroes the count and the dead bit first.
  wire [COUNT_W-1:0] group_count = count_reg[s1_group_reg];
  wire [COUNT_W-1:0] group_ceiling = order_ceiling[s1_group_reg*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] count_seen = s1_clear ? {COUNT_W{1'b0}} : group_count;
  wire ceiling_full = count_seen >= group_ceiling;
  wire dead_seen = !s1_clear && dead_reg[s1_group_reg];
  wire [EPOCH_W-1:0] group_epoch = epoch_view[s1_group_reg*EPOCH_W+:EPOCH_W];

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    if (s1_valid_reg) begin
      s2_kind_reg <= s1_kind_reg;
      s2_opcode_reg <= s1_opcode_reg;
      s2_group_reg <= s1_group_reg;
      s2_entry_reg <= s1_entry_reg;
      s2_side_index_reg <= s1_side_index_reg;
      s2_id_reg <= s1_id_reg;
      s2_price_reg <= s1_price_reg;
      s2_qty_reg <= s1_qty_reg;
      s2_epoch_reg <= s1_epoch_reg;
      s2_clear_reg <= s1_clear;
      s2_event_reg <= s1_event_reg;
      s2_state_reg <= s1_state_reg;
      s2_level_reg <= s1_level_reg;
      s2_credits_reg <= s1_credits_reg;
      s2_addr0_reg <= s1_addr0_reg;
      s2_addr1_reg <= s1_addr1_reg;
      s2_row0_reg <= row0;
      s2_row1_reg <= row1;
      s2_match0_reg <= match0;
      s2_match1_reg <= match1;
      s2_stash_match_reg <= stash_match;
      s2_hit_reg <= hit;
      s2_hit_price_reg <= hit_price;
      s2_hit_qty_reg <= hit_qty;
      s2_hit_entry_reg <= hit_entry;
      s2_insert0_reg <= insert0;
      s2_insert1_reg <= insert1;
      s2_stash_insert_reg <= stash_insert;
      s2_table_full_reg <= table_full;
      s2_stash_drop_reg <= stash_drop;
      s2_ceiling_full_reg <= ceiling_full;
      s2_dead_reg <= dead_seen;
      s2_group_epoch_reg <= group_epoch;
      s2_stale0_reg <= stale0;
      s2_stale1_reg <= stale1;
    end
  end

  // ---------------------------------------------------------------------
  // O2: decision, new rows, stash and level entries

  wire s2_message = s2_valid_reg && (s2_kind_reg == `BOOK_KIND_MESSAGE);
  wire s2_scrub = s2_valid_reg && (s2_kind_reg == `BOOK_KIND_SCRUB);
  wire s2_depth = s2_valid_reg && (s2_kind_reg == `BOOK_KIND_DEPTH);
  wire s2_notice = s2_valid_reg && (s2_kind_reg == `BOOK_KIND_EVENT);
  wire s2_clear = s2_message && s2_clear_reg;

  wire op_add = s2_opcode_reg == `BOOK_OPC_ADD;
  wire op_modify = s2_opcode_reg == `BOOK_OPC_MODIFY;
  wire op_delete = s2_opcode_reg == `BOOK_OPC_DELETE;
  wire op_execute = s2_opcode_reg == `BOOK_OPC_EXECUTE;
  wire op_on_order = op_modify || op_delete || op_execute;

  // Quantity and price against the order found
  wire known = s2_hit_reg && (s2_hit_entry_reg == s2_entry_reg);
  wire qty_above = s2_qty_reg > s2_hit_qty_reg;
  wire qty_same = s2_qty_reg == s2_hit_qty_reg;
  wire price_same = s2_price_reg == s2_hit_price_reg;
  wire [QTY_W-1:0] qty_up = s2_qty_reg - s2_hit_qty_reg;
  wire [QTY_W-1:0] qty_down = s2_hit_qty_reg - s2_qty_reg;

  // Outcome
  wire applies = s2_message && !s2_dead_reg;
  wire dropped = s2_message && s2_dead_reg;
  wire duplicate = op_add && s2_hit_reg;
  wire order_full = op_add && !s2_hit_reg && (s2_ceiling_full_reg || s2_table_full_reg);
  wire unknown = op_on_order && !known;
  wire over_execute = op_execute && known && qty_above;
  wire failed = applies && (duplicate || order_full || unknown || over_execute);

  reg [`BOOK_CODE_W-1:0] error_code;
  always @(*) begin
    if (duplicate) begin
      error_code = `BOOK_CODE_DUPLICATE_ID;
    end else if (order_full) begin
      error_code = `BOOK_CODE_ORDER_FULL;
    end else if (unknown) begin
      error_code = `BOOK_CODE_UNKNOWN_ID;
    end else begin
      error_code = `BOOK_CODE_OVER_EXECUTE;
    end
  end

  // Table changes. An over-execute removes the order as well.
  wire insert = applies && op_add && !s2_hit_reg && !s2_ceiling_full_reg && !s2_table_full_reg;
  wire remove = applies && known && (op_delete || (op_execute && (qty_same || qty_above)));
  wire update = applies && known && (op_modify || (op_execute && !qty_same && !qty_above));
  wire [PRICE_W-1:0] update_price = op_modify ? s2_price_reg : s2_hit_price_reg;
  wire [QTY_W-1:0] update_qty = op_modify ? s2_qty_reg : qty_down;

  reg [REC_W-1:0] new_rec;
  always @(*) begin
    new_rec = {REC_W{1'b0}};
    new_rec[REC_VALID] = 1'b1;
    new_rec[`BOOK_REC_EPOCH] = s2_group_epoch_reg;
    new_rec[`BOOK_REC_GROUP] = s2_group_reg;
    new_rec[`BOOK_REC_ENTRY] = s2_entry_reg;
    new_rec[`BOOK_REC_ID] = s2_id_reg;
    new_rec[`BOOK_REC_PRICE] = s2_price_reg;
    new_rec[`BOOK_REC_QTY] = s2_qty_reg;
  end

  // New rows
  reg [ROW_W-1:0] row0_next;
  reg [ROW_W-1:0] row1_next;
  integer w;
  always @(*) begin
    row0_next = s2_row0_reg;
    row1_next = s2_row1_reg;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (insert && s2_insert0_reg[w]) begin
        row0_next[w*REC_W+:REC_W] = new_rec;
      end
      if (insert && s2_insert1_reg[w]) begin
        row1_next[w*REC_W+:REC_W] = new_rec;
      end
      if (update && s2_match0_reg[w]) begin
        row0_next[w*REC_W+REC_PRICE_LO+:PRICE_W] = update_price;
        row0_next[w*REC_W+REC_QTY_LO+:QTY_W] = update_qty;
      end
      if (update && s2_match1_reg[w]) begin
        row1_next[w*REC_W+REC_PRICE_LO+:PRICE_W] = update_price;
        row1_next[w*REC_W+REC_QTY_LO+:QTY_W] = update_qty;
      end
      if ((remove && s2_match0_reg[w]) || (s2_scrub && s2_stale0_reg[w])) begin
        row0_next[w*REC_W+REC_VALID] = 1'b0;
      end
      if ((remove && s2_match1_reg[w]) || (s2_scrub && s2_stale1_reg[w])) begin
        row1_next[w*REC_W+REC_VALID] = 1'b0;
      end
    end
  end

  wire row0_changed = (insert && (|s2_insert0_reg)) ||
      ((update || remove) && (|s2_match0_reg)) || (s2_scrub && (|s2_stale0_reg));
  wire row1_changed = (insert && (|s2_insert1_reg)) ||
      ((update || remove) && (|s2_match1_reg)) || (s2_scrub && (|s2_stale1_reg));

  // Level operations of an applied message
  reg [1:0] ops;
  reg [`BOOK_OP_W-1:0] first_op;
  reg [PRICE_W-1:0] first_price;
  reg [QTY_W-1:0] first_qty;
  always @(*) begin
    ops = 2'd0;
    first_op = `BOOK_OP_NONE;
    first_price = s2_price_reg;
    first_qty = s2_qty_reg;
    if (insert) begin
      ops = 2'd1;
      first_op = `BOOK_OP_ADD;
    end else if (update && op_modify) begin
      if (!price_same) begin
        ops = 2'd2;
        first_op = `BOOK_OP_ADD;
      end else if (qty_above) begin
        ops = 2'd1;
        first_op = `BOOK_OP_ADD;
        first_qty = qty_up;
      end else if (!qty_same) begin
        ops = 2'd1;
        first_op = `BOOK_OP_SUB;
        first_qty = qty_down;
      end
    end else if (remove && !over_execute) begin
      ops = 2'd1;
      first_op = `BOOK_OP_SUB;
      first_price = s2_hit_price_reg;
      first_qty = op_delete ? s2_hit_qty_reg : s2_qty_reg;
    end else if (update) begin
      ops = 2'd1;
      first_op = `BOOK_OP_SUB;
      first_price = s2_hit_price_reg;
    end
  end

  // Entries: a failed message leaves one NONE entry with the STALE event,
  // and an applied message with no level operation leaves one NONE entry,
  // which the level stage counts in STALE when its group is dead there
  wire entry_only = applies && !failed && (ops == 2'd0);
  wire [1:0] entries = (s2_depth || s2_notice || failed || entry_only) ? 2'd1 :
      (applies ? ops : 2'd0);
  wire two_entries = applies && !failed && (ops == 2'd2);

  reg [LVL_W-1:0] first_entry;
  reg [LVL_W-1:0] second_entry;
  always @(*) begin
    first_entry = {LVL_W{1'b0}};
    first_entry[`BOOK_LVL_GROUP] = s2_group_reg;
    first_entry[`BOOK_LVL_ENTRY] = s2_entry_reg;
    first_entry[`BOOK_LVL_SIDE_INDEX] = s2_side_index_reg;
    first_entry[`BOOK_LVL_EPOCH] = s2_epoch_reg;
    first_entry[`BOOK_LVL_LAST] = !two_entries;
    if (s2_depth) begin
      first_entry[`BOOK_LVL_OP] = `BOOK_OP_DEPTH;
      first_entry[`BOOK_LVL_LEVEL] = s2_level_reg;
    end else if (s2_notice) begin
      first_entry[`BOOK_LVL_EVENT] = s2_event_reg;
      first_entry[`BOOK_LVL_STATE] = s2_state_reg;
    end else if (failed) begin
      first_entry[`BOOK_LVL_CLEAR] = s2_clear;
      first_entry[`BOOK_LVL_EVENT] = 1'b1;
      first_entry[`BOOK_LVL_STATE] = `BOOK_STATE_STALE;
    end else begin
      first_entry[`BOOK_LVL_OP] = first_op;
      first_entry[`BOOK_LVL_PRICE] = first_price;
      first_entry[`BOOK_LVL_QTY] = first_qty;
      first_entry[`BOOK_LVL_CLEAR] = s2_clear;
      if (s2_event_reg && !two_entries) begin
        first_entry[`BOOK_LVL_EVENT] = 1'b1;
        first_entry[`BOOK_LVL_STATE] = s2_state_reg;
      end
    end

    // Subtract at the old price of a repriced order
    second_entry = {LVL_W{1'b0}};
    second_entry[`BOOK_LVL_OP] = `BOOK_OP_SUB;
    second_entry[`BOOK_LVL_GROUP] = s2_group_reg;
    second_entry[`BOOK_LVL_ENTRY] = s2_entry_reg;
    second_entry[`BOOK_LVL_SIDE_INDEX] = s2_side_index_reg;
    second_entry[`BOOK_LVL_PRICE] = s2_hit_price_reg;
    second_entry[`BOOK_LVL_QTY] = s2_hit_qty_reg;
    second_entry[`BOOK_LVL_EVENT] = s2_event_reg;
    second_entry[`BOOK_LVL_STATE] = s2_state_reg;
    second_entry[`BOOK_LVL_LAST] = 1'b1;
    second_entry[`BOOK_LVL_EPOCH] = s2_epoch_reg;
  end

  // Stash
  wire [STASH-1:0] stash_valid_next = (stash_valid_reg & ~s2_stash_drop_reg &
      ~(remove ? s2_stash_match_reg : {STASH{1'b0}})) |
      (insert ? s2_stash_insert_reg : {STASH{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      stash_valid_reg <= {STASH{1'b0}};
    end else if (s2_valid_reg) begin
      stash_valid_reg <= stash_valid_next;
    end
  end

  integer s;
  always @(posedge clk) begin
    for (s = 0; s < STASH; s = s + 1) begin
      if (insert && s2_stash_insert_reg[s]) begin
        stash_rec_reg[s] <= new_rec;
      end else if (update && s2_stash_match_reg[s]) begin
        stash_rec_reg[s][`BOOK_REC_PRICE] <= update_price;
        stash_rec_reg[s][`BOOK_REC_QTY]   <= update_qty;
      end
    end
  end

  // Epochs, dead bits and order counts
  integer reset_group;
  always @(posedge clk) begin
    if (rst) begin
      for (reset_group = 0; reset_group < GROUPS; reset_group = reset_group + 1) begin
        epoch_reg[reset_group] <= {EPOCH_W{1'b0}};
        count_reg[reset_group] <= {COUNT_W{1'b0}};
      end
      dead_reg <= {GROUPS{1'b0}};
    end else if (s2_message) begin
      if (s2_clear) begin
        epoch_reg[s2_group_reg] <= s2_epoch_reg;
        count_reg[s2_group_reg] <= {{(COUNT_W - 1) {1'b0}}, insert};
      end else if (insert) begin
        count_reg[s2_group_reg] <= count_reg[s2_group_reg] + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (remove) begin
        count_reg[s2_group_reg] <= count_reg[s2_group_reg] - {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
      if (failed) begin
        dead_reg[s2_group_reg] <= 1'b1;
      end else if (s2_clear) begin
        dead_reg[s2_group_reg] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // O3: row writes, level entries, credits and reports

  always @(posedge clk) begin
    if (rst) begin
      s3_write0_reg <= 1'b0;
      s3_write1_reg <= 1'b0;
      lvl_valid_reg <= 1'b0;
      second_valid_reg <= 1'b0;
      credit_return_reg <= 2'd0;
      report_valid_reg <= 1'b0;
    end else begin
      s3_write0_reg <= s2_valid_reg && row0_changed;
      s3_write1_reg <= s2_valid_reg && row1_changed;
      lvl_valid_reg <= (s2_valid_reg && (entries != 2'd0)) || second_valid_reg;
      second_valid_reg <= s2_valid_reg && two_entries;
      credit_return_reg <= s2_valid_reg ? s2_credits_reg - entries : 2'd0;
      report_valid_reg <= failed || dropped;
    end
    if (s2_valid_reg) begin
      s3_addr0_reg <= s2_addr0_reg;
      s3_addr1_reg <= s2_addr1_reg;
      s3_row0_reg <= row0_next;
      s3_row1_reg <= row1_next;
      lvl_reg <= first_entry;
      second_reg <= second_entry;
      report_group_reg <= s2_group_reg;
      report_epoch_reg <= s2_epoch_reg;
      report_code_reg <= failed ? error_code : `BOOK_CODE_STALE;
    end else if (second_valid_reg) begin
      lvl_reg <= second_reg;
    end
  end

  assign lvl_valid = lvl_valid_reg;
  assign lvl = lvl_reg;
  assign credit_return = credit_return_reg;
  assign report_valid = report_valid_reg;
  assign report_group = report_group_reg;
  assign report_epoch = report_epoch_reg;
  assign report_code = report_code_reg;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_count
      assign order_count[group*COUNT_W+:COUNT_W] = count_reg[group];
    end
  endgenerate

endmodule
