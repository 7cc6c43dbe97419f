// Pricing network assertions, bound to both networks
`include "adm_defs.vh"

module adm_net_checker #(
    parameter LANES = 2,
    parameter [`ADM_LEGS_W-1:0] GEN2_LEGS = 2'd3
) (
    input wire clk,
    input wire rst,
    input wire desc_valid,
    input wire out_valid,
    input wire [`ADM_ROW_W-1:0] out_row,
    input wire [LANES-1:0] out_present,
    input wire [LANES*`ADM_PRICE_W-1:0] out_price,
    input wire [LANES*`ADM_QTY_W-1:0] out_qty,
    input wire [LANES*`ADM_GEN_W-1:0] out_gen,
    input wire [LANES*`ADM_LEGS_W-1:0] out_legs,
    input wire [LANES-1:0] out_opp_valid
);

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  reg rst_sampled;
  always @(posedge clk) rst_sampled <= rst;

  localparam LATENCY = 8;

  // Network cycles of the running launch
  reg [`ADM_ROW_W-1:0] left_reg;
  wire launch_cycle = desc_valid || (left_reg != 3'd0);
  wire [`ADM_ROW_W-1:0] launch_row = desc_valid ? 3'd0 : 3'd6 - left_reg;

  always @(posedge clk) begin
    if (rst) begin
      left_reg <= 3'd0;
    end else if (desc_valid) begin
      left_reg <= 3'd5;
    end else if (left_reg != 3'd0) begin
      left_reg <= left_reg - 3'd1;
    end
  end

  // Launches are at least one slot apart
  assert property (@(posedge clk) disable iff (rst || rst_sampled) desc_valid |-> left_reg == 3'd0)
  else $error("desc_valid inside a running launch");

  // Results leave exactly eight cycles after their network cycle
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      launch_cycle |-> ##LATENCY (out_valid && out_row == $past(
      launch_row, LATENCY
  )))
  else $error("row result missing or out of order");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) out_valid |-> $past(
      launch_cycle, LATENCY
  ) && !$past(
      rst, LATENCY
  ))
  else $error("out_valid without a launch");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) out_valid |-> out_row < `ADM_ROWS)
  else $error("out_row out of range");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) out_valid |-> !$isunknown(
      {out_present, out_opp_valid}
  ))
  else $error("unknown present or opposite valid");

  // Winner fields
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire present = out_present[lane];
      wire [`ADM_PRICE_W-1:0] price = out_price[lane*`ADM_PRICE_W+:`ADM_PRICE_W];
      wire [`ADM_QTY_W-1:0] qty = out_qty[lane*`ADM_QTY_W+:`ADM_QTY_W];
      wire [`ADM_GEN_W-1:0] gen = out_gen[lane*`ADM_GEN_W+:`ADM_GEN_W];
      wire [`ADM_LEGS_W-1:0] legs = out_legs[lane*`ADM_LEGS_W+:`ADM_LEGS_W];

      assert property (@(posedge clk) disable iff (rst || rst_sampled)
          out_valid && present |-> qty != {`ADM_QTY_W{1'b0}} &&
          ((gen == 2'd1 && legs == 2'd2) || (gen == 2'd2 && legs == GEN2_LEGS)))
      else $error("lane %0d: present with zero quantity or illegal gen/legs", lane);

      assert property (@(posedge clk) disable iff (rst || rst_sampled)
          out_valid && !present |-> price == {`ADM_PRICE_W{1'b0}} &&
          qty == {`ADM_QTY_W{1'b0}} && gen == 2'd0 && legs == 2'd0)
      else $error("lane %0d: absent result with non-zero fields", lane);
    end
  endgenerate

endmodule

bind adm_net_outright adm_net_checker #(
    .LANES(2),
    .GEN2_LEGS(2'd3)
) u_net_checker (
    .clk(clk),
    .rst(rst),
    .desc_valid(desc_valid),
    .out_valid(out_valid),
    .out_row(out_row),
    .out_present(out_present),
    .out_price(out_price),
    .out_qty(out_qty),
    .out_gen(out_gen),
    .out_legs(out_legs),
    .out_opp_valid(out_opp_valid)
);

bind adm_net_spread adm_net_checker #(
    .LANES(`ADM_SPREAD_LANES),
    .GEN2_LEGS(2'd2)
) u_net_checker (
    .clk(clk),
    .rst(rst),
    .desc_valid(desc_valid),
    .out_valid(out_valid),
    .out_row(out_row),
    .out_present(out_present),
    .out_price(out_price),
    .out_qty(out_qty),
    .out_gen(out_gen),
    .out_legs(out_legs),
    .out_opp_valid(out_opp_valid)
);
