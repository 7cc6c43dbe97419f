// Bound assertions for adm_book_csr
`include "adm_book_defs.vh"

module adm_book_csr_checker #(
    parameter GROUPS = 16,
    parameter LEAF_BITS = 10
) (
    input logic clk,
    input logic rst,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [`BOOK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [`BOOK_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`BOOK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`BOOK_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic irq,
    input logic ingress_count_valid,
    input logic [`BOOK_GROUP_W-1:0] ingress_count_group,
    input logic [`BOOK_CODE_W-1:0] ingress_count_code,
    input logic order_report_valid,
    input logic [`BOOK_GROUP_W-1:0] order_report_group,
    input logic [`BOOK_CODE_W-1:0] order_report_code,
    input logic level_report_valid,
    input logic [`BOOK_GROUP_W-1:0] level_report_group,
    input logic [`BOOK_CODE_W-1:0] level_report_code,
    input logic [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_ceiling,
    input logic [GROUPS*`BOOK_LEAF_COUNT_W-1:0] leaf_ceiling,
    input logic republish_valid,
    input logic seq_write_valid,
    input logic depth_req_valid,
    input logic depth_req_ready,
    input logic [`BOOK_GROUP_W-1:0] depth_req_group,
    input logic [`BOOK_ENTRY_W-1:0] depth_req_entry,
    input logic [7:0] depth_req_level,
    input logic depth_done,
    input logic [`BOOK_CODES-1:0] sticky_reg,
    input logic [`BOOK_CODES-1:0] irq_enable_reg,
    input logic depth_busy_reg,
    input logic [`BOOK_COUNTER_W-1:0] unrouted_reg,
    input logic [GROUPS*`BOOK_GROUP_CODES*`BOOK_COUNTER_W-1:0] counters
);

  localparam ADDR_W = `BOOK_AXIL_ADDR_W;
  localparam GROUP_W = `BOOK_GROUP_W;
  localparam CODES = `BOOK_CODES;
  localparam GROUP_CODES = `BOOK_GROUP_CODES;
  localparam COUNT_W = `BOOK_COUNTER_W;
  localparam ORDER_W = `BOOK_ORDER_COUNT_W;
  localparam LEAF_W = `BOOK_LEAF_COUNT_W;
  localparam [ADDR_W-1:0] STICKY_ADDRESS = 12'h010;
  localparam [ADDR_W-1:0] IRQ_ENABLE_ADDRESS = 12'h014;
  localparam [ADDR_W-1:0] UNROUTED_ADDRESS = 12'h008;
  localparam [ADDR_W-1:0] DEPTH_CTRL_ADDRESS = 12'h034;
  localparam [ADDR_W-1:0] REPUBLISH_ADDRESS = 12'h020;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Checks on $past values also wait out the edge after that, whose past
  // lies before the reset
  logic rst_sampled_2;
  always_ff @(posedge clk) rst_sampled_2 <= rst_sampled;
  wire past_in_reset = rst_sampled || rst_sampled_2;

  wire aw_done = s_axil_awvalid && s_axil_awready;
  wire w_done = s_axil_wvalid && s_axil_wready;
  wire b_done = s_axil_bvalid && s_axil_bready;
  wire ar_done = s_axil_arvalid && s_axil_arready;
  wire r_done = s_axil_rvalid && s_axil_rready;

  // Write decode of our own, on the word address
  wire [ADDR_W-1:0] write_word = {s_axil_awaddr[ADDR_W-1:2], 2'b00};
  wire [ADDR_W-7:0] write_block = s_axil_awaddr[ADDR_W-1:6];
  wire write_in_group = (write_block >= 6'd4) && (int'(write_block) < 4 + GROUPS);
  wire [GROUP_W-1:0] write_group = GROUP_W'(write_block - 6'd4);
  wire write_is_counter = write_in_group && (s_axil_awaddr[5:2] >= 4'd6);
  wire [3:0] write_code = s_axil_awaddr[5:2] - 4'd6;

  // Reads open on the port, and the cycles since the last acceptance
  logic [1:0] reads_open;
  logic [1:0] read_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_open <= 2'd0;
      read_age   <= 2'd3;
    end else begin
      reads_open <= reads_open + (ar_done ? 2'd1 : 2'd0) - (r_done ? 2'd1 : 2'd0);
      read_age   <= ar_done ? 2'd1 : ((read_age == 2'd3) ? 2'd3 : read_age + 2'd1);
    end
  end

  // Counter events as the counters see them two edges later: the port
  // events and the clears of the write accepted in the same cycle
  logic [GROUPS*GROUP_CODES*2-1:0] increment_q1;
  logic [GROUPS*GROUP_CODES*2-1:0] increment_q2;
  logic [GROUPS*GROUP_CODES-1:0] clear_q1;
  logic [GROUPS*GROUP_CODES-1:0] clear_q2;
  logic [1:0] unrouted_increment_q1;
  logic [1:0] unrouted_increment_q2;
  logic unrouted_clear_q1;
  logic unrouted_clear_q2;

  function automatic logic [1:0] hits(input int group, input int code);
    hits = 2'(ingress_count_valid && (int'(ingress_count_code) == code) &&
              ((code == CODES - 1) || (int'(ingress_count_group) == group))) +
           2'(order_report_valid && (int'(order_report_code) == code) &&
              ((code == CODES - 1) || (int'(order_report_group) == group))) +
           2'(level_report_valid && (int'(level_report_code) == code) &&
              ((code == CODES - 1) || (int'(level_report_group) == group)));
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      increment_q1 <= '0;
      increment_q2 <= '0;
      clear_q1 <= '0;
      clear_q2 <= '0;
      unrouted_increment_q1 <= '0;
      unrouted_increment_q2 <= '0;
      unrouted_clear_q1 <= 1'b0;
      unrouted_clear_q2 <= 1'b0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int c = 0; c < GROUP_CODES; c++) begin
          increment_q1[(g*GROUP_CODES+c)*2+:2] <= hits(g, c);
          clear_q1[g*GROUP_CODES+c] <= aw_done && write_is_counter &&
              (int'(write_group) == g) && (int'(write_code) == c);
        end
      end
      increment_q2 <= increment_q1;
      clear_q2 <= clear_q1;
      unrouted_increment_q1 <= hits(0, CODES - 1);
      unrouted_increment_q2 <= unrouted_increment_q1;
      unrouted_clear_q1 <= aw_done && (write_word == UNROUTED_ADDRESS);
      unrouted_clear_q2 <= unrouted_clear_q1;
    end
  end

  function automatic logic [COUNT_W-1:0] counted(input logic [COUNT_W-1:0] previous,
                                                 input logic clear, input logic [1:0] increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, previous} + (COUNT_W + 1)'(increment);
    if (clear) counted = COUNT_W'(increment);
    else if (sum[COUNT_W]) counted = '1;
    else counted = sum[COUNT_W-1:0];
  endfunction

  // Sticky writes and events one cycle back
  logic [CODES-1:0] sticky_set_q;
  logic [CODES-1:0] sticky_clear_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CODES; c++) begin
      sticky_set_q[c] <= (ingress_count_valid && (int'(ingress_count_code) == c)) ||
          (order_report_valid && (int'(order_report_code) == c)) ||
          (level_report_valid && (int'(level_report_code) == c));
    end
    sticky_clear_q <= (aw_done && (write_word == STICKY_ADDRESS)) ? s_axil_wdata[CODES-1:0] : '0;
  end

  // Reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0)
                   rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq);
  a_no_depth_after_reset :
  assert property (disable iff (1'b0) rst |=> !depth_req_valid && !depth_busy_reg);
  a_no_pulse_after_reset :
  assert property (disable iff (1'b0) rst |=> !republish_valid && !seq_write_valid);

  default disable iff (rst || rst_sampled);

  // Host side of the handshakes
  a_host_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_host_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata));
  a_host_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // Writes: both halves together, B one cycle later, one at a time
  a_aw_with_w :
  assert property (s_axil_awready == s_axil_wready);
  a_aw_needs_both :
  assert property (s_axil_awready |-> s_axil_awvalid && s_axil_wvalid);
  a_aw_when_free :
  assert property (s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid |-> s_axil_awready);
  a_no_aw_with_b :
  assert property (s_axil_bvalid |-> !s_axil_awready);
  a_b_next :
  assert property (aw_done |=> s_axil_bvalid);
  a_b_after_write :
  assert property (disable iff (rst || past_in_reset) $rose(s_axil_bvalid) |-> $past(aw_done));
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_b_legal :
  assert property (s_axil_bvalid |-> (s_axil_bresp == RESP_OKAY) || (s_axil_bresp == RESP_SLVERR));
  a_b_once :
  assert property (b_done |=> !s_axil_bvalid);

  // Reads: R two cycles after acceptance, one at a time
  a_read_one_open :
  assert property (reads_open <= 2'd1);
  a_arready_idle :
  assert property (s_axil_arready |-> reads_open == 2'd0);
  a_arready_when_idle :
  assert property (reads_open == 2'd0 |-> s_axil_arready);
  a_r_two_cycles :
  assert property (ar_done |=> !s_axil_rvalid ##1 s_axil_rvalid);
  a_r_after_read :
  assert property (disable iff (rst || past_in_reset) $rose(s_axil_rvalid) |-> read_age == 2'd2);
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_r_legal :
  assert property (s_axil_rvalid |-> (s_axil_rresp == RESP_OKAY) || (s_axil_rresp == RESP_SLVERR));
  a_r_error_zero :
  assert property (s_axil_rvalid && (s_axil_rresp != RESP_OKAY) |-> s_axil_rdata == '0);

  // Counters saturate, clear first, and count every event
  genvar g, c;
  generate
    for (g = 0; g < GROUPS; g++) begin : g_group
      for (c = 0; c < GROUP_CODES; c++) begin : g_code
        localparam int INDEX = g * GROUP_CODES + c;
        wire [COUNT_W-1:0] count = counters[INDEX*COUNT_W+:COUNT_W];

        a_counter :
        assert property (disable iff (rst || past_in_reset) count == counted(
            $past(count), clear_q2[INDEX], increment_q2[INDEX*2+:2]
        ));
      end
    end
  endgenerate

  a_unrouted :
  assert property (disable iff (rst || past_in_reset) unrouted_reg == counted(
      $past(unrouted_reg), unrouted_clear_q2, unrouted_increment_q2
  ));

  // Sticky bits and the interrupt
  a_irq_agrees :
  assert property (irq == |(sticky_reg & irq_enable_reg));
  a_sticky_set :
  assert property (sticky_set_q != '0 |-> (sticky_reg & sticky_set_q) == sticky_set_q);
  a_sticky_rises_on_event :
  assert property (disable iff (rst || past_in_reset) (sticky_reg & ~$past(
      sticky_reg
  )) == (sticky_set_q & ~$past(
      sticky_reg
  )));
  a_sticky_falls_on_write :
  assert property (disable iff (rst || past_in_reset) ($past(
      sticky_reg
  ) & ~sticky_reg) == ($past(
      sticky_reg
  ) & sticky_clear_q & ~sticky_set_q));
  a_irq_enable_write :
  assert property (disable iff (rst || past_in_reset) aw_done && (write_word == IRQ_ENABLE_ADDRESS) |=>
                   irq_enable_reg == $past(
      s_axil_wdata[CODES-1:0]
  ));

  // Ceilings within their ranges
  generate
    for (g = 0; g < GROUPS; g++) begin : g_ceiling
      a_order_ceiling_range :
      assert property (order_ceiling[g*ORDER_W+:ORDER_W] <= `BOOK_ORDER_CAPACITY);
      a_leaf_ceiling_range :
      assert property (int'(leaf_ceiling[g*LEAF_W+:LEAF_W]) <= (1 << LEAF_BITS));
    end
  endgenerate

  // Publisher pulses follow their writes
  a_republish_after_write :
  assert property (disable iff (rst || past_in_reset) republish_valid |-> $past(
      aw_done && (write_word == REPUBLISH_ADDRESS)
  ));
  a_republish_pulse :
  assert property (republish_valid |=> !republish_valid);
  a_seq_write_pulse :
  assert property (seq_write_valid |=> !seq_write_valid);
  a_seq_write_after_write :
  assert property (disable iff (rst || past_in_reset) seq_write_valid |-> $past(
      aw_done && write_in_group && (s_axil_awaddr[5:2] == 4'd1)
  ));

  // Depth reads
  wire depth_ctrl_write = aw_done && (write_word == DEPTH_CTRL_ADDRESS);

  a_depth_start :
  assert property (depth_ctrl_write && !depth_busy_reg |=> depth_req_valid && depth_busy_reg);
  a_depth_refused :
  assert property (depth_ctrl_write && depth_busy_reg |=> s_axil_bresp == RESP_SLVERR);
  a_depth_busy_rises :
  assert property (disable iff (rst || past_in_reset) $rose(
      depth_busy_reg
  ) |-> $past(
      depth_ctrl_write
  ));
  a_depth_request_held :
  assert property (depth_req_valid && !depth_req_ready |=> depth_req_valid && $stable(
      depth_req_group
  ) && $stable(
      depth_req_entry
  ) && $stable(
      depth_req_level
  ));
  a_depth_request_dropped :
  assert property (depth_req_valid && depth_req_ready |=> !depth_req_valid);
  a_depth_request_busy :
  assert property (depth_req_valid |-> depth_busy_reg);
  a_depth_request_range :
  assert property (depth_req_valid |-> (int'(depth_req_group) < GROUPS) &&
                   (depth_req_entry < `BOOK_ENTRIES));
  a_depth_done_expected :
  assert property (depth_done |-> depth_busy_reg && !depth_req_valid);
  a_depth_busy_falls :
  assert property (disable iff (rst || past_in_reset) $fell(depth_busy_reg) |-> $past(depth_done));

  // Events name a counter
  a_ingress_code :
  assert property (ingress_count_valid |-> ingress_count_code < CODES &&
                   (ingress_count_code == `BOOK_CODE_UNROUTED || int'(ingress_count_group) < GROUPS));
  a_order_code :
  assert property (order_report_valid |-> int'(order_report_group) < GROUPS &&
                   (order_report_code == `BOOK_CODE_STALE ||
                    (order_report_code >= `BOOK_CODE_DUPLICATE_ID &&
                     order_report_code <= `BOOK_CODE_LEVEL_FULL)));
  a_level_code :
  assert property (level_report_valid |-> int'(level_report_group) < GROUPS &&
                   (level_report_code == `BOOK_CODE_STALE ||
                    (level_report_code >= `BOOK_CODE_DUPLICATE_ID &&
                     level_report_code <= `BOOK_CODE_LEVEL_FULL)));

endmodule

bind adm_book_csr adm_book_csr_checker #(
    .GROUPS(GROUPS),
    .LEAF_BITS(LEAF_BITS)
) u_adm_book_csr_checker (
    .clk(clk),
    .rst(rst),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .ingress_count_valid(ingress_count_valid),
    .ingress_count_group(ingress_count_group),
    .ingress_count_code(ingress_count_code),
    .order_report_valid(order_report_valid),
    .order_report_group(order_report_group),
    .order_report_code(order_report_code),
    .level_report_valid(level_report_valid),
    .level_report_group(level_report_group),
    .level_report_code(level_report_code),
    .order_ceiling(order_ceiling),
    .leaf_ceiling(leaf_ceiling),
    .republish_valid(republish_valid),
    .seq_write_valid(seq_write_valid),
    .depth_req_valid(depth_req_valid),
    .depth_req_ready(depth_req_ready),
    .depth_req_group(depth_req_group),
    .depth_req_entry(depth_req_entry),
    .depth_req_level(depth_req_level),
    .depth_done(depth_done),
    .sticky_reg(sticky_reg),
    .irq_enable_reg(irq_enable_reg),
    .depth_busy_reg(depth_busy_reg),
    .unrouted_reg(unrouted_reg),
    .counters(counters)
);
