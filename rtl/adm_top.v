// Adamite-IPE implied price engine, one instance
//
// An update enters on s_axis and is validated and committed by ingress into
// the direct book in the store. The scheduler launches one group per slot,
// the store loads that group's book into an image, the two networks pick the
// best path for each of its 42 implied entries, qual filters the winners and
// gates the launch, and conflate sends the changed entries on m_axis.
`include "adm_defs.vh"

module adm_top #(
    parameter GROUPS = 16
) (
    input wire clk,
    input wire rst,
    input wire [3:0] instance_id,

    // Update stream
    input wire s_axis_tvalid,
    output wire s_axis_tready,
    input wire [`ADM_AXIS_DATA_W-1:0] s_axis_tdata,
    input wire s_axis_tlast,
    input wire [`ADM_AXIS_DEST_W-1:0] s_axis_tdest,

    // Quote stream
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire [`ADM_QUOTE_W-1:0] m_axis_tdata,
    output wire m_axis_tlast,

    // Configuration and status
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`ADM_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`ADM_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [`ADM_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`ADM_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // Launch trace
    output wire launch_trace_valid,
    output wire [3:0] launch_trace_group
);

  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Free-running cycle stamp
  wire [`ADM_TIME_W-1:0] timestamp;

  // Commits and group events
  wire commit_valid;
  wire [GROUP_W-1:0] commit_group;
  wire [`ADM_ENTRY_W-1:0] commit_entry;
  wire [`ADM_PRICE_W-1:0] commit_price;
  wire [`ADM_QTY_W-1:0] commit_qty;
  wire commit_clear;
  wire event_valid;
  wire [GROUP_W-1:0] event_group;
  wire [`ADM_TIME_W-1:0] event_arrival;
  wire event_arrival_aged;

  // Drops
  wire drop_valid;
  wire [GROUP_W-1:0] drop_group;
  wire [`ADM_CAUSE_W-1:0] drop_cause;

  // Speculation
  wire spec_open;
  wire [GROUP_W-1:0] spec_group;
  wire [`ADM_SPEC_ID_W-1:0] spec_id;
  wire [`ADM_ENTRY_W-1:0] spec_entry;
  wire [`ADM_PRICE_W-1:0] spec_price;
  wire [`ADM_QTY_W-1:0] spec_qty;
  wire [`ADM_TIME_W-1:0] spec_arrival;
  wire spec_arrival_aged;
  wire resolve_valid;
  wire [`ADM_SPEC_ID_W-1:0] resolve_id;
  wire resolve_commit;
  wire [`ADM_SEQ_W-1:0] resolve_seq;

  // Group state lookups
  wire [GROUP_W-1:0] launch_lookup_group;
  wire [`ADM_STATE_W-1:0] launch_lookup_state;
  wire [`ADM_SEQ_W-1:0] launch_lookup_seq;
  wire [GROUP_W-1:0] status_lookup_group;
  wire [`ADM_STATE_W-1:0] status_lookup_state;
  wire [`ADM_SEQ_W-1:0] status_lookup_expected;
  wire [`ADM_SEQ_W-1:0] status_lookup_last;

  // Configuration
  wire cfg_write_valid;
  wire [GROUP_W-1:0] cfg_write_group;
  wire [GROUP_W-1:0] cfg_lookup_group;
  wire [`ADM_COUNT_W-1:0] cfg_lookup_count;
  wire [`ADM_GENLIM_W-1:0] cfg_lookup_genlim;
  wire [`ADM_WEIGHT_W-1:0] cfg_lookup_weight;
  wire [`ADM_MASK_W-1:0] cfg_lookup_bid_mask;
  wire [`ADM_MASK_W-1:0] cfg_lookup_ask_mask;

  // Load and launch descriptor
  wire load_valid;
  wire [GROUP_W-1:0] load_group;
  wire load_half;
  wire desc_valid;
  wire [GROUP_W-1:0] desc_group;
  wire [`ADM_SEQ_W-1:0] desc_stamp;
  wire desc_live;
  wire [`ADM_COUNT_W-1:0] desc_count;
  wire [`ADM_GENLIM_W-1:0] desc_genlim;
  wire [`ADM_MASK_W-1:0] desc_bid_mask;
  wire [`ADM_MASK_W-1:0] desc_ask_mask;
  wire desc_spec;
  wire [`ADM_SPEC_ID_W-1:0] desc_spec_id;
  wire [`ADM_ENTRY_W-1:0] desc_overlay_entry;
  wire [`ADM_PRICE_W-1:0] desc_overlay_price;
  wire [`ADM_QTY_W-1:0] desc_overlay_qty;
  wire [`ADM_TIME_W-1:0] desc_arrival;
  wire desc_arrival_aged;

  // Image of the launch in the networks
  wire [`ADM_ENTRIES*`ADM_PRICE_W-1:0] image_price;
  wire [`ADM_ENTRIES*`ADM_QTY_W-1:0] image_qty;
  wire [`ADM_ENTRIES-1:0] image_valid;

  // Network results
  wire outright_valid;
  wire [`ADM_ROW_W-1:0] outright_row;
  wire [2-1:0] outright_present;
  wire [2*`ADM_PRICE_W-1:0] outright_price;
  wire [2*`ADM_QTY_W-1:0] outright_qty;
  wire [2*`ADM_GEN_W-1:0] outright_gen;
  wire [2*`ADM_LEGS_W-1:0] outright_legs;
  wire [2-1:0] outright_opp_valid;
  wire [2*`ADM_PRICE_W-1:0] outright_opp_price;
  wire spread_valid;
  wire [`ADM_ROW_W-1:0] spread_row;
  wire [`ADM_SPREAD_LANES-1:0] spread_present;
  wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] spread_price;
  wire [`ADM_SPREAD_LANES*`ADM_QTY_W-1:0] spread_qty;
  wire [`ADM_SPREAD_LANES*`ADM_GEN_W-1:0] spread_gen;
  wire [`ADM_SPREAD_LANES*`ADM_LEGS_W-1:0] spread_legs;
  wire [`ADM_SPREAD_LANES-1:0] spread_opp_valid;
  wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] spread_opp_price;

  // Qualified results of passed launches
  wire qual_valid;
  wire qual_first;
  wire qual_last;
  wire [`ADM_ROW_W-1:0] qual_row;
  wire [GROUP_W-1:0] qual_group;
  wire [`ADM_SEQ_W-1:0] qual_stamp;
  wire [`ADM_BANKS-1:0] qual_present;
  wire [`ADM_BANKS*`ADM_PRICE_W-1:0] qual_price;
  wire [`ADM_BANKS*`ADM_QTY_W-1:0] qual_qty;
  wire [`ADM_BANKS*`ADM_GEN_W-1:0] qual_gen;
  wire [`ADM_BANKS*`ADM_LEGS_W-1:0] qual_legs;

  // Gate outcomes
  wire repend_valid;
  wire [GROUP_W-1:0] repend_group;
  wire [`ADM_TIME_W-1:0] repend_arrival;
  wire repend_arrival_aged;
  wire pass_valid;
  wire [GROUP_W-1:0] pass_group;
  wire [`ADM_SERVICE_W-1:0] pass_service;
  wire squash_valid;
  wire [GROUP_W-1:0] squash_group;

  // Trace
  assign launch_trace_valid = load_valid;
  assign launch_trace_group = {{(4 - GROUP_W) {1'b0}}, load_group};

  adm_ingress #(
      .GROUPS(GROUPS),
      .GROUP_W(GROUP_W)
  ) u_ingress (
      .clk(clk),
      .rst(rst),
      .timestamp(timestamp),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tdest(s_axis_tdest),
      .commit_valid(commit_valid),
      .commit_group(commit_group),
      .commit_entry(commit_entry),
      .commit_price(commit_price),
      .commit_qty(commit_qty),
      .commit_clear(commit_clear),
      .event_valid(event_valid),
      .event_group(event_group),
      .event_arrival(event_arrival),
      .event_arrival_aged(event_arrival_aged),
      .drop_valid(drop_valid),
      .drop_group(drop_group),
      .drop_cause(drop_cause),
      .spec_open(spec_open),
      .spec_group(spec_group),
      .spec_id(spec_id),
      .spec_entry(spec_entry),
      .spec_price(spec_price),
      .spec_qty(spec_qty),
      .spec_arrival(spec_arrival),
      .spec_arrival_aged(spec_arrival_aged),
      .resolve_valid(resolve_valid),
      .resolve_id(resolve_id),
      .resolve_commit(resolve_commit),
      .resolve_seq(resolve_seq),
      .launch_lookup_group(launch_lookup_group),
      .launch_lookup_state(launch_lookup_state),
      .launch_lookup_seq(launch_lookup_seq),
      .status_lookup_group(status_lookup_group),
      .status_lookup_state(status_lookup_state),
      .status_lookup_expected(status_lookup_expected),
      .status_lookup_last(status_lookup_last)
  );

  adm_sched #(
      .GROUPS(GROUPS),
      .GROUP_W(GROUP_W)
  ) u_sched (
      .clk(clk),
      .rst(rst),
      .timestamp(timestamp),
      .event_valid(event_valid),
      .event_group(event_group),
      .event_arrival(event_arrival),
      .event_arrival_aged(event_arrival_aged),
      .cfg_write_valid(cfg_write_valid),
      .cfg_write_group(cfg_write_group),
      .repend_valid(repend_valid),
      .repend_group(repend_group),
      .repend_arrival(repend_arrival),
      .repend_arrival_aged(repend_arrival_aged),
      .spec_open(spec_open),
      .spec_group(spec_group),
      .spec_id(spec_id),
      .spec_entry(spec_entry),
      .spec_price(spec_price),
      .spec_qty(spec_qty),
      .spec_arrival(spec_arrival),
      .spec_arrival_aged(spec_arrival_aged),
      .launch_lookup_group(launch_lookup_group),
      .launch_lookup_state(launch_lookup_state),
      .launch_lookup_seq(launch_lookup_seq),
      .cfg_lookup_group(cfg_lookup_group),
      .cfg_lookup_count(cfg_lookup_count),
      .cfg_lookup_genlim(cfg_lookup_genlim),
      .cfg_lookup_weight(cfg_lookup_weight),
      .cfg_lookup_bid_mask(cfg_lookup_bid_mask),
      .cfg_lookup_ask_mask(cfg_lookup_ask_mask),
      .load_valid(load_valid),
      .load_group(load_group),
      .load_half(load_half),
      .desc_valid(desc_valid),
      .desc_group(desc_group),
      .desc_stamp(desc_stamp),
      .desc_live(desc_live),
      .desc_count(desc_count),
      .desc_genlim(desc_genlim),
      .desc_bid_mask(desc_bid_mask),
      .desc_ask_mask(desc_ask_mask),
      .desc_spec(desc_spec),
      .desc_spec_id(desc_spec_id),
      .desc_overlay_entry(desc_overlay_entry),
      .desc_overlay_price(desc_overlay_price),
      .desc_overlay_qty(desc_overlay_qty),
      .desc_arrival(desc_arrival),
      .desc_arrival_aged(desc_arrival_aged)
  );

  adm_store #(
      .GROUPS(GROUPS),
      .GROUP_W(GROUP_W)
  ) u_store (
      .clk(clk),
      .rst(rst),
      .commit_valid(commit_valid),
      .commit_group(commit_group),
      .commit_entry(commit_entry),
      .commit_price(commit_price),
      .commit_qty(commit_qty),
      .commit_clear(commit_clear),
      .load_valid(load_valid),
      .load_group(load_group),
      .load_half(load_half),
      .image_price(image_price),
      .image_qty(image_qty),
      .image_valid(image_valid)
  );

  adm_net_outright u_net_outright (
      .clk(clk),
      .rst(rst),
      .desc_valid(desc_valid),
      .desc_count(desc_count),
      .desc_genlim(desc_genlim),
      .desc_spec(desc_spec),
      .desc_overlay_entry(desc_overlay_entry),
      .desc_overlay_price(desc_overlay_price),
      .desc_overlay_qty(desc_overlay_qty),
      .image_price(image_price),
      .image_qty(image_qty),
      .image_valid(image_valid),
      .out_valid(outright_valid),
      .out_row(outright_row),
      .out_present(outright_present),
      .out_price(outright_price),
      .out_qty(outright_qty),
      .out_gen(outright_gen),
      .out_legs(outright_legs),
      .out_opp_valid(outright_opp_valid),
      .out_opp_price(outright_opp_price)
  );

  adm_net_spread u_net_spread (
      .clk(clk),
      .rst(rst),
      .desc_valid(desc_valid),
      .desc_count(desc_count),
      .desc_genlim(desc_genlim),
      .desc_spec(desc_spec),
      .desc_overlay_entry(desc_overlay_entry),
      .desc_overlay_price(desc_overlay_price),
      .desc_overlay_qty(desc_overlay_qty),
      .image_price(image_price),
      .image_qty(image_qty),
      .image_valid(image_valid),
      .out_valid(spread_valid),
      .out_row(spread_row),
      .out_present(spread_present),
      .out_price(spread_price),
      .out_qty(spread_qty),
      .out_gen(spread_gen),
      .out_legs(spread_legs),
      .out_opp_valid(spread_opp_valid),
      .out_opp_price(spread_opp_price)
  );

  adm_qual #(
      .GROUPS(GROUPS),
      .GROUP_W(GROUP_W)
  ) u_qual (
      .clk(clk),
      .rst(rst),
      .timestamp(timestamp),
      .desc_valid(desc_valid),
      .desc_group(desc_group),
      .desc_stamp(desc_stamp),
      .desc_live(desc_live),
      .desc_bid_mask(desc_bid_mask),
      .desc_ask_mask(desc_ask_mask),
      .desc_spec(desc_spec),
      .desc_spec_id(desc_spec_id),
      .desc_arrival(desc_arrival),
      .desc_arrival_aged(desc_arrival_aged),
      .spec_open(spec_open),
      .spec_id(spec_id),
      .resolve_valid(resolve_valid),
      .resolve_id(resolve_id),
      .resolve_commit(resolve_commit),
      .resolve_seq(resolve_seq),
      .outright_valid(outright_valid),
      .outright_row(outright_row),
      .outright_present(outright_present),
      .outright_price(outright_price),
      .outright_qty(outright_qty),
      .outright_gen(outright_gen),
      .outright_legs(outright_legs),
      .outright_opp_valid(outright_opp_valid),
      .outright_opp_price(outright_opp_price),
      .spread_valid(spread_valid),
      .spread_row(spread_row),
      .spread_present(spread_present),
      .spread_price(spread_price),
      .spread_qty(spread_qty),
      .spread_gen(spread_gen),
      .spread_legs(spread_legs),
      .spread_opp_valid(spread_opp_valid),
      .spread_opp_price(spread_opp_price),
      .qual_valid(qual_valid),
      .qual_first(qual_first),
      .qual_last(qual_last),
      .qual_row(qual_row),
      .qual_group(qual_group),
      .qual_stamp(qual_stamp),
      .qual_present(qual_present),
      .qual_price(qual_price),
      .qual_qty(qual_qty),
      .qual_gen(qual_gen),
      .qual_legs(qual_legs),
      .repend_valid(repend_valid),
      .repend_group(repend_group),
      .repend_arrival(repend_arrival),
      .repend_arrival_aged(repend_arrival_aged),
      .pass_valid(pass_valid),
      .pass_group(pass_group),
      .pass_service(pass_service),
      .squash_valid(squash_valid),
      .squash_group(squash_group)
  );

  adm_conflate #(
      .GROUPS(GROUPS),
      .GROUP_W(GROUP_W)
  ) u_conflate (
      .clk(clk),
      .rst(rst),
      .instance_id(instance_id),
      .qual_valid(qual_valid),
      .qual_first(qual_first),
      .qual_last(qual_last),
      .qual_row(qual_row),
      .qual_group(qual_group),
      .qual_stamp(qual_stamp),
      .qual_present(qual_present),
      .qual_price(qual_price),
      .qual_qty(qual_qty),
      .qual_gen(qual_gen),
      .qual_legs(qual_legs),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  adm_csr #(
      .GROUPS(GROUPS),
      .GROUP_W(GROUP_W)
  ) u_csr (
      .clk(clk),
      .rst(rst),
      .instance_id(instance_id),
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
      .timestamp(timestamp),
      .cfg_write_valid(cfg_write_valid),
      .cfg_write_group(cfg_write_group),
      .cfg_lookup_group(cfg_lookup_group),
      .cfg_lookup_count(cfg_lookup_count),
      .cfg_lookup_genlim(cfg_lookup_genlim),
      .cfg_lookup_weight(cfg_lookup_weight),
      .cfg_lookup_bid_mask(cfg_lookup_bid_mask),
      .cfg_lookup_ask_mask(cfg_lookup_ask_mask),
      .status_lookup_group(status_lookup_group),
      .status_lookup_state(status_lookup_state),
      .status_lookup_expected(status_lookup_expected),
      .status_lookup_last(status_lookup_last),
      .grant_valid(load_valid),
      .grant_group(load_group),
      .drop_valid(drop_valid),
      .drop_group(drop_group),
      .drop_cause(drop_cause),
      .pass_valid(pass_valid),
      .pass_group(pass_group),
      .pass_service(pass_service),
      .squash_valid(squash_valid),
      .squash_group(squash_group)
  );

endmodule
