// Configuration and status registers
//
// The AXI4-Lite slave holds the shadow configuration, the per-group counters
// and the cycle stamp. Every write and every counted event is registered once
// and applied one cycle later, and a read samples the registers in the cycle
// after its acceptance, so a read sees exactly the writes and events of the
// cycles before its own and never one of the same cycle.
`include "adm_defs.vh"

module adm_csr #(
    parameter GROUPS  = 16,
    parameter GROUP_W = 4
) (
    input wire clk,
    input wire rst,
    input wire [3:0] instance_id,

    // AXI4-Lite slave
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    // Address bits 1:0, protection and strobes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ADM_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    // Bits 31:21 are never stored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ADM_AXIL_DATA_W-1:0] s_axil_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    output wire [1:0] s_axil_bresp,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ADM_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire [`ADM_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,

    // Cycle stamp
    output wire [`ADM_TIME_W-1:0] timestamp,

    // Shadow configuration
    output wire cfg_write_valid,
    output wire [GROUP_W-1:0] cfg_write_group,
    input wire [GROUP_W-1:0] cfg_lookup_group,
    output wire [`ADM_COUNT_W-1:0] cfg_lookup_count,
    output wire [`ADM_GENLIM_W-1:0] cfg_lookup_genlim,
    output wire [`ADM_WEIGHT_W-1:0] cfg_lookup_weight,
    output wire [`ADM_MASK_W-1:0] cfg_lookup_bid_mask,
    output wire [`ADM_MASK_W-1:0] cfg_lookup_ask_mask,

    // Group status from ingress
    output wire [GROUP_W-1:0] status_lookup_group,
    input wire [`ADM_STATE_W-1:0] status_lookup_state,
    input wire [`ADM_SEQ_W-1:0] status_lookup_expected,
    input wire [`ADM_SEQ_W-1:0] status_lookup_last,

    // Counted events
    input wire grant_valid,
    input wire [GROUP_W-1:0] grant_group,
    input wire drop_valid,
    input wire [GROUP_W-1:0] drop_group,
    input wire [`ADM_CAUSE_W-1:0] drop_cause,
    input wire pass_valid,
    input wire [GROUP_W-1:0] pass_group,
    input wire [`ADM_SERVICE_W-1:0] pass_service,
    input wire squash_valid,
    input wire [GROUP_W-1:0] squash_group
);

  localparam COUNT_W = 16;
  localparam SLOTS_W = 32;
  localparam BLOCK_W = `ADM_AXIL_ADDR_W - 6;
  localparam [`ADM_AXIL_ADDR_W-1:0] GROUP_BASE = `ADM_REG_GROUP_BASE;
  localparam [`ADM_AXIL_ADDR_W-1:0] ID_ADDRESS = `ADM_REG_ID;
  localparam [`ADM_AXIL_ADDR_W-1:0] INFO_ADDRESS = `ADM_REG_INFO;
  localparam [`ADM_AXIL_ADDR_W-1:0] UNROUTED_ADDRESS = `ADM_REG_UNROUTED;
  localparam [BLOCK_W-1:0] FIRST_BLOCK = GROUP_BASE[`ADM_AXIL_ADDR_W-1:6];
  localparam [BLOCK_W:0] BLOCK_END = {1'b0, FIRST_BLOCK} + GROUPS[BLOCK_W:0];
  localparam [7:0] GROUPS_INFO = GROUPS[7:0];

  // Counter kinds, one clear bit each
  localparam CLR_SLOTS = 0;
  localparam CLR_WORST = 1;
  localparam CLR_DUPLICATES = 2;
  localparam CLR_GAPS = 3;
  localparam CLR_STALE = 4;
  localparam CLR_ERRORS = 5;
  localparam CLR_FRAMING = 6;
  localparam CLR_SQUASHES = 7;
  localparam CLR_KINDS = 8;


  // Address decode shared by both channels. Each function takes a whole
  // address and looks only at its own field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic address_is;
    input [`ADM_AXIL_ADDR_W-1:0] address;
    input [`ADM_AXIL_ADDR_W-1:0] register;
    begin
      address_is = (address[`ADM_AXIL_ADDR_W-1:2] == register[`ADM_AXIL_ADDR_W-1:2]);
    end
  endfunction

  function automatic address_in_group;
    input [`ADM_AXIL_ADDR_W-1:0] address;
    begin
      address_in_group = ({1'b0, address[`ADM_AXIL_ADDR_W-1:6]} >= {1'b0, FIRST_BLOCK}) &&
                         ({1'b0, address[`ADM_AXIL_ADDR_W-1:6]} < BLOCK_END);
    end
  endfunction

  function automatic [GROUP_W-1:0] address_group;
    input [`ADM_AXIL_ADDR_W-1:0] address;
    reg [BLOCK_W-1:0] block;
    begin
      block = address[`ADM_AXIL_ADDR_W-1:6] - FIRST_BLOCK;
      address_group = block[GROUP_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturating event counter, where a clear comes before the increment
  function automatic [COUNT_W-1:0] count_next;
    input [COUNT_W-1:0] value;
    input clear;
    input increment;
    begin
      if (clear) begin
        count_next = {{(COUNT_W - 1) {1'b0}}, increment};
      end else if (increment && (value != {COUNT_W{1'b1}})) begin
        count_next = value + 1'b1;
      end else begin
        count_next = value;
      end
    end
  endfunction

  // Shadow configuration
  reg [`ADM_COUNT_W-1:0] count_reg[0:GROUPS-1];
  reg [`ADM_GENLIM_W-1:0] genlim_reg[0:GROUPS-1];
  reg [`ADM_WEIGHT_W-1:0] weight_reg[0:GROUPS-1];
  reg [`ADM_MASK_W-1:0] bid_mask_reg[0:GROUPS-1];
  reg [`ADM_MASK_W-1:0] ask_mask_reg[0:GROUPS-1];

  // Counters
  reg [SLOTS_W-1:0] slots_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] worst_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] duplicates_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] gaps_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] stale_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] errors_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] framing_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] squashes_reg[0:GROUPS-1];
  reg [COUNT_W-1:0] unrouted_reg;
  reg [`ADM_TIME_W-1:0] timestamp_reg;

  // Registered events
  reg grant_valid_reg;
  reg [GROUP_W-1:0] grant_group_reg;
  reg drop_valid_reg;
  reg [GROUP_W-1:0] drop_group_reg;
  reg [`ADM_CAUSE_W-1:0] drop_cause_reg;
  reg pass_valid_reg;
  reg [GROUP_W-1:0] pass_group_reg;
  reg [`ADM_SERVICE_W-1:0] pass_service_reg;
  reg squash_valid_reg;
  reg [GROUP_W-1:0] squash_group_reg;

  // Accepted write waiting to be applied
  reg [GROUP_W-1:0] write_group_reg;
  reg write_cfg_reg;
  reg write_bid_reg;
  reg write_ask_reg;
  reg [CLR_KINDS-1:0] write_clear_reg;
  reg write_clear_unrouted_reg;
  reg [`ADM_MASK_W-1:0] write_data_reg;

  // Responses
  reg bvalid_reg;
  reg [1:0] bresp_reg;
  reg read_busy_reg;
  reg read_id_reg;
  reg read_info_reg;
  reg read_unrouted_reg;
  reg read_in_group_reg;
  reg [GROUP_W-1:0] read_group_reg;
  reg [3:0] read_offset_reg;
  reg [`ADM_SEQ_W-1:0] read_status_reg;
  reg rvalid_reg;
  reg [1:0] rresp_reg;
  reg [`ADM_AXIL_DATA_W-1:0] rdata_reg;

  // Write decode
  wire write_accept = !rst && s_axil_awvalid && s_axil_wvalid && !bvalid_reg;
  wire write_in_group = address_in_group(s_axil_awaddr);
  wire [GROUP_W-1:0] write_group = address_group(s_axil_awaddr);
  wire [5:0] write_offset = {s_axil_awaddr[5:2], 2'b00};

  wire [`ADM_COUNT_W-1:0] wdata_count = s_axil_wdata[`ADM_CFG_COUNT];
  wire [`ADM_GENLIM_W-1:0] wdata_genlim = s_axil_wdata[`ADM_CFG_GENLIM];
  wire [`ADM_WEIGHT_W-1:0] wdata_weight = s_axil_wdata[`ADM_CFG_WEIGHT];
  wire cfg_in_range = (wdata_count >= 3'd2) && (wdata_count <= 3'd6) &&
                      (wdata_genlim <= 2'd2) &&
                      (wdata_weight >= 4'd1) && (wdata_weight <= 4'd8);

  reg write_ok;
  reg write_cfg;
  reg write_bid;
  reg write_ask;
  reg [CLR_KINDS-1:0] write_clear;
  reg write_clear_unrouted;

  always @(*) begin
    write_ok = 1'b0;
    write_cfg = 1'b0;
    write_bid = 1'b0;
    write_ask = 1'b0;
    write_clear = {CLR_KINDS{1'b0}};
    write_clear_unrouted = 1'b0;

    if (address_is(s_axil_awaddr, UNROUTED_ADDRESS)) begin
      write_ok = 1'b1;
      write_clear_unrouted = 1'b1;
    end else if (write_in_group) begin
      case (write_offset)
        `ADM_REG_CFG: begin
          write_ok  = cfg_in_range;
          write_cfg = cfg_in_range;
        end
        `ADM_REG_BID_MASK: begin
          write_ok  = 1'b1;
          write_bid = 1'b1;
        end
        `ADM_REG_ASK_MASK: begin
          write_ok  = 1'b1;
          write_ask = 1'b1;
        end
        `ADM_REG_SLOTS: begin
          write_ok = 1'b1;
          write_clear[CLR_SLOTS] = 1'b1;
        end
        `ADM_REG_WORST: begin
          write_ok = 1'b1;
          write_clear[CLR_WORST] = 1'b1;
        end
        `ADM_REG_DUPLICATES: begin
          write_ok = 1'b1;
          write_clear[CLR_DUPLICATES] = 1'b1;
        end
        `ADM_REG_GAPS: begin
          write_ok = 1'b1;
          write_clear[CLR_GAPS] = 1'b1;
        end
        `ADM_REG_STALE: begin
          write_ok = 1'b1;
          write_clear[CLR_STALE] = 1'b1;
        end
        `ADM_REG_ERRORS: begin
          write_ok = 1'b1;
          write_clear[CLR_ERRORS] = 1'b1;
        end
        `ADM_REG_FRAMING: begin
          write_ok = 1'b1;
          write_clear[CLR_FRAMING] = 1'b1;
        end
        `ADM_REG_SQUASHES: begin
          write_ok = 1'b1;
          write_clear[CLR_SQUASHES] = 1'b1;
        end
        default: write_ok = 1'b0;
      endcase
    end
  end

  // Write channel
  always @(posedge clk) begin
    if (rst) begin
      bvalid_reg <= 1'b0;
      bresp_reg <= `ADM_RESP_OKAY;
      write_group_reg <= {GROUP_W{1'b0}};
      write_cfg_reg <= 1'b0;
      write_bid_reg <= 1'b0;
      write_ask_reg <= 1'b0;
      write_clear_reg <= {CLR_KINDS{1'b0}};
      write_clear_unrouted_reg <= 1'b0;
      write_data_reg <= {`ADM_MASK_W{1'b0}};
    end else begin
      write_cfg_reg <= write_accept && write_cfg;
      write_bid_reg <= write_accept && write_bid;
      write_ask_reg <= write_accept && write_ask;
      write_clear_reg <= write_accept ? write_clear : {CLR_KINDS{1'b0}};
      write_clear_unrouted_reg <= write_accept && write_clear_unrouted;

      if (write_accept) begin
        write_group_reg <= write_group;
        write_data_reg <= s_axil_wdata[`ADM_MASK_W-1:0];
        bvalid_reg <= 1'b1;
        bresp_reg <= write_ok ? `ADM_RESP_OKAY : `ADM_RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // Shadow configuration update
  always @(posedge clk) begin : count_scan
    integer g;
    if (rst) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        count_reg[g] <= `ADM_COUNT_RESET;
        genlim_reg[g] <= `ADM_GENLIM_RESET;
        weight_reg[g] <= `ADM_WEIGHT_RESET;
        bid_mask_reg[g] <= `ADM_MASK_RESET;
        ask_mask_reg[g] <= `ADM_MASK_RESET;
      end
    end else begin
      if (write_cfg_reg) begin
        count_reg[write_group_reg]  <= write_data_reg[`ADM_CFG_COUNT];
        genlim_reg[write_group_reg] <= write_data_reg[`ADM_CFG_GENLIM];
        weight_reg[write_group_reg] <= write_data_reg[`ADM_CFG_WEIGHT];
      end
      if (write_bid_reg) begin
        bid_mask_reg[write_group_reg] <= write_data_reg;
      end
      if (write_ask_reg) begin
        ask_mask_reg[write_group_reg] <= write_data_reg;
      end
    end
  end

  // Event capture
  always @(posedge clk) begin
    if (rst) begin
      grant_valid_reg  <= 1'b0;
      grant_group_reg  <= {GROUP_W{1'b0}};
      drop_valid_reg   <= 1'b0;
      drop_group_reg   <= {GROUP_W{1'b0}};
      drop_cause_reg   <= `ADM_CAUSE_DUPLICATE;
      pass_valid_reg   <= 1'b0;
      pass_group_reg   <= {GROUP_W{1'b0}};
      pass_service_reg <= {`ADM_SERVICE_W{1'b0}};
      squash_valid_reg <= 1'b0;
      squash_group_reg <= {GROUP_W{1'b0}};
    end else begin
      grant_valid_reg  <= grant_valid;
      grant_group_reg  <= grant_group;
      drop_valid_reg   <= drop_valid;
      drop_group_reg   <= drop_group;
      drop_cause_reg   <= drop_cause;
      pass_valid_reg   <= pass_valid;
      pass_group_reg   <= pass_group;
      pass_service_reg <= pass_service;
      squash_valid_reg <= squash_valid;
      squash_group_reg <= squash_group;
    end
  end

  // Counter update
  wire [GROUPS-1:0] clear_hit;
  wire [GROUPS-1:0] grant_hit;
  wire [GROUPS-1:0] pass_hit;
  wire [GROUPS-1:0] squash_hit;
  wire [GROUPS-1:0] drop_hit;

  genvar h;
  generate
    for (h = 0; h < GROUPS; h = h + 1) begin : group_hit
      assign clear_hit[h]  = write_group_reg == h[GROUP_W-1:0];
      assign grant_hit[h]  = grant_valid_reg && (grant_group_reg == h[GROUP_W-1:0]);
      assign pass_hit[h]   = pass_valid_reg && (pass_group_reg == h[GROUP_W-1:0]);
      assign squash_hit[h] = squash_valid_reg && (squash_group_reg == h[GROUP_W-1:0]);
      assign drop_hit[h]   = drop_valid_reg && (drop_group_reg == h[GROUP_W-1:0]);
    end
  endgenerate

  always @(posedge clk) begin : unrouted_scan
    integer g;
    if (rst) begin
      unrouted_reg <= {COUNT_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        slots_reg[g] <= {SLOTS_W{1'b0}};
        worst_reg[g] <= {COUNT_W{1'b0}};
        duplicates_reg[g] <= {COUNT_W{1'b0}};
        gaps_reg[g] <= {COUNT_W{1'b0}};
        stale_reg[g] <= {COUNT_W{1'b0}};
        errors_reg[g] <= {COUNT_W{1'b0}};
        framing_reg[g] <= {COUNT_W{1'b0}};
        squashes_reg[g] <= {COUNT_W{1'b0}};
      end
    end else begin
      unrouted_reg <= count_next(
          unrouted_reg,
          write_clear_unrouted_reg,
          drop_valid_reg && (drop_cause_reg == `ADM_CAUSE_UNROUTED)
      );

      for (g = 0; g < GROUPS; g = g + 1) begin
        // Slots wrap
        if (clear_hit[g] && write_clear_reg[CLR_SLOTS]) begin
          slots_reg[g] <= {{(SLOTS_W - 1) {1'b0}}, grant_hit[g]};
        end else if (grant_hit[g]) begin
          slots_reg[g] <= slots_reg[g] + 1'b1;
        end

        // A clear meeting a pass keeps the new service time
        if (clear_hit[g] && write_clear_reg[CLR_WORST]) begin
          worst_reg[g] <= pass_hit[g] ? pass_service_reg : {COUNT_W{1'b0}};
        end else if (pass_hit[g] && (pass_service_reg > worst_reg[g])) begin
          worst_reg[g] <= pass_service_reg;
        end

        duplicates_reg[g] <= count_next(
            duplicates_reg[g],
            clear_hit[g] && write_clear_reg[CLR_DUPLICATES],
            drop_hit[g] && (drop_cause_reg == `ADM_CAUSE_DUPLICATE)
        );
        gaps_reg[g] <= count_next(
            gaps_reg[g],
            clear_hit[g] && write_clear_reg[CLR_GAPS],
            drop_hit[g] && (drop_cause_reg == `ADM_CAUSE_GAP)
        );
        stale_reg[g] <= count_next(
            stale_reg[g],
            clear_hit[g] && write_clear_reg[CLR_STALE],
            drop_hit[g] && (drop_cause_reg == `ADM_CAUSE_STALE)
        );
        errors_reg[g] <= count_next(
            errors_reg[g],
            clear_hit[g] && write_clear_reg[CLR_ERRORS],
            drop_hit[g] && (drop_cause_reg == `ADM_CAUSE_ERROR)
        );
        framing_reg[g] <= count_next(
            framing_reg[g],
            clear_hit[g] && write_clear_reg[CLR_FRAMING],
            drop_hit[g] && (drop_cause_reg == `ADM_CAUSE_FRAMING)
        );
        squashes_reg[g] <= count_next(
            squashes_reg[g], clear_hit[g] && write_clear_reg[CLR_SQUASHES], squash_hit[g]
        );
      end
    end
  end

  // Cycle stamp
  always @(posedge clk) begin
    if (rst) begin
      timestamp_reg <= {`ADM_TIME_W{1'b0}};
    end else begin
      timestamp_reg <= timestamp_reg + 1'b1;
    end
  end

  // Read acceptance. The group status is taken in the accept cycle, because
  // the ingress tables change at the end of the event cycle and a later
  // sample would show an event of the read's own cycle.
  wire read_accept = s_axil_arvalid && s_axil_arready;
  wire [5:0] read_offset = {s_axil_araddr[5:2], 2'b00};
  reg [`ADM_SEQ_W-1:0] read_status;

  assign status_lookup_group = address_group(s_axil_araddr);

  always @(*) begin
    case (read_offset)
      `ADM_REG_STATE: read_status = {{(`ADM_SEQ_W - `ADM_STATE_W) {1'b0}}, status_lookup_state};
      `ADM_REG_EXPECTED: read_status = status_lookup_expected;
      default: read_status = status_lookup_last;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      read_busy_reg <= 1'b0;
      read_id_reg <= 1'b0;
      read_info_reg <= 1'b0;
      read_unrouted_reg <= 1'b0;
      read_in_group_reg <= 1'b0;
      read_group_reg <= {GROUP_W{1'b0}};
      read_offset_reg <= 4'd0;
      read_status_reg <= {`ADM_SEQ_W{1'b0}};
    end else begin
      read_busy_reg <= read_accept;
      if (read_accept) begin
        read_id_reg <= address_is(s_axil_araddr, ID_ADDRESS);
        read_info_reg <= address_is(s_axil_araddr, INFO_ADDRESS);
        read_unrouted_reg <= address_is(s_axil_araddr, UNROUTED_ADDRESS);
        read_in_group_reg <= address_in_group(s_axil_araddr);
        read_group_reg <= status_lookup_group;
        read_offset_reg <= s_axil_araddr[5:2];
        read_status_reg <= read_status;
      end
    end
  end

  // Read data select
  reg [`ADM_AXIL_DATA_W-1:0] read_data;
  reg read_ok;

  always @(*) begin
    read_data = {`ADM_AXIL_DATA_W{1'b0}};
    read_ok   = 1'b0;

    if (read_id_reg) begin
      read_ok   = 1'b1;
      read_data = `ADM_ID_VALUE;
    end else if (read_info_reg) begin
      read_ok   = 1'b1;
      read_data = {20'd0, instance_id, GROUPS_INFO};
    end else if (read_unrouted_reg) begin
      read_ok = 1'b1;
      read_data[COUNT_W-1:0] = unrouted_reg;
    end else if (read_in_group_reg) begin
      read_ok = 1'b1;
      case ({
        read_offset_reg, 2'b00
      })
        `ADM_REG_CFG: begin
          read_data[`ADM_CFG_COUNT]  = count_reg[read_group_reg];
          read_data[`ADM_CFG_GENLIM] = genlim_reg[read_group_reg];
          read_data[`ADM_CFG_WEIGHT] = weight_reg[read_group_reg];
        end
        `ADM_REG_BID_MASK: read_data[`ADM_MASK_W-1:0] = bid_mask_reg[read_group_reg];
        `ADM_REG_ASK_MASK: read_data[`ADM_MASK_W-1:0] = ask_mask_reg[read_group_reg];
        `ADM_REG_STATE, `ADM_REG_EXPECTED, `ADM_REG_LAST: read_data = read_status_reg;
        `ADM_REG_SLOTS: read_data = slots_reg[read_group_reg];
        `ADM_REG_WORST: read_data[COUNT_W-1:0] = worst_reg[read_group_reg];
        `ADM_REG_DUPLICATES: read_data[COUNT_W-1:0] = duplicates_reg[read_group_reg];
        `ADM_REG_GAPS: read_data[COUNT_W-1:0] = gaps_reg[read_group_reg];
        `ADM_REG_STALE: read_data[COUNT_W-1:0] = stale_reg[read_group_reg];
        `ADM_REG_ERRORS: read_data[COUNT_W-1:0] = errors_reg[read_group_reg];
        `ADM_REG_FRAMING: read_data[COUNT_W-1:0] = framing_reg[read_group_reg];
        `ADM_REG_SQUASHES: read_data[COUNT_W-1:0] = squashes_reg[read_group_reg];
        default: read_ok = 1'b0;
      endcase
    end
  end

  // Read response
  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg <= 1'b0;
      rresp_reg  <= `ADM_RESP_OKAY;
      rdata_reg  <= {`ADM_AXIL_DATA_W{1'b0}};
    end else if (read_busy_reg) begin
      rvalid_reg <= 1'b1;
      rresp_reg  <= read_ok ? `ADM_RESP_OKAY : `ADM_RESP_SLVERR;
      rdata_reg  <= read_data;
    end else if (s_axil_rready) begin
      rvalid_reg <= 1'b0;
    end
  end

  // Configuration lookup
  assign cfg_lookup_count = count_reg[cfg_lookup_group];
  assign cfg_lookup_genlim = genlim_reg[cfg_lookup_group];
  assign cfg_lookup_weight = weight_reg[cfg_lookup_group];
  assign cfg_lookup_bid_mask = bid_mask_reg[cfg_lookup_group];
  assign cfg_lookup_ask_mask = ask_mask_reg[cfg_lookup_group];

  // Outputs
  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;
  // Responses are masked in the first reset cycle, before the reset edge
  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = !rst && !read_busy_reg && !rvalid_reg;
  assign s_axil_rvalid = rvalid_reg && !rst;
  assign s_axil_rresp = rresp_reg;
  assign s_axil_rdata = rdata_reg;

  assign cfg_write_valid = write_cfg_reg || write_bid_reg || write_ask_reg;
  assign cfg_write_group = write_group_reg;
  assign timestamp = timestamp_reg;

endmodule
