// Bound assertions for adm_risk_exposure
`include "adm_risk_defs.vh"

module adm_risk_exposure_checker #(
    parameter POS_W = `RISK_POS_W,
    parameter OPEN_W = `RISK_OPEN_W,
    parameter DELTA_W = `RISK_ADJ_W + 1,
    parameter OPEN_DELTA_W = `RISK_QTY_W + 1,
    parameter LEG_W = `RISK_POS_W + 2 * `RISK_OPEN_W,
    parameter INDEX_W = 7,
    parameter INDEXES = 128
) (
    input logic clk,
    input logic rst,
    input logic [`RISK_CFG_W-1:0] cfg_data,
    input logic decide_legs_reg,
    input logic decide_two_reg,
    input logic decide_order_reg,
    input logic decide_report_reg,
    input logic decide_adjust_reg,
    input logic decide_leg0_buy_reg,
    input logic decide_pass,
    input logic [OPEN_DELTA_W-1:0] decide_open,
    input logic [OPEN_DELTA_W-1:0] decide_open0_reg,
    input logic [OPEN_DELTA_W-1:0] decide_open1_reg,
    input logic [DELTA_W-1:0] decide_raise0_reg,
    input logic [DELTA_W-1:0] decide_raise1_reg,
    input logic [LEG_W-1:0] current0,
    input logic [LEG_W-1:0] current1,
    input logic [LEG_W-1:0] write_leg0,
    input logic [LEG_W-1:0] write_leg1,
    input logic position_ok,
    input logic saturated,
    input logic [INDEX_W-1:0] decide_index0_reg,
    input logic [INDEX_W-1:0] decide_index1_reg,
    input logic [POS_W-1:0] entry_position[INDEXES],
    input logic [OPEN_W-1:0] entry_buy[INDEXES],
    input logic [OPEN_W-1:0] entry_sell[INDEXES]
);

  default clocking cb @(posedge clk);
  endclocking

  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Limits of the transaction in decide, three cycles after its read stage
  logic [`RISK_LIMIT_W-1:0] long_limit;
  logic [`RISK_LIMIT_W-1:0] short_limit;
  assign long_limit  = $past(cfg_data[`RISK_CFG_LONG], 3);
  assign short_limit = $past(cfg_data[`RISK_CFG_SHORT], 3);

  // Leg fields, bought leg first
  logic signed [POS_W-1:0] position0;
  logic signed [POS_W-1:0] position1;
  logic signed [POS_W-1:0] next_position0;
  logic signed [POS_W-1:0] next_position1;
  logic [OPEN_W-1:0] buy0;
  logic [OPEN_W-1:0] buy1;
  logic [OPEN_W-1:0] sell0;
  logic [OPEN_W-1:0] sell1;
  logic [OPEN_W-1:0] next_buy0;
  logic [OPEN_W-1:0] next_buy1;
  logic [OPEN_W-1:0] next_sell0;
  logic [OPEN_W-1:0] next_sell1;
  assign {position0, buy0, sell0} = current0;
  assign {position1, buy1, sell1} = current1;
  assign {next_position0, next_buy0, next_sell0} = write_leg0;
  assign {next_position1, next_buy1, next_sell1} = write_leg1;

  // Worst cases after the update, exact
  function automatic logic signed [`RISK_CMP_W-1:0] worst_case(
      input logic bought, input logic signed [POS_W-1:0] p, input logic [OPEN_W-1:0] buy,
      input logic [OPEN_W-1:0] sell);
    worst_case = bought ? `RISK_CMP_W'(p) + `RISK_CMP_W'(signed'({1'b0, buy})) :
        `RISK_CMP_W'(signed'({1'b0, sell})) - `RISK_CMP_W'(p);
  endfunction

  function automatic logic signed [`RISK_CMP_W-1:0] leg_limit(
      input logic bought, input logic [`RISK_LIMIT_W-1:0] long,
      input logic [`RISK_LIMIT_W-1:0] short);
    leg_limit = `RISK_CMP_W'(signed'({1'b0, bought ? long : short}));
  endfunction

  // Open quantity plus the delta, one bit wider, so a wrap shows
  function automatic logic signed [OPEN_W+1:0] open_sum(
      input logic [OPEN_W-1:0] open, input logic signed [OPEN_DELTA_W-1:0] delta);
    open_sum = (OPEN_W + 2)'(signed'({1'b0, open})) + (OPEN_W + 2)'(delta);
  endfunction

  function automatic logic signed [POS_W:0] position_sum(input logic signed [POS_W-1:0] p,
                                                         input logic signed [DELTA_W-1:0] delta);
    position_sum = (POS_W + 1)'(p) + (POS_W + 1)'(delta);
  endfunction

  logic decide_leg1_buy;
  logic effect;
  logic rise;
  assign decide_leg1_buy = !decide_leg0_buy_reg;
  assign effect = decide_legs_reg && (!decide_order_reg || decide_pass);
  assign rise = decide_order_reg && ($signed(decide_open) > 0);

  logic signed [OPEN_W+1:0] open_sum0;
  logic signed [OPEN_W+1:0] open_sum1;
  logic signed [POS_W:0] position_sum0;
  logic signed [POS_W:0] position_sum1;
  assign open_sum0 = open_sum(decide_leg0_buy_reg ? buy0 : sell0, decide_open);
  assign open_sum1 = open_sum(decide_leg1_buy ? buy1 : sell1, decide_open);
  assign position_sum0 = position_sum(position0, decide_raise0_reg);
  assign position_sum1 = position_sum(position1, decide_raise1_reg);

  default disable iff (rst || rst_sampled);

  // Limits hold for every order that raises a leg and is allowed to pass
  a_leg0_within_limit :
  assert property (decide_legs_reg && rise && position_ok |-> worst_case(
      decide_leg0_buy_reg, next_position0, next_buy0, next_sell0
  ) <= leg_limit(
      decide_leg0_buy_reg, long_limit, short_limit
  ));
  a_leg1_within_limit :
  assert property (decide_two_reg && rise && position_ok |-> worst_case(
      decide_leg1_buy, next_position1, next_buy1, next_sell1
  ) <= leg_limit(
      decide_leg1_buy, long_limit, short_limit
  ));
  a_pass_needs_position :
  assert property (decide_order_reg && decide_pass |-> position_ok);
  a_position_ok_other :
  assert property (!decide_order_reg |-> position_ok);

  // Open quantities never wrap
  a_open_leg0_in_range :
  assert property (decide_legs_reg && effect |->
                   (open_sum0 >= 0) && (open_sum0 < (OPEN_W + 2)'(1) <<< OPEN_W));
  a_open_leg1_in_range :
  assert property (decide_two_reg && effect |->
                   (open_sum1 >= 0) && (open_sum1 < (OPEN_W + 2)'(1) <<< OPEN_W));
  a_open_delta_sign :
  assert property (decide_legs_reg |->
                   (decide_order_reg ? !decide_open0_reg[OPEN_DELTA_W-1] &&
                    !decide_open1_reg[OPEN_DELTA_W-1] :
                    ($signed(
      decide_open0_reg
  ) <= 0) && ($signed(
      decide_open1_reg
  ) <= 0)));

  // Positions move exactly or hold at the end of the range
  a_position0_update :
  assert property (decide_legs_reg && effect |->
                   ((position_sum0 > (POS_W + 1)'(`RISK_POS_MAX)) ?
                    next_position0 == `RISK_POS_MAX :
                    (position_sum0 < (POS_W + 1)'(`RISK_POS_MIN)) ?
                    next_position0 == `RISK_POS_MIN :
                    (POS_W + 1)'(next_position0) == position_sum0));
  a_position1_update :
  assert property (decide_two_reg && effect |->
                   ((position_sum1 > (POS_W + 1)'(`RISK_POS_MAX)) ?
                    next_position1 == `RISK_POS_MAX :
                    (position_sum1 < (POS_W + 1)'(`RISK_POS_MIN)) ?
                    next_position1 == `RISK_POS_MIN :
                    (POS_W + 1)'(next_position1) == position_sum1));
  a_saturated_flag :
  assert property ((decide_report_reg || decide_adjust_reg) |->
                   saturated == ((position_sum0 != (POS_W + 1)'(next_position0)) ||
                   (decide_two_reg && (position_sum1 != (POS_W + 1)'(next_position1)))));
  a_saturated_kinds :
  assert property (saturated |-> decide_report_reg || decide_adjust_reg);
  a_orders_move_no_position :
  assert property (decide_order_reg |-> (decide_raise0_reg == '0) && (decide_raise1_reg == '0));
  // Decide starts from the flops, which the transaction ahead wrote at the
  // last edge
  a_leg0_forwarded :
  assert property (decide_legs_reg |-> current0 == {
    entry_position[decide_index0_reg], entry_buy[decide_index0_reg], entry_sell[decide_index0_reg]
  });
  a_leg1_forwarded :
  assert property (decide_two_reg |-> current1 == {
    entry_position[decide_index1_reg], entry_buy[decide_index1_reg], entry_sell[decide_index1_reg]
  });
  a_failed_order_unchanged :
  assert property (decide_order_reg && !decide_pass |->
                   (write_leg0 == current0) && (write_leg1 == current1));

endmodule

bind adm_risk_exposure adm_risk_exposure_checker #(
    .INDEX_W(INDEX_W),
    .INDEXES(INDEXES)
) u_adm_risk_exposure_checker (
    .clk(clk),
    .rst(rst),
    .cfg_data(cfg_data),
    .decide_legs_reg(decide_legs_reg),
    .decide_two_reg(decide_two_reg),
    .decide_order_reg(decide_order_reg),
    .decide_report_reg(decide_report_reg),
    .decide_adjust_reg(decide_adjust_reg),
    .decide_leg0_buy_reg(decide_leg0_buy_reg),
    .decide_pass(decide_pass),
    .decide_open(decide_open),
    .decide_open0_reg(decide_open0_reg),
    .decide_open1_reg(decide_open1_reg),
    .decide_raise0_reg(decide_raise0_reg),
    .decide_raise1_reg(decide_raise1_reg),
    .current0(current0),
    .current1(current1),
    .write_leg0(write_leg0),
    .write_leg1(write_leg1),
    .position_ok(position_ok),
    .saturated(saturated),
    .decide_index0_reg(decide_index0_reg),
    .decide_index1_reg(decide_index1_reg),
    .entry_position(entry_position),
    .entry_buy(entry_buy),
    .entry_sell(entry_sell)
);
