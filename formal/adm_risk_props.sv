// Risk gate properties at two groups and four slots, as immediate assertions for SymbiYosys
`include "adm_risk_defs.vh"

// The reservation step assumes the stage helpers, which a task of their own proves
`ifdef ASSUME_STAGES
`define STAGE_CHECK assume
`else
`define STAGE_CHECK assert
`endif


module adm_risk_props #(
    parameter GROUPS = 2,
    parameter SLOTS  = 4
) (
    input logic clk,
    input logic rst_in,
    input logic s_axis_order_tvalid,
    input logic [`RISK_ORDER_DATA_W-1:0] s_axis_order_tdata,
    input logic m_axis_order_tready,
    input logic m_axis_reject_tready,
    input logic s_axis_exec_tvalid,
    input logic [`RISK_EXEC_DATA_W-1:0] s_axis_exec_tdata,
    input logic m_axis_exec_tready,
    input logic kill_in,
    input logic [2:0] watch_pick,
    input logic [3:0] watch_leg
);

  localparam SLOT_W = $clog2(SLOTS);
  localparam ENTRIES = GROUPS * `RISK_EXPIRATIONS;
  localparam STAGES = 5;
  localparam HISTORY = 4;
  localparam FULL_W = `RISK_REC_W + 1;
  localparam IN_USE = `RISK_REC_W;
  localparam DEPTH = `RISK_FIFO_DEPTH;
  localparam COUNT_W = $clog2(DEPTH + 1) + 1;
  localparam CMP_W = `RISK_CMP_W;
  localparam OPEN_W = `RISK_OPEN_W;
  localparam POS_W = `RISK_POS_W;
  localparam QTY_W = `RISK_QTY_W;

  // Reset in the first cycle, free afterwards
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  wire rst = first || rst_in;

  wire s_axis_order_tready;
  wire m_axis_order_tvalid;
  wire [`RISK_ORDER_DATA_W-1:0] m_axis_order_tdata;
  wire m_axis_reject_tvalid;
  wire [`RISK_REJECT_DATA_W-1:0] m_axis_reject_tdata;
  wire s_axis_exec_tready;
  wire m_axis_exec_tvalid;
  wire [`RISK_EXEC_DATA_W-1:0] m_axis_exec_tdata;
  wire s_axis_ref_tready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [`RISK_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;

  // The register block and the reference feed are free models, so their
  // ports are tied off
  adm_risk_top #(
      .GROUPS(GROUPS),
      .SLOTS (SLOTS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axis_order_tvalid(s_axis_order_tvalid),
      .s_axis_order_tready(s_axis_order_tready),
      .s_axis_order_tdata(s_axis_order_tdata),
      .m_axis_order_tvalid(m_axis_order_tvalid),
      .m_axis_order_tready(m_axis_order_tready),
      .m_axis_order_tdata(m_axis_order_tdata),
      .m_axis_reject_tvalid(m_axis_reject_tvalid),
      .m_axis_reject_tready(m_axis_reject_tready),
      .m_axis_reject_tdata(m_axis_reject_tdata),
      .s_axis_exec_tvalid(s_axis_exec_tvalid),
      .s_axis_exec_tready(s_axis_exec_tready),
      .s_axis_exec_tdata(s_axis_exec_tdata),
      .m_axis_exec_tvalid(m_axis_exec_tvalid),
      .m_axis_exec_tready(m_axis_exec_tready),
      .m_axis_exec_tdata(m_axis_exec_tdata),
      .s_axis_ref_tvalid(1'b0),
      .s_axis_ref_tready(s_axis_ref_tready),
      .s_axis_ref_tdata('0),
      .s_axis_ref_tlast(1'b0),
      .s_axis_ref_tdest('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b0),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b0),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .kill_in(kill_in),
      .irq(irq)
  );

  // Legs of an instrument, worked out from the numbering: outrights 0 to 5,
  // then the spreads (i, j) with i < j in order
  typedef struct packed {
    logic two;
    logic [`RISK_EXP_W-1:0] front;
    logic [`RISK_EXP_W-1:0] back;
  } legs_t;

  function automatic legs_t instrument_legs(input logic [`RISK_INSTR_W-1:0] instr);
    int spread;
    instrument_legs = '0;
    instrument_legs.front = instr[`RISK_EXP_W-1:0];
    spread = `RISK_EXPIRATIONS;
    for (int i = 0; i < `RISK_EXPIRATIONS; i++) begin
      for (int j = i + 1; j < `RISK_EXPIRATIONS; j++) begin
        if (int'(instr) == spread) begin
          instrument_legs.two   = 1'b1;
          instrument_legs.front = `RISK_EXP_W'(i);
          instrument_legs.back  = `RISK_EXP_W'(j);
        end
        spread++;
      end
    end
  endfunction

  // Transactions accepted at the last five edges, newest first
  wire order_take = s_axis_order_tvalid && s_axis_order_tready;
  wire exec_take = s_axis_exec_tvalid && s_axis_exec_tready;
  wire adjust_take = dut.adj_accept;

  logic [STAGES-1:0] stage_valid;
  logic [`RISK_KIND_W-1:0] stage_kind[STAGES];
  logic [`RISK_ORDER_DATA_W-1:0] stage_beat[STAGES];

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], order_take || exec_take || adjust_take};
    end
    stage_kind[0] <= adjust_take ? `RISK_KIND_ADJUST : order_take ? `RISK_KIND_ORDER :
        `RISK_KIND_EXEC;
    stage_beat[0] <= order_take ? s_axis_order_tdata :
        {{(`RISK_ORDER_DATA_W - `RISK_EXEC_DATA_W) {1'b0}}, s_axis_exec_tdata};
    for (int k = 1; k < STAGES; k++) begin
      stage_kind[k] <= stage_kind[k-1];
      stage_beat[k] <= stage_beat[k-1];
    end
  end

  // The transaction whose decision is in the decision register and whose
  // record is in the slot write register
  wire [`RISK_ORDER_DATA_W-1:0] beat = stage_beat[STAGES-1];
  wire is_order = stage_valid[STAGES-1] && (stage_kind[STAGES-1] == `RISK_KIND_ORDER);
  wire is_exec = stage_valid[STAGES-1] && (stage_kind[STAGES-1] == `RISK_KIND_EXEC);

  wire [`RISK_OP_W-1:0] op = beat[`RISK_ORDER_OP];
  wire [`RISK_EXEC_W-1:0] exec_type = beat[`RISK_EXEC_TYPE];
  wire exec_done = beat[`RISK_EXEC_DONE];
  wire [`RISK_GROUP_FIELD_W-1:0] group = is_order ? beat[`RISK_ORDER_GROUP] : beat[`RISK_EXEC_GROUP];
  wire [`RISK_INSTR_W-1:0] instr = beat[`RISK_ORDER_INSTR];
  wire side = beat[`RISK_ORDER_SIDE];
  wire [`RISK_SLOT_FIELD_W-1:0] slot_field = is_order ? beat[`RISK_ORDER_SLOT] :
      beat[`RISK_EXEC_SLOT];
  wire [SLOT_W-1:0] slot = slot_field[SLOT_W-1:0];
  wire [QTY_W-1:0] order_qty = beat[`RISK_ORDER_QTY];

  wire in_range = (int'(group) < GROUPS) && (instr <= `RISK_INSTR_MAX) &&
      (int'(slot_field) < SLOTS);
  wire order_checked = is_order && ((op == `RISK_OP_NEW) || (op == `RISK_OP_REPLACE)) &&
      in_range && (order_qty != '0);
  wire passed = dut.dec_valid && (dut.dec_port == 2'd0);
  wire order_new = order_checked && (op == `RISK_OP_NEW);
  wire order_replace = order_checked && (op == `RISK_OP_REPLACE);
  wire report = is_exec && in_range;

  // The transaction in decide
  wire [`RISK_ORDER_DATA_W-1:0] decide_beat = stage_beat[STAGES-2];
  wire decide_order = stage_valid[STAGES-2] && (stage_kind[STAGES-2] == `RISK_KIND_ORDER);
  wire decide_exec = stage_valid[STAGES-2] && (stage_kind[STAGES-2] == `RISK_KIND_EXEC);
  wire decide_adjust = stage_valid[STAGES-2] && (stage_kind[STAGES-2] == `RISK_KIND_ADJUST);
  wire [`RISK_OP_W-1:0] decide_op = decide_beat[`RISK_ORDER_OP];
  wire [`RISK_GROUP_FIELD_W-1:0] decide_group = decide_order ? decide_beat[`RISK_ORDER_GROUP] :
      decide_beat[`RISK_EXEC_GROUP];
  wire [`RISK_SLOT_FIELD_W-1:0] decide_slot_field = decide_order ?
      decide_beat[`RISK_ORDER_SLOT] : decide_beat[`RISK_EXEC_SLOT];
  wire [SLOT_W-1:0] decide_slot = decide_slot_field[SLOT_W-1:0];
  wire decide_in_range = (int'(decide_group) < GROUPS) &&
      (decide_beat[`RISK_ORDER_INSTR] <= `RISK_INSTR_MAX) && (int'(decide_slot_field) < SLOTS);
  wire decide_checked = decide_order && decide_in_range &&
      ((decide_op == `RISK_OP_NEW) || (decide_op == `RISK_OP_REPLACE)) &&
      (decide_beat[`RISK_ORDER_QTY] != '0);
  wire decide_report = decide_exec && decide_in_range;

`ifdef SLOT_TABLE
  // Records as the decide stage wrote them, and as they stand after the
  // write register
  logic [FULL_W-1:0] table_reg[SLOTS];
  logic [FULL_W-1:0] record[SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst) begin
        table_reg[s] <= '0;
      end else if (dut.u_slots.write_en_reg && (dut.u_slots.write_slot_reg == SLOT_W'(s))) begin
        table_reg[s] <= dut.u_slots.write_record_reg;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      record[s] = table_reg[s];
      if (dut.u_slots.write_en_reg && (dut.u_slots.write_slot_reg == SLOT_W'(s))) begin
        record[s] = dut.u_slots.write_record_reg;
      end
    end
  end

  function automatic logic [QTY_W-1:0] reservation(input logic [FULL_W-1:0] rec);
    logic [QTY_W-1:0] leaves;
    logic [QTY_W-1:0] pending_qty;
    leaves = rec[`RISK_REC_LEAVES];
    pending_qty = rec[`RISK_REC_PENDING_QTY];
    if (!rec[IN_USE] || rec[`RISK_REC_CLOSING]) begin
      reservation = '0;
    end else if (rec[`RISK_REC_PEND] && (pending_qty > leaves)) begin
      reservation = pending_qty;
    end else begin
      reservation = leaves;
    end
  endfunction

  function automatic logic [`RISK_SLOT_W-1:0] record_state(input logic [FULL_W-1:0] rec);
    if (!rec[IN_USE]) begin
      record_state = `RISK_SLOT_FREE;
    end else if (rec[`RISK_REC_CLOSING]) begin
      record_state = `RISK_SLOT_CLOSING;
    end else begin
      record_state = `RISK_SLOT_OPEN;
    end
  endfunction

  // Slot write of the transaction at the end of the pipe
  wire write_en = dut.u_slots.write_en_reg;
  wire [SLOT_W-1:0] write_slot = dut.u_slots.write_slot_reg;
  wire [FULL_W-1:0] new_record = dut.u_slots.write_record_reg;
  wire [FULL_W-1:0] old_record = table_reg[write_slot];
  wire [`RISK_SLOT_W-1:0] state_before = record_state(old_record);
  wire [`RISK_SLOT_W-1:0] state_after = record_state(new_record);
  wire fits = old_record[IN_USE] && (old_record[`RISK_REC_GROUP] == group) &&
      (old_record[`RISK_REC_INSTR] == instr) && (old_record[`RISK_REC_SIDE] == side);
  wire answer = (exec_type == `RISK_EXEC_REPLACED) || (exec_type == `RISK_EXEC_REJECTED);
  wire ending = (exec_type == `RISK_EXEC_OUT) || ((exec_type == `RISK_EXEC_FILL) && exec_done);

`endif

  // Output FIFO occupancy and the transactions in flight to each FIFO
  wire order_write = dut.dec_valid && (dut.dec_port == 2'd0);
  wire reject_write = dut.dec_valid && (dut.dec_port == 2'd1);
  wire exec_write = dut.dec_valid && (dut.dec_port == 2'd2);

  logic [COUNT_W-1:0] order_count_reg;
  logic [COUNT_W-1:0] reject_count_reg;
  logic [COUNT_W-1:0] exec_count_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      order_count_reg  <= '0;
      reject_count_reg <= '0;
      exec_count_reg   <= '0;
    end else begin
      order_count_reg  <= order_count_reg + COUNT_W'(order_write) - COUNT_W'(dut.order_pop);
      reject_count_reg <= reject_count_reg + COUNT_W'(reject_write) - COUNT_W'(dut.reject_pop);
      exec_count_reg   <= exec_count_reg + COUNT_W'(exec_write) - COUNT_W'(dut.exec_pop);
    end
  end

  logic [COUNT_W-1:0] orders_in_flight;
  logic [COUNT_W-1:0] reports_in_flight;

  always_comb begin
    orders_in_flight  = '0;
    reports_in_flight = '0;
    for (int k = 0; k < STAGES; k++) begin
      if (stage_valid[k] && (stage_kind[k] == `RISK_KIND_ORDER)) begin
        orders_in_flight = orders_in_flight + 1'b1;
      end
      if (stage_valid[k] && (stage_kind[k] == `RISK_KIND_EXEC)) begin
        reports_in_flight = reports_in_flight + 1'b1;
      end
    end
  end

`ifdef CHECK_CREDITS
  localparam [COUNT_W-1:0] LIMIT = DEPTH;

  always_comb begin
    if (rst) begin
      assert (!order_take && !exec_take && !adjust_take);
    end else begin
      assert (2'(order_take) + 2'(exec_take) + 2'(adjust_take) <= 2'd1);
      assert (COUNT_W'(dut.u_intake.order_credit_reg) + orders_in_flight + order_count_reg == LIMIT);
      assert (COUNT_W'(dut.u_intake.reject_credit_reg) + orders_in_flight + reject_count_reg ==
              LIMIT);
      assert (COUNT_W'(dut.u_intake.exec_credit_reg) + reports_in_flight + exec_count_reg == LIMIT);
      assert (COUNT_W'(dut.u_egress.u_order_fifo.count_reg) == order_count_reg);
      assert (COUNT_W'(dut.u_egress.u_reject_fifo.count_reg) == reject_count_reg);
      assert (COUNT_W'(dut.u_egress.u_exec_fifo.count_reg) == exec_count_reg);
      assert (!(order_write && dut.u_egress.order_full));
      assert (!(reject_write && dut.u_egress.reject_full));
      assert (!(exec_write && dut.u_egress.exec_full));
    end
  end
`endif

`ifdef CHECK_DELIVERY
  // Every order and report reaches one FIFO five edges after its
  // acceptance, and nothing else does
  always_comb begin
    if (!rst) begin
      assert (dut.dec_valid == (is_order || is_exec));
      if (is_order) begin
        assert (dut.dec_port != 2'd2);
      end
      if (is_order && (dut.dec_port == 2'd0)) begin
        assert (dut.dec_data == beat);
      end
      if (is_order && (dut.dec_port == 2'd1)) begin
        assert (dut.dec_data[`RISK_REJECT_TAG] == beat[`RISK_ORDER_TAG]);
        assert (dut.dec_data[`RISK_REJECT_SLOT] == beat[`RISK_ORDER_SLOT]);
        assert (dut.dec_data[`RISK_REJECT_OP] == beat[`RISK_ORDER_OP]);
        assert (dut.dec_data[`RISK_REJECT_GROUP] == beat[`RISK_ORDER_GROUP]);
        assert (dut.dec_data[`RISK_REJECT_REASON] != `RISK_REASON_NONE);
        assert (dut.dec_data[43:42] == '0 && dut.dec_data[47] == 1'b0 &&
                dut.dec_data[55:52] == '0 && dut.dec_data[63:61] == '0);
      end
      if (is_exec) begin
        assert (dut.dec_port == 2'd2);
        assert (dut.dec_data[`RISK_EXEC_DATA_W-1:32] == beat[`RISK_EXEC_DATA_W-1:32]);
        assert (dut.dec_data[26:0] == beat[26:0]);
      end
    end
  end
`endif

`ifdef CHECK_FIFO_ORDER
  logic [ DEPTH*`RISK_ORDER_DATA_W-1:0] order_words;
  logic [DEPTH*`RISK_REJECT_DATA_W-1:0] reject_words;
  logic [  DEPTH*`RISK_EXEC_DATA_W-1:0] exec_words;

  genvar word;
  generate
    for (word = 0; word < DEPTH; word++) begin : g_word
      assign order_words[word*`RISK_ORDER_DATA_W+:`RISK_ORDER_DATA_W] =
          dut.u_egress.u_order_fifo.mem_reg[word];
      assign reject_words[word*`RISK_REJECT_DATA_W+:`RISK_REJECT_DATA_W] =
          dut.u_egress.u_reject_fifo.mem_reg[word];
      assign exec_words[word*`RISK_EXEC_DATA_W+:`RISK_EXEC_DATA_W] =
          dut.u_egress.u_exec_fifo.mem_reg[word];
    end
  endgenerate

  adm_risk_fifo_props #(
      .WIDTH(`RISK_ORDER_DATA_W),
      .DEPTH(DEPTH)
  ) u_order_watch (
      .clk(clk),
      .rst(rst),
      .pick(watch_pick[0]),
      .wr_en(order_write),
      .wr_data(dut.dec_data),
      .full(dut.u_egress.order_full),
      .rd_valid(m_axis_order_tvalid),
      .rd_ready(m_axis_order_tready),
      .rd_data(m_axis_order_tdata),
      .fifo_count(dut.u_egress.u_order_fifo.count_reg),
      .fifo_rd_ptr(dut.u_egress.u_order_fifo.rd_ptr_reg),
      .fifo_wr_ptr(dut.u_egress.u_order_fifo.wr_ptr_reg),
      .fifo_words(order_words)
  );

  adm_risk_fifo_props #(
      .WIDTH(`RISK_REJECT_DATA_W),
      .DEPTH(DEPTH)
  ) u_reject_watch (
      .clk(clk),
      .rst(rst),
      .pick(watch_pick[1]),
      .wr_en(reject_write),
      .wr_data(dut.dec_data[`RISK_REJECT_DATA_W-1:0]),
      .full(dut.u_egress.reject_full),
      .rd_valid(m_axis_reject_tvalid),
      .rd_ready(m_axis_reject_tready),
      .rd_data(m_axis_reject_tdata),
      .fifo_count(dut.u_egress.u_reject_fifo.count_reg),
      .fifo_rd_ptr(dut.u_egress.u_reject_fifo.rd_ptr_reg),
      .fifo_wr_ptr(dut.u_egress.u_reject_fifo.wr_ptr_reg),
      .fifo_words(reject_words)
  );

  adm_risk_fifo_props #(
      .WIDTH(`RISK_EXEC_DATA_W),
      .DEPTH(DEPTH)
  ) u_exec_watch (
      .clk(clk),
      .rst(rst),
      .pick(watch_pick[2]),
      .wr_en(exec_write),
      .wr_data(dut.dec_data[`RISK_EXEC_DATA_W-1:0]),
      .full(dut.u_egress.exec_full),
      .rd_valid(m_axis_exec_tvalid),
      .rd_ready(m_axis_exec_tready),
      .rd_data(m_axis_exec_tdata),
      .fifo_count(dut.u_egress.u_exec_fifo.count_reg),
      .fifo_rd_ptr(dut.u_egress.u_exec_fifo.rd_ptr_reg),
      .fifo_wr_ptr(dut.u_egress.u_exec_fifo.wr_ptr_reg),
      .fifo_words(exec_words)
  );
`endif

`ifdef CHECK_OWNERSHIP
  // A slot opens only by a NEW, closes only from a pending replace, and
  // leaves CLOSING only on the answer
  always_comb begin
    if (!rst) begin
      assert (write_en == (stage_valid[STAGES-1] && (report || ((order_new || order_replace) &&
                                                                passed))));
      if (write_en) begin
        assert (write_slot == slot);
        if (new_record[`RISK_REC_CLOSING]) begin
          assert (new_record[IN_USE] && new_record[`RISK_REC_PEND]);
        end
        if (order_new) begin
          assert (state_before == `RISK_SLOT_FREE);
          assert (state_after == `RISK_SLOT_OPEN && !new_record[`RISK_REC_PEND]);
          assert (new_record[`RISK_REC_GROUP] == group && new_record[`RISK_REC_INSTR] == instr &&
                  new_record[`RISK_REC_SIDE] == side);
        end
        if (order_replace) begin
          assert (state_before == `RISK_SLOT_OPEN && fits && !old_record[`RISK_REC_PEND]);
          assert (state_after == `RISK_SLOT_OPEN && new_record[`RISK_REC_PEND]);
        end
        if (state_before == `RISK_SLOT_FREE && state_after != `RISK_SLOT_FREE) begin
          assert (order_new);
        end
        if (state_before != `RISK_SLOT_CLOSING && state_after == `RISK_SLOT_CLOSING) begin
          assert (report && fits && ending && state_before == `RISK_SLOT_OPEN &&
                  old_record[`RISK_REC_PEND]);
        end
        if (state_before == `RISK_SLOT_CLOSING && state_after != `RISK_SLOT_CLOSING) begin
          assert (report && fits && answer && state_after == `RISK_SLOT_FREE);
        end
        if (state_before == `RISK_SLOT_OPEN && state_after == `RISK_SLOT_FREE) begin
          assert (report && fits && ending && !old_record[`RISK_REC_PEND]);
        end
      end
    end
  end
`endif

`ifdef EXPOSURE_TABLE
  // Open quantities of every leg, and the reservations behind them
  logic [OPEN_W-1:0] buy[ENTRIES];
  logic [OPEN_W-1:0] sell[ENTRIES];
  logic [POS_W-1:0] position[ENTRIES];

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry++) begin : g_leg
      assign buy[entry] = dut.u_exposure.g_entry[entry].buy_reg;
      assign sell[entry] = dut.u_exposure.g_entry[entry].sell_reg;
      assign position[entry] = dut.u_exposure.g_entry[entry].position_reg;
    end
  endgenerate

`endif

`ifdef CHECK_RESERVATIONS
  // One leg, chosen freely in the first cycle and held, stands for every
  // leg. Its sums are kept from the slot writes: the old record's
  // reservation comes off and the new one goes on.
  function automatic logic [1:0] leg_sides(input logic [FULL_W-1:0] rec, input int leg);
    legs_t legs;
    int base;
    logic front_buy;
    legs = instrument_legs(rec[`RISK_REC_INSTR]);
    base = int'(rec[`RISK_REC_GROUP]) * `RISK_EXPIRATIONS;
    front_buy = rec[`RISK_REC_SIDE] == `RISK_SIDE_BUY;
    leg_sides = '0;
    if (rec[IN_USE] && (int'(rec[`RISK_REC_GROUP]) < GROUPS)) begin
      if (base + int'(legs.front) == leg) begin
        leg_sides = front_buy ? 2'b10 : 2'b01;
      end else if (legs.two && (base + int'(legs.back) == leg)) begin
        leg_sides = front_buy ? 2'b01 : 2'b10;
      end
    end
  endfunction

  logic [$clog2(ENTRIES)-1:0] watch_leg_reg;
  logic [OPEN_W-1:0] buy_sum_reg;
  logic [OPEN_W-1:0] sell_sum_reg;

  always_ff @(posedge clk) begin
    if (first) begin
      watch_leg_reg <= watch_leg;
    end
  end

  wire [1:0] old_sides = leg_sides(old_record, int'(watch_leg_reg));
  wire [1:0] new_sides = leg_sides(new_record, int'(watch_leg_reg));
  wire [OPEN_W-1:0] old_amount = OPEN_W'(reservation(old_record));
  wire [OPEN_W-1:0] new_amount = OPEN_W'(reservation(new_record));
  wire [OPEN_W-1:0] buy_sum_next = buy_sum_reg +
      ((write_en && new_sides[1]) ? new_amount : '0) - ((write_en && old_sides[1]) ? old_amount : '0);
  wire [OPEN_W-1:0] sell_sum_next = sell_sum_reg +
      ((write_en && new_sides[0]) ? new_amount : '0) - ((write_en && old_sides[0]) ? old_amount : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      buy_sum_reg  <= '0;
      sell_sum_reg <= '0;
    end else begin
      buy_sum_reg  <= buy_sum_next;
      sell_sum_reg <= sell_sum_next;
    end
  end

  // The flops already hold the transaction in the write register
  always_comb begin
    assume (int'(watch_leg_reg) < ENTRIES);
    if (!rst) begin
      assert (buy[watch_leg_reg] == buy_sum_next);
      assert (sell[watch_leg_reg] == sell_sum_next);
    end
  end
`endif

`ifdef PIPE_LINKS
  // The transaction on the read-stage bus
  wire [`RISK_ORDER_DATA_W-1:0] read_beat = stage_beat[0];
  wire read_order = stage_valid[0] && (stage_kind[0] == `RISK_KIND_ORDER);
  wire read_exec = stage_valid[0] && (stage_kind[0] == `RISK_KIND_EXEC);
  wire [`RISK_GROUP_FIELD_W-1:0] read_group = read_order ? read_beat[`RISK_ORDER_GROUP] :
      read_beat[`RISK_EXEC_GROUP];
  wire [`RISK_SLOT_FIELD_W-1:0] read_slot_field = read_order ? read_beat[`RISK_ORDER_SLOT] :
      read_beat[`RISK_EXEC_SLOT];
  wire [QTY_W-1:0] read_qty = read_order ? read_beat[`RISK_ORDER_QTY] : read_beat[`RISK_EXEC_QTY];

  // The intake's bus carries the accepted transactions
  always_comb begin
    if (!rst) begin
      assert (dut.rd_valid == stage_valid[0]);
      if (stage_valid[0]) begin
        assert (dut.rd_kind == stage_kind[0]);
      end
      if (read_order || read_exec) begin
        assert (dut.rd_beat[`RISK_EXEC_DATA_W-1:0] == read_beat[`RISK_EXEC_DATA_W-1:0]);
        assert (dut.rd_slot == read_slot_field[SLOT_W-1:0]);
        assert (dut.rd_group == read_group);
        assert (dut.rd_instr == read_beat[`RISK_ORDER_INSTR]);
        assert (dut.rd_side == read_beat[`RISK_ORDER_SIDE]);
        assert (dut.rd_qty == read_qty);
      end
      if (read_order) begin
        assert (dut.rd_beat == read_beat);
        assert (dut.rd_op == read_beat[`RISK_ORDER_OP]);
      end
      if (read_exec) begin
        assert (dut.rd_exec_type == read_beat[`RISK_EXEC_TYPE]);
        assert (dut.rd_done == read_beat[`RISK_EXEC_DONE]);
      end
    end
  end
`endif

`ifdef CHECK_SLOT_FORWARDING
  // The record a transaction in decide started from is the record as every
  // earlier transaction left it. Prepare offers both outcomes of the
  // transaction ahead, and that transaction's pass picks one.
  logic [`RISK_SLOT_W-1:0] seen_state_reg;
  logic seen_pend_reg;
  logic [QTY_W-1:0] seen_leaves_reg;
  logic [QTY_W-1:0] seen_pending_qty_reg;
  logic seen_fits_reg;

  always_ff @(posedge clk) begin
    seen_state_reg <= dut.decide_pass ? dut.pre1_state : dut.pre0_state;
    seen_pend_reg <= dut.decide_pass ? dut.pre1_pend : dut.pre0_pend;
    seen_leaves_reg <= dut.decide_pass ? dut.pre1_leaves : dut.pre0_leaves;
    seen_pending_qty_reg <= dut.decide_pass ? dut.pre1_pending_qty : dut.pre0_pending_qty;
    seen_fits_reg <= dut.decide_pass ? dut.pre1_fits : dut.pre0_fits;
  end

  wire [FULL_W-1:0] decide_record = record[decide_slot];
  wire decide_fits = decide_record[IN_USE] &&
      (decide_record[`RISK_REC_GROUP] == decide_group) &&
      (decide_record[`RISK_REC_INSTR] == decide_beat[`RISK_ORDER_INSTR]) &&
      (decide_record[`RISK_REC_SIDE] == decide_beat[`RISK_ORDER_SIDE]);

  always_comb begin
    if (!rst) begin
      if (decide_checked || decide_report) begin
        assert (seen_state_reg == record_state(decide_record));
        assert (seen_pend_reg == decide_record[`RISK_REC_PEND]);
        assert (seen_leaves_reg == decide_record[`RISK_REC_LEAVES]);
        assert (seen_pending_qty_reg == decide_record[`RISK_REC_PENDING_QTY]);
        assert (seen_fits_reg == decide_fits);
      end
      assert (write_en == (stage_valid[STAGES-1] && (report ||
                                                      ((order_new || order_replace) && passed))));
      if (write_en) begin
        assert (write_slot == slot);
      end
    end
  end
`endif

`ifdef CHECK_LEG_FORWARDING
  // The legs a transaction in decide starts from hold every earlier
  // transaction, so they equal the flops, which the transaction ahead wrote
  // at the last edge
  legs_t decide_legs;
  int decide_base;
  logic [POS_W+2*OPEN_W-1:0] stored_leg0;
  logic [POS_W+2*OPEN_W-1:0] stored_leg1;

  always_comb begin
    decide_legs = instrument_legs(decide_beat[`RISK_ORDER_INSTR]);
    decide_base = int'(decide_group) * `RISK_EXPIRATIONS;
    stored_leg0 = '0;
    stored_leg1 = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (int'(dut.u_exposure.decide_index0_reg) == e) begin
        stored_leg0 = {position[e], buy[e], sell[e]};
      end
      if (int'(dut.u_exposure.decide_index1_reg) == e) begin
        stored_leg1 = {position[e], buy[e], sell[e]};
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assert (dut.u_exposure.decide_order_reg == decide_checked);
      assert (dut.u_exposure.decide_report_reg == decide_report);
      assert (dut.u_exposure.decide_adjust_reg == decide_adjust);
      assert (dut.u_exposure.decide_legs_reg == (decide_checked || decide_report || decide_adjust));
      assert (dut.u_exposure.decide_two_reg == ((decide_checked || decide_report) &&
                                                decide_legs.two));
      if (decide_checked || decide_report) begin
        assert (int'(dut.u_exposure.decide_index0_reg) == decide_base + int'(decide_legs.front));
        assert (dut.u_exposure.decide_leg0_buy_reg ==
                (decide_beat[`RISK_ORDER_SIDE] == `RISK_SIDE_BUY));
        if (decide_legs.two) begin
          assert (int'(dut.u_exposure.decide_index1_reg) == decide_base + int'(decide_legs.back));
        end
      end
      if (dut.u_exposure.decide_legs_reg) begin
        assert (dut.u_exposure.current0 == stored_leg0);
      end
      if (dut.u_exposure.decide_two_reg) begin
        assert (dut.u_exposure.current1 == stored_leg1);
      end
    end
  end
`endif

`ifdef RECORD_INVARIANTS
  // The slot RAM and the in-use flops hold what the decide stage wrote, and
  // only records that an order could have opened. These make the proofs
  // inductive.
  logic [`RISK_REC_W-1:0] slot_words[SLOTS];

  genvar slot_word;
  generate
    for (slot_word = 0; slot_word < SLOTS; slot_word++) begin : g_slot_word
      assign slot_words[slot_word] = dut.u_slots.u_slot_ram.g_bank[0].u_ram.mem[slot_word];
    end
  endgenerate

  always_comb begin
    if (!rst) begin
      for (int s = 0; s < SLOTS; s++) begin
        assert (dut.u_slots.slot_in_use_reg[s] == table_reg[s][IN_USE]);
        if (table_reg[s][IN_USE]) begin
          assert (slot_words[s] == table_reg[s][`RISK_REC_W-1:0]);
          assert (int'(table_reg[s][`RISK_REC_GROUP]) < GROUPS);
          assert (table_reg[s][`RISK_REC_INSTR] <= `RISK_INSTR_MAX);
        end else begin
          assert (table_reg[s] == '0);
        end
        if (table_reg[s][`RISK_REC_CLOSING]) begin
          assert (table_reg[s][`RISK_REC_PEND]);
        end
      end
    end
  end
`endif

`ifdef STAGE_INVARIANTS
  // Induction helpers for the reservation sums and the limit. Every stage
  // register of the slot, exposure and check units agrees with the others
  // and with the state it was computed from, so the induction step starts
  // only from states that a trace can reach.
  localparam LEG_W = POS_W + 2 * OPEN_W;

  function automatic logic [`RISK_GROUP_FIELD_W+`RISK_INSTR_W:0] fields_of(
      input logic [FULL_W-1:0] rec);
    fields_of = {rec[`RISK_REC_GROUP], rec[`RISK_REC_INSTR], rec[`RISK_REC_SIDE]};
  endfunction

  function automatic logic fits_of(input logic [FULL_W-1:0] rec,
                                   input logic [`RISK_GROUP_FIELD_W+`RISK_INSTR_W:0] fields);
    fits_of = rec[IN_USE] && (fields_of(rec) == fields);
  endfunction

  // Leg decode of a transaction's fields, as the exposure keeps it
  function automatic logic legs_agree(
      input logic [`RISK_GROUP_FIELD_W+`RISK_INSTR_W:0] fields, input logic two,
      input logic [6:0] index0, input logic [6:0] index1, input logic leg0_buy);
    legs_t legs;
    int base;
    legs = instrument_legs(fields[`RISK_INSTR_W:1]);
    base = int'(fields[`RISK_GROUP_FIELD_W+`RISK_INSTR_W:`RISK_INSTR_W+1]) * `RISK_EXPIRATIONS;
    legs_agree = (two == legs.two) && (int'(index0) == base + int'(legs.front)) &&
        (!legs.two || (int'(index1) == base + int'(legs.back))) &&
        (leg0_buy == (fields[0] == `RISK_SIDE_BUY)) &&
        (int'(fields[`RISK_GROUP_FIELD_W+`RISK_INSTR_W:`RISK_INSTR_W+1]) < GROUPS) &&
        (fields[`RISK_INSTR_W:1] <= `RISK_INSTR_MAX);
  endfunction

  // Amount a record reserves on one leg, buy side high
  function automatic logic [2*OPEN_W-1:0] reserved_on(input logic [FULL_W-1:0] rec,
                                                      input int leg);
    legs_t legs;
    int base;
    logic front_buy;
    logic [OPEN_W-1:0] amount;
    legs = instrument_legs(rec[`RISK_REC_INSTR]);
    base = int'(rec[`RISK_REC_GROUP]) * `RISK_EXPIRATIONS;
    front_buy = rec[`RISK_REC_SIDE] == `RISK_SIDE_BUY;
    amount = OPEN_W'(reservation(rec));
    reserved_on = '0;
    if (rec[IN_USE] && (int'(rec[`RISK_REC_GROUP]) < GROUPS)) begin
      if (base + int'(legs.front) == leg) begin
        reserved_on = front_buy ? {amount, OPEN_W'(0)} : {OPEN_W'(0), amount};
      end else if (legs.two && (base + int'(legs.back) == leg)) begin
        reserved_on = front_buy ? {OPEN_W'(0), amount} : {amount, OPEN_W'(0)};
      end
    end
  endfunction

  wire [FULL_W-1:0] ram_word = {1'b1, dut.u_slots.ram_rd_data};
  wire [FULL_W-1:0] fetch_stored = dut.u_slots.fetch_old_hit_reg ?
      dut.u_slots.fetch_old_record_reg : dut.u_slots.fetch_in_use_reg ? ram_word : '0;

  legs_t read_legs;
  assign read_legs = instrument_legs(dut.rd_instr);
  wire read_touch = dut.rd_valid && (((dut.rd_kind == `RISK_KIND_ORDER) &&
      (dut.rd_format == `RISK_REASON_NONE) &&
      ((dut.rd_op == `RISK_OP_NEW) || (dut.rd_op == `RISK_OP_REPLACE))) ||
      ((dut.rd_kind == `RISK_KIND_EXEC) && !dut.rd_malformed));

  // Stage agreement between the units
  always_comb begin
    if (!rst) begin
      if (read_touch) begin
        `STAGE_CHECK ((int'(dut.rd_group) < GROUPS) && (dut.rd_instr <= `RISK_INSTR_MAX));
        `STAGE_CHECK ((dut.rd_two_legs == read_legs.two) && (dut.rd_leg0_exp == read_legs.front) &&
                (!read_legs.two || (dut.rd_leg1_exp == read_legs.back)) &&
                (dut.rd_leg0_buy == (dut.rd_side == `RISK_SIDE_BUY)));
      end
      if (dut.rd_valid && (dut.rd_kind == `RISK_KIND_ORDER) &&
          (dut.rd_format == `RISK_REASON_NONE)) begin
        `STAGE_CHECK ((dut.rd_op == `RISK_OP_NEW) || (dut.rd_op == `RISK_OP_REPLACE) ||
                (dut.rd_op == `RISK_OP_CANCEL));
      end
      if (dut.rd_valid) begin
        `STAGE_CHECK (dut.rd_kind != 2'd3);
      end
      `STAGE_CHECK (dut.u_slots.fetch_valid_reg == dut.u_check.fetch_valid_reg);
      `STAGE_CHECK (dut.u_slots.prepare_valid_reg == dut.u_check.prepare_valid_reg);
      `STAGE_CHECK (dut.u_slots.decide_valid_reg == dut.u_check.decide_valid_reg);

      `STAGE_CHECK (dut.u_slots.fetch_touch_reg == (dut.u_slots.fetch_order_reg ||
               (dut.u_slots.fetch_report_reg && !dut.u_slots.fetch_malformed_reg)));
      `STAGE_CHECK (dut.u_slots.prepare_touch_reg == (dut.u_slots.prepare_order_reg ||
               (dut.u_slots.prepare_report_reg && !dut.u_slots.prepare_malformed_reg)));
      `STAGE_CHECK (!dut.u_slots.fetch_order_reg || (dut.u_slots.fetch_valid_reg &&
               !dut.u_slots.fetch_report_reg && dut.u_check.fetch_checked_reg &&
               (dut.u_check.fetch_kind_reg == `RISK_KIND_ORDER) &&
               ((dut.u_slots.fetch_op_reg == `RISK_OP_NEW) ||
                (dut.u_slots.fetch_op_reg == `RISK_OP_REPLACE))));
      `STAGE_CHECK (!dut.u_slots.prepare_order_reg || (dut.u_slots.prepare_valid_reg &&
               !dut.u_slots.prepare_report_reg && dut.u_check.prepare_checked_reg &&
               (dut.u_check.prepare_kind_reg == `RISK_KIND_ORDER) &&
               ((dut.u_slots.prepare_op_reg == `RISK_OP_NEW) ||
                (dut.u_slots.prepare_op_reg == `RISK_OP_REPLACE))));
      `STAGE_CHECK (!dut.u_slots.fetch_report_reg || (dut.u_slots.fetch_valid_reg &&
               !dut.u_check.fetch_checked_reg &&
               (dut.u_check.fetch_kind_reg == `RISK_KIND_EXEC)));
      `STAGE_CHECK (!dut.u_slots.prepare_report_reg || (dut.u_slots.prepare_valid_reg &&
               !dut.u_check.prepare_checked_reg &&
               (dut.u_check.prepare_kind_reg == `RISK_KIND_EXEC)));
      `STAGE_CHECK (!dut.u_slots.decide_touch_reg || dut.u_slots.decide_valid_reg);
      `STAGE_CHECK (!dut.u_slots.decide_report_reg || (dut.u_slots.decide_valid_reg &&
               !dut.u_check.decide_checked_reg));
      `STAGE_CHECK (!(dut.u_slots.decide_touch_reg && !dut.u_slots.decide_report_reg) ||
               dut.u_check.decide_checked_reg);

      `STAGE_CHECK (dut.u_exposure.fetch_order_reg == dut.u_slots.fetch_order_reg);
      `STAGE_CHECK (dut.u_exposure.prepare_order_reg == dut.u_slots.prepare_order_reg);
      `STAGE_CHECK (dut.u_exposure.fetch_report_reg == (dut.u_slots.fetch_report_reg &&
               !dut.u_slots.fetch_malformed_reg));
      `STAGE_CHECK (dut.u_exposure.prepare_report_reg == (dut.u_slots.prepare_report_reg &&
               !dut.u_slots.prepare_malformed_reg));
      `STAGE_CHECK (dut.u_exposure.fetch_replace_reg == (dut.u_slots.fetch_order_reg &&
               (dut.u_slots.fetch_op_reg == `RISK_OP_REPLACE)));
      `STAGE_CHECK (dut.u_exposure.prepare_replace_reg == (dut.u_slots.prepare_order_reg &&
               (dut.u_slots.prepare_op_reg == `RISK_OP_REPLACE)));
      `STAGE_CHECK (dut.u_exposure.fetch_legs_reg == (dut.u_exposure.fetch_order_reg ||
               dut.u_exposure.fetch_report_reg || dut.u_exposure.fetch_adjust_reg));
      `STAGE_CHECK (dut.u_exposure.prepare_legs_reg == (dut.u_exposure.prepare_order_reg ||
               dut.u_exposure.prepare_report_reg || dut.u_exposure.prepare_adjust_reg));
      `STAGE_CHECK (!dut.u_exposure.fetch_adjust_reg || (dut.u_slots.fetch_valid_reg &&
               !dut.u_slots.fetch_order_reg && !dut.u_slots.fetch_report_reg &&
               (dut.u_check.fetch_kind_reg == `RISK_KIND_ADJUST) &&
               !dut.u_check.fetch_checked_reg));
      `STAGE_CHECK (!dut.u_exposure.prepare_adjust_reg || (dut.u_slots.prepare_valid_reg &&
               !dut.u_slots.prepare_order_reg && !dut.u_slots.prepare_report_reg &&
               (dut.u_check.prepare_kind_reg == `RISK_KIND_ADJUST) &&
               !dut.u_check.prepare_checked_reg));
      `STAGE_CHECK (dut.u_exposure.fetch_qty_reg == dut.u_slots.fetch_qty_reg);
      `STAGE_CHECK (dut.u_exposure.prepare_qty_reg == dut.u_slots.prepare_qty_reg);
      `STAGE_CHECK (dut.u_exposure.fetch_exec_type_reg == dut.u_slots.fetch_exec_type_reg);
      `STAGE_CHECK (dut.u_exposure.prepare_exec_type_reg == dut.u_slots.prepare_exec_type_reg);
      `STAGE_CHECK (dut.u_exposure.fetch_done_reg == dut.u_slots.fetch_done_reg);
      `STAGE_CHECK (dut.u_exposure.prepare_done_reg == dut.u_slots.prepare_done_reg);
      if (dut.u_exposure.fetch_order_reg || dut.u_exposure.fetch_report_reg) begin
        `STAGE_CHECK (legs_agree(dut.u_slots.fetch_fields_reg, dut.u_exposure.fetch_two_reg,
                           dut.u_exposure.fetch_index0_reg, dut.u_exposure.fetch_index1_reg,
                           dut.u_exposure.fetch_leg0_buy_reg));
      end else begin
        `STAGE_CHECK (!dut.u_exposure.fetch_two_reg);
      end
      if (dut.u_exposure.prepare_order_reg || dut.u_exposure.prepare_report_reg) begin
        `STAGE_CHECK (legs_agree(dut.u_slots.prepare_fields_reg, dut.u_exposure.prepare_two_reg,
                           dut.u_exposure.prepare_index0_reg, dut.u_exposure.prepare_index1_reg,
                           dut.u_exposure.prepare_leg0_buy_reg));
      end else begin
        `STAGE_CHECK (!dut.u_exposure.prepare_two_reg);
      end
      if (dut.u_exposure.fetch_legs_reg) begin
        `STAGE_CHECK (int'(dut.u_exposure.fetch_index0_reg) < ENTRIES);
      end
      if (dut.u_exposure.prepare_legs_reg) begin
        `STAGE_CHECK (int'(dut.u_exposure.prepare_index0_reg) < ENTRIES);
      end

      `STAGE_CHECK (dut.u_exposure.decide_order_reg == (dut.u_slots.decide_touch_reg &&
               !dut.u_slots.decide_report_reg));
      `STAGE_CHECK (dut.u_exposure.decide_report_reg == (dut.u_slots.decide_touch_reg &&
               dut.u_slots.decide_report_reg));
      `STAGE_CHECK (dut.u_exposure.decide_legs_reg == (dut.u_exposure.decide_order_reg ||
               dut.u_exposure.decide_report_reg || dut.u_exposure.decide_adjust_reg));
      `STAGE_CHECK (!dut.u_exposure.decide_adjust_reg || (dut.u_slots.decide_valid_reg &&
               !dut.u_slots.decide_touch_reg && !dut.u_slots.decide_report_reg &&
               (dut.u_check.decide_kind_reg == `RISK_KIND_ADJUST) &&
               !dut.u_check.decide_checked_reg));
      `STAGE_CHECK (!dut.u_exposure.decide_two_reg || (dut.u_exposure.decide_order_reg ||
               dut.u_exposure.decide_report_reg));
      if (dut.u_exposure.decide_legs_reg) begin
        `STAGE_CHECK (int'(dut.u_exposure.decide_index0_reg) < ENTRIES);
      end
      if (!dut.u_exposure.decide_order_reg && !dut.u_exposure.decide_report_reg) begin
        `STAGE_CHECK (dut.u_exposure.decide_open0_reg == '0);
        `STAGE_CHECK (dut.u_exposure.decide_open1_reg == '0);
      end
      if (dut.u_exposure.decide_two_reg) begin
        `STAGE_CHECK (int'(dut.u_exposure.decide_index1_reg) < ENTRIES);
        `STAGE_CHECK (dut.u_exposure.decide_index0_reg != dut.u_exposure.decide_index1_reg);
      end
    end
  end

  // Records and leg state forwarded into each stage
  // Side of the meeting leg ahead, sell side high
  function automatic logic [1:0] meet_sides(input logic [1:0] meet, input logic bought0);
    meet_sides = {(meet[0] && !bought0) || (meet[1] && bought0),
                  (meet[0] && bought0) || (meet[1] && !bought0)};
  endfunction

  logic [1:0] ahead_meet0;
  logic [1:0] ahead_meet1;

  always_comb begin
    ahead_meet0 = {
      dut.u_exposure.prepare_legs_reg && dut.u_exposure.decide_two_reg &&
          (dut.u_exposure.decide_index1_reg == dut.u_exposure.prepare_index0_reg),
      dut.u_exposure.prepare_legs_reg && dut.u_exposure.decide_legs_reg &&
          (dut.u_exposure.decide_index0_reg == dut.u_exposure.prepare_index0_reg)
    };
    ahead_meet1 = {
      dut.u_exposure.prepare_two_reg && dut.u_exposure.decide_two_reg &&
          (dut.u_exposure.decide_index1_reg == dut.u_exposure.prepare_index1_reg),
      dut.u_exposure.prepare_two_reg && dut.u_exposure.decide_legs_reg &&
          (dut.u_exposure.decide_index0_reg == dut.u_exposure.prepare_index1_reg)
    };
    if (!rst) begin
      if (dut.u_slots.fetch_valid_reg) begin
        `STAGE_CHECK (fetch_stored == table_reg[dut.u_slots.fetch_slot_reg]);
      end
      if (dut.u_slots.prepare_valid_reg) begin
        `STAGE_CHECK (dut.u_slots.prepare_base_reg == record[dut.u_slots.prepare_slot_reg]);
        `STAGE_CHECK (dut.u_slots.prepare_base_fits_reg ==
                fits_of(dut.u_slots.prepare_base_reg, dut.u_slots.prepare_fields_reg));
      end
      `STAGE_CHECK (dut.u_slots.prepare_forward1_reg == (dut.u_slots.prepare_valid_reg &&
               dut.u_slots.decide_touch_reg &&
               (dut.u_slots.decide_slot_reg == dut.u_slots.prepare_slot_reg)));
      `STAGE_CHECK (dut.u_slots.prepare_forward0_reg == (dut.u_slots.prepare_forward1_reg &&
               dut.u_slots.decide_report_reg));
      if (dut.u_slots.prepare_forward1_reg && dut.u_slots.decide_after0_reg[IN_USE]) begin
        `STAGE_CHECK (dut.u_slots.prepare_ahead_match0_reg ==
                (fields_of(dut.u_slots.decide_after0_reg) == dut.u_slots.prepare_fields_reg));
      end
      if (dut.u_slots.prepare_forward1_reg && dut.u_slots.decide_after1_reg[IN_USE]) begin
        `STAGE_CHECK (dut.u_slots.prepare_ahead_match1_reg ==
                (fields_of(dut.u_slots.decide_after1_reg) == dut.u_slots.prepare_fields_reg));
      end

      if (dut.u_exposure.prepare_legs_reg) begin
        `STAGE_CHECK (dut.u_exposure.prepare_leg0_reg == {
                dut.u_exposure.entry_position[dut.u_exposure.prepare_index0_reg],
                dut.u_exposure.entry_buy[dut.u_exposure.prepare_index0_reg],
                dut.u_exposure.entry_sell[dut.u_exposure.prepare_index0_reg]});
      end
      if (dut.u_exposure.prepare_two_reg) begin
        `STAGE_CHECK (dut.u_exposure.prepare_leg1_reg == {
                dut.u_exposure.entry_position[dut.u_exposure.prepare_index1_reg],
                dut.u_exposure.entry_buy[dut.u_exposure.prepare_index1_reg],
                dut.u_exposure.entry_sell[dut.u_exposure.prepare_index1_reg]});
      end
      `STAGE_CHECK (dut.u_exposure.prepare_ahead_leg0_reg == ahead_meet0);
      `STAGE_CHECK (dut.u_exposure.prepare_ahead_leg1_reg == ahead_meet1);
      `STAGE_CHECK (dut.u_exposure.prepare_ahead_side0_reg == meet_sides(ahead_meet0,
              dut.u_exposure.decide_leg0_buy_reg));
      `STAGE_CHECK (dut.u_exposure.prepare_ahead_side1_reg == meet_sides(ahead_meet1,
              dut.u_exposure.decide_leg0_buy_reg));
      if (dut.u_exposure.decide_legs_reg) begin
        `STAGE_CHECK (dut.u_exposure.current0 == {
                dut.u_exposure.entry_position[dut.u_exposure.decide_index0_reg],
                dut.u_exposure.entry_buy[dut.u_exposure.decide_index0_reg],
                dut.u_exposure.entry_sell[dut.u_exposure.decide_index0_reg]});
      end
      if (dut.u_exposure.decide_two_reg) begin
        `STAGE_CHECK (dut.u_exposure.current1 == {
                dut.u_exposure.entry_position[dut.u_exposure.decide_index1_reg],
                dut.u_exposure.entry_buy[dut.u_exposure.decide_index1_reg],
                dut.u_exposure.entry_sell[dut.u_exposure.decide_index1_reg]});
      end

      // An order only adds to the open quantities and a report only takes off
      if (dut.u_exposure.decide_order_reg) begin
        `STAGE_CHECK (!dut.u_exposure.decide_open0_reg[QTY_W] &&
                      !dut.u_exposure.decide_open1_reg[QTY_W]);
      end
      if (dut.u_exposure.decide_report_reg) begin
        `STAGE_CHECK ($signed(dut.u_exposure.decide_open0_reg) <= 0 &&
                      $signed(dut.u_exposure.decide_open1_reg) <= 0);
      end

      // Position deltas fit the 32-bit amounts they come from
      `STAGE_CHECK (dut.u_exposure.prepare_raise0_reg[32] == dut.u_exposure.prepare_raise0_reg[31]);
      `STAGE_CHECK (dut.u_exposure.prepare_raise1_reg[32] == dut.u_exposure.prepare_raise1_reg[31]);
      `STAGE_CHECK (dut.u_exposure.decide_raise0_reg[32] == dut.u_exposure.decide_raise0_reg[31]);
      `STAGE_CHECK (dut.u_exposure.decide_raise1_reg[32] == dut.u_exposure.decide_raise1_reg[31]);
      `STAGE_CHECK (dut.u_exposure.prepare_lower0_reg == -dut.u_exposure.prepare_raise0_reg);
      `STAGE_CHECK (dut.u_exposure.prepare_lower1_reg == -dut.u_exposure.prepare_raise1_reg);
      `STAGE_CHECK (dut.u_exposure.decide_lower0_reg == -dut.u_exposure.decide_raise0_reg);
      `STAGE_CHECK (dut.u_exposure.decide_lower1_reg == -dut.u_exposure.decide_raise1_reg);

      // The two passes of the unit ahead differ only for a transaction
      // without legs or slot, and then the candidates are the same
      if (dut.u_slots.ahead_pass_reg != dut.u_exposure.ahead_pass_reg) begin
        `STAGE_CHECK (dut.u_slots.decide_after0_reg == dut.u_slots.decide_after1_reg);
        `STAGE_CHECK (dut.u_slots.decide_code0_reg == dut.u_slots.decide_code1_reg);
        `STAGE_CHECK (dut.u_slots.decide_flags0_reg == dut.u_slots.decide_flags1_reg);
        `STAGE_CHECK (dut.u_exposure.decide_open0_reg == dut.u_exposure.decide_open1_reg);
        `STAGE_CHECK (dut.u_exposure.decide_ok0_reg == dut.u_exposure.decide_ok1_reg);
        `STAGE_CHECK (dut.u_exposure.decide_leg0_with_reg == dut.u_exposure.decide_leg0_without_reg);
        `STAGE_CHECK (dut.u_exposure.decide_leg1_with_reg == dut.u_exposure.decide_leg1_without_reg);
      end
    end
  end

  wire decide_may_write = dut.u_slots.decide_touch_reg &&
      (dut.u_slots.decide_report_reg || (dut.u_slots.slot_code == `RISK_REASON_NONE));

  // Records that may reach the table are well formed
  function automatic logic well_formed(input logic [FULL_W-1:0] rec);
    if (rec[IN_USE]) begin
      well_formed = (int'(rec[`RISK_REC_GROUP]) < GROUPS) &&
          (rec[`RISK_REC_INSTR] <= `RISK_INSTR_MAX) &&
          (!rec[`RISK_REC_CLOSING] || rec[`RISK_REC_PEND]);
    end else begin
      well_formed = rec == '0;
    end
  endfunction

  always_comb begin
    if (!rst) begin
      if (dut.u_slots.write_en_reg) begin
        `STAGE_CHECK (well_formed(dut.u_slots.write_record_reg));
      end
      if (decide_may_write) begin
        `STAGE_CHECK (well_formed(dut.u_slots.decide_after));
      end
    end
  end

`ifdef RESERVATION_STEP
  // The decided change of a slot's reservation is the change that the
  // exposure applies to the legs of the transaction. Unless the record stays
  // as it was, every record that reserves is on those legs.
  wire [FULL_W-1:0] decide_before = record[dut.u_slots.decide_slot_reg];
  wire [QTY_W-1:0] reserved_after = reservation(dut.u_slots.decide_after);
  wire [QTY_W-1:0] reserved_before = reservation(decide_before);
  wire decide_kept = dut.u_slots.decide_after == decide_before;

  always_comb begin
    if (!rst && decide_may_write) begin
      assert (dut.u_exposure.decide_open == (QTY_W + 1)'(reserved_after) -
              (QTY_W + 1)'(reserved_before));
      if (reserved_after != '0) begin
        assert (decide_kept || legs_agree(fields_of(dut.u_slots.decide_after),
                dut.u_exposure.decide_two_reg, dut.u_exposure.decide_index0_reg,
                dut.u_exposure.decide_index1_reg, dut.u_exposure.decide_leg0_buy_reg));
      end
      if (reserved_before != '0) begin
        assert (decide_kept || legs_agree(fields_of(decide_before),
                dut.u_exposure.decide_two_reg, dut.u_exposure.decide_index0_reg,
                dut.u_exposure.decide_index1_reg, dut.u_exposure.decide_leg0_buy_reg));
      end
    end
  end
`endif

`ifdef RESERVATION_LEGS
  // The same step on every leg and side
  always_comb begin
    if (!rst && decide_may_write) begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic [2*OPEN_W-1:0] after_amount;
        logic [2*OPEN_W-1:0] before_amount;
        logic [OPEN_W-1:0] change;
        logic [OPEN_W-1:0] buy_change;
        logic [OPEN_W-1:0] sell_change;
        after_amount = reserved_on(dut.u_slots.decide_after, e);
        before_amount = reserved_on(decide_before, e);
        change = OPEN_W'(signed'(dut.u_exposure.decide_open));
        buy_change = '0;
        sell_change = '0;
        if (int'(dut.u_exposure.decide_index0_reg) == e) begin
          if (dut.u_exposure.decide_leg0_buy_reg) buy_change = change;
          else sell_change = change;
        end else if (dut.u_exposure.decide_two_reg &&
                     (int'(dut.u_exposure.decide_index1_reg) == e)) begin
          if (dut.u_exposure.decide_leg0_buy_reg) sell_change = change;
          else buy_change = change;
        end
        assert (after_amount[2*OPEN_W-1:OPEN_W] - before_amount[2*OPEN_W-1:OPEN_W] ==
                buy_change);
        assert (after_amount[OPEN_W-1:0] - before_amount[OPEN_W-1:0] == sell_change);
      end
    end
  end
`endif
`endif

`ifdef CHECK_LIMIT
  // Limits as the order read them, and its slot's reservation before it
  logic [`RISK_LIMIT_W-1:0] long_history[HISTORY];
  logic [`RISK_LIMIT_W-1:0] short_history[HISTORY];
  logic [QTY_W-1:0] reserved_before_reg;


  always_ff @(posedge clk) begin
    long_history[0]  <= dut.cfg_data[`RISK_CFG_LONG];
    short_history[0] <= dut.cfg_data[`RISK_CFG_SHORT];
    for (int k = 1; k < HISTORY; k++) begin
      long_history[k]  <= long_history[k-1];
      short_history[k] <= short_history[k-1];
    end
    reserved_before_reg <= reservation(record[decide_slot]);
  end

  function automatic logic signed [CMP_W-1:0] worst_case(
      input logic bought, input logic [POS_W-1:0] p, input logic [OPEN_W-1:0] buy_open,
      input logic [OPEN_W-1:0] sell_open);
    if (bought) begin
      worst_case = CMP_W'(signed'(p)) + CMP_W'(buy_open);
    end else begin
      worst_case = CMP_W'(sell_open) - CMP_W'(signed'(p));
    end
  endfunction

  legs_t order_legs;
  int leg_base;
  logic front_bought;
  logic rises;
  logic signed [CMP_W-1:0] front_worst;
  logic signed [CMP_W-1:0] back_worst;
  logic signed [CMP_W-1:0] front_limit;
  logic signed [CMP_W-1:0] back_limit;

  always_comb begin
    order_legs = instrument_legs(instr);
    leg_base = int'(group) * `RISK_EXPIRATIONS;
    front_bought = side == `RISK_SIDE_BUY;
    rises = reservation(new_record) > reserved_before_reg;
    front_worst = worst_case(
      front_bought,
      position[leg_base+order_legs.front],
      buy[leg_base+order_legs.front],
      sell[leg_base+order_legs.front]
    );
    back_worst = worst_case(
      !front_bought,
      position[leg_base+order_legs.back],
      buy[leg_base+order_legs.back],
      sell[leg_base+order_legs.back]
    );
    front_limit = CMP_W'(front_bought ? long_history[HISTORY-1] : short_history[HISTORY-1]);
    back_limit = CMP_W'(front_bought ? short_history[HISTORY-1] : long_history[HISTORY-1]);
    if (!rst && passed && (order_new || order_replace) && rises) begin
      assert (front_worst <= front_limit);
      if (order_legs.two) begin
        assert (back_worst <= back_limit);
      end
    end
  end
`endif


endmodule
