// Adamite-IPE full-depth order-book builder
//
// Market-by-order messages are framed and sequenced per group, looked up in
// a two-choice hash table of resting orders, and turned into level
// operations on a two-level tree of price levels per book side. The best
// level of every book side is kept in a top table, and the publisher sends
// changed entries, gap markers and snapshots in the engine's update format.
`include "adm_book_defs.vh"

module adm_book_top #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12,
    parameter LEAF_BITS = 10
) (
    input wire clk,
    input wire rst,

    // Market-by-order feed
    input wire s_axis_feed_tvalid,
    output wire s_axis_feed_tready,
    input wire [`BOOK_FEED_DATA_W-1:0] s_axis_feed_tdata,
    input wire s_axis_feed_tlast,
    input wire [`BOOK_FEED_DEST_W-1:0] s_axis_feed_tdest,

    // Top-of-book updates
    output wire m_axis_tob_tvalid,
    input wire m_axis_tob_tready,
    output wire [`BOOK_TOB_DATA_W-1:0] m_axis_tob_tdata,
    output wire m_axis_tob_tlast,
    output wire [`BOOK_TOB_DEST_W-1:0] m_axis_tob_tdest,

    // Configuration and status
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`BOOK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`BOOK_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [`BOOK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`BOOK_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    output wire irq
);

  localparam GROUP_W = `BOOK_GROUP_W;

  // Slot phase, low in the read cycle of every slot
  wire slot_phase;

  // Messages and the reset sweep
  wire msg_valid;
  wire [`BOOK_MSG_W-1:0] msg;
  wire sweep_valid;
  wire [BUCKET_BITS-1:0] sweep_addr;

  // Level entries and credits
  wire lvl_valid;
  wire [`BOOK_LVL_W-1:0] lvl;
  wire [1:0] order_credit_return;
  wire level_credit_return;

  // Error reports
  wire order_report_valid;
  wire [GROUP_W-1:0] order_report_group;
  wire [`BOOK_EPOCH_W-1:0] order_report_epoch;
  wire [`BOOK_CODE_W-1:0] order_report_code;
  wire level_report_valid;
  wire [GROUP_W-1:0] level_report_group;
  wire [`BOOK_EPOCH_W-1:0] level_report_epoch;
  wire [`BOOK_CODE_W-1:0] level_report_code;
  wire ingress_count_valid;
  wire [GROUP_W-1:0] ingress_count_group;
  wire [`BOOK_CODE_W-1:0] ingress_count_code;

  // Leaf allocation
  wire [`BOOK_PREFETCH_W-1:0] alloc_count;
  wire [LEAF_BITS-1:0] alloc_head;
  wire alloc_pending;
  wire alloc_take;
  wire [GROUP_W-1:0] alloc_take_group;
  wire alloc_release_valid;
  wire [LEAF_BITS-1:0] alloc_release_leaf;
  wire [GROUP_W-1:0] alloc_release_group;
  wire alloc_clear_valid;
  wire [GROUP_W-1:0] alloc_clear_group;
  wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves;
  wire [`BOOK_LEAF_COUNT_W-1:0] free_leaves;

  // Top table writes and publisher events
  wire top_valid;
  wire [GROUP_W-1:0] top_group;
  wire [`BOOK_ENTRY_W-1:0] top_entry;
  wire [`BOOK_SIDE_W-1:0] top_side_index;
  wire [`BOOK_PRICE_W-1:0] top_price;
  wire [`BOOK_QTY_W-1:0] top_qty;
  wire top_present;
  wire event_valid;
  wire [GROUP_W-1:0] event_group;
  wire [`BOOK_EVENT_W-1:0] event_kind;

  // Registers
  wire [GROUPS*`BOOK_STATE_W-1:0] group_state;
  wire sweep_busy;
  wire [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_ceiling;
  wire [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_count;
  wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] leaf_ceiling;
  wire [GROUPS-1:0] publish_enable;
  wire republish_valid;
  wire [GROUPS-1:0] republish_mask;
  wire seq_write_valid;
  wire [GROUP_W-1:0] seq_write_group;
  wire [`BOOK_SEQ_W-1:0] seq_write_value;
  wire [GROUPS*`BOOK_SEQ_W-1:0] out_seq;

  // Depth reads
  wire depth_req_valid;
  wire depth_req_ready;
  wire [GROUP_W-1:0] depth_req_group;
  wire [`BOOK_ENTRY_W-1:0] depth_req_entry;
  wire [7:0] depth_req_level;
  wire depth_done;
  wire depth_found;
  wire [`BOOK_PRICE_W-1:0] depth_price;
  wire [`BOOK_LQTY_W-1:0] depth_qty;

  adm_book_ingress #(
      .GROUPS(GROUPS),
      .BUCKET_BITS(BUCKET_BITS)
  ) u_ingress (
      .clk(clk),
      .rst(rst),
      .s_axis_feed_tvalid(s_axis_feed_tvalid),
      .s_axis_feed_tready(s_axis_feed_tready),
      .s_axis_feed_tdata(s_axis_feed_tdata),
      .s_axis_feed_tlast(s_axis_feed_tlast),
      .s_axis_feed_tdest(s_axis_feed_tdest),
      .slot_phase(slot_phase),
      .msg_valid(msg_valid),
      .msg(msg),
      .sweep_valid(sweep_valid),
      .sweep_addr(sweep_addr),
      .order_credit_return(order_credit_return),
      .level_credit_return(level_credit_return),
      .order_report_valid(order_report_valid),
      .order_report_group(order_report_group),
      .order_report_epoch(order_report_epoch),
      .order_report_code(order_report_code),
      .level_report_valid(level_report_valid),
      .level_report_group(level_report_group),
      .level_report_epoch(level_report_epoch),
      .level_report_code(level_report_code),
      .count_valid(ingress_count_valid),
      .count_group(ingress_count_group),
      .count_code(ingress_count_code),
      .depth_req_valid(depth_req_valid),
      .depth_req_ready(depth_req_ready),
      .depth_req_group(depth_req_group),
      .depth_req_entry(depth_req_entry),
      .depth_req_level(depth_req_level),
      .group_state(group_state),
      .sweep_busy(sweep_busy)
  );

  adm_book_orders #(
      .GROUPS(GROUPS),
      .BUCKET_BITS(BUCKET_BITS)
  ) u_orders (
      .clk(clk),
      .rst(rst),
      .msg_valid(msg_valid),
      .msg(msg),
      .sweep_valid(sweep_valid),
      .sweep_addr(sweep_addr),
      .lvl_valid(lvl_valid),
      .lvl(lvl),
      .credit_return(order_credit_return),
      .report_valid(order_report_valid),
      .report_group(order_report_group),
      .report_epoch(order_report_epoch),
      .report_code(order_report_code),
      .order_ceiling(order_ceiling),
      .order_count(order_count)
  );

  adm_book_levels #(
      .GROUPS(GROUPS),
      .LEAF_BITS(LEAF_BITS)
  ) u_levels (
      .clk(clk),
      .rst(rst),
      .slot_phase(slot_phase),
      .lvl_valid(lvl_valid),
      .lvl(lvl),
      .credit_return(level_credit_return),
      .alloc_count(alloc_count),
      .alloc_head(alloc_head),
      .alloc_pending(alloc_pending),
      .alloc_take(alloc_take),
      .alloc_take_group(alloc_take_group),
      .alloc_release_valid(alloc_release_valid),
      .alloc_release_leaf(alloc_release_leaf),
      .alloc_release_group(alloc_release_group),
      .alloc_clear_valid(alloc_clear_valid),
      .alloc_clear_group(alloc_clear_group),
      .group_leaves(group_leaves),
      .leaf_ceiling(leaf_ceiling),
      .top_valid(top_valid),
      .top_group(top_group),
      .top_entry(top_entry),
      .top_side_index(top_side_index),
      .top_price(top_price),
      .top_qty(top_qty),
      .top_present(top_present),
      .event_valid(event_valid),
      .event_group(event_group),
      .event_kind(event_kind),
      .report_valid(level_report_valid),
      .report_group(level_report_group),
      .report_epoch(level_report_epoch),
      .report_code(level_report_code),
      .depth_done(depth_done),
      .depth_found(depth_found),
      .depth_price(depth_price),
      .depth_qty(depth_qty)
  );

  adm_book_alloc #(
      .GROUPS(GROUPS),
      .LEAF_BITS(LEAF_BITS)
  ) u_alloc (
      .clk(clk),
      .rst(rst),
      .take(alloc_take),
      .take_group(alloc_take_group),
      .release_valid(alloc_release_valid),
      .release_leaf(alloc_release_leaf),
      .release_group(alloc_release_group),
      .clear_valid(alloc_clear_valid),
      .clear_group(alloc_clear_group),
      .queue_count(alloc_count),
      .queue_head(alloc_head),
      .pending(alloc_pending),
      .group_leaves(group_leaves),
      .free_leaves(free_leaves)
  );

  adm_book_publish #(
      .GROUPS(GROUPS)
  ) u_publish (
      .clk(clk),
      .rst(rst),
      .slot_phase(slot_phase),
      .top_valid(top_valid),
      .top_group(top_group),
      .top_entry(top_entry),
      .top_side_index(top_side_index),
      .top_price(top_price),
      .top_qty(top_qty),
      .top_present(top_present),
      .event_valid(event_valid),
      .event_group(event_group),
      .event_kind(event_kind),
      .m_axis_tob_tvalid(m_axis_tob_tvalid),
      .m_axis_tob_tready(m_axis_tob_tready),
      .m_axis_tob_tdata(m_axis_tob_tdata),
      .m_axis_tob_tlast(m_axis_tob_tlast),
      .m_axis_tob_tdest(m_axis_tob_tdest),
      .publish_enable(publish_enable),
      .republish_valid(republish_valid),
      .republish_mask(republish_mask),
      .seq_write_valid(seq_write_valid),
      .seq_write_group(seq_write_group),
      .seq_write_value(seq_write_value),
      .out_seq(out_seq)
  );

  adm_book_csr #(
      .GROUPS(GROUPS),
      .BUCKET_BITS(BUCKET_BITS),
      .LEAF_BITS(LEAF_BITS)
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
      .irq(irq),
      .ingress_count_valid(ingress_count_valid),
      .ingress_count_group(ingress_count_group),
      .ingress_count_code(ingress_count_code),
      .order_report_valid(order_report_valid),
      .order_report_group(order_report_group),
      .order_report_code(order_report_code),
      .level_report_valid(level_report_valid),
      .level_report_group(level_report_group),
      .level_report_code(level_report_code),
      .group_state(group_state),
      .sweep_busy(sweep_busy),
      .order_ceiling(order_ceiling),
      .order_count(order_count),
      .leaf_ceiling(leaf_ceiling),
      .group_leaves(group_leaves),
      .free_leaves(free_leaves),
      .publish_enable(publish_enable),
      .republish_valid(republish_valid),
      .republish_mask(republish_mask),
      .seq_write_valid(seq_write_valid),
      .seq_write_group(seq_write_group),
      .seq_write_value(seq_write_value),
      .out_seq(out_seq),
      .depth_req_valid(depth_req_valid),
      .depth_req_ready(depth_req_ready),
      .depth_req_group(depth_req_group),
      .depth_req_entry(depth_req_entry),
      .depth_req_level(depth_req_level),
      .depth_done(depth_done),
      .depth_found(depth_found),
      .depth_price(depth_price),
      .depth_qty(depth_qty)
  );

endmodule
