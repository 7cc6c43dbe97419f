// Self-checking testbench of the order table against a model of its rules
`include "adm_book_defs.vh"

module adm_book_orders_tb;

  localparam GROUPS = 4;
  localparam BUCKET_BITS = 4;
  localparam BUCKETS = 1 << BUCKET_BITS;
  localparam WAYS = 4;
  localparam STASH = 16;
  localparam MAX_ORDERS = 2 * BUCKETS * WAYS + STASH;
  localparam COUNT_W = `BOOK_ORDER_COUNT_W;
  localparam LVL_W = `BOOK_LVL_W;
  localparam MSG_W = `BOOK_MSG_W;
  localparam EPOCHS = 1 << `BOOK_EPOCH_W;
  localparam PHASE_MESSAGES = 500;
  localparam RING = 16;

  int   messages = 12000;
  int   seed = 1;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic rst;
  logic msg_valid;
  logic [MSG_W-1:0] msg;
  logic sweep_valid;
  logic [BUCKET_BITS-1:0] sweep_addr;
  logic [GROUPS*COUNT_W-1:0] order_ceiling;
  wire lvl_valid;
  wire [LVL_W-1:0] lvl;
  wire [1:0] credit_return;
  wire report_valid;
  wire [`BOOK_GROUP_W-1:0] report_group;
  wire [`BOOK_EPOCH_W-1:0] report_epoch;
  wire [`BOOK_CODE_W-1:0] report_code;
  wire [GROUPS*COUNT_W-1:0] order_count;

  adm_book_orders #(
      .GROUPS(GROUPS),
      .BUCKET_BITS(BUCKET_BITS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .msg_valid(msg_valid),
      .msg(msg),
      .sweep_valid(sweep_valid),
      .sweep_addr(sweep_addr),
      .lvl_valid(lvl_valid),
      .lvl(lvl),
      .credit_return(credit_return),
      .report_valid(report_valid),
      .report_group(report_group),
      .report_epoch(report_epoch),
      .report_code(report_code),
      .order_ceiling(order_ceiling),
      .order_count(order_count)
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

  // Bucket of a group's ID at a given size: the matrix parity, then group
  // bit k into index bit bits-1-k
  function automatic int sized_bucket(input int bank, input logic [63:0] id, input int group,
                                      input int bits);
    int index = 0;
    for (int row = 0; row < bits; row++) begin
      index |= int'(^(id & (bank == 0 ? HASH0_ROW[row] : HASH1_ROW[row]))) << row;
    end
    for (int k = 0; k < 4 && k < bits; k++) begin
      index ^= ((group >> k) & 1) << (bits - 1 - k);
    end
    return index;
  endfunction

  function automatic int bucket_of(input int bank, input logic [63:0] id, input int group);
    return sized_bucket(bank, id, group, BUCKET_BITS);
  endfunction

  // Model: live orders with their place (0 and 1 the banks, 2 the stash)
  localparam PLACE_STASH = 2;
  bit model_live[MAX_ORDERS];
  int model_group[MAX_ORDERS];
  logic [63:0] model_id[MAX_ORDERS];
  int model_entry[MAX_ORDERS];
  int model_price[MAX_ORDERS];
  int model_qty[MAX_ORDERS];
  int model_place[MAX_ORDERS];
  int model_bucket[MAX_ORDERS];
  int model_epoch[GROUPS];
  bit model_dead[GROUPS];
  int model_count[GROUPS];
  int ceiling[GROUPS];

  function automatic int find_order(input int group, input logic [63:0] id);
    for (int i = 0; i < MAX_ORDERS; i++) begin
      if (model_live[i] && model_group[i] == group && model_id[i] == id) return i;
    end
    return -1;
  endfunction

  function automatic int occupancy(input int place, input int bucket);
    int total = 0;
    for (int i = 0; i < MAX_ORDERS; i++) begin
      if (model_live[i] && model_place[i] == place &&
          (place == PLACE_STASH || model_bucket[i] == bucket))
        total++;
    end
    return total;
  endfunction

  function automatic int free_record();
    for (int i = 0; i < MAX_ORDERS; i++) begin
      if (!model_live[i]) return i;
    end
    return -1;
  endfunction

  // Expected outputs by cycle
  bit expect_lvl_valid[RING];
  logic [LVL_W-1:0] expect_lvl[RING];
  logic [LVL_W-1:0] expect_mask[RING];
  int expect_credit[RING];
  bit expect_report_valid[RING];
  int expect_report_code[RING];
  int expect_report_group[RING];
  int expect_report_epoch[RING];
  bit expect_counts_valid[RING];
  int expect_counts[RING][GROUPS];

  int cycle = 0;
  int errors = 0;
  int checked_entries = 0;
  int checked_reports = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Statistics that the run must reach
  int code_seen[16];
  int table_full_seen = 0;
  int ceiling_full_seen = 0;
  int stash_peak = 0;
  int reprices = 0;
  int same_bucket_pairs = 0;
  int epoch_wraps = 0;
  int scrubs = 0;
  int clears = 0;
  int plain_marks = 0;
  int quiet_modifies = 0;
  int shared_ids = 0;

  function automatic logic [LVL_W-1:0] field_mask(input int op, input bit with_state);
    logic [LVL_W-1:0] mask = '0;
    mask[`BOOK_LVL_OP] = '1;
    mask[`BOOK_LVL_GROUP] = '1;
    mask[`BOOK_LVL_CLEAR] = 1'b1;
    mask[`BOOK_LVL_EVENT] = 1'b1;
    mask[`BOOK_LVL_LAST] = 1'b1;
    mask[`BOOK_LVL_EPOCH] = '1;
    if (with_state) mask[`BOOK_LVL_STATE] = '1;
    if (op == `BOOK_OP_ADD || op == `BOOK_OP_SUB) begin
      mask[`BOOK_LVL_ENTRY] = '1;
      mask[`BOOK_LVL_SIDE_INDEX] = '1;
      mask[`BOOK_LVL_PRICE] = '1;
      mask[`BOOK_LVL_QTY] = '1;
    end
    if (op == `BOOK_OP_DEPTH) begin
      mask[`BOOK_LVL_ENTRY] = '1;
      mask[`BOOK_LVL_SIDE_INDEX] = '1;
      mask[`BOOK_LVL_LEVEL] = '1;
    end
    return mask;
  endfunction

  // Entries of one message, built by the model
  int entry_total;
  logic [LVL_W-1:0] entry_data[2];
  logic [LVL_W-1:0] entry_mask[2];

  task automatic add_entry(input logic [MSG_W-1:0] m, input int op, input int price, input int qty,
                           input bit clear, input bit event_flag, input int state, input bit last);
    logic [LVL_W-1:0] data = '0;
    data[`BOOK_LVL_OP] = op[1:0];
    data[`BOOK_LVL_GROUP] = m[`BOOK_MSG_GROUP];
    data[`BOOK_LVL_ENTRY] = m[`BOOK_MSG_ENTRY];
    data[`BOOK_LVL_SIDE_INDEX] = m[`BOOK_MSG_SIDE_INDEX];
    data[`BOOK_LVL_EPOCH] = m[`BOOK_MSG_EPOCH];
    data[`BOOK_LVL_CLEAR] = clear;
    data[`BOOK_LVL_EVENT] = event_flag;
    data[`BOOK_LVL_STATE] = state[1:0];
    data[`BOOK_LVL_LAST] = last;
    if (op == `BOOK_OP_DEPTH) begin
      data[`BOOK_LVL_LEVEL] = m[`BOOK_MSG_LEVEL];
    end else begin
      data[`BOOK_LVL_PRICE] = price;
      data[`BOOK_LVL_QTY]   = qty[23:0];
    end
    entry_data[entry_total] = data;
    entry_mask[entry_total] = field_mask(op, event_flag);
    entry_total++;
  endtask

  // Applies one message to the model and books its outputs for cycles
  // start + 3 and start + 4
  task automatic model_message(input logic [MSG_W-1:0] m, input int start);
    int kind = m[`BOOK_MSG_KIND];
    int group = m[`BOOK_MSG_GROUP];
    int opcode = m[`BOOK_MSG_OPCODE];
    logic [63:0] id = m[`BOOK_MSG_ID];
    int price = $signed(m[`BOOK_MSG_PRICE]);
    int qty = m[`BOOK_MSG_QTY];
    int entry = m[`BOOK_MSG_ENTRY];
    bit clear = m[`BOOK_MSG_CLEAR];
    bit event_flag = m[`BOOK_MSG_EVENT];
    int state = m[`BOOK_MSG_STATE];
    int code = -1;
    bit dropped = 1'b0;
    int slot = (start + 3) % RING;
    entry_total = 0;

    case (kind)
      `BOOK_KIND_DEPTH: add_entry(m, `BOOK_OP_DEPTH, 0, 0, 1'b0, 1'b0, 0, 1'b1);
      `BOOK_KIND_EVENT: add_entry(m, `BOOK_OP_NONE, 0, 0, 1'b0, event_flag, state, 1'b1);
      `BOOK_KIND_MESSAGE: begin
        int index;
        int ops = 0;
        int op_kind [2];
        int op_price[2];
        int op_qty  [2];
        if (clear) begin
          model_epoch[group] = m[`BOOK_MSG_EPOCH];
          for (int i = 0; i < MAX_ORDERS; i++) begin
            if (model_live[i] && model_group[i] == group) model_live[i] = 1'b0;
          end
          model_count[group] = 0;
          model_dead[group]  = 1'b0;
        end
        index = find_order(group, id);
        if (model_dead[group]) begin
          dropped = 1'b1;
        end else begin
          case (opcode)
            `BOOK_OPC_ADD: begin
              if (index >= 0) begin
                code = `BOOK_CODE_DUPLICATE_ID;
              end else if (model_count[group] >= ceiling[group]) begin
                code = `BOOK_CODE_ORDER_FULL;
                ceiling_full_seen++;
              end else begin
                int bucket0 = m[`BOOK_MSG_HASH0];
                int bucket1 = m[`BOOK_MSG_HASH1];
                int used0 = occupancy(0, bucket0);
                int used1 = occupancy(1, bucket1);
                int place = -1;
                int bucket = 0;
                if (used1 < used0) begin
                  place  = 1;
                  bucket = bucket1;
                end else if (used0 < WAYS) begin
                  place  = 0;
                  bucket = bucket0;
                end else if (occupancy(PLACE_STASH, 0) < STASH) begin
                  place = PLACE_STASH;
                end
                if (place < 0) begin
                  code = `BOOK_CODE_ORDER_FULL;
                  table_full_seen++;
                end else begin
                  index = free_record();
                  model_live[index] = 1'b1;
                  model_group[index] = group;
                  model_id[index] = id;
                  model_entry[index] = entry;
                  model_price[index] = price;
                  model_qty[index] = qty;
                  model_place[index] = place;
                  model_bucket[index] = bucket;
                  model_count[group]++;
                  for (int g = 0; g < GROUPS; g++) begin
                    if (g != group && find_order(g, id) >= 0) begin
                      shared_ids++;
                      break;
                    end
                  end
                  op_kind[0] = `BOOK_OP_ADD;
                  op_price[0] = price;
                  op_qty[0] = qty;
                  ops = 1;
                  if (occupancy(PLACE_STASH, 0) > stash_peak)
                    stash_peak = occupancy(PLACE_STASH, 0);
                end
              end
            end
            `BOOK_OPC_MODIFY, `BOOK_OPC_DELETE, `BOOK_OPC_EXECUTE: begin
              if (index < 0 || model_entry[index] != entry) begin
                code = `BOOK_CODE_UNKNOWN_ID;
              end else if (opcode == `BOOK_OPC_MODIFY) begin
                if (price != model_price[index]) begin
                  op_kind[0] = `BOOK_OP_ADD;
                  op_price[0] = price;
                  op_qty[0] = qty;
                  op_kind[1] = `BOOK_OP_SUB;
                  op_price[1] = model_price[index];
                  op_qty[1] = model_qty[index];
                  ops = 2;
                  reprices++;
                end else if (qty > model_qty[index]) begin
                  op_kind[0] = `BOOK_OP_ADD;
                  op_price[0] = price;
                  op_qty[0] = qty - model_qty[index];
                  ops = 1;
                end else if (qty < model_qty[index]) begin
                  op_kind[0] = `BOOK_OP_SUB;
                  op_price[0] = price;
                  op_qty[0] = model_qty[index] - qty;
                  ops = 1;
                end
                model_price[index] = price;
                model_qty[index]   = qty;
              end else if (opcode == `BOOK_OPC_DELETE) begin
                op_kind[0] = `BOOK_OP_SUB;
                op_price[0] = model_price[index];
                op_qty[0] = model_qty[index];
                ops = 1;
                model_live[index] = 1'b0;
                model_count[group]--;
              end else if (qty > model_qty[index]) begin
                code = `BOOK_CODE_OVER_EXECUTE;
                model_live[index] = 1'b0;
                model_count[group]--;
              end else begin
                op_kind[0] = `BOOK_OP_SUB;
                op_price[0] = model_price[index];
                op_qty[0] = qty;
                ops = 1;
                model_qty[index] -= qty;
                if (model_qty[index] == 0) begin
                  model_live[index] = 1'b0;
                  model_count[group]--;
                end
              end
            end
            default: ;
          endcase
          if (code >= 0) begin
            model_dead[group] = 1'b1;
            add_entry(m, `BOOK_OP_NONE, 0, 0, clear, 1'b1, `BOOK_STATE_STALE, 1'b1);
          end else if (ops == 0) begin
            add_entry(m, `BOOK_OP_NONE, 0, 0, clear, event_flag, state, 1'b1);
            if (!clear && !event_flag) begin
              if (opcode == `BOOK_OPC_MARK) plain_marks++;
              else quiet_modifies++;
            end
          end else begin
            for (int k = 0; k < ops; k++) begin
              add_entry(m, op_kind[k], op_price[k], op_qty[k], clear && k == 0,
                        event_flag && k == ops - 1, state, k == ops - 1);
            end
          end
        end
      end
      default: ;
    endcase

    for (int k = 0; k < entry_total; k++) begin
      int at = (start + 3 + k) % RING;
      expect_lvl_valid[at] = 1'b1;
      expect_lvl[at] = entry_data[k];
      expect_mask[at] = entry_mask[k];
    end
    expect_credit[slot] = int'(m[`BOOK_MSG_CREDITS]) - entry_total;
    if (dropped) code = `BOOK_CODE_STALE;
    if (code >= 0) begin
      expect_report_valid[slot] = 1'b1;
      expect_report_code[slot]  = code;
      expect_report_group[slot] = group;
      expect_report_epoch[slot] = m[`BOOK_MSG_EPOCH];
      code_seen[code]++;
    end
    expect_counts_valid[slot] = 1'b1;
    for (int g = 0; g < GROUPS; g++) expect_counts[slot][g] = model_count[g];
  endtask

  // Output check in the middle of every cycle
  always @(negedge clk) begin : check
    int at;
    at = cycle % RING;
    if (!rst) begin
      if (lvl_valid !== expect_lvl_valid[at]) begin
        $error("cycle %0d: lvl_valid %b, expected %b", cycle, lvl_valid, expect_lvl_valid[at]);
        errors++;
      end else if (lvl_valid && ((lvl ^ expect_lvl[at]) & expect_mask[at]) != '0) begin
        $error("cycle %0d: entry %h, expected %h under mask %h", cycle, lvl, expect_lvl[at],
               expect_mask[at]);
        errors++;
      end else if (lvl_valid) begin
        checked_entries++;
      end
      if (credit_return !== 2'(expect_credit[at])) begin
        $error("cycle %0d: credit return %0d, expected %0d", cycle, credit_return,
               expect_credit[at]);
        errors++;
      end
      if (report_valid !== expect_report_valid[at]) begin
        $error("cycle %0d: report_valid %b, expected %b", cycle, report_valid,
               expect_report_valid[at]);
        errors++;
      end else if (report_valid) begin
        if (report_code != expect_report_code[at] || report_group != expect_report_group[at] ||
            report_epoch != expect_report_epoch[at]) begin
          $error("cycle %0d: report code %0d group %0d epoch %0d, expected %0d %0d %0d", cycle,
                 report_code, report_group, report_epoch, expect_report_code[at],
                 expect_report_group[at], expect_report_epoch[at]);
          errors++;
        end
        checked_reports++;
      end
      if (expect_counts_valid[at]) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (order_count[g*COUNT_W+:COUNT_W] != expect_counts[at][g]) begin
            $error("cycle %0d: group %0d counts %0d orders, expected %0d", cycle, g,
                   order_count[g*COUNT_W+:COUNT_W], expect_counts[at][g]);
            errors++;
          end
        end
      end
    end
    expect_lvl_valid[at] = 1'b0;
    expect_credit[at] = 0;
    expect_report_valid[at] = 1'b0;
    expect_counts_valid[at] = 1'b0;
  end

  // Stimulus state
  int tb_epoch[GROUPS];
  int clear_count[GROUPS];
  int left_sweep[GROUPS][EPOCHS];
  int scrub_next = 0;
  int sweeps_started = 0;
  int sweeps_done = 0;
  logic [63:0] narrow_pool[GROUPS][48];
  logic [63:0] wide_pool[64];
  logic [63:0] pool[GROUPS][64];
  int pool_size;
  int last_start = -10;
  int last_bucket0 = -1;
  int last_bucket1 = -1;

  // The pools stay for the whole run, so that IDs come back in later epochs
  // and a record that outlived its epoch would be found again. Every group
  // shares the wide pool, so one ID lives in several groups at once. Each
  // group has its own narrow pool, chosen through the group's hash so that
  // every group crowds into buckets 0 and 1 of both banks together.
  task automatic make_pools();
    for (int i = 0; i < 64; i++) begin
      wide_pool[i] = {$urandom, $urandom};
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < 48; i++) begin
        logic [63:0] id;
        do begin
          id = {$urandom, $urandom};
        end while (bucket_of(
            0, id, g
        ) > 1 || bucket_of(
            1, id, g
        ) > 1);
        narrow_pool[g][i] = id;
      end
    end
  endtask

  task automatic fill_pool(input bit narrow);
    pool_size = narrow ? 48 : 64;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < pool_size; i++) begin
        pool[g][i] = narrow ? narrow_pool[g][i] : wide_pool[i];
      end
    end
  endtask

  function automatic int pick_order(input int group);
    int candidates = 0;
    int chosen = -1;
    for (int i = 0; i < MAX_ORDERS; i++) begin
      if (model_live[i] && model_group[i] == group) begin
        candidates++;
        if ($urandom_range(candidates - 1) == 0) chosen = i;
      end
    end
    return chosen;
  endfunction

  function automatic logic [MSG_W-1:0] base_message(input int kind, input int group);
    logic [MSG_W-1:0] m = '0;
    int entry = $urandom_range(`BOOK_ENTRIES - 1);
    m[`BOOK_MSG_KIND] = kind[1:0];
    m[`BOOK_MSG_GROUP] = group[3:0];
    m[`BOOK_MSG_ENTRY] = entry[5:0];
    m[`BOOK_MSG_SIDE_INDEX] = 10'(group * `BOOK_ENTRIES + entry);
    m[`BOOK_MSG_EPOCH] = tb_epoch[group][5:0];
    m[`BOOK_MSG_CREDITS] = 2'd1;
    return m;
  endfunction

  function automatic logic [MSG_W-1:0] next_message(input bit narrow);
    int roll = $urandom_range(99);
    int group = $urandom_range(GROUPS - 1);
    logic [MSG_W-1:0] m = base_message(`BOOK_KIND_MESSAGE, group);
    if (roll < 18) begin
      m = '0;
      m[`BOOK_MSG_KIND] = `BOOK_KIND_SCRUB;
      m[`BOOK_MSG_HASH0] = 12'(scrub_next);
      // Garbage in the unused fields must not matter to a scrub
      m[`BOOK_MSG_ID] = {$urandom, $urandom};
      m[`BOOK_MSG_HASH1] = 12'($urandom);
      if (scrub_next == 0) sweeps_started++;
      if (scrub_next == BUCKETS - 1) sweeps_done++;
      scrub_next = (scrub_next + 1) % BUCKETS;
      scrubs++;
    end else if (roll < 20) begin
      m = base_message(`BOOK_KIND_DEPTH, group);
      m[`BOOK_MSG_LEVEL] = 8'($urandom);
    end else if (roll < 22) begin
      m = base_message(`BOOK_KIND_EVENT, group);
      m[`BOOK_MSG_EVENT] = 1'b1;
      m[`BOOK_MSG_STATE] = `BOOK_STATE_STALE;
    end else begin
      int opcode_roll = $urandom_range(99);
      int opcode;
      int order;
      int next_epoch = (tb_epoch[group] + 1) % EPOCHS;
      logic [63:0] id = pool[group][$urandom_range(pool_size-1)];
      int price = 100 + $urandom_range(7);
      int qty = 1 + $urandom_range(11);
      bit clear = ($urandom_range(
          99
      ) < (model_dead[group] ? 30 : (narrow ? 1 : 4))) &&
          (sweeps_done >= left_sweep[group][next_epoch] + 1);
      if (opcode_roll < (narrow ? 60 : 38)) opcode = `BOOK_OPC_ADD;
      else if (opcode_roll < (narrow ? 75 : 62)) opcode = `BOOK_OPC_MODIFY;
      else if (opcode_roll < (narrow ? 82 : 76)) opcode = `BOOK_OPC_DELETE;
      else if (opcode_roll < 92) opcode = `BOOK_OPC_EXECUTE;
      else opcode = `BOOK_OPC_MARK;
      order = pick_order(group);
      if (order < 0 && opcode != `BOOK_OPC_MARK && $urandom_range(99) < 95) opcode = `BOOK_OPC_ADD;
      // Mostly an ID that is free in the group
      for (int tries = 0; tries < 8 && find_order(group, id) >= 0; tries++) begin
        id = pool[group][$urandom_range(pool_size-1)];
      end
      if (opcode != `BOOK_OPC_ADD && opcode != `BOOK_OPC_MARK && order >= 0 && $urandom_range(
              99
          ) < 97) begin
        id = model_id[order];
        if ($urandom_range(99) < 98) begin
          m[`BOOK_MSG_ENTRY] = model_entry[order][5:0];
          m[`BOOK_MSG_SIDE_INDEX] = 10'(group * `BOOK_ENTRIES + model_entry[order]);
        end
        if (opcode == `BOOK_OPC_MODIFY && $urandom_range(1)) price = model_price[order];
        if (opcode == `BOOK_OPC_MODIFY && $urandom_range(3) == 0) qty = model_qty[order];
        if (opcode == `BOOK_OPC_EXECUTE) begin
          qty = ($urandom_range(99) < 4) ? model_qty[order] + 1 :
              1 + $urandom_range(model_qty[order] - 1);
        end
      end
      if (opcode == `BOOK_OPC_ADD && order >= 0 && $urandom_range(99) < 2) id = model_id[order];
      if (clear) begin
        left_sweep[group][tb_epoch[group]] = sweeps_started;
        tb_epoch[group] = next_epoch;
        clear_count[group]++;
        clears++;
        if (clear_count[group] % EPOCHS == 0) epoch_wraps++;
        m[`BOOK_MSG_EPOCH] = next_epoch[5:0];
        m[`BOOK_MSG_CLEAR] = 1'b1;
      end
      m[`BOOK_MSG_OPCODE] = opcode[2:0];
      m[`BOOK_MSG_ID] = id;
      m[`BOOK_MSG_PRICE] = price;
      m[`BOOK_MSG_QTY] = qty[23:0];
      m[`BOOK_MSG_HASH0] = 12'(bucket_of(0, id, group));
      m[`BOOK_MSG_HASH1] = 12'(bucket_of(1, id, group));
      m[`BOOK_MSG_CREDITS] = (opcode == `BOOK_OPC_MODIFY) ? 2'd2 : 2'd1;
      if ($urandom_range(99) < 5) begin
        m[`BOOK_MSG_EVENT] = 1'b1;
        m[`BOOK_MSG_STATE] = `BOOK_STATE_LIVE;
      end
    end
    return m;
  endfunction

  // Drives one message in a read cycle, mostly back to back with the last
  task automatic send(input logic [MSG_W-1:0] m);
    model_message(m, cycle);
    msg_valid = 1'b1;
    msg = m;
    @(posedge clk);
    #0.1;
    msg_valid = 1'b0;
    msg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    @(posedge clk);
    #0.1;
    while ($urandom_range(
        99
    ) < 15) begin
      repeat (2) @(posedge clk);
      #0.1;
    end
  endtask

  task automatic send_scrub();
    logic [MSG_W-1:0] m = '0;
    m[`BOOK_MSG_KIND]  = `BOOK_KIND_SCRUB;
    m[`BOOK_MSG_HASH0] = 12'(scrub_next);
    if (scrub_next == 0) sweeps_started++;
    if (scrub_next == BUCKETS - 1) sweeps_done++;
    scrub_next = (scrub_next + 1) % BUCKETS;
    scrubs++;
    send(m);
  endtask

  task automatic send_clear(input int group, input int opcode, input logic [63:0] id);
    logic [MSG_W-1:0] m = base_message(`BOOK_KIND_MESSAGE, group);
    int next_epoch = (tb_epoch[group] + 1) % EPOCHS;
    while (sweeps_done < left_sweep[group][next_epoch] + 1) send_scrub();
    left_sweep[group][tb_epoch[group]] = sweeps_started;
    tb_epoch[group] = next_epoch;
    clears++;
    m[`BOOK_MSG_EPOCH] = next_epoch[5:0];
    m[`BOOK_MSG_CLEAR] = 1'b1;
    m[`BOOK_MSG_OPCODE] = opcode[2:0];
    m[`BOOK_MSG_ID] = id;
    m[`BOOK_MSG_PRICE] = 100;
    m[`BOOK_MSG_QTY] = 5;
    m[`BOOK_MSG_HASH0] = 12'(bucket_of(0, id, group));
    m[`BOOK_MSG_HASH1] = 12'(bucket_of(1, id, group));
    send(m);
  endtask

  // Orders of one epoch, then 64 clears of their group with a sweep after
  // each, back to the first epoch. A record that the scrubber missed comes
  // back to life and turns the second round of adds into duplicates.
  task automatic epoch_wrap();
    int group = GROUPS - 1;
    for (int g = 0; g < GROUPS; g++) begin
      ceiling[g] = 16384;
      order_ceiling[g*COUNT_W+:COUNT_W] = COUNT_W'(16384);
    end
    for (int round = 0; round < 2; round++) begin
      send_clear(group, `BOOK_OPC_MARK, '0);
      for (int i = 0; i < 12; i++) begin
        logic [MSG_W-1:0] m = base_message(`BOOK_KIND_MESSAGE, group);
        m[`BOOK_MSG_OPCODE] = `BOOK_OPC_ADD;
        m[`BOOK_MSG_ID] = wide_pool[i];
        m[`BOOK_MSG_PRICE] = 100 + i;
        m[`BOOK_MSG_QTY] = 1 + i;
        m[`BOOK_MSG_HASH0] = 12'(bucket_of(0, wide_pool[i], group));
        m[`BOOK_MSG_HASH1] = 12'(bucket_of(1, wide_pool[i], group));
        send(m);
      end
      if (round == 0) begin
        for (int k = 0; k < EPOCHS - 1; k++) begin
          send_clear(group, `BOOK_OPC_MARK, '0);
          repeat (BUCKETS) send_scrub();
        end
      end
    end
  endtask

  task automatic set_ceilings();
    for (int g = 0; g < GROUPS; g++) begin
      ceiling[g] = ($urandom_range(99) < 70) ? 16384 : 2 + $urandom_range(30);
      order_ceiling[g*COUNT_W+:COUNT_W] = COUNT_W'(ceiling[g]);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("messages=%d", messages));
    void'($urandom(seed));

    // The hash model against the specification's example
    if (sized_bucket(0, 64'd1, 0, 12) != 'h25d || sized_bucket(0, 64'd1, 1, 12) != 'ha5d) begin
      $error("orders: hash model misses the specification's example");
      errors++;
    end

    rst = 1'b1;
    msg_valid = 1'b0;
    msg = '0;
    sweep_valid = 1'b0;
    sweep_addr = '0;
    for (int i = 0; i < MAX_ORDERS; i++) model_live[i] = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      model_epoch[g] = 0;
      model_dead[g] = 1'b0;
      model_count[g] = 0;
      tb_epoch[g] = 0;
      clear_count[g] = 0;
      for (int e = 0; e < EPOCHS; e++) left_sweep[g][e] = -10;
    end
    for (int i = 0; i < RING; i++) begin
      expect_lvl_valid[i] = 1'b0;
      expect_credit[i] = 0;
      expect_report_valid[i] = 1'b0;
      expect_counts_valid[i] = 1'b0;
    end
    make_pools();
    set_ceilings();
    for (int g = 0; g < GROUPS; g++) begin
      ceiling[g] = 16384;
      order_ceiling[g*COUNT_W+:COUNT_W] = COUNT_W'(16384);
    end

    // Reset, then the sweep of both banks
    repeat (3) @(posedge clk);
    #0.1 rst = 1'b0;
    for (int b = 0; b < BUCKETS; b++) begin
      sweep_valid = 1'b1;
      sweep_addr  = BUCKET_BITS'(b);
      @(posedge clk);
      #0.1;
    end
    sweep_valid = 1'b0;
    @(posedge clk);
    #0.1;

    for (int n = 0; n < messages; n++) begin
      logic [MSG_W-1:0] m;
      bit narrow;
      narrow = (n / PHASE_MESSAGES) % 2 == 0;
      if (n % PHASE_MESSAGES == 0) begin
        fill_pool(narrow);
        if (n > 0) set_ceilings();
      end
      m = next_message(narrow);
      if (cycle - last_start == 2 && m[`BOOK_MSG_KIND] != `BOOK_KIND_DEPTH &&
          m[`BOOK_MSG_KIND] != `BOOK_KIND_EVENT &&
          (m[`BOOK_MSG_HASH0] == last_bucket0 || m[`BOOK_MSG_HASH1] == last_bucket1))
        same_bucket_pairs++;
      last_start = cycle;
      last_bucket0 = m[`BOOK_MSG_HASH0];
      last_bucket1 = m[`BOOK_MSG_KIND] == `BOOK_KIND_SCRUB ? m[`BOOK_MSG_HASH0] :
          m[`BOOK_MSG_HASH1];
      send(m);
    end
    epoch_wrap();
    repeat (8) @(posedge clk);

    $display("orders: %0d messages, %0d entries and %0d reports checked, %0d scrubs, %0d clears",
             messages, checked_entries, checked_reports, scrubs, clears);
    $display(
        "orders: duplicate %0d, unknown %0d, over-execute %0d, full %0d (table %0d, ceiling %0d), dropped %0d",
        code_seen[`BOOK_CODE_DUPLICATE_ID], code_seen[`BOOK_CODE_UNKNOWN_ID],
        code_seen[`BOOK_CODE_OVER_EXECUTE], code_seen[`BOOK_CODE_ORDER_FULL], table_full_seen,
        ceiling_full_seen, code_seen[`BOOK_CODE_STALE]);
    $display("orders: stash peak %0d, reprices %0d, same-bucket pairs %0d, epoch wraps %0d",
             stash_peak, reprices, same_bucket_pairs, epoch_wraps);
    $display("orders: plain marks %0d, quiet modifies %0d, IDs live in two groups %0d",
             plain_marks, quiet_modifies, shared_ids);

    // The run must have reached every case it is meant to check
    if (stash_peak < STASH || table_full_seen == 0 || ceiling_full_seen == 0 ||
        code_seen[`BOOK_CODE_DUPLICATE_ID] == 0 || code_seen[`BOOK_CODE_UNKNOWN_ID] == 0 ||
        code_seen[`BOOK_CODE_OVER_EXECUTE] == 0 || code_seen[`BOOK_CODE_STALE] == 0 ||
        reprices == 0 || same_bucket_pairs < 100 || epoch_wraps == 0 || plain_marks == 0 ||
        quiet_modifies == 0 || shared_ids == 0) begin
      $error("orders: the run missed a case it must cover");
      errors++;
    end
    if (errors != 0) $fatal(1, "orders: FAILED with %0d errors", errors);
    $display("orders: PASSED");
    $finish;
  end

endmodule
