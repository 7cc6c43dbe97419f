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
