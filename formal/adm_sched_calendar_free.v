// Calendar with free contents for the launcher proofs. The harness constrains
// the contents, and the builder proof shows that the real calendar meets the
// same constraints.
`include "adm_defs.vh"

module adm_sched_calendar #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4,
    parameter POS_W   = 8
) (
    input wire clk,
    input wire rst,

    input wire [GROUPS*`ADM_WEIGHT_W-1:0] weight_flat,
    input wire switch_valid,

    output wire [GROUPS*8*(POS_W-1)-1:0] active_pos_flat,
    output wire [GROUPS*`ADM_WEIGHT_W-1:0] active_count_flat,
    output wire [GROUPS*(POS_W-1)-1:0] spare_first_flat,
    output wire spare_ready
);

  localparam SLOTS = 8;
  localparam ENTRY_W = POS_W - 1;

  // Free choices
  (* anyseq *) reg [ENTRY_W-1:0] free_pos[0:GROUPS-1][0:SLOTS-1];
  (* anyseq *) reg [`ADM_WEIGHT_W-1:0] free_weight[0:GROUPS-1];
  (* anyseq *) reg [7:0] free_floor[0:GROUPS-1];
  (* anyseq *) reg [7:0] free_ceil[0:GROUPS-1];
  (* anyseq *) reg [7:0] free_ceil2[0:GROUPS-1];
  (* anyseq *) reg free_ready;

  // Active and spare calendars, with floor(W / w), ceil(W / w) and
  // ceil(2W / w) per group kept beside them
  reg [ENTRY_W-1:0] active_pos[0:GROUPS-1][0:SLOTS-1];
  reg [`ADM_WEIGHT_W-1:0] active_weight[0:GROUPS-1];
  reg [7:0] active_floor[0:GROUPS-1];
  reg [7:0] active_ceil[0:GROUPS-1];
  reg [7:0] active_ceil2[0:GROUPS-1];
  reg [ENTRY_W-1:0] spare_pos[0:GROUPS-1][0:SLOTS-1];
  reg [`ADM_WEIGHT_W-1:0] spare_weight[0:GROUPS-1];
  reg [7:0] spare_floor[0:GROUPS-1];
  reg [7:0] spare_ceil[0:GROUPS-1];
  reg [7:0] spare_ceil2[0:GROUPS-1];
  reg spare_ready_reg;

  // The spare takes free contents until it is ready and then holds them
  integer g;
  integer c;
  always @(posedge clk) begin
    if (rst) begin
      spare_ready_reg <= 1'b0;
    end else if (switch_valid) begin
      spare_ready_reg <= 1'b0;
    end else if (!spare_ready_reg) begin
      spare_ready_reg <= free_ready;
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (!spare_ready_reg) begin
        spare_weight[g] <= free_weight[g];
        spare_floor[g] <= free_floor[g];
        spare_ceil[g] <= free_ceil[g];
        spare_ceil2[g] <= free_ceil2[g];
        for (c = 0; c < SLOTS; c = c + 1) begin
          spare_pos[g][c] <= free_pos[g][c];
        end
      end
      if (switch_valid) begin
        active_weight[g] <= spare_weight[g];
        active_floor[g] <= spare_floor[g];
        active_ceil[g] <= spare_ceil[g];
        active_ceil2[g] <= spare_ceil2[g];
        for (c = 0; c < SLOTS; c = c + 1) begin
          active_pos[g][c] <= spare_pos[g][c];
        end
      end
    end
  end

  genvar gg;
  genvar gc;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      for (gc = 0; gc < SLOTS; gc = gc + 1) begin : g_slot
        assign active_pos_flat[(gg*SLOTS+gc)*ENTRY_W+:ENTRY_W] = active_pos[gg][gc];
      end
      assign active_count_flat[gg*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] = active_weight[gg];
      assign spare_first_flat[gg*ENTRY_W+:ENTRY_W] = spare_pos[gg][0];
    end
  endgenerate

  assign spare_ready = spare_ready_reg;

endmodule
