// Bound assertions for adm_risk_egress
`include "adm_risk_defs.vh"

module adm_risk_egress_checker (
    input logic clk,
    input logic rst,
    input logic dec_valid,
    input logic [1:0] dec_port,
    input logic [`RISK_ORDER_DATA_W-1:0] dec_data,
    input logic m_axis_order_tvalid,
    input logic m_axis_order_tready,
    input logic [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata,
    input logic m_axis_reject_tvalid,
    input logic m_axis_reject_tready,
    input logic [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata,
    input logic m_axis_exec_tvalid,
    input logic m_axis_exec_tready,
    input logic [`RISK_EXEC_DATA_W-1:0] m_axis_exec_tdata,
    input logic order_pop,
    input logic reject_pop,
    input logic exec_pop,
    input logic order_full,
    input logic reject_full,
    input logic exec_full
);

  localparam COUNT_W = $clog2(`RISK_FIFO_DEPTH + 1) + 1;
  localparam [COUNT_W-1:0] DEPTH = `RISK_FIFO_DEPTH;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  wire order_write = dec_valid && (dec_port == 2'd0);
  wire reject_write = dec_valid && (dec_port == 2'd1);
  wire exec_write = dec_valid && (dec_port == 2'd2);

  // Occupancy of each FIFO, counted from writes and handovers alone
  logic [COUNT_W-1:0] order_count_reg;
  logic [COUNT_W-1:0] reject_count_reg;
  logic [COUNT_W-1:0] exec_count_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_count_reg  <= '0;
      reject_count_reg <= '0;
      exec_count_reg   <= '0;
    end else begin
      order_count_reg  <= order_count_reg + COUNT_W'(order_write) - COUNT_W'(order_pop);
      reject_count_reg <= reject_count_reg + COUNT_W'(reject_write) - COUNT_W'(reject_pop);
      exec_count_reg   <= exec_count_reg + COUNT_W'(exec_write) - COUNT_W'(exec_pop);
    end
  end

  // Beats each FIFO should hold, oldest at the head
  localparam PTR_W = $clog2(`RISK_FIFO_DEPTH);

  logic [`RISK_ORDER_DATA_W-1:0] order_model[`RISK_FIFO_DEPTH];
  logic [`RISK_REJECT_DATA_W-1:0] reject_model[`RISK_FIFO_DEPTH];
  logic [`RISK_EXEC_DATA_W-1:0] exec_model[`RISK_FIFO_DEPTH];
  logic [PTR_W-1:0] order_head_reg;
  logic [PTR_W-1:0] reject_head_reg;
  logic [PTR_W-1:0] exec_head_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_head_reg  <= '0;
      reject_head_reg <= '0;
      exec_head_reg   <= '0;
    end else begin
      if (order_write) begin
        order_model[order_head_reg+PTR_W'(order_count_reg)] <= dec_data;
      end
      if (reject_write) begin
        reject_model[reject_head_reg+PTR_W'(reject_count_reg)] <= dec_data[`RISK_REJECT_DATA_W-1:0];
      end
      if (exec_write) begin
        exec_model[exec_head_reg+PTR_W'(exec_count_reg)] <= dec_data[`RISK_EXEC_DATA_W-1:0];
      end
      order_head_reg  <= order_head_reg + PTR_W'(order_pop);
      reject_head_reg <= reject_head_reg + PTR_W'(reject_pop);
      exec_head_reg   <= exec_head_reg + PTR_W'(exec_pop);
    end
  end

  // Reset
  a_valid_low_in_reset :
  assert property (disable iff (1'b0)
                   rst |-> !m_axis_order_tvalid && !m_axis_reject_tvalid && !m_axis_exec_tvalid);
  a_empty_after_reset :
  assert property (disable iff (1'b0)
                   rst |=> !m_axis_order_tvalid && !m_axis_reject_tvalid && !m_axis_exec_tvalid);

  default disable iff (rst || rst_sampled);

  // Decisions
  a_port_legal :
  assert property (dec_valid |-> dec_port != 2'd3);
  a_order_no_overflow :
  assert property (order_write && order_full |-> order_pop);
  a_reject_no_overflow :
  assert property (reject_write && reject_full |-> reject_pop);
  a_exec_no_overflow :
  assert property (exec_write && exec_full |-> exec_pop);

  a_order_never_full :
  assert property (!(order_write && order_full));
  a_reject_never_full :
  assert property (!(reject_write && reject_full));
  a_exec_never_full :
  assert property (!(exec_write && exec_full));

  // Occupancy
  a_order_count :
  assert property ((order_count_reg <= DEPTH) && (m_axis_order_tvalid == (order_count_reg != '0)) &&
                   (order_full == (order_count_reg == DEPTH)));
  a_reject_count :
  assert property ((reject_count_reg <= DEPTH) &&
                   (m_axis_reject_tvalid == (reject_count_reg != '0)) &&
                   (reject_full == (reject_count_reg == DEPTH)));
  a_exec_count :
  assert property ((exec_count_reg <= DEPTH) && (m_axis_exec_tvalid == (exec_count_reg != '0)) &&
                   (exec_full == (exec_count_reg == DEPTH)));

  // Every beat leaves once, in write order and unchanged
  a_order_in_order :
  assert property (m_axis_order_tvalid |-> m_axis_order_tdata == order_model[order_head_reg]);
  a_reject_in_order :
  assert property (m_axis_reject_tvalid |-> m_axis_reject_tdata == reject_model[reject_head_reg]);
  a_exec_in_order :
  assert property (m_axis_exec_tvalid |-> m_axis_exec_tdata == exec_model[exec_head_reg]);

  // A beat written to an empty FIFO is offered at the next edge
  a_order_cut_through :
  assert property (order_write && !m_axis_order_tvalid |=>
                   m_axis_order_tvalid && (m_axis_order_tdata == $past(
      dec_data
  )));
  a_reject_cut_through :
  assert property (reject_write && !m_axis_reject_tvalid |=>
                   m_axis_reject_tvalid &&
                   (m_axis_reject_tdata == $past(
      dec_data[`RISK_REJECT_DATA_W-1:0]
  )));
  a_exec_cut_through :
  assert property (exec_write && !m_axis_exec_tvalid |=>
                   m_axis_exec_tvalid &&
                   (m_axis_exec_tdata == $past(
      dec_data[`RISK_EXEC_DATA_W-1:0]
  )));

  // Handshakes
  a_order_stall :
  assert property (m_axis_order_tvalid && !m_axis_order_tready |=> m_axis_order_tvalid && $stable(
      m_axis_order_tdata
  ));
  a_reject_stall :
  assert property (m_axis_reject_tvalid && !m_axis_reject_tready |=>
                   m_axis_reject_tvalid && $stable(
      m_axis_reject_tdata
  ));
  a_exec_stall :
  assert property (m_axis_exec_tvalid && !m_axis_exec_tready |=> m_axis_exec_tvalid && $stable(
      m_axis_exec_tdata
  ));
  a_pops :
  assert property ((order_pop == (m_axis_order_tvalid && m_axis_order_tready)) &&
                   (reject_pop == (m_axis_reject_tvalid && m_axis_reject_tready)) &&
                   (exec_pop == (m_axis_exec_tvalid && m_axis_exec_tready)));

endmodule

bind adm_risk_egress adm_risk_egress_checker u_adm_risk_egress_checker (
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
    .exec_pop(exec_pop),
    .order_full(order_full),
    .reject_full(reject_full),
    .exec_full(exec_full)
);
