// New leaf rows of a committed level operation
//
// From the compare vectors of the chosen leaf we build the row that stays
// in place (update, insert or removal) and the row of a new leaf. A split
// of a full leaf keeps the best 8 of the 17 levels and moves the other 9,
// except when the new price is worse than all 16, which then sits alone in
// the new leaf. An add to an empty book side also fills a new leaf.
`include "adm_book_defs.vh"

module adm_book_levels_leaf (
    input wire [`BOOK_LEAF_ROW_W-1:0] leaf_row,
    input wire [`BOOK_COUNT_W-1:0] leaf_count,
    input wire side_empty,
    input wire add,
    input wire subtract,
    input wire [`BOOK_PRICE_W-1:0] price,
    input wire [`BOOK_QTY_W-1:0] qty,
    input wire [`BOOK_LEAF_LEVELS-1:0] equal,
    input wire [`BOOK_LEAF_LEVELS-1:0] better,
    input wire [`BOOK_LEAF_LEVELS-1:0] empties,
    input wire [`BOOK_LEAF_LEVELS*`BOOK_LQTY_W-1:0] sums,

    // What the operation does
    output wire changed,
    output wire create,
    output wire split,
    output wire freed,
    output wire need_leaf,

    // Row that stays in place
    output wire [`BOOK_LEAF_ROW_W-1:0] keep_row,
    output wire [`BOOK_COUNT_W-1:0] keep_count,
    output wire [`BOOK_LEVEL_W-1:0] keep_first,

    // Row of the new leaf
    output wire [`BOOK_LEAF_ROW_W-1:0] move_row,
    output wire [`BOOK_COUNT_W-1:0] move_count,
    output wire [`BOOK_LEVEL_W-1:0] move_first
);

  localparam LEVELS = `BOOK_LEAF_LEVELS;
  localparam LEVEL_W = `BOOK_LEVEL_W;
  localparam LQTY_W = `BOOK_LQTY_W;
  localparam HALF = LEVELS / 2;

  wire [LEVEL_W-1:0] new_level = {price, {(LQTY_W - `BOOK_QTY_W) {1'b0}}, qty};

  // Cases
  wire match = |equal;
  wire remove = subtract && |(equal & empties);
  wire insert = add && !match && !side_empty;
  wire full = leaf_count[`BOOK_COUNT_W-1];
  wire alone = better[LEVELS-1];

  assign create = add && !match && side_empty;
  assign split = insert && full;
  assign need_leaf = create || split;
  assign freed = remove && (leaf_count == 5'd1);
  assign changed = add || (subtract && match);

  // Shifted copies of the leaf
  wire [LEVEL_W-1:0] level[0:LEVELS];
  wire [LEVELS-1:0] at_pos;
  wire [LEVEL_W-1:0] kept[0:LEVELS-1];
  wire [LEVEL_W-1:0] inserted[0:LEVELS-1];

  assign level[LEVELS] = {LEVEL_W{1'b0}};

  genvar j;
  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_level
      wire [LEVEL_W-1:0] updated;
      wire [LEVEL_W-1:0] removed;

      assign level[j] = leaf_row[j*LEVEL_W+:LEVEL_W];
      assign updated  = {level[j][`BOOK_LEVEL_PRICE], sums[j*LQTY_W+:LQTY_W]};
      assign removed  = better[j] ? level[j] : level[j+1];

      // The insert position is the first level that is not better
      if (j == 0) begin : g_first
        assign at_pos[j]   = !better[j];
        assign inserted[j] = at_pos[j] ? new_level : level[j];
      end else begin : g_rest
        assign at_pos[j]   = !better[j] && better[j-1];
        assign inserted[j] = better[j] ? level[j] : (at_pos[j] ? new_level : level[j-1]);
      end

      assign kept[j] = remove ? removed : (insert ? inserted[j] : (equal[j] ? updated : level[j]));
      assign keep_row[j*LEVEL_W+:LEVEL_W] = kept[j];
    end
  endgenerate

  // Level counts
  reg [`BOOK_COUNT_W-1:0] keep_count_sel;

  always @(*) begin
    keep_count_sel = leaf_count;
    if (remove) begin
      keep_count_sel = leaf_count - 1'b1;
    end else if (split) begin
      keep_count_sel = alone ? leaf_count : HALF[`BOOK_COUNT_W-1:0];
    end else if (insert) begin
      keep_count_sel = leaf_count + 1'b1;
    end
  end

  assign keep_count = keep_count_sel;
  assign keep_first = kept[0];

  // New leaf
  // Its row is levels 8 to 16 of the 17, that is the top half of the
  // inserted row and the old last level.
  wire move_alone = create || alone;
  wire [LEVEL_W*(HALF+1)-1:0] move_half;

  generate
    for (j = 0; j < HALF; j = j + 1) begin : g_move
      assign move_half[j*LEVEL_W+:LEVEL_W] = inserted[HALF+j];
    end
  endgenerate

  assign move_half[HALF*LEVEL_W+:LEVEL_W] = level[LEVELS-1];

  assign move_row = move_alone ? {{(`BOOK_LEAF_ROW_W - LEVEL_W) {1'b0}}, new_level}
      : {{(`BOOK_LEAF_ROW_W - LEVEL_W * (HALF + 1)) {1'b0}}, move_half};
  assign move_count = move_alone ? 5'd1 : HALF[`BOOK_COUNT_W-1:0] + 1'b1;
  assign move_first = move_alone ? new_level : inserted[HALF];

endmodule
