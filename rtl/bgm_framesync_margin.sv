// Search margin of the frame synchronizer: the replay noise bound in bits at the active sample rate.
module bgm_framesync_margin (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [15:0] i_latency,       // presence latency 2^(w+1) + 16, in ring samples
    input  logic [31:0] i_farrow_ratio,  // ring samples per Farrow output, UQ2.30
    output logic [15:0] o_margin         // delivered bits
);

  // The bound is 2^w + 16 = (latency + 16) / 2 ring samples, and a bit takes 4 * ratio / 2^30
  // of them, so the margin is (latency + 16) * 2^27 / ratio. A restoring division forms one
  // quotient bit per clock, most significant first, and registers a result every 17 clocks.
  localparam int QUOT_W = 16;
  localparam int WIDE_W = 48;  // ratio shifted by the quotient width

  // DIVISION STATE
  logic [       4:0] step_r;  // quotient bit formed in this clock, 16 to load
  logic [       4:0] step_nxt;
  logic [WIDE_W-1:0] rem_r;
  logic [WIDE_W-1:0] rem_nxt;
  logic [WIDE_W-1:0] shifted_r;  // ratio shifted to the quotient bit of this clock
  logic [WIDE_W-1:0] shifted_nxt;
  logic [QUOT_W-1:0] quot_r;
  logic [QUOT_W-1:0] quot_nxt;
  logic              sat_r;  // quotient beyond 16 bits, or a zero ratio
  logic              sat_nxt;
  logic [QUOT_W-1:0] margin_nxt;
  logic [WIDE_W-1:0] numerator;
  logic [  WIDE_W:0] trial;

  assign numerator = {4'd0, i_latency + 16'd16, 28'd0} >> 1;
  assign trial     = {1'b0, rem_r} - {1'b0, shifted_r};

  always_comb begin
    step_nxt    = step_r;
    rem_nxt     = rem_r;
    shifted_nxt = shifted_r;
    quot_nxt    = quot_r;
    sat_nxt     = sat_r;
    margin_nxt  = o_margin;

    if (step_r == 5'd16) begin
      // LOAD
      rem_nxt     = numerator;
      shifted_nxt = {1'b0, i_farrow_ratio, 15'd0};
      quot_nxt    = '0;
      sat_nxt     = (i_farrow_ratio == '0) || (numerator >= {i_farrow_ratio, 16'd0});
      step_nxt    = 5'd15;
    end else begin
      // QUOTIENT BIT
      if (!trial[WIDE_W]) begin
        rem_nxt = trial[WIDE_W-1:0];
      end
      quot_nxt    = {quot_r[QUOT_W-2:0], !trial[WIDE_W]};
      shifted_nxt = shifted_r >> 1;
      if (step_r == 5'd0) begin
        margin_nxt = sat_r ? '1 : quot_nxt;
        step_nxt   = 5'd16;
      end else begin
        step_nxt = step_r - 5'd1;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r    <= 5'd16;
      rem_r     <= '0;
      shifted_r <= '0;
      quot_r    <= '0;
      sat_r     <= 1'b0;
      o_margin  <= '1;
    end else begin
      step_r    <= step_nxt;
      rem_r     <= rem_nxt;
      shifted_r <= shifted_nxt;
      quot_r    <= quot_nxt;
      sat_r     <= sat_nxt;
      o_margin  <= margin_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r <= 5'd16);
`endif

endmodule
