// One side of the outright network
//
// In network cycle c the lane prices outright c on its own side from the 25
// paths through the other expirations: five through one spread and twenty
// through two. The first add forms outright j plus its first spread leg for
// every path, the second adds the closing spread leg of the generation-2
// paths, and a five-level tree picks the winner. Spread legs enter with the
// sign of the conversion, so every add is an add or a subtract.
`include "adm_defs.vh"

module adm_net_outright_lane #(
    parameter [0:0] SIDE = `ADM_SIDE_BID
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
  localparam SUM_W = `ADM_SUM_W;
  localparam OTHERS = `ADM_EXPIRATIONS - 1;
  localparam HOPS = OTHERS * (OTHERS - 1);
  localparam PATHS = `ADM_OUTRIGHT_CANDS;
  localparam TREE_DEPTH = 5;
  localparam OPP_DELAY = TREE_DEPTH + 2;
  localparam ADD_W = SUM_W;
  localparam ADD_LOW_W = ADD_W / 2;

  // Expiration at position index among those other than target
  function automatic [`ADM_EXP_W-1:0] other_expiration;
    input [`ADM_EXP_W-1:0] target;
    input [`ADM_EXP_W-1:0] index;
    begin
      other_expiration = (index < target) ? index : index + 3'd1;
    end
  endfunction

  // Spread entry that converts expiration from into to on our side. The
  // conversion is subtracted when from is the front month.
  function automatic [`ADM_ENTRY_W-1:0] conv_entry;
    input [`ADM_EXP_W-1:0] from;
    input [`ADM_EXP_W-1:0] to;
    begin
      conv_entry = {adm_spread_instr(from, to), SIDE ^ (from < to)};
    end
  endfunction

  `include "adm_add_select.vh"

  // Operand select
  reg [OTHERS*PRICE_W-1:0] base_price_reg;
  reg [OTHERS*QTY_W-1:0] base_qty_reg;
  reg [OTHERS-1:0] base_valid_reg;
  reg [OTHERS*PRICE_W-1:0] link_term_reg;
  reg [OTHERS*QTY_W-1:0] link_qty_reg;
  reg [OTHERS-1:0] link_valid_reg;
  reg [OTHERS-1:0] link_neg_reg;
  reg [HOPS*PRICE_W-1:0] hop_term_reg;
  reg [HOPS*QTY_W-1:0] hop_qty_reg;
  reg [HOPS-1:0] hop_valid_reg;
  reg gen1_ok_reg;
  reg gen2_ok_reg;

  reg [OTHERS*PRICE_W-1:0] base_price_next;
  reg [OTHERS*QTY_W-1:0] base_qty_next;
  reg [OTHERS-1:0] base_valid_next;
  reg [OTHERS*PRICE_W-1:0] link_term_next;
  reg [OTHERS*QTY_W-1:0] link_qty_next;
  reg [OTHERS-1:0] link_valid_next;
  reg [OTHERS-1:0] link_neg_next;
  reg [HOPS*PRICE_W-1:0] hop_term_next;
  reg [HOPS*QTY_W-1:0] hop_qty_next;
  reg [HOPS-1:0] hop_valid_next;

  // First add
  reg [PATHS*PART_W-1:0] part_sum_reg;
  reg [PATHS*QTY_W-1:0] part_qty_reg;
  reg [PATHS-1:0] part_valid_reg;
  reg [OTHERS*PRICE_W-1:0] close_term_reg;
  reg [OTHERS*QTY_W-1:0] close_qty_reg;
  reg [OTHERS-1:0] close_valid_reg;
  reg [OTHERS-1:0] close_neg_reg;

  reg [PATHS*PART_W-1:0] part_sum_next;
  reg [PATHS*QTY_W-1:0] part_qty_next;
  reg [PATHS-1:0] part_valid_next;

  // Second add
  reg [PATHS*SUM_W-1:0] path_sum_reg;
  reg [PATHS*QTY_W-1:0] path_qty_reg;
  reg [PATHS-1:0] path_valid_reg;

  reg [PATHS*SUM_W-1:0] path_sum_next;
  reg [PATHS*QTY_W-1:0] path_qty_next;
  reg [PATHS-1:0] path_valid_next;

  // Opposite direct quote
  reg [OPP_DELAY:0] opp_valid_pipe_reg;
  reg [(OPP_DELAY+1)*PRICE_W-1:0] opp_price_pipe_reg;
  reg opp_valid_next;
  reg [PRICE_W-1:0] opp_price_next;

  integer row;
  integer first;
  integer second;
  integer hop;
  reg [`ADM_EXP_W-1:0] from;
  reg [`ADM_EXP_W-1:0] via;
  reg [`ADM_ENTRY_W-1:0] entry;
  integer add_first;
  integer add_second;
  integer add_via;
  integer add_path;
  reg [SUM_W-1:0] leg_a;
  reg [SUM_W-1:0] leg_b;
  // Only the low PART_W bits of the first add are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] part_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [QTY_W-1:0] qty_a;
  reg [QTY_W-1:0] qty_b;
  integer sum_first;
  integer sum_second;
  integer sum_via;
  integer sum_path;
  reg [SUM_W-1:0] leg_c;
  reg [QTY_W-1:0] sum_qty_a;
  reg [QTY_W-1:0] sum_qty_b;

  // Operand select from the row's target. A spread leg that is subtracted
  // is stored complemented, and its adder takes the missing 1 as carry, so
  // no inverter sits in front of an adder.
  always @* begin
    base_price_next = {OTHERS * PRICE_W{1'b0}};
    base_qty_next = {OTHERS * QTY_W{1'b0}};
    base_valid_next = {OTHERS{1'b0}};
    link_term_next = {OTHERS * PRICE_W{1'b0}};
    link_qty_next = {OTHERS * QTY_W{1'b0}};
    link_valid_next = {OTHERS{1'b0}};
    link_neg_next = {OTHERS{1'b0}};
    hop_term_next = {HOPS * PRICE_W{1'b0}};
    hop_qty_next = {HOPS * QTY_W{1'b0}};
    hop_valid_next = {HOPS{1'b0}};
    opp_valid_next = 1'b0;
    opp_price_next = {PRICE_W{1'b0}};
    from = {`ADM_EXP_W{1'b0}};
    via = {`ADM_EXP_W{1'b0}};
    entry = {`ADM_ENTRY_W{1'b0}};
    hop = 0;

    for (row = 0; row < `ADM_ROWS; row = row + 1) begin
      if (sel_row == row[`ADM_ROW_W-1:0]) begin
        for (first = 0; first < OTHERS; first = first + 1) begin
          from = other_expiration(row[`ADM_EXP_W-1:0], first[`ADM_EXP_W-1:0]);

          // Outright leg
          entry = {2'b00, from, SIDE};
          base_price_next[first*PRICE_W+:PRICE_W] = op_price[entry*PRICE_W+:PRICE_W];
          base_qty_next[first*QTY_W+:QTY_W] = op_qty[entry*QTY_W+:QTY_W];
          base_valid_next[first] = op_present[entry];

          // Spread into the target, last leg of every path
          entry = conv_entry(from, row[`ADM_EXP_W-1:0]);
          link_term_next[first*PRICE_W+:PRICE_W] = op_price[entry*PRICE_W+:PRICE_W] ^
              {PRICE_W{from < row[`ADM_EXP_W-1:0]}};
          link_qty_next[first*QTY_W+:QTY_W] = op_qty[entry*QTY_W+:QTY_W];
          link_valid_next[first] = op_present[entry];
          link_neg_next[first] = from < row[`ADM_EXP_W-1:0];

          // Middle spread of the generation-2 paths
          for (second = 0; second < OTHERS - 1; second = second + 1) begin
            via = other_expiration(
              row[`ADM_EXP_W-1:0],
              (second < first) ? second[`ADM_EXP_W-1:0] : second[`ADM_EXP_W-1:0] + 3'd1
            );
            entry = conv_entry(from, via);
            hop = first * (OTHERS - 1) + second;
            hop_term_next[hop*PRICE_W+:PRICE_W] = op_price[entry*PRICE_W+:PRICE_W] ^
                {PRICE_W{from < via}};
            hop_qty_next[hop*QTY_W+:QTY_W] = op_qty[entry*QTY_W+:QTY_W];
            hop_valid_next[hop] = op_present[entry];
          end
        end

        entry = {2'b00, row[`ADM_EXP_W-1:0], ~SIDE};
        opp_valid_next = op_present[entry];
        opp_price_next = op_price[entry*PRICE_W+:PRICE_W];
      end
    end
  end

  always @(posedge clk) begin
    base_price_reg <= base_price_next;
    base_qty_reg <= base_qty_next;
    base_valid_reg <= base_valid_next;
    link_term_reg <= link_term_next;
    link_qty_reg <= link_qty_next;
    link_valid_reg <= link_valid_next;
    link_neg_reg <= link_neg_next;
    hop_term_reg <= hop_term_next;
    hop_qty_reg <= hop_qty_next;
    hop_valid_reg <= hop_valid_next;
    gen1_ok_reg <= sel_genlim != 2'd0;
    gen2_ok_reg <= sel_genlim[1];
  end

  // First add: outright plus the first spread leg
  always @* begin
    for (add_first = 0; add_first < OTHERS; add_first = add_first + 1) begin
      leg_a = {
        {2{base_price_reg[add_first*PRICE_W+PRICE_W-1]}}, base_price_reg[add_first*PRICE_W+:PRICE_W]
      };
      qty_a = base_qty_reg[add_first*QTY_W+:QTY_W];

      // Generation 1
      leg_b = {
        {2{link_term_reg[add_first*PRICE_W+PRICE_W-1]}}, link_term_reg[add_first*PRICE_W+:PRICE_W]
      };
      qty_b = link_qty_reg[add_first*QTY_W+:QTY_W];
      part_full = add_select(leg_a, leg_b, link_neg_reg[add_first]);
      part_sum_next[add_first*PART_W+:PART_W] = part_full[PART_W-1:0];
      part_qty_next[add_first*QTY_W+:QTY_W] = (qty_b < qty_a) ? qty_b : qty_a;
      part_valid_next[add_first] = base_valid_reg[add_first] && link_valid_reg[add_first] && gen1_ok_reg;

      // Generation 2, first half
      for (add_second = 0; add_second < OTHERS - 1; add_second = add_second + 1) begin
        add_via = (add_second < add_first) ? add_second : add_second + 1;
        add_path = OTHERS + add_first * (OTHERS - 1) + add_second;
        leg_b = {
          {2{hop_term_reg[(add_path-OTHERS)*PRICE_W+PRICE_W-1]}},
          hop_term_reg[(add_path-OTHERS)*PRICE_W+:PRICE_W]
        };
        qty_b = hop_qty_reg[(add_path-OTHERS)*QTY_W+:QTY_W];
        part_full = add_select(leg_a, leg_b, add_first < add_via);
        part_sum_next[add_path*PART_W+:PART_W] = part_full[PART_W-1:0];
        part_qty_next[add_path*QTY_W+:QTY_W] = (qty_b < qty_a) ? qty_b : qty_a;
        part_valid_next[add_path] = base_valid_reg[add_first] && hop_valid_reg[add_path-OTHERS] && gen2_ok_reg;
      end
    end
  end

  always @(posedge clk) begin
    part_sum_reg <= part_sum_next;
    part_qty_reg <= part_qty_next;
    part_valid_reg <= part_valid_next;
    close_term_reg <= link_term_reg;
    close_qty_reg <= link_qty_reg;
    close_valid_reg <= link_valid_reg;
    close_neg_reg <= link_neg_reg;
  end

  // Second add: closing spread of the generation-2 paths
  always @* begin
    for (sum_first = 0; sum_first < OTHERS; sum_first = sum_first + 1) begin
      path_sum_next[sum_first*SUM_W+:SUM_W] = {
        part_sum_reg[sum_first*PART_W+PART_W-1], part_sum_reg[sum_first*PART_W+:PART_W]
      };
      path_qty_next[sum_first*QTY_W+:QTY_W] = part_qty_reg[sum_first*QTY_W+:QTY_W];
      path_valid_next[sum_first] = part_valid_reg[sum_first];

      for (sum_second = 0; sum_second < OTHERS - 1; sum_second = sum_second + 1) begin
        sum_via = (sum_second < sum_first) ? sum_second : sum_second + 1;
        sum_path = OTHERS + sum_first * (OTHERS - 1) + sum_second;
        leg_c = {
          {2{close_term_reg[sum_via*PRICE_W+PRICE_W-1]}}, close_term_reg[sum_via*PRICE_W+:PRICE_W]
        };
        sum_qty_a = part_qty_reg[sum_path*QTY_W+:QTY_W];
        sum_qty_b = close_qty_reg[sum_via*QTY_W+:QTY_W];
        path_sum_next[sum_path*SUM_W+:SUM_W] = add_select(
          {
            part_sum_reg[sum_path*PART_W+PART_W-1], part_sum_reg[sum_path*PART_W+:PART_W]
          },
          leg_c,
          close_neg_reg[sum_via]
        );
        path_qty_next[sum_path*QTY_W+:QTY_W] = (sum_qty_b < sum_qty_a) ? sum_qty_b : sum_qty_a;
        path_valid_next[sum_path] = part_valid_reg[sum_path] && close_valid_reg[sum_via];
      end
    end
  end

  always @(posedge clk) begin
    path_sum_reg   <= path_sum_next;
    path_qty_reg   <= path_qty_next;
    path_valid_reg <= path_valid_next;
  end

  // Best path
  adm_net_tree #(
      .LEAVES(PATHS),
      .DEPTH(TREE_DEPTH),
      .GEN1_PATHS(5'd5),
      .GEN2_LEGS(2'd3)
  ) u_tree (
      .clk(clk),
      .ask_side(SIDE),
      .leaf_valid(path_valid_reg),
      .leaf_sum(path_sum_reg),
      .leaf_qty(path_qty_reg),
      .best_valid(out_present),
      .best_price(out_price),
      .best_qty(out_qty),
      .best_gen(out_gen),
      .best_legs(out_legs)
  );

  // Opposite quote rides along for qual
  always @(posedge clk) begin
    opp_valid_pipe_reg <= {opp_valid_pipe_reg[OPP_DELAY-1:0], opp_valid_next};
    opp_price_pipe_reg <= {opp_price_pipe_reg[OPP_DELAY*PRICE_W-1:0], opp_price_next};
  end

  assign out_opp_valid = opp_valid_pipe_reg[OPP_DELAY];
  assign out_opp_price = opp_price_pipe_reg[(OPP_DELAY+1)*PRICE_W-1-:PRICE_W];

endmodule
