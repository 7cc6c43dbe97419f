// Carry-select add, included inside a module body that defines ADD_W and
// ADD_LOW_W. The upper part is formed for both carries while the lower part
// ripples, because synthesis builds a full-width ripple adder that misses the
// clock at the slow corner.
function automatic [ADD_W-1:0] add_select;
  input [ADD_W-1:0] a;
  input [ADD_W-1:0] b;
  input carry;
  reg [ADD_LOW_W:0] low;
  reg [ADD_W-ADD_LOW_W-1:0] high_zero;
  reg [ADD_W-ADD_LOW_W-1:0] high_one;
  begin
    low = {1'b0, a[ADD_LOW_W-1:0]} + {1'b0, b[ADD_LOW_W-1:0]} + {{ADD_LOW_W{1'b0}}, carry};
    high_zero = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W];
    high_one = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W] + 1'b1;
    add_select = {low[ADD_LOW_W] ? high_one : high_zero, low[ADD_LOW_W-1:0]};
  end
endfunction
