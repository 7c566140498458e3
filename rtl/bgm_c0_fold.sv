// Delay line and pre-adder of one C0 filter arm, folded about the centre tap.
module bgm_c0_fold
  import bgm_pkg::*;
#(
    parameter int TAPS = C0_TAPS  // fewer only for a reduced layout, which uses the centre taps
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_valid,
    input  logic signed [BB_W-1:0]         i_smp,
    output logic        [TAPS/2:0][BB_W:0] o_pre
);

  localparam int CENTRE = TAPS / 2;
  localparam int COEFS = CENTRE + 1;
  localparam int PRE_W = BB_W + 1;
  localparam int SUM_W = PRE_W + 20;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Every add of the filter has a whole stage to itself, so it is a ripple carry.
  typedef bgm_arith_pkg::bgm_ripple#(SUM_W) ripple;

  // DELAY LINE AND PRE-ADDER
  // The pre-adder reads the line as it stands after the shift and is registered with it, so a
  // sample meets the taps in the cycle after it enters, as it did before folding. The oldest sample
  // is never stored, it is folded while it shifts out of line_r[TAPS-2].
  logic [ TAPS-2:0][ BB_W-1:0] line_r;
  logic [ TAPS-1:0][ BB_W-1:0] window;
  logic [COEFS-1:0][PRE_W-1:0] pre_nxt;
  logic [COEFS-1:0][PRE_W-1:0] pre_r;

  assign window = {line_r, i_smp};

  always_comb begin
    for (int k = 0; k < CENTRE; k++) begin
      pre_nxt[k] =
          PRE_W'(ripple::add(sum_t'($signed(window[k])), sum_t'($signed(window[TAPS-1-k]))));
    end
    pre_nxt[CENTRE] = {window[CENTRE][BB_W-1], window[CENTRE]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      line_r <= '0;
      pre_r  <= '0;
    end else if (i_valid) begin
      line_r <= window[TAPS-2:0];
      pre_r  <= pre_nxt;
    end
  end

  assign o_pre = pre_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_taps_fit :
    assert (TAPS % 2 == 1 && TAPS >= 3 && TAPS <= C0_TAPS)
    else $fatal(1, "TAPS must be odd, from 3 to C0_TAPS");
  end
`endif

endmodule
