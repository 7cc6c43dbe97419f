// Order-book builder configuration and status registers
//
// The AXI4-Lite slave answers a write one cycle after it is accepted and a
// read two cycles after. Counter clears, ceilings, enables and the depth side
// are applied from a registered copy of the write, in the same cycle as the
// registered copies of the counted events, and a read samples them in the
// cycle after its acceptance. The sticky bits, the interrupt enables and the
// depth read change at the edge of their own write or event, and a read
// samples them with the other units' status in its accept cycle, so every
// read sees exactly the writes and events of the cycles before its own.
`include "adm_book_defs.vh"

module adm_book_csr #(
    parameter GROUPS = 16,
    parameter BUCKET_BITS = 12,
    parameter LEAF_BITS = 10
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    // Address bits 1:0, protection and strobes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOOK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    input wire [`BOOK_AXIL_DATA_W-1:0] s_axil_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOOK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`BOOK_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    output wire irq,

    // Counted cases
    input wire ingress_count_valid,
    input wire [`BOOK_GROUP_W-1:0] ingress_count_group,
    input wire [`BOOK_CODE_W-1:0] ingress_count_code,
    input wire order_report_valid,
    input wire [`BOOK_GROUP_W-1:0] order_report_group,
    input wire [`BOOK_CODE_W-1:0] order_report_code,
    input wire level_report_valid,
    input wire [`BOOK_GROUP_W-1:0] level_report_group,
    input wire [`BOOK_CODE_W-1:0] level_report_code,

    // Group state and table use
    input wire [GROUPS*`BOOK_STATE_W-1:0] group_state,
    input wire sweep_busy,
    output wire [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_ceiling,
    input wire [GROUPS*`BOOK_ORDER_COUNT_W-1:0] order_count,
    output wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] leaf_ceiling,
    input wire [GROUPS*`BOOK_LEAF_COUNT_W-1:0] group_leaves,
    input wire [`BOOK_LEAF_COUNT_W-1:0] free_leaves,

    // Publisher controls
    output wire [GROUPS-1:0] publish_enable,
    output wire republish_valid,
    output wire [GROUPS-1:0] republish_mask,
    output wire seq_write_valid,
    output wire [`BOOK_GROUP_W-1:0] seq_write_group,
    output wire [`BOOK_SEQ_W-1:0] seq_write_value,
    input wire [GROUPS*`BOOK_SEQ_W-1:0] out_seq,

    // Depth reads
    output wire depth_req_valid,
    input wire depth_req_ready,
    output wire [`BOOK_GROUP_W-1:0] depth_req_group,
    output wire [`BOOK_ENTRY_W-1:0] depth_req_entry,
    output wire [7:0] depth_req_level,
    input wire depth_done,
    input wire depth_found,
    input wire [`BOOK_PRICE_W-1:0] depth_price,
    input wire [`BOOK_LQTY_W-1:0] depth_qty
);

  localparam ADDR_W = `BOOK_AXIL_ADDR_W;
  localparam DATA_W = `BOOK_AXIL_DATA_W;
  localparam GROUP_W = `BOOK_GROUP_W;
  localparam CODE_W = `BOOK_CODE_W;
  localparam COUNT_W = `BOOK_COUNTER_W;
  localparam CODES = `BOOK_CODES;
  localparam GROUP_CODES = `BOOK_GROUP_CODES;
  localparam COUNTERS = GROUPS * GROUP_CODES;
  localparam ORDER_W = `BOOK_ORDER_COUNT_W;
  localparam LEAF_W = `BOOK_LEAF_COUNT_W;
  localparam SEQ_W = `BOOK_SEQ_W;
  localparam ENTRY_W = `BOOK_ENTRY_W;
  localparam LQTY_HIGH_W = `BOOK_LQTY_W - DATA_W;
  localparam BLOCK_W = ADDR_W - 6;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [DATA_W-1:0] ID_VALUE = 32'h41444d30;

  // Register selects, one per register kind
  localparam SELECT_W = 5;
  localparam [SELECT_W-1:0] SEL_NONE = 5'd0;
  localparam [SELECT_W-1:0] SEL_ID = 5'd1;
  localparam [SELECT_W-1:0] SEL_INFO = 5'd2;
  localparam [SELECT_W-1:0] SEL_UNROUTED = 5'd3;
  localparam [SELECT_W-1:0] SEL_STATUS = 5'd4;
  localparam [SELECT_W-1:0] SEL_STICKY = 5'd5;
  localparam [SELECT_W-1:0] SEL_IRQ_ENABLE = 5'd6;
  localparam [SELECT_W-1:0] SEL_RECOVERY = 5'd7;
  localparam [SELECT_W-1:0] SEL_PUBLISH_ENABLE = 5'd8;
  localparam [SELECT_W-1:0] SEL_REPUBLISH = 5'd9;
  localparam [SELECT_W-1:0] SEL_FREE_LEAVES = 5'd10;
  localparam [SELECT_W-1:0] SEL_DEPTH_SIDE = 5'd11;
  localparam [SELECT_W-1:0] SEL_DEPTH_CTRL = 5'd12;
  localparam [SELECT_W-1:0] SEL_DEPTH_PRICE = 5'd13;
  localparam [SELECT_W-1:0] SEL_DEPTH_QTY = 5'd14;
  localparam [SELECT_W-1:0] SEL_DEPTH_QTY_HI = 5'd15;
  localparam [SELECT_W-1:0] SEL_STATE = 5'd16;
  localparam [SELECT_W-1:0] SEL_OUT_SEQ = 5'd17;
  localparam [SELECT_W-1:0] SEL_ORDER_CEILING = 5'd18;
  localparam [SELECT_W-1:0] SEL_LEAF_CEILING = 5'd19;
  localparam [SELECT_W-1:0] SEL_ORDER_COUNT = 5'd20;
  localparam [SELECT_W-1:0] SEL_LEAF_COUNT = 5'd21;
  localparam [SELECT_W-1:0] SEL_COUNTER = 5'd22;

  // Word index of each global register (address bits 5:2 of block 0)
  localparam [3:0] WORD_ID = 4'h0;
  localparam [3:0] WORD_INFO = 4'h1;
  localparam [3:0] WORD_UNROUTED = 4'h2;
  localparam [3:0] WORD_STATUS = 4'h3;
  localparam [3:0] WORD_STICKY = 4'h4;
  localparam [3:0] WORD_IRQ_ENABLE = 4'h5;
  localparam [3:0] WORD_RECOVERY = 4'h6;
  localparam [3:0] WORD_PUBLISH_ENABLE = 4'h7;
  localparam [3:0] WORD_REPUBLISH = 4'h8;
  localparam [3:0] WORD_FREE_LEAVES = 4'h9;
  localparam [3:0] WORD_DEPTH_SIDE = 4'hc;
  localparam [3:0] WORD_DEPTH_CTRL = 4'hd;
  localparam [3:0] WORD_DEPTH_PRICE = 4'he;
  localparam [3:0] WORD_DEPTH_QTY = 4'hf;

  // Word index within a group block
  localparam [3:0] WORD_STATE = 4'h0;
  localparam [3:0] WORD_OUT_SEQ = 4'h1;
  localparam [3:0] WORD_ORDER_CEILING = 4'h2;
  localparam [3:0] WORD_LEAF_CEILING = 4'h3;
  localparam [3:0] WORD_ORDER_COUNT = 4'h4;
  localparam [3:0] WORD_LEAF_COUNT = 4'h5;
  localparam [3:0] WORD_FIRST_COUNTER = 4'h6;

  localparam [BLOCK_W-1:0] FIRST_GROUP_BLOCK = 6'h04;
  localparam [BLOCK_W:0] GROUP_BLOCK_END = {1'b0, FIRST_GROUP_BLOCK} + GROUPS[BLOCK_W:0];
  localparam [GROUP_W:0] GROUP_LIMIT = GROUPS[GROUP_W:0];
  localparam [ENTRY_W-1:0] LAST_ENTRY = `BOOK_ENTRIES - 1;
  localparam [DATA_W-1:0] ORDER_CEILING_MAX = 32'd16384;
  localparam [DATA_W-1:0] LEAF_CEILING_MAX = 32'd1 << LEAF_BITS;
  localparam [ORDER_W-1:0] ORDER_CEILING_RESET = `BOOK_ORDER_CAPACITY;
  localparam [LEAF_W-1:0] LEAF_CEILING_RESET = LEAF_CEILING_MAX[LEAF_W-1:0];
  localparam [7:0] INFO_GROUPS = GROUPS[7:0];
  localparam [3:0] INFO_BUCKET_BITS = BUCKET_BITS[3:0];
  localparam [3:0] INFO_LEAF_BITS = LEAF_BITS[3:0];

  // Depth side fields
  localparam DEPTH_GROUP_LSB = 0;
  localparam DEPTH_ENTRY_LSB = 8;
  localparam DEPTH_LEVEL_LSB = 16;

  // Address decode shared by both channels. Each function takes a whole
  // address and looks at its own bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic address_in_group;
    input [ADDR_W-1:0] address;
    begin
      address_in_group = ({1'b0, address[ADDR_W-1:6]} >= {1'b0, FIRST_GROUP_BLOCK}) &&
                         ({1'b0, address[ADDR_W-1:6]} < GROUP_BLOCK_END);
    end
  endfunction

  function automatic [GROUP_W-1:0] address_group;
    input [ADDR_W-1:0] address;
    reg [BLOCK_W-1:0] block;
    begin
      block = address[ADDR_W-1:6] - FIRST_GROUP_BLOCK;
      address_group = block[GROUP_W-1:0];
    end
  endfunction

  function automatic [CODE_W-1:0] address_code;
    input [ADDR_W-1:0] address;
    begin
      address_code = address[5:2] - WORD_FIRST_COUNTER;
    end
  endfunction

  function automatic [SELECT_W-1:0] address_select;
    input [ADDR_W-1:0] address;
    begin
      address_select = SEL_NONE;
      if (address_in_group(address)) begin
        case (address[5:2])
          WORD_STATE: address_select = SEL_STATE;
          WORD_OUT_SEQ: address_select = SEL_OUT_SEQ;
          WORD_ORDER_CEILING: address_select = SEL_ORDER_CEILING;
          WORD_LEAF_CEILING: address_select = SEL_LEAF_CEILING;
          WORD_ORDER_COUNT: address_select = SEL_ORDER_COUNT;
          WORD_LEAF_COUNT: address_select = SEL_LEAF_COUNT;
          default: address_select = SEL_COUNTER;
        endcase
      end else if (address[ADDR_W-1:6] == {BLOCK_W{1'b0}}) begin
        case (address[5:2])
          WORD_ID: address_select = SEL_ID;
          WORD_INFO: address_select = SEL_INFO;
          WORD_UNROUTED: address_select = SEL_UNROUTED;
          WORD_STATUS: address_select = SEL_STATUS;
          WORD_STICKY: address_select = SEL_STICKY;
          WORD_IRQ_ENABLE: address_select = SEL_IRQ_ENABLE;
          WORD_RECOVERY: address_select = SEL_RECOVERY;
          WORD_PUBLISH_ENABLE: address_select = SEL_PUBLISH_ENABLE;
          WORD_REPUBLISH: address_select = SEL_REPUBLISH;
          WORD_FREE_LEAVES: address_select = SEL_FREE_LEAVES;
          WORD_DEPTH_SIDE: address_select = SEL_DEPTH_SIDE;
          WORD_DEPTH_CTRL: address_select = SEL_DEPTH_CTRL;
          WORD_DEPTH_PRICE: address_select = SEL_DEPTH_PRICE;
          WORD_DEPTH_QTY: address_select = SEL_DEPTH_QTY;
          default: address_select = SEL_NONE;
        endcase
      end else if (address[ADDR_W-1:2] == {{(BLOCK_W - 1) {1'b0}}, 1'b1, 4'h0}) begin
        address_select = SEL_DEPTH_QTY_HI;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturating counter step, where a clear comes before the increments
  function automatic [COUNT_W-1:0] count_next;
    input [COUNT_W-1:0] value;
    input clear;
    input [1:0] increment;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(COUNT_W - 1) {1'b0}}, increment};
      if (clear) begin
        count_next = {{(COUNT_W - 2) {1'b0}}, increment};
      end else if (sum[COUNT_W]) begin
        count_next = {COUNT_W{1'b1}};
      end else begin
        count_next = sum[COUNT_W-1:0];
      end
    end
  endfunction

  // Group field select by AND-OR, for any field width
  function automatic [DATA_W-1:0] group_word;
    input [GROUPS*DATA_W-1:0] words;
    input [GROUP_W-1:0] index;
    integer k;
    begin
      group_word = {DATA_W{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        group_word = group_word | (words[k*DATA_W+:DATA_W] & {DATA_W{index == k[GROUP_W-1:0]}});
      end
    end
  endfunction

  // Write channel
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  // Accepted write waiting to be applied
  reg [SELECT_W-1:0] apply_select_reg;
  reg [GROUP_W-1:0] apply_group_reg;
  reg [CODE_W-1:0] apply_code_reg;
  reg [DATA_W-1:0] apply_data_reg;

  // Registered events
  reg ingress_valid_reg;
  reg [GROUP_W-1:0] ingress_group_reg;
  reg [CODE_W-1:0] ingress_code_reg;
  reg order_valid_reg;
  reg [GROUP_W-1:0] order_group_reg;
  reg [CODE_W-1:0] order_code_reg;
  reg level_valid_reg;
  reg [GROUP_W-1:0] level_group_reg;
  reg [CODE_W-1:0] level_code_reg;

  // Global registers
  reg [CODES-1:0] sticky_reg;
  reg [CODES-1:0] irq_enable_reg;
  reg irq_reg;
  reg [COUNT_W-1:0] unrouted_reg;
  reg [GROUPS-1:0] publish_enable_reg;
  reg [GROUP_W-1:0] depth_side_group_reg;
  reg [ENTRY_W-1:0] depth_side_entry_reg;
  reg [7:0] depth_side_level_reg;

  // Depth read in progress and its result
  reg depth_busy_reg;
  reg depth_req_valid_reg;
  reg [GROUP_W-1:0] depth_req_group_reg;
  reg [ENTRY_W-1:0] depth_req_entry_reg;
  reg [7:0] depth_req_level_reg;
  reg depth_found_reg;
  reg [`BOOK_PRICE_W-1:0] depth_price_reg;
  reg [`BOOK_LQTY_W-1:0] depth_qty_reg;

  // Read channel
  reg read_busy_reg;
  reg [SELECT_W-1:0] read_select_reg;
  reg [GROUP_W-1:0] read_group_reg;
  reg [CODE_W-1:0] read_code_reg;
  reg [DATA_W-1:0] read_early_reg;
  reg rvalid_reg;
  reg [1:0] rresp_reg;
  reg [DATA_W-1:0] rdata_reg;

  // Group registers, flattened for the read select and the ports
  wire [COUNTERS*COUNT_W-1:0] counters;
  wire [GROUPS*DATA_W-1:0] order_ceiling_words;
  wire [GROUPS*DATA_W-1:0] leaf_ceiling_words;

  // Handshakes. Ready and valid are held low through the first cycle of a
  // reset, before the flops have seen it.
  wire write_accept = !rst && s_axil_awvalid && s_axil_wvalid && !bvalid_reg;
  wire read_accept = s_axil_arvalid && s_axil_arready;

  assign s_axil_awready = write_accept;
  assign s_axil_wready  = write_accept;
  assign s_axil_bvalid  = bvalid_reg && !rst;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = !rst && !read_busy_reg && !rvalid_reg;
  assign s_axil_rvalid  = rvalid_reg && !rst;
  assign s_axil_rresp   = rresp_reg;
  assign s_axil_rdata   = rdata_reg;

  // Write decode
  wire [SELECT_W-1:0] write_select = address_select(s_axil_awaddr);
  wire [GROUP_W-1:0] wdata_depth_group = s_axil_wdata[DEPTH_GROUP_LSB+:GROUP_W];
  wire [ENTRY_W-1:0] wdata_depth_entry = s_axil_wdata[DEPTH_ENTRY_LSB+:ENTRY_W];
  wire depth_side_in_range = ({1'b0, wdata_depth_group} < GROUP_LIMIT) &&
                             (wdata_depth_entry <= LAST_ENTRY);

  reg write_ok;

  always @(*) begin
    case (write_select)
      SEL_UNROUTED: write_ok = 1'b1;
      SEL_STICKY: write_ok = 1'b1;
      SEL_IRQ_ENABLE: write_ok = 1'b1;
      SEL_PUBLISH_ENABLE: write_ok = 1'b1;
      SEL_REPUBLISH: write_ok = 1'b1;
      SEL_DEPTH_SIDE: write_ok = depth_side_in_range;
      SEL_DEPTH_CTRL: write_ok = !depth_busy_reg;
      SEL_OUT_SEQ: write_ok = 1'b1;
      SEL_ORDER_CEILING: write_ok = s_axil_wdata <= ORDER_CEILING_MAX;
      SEL_LEAF_CEILING: write_ok = s_axil_wdata <= LEAF_CEILING_MAX;
      SEL_COUNTER: write_ok = 1'b1;
      default: write_ok = 1'b0;
    endcase
  end

  wire write_take = write_accept && write_ok;

  always @(posedge clk) begin
    if (rst) begin
      bvalid_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
      apply_select_reg <= SEL_NONE;
      apply_group_reg <= {GROUP_W{1'b0}};
      apply_code_reg <= {CODE_W{1'b0}};
      apply_data_reg <= {DATA_W{1'b0}};
    end else begin
      apply_select_reg <= write_take ? write_select : SEL_NONE;

      if (write_accept) begin
        apply_group_reg <= address_group(s_axil_awaddr);
        apply_code_reg <= address_code(s_axil_awaddr);
        apply_data_reg <= s_axil_wdata;
        bvalid_reg <= 1'b1;
        bresp_reg <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // Writes applied a cycle after acceptance
  wire apply_unrouted = apply_select_reg == SEL_UNROUTED;
  wire apply_publish_enable = apply_select_reg == SEL_PUBLISH_ENABLE;
  wire apply_republish = apply_select_reg == SEL_REPUBLISH;
  wire apply_depth_side = apply_select_reg == SEL_DEPTH_SIDE;
  wire apply_out_seq = apply_select_reg == SEL_OUT_SEQ;
  wire apply_order_ceiling = apply_select_reg == SEL_ORDER_CEILING;
  wire apply_leaf_ceiling = apply_select_reg == SEL_LEAF_CEILING;
  wire apply_counter = apply_select_reg == SEL_COUNTER;

  // Event capture
  always @(posedge clk) begin
    if (rst) begin
      ingress_valid_reg <= 1'b0;
      ingress_group_reg <= {GROUP_W{1'b0}};
      ingress_code_reg <= {CODE_W{1'b0}};
      order_valid_reg <= 1'b0;
      order_group_reg <= {GROUP_W{1'b0}};
      order_code_reg <= {CODE_W{1'b0}};
      level_valid_reg <= 1'b0;
      level_group_reg <= {GROUP_W{1'b0}};
      level_code_reg <= {CODE_W{1'b0}};
    end else begin
      ingress_valid_reg <= ingress_count_valid;
      ingress_group_reg <= ingress_count_group;
      ingress_code_reg <= ingress_count_code;
      order_valid_reg <= order_report_valid;
      order_group_reg <= order_report_group;
      order_code_reg <= order_report_code;
      level_valid_reg <= level_report_valid;
      level_group_reg <= level_report_group;
      level_code_reg <= level_report_code;
    end
  end

  // Sticky bits and interrupt. Sticky bits take the events straight from the
  // ports, and a set meeting a clear at one edge leaves the bit set. The
  // interrupt flop is loaded from the next values, so it always equals the
  // OR of the registers beside it.
  wire [CODES-1:0] sticky_set;
  wire [CODES-1:0] sticky_clear;
  wire [CODES-1:0] sticky_next;
  wire [CODES-1:0] irq_enable_next;

  genvar c;
  generate
    for (c = 0; c < CODES; c = c + 1) begin : g_sticky
      assign sticky_set[c] = (ingress_count_valid && (ingress_count_code == c[CODE_W-1:0])) ||
                             (order_report_valid && (order_report_code == c[CODE_W-1:0])) ||
                             (level_report_valid && (level_report_code == c[CODE_W-1:0]));
    end
  endgenerate

  assign sticky_clear = (write_take && (write_select == SEL_STICKY)) ?
      s_axil_wdata[CODES-1:0] : {CODES{1'b0}};
  assign sticky_next = (sticky_reg & ~sticky_clear) | sticky_set;
  assign irq_enable_next = (write_take && (write_select == SEL_IRQ_ENABLE)) ?
      s_axil_wdata[CODES-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (rst) begin
      sticky_reg <= {CODES{1'b0}};
      irq_enable_reg <= {CODES{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      sticky_reg <= sticky_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg <= |(sticky_next & irq_enable_next);
    end
  end

  // Global registers applied a cycle late
  wire unrouted_ingress = ingress_valid_reg && (ingress_code_reg == `BOOK_CODE_UNROUTED);
  wire unrouted_order = order_valid_reg && (order_code_reg == `BOOK_CODE_UNROUTED);
  wire unrouted_level = level_valid_reg && (level_code_reg == `BOOK_CODE_UNROUTED);
  wire [1:0] unrouted_increment = {1'b0, unrouted_ingress} + {1'b0, unrouted_order} +
      {1'b0, unrouted_level};

  always @(posedge clk) begin
    if (rst) begin
      unrouted_reg <= {COUNT_W{1'b0}};
      publish_enable_reg <= {GROUPS{1'b0}};
      depth_side_group_reg <= {GROUP_W{1'b0}};
      depth_side_entry_reg <= {ENTRY_W{1'b0}};
      depth_side_level_reg <= 8'd0;
    end else begin
      unrouted_reg <= count_next(unrouted_reg, apply_unrouted, unrouted_increment);

      if (apply_publish_enable) begin
        publish_enable_reg <= apply_data_reg[GROUPS-1:0];
      end

      if (apply_depth_side) begin
        depth_side_group_reg <= apply_data_reg[DEPTH_GROUP_LSB+:GROUP_W];
        depth_side_entry_reg <= apply_data_reg[DEPTH_ENTRY_LSB+:ENTRY_W];
        depth_side_level_reg <= apply_data_reg[DEPTH_LEVEL_LSB+:8];
      end
    end
  end

  // Depth read. The request is raised at the edge of the DEPTH_CTRL write,
  // so the ingress can order it against the tails of the next cycle.
  wire depth_start = write_take && (write_select == SEL_DEPTH_CTRL);
  wire depth_result = depth_done && depth_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      depth_busy_reg <= 1'b0;
      depth_req_valid_reg <= 1'b0;
      depth_req_group_reg <= {GROUP_W{1'b0}};
      depth_req_entry_reg <= {ENTRY_W{1'b0}};
      depth_req_level_reg <= 8'd0;
      depth_found_reg <= 1'b0;
      depth_price_reg <= {`BOOK_PRICE_W{1'b0}};
      depth_qty_reg <= {`BOOK_LQTY_W{1'b0}};
    end else begin
      if (depth_start) begin
        depth_busy_reg <= 1'b1;
      end else if (depth_result) begin
        depth_busy_reg <= 1'b0;
      end

      if (depth_start) begin
        depth_req_valid_reg <= 1'b1;
        depth_req_group_reg <= depth_side_group_reg;
        depth_req_entry_reg <= depth_side_entry_reg;
        depth_req_level_reg <= depth_side_level_reg;
      end else if (depth_req_ready) begin
        depth_req_valid_reg <= 1'b0;
      end

      // Found reads 0 while a read is running
      if (depth_start) begin
        depth_found_reg <= 1'b0;
      end else if (depth_result) begin
        depth_found_reg <= depth_found;
      end

      if (depth_result) begin
        depth_price_reg <= depth_found ? depth_price : {`BOOK_PRICE_W{1'b0}};
        depth_qty_reg   <= depth_found ? depth_qty : {`BOOK_LQTY_W{1'b0}};
      end
    end
  end

  // Group registers
  genvar g;
  genvar code;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire write_here = apply_group_reg == g[GROUP_W-1:0];
      wire ingress_here = ingress_valid_reg && (ingress_group_reg == g[GROUP_W-1:0]);
      wire order_here = order_valid_reg && (order_group_reg == g[GROUP_W-1:0]);
      wire level_here = level_valid_reg && (level_group_reg == g[GROUP_W-1:0]);

      reg [ORDER_W-1:0] order_ceiling_reg;
      reg [LEAF_W-1:0] leaf_ceiling_reg;

      always @(posedge clk) begin
        if (rst) begin
          order_ceiling_reg <= ORDER_CEILING_RESET;
          leaf_ceiling_reg  <= LEAF_CEILING_RESET;
        end else begin
          if (apply_order_ceiling && write_here) begin
            order_ceiling_reg <= apply_data_reg[ORDER_W-1:0];
          end
          if (apply_leaf_ceiling && write_here) begin
            leaf_ceiling_reg <= apply_data_reg[LEAF_W-1:0];
          end
        end
      end

      assign order_ceiling[g*ORDER_W+:ORDER_W] = order_ceiling_reg;
      assign leaf_ceiling[g*LEAF_W+:LEAF_W] = leaf_ceiling_reg;
      assign order_ceiling_words[g*DATA_W+:DATA_W] = {
        {(DATA_W - ORDER_W) {1'b0}}, order_ceiling_reg
      };
      assign leaf_ceiling_words[g*DATA_W+:DATA_W] = {{(DATA_W - LEAF_W) {1'b0}}, leaf_ceiling_reg};

      // Counters, each with up to three increments in one cycle
      for (code = 0; code < GROUP_CODES; code = code + 1) begin : g_counter
        wire clear = apply_counter && write_here && (apply_code_reg == code[CODE_W-1:0]);
        wire from_ingress = ingress_here && (ingress_code_reg == code[CODE_W-1:0]);
        wire from_order = order_here && (order_code_reg == code[CODE_W-1:0]);
        wire from_level = level_here && (level_code_reg == code[CODE_W-1:0]);
        wire [1:0] increment = {1'b0, from_ingress} + {1'b0, from_order} + {1'b0, from_level};

        reg [COUNT_W-1:0] count_reg;

        always @(posedge clk) begin
          if (rst) begin
            count_reg <= {COUNT_W{1'b0}};
          end else begin
            count_reg <= count_next(count_reg, clear, increment);
          end
        end

        assign counters[(g*GROUP_CODES+code)*COUNT_W+:COUNT_W] = count_reg;
      end
    end
  endgenerate

  // Per-group status as words
  wire [GROUPS*DATA_W-1:0] state_words;
  wire [GROUPS*DATA_W-1:0] out_seq_words;
  wire [GROUPS*DATA_W-1:0] order_count_words;
  wire [GROUPS*DATA_W-1:0] leaf_count_words;
  wire [GROUPS-1:0] recovery;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_status
      wire [`BOOK_STATE_W-1:0] state = group_state[g*`BOOK_STATE_W+:`BOOK_STATE_W];

      assign recovery[g] = state == `BOOK_STATE_STALE;
      assign state_words[g*DATA_W+:DATA_W] = {{(DATA_W - `BOOK_STATE_W) {1'b0}}, state};
      assign out_seq_words[g*DATA_W+:DATA_W] = out_seq[g*SEQ_W+:SEQ_W];
      assign order_count_words[g*DATA_W+:DATA_W] = {
        {(DATA_W - ORDER_W) {1'b0}}, order_count[g*ORDER_W+:ORDER_W]
      };
      assign leaf_count_words[g*DATA_W+:DATA_W] = {
        {(DATA_W - LEAF_W) {1'b0}}, group_leaves[g*LEAF_W+:LEAF_W]
      };
    end
  endgenerate

  // Early read sample, in the accept cycle
  wire [SELECT_W-1:0] read_select = address_select(s_axil_araddr);
  wire [GROUP_W-1:0] read_group = address_group(s_axil_araddr);

  // An OUT_SEQ write accepted in the cycle before reaches the publisher at
  // the end of this one, so the sample takes the written value instead.
  wire out_seq_pending = apply_out_seq && (apply_group_reg == read_group);
  wire [DATA_W-1:0] out_seq_sample = out_seq_pending ? apply_data_reg : group_word(
      out_seq_words, read_group
  );

  reg [DATA_W-1:0] read_early;

  always @(*) begin
    read_early = {DATA_W{1'b0}};
    case (read_select)
      SEL_STATUS: read_early[0] = sweep_busy;
      SEL_STICKY: read_early[CODES-1:0] = sticky_reg;
      SEL_IRQ_ENABLE: read_early[CODES-1:0] = irq_enable_reg;
      SEL_RECOVERY: read_early[GROUPS-1:0] = recovery;
      SEL_FREE_LEAVES: read_early[LEAF_W-1:0] = free_leaves;
      SEL_DEPTH_CTRL: read_early[1:0] = {depth_found_reg, depth_busy_reg};
      SEL_DEPTH_PRICE: read_early = depth_price_reg;
      SEL_DEPTH_QTY: read_early = depth_qty_reg[DATA_W-1:0];
      SEL_DEPTH_QTY_HI: read_early[LQTY_HIGH_W-1:0] = depth_qty_reg[`BOOK_LQTY_W-1:DATA_W];
      SEL_STATE: read_early = group_word(state_words, read_group);
      SEL_OUT_SEQ: read_early = out_seq_sample;
      SEL_ORDER_COUNT: read_early = group_word(order_count_words, read_group);
      SEL_LEAF_COUNT: read_early = group_word(leaf_count_words, read_group);
      default: read_early = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      read_busy_reg   <= 1'b0;
      read_select_reg <= SEL_NONE;
      read_group_reg  <= {GROUP_W{1'b0}};
      read_code_reg   <= {CODE_W{1'b0}};
      read_early_reg  <= {DATA_W{1'b0}};
    end else begin
      read_busy_reg <= read_accept;
      if (read_accept) begin
        read_select_reg <= read_select;
        read_group_reg  <= read_group;
        read_code_reg   <= address_code(s_axil_araddr);
        read_early_reg  <= read_early;
      end
    end
  end

  // Late read select, in the cycle after acceptance
  localparam ROW_W = GROUP_CODES * COUNT_W;

  reg [ROW_W-1:0] counter_row;

  always @(*) begin : counter_row_select
    integer k;
    counter_row = {ROW_W{1'b0}};
    for (k = 0; k < GROUPS; k = k + 1) begin
      counter_row = counter_row |
          (counters[k*ROW_W+:ROW_W] & {ROW_W{read_group_reg == k[GROUP_W-1:0]}});
    end
  end

  // Padded to every value of the code field, so the select stays in range
  wire [(1<<CODE_W)*COUNT_W-1:0] counter_row_padded = {
    {((1 << CODE_W) - GROUP_CODES) * COUNT_W{1'b0}}, counter_row
  };
  wire [COUNT_W-1:0] counter_word = counter_row_padded[read_code_reg*COUNT_W+:COUNT_W];

  reg [DATA_W-1:0] read_data;
  reg read_ok;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    read_ok   = 1'b1;
    case (read_select_reg)
      SEL_ID: read_data = ID_VALUE;
      SEL_INFO: read_data[15:0] = {INFO_LEAF_BITS, INFO_BUCKET_BITS, INFO_GROUPS};
      SEL_UNROUTED: read_data[COUNT_W-1:0] = unrouted_reg;
      SEL_PUBLISH_ENABLE: read_data[GROUPS-1:0] = publish_enable_reg;
      SEL_REPUBLISH: read_data = {DATA_W{1'b0}};
      SEL_DEPTH_SIDE: begin
        read_data[DEPTH_GROUP_LSB+:GROUP_W] = depth_side_group_reg;
        read_data[DEPTH_ENTRY_LSB+:ENTRY_W] = depth_side_entry_reg;
        read_data[DEPTH_LEVEL_LSB+:8] = depth_side_level_reg;
      end
      SEL_ORDER_CEILING: read_data = group_word(order_ceiling_words, read_group_reg);
      SEL_LEAF_CEILING: read_data = group_word(leaf_ceiling_words, read_group_reg);
      SEL_COUNTER: read_data[COUNT_W-1:0] = counter_word;
      SEL_NONE: read_ok = 1'b0;
      default: read_data = read_early_reg;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg <= 1'b0;
      rresp_reg  <= RESP_OKAY;
      rdata_reg  <= {DATA_W{1'b0}};
    end else if (read_busy_reg) begin
      rvalid_reg <= 1'b1;
      rresp_reg  <= read_ok ? RESP_OKAY : RESP_SLVERR;
      rdata_reg  <= read_data;
    end else if (s_axil_rready) begin
      rvalid_reg <= 1'b0;
    end
  end

  // Unit controls
  assign irq = irq_reg && !rst;
  assign publish_enable = publish_enable_reg;
  assign republish_valid = apply_republish;
  assign republish_mask = apply_data_reg[GROUPS-1:0];
  assign seq_write_valid = apply_out_seq;
  assign seq_write_group = apply_group_reg;
  assign seq_write_value = apply_data_reg;

  assign depth_req_valid = depth_req_valid_reg;
  assign depth_req_group = depth_req_group_reg;
  assign depth_req_entry = depth_req_entry_reg;
  assign depth_req_level = depth_req_level_reg;

endmodule
