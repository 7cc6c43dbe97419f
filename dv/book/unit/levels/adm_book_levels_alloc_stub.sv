// Stand-in for the leaf allocator, written from its port contract
`include "adm_book_defs.vh"

module adm_book_levels_alloc_stub #(
    parameter GROUPS = 2,
    parameter LEAF_BITS = 5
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
    output logic [`BOOK_PREFETCH_W-1:0] queue_count,
    output logic [LEAF_BITS-1:0] queue_head,
    output logic pending,
    output logic [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves,
    output int owned_total
);

  localparam LEAVES = 1 << LEAF_BITS;

  bit owned[LEAVES];
  int owner[LEAVES];
  bit queued[LEAVES];
  int queue[$];
  int count[GROUPS];

  // Chance of a refill in a cycle, set by the bench to starve the queue
  int refill_percent = 100;

  // The queue refills at most one leaf per cycle with a random free one
  always @(posedge clk) begin
    if (rst) begin
      foreach (owned[l]) begin
        owned[l]  = 0;
        queued[l] = 0;
      end
      queue.delete();
      foreach (count[g]) count[g] = 0;
    end else begin
      if (take) begin
        automatic int leaf;
        if (queue.size() == 0) $error("alloc stub: take from an empty queue");
        else begin
          leaf = queue.pop_front();
          queued[leaf] = 0;
          owned[leaf] = 1;
          owner[leaf] = take_group;
          count[take_group]++;
        end
      end
      if (release_valid) begin
        if (!owned[release_leaf] || owner[release_leaf] != release_group)
          $error(
              "alloc stub: release of leaf %0d not owned by group %0d", release_leaf, release_group
          );
        owned[release_leaf] = 0;
        count[release_group]--;
      end
      if (clear_valid) begin
        foreach (owned[l]) begin
          if (owned[l] && owner[l] == clear_group) owned[l] = 0;
        end
        count[clear_group] = 0;
      end
      if (queue.size() < `BOOK_PREFETCH && (refill_percent >= 100 || $urandom_range(
              99
          ) < refill_percent)) begin
        automatic int free_list[$];
        foreach (owned[l]) if (!owned[l] && !queued[l]) free_list.push_back(l);
        if (free_list.size() != 0) begin
          automatic int pick;
          pick = free_list[$urandom_range(free_list.size()-1)];
          queued[pick] = 1;
          queue.push_back(pick);
        end
      end
    end
    publish();
  end

  // Outputs change only at the clock edge, as from registers
  task automatic publish();
    int total;
    bit any_free;
    logic [GROUPS*`BOOK_LEAF_COUNT_W-1:0] leaves;
    total = 0;
    any_free = 0;
    foreach (owned[l]) begin
      if (!owned[l] && !queued[l]) any_free = 1;
      if (owned[l]) total++;
    end
    for (int g = 0; g < GROUPS; g++)
      leaves[g*`BOOK_LEAF_COUNT_W+:`BOOK_LEAF_COUNT_W] = `BOOK_LEAF_COUNT_W'(count[g]);
    queue_count <= `BOOK_PREFETCH_W'(queue.size());
    queue_head <= (queue.size() != 0) ? LEAF_BITS'(queue[0]) : '0;
    pending <= any_free;
    owned_total <= total;
    group_leaves <= leaves;
  endtask


endmodule
