// In-track estimate check: false lock, Doppler rate and ramp preload from the coarse estimator.
module bgm_acq_ctrl_check (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_active,        // in TRACK and staying there
    input  logic               i_start,         // valid estimate of our own start, in TRACK
    input  logic               i_drop_history,
    input  logic               i_periodic,      // the estimate came from the period timer
    input  logic signed [31:0] i_est_freq,
    input  logic        [31:0] i_nco_scale,
    input  logic        [31:0] i_nco_freq,
    input  logic        [31:0] i_thresh,
    input  logic               i_ramp_preload,
    input  logic        [31:0] i_est_period,
    output logic               o_false_lock,
    output logic signed [31:0] o_est_word,
    output logic signed [31:0] o_doppler_rate,
    output logic signed [31:0] o_nco_ramp,
    output logic               o_nco_ramp_load,

    // SHARED MULTIPLIER
    output logic               o_mul_start,
    output logic signed [31:0] o_mul_a,
    output logic        [31:0] o_mul_b,
    input  logic               i_mul_valid,  // result of our own start
    input  logic signed [63:0] i_mul_p
);

  localparam logic [31:0] FIVE_THIRDS = 32'd109227;  // 5/3 in Q1.16

  // SEQUENCER STATE
  typedef enum logic [2:0] {
    CALC_IDLE,
    CALC_FREQ,
    CALC_ABS,
    CALC_CMP,
    CALC_RATE,
    CALC_SAT,
    CALC_RAMP
  } calc_e;

  calc_e              calc_r;
  calc_e              calc_nxt;
  logic               mul_go;
  logic signed [31:0] mul_a;
  logic        [31:0] mul_b;
  logic signed [31:0] est_word_r;  // estimate in frequency-word units
  logic signed [31:0] est_word_nxt;
  logic signed [31:0] diff_r;
  logic signed [31:0] diff_nxt;
  logic        [31:0] mag_r;
  logic        [31:0] mag_nxt;
  logic signed [31:0] prev_word_r;
  logic signed [31:0] prev_word_nxt;
  logic signed [31:0] delta_r;
  logic signed [31:0] delta_nxt;
  logic               hist_valid_r;
  logic               hist_valid_nxt;
  logic               cur_periodic_r;
  logic               cur_periodic_nxt;
  logic signed [63:0] shifted_r;
  logic signed [63:0] shifted_nxt;
  logic        [ 4:0] period_log2_r;
  logic        [ 4:0] period_log2;
  logic signed [31:0] doppler_r;
  logic signed [31:0] doppler_nxt;
  logic signed [31:0] ramp_r;
  logic signed [31:0] ramp_nxt;
  logic               ramp_load_r;
  logic               ramp_load_nxt;

  // 32-bit saturation
  function automatic logic signed [31:0] sat32(input logic signed [63:0] value);
    if (value > 64'sh7FFF_FFFF) begin
      return 32'sh7FFF_FFFF;
    end else if (value < -64'sh8000_0000) begin
      return -32'sh8000_0000;
    end
    return value[31:0];
  endfunction

  always_comb begin
    period_log2 = '0;
    for (int b = 0; b < 32; b++) begin
      if (i_est_period[b]) begin
        period_log2 = 5'(b);
      end
    end
  end

  // CHECK SEQUENCE
  assign o_false_lock = calc_r == CALC_CMP && mag_r > i_thresh;

  always_comb begin
    calc_nxt         = calc_r;
    mul_go           = 1'b0;
    mul_a            = i_est_freq;
    mul_b            = i_nco_scale;
    est_word_nxt     = est_word_r;
    diff_nxt         = diff_r;
    mag_nxt          = mag_r;
    delta_nxt        = delta_r;
    prev_word_nxt    = prev_word_r;
    hist_valid_nxt   = hist_valid_r;
    cur_periodic_nxt = cur_periodic_r;
    shifted_nxt      = shifted_r;
    doppler_nxt      = doppler_r;
    ramp_nxt         = ramp_r;
    ramp_load_nxt    = 1'b0;

    case (calc_r)
      CALC_IDLE: begin
        if (i_start) begin
          mul_go           = 1'b1;
          cur_periodic_nxt = i_periodic;
          calc_nxt         = CALC_FREQ;
        end
      end

      CALC_FREQ: begin
        if (i_mul_valid) begin
          est_word_nxt = i_mul_p[55:24];
          diff_nxt     = i_mul_p[55:24] - i_nco_freq;
          calc_nxt     = CALC_ABS;
        end
      end

      CALC_ABS: begin
        mag_nxt   = diff_r[31] ? 32'(-diff_r) : 32'(diff_r);
        delta_nxt = est_word_r - prev_word_r;
        calc_nxt  = CALC_CMP;
      end

      CALC_CMP: begin
        calc_nxt = CALC_IDLE;
        if (!o_false_lock) begin
          prev_word_nxt  = est_word_r;
          hist_valid_nxt = 1'b1;
          if (hist_valid_r) begin
            doppler_nxt = delta_r;
            if (i_ramp_preload && cur_periodic_r) begin
              mul_a    = delta_r;
              mul_go   = 1'b1;
              calc_nxt = CALC_RATE;
            end
          end
        end
      end

      CALC_RATE: begin
        if (i_mul_valid) begin
          shifted_nxt = i_mul_p >>> period_log2_r;
          calc_nxt    = CALC_SAT;
        end
      end

      CALC_SAT: begin
        mul_a    = sat32(shifted_r);
        mul_b    = FIVE_THIRDS;
        mul_go   = 1'b1;
        calc_nxt = CALC_RAMP;
      end

      CALC_RAMP: begin
        if (i_mul_valid) begin
          ramp_nxt      = sat32(i_mul_p >>> 16);
          ramp_load_nxt = 1'b1;
          calc_nxt      = CALC_IDLE;
        end
      end

      default: calc_nxt = CALC_IDLE;
    endcase

    if (i_drop_history) begin
      hist_valid_nxt = 1'b0;
    end

    // Leaving TRACK drops the check and the estimate history.
    if (!i_active) begin
      calc_nxt       = CALC_IDLE;
      mul_go         = 1'b0;
      hist_valid_nxt = 1'b0;
      ramp_load_nxt  = 1'b0;
    end
    if (i_clear) begin
      doppler_nxt = '0;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    est_word_r    <= est_word_nxt;
    diff_r        <= diff_nxt;
    mag_r         <= mag_nxt;
    delta_r       <= delta_nxt;
    prev_word_r   <= prev_word_nxt;
    shifted_r     <= shifted_nxt;
    period_log2_r <= period_log2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_r         <= CALC_IDLE;
      hist_valid_r   <= 1'b0;
      cur_periodic_r <= 1'b0;
      doppler_r      <= '0;
      ramp_r         <= '0;
      ramp_load_r    <= 1'b0;
    end else begin
      calc_r         <= calc_nxt;
      hist_valid_r   <= hist_valid_nxt;
      cur_periodic_r <= cur_periodic_nxt;
      doppler_r      <= doppler_nxt;
      ramp_r         <= ramp_nxt;
      ramp_load_r    <= ramp_load_nxt;
    end
  end

  assign o_est_word      = est_word_r;
  assign o_doppler_rate  = doppler_r;
  assign o_nco_ramp      = ramp_r;
  assign o_nco_ramp_load = ramp_load_r;
  assign o_mul_start     = mul_go;
  assign o_mul_a         = mul_a;
  assign o_mul_b         = mul_b;

  // ASSERTIONS
`ifndef SYNTHESIS
  ap_ramp_or_false_lock :
  assert property (@(posedge i_clk) !i_rst_n || !(o_nco_ramp_load && o_false_lock));

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_active |=> calc_r == CALC_IDLE && !o_nco_ramp_load)
  else $error("check kept running outside TRACK");
`endif
`endif

endmodule
