// Bound checks on the order table: slot schedule, bank ports, entries,
// credits, reports and the stash
`include "adm_book_defs.vh"

module adm_book_orders_checker #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12
) (
    input logic clk,
    input logic rst,
    input logic msg_valid,
    input logic [`BOOK_MSG_W-1:0] msg,
    input logic sweep_valid,
    input logic lvl_valid,
    input logic [`BOOK_LVL_W-1:0] lvl,
    input logic [1:0] credit_return,
    input logic report_valid,
    input logic [`BOOK_GROUP_W-1:0] report_group,
    input logic [`BOOK_CODE_W-1:0] report_code,
    input logic [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_count,
    input logic bank0_en,
    input logic bank0_we,
    input logic bank1_en,
    input logic bank1_we,
    input logic in_read,
    input logic s1_valid_reg,
    input logic s2_valid_reg,
    input logic s3_write0_reg,
    input logic s3_write1_reg,
    input logic [`BOOK_WAYS-1:0] match0,
    input logic [`BOOK_WAYS-1:0] match1,
    input logic [`BOOK_STASH-1:0] stash_match,
    input logic [`BOOK_STASH-1:0] stash_valid_reg,
    input logic [`BOOK_REC_W-1:0] stash_rec_reg[0:`BOOK_STASH-1],
    input logic [`BOOK_EPOCH_W-1:0] epoch_reg[0:GROUPS-1],
    input logic [GROUPS-1:0] dead_reg
);

  localparam COUNT_W = `BOOK_ORDER_COUNT_W;
  localparam HISTORY = 4;

  default clocking cb @(posedge clk);
  endclocking

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  logic rst_sampled;
  always_ff @(posedge clk) rst_sampled <= rst;

  // Messages of the last four cycles and their credits, cleared by reset so
  // that $past never reaches back before it
  logic [HISTORY-1:0] msg_history;
  logic [1:0] credit_history[0:HISTORY-1];
  logic [HISTORY-1:0] message_kind_history;
  logic phase_reg;
  logic phase_known_reg;
  logic msg_phase_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      msg_history <= '0;
      message_kind_history <= '0;
      phase_reg <= 1'b0;
      phase_known_reg <= 1'b0;
      msg_phase_reg <= 1'b0;
    end else begin
      msg_history <= {msg_history[HISTORY-2:0], msg_valid};
      message_kind_history <= {
        message_kind_history[HISTORY-2:0], msg_valid && (msg[`BOOK_MSG_KIND] == `BOOK_KIND_MESSAGE)
      };
      phase_reg <= !phase_reg;
      if (msg_valid && !phase_known_reg) begin
        phase_known_reg <= 1'b1;
        msg_phase_reg   <= phase_reg;
      end
    end
    credit_history[0] <= msg[`BOOK_MSG_CREDITS];
    for (int i = 1; i < HISTORY; i++) begin
      credit_history[i] <= credit_history[i-1];
    end
  end

  wire o3 = msg_history[2];
  wire o4 = msg_history[3];
  wire [1:0] o3_credits = credit_history[2];
  wire [1:0] o4_credits = credit_history[3];

  default disable iff (rst || rst_sampled);

  // Slot schedule: one message per two cycles, always on the same phase
  a_msg_spacing :
  assert property (msg_valid |=> !msg_valid)
  else $error("orders: messages in consecutive cycles");
  a_msg_phase :
  assert property (msg_valid && phase_known_reg |-> phase_reg == msg_phase_reg)
  else $error("orders: message in a write cycle");
  a_sweep_alone :
  assert property (sweep_valid |-> !msg_valid && !s1_valid_reg && !s2_valid_reg &&
                   !s3_write0_reg && !s3_write1_reg)
  else $error("orders: message in flight during the reset sweep");

  // Single-port banks: reads in O0, writes in O3 or the sweep
  a_bank0_read_in_o0 :
  assert property (bank0_en && !bank0_we |-> msg_valid)
  else $error("orders: bank 0 read outside O0");
  a_bank1_read_in_o0 :
  assert property (bank1_en && !bank1_we |-> msg_valid)
  else $error("orders: bank 1 read outside O0");
  a_bank0_write_in_o3 :
  assert property (bank0_en && bank0_we |-> sweep_valid || o3)
  else $error("orders: bank 0 written outside O3");
  a_bank1_write_in_o3 :
  assert property (bank1_en && bank1_we |-> sweep_valid || o3)
  else $error("orders: bank 1 written outside O3");
  a_no_read_write_clash :
  assert property (in_read |-> !s3_write0_reg && !s3_write1_reg)
  else $error("orders: a read and a row write in one cycle");

  // A group and ID is live at most once across both buckets and the stash
  a_one_hit :
  assert property (s1_valid_reg |-> $countones({match0, match1, stash_match}) <= 1)
  else $error("orders: an ID is live in more than one place");

  // Entries: the first in O3, a second only as the subtract of a reprice
  a_entry_in_slot :
  assert property (lvl_valid |-> o3 || o4)
  else $error("orders: level entry outside O3 and O4");
  a_second_is_subtract :
  assert property (lvl_valid && o4 |-> $past(
      lvl_valid
  ) && !$past(
      lvl[`BOOK_LVL_LAST]
  ) && $past(
      lvl[`BOOK_LVL_OP]
  ) == `BOOK_OP_ADD && lvl[`BOOK_LVL_OP] == `BOOK_OP_SUB && lvl[`BOOK_LVL_LAST])
  else $error("orders: second entry is not the closing subtract of a reprice");
  a_message_closes :
  assert property (lvl_valid && !lvl[`BOOK_LVL_LAST] |=> lvl_valid && lvl[`BOOK_LVL_LAST])
  else $error("orders: message left without its last entry");
  a_operation_quantity :
  assert property (lvl_valid && (lvl[`BOOK_LVL_OP] == `BOOK_OP_ADD ||
                                 lvl[`BOOK_LVL_OP] == `BOOK_OP_SUB) |->
                   lvl[`BOOK_LVL_QTY] != '0)
  else $error("orders: level operation of quantity 0");

  // Credits: every reserved credit comes back as an entry or a return
  a_credit_in_slot :
  assert property (credit_return != 2'd0 |-> o3)
  else $error("orders: credit returned outside O3");
  a_credit_bounded :
  assert property (o3 |-> credit_return <= o3_credits)
  else $error("orders: more credits returned than reserved");
  a_credit_balance :
  assert property (o4 |-> 3'($past(
      credit_return
  )) + 3'($past(
      lvl_valid
  )) + 3'(lvl_valid) == 3'(o4_credits))
  else $error("orders: entries and returned credits differ from those reserved");

  // Reports
  a_report_in_slot :
  assert property (report_valid |-> message_kind_history[2])
  else $error("orders: report outside O3 of a message");
  a_report_code :
  assert property (report_valid |-> report_code == `BOOK_CODE_STALE ||
                   (report_code >= `BOOK_CODE_DUPLICATE_ID &&
                    report_code <= `BOOK_CODE_ORDER_FULL))
  else $error("orders: report with a code the order stage never finds");
  a_error_entry :
  assert property (report_valid && report_code != `BOOK_CODE_STALE |->
                   lvl_valid && lvl[`BOOK_LVL_OP] == `BOOK_OP_NONE && lvl[`BOOK_LVL_EVENT] &&
                   lvl[`BOOK_LVL_STATE] == `BOOK_STATE_STALE && lvl[`BOOK_LVL_LAST] &&
                   lvl[`BOOK_LVL_GROUP] == report_group)
  else $error("orders: error without its STALE entry");
  a_error_sets_dead :
  assert property (report_valid && report_code != `BOOK_CODE_STALE |-> dead_reg[report_group])
  else $error("orders: error left its group alive");
  a_drop_is_silent :
  assert property (report_valid && report_code == `BOOK_CODE_STALE |-> !lvl_valid)
  else $error("orders: dropped message made an entry");
  a_message_has_entry :
  assert property (message_kind_history[2] && !(report_valid && report_code == `BOOK_CODE_STALE)
                   |-> lvl_valid)
  else $error("orders: applied message made no entry");
  a_none_entry_alone :
  assert property (lvl_valid && lvl[`BOOK_LVL_OP] == `BOOK_OP_NONE |-> lvl[`BOOK_LVL_LAST])
  else $error("orders: NONE entry that does not close its message");

  // Stash entries carry their group's current epoch, so a clear leaves none
  // of its group behind, and a group holds at least its stash entries
  for (genvar slot = 0; slot < `BOOK_STASH; slot++) begin : g_stash
    wire [`BOOK_GROUP_W-1:0] slot_group = stash_rec_reg[slot][`BOOK_REC_GROUP];
    a_stash_epoch :
    assert property (stash_valid_reg[slot] |->
                     slot_group < GROUPS &&
                     stash_rec_reg[slot][`BOOK_REC_EPOCH] == epoch_reg[slot_group])
    else $error("orders: stash entry %0d outlived its group's clear", slot);
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    wire [COUNT_W-1:0] count = order_count[group*COUNT_W+:COUNT_W];
    logic [`BOOK_STASH_W:0] in_stash;
    always_comb begin
      in_stash = '0;
      for (int slot = 0; slot < `BOOK_STASH; slot++) begin
        in_stash += (`BOOK_STASH_W + 1)'(stash_valid_reg[slot] &&
                                         stash_rec_reg[slot][`BOOK_REC_GROUP] == group);
      end
    end
    a_count_covers_stash :
    assert property (COUNT_W'(in_stash) <= count)
    else $error("orders: group %0d counts fewer orders than its stash holds", group);
    a_count_steps :
    assert property (count != $past(
        count
    ) |-> count == $past(
        count
    ) + 1'b1 || count == $past(
        count
    ) - 1'b1 || count <= 1)
    else $error("orders: group %0d count jumped", group);
  end

endmodule

bind adm_book_orders adm_book_orders_checker #(
    .GROUPS(GROUPS),
    .BUCKET_BITS(BUCKET_BITS)
) u_adm_book_orders_checker (
    .clk(clk),
    .rst(rst),
    .msg_valid(msg_valid),
    .msg(msg),
    .sweep_valid(sweep_valid),
    .lvl_valid(lvl_valid),
    .lvl(lvl),
    .credit_return(credit_return),
    .report_valid(report_valid),
    .report_group(report_group),
    .report_code(report_code),
    .order_count(order_count),
    .bank0_en(bank0_en),
    .bank0_we(bank0_we),
    .bank1_en(bank1_en),
    .bank1_we(bank1_we),
    .in_read(in_read),
    .s1_valid_reg(s1_valid_reg),
    .s2_valid_reg(s2_valid_reg),
    .s3_write0_reg(s3_write0_reg),
    .s3_write1_reg(s3_write1_reg),
    .match0(match0),
    .match1(match1),
    .stash_match(stash_match),
    .stash_valid_reg(stash_valid_reg),
    .stash_rec_reg(stash_rec_reg),
    .epoch_reg(epoch_reg),
    .dead_reg(dead_reg)
);
