// Launch control and operand masking shared by both pricing networks
//
// A launch occupies the network for six cycles starting with desc_valid, one
// image row per cycle. We hold the descriptor fields for those cycles and
// present every direct entry of the image as it must be seen by the paths:
// the overlay applied, and quantity 0 or an expiration outside the count
// turning the entry absent.
`include "adm_defs.vh"

module adm_net_launch (
    input wire clk,
    input wire rst,

    // Launch descriptor
    input wire desc_valid,
    input wire [`ADM_COUNT_W-1:0] desc_count,
    input wire [`ADM_GENLIM_W-1:0] desc_genlim,
    input wire desc_spec,
    input wire [`ADM_ENTRY_W-1:0] desc_overlay_entry,
    input wire [`ADM_PRICE_W-1:0] desc_overlay_price,
    input wire [`ADM_QTY_W-1:0] desc_overlay_qty,

    // Image half of the launch
    input wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] image_price,
    input wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] image_qty,
    input wire [`ADM_ENTRIES-1:0] image_valid,

    // Operands of the current network cycle
    output wire [`ADM_ROW_W-1:0] sel_row,
    output wire [`ADM_GENLIM_W-1:0] sel_genlim,
    output reg [`ADM_ENTRIES*`ADM_PRICE_W-1:0] op_price,
    output reg [`ADM_ENTRIES*`ADM_QTY_W-1:0] op_qty,
    output reg [`ADM_ENTRIES-1:0] op_present,

    // Row timing at the network outputs
    output wire result_valid,
    output wire [`ADM_ROW_W-1:0] result_row
);

  `include "adm_entry_map.vh"

  // Operand select, two adds, five compare stages
  localparam LATENCY = 8;
  localparam LAST_ROW = `ADM_ROWS - 1;

  reg busy_reg;
  reg [`ADM_ROW_W-1:0] row_reg;
  reg [`ADM_COUNT_W-1:0] count_reg;
  reg [`ADM_GENLIM_W-1:0] genlim_reg;
  reg spec_reg;
  reg [`ADM_ENTRY_W-1:0] overlay_entry_reg;
  reg [`ADM_PRICE_W-1:0] overlay_price_reg;
  reg [`ADM_QTY_W-1:0] overlay_qty_reg;
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY*`ADM_ROW_W-1:0] row_pipe_reg;

  wire sel_valid;
  wire [`ADM_COUNT_W-1:0] sel_count;
  wire sel_spec;
  wire [`ADM_ENTRY_W-1:0] sel_overlay_entry;
  wire [`ADM_PRICE_W-1:0] sel_overlay_price;
  wire [`ADM_QTY_W-1:0] sel_overlay_qty;

  integer entry;
  reg overlay_present;
  reg image_present;
  reg in_count;

  // Row counter
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      row_reg  <= {`ADM_ROW_W{1'b0}};
    end else if (desc_valid) begin
      busy_reg <= 1'b1;
      row_reg  <= 3'd1;
    end else if (busy_reg) begin
      busy_reg <= (row_reg != LAST_ROW);
      row_reg  <= (row_reg == LAST_ROW) ? {`ADM_ROW_W{1'b0}} : row_reg + 3'd1;
    end
  end

  // Descriptor hold
  always @(posedge clk) begin
    if (desc_valid) begin
      count_reg <= desc_count;
      genlim_reg <= desc_genlim;
      spec_reg <= desc_spec;
      overlay_entry_reg <= desc_overlay_entry;
      overlay_price_reg <= desc_overlay_price;
      overlay_qty_reg <= desc_overlay_qty;
    end
  end

  // Row 0 is selected in the descriptor cycle itself, so we take the fields
  // straight from the descriptor there and from the hold registers after.
  // The row counter rests at 0 between launches, so the row select does not
  // depend on desc_valid, which keeps that signal off the wide operand
  // multiplexers.
  assign sel_valid = desc_valid | busy_reg;
  assign sel_row = row_reg;
  assign sel_count = desc_valid ? desc_count : count_reg;
  assign sel_genlim = desc_valid ? desc_genlim : genlim_reg;
  assign sel_spec = desc_valid ? desc_spec : spec_reg;
  assign sel_overlay_entry = desc_valid ? desc_overlay_entry : overlay_entry_reg;
  assign sel_overlay_price = desc_valid ? desc_overlay_price : overlay_price_reg;
  assign sel_overlay_qty = desc_valid ? desc_overlay_qty : overlay_qty_reg;

  // Masked direct entries. Quantity 0 is tested ahead of the overlay
  // multiplexer to keep the reduction off the descriptor path.
  always @* begin
    overlay_present = sel_overlay_qty != {`ADM_QTY_W{1'b0}};
    for (entry = 0; entry < `ADM_ENTRIES; entry = entry + 1) begin
      image_present = image_valid[entry] &&
          image_qty[entry*`ADM_QTY_W+:`ADM_QTY_W] != {`ADM_QTY_W{1'b0}};
      in_count = adm_instr_back(entry[`ADM_ENTRY_W-1:1]) < sel_count;
      if (sel_spec && sel_overlay_entry == entry[`ADM_ENTRY_W-1:0]) begin
        op_price[entry*`ADM_PRICE_W+:`ADM_PRICE_W] = sel_overlay_price;
        op_qty[entry*`ADM_QTY_W+:`ADM_QTY_W] = sel_overlay_qty;
        op_present[entry] = overlay_present && in_count;
      end else begin
        op_price[entry*`ADM_PRICE_W+:`ADM_PRICE_W] = image_price[entry*`ADM_PRICE_W+:`ADM_PRICE_W];
        op_qty[entry*`ADM_QTY_W+:`ADM_QTY_W] = image_qty[entry*`ADM_QTY_W+:`ADM_QTY_W];
        op_present[entry] = image_present && in_count;
      end
    end
  end

  // Row timing
  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      row_pipe_reg   <= {LATENCY * `ADM_ROW_W{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], sel_valid};
      row_pipe_reg   <= {row_pipe_reg[(LATENCY-1)*`ADM_ROW_W-1:0], sel_row};
    end
  end

  assign result_valid = valid_pipe_reg[LATENCY-1];
  assign result_row   = row_pipe_reg[LATENCY*`ADM_ROW_W-1-:`ADM_ROW_W];

endmodule
