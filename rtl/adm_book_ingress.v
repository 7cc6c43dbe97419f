// Feed ingress of the order-book builder
//
// We register every accepted beat, pair heads with tails by the engine's
// framing rules and hash the head's ID and group while the tail is on its
// way. A complete message is validated in the cycle after its tail against
// the group state in flops, and an applied message or gap event goes to the
// order stage in the next read cycle that has credits for it, through a
// one-entry wait register when it has to. Read cycles left over go to depth
// reads and then to the scrubber, and the ingress also runs the reset sweep
// and the epochs.
`include "adm_book_defs.vh"
`include "adm_book_hash.vh"

module adm_book_ingress #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12
) (
    input wire clk,
    input wire rst,

    // Market-by-order feed
    input wire s_axis_feed_tvalid,
    output wire s_axis_feed_tready,
    // Bits 127:124 are reserved on both beats and are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOOK_FEED_DATA_W-1:0] s_axis_feed_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axis_feed_tlast,
    input wire [`BOOK_FEED_DEST_W-1:0] s_axis_feed_tdest,

    // Slot phase, low in read cycles
    output wire slot_phase,

    // Messages and the reset sweep
    output wire msg_valid,
    output wire [`BOOK_MSG_W-1:0] msg,
    output wire sweep_valid,
    output wire [BUCKET_BITS-1:0] sweep_addr,

    // Credits
    input wire [1:0] order_credit_return,
    input wire level_credit_return,

    // Error reports
    input wire order_report_valid,
    input wire [`BOOK_GROUP_W-1:0] order_report_group,
    input wire [`BOOK_EPOCH_W-1:0] order_report_epoch,
    input wire [`BOOK_CODE_W-1:0] order_report_code,
    input wire level_report_valid,
    input wire [`BOOK_GROUP_W-1:0] level_report_group,
    input wire [`BOOK_EPOCH_W-1:0] level_report_epoch,
    input wire [`BOOK_CODE_W-1:0] level_report_code,

    // Counted cases
    output wire count_valid,
    output wire [`BOOK_GROUP_W-1:0] count_group,
    output wire [`BOOK_CODE_W-1:0] count_code,

    // Depth reads
    input wire depth_req_valid,
    output wire depth_req_ready,
    input wire [`BOOK_GROUP_W-1:0] depth_req_group,
    input wire [`BOOK_ENTRY_W-1:0] depth_req_entry,
    input wire [7:0] depth_req_level,

    // Status
    output wire [GROUPS*`BOOK_STATE_W-1:0] group_state,
    output wire sweep_busy
);

  localparam GROUP_W = `BOOK_GROUP_W;
  localparam DEST_W = `BOOK_FEED_DEST_W;
  localparam SEQ_W = `BOOK_SEQ_W;
  localparam EPOCH_W = `BOOK_EPOCH_W;
  localparam HASH_W = `BOOK_HASH_W;
  localparam SIDE_W = `BOOK_SIDE_W;
  localparam ENTRY_W = `BOOK_ENTRY_W;
  localparam CREDIT_W = `BOOK_CREDIT_W;
  localparam STATE_W = `BOOK_STATE_W;
  localparam BEAT_W = `BOOK_HEAD_SNAPSHOT + 1;
  localparam SWEEP_W = BUCKET_BITS + 1;

  localparam [SWEEP_W-1:0] SWEEP_LAST = (1 << BUCKET_BITS) + 1;
  localparam [HASH_W-1:0] SCRUB_LAST = (1 << BUCKET_BITS) - 1;
  localparam [DEST_W:0] DEST_LIMIT = GROUPS[DEST_W:0];
  localparam [`BOOK_INSTR_W-1:0] LAST_INSTR = `BOOK_INSTRUMENTS - 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = `BOOK_LVL_FIFO_DEPTH;

  integer g;

  // Bucket index of an ID in one bank. Bits at and above BUCKET_BITS are 0.
  // Group bit k flips index bit BUCKET_BITS-1-k, so that groups numbering
  // their orders alike land in different parts of the table. We take the raw
  // TDEST, which keeps the range compare off the parity tree, because an
  // unrouted message is dropped before it can issue.
  function automatic [HASH_W-1:0] bucket_hash;
    input [`BOOK_ID_W-1:0] id;
    input [GROUP_W-1:0] group;
    input [`BOOK_ID_W*HASH_W-1:0] rows;
    integer i;
    integer k;
    reg mix;
    begin
      bucket_hash = {HASH_W{1'b0}};
      for (i = 0; i < BUCKET_BITS; i = i + 1) begin
        mix = 1'b0;
        for (k = 0; k < GROUP_W; k = k + 1) begin
          if (BUCKET_BITS - 1 - k == i) begin
            mix = group[k];
          end
        end
        bucket_hash[i] = ^(id & rows[i*`BOOK_ID_W+:`BOOK_ID_W]) ^ mix;
      end
    end
  endfunction

  // First book side of a group, group * 42 as 32 + 8 + 2
  function automatic [SIDE_W-1:0] side_base;
    input [GROUP_W-1:0] group;
    begin
      side_base = {1'b0, group, 5'b0} + {3'b0, group, 3'b0} + {5'b0, group, 1'b0};
    end
  endfunction

  // Sign of a - b in serial arithmetic, from a tree of less-than and equal
  // pairs, because a full subtract of the sequence misses the clock
  function automatic seq_before;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    reg [SEQ_W-1:0] less;
    reg [SEQ_W-1:0] equal;
    integer span;
    integer low;
    begin
      less = ~a & b;
      equal = ~(a ^ b);
      less[SEQ_W-1] = 1'b0;
      equal[SEQ_W-1] = 1'b1;
      for (span = 1; span < SEQ_W; span = span * 2) begin
        for (low = 0; low + span < SEQ_W; low = low + 2 * span) begin
          less[low]  = less[low+span] | (equal[low+span] & less[low]);
          equal[low] = equal[low+span] & equal[low];
        end
      end
      seq_before = a[SEQ_W-1] ^ b[SEQ_W-1] ^ less[0];
    end
  endfunction

  function automatic error_code;
    input [`BOOK_CODE_W-1:0] code;
    begin
      error_code = (code >= `BOOK_CODE_DUPLICATE_ID) && (code <= `BOOK_CODE_LEVEL_FULL);
    end
  endfunction

  // Slot phase and reset sweep
  reg slot_phase_reg;
  reg sweep_busy_reg;
  reg [SWEEP_W-1:0] sweep_count_reg;

  // Beat register and its skid entry
  reg beat_valid_reg;
  reg beat_last_reg;
  reg [DEST_W-1:0] beat_dest_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg skid_valid_reg;
  reg skid_last_reg;
  reg [DEST_W-1:0] skid_dest_reg;
  reg [BEAT_W-1:0] skid_data_reg;

  // Open message
  reg open_reg;
  reg [DEST_W-1:0] head_dest_reg;
  reg [GROUP_W-1:0] head_group_reg;
  reg head_unrouted_reg;
  reg head_bad_reg;
  reg head_snapshot_reg;
  reg [`BOOK_OPC_W-1:0] head_opcode_reg;
  reg [`BOOK_ID_W-1:0] head_id_reg;
  reg [`BOOK_PRICE_W-1:0] head_price_reg;
  reg [`BOOK_QTY_W-1:0] head_qty_reg;
  reg [HASH_W-1:0] head_hash0_reg;
  reg [HASH_W-1:0] head_hash1_reg;
  reg [SIDE_W-1:0] head_base_reg;

  // Group state
  reg [STATE_W-1:0] state_reg[0:GROUPS-1];
  reg [GROUPS-1:0] history_reg;
  reg [SEQ_W-1:0] last_event_reg[0:GROUPS-1];

  // Epochs: current, issued, start of the sweep in progress, start of the
  // last complete sweep
  reg [EPOCH_W-1:0] epoch_reg[0:GROUPS-1];
  reg [EPOCH_W-1:0] issued_epoch_reg[0:GROUPS-1];
  reg [EPOCH_W-1:0] mark_reg[0:GROUPS-1];
  reg [EPOCH_W-1:0] oldest_reg[0:GROUPS-1];

  // Wait register, issue register, credits and scrubber
  reg wait_valid_reg;
  reg [`BOOK_MSG_W-1:0] wait_msg_reg;
  reg msg_valid_reg;
  reg [`BOOK_MSG_W-1:0] msg_reg;
  reg depth_ready_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [HASH_W-1:0] scrub_addr_reg;

  // Counts
  reg count_valid_reg;
  reg [GROUP_W-1:0] count_group_reg;
  reg [`BOOK_CODE_W-1:0] count_code_reg;

  // Beat decode
  wire feed_ready = !rst && !sweep_busy_reg && !skid_valid_reg && !depth_req_valid;
  wire feed_take = s_axis_feed_tvalid && feed_ready;

  wire beat_head = beat_valid_reg && !beat_last_reg;
  wire beat_tail = beat_valid_reg && beat_last_reg && open_reg;
  wire beat_lone = beat_valid_reg && beat_last_reg && !open_reg;
  wire beat_break = beat_head && open_reg;
  wire beat_unrouted = {1'b0, beat_dest_reg} >= DEST_LIMIT;
  wire pending_tail = (beat_valid_reg && beat_last_reg) || (skid_valid_reg && skid_last_reg);

  // Head fields
  wire [`BOOK_OPC_W-1:0] beat_opcode = beat_data_reg[`BOOK_HEAD_OPCODE];
  wire beat_needs_qty = (beat_opcode == `BOOK_OPC_ADD) || (beat_opcode == `BOOK_OPC_MODIFY) ||
      (beat_opcode == `BOOK_OPC_EXECUTE);
  wire beat_bad_head = (beat_opcode > `BOOK_OPC_MARK) ||
      (beat_needs_qty && (beat_data_reg[`BOOK_HEAD_QTY] == {`BOOK_QTY_W{1'b0}}));
  wire [GROUP_W-1:0] beat_group = beat_unrouted ? {GROUP_W{1'b0}} : beat_dest_reg;

  // Tail fields
  wire [SEQ_W-1:0] tail_seq = beat_data_reg[`BOOK_TAIL_SEQ];
  wire [SEQ_W-1:0] tail_seq_before = tail_seq - 1'b1;
  wire [ENTRY_W-1:0] tail_entry = beat_data_reg[`BOOK_TAIL_ENTRY];
  wire tail_bad_instr = beat_data_reg[`BOOK_TAIL_INSTR] > LAST_INSTR;
  wire tail_error = beat_data_reg[`BOOK_TAIL_ERROR];
  wire snapshot_start = head_snapshot_reg && beat_data_reg[`BOOK_TAIL_START];
  wire snapshot_end = head_snapshot_reg && beat_data_reg[`BOOK_TAIL_END];
  wire malformed = (beat_dest_reg != head_dest_reg) || head_bad_reg || tail_bad_instr;

  // Group row of the open message
  wire [STATE_W-1:0] group_state_now = state_reg[head_group_reg];
  wire group_history = history_reg[head_group_reg];
  wire [SEQ_W-1:0] group_last = last_event_reg[head_group_reg];
  wire [EPOCH_W-1:0] group_epoch = epoch_reg[head_group_reg];
  wire [EPOCH_W-1:0] group_next_epoch = group_epoch + 1'b1;
  wire epoch_reuse = group_next_epoch == oldest_reg[head_group_reg];

  wire in_sequence = tail_seq_before == group_last;
  wire after_last = (tail_seq != group_last) && !seq_before(tail_seq, group_last);
  wire snapshot_new = !group_history || after_last;

  // Outcome of a complete message
  reg v_apply;
  reg v_clear;
  reg v_gap;
  reg v_live;
  reg v_drop;
  reg [`BOOK_CODE_W-1:0] v_code;
  reg [STATE_W-1:0] v_state;

  always @(*) begin
    v_apply = 1'b0;
    v_clear = 1'b0;
    v_gap   = 1'b0;
    v_live  = 1'b0;
    v_drop  = 1'b0;
    v_code  = `BOOK_CODE_FRAMING;
    v_state = group_state_now;

    if (head_unrouted_reg) begin
      v_drop = 1'b1;
      v_code = `BOOK_CODE_UNROUTED;
    end else if (malformed) begin
      v_drop = 1'b1;
      v_code = `BOOK_CODE_FRAMING;
    end else if (tail_error) begin
      v_drop = 1'b1;
      v_code = `BOOK_CODE_UPSTREAM;
    end else if (snapshot_start) begin
      if (snapshot_new) begin
        v_apply = 1'b1;
        v_clear = 1'b1;
        v_live  = snapshot_end;
        v_state = snapshot_end ? `BOOK_STATE_LIVE : `BOOK_STATE_SYNC;
      end else begin
        v_drop = 1'b1;
        v_code = `BOOK_CODE_DUPLICATE;
      end
    end else if (group_state_now == `BOOK_STATE_STALE) begin
      v_drop = 1'b1;
      v_code = `BOOK_CODE_STALE;
    end else if (in_sequence) begin
      v_apply = 1'b1;
      if (snapshot_end && (group_state_now == `BOOK_STATE_SYNC)) begin
        v_live  = 1'b1;
        v_state = `BOOK_STATE_LIVE;
      end
    end else if (!after_last) begin
      v_drop = 1'b1;
      v_code = `BOOK_CODE_DUPLICATE;
    end else begin
      v_gap   = 1'b1;
      v_drop  = 1'b1;
      v_code  = `BOOK_CODE_GAP;
      v_state = `BOOK_STATE_STALE;
    end
  end

  // Message or gap event built from the open message
  wire [SIDE_W-1:0] v_side_index = head_base_reg + {{(SIDE_W - ENTRY_W) {1'b0}}, tail_entry};
  wire [1:0] v_credits = (!v_gap && (head_opcode_reg == `BOOK_OPC_MODIFY)) ? 2'd2 : 2'd1;
  reg [`BOOK_MSG_W-1:0] v_msg;

  always @(*) begin
    v_msg = {`BOOK_MSG_W{1'b0}};
    v_msg[`BOOK_MSG_KIND] = v_gap ? `BOOK_KIND_EVENT : `BOOK_KIND_MESSAGE;
    v_msg[`BOOK_MSG_OPCODE] = head_opcode_reg;
    v_msg[`BOOK_MSG_GROUP] = head_group_reg;
    v_msg[`BOOK_MSG_ENTRY] = tail_entry;
    v_msg[`BOOK_MSG_SIDE_INDEX] = v_side_index;
    v_msg[`BOOK_MSG_ID] = head_id_reg;
    v_msg[`BOOK_MSG_PRICE] = head_price_reg;
    v_msg[`BOOK_MSG_QTY] = head_qty_reg;
    v_msg[`BOOK_MSG_HASH0] = head_hash0_reg;
    v_msg[`BOOK_MSG_HASH1] = head_hash1_reg;
    v_msg[`BOOK_MSG_EPOCH] = v_clear ? group_next_epoch : group_epoch;
    v_msg[`BOOK_MSG_CLEAR] = v_clear;
    v_msg[`BOOK_MSG_EVENT] = v_gap || v_live;
    v_msg[`BOOK_MSG_STATE] = v_state;
    v_msg[`BOOK_MSG_CREDITS] = v_credits;
  end

  // Validation goes ahead unless the message must wait for an epoch or the
  // wait register cannot take it. A tail behind a busy wait register waits
  // even when it will be dropped, which keeps the stall off the sequence
  // compare.
  wire [1:0] wait_credits = wait_msg_reg[`BOOK_MSG_CREDITS];
  wire wait_issue = slot_phase_reg && wait_valid_reg && (credit_reg >= {2'b0, wait_credits});
  wire epoch_wait = v_clear && epoch_reuse;
  wire room_wait = wait_valid_reg && !wait_issue;
  wire beat_stall = beat_tail && (epoch_wait || room_wait);
  wire validate = beat_tail && !beat_stall;
  wire beat_free = !beat_valid_reg || !beat_stall;

  wire v_send = validate && (v_apply || v_gap);
  wire v_issue = v_send && slot_phase_reg && !wait_valid_reg && (credit_reg >= {2'b0, v_credits});
  wire wait_load = v_send && !v_issue;

  // Read cycle arbitration: waiting message, depth read, scrub
  wire depth_issue = slot_phase_reg && depth_req_valid && !wait_valid_reg && !pending_tail &&
      (credit_reg != {CREDIT_W{1'b0}});
  wire scrub_issue = slot_phase_reg && !sweep_busy_reg && !wait_issue && !v_issue && !depth_issue;
  wire issue = wait_issue || v_issue || depth_issue || scrub_issue;
  wire scrub_wrap = scrub_issue && (scrub_addr_reg == SCRUB_LAST);

  wire [GROUP_W-1:0] depth_group = ({1'b0, depth_req_group} >= DEST_LIMIT) ? {GROUP_W{1'b0}} :
      depth_req_group;
  reg [`BOOK_MSG_W-1:0] depth_msg;
  reg [`BOOK_MSG_W-1:0] scrub_msg;
  reg [`BOOK_MSG_W-1:0] issue_msg;

  always @(*) begin
    depth_msg = {`BOOK_MSG_W{1'b0}};
    depth_msg[`BOOK_MSG_KIND] = `BOOK_KIND_DEPTH;
    depth_msg[`BOOK_MSG_GROUP] = depth_req_group;
    depth_msg[`BOOK_MSG_ENTRY] = depth_req_entry;
    depth_msg[`BOOK_MSG_SIDE_INDEX] = side_base(depth_req_group) +
        {{(SIDE_W - ENTRY_W) {1'b0}}, depth_req_entry};
    depth_msg[`BOOK_MSG_EPOCH] = epoch_reg[depth_group];
    depth_msg[`BOOK_MSG_LEVEL] = depth_req_level;
    depth_msg[`BOOK_MSG_CREDITS] = 2'd1;

    scrub_msg = {`BOOK_MSG_W{1'b0}};
    scrub_msg[`BOOK_MSG_KIND] = `BOOK_KIND_SCRUB;
    scrub_msg[`BOOK_MSG_HASH0] = scrub_addr_reg;
    scrub_msg[`BOOK_MSG_HASH1] = scrub_addr_reg;

    if (wait_issue) begin
      issue_msg = wait_msg_reg;
    end else if (v_issue) begin
      issue_msg = v_msg;
    end else if (depth_issue) begin
      issue_msg = depth_msg;
    end else begin
      issue_msg = scrub_msg;
    end
  end

  wire [1:0] issue_credits = issue ? issue_msg[`BOOK_MSG_CREDITS] : 2'd0;
  wire issue_clear = issue && (issue_msg[`BOOK_MSG_KIND] == `BOOK_KIND_MESSAGE) &&
      issue_msg[`BOOK_MSG_CLEAR];
  wire [GROUP_W-1:0] issue_group = issue_msg[`BOOK_MSG_GROUP];

  // Reports of the order and level stages that make a group STALE. One that
  // meets a validation of its group applies after it, unless the validation
  // is a new snapshot start, which moves the group to a newer epoch.
  reg [GROUPS-1:0] report_stale;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      report_stale[g] = (order_report_valid && (order_report_group == g[GROUP_W-1:0]) &&
                         error_code(order_report_code) && (order_report_epoch == epoch_reg[g])) ||
          (level_report_valid && (level_report_group == g[GROUP_W-1:0]) &&
           error_code(level_report_code) && (level_report_epoch == epoch_reg[g]));
    end
  end

  // Slot phase and reset sweep
  always @(posedge clk) begin
    if (rst) begin
      slot_phase_reg  <= 1'b0;
      sweep_busy_reg  <= 1'b1;
      sweep_count_reg <= {SWEEP_W{1'b0}};
    end else begin
      slot_phase_reg <= !slot_phase_reg;
      if (sweep_busy_reg) begin
        sweep_count_reg <= sweep_count_reg + 1'b1;
        if (sweep_count_reg == SWEEP_LAST) begin
          sweep_busy_reg <= 1'b0;
        end
      end
    end
  end

  // Beat register and skid entry
  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (beat_free) begin
      beat_valid_reg <= skid_valid_reg || feed_take;
      skid_valid_reg <= 1'b0;
    end else if (feed_take) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (beat_free) begin
      if (skid_valid_reg) begin
        beat_last_reg <= skid_last_reg;
        beat_dest_reg <= skid_dest_reg;
        beat_data_reg <= skid_data_reg;
      end else if (feed_take) begin
        beat_last_reg <= s_axis_feed_tlast;
        beat_dest_reg <= s_axis_feed_tdest;
        beat_data_reg <= s_axis_feed_tdata[BEAT_W-1:0];
      end
    end else if (feed_take) begin
      skid_last_reg <= s_axis_feed_tlast;
      skid_dest_reg <= s_axis_feed_tdest;
      skid_data_reg <= s_axis_feed_tdata[BEAT_W-1:0];
    end
  end

  // Open message and hash
  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
    end else if (beat_head) begin
      open_reg <= 1'b1;
    end else if (validate) begin
      open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_dest_reg <= {DEST_W{1'b0}};
      head_group_reg <= {GROUP_W{1'b0}};
      head_unrouted_reg <= 1'b0;
      head_bad_reg <= 1'b0;
      head_snapshot_reg <= 1'b0;
      head_opcode_reg <= `BOOK_OPC_MARK;
    end else if (beat_head) begin
      head_dest_reg <= beat_dest_reg;
      head_group_reg <= beat_group;
      head_unrouted_reg <= beat_unrouted;
      head_bad_reg <= beat_bad_head;
      head_snapshot_reg <= beat_data_reg[`BOOK_HEAD_SNAPSHOT];
      head_opcode_reg <= beat_opcode;
    end
  end

  always @(posedge clk) begin
    if (beat_head) begin
      head_id_reg <= beat_data_reg[`BOOK_HEAD_ID];
      head_price_reg <= beat_data_reg[`BOOK_HEAD_PRICE];
      head_qty_reg <= beat_data_reg[`BOOK_HEAD_QTY];
      head_hash0_reg <= bucket_hash(beat_data_reg[`BOOK_HEAD_ID], beat_dest_reg, `BOOK_HASH0_ROWS);
      head_hash1_reg <= bucket_hash(beat_data_reg[`BOOK_HEAD_ID], beat_dest_reg, `BOOK_HASH1_ROWS);
      head_base_reg <= side_base(beat_group);
    end
  end

  // Group state, with reports
  always @(posedge clk) begin
    if (rst) begin
      history_reg <= {GROUPS{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        state_reg[g] <= `BOOK_STATE_STALE;
        last_event_reg[g] <= {SEQ_W{1'b0}};
      end
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (v_send && (head_group_reg == g[GROUP_W-1:0])) begin
          history_reg[g] <= 1'b1;
          last_event_reg[g] <= tail_seq;
          state_reg[g] <= (report_stale[g] && !v_clear) ? `BOOK_STATE_STALE : v_state;
        end else if (report_stale[g]) begin
          state_reg[g] <= `BOOK_STATE_STALE;
        end
      end
    end
  end

  // Epochs. The sweep mark takes the epochs as issued, because a snapshot
  // start still in the wait register has not reached the order stage.
  always @(posedge clk) begin
    if (rst) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        epoch_reg[g] <= {EPOCH_W{1'b0}};
        issued_epoch_reg[g] <= {EPOCH_W{1'b0}};
        mark_reg[g] <= {EPOCH_W{1'b0}};
        oldest_reg[g] <= {EPOCH_W{1'b0}};
      end
    end else begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        if (validate && v_clear && (head_group_reg == g[GROUP_W-1:0])) begin
          epoch_reg[g] <= group_next_epoch;
        end
        if (issue_clear && (issue_group == g[GROUP_W-1:0])) begin
          issued_epoch_reg[g] <= issue_msg[`BOOK_MSG_EPOCH];
        end
        if (scrub_wrap) begin
          oldest_reg[g] <= mark_reg[g];
          mark_reg[g]   <= issued_epoch_reg[g];
        end
      end
    end
  end

  // Wait and issue registers, credits, scrub address
  always @(posedge clk) begin
    if (rst) begin
      wait_valid_reg <= 1'b0;
      msg_valid_reg <= 1'b0;
      msg_reg <= {`BOOK_MSG_W{1'b0}};
      depth_ready_reg <= 1'b0;
      credit_reg <= CREDIT_FULL;
      scrub_addr_reg <= {HASH_W{1'b0}};
    end else begin
      wait_valid_reg  <= (wait_valid_reg && !wait_issue) || wait_load;
      msg_valid_reg   <= issue;
      depth_ready_reg <= depth_issue;
      if (issue) begin
        msg_reg <= issue_msg;
      end
      credit_reg <= credit_reg + {{(CREDIT_W - 2) {1'b0}}, order_credit_return} +
          {{(CREDIT_W - 1) {1'b0}}, level_credit_return} - {{(CREDIT_W - 2) {1'b0}}, issue_credits};
      if (scrub_issue) begin
        scrub_addr_reg <= scrub_wrap ? {HASH_W{1'b0}} : scrub_addr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wait_load) begin
      wait_msg_reg <= v_msg;
    end
  end

  // Counted cases, at most one per cycle because the beat register holds one
  // beat
  always @(posedge clk) begin
    if (rst) begin
      count_valid_reg <= 1'b0;
      count_group_reg <= {GROUP_W{1'b0}};
      count_code_reg  <= `BOOK_CODE_FRAMING;
    end else begin
      count_valid_reg <= (validate && v_drop) || beat_break || beat_lone;
      if (validate) begin
        count_group_reg <= head_dest_reg;
        count_code_reg  <= v_code;
      end else if (beat_break) begin
        count_group_reg <= head_dest_reg;
        count_code_reg  <= head_unrouted_reg ? `BOOK_CODE_UNROUTED : `BOOK_CODE_FRAMING;
      end else if (beat_lone) begin
        count_group_reg <= beat_dest_reg;
        count_code_reg  <= beat_unrouted ? `BOOK_CODE_UNROUTED : `BOOK_CODE_FRAMING;
      end
    end
  end

  // Outputs
  assign s_axis_feed_tready = feed_ready;
  assign slot_phase = slot_phase_reg;
  assign msg_valid = msg_valid_reg;
  assign msg = msg_reg;
  assign sweep_valid = !rst && sweep_busy_reg && !sweep_count_reg[BUCKET_BITS];
  assign sweep_addr = sweep_count_reg[BUCKET_BITS-1:0];
  assign count_valid = count_valid_reg;
  assign count_group = count_group_reg;
  assign count_code = count_code_reg;
  assign depth_req_ready = depth_ready_reg;
  assign sweep_busy = sweep_busy_reg;

  genvar gs;
  generate
    for (gs = 0; gs < GROUPS; gs = gs + 1) begin : g_state
      assign group_state[gs*STATE_W+:STATE_W] = state_reg[gs];
    end
  endgenerate

endmodule
