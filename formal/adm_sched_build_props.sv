// Calendar builder: every build starts from the same state
`include "adm_defs.vh"

module adm_sched_build_props #(
    parameter GROUPS = 4,
    parameter GROUP_W = 2
) (
    input logic clk,
    input logic rst_in,
    input logic [GROUPS*`ADM_WEIGHT_W-1:0] weight_flat,
    input logic switch_in
);

  localparam SLOTS = 8;
  localparam POS_W = $clog2(8 * GROUPS + 1);
  localparam ENTRY_W = POS_W - 1;
  localparam BUILD_IDLE = 3'd0;
  localparam BUILD_PICK = 3'd3;
  localparam BUILD_PLACE = 3'd5;

  // Reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  wire rst = first || rst_in;

  wire [GROUPS*SLOTS*ENTRY_W-1:0] active_pos_flat;
  wire [GROUPS*`ADM_WEIGHT_W-1:0] active_count_flat;
  wire [GROUPS*ENTRY_W-1:0] spare_first_flat;
  wire spare_ready;

  // The launcher switches only at a grant after it saw the spare ready
  wire switch_valid = switch_in && spare_ready;

  adm_sched_calendar #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .POS_W  (POS_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .weight_flat(weight_flat),
      .switch_valid(switch_valid),
      .active_pos_flat(active_pos_flat),
      .active_count_flat(active_count_flat),
      .spare_first_flat(spare_first_flat),
      .spare_ready(spare_ready)
  );

  // Weights in range
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      assume (weight_flat[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] >= 4'd1);
      assume (weight_flat[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] <= 4'd8);
    end
  end

  logic [POS_W-1:0] build_total;
  always_comb begin
    build_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      build_total += POS_W'(dut.build_weight_reg[g]);
    end
  end

  // A ready spare and its weights hold until the switch
  logic ready_last = 1'b0;
  logic [ENTRY_W-1:0] spare_last[GROUPS][SLOTS];
  logic [`ADM_WEIGHT_W-1:0] weight_last[GROUPS];
  always_ff @(posedge clk) begin
    ready_last <= !rst && spare_ready && !switch_valid;
    for (int g = 0; g < GROUPS; g++) begin
      weight_last[g] <= dut.build_weight_reg[g];
      for (int c = 0; c < SLOTS; c++) begin
        spare_last[g][c] <= dut.spare_pos_reg[g][c];
      end
    end
  end

  always_comb begin
    if (!rst) begin
      // Start of placement
      if (dut.build_state_reg == BUILD_PICK && dut.position_reg == '0) begin
        assert (dut.build_sumw_reg == build_total);
        for (int g = 0; g < GROUPS; g++) begin
          assert (dut.placed_reg[g] == '0);
          assert (dut.release_reg[g] == '0);
          assert (dut.progress_reg[g] == '0);
          assert (dut.deadline_reg[g] == dut.deadline_step(dut.build_weight_reg[g]));
        end
      end

      // Build state and weights
      assert (dut.build_state_reg <= BUILD_PLACE);
      if (spare_ready) begin
        assert (dut.build_state_reg == BUILD_IDLE);
      end
      for (int g = 0; g < GROUPS; g++) begin
        assert (dut.build_weight_reg[g] >= 4'd1 && dut.build_weight_reg[g] <= 4'd8);
      end
      if (dut.build_state_reg >= BUILD_PICK) begin
        assert (dut.build_sumw_reg == build_total);
        assert (dut.position_reg < dut.build_sumw_reg);
      end

      // Ready spare unchanged
      if (ready_last) begin
        assert (spare_ready);
        for (int g = 0; g < GROUPS; g++) begin
          assert (dut.build_weight_reg[g] == weight_last[g]);
          for (int c = 0; c < SLOTS; c++) begin
            assert (dut.spare_pos_reg[g][c] == spare_last[g][c]);
          end
        end
      end
    end
  end

endmodule
