// Slot table with decision forwarding
//
// Each slot's record sits in the slot RAM and its in-use bit in a flop. A
// transaction reads its record in the read stage and collects every decision
// the RAM has not yet taken in fetch, so its base record holds everything up
// to the transaction two ahead. Prepare builds the record, slot code and
// report flags for both outcomes of the transaction in decide, and decide
// picks one by that transaction's registered pass and writes the record one
// cycle later through the write register.
`include "adm_risk_defs.vh"

module adm_risk_slots #(
    // The group field has a fixed width here and is compared as it stands
    /* verilator lint_off UNUSEDPARAM */
    parameter GROUPS = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter SLOTS  = 1024
) (
    input wire clk,
    input wire rst,

    // Transaction in the read stage
    input wire rd_valid,
    input wire [`RISK_KIND_W-1:0] rd_kind,
    input wire [`RISK_OP_W-1:0] rd_op,
    input wire [`RISK_EXEC_W-1:0] rd_exec_type,
    input wire rd_done,
    input wire [`RISK_REASON_W-1:0] rd_format,
    input wire rd_malformed,
    input wire [$clog2(SLOTS)-1:0] rd_slot,
    input wire [`RISK_GROUP_FIELD_W-1:0] rd_group,
    input wire [`RISK_INSTR_W-1:0] rd_instr,
    input wire rd_side,
    input wire [`RISK_QTY_W-1:0] rd_qty,

    // Decision of the transaction in decide
    input wire decide_pass,

    // Record of the transaction in prepare without and with the effect of
    // the transaction in decide
    output wire [`RISK_SLOT_W-1:0] pre0_state,
    output wire pre0_pend,
    output wire [`RISK_QTY_W-1:0] pre0_leaves,
    output wire [`RISK_QTY_W-1:0] pre0_pending_qty,
    output wire pre0_fits,
    output wire [`RISK_SLOT_W-1:0] pre1_state,
    output wire pre1_pend,
    output wire [`RISK_QTY_W-1:0] pre1_leaves,
    output wire [`RISK_QTY_W-1:0] pre1_pending_qty,
    output wire pre1_fits,

    // Results of the transaction in decide
    output wire [`RISK_REASON_W-1:0] slot_code,
    output wire rep_release,
    output wire rep_unexpected,
    output wire rep_overfill
);

  localparam SLOT_W = $clog2(SLOTS);
  localparam REC_W = `RISK_REC_W;
  localparam FULL_W = `RISK_REC_W + 1;
  localparam IN_USE = `RISK_REC_W;
  localparam FIELDS_W = `RISK_GROUP_FIELD_W + `RISK_INSTR_W + 1;
  localparam STEP_W = FULL_W + `RISK_REASON_W + 3;

  // Group, instrument and side of a whole record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [FIELDS_W-1:0] record_fields;
    input [FULL_W-1:0] record;
    begin
      record_fields = {record[`RISK_REC_GROUP], record[`RISK_REC_INSTR], record[`RISK_REC_SIDE]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [`RISK_SLOT_W-1:0] record_state;
    input [FULL_W-1:0] record;
    begin
      if (!record[IN_USE]) begin
        record_state = `RISK_SLOT_FREE;
      end else if (record[`RISK_REC_CLOSING]) begin
        record_state = `RISK_SLOT_CLOSING;
      end else begin
        record_state = `RISK_SLOT_OPEN;
      end
    end
  endfunction

  // One transaction applied to one record. Returns the record after the
  // effect, the slot code and the report flags. A freed record is all zeros,
  // so the fields of a free slot never depend on what the RAM held.
  function automatic [STEP_W-1:0] slot_step;
    input [FULL_W-1:0] record;
    input fits;
    input order;
    input report;
    input malformed;
    input [`RISK_OP_W-1:0] op;
    input [`RISK_EXEC_W-1:0] exec_type;
    input done;
    input [`RISK_QTY_W-1:0] qty;
    input [FIELDS_W-1:0] fields;
    reg [FULL_W-1:0] after;
    reg [`RISK_REASON_W-1:0] code;
    reg freed;
    reg unexpected;
    reg overfill;
    reg in_use;
    reg is_open;
    reg is_closing;
    reg pend;
    reg [`RISK_QTY_W-1:0] leaves;
    reg [`RISK_QTY_W-1:0] pending_qty;
    reg over_leaves;
    reg over_pending;
    begin
      after = record;
      code = `RISK_REASON_NONE;
      freed = 1'b0;
      unexpected = 1'b0;
      overfill = 1'b0;

      in_use = record[IN_USE];
      is_open = in_use && !record[`RISK_REC_CLOSING];
      is_closing = in_use && record[`RISK_REC_CLOSING];
      pend = record[`RISK_REC_PEND];
      leaves = record[`RISK_REC_LEAVES];
      pending_qty = record[`RISK_REC_PENDING_QTY];
      over_leaves = qty > leaves;
      over_pending = qty > pending_qty;

      if (order && (op == `RISK_OP_NEW)) begin
        if (in_use) begin
          code = `RISK_REASON_SLOT_BUSY;
        end
        after = {FULL_W{1'b0}};
        after[IN_USE] = 1'b1;
        {after[`RISK_REC_GROUP], after[`RISK_REC_INSTR], after[`RISK_REC_SIDE]} = fields;
        after[`RISK_REC_LEAVES] = qty;
      end else if (order) begin
        if (!is_open) begin
          code = `RISK_REASON_NOT_OPEN;
        end else if (!fits) begin
          code = `RISK_REASON_MISMATCH;
        end else if (pend) begin
          code = `RISK_REASON_PENDING;
        end
        after[`RISK_REC_PEND] = 1'b1;
        after[`RISK_REC_PENDING_QTY] = qty;
      end else if (report && (malformed || !fits)) begin
        unexpected = 1'b1;
      end else if (report) begin
        case (exec_type)
          `RISK_EXEC_FILL: begin
            if (is_closing) begin
              overfill = qty != {`RISK_QTY_W{1'b0}};
            end else begin
              overfill = over_leaves && (!pend || over_pending);
              after[`RISK_REC_LEAVES] = over_leaves ? {`RISK_QTY_W{1'b0}} : leaves - qty;
              if (pend) begin
                after[`RISK_REC_PENDING_QTY] = over_pending ? {`RISK_QTY_W{1'b0}} :
                    pending_qty - qty;
              end
              if (done && pend) begin
                after[`RISK_REC_CLOSING] = 1'b1;
              end else if (done) begin
                after = {FULL_W{1'b0}};
                freed = 1'b1;
              end
            end
          end

          `RISK_EXEC_OUT: begin
            if (is_closing) begin
              unexpected = 1'b1;
            end else if (pend) begin
              after[`RISK_REC_CLOSING] = 1'b1;
            end else begin
              after = {FULL_W{1'b0}};
              freed = 1'b1;
            end
          end

          `RISK_EXEC_REPLACED: begin
            if (is_closing) begin
              after = {FULL_W{1'b0}};
              freed = 1'b1;
            end else if (!pend) begin
              unexpected = 1'b1;
            end else begin
              after[`RISK_REC_LEAVES] = pending_qty;
              after[`RISK_REC_PEND] = 1'b0;
              after[`RISK_REC_PENDING_QTY] = {`RISK_QTY_W{1'b0}};
            end
          end

          default: begin
            if (is_closing) begin
              after = {FULL_W{1'b0}};
              freed = 1'b1;
            end else if (!pend) begin
              unexpected = 1'b1;
            end else begin
              after[`RISK_REC_PEND] = 1'b0;
              after[`RISK_REC_PENDING_QTY] = {`RISK_QTY_W{1'b0}};
            end
          end
        endcase
      end

      slot_step = {after, code, freed, unexpected, overfill};
    end
  endfunction

  // Read stage
  wire read_order = rd_valid && (rd_kind == `RISK_KIND_ORDER) &&
                    (rd_format == `RISK_REASON_NONE) &&
                    ((rd_op == `RISK_OP_NEW) || (rd_op == `RISK_OP_REPLACE));
  wire read_report = rd_valid && (rd_kind == `RISK_KIND_EXEC);
  wire read_touch = read_order || (read_report && !rd_malformed);

  reg [SLOTS-1:0] slot_in_use_reg;

  // Write register, one cycle after decide
  reg write_en_reg;
  reg [SLOT_W-1:0] write_slot_reg;
  reg [FULL_W-1:0] write_record_reg;

  // Fetch stage
  reg fetch_valid_reg;
  reg fetch_order_reg;
  reg fetch_report_reg;
  reg fetch_malformed_reg;
  reg fetch_touch_reg;
  reg [`RISK_OP_W-1:0] fetch_op_reg;
  reg [`RISK_EXEC_W-1:0] fetch_exec_type_reg;
  reg fetch_done_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;
  reg [FIELDS_W-1:0] fetch_fields_reg;
  reg [`RISK_QTY_W-1:0] fetch_qty_reg;
  reg fetch_in_use_reg;
  reg fetch_old_hit_reg;
  reg [FULL_W-1:0] fetch_old_record_reg;

  // Prepare stage
  reg prepare_valid_reg;
  reg prepare_order_reg;
  reg prepare_report_reg;
  reg prepare_malformed_reg;
  reg prepare_touch_reg;
  reg [`RISK_OP_W-1:0] prepare_op_reg;
  reg [`RISK_EXEC_W-1:0] prepare_exec_type_reg;
  reg prepare_done_reg;
  reg [SLOT_W-1:0] prepare_slot_reg;
  reg [FIELDS_W-1:0] prepare_fields_reg;
  reg [`RISK_QTY_W-1:0] prepare_qty_reg;
  reg [FULL_W-1:0] prepare_base_reg;
  reg prepare_base_fits_reg;
  reg prepare_forward0_reg;
  reg prepare_forward1_reg;
  reg prepare_ahead_match0_reg;
  reg prepare_ahead_match1_reg;

  // Decide stage, one candidate per outcome of the transaction ahead
  reg decide_valid_reg;
  reg decide_report_reg;
  reg decide_touch_reg;
  reg [SLOT_W-1:0] decide_slot_reg;
  reg [FULL_W-1:0] decide_after0_reg;
  reg [FULL_W-1:0] decide_after1_reg;
  reg [`RISK_REASON_W-1:0] decide_code0_reg;
  reg [`RISK_REASON_W-1:0] decide_code1_reg;
  reg [2:0] decide_flags0_reg;
  reg [2:0] decide_flags1_reg;
  reg ahead_pass_reg;

  // Slot RAM
  wire [REC_W-1:0] ram_rd_data;

  adm_risk_ram #(
      .WIDTH(REC_W),
      .DEPTH(SLOTS)
  ) u_slot_ram (
      .clk(clk),
      .wr_en(write_en_reg),
      .wr_addr(write_slot_reg),
      .wr_data(write_record_reg[REC_W-1:0]),
      .rd_en(rd_valid),
      .rd_addr(rd_slot),
      .rd_data(ram_rd_data)
  );

  // In-use flops
  always @(posedge clk) begin
    if (rst) begin
      slot_in_use_reg <= {SLOTS{1'b0}};
    end else if (write_en_reg) begin
      slot_in_use_reg[write_slot_reg] <= write_record_reg[IN_USE];
    end
  end

  // Read to fetch. The write register holds the decision of the last edge,
  // which the RAM takes at the same edge as this read and so never returns.
  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
      fetch_order_reg <= 1'b0;
      fetch_report_reg <= 1'b0;
      fetch_malformed_reg <= 1'b0;
      fetch_touch_reg <= 1'b0;
      fetch_op_reg <= {`RISK_OP_W{1'b0}};
      fetch_exec_type_reg <= {`RISK_EXEC_W{1'b0}};
      fetch_done_reg <= 1'b0;
      fetch_slot_reg <= {SLOT_W{1'b0}};
      fetch_fields_reg <= {FIELDS_W{1'b0}};
      fetch_qty_reg <= {`RISK_QTY_W{1'b0}};
      fetch_in_use_reg <= 1'b0;
      fetch_old_hit_reg <= 1'b0;
      fetch_old_record_reg <= {FULL_W{1'b0}};
    end else begin
      fetch_valid_reg <= rd_valid;
      fetch_order_reg <= read_order;
      fetch_report_reg <= read_report;
      fetch_malformed_reg <= rd_malformed;
      fetch_touch_reg <= read_touch;
      fetch_op_reg <= rd_op;
      fetch_exec_type_reg <= rd_exec_type;
      fetch_done_reg <= rd_done;
      fetch_slot_reg <= rd_slot;
      fetch_fields_reg <= {rd_group, rd_instr, rd_side};
      fetch_qty_reg <= rd_qty;
      fetch_in_use_reg <= slot_in_use_reg[rd_slot];
      fetch_old_hit_reg <= write_en_reg && (write_slot_reg == rd_slot);
      fetch_old_record_reg <= write_record_reg;
    end
  end

  // Candidate of the transaction in decide
  wire [FULL_W-1:0] decide_after = ahead_pass_reg ? decide_after1_reg : decide_after0_reg;

  // Base record, newest decision first
  wire [FULL_W-1:0] ram_record = fetch_in_use_reg ? {1'b1, ram_rd_data} : {FULL_W{1'b0}};
  wire decide_hit = decide_touch_reg && (decide_slot_reg == fetch_slot_reg) &&
                    (decide_report_reg || decide_pass);
  wire write_hit = write_en_reg && (write_slot_reg == fetch_slot_reg);

  wire decide_fits = decide_after[IN_USE] && (record_fields(decide_after) == fetch_fields_reg);
  wire write_fits = write_record_reg[IN_USE] && (record_fields(
      write_record_reg
  ) == fetch_fields_reg);
  wire old_fits = fetch_old_record_reg[IN_USE] && (record_fields(
      fetch_old_record_reg
  ) == fetch_fields_reg);
  wire ram_fits = ram_record[IN_USE] && (record_fields(ram_record) == fetch_fields_reg);

  wire [FULL_W-1:0] stored_record = write_hit ? write_record_reg :
                                    fetch_old_hit_reg ? fetch_old_record_reg : ram_record;
  wire stored_fits = write_hit ? write_fits : fetch_old_hit_reg ? old_fits : ram_fits;

  // decide_pass arrives late, so it only picks between the decided record
  // and the stored one at the very end
  wire [FULL_W-1:0] fetch_base = decide_hit ? decide_after : stored_record;
  wire fetch_base_fits = decide_hit ? decide_fits : stored_fits;

  // Records of the transaction in prepare
  wire ahead_fits = ahead_pass_reg ? (decide_after1_reg[IN_USE] && prepare_ahead_match1_reg) :
                                     (decide_after0_reg[IN_USE] && prepare_ahead_match0_reg);

  wire [FULL_W-1:0] record0 = prepare_forward0_reg ? decide_after : prepare_base_reg;
  wire [FULL_W-1:0] record1 = prepare_forward1_reg ? decide_after : prepare_base_reg;
  wire fits0 = prepare_forward0_reg ? ahead_fits : prepare_base_fits_reg;
  wire fits1 = prepare_forward1_reg ? ahead_fits : prepare_base_fits_reg;

  assign pre0_state = record_state(record0);
  assign pre0_pend = record0[`RISK_REC_PEND];
  assign pre0_leaves = record0[`RISK_REC_LEAVES];
  assign pre0_pending_qty = record0[`RISK_REC_PENDING_QTY];
  assign pre0_fits = fits0;
  assign pre1_state = record_state(record1);
  assign pre1_pend = record1[`RISK_REC_PEND];
  assign pre1_leaves = record1[`RISK_REC_LEAVES];
  assign pre1_pending_qty = record1[`RISK_REC_PENDING_QTY];
  assign pre1_fits = fits1;

  // Both outcomes in prepare
  wire [STEP_W-1:0] step0 = slot_step(
      record0,
      fits0,
      prepare_order_reg,
      prepare_report_reg,
      prepare_malformed_reg,
      prepare_op_reg,
      prepare_exec_type_reg,
      prepare_done_reg,
      prepare_qty_reg,
      prepare_fields_reg
  );
  wire [STEP_W-1:0] step1 = slot_step(
      record1,
      fits1,
      prepare_order_reg,
      prepare_report_reg,
      prepare_malformed_reg,
      prepare_op_reg,
      prepare_exec_type_reg,
      prepare_done_reg,
      prepare_qty_reg,
      prepare_fields_reg
  );

  // Fields of each candidate, matched against the transaction in fetch
  wire prepare_new = prepare_order_reg && (prepare_op_reg == `RISK_OP_NEW);
  wire [FIELDS_W-1:0] after_fields0 = prepare_new ? prepare_fields_reg : record_fields(record0);
  wire [FIELDS_W-1:0] after_fields1 = prepare_new ? prepare_fields_reg : record_fields(record1);
  wire forward_slot = prepare_touch_reg && (prepare_slot_reg == fetch_slot_reg);

  // Fetch to prepare
  always @(posedge clk) begin
    if (rst) begin
      prepare_valid_reg <= 1'b0;
      prepare_order_reg <= 1'b0;
      prepare_report_reg <= 1'b0;
      prepare_malformed_reg <= 1'b0;
      prepare_touch_reg <= 1'b0;
      prepare_op_reg <= {`RISK_OP_W{1'b0}};
      prepare_exec_type_reg <= {`RISK_EXEC_W{1'b0}};
      prepare_done_reg <= 1'b0;
      prepare_slot_reg <= {SLOT_W{1'b0}};
      prepare_fields_reg <= {FIELDS_W{1'b0}};
      prepare_qty_reg <= {`RISK_QTY_W{1'b0}};
      prepare_base_reg <= {FULL_W{1'b0}};
      prepare_base_fits_reg <= 1'b0;
      prepare_forward0_reg <= 1'b0;
      prepare_forward1_reg <= 1'b0;
      prepare_ahead_match0_reg <= 1'b0;
      prepare_ahead_match1_reg <= 1'b0;
    end else begin
      prepare_valid_reg <= fetch_valid_reg;
      prepare_order_reg <= fetch_order_reg;
      prepare_report_reg <= fetch_report_reg;
      prepare_malformed_reg <= fetch_malformed_reg;
      prepare_touch_reg <= fetch_touch_reg;
      prepare_op_reg <= fetch_op_reg;
      prepare_exec_type_reg <= fetch_exec_type_reg;
      prepare_done_reg <= fetch_done_reg;
      prepare_slot_reg <= fetch_slot_reg;
      prepare_fields_reg <= fetch_fields_reg;
      prepare_qty_reg <= fetch_qty_reg;
      prepare_base_reg <= fetch_base;
      prepare_base_fits_reg <= fetch_base_fits;
      prepare_forward0_reg <= fetch_valid_reg && forward_slot && prepare_report_reg;
      prepare_forward1_reg <= fetch_valid_reg && forward_slot;
      prepare_ahead_match0_reg <= after_fields0 == fetch_fields_reg;
      prepare_ahead_match1_reg <= after_fields1 == fetch_fields_reg;
    end
  end

  // Prepare to decide
  always @(posedge clk) begin
    if (rst) begin
      decide_valid_reg  <= 1'b0;
      decide_report_reg <= 1'b0;
      decide_touch_reg  <= 1'b0;
      decide_slot_reg   <= {SLOT_W{1'b0}};
      decide_after0_reg <= {FULL_W{1'b0}};
      decide_after1_reg <= {FULL_W{1'b0}};
      decide_code0_reg  <= `RISK_REASON_NONE;
      decide_code1_reg  <= `RISK_REASON_NONE;
      decide_flags0_reg <= 3'b000;
      decide_flags1_reg <= 3'b000;
    end else begin
      decide_valid_reg  <= prepare_valid_reg;
      decide_report_reg <= prepare_report_reg;
      decide_touch_reg  <= prepare_touch_reg;
      decide_slot_reg   <= prepare_slot_reg;
      decide_after0_reg <= step0[STEP_W-1-:FULL_W];
      decide_after1_reg <= step1[STEP_W-1-:FULL_W];
      decide_code0_reg  <= step0[3+:`RISK_REASON_W];
      decide_code1_reg  <= step1[3+:`RISK_REASON_W];
      decide_flags0_reg <= step0[2:0];
      decide_flags1_reg <= step1[2:0];
    end
  end

  // Results in decide
  wire [2:0] decide_flags = ahead_pass_reg ? decide_flags1_reg : decide_flags0_reg;

  assign slot_code = ahead_pass_reg ? decide_code1_reg : decide_code0_reg;
  assign rep_release = decide_flags[2];
  assign rep_unexpected = decide_flags[1];
  assign rep_overfill = decide_flags[0];

  // Registered pass and the write register. A report always takes effect.
  always @(posedge clk) begin
    if (rst) begin
      ahead_pass_reg <= 1'b0;
      write_en_reg <= 1'b0;
      write_slot_reg <= {SLOT_W{1'b0}};
      write_record_reg <= {FULL_W{1'b0}};
    end else begin
      ahead_pass_reg <= decide_valid_reg && (decide_report_reg || decide_pass);
      write_en_reg <= decide_touch_reg && (decide_report_reg || decide_pass);
      write_slot_reg <= decide_slot_reg;
      write_record_reg <= decide_after;
    end
  end

endmodule
