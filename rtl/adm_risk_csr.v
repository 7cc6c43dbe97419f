// Risk gate configuration and status registers
//
// The AXI4-Lite slave holds the group limits, the kills and the counters.
// AW and W are taken in either order, and the write is applied from the held
// address and data in the cycle after the later handshake. A POS_ADJUST
// write is offered to the intake in that cycle and answered on B only when
// its event comes back from the check. A read is decoded from its held
// address and answered in the cycle after its acceptance.
`include "adm_risk_defs.vh"

module adm_risk_csr #(
    parameter GROUPS = 16,
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    // Address bits 1:0 and protection are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RISK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`RISK_AXIL_DATA_W-1:0] s_axil_wdata,
    // Every write is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    // Address bits 1:0 and protection are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`RISK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`RISK_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // Group configuration in the read stage
    input wire [`RISK_GROUP_FIELD_W-1:0] cfg_group,
    output wire [`RISK_CFG_W-1:0] cfg_data,

    // Global kill bit
    output wire control_kill,

    // Throttle write
    output wire thr_write,
    output wire [`RISK_GROUP_FIELD_W-1:0] thr_group,
    output wire [`RISK_BURST_W-1:0] thr_burst,
    output wire [`RISK_PERIOD_W-1:0] thr_period,

    // Position adjustment
    output wire adj_valid,
    output wire [`RISK_GROUP_FIELD_W-1:0] adj_group,
    output wire [`RISK_EXP_W-1:0] adj_exp,
    output wire [`RISK_ADJ_W-1:0] adj_amount,
    input wire adj_accept,

    // Decided transactions
    input wire ev_valid,
    input wire [`RISK_KIND_W-1:0] ev_kind,
    input wire [`RISK_OP_W-1:0] ev_op,
    input wire [`RISK_GROUP_FIELD_W-1:0] ev_group,
    input wire ev_pass,
    input wire [`RISK_REASON_W-1:0] ev_reason,
    // Releases are not counted
    /* verilator lint_off UNUSEDSIGNAL */
    input wire ev_release,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ev_unexpected,
    input wire ev_overfill,
    input wire ev_saturated,

    // Reference feed status
    input wire [2*GROUPS-1:0] ref_state,
    input wire ref_drop_valid,
    input wire [`RISK_GROUP_FIELD_W-1:0] ref_drop_group,

    // Kill request level
    input wire kill_sync,

    // Position reads
    output wire [`RISK_GROUP_FIELD_W-1:0] pos_rd_group,
    output wire [`RISK_EXP_W-1:0] pos_rd_exp,
    input wire [`RISK_POS_W-1:0] pos_rd_position,
    input wire [`RISK_OPEN_W-1:0] pos_rd_buy,
    input wire [`RISK_OPEN_W-1:0] pos_rd_sell,

    output wire irq
);

  localparam ADDR_W = `RISK_AXIL_ADDR_W;
  localparam DATA_W = `RISK_AXIL_DATA_W;
  localparam GROUP_W = `RISK_GROUP_FIELD_W;
  localparam COUNT_W = 32;
  localparam MASK_W = `RISK_INSTRUMENTS;
  localparam POS_HIGH_W = `RISK_POS_W - DATA_W;
  localparam OPEN_HIGH_W = `RISK_OPEN_W - DATA_W;
  localparam BLOCK_W = ADDR_W - 6;
  localparam SLOT_W = $clog2(SLOTS);
  localparam LAST_REASON = `RISK_REASONS - 1;

  localparam [ADDR_W-1:0] GROUP_BASE = `RISK_REG_GROUP_BASE;
  localparam [ADDR_W-1:0] REASON_BASE = `RISK_REG_REASON_BASE;
  localparam [BLOCK_W-1:0] FIRST_BLOCK = GROUP_BASE[ADDR_W-1:6];
  localparam [BLOCK_W:0] BLOCK_END = {1'b0, FIRST_BLOCK} + GROUPS[BLOCK_W:0];
  localparam [GROUP_W:0] GROUP_LIMIT = GROUPS[GROUP_W:0];
  localparam [`RISK_EXP_W-1:0] LAST_EXP = `RISK_EXPIRATIONS - 1;
  localparam [7:0] INFO_GROUPS = GROUPS[7:0];
  localparam [3:0] INFO_SLOTS = SLOT_W[3:0];
  localparam [MASK_W-1:0] MASK_RESET = {MASK_W{1'b1}};

  // Address decode shared by both channels
  // Each function takes a whole address and looks at its own bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic address_in_group;
    input [ADDR_W-1:0] address;
    begin
      address_in_group = ({1'b0, address[ADDR_W-1:6]} >= {1'b0, FIRST_BLOCK}) &&
                         ({1'b0, address[ADDR_W-1:6]} < BLOCK_END);
    end
  endfunction

  function automatic [GROUP_W-1:0] address_group;
    input [ADDR_W-1:0] address;
    reg [BLOCK_W-1:0] block;
    begin
      block = address[ADDR_W-1:6] - FIRST_BLOCK;
      address_group = block[GROUP_W-1:0];
    end
  endfunction

  function automatic address_in_reasons;
    input [ADDR_W-1:0] address;
    begin
      address_in_reasons = (address[ADDR_W-1:7] == REASON_BASE[ADDR_W-1:7]) &&
                           (address[6:2] != 5'd0) && (address[6:2] <= LAST_REASON);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write channel
  reg aw_full_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg w_full_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg adjust_wait_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // Read channel
  reg read_busy_reg;
  reg [ADDR_W-1:0] read_addr_reg;
  reg rvalid_reg;
  reg [1:0] rresp_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg [POS_HIGH_W-1:0] position_high_reg;
  reg [OPEN_HIGH_W-1:0] buy_high_reg;
  reg [OPEN_HIGH_W-1:0] sell_high_reg;

  // Global registers
  reg control_kill_reg;
  reg kill_on_error_reg;
  reg [`RISK_STATUS_W-1:0] status_reg;
  reg [`RISK_STATUS_W-1:0] irq_enable_reg;
  reg [GROUP_W-1:0] pos_select_group_reg;
  reg [`RISK_EXP_W-1:0] pos_select_exp_reg;
  reg [COUNT_W-1:0] cancels_reg;
  reg [COUNT_W-1:0] reports_reg;
  reg [COUNT_W-1:0] overfills_reg;
  reg [COUNT_W-1:0] unexpected_reg;
  reg [COUNT_W-1:0] saturations_reg;
  reg [COUNT_W-1:0] rejects_reg[1:LAST_REASON];

  // Group registers. Each group's configuration is kept in the pipeline
  // layout, and the rest of its registers form a second row.
  localparam ROW_BURST = 0;
  localparam ROW_PERIOD = ROW_BURST + `RISK_BURST_W;
  localparam ROW_PASSED = ROW_PERIOD + `RISK_PERIOD_W;
  localparam ROW_REJECTED = ROW_PASSED + COUNT_W;
  localparam ROW_REF_DROPS = ROW_REJECTED + COUNT_W;
  localparam ROW_REF_STATE = ROW_REF_DROPS + COUNT_W;
  localparam ROW_W = ROW_REF_STATE + `RISK_REF_STATE_W;

  wire [GROUPS*`RISK_CFG_W-1:0] group_cfgs;
  wire [GROUPS*ROW_W-1:0] group_rows;

  // Handshakes. Ready and valid are held low through the first cycle of a
  // reset, before the flops have seen it.
  wire write_busy = adjust_wait_reg || bvalid_reg;

  assign s_axil_awready = !rst && !aw_full_reg && !write_busy;
  assign s_axil_wready  = !rst && !w_full_reg && !write_busy;
  assign s_axil_bvalid  = bvalid_reg && !rst;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = !rst && !read_busy_reg && !rvalid_reg;
  assign s_axil_rvalid  = rvalid_reg && !rst;
  assign s_axil_rresp   = rresp_reg;
  assign s_axil_rdata   = rdata_reg;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire read_take = s_axil_arvalid && s_axil_arready;

  // Write decode from the held address and data
  wire write_apply = aw_full_reg && w_full_reg;
  wire write_in_group = address_in_group(aw_addr_reg);
  wire [GROUP_W-1:0] write_group = address_group(aw_addr_reg);
  wire [5:0] write_offset = {aw_addr_reg[5:2], 2'b00};
  wire [ADDR_W-1:0] write_word = {aw_addr_reg[ADDR_W-1:2], 2'b00};
  wire [GROUP_W-1:0] wdata_group = w_data_reg[`RISK_POS_SELECT_GROUP];
  wire [`RISK_EXP_W-1:0] wdata_exp = w_data_reg[`RISK_POS_SELECT_EXP];
  wire select_in_range = ({1'b0, wdata_group} < GROUP_LIMIT) && (wdata_exp <= LAST_EXP);
  wire max_qty_in_range = w_data_reg[DATA_W-1:`RISK_QTY_W] == {(DATA_W - `RISK_QTY_W) {1'b0}};

  reg write_ok;
  reg write_control;
  reg write_status;
  reg write_irq_enable;
  reg write_pos_select;
  reg write_adjust;
  reg write_g_ctrl;
  reg write_g_mask;
  reg write_g_max_qty;
  reg write_g_band;
  reg write_g_long;
  reg write_g_short;
  reg write_g_throttle;

  always @(*) begin
    write_control = 1'b0;
    write_status = 1'b0;
    write_irq_enable = 1'b0;
    write_pos_select = 1'b0;
    write_adjust = 1'b0;
    write_g_ctrl = 1'b0;
    write_g_mask = 1'b0;
    write_g_max_qty = 1'b0;
    write_g_band = 1'b0;
    write_g_long = 1'b0;
    write_g_short = 1'b0;
    write_g_throttle = 1'b0;

    if (write_in_group) begin
      case (write_offset)
        `RISK_REG_G_CTRL: write_g_ctrl = 1'b1;
        `RISK_REG_G_MASK: write_g_mask = 1'b1;
        `RISK_REG_G_MAX_QTY: write_g_max_qty = max_qty_in_range;
        `RISK_REG_G_BAND: write_g_band = 1'b1;
        `RISK_REG_G_LONG: write_g_long = 1'b1;
        `RISK_REG_G_SHORT: write_g_short = 1'b1;
        `RISK_REG_G_THROTTLE: write_g_throttle = 1'b1;
        default: ;
      endcase
    end else begin
      case (write_word)
        `RISK_REG_CONTROL: write_control = 1'b1;
        `RISK_REG_STATUS: write_status = 1'b1;
        `RISK_REG_IRQ_ENABLE: write_irq_enable = 1'b1;
        `RISK_REG_POS_SELECT: write_pos_select = select_in_range;
        `RISK_REG_POS_ADJUST: write_adjust = 1'b1;
        default: ;
      endcase
    end

    write_ok = write_control || write_status || write_irq_enable || write_pos_select ||
               write_adjust || write_g_ctrl || write_g_mask || write_g_max_qty ||
               write_g_band || write_g_long || write_g_short || write_g_throttle;
  end

  // An adjustment holds its write until the intake takes it. Every other
  // write completes at the edge after the later handshake.
  wire write_done = write_apply && (!write_adjust || adj_accept);
  wire write_set = write_apply && !write_adjust;

  // Events
  wire ev_order = ev_valid && (ev_kind == `RISK_KIND_ORDER);
  wire ev_exec = ev_valid && (ev_kind == `RISK_KIND_EXEC);
  wire ev_adjust = ev_valid && (ev_kind == `RISK_KIND_ADJUST);
  wire ev_checked = ev_order && ((ev_op == `RISK_OP_NEW) || (ev_op == `RISK_OP_REPLACE));
  wire count_cancel = ev_order && ev_pass && (ev_op == `RISK_OP_CANCEL);
  wire count_overfill = ev_exec && ev_overfill;
  wire count_unexpected = ev_exec && ev_unexpected;
  wire count_saturation = (ev_exec || ev_adjust) && ev_saturated;
  wire error_event = count_overfill || count_unexpected || count_saturation;

  wire [`RISK_STATUS_W-1:0] status_set;
  assign status_set[`RISK_STATUS_OVERFILL]   = count_overfill;
  assign status_set[`RISK_STATUS_UNEXPECTED] = count_unexpected;
  assign status_set[`RISK_STATUS_SATURATED]  = count_saturation;
  wire [`RISK_STATUS_W-1:0] status_clear =
      (write_set && write_status) ? w_data_reg[`RISK_STATUS_W-1:0] : {`RISK_STATUS_W{1'b0}};

  // Write channel
  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg <= 1'b0;
      aw_addr_reg <= {ADDR_W{1'b0}};
      w_full_reg <= 1'b0;
      w_data_reg <= {DATA_W{1'b0}};
      adjust_wait_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= `RISK_RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr;
      end else if (write_done) begin
        aw_full_reg <= 1'b0;
      end

      if (w_take) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
      end else if (write_done) begin
        w_full_reg <= 1'b0;
      end

      if (write_done && write_adjust) begin
        adjust_wait_reg <= 1'b1;
      end else if (ev_adjust) begin
        adjust_wait_reg <= 1'b0;
      end

      if (write_set) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= write_ok ? `RISK_RESP_OKAY : `RISK_RESP_SLVERR;
      end else if (adjust_wait_reg && ev_adjust) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= `RISK_RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // Global registers. A hardware set meeting a software clear or write at
  // one edge leaves the bit set.
  always @(posedge clk) begin
    if (rst) begin
      control_kill_reg <= 1'b1;
      kill_on_error_reg <= 1'b0;
      status_reg <= {`RISK_STATUS_W{1'b0}};
      irq_enable_reg <= {`RISK_STATUS_W{1'b0}};
      pos_select_group_reg <= {GROUP_W{1'b0}};
      pos_select_exp_reg <= {`RISK_EXP_W{1'b0}};
    end else begin
      if (kill_on_error_reg && error_event) begin
        control_kill_reg <= 1'b1;
      end else if (write_set && write_control) begin
        control_kill_reg <= w_data_reg[`RISK_CONTROL_KILL];
      end

      if (write_set && write_control) begin
        kill_on_error_reg <= w_data_reg[`RISK_CONTROL_KILL_ON_ERROR];
      end

      status_reg <= (status_reg & ~status_clear) | status_set;

      if (write_set && write_irq_enable) begin
        irq_enable_reg <= w_data_reg[`RISK_STATUS_W-1:0];
      end

      if (write_set && write_pos_select) begin
        pos_select_group_reg <= wdata_group;
        pos_select_exp_reg   <= wdata_exp;
      end
    end
  end

  // Global counters
  always @(posedge clk) begin : reason_count
    integer r;
    if (rst) begin
      cancels_reg <= {COUNT_W{1'b0}};
      reports_reg <= {COUNT_W{1'b0}};
      overfills_reg <= {COUNT_W{1'b0}};
      unexpected_reg <= {COUNT_W{1'b0}};
      saturations_reg <= {COUNT_W{1'b0}};
      for (r = 1; r <= LAST_REASON; r = r + 1) begin
        rejects_reg[r] <= {COUNT_W{1'b0}};
      end
    end else begin
      if (count_cancel) begin
        cancels_reg <= cancels_reg + 1'b1;
      end
      if (ev_exec) begin
        reports_reg <= reports_reg + 1'b1;
      end
      if (count_overfill) begin
        overfills_reg <= overfills_reg + 1'b1;
      end
      if (count_unexpected) begin
        unexpected_reg <= unexpected_reg + 1'b1;
      end
      if (count_saturation) begin
        saturations_reg <= saturations_reg + 1'b1;
      end
      for (r = 1; r <= LAST_REASON; r = r + 1) begin
        if (ev_order && !ev_pass && (ev_reason == r[`RISK_REASON_W-1:0])) begin
          rejects_reg[r] <= rejects_reg[r] + 1'b1;
        end
      end
    end
  end

  // Group registers
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : group
      wire write_here = write_set && (write_group == g[GROUP_W-1:0]);
      wire checked_here = ev_checked && (ev_group == g[GROUP_W-1:0]);
      wire drop_here = ref_drop_valid && (ref_drop_group == g[GROUP_W-1:0]);

      reg group_kill_reg;
      reg ref_required_reg;
      reg [MASK_W-1:0] mask_reg;
      reg [`RISK_QTY_W-1:0] max_qty_reg;
      reg [`RISK_BAND_W-1:0] band_reg;
      reg [`RISK_LIMIT_W-1:0] long_reg;
      reg [`RISK_LIMIT_W-1:0] short_reg;
      reg [`RISK_BURST_W-1:0] burst_reg;
      reg [`RISK_PERIOD_W-1:0] period_reg;
      reg [COUNT_W-1:0] passed_reg;
      reg [COUNT_W-1:0] rejected_reg;
      reg [COUNT_W-1:0] ref_drops_reg;

      always @(posedge clk) begin
        if (rst) begin
          group_kill_reg <= 1'b0;
          ref_required_reg <= 1'b0;
          mask_reg <= MASK_RESET;
          max_qty_reg <= {`RISK_QTY_W{1'b0}};
          band_reg <= {`RISK_BAND_W{1'b0}};
          long_reg <= {`RISK_LIMIT_W{1'b0}};
          short_reg <= {`RISK_LIMIT_W{1'b0}};
          burst_reg <= {`RISK_BURST_W{1'b0}};
          period_reg <= {`RISK_PERIOD_W{1'b0}};
        end else if (write_here) begin
          if (write_g_ctrl) begin
            group_kill_reg   <= w_data_reg[`RISK_G_CTRL_KILL];
            ref_required_reg <= w_data_reg[`RISK_G_CTRL_REF_REQUIRED];
          end
          if (write_g_mask) begin
            mask_reg <= w_data_reg[MASK_W-1:0];
          end
          if (write_g_max_qty) begin
            max_qty_reg <= w_data_reg[`RISK_QTY_W-1:0];
          end
          if (write_g_band) begin
            band_reg <= w_data_reg;
          end
          if (write_g_long) begin
            long_reg <= w_data_reg;
          end
          if (write_g_short) begin
            short_reg <= w_data_reg;
          end
          if (write_g_throttle) begin
            burst_reg  <= w_data_reg[`RISK_THROTTLE_BURST];
            period_reg <= w_data_reg[`RISK_THROTTLE_PERIOD];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          passed_reg <= {COUNT_W{1'b0}};
          rejected_reg <= {COUNT_W{1'b0}};
          ref_drops_reg <= {COUNT_W{1'b0}};
        end else begin
          if (checked_here && ev_pass) begin
            passed_reg <= passed_reg + 1'b1;
          end
          if (checked_here && !ev_pass) begin
            rejected_reg <= rejected_reg + 1'b1;
          end
          if (drop_here) begin
            ref_drops_reg <= ref_drops_reg + 1'b1;
          end
        end
      end

      wire [`RISK_CFG_W-1:0] cfg_row;
      assign cfg_row[`RISK_CFG_KILL] = group_kill_reg;
      assign cfg_row[`RISK_CFG_REF_REQUIRED] = ref_required_reg;
      assign cfg_row[`RISK_CFG_MASK] = mask_reg;
      assign cfg_row[`RISK_CFG_MAX_QTY] = max_qty_reg;
      assign cfg_row[`RISK_CFG_BAND] = band_reg;
      assign cfg_row[`RISK_CFG_LONG] = long_reg;
      assign cfg_row[`RISK_CFG_SHORT] = short_reg;
      assign group_cfgs[g*`RISK_CFG_W+:`RISK_CFG_W] = cfg_row;

      assign group_rows[g*ROW_W+:ROW_W] = {
        ref_state[g*`RISK_REF_STATE_W+:`RISK_REF_STATE_W],
        ref_drops_reg,
        rejected_reg,
        passed_reg,
        period_reg,
        burst_reg
      };
    end
  endgenerate

  // Group select by AND-OR, all zeros for a group outside the instance
  function automatic [`RISK_CFG_W-1:0] cfg_of;
    input [GROUPS*`RISK_CFG_W-1:0] cfgs;
    input [GROUP_W-1:0] index;
    integer k;
    begin
      cfg_of = {`RISK_CFG_W{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        cfg_of = cfg_of | (cfgs[k*`RISK_CFG_W+:`RISK_CFG_W] & {`RISK_CFG_W{index == k[GROUP_W-1:0]}});
      end
    end
  endfunction

  function automatic [ROW_W-1:0] row_of;
    input [GROUPS*ROW_W-1:0] rows;
    input [GROUP_W-1:0] index;
    integer k;
    begin
      row_of = {ROW_W{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        row_of = row_of | (rows[k*ROW_W+:ROW_W] & {ROW_W{index == k[GROUP_W-1:0]}});
      end
    end
  endfunction

  // Read decode from the held address
  wire read_in_group = address_in_group(read_addr_reg);
  wire [GROUP_W-1:0] read_group = address_group(read_addr_reg);
  wire [5:0] read_offset = {read_addr_reg[5:2], 2'b00};
  wire read_in_reasons = address_in_reasons(read_addr_reg);
  wire [`RISK_REASON_W-1:0] read_reason = read_addr_reg[6:2];
  wire [ADDR_W-1:0] read_word = {read_addr_reg[ADDR_W-1:2], 2'b00};
  wire [ROW_W-1:0] read_row = row_of(group_rows, read_group);
  wire [`RISK_CFG_W-1:0] read_cfg = cfg_of(group_cfgs, read_group);

  // Only reasons 1 to 17 have a counter
  reg [DATA_W-1:0] reason_word;

  always @(*) begin : reason_select
    integer r;
    reason_word = {DATA_W{1'b0}};
    for (r = 1; r <= LAST_REASON; r = r + 1) begin
      reason_word = reason_word | (rejects_reg[r] & {DATA_W{read_reason == r[`RISK_REASON_W-1:0]}});
    end
  end

  reg [DATA_W-1:0] read_data;
  reg read_ok;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    read_ok   = 1'b1;

    if (read_in_group) begin
      case (read_offset)
        `RISK_REG_G_CTRL: begin
          read_data[`RISK_G_CTRL_KILL] = read_cfg[`RISK_CFG_KILL];
          read_data[`RISK_G_CTRL_REF_REQUIRED] = read_cfg[`RISK_CFG_REF_REQUIRED];
        end
        `RISK_REG_G_MASK: read_data[MASK_W-1:0] = read_cfg[`RISK_CFG_MASK];
        `RISK_REG_G_MAX_QTY: read_data[`RISK_QTY_W-1:0] = read_cfg[`RISK_CFG_MAX_QTY];
        `RISK_REG_G_BAND: read_data = read_cfg[`RISK_CFG_BAND];
        `RISK_REG_G_LONG: read_data = read_cfg[`RISK_CFG_LONG];
        `RISK_REG_G_SHORT: read_data = read_cfg[`RISK_CFG_SHORT];
        `RISK_REG_G_THROTTLE: begin
          read_data[`RISK_THROTTLE_BURST]  = read_row[ROW_BURST+:`RISK_BURST_W];
          read_data[`RISK_THROTTLE_PERIOD] = read_row[ROW_PERIOD+:`RISK_PERIOD_W];
        end
        `RISK_REG_G_REF_STATE:
        read_data[`RISK_REF_STATE_W-1:0] = read_row[ROW_REF_STATE+:`RISK_REF_STATE_W];
        `RISK_REG_G_PASSED: read_data = read_row[ROW_PASSED+:COUNT_W];
        `RISK_REG_G_REJECTED: read_data = read_row[ROW_REJECTED+:COUNT_W];
        `RISK_REG_G_REF_DROPS: read_data = read_row[ROW_REF_DROPS+:COUNT_W];
        default: read_ok = 1'b0;
      endcase
    end else if (read_in_reasons) begin
      read_data = reason_word;
    end else begin
      case (read_word)
        `RISK_REG_ID: read_data = `RISK_ID_VALUE;
        `RISK_REG_INFO: read_data[11:0] = {INFO_SLOTS, INFO_GROUPS};
        `RISK_REG_CONTROL: begin
          read_data[`RISK_CONTROL_KILL] = control_kill_reg;
          read_data[`RISK_CONTROL_KILL_ON_ERROR] = kill_on_error_reg;
        end
        `RISK_REG_STATUS: begin
          read_data[`RISK_STATUS_W-1:0]   = status_reg;
          read_data[`RISK_STATUS_KILL_IN] = kill_sync;
        end
        `RISK_REG_IRQ_ENABLE: read_data[`RISK_STATUS_W-1:0] = irq_enable_reg;
        `RISK_REG_CANCELS: read_data = cancels_reg;
        `RISK_REG_REPORTS: read_data = reports_reg;
        `RISK_REG_OVERFILLS: read_data = overfills_reg;
        `RISK_REG_UNEXPECTED: read_data = unexpected_reg;
        `RISK_REG_SATURATIONS: read_data = saturations_reg;
        `RISK_REG_POS_SELECT: begin
          read_data[`RISK_POS_SELECT_GROUP] = pos_select_group_reg;
          read_data[`RISK_POS_SELECT_EXP]   = pos_select_exp_reg;
        end
        `RISK_REG_POS_LO: read_data = pos_rd_position[DATA_W-1:0];
        `RISK_REG_POS_HI:
        read_data = {{(DATA_W - POS_HIGH_W) {position_high_reg[POS_HIGH_W-1]}}, position_high_reg};
        `RISK_REG_BUY_LO: read_data = pos_rd_buy[DATA_W-1:0];
        `RISK_REG_BUY_HI: read_data[OPEN_HIGH_W-1:0] = buy_high_reg;
        `RISK_REG_SELL_LO: read_data = pos_rd_sell[DATA_W-1:0];
        `RISK_REG_SELL_HI: read_data[OPEN_HIGH_W-1:0] = sell_high_reg;
        default: read_ok = 1'b0;
      endcase
    end
  end

  // Read channel. A _LO read keeps the upper bits of the same sample for
  // the matching _HI read.
  always @(posedge clk) begin
    if (rst) begin
      read_busy_reg <= 1'b0;
      read_addr_reg <= {ADDR_W{1'b0}};
      rvalid_reg <= 1'b0;
      rresp_reg <= `RISK_RESP_OKAY;
      rdata_reg <= {DATA_W{1'b0}};
      position_high_reg <= {POS_HIGH_W{1'b0}};
      buy_high_reg <= {OPEN_HIGH_W{1'b0}};
      sell_high_reg <= {OPEN_HIGH_W{1'b0}};
    end else begin
      read_busy_reg <= read_take;
      if (read_take) begin
        read_addr_reg <= s_axil_araddr;
      end

      if (read_busy_reg) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= read_ok ? `RISK_RESP_OKAY : `RISK_RESP_SLVERR;
        rdata_reg  <= read_data;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end

      if (read_busy_reg && (read_word == `RISK_REG_POS_LO)) begin
        position_high_reg <= pos_rd_position[`RISK_POS_W-1:DATA_W];
      end
      if (read_busy_reg && (read_word == `RISK_REG_BUY_LO)) begin
        buy_high_reg <= pos_rd_buy[`RISK_OPEN_W-1:DATA_W];
      end
      if (read_busy_reg && (read_word == `RISK_REG_SELL_LO)) begin
        sell_high_reg <= pos_rd_sell[`RISK_OPEN_W-1:DATA_W];
      end
    end
  end

  // Configuration read port
  assign cfg_data = cfg_of(group_cfgs, cfg_group);

  // Pulses in the cycle before the write takes effect
  assign thr_write = write_set && write_g_throttle;
  assign thr_group = write_group;
  assign thr_burst = w_data_reg[`RISK_THROTTLE_BURST];
  assign thr_period = w_data_reg[`RISK_THROTTLE_PERIOD];

  assign adj_valid = write_apply && write_adjust;
  assign adj_group = pos_select_group_reg;
  assign adj_exp = pos_select_exp_reg;
  assign adj_amount = w_data_reg;

  assign pos_rd_group = pos_select_group_reg;
  assign pos_rd_exp = pos_select_exp_reg;
  assign control_kill = control_kill_reg;

  assign irq = !rst && |(status_reg & irq_enable_reg);

endmodule
