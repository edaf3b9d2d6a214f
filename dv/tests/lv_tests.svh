  // a low-voltage set point counts slower over a longer delay
  localparam real LV_GAIN_SCALE = 0.75;
  localparam real LV_DELAY_OFFSET = 16.0;
  localparam int LV_FREQ_NOMINAL = 5;
  localparam int LV_FREQ_OTHER = 6;

  // programmed banks and flags
  logic [3:0] lv_flags = '0;
  int lv_scale_nominal;
  int lv_scale;
  int lv_coef = 'h2000;
  int lv_hysteresis = 2;
  int lv_rate_mark = 64;
  int lv_other;

  // the set point of the DRAM's counts and of the reference's exponent follows the current one
  bit lv_monitor_on = 1'b0;

  // set-point changes of the idle test
  bit lv_switching = 1'b0;
  bit lv_switcher_busy = 1'b0;

  // code and true delay at the last load, per set point
  int lv_loads_seen[4][2];
  bit lv_load_seen[4][4][2];
  int lv_load_code[4][4][2];
  real lv_load_delay[4][4][2];

  always @(posedge clk) begin : lv_set_point_watch
    if (rst_n && lv_monitor_on) begin
      phy.osc_fsp = upd_ref.current_fsp;
      if (osc_ref != null && osc_ref.current_fsp != upd_ref.current_fsp) osc_ref.set_current_fsp(upd_ref.current_fsp);
    end
  end

  // on the falling edge, once the oscillator monitor has taken the window's loads
  always @(negedge clk) begin : lv_load_watch
    if (lv_monitor_on && osc_ref != null)
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++)
          if (osc_ref.load_count[c][r] != lv_loads_seen[c][r]) begin
            lv_loads_seen[c][r] = osc_ref.load_count[c][r];
            lv_load_seen[osc_ref.window_fsp][c][r] = 1'b1;
            lv_load_code[osc_ref.window_fsp][c][r] = osc_load_code[c][r];
            lv_load_delay[osc_ref.window_fsp][c][r] = osc_load_delay[c][r];
          end
  end

  function automatic int lv_scale_for(real gain_scale);
    return int'(longint'(256.0 * OSC_GAIN * gain_scale * real'(osc_run)));
  endfunction

  function automatic int lv_freq_of(int fsp);
    return fsp == meas_fsp ? LV_FREQ_NOMINAL : LV_FREQ_OTHER;
  endfunction

  // low-voltage oscillators, with a drift of ramp_scale times the nominal
  function automatic void lv_dram_low_voltage(int fsp, real ramp_scale);
    phy.osc_fsp_offset[fsp] = LV_DELAY_OFFSET;
    phy.osc_fsp_gain_scale[fsp] = LV_GAIN_SCALE;
    phy.osc_fsp_ramp_scale[fsp] = ramp_scale;
  endfunction

  task automatic lv_program();
    logic [31:0] value;
    apb_write(`FMP_REG_OSC_SCALE, lv_scale_nominal);
    value = '0;
    value[`FMP_OSC_FILTER_COEF_LSB+:16] = osc_coef[15:0];
    value[`FMP_OSC_FILTER_HYSTERESIS_LSB+:8] = osc_hysteresis[7:0];
    apb_write(`FMP_REG_OSC_FILTER, value);
    value = '0;
    value[31:16] = osc_rate_mark[15:0];
    value[12:8] = osc_max[4:0];
    value[4:0] = osc_min[4:0];
    apb_write(`FMP_REG_OSC_INTERVAL, value);
    apb_write(`FMP_REG_OSC_LV, 32'(lv_flags));
    apb_write(`FMP_REG_OSC_SCALE_LV, lv_scale);
    value = '0;
    value[`FMP_OSC_FILTER_LV_COEF_LSB+:`FMP_OSC_FILTER_LV_COEF_W] = lv_coef[15:0];
    value[`FMP_OSC_FILTER_LV_HYSTERESIS_LSB+:`FMP_OSC_FILTER_LV_HYSTERESIS_W] = lv_hysteresis[7:0];
    apb_write(`FMP_REG_OSC_FILTER_LV, value);
    apb_write(`FMP_REG_OSC_RATE_LV, lv_rate_mark << `FMP_OSC_RATE_LV_RATE_MARK_LSB);
  endtask

  // committed banks into the reference
  function automatic int lv_settings_to_models();
    osc_ref.filter.coef = osc_coef;
    osc_ref.filter.hysteresis = osc_hysteresis;
    osc_ref.filter.rate_mark = osc_rate_mark;
    osc_ref.filter.int_min = osc_min;
    osc_ref.filter.int_max = osc_max;
    osc_ref.filter.coef_lv = lv_coef;
    osc_ref.filter.hysteresis_lv = lv_hysteresis;
    osc_ref.filter.rate_mark_lv = lv_rate_mark;
    return osc_ref.commit_banks(lv_flags, lv_scale_nominal, lv_scale);
  endfunction

  task automatic lv_commit(output int concerned);
    lv_program();
    meas_commit();
    concerned = lv_settings_to_models();
    if (osc_trace) $display("trace %0d: osc banks committed, flags 0x%0h, set points 0x%0h reload", cyc, lv_flags, concerned);
  endtask

  // osc_setup, plus a second set point with the same codes for frequency changes
  task automatic lv_setup(int lv_coefficient);
    logic [31:0] value;
    int concerned;
    osc_setup();
    osc_ref.num_fsp = NF;
    lv_other = (meas_fsp + 1) % NF;
    for (int l = 0; l < meas_lanes(); l++)
      for (int g = 0; g < 3; g++) code_write(lv_other[1:0], l[3:0], g[1:0], upd_ref.pending[meas_fsp][l][g]);
    value = '0;
    value[2*LV_FREQ_NOMINAL+:2] = meas_fsp[1:0];
    value[2*LV_FREQ_OTHER+:2] = lv_other[1:0];
    apb_write(`FMP_REG_FREQ_MAP, value);
    apb_write(`FMP_REG_FREQ_VALID, (32'h1 << LV_FREQ_NOMINAL) | (32'h1 << LV_FREQ_OTHER));
    if (lp_ref != null) begin
      lp_ref.map_frequency(LV_FREQ_NOMINAL, meas_fsp, 1'b1);
      lp_ref.map_frequency(LV_FREQ_OTHER, lv_other, 1'b1);
    end

    for (int f = 0; f < 4; f++) begin
      phy.osc_fsp_offset[f] = 0.0;
      phy.osc_fsp_gain_scale[f] = 1.0;
      phy.osc_fsp_ramp_scale[f] = 1.0;
    end
    phy.osc_fsp = upd_ref.current_fsp;
    lv_flags = '0;
    lv_scale_nominal = lv_scale_for(1.0);
    lv_scale = lv_scale_for(LV_GAIN_SCALE);
    lv_coef = lv_coefficient;
    lv_hysteresis = 2;
    lv_rate_mark = 64;
    lv_commit(concerned);

    for (int c = 0; c < 4; c++)
      for (int r = 0; r < 2; r++) begin
        lv_loads_seen[c][r] = 0;
        for (int f = 0; f < 4; f++) lv_load_seen[f][c][r] = 1'b0;
      end
    osc_ref.set_current_fsp(upd_ref.current_fsp);
    lv_monitor_on = 1'b1;
  endtask

  // nominal settings changed after lv_setup, with the banks as they stand
  task automatic lv_reprogram();
    int concerned;
    lv_commit(concerned);
  endtask

  task automatic lv_wait_measurement(int limit, string what);
    int clean;
    longint start;
    clean = osc_ref.clean_measurements;
    start = cyc;
    while (osc_ref.clean_measurements == clean) begin
      if (cyc - start > limit) test_fail($sformatf("%s: no oscillator measurement within %0d cycles", what, limit));
      @(posedge clk);
    end
  endtask

  function automatic bit lv_run_open();
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        if (!osc_ref.started[c][r] || osc_ref.tainted[c][r]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic lv_check_interval(string what);
    logic [31:0] status;
    apb_read(`FMP_REG_STATUS, status);
    if (int'(status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W]) != osc_ref.exponent)
      test_fail($sformatf("%s: STATUS.OSC_INTERVAL %0d, reference %0d (nominal bank %0d, low-voltage bank %0d)", what,
                          status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W], osc_ref.exponent,
                          osc_ref.filter.exponent, osc_ref.filter.exponent_lv));
  endtask

  // a frequency change in DFI order to the target, which must then be current
  task automatic lv_change_to(int target);
    logic [31:0] status;
    int fell;
    upd_ref.pending_switch = target;
    fork
      ctrl.freq_change(lv_freq_of(target), 40);
    join_none
    fell = 0;
    for (int i = 0; i < 200 && !fell; i++) begin
      @(posedge clk);
      if (!dfi_init_complete) fell = 1;
    end
    if (!fell) test_fail("dfi_init_complete did not fall on dfi_init_start");
    while (!dfi_init_complete || dfi_init_start) @(posedge clk);
    apb_read(`FMP_REG_STATUS, status);
    if (int'(status[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W]) != target)
      test_fail($sformatf("current set point %0d after the change to %0d", status[`FMP_STATUS_CUR_FSP_LSB+:2], target));
  endtask

  // A change while the runs of the last measurement are open: at the close of its window, while the
  // tracker may still compute, or 100 cycles later. The runs must be interrupted.
  task automatic lv_switch_mid_run(int target, bit at_close);
    int interrupted;
    lv_wait_measurement(200000, "before a frequency change");
    if (!at_close) wait_cycles(100);
    if (!lv_run_open()) test_fail("no oscillator run open before the frequency change");
    interrupted = osc_ref.runs_interrupted;
    if (osc_trace) $display("trace %0d: change to set point %0d, %0d cycles after the window", cyc, target, cyc - osc_last_close);
    lv_change_to(target);
    if (osc_ref.runs_interrupted == interrupted) test_fail($sformatf("the change to set point %0d interrupted no run", target));
  endtask

  function automatic real lv_follow_error(int fsp, int lane);
    int channel;
    int rank;
    real ideal;
    channel = lane / (2 * NR);
    rank = (lane / 2) % NR;
    ideal = real'(lv_load_code[fsp][channel][rank]) + phy.osc_fsp_true_delay(fsp, channel, rank, phy.cycle) -
        lv_load_delay[fsp][channel][rank];
    if (ideal > 255.0) ideal = 255.0;
    if (ideal < 0.0) ideal = 0.0;
    ideal = real'(osc_code(lane)) - ideal;
    return ideal < 0.0 ? -ideal : ideal;
  endfunction

  function automatic int lv_pending_code(int fsp, int lane);
    return int'(upd_ref.pending[fsp][lane][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8]);
  endfunction

  // tests

  localparam int LV_STAY = 60000;
  localparam int LV_SETTLE = 30000;

  task automatic lv_freq_banks();
    real worst[2];
    real error;
    longint stay_start;
    int target;
    int fsp;
    int bank;
    int moved[2];
    int samples[2];
    set_watchdog(700000);
    lv_setup('h6000);
    lv_flags[lv_other] = 1'b1;
    osc_coef = 'h4000;
    osc_min = 11;
    osc_max = 13;
    lv_reprogram();
    lv_dram_low_voltage(lv_other, 3.0);
    phy.osc_sigma = 1.0;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = OSC_DELAY_BASE + real'(c * NR + r);
        phy.osc_delay_ramp[c][r] = 0.5 / 32768.0;
      end
    phy.osc_ramp_start = phy.cycle;
    $display("lv: set point %0d nominal (coefficient 0x%04h), set point %0d low-voltage (coefficient 0x%04h, scale 0x%08h)",
             meas_fsp, osc_coef, lv_other, lv_coef, lv_scale);
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none

    // away and back three times, each set point checked once caught up
    worst = '{0.0, 0.0};
    samples = '{0, 0};
    for (int n = 0; n <= 6; n++) begin
      stay_start = cyc;
      fsp = upd_ref.current_fsp;
      bank = osc_ref.filter.bank_of(fsp);
      while (cyc - stay_start < LV_STAY) begin
        wait_cycles(61);
        if (cyc - stay_start < LV_SETTLE) continue;
        for (int l = 0; l < meas_lanes(); l++) begin
          if (!lv_load_seen[fsp][l / (2 * NR)][(l / 2) % NR]) continue;
          error = lv_follow_error(fsp, l);
          samples[bank]++;
          if (error > worst[bank]) worst[bank] = error;
        end
      end
      $display("lv: set point %0d for %0d cycles, lane 0 code %0d, delay moved %0.2f taps since its load", fsp,
               cyc - stay_start, osc_code(0), phy.osc_fsp_true_delay(fsp, 0, 0, phy.cycle) - lv_load_delay[fsp][0][0]);
      if (n == 6) break;
      target = fsp == meas_fsp ? lv_other : meas_fsp;
      lv_switch_mid_run(target, n % 4 == 0 || n % 4 == 3);
    end
    disable interval_watch;

    for (int b = 0; b < 2; b++) begin
      fsp = b == 0 ? meas_fsp : lv_other;
      moved[b] = lv_pending_code(fsp, 0) - 64;
      $display("RESULT lv_freq_banks_worst_error_taps_%s %0.2f", b == 0 ? "nominal" : "low_voltage", worst[b]);
      if (samples[b] < 1000) test_fail($sformatf("set point %0d: only %0d code samples after a load", fsp, samples[b]));
      if (worst[b] > real'(osc_ref.filter.hysteresis_of(b) + 1))
        test_fail($sformatf("set point %0d: write DQ byte code %0.2f taps from its own delay change, bound %0d", fsp,
                            worst[b], osc_ref.filter.hysteresis_of(b) + 1));
    end
    $display("lv: write DQ byte code of lane 0 moved %0d taps in set point %0d and %0d in set point %0d", moved[0],
             meas_fsp, moved[1], lv_other);
    if (moved[0] < 1 || moved[1] < 2 * moved[0])
      test_fail("the set points did not follow their own drifts");
    if (osc_interval_checks < 10) test_fail($sformatf("only %0d interval checks", osc_interval_checks));
    osc_finish('0);
  endtask

  // One commit of the banks in the middle of a run, with no drift. The set points it concerns reload
  // from fresh runs, and a commit that concerns none keeps the runs open.
  int lv_exponent_at_commit;

  task automatic lv_commit_mid_run(int expected, string what);
    int concerned;
    int loads[4][2];
    int carried;
    int discards;
    lv_wait_measurement(100000, what);
    wait_cycles(200);
    if (!lv_run_open()) test_fail($sformatf("%s: no oscillator run open at the commit", what));
    loads = osc_ref.load_count;
    discards = osc_ref.bank_discards;
    lv_commit(concerned);
    if (concerned != expected)
      test_fail($sformatf("%s: the reference reloads set points 0x%0h, the test expects 0x%0h", what, concerned, expected));
    lv_check_interval(what);
    lv_exponent_at_commit = osc_ref.exponent;
    carried = osc_ref.carried_runs;
    lv_wait_measurement(100000, what);
    if (concerned != 0 && (osc_ref.bank_discards == discards || osc_ref.carried_runs != carried))
      test_fail($sformatf("%s: the first measurement after the commit read runs started before it", what));
    if (concerned == 0 && osc_ref.carried_runs != carried + osc_pairs())
      test_fail($sformatf("%s: %0d of %0d runs kept over a commit that changes no bank", what,
                          osc_ref.carried_runs - carried, osc_pairs()));
    osc_wait_used(2, 100000, what);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        if (osc_ref.load_count[c][r] - loads[c][r] != int'(concerned[upd_ref.current_fsp]))
          test_fail($sformatf("%s: channel %0d rank %0d loaded %0d times", what, c, r,
                              osc_ref.load_count[c][r] - loads[c][r]));
    lv_check_interval(what);
    $display("lv: %s, set points 0x%0h reloaded, exponent in use %0d after the commit", what, concerned,
             lv_exponent_at_commit);
  endtask

  task automatic lv_commit_no_drift();
    logic [31:0] value;
    int codes[16];
    int present;
    int concerned;
    int entries;
    int loads[4][2];
    longint start;
    set_watchdog(600000);
    lv_setup('h2000);
    osc_min = 11;
    osc_max = 12;
    lv_reprogram();
    present = (1 << NF) - 1;
    osc_enable();
    osc_wait_used(4, 100000, "first counts");
    for (int l = 0; l < meas_lanes(); l++) codes[l] = osc_code(l);

    // new OSC_SCALE, every set point nominal
    lv_scale_nominal = lv_scale_for(0.8);
    lv_commit_mid_run(present, "new OSC_SCALE, every set point nominal");

    // the current set point marked low-voltage, whose exponent then starts from MIN
    lv_flags[meas_fsp] = 1'b1;
    lv_commit_mid_run(1 << meas_fsp, "flag of the current set point set");
    if (lv_exponent_at_commit != osc_min || osc_ref.filter.exponent == osc_min)
      test_fail("the nominal exponent had not left MIN, so the flag did not change the exponent in use");

    lv_scale = lv_scale_for(1.25);
    lv_commit_mid_run(1 << meas_fsp, "new OSC_SCALE_LV, current set point low-voltage");
    lv_scale_nominal = lv_scale_for(1.0);
    lv_commit_mid_run(present & ~(1 << meas_fsp), "new OSC_SCALE, current set point low-voltage");

    // filter settings alone change what a count means in neither bank
    osc_coef = 'h4000;
    osc_hysteresis = 3;
    osc_rate_mark = 32;
    lv_coef = 'h6000;
    lv_hysteresis = 3;
    lv_rate_mark = 32;
    lv_commit_mid_run(0, "new COEF, HYSTERESIS and RATE_MARK in both banks");

    // A commit requested in a residency waits for its end, when the tracker's clock may still be
    // stopped. The reload must reach it all the same.
    lv_wait_measurement(100000, "before the residency");
    wait_cycles(200);
    entries = osc_lp_entries;
    fork
      ctrl.lp_request(1'b1, 1'b1, 4'd0, 600);
    join_none
    start = cyc;
    while (!(dfi_lp_ctrl_ack || dfi_lp_data_ack)) begin
      if (cyc - start > 2000) test_fail("low power not acknowledged");
      @(posedge clk);
    end
    loads = osc_ref.load_count;
    lv_scale = lv_scale_for(LV_GAIN_SCALE);
    lv_program();
    apb_write(`FMP_REG_COMMIT, 32'h1);
    wait_cycles(100);
    apb_read(`FMP_REG_COMMIT, value);
    if (!(dfi_lp_ctrl_ack || dfi_lp_data_ack)) test_fail("the residency ended before the commit could be checked");
    if (!value[0]) test_fail("a commit took place during a low-power residency");
    start = cyc;
    do begin
      wait_cycles(4);
      apb_read(`FMP_REG_COMMIT, value);
      if (cyc - start > 20000) test_fail("COMMIT never reached a commit point after the residency");
    end while (value[0]);
    limits_settled();
    concerned = lv_settings_to_models();
    if (osc_lp_entries == entries) test_fail("the residency was not seen by the oscillator monitor");
    if (concerned != 1 << meas_fsp) test_fail($sformatf("commit after the residency reloads set points 0x%0h", concerned));
    osc_wait_used(3, 100000, "after the commit at the end of the residency");
    lv_check_interval("after the commit at the end of the residency");
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        if (osc_ref.load_count[c][r] != loads[c][r] + 1)
          test_fail($sformatf("channel %0d rank %0d loaded %0d times after the commit at the end of the residency", c, r,
                              osc_ref.load_count[c][r] - loads[c][r]));

    for (int l = 0; l < meas_lanes(); l++)
      if (osc_code(l) != codes[l])
        test_fail($sformatf("lane %0d write DQ byte code moved from %0d to %0d with no drift", l, codes[l], osc_code(l)));
    if (osc_ref.steps_total != 0) test_fail($sformatf("the reference predicts %0d steps with no drift", osc_ref.steps_total));
    $display("lv: %0d reloading commits, %0d runs discarded by them", osc_ref.bank_commits, osc_ref.bank_discards);
    osc_finish('0);
  endtask

  task automatic lv_idle_bank_switch();
    logic [31:0] status;
    logic [31:0] count;
    int events;
    int switches;
    int switches_before;
    int span;
    real rate;
    longint start;
    set_watchdog(meas_plusarg_cycles(1400000) + 900000);
    lv_setup('h2000);
    lv_flags[lv_other] = 1'b1;
    osc_max = 17;
    lv_reprogram();
    lv_dram_low_voltage(lv_other, 1.0);
    phy.osc_sigma = 4.0;
    osc_enable(1'b1);
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none

    // a change between the banks every 100,000 cycles, outside windows
    switches = 0;
    lv_switching = 1'b1;
    lv_switcher_busy = 1'b1;
    fork
      begin
        longint next;
        next = cyc + 100000;
        while (lv_switching) begin
          @(posedge clk);
          if (cyc < next) continue;
          osc_wait_quiet();
          lv_change_to(upd_ref.current_fsp == meas_fsp ? lv_other : meas_fsp);
          switches++;
          next += 100000;
        end
        lv_switcher_busy = 1'b0;
      end
    join_none

    // the read-center interval and both oscillator banks' intervals at their maximum
    start = cyc;
    forever begin
      apb_read(`FMP_REG_STATUS, status);
      if (status[`FMP_STATUS_RDC_INTERVAL_LSB+:5] == 5'd17 && osc_ref.filter.exponent == osc_max &&
          osc_ref.filter.exponent_lv == osc_max)
        break;
      if (cyc - start > meas_plusarg_cycles(1400000))
        test_fail($sformatf("intervals did not back off: STATUS 0x%08h, oscillator banks %0d and %0d", status,
                            osc_ref.filter.exponent, osc_ref.filter.exponent_lv));
      wait_cycles(4096);
    end
    $display("lv: every interval at its maximum after %0d cycles and %0d set-point changes", cyc - start, switches);

    span = 8 * 65536;
    apb_write(`FMP_REG_WIN_COUNT, 32'h0);
    events = meas_win_events;
    switches_before = switches;
    wait_cycles(span);
    events = meas_win_events - events;
    apb_read(`FMP_REG_WIN_COUNT, count);
    lv_switching = 1'b0;
    while (lv_switcher_busy) @(posedge clk);
    rate = real'(events) * 65536.0 / real'(span);
    $display("RESULT lv_idle_bank_switch_windows_per_65536 %0.2f", rate);
    $display("lv: %0d windows and %0d set-point changes in %0d cycles, WIN_COUNT %0d", events,
             switches - switches_before, span, count);
    if (count > events + 1 || count + 1 < events)
      test_fail($sformatf("WIN_COUNT %0d against %0d windows at the ports", count, events));
    if (switches - switches_before < 5) test_fail("too few set-point changes in the span");
    if (rate > 1.0) test_fail($sformatf("%0.2f windows per 65,536 cycles at idle with set-point changes", rate));
    if (osc_ref.exponent != osc_max || osc_ref.filter.exponent_lv != osc_max)
      test_fail("an oscillator interval left its maximum on noise");
    disable interval_watch;
    osc_finish('0);
  endtask

  // A reset while a measurement of a low-voltage set point plays, then the first access in the cycle
  // after the reset. The banks read their reset values, and tracking starts afresh on the same settings.
  task automatic lv_reset_mid_meas();
    logic [31:0] value;
    int reads;
    int steps;
    longint start;
    set_watchdog(700000);
    for (int round = 0; round < 2; round++) begin
      lv_setup('h4000);
      lv_flags[meas_fsp] = 1'b1;
      osc_min = 11;
      osc_max = 12;
      lv_reprogram();
      lv_dram_low_voltage(meas_fsp, 1.0);
      osc_enable();
      osc_wait_used(2, 100000, "first counts");

      // a window whose oscillator sequences have started, cut during the wait or the read-back
      lv_wait_measurement(100000, "before the reset");
      reads = phy.osc_reads;
      start = cyc;
      while (!(osc_window_now() && phy.osc_reads != reads)) begin
        if (cyc - start > 100000) test_fail("no oscillator read-back before the reset");
        @(posedge clk);
      end
      start = cyc;
      wait_cycles(int'($urandom_range(20, 0)));
      if (!osc_window_now()) test_fail("the measurement window closed before the reset");
      $display("lv: reset at cycle %0d, %0d cycles after the first read-back of the window", cyc, cyc - start);
      osc_monitor_on = 1'b0;
      lv_monitor_on = 1'b0;
      tb_reset(4 + round);

      apb_read(`FMP_REG_OSC_LV, value);
      if (value != `FMP_OSC_LV_RESET)
        test_fail($sformatf("OSC_LV 0x%08h in the first access after reset, reset value 0x%08h", value,
                            `FMP_OSC_LV_RESET));
      expect_reg(`FMP_REG_OSC_SCALE_LV, 32'hffffffff, `FMP_OSC_SCALE_LV_RESET, "OSC_SCALE_LV after reset");
      expect_reg(`FMP_REG_OSC_FILTER_LV, 32'hffffffff, `FMP_OSC_FILTER_LV_RESET, "OSC_FILTER_LV after reset");
      expect_reg(`FMP_REG_OSC_RATE_LV, 32'hffffffff, `FMP_OSC_RATE_LV_RESET, "OSC_RATE_LV after reset");
      expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OSC_INTERVAL_MASK,
                 32'(`FMP_STATUS_OSC_INTERVAL_RESET) << `FMP_STATUS_OSC_INTERVAL_LSB, "STATUS.OSC_INTERVAL after reset");
      expect_reg(`FMP_REG_CTRL, `FMP_CTRL_OSC_EN_MASK, 0, "CTRL.OSC_EN after reset");

      // Returns of the cut sequence arrive after the reset with no tag. Their error is not predicted,
      // because the synchronizer hides the first cycles from the block.
      wait_cycles(64);
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    end

    // tracking after the resets, on a drift of the low-voltage set point
    lv_setup('h4000);
    lv_flags[meas_fsp] = 1'b1;
    osc_min = 11;
    osc_max = 12;
    lv_reprogram();
    lv_dram_low_voltage(meas_fsp, 1.0);
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 8192.0;
    phy.osc_ramp_start = phy.cycle;
    osc_enable();
    osc_wait_used(2, 100000, "first counts after the resets");
    steps = osc_ref.steps_total;
    osc_wait_used(8, 200000, "tracking after the resets");
    if (osc_ref.steps_total == steps) test_fail("tracking after the resets sent no step on the drift");
    if (osc_ref.loads != osc_pairs()) test_fail($sformatf("%0d filter loads after the resets", osc_ref.loads));
    lv_check_interval("after the resets");
    osc_finish('0);
  endtask

  // every set point reached by a frequency change of its own, dfi_frequency LV_UPPER_FREQ plus the set point
  localparam int LV_UPPER_FREQ = 8;

  task automatic lv_map_all();
    logic [31:0] map;
    logic [31:0] valid;
    map = '0;
    map[2*LV_FREQ_NOMINAL+:2] = meas_fsp[1:0];
    map[2*LV_FREQ_OTHER+:2] = lv_other[1:0];
    valid = (32'h1 << LV_FREQ_NOMINAL) | (32'h1 << LV_FREQ_OTHER);
    for (int f = 0; f < NF; f++) begin
      map[2*(LV_UPPER_FREQ+f)+:2] = f[1:0];
      valid[LV_UPPER_FREQ+f] = 1'b1;
    end
    apb_write(`FMP_REG_FREQ_MAP, map);
    apb_write(`FMP_REG_FREQ_VALID, valid);
    if (lp_ref != null)
      for (int v = 0; v < 16; v++) lp_ref.map_frequency(v, int'(map[2*v+:2]), valid[v]);
  endtask

  task automatic lv_change_any(int target);
    logic [31:0] status;
    int fell;
    upd_ref.pending_switch = target;
    fork
      ctrl.freq_change(LV_UPPER_FREQ + target, 40);
    join_none
    fell = 0;
    for (int i = 0; i < 200 && !fell; i++) begin
      @(posedge clk);
      if (!dfi_init_complete) fell = 1;
    end
    if (!fell) test_fail("dfi_init_complete did not fall on dfi_init_start");
    while (!dfi_init_complete || dfi_init_start) @(posedge clk);
    apb_read(`FMP_REG_STATUS, status);
    if (int'(status[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W]) != target)
      test_fail($sformatf("current set point %0d after the change to %0d", status[`FMP_STATUS_CUR_FSP_LSB+:2], target));
  endtask

  // pending copies of the set points that are not current, read back against the update reference
  task automatic lv_check_other_copies(string what);
    logic [71:0] data;
    for (int f = 0; f < NF; f++) begin
      if (f == upd_ref.current_fsp) continue;
      for (int l = 0; l < meas_lanes(); l++) begin
        if (!upd_ref.valid[f][l][`FMP_GROUP_BYTE]) continue;
        code_read(f[1:0], l[3:0], `FMP_GROUP_BYTE, 1'b0, data);
        if (data !== upd_ref.pending[f][l][`FMP_GROUP_BYTE])
          test_fail($sformatf("%s: set point %0d lane %0d BYTE pending copy reads %h, expected %h", what, f, l, data,
                              upd_ref.pending[f][l][`FMP_GROUP_BYTE]));
      end
    end
  endtask

  // Set points 2 and 3 low-voltage with their own drifts, visited in an order that crosses every pair of
  // banks, each change with the runs of the last measurement open.
  localparam int LV_UPPER_STAY = 80000;
  localparam int LV_UPPER_SETTLE = 40000;

  task automatic lv_upper_fsp();
    int order[8] = '{0, 2, 3, 1, 0, 3, 2, 1};
    real ramp_scale[4] = '{1.0, 2.0, 3.0, 4.0};
    real worst[4];
    real error;
    int samples[4];
    int visits[4];
    int moved;
    int bank;
    int fsp;
    int interrupted;
    longint stay_start;
    set_watchdog(1100000);
    if (NF < 4) test_fail("lv_upper_fsp needs four set points");
    lv_setup('h6000);
    for (int f = 0; f < NF; f++) begin
      if (f == meas_fsp || f == lv_other) continue;
      for (int l = 0; l < meas_lanes(); l++)
        for (int g = 0; g < 3; g++) code_write(f[1:0], l[3:0], g[1:0], upd_ref.pending[meas_fsp][l][g]);
    end
    lv_map_all();
    lv_flags = 4'b1100;
    osc_coef = 'h4000;
    osc_min = 11;
    osc_max = 13;
    lv_hysteresis = 3;
    lv_reprogram();
    for (int f = 0; f < 4; f++) begin
      if (lv_flags[f]) lv_dram_low_voltage(f, ramp_scale[f]);
      else phy.osc_fsp_ramp_scale[f] = ramp_scale[f];
    end
    phy.osc_fsp_offset[3] = 24.0;
    phy.osc_sigma = 1.0;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = OSC_DELAY_BASE + real'(c * NR + r);
        phy.osc_delay_ramp[c][r] = 0.5 / 32768.0;
      end
    phy.osc_ramp_start = phy.cycle;
    $display("lv: set points 0 and 1 nominal (coefficient 0x%04h, scale 0x%08h, hysteresis %0d)", osc_coef,
             lv_scale_nominal, osc_hysteresis);
    $display("lv: set points 2 and 3 low-voltage (coefficient 0x%04h, scale 0x%08h, hysteresis %0d)", lv_coef, lv_scale,
             lv_hysteresis);
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none

    for (int f = 0; f < 4; f++) begin
      worst[f] = 0.0;
      samples[f] = 0;
      visits[f] = 0;
    end
    for (int n = 0; n < 8; n++) begin
      fsp = order[n];
      if (upd_ref.current_fsp != fsp)
        test_fail($sformatf("set point %0d current, %0d expected", upd_ref.current_fsp, fsp));
      bank = osc_ref.filter.bank_of(fsp);
      visits[fsp]++;
      stay_start = cyc;
      while (cyc - stay_start < LV_UPPER_STAY) begin
        wait_cycles(61);
        if (cyc - stay_start < LV_UPPER_SETTLE) continue;
        for (int l = 0; l < meas_lanes(); l++) begin
          if (!lv_load_seen[fsp][l / (2 * NR)][(l / 2) % NR]) continue;
          error = lv_follow_error(fsp, l);
          samples[fsp]++;
          if (error > worst[fsp]) worst[fsp] = error;
        end
      end
      $display("lv: set point %0d (bank %0d) for %0d cycles, lane 0 code %0d, delay moved %0.2f taps since its load",
               fsp, bank, cyc - stay_start, osc_code(0),
               phy.osc_fsp_true_delay(fsp, 0, 0, phy.cycle) - lv_load_delay[fsp][0][0]);
      if (n == 7) break;

      // the change falls at the close of a window or 100 cycles later
      lv_wait_measurement(200000, "before a frequency change");
      if (n % 2 == 1) wait_cycles(100);
      if (!lv_run_open()) test_fail("no oscillator run open before the frequency change");
      interrupted = osc_ref.runs_interrupted;
      lv_change_any(order[n+1]);
      if (osc_ref.runs_interrupted == interrupted)
        test_fail($sformatf("the change to set point %0d interrupted no run", order[n+1]));
    end
    disable interval_watch;

    for (int f = 0; f < 4; f++) begin
      bank = osc_ref.filter.bank_of(f);
      $display("RESULT lv_upper_fsp_worst_error_taps_fsp%0d %0.2f", f, worst[f]);
      if (visits[f] != 2) test_fail($sformatf("set point %0d visited %0d times", f, visits[f]));
      if (samples[f] < 1000) test_fail($sformatf("set point %0d: only %0d code samples after a load", f, samples[f]));
      if (worst[f] > real'(osc_ref.filter.hysteresis_of(bank) + 1))
        test_fail($sformatf("set point %0d: write DQ byte code %0.2f taps from its own delay change, bound %0d", f,
                            worst[f], osc_ref.filter.hysteresis_of(bank) + 1));
      for (int l = 0; l < meas_lanes(); l++) begin
        moved = lv_pending_code(f, l) - 64;
        if (moved < 2) test_fail($sformatf("set point %0d lane %0d: write DQ byte code moved %0d taps", f, l, moved));
      end
      $display("lv: set point %0d, lane 0 write DQ byte code moved %0d taps", f, lv_pending_code(f, 0) - 64);
    end
    if (osc_interval_checks < 10) test_fail($sformatf("only %0d interval checks", osc_interval_checks));
    lv_check_other_copies("end of test");
    osc_finish('0);
  endtask

  // Commits with the runs of a measurement open, and changes between the two banks' set points, each
  // followed by a jump of the true delay. The first clean count of a set point that a commit invalidated
  // must reload it with no delta, and that of any other set point must send a delta.
  int lv_clean_before;
  int lv_loads_before[4][2];
  int lv_deltas_before[4][2];
  int lv_codes_before[16];

  function automatic void lv_jump(real taps);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.osc_delay[c][r] += taps;
  endfunction

  function automatic void lv_count_snapshot();
    lv_clean_before = osc_ref.clean_measurements;
    lv_loads_before = osc_ref.load_count;
    lv_deltas_before = osc_ref.delta_count;
    for (int l = 0; l < meas_lanes(); l++) lv_codes_before[l] = lv_pending_code(upd_ref.current_fsp, l);
  endfunction

  task automatic lv_check_first_count(bit reload, string what);
    longint start;
    int moved;
    start = cyc;
    while (osc_ref.clean_measurements == lv_clean_before) begin
      if (cyc - start > 100000) test_fail($sformatf("%s: no oscillator measurement within 100000 cycles", what));
      @(posedge clk);
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        if (osc_ref.load_count[c][r] - lv_loads_before[c][r] != int'(reload) ||
            osc_ref.delta_count[c][r] - lv_deltas_before[c][r] != int'(!reload))
          test_fail($sformatf("%s: channel %0d rank %0d first count gives %0d loads and %0d deltas, the test needs %s",
                              what, c, r, osc_ref.load_count[c][r] - lv_loads_before[c][r],
                              osc_ref.delta_count[c][r] - lv_deltas_before[c][r], reload ? "a reload" : "a delta"));
    wait_cycles(osc_land_slack);
    wait_served(40000, what);
    moved = 0;
    for (int l = 0; l < meas_lanes(); l++) begin
      if (osc_code(l) != lv_pending_code(upd_ref.current_fsp, l))
        test_fail($sformatf("%s: lane %0d write DQ byte code %0d at the PHY, reference %0d", what, l, osc_code(l),
                            lv_pending_code(upd_ref.current_fsp, l)));
      if (osc_code(l) != lv_codes_before[l]) moved++;
    end
    $display("lv: %s, set point %0d %s, %0d lanes moved", what, upd_ref.current_fsp, reload ? "reloaded" : "stepped",
             moved);
    if (reload && moved != 0) test_fail($sformatf("%s: a write DQ byte code moved on a reload", what));
    if (!reload && moved == 0) test_fail($sformatf("%s: no write DQ byte code moved on the delta", what));
    osc_wait_used(4, 100000, what);
  endtask

  task automatic lv_commit_jump(int expected, real jump, string what);
    int concerned;
    int carried;
    lv_wait_measurement(100000, what);
    wait_cycles(200);
    if (!lv_run_open()) test_fail($sformatf("%s: no oscillator run open at the commit", what));
    carried = osc_ref.carried_runs;
    lv_count_snapshot();
    lv_commit(concerned);
    if (concerned != expected)
      test_fail($sformatf("%s: the reference reloads set points 0x%0h, the test expects 0x%0h", what, concerned,
                          expected));
    lv_jump(jump);
    lv_check_first_count(concerned[upd_ref.current_fsp], what);
    if (concerned == 0 && osc_ref.carried_runs < carried + osc_pairs())
      test_fail($sformatf("%s: %0d of %0d runs kept over a commit that concerns no set point", what,
                          osc_ref.carried_runs - carried, osc_pairs()));
  endtask

  task automatic lv_visit(int target, bit reload, real jump, string what);
    osc_wait_quiet();
    lv_change_to(target);
    lv_check_interval(what);
    lv_count_snapshot();
    lv_jump(jump);
    lv_check_first_count(reload, what);
  endtask

  task automatic lv_scale_commit();
    int present;
    int low;
    set_watchdog(900000);
    lv_setup('h8000);
    lv_flags[lv_other] = 1'b1;
    osc_coef = 'h6000;
    osc_min = 11;
    osc_max = 12;
    lv_reprogram();
    lv_dram_low_voltage(lv_other, 1.0);
    present = (1 << NF) - 1;
    low = 1 << lv_other;
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none

    // both set points loaded, and a change of set point reloads neither
    osc_wait_used(2, 100000, "first counts");
    lv_visit(lv_other, 1'b1, 0.0, "first visit of the low-voltage set point");
    lv_visit(meas_fsp, 1'b0, 12.0, "back to the nominal set point");

    // a new K of the bank that the current set point does not use
    lv_scale = lv_scale_for(0.9);
    lv_commit_jump(low, 12.0, "new OSC_SCALE_LV, nominal set point current");
    lv_visit(lv_other, 1'b1, 12.0, "low-voltage set point after its new OSC_SCALE_LV");
    lv_count_snapshot();
    lv_jump(-12.0);
    lv_check_first_count(1'b0, "low-voltage set point on its new OSC_SCALE_LV");
    lv_scale_nominal = lv_scale_for(1.2);
    lv_commit_jump(present & ~low, -12.0, "new OSC_SCALE, low-voltage set point current");
    lv_visit(meas_fsp, 1'b1, -12.0, "nominal set point after its new OSC_SCALE");
    lv_count_snapshot();
    lv_jump(12.0);
    lv_check_first_count(1'b0, "nominal set point on its new OSC_SCALE");

    // COEF, HYSTERESIS and RATE_MARK of one bank at a time
    lv_coef = 'hE000;
    lv_hysteresis = 3;
    lv_rate_mark = 32;
    lv_commit_jump(0, -12.0, "new low-voltage filter settings, nominal set point current");
    lv_visit(lv_other, 1'b0, 24.0, "low-voltage set point on its new filter settings");
    osc_coef = 'hC000;
    osc_hysteresis = 3;
    osc_rate_mark = 32;
    lv_commit_jump(0, -12.0, "new nominal filter settings, low-voltage set point current");
    lv_visit(meas_fsp, 1'b0, 12.0, "nominal set point on its new filter settings");

    // tracking enabled again: both exponents restart at MIN and every filter reloads
    lv_wait_measurement(100000, "before tracking is turned off");
    wait_cycles(osc_land_slack);
    osc_wait_quiet();
    wait_served(40000, "before tracking is turned off");
    if (osc_ref.filter.exponent == osc_min || osc_ref.filter.exponent_lv == osc_min)
      test_fail($sformatf("exponents %0d and %0d before tracking is turned off, so a restart at MIN cannot show",
                          osc_ref.filter.exponent, osc_ref.filter.exponent_lv));
    apb_write(`FMP_REG_CTRL, osc_ctrl_value(1'b0, 1'b0));
    osc_ref.disarm();
    wait_cycles(200);
    lv_count_snapshot();
    osc_enable();
    lv_check_interval("tracking enabled again");
    lv_jump(12.0);
    lv_check_first_count(1'b1, "nominal set point after tracking is enabled again");
    lv_visit(lv_other, 1'b1, -12.0, "low-voltage set point after tracking is enabled again");
    lv_visit(meas_fsp, 1'b0, -24.0, "nominal set point tracking again");

    // flags: the low-voltage one cleared, then flags of set points absent from the build
    lv_flags[lv_other] = 1'b0;
    lv_commit_jump(low, 12.0, "low-voltage flag cleared, nominal set point current");
    if (NF < 4) begin
      for (int f = NF; f < 4; f++) lv_flags[f] = 1'b1;
      lv_commit_jump(0, -12.0, "flags of the absent set points set");
      lv_scale = lv_scale_for(0.75);
      lv_commit_jump(0, 12.0, "new OSC_SCALE_LV with only absent set points low-voltage");
    end
    lv_visit(lv_other, 1'b1, -24.0, "former low-voltage set point after its flag was cleared");
    disable interval_watch;
    $display("lv: %0d reloading commits, %0d runs discarded by them", osc_ref.bank_commits, osc_ref.bank_discards);
    lv_check_other_copies("end of test");
    osc_finish('0);
  endtask

  // lanes whose write DQ byte delta the reference predicted since the given counts
  function automatic logic [15:0] lv_lanes_stepped(int deltas[16]);
    logic [15:0] lanes;
    lanes = '0;
    for (int l = 0; l < meas_lanes(); l++) lanes[l] = osc_lane_deltas[l] != deltas[l];
    return lanes;
  endfunction

  // no step in two measurements in a row, and every change at the PHY
  task automatic lv_settle(string what);
    int steps;
    do begin
      steps = osc_ref.steps_total;
      osc_wait_used(2, 100000, what);
    end while (osc_ref.steps_total != steps);
    wait_cycles(osc_land_slack);
    osc_wait_quiet();
    wait_served(40000, what);
  endtask

  // when COMMIT is written against the deltas of a measurement
  localparam int LV_IN_WINDOW = 0;
  localparam int LV_FIRST_LANDED = 1;
  localparam int LV_BEHIND_STREAM = 2;

  int lv_commit_cycle;

  // The ctrlupd whose stream the later deltas of the window meet: in the large build once the first step
  // has landed, while the walk still visits the other pairs, and in the small build 22 cycles after the
  // close, a few cycles before its one pair's steps land.
  localparam int LV_STREAM_DELAY_SMALL = 22;

  task automatic lv_stream_at_step(int deltas[16]);
    logic [31:0] state;
    logic [15:0] lanes;
    longint start;
    start = cyc;
    lanes = lv_lanes_stepped(deltas);
    if (osc_pairs() > 1) begin
      do begin
        apb_read(`FMP_REG_LANE_STATE, state);
        if (cyc - start > 2000) test_fail("no step landed after the window");
      end while ((state[`FMP_LANE_STATE_DIRTY_LSB+:16] & lanes) == 0);
    end else begin
      wait_cycles(LV_STREAM_DELAY_SMALL);
    end
    fork
      ctrl.ctrlupd(ctrl.ctrlupd_min);
    join_none
  endtask

  // A commit of the programmed banks while the deltas of a measurement are on their way. A delta that
  // lands dirties its lane and nothing serves the lanes in between, so every lane the reference stepped
  // must read dirty once COMMIT reads 0.
  task automatic lv_commit_with_deltas(int expected, int timing, real jump, string what);
    logic [31:0] value;
    logic [31:0] state;
    logic [71:0] word;
    logic [15:0] lanes;
    int deltas[16];
    int codes_before[16];
    int codes_after[16];
    int closes;
    int reads;
    int acked;
    int stream_lane;
    int stream_beats;
    int concerned;
    int clean;
    int fsp;
    bit closed;
    bit open_seen;
    longint close_cycle;
    longint start;

    lv_settle(what);
    lv_wait_measurement(100000, what);
    wait_cycles(100);
    if (!lv_run_open()) test_fail($sformatf("%s: no oscillator run open before the measurement", what));
    apb_read(`FMP_REG_LANE_STATE, state);
    if (state[`FMP_LANE_STATE_DIRTY_LSB+:16] != 0)
      test_fail($sformatf("%s: LANE_STATE 0x%08h before the measurement", what, state));
    fsp = upd_ref.current_fsp;
    lv_program();

    // a lane dirty in its RD word, for the ctrlupd after the window to stream
    stream_lane = meas_lanes() - 1;
    if (timing == LV_BEHIND_STREAM)
      code_write(fsp[1:0], stream_lane[3:0], `FMP_GROUP_RD, upd_ref.pending[fsp][stream_lane][`FMP_GROUP_RD]);
    stream_beats = osc_lane_beats[stream_lane];
    acked = ctrl.ctrlupd_acked;

    deltas = osc_lane_deltas;
    for (int l = 0; l < meas_lanes(); l++) codes_before[l] = lv_pending_code(fsp, l);
    closes = osc_windows_closed;
    reads = phy.osc_reads;
    lv_jump(jump);

    start = cyc;
    close_cycle = 0;
    if (timing == LV_FIRST_LANDED) begin
      osc_wait_window_close();
      close_cycle = osc_last_close;
      lanes = lv_lanes_stepped(deltas);
      if (lanes == 0) test_fail($sformatf("%s: the jump of %0.1f taps gave no step", what, jump));
      do begin
        apb_read(`FMP_REG_LANE_STATE, state);
        if (cyc - start > 200000) test_fail($sformatf("%s: no step landed after the window", what));
      end while ((state[`FMP_LANE_STATE_DIRTY_LSB+:16] & lanes) == 0);
      if ((state[`FMP_LANE_STATE_DIRTY_LSB+:16] & lanes) == lanes)
        test_fail($sformatf("%s: every step had landed at the first LANE_STATE read (0x%08h)", what, state));
    end else begin
      while (phy.osc_reads < reads + osc_pairs()) begin
        if (cyc - start > 200000) test_fail($sformatf("%s: no oscillator read-back", what));
        @(posedge clk);
      end
    end
    apb_write(`FMP_REG_COMMIT, 32'h1);
    if (timing != LV_FIRST_LANDED && osc_windows_closed != closes)
      test_fail($sformatf("%s: the window closed before COMMIT was written", what));
    if (timing == LV_BEHIND_STREAM) begin
      osc_wait_window_close();
      close_cycle = osc_last_close;
      lv_stream_at_step(deltas);
    end

    // COMMIT and LANE_STATE in turn until the commit has taken place
    open_seen = 1'b0;
    forever begin
      apb_read(`FMP_REG_COMMIT, value);
      closed = osc_windows_closed != closes;
      if (closed && close_cycle == 0) close_cycle = osc_last_close;
      if (!value[0]) break;
      if (closed) begin
        lanes = lv_lanes_stepped(deltas);
        apb_read(`FMP_REG_LANE_STATE, state);
        if ((state[`FMP_LANE_STATE_DIRTY_LSB+:16] & lanes) != lanes) open_seen = 1'b1;
      end
      if (cyc - start > 20000) test_fail($sformatf("%s: COMMIT still 1 after %0d cycles", what, cyc - start));
    end
    lv_commit_cycle = int'(cyc);
    if (!closed) test_fail($sformatf("%s: the commit took place before the measurement window closed", what));
    apb_read(`FMP_REG_LANE_STATE, state);
    lanes = lv_lanes_stepped(deltas);
    if (lanes == 0) test_fail($sformatf("%s: the jump of %0.1f taps gave no step", what, jump));
    if (timing == LV_BEHIND_STREAM) begin
      if (ctrl.ctrlupd_acked == acked || osc_lane_beats[stream_lane] == stream_beats)
        test_fail($sformatf("%s: the ctrlupd at the close was not acknowledged or streamed no beat", what));
      if (dfi_ctrlupd_ack) test_fail($sformatf("%s: COMMIT read 0 inside the ctrlupd window", what));
    end else begin
      if ((state[`FMP_LANE_STATE_DIRTY_LSB+:16] & lanes) != lanes)
        test_fail($sformatf("%s: COMMIT read 0 with the steps of lanes 0x%04h not landed (LANE_STATE 0x%08h)", what,
                            lanes & ~state[`FMP_LANE_STATE_DIRTY_LSB+:16], state));
      if (!open_seen) test_fail($sformatf("%s: every step had landed before COMMIT could be read", what));
    end
    limits_settled();
    concerned = lv_settings_to_models();
    if (concerned != expected)
      test_fail($sformatf("%s: the reference reloads set points 0x%0h, the test expects 0x%0h", what, concerned,
                          expected));
    lv_check_interval(what);

    // each step once in the pending copy, before the next measurement can add to it
    clean = osc_ref.clean_measurements;
    for (int l = 0; l < meas_lanes(); l++) begin
      codes_after[l] = lv_pending_code(fsp, l);
      if (lanes[l] == (codes_after[l] == codes_before[l]))
        test_fail($sformatf("%s: lane %0d predicted %s but its code goes from %0d to %0d", what, l,
                            lanes[l] ? "a step" : "no step", codes_before[l], codes_after[l]));
      code_read(fsp[1:0], l[3:0], `FMP_GROUP_BYTE, 1'b0, word);
      if (int'(word[8*`FMP_BYTE_WDQ+:8]) != codes_after[l])
        test_fail($sformatf("%s: lane %0d write DQ byte pending code %0d after the commit, reference %0d", what, l,
                            word[8*`FMP_BYTE_WDQ+:8], codes_after[l]));
    end
    if (osc_ref.clean_measurements != clean)
      test_fail($sformatf("%s: a measurement ran before the pending copy was read", what));
    $display("lv: %s, COMMIT read 0 %0d cycles after the measurement window, lanes 0x%04h stepped by %0d, set points 0x%0h reloaded",
             what, lv_commit_cycle - close_cycle, lanes, codes_after[0] - codes_before[0], concerned);
  endtask

  task automatic lv_commit_delta_open();
    int steps;
    int codes[16];
    int carried;
    set_watchdog(900000);
    lv_setup('h2000);

    // A fixed interval of 2^11, so that the measurement comes before the code window that the age of a
    // lane dirtied after the previous one would raise.
    osc_min = 11;
    osc_max = 11;
    lv_reprogram();
    osc_enable();
    osc_wait_used(2, 100000, "first counts");

    // filter settings alone: the runs stay open and the next step uses the new COEF
    osc_coef = 'h8000;
    osc_hysteresis = 3;
    osc_rate_mark = 32;
    lv_coef = 'h8000;
    lv_hysteresis = 3;
    lv_rate_mark = 32;
    lv_commit_with_deltas(0, NC > 1 ? LV_FIRST_LANDED : LV_IN_WINDOW, 24.0, "new filter settings in both banks");
    carried = osc_ref.carried_runs;
    lv_count_snapshot();
    lv_check_first_count(1'b0, "first count after the new filter settings");
    if (osc_ref.carried_runs < carried + osc_pairs())
      test_fail($sformatf("%0d of %0d runs kept over the new filter settings", osc_ref.carried_runs - carried,
                          osc_pairs()));

    // the flag of the current set point: a reload from fresh runs, and no step after it
    lv_flags[meas_fsp] = 1'b1;
    lv_commit_with_deltas(1 << meas_fsp, LV_IN_WINDOW, -24.0, "flag of the current set point set");
    steps = osc_ref.steps_total;
    lv_count_snapshot();
    lv_check_first_count(1'b1, "first count after the flag");
    for (int l = 0; l < meas_lanes(); l++) codes[l] = osc_code(l);
    osc_wait_used(3, 100000, "after the flag");
    if (osc_ref.steps_total != steps) test_fail("the reference predicts steps after the reload with no drift");
    for (int l = 0; l < meas_lanes(); l++)
      if (osc_code(l) != codes[l])
        test_fail($sformatf("lane %0d write DQ byte code moved from %0d to %0d after the reload", l, codes[l],
                            osc_code(l)));

    // a new K of the bank in use, with the deltas behind the stream of a ctrlupd window
    lv_scale = lv_scale_for(0.9);
    lv_commit_with_deltas(1 << meas_fsp, LV_BEHIND_STREAM, 24.0, "new OSC_SCALE_LV behind a ctrlupd stream");
    steps = osc_ref.steps_total;
    lv_count_snapshot();
    lv_check_first_count(1'b1, "first count after the new OSC_SCALE_LV");
    if (osc_ref.steps_total != steps) test_fail("the reference predicts steps after the reload with no drift");
    $display("lv: %0d reloading commits, %0d runs discarded by them", osc_ref.bank_commits, osc_ref.bank_discards);
    osc_finish('0);
  endtask

  // per channel and rank, the first clean count after lv_count_snapshot loads the pairs in reload and steps
  // every other pair
  task automatic lv_check_first_pairs(logic [7:0] reload, string what);
    longint start;
    int pair;
    start = cyc;
    while (osc_ref.clean_measurements == lv_clean_before) begin
      if (cyc - start > 100000) test_fail($sformatf("%s: no oscillator measurement within 100000 cycles", what));
      @(posedge clk);
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        pair = c * NR + r;
        if (osc_ref.load_count[c][r] - lv_loads_before[c][r] != int'(reload[pair]) ||
            osc_ref.delta_count[c][r] - lv_deltas_before[c][r] != int'(!reload[pair]))
          test_fail($sformatf("%s: channel %0d rank %0d first count gives %0d loads and %0d deltas, the test needs %s",
                              what, c, r, osc_ref.load_count[c][r] - lv_loads_before[c][r],
                              osc_ref.delta_count[c][r] - lv_deltas_before[c][r], reload[pair] ? "a reload" : "a delta"));
      end
    wait_cycles(osc_land_slack);
    wait_served(40000, what);
    for (int l = 0; l < meas_lanes(); l++) begin
      if (osc_code(l) != lv_pending_code(upd_ref.current_fsp, l))
        test_fail($sformatf("%s: lane %0d write DQ byte code %0d at the PHY, reference %0d", what, l, osc_code(l),
                            lv_pending_code(upd_ref.current_fsp, l)));
      if (reload[l/2] && osc_code(l) != lv_codes_before[l])
        test_fail($sformatf("%s: lane %0d write DQ byte code moved on its reload", what, l));
      if (!reload[l/2] && osc_code(l) == lv_codes_before[l])
        test_fail($sformatf("%s: lane %0d write DQ byte code did not move on its delta", what, l));
    end
    $display("lv: %s, set point %0d, pairs 0x%02h reloaded, the others stepped", what, upd_ref.current_fsp, reload);
    osc_wait_used(2, 100000, what);
  endtask

  // a whole word of a lane of the set point that is not current, with its write DQ byte code moved
  task automatic lv_write_other(int fsp, int lane, int group, string what);
    logic [71:0] word;
    int code;
    osc_wait_window_close();
    osc_wait_quiet();
    word = upd_ref.pending[fsp][lane][group];
    if (group == `FMP_GROUP_BYTE) begin
      code = int'(word[8*`FMP_BYTE_WDQ+:8]) + 5;
      word[8*`FMP_BYTE_WDQ+:8] = code[7:0];
    end
    code_write(fsp[1:0], lane[3:0], group[1:0], word);
    $display("lv: %s, set point %0d lane %0d group %0d written with set point %0d current", what, fsp, lane, group,
             upd_ref.current_fsp);
  endtask

  task automatic lv_write_reload_other();
    logic [31:0] value;
    int pair;
    int lane;
    set_watchdog(900000);
    lv_setup('h4000);
    lv_flags[lv_other] = 1'b1;
    osc_coef = 'h4000;
    osc_min = 11;
    osc_max = 12;
    lv_reprogram();
    lv_dram_low_voltage(lv_other, 1.0);
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none
    apb_write(`FMP_REG_IND_MASK, `FMP_IND_MASK_RW_MASK);
    apb_read(`FMP_REG_IND_MASK, value);
    if (value != `FMP_IND_MASK_RW_MASK) test_fail($sformatf("IND_MASK reads 0x%08h", value));

    // both set points loaded, each stepping on a jump
    osc_wait_used(2, 100000, "first counts");
    lv_visit(lv_other, 1'b1, 0.0, "first visit of the low-voltage set point");
    lv_visit(meas_fsp, 1'b0, 16.0, "back to the nominal set point");

    // a BYTE word of the low-voltage set point: that pair reloads in both set points, the others step
    pair = osc_pairs() > 1 ? osc_pairs() - 2 : 0;
    lane = 2 * pair + 1;
    lv_write_other(lv_other, lane, `FMP_GROUP_BYTE, "BYTE word of the low-voltage set point");
    lv_count_snapshot();
    lv_jump(16.0);
    lv_check_first_pairs(8'h1 << pair, "nominal set point after the BYTE write");
    osc_wait_quiet();
    lv_change_to(lv_other);
    lv_check_interval("change to the low-voltage set point after the BYTE write");
    lv_count_snapshot();
    lv_jump(16.0);
    lv_check_first_pairs(8'h1 << pair, "low-voltage set point after its BYTE write");

    // a WR word, of another pair in the large build
    lv_visit(meas_fsp, 1'b0, 16.0, "nominal set point before the WR write");
    pair = 0;
    lane = 0;
    lv_write_other(lv_other, lane, `FMP_GROUP_WR, "WR word of the low-voltage set point");
    lv_count_snapshot();
    lv_jump(16.0);
    lv_check_first_pairs(8'h1 << pair, "nominal set point after the WR write");
    osc_wait_quiet();
    lv_change_to(lv_other);
    lv_check_interval("change to the low-voltage set point after the WR write");
    lv_count_snapshot();
    lv_jump(16.0);
    lv_check_first_pairs(8'h1 << pair, "low-voltage set point after its WR write");
    disable interval_watch;
    lv_check_other_copies("end of test");
    osc_finish('0);
  endtask

  // A commit that invalidates the current set point while lanes stand marked at their limits. The load
  // that follows clears the marks, so each marked lane is sent one more step toward its limit, which is
  // applied as zero and marks it again.
  task automatic lv_marks_commit(logic [15:0] lanes, string what);
    int clamps[16];
    int loads[4][2];
    int clean;
    int concerned;
    osc_wait_window_close();
    osc_wait_quiet();
    clamps = osc_sat_predicted;
    loads = osc_ref.load_count;
    lv_commit(concerned);
    if (!concerned[upd_ref.current_fsp])
      test_fail($sformatf("%s: the reference reloads set points 0x%0h, not the current one", what, concerned));
    clean = osc_ref.clean_measurements;
    while (osc_ref.clean_measurements == clean) @(posedge clk);
    for (int l = 0; l < meas_lanes(); l++) begin
      if (!lanes[l]) continue;
      if (osc_ref.load_count[l / (2 * NR)][(l / 2) % NR] != loads[l / (2 * NR)][(l / 2) % NR] + 1)
        test_fail($sformatf("%s: the pair of lane %0d did not reload at the first count", what, l));
      if (osc_ref.mark_of(l) != 0) test_fail($sformatf("%s: the reference keeps lane %0d marked after the reload", what, l));
    end
    osc_limit_hold(lanes, 10000);
    for (int l = 0; l < meas_lanes(); l++)
      if (lanes[l] && osc_sat_predicted[l] != clamps[l] + 1)
        test_fail($sformatf("%s: lane %0d: %0d clamps predicted after the commit, expected one", what, l,
                            osc_sat_predicted[l] - clamps[l]));
    $display("lv: %s, every marked lane clamped once more and marked again", what);
  endtask

  task automatic lv_commit_clears_marks();
    logic [71:0] word;
    logic [31:0] sat;
    logic [15:0] lanes;
    int low_pair;
    int released;
    int clamps[16];
    longint start;
    bit away;
    set_watchdog(1200000);
    lv_setup('h2000);
    osc_min = 11;
    osc_max = 12;
    lv_reprogram();

    // channel 0 rank 0 starts near 255, the last pair of the large build near 0
    low_pair = osc_pairs() - 1;
    lanes = 16'h0003;
    if (low_pair > 0) lanes |= 16'h0003 << (2 * low_pair);
    for (int l = 0; l < meas_lanes(); l++) begin
      if (!lanes[l]) continue;
      word = upd_ref.pending[meas_fsp][l][`FMP_GROUP_BYTE];
      word[8*`FMP_BYTE_WDQ+:8] = l / 2 == 0 ? 8'd250 : 8'd5;
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, word);
    end
    wait_served(20000, "byte codes");
    phy.osc_delay_ramp[0][0] = 1.0 / 4096.0;
    if (low_pair > 0) begin
      phy.osc_delay[low_pair / NR][low_pair % NR] = 100.0;
      phy.osc_delay_ramp[low_pair / NR][low_pair % NR] = -1.0 / 4096.0;
    end
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none

    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_SATURATION, 32'h1 << `FMP_ERR_SATURATION, 300000,
                  "ERR_STATUS.SATURATION");
    osc_limit_hold(lanes, 10000);

    // the flag of the current set point, then a new K of the bank it now uses
    lv_flags[meas_fsp] = 1'b1;
    lv_marks_commit(lanes, "flag of the current set point set");
    lv_scale = lv_scale_for(0.9);
    lv_marks_commit(lanes, "new OSC_SCALE_LV, current set point low-voltage");

    // the drift turns: the first step away is applied and releases the mark
    clamps = osc_sat_predicted;
    released = osc_ref.marks_released;
    osc_set_ramp(0, 0, -1.0 / 4096.0);
    if (low_pair > 0) osc_set_ramp(low_pair / NR, low_pair % NR, 1.0 / 4096.0);
    start = cyc;
    do begin
      wait_cycles(1000);
      away = 1'b1;
      for (int l = 0; l < meas_lanes(); l++)
        if (lanes[l] && (osc_ref.mark_of(l) != 0 || osc_code(l) == 0 || osc_code(l) == 255)) away = 1'b0;
      if (cyc - start > 200000) test_fail("the marked lanes did not leave their limits after the turn");
    end while (!away);
    $display("lv: every marked lane left its limit %0d cycles after the turn, %0d marks released", cyc - start,
             osc_ref.marks_released - released);
    if (osc_ref.marks_released - released < $countones(lanes))
      test_fail($sformatf("%0d marks released for %0d marked lanes", osc_ref.marks_released - released,
                          $countones(lanes)));
    for (int l = 0; l < meas_lanes(); l++) begin
      if (osc_sat_predicted[l] != clamps[l])
        test_fail($sformatf("lane %0d: %0d clamps predicted after the turn", l, osc_sat_predicted[l] - clamps[l]));
      apb_read(`FMP_REG_SAT_LANE + 4 * l, sat);
      if (sat != 0) test_fail($sformatf("SAT_LANE%0d 0x%08h after the turn", l, sat));
    end
    disable interval_watch;
    osc_finish(32'h1 << `FMP_ERR_SATURATION);
  endtask

  task automatic run_lv_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "lv_freq_banks": lv_freq_banks();
      "lv_commit_no_drift": lv_commit_no_drift();
      "lv_idle_bank_switch": lv_idle_bank_switch();
      "lv_reset_mid_meas": lv_reset_mid_meas();
      "lv_upper_fsp": lv_upper_fsp();
      "lv_scale_commit": lv_scale_commit();
      "lv_commit_delta_open": lv_commit_delta_open();
      "lv_write_reload_other": lv_write_reload_other();
      "lv_commit_clears_marks": lv_commit_clears_marks();
      default: found = 1'b0;
    endcase
  endtask
