// Arithmetic shared by the timing error and timing lock detectors.
package bgm_timing_pkg;

  localparam int SQUARE_W = 19;  // widest operand; narrower callers sign-extend

  typedef logic signed [SQUARE_W-1:0] square_in_t;
  typedef logic [2*SQUARE_W-1:0] square_out_t;

  // A negative value is squared as its complement c = -value - 1, so (c + 1)^2 = c^2 + 2c + 1
  // and no carry chain is needed before the partial products. A sign-extended narrow operand
  // leaves the upper partial products constant zero, and synthesis removes them.
  function automatic square_out_t square(input square_in_t value);
    logic negative;
    logic [SQUARE_W-2:0] size;
    square_out_t sum;
    negative = value[SQUARE_W-1];
    size = negative ? ~value[SQUARE_W-2:0] : value[SQUARE_W-2:0];
    sum = negative ? (2 * SQUARE_W)'({size, 1'b1}) : '0;
    for (int k = 0; k < SQUARE_W - 1; k++) begin
      sum = sum + (((2 * SQUARE_W)'({size >> (k + 1), 2'b01}) & {(2 * SQUARE_W) {size[k]}}) << (2 * k));
    end
    return sum;
  endfunction

endpackage
