// Weighted calendar of the scheduler
//
// We keep two calendars of up to 8 x GROUPS positions in flops, each stored
// by group as the ascending list of the group's positions. The active one is
// walked by the launcher. The spare one is rebuilt whenever the active weights
// change and is copied over at the end of a round. A build places one position
// every three cycles, by earliest deadline among the released slots of each
// group, using counters that only ever add constants.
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
  localparam SLOT_W = 3;
  localparam ENTRY_W = POS_W - 1;
  localparam QUADS = (GROUPS + 3) / 4;
  localparam COUNT_W = 11;
  localparam PLACED_W = 4;

  localparam BUILD_IDLE = 3'd0;
  localparam BUILD_SUM = 3'd1;
  localparam BUILD_TOTAL = 3'd2;
  localparam BUILD_PICK = 3'd3;
  localparam BUILD_SELECT = 3'd4;
  localparam BUILD_PLACE = 3'd5;

  // Deadline step 840 / w, with 840 the least common multiple of 1 to 8
  function automatic [COUNT_W-1:0] deadline_step;
    input [`ADM_WEIGHT_W-1:0] weight;
    begin
      case (weight)
        4'd1: deadline_step = 11'd840;
        4'd2: deadline_step = 11'd420;
        4'd3: deadline_step = 11'd280;
        4'd4: deadline_step = 11'd210;
        4'd5: deadline_step = 11'd168;
        4'd6: deadline_step = 11'd140;
        4'd7: deadline_step = 11'd120;
        default: deadline_step = 11'd105;
      endcase
    end
  endfunction

  // Position lists, entry c of group g at [g][c]
  reg [ENTRY_W-1:0] active_pos_reg[0:GROUPS-1][0:SLOTS-1];
  reg [`ADM_WEIGHT_W-1:0] active_count_reg[0:GROUPS-1];
  reg [ENTRY_W-1:0] spare_pos_reg[0:GROUPS-1][0:SLOTS-1];
  reg spare_ready_reg;

  reg [2:0] build_state_reg;
  reg [`ADM_WEIGHT_W-1:0] build_weight_reg[0:GROUPS-1];
  reg [POS_W-1:0] partial_sum_reg[0:QUADS-1];
  reg [POS_W-1:0] build_sumw_reg;
  reg [POS_W-1:0] position_reg;
  reg [PLACED_W-1:0] placed_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] release_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] progress_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] deadline_reg[0:GROUPS-1];

  reg winner_valid_reg;
  reg [GROUP_W-1:0] winner_group_reg;
  reg quad_valid_reg[0:QUADS-1];
  reg [GROUP_W-1:0] quad_group_reg[0:QUADS-1];
  reg [COUNT_W-1:0] quad_deadline_reg[0:QUADS-1];

  // Outputs
  genvar gg;
  genvar gc;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      for (gc = 0; gc < SLOTS; gc = gc + 1) begin : g_slot
        assign active_pos_flat[(gg*SLOTS+gc)*ENTRY_W+:ENTRY_W] = active_pos_reg[gg][gc];
      end
      assign active_count_flat[gg*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] = active_count_reg[gg];
      assign spare_first_flat[gg*ENTRY_W+:ENTRY_W] = spare_pos_reg[gg][0];
    end
  endgenerate

  assign spare_ready = spare_ready_reg;

  // Weights differ from the last build
  reg weights_changed;
  integer wi;
  always @(*) begin
    weights_changed = 1'b0;
    for (wi = 0; wi < GROUPS; wi = wi + 1) begin
      if (weight_flat[wi*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] != build_weight_reg[wi]) begin
        weights_changed = 1'b1;
      end
    end
  end

  // Released groups
  reg [GROUPS-1:0] eligible;
  integer ei;
  always @(*) begin
    for (ei = 0; ei < GROUPS; ei = ei + 1) begin
      eligible[ei] = ({{(PLACED_W - `ADM_WEIGHT_W) {1'b0}}, build_weight_reg[ei]} > placed_reg[ei])
          && (release_reg[ei] <= progress_reg[ei]);
    end
  end

  // Earliest deadline within each quad, ties to the lower group. The pair
  // compares do not wait for the release test, so the quad pick is one
  // compare deep instead of a chain of three.
  reg quad_valid[0:QUADS-1];
  reg [GROUP_W-1:0] quad_group[0:QUADS-1];
  reg [COUNT_W-1:0] quad_deadline[0:QUADS-1];
  reg [3:0] quad_beats[0:3];
  reg quad_member_ok;
  integer qi;
  integer qj;
  integer qk;
  integer qg;
  integer qh;
  always @(*) begin
    for (qi = 0; qi < QUADS; qi = qi + 1) begin
      quad_valid[qi] = 1'b0;
      quad_group[qi] = {GROUP_W{1'b0}};
      quad_deadline[qi] = {COUNT_W{1'b0}};
      for (qj = 0; qj < 4; qj = qj + 1) begin
        qg = 4 * qi + qj;
        for (qk = 0; qk < 4; qk = qk + 1) begin
          qh = 4 * qi + qk;
          if (qg >= GROUPS || qh >= GROUPS || qk == qj) begin
            quad_beats[qj][qk] = 1'b1;
          end else if (qk > qj) begin
            quad_beats[qj][qk] = deadline_reg[qg] <= deadline_reg[qh];
          end else begin
            quad_beats[qj][qk] = deadline_reg[qg] < deadline_reg[qh];
          end
        end
      end
      for (qj = 0; qj < 4; qj = qj + 1) begin
        qg = 4 * qi + qj;
        if (qg < GROUPS) begin
          quad_member_ok = eligible[qg];
          for (qk = 0; qk < 4; qk = qk + 1) begin
            qh = 4 * qi + qk;
            if (qh < GROUPS && qk != qj) begin
              quad_member_ok = quad_member_ok && (!eligible[qh] || quad_beats[qj][qk]);
            end
          end
          if (quad_member_ok) begin
            quad_valid[qi] = 1'b1;
            quad_group[qi] = qg[GROUP_W-1:0];
            quad_deadline[qi] = deadline_reg[qg];
          end
        end
      end
    end
  end

  // Winner over the quads, ties to the lower quad, again from parallel
  // compares
  reg winner_valid;
  reg [GROUP_W-1:0] winner_group;
  reg winner_member_ok;
  integer ri;
  integer rj;
  always @(*) begin
    winner_valid = 1'b0;
    winner_group = {GROUP_W{1'b0}};
    for (ri = 0; ri < QUADS; ri = ri + 1) begin
      winner_member_ok = quad_valid_reg[ri];
      for (rj = 0; rj < QUADS; rj = rj + 1) begin
        if (rj < ri) begin
          winner_member_ok = winner_member_ok &&
              (!quad_valid_reg[rj] || (quad_deadline_reg[ri] < quad_deadline_reg[rj]));
        end else if (rj > ri) begin
          winner_member_ok = winner_member_ok &&
              (!quad_valid_reg[rj] || (quad_deadline_reg[ri] <= quad_deadline_reg[rj]));
        end
      end
      if (winner_member_ok) begin
        winner_valid = 1'b1;
        winner_group = quad_group_reg[ri];
      end
    end
  end

  // Sum of the build weights, four groups per partial sum
  reg [POS_W-1:0] partial_sum[0:QUADS-1];
  reg [POS_W-1:0] total_sum;
  integer si;
  integer sj;
  always @(*) begin
    for (si = 0; si < QUADS; si = si + 1) begin
      partial_sum[si] = {POS_W{1'b0}};
      for (sj = 0; sj < 4; sj = sj + 1) begin
        if (4 * si + sj < GROUPS) begin
          partial_sum[si] = partial_sum[si]
              + {{(POS_W - `ADM_WEIGHT_W) {1'b0}}, build_weight_reg[4*si+sj]};
        end
      end
    end
    total_sum = {POS_W{1'b0}};
    for (si = 0; si < QUADS; si = si + 1) begin
      total_sum = total_sum + partial_sum_reg[si];
    end
  end

  wire last_position = (position_reg == build_sumw_reg - 1'b1);
  wire placing = (build_state_reg == BUILD_PLACE);

  // Build sequence
  integer bi;
  always @(posedge clk) begin
    if (rst) begin
      build_state_reg <= BUILD_IDLE;
      spare_ready_reg <= 1'b0;
      build_sumw_reg  <= GROUPS[POS_W-1:0];
      position_reg    <= {POS_W{1'b0}};
      winner_valid_reg <= 1'b0;
      winner_group_reg <= {GROUP_W{1'b0}};
      for (bi = 0; bi < GROUPS; bi = bi + 1) begin
        build_weight_reg[bi] <= `ADM_WEIGHT_RESET;
        placed_reg[bi] <= {PLACED_W{1'b0}};
        release_reg[bi] <= {COUNT_W{1'b0}};
        progress_reg[bi] <= {COUNT_W{1'b0}};
        deadline_reg[bi] <= {COUNT_W{1'b0}};
      end
      for (bi = 0; bi < QUADS; bi = bi + 1) begin
        partial_sum_reg[bi] <= {POS_W{1'b0}};
        quad_valid_reg[bi] <= 1'b0;
        quad_group_reg[bi] <= {GROUP_W{1'b0}};
        quad_deadline_reg[bi] <= {COUNT_W{1'b0}};
      end
    end else begin
      if (switch_valid) begin
        spare_ready_reg <= 1'b0;
      end

      case (build_state_reg)
        BUILD_IDLE: begin
          // A finished spare waits for its switch before the next build
          if (!spare_ready_reg && weights_changed) begin
            for (bi = 0; bi < GROUPS; bi = bi + 1) begin
              build_weight_reg[bi] <= weight_flat[bi*`ADM_WEIGHT_W+:`ADM_WEIGHT_W];
            end
            build_state_reg <= BUILD_SUM;
          end
        end

        BUILD_SUM: begin
          for (bi = 0; bi < QUADS; bi = bi + 1) begin
            partial_sum_reg[bi] <= partial_sum[bi];
          end
          build_state_reg <= BUILD_TOTAL;
        end

        BUILD_TOTAL: begin
          build_sumw_reg <= total_sum;
          position_reg   <= {POS_W{1'b0}};
          for (bi = 0; bi < GROUPS; bi = bi + 1) begin
            placed_reg[bi]   <= {PLACED_W{1'b0}};
            release_reg[bi]  <= {COUNT_W{1'b0}};
            progress_reg[bi] <= {COUNT_W{1'b0}};
            deadline_reg[bi] <= deadline_step(build_weight_reg[bi]);
          end
          build_state_reg <= BUILD_PICK;
        end

        BUILD_PICK: begin
          for (bi = 0; bi < QUADS; bi = bi + 1) begin
            quad_valid_reg[bi] <= quad_valid[bi];
            quad_group_reg[bi] <= quad_group[bi];
            quad_deadline_reg[bi] <= quad_deadline[bi];
          end
          build_state_reg <= BUILD_SELECT;
        end

        BUILD_SELECT: begin
          winner_valid_reg <= winner_valid;
          winner_group_reg <= winner_group;
          build_state_reg  <= BUILD_PLACE;
        end

        BUILD_PLACE: begin
          for (bi = 0; bi < GROUPS; bi = bi + 1) begin
            progress_reg[bi] <= progress_reg[bi]
                + {{(COUNT_W - `ADM_WEIGHT_W) {1'b0}}, build_weight_reg[bi]};
            if (winner_valid_reg && winner_group_reg == bi[GROUP_W-1:0]) begin
              placed_reg[bi]   <= placed_reg[bi] + 1'b1;
              release_reg[bi]  <= release_reg[bi] + {{(COUNT_W - POS_W) {1'b0}}, build_sumw_reg};
              deadline_reg[bi] <= deadline_reg[bi] + deadline_step(build_weight_reg[bi]);
            end
          end
          position_reg <= position_reg + 1'b1;
          if (last_position) begin
            spare_ready_reg <= 1'b1;
            build_state_reg <= BUILD_IDLE;
          end else begin
            build_state_reg <= BUILD_PICK;
          end
        end

        default: build_state_reg <= BUILD_IDLE;
      endcase
    end
  end

  // Active calendar, reset to one position per group in group order
  integer ag;
  integer ac;
  always @(posedge clk) begin
    if (rst) begin
      for (ag = 0; ag < GROUPS; ag = ag + 1) begin
        active_count_reg[ag] <= `ADM_WEIGHT_RESET;
        for (ac = 0; ac < SLOTS; ac = ac + 1) begin
          active_pos_reg[ag][ac] <= (ac == 0) ? ag[ENTRY_W-1:0] : {ENTRY_W{1'b0}};
        end
      end
    end else if (switch_valid) begin
      for (ag = 0; ag < GROUPS; ag = ag + 1) begin
        active_count_reg[ag] <= build_weight_reg[ag];
        for (ac = 0; ac < SLOTS; ac = ac + 1) begin
          active_pos_reg[ag][ac] <= spare_pos_reg[ag][ac];
        end
      end
    end
  end

  // Spare calendar, only read once a build has filled it
  integer sp;
  integer sc;
  always @(posedge clk) begin
    for (sp = 0; sp < GROUPS; sp = sp + 1) begin
      for (sc = 0; sc < SLOTS; sc = sc + 1) begin
        if (placing && winner_valid_reg && winner_group_reg == sp[GROUP_W-1:0]
            && placed_reg[sp][SLOT_W-1:0] == sc[SLOT_W-1:0]) begin
          spare_pos_reg[sp][sc] <= position_reg[ENTRY_W-1:0];
        end
      end
    end
  end

endmodule
