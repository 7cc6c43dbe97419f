// Transaction intake of the risk gate
//
// The intake takes at most one transaction per cycle: an order, an execution
// report or a software position adjustment. The two streams alternate when
// both can go, and each is admitted only while its output FIFOs hold a credit
// for it, so nothing behind the intake ever stalls. The chosen beat is decoded
// into legs and a format reason and registered as the read-stage bus.
`include "adm_defs.vh"
`include "adm_risk_defs.vh"

module adm_risk_intake #(
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

    // Orders
    input wire s_axis_order_tvalid,
    output wire s_axis_order_tready,
    input wire [`RISK_ORDER_DATA_W-1:0] s_axis_order_tdata,

    // Execution reports
    input wire s_axis_exec_tvalid,
    output wire s_axis_exec_tready,
    input wire [`RISK_EXEC_DATA_W-1:0] s_axis_exec_tdata,

    // Position adjustments
    input wire adj_valid,
    input wire [`RISK_GROUP_FIELD_W-1:0] adj_group,
    input wire [`RISK_EXP_W-1:0] adj_exp,
    input wire [`RISK_ADJ_W-1:0] adj_amount,
    output wire adj_accept,

    // Credit returns
    input wire dec_valid,
    input wire [1:0] dec_port,
    input wire order_pop,
    input wire reject_pop,
    input wire exec_pop,

    // Transaction bus
    output wire rd_valid,
    output wire [`RISK_KIND_W-1:0] rd_kind,
    output wire [`RISK_ORDER_DATA_W-1:0] rd_beat,
    output wire [`RISK_OP_W-1:0] rd_op,
    output wire [`RISK_EXEC_W-1:0] rd_exec_type,
    output wire rd_done,
    output wire [`RISK_REASON_W-1:0] rd_format,
    output wire rd_malformed,
    output wire [$clog2(SLOTS)-1:0] rd_slot,
    output wire [`RISK_GROUP_FIELD_W-1:0] rd_group,
    output wire [`RISK_INSTR_W-1:0] rd_instr,
    output wire rd_side,
    output wire [`RISK_QTY_W-1:0] rd_qty,
    output wire rd_two_legs,
    output wire [`RISK_EXP_W-1:0] rd_leg0_exp,
    output wire [`RISK_EXP_W-1:0] rd_leg1_exp,
    output wire rd_leg0_buy,
    output wire [`RISK_ADJ_W-1:0] rd_adjust
);

  `include "adm_entry_map.vh"

  localparam SLOT_W = $clog2(SLOTS);
  localparam CREDIT_W = $clog2(`RISK_FIFO_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_FULL = `RISK_FIFO_DEPTH;
  localparam [`RISK_GROUP_FIELD_W:0] GROUP_LIMIT = GROUPS[`RISK_GROUP_FIELD_W:0];
  localparam [`RISK_SLOT_FIELD_W:0] SLOT_LIMIT = SLOTS[`RISK_SLOT_FIELD_W:0];
  localparam [`RISK_INSTR_W-1:0] FIRST_SPREAD = 5'd6;

  function automatic [CREDIT_W-1:0] credit;
    input one;
    begin
      credit = {{(CREDIT_W - 1) {1'b0}}, one};
    end
  endfunction

  // Credits and round robin
  reg [CREDIT_W-1:0] order_credit_reg;
  reg [CREDIT_W-1:0] reject_credit_reg;
  reg [CREDIT_W-1:0] exec_credit_reg;
  reg order_first_reg;

  // Transaction register
  reg rd_valid_reg;
  reg [`RISK_KIND_W-1:0] rd_kind_reg;
  reg [`RISK_ORDER_DATA_W-1:0] rd_beat_reg;
  reg [`RISK_OP_W-1:0] rd_op_reg;
  reg [`RISK_EXEC_W-1:0] rd_exec_type_reg;
  reg rd_done_reg;
  reg [`RISK_REASON_W-1:0] rd_format_reg;
  reg rd_malformed_reg;
  reg [SLOT_W-1:0] rd_slot_reg;
  reg [`RISK_GROUP_FIELD_W-1:0] rd_group_reg;
  reg [`RISK_INSTR_W-1:0] rd_instr_reg;
  reg rd_side_reg;
  reg [`RISK_QTY_W-1:0] rd_qty_reg;
  reg rd_two_legs_reg;
  reg [`RISK_EXP_W-1:0] rd_leg0_exp_reg;
  reg [`RISK_EXP_W-1:0] rd_leg1_exp_reg;
  reg rd_leg0_buy_reg;
  reg [`RISK_ADJ_W-1:0] rd_adjust_reg;

  // Grant
  wire order_room = (order_credit_reg != {CREDIT_W{1'b0}}) &&
                    (reject_credit_reg != {CREDIT_W{1'b0}});
  wire exec_room = exec_credit_reg != {CREDIT_W{1'b0}};
  wire order_can = s_axis_order_tvalid && order_room;
  wire exec_can = s_axis_exec_tvalid && exec_room;
  wire stream_open = !rst && !adj_valid;

  wire order_ready = stream_open && order_room && (order_first_reg || !exec_can);
  wire exec_ready = stream_open && exec_room && (!order_first_reg || !order_can);

  wire take_order = s_axis_order_tvalid && order_ready;
  wire take_exec = s_axis_exec_tvalid && exec_ready;
  wire take_adjust = adj_valid && !rst;
  wire take_any = take_order || take_exec || take_adjust;

  // Credit returns
  wire decided_order = dec_valid && (dec_port == 2'd0);
  wire decided_reject = dec_valid && (dec_port == 2'd1);

  wire [CREDIT_W-1:0] order_freed = credit(decided_reject) + credit(order_pop);
  wire [CREDIT_W-1:0] reject_freed = credit(decided_order) + credit(reject_pop);
  wire [CREDIT_W-1:0] order_credit_next = order_credit_reg + order_freed - credit(take_order);
  wire [CREDIT_W-1:0] reject_credit_next = reject_credit_reg + reject_freed - credit(take_order);
  wire [CREDIT_W-1:0] exec_credit_next = exec_credit_reg + credit(exec_pop) - credit(take_exec);

  // Order fields
  wire [`RISK_OP_W-1:0] order_op = s_axis_order_tdata[`RISK_ORDER_OP];
  wire [`RISK_GROUP_FIELD_W-1:0] order_group = s_axis_order_tdata[`RISK_ORDER_GROUP];
  wire [`RISK_INSTR_W-1:0] order_instr = s_axis_order_tdata[`RISK_ORDER_INSTR];
  wire [`RISK_QTY_W-1:0] order_qty = s_axis_order_tdata[`RISK_ORDER_QTY];
  wire [`RISK_SLOT_FIELD_W-1:0] order_slot = s_axis_order_tdata[`RISK_ORDER_SLOT];

  wire order_op_known = (order_op == `RISK_OP_NEW) || (order_op == `RISK_OP_REPLACE);
  wire order_group_bad = {1'b0, order_group} >= GROUP_LIMIT;
  wire order_instr_bad = order_instr > `RISK_INSTR_MAX;
  wire order_slot_bad = {1'b0, order_slot} >= SLOT_LIMIT;

  reg [`RISK_REASON_W-1:0] order_format;

  always @(*) begin
    if (order_op == `RISK_OP_CANCEL) begin
      order_format = `RISK_REASON_NONE;
    end else if (!order_op_known) begin
      order_format = `RISK_REASON_OPCODE;
    end else if (order_group_bad) begin
      order_format = `RISK_REASON_GROUP;
    end else if (order_instr_bad) begin
      order_format = `RISK_REASON_INSTRUMENT;
    end else if (order_qty == {`RISK_QTY_W{1'b0}}) begin
      order_format = `RISK_REASON_ZERO_QTY;
    end else if (order_slot_bad) begin
      order_format = `RISK_REASON_SLOT_RANGE;
    end else begin
      order_format = `RISK_REASON_NONE;
    end
  end

  // Report fields
  wire [`RISK_GROUP_FIELD_W-1:0] exec_group = s_axis_exec_tdata[`RISK_EXEC_GROUP];
  wire [`RISK_INSTR_W-1:0] exec_instr = s_axis_exec_tdata[`RISK_EXEC_INSTR];
  wire [`RISK_SLOT_FIELD_W-1:0] exec_slot = s_axis_exec_tdata[`RISK_EXEC_SLOT];

  wire exec_malformed = ({1'b0, exec_group} >= GROUP_LIMIT) || (exec_instr > `RISK_INSTR_MAX) ||
      ({1'b0, exec_slot} >= SLOT_LIMIT);

  // Legs of the stream beat. Both beats hold instrument and side at the
  // same bits, so the legs are decoded once after the stream select.
  wire [`RISK_INSTR_W-1:0] beat_instr = take_order ? order_instr : exec_instr;
  wire beat_side = take_order ? s_axis_order_tdata[`RISK_ORDER_SIDE] :
      s_axis_exec_tdata[`RISK_EXEC_SIDE];
  wire beat_two_legs = (beat_instr >= FIRST_SPREAD) && (beat_instr <= `RISK_INSTR_MAX);

  // Next transaction
  reg [`RISK_KIND_W-1:0] rd_kind_next;
  reg [`RISK_ORDER_DATA_W-1:0] rd_beat_next;
  reg [`RISK_OP_W-1:0] rd_op_next;
  reg [`RISK_EXEC_W-1:0] rd_exec_type_next;
  reg rd_done_next;
  reg [`RISK_REASON_W-1:0] rd_format_next;
  reg rd_malformed_next;
  reg [SLOT_W-1:0] rd_slot_next;
  reg [`RISK_GROUP_FIELD_W-1:0] rd_group_next;
  reg [`RISK_INSTR_W-1:0] rd_instr_next;
  reg rd_side_next;
  reg [`RISK_QTY_W-1:0] rd_qty_next;
  reg rd_two_legs_next;
  reg [`RISK_EXP_W-1:0] rd_leg0_exp_next;
  reg [`RISK_EXP_W-1:0] rd_leg1_exp_next;
  reg rd_leg0_buy_next;
  reg [`RISK_ADJ_W-1:0] rd_adjust_next;

  always @(*) begin
    rd_kind_next = `RISK_KIND_EXEC;
    rd_beat_next = {{(`RISK_ORDER_DATA_W - `RISK_EXEC_DATA_W) {1'b0}}, s_axis_exec_tdata};
    rd_op_next = {`RISK_OP_W{1'b0}};
    rd_exec_type_next = s_axis_exec_tdata[`RISK_EXEC_TYPE];
    rd_done_next = s_axis_exec_tdata[`RISK_EXEC_DONE];
    rd_format_next = `RISK_REASON_NONE;
    rd_malformed_next = exec_malformed;
    rd_slot_next = exec_slot[SLOT_W-1:0];
    rd_group_next = exec_group;
    rd_instr_next = beat_instr;
    rd_side_next = beat_side;
    rd_qty_next = s_axis_exec_tdata[`RISK_EXEC_QTY];
    rd_two_legs_next = beat_two_legs;
    rd_leg0_exp_next = adm_instr_front(beat_instr);
    rd_leg1_exp_next = adm_instr_back(beat_instr);
    rd_leg0_buy_next = beat_side == `RISK_SIDE_BUY;
    rd_adjust_next = {`RISK_ADJ_W{1'b0}};

    if (adj_valid) begin
      rd_kind_next = `RISK_KIND_ADJUST;
      rd_beat_next = {`RISK_ORDER_DATA_W{1'b0}};
      rd_exec_type_next = {`RISK_EXEC_W{1'b0}};
      rd_done_next = 1'b0;
      rd_malformed_next = 1'b0;
      rd_slot_next = {SLOT_W{1'b0}};
      rd_group_next = adj_group;
      rd_instr_next = {`RISK_INSTR_W{1'b0}};
      rd_side_next = 1'b0;
      rd_qty_next = {`RISK_QTY_W{1'b0}};
      rd_two_legs_next = 1'b0;
      rd_leg0_exp_next = adj_exp;
      rd_leg1_exp_next = {`RISK_EXP_W{1'b0}};
      rd_leg0_buy_next = 1'b0;
      rd_adjust_next = adj_amount;
    end else if (take_order) begin
      rd_kind_next = `RISK_KIND_ORDER;
      rd_beat_next = s_axis_order_tdata;
      rd_op_next = order_op;
      rd_exec_type_next = {`RISK_EXEC_W{1'b0}};
      rd_done_next = 1'b0;
      rd_format_next = order_format;
      rd_malformed_next = 1'b0;
      rd_slot_next = order_slot[SLOT_W-1:0];
      rd_group_next = order_group;
      rd_qty_next = order_qty;
    end
  end

  // Credits and round robin
  always @(posedge clk) begin
    if (rst) begin
      order_credit_reg  <= CREDIT_FULL;
      reject_credit_reg <= CREDIT_FULL;
      exec_credit_reg   <= CREDIT_FULL;
      order_first_reg   <= 1'b1;
    end else begin
      order_credit_reg  <= order_credit_next;
      reject_credit_reg <= reject_credit_next;
      exec_credit_reg   <= exec_credit_next;
      if (take_order) begin
        order_first_reg <= 1'b0;
      end else if (take_exec) begin
        order_first_reg <= 1'b1;
      end
    end
  end

  // Transaction register
  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      rd_kind_reg <= `RISK_KIND_ORDER;
      rd_beat_reg <= {`RISK_ORDER_DATA_W{1'b0}};
      rd_op_reg <= {`RISK_OP_W{1'b0}};
      rd_exec_type_reg <= {`RISK_EXEC_W{1'b0}};
      rd_done_reg <= 1'b0;
      rd_format_reg <= `RISK_REASON_NONE;
      rd_malformed_reg <= 1'b0;
      rd_slot_reg <= {SLOT_W{1'b0}};
      rd_group_reg <= {`RISK_GROUP_FIELD_W{1'b0}};
      rd_instr_reg <= {`RISK_INSTR_W{1'b0}};
      rd_side_reg <= 1'b0;
      rd_qty_reg <= {`RISK_QTY_W{1'b0}};
      rd_two_legs_reg <= 1'b0;
      rd_leg0_exp_reg <= {`RISK_EXP_W{1'b0}};
      rd_leg1_exp_reg <= {`RISK_EXP_W{1'b0}};
      rd_leg0_buy_reg <= 1'b0;
      rd_adjust_reg <= {`RISK_ADJ_W{1'b0}};
    end else begin
      rd_valid_reg <= take_any;
      if (take_any) begin
        rd_kind_reg <= rd_kind_next;
        rd_beat_reg <= rd_beat_next;
        rd_op_reg <= rd_op_next;
        rd_exec_type_reg <= rd_exec_type_next;
        rd_done_reg <= rd_done_next;
        rd_format_reg <= rd_format_next;
        rd_malformed_reg <= rd_malformed_next;
        rd_slot_reg <= rd_slot_next;
        rd_group_reg <= rd_group_next;
        rd_instr_reg <= rd_instr_next;
        rd_side_reg <= rd_side_next;
        rd_qty_reg <= rd_qty_next;
        rd_two_legs_reg <= rd_two_legs_next;
        rd_leg0_exp_reg <= rd_leg0_exp_next;
        rd_leg1_exp_reg <= rd_leg1_exp_next;
        rd_leg0_buy_reg <= rd_leg0_buy_next;
        rd_adjust_reg <= rd_adjust_next;
      end
    end
  end

  // Outputs
  assign s_axis_order_tready = order_ready;
  assign s_axis_exec_tready = exec_ready;
  assign adj_accept = take_adjust;

  assign rd_valid = rd_valid_reg;
  assign rd_kind = rd_kind_reg;
  assign rd_beat = rd_beat_reg;
  assign rd_op = rd_op_reg;
  assign rd_exec_type = rd_exec_type_reg;
  assign rd_done = rd_done_reg;
  assign rd_format = rd_format_reg;
  assign rd_malformed = rd_malformed_reg;
  assign rd_slot = rd_slot_reg;
  assign rd_group = rd_group_reg;
  assign rd_instr = rd_instr_reg;
  assign rd_side = rd_side_reg;
  assign rd_qty = rd_qty_reg;
  assign rd_two_legs = rd_two_legs_reg;
  assign rd_leg0_exp = rd_leg0_exp_reg;
  assign rd_leg1_exp = rd_leg1_exp_reg;
  assign rd_leg0_buy = rd_leg0_buy_reg;
  assign rd_adjust = rd_adjust_reg;

endmodule
