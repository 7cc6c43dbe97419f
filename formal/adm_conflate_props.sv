// Conflation properties at four groups, as immediate assertions for SymbiYosys
`include "adm_defs.vh"

module adm_conflate_props #(
    parameter GROUPS = 4,
    parameter GROUP_W = 2
) (
    input logic clk,
    input logic rst_in,
    input logic start,
    input logic [GROUP_W-1:0] start_group,
    input logic [`ADM_SEQ_W-1:0] start_stamp,
    input logic [`ADM_BANKS-1:0] qual_present,
    input logic [`ADM_BANKS*`ADM_PRICE_W-1:0] qual_price,
    input logic [`ADM_BANKS*`ADM_QTY_W-1:0] qual_qty,
    input logic [`ADM_BANKS*`ADM_GEN_W-1:0] qual_gen,
    input logic [`ADM_BANKS*`ADM_LEGS_W-1:0] qual_legs,
    input logic m_axis_tready
);

  localparam ENTRIES = `ADM_ENTRIES;
  localparam VALUE_W = `ADM_PRICE_W + `ADM_QTY_W + `ADM_GEN_W + `ADM_LEGS_W;

  // Reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  wire rst = first || rst_in;

  // Passed launches: six consecutive rows of one group. A group is granted
  // at most once in two slots, so its launches start at least 12 cycles apart.
  logic burst_reg;
  logic [`ADM_ROW_W-1:0] row_reg;
  logic [GROUP_W-1:0] group_reg;
  logic [`ADM_SEQ_W-1:0] stamp_reg;
  logic [3:0] since_start_reg;

  wire qual_valid = burst_reg || start;
  wire [`ADM_ROW_W-1:0] qual_row = burst_reg ? row_reg : {`ADM_ROW_W{1'b0}};
  wire [GROUP_W-1:0] qual_group = burst_reg ? group_reg : start_group;
  wire [`ADM_SEQ_W-1:0] qual_stamp = burst_reg ? stamp_reg : start_stamp;
  wire qual_first = qual_valid && !burst_reg;
  wire qual_last = burst_reg && (row_reg == 3'd5);

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_reg <= 1'b0;
      row_reg <= '0;
      group_reg <= '0;
      stamp_reg <= '0;
      since_start_reg <= 4'd15;
    end else begin
      if (start && !burst_reg) begin
        burst_reg <= 1'b1;
        row_reg <= 3'd1;
        group_reg <= start_group;
        stamp_reg <= start_stamp;
        since_start_reg <= 4'd1;
      end else begin
        if (burst_reg) begin
          row_reg <= row_reg + 1'b1;
          if (row_reg == 3'd5) begin
            burst_reg <= 1'b0;
          end
        end
        if (since_start_reg != 4'd15) begin
          since_start_reg <= since_start_reg + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!rst && start) begin
      assume (!burst_reg);
      assume (start_group != group_reg || since_start_reg >= 4'd12);
    end
  end

  // The instance number is a tie-off
  (* anyconst *) logic [3:0] instance_id;

  wire m_axis_tvalid;
  wire [`ADM_QUOTE_W-1:0] m_axis_tdata;
  wire m_axis_tlast;

  adm_conflate #(
      .GROUPS (GROUPS),
      .GROUP_W(GROUP_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .instance_id(instance_id),
      .qual_valid(qual_valid),
      .qual_first(qual_first),
      .qual_last(qual_last),
      .qual_row(qual_row),
      .qual_group(qual_group),
      .qual_stamp(qual_stamp),
      .qual_present(qual_present),
      .qual_price(qual_price),
      .qual_qty(qual_qty),
      .qual_gen(qual_gen),
      .qual_legs(qual_legs),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast)
  );

  // Absent results carry zeros
  always_comb begin
    for (int b = 0; b < `ADM_BANKS; b++) begin
      if (!qual_present[b]) begin
        assume (qual_price[b*`ADM_PRICE_W+:`ADM_PRICE_W] == '0);
        assume (qual_qty[b*`ADM_QTY_W+:`ADM_QTY_W] == '0);
        assume (qual_gen[b*`ADM_GEN_W+:`ADM_GEN_W] == '0);
        assume (qual_legs[b*`ADM_LEGS_W+:`ADM_LEGS_W] == '0);
      end
    end
  end

  // Egress pick signals, connected to the unit by the proof script
  wire probe_b_fire;
  wire probe_a_valid_reg;
  wire [GROUP_W-1:0] probe_a_group_reg;
  wire [GROUPS-1:0] probe_a_onehot_reg;
  wire [`ADM_ENTRY_W-1:0] probe_pick_entry;
  wire [ENTRIES-1:0] probe_entry_onehot;
  wire [GROUPS*ENTRIES-1:0] probe_dirty_reg;

  // Dirty bit of the picked entry, clear for an entry number past the table
  logic picked_dirty;
  always_comb begin
    picked_dirty = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (probe_a_group_reg == GROUP_W'(g) && probe_pick_entry == `ADM_ENTRY_W'(e)) begin
          picked_dirty = probe_dirty_reg[g*ENTRIES+e];
        end
      end
    end
  end

  // Port history
  logic stalled_reg;
  logic [`ADM_QUOTE_W-1:0] stalled_data_reg;
  always_ff @(posedge clk) begin
    stalled_reg <= !rst && m_axis_tvalid && !m_axis_tready;
    stalled_data_reg <= m_axis_tdata;
  end

  always_comb begin
    if (!rst) begin
`ifdef CHECK_PICK_DIRTY
      assert (!probe_b_fire || picked_dirty);
`endif
`ifdef CHECK_ONE_PICK
      assert (!probe_b_fire || (probe_entry_onehot != '0 && (probe_entry_onehot & (probe_entry_onehot - 1'b1)) == '0));
      assert (!probe_a_valid_reg || (probe_a_onehot_reg != '0 && (probe_a_onehot_reg & (probe_a_onehot_reg - 1'b1)) == '0));
`endif
`ifdef CHECK_AXIS_STABLE
      assert (!stalled_reg || (m_axis_tvalid && m_axis_tdata == stalled_data_reg));
`endif
    end
  end

endmodule
