// Bound checks on the scheduler: slots, pending bits, holds and descriptors
`include "adm_defs.vh"

module adm_sched_checker #(
    parameter GROUPS = 16,
    parameter GROUP_W = 4,
    // Grants of other groups a waiting group may see at equal weights
    parameter LAUNCH_BOUND = GROUPS
) (
    input logic clk,
    input logic rst,
    input logic event_valid,
    input logic [GROUP_W-1:0] event_group,
    input logic cfg_write_valid,
    input logic [GROUP_W-1:0] cfg_write_group,
    input logic repend_valid,
    input logic [GROUP_W-1:0] repend_group,
    input logic spec_open,
    input logic [`ADM_SPEC_ID_W-1:0] spec_id,
    input logic [`ADM_WEIGHT_W-1:0] cfg_lookup_weight,
    input logic load_valid,
    input logic [GROUP_W-1:0] load_group,
    input logic desc_valid,
    input logic [GROUP_W-1:0] desc_group,
    input logic desc_spec,
    input logic [`ADM_SPEC_ID_W-1:0] desc_spec_id,
    input logic [GROUPS-1:0] pending,
    input logic [GROUPS*`ADM_WEIGHT_W-1:0] weights,
    input logic build_place,
    input logic build_found
);

  localparam HISTORY = `ADM_LOAD_CYCLES;
  localparam SLOT_INDEX = `ADM_SLOT_CYCLES - 1;
  localparam COUNT_W = $clog2(LAUNCH_BOUND + 2);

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

  // Waiting groups at equal weights and the grants others got meanwhile
  logic uniform;
  logic [GROUPS-1:0] waiting;
  logic [COUNT_W-1:0] others[GROUPS];
  always_ff @(posedge clk) begin
    if (rst) begin
      uniform <= 1'b1;
      waiting <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        others[g] <= '0;
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (weights[g*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] != `ADM_WEIGHT_RESET) begin
          uniform <= 1'b0;
        end
        if (load_valid && load_group == GROUP_W'(g)) begin
          waiting[g] <= 1'b0;
          others[g]  <= '0;
        end else begin
          if (set_now[g] && !in_flight[g]) begin
            waiting[g] <= 1'b1;
          end
          // The bound restarts once a hold on the group ends
          if (hold_valid && hold_group == GROUP_W'(g)) begin
            others[g] <= '0;
          end else if (waiting[g] && load_valid && others[g] <= COUNT_W'(LAUNCH_BOUND)) begin
            others[g] <= others[g] + 1'b1;
          end
        end
      end
    end
  end

  // Cycle bounds at equal weights, checked only while no speculation has
  // opened since reset because the proofs assume none. The proofs give 20
  // and 26 cycles at four groups, and we scale them by one slot per group.
  localparam WAIT_CYCLES = 6 * (GROUPS - 1) + 2;
  localparam SNAPSHOT_CYCLES = WAIT_CYCLES + `ADM_SLOT_CYCLES;
  localparam CYCLES_W = $clog2(SNAPSHOT_CYCLES + 2);
  logic quiet;
  logic [GROUPS-1:0] owed;
  logic [CYCLES_W-1:0] wait_cycles[GROUPS];
  logic [CYCLES_W-1:0] owed_cycles[GROUPS];
  always_ff @(posedge clk) begin
    if (rst) begin
      quiet <= 1'b1;
      owed  <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        wait_cycles[g] <= '0;
        owed_cycles[g] <= '0;
      end
    end else begin
      if (spec_open) begin
        quiet <= 1'b0;
      end
      owed <= set_now | (owed & ~snapshot);
      for (int g = 0; g < GROUPS; g++) begin
        if (!owed[g] || snapshot[g]) begin
          owed_cycles[g] <= '0;
        end else if (owed_cycles[g] != '1) begin
          owed_cycles[g] <= owed_cycles[g] + 1'b1;
        end
        if (!owed[g] || in_flight[g] || snapshot[g]) begin
          wait_cycles[g] <= '0;
        end else if (wait_cycles[g] != '1) begin
          wait_cycles[g] <= wait_cycles[g] + 1'b1;
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_bound
    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        uniform && quiet && !spec_open && wait_cycles[g] >= CYCLES_W'(WAIT_CYCLES)
        |-> load_valid && load_group == GROUP_W'(g))
    else $error("sched: group %0d waited over %0d cycles for its grant", g, WAIT_CYCLES);

    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        uniform && quiet && !spec_open && owed_cycles[g] >= CYCLES_W'(SNAPSHOT_CYCLES) |-> snapshot[g])
    else $error("sched: work for group %0d waited over %0d cycles for a snapshot", g,
                SNAPSHOT_CYCLES);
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

    assert property (@(posedge clk) disable iff (rst || rst_sampled)
        uniform && waiting[g] |-> others[g] < COUNT_W'(LAUNCH_BOUND))
    else $error("sched: group %0d waited past %0d grants at equal weights", g, LAUNCH_BOUND);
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
    .event_valid(event_valid),
    .event_group(event_group),
    .cfg_write_valid(cfg_write_valid),
    .cfg_write_group(cfg_write_group),
    .repend_valid(repend_valid),
    .repend_group(repend_group),
    .spec_open(spec_open),
    .spec_id(spec_id),
    .cfg_lookup_weight(cfg_lookup_weight),
    .load_valid(load_valid),
    .load_group(load_group),
    .desc_valid(desc_valid),
    .desc_group(desc_group),
    .desc_spec(desc_spec),
    .desc_spec_id(desc_spec_id),
    .pending(pending_reg),
    .weights(weight_flat),
    .build_place(u_calendar.placing),
    .build_found(u_calendar.winner_valid_reg)
);
