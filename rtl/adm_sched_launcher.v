// Launcher of the scheduler
//
// After every grant we find, for each group, its first calendar position from
// the pointer, and turn those positions into an order matrix over two
// pipelined cycles. The decision then needs only the current requests: the
// granted group is the grantable one that no other grantable group precedes,
// so the grant follows a request by one cycle when the slot is free.
`include "adm_defs.vh"

module adm_sched_launcher #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4,
    parameter POS_W   = 8
) (
    input wire clk,
    input wire rst,

    input wire [GROUPS-1:0] request,
    input wire [GROUPS-1:0] held,

    input wire [GROUPS*8*(POS_W-1)-1:0] active_pos_flat,
    input wire [GROUPS*`ADM_WEIGHT_W-1:0] active_count_flat,
    input wire [GROUPS*(POS_W-1)-1:0] spare_first_flat,
    input wire spare_ready,
    output wire switch_valid,

    output wire grant_fire,
    output wire [GROUPS-1:0] grant_mask,

    output wire load_valid,
    output wire [GROUP_W-1:0] load_group,
    output wire load_half
);

  localparam SLOTS = 8;
  localparam ENTRY_W = POS_W - 1;

  // Grant timing and pointer
  reg load_valid_reg;
  reg [GROUP_W-1:0] load_group_reg;
  reg load_half_reg;
  reg half_reg;
  reg [2:0] since_reg;
  reg [POS_W-1:0] pointer_reg;
  reg spare_seen_reg;
  reg [GROUPS-1:0] owed_reg;

  // Order pipeline
  reg fresh1_reg;
  reg fresh2_reg;
  reg [GROUPS-1:0] near_found_reg;
  reg [ENTRY_W-1:0] near_pos_reg[0:GROUPS-1];
  reg [ENTRY_W-1:0] far_pos_reg[0:GROUPS-1];
  reg [GROUPS-1:0] ahead_reg[0:GROUPS-1];
  reg [POS_W-1:0] next_pointer_reg[0:GROUPS-1];
  reg [GROUPS-1:0] wrap_reg;

  assign load_valid = load_valid_reg;
  assign load_group = load_group_reg;
  assign load_half  = load_half_reg;

  // First position of each group at or after the pointer. Lists are in
  // ascending order, so the first entry that is not behind the pointer wins.
  reg near_found[0:GROUPS-1];
  reg [ENTRY_W-1:0] near_pos[0:GROUPS-1];
  reg [ENTRY_W-1:0] far_pos[0:GROUPS-1];
  reg [ENTRY_W-1:0] entry;
  integer g1;
  integer c1;
  always @(*) begin
    entry = {ENTRY_W{1'b0}};
    for (g1 = 0; g1 < GROUPS; g1 = g1 + 1) begin
      near_found[g1] = 1'b0;
      near_pos[g1]   = {ENTRY_W{1'b0}};
      for (c1 = SLOTS - 1; c1 >= 0; c1 = c1 - 1) begin
        entry = active_pos_flat[(g1*SLOTS+c1)*ENTRY_W+:ENTRY_W];
        if (c1 < active_count_flat[g1*`ADM_WEIGHT_W+:`ADM_WEIGHT_W]
            && {1'b0, entry} >= pointer_reg) begin
          near_found[g1] = 1'b1;
          near_pos[g1]   = entry;
        end
      end

      // Past the end of the round the walk continues in the next calendar
      if (spare_seen_reg) begin
        far_pos[g1] = spare_first_flat[g1*ENTRY_W+:ENTRY_W];
      end else begin
        far_pos[g1] = active_pos_flat[g1*SLOTS*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Order matrix, ahead[g][b] when b comes first
  reg [POS_W-1:0] rank[0:GROUPS-1];
  reg [GROUPS-1:0] ahead[0:GROUPS-1];
  reg [POS_W-1:0] next_pointer[0:GROUPS-1];
  integer g3;
  integer b3;
  always @(*) begin
    for (g3 = 0; g3 < GROUPS; g3 = g3 + 1) begin
      if (near_found_reg[g3]) begin
        rank[g3] = {1'b0, near_pos_reg[g3]};
        next_pointer[g3] = {1'b0, near_pos_reg[g3]} + 1'b1;
      end else begin
        rank[g3] = {1'b1, far_pos_reg[g3]};
        next_pointer[g3] = {1'b0, far_pos_reg[g3]} + 1'b1;
      end
    end
    for (g3 = 0; g3 < GROUPS; g3 = g3 + 1) begin
      for (b3 = 0; b3 < GROUPS; b3 = b3 + 1) begin
        ahead[g3][b3] = (rank[b3] < rank[g3]) || (rank[b3] == rank[g3] && b3 < g3);
      end
    end
  end

  integer sp;
  always @(posedge clk) begin
    if (rst) begin
      fresh1_reg <= 1'b0;
      fresh2_reg <= 1'b0;
    end else begin
      fresh1_reg <= !grant_fire;
      fresh2_reg <= fresh1_reg && !grant_fire;
    end
    for (sp = 0; sp < GROUPS; sp = sp + 1) begin
      near_found_reg[sp] <= near_found[sp];
      near_pos_reg[sp] <= near_pos[sp];
      far_pos_reg[sp] <= far_pos[sp];
      ahead_reg[sp] <= ahead[sp];
      next_pointer_reg[sp] <= next_pointer[sp];
      wrap_reg[sp] <= !near_found_reg[sp];
    end
  end

  // Decision
  wire slot_free = (since_reg >= 3'd5) && fresh2_reg;
  wire loading_valid = (since_reg == 3'd5);
  wire [GROUPS-1:0] loading = loading_valid ? ({{(GROUPS - 1) {1'b0}}, 1'b1} << load_group_reg)
      : {GROUPS{1'b0}};
  wire [GROUPS-1:0] grantable = request & ~held & ~loading;
  wire [GROUPS-1:0] owed_ready = owed_reg & grantable;

  // Lowest owed group, and the calendar winner that no grantable group precedes
  reg [GROUPS-1:0] owed_first;
  reg [GROUPS-1:0] winner;
  reg [GROUPS-1:0] loading_ahead;
  integer d;
  always @(*) begin
    for (d = 0; d < GROUPS; d = d + 1) begin
      owed_first[d] = owed_ready[d] && !(|(owed_ready & ({GROUPS{1'b1}} >> (GROUPS - d))));
      winner[d] = grantable[d] && !(|(grantable & ahead_reg[d]));
      loading_ahead[d] = ahead_reg[d][load_group_reg];
    end
  end

  wire owed_any = |owed_ready;
  wire [GROUPS-1:0] grant_onehot = owed_any ? owed_first : winner;

  reg [GROUP_W-1:0] grant_index;
  reg [POS_W-1:0] winner_pointer;
  integer e;
  always @(*) begin
    grant_index = {GROUP_W{1'b0}};
    winner_pointer = {POS_W{1'b0}};
    for (e = 0; e < GROUPS; e = e + 1) begin
      grant_index = grant_index | (grant_onehot[e] ? e[GROUP_W-1:0] : {GROUP_W{1'b0}});
      winner_pointer = winner_pointer | (winner[e] ? next_pointer_reg[e] : {POS_W{1'b0}});
    end
  end

  assign grant_fire = slot_free && (|grantable);
  assign grant_mask = grant_onehot;

  // A loading group whose position the pointer passes is owed that slot
  wire calendar_grant = grant_fire && !owed_any;
  wire skip_loading = calendar_grant && loading_valid && request[load_group_reg]
      && (|(winner & loading_ahead));
  assign switch_valid = calendar_grant && (|(winner & wrap_reg)) && spare_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      load_valid_reg <= 1'b0;
      load_group_reg <= {GROUP_W{1'b0}};
      load_half_reg <= 1'b0;
      half_reg <= 1'b0;
      since_reg <= 3'd7;
      pointer_reg <= {POS_W{1'b0}};
      spare_seen_reg <= 1'b0;
      owed_reg <= {GROUPS{1'b0}};
    end else begin
      load_valid_reg <= grant_fire;
      if (grant_fire) begin
        load_group_reg <= grant_index;
        load_half_reg <= half_reg;
        half_reg <= ~half_reg;
        since_reg <= 3'd0;
        owed_reg <= (owed_reg & request & ~grant_onehot) | (skip_loading ? loading : {GROUPS{1'b0}});
        spare_seen_reg <= spare_ready && !switch_valid;
        if (calendar_grant) begin
          pointer_reg <= winner_pointer;
        end
      end else if (since_reg != 3'd7) begin
        since_reg <= since_reg + 1'b1;
      end
    end
  end

endmodule
