// Testbench of the ingress hash and of reports that meet a snapshot start
`include "adm_book_defs.vh"

module adm_book_ingress_tb;

  localparam GROUPS = 16;
  localparam BUCKET_BITS = 12;
  localparam MSG_W = `BOOK_MSG_W;
  localparam DATA_W = `BOOK_FEED_DATA_W;
  localparam RANDOM_MESSAGES = 400;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic rst;
  logic s_axis_feed_tvalid;
  wire s_axis_feed_tready;
  logic [DATA_W-1:0] s_axis_feed_tdata;
  logic s_axis_feed_tlast;
  logic [`BOOK_FEED_DEST_W-1:0] s_axis_feed_tdest;
  wire slot_phase;
  wire msg_valid;
  wire [MSG_W-1:0] msg;
  wire sweep_valid;
  wire [BUCKET_BITS-1:0] sweep_addr;
  logic [1:0] order_credit_return;
  logic order_report_valid;
  logic [`BOOK_GROUP_W-1:0] order_report_group;
  logic [`BOOK_EPOCH_W-1:0] order_report_epoch;
  logic [`BOOK_CODE_W-1:0] order_report_code;
  logic level_report_valid;
  logic [`BOOK_GROUP_W-1:0] level_report_group;
  logic [`BOOK_EPOCH_W-1:0] level_report_epoch;
  logic [`BOOK_CODE_W-1:0] level_report_code;
  wire count_valid;
  wire [`BOOK_GROUP_W-1:0] count_group;
  wire [`BOOK_CODE_W-1:0] count_code;
  wire depth_req_ready;
  wire [GROUPS*`BOOK_STATE_W-1:0] group_state;
  wire sweep_busy;

  adm_book_ingress #(
      .GROUPS(GROUPS),
      .BUCKET_BITS(BUCKET_BITS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axis_feed_tvalid(s_axis_feed_tvalid),
      .s_axis_feed_tready(s_axis_feed_tready),
      .s_axis_feed_tdata(s_axis_feed_tdata),
      .s_axis_feed_tlast(s_axis_feed_tlast),
      .s_axis_feed_tdest(s_axis_feed_tdest),
      .slot_phase(slot_phase),
      .msg_valid(msg_valid),
      .msg(msg),
      .sweep_valid(sweep_valid),
      .sweep_addr(sweep_addr),
      .order_credit_return(order_credit_return),
      .level_credit_return(1'b0),
      .order_report_valid(order_report_valid),
      .order_report_group(order_report_group),
      .order_report_epoch(order_report_epoch),
      .order_report_code(order_report_code),
      .level_report_valid(level_report_valid),
      .level_report_group(level_report_group),
      .level_report_epoch(level_report_epoch),
      .level_report_code(level_report_code),
      .count_valid(count_valid),
      .count_group(count_group),
      .count_code(count_code),
      .depth_req_valid(1'b0),
      .depth_req_ready(depth_req_ready),
      .depth_req_group(4'd0),
      .depth_req_entry(6'd0),
      .depth_req_level(8'd0),
      .group_state(group_state),
      .sweep_busy(sweep_busy)
  );

  // Hash rows of both banks, typed from the specification's table
  localparam logic [63:0] HASH0_ROW[0:11] = '{
      64'h2c62e4cf599c8001,
      64'h853d4e4af80c5002,
      64'hf070d0f857c5c007,
      64'h6998836a2a93e00b,
      64'h7968d8daccf02013,
      64'h376a250bafb4803a,
      64'hf8d37329249b4051,
      64'hb75ae8fc7656409e,
      64'hf98700510f8f3136,
      64'h904b89eba96a928b,
      64'hf14898ccf78c5610,
      64'h42421561cde8c898
  };
  localparam logic [63:0] HASH1_ROW[0:11] = '{
      64'h030b18b45aa41001,
      64'haf908b0253faf002,
      64'h6b316134c5fee005,
      64'he45c00fc47f5700b,
      64'h709afbe3ff209011,
      64'h8da1efd61e0b403d,
      64'h66c346ade084c064,
      64'h23dcd3b9db11b0d5,
      64'h60489f412dc24152,
      64'h649b1181d599a369,
      64'h1001635969c8b5ab,
      64'hdc24b3716a19cc81
  };

  function automatic int bucket_of(input int bank, input logic [63:0] id, input int group);
    int index = 0;
    for (int row = 0; row < BUCKET_BITS; row++) begin
      index |= int'(^(id & (bank == 0 ? HASH0_ROW[row] : HASH1_ROW[row]))) << row;
    end
    for (int k = 0; k < 4; k++) begin
      index ^= ((group >> k) & 1) << (BUCKET_BITS - 1 - k);
    end
    return index;
  endfunction

  int errors = 0;
  int hashes_checked = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Credits come back three cycles after their message, as from a quick
  // order stage
  logic [1:0] credit_delay[3];
  always @(posedge clk) begin
    if (rst) begin
      credit_delay[0] <= 2'd0;
      credit_delay[1] <= 2'd0;
      credit_delay[2] <= 2'd0;
    end else begin
      credit_delay[0] <= msg_valid ? msg[`BOOK_MSG_CREDITS] : 2'd0;
      credit_delay[1] <= credit_delay[0];
      credit_delay[2] <= credit_delay[1];
    end
  end
  assign order_credit_return = credit_delay[2];

  // Every message on the bus, checked against the model's hash as it issues
  logic [MSG_W-1:0] last_msg;
  int messages_seen = 0;
  int bus_epoch[GROUPS];
  always @(posedge clk) begin
    if (!rst && msg_valid && msg[`BOOK_MSG_KIND] == `BOOK_KIND_MESSAGE) begin
      int group;
      logic [63:0] id;
      group = msg[`BOOK_MSG_GROUP];
      id = msg[`BOOK_MSG_ID];
      if (msg[`BOOK_MSG_HASH0] != 12'(bucket_of(
              0, id, group
          )) || msg[`BOOK_MSG_HASH1] != 12'(bucket_of(
              1, id, group
          ))) begin
        $error("ingress: ID %h of group %0d hashed to %h and %h, expected %h and %h", id, group,
               msg[`BOOK_MSG_HASH0], msg[`BOOK_MSG_HASH1], bucket_of(0, id, group), bucket_of(
               1, id, group));
        errors++;
      end
      hashes_checked++;
      messages_seen++;
      last_msg <= msg;
      bus_epoch[group] = msg[`BOOK_MSG_EPOCH];
    end
  end

  // Feed beats
  task automatic beat(input logic last, input int group, input logic [DATA_W-1:0] data);
    s_axis_feed_tvalid = 1'b1;
    s_axis_feed_tlast  = last;
    s_axis_feed_tdest  = group[3:0];
    s_axis_feed_tdata  = data;
    @(posedge clk);
    while (!s_axis_feed_tready) @(posedge clk);
    #0.1;
    s_axis_feed_tvalid = 1'b0;
  endtask

  function automatic logic [DATA_W-1:0] head(input logic [63:0] id, input int opcode,
                                             input bit snapshot);
    logic [DATA_W-1:0] data = '0;
    data[`BOOK_HEAD_ID] = id;
    data[`BOOK_HEAD_PRICE] = 32'd100;
    data[`BOOK_HEAD_QTY] = 24'd5;
    data[`BOOK_HEAD_OPCODE] = opcode[2:0];
    data[`BOOK_HEAD_SNAPSHOT] = snapshot;
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] tail(input int number, input bit start, input bit stop);
    logic [DATA_W-1:0] data = '0;
    data[`BOOK_TAIL_SEQ]   = number;
    data[`BOOK_TAIL_START] = start;
    data[`BOOK_TAIL_END]   = stop;
    data[`BOOK_TAIL_INSTR] = 5'd3;
    return data;
  endfunction

  // One message, head then tail, and the issue of its message
  task automatic send(input int group, input logic [63:0] id, input int opcode, input bit snapshot,
                      input int number, input bit start, input bit stop);
    int seen = messages_seen;
    beat(1'b0, group, head(id, opcode, snapshot));
    beat(1'b1, group, tail(number, start, stop));
    repeat (8) @(posedge clk);
    #0.1;
    if (messages_seen != seen + 1) begin
      $error("ingress: message %0d of group %0d did not issue", number, group);
      errors++;
    end
  endtask

  function automatic int state_of(input int group);
    return group_state[group*`BOOK_STATE_W+:`BOOK_STATE_W];
  endfunction

  // A snapshot start whose validation meets an error report of the old
  // epoch, from the order stage or the level stage. The report is driven in
  // the cycle after the tail handshake, which is the validation cycle of an
  // idle ingress.
  task automatic clear_meets_report(input int group, input int number, input bit from_levels);
    int old_epoch = bus_epoch[group];
    beat(1'b0, group, head(64'd7, `BOOK_OPC_MARK, 1'b1));
    beat(1'b1, group, tail(number, 1'b1, 1'b0));
    if (!dut.validate || !dut.v_clear) begin
      $error("ingress: the snapshot start is not validated in the cycle after its tail");
      errors++;
    end
    if (from_levels) begin
      level_report_valid = 1'b1;
      level_report_group = group[3:0];
      level_report_epoch = old_epoch[5:0];
      level_report_code  = `BOOK_CODE_LEVEL_FULL;
    end else begin
      order_report_valid = 1'b1;
      order_report_group = group[3:0];
      order_report_epoch = old_epoch[5:0];
      order_report_code  = `BOOK_CODE_UNKNOWN_ID;
    end
    @(posedge clk);
    #0.1;
    order_report_valid = 1'b0;
    level_report_valid = 1'b0;
    repeat (8) @(posedge clk);
    #0.1;
    if (state_of(group) != `BOOK_STATE_SYNC) begin
      $error("ingress: group %0d is in state %0d after a report met its snapshot start", group,
             state_of(group));
      errors++;
    end
  endtask

  // A report of the current epoch with no validation beside it, which must
  // make the group STALE
  task automatic report_alone(input int group);
    int epoch = bus_epoch[group];
    order_report_valid = 1'b1;
    order_report_group = group[3:0];
    order_report_epoch = epoch[5:0];
    order_report_code  = `BOOK_CODE_DUPLICATE_ID;
    @(posedge clk);
    #0.1;
    order_report_valid = 1'b0;
    @(posedge clk);
    #0.1;
    if (state_of(group) != `BOOK_STATE_STALE) begin
      $error("ingress: a report of the current epoch left group %0d in state %0d", group, state_of(
             group));
      errors++;
    end
  endtask

  int next_seq[GROUPS];

  initial begin
    rst = 1'b1;
    s_axis_feed_tvalid = 1'b0;
    s_axis_feed_tlast = 1'b0;
    s_axis_feed_tdest = '0;
    s_axis_feed_tdata = '0;
    order_report_valid = 1'b0;
    order_report_group = '0;
    order_report_epoch = '0;
    order_report_code = '0;
    level_report_valid = 1'b0;
    level_report_group = '0;
    level_report_epoch = '0;
    level_report_code = '0;
    repeat (3) @(posedge clk);
    #0.1 rst = 1'b0;
    while (!s_axis_feed_tready) @(posedge clk);
    #0.1;

    // The specification's example, ID 1 of groups 0 and 1
    if (bucket_of(0, 64'd1, 0) != 'h25d || bucket_of(0, 64'd1, 1) != 'ha5d) begin
      $error("ingress: hash model misses the specification's example");
      errors++;
    end
    for (int group = 0; group < 2; group++) begin
      send(group, 64'd0, `BOOK_OPC_MARK, 1'b1, 10, 1'b1, 1'b1);
      send(group, 64'd1, `BOOK_OPC_ADD, 1'b0, 11, 1'b0, 1'b0);
      if (last_msg[`BOOK_MSG_HASH0] != (group == 0 ? 12'h25d : 12'ha5d) ||
          last_msg[`BOOK_MSG_HASH1] != 12'(bucket_of(
              1, 64'd1, group
          ))) begin
        $error("ingress: ID 1 of group %0d went to %h and %h", group, last_msg[`BOOK_MSG_HASH0],
               last_msg[`BOOK_MSG_HASH1]);
        errors++;
      end
      next_seq[group] = 12;
    end

    // Random IDs in every group, each group rebuilt by a snapshot first
    for (int group = 2; group < GROUPS; group++) begin
      send(group, 64'd0, `BOOK_OPC_MARK, 1'b1, 10, 1'b1, 1'b1);
      next_seq[group] = 11;
    end
    for (int n = 0; n < RANDOM_MESSAGES; n++) begin
      automatic int group = $urandom_range(GROUPS - 1);
      automatic logic [63:0] id = (n % 4 == 0) ? 64'(n / 4 + 1) : {$urandom, $urandom};
      send(group, id, `BOOK_OPC_ADD, 1'b0, next_seq[group], 1'b0, 1'b0);
      next_seq[group]++;
    end

    // Reports against snapshot starts, then the control case
    clear_meets_report(5, next_seq[5] + 10, 1'b0);
    clear_meets_report(9, next_seq[9] + 10, 1'b1);
    send(9, 64'd3, `BOOK_OPC_ADD, 1'b1, next_seq[9] + 11, 1'b0, 1'b1);
    if (state_of(9) != `BOOK_STATE_LIVE) begin
      $error("ingress: group 9 is not LIVE after its snapshot end");
      errors++;
    end
    report_alone(9);

    repeat (8) @(posedge clk);
    $display("ingress: %0d messages hashed and checked", hashes_checked);
    if (hashes_checked < RANDOM_MESSAGES + GROUPS + 2) begin
      $error("ingress: too few messages checked");
      errors++;
    end
    if (errors != 0) $fatal(1, "ingress: FAILED with %0d errors", errors);
    $display("ingress: PASSED");
    $finish;
  end

endmodule
