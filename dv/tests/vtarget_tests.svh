  // ramp of every vertical center, and sampling as in the read-center accuracy test
  localparam real VTARGET_RAMP = 1.0 / 32768.0;
  localparam int VTARGET_SAMPLE_PERIOD = 61;

  // declared lengths plus the injector's overhead of seven cycles per sequence, and the overhead of three
  // for each oscillator sequence as in the oscillator need
  localparam int VTARGET_SEQ_OVERHEAD = 7;
  localparam int VTARGET_OSC_OVERHEAD = 3;

  // BYTE code 5 as the code bus delivered it
  int vtarget_code[16];
  bit vtarget_code_known[16];
  int vtarget_vref_moves = 0;

  // commands of each kind in the open window, to find a window that ran only part of a due point
  bit vtarget_window_prev = 1'b0;
  int vtarget_window_reads;
  int vtarget_window_osc;
  int vtarget_window_vertical;
  int vtarget_window_exponent[3];
  int vtarget_measure_windows = 0;
  int vtarget_partial_windows = 0;
  bit vtarget_partial_check = 1'b0;

  // VREF clock enable low while low power owns the interface, counted as the low-power tests count the others
`ifdef FMP_GATE_LEVEL
  wire vtarget_vref_enable = 1'bx;
`else
  wire vtarget_vref_enable = dut.u_vref_clock_gate.enable;
`endif
  longint vtarget_vref_low = 0;

  initial
    for (int l = 0; l < 16; l++) begin
      vtarget_code[l] = 0;
      vtarget_code_known[l] = 1'b0;
    end

  always @(posedge clk) begin : vtarget_monitor
    int lane;
    int code;
    int kinds;
    bit ran[3];
    bit partial;
    bit open;
    if (!rst_n) begin
      vtarget_window_prev <= 1'b0;
    end else begin
      if ((lp_owner ? (dfi_lp_ctrl_req || dfi_lp_ctrl_ack || dfi_lp_data_req || dfi_lp_data_ack) :
                      (dfi_lp_ctrl_ack || dfi_lp_data_ack)) && !vtarget_vref_enable)
        vtarget_vref_low++;

      if (m_code_valid && m_code_group == `FMP_GROUP_BYTE) begin
        lane = (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
        code = int'(m_code_data[8*`FMP_BYTE_RD_VREF+:8]);
        if (vtarget_code_known[lane] && code != vtarget_code[lane]) vtarget_vref_moves++;
        vtarget_code[lane] = code;
        vtarget_code_known[lane] = 1'b1;
      end

      open = (dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack) ||
             (dfi_ctrlupd_req && dfi_ctrlupd_ack);
      // The intervals in use at the window's due point, from the references. Every tracker whose
      // exponent is at most that of one that ran was due with it, so it must have run too.
      if (open && !vtarget_window_prev) begin
        vtarget_window_reads = phy.reads - phy.vertical_reads;
        vtarget_window_osc = phy.osc_starts + phy.osc_reads;
        vtarget_window_vertical = phy.vertical_reads;
        vtarget_window_exponent = '{rdc_ref != null ? rdc_ref.exponent : 0, osc_ref != null ? osc_ref.exponent : 0,
                                    vref_ref != null ? vref_ref.exponent : 0};
      end
      if (!open && vtarget_window_prev) begin
        ran = '{phy.reads - phy.vertical_reads != vtarget_window_reads, phy.osc_starts + phy.osc_reads != vtarget_window_osc,
                phy.vertical_reads != vtarget_window_vertical};
        kinds = 0;
        partial = 1'b0;
        for (int k = 0; k < 3; k++) begin
          if (ran[k]) kinds++;
          for (int j = 0; j < 3; j++)
            if (ran[k] && !ran[j] && vtarget_window_exponent[j] <= vtarget_window_exponent[k]) partial = 1'b1;
        end
        if (kinds > 0) vtarget_measure_windows++;
        if (vtarget_partial_check && partial) begin
          vtarget_partial_windows++;
          $display("vtarget: window closing at %0d ran read-center %0b, oscillator %0b, VREF %0b at exponents %0d, %0d, %0d",
                   cyc, ran[0], ran[1], ran[2], vtarget_window_exponent[0], vtarget_window_exponent[1],
                   vtarget_window_exponent[2]);
        end
      end
      vtarget_window_prev <= open;
    end
  end

  // last cycle with a window or a PHY request, taken after the posedge processes of the cycle
  longint vtarget_busy_cycle = 0;

  always @(negedge clk)
    if (osc_window_now() || dfi_phyupd_req || dfi_phymstr_req) vtarget_busy_cycle = cyc;

  // Tracking is turned off only once the window of the last measurement lies the oscillator's landing
  // slack behind, so the steps of all three trackers have been offered. The wait in osc_finish reads the
  // close of that window in the cycle its monitor writes it, which the simulators order differently.
  task automatic vtarget_quiet();
    do @(posedge clk);
    while (cyc - vtarget_busy_cycle <= longint'(osc_land_slack) + 2);
  endtask

  // declared need of each measurement of both ranks
  function automatic int vtarget_rdc_need();
    return NR * (meas_slot_length + VTARGET_SEQ_OVERHEAD);
  endfunction

  function automatic int vtarget_osc_need();
    return NR * (OSC_START_LENGTH + VTARGET_OSC_OVERHEAD + OSC_READ_LENGTH + VTARGET_OSC_OVERHEAD);
  endfunction

  function automatic int vtarget_vref_need();
    return NR * (VREF_SLOT_LENGTH + VTARGET_SEQ_OVERHEAD);
  endfunction

  // true vertical centers up to 0.4 codes off the boot VREF, where the model's default eye is centered
  task automatic vtarget_spread_eye();
    phy.set_vertical_ramp(0.0);
    for (int l = 0; l < NL; l++)
      phy.set_vertical(l, real'(VREF_START) + 0.2 * real'((3 * l) % 5 - 2), phy.vertical_height[l]);
  endtask

  // the block up with all three trackers' firmware; tracking starts with osc_enable(1'b1)
  task automatic vtarget_setup(bit spread = 1'b0);
    if (spread) vtarget_spread_eye();
    osc_setup();
    vref_firmware();
  endtask

  task automatic vtarget_wait_intervals(int limit);
    logic [31:0] status;
    logic [31:0] vref_status;
    longint start;
    start = cyc;
    forever begin
      apb_read(`FMP_REG_STATUS, status);
      apb_read(`FMP_REG_VREF_STATUS, vref_status);
      if (status[`FMP_STATUS_RDC_INTERVAL_LSB+:5] == 5'd17 &&
          int'(status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W]) == osc_max &&
          vref_status[`FMP_VREF_STATUS_INTERVAL_LSB+:`FMP_VREF_STATUS_INTERVAL_W] == `FMP_VREF_INTERVAL_MAX_RESET)
        break;
      if (cyc - start > limit)
        test_fail($sformatf("intervals did not back off: STATUS 0x%08h, VREF_STATUS 0x%08h", status, vref_status));
      wait_cycles(4096);
    end
    $display("vtarget: every interval at its maximum after %0d cycles", cyc - start);
  endtask

  // windows at the ports against WIN_COUNT over a span, and the rate against the idle target
  task automatic vtarget_count_windows(int span, string name);
    logic [31:0] count;
    int events;
    int measured;
    real rate;
    apb_write(`FMP_REG_WIN_COUNT, 32'h0);
    events = meas_win_events;
    measured = vtarget_measure_windows;
    vtarget_partial_check = 1'b1;
    wait_cycles(span);
    vtarget_partial_check = 1'b0;
    events = meas_win_events - events;
    measured = vtarget_measure_windows - measured;
    apb_read(`FMP_REG_WIN_COUNT, count);
    rate = real'(events) * 65536.0 / real'(span);
    $display("RESULT %s %0.2f", name, rate);
    $display("vtarget: %0d windows in %0d cycles, %0d with measurements, WIN_COUNT %0d, %0d VREF code moves", events,
             span, measured, count, vtarget_vref_moves);
    if (count > events + 1 || count + 1 < events)
      test_fail($sformatf("WIN_COUNT %0d against %0d windows at the ports", count, events));
    if (measured == 0) test_fail("no measurement in the span");
    if (vtarget_partial_windows > 0)
      test_fail($sformatf("%0d windows ran part of a due point", vtarget_partial_windows));
    if (rate > 1.0) test_fail($sformatf("%0.2f windows per 65,536 cycles at idle", rate));
  endtask

  // tests

  task automatic vtarget_accuracy();
    int cycles;
    real percent;
    logic [31:0] vref_status;
    cycles = meas_plusarg_cycles(786432);
    set_watchdog(cycles + 200000);
    vtarget_setup(1'b1);
    osc_enable(1'b1);
    phy.set_vertical_ramp(VTARGET_RAMP);
    phy.vertical_accuracy_period = VTARGET_SAMPLE_PERIOD;
    phy.accuracy_clear();
    wait_cycles(cycles);
    percent = phy.vertical_accuracy_samples > 0 ?
        100.0 * real'(phy.vertical_accuracy_within) / real'(phy.vertical_accuracy_samples) : 0.0;
    $display("RESULT vref_accuracy %0.2f", percent);
    apb_read(`FMP_REG_VREF_STATUS, vref_status);
    $display("vtarget: %0d samples, worst error %0.2f codes, %0d VREF code moves, %0d vertical reads, VREF_STATUS 0x%08h",
             phy.vertical_accuracy_samples, phy.vertical_accuracy_worst, vtarget_vref_moves, phy.vertical_reads,
             vref_status);
    if (vtarget_vref_moves == 0) test_fail("the ramp moved no read VREF");
    if (percent < 99.0) test_fail($sformatf("read VREF accuracy %0.2f%% below 99%%", percent));
    phy.vertical_accuracy_period = 0;
    vtarget_quiet();
    osc_finish('0);
  endtask

  task automatic vtarget_idle();
    set_watchdog(meas_plusarg_cycles(1400000) + 1000000);
    vtarget_setup($test$plusargs("VREF_SPREAD"));
    osc_max = 17;
    osc_reprogram();
    phy.osc_sigma = 4.0;
    osc_enable(1'b1);
    vtarget_wait_intervals(meas_plusarg_cycles(1400000));
    vtarget_count_windows(8 * 65536, "vref_idle_windows_per_65536");
    if (osc_ref.clean_measurements < 4) test_fail("too few oscillator measurements");
    vtarget_quiet();
    osc_finish('0);
  endtask

  // ctrlupd windows that hold the two largest measurements of a due point but not all three, with every
  // interval fixed at 2^17
  task automatic vtarget_idle_ctrlupd_two();
    int pair;
    int three;
    int ctrlupd_max;
    int span;
    set_watchdog(12 * 65536 + 400000);
    lp_map_reset();
    vtarget_setup();
    pair = larger(vtarget_rdc_need() + vtarget_vref_need(), vtarget_osc_need() + vtarget_vref_need());
    three = vtarget_rdc_need() + vtarget_osc_need() + vtarget_vref_need();
    ctrlupd_max = pair + (three - pair) / 2 + 8;
    $display("vtarget: measurement needs %0d, %0d and %0d cycles, T_CTRLUPD.MAX %0d", vtarget_rdc_need(),
             vtarget_osc_need(), vtarget_vref_need(), ctrlupd_max);
    if (ctrlupd_max - 8 < pair || ctrlupd_max >= three) test_fail("no ctrlupd limit fits two measurements only");
    lp_config(8, ctrlupd_max, 8, 32);
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(17));
    apb_write(`FMP_REG_VREF_INTERVAL, vref_interval_word(17, 17, NL == 2 ? VREF_HIGH_MARK_SMALL :
                                                                               `FMP_VREF_INTERVAL_HIGH_MARK_RESET));
    meas_commit();
    rdc_ref.int_min = 17;
    rdc_ref.int_max = 17;
    osc_min = 17;
    osc_max = 17;
    osc_reprogram();
    phy.osc_sigma = 4.0;
    osc_enable(1'b1);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, 17, 17, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    ctrl.background_gap_min = 50;
    ctrl.background_gap_max = 1500;
    ctrl.background_ctrlupd = 1'b1;
    wait_cycles(20000);
    span = 8 * 65536;
    vtarget_count_windows(span, "vref_idle_ctrlupd_two_windows_per_65536");
    ctrl.background_ctrlupd = 1'b0;
    $display("vtarget: %0d ctrlupd requests, %0d acknowledged", ctrl.ctrlupd_requests, ctrl.ctrlupd_acked);
    if (ctrl.ctrlupd_requests < span / 1500) test_fail("too few ctrlupd requests");
    vtarget_quiet();
    osc_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  task automatic vtarget_cg_selfref();
    logic [31:0] lp_cycles;
    logic [31:0] low[4];
    longint own[5];
    real percent[4];
    string names[4] = '{"rdc", "osc", "seq", "vref"};
    set_watchdog(400000);
    lp_map_reset();
    vtarget_setup();
    lp_config(8, 128, 8, 32);
    osc_enable(1'b1);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, rdc_ref.int_min < osc_min ? rdc_ref.int_min : osc_min,
                    rdc_ref.int_max < osc_max ? rdc_ref.int_max : osc_max, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    meas_wait_clean(1, 200000);
    meas_wait_window_end();
    wait_cycles(16);
    lp_wait_idle(20000, "before self-refresh");
    if (phy.vertical_reads == 0) test_fail("no VREF measurement before self-refresh");
    apb_write(`FMP_REG_LP_CYCLES, 0);
    apb_write(`FMP_REG_RDC_CG_LOW, 0);
    apb_write(`FMP_REG_OSC_CG_LOW, 0);
    apb_write(`FMP_REG_SEQ_CG_LOW, 0);
    apb_write(`FMP_REG_VREF_CG_LOW, 0);
    own = '{lp_own_cycles, lp_rdc_low, lp_osc_low, lp_seq_low, vtarget_vref_low};
    lp_enter(1'b1, 1'b1, 4'd2, 60000);
    own = '{lp_own_cycles - own[0], lp_rdc_low - own[1], lp_osc_low - own[2], lp_seq_low - own[3],
            vtarget_vref_low - own[4]};
    apb_read(`FMP_REG_LP_CYCLES, lp_cycles);
    apb_read(`FMP_REG_RDC_CG_LOW, low[0]);
    apb_read(`FMP_REG_OSC_CG_LOW, low[1]);
    apb_read(`FMP_REG_SEQ_CG_LOW, low[2]);
    apb_read(`FMP_REG_VREF_CG_LOW, low[3]);

    $display("vtarget: LP_CYCLES %0d, counted %0d", lp_cycles, own[0]);
    if (lp_cycles > own[0] + 2 || lp_cycles + 2 < own[0])
      test_fail($sformatf("LP_CYCLES %0d against %0d low-power cycles at the ports", lp_cycles, own[0]));
    for (int i = 0; i < 4; i++) begin
      percent[i] = own[0] > 0 ? 100.0 * real'(own[i+1]) / real'(own[0]) : 0.0;
      $display("RESULT vref_cg_low_%s_percent %0.2f", names[i], percent[i]);
      $display("vtarget: %s enable low %0d cycles counted, %0d in the register", names[i], own[i+1], low[i]);
      if (low[i] > own[i+1] + 2 || low[i] + 2 < own[i+1])
        test_fail($sformatf("%s enable low %0d cycles by the register, %0d counted", names[i], low[i], own[i+1]));
      if (percent[i] < 95.0) test_fail($sformatf("%s enable low in %0.2f%% of the residency", names[i], percent[i]));
    end
    vtarget_quiet();
    osc_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // code batches of every lane under WR writes and all three trackers stepping, as in meas_r12
  task automatic vtarget_window_len();
    int cycles;
    int code_window;
    cycles = meas_plusarg_cycles(200000);
    set_watchdog(cycles + 150000);
    vtarget_setup();
    osc_enable(1'b1);
    phy.ramp = 1.0 / 8192.0;
    for (int c = 0; c < NC; c++) phy.ramp_scale[c] = 1.0 + 0.1 * real'(c);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) osc_set_ramp(c, r, ((c + r) % 2 ? -1.0 : 1.0) / 8192.0);
    phy.set_vertical_ramp(1.0 / 8192.0);
    for (int l = 0; l < NL; l++) phy.vertical_ramp_scale[l] = 1.0 - 0.04 * real'(l);
    fork
      begin : writer
        meas_background_writes(20, 200);
      end
    join_none
    wait_cycles(cycles);
    meas_stop_writer();
    code_window = phyupd_window_max[cfg_code_type];
    $display("RESULT vref_max_code_window %0d", code_window);
    $display("vtarget: largest batch %0d lanes, %0d VREF code moves, %0d read-center steps applied",
             upd_ref.max_lanes_per_window, vtarget_vref_moves, rdc_ref.applied_total);
    if (code_window == 0) test_fail("no code-batch window");
    if (upd_ref.max_lanes_per_window < NL) test_fail("no window served every lane");
    if (vtarget_vref_moves == 0) test_fail("no read VREF step");
    if (code_window > 64) test_fail($sformatf("code-batch window of %0d cycles", code_window));
    vtarget_quiet();
    osc_finish('0);
  endtask

  // the random latency test of the release with read VREF tracking beside the other two trackers
  task automatic vtarget_latency_random();
    vtarget_spread_eye();
    vref_firmware();
    phy.set_vertical_ramp(VTARGET_RAMP);
    rel_latency_random();
    $display("RESULT vref_worst_update_latency_random %0d", upd_ref.worst_latency);
    $display("vtarget: %0d VREF code moves, %0d vertical reads", vtarget_vref_moves, phy.vertical_reads);
    if (phy.vertical_reads == 0) test_fail("no VREF measurement");
    if (vtarget_vref_moves == 0) test_fail("no read VREF step");
  endtask

  // the vertical flag came only with a read command of the VREF_TRACK firmware
  task automatic vtarget_check_vertical();
    if (phy.vertical_without_valid > 0)
      test_fail($sformatf("m_cmd_vertical high without m_cmd_valid in %0d cycles", phy.vertical_without_valid));
    if (phy.vertical_not_read > 0) test_fail($sformatf("%0d commands other than reads flagged vertical", phy.vertical_not_read));
  endtask

  task automatic run_vtarget_test(input string name, output bit found);
    found = 1'b1;
    lp_ref = new(upd_ref);
    lp_ref.trace = trace;
    traffic_stop = 1'b0;
    case (name)
      "vref_accuracy": vtarget_accuracy();
      "vref_idle": vtarget_idle();
      "vref_idle_ctrlupd_two": vtarget_idle_ctrlupd_two();
      "vref_cg_selfref": vtarget_cg_selfref();
      "vref_window_len": vtarget_window_len();
      "vref_latency_random": vtarget_latency_random();
      default: found = 1'b0;
    endcase
    if (found) vtarget_check_vertical();
  endtask
