// Qual and commit gate assertions
`include "adm_defs.vh"

module adm_qual_checker #(
    parameter GROUPS  = 16,
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input wire clk,
    input wire rst,
    input wire [`ADM_TIME_W-1:0] timestamp,
    input wire desc_valid,
    input wire outright_valid,
    input wire [`ADM_ROW_W-1:0] outright_row,
    input wire spread_valid,
    input wire [`ADM_ROW_W-1:0] spread_row,
    input wire [1:0] desc_count_reg,
    input wire desc_wr_ptr_reg,
    input wire [1:0] desc_aged_reg,
    input wire [1:0] desc_arrival_top,
    input wire head_aged,
    input wire [`ADM_TIME_W-1:0] head_arrival,
    input wire [`ADM_TIME_W-1:0] head_age,
    input wire qual_valid,
    input wire qual_first,
    input wire qual_last,
    input wire [`ADM_ROW_W-1:0] qual_row,
    input wire [GROUP_W-1:0] qual_group,
    input wire [`ADM_SEQ_W-1:0] qual_stamp,
    input wire [`ADM_BANKS-1:0] qual_present,
    input wire [`ADM_BANKS*`ADM_PRICE_W-1:0] qual_price,
    input wire [`ADM_BANKS*`ADM_QTY_W-1:0] qual_qty,
    input wire [`ADM_BANKS*`ADM_GEN_W-1:0] qual_gen,
    input wire [`ADM_BANKS*`ADM_LEGS_W-1:0] qual_legs,
    input wire pass_valid,
    input wire [GROUP_W-1:0] pass_group,
    input wire [`ADM_SERVICE_W-1:0] pass_service,
    input wire repend_valid,
    input wire [GROUP_W-1:0] repend_group,
    input wire repend_arrival_aged,
    input wire squash_valid,
    input wire [GROUP_W-1:0] squash_group
);

  // Reset as the design's flops saw it at the last edge. The simulator tests
  // disable iff with current values at the tick, where a one-cycle reset
  // driven just after the edge has already fallen, so we disable on this copy.
  reg rst_sampled;
  always @(posedge clk) rst_sampled <= rst;

  localparam LAST_ROW = `ADM_ROWS - 1;

  wire row_start = outright_valid && (outright_row == {`ADM_ROW_W{1'b0}});

  // Absent banks carry zeros
  reg absent_dirty;
  integer b;

  always @* begin
    absent_dirty = 1'b0;
    for (b = 0; b < `ADM_BANKS; b = b + 1) begin
      if (!qual_present[b] && ((qual_price[b*`ADM_PRICE_W+:`ADM_PRICE_W] != 0) ||
                               (qual_qty[b*`ADM_QTY_W+:`ADM_QTY_W] != 0) ||
                               (qual_gen[b*`ADM_GEN_W+:`ADM_GEN_W] != 0) ||
                               (qual_legs[b*`ADM_LEGS_W+:`ADM_LEGS_W] != 0))) begin
        absent_dirty = 1'b1;
      end
      if (qual_present[b] && (qual_qty[b*`ADM_QTY_W+:`ADM_QTY_W] == 0)) begin
        absent_dirty = 1'b1;
      end
    end
  end

  // Network lanes in lockstep
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      (outright_valid == spread_valid) && (!outright_valid || (outright_row == spread_row)))
  else $error("qual: network lanes out of step");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      outright_valid && !(outright_row == LAST_ROW[`ADM_ROW_W-1:0]) |=>
      outright_valid && (outright_row == $past(
      outright_row
  ) + 1'b1))
  else $error("qual: network rows not consecutive");

  // Descriptor queue
  assert property (@(posedge clk) disable iff (rst || rst_sampled) row_start |-> (desc_count_reg != 2'd0))
  else $error("qual: row 0 without a descriptor");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      desc_valid && !row_start |-> (desc_count_reg < 2'd2))
  else $error("qual: descriptor queue overflow");

  // Aged bits of the queued arrivals. A held entry becomes aged at the end of
  // a 2^16-cycle block when its top bit differs from the stamp's, and stays
  // aged. Only entries written since reset are checked, because the queue
  // array is not reset. We hold the previous cycle's values in registers of
  // each loop iteration, because Verilator 5.052 keeps one history of $past
  // and |=> for a net declared in a generate loop across all its iterations.
  wire block_end = &timestamp[`ADM_SERVICE_W-1:0];
  genvar e;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_desc_aged
      wire entry_write = desc_valid && (desc_wr_ptr_reg == e);
      wire aged_next = desc_aged_reg[e] ||
          (block_end && (desc_arrival_top[e] != timestamp[`ADM_TIME_W-1]));
      reg written;
      reg hold_reg;
      reg predicted_aged_reg;

      always @(posedge clk) begin
        if (rst) begin
          written <= 1'b0;
        end else if (entry_write) begin
          written <= 1'b1;
        end
        hold_reg <= !rst && written && !entry_write;
        predicted_aged_reg <= aged_next;
      end

      assert property (@(posedge clk) disable iff (rst || rst_sampled)
          hold_reg |-> desc_aged_reg[e] == predicted_aged_reg)
      else $error("qual: aged bit of descriptor entry %0d broke the block rule while held", e);
    end
  endgenerate

  // The age worked out a cycle early is the head's age at its gate
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      row_start |-> head_age == timestamp - head_arrival)
  else $error("qual: head age %0d differs from the stamp difference", head_age);

  // An aged arrival saturates the service time and stays aged in its re-pend
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      row_start && head_aged |=> (pass_valid && (pass_service == {`ADM_SERVICE_W{1'b1}})) ||
      (repend_valid && repend_arrival_aged))
  else $error("qual: aged arrival gave a service time below the saturation");

  // Gate outcomes
  assert property (@(posedge clk) disable iff (rst || rst_sampled) !(pass_valid && squash_valid))
  else $error("qual: launch both passed and dropped");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      (squash_valid == repend_valid) && (!squash_valid || (squash_group == repend_group)))
  else $error("qual: drop without re-pend");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) squash_valid |=> !qual_valid [* 6])
  else $error("qual: row of a dropped launch sent");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      pass_valid |=> qual_valid && qual_first && (qual_group == $past(
      pass_group
  )))
  else $error("qual: passed launch without row 0");

  // Rows of a passed launch
  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      qual_valid |-> (qual_first == (qual_row == {`ADM_ROW_W{1'b0}})) &&
      (qual_last == (qual_row == LAST_ROW[`ADM_ROW_W-1:0])))
  else $error("qual: first or last flag wrong");

  assert property (@(posedge clk) disable iff (rst || rst_sampled)
      qual_valid && !qual_last |=> qual_valid && (qual_row == $past(
      qual_row
  ) + 1'b1) && $stable(
      qual_group
  ) && $stable(
      qual_stamp
  ))
  else $error("qual: rows of a launch not consecutive");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) qual_valid && !qual_first |-> $past(
      qual_valid
  ))
  else $error("qual: row without its predecessor");

  assert property (@(posedge clk) disable iff (rst || rst_sampled) qual_valid |-> !absent_dirty)
  else $error("qual: absent result with a value, or a present one with quantity 0");

endmodule

bind adm_qual adm_qual_checker #(
    .GROUPS (GROUPS),
    .GROUP_W(GROUP_W)
) u_qual_checker (
    .clk(clk),
    .rst(rst),
    .timestamp(timestamp),
    .desc_valid(desc_valid),
    .outright_valid(outright_valid),
    .outright_row(outright_row),
    .spread_valid(spread_valid),
    .spread_row(spread_row),
    .desc_count_reg(desc_count_reg),
    .desc_wr_ptr_reg(desc_wr_ptr_reg),
    .desc_aged_reg(desc_aged_reg),
    .desc_arrival_top({desc_mem_reg[1][`ADM_TIME_W-1], desc_mem_reg[0][`ADM_TIME_W-1]}),
    .head_aged(head_aged),
    .head_arrival(head_arrival),
    .head_age(head_age),
    .qual_valid(qual_valid),
    .qual_first(qual_first),
    .qual_last(qual_last),
    .qual_row(qual_row),
    .qual_group(qual_group),
    .qual_stamp(qual_stamp),
    .qual_present(qual_present),
    .qual_price(qual_price),
    .qual_qty(qual_qty),
    .qual_gen(qual_gen),
    .qual_legs(qual_legs),
    .pass_valid(pass_valid),
    .pass_group(pass_group),
    .pass_service(pass_service),
    .repend_valid(repend_valid),
    .repend_group(repend_group),
    .repend_arrival_aged(repend_arrival_aged),
    .squash_valid(squash_valid),
    .squash_group(squash_group)
);
