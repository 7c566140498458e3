// Register file bench: cycle model of the documented rules, directed cases and random traffic.
module tb_regs;
  import bgm_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int RANDOM_CYCLES = 120000;

  // The fraction carries into FREQ on about five steps in eight.
  localparam logic [FREQ_EXT_W-1:0] FREQ_STEP = FREQ_EXT_W'(56'h0000_0123_9E37_79);

  localparam logic [3:0] TIM_WINDOW_MIN = 4'd8;
  localparam int K_NONE = 0;
  localparam int K_ID = 1;
  localparam int K_CTRL = 2;
  localparam int K_RO = 3;
  localparam int K_W1C = 4;
  localparam int K_RW = 5;
  localparam int K_CNT = 6;
  localparam int K_C0DATA = 7;

  // DUT
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic        [APB_AW-1:0] paddr = '0;
  logic        [APB_DW-1:0] pwdata = '0;
  logic        [       3:0] pstrb = '0;
  logic        [       2:0] pprot = '0;
  logic                     pready;
  logic        [APB_DW-1:0] prdata;
  logic                     pslverr;
  bgm_wcfg_t                wcfg;
  bgm_rcfg_t                rcfg_pend;
  bgm_fcfg_t                fcfg_pend;
  bgm_acfg_t                acfg;
  logic                     cfg_load;
  logic                     epoch_mark;
  logic                     enable;
  logic                     dp_clear;
  logic                     close_req;
  logic                     fs_closed = 1'b0;
  logic                     out_drained = 1'b0;
  logic                     frame_locked = 1'b0;
  logic                     boundary = 1'b0;
  logic                     fcfg_done = 1'b0;
  logic                     est_request;
  bgm_events_t              events = '0;
  bgm_status_t              status = '0;
  logic                     irq;

  always #5 clk = ~clk;

  bgm_regs dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr),
      .o_wcfg        (wcfg),
      .o_rcfg_pend   (rcfg_pend),
      .o_fcfg_pend   (fcfg_pend),
      .o_acfg        (acfg),
      .o_cfg_load    (cfg_load),
      .o_epoch_mark  (epoch_mark),
      .o_enable      (enable),
      .o_dp_clear    (dp_clear),
      .o_close_req   (close_req),
      .i_fs_closed   (fs_closed),
      .i_out_drained (out_drained),
      .i_frame_locked(frame_locked),
      .i_boundary    (boundary),
      .i_fcfg_done   (fcfg_done),
      .o_est_request (est_request),
      .i_events      (events),
      .i_status      (status),
      .o_irq         (irq)
  );

  // REGISTER MAP FROM THE GENERATOR
  int          kind       [    1024];
  logic [31:0] mask       [    1024];
  logic [31:0] reset_value[    1024];
  logic [15:0] c0_reset   [C0_COEFS];
  int          mapped     [       $];

  task automatic load_map();
    string dir;
    int    fd;
    int    offset;
    int    code;
    int    word_mask;
    int    word_reset;
    int    tap;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    for (int n = 0; n < 1024; n++) begin
      kind[n] = K_NONE;
      mask[n] = '0;
      reset_value[n] = '0;
    end
    fd = $fopen({dir, "/regmap.txt"}, "r");
    if (fd == 0) $fatal(1, "regmap.txt missing");
    while ($fscanf(
        fd, "%h %d %h %h", offset, code, word_mask, word_reset
    ) == 4) begin
      kind[offset/4] = code;
      mask[offset/4] = word_mask;
      reset_value[offset/4] = word_reset;
      mapped.push_back(offset);
    end
    $fclose(fd);
    fd = $fopen({dir, "/c0.txt"}, "r");
    if (fd == 0) $fatal(1, "c0.txt missing");
    for (int n = 0; n < C0_COEFS; n++) begin
      if ($fscanf(fd, "%h", tap) != 1) $fatal(1, "c0.txt short");
      c0_reset[n] = 16'(tap);
    end
    $fclose(fd);
  endtask

  // REFERENCE MODEL
  // State after the last clock edge, advanced once per cycle from the inputs of that cycle.
  logic [31:0] m_word[1024];  // RW words, shadow view
  logic [31:0] m_pend_word[1024];  // snapshot at the last accepted COMMIT
  logic [31:0] m_active_word[1024];  // writer side in force
  logic [15:0] m_tap[C0_COEFS];
  logic [15:0] m_pend_tap[C0_COEFS];
  logic m_pend_rate;
  logic m_ready;
  logic m_enable;
  logic m_closing;
  logic m_clearing;
  logic m_parked;  // disabled and held clear
  logic m_commit;
  logic m_applied;
  logic m_epoch;
  logic m_est_request;
  logic [31:0] m_count[NUM_COUNTERS];
  logic [NUM_IRQ-1:0] m_irq_status;
  logic m_irq;
  logic [31:0] m_rdata;  // read data captured in the cycle before the access completes
  logic [FREQ_FRAC_W-1:0] m_freq_frac;  // fraction latched by the last FREQ read
  logic m_err;

  function automatic int addr_kind(logic [APB_AW-1:0] addr);
    if (addr[1:0] != 2'b00) return K_NONE;
    return kind[addr/4];
  endfunction

  function automatic logic [31:0] word_at(logic [APB_AW-1:0] addr);
    return m_word[addr/4];
  endfunction

  function automatic logic [31:0] m_read(logic [APB_AW-1:0] addr);
    logic [31:0] value;
    value = '0;
    case (addr_kind(
        addr
    ))
      K_ID: value = reset_value[0];
      K_RW: value = m_word[addr/4];
      K_CNT: value = m_count[(addr-REG_CNT_SLIP)/4];
      K_W1C: value = 32'(m_irq_status);
      K_C0DATA: value = (word_at(REG_C0_ADDR) < C0_COEFS) ? 32'(m_tap[word_at(REG_C0_ADDR)]) : '0;
      K_CTRL: value = {29'd0, m_commit, m_closing || m_clearing, m_enable};
      K_RO: begin
        case (addr)
          REG_STATUS:
          value = {
            19'd0,
            status.burst,
            status.rotation,
            status.rewind_busy,
            m_commit,
            m_closing || m_clearing,
            status.frame_lock,
            status.tim_lock,
            status.car_lock,
            status.presence,
            status.state
          };
          REG_FREQ: value = status.freq;
          REG_FREQ_FRAC: value = 32'(m_freq_frac);
          REG_RAMP: value = status.ramp;
          REG_TIM_RATE: value = status.tim_rate;
          REG_AGC_GAIN: value = 32'(status.agc_gain);
          REG_EBN0: value = 32'(status.ebn0);
          REG_EST_FREQ: value = status.est_freq;
          REG_EST_PEAK: value = status.est_peak;
          REG_EST_MEAN: value = status.est_mean;
          REG_DOPPLER_RATE: value = status.doppler_rate;
          REG_RING_LEVEL: value = 32'(status.ring_level);
          default: value = 'x;
        endcase
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic m_error(logic write, logic [APB_AW-1:0] addr, logic [31:0] data,
                                   logic [3:0] strb);
    int k = addr_kind(addr);
    if (k == K_NONE) return 1'b1;
    if (write && (k == K_ID || k == K_RO)) return 1'b1;
    if (write && k == K_CTRL && strb[0] && data[CTRL_COMMIT] && m_commit) return 1'b1;
    if (write && addr == REG_TIM_LOCK_CFG && strb[2] && data[19:16] < TIM_WINDOW_MIN) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic m_reset();
    for (int n = 0; n < 1024; n++) begin
      m_word[n] = (kind[n] == K_RW) ? reset_value[n] : '0;
      m_pend_word[n] = m_word[n];
      m_active_word[n] = m_word[n];
    end
    for (int n = 0; n < C0_COEFS; n++) begin
      m_tap[n] = c0_reset[n];
      m_pend_tap[n] = c0_reset[n];
    end
    for (int n = 0; n < NUM_COUNTERS; n++) m_count[n] = '0;
    m_pend_rate = 1'b0;
    m_ready = 1'b0;
    m_enable = 1'b0;
    m_closing = 1'b0;
    m_clearing = 1'b0;
    m_parked = 1'b1;
    m_commit = 1'b0;
    m_applied = 1'b0;
    m_epoch = 1'b0;
    m_est_request = 1'b0;
    m_irq_status = '0;
    m_irq = 1'b0;
    m_rdata = '0;
    m_err = 1'b0;
    m_freq_frac = '0;
  endtask

  function automatic logic [NUM_COUNTERS-1:0] count_events();
    return {
      events.frame_skip,
      events.ovr_burst,
      events.timeout,
      events.est_fail,
      events.false_lock,
      events.head_lost,
      events.overflow,
      events.frame_flagged,
      events.frame_good,
      events.lock_loss,
      events.slip
    };
  endfunction

  function automatic logic [NUM_IRQ-1:0] irq_events(logic commit_done, logic close_done);
    return {
      events.frame_skip,
      close_done,
      commit_done,
      events.head_lost,
      events.est_done,
      events.timeout,
      events.est_fail,
      events.false_lock,
      events.frame_loss,
      events.frame_lock,
      events.ovr_burst,
      events.overflow,
      events.slip,
      events.lock_loss,
      events.lock
    };
  endfunction

  task automatic m_step();
    logic                    access;
    logic                    good_write;
    int                      k;
    logic [            31:0] bm;
    logic                    ctrl_write;
    logic                    enable_next;
    logic                    start;
    logic                    clearing_next;
    logic                    clear_now;
    logic                    commit_done;
    logic                    apply;
    logic [     NUM_IRQ-1:0] w1c;
    logic [NUM_COUNTERS-1:0] clear_one;
    logic                    clear_all;
    logic                    irq_next;
    logic                    rate;
    int                      index;
    logic                    capture;
    logic [            31:0] capture_rdata;
    logic                    capture_err;

    if (!rst_n) begin
      m_reset();
      return;
    end

    // read data and the error come from the state of the cycle before the access completes
    access        = psel && penable && m_ready;
    capture       = psel && !access;
    capture_rdata = m_read(paddr);
    capture_err   = m_error(pwrite, paddr, pwdata, pstrb);
    good_write    = access && pwrite && !m_err;
    k             = addr_kind(paddr);
    bm            = byte_mask(pstrb);
    ctrl_write    = good_write && k == K_CTRL && pstrb[0];
    clear_now     = m_parked || m_clearing;
    w1c           = (good_write && k == K_W1C) ? NUM_IRQ'(pwdata & bm) : '0;
    clear_one     = '0;
    if (good_write && k == K_CNT) clear_one[(paddr-REG_CNT_SLIP)/4] = 1'b1;
    clear_all = ctrl_write && pwdata[CTRL_CLEAR_COUNTERS];

    // commit progress, seen from the state before this edge
    commit_done = m_commit && (clear_now || (m_applied && fcfg_done));
    apply = m_commit && !m_applied && !clear_now && (boundary || !frame_locked);

    // interrupt line follows the status before this edge
    irq_next = |(m_irq_status & m_word[REG_IRQ_ENABLE/4][NUM_IRQ-1:0]);

    // counters: a clear with an event leaves 1
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (clear_all || clear_one[n]) m_count[n] = {31'd0, count_events() [n]};
      else if (count_events() [n] && m_count[n] != 32'hFFFF_FFFF) m_count[n] += 1;
    end
    m_irq_status = (m_irq_status & ~w1c) | irq_events(commit_done, m_clearing);

    // writer-side words switch at apply, or at once with the datapath clear
    if (apply || (m_commit && !m_applied && clear_now)) begin
      for (int n = 0; n < 1024; n++) m_active_word[n] = m_pend_word[n];
    end

    // commit state
    if (commit_done) begin
      m_commit  = 1'b0;
      m_applied = 1'b0;
    end else if (apply) begin
      m_applied = 1'b1;
    end
    m_epoch = apply;
    if (ctrl_write && pwdata[CTRL_COMMIT]) begin
      rate = (m_word[REG_DECIM/4][2:0] != m_pend_word[REG_DECIM/4][2:0]) ||
          (m_word[REG_FARROW_RATIO/4] != m_pend_word[REG_FARROW_RATIO/4]);
      for (int n = 0; n < 1024; n++) m_pend_word[n] = m_word[n];
      for (int n = 0; n < C0_COEFS; n++) m_pend_tap[n] = m_tap[n];
      m_pend_rate = rate;
      m_commit    = 1'b1;
      m_applied   = 1'b0;
    end

    // enable and the close sequence; held clear, the request does not wait for i_fs_closed
    enable_next = ctrl_write ? pwdata[CTRL_ENABLE] : m_enable;
    start = ctrl_write && !m_closing && !m_clearing &&
        (pwdata[CTRL_SOFT_RESET] || (!pwdata[CTRL_ENABLE] && m_enable && !m_parked));
    clearing_next = m_closing && (fs_closed || m_parked) && out_drained;
    if (m_clearing) m_parked = !enable_next;
    else if (m_parked && enable_next && !m_closing && !start) m_parked = 1'b0;
    m_clearing = clearing_next;
    m_closing = start || (m_closing && !m_clearing);
    m_enable = enable_next;
    m_est_request = ctrl_write && pwdata[CTRL_EST_REQUEST];

    // register writes
    if (good_write && k == K_RW) begin
      m_word[paddr/4] = (m_word[paddr/4] & ~(bm & mask[paddr/4])) | (pwdata & bm & mask[paddr/4]);
    end
    if (good_write && k == K_C0DATA) begin
      index = int'(m_word[REG_C0_ADDR/4]);
      if (index < C0_COEFS) m_tap[index] = (m_tap[index] & ~bm[15:0]) | (pwdata[15:0] & bm[15:0]);
    end

    m_irq   = irq_next;
    m_ready = 1'b1;
    if (capture) begin
      m_rdata = capture_rdata;
      m_err   = capture_err;
      if (!pwrite && paddr == REG_FREQ) m_freq_frac = status.freq_frac;
    end
  endtask

  // EXPECTED CONFIGURATION STRUCTS
  function automatic bgm_wcfg_t exp_wcfg();
    bgm_wcfg_t c;
    c.dlog2        = m_active_word[REG_DECIM/4][2:0];
    c.replay_en    = m_active_word[REG_DECIM/4][8];
    c.dc_shift     = m_active_word[REG_DC_CFG/4][3:0];
    c.dc_bypass    = m_active_word[REG_DC_CFG/4][8];
    c.burst_count  = m_active_word[REG_BURST_CFG/4][15:0];
    c.burst_window = m_active_word[REG_BURST_CFG/4][31:16];
    c.agc_target   = m_active_word[REG_AGC_TARGET/4][11:0];
    c.agc_attack   = m_active_word[REG_AGC_RATE/4][3:0];
    c.agc_decay    = m_active_word[REG_AGC_RATE/4][11:8];
    c.agc_hold     = m_active_word[REG_AGC_RATE/4][16];
    c.pres_thresh  = m_active_word[REG_PRES_CFG/4][7:0];
    c.pres_hyst    = m_active_word[REG_PRES_CFG/4][15:8];
    c.pres_window  = m_active_word[REG_PRES_CFG/4][19:16];
    c.pres_floor   = m_active_word[REG_PRES_CFG/4][27:24];
    c.est_size     = m_active_word[REG_EST_CFG/4][1:0];
    c.est_lead     = m_active_word[REG_EST_CFG/4][31:16];
    c.est_shift    = m_active_word[REG_EST_SHIFT/4];
    c.est_bin_lo   = m_active_word[REG_EST_BINS/4][12:0];
    c.est_bin_hi   = m_active_word[REG_EST_BINS/4][28:16];
    c.est_thresh   = m_active_word[REG_EST_THRESH/4][15:0];
    return c;
  endfunction

  function automatic bgm_gain_t g(logic [31:0] word, int lsb);
    bgm_gain_t value;
    value.mant  = word[lsb+:8];
    value.shift = word[lsb+8+:5];
    return value;
  endfunction

  function automatic bgm_lock_cfg_t lk(logic [31:0] word);
    bgm_lock_cfg_t value;
    value.on     = word[7:0];
    value.off    = word[15:8];
    value.window = word[19:16];
    return value;
  endfunction

  function automatic bgm_rcfg_t exp_rcfg();
    bgm_rcfg_t c;
    c.farrow_ratio = m_pend_word[REG_FARROW_RATIO/4];
    c.nco_scale    = m_pend_word[REG_NCO_SCALE/4];
    c.rate_ratio   = m_pend_word[REG_RATE_RATIO/4];
    c.rate_change  = m_pend_rate;
    c.car_kp_pull  = g(m_pend_word[REG_CAR_GAIN_PULL/4], 0);
    c.car_ki_pull  = g(m_pend_word[REG_CAR_GAIN_PULL/4], 16);
    c.car_kp_track = g(m_pend_word[REG_CAR_GAIN_TRACK/4], 0);
    c.car_ki_track = g(m_pend_word[REG_CAR_GAIN_TRACK/4], 16);
    c.car_k3       = g(m_pend_word[REG_CAR_GAIN_RAMP/4], 0);
    c.car_ramp_en  = m_pend_word[REG_CAR_GAIN_RAMP/4][16];
    c.tim_kp_pull  = g(m_pend_word[REG_TIM_GAIN_PULL/4], 0);
    c.tim_ki_pull  = g(m_pend_word[REG_TIM_GAIN_PULL/4], 16);
    c.tim_kp_track = g(m_pend_word[REG_TIM_GAIN_TRACK/4], 0);
    c.tim_ki_track = g(m_pend_word[REG_TIM_GAIN_TRACK/4], 16);
    c.car_lock     = lk(m_pend_word[REG_CAR_LOCK_CFG/4]);
    c.tim_lock     = lk(m_pend_word[REG_TIM_LOCK_CFG/4]);
    c.exc_thresh   = m_pend_word[REG_EXCURSION_CFG/4][15:0];
    c.exc_shift    = m_pend_word[REG_EXCURSION_CFG/4][19:16];
    for (int n = 0; n < C0_COEFS; n++) c.c0_taps[n] = m_pend_tap[n];
    c.wiener_w0   = m_pend_word[REG_WIENER_W0/4][15:0];
    c.wiener_w1   = m_pend_word[REG_WIENER_W1/4][15:0];
    c.wiener_w2   = m_pend_word[REG_WIENER_W2/4][15:0];
    c.q_thresh    = m_pend_word[REG_DET_CFG/4][7:0];
    c.ebn0_shift  = m_pend_word[REG_DET_CFG/4][11:8];
    c.soft_fixed  = m_pend_word[REG_DET_CFG/4][16];
    c.qual_floor  = m_pend_word[REG_QUAL_CFG/4][7:0];
    c.qual_hyst   = m_pend_word[REG_QUAL_CFG/4][15:8];
    c.qual_window = m_pend_word[REG_QUAL_CFG/4][19:16];
    return c;
  endfunction

  function automatic bgm_fcfg_t exp_fcfg();
    bgm_fcfg_t c;
    c.marker      = {m_pend_word[REG_MARKER_HI/4], m_pend_word[REG_MARKER_LO/4]};
    c.marker_len  = m_pend_word[REG_FRAME_CFG/4][6:0];
    c.frame_len   = m_pend_word[REG_FRAME_CFG/4][31:16];
    c.tolerance   = m_pend_word[REG_FS_THRESH/4][5:0];
    c.check_count = m_pend_word[REG_FS_THRESH/4][11:8];
    c.flywheel    = m_pend_word[REG_FS_THRESH/4][15:12];
    c.raw_mode    = m_pend_word[REG_OUT_CFG/4][0];
    return c;
  endfunction

  function automatic bgm_acfg_t exp_acfg();
    bgm_acfg_t c;
    c.tick_div          = m_word[REG_TICK_DIV/4][15:0];
    c.to_presence       = m_word[REG_TO_PRESENCE/4][15:0];
    c.to_estimate       = m_word[REG_TO_ESTIMATE/4][15:0];
    c.to_pullin         = m_word[REG_TO_PULLIN/4][15:0];
    c.to_verify         = m_word[REG_TO_VERIFY/4][15:0];
    c.to_hold           = m_word[REG_TO_HOLD/4][15:0];
    c.to_reacq          = m_word[REG_TO_REACQ/4][15:0];
    c.verify_window     = m_word[REG_VERIFY_WINDOW/4][15:0];
    c.false_lock_thresh = m_word[REG_FALSE_LOCK_THRESH/4];
    c.settle_len        = m_word[REG_SETTLE_LEN/4][15:0];
    c.est_period        = m_word[REG_EST_PERIOD/4];
    c.est_periodic      = m_word[REG_ACQ_CFG/4][0];
    c.ramp_preload      = m_word[REG_ACQ_CFG/4][1];
    return c;
  endfunction

  // CYCLE CHECK
  int cycle = 0;
  int errors = 0;
  int checked_reads = 0;
  logic [FREQ_EXT_W-1:0] freq_at_read;  // F_ext in the last decoded cycle of a FREQ read
  logic [FREQ_FRAC_W-1:0] frac_at_read;  // live fraction at the last FREQ_FRAC read

  task automatic fail(string what);
    $display("cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
    if (rst_n) begin
      if (pready !== m_ready) fail($sformatf("pready %b, model %b", pready, m_ready));
      if (psel && penable && pready) begin
        if (pslverr !== m_err)
          fail($sformatf("pslverr %b at %03h write %b", pslverr, paddr, pwrite));
        if (!pwrite && !m_err) begin
          checked_reads++;
          if (prdata !== m_rdata)
            fail($sformatf("read %03h = %08h, model %08h", paddr, prdata, m_rdata));
        end
      end else if (pslverr !== 1'b0) begin
        fail("pslverr outside an access");
      end
      if (enable !== m_enable) fail("o_enable");
      if (dp_clear !== (m_parked || m_clearing)) fail("o_dp_clear");
      if (cfg_load !== (m_parked || m_clearing)) fail("o_cfg_load");
      if (close_req !== m_closing) fail("o_close_req");
      if (epoch_mark !== m_epoch) fail("o_epoch_mark");
      if (est_request !== m_est_request) fail("o_est_request");
      if (irq !== m_irq) fail("o_irq");
      if (wcfg !== exp_wcfg()) fail("o_wcfg");
      if (rcfg_pend !== exp_rcfg()) fail("o_rcfg_pend");
      if (fcfg_pend !== exp_fcfg()) fail("o_fcfg_pend");
      if (acfg !== exp_acfg()) fail("o_acfg");
      if (psel && !pwrite && !(penable && m_ready)) begin
        if (paddr == REG_FREQ) freq_at_read = {status.freq, status.freq_frac};
        if (paddr == REG_FREQ_FRAC) frac_at_read = status.freq_frac;
      end
    end else begin
      if (pready !== 1'b0) fail("pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
    end
    m_step();
  end

  // STIMULUS
  logic        random_side = 1'b0;  // random events, status and frame-level inputs
  logic        random_events = 1'b0;
  logic        freq_ramp = 1'b0;  // F_ext steps by FREQ_STEP instead of jumping
  logic [31:0] last_rdata;
  logic        last_err;

  always @(posedge clk) begin
    #1;
    if (freq_ramp) begin
      {status.freq, status.freq_frac} <= {status.freq, status.freq_frac} + FREQ_STEP;
    end else begin
      status.freq      <= $urandom;
      status.freq_frac <= FREQ_FRAC_W'($urandom);
    end
    status.ramp         <= $urandom;
    status.tim_rate     <= $urandom;
    status.agc_gain     <= 16'($urandom);
    status.ebn0         <= 16'($urandom);
    status.est_freq     <= $urandom;
    status.est_peak     <= $urandom;
    status.est_mean     <= $urandom;
    status.doppler_rate <= $urandom;
    status.ring_level   <= LEVEL_W'($urandom);
    status.state        <= bgm_state_e'($urandom % 8);
    status.presence     <= 1'($urandom);
    status.car_lock     <= 1'($urandom);
    status.tim_lock     <= 1'($urandom);
    status.frame_lock   <= 1'($urandom);
    status.rotation     <= 2'($urandom);
    status.rewind_busy  <= 1'($urandom);
    status.burst        <= 1'($urandom);
    if (random_events) begin
      events <= bgm_events_t'($urandom & $urandom & $urandom);
    end
    if (random_side) begin
      frame_locked <= ($urandom % 4) != 0;
      boundary     <= ($urandom % 16) == 0;
      fcfg_done    <= ($urandom % 8) == 0;
      fs_closed    <= ($urandom % 4) == 0 && !dp_clear;  // held low by the cleared frame sync
      out_drained  <= ($urandom % 3) != 0;
    end
  end

  task automatic apb(input logic write, input logic [APB_AW-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    @(posedge clk);
    #2;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(posedge clk);
    #2;
    penable = 1'b1;
    do begin
      @(negedge clk);
    end while (!pready);
    last_rdata = prdata;
    last_err   = pslverr;
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [APB_AW-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
  endtask

  task automatic read(input logic [APB_AW-1:0] addr, output logic [31:0] data);
    apb(1'b0, addr, '0);
    data = last_rdata;
  endtask

  task automatic expect_read(input logic [APB_AW-1:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read(addr, data);
    if (data !== value) $fatal(1, "read %03h = %08h, expected %08h", addr, data, value);
  endtask

  task automatic expect_error(input logic is_write, input logic [APB_AW-1:0] addr,
                              input logic [31:0] data);
    apb(is_write, addr, data);
    if (!last_err) $fatal(1, "no pslverr at %03h write %b", addr, is_write);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  // One-cycle frame boundary
  task automatic pulse_boundary();
    @(posedge clk);
    #2;
    boundary = 1'b1;
    @(posedge clk);
    #2;
    boundary = 1'b0;
  endtask

  // Every C0 tap at its reset value, the tap index left at 0
  task automatic expect_c0_reset();
    for (int n = 0; n < C0_COEFS; n++) begin
      write(REG_C0_ADDR, n);
      expect_read(REG_C0_DATA, 32'(c0_reset[n]));
    end
    write(REG_C0_ADDR, 0);
  endtask

  task automatic do_reset();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Pulse one input for exactly one cycle, in step with the APB access of a write.
  task automatic write_with(input logic [APB_AW-1:0] addr, input logic [31:0] data,
                            input bgm_events_t pulse);
    @(posedge clk);
    #2;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    @(posedge clk);
    #2;
    penable = 1'b1;
    events  = pulse;
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
  endtask

  // Read with one-cycle pulses in the setup and in the access cycle.
  task automatic read_with(input logic [APB_AW-1:0] addr, input bgm_events_t setup_pulse,
                           input bgm_events_t access_pulse, output logic [31:0] data);
    @(posedge clk);
    #2;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = '0;
    pstrb   = 4'h0;
    events  = setup_pulse;
    @(posedge clk);
    #2;
    penable = 1'b1;
    events  = access_pulse;
    @(negedge clk);
    if (!pready) $fatal(1, "read of %03h waited", addr);
    data = prdata;
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
  endtask

  // DIRECTED CASES
  task automatic check_reset_values();
    logic [31:0] data;
    foreach (mapped[n]) begin
      if (kind[mapped[n]/4] inside {K_ID, K_RW, K_CNT, K_W1C, K_CTRL}) begin
        read(12'(mapped[n]), data);
        if (data !== reset_value[mapped[n]/4])
          $fatal(
              1, "reset value %03h = %08h, expected %08h", mapped[n], data, reset_value[mapped[n]/4]
          );
      end
    end
    expect_c0_reset();
  endtask

  // FREQ and FREQ_FRAC read as one F_ext sample while the loop word moves every cycle.
  task automatic check_freq_pair();
    logic [31:0] high;
    logic [31:0] low;
    logic [31:0] again;
    logic [31:0] other;

    // nothing latched since reset
    expect_read(REG_FREQ_FRAC, '0);

    // pairs apart by up to five idle cycles, with other accesses between
    freq_ramp = 1'b1;
    for (int gap = 0; gap < 6; gap++) begin
      read(REG_FREQ, high);
      if (gap % 2 == 1) read(REG_RAMP, other);
      if (gap == 2) expect_error(1'b1, REG_FREQ, '1);
      if (gap == 4) expect_error(1'b1, REG_FREQ_FRAC, '1);
      idle(gap);
      read(REG_FREQ_FRAC, low);
      if ({high, FREQ_FRAC_W'(low)} !== freq_at_read || (low >> FREQ_FRAC_W) != 0)
        $fatal(1, "FREQ pair %08h %08h, F_ext at the FREQ read %014h", high, low, freq_at_read);
      if (frac_at_read == FREQ_FRAC_W'(low))
        $fatal(1, "loop word did not move between the two reads");
      read(REG_FREQ_FRAC, again);
      if (again !== low) $fatal(1, "second FREQ_FRAC read %08h, first %08h", again, low);
    end

    // soft reset and a disable keep the snapshot
    fs_closed   = 1'b1;
    out_drained = 1'b1;
    write(REG_CTRL, 32'(1) << CTRL_SOFT_RESET);
    idle(4);
    write(REG_CTRL, 32'(1) << CTRL_ENABLE);
    write(REG_CTRL, '0);
    idle(4);
    expect_read(REG_FREQ_FRAC, low);
    write(REG_IRQ_STATUS, '1);
    fs_closed   = 1'b0;
    out_drained = 1'b0;

    // FREQ read waiting through reset latches in the first cycle after it
    @(posedge clk);
    #2;
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_FREQ;
    @(posedge clk);
    #2;
    penable = 1'b1;
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;
    do @(negedge clk); while (!pready);
    high = prdata;
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    read(REG_FREQ_FRAC, low);
    if ({high, FREQ_FRAC_W'(low)} !== freq_at_read)
      $fatal(1, "FREQ pair across reset %08h %08h, F_ext %014h", high, low, freq_at_read);

    // hardware reset clears it
    do_reset();
    expect_read(REG_FREQ_FRAC, '0);
    freq_ramp = 1'b0;
  endtask

  // Write one word and check the error and the read back against the field model.
  task automatic field_write(input logic [APB_AW-1:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, inout logic [31:0] value);
    logic refused;
    refused = m_error(1'b1, addr, data, strb);
    write(addr, data, strb);
    if (last_err !== refused)
      $fatal(1, "pslverr %b on a write of %08h to %03h", last_err, data, addr);
    if (!refused) value = ((value & ~byte_mask(strb)) | (data & byte_mask(strb))) & mask[addr/4];
    expect_read(addr, value);
  endtask

  task automatic check_fields();
    logic [31:0] value;
    foreach (mapped[n]) begin
      automatic logic [APB_AW-1:0] addr = 12'(mapped[n]);
      if (kind[addr/4] == K_RW) begin
        value = reset_value[addr/4];
        field_write(addr, '1, 4'hF, value);
        if (value !== mask[addr/4]) $fatal(1, "all ones at %03h read %08h", addr, value);
        field_write(addr, '0, 4'hF, value);
        for (int b = 0; b < 4; b++) begin
          field_write(addr, '1, 4'(1 << b), value);
          field_write(addr, '0, 4'hF, value);
        end
        field_write(addr, reset_value[addr/4], 4'hF, value);
      end
    end
    // C0 taps, with an index past the centre tap dropping the write
    write(REG_C0_ADDR, 5);
    write(REG_C0_DATA, 32'h1234_ABCD, 4'b0001);
    expect_read(REG_C0_DATA, 32'(c0_reset[5] & 16'hFF00) | 32'h0000_00CD);
    write(REG_C0_DATA, 32'(c0_reset[5]));
    write(REG_C0_ADDR, C0_COEFS);
    write(REG_C0_DATA, 32'h0000_7777);
    if (last_err) $fatal(1, "pslverr on a tap write past the centre tap");
    expect_read(REG_C0_DATA, '0);
    write(REG_C0_ADDR, 25);
    write(REG_C0_DATA, 32'h0000_7777);
    expect_read(REG_C0_DATA, '0);
    expect_c0_reset();
  endtask

  task automatic check_errors();
    expect_error(1'b0, 12'h014, '0);
    expect_error(1'b1, 12'h014, '0);
    expect_error(1'b0, REG_DECIM + 12'd1, '0);
    expect_error(1'b1, REG_STATUS, '1);
    expect_error(1'b1, REG_ID, '1);
    expect_error(1'b1, REG_FREQ, '1);
    expect_error(1'b1, REG_RING_LEVEL, '1);
    expect_error(1'b0, 12'hFFC, '0);
    expect_read(REG_ID, BLOCK_ID);

    // TIM_LOCK_CFG.WINDOW below 8 refused, other bytes of the same write dropped with it
    for (int window = 0; window < 16; window++) begin
      write(REG_TIM_LOCK_CFG, 32'h0000_3344 | (32'(window) << 16));
      if (last_err !== (window < 8))
        $fatal(1, "TIM_LOCK_CFG WINDOW %0d pslverr %b", window, last_err);
      expect_read(REG_TIM_LOCK_CFG,
                  (window < 8) ? 32'h0008_80C0 : 32'h0000_3344 | (32'(window) << 16));
      write(REG_TIM_LOCK_CFG, 32'h0008_80C0);
    end
    write(REG_TIM_LOCK_CFG, 32'h0003_1122, 4'b0011);
    if (last_err) $fatal(1, "TIM_LOCK_CFG write without byte 2 refused");
    expect_read(REG_TIM_LOCK_CFG, 32'h0008_1122);
    expect_error(1'b1, REG_TIM_LOCK_CFG, 32'h0000_0000);
    apb(1'b1, REG_TIM_LOCK_CFG, 32'h0007_0000, 4'b0100);
    if (!last_err) $fatal(1, "TIM_LOCK_CFG byte 2 alone with WINDOW 7 accepted");
    expect_read(REG_TIM_LOCK_CFG, 32'h0008_1122);
    write(REG_TIM_LOCK_CFG, 32'h0008_80C0);

    // PPROT is ignored
    pprot = 3'b111;
    write(REG_TO_HOLD, 32'd77);
    expect_read(REG_TO_HOLD, 32'd77);
    pprot = 3'b000;
    write(REG_TO_HOLD, reset_value[REG_TO_HOLD/4]);
  endtask

  task automatic check_collisions();
    bgm_events_t pulse;
    logic [31:0] data;

    // W1C with a new event on the same bit: the bit stays set
    pulse = '0;
    pulse.slip = 1'b1;
    write_with(REG_IRQ_STATUS, '0, pulse);
    expect_read(REG_IRQ_STATUS, 32'(1) << IRQ_SLIP);
    write_with(REG_IRQ_STATUS, 32'(1) << IRQ_SLIP, pulse);
    expect_read(REG_IRQ_STATUS, 32'(1) << IRQ_SLIP);
    write(REG_IRQ_STATUS, 32'(1) << IRQ_SLIP);
    expect_read(REG_IRQ_STATUS, '0);

    // interrupt line, one cycle after the status
    write(REG_IRQ_ENABLE, 32'(1) << IRQ_LOCK);
    pulse = '0;
    pulse.lock = 1'b1;
    write_with(REG_IRQ_STATUS, '0, pulse);
    idle(2);
    if (!irq) $fatal(1, "irq not raised");
    write(REG_IRQ_STATUS, 32'(1) << IRQ_LOCK);
    idle(2);
    if (irq) $fatal(1, "irq not cleared");
    write(REG_IRQ_ENABLE, '0);

    // counter write-clear with an increment: reads 1
    pulse = '0;
    pulse.frame_good = 1'b1;
    repeat (3) write_with(REG_ID, '0, pulse);
    expect_read(REG_CNT_FRAME_GOOD, 32'd3);
    write_with(REG_CNT_FRAME_GOOD, 32'hDEAD_BEEF, pulse);
    expect_read(REG_CNT_FRAME_GOOD, 32'd1);
    write(REG_CNT_FRAME_GOOD, '0);
    expect_read(REG_CNT_FRAME_GOOD, 32'd0);

    // frame skip: its own counter at the end of the counter block, and interrupt bit 14
    write(REG_IRQ_ENABLE, 32'(1) << IRQ_FRAME_SKIP);
    pulse = '0;
    pulse.frame_skip = 1'b1;
    repeat (2) write_with(REG_ID, '0, pulse);
    expect_read(REG_CNT_FRAME_SKIP, 32'd2);
    expect_read(REG_CNT_OVR_BURST, 32'd0);
    expect_read(REG_IRQ_STATUS, 32'(1) << IRQ_FRAME_SKIP);
    if (!irq) $fatal(1, "FRAME_SKIP does not raise the interrupt");
    write(REG_IRQ_STATUS, 32'(1) << IRQ_FRAME_SKIP);
    idle(2);
    if (irq) $fatal(1, "interrupt stays high after the FRAME_SKIP clear");
    write(REG_CTRL, 32'(1) << CTRL_CLEAR_COUNTERS);
    expect_read(REG_CNT_FRAME_SKIP, 32'd0);
    write(REG_IRQ_ENABLE, '0);

    // read meeting an increment: the value of the setup cycle, the increment in the next read
    pulse = '0;
    pulse.frame_good = 1'b1;
    write_with(REG_ID, '0, pulse);
    read_with(REG_CNT_FRAME_GOOD, pulse, '0, data);
    if (data !== 32'd1) $fatal(1, "counter read with an increment in setup = %0d", data);
    read_with(REG_CNT_FRAME_GOOD, '0, pulse, data);
    if (data !== 32'd2) $fatal(1, "counter read with an increment in access = %0d", data);
    expect_read(REG_CNT_FRAME_GOOD, 32'd3);
    write(REG_CNT_FRAME_GOOD, '0);

    // status bit raised during a read, and a read straight after a W1C
    pulse = '0;
    pulse.slip = 1'b1;
    read_with(REG_IRQ_STATUS, pulse, '0, data);
    if (data !== '0) $fatal(1, "IRQ_STATUS read with an event in setup = %08h", data);
    expect_read(REG_IRQ_STATUS, 32'(1) << IRQ_SLIP);
    write(REG_IRQ_STATUS, 32'(1) << IRQ_SLIP);
    expect_read(REG_IRQ_STATUS, '0);
    write(REG_CNT_SLIP, '0);

    // CLEAR_COUNTERS with an increment: that counter reads 1, the others 0
    pulse = '0;
    pulse.timeout = 1'b1;
    pulse.slip = 1'b1;
    write_with(REG_ID, '0, pulse);
    write_with(REG_ID, '0, pulse);
    pulse.slip = 1'b0;
    write_with(REG_CTRL, 32'(1) << CTRL_CLEAR_COUNTERS, pulse);
    expect_read(REG_CNT_TIMEOUT, 32'd1);
    expect_read(REG_CNT_SLIP, 32'd0);
    read(REG_CTRL, data);
    if (data[CTRL_CLEAR_COUNTERS] || data[CTRL_EST_REQUEST]) $fatal(1, "pulse bits read back");
    write(REG_CTRL, 32'(1) << CTRL_CLEAR_COUNTERS);
    write(REG_IRQ_STATUS, '1);

    // saturation: preload the overflow counter two below the top
    @(negedge clk);
    #1;
    force dut.u_counters.count_r[4] = 32'hFFFF_FFFD;
    m_count[4] = 32'hFFFF_FFFD;
    #1;
    release dut.u_counters.count_r[4];
    pulse = '0;
    pulse.overflow = 1'b1;
    repeat (4) write_with(REG_ID, '0, pulse);
    expect_read(REG_CNT_OVERFLOW, 32'hFFFF_FFFF);
    write(REG_CNT_OVERFLOW, '0);
    write(REG_IRQ_STATUS, '1);
  endtask

  task automatic check_commit();
    logic [31:0] data;

    // disabled: applies at once through cfg_load, completes at once
    write(REG_DECIM, 32'h0000_0104);
    write(REG_FARROW_RATIO, 32'h5000_0000);
    if (wcfg.dlog2 != 3'd3) $fatal(1, "shadow write reached the datapath");
    write(REG_CTRL, 32'(1) << CTRL_COMMIT);
    idle(2);
    if (wcfg.dlog2 != 3'd4 || rcfg_pend.farrow_ratio != 32'h5000_0000 || !rcfg_pend.rate_change)
      $fatal(1, "disabled commit not applied");
    expect_read(REG_CTRL, 32'd0);
    read(REG_IRQ_STATUS, data);
    if (!data[IRQ_COMMIT_DONE]) $fatal(1, "no COMMIT_DONE");
    write(REG_IRQ_STATUS, '1);

    // enable, locked frame sync: waits for a boundary
    frame_locked = 1'b1;
    write(REG_CTRL, 32'(1) << CTRL_ENABLE);
    if (dp_clear || !enable) $fatal(1, "enable did not release the clear");
    write(REG_AGC_TARGET, 32'h0000_0321);
    write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT));
    if (rcfg_pend.rate_change) $fatal(1, "rate change without a rate change");
    write(REG_AGC_TARGET, 32'h0000_0456);  // after the commit, not in the pending set
    expect_read(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT));
    read(REG_STATUS, data);
    if (!data[STATUS_COMMIT_BUSY]) $fatal(1, "COMMIT_BUSY low");
    expect_error(1'b1, REG_CTRL, (32'(1) << CTRL_COMMIT));
    if (!enable) $fatal(1, "refused write changed ENABLE");
    idle(5);
    if (wcfg.agc_target != 12'h200 || epoch_mark) $fatal(1, "applied before a boundary");
    pulse_boundary();
    if (!epoch_mark || wcfg.agc_target != 12'h321) $fatal(1, "not applied at the boundary");
    idle(3);
    expect_read(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT));
    @(posedge clk);
    #2;
    fcfg_done = 1'b1;
    @(posedge clk);
    #2;
    fcfg_done = 1'b0;
    expect_read(REG_CTRL, 32'(1) << CTRL_ENABLE);

    // commit in the same cycle as a boundary: applies at the next boundary
    write(REG_AGC_TARGET, 32'h0000_0654);
    @(posedge clk);
    #2;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_CTRL;
    pwdata = (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT);
    pstrb  = 4'hF;
    @(posedge clk);
    #2;
    penable  = 1'b1;
    boundary = 1'b1;
    @(posedge clk);
    #2;
    psel = 1'b0;
    penable = 1'b0;
    boundary = 1'b0;
    idle(4);
    if (wcfg.agc_target != 12'h456 && wcfg.agc_target != 12'h321)
      $fatal(1, "unexpected writer field");
    if (wcfg.agc_target == 12'h654) $fatal(1, "applied at the commit boundary");
    pulse_boundary();
    if (wcfg.agc_target != 12'h654) $fatal(1, "not applied at the next boundary");
    fcfg_done = 1'b1;
    @(posedge clk);
    #2;
    fcfg_done = 1'b0;

    // unlocked: applies at once
    frame_locked = 1'b0;
    write(REG_AGC_TARGET, 32'h0000_0200);
    write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT));
    idle(1);
    if (wcfg.agc_target != 12'h200) $fatal(1, "unlocked commit not applied");
    fcfg_done = 1'b1;
    @(posedge clk);
    #2;
    fcfg_done = 1'b0;
    expect_read(REG_CTRL, 32'(1) << CTRL_ENABLE);

    // COMMIT decoded while the pending commit completes: refused all the same
    frame_locked = 1'b1;
    write(REG_AGC_TARGET, 32'h0000_0300);
    write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT));
    pulse_boundary();
    @(posedge clk);
    #2;
    psel      = 1'b1;
    penable   = 1'b0;
    pwrite    = 1'b1;
    paddr     = REG_CTRL;
    pwdata    = (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_COMMIT);
    pstrb     = 4'hF;
    fcfg_done = 1'b1;
    @(posedge clk);
    #2;
    penable   = 1'b1;
    fcfg_done = 1'b0;
    @(negedge clk);
    if (!pready || !pslverr) $fatal(1, "COMMIT met by the completion was not refused");
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(REG_CTRL, 32'(1) << CTRL_ENABLE);
    write(REG_IRQ_STATUS, '1);
    frame_locked = 1'b0;
  endtask

  task automatic check_close();
    logic [31:0] data;

    // soft reset while enabled
    write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_SOFT_RESET));
    if (!close_req || dp_clear) $fatal(1, "close not started");
    expect_read(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_SOFT_RESET));
    read(REG_STATUS, data);
    if (!data[STATUS_BUSY]) $fatal(1, "BUSY low during close");
    fs_closed = 1'b1;
    idle(4);
    if (!close_req) $fatal(1, "close ended before the output drained");
    out_drained = 1'b1;
    @(posedge clk);
    #2;
    if (close_req || !dp_clear || !cfg_load) $fatal(1, "no clear step");
    @(posedge clk);
    #2;
    if (dp_clear || !enable) $fatal(1, "clear longer than one cycle after soft reset");
    read(REG_IRQ_STATUS, data);
    if (!data[IRQ_CLOSE_DONE]) $fatal(1, "no CLOSE_DONE");
    write(REG_IRQ_STATUS, '1);
    fs_closed   = 1'b0;
    out_drained = 1'b0;

    // disable: close, then clear held
    write(REG_CTRL, '0);
    if (!close_req || enable) $fatal(1, "disable close not started");
    idle(3);
    fs_closed   = 1'b1;
    out_drained = 1'b1;
    idle(3);
    if (!dp_clear || close_req) $fatal(1, "clear not held after disable");
    expect_read(REG_CTRL, '0);
    fs_closed   = 1'b0;
    out_drained = 1'b0;
    write(REG_CTRL, 32'(1) << CTRL_ENABLE);
    if (dp_clear) $fatal(1, "enable did not release the clear");

    check_close_rows();
  endtask

  // The close rows of "Requests in the same cycle" and a soft reset while disabled. The frame
  // synchronizer is held clear with the datapath, so fs_closed stays low whenever dp_clear is high.
  localparam logic [31:0] EN = 32'(1) << CTRL_ENABLE;
  localparam logic [31:0] SR = 32'(1) << CTRL_SOFT_RESET;

  // End the running request: fs_closed and out_drained both high in this cycle c. Returns in c+2.
  task automatic end_close(input string what, input logic held);
    if (!close_req) $fatal(1, "%s: no close request before its end", what);
    fs_closed   = 1'b1;
    out_drained = 1'b1;
    @(posedge clk);
    #2;
    fs_closed = 1'b0;
    if (close_req || !dp_clear) $fatal(1, "%s: no clear step", what);
    @(posedge clk);
    #2;
    if (close_req || dp_clear !== held) $fatal(1, "%s: dp_clear %b after the clear step", what,
                                               dp_clear);
  endtask

  // BUSY low, CTRL as given, CLOSE_DONE set, then cleared.
  task automatic expect_close_done(input string what, input logic [31:0] ctrl);
    logic [31:0] data;
    read(REG_STATUS, data);
    if (data[STATUS_BUSY]) $fatal(1, "%s: BUSY still 1", what);
    expect_read(REG_CTRL, ctrl);
    read(REG_IRQ_STATUS, data);
    if (!data[IRQ_CLOSE_DONE]) $fatal(1, "%s: no CLOSE_DONE", what);
    write(REG_IRQ_STATUS, '1);
    expect_read(REG_IRQ_STATUS, '0);
  endtask

  task automatic check_close_rows();
    fs_closed   = 1'b0;
    out_drained = 1'b1;

    // ENABLE cleared while a soft-reset close runs: held clear at its end
    write(REG_CTRL, EN | SR);
    write(REG_CTRL, '0);
    if (!close_req || enable || dp_clear) $fatal(1, "ENABLE cleared in a soft-reset close");
    idle(3);
    end_close("ENABLE cleared in a soft-reset close", 1'b1);
    idle(3);
    if (!dp_clear || close_req) $fatal(1, "clear not held after a soft-reset close with ENABLE 0");
    expect_close_done("ENABLE cleared in a soft-reset close", '0);

    // ENABLE set while a disable close runs: one-cycle clear step, then the datapath runs
    write(REG_CTRL, EN);
    if (dp_clear) $fatal(1, "enable did not release the clear");
    write(REG_CTRL, '0);
    write(REG_CTRL, EN);
    if (!close_req || !enable || dp_clear) $fatal(1, "ENABLE set in a disable close");
    idle(2);
    end_close("ENABLE set in a disable close", 1'b0);
    if (!enable) $fatal(1, "ENABLE set in a disable close: o_enable low");
    expect_close_done("ENABLE set in a disable close", EN);

    // SOFT_RESET while a close runs: ignored, the running close completes and none follows
    write(REG_CTRL, '0);
    write(REG_CTRL, SR);
    if (!close_req || enable || dp_clear) $fatal(1, "SOFT_RESET in a disable close");
    end_close("SOFT_RESET in a disable close", 1'b1);
    idle(3);
    if (close_req || !dp_clear) $fatal(1, "SOFT_RESET in a disable close started a second close");
    expect_close_done("SOFT_RESET in a disable close", '0);

    // SOFT_RESET accessed in the clear step: ignored
    write(REG_CTRL, EN);
    write(REG_CTRL, EN | SR);
    @(posedge clk);
    #2;
    fs_closed   = 1'b1;  // cycle c
    psel        = 1'b1;
    penable     = 1'b0;
    pwrite      = 1'b1;
    paddr       = REG_CTRL;
    pwdata      = EN | SR;
    pstrb       = 4'hF;
    @(posedge clk);
    #2;
    fs_closed = 1'b0;  // c+1, the clear step and the access cycle
    penable   = 1'b1;
    if (close_req || !dp_clear || !pready) $fatal(1, "SOFT_RESET in the clear step: no clear step");
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    if (close_req || dp_clear) $fatal(1, "SOFT_RESET in the clear step started a close");
    idle(3);
    if (close_req) $fatal(1, "SOFT_RESET in the clear step started a close");
    expect_close_done("SOFT_RESET in the clear step", EN);

    // soft reset while disabled, after a completed disable close: the request ends on the drain
    // alone, with the datapath held clear throughout
    write(REG_CTRL, '0);
    end_close("disable close", 1'b1);
    expect_close_done("disable close", '0);
    out_drained = 1'b0;
    write(REG_CTRL, SR);
    for (int n = 0; n < 3; n++) begin
      if (!close_req || !dp_clear || enable)
        $fatal(1, "soft reset while disabled: close_req %b dp_clear %b", close_req, dp_clear);
      idle(1);
    end
    out_drained = 1'b1;  // cycle c
    @(posedge clk);
    #2;
    if (close_req || !dp_clear) $fatal(1, "soft reset while disabled: no clear step");
    @(posedge clk);
    #2;
    if (close_req || !dp_clear || enable) $fatal(1, "soft reset while disabled: clear not held");
    expect_close_done("soft reset while disabled", '0);
    write(REG_CTRL, EN);
    if (dp_clear || !enable) $fatal(1, "enable after a soft reset while disabled");

    // ENABLE and SOFT_RESET together from a fresh reset: the clear is released after the clear step
    do_reset();
    write(REG_CTRL, EN | SR);
    if (!close_req || !dp_clear || !enable) $fatal(1, "ENABLE|SOFT_RESET while disabled");
    @(posedge clk);
    #2;
    if (close_req || !dp_clear) $fatal(1, "ENABLE|SOFT_RESET while disabled: no clear step");
    @(posedge clk);
    #2;
    if (close_req || dp_clear || !enable)
      $fatal(1, "ENABLE|SOFT_RESET while disabled: clear not released after the clear step");
    expect_close_done("ENABLE|SOFT_RESET while disabled", EN);
  endtask

  task automatic random_traffic(input int cycles);
    int start = cycle;
    logic [APB_AW-1:0] addr;
    logic [31:0] data;
    random_side   = 1'b1;
    random_events = 1'b1;
    while (cycle - start < cycles) begin
      if (($urandom % 10) == 0) begin
        addr = 12'($urandom) & 12'h1FC;
        if (($urandom % 4) == 0) addr = 12'($urandom);
      end else begin
        addr = 12'(mapped[$urandom%mapped.size()]);
      end
      data = $urandom;
      if (addr == REG_CTRL) begin
        data[CTRL_ENABLE] = ($urandom % 8) != 0;
        data[CTRL_SOFT_RESET] = ($urandom % 8) == 0;
      end
      if (addr == REG_C0_ADDR) data[4:0] = 5'($urandom % 24);
      if (($urandom % 2) == 0) apb(1'b0, addr, '0);
      else apb(1'b1, addr, data, ($urandom % 3 == 0) ? 4'($urandom) : 4'hF);
      if (($urandom % 4) == 0) idle($urandom % 3);
      if (($urandom % 3000) == 0) begin
        // reset in mid-traffic, with an access waiting across it
        @(posedge clk);
        #2;
        rst_n  = 1'b0;
        psel   = 1'b1;
        pwrite = 1'b0;
        paddr  = REG_CTRL;
        @(posedge clk);
        #2;
        penable = 1'b1;
        repeat (2) @(posedge clk);
        #2;
        rst_n = 1'b1;
        do @(negedge clk); while (!pready);
        @(posedge clk);
        #2;
        psel = 1'b0;
        penable = 1'b0;
      end
    end
    random_side   = 1'b0;
    random_events = 1'b0;
    events        = '0;
    boundary      = 1'b0;
    fcfg_done     = 1'b0;
  endtask

  // MAIN
  initial begin
    void'($urandom(32'd20261));
    load_map();
    m_reset();

    // access waiting through reset completes only after the first cycle out of it
    rst_n = 1'b0;
    psel  = 1'b1;
    paddr = REG_ID;
    repeat (2) @(posedge clk);
    #2;
    penable = 1'b1;
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b1;
    @(negedge clk);
    if (pready) $fatal(1, "pready high in the first cycle after reset");
    @(negedge clk);
    if (!pready || prdata !== BLOCK_ID) $fatal(1, "first access after reset");
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    if (!dp_clear || enable) $fatal(1, "datapath not held clear after reset");

    check_reset_values();
    check_freq_pair();
    check_fields();
    check_errors();
    check_collisions();
    check_commit();
    check_close();
    do_reset();
    random_traffic(RANDOM_CYCLES);
    do_reset();
    check_reset_values();
    idle(4);

    if (errors != 0) $fatal(1, "%0d mismatches against the model", errors);
    if (checked_reads < 1000) $fatal(1, "too few reads checked");
    $display("reads checked %0d, cycles %0d", checked_reads, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
