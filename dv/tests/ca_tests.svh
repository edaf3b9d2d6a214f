  // command-bus training firmware
  localparam int CA_ENTRY_ENTER = 48;
  localparam int CA_ENTRY_PATTERN = 50;
  localparam int CA_ENTRY_EXIT = 52;
  localparam int CA_PATTERN_INDEX = 5;
  localparam logic [71:0] CA_PATTERN_WORD = 72'h3a_c5_5c_a3_69_96_0f_f0_b4;

  // eyes and settings of the tracking runs
  localparam real CA_NARROW = 7.0;
  localparam real CA_WIDE = 16.0;

  int ca_len_enter = 8;
  int ca_len_pattern = 24;
  int ca_len_exit = 8;
  bit ca_monitor_on = 1'b0;
  bit ca_trace = $test$plusargs("CA_TRACE");
  bit ca_fw_program = 1'b0;
  bit ca_periodic = 1'b0;
  bit ca_expect_clean = 1'b1;
  int ca_code_slack = 1;
  logic [3:0] ca_requested = '0;

  // retrains as seen at the command port
  int ca_sent_enters[4][2];
  int ca_sent_exits[4][2];
  int ca_retrains[4];
  int ca_clean_ends[4];
  bit ca_running[4];
  longint ca_run_start[4];
  longint ca_last_end[4];
  logic [71:0] ca_saved[4];
  real ca_eye_center[4][2][8];
  real ca_eye_width[4][2][8];
  real ca_delay_at_ref[4];
  real ca_delay_at_start[4];
  real ca_moved_at_start[4];
  longint ca_due_lag[4];
  int ca_late_limit = 60000;
  bit ca_window_trained = 1'b0;
  longint ca_last_update_beat = -1;
  int ca_last_update_window = -1;
  int ca_lane_after_ca = 0;
  int ca_lp_acks_dirty = 0;
  logic ca_lp_ack_prev = 1'b0;
  logic ca_window_prev = 1'b0;
  int ca_group3_beats = 0;
  int ca_programs5 = 0;
  int ca_end_pending[4];
  bit ca_taking[4];
  int ca_cut_unknown = 0;
  longint ca_last_start = 0;

  // cover events, one cycle each
  localparam int CA_COVER_UPDATE_PHYUPD = 0;
  localparam int CA_COVER_UPDATE_PHYMSTR = 1;
  localparam int CA_COVER_START = 2;
  localparam int CA_COVER_CLEAN = 3;
  localparam int CA_COVER_FAILED = 4;
  localparam int CA_COVER_UNKNOWN = 5;
  localparam int CA_COVER_FW_HELD = 6;
  localparam int CA_COVER_LP_DIRTY = 7;
  localparam int CA_COVER_FREQ_STREAM = 8;
  localparam int CA_COVER_DISARMED = 9;
  bit ca_hit[10];
  int ca_phymstr_updates = 0;

  always @(posedge clk) begin
    for (int i = 0; i < 10; i++) begin
      ca_cover_events[i] <= ca_hit[i];
      ca_hit[i] = 1'b0;
    end
  end
  int ca_abs_first = 116;
  int ca_abs_last = 140;
  int ca_abs_step = 1;

  // reset: the reference starts over, the DRAM keeps its state
  function automatic void ca_reset_seen();
    if (ca_ref != null) ca_ref.reset_all();
    for (int c = 0; c < 4; c++) ca_running[c] = 1'b0;
    inv.retrain_on = 1'b0;
  endfunction

  // every group-3 beat of the code bus
  function automatic void ca_beat(longint cycle, int channel, int rank, int byte_index, logic [71:0] data);
    ca_group3_beats++;
    if (rank != 0 || byte_index != 0 || channel >= NC) begin
      ca_ref.fail($sformatf("cycle %0d: CA beat at channel %0d rank %0d byte %0d, only rank 0 byte 0 names a CA word",
                            cycle, channel, rank, byte_index));
      return;
    end
    if (ca_fw_program || ca_window_trained || ca_running[channel]) begin
      ca_ref.training_beats++;
      if (ca_running[channel] && !ca_taking[channel]) begin
        ca_taking[channel] = 1'b1;
        ca_taking_checks(channel);
      end
      return;
    end
    if (upd_ref.lane_in_progress >= 0)
      ca_ref.fail($sformatf("cycle %0d: CA beat of channel %0d inside the beats of lane %0d", cycle, channel,
                            upd_ref.lane_in_progress));
    ca_ref.update_beat(cycle, channel, data, window_kind_now, window_kind_now >= 0);
    if (window_kind_now == WIN_PHYUPD) ca_hit[CA_COVER_UPDATE_PHYUPD] = 1'b1;
    if (window_kind_now == WIN_PHYMSTR) begin
      ca_hit[CA_COVER_UPDATE_PHYMSTR] = 1'b1;
      ca_phymstr_updates++;
    end
    if (window_kind_now == WIN_INIT) ca_hit[CA_COVER_FREQ_STREAM] = 1'b1;
    ca_last_update_beat = cycle;
    ca_last_update_window = ca_window_id();
  endfunction

  function automatic int ca_window_id();
    int id;
    id = 0;
    for (int k = 0; k < 6; k++) id += window_count[k];
    return id;
  endfunction

  // port monitor of the command-bus training
  always @(posedge clk) begin : ca_monitor
    logic [63:0] word;
    logic [3:0] op;
    int rank;
    bit window_now;
    bit entered;
    logic [3:0] ended;
    bit clean;
    if (rst_n && ca_ref != null) begin
      if (!test_done && !ref_continue && ca_ref.errors > 0) test_fail(ca_ref.first_error);
      window_now = window_kind_now >= 0;
      if (!window_now && ca_window_prev) ca_window_trained = 1'b0;
      ca_window_prev <= window_now;

      // lanes first, then CA units, in one batch
      if (m_code_valid && m_code_group != `FMP_GROUP_CA && window_now && ca_last_update_window == ca_window_id() &&
          window_kind_now != WIN_INIT && window_kind_now != WIN_LOWPOWER && !upd_ref_paused)
        ca_ref.fail($sformatf("cycle %0d: lane beat after a CA beat in the same window", cyc));

      // L6: no residency while a CA unit is dirty
      if ((dfi_lp_ctrl_ack || dfi_lp_data_ack) && !ca_lp_ack_prev && ca_ref.any_dirty()) begin
        ca_lp_acks_dirty++;
        ca_ref.fail($sformatf("cycle %0d: low power acknowledged with a CA unit dirty", cyc));
      end
      ca_lp_ack_prev <= dfi_lp_ctrl_ack || dfi_lp_data_ack;
      if ((dfi_lp_ctrl_req || dfi_lp_data_req) && !dfi_lp_ctrl_ack && !dfi_lp_data_ack && ca_ref.any_dirty())
        ca_hit[CA_COVER_LP_DIRTY] = 1'b1;
      inv.ca_dirty = ca_ref.any_dirty();
      ca_ref.age_check(cyc);

      if (upd_ref.current_fsp != ca_ref.current_fsp) ca_ref.set_point_changed(upd_ref.current_fsp, cyc);

      if (osc_ref != null)
        while (osc_ref.filter_events.size() > 0) begin
          fmp_ref_osc::filter_event_t entry;
          entry = osc_ref.filter_events.pop_front();
          ca_ref.filter_event(entry.cycle, entry.fsp, entry.channel, entry.rank, entry.taps, entry.load);
        end

      entered = 1'b0;
      for (int c = 0; c < NC; c++) begin
        if (!m_cmd_valid[c]) continue;
        word = m_cmd_data[c*`FMP_CMD_W+:`FMP_CMD_W];
        op = word[ENC_OP_LSB+:ENC_OP_W];
        rank = NR > 1 ? int'(word[ENC_RANK_BIT]) : 0;
        if (op == ENC_CA_ENTER) begin
          ca_sent_enters[c][rank]++;
          if (window_now) ca_window_trained = 1'b1;
          if (rank == 0) begin
            ca_start(c);
            entered = 1'b1;
          end
        end
        if (op == ENC_CA_EXIT) begin
          ca_sent_exits[c][rank]++;
          if (rank == NR - 1) ca_end_pending[c] = 1;
        end
      end

      if (entered && ca_fw_program) ca_programs5++;

      // an end is judged once the exit has reached the DRAM, and a retrain as a whole
      ended = '0;
      clean = 1'b1;
      for (int c = 0; c < NC; c++)
        if (ca_end_pending[c] > 0 && ++ca_end_pending[c] > 4) begin
          ca_end_pending[c] = 0;
          if (ca_running[c] && ca_taking[c]) begin
            ended[c] = 1'b1;
            ca_end(c);
            if (ca_ref.channel_failed[c]) clean = 1'b0;
          end
          ca_running[c] = 1'b0;
        end
      if (ended != '0 && ca_fw_program && clean) ca_ref.program_clean(ended);
      if (ended != '0 && !ca_fw_program) begin
        ca_ref.retrain_end(ended, clean);
        for (int c = 0; c < NC; c++)
          if (ended[c]) begin
            if (clean) begin
              ca_clean_ends[c]++;
              ca_hit[CA_COVER_CLEAN] = 1'b1;
              ca_delay_at_ref[c] = phy.osc_true_delay(c, 0, phy.cycle);
            end else begin
              ca_hit[CA_COVER_FAILED] = 1'b1;
            end
            if (ca_ref.disarmed[c]) ca_hit[CA_COVER_DISARMED] = 1'b1;
          end
      end

      // a due channel is served within the bound of a wait and a window
      if (ca_monitor_on && !ca_fw_program)
        for (int c = 0; c < NC; c++)
          if (ca_ref.due[c] && !ca_ref.disarmed[c] && !ca_ref.nofit && !ca_running[c] &&
              cyc - ca_ref.due_since[c] > ca_late_limit && cyc - ca_last_end[c] > ca_late_limit)
            ca_ref.fail($sformatf("channel %0d due since cycle %0d (drift %0d taps, DRIFT %0d), no retrain by cycle %0d",
                                  c, ca_ref.due_since[c], ca_ref.drift_of(ca_ref.current_fsp, c), ca_ref.drift, cyc));
    end
  end

  // every enabled channel sees the CA_ENTER; a channel takes part once a training beat names it
  function automatic void ca_start(int channel);
    if (ca_trace) $display("ca: cycle %0d: CA_ENTER of channel %0d, due %0d, requested %0d", cyc, channel,
                           ca_ref.due[channel], ca_requested[channel]);
    ca_running[channel] = 1'b1;
    ca_taking[channel] = 1'b0;
    ca_run_start[channel] = cyc;
    ca_saved[channel] = phy.ca_word[channel];
    ca_delay_at_start[channel] = phy.osc_true_delay(channel, 0, phy.cycle);
    for (int r = 0; r < NR; r++)
      for (int k = 0; k < 8; k++) begin
        ca_eye_center[channel][r][k] = phy.ca_center(channel, r, k);
        ca_eye_width[channel][r][k] = phy.ca_width[channel][r][k];
      end
  endfunction

  function automatic void ca_taking_checks(int channel);
    if (ca_fw_program) return;
    ca_moved_at_start[channel] = ca_delay_at_start[channel] - ca_delay_at_ref[channel];
    ca_due_lag[channel] = ca_ref.due[channel] ? cyc - ca_ref.due_since[channel] : -1;
    if (ca_trace) $display("ca: cycle %0d: channel %0d takes part, due since %0d, drift %0d, true drift %0.2f", cyc,
                           channel, ca_ref.due_since[channel], ca_ref.drift_of(ca_ref.current_fsp, channel),
                           ca_moved_at_start[channel]);
    ca_retrains[channel]++;
    ca_hit[CA_COVER_START] = 1'b1;
    if (ca_periodic && channel == 0 && ca_retrains[0] > 2) begin
      if (cyc - ca_last_start > (64'd1 << ca_ref.max_exp) + 4096 || cyc - ca_last_start + 4096 < (64'd1 << ca_ref.max_exp))
        ca_ref.fail($sformatf("cycle %0d: periodic retrain %0d cycles after the last, CA_TRACK.MAX_EXP %0d", cyc,
                              cyc - ca_last_start, ca_ref.max_exp));
    end
    if (channel == 0) ca_last_start = cyc;
    if (ca_monitor_on && !ca_periodic && !ca_ref.due[channel] && !ca_requested[channel])
      ca_ref.fail($sformatf("cycle %0d: retrain of channel %0d with no due reason (drift %0d taps, DRIFT %0d)", cyc,
                            channel, ca_ref.drift_of(ca_ref.current_fsp, channel), ca_ref.drift));
    if (ca_monitor_on && (ca_ref.disarmed[channel] || ca_ref.nofit))
      ca_ref.fail($sformatf("cycle %0d: retrain of channel %0d while %s", cyc, channel,
                            ca_ref.nofit ? "RETRAIN_STATUS.NOFIT is set" : "the channel is disarmed"));
    ca_requested[channel] = 1'b0;
  endfunction

  // the relative sweep against the eyes as they stood at the start
  function automatic void ca_end(int channel);
    real centers[2][8];
    real widths[2][8];
    real error;
    logic [71:0] now;
    ca_last_end[channel] = cyc;
    centers = ca_eye_center[channel];
    widths = ca_eye_width[channel];
    ca_ref.train_channel(channel, ca_saved[channel], !ca_fw_program, ca_abs_first, ca_abs_last, ca_abs_step, centers,
                         widths);
    now = phy.ca_word[channel];
    if (ca_trace) $display("ca: cycle %0d: end of channel %0d, saved %h, at the PHY %h, reference %h, failed %0d", cyc,
                           channel, ca_saved[channel], now, ca_ref.result_word[channel], ca_ref.channel_failed[channel]);
    for (int k = 0; k < 7 + NR; k++) begin
      error = real'(now[8*k+:8]) - real'(ca_ref.result_word[channel][8*k+:8]);
      if (error < 0.0) error = -error;
      if (error > real'(ca_code_slack))
        ca_ref.fail($sformatf("cycle %0d: channel %0d code %0d at %0d after program 5, reference %0d", cyc, channel, k,
                              now[8*k+:8], ca_ref.result_word[channel][8*k+:8]));
    end
    if (!ca_ref.channel_failed[channel]) ca_ref.trained_word(ca_ref.current_fsp, channel, now);
    if (ca_fw_program || ca_ref.channel_failed[channel]) return;
    if (ca_expect_clean && phy.ca_worst_error(channel) > real'(ca_ref.step) + 0.5)
      ca_ref.fail($sformatf("cycle %0d: channel %0d code %0.1f taps from its modelled center after a retrain", cyc,
                            channel, phy.ca_worst_error(channel)));
  endfunction

  // registers

  function automatic logic [31:0] ca_track_word(int drift, int max_exp, int span, int step);
    logic [31:0] value;
    value = '0;
    value[`FMP_CA_TRACK_DRIFT_LSB+:8] = drift[7:0];
    value[`FMP_CA_TRACK_MAX_EXP_LSB+:5] = max_exp[4:0];
    value[`FMP_CA_TRACK_SPAN_LSB+:8] = span[7:0];
    value[`FMP_CA_TRACK_STEP_LSB+:4] = step[3:0];
    return value;
  endfunction

  task automatic ca_configure(int drift, int max_exp, int span, int step, int backoff = 4096, int strikes = 3);
    ca_ref.drift = drift;
    ca_ref.max_exp = max_exp;
    ca_ref.span = span;
    ca_ref.step = step;
    ca_ref.backoff = backoff;
    ca_ref.strikes_max = strikes;
    ca_ref.window = cfg_phymstr_window;
    apb_write(`FMP_REG_CA_TRACK, ca_track_word(drift, max_exp, span, step));
    apb_write(`FMP_REG_RETRAIN, (strikes << `FMP_RETRAIN_STRIKES_LSB) | backoff[15:0]);
    meas_commit();
    ca_ref.window = cfg_phymstr_window;
    ca_ref.commit();

    // the fit check of the largest retrain settles within 64 cycles of the commit
    wait_cycles(64);
  endtask

  // RETRAIN_CTRL.REQ: an APB write of a CA word marks its reference, so the first retrain is asked for
  task automatic ca_request(logic [3:0] channels);
    ca_requested |= channels;
    apb_write(`FMP_REG_RETRAIN_CTRL, 32'(channels) << `FMP_RETRAIN_CTRL_REQ_LSB);
    ca_ref.request(apb_done_cycle, channels);
    if (ca_trace) $display("ca: cycle %0d: REQ 0x%0h", apb_done_cycle, channels);
  endtask

  function automatic logic [3:0] ca_all_channels();
    return 4'((1 << NC) - 1);
  endfunction

  function automatic logic [31:0] ca_ctrl_value(bit ca_en, bit osc_en);
    logic [31:0] value;
    value = osc_ctrl_value(osc_en, 1'b0);
    value[`FMP_CTRL_CA_TRACK_EN_LSB] = ca_en;
    return value;
  endfunction

  task automatic ca_enable(bit ca_en, bit osc_en);
    apb_write(`FMP_REG_CTRL, ca_ctrl_value(ca_en, osc_en));
    if (osc_en && !osc_ref.armed) osc_ref.arm();
    if (!osc_en && osc_ref.armed) osc_ref.disarm();
    ca_ref.enable(apb_done_cycle, ca_en);
    inv.retrain_on = ca_en;
  endtask

  task automatic ca_slot(int slot, int start, int length);
    logic [31:0] value;
    value = '0;
    value[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = start[7:0];
    value[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = length[15:0];
    apb_write(`FMP_REG_SLOT + 4 * slot, value);
    ca_ref.slot_len[slot] = length;
  endtask

  // slots 10, 11 and 12: enter, one capture of the CA pattern, exit, each under the rank select
  task automatic ca_firmware();
    meas_ind_write(`FMP_IND_PATTERN, CA_PATTERN_INDEX, {24'd0, CA_PATTERN_WORD});
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.load_pattern(c, r, CA_PATTERN_INDEX, CA_PATTERN_WORD);
    meas_ind_write(`FMP_IND_CMDTAB, CA_ENTRY_ENTER,
                   {13'd0, enc_entry(enc_ca_enter(), 0, 1'b1, 1'b0, 1'b0, 0, 1'b1, 1'b0, 0)});
    meas_ind_write(`FMP_IND_CMDTAB, CA_ENTRY_PATTERN,
                   {13'd0, enc_entry(enc_ca_pattern(CA_PATTERN_INDEX), 0, 1'b1, 1'b0, 1'b1, CA_PATTERN_INDEX, 1'b1,
                                     1'b0, int'(`FMP_KIND_PATTERN))});
    meas_ind_write(`FMP_IND_CMDTAB, CA_ENTRY_EXIT,
                   {13'd0, enc_entry(enc_ca_exit(), 0, 1'b1, 1'b0, 1'b0, 0, 1'b1, 1'b0, 0)});
    ca_slot(`FMP_SLOT_CA_ENTER, CA_ENTRY_ENTER, ca_len_enter);
    ca_slot(`FMP_SLOT_CA_PATTERN, CA_ENTRY_PATTERN, ca_len_pattern);
    ca_slot(`FMP_SLOT_CA_EXIT, CA_ENTRY_EXIT, ca_len_exit);
  endtask

  // A CA word over APB, checked for refusal here so that the message names the rule.
  task automatic ca_word_write(int fsp, int channel, logic [71:0] data, bit expect_refusal = 1'b0);
    logic [31:0] rdata;
    bit err;
    logic [31:0] index;
    index = code_index(fsp[1:0], 4'(ca_ref.lane_of(channel)), `FMP_GROUP_CA, 1'b0);
    apb_write(`FMP_REG_IND_ADDR, index);
    apb_write(`FMP_REG_IND_DATA, data[31:0]);
    apb_write(`FMP_REG_IND_DATA + 4, data[63:32]);
    apb_write(`FMP_REG_IND_DATA + 8, {24'd0, data[71:64]});
    apb_access(1'b1, `FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK, rdata, err);
    if (expect_refusal) begin
      if (!err) test_fail($sformatf("group-3 write at lane %0d accepted, only a channel's rank 0 byte 0 lane has one",
                                    ca_ref.lane_of(channel)));
      return;
    end
    if (err)
      test_fail($sformatf("CA word of channel %0d set point %0d refused (indirect index 0x%03h, group 3)", channel, fsp,
                          ca_ref.index_of(fsp, channel)));
    ca_ref.code_write(fsp, channel, data, apb_done_cycle);
  endtask

  task automatic ca_word_read(int fsp, int channel, bit active, output logic [71:0] data);
    logic [31:0] word;
    apb_write(`FMP_REG_IND_ADDR, code_index(fsp[1:0], 4'(ca_ref.lane_of(channel)), `FMP_GROUP_CA, active));
    apb_write(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    apb_read(`FMP_REG_IND_DATA, word);
    data[31:0] = word;
    apb_read(`FMP_REG_IND_DATA + 4, word);
    data[63:32] = word;
    apb_read(`FMP_REG_IND_DATA + 8, word);
    data[71:64] = word[7:0];
  endtask

  // codes at the centers a sweep finds
  function automatic logic [71:0] ca_centered_word(int channel);
    logic [71:0] word;
    word = '0;
    for (int k = 0; k < 7; k++) word[8*k+:8] = 8'($rtoi(phy.ca_common_center(channel, k) + 0.5));
    for (int r = 0; r < NR; r++) word[8*(7+r)+:8] = 8'($rtoi(phy.ca_center(channel, r, 7) + 0.5));
    return word;
  endfunction

  task automatic ca_wait_applied(int limit, string what);
    longint start;
    bit done;
    start = cyc;
    forever begin
      done = 1'b1;
      for (int c = 0; c < NC; c++)
        if (ca_ref.valid[ca_ref.current_fsp][c] &&
            (!phy.ca_known[c] || phy.ca_word[c] !== ca_ref.pending[ca_ref.current_fsp][c]))
          done = 1'b0;
      if (done) return;
      if (cyc - start > limit)
        test_fail($sformatf("%s: CA words not at the PHY within %0d cycles (a dirty CA unit must raise phyupd at once)",
                            what, limit));
      wait_cycles(16);
    end
  endtask

  // the block up with the oscillator firmware, CA eyes around 128 and centered CA words
  task automatic ca_setup(real width, int skew = 2, bit leave_init = 1'b1);
    set_watchdog(600000);
    if (leave_init) begin
      osc_setup();
    end else begin
      osc_ref = new(NC, NR);
      meas_setup(128, 0.5, 0.0, 1'b0, 1'b0, 1'b0);
    end
    osc_ref.filter_log = 1'b1;
    ca_monitor_on = 1'b0;
    for (int c = 0; c < NC; c++) begin
      ca_last_end[c] = 0;
      ca_end_pending[c] = 0;
      for (int r = 0; r < NR; r++) begin
        ca_sent_enters[c][r] = 0;
        ca_sent_exits[c][r] = 0;
        for (int k = 0; k < 8; k++) begin
          phy.ca_base[c][r][k] = 128.0 + real'($urandom_range(2 * skew, 0)) - real'(skew);
          phy.ca_width[c][r][k] = width;
        end
      end
    end
    phy.ca_anchor_now();
    ca_firmware();
    for (int c = 0; c < NC; c++) ca_word_write(upd_ref.current_fsp, c, ca_centered_word(c));
    ca_wait_applied(20000, "setup");
    phy.ca_check = 1'b1;
    apb_write(`FMP_REG_ERR_IRQ_EN, 32'h3ffff);
  endtask

  task automatic ca_set_ramp(real taps_per_cycle);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = phy.osc_true_delay(c, r, phy.cycle);
        phy.osc_delay_ramp[c][r] = taps_per_cycle;
      end
    phy.osc_ramp_start = phy.cycle;
  endtask

  // a faster filter, so that its lag stays well under a tap at the ramps used here
  task automatic ca_fast_filter();
    osc_coef = 'h8000;
    osc_max = osc_min;
    osc_reprogram();
  endtask

  function automatic int ca_total(int counts[4]);
    int sum;
    sum = 0;
    for (int c = 0; c < NC; c++) sum += counts[c];
    return sum;
  endfunction

  task automatic ca_wait_retrains(int channel, int count, int limit, string what);
    longint start;
    start = cyc;
    while (ca_retrains[channel] < count || ca_running[channel]) begin
      if (cyc - start > limit)
        test_fail($sformatf("%s: %0d of %0d retrains of channel %0d within %0d cycles (%s)", what,
                            ca_retrains[channel], count, channel, limit, ca_ref.summary()));
      wait_cycles(64);
    end
  endtask

  function automatic bit ca_all_ended(int count);
    for (int c = 0; c < NC; c++) if (ca_retrains[c] < count || ca_running[c]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic ca_wait_idle(int limit);
    longint start;
    start = cyc;
    while (dfi_phymstr_req || dfi_phymstr_ack || ca_running[0] || ca_running[NC-1]) begin
      if (cyc - start > limit) test_fail($sformatf("retrain still running after %0d cycles", limit));
      @(posedge clk);
    end

    // the program ends after its window, once the restore has reached the code store
    meas_wait_reg(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_BUSY_MASK, 32'h0, limit, "end of the retrain's program");
  endtask

  task automatic ca_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected, string what);
    logic [31:0] value;
    bit err;
    apb_access(1'b0, addr, '0, value, err);
    if (err) test_fail($sformatf("%s: read of register 0x%03h refused", what, addr));
    if ((value & mask) != (expected & mask))
      test_fail($sformatf("%s: register 0x%03h reads 0x%08h under mask 0x%08h, expected 0x%08h", what, addr, value,
                          mask, expected & mask));
  endtask

  // CA tracking off, words checked at the PHY and in both copies, then the common end
  task automatic ca_finish(logic [31:0] allowed_errors);
    logic [71:0] data;
    ca_monitor_on = 1'b0;
    ca_enable(1'b0, osc_ref.armed);
    ca_wait_idle(20000);
    wait_cycles(64);
    ca_wait_applied(20000, "end of test");
    for (int c = 0; c < NC; c++) begin
      if (!ca_ref.valid[ca_ref.current_fsp][c]) continue;
      ca_word_read(ca_ref.current_fsp, c, 1'b1, data);
      if (data !== ca_ref.pending[ca_ref.current_fsp][c])
        test_fail($sformatf("active CA word of channel %0d reads %h, expected %h", c, data,
                            ca_ref.pending[ca_ref.current_fsp][c]));
      ca_word_read(ca_ref.current_fsp, c, 1'b0, data);
      if (data !== ca_ref.pending[ca_ref.current_fsp][c])
        test_fail($sformatf("pending CA word of channel %0d reads %h, expected %h", c, data,
                            ca_ref.pending[ca_ref.current_fsp][c]));
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        if (phy.ca_mode[c][r]) test_fail($sformatf("channel %0d rank %0d left in command-bus training", c, r));
    if (phy.ca_bad_beats > 0) test_fail($sformatf("%0d CA beats at a lane other than rank 0 byte 0", phy.ca_bad_beats));
    $display("ca: %s, retrains %0d, clean %0d, firmware programs %0d, %0d group-3 beats (%0d training)",
             ca_ref.summary(), ca_total(ca_retrains), ca_total(ca_clean_ends), ca_programs5, ca_group3_beats,
             ca_ref.training_beats);
    for (int c = 0; c < NC; c++) $display("ca: channel %0d: %0d misdecoded commands", c, phy.ca_misdecodes[c]);
    if (ca_ref.errors > 0) test_fail(ca_ref.first_error);
    osc_finish(allowed_errors);
  endtask

  function automatic int ca_enters_sent();
    int sum;
    sum = 0;
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) sum += ca_sent_enters[c][r];
    return sum;
  endfunction

  function automatic int ca_misdecoded();
    int sum;
    sum = 0;
    for (int c = 0; c < NC; c++) sum += phy.ca_misdecodes[c];
    return sum;
  endfunction

  // the relative sweep sizes of the tracking runs: DRIFT 2, SPAN 6, STEP 1 against eyes seven taps wide
  task automatic ca_tracking_config(int max_exp);
    ca_configure(2, max_exp, 6, 1, 1024, 3);
  endtask

  // tests

  // tracking under the ramp, with the oscillator tracker or with the periodic trigger alone
  task automatic ca_track_ramp(bit periodic);
    int target;
    set_watchdog(900000);
    ca_setup(CA_NARROW, 1);
    ca_fast_filter();
    ca_periodic = periodic;
    ca_tracking_config(periodic ? 14 : 0);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, !periodic);

    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    ca_set_ramp(1.0 / 16384.0);
    target = periodic ? 4 : 3;
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, target, 400000, periodic ? "periodic trigger" : "drift trigger");
    if (ca_misdecoded() > 0) test_fail($sformatf("%0d commands misdecoded under the ramp", ca_misdecoded()));
    $display("RESULT ca_track_%s_retrains %0d", periodic ? "periodic" : "drift", ca_total(ca_retrains));
    ca_set_ramp(0.0);
    ca_finish('0);
  endtask

  // L6: a CA word written and a self-refresh request, the word applied in a phyupd window first
  task automatic ca_dirty_selfrefresh();
    logic [71:0] word;
    int acked;
    int phyupd_before;
    ca_setup(CA_WIDE, 1);
    ca_monitor_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      word = ca_ref.pending[ca_ref.current_fsp][round % NC];
      word[8*round+:8] = word[8*round+:8] + 8'd1;
      phyupd_before = ctrl.phyupd_acks;
      acked = ctrl.lp_acked;
      ca_word_write(ca_ref.current_fsp, round % NC, word);
      wait_cycles(round);
      ctrl.lp_request(1'b1, 1'b1, 4'd2, 300);
      while (ctrl.lp_acked == acked && ca_ref.any_dirty()) ctrl.lp_request(1'b1, 1'b1, 4'd2, 300);
      if (ca_ref.any_dirty()) test_fail("L6: CA word still unapplied after low power");
      if (ctrl.phyupd_acks == phyupd_before) test_fail("L6: CA word not applied in a phyupd window");
      wait_cycles(512);
    end
    ca_finish('0);
  endtask

  // L12: a retrain at the default sizes with the drift at DRIFT
  task automatic ca_default_sizes();
    logic [95:0] entry;
    int lane;
    ca_len_enter = 40;
    ca_len_pattern = 40;
    ca_len_exit = 40;
    ca_setup(CA_WIDE, 1);
    ca_fast_filter();
    ca_expect_clean = 1'b0;
    ca_configure(4, 0, 4, 1);
    if (ca_ref.nofit) test_fail($sformatf("reference: the default retrain costs %0d cycles, over %0d", ca_ref.largest_cost(),
                                          cfg_phymstr_window));
    $display("ca: largest retrain at the default sizes %0d cycles, T_PHYMSTR_WINDOW %0d", ca_ref.largest_cost(),
             cfg_phymstr_window);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b1);
    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    ca_set_ramp(1.0 / 8192.0);
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 2, 200000, "drift at DRIFT");
    ca_set_ramp(0.0);
    ca_wait_idle(20000);
    $display("RESULT ca_default_phymstr_window_max %0d", phymstr_window_max);
    if (phymstr_window_max > cfg_phymstr_window)
      test_fail($sformatf("phymstr window of %0d cycles, T_PHYMSTR_WINDOW %0d", phymstr_window_max, cfg_phymstr_window));
    for (int c = 0; c < NC; c++) begin
      lane = ca_ref.lane_of(c);
      for (int k = 0; k < 3; k++) begin
        meas_ind_read(`FMP_IND_RESULTS, ca_ref.current_fsp * 64 + lane * 4 + k, entry);
        if (k == 2 && entry[71:0] !== ca_ref.status_word(c, 1'b0))
          test_fail($sformatf("results channel %0d word 2: %h, expected %h", c, entry[71:0], ca_ref.status_word(c, 1'b0)));
        for (int b = 0; k < 2 && b < 7 + NR; b++)
          if (!train_close(int'(entry[8*b+:8]), int'((k == 0 ? ca_ref.left_word[c] : ca_ref.right_word[c]) >> (8 * b)) & 255, 1))
            test_fail($sformatf("results channel %0d word %0d code %0d: %0d, expected %0d", c, k, b, entry[8*b+:8],
                                ((k == 0 ? ca_ref.left_word[c] : ca_ref.right_word[c]) >> (8 * b)) & 255));
      end
    end
    ca_finish('0);
  endtask

  // L12: a setting that cannot fit is flagged at commit and raises nothing
  task automatic ca_nofit();
    int requests;
    ca_setup(CA_WIDE, 1);
    ca_configure(4, 0, 4, 1);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b1);

    // tracking on, then a commit of a retrain that cannot fit
    ca_slot(`FMP_SLOT_CA_PATTERN, CA_ENTRY_PATTERN, 200);
    ca_configure(4, 0, 4, 1);
    if (!ca_ref.nofit) test_fail("reference: the setting fits");
    ca_expect(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_NOFIT_MASK, `FMP_RETRAIN_STATUS_NOFIT_MASK,
              "RETRAIN_STATUS.NOFIT after a commit of a retrain that cannot fit");
    ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_CONFIG, 32'h1 << `FMP_ERR_CONFIG, "ERR_STATUS.CONFIG at the commit");
    requests = ctrl.phymstr_requests;
    ca_request(ca_all_channels());
    wait_cycles(8000);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf, 32'(ca_all_channels()), "RETRAIN_STATUS.DUE with NOFIT set");
    if (ctrl.phymstr_requests != requests || ca_total(ca_retrains) != 0)
      test_fail($sformatf("%0d phymstr requests, %0d retrains with RETRAIN_STATUS.NOFIT set",
                          ctrl.phymstr_requests - requests, ca_total(ca_retrains)));

    // a commit that fits clears NOFIT and lets the due channels through
    ca_slot(`FMP_SLOT_CA_PATTERN, CA_ENTRY_PATTERN, ca_len_pattern);
    ca_configure(4, 0, 4, 1);
    ca_expect(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_NOFIT_MASK, 0, "RETRAIN_STATUS.NOFIT after a commit that fits");
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "after the setting fits");
    ca_finish(32'h1 << `FMP_ERR_CONFIG);
  endtask

  // L13: a CA eye beyond the span, STRIKES retrains, the error, and re-arming
  task automatic ca_strikes();
    int first;
    ca_setup(CA_NARROW, 0);
    ca_expect_clean = 1'b0;
    ca_configure(4, 0, 4, 1, 512, 3);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b0);
    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    ca_wait_idle(20000);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'h1_0f0f, 32'h0, "RETRAIN_STATUS after a clean retrain of every channel");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, 32'h0, "STRIKE_COUNT after a clean retrain of every channel");

    phy.ca_shift[0] = 12.0;
    ca_requested[0] = 1'b1;
    first = ca_retrains[0];
    apb_write(`FMP_REG_RETRAIN_CTRL, 32'h1 << `FMP_RETRAIN_CTRL_REQ_LSB);
    ca_ref.request(apb_done_cycle, 4'h1);
    wait_cycles(8);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf, 32'h1, "RETRAIN_STATUS.DUE after REQ of channel 0");
    for (int i = 0; i < 3; i++) begin
      ca_requested[0] = 1'b1;
      ca_wait_retrains(0, first + i + 1, 40000, "retrains of an eye beyond the span");
    end
    wait_cycles(8 * 512 + 8192);
    $display("RESULT ca_strikes_retrains %0d", ca_retrains[0] - first);
    if (ca_retrains[0] - first != 3)
      test_fail($sformatf("%0d retrains of an eye beyond the span, RETRAIN.STRIKES 3", ca_retrains[0] - first));
    ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RETRAIN, 32'h1 << `FMP_ERR_RETRAIN, "ERR_STATUS.RETRAIN at STRIKES");
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'h101, 32'h101, "RETRAIN_STATUS.DISARMED and DUE of channel 0");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hf, 32'h3, "STRIKE_COUNT.CH0");
    if (!irq) test_fail("no interrupt with ERR_STATUS.RETRAIN enabled");

    // the eye back in reach, then re-armed
    phy.ca_shift[0] = 0.0;
    ca_expect_clean = 1'b1;
    apb_write(`FMP_REG_RETRAIN_CTRL, 32'h1 << `FMP_RETRAIN_CTRL_ARM_LSB);
    ca_ref.arm(4'h1);
    ca_requested[0] = 1'b1;
    ca_wait_retrains(0, first + 4, 40000, "after ARM");
    ca_wait_idle(20000);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'h101, 32'h0, "RETRAIN_STATUS after a clean retrain");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hf, 32'h0, "STRIKE_COUNT.CH0 after a clean retrain");
    apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RETRAIN);

    // the DRAM model loses every command of a channel whose CA codes sit outside the eyes, so the
    // failed retrains end with missing read returns
    ca_finish((32'h1 << `FMP_ERR_TRAIN) | (32'h1 << `FMP_ERR_RD_RETURN));
  endtask

  // L16: a scale commit in the middle of a drift; the retrain still comes at DRIFT of total drift
  task automatic ca_scale_commit();
    int concerned;
    real moved;
    osc_coef = 'h8000;
    osc_max = osc_min;
    lv_setup(osc_coef);
    osc_ref.filter_log = 1'b1;
    apb_write(`FMP_REG_ERR_IRQ_EN, 32'h3ffff);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        for (int k = 0; k < 8; k++) begin
          phy.ca_base[c][r][k] = 128.0;
          phy.ca_width[c][r][k] = CA_WIDE;
        end
    phy.ca_anchor_now();
    ca_firmware();
    for (int c = 0; c < NC; c++) ca_word_write(upd_ref.current_fsp, c, ca_centered_word(c));
    ca_wait_applied(20000, "setup");
    phy.ca_check = 1'b1;
    ca_expect_clean = 1'b0;
    ca_configure(4, 0, 4, 1);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b1);
    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    ca_wait_idle(20000);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'h1_0f0f, 32'h0, "RETRAIN_STATUS after a clean retrain of every channel");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, 32'h0, "STRIKE_COUNT after a clean retrain of every channel");
    wait_cycles(20000);
    ca_set_ramp(1.0 / 8192.0);
    wait_cycles(2 * 8192);
    lv_scale_nominal = lv_scale_nominal + lv_scale_nominal / 64;
    lv_commit(concerned);
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 2, 200000, "drift over a scale commit");

    // The reference carries the drift over the reload, so a drift lost or restarted at the load shows
    // as a retrain late against it or one with no due reason. The true drift is only bounded loosely,
    // because the filtered delay lags the ramp by up to two taps at this filter setting.
    for (int c = 0; c < NC; c++) begin
      moved = ca_moved_at_start[c];
      $display("RESULT ca_scale_commit_drift_at_retrain_ch%0d %0.2f", c, moved);
      if (ca_due_lag[c] < 0 || ca_due_lag[c] > 4096)
        test_fail($sformatf("channel %0d retrained %0d cycles after the reference made it due", c, ca_due_lag[c]));
      if (moved > real'(ca_ref.drift) + 3.0 || moved < real'(ca_ref.drift) - 1.5)
        test_fail($sformatf("channel %0d retrained after %0.2f taps of drift, CA_TRACK.DRIFT %0d", c, moved, ca_ref.drift));
    end
    ca_set_ramp(0.0);
    ca_finish('0);
  endtask

  // a firmware START held while a retrain waits and while it runs, and one written first going first
  task automatic ca_fw_start();
    logic [31:0] value;
    int programs;
    int first;
    ca_setup(CA_WIDE, 1);
    ca_expect_clean = 1'b0;

    // TRAIN_RANGE is shadowed, so the commit of ca_configure makes it active; every second point, so
    // that a firmware program 5 of two ranks fits T_PHYMSTR_WINDOW
    ca_abs_step = 2;
    apb_write(`FMP_REG_TRAIN_RANGE, train_sweep_reg(ca_abs_first, ca_abs_last, ca_abs_step));
    ca_configure(4, 0, 4, 1);
    ctrl.phymstr_mode = CTRL_FIXED;
    ctrl.phymstr_fixed_delay = 200;
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b0);
    ca_request(ca_all_channels());

    // the retrain waits for its acknowledge
    for (int i = 0; i < 1000 && !dfi_phymstr_req; i++) @(posedge clk);
    if (!dfi_phymstr_req) test_fail("no phymstr request for channels made due by REQ");
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(int'(`FMP_TRAIN_CA), ca_ref.lanes_of(4'h1)));
    ca_expect(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_FW_HELD_MASK, `FMP_RETRAIN_STATUS_FW_HELD_MASK,
              "RETRAIN_STATUS.FW_HELD with a START written while a retrain waits");
    ca_hit[CA_COVER_FW_HELD] = 1'b1;
    ca_expect(`FMP_REG_TRAIN_CTRL, 32'h1 << `FMP_TRAIN_CTRL_START_LSB, 32'h1 << `FMP_TRAIN_CTRL_START_LSB,
              "TRAIN_CTRL.START of a held START");
    for (int i = 0; i < 40000 && !ca_all_ended(1); i++) @(posedge clk);
    if (!ca_all_ended(1)) test_fail("retrain ahead of the held START did not end");
    ca_fw_program = 1'b1;
    programs = ca_programs5;
    for (int i = 0; i < 40000 && ca_programs5 == programs; i++) @(posedge clk);
    if (ca_programs5 == programs) test_fail("held firmware START never taken after the retrain");
    meas_wait_reg(`FMP_REG_TRAIN_CTRL, 32'h1 << `FMP_TRAIN_CTRL_START_LSB, 0, 40000, "end of the held program");
    ca_wait_idle(20000);
    ca_fw_program = 1'b0;

    // a START while a retrain runs
    ca_requested = 4'h1;
    apb_write(`FMP_REG_RETRAIN_CTRL, 32'h1 << `FMP_RETRAIN_CTRL_REQ_LSB);
    ca_ref.request(apb_done_cycle, 4'h1);
    for (int i = 0; i < 20000 && !ca_running[0]; i++) @(posedge clk);
    if (!ca_running[0]) test_fail("REQ raised no retrain");
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(int'(`FMP_TRAIN_CA), ca_ref.lanes_of(4'h1)));
    ca_expect(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_FW_HELD_MASK, `FMP_RETRAIN_STATUS_FW_HELD_MASK,
              "RETRAIN_STATUS.FW_HELD with a START written while a retrain runs");
    while (ca_running[0]) @(posedge clk);
    ca_fw_program = 1'b1;
    programs = ca_programs5;
    for (int i = 0; i < 40000 && ca_programs5 == programs; i++) @(posedge clk);
    if (ca_programs5 == programs) test_fail("START written during a retrain never taken");
    meas_wait_reg(`FMP_REG_TRAIN_CTRL, 32'h1 << `FMP_TRAIN_CTRL_START_LSB, 0, 40000, "end of the held program");
    ca_wait_idle(20000);
    ca_fw_program = 1'b0;

    // a START written ahead of a request goes first
    ca_fw_program = 1'b1;
    programs = ca_programs5;
    first = ca_retrains[0];
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(int'(`FMP_TRAIN_CA), ca_ref.lanes_of(4'h1)));
    ca_requested = 4'h1;
    apb_write(`FMP_REG_RETRAIN_CTRL, 32'h1 << `FMP_RETRAIN_CTRL_REQ_LSB);
    ca_ref.request(apb_done_cycle, 4'h1);
    wait_cycles(8);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf, 32'h1, "RETRAIN_STATUS.DUE after REQ behind a firmware START");
    for (int i = 0; i < 40000 && !ca_running[0]; i++) @(posedge clk);
    if (ca_programs5 == programs) test_fail("a START written ahead of REQ did not run");
    while (ca_running[0]) @(posedge clk);
    meas_wait_reg(`FMP_REG_TRAIN_CTRL, 32'h1 << `FMP_TRAIN_CTRL_START_LSB, 0, 40000, "end of the firmware program");
    ca_fw_program = 1'b0;
    // the clean firmware program 5 recentered channel 0, so it serves the request
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf, 32'h0, "RETRAIN_STATUS.DUE after a clean firmware program 5");
    if (ca_retrains[0] != first) test_fail("a retrain ran ahead of a START written before it");
    wait_cycles(20000);
    if (ca_retrains[0] != first) test_fail("a retrain after a clean firmware program 5 served its request");
    ctrl.phymstr_mode = CTRL_RANDOM;
    ca_finish('0);
  endtask

  // a retrain lost to a frequency change (mid sweep, or at the restore before CA_EXIT) or to a reset
  task automatic ca_cut(int how);
    logic [95:0] entry;
    int patterns;
    ca_setup(CA_WIDE, 1);
    ca_expect_clean = 1'b0;
    apb_write(`FMP_REG_FREQ_MAP, 32'h0);
    apb_write(`FMP_REG_FREQ_VALID, 32'h1);
    ca_configure(4, 0, 4, 1);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b0);

    // the CA words written over APB marked every channel, so none is due before the request
    wait_cycles(1000);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf, 32'h0, "RETRAIN_STATUS.DUE with every channel marked by a CA write");
    if (ca_enters_sent() != 0) test_fail("retrain with every channel marked by a CA write and no request");
    ca_request(ca_all_channels());
    for (int i = 0; i < 40000 && !ca_running[0]; i++) @(posedge clk);
    if (!ca_running[0]) test_fail("no retrain for channels made due by REQ");

    // mid sweep: after the third capture; before the exit: at the last capture of the CS sweep
    patterns = how == 1 ? 18 : 3;
    for (int i = 0; i < 40000 && phy.ca_patterns[0][0] < patterns; i++) @(posedge clk);
    if (how == 2) begin
      int requests;
      int enters;
      logic [31:0] strikes;
      logic [15:0] lanes;
      tb_reset(8);
      for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.ca_mode[c][r] = 1'b0;
      wait_cycles(16);
      ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hffff_ffff, 0, "RETRAIN_STATUS after a reset in a retrain");
      ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, 0, "STRIKE_COUNT after a reset in a retrain");
      requests = ctrl.phymstr_requests;
      enters = ca_enters_sent();
      wait_cycles(4000);
      if (ctrl.phymstr_requests != requests) test_fail("phymstr raised after a reset with CA_TRACK_EN low");

      // no CA word written since the reset, so every channel is due once tracking is on; the slots
      // are empty after the reset, so the retrain is refused at START and takes a strike
      ctrl.phymstr_mode = CTRL_NEVER;
      apb_write(`FMP_REG_CTRL, ca_ctrl_value(1'b1, 1'b0));
      wait_cycles(8);
      ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf, 32'(ca_all_channels()), "RETRAIN_STATUS.DUE with no reference and no mark");
      wait_cycles(256);
      strikes = '0;
      lanes = '0;
      for (int c = 0; c < NC; c++) begin
        strikes[4*c+:4] = 4'd1;
        lanes[ca_ref.lane_of(c)] = 1'b1;
      end
      ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hf0f, 32'(ca_all_channels()), "RETRAIN_STATUS.DUE after a refused retrain");
      ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, strikes, "STRIKE_COUNT after a retrain refused at START");
      ca_expect(`FMP_REG_TRAIN_ERR, 32'hffff, 32'(lanes), "TRAIN_ERR after a retrain refused at START");
      ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_TRAIN, 32'h1 << `FMP_ERR_TRAIN, "ERR_STATUS.TRAIN after a refused retrain");
      if (ctrl.phymstr_requests != requests) test_fail("phymstr raised for a retrain refused at START");
      if (ca_enters_sent() != enters) test_fail("CA_ENTER sent for a retrain refused at START");
      $display("ca: reset in a retrain, no request after it, then every channel due with no reference");
      test_pass();
      return;
    end
    ctrl.init_start_wait = 4000;
    upd_ref.pending_switch = upd_ref.current_fsp;
    fork
      ctrl.freq_change(0, 40);
    join_none
    wait_cycles(4);
    for (int i = 0; i < 70000 && (!dfi_init_complete || ctrl.freq_busy); i++) @(posedge clk);
    wait_cycles(64);
    ca_monitor_on = 1'b0;

    // the outcome follows what the DRAM saw: a rank still in training flags CA_MODE_UNKNOWN
    for (int c = 0; c < NC; c++) begin
      bit left_in_mode;
      left_in_mode = 1'b0;
      for (int r = 0; r < NR; r++) left_in_mode |= phy.ca_mode[c][r];
      ca_running[c] = 1'b0;
      ca_end_pending[c] = 0;
      meas_ind_read(`FMP_IND_RESULTS, ca_ref.current_fsp * 64 + ca_ref.lane_of(c) * 4 + 2, entry);
      if (entry[`FMP_RESULT_CA_UNKNOWN] !== left_in_mode || (left_in_mode && !entry[16]))
        test_fail($sformatf("results of channel %0d after a window cut: %h, CA_MODE_UNKNOWN %0d expected (a rank %s in training)",
                            c, entry[71:0], left_in_mode, left_in_mode ? "left" : "not left"));
      if (left_in_mode) begin
        ca_cut_unknown++;
        ca_hit[CA_COVER_UNKNOWN] = 1'b1;
        ca_ref.trained_word(ca_ref.current_fsp, c, ca_saved[c]);
        for (int r = 0; r < NR; r++) phy.ca_mode[c][r] = 1'b0;
      end
    end
    if (ca_cut_unknown > 0)
      ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_TRAIN, 32'h1 << `FMP_ERR_TRAIN,
                "ERR_STATUS.TRAIN after a window cut before CA_EXIT");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hf, 32'h1, "STRIKE_COUNT.CH0 after a lost retrain");
    ca_wait_applied(20000, "saved words written back dirty and sent in the next window");
    $display("RESULT ca_cut_%s_channels_unknown %0d", how == 1 ? "before_exit" : "mid_sweep", ca_cut_unknown);
    ca_finish((32'h1 << `FMP_ERR_TRAIN) | (32'h1 << `FMP_ERR_LP_PROTOCOL) | (32'h1 << `FMP_ERR_RETRAIN));
  endtask

  // a controller that never acknowledges phymstr
  task automatic ca_no_phymstr_ack();
    int requests;
    ca_setup(CA_WIDE, 1);
    apb_write(`FMP_REG_RETRAIN_AGE, 32'd8192);
    ca_ref.age_max = 8192;
    ca_configure(4, 0, 4, 1, 1024, 3);
    ctrl.phymstr_mode = CTRL_NEVER;
    requests = ctrl.phymstr_requests;
    ca_enable(1'b1, 1'b0);
    ca_request(ca_all_channels());
    wait_cycles(30000);
    requests = ctrl.phymstr_requests - requests;
    $display("RESULT ca_no_ack_phymstr_requests %0d", requests);
    if (requests == 0) test_fail("no phymstr request for channels made due by REQ");

    // a withdrawn request does not end the retrain; it is raised again after each retry gap
    if (requests > 30000 / (cfg_phymstr_resp + cfg_retry_gap) + 2 || requests < 30000 / (cfg_phymstr_resp + cfg_retry_gap + 64))
      test_fail($sformatf("%0d phymstr requests in 30,000 cycles, T_PHYMSTR_RESP %0d, T_RETRY_GAP %0d", requests,
                          cfg_phymstr_resp, cfg_retry_gap));
    ca_expect(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_BUSY_MASK | 32'hf,
              `FMP_RETRAIN_STATUS_BUSY_MASK | 32'(ca_all_channels()), "RETRAIN_STATUS of a retrain waiting for its window");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, 0, "STRIKE_COUNT while a retrain waits for its window");
    if (ca_enters_sent() != 0) test_fail("CA_ENTER sent without a phymstr window");
    if (ca_ref.any_dirty()) test_fail("CA units dirty while no window opened");
    ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RETRAIN_LATE, 32'(ca_ref.err_retrain_late) << `FMP_ERR_RETRAIN_LATE,
              "ERR_STATUS.RETRAIN_LATE with requests unserved past RETRAIN_AGE.MAX");
    apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RETRAIN_LATE);
    wait_cycles(8192 + 1024);
    ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RETRAIN_LATE, 0, "ERR_STATUS.RETRAIN_LATE set once per request");
    ctrl.phymstr_mode = CTRL_RANDOM;
    apb_write(`FMP_REG_RETRAIN_CTRL, 32'hf << `FMP_RETRAIN_CTRL_ARM_LSB);
    ca_ref.arm(4'hf);
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 60000, "once the controller acknowledges");
    apb_write(`FMP_REG_ERR_STATUS, 32'h3ffff);
    ca_finish('0);
  endtask

  // program 5 started by firmware in initialization with an absolute range
  task automatic ca_init_program();
    logic [95:0] entry;
    // clearing INIT_DONE does not return to initialization, so the block never leaves it here
    ca_setup(CA_NARROW, 2, 1'b0);
    ca_fw_program = 1'b1;
    apb_write(`FMP_REG_TRAIN_RANGE, train_sweep_reg(ca_abs_first, ca_abs_last, ca_abs_step));
    meas_commit();
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(int'(`FMP_TRAIN_CA), 16'hffff));
    meas_wait_reg(`FMP_REG_TRAIN_CTRL, 32'h1 << `FMP_TRAIN_CTRL_START_LSB, 0, 100000, "end of program 5");
    wait_cycles(16);
    if (ca_programs5 != 1) test_fail($sformatf("%0d CA_ENTER series for one program 5", ca_programs5));
    for (int c = 0; c < NC; c++) begin
      meas_ind_read(`FMP_IND_RESULTS, ca_ref.current_fsp * 64 + ca_ref.lane_of(c) * 4 + 2, entry);
      if (entry[71:0] !== ca_ref.status_word(c, 1'b0))
        test_fail($sformatf("results channel %0d word 2: %h, expected %h", c, entry[71:0], ca_ref.status_word(c, 1'b0)));
      ca_ref.trained_word(ca_ref.current_fsp, c, ca_ref.result_word[c]);
      if (phy.ca_worst_error(c) > real'(ca_abs_step) + 0.5)
        test_fail($sformatf("channel %0d code %0.1f taps from its modelled center after program 5", c,
                            phy.ca_worst_error(c)));
    end
    ca_fw_program = 1'b0;
    apb_write(`FMP_REG_CTRL, ca_ctrl_value(1'b0, 1'b0));
    meas_wait_dfi_init();
    if (ca_misdecoded() > 0) test_fail($sformatf("%0d commands misdecoded", ca_misdecoded()));
    ca_finish('0);
  endtask

  // CA words over APB: read back, IND_MASK, refusal at other lanes, the frequency change
  task automatic ca_apb_words();
    logic [71:0] word;
    logic [71:0] data;
    logic [31:0] rdata;
    bit err;
    int other;
    ca_setup(CA_WIDE, 1);
    ca_monitor_on = 1'b1;
    for (int c = 0; c < NC; c++) begin
      ca_word_read(ca_ref.current_fsp, c, 1'b0, data);
      if (data !== ca_ref.pending[ca_ref.current_fsp][c])
        test_fail($sformatf("CA word of channel %0d reads back %h, written %h", c, data, ca_ref.pending[ca_ref.current_fsp][c]));
    end

    // IND_MASK keeps the masked codes
    word = ca_ref.pending[ca_ref.current_fsp][0];
    apb_write(`FMP_REG_IND_MASK, 32'h0000_0003);
    data = word ^ {9{8'h01}};
    apb_write(`FMP_REG_IND_ADDR, code_index(ca_ref.current_fsp, 4'(ca_ref.lane_of(0)), `FMP_GROUP_CA, 1'b0));
    apb_write(`FMP_REG_IND_DATA, data[31:0]);
    apb_write(`FMP_REG_IND_DATA + 4, data[63:32]);
    apb_write(`FMP_REG_IND_DATA + 8, {24'd0, data[71:64]});
    apb_write(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);

    // an empty mask writes no code, so the later writes need every code selected again
    apb_write(`FMP_REG_IND_MASK, 32'h1ff);
    word[15:0] = data[15:0];
    ca_ref.code_write(ca_ref.current_fsp, 0, word, apb_done_cycle);
    ca_word_read(ca_ref.current_fsp, 0, 1'b0, data);
    if (data !== word) test_fail($sformatf("masked CA write: %h, expected %h", data, word));
    ca_wait_applied(20000, "masked write");

    // group 3 at a lane that is not a channel's rank 0 byte 0 lane
    for (int lane = 1; lane < NL; lane++) begin
      if (lane % (2 * NR) == 0) continue;
      apb_write(`FMP_REG_IND_ADDR, code_index(ca_ref.current_fsp, 4'(lane), `FMP_GROUP_CA, 1'b0));
      apb_access(1'b1, `FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK, rdata, err);
      if (!err) test_fail($sformatf("group-3 write at lane %0d accepted", lane));
    end

    // another set point's words stream with the frequency change
    other = NF > 1 ? 1 : 0;
    for (int c = 0; c < NC; c++) begin
      word = ca_ref.pending[ca_ref.current_fsp][c];
      word[7:0] = word[7:0] + 8'd1;
      ca_word_write(other, c, word);
      for (int l = 0; l < NL; l++)
        for (int g = 0; g < 3; g++)
          if (upd_ref.valid[ca_ref.current_fsp][l][g] && !upd_ref.valid[other][l][g])
            code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[ca_ref.current_fsp][l][g]);
    end
    apb_write(`FMP_REG_FREQ_MAP, 32'(other) << 2);
    apb_write(`FMP_REG_FREQ_VALID, 32'h3);
    if (lp_ref != null) begin
      lp_ref.map_frequency(0, 0, 1'b1);
      lp_ref.map_frequency(1, other, 1'b1);
    end
    upd_ref.pending_switch = other;
    ctrl.freq_change(1, 20);
    wait_cycles(64);
    for (int c = 0; c < NC; c++)
      if (phy.ca_word[c] !== ca_ref.pending[other][c])
        test_fail($sformatf("channel %0d CA word at the PHY %h after the change, set point %0d holds %h", c,
                            phy.ca_word[c], other, ca_ref.pending[other][c]));
    ca_finish('0);
  endtask

  // nothing changes while disabled: random traffic, no group-3 beat, program 5 or retrain
  task automatic ca_disabled();
    int requests;
    set_watchdog(400000);
    osc_setup();
    osc_ref.filter_log = 1'b1;
    requests = ctrl.phymstr_requests;
    osc_enable(1'b0);
    ctrl.background_mixed = 1'b1;
    fork
      traffic(200, 300);
    join_none
    wait_cycles(60000);
    traffic_stop = 1'b1;
    ctrl.background_mixed = 1'b0;
    if (ca_group3_beats != 0) test_fail($sformatf("%0d group-3 beats with CA tracking disabled", ca_group3_beats));
    if (ca_enters_sent() != 0 || phy.ca_mode_commands != 0) test_fail("CA training commands while disabled");
    if (ctrl.phymstr_requests != requests) test_fail("phymstr raised with CA tracking disabled");
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'hffff_ffff, 0, "RETRAIN_STATUS while disabled");
    ca_expect(`FMP_REG_CA_STATE, 32'hffff_ffff, 0, "CA_STATE while disabled");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, 0, "STRIKE_COUNT while disabled");
    osc_finish('0);
  endtask

  // targets

  // update latency with retrains raised while lanes are dirty
  task automatic ca_upd_latency();
    ca_setup(CA_NARROW, 1);
    ca_fast_filter();
    ca_tracking_config(13);
    ca_periodic = 1'b1;
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b1);
    ca_set_ramp(1.0 / 16384.0);
    fork
      traffic(400, 200);
    join_none
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 4, 300000, "retrains under traffic");
    traffic_stop = 1'b1;
    ca_set_ramp(0.0);
    $display("RESULT ca_worst_update_latency %0d", upd_ref.worst_latency > ca_ref.worst_latency ? upd_ref.worst_latency :
                                                                                            ca_ref.worst_latency);
    if (upd_ref.worst_latency > cfg_age_max || ca_ref.worst_latency > cfg_age_max)
      test_fail($sformatf("update latency %0d, CA %0d, over AGE_MAX %0d", upd_ref.worst_latency, ca_ref.worst_latency,
                          cfg_age_max));
    ca_finish('0);
  endtask

  // idle with no drift and CA tracking on
  task automatic ca_idle();
    int events;
    int span;
    real rate;
    ca_setup(CA_NARROW, 1);
    ca_configure(4, 0, 4, 1);
    osc_max = 17;
    osc_reprogram();
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b1);
    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    wait_cycles(3 * 65536);
    span = 4 * 65536;
    events = meas_win_events;
    wait_cycles(span);
    events = meas_win_events - events;
    rate = real'(events) * 65536.0 / real'(span);
    $display("RESULT ca_idle_windows_per_65536 %0.2f", rate);
    if (rate > 1.0) test_fail($sformatf("%0.2f windows per 65,536 cycles at idle with CA tracking on", rate));
    ca_finish('0);
  endtask

  // noise and no drift with all three trackers and CA tracking on, random ctrlupd traffic and a fixed
  // back-off time. +RDC_OFFSET puts every true read center that far from its code, and +CTRLUPD_GAP sets
  // the mean gap between ctrlupd requests.
  task automatic ca_idle_all();
    real offset;
    int gap;
    int exponent;
    int falls;
    logic [31:0] status;
    ca_setup(CA_NARROW, 1);
    set_watchdog(900000 + 8 * 65536 + 400000);
    if ($value$plusargs("RDC_OFFSET=%f", offset))
      for (int l = 0; l < NL; l++) for (int k = 0; k < 9; k++) phy.set_center(l, k, 128.0 + offset);
    vref_firmware();
    ca_configure(`FMP_CA_TRACK_DRIFT_RESET, `FMP_CA_TRACK_MAX_EXP_RESET, `FMP_CA_TRACK_SPAN_RESET,
                 `FMP_CA_TRACK_STEP_RESET, `FMP_RETRAIN_BACKOFF_RESET, `FMP_RETRAIN_STRIKES_RESET);
    osc_max = 17;
    osc_reprogram();
    ca_monitor_on = 1'b1;
    apb_write(`FMP_REG_CTRL, osc_ctrl_value(1'b1, 1'b1) | `FMP_CTRL_CA_TRACK_EN_MASK);
    osc_ref.arm();
    rdc_ref.arm();
    phy.ramp_start = phy.cycle;
    ca_ref.enable(apb_done_cycle, 1'b1);
    inv.retrain_on = 1'b1;
    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    if (!$value$plusargs("CTRLUPD_GAP=%d", gap)) gap = 2000;
    ctrl.background_gap_min = gap / 2;
    ctrl.background_gap_max = 3 * gap / 2;
    ctrl.background_ctrlupd = 1'b1;

    // back-off, with the read-center exponent traced
    exponent = rdc_ref.exponent;
    falls = 0;
    for (int i = 0; i < 900000 / 1024; i++) begin
      wait_cycles(1024);
      if (rdc_ref.exponent != exponent)
        $display("ca: cycle %0d: read-center exponent %0d, summed vote %0d", cyc, rdc_ref.exponent, rdc_ref.last_sum);
      if (rdc_ref.exponent < exponent) falls++;
      exponent = rdc_ref.exponent;
    end
    apb_read(`FMP_REG_STATUS, status);
    $display("ca: after back-off STATUS 0x%08h, read-center exponent %0d (%0d falls), VREF %0d, oscillator %0d",
             status, rdc_ref.exponent, falls, vref_ref.exponent, osc_ref.exponent);
    if (int'(status[`FMP_STATUS_RDC_INTERVAL_LSB+:`FMP_STATUS_RDC_INTERVAL_W]) != rdc_ref.exponent)
      test_fail($sformatf("read-center exponent %0d, reference %0d",
                          status[`FMP_STATUS_RDC_INTERVAL_LSB+:`FMP_STATUS_RDC_INTERVAL_W], rdc_ref.exponent));

    vtarget_count_windows(8 * 65536, "ca_idle_all_windows_per_65536");
    $display("ca: read-center exponent %0d, %0d steps, %0d ctrlupd requests, %0d acknowledged", rdc_ref.exponent,
             rdc_ref.steps_total, ctrl.ctrlupd_requests, ctrl.ctrlupd_acked);
    ctrl.background_ctrlupd = 1'b0;
    vtarget_quiet();
    ca_finish('0);
  endtask

  // clock enables in self-refresh with CA tracking on
  task automatic ca_selfrefresh_gating();
    logic [31:0] lp_cycles;
    logic [31:0] low[4];
    real percent;
    string names[4] = '{"rdc", "osc", "seq", "vref"};
    ca_setup(CA_NARROW, 1);
    ca_configure(4, 0, 4, 1);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b1);
    ca_request(ca_all_channels());
    for (int c = 0; c < NC; c++) ca_wait_retrains(c, 1, 40000, "first retrain on request");
    ca_wait_idle(20000);
    wait_cycles(64);
    apb_write(`FMP_REG_LP_CYCLES, 0);
    apb_write(`FMP_REG_RDC_CG_LOW, 0);
    apb_write(`FMP_REG_OSC_CG_LOW, 0);
    apb_write(`FMP_REG_SEQ_CG_LOW, 0);
    apb_write(`FMP_REG_VREF_CG_LOW, 0);
    ctrl.lp_request(1'b1, 1'b1, 4'd2, 40000);
    apb_read(`FMP_REG_LP_CYCLES, lp_cycles);
    apb_read(`FMP_REG_RDC_CG_LOW, low[0]);
    apb_read(`FMP_REG_OSC_CG_LOW, low[1]);
    apb_read(`FMP_REG_SEQ_CG_LOW, low[2]);
    apb_read(`FMP_REG_VREF_CG_LOW, low[3]);
    if (lp_cycles < 30000) test_fail($sformatf("LP_CYCLES %0d for a residency of 40,000 cycles", lp_cycles));
    for (int i = 0; i < 4; i++) begin
      percent = 100.0 * real'(low[i]) / real'(lp_cycles);
      $display("RESULT ca_cg_low_%s_percent %0.2f", names[i], percent);
      if (percent < 95.0) test_fail($sformatf("%s enable low in %0.2f%% of the residency with CA tracking on", names[i], percent));
    end
    ca_finish('0);
  endtask

  // a CA word that the controller never takes in a phyupd window reaches AGE_MAX and is served by the
  // escalation phymstr
  task automatic ca_phymstr_escalation();
    logic [71:0] word;
    int served_before;
    ca_setup(CA_WIDE, 1);
    ca_monitor_on = 1'b1;
    ctrl.phyupd_mode = CTRL_NEVER;
    served_before = ca_phymstr_updates;
    word = ca_ref.pending[ca_ref.current_fsp][0];
    word[7:0] = word[7:0] + 8'd1;
    ca_word_write(ca_ref.current_fsp, 0, word);
    ca_wait_applied(3 * cfg_age_max, "CA word held off by a controller that never acknowledges phyupd");
    if (ca_phymstr_updates == served_before) test_fail("the CA word was not served in a phymstr window");
    ctrl.phyupd_mode = CTRL_RANDOM;
    ca_finish(`FMP_ERR_STATUS_LATENCY_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK);
  endtask

  // One code-batch window serving every lane word and every CA word at the block's default window
  // of the code type. Every word is dirty before the request rises, and the window must send all of
  // them and hold the interface for at most 64 cycles from its acknowledge to the request falling.
  localparam int CA_WINDOW_TARGET = 64;

  task automatic ca_window_64();
    logic [31:0] value;
    int limit;
    int lanes;
    int cas;
    int length;
    int beats;
    ca_setup(CA_WIDE, 1);
    wait_cycles(256);
    limit = cfg_code_type == 0 ? `FMP_T_PHYUPD_TYPE_CYCLES_RESET_0 :
            cfg_code_type == 1 ? `FMP_T_PHYUPD_TYPE_CYCLES_RESET_1 :
            cfg_code_type == 2 ? `FMP_T_PHYUPD_TYPE_CYCLES_RESET_2 : `FMP_T_PHYUPD_TYPE_CYCLES_RESET_3;
    apb_read(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_code_type, value);
    if (int'(value[15:0]) != limit || cfg_type_window[cfg_code_type] != limit)
      test_fail($sformatf("T_PHYUPD_TYPE%0d reads %0d, not its reset value %0d", cfg_code_type, value[15:0], limit));

    window_full_batch(lanes, cas, length);
    beats = 3 * lanes + cas;
    $display("ca: code-batch window at T_PHYUPD_TYPE%0d %0d: %0d lanes and %0d CA words (%0d beats), request low at a+%0d",
             cfg_code_type, limit, lanes, cas, beats, length);
    if (lanes < NL || cas < NC)
      test_fail($sformatf("the code-batch window sent %0d of %0d beats (%0d of %0d lanes, %0d of %0d CA words) at T_PHYUPD_TYPE%0d %0d and left the rest for a later window",
                          beats, 3 * NL + NC, lanes, NL, cas, NC, cfg_code_type, limit));
    $display("RESULT ca_full_batch_window %0d", length);
    if (length > CA_WINDOW_TARGET)
      test_fail($sformatf("the window serving every lane and CA word held the interface %0d cycles", length));
    window_drain(20000, "after the window");
    ctrl.phyupd_mode = CTRL_RANDOM;
    ca_finish(`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK);
  endtask

  // program 5 played on the models alone, against the reference's sweep; needs nothing of the block
  task automatic ca_model_check();
    logic [71:0] saved;
    logic [71:0] word;
    logic [71:0] capture;
    logic [71:0] found;
    real centers[2][8];
    real widths[2][8];
    int offsets[$];
    int value;
    int left[9];
    int right[9];
    int middle[9];
    int checked;
    bit pass;
    bit failed;
    set_watchdog(20000);
    ca_ref.span = 6;
    ca_ref.step = 1;
    checked = 0;
    for (int trial = 0; trial < 40; trial++) begin
      bit relative;
      int c;
      relative = trial % 4 != 3;
      c = trial % NC;
      for (int r = 0; r < NR; r++)
        for (int k = 0; k < 8; k++) begin
          phy.ca_base[c][r][k] = 128.0 + real'($urandom_range(200, 0)) / 100.0 - 1.0;
          phy.ca_width[c][r][k] = trial % 8 == 5 ? CA_WIDE : CA_NARROW;
        end
      phy.ca_anchor_now();
      phy.ca_known[c] = 1'b1;
      saved = ca_centered_word(c);
      for (int k = 0; k < 9; k++) saved[8*k+:8] = saved[8*k+:8] + 8'($urandom_range(6, 0) - 3);
      if (trial % 10 == 9) phy.ca_shift[c] = 14.0;
      else phy.ca_shift[c] = 0.0;
      for (int r = 0; r < NR; r++)
        for (int k = 0; k < 8; k++) begin
          centers[r][k] = phy.ca_center(c, r, k);
          widths[r][k] = phy.ca_width[c][r][k];
        end

      // the sweep as the sequencer plays it
      offsets.delete();
      if (relative) for (int o = -ca_ref.span; o <= ca_ref.span; o += ca_ref.step) offsets.push_back(o);
      else for (int p = ca_abs_first; p <= ca_abs_last; p += ca_abs_step) offsets.push_back(p);
      for (int k = 0; k < 9; k++) begin
        left[k] = -1;
        right[k] = -1;
      end
      foreach (offsets[i]) begin
        word = saved;
        for (int k = 0; k < 7; k++) word[8*k+:8] = 8'(relative ? ca_ref.clamp_code(int'(saved[8*k+:8]) + offsets[i]) : offsets[i]);
        phy.ca_word[c] = word;
        for (int k = 0; k < 7; k++) begin
          pass = 1'b1;
          for (int r = 0; r < NR; r++) begin
            capture = phy.ca_capture(c, r, CA_PATTERN_WORD);
            for (int b = 0; b < `FMP_READ_BEATS; b++) if (capture[18*b+k] !== CA_PATTERN_WORD[18*b+k]) pass = 1'b0;
          end
          if (pass) begin
            if (left[k] < 0) left[k] = int'(word[8*k+:8]);
            right[k] = int'(word[8*k+:8]);
          end
        end
      end
      failed = 1'b0;
      for (int k = 0; k < 7; k++) begin
        if (left[k] < 0) failed = 1'b1;
        middle[k] = left[k] < 0 ? int'(saved[8*k+:8]) : (left[k] + right[k]) >> 1;
      end
      foreach (offsets[i]) begin
        word = saved;
        for (int k = 0; k < 7; k++) word[8*k+:8] = 8'(middle[k]);
        for (int r = 0; r < NR; r++)
          word[8*(7+r)+:8] = 8'(relative ? ca_ref.clamp_code(int'(saved[8*(7+r)+:8]) + offsets[i]) : offsets[i]);
        phy.ca_word[c] = word;
        for (int r = 0; r < NR; r++) begin
          capture = phy.ca_capture(c, r, CA_PATTERN_WORD);
          pass = 1'b1;
          for (int b = 0; b < `FMP_READ_BEATS; b++)
            for (int k = 0; k < 7; k++) if (capture[18*b+k] !== CA_PATTERN_WORD[18*b+k]) pass = 1'b0;
          if (pass) begin
            if (left[7+r] < 0) left[7+r] = int'(word[8*(7+r)+:8]);
            right[7+r] = int'(word[8*(7+r)+:8]);
          end
        end
      end
      for (int r = 0; r < NR; r++) begin
        if (left[7+r] < 0) failed = 1'b1;
        middle[7+r] = (left[7+r] + right[7+r]) >> 1;
      end
      found = saved;
      if (!failed) for (int k = 0; k < 7 + NR; k++) found[8*k+:8] = 8'(middle[k]);

      ca_ref.train_channel(c, saved, relative, ca_abs_first, ca_abs_last, ca_abs_step, centers, widths);
      if (failed != ca_ref.channel_failed[c] || found !== ca_ref.result_word[c])
        test_fail($sformatf("trial %0d: model sweep %h (failed %0d), reference %h (failed %0d)", trial, found, failed,
                            ca_ref.result_word[c], ca_ref.channel_failed[c]));
      phy.ca_word[c] = found;
      if (!failed && widths[0][0] < CA_WIDE && phy.ca_worst_error(c) > 1.5)
        test_fail($sformatf("trial %0d: trained word %0.1f taps from the modelled centers", trial, phy.ca_worst_error(c)));
      if (!failed && !phy.ca_decoded(c, NR - 1)) test_fail($sformatf("trial %0d: trained word misdecoded", trial));
      if (trial % 10 == 9 && !failed) test_fail($sformatf("trial %0d: an eye beyond the span trained", trial));
      checked++;
    end
    phy.ca_check = 1'b1;
    saved = ca_centered_word(0);
    phy.ca_shift[0] = 0.0;
    phy.ca_word[0] = ca_centered_word(0);
    if (!phy.ca_decoded(0, 0)) test_fail("centered word misdecoded");
    phy.ca_shift[0] = 4.0;
    if (phy.ca_decoded(0, 0)) test_fail("word four taps off a seven-tap eye decoded");
    phy.ca_shift[0] = 0.0;
    phy.ca_check = 1'b0;
    phy.ca_known[0] = 1'b0;
    $display("ca: %0d sweeps of the models against the reference", checked);
  endtask

  // program 5 with its phymstr window lost

  // where the controller drops its acknowledge: after the third CA point, after the third CS point, after the
  // first restore beat, or after the CA_EXIT of rank 0 (two ranks only)
  localparam int CA_LOST_CA_SWEEP = 0;
  localparam int CA_LOST_CS_SWEEP = 1;
  localparam int CA_LOST_RESTORE = 2;
  localparam int CA_LOST_EXITS = 3;

  function automatic string ca_lost_name(int point);
    case (point)
      CA_LOST_CA_SWEEP: return "CA sweep";
      CA_LOST_CS_SWEEP: return "CS sweep";
      CA_LOST_RESTORE: return "restore";
      default: return "CA_EXITs";
    endcase
  endfunction

  task automatic ca_lost_round(int point, logic [3:0] channels);
    logic [95:0] entry;
    logic [71:0] saved[4];
    logic [71:0] data;
    logic [31:0] value;
    logic [31:0] strikes;
    logic [15:0] lanes;
    logic [63:0] word;
    int taking;
    int first;
    int points;
    int beats;
    int cut_beats;
    int events;
    int exits[4][2];
    int retrains;
    longint cut_cycle;
    longint window_end;
    longint raise_cycle;
    bit cut;

    taking = 0;
    first = -1;
    lanes = '0;
    strikes = '0;
    for (int c = 0; c < NC; c++)
      if (channels[c]) begin
        taking++;
        if (first < 0) first = c;
        lanes[ca_ref.lane_of(c)] = 1'b1;
        strikes[4*c+:4] = 4'd1;
        saved[c] = ca_ref.pending[ca_ref.current_fsp][c];
      end
    points = ca_ref.relative_points();
    cut_beats = point == CA_LOST_CA_SWEEP ? 2 * taking + 1 :
        (point == CA_LOST_CS_SWEEP ? (points + 2) * taking + 1 : 2 * points * taking + 1);
    apb_write(`FMP_REG_ERR_STATUS, 32'hffff_ffff);
    apb_write(`FMP_REG_TRAIN_ERR, 32'hffff);
    wait_cycles(2);
    if (irq) test_fail("interrupt high with ERR_STATUS clear");

    // the retrain, up to the cut
    events = ctrl.protocol_events;
    retrains = ca_retrains[first];
    exits = ca_sent_exits;
    ca_request(channels);
    for (int i = 0; i < 40000 && !ca_running[first]; i++) @(posedge clk);
    if (!ca_running[first]) test_fail($sformatf("no retrain for channels 0x%0h made due by REQ", channels));
    for (int c = 0; c < NC; c++)
      if (channels[c] && phy.ca_word[c] !== saved[c])
        test_fail($sformatf("channel %0d CA word at the PHY %h at the retrain's start, pending %h", c, phy.ca_word[c],
                            saved[c]));
    beats = 0;
    cut = 1'b0;
    for (int i = 0; i < 40000 && !cut; i++) begin
      @(posedge clk);
      if (m_code_valid && m_code_group == `FMP_GROUP_CA) beats++;
      if (point == CA_LOST_EXITS) begin
        word = m_cmd_data[first*`FMP_CMD_W+:`FMP_CMD_W];
        cut = m_cmd_valid[first] && word[ENC_OP_LSB+:ENC_OP_W] == ENC_CA_EXIT && !word[ENC_RANK_BIT];
      end else begin
        cut = beats >= cut_beats;
      end
    end
    if (!cut) test_fail($sformatf("retrain never reached the %s", ca_lost_name(point)));
    if (!dfi_phymstr_req || !dfi_phymstr_ack)
      test_fail($sformatf("no phymstr window open at the %s", ca_lost_name(point)));
    ctrl.phymstr_cut = 1'b1;
    cut_cycle = cyc;
    while (dfi_phymstr_req) begin
      @(posedge clk);
      if (m_code_valid && m_code_group == `FMP_GROUP_CA) beats++;
    end
    window_end = cyc;
    if (ctrl.protocol_events == events) test_fail("the controller did not drop its acknowledge");
    $display("ca: acknowledge dropped at cycle %0d at the %s, request low at %0d after %0d group-3 beats", cut_cycle,
             ca_lost_name(point), window_end, beats);

    // the program writes the saved words back once the window has gone
    for (int c = 0; c < NC; c++) begin
      ca_running[c] = 1'b0;
      ca_end_pending[c] = 0;
      if (channels[c]) ca_ref.window_lost(ca_ref.current_fsp, c, saved[c], window_end);
    end
    ca_ref.retrain_end(channels, 1'b0);
    meas_wait_reg(`FMP_REG_RETRAIN_STATUS, `FMP_RETRAIN_STATUS_BUSY_MASK, 32'h0, 4000, "end of the lost retrain");

    // results, errors and the interrupt
    for (int c = 0; c < NC; c++) begin
      if (!channels[c]) continue;
      meas_ind_read(`FMP_IND_RESULTS, ca_ref.current_fsp * 64 + ca_ref.lane_of(c) * 4 + 2, entry);
      if (entry[71:0] !== ca_ref.status_word(c, 1'b1))
        test_fail($sformatf("%s: results channel %0d word 2 %h, expected %h (CA_MODE_UNKNOWN and fail)",
                            ca_lost_name(point), c, entry[71:0], ca_ref.status_word(c, 1'b1)));
      for (int k = 0; k < 2 && beats < (2 * points + 1) * taking; k++) begin
        meas_ind_read(`FMP_IND_RESULTS, ca_ref.current_fsp * 64 + ca_ref.lane_of(c) * 4 + k, entry);
        if (entry[71:0] !== 72'd0)
          test_fail($sformatf("%s: results channel %0d word %0d %h, %0d of %0d restore beats sent, zero edges expected",
                              ca_lost_name(point), c, k, entry[71:0], beats - 2 * points * taking, taking));
      end
    end
    ca_expect(`FMP_REG_TRAIN_ERR, 32'hffff, 32'(lanes), $sformatf("TRAIN_ERR after a window lost at the %s",
                                                                  ca_lost_name(point)));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (!value[`FMP_ERR_TRAIN] || !value[`FMP_ERR_PROTOCOL])
      test_fail($sformatf("ERR_STATUS 0x%05h after a window lost at the %s, TRAIN and PROTOCOL expected", value,
                          ca_lost_name(point)));
    if (value & ~((32'h1 << `FMP_ERR_TRAIN) | (32'h1 << `FMP_ERR_PROTOCOL) | (32'h1 << `FMP_ERR_RD_RETURN)))
      test_fail($sformatf("ERR_STATUS 0x%05h after a window lost at the %s", value, ca_lost_name(point)));
    if (value[`FMP_ERR_RD_RETURN])
      $display("ca: ERR_STATUS.RD_RETURN after a window lost at the %s", ca_lost_name(point));
    if (!irq) test_fail("no interrupt with ERR_STATUS.TRAIN set and enabled");
    apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_TRAIN);
    wait_cycles(2);
    if (irq) test_fail("interrupt still high with ERR_STATUS.TRAIN cleared");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, strikes, "STRIKE_COUNT after a lost retrain");
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'h1_0f0f, 32'(channels), "RETRAIN_STATUS after a lost retrain");

    // the ranks the exits did not reach are left in training, and firmware brings every rank out
    for (int c = 0; c < NC; c++) begin
      if (!channels[c]) continue;
      if (ca_sent_exits[c][NR-1] != exits[c][NR-1]) test_fail("the acknowledge fell after the last CA_EXIT");
      if (point == CA_LOST_EXITS && ca_sent_exits[c][0] == exits[c][0])
        test_fail("the acknowledge fell before the first CA_EXIT");
      if (point < CA_LOST_RESTORE && ca_sent_exits[c][0] != exits[c][0]) test_fail("CA_EXIT played in the sweep");
    end
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.ca_mode[c][r] = 1'b0;

    // the saved words reach the PHY in a code-batch window ahead of the next retrain
    while (ca_ref.any_dirty() && !dfi_phymstr_req) @(posedge clk);
    if (ca_ref.any_dirty()) test_fail($sformatf("saved CA words not sent before the next phymstr request (%0d cycles)",
                                                cyc - window_end));
    for (int c = 0; c < NC; c++) begin
      if (phy.ca_word[c] !== ca_ref.pending[ca_ref.current_fsp][c])
        test_fail($sformatf("channel %0d CA word at the PHY %h after the lost window, saved %h", c, phy.ca_word[c],
                            ca_ref.pending[ca_ref.current_fsp][c]));
      if (!channels[c]) continue;
      ca_word_read(ca_ref.current_fsp, c, 1'b0, data);
      if (data !== saved[c]) test_fail($sformatf("pending CA word of channel %0d %h after the lost window, saved %h", c,
                                                 data, saved[c]));
    end

    // the backoff, then a clean retrain of the same channels from their kept due bits
    while (!dfi_phymstr_req && cyc - window_end < ca_ref.backoff + 4000) @(posedge clk);
    raise_cycle = cyc;
    $display("RESULT ca_lost_window_%0d_raise_after %0d", point, raise_cycle - window_end);
    if (!dfi_phymstr_req) test_fail("no retrain after the backoff");
    if (raise_cycle - window_end < ca_ref.backoff)
      test_fail($sformatf("retrain raised %0d cycles after the lost window, RETRAIN.BACKOFF %0d",
                          raise_cycle - window_end, ca_ref.backoff));
    ca_wait_retrains(first, retrains + 2, 40000, "retrain after the backoff");
    ca_wait_idle(20000);
    ca_expect(`FMP_REG_RETRAIN_STATUS, 32'h1_0f0f, 32'h0, "RETRAIN_STATUS after the clean retrain");
    ca_expect(`FMP_REG_STRIKE_COUNT, 32'hffff_ffff, 32'h0, "STRIKE_COUNT after the clean retrain");
    ca_expect(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_TRAIN, 32'h0, "ERR_STATUS.TRAIN after the clean retrain");
  endtask

  task automatic ca_lost_window();
    int points;
    ca_setup(CA_WIDE, 1);
    ca_expect_clean = 1'b0;
    ca_configure(4, 0, 4, 1, 1024, 3);
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b0);
    apb_write(`FMP_REG_ERR_IRQ_EN, 32'h1 << `FMP_ERR_TRAIN);
    points = NR > 1 ? 4 : 3;
    for (int point = 0; point < points; point++) begin
      ca_lost_round(point, point % 2 == 1 && NC > 2 ? 4'b0101 : ca_all_channels());
      ca_hit[CA_COVER_UNKNOWN] = 1'b1;
    end
    apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_PROTOCOL);
    ca_finish('0);
  endtask

  // the frequency change at the lower limit of T_INIT.COMPLETE, with the target's CA words all valid
  task automatic ca_init_complete_min();
    int limit;
    int base;
    int other;
    int target;
    int delay;
    int worst;
    logic [71:0] word;
    logic [31:0] state;
    logic [31:0] value;
    limit = int'(`FMP_T_INIT_COMPLETE_MIN);
    worst = 0;
    ca_setup(CA_WIDE, 1);
    apb_write(`FMP_REG_T_INIT, {16'(limit), 16'(`FMP_T_INIT_START_MIN)});
    meas_commit();
    ctrl.init_start_wait = int'(`FMP_T_INIT_START_MIN) + 2;
    ctrl.init_complete_wait = limit + 16;
    inv.init_complete_limit = limit;

    // a second set point with its own CA words, one code apart
    base = ca_ref.current_fsp;
    other = (base + 1) % NF;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++)
        if (upd_ref.valid[base][l][g]) code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[base][l][g]);
    for (int c = 0; c < NC; c++) begin
      word = ca_ref.pending[base][c];
      word[8*c+:8] = word[8*c+:8] + 8'd1;
      ca_word_write(other, c, word);
    end
    value = '0;
    value[6+:2] = other[1:0];
    value[8+:2] = base[1:0];
    apb_write(`FMP_REG_FREQ_MAP, value);
    apb_write(`FMP_REG_FREQ_VALID, 32'h18);
    if (lp_ref != null) begin
      lp_ref.map_frequency(3, other, 1'b1);
      lp_ref.map_frequency(4, base, 1'b1);
    end

    // the oscillator tracker walks every channel and rank at the change
    ca_enable(1'b0, 1'b1);
    osc_wait_used(1, 100000, "first counts");

    for (int round = 0; round < 4; round++) begin
      target = round % 2 == 0 ? other : base;

      // every lane and CA unit dirty; the controller holds off the code batch the CA units raise
      ctrl.phyupd_mode = CTRL_NEVER;
      osc_wait_quiet();
      for (int l = 0; l < NL; l++)
        code_write(upd_ref.current_fsp, l[3:0], `FMP_GROUP_RD, upd_ref.pending[upd_ref.current_fsp][l][`FMP_GROUP_RD]);
      for (int c = 0; c < NC; c++) ca_word_write(ca_ref.current_fsp, c, ca_ref.pending[ca_ref.current_fsp][c]);
      wait_cycles(upd_ref.land_slack);
      apb_read(`FMP_REG_LANE_STATE, state);
      if (state[`FMP_LANE_STATE_DIRTY_LSB+:NL] != {NL{1'b1}})
        test_fail($sformatf("LANE_STATE 0x%08h: not every lane dirty before the change", state));
      ca_expect(`FMP_REG_CA_STATE, 32'hf, 32'(ca_all_channels()), "CA_STATE.DIRTY before the change");

      // dfi_init_start for one cycle, away from any PHY handshake
      ctrl.freq_busy = 1'b1;
      while (dfi_phyupd_req || dfi_phyupd_ack || dfi_phymstr_req || dfi_phymstr_ack || window_kind_now >= 0)
        @(posedge clk);
      upd_ref.pending_switch = target;
      ctrl.dfi_frequency <= round % 2 == 0 ? 3 : 4;
      ctrl.dfi_init_start <= 1'b1;
      @(posedge clk);
      ctrl.dfi_init_start <= 1'b0;
      delay = 0;
      @(posedge clk);
      while (!dfi_init_complete) begin
        if (++delay > limit + 400) test_fail("dfi_init_complete did not rise after a one-cycle dfi_init_start");
        @(posedge clk);
      end
      if (delay > worst) worst = delay;
      if (trace || ca_trace)
        $display("ca: round %0d: set point %0d, dfi_init_complete low %0d cycles after dfi_init_start fell", round,
                 upd_ref.current_fsp, delay);

      // the target's CA words came with the change itself
      for (int c = 0; c < NC; c++)
        if (phy.ca_word[c] !== ca_ref.pending[target][c])
          test_fail($sformatf("round %0d: channel %0d CA word at the PHY %h as dfi_init_complete rose, set point %0d has %h",
                              round, c, phy.ca_word[c], target, ca_ref.pending[target][c]));
      ctrl.freq_busy = 1'b0;
      ctrl.phyupd_mode = CTRL_RANDOM;
      wait_cycles(4);
      lp_check_phy($sformatf("round %0d", round));
      lp_check_status($sformatf("round %0d", round));
      if (ca_ref.current_fsp != target) test_fail($sformatf("round %0d: set point %0d, expected %0d", round,
                                                            ca_ref.current_fsp, target));
    end
    $display("RESULT ca_init_complete_low_after_start_fell %0d", worst);
    if (worst > limit)
      test_fail($sformatf("dfi_init_complete low %0d cycles after dfi_init_start fell, T_INIT.COMPLETE %0d", worst,
                          limit));
    ca_finish((32'h1 << `FMP_ERR_PHYUPD_TIMEOUT) | (32'h1 << `FMP_ERR_MEAS_TIMEOUT) | (32'h1 << `FMP_ERR_RD_RETURN));
  endtask

  task automatic run_ca_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ca_track_ramp": ca_track_ramp(1'b0);
      "ca_track_periodic": ca_track_ramp(1'b1);
      "ca_dirty_selfrefresh": ca_dirty_selfrefresh();
      "ca_default_sizes": ca_default_sizes();
      "ca_nofit": ca_nofit();
      "ca_strikes": ca_strikes();
      "ca_scale_commit": ca_scale_commit();
      "ca_fw_start": ca_fw_start();
      "ca_freq_mid": ca_cut(0);
      "ca_cut_before_exit": ca_cut(1);
      "ca_reset_mid": ca_cut(2);
      "ca_no_phymstr_ack": ca_no_phymstr_ack();
      "ca_init_program": ca_init_program();
      "ca_apb_words": ca_apb_words();
      "ca_disabled": ca_disabled();
      "ca_upd_latency": ca_upd_latency();
      "ca_idle": ca_idle();
      "ca_idle_all": ca_idle_all();
      "ca_selfrefresh_gating": ca_selfrefresh_gating();
      "ca_window_64": ca_window_64();
      "ca_phymstr_escalation": ca_phymstr_escalation();
      "ca_model_check": ca_model_check();
      "ca_lost_window": ca_lost_window();
      "ca_init_complete_min": ca_init_complete_min();
      default: found = 1'b0;
    endcase
  endtask
