// Bound assertions for adm_risk_intake
`include "adm_risk_defs.vh"

module adm_risk_intake_checker #(
    parameter CREDIT_W = 4
) (
    input logic clk,
    input logic rst,
    input logic s_axis_order_tvalid,
    input logic s_axis_order_tready,
    input logic s_axis_exec_tvalid,
    input logic s_axis_exec_tready,
    input logic adj_valid,
    input logic adj_accept,
    input logic rd_valid,
    input logic [`RISK_KIND_W-1:0] rd_kind,
    input logic dec_valid,
    input logic [1:0] dec_port,
    input logic order_pop,
    input logic reject_pop,
    input logic exec_pop,
    input logic [CREDIT_W-1:0] order_credit_reg,
    input logic [CREDIT_W-1:0] reject_credit_reg,
    input logic [CREDIT_W-1:0] exec_credit_reg
);

  localparam [CREDIT_W-1:0] CREDIT_FULL = `RISK_FIFO_DEPTH;
  localparam STAGES = 5;
  localparam COUNT_W = CREDIT_W + 2;
  localparam [COUNT_W-1:0] COUNT_FULL = `RISK_FIFO_DEPTH;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  wire  order_take = s_axis_order_tvalid && s_axis_order_tready;
  wire  exec_take = s_axis_exec_tvalid && s_axis_exec_tready;
  wire  any_take = order_take || exec_take || adj_accept;
  wire  order_room = (order_credit_reg != '0) && (reject_credit_reg != '0);
  wire  exec_room = exec_credit_reg != '0;
  wire  order_eligible = s_axis_order_tvalid && order_room && !adj_valid;
  wire  exec_eligible = s_axis_exec_tvalid && exec_room && !adj_valid;

  // Which stream goes first, kept apart from the design's own flag
  logic order_turn_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      order_turn_reg <= 1'b1;
    end else if (order_take) begin
      order_turn_reg <= 1'b0;
    end else if (exec_take) begin
      order_turn_reg <= 1'b1;
    end
  end

  // Kind of the transaction taken at the last edge
  logic [`RISK_KIND_W-1:0] taken_kind_reg;
  always_ff @(posedge clk) begin
    taken_kind_reg <= adj_accept ? `RISK_KIND_ADJUST :
        order_take ? `RISK_KIND_ORDER : `RISK_KIND_EXEC;
  end

  // Takes of the last five edges, which have not reached a FIFO yet, and
  // the beats in each FIFO
  logic [ STAGES-1:0] order_stage_reg;
  logic [ STAGES-1:0] exec_stage_reg;
  logic [COUNT_W-1:0] order_fifo_reg;
  logic [COUNT_W-1:0] reject_fifo_reg;
  logic [COUNT_W-1:0] exec_fifo_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_stage_reg <= '0;
      exec_stage_reg  <= '0;
      order_fifo_reg  <= '0;
      reject_fifo_reg <= '0;
      exec_fifo_reg   <= '0;
    end else begin
      order_stage_reg <= {order_stage_reg[STAGES-2:0], order_take};
      exec_stage_reg <= {exec_stage_reg[STAGES-2:0], exec_take};
      order_fifo_reg  <= order_fifo_reg + COUNT_W'(dec_valid && (dec_port == 2'd0)) -
          COUNT_W'(order_pop);
      reject_fifo_reg <= reject_fifo_reg + COUNT_W'(dec_valid && (dec_port == 2'd1)) -
          COUNT_W'(reject_pop);
      exec_fifo_reg   <= exec_fifo_reg + COUNT_W'(dec_valid && (dec_port == 2'd2)) -
          COUNT_W'(exec_pop);
    end
  end

  wire [COUNT_W-1:0] orders_in_flight = COUNT_W'($countones(order_stage_reg));
  wire [COUNT_W-1:0] reports_in_flight = COUNT_W'($countones(exec_stage_reg));

  // Reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0)
                   rst |-> !s_axis_order_tready && !s_axis_exec_tready && !adj_accept);
  a_idle_after_reset :
  assert property (disable iff (1'b0) rst |=> !rd_valid);
  a_credits_full_after_reset :
  assert property (disable iff (1'b0)
                   rst |=> (order_credit_reg == CREDIT_FULL) &&
                   (reject_credit_reg == CREDIT_FULL) && (exec_credit_reg == CREDIT_FULL));

  default disable iff (rst || rst_sampled);

  // One transaction per cycle
  a_one_take :
  assert property ($onehot0({order_take, exec_take, adj_accept}));
  a_adjust_taken :
  assert property (adj_valid |-> adj_accept);
  a_no_ready_with_adjust :
  assert property (adj_valid |-> !s_axis_order_tready && !s_axis_exec_tready);
  a_read_stage_valid :
  assert property (rd_valid == $past(any_take));
  a_read_stage_kind :
  assert property (rd_valid |-> rd_kind == taken_kind_reg);

  // Credits
  a_order_credit_range :
  assert property (order_credit_reg <= CREDIT_FULL);
  a_reject_credit_range :
  assert property (reject_credit_reg <= CREDIT_FULL);
  a_exec_credit_range :
  assert property (exec_credit_reg <= CREDIT_FULL);
  a_order_credit_exact :
  assert property (COUNT_W'(order_credit_reg) + orders_in_flight + order_fifo_reg == COUNT_FULL);
  a_reject_credit_exact :
  assert property (COUNT_W'(reject_credit_reg) + orders_in_flight + reject_fifo_reg == COUNT_FULL);
  a_exec_credit_exact :
  assert property (COUNT_W'(exec_credit_reg) + reports_in_flight + exec_fifo_reg == COUNT_FULL);
  a_order_had_room :
  assert property (order_take |-> order_room);
  a_exec_had_room :
  assert property (exec_take |-> exec_room);

  // Round robin, and no idle cycle while a stream can go
  a_work_conserving :
  assert property (order_eligible || exec_eligible |-> order_take || exec_take);
  a_order_turn :
  assert property (order_eligible && exec_eligible && order_turn_reg |-> order_take);
  a_exec_turn :
  assert property (order_eligible && exec_eligible && !order_turn_reg |-> exec_take);

endmodule

bind adm_risk_intake adm_risk_intake_checker #(
    .CREDIT_W(CREDIT_W)
) u_adm_risk_intake_checker (
    .clk(clk),
    .rst(rst),
    .s_axis_order_tvalid(s_axis_order_tvalid),
    .s_axis_order_tready(s_axis_order_tready),
    .s_axis_exec_tvalid(s_axis_exec_tvalid),
    .s_axis_exec_tready(s_axis_exec_tready),
    .adj_valid(adj_valid),
    .adj_accept(adj_accept),
    .rd_valid(rd_valid),
    .rd_kind(rd_kind),
    .dec_valid(dec_valid),
    .dec_port(dec_port),
    .order_pop(order_pop),
    .reject_pop(reject_pop),
    .exec_pop(exec_pop),
    .order_credit_reg(order_credit_reg),
    .reject_credit_reg(reject_credit_reg),
    .exec_credit_reg(exec_credit_reg)
);
