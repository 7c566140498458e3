// Checks the C register header: the Python check result and every offset against the package.
module tb_regs_header;
  import bgm_pkg::*;

  int unsigned offset[string];

  initial begin
    #1000;
    $fatal(1, "watchdog");
  end

  initial begin
    string dir;
    string line;
    string name;
    int    fd;
    int    value;
    int    seen;

    if (!$value$plusargs("dir=%s", dir)) dir = ".";

    offset["ID"] = 32'(REG_ID);
    offset["CTRL"] = 32'(REG_CTRL);
    offset["STATUS"] = 32'(REG_STATUS);
    offset["IRQ_STATUS"] = 32'(REG_IRQ_STATUS);
    offset["IRQ_ENABLE"] = 32'(REG_IRQ_ENABLE);
    offset["FREQ"] = 32'(REG_FREQ);
    offset["FREQ_FRAC"] = 32'(REG_FREQ_FRAC);
    offset["RAMP"] = 32'(REG_RAMP);
    offset["TIM_RATE"] = 32'(REG_TIM_RATE);
    offset["AGC_GAIN"] = 32'(REG_AGC_GAIN);
    offset["EBN0"] = 32'(REG_EBN0);
    offset["EST_FREQ"] = 32'(REG_EST_FREQ);
    offset["EST_PEAK"] = 32'(REG_EST_PEAK);
    offset["EST_MEAN"] = 32'(REG_EST_MEAN);
    offset["DOPPLER_RATE"] = 32'(REG_DOPPLER_RATE);
    offset["RING_LEVEL"] = 32'(REG_RING_LEVEL);
    offset["CNT_SLIP"] = 32'(REG_CNT_SLIP);
    offset["CNT_LOCK_LOSS"] = 32'(REG_CNT_LOCK_LOSS);
    offset["CNT_FRAME_GOOD"] = 32'(REG_CNT_FRAME_GOOD);
    offset["CNT_FRAME_FLAGGED"] = 32'(REG_CNT_FRAME_FLAGGED);
    offset["CNT_OVERFLOW"] = 32'(REG_CNT_OVERFLOW);
    offset["CNT_HEAD_LOST"] = 32'(REG_CNT_HEAD_LOST);
    offset["CNT_FALSE_LOCK"] = 32'(REG_CNT_FALSE_LOCK);
    offset["CNT_EST_FAIL"] = 32'(REG_CNT_EST_FAIL);
    offset["CNT_TIMEOUT"] = 32'(REG_CNT_TIMEOUT);
    offset["CNT_OVR_BURST"] = 32'(REG_CNT_OVR_BURST);
    offset["CNT_FRAME_SKIP"] = 32'(REG_CNT_FRAME_SKIP);
    offset["DECIM"] = 32'(REG_DECIM);
    offset["DC_CFG"] = 32'(REG_DC_CFG);
    offset["BURST_CFG"] = 32'(REG_BURST_CFG);
    offset["AGC_TARGET"] = 32'(REG_AGC_TARGET);
    offset["AGC_RATE"] = 32'(REG_AGC_RATE);
    offset["PRES_CFG"] = 32'(REG_PRES_CFG);
    offset["EST_CFG"] = 32'(REG_EST_CFG);
    offset["EST_SHIFT"] = 32'(REG_EST_SHIFT);
    offset["EST_BINS"] = 32'(REG_EST_BINS);
    offset["EST_THRESH"] = 32'(REG_EST_THRESH);
    offset["FARROW_RATIO"] = 32'(REG_FARROW_RATIO);
    offset["NCO_SCALE"] = 32'(REG_NCO_SCALE);
    offset["RATE_RATIO"] = 32'(REG_RATE_RATIO);
    offset["CAR_GAIN_PULL"] = 32'(REG_CAR_GAIN_PULL);
    offset["CAR_GAIN_TRACK"] = 32'(REG_CAR_GAIN_TRACK);
    offset["CAR_GAIN_RAMP"] = 32'(REG_CAR_GAIN_RAMP);
    offset["TIM_GAIN_PULL"] = 32'(REG_TIM_GAIN_PULL);
    offset["TIM_GAIN_TRACK"] = 32'(REG_TIM_GAIN_TRACK);
    offset["CAR_LOCK_CFG"] = 32'(REG_CAR_LOCK_CFG);
    offset["TIM_LOCK_CFG"] = 32'(REG_TIM_LOCK_CFG);
    offset["EXCURSION_CFG"] = 32'(REG_EXCURSION_CFG);
    offset["C0_ADDR"] = 32'(REG_C0_ADDR);
    offset["C0_DATA"] = 32'(REG_C0_DATA);
    offset["WIENER_W0"] = 32'(REG_WIENER_W0);
    offset["WIENER_W1"] = 32'(REG_WIENER_W1);
    offset["WIENER_W2"] = 32'(REG_WIENER_W2);
    offset["DET_CFG"] = 32'(REG_DET_CFG);
    offset["QUAL_CFG"] = 32'(REG_QUAL_CFG);
    offset["MARKER_LO"] = 32'(REG_MARKER_LO);
    offset["MARKER_HI"] = 32'(REG_MARKER_HI);
    offset["FRAME_CFG"] = 32'(REG_FRAME_CFG);
    offset["FS_THRESH"] = 32'(REG_FS_THRESH);
    offset["OUT_CFG"] = 32'(REG_OUT_CFG);
    offset["TICK_DIV"] = 32'(REG_TICK_DIV);
    offset["TO_PRESENCE"] = 32'(REG_TO_PRESENCE);
    offset["TO_ESTIMATE"] = 32'(REG_TO_ESTIMATE);
    offset["TO_PULLIN"] = 32'(REG_TO_PULLIN);
    offset["TO_VERIFY"] = 32'(REG_TO_VERIFY);
    offset["TO_HOLD"] = 32'(REG_TO_HOLD);
    offset["TO_REACQ"] = 32'(REG_TO_REACQ);
    offset["VERIFY_WINDOW"] = 32'(REG_VERIFY_WINDOW);
    offset["FALSE_LOCK_THRESH"] = 32'(REG_FALSE_LOCK_THRESH);
    offset["SETTLE_LEN"] = 32'(REG_SETTLE_LEN);
    offset["EST_PERIOD"] = 32'(REG_EST_PERIOD);
    offset["ACQ_CFG"] = 32'(REG_ACQ_CFG);

    // header against the package and field table, from gen.py
    fd = $fopen({dir, "/header_check.txt"}, "r");
    if (fd == 0) $fatal(1, "header_check.txt missing");
    if ($fgets(line, fd) == 0 || line != "PASS\n")
      $fatal(1, "header check failed, see header_check.txt");
    $fclose(fd);

    // offsets in the header against the package constants
    fd = $fopen({dir, "/offsets.txt"}, "r");
    if (fd == 0) $fatal(1, "offsets.txt missing");
    seen = 0;
    while ($fscanf(
        fd, "%s %h", name, value
    ) == 2) begin
      if (!offset.exists(name)) $fatal(1, "header offset %s not in the package", name);
      if (offset[name] != value) $fatal(1, "%s: header %h, package %h", name, value, offset[name]);
      seen++;
    end
    $fclose(fd);
    if (seen != offset.num()) $fatal(1, "header has %0d offsets, package %0d", seen, offset.num());

    $display("TEST PASSED");
    $finish;
  end

endmodule
