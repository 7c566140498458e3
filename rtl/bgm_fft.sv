// Memory-based radix-2 FFT over two single-port banks, half a butterfly per clock.
module bgm_fft
  import bgm_est_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // COLLECTION WRITES, IDLE ONLY
    input logic                       i_wr_en,
    input logic          [FFT_AW-1:0] i_wr_addr,
    input bgm_est_cplx_t              i_wr_data,

    // TRANSFORM
    input  logic              i_start,
    input  logic [       3:0] i_log2n,
    input  logic [FFT_AW-1:0] i_base,   // address of the first window sample
    output logic              o_busy,

    // LAST PASS, BINS b AND b + N/2
    output logic          o_out_valid,
    output bgm_fft_cplx_t o_out_pos,
    output bgm_fft_cplx_t o_out_neg,
    output logic          o_out_last
);

  localparam int BFLY_W = FFT_AW - 1;
  localparam int DRAIN_CYCLES = 10;  // last read issue to last write-back, plus margin
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    FFT_IDLE,
    FFT_READ,
    FFT_DRAIN
  } fft_state_e;

  // SEQUENCER
  fft_state_e state_r;
  fft_state_e state_nxt;
  logic [3:0] log2n_r;
  logic [3:0] log2n_nxt;
  logic [FFT_AW-1:0] base_r;
  logic [FFT_AW-1:0] base_nxt;
  logic [3:0] pass_r;
  logic [3:0] pass_nxt;
  logic [FFT_AW-1:0] step_r;
  logic [FFT_AW-1:0] step_nxt;
  logic [DRAIN_W-1:0] drain_r;
  logic [DRAIN_W-1:0] drain_nxt;
  logic [FFT_AW-1:0] size_mask;
  logic last_step;

  assign size_mask = FFT_AW'((1 << log2n_r) - 1);
  assign last_step = (step_r == size_mask);

  always_comb begin
    state_nxt = state_r;
    log2n_nxt = log2n_r;
    base_nxt  = base_r;
    pass_nxt  = pass_r;
    step_nxt  = step_r;
    drain_nxt = drain_r;
    case (state_r)
      FFT_IDLE: begin
        if (i_start) begin
          state_nxt = FFT_READ;
          log2n_nxt = i_log2n;
          base_nxt  = i_base;
          pass_nxt  = '0;
          step_nxt  = '0;
        end
      end
      FFT_READ: begin
        step_nxt = step_r + 1'b1;
        if (last_step) begin
          state_nxt = FFT_DRAIN;
          drain_nxt = DRAIN_W'(DRAIN_CYCLES);
        end
      end
      default: begin
        drain_nxt = drain_r - 1'b1;
        if (drain_r == '0) begin
          step_nxt = '0;
          pass_nxt = pass_r + 1'b1;
          if (pass_r == log2n_r - 1'b1) begin
            state_nxt = FFT_IDLE;
          end else begin
            state_nxt = FFT_READ;
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= FFT_IDLE;
      log2n_r <= 4'(FFT_LOG2_MAX);
      base_r  <= '0;
      pass_r  <= '0;
      step_r  <= '0;
      drain_r <= '0;
    end else begin
      state_r <= state_nxt;
      log2n_r <= log2n_nxt;
      base_r  <= base_nxt;
      pass_r  <= pass_nxt;
      step_r  <= step_nxt;
      drain_r <= drain_nxt;
    end
  end

  assign o_busy = (state_r != FFT_IDLE);

  // BUTTERFLY ADDRESSES
  logic [BFLY_W-1:0] bfly;
  logic [FFT_AW-1:0] low_mask;
  logic [FFT_AW-1:0] index0;
  bgm_fft_meta_t meta0;
  bgm_fft_meta_t meta1_r;
  logic first_pass;  // pass 0 reads the collection buffer
  logic first_pass_r;

  assign bfly     = step_r[FFT_AW-1:1];
  assign low_mask = FFT_AW'((1 << pass_r) - 1);
  assign index0   = ((FFT_AW'(bfly) & ~low_mask) << 1) | (FFT_AW'(bfly) & low_mask);

  always_comb begin
    meta0.valid = (state_r == FFT_READ);
    meta0.odd   = step_r[0];
    meta0.src   = pass_r[0];
    meta0.last  = (pass_r == log2n_r - 1'b1);
    meta0.scale = (pass_r >= 4'(FFT_UNSCALED));
    meta0.addr0 = index0;
    meta0.addr1 = index0 | FFT_AW'(1 << pass_r);
    meta0.angle = TW_ANGLE_W'((FFT_AW'(bfly) & low_mask) << (FFT_LOG2_MAX - 1 - int'(pass_r)));
  end

  assign first_pass = (pass_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      meta1_r.valid <= 1'b0;
    end else begin
      meta1_r.valid <= meta0.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    {meta1_r.odd, meta1_r.src, meta1_r.last, meta1_r.scale} <= {
      meta0.odd, meta0.src, meta0.last, meta0.scale
    };
    first_pass_r <= first_pass;
    meta1_r.addr0 <= meta0.addr0;
    meta1_r.addr1 <= meta0.addr1;
    meta1_r.angle <= meta0.angle;
  end

  // Pass 0 reads the window in bit-reversed order, starting at its base in the circular buffer.
  function automatic logic [FFT_AW-1:0] reverse(input logic [FFT_AW-1:0] value);
    for (int b = 0; b < FFT_AW; b++) begin
      reverse[b] = value[FFT_AW-1-b];
    end
  endfunction

  logic [FFT_AW-1:0] logical;
  logic [FFT_AW-1:0] physical;
  logic [FFT_AW-1:0] read_addr_r;
  bgm_fft_meta_t meta2_r;

  // The b operand is read first, so the butterfly can start its twiddle products a clock early.
  assign logical = meta1_r.odd ? meta1_r.addr0 : meta1_r.addr1;
  assign physical = first_pass_r ? ((reverse(
      logical
  ) >> (FFT_LOG2_MAX - int'(log2n_r))) + base_r) & size_mask : logical;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      meta2_r.valid <= 1'b0;
    end else begin
      meta2_r.valid <= meta1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    {meta2_r.odd, meta2_r.src, meta2_r.last, meta2_r.scale} <= {
      meta1_r.odd, meta1_r.src, meta1_r.last, meta1_r.scale
    };
    meta2_r.addr0 <= meta1_r.addr0;
    meta2_r.addr1 <= meta1_r.addr1;
    meta2_r.angle <= meta1_r.angle;
    read_addr_r <= physical;
  end

  // TWIDDLES
  logic signed [TW_W-1:0] cos_w;
  logic signed [TW_W-1:0] sin_w;

  bgm_twiddle_rom u_rom (
      .i_clk  (i_clk),
      .i_angle(meta2_r.angle),
      .o_cos  (cos_w),
      .o_sin  (sin_w)
  );

  // BANKS
  localparam int WORD_W = $bits(bgm_fft_cplx_t);

  logic [1:0] bank_ce;
  logic [1:0] bank_we;
  logic [1:0][FFT_AW-1:0] bank_addr;
  logic [1:0][WORD_W-1:0] bank_wdata;
  logic [1:0][WORD_W-1:0] bank_rdata;
  logic write_valid;
  logic write_bank;
  logic [FFT_AW-1:0] write_addr;
  bgm_fft_cplx_t write_data;
  bgm_fft_cplx_t collect_data;

  assign collect_data.re = FFT_DW'(i_wr_data.re);
  assign collect_data.im = FFT_DW'(i_wr_data.im);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      bank_ce[k]    = 1'b0;
      bank_we[k]    = 1'b0;
      bank_addr[k]  = read_addr_r;
      bank_wdata[k] = write_data;
      if (meta2_r.valid && (meta2_r.src == k[0])) begin
        bank_ce[k] = 1'b1;
      end
      if (write_valid && (write_bank == k[0])) begin
        bank_ce[k]   = 1'b1;
        bank_we[k]   = 1'b1;
        bank_addr[k] = write_addr;
      end
    end
    if (!o_busy && i_wr_en) begin
      bank_ce[0]    = 1'b1;
      bank_we[0]    = 1'b1;
      bank_addr[0]  = i_wr_addr;
      bank_wdata[0] = collect_data;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_bank
    bgm_spram #(
        .WIDTH(WORD_W),
        .DEPTH(1 << FFT_AW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (bank_ce[k]),
        .i_we   (bank_we[k]),
        .i_addr (bank_addr[k]),
        .i_wdata(bank_wdata[k]),
        .o_rdata(bank_rdata[k])
    );
  end

  // READ DATA
  logic [1:0] late_valid_r;  // read data, then its register
  logic [1:0] late_odd_r;
  logic [1:0] late_src_r;
  logic [1:0] late_last_r;
  logic [1:0] late_scale_r;
  logic [1:0][FFT_AW-1:0] late_addr0_r;
  logic [1:0][FFT_AW-1:0] late_addr1_r;
  bgm_fft_cplx_t read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      late_valid_r <= '0;
    end else begin
      late_valid_r <= {late_valid_r[0], meta2_r.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    late_odd_r   <= {late_odd_r[0], meta2_r.odd};
    late_src_r   <= {late_src_r[0], meta2_r.src};
    late_last_r  <= {late_last_r[0], meta2_r.last};
    late_scale_r <= {late_scale_r[0], meta2_r.scale};
    late_addr0_r <= {late_addr0_r[0], meta2_r.addr0};
    late_addr1_r <= {late_addr1_r[0], meta2_r.addr1};
    read_r       <= bank_rdata[late_src_r[0]];
  end

  // BUTTERFLY
  localparam int WMETA_W = $bits(bgm_fft_wmeta_t);

  bgm_fft_wmeta_t wmeta_in;
  bgm_fft_wmeta_t wmeta_out;
  logic [WMETA_W-1:0] wmeta_bits;
  logic bfly_valid;
  bgm_fft_cplx_t bfly_a;
  bgm_fft_cplx_t bfly_b;

  assign wmeta_in.dst   = ~late_src_r[1];
  assign wmeta_in.last  = late_last_r[1];
  assign wmeta_in.addr0 = late_addr0_r[1];
  assign wmeta_in.addr1 = late_addr1_r[1];

  bgm_fft_butterfly #(
      .META_W(WMETA_W)
  ) u_butterfly (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_first (late_valid_r[1] && !late_odd_r[1]),
      .i_second(late_valid_r[1] && late_odd_r[1]),
      .i_data  (read_r),
      .i_cos   (cos_w),
      .i_sin   (sin_w),
      .i_scale (late_scale_r[1]),
      .i_meta  (wmeta_in),
      .o_valid (bfly_valid),
      .o_a     (bfly_a),
      .o_b     (bfly_b),
      .o_meta  (wmeta_bits)
  );

  assign wmeta_out = bgm_fft_wmeta_t'(wmeta_bits);

  // WRITE-BACK
  logic second_r;
  bgm_fft_cplx_t second_data_r;
  logic second_bank_r;
  logic [FFT_AW-1:0] second_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      second_r <= 1'b0;
    end else begin
      second_r <= bfly_valid && !wmeta_out.last;
    end
  end

  always_ff @(posedge i_clk) begin
    second_data_r <= bfly_b;
    second_bank_r <= wmeta_out.dst;
    second_addr_r <= wmeta_out.addr1;
  end

  always_comb begin
    write_valid = 1'b0;
    write_bank  = wmeta_out.dst;
    write_addr  = wmeta_out.addr0;
    write_data  = bfly_a;
    if (bfly_valid && !wmeta_out.last) begin
      write_valid = 1'b1;
    end else if (second_r) begin
      write_valid = 1'b1;
      write_bank  = second_bank_r;
      write_addr  = second_addr_r;
      write_data  = second_data_r;
    end
  end

  // LAST PASS OUTPUT
  logic [BFLY_W-1:0] half_mask;

  assign half_mask   = BFLY_W'((1 << (log2n_r - 1'b1)) - 1);
  assign o_out_valid = bfly_valid && wmeta_out.last;
  assign o_out_pos   = bfly_a;
  assign o_out_neg   = bfly_b;
  assign o_out_last  = o_out_valid && (wmeta_out.addr0[BFLY_W-1:0] == half_mask);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    !(meta2_r.valid && write_valid && (meta2_r.src == write_bank)));

  a_write_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    !(bfly_valid && !wmeta_out.last && second_r));

  a_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_start && !o_busy |-> (i_log2n >= 4'(FFT_LOG2_MIN)) && (i_log2n <= 4'(FFT_LOG2_MAX)));

  a_no_collect_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_busy |-> !i_wr_en);
`endif

endmodule
