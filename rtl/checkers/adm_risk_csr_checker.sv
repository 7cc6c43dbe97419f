// Bound assertions for adm_risk_csr
`include "adm_risk_defs.vh"

module adm_risk_csr_checker #(
    parameter GROUPS = 16
) (
    input logic clk,
    input logic rst,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [`RISK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [`RISK_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`RISK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`RISK_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic [`RISK_GROUP_FIELD_W-1:0] cfg_group,
    input logic [`RISK_CFG_W-1:0] cfg_data,
    input logic control_kill,
    input logic thr_write,
    input logic [`RISK_GROUP_FIELD_W-1:0] thr_group,
    input logic adj_valid,
    input logic adj_accept,
    input logic ev_valid,
    input logic [`RISK_KIND_W-1:0] ev_kind,
    input logic ev_unexpected,
    input logic ev_overfill,
    input logic ev_saturated,
    input logic irq,
    input logic kill_on_error_reg,
    input logic [`RISK_STATUS_W-1:0] status_reg
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  wire aw_done = s_axil_awvalid && s_axil_awready;
  wire w_done = s_axil_wvalid && s_axil_wready;
  wire b_done = s_axil_bvalid && s_axil_bready;
  wire ar_done = s_axil_arvalid && s_axil_arready;
  wire r_done = s_axil_rvalid && s_axil_rready;

  // Write halves seen on the ports and not yet answered
  logic aw_open;
  logic w_open;
  logic both_open_q;
  logic [`RISK_AXIL_ADDR_W-1:0] write_addr;
  logic [`RISK_AXIL_DATA_W-1:0] write_data;
  logic [1:0] reads_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_open <= 1'b0;
      w_open <= 1'b0;
      both_open_q <= 1'b0;
      reads_open <= 2'd0;
    end else begin
      if (aw_done) begin
        aw_open <= 1'b1;
        write_addr <= s_axil_awaddr;
      end else if (b_done) begin
        aw_open <= 1'b0;
      end
      if (w_done) begin
        w_open <= 1'b1;
        write_data <= s_axil_wdata;
      end else if (b_done) begin
        w_open <= 1'b0;
      end
      both_open_q <= aw_open && w_open;
      reads_open  <= reads_open + (ar_done ? 2'd1 : 2'd0) - (r_done ? 2'd1 : 2'd0);
    end
  end

  // The cycle after the later of the two handshakes
  wire write_applies = aw_open && w_open && !both_open_q;
  wire [`RISK_AXIL_ADDR_W-1:0] write_word = {write_addr[`RISK_AXIL_ADDR_W-1:2], 2'b00};
  wire write_is_adjust = write_word == `RISK_REG_POS_ADJUST;
  wire write_is_control = write_word == `RISK_REG_CONTROL;
  wire write_is_status = write_word == `RISK_REG_STATUS;

  wire ev_error = ev_valid && (ev_kind != `RISK_KIND_ORDER) &&
      (((ev_kind == `RISK_KIND_EXEC) && (ev_overfill || ev_unexpected)) || ev_saturated);

  // Kill and status one cycle back, with the writes that may clear them.
  // Reset leaves nothing to clear, so a reset never counts as a clear.
  logic kill_q;
  logic kill_clear_q;
  logic [`RISK_STATUS_W-1:0] status_q;
  logic status_clear_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      kill_q <= 1'b1;
      kill_clear_q <= 1'b0;
      status_q <= '0;
      status_clear_q <= 1'b0;
    end else begin
      kill_q <= control_kill;
      kill_clear_q <= write_applies && write_is_control && !write_data[`RISK_CONTROL_KILL];
      status_q <= status_reg;
      status_clear_q <= write_applies && write_is_status;
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0)
                   rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_kill_after_reset :
  assert property (disable iff (1'b0) rst |=> control_kill);
  a_no_pulse_after_reset :
  assert property (disable iff (1'b0) rst |=> !thr_write && !adj_valid);

  default disable iff (rst || rst_sampled);

  // Host side of the handshakes
  a_host_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_host_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata));
  a_host_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // One write at a time
  a_aw_one_open :
  assert property (s_axil_awready |-> !aw_open);
  a_w_one_open :
  assert property (s_axil_wready |-> !w_open);
  a_b_needs_write :
  assert property (s_axil_bvalid |-> aw_open && w_open);
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_b_legal :
  assert property (s_axil_bvalid |-> (s_axil_bresp == `RISK_RESP_OKAY) ||
                   (s_axil_bresp == `RISK_RESP_SLVERR));
  a_b_after_write :
  assert property (write_applies && !write_is_adjust |=> s_axil_bvalid);
  a_b_only_once :
  assert property (b_done |=> !s_axil_bvalid);

  // One read at a time
  a_read_one_open :
  assert property (reads_open <= 2'd1);
  a_arready_idle :
  assert property (s_axil_arready |-> reads_open == 2'd0);
  a_r_needs_read :
  assert property (s_axil_rvalid |-> reads_open == 2'd1);
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_r_legal :
  assert property (s_axil_rvalid |-> (s_axil_rresp == `RISK_RESP_OKAY) ||
                   (s_axil_rresp == `RISK_RESP_SLVERR));
  a_r_error_zero :
  assert property (s_axil_rvalid && (s_axil_rresp != `RISK_RESP_OKAY) |-> s_axil_rdata == '0);
  a_read_answered :
  assert property (ar_done |=> ##1 s_axil_rvalid);

  // Throttle pulse in the cycle before the write takes effect
  a_thr_when_applied :
  assert property (thr_write |-> write_applies && (int'(thr_group) < GROUPS));
  a_thr_pulse :
  assert property (thr_write |=> !thr_write);

  // Adjustments
  a_adj_when_applied :
  assert property (adj_valid |-> write_applies && write_is_adjust);
  a_adj_taken :
  assert property (adj_valid |-> adj_accept);
  a_adj_pulse :
  assert property (adj_valid |=> !adj_valid);
  a_adj_accept_offered :
  assert property (adj_accept |-> adj_valid);
  a_adj_b_after_event :
  assert property (s_axil_bvalid && !$past(
      s_axil_bvalid
  ) && write_is_adjust |-> $past(
      ev_valid && (ev_kind == `RISK_KIND_ADJUST)
  ));

  // Configuration of a group outside the instance
  a_cfg_outside_zero :
  assert property (int'(cfg_group) >= GROUPS |-> cfg_data == '0);

  // Kill and status
  a_kill_cleared_by_write :
  assert property (kill_q && !control_kill |-> kill_clear_q);
  a_error_kill :
  assert property (ev_error && kill_on_error_reg |=> control_kill);
  a_status_set :
  assert property (ev_error |=> status_reg != '0);
  a_status_cleared_by_write :
  assert property ((status_q & ~status_reg) != '0 |-> status_clear_q);
  a_irq_needs_status :
  assert property (irq |-> status_reg != '0);

endmodule

bind adm_risk_csr adm_risk_csr_checker #(
    .GROUPS(GROUPS)
) u_adm_risk_csr_checker (
    .clk(clk),
    .rst(rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .cfg_group(cfg_group),
    .cfg_data(cfg_data),
    .control_kill(control_kill),
    .thr_write(thr_write),
    .thr_group(thr_group),
    .adj_valid(adj_valid),
    .adj_accept(adj_accept),
    .ev_valid(ev_valid),
    .ev_kind(ev_kind),
    .ev_unexpected(ev_unexpected),
    .ev_overfill(ev_overfill),
    .ev_saturated(ev_saturated),
    .irq(irq),
    .kill_on_error_reg(kill_on_error_reg),
    .status_reg(status_reg)
);
