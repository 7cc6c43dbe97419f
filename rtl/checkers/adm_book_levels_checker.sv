// Bound assertions for adm_book_levels
`include "adm_book_defs.vh"

module adm_book_levels_checker #(
    parameter GROUPS = 16,
    parameter LEAF_BITS = 10
) (
    input logic clk,
    input logic rst,
    input logic slot_phase,
    input logic lvl_valid,
    input logic pop,
    input logic credit_return,
    input logic [7:1] stage_reg,
    input logic clear_apply,

    // Cancel and replay
    input logic split_ahead,
    input logic replay,
    input logic [`BOOK_OP_W-1:0] replay_op,
    input logic [`BOOK_SIDE_W-1:0] replay_side,
    input logic [`BOOK_SIDE_W-1:0] split_side,

    // Root RAM
    input logic root_read,
    input logic root_write,
    input logic [`BOOK_SIDE_W-1:0] root_write_side,
    input logic [`BOOK_ROOT_ROW_W-1:0] root_wr_data,
    input logic [`BOOK_GROUP_W-1:0] write_group,
    input logic write_ask,

    // Leaf RAM
    input logic leaf_read,
    input logic leaf_write_first,
    input logic leaf_write_second,
    input logic [LEAF_BITS-1:0] leaf_addr,
    input logic [`BOOK_LEAF_ROW_W-1:0] leaf_wr_data,
    input logic [`BOOK_COUNT_W-1:0] leaf_count_first,
    input logic [`BOOK_COUNT_W-1:0] leaf_count_second,

    // Leaf allocation
    input logic [`BOOK_PREFETCH_W-1:0] alloc_count,
    input logic [LEAF_BITS-1:0] alloc_head,
    input logic [LEAF_BITS-1:0] take_leaf,
    input logic alloc_take,
    input logic [`BOOK_GROUP_W-1:0] alloc_take_group,
    input logic alloc_release_valid,
    input logic [LEAF_BITS-1:0] alloc_release_leaf,
    input logic [`BOOK_GROUP_W-1:0] alloc_release_group,
    input logic alloc_clear_valid,
    input logic [`BOOK_GROUP_W-1:0] alloc_clear_group,

    // Results
    input logic top_valid,
    input logic [`BOOK_GROUP_W-1:0] top_group,
    input logic [`BOOK_SIDE_W-1:0] top_side_index,
    input logic [`BOOK_PRICE_W-1:0] top_price,
    input logic [`BOOK_QTY_W-1:0] top_qty,
    input logic top_present,
    input logic event_valid,
    input logic [`BOOK_EVENT_W-1:0] event_kind,
    input logic report_valid,
    input logic depth_done
);

  localparam LEAVES = 1 << LEAF_BITS;
  localparam ENTRY_W = `BOOK_ROOT_ENTRY_W;
  localparam LEVEL_W = `BOOK_LEVEL_W;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] FIFO_DEPTH = `BOOK_LVL_FIFO_DEPTH;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  function automatic bit better(bit ask, logic [31:0] a, logic [31:0] b);
    return ask ? ($signed(a) < $signed(b)) : ($signed(a) > $signed(b));
  endfunction

  // Root row: 0 to 16 leaves, each with 1 to 16 levels and a quantity, in
  // strict price order by first level
  function automatic bit root_row_ok(logic [`BOOK_ROOT_ROW_W-1:0] row, bit ask);
    logic [ENTRY_W-1:0] entry;
    logic [ENTRY_W-1:0] next;
    int nleaves = row[`BOOK_ROOT_NLEAVES];
    if (nleaves > 16) return 0;
    for (int i = 0; i < nleaves; i++) begin
      entry = row[i*ENTRY_W+:ENTRY_W];
      if (entry[`BOOK_ROOT_COUNT] == 0 || entry[`BOOK_ROOT_COUNT] > 16) return 0;
      if (entry[`BOOK_ROOT_FIRST_QTY] == 0) return 0;
      if (entry[`BOOK_ROOT_PTR] >= LEAVES) return 0;
      if (i + 1 < nleaves) begin
        next = row[(i+1)*ENTRY_W+:ENTRY_W];
        if (!better(ask, entry[`BOOK_ROOT_FIRST_PRICE], next[`BOOK_ROOT_FIRST_PRICE])) return 0;
      end
    end
    return 1;
  endfunction

  // Leaf row: strict price order and a quantity on every level in use
  function automatic bit leaf_row_ok(logic [`BOOK_LEAF_ROW_W-1:0] row, int count, bit ask);
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] next;
    if (count == 0 || count > 16) return 0;
    for (int j = 0; j < count; j++) begin
      level = row[j*LEVEL_W+:LEVEL_W];
      if (level[`BOOK_LEVEL_QTY] == 0) return 0;
      if (j + 1 < count) begin
        next = row[(j+1)*LEVEL_W+:LEVEL_W];
        if (!better(ask, level[`BOOK_LEVEL_PRICE], next[`BOOK_LEVEL_PRICE])) return 0;
      end
    end
    return 1;
  endfunction

  // The entry of the leaf written in L5 carries its count and first level
  function automatic bit leaf_matches_root(
      logic [`BOOK_ROOT_ROW_W-1:0] row, logic [`BOOK_LEAF_ROW_W-1:0] leaf, int leaf_ptr, int count);
    logic [ENTRY_W-1:0] entry;
    int nleaves = row[`BOOK_ROOT_NLEAVES];
    for (int i = 0; i < nleaves; i++) begin
      entry = row[i*ENTRY_W+:ENTRY_W];
      if (entry[`BOOK_ROOT_PTR] == leaf_ptr) begin
        return (entry[`BOOK_ROOT_COUNT] == count) && (entry[`BOOK_ROOT_FIRST] == leaf[LEVEL_W-1:0]);
      end
    end
    return 0;
  endfunction

  function automatic logic [`BOOK_QTY_W-1:0] saturate(logic [`BOOK_LQTY_W-1:0] qty);
    return (qty > `BOOK_LQTY_W'(`BOOK_QTY_MAX)) ? `BOOK_QTY_MAX : qty[`BOOK_QTY_W-1:0];
  endfunction

  // -------------------------------------------------------------------------
  // Entry FIFO
  // -------------------------------------------------------------------------

  logic [COUNT_W-1:0] fifo_count_reg;
  always_ff @(posedge clk) begin
    if (rst) fifo_count_reg <= '0;
    else fifo_count_reg <= fifo_count_reg + COUNT_W'(lvl_valid) - COUNT_W'(pop);
  end

  a_credit_after_reset :
  assert property (disable iff (1'b0) rst |=> !credit_return && !event_valid && !top_valid);

  default disable iff (rst || rst_sampled); a_fifo_no_overflow :
  assert property (lvl_valid |-> fifo_count_reg < FIFO_DEPTH)
  else $error("levels: entry pushed into a full FIFO");
  a_fifo_no_underflow :
  assert property (pop |-> fifo_count_reg != 0)
  else $error("levels: pop of an empty FIFO");
  a_credit_per_pop :
  assert property (credit_return == $past(pop))
  else $error("levels: credit not returned one cycle after its pop");

  // -------------------------------------------------------------------------
  // Slot schedule of both RAMs
  // -------------------------------------------------------------------------

  a_root_read_cycle :
  assert property (root_read |-> !slot_phase)
  else $error("levels: root read in a write cycle");
  a_root_write_cycle :
  assert property (root_write |-> slot_phase)
  else $error("levels: root write in a read cycle");
  a_root_one_access :
  assert property (!(root_read && root_write));
  a_leaf_read_cycle :
  assert property (leaf_read |-> !slot_phase)
  else $error("levels: leaf read in a write cycle");
  a_leaf_write_cycle :
  assert property (leaf_write_first || leaf_write_second |-> slot_phase)
  else $error("levels: leaf write in a read cycle");
  a_leaf_one_access :
  assert property ($onehot0({leaf_read, leaf_write_first, leaf_write_second}))
  else $error("levels: two leaf accesses in one cycle");
  a_pop_read_cycle :
  assert property (pop |-> !slot_phase);
  a_results_write_cycle :
  assert property (top_valid || report_valid || depth_done || alloc_take || alloc_release_valid
                   |-> slot_phase)
  else $error("levels: result outside a write cycle");

  // Hazards
  a_clear_on_empty :
  assert property (clear_apply |-> stage_reg == '0 && !slot_phase)
  else $error("levels: clear applied with operations in flight");
  a_clear_event :
  assert property (clear_apply |-> alloc_clear_valid && event_valid &&
                   event_kind == `BOOK_EVENT_CLEAR);
  a_clear_only_applied :
  assert property (alloc_clear_valid |-> clear_apply);

  // -------------------------------------------------------------------------
  // Cancel and replay
  // -------------------------------------------------------------------------

  // Order number of each op from its pop, carried through L1 to L4
  logic [15:0] popped_reg;
  logic [15:0] order_reg[1:4];
  logic [15:0] committed_reg;
  logic [15:0] start_order;

  assign start_order = replay ? order_reg[2] : popped_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      popped_reg <= '0;
      committed_reg <= '0;
    end else begin
      if (pop) popped_reg <= popped_reg + 1'b1;
      if (stage_reg[4]) committed_reg <= committed_reg + 1'b1;
    end
    order_reg[1] <= start_order;
    for (int k = 2; k <= 4; k++) order_reg[k] <= order_reg[k-1];
  end

  a_commit_in_order :
  assert property (stage_reg[4] |-> order_reg[4] == committed_reg)
  else $error("levels: op %0d reached L4 when op %0d was due", order_reg[4], committed_reg);
  a_replay_next :
  assert property (replay |-> order_reg[2] == order_reg[4] + 1'b1 && !pop && !slot_phase)
  else $error("levels: replayed op is not the one right behind the split");
  a_replay_after_split :
  assert property (replay |-> stage_reg[4] && stage_reg[2] && split_ahead ##3 leaf_write_second)
  else $error("levels: op cancelled without a split in L4");
  a_split_cancels :
  assert property (leaf_write_second && $past(stage_reg[2], 3) |-> $past(replay, 3))
  else $error("levels: op left in L2 behind a split");
  a_split_slot_free :
  assert property (leaf_write_second |-> !stage_reg[5])
  else $error("levels: op in L5 beside the second leaf write of a split");
  a_replay_no_credit :
  assert property (replay |=> !credit_return)
  else $error("levels: credit returned for a replay");
  a_replay_other_side :
  assert property (replay |-> replay_side != split_side)
  else $error("levels: op replayed on the book side of the split ahead of it");

  // The replayed add is not checked for leaves again. Its first check left
  // one queued leaf for the split and at least one for itself.
  a_replay_leaf_supply :
  assert property (replay && replay_op == `BOOK_OP_ADD |-> alloc_count >= 2)
  else $error("levels: add replayed with %0d queued leaves", alloc_count);

  // -------------------------------------------------------------------------
  // Rows written
  // -------------------------------------------------------------------------

  a_root_row :
  assert property (root_write |-> root_row_ok(root_wr_data, write_ask))
  else $error("levels: root row written out of order or with a bad count");
  a_leaf_row_first :
  assert property (leaf_write_first |-> leaf_row_ok(leaf_wr_data, leaf_count_first, write_ask))
  else $error("levels: leaf row written out of order");
  a_leaf_row_second :
  assert property (leaf_write_second |-> leaf_row_ok(leaf_wr_data, leaf_count_second, write_ask))
  else $error("levels: new leaf row of a split written out of order");
  a_leaf_with_root :
  assert property (leaf_write_first |-> root_write && leaf_matches_root(
      root_wr_data, leaf_wr_data, leaf_addr, leaf_count_first
  ))
  else $error("levels: leaf written without its root entry");

  // Top write
  logic [ENTRY_W-1:0] best_entry;
  assign best_entry = root_wr_data[ENTRY_W-1:0];

  a_top_from_root :
  assert property (top_valid |-> root_write && top_side_index == root_write_side &&
                   top_group == write_group &&
                   top_present == (root_wr_data[`BOOK_ROOT_NLEAVES] != 0))
  else $error("levels: top write without its root write");
  a_top_value :
  assert property (top_valid && top_present |->
                   top_price == best_entry[`BOOK_ROOT_FIRST_PRICE] &&
                   top_qty == saturate(
      best_entry[`BOOK_ROOT_FIRST_QTY]
  ))
  else $error("levels: top value differs from the root's first level");
  a_top_absent :
  assert property (top_valid && !top_present |-> top_price == '0 && top_qty == '0)
  else $error("levels: absent book side published with a value");

  // -------------------------------------------------------------------------
  // Leaf ownership
  // -------------------------------------------------------------------------

  logic owned[LEAVES];
  logic [`BOOK_GROUP_W-1:0] owner_group[LEAVES];
  logic [`BOOK_SIDE_W-1:0] owner_side[LEAVES];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int l = 0; l < LEAVES; l++) owned[l] <= 1'b0;
    end else begin
      if (alloc_clear_valid) begin
        for (int l = 0; l < LEAVES; l++) begin
          if (owner_group[l] == alloc_clear_group) owned[l] <= 1'b0;
        end
      end
      if (alloc_release_valid) owned[alloc_release_leaf] <= 1'b0;
      if (alloc_take) begin
        owned[alloc_head] <= 1'b1;
        owner_group[alloc_head] <= alloc_take_group;
        owner_side[alloc_head] <= root_write_side;
      end
    end
  end

  // The shadow as vectors, so that an assertion passes its sampled values
  // to the function below instead of the function reading them after the
  // edge
  logic [LEAVES-1:0] owned_bits;
  logic [LEAVES*`BOOK_SIDE_W-1:0] owner_side_bits;

  always_comb begin
    for (int l = 0; l < LEAVES; l++) begin
      owned_bits[l] = owned[l];
      owner_side_bits[l*`BOOK_SIDE_W+:`BOOK_SIDE_W] = owner_side[l];
    end
  end

  // A root row may name a leaf taken in its own cycle
  function automatic bit root_leaves_owned(
      logic [`BOOK_ROOT_ROW_W-1:0] row, logic [`BOOK_SIDE_W-1:0] side, bit taking,
      logic [LEAF_BITS-1:0] taken, bit freeing, logic [LEAF_BITS-1:0] released,
      logic [LEAVES-1:0] owned_now, logic [LEAVES*`BOOK_SIDE_W-1:0] owner_side_now);
    logic [ENTRY_W-1:0] entry;
    int ptr;
    int nleaves = row[`BOOK_ROOT_NLEAVES];
    for (int i = 0; i < nleaves; i++) begin
      entry = row[i*ENTRY_W+:ENTRY_W];
      ptr   = entry[`BOOK_ROOT_PTR];
      if (freeing && ptr == released) return 0;
      if (!(taking && ptr == taken) &&
          !(owned_now[ptr] && owner_side_now[ptr*`BOOK_SIDE_W+:`BOOK_SIDE_W] == side))
        return 0;
      for (int k = i + 1; k < nleaves; k++) begin
        entry = row[k*ENTRY_W+:ENTRY_W];
        if (entry[`BOOK_ROOT_PTR] == ptr) return 0;
      end
    end
    return 1;
  endfunction

  a_take_queued :
  assert property (alloc_take |-> alloc_count != 0 && alloc_head == take_leaf)
  else $error("levels: take without a queued leaf, or of another leaf than the one used");
  a_take_free :
  assert property (alloc_take |-> !owned[alloc_head])
  else $error("levels: leaf %0d taken while owned", alloc_head);
  a_release_owned :
  assert property (alloc_release_valid |-> owned[alloc_release_leaf] &&
                   owner_group[alloc_release_leaf] == alloc_release_group)
  else $error("levels: release of leaf %0d that the group does not own", alloc_release_leaf);
  a_take_with_root :
  assert property (alloc_take || alloc_release_valid |-> root_write)
  else $error("levels: leaf taken or freed without a root write");
  a_root_leaves_owned :
  assert property (root_write |-> root_leaves_owned(
      root_wr_data, root_write_side, alloc_take, alloc_head, alloc_release_valid, alloc_release_leaf,
      owned_bits, owner_side_bits
  ))
  else $error("levels: root row names a leaf that its book side does not own");
  a_leaf_write_owned :
  assert property (leaf_write_first || leaf_write_second |->
                   (alloc_take && leaf_addr == alloc_head) ||
                   (owned[leaf_addr] && owner_side[leaf_addr] == root_write_side))
  else $error("levels: leaf %0d written by a book side that does not own it", leaf_addr);

  // Scenarios the tests should reach
  c_split_write :
  cover property (leaf_write_second);
  c_release :
  cover property (alloc_release_valid);
  c_clear :
  cover property (clear_apply);
  c_same_side_bypass :
  cover property (root_write ##1 root_read);
  c_replay :
  cover property (replay);
  c_replay_depth :
  cover property (replay && replay_op == `BOOK_OP_DEPTH);
  c_replay_none :
  cover property (replay && replay_op == `BOOK_OP_NONE);
  c_split_nothing_behind :
  cover property (leaf_write_second && !$past(stage_reg[2], 3));
  c_split_failed_behind :
  cover property (split_ahead && !replay);

endmodule

bind adm_book_levels adm_book_levels_checker #(
    .GROUPS(GROUPS),
    .LEAF_BITS(LEAF_BITS)
) u_adm_book_levels_checker (
    .clk(clk),
    .rst(rst),
    .slot_phase(slot_phase),
    .lvl_valid(lvl_valid),
    .pop(pop),
    .credit_return(credit_return),
    .stage_reg(stage_reg),
    .clear_apply(clear_apply),
    .split_ahead(split_ahead),
    .replay(replay),
    .replay_op(p1_op_reg),
    .replay_side(p1_side_reg),
    .split_side(p3_side_reg),
    .root_read(root_read),
    .root_write(root_write),
    .root_write_side(p5_side_reg),
    .root_wr_data(p5_root_reg),
    .write_group(p5_group_reg),
    .write_ask(p5_entry_reg[0]),
    .leaf_read(leaf_read),
    .leaf_write_first(leaf_write_first),
    .leaf_write_second(leaf_write_second),
    .leaf_addr(leaf_addr),
    .leaf_wr_data(leaf_wr_data),
    .leaf_count_first(p5_leaf_count_reg),
    .leaf_count_second(p5_move_count_reg),
    .alloc_count(alloc_count),
    .alloc_head(alloc_head),
    .take_leaf(p5_new_leaf_reg),
    .alloc_take(alloc_take),
    .alloc_take_group(alloc_take_group),
    .alloc_release_valid(alloc_release_valid),
    .alloc_release_leaf(alloc_release_leaf),
    .alloc_release_group(alloc_release_group),
    .alloc_clear_valid(alloc_clear_valid),
    .alloc_clear_group(alloc_clear_group),
    .top_valid(top_valid),
    .top_group(top_group),
    .top_side_index(top_side_index),
    .top_price(top_price),
    .top_qty(top_qty),
    .top_present(top_present),
    .event_valid(event_valid),
    .event_kind(event_kind),
    .report_valid(report_valid),
    .depth_done(depth_done)
);
