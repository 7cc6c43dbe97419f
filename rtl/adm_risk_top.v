// Adamite-IPE pre-trade risk gate
//
// Orders and execution reports share one pipeline that takes one transaction
// per cycle. Each is checked or applied against the slot table, the exposure
// of its legs and its group's limits, and leaves on its output port in
// acceptance order. The reference feed keeps the collar prices, and the
// register block holds the limits, the kill and the counters.
`include "adm_risk_defs.vh"

module adm_risk_top #(
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

    // Orders from the strategy
    input wire s_axis_order_tvalid,
    output wire s_axis_order_tready,
    input wire [`RISK_ORDER_DATA_W-1:0] s_axis_order_tdata,

    // Passed orders
    output wire m_axis_order_tvalid,
    input wire m_axis_order_tready,
    output wire [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata,

    // Rejects
    output wire m_axis_reject_tvalid,
    input wire m_axis_reject_tready,
    output wire [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata,

    // Execution reports from order entry
    input wire s_axis_exec_tvalid,
    output wire s_axis_exec_tready,
    input wire [`RISK_EXEC_DATA_W-1:0] s_axis_exec_tdata,

    // Applied reports
    output wire m_axis_exec_tvalid,
    input wire m_axis_exec_tready,
    output wire [`RISK_EXEC_DATA_W-1:0] m_axis_exec_tdata,

    // Reference feed
    input wire s_axis_ref_tvalid,
    output wire s_axis_ref_tready,
    input wire [`RISK_REF_DATA_W-1:0] s_axis_ref_tdata,
    input wire s_axis_ref_tlast,
    input wire [`RISK_REF_DEST_W-1:0] s_axis_ref_tdest,

    // Configuration and status
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`RISK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`RISK_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [`RISK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`RISK_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // Kill request and interrupt
    input  wire kill_in,
    output wire irq
);

  localparam SLOT_W = $clog2(SLOTS);

  // Transaction in the read stage
  wire rd_valid;
  wire [`RISK_KIND_W-1:0] rd_kind;
  wire [`RISK_ORDER_DATA_W-1:0] rd_beat;
  wire [`RISK_OP_W-1:0] rd_op;
  wire [`RISK_EXEC_W-1:0] rd_exec_type;
  wire rd_done;
  wire [`RISK_REASON_W-1:0] rd_format;
  wire rd_malformed;
  wire [SLOT_W-1:0] rd_slot;
  wire [`RISK_GROUP_FIELD_W-1:0] rd_group;
  wire [`RISK_INSTR_W-1:0] rd_instr;
  wire rd_side;
  wire [`RISK_QTY_W-1:0] rd_qty;
  wire rd_two_legs;
  wire [`RISK_EXP_W-1:0] rd_leg0_exp;
  wire [`RISK_EXP_W-1:0] rd_leg1_exp;
  wire rd_leg0_buy;
  wire [`RISK_ADJ_W-1:0] rd_adjust;

  // Slot record candidates and results
  wire [`RISK_SLOT_W-1:0] pre0_state;
  wire pre0_pend;
  wire [`RISK_QTY_W-1:0] pre0_leaves;
  wire [`RISK_QTY_W-1:0] pre0_pending_qty;
  wire pre0_fits;
  wire [`RISK_SLOT_W-1:0] pre1_state;
  wire pre1_pend;
  wire [`RISK_QTY_W-1:0] pre1_leaves;
  wire [`RISK_QTY_W-1:0] pre1_pending_qty;
  wire pre1_fits;
  wire [`RISK_REASON_W-1:0] slot_code;
  wire rep_release;
  wire rep_unexpected;
  wire rep_overfill;

  // Exposure results and software reads
  wire position_ok;
  wire saturated;
  wire [`RISK_GROUP_FIELD_W-1:0] pos_rd_group;
  wire [`RISK_EXP_W-1:0] pos_rd_exp;
  wire [`RISK_POS_W-1:0] pos_rd_position;
  wire [`RISK_OPEN_W-1:0] pos_rd_buy;
  wire [`RISK_OPEN_W-1:0] pos_rd_sell;

  // Decision and events
  wire decide_pass;
  wire dec_valid;
  wire [1:0] dec_port;
  wire [`RISK_ORDER_DATA_W-1:0] dec_data;
  wire ev_valid;
  wire [`RISK_KIND_W-1:0] ev_kind;
  wire [`RISK_OP_W-1:0] ev_op;
  wire [`RISK_GROUP_FIELD_W-1:0] ev_group;
  wire ev_pass;
  wire [`RISK_REASON_W-1:0] ev_reason;
  wire ev_release;
  wire ev_unexpected;
  wire ev_overfill;
  wire ev_saturated;

  // Output pops
  wire order_pop;
  wire reject_pop;
  wire exec_pop;

  // Reference lookup and status
  wire [`RISK_PRICE_W-1:0] lk_bid_price;
  wire [`RISK_PRICE_W-1:0] lk_ask_price;
  wire lk_bid_valid;
  wire lk_ask_valid;
  wire [2*GROUPS-1:0] ref_state;
  wire ref_drop_valid;
  wire [`RISK_GROUP_FIELD_W-1:0] ref_drop_group;

  // Configuration, kill, throttle and adjustments
  wire [`RISK_CFG_W-1:0] cfg_data;
  wire control_kill;
  wire kill_sync;
  wire thr_write;
  wire [`RISK_GROUP_FIELD_W-1:0] thr_group;
  wire [`RISK_BURST_W-1:0] thr_burst;
  wire [`RISK_PERIOD_W-1:0] thr_period;
  wire adj_valid;
  wire [`RISK_GROUP_FIELD_W-1:0] adj_group;
  wire [`RISK_EXP_W-1:0] adj_exp;
  wire [`RISK_ADJ_W-1:0] adj_amount;
  wire adj_accept;

  adm_risk_sync u_kill_sync (
      .clk(clk),
      .rst(rst),
      .async_in(kill_in),
      .sync_out(kill_sync)
  );

  adm_risk_intake #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_intake (
      .clk(clk),
      .rst(rst),
      .s_axis_order_tvalid(s_axis_order_tvalid),
      .s_axis_order_tready(s_axis_order_tready),
      .s_axis_order_tdata(s_axis_order_tdata),
      .s_axis_exec_tvalid(s_axis_exec_tvalid),
      .s_axis_exec_tready(s_axis_exec_tready),
      .s_axis_exec_tdata(s_axis_exec_tdata),
      .adj_valid(adj_valid),
      .adj_group(adj_group),
      .adj_exp(adj_exp),
      .adj_amount(adj_amount),
      .adj_accept(adj_accept),
      .dec_valid(dec_valid),
      .dec_port(dec_port),
      .order_pop(order_pop),
      .reject_pop(reject_pop),
      .exec_pop(exec_pop),
      .rd_valid(rd_valid),
      .rd_kind(rd_kind),
      .rd_beat(rd_beat),
      .rd_op(rd_op),
      .rd_exec_type(rd_exec_type),
      .rd_done(rd_done),
      .rd_format(rd_format),
      .rd_malformed(rd_malformed),
      .rd_slot(rd_slot),
      .rd_group(rd_group),
      .rd_instr(rd_instr),
      .rd_side(rd_side),
      .rd_qty(rd_qty),
      .rd_two_legs(rd_two_legs),
      .rd_leg0_exp(rd_leg0_exp),
      .rd_leg1_exp(rd_leg1_exp),
      .rd_leg0_buy(rd_leg0_buy),
      .rd_adjust(rd_adjust)
  );

  adm_risk_ref #(
      .GROUPS(GROUPS)
  ) u_ref (
      .clk(clk),
      .rst(rst),
      .s_axis_ref_tvalid(s_axis_ref_tvalid),
      .s_axis_ref_tready(s_axis_ref_tready),
      .s_axis_ref_tdata(s_axis_ref_tdata),
      .s_axis_ref_tlast(s_axis_ref_tlast),
      .s_axis_ref_tdest(s_axis_ref_tdest),
      .lk_valid(rd_valid),
      .lk_group(rd_group),
      .lk_instr(rd_instr),
      .lk_bid_price(lk_bid_price),
      .lk_ask_price(lk_ask_price),
      .lk_bid_valid(lk_bid_valid),
      .lk_ask_valid(lk_ask_valid),
      .ref_state(ref_state),
      .ref_drop_valid(ref_drop_valid),
      .ref_drop_group(ref_drop_group)
  );

  adm_risk_slots #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_slots (
      .clk(clk),
      .rst(rst),
      .rd_valid(rd_valid),
      .rd_kind(rd_kind),
      .rd_op(rd_op),
      .rd_exec_type(rd_exec_type),
      .rd_done(rd_done),
      .rd_format(rd_format),
      .rd_malformed(rd_malformed),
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
      .slot_code(slot_code),
      .rep_release(rep_release),
      .rep_unexpected(rep_unexpected),
      .rep_overfill(rep_overfill)
  );

  adm_risk_exposure #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_exposure (
      .clk(clk),
      .rst(rst),
      .rd_valid(rd_valid),
      .rd_kind(rd_kind),
      .rd_op(rd_op),
      .rd_exec_type(rd_exec_type),
      .rd_done(rd_done),
      .rd_format(rd_format),
      .rd_malformed(rd_malformed),
      .rd_slot(rd_slot),
      .rd_group(rd_group),
      .rd_qty(rd_qty),
      .rd_two_legs(rd_two_legs),
      .rd_leg0_exp(rd_leg0_exp),
      .rd_leg1_exp(rd_leg1_exp),
      .rd_leg0_buy(rd_leg0_buy),
      .rd_adjust(rd_adjust),
      .cfg_data(cfg_data),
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
      .decide_pass(decide_pass),
      .pos_rd_group(pos_rd_group),
      .pos_rd_exp(pos_rd_exp),
      .position_ok(position_ok),
      .saturated(saturated),
      .pos_rd_position(pos_rd_position),
      .pos_rd_buy(pos_rd_buy),
      .pos_rd_sell(pos_rd_sell)
  );

  adm_risk_check #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_check (
      .clk(clk),
      .rst(rst),
      .rd_valid(rd_valid),
      .rd_kind(rd_kind),
      .rd_beat(rd_beat),
      .rd_op(rd_op),
      .rd_format(rd_format),
      .rd_malformed(rd_malformed),
      .rd_group(rd_group),
      .rd_instr(rd_instr),
      .rd_side(rd_side),
      .rd_qty(rd_qty),
      .cfg_data(cfg_data),
      .control_kill(control_kill),
      .kill_sync(kill_sync),
      .lk_bid_price(lk_bid_price),
      .lk_ask_price(lk_ask_price),
      .lk_bid_valid(lk_bid_valid),
      .lk_ask_valid(lk_ask_valid),
      .thr_write(thr_write),
      .thr_group(thr_group),
      .thr_burst(thr_burst),
      .thr_period(thr_period),
      .slot_code(slot_code),
      .rep_release(rep_release),
      .rep_unexpected(rep_unexpected),
      .rep_overfill(rep_overfill),
      .position_ok(position_ok),
      .saturated(saturated),
      .decide_pass(decide_pass),
      .dec_valid(dec_valid),
      .dec_port(dec_port),
      .dec_data(dec_data),
      .ev_valid(ev_valid),
      .ev_kind(ev_kind),
      .ev_op(ev_op),
      .ev_group(ev_group),
      .ev_pass(ev_pass),
      .ev_reason(ev_reason),
      .ev_release(ev_release),
      .ev_unexpected(ev_unexpected),
      .ev_overfill(ev_overfill),
      .ev_saturated(ev_saturated)
  );

  adm_risk_egress u_egress (
      .clk(clk),
      .rst(rst),
      .dec_valid(dec_valid),
      .dec_port(dec_port),
      .dec_data(dec_data),
      .m_axis_order_tvalid(m_axis_order_tvalid),
      .m_axis_order_tready(m_axis_order_tready),
      .m_axis_order_tdata(m_axis_order_tdata),
      .m_axis_reject_tvalid(m_axis_reject_tvalid),
      .m_axis_reject_tready(m_axis_reject_tready),
      .m_axis_reject_tdata(m_axis_reject_tdata),
      .m_axis_exec_tvalid(m_axis_exec_tvalid),
      .m_axis_exec_tready(m_axis_exec_tready),
      .m_axis_exec_tdata(m_axis_exec_tdata),
      .order_pop(order_pop),
      .reject_pop(reject_pop),
      .exec_pop(exec_pop)
  );

  adm_risk_csr #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) u_csr (
      .clk(clk),
      .rst(rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .cfg_group(rd_group),
      .cfg_data(cfg_data),
      .control_kill(control_kill),
      .thr_write(thr_write),
      .thr_group(thr_group),
      .thr_burst(thr_burst),
      .thr_period(thr_period),
      .adj_valid(adj_valid),
      .adj_group(adj_group),
      .adj_exp(adj_exp),
      .adj_amount(adj_amount),
      .adj_accept(adj_accept),
      .ev_valid(ev_valid),
      .ev_kind(ev_kind),
      .ev_op(ev_op),
      .ev_group(ev_group),
      .ev_pass(ev_pass),
      .ev_reason(ev_reason),
      .ev_release(ev_release),
      .ev_unexpected(ev_unexpected),
      .ev_overfill(ev_overfill),
      .ev_saturated(ev_saturated),
      .ref_state(ref_state),
      .ref_drop_valid(ref_drop_valid),
      .ref_drop_group(ref_drop_group),
      .kill_sync(kill_sync),
      .pos_rd_group(pos_rd_group),
      .pos_rd_exp(pos_rd_exp),
      .pos_rd_position(pos_rd_position),
      .pos_rd_buy(pos_rd_buy),
      .pos_rd_sell(pos_rd_sell),
      .irq(irq)
  );

endmodule
