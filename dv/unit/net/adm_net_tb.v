// Both pricing networks side by side on one descriptor and image
`include "adm_defs.vh"

module adm_net_tb (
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
    input wire [`ADM_ENTRIES-1:0] image_valid,

    output wire outright_valid,
    output wire [`ADM_ROW_W-1:0] outright_row,
    output wire [2-1:0] outright_present,
    output wire [2*`ADM_PRICE_W-1:0] outright_price,
    output wire [2*`ADM_QTY_W-1:0] outright_qty,
    output wire [2*`ADM_GEN_W-1:0] outright_gen,
    output wire [2*`ADM_LEGS_W-1:0] outright_legs,
    output wire [2-1:0] outright_opp_valid,
    output wire [2*`ADM_PRICE_W-1:0] outright_opp_price,

    output wire spread_valid,
    output wire [`ADM_ROW_W-1:0] spread_row,
    output wire [`ADM_SPREAD_LANES-1:0] spread_present,
    output wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] spread_price,
    output wire [`ADM_SPREAD_LANES*`ADM_QTY_W-1:0] spread_qty,
    output wire [`ADM_SPREAD_LANES*`ADM_GEN_W-1:0] spread_gen,
    output wire [`ADM_SPREAD_LANES*`ADM_LEGS_W-1:0] spread_legs,
    output wire [`ADM_SPREAD_LANES-1:0] spread_opp_valid,
    output wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] spread_opp_price
);

  adm_net_outright u_net_outright (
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
      .out_valid(outright_valid),
      .out_row(outright_row),
      .out_present(outright_present),
      .out_price(outright_price),
      .out_qty(outright_qty),
      .out_gen(outright_gen),
      .out_legs(outright_legs),
      .out_opp_valid(outright_opp_valid),
      .out_opp_price(outright_opp_price)
  );

  adm_net_spread u_net_spread (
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
      .out_valid(spread_valid),
      .out_row(spread_row),
      .out_present(spread_present),
      .out_price(spread_price),
      .out_qty(spread_qty),
      .out_gen(spread_gen),
      .out_legs(spread_legs),
      .out_opp_valid(spread_opp_valid),
      .out_opp_price(spread_opp_price)
  );

endmodule
