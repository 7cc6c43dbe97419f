// Two-flop synchronizer for a level from another clock domain

module adm_risk_sync #(
    parameter RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst,
    input  wire async_in,
    output wire sync_out
);

  (* async_reg = "true" *) reg meta_reg;
  (* async_reg = "true" *) reg sync_reg;

  always @(posedge clk) begin
    if (rst) begin
      meta_reg <= RESET_VALUE;
      sync_reg <= RESET_VALUE;
    end else begin
      meta_reg <= async_in;
      sync_reg <= meta_reg;
    end
  end

  assign sync_out = sync_reg;

endmodule
