// Scheduler properties at four groups, as immediate assertions for SymbiYosys
`include "adm_defs.vh"

module adm_sched_props #(
    parameter GROUPS = 4,
    parameter GROUP_W = 2,
    // Most cycles a requesting group that is not loading waits for its grant
    parameter LAUNCH_BOUND = 20,
    // Most cycles from the pending bit set to the snapshot that reflects it
    parameter SNAPSHOT_BOUND = 26
) (
    input logic clk,
    input logic rst_in,
    input logic [`ADM_TIME_W-1:0] timestamp,
    input logic event_valid,
    input logic [GROUP_W-1:0] event_group,
    input logic [`ADM_TIME_W-1:0] event_arrival,
    input logic cfg_write_valid,
    input logic [GROUP_W-1:0] cfg_write_group,
    input logic repend_valid,
    input logic [GROUP_W-1:0] repend_group,
    input logic [`ADM_TIME_W-1:0] repend_arrival,
    input logic spec_open_in,
    input logic [GROUP_W-1:0] spec_group,
    input logic [`ADM_SPEC_ID_W-1:0] spec_id,
    input logic [`ADM_ENTRY_W-1:0] spec_entry,
    input logic [`ADM_PRICE_W-1:0] spec_price,
    input logic [`ADM_QTY_W-1:0] spec_qty,
    input logic [`ADM_TIME_W-1:0] spec_arrival,
    input logic [`ADM_STATE_W-1:0] launch_lookup_state,
    input logic [`ADM_SEQ_W-1:0] launch_lookup_seq,
    input logic [`ADM_COUNT_W-1:0] cfg_lookup_count,
    input logic [`ADM_GENLIM_W-1:0] cfg_lookup_genlim,
    input logic [`ADM_WEIGHT_W-1:0] cfg_lookup_weight_in,
    input logic [`ADM_MASK_W-1:0] cfg_lookup_bid_mask,
    input logic [`ADM_MASK_W-1:0] cfg_lookup_ask_mask
);

  localparam HISTORY = `ADM_LOAD_CYCLES;
  localparam AGE_W = 6;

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

`ifdef NO_SPECULATION
  wire spec_open = 1'b0;
`else
  wire spec_open = spec_open_in;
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
      .cfg_write_valid(cfg_write_valid),
      .cfg_write_group(cfg_write_group),
      .repend_valid(repend_valid),
      .repend_group(repend_group),
      .repend_arrival(repend_arrival),
      .spec_open(spec_open),
      .spec_group(spec_group),
      .spec_id(spec_id),
      .spec_entry(spec_entry),
      .spec_price(spec_price),
      .spec_qty(spec_qty),
      .spec_arrival(spec_arrival),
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
      .desc_arrival(desc_arrival)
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
        assert (wait_age[g] < AGE_W'(LAUNCH_BOUND) || granted[g]);
      end
`endif
`ifdef CHECK_SNAPSHOT_BOUND
      for (int g = 0; g < GROUPS; g++) begin
        assert (owed_age[g] < AGE_W'(SNAPSHOT_BOUND) || snapshot[g]);
      end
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
