// RAM with a free read word, so a proof covers every stored content
module adm_ram_1r1w #(
    parameter WIDTH = 56,
    parameter DEPTH = 96
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  (* anyseq *) reg [WIDTH-1:0] free_word;

  assign rd_data = free_word;

endmodule
