// Entry placement table and instrument legs, included inside module bodies

// Row of an entry
function automatic [`ADM_ROW_W-1:0] adm_entry_row;
  input [`ADM_ENTRY_W-1:0] entry;
  begin
    case (entry)
      6'd0, 6'd1, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16: adm_entry_row = 3'd0;
      6'd2, 6'd3, 6'd17, 6'd18, 6'd19, 6'd20, 6'd21: adm_entry_row = 3'd1;
      6'd4, 6'd5, 6'd22, 6'd23, 6'd24, 6'd25, 6'd26: adm_entry_row = 3'd2;
      6'd6, 6'd7, 6'd27, 6'd28, 6'd29, 6'd30, 6'd31: adm_entry_row = 3'd3;
      6'd8, 6'd9, 6'd32, 6'd33, 6'd34, 6'd35, 6'd36: adm_entry_row = 3'd4;
      default: adm_entry_row = 3'd5;
    endcase
  end
endfunction

// Bank of an entry
function automatic [`ADM_BANK_W-1:0] adm_entry_bank;
  input [`ADM_ENTRY_W-1:0] entry;
  begin
    if (entry < 6'd12) begin
      adm_entry_bank = {2'b00, entry[0]};
    end else begin
      case (entry)
        6'd12, 6'd17, 6'd22, 6'd27, 6'd32, 6'd37: adm_entry_bank = 3'd2;
        6'd13, 6'd18, 6'd23, 6'd28, 6'd33, 6'd38: adm_entry_bank = 3'd3;
        6'd14, 6'd19, 6'd24, 6'd29, 6'd34, 6'd39: adm_entry_bank = 3'd4;
        6'd15, 6'd20, 6'd25, 6'd30, 6'd35, 6'd40: adm_entry_bank = 3'd5;
        default: adm_entry_bank = 3'd6;
      endcase
    end
  end
endfunction

// Entry held at a row and bank
function automatic [`ADM_ENTRY_W-1:0] adm_place_entry;
  input [`ADM_ROW_W-1:0] row;
  input [`ADM_BANK_W-1:0] bank;
  begin
    if (bank < 3'd2) begin
      adm_place_entry = {2'b00, row, bank[0]};
    end else begin
      adm_place_entry = 6'd12 + 6'd5 * {3'b000, row} + {3'b000, bank} - 6'd2;
    end
  end
endfunction

// Front expiration of an instrument (the outright itself for outrights)
function automatic [`ADM_EXP_W-1:0] adm_instr_front;
  input [`ADM_INSTR_W-1:0] instr;
  begin
    case (instr)
      5'd0, 5'd6, 5'd7, 5'd8, 5'd9, 5'd10: adm_instr_front = 3'd0;
      5'd1, 5'd11, 5'd12, 5'd13, 5'd14: adm_instr_front = 3'd1;
      5'd2, 5'd15, 5'd16, 5'd17: adm_instr_front = 3'd2;
      5'd3, 5'd18, 5'd19: adm_instr_front = 3'd3;
      5'd4, 5'd20: adm_instr_front = 3'd4;
      default: adm_instr_front = 3'd5;
    endcase
  end
endfunction

// Back expiration of an instrument (the outright itself for outrights)
function automatic [`ADM_EXP_W-1:0] adm_instr_back;
  input [`ADM_INSTR_W-1:0] instr;
  begin
    case (instr)
      5'd0: adm_instr_back = 3'd0;
      5'd1, 5'd6: adm_instr_back = 3'd1;
      5'd2, 5'd7, 5'd11: adm_instr_back = 3'd2;
      5'd3, 5'd8, 5'd12, 5'd15: adm_instr_back = 3'd3;
      5'd4, 5'd9, 5'd13, 5'd16, 5'd18: adm_instr_back = 3'd4;
      default: adm_instr_back = 3'd5;
    endcase
  end
endfunction

// Spread instrument of two distinct expirations, in either order
function automatic [`ADM_INSTR_W-1:0] adm_spread_instr;
  input [`ADM_EXP_W-1:0] first;
  input [`ADM_EXP_W-1:0] second;
  reg [`ADM_EXP_W-1:0] front;
  reg [`ADM_EXP_W-1:0] back;
  begin
    front = (first < second) ? first : second;
    back = (first < second) ? second : first;
    case (front)
      3'd0: adm_spread_instr = 5'd5 + {2'b00, back};
      3'd1: adm_spread_instr = 5'd9 + {2'b00, back};
      3'd2: adm_spread_instr = 5'd12 + {2'b00, back};
      3'd3: adm_spread_instr = 5'd14 + {2'b00, back};
      default: adm_spread_instr = 5'd15 + {2'b00, back};
    endcase
  end
endfunction
