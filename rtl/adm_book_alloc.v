// Leaf pool allocation
//
// Every leaf has an owned bit and an owning group in flops, and a queued bit
// for leaves waiting in the four-entry prefetch queue. A scan walks the pool a
// chunk at a time, keeps a working copy of the chunk's available bits and
// moves one leaf per cycle into the queue, marking it queued as it is picked.
// take, release and clear change the owned bits and the per-group counts in
// one cycle, with a clear of a whole group freeing all its leaves at once.
`include "adm_book_defs.vh"

module adm_book_alloc #(
    parameter GROUPS = 16,
    parameter LEAF_BITS = 10
) (
    input wire clk,
    input wire rst,

    // Requests from the level stage
    input wire take,
    input wire [`BOOK_GROUP_W-1:0] take_group,
    input wire release_valid,
    input wire [LEAF_BITS-1:0] release_leaf,
    input wire [`BOOK_GROUP_W-1:0] release_group,
    input wire clear_valid,
    input wire [`BOOK_GROUP_W-1:0] clear_group,

    // Prefetch queue
    output wire [`BOOK_PREFETCH_W-1:0] queue_count,
    output wire [LEAF_BITS-1:0] queue_head,
    output wire pending,

    // Owned counts
    output wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves,
    output wire [`BOOK_LEAF_COUNT_W-1:0] free_leaves
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam COUNT_W = `BOOK_LEAF_COUNT_W;
  localparam LEAVES = 1 << LEAF_BITS;
  localparam PREFETCH = `BOOK_PREFETCH;
  localparam PREFETCH_W = `BOOK_PREFETCH_W;

  // Scan chunk of 64 leaves, or the whole pool when it is smaller
  localparam SCAN_BITS = (LEAF_BITS < 6) ? LEAF_BITS : 6;
  localparam SCAN_W = 1 << SCAN_BITS;
  localparam CHUNKS = LEAVES / SCAN_W;
  localparam CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  localparam [COUNT_W-1:0] POOL_SIZE = LEAVES;
  localparam [PREFETCH_W-1:0] QUEUE_FULL = PREFETCH;

  // Lowest set bit of a chunk, by doubling steps so that no chain is built
  function automatic [SCAN_W-1:0] lowest_one;
    input [SCAN_W-1:0] bits;
    reg [SCAN_W-1:0] fill;
    integer step;
    begin
      fill = bits;
      for (step = 1; step < SCAN_W; step = step * 2) begin
        fill = fill | (fill << step);
      end
      lowest_one = bits & ~(fill << 1);
    end
  endfunction

  function automatic [SCAN_BITS-1:0] encode;
    input [SCAN_W-1:0] onehot;
    integer i;
    begin
      encode = {SCAN_BITS{1'b0}};
      for (i = 0; i < SCAN_W; i = i + 1) begin
        if (onehot[i]) begin
          encode = encode | i[SCAN_BITS-1:0];
        end
      end
    end
  endfunction

  // Pool state
  reg [LEAVES-1:0] owned_reg;
  reg [LEAVES-1:0] owned_next;
  reg [LEAVES-1:0] queued_reg;
  reg [LEAVES-1:0] queued_next;
  reg [LEAVES*GROUP_W-1:0] owner_reg;
  reg [GROUPS*COUNT_W-1:0] group_leaves_reg;
  reg [GROUPS*COUNT_W-1:0] group_leaves_next;
  reg [COUNT_W-1:0] free_leaves_reg;
  reg [COUNT_W-1:0] free_leaves_next;

  // Prefetch queue, head in entry 0
  reg [PREFETCH*LEAF_BITS-1:0] queue_reg;
  reg [PREFETCH*LEAF_BITS-1:0] queue_next;
  reg [PREFETCH_W-1:0] queue_count_reg;
  reg [PREFETCH_W-1:0] queue_count_next;

  // Scan: chunk pointer, working chunk, picked leaf
  reg [CHUNK_W-1:0] scan_chunk_reg;
  reg [CHUNK_W-1:0] chunk_index_reg;
  reg [SCAN_W-1:0] chunk_bits_reg;
  reg pick_valid_reg;
  reg [LEAF_BITS-1:0] pick_leaf_reg;

  wire [LEAVES-1:0] available = ~owned_reg & ~queued_reg;

  // Chunk load and pick
  // A chunk is loaded only once the working copy is empty, so a load never
  // meets a pick in the same cycle. Bits of the copy stay available until
  // picked, because only queued leaves can become owned.
  reg [SCAN_W-1:0] chunk_load;
  wire [SCAN_W-1:0] pick_onehot = lowest_one(chunk_bits_reg);
  wire chunk_empty = ~|chunk_bits_reg;
  wire queue_room = ({1'b0, queue_count_reg} + {{PREFETCH_W{1'b0}}, pick_valid_reg}) <
      {1'b0, QUEUE_FULL};
  wire pick = !chunk_empty && queue_room;
  wire [LEAF_BITS-1:0] pick_leaf;

  always @* begin : chunk_select
    integer c;
    chunk_load = {SCAN_W{1'b0}};
    for (c = 0; c < CHUNKS; c = c + 1) begin
      if (scan_chunk_reg == c[CHUNK_W-1:0]) begin
        chunk_load = available[c*SCAN_W+:SCAN_W];
      end
    end
  end

  generate
    if (CHUNKS > 1) begin : g_chunks
      assign pick_leaf = {chunk_index_reg, encode(pick_onehot)};
    end else begin : g_one_chunk
      assign pick_leaf = encode(pick_onehot);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      scan_chunk_reg  <= {CHUNK_W{1'b0}};
      chunk_index_reg <= {CHUNK_W{1'b0}};
      chunk_bits_reg  <= {SCAN_W{1'b0}};
      pick_valid_reg  <= 1'b0;
    end else begin
      pick_valid_reg <= pick;
      if (chunk_empty) begin
        chunk_bits_reg  <= chunk_load;
        chunk_index_reg <= scan_chunk_reg;
        if (CHUNKS > 1) begin
          scan_chunk_reg <= scan_chunk_reg + 1'b1;
        end
      end else if (pick) begin
        chunk_bits_reg <= chunk_bits_reg & ~pick_onehot;
      end
    end
  end

  always @(posedge clk) begin
    pick_leaf_reg <= pick_leaf;
  end

  // Queue: take pops the head, a picked leaf joins at the tail a cycle later
  wire [PREFETCH_W-1:0] count_after_take = queue_count_reg - {{(PREFETCH_W - 1) {1'b0}}, take};

  always @* begin : queue_update
    integer i;
    queue_next = queue_reg;
    if (take) begin
      queue_next = queue_reg >> LEAF_BITS;
    end
    for (i = 0; i < PREFETCH; i = i + 1) begin
      if (pick_valid_reg && (count_after_take == i[PREFETCH_W-1:0])) begin
        queue_next[i*LEAF_BITS+:LEAF_BITS] = pick_leaf_reg;
      end
    end
    queue_count_next = count_after_take + {{(PREFETCH_W - 1) {1'b0}}, pick_valid_reg};
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_count_reg <= {PREFETCH_W{1'b0}};
    end else begin
      queue_count_reg <= queue_count_next;
    end
  end

  always @(posedge clk) begin
    queue_reg <= queue_next;
  end

  // Owned and queued bits
  // A clear frees the leaves owned before this cycle, and a take in the same
  // cycle is applied after it, so a group can be cleared and take a leaf at once.
  wire [LEAF_BITS-1:0] head_leaf = queue_reg[LEAF_BITS-1:0];

  always @* begin : leaf_update
    integer l;
    integer c;
    owned_next  = owned_reg;
    queued_next = queued_reg;
    for (l = 0; l < LEAVES; l = l + 1) begin
      if (clear_valid && (owner_reg[l*GROUP_W+:GROUP_W] == clear_group)) begin
        owned_next[l] = 1'b0;
      end
      if (release_valid && (release_leaf == l[LEAF_BITS-1:0])) begin
        owned_next[l] = 1'b0;
      end
      if (take && (head_leaf == l[LEAF_BITS-1:0])) begin
        owned_next[l]  = 1'b1;
        queued_next[l] = 1'b0;
      end
    end
    for (c = 0; c < CHUNKS; c = c + 1) begin
      if (pick && (chunk_index_reg == c[CHUNK_W-1:0])) begin
        queued_next[c*SCAN_W+:SCAN_W] = queued_next[c*SCAN_W+:SCAN_W] | pick_onehot;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      owned_reg  <= {LEAVES{1'b0}};
      queued_reg <= {LEAVES{1'b0}};
    end else begin
      owned_reg  <= owned_next;
      queued_reg <= queued_next;
    end
  end

  // Owners matter only while owned, so they are not reset
  always @(posedge clk) begin : owner_write
    integer l;
    for (l = 0; l < LEAVES; l = l + 1) begin
      if (take && (head_leaf == l[LEAF_BITS-1:0])) begin
        owner_reg[l*GROUP_W+:GROUP_W] <= take_group;
      end
    end
  end

  // Counts
  reg [COUNT_W-1:0] cleared_leaves;
  wire release_counted = release_valid && !(clear_valid && (release_group == clear_group));

  always @* begin : count_update
    integer g;
    cleared_leaves = {COUNT_W{1'b0}};
    group_leaves_next = group_leaves_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (clear_valid && (clear_group == g[GROUP_W-1:0])) begin
        cleared_leaves = group_leaves_reg[g*COUNT_W+:COUNT_W];
        group_leaves_next[g*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end else if (release_valid && (release_group == g[GROUP_W-1:0])) begin
        group_leaves_next[g*COUNT_W+:COUNT_W] = group_leaves_reg[g*COUNT_W+:COUNT_W] - 1'b1;
      end
      if (take && (take_group == g[GROUP_W-1:0])) begin
        group_leaves_next[g*COUNT_W+:COUNT_W] = group_leaves_next[g*COUNT_W+:COUNT_W] + 1'b1;
      end
    end
    free_leaves_next = free_leaves_reg + cleared_leaves +
        {{(COUNT_W - 1) {1'b0}}, release_counted} - {{(COUNT_W - 1) {1'b0}}, take};
  end

  always @(posedge clk) begin
    if (rst) begin
      group_leaves_reg <= {(GROUPS * COUNT_W) {1'b0}};
      free_leaves_reg  <= POOL_SIZE;
    end else begin
      group_leaves_reg <= group_leaves_next;
      free_leaves_reg  <= free_leaves_next;
    end
  end

  // Outputs
  assign queue_count = queue_count_reg;
  assign queue_head = head_leaf;
  assign pending = |available;
  assign group_leaves = group_leaves_reg;
  assign free_leaves = free_leaves_reg;

endmodule
