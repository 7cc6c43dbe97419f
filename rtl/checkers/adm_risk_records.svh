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

// Quantity a slot record reserves on each of its legs, with the in-use bit
// above the record (FULL_W, IN_USE and QTY_W come from the including checker)
function automatic logic [QTY_W-1:0] reservation(input logic [FULL_W-1:0] record);
  if (!record[IN_USE] || record[`RISK_REC_CLOSING]) begin
    reservation = '0;
  end else if (record[`RISK_REC_PEND] &&
               (record[`RISK_REC_PENDING_QTY] > record[`RISK_REC_LEAVES])) begin
    reservation = record[`RISK_REC_PENDING_QTY];
  end else begin
    reservation = record[`RISK_REC_LEAVES];
  end
endfunction
