  // oscillator interval of the random latency test, fixed so that a retrain can be placed between due points
  localparam int REL_OSC_EXPONENT = 14;
  localparam int REL_PHASE_CYCLES = 30000;
  localparam int REL_DELTA_SLACK = 64;

  // beats of the update path while a retrain runs: the batch of the training window reaches the update
  // reference, the sweep and the restore do not
  bit rel_filter_on = 1'b0;
  bit rel_train_window = 1'b0;
  bit rel_train_commands = 1'b0;
  bit rel_beat_taken = 1'b0;
  longint rel_beat_cycle;
  int rel_beat_channel;
  int rel_beat_rank;
  int rel_beat_byte;
  int rel_beat_group;
  logic [71:0] rel_beat_data;
  int rel_sweep_beats = 0;
  longint rel_window_cycle = -1;
  longint rel_window_end = -1;

  always @(posedge clk) begin : rel_beat_capture
    rel_beat_taken = 1'b0;
    if (!rst_n) begin
      rel_train_window = 1'b0;
      rel_train_commands = 1'b0;
    end else if (rel_filter_on) begin
      if (train_active && dfi_phymstr_req && dfi_phymstr_ack) begin
        if (!rel_train_window && rel_window_cycle < 0) rel_window_cycle = cyc;
        rel_train_window = 1'b1;
        if (m_cmd_valid != '0) rel_train_commands = 1'b1;
      end else if (rel_train_window && !dfi_phymstr_req) begin
        rel_train_window = 1'b0;
        rel_train_commands = 1'b0;
        rel_window_end = cyc;
      end
      if (m_code_valid) begin
        if (rel_train_window && rel_train_commands) begin
          rel_sweep_beats++;
        end else begin
          rel_beat_taken = 1'b1;
          rel_beat_cycle = cyc;
          rel_beat_channel = int'(m_code_channel);
          rel_beat_rank = int'(m_code_rank);
          rel_beat_byte = int'(m_code_byte);
          rel_beat_group = int'(m_code_group);
          rel_beat_data = m_code_data;
        end
      end
    end
  end

  // Beats reach the reference after the window events of their cycle. The codes at the PHY are taken
  // as the state before the sweep until the training window injects its first command.
  always @(negedge clk) begin : rel_beat_feed
    if (rel_filter_on && rst_n) begin
      if (rel_beat_taken)
        upd_ref.beat(rel_beat_cycle, rel_beat_channel, rel_beat_rank, rel_beat_byte, rel_beat_group, rel_beat_data);

      // the read-center reference ends its holds on these beats, since its own monitor skips them while paused
      if (rel_beat_taken && rel_beat_group == `FMP_GROUP_RD && upd_ref_paused && meas_monitor_on && rdc_ref != null)
        rdc_ref.rd_beat(rel_beat_cycle, (rel_beat_channel * NR + rel_beat_rank) * 2 + rel_beat_byte, rel_beat_data);
      if (train_active && !rel_train_commands)
        for (int l = 0; l < NL; l++)
          for (int g = 0; g < 3; g++) train_phy_before[l][g] = phy.code_rf[l][g];
    end
  end

  // Wait of a training start at the ports, counted as the specification counts it: from the cycle after
  // the START write to the acknowledge of the phymstr window, without the cycles that low power owns or
  // that an acknowledged ctrlupd holds, and from zero again after a frequency change. The ctrlupd claim
  // before its acknowledge is counted, so the count here is never below the block's own. Each cycle's kind is kept until the write's cycle is known.
  localparam int WAIT_COUNTED = 0;
  localparam int WAIT_LOW_POWER = 1;
  localparam int WAIT_FREQ = 2;
  localparam int WAIT_CTRLUPD = 3;

  bit start_wait_armed = 1'b0;
  bit start_wait_acked = 1'b0;
  longint start_wait_ack_cycle;
  longint start_wait_cycles[$];
  int start_wait_kinds[$];
  logic start_wait_lp_prev = 1'b0;

  always @(posedge clk) begin : start_wait_monitor
    int kind;
    if (!rst_n) begin
      start_wait_armed = 1'b0;
      start_wait_lp_prev = 1'b0;
    end else begin
      if (start_wait_armed && !start_wait_acked) begin
        if (dfi_phymstr_req && dfi_phymstr_ack) begin
          start_wait_acked = 1'b1;
          start_wait_ack_cycle = cyc;
        end else begin
          // the first cycle with both acknowledges low is still owned by low power
          kind = WAIT_COUNTED;
          if (dfi_lp_ctrl_ack || dfi_lp_data_ack || start_wait_lp_prev) kind = WAIT_LOW_POWER;
          if (dfi_ctrlupd_ack) kind = WAIT_CTRLUPD;
          if (dfi_init_start || !dfi_init_complete) kind = WAIT_FREQ;
          start_wait_cycles.push_back(cyc);
          start_wait_kinds.push_back(kind);
        end
      end
      start_wait_lp_prev = dfi_lp_ctrl_ack || dfi_lp_data_ack;
    end
  end

  function automatic void start_wait_arm();
    start_wait_cycles.delete();
    start_wait_kinds.delete();
    start_wait_acked = 1'b0;
    start_wait_armed = 1'b1;
  endfunction

  // T_START_WAIT of the specification from the active copies (section Training sequencer)
  function automatic int start_wait_bound(int prog, int lanes);
    int fixed;
    int per_read;
    int reads;
    fixed = NC == 1 ? 280 : 448;
    per_read = NC == 1 ? 38 : 80;
    reads = prog == 2 ? 2 * lanes : lanes;
    return fixed + reads * per_read + cfg_retry_gap + cfg_ctrlupd_max + 4 * cfg_phyupd_resp +
           2 * larger(cfg_type_window[cfg_code_type], cfg_type_window[cfg_meas_type]) + cfg_phymstr_resp;
  endfunction

  // counted cycles of the start written in cycle written, against the bound; TRAIN_WAIT stays clear
  task automatic start_wait_check(longint written, int prog, int lanes, string what, output int counted);
    int bound;
    int elapsed;
    logic [31:0] status;
    counted = 0;
    if (!start_wait_acked) test_fail($sformatf("%s: no phymstr acknowledge after the START write", what));
    foreach (start_wait_cycles[i]) begin
      if (start_wait_cycles[i] <= written) continue;
      if (start_wait_kinds[i] == WAIT_FREQ) counted = 0;
      else if (start_wait_kinds[i] == WAIT_COUNTED) counted++;
    end
    start_wait_armed = 1'b0;
    elapsed = int'(start_wait_ack_cycle - written - 1);
    bound = start_wait_bound(prog, lanes);
    $display("%s: training start waited %0d counted cycles (%0d in all) up to the phymstr acknowledge, bound %0d", what,
             counted, elapsed, bound);
    if (counted > bound)
      test_fail($sformatf("%s: training start waited %0d counted cycles, T_START_WAIT is %0d", what, counted, bound));
    apb_read(`FMP_REG_ERR_STATUS, status);
`ifdef FMP_ERR_TRAIN_WAIT
    if (status[`FMP_ERR_TRAIN_WAIT]) test_fail($sformatf("%s: ERR_STATUS.TRAIN_WAIT set", what));
`endif
    if (status != 0) test_fail($sformatf("%s: ERR_STATUS 0x%04h during the training start", what, status));
  endtask

  // settings of the random latency test
  bit rel_writes_on = 1'b0;
  bit rel_training = 1'b0;
  bit rel_writer_busy = 1'b0;
  int rel_writes = 0;
  int rel_retrains = 0;
  int rel_train_wait_worst = 0;

  // write-group changes at random lanes; a retrain holds them off
  task automatic rel_writer(int gap_min, int gap_max);
    logic [71:0] value;
    while (!traffic_stop) begin
      wait_cycles(int'($urandom_range(gap_max, gap_min)));
      if (!rel_writes_on || rel_training || traffic_stop) continue;
      rel_writer_busy = 1'b1;
      for (int k = 0; k < 9; k++) value[8*k+:8] = 8'($urandom_range(140, 116));
      lp_code_write(random_lane(), `FMP_GROUP_WR, value);
      rel_writes++;
      rel_writer_busy = 1'b0;
    end
  endtask

  // both trackers drift one way, then back, so that codes stay in range
  task automatic rel_drift_turn(bit first);
    real sign;
    for (int l = 0; l < NL; l++)
      for (int k = 0; k < 9; k++) phy.set_center(l, k, phy.true_center(l / (2 * NR), l * 9 + k));
    phy.ramp = first ? 1.0 / 8192.0 : -phy.ramp;
    phy.ramp_start = phy.cycle;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = phy.osc_true_delay(c, r, phy.cycle);
        sign = (c + r) % 2 ? -1.0 : 1.0;
        phy.osc_delay_ramp[c][r] = first ? sign / 8192.0 : -phy.osc_delay_ramp[c][r];
      end
    phy.osc_ramp_start = phy.cycle;
  endtask

  // training eyes around the codes now at the PHY: the read eye of each bit centered on its RD code at
  // the lane's read VREF, the write eyes as drawn, and gate and leveling regions that hold any code
  task automatic rel_train_eyes();
    int code;
    for (int l = 0; l < NL; l++) begin
      phy.train_gate_lo[l] = 0;
      phy.train_gate_hi[l] = 255;
      phy.train_wrlvl_lo[l] = 0;
      phy.train_wrlvl_hi[l] = 255;
      for (int k = 0; k < 9; k++) begin
        code = phy.code_of(l, `FMP_GROUP_RD, k);
        phy.train_rd_lo[l*9+k] = code - 18 - int'($urandom_range(6, 0));
        phy.train_rd_hi[l*9+k] = code + 18 + int'($urandom_range(6, 0));
        phy.train_rd_best[l*9+k] = phy.code_of(l, `FMP_GROUP_BYTE, `FMP_BYTE_RD_VREF);
      end
    end
    train_copy_eyes();
  endtask

  // A write DQ 2D retrain in a phymstr window while traffic goes on. It starts just after an oscillator
  // measurement, so that none is due in the training window: whether a measurement after the program in
  // that window sees the reload of its channel and rank is not specified.
  task automatic rel_retrain();
    int cost;
    int measured;
    int phase;
    int counted;
    longint start;
    logic [31:0] value;

    do begin
      measured = osc_ref.measurements;
      while (osc_ref.measurements == measured && !traffic_stop) @(posedge clk);
      osc_wait_quiet();
      wait_cycles(200);
      phase = int'((cyc - lp_reset_release) % (longint'(1) << REL_OSC_EXPONENT));
    end while (phase > (1 << REL_OSC_EXPONENT) - 8000 && !traffic_stop);
    if (traffic_stop) return;

    // no frequency change and no code write of a taking lane until the program has ended
    rel_training = 1'b1;
    ctrl.freq_block_until = cyc + 64'd1000000000;
    while (rel_writer_busy || ctrl.freq_busy || dfi_init_start || !dfi_init_complete) @(posedge clk);
    wait_cycles(upd_ref.land_slack);

    train_fsp = upd_ref.current_fsp;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) train_pending[train_fsp][l][g] = upd_ref.pending[train_fsp][l][g];
    rel_train_eyes();
    train_step = 12;
    train_ref.range_start = 92;
    train_ref.range_stop = 164;
    train_ref.range_step = train_step;
    train_ref.vref_start = 48;
    train_ref.vref_stop = 80;
    train_ref.vref_step = 16;
    apb_write(`FMP_REG_TRAIN_RANGE, train_sweep_reg(92, 164, train_step));
    apb_write(`FMP_REG_TRAIN_VREF, train_sweep_reg(48, 80, 16));
    train_prepare(3, 16'hffff);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 128);
    meas_commit();
    train_ref.run();
    if (train_ref.train_err != 0) test_fail($sformatf("reference: lanes 0x%04h fail the retrain", train_ref.train_err));

    rel_window_cycle = -1;
    rel_window_end = -1;
    rel_sweep_beats = 0;
    train_phymstr_raised = 0;
    phy.train_on = 1'b1;
    start_wait_arm();
    train_start(3, 16'hffff);
    start = apb_done_cycle;
    lp_ref.train_started(start, 12000);
    while (!start_wait_acked) @(posedge clk);
    start_wait_check(start, 3, train_ref.taking_count(), "rel", counted);
    if (counted > rel_train_wait_worst) rel_train_wait_worst = counted;
    train_wait_end(4 * cost + 40000);
    while (rel_window_end < 0) @(posedge clk);
    if (rel_window_cycle < 0) test_fail("no phymstr window for the retrain");
    $display("rel: retrain %0d at cycle %0d, cost %0d, window %0d cycles after START, closed at %0d", rel_retrains,
             start, cost, rel_window_cycle - start, rel_window_end);

    // the restore reaches both copies as the window closes and reloads the oscillator filters it touched
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++)
        if (train_ref.taking[l] && train_ref.result_written[l][g]) begin
          train_pending[train_fsp][l][g] = train_ref.word_after(l, g);
          upd_ref.trained_word(train_fsp, l, g, train_pending[train_fsp][l][g], rel_window_end);
        end
    for (int l = 0; l < NL; l += 2)
      if (train_ref.taking[l]) osc_ref.invalidate(train_channel_of(l), train_rank_of(l));
    phy.train_on = 1'b0;

    train_check_events(1'b0);
    if (rel_sweep_beats != train_expected_beats())
      test_fail($sformatf("%0d sweep and restore beats in the training window, %0d expected", rel_sweep_beats,
                          train_expected_beats()));
    if (train_phymstr_raised != 1) test_fail($sformatf("%0d phymstr requests for one retrain", train_phymstr_raised));
    train_check_results('0);
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value != 0) test_fail($sformatf("ERR_STATUS 0x%04h after the retrain", value));
    rel_retrains++;
    ctrl.freq_block_until = cyc;
    rel_training = 1'b0;
  endtask

  // one controller phase: sparse or dense windows, early or late phyupd acknowledges
  task automatic rel_phase(int phase);
    bit sparse;
    bit late;
    sparse = $urandom_range(2, 0) != 0;
    late = $urandom_range(1, 0);
    ctrl.background_gap_min = sparse ? 3000 : 200;
    ctrl.background_gap_max = sparse ? 9000 : 2000;
    ctrl.phyupd_delay_min = late ? ctrl.phyupd_resp - 1 : 1;
    ctrl.phymstr_delay_min = late ? ctrl.phymstr_resp / 2 : 1;
    rel_writes_on = phase < 3 || $urandom_range(3, 0) == 0;
    $display("rel: phase %0d at cycle %0d: %s windows, %s acknowledges, code writes %s", phase, cyc,
             sparse ? "sparse" : "dense", late ? "late" : "random", rel_writes_on ? "on" : "off");
  endtask

  // The update latency under random legal ctrlupd, low-power and frequency-change traffic with sparse
  // windows and late acknowledges, both trackers stepping, code writes and a retrain after INIT_DONE.
  task automatic rel_latency_random();
    int phases;
    int latency;
    int near;
    int retrain_phase;
    logic [31:0] word;
    set_watchdog(2000000);
    phases = 12;
    near = cfg_age_max - cfg_age_max / 10;

    // trackers, then the training firmware and eyes beside them
    lp_map_reset();
    osc_setup();
    train_ref = new(NC, NR);
    train_monitor_on = 1'b1;
    train_lowest_ch = 0;
    train_ch_en = 4'((1 << NC) - 1);
    train_draw_eyes(6, 18);
    meas_write64(`FMP_REG_OPERAND_MASK, ENC_OPERAND_MASK);
    apb_write(`FMP_REG_OPERAND_SHIFT, ENC_OPERAND_SHIFT);
    train_firmware();
    train_slot(`FMP_SLOT_OSC_START, OSC_ENTRY_START, OSC_START_LENGTH);
    train_slot(`FMP_SLOT_OSC_READ, OSC_ENTRY_READ, OSC_READ_LENGTH);
    for (int fsp = 0; fsp < NF; fsp++)
      if (fsp != meas_fsp) meas_fsp_fill(fsp, 128);
    for (int value = 0; value < 8; value++) lp_map(value, value % NF, 1'b1);
    lp_config(8, 128, 8, 32, 16, 1024);
    osc_coef = 'h8000;
    osc_min = REL_OSC_EXPONENT;
    osc_max = REL_OSC_EXPONENT;
    osc_reprogram();
    wait_cycles(upd_ref.land_slack);

    // The specification bounds the landing of an APB code write, not of a tracker delta. The deltas of a
    // measurement were seen to land one every two cycles from about 13 cycles after its window closed.
    meas_land_slack = REL_DELTA_SLACK;

    // the update reference takes its beats from the filter above
    upd_ref_paused = 1'b1;
    rel_filter_on = 1'b1;
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    ctrl.freq_values.delete();
    for (int value = 0; value < 8; value++) ctrl.freq_values.push_back(value[`FMP_FREQ_W-1:0]);
    ctrl.freq_outside_phy = 1'b1;
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    ctrl.ctrlupd_extra_max = 16;
    ctrl.lp_second_percent = 25;
    ctrl.lp_residency_min = 10;
    ctrl.lp_residency_max = 600;
    osc_enable(1'b1);
    rel_drift_turn(1'b1);
    lp_ref.meas_possible = 1'b1;
    upd_ref.clear_worst();
    apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
    upd_ref.clear_worst_at(apb_done_cycle);

    retrain_phase = int'($urandom_range(phases - 4, 2));
    traffic_stop = 1'b0;
    ctrl.background_mixed = 1'b1;
    fork
      rel_writer(1500, 5000);
    join_none
    for (int phase = 0; phase < phases; phase++) begin
      rel_phase(phase);
      if (phase == phases / 2) rel_drift_turn(1'b0);
      if (phase == retrain_phase) begin
        fork
          rel_retrain();
        join_none
      end
      wait_cycles(REL_PHASE_CYCLES);
    end
    wait (!rel_training);
    traffic_stop = 1'b1;
    ctrl.background_mixed = 1'b0;
    ctrl.phyupd_delay_min = 1;
    ctrl.phymstr_delay_min = 1;
    wait fork;
    lp_wait_idle(200000, "end of random traffic");
    wait_served(3 * cfg_age_max, "final drain");
    wait_cycles(8);

    apb_read(`FMP_REG_WORST_LATENCY, word);
    latency = word[`FMP_WORST_LATENCY_CYCLES_LSB+:`FMP_WORST_LATENCY_CYCLES_W];
    $display("RESULT worst_update_latency_random %0d", upd_ref.worst_latency);
    $display("RESULT train_start_wait_counted_random %0d", rel_train_wait_worst);
    $display("rel: worst latency %0d cycles from the APB transfer, %0d to %0d from landing, WORST_LATENCY reads %0d",
             upd_ref.worst_latency, upd_ref.worst_latency_low, upd_ref.worst_latency_high, latency);
    $display("rel: %0d mixed requests, %0d ctrlupd acknowledged, %0d residencies, %0d frequency changes, %0d phyupd requests",
             ctrl.mixed_requests, ctrl.ctrlupd_acked, lp_residencies, lp_ref.freq_accepted, ctrl.phyupd_requests);
    $display("rel: %0d code writes, %0d retrains, %0d read-center steps applied, %0d oscillator steps", rel_writes,
             rel_retrains, rdc_ref.applied_total, osc_ref.steps_total);
    $display("rel: oscillator %s", osc_ref.summary());
    apb_read(`FMP_REG_ERR_STATUS, word);
    if (word[`FMP_ERR_LATENCY]) test_fail("ERR_STATUS.LATENCY set under a legal controller");
    if (word[`FMP_ERR_PHYUPD_TIMEOUT]) test_fail("ERR_STATUS.PHYUPD_TIMEOUT set under a legal controller");
    if (upd_ref.worst_latency_low >= cfg_age_max)
      test_fail($sformatf("update latency %0d (%0d from the latest landing) reaches AGE_MAX %0d", upd_ref.worst_latency,
                          upd_ref.worst_latency_low, cfg_age_max));
    if (latency >= cfg_age_max) test_fail($sformatf("WORST_LATENCY %0d reaches AGE_MAX %0d", latency, cfg_age_max));
    if (latency + 2 < upd_ref.worst_latency_low || latency > upd_ref.worst_latency_high + 2)
      test_fail($sformatf("WORST_LATENCY %0d outside %0d to %0d seen at the ports", latency, upd_ref.worst_latency_low,
                          upd_ref.worst_latency_high));
    if (upd_ref.worst_latency < near)
      test_fail($sformatf("worst latency %0d, the traffic did not come within 10%% of AGE_MAX (%0d)",
                          upd_ref.worst_latency, near));
    if (rel_retrains != 1) test_fail("the retrain did not run");
    if (rdc_ref.applied_total == 0) test_fail("no read-center step applied");
    if (osc_ref.steps_total == 0) test_fail("no oscillator step");
    if (lp_ref.freq_accepted == 0) test_fail("no frequency change");

    // trackers off just after a window, then every change delivered and the references settled
    meas_wait_window_end();
    wait_cycles(64);
    osc_finish('0);
    train_finish();
    lp_check_errors('0, '0, "end of test");
    lp_ref.report();
    if (lp_ref.errors > 0) test_fail(lp_ref.first_error);
  endtask

  // Training with Gaussian edge noise. Each sample moves both edges of the model's region by its own
  // draw, and a point passes only when every sample of the sequence passes, so the found edges lie
  // inside the true ones by a spread that follows from sigma and the samples per point. The bounds
  // below hold for each edge with a probability of at least 1 - 1e-9 (test plan, section Training).
  localparam real NOISE_EDGE_RISK = 1.0e-9;

  // complementary error function, fractional error below 1.2e-7
  function automatic real noise_erfc(real x);
    real z;
    real t;
    real value;
    z = x < 0.0 ? -x : x;
    t = 1.0 / (1.0 + 0.5 * z);
    value = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
            t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
            t * (-0.82215223 + t * 0.17087277)))))))));
    return x >= 0.0 ? value : 2.0 - value;
  endfunction

  // probability that one sample at distance d inside an edge passes
  function automatic real noise_pass(real distance, real sigma);
    return 1.0 - 0.5 * noise_erfc(distance / (sigma * $sqrt(2.0)));
  endfunction

  // samples per bit and point: four beats of every capture of slot 5, of the one write of slots 3 and 6,
  // or of the one capture of slot 4
  function automatic int noise_samples(int prog);
    return `FMP_READ_BEATS * (prog == 2 || prog == 4 ? 2 : 1);
  endfunction

  // taps an edge may lie inside the true one: every point from the edge to that many taps in fails
  function automatic int noise_inward(real sigma, int samples);
    real risk;
    for (int k = 0; k < 64; k++) begin
      risk = 1.0;
      for (int j = 0; j <= k; j++) risk *= 1.0 - noise_pass(real'(j) + 0.5, sigma) ** samples;
      if (risk <= NOISE_EDGE_RISK) return k;
    end
    return 64;
  endfunction

  // taps an edge may lie outside the true one: some point further out passes every sample
  function automatic int noise_outward(real sigma, int samples);
    real risk;
    for (int k = 0; k < 64; k++) begin
      risk = 0.0;
      for (int j = k + 1; j < k + 64; j++) risk += (1.0 - noise_pass(real'(j) - 0.5, sigma)) ** samples;
      if (risk <= NOISE_EDGE_RISK) return k;
    end
    return 64;
  endfunction

  function automatic int noise_code_of(int prog);
    case (prog)
      0: return `FMP_BYTE_WRLVL;
      1: return `FMP_BYTE_RGATE_FINE;
      default: return -1;
    endcase
  endfunction

  // smallest noise-free width of a lane's bits at a VREF point
  function automatic int noise_lane_width(int vi, int lane);
    int width;
    int smallest;
    smallest = 1 << 30;
    for (int k = 0; k < 9; k++) begin
      width = train_ref.left_at[vi][lane][k] < 0 ? 0 : train_ref.right_at[vi][lane][k] - train_ref.left_at[vi][lane][k] + 1;
      if (width < smallest) smallest = width;
    end
    return smallest;
  endfunction

  function automatic int noise_rank_width(int vi, int rank);
    int smallest;
    int width;
    smallest = 1 << 30;
    for (int l = 0; l < NL; l++)
      if (train_ref.taking[l] && train_rank_of(l) == rank) begin
        width = noise_lane_width(vi, l);
        if (width < smallest) smallest = width;
      end
    return smallest;
  endfunction

  // the block's edges, centers and VREF against the noise-free eye of the reference
  task automatic noise_check_results(int inward, int outward);
    logic [95:0] entry[3];
    logic [71:0] expected;
    logic [71:0] word;
    logic [31:0] value;
    int group;
    int vref;
    int vi;
    int best;
    int left;
    int right;
    int found_left;
    int found_right;
    int center;
    int center_slack;
    int rank_vref[2];
    int worst_in;
    int worst_out;
    int worst_center;
    center_slack = (inward + outward + 1) / 2;
    worst_in = 0;
    worst_out = 0;
    worst_center = 0;
    rank_vref = '{-1, -1};
    apb_read(`FMP_REG_TRAIN_ERR, value);
    if (value[15:0] != 0) test_fail($sformatf("TRAIN_ERR 0x%04h with every eye open", value[15:0]));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value != 0) test_fail($sformatf("ERR_STATUS 0x%04h after a clean program", value));
    group = train_program == 2 || train_program == 4 ? `FMP_GROUP_RD : train_program == 3 ? `FMP_GROUP_WR :
            `FMP_GROUP_BYTE;

    for (int l = 0; l < NL; l++) begin
      if (!train_ref.taking[l]) continue;
      for (int k = 0; k < 3; k++) meas_ind_read(`FMP_IND_RESULTS, train_fsp * 64 + l * 4 + k, entry[k]);
      if (int'(entry[2][10:8]) != train_program || entry[2][16])
        test_fail($sformatf("results lane %0d word 2: %h, program %0d and no failure expected", l, entry[2][71:0],
                            train_program));

      // the VREF point chosen, no narrower than the best by more than the noise can explain
      vi = 0;
      if (train_ref.is_2d()) begin
        vref = int'(entry[2][7:0]);
        vi = -1;
        foreach (train_ref.vref_points[i]) if (train_ref.vref_points[i] == vref) vi = i;
        if (vi < 0) test_fail($sformatf("lane %0d: VREF %0d is not a sweep point", l, vref));
        best = 0;
        foreach (train_ref.vref_points[i]) begin
          if (train_program == 2 && noise_lane_width(i, l) > best) best = noise_lane_width(i, l);
          if (train_program == 3 && noise_rank_width(i, train_rank_of(l)) > best)
            best = noise_rank_width(i, train_rank_of(l));
        end
        if (train_program == 2 && noise_lane_width(vi, l) < best - 2 * (inward + outward))
          test_fail($sformatf("lane %0d: read VREF %0d gives a smallest width of %0d, the best point %0d", l, vref,
                              noise_lane_width(vi, l), best));
        if (train_program == 3) begin
          if (noise_rank_width(vi, train_rank_of(l)) < best - 2 * (inward + outward))
            test_fail($sformatf("rank %0d: DRAM VREF %0d gives a smallest width of %0d, the best point %0d",
                                train_rank_of(l), vref, noise_rank_width(vi, train_rank_of(l)), best));
          if (rank_vref[train_rank_of(l)] >= 0 && rank_vref[train_rank_of(l)] != vref)
            test_fail($sformatf("lane %0d reports DRAM VREF %0d, another lane of its rank %0d", l, vref,
                                rank_vref[train_rank_of(l)]));
          rank_vref[train_rank_of(l)] = vref;
        end
      end else if (entry[2][7:0] != 0) begin
        test_fail($sformatf("lane %0d: VREF field %0d in a one-dimensional program", l, entry[2][7:0]));
      end

      // edges within the bounds, centers from the edges found, other codes as saved
      expected = train_ref.saved_word[l][group];
      if (train_program == 2) expected[8*`FMP_BYTE_RD_VREF+:8] = entry[2][7:0];
      for (int k = 0; k < 9; k++) begin
        left = train_ref.left_at[vi][l][k];
        right = train_ref.right_at[vi][l][k];
        found_left = int'(entry[0][8*k+:8]);
        found_right = int'(entry[1][8*k+:8]);
        if (left < 0) test_fail($sformatf("lane %0d bit %0d: the reference has no passing point", l, k));
        if (found_left > left + inward || found_left < left - outward || found_right < right - inward ||
            found_right > right + outward)
          test_fail($sformatf("lane %0d bit %0d: edges %0d to %0d, true %0d to %0d, allowed %0d in and %0d out", l, k,
                              found_left, found_right, left, right, inward, outward));
        if (found_left - left > worst_in) worst_in = found_left - left;
        if (right - found_right > worst_in) worst_in = right - found_right;
        if (left - found_left > worst_out) worst_out = left - found_left;
        if (found_right - right > worst_out) worst_out = found_right - right;
        center = (found_left + found_right) >> 1;
        if (!train_close(center, (left + right) >> 1, center_slack))
          test_fail($sformatf("lane %0d bit %0d: center %0d, true %0d", l, k, center, (left + right) >> 1));
        if (center - ((left + right) >> 1) > worst_center) worst_center = center - ((left + right) >> 1);
        if (((left + right) >> 1) - center > worst_center) worst_center = ((left + right) >> 1) - center;
        if (group == `FMP_GROUP_BYTE) begin
          if (k == 0) expected[8*noise_code_of(train_program)+:8] = center[7:0];
          if (entry[0][8*k+:8] != entry[0][7:0] || entry[1][8*k+:8] != entry[1][7:0])
            test_fail($sformatf("lane %0d: lane edges differ between codes", l));
        end else begin
          expected[8*k+:8] = center[7:0];
        end
      end
      for (int copy = 0; copy < 3; copy++) begin
        if (copy < 2) code_read(train_fsp[1:0], l[3:0], group[1:0], copy == 1, word);
        else word = phy.code_rf[l][group];
        if (word !== expected)
          test_fail($sformatf("%s lane %0d group %0d: %h, expected %h", copy == 0 ? "pending" : copy == 1 ? "active" :
                              "PHY", l, group, word, expected));
      end
      if (train_program == 2) begin
        expected = train_ref.saved_word[l][`FMP_GROUP_BYTE];
        expected[8*`FMP_BYTE_RD_VREF+:8] = entry[2][7:0];
        if (phy.code_rf[l][`FMP_GROUP_BYTE] !== expected)
          test_fail($sformatf("PHY lane %0d BYTE: %h, expected %h", l, phy.code_rf[l][`FMP_GROUP_BYTE], expected));
      end
      train_pending[train_fsp][l][group] = phy.code_rf[l][group];
      if (train_program == 2) train_pending[train_fsp][l][`FMP_GROUP_BYTE] = phy.code_rf[l][`FMP_GROUP_BYTE];
    end

    if (train_program == 3)
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++)
          if (train_ch_en[c] && int'(phy.mode_reg[c][r][TRAIN_VREF_MR]) != rank_vref[r])
            test_fail($sformatf("DRAM VREF channel %0d rank %0d: %0d, the results report %0d", c, r,
                                phy.mode_reg[c][r][TRAIN_VREF_MR], rank_vref[r]));
    $display("RESULT train_noise_program%0d_edge_inward %0d", train_program, worst_in);
    $display("train: edges at most %0d taps inside and %0d outside (allowed %0d and %0d), centers within %0d (allowed %0d)",
             worst_in, worst_out, inward, outward, worst_center, center_slack);
  endtask

  // the checked words reach the update reference, as the restore wrote them
  function automatic void noise_sync_update_ref();
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) begin
        if (!train_ref.taking[l] || !train_ref.result_written[l][g]) continue;
        upd_ref.pending[train_fsp][l][g] = train_pending[train_fsp][l][g];
        upd_ref.active[train_fsp][l][g] = train_pending[train_fsp][l][g];
        upd_ref.valid[train_fsp][l][g] = 1'b1;
        upd_ref.phy[l][g] = train_pending[train_fsp][l][g];
        upd_ref.phy_known[l][g] = 1'b1;
      end
    upd_ref_paused = 1'b0;
  endfunction

  // one program with edge noise, before INIT_DONE or in a phymstr window
  task automatic train_noise_test(int prog);
    bit in_phymstr;
    int cost;
    int inward;
    int outward;
    logic [31:0] value;
    in_phymstr = $test$plusargs("TRAIN_PHYMSTR");
    set_watchdog(600000);
    train_setup(in_phymstr);
    if (train_sigma <= 0.0) test_fail("no edge noise given (+TRAIN_SIGMA)");
    inward = noise_inward(train_sigma, noise_samples(prog));
    outward = noise_outward(train_sigma, noise_samples(prog));
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    cost = train_ref.cost();
    if (in_phymstr) begin
      apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256 > 65535 ? 65535 : cost + 256);
      apb_write(`FMP_REG_T_PHYMSTR_RESP, 64);
    end
    meas_commit();
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    train_ref.run();
    $display("train: program %0d with edge noise of sigma %0.2f, %0d samples per point: edges within %0d taps in and %0d out",
             prog, train_sigma, noise_samples(prog), inward, outward);
    train_start(prog, train_lanes);
    train_wait_end(4 * cost + 20000);
    train_check_events(1'b0);
    if (in_phymstr && train_window_beats != train_expected_beats())
      test_fail($sformatf("%0d beats in the phymstr window, %0d expected", train_window_beats, train_expected_beats()));
    if (!in_phymstr && train_beats != train_expected_beats())
      test_fail($sformatf("%0d beats while the program ran, %0d expected", train_beats, train_expected_beats()));
    noise_check_results(inward, outward);
    noise_sync_update_ref();
    if (in_phymstr) begin
      apb_read(`FMP_REG_LANE_STATE, value);
      if (value != 0) test_fail($sformatf("LANE_STATE 0x%08h after the restore", value));
    end else begin
      apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, 1'b0, 1'b0));
      meas_wait_dfi_init();
      wait_cycles(200);
      upd_ref.check_delivered("after INIT_DONE");
    end
    train_finish();
  endtask

  task automatic run_rel_test(input string name, output bit found);
    found = 1'b1;
    lp_ref = new(upd_ref);
    lp_ref.trace = trace;
    traffic_stop = 1'b0;
    case (name)
      "rel_latency_random": rel_latency_random();
      "train_noise_wrlvl": train_noise_test(0);
      "train_noise_rgate": train_noise_test(1);
      "train_noise_read_2d": train_noise_test(2);
      "train_noise_write_2d": train_noise_test(3);
      "train_noise_deskew": train_noise_test(4);
      default: found = 1'b0;
    endcase
  endtask
