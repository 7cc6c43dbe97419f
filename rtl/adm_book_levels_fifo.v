// Level entry FIFO in flops, with its head read straight from the array
`include "adm_book_defs.vh"

module adm_book_levels_fifo #(
    parameter DEPTH = `BOOK_LVL_FIFO_DEPTH
) (
    input wire clk,
    input wire rst,

    // Write side
    input wire push,
    input wire [`BOOK_LVL_W-1:0] push_data,

    // Read side
    input wire pop,
    output wire head_valid,
    output wire [`BOOK_LVL_W-1:0] head
);

  localparam PTR_W = $clog2(DEPTH);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;

  reg [`BOOK_LVL_W-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [`BOOK_CREDIT_W-1:0] count_reg;

  reg [`BOOK_CREDIT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // Pointers and count
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {`BOOK_CREDIT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= push_data;
    end
  end

  assign head_valid = count_reg != {`BOOK_CREDIT_W{1'b0}};
  assign head = mem_reg[rd_ptr_reg];

endmodule
