// One lane of the spread network
//
// Lane l prices entry 12 + 5c + l in network cycle c, so its spread and its
// side change from row to row. The five paths are the two outrights and the
// four pairs of spreads through a third expiration. Every path is one add,
// the second add stage only delays, and after the three-level tree two more
// stages bring the lane to the outright network's latency.
`include "adm_defs.vh"

module adm_net_spread_lane #(
    parameter LANE = 0
) (
    input wire clk,

    // Operands of the current network cycle
    input wire [`ADM_ROW_W-1:0] sel_row,
    input wire [`ADM_GENLIM_W-1:0] sel_genlim,
    input wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] op_price,
    input wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] op_qty,
    input wire [`ADM_ENTRIES-1:0] op_present,

    // Result, eight cycles later
    output wire out_present,
    output wire [`ADM_PRICE_W-1:0] out_price,
    output wire [`ADM_QTY_W-1:0] out_qty,
    output wire [`ADM_GEN_W-1:0] out_gen,
    output wire [`ADM_LEGS_W-1:0] out_legs,
    output wire out_opp_valid,
    output wire [`ADM_PRICE_W-1:0] out_opp_price
);

  `include "adm_entry_map.vh"

  localparam PRICE_W = `ADM_PRICE_W;
  localparam QTY_W = `ADM_QTY_W;
  localparam PART_W = `ADM_PRICE_W + 1;
  localparam ADD_W = PART_W;
  localparam ADD_LOW_W = ADD_W / 2;
  localparam SUM_W = `ADM_SUM_W;
  localparam PATHS = `ADM_SPREAD_CANDS;
  localparam TREE_DEPTH = 3;
  localparam PAD = 2;
  localparam OPP_DELAY = TREE_DEPTH + PAD + 2;
  localparam RESULT_W = 1 + `ADM_PRICE_W + `ADM_QTY_W + `ADM_GEN_W + `ADM_LEGS_W;

  // Operand select
  reg [PATHS*PRICE_W-1:0] first_price_reg;
  reg [PATHS*QTY_W-1:0] first_qty_reg;
  reg [PATHS-1:0] first_valid_reg;
  reg [PATHS*PRICE_W-1:0] second_term_reg;
  reg [PATHS*QTY_W-1:0] second_qty_reg;
  reg [PATHS-1:0] second_valid_reg;
  reg [PATHS-1:0] second_neg_reg;
  reg gen1_ok_reg;
  reg gen2_ok_reg;

  reg [PATHS*PRICE_W-1:0] first_price_next;
  reg [PATHS*QTY_W-1:0] first_qty_next;
  reg [PATHS-1:0] first_valid_next;
  reg [PATHS*PRICE_W-1:0] second_term_next;
  reg [PATHS*QTY_W-1:0] second_qty_next;
  reg [PATHS-1:0] second_valid_next;
  reg [PATHS-1:0] second_neg_next;

  // Add, then a delay in place of the second add
  reg [PATHS*PART_W-1:0] part_sum_reg;
  reg [PATHS*QTY_W-1:0] part_qty_reg;
  reg [PATHS-1:0] part_valid_reg;
  reg [PATHS*SUM_W-1:0] path_sum_reg;
  reg [PATHS*QTY_W-1:0] path_qty_reg;
  reg [PATHS-1:0] path_valid_reg;

  reg [PATHS*PART_W-1:0] part_sum_next;
  reg [PATHS*QTY_W-1:0] part_qty_next;
  reg [PATHS-1:0] part_valid_next;

  // Side of the row, which sets the compare direction
  reg side_next;
  reg [2:0] side_pipe_reg;

  // Tree result and padding
  wire best_valid;
  wire [`ADM_PRICE_W-1:0] best_price;
  wire [`ADM_QTY_W-1:0] best_qty;
  wire [`ADM_GEN_W-1:0] best_gen;
  wire [`ADM_LEGS_W-1:0] best_legs;
  reg [PAD*RESULT_W-1:0] pad_pipe_reg;

  // Opposite direct quote
  reg [OPP_DELAY:0] opp_valid_pipe_reg;
  reg [(OPP_DELAY+1)*PRICE_W-1:0] opp_price_pipe_reg;
  reg opp_valid_next;
  reg [PRICE_W-1:0] opp_price_next;

  localparam [`ADM_BANK_W-1:0] BANK = LANE + 2;

  integer row;
  integer path;
  integer pad_path;
  reg [`ADM_ENTRY_W-1:0] target;
  reg [`ADM_INSTR_W-1:0] instr;
  reg side;
  reg [`ADM_EXP_W-1:0] front;
  reg [`ADM_EXP_W-1:0] back;
  reg [`ADM_EXP_W-1:0] via;
  reg [`ADM_ENTRY_W-1:0] first_entry;
  reg [`ADM_ENTRY_W-1:0] second_entry;
  reg second_neg;

  `include "adm_add_select.vh"

  integer add_path;
  reg [PART_W-1:0] leg_a;
  reg [PART_W-1:0] leg_b;
  reg [QTY_W-1:0] qty_a;
  reg [QTY_W-1:0] qty_b;

  // Operand select from the row's target. A subtracted leg is stored
  // complemented and its adder takes the missing 1 as carry.
  always @* begin
    first_price_next = {PATHS * PRICE_W{1'b0}};
    first_qty_next = {PATHS * QTY_W{1'b0}};
    first_valid_next = {PATHS{1'b0}};
    second_term_next = {PATHS * PRICE_W{1'b0}};
    second_qty_next = {PATHS * QTY_W{1'b0}};
    second_valid_next = {PATHS{1'b0}};
    second_neg_next = {PATHS{1'b0}};
    side_next = 1'b0;
    opp_valid_next = 1'b0;
    opp_price_next = {PRICE_W{1'b0}};
    target = {`ADM_ENTRY_W{1'b0}};
    instr = {`ADM_INSTR_W{1'b0}};
    side = 1'b0;
    front = {`ADM_EXP_W{1'b0}};
    back = {`ADM_EXP_W{1'b0}};
    via = {`ADM_EXP_W{1'b0}};
    first_entry = {`ADM_ENTRY_W{1'b0}};
    second_entry = {`ADM_ENTRY_W{1'b0}};
    second_neg = 1'b0;

    for (row = 0; row < `ADM_ROWS; row = row + 1) begin
      if (sel_row == row[`ADM_ROW_W-1:0]) begin
        target = adm_place_entry(row[`ADM_ROW_W-1:0], BANK);
        instr = target[`ADM_ENTRY_W-1:1];
        side = target[0];
        front = adm_instr_front(instr);
        back = adm_instr_back(instr);
        side_next = side;

        for (path = 0; path < PATHS; path = path + 1) begin
          if (path == 0) begin
            // The two outrights
            first_entry  = {2'b00, front, side};
            second_entry = {2'b00, back, ~side};
            second_neg   = 1'b1;
          end else begin
            // Third expiration, in ascending order over the paths
            via = path[`ADM_EXP_W-1:0] - 3'd1;
            if (via >= front) begin
              via = via + 3'd1;
            end
            if (via >= back) begin
              via = via + 3'd1;
            end

            if (via < front) begin
              first_entry  = {adm_spread_instr(via, back), side};
              second_entry = {adm_spread_instr(via, front), ~side};
              second_neg   = 1'b1;
            end else if (via < back) begin
              first_entry  = {adm_spread_instr(front, via), side};
              second_entry = {adm_spread_instr(via, back), side};
              second_neg   = 1'b0;
            end else begin
              first_entry  = {adm_spread_instr(front, via), side};
              second_entry = {adm_spread_instr(back, via), ~side};
              second_neg   = 1'b1;
            end
          end

          first_price_next[path*PRICE_W+:PRICE_W] = op_price[first_entry*PRICE_W+:PRICE_W];
          first_qty_next[path*QTY_W+:QTY_W] = op_qty[first_entry*QTY_W+:QTY_W];
          first_valid_next[path] = op_present[first_entry];
          second_term_next[path*PRICE_W+:PRICE_W] = op_price[second_entry*PRICE_W+:PRICE_W] ^
              {PRICE_W{second_neg}};
          second_qty_next[path*QTY_W+:QTY_W] = op_qty[second_entry*QTY_W+:QTY_W];
          second_valid_next[path] = op_present[second_entry];
          second_neg_next[path] = second_neg;
        end

        opp_valid_next = op_present[{instr, ~side}];
        opp_price_next = op_price[{instr, ~side}*PRICE_W+:PRICE_W];
      end
    end
  end

  always @(posedge clk) begin
    first_price_reg <= first_price_next;
    first_qty_reg <= first_qty_next;
    first_valid_reg <= first_valid_next;
    second_term_reg <= second_term_next;
    second_qty_reg <= second_qty_next;
    second_valid_reg <= second_valid_next;
    second_neg_reg <= second_neg_next;
    gen1_ok_reg <= sel_genlim != 2'd0;
    gen2_ok_reg <= sel_genlim[1];
  end

  // Add
  always @* begin
    for (add_path = 0; add_path < PATHS; add_path = add_path + 1) begin
      leg_a = {
        first_price_reg[add_path*PRICE_W+PRICE_W-1], first_price_reg[add_path*PRICE_W+:PRICE_W]
      };
      leg_b = {
        second_term_reg[add_path*PRICE_W+PRICE_W-1], second_term_reg[add_path*PRICE_W+:PRICE_W]
      };
      qty_a = first_qty_reg[add_path*QTY_W+:QTY_W];
      qty_b = second_qty_reg[add_path*QTY_W+:QTY_W];
      part_sum_next[add_path*PART_W+:PART_W] = add_select(leg_a, leg_b, second_neg_reg[add_path]);
      part_qty_next[add_path*QTY_W+:QTY_W] = (qty_b < qty_a) ? qty_b : qty_a;
      part_valid_next[add_path] = first_valid_reg[add_path] && second_valid_reg[add_path] &&
          ((add_path == 0) ? gen1_ok_reg : gen2_ok_reg);
    end
  end

  always @(posedge clk) begin
    part_sum_reg   <= part_sum_next;
    part_qty_reg   <= part_qty_next;
    part_valid_reg <= part_valid_next;
  end

  // Delay stage in place of the second add
  always @(posedge clk) begin
    for (pad_path = 0; pad_path < PATHS; pad_path = pad_path + 1) begin
      path_sum_reg[pad_path*SUM_W+:SUM_W] <= {
        part_sum_reg[pad_path*PART_W+PART_W-1], part_sum_reg[pad_path*PART_W+:PART_W]
      };
    end
    path_qty_reg   <= part_qty_reg;
    path_valid_reg <= part_valid_reg;
  end

  always @(posedge clk) begin
    side_pipe_reg <= {side_pipe_reg[1:0], side_next};
  end

  // Best path
  adm_net_tree #(
      .LEAVES(PATHS),
      .DEPTH(TREE_DEPTH),
      .GEN1_PATHS(5'd1),
      .GEN2_LEGS(2'd2)
  ) u_tree (
      .clk(clk),
      .ask_side(side_pipe_reg[2]),
      .leaf_valid(path_valid_reg),
      .leaf_sum(path_sum_reg),
      .leaf_qty(path_qty_reg),
      .best_valid(best_valid),
      .best_price(best_price),
      .best_qty(best_qty),
      .best_gen(best_gen),
      .best_legs(best_legs)
  );

  // Padding to the outright latency
  always @(posedge clk) begin
    pad_pipe_reg <= {
      pad_pipe_reg[(PAD-1)*RESULT_W-1:0], best_valid, best_price, best_qty, best_gen, best_legs
    };
  end

  assign {out_present, out_price, out_qty, out_gen, out_legs} =
      pad_pipe_reg[PAD*RESULT_W-1-:RESULT_W];

  // Opposite quote rides along for qual
  always @(posedge clk) begin
    opp_valid_pipe_reg <= {opp_valid_pipe_reg[OPP_DELAY-1:0], opp_valid_next};
    opp_price_pipe_reg <= {opp_price_pipe_reg[OPP_DELAY*PRICE_W-1:0], opp_price_next};
  end

  assign out_opp_valid = opp_valid_pipe_reg[OPP_DELAY];
  assign out_opp_price = opp_price_pipe_reg[(OPP_DELAY+1)*PRICE_W-1-:PRICE_W];

endmodule
