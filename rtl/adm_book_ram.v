// Single-port RAM with a registered read and no write mask
//
// One access per cycle: a write when en and we are high, a read when en is
// high and we low, with the word on rd_data from the next cycle until the
// next read. The macro build tiles the array with 256 x 256 single-port
// macros and picks the read word by the registered address.

module adm_book_ram #(
    parameter WIDTH = 64,
    parameter DEPTH = 256
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);

`ifdef ADM_ASAP7_MACROS

  localparam MACRO_W = 256;
  localparam MACRO_ADDR_W = 8;
  localparam MACRO_DEPTH = 256;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = COLUMNS * MACRO_W;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [PAD_W-1:0] wr_data_padded;
  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [ROW_W-1:0] row;
  reg [ROW_W-1:0] rd_row_reg;
  // Padding bits are written as zeros and never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] row_rd_data[0:(1<<ROW_W)-1];
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_data_padded = {{(PAD_W - WIDTH) {1'b0}}, wr_data};

  generate
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = 1'b0;
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
    end
  endgenerate

  always @(posedge clk) begin
    if (en && !we) begin
      rd_row_reg <= row;
    end
  end

  // Macro tiles. Row numbers past the last tile read zeros, so the row
  // select never runs past the array.
  genvar row_index;
  genvar column;
  generate
    for (row_index = ROWS; row_index < (1 << ROW_W); row_index = row_index + 1) begin : g_no_row
      assign row_rd_data[row_index] = {PAD_W{1'b0}};
    end
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(en && (row == row_index)),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wr_data_padded[column*MACRO_W+:MACRO_W]),
            .rd_out(row_rd_data[row_index][column*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

  assign rd_data = row_rd_data[rd_row_reg][WIDTH-1:0];

`else

  // Rounded up to a power of two, so every address is in range
  localparam WORDS = 1 << ADDR_W;

  reg [WIDTH-1:0] mem[0:WORDS-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wr_data;
    end
    if (en && !we) begin
      rd_data_reg <= mem[addr];
    end
  end

  assign rd_data = rd_data_reg;

`endif

endmodule
