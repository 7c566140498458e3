// Ripple-carry adds and front-end saturation shared by the datapath units.
package bgm_arith_pkg;

  localparam int RIPPLE_W = 64;  // widest add; narrower callers cut the sum back

  typedef logic [RIPPLE_W-1:0] bgm_ripple_t;

  // The flow maps a + to a parallel-prefix adder that is several times larger than a ripple
  // carry. Each sum bit depends only on the bits below it, so synthesis removes the upper bits
  // that a narrower caller drops.
  function automatic bgm_ripple_t ripple_sum(input bgm_ripple_t a, input bgm_ripple_t b,
                                             input logic carry_in);
    bgm_ripple_t total;
    logic carry;
    carry = carry_in;
    for (int k = 0; k < RIPPLE_W; k++) begin
      total[k] = a[k] ^ b[k] ^ carry;
      carry = (a[k] & b[k]) | (carry & (a[k] ^ b[k]));
    end
    return total;
  endfunction

  // SIGNED ADD OF ANY WIDTH
  // The class only carries the width, so that callers of any width can share one function.
  // Operands are sign-extended in and the sum is cut back to W bits.
  /* verilator lint_off DECLFILENAME */  // kept beside the function that it wraps
  virtual class bgm_ripple #(
      parameter int W = RIPPLE_W
  );
    static function logic signed [W-1:0] add(input logic signed [W-1:0] a,
                                             input logic signed [W-1:0] b);
      return W'(ripple_sum(bgm_ripple_t'(a), bgm_ripple_t'(b), 1'b0));
    endfunction
  endclass

  // FRONT-END ROUNDING
  // Drops FRAC_W fraction bits of a W-bit sum, which already holds its rounding constant, and
  // saturates the result to the FE_W word of the conditioning and decimator outputs.
  virtual class bgm_front #(
      parameter int W = RIPPLE_W,
      parameter int FRAC_W = 0
  );
    typedef logic signed [W-1:0] wide_t;

    static function logic signed [bgm_pkg::FE_W-1:0] saturate(input wide_t value);
      wide_t shifted;
      shifted = value >>> FRAC_W;
      if (shifted > wide_t'(2 ** (bgm_pkg::FE_W - 1) - 1)) begin
        return {1'b0, {(bgm_pkg::FE_W - 1) {1'b1}}};
      end else if (shifted < -wide_t'(2 ** (bgm_pkg::FE_W - 1))) begin
        return {1'b1, {(bgm_pkg::FE_W - 1) {1'b0}}};
      end
      return shifted[bgm_pkg::FE_W-1:0];
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
