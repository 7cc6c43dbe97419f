// Output FIFOs and master ports of the risk gate
`include "adm_risk_defs.vh"

module adm_risk_egress (
    input wire clk,
    input wire rst,

    // Decisions
    input wire dec_valid,
    input wire [1:0] dec_port,
    input wire [`RISK_ORDER_DATA_W-1:0] dec_data,

    // Passed orders
    output wire m_axis_order_tvalid,
    input wire m_axis_order_tready,
    output wire [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata,

    // Rejects
    output wire m_axis_reject_tvalid,
    input wire m_axis_reject_tready,
    output wire [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata,

    // Applied reports
    output wire m_axis_exec_tvalid,
    input wire m_axis_exec_tready,
    output wire [`RISK_EXEC_DATA_W-1:0] m_axis_exec_tdata,

    // Handovers
    output wire order_pop,
    output wire reject_pop,
    output wire exec_pop
);

  localparam [1:0] PORT_ORDER = 2'd0;
  localparam [1:0] PORT_REJECT = 2'd1;
  localparam [1:0] PORT_EXEC = 2'd2;

  wire order_write = dec_valid && (dec_port == PORT_ORDER);
  wire reject_write = dec_valid && (dec_port == PORT_REJECT);
  wire exec_write = dec_valid && (dec_port == PORT_EXEC);

  // FIFO status, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire order_full;
  wire reject_full;
  wire exec_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Passed orders
  adm_risk_fifo #(
      .WIDTH(`RISK_ORDER_DATA_W),
      .DEPTH(`RISK_FIFO_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst(rst),
      .wr_en(order_write),
      .wr_data(dec_data),
      .full(order_full),
      .rd_valid(m_axis_order_tvalid),
      .rd_ready(m_axis_order_tready),
      .rd_data(m_axis_order_tdata)
  );

  // Rejects
  adm_risk_fifo #(
      .WIDTH(`RISK_REJECT_DATA_W),
      .DEPTH(`RISK_FIFO_DEPTH)
  ) u_reject_fifo (
      .clk(clk),
      .rst(rst),
      .wr_en(reject_write),
      .wr_data(dec_data[`RISK_REJECT_DATA_W-1:0]),
      .full(reject_full),
      .rd_valid(m_axis_reject_tvalid),
      .rd_ready(m_axis_reject_tready),
      .rd_data(m_axis_reject_tdata)
  );

  // Applied reports
  adm_risk_fifo #(
      .WIDTH(`RISK_EXEC_DATA_W),
      .DEPTH(`RISK_FIFO_DEPTH)
  ) u_exec_fifo (
      .clk(clk),
      .rst(rst),
      .wr_en(exec_write),
      .wr_data(dec_data[`RISK_EXEC_DATA_W-1:0]),
      .full(exec_full),
      .rd_valid(m_axis_exec_tvalid),
      .rd_ready(m_axis_exec_tready),
      .rd_data(m_axis_exec_tdata)
  );

  assign order_pop  = m_axis_order_tvalid && m_axis_order_tready;
  assign reject_pop = m_axis_reject_tvalid && m_axis_reject_tready;
  assign exec_pop   = m_axis_exec_tvalid && m_axis_exec_tready;

endmodule
