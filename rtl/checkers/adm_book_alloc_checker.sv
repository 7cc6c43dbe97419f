// Bound assertions for adm_book_alloc
`include "adm_book_defs.vh"

module adm_book_alloc_checker #(
    parameter GROUPS = 16,
    parameter LEAF_BITS = 10
) (
    input logic clk,
    input logic rst,
    input logic take,
    input logic [`BOOK_GROUP_W-1:0] take_group,
    input logic release_valid,
    input logic [LEAF_BITS-1:0] release_leaf,
    input logic [`BOOK_GROUP_W-1:0] release_group,
    input logic clear_valid,
    input logic [`BOOK_GROUP_W-1:0] clear_group,
    input logic [`BOOK_PREFETCH_W-1:0] queue_count,
    input logic [LEAF_BITS-1:0] queue_head,
    input logic pending,
    input logic [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves,
    input logic [`BOOK_LEAF_COUNT_W-1:0] free_leaves,
    input logic [(1<<LEAF_BITS)-1:0] owned_reg,
    input logic [(1<<LEAF_BITS)-1:0] queued_reg,
    input logic [(1<<LEAF_BITS)*`BOOK_GROUP_W-1:0] owner_reg,
    input logic [`BOOK_PREFETCH*LEAF_BITS-1:0] queue_reg,
    input logic pick_valid_reg,
    input logic [LEAF_BITS-1:0] pick_leaf_reg
);

  localparam LEAVES = 1 << LEAF_BITS;
  localparam GROUP_W = `BOOK_GROUP_W;
  localparam COUNT_W = `BOOK_LEAF_COUNT_W;
  localparam PREFETCH = `BOOK_PREFETCH;
  localparam SCAN_W = (LEAVES < 64) ? LEAVES : 64;
  // A free leaf reaches an empty queue within one lap of the scan
  localparam REFILL_BOUND = 2 * (LEAVES / SCAN_W) + 4;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge, so that a one-cycle
  // reset driven just after the edge still disables the checks
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Owned counts from the per-leaf bits
  logic [COUNT_W:0] owned_total;
  logic [COUNT_W:0] counted_total;
  logic counts_match;
  always_comb begin
    logic [COUNT_W-1:0] owned_by_group;
    owned_total   = '0;
    counted_total = (COUNT_W + 1)'(free_leaves);
    counts_match  = 1'b1;
    for (int l = 0; l < LEAVES; l++) begin
      owned_total = owned_total + (COUNT_W + 1)'(owned_reg[l]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      owned_by_group = '0;
      for (int l = 0; l < LEAVES; l++) begin
        if (owned_reg[l] && (owner_reg[l*GROUP_W+:GROUP_W] == GROUP_W'(g))) begin
          owned_by_group = owned_by_group + 1'b1;
        end
      end
      if (owned_by_group != group_leaves[g*COUNT_W+:COUNT_W]) begin
        counts_match = 1'b0;
      end
      counted_total = counted_total + (COUNT_W + 1)'(group_leaves[g*COUNT_W+:COUNT_W]);
    end
  end

  // Queue entries against the queued and owned bits
  logic queue_ok;
  logic [COUNT_W:0] queued_total;
  always_comb begin
    logic [LEAF_BITS-1:0] leaf;
    queue_ok = 1'b1;
    queued_total = '0;
    for (int l = 0; l < LEAVES; l++) begin
      queued_total = queued_total + (COUNT_W + 1)'(queued_reg[l]);
    end
    for (int i = 0; i < PREFETCH; i++) begin
      leaf = queue_reg[i*LEAF_BITS+:LEAF_BITS];
      if (i < int'(queue_count)) begin
        if (!queued_reg[leaf] || owned_reg[leaf]) begin
          queue_ok = 1'b0;
        end
        if (pick_valid_reg && (leaf == pick_leaf_reg)) begin
          queue_ok = 1'b0;
        end
        for (int j = i + 1; j < PREFETCH; j++) begin
          if ((j < int'(queue_count)) && (queue_reg[j*LEAF_BITS+:LEAF_BITS] == leaf)) begin
            queue_ok = 1'b0;
          end
        end
      end
    end
    if (pick_valid_reg && (!queued_reg[pick_leaf_reg] || owned_reg[pick_leaf_reg])) begin
      queue_ok = 1'b0;
    end
  end

  // Reset
  a_reset_state :
  assert property (disable iff (1'b0)
                   rst |=> (queue_count == '0) && (free_leaves == COUNT_W'(LEAVES)) &&
                   (group_leaves == '0) && (owned_reg == '0) && (queued_reg == '0));

  default disable iff (rst || rst_sampled);

  // Requests
  a_take_needs_queue :
  assert property (take |-> queue_count != '0);
  a_release_owned :
  assert property (release_valid |-> owned_reg[release_leaf] &&
                   (owner_reg[release_leaf*GROUP_W+:GROUP_W] == release_group));
  a_take_group_range :
  assert property (take |-> int'(take_group) < GROUPS);
  a_clear_group_range :
  assert property (clear_valid |-> int'(clear_group) < GROUPS);
  a_take_owned :
  assert property (take |=> owned_reg[$past(
      queue_head
  )] && (owner_reg[$past(
      queue_head
  )*GROUP_W+:GROUP_W] == $past(
      take_group
  )));

  // Invariants
  a_queued_not_owned :
  assert property ((owned_reg & queued_reg) == '0);
  a_queue_count_range :
  assert property (queue_count <= `BOOK_PREFETCH_W'(PREFETCH));
  a_queue_entries :
  assert property (queue_ok);
  a_queued_count :
  assert property (queued_total == (COUNT_W + 1)'(queue_count) + (COUNT_W + 1)'(pick_valid_reg));
  a_group_counts :
  assert property (counts_match);
  a_free_count :
  assert property ((COUNT_W + 1)'(free_leaves) + owned_total == (COUNT_W + 1)'(LEAVES));
  a_counts_sum :
  assert property (counted_total == (COUNT_W + 1)'(LEAVES));
  a_pending :
  assert property (pending == |(~owned_reg & ~queued_reg));
  a_clear_frees_group :
  assert property (clear_valid && !take |=> group_leaves[$past(
      clear_group
  )*COUNT_W+:COUNT_W] == '0);

  // Progress
  a_refill :
  assert property (not ((pending && (queue_count == '0)) [* REFILL_BOUND]));

endmodule

bind adm_book_alloc adm_book_alloc_checker #(
    .GROUPS(GROUPS),
    .LEAF_BITS(LEAF_BITS)
) u_adm_book_alloc_checker (
    .clk(clk),
    .rst(rst),
    .take(take),
    .take_group(take_group),
    .release_valid(release_valid),
    .release_leaf(release_leaf),
    .release_group(release_group),
    .clear_valid(clear_valid),
    .clear_group(clear_group),
    .queue_count(queue_count),
    .queue_head(queue_head),
    .pending(pending),
    .group_leaves(group_leaves),
    .free_leaves(free_leaves),
    .owned_reg(owned_reg),
    .queued_reg(queued_reg),
    .owner_reg(owner_reg),
    .queue_reg(queue_reg),
    .pick_valid_reg(pick_valid_reg),
    .pick_leaf_reg(pick_leaf_reg)
);
