// Leaf choice and depth leaf search on a book side's root row
//
// A level operation picks the last leaf whose first price is better than or
// equal to its own, or leaf 0 when its price beats them all. A depth read
// sums the leaf counts in a prefix tree and picks the leaf that holds level
// k, with the number of levels in the leaves before it.
`include "adm_book_defs.vh"

module adm_book_levels_choose (
    input wire [`BOOK_ROOT_ROW_W-1:0] root_row,
    input wire root_valid,
    input wire ask,
    input wire [`BOOK_PRICE_W-1:0] price,
    input wire [7:0] level,

    // Level operation
    output wire [`BOOK_COUNT_W-1:0] nleaves,
    output wire [`BOOK_ROOT_LEAVES-1:0] leaf_onehot,
    output wire [`BOOK_ROOT_LEAVES-1:0] leaf_after,
    output wire [`BOOK_ROOT_ENTRY_W-1:0] leaf_entry,

    // Depth read
    output wire depth_found,
    output wire [`BOOK_ROOT_ENTRY_W-1:0] depth_entry,
    output wire [`BOOK_DEPTH_W-1:0] depth_base
);

  localparam LEAVES = `BOOK_ROOT_LEAVES;
  localparam ENTRY_W = `BOOK_ROOT_ENTRY_W;
  localparam DEPTH_W = `BOOK_DEPTH_W;

  assign nleaves = root_valid ? root_row[`BOOK_ROOT_NLEAVES] : {`BOOK_COUNT_W{1'b0}};

  wire [ENTRY_W-1:0] entry  [0:LEAVES-1];
  wire [ LEAVES-1:0] in_use;
  // Leaf 0 is chosen whether or not it covers the price
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ LEAVES-1:0] covers;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DEPTH_W-1:0] count  [0:LEAVES-1];

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_entry
      wire signed [`BOOK_PRICE_W-1:0] first_price;
      assign entry[i] = root_row[i*ENTRY_W+:ENTRY_W];
      assign first_price = entry[i][`BOOK_ROOT_FIRST_PRICE];
      assign in_use[i] = nleaves > i;
      assign covers[i] = in_use[i] && (ask ? (first_price <= $signed(
          price
      )) : (first_price >= $signed(
          price
      )));
      assign count[i] = in_use[i] ? {{(DEPTH_W - `BOOK_COUNT_W) {1'b0}}, entry[i][`BOOK_ROOT_COUNT]}
          : {DEPTH_W{1'b0}};
    end
  endgenerate

  // Leaf choice
  // The leaves are in price order, so covers is a run of ones from leaf 0
  // and the chosen leaf is its last one. Leaf 0 also takes a price better
  // than every leaf.
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_choice
      if (i == 0) begin : g_first
        assign leaf_onehot[i] = !covers[1];
        assign leaf_after[i]  = 1'b0;
      end else if (i == LEAVES - 1) begin : g_last
        assign leaf_onehot[i] = covers[i];
        assign leaf_after[i]  = |leaf_onehot[i-1:0];
      end else begin : g_middle
        assign leaf_onehot[i] = covers[i] && !covers[i+1];
        assign leaf_after[i]  = |leaf_onehot[i-1:0];
      end
    end
  endgenerate

  reg [ENTRY_W-1:0] leaf_entry_sel;
  integer k;

  always @(*) begin
    leaf_entry_sel = {ENTRY_W{1'b0}};
    for (k = 0; k < LEAVES; k = k + 1) begin
      leaf_entry_sel = leaf_entry_sel | ({ENTRY_W{leaf_onehot[k]}} & entry[k]);
    end
  end

  assign leaf_entry = leaf_entry_sel;

  // Prefix sums of the leaf counts
  // Four rounds of a Kogge-Stone tree, so the path is four short adds.
  wire [DEPTH_W-1:0] sum0 [0:LEAVES-1];
  wire [DEPTH_W-1:0] sum1 [0:LEAVES-1];
  wire [DEPTH_W-1:0] sum2 [0:LEAVES-1];
  wire [DEPTH_W-1:0] sum3 [0:LEAVES-1];
  wire [DEPTH_W-1:0] total[0:LEAVES-1];

  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_prefix
      assign sum0[i] = count[i];
      if (i >= 1) begin : g_round1
        assign sum1[i] = sum0[i] + sum0[i-1];
      end else begin : g_keep1
        assign sum1[i] = sum0[i];
      end
      if (i >= 2) begin : g_round2
        assign sum2[i] = sum1[i] + sum1[i-2];
      end else begin : g_keep2
        assign sum2[i] = sum1[i];
      end
      if (i >= 4) begin : g_round3
        assign sum3[i] = sum2[i] + sum2[i-4];
      end else begin : g_keep3
        assign sum3[i] = sum2[i];
      end
      if (i >= 8) begin : g_round4
        assign total[i] = sum3[i] + sum3[i-8];
      end else begin : g_keep4
        assign total[i] = sum3[i];
      end
    end
  endgenerate

  // Depth leaf search
  // passed[i] is set when level k lies beyond leaf i, again a run of ones.
  wire [DEPTH_W-1:0] wanted = {{(DEPTH_W - 8) {1'b0}}, level};
  wire [LEAVES-1:0] passed;
  wire [LEAVES-1:0] depth_onehot;
  wire [DEPTH_W-1:0] levels_before[0:LEAVES-1];

  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_search
      assign passed[i] = wanted >= total[i];
      if (i == 0) begin : g_first
        assign depth_onehot[i]  = !passed[i];
        assign levels_before[i] = {DEPTH_W{1'b0}};
      end else begin : g_rest
        assign depth_onehot[i]  = passed[i-1] && !passed[i];
        assign levels_before[i] = total[i-1];
      end
    end
  endgenerate

  reg [ENTRY_W-1:0] depth_entry_sel;
  reg [DEPTH_W-1:0] depth_base_sel;

  always @(*) begin
    depth_entry_sel = {ENTRY_W{1'b0}};
    depth_base_sel  = {DEPTH_W{1'b0}};
    for (k = 0; k < LEAVES; k = k + 1) begin
      depth_entry_sel = depth_entry_sel | ({ENTRY_W{depth_onehot[k]}} & entry[k]);
      depth_base_sel  = depth_base_sel | ({DEPTH_W{depth_onehot[k]}} & levels_before[k]);
    end
  end

  assign depth_found = !passed[LEAVES-1];
  assign depth_entry = depth_entry_sel;
  assign depth_base  = depth_base_sel;

endmodule
