// Bound assertions for adm_csr
`include "adm_defs.vh"

module adm_csr_checker #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4
) (
    input logic clk,
    input logic rst,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [`ADM_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [`ADM_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`ADM_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`ADM_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic [`ADM_TIME_W-1:0] timestamp,
    input logic cfg_write_valid,
    input logic [GROUP_W-1:0] cfg_write_group,
    input logic [`ADM_COUNT_W-1:0] cfg_lookup_count,
    input logic [`ADM_GENLIM_W-1:0] cfg_lookup_genlim,
    input logic [`ADM_WEIGHT_W-1:0] cfg_lookup_weight
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  wire write_done = s_axil_awvalid && s_axil_awready;
  wire read_done = s_axil_arvalid && s_axil_arready;

  // Reads in flight, counted from the handshakes
  logic [1:0] reads_open;
  always_ff @(posedge clk) begin
    if (rst) begin
      reads_open <= 2'd0;
    end else begin
      reads_open <= reads_open + (read_done ? 2'd1 : 2'd0) -
          ((s_axil_rvalid && s_axil_rready) ? 2'd1 : 2'd0);
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0)
                   rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid);
  a_no_response_after_reset :
  assert property (disable iff (1'b0) rst |=> !s_axil_bvalid && !s_axil_rvalid && !cfg_write_valid);
  a_timestamp_reset :
  assert property (disable iff (1'b0) rst |=> timestamp == '0);

  default disable iff (rst || rst_sampled);

  // Host side of the handshakes
  a_host_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_host_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata));
  a_host_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // Write channel
  a_write_together :
  assert property (s_axil_awready == s_axil_wready);
  a_write_needs_both :
  assert property (s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);
  a_write_one_open :
  assert property (s_axil_awready |-> !s_axil_bvalid);
  a_write_accepted :
  assert property (s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid |-> s_axil_awready);
  a_b_after_write :
  assert property (s_axil_bvalid && !$past(s_axil_bvalid) |-> $past(write_done));
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_b_legal :
  assert property (s_axil_bvalid |-> (s_axil_bresp == `ADM_RESP_OKAY) ||
                   (s_axil_bresp == `ADM_RESP_SLVERR));
  a_cfg_pulse_after_write :
  assert property (cfg_write_valid |-> $past(write_done) && (int'(cfg_write_group) < GROUPS));

  // Read channel
  a_read_one_open :
  assert property (reads_open <= 2'd1);
  a_read_no_overlap :
  assert property (s_axil_arready |-> !s_axil_rvalid && (reads_open == 2'd0));
  a_r_after_read :
  assert property (s_axil_rvalid |-> reads_open == 2'd1);
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_r_unmapped_zero :
  assert property (s_axil_rvalid && (s_axil_rresp != `ADM_RESP_OKAY) |->
                   (s_axil_rresp == `ADM_RESP_SLVERR) && (s_axil_rdata == '0));
  a_read_progress :
  assert property (read_done |-> ##[1:2] s_axil_rvalid);

  // Configuration stays in range
  a_count_range :
  assert property (cfg_lookup_count >= 3'd2 && cfg_lookup_count <= 3'd6);
  a_genlim_range :
  assert property (cfg_lookup_genlim <= 2'd2);
  a_weight_range :
  assert property (cfg_lookup_weight >= 4'd1 && cfg_lookup_weight <= 4'd8);

  // Cycle stamp
  a_timestamp_step :
  assert property (!$past(rst) |-> timestamp == $past(timestamp) + 1'b1);

endmodule

bind adm_csr adm_csr_checker #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_adm_csr_checker (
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
    .timestamp(timestamp),
    .cfg_write_valid(cfg_write_valid),
    .cfg_write_group(cfg_write_group),
    .cfg_lookup_count(cfg_lookup_count),
    .cfg_lookup_genlim(cfg_lookup_genlim),
    .cfg_lookup_weight(cfg_lookup_weight)
);
