// Outright pricing network: bid and ask lanes of 25 paths each
`include "adm_defs.vh"

module adm_net_outright (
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

    // Results, bid lane then ask lane
    output wire out_valid,
    output wire [`ADM_ROW_W-1:0] out_row,
    output wire [2-1:0] out_present,
    output wire [2*`ADM_PRICE_W-1:0] out_price,
    output wire [2*`ADM_QTY_W-1:0] out_qty,
    output wire [2*`ADM_GEN_W-1:0] out_gen,
    output wire [2*`ADM_LEGS_W-1:0] out_legs,
    output wire [2-1:0] out_opp_valid,
    output wire [2*`ADM_PRICE_W-1:0] out_opp_price
);

  wire [`ADM_ROW_W-1:0] sel_row;
  wire [`ADM_GENLIM_W-1:0] sel_genlim;
  wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] op_price;
  wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] op_qty;
  wire [`ADM_ENTRIES-1:0] op_present;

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
      .sel_genlim(sel_genlim),
      .op_price(op_price),
      .op_qty(op_qty),
      .op_present(op_present),
      .result_valid(out_valid),
      .result_row(out_row)
  );

  adm_net_outright_lane #(
      .SIDE(`ADM_SIDE_BID)
  ) u_bid (
      .clk(clk),
      .sel_row(sel_row),
      .sel_genlim(sel_genlim),
      .op_price(op_price),
      .op_qty(op_qty),
      .op_present(op_present),
      .out_present(out_present[0]),
      .out_price(out_price[0+:`ADM_PRICE_W]),
      .out_qty(out_qty[0+:`ADM_QTY_W]),
      .out_gen(out_gen[0+:`ADM_GEN_W]),
      .out_legs(out_legs[0+:`ADM_LEGS_W]),
      .out_opp_valid(out_opp_valid[0]),
      .out_opp_price(out_opp_price[0+:`ADM_PRICE_W])
  );

  adm_net_outright_lane #(
      .SIDE(`ADM_SIDE_ASK)
  ) u_ask (
      .clk(clk),
      .sel_row(sel_row),
      .sel_genlim(sel_genlim),
      .op_price(op_price),
      .op_qty(op_qty),
      .op_present(op_present),
      .out_present(out_present[1]),
      .out_price(out_price[`ADM_PRICE_W+:`ADM_PRICE_W]),
      .out_qty(out_qty[`ADM_QTY_W+:`ADM_QTY_W]),
      .out_gen(out_gen[`ADM_GEN_W+:`ADM_GEN_W]),
      .out_legs(out_legs[`ADM_LEGS_W+:`ADM_LEGS_W]),
      .out_opp_valid(out_opp_valid[1]),
      .out_opp_price(out_opp_price[`ADM_PRICE_W+:`ADM_PRICE_W])
  );

endmodule
