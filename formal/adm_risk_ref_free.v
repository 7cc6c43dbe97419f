// Reference feed with free lookups, so a proof covers every reference price
`include "adm_risk_defs.vh"

module adm_risk_ref #(
    parameter GROUPS = 16
) (
    input wire clk,
    input wire rst,

    input wire s_axis_ref_tvalid,
    output wire s_axis_ref_tready,
    input wire [`RISK_REF_DATA_W-1:0] s_axis_ref_tdata,
    input wire s_axis_ref_tlast,
    input wire [`RISK_REF_DEST_W-1:0] s_axis_ref_tdest,

    input wire lk_valid,
    input wire [`RISK_GROUP_FIELD_W-1:0] lk_group,
    input wire [`RISK_INSTR_W-1:0] lk_instr,
    output wire [`RISK_PRICE_W-1:0] lk_bid_price,
    output wire [`RISK_PRICE_W-1:0] lk_ask_price,
    output wire lk_bid_valid,
    output wire lk_ask_valid,

    output wire [2*GROUPS-1:0] ref_state,
    output wire ref_drop_valid,
    output wire [`RISK_GROUP_FIELD_W-1:0] ref_drop_group
);

  // Outputs are left undriven, and the proof script makes each of them free
  // in every cycle.

endmodule
