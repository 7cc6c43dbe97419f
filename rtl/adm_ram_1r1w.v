// One-read one-write RAM with a registered read port

module adm_ram_1r1w #(
    parameter WIDTH = 56,
    parameter DEPTH = 96
) (
    input wire clk,

    // Write port
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,

    // Read port
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

`ifdef ADM_ASAP7_MACROS

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_W = 64;
  localparam MACRO_ADDR_W = 7;
  localparam MACRO_DEPTH = 128;
  localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = TILES * MACRO_W;

  // Deeper arrays would need a read mux across macros. Stop elaboration
  // with a missing module rather than build a RAM that aliases addresses.
  if (DEPTH > MACRO_DEPTH) begin : g_depth_unsupported
    adm_ram_1r1w_depth_above_128 u_unsupported ();
  end

  wire [PAD_W-1:0] wr_data_padded;
  // The padding bits of the last macro are written as zeros and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rd_data_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MACRO_ADDR_W-1:0] wr_addr_macro;
  wire [MACRO_ADDR_W-1:0] rd_addr_macro;

  assign wr_data_padded = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  assign wr_addr_macro  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
  assign rd_addr_macro  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
  assign rd_data        = rd_data_padded[WIDTH-1:0];

  // The macro samples the read address on rclk and drives its output from
  // that edge, so it already gives the wrapper's one cycle of latency.
  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      fakeregfile_128x64 u_macro (
          .rclk(clk),
          .ren_in(rd_en),
          .raddr_in(rd_addr_macro),
          .rdata_out(rd_data_padded[tile*MACRO_W+:MACRO_W]),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr_macro),
          .wdata_in(wr_data_padded[tile*MACRO_W+:MACRO_W]),
          .wmask_in({MACRO_W{1'b1}})
      );
    end
  endgenerate

`else

  // Rounded up to a power of two, like the macros, so every address is in range
  localparam WORDS = 1 << $clog2(DEPTH);

  reg [WIDTH-1:0] mem[0:WORDS-1];
  reg [WIDTH-1:0] rd_data_reg;

  // Nonblocking write, so a read of the same address sees the old word
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
