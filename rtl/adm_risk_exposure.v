// Positions and open quantities with the position check
//
// Every group and expiration keeps its position p and its open buy and sell
// quantities B and S in flops, which prepare reads for the legs of its
// transaction and decide writes at the end of the cycle. Prepare computes
// the position check and the leg state twice, without and with the effect of
// the transaction in decide, whose deltas are registers by then, and decide
// picks one by that transaction's registered pass. A replace folds its rise
// into one multi-operand sum per leg, so no stage holds more than about one
// carry chain.
`include "adm_risk_defs.vh"

module adm_risk_exposure #(
    parameter GROUPS = 16,
    // The slot index is resolved by the slot unit
    /* verilator lint_off UNUSEDPARAM */
    parameter SLOTS  = 1024
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    // Transaction in the read stage
    input wire rd_valid,
    input wire [`RISK_KIND_W-1:0] rd_kind,
    input wire [`RISK_OP_W-1:0] rd_op,
    input wire [`RISK_EXEC_W-1:0] rd_exec_type,
    input wire rd_done,
    input wire [`RISK_REASON_W-1:0] rd_format,
    input wire rd_malformed,
    // Slot effects reach this unit through the pre0 and pre1 records
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [$clog2(SLOTS)-1:0] rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`RISK_GROUP_FIELD_W-1:0] rd_group,
    input wire [`RISK_QTY_W-1:0] rd_qty,
    input wire rd_two_legs,
    input wire [`RISK_EXP_W-1:0] rd_leg0_exp,
    input wire [`RISK_EXP_W-1:0] rd_leg1_exp,
    input wire rd_leg0_buy,
    input wire [`RISK_ADJ_W-1:0] rd_adjust,

    // Group configuration in the read stage, of which only the limits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RISK_CFG_W-1:0] cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot record of the transaction in prepare
    input wire [`RISK_SLOT_W-1:0] pre0_state,
    input wire pre0_pend,
    input wire [`RISK_QTY_W-1:0] pre0_leaves,
    input wire [`RISK_QTY_W-1:0] pre0_pending_qty,
    input wire pre0_fits,
    input wire [`RISK_SLOT_W-1:0] pre1_state,
    input wire pre1_pend,
    input wire [`RISK_QTY_W-1:0] pre1_leaves,
    input wire [`RISK_QTY_W-1:0] pre1_pending_qty,
    input wire pre1_fits,

    // Decision of the transaction in decide
    input wire decide_pass,

    // Software read port
    input wire [`RISK_GROUP_FIELD_W-1:0] pos_rd_group,
    input wire [`RISK_EXP_W-1:0] pos_rd_exp,

    // Results of the transaction in decide
    output wire position_ok,
    output wire saturated,

    // Selected leg for software
    output wire [ `RISK_POS_W-1:0] pos_rd_position,
    output wire [`RISK_OPEN_W-1:0] pos_rd_buy,
    output wire [`RISK_OPEN_W-1:0] pos_rd_sell
);

  localparam ENTRIES = GROUPS * `RISK_EXPIRATIONS;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam INDEXES = 1 << INDEX_W;
  localparam POS_W = `RISK_POS_W;
  localparam OPEN_W = `RISK_OPEN_W;
  localparam CMP_W = `RISK_CMP_W;
  localparam QTY_W = `RISK_QTY_W;
  localparam LIMIT_W = `RISK_LIMIT_W;
  localparam DELTA_W = `RISK_ADJ_W + 1;
  localparam OPEN_DELTA_W = `RISK_QTY_W + 1;
  localparam LEG_W = POS_W + 2 * OPEN_W;

  localparam [QTY_W-1:0] QTY_ZERO = {QTY_W{1'b0}};
  localparam [DELTA_W-1:0] DELTA_ZERO = {DELTA_W{1'b0}};
  localparam [OPEN_DELTA_W-1:0] OPEN_DELTA_ZERO = {OPEN_DELTA_W{1'b0}};

  // Flop index of a group and expiration, 0 for one outside the table
  function automatic [INDEX_W-1:0] leg_index;
    input [`RISK_GROUP_FIELD_W-1:0] group;
    input [`RISK_EXP_W-1:0] expiration;
    reg [`RISK_GROUP_FIELD_W+`RISK_EXP_W-1:0] index;
    begin
      index = {group, 3'b000} - {2'b00, group, 1'b0} + {{`RISK_GROUP_FIELD_W{1'b0}}, expiration};
      if (({1'b0, group} < GROUPS[`RISK_GROUP_FIELD_W:0]) && (expiration < `RISK_EXPIRATIONS)) begin
        leg_index = index[INDEX_W-1:0];
      end else begin
        leg_index = {INDEX_W{1'b0}};
      end
    end
  endfunction

  // Change of a slot's reservation by one transaction: the rise of a NEW or
  // REPLACE, or the negated fall of R for a report on a fitting open slot
  function automatic [OPEN_DELTA_W-1:0] open_delta;
    input order;
    input replace;
    input report;
    input [`RISK_EXEC_W-1:0] exec_type;
    input done;
    input [QTY_W-1:0] qty;
    input [`RISK_SLOT_W-1:0] state;
    input pend;
    input [QTY_W-1:0] leaves;
    input [QTY_W-1:0] pending_qty;
    input fits;
    reg is_open;
    reg over_leaves;
    reg over_pending;
    reg pending_above;
    reg [QTY_W-1:0] reserve;
    reg [QTY_W-1:0] rise;
    reg [QTY_W-1:0] fall;
    begin
      is_open = fits && (state == `RISK_SLOT_OPEN);
      over_leaves = qty > leaves;
      over_pending = qty > pending_qty;
      pending_above = pending_qty > leaves;
      reserve = (pend && pending_above) ? pending_qty : leaves;

      if (!replace) begin
        rise = qty;
      end else if (over_leaves) begin
        rise = qty - leaves;
      end else begin
        rise = QTY_ZERO;
      end

      fall = QTY_ZERO;
      if (is_open) begin
        case (exec_type)
          `RISK_EXEC_FILL: begin
            fall = (done || (over_leaves && (!pend || over_pending))) ? reserve : qty;
          end
          `RISK_EXEC_OUT: begin
            fall = reserve;
          end
          `RISK_EXEC_REPLACED: begin
            fall = (pend && !pending_above) ? leaves - pending_qty : QTY_ZERO;
          end
          default: begin
            fall = (pend && pending_above) ? pending_qty - leaves : QTY_ZERO;
          end
        endcase
      end

      if (order) begin
        open_delta = {1'b0, rise};
      end else if (report) begin
        open_delta = -{1'b0, fall};
      end else begin
        open_delta = OPEN_DELTA_ZERO;
      end
    end
  endfunction

  // Position plus a delta, held at the ends of its range
  function automatic [POS_W-1:0] add_position;
    input [POS_W-1:0] position;
    input [DELTA_W-1:0] delta;
    reg [POS_W:0] sum;
    begin
      sum = {position[POS_W-1], position} + {{(POS_W + 1 - DELTA_W) {delta[DELTA_W-1]}}, delta};
      if (sum[POS_W] != sum[POS_W-1]) begin
        add_position = sum[POS_W] ? `RISK_POS_MIN : `RISK_POS_MAX;
      end else begin
        add_position = sum[POS_W-1:0];
      end
    end
  endfunction

  function automatic position_overflow;
    input [POS_W-1:0] position;
    input [DELTA_W-1:0] delta;
    reg [POS_W:0] sum;
    begin
      sum = {position[POS_W-1], position} + {{(POS_W + 1 - DELTA_W) {delta[DELTA_W-1]}}, delta};
      position_overflow = sum[POS_W] != sum[POS_W-1];
    end
  endfunction

  // Open quantity plus a signed delta
  function automatic [OPEN_W-1:0] add_open;
    input [OPEN_W-1:0] open;
    input [OPEN_DELTA_W-1:0] delta;
    begin
      add_open = open + {{(OPEN_W - OPEN_DELTA_W) {delta[OPEN_DELTA_W-1]}}, delta};
    end
  endfunction

  function automatic [CMP_W-1:0] extend_delta;
    input [DELTA_W-1:0] delta;
    begin
      extend_delta = {{(CMP_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
    end
  endfunction

  function automatic [CMP_W-1:0] extend_open_delta;
    input [OPEN_DELTA_W-1:0] delta;
    begin
      extend_open_delta = {{(CMP_W - OPEN_DELTA_W) {delta[OPEN_DELTA_W-1]}}, delta};
    end
  endfunction

  // Leg state in flops, read as zeros past the last entry
  wire [POS_W-1:0] entry_position[0:INDEXES-1];
  wire [OPEN_W-1:0] entry_buy[0:INDEXES-1];
  wire [OPEN_W-1:0] entry_sell[0:INDEXES-1];

  // Read stage
  wire read_order = rd_valid && (rd_kind == `RISK_KIND_ORDER) &&
                    (rd_format == `RISK_REASON_NONE) &&
                    ((rd_op == `RISK_OP_NEW) || (rd_op == `RISK_OP_REPLACE));
  wire read_report = rd_valid && (rd_kind == `RISK_KIND_EXEC) && !rd_malformed;
  wire read_adjust = rd_valid && (rd_kind == `RISK_KIND_ADJUST);

  // Fetch stage
  reg fetch_legs_reg;
  reg fetch_two_reg;
  reg fetch_order_reg;
  reg fetch_replace_reg;
  reg fetch_report_reg;
  reg fetch_adjust_reg;
  reg [`RISK_EXEC_W-1:0] fetch_exec_type_reg;
  reg fetch_done_reg;
  reg [QTY_W-1:0] fetch_qty_reg;
  reg fetch_leg0_buy_reg;
  reg [INDEX_W-1:0] fetch_index0_reg;
  reg [INDEX_W-1:0] fetch_index1_reg;
  reg [LIMIT_W-1:0] fetch_long_reg;
  reg [LIMIT_W-1:0] fetch_short_reg;
  reg [`RISK_ADJ_W-1:0] fetch_adjust_amount_reg;

  // Prepare stage
  reg prepare_legs_reg;
  reg prepare_two_reg;
  reg prepare_order_reg;
  reg prepare_replace_reg;
  reg prepare_report_reg;
  reg prepare_adjust_reg;
  reg [`RISK_EXEC_W-1:0] prepare_exec_type_reg;
  reg prepare_done_reg;
  reg [QTY_W-1:0] prepare_qty_reg;
  reg prepare_leg0_buy_reg;
  reg [INDEX_W-1:0] prepare_index0_reg;
  reg [INDEX_W-1:0] prepare_index1_reg;
  reg [CMP_W-1:0] prepare_offset0_reg;
  reg [CMP_W-1:0] prepare_offset1_reg;
  reg [DELTA_W-1:0] prepare_raise0_reg;
  reg [DELTA_W-1:0] prepare_raise1_reg;
  reg [DELTA_W-1:0] prepare_lower0_reg;
  reg [DELTA_W-1:0] prepare_lower1_reg;
  reg [1:0] prepare_ahead_leg0_reg;
  reg [1:0] prepare_ahead_leg1_reg;
  reg [1:0] prepare_ahead_side0_reg;
  reg [1:0] prepare_ahead_side1_reg;
  reg [LEG_W-1:0] prepare_leg0_reg;
  reg [LEG_W-1:0] prepare_leg1_reg;

  // Decide stage, one candidate per outcome of the transaction ahead
  reg decide_legs_reg;
  reg decide_two_reg;
  reg decide_order_reg;
  reg decide_report_reg;
  reg decide_adjust_reg;
  reg decide_leg0_buy_reg;
  reg [INDEX_W-1:0] decide_index0_reg;
  reg [INDEX_W-1:0] decide_index1_reg;
  reg decide_ok0_reg;
  reg decide_ok1_reg;
  reg [OPEN_DELTA_W-1:0] decide_open0_reg;
  reg [OPEN_DELTA_W-1:0] decide_open1_reg;
  reg [DELTA_W-1:0] decide_raise0_reg;
  reg [DELTA_W-1:0] decide_raise1_reg;
  reg [DELTA_W-1:0] decide_lower0_reg;
  reg [DELTA_W-1:0] decide_lower1_reg;
  reg [LEG_W-1:0] decide_leg0_without_reg;
  reg [LEG_W-1:0] decide_leg0_with_reg;
  reg [LEG_W-1:0] decide_leg1_without_reg;
  reg [LEG_W-1:0] decide_leg1_with_reg;
  reg ahead_pass_reg;

  // Read to fetch
  always @(posedge clk) begin
    if (rst) begin
      fetch_legs_reg <= 1'b0;
      fetch_two_reg <= 1'b0;
      fetch_order_reg <= 1'b0;
      fetch_replace_reg <= 1'b0;
      fetch_report_reg <= 1'b0;
      fetch_adjust_reg <= 1'b0;
      fetch_exec_type_reg <= {`RISK_EXEC_W{1'b0}};
      fetch_done_reg <= 1'b0;
      fetch_qty_reg <= QTY_ZERO;
      fetch_leg0_buy_reg <= 1'b0;
      fetch_index0_reg <= {INDEX_W{1'b0}};
      fetch_index1_reg <= {INDEX_W{1'b0}};
      fetch_long_reg <= {LIMIT_W{1'b0}};
      fetch_short_reg <= {LIMIT_W{1'b0}};
      fetch_adjust_amount_reg <= {`RISK_ADJ_W{1'b0}};
    end else begin
      fetch_legs_reg <= read_order || read_report || read_adjust;
      fetch_two_reg <= rd_two_legs && (read_order || read_report);
      fetch_order_reg <= read_order;
      fetch_replace_reg <= read_order && (rd_op == `RISK_OP_REPLACE);
      fetch_report_reg <= read_report;
      fetch_adjust_reg <= read_adjust;
      fetch_exec_type_reg <= rd_exec_type;
      fetch_done_reg <= rd_done;
      fetch_qty_reg <= rd_qty;
      fetch_leg0_buy_reg <= rd_leg0_buy;
      fetch_index0_reg <= leg_index(rd_group, rd_leg0_exp);
      fetch_index1_reg <= leg_index(rd_group, rd_leg1_exp);
      fetch_long_reg <= cfg_data[`RISK_CFG_LONG];
      fetch_short_reg <= cfg_data[`RISK_CFG_SHORT];
      fetch_adjust_amount_reg <= rd_adjust;
    end
  end

  // Position deltas on each leg, as added to p+B (raise) and to S-p (lower)
  wire fetch_fill = fetch_report_reg && (fetch_exec_type_reg == `RISK_EXEC_FILL);
  wire [DELTA_W-1:0] fill_amount = {{(DELTA_W - QTY_W) {1'b0}}, fetch_qty_reg};
  wire [DELTA_W-1:0] adjust_amount = {
    fetch_adjust_amount_reg[`RISK_ADJ_W-1], fetch_adjust_amount_reg
  };
  wire [DELTA_W-1:0] fill_leg0 = fetch_leg0_buy_reg ? fill_amount : -fill_amount;

  wire [DELTA_W-1:0] raise0 = fetch_adjust_reg ? adjust_amount :
                              fetch_fill ? fill_leg0 : DELTA_ZERO;
  wire [DELTA_W-1:0] lower0 = fetch_adjust_reg ? -adjust_amount :
                              fetch_fill ? -fill_leg0 : DELTA_ZERO;
  wire [DELTA_W-1:0] raise1 = (fetch_fill && fetch_two_reg) ? -fill_leg0 : DELTA_ZERO;
  wire [DELTA_W-1:0] lower1 = (fetch_fill && fetch_two_reg) ? fill_leg0 : DELTA_ZERO;

  // Constant part of each leg's compare: q - limit - 1, plus 1 for the
  // complemented p of a sold leg and 1 for the complemented L of a replace
  wire fetch_leg1_buy = !fetch_leg0_buy_reg;
  wire [CMP_W-1:0] offset_qty = {{(CMP_W - QTY_W) {1'b0}}, fetch_qty_reg};
  wire [CMP_W-1:0] offset_long = {{(CMP_W - LIMIT_W) {1'b0}}, fetch_long_reg};
  wire [CMP_W-1:0] offset_short = {{(CMP_W - LIMIT_W) {1'b0}}, fetch_short_reg};
  wire [CMP_W-1:0] offset_sell = {{(CMP_W - 1) {1'b0}}, 1'b1};
  wire [CMP_W-1:0] offset_replace = {{(CMP_W - 1) {1'b0}}, fetch_replace_reg};
  wire [CMP_W-1:0] offset0 = offset_qty - (fetch_leg0_buy_reg ? offset_long :
                                                                offset_short - offset_sell) +
                             offset_replace - offset_sell;
  wire [CMP_W-1:0] offset1 = offset_qty - (fetch_leg1_buy ? offset_long :
                                                            offset_short - offset_sell) +
                             offset_replace - offset_sell;

  // Legs of the transaction in prepare that meet this one's legs, and
  // whether the meeting leg is bought there
  wire ahead_leg0 = prepare_legs_reg;
  wire ahead_leg1 = prepare_two_reg;
  wire [1:0] meet0 = {
    fetch_legs_reg && ahead_leg1 && (fetch_index0_reg == prepare_index1_reg),
    fetch_legs_reg && ahead_leg0 && (fetch_index0_reg == prepare_index0_reg)
  };
  wire [1:0] meet1 = {
    fetch_two_reg && ahead_leg1 && (fetch_index1_reg == prepare_index1_reg),
    fetch_two_reg && ahead_leg0 && (fetch_index1_reg == prepare_index0_reg)
  };
  wire ahead_bought0 = prepare_leg0_buy_reg;
  wire [1:0] side0 = {
    (meet0[0] && !ahead_bought0) || (meet0[1] && ahead_bought0),
    (meet0[0] && ahead_bought0) || (meet0[1] && !ahead_bought0)
  };
  wire [1:0] side1 = {
    (meet1[0] && !ahead_bought0) || (meet1[1] && ahead_bought0),
    (meet1[0] && ahead_bought0) || (meet1[1] && !ahead_bought0)
  };

  // Leg state read in fetch. The transaction in decide writes its legs at
  // the end of this cycle, so its write values are taken in place of the
  // flops, which keeps the long read mux out of prepare.
  wire [LEG_W-1:0] write_leg0;
  wire [LEG_W-1:0] write_leg1;
  wire [LEG_W-1:0] stored_leg0 = {
    entry_position[fetch_index0_reg], entry_buy[fetch_index0_reg], entry_sell[fetch_index0_reg]
  };
  wire [LEG_W-1:0] stored_leg1 = {
    entry_position[fetch_index1_reg], entry_buy[fetch_index1_reg], entry_sell[fetch_index1_reg]
  };
  wire [LEG_W-1:0] fetch_leg0 = (decide_legs_reg && (decide_index0_reg == fetch_index0_reg)) ?
      write_leg0 : (decide_two_reg && (decide_index1_reg == fetch_index0_reg)) ? write_leg1 :
      stored_leg0;
  wire [LEG_W-1:0] fetch_leg1 = (decide_legs_reg && (decide_index0_reg == fetch_index1_reg)) ?
      write_leg0 : (decide_two_reg && (decide_index1_reg == fetch_index1_reg)) ? write_leg1 :
      stored_leg1;

  // Fetch to prepare
  always @(posedge clk) begin
    if (rst) begin
      prepare_legs_reg <= 1'b0;
      prepare_two_reg <= 1'b0;
      prepare_order_reg <= 1'b0;
      prepare_replace_reg <= 1'b0;
      prepare_report_reg <= 1'b0;
      prepare_adjust_reg <= 1'b0;
      prepare_exec_type_reg <= {`RISK_EXEC_W{1'b0}};
      prepare_done_reg <= 1'b0;
      prepare_qty_reg <= QTY_ZERO;
      prepare_leg0_buy_reg <= 1'b0;
      prepare_index0_reg <= {INDEX_W{1'b0}};
      prepare_index1_reg <= {INDEX_W{1'b0}};
      prepare_offset0_reg <= {CMP_W{1'b0}};
      prepare_offset1_reg <= {CMP_W{1'b0}};
      prepare_raise0_reg <= DELTA_ZERO;
      prepare_raise1_reg <= DELTA_ZERO;
      prepare_lower0_reg <= DELTA_ZERO;
      prepare_lower1_reg <= DELTA_ZERO;
      prepare_ahead_leg0_reg <= 2'b00;
      prepare_ahead_leg1_reg <= 2'b00;
      prepare_ahead_side0_reg <= 2'b00;
      prepare_ahead_side1_reg <= 2'b00;
      prepare_leg0_reg <= {LEG_W{1'b0}};
      prepare_leg1_reg <= {LEG_W{1'b0}};
    end else begin
      prepare_legs_reg <= fetch_legs_reg;
      prepare_two_reg <= fetch_two_reg;
      prepare_order_reg <= fetch_order_reg;
      prepare_replace_reg <= fetch_replace_reg;
      prepare_report_reg <= fetch_report_reg;
      prepare_adjust_reg <= fetch_adjust_reg;
      prepare_exec_type_reg <= fetch_exec_type_reg;
      prepare_done_reg <= fetch_done_reg;
      prepare_qty_reg <= fetch_qty_reg;
      prepare_leg0_buy_reg <= fetch_leg0_buy_reg;
      prepare_index0_reg <= fetch_index0_reg;
      prepare_index1_reg <= fetch_index1_reg;
      prepare_offset0_reg <= offset0;
      prepare_offset1_reg <= offset1;
      prepare_raise0_reg <= raise0;
      prepare_raise1_reg <= raise1;
      prepare_lower0_reg <= lower0;
      prepare_lower1_reg <= lower1;
      prepare_ahead_leg0_reg <= meet0;
      prepare_ahead_leg1_reg <= meet1;
      prepare_ahead_side0_reg <= side0;
      prepare_ahead_side1_reg <= side1;
      prepare_leg0_reg <= fetch_leg0;
      prepare_leg1_reg <= fetch_leg1;
    end
  end

  // Deltas of the transaction in decide
  wire [OPEN_DELTA_W-1:0] ahead_open = ahead_pass_reg ? decide_open1_reg : decide_open0_reg;

  // Leg state up to the transaction two ahead
  wire [POS_W-1:0] position0 = prepare_leg0_reg[LEG_W-1-:POS_W];
  wire [OPEN_W-1:0] buy0 = prepare_leg0_reg[OPEN_W+:OPEN_W];
  wire [OPEN_W-1:0] sell0 = prepare_leg0_reg[OPEN_W-1:0];
  wire [POS_W-1:0] position1 = prepare_leg1_reg[LEG_W-1-:POS_W];
  wire [OPEN_W-1:0] buy1 = prepare_leg1_reg[OPEN_W+:OPEN_W];
  wire [OPEN_W-1:0] sell1 = prepare_leg1_reg[OPEN_W-1:0];

  // Effect of the transaction in decide on each leg of this one
  wire [DELTA_W-1:0] ahead_raise0 = prepare_ahead_leg0_reg[0] ? decide_raise0_reg :
                                    prepare_ahead_leg0_reg[1] ? decide_raise1_reg : DELTA_ZERO;
  wire [DELTA_W-1:0] ahead_lower0 = prepare_ahead_leg0_reg[0] ? decide_lower0_reg :
                                    prepare_ahead_leg0_reg[1] ? decide_lower1_reg : DELTA_ZERO;
  wire [DELTA_W-1:0] ahead_raise1 = prepare_ahead_leg1_reg[0] ? decide_raise0_reg :
                                    prepare_ahead_leg1_reg[1] ? decide_raise1_reg : DELTA_ZERO;
  wire [DELTA_W-1:0] ahead_lower1 = prepare_ahead_leg1_reg[0] ? decide_lower0_reg :
                                    prepare_ahead_leg1_reg[1] ? decide_lower1_reg : DELTA_ZERO;
  wire [OPEN_DELTA_W-1:0] ahead_buy0 = prepare_ahead_side0_reg[0] ? ahead_open : OPEN_DELTA_ZERO;
  wire [OPEN_DELTA_W-1:0] ahead_sell0 = prepare_ahead_side0_reg[1] ? ahead_open : OPEN_DELTA_ZERO;
  wire [OPEN_DELTA_W-1:0] ahead_buy1 = prepare_ahead_side1_reg[0] ? ahead_open : OPEN_DELTA_ZERO;
  wire [OPEN_DELTA_W-1:0] ahead_sell1 = prepare_ahead_side1_reg[1] ? ahead_open : OPEN_DELTA_ZERO;

  // Compare operands. A bought leg sums p + B and a sold leg S + ~p, and the
  // leaves of a replace enter complemented, with their +1 in the offset.
  wire prepare_leg1_buy = !prepare_leg0_buy_reg;
  wire [CMP_W-1:0] wide_position0 = {{(CMP_W - POS_W) {position0[POS_W-1]}}, position0};
  wire [CMP_W-1:0] wide_position1 = {{(CMP_W - POS_W) {position1[POS_W-1]}}, position1};
  wire [CMP_W-1:0] open_term0 = {{(CMP_W - OPEN_W) {1'b0}}, prepare_leg0_buy_reg ? buy0 : sell0};
  wire [CMP_W-1:0] open_term1 = {{(CMP_W - OPEN_W) {1'b0}}, prepare_leg1_buy ? buy1 : sell1};
  wire [CMP_W-1:0] position_term0 = prepare_leg0_buy_reg ? wide_position0 : ~wide_position0;
  wire [CMP_W-1:0] position_term1 = prepare_leg1_buy ? wide_position1 : ~wide_position1;
  wire [CMP_W-1:0] ahead_term0 = prepare_leg0_buy_reg ? extend_delta(
      ahead_raise0
  ) : extend_delta(
      ahead_lower0
  );
  wire [CMP_W-1:0] ahead_term1 = prepare_leg1_buy ? extend_delta(
      ahead_raise1
  ) : extend_delta(
      ahead_lower1
  );
  wire [CMP_W-1:0] ahead_open_term0 = extend_open_delta(
      prepare_leg0_buy_reg ? ahead_buy0 : ahead_sell0
  );
  wire [CMP_W-1:0] ahead_open_term1 = extend_open_delta(
      prepare_leg1_buy ? ahead_buy1 : ahead_sell1
  );
  wire [CMP_W-1:0] leaves_without = prepare_replace_reg ?
      ~{{(CMP_W - QTY_W) {1'b0}}, pre0_leaves} : {CMP_W{1'b0}};
  wire [CMP_W-1:0] leaves_with = prepare_replace_reg ?
      ~{{(CMP_W - QTY_W) {1'b0}}, pre1_leaves} : {CMP_W{1'b0}};

  // Worst case plus rise minus limit minus 1, negative when the leg fits
  wire [CMP_W-1:0] sum_leg0_without = open_term0 + position_term0 + leaves_without +
                                      prepare_offset0_reg;
  wire [CMP_W-1:0] sum_leg1_without = open_term1 + position_term1 + leaves_without +
                                      prepare_offset1_reg;
  wire [CMP_W-1:0] sum_leg0_with = open_term0 + position_term0 + ahead_term0 + ahead_open_term0 +
                                   leaves_with + prepare_offset0_reg;
  wire [CMP_W-1:0] sum_leg1_with = open_term1 + position_term1 + ahead_term1 + ahead_open_term1 +
                                   leaves_with + prepare_offset1_reg;

  // A replace raises nothing when q <= L
  wire rise_without = !prepare_replace_reg || (prepare_qty_reg > pre0_leaves);
  wire rise_with = !prepare_replace_reg || (prepare_qty_reg > pre1_leaves);

  wire ok_without = !prepare_order_reg || !rise_without ||
                    (sum_leg0_without[CMP_W-1] && (!prepare_two_reg || sum_leg1_without[CMP_W-1]));
  wire ok_with = !prepare_order_reg || !rise_with ||
                 (sum_leg0_with[CMP_W-1] && (!prepare_two_reg || sum_leg1_with[CMP_W-1]));

  // Reservation change for both outcomes
  wire [OPEN_DELTA_W-1:0] open_without = open_delta(
      prepare_order_reg,
      prepare_replace_reg,
      prepare_report_reg,
      prepare_exec_type_reg,
      prepare_done_reg,
      prepare_qty_reg,
      pre0_state,
      pre0_pend,
      pre0_leaves,
      pre0_pending_qty,
      pre0_fits
  );
  wire [OPEN_DELTA_W-1:0] open_with = open_delta(
      prepare_order_reg,
      prepare_replace_reg,
      prepare_report_reg,
      prepare_exec_type_reg,
      prepare_done_reg,
      prepare_qty_reg,
      pre1_state,
      pre1_pend,
      pre1_leaves,
      pre1_pending_qty,
      pre1_fits
  );

  // Leg state after the transaction in decide, when it takes effect
  wire [LEG_W-1:0] leg0_with = {
    add_position(position0, ahead_raise0), add_open(buy0, ahead_buy0), add_open(sell0, ahead_sell0)
  };
  wire [LEG_W-1:0] leg1_with = {
    add_position(position1, ahead_raise1), add_open(buy1, ahead_buy1), add_open(sell1, ahead_sell1)
  };

  // Prepare to decide
  always @(posedge clk) begin
    if (rst) begin
      decide_legs_reg <= 1'b0;
      decide_two_reg <= 1'b0;
      decide_order_reg <= 1'b0;
      decide_report_reg <= 1'b0;
      decide_adjust_reg <= 1'b0;
      decide_leg0_buy_reg <= 1'b0;
      decide_index0_reg <= {INDEX_W{1'b0}};
      decide_index1_reg <= {INDEX_W{1'b0}};
      decide_ok0_reg <= 1'b1;
      decide_ok1_reg <= 1'b1;
      decide_open0_reg <= OPEN_DELTA_ZERO;
      decide_open1_reg <= OPEN_DELTA_ZERO;
      decide_raise0_reg <= DELTA_ZERO;
      decide_raise1_reg <= DELTA_ZERO;
      decide_lower0_reg <= DELTA_ZERO;
      decide_lower1_reg <= DELTA_ZERO;
      decide_leg0_without_reg <= {LEG_W{1'b0}};
      decide_leg0_with_reg <= {LEG_W{1'b0}};
      decide_leg1_without_reg <= {LEG_W{1'b0}};
      decide_leg1_with_reg <= {LEG_W{1'b0}};
    end else begin
      decide_legs_reg <= prepare_legs_reg;
      decide_two_reg <= prepare_two_reg;
      decide_order_reg <= prepare_order_reg;
      decide_report_reg <= prepare_report_reg;
      decide_adjust_reg <= prepare_adjust_reg;
      decide_leg0_buy_reg <= prepare_leg0_buy_reg;
      decide_index0_reg <= prepare_index0_reg;
      decide_index1_reg <= prepare_index1_reg;
      decide_ok0_reg <= ok_without;
      decide_ok1_reg <= ok_with;
      decide_open0_reg <= open_without;
      decide_open1_reg <= open_with;
      decide_raise0_reg <= prepare_raise0_reg;
      decide_raise1_reg <= prepare_raise1_reg;
      decide_lower0_reg <= prepare_lower0_reg;
      decide_lower1_reg <= prepare_lower1_reg;
      decide_leg0_without_reg <= prepare_leg0_reg;
      decide_leg0_with_reg <= leg0_with;
      decide_leg1_without_reg <= prepare_leg1_reg;
      decide_leg1_with_reg <= leg1_with;
    end
  end

  // Decide: state as of the transaction ahead, then this one's deltas
  wire [OPEN_DELTA_W-1:0] decide_open = ahead_pass_reg ? decide_open1_reg : decide_open0_reg;
  wire [LEG_W-1:0] current0 = ahead_pass_reg ? decide_leg0_with_reg : decide_leg0_without_reg;
  wire [LEG_W-1:0] current1 = ahead_pass_reg ? decide_leg1_with_reg : decide_leg1_without_reg;
  wire decide_leg1_buy = !decide_leg0_buy_reg;

  wire [POS_W-1:0] next_position0 = add_position(current0[LEG_W-1-:POS_W], decide_raise0_reg);
  wire [POS_W-1:0] next_position1 = add_position(current1[LEG_W-1-:POS_W], decide_raise1_reg);
  wire overflow0 = position_overflow(current0[LEG_W-1-:POS_W], decide_raise0_reg);
  wire overflow1 = position_overflow(current1[LEG_W-1-:POS_W], decide_raise1_reg);
  wire [OPEN_W-1:0] next_buy0 = decide_leg0_buy_reg ? add_open(
      current0[OPEN_W+:OPEN_W], decide_open
  ) : current0[OPEN_W+:OPEN_W];
  wire [OPEN_W-1:0] next_sell0 = decide_leg0_buy_reg ? current0[OPEN_W-1:0] : add_open(
      current0[OPEN_W-1:0], decide_open
  );
  wire [OPEN_W-1:0] next_buy1 = decide_leg1_buy ? add_open(
      current1[OPEN_W+:OPEN_W], decide_open
  ) : current1[OPEN_W+:OPEN_W];
  wire [OPEN_W-1:0] next_sell1 = decide_leg1_buy ? current1[OPEN_W-1:0] : add_open(
      current1[OPEN_W-1:0], decide_open
  );

  // An order that fails writes its legs back unchanged, so decide_pass
  // only drives this last select and never the write enables
  wire decide_effect = !decide_order_reg || decide_pass;
  assign write_leg0 = decide_effect ? {next_position0, next_buy0, next_sell0} : current0;
  assign write_leg1 = decide_effect ? {next_position1, next_buy1, next_sell1} : current1;

  assign position_ok = ahead_pass_reg ? decide_ok1_reg : decide_ok0_reg;
  assign saturated = (decide_report_reg || decide_adjust_reg) &&
                     (overflow0 || (decide_two_reg && overflow1));

  // Flops of every group and expiration
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg [POS_W-1:0] position_reg;
      reg [OPEN_W-1:0] buy_reg;
      reg [OPEN_W-1:0] sell_reg;

      wire write0 = decide_legs_reg && (decide_index0_reg == entry);
      wire write1 = decide_two_reg && (decide_index1_reg == entry);

      always @(posedge clk) begin
        if (rst) begin
          position_reg <= {POS_W{1'b0}};
          buy_reg <= {OPEN_W{1'b0}};
          sell_reg <= {OPEN_W{1'b0}};
        end else if (write0) begin
          {position_reg, buy_reg, sell_reg} <= write_leg0;
        end else if (write1) begin
          {position_reg, buy_reg, sell_reg} <= write_leg1;
        end
      end

      assign entry_position[entry] = position_reg;
      assign entry_buy[entry] = buy_reg;
      assign entry_sell[entry] = sell_reg;
    end

    for (entry = ENTRIES; entry < INDEXES; entry = entry + 1) begin : g_pad
      assign entry_position[entry] = {POS_W{1'b0}};
      assign entry_buy[entry] = {OPEN_W{1'b0}};
      assign entry_sell[entry] = {OPEN_W{1'b0}};
    end
  endgenerate

  // Ahead pass, 1 for a report or adjustment
  always @(posedge clk) begin
    if (rst) begin
      ahead_pass_reg <= 1'b0;
    end else begin
      ahead_pass_reg <= decide_legs_reg && decide_effect;
    end
  end

  // Software read port
  wire [INDEX_W-1:0] software_index = leg_index(pos_rd_group, pos_rd_exp);
  wire software_in_range = ({1'b0, pos_rd_group} < GROUPS[`RISK_GROUP_FIELD_W:0]) &&
                           (pos_rd_exp < `RISK_EXPIRATIONS);

  assign pos_rd_position = software_in_range ? entry_position[software_index] : {POS_W{1'b0}};
  assign pos_rd_buy = software_in_range ? entry_buy[software_index] : {OPEN_W{1'b0}};
  assign pos_rd_sell = software_in_range ? entry_sell[software_index] : {OPEN_W{1'b0}};

endmodule
