// Bound checks on the store: bank ports, load timing and image contents
`include "adm_defs.vh"

module adm_store_checker #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4
) (
    input logic clk,
    input logic rst,
    input logic commit_valid,
    input logic [GROUP_W-1:0] commit_group,
    input logic [`ADM_ENTRY_W-1:0] commit_entry,
    input logic [`ADM_PRICE_W-1:0] commit_price,
    input logic [`ADM_QTY_W-1:0] commit_qty,
    input logic commit_clear,
    input logic load_valid,
    input logic [GROUP_W-1:0] load_group,
    input logic load_half,
    input logic [`ADM_ENTRIES*`ADM_PRICE_W-1:0] image_price,
    input logic [`ADM_ENTRIES*`ADM_QTY_W-1:0] image_qty,
    input logic [`ADM_ENTRIES-1:0] image_valid,
    input logic read_en,
    input logic [$clog2(GROUPS*`ADM_ROWS)-1:0] read_addr,
    input logic [`ADM_BANKS-1:0] bank_write,
    input logic image_half
);

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  localparam ADDR_W = $clog2(GROUPS * `ADM_ROWS);
  localparam HISTORY = `ADM_LOAD_CYCLES;

  // Load history: bit k is load_valid k + 1 cycles ago
  logic [HISTORY-1:0] load_history;
  logic [HISTORY-1:0] half_history;
  logic [GROUP_W-1:0] load_group_hold;
  logic last_half;
  logic loaded_once;
  logic image_shown;

  always_ff @(posedge clk) begin
    if (rst) begin
      load_history <= '0;
      half_history <= '0;
      loaded_once  <= 1'b0;
      image_shown  <= 1'b0;
    end else begin
      load_history <= {load_history[HISTORY-2:0], load_valid};
      half_history <= {half_history[HISTORY-2:0], load_half};
      if (load_valid) begin
        loaded_once <= 1'b1;
      end
      if (load_history[HISTORY-1]) begin
        image_shown <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      load_group_hold <= load_group;
      last_half <= load_half;
    end
  end

  // Expected row addresses of the load in progress
  logic [ADDR_W-1:0] start_address;
  logic [ADDR_W-1:0] row_address[`ADM_ROWS];

  assign start_address = ADDR_W'(int'(load_group) * `ADM_ROWS);
  always_comb begin
    for (int row = 0; row < `ADM_ROWS; row++) begin
      row_address[row] = ADDR_W'(int'(load_group_hold) * `ADM_ROWS + row);
    end
  end

  // Image as it was in the previous cycle
  logic image_half_last;
  logic [`ADM_ENTRIES-1:0] image_valid_last;
  logic [`ADM_ENTRIES*`ADM_PRICE_W-1:0] image_price_last;
  logic [`ADM_ENTRIES*`ADM_QTY_W-1:0] image_qty_last;
  logic image_unchanged;

  always_ff @(posedge clk) begin
    image_half_last  <= image_half;
    image_valid_last <= image_valid;
    image_price_last <= image_price;
    image_qty_last   <= image_qty;
  end

  assign image_unchanged = image_half == image_half_last && image_valid == image_valid_last &&
      image_price == image_price_last && image_qty == image_qty_last;

  // Shadow of the committed book, kept from commit events only
  logic shadow_valid[GROUPS][`ADM_ENTRIES];
  logic [`ADM_PRICE_W-1:0] shadow_price[GROUPS][`ADM_ENTRIES];
  logic [`ADM_QTY_W-1:0] shadow_qty[GROUPS][`ADM_ENTRIES];

  // Book of the load in progress, taken at its snapshot
  logic snap_valid[`ADM_ENTRIES];
  logic [`ADM_PRICE_W-1:0] snap_price[`ADM_ENTRIES];
  logic [`ADM_QTY_W-1:0] snap_qty[`ADM_ENTRIES];

  // The snapshot copy sees the shadow before this cycle's commit
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int e = 0; e < `ADM_ENTRIES; e++) begin
          shadow_valid[g][e] <= 1'b0;
        end
      end
    end else begin
      if (load_history[HISTORY-2]) begin
        for (int e = 0; e < `ADM_ENTRIES; e++) begin
          snap_valid[e] <= shadow_valid[load_group_hold][e];
          snap_price[e] <= shadow_price[load_group_hold][e];
          snap_qty[e]   <= shadow_qty[load_group_hold][e];
        end
      end
      if (commit_valid) begin
        if (commit_clear) begin
          for (int e = 0; e < `ADM_ENTRIES; e++) begin
            shadow_valid[commit_group][e] <= 1'b0;
          end
        end
        shadow_valid[commit_group][commit_entry] <= 1'b1;
        shadow_price[commit_group][commit_entry] <= commit_price;
        shadow_qty[commit_group][commit_entry]   <= commit_qty;
      end
    end
  end

  // Image against the snapshot copy, with invalid entries zeroed
  logic image_matches;
  always_comb begin
    image_matches = 1'b1;
    for (int e = 0; e < `ADM_ENTRIES; e++) begin
      if (image_valid[e] !== snap_valid[e]) begin
        image_matches = 1'b0;
      end else if (snap_valid[e]) begin
        if (image_price[e*`ADM_PRICE_W+:`ADM_PRICE_W] !== snap_price[e] ||
            image_qty[e*`ADM_QTY_W+:`ADM_QTY_W] !== snap_qty[e]) begin
          image_matches = 1'b0;
        end
      end else if (image_price[e*`ADM_PRICE_W+:`ADM_PRICE_W] !== '0 ||
                   image_qty[e*`ADM_QTY_W+:`ADM_QTY_W] !== '0) begin
        image_matches = 1'b0;
      end
    end
  end

  a_image_equals_book :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) load_history[HISTORY-1] |-> image_matches)
  else $error("store: image of group %0d differs from the committed book", load_group_hold);

  // Commit spacing is an input rule, one write per bank follows from it
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) commit_valid |=> !commit_valid)
  else $error("store: commits in consecutive cycles");

  a_one_bank_write :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) $onehot0(bank_write))
  else $error("store: more than one bank written in a cycle");

  a_write_after_commit :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) commit_valid |=> $onehot(bank_write))
  else $error("store: commit not written to its bank");

  a_write_needs_commit :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) (bank_write != '0) |-> $past(
      commit_valid
  ))
  else $error("store: bank written without a commit");

  // Load timing
  a_load_spacing :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) load_valid |=> !load_valid [* 5])
  else $error("store: load requested while a load is running");

  a_halves_alternate :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) load_valid && loaded_once |-> load_half != last_half)
  else $error("store: load into the half that was loaded last");

  a_row0_read :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      load_valid |-> read_en && read_addr == start_address)
  else $error("store: row 0 not read in the grant cycle");

  for (genvar row = 1; row < `ADM_ROWS; row++) begin : g_row_order
    a_row_read :
    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        load_history[row-1] |-> read_en && read_addr == row_address[row])
    else $error("store: row %0d not read in order", row);
  end

  a_read_in_load :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      read_en |-> load_valid || (load_history[`ADM_ROWS-2:0] != '0))
  else $error("store: bank read outside a load");

  a_switch_time :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      load_history[HISTORY-1] |-> image_half == half_history[HISTORY-1])
  else $error("store: image did not switch 7 cycles after the load");

  a_image_stable :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      image_shown && !load_history[HISTORY-1] |-> image_unchanged)
  else $error("store: image changed outside its switch cycle");

  // Invalid entries are zeroed, so a finished image is fully known
  logic image_unknown;
  assign image_unknown = $isunknown({image_valid, image_price, image_qty});

  a_image_known :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) image_shown |-> !image_unknown)
  else $error("store: unknown bits in a finished image");

endmodule

bind adm_store adm_store_checker #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_store_checker (
    .clk(clk),
    .rst(rst),
    .commit_valid(commit_valid),
    .commit_group(commit_group),
    .commit_entry(commit_entry),
    .commit_price(commit_price),
    .commit_qty(commit_qty),
    .commit_clear(commit_clear),
    .load_valid(load_valid),
    .load_group(load_group),
    .load_half(load_half),
    .image_price(image_price),
    .image_qty(image_qty),
    .image_valid(image_valid),
    .read_en(read_en),
    .read_addr(read_addr),
    .bank_write(bank_write),
    .image_half(image_half_reg[0])
);
