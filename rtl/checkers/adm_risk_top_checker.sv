// Port rules of the risk gate
`include "adm_risk_defs.vh"

module adm_risk_top_checker (
    input logic clk,
    input logic rst,
    input logic s_axis_order_tvalid,
    input logic s_axis_order_tready,
    input logic m_axis_order_tvalid,
    input logic m_axis_order_tready,
    input logic [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata,
    input logic m_axis_reject_tvalid,
    input logic m_axis_reject_tready,
    input logic [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata,
    input logic s_axis_exec_tvalid,
    input logic s_axis_exec_tready,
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
    input logic irq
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
      && $stable(m_axis_order_tdata));

  a_reject_held :
  assert property (disable iff (rst)
      m_axis_reject_tvalid && !m_axis_reject_tready |=> m_axis_reject_tvalid
      && $stable(m_axis_reject_tdata));

  a_exec_held :
  assert property (disable iff (rst)
      m_axis_exec_tvalid && !m_axis_exec_tready |=> m_axis_exec_tvalid
      && $stable(m_axis_exec_tdata));

  // Reject beats carry a reason and zero reserved bits
  a_reject_reason :
  assert property (disable iff (rst)
      m_axis_reject_tvalid |-> m_axis_reject_tdata[`RISK_REJECT_REASON] != `RISK_REASON_NONE
      && m_axis_reject_tdata[`RISK_REJECT_REASON] < `RISK_REASONS
      && m_axis_reject_tdata[43:42] == 2'b00 && m_axis_reject_tdata[47] == 1'b0
      && m_axis_reject_tdata[55:52] == 4'h0 && m_axis_reject_tdata[63:61] == 3'b000);

  // AXI4-Lite responses held until taken
  a_b_held :
  assert property (disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_held :
  assert property (disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata)
      && $stable(s_axil_rresp));

endmodule

bind adm_risk_top adm_risk_top_checker u_top_checker (
    .clk(clk),
    .rst(rst),
    .s_axis_order_tvalid(s_axis_order_tvalid),
    .s_axis_order_tready(s_axis_order_tready),
    .m_axis_order_tvalid(m_axis_order_tvalid),
    .m_axis_order_tready(m_axis_order_tready),
    .m_axis_order_tdata(m_axis_order_tdata),
    .m_axis_reject_tvalid(m_axis_reject_tvalid),
    .m_axis_reject_tready(m_axis_reject_tready),
    .m_axis_reject_tdata(m_axis_reject_tdata),
    .s_axis_exec_tvalid(s_axis_exec_tvalid),
    .s_axis_exec_tready(s_axis_exec_tready),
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
    .irq(irq)
);
