// Register block with free configuration, kill, throttle writes and adjustments
`include "adm_risk_defs.vh"

module adm_risk_csr #(
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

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

    input wire [`RISK_GROUP_FIELD_W-1:0] cfg_group,
    output wire [`RISK_CFG_W-1:0] cfg_data,

    output wire control_kill,

    output wire thr_write,
    output wire [`RISK_GROUP_FIELD_W-1:0] thr_group,
    output wire [`RISK_BURST_W-1:0] thr_burst,
    output wire [`RISK_PERIOD_W-1:0] thr_period,

    output wire adj_valid,
    output wire [`RISK_GROUP_FIELD_W-1:0] adj_group,
    output wire [`RISK_EXP_W-1:0] adj_exp,
    output wire [`RISK_ADJ_W-1:0] adj_amount,
    input wire adj_accept,

    input wire ev_valid,
    input wire [`RISK_KIND_W-1:0] ev_kind,
    input wire [`RISK_OP_W-1:0] ev_op,
    input wire [`RISK_GROUP_FIELD_W-1:0] ev_group,
    input wire ev_pass,
    input wire [`RISK_REASON_W-1:0] ev_reason,
    input wire ev_release,
    input wire ev_unexpected,
    input wire ev_overfill,
    input wire ev_saturated,

    input wire [2*GROUPS-1:0] ref_state,
    input wire ref_drop_valid,
    input wire [`RISK_GROUP_FIELD_W-1:0] ref_drop_group,

    input wire kill_sync,

    output wire [`RISK_GROUP_FIELD_W-1:0] pos_rd_group,
    output wire [`RISK_EXP_W-1:0] pos_rd_exp,
    input wire [`RISK_POS_W-1:0] pos_rd_position,
    input wire [`RISK_OPEN_W-1:0] pos_rd_buy,
    input wire [`RISK_OPEN_W-1:0] pos_rd_sell,

    output wire irq
);

  // Outputs are left undriven, and the proof script makes each of them free
  // in every cycle.

endmodule
