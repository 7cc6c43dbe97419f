// Compare-select tree of one pricing lane
//
// Each level halves the candidates and is one register stage, so a lane of
// 25 paths takes five cycles and one of 5 paths three. A candidate's path
// number is its leaf position, and the leaves come in leg-key order, so the
// lower path number breaks a price tie. The signed 32-bit range check of the
// exact sums sits in front of the first comparator.
`include "adm_defs.vh"

module adm_net_tree #(
    parameter LEAVES = 25,
    parameter DEPTH = 5,
    parameter [`ADM_PATH_W-1:0] GEN1_PATHS = 5'd5,
    parameter [`ADM_LEGS_W-1:0] GEN2_LEGS = 2'd3
) (
    input wire clk,

    // Candidates, valid in the same cycle
    input wire ask_side,
    input wire [LEAVES-1:0] leaf_valid,
    input wire [LEAVES*`ADM_SUM_W-1:0] leaf_sum,
    input wire [LEAVES*`ADM_QTY_W-1:0] leaf_qty,

    // Winner, DEPTH cycles later, all zero when nothing is valid
    output wire best_valid,
    output wire [`ADM_PRICE_W-1:0] best_price,
    output wire [`ADM_QTY_W-1:0] best_qty,
    output wire [`ADM_GEN_W-1:0] best_gen,
    output wire [`ADM_LEGS_W-1:0] best_legs
);

  function integer level_size;
    input integer level;
    integer step;
    begin
      level_size = LEAVES;
      for (step = 0; step < level; step = step + 1) begin
        level_size = (level_size + 1) >> 1;
      end
    end
  endfunction

  // First node of a level in the node arrays (levels count from 1)
  function integer level_base;
    input integer level;
    integer step;
    begin
      level_base = 0;
      for (step = 1; step < level; step = step + 1) begin
        level_base = level_base + level_size(step);
      end
    end
  endfunction

  function automatic take_right;
    input ask;
    input left_valid;
    input signed [`ADM_PRICE_W-1:0] left_price;
    input [`ADM_PATH_W-1:0] left_path;
    input right_valid;
    input signed [`ADM_PRICE_W-1:0] right_price;
    input [`ADM_PATH_W-1:0] right_path;
    begin
      if (!right_valid) begin
        take_right = 1'b0;
      end else if (!left_valid) begin
        take_right = 1'b1;
      end else if (right_price == left_price) begin
        take_right = right_path < left_path;
      end else if (ask) begin
        take_right = right_price < left_price;
      end else begin
        take_right = right_price > left_price;
      end
    end
  endfunction

  localparam NODES = level_base(DEPTH + 1);
  localparam ROOT = NODES - 1;

  reg [DEPTH-1:0] side_pipe_reg;
  reg node_valid_reg[0:NODES-1];
  reg [`ADM_PRICE_W-1:0] node_price_reg[0:NODES-1];
  reg [`ADM_QTY_W-1:0] node_qty_reg[0:NODES-1];
  reg [`ADM_PATH_W-1:0] node_path_reg[0:NODES-1];
  reg [`ADM_GEN_W-1:0] best_gen_reg;
  reg [`ADM_LEGS_W-1:0] best_legs_reg;

  reg node_valid_next[0:NODES-1];
  reg [`ADM_PRICE_W-1:0] node_price_next[0:NODES-1];
  reg [`ADM_QTY_W-1:0] node_qty_next[0:NODES-1];
  reg [`ADM_PATH_W-1:0] node_path_next[0:NODES-1];
  reg [`ADM_GEN_W-1:0] best_gen_next;
  reg [`ADM_LEGS_W-1:0] best_legs_next;

  reg [LEAVES-1:0] leaf_in_range;
  integer leaf;
  integer slot;
  integer level;
  integer node;
  integer left;
  integer right;
  reg side;
  reg left_valid;
  reg [`ADM_PRICE_W-1:0] left_price;
  reg [`ADM_QTY_W-1:0] left_qty;
  reg [`ADM_PATH_W-1:0] left_path;
  reg right_valid;
  reg [`ADM_PRICE_W-1:0] right_price;
  reg [`ADM_QTY_W-1:0] right_qty;
  reg [`ADM_PATH_W-1:0] right_path;
  reg pick_right;

  // An exact sum fits in 32 bits when its top three bits agree
  always @* begin
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin
      leaf_in_range[leaf] = leaf_sum[leaf*`ADM_SUM_W+`ADM_PRICE_W-1+:3] == 3'b000 ||
          leaf_sum[leaf*`ADM_SUM_W+`ADM_PRICE_W-1+:3] == 3'b111;
    end
  end

  // One compare-select per node
  always @* begin
    for (level = 1; level <= DEPTH; level = level + 1) begin
      for (node = 0; node < level_size(level); node = node + 1) begin
        // An odd node out is compared with itself and passes
        left  = 2 * node;
        right = (2 * node + 1 < level_size(level - 1)) ? 2 * node + 1 : 2 * node;

        if (level == 1) begin
          side = ask_side;
          left_valid = leaf_valid[left] && leaf_in_range[left];
          left_price = leaf_sum[left*`ADM_SUM_W+:`ADM_PRICE_W];
          left_qty = leaf_qty[left*`ADM_QTY_W+:`ADM_QTY_W];
          left_path = left[`ADM_PATH_W-1:0];
          right_valid = leaf_valid[right] && leaf_in_range[right];
          right_price = leaf_sum[right*`ADM_SUM_W+:`ADM_PRICE_W];
          right_qty = leaf_qty[right*`ADM_QTY_W+:`ADM_QTY_W];
          right_path = right[`ADM_PATH_W-1:0];
        end else begin
          side = side_pipe_reg[level-2];
          left_valid = node_valid_reg[level_base(level-1)+left];
          left_price = node_price_reg[level_base(level-1)+left];
          left_qty = node_qty_reg[level_base(level-1)+left];
          left_path = node_path_reg[level_base(level-1)+left];
          right_valid = node_valid_reg[level_base(level-1)+right];
          right_price = node_price_reg[level_base(level-1)+right];
          right_qty = node_qty_reg[level_base(level-1)+right];
          right_path = node_path_reg[level_base(level-1)+right];
        end

        pick_right = take_right(side, left_valid, left_price, left_path, right_valid, right_price,
                                right_path);
        node_valid_next[level_base(level)+node] = pick_right ? right_valid : left_valid;
        node_price_next[level_base(level)+node] = pick_right ? right_price : left_price;
        node_qty_next[level_base(level)+node] = pick_right ? right_qty : left_qty;
        node_path_next[level_base(level)+node] = pick_right ? right_path : left_path;
      end
    end

    // Root fields are zero when no path is valid
    if (!node_valid_next[ROOT]) begin
      node_price_next[ROOT] = {`ADM_PRICE_W{1'b0}};
      node_qty_next[ROOT] = {`ADM_QTY_W{1'b0}};
      node_path_next[ROOT] = {`ADM_PATH_W{1'b0}};
      best_gen_next = 2'd0;
      best_legs_next = 2'd0;
    end else if (node_path_next[ROOT] < GEN1_PATHS) begin
      best_gen_next  = 2'd1;
      best_legs_next = 2'd2;
    end else begin
      best_gen_next  = 2'd2;
      best_legs_next = GEN2_LEGS;
    end
  end

  always @(posedge clk) begin
    side_pipe_reg <= {side_pipe_reg[DEPTH-2:0], ask_side};
    for (slot = 0; slot < NODES; slot = slot + 1) begin
      node_valid_reg[slot] <= node_valid_next[slot];
      node_price_reg[slot] <= node_price_next[slot];
      node_qty_reg[slot]   <= node_qty_next[slot];
      node_path_reg[slot]  <= node_path_next[slot];
    end
    best_gen_reg  <= best_gen_next;
    best_legs_reg <= best_legs_next;
  end

  assign best_valid = node_valid_reg[ROOT];
  assign best_price = node_price_reg[ROOT];
  assign best_qty   = node_qty_reg[ROOT];
  assign best_gen   = best_gen_reg;
  assign best_legs  = best_legs_reg;

endmodule
