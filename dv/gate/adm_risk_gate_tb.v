// Synthesized adm_risk_top with its size as parameters for the testbench
`include "adm_risk_defs.vh"

module adm_risk_gate_tb #(
    // The netlist has no parameters left, so the testbench reads the size
    // here. It must be the size the netlist was synthesized at, which the
    // gate reset test checks against INFO.
    /* verilator lint_off UNUSEDPARAM */
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst,

    input wire s_axis_order_tvalid,
    output wire s_axis_order_tready,
    input wire [`RISK_ORDER_DATA_W-1:0] s_axis_order_tdata,

    output wire m_axis_order_tvalid,
    input wire m_axis_order_tready,
    output wire [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata,

    output wire m_axis_reject_tvalid,
    input wire m_axis_reject_tready,
    output wire [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata,

    input wire s_axis_exec_tvalid,
    output wire s_axis_exec_tready,
    input wire [`RISK_EXEC_DATA_W-1:0] s_axis_exec_tdata,

    output wire m_axis_exec_tvalid,
    input wire m_axis_exec_tready,
    output wire [`RISK_EXEC_DATA_W-1:0] m_axis_exec_tdata,

    input wire s_axis_ref_tvalid,
    output wire s_axis_ref_tready,
    input wire [`RISK_REF_DATA_W-1:0] s_axis_ref_tdata,
    input wire s_axis_ref_tlast,
    input wire [`RISK_REF_DEST_W-1:0] s_axis_ref_tdest,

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

    input  wire kill_in,
    output wire irq
);

  adm_risk_top u_gate (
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
      .s_axis_ref_tvalid(s_axis_ref_tvalid),
      .s_axis_ref_tready(s_axis_ref_tready),
      .s_axis_ref_tdata(s_axis_ref_tdata),
      .s_axis_ref_tlast(s_axis_ref_tlast),
      .s_axis_ref_tdest(s_axis_ref_tdest),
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
      .kill_in(kill_in),
      .irq(irq)
  );

endmodule
