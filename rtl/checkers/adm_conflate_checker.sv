// Conflation and egress assertions
`include "adm_defs.vh"

module adm_conflate_checker #(
    parameter GROUPS = 16,
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    parameter SKID_DEPTH = 4,
    parameter CREDIT_W = 3
) (
    input wire clk,
    input wire rst,
    input wire qual_valid,
    input wire qual_first,
    input wire qual_last,
    input wire [`ADM_ROW_W-1:0] qual_row,
    input wire [GROUP_W-1:0] qual_group,
    input wire [`ADM_SEQ_W-1:0] qual_stamp,
    input wire [GROUPS*`ADM_ENTRIES-1:0] dirty_reg,
    input wire [GROUPS*`ADM_ENTRIES-1:0] latest_valid_reg,
    input wire [GROUPS*`ADM_ENTRIES-1:0] sent_valid_reg,
    input wire b_fire,
    input wire [GROUP_W-1:0] a_group_reg,
    input wire a_valid_reg,
    input wire [GROUPS-1:0] a_onehot_reg,
    input wire [`ADM_ENTRY_W-1:0] pick_entry,
    input wire [`ADM_ENTRIES-1:0] entry_onehot,
    input wire c_valid_reg,
    input wire [GROUP_W-1:0] c_group_reg,
    input wire [`ADM_ENTRY_W-1:0] c_entry_reg,
    input wire d_valid_reg,
    input wire [GROUP_W-1:0] d_group_reg,
    input wire [`ADM_ENTRY_W-1:0] d_entry_reg,
    input wire r1_valid_reg,
    input wire [GROUP_W-1:0] r1_group_reg,
    input wire [GROUPS-1:0] compare_busy_reg,
    input wire [GROUPS-1:0] compare_closing_reg,
    input wire [GROUPS-1:0] rr_last_reg,
    input wire [GROUP_W+`ADM_ROW_W-1:0] r1_addr_reg,
    input wire [GROUP_W+`ADM_ROW_W-1:0] c_addr,
    input wire [`ADM_BANKS-1:0] latest_rd_en,
    input wire [`ADM_BANKS-1:0] sent_wr_en,
    input wire [CREDIT_W-1:0] reserved_reg,
    input wire [$clog2(SKID_DEPTH):0] skid_count_reg,
    input wire skid_put,
    input wire m_axis_tvalid,
    input wire m_axis_tready,
    input wire [`ADM_QUOTE_W-1:0] m_axis_tdata,
    input wire m_axis_tlast
);

  localparam ENTRIES = `ADM_ENTRIES;
  localparam FLAGS = GROUPS * ENTRIES;
  localparam CAPACITY = SKID_DEPTH + 1;
  localparam VALUE_W = `ADM_PRICE_W + `ADM_QTY_W + `ADM_GEN_W + `ADM_LEGS_W;

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  reg rst_sampled;
  always @(posedge clk) rst_sampled <= rst;

  // Shadow of the last beat per entry, from the port
  wire [GROUP_W-1:0] beat_group = m_axis_tdata[64+:GROUP_W];
  wire [`ADM_ENTRY_W-1:0] beat_entry = {
    m_axis_tdata[`ADM_QUOTE_INSTR], m_axis_tdata[`ADM_QUOTE_SIDE]
  };
  wire beat_delete = m_axis_tdata[`ADM_QUOTE_DELETE];
  wire [VALUE_W-1:0] beat_value = {
    m_axis_tdata[`ADM_QUOTE_LEGS],
    m_axis_tdata[`ADM_QUOTE_GEN],
    m_axis_tdata[`ADM_QUOTE_QTY],
    m_axis_tdata[`ADM_QUOTE_PRICE]
  };
  wire [`ADM_SEQ_W-1:0] beat_stamp = m_axis_tdata[`ADM_QUOTE_STAMP];
  wire beat_take = m_axis_tvalid && m_axis_tready;

  reg [FLAGS-1:0] shadow_present_reg;
  reg [FLAGS-1:0] shadow_seen_reg;
  reg [VALUE_W-1:0] shadow_value_reg[0:FLAGS-1];

  localparam INDEX_W = $clog2(FLAGS);
  wire [INDEX_W-1:0] beat_index = beat_group * ENTRIES + {{(INDEX_W - `ADM_ENTRY_W) {1'b0}}, beat_entry};
  // Group field bits above GROUP_W, zero when GROUPS is below 16
  wire [3:0] beat_group_field = m_axis_tdata[`ADM_QUOTE_GROUP];
  wire beat_repeat = beat_delete ? !shadow_present_reg[beat_index] :
      (shadow_present_reg[beat_index] && (shadow_value_reg[beat_index] == beat_value));
  wire beat_malformed = (beat_entry >= ENTRIES) || (m_axis_tdata[63] != 1'b0) ||
      (m_axis_tdata[95:76] != 20'd0) || (({4'd0, beat_group_field} >> GROUP_W) != 8'd0) ||
      (beat_delete ? (beat_value != {VALUE_W{1'b0}}) :
       ((m_axis_tdata[`ADM_QUOTE_QTY] == 0) || (m_axis_tdata[`ADM_QUOTE_GEN] == 0) ||
        (m_axis_tdata[`ADM_QUOTE_LEGS] < 2)));
  wire beat_placed = beat_take && (beat_entry < ENTRIES) && (int'(beat_group) < GROUPS);

  // Launch order per group
  // Serial order is not transitive, so a beat's stamp is never compared with
  // the entry's last one. The launches of a group are numbered in the order
  // they enter, a run of launches with one stamp sharing a number, and each
  // stamp keeps the numbers it was given. A beat must carry the stamp of a
  // launch numbered at or after the one its entry was last sent from.
  localparam KEY_W = GROUP_W + `ADM_SEQ_W;
  int launch_numbers[logic [KEY_W-1:0]][$];
  int launch_count[GROUPS];
  logic [`ADM_SEQ_W-1:0] launch_stamp[GROUPS];
  int shadow_number[FLAGS];
  wire [KEY_W-1:0] beat_key = {beat_group, beat_stamp};
  wire [KEY_W-1:0] qual_key = {qual_group, qual_stamp};

  // Earliest number at or after from, -1 for none
  function automatic int first_number(input int numbers[$], input int from);
    foreach (numbers[i]) begin
      if (numbers[i] >= from) return numbers[i];
    end
    return -1;
  endfunction

  // A beat is placed before this cycle's launch joins
  always @(posedge clk) begin : shadow_update
    int number;
    if (rst) begin
      shadow_present_reg <= {FLAGS{1'b0}};
      shadow_seen_reg <= {FLAGS{1'b0}};
      launch_numbers.delete();
      for (int g = 0; g < GROUPS; g++) begin
        launch_count[g] <= 0;
      end
    end else begin
      if (beat_take) begin
        shadow_present_reg[beat_index] <= !beat_delete;
        shadow_value_reg[beat_index]   <= beat_value;
      end

      if (beat_placed) begin
        number = -1;
        if (launch_numbers.exists(beat_key)) begin
          number = first_number(launch_numbers[beat_key],
                                shadow_seen_reg[beat_index] ? shadow_number[beat_index] : 0);
        end
        a_stamp_order :
        assert (number >= 0)
        else
          $error(
              "conflate: group %0d entry %0d stamp %0h is of no launch since its last beat",
              beat_group,
              beat_entry,
              beat_stamp
          );
        if (number >= 0) begin
          shadow_seen_reg[beat_index] <= 1'b1;
          shadow_number[beat_index]   <= number;
        end
      end

      if (qual_valid && qual_first &&
          ((launch_count[qual_group] == 0) || (qual_stamp != launch_stamp[qual_group]))) begin
        if (!launch_numbers.exists(qual_key)) launch_numbers[qual_key] = {};
        launch_numbers[qual_key].push_back(launch_count[qual_group]);
        launch_count[qual_group] <= launch_count[qual_group] + 1;
        launch_stamp[qual_group] <= qual_stamp;
      end
    end
  end

  // Result rows placed where egress cannot meet them
  wire pick_row_clash = (qual_valid && (qual_group == a_group_reg)) ||
      (r1_valid_reg && (r1_group_reg == a_group_reg));

  // Port
  assert property (@(posedge clk) rst |-> !m_axis_tvalid)
  else $error("conflate: m_axis valid in reset");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ))
  else $error("conflate: m_axis beat changed while stalled");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) m_axis_tvalid |-> m_axis_tlast)
  else $error("conflate: TLAST low");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) beat_take |-> !beat_repeat)
  else $error("conflate: group %0d entry %0d sent equal to its last value", beat_group, beat_entry);

  assert property (@(posedge clk) disable iff (rst || rst_sampled) m_axis_tvalid |-> !beat_malformed)
  else $error("conflate: malformed beat");

  // Group pick state
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      (compare_busy_reg | compare_closing_reg) ==
      (r1_valid_reg ? ({{(GROUPS - 1) {1'b0}}, 1'b1} << r1_group_reg) : {GROUPS{1'b0}}) &&
      !(compare_busy_reg & compare_closing_reg))
  else $error("conflate: compare-stage group masks disagree with the result row");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) $onehot(rr_last_reg))
  else $error("conflate: round robin pointer not one-hot");

  // Pick
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      b_fire |-> dirty_reg[a_group_reg*ENTRIES+pick_entry])
  else $error("conflate: clean entry picked");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) $onehot0(entry_onehot))
  else $error("conflate: more than one entry picked");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) (a_valid_reg |-> $onehot(
      a_onehot_reg
  )) and(b_fire |-> $onehot(
      entry_onehot
  )))
  else $error("conflate: pick without exactly one group and one entry");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) b_fire |-> !pick_row_clash)
  else $error("conflate: pick of a group that is being written");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      b_fire |-> !(c_valid_reg && (c_group_reg == a_group_reg) && (c_entry_reg == pick_entry)) &&
      !(d_valid_reg && (d_group_reg == a_group_reg) && (d_entry_reg == pick_entry)))
  else $error("conflate: entry picked again while in flight");

  // Table invariant
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      (dirty_reg & ~latest_valid_reg & ~sent_valid_reg) == {FLAGS{1'b0}})
  else $error("conflate: dirty entry absent on both sides");

  // RAM ports
  assert property (@(posedge clk) disable iff (rst || rst_sampled) $onehot0(
      latest_rd_en
  ) && $onehot0(
      sent_wr_en
  ))
  else $error("conflate: two banks accessed by one egress beat");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      !((latest_rd_en != 0) && r1_valid_reg && (c_addr == r1_addr_reg)))
  else $error("conflate: egress read meets a result write on one address");

  // Output queue
  assert property (@(posedge clk) disable iff (rst || rst_sampled) reserved_reg <= CAPACITY)
  else $error("conflate: output places overbooked");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) skid_put |-> (skid_count_reg < SKID_DEPTH))
  else $error("conflate: skid queue overflow");

  // Qual rows arrive as whole launches
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      qual_valid && !qual_last |=> qual_valid && $stable(
      qual_group
  ) && (qual_row == $past(
      qual_row
  ) + 1'b1))
  else $error("conflate: qual rows not consecutive");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      qual_valid && qual_first |-> (qual_row == {`ADM_ROW_W{1'b0}}))
  else $error("conflate: qual first row not row 0");

endmodule

bind adm_conflate adm_conflate_checker #(
    .GROUPS(GROUPS),
    .GROUP_W(GROUP_W),
    .SKID_DEPTH(SKID_DEPTH),
    .CREDIT_W(CREDIT_W)
) u_conflate_checker (
    .clk(clk),
    .rst(rst),
    .qual_valid(qual_valid),
    .qual_first(qual_first),
    .qual_last(qual_last),
    .qual_row(qual_row),
    .qual_group(qual_group),
    .qual_stamp(qual_stamp),
    .dirty_reg(dirty_reg),
    .latest_valid_reg(latest_valid_reg),
    .sent_valid_reg(sent_valid_reg),
    .b_fire(b_fire),
    .a_group_reg(a_group_reg),
    .a_valid_reg(a_valid_reg),
    .a_onehot_reg(a_onehot_reg),
    .pick_entry(pick_entry),
    .entry_onehot(entry_onehot),
    .c_valid_reg(c_valid_reg),
    .c_group_reg(c_group_reg),
    .c_entry_reg(c_entry_reg),
    .d_valid_reg(d_valid_reg),
    .d_group_reg(d_group_reg),
    .d_entry_reg(d_entry_reg),
    .r1_valid_reg(r1_valid_reg),
    .r1_group_reg(r1_group_reg),
    .compare_busy_reg(compare_busy_reg),
    .compare_closing_reg(compare_closing_reg),
    .rr_last_reg(rr_last_reg),
    .r1_addr_reg(r1_addr_reg),
    .c_addr(c_addr),
    .latest_rd_en(latest_rd_en),
    .sent_wr_en(sent_wr_en),
    .reserved_reg(reserved_reg),
    .skid_count_reg(skid_count_reg),
    .skid_put(skid_put),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast)
);
