// New root row of a committed level operation
//
// The chosen leaf's entry takes its new count and first level. A split
// places the new leaf's entry right after it and shifts the rest down, a
// freed leaf's entry is removed and the rest shift up, and an add to an
// empty book side makes the new leaf entry 0.
`include "adm_book_defs.vh"

module adm_book_levels_root #(
    parameter LEAF_BITS = 10
) (
    input wire [`BOOK_ROOT_LEAVES*`BOOK_ROOT_ENTRY_W-1:0] root_entries,
    input wire [`BOOK_COUNT_W-1:0] nleaves,
    input wire [`BOOK_ROOT_LEAVES-1:0] leaf_onehot,
    input wire [`BOOK_ROOT_LEAVES-1:0] leaf_after,
    input wire create,
    input wire split,
    input wire freed,
    input wire [LEAF_BITS-1:0] new_leaf,
    input wire [`BOOK_COUNT_W-1:0] keep_count,
    input wire [`BOOK_LEVEL_W-1:0] keep_first,
    input wire [`BOOK_COUNT_W-1:0] move_count,
    input wire [`BOOK_LEVEL_W-1:0] move_first,

    output wire [`BOOK_ROOT_ROW_W-1:0] new_row,
    output wire [`BOOK_COUNT_W-1:0] new_nleaves
);

  localparam LEAVES = `BOOK_ROOT_LEAVES;
  localparam ENTRY_W = `BOOK_ROOT_ENTRY_W;
  localparam PTR_W = 10;

  wire [PTR_W-1:0] new_ptr = {{(PTR_W - LEAF_BITS) {1'b0}}, new_leaf};
  wire [ENTRY_W-1:0] new_entry = {new_ptr, move_count, move_first};
  wire [ENTRY_W-1:0] entry[0:LEAVES];

  assign entry[LEAVES] = {ENTRY_W{1'b0}};

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_entry
      wire [ENTRY_W-1:0] current;
      wire place_new;
      wire from_after;
      wire take_current;

      assign entry[i] = root_entries[i*ENTRY_W+:ENTRY_W];
      assign current = {entry[i][`BOOK_ROOT_PTR], keep_count, keep_first};
      assign from_after = freed && (leaf_onehot[i] || leaf_after[i]);
      assign take_current = leaf_onehot[i] && !create && !freed;

      if (i == 0) begin : g_first
        assign place_new = create;
        assign new_row[i*ENTRY_W+:ENTRY_W] = place_new ? new_entry
            : (from_after ? entry[i+1] : (take_current ? current : entry[i]));
      end else begin : g_rest
        wire from_before;
        assign place_new = split && leaf_onehot[i-1];
        assign from_before = split && leaf_after[i-1];
        assign new_row[i*ENTRY_W+:ENTRY_W] = place_new ? new_entry
            : (from_before ? entry[i-1]
            : (from_after ? entry[i+1] : (take_current ? current : entry[i])));
      end
    end
  endgenerate

  // Leaf count
  reg [`BOOK_COUNT_W-1:0] nleaves_sel;

  always @(*) begin
    nleaves_sel = nleaves;
    if (create) begin
      nleaves_sel = 5'd1;
    end else if (split) begin
      nleaves_sel = nleaves + 1'b1;
    end else if (freed) begin
      nleaves_sel = nleaves - 1'b1;
    end
  end

  assign new_nleaves = nleaves_sel;
  assign new_row[`BOOK_ROOT_NLEAVES] = nleaves_sel;

endmodule
