// Bound checks on the scheduler: slots, pending bits, holds, calendar and service time
`include "adm_defs.vh"

module adm_sched_checker #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4,
    parameter ENTRY_W = $clog2(8 * GROUPS + 1) - 1
) (
    input logic clk,
    input logic rst,
    input logic [`ADM_TIME_W-1:0] timestamp,
    input logic event_valid,
    input logic [GROUP_W-1:0] event_group,
    input logic cfg_write_valid,
    input logic [GROUP_W-1:0] cfg_write_group,
    input logic repend_valid,
    input logic [GROUP_W-1:0] repend_group,
    input logic spec_open,
    input logic [GROUP_W-1:0] spec_group,
    input logic [`ADM_SPEC_ID_W-1:0] spec_id,
    input logic [`ADM_WEIGHT_W-1:0] cfg_lookup_weight,
    input logic load_valid,
    input logic [GROUP_W-1:0] load_group,
    input logic desc_valid,
    input logic [GROUP_W-1:0] desc_group,
    input logic desc_spec,
    input logic [`ADM_SPEC_ID_W-1:0] desc_spec_id,
    input logic [GROUPS-1:0] pending,
    input logic [`ADM_TIME_W-1:0] arrival[GROUPS],
    input logic [GROUPS-1:0] arrival_aged,
    input logic build_place,
    input logic build_found,
    input logic switch_valid,
    input logic [GROUPS*8*ENTRY_W-1:0] active_pos,
    input logic [GROUPS*`ADM_WEIGHT_W-1:0] active_count
);

  localparam HISTORY = `ADM_LOAD_CYCLES;
  localparam SLOT_INDEX = `ADM_SLOT_CYCLES - 1;
  localparam SLOTS = 8;

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Grant history: entry k is the grant k + 1 cycles ago
  logic [HISTORY-1:0] grant_history;
  logic [GROUP_W-1:0] group_history  [HISTORY];
  logic [ GROUPS-1:0] pending_history[HISTORY];

  always_ff @(posedge clk) begin
    if (rst) begin
      grant_history <= '0;
    end else begin
      grant_history <= {grant_history[HISTORY-2:0], load_valid};
    end
    group_history[0]   <= load_group;
    pending_history[0] <= pending;
    for (int k = 1; k < HISTORY; k++) begin
      group_history[k]   <= group_history[k-1];
      pending_history[k] <= pending_history[k-1];
    end
  end

  // Snapshot of each group in this cycle
  logic [GROUPS-1:0] snapshot;
  logic [GROUPS-1:0] set_now;
  logic [GROUPS-1:0] in_flight;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      snapshot[g] = grant_history[SLOT_INDEX] && group_history[SLOT_INDEX] == GROUP_W'(g);
      set_now[g] = (event_valid && event_group == GROUP_W'(g))
          || (cfg_write_valid && cfg_write_group == GROUP_W'(g))
          || (repend_valid && repend_group == GROUP_W'(g));
      in_flight[g] = load_valid && load_group == GROUP_W'(g);
      for (int k = 0; k < SLOT_INDEX; k++) begin
        if (grant_history[k] && group_history[k] == GROUP_W'(g)) begin
          in_flight[g] = 1'b1;
        end
      end
    end
  end

  // Hold of a launch that carries an open speculation
  logic hold_valid;
  logic [GROUP_W-1:0] hold_group;
  logic [`ADM_SPEC_ID_W-1:0] hold_id;
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_valid <= 1'b0;
      hold_group <= '0;
      hold_id <= '0;
    end else if (desc_valid && desc_spec) begin
      hold_valid <= 1'b1;
      hold_group <= desc_group;
      hold_id <= desc_spec_id;
    end else if (!spec_open || spec_id != hold_id) begin
      hold_valid <= 1'b0;
    end
  end

  // Speculation taken by a grant. The grant decision comes one cycle before
  // load_valid, so we compare with the speculation of that cycle.
  logic spec_open_last;
  logic [GROUP_W-1:0] spec_group_last;
  logic [`ADM_SPEC_ID_W-1:0] spec_id_last;
  logic taken_valid;
  logic [`ADM_SPEC_ID_W-1:0] taken_id;
  always_ff @(posedge clk) begin
    if (rst) begin
      spec_open_last <= 1'b0;
      spec_group_last <= '0;
      spec_id_last <= '0;
      taken_valid <= 1'b0;
      taken_id <= '0;
    end else begin
      spec_open_last <= spec_open;
      spec_group_last <= spec_group;
      spec_id_last <= spec_id;
      if (load_valid && spec_open_last && spec_group_last == load_group) begin
        taken_valid <= 1'b1;
        taken_id <= spec_id_last;
      end else if (!spec_open || spec_id != taken_id) begin
        taken_valid <= 1'b0;
      end
    end
  end

  // Weights of the calendar in force, one group's field
  function automatic int weight_of(input logic [GROUPS*`ADM_WEIGHT_W-1:0] counts, input int group);
    return int'(counts[group*`ADM_WEIGHT_W+:`ADM_WEIGHT_W]);
  endfunction

  // Grants to other groups that the calendar walk can pass, within one
  // calendar of total W and weight w, and across a switch to (W', w'). A
  // weight of 0 is taken as 1 only to avoid a divide by zero, because the
  // calendar assertions below already fail on it.
  function automatic int within_bound(input int total, input int weight);
    int spacing;
    if (weight < 1) weight = 1;
    spacing = (2 * total + weight - 1) / weight - 2;
    return (total - weight < spacing) ? total - weight : spacing;
  endfunction

  function automatic int switch_bound(input int total, input int weight, input int new_total,
                                      input int new_weight);
    if (weight < 1) weight = 1;
    if (new_weight < 1) new_weight = 1;
    return total / weight + (new_total + new_weight - 1) / new_weight - 2;
  endfunction

  // Calendar in force. Every position from 0 to W - 1 is used once, and the
  // c-th position of a group of weight w lies in [cW/w, (c + 1)W/w), which we
  // test as cW <= pw < (c + 1)W to stay in integers.
  int calendar_total;
  logic calendar_permutation;
  logic [GROUPS-1:0] calendar_window;
  always_comb begin : calendar_scan
    logic [SLOTS*GROUPS-1:0] used;
    int weight;
    int position;
    calendar_total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      calendar_total += weight_of(active_count, g);
    end
    used = '0;
    calendar_permutation = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      weight = weight_of(active_count, g);
      calendar_window[g] = weight >= 1 && weight <= SLOTS;
      for (int c = 0; c < SLOTS; c++) begin
        if (c < weight) begin
          position = int'(active_pos[(g*SLOTS+c)*ENTRY_W+:ENTRY_W]);
          if (c * calendar_total > position * weight
              || position * weight >= (c + 1) * calendar_total) begin
            calendar_window[g] = 1'b0;
          end
          if (position >= calendar_total || used[position]) begin
            calendar_permutation = 1'b0;
          end
          used[position] = 1'b1;
        end
      end
    end
  end

  // The launcher's switch shows in the active calendar one cycle later
  logic calendar_switched;
  always_ff @(posedge clk) calendar_switched <= !rst && switch_valid;

  // Waiting groups. A group waits while it requests and is neither loading
  // (grant to snapshot) nor held by its own speculative launch.
  logic [GROUPS-1:0] owed;
  logic [GROUPS-1:0] requesting;
  logic [GROUPS-1:0] loading;
  logic [GROUPS-1:0] held;
  logic [GROUPS-1:0] waiting;
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      requesting[g] = owed[g] || (spec_open && spec_group == GROUP_W'(g)
          && !(taken_valid && taken_id == spec_id));
      loading[g] = in_flight[g] || snapshot[g];
      held[g] = (desc_valid && desc_spec && desc_group == GROUP_W'(g))
          || (hold_valid && hold_group == GROUP_W'(g));
      waiting[g] = requesting[g] && !loading[g] && !held[g];
    end
  end

  // State of each wait: the calendar at its first cycle, the calendar it
  // switched to, the cycles so far and the grants other groups got
  logic [GROUPS-1:0] wait_open;
  logic [GROUPS-1:0] wait_crossed;
  int wait_total[GROUPS];
  int wait_weight[GROUPS];
  int new_total[GROUPS];
  int new_weight[GROUPS];
  int wait_cycles[GROUPS];
  int wait_others[GROUPS];
  int last_bound[GROUPS];
  int event_age[GROUPS];

  // Bound of the wait in this cycle
  logic [GROUPS-1:0] crossed;
  logic [GROUPS-1:0] second_switch;
  int start_total[GROUPS];
  int start_weight[GROUPS];
  int cross_total[GROUPS];
  int cross_weight[GROUPS];
  int slot_bound[GROUPS];
  int others_now[GROUPS];
  int cycles_now[GROUPS];
  int event_bound[GROUPS];
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      start_total[g] = wait_open[g] ? wait_total[g] : calendar_total;
      start_weight[g] = wait_open[g] ? wait_weight[g] : weight_of(active_count, g);
      crossed[g] = wait_open[g] && (wait_crossed[g] || calendar_switched);
      second_switch[g] = waiting[g] && wait_open[g] && wait_crossed[g] && calendar_switched;
      cross_total[g] = wait_crossed[g] ? new_total[g] : calendar_total;
      cross_weight[g] = wait_crossed[g] ? new_weight[g] : weight_of(active_count, g);
      if (crossed[g]) begin
        slot_bound[g] =
            switch_bound(start_total[g], start_weight[g], cross_total[g], cross_weight[g]);
      end else begin
        slot_bound[g] = within_bound(start_total[g], start_weight[g]);
      end
      others_now[g] = (wait_open[g] ? wait_others[g] : 0)
          + ((load_valid && load_group != GROUP_W'(g)) ? 1 : 0);
      cycles_now[g] = wait_open[g] ? wait_cycles[g] : 0;
      event_bound[g] = waiting[g] ? slot_bound[g] : last_bound[g];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= '0;
      wait_open <= '0;
      wait_crossed <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        wait_total[g]  <= GROUPS;
        wait_weight[g] <= 1;
        new_total[g]   <= GROUPS;
        new_weight[g]  <= 1;
        wait_cycles[g] <= 0;
        wait_others[g] <= 0;
        last_bound[g]  <= within_bound(GROUPS, 1);
        event_age[g]   <= 0;
      end
    end else begin
      owed <= set_now | (owed & ~snapshot);
      for (int g = 0; g < GROUPS; g++) begin
        if (waiting[g]) begin
          wait_open[g] <= 1'b1;
          wait_crossed[g] <= crossed[g];
          wait_total[g] <= start_total[g];
          wait_weight[g] <= start_weight[g];
          wait_cycles[g] <= cycles_now[g] + 1;
          wait_others[g] <= others_now[g];
          last_bound[g] <= slot_bound[g];
          if (!wait_crossed[g]) begin
            new_total[g]  <= calendar_total;
            new_weight[g] <= weight_of(active_count, g);
          end
        end else begin
          wait_open[g] <= 1'b0;
          wait_crossed[g] <= 1'b0;
        end

        // Age of the oldest event not yet in a snapshot. A hold restarts it,
        // as if the event came in the hold's last cycle.
        if (owed[g] && !snapshot[g]) begin
          event_age[g] <= held[g] ? 1 : event_age[g] + 1;
        end else if (set_now[g]) begin
          event_age[g] <= 1;
        end else begin
          event_age[g] <= 0;
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_service
    slot_bound_held :
    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        waiting[g] |-> others_now[g] <= slot_bound[g] + 2)
    else
      $error(
          "sched: group %0d waited through %0d grants to other groups, bound %0d",
          g,
          $sampled(
              others_now[g]
          ),
          $sampled(
              slot_bound[g]
          ) + 2
      );

    grant_bound_held :
    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        waiting[g] |-> cycles_now[g] < `ADM_SLOT_CYCLES * (slot_bound[g] + 3))
    else
      $error(
          "sched: group %0d still waiting %0d cycles after its wait began, bound %0d",
          g,
          $sampled(
              cycles_now[g]
          ),
          `ADM_SLOT_CYCLES * ($sampled(
              slot_bound[g]
          ) + 3)
      );

    snapshot_bound_held :
    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        owed[g] && !held[g] && event_age[g] >= `ADM_SLOT_CYCLES * (event_bound[g] + 4) + 1
        |-> snapshot[g])
    else
      $error(
          "sched: event of group %0d not in a snapshot after %0d cycles", g, $sampled(event_age[g])
      );

    // The walk reaches a waiting group before a second round ends
    one_switch_per_wait :
    assert property (@(posedge clk) disable iff (rst || rst_sampled) !second_switch[g])
    else $error("sched: wait of group %0d spans two calendar switches", g);

    position_in_window :
    assert property (@(posedge clk) disable iff (rst || rst_sampled) calendar_window[g])
    else $error("sched: calendar position of group %0d outside its window", g);
  end

  positions_used_once :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) calendar_permutation)
  else $error("sched: calendar positions are not 0 to W - 1, each used once");

  // Least slack seen against each bound, printed at the end of the run
  int least_slots = 1 << 30;
  int least_slots_group = -1;
  int least_slots_seen = 0;
  int least_slots_bound = 0;
  int least_cycles = 1 << 30;
  int least_cycles_group = -1;
  int least_cycles_seen = 0;
  int least_cycles_bound = 0;
  int least_age = 1 << 30;
  int least_age_group = -1;
  int least_age_seen = 0;
  int least_age_bound = 0;
  int switched_waits = 0;
  always_ff @(posedge clk) begin
    if (!rst && !rst_sampled) begin
      switched_waits <= switched_waits + $countones(waiting & crossed & ~wait_crossed);
      for (int g = 0; g < GROUPS; g++) begin
        if (waiting[g] && slot_bound[g] + 2 - others_now[g] < least_slots) begin
          least_slots <= slot_bound[g] + 2 - others_now[g];
          least_slots_group <= g;
          least_slots_seen <= others_now[g];
          least_slots_bound <= slot_bound[g] + 2;
        end
        if (waiting[g] && `ADM_SLOT_CYCLES * (slot_bound[g] + 3) - cycles_now[g] - 1 < least_cycles) begin
          least_cycles <= `ADM_SLOT_CYCLES * (slot_bound[g] + 3) - cycles_now[g] - 1;
          least_cycles_group <= g;
          least_cycles_seen <= cycles_now[g] + 1;
          least_cycles_bound <= `ADM_SLOT_CYCLES * (slot_bound[g] + 3);
        end
        if (snapshot[g] && owed[g]
            && `ADM_SLOT_CYCLES * (event_bound[g] + 4) + 1 - event_age[g] < least_age) begin
          least_age <= `ADM_SLOT_CYCLES * (event_bound[g] + 4) + 1 - event_age[g];
          least_age_group <= g;
          least_age_seen <= event_age[g];
          least_age_bound <= `ADM_SLOT_CYCLES * (event_bound[g] + 4) + 1;
        end
      end
    end
  end

  final begin
    if (least_slots_group >= 0) begin
      $display("sched: closest wait to the bound: group %0d, %0d grants to others of %0d allowed",
               least_slots_group, least_slots_seen, least_slots_bound);
      $display("sched: closest wait to the bound: group %0d, %0d cycles of %0d allowed",
               least_cycles_group, least_cycles_seen, least_cycles_bound);
      $display("sched: waits across a calendar switch: %0d", switched_waits);
    end
    if (least_age_group >= 0) begin
      $display(
          "sched: closest event to the bound: group %0d, snapshot %0d cycles after, %0d allowed",
          least_age_group, least_age_seen, least_age_bound);
    end
  end

  // One grant per slot
  assert property (@(posedge clk) disable iff (rst || rst_sampled) load_valid |=> !load_valid [* 5])
  else $error("sched: two grants within one slot");

  // A loading group is never granted
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      load_valid && grant_history[SLOT_INDEX] |-> load_group != group_history[SLOT_INDEX])
  else $error("sched: group granted while loading");

  // A held group is never granted
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      load_valid && hold_valid |-> load_group != hold_group)
  else $error("sched: group granted while its speculative launch is open");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      load_valid && desc_valid && desc_spec |-> load_group != desc_group)
  else $error("sched: group granted in the cycle its speculative launch started");

  // Pending bits: set by work, kept until a later snapshot
  for (genvar g = 0; g < GROUPS; g++) begin : g_pending
    assert property (@(posedge clk) disable iff (rst || rst_sampled) set_now[g] |=> pending[g])
    else $error("sched: work for group %0d did not set its pending bit", g);

    assert property (@(posedge clk) disable iff (rst || rst_sampled) pending[g] && !snapshot[g] |=> pending[g])
    else $error("sched: pending bit of group %0d lost without a snapshot", g);

    assert property (@(posedge clk) disable iff (rst || rst_sampled) snapshot[g] && !set_now[g] |=> !pending[g])
    else $error("sched: snapshot of group %0d left its pending bit set", g);

    assert property (@(posedge clk) disable iff (rst || rst_sampled) !pending[g] && !set_now[g] |=> !pending[g])
    else $error("sched: pending bit of group %0d set without work", g);
  end

  // Aged bits of the oldest arrivals. A held arrival becomes aged at the end
  // of a 2^16-cycle block when its top bit differs from the stamp's, and
  // stays aged. A configuration write alone stamps its own cycle, unaged.
  // We hold the previous cycle's values in registers of each loop iteration,
  // because Verilator 5.052 keeps one history of $past and |=> for a net
  // declared in a generate loop across all its iterations.
  localparam TIME_TOP = `ADM_TIME_W - 1;
  wire block_end = &timestamp[`ADM_SERVICE_W-1:0];

  // Registered stamp, since $past(timestamp) inside the loop let a
  // configuration stamp one cycle off pass in Verilator 5.052
  logic [`ADM_TIME_W-1:0] last_timestamp_reg;
  always_ff @(posedge clk) last_timestamp_reg <= timestamp;

  for (genvar g = 0; g < GROUPS; g++) begin : g_arrival
    wire arrival_load = set_now[g] && (!pending[g] || snapshot[g]);
    wire aged_next = arrival_aged[g] || (block_end && (arrival[g][TIME_TOP] != timestamp[TIME_TOP]));
    wire write_alone = cfg_write_valid && (cfg_write_group == GROUP_W'(g))
        && !(event_valid && (event_group == GROUP_W'(g)))
        && !(repend_valid && (repend_group == GROUP_W'(g)));
    logic hold_reg;
    logic predicted_aged_reg;
    logic fresh_reg;

    always_ff @(posedge clk) begin
      hold_reg <= !rst && !arrival_load;
      predicted_aged_reg <= aged_next;
      fresh_reg <= !rst && write_alone && arrival_load;
    end

    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        hold_reg |-> arrival_aged[g] == predicted_aged_reg)
    else $error("sched: aged bit of group %0d broke the block rule while its arrival was held", g);

    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        fresh_reg |-> !arrival_aged[g] && (arrival[g] == last_timestamp_reg))
    else $error("sched: configuration write of group %0d did not stamp a fresh arrival", g);
  end

  // Descriptor seven cycles after its grant
  assert property (@(posedge clk) disable iff (rst || rst_sampled) desc_valid == grant_history[HISTORY-1])
  else $error("sched: descriptor not seven cycles after its grant");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      desc_valid |-> desc_group == group_history[HISTORY-1])
  else $error("sched: descriptor group differs from its grant");

  // Speculation only on a grant without pending work, still open at the snapshot
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      desc_valid && desc_spec |-> !pending_history[HISTORY-1][desc_group])
  else $error("sched: speculative launch granted with work pending");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) desc_valid && desc_spec |-> $past(
      spec_open
  ) && $past(
      spec_id
  ) == desc_spec_id)
  else $error("sched: speculative launch whose speculation was closed at the snapshot");

  // Weights stay in range and every calendar position finds a released slot
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      grant_history[SLOT_INDEX] |-> cfg_lookup_weight >= 4'd1 && cfg_lookup_weight <= 4'd8)
  else $error("sched: weight out of range at a snapshot");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) build_place |-> build_found)
  else $error("sched: calendar position without a released slot");

endmodule

bind adm_sched adm_sched_checker #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_sched_checker (
    .clk(clk),
    .rst(rst),
    .timestamp(timestamp),
    .event_valid(event_valid),
    .event_group(event_group),
    .cfg_write_valid(cfg_write_valid),
    .cfg_write_group(cfg_write_group),
    .repend_valid(repend_valid),
    .repend_group(repend_group),
    .spec_open(spec_open),
    .spec_group(spec_group),
    .spec_id(spec_id),
    .cfg_lookup_weight(cfg_lookup_weight),
    .load_valid(load_valid),
    .load_group(load_group),
    .desc_valid(desc_valid),
    .desc_group(desc_group),
    .desc_spec(desc_spec),
    .desc_spec_id(desc_spec_id),
    .pending(pending_reg),
    .arrival(arrival_reg),
    .arrival_aged(arrival_aged_reg),
    .build_place(u_calendar.placing),
    .build_found(u_calendar.winner_valid_reg),
    .switch_valid(switch_valid),
    .active_pos(active_pos_flat),
    .active_count(active_count_flat)
);
