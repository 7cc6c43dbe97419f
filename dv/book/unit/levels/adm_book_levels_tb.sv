// Unit testbench of the level stage against a model of sorted leaves
`include "adm_book_defs.vh"

module adm_book_levels_tb;

  localparam GROUPS = 2;
  localparam LEAF_BITS = 5;
  localparam POOL = 1 << LEAF_BITS;
  localparam SIDES = GROUPS * `BOOK_ENTRIES;
  localparam CEIL_W = `BOOK_LEAF_COUNT_W;
  localparam int LIVE = `BOOK_STATE_LIVE;
  localparam int STALE = `BOOK_STATE_STALE;
  localparam int ADD = `BOOK_OP_ADD;
  localparam int NONE = `BOOK_OP_NONE;

  logic clk = 0;
  logic rst = 1;
  logic slot_phase;
  logic lvl_valid;
  logic [`BOOK_LVL_W-1:0] lvl;
  logic credit_return;
  logic [`BOOK_PREFETCH_W-1:0] alloc_count;
  logic [LEAF_BITS-1:0] alloc_head;
  logic alloc_pending;
  logic alloc_take;
  logic [`BOOK_GROUP_W-1:0] alloc_take_group;
  logic alloc_release_valid;
  logic [LEAF_BITS-1:0] alloc_release_leaf;
  logic [`BOOK_GROUP_W-1:0] alloc_release_group;
  logic alloc_clear_valid;
  logic [`BOOK_GROUP_W-1:0] alloc_clear_group;
  logic [GROUPS*CEIL_W-1:0] group_leaves;
  logic [GROUPS*CEIL_W-1:0] leaf_ceiling;
  logic top_valid;
  logic [`BOOK_GROUP_W-1:0] top_group;
  logic [`BOOK_ENTRY_W-1:0] top_entry;
  logic [`BOOK_SIDE_W-1:0] top_side_index;
  logic [`BOOK_PRICE_W-1:0] top_price;
  logic [`BOOK_QTY_W-1:0] top_qty;
  logic top_present;
  logic event_valid;
  logic [`BOOK_GROUP_W-1:0] event_group;
  logic [`BOOK_EVENT_W-1:0] event_kind;
  logic report_valid;
  logic [`BOOK_GROUP_W-1:0] report_group;
  logic [`BOOK_EPOCH_W-1:0] report_epoch;
  logic [`BOOK_CODE_W-1:0] report_code;
  logic depth_done;
  logic depth_found;
  logic [`BOOK_PRICE_W-1:0] depth_price;
  logic [`BOOK_LQTY_W-1:0] depth_qty;
  int owned_total;

  always #1 clk = !clk;

  // Slot phase as the ingress makes it, 0 in the reset cycle
  always @(posedge clk) begin
    if (rst) slot_phase <= 1'b0;
    else slot_phase <= !slot_phase;
  end

  adm_book_levels #(
      .GROUPS(GROUPS),
      .LEAF_BITS(LEAF_BITS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .slot_phase(slot_phase),
      .lvl_valid(lvl_valid),
      .lvl(lvl),
      .credit_return(credit_return),
      .alloc_count(alloc_count),
      .alloc_head(alloc_head),
      .alloc_pending(alloc_pending),
      .alloc_take(alloc_take),
      .alloc_take_group(alloc_take_group),
      .alloc_release_valid(alloc_release_valid),
      .alloc_release_leaf(alloc_release_leaf),
      .alloc_release_group(alloc_release_group),
      .alloc_clear_valid(alloc_clear_valid),
      .alloc_clear_group(alloc_clear_group),
      .group_leaves(group_leaves),
      .leaf_ceiling(leaf_ceiling),
      .top_valid(top_valid),
      .top_group(top_group),
      .top_entry(top_entry),
      .top_side_index(top_side_index),
      .top_price(top_price),
      .top_qty(top_qty),
      .top_present(top_present),
      .event_valid(event_valid),
      .event_group(event_group),
      .event_kind(event_kind),
      .report_valid(report_valid),
      .report_group(report_group),
      .report_epoch(report_epoch),
      .report_code(report_code),
      .depth_done(depth_done),
      .depth_found(depth_found),
      .depth_price(depth_price),
      .depth_qty(depth_qty)
  );

  adm_book_levels_alloc_stub #(
      .GROUPS(GROUPS),
      .LEAF_BITS(LEAF_BITS)
  ) u_alloc (
      .clk(clk),
      .rst(rst),
      .take(alloc_take),
      .take_group(alloc_take_group),
      .release_valid(alloc_release_valid),
      .release_leaf(alloc_release_leaf),
      .release_group(alloc_release_group),
      .clear_valid(alloc_clear_valid),
      .clear_group(alloc_clear_group),
      .queue_count(alloc_count),
      .queue_head(alloc_head),
      .pending(alloc_pending),
      .group_leaves(group_leaves),
      .owned_total(owned_total)
  );

  // -------------------------------------------------------------------------
  // Model: each book side as a list of leaves of sorted levels
  // -------------------------------------------------------------------------

  int m_nleaves[SIDES];
  int m_count[SIDES][16];
  int m_price[SIDES][16][16];
  longint m_qty[SIDES][16][16];
  int m_owned[GROUPS];
  int m_ceiling[GROUPS];
  bit m_dead[GROUPS];
  bit m_first = 1;

  // Counts of what the run covered
  int n_splits_half, n_splits_alone, n_frees, n_creates, n_full_pool, n_full_side, n_full_ceiling;
  int n_stale_reports, n_depth, n_clears, n_tops, n_checked_depth;

  typedef struct {
    int side;
    bit present;
    int price;
    int qty;
  } top_t;
  typedef struct {
    int group;
    int kind;
  } event_t;
  typedef struct {
    int group;
    int code;
    int epoch;
  } report_t;
  typedef struct {
    bit found;
    int price;
    longint qty;
  } depth_t;

  top_t exp_top[$];
  event_t exp_event[$];
  report_t exp_report[$];
  depth_t exp_depth[$];

  function automatic bit better(bit ask, int a, int b);
    return ask ? (a < b) : (a > b);
  endfunction

  function automatic int sat(longint q);
    return (q > 64'hffffff) ? 32'hffffff : int'(q);
  endfunction

  function automatic int pool_owned();
    int total = 0;
    for (int g = 0; g < GROUPS; g++) total += m_owned[g];
    return total;
  endfunction

  function automatic void best(int s, output bit present, output int price, output int qty);
    present = m_nleaves[s] != 0;
    price = present ? m_price[s][0][0] : 0;
    qty = present ? sat(m_qty[s][0][0]) : 0;
  endfunction

  // Leaf c of the spec's rule for an add at price p
  function automatic int choose_leaf(int s, int p);
    bit ask = s[0];
    int c = 0;
    for (int i = 0; i < m_nleaves[s]; i++) begin
      if (!better(ask, p, m_price[s][i][0])) c = i;
    end
    return c;
  endfunction

  function automatic void insert_leaf(int s, int at);
    for (int i = m_nleaves[s]; i > at; i--) begin
      m_count[s][i] = m_count[s][i-1];
      for (int j = 0; j < 16; j++) begin
        m_price[s][i][j] = m_price[s][i-1][j];
        m_qty[s][i][j]   = m_qty[s][i-1][j];
      end
    end
    m_nleaves[s]++;
  endfunction

  function automatic void remove_leaf(int s, int at);
    for (int i = at; i < m_nleaves[s] - 1; i++) begin
      m_count[s][i] = m_count[s][i+1];
      for (int j = 0; j < 16; j++) begin
        m_price[s][i][j] = m_price[s][i+1][j];
        m_qty[s][i][j]   = m_qty[s][i+1][j];
      end
    end
    m_nleaves[s]--;
  endfunction

  // Returns 1 on a capacity error
  function automatic bit model_add(int s, int p, int q);
    int g = s / `BOOK_ENTRIES;
    bit ask = s[0];
    int c, pos, n;
    int lp[$];
    longint lq[$];
    if (m_nleaves[s] == 0) begin
      if (pool_owned() == POOL) begin
        n_full_pool++;
        return 1;
      end
      if (m_owned[g] >= m_ceiling[g]) begin
        n_full_ceiling++;
        return 1;
      end
      m_nleaves[s] = 1;
      m_count[s][0] = 1;
      m_price[s][0][0] = p;
      m_qty[s][0][0] = q;
      m_owned[g]++;
      n_creates++;
      return 0;
    end
    c = choose_leaf(s, p);
    n = m_count[s][c];
    for (int j = 0; j < n; j++) begin
      if (m_price[s][c][j] == p) begin
        m_qty[s][c][j] += q;
        return 0;
      end
    end
    pos = 0;
    while (pos < n && better(ask, m_price[s][c][pos], p)) pos++;
    for (int j = 0; j < n; j++) begin
      lp.push_back(m_price[s][c][j]);
      lq.push_back(m_qty[s][c][j]);
    end
    lp.insert(pos, p);
    lq.insert(pos, q);
    if (n < 16) begin
      for (int j = 0; j <= n; j++) begin
        m_price[s][c][j] = lp[j];
        m_qty[s][c][j]   = lq[j];
      end
      m_count[s][c] = n + 1;
      return 0;
    end
    if (pool_owned() == POOL) begin
      n_full_pool++;
      return 1;
    end
    if (m_nleaves[s] == 16) begin
      n_full_side++;
      return 1;
    end
    if (m_owned[g] >= m_ceiling[g]) begin
      n_full_ceiling++;
      return 1;
    end
    insert_leaf(s, c + 1);
    m_owned[g]++;
    if (pos == 16) begin
      m_count[s][c+1] = 1;
      m_price[s][c+1][0] = p;
      m_qty[s][c+1][0] = q;
      n_splits_alone++;
    end else begin
      m_count[s][c]   = 8;
      m_count[s][c+1] = 9;
      for (int j = 0; j < 8; j++) begin
        m_price[s][c][j] = lp[j];
        m_qty[s][c][j]   = lq[j];
      end
      for (int j = 0; j < 9; j++) begin
        m_price[s][c+1][j] = lp[8+j];
        m_qty[s][c+1][j]   = lq[8+j];
      end
      n_splits_half++;
    end
    return 0;
  endfunction

  function automatic void model_sub(int s, int p, int q);
    int g = s / `BOOK_ENTRIES;
    for (int i = 0; i < m_nleaves[s]; i++) begin
      for (int j = 0; j < m_count[s][i]; j++) begin
        if (m_price[s][i][j] == p) begin
          m_qty[s][i][j] -= q;
          if (m_qty[s][i][j] < 0) $fatal(1, "tb: subtract below zero");
          if (m_qty[s][i][j] == 0) begin
            for (int k = j; k < m_count[s][i] - 1; k++) begin
              m_price[s][i][k] = m_price[s][i][k+1];
              m_qty[s][i][k]   = m_qty[s][i][k+1];
            end
            m_count[s][i]--;
            if (m_count[s][i] == 0) begin
              remove_leaf(s, i);
              m_owned[g]--;
              n_frees++;
            end
          end
          return;
        end
      end
    end
    $fatal(1, "tb: subtract of a missing level");
  endfunction

  function automatic int total_levels(int s);
    int t = 0;
    for (int i = 0; i < m_nleaves[s]; i++) t += m_count[s][i];
    return t;
  endfunction

  function automatic void level_at(int s, int k, output bit found, output int price,
                                   output longint qty);
    found = 0;
    price = 0;
    qty   = 0;
    for (int i = 0; i < m_nleaves[s]; i++) begin
      if (k < m_count[s][i]) begin
        found = 1;
        price = m_price[s][i][k];
        qty   = m_qty[s][i][k];
        return;
      end
      k -= m_count[s][i];
    end
  endfunction

  // Applies one entry to the model and queues what the stage must show
  function automatic void model_entry(logic [`BOOK_LVL_W-1:0] e);
    int op = e[`BOOK_LVL_OP];
    int g = e[`BOOK_LVL_GROUP];
    int s = e[`BOOK_LVL_SIDE_INDEX];
    int p = $signed(e[`BOOK_LVL_PRICE]);
    int q = e[`BOOK_LVL_QTY];
    bit ev = e[`BOOK_LVL_EVENT];
    int state = e[`BOOK_LVL_STATE];
    bit stale_event = ev && (state == `BOOK_STATE_STALE);
    bit live_event = ev && (state == `BOOK_STATE_LIVE);
    bit error = 0;
    bit old_present, new_present;
    int old_price, new_price, old_qty, new_qty;

    if (e[`BOOK_LVL_CLEAR]) begin
      for (int i = 0; i < `BOOK_ENTRIES; i++) m_nleaves[g*`BOOK_ENTRIES+i] = 0;
      m_owned[g] = 0;
      m_dead[g]  = 0;
      exp_event.push_back('{g, `BOOK_EVENT_CLEAR});
      n_clears++;
    end

    if (op == `BOOK_OP_DEPTH) begin
      depth_t d;
      level_at(s, e[`BOOK_LVL_LEVEL], d.found, d.price, d.qty);
      exp_depth.push_back(d);
      n_depth++;
      return;
    end

    if (m_dead[g]) begin
      if (m_first && !stale_event) begin
        exp_report.push_back('{g, `BOOK_CODE_STALE, e[`BOOK_LVL_EPOCH]});
        n_stale_reports++;
      end
      m_first = e[`BOOK_LVL_LAST];
      return;
    end
    m_first = e[`BOOK_LVL_LAST];

    best(s, old_present, old_price, old_qty);
    if (op == `BOOK_OP_ADD) error = model_add(s, p, q);
    else if (op == `BOOK_OP_SUB) model_sub(s, p, q);
    best(s, new_present, new_price, new_qty);

    if (!error && (op != `BOOK_OP_NONE) && ((old_present != new_present) ||
                                            (new_present && (old_price != new_price ||
                                                             old_qty != new_qty)))) begin
      exp_top.push_back('{s, new_present, new_price, new_qty});
    end
    if (error) begin
      exp_report.push_back('{g, `BOOK_CODE_LEVEL_FULL, e[`BOOK_LVL_EPOCH]});
      exp_event.push_back('{g, `BOOK_EVENT_STALE});
      m_dead[g] = 1;
    end else if (stale_event) begin
      exp_event.push_back('{g, `BOOK_EVENT_STALE});
      m_dead[g] = 1;
    end else if (live_event) begin
      exp_event.push_back('{g, `BOOK_EVENT_LIVE});
    end
  endfunction

  // -------------------------------------------------------------------------
  // Driver
  // -------------------------------------------------------------------------

  logic [`BOOK_LVL_W-1:0] send_q[$];
  int credits;
  int push_percent = 100;
  int epoch_of[GROUPS];

  function automatic logic [`BOOK_LVL_W-1:0] make_entry(
      int op, int s, int price, int qty, bit clear = 0, bit ev = 0, int state = 0, bit last = 1);
    logic [`BOOK_LVL_W-1:0] e = '0;
    int g = s / `BOOK_ENTRIES;
    e[`BOOK_LVL_OP] = op;
    e[`BOOK_LVL_GROUP] = g;
    e[`BOOK_LVL_ENTRY] = s % `BOOK_ENTRIES;
    e[`BOOK_LVL_SIDE_INDEX] = s;
    e[`BOOK_LVL_PRICE] = price;
    if (op == `BOOK_OP_DEPTH) e[`BOOK_LVL_LEVEL] = qty;
    else e[`BOOK_LVL_QTY] = qty;
    e[`BOOK_LVL_CLEAR] = clear;
    e[`BOOK_LVL_EVENT] = ev;
    e[`BOOK_LVL_STATE] = state;
    e[`BOOK_LVL_LAST]  = last;
    e[`BOOK_LVL_EPOCH] = epoch_of[g];
    return e;
  endfunction

  function automatic void send(logic [`BOOK_LVL_W-1:0] e);
    model_entry(e);
    send_q.push_back(e);
  endfunction

  always @(negedge clk) begin
    lvl_valid <= 1'b0;
    if (!rst && credits > 0 && send_q.size() != 0 && ($urandom_range(99) < push_percent)) begin
      lvl_valid <= 1'b1;
      lvl <= send_q.pop_front();
      credits--;
    end
  end

  always @(posedge clk) begin
    if (!rst && credit_return) credits++;
    if (credits > `BOOK_LVL_FIFO_DEPTH) $error("tb: more credits returned than taken");
  end

  // Pop times, one credit return each, for the throughput cases
  int cycle = 0;
  bit timing = 0;
  int pop_cycles [$];

  always @(posedge clk) begin
    cycle++;
    if (!rst && timing && credit_return) pop_cycles.push_back(cycle);
  end

  // Reach of the cancel, read from the stage only to show the cases ran
  int n_replays, n_failed_behind;

  always @(posedge clk) begin
    if (!rst && dut.replay) n_replays++;
    if (!rst && dut.split_ahead && !dut.replay) n_failed_behind++;
  end

  // -------------------------------------------------------------------------
  // Monitors
  // -------------------------------------------------------------------------

  int errors = 0;

  always @(posedge clk) begin
    if (!rst && top_valid) begin
      top_t t;
      n_tops++;
      if (exp_top.size() == 0) begin
        $error("tb: unexpected top write side %0d", top_side_index);
        errors++;
      end else begin
        t = exp_top.pop_front();
        if (top_side_index != t.side || top_present != t.present || $signed(
                top_price
            ) != t.price || top_qty != t.qty || top_group != t.side / `BOOK_ENTRIES ||
                top_entry != t.side % `BOOK_ENTRIES) begin
          $error(
              "tb: top write side %0d present %0d price %0d qty %0d, expected side %0d %0d %0d %0d",
              top_side_index, top_present, $signed(top_price), top_qty, t.side, t.present, t.price,
              t.qty);
          errors++;
        end
      end
    end
    if (!rst && event_valid) begin
      event_t v;
      if (exp_event.size() == 0) begin
        $error("tb: unexpected event kind %0d group %0d", event_kind, event_group);
        errors++;
      end else begin
        v = exp_event.pop_front();
        if (event_group != v.group || event_kind != v.kind) begin
          $error("tb: event group %0d kind %0d, expected %0d %0d", event_group, event_kind,
                 v.group, v.kind);
          errors++;
        end
      end
    end
    if (!rst && report_valid) begin
      report_t r;
      if (exp_report.size() == 0) begin
        $error("tb: unexpected report code %0d group %0d", report_code, report_group);
        errors++;
      end else begin
        r = exp_report.pop_front();
        if (report_group != r.group || report_code != r.code || report_epoch != r.epoch) begin
          $error("tb: report group %0d code %0d epoch %0d, expected %0d %0d %0d", report_group,
                 report_code, report_epoch, r.group, r.code, r.epoch);
          errors++;
        end
      end
    end
    if (!rst && depth_done) begin
      depth_t d;
      n_checked_depth++;
      if (exp_depth.size() == 0) begin
        $error("tb: unexpected depth result");
        errors++;
      end else begin
        d = exp_depth.pop_front();
        if (depth_found != d.found || $signed(depth_price) != d.price || depth_qty != d.qty) begin
          $error("tb: depth found %0d price %0d qty %0d, expected %0d %0d %0d", depth_found,
                 $signed(depth_price), depth_qty, d.found, d.price, d.qty);
          errors++;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus
  // -------------------------------------------------------------------------

  // Waits until every entry has gone through and every result was seen
  task automatic drain();
    int idle = 0;
    int waited = 0;
    while (idle < 20) begin
      @(posedge clk);
      waited++;
      if (send_q.size() == 0 && credits == `BOOK_LVL_FIFO_DEPTH && exp_top.size() == 0 &&
          exp_event.size() == 0 && exp_report.size() == 0 && exp_depth.size() == 0)
        idle++;
      else idle = 0;
      if (waited > 200000) begin
        $error(
            "tb: no progress, %0d entries unsent, %0d tops, %0d events, %0d reports, %0d depths",
            send_q.size(), exp_top.size(), exp_event.size(), exp_report.size(), exp_depth.size());
        $fatal(1);
      end
    end
  endtask

  // Compares the model's pool with the allocator's after a drain
  task automatic check_pool();
    if (owned_total != pool_owned()) begin
      $error("tb: %0d leaves owned, model has %0d", owned_total, pool_owned());
      errors++;
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (group_leaves[g*CEIL_W+:CEIL_W] != m_owned[g]) begin
        $error("tb: group %0d owns %0d leaves, model has %0d", g, group_leaves[g*CEIL_W+:CEIL_W],
               m_owned[g]);
        errors++;
      end
    end
  endtask

  // Depth read of every level of a side, and one past the end
  task automatic read_side(int s);
    int t = total_levels(s);
    for (int k = 0; k <= t && k < 256; k++) send(make_entry(`BOOK_OP_DEPTH, s, 0, k));
  endtask

  task automatic read_all();
    for (int s = 0; s < SIDES; s++) if (m_nleaves[s] != 0 || $urandom_range(9) == 0) read_side(s);
  endtask

  // A random existing level of a side, or 0 when the side is empty
  function automatic bit pick_level(int s, output int price, output longint qty);
    int t = total_levels(s);
    bit found;
    if (t == 0 || m_dead[s/`BOOK_ENTRIES]) return 0;
    level_at(s, $urandom_range(t - 1), found, price, qty);
    return found;
  endfunction

  function automatic int random_qty();
    int pick = $urandom_range(19);
    case (pick)
      0: return 24'hffffff;
      1, 2: return $urandom_range(24'hffffff, 1);
      default: return $urandom_range(500, 1);
    endcase
  endfunction

  // Random adds, subtracts and price-changing modifies on a set of sides
  task automatic random_ops(int count, int sides[$], int low, int high, int add_percent);
    for (int n = 0; n < count; n++) begin
      int s = sides[$urandom_range(sides.size()-1)];
      int kind = $urandom_range(99);
      int price;
      longint qty;
      if (kind < add_percent) begin
        send(make_entry(`BOOK_OP_ADD, s, $urandom_range(high - low) + low, random_qty()));
      end else if (kind < add_percent + 10 && pick_level(s, price, qty)) begin
        int new_price = $urandom_range(high - low) + low;
        longint part = (qty > 1000) ? 1000 : qty;
        if (new_price == price) new_price = price + 1;
        send(make_entry(`BOOK_OP_ADD, s, new_price, random_qty(), 0, 0, 0, 0));
        send(make_entry(`BOOK_OP_SUB, s, price, int'($urandom_range(int'(part), 1))));
      end else if (pick_level(s, price, qty)) begin
        int whole = $urandom_range(2);
        int limit = int'((qty > 1000) ? 1000 : qty);
        longint sub_qty = (whole == 0 || qty == 1) ? qty : longint'($urandom_range(limit - 1, 1));
        send(make_entry(`BOOK_OP_SUB, s, price, int'(sub_qty)));
      end else if ($urandom_range(3) == 0) begin
        send(make_entry(`BOOK_OP_DEPTH, s, 0, $urandom_range(40)));
      end
    end
  endtask

  // Every level of a side, best or worst first, one at a time
  task automatic build_side(int s, int levels, bit worst_first, int base);
    bit ask = s[0];
    for (int k = 0; k < levels; k++) begin
      int step = worst_first ? (levels - k) : k;
      send(make_entry(`BOOK_OP_ADD, s, ask ? base + step : base - step, $urandom_range(90, 10)));
    end
  endtask

  task automatic empty_side(int s);
    int price;
    longint qty;
    while (pick_level(s, price, qty)) send(make_entry(`BOOK_OP_SUB, s, price, int'(qty)));
  endtask

  task automatic clear_group(int g);
    epoch_of[g] = (epoch_of[g] + 1) % 64;
    send(make_entry(`BOOK_OP_NONE, g * `BOOK_ENTRIES, 0, 0, 1));
  endtask

  task automatic set_ceiling(int g, int value);
    m_ceiling[g] = value;
    leaf_ceiling[g*CEIL_W+:CEIL_W] = CEIL_W'(value);
  endtask

  // Every level of a side best first, two ticks apart, so that the leaves
  // fill in turn and a price between two levels is free
  task automatic build_spaced(int s, int levels, int base);
    for (int k = 0; k < levels; k++) begin
      send(make_entry(`BOOK_OP_ADD, s, s[0] ? base + 2 * k : base - 2 * k, $urandom_range(90, 10)));
    end
  endtask

  // An add at one of the side's prices
  function automatic logic [`BOOK_LVL_W-1:0] existing_add(int s);
    int price;
    longint qty;
    if (!pick_level(s, price, qty)) $fatal(1, "tb: no level to add to on side %0d", s);
    return make_entry(`BOOK_OP_ADD, s, price, $urandom_range(50, 1));
  endfunction

  // Sends the entries with the FIFO never empty and checks that the pops
  // took two cycles each, plus one slot for every split that the model
  // finds among them (each has an op behind it)
  task automatic timed_run(string name, logic [`BOOK_LVL_W-1:0] entries[$], int planned_splits);
    int span;
    int limit;
    int splits = n_splits_half + n_splits_alone;
    drain();
    push_percent = 100;
    pop_cycles.delete();
    timing = 1;
    foreach (entries[i]) send(entries[i]);
    splits = n_splits_half + n_splits_alone - splits;
    if (splits != planned_splits) begin
      $error("tb: %s: %0d splits, %0d planned", name, splits, planned_splits);
      errors++;
    end
    drain();
    timing = 0;
    if (pop_cycles.size() != entries.size()) begin
      $error("tb: %s: %0d pops for %0d entries", name, pop_cycles.size(), entries.size());
      errors++;
      return;
    end
    span  = pop_cycles[$] - pop_cycles[0];
    limit = 2 * (entries.size() - 1 + splits);
    $display(
        "tb: %s: %0d ops, %0d splits, %0d cycles from first to last pop (limit %0d), %.2f cycles per op",
        name, entries.size(), splits, span, limit, real'(span) / (entries.size() - 1));
    if (span > limit) begin
      $error("tb: %s: slots lost, %0d cycles where %0d were expected", name, span, limit);
      errors++;
    end
  endtask

  int seed;
  int sides_a[$];
  int sides_b[$];
  int sides_c[$];
  logic [`BOOK_LVL_W-1:0] batch[$];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    lvl_valid = 0;
    lvl = '0;
    credits = `BOOK_LVL_FIFO_DEPTH;
    for (int g = 0; g < GROUPS; g++) set_ceiling(g, POOL);
    repeat (5) @(posedge clk);
    rst <= 0;
    repeat (4) @(posedge clk);

    // Directed: a leaf fills in order, then splits both ways
    $display("tb: directed splits");
    build_side(0, 16, 0, 1000);
    send(make_entry(`BOOK_OP_ADD, 0, 900, 5));
    send(make_entry(`BOOK_OP_ADD, 0, 1007, 5));
    send(make_entry(`BOOK_OP_ADD, 0, 999, 7));
    send(make_entry(`BOOK_OP_ADD, 0, 1100, 3));
    drain();
    read_side(0);
    drain();
    empty_side(0);
    drain();
    check_pool();

    // Directed: the top level is repriced up and down, then removed
    $display("tb: directed modifies");
    build_side(3, 20, 1, 500);
    for (int k = 0; k < 12; k++) begin
      int price;
      longint qty;
      bit found;
      level_at(3, 0, found, price, qty);
      send(make_entry(`BOOK_OP_ADD, 3, price + ((k % 2) ? 3 : -1), 11, 0, 0, 0, 0));
      send(make_entry(`BOOK_OP_SUB, 3, price, 1));
    end
    drain();
    read_side(3);
    drain();

    // Random traffic on a few sides of both groups, same side back to back
    $display("tb: random traffic");
    sides_a = '{1, 2, 5, 44, 47};
    random_ops(1500, sides_a, 100, 260, 60);
    drain();
    check_pool();
    read_all();
    drain();
    sides_b = '{2};
    random_ops(800, sides_b, -200, 200, 55);
    drain();
    read_all();
    drain();
    check_pool();

    // A side at 16 leaves
    $display("tb: full side");
    clear_group(0);
    clear_group(1);
    drain();
    build_side(7, 170, 1, 0);
    drain();
    read_side(7);
    drain();
    random_ops(50, '{7, 8}, -50, 50, 60);
    drain();

    // The pool runs dry across groups
    $display("tb: empty pool");
    clear_group(0);
    drain();
    for (int k = 0; k < 6; k++) build_side(k, 40, 0, 3000);
    for (int k = 0; k < 6; k++) build_side(42 + k, 40, 0, 3000);
    drain();
    check_pool();
    random_ops(200, '{0, 1, 42, 43}, 2900, 3100, 50);
    drain();
    check_pool();

    // The leaf ceiling of one group
    $display("tb: leaf ceiling");
    clear_group(0);
    clear_group(1);
    drain();
    set_ceiling(1, 5);
    for (int k = 0; k < 4; k++) build_side(42 + 2 * k, 30, $urandom_range(1), 100);
    build_side(10, 60, 0, 100);
    drain();
    check_pool();
    clear_group(1);
    drain();
    set_ceiling(1, POOL);

    // Clears, events and stale entries in random traffic
    $display("tb: clears and events");
    for (int round = 0; round < 30; round++) begin
      int pick;
      random_ops(60, '{0, 1, 2, 43, 44}, 0, 120, 65);
      pick = $urandom_range(4);
      case (pick)
        0: clear_group($urandom_range(GROUPS - 1));
        1: send(make_entry(NONE, 42 * $urandom_range(GROUPS - 1), 0, 0, 0, 1, STALE));
        2: send(make_entry(NONE, 42 * $urandom_range(GROUPS - 1), 0, 0, 0, 1, LIVE));
        default: ;
      endcase
      if ($urandom_range(3) == 0) begin
        automatic int g = $urandom_range(GROUPS - 1);
        epoch_of[g] = (epoch_of[g] + 1) % 64;
        send(make_entry(ADD, 42 * g + 1, 50, 7, 1, 1, LIVE));
      end
      push_percent = $urandom_range(100, 30);
    end
    drain();
    check_pool();
    read_all();
    drain();

    // Adds to existing levels of full leaves on eight book sides in turn.
    // Each may split, and none may hold the slot behind it.
    $display("tb: full leaves, existing levels");
    clear_group(0);
    clear_group(1);
    drain();
    for (int g = 0; g < GROUPS; g++) set_ceiling(g, POOL);
    sides_c = '{10, 11, 12, 13, 14, 15, 16, 17};
    foreach (sides_c[i]) build_spaced(sides_c[i], 32, 5000);
    drain();
    check_pool();
    batch.delete();
    for (int n = 0; n < 96; n++) batch.push_back(existing_add(sides_c[n%8]));
    timed_run("existing levels", batch, 0);

    // The same with one split on every side, half of them followed by a
    // depth read. Levels are only added, so every price picked stays.
    $display("tb: full leaves, splits mixed in");
    batch.delete();
    for (int n = 0; n < 96; n++) begin
      automatic int s = sides_c[n%8];
      automatic int j = (n - 4) / 9;
      automatic logic [`BOOK_LVL_W-1:0] e;
      if (n >= 4 && n < 76 && (n - 4) % 9 == 0) begin
        automatic int gap = (j % 2 == 0) ? 7 : 31;
        e = make_entry(`BOOK_OP_ADD, s, s[0] ? 5000 + gap : 5000 - gap, 9);
      end else if (n >= 5 && n < 77 && (n - 5) % 9 == 0 && j % 2 == 1) begin
        e = make_entry(`BOOK_OP_DEPTH, s, 0, $urandom_range(33));
      end else begin
        e = existing_add(s);
      end
      batch.push_back(e);
    end
    timed_run("splits mixed in", batch, 8);
    read_all();
    drain();
    check_pool();

    // A split that fails on the leaf ceiling with an op behind it, then a
    // split with the dead group's entries behind it, each reported once
    $display("tb: dead group behind a split");
    build_spaced(50, 16, 800);
    build_spaced(20, 16, 800);
    drain();
    set_ceiling(1, 1);
    send(make_entry(ADD, 50, 793, 5));
    send(make_entry(ADD, 51, 900, 5));
    send(existing_add(10));
    send(make_entry(ADD, 20, 769, 5));
    send(make_entry(ADD, 52, 700, 3, 0, 0, 0, 0));
    send(make_entry(`BOOK_OP_SUB, 52, 700, 3));
    send(make_entry(ADD, 20, 793, 4));
    send(make_entry(NONE, 53, 0, 0));
    send(make_entry(`BOOK_OP_DEPTH, 20, 0, 15));
    drain();
    read_side(20);
    clear_group(1);
    drain();
    set_ceiling(1, POOL);
    check_pool();

    // Creates back to back on empty book sides while the queue refills
    // slowly. An add must wait for leaves still to come, so LEVEL_FULL
    // comes only once the pool is owned.
    $display("tb: slow leaf supply");
    clear_group(0);
    clear_group(1);
    drain();
    u_alloc.refill_percent = 8;
    begin
      automatic int full_before = n_full_pool;
      for (int k = 0; k < 36; k++) begin
        send(make_entry(ADD, (k % 2) ? 42 + k / 2 : k / 2, 300 + k, 5));
      end
      drain();
      if (n_full_pool - full_before != 2) begin
        $error("tb: %0d adds found the pool full, 2 were planned", n_full_pool - full_before);
        errors++;
      end
    end
    check_pool();
    u_alloc.refill_percent = 100;
    clear_group(0);
    clear_group(1);
    drain();

    // Splits with an op behind each while the queue refills slowly, so
    // that replayed adds meet a short queue
    for (int k = 0; k < 6; k++) build_spaced(20 + k, 16, 600);
    drain();
    u_alloc.refill_percent = 8;
    for (int k = 0; k < 12; k++) begin
      automatic int s = 20 + k % 6;
      send(make_entry(ADD, s, s[0] ? 600 + 2 * k + 1 : 600 - 2 * k - 1, 3));
      send(existing_add(20 + (k + 3) % 6));
    end
    drain();
    check_pool();
    u_alloc.refill_percent = 100;
    read_all();
    clear_group(0);
    drain();

    $display("tb: creates %0d, half splits %0d, alone splits %0d, frees %0d", n_creates,
             n_splits_half, n_splits_alone, n_frees);
    $display("tb: full pool %0d, full side %0d, ceiling %0d, stale reports %0d, clears %0d",
             n_full_pool, n_full_side, n_full_ceiling, n_stale_reports, n_clears);
    $display("tb: top writes %0d, depth reads %0d", n_tops, n_checked_depth);
    $display("tb: replays %0d, failed splits with an op behind %0d", n_replays, n_failed_behind);
    if (errors != 0 || n_splits_half == 0 || n_splits_alone == 0 || n_frees == 0 ||
        n_full_pool == 0 || n_full_side == 0 || n_full_ceiling == 0 || n_replays == 0 ||
        n_failed_behind == 0) begin
      $error("tb: FAILED, %0d mismatches", errors);
      $fatal(1);
    end
    $display("tb: PASSED");
    $finish;
  end

endmodule
