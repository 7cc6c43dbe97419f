// Port rules and end-to-end invariants of the risk gate
`include "adm_risk_defs.vh"

module adm_risk_top_checker #(
    parameter GROUPS  = 16,
    parameter SLOTS   = 1024,
    parameter SLOT_W  = $clog2(SLOTS),
    parameter INDEXES = 1 << $clog2(GROUPS * `RISK_EXPIRATIONS)
) (
    input logic clk,
    input logic rst,
    input logic s_axis_order_tvalid,
    input logic s_axis_order_tready,
    input logic [`RISK_ORDER_DATA_W-1:0] s_axis_order_tdata,
    input logic m_axis_order_tvalid,
    input logic m_axis_order_tready,
    input logic [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata,
    input logic m_axis_reject_tvalid,
    input logic m_axis_reject_tready,
    input logic [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata,
    input logic s_axis_exec_tvalid,
    input logic s_axis_exec_tready,
    input logic [`RISK_EXEC_DATA_W-1:0] s_axis_exec_tdata,
    input logic m_axis_exec_tvalid,
    input logic m_axis_exec_tready,
    input logic [`RISK_EXEC_DATA_W-1:0] m_axis_exec_tdata,
    input logic s_axis_ref_tready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`RISK_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic irq,
    input logic adj_accept,
    input logic [`RISK_CFG_W-1:0] cfg_data,
    input logic dec_valid,
    input logic [1:0] dec_port,
    input logic [`RISK_ORDER_DATA_W-1:0] dec_data,
    input logic slot_write_en,
    input logic [SLOT_W-1:0] slot_write_slot,
    input logic [`RISK_REC_W:0] slot_write_record,
    input logic [`RISK_POS_W-1:0] entry_position[INDEXES],
    input logic [`RISK_OPEN_W-1:0] entry_buy[INDEXES],
    input logic [`RISK_OPEN_W-1:0] entry_sell[INDEXES],
    input logic rd_valid,
    input logic [`RISK_KIND_W-1:0] rd_kind,
    input logic [`RISK_ORDER_DATA_W-1:0] rd_beat,
    input logic [`RISK_OP_W-1:0] rd_op,
    input logic [`RISK_EXEC_W-1:0] rd_exec_type,
    input logic rd_done,
    input logic [SLOT_W-1:0] rd_slot,
    input logic [`RISK_GROUP_FIELD_W-1:0] rd_group,
    input logic [`RISK_INSTR_W-1:0] rd_instr,
    input logic rd_side,
    input logic [`RISK_QTY_W-1:0] rd_qty,
    input logic decide_pass,
    input logic [`RISK_SLOT_W-1:0] pre0_state,
    input logic pre0_pend,
    input logic [`RISK_QTY_W-1:0] pre0_leaves,
    input logic [`RISK_QTY_W-1:0] pre0_pending_qty,
    input logic pre0_fits,
    input logic [`RISK_SLOT_W-1:0] pre1_state,
    input logic pre1_pend,
    input logic [`RISK_QTY_W-1:0] pre1_leaves,
    input logic [`RISK_QTY_W-1:0] pre1_pending_qty,
    input logic pre1_fits,
    input logic leg_order,
    input logic leg_report,
    input logic leg_adjust,
    input logic leg_valid,
    input logic leg_two,
    input logic leg0_buy,
    input logic [$clog2(INDEXES)-1:0] leg_index0,
    input logic [$clog2(INDEXES)-1:0] leg_index1
);

  default clocking cb @(posedge clk);
  endclocking

  // Quiet in reset
  a_quiet_in_reset :
  assert property (rst |-> !s_axis_order_tready && !s_axis_exec_tready && !s_axis_ref_tready
      && !m_axis_order_tvalid && !m_axis_reject_tvalid && !m_axis_exec_tvalid
      && !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
      && !s_axil_rvalid && !irq);

  // Reference feed never stalled
  a_ref_ready :
  assert property (!rst |-> s_axis_ref_tready);

  // One transaction per cycle at the intake
  a_one_intake :
  assert property (disable iff (rst)
      !(s_axis_order_tvalid && s_axis_order_tready && s_axis_exec_tvalid && s_axis_exec_tready));

  // Output beats held while stalled
  a_order_held :
  assert property (disable iff (rst)
      m_axis_order_tvalid && !m_axis_order_tready |=> m_axis_order_tvalid
      && $stable(
      m_axis_order_tdata
  ));

  a_reject_held :
  assert property (disable iff (rst)
      m_axis_reject_tvalid && !m_axis_reject_tready |=> m_axis_reject_tvalid
      && $stable(
      m_axis_reject_tdata
  ));

  a_exec_held :
  assert property (disable iff (rst)
      m_axis_exec_tvalid && !m_axis_exec_tready |=> m_axis_exec_tvalid
      && $stable(
      m_axis_exec_tdata
  ));

  // Reject beats carry a reason and zero reserved bits
  a_reject_reason :
  assert property (disable iff (rst)
      m_axis_reject_tvalid |-> m_axis_reject_tdata[`RISK_REJECT_REASON] !=
  `RISK_REASON_NONE
  && m_axis_reject_tdata[`RISK_REJECT_REASON] <
  `RISK_REASONS
  && m_axis_reject_tdata[43:42] == 2'b00 && m_axis_reject_tdata[47] == 1'b0 &&
      m_axis_reject_tdata[55:52] == 4'h0 && m_axis_reject_tdata[63:61] == 3'b000);

  // AXI4-Lite responses held until taken
  a_b_held :
  assert property (disable iff (rst) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (disable iff (rst) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // End-to-end invariants. The disable uses the reset the flops saw at the
  // last edge too, because a one-cycle reset has fallen by the sample point.
  localparam STAGES = 5;
  localparam ENTRIES = GROUPS * `RISK_EXPIRATIONS;
  localparam FULL_W = `RISK_REC_W + 1;
  localparam IN_USE = `RISK_REC_W;
  localparam QTY_W = `RISK_QTY_W;
  localparam OPEN_W = `RISK_OPEN_W;
  localparam POS_W = `RISK_POS_W;
  localparam CMP_W = `RISK_CMP_W;

  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  `include "checkers/adm_risk_records.svh"

  function automatic logic [`RISK_SLOT_W-1:0] record_state(input logic [FULL_W-1:0] record);
    if (!record[IN_USE]) begin
      record_state = `RISK_SLOT_FREE;
    end else if (record[`RISK_REC_CLOSING]) begin
      record_state = `RISK_SLOT_CLOSING;
    end else begin
      record_state = `RISK_SLOT_OPEN;
    end
  endfunction

  function automatic logic signed [CMP_W-1:0] worst_case(
      input logic bought, input logic [POS_W-1:0] position, input logic [OPEN_W-1:0] buy_open,
      input logic [OPEN_W-1:0] sell_open);
    if (bought) begin
      worst_case = CMP_W'(signed'(position)) + CMP_W'(buy_open);
    end else begin
      worst_case = CMP_W'(sell_open) - CMP_W'(signed'(position));
    end
  endfunction

  // Transactions accepted at the last five edges, newest first
  wire order_take = s_axis_order_tvalid && s_axis_order_tready;
  wire exec_take = s_axis_exec_tvalid && s_axis_exec_tready;

  logic [STAGES-1:0] stage_valid_reg;
  logic [`RISK_KIND_W-1:0] stage_kind_reg[STAGES];
  logic [`RISK_ORDER_DATA_W-1:0] stage_beat_reg[STAGES];

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= '0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], order_take || exec_take || adj_accept};
    end
    stage_kind_reg[0] <= adj_accept ? `RISK_KIND_ADJUST :
        order_take ? `RISK_KIND_ORDER : `RISK_KIND_EXEC;
    stage_beat_reg[0] <= order_take ? s_axis_order_tdata :
        {{(`RISK_ORDER_DATA_W - `RISK_EXEC_DATA_W) {1'b0}}, s_axis_exec_tdata};
    for (int k = 1; k < STAGES; k++) begin
      stage_kind_reg[k] <= stage_kind_reg[k-1];
      stage_beat_reg[k] <= stage_beat_reg[k-1];
    end
  end

  // The transaction whose decision and slot write are due now
  wire [`RISK_ORDER_DATA_W-1:0] beat = stage_beat_reg[STAGES-1];
  wire is_order = stage_valid_reg[STAGES-1] && (stage_kind_reg[STAGES-1] == `RISK_KIND_ORDER);
  wire is_exec = stage_valid_reg[STAGES-1] && (stage_kind_reg[STAGES-1] == `RISK_KIND_EXEC);

  wire [`RISK_OP_W-1:0] op = beat[`RISK_ORDER_OP];
  wire [`RISK_EXEC_W-1:0] exec_type = beat[`RISK_EXEC_TYPE];
  wire [`RISK_GROUP_FIELD_W-1:0] group = is_order ? beat[`RISK_ORDER_GROUP] :
      beat[`RISK_EXEC_GROUP];
  wire [`RISK_INSTR_W-1:0] instr = beat[`RISK_ORDER_INSTR];
  wire side = beat[`RISK_ORDER_SIDE];
  wire [`RISK_SLOT_FIELD_W-1:0] slot_field = is_order ? beat[`RISK_ORDER_SLOT] :
      beat[`RISK_EXEC_SLOT];
  wire [SLOT_W-1:0] slot = slot_field[SLOT_W-1:0];

  wire in_range = (int'(group) < GROUPS) && (instr <= `RISK_INSTR_MAX) &&
      (int'(slot_field) < SLOTS);
  wire order_checked = is_order && ((op == `RISK_OP_NEW) || (op == `RISK_OP_REPLACE)) &&
      in_range && (beat[`RISK_ORDER_QTY] != '0);
  wire order_new = order_checked && (op == `RISK_OP_NEW);
  wire order_replace = order_checked && (op == `RISK_OP_REPLACE);
  wire report = is_exec && in_range;
  wire passed = dec_valid && (dec_port == 2'd0);
  wire answer = (exec_type == `RISK_EXEC_REPLACED) || (exec_type == `RISK_EXEC_REJECTED);
  wire ending = (exec_type == `RISK_EXEC_OUT) ||
      ((exec_type == `RISK_EXEC_FILL) && beat[`RISK_EXEC_DONE]);

  // Every order and report reaches one FIFO five edges after acceptance
  a_decision_per_take :
  assert property (disable iff (rst || rst_sampled) dec_valid == (is_order || is_exec));
  a_order_port :
  assert property (disable iff (rst || rst_sampled) is_order |-> dec_port != 2'd2);
  a_passed_beat :
  assert property (disable iff (rst || rst_sampled)
      is_order && (dec_port == 2'd0) |-> dec_data == beat);
  a_reject_beat :
  assert property (disable iff (rst || rst_sampled)
      is_order && (dec_port == 2'd1) |->
      (dec_data[`RISK_REJECT_TAG] == beat[`RISK_ORDER_TAG]) &&
      (dec_data[`RISK_REJECT_SLOT] == beat[`RISK_ORDER_SLOT]) &&
      (dec_data[`RISK_REJECT_OP] == beat[`RISK_ORDER_OP]) &&
      (dec_data[`RISK_REJECT_GROUP] == beat[`RISK_ORDER_GROUP]) &&
      (dec_data[`RISK_REJECT_REASON] != `RISK_REASON_NONE) &&
      (dec_data[43:42] == 2'b00) && (dec_data[47] == 1'b0) &&
      (dec_data[55:52] == 4'h0) && (dec_data[63:61] == 3'b000));
  a_exec_beat :
  assert property (disable iff (rst || rst_sampled)
      is_exec |-> (dec_port == 2'd2) &&
      (dec_data[`RISK_EXEC_DATA_W-1:32] == beat[`RISK_EXEC_DATA_W-1:32]) &&
      (dec_data[26:0] == beat[26:0]));

  // Slot records as written, and the sums of their reservations per leg
  logic [FULL_W-1:0] table_reg[SLOTS];
  logic [OPEN_W-1:0] buy_sum_reg[ENTRIES];
  logic [OPEN_W-1:0] sell_sum_reg[ENTRIES];
  logic [OPEN_W-1:0] buy_sum_next[ENTRIES];
  logic [OPEN_W-1:0] sell_sum_next[ENTRIES];

  wire [FULL_W-1:0] old_record = table_reg[slot_write_slot];
  wire [FULL_W-1:0] new_record = slot_write_record;
  wire [`RISK_SLOT_W-1:0] state_before = record_state(old_record);
  wire [`RISK_SLOT_W-1:0] state_after = record_state(new_record);
  wire fits = old_record[IN_USE] && (old_record[`RISK_REC_GROUP] == group) &&
      (old_record[`RISK_REC_INSTR] == instr) && (old_record[`RISK_REC_SIDE] == side);

  // Take the old record's reservation off its legs and put the new one on
  legs_t old_legs;
  legs_t new_legs;
  int old_base;
  int new_base;
  logic [OPEN_W-1:0] old_amount;
  logic [OPEN_W-1:0] new_amount;

  always_comb begin
    old_legs   = instrument_legs(old_record[`RISK_REC_INSTR]);
    new_legs   = instrument_legs(new_record[`RISK_REC_INSTR]);
    old_base   = int'(old_record[`RISK_REC_GROUP]) * `RISK_EXPIRATIONS;
    new_base   = int'(new_record[`RISK_REC_GROUP]) * `RISK_EXPIRATIONS;
    old_amount = -OPEN_W'(reservation(old_record));
    new_amount = OPEN_W'(reservation(new_record));
    for (int e = 0; e < ENTRIES; e++) begin
      buy_sum_next[e]  = buy_sum_reg[e];
      sell_sum_next[e] = sell_sum_reg[e];
    end
    if (slot_write_en && old_record[IN_USE] && (int'(old_record[`RISK_REC_GROUP]) < GROUPS)) begin
      if (old_record[`RISK_REC_SIDE] == `RISK_SIDE_BUY) begin
        buy_sum_next[old_base+old_legs.front] = buy_sum_next[old_base+old_legs.front] + old_amount;
        if (old_legs.two) begin
          sell_sum_next[old_base+old_legs.back] = sell_sum_next[old_base+old_legs.back] +
              old_amount;
        end
      end else begin
        sell_sum_next[old_base+old_legs.front] = sell_sum_next[old_base+old_legs.front] +
            old_amount;
        if (old_legs.two) begin
          buy_sum_next[old_base+old_legs.back] = buy_sum_next[old_base+old_legs.back] + old_amount;
        end
      end
    end
    if (slot_write_en && new_record[IN_USE] && (int'(new_record[`RISK_REC_GROUP]) < GROUPS)) begin
      if (new_record[`RISK_REC_SIDE] == `RISK_SIDE_BUY) begin
        buy_sum_next[new_base+new_legs.front] = buy_sum_next[new_base+new_legs.front] + new_amount;
        if (new_legs.two) begin
          sell_sum_next[new_base+new_legs.back] = sell_sum_next[new_base+new_legs.back] +
              new_amount;
        end
      end else begin
        sell_sum_next[new_base+new_legs.front] = sell_sum_next[new_base+new_legs.front] +
            new_amount;
        if (new_legs.two) begin
          buy_sum_next[new_base+new_legs.back] = buy_sum_next[new_base+new_legs.back] + new_amount;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) begin
        table_reg[s] <= '0;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        buy_sum_reg[e]  <= '0;
        sell_sum_reg[e] <= '0;
      end
    end else begin
      if (slot_write_en) begin
        table_reg[slot_write_slot] <= slot_write_record;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        buy_sum_reg[e]  <= buy_sum_next[e];
        sell_sum_reg[e] <= sell_sum_next[e];
      end
    end
  end

  // The flops already hold the transaction in the slot write register
  logic reservations_match;
  always_comb begin
    reservations_match = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if ((entry_buy[e] != buy_sum_next[e]) || (entry_sell[e] != sell_sum_next[e])) begin
        reservations_match = 1'b0;
      end
    end
  end

  a_open_quantities_reserved :
  assert property (disable iff (rst || rst_sampled) reservations_match);

  // A slot opens only by a NEW, closes only from a pending replace, and
  // leaves CLOSING only on the answer
  a_slot_write_per_take :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en == (report || ((order_new || order_replace) && passed)));
  a_slot_write_slot :
  assert property (disable iff (rst || rst_sampled) slot_write_en |-> slot_write_slot == slot);
  a_slot_closing_pending :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && new_record[`RISK_REC_CLOSING] |->
      new_record[IN_USE] && new_record[`RISK_REC_PEND]);
  a_slot_new_on_free :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && order_new |->
      (state_before == `RISK_SLOT_FREE) && (state_after == `RISK_SLOT_OPEN) &&
      !new_record[`RISK_REC_PEND] && (new_record[`RISK_REC_GROUP] == group) &&
      (new_record[`RISK_REC_INSTR] == instr) && (new_record[`RISK_REC_SIDE] == side));
  a_slot_replace_on_open :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && order_replace |->
      (state_before == `RISK_SLOT_OPEN) && fits && !old_record[`RISK_REC_PEND] &&
      (state_after == `RISK_SLOT_OPEN) && new_record[`RISK_REC_PEND]);
  a_slot_opened_by_new :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && (state_before == `RISK_SLOT_FREE) && (state_after != `RISK_SLOT_FREE) |->
      order_new);
  a_slot_closed_on_end :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && (state_before != `RISK_SLOT_CLOSING) &&
      (state_after == `RISK_SLOT_CLOSING) |->
      report && fits && ending && (state_before == `RISK_SLOT_OPEN) &&
      old_record[`RISK_REC_PEND]);
  a_slot_closing_left_on_answer :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && (state_before == `RISK_SLOT_CLOSING) &&
      (state_after != `RISK_SLOT_CLOSING) |->
      report && fits && answer && (state_after == `RISK_SLOT_FREE));
  a_slot_freed_on_end :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && (state_before == `RISK_SLOT_OPEN) && (state_after == `RISK_SLOT_FREE) |->
      report && fits && ending && !old_record[`RISK_REC_PEND]);

  // The read-stage bus carries the accepted transactions
  wire [`RISK_ORDER_DATA_W-1:0] read_beat = stage_beat_reg[0];
  wire read_order = stage_valid_reg[0] && (stage_kind_reg[0] == `RISK_KIND_ORDER);
  wire read_exec = stage_valid_reg[0] && (stage_kind_reg[0] == `RISK_KIND_EXEC);
  wire [`RISK_SLOT_FIELD_W-1:0] read_slot_field = read_order ? read_beat[`RISK_ORDER_SLOT] :
      read_beat[`RISK_EXEC_SLOT];

  a_read_bus :
  assert property (disable iff (rst || rst_sampled)
      (rd_valid == stage_valid_reg[0]) && (!rd_valid || (rd_kind == stage_kind_reg[0])));
  a_read_fields :
  assert property (disable iff (rst || rst_sampled)
      read_order || read_exec |->
      (rd_beat[`RISK_EXEC_DATA_W-1:0] == read_beat[`RISK_EXEC_DATA_W-1:0]) &&
      (rd_slot == read_slot_field[SLOT_W-1:0]) && (rd_instr == read_beat[`RISK_ORDER_INSTR]) &&
      (rd_side == read_beat[`RISK_ORDER_SIDE]) &&
      (rd_group == (read_order ? read_beat[`RISK_ORDER_GROUP] : read_beat[`RISK_EXEC_GROUP])) &&
      (rd_qty == (read_order ? read_beat[`RISK_ORDER_QTY] : read_beat[`RISK_EXEC_QTY])));
  a_read_order :
  assert property (disable iff (rst || rst_sampled)
      read_order |-> (rd_beat == read_beat) && (rd_op == read_beat[`RISK_ORDER_OP]));
  a_read_exec :
  assert property (disable iff (rst || rst_sampled)
      read_exec |-> (rd_exec_type == read_beat[`RISK_EXEC_TYPE]) &&
      (rd_done == read_beat[`RISK_EXEC_DONE]));

  // The transaction in decide
  wire [`RISK_ORDER_DATA_W-1:0] decide_beat = stage_beat_reg[STAGES-2];
  wire decide_order = stage_valid_reg[STAGES-2] && (stage_kind_reg[STAGES-2] == `RISK_KIND_ORDER);
  wire decide_exec = stage_valid_reg[STAGES-2] && (stage_kind_reg[STAGES-2] == `RISK_KIND_EXEC);
  wire decide_adjust = stage_valid_reg[STAGES-2] && (stage_kind_reg[STAGES-2] == `RISK_KIND_ADJUST);
  wire [`RISK_OP_W-1:0] decide_op = decide_beat[`RISK_ORDER_OP];
  wire [`RISK_GROUP_FIELD_W-1:0] decide_group = decide_order ? decide_beat[`RISK_ORDER_GROUP] :
      decide_beat[`RISK_EXEC_GROUP];
  wire [`RISK_SLOT_FIELD_W-1:0] decide_slot_field = decide_order ?
      decide_beat[`RISK_ORDER_SLOT] : decide_beat[`RISK_EXEC_SLOT];
  wire [SLOT_W-1:0] decide_slot = decide_slot_field[SLOT_W-1:0];
  wire decide_in_range = (int'(decide_group) < GROUPS) &&
      (decide_beat[`RISK_ORDER_INSTR] <= `RISK_INSTR_MAX) && (int'(decide_slot_field) < SLOTS);
  wire decide_checked = decide_order && decide_in_range &&
      ((decide_op == `RISK_OP_NEW) || (decide_op == `RISK_OP_REPLACE)) &&
      (decide_beat[`RISK_ORDER_QTY] != '0);
  wire decide_report = decide_exec && decide_in_range;

  // The exposure decide stage works on the legs of that transaction
  legs_t decide_legs;
  int decide_base;
  always_comb begin
    decide_legs = instrument_legs(decide_beat[`RISK_ORDER_INSTR]);
    decide_base = int'(decide_group) * `RISK_EXPIRATIONS;
  end

  a_leg_kind :
  assert property (disable iff (rst || rst_sampled)
      (leg_order == decide_checked) && (leg_report == decide_report) &&
      (leg_adjust == decide_adjust) &&
      (leg_valid == (decide_checked || decide_report || decide_adjust)) &&
      (leg_two == ((decide_checked || decide_report) && decide_legs.two)));
  a_leg_index :
  assert property (disable iff (rst || rst_sampled)
      decide_checked || decide_report |->
      (int'(leg_index0) == decide_base + int'(decide_legs.front)) &&
      (leg0_buy == (decide_beat[`RISK_ORDER_SIDE] == `RISK_SIDE_BUY)) &&
      (!decide_legs.two || (int'(leg_index1) == decide_base + int'(decide_legs.back))));

  // The record the slot decide starts from is the record as every earlier
  // transaction left it. The pass of the transaction ahead picks between
  // the two that prepare offers.
  logic [`RISK_SLOT_W-1:0] seen_state_reg;
  logic seen_pend_reg;
  logic [QTY_W-1:0] seen_leaves_reg;
  logic [QTY_W-1:0] seen_pending_qty_reg;
  logic seen_fits_reg;

  always_ff @(posedge clk) begin
    seen_state_reg <= decide_pass ? pre1_state : pre0_state;
    seen_pend_reg <= decide_pass ? pre1_pend : pre0_pend;
    seen_leaves_reg <= decide_pass ? pre1_leaves : pre0_leaves;
    seen_pending_qty_reg <= decide_pass ? pre1_pending_qty : pre0_pending_qty;
    seen_fits_reg <= decide_pass ? pre1_fits : pre0_fits;
  end

  wire [FULL_W-1:0] decide_record = (slot_write_en && (slot_write_slot == decide_slot)) ?
      slot_write_record : table_reg[decide_slot];
  wire decide_fits = decide_record[IN_USE] && (decide_record[`RISK_REC_GROUP] == decide_group) &&
      (decide_record[`RISK_REC_INSTR] == decide_beat[`RISK_ORDER_INSTR]) &&
      (decide_record[`RISK_REC_SIDE] == decide_beat[`RISK_ORDER_SIDE]);

  a_slot_record_forwarded :
  assert property (disable iff (rst || rst_sampled)
      decide_checked || decide_report |->
      (seen_state_reg == record_state(
      decide_record
  )) && (seen_pend_reg == decide_record[`RISK_REC_PEND]) &&
      (seen_leaves_reg == decide_record[`RISK_REC_LEAVES]) &&
      (seen_pending_qty_reg == decide_record[`RISK_REC_PENDING_QTY]) &&
      (seen_fits_reg == decide_fits));

  // A passed order that raises its slot's reservation leaves every leg
  // within the limits it was checked against, read four cycles earlier
  legs_t order_legs;
  int leg_base;
  logic front_bought;
  logic signed [CMP_W-1:0] front_worst;
  logic signed [CMP_W-1:0] back_worst;

  always_comb begin
    order_legs = instrument_legs(instr);
    leg_base = order_checked ? int'(group) * `RISK_EXPIRATIONS : 0;
    front_bought = side == `RISK_SIDE_BUY;
    front_worst = worst_case(
      front_bought,
      entry_position[leg_base+order_legs.front],
      entry_buy[leg_base+order_legs.front],
      entry_sell[leg_base+order_legs.front]
    );
    back_worst = worst_case(
      !front_bought,
      entry_position[leg_base+order_legs.back],
      entry_buy[leg_base+order_legs.back],
      entry_sell[leg_base+order_legs.back]
    );
  end

  logic [`RISK_LIMIT_W-1:0] long_history_reg [4];
  logic [`RISK_LIMIT_W-1:0] short_history_reg[4];

  always_ff @(posedge clk) begin
    long_history_reg[0]  <= cfg_data[`RISK_CFG_LONG];
    short_history_reg[0] <= cfg_data[`RISK_CFG_SHORT];
    for (int k = 1; k < 4; k++) begin
      long_history_reg[k]  <= long_history_reg[k-1];
      short_history_reg[k] <= short_history_reg[k-1];
    end
  end

  wire raises = reservation(new_record) > reservation(old_record);
  wire [`RISK_LIMIT_W-1:0] long_limit = long_history_reg[3];
  wire [`RISK_LIMIT_W-1:0] short_limit = short_history_reg[3];
  wire signed [CMP_W-1:0] front_limit = CMP_W'(front_bought ? long_limit : short_limit);
  wire signed [CMP_W-1:0] back_limit = CMP_W'(front_bought ? short_limit : long_limit);

  a_passed_within_limit :
  assert property (disable iff (rst || rst_sampled)
      slot_write_en && passed && (order_new || order_replace) && raises |->
      (front_worst <= front_limit) && (!order_legs.two || (back_worst <= back_limit)));

endmodule


bind adm_risk_top adm_risk_top_checker #(
    .GROUPS(GROUPS),
    .SLOTS (SLOTS)
) u_top_checker (
    .clk(clk),
    .rst(rst),
    .s_axis_order_tvalid(s_axis_order_tvalid),
    .s_axis_order_tready(s_axis_order_tready),
    .s_axis_order_tdata(s_axis_order_tdata),
    .m_axis_order_tvalid(m_axis_order_tvalid),
    .m_axis_order_tready(m_axis_order_tready),
    .m_axis_order_tdata(m_axis_order_tdata),
    .m_axis_reject_tvalid(m_axis_reject_tvalid),
    .m_axis_reject_tready(m_axis_reject_tready),
    .m_axis_reject_tdata(m_axis_reject_tdata),
    .s_axis_exec_tvalid(s_axis_exec_tvalid),
    .s_axis_exec_tready(s_axis_exec_tready),
    .s_axis_exec_tdata(s_axis_exec_tdata),
    .m_axis_exec_tvalid(m_axis_exec_tvalid),
    .m_axis_exec_tready(m_axis_exec_tready),
    .m_axis_exec_tdata(m_axis_exec_tdata),
    .s_axis_ref_tready(s_axis_ref_tready),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .adj_accept(adj_accept),
    .cfg_data(cfg_data),
    .dec_valid(dec_valid),
    .dec_port(dec_port),
    .dec_data(dec_data),
    .slot_write_en(u_slots.write_en_reg),
    .slot_write_slot(u_slots.write_slot_reg),
    .slot_write_record(u_slots.write_record_reg),
    .entry_position(u_exposure.entry_position),
    .entry_buy(u_exposure.entry_buy),
    .entry_sell(u_exposure.entry_sell),
    .rd_valid(rd_valid),
    .rd_kind(rd_kind),
    .rd_beat(rd_beat),
    .rd_op(rd_op),
    .rd_exec_type(rd_exec_type),
    .rd_done(rd_done),
    .rd_slot(rd_slot),
    .rd_group(rd_group),
    .rd_instr(rd_instr),
    .rd_side(rd_side),
    .rd_qty(rd_qty),
    .decide_pass(decide_pass),
    .pre0_state(pre0_state),
    .pre0_pend(pre0_pend),
    .pre0_leaves(pre0_leaves),
    .pre0_pending_qty(pre0_pending_qty),
    .pre0_fits(pre0_fits),
    .pre1_state(pre1_state),
    .pre1_pend(pre1_pend),
    .pre1_leaves(pre1_leaves),
    .pre1_pending_qty(pre1_pending_qty),
    .pre1_fits(pre1_fits),
    .leg_order(u_exposure.decide_order_reg),
    .leg_report(u_exposure.decide_report_reg),
    .leg_adjust(u_exposure.decide_adjust_reg),
    .leg_valid(u_exposure.decide_legs_reg),
    .leg_two(u_exposure.decide_two_reg),
    .leg0_buy(u_exposure.decide_leg0_buy_reg),
    .leg_index0(u_exposure.decide_index0_reg),
    .leg_index1(u_exposure.decide_index1_reg)
);
