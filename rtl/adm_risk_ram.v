// RAM of any depth built from banks of the shared one-read one-write wrapper.
// Each bank is at most 128 words deep, the deepest register-file macro, so
// the macro build maps every bank; the read data is picked by the bank of
// the registered read address.

module adm_risk_ram #(
    parameter WIDTH = 60,
    parameter DEPTH = 1024
) (
    input wire clk,

    // Write port
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,

    // Read port, one cycle of latency
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam BANK_DEPTH = (DEPTH > 128) ? 128 : DEPTH;
  localparam BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  wire [WIDTH-1:0] bank_rd_data[0:BANKS-1];
  wire [SEL_W-1:0] wr_bank;
  wire [SEL_W-1:0] rd_bank;
  reg  [SEL_W-1:0] rd_bank_reg;

  // Bank select
  generate
    if (BANKS > 1) begin : g_banked
      assign wr_bank = wr_addr[ADDR_W-1:BANK_ADDR_W];
      assign rd_bank = rd_addr[ADDR_W-1:BANK_ADDR_W];
    end else begin : g_single
      assign wr_bank = 1'b0;
      assign rd_bank = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  // Banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      adm_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk(clk),
          .wr_en(wr_en && (wr_bank == bank)),
          .wr_addr(wr_addr[BANK_ADDR_W-1:0]),
          .wr_data(wr_data),
          .rd_en(rd_en && (rd_bank == bank)),
          .rd_addr(rd_addr[BANK_ADDR_W-1:0]),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  assign rd_data = bank_rd_data[rd_bank_reg];

endmodule
