// Spread pricing network: five lanes of 5 paths each
`include "adm_defs.vh"

module adm_net_spread (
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

    // Results, lane 0 in the low bits
    output wire out_valid,
    output wire [`ADM_ROW_W-1:0] out_row,
    output wire [`ADM_SPREAD_LANES-1:0] out_present,
    output wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] out_price,
    output wire [`ADM_SPREAD_LANES*`ADM_QTY_W-1:0] out_qty,
    output wire [`ADM_SPREAD_LANES*`ADM_GEN_W-1:0] out_gen,
    output wire [`ADM_SPREAD_LANES*`ADM_LEGS_W-1:0] out_legs,
    output wire [`ADM_SPREAD_LANES-1:0] out_opp_valid,
    output wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] out_opp_price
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

  genvar lane;
  generate
    for (lane = 0; lane < `ADM_SPREAD_LANES; lane = lane + 1) begin : g_lane
      adm_net_spread_lane #(
          .LANE(lane)
      ) u_lane (
          .clk(clk),
          .sel_row(sel_row),
          .sel_genlim(sel_genlim),
          .op_price(op_price),
          .op_qty(op_qty),
          .op_present(op_present),
          .out_present(out_present[lane]),
          .out_price(out_price[lane*`ADM_PRICE_W+:`ADM_PRICE_W]),
          .out_qty(out_qty[lane*`ADM_QTY_W+:`ADM_QTY_W]),
          .out_gen(out_gen[lane*`ADM_GEN_W+:`ADM_GEN_W]),
          .out_legs(out_legs[lane*`ADM_LEGS_W+:`ADM_LEGS_W]),
          .out_opp_valid(out_opp_valid[lane]),
          .out_opp_price(out_opp_price[lane*`ADM_PRICE_W+:`ADM_PRICE_W])
      );
    end
  endgenerate

endmodule
