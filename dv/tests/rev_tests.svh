  localparam logic [15:0] REV_IND_MASK = 16'h0314;
  localparam logic [8:0] REV_MASK_ALL = 9'h1ff;

  // oscillator steps into 255 or 0 and back

  task automatic rev_osc_clamp_turn(bit high);
    logic [71:0] word;
    logic [31:0] sat;
    int limit;
    int start_code;
    int previous[16];
    int code;
    int lane;
    real error;
    real worst_before;
    real worst_after;
    real worst_predicted;
    real ramp;
    bit turned;
    set_watchdog(700000);
    osc_setup();

    // a lane is served within a few hundred cycles, a small part of a tap at this ramp
    apb_write(`FMP_REG_AGE_SOFT, 32'd200);
    apb_write(`FMP_REG_AGE_HARD, 32'd300);
    apb_write(`FMP_REG_AGE_MAX, 32'd1000);
    osc_coef = 'h8000;
    osc_hysteresis = 2;
    osc_min = 11;
    osc_max = 11;
    osc_reprogram();
    phy.osc_sigma = 0.0;

    // an odd distance to the limit, so that the last step of two taps is clamped after one
    limit = high ? 255 : 0;
    start_code = high ? 250 : 5;
    for (int l = 0; l < meas_lanes(); l++) begin
      word = upd_ref.pending[meas_fsp][l][`FMP_GROUP_BYTE];
      word[8*`FMP_BYTE_WDQ+:8] = start_code[7:0];
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, word);
    end
    wait_served(20000, "write DQ byte codes");
    for (int l = 0; l < meas_lanes(); l++) previous[l] = osc_code(l);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        ramp = (1.0 - 0.04 * real'(c * NR + r)) / 16384.0;
        phy.osc_delay_ramp[c][r] = high ? ramp : -ramp;
      end
    osc_enable();

    worst_before = 0.0;
    worst_after = 0.0;
    worst_predicted = 0.0;
    turned = 1'b0;
    fork
      begin : clamp_watch
        forever begin
          @(posedge clk);
          for (int l = 0; l < meas_lanes(); l++) begin
            code = osc_code(l);
            if (code - previous[l] > 100 || previous[l] - code > 100)
              test_fail($sformatf("lane %0d write DQ byte code jumped from %0d to %0d", l, previous[l], code));
            previous[l] = code;
          end
          if (cyc % 61 != 0) continue;
          for (int c = 0; c < NC; c++)
            for (int r = 0; r < NR; r++) begin
              if (!osc_load_seen[c][r]) continue;
              for (int y = 0; y < 2; y++) begin
                lane = (c * NR + r) * 2 + y;
                error = osc_follow_error(c, r, osc_code(lane));
                if (turned && error > worst_after) worst_after = error;
                if (!turned && error > worst_before) worst_before = error;
                code = int'(upd_ref.pending[meas_fsp][lane][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8]);
                error = osc_follow_error(c, r, code);
                if (turned && error > worst_predicted) worst_predicted = error;
              end
            end
        end
      end
    join_none

    // past the limit, held there, then back well inside the range
    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_SATURATION, 32'h1 << `FMP_ERR_SATURATION, 300000,
                  "ERR_STATUS.SATURATION");
    osc_limit_hold(16'((32'h1 << meas_lanes()) - 1), 60000);
    for (int l = 0; l < meas_lanes(); l++)
      if (osc_ref.mark_of(l) != (high ? 1 : -1)) test_fail($sformatf("lane %0d marked on the wrong side", l));
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) osc_set_ramp(c, r, -phy.osc_delay_ramp[c][r]);
    turned = 1'b1;
    wait_cycles(280000);
    disable clamp_watch;

    for (int l = 0; l < meas_lanes(); l++) begin
      apb_read(`FMP_REG_SAT_LANE + 4 * l, sat);
      if (sat[OSC_SAT_BIT] != (osc_sat_predicted[l] > osc_sat_cleared[l]))
        test_fail($sformatf("SAT_LANE%0d 0x%08h, %0d clamps predicted since it was cleared", l, sat,
                            osc_sat_predicted[l] - osc_sat_cleared[l]));
      if ((sat & ~(32'h1 << OSC_SAT_BIT)) != 0) test_fail($sformatf("SAT_LANE%0d 0x%08h flags another code", l, sat));
      if (osc_sat_predicted[l] == 0) test_fail($sformatf("no clamp predicted on lane %0d", l));
      code = osc_code(l);
      if (high ? code > start_code : code < start_code)
        test_fail($sformatf("lane %0d write DQ byte code %0d did not come back from the limit", l, code));
    end
    $display("osc: worst distance to the true change %0.2f taps before the turn, %0.2f after", worst_before,
             worst_after);
    $display("osc: %0.2f after the turn in the reference's pending codes, %0d clamps", worst_predicted,
             osc_ref.clamps);
    $display("RESULT rev_osc_turn_error_taps_%0d %0.2f", limit, worst_after);
    if (worst_after > real'(osc_hysteresis + 1))
      test_fail($sformatf("write DQ byte code %0.2f taps from the true change after the turn, bound %0d", worst_after,
                          osc_hysteresis + 1));
    osc_finish(32'h1 << `FMP_ERR_SATURATION);
  endtask

  // read-center votes across CTRL.BOOT_FSP writes in initialization

  // Without edge noise every bit gains 8 votes per clean measurement, so 16 of 20 stand before the writes.
  // Votes kept across the writes would step at the next measurement, cleared ones at the third.
  task automatic rev_rdc_boot_fsp();
    int other;
    int reads;
    int measurements;
    logic [31:0] value;
    set_watchdog(300000);
    other = (meas_fsp + 1) % NF;
    meas_setup(128, 0.0, 5.0, 1'b0, 1'b0, 1'b0);
    phy.edge_sigma = 0.0;
    apb_write(`FMP_REG_RDC_VOTE, (rdc_ref.quiet << 16) | FSP_VOTE_THRESHOLD);
    rdc_ref.threshold = FSP_VOTE_THRESHOLD;
    apb_write(`FMP_REG_AGE_SOFT, 32'd200);
    apb_write(`FMP_REG_AGE_HARD, 32'd300);
    apb_write(`FMP_REG_AGE_MAX, 32'd1000);
    meas_commit();
    wait_cycles(upd_ref.land_slack);
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b0, 1'b1, 1'b0));
    rdc_ref.arm();
    meas_wait_clean(2, 20000);
    if (rdc_ref.steps_total != 0) test_fail("the reference stepped below the threshold");

    // away and back between two measurements, while the tracker waits for its next due point
    wait_cycles(64);
    reads = phy.reads;
    measurements = rdc_ref.measurements;
    if (rdc_ref.staged_reads != 0) test_fail("a measurement is open before the set-point writes");
    value = meas_ctrl_value(1'b0, 1'b1, 1'b0);
    value[`FMP_CTRL_BOOT_FSP_LSB+:2] = other[1:0];
    apb_write(`FMP_REG_CTRL, value);
    rdc_ref.boot_fsp_written(meas_fsp, other);
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b0, 1'b1, 1'b0));
    rdc_ref.boot_fsp_written(other, meas_fsp);
    if (phy.reads != reads || rdc_ref.measurements != measurements)
      test_fail("a measurement ran between the set-point writes, so the tracker was not idle");
    apb_read(`FMP_REG_STATUS, value);
    if (int'(value[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W]) != meas_fsp)
      test_fail($sformatf("current set point %0d after writing BOOT_FSP back to %0d",
                          value[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W], meas_fsp));

    for (int n = 1; n <= 2; n++) begin
      meas_wait_clean(1, 20000);
      wait_cycles(100);
      if (rdc_ref.steps_total != 0) test_fail("the reference stepped below the threshold");
      meas_expect_rd(meas_fsp, 128, $sformatf("after measurement %0d since the set-point writes", n));
    end
    meas_wait_clean(1, 20000);
    if (rdc_ref.steps_total != 9 * meas_lanes())
      test_fail($sformatf("the reference predicts %0d steps, expected one per bit", rdc_ref.steps_total));
    for (int i = 0; i < 200 && rdc_ref.applied_total < 9 * meas_lanes(); i++) wait_cycles(32);
    if (rdc_ref.applied_total != 9 * meas_lanes())
      test_fail($sformatf("%0d of %0d steps reached the PHY", rdc_ref.applied_total, 9 * meas_lanes()));
    meas_expect_rd(meas_fsp, 129, "after the third measurement since the set-point writes");
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b1, 1'b0));
    meas_wait_dfi_init();
    meas_finish('0);
  endtask

  // tracker deltas during training

  // from the START write until the program's window has closed, the words a program saved are guarded
  bit rev_guard = 1'b0;
  int rev_guard_dropped[2] = '{0, 0};

  function automatic bit rev_guarded(int lane, int group);
    int swept;
    if (!rev_guard || train_ref == null || !train_ref.taking[lane]) return 1'b0;
    swept = train_program == 3 ? `FMP_GROUP_WR : (train_program <= 1 ? `FMP_GROUP_BYTE : `FMP_GROUP_RD);
    if (group == swept || (train_program <= 2 && group == `FMP_GROUP_BYTE)) begin
      rev_guard_dropped[group == `FMP_GROUP_RD ? 0 : 1]++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The restore reaches the references as the program's window closes: the update reference takes the
  // restored words, the read-center reference their RD codes, and the oscillator reference reloads every
  // channel and rank whose write path the program wrote.
  bit rev_window_done = 1'b0;
  int rev_phy_errors = 0;

  task automatic rev_train_window_watch();
    logic [71:0] word;
    while (!(dfi_phymstr_req && dfi_phymstr_ack)) @(posedge clk);
    while (dfi_phymstr_req) @(posedge clk);
    rev_guard = 1'b0;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) begin
        word = train_ref.word_after(l, g);
        if (train_ref.taking[l] && phy.code_rf[l][g] !== word) begin
          rev_phy_errors++;
          $display("rev: PHY lane %0d group %0d %h after the restore, expected %h", l, g, phy.code_rf[l][g], word);
        end
        if (!train_ref.taking[l] || !train_ref.result_written[l][g]) continue;
        train_pending[train_fsp][l][g] = word;
        upd_ref.trained_word(train_fsp, l, g, word, cyc);
        if (g == `FMP_GROUP_RD) begin
          for (int k = 0; k < 9; k++) rdc_ref.phy_code[l][k] = int'(word[8*k+:8]);
          rdc_ref.phy_known[l] = 1'b1;
        end
        if (g != `FMP_GROUP_RD) osc_ref.invalidate(train_channel_of(l), train_rank_of(l));
      end
    upd_ref_paused = 1'b0;
    rev_window_done = 1'b1;
  endtask

  // Program 2 is started inside a measurement window after one lane's read eye has moved by more than the
  // edge-monitor offset, so that every open bit steps at each measurement, and after one of its
  // bits has closed, and after the oscillator delay of its channel and rank has stepped. Both trackers'
  // deltas of that window reach guarded words and are dropped, the lane fails and keeps its saved codes, and
  // the read-center tracker steps the lane again after training.
  task automatic rev_train_guard();
    int lane;
    int cost;
    int steps_before;
    int applied_before;
    logic [31:0] value;
    logic [95:0] entry;
    logic [71:0] saved_rd;
    logic [71:0] word;
    set_watchdog(900000);
    train_setup(1'b0);
    train_step = 2;

    // both trackers on the training firmware's slots, measuring together every 2^11 cycles
    osc_ref = new(NC, NR);
    rdc_ref = new(NC, NR);
    rdc_ref.int_min = 11;
    rdc_ref.int_max = 11;
    rdc_ref.channels_enabled = NC;
    if (NL == 2) rdc_ref.high_mark = 4;
    apb_write(`FMP_REG_RDC_INTERVAL, {16'(rdc_ref.high_mark), 8'd11, 8'd11});
    osc_coef = 'h8000;
    osc_min = 11;
    osc_max = 11;
    osc_program();
    apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, 32'd512);
    train_leave_init();
    osc_settings_to_models();
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = OSC_DELAY_BASE + real'(c * NR + r);
        phy.osc_delay_ramp[c][r] = 0.0;
      end
    phy.osc_sigma = 0.0;
    phy.osc_ramp_start = phy.cycle;
    phy.osc_log_enable = 1'b1;
    osc_monitor_on = 1'b1;
    meas_monitor_on = 1'b1;
    osc_enable(1'b1);
    osc_wait_used(3, 100000, "first counts");
    meas_wait_clean(8, 100000);

    // the program's window holds the program and no measurement
    lane = $urandom_range(NL - 1, 0);
    train_program_ranges(2);
    train_prepare(2, 16'hffff);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 32);
    meas_commit();

    // after the code batch of a measurement window
    osc_wait_quiet();
    while (!(dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0] && m_cmd_valid != '0))
      @(posedge clk);
    for (int k = 0; k < 9; k++) begin
      phy.train_rd_lo[lane*9+k] = k == 0 ? 200 : phy.train_rd_lo[lane*9+k] + 20;
      phy.train_rd_hi[lane*9+k] = k == 0 ? 199 : phy.train_rd_hi[lane*9+k] + 20;
    end
    train_copy_eyes();
    phy.osc_delay[train_channel_of(lane)][train_rank_of(lane)] += 6.0;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) train_pending[train_fsp][l][g] = upd_ref.pending[train_fsp][l][g];
    train_prepare(2, 16'hffff);
    train_ref.run();
    if (!train_ref.lane_failed[lane]) test_fail("reference: the lane with a closed bit passes");
    saved_rd = train_ref.saved_word[lane][`FMP_GROUP_RD];
    rev_window_done = 1'b0;
    rev_guard = 1'b1;
    fork
      rev_train_window_watch();
    join_none
    train_start(2, 16'hffff);
    $display("rev: program 2 started at cycle %0d, lane %0d fails", cyc, lane);

    // the deltas of the window are due in the pending copy well before the program ends, and none lands
    while (dfi_phyupd_req) @(posedge clk);
    wait_cycles(200);
    apb_read(`FMP_REG_STATUS, value);
    if (!value[`FMP_STATUS_TRAIN_BUSY_LSB]) test_fail("training ended before the pending copy was read");
    for (int g = 0; g < 3; g += 2) begin
      code_read(train_fsp[1:0], lane[3:0], g[1:0], 1'b0, word);
      if (word !== train_ref.saved_word[lane][g])
        test_fail($sformatf("pending lane %0d group %0d %h while training runs, saved %h", lane, g, word,
                            train_ref.saved_word[lane][g]));
    end
    train_wait_end(4 * cost + 40000);
    while (!rev_window_done) @(posedge clk);
    $display("rev: %0d read-center and %0d oscillator deltas to guarded words", rev_guard_dropped[0],
             rev_guard_dropped[1]);
    if (rev_guard_dropped[0] == 0 || rev_guard_dropped[1] == 0)
      test_fail("the reference predicts no delta of one of the trackers in the guarded time");
    if (rev_phy_errors > 0) test_fail("the PHY does not hold the restored words after the program");
    train_check_events(1'b0);

    // results and errors; the codes are checked at the end, after the trackers' later steps
    apb_read(`FMP_REG_TRAIN_ERR, value);
    if (value[15:0] !== train_ref.train_err)
      test_fail($sformatf("TRAIN_ERR 0x%04h, expected 0x%04h", value[15:0], train_ref.train_err));
    for (int k = 0; k < 3; k++) begin
      meas_ind_read(`FMP_IND_RESULTS, train_fsp * 64 + lane * 4 + k, entry);
      if (entry[71:0] !== train_ref.results_entry[lane][k])
        test_fail($sformatf("results store lane %0d word %0d: %h, expected %h", lane, k, entry[71:0],
                            train_ref.results_entry[lane][k]));
    end

    // the read-center tracker steps the failed lane again from its saved codes
    steps_before = rdc_ref.steps_total;
    applied_before = rdc_ref.applied_total;
    meas_wait_clean(1, 100000);
    for (int i = 0; i < 2000 && rdc_ref.applied_total < applied_before + 8; i++) wait_cycles(32);
    if (rdc_ref.steps_total < steps_before + 8 || rdc_ref.applied_total < applied_before + 8)
      test_fail($sformatf("%0d read-center steps predicted and %0d applied after training, expected 8 or more",
                          rdc_ref.steps_total - steps_before, rdc_ref.applied_total - applied_before));
    for (int k = 1; k < 9; k++)
      if (phy.code_of(lane, `FMP_GROUP_RD, k) <= int'(saved_rd[8*k+:8]))
        test_fail($sformatf("lane %0d RD code %0d is %0d at the PHY, saved %0d, and was not stepped after training",
                            lane, k, phy.code_of(lane, `FMP_GROUP_RD, k), saved_rd[8*k+:8]));
    train_finish();
    osc_finish(32'h1 << `FMP_ERR_TRAIN);
  endtask

  // program 3 with its phymstr window lost

  // every taking lane's codes and results; the DRAM VREF is checked by the caller
  task automatic rev_train_check(logic [31:0] allowed_errors);
    int saved_program;
    saved_program = train_program;
    train_program = 0;
    train_check_results(allowed_errors);
    train_program = saved_program;
  endtask

  // Where the controller drops its acknowledge: right after the first VREF_READ command, whose return the
  // DRAM model drops; right after the last restore beat, so that no restore VREF_WRITE is played; or right after
  // the restore VREF_WRITE command of rank 0, which ends cleanly, so that only the later ranks lose theirs.
  localparam int REV_CUT_READ = 0;
  localparam int REV_CUT_RESTORE = 1;
  localparam int REV_CUT_LATE = 2;

  task automatic rev_vref_cut(int cut);
    int sweep;
    int played;
    int expected_vref;
    bit at_restore;
    logic [31:0] value;
    logic [31:0] allowed;
    set_watchdog(400000);
    at_restore = cut != REV_CUT_READ;
    train_setup(1'b1);
    train_program_ranges(3);
    train_prepare(3, train_lanes);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 256);
    meas_commit();
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    if (at_restore) train_ref.run();
    else train_ref.abort();
    sweep = train_ref.sequences(`FMP_SLOT_VREF_READ) * NR + train_ref.sequences(`FMP_SLOT_TRAIN_WRITE) * NR +
        (train_ref.sequences(`FMP_SLOT_VREF_WRITE) - 1) * NR;
    played = cut == REV_CUT_READ ? 1 : (cut == REV_CUT_LATE ? sweep + 1 : sweep);

    // the first return of the program is the VREF_READ of rank 0 on the lowest channel
    if (cut == REV_CUT_READ) phy.drop_next[train_lowest_ch] = 1;
    train_start(3, train_lanes);
    if (cut == REV_CUT_RESTORE) while (train_beats < train_expected_beats()) @(posedge clk);
    else while (train_events.size() < played) @(posedge clk);
    ctrl.phymstr_cut = 1'b1;
    $display("train: acknowledge dropped at cycle %0d after %s", cyc, cut == REV_CUT_RESTORE ? "the last restore beat" :
             train_event_text(train_events[train_events.size()-1]));
    for (int r = 0; r < NR; r++)
      if (cut != REV_CUT_LATE || r > 0) train_ref.vref_unknown(r, at_restore);
    train_wait_end(4 * train_ref.cost() + 20000);

    // the sequences played
    if (train_events.size() != played)
      test_fail($sformatf("%0d training sequences played, %0d expected", train_events.size(), played));
    if (cut == REV_CUT_LATE && (train_events[sweep].slot != 7 || train_events[sweep].rank != 0 ||
                                train_events[sweep].vref != train_ref.rank_vref[0]))
      test_fail($sformatf("restore sequence %s, expected slot 7 rank 0 vref %0d", train_event_text(train_events[sweep]),
                          train_ref.rank_vref[0]));

    // a window lost before the last restore beat leaves the saved words to a later window
    wait_cycles(200);
    if (!at_restore) meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 40000, "saved words streamed");
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (!value[`FMP_ERR_PROTOCOL]) test_fail("ERR_STATUS.PROTOCOL clear after the acknowledge fell");
    allowed = 32'h1 << `FMP_ERR_PROTOCOL;
    if (cut == REV_CUT_READ) allowed |= 32'h1 << `FMP_ERR_RD_RETURN;
    rev_train_check(allowed);

    // the DRAM VREF after the sweep, and the restore write of rank 0 where it was played
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        expected_vref = train_ref.dram_vref[c][r];
        if (at_restore && train_ch_en[c])
          expected_vref = r == 0 && cut == REV_CUT_LATE ? train_ref.rank_vref[0] :
              train_ref.vref_points[train_ref.vref_points.size()-1];
        if (int'(phy.mode_reg[c][r][TRAIN_VREF_MR]) != expected_vref)
          test_fail($sformatf("DRAM VREF channel %0d rank %0d: %0d, expected %0d", c, r,
                              phy.mode_reg[c][r][TRAIN_VREF_MR], expected_vref));
      end
    train_sync_update_ref();
    train_finish();
  endtask

  // APB code writes by IND_MASK

  // a code write that carries other values in the codes outside the mask; the reference keeps those codes
  task automatic rev_masked_write(int fsp, int lane, int group, logic [71:0] data, logic [8:0] mask);
    logic [71:0] merged;
    logic [71:0] without;
    int size;
    bit apart;
    apb_write(REV_IND_MASK, {23'd0, mask});
    meas_ind_write(`FMP_IND_CODE_PENDING, fsp * 64 + lane * 4 + group, {24'd0, data});
    merged = upd_ref.pending[fsp][lane][group];
    for (int k = 0; k < 9; k++) if (mask[k]) merged[8*k+:8] = data[8*k+:8];

    // A tracker change that may still land can enter the queue behind the write. When it moves no masked
    // code, both orders end in the same word, and the PHY may be sent the write without it in between.
    size = fsp == upd_ref.current_fsp ? upd_ref.history[lane][group].size() : 0;
    if (size >= 2 && upd_ref.may_land_after(upd_ref.history[lane][group][size-1], cyc)) begin
      without = upd_ref.history[lane][group][size-2].value;
      apart = 1'b1;
      for (int k = 0; k < 9; k++)
        if (mask[k] && without[8*k+:8] !== upd_ref.history[lane][group][size-1].value[8*k+:8]) apart = 1'b0;
      if (apart) begin
        for (int k = 0; k < 9; k++) if (mask[k]) without[8*k+:8] = data[8*k+:8];
        upd_ref.code_write(fsp, lane, group, without, cyc);
      end
    end

    upd_ref.code_write(fsp, lane, group, merged, cyc);
    osc_code_written(lane, group);
    if (rdc_ref != null && group == `FMP_GROUP_RD && fsp == upd_ref.current_fsp)
      for (int k = 0; k < 9; k++) if (mask[k]) rdc_ref.code_written(lane, k, int'(data[8*k+:8]));
    apb_write(REV_IND_MASK, {23'd0, REV_MASK_ALL});
  endtask

  // edge-monitor offset written by mask while the oscillator tracker steps the write DQ byte delay
  task automatic rev_mask_osc();
    logic [31:0] value;
    logic [71:0] data;
    logic [71:0] word;
    int lane;
    int offset;
    int steps;
    int other;
    set_watchdog(600000);
    osc_setup();
    osc_coef = 'h8000;
    osc_min = 11;
    osc_max = 11;
    osc_reprogram();
    apb_read(REV_IND_MASK, value);
    if (value != 32'h1ff) test_fail($sformatf("IND_MASK reads 0x%08h after reset, expected 0x000001ff", value));
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = ((c + r) % 2 == 0 ? 1.0 : -1.0) / 4096.0;
    osc_enable();
    osc_wait_used(2, 100000, "first counts");

    // each write comes as the deltas of the last measurement are computed or just after
    for (int i = 0; i < 6; i++) begin
      osc_wait_window_close();
      wait_cycles($urandom_range(40, 0));
      lane = $urandom_range(meas_lanes() - 1, 0);
      offset = $urandom_range(20, 8);
      data = {$urandom, $urandom, $urandom};
      data[8*`FMP_BYTE_EDGE_OFFSET+:8] = offset[7:0];
      steps = osc_ref.steps_total;
      rev_masked_write(meas_fsp, lane, `FMP_GROUP_BYTE, data, 9'h1 << `FMP_BYTE_EDGE_OFFSET);
      osc_wait_used(8, 100000, "counts after a masked write");
      code_read(meas_fsp[1:0], lane[3:0], `FMP_GROUP_BYTE, 1'b0, word);
      if (int'(word[8*`FMP_BYTE_EDGE_OFFSET+:8]) != offset)
        test_fail($sformatf("lane %0d edge-monitor offset %0d after the masked write of %0d", lane,
                            word[8*`FMP_BYTE_EDGE_OFFSET+:8], offset));
      if (word[8*`FMP_BYTE_WDQ+:8] == data[8*`FMP_BYTE_WDQ+:8] &&
          upd_ref.pending[meas_fsp][lane][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8] != data[8*`FMP_BYTE_WDQ+:8])
        test_fail($sformatf("lane %0d write DQ byte code took the value %0d outside the mask", lane,
                            word[8*`FMP_BYTE_WDQ+:8]));
    end
    if (osc_ref.steps_total == 0) test_fail("no oscillator step around the masked writes");

    // an empty mask changes no code and still sends the lane
    lane = $urandom_range(meas_lanes() - 1, 0);
    rev_masked_write(meas_fsp, lane, `FMP_GROUP_WR, {$urandom, $urandom, $urandom}, 9'h0);
    wait_served(20000, "lane of a write with an empty mask");

    // another set point keeps the codes outside the mask in both copies
    other = (meas_fsp + 1) % NF;
    data = {$urandom, $urandom, $urandom};
    code_write(other[1:0], lane[3:0], `FMP_GROUP_RD, data);
    rev_masked_write(other, lane, `FMP_GROUP_RD, ~data, 9'h0a5);
    for (int k = 0; k < 9; k++) if (9'h0a5 & (9'h1 << k)) data[8*k+:8] = ~data[8*k+:8];
    for (int copy = 0; copy < 2; copy++) begin
      code_read(other[1:0], lane[3:0], `FMP_GROUP_RD, copy == 1, word);
      if (word !== data)
        test_fail($sformatf("%s RD word of lane %0d at set point %0d is %h after a masked write, expected %h",
                            copy == 1 ? "active" : "pending", lane, other, word, data));
    end
    osc_finish('0);
  endtask

  // test_enable forces the gated clocks on

  // edges of the gated clocks in low-power cycles; the flat netlist has no such hierarchy
  longint rev_lp_cycles = 0;
  longint rev_lp_edges[3] = '{0, 0, 0};
  longint rev_edges[3] = '{0, 0, 0};

`ifndef FMP_GATE_LEVEL
  always @(posedge clk) if (lp_owner) rev_lp_cycles++;

  always @(posedge dut.u_rdc_clock_gate.gclk) begin
    rev_edges[0]++;
    if (lp_owner) rev_lp_edges[0]++;
  end

  always @(posedge dut.u_osc_clock_gate.gclk) begin
    rev_edges[1]++;
    if (lp_owner) rev_lp_edges[1]++;
  end

  always @(posedge dut.u_seq_clock_gate.gclk) begin
    rev_edges[2]++;
    if (lp_owner) rev_lp_edges[2]++;
  end
`endif

  // edges of each gated clock over a number of cycles
  task automatic rev_count_edges(int cycles, output longint counted[3]);
    longint start[3];
    start = rev_edges;
    wait_cycles(cycles);
    for (int i = 0; i < 3; i++) counted[i] = rev_edges[i] - start[i];
  endtask

  // A self-refresh residency with test_enable low, high and low again, and idle periods before them. Both
  // trackers track with the references checking every port, also in the residency with test_enable high.
  task automatic rev_test_enable();
    string names[3] = '{"read-center", "oscillator", "sequencer"};
    longint counted[3];
    longint cycles;
    longint edges[3];
    bit forced;
    set_watchdog(500000);
    lp_map_reset();
    osc_setup();
    lp_config(8, 128, 8, 32);
    osc_enable(1'b1);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, rdc_ref.int_min < osc_min ? rdc_ref.int_min : osc_min,
                    rdc_ref.int_max < osc_max ? rdc_ref.int_max : osc_max, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    meas_wait_clean(1, 200000);

    for (int phase = 0; phase < 3; phase++) begin
      forced = phase == 1;
      meas_wait_window_end();
      wait_cycles(16);
      lp_wait_idle(20000, "before self-refresh");

      // idle: the sequencer's clock stops unless forced
      scan_test_enable = forced;
      wait_cycles(2);
      rev_count_edges(64, counted);
      if (forced && (counted[0] != 64 || counted[1] != 64 || counted[2] != 64))
        test_fail($sformatf("test_enable high: %0d, %0d and %0d edges of the gated clocks in 64 cycles", counted[0],
                            counted[1], counted[2]));
      if (!forced && counted[2] != 0)
        test_fail($sformatf("test_enable low: %0d edges of the idle sequencer's clock in 64 cycles", counted[2]));

      cycles = rev_lp_cycles;
      edges = rev_lp_edges;
      lp_enter(1'b1, 1'b1, 4'd2, 6000);
      cycles = rev_lp_cycles - cycles;
      for (int i = 0; i < 3; i++) begin
        edges[i] = rev_lp_edges[i] - edges[i];
        $display("rev: test_enable %0d, %s clock %0d edges in %0d low-power cycles", forced, names[i], edges[i],
                 cycles);
        if (forced && edges[i] != cycles)
          test_fail($sformatf("test_enable high: %s clock ran %0d of %0d low-power cycles", names[i], edges[i],
                              cycles));
        if (!forced && 20 * edges[i] > cycles)
          test_fail($sformatf("test_enable low: %s clock ran %0d of %0d low-power cycles", names[i], edges[i], cycles));
      end
      if (cycles < 1000) test_fail($sformatf("residency of %0d cycles", cycles));

      // tracking goes on as the references predict once test_enable is low again
      scan_test_enable = 1'b0;
      meas_wait_clean(2, 100000);
    end
    scan_test_enable = 1'b0;
    osc_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  function automatic int rev_beat_lane();
    return (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
  endfunction

  // One RD code written by mask while the read-center step of that code waits in the queue behind a ctrlupd
  // stream. The step is cancelled, the bit's hold ends, and the next measurement steps the written code.
  task automatic rev_mask_queued();
    int lane;
    int k;
    int written;
    int last_lane;
    int steps_before;
    int clean;
    longint closed;
    longint acked;
    longint entered;
    longint stream_end;
    logic [71:0] data;
    logic [71:0] merged;
    logic [71:0] word;
    logic [31:0] value;
    set_watchdog(400000);
    meas_setup(128, 0.0, 0.0, 1'b0);
    phy.edge_sigma = 0.0;
    lane = $urandom_range(meas_lanes() - 1, 0);
    k = $urandom_range(8, 0);
    written = 120;
    last_lane = meas_lanes() - 1;

    // only the chosen bit sits off its eye center, so its measurement gives one delta of one step
    phy.set_center(lane, k, 133.0);
    apb_write(`FMP_REG_AGE_SOFT, 32'd3000);
    apb_write(`FMP_REG_AGE_HARD, 32'd3500);
    apb_write(`FMP_REG_AGE_MAX, 32'd4000);
    apb_write(`FMP_REG_RDC_INTERVAL, {16'(NL > 2 ? 24 : 4), 3'd0, 5'd11, 3'd0, 5'd11});
    // the measurement phyupd must rise while the lanes written below are younger than its raise
    // limit, which counts the window, so the window is 512 cycles
    apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, 32'd512);
    rdc_ref.int_min = 11;
    rdc_ref.int_max = 11;
    meas_commit();

    // every lane dirty ahead of the measurement phyupd, which streams none of them
    for (int l = 0; l < meas_lanes(); l++)
      rev_masked_write(meas_fsp, l, `FMP_GROUP_WR, {$urandom, $urandom, $urandom}, 9'h0);
    meas_enable();

    // the write is staged in the measurement window, all but its control write
    wait (dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0]);
    data = {$urandom, $urandom, $urandom};
    data[8*k+:8] = written[7:0];
    apb_write(REV_IND_MASK, {23'd0, 9'h1 << k});
    meas_ind_addr(`FMP_IND_CODE_PENDING, meas_fsp * 64 + lane * 4 + `FMP_GROUP_RD);
    apb_write(`FMP_REG_IND_DATA, data[31:0]);
    apb_write(`FMP_REG_IND_DATA + 4, data[63:32]);
    apb_write(`FMP_REG_IND_DATA + 8, {24'd0, data[71:64]});
    if (!(dfi_phyupd_req && dfi_phyupd_ack)) test_fail("the measurement window closed before the write was staged");

    // a ctrlupd as soon as the measurement window closes streams every lane
    while (dfi_phyupd_req) @(posedge clk);
    closed = cyc;
    while (dfi_phyupd_ack) @(posedge clk);
    fork
      ctrl.ctrlupd(64);
    join_none
    while (!dfi_ctrlupd_ack && cyc - closed < 64) @(posedge clk);
    if (!dfi_ctrlupd_ack) test_fail("the ctrlupd after the measurement was not acknowledged");
    acked = cyc;
    if (rdc_ref.pending_step[lane][k] != 1 || rdc_ref.steps_total != 1)
      test_fail($sformatf("the measurement gave %0d steps, expected one on lane %0d bit %0d", rdc_ref.steps_total,
                          lane, k));

    // nothing lands during the stream, so the bit's beat in it carries the code from before the step
    fork
      begin
        stream_end = cyc;
        while (dfi_ctrlupd_ack) begin
          if (m_code_valid) begin
            stream_end = cyc;
            if (rev_beat_lane() == lane && m_code_group == `FMP_GROUP_RD && int'(m_code_data[8*k+:8]) != 128)
              test_fail($sformatf("lane %0d RD code %0d is %0d in the batch, so its step landed before the stream",
                                  lane, k, m_code_data[8*k+:8]));
          end
          @(posedge clk);
        end
      end
    join_none

    // the control write goes out with the first beat of the lane before the last, so it enters the queue inside
    // the stream
    do @(posedge clk); while (!(m_code_valid && rev_beat_lane() == last_lane - 1) && dfi_ctrlupd_ack);
    if (!dfi_ctrlupd_ack) test_fail("the ctrlupd window ended before its last lanes");
    apb_write(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
    entered = apb_done_cycle - 1;
    merged = upd_ref.pending[meas_fsp][lane][`FMP_GROUP_RD];
    merged[8*k+:8] = written[7:0];
    upd_ref.code_write(meas_fsp, lane, `FMP_GROUP_RD, merged, apb_done_cycle);
    rdc_ref.code_written(lane, k, written);
    apb_write(REV_IND_MASK, {23'd0, REV_MASK_ALL});
    while (dfi_ctrlupd_ack) @(posedge clk);
    $display("rev: lane %0d RD code %0d written to %0d, window closed %0d, ctrlupd %0d, write in queue %0d, last beat %0d",
             lane, k, written, closed, acked, entered, stream_end);
    if (entered > stream_end)
      test_fail($sformatf("the write entered the queue at cycle %0d, after the stream ended at %0d", entered,
                          stream_end));

    // the written value alone reaches the PHY before the next measurement
    wait_cycles(upd_ref.land_slack);
    while (ctrl.ctrlupd_busy) @(posedge clk);
    ctrl.ctrlupd(64);
    if (phy.code_of(lane, `FMP_GROUP_RD, k) != written)
      test_fail($sformatf("lane %0d RD code %0d is %0d at the PHY after the write, expected %0d", lane, k,
                          phy.code_of(lane, `FMP_GROUP_RD, k), written));

    // the next measurement steps the written code, and a ctrlupd sends it
    clean = rdc_ref.clean_measurements;
    steps_before = rdc_ref.steps_total;
    while (rdc_ref.clean_measurements == clean) @(posedge clk);
    if (rdc_ref.steps_total != steps_before + 1) test_fail("the measurement after the write did not step the bit again");
    wait_cycles(meas_land_slack);
    while (ctrl.ctrlupd_busy) @(posedge clk);
    ctrl.ctrlupd(64);
    for (int i = 0; i < 400 && phy.code_of(lane, `FMP_GROUP_RD, k) != written + 1; i++) wait_cycles(16);
    if (phy.code_of(lane, `FMP_GROUP_RD, k) != written + 1)
      test_fail($sformatf("lane %0d RD code %0d is %0d at the PHY, expected %0d after the written %0d and one step",
                          lane, k, phy.code_of(lane, `FMP_GROUP_RD, k), written + 1, written));
    code_read(meas_fsp[1:0], lane[3:0], `FMP_GROUP_RD, 1'b0, word);
    if (int'(word[8*k+:8]) != written + 1)
      test_fail($sformatf("pending RD code %0d of lane %0d is %0d, expected %0d", k, lane, word[8*k+:8], written + 1));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value[`FMP_ERR_STATUS_DELTA_STALE_LSB]) test_fail("the cancelled step set ERR_STATUS.DELTA_STALE");
    meas_finish('0);
    upd_finish(40000);
  endtask

  task automatic run_rev_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "rev_osc_clamp_high": rev_osc_clamp_turn(1'b1);
      "rev_osc_clamp_low": rev_osc_clamp_turn(1'b0);
      "rev_rdc_boot_fsp": rev_rdc_boot_fsp();
      "rev_vref_lost_read": rev_vref_cut(REV_CUT_READ);
      "rev_vref_restore_cut": rev_vref_cut(REV_CUT_RESTORE);
      "rev_vref_restore_late": rev_vref_cut(REV_CUT_LATE);
      "rev_mask_osc": rev_mask_osc();
      "rev_mask_queued": rev_mask_queued();
      "rev_train_guard": rev_train_guard();
      "rev_test_enable": begin
        lp_ref = new(upd_ref);
        lp_ref.trace = trace;
        traffic_stop = 1'b0;
        rev_test_enable();
      end
      default: found = 1'b0;
    endcase
  endtask
