// Bound checks on the block's ports
`include "adm_defs.vh"

module adm_top_checker #(
    parameter GROUPS  = 16,
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic clk,
    input logic rst,
    input logic [3:0] instance_id,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [`ADM_AXIS_DATA_W-1:0] s_axis_tdata,
    input logic s_axis_tlast,
    input logic [`ADM_AXIS_DEST_W-1:0] s_axis_tdest,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [`ADM_QUOTE_W-1:0] m_axis_tdata,
    input logic m_axis_tlast,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`ADM_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic launch_trace_valid,
    input logic [3:0] launch_trace_group,
    input logic event_valid,
    input logic [GROUP_W-1:0] event_group,
    input logic qual_valid,
    input logic qual_first,
    input logic [GROUP_W-1:0] qual_group,
    input logic [`ADM_SEQ_W-1:0] qual_stamp
);

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Quote fields
  logic [`ADM_PRICE_W-1:0] quote_price;
  logic [`ADM_QTY_W-1:0] quote_qty;
  logic [`ADM_INSTR_W-1:0] quote_instr;
  logic quote_side;
  logic quote_delete;
  logic [3:0] quote_group;
  logic [3:0] quote_instance;
  logic [`ADM_GEN_W-1:0] quote_gen;
  logic [`ADM_LEGS_W-1:0] quote_legs;
  logic [`ADM_SEQ_W-1:0] quote_stamp;
  logic [`ADM_ENTRY_W-1:0] quote_entry;

  assign quote_price = m_axis_tdata[`ADM_QUOTE_PRICE];
  assign quote_qty = m_axis_tdata[`ADM_QUOTE_QTY];
  assign quote_instr = m_axis_tdata[`ADM_QUOTE_INSTR];
  assign quote_side = m_axis_tdata[`ADM_QUOTE_SIDE];
  assign quote_delete = m_axis_tdata[`ADM_QUOTE_DELETE];
  assign quote_group = m_axis_tdata[`ADM_QUOTE_GROUP];
  assign quote_instance = m_axis_tdata[`ADM_QUOTE_INSTANCE];
  assign quote_gen = m_axis_tdata[`ADM_QUOTE_GEN];
  assign quote_legs = m_axis_tdata[`ADM_QUOTE_LEGS];
  assign quote_stamp = m_axis_tdata[`ADM_QUOTE_STAMP];
  assign quote_entry = {quote_instr, quote_side};

  // Beats as they were in the previous cycle
  logic [`ADM_AXIS_DATA_W+`ADM_AXIS_DEST_W:0] s_axis_beat;
  logic [`ADM_AXIS_DATA_W+`ADM_AXIS_DEST_W:0] s_axis_beat_last;
  logic [`ADM_QUOTE_W:0] m_axis_beat;
  logic [`ADM_QUOTE_W:0] m_axis_beat_last;
  logic [1:0] b_beat_last;
  logic [`ADM_AXIL_DATA_W+1:0] r_beat;
  logic [`ADM_AXIL_DATA_W+1:0] r_beat_last;

  assign s_axis_beat = {s_axis_tlast, s_axis_tdest, s_axis_tdata};
  assign m_axis_beat = {m_axis_tlast, m_axis_tdata};
  assign r_beat = {s_axil_rresp, s_axil_rdata};

  always_ff @(posedge clk) begin
    s_axis_beat_last <= s_axis_beat;
    m_axis_beat_last <= m_axis_beat;
    b_beat_last <= s_axil_bresp;
    r_beat_last <= r_beat;
  end

  // Ready and valid outputs in reset
  a_s_axis_ready :
  assert property (@(posedge clk) s_axis_tready == !rst)
  else $error("top: s_axis_tready must be low in reset and high otherwise");

  a_reset_quiet :
  assert property (@(posedge clk) rst |->
      !m_axis_tvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid)
  else $error("top: ready or valid output high in reset");

  // Update stream source rules
  a_s_axis_hold :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && s_axis_beat == s_axis_beat_last)
  else $error("top: s_axis beat changed before it was accepted");

  // Quote stream
  a_m_axis_hold :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && m_axis_beat == m_axis_beat_last)
  else $error("top: m_axis beat changed before it was accepted");

  a_m_axis_last :
  assert property (@(posedge clk) disable iff (rst || rst_sampled) m_axis_tvalid |-> m_axis_tlast)
  else $error("top: m_axis_tlast low on a quote");

  a_quote_reserved :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      m_axis_tvalid |-> m_axis_tdata[63] == 1'b0 && m_axis_tdata[95:76] == '0)
  else $error("top: reserved quote bits set");

  a_quote_address :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      m_axis_tvalid |->
      quote_instr < `ADM_INSTRUMENTS && int'(quote_group) < GROUPS && quote_instance == instance_id)
  else $error("top: quote instrument, group or instance out of range");

  a_quote_delete :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      m_axis_tvalid && quote_delete |->
      quote_price == '0 && quote_qty == '0 && quote_gen == '0 && quote_legs == '0)
  else $error("top: delete carries a value");

  // An outright of generation 2 has three legs, every other implied two
  a_quote_value :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      m_axis_tvalid && !quote_delete |->
      quote_qty != '0 && (quote_gen == 2'd1 || quote_gen == 2'd2) &&
      quote_legs == ((quote_instr < `ADM_OUTRIGHTS && quote_gen == 2'd2) ? 2'd3 : 2'd2))
  else $error("top: quote with zero quantity or wrong generation or legs");

  // Group event order
  // Serial order is not transitive, so two stamps are never compared. The
  // events of a group are numbered in order, and each sequence keeps the
  // numbers it was given. Number 0 stands for the time before the first
  // event, when a group launches with stamp 0. A stamp must belong to an event
  // numbered at or after a floor. An event comes in the cycle after its tail.
  logic [`ADM_SEQ_W-1:0] event_seq;
  logic [3+`ADM_SEQ_W:0] event_key;
  logic [3+`ADM_SEQ_W:0] launch_key;
  logic [3+`ADM_SEQ_W:0] quote_key;
  int event_numbers[logic [3+`ADM_SEQ_W:0]][$];
  int event_count[16];
  int launch_number[16];
  logic quote_seen[16][`ADM_ENTRIES];
  int quote_number[16][`ADM_ENTRIES];
  logic quote_taken;

  assign event_seq   = s_axis_beat_last[`ADM_TAIL_SEQ];
  assign event_key   = {4'(event_group), event_seq};
  assign launch_key  = {4'(qual_group), qual_stamp};
  assign quote_key   = {quote_group, quote_stamp};
  assign quote_taken = m_axis_tvalid && m_axis_tready;

  // Earliest number at or after from, -1 for none
  function automatic int first_number(input int numbers[$], input int from);
    foreach (numbers[i]) begin
      if (numbers[i] >= from) return numbers[i];
    end
    return -1;
  endfunction

  // Passed launches and quotes are placed before this cycle's event joins
  always_ff @(posedge clk) begin
    int number;
    if (rst) begin
      event_numbers.delete();
      for (int g = 0; g < 16; g++) begin
        event_numbers[{4'(g), `ADM_SEQ_W'(0)}] = {0};
        event_count[g]   <= 1;
        launch_number[g] <= 0;
        for (int e = 0; e < `ADM_ENTRIES; e++) begin
          quote_seen[g][e] <= 1'b0;
        end
      end
    end else begin
      if (qual_valid && qual_first) begin
        number = -1;
        if (event_numbers.exists(launch_key)) begin
          number = first_number(event_numbers[launch_key], launch_number[qual_group]);
        end
        a_launch_order :
        assert (number >= 0)
        else
          $error(
              "top: group %0d passed a launch with stamp %0h, of no event since its last launch",
              qual_group,
              qual_stamp
          );
        if (number >= 0) launch_number[qual_group] <= number;
      end

      // Stamps never go back to an earlier event per entry
      if (quote_taken && quote_entry < `ADM_ENTRIES) begin
        number = -1;
        if (event_numbers.exists(quote_key)) begin
          number = first_number(
            event_numbers[quote_key],
            quote_seen[quote_group][quote_entry] ? quote_number[quote_group][quote_entry] : 0
          );
        end
        a_stamp_order :
        assert (number >= 0)
        else
          $error(
              "top: group %0d entry %0d stamp %0h is of no event since its last quote",
              quote_group,
              quote_entry,
              quote_stamp
          );
        if (number >= 0) begin
          quote_seen[quote_group][quote_entry]   <= 1'b1;
          quote_number[quote_group][quote_entry] <= number;
        end
      end

      if (event_valid) begin
        if (!event_numbers.exists(event_key)) event_numbers[event_key] = {};
        event_numbers[event_key].push_back(event_count[event_group]);
        event_count[event_group] <= event_count[event_group] + 1;
      end
    end
  end

  // Configuration responses
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && s_axil_bresp == b_beat_last)
  else $error("top: write response changed before it was accepted");

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && r_beat == r_beat_last)
  else $error("top: read response changed before it was accepted");

  a_resp_codes :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      (s_axil_bvalid |-> s_axil_bresp == `ADM_RESP_OKAY || s_axil_bresp == `ADM_RESP_SLVERR) and
      (s_axil_rvalid |-> s_axil_rresp == `ADM_RESP_OKAY || s_axil_rresp == `ADM_RESP_SLVERR))
  else $error("top: response other than OKAY or SLVERR");

  // Launch trace
  a_trace_spacing :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      launch_trace_valid |=> !launch_trace_valid [* (`ADM_SLOT_CYCLES - 1)])
  else $error("top: two launches within one slot");

  a_trace_group :
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      launch_trace_valid |-> int'(launch_trace_group) < GROUPS)
  else $error("top: launch of a group out of range");

endmodule

bind adm_top adm_top_checker #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_top_checker (
    .clk(clk),
    .rst(rst),
    .instance_id(instance_id),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tdest(s_axis_tdest),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .launch_trace_valid(launch_trace_valid),
    .launch_trace_group(launch_trace_group),
    .event_valid(event_valid),
    .event_group(event_group),
    .qual_valid(qual_valid),
    .qual_first(qual_first),
    .qual_group(qual_group),
    .qual_stamp(qual_stamp)
);
