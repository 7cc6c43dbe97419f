// Level stage of the order-book builder
//
// Each book side keeps its price levels in a root row of up to 16 leaves
// and leaf rows of up to 16 levels, both in single-port RAMs. An operation
// reads its root in L0 and its leaf in L2, commits in L4 and writes in L5,
// and a split writes its new leaf in L7. Two bypasses, the new root row from
// L5 into L1 and a split's new leaf row into L3, keep one operation per slot
// on different book sides and one per two slots on the same one. A split in
// L4 cancels the operation in L2 and starts it again at once, so that L7
// gets the write cycle which that operation would have used in L5.
`include "adm_book_defs.vh"

module adm_book_levels #(
    parameter GROUPS = 16,
    parameter LEAF_BITS = 10
) (
    input wire clk,
    input wire rst,
    input wire slot_phase,

    // Level entries from the order stage
    input wire lvl_valid,
    input wire [`BOOK_LVL_W-1:0] lvl,
    output wire credit_return,

    // Leaf allocation
    input wire [`BOOK_PREFETCH_W-1:0] alloc_count,
    input wire [LEAF_BITS-1:0] alloc_head,
    input wire alloc_pending,
    output wire alloc_take,
    output wire [`BOOK_GROUP_W-1:0] alloc_take_group,
    output wire alloc_release_valid,
    output wire [LEAF_BITS-1:0] alloc_release_leaf,
    output wire [`BOOK_GROUP_W-1:0] alloc_release_group,
    output wire alloc_clear_valid,
    output wire [`BOOK_GROUP_W-1:0] alloc_clear_group,
    input wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves,
    input wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] leaf_ceiling,

    // Top table writes
    output wire top_valid,
    output wire [`BOOK_GROUP_W-1:0] top_group,
    output wire [`BOOK_ENTRY_W-1:0] top_entry,
    output wire [`BOOK_SIDE_W-1:0] top_side_index,
    output wire [`BOOK_PRICE_W-1:0] top_price,
    output wire [`BOOK_QTY_W-1:0] top_qty,
    output wire top_present,

    // Publisher events
    output wire event_valid,
    output wire [`BOOK_GROUP_W-1:0] event_group,
    output wire [`BOOK_EVENT_W-1:0] event_kind,

    // Error reports
    output wire report_valid,
    output wire [`BOOK_GROUP_W-1:0] report_group,
    output wire [`BOOK_EPOCH_W-1:0] report_epoch,
    output wire [`BOOK_CODE_W-1:0] report_code,

    // Depth read results
    output wire depth_done,
    output wire depth_found,
    output wire [`BOOK_PRICE_W-1:0] depth_price,
    output wire [`BOOK_LQTY_W-1:0] depth_qty
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam SIDES = GROUPS * `BOOK_ENTRIES;
  localparam ROOT_ADDR_W = $clog2(SIDES);
  localparam GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam ROOT_W = `BOOK_ROOT_ROW_W;
  localparam LEAF_W = `BOOK_LEAF_ROW_W;
  localparam ENTRY_W = `BOOK_ROOT_ENTRY_W;
  localparam LEVELS = `BOOK_LEAF_LEVELS;
  localparam LEAVES = `BOOK_ROOT_LEAVES;
  localparam COUNT_W = `BOOK_COUNT_W;
  localparam LQTY_W = `BOOK_LQTY_W;
  localparam LEVEL_W = `BOOK_LEVEL_W;
  localparam CEIL_W = `BOOK_LEAF_COUNT_W;
  localparam [COUNT_W-1:0] FULL_COUNT = 5'd16;

  wire read_cycle = !slot_phase;

  // Operations in L1 to L7, and splits in L6 and L7
  reg [7:1] stage_reg;
  reg [7:6] split_stage_reg;

  // Split in L4 with an operation in L2, and the replay of that operation
  wire split_ahead;
  wire replay;

  // -------------------------------------------------------------------------
  // Entry FIFO
  // -------------------------------------------------------------------------

  wire pop;
  wire head_valid;
  wire [`BOOK_LVL_W-1:0] head;

  adm_book_levels_fifo #(
      .DEPTH(`BOOK_LVL_FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst(rst),
      .push(lvl_valid),
      .push_data(lvl),
      .pop(pop),
      .head_valid(head_valid),
      .head(head)
  );

  wire [`BOOK_OP_W-1:0] head_op = head[`BOOK_LVL_OP];
  wire [GROUP_W-1:0] head_group = head[`BOOK_LVL_GROUP];
  wire [`BOOK_SIDE_W-1:0] head_side = head[`BOOK_LVL_SIDE_INDEX];
  wire head_clear = head[`BOOK_LVL_CLEAR];
  wire head_book = head_op != `BOOK_OP_NONE;
  wire head_add = head_op == `BOOK_OP_ADD;

  // -------------------------------------------------------------------------
  // Stage registers
  // -------------------------------------------------------------------------

  // Operations enter only in read cycles, so the stages pair up and each
  // register below holds its operation for two cycles. P1 serves L1 and L2,
  // R1 serves L2 and L3, P3 serves L3 and L4, R3 serves L4, and P5 serves L5
  // to L7. The operation behind a split never reaches L3, so P5 is not
  // reloaded before the L7 write.

  reg [`BOOK_OP_W-1:0] p1_op_reg;
  reg [GROUP_W-1:0] p1_group_reg;
  reg [`BOOK_ENTRY_W-1:0] p1_entry_reg;
  reg [`BOOK_SIDE_W-1:0] p1_side_reg;
  reg [`BOOK_PRICE_W-1:0] p1_price_reg;
  reg [`BOOK_QTY_W-1:0] p1_qty_reg;
  reg p1_event_reg;
  reg [`BOOK_STATE_W-1:0] p1_state_reg;
  reg p1_last_reg;
  reg [`BOOK_EPOCH_W-1:0] p1_epoch_reg;
  reg p1_bypass_reg;

  reg [COUNT_W-1:0] r1_nleaves_reg;
  reg [LEAVES-1:0] r1_onehot_reg;
  reg [LEAVES-1:0] r1_after_reg;
  reg [LEAF_BITS-1:0] r1_ptr_reg;
  reg [COUNT_W-1:0] r1_count_reg;
  reg r1_may_split_reg;
  reg r1_leaf_read_reg;
  reg r1_depth_found_reg;
  reg [7:0] r1_depth_base_reg;

  reg [`BOOK_OP_W-1:0] p3_op_reg;
  reg [GROUP_W-1:0] p3_group_reg;
  reg [`BOOK_ENTRY_W-1:0] p3_entry_reg;
  reg [`BOOK_SIDE_W-1:0] p3_side_reg;
  reg [`BOOK_PRICE_W-1:0] p3_price_reg;
  reg [`BOOK_QTY_W-1:0] p3_qty_reg;
  reg p3_event_reg;
  reg [`BOOK_STATE_W-1:0] p3_state_reg;
  reg p3_last_reg;
  reg [`BOOK_EPOCH_W-1:0] p3_epoch_reg;
  reg [LEAVES*ENTRY_W-1:0] p3_root_reg;
  reg [COUNT_W-1:0] p3_nleaves_reg;
  reg [LEAVES-1:0] p3_onehot_reg;
  reg [LEAVES-1:0] p3_after_reg;
  reg [LEAF_BITS-1:0] p3_ptr_reg;
  reg [COUNT_W-1:0] p3_count_reg;
  reg p3_may_split_reg;
  reg p3_depth_found_reg;
  reg [3:0] p3_offset_reg;
  reg p3_leaf_bypass_reg;

  reg [LEVELS-1:0] r3_equal_reg;
  reg [LEVELS-1:0] r3_better_reg;
  reg [LEVELS-1:0] r3_empties_reg;
  reg [LEVELS*LQTY_W-1:0] r3_sums_reg;
  reg [LEVEL_W-1:0] r3_depth_level_reg;

  reg [GROUP_W-1:0] p5_group_reg;
  reg [`BOOK_ENTRY_W-1:0] p5_entry_reg;
  reg [`BOOK_SIDE_W-1:0] p5_side_reg;
  reg [`BOOK_EPOCH_W-1:0] p5_epoch_reg;
  reg p5_root_we_reg;
  reg [ROOT_W-1:0] p5_root_reg;
  reg p5_leaf_we_reg;
  reg [LEAF_BITS-1:0] p5_leaf_addr_reg;
  reg [LEAF_W-1:0] p5_leaf_row_reg;
  // The row counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COUNT_W-1:0] p5_leaf_count_reg;
  reg [COUNT_W-1:0] p5_move_count_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg p5_move_we_reg;
  reg [LEAF_BITS-1:0] p5_new_leaf_reg;
  reg [LEAF_W-1:0] p5_move_row_reg;
  reg p5_take_reg;
  reg p5_release_reg;
  reg [LEAF_BITS-1:0] p5_release_leaf_reg;
  reg p5_top_we_reg;
  reg p5_top_present_reg;
  reg [`BOOK_PRICE_W-1:0] p5_top_price_reg;
  reg [`BOOK_QTY_W-1:0] p5_top_qty_reg;
  reg p5_event_we_reg;
  reg [`BOOK_EVENT_W-1:0] p5_event_kind_reg;
  reg p5_report_we_reg;
  reg [`BOOK_CODE_W-1:0] p5_report_code_reg;
  reg p5_depth_reg;
  reg p5_depth_found_reg;
  reg [LEVEL_W-1:0] p5_depth_level_reg;

  // Book side and group state
  // Sized to the address space, so a read never runs past the array
  reg [(1<<ROOT_ADDR_W)-1:0] root_valid_reg;
  reg [GROUPS-1:0] dead_reg;
  reg first_reg;
  reg clear_done_reg;
  reg [1:0] clear_recent_reg;
  reg credit_reg;

  // -------------------------------------------------------------------------
  // L0: hazards, pop, root read, clear
  // -------------------------------------------------------------------------

  wire busy = |stage_reg;
  wire p1_writes = (p1_op_reg == `BOOK_OP_ADD) || (p1_op_reg == `BOOK_OP_SUB);
  wire p3_writes = (p3_op_reg == `BOOK_OP_ADD) || (p3_op_reg == `BOOK_OP_SUB);

  // A clear waits for an empty pipeline and then holds its entry one more
  // slot, so the leaves it frees are visible to the allocation check.
  wire clear_wait = head_valid && head_clear && !clear_done_reg;
  wire clear_apply = read_cycle && !rst && clear_wait && !busy;

  wire side_hazard = stage_reg[2] && p1_writes && head_book && (p1_side_reg == head_side);

  // Leaf supply
  // The ops in L2 and L4 may each take a queued leaf before ours reaches L4.
  // Leaves freed in flight show up in pending or the queue within a few
  // cycles, so we wait while any may still come. A replayed op is not
  // checked again, because the only take between its two starts is that of
  // the split, which its first check already counted.
  wire [1:0] takes_ahead = {1'b0, stage_reg[2] && r1_may_split_reg} +
      {1'b0, stage_reg[4] && p3_may_split_reg};
  wire queue_short = alloc_count <= {{(`BOOK_PREFETCH_W - 2) {1'b0}}, takes_ahead};
  wire leaf_may_come = alloc_pending || busy || (clear_recent_reg != 2'b00);
  wire alloc_hazard = head_add && queue_short && leaf_may_come;

  // The FIFO waits for the replay of the op behind a split, which is still
  // in P1 because nothing has popped since.
  assign pop = read_cycle && !rst && head_valid && !clear_wait && !side_hazard && !split_ahead &&
      !alloc_hazard;

  // Root read of the popped or the replayed op
  // The read and its address follow split_ahead rather than the replay, to
  // keep the capacity checks off the RAM pins. A split that then fails on
  // capacity leaves a wasted read.
  wire p1_book = p1_op_reg != `BOOK_OP_NONE;
  wire [`BOOK_SIDE_W-1:0] start_side = split_ahead ? p1_side_reg : head_side;
  wire root_read = (pop && head_book) || (split_ahead && p1_book);
  wire root_bypass_next = stage_reg[4] && p3_writes && (p3_side_reg == start_side);

  always @(posedge clk) begin
    if (pop || replay) begin
      p1_bypass_reg <= root_bypass_next;
    end
    if (pop) begin
      p1_op_reg <= head_op;
      p1_group_reg <= head_group;
      p1_entry_reg <= head[`BOOK_LVL_ENTRY];
      p1_side_reg <= head_side;
      p1_price_reg <= head[`BOOK_LVL_PRICE];
      p1_qty_reg <= head[`BOOK_LVL_QTY];
      p1_event_reg <= head[`BOOK_LVL_EVENT];
      p1_state_reg <= head[`BOOK_LVL_STATE];
      p1_last_reg <= head[`BOOK_LVL_LAST];
      p1_epoch_reg <= head[`BOOK_LVL_EPOCH];
    end
  end

  // -------------------------------------------------------------------------
  // Root RAM, read in L0 and written in L5
  // -------------------------------------------------------------------------

  wire root_write = stage_reg[5] && p5_root_we_reg;
  wire [ROOT_ADDR_W-1:0] root_addr = root_write ? p5_side_reg[ROOT_ADDR_W-1:0]
      : start_side[ROOT_ADDR_W-1:0];
  wire [ROOT_W-1:0] root_rd_data;

  adm_book_ram #(
      .WIDTH(ROOT_W),
      .DEPTH(SIDES)
  ) u_roots (
      .clk(clk),
      .en(root_read || root_write),
      .we(root_write),
      .addr(root_addr),
      .wr_data(p5_root_reg),
      .rd_data(root_rd_data)
  );

  // -------------------------------------------------------------------------
  // L1: root bypass, leaf choice, depth leaf search
  // -------------------------------------------------------------------------

  // The op two slots ahead on the same book side commits in our L0, so its
  // new root row is taken from P5 rather than from the RAM.
  wire [ROOT_W-1:0] root_row = (p1_bypass_reg && p5_root_we_reg) ? p5_root_reg : root_rd_data;
  wire root_valid = root_valid_reg[p1_side_reg[ROOT_ADDR_W-1:0]];
  wire p1_ask = p1_entry_reg[0];

  // Only the pointer and count of a chosen entry are used here, and a found
  // level has a base below 256
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] choose_nleaves;
  wire [LEAVES-1:0] choose_onehot;
  wire [LEAVES-1:0] choose_after;
  wire [ENTRY_W-1:0] choose_entry;
  wire choose_depth_found;
  wire [ENTRY_W-1:0] choose_depth_entry;
  wire [`BOOK_DEPTH_W-1:0] choose_depth_base;
  /* verilator lint_on UNUSEDSIGNAL */

  adm_book_levels_choose u_choose (
      .root_row(root_row),
      .root_valid(root_valid),
      .ask(p1_ask),
      .price(p1_price_reg),
      .level(p1_qty_reg[7:0]),
      .nleaves(choose_nleaves),
      .leaf_onehot(choose_onehot),
      .leaf_after(choose_after),
      .leaf_entry(choose_entry),
      .depth_found(choose_depth_found),
      .depth_entry(choose_depth_entry),
      .depth_base(choose_depth_base)
  );

  wire p1_add = p1_op_reg == `BOOK_OP_ADD;
  wire p1_depth = p1_op_reg == `BOOK_OP_DEPTH;
  wire side_empty = choose_nleaves == {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] chosen_count = side_empty ? {COUNT_W{1'b0}} : choose_entry[`BOOK_ROOT_COUNT];
  // The pointer field is 10 bits at every size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] chosen_ptr = p1_depth ? choose_depth_entry[`BOOK_ROOT_PTR]
      : choose_entry[`BOOK_ROOT_PTR];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      r1_nleaves_reg <= choose_nleaves;
      r1_onehot_reg <= choose_onehot;
      r1_after_reg <= choose_after;
      r1_ptr_reg <= chosen_ptr[LEAF_BITS-1:0];
      r1_count_reg <= chosen_count;
      r1_may_split_reg <= p1_add && (side_empty || (chosen_count == FULL_COUNT));
      r1_leaf_read_reg <= p1_depth ? choose_depth_found : (p1_writes && !side_empty);
      r1_depth_found_reg <= choose_depth_found;
      r1_depth_base_reg <= choose_depth_base[7:0];
    end
  end

  // -------------------------------------------------------------------------
  // L2: leaf read, depth offset
  // -------------------------------------------------------------------------

  wire leaf_read = stage_reg[2] && r1_leaf_read_reg;
  wire leaf_write_first = stage_reg[5] && p5_leaf_we_reg;
  wire leaf_write_second = split_stage_reg[7];

  // A split ahead of us in L6 writes its new leaf in our L3, after our read
  wire leaf_bypass_next = stage_reg[6] && p5_move_we_reg && (p5_new_leaf_reg == r1_ptr_reg);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] depth_offset = p1_qty_reg[7:0] - r1_depth_base_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      p3_op_reg <= p1_op_reg;
      p3_group_reg <= p1_group_reg;
      p3_entry_reg <= p1_entry_reg;
      p3_side_reg <= p1_side_reg;
      p3_price_reg <= p1_price_reg;
      p3_qty_reg <= p1_qty_reg;
      p3_event_reg <= p1_event_reg;
      p3_state_reg <= p1_state_reg;
      p3_last_reg <= p1_last_reg;
      p3_epoch_reg <= p1_epoch_reg;
      p3_root_reg <= root_row[LEAVES*ENTRY_W-1:0];
      p3_nleaves_reg <= r1_nleaves_reg;
      p3_onehot_reg <= r1_onehot_reg;
      p3_after_reg <= r1_after_reg;
      p3_ptr_reg <= r1_ptr_reg;
      p3_count_reg <= r1_count_reg;
      p3_may_split_reg <= r1_may_split_reg;
      p3_depth_found_reg <= r1_depth_found_reg;
      p3_offset_reg <= depth_offset[3:0];
      p3_leaf_bypass_reg <= leaf_bypass_next;
    end
  end

  // -------------------------------------------------------------------------
  // Leaf RAM, read in L2 and written in L5 and L7
  // -------------------------------------------------------------------------

  wire [LEAF_BITS-1:0] leaf_addr = leaf_write_first ? p5_leaf_addr_reg
      : (leaf_write_second ? p5_new_leaf_reg : r1_ptr_reg);
  wire [LEAF_W-1:0] leaf_wr_data = leaf_write_first ? p5_leaf_row_reg : p5_move_row_reg;
  wire [LEAF_W-1:0] leaf_rd_data;

  adm_book_ram #(
      .WIDTH(LEAF_W),
      .DEPTH(1 << LEAF_BITS)
  ) u_leaves (
      .clk(clk),
      .en(leaf_read || leaf_write_first || leaf_write_second),
      .we(leaf_write_first || leaf_write_second),
      .addr(leaf_addr),
      .wr_data(leaf_wr_data),
      .rd_data(leaf_rd_data)
  );

  // -------------------------------------------------------------------------
  // L3: leaf bypass, compares and sums
  // -------------------------------------------------------------------------

  wire [LEAF_W-1:0] leaf_row = p3_leaf_bypass_reg ? p5_move_row_reg : leaf_rd_data;
  wire p3_add = p3_op_reg == `BOOK_OP_ADD;
  wire p3_sub = p3_op_reg == `BOOK_OP_SUB;
  wire p3_depth = p3_op_reg == `BOOK_OP_DEPTH;

  wire [LEVELS-1:0] compare_equal;
  wire [LEVELS-1:0] compare_better;
  wire [LEVELS-1:0] compare_empties;
  wire [LEVELS*LQTY_W-1:0] compare_sums;
  wire [LEVEL_W-1:0] compare_depth_level;

  adm_book_levels_compare u_compare (
      .leaf_row(leaf_row),
      .leaf_count(p3_count_reg),
      .ask(p3_entry_reg[0]),
      .subtract(p3_sub),
      .price(p3_price_reg),
      .qty(p3_qty_reg),
      .depth_offset(p3_offset_reg),
      .equal(compare_equal),
      .better(compare_better),
      .empties(compare_empties),
      .sums(compare_sums),
      .depth_level(compare_depth_level)
  );

  always @(posedge clk) begin
    if (stage_reg[3]) begin
      r3_equal_reg <= compare_equal;
      r3_better_reg <= compare_better;
      r3_empties_reg <= compare_empties;
      r3_sums_reg <= compare_sums;
      r3_depth_level_reg <= compare_depth_level;
    end
  end

  // -------------------------------------------------------------------------
  // L4: commit
  // -------------------------------------------------------------------------

  wire leaf_changed;
  wire leaf_create;
  wire leaf_split;
  wire leaf_freed;
  wire need_leaf;
  wire [LEAF_W-1:0] keep_row;
  wire [COUNT_W-1:0] keep_count;
  wire [LEVEL_W-1:0] keep_first;
  wire [LEAF_W-1:0] move_row;
  wire [COUNT_W-1:0] move_count;
  wire [LEVEL_W-1:0] move_first;

  adm_book_levels_leaf u_leaf (
      .leaf_row(leaf_row),
      .leaf_count(p3_count_reg),
      .side_empty(p3_nleaves_reg == {COUNT_W{1'b0}}),
      .add(p3_add),
      .subtract(p3_sub),
      .price(p3_price_reg),
      .qty(p3_qty_reg),
      .equal(r3_equal_reg),
      .better(r3_better_reg),
      .empties(r3_empties_reg),
      .sums(r3_sums_reg),
      .changed(leaf_changed),
      .create(leaf_create),
      .split(leaf_split),
      .freed(leaf_freed),
      .need_leaf(need_leaf),
      .keep_row(keep_row),
      .keep_count(keep_count),
      .keep_first(keep_first),
      .move_row(move_row),
      .move_count(move_count),
      .move_first(move_first)
  );

  wire [ ROOT_W-1:0] new_root;
  wire [COUNT_W-1:0] new_nleaves;

  adm_book_levels_root #(
      .LEAF_BITS(LEAF_BITS)
  ) u_root (
      .root_entries(p3_root_reg),
      .nleaves(p3_nleaves_reg),
      .leaf_onehot(p3_onehot_reg),
      .leaf_after(p3_after_reg),
      .create(leaf_create),
      .split(leaf_split),
      .freed(leaf_freed),
      .new_leaf(alloc_head),
      .keep_count(keep_count),
      .keep_first(keep_first),
      .move_count(move_count),
      .move_first(move_first),
      .new_row(new_root),
      .new_nleaves(new_nleaves)
  );

  // Capacity
  wire [CEIL_W-1:0] group_used = group_leaves[p3_group_reg*CEIL_W+:CEIL_W];
  wire [CEIL_W-1:0] group_ceiling = leaf_ceiling[p3_group_reg*CEIL_W+:CEIL_W];
  wire ceiling_hit = group_used >= group_ceiling;
  wire queue_empty = alloc_count == {`BOOK_PREFETCH_W{1'b0}};
  wire side_full = p3_nleaves_reg == FULL_COUNT;

  // Dead groups and events
  wire dead = dead_reg[p3_group_reg[GROUP_INDEX_W-1:0]] && !p3_depth;
  wire book_op = p3_add || p3_sub;
  wire stale_event = p3_event_reg && (p3_state_reg == `BOOK_STATE_STALE);
  wire live_event = p3_event_reg && (p3_state_reg == `BOOK_STATE_LIVE);
  wire capacity_error = !dead && book_op && need_leaf && (queue_empty || (leaf_split && side_full) ||
      ceiling_hit);
  wire commit = !dead && !capacity_error && book_op && leaf_changed;
  wire stale_report = dead && first_reg && !stale_event;

  // Cancel and replay
  // The op in L2 would write in our L7 cycle. It has read but written
  // nothing, so it drops out before L3 and starts again in this read cycle.
  // A split that fails on capacity writes no second leaf and cancels nothing.
  assign split_ahead = stage_reg[4] && stage_reg[2] && leaf_split;
  assign replay = split_ahead && commit;

  // Published value before and after
  wire [LEVEL_W-1:0] old_first = p3_root_reg[`BOOK_ROOT_FIRST];
  wire [LEVEL_W-1:0] new_first = new_root[`BOOK_ROOT_FIRST];
  wire old_present = p3_nleaves_reg != {COUNT_W{1'b0}};
  wire new_present = new_nleaves != {COUNT_W{1'b0}};
  wire [`BOOK_QTY_W-1:0] old_top_qty = saturate(old_first[`BOOK_LEVEL_QTY]);
  wire [`BOOK_QTY_W-1:0] new_top_qty = saturate(new_first[`BOOK_LEVEL_QTY]);
  wire top_changed = (old_present != new_present) || (new_present &&
      ((old_first[`BOOK_LEVEL_PRICE] != new_first[`BOOK_LEVEL_PRICE]) ||
      (old_top_qty != new_top_qty)));

  function [`BOOK_QTY_W-1:0] saturate;
    input [LQTY_W-1:0] value;
    begin
      saturate = (|value[LQTY_W-1:`BOOK_QTY_W]) ? `BOOK_QTY_MAX : value[`BOOK_QTY_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (stage_reg[4]) begin
      p5_group_reg <= p3_group_reg;
      p5_entry_reg <= p3_entry_reg;
      p5_side_reg <= p3_side_reg;
      p5_epoch_reg <= p3_epoch_reg;
      p5_root_we_reg <= commit;
      p5_root_reg <= new_root;
      p5_leaf_we_reg <= commit && !leaf_freed;
      p5_leaf_addr_reg <= leaf_create ? alloc_head : p3_ptr_reg;
      p5_leaf_row_reg <= leaf_create ? move_row : keep_row;
      p5_leaf_count_reg <= leaf_create ? move_count : keep_count;
      p5_move_we_reg <= commit && leaf_split;
      p5_new_leaf_reg <= alloc_head;
      p5_move_row_reg <= move_row;
      p5_move_count_reg <= move_count;
      p5_take_reg <= commit && need_leaf;
      p5_release_reg <= commit && leaf_freed;
      p5_release_leaf_reg <= p3_ptr_reg;
      p5_top_we_reg <= commit && top_changed;
      p5_top_present_reg <= new_present;
      p5_top_price_reg <= new_present ? new_first[`BOOK_LEVEL_PRICE] : {`BOOK_PRICE_W{1'b0}};
      p5_top_qty_reg <= new_present ? new_top_qty : {`BOOK_QTY_W{1'b0}};
      p5_event_we_reg <= !dead && (capacity_error || stale_event || live_event);
      p5_event_kind_reg <= (capacity_error || stale_event) ? `BOOK_EVENT_STALE : `BOOK_EVENT_LIVE;
      p5_report_we_reg <= capacity_error || stale_report;
      p5_report_code_reg <= capacity_error ? `BOOK_CODE_LEVEL_FULL : `BOOK_CODE_STALE;
      p5_depth_reg <= p3_depth;
      p5_depth_found_reg <= p3_depth && p3_depth_found_reg;
      p5_depth_level_reg <= p3_depth_found_reg ? r3_depth_level_reg : {LEVEL_W{1'b0}};
    end
  end

  // -------------------------------------------------------------------------
  // Control state
  // -------------------------------------------------------------------------

  integer g;

  always @(posedge clk) begin
    if (rst) begin
      stage_reg <= 7'd0;
      split_stage_reg <= 2'b00;
      root_valid_reg <= {(1 << ROOT_ADDR_W) {1'b0}};
      dead_reg <= {GROUPS{1'b0}};
      first_reg <= 1'b1;
      clear_done_reg <= 1'b0;
      clear_recent_reg <= 2'b00;
      credit_reg <= 1'b0;
    end else begin
      stage_reg <= {stage_reg[6:3], stage_reg[2] && !replay, stage_reg[1], pop || replay};
      split_stage_reg <= {split_stage_reg[6], stage_reg[5] && p5_move_we_reg};
      clear_recent_reg <= {clear_recent_reg[0], clear_apply};
      credit_reg <= pop;

      if (clear_apply) begin
        clear_done_reg <= 1'b1;
      end else if (pop) begin
        clear_done_reg <= 1'b0;
      end

      // Clear of a group
      if (clear_apply) begin
        dead_reg[head_group[GROUP_INDEX_W-1:0]] <= 1'b0;
        for (g = 0; g < GROUPS; g = g + 1) begin
          if (head_group == g[GROUP_W-1:0]) begin
            root_valid_reg[g*`BOOK_ENTRIES+:`BOOK_ENTRIES] <= {`BOOK_ENTRIES{1'b0}};
          end
        end
      end

      // Commit
      if (stage_reg[4]) begin
        if (commit) begin
          root_valid_reg[p3_side_reg[ROOT_ADDR_W-1:0]] <= new_present;
        end
        if (!dead && (capacity_error || stale_event)) begin
          dead_reg[p3_group_reg[GROUP_INDEX_W-1:0]] <= 1'b1;
        end
        if (!p3_depth) begin
          first_reg <= p3_last_reg;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  assign credit_return = credit_reg;

  assign alloc_take = stage_reg[5] && p5_take_reg;
  assign alloc_take_group = p5_group_reg;
  assign alloc_release_valid = stage_reg[5] && p5_release_reg;
  assign alloc_release_leaf = p5_release_leaf_reg;
  assign alloc_release_group = p5_group_reg;
  assign alloc_clear_valid = clear_apply;
  assign alloc_clear_group = head_group;

  assign top_valid = stage_reg[5] && p5_top_we_reg;
  assign top_group = p5_group_reg;
  assign top_entry = p5_entry_reg;
  assign top_side_index = p5_side_reg;
  assign top_price = p5_top_price_reg;
  assign top_qty = p5_top_qty_reg;
  assign top_present = p5_top_present_reg;

  // A clear is only applied with the pipeline empty, so it never meets an
  // L5 event.
  assign event_valid = clear_apply || (stage_reg[5] && p5_event_we_reg);
  assign event_group = clear_apply ? head_group : p5_group_reg;
  assign event_kind = clear_apply ? `BOOK_EVENT_CLEAR : p5_event_kind_reg;

  assign report_valid = stage_reg[5] && p5_report_we_reg;
  assign report_group = p5_group_reg;
  assign report_epoch = p5_epoch_reg;
  assign report_code = p5_report_code_reg;

  assign depth_done = stage_reg[5] && p5_depth_reg;
  assign depth_found = p5_depth_found_reg;
  assign depth_price = p5_depth_level_reg[`BOOK_LEVEL_PRICE];
  assign depth_qty = p5_depth_level_reg[`BOOK_LEVEL_QTY];

endmodule
