// Result qualification and commit gate
//
// Qual turns each network winner into the entry's new implied value. A winner
// that locks or crosses the carried opposite direct, an entry masked off, and
// every entry of a withdraw launch leave as absent. The gate decides once per
// launch, when row 0 arrives, whether the launch passes: a speculative launch
// passes only if its speculation has committed, and then takes the commit's
// sequence as its stamp. A dropped launch sends no rows and re-pends its group.
`include "adm_defs.vh"

module adm_qual #(
    // Qual holds no per-group state, so the group count is unused
    /* verilator lint_off UNUSEDPARAM */
    parameter GROUPS  = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input wire clk,
    input wire rst,
    input wire [`ADM_TIME_W-1:0] timestamp,

    // Launch descriptor
    input wire desc_valid,
    input wire [GROUP_W-1:0] desc_group,
    input wire [`ADM_SEQ_W-1:0] desc_stamp,
    input wire desc_live,
    input wire [`ADM_MASK_W-1:0] desc_bid_mask,
    input wire [`ADM_MASK_W-1:0] desc_ask_mask,
    input wire desc_spec,
    input wire [`ADM_SPEC_ID_W-1:0] desc_spec_id,
    input wire [`ADM_TIME_W-1:0] desc_arrival,
    input wire desc_arrival_aged,

    // Speculation state
    input wire spec_open,
    input wire [`ADM_SPEC_ID_W-1:0] spec_id,
    input wire resolve_valid,
    input wire [`ADM_SPEC_ID_W-1:0] resolve_id,
    input wire resolve_commit,
    input wire [`ADM_SEQ_W-1:0] resolve_seq,

    // Outright network results (banks 0 and 1)
    input wire outright_valid,
    input wire [`ADM_ROW_W-1:0] outright_row,
    input wire [2-1:0] outright_present,
    input wire [2*`ADM_PRICE_W-1:0] outright_price,
    input wire [2*`ADM_QTY_W-1:0] outright_qty,
    input wire [2*`ADM_GEN_W-1:0] outright_gen,
    input wire [2*`ADM_LEGS_W-1:0] outright_legs,
    input wire [2-1:0] outright_opp_valid,
    input wire [2*`ADM_PRICE_W-1:0] outright_opp_price,

    // Spread network results (banks 2 to 6)
    // The two networks run in lockstep, so the outright strobe and row stand
    // for both. The checker compares them.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire spread_valid,
    input wire [`ADM_ROW_W-1:0] spread_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`ADM_SPREAD_LANES-1:0] spread_present,
    input wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] spread_price,
    input wire [`ADM_SPREAD_LANES*`ADM_QTY_W-1:0] spread_qty,
    input wire [`ADM_SPREAD_LANES*`ADM_GEN_W-1:0] spread_gen,
    input wire [`ADM_SPREAD_LANES*`ADM_LEGS_W-1:0] spread_legs,
    input wire [`ADM_SPREAD_LANES-1:0] spread_opp_valid,
    input wire [`ADM_SPREAD_LANES*`ADM_PRICE_W-1:0] spread_opp_price,

    // Qualified rows of passed launches
    output reg qual_valid,
    output reg qual_first,
    output reg qual_last,
    output reg [`ADM_ROW_W-1:0] qual_row,
    output reg [GROUP_W-1:0] qual_group,
    output reg [`ADM_SEQ_W-1:0] qual_stamp,
    output reg [`ADM_BANKS-1:0] qual_present,
    output reg [`ADM_BANKS*`ADM_PRICE_W-1:0] qual_price,
    output reg [`ADM_BANKS*`ADM_QTY_W-1:0] qual_qty,
    output reg [`ADM_BANKS*`ADM_GEN_W-1:0] qual_gen,
    output reg [`ADM_BANKS*`ADM_LEGS_W-1:0] qual_legs,

    // Gate outcomes
    output reg repend_valid,
    output reg [GROUP_W-1:0] repend_group,
    output reg [`ADM_TIME_W-1:0] repend_arrival,
    output reg repend_arrival_aged,
    output reg pass_valid,
    output reg [GROUP_W-1:0] pass_group,
    output reg [`ADM_SERVICE_W-1:0] pass_service,
    output reg squash_valid,
    output reg [GROUP_W-1:0] squash_group
);

  `include "adm_entry_map.vh"
  `include "adm_arrival.vh"

  localparam SPEC_IDS = 1 << `ADM_SPEC_ID_W;
  localparam LAST_ROW = `ADM_ROWS - 1;

  // Descriptor queue fields
  localparam DESC_W = GROUP_W + `ADM_SEQ_W + 1 + 2 * `ADM_MASK_W + 1 + `ADM_SPEC_ID_W + `ADM_TIME_W;


  // Descriptor queue
  // A descriptor comes 8 cycles ahead of its row 0 and the next launch's
  // descriptor can come before that, so two entries are kept.
  reg [DESC_W-1:0] desc_mem_reg[0:1];
  reg [1:0] desc_aged_reg;
  reg desc_wr_ptr_reg;
  reg desc_rd_ptr_reg;
  reg [1:0] desc_count_reg;

  wire [DESC_W-1:0] desc_in = {
    desc_group,
    desc_stamp,
    desc_live,
    desc_bid_mask,
    desc_ask_mask,
    desc_spec,
    desc_spec_id,
    desc_arrival
  };

  wire [DESC_W-1:0] head = desc_mem_reg[desc_rd_ptr_reg];
  wire [GROUP_W-1:0] head_group;
  wire [`ADM_SEQ_W-1:0] head_stamp;
  wire head_live;
  wire [`ADM_MASK_W-1:0] head_bid_mask;
  wire [`ADM_MASK_W-1:0] head_ask_mask;
  wire head_spec;
  wire [`ADM_SPEC_ID_W-1:0] head_spec_id;
  wire [`ADM_TIME_W-1:0] head_arrival;

  assign {head_group,
          head_stamp,
          head_live,
          head_bid_mask,
          head_ask_mask,
          head_spec,
          head_spec_id,
          head_arrival} = head;

  wire head_aged = desc_aged_reg[desc_rd_ptr_reg];

  wire row_start = outright_valid && (outright_row == {`ADM_ROW_W{1'b0}});

  always @(posedge clk) begin
    if (desc_valid) begin
      desc_mem_reg[desc_wr_ptr_reg] <= desc_in;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      desc_wr_ptr_reg <= 1'b0;
      desc_rd_ptr_reg <= 1'b0;
      desc_count_reg  <= 2'd0;
    end else begin
      if (desc_valid) begin
        desc_wr_ptr_reg <= ~desc_wr_ptr_reg;
      end
      if (row_start) begin
        desc_rd_ptr_reg <= ~desc_rd_ptr_reg;
      end
      desc_count_reg <= desc_count_reg + {1'b0, desc_valid} - {1'b0, row_start};
    end
  end

  // Aged bits of the queued arrivals, which are the low field of each entry
  always @(posedge clk) begin : desc_aged_scan
    integer e;
    if (rst) begin
      desc_aged_reg <= 2'b00;
    end else begin
      for (e = 0; e < 2; e = e + 1) begin
        if (desc_valid && (desc_wr_ptr_reg == e[0])) begin
          desc_aged_reg[e] <= adm_arrival_aged(desc_arrival_aged, desc_arrival, timestamp);
        end else begin
          desc_aged_reg[e] <=
              adm_arrival_aged(desc_aged_reg[e], desc_mem_reg[e][`ADM_TIME_W-1:0], timestamp);
        end
      end
    end
  end

  // Speculation outcomes by identifier
  reg [SPEC_IDS-1:0] outcome_known_reg;
  reg [SPEC_IDS-1:0] outcome_commit_reg;
  reg [`ADM_SEQ_W-1:0] outcome_seq_reg[0:SPEC_IDS-1];

  always @(posedge clk) begin
    if (resolve_valid) begin
      outcome_seq_reg[resolve_id] <= resolve_seq;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      outcome_known_reg  <= {SPEC_IDS{1'b0}};
      outcome_commit_reg <= {SPEC_IDS{1'b0}};
    end else if (resolve_valid) begin
      outcome_known_reg[resolve_id]  <= 1'b1;
      outcome_commit_reg[resolve_id] <= resolve_commit;
    end
  end

  // Gate decision
  // A resolution arriving in the gate cycle is taken directly, ahead of the
  // open flag, which is still high in that cycle.
  reg gate_pass;
  reg [`ADM_SEQ_W-1:0] gate_stamp;

  always @* begin
    gate_pass  = 1'b1;
    gate_stamp = head_stamp;
    if (head_spec) begin
      if (resolve_valid && (resolve_id == head_spec_id)) begin
        gate_pass  = resolve_commit;
        gate_stamp = resolve_seq;
      end else if (spec_open && (spec_id == head_spec_id)) begin
        gate_pass = 1'b0;
      end else begin
        gate_pass  = outcome_known_reg[head_spec_id] && outcome_commit_reg[head_spec_id];
        gate_stamp = outcome_seq_reg[head_spec_id];
      end
    end
  end

  // Launch in qual
  reg [GROUP_W-1:0] launch_group_reg;
  reg [`ADM_SEQ_W-1:0] launch_stamp_reg;
  reg launch_live_reg;
  reg [`ADM_MASK_W-1:0] launch_bid_mask_reg;
  reg [`ADM_MASK_W-1:0] launch_ask_mask_reg;
  reg launch_pass_reg;

  always @(posedge clk) begin
    if (row_start) begin
      launch_group_reg    <= head_group;
      launch_stamp_reg    <= gate_stamp;
      launch_live_reg     <= head_live;
      launch_bid_mask_reg <= head_bid_mask;
      launch_ask_mask_reg <= head_ask_mask;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      launch_pass_reg <= 1'b0;
    end else if (row_start) begin
      launch_pass_reg <= gate_pass;
    end
  end

  // Age of each queued arrival as of the next cycle. The subtract is done a
  // cycle early so that it stays off the head select, which is safe because
  // a descriptor is queued at least 8 cycles before its row 0.
  reg [`ADM_TIME_W-1:0] desc_age_reg[0:1];

  always @(posedge clk) begin : desc_age_scan
    integer e;
    for (e = 0; e < 2; e = e + 1) begin
      desc_age_reg[e] <= timestamp - desc_mem_reg[e][`ADM_TIME_W-1:0] + 1'b1;
    end
  end

  // Service time, saturating at 2^16 - 1 cycles. An arrival without the aged
  // bit is less than 2^17 cycles old, so the age is exact and its top bit
  // selects the saturation.
  wire [`ADM_TIME_W-1:0] head_age = desc_age_reg[desc_rd_ptr_reg];
  wire [`ADM_SERVICE_W-1:0] head_service = (head_aged || head_age[`ADM_TIME_W-1]) ?
      {`ADM_SERVICE_W{1'b1}} : head_age[`ADM_SERVICE_W-1:0];

  // Gate outcome pulses
  always @(posedge clk) begin
    if (rst) begin
      pass_valid   <= 1'b0;
      repend_valid <= 1'b0;
      squash_valid <= 1'b0;
    end else begin
      pass_valid   <= row_start && gate_pass;
      repend_valid <= row_start && !gate_pass;
      squash_valid <= row_start && !gate_pass;
    end
  end

  always @(posedge clk) begin
    if (row_start) begin
      pass_group     <= head_group;
      pass_service   <= head_service;
      repend_group   <= head_group;
      repend_arrival <= head_arrival;
      squash_group   <= head_group;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      repend_arrival_aged <= 1'b0;
    end else if (row_start) begin
      repend_arrival_aged <= adm_arrival_aged(head_aged, head_arrival, timestamp);
    end else begin
      repend_arrival_aged <= adm_arrival_aged(repend_arrival_aged, repend_arrival, timestamp);
    end
  end

  // Lanes as banks
  wire [`ADM_BANKS-1:0] lane_present = {spread_present, outright_present};
  wire [`ADM_BANKS*`ADM_PRICE_W-1:0] lane_price = {spread_price, outright_price};
  wire [`ADM_BANKS*`ADM_QTY_W-1:0] lane_qty = {spread_qty, outright_qty};
  wire [`ADM_BANKS*`ADM_GEN_W-1:0] lane_gen = {spread_gen, outright_gen};
  wire [`ADM_BANKS*`ADM_LEGS_W-1:0] lane_legs = {spread_legs, outright_legs};
  wire [`ADM_BANKS-1:0] lane_opp_valid = {spread_opp_valid, outright_opp_valid};
  wire [`ADM_BANKS*`ADM_PRICE_W-1:0] lane_opp_price = {spread_opp_price, outright_opp_price};

  // Cross suppression
  reg [`ADM_BANKS-1:0] lane_keep;
  // Only the side bit of the entry matters here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`ADM_ENTRY_W-1:0] lane_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [`ADM_PRICE_W-1:0] lane_implied;
  reg signed [`ADM_PRICE_W-1:0] lane_direct;
  reg lane_crossed;

  always @* begin : lane_keep_scan
    integer b;
    lane_keep = {`ADM_BANKS{1'b0}};
    lane_entry = {`ADM_ENTRY_W{1'b0}};
    lane_implied = {`ADM_PRICE_W{1'b0}};
    lane_direct = {`ADM_PRICE_W{1'b0}};
    lane_crossed = 1'b0;
    for (b = 0; b < `ADM_BANKS; b = b + 1) begin
      lane_entry   = adm_place_entry(outright_row, b[`ADM_BANK_W-1:0]);
      lane_implied = lane_price[b*`ADM_PRICE_W+:`ADM_PRICE_W];
      lane_direct  = lane_opp_price[b*`ADM_PRICE_W+:`ADM_PRICE_W];
      if (lane_entry[0] == `ADM_SIDE_BID) begin
        lane_crossed = lane_opp_valid[b] && (lane_implied >= lane_direct);
      end else begin
        lane_crossed = lane_opp_valid[b] && (lane_implied <= lane_direct);
      end
      lane_keep[b] = lane_present[b] && !lane_crossed &&
          (lane_qty[b*`ADM_QTY_W+:`ADM_QTY_W] != {`ADM_QTY_W{1'b0}});
    end
  end

  // Stage 1: crossed winners removed
  reg s1_valid_reg;
  reg [`ADM_ROW_W-1:0] s1_row_reg;
  reg [`ADM_BANKS-1:0] s1_present_reg;
  reg [`ADM_BANKS*`ADM_PRICE_W-1:0] s1_price_reg;
  reg [`ADM_BANKS*`ADM_QTY_W-1:0] s1_qty_reg;
  reg [`ADM_BANKS*`ADM_GEN_W-1:0] s1_gen_reg;
  reg [`ADM_BANKS*`ADM_LEGS_W-1:0] s1_legs_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= outright_valid;
    end
  end

  always @(posedge clk) begin
    s1_row_reg     <= outright_row;
    s1_present_reg <= lane_keep;
    s1_price_reg   <= lane_price;
    s1_qty_reg     <= lane_qty;
    s1_gen_reg     <= lane_gen;
    s1_legs_reg    <= lane_legs;
  end

  // Masks and withdraw
  // Padded to the instrument code space, so an unused code reads as masked
  wire [(1<<`ADM_INSTR_W)-1:0] bid_mask_padded = {
    {((1 << `ADM_INSTR_W) - `ADM_MASK_W) {1'b0}}, launch_bid_mask_reg
  };
  wire [(1<<`ADM_INSTR_W)-1:0] ask_mask_padded = {
    {((1 << `ADM_INSTR_W) - `ADM_MASK_W) {1'b0}}, launch_ask_mask_reg
  };
  reg [`ADM_BANKS-1:0] row_keep;
  reg [`ADM_ENTRY_W-1:0] row_entry;
  reg row_mask_bit;

  always @* begin : row_keep_scan
    integer b;
    row_keep = {`ADM_BANKS{1'b0}};
    row_entry = {`ADM_ENTRY_W{1'b0}};
    row_mask_bit = 1'b0;
    for (b = 0; b < `ADM_BANKS; b = b + 1) begin
      row_entry = adm_place_entry(s1_row_reg, b[`ADM_BANK_W-1:0]);
      if (row_entry[0] == `ADM_SIDE_BID) begin
        row_mask_bit = bid_mask_padded[row_entry[`ADM_ENTRY_W-1:1]];
      end else begin
        row_mask_bit = ask_mask_padded[row_entry[`ADM_ENTRY_W-1:1]];
      end
      row_keep[b] = s1_present_reg[b] && row_mask_bit && launch_live_reg;
    end
  end

  // Stage 2: qualified row out
  always @(posedge clk) begin
    if (rst) begin
      qual_valid <= 1'b0;
    end else begin
      qual_valid <= s1_valid_reg && launch_pass_reg;
    end
  end

  always @(posedge clk) begin : qual_row_scan
    integer i;
    qual_row     <= s1_row_reg;
    qual_first   <= (s1_row_reg == {`ADM_ROW_W{1'b0}});
    qual_last    <= (s1_row_reg == LAST_ROW[`ADM_ROW_W-1:0]);
    qual_group   <= launch_group_reg;
    qual_stamp   <= launch_stamp_reg;
    qual_present <= row_keep;
    for (i = 0; i < `ADM_BANKS; i = i + 1) begin
      qual_price[i*`ADM_PRICE_W+:`ADM_PRICE_W] <=
          row_keep[i] ? s1_price_reg[i*`ADM_PRICE_W+:`ADM_PRICE_W] : {`ADM_PRICE_W{1'b0}};
      qual_qty[i*`ADM_QTY_W+:`ADM_QTY_W] <=
          row_keep[i] ? s1_qty_reg[i*`ADM_QTY_W+:`ADM_QTY_W] : {`ADM_QTY_W{1'b0}};
      qual_gen[i*`ADM_GEN_W+:`ADM_GEN_W] <=
          row_keep[i] ? s1_gen_reg[i*`ADM_GEN_W+:`ADM_GEN_W] : {`ADM_GEN_W{1'b0}};
      qual_legs[i*`ADM_LEGS_W+:`ADM_LEGS_W] <=
          row_keep[i] ? s1_legs_reg[i*`ADM_LEGS_W+:`ADM_LEGS_W] : {`ADM_LEGS_W{1'b0}};
    end
  end

endmodule
