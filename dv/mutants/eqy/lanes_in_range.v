// Five spread lanes behind a row select held to the image rows
//
// The launch row counter never leaves rows 0 to 5 after reset (row_range.sby),
// so holding the select to row 0 outside them changes nothing in the engine.
`include "adm_defs.vh"

module adm_lanes_in_range (
    input wire clk,
    input wire [`ADM_ROW_W-1:0] sel_row,
    input wire [`ADM_GENLIM_W-1:0] sel_genlim,
    input wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] op_price,
    input wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] op_qty,
    input wire [`ADM_ENTRIES-1:0] op_present,
    output wire [`ADM_SPREAD_LANES-1:0] out_present,
    output wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] out_price,
    output wire [`ADM_SPREAD_LANES*`ADM_QTY_W-1:0] out_qty,
    output wire [`ADM_SPREAD_LANES*`ADM_GEN_W-1:0] out_gen,
    output wire [`ADM_SPREAD_LANES*`ADM_LEGS_W-1:0] out_legs,
    output wire [`ADM_SPREAD_LANES-1:0] out_opp_valid,
    output wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] out_opp_price
);

  wire [`ADM_ROW_W-1:0] image_row = (sel_row < `ADM_ROWS) ? sel_row : {`ADM_ROW_W{1'b0}};

  genvar lane;
  generate
    for (lane = 0; lane < `ADM_SPREAD_LANES; lane = lane + 1) begin : g_lane
      adm_net_spread_lane #(
          .LANE(lane)
      ) u_lane (
          .clk(clk),
          .sel_row(image_row),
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
