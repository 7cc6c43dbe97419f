// Decide stage, token buckets and the decision register
//
// The kill, group kill, mask, maximum quantity and collar checks are settled
// in the read and fetch stages from the configuration and the reference, so
// the decide cycle only merges them with the slot code, the position result
// and the token test. The token buckets run three cycles behind acceptance,
// so the bucket that an order's decide cycle reads holds exactly the state
// after its acceptance edge. Each decided transaction loads one beat for
// egress (adjustments excepted) and one event for the counters.
`include "adm_risk_defs.vh"

module adm_risk_check #(
    parameter GROUPS = 16,
    // The slot field passes through in the beat, so the slot count is not
    // needed here
    /* verilator lint_off UNUSEDPARAM */
    parameter SLOTS  = 1024
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    // Transaction in the read stage
    input wire rd_valid,
    input wire [`RISK_KIND_W-1:0] rd_kind,
    input wire [`RISK_ORDER_DATA_W-1:0] rd_beat,
    input wire [`RISK_OP_W-1:0] rd_op,
    input wire [`RISK_REASON_W-1:0] rd_format,
    input wire rd_malformed,
    input wire [`RISK_GROUP_FIELD_W-1:0] rd_group,
    input wire [`RISK_INSTR_W-1:0] rd_instr,
    input wire rd_side,
    input wire [`RISK_QTY_W-1:0] rd_qty,

    // Group configuration and kill, read stage. The limits belong to the
    // exposure unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RISK_CFG_W-1:0] cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire control_kill,
    input wire kill_sync,

    // Reference lookup, fetch stage
    input wire [`RISK_PRICE_W-1:0] lk_bid_price,
    input wire [`RISK_PRICE_W-1:0] lk_ask_price,
    input wire lk_bid_valid,
    input wire lk_ask_valid,

    // Throttle register write
    input wire thr_write,
    input wire [`RISK_GROUP_FIELD_W-1:0] thr_group,
    input wire [`RISK_BURST_W-1:0] thr_burst,
    input wire [`RISK_PERIOD_W-1:0] thr_period,

    // Slot and exposure results, decide stage
    input wire [`RISK_REASON_W-1:0] slot_code,
    input wire rep_release,
    input wire rep_unexpected,
    input wire rep_overfill,
    input wire position_ok,
    input wire saturated,

    // Decision
    output wire decide_pass,
    output wire dec_valid,
    output wire [1:0] dec_port,
    output wire [`RISK_ORDER_DATA_W-1:0] dec_data,

    // Events
    output wire ev_valid,
    output wire [`RISK_KIND_W-1:0] ev_kind,
    output wire [`RISK_OP_W-1:0] ev_op,
    output wire [`RISK_GROUP_FIELD_W-1:0] ev_group,
    output wire ev_pass,
    output wire [`RISK_REASON_W-1:0] ev_reason,
    output wire ev_release,
    output wire ev_unexpected,
    output wire ev_overfill,
    output wire ev_saturated
);

  localparam GROUP_W = `RISK_GROUP_FIELD_W;
  localparam BOUND_W = `RISK_BOUND_W;
  localparam BURST_W = `RISK_BURST_W;
  localparam PERIOD_W = `RISK_PERIOD_W;
  localparam BEAT_W = `RISK_ORDER_DATA_W;
  localparam THR_DELAY = 3;
  localparam MASK_SPAN = 1 << `RISK_INSTR_W;
  localparam [PERIOD_W-1:0] TIMER_LAST = 1;

  localparam [1:0] PORT_ORDER = 2'd0;
  localparam [1:0] PORT_REJECT = 2'd1;
  localparam [1:0] PORT_EXEC = 2'd2;

  integer g;

  // Read stage
  wire checked = (rd_kind == `RISK_KIND_ORDER) && (rd_op != `RISK_OP_CANCEL);
  wire global_kill = control_kill || kill_sync;
  wire [MASK_SPAN-1:0] mask_padded = {
    {(MASK_SPAN - `RISK_INSTRUMENTS) {1'b0}}, cfg_data[`RISK_CFG_MASK]
  };
  wire disabled = !mask_padded[rd_instr];
  wire over_max = rd_qty > cfg_data[`RISK_CFG_MAX_QTY];

  // A buy carries price - band and a sell price + band, so fetch only has to
  // compare against the reference. The subtract is the inverted band plus a
  // carry in, which keeps a single adder.
  wire [BOUND_W-1:0] price_wide = {
    {(BOUND_W - `RISK_PRICE_W) {rd_beat[`RISK_PRICE_W-1]}}, rd_beat[`RISK_ORDER_PRICE]
  };
  wire [BOUND_W-1:0] band_wide = {{(BOUND_W - `RISK_BAND_W) {1'b0}}, cfg_data[`RISK_CFG_BAND]};
  wire [BOUND_W-1:0] band_operand = rd_side ? band_wide : ~band_wide;
  wire [BOUND_W-1:0] bound = price_wide + band_operand + {{(BOUND_W - 1) {1'b0}}, !rd_side};

  // Fetch stage registers
  reg fetch_valid_reg;
  reg [`RISK_KIND_W-1:0] fetch_kind_reg;
  reg [`RISK_OP_W-1:0] fetch_op_reg;
  reg fetch_checked_reg;
  reg [`RISK_REASON_W-1:0] fetch_format_reg;
  reg fetch_malformed_reg;
  reg [GROUP_W-1:0] fetch_group_reg;
  reg fetch_side_reg;
  reg fetch_kill_reg;
  reg fetch_group_kill_reg;
  reg fetch_ref_required_reg;
  reg fetch_disabled_reg;
  reg fetch_over_max_reg;
  reg [BOUND_W-1:0] fetch_bound_reg;
  reg [BEAT_W-1:0] fetch_beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
      fetch_kind_reg <= `RISK_KIND_ORDER;
      fetch_op_reg <= {`RISK_OP_W{1'b0}};
      fetch_checked_reg <= 1'b0;
      fetch_format_reg <= `RISK_REASON_NONE;
      fetch_malformed_reg <= 1'b0;
      fetch_group_reg <= {GROUP_W{1'b0}};
      fetch_side_reg <= `RISK_SIDE_BUY;
      fetch_kill_reg <= 1'b0;
      fetch_group_kill_reg <= 1'b0;
      fetch_ref_required_reg <= 1'b0;
      fetch_disabled_reg <= 1'b0;
      fetch_over_max_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= rd_valid;
      fetch_kind_reg <= rd_kind;
      fetch_op_reg <= rd_op;
      fetch_checked_reg <= rd_valid && checked;
      fetch_format_reg <= rd_format;
      fetch_malformed_reg <= rd_malformed;
      fetch_group_reg <= rd_group;
      fetch_side_reg <= rd_side;
      fetch_kill_reg <= global_kill;
      fetch_group_kill_reg <= cfg_data[`RISK_CFG_KILL];
      fetch_ref_required_reg <= cfg_data[`RISK_CFG_REF_REQUIRED];
      fetch_disabled_reg <= disabled;
      fetch_over_max_reg <= over_max;
    end
  end

  always @(posedge clk) begin
    fetch_bound_reg <= bound;
    fetch_beat_reg  <= rd_beat;
  end

  // Collar against the reference. Both quotes are compared at once and the
  // result is picked afterwards, so the reference prices go straight from
  // the lookup into the comparators.
  wire reference_found = lk_bid_valid || lk_ask_valid;
  wire signed [BOUND_W-1:0] bound_signed = fetch_bound_reg;
  wire signed [BOUND_W-1:0] bid_wide = {
    {(BOUND_W - `RISK_PRICE_W) {lk_bid_price[`RISK_PRICE_W-1]}}, lk_bid_price
  };
  wire signed [BOUND_W-1:0] ask_wide = {
    {(BOUND_W - `RISK_PRICE_W) {lk_ask_price[`RISK_PRICE_W-1]}}, lk_ask_price
  };
  wire bid_inside = fetch_side_reg ? (bound_signed >= bid_wide) : (bound_signed <= bid_wide);
  wire ask_inside = fetch_side_reg ? (bound_signed >= ask_wide) : (bound_signed <= ask_wide);
  wire use_bid = fetch_side_reg ? lk_bid_valid : !lk_ask_valid;
  wire collar_inside = use_bid ? bid_inside : ask_inside;
  wire collar_fail = reference_found && !collar_inside;
  wire no_reference = !reference_found && fetch_ref_required_reg;

  // Prepare stage registers
  reg prepare_valid_reg;
  reg [`RISK_KIND_W-1:0] prepare_kind_reg;
  reg [`RISK_OP_W-1:0] prepare_op_reg;
  reg prepare_checked_reg;
  reg [`RISK_REASON_W-1:0] prepare_format_reg;
  reg prepare_malformed_reg;
  reg [GROUP_W-1:0] prepare_group_reg;
  reg prepare_kill_reg;
  reg prepare_group_kill_reg;
  reg prepare_disabled_reg;
  reg prepare_over_max_reg;
  reg prepare_collar_fail_reg;
  reg prepare_no_reference_reg;
  reg [BEAT_W-1:0] prepare_beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      prepare_valid_reg <= 1'b0;
      prepare_kind_reg <= `RISK_KIND_ORDER;
      prepare_op_reg <= {`RISK_OP_W{1'b0}};
      prepare_checked_reg <= 1'b0;
      prepare_format_reg <= `RISK_REASON_NONE;
      prepare_malformed_reg <= 1'b0;
      prepare_group_reg <= {GROUP_W{1'b0}};
      prepare_kill_reg <= 1'b0;
      prepare_group_kill_reg <= 1'b0;
      prepare_disabled_reg <= 1'b0;
      prepare_over_max_reg <= 1'b0;
      prepare_collar_fail_reg <= 1'b0;
      prepare_no_reference_reg <= 1'b0;
    end else begin
      prepare_valid_reg <= fetch_valid_reg;
      prepare_kind_reg <= fetch_kind_reg;
      prepare_op_reg <= fetch_op_reg;
      prepare_checked_reg <= fetch_checked_reg;
      prepare_format_reg <= fetch_format_reg;
      prepare_malformed_reg <= fetch_malformed_reg;
      prepare_group_reg <= fetch_group_reg;
      prepare_kill_reg <= fetch_kill_reg;
      prepare_group_kill_reg <= fetch_group_kill_reg;
      prepare_disabled_reg <= fetch_disabled_reg;
      prepare_over_max_reg <= fetch_over_max_reg;
      prepare_collar_fail_reg <= collar_fail;
      prepare_no_reference_reg <= no_reference;
    end
  end

  always @(posedge clk) begin
    prepare_beat_reg <= fetch_beat_reg;
  end

  // First failing early check
  reg [`RISK_REASON_W-1:0] early_reason;

  always @(*) begin
    if (prepare_kill_reg) begin
      early_reason = `RISK_REASON_KILL;
    end else if (prepare_group_kill_reg) begin
      early_reason = `RISK_REASON_GROUP_KILL;
    end else if (prepare_disabled_reg) begin
      early_reason = `RISK_REASON_DISABLED;
    end else if (prepare_over_max_reg) begin
      early_reason = `RISK_REASON_MAX_QTY;
    end else if (prepare_collar_fail_reg) begin
      early_reason = `RISK_REASON_COLLAR;
    end else if (prepare_no_reference_reg) begin
      early_reason = `RISK_REASON_NO_REF;
    end else begin
      early_reason = `RISK_REASON_NONE;
    end
  end

  // One-hot group for the token test
  reg [GROUPS-1:0] prepare_group_hit;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      prepare_group_hit[g] = prepare_group_reg == g[GROUP_W-1:0];
    end
  end

  // Decide stage registers
  reg decide_valid_reg;
  reg [`RISK_KIND_W-1:0] decide_kind_reg;
  reg [`RISK_OP_W-1:0] decide_op_reg;
  reg decide_checked_reg;
  reg [`RISK_REASON_W-1:0] decide_format_reg;
  reg [`RISK_REASON_W-1:0] decide_early_reg;
  reg decide_clean_reg;
  reg decide_malformed_reg;
  reg [GROUP_W-1:0] decide_group_reg;
  reg [GROUPS-1:0] decide_group_hit_reg;
  reg [BEAT_W-1:0] decide_beat_reg;

  always @(posedge clk) begin
    if (rst) begin
      decide_valid_reg <= 1'b0;
      decide_kind_reg <= `RISK_KIND_ORDER;
      decide_op_reg <= {`RISK_OP_W{1'b0}};
      decide_checked_reg <= 1'b0;
      decide_format_reg <= `RISK_REASON_NONE;
      decide_early_reg <= `RISK_REASON_NONE;
      decide_clean_reg <= 1'b0;
      decide_malformed_reg <= 1'b0;
      decide_group_reg <= {GROUP_W{1'b0}};
      decide_group_hit_reg <= {GROUPS{1'b0}};
    end else begin
      decide_valid_reg <= prepare_valid_reg;
      decide_kind_reg <= prepare_kind_reg;
      decide_op_reg <= prepare_op_reg;
      decide_checked_reg <= prepare_checked_reg;
      decide_format_reg <= prepare_format_reg;
      decide_early_reg <= early_reason;
      decide_clean_reg <= (prepare_format_reg == `RISK_REASON_NONE) &&
          (early_reason == `RISK_REASON_NONE);
      decide_malformed_reg <= prepare_malformed_reg;
      decide_group_reg <= prepare_group_reg;
      decide_group_hit_reg <= prepare_group_hit;
    end
  end

  always @(posedge clk) begin
    decide_beat_reg <= prepare_beat_reg;
  end

  // Throttle write, delayed to the decide timeline
  reg [THR_DELAY-1:0] thr_write_delay_reg;
  reg [THR_DELAY*GROUP_W-1:0] thr_group_delay_reg;
  reg [THR_DELAY*BURST_W-1:0] thr_burst_delay_reg;
  reg [THR_DELAY*PERIOD_W-1:0] thr_period_delay_reg;

  always @(posedge clk) begin
    if (rst) begin
      thr_write_delay_reg  <= {THR_DELAY{1'b0}};
      thr_group_delay_reg  <= {(THR_DELAY * GROUP_W) {1'b0}};
      thr_burst_delay_reg  <= {(THR_DELAY * BURST_W) {1'b0}};
      thr_period_delay_reg <= {(THR_DELAY * PERIOD_W) {1'b0}};
    end else begin
      thr_write_delay_reg  <= {thr_write_delay_reg[THR_DELAY-2:0], thr_write};
      thr_group_delay_reg  <= {thr_group_delay_reg[(THR_DELAY-1)*GROUP_W-1:0], thr_group};
      thr_burst_delay_reg  <= {thr_burst_delay_reg[(THR_DELAY-1)*BURST_W-1:0], thr_burst};
      thr_period_delay_reg <= {thr_period_delay_reg[(THR_DELAY-1)*PERIOD_W-1:0], thr_period};
    end
  end

  wire thr_write_late = thr_write_delay_reg[THR_DELAY-1];
  wire [GROUP_W-1:0] thr_group_late = thr_group_delay_reg[THR_DELAY*GROUP_W-1-:GROUP_W];
  wire [BURST_W-1:0] thr_burst_late = thr_burst_delay_reg[THR_DELAY*BURST_W-1-:BURST_W];
  wire [PERIOD_W-1:0] thr_period_late = thr_period_delay_reg[THR_DELAY*PERIOD_W-1-:PERIOD_W];

  // Bucket state per group
  reg [GROUPS*BURST_W-1:0] tokens_reg;
  reg [GROUPS*BURST_W-1:0] burst_reg;
  reg [GROUPS*PERIOD_W-1:0] period_reg;
  reg [GROUPS*PERIOD_W-1:0] timer_reg;

  reg [GROUPS-1:0] throttle_on;
  reg [GROUPS-1:0] token_present;
  reg [GROUPS-1:0] refill;
  reg [GROUPS-1:0] thr_target;
  reg [GROUPS*BURST_W-1:0] tokens_refilled;
  reg [GROUPS*BURST_W-1:0] tokens_taken;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      throttle_on[g] = |period_reg[g*PERIOD_W+:PERIOD_W];
      token_present[g] = |tokens_reg[g*BURST_W+:BURST_W];
      refill[g] = throttle_on[g] && (timer_reg[g*PERIOD_W+:PERIOD_W] == TIMER_LAST);
      thr_target[g] = thr_write_late && (thr_group_late == g[GROUP_W-1:0]);

      // Both outcomes of the order in decide, so its pass picks at the end
      if (refill[g] && (tokens_reg[g*BURST_W+:BURST_W] != burst_reg[g*BURST_W+:BURST_W])) begin
        tokens_refilled[g*BURST_W+:BURST_W] = tokens_reg[g*BURST_W+:BURST_W] + 1'b1;
      end else begin
        tokens_refilled[g*BURST_W+:BURST_W] = tokens_reg[g*BURST_W+:BURST_W];
      end
      if (refill[g]) begin
        tokens_taken[g*BURST_W+:BURST_W] = tokens_reg[g*BURST_W+:BURST_W];
      end else begin
        tokens_taken[g*BURST_W+:BURST_W] = tokens_reg[g*BURST_W+:BURST_W] - 1'b1;
      end
    end
  end

  // Decision
  wire token_ok = |(decide_group_hit_reg & (~throttle_on | token_present));
  wire slot_clear = slot_code == `RISK_REASON_NONE;
  wire order_pass = decide_clean_reg && slot_clear && position_ok && token_ok;
  wire take = decide_valid_reg && decide_checked_reg && order_pass;
  wire [GROUPS-1:0] take_group = {GROUPS{take}} & decide_group_hit_reg & throttle_on;

  assign decide_pass = decide_valid_reg && (!decide_checked_reg || order_pass);

  reg [`RISK_REASON_W-1:0] reason;

  always @(*) begin
    if (!decide_checked_reg) begin
      reason = `RISK_REASON_NONE;
    end else if (decide_format_reg != `RISK_REASON_NONE) begin
      reason = decide_format_reg;
    end else if (!slot_clear) begin
      reason = slot_code;
    end else if (decide_early_reg != `RISK_REASON_NONE) begin
      reason = decide_early_reg;
    end else if (!position_ok) begin
      reason = `RISK_REASON_POSITION;
    end else if (!token_ok) begin
      reason = `RISK_REASON_THROTTLE;
    end else begin
      reason = `RISK_REASON_NONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tokens_reg <= {(GROUPS * BURST_W) {1'b0}};
      burst_reg  <= {(GROUPS * BURST_W) {1'b0}};
      period_reg <= {(GROUPS * PERIOD_W) {1'b0}};
      timer_reg  <= {(GROUPS * PERIOD_W) {1'b0}};
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (thr_target[g]) begin
          tokens_reg[g*BURST_W+:BURST_W] <= thr_burst_late;
          burst_reg[g*BURST_W+:BURST_W] <= thr_burst_late;
          period_reg[g*PERIOD_W+:PERIOD_W] <= thr_period_late;
          timer_reg[g*PERIOD_W+:PERIOD_W] <= thr_period_late;
        end else begin
          if (take_group[g]) begin
            tokens_reg[g*BURST_W+:BURST_W] <= tokens_taken[g*BURST_W+:BURST_W];
          end else begin
            tokens_reg[g*BURST_W+:BURST_W] <= tokens_refilled[g*BURST_W+:BURST_W];
          end
          if (refill[g]) begin
            timer_reg[g*PERIOD_W+:PERIOD_W] <= period_reg[g*PERIOD_W+:PERIOD_W];
          end else if (throttle_on[g]) begin
            timer_reg[g*PERIOD_W+:PERIOD_W] <= timer_reg[g*PERIOD_W+:PERIOD_W] - 1'b1;
          end
        end
      end
    end
  end

  // Outgoing beat
  reg [1:0] port;
  reg [BEAT_W-1:0] beat;

  always @(*) begin
    beat = {BEAT_W{1'b0}};
    if (decide_kind_reg == `RISK_KIND_EXEC) begin
      port = PORT_EXEC;
      beat[`RISK_EXEC_DATA_W-1:0] = decide_beat_reg[`RISK_EXEC_DATA_W-1:0];
      beat[`RISK_FLAG_RELEASE] = rep_release;
      beat[`RISK_FLAG_UNEXPECTED] = rep_unexpected;
      beat[`RISK_FLAG_OVERFILL] = rep_overfill;
      beat[`RISK_FLAG_SATURATED] = saturated;
      beat[`RISK_FLAG_MALFORMED] = decide_malformed_reg;
    end else if (decide_pass) begin
      port = PORT_ORDER;
      beat = decide_beat_reg;
    end else begin
      port = PORT_REJECT;
      beat[`RISK_REJECT_TAG] = decide_beat_reg[`RISK_ORDER_TAG];
      beat[`RISK_REJECT_SLOT] = decide_beat_reg[`RISK_ORDER_SLOT];
      beat[`RISK_REJECT_OP] = decide_beat_reg[`RISK_ORDER_OP];
      beat[`RISK_REJECT_GROUP] = decide_beat_reg[`RISK_ORDER_GROUP];
      beat[`RISK_REJECT_REASON] = reason;
    end
  end

  // Decision and event registers
  reg dec_valid_reg;
  reg [1:0] dec_port_reg;
  reg [BEAT_W-1:0] dec_data_reg;
  reg ev_valid_reg;
  reg [`RISK_KIND_W-1:0] ev_kind_reg;
  reg [`RISK_OP_W-1:0] ev_op_reg;
  reg [GROUP_W-1:0] ev_group_reg;
  reg ev_pass_reg;
  reg [`RISK_REASON_W-1:0] ev_reason_reg;
  reg ev_release_reg;
  reg ev_unexpected_reg;
  reg ev_overfill_reg;
  reg ev_saturated_reg;

  wire decide_exec = decide_kind_reg == `RISK_KIND_EXEC;
  wire decide_adjust = decide_kind_reg == `RISK_KIND_ADJUST;

  always @(posedge clk) begin
    if (rst) begin
      dec_valid_reg <= 1'b0;
      dec_port_reg <= PORT_ORDER;
      ev_valid_reg <= 1'b0;
      ev_kind_reg <= `RISK_KIND_ORDER;
      ev_op_reg <= {`RISK_OP_W{1'b0}};
      ev_group_reg <= {GROUP_W{1'b0}};
      ev_pass_reg <= 1'b0;
      ev_reason_reg <= `RISK_REASON_NONE;
      ev_release_reg <= 1'b0;
      ev_unexpected_reg <= 1'b0;
      ev_overfill_reg <= 1'b0;
      ev_saturated_reg <= 1'b0;
    end else begin
      dec_valid_reg <= decide_valid_reg && !decide_adjust;
      dec_port_reg <= port;
      ev_valid_reg <= decide_valid_reg;
      ev_kind_reg <= decide_kind_reg;
      ev_op_reg <= decide_op_reg;
      ev_group_reg <= decide_group_reg;
      ev_pass_reg <= decide_pass;
      ev_reason_reg <= reason;
      ev_release_reg <= decide_exec && rep_release;
      ev_unexpected_reg <= decide_exec && rep_unexpected;
      ev_overfill_reg <= decide_exec && rep_overfill;
      ev_saturated_reg <= (decide_exec || decide_adjust) && saturated;
    end
  end

  always @(posedge clk) begin
    dec_data_reg <= beat;
  end

  assign dec_valid = dec_valid_reg;
  assign dec_port = dec_port_reg;
  assign dec_data = dec_data_reg;
  assign ev_valid = ev_valid_reg;
  assign ev_kind = ev_kind_reg;
  assign ev_op = ev_op_reg;
  assign ev_group = ev_group_reg;
  assign ev_pass = ev_pass_reg;
  assign ev_reason = ev_reason_reg;
  assign ev_release = ev_release_reg;
  assign ev_unexpected = ev_unexpected_reg;
  assign ev_overfill = ev_overfill_reg;
  assign ev_saturated = ev_saturated_reg;

endmodule
