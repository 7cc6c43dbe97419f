// Synchronous FIFO with its head and valid flag driven from registers

module adm_risk_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 8
) (
    input wire clk,
    input wire rst,

    // Write side
    input wire wr_en,
    input wire [WIDTH-1:0] wr_data,
    output wire full,

    // Read side
    output wire rd_valid,
    input wire rd_ready,
    output wire [WIDTH-1:0] rd_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg valid_reg;
  reg full_reg;

  // The output valid is gated by reset, so no beat is offered in the cycle
  // that reset rises, before the flags have been cleared.
  wire pop = valid_reg && rd_ready && !rst;
  wire push = wr_en && (!full_reg || pop);

  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Pointers and flags
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      valid_reg  <= 1'b0;
      full_reg   <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
      valid_reg <= count_next != {COUNT_W{1'b0}};
      full_reg  <= count_next == COUNT_FULL;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= wr_data;
    end
  end

  assign full = full_reg;
  assign rd_valid = valid_reg && !rst;
  assign rd_data = mem_reg[rd_ptr_reg];

endmodule
