// Sine and cosine of a 32-bit phase from one quarter-wave table each, two clocks.
module bgm_sincos (
    input  logic               i_clk,
    input  logic        [31:0] i_phase,
    output logic signed [15:0] o_sin,
    output logic signed [15:0] o_cos
);

  localparam int ANGLE_W = 12;  // table resolution, 4096 steps per turn
  localparam int ADDR_W = ANGLE_W - 2;

  // ROUND PHASE TO TABLE STEPS
  logic [ANGLE_W-1:0] angle;
  logic [ANGLE_W-1:0] angle_cos;

  assign angle = i_phase[31-:ANGLE_W] + ANGLE_W'(i_phase[31-ANGLE_W]);
  assign angle_cos = angle + ANGLE_W'(2 ** ADDR_W);

  // QUADRANT FOLDING
  logic [ADDR_W:0] addr_sin_r;
  logic [ADDR_W:0] addr_cos_r;
  logic neg_sin_r;
  logic neg_cos_r;

  function automatic logic [ADDR_W:0] fold(input logic [ANGLE_W-1:0] value);
    if (value[ADDR_W]) begin
      return (ADDR_W + 1)'(2 ** ADDR_W) - (ADDR_W + 1)'(value[ADDR_W-1:0]);
    end
    return (ADDR_W + 1)'(value[ADDR_W-1:0]);
  endfunction

  always_ff @(posedge i_clk) begin
    addr_sin_r <= fold(angle);
    addr_cos_r <= fold(angle_cos);
    neg_sin_r  <= angle[ANGLE_W-1];
    neg_cos_r  <= angle_cos[ANGLE_W-1];
  end

  // TABLES
  logic signed [15:0] sin_mag;
  logic signed [15:0] cos_mag;

  bgm_sincos_table u_sin_table (
      .i_addr (addr_sin_r),
      .o_value(sin_mag)
  );

  bgm_sincos_table u_cos_table (
      .i_addr (addr_cos_r),
      .o_value(cos_mag)
  );

  logic signed [15:0] sin_r;
  logic signed [15:0] cos_r;

  always_ff @(posedge i_clk) begin
    sin_r <= neg_sin_r ? -sin_mag : sin_mag;
    cos_r <= neg_cos_r ? -cos_mag : cos_mag;
  end

  assign o_sin = sin_r;
  assign o_cos = cos_r;

  // ASSERTIONS
  // The derotator relies on neither output reaching -32768. The amplitude tolerance covers the
  // rounding of both table entries.
`ifndef SYNTHESIS
  localparam int AMPLITUDE = 32767;
  localparam int AMPLITUDE_TOL = 2 ** 17;

  int power;

  assign power = int'(o_sin) * int'(o_sin) + int'(o_cos) * int'(o_cos);

  a_sin_range :
  assert property (@(posedge i_clk) 1'b1 |=> o_sin >= -16'(AMPLITUDE) && o_cos >= -16'(AMPLITUDE));
  a_unit_circle :
  assert property (@(posedge i_clk) 1'b1 |=> ##1 power >= AMPLITUDE * AMPLITUDE - AMPLITUDE_TOL &&
                   power <= AMPLITUDE * AMPLITUDE + AMPLITUDE_TOL);
  a_known :
  assert property (@(posedge i_clk) !$isunknown(i_phase) |=> ##1 !$isunknown({o_sin, o_cos}));
`endif

endmodule
