// One watched beat through an output FIFO of the risk gate

module adm_risk_fifo_props #(
    parameter WIDTH   = 64,
    parameter DEPTH   = 8,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic pick,
    input logic wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic full,
    input logic rd_valid,
    input logic rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [PTR_W-1:0] fifo_rd_ptr,
    input logic [PTR_W-1:0] fifo_wr_ptr,
    input logic [DEPTH*WIDTH-1:0] fifo_words
);

  localparam [COUNT_W-1:0] LIMIT = DEPTH;

  wire pop = rd_valid && rd_ready;

  // Occupancy from writes and handovers alone
  logic [COUNT_W-1:0] count_reg;

  // The watched beat, its data and the beats still ahead of it
  logic watching_reg;
  logic [COUNT_W-1:0] ahead_reg;
  logic [WIDTH-1:0] data_reg;
  wire [PTR_W-1:0] watch_ptr = fifo_rd_ptr + ahead_reg[PTR_W-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      count_reg <= '0;
      watching_reg <= 1'b0;
      ahead_reg <= '0;
    end else begin
      count_reg <= count_reg + COUNT_W'(wr_en) - COUNT_W'(pop);
      if (!watching_reg && wr_en && pick) begin
        watching_reg <= 1'b1;
        ahead_reg <= count_reg - COUNT_W'(pop);
        data_reg <= wr_data;
      end else if (watching_reg && pop) begin
        watching_reg <= ahead_reg != '0;
        ahead_reg <= ahead_reg - 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assert (count_reg <= LIMIT);
      assert (full == (count_reg == LIMIT));
      assert (rd_valid == (count_reg != '0));
      assert (!(wr_en && full));
      if (watching_reg) begin
        assert (ahead_reg < count_reg);
        if (ahead_reg == '0) begin
          assert (rd_valid && (rd_data == data_reg));
        end
      end

      // Where the watched beat sits, which makes the proof inductive
      assert (fifo_count == count_reg);
      assert (fifo_wr_ptr == fifo_rd_ptr + count_reg[PTR_W-1:0]);
      if (watching_reg) begin
        assert (fifo_words[watch_ptr*WIDTH+:WIDTH] == data_reg);
      end
    end
  end

endmodule
