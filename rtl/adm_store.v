// Direct book and launch image
//
// The book sits in seven RAM banks, one row of seven entries per address, with
// a valid flop per entry beside it. A load reads the granted group's six rows
// on consecutive cycles into one half of a double-buffered image while the
// networks read the other half. Commits that reach the loading group after
// its row was read are merged into the image, and at the snapshot the image
// takes the group's valid bits, so the finished image is the book as it stood
// at the start of the snapshot cycle.
`include "adm_defs.vh"

module adm_store #(
    parameter GROUPS  = 16,
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input wire clk,
    input wire rst,

    // Commits from ingress
    input wire commit_valid,
    input wire [GROUP_W-1:0] commit_group,
    input wire [`ADM_ENTRY_W-1:0] commit_entry,
    input wire [`ADM_PRICE_W-1:0] commit_price,
    input wire [`ADM_QTY_W-1:0] commit_qty,
    input wire commit_clear,

    // Load request from the scheduler
    input wire load_valid,
    input wire [GROUP_W-1:0] load_group,
    input wire load_half,

    // Completed image
    output wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] image_price,
    output wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] image_qty,
    output wire [`ADM_ENTRIES-1:0] image_valid
);

  `include "adm_entry_map.vh"

  localparam DEPTH = GROUPS * `ADM_ROWS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam LAST_ROW = `ADM_ROWS - 1;

  // Registered commit
  reg commit_valid_reg;
  reg [GROUP_W-1:0] commit_group_reg;
  reg [`ADM_BANK_W-1:0] commit_bank_reg;
  reg [ADDR_W-1:0] commit_addr_reg;
  reg [`ADM_ENTRIES-1:0] commit_onehot_reg;
  reg [`ADM_BOOK_W-1:0] commit_data_reg;

  // The same commit one cycle later, for the row that was being read
  reg forward_valid_reg;
  reg [GROUP_W-1:0] forward_group_reg;
  reg [`ADM_ENTRIES-1:0] forward_onehot_reg;
  reg [`ADM_BOOK_W-1:0] forward_data_reg;

  // Book valid bits, one word of entries per group
  reg [GROUPS*`ADM_ENTRIES-1:0] book_valid_reg;

  // Load progress
  reg load_busy_reg;
  reg [`ADM_ROWS-1:0] landing_row_reg;
  reg [`ADM_ROWS-1:0] rows_landed_reg;
  reg [GROUP_W-1:0] load_group_reg;
  reg load_half_reg;
  reg [ADDR_W-1:0] read_addr_reg;

  // Image halves
  reg [`ADM_ENTRIES*`ADM_PRICE_W-1:0] half0_price_reg;
  reg [`ADM_ENTRIES*`ADM_QTY_W-1:0] half0_qty_reg;
  reg [`ADM_ENTRIES-1:0] half0_valid_reg;
  reg [`ADM_ENTRIES*`ADM_PRICE_W-1:0] half1_price_reg;
  reg [`ADM_ENTRIES*`ADM_QTY_W-1:0] half1_qty_reg;
  reg [`ADM_ENTRIES-1:0] half1_valid_reg;
  reg [`ADM_ENTRIES-1:0] image_half_reg;

  // Commit decode
  wire [`ADM_ROW_W-1:0] commit_row;
  wire [`ADM_BANK_W-1:0] commit_bank;
  wire [ADDR_W-1:0] commit_addr;
  wire [`ADM_ENTRIES-1:0] commit_onehot;

  assign commit_row = adm_entry_row(commit_entry);
  assign commit_bank = adm_entry_bank(commit_entry);
  assign commit_onehot = {{(`ADM_ENTRIES - 1) {1'b0}}, 1'b1} << commit_entry;
  assign commit_addr = row_address(commit_group, commit_row);

  always @(posedge clk) begin
    if (rst) begin
      commit_valid_reg  <= 1'b0;
      forward_valid_reg <= 1'b0;
    end else begin
      commit_valid_reg  <= commit_valid;
      forward_valid_reg <= commit_valid_reg;
    end
  end

  always @(posedge clk) begin
    commit_group_reg   <= commit_group;
    commit_bank_reg    <= commit_bank;
    commit_addr_reg    <= commit_addr;
    commit_onehot_reg  <= commit_onehot;
    commit_data_reg    <= {commit_qty, commit_price};
    forward_group_reg  <= commit_group_reg;
    forward_onehot_reg <= commit_onehot_reg;
    forward_data_reg   <= commit_data_reg;
  end

  // Book valid bits
  integer group;
  always @(posedge clk) begin
    if (rst) begin
      book_valid_reg <= {(GROUPS * `ADM_ENTRIES) {1'b0}};
    end else if (commit_valid) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (commit_group == group[GROUP_W-1:0]) begin
          if (commit_clear) begin
            book_valid_reg[group*`ADM_ENTRIES+:`ADM_ENTRIES] <= commit_onehot;
          end else begin
            book_valid_reg[group*`ADM_ENTRIES+:`ADM_ENTRIES] <=
                book_valid_reg[group*`ADM_ENTRIES+:`ADM_ENTRIES] | commit_onehot;
          end
        end
      end
    end
  end

  // Load sequencing
  wire load_final;
  wire read_en;
  wire [ADDR_W-1:0] read_addr;
  wire [ADDR_W-1:0] load_base;

  assign load_final = landing_row_reg[LAST_ROW];
  assign load_base = row_address(load_group, {`ADM_ROW_W{1'b0}});
  assign read_en = load_valid || (load_busy_reg && !load_final);
  assign read_addr = load_valid ? load_base : read_addr_reg;

  // A new load may start in the snapshot cycle of the previous one, so the
  // start takes priority over the finish.
  always @(posedge clk) begin
    if (rst) begin
      load_busy_reg   <= 1'b0;
      landing_row_reg <= {`ADM_ROWS{1'b0}};
      rows_landed_reg <= {`ADM_ROWS{1'b0}};
      image_half_reg  <= {`ADM_ENTRIES{1'b0}};
    end else begin
      if (load_valid) begin
        load_busy_reg   <= 1'b1;
        landing_row_reg <= {{(`ADM_ROWS - 1) {1'b0}}, 1'b1};
        rows_landed_reg <= {{(`ADM_ROWS - 1) {1'b0}}, 1'b1};
      end else if (load_final) begin
        load_busy_reg   <= 1'b0;
        landing_row_reg <= {`ADM_ROWS{1'b0}};
      end else if (load_busy_reg) begin
        landing_row_reg <= {landing_row_reg[`ADM_ROWS-2:0], 1'b0};
        rows_landed_reg <= {rows_landed_reg[`ADM_ROWS-2:0], 1'b1};
      end
      if (load_final) begin
        image_half_reg <= {`ADM_ENTRIES{load_half_reg}};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      load_group_reg <= {GROUP_W{1'b0}};
      load_half_reg  <= 1'b0;
      read_addr_reg  <= {ADDR_W{1'b0}};
    end else if (load_valid) begin
      load_group_reg <= load_group;
      load_half_reg  <= load_half;
      read_addr_reg  <= load_base + 1'b1;
    end else if (load_busy_reg) begin
      read_addr_reg <= read_addr_reg + 1'b1;
    end
  end

  // Book banks
  wire [`ADM_BANKS-1:0] bank_write;
  wire [`ADM_BANKS*`ADM_BOOK_W-1:0] bank_data;

  genvar bank;
  generate
    for (bank = 0; bank < `ADM_BANKS; bank = bank + 1) begin : g_bank
      assign bank_write[bank] = commit_valid_reg && (commit_bank_reg == bank);

      adm_ram_1r1w #(
          .WIDTH(`ADM_BOOK_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .wr_en(bank_write[bank]),
          .wr_addr(commit_addr_reg),
          .wr_data(commit_data_reg),
          .rd_en(read_en),
          .rd_addr(read_addr),
          .rd_data(bank_data[bank*`ADM_BOOK_W+:`ADM_BOOK_W])
      );
    end
  endgenerate

  // Image entry updates
  wire commit_hits_load;
  wire forward_hits_load;
  wire [`ADM_ENTRIES-1:0] snapshot_valid;
  wire [`ADM_ENTRIES-1:0] entry_write;
  wire [`ADM_ENTRIES*`ADM_BOOK_W-1:0] entry_data;

  assign commit_hits_load = commit_valid_reg && load_busy_reg && (commit_group_reg == load_group_reg);
  assign forward_hits_load = forward_valid_reg && load_busy_reg &&
      (forward_group_reg == load_group_reg);
  assign snapshot_valid = book_valid_reg[load_group_reg*`ADM_ENTRIES+:`ADM_ENTRIES];

  // A commit registered in the cycle its row was read missed the RAM, so it
  // is forwarded as the row lands. One registered in or after the landing
  // cycle is written into the image directly. At the snapshot every entry
  // whose valid bit is clear is zeroed, so no stale or unwritten word leaves.
  genvar row;
  generate
    for (row = 0; row < `ADM_ROWS; row = row + 1) begin : g_row
      for (bank = 0; bank < `ADM_BANKS; bank = bank + 1) begin : g_entry
        localparam ENTRY = adm_place_entry(row, bank);

        wire landing;
        wire direct_hit;
        wire forward_hit;
        wire clear_hit;

        assign landing = landing_row_reg[row];
        assign direct_hit = commit_hits_load && commit_onehot_reg[ENTRY] && rows_landed_reg[row];
        assign forward_hit = forward_hits_load && forward_onehot_reg[ENTRY] && landing;
        assign clear_hit = load_final && !snapshot_valid[ENTRY];

        assign entry_write[ENTRY] = landing || direct_hit || clear_hit;
        assign entry_data[ENTRY*`ADM_BOOK_W+:`ADM_BOOK_W] =
            clear_hit ? {`ADM_BOOK_W{1'b0}} :
            direct_hit ? commit_data_reg :
            forward_hit ? forward_data_reg :
            bank_data[bank*`ADM_BOOK_W+:`ADM_BOOK_W];
      end
    end
  endgenerate

  // Image halves
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < `ADM_ENTRIES; entry = entry + 1) begin
      if (load_busy_reg && entry_write[entry]) begin
        if (load_half_reg) begin
          half1_price_reg[entry*`ADM_PRICE_W+:`ADM_PRICE_W] <=
              entry_data[entry*`ADM_BOOK_W+:`ADM_PRICE_W];
          half1_qty_reg[entry*`ADM_QTY_W+:`ADM_QTY_W] <=
              entry_data[entry*`ADM_BOOK_W+`ADM_PRICE_W+:`ADM_QTY_W];
        end else begin
          half0_price_reg[entry*`ADM_PRICE_W+:`ADM_PRICE_W] <=
              entry_data[entry*`ADM_BOOK_W+:`ADM_PRICE_W];
          half0_qty_reg[entry*`ADM_QTY_W+:`ADM_QTY_W] <=
              entry_data[entry*`ADM_BOOK_W+`ADM_PRICE_W+:`ADM_QTY_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      half0_valid_reg <= {`ADM_ENTRIES{1'b0}};
      half1_valid_reg <= {`ADM_ENTRIES{1'b0}};
    end else if (load_final) begin
      if (load_half_reg) begin
        half1_valid_reg <= snapshot_valid;
      end else begin
        half0_valid_reg <= snapshot_valid;
      end
    end
  end

  // Outputs from the completed half. The select flop is copied per entry to
  // keep its fanout low, because the networks' operand muxes follow.
  genvar shown;
  generate
    for (shown = 0; shown < `ADM_ENTRIES; shown = shown + 1) begin : g_output
      assign image_price[shown*`ADM_PRICE_W+:`ADM_PRICE_W] = image_half_reg[shown] ?
          half1_price_reg[shown*`ADM_PRICE_W+:`ADM_PRICE_W] :
          half0_price_reg[shown*`ADM_PRICE_W+:`ADM_PRICE_W];
      assign image_qty[shown*`ADM_QTY_W+:`ADM_QTY_W] = image_half_reg[shown] ?
          half1_qty_reg[shown*`ADM_QTY_W+:`ADM_QTY_W] :
          half0_qty_reg[shown*`ADM_QTY_W+:`ADM_QTY_W];
      assign image_valid[shown] = image_half_reg[shown] ? half1_valid_reg[shown] : half0_valid_reg[shown];
    end
  endgenerate

  // Address of a group's row, group * 6 + row without a multiplier
  function automatic [ADDR_W-1:0] row_address;
    input [GROUP_W-1:0] addr_group;
    input [`ADM_ROW_W-1:0] addr_row;
    reg [GROUP_W+2:0] sum;
    begin
      sum = {1'b0, addr_group, 2'b00} + {2'b00, addr_group, 1'b0} + {{GROUP_W{1'b0}}, addr_row};
      row_address = sum[ADDR_W-1:0];
    end
  endfunction

endmodule
