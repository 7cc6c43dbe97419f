// Port rules and cross-unit invariants of the order-book builder
`include "adm_book_defs.vh"

module adm_book_top_checker #(
    parameter GROUPS = 16,
    parameter LEAF_BITS = 10
) (
    input logic clk,
    input logic rst,
    input logic s_axis_feed_tvalid,
    input logic s_axis_feed_tready,
    input logic [`BOOK_FEED_DATA_W-1:0] s_axis_feed_tdata,
    input logic s_axis_feed_tlast,
    input logic [`BOOK_FEED_DEST_W-1:0] s_axis_feed_tdest,
    input logic m_axis_tob_tvalid,
    input logic m_axis_tob_tready,
    input logic [`BOOK_TOB_DATA_W-1:0] m_axis_tob_tdata,
    input logic m_axis_tob_tlast,
    input logic [`BOOK_TOB_DEST_W-1:0] m_axis_tob_tdest,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic irq,
    input logic slot_phase,
    input logic msg_valid,
    input logic [`BOOK_MSG_W-1:0] msg,
    input logic lvl_valid,
    input logic [1:0] order_credit_return,
    input logic level_credit_return,
    input logic [`BOOK_CREDIT_W-1:0] ingress_credit,
    input logic top_valid,
    input logic [`BOOK_PREFETCH_W-1:0] alloc_count,
    input logic alloc_take,
    input logic [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves,
    input logic [`BOOK_LEAF_COUNT_W-1:0] free_leaves
);

  localparam LEAF_W = `BOOK_LEAF_COUNT_W;
  localparam int POOL = 1 << LEAF_BITS;
  localparam int FIFO_DEPTH = `BOOK_LVL_FIFO_DEPTH;
  localparam [`BOOK_ENTRY_W-1:0] LAST_ENTRY = `BOOK_ENTRIES - 1;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Checks on $past values also wait out the edge after that
  logic rst_sampled_2;
  always_ff @(posedge clk) rst_sampled_2 <= rst_sampled;
  wire past_in_reset = rst_sampled || rst_sampled_2;

  wire feed_take = s_axis_feed_tvalid && s_axis_feed_tready;
  wire tob_take = m_axis_tob_tvalid && m_axis_tob_tready;
  wire [`BOOK_FEED_DATA_W+`BOOK_FEED_DEST_W:0] feed_beat = {
    s_axis_feed_tlast, s_axis_feed_tdest, s_axis_feed_tdata
  };
  wire [`BOOK_TOB_DATA_W+`BOOK_TOB_DEST_W:0] tob_beat = {
    m_axis_tob_tlast, m_axis_tob_tdest, m_axis_tob_tdata
  };

  // Update stream position: the head of the update on the port, once sent
  logic tail_expected;
  logic [`BOOK_TOB_DEST_W-1:0] head_dest;
  logic [`BOOK_ENTRY_W-1:0] head_entry;
  logic head_snapshot;

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_expected <= 1'b0;
      head_dest <= '0;
      head_entry <= '0;
      head_snapshot <= 1'b0;
    end else if (tob_take) begin
      tail_expected <= !m_axis_tob_tlast;
      if (!m_axis_tob_tlast) begin
        head_dest <= m_axis_tob_tdest;
        head_entry <= {m_axis_tob_tdata[`BOOK_TOB_INSTR], m_axis_tob_tdata[`BOOK_TOB_SIDE]};
        head_snapshot <= m_axis_tob_tdata[`BOOK_TOB_SNAPSHOT];
      end
    end
  end

  // Level credits. Credits leave the ingress when it issues a message and
  // show on msg a cycle later, so the message on the bus still counts here.
  // The order stage holds them until it pushes an entry or returns them, and
  // the level FIFO until it pops the entry.
  wire [1:0] msg_credits = msg_valid ? msg[`BOOK_MSG_CREDITS] : 2'd0;
  int order_credits;
  int fifo_entries;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_credits <= 0;
      fifo_entries  <= 0;
    end else begin
      order_credits <= order_credits + int'(msg_credits) - int'(order_credit_return) -
          int'(lvl_valid);
      fifo_entries <= fifo_entries + int'(lvl_valid) - int'(level_credit_return);
    end
  end

  // Leaf accounting
  int owned_leaves;

  always_comb begin
    owned_leaves = 0;
    for (int g = 0; g < GROUPS; g++) begin
      owned_leaves += int'(group_leaves[g*LEAF_W+:LEAF_W]);
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0)
                   rst |-> !s_axis_feed_tready && !m_axis_tob_tvalid && !s_axil_awready &&
                   !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_slot_phase_in_reset :
  assert property (disable iff (1'b0) rst |=> !slot_phase);

  default disable iff (rst || rst_sampled);

  // Feed source rules
  a_feed_held :
  assert property (s_axis_feed_tvalid && !s_axis_feed_tready |=> s_axis_feed_tvalid && $stable(
      feed_beat
  ));

  // Update stream
  a_tob_held :
  assert property (m_axis_tob_tvalid && !m_axis_tob_tready |=> m_axis_tob_tvalid && $stable(
      tob_beat
  ));
  a_tob_alternates :
  assert property (m_axis_tob_tvalid |-> m_axis_tob_tlast == tail_expected);
  a_tob_tail_dest :
  assert property (m_axis_tob_tvalid && tail_expected |-> m_axis_tob_tdest == head_dest);
  a_tob_tail_at_once :
  assert property (tob_take && !m_axis_tob_tlast |=> m_axis_tob_tvalid);
  a_tob_dest_range :
  assert property (m_axis_tob_tvalid |-> int'(m_axis_tob_tdest) < GROUPS);
  a_tob_head_fields :
  assert property (m_axis_tob_tvalid && !m_axis_tob_tlast |->
                   m_axis_tob_tdata[`BOOK_TOB_INSTR] < `BOOK_INSTRUMENTS &&
                   m_axis_tob_tdata[63] == 1'b0);
  a_tob_tail_fields :
  assert property (m_axis_tob_tvalid && m_axis_tob_tlast |->
                   m_axis_tob_tdata[63:`BOOK_TOB_ERROR] == '0);
  a_tob_start_on_first :
  assert property (m_axis_tob_tvalid && m_axis_tob_tlast && m_axis_tob_tdata[`BOOK_TOB_START] |->
                   head_snapshot && (head_entry == '0));
  a_tob_end_on_last :
  assert property (m_axis_tob_tvalid && m_axis_tob_tlast && m_axis_tob_tdata[`BOOK_TOB_END] |->
                   head_snapshot && (head_entry == LAST_ENTRY));

  // Slots: messages start in read cycles, top writes land in write cycles
  a_slot_toggles :
  assert property (disable iff (rst || past_in_reset) slot_phase != $past(slot_phase));
  a_msg_in_read_cycle :
  assert property (msg_valid |-> !slot_phase);
  a_top_in_write_cycle :
  assert property (top_valid |-> slot_phase);
  a_scrub_no_credit :
  assert property (msg_valid && (msg[`BOOK_MSG_KIND] == `BOOK_KIND_SCRUB) |->
                   msg[`BOOK_MSG_CREDITS] == 2'd0);

  // Level credits conserved
  a_order_credits_range :
  assert property (order_credits >= 0 && order_credits <= FIFO_DEPTH);
  a_fifo_range :
  assert property (fifo_entries >= 0 && fifo_entries <= FIFO_DEPTH);
  a_credits_conserved :
  assert property (int'(ingress_credit) + int'(msg_credits) + order_credits + fifo_entries ==
                   FIFO_DEPTH);

  // Leaf accounting
  a_leaves_conserved :
  assert property (int'(free_leaves) + owned_leaves == POOL);
  a_take_from_queue :
  assert property (alloc_take |-> alloc_count != '0);

endmodule

bind adm_book_top adm_book_top_checker #(
    .GROUPS(GROUPS),
    .LEAF_BITS(LEAF_BITS)
) u_adm_book_top_checker (
    .clk(clk),
    .rst(rst),
    .s_axis_feed_tvalid(s_axis_feed_tvalid),
    .s_axis_feed_tready(s_axis_feed_tready),
    .s_axis_feed_tdata(s_axis_feed_tdata),
    .s_axis_feed_tlast(s_axis_feed_tlast),
    .s_axis_feed_tdest(s_axis_feed_tdest),
    .m_axis_tob_tvalid(m_axis_tob_tvalid),
    .m_axis_tob_tready(m_axis_tob_tready),
    .m_axis_tob_tdata(m_axis_tob_tdata),
    .m_axis_tob_tlast(m_axis_tob_tlast),
    .m_axis_tob_tdest(m_axis_tob_tdest),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid),
    .irq(irq),
    .slot_phase(slot_phase),
    .msg_valid(msg_valid),
    .msg(msg),
    .lvl_valid(lvl_valid),
    .order_credit_return(order_credit_return),
    .level_credit_return(level_credit_return),
    .ingress_credit(u_ingress.credit_reg),
    .top_valid(top_valid),
    .alloc_count(alloc_count),
    .alloc_take(alloc_take),
    .group_leaves(group_leaves),
    .free_leaves(free_leaves)
);
