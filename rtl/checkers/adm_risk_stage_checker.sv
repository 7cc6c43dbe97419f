// Stage registers of the gate against each other and against the state they came from
`include "adm_risk_defs.vh"

module adm_risk_stage_checker #(
    parameter GROUPS   = 16,
    parameter SLOTS    = 1024,
    parameter SLOT_W   = $clog2(SLOTS),
    parameter INDEX_W  = $clog2(GROUPS * `RISK_EXPIRATIONS),
    parameter INDEXES  = 1 << INDEX_W,
    parameter FULL_W   = `RISK_REC_W + 1,
    parameter FIELDS_W = `RISK_GROUP_FIELD_W + `RISK_INSTR_W + 1,
    parameter LEG_W    = `RISK_POS_W + 2 * `RISK_OPEN_W,
    parameter DELTA_W  = `RISK_ADJ_W + 1,
    parameter OPEN_DELTA_W = `RISK_QTY_W + 1
) (
    input logic clk,
    input logic rst,
    input logic [`RISK_CFG_W-1:0] cfg_data,

    // Read stage
    input logic rd_valid,
    input logic [`RISK_KIND_W-1:0] rd_kind,
    input logic [`RISK_OP_W-1:0] rd_op,
    input logic [`RISK_REASON_W-1:0] rd_format,
    input logic rd_malformed,
    input logic [`RISK_GROUP_FIELD_W-1:0] rd_group,
    input logic [`RISK_INSTR_W-1:0] rd_instr,
    input logic rd_side,
    input logic rd_two_legs,
    input logic [`RISK_EXP_W-1:0] rd_leg0_exp,
    input logic [`RISK_EXP_W-1:0] rd_leg1_exp,
    input logic rd_leg0_buy,

    // Check unit
    input logic c_fetch_valid,
    input logic [`RISK_KIND_W-1:0] c_fetch_kind,
    input logic c_fetch_checked,
    input logic c_prepare_valid,
    input logic [`RISK_KIND_W-1:0] c_prepare_kind,
    input logic c_prepare_checked,
    input logic c_decide_valid,
    input logic [`RISK_KIND_W-1:0] c_decide_kind,
    input logic c_decide_checked,

    // Slot unit, fetch
    input logic s_fetch_valid,
    input logic s_fetch_order,
    input logic s_fetch_report,
    input logic s_fetch_malformed,
    input logic s_fetch_touch,
    input logic [`RISK_OP_W-1:0] s_fetch_op,
    input logic [`RISK_QTY_W-1:0] s_fetch_qty,
    input logic [`RISK_EXEC_W-1:0] s_fetch_exec_type,
    input logic s_fetch_done,
    input logic [FIELDS_W-1:0] s_fetch_fields,
    input logic [SLOT_W-1:0] s_fetch_slot,
    input logic s_fetch_in_use,
    input logic s_fetch_old_hit,
    input logic [FULL_W-1:0] s_fetch_old_record,
    input logic [`RISK_REC_W-1:0] s_ram_rd_data,

    // Slot unit, prepare
    input logic s_prepare_valid,
    input logic s_prepare_order,
    input logic s_prepare_report,
    input logic s_prepare_malformed,
    input logic s_prepare_touch,
    input logic [`RISK_OP_W-1:0] s_prepare_op,
    input logic [`RISK_QTY_W-1:0] s_prepare_qty,
    input logic [`RISK_EXEC_W-1:0] s_prepare_exec_type,
    input logic s_prepare_done,
    input logic [FIELDS_W-1:0] s_prepare_fields,
    input logic [SLOT_W-1:0] s_prepare_slot,
    input logic [FULL_W-1:0] s_prepare_base,
    input logic s_prepare_base_fits,
    input logic s_prepare_forward0,
    input logic s_prepare_forward1,
    input logic s_prepare_ahead_match0,
    input logic s_prepare_ahead_match1,

    // Slot unit, decide and write
    input logic s_decide_valid,
    input logic s_decide_touch,
    input logic s_decide_report,
    input logic [SLOT_W-1:0] s_decide_slot,
    input logic [FULL_W-1:0] s_decide_after0,
    input logic [FULL_W-1:0] s_decide_after1,
    input logic [`RISK_REASON_W-1:0] s_decide_code0,
    input logic [`RISK_REASON_W-1:0] s_decide_code1,
    input logic [2:0] s_decide_flags0,
    input logic [2:0] s_decide_flags1,
    input logic [FULL_W-1:0] s_decide_after,
    input logic s_ahead_pass,
    input logic [`RISK_REASON_W-1:0] slot_code,
    input logic s_write_en,
    input logic [SLOT_W-1:0] s_write_slot,
    input logic [FULL_W-1:0] s_write_record,
    input logic [SLOTS-1:0] s_slot_in_use,

    // Exposure unit, fetch
    input logic e_fetch_order,
    input logic e_fetch_report,
    input logic e_fetch_replace,
    input logic e_fetch_legs,
    input logic e_fetch_adjust,
    input logic [`RISK_QTY_W-1:0] e_fetch_qty,
    input logic [`RISK_EXEC_W-1:0] e_fetch_exec_type,
    input logic e_fetch_done,
    input logic e_fetch_two,
    input logic [INDEX_W-1:0] e_fetch_index0,
    input logic [INDEX_W-1:0] e_fetch_index1,
    input logic e_fetch_leg0_buy,
    input logic [`RISK_LIMIT_W-1:0] e_fetch_long,
    input logic [`RISK_LIMIT_W-1:0] e_fetch_short,

    // Exposure unit, prepare
    input logic e_prepare_order,
    input logic e_prepare_report,
    input logic e_prepare_replace,
    input logic e_prepare_legs,
    input logic e_prepare_adjust,
    input logic [`RISK_QTY_W-1:0] e_prepare_qty,
    input logic [`RISK_EXEC_W-1:0] e_prepare_exec_type,
    input logic e_prepare_done,
    input logic e_prepare_two,
    input logic [INDEX_W-1:0] e_prepare_index0,
    input logic [INDEX_W-1:0] e_prepare_index1,
    input logic e_prepare_leg0_buy,
    input logic [`RISK_CMP_W-1:0] e_prepare_offset0,
    input logic [`RISK_CMP_W-1:0] e_prepare_offset1,
    input logic [DELTA_W-1:0] e_prepare_raise0,
    input logic [DELTA_W-1:0] e_prepare_raise1,
    input logic [DELTA_W-1:0] e_prepare_lower0,
    input logic [DELTA_W-1:0] e_prepare_lower1,
    input logic [1:0] e_prepare_ahead_leg0,
    input logic [1:0] e_prepare_ahead_leg1,
    input logic [1:0] e_prepare_ahead_side0,
    input logic [1:0] e_prepare_ahead_side1,
    input logic [LEG_W-1:0] e_prepare_leg0,
    input logic [LEG_W-1:0] e_prepare_leg1,

    // Exposure unit, decide
    input logic e_decide_order,
    input logic e_decide_report,
    input logic e_decide_legs,
    input logic e_decide_adjust,
    input logic e_decide_two,
    input logic [INDEX_W-1:0] e_decide_index0,
    input logic [INDEX_W-1:0] e_decide_index1,
    input logic e_decide_leg0_buy,
    input logic [OPEN_DELTA_W-1:0] e_decide_open0,
    input logic [OPEN_DELTA_W-1:0] e_decide_open1,
    input logic e_decide_ok0,
    input logic e_decide_ok1,
    input logic [LEG_W-1:0] e_decide_leg0_with,
    input logic [LEG_W-1:0] e_decide_leg0_without,
    input logic [LEG_W-1:0] e_decide_leg1_with,
    input logic [LEG_W-1:0] e_decide_leg1_without,
    input logic [DELTA_W-1:0] e_decide_raise0,
    input logic [DELTA_W-1:0] e_decide_raise1,
    input logic [DELTA_W-1:0] e_decide_lower0,
    input logic [DELTA_W-1:0] e_decide_lower1,
    input logic [OPEN_DELTA_W-1:0] e_decide_open,
    input logic [LEG_W-1:0] e_current0,
    input logic [LEG_W-1:0] e_current1,
    input logic e_ahead_pass,
    input logic [`RISK_POS_W-1:0] entry_position[INDEXES],
    input logic [`RISK_OPEN_W-1:0] entry_buy[INDEXES],
    input logic [`RISK_OPEN_W-1:0] entry_sell[INDEXES]
);

  localparam ENTRIES = GROUPS * `RISK_EXPIRATIONS;
  localparam IN_USE = `RISK_REC_W;
  localparam QTY_W = `RISK_QTY_W;
  localparam OPEN_W = `RISK_OPEN_W;
  localparam CMP_W = `RISK_CMP_W;
  localparam LIMIT_W = `RISK_LIMIT_W;

  default clocking cb @(posedge clk);
  endclocking

  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  default disable iff (rst || rst_sampled);

  `include "checkers/adm_risk_records.svh"

  function automatic logic [FIELDS_W-1:0] fields_of(input logic [FULL_W-1:0] record);
    fields_of = {record[`RISK_REC_GROUP], record[`RISK_REC_INSTR], record[`RISK_REC_SIDE]};
  endfunction

  function automatic logic fits_of(input logic [FULL_W-1:0] record,
                                   input logic [FIELDS_W-1:0] fields);
    fits_of = record[IN_USE] && (fields_of(record) == fields);
  endfunction

  function automatic logic legs_agree(input logic [FIELDS_W-1:0] fields, input logic two,
                                      input logic [INDEX_W-1:0] index0,
                                      input logic [INDEX_W-1:0] index1, input logic leg0_buy);
    legs_t legs;
    int group;
    legs = instrument_legs(fields[`RISK_INSTR_W:1]);
    group = int'(fields[FIELDS_W-1:`RISK_INSTR_W+1]);
    legs_agree = (two == legs.two) &&
        (int'(index0) == group * `RISK_EXPIRATIONS + int'(legs.front)) &&
        (!legs.two || (int'(index1) == group * `RISK_EXPIRATIONS + int'(legs.back))) &&
        (leg0_buy == (fields[0] == `RISK_SIDE_BUY)) && (group < GROUPS) &&
        (fields[`RISK_INSTR_W:1] <= `RISK_INSTR_MAX);
  endfunction

  function automatic logic well_formed(input logic [FULL_W-1:0] record);
    if (record[IN_USE]) begin
      well_formed = (int'(record[`RISK_REC_GROUP]) < GROUPS) &&
          (record[`RISK_REC_INSTR] <= `RISK_INSTR_MAX) &&
          (!record[`RISK_REC_CLOSING] || record[`RISK_REC_PEND]);
    end else begin
      well_formed = record == '0;
    end
  endfunction

  function automatic logic [1:0] meet_sides(input logic [1:0] meet, input logic bought0);
    meet_sides = {(meet[0] && !bought0) || (meet[1] && bought0),
                  (meet[0] && bought0) || (meet[1] && !bought0)};
  endfunction

  // Slot records as written
  logic [FULL_W-1:0] table_reg[SLOTS];
  logic [SLOTS-1:0] table_in_use_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) begin
        table_reg[s] <= '0;
      end
      table_in_use_reg <= '0;
    end else if (s_write_en) begin
      table_reg[s_write_slot] <= s_write_record;
      table_in_use_reg[s_write_slot] <= s_write_record[IN_USE];
    end
  end

  // Read stage
  legs_t read_legs;
  logic read_touch;
  assign read_legs = instrument_legs(rd_instr);
  assign read_touch = rd_valid && (((rd_kind == `RISK_KIND_ORDER) &&
      (rd_format == `RISK_REASON_NONE) &&
      ((rd_op == `RISK_OP_NEW) || (rd_op == `RISK_OP_REPLACE))) ||
      ((rd_kind == `RISK_KIND_EXEC) && !rd_malformed));

  a_read_legs :
  assert property (read_touch |-> (int'(rd_group) < GROUPS) && (rd_instr <= `RISK_INSTR_MAX) &&
      (rd_two_legs == read_legs.two) && (rd_leg0_exp == read_legs.front) &&
      (!read_legs.two || (rd_leg1_exp == read_legs.back)) &&
      (rd_leg0_buy == (rd_side == `RISK_SIDE_BUY)));
  a_read_opcode :
  assert property (rd_valid && (rd_kind == `RISK_KIND_ORDER) && (rd_format == `RISK_REASON_NONE)
      |-> (rd_op == `RISK_OP_NEW) || (rd_op == `RISK_OP_REPLACE) || (rd_op == `RISK_OP_CANCEL));
  a_read_kind :
  assert property (rd_valid |-> rd_kind != 2'd3);

  // Valid bits and kinds agree between the units
  a_valid_agree :
  assert property ((s_fetch_valid == c_fetch_valid) && (s_prepare_valid == c_prepare_valid) &&
      (s_decide_valid == c_decide_valid));
  a_fetch_touch :
  assert property (s_fetch_touch == (s_fetch_order || (s_fetch_report && !s_fetch_malformed)));
  a_prepare_touch :
  assert property (s_prepare_touch ==
      (s_prepare_order || (s_prepare_report && !s_prepare_malformed)));
  a_fetch_order_kind :
  assert property (s_fetch_order |-> s_fetch_valid && !s_fetch_report && c_fetch_checked &&
      (c_fetch_kind == `RISK_KIND_ORDER) &&
      ((s_fetch_op == `RISK_OP_NEW) || (s_fetch_op == `RISK_OP_REPLACE)));
  a_prepare_order_kind :
  assert property (s_prepare_order |-> s_prepare_valid && !s_prepare_report &&
      c_prepare_checked && (c_prepare_kind == `RISK_KIND_ORDER) &&
      ((s_prepare_op == `RISK_OP_NEW) || (s_prepare_op == `RISK_OP_REPLACE)));
  a_fetch_report_kind :
  assert property (s_fetch_report |-> s_fetch_valid && !c_fetch_checked &&
      (c_fetch_kind == `RISK_KIND_EXEC));
  a_prepare_report_kind :
  assert property (s_prepare_report |-> s_prepare_valid && !c_prepare_checked &&
      (c_prepare_kind == `RISK_KIND_EXEC));
  a_decide_kinds :
  assert property ((!s_decide_touch || s_decide_valid) &&
      (!s_decide_report || (s_decide_valid && !c_decide_checked)) &&
      (!(s_decide_touch && !s_decide_report) || c_decide_checked));

  a_fetch_exposure_kind :
  assert property ((e_fetch_order == s_fetch_order) &&
      (e_fetch_report == (s_fetch_report && !s_fetch_malformed)) &&
      (e_fetch_replace == (s_fetch_order && (s_fetch_op == `RISK_OP_REPLACE))) &&
      (e_fetch_legs == (e_fetch_order || e_fetch_report || e_fetch_adjust)) &&
      (!e_fetch_adjust || (s_fetch_valid && !s_fetch_order && !s_fetch_report &&
      (c_fetch_kind == `RISK_KIND_ADJUST) && !c_fetch_checked)));
  a_prepare_exposure_kind :
  assert property ((e_prepare_order == s_prepare_order) &&
      (e_prepare_report == (s_prepare_report && !s_prepare_malformed)) &&
      (e_prepare_replace == (s_prepare_order && (s_prepare_op == `RISK_OP_REPLACE))) &&
      (e_prepare_legs == (e_prepare_order || e_prepare_report || e_prepare_adjust)) &&
      (!e_prepare_adjust || (s_prepare_valid && !s_prepare_order && !s_prepare_report &&
      (c_prepare_kind == `RISK_KIND_ADJUST) && !c_prepare_checked)));
  a_fetch_fields :
  assert property ((e_fetch_qty == s_fetch_qty) && (e_fetch_exec_type == s_fetch_exec_type) &&
      (e_fetch_done == s_fetch_done));
  a_prepare_fields :
  assert property ((e_prepare_qty == s_prepare_qty) &&
      (e_prepare_exec_type == s_prepare_exec_type) && (e_prepare_done == s_prepare_done));
  a_fetch_legs :
  assert property (e_fetch_order || e_fetch_report |->
      legs_agree(s_fetch_fields, e_fetch_two, e_fetch_index0, e_fetch_index1, e_fetch_leg0_buy));
  a_fetch_one_leg :
  assert property (!e_fetch_order && !e_fetch_report |-> !e_fetch_two);
  a_prepare_legs :
  assert property (e_prepare_order || e_prepare_report |->
      legs_agree(s_prepare_fields, e_prepare_two, e_prepare_index0, e_prepare_index1,
      e_prepare_leg0_buy));
  a_prepare_one_leg :
  assert property (!e_prepare_order && !e_prepare_report |-> !e_prepare_two);
  a_leg_index_range :
  assert property ((!e_fetch_legs || (int'(e_fetch_index0) < ENTRIES)) &&
      (!e_prepare_legs || (int'(e_prepare_index0) < ENTRIES)) &&
      (!e_decide_legs || (int'(e_decide_index0) < ENTRIES)) &&
      (!e_decide_two || ((int'(e_decide_index1) < ENTRIES) &&
      (e_decide_index0 != e_decide_index1))));

  a_decide_exposure_kind :
  assert property ((e_decide_order == (s_decide_touch && !s_decide_report)) &&
      (e_decide_report == (s_decide_touch && s_decide_report)) &&
      (e_decide_legs == (e_decide_order || e_decide_report || e_decide_adjust)) &&
      (!e_decide_adjust || (s_decide_valid && !s_decide_touch && !s_decide_report &&
      (c_decide_kind == `RISK_KIND_ADJUST) && !c_decide_checked)) &&
      (!e_decide_two || e_decide_order || e_decide_report));

  // Open quantity changes by kind
  a_open_change_kind :
  assert property ((e_decide_order || e_decide_report ||
      ((e_decide_open0 == '0) && (e_decide_open1 == '0))) &&
      (!e_decide_order || (!e_decide_open0[QTY_W] && !e_decide_open1[QTY_W])) &&
      (!e_decide_report || (($signed(e_decide_open0) <= 0) && ($signed(e_decide_open1) <= 0))));

  // Position deltas fit their 32-bit amounts, and each lower is its raise negated
  a_position_deltas :
  assert property ((e_prepare_raise0[DELTA_W-1] == e_prepare_raise0[DELTA_W-2]) &&
      (e_prepare_raise1[DELTA_W-1] == e_prepare_raise1[DELTA_W-2]) &&
      (e_decide_raise0[DELTA_W-1] == e_decide_raise0[DELTA_W-2]) &&
      (e_decide_raise1[DELTA_W-1] == e_decide_raise1[DELTA_W-2]) &&
      (e_prepare_lower0 == -e_prepare_raise0) && (e_prepare_lower1 == -e_prepare_raise1) &&
      (e_decide_lower0 == -e_decide_raise0) && (e_decide_lower1 == -e_decide_raise1));

  // Records forwarded into fetch and prepare, and the slot table
  logic [FULL_W-1:0] fetch_stored;
  assign fetch_stored = s_fetch_old_hit ? s_fetch_old_record :
      s_fetch_in_use ? {1'b1, s_ram_rd_data} : '0;

  a_in_use_flops :
  assert property (s_slot_in_use == table_in_use_reg);
  a_fetch_record :
  assert property (s_fetch_valid |-> fetch_stored == table_reg[s_fetch_slot]);
  logic [FULL_W-1:0] prepare_record;
  assign prepare_record = (s_write_en && (s_write_slot == s_prepare_slot)) ? s_write_record :
      table_reg[s_prepare_slot];

  a_prepare_record :
  assert property (s_prepare_valid |-> (s_prepare_base == prepare_record) &&
      (s_prepare_base_fits == fits_of(s_prepare_base, s_prepare_fields)));
  a_prepare_forward :
  assert property ((s_prepare_forward1 == (s_prepare_valid && s_decide_touch &&
      (s_decide_slot == s_prepare_slot))) &&
      (s_prepare_forward0 == (s_prepare_forward1 && s_decide_report)));
  a_prepare_match0 :
  assert property (s_prepare_forward1 && s_decide_after0[IN_USE] |->
      s_prepare_ahead_match0 == (fields_of(s_decide_after0) == s_prepare_fields));
  a_prepare_match1 :
  assert property (s_prepare_forward1 && s_decide_after1[IN_USE] |->
      s_prepare_ahead_match1 == (fields_of(s_decide_after1) == s_prepare_fields));

  // Leg state forwarded into prepare and decide
  logic [1:0] ahead_meet0;
  logic [1:0] ahead_meet1;
  assign ahead_meet0 = {
    e_prepare_legs && e_decide_two && (e_decide_index1 == e_prepare_index0),
    e_prepare_legs && e_decide_legs && (e_decide_index0 == e_prepare_index0)
  };
  assign ahead_meet1 = {
    e_prepare_two && e_decide_two && (e_decide_index1 == e_prepare_index1),
    e_prepare_two && e_decide_legs && (e_decide_index0 == e_prepare_index1)
  };

  // The flops are read here and not in a function, so the assertions see
  // their sampled values
  logic [LEG_W-1:0] prepare_stored0;
  logic [LEG_W-1:0] prepare_stored1;
  logic [LEG_W-1:0] decide_stored0;
  logic [LEG_W-1:0] decide_stored1;
  assign prepare_stored0 = {
    entry_position[e_prepare_index0], entry_buy[e_prepare_index0], entry_sell[e_prepare_index0]
  };
  assign prepare_stored1 = {
    entry_position[e_prepare_index1], entry_buy[e_prepare_index1], entry_sell[e_prepare_index1]
  };
  assign decide_stored0 = {
    entry_position[e_decide_index0], entry_buy[e_decide_index0], entry_sell[e_decide_index0]
  };
  assign decide_stored1 = {
    entry_position[e_decide_index1], entry_buy[e_decide_index1], entry_sell[e_decide_index1]
  };

  a_prepare_leg0 :
  assert property (e_prepare_legs |-> e_prepare_leg0 == prepare_stored0);
  a_prepare_leg1 :
  assert property (e_prepare_two |-> e_prepare_leg1 == prepare_stored1);
  a_prepare_meet :
  assert property ((e_prepare_ahead_leg0 == ahead_meet0) &&
      (e_prepare_ahead_leg1 == ahead_meet1) &&
      (e_prepare_ahead_side0 == meet_sides(ahead_meet0, e_decide_leg0_buy)) &&
      (e_prepare_ahead_side1 == meet_sides(ahead_meet1, e_decide_leg0_buy)));
  a_decide_leg0 :
  assert property (e_decide_legs |-> e_current0 == decide_stored0);
  a_decide_leg1 :
  assert property (e_decide_two |-> e_current1 == decide_stored1);

  // The two units' passes of the transaction ahead differ only for a
  // transaction without legs or slot, whose candidates are the same
  a_ahead_pass_agree :
  assert property (s_ahead_pass != e_ahead_pass |->
      (s_decide_after0 == s_decide_after1) && (s_decide_code0 == s_decide_code1) &&
      (s_decide_flags0 == s_decide_flags1) && (e_decide_open0 == e_decide_open1) &&
      (e_decide_ok0 == e_decide_ok1) && (e_decide_leg0_with == e_decide_leg0_without) &&
      (e_decide_leg1_with == e_decide_leg1_without));

  // Records that may reach the table are well formed
  logic decide_may_write;
  assign decide_may_write = s_decide_touch &&
      (s_decide_report || (slot_code == `RISK_REASON_NONE));

  a_written_well_formed :
  assert property (s_write_en |-> well_formed(s_write_record));
  a_decided_well_formed :
  assert property (decide_may_write |-> well_formed(s_decide_after));

  // The decided change of a slot's reservation is the change that the
  // exposure applies to the legs of the transaction. Unless the record stays
  // as it was, every record that reserves is on those legs.
  logic [FULL_W-1:0] decide_before;
  logic [QTY_W-1:0] reserved_after;
  logic [QTY_W-1:0] reserved_before;
  logic decide_kept;

  assign decide_before = (s_write_en && (s_write_slot == s_decide_slot)) ? s_write_record :
      table_reg[s_decide_slot];
  assign reserved_after = reservation(s_decide_after);
  assign reserved_before = reservation(decide_before);
  assign decide_kept = s_decide_after == decide_before;

  a_step_change :
  assert property (decide_may_write |->
      e_decide_open == OPEN_DELTA_W'(reserved_after) - OPEN_DELTA_W'(reserved_before));
  a_step_after_legs :
  assert property (decide_may_write && (reserved_after != '0) |-> decide_kept ||
      legs_agree(fields_of(s_decide_after), e_decide_two, e_decide_index0, e_decide_index1,
      e_decide_leg0_buy));
  a_step_before_legs :
  assert property (decide_may_write && (reserved_before != '0) |-> decide_kept ||
      legs_agree(fields_of(decide_before), e_decide_two, e_decide_index0, e_decide_index1,
      e_decide_leg0_buy));

  // The same step on every leg and side
  legs_t before_legs;
  legs_t after_legs;
  logic [OPEN_W-1:0] change;
  logic every_leg_ok;

  assign change = OPEN_W'(signed'(e_decide_open));

  function automatic logic [2*OPEN_W-1:0] reserved_on(input logic [FULL_W-1:0] record,
                                                      input legs_t legs, input int leg);
    int base;
    logic [OPEN_W-1:0] amount;
    base = int'(record[`RISK_REC_GROUP]) * `RISK_EXPIRATIONS;
    amount = OPEN_W'(reservation(record));
    reserved_on = '0;
    if (record[IN_USE] && (int'(record[`RISK_REC_GROUP]) < GROUPS)) begin
      if (base + int'(legs.front) == leg) begin
        reserved_on = (record[`RISK_REC_SIDE] == `RISK_SIDE_BUY) ? {amount, OPEN_W'(0)} :
            {OPEN_W'(0), amount};
      end else if (legs.two && (base + int'(legs.back) == leg)) begin
        reserved_on = (record[`RISK_REC_SIDE] == `RISK_SIDE_BUY) ? {OPEN_W'(0), amount} :
            {amount, OPEN_W'(0)};
      end
    end
  endfunction

  always_comb begin
    logic [2*OPEN_W-1:0] after_amount;
    logic [2*OPEN_W-1:0] before_amount;
    logic [2*OPEN_W-1:0] applied;
    before_legs = instrument_legs(decide_before[`RISK_REC_INSTR]);
    after_legs = instrument_legs(s_decide_after[`RISK_REC_INSTR]);
    every_leg_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      after_amount = reserved_on(s_decide_after, after_legs, e);
      before_amount = reserved_on(decide_before, before_legs, e);
      applied = '0;
      if (int'(e_decide_index0) == e) begin
        applied = e_decide_leg0_buy ? {change, OPEN_W'(0)} : {OPEN_W'(0), change};
      end else if (e_decide_two && (int'(e_decide_index1) == e)) begin
        applied = e_decide_leg0_buy ? {OPEN_W'(0), change} : {change, OPEN_W'(0)};
      end
      if ((after_amount[2*OPEN_W-1:OPEN_W] - before_amount[2*OPEN_W-1:OPEN_W] !=
           applied[2*OPEN_W-1:OPEN_W]) ||
          (after_amount[OPEN_W-1:0] - before_amount[OPEN_W-1:0] != applied[OPEN_W-1:0])) begin
        every_leg_ok = 1'b0;
      end
    end
  end

  a_step_every_leg :
  assert property (decide_may_write |-> every_leg_ok);

  // Limits in the exposure stages, read from the configuration in the
  // read stage
  logic [LIMIT_W-1:0] long_limit[3];
  logic [LIMIT_W-1:0] short_limit[3];

  always_ff @(posedge clk) begin
    long_limit[0]  <= cfg_data[`RISK_CFG_LONG];
    short_limit[0] <= cfg_data[`RISK_CFG_SHORT];
    for (int k = 1; k < 3; k++) begin
      long_limit[k]  <= long_limit[k-1];
      short_limit[k] <= short_limit[k-1];
    end
  end

  function automatic logic [CMP_W-1:0] leg_offset(input logic [QTY_W-1:0] qty,
                                                  input logic bought,
                                                  input logic [LIMIT_W-1:0] long,
                                                  input logic [LIMIT_W-1:0] short,
                                                  input logic replace);
    leg_offset = CMP_W'(qty) - CMP_W'(bought ? long : short) - CMP_W'(1) + CMP_W'(!bought) +
        CMP_W'(replace);
  endfunction

  function automatic logic signed [CMP_W-1:0] worst_after(
      input logic bought, input logic [LEG_W-1:0] leg, input logic [OPEN_DELTA_W-1:0] rise);
    logic [`RISK_POS_W-1:0] p;
    logic [OPEN_W-1:0] buy_open;
    logic [OPEN_W-1:0] sell_open;
    {p, buy_open, sell_open} = leg;
    if (bought) begin
      worst_after = CMP_W'(signed'(p)) + CMP_W'(buy_open + OPEN_W'(rise));
    end else begin
      worst_after = CMP_W'(sell_open + OPEN_W'(rise)) - CMP_W'(signed'(p));
    end
  endfunction

  function automatic logic signed [CMP_W-1:0] leg_limit(input logic bought,
                                                        input logic [LIMIT_W-1:0] long,
                                                        input logic [LIMIT_W-1:0] short);
    leg_limit = CMP_W'(bought ? long : short);
  endfunction

  a_fetch_limits :
  assert property (e_fetch_order |->
      (e_fetch_long == long_limit[0]) && (e_fetch_short == short_limit[0]));
  a_prepare_offsets :
  assert property (e_prepare_order |->
      (e_prepare_offset0 == leg_offset(e_prepare_qty, e_prepare_leg0_buy, long_limit[1],
      short_limit[1], e_prepare_replace)) &&
      (e_prepare_offset1 == leg_offset(e_prepare_qty, !e_prepare_leg0_buy, long_limit[1],
      short_limit[1], e_prepare_replace)) &&
      (e_prepare_raise0 == '0) && (e_prepare_raise1 == '0));
  a_decide_order_no_position :
  assert property (e_decide_order |-> (e_decide_raise0 == '0) && (e_decide_raise1 == '0));
  a_candidate0_within_limit :
  assert property (e_decide_order && e_decide_ok0 && (e_decide_open0 != '0) |->
      (worst_after(e_decide_leg0_buy, e_decide_leg0_without, e_decide_open0) <=
      leg_limit(e_decide_leg0_buy, long_limit[2], short_limit[2])) &&
      (!e_decide_two || (worst_after(!e_decide_leg0_buy, e_decide_leg1_without, e_decide_open0)
      <= leg_limit(!e_decide_leg0_buy, long_limit[2], short_limit[2]))));
  a_candidate1_within_limit :
  assert property (e_decide_order && e_decide_ok1 && (e_decide_open1 != '0) |->
      (worst_after(e_decide_leg0_buy, e_decide_leg0_with, e_decide_open1) <=
      leg_limit(e_decide_leg0_buy, long_limit[2], short_limit[2])) &&
      (!e_decide_two || (worst_after(!e_decide_leg0_buy, e_decide_leg1_with, e_decide_open1) <=
      leg_limit(!e_decide_leg0_buy, long_limit[2], short_limit[2]))));

endmodule

bind adm_risk_top adm_risk_stage_checker #(
    .GROUPS(GROUPS),
    .SLOTS (SLOTS)
) u_stage_checker (
    .clk(clk),
    .rst(rst),
    .cfg_data(cfg_data),
    .rd_valid(rd_valid),
    .rd_kind(rd_kind),
    .rd_op(rd_op),
    .rd_format(rd_format),
    .rd_malformed(rd_malformed),
    .rd_group(rd_group),
    .rd_instr(rd_instr),
    .rd_side(rd_side),
    .rd_two_legs(rd_two_legs),
    .rd_leg0_exp(rd_leg0_exp),
    .rd_leg1_exp(rd_leg1_exp),
    .rd_leg0_buy(rd_leg0_buy),
    .c_fetch_valid(u_check.fetch_valid_reg),
    .c_fetch_kind(u_check.fetch_kind_reg),
    .c_fetch_checked(u_check.fetch_checked_reg),
    .c_prepare_valid(u_check.prepare_valid_reg),
    .c_prepare_kind(u_check.prepare_kind_reg),
    .c_prepare_checked(u_check.prepare_checked_reg),
    .c_decide_valid(u_check.decide_valid_reg),
    .c_decide_kind(u_check.decide_kind_reg),
    .c_decide_checked(u_check.decide_checked_reg),
    .s_fetch_valid(u_slots.fetch_valid_reg),
    .s_fetch_order(u_slots.fetch_order_reg),
    .s_fetch_report(u_slots.fetch_report_reg),
    .s_fetch_malformed(u_slots.fetch_malformed_reg),
    .s_fetch_touch(u_slots.fetch_touch_reg),
    .s_fetch_op(u_slots.fetch_op_reg),
    .s_fetch_qty(u_slots.fetch_qty_reg),
    .s_fetch_exec_type(u_slots.fetch_exec_type_reg),
    .s_fetch_done(u_slots.fetch_done_reg),
    .s_fetch_fields(u_slots.fetch_fields_reg),
    .s_fetch_slot(u_slots.fetch_slot_reg),
    .s_fetch_in_use(u_slots.fetch_in_use_reg),
    .s_fetch_old_hit(u_slots.fetch_old_hit_reg),
    .s_fetch_old_record(u_slots.fetch_old_record_reg),
    .s_ram_rd_data(u_slots.ram_rd_data),
    .s_prepare_valid(u_slots.prepare_valid_reg),
    .s_prepare_order(u_slots.prepare_order_reg),
    .s_prepare_report(u_slots.prepare_report_reg),
    .s_prepare_malformed(u_slots.prepare_malformed_reg),
    .s_prepare_touch(u_slots.prepare_touch_reg),
    .s_prepare_op(u_slots.prepare_op_reg),
    .s_prepare_qty(u_slots.prepare_qty_reg),
    .s_prepare_exec_type(u_slots.prepare_exec_type_reg),
    .s_prepare_done(u_slots.prepare_done_reg),
    .s_prepare_fields(u_slots.prepare_fields_reg),
    .s_prepare_slot(u_slots.prepare_slot_reg),
    .s_prepare_base(u_slots.prepare_base_reg),
    .s_prepare_base_fits(u_slots.prepare_base_fits_reg),
    .s_prepare_forward0(u_slots.prepare_forward0_reg),
    .s_prepare_forward1(u_slots.prepare_forward1_reg),
    .s_prepare_ahead_match0(u_slots.prepare_ahead_match0_reg),
    .s_prepare_ahead_match1(u_slots.prepare_ahead_match1_reg),
    .s_decide_valid(u_slots.decide_valid_reg),
    .s_decide_touch(u_slots.decide_touch_reg),
    .s_decide_report(u_slots.decide_report_reg),
    .s_decide_slot(u_slots.decide_slot_reg),
    .s_decide_after0(u_slots.decide_after0_reg),
    .s_decide_after1(u_slots.decide_after1_reg),
    .s_decide_code0(u_slots.decide_code0_reg),
    .s_decide_code1(u_slots.decide_code1_reg),
    .s_decide_flags0(u_slots.decide_flags0_reg),
    .s_decide_flags1(u_slots.decide_flags1_reg),
    .s_decide_after(u_slots.decide_after),
    .s_ahead_pass(u_slots.ahead_pass_reg),
    .slot_code(slot_code),
    .s_write_en(u_slots.write_en_reg),
    .s_write_slot(u_slots.write_slot_reg),
    .s_write_record(u_slots.write_record_reg),
    .s_slot_in_use(u_slots.slot_in_use_reg),
    .e_fetch_order(u_exposure.fetch_order_reg),
    .e_fetch_report(u_exposure.fetch_report_reg),
    .e_fetch_replace(u_exposure.fetch_replace_reg),
    .e_fetch_legs(u_exposure.fetch_legs_reg),
    .e_fetch_adjust(u_exposure.fetch_adjust_reg),
    .e_fetch_qty(u_exposure.fetch_qty_reg),
    .e_fetch_exec_type(u_exposure.fetch_exec_type_reg),
    .e_fetch_done(u_exposure.fetch_done_reg),
    .e_fetch_two(u_exposure.fetch_two_reg),
    .e_fetch_index0(u_exposure.fetch_index0_reg),
    .e_fetch_index1(u_exposure.fetch_index1_reg),
    .e_fetch_leg0_buy(u_exposure.fetch_leg0_buy_reg),
    .e_fetch_long(u_exposure.fetch_long_reg),
    .e_fetch_short(u_exposure.fetch_short_reg),
    .e_prepare_order(u_exposure.prepare_order_reg),
    .e_prepare_report(u_exposure.prepare_report_reg),
    .e_prepare_replace(u_exposure.prepare_replace_reg),
    .e_prepare_legs(u_exposure.prepare_legs_reg),
    .e_prepare_adjust(u_exposure.prepare_adjust_reg),
    .e_prepare_qty(u_exposure.prepare_qty_reg),
    .e_prepare_exec_type(u_exposure.prepare_exec_type_reg),
    .e_prepare_done(u_exposure.prepare_done_reg),
    .e_prepare_two(u_exposure.prepare_two_reg),
    .e_prepare_index0(u_exposure.prepare_index0_reg),
    .e_prepare_index1(u_exposure.prepare_index1_reg),
    .e_prepare_leg0_buy(u_exposure.prepare_leg0_buy_reg),
    .e_prepare_offset0(u_exposure.prepare_offset0_reg),
    .e_prepare_offset1(u_exposure.prepare_offset1_reg),
    .e_prepare_raise0(u_exposure.prepare_raise0_reg),
    .e_prepare_raise1(u_exposure.prepare_raise1_reg),
    .e_prepare_lower0(u_exposure.prepare_lower0_reg),
    .e_prepare_lower1(u_exposure.prepare_lower1_reg),
    .e_prepare_ahead_leg0(u_exposure.prepare_ahead_leg0_reg),
    .e_prepare_ahead_leg1(u_exposure.prepare_ahead_leg1_reg),
    .e_prepare_ahead_side0(u_exposure.prepare_ahead_side0_reg),
    .e_prepare_ahead_side1(u_exposure.prepare_ahead_side1_reg),
    .e_prepare_leg0(u_exposure.prepare_leg0_reg),
    .e_prepare_leg1(u_exposure.prepare_leg1_reg),
    .e_decide_order(u_exposure.decide_order_reg),
    .e_decide_report(u_exposure.decide_report_reg),
    .e_decide_legs(u_exposure.decide_legs_reg),
    .e_decide_adjust(u_exposure.decide_adjust_reg),
    .e_decide_two(u_exposure.decide_two_reg),
    .e_decide_index0(u_exposure.decide_index0_reg),
    .e_decide_index1(u_exposure.decide_index1_reg),
    .e_decide_leg0_buy(u_exposure.decide_leg0_buy_reg),
    .e_decide_open0(u_exposure.decide_open0_reg),
    .e_decide_open1(u_exposure.decide_open1_reg),
    .e_decide_ok0(u_exposure.decide_ok0_reg),
    .e_decide_ok1(u_exposure.decide_ok1_reg),
    .e_decide_leg0_with(u_exposure.decide_leg0_with_reg),
    .e_decide_leg0_without(u_exposure.decide_leg0_without_reg),
    .e_decide_leg1_with(u_exposure.decide_leg1_with_reg),
    .e_decide_leg1_without(u_exposure.decide_leg1_without_reg),
    .e_decide_raise0(u_exposure.decide_raise0_reg),
    .e_decide_raise1(u_exposure.decide_raise1_reg),
    .e_decide_lower0(u_exposure.decide_lower0_reg),
    .e_decide_lower1(u_exposure.decide_lower1_reg),
    .e_decide_open(u_exposure.decide_open),
    .e_current0(u_exposure.current0),
    .e_current1(u_exposure.current1),
    .e_ahead_pass(u_exposure.ahead_pass_reg),
    .entry_position(u_exposure.entry_position),
    .entry_buy(u_exposure.entry_buy),
    .entry_sell(u_exposure.entry_sell)
);
