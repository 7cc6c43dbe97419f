// Scheduler: pending bits, one grant per slot, launch descriptor
//
// Events, configuration writes and re-pends set a group's pending bit, and
// the launch's snapshot six cycles after the grant clears it. The launcher
// grants one requesting group per six-cycle slot in the order of a weighted
// calendar. At the snapshot we look up the group's state and configuration
// and send the descriptor one cycle later.
`include "adm_defs.vh"

module adm_sched #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4
) (
    input wire clk,
    input wire rst,
    input wire [`ADM_TIME_W-1:0] timestamp,

    // Work arriving for a group
    input wire event_valid,
    input wire [GROUP_W-1:0] event_group,
    input wire [`ADM_TIME_W-1:0] event_arrival,
    input wire event_arrival_aged,
    input wire cfg_write_valid,
    input wire [GROUP_W-1:0] cfg_write_group,
    input wire repend_valid,
    input wire [GROUP_W-1:0] repend_group,
    input wire [`ADM_TIME_W-1:0] repend_arrival,
    input wire repend_arrival_aged,

    // Open speculation
    input wire spec_open,
    input wire [GROUP_W-1:0] spec_group,
    input wire [`ADM_SPEC_ID_W-1:0] spec_id,
    input wire [`ADM_ENTRY_W-1:0] spec_entry,
    input wire [`ADM_PRICE_W-1:0] spec_price,
    input wire [`ADM_QTY_W-1:0] spec_qty,
    input wire [`ADM_TIME_W-1:0] spec_arrival,
    input wire spec_arrival_aged,

    // Snapshot lookups
    output wire [GROUP_W-1:0] launch_lookup_group,
    input wire [`ADM_STATE_W-1:0] launch_lookup_state,
    input wire [`ADM_SEQ_W-1:0] launch_lookup_seq,
    output wire [GROUP_W-1:0] cfg_lookup_group,
    input wire [`ADM_COUNT_W-1:0] cfg_lookup_count,
    input wire [`ADM_GENLIM_W-1:0] cfg_lookup_genlim,
    input wire [`ADM_WEIGHT_W-1:0] cfg_lookup_weight,
    input wire [`ADM_MASK_W-1:0] cfg_lookup_bid_mask,
    input wire [`ADM_MASK_W-1:0] cfg_lookup_ask_mask,

    // Grant
    output wire load_valid,
    output wire [GROUP_W-1:0] load_group,
    output wire load_half,

    // Launch descriptor
    output reg desc_valid,
    output reg [GROUP_W-1:0] desc_group,
    output reg [`ADM_SEQ_W-1:0] desc_stamp,
    output reg desc_live,
    output reg [`ADM_COUNT_W-1:0] desc_count,
    output reg [`ADM_GENLIM_W-1:0] desc_genlim,
    output reg [`ADM_MASK_W-1:0] desc_bid_mask,
    output reg [`ADM_MASK_W-1:0] desc_ask_mask,
    output reg desc_spec,
    output reg [`ADM_SPEC_ID_W-1:0] desc_spec_id,
    output reg [`ADM_ENTRY_W-1:0] desc_overlay_entry,
    output reg [`ADM_PRICE_W-1:0] desc_overlay_price,
    output reg [`ADM_QTY_W-1:0] desc_overlay_qty,
    output reg [`ADM_TIME_W-1:0] desc_arrival,
    output reg desc_arrival_aged
);

  localparam POS_W = $clog2(8 * GROUPS + 1);

  `include "adm_arrival.vh"

  // Pending work
  reg [GROUPS-1:0] pending_reg;
  reg [`ADM_TIME_W-1:0] arrival_reg[0:GROUPS-1];
  reg [GROUPS-1:0] arrival_aged_reg;
  reg [`ADM_WEIGHT_W-1:0] weight_reg[0:GROUPS-1];

  // Speculation taken by a grant, and the hold of a speculative launch
  reg taken_valid_reg;
  reg [`ADM_SPEC_ID_W-1:0] taken_id_reg;
  reg held_valid_reg;
  reg [GROUP_W-1:0] held_group_reg;
  reg [`ADM_SPEC_ID_W-1:0] held_id_reg;

  // Speculation of the grant, aligned with load_valid
  reg spec_load_reg;
  reg [`ADM_SPEC_ID_W-1:0] spec_load_id_reg;
  reg [`ADM_TIME_W-1:0] spec_load_arrival_reg;
  reg spec_load_arrival_aged_reg;

  // Launch in its load, up to the snapshot
  reg launch_valid_reg;
  reg [2:0] launch_count_reg;
  reg [GROUP_W-1:0] launch_group_reg;
  reg launch_spec_reg;
  reg [`ADM_SPEC_ID_W-1:0] launch_spec_id_reg;
  reg [`ADM_TIME_W-1:0] launch_spec_arrival_reg;
  reg launch_spec_arrival_aged_reg;

  wire grant_fire;
  wire [GROUPS-1:0] grant_mask;

  wire snapshot = launch_valid_reg && (launch_count_reg == `ADM_SLOT_CYCLES);
  wire [GROUPS-1:0] snapshot_mask = snapshot ?
      ({{(GROUPS - 1) {1'b0}}, 1'b1} << launch_group_reg) : {GROUPS{1'b0}};

  assign launch_lookup_group = launch_group_reg;
  assign cfg_lookup_group = launch_group_reg;

  // Requests
  wire spec_fresh = spec_open && !(taken_valid_reg && taken_id_reg == spec_id);
  wire [GROUPS-1:0] spec_request = spec_fresh ?
      ({{(GROUPS - 1) {1'b0}}, 1'b1} << spec_group) : {GROUPS{1'b0}};
  wire [GROUPS-1:0] request = (pending_reg & ~snapshot_mask) | spec_request;
  wire spec_take = grant_fire && (|(spec_request & grant_mask));

  wire snapshot_spec = snapshot && launch_spec_reg && spec_open && (spec_id == launch_spec_id_reg);
  wire [GROUPS-1:0] held = (held_valid_reg ?
      ({{(GROUPS - 1) {1'b0}}, 1'b1} << held_group_reg) : {GROUPS{1'b0}})
      | (snapshot_spec ? snapshot_mask : {GROUPS{1'b0}});

  // Pending bits and oldest arrival
  reg [GROUPS-1:0] set_mask;
  reg [`ADM_TIME_W-1:0] set_arrival[0:GROUPS-1];
  reg [GROUPS-1:0] set_aged;
  integer sg;
  always @(*) begin
    for (sg = 0; sg < GROUPS; sg = sg + 1) begin
      set_mask[sg] = 1'b0;
      set_arrival[sg] = timestamp;
      set_aged[sg] = 1'b0;
      if (cfg_write_valid && cfg_write_group == sg[GROUP_W-1:0]) begin
        set_mask[sg] = 1'b1;
      end
      if (event_valid && event_group == sg[GROUP_W-1:0]) begin
        set_mask[sg] = 1'b1;
        set_arrival[sg] = event_arrival;
        set_aged[sg] = event_arrival_aged;
      end
      // A re-pend carries the oldest arrival of a dropped launch
      if (repend_valid && repend_group == sg[GROUP_W-1:0]) begin
        set_mask[sg] = 1'b1;
        set_arrival[sg] = repend_arrival;
        set_aged[sg] = repend_arrival_aged;
      end
    end
  end

  integer pg;
  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {GROUPS{1'b0}};
      arrival_aged_reg <= {GROUPS{1'b0}};
      for (pg = 0; pg < GROUPS; pg = pg + 1) begin
        arrival_reg[pg] <= {`ADM_TIME_W{1'b0}};
        weight_reg[pg]  <= `ADM_WEIGHT_RESET;
      end
    end else begin
      pending_reg <= set_mask | (pending_reg & ~snapshot_mask);
      for (pg = 0; pg < GROUPS; pg = pg + 1) begin
        if (set_mask[pg] && (!pending_reg[pg] || snapshot_mask[pg])) begin
          arrival_reg[pg] <= set_arrival[pg];
          arrival_aged_reg[pg] <= adm_arrival_aged(set_aged[pg], set_arrival[pg], timestamp);
        end else begin
          arrival_aged_reg[pg] <=
              adm_arrival_aged(arrival_aged_reg[pg], arrival_reg[pg], timestamp);
        end
        if (snapshot_mask[pg]) begin
          weight_reg[pg] <= cfg_lookup_weight;
        end
      end
    end
  end

  // Speculation state
  always @(posedge clk) begin
    if (rst) begin
      taken_valid_reg <= 1'b0;
      taken_id_reg <= {`ADM_SPEC_ID_W{1'b0}};
      held_valid_reg <= 1'b0;
      held_group_reg <= {GROUP_W{1'b0}};
      held_id_reg <= {`ADM_SPEC_ID_W{1'b0}};
      spec_load_reg <= 1'b0;
      spec_load_id_reg <= {`ADM_SPEC_ID_W{1'b0}};
      spec_load_arrival_reg <= {`ADM_TIME_W{1'b0}};
      spec_load_arrival_aged_reg <= 1'b0;
    end else begin
      if (spec_take) begin
        taken_valid_reg <= 1'b1;
        taken_id_reg <= spec_id;
      end else if (!spec_open || spec_id != taken_id_reg) begin
        taken_valid_reg <= 1'b0;
      end

      if (snapshot_spec) begin
        held_valid_reg <= 1'b1;
        held_group_reg <= launch_group_reg;
        held_id_reg <= launch_spec_id_reg;
      end else if (!spec_open || spec_id != held_id_reg) begin
        held_valid_reg <= 1'b0;
      end

      spec_load_reg <= spec_take;
      if (grant_fire) begin
        spec_load_id_reg <= spec_id;
        spec_load_arrival_reg <= spec_arrival;
        spec_load_arrival_aged_reg <= adm_arrival_aged(spec_arrival_aged, spec_arrival, timestamp);
      end else begin
        spec_load_arrival_aged_reg <=
            adm_arrival_aged(spec_load_arrival_aged_reg, spec_load_arrival_reg, timestamp);
      end
    end
  end

  // Launch record from the grant to the snapshot
  always @(posedge clk) begin
    if (rst) begin
      launch_valid_reg <= 1'b0;
      launch_count_reg <= 3'd0;
      launch_group_reg <= {GROUP_W{1'b0}};
      launch_spec_reg <= 1'b0;
      launch_spec_id_reg <= {`ADM_SPEC_ID_W{1'b0}};
      launch_spec_arrival_reg <= {`ADM_TIME_W{1'b0}};
    end else if (load_valid) begin
      launch_valid_reg <= 1'b1;
      launch_count_reg <= 3'd1;
      launch_group_reg <= load_group;
      launch_spec_reg <= spec_load_reg && !pending_reg[load_group];
      launch_spec_id_reg <= spec_load_id_reg;
      launch_spec_arrival_reg <= spec_load_arrival_reg;
    end else if (snapshot) begin
      launch_valid_reg <= 1'b0;
    end else if (launch_valid_reg) begin
      launch_count_reg <= launch_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      launch_spec_arrival_aged_reg <= 1'b0;
    end else if (load_valid) begin
      launch_spec_arrival_aged_reg <=
          adm_arrival_aged(spec_load_arrival_aged_reg, spec_load_arrival_reg, timestamp);
    end else begin
      launch_spec_arrival_aged_reg <=
          adm_arrival_aged(launch_spec_arrival_aged_reg, launch_spec_arrival_reg, timestamp);
    end
  end

  // Descriptor
  always @(posedge clk) begin
    if (rst) begin
      desc_valid <= 1'b0;
      desc_group <= {GROUP_W{1'b0}};
      desc_stamp <= {`ADM_SEQ_W{1'b0}};
      desc_live <= 1'b0;
      desc_count <= `ADM_COUNT_RESET;
      desc_genlim <= `ADM_GENLIM_RESET;
      desc_bid_mask <= `ADM_MASK_RESET;
      desc_ask_mask <= `ADM_MASK_RESET;
      desc_spec <= 1'b0;
      desc_spec_id <= {`ADM_SPEC_ID_W{1'b0}};
      desc_overlay_entry <= {`ADM_ENTRY_W{1'b0}};
      desc_overlay_price <= {`ADM_PRICE_W{1'b0}};
      desc_overlay_qty <= {`ADM_QTY_W{1'b0}};
      desc_arrival <= {`ADM_TIME_W{1'b0}};
      desc_arrival_aged <= 1'b0;
    end else begin
      desc_valid <= snapshot;
      if (snapshot) begin
        desc_group <= launch_group_reg;
        desc_stamp <= launch_lookup_seq;
        desc_live <= (launch_lookup_state == `ADM_STATE_LIVE);
        desc_count <= cfg_lookup_count;
        desc_genlim <= cfg_lookup_genlim;
        desc_bid_mask <= cfg_lookup_bid_mask;
        desc_ask_mask <= cfg_lookup_ask_mask;
        desc_spec <= snapshot_spec;
        desc_spec_id <= launch_spec_id_reg;
        desc_overlay_entry <= spec_entry;
        desc_overlay_price <= spec_price;
        desc_overlay_qty <= spec_qty;
        if (pending_reg[launch_group_reg] && !snapshot_spec) begin
          desc_arrival <= arrival_reg[launch_group_reg];
          desc_arrival_aged <= adm_arrival_aged(
              arrival_aged_reg[launch_group_reg], arrival_reg[launch_group_reg], timestamp
          );
        end else begin
          desc_arrival <= launch_spec_arrival_reg;
          desc_arrival_aged <= adm_arrival_aged(
              launch_spec_arrival_aged_reg, launch_spec_arrival_reg, timestamp
          );
        end
      end else begin
        desc_arrival_aged <= adm_arrival_aged(desc_arrival_aged, desc_arrival, timestamp);
      end
    end
  end

  // Calendar and launcher
  wire [GROUPS*`ADM_WEIGHT_W-1:0] weight_flat;
  wire [GROUPS*8*(POS_W-1)-1:0] active_pos_flat;
  wire [GROUPS*`ADM_WEIGHT_W-1:0] active_count_flat;
  wire [GROUPS*(POS_W-1)-1:0] spare_first_flat;
  wire spare_ready;
  wire switch_valid;

  genvar wg;
  generate
    for (wg = 0; wg < GROUPS; wg = wg + 1) begin : g_weight
      assign weight_flat[wg*`ADM_WEIGHT_W+:`ADM_WEIGHT_W] = weight_reg[wg];
    end
  endgenerate

  adm_sched_calendar #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .POS_W  (POS_W)
  ) u_calendar (
      .clk(clk),
      .rst(rst),
      .weight_flat(weight_flat),
      .switch_valid(switch_valid),
      .active_pos_flat(active_pos_flat),
      .active_count_flat(active_count_flat),
      .spare_first_flat(spare_first_flat),
      .spare_ready(spare_ready)
  );

  adm_sched_launcher #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W),
      .POS_W  (POS_W)
  ) u_launcher (
      .clk(clk),
      .rst(rst),
      .request(request),
      .held(held),
      .active_pos_flat(active_pos_flat),
      .active_count_flat(active_count_flat),
      .spare_first_flat(spare_first_flat),
      .spare_ready(spare_ready),
      .switch_valid(switch_valid),
      .grant_fire(grant_fire),
      .grant_mask(grant_mask),
      .load_valid(load_valid),
      .load_group(load_group),
      .load_half(load_half)
  );

endmodule
