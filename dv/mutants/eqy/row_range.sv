// Row select of the launch stays on the six image rows from reset on
`include "adm_defs.vh"

module adm_row_range (
    input wire clk,
    input wire rst,
    input wire desc_valid,
    input wire [`ADM_COUNT_W-1:0] desc_count,
    input wire [`ADM_GENLIM_W-1:0] desc_genlim,
    input wire desc_spec,
    input wire [`ADM_ENTRY_W-1:0] desc_overlay_entry,
    input wire [`ADM_PRICE_W-1:0] desc_overlay_price,
    input wire [`ADM_QTY_W-1:0] desc_overlay_qty,
    input wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] image_price,
    input wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] image_qty,
    input wire [`ADM_ENTRIES-1:0] image_valid
);

  wire [`ADM_ROW_W-1:0] sel_row;

  adm_net_launch u_launch (
      .clk(clk),
      .rst(rst),
      .desc_valid(desc_valid),
      .desc_count(desc_count),
      .desc_genlim(desc_genlim),
      .desc_spec(desc_spec),
      .desc_overlay_entry(desc_overlay_entry),
      .desc_overlay_price(desc_overlay_price),
      .desc_overlay_qty(desc_overlay_qty),
      .image_price(image_price),
      .image_qty(image_qty),
      .image_valid(image_valid),
      .sel_row(sel_row),
      .sel_genlim(),
      .op_price(),
      .op_qty(),
      .op_present(),
      .result_valid(),
      .result_row()
  );

  // Reset in the first cycle, then any input sequence, resets included
  always @(*) begin
    if ($initstate) begin
      assume (rst);
    end else begin
      assert (sel_row < `ADM_ROWS);
    end
  end

endmodule
