// Aged bit of an arrival time, included inside a module
//
// An arrival is held with its aged bit. In the last cycle of every 2^16-cycle
// block, an arrival whose top bit differs from the stamp's becomes aged, so
// an arrival two or more blocks old is always aged and one that is not aged
// lies less than 2^17 cycles back. The result is the bit for the next cycle,
// whether the arrival is held or loaded.
function automatic adm_arrival_aged;
  input aged;
  // Only the top bit of the arrival matters
  /* verilator lint_off UNUSEDSIGNAL */
  input [`ADM_TIME_W-1:0] arrival;
  /* verilator lint_on UNUSEDSIGNAL */
  input [`ADM_TIME_W-1:0] stamp;
  begin
    adm_arrival_aged = aged || ((&stamp[`ADM_SERVICE_W-1:0]) &&
                                (arrival[`ADM_TIME_W-1] != stamp[`ADM_TIME_W-1]));
  end
endfunction
