// Every weight vector at four groups through the calendar builder
`include "adm_defs.vh"

module adm_sched_build_sweep #(
    parameter GROUPS = 4,
    parameter GROUP_W = 2,
    // Vectors FIRST to LAST - 1 of the sweep, and the cycles they may take
    parameter FIRST = 0,
    parameter LAST = 1 << (3 * GROUPS),
    parameter SWEEP_CYCLES = 300000
) (
    input logic clk,
    output logic done
);

  localparam SLOTS = 8;
  localparam POS_W = $clog2(8 * GROUPS + 1);
  localparam ENTRY_W = POS_W - 1;

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  wire rst = first;

  // Vector k gives group g the weight 1 + bits 3g+2:3g of k. All ones comes
  // last, because the reset calendar already has those weights.
  logic [3*GROUPS:0] index_reg;
  logic switch_reg;
  wire [3*GROUPS-1:0] vector = index_reg[3*GROUPS-1:0] + 1'b1;
  logic [GROUPS*`ADM_WEIGHT_W-1:0] weight_flat;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      weight_flat[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] = {1'b0, vector[3*g+:3]} + 1'b1;
    end
  end

  wire [GROUPS*SLOTS*ENTRY_W-1:0] active_pos_flat;
  wire [GROUPS*`ADM_WEIGHT_W-1:0] active_count_flat;
  wire [GROUPS*ENTRY_W-1:0] spare_first_flat;
  wire spare_ready;

  adm_sched_calendar #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .POS_W  (POS_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .weight_flat(weight_flat),
      .switch_valid(switch_reg),
      .active_pos_flat(active_pos_flat),
      .active_count_flat(active_count_flat),
      .spare_first_flat(spare_first_flat),
      .spare_ready(spare_ready)
  );

  // Switch once the spare is ready, then take the next vector
  always_ff @(posedge clk) begin
    if (rst) begin
      index_reg <= (3 * GROUPS + 1)'(FIRST);
      switch_reg <= 1'b0;
    end else begin
      switch_reg <= spare_ready && !switch_reg;
      if (switch_reg && !done) begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  assign done = index_reg == (3 * GROUPS + 1)'(LAST);

  function automatic logic in_window(input logic [3:0] slot, input logic [ENTRY_W-1:0] position,
                                     input logic [3:0] weight, input logic [POS_W-1:0] total);
    logic [11:0] scaled;
    scaled = 12'(position) * 12'(weight);
    in_window = (12'(slot) * 12'(total) <= scaled) && (scaled < (12'(slot) + 12'd1) * 12'(total));
  endfunction

  logic [POS_W-1:0] total;
  always_comb begin
    total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total += POS_W'(weight_flat[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W]);
    end
  end

  // Each position goes to a released slot before its deadline, and the slot
  // entry takes that position
  logic place_last;
  logic [GROUP_W-1:0] place_group;
  logic [3:0] place_slot;
  logic [ENTRY_W-1:0] place_position;
  always_ff @(posedge clk) begin
    place_last <= !rst && dut.placing;
    place_group <= dut.winner_group_reg;
    place_slot <= 4'(dut.placed_reg[dut.winner_group_reg]);
    place_position <= dut.position_reg[ENTRY_W-1:0];
  end

  // Every vector is built within the cycles given
  logic [19:0] cycle_reg;
  always_ff @(posedge clk) cycle_reg <= rst ? '0 : cycle_reg + 1'b1;

  always_comb begin
    if (!rst) begin
      if (dut.placing) begin
        assert (dut.winner_valid_reg);
        assert (in_window(4'(dut.placed_reg[dut.winner_group_reg]), dut.position_reg[ENTRY_W-1:0],
                          dut.build_weight_reg[dut.winner_group_reg], total));
      end
      if (place_last) begin
        assert (dut.spare_pos_reg[place_group][place_slot[2:0]] == place_position);
      end
      if (switch_reg) begin
        for (int g = 0; g < GROUPS; g++) begin
          assert (dut.build_weight_reg[g] == weight_flat[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W]);
          assert (dut.placed_reg[g] == dut.build_weight_reg[g]);
        end
      end
      assert (done || cycle_reg < SWEEP_CYCLES);
    end
  end

endmodule
