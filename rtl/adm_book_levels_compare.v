// Level compares, candidate sums and the depth pick on one leaf row
//
// Every level of the leaf is compared with the operation's price, and every
// level's quantity gets the operation's quantity added or taken away, so the
// commit stage only selects. A level empties exactly when its quantity
// equals the subtracted one, which is found without waiting for the sum.
`include "adm_book_defs.vh"

module adm_book_levels_compare (
    input wire [`BOOK_LEAF_ROW_W-1:0] leaf_row,
    input wire [`BOOK_COUNT_W-1:0] leaf_count,
    input wire ask,
    input wire subtract,
    input wire [`BOOK_PRICE_W-1:0] price,
    input wire [`BOOK_QTY_W-1:0] qty,
    input wire [3:0] depth_offset,

    output wire [`BOOK_LEAF_LEVELS-1:0] equal,
    output wire [`BOOK_LEAF_LEVELS-1:0] better,
    output wire [`BOOK_LEAF_LEVELS-1:0] empties,
    output wire [`BOOK_LEAF_LEVELS*`BOOK_LQTY_W-1:0] sums,
    output wire [`BOOK_LEVEL_W-1:0] depth_level
);

  localparam LEVELS = `BOOK_LEAF_LEVELS;
  localparam LEVEL_W = `BOOK_LEVEL_W;
  localparam LQTY_W = `BOOK_LQTY_W;

  wire [LQTY_W-1:0] qty_wide = {{(LQTY_W - `BOOK_QTY_W) {1'b0}}, qty};
  wire [LEVEL_W-1:0] level_row[0:LEVELS-1];

  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_level
      wire signed [`BOOK_PRICE_W-1:0] level_price;
      wire [LQTY_W-1:0] level_qty;
      wire in_use;

      assign level_row[j] = leaf_row[j*LEVEL_W+:LEVEL_W];
      assign level_price = level_row[j][`BOOK_LEVEL_PRICE];
      assign level_qty = level_row[j][`BOOK_LEVEL_QTY];
      assign in_use = leaf_count > j;

      assign equal[j] = in_use && (level_price == $signed(price));
      assign better[j] = in_use && (ask ? (level_price < $signed(
          price
      )) : (level_price > $signed(
          price
      )));
      assign empties[j] = level_qty == qty_wide;
      assign sums[j*LQTY_W+:LQTY_W] = subtract ? level_qty - qty_wide : level_qty + qty_wide;
    end
  endgenerate

  assign depth_level = level_row[depth_offset];

endmodule
