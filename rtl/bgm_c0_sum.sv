// Adder tree, rounding and saturation of one C0 filter arm.
module bgm_c0_sum
  import bgm_pkg::*;
#(
    parameter int TAPS = C0_TAPS  // fewer only for a reduced layout, which uses the centre taps
) (
    input  logic                              i_clk,
    input  logic signed [TAPS/2:0][BB_W+16:0] i_prod,
    output logic signed [BB_W-1:0]            o_smp
);

  localparam int COEFS = TAPS / 2 + 1;
  localparam int PROD_W = BB_W + 17;
  localparam int N1 = (COEFS + 1) / 2;
  localparam int N2 = (N1 + 1) / 2;
  localparam int N3 = (N2 + 1) / 2;
  localparam int N4 = (N3 + 1) / 2;
  localparam int SUM_W = PROD_W + 4;
  localparam int OUT_SHIFT = 15;
  localparam int ROUND_W = SUM_W - OUT_SHIFT;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  function automatic logic [BB_W-1:0] saturate(input round_t value);
    if (value > round_t'(2 ** (BB_W - 1) - 1)) return {1'b0, {(BB_W - 1) {1'b1}}};
    if (value < -round_t'(2 ** (BB_W - 1))) return {1'b1, {(BB_W - 1) {1'b0}}};
    return value[BB_W-1:0];
  endfunction

  // Every add of the filter has a whole stage to itself, so it is a ripple carry.
  typedef bgm_arith_pkg::bgm_ripple#(SUM_W) ripple;

  // ADDER TREE
  sum_t [N1-1:0] sum1_r, sum1_nxt;
  sum_t [N2-1:0] sum2_r, sum2_nxt;
  sum_t [N3-1:0] sum3_r, sum3_nxt;
  sum_t [N4-1:0] sum4_r, sum4_nxt;

  always_comb begin
    for (int k = 0; k < N1; k++) begin
      sum1_nxt[k] = sum_t'($signed(i_prod[2*k]));
      if (2 * k + 1 < COEFS) sum1_nxt[k] = ripple::add(sum1_nxt[k], sum_t'($signed(i_prod[2*k+1])));
    end
    for (int k = 0; k < N2; k++) begin
      sum2_nxt[k] = sum1_r[2*k];
      if (2 * k + 1 < N1) sum2_nxt[k] = ripple::add(sum2_nxt[k], sum1_r[2*k+1]);
    end
    for (int k = 0; k < N3; k++) begin
      sum3_nxt[k] = sum2_r[2*k];
      if (2 * k + 1 < N2) sum3_nxt[k] = ripple::add(sum3_nxt[k], sum2_r[2*k+1]);
    end
    for (int k = 0; k < N4; k++) begin
      sum4_nxt[k] = sum3_r[2*k];
      if (2 * k + 1 < N3) sum4_nxt[k] = ripple::add(sum4_nxt[k], sum3_r[2*k+1]);
    end
  end

  // ROUNDING AND SATURATION
  localparam sum_t HALF = sum_t'(1) <<< (OUT_SHIFT - 1);

  round_t round_nxt;
  round_t round_r;
  logic [BB_W-1:0] out_nxt;
  logic [BB_W-1:0] out_r;

  assign round_nxt = round_t'(ripple::add(sum4_r[0], HALF) >>> OUT_SHIFT);
  assign out_nxt   = saturate(round_r);

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    sum1_r  <= sum1_nxt;
    sum2_r  <= sum2_nxt;
    sum3_r  <= sum3_nxt;
    sum4_r  <= sum4_nxt;
    round_r <= round_nxt;
    out_r   <= out_nxt;
  end

  assign o_smp = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_tree_depth :
    assert (N4 == 1)
    else $fatal(1, "the adder tree must end in one sum after four levels");
  end
`endif

endmodule
