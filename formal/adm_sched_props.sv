// Scheduler properties at four groups, as immediate assertions for SymbiYosys
`include "adm_defs.vh"

module adm_sched_props #(
    parameter GROUPS = 4,
    parameter GROUP_W = 2,
    // Owed grants allowed on top of D, 2 in the specification
    parameter OWED_SLOTS = 2,
    // Largest weight in the calendars of the launcher proofs
    parameter MAX_WEIGHT = 8
) (
    input logic clk,
    input logic rst_in,
    input logic [`ADM_TIME_W-1:0] timestamp,
    input logic event_valid,
    input logic [GROUP_W-1:0] event_group,
    input logic [`ADM_TIME_W-1:0] event_arrival,
    input logic event_arrival_aged,
    input logic cfg_write_valid,
    input logic [GROUP_W-1:0] cfg_write_group,
    input logic repend_valid,
    input logic [GROUP_W-1:0] repend_group,
    input logic [`ADM_TIME_W-1:0] repend_arrival,
    input logic repend_arrival_aged,
    input logic spec_open_in,
    input logic [GROUP_W-1:0] spec_group,
    input logic [`ADM_SPEC_ID_W-1:0] spec_id,
    input logic [`ADM_ENTRY_W-1:0] spec_entry,
    input logic [`ADM_PRICE_W-1:0] spec_price,
    input logic [`ADM_QTY_W-1:0] spec_qty,
    input logic [`ADM_TIME_W-1:0] spec_arrival,
    input logic spec_arrival_aged,
    input logic [`ADM_STATE_W-1:0] launch_lookup_state,
    input logic [`ADM_SEQ_W-1:0] launch_lookup_seq,
    input logic [`ADM_COUNT_W-1:0] cfg_lookup_count,
    input logic [`ADM_GENLIM_W-1:0] cfg_lookup_genlim,
    input logic [`ADM_WEIGHT_W-1:0] cfg_lookup_weight_in,
    input logic [`ADM_MASK_W-1:0] cfg_lookup_bid_mask,
    input logic [`ADM_MASK_W-1:0] cfg_lookup_ask_mask,
    input logic [GROUP_W-1:0] watch_in
);

  localparam HISTORY = `ADM_LOAD_CYCLES;
  localparam AGE_W = 9;
  localparam COUNT_W = 7;

  // Reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  wire rst = first || rst_in;

`ifdef EQUAL_WEIGHTS
  // The reset calendar, never rebuilt
  wire [`ADM_WEIGHT_W-1:0] cfg_lookup_weight = `ADM_WEIGHT_RESET;
`else
  wire [`ADM_WEIGHT_W-1:0] cfg_lookup_weight = cfg_lookup_weight_in;
  always_comb assume (cfg_lookup_weight >= 4'd1 && cfg_lookup_weight <= 4'd8);
`endif

  // Speculation within the rules of ingress for the bound proofs: an
  // identifier that steps by one with every head that opens one, and a group
  // that stays with its identifier. The other proofs leave it free.
`ifdef NO_SPECULATION
  wire spec_open = 1'b0;
`else
  wire spec_open = spec_open_in;
`endif
  logic rst_last;
  logic spec_open_last;
  logic [GROUP_W-1:0] spec_group_last;
  logic [`ADM_SPEC_ID_W-1:0] spec_id_last;
  always_ff @(posedge clk) begin
    rst_last <= rst;
    spec_open_last <= spec_open && !rst;
    spec_group_last <= spec_group;
    spec_id_last <= spec_id;
  end

`ifdef FREE_CALENDAR
  always_comb begin
    if (!rst) begin
      if (rst_last) begin
        assume (!spec_open);
      end
      assume (spec_id == spec_id_last || spec_id == spec_id_last + 1'b1);
      if (spec_open && !spec_open_last) begin
        assume (spec_id == spec_id_last + 1'b1);
      end
      if (spec_id != spec_id_last) begin
        assume (spec_open);
      end
      if (spec_open && spec_open_last && spec_id == spec_id_last) begin
        assume (spec_group == spec_group_last);
      end
    end
  end
`endif

  wire [GROUP_W-1:0] launch_lookup_group;
  wire [GROUP_W-1:0] cfg_lookup_group;
  wire load_valid;
  wire [GROUP_W-1:0] load_group;
  wire load_half;
  wire desc_valid;
  wire [GROUP_W-1:0] desc_group;
  wire [`ADM_SEQ_W-1:0] desc_stamp;
  wire desc_live;
  wire [`ADM_COUNT_W-1:0] desc_count;
  wire [`ADM_GENLIM_W-1:0] desc_genlim;
  wire [`ADM_MASK_W-1:0] desc_bid_mask;
  wire [`ADM_MASK_W-1:0] desc_ask_mask;
  wire desc_spec;
  wire [`ADM_SPEC_ID_W-1:0] desc_spec_id;
  wire [`ADM_ENTRY_W-1:0] desc_overlay_entry;
  wire [`ADM_PRICE_W-1:0] desc_overlay_price;
  wire [`ADM_QTY_W-1:0] desc_overlay_qty;
  wire [`ADM_TIME_W-1:0] desc_arrival;
  wire desc_arrival_aged;

  adm_sched #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .timestamp(timestamp),
      .event_valid(event_valid),
      .event_group(event_group),
      .event_arrival(event_arrival),
      .event_arrival_aged(event_arrival_aged),
      .cfg_write_valid(cfg_write_valid),
      .cfg_write_group(cfg_write_group),
      .repend_valid(repend_valid),
      .repend_group(repend_group),
      .repend_arrival(repend_arrival),
      .repend_arrival_aged(repend_arrival_aged),
      .spec_open(spec_open),
      .spec_group(spec_group),
      .spec_id(spec_id),
      .spec_entry(spec_entry),
      .spec_price(spec_price),
      .spec_qty(spec_qty),
      .spec_arrival(spec_arrival),
      .spec_arrival_aged(spec_arrival_aged),
      .launch_lookup_group(launch_lookup_group),
      .launch_lookup_state(launch_lookup_state),
      .launch_lookup_seq(launch_lookup_seq),
      .cfg_lookup_group(cfg_lookup_group),
      .cfg_lookup_count(cfg_lookup_count),
      .cfg_lookup_genlim(cfg_lookup_genlim),
      .cfg_lookup_weight(cfg_lookup_weight),
      .cfg_lookup_bid_mask(cfg_lookup_bid_mask),
      .cfg_lookup_ask_mask(cfg_lookup_ask_mask),
      .load_valid(load_valid),
      .load_group(load_group),
      .load_half(load_half),
      .desc_valid(desc_valid),
      .desc_group(desc_group),
      .desc_stamp(desc_stamp),
      .desc_live(desc_live),
      .desc_count(desc_count),
      .desc_genlim(desc_genlim),
      .desc_bid_mask(desc_bid_mask),
      .desc_ask_mask(desc_ask_mask),
      .desc_spec(desc_spec),
      .desc_spec_id(desc_spec_id),
      .desc_overlay_entry(desc_overlay_entry),
      .desc_overlay_price(desc_overlay_price),
      .desc_overlay_qty(desc_overlay_qty),
      .desc_arrival(desc_arrival),
      .desc_arrival_aged(desc_arrival_aged)
  );

  // Events come with commits, at most one in two cycles
  logic event_last;
  always_ff @(posedge clk) event_last <= event_valid && !rst;
  always_comb assume (!(event_valid && event_last));

  // Grant history, entry k is the grant k + 1 cycles ago
  logic [HISTORY-1:0] grant_history;
  logic [GROUP_W-1:0] group_history[HISTORY];
  always_ff @(posedge clk) begin
    if (rst) begin
      grant_history <= '0;
    end else begin
      grant_history <= {grant_history[HISTORY-2:0], load_valid};
    end
    group_history[0] <= load_group;
    for (int k = 1; k < HISTORY; k++) begin
      group_history[k] <= group_history[k-1];
    end
  end

  // Snapshot, loading and work per group
  logic [GROUPS-1:0] snapshot;
  logic [GROUPS-1:0] loading;
  logic [GROUPS-1:0] set_now;
  logic [GROUPS-1:0] granted;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      snapshot[g] = grant_history[5] && group_history[5] == GROUP_W'(g);
      granted[g] = load_valid && load_group == GROUP_W'(g);
      loading[g] = granted[g];
      for (int k = 0; k < 6; k++) begin
        if (grant_history[k] && group_history[k] == GROUP_W'(g)) begin
          loading[g] = 1'b1;
        end
      end
      set_now[g] = (event_valid && event_group == GROUP_W'(g))
          || (cfg_write_valid && cfg_write_group == GROUP_W'(g))
          || (repend_valid && repend_group == GROUP_W'(g));
    end
  end

  // Work not yet reflected by a snapshot, and its age
  logic [GROUPS-1:0] owed;
  logic [AGE_W-1:0] owed_age[GROUPS];
  logic [AGE_W-1:0] wait_age[GROUPS];
  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        owed_age[g] <= '0;
        wait_age[g] <= '0;
      end
    end else begin
      owed <= set_now | (owed & ~snapshot);
      for (int g = 0; g < GROUPS; g++) begin
        // Work set in the snapshot cycle starts a fresh wait
        if (!owed[g] || snapshot[g]) begin
          owed_age[g] <= '0;
        end else if (owed_age[g] != '1) begin
          owed_age[g] <= owed_age[g] + 1'b1;
        end

        if (!owed[g] || loading[g]) begin
          wait_age[g] <= '0;
        end else if (wait_age[g] != '1) begin
          wait_age[g] <= wait_age[g] + 1'b1;
        end
      end
    end
  end

  // Grant spacing
  logic [2:0] since_grant;
  always_ff @(posedge clk) begin
    if (rst) begin
      since_grant <= 3'd7;
    end else if (load_valid) begin
      since_grant <= 3'd1;
    end else if (since_grant != 3'd7) begin
      since_grant <= since_grant + 1'b1;
    end
  end

  // Speculation served by a grant: a grant shown now was decided last cycle,
  // while the same speculation was open
  wire spec_same = spec_open && spec_open_last && spec_id == spec_id_last;
  logic served_reg;
  wire spec_took = spec_same && !served_reg && load_valid && load_group == spec_group;
  wire served = spec_same && (served_reg || spec_took);
  always_ff @(posedge clk) served_reg <= !rst && served;

  // A launch carries the speculation it took when no work was waiting, and
  // holds its group from the snapshot while that speculation stays open, and
  // one cycle more
  logic carry_reg;
  logic [GROUP_W-1:0] carry_group_reg;
  logic [`ADM_SPEC_ID_W-1:0] carry_id_reg;
  logic hold_reg;
  logic [GROUP_W-1:0] hold_group_reg;
  logic [`ADM_SPEC_ID_W-1:0] hold_id_reg;
  wire hold_start = carry_reg && grant_history[5] && spec_open && spec_id == carry_id_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      carry_reg <= 1'b0;
      hold_reg <= 1'b0;
    end else begin
      if (load_valid) begin
        carry_reg <= spec_took && !owed[load_group];
        carry_group_reg <= load_group;
        carry_id_reg <= spec_id;
      end else if (grant_history[5]) begin
        carry_reg <= 1'b0;
      end
      if (hold_start) begin
        hold_reg <= 1'b1;
        hold_group_reg <= carry_group_reg;
        hold_id_reg <= carry_id_reg;
      end else if (!spec_open || spec_id != hold_id_reg) begin
        hold_reg <= 1'b0;
      end
    end
  end

  logic [GROUPS-1:0] held;
  logic [GROUPS-1:0] requesting;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      held[g] = (hold_reg && hold_group_reg == GROUP_W'(g))
          || (hold_start && carry_group_reg == GROUP_W'(g));
      requesting[g] = owed[g] || (spec_open && !served && spec_group == GROUP_W'(g));
    end
  end

  // One group is watched, chosen freely at reset
  logic [GROUP_W-1:0] watch;
  always_ff @(posedge clk) if (first) watch <= watch_in;
  wire watch_wait = !rst && !first && requesting[watch] && !loading[watch] && !held[watch];
  wire watch_other_grant = load_valid && load_group != watch;

`ifdef FREE_CALENDAR
  logic wait_last;
  wire counted_grant = watch_wait && wait_last && watch_other_grant;

  // Calendars offered by the model. Every group's positions are below W and
  // ascending, and the watched group's positions lie in their windows and
  // are held by no other group. Overlaps among the other groups are left
  // free because they can only take grants away from them.
  function automatic logic ratios_ok(input logic [`ADM_WEIGHT_W-1:0] weight,
                                     input logic [5:0] total, input logic [7:0] floor_ratio,
                                     input logic [7:0] ceil_ratio, input logic [7:0] ceil2_ratio);
    logic [11:0] w;
    logic [11:0] t;
    w = 12'(weight);
    t = 12'(total);
    ratios_ok = (12'(floor_ratio) * w <= t) && ((12'(floor_ratio) + 12'd1) * w > t)
        && (12'(ceil_ratio) * w >= t) && (ceil_ratio != 8'd0) && ((12'(ceil_ratio) - 12'd1) * w < t)
        && (12'(ceil2_ratio) * w >= 2 * t) && (ceil2_ratio != 8'd0)
        && ((12'(ceil2_ratio) - 12'd1) * w < 2 * t);
  endfunction

  function automatic logic in_window(input logic [3:0] slot, input logic [4:0] position,
                                     input logic [`ADM_WEIGHT_W-1:0] weight, input logic [5:0] total);
    logic [11:0] low;
    logic [11:0] high;
    logic [11:0] scaled;
    low = 12'(slot) * 12'(total);
    high = (12'(slot) + 12'd1) * 12'(total);
    scaled = 12'(position) * 12'(weight);
    in_window = (low <= scaled) && (scaled < high);
  endfunction

  logic [5:0] active_total;
  logic [5:0] spare_total;
  always_comb begin
    active_total = '0;
    spare_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      active_total += 6'(dut.u_calendar.active_weight[g]);
      spare_total += 6'(dut.u_calendar.spare_weight[g]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      assume (dut.u_calendar.active_weight[g] >= 4'd1 && dut.u_calendar.active_weight[g] <= 4'(MAX_WEIGHT));
      for (int c = 0; c < 8; c++) begin
        if (c < dut.u_calendar.active_weight[g]) begin
          assume (6'(dut.u_calendar.active_pos[g][c]) < active_total);
          if (c > 0) begin
            assume (dut.u_calendar.active_pos[g][c-1] < dut.u_calendar.active_pos[g][c]);
          end
`ifndef WALK_ONLY
          if (g == watch) begin
            assume (in_window(c, dut.u_calendar.active_pos[g][c], dut.u_calendar.active_weight[g],
                              active_total));
          end else begin
            for (int d = 0; d < 8; d++) begin
              if (d < dut.u_calendar.active_weight[watch]) begin
                assume (dut.u_calendar.active_pos[g][c] != dut.u_calendar.active_pos[watch][d]);
              end
            end
          end
`endif
        end
      end
      if (dut.u_calendar.spare_ready_reg) begin
        assume (dut.u_calendar.spare_weight[g] >= 4'd1 && dut.u_calendar.spare_weight[g] <= 4'(MAX_WEIGHT));
        for (int c = 0; c < 8; c++) begin
          if (c < dut.u_calendar.spare_weight[g]) begin
            assume (6'(dut.u_calendar.spare_pos[g][c]) < spare_total);
            if (c > 0) begin
              assume (dut.u_calendar.spare_pos[g][c-1] < dut.u_calendar.spare_pos[g][c]);
            end
`ifndef WALK_ONLY
            if (g == watch) begin
              assume (in_window(c, dut.u_calendar.spare_pos[g][c], dut.u_calendar.spare_weight[g],
                                spare_total));
            end else begin
              for (int d = 0; d < 8; d++) begin
                if (d < dut.u_calendar.spare_weight[watch]) begin
                  assume (dut.u_calendar.spare_pos[g][c] != dut.u_calendar.spare_pos[watch][d]);
                end
              end
            end
`endif
          end
        end
      end
    end
`ifndef WALK_ONLY
    assume (ratios_ok(dut.u_calendar.active_weight[watch], active_total,
                      dut.u_calendar.active_floor[watch], dut.u_calendar.active_ceil[watch],
                      dut.u_calendar.active_ceil2[watch]));
    if (dut.u_calendar.spare_ready_reg) begin
      assume (ratios_ok(dut.u_calendar.spare_weight[watch], spare_total,
                        dut.u_calendar.spare_floor[watch], dut.u_calendar.spare_ceil[watch],
                        dut.u_calendar.spare_ceil2[watch]));
    end
`endif
  end

  // Calendar in force, from the calendar model
  wire [`ADM_WEIGHT_W-1:0] weight_now = dut.u_calendar.active_weight[watch];
  wire [7:0] floor_now = dut.u_calendar.active_floor[watch];
  wire [7:0] ceil_now = dut.u_calendar.active_ceil[watch];
  wire [7:0] ceil2_now = dut.u_calendar.active_ceil2[watch];
  wire [7:0] total_now = 8'(active_total);
  wire [7:0] within_now = (total_now - 8'(weight_now) < ceil2_now - 8'd2) ?
      total_now - 8'(weight_now) : ceil2_now - 8'd2;

`endif

`ifdef FREE_CALENDAR
  // Wait of the watched group: cycles, other grants, D
  logic switched_reg;
  logic [7:0] start_floor_reg;
  logic [7:0] start_within_reg;
  logic [7:0] last_bound_reg;
  logic [AGE_W-1:0] wait_cycles;
  logic [COUNT_W-1:0] other_grants;
  logic [AGE_W-1:0] work_age;
  logic [7:0] bound;
  always_comb begin
    if (!wait_last) begin
      bound = within_now;
    end else if (switched_reg) begin
      bound = start_floor_reg + ceil_now - 8'd2;
    end else begin
      bound = start_within_reg;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_last <= 1'b0;
      switched_reg <= 1'b0;
      wait_cycles <= '0;
      other_grants <= '0;
      last_bound_reg <= 8'd0;
      work_age <= '0;
    end else begin
      wait_last <= watch_wait;
      if (watch_wait) begin
        if (!wait_last) begin
          start_floor_reg <= floor_now;
          start_within_reg <= within_now;
        end
        switched_reg <= (wait_last && switched_reg) || dut.switch_valid;
        if (wait_cycles != '1) begin
          wait_cycles <= wait_cycles + 1'b1;
        end
        if (counted_grant && other_grants != '1) begin
          other_grants <= other_grants + 1'b1;
        end
        last_bound_reg <= bound;
      end else begin
        switched_reg <= 1'b0;
        wait_cycles <= '0;
        other_grants <= '0;
      end

      // Work age restarts at a snapshot and while the group is held
      if (!owed[watch] || snapshot[watch] || held[watch]) begin
        work_age <= '0;
      end else if (work_age != '1) begin
        work_age <= work_age + 1'b1;
      end
    end
  end

  wire [7:0] snapshot_bound = watch_wait ? bound : last_bound_reg;

  // Pointer of the walk, and whether the walk continues in the spare
  wire [5:0] pointer = dut.u_launcher.pointer_reg;
  wire next_spare = dut.u_launcher.spare_seen_reg;

`endif

`ifdef CHECK_WALK_RULE
  // The walk as the specification states it: from the pointer, the first
  // position whose group can be granted, continuing past the end of the round
  // in the calendar that follows. A group owed a slot goes first, lowest
  // group first, and leaves the pointer where it is. The loading group is
  // owed the slot when the walk passes its position.
  logic [6:0] rank[GROUPS];
  logic [5:0] after[GROUPS];
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      rank[g] = 7'd127;
      for (int c = 0; c < 8; c++) begin
        if (c < dut.u_calendar.active_weight[g] && 6'(dut.u_calendar.active_pos[g][c]) >= pointer
            && 7'(dut.u_calendar.active_pos[g][c]) < rank[g]) begin
          rank[g] = 7'(dut.u_calendar.active_pos[g][c]);
        end
      end
      if (rank[g] == 7'd127) begin
        rank[g] = 7'd64 + 7'(next_spare ? dut.u_calendar.spare_pos[g][0] : dut.u_calendar.active_pos[g][0]);
      end
      after[g] = 6'(rank[g][4:0]) + 6'd1;
    end
  end

  logic [GROUPS-1:0] can_grant;
  logic [GROUPS-1:0] owed_set;
  logic [GROUP_W-1:0] loading_group;
  logic loading_now;
  logic owed_pick_valid;
  logic [GROUP_W-1:0] owed_pick;
  logic [GROUP_W-1:0] walk_pick;
  logic walk_valid;
  always_comb begin
    loading_now = grant_history[4];
    loading_group = group_history[4];
    owed_set = dut.u_launcher.owed_reg;
    for (int g = 0; g < GROUPS; g++) begin
      can_grant[g] = dut.request[g] && !dut.held[g] && !(loading_now && loading_group == GROUP_W'(g));
    end
    owed_pick_valid = 1'b0;
    owed_pick = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (can_grant[g] && owed_set[g]) begin
        owed_pick_valid = 1'b1;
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
  end

  // Decision recorded for the cycle the grant shows
  logic decided_reg;
  logic owed_grant_reg;
  logic [GROUP_W-1:0] expect_group_reg;
  logic [5:0] expect_pointer_reg;
  logic [GROUPS-1:0] expect_owed_reg;
  logic expect_switch;
  always_comb begin
    expect_switch = !owed_pick_valid && rank[walk_pick][6] && next_spare;
  end
  always_ff @(posedge clk) begin
    decided_reg <= !rst && dut.grant_fire;
    owed_grant_reg <= owed_pick_valid;
    expect_group_reg <= owed_pick_valid ? owed_pick : walk_pick;
    expect_pointer_reg <= owed_pick_valid ? pointer : after[walk_pick];
    expect_owed_reg <= (owed_set & dut.request & ~(GROUPS'(1) << (owed_pick_valid ? owed_pick : walk_pick)))
        | ((!owed_pick_valid && loading_now && dut.request[loading_group]
            && (rank[loading_group] < rank[walk_pick]
                || (rank[loading_group] == rank[walk_pick] && loading_group < walk_pick)))
            ? (GROUPS'(1) << loading_group) : '0);
  end
`endif

  always_comb begin
    if (!rst) begin
`ifdef CHECK_PENDING_KEPT
      for (int g = 0; g < GROUPS; g++) begin
        assert (!owed[g] || dut.pending_reg[g]);
      end
`endif
`ifdef CHECK_PENDING_EXACT
      for (int g = 0; g < GROUPS; g++) begin
        assert (owed[g] == dut.pending_reg[g]);
      end
`endif
`ifdef CHECK_LAUNCH_BOUND
      for (int g = 0; g < GROUPS; g++) begin
        assert (wait_age[g] < AGE_W'(20) || granted[g]);
      end
`endif
`ifdef CHECK_SNAPSHOT_BOUND_EQUAL
      for (int g = 0; g < GROUPS; g++) begin
        assert (owed_age[g] < AGE_W'(26) || snapshot[g]);
      end
`endif
`ifdef CHECK_SLOT_BOUND
      if (watch_wait) begin
        assert (!(switched_reg && dut.switch_valid));
        assert (9'(other_grants) + 9'(counted_grant) <= 9'(bound) + 9'(OWED_SLOTS));
      end
`endif
`ifdef CHECK_WAIT_BOUND
      if (watch_wait) begin
        assert (12'(wait_cycles) < 12'd6 * (12'(bound) + 12'd3));
      end
`endif
`ifdef CHECK_SNAPSHOT_BOUND
      if (owed[watch] && !snapshot[watch]) begin
        assert (12'(work_age) < 12'd6 * (12'(snapshot_bound) + 12'd4));
      end
`endif
`ifdef CHECK_HELD
      for (int g = 0; g < GROUPS; g++) begin
        assert (held[g] == dut.held[g]);
        assert (requesting[g] == dut.request[g] || snapshot[g]);
      end
`endif
`ifdef CHECK_WALK_RULE
      // The walk continues in the spare only while it is ready
      assert (!next_spare || dut.spare_ready);

      // A grant exactly when a group can be granted and the slot is free
      if (dut.u_launcher.slot_free) begin
        assert (dut.grant_fire == (|can_grant));
      end
      if (dut.grant_fire) begin
        assert (dut.switch_valid == expect_switch);
      end
      if (decided_reg) begin
        assert (load_valid);
        assert (load_group == expect_group_reg);
        assert (pointer == expect_pointer_reg);
        assert (dut.u_launcher.owed_reg == expect_owed_reg);
      end
`endif
`ifdef CHECK_SWITCH_READY
      assert (!dut.switch_valid || dut.spare_ready);
`endif
`ifdef CHECK_GRANT_SPACING
      assert (!load_valid || since_grant >= 3'd6);
`endif
`ifdef CHECK_NO_LOADING_GRANT
      for (int g = 0; g < GROUPS; g++) begin
        assert (!(granted[g] && snapshot[g]));
      end
`endif
    end
  end

endmodule
