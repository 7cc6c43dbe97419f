// Simulation model of the ASAP7 fakeregfile_128x64 register file macro
//
// The pins follow the platform's Liberty and LEF views, which differ from the
// single-port Verilog stub shipped beside them. The read port samples its
// address on rclk and drives the word from that edge, holding it while ren_in
// is low. Writes take an active-high bit mask on wclk, and a read of the word
// being written on the same edge returns the old word.

module fakeregfile_128x64 (
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
