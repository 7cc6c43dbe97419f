// Launcher service bound at four groups, on one fixed calendar
`include "adm_defs.vh"

module adm_sched_walk_props #(
    parameter GROUPS = 4,
    parameter GROUP_W = 2,
    // Owed grants allowed on top of D, 2 in the specification
    parameter OWED_SLOTS = 2
) (
    input logic clk,
    input logic [GROUPS-1:0] request,
    input logic [GROUPS-1:0] held,
    input logic [GROUPS*8*5-1:0] position_in,
    input logic [GROUPS*`ADM_WEIGHT_W-1:0] weight_in,
    input logic [GROUP_W-1:0] watch_in,
    input logic [7:0] ceil2_in
);

  localparam SLOTS = 8;
  localparam POS_W = 6;
  localparam ENTRY_W = POS_W - 1;
  localparam COUNT_W = 5;

  // Reset in the first cycle only
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  wire rst = first;

  // Calendar, watched group and ceil(2W / w), chosen at reset. The frontend
  // drops the anyconst attribute on plain variables, so we load registers in
  // the first cycle instead.
  logic [ENTRY_W-1:0] position[GROUPS][SLOTS];
  logic [`ADM_WEIGHT_W-1:0] weight[GROUPS];
  logic [GROUP_W-1:0] watch;
  logic [7:0] ceil2;
  always_ff @(posedge clk) begin
    if (first) begin
      for (int g = 0; g < GROUPS; g++) begin
        weight[g] <= weight_in[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W];
        for (int c = 0; c < SLOTS; c++) begin
          position[g][c] <= position_in[(g*SLOTS+c)*ENTRY_W+:ENTRY_W];
        end
      end
      watch <= watch_in;
      ceil2 <= ceil2_in;
    end
  end

  logic [5:0] total;
  always_comb begin
    total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total += 6'(weight[g]);
    end
  end

  // A bounded run needs the calendar checked in one cycle only, because the
  // registers hold it. Induction needs it in every cycle.
  logic second;
  always_ff @(posedge clk) second <= first;
`ifdef CALENDAR_ONCE
  wire calendar_check = second;
`else
  wire calendar_check = !first;
`endif

  // A calendar as the builder places it: the c-th slot of every group in its
  // window, and no position shared. With exactly W slots in all, the
  // positions are a permutation of 0 to W - 1.
  always_comb begin
    if (calendar_check) begin
      for (int g = 0; g < GROUPS; g++) begin
        assume (weight[g] >= 4'd1 && weight[g] <= 4'd8);
        for (int c = 0; c < SLOTS; c++) begin
          if (c < weight[g]) begin
            assume (12'(c) * 12'(total) <= 12'(position[g][c]) * 12'(weight[g]));
            assume (12'(position[g][c]) * 12'(weight[g]) < (12'(c) + 12'd1) * 12'(total));
            for (int h = 0; h < GROUPS; h++) begin
              for (int d = 0; d < SLOTS; d++) begin
                if (h != g && d < weight[h]) begin
                  assume (position[g][c] != position[h][d]);
                end
              end
            end
          end else begin
            assume (position[g][c] == '0);
          end
        end
      end
      assume (12'(ceil2) * 12'(weight[watch]) >= 12'd2 * 12'(total));
      assume (ceil2 != 8'd0 && (12'(ceil2) - 12'd1) * 12'(weight[watch]) < 12'd2 * 12'(total));
    end
  end

  wire [7:0] spread = 8'(total) - 8'(weight[watch]);
  wire [7:0] bound = (spread < ceil2 - 8'd2) ? spread : ceil2 - 8'd2;

  // Launcher under test
  logic [GROUPS*SLOTS*ENTRY_W-1:0] position_flat;
  logic [GROUPS*`ADM_WEIGHT_W-1:0] weight_flat;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      weight_flat[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] = weight[g];
      for (int c = 0; c < SLOTS; c++) begin
        position_flat[(g*SLOTS+c)*ENTRY_W+:ENTRY_W] = position[g][c];
      end
    end
  end

  wire switch_valid;
  wire grant_fire;
  wire [GROUPS-1:0] grant_mask;
  wire load_valid;
  wire [GROUP_W-1:0] load_group;
  wire load_half;

  adm_sched_launcher #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .POS_W  (POS_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .request(request),
      .held(held),
      .active_pos_flat(position_flat),
      .active_count_flat(weight_flat),
      .spare_first_flat('0),
      .spare_ready(1'b0),
      .switch_valid(switch_valid),
      .grant_fire(grant_fire),
      .grant_mask(grant_mask),
      .load_valid(load_valid),
      .load_group(load_group),
      .load_half(load_half)
  );

  // The watched group loads for seven cycles after its grant
  logic [2:0] own_left;
  always_ff @(posedge clk) begin
    if (rst) begin
      own_left <= '0;
    end else if (grant_fire && grant_mask[watch]) begin
      own_left <= 3'd7;
    end else if (own_left != '0) begin
      own_left <= own_left - 1'b1;
    end
  end

  // Grants to other groups decided while the watched group waits
  wire waiting = !rst && request[watch] && !held[watch] && own_left == '0;
  wire other_grant = grant_fire && !grant_mask[watch];
  logic [COUNT_W-1:0] others;
  always_ff @(posedge clk) begin
    if (rst || !waiting) begin
      others <= '0;
    end else begin
      if (other_grant && others != '1) begin
        others <= others + 1'b1;
      end
    end
  end

`ifdef CHECK_WALK_FIXED
  // The walk as the specification states it, kept apart from the launcher's
  // own pointer and owed bits: an owed group that can be granted goes first,
  // lowest group first, and leaves the pointer. Otherwise the group whose
  // next position from the pointer comes first is granted, and the pointer
  // moves past that position. The group granted six cycles earlier is
  // loading, and it is owed the slot when the walk passes its position.
  logic [POS_W-1:0] walk_pointer;
  logic [GROUPS-1:0] walk_owed;
  logic [2:0] since_last;
  logic [GROUP_W-1:0] last_group;
  logic [1:0] warm;

  logic [6:0] rank[GROUPS];
  logic [GROUPS-1:0] loading;
  logic [GROUPS-1:0] can_grant;
  logic owed_valid;
  logic [GROUP_W-1:0] owed_pick;
  logic walk_valid;
  logic [GROUP_W-1:0] walk_pick;
  logic skip;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      rank[g] = 7'd127;
      for (int c = SLOTS - 1; c >= 0; c--) begin
        if (c < weight[g] && 6'(position[g][c]) >= walk_pointer) begin
          rank[g] = 7'(position[g][c]);
        end
      end
      if (rank[g] == 7'd127) begin
        rank[g] = 7'd64 + 7'(position[g][0]);
      end
      loading[g] = since_last == 3'd6 && last_group == GROUP_W'(g);
      can_grant[g] = request[g] && !held[g] && !loading[g];
    end

    owed_valid = 1'b0;
    owed_pick = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (can_grant[g] && walk_owed[g]) begin
        owed_valid = 1'b1;
        owed_pick = GROUP_W'(g);
      end
    end

    walk_valid = 1'b0;
    walk_pick = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (can_grant[g] && (!walk_valid || rank[g] < rank[walk_pick])) begin
        walk_valid = 1'b1;
        walk_pick = GROUP_W'(g);
      end
    end

    skip = !owed_valid && since_last == 3'd6 && request[last_group]
        && rank[last_group] < rank[walk_pick];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      walk_pointer <= '0;
      walk_owed <= '0;
      since_last <= 3'd7;
      warm <= '0;
    end else begin
      if (warm != 2'd3) begin
        warm <= warm + 1'b1;
      end
      if (grant_fire) begin
        since_last <= 3'd1;
        last_group <= owed_valid ? owed_pick : walk_pick;
        walk_owed <= (walk_owed & request & ~(GROUPS'(1) << (owed_valid ? owed_pick : walk_pick)))
            | (skip ? GROUPS'(1) << last_group : '0);
        if (!owed_valid) begin
          walk_pointer <= 6'(rank[walk_pick][4:0]) + 6'd1;
        end
      end else if (since_last != 3'd7) begin
        since_last <= since_last + 1'b1;
      end
    end
  end
`endif

`ifdef CHECK_WALK_FIXED
  // A grant in every free slot with a group to grant, to the group the walk
  // names
  always_comb begin
    if (!rst) begin
      if (grant_fire) begin
        assert (since_last >= 3'd6 && (|can_grant));
        assert (grant_mask == GROUPS'(1) << (owed_valid ? owed_pick : walk_pick));
      end
      if (warm == 2'd3 && since_last >= 3'd6 && (|can_grant)) begin
        assert (grant_fire);
      end
`ifdef COVER_WALK
      // The calendar assumptions leave room for a skip and an owed grant
      cover (grant_fire && skip);
      cover (grant_fire && owed_valid && walk_pick != owed_pick);
`endif
`ifdef INDUCTION
      // Strengthening, the launcher's own state against the walk
      assert (!dut.spare_seen_reg);
      assert (dut.pointer_reg == walk_pointer);
      assert (dut.owed_reg == walk_owed);
      assert (dut.since_reg == since_last - 3'd1 || (since_last == 3'd7 && dut.since_reg == 3'd7));
      assert (since_last == 3'd7 || dut.load_group_reg == last_group);
`endif
    end
  end
`endif

  always_comb begin
    if (waiting) begin
`ifdef CHECK_WALK_SLOTS
      assert (8'(others) + 8'(other_grant) <= bound + 8'(OWED_SLOTS));
`endif
    end
  end

endmodule
