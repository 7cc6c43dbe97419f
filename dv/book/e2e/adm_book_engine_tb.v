// Order-book builder driving the engine through m_axis_tob, one clock, a reset each
module adm_book_engine_tb #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12,
    parameter LEAF_BITS = 10
) (
    input wire clk,
    input wire rst_book,
    input wire rst_engine,
    input wire [3:0] instance_id,

    // Market-by-order feed into the builder
    input wire s_axis_feed_tvalid,
    output wire s_axis_feed_tready,
    input wire [FEED_DATA_W-1:0] s_axis_feed_tdata,
    input wire s_axis_feed_tlast,
    input wire [DEST_W-1:0] s_axis_feed_tdest,

    // The link, brought out for the monitors only
    output wire m_axis_tob_tvalid,
    output wire m_axis_tob_tready,
    output wire [TOB_DATA_W-1:0] m_axis_tob_tdata,
    output wire m_axis_tob_tlast,
    output wire [DEST_W-1:0] m_axis_tob_tdest,

    // Implied quotes out of the engine
    output wire m_axis_tvalid,
    input wire m_axis_tready,
    output wire [QUOTE_W-1:0] m_axis_tdata,
    output wire m_axis_tlast,

    // Builder registers
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    input wire [AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // Engine registers
    input wire engine_s_axil_awvalid,
    output wire engine_s_axil_awready,
    input wire [AXIL_ADDR_W-1:0] engine_s_axil_awaddr,
    input wire [2:0] engine_s_axil_awprot,
    input wire engine_s_axil_wvalid,
    output wire engine_s_axil_wready,
    input wire [AXIL_DATA_W-1:0] engine_s_axil_wdata,
    input wire [3:0] engine_s_axil_wstrb,
    output wire engine_s_axil_bvalid,
    input wire engine_s_axil_bready,
    output wire [1:0] engine_s_axil_bresp,
    input wire engine_s_axil_arvalid,
    output wire engine_s_axil_arready,
    input wire [AXIL_ADDR_W-1:0] engine_s_axil_araddr,
    input wire [2:0] engine_s_axil_arprot,
    output wire engine_s_axil_rvalid,
    input wire engine_s_axil_rready,
    output wire [AXIL_DATA_W-1:0] engine_s_axil_rdata,
    output wire [1:0] engine_s_axil_rresp,

    output wire launch_trace_valid,
    output wire [3:0] launch_trace_group,
    output wire irq
);

  // Port widths of the two interface specifications
  localparam FEED_DATA_W = 128;
  localparam TOB_DATA_W = 64;
  localparam DEST_W = 4;
  localparam QUOTE_W = 128;
  localparam AXIL_ADDR_W = 12;
  localparam AXIL_DATA_W = 32;

  adm_book_top #(
      .GROUPS(GROUPS),
      .BUCKET_BITS(BUCKET_BITS),
      .LEAF_BITS(LEAF_BITS)
  ) u_book (
      .clk(clk),
      .rst(rst_book),
      .s_axis_feed_tvalid(s_axis_feed_tvalid),
      .s_axis_feed_tready(s_axis_feed_tready),
      .s_axis_feed_tdata(s_axis_feed_tdata),
      .s_axis_feed_tlast(s_axis_feed_tlast),
      .s_axis_feed_tdest(s_axis_feed_tdest),
      .m_axis_tob_tvalid(m_axis_tob_tvalid),
      .m_axis_tob_tready(m_axis_tob_tready),
      .m_axis_tob_tdata(m_axis_tob_tdata),
      .m_axis_tob_tlast(m_axis_tob_tlast),
      .m_axis_tob_tdest(m_axis_tob_tdest),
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
      .irq(irq)
  );

  adm_top #(
      .GROUPS(GROUPS)
  ) u_engine (
      .clk(clk),
      .rst(rst_engine),
      .instance_id(instance_id),
      .s_axis_tvalid(m_axis_tob_tvalid),
      .s_axis_tready(m_axis_tob_tready),
      .s_axis_tdata(m_axis_tob_tdata),
      .s_axis_tlast(m_axis_tob_tlast),
      .s_axis_tdest(m_axis_tob_tdest),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .s_axil_awvalid(engine_s_axil_awvalid),
      .s_axil_awready(engine_s_axil_awready),
      .s_axil_awaddr(engine_s_axil_awaddr),
      .s_axil_awprot(engine_s_axil_awprot),
      .s_axil_wvalid(engine_s_axil_wvalid),
      .s_axil_wready(engine_s_axil_wready),
      .s_axil_wdata(engine_s_axil_wdata),
      .s_axil_wstrb(engine_s_axil_wstrb),
      .s_axil_bvalid(engine_s_axil_bvalid),
      .s_axil_bready(engine_s_axil_bready),
      .s_axil_bresp(engine_s_axil_bresp),
      .s_axil_arvalid(engine_s_axil_arvalid),
      .s_axil_arready(engine_s_axil_arready),
      .s_axil_araddr(engine_s_axil_araddr),
      .s_axil_arprot(engine_s_axil_arprot),
      .s_axil_rvalid(engine_s_axil_rvalid),
      .s_axil_rready(engine_s_axil_rready),
      .s_axil_rdata(engine_s_axil_rdata),
      .s_axil_rresp(engine_s_axil_rresp),
      .launch_trace_valid(launch_trace_valid),
      .launch_trace_group(launch_trace_group)
  );

endmodule
