// Coefficient products of one C0 filter arm, registered.
module bgm_c0_products
  import bgm_pkg::*;
#(
    parameter int TAPS = C0_TAPS  // fewer only for a reduced layout, which uses the centre taps
) (
    input  logic                                  i_clk,
    input  logic        [C0_COEFS-1:0][     15:0] i_taps,
    input  logic        [    TAPS/2:0][   BB_W:0] i_pre,
    output logic signed [    TAPS/2:0][BB_W+16:0] o_prod
);

  localparam int COEFS = TAPS / 2 + 1;
  localparam int FIRST_COEF = C0_COEFS - COEFS;
  localparam int PRE_W = BB_W + 1;
  localparam int PROD_W = PRE_W + 16;

  logic signed [COEFS-1:0][PROD_W-1:0] prod_nxt;
  logic signed [COEFS-1:0][PROD_W-1:0] prod_r;

  for (genvar k = 0; k < COEFS; k++) begin : g_tap
    bgm_mul #(
        .A_W(PRE_W),
        .B_W(16)
    ) u_mul (
        .i_a(i_pre[k]),
        .i_b(i_taps[FIRST_COEF+k]),
        .o_p(prod_nxt[k])
    );
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  assign o_prod = prod_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar k = 0; k < COEFS; k++) begin : g_check
    a_product :
    assert property (@(posedge i_clk) 1'b1 |=> o_prod[k] == $past(
        PROD_W'($signed(i_pre[k])) * PROD_W'($signed(i_taps[FIRST_COEF+k]))
    ));
  end
`endif

endmodule
