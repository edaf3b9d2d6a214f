  localparam logic [71:0] VREF_PATTERN = 72'h3c_a5_69_96_5a_c3_e1_0f_f0;
  localparam int VREF_PATTERN_INDEX = 1;
  localparam int VREF_TABLE_START = 48;
  localparam int VREF_CAPTURE_GAP = 7;
  localparam int VREF_OFFSET = 12;
  localparam int VREF_EXPONENT = 11;
  localparam int VREF_FREQ_HOME = 5;
  localparam int VREF_FREQ_OTHER = 6;

  fmp_ref_vref vref_ref;
  bit vref_monitor_on = 1'b0;
  bit vref_trace = 1'b0;
  initial vref_trace = $test$plusargs("VREF_TRACE");
  bit vref_fsp_trace = 1'b0;

  // registers as the APB port wrote them; shadowed ones take effect at the commit
  logic [31:0] vref_ind_addr = '0;
  logic [95:0] vref_ind_data = '0;
  logic [8:0] vref_ind_mask = 9'h1ff;
  logic [71:0] vref_patterns[16];
  logic [31:0] vref_prog_vote = `FMP_VREF_VOTE_RESET;
  logic [31:0] vref_prog_interval = `FMP_VREF_INTERVAL_RESET;
  logic [31:0] vref_prog_timing = `FMP_READ_TIMING_RESET;
  int vref_latency = `FMP_READ_TIMING_LATENCY_RESET;
  int vref_tolerance = `FMP_READ_TIMING_TOLERANCE_RESET;
  bit vref_commit_pending = 1'b0;
  logic [31:0] vref_ctrl_seen = `FMP_CTRL_RESET_FIXED;
  int vref_fsp_seen = -1;

  // read tags per channel, as the specification's read return section orders them
  typedef struct {
    longint due;
    bit vertical;
    int rank;
    int pattern;
  } vref_tag_t;

  vref_tag_t vref_tags[NC][$];
  longint vref_drop_until[NC];
  int vref_rd_failures = 0;
  longint vref_last_vertical = -1000000;
  longint vref_last_end = -1000000;
  longint vref_last_step_end = -1000000;

  // cycles a predicted step may take to land after its measurement ended
  int vref_land_slack = 24;
  bit vref_window_prev = 1'b0;
  bit vref_discard = 1'b0;
  logic vref_init_start_prev = 1'b0;

  // lanes whose BYTE words a running training program guards
  logic [15:0] vref_guard_lanes = '0;

  always @(posedge clk) begin : vref_monitor
    bit window_now;
    int lane;
    logic [63:0] word;
    logic [3:0] op;
    vref_tag_t tag;
    if (!rst_n) begin
      vref_hold_exit <= '0;
      vref_monitor_reset();
    end else begin
      vref_hold_exit <= '0;
      inv.vref_pause = train_active;
      if (vref_tracking && !vref_monitor_on) vref_attach();

      // register traffic
      if (apb_psel && apb_penable && s_apb_pready && !s_apb_pslverr) begin
        if (apb_pwrite) vref_note_write(apb_paddr, apb_pwdata);
        else if (apb_paddr == `FMP_REG_COMMIT && !s_apb_prdata[0] && vref_commit_pending) vref_commit_done();
      end

      // a new current set point
      if (vref_fsp_seen >= 0 && upd_ref.current_fsp != vref_fsp_seen) begin
        if (vref_trace || vref_fsp_trace)
        $display("vref %0d: set point %0d to %0d", cyc, vref_fsp_seen, upd_ref.current_fsp);
        if (vref_monitor_on) vref_ref.set_point_changed(cyc);
        for (int l = 0; l < NL; l++) inv.vref_rebase(l);
      end
      vref_fsp_seen = upd_ref.current_fsp;

      // a frequency change discards the measurement it meets
      if (dfi_init_start && !vref_init_start_prev && vref_monitor_on && vref_ref.open) vref_discard = 1'b1;
      vref_init_start_prev = dfi_init_start;

      // injected commands; the firmware of these tests captures every read, mode-register read and oscillator read
      for (int c = 0; c < NC; c++) begin
        if (m_cmd_vertical[c] && !m_cmd_valid[c]) test_fail($sformatf("m_cmd_vertical[%0d] high without m_cmd_valid", c));
        if (!m_cmd_valid[c]) continue;
        word = m_cmd_data[c*`FMP_CMD_W+:`FMP_CMD_W];
        op = word[ENC_OP_LSB+:ENC_OP_W];
        if (op != ENC_READ && op != ENC_MRR && op != ENC_OSC_READ) continue;
        tag.due = cyc + longint'(vref_latency);
        tag.vertical = m_cmd_vertical[c];
        tag.rank = int'(word[ENC_RANK_BIT]);
        tag.pattern = int'(word[ENC_PAT_LSB+:ENC_PAT_W]);
        vref_tags[c].push_back(tag);
        if (tag.vertical) begin
          vref_last_vertical = cyc;
          if (vref_monitor_on) vref_ref.measurement_start(upd_ref.current_fsp);
        end
      end

      // tags whose range passed, then the returns
      for (int c = 0; c < NC; c++) begin
        if (vref_tags[c].size() > 0 && cyc > vref_tags[c][0].due + vref_tolerance) vref_tag_failure(c, "missing");
        if (!s_rd_valid[c]) continue;
        if (vref_tags[c].size() > 0 && cyc >= vref_tags[c][0].due - vref_tolerance &&
            cyc <= vref_tags[c][0].due + vref_tolerance) begin
          tag = vref_tags[c].pop_front();
          if (vref_monitor_on)
            vref_ref.add_return(c, tag.rank, tag.vertical, vref_patterns[tag.pattern],
                                s_rd_early[c*`FMP_RD_W+:`FMP_RD_W], s_rd_late[c*`FMP_RD_W+:`FMP_RD_W]);
        end else if (cyc > vref_drop_until[c]) begin
          vref_tag_failure(c, "stray");
        end
      end

      // a window ends the measurement it carried; initialization ends one once its reads are in
      window_now = (dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack) ||
                   (dfi_ctrlupd_req && dfi_ctrlupd_ack) || !dfi_init_complete;
      if (vref_monitor_on && vref_ref.open) begin
        if (vref_window_prev && !window_now) vref_end_measurement();
        else if (!dfi_init_complete && vref_tags_empty() &&
                 (vref_ref.vertical_reads == vref_ref.expected_reads() ||
                  cyc - vref_last_vertical > longint'(NR * VREF_SLOT_LENGTH)))
          vref_end_measurement();
      end
      vref_window_prev = window_now;

      // read VREF at the PHY
      if (m_code_valid && m_code_group == `FMP_GROUP_BYTE && !train_active && !rel_filter_on && vref_monitor_on) begin
        lane = (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
        vref_ref.byte_beat(lane, int'(m_code_data[8*`FMP_VREF_CODE+:8]), cyc);
      end

      // hold exits for the cover points
      if (vref_monitor_on) begin
        while (vref_ref.exit_events.size() > 0) begin
          vref_hold_exit[vref_ref.exit_events[0].kind] <= 1'b1;
          if (vref_trace)
            $display("vref %0d: lane %0d hold ends, kind %0d", cyc, vref_ref.exit_events[0].lane,
                     vref_ref.exit_events[0].kind);
          void'(vref_ref.exit_events.pop_front());
        end
        if (vref_ref.errors > 0) test_fail(vref_ref.first_error);
      end
    end
  end

  // With the training-window filter of the random latency test on, BYTE beats come from it, at the
  // falling edge after the monitor's own events of the cycle. The batch that opens a retrain's window
  // can serve a stepped lane and end its hold, while the sweep and restore beats are left out.
  always @(negedge clk) begin : vref_filtered_beat
    if (rst_n && rel_filter_on && vref_monitor_on && rel_beat_taken && rel_beat_group == `FMP_GROUP_BYTE)
      vref_ref.byte_beat((rel_beat_channel * NR + rel_beat_rank) * 2 + rel_beat_byte,
                         int'(rel_beat_data[8*`FMP_VREF_CODE+:8]), rel_beat_cycle);
  end

  function automatic void vref_monitor_reset();
    for (int c = 0; c < NC; c++) begin
      vref_tags[c].delete();
      vref_drop_until[c] = -1000000;
    end
    vref_ind_mask = 9'h1ff;
    vref_prog_vote = `FMP_VREF_VOTE_RESET;
    vref_prog_interval = `FMP_VREF_INTERVAL_RESET;
    vref_prog_timing = `FMP_READ_TIMING_RESET;
    vref_latency = `FMP_READ_TIMING_LATENCY_RESET;
    vref_tolerance = `FMP_READ_TIMING_TOLERANCE_RESET;
    vref_commit_pending = 1'b0;
    vref_ctrl_seen = `FMP_CTRL_RESET_FIXED;
    vref_window_prev = 1'b0;
    vref_discard = 1'b0;
    for (int l = 0; l < 16; l++) inv.vref_rebase(l);
    if (vref_ref != null) begin
      vref_ref.reset();
      vref_settings_active();
      vref_ref.channels_enabled = 4'((1 << NC) - 1);
    end
  endfunction

  // the tests of other lists that load the read VREF firmware are checked by the same reference
  function automatic void vref_attach();
    vref_ref = new(NC, NR);
    upd_ref.vref = vref_ref;
    vref_settings_active();
    vref_ref.channels_enabled = vref_ctrl_seen[`FMP_CTRL_CH_EN_LSB+:4] & 4'((1 << NC) - 1);
    vref_monitor_on = 1'b1;
    vref_ref.set_enable(vref_ctrl_seen[`FMP_CTRL_VREF_EN_LSB], cyc);
  endfunction

  function automatic void vref_settings_active();
    if (vref_ref == null) return;
    vref_ref.threshold = int'(vref_prog_vote[`FMP_VREF_VOTE_THRESHOLD_LSB+:`FMP_VREF_VOTE_THRESHOLD_W]);
    vref_ref.quiet = int'(vref_prog_vote[`FMP_VREF_VOTE_QUIET_LSB+:`FMP_VREF_VOTE_QUIET_W]);
    vref_ref.int_min = int'(vref_prog_interval[`FMP_VREF_INTERVAL_MIN_LSB+:`FMP_VREF_INTERVAL_MIN_W]);
    vref_ref.int_max = int'(vref_prog_interval[`FMP_VREF_INTERVAL_MAX_LSB+:`FMP_VREF_INTERVAL_MAX_W]);
    vref_ref.high_mark = int'(vref_prog_interval[`FMP_VREF_INTERVAL_HIGH_MARK_LSB+:`FMP_VREF_INTERVAL_HIGH_MARK_W]);
  endfunction

  function automatic void vref_commit_done();
    vref_commit_pending = 1'b0;
    vref_latency = int'(vref_prog_timing[`FMP_READ_TIMING_LATENCY_LSB+:`FMP_READ_TIMING_LATENCY_W]);
    vref_tolerance = int'(vref_prog_timing[`FMP_READ_TIMING_TOLERANCE_LSB+:`FMP_READ_TIMING_TOLERANCE_W]);
    vref_settings_active();
  endfunction

  function automatic void vref_note_write(logic [15:0] addr, logic [31:0] data);
    int target;
    int index;
    int fsp;
    int lane;
    case (addr)
      `FMP_REG_CTRL: begin
        vref_ctrl_seen = data;

        // the steps of a measurement are dropped if the enable falls before the tracker offers them
        if (vref_monitor_on && vref_ref.enabled && !data[`FMP_CTRL_VREF_EN_LSB] &&
            cyc - vref_last_step_end <= longint'(vref_land_slack))
          vref_ref.fail($sformatf("CTRL.VREF_EN cleared %0d cycles after a measurement that stepped, so its steps may or may not be taken",
                                  cyc - vref_last_step_end));
        if (vref_ref != null) begin
          vref_ref.channels_enabled = data[`FMP_CTRL_CH_EN_LSB+:4] & 4'((1 << NC) - 1);
          if (vref_monitor_on) vref_ref.set_enable(data[`FMP_CTRL_VREF_EN_LSB], cyc);
        end
      end
      `FMP_REG_VREF_VOTE: vref_prog_vote = data;
      `FMP_REG_VREF_INTERVAL: vref_prog_interval = data;
      `FMP_REG_READ_TIMING: vref_prog_timing = data;
      `FMP_REG_COMMIT: if (data[0]) vref_commit_pending = 1'b1;
      `FMP_REG_IND_ADDR: vref_ind_addr = data;
      `FMP_REG_IND_DATA: vref_ind_data[31:0] = data;
      `FMP_REG_IND_DATA + 4: vref_ind_data[63:32] = data;
      `FMP_REG_IND_DATA + 8: vref_ind_data[95:64] = data;
      `FMP_REG_IND_MASK: vref_ind_mask = data[8:0];
      `FMP_REG_IND_CTRL: begin
        if (!data[`FMP_IND_CTRL_WRITE_LSB]) return;
        target = int'(vref_ind_addr[`FMP_IND_ADDR_TARGET_LSB+:`FMP_IND_ADDR_TARGET_W]);
        index = int'(vref_ind_addr[`FMP_IND_ADDR_INDEX_LSB+:`FMP_IND_ADDR_INDEX_W]);
        if (target == `FMP_IND_PATTERN && index < 16) vref_patterns[index] = vref_ind_data[71:0];
        if (target != `FMP_IND_CODE_PENDING) return;
        fsp = index / 64;
        lane = (index / 4) % 16;
        if (index % 4 != `FMP_GROUP_BYTE || !vref_ind_mask[`FMP_VREF_CODE] || fsp != upd_ref.current_fsp || lane >= NL)
          return;
        inv.vref_write_seen(lane, int'(vref_ind_data[8*`FMP_VREF_CODE+:8]));
        if (vref_monitor_on) vref_ref.code_set(lane, 1'b0, cyc);
      end
      default: ;
    endcase
  endfunction

  function automatic bit vref_tags_empty();
    for (int c = 0; c < NC; c++) if (vref_tags[c].size() > 0) return 1'b0;
    return 1'b1;
  endfunction

  // every tag of the channel fails; returns in the drop window that follows are dropped without error
  function automatic void vref_tag_failure(int channel, string what);
    vref_rd_failures++;
    if (vref_trace) $display("vref %0d: channel %0d %s return, %0d tags failed", cyc, channel, what,
                             vref_tags[channel].size());
    vref_tags[channel].delete();
    vref_drop_until[channel] = cyc + longint'(vref_latency + vref_tolerance);
    if (vref_monitor_on) vref_ref.add_fault();
  endfunction

  // the measurement ends: votes into the reference, its steps into the update reference
  function automatic void vref_end_measurement();
    fmp_ref_vref::step_t step;
    int steps[9];
    int code;
    int slack;
    if (!vref_tags_empty()) vref_ref.add_fault();
    vref_ref.measurement_end(cyc, vref_discard);
    vref_discard = 1'b0;
    vref_last_end = cyc;
    if (vref_ref.steps.size() > 0) vref_last_step_end = cyc;
    if (vref_trace)
      $display("vref %0d: measurement %0d ends, clean %0d, sum %0d, exponent %0d, quiet %0d, holds %h", cyc,
               vref_ref.measurements, vref_ref.clean_measurements, vref_ref.last_sum, vref_ref.exponent,
               vref_ref.quiet_count, vref_ref.hold_mask());
    while (vref_ref.steps.size() > 0) begin
      step = vref_ref.steps.pop_front();
      code = int'(upd_ref.pending[step.fsp][step.lane][`FMP_GROUP_BYTE][8*`FMP_VREF_CODE+:8]);
      if (vref_trace) $display("vref %0d: lane %0d steps %0d from %0d", cyc, step.lane, step.direction, code);
      vref_ref.step_outcome(step, code, vref_guard_lanes[step.lane], cyc);
      if (vref_guard_lanes[step.lane]) continue;
      for (int k = 0; k < 9; k++) steps[k] = 0;
      steps[`FMP_VREF_CODE] = step.direction;
      slack = upd_ref.land_slack;
      upd_ref.land_slack = vref_land_slack;
      if (!upd_ref.apply_delta(step.fsp, step.lane, `FMP_GROUP_BYTE, steps, step.cycle))
        vref_ref.step_stale(step.lane, cyc);
      upd_ref.land_slack = slack;
      inv.vref_steps[step.lane]++;
    end
  endfunction

  // the PHY model's vertical eye, centred on a read VREF code
  task automatic vref_eye_center(int lane, real center);
    phy.set_vertical(lane, center, phy.vertical_height[lane]);
  endtask

  function automatic real vref_eye_now(int lane);
    return phy.vertical_center(lane);
  endfunction

  task automatic vref_eye_shape(real height, real sigma, real ramp);
    for (int l = 0; l < NL; l++) phy.vertical_height[l] = height;
    phy.vertical_sigma = sigma;
    phy.set_vertical_ramp(ramp);
  endtask

  // firmware and registers

  function automatic logic [95:0] vref_entry(int idle, bit last);
    logic [95:0] entry;
    entry = {13'd0, enc_entry(enc_read(VREF_PATTERN_INDEX), idle, last, 1'b0, 1'b1, VREF_PATTERN_INDEX, 1'b1, 1'b0, 0)};
    entry[`FMP_ENTRY_VERTICAL] = 1'b1;
    return entry;
  endfunction

  function automatic logic [31:0] vref_ctrl_value(bit init_done, bit vref_en);
    logic [31:0] value;
    value = meas_ctrl_value(init_done, 1'b0, 1'b0);
    value[`FMP_CTRL_VREF_EN_LSB] = vref_en;
    return value;
  endfunction

  function automatic logic [71:0] vref_byte_word(int code);
    logic [71:0] word;
    for (int k = 0; k < 9; k++) word[8*k+:8] = 8'd64;
    word[8*`FMP_BYTE_EDGE_OFFSET+:8] = MEAS_EDGE_OFFSET[7:0];
    word[8*`FMP_BYTE_VREF_OFFSET+:8] = VREF_OFFSET[7:0];
    word[8*`FMP_VREF_CODE+:8] = code[7:0];
    return word;
  endfunction

  task automatic vref_program(int threshold, int exponent, int high_mark);
    apb_write(`FMP_REG_VREF_VOTE, (32'd4 << `FMP_VREF_VOTE_QUIET_LSB) | threshold);
    apb_write(`FMP_REG_VREF_INTERVAL, {16'(high_mark), 3'd0, 5'(exponent), 3'd0, 5'(exponent)});
  endtask

  // Bring the block up with the eye of every lane centred on its code and only read VREF tracking
  // enabled. Ages are high, so that a stepped lane stays unserved until a test asks for a ctrlupd.
  task automatic vref_setup(int code = 128, int threshold = 32, bit leave_init = 1'b1, bit enable = 1'b1);
    logic [71:0] rd;
    logic [31:0] slot;
    vref_ref = new(NC, NR);
    upd_ref.vref = vref_ref;
    vref_monitor_on = 1'b1;
    vref_settings_active();
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;

    phy.edge_sigma = 0.0;
    phy.ramp = 0.0;
    phy.read_latency = 16;
    phy.clear_faults();
    vref_eye_shape(2.0 * VREF_OFFSET + 5.0, 0.0, 0.0);
    for (int l = 0; l < NL; l++) begin
      vref_eye_center(l, real'(code));
      for (int k = 0; k < 9; k++) phy.set_center(l, k, 128.0);
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.load_pattern(c, r, VREF_PATTERN_INDEX, VREF_PATTERN);

    meas_write64(`FMP_REG_RANK_MASK, ENC_RANK_MASK);
    meas_write64(`FMP_REG_RANK0_SEL, ENC_RANK0_SEL);
    meas_write64(`FMP_REG_RANK1_SEL, ENC_RANK1_SEL);
    meas_ind_write(`FMP_IND_PATTERN, VREF_PATTERN_INDEX, {24'd0, VREF_PATTERN});
    meas_ind_write(`FMP_IND_CMDTAB, VREF_TABLE_START, vref_entry(VREF_CAPTURE_GAP - 1, 1'b0));
    meas_ind_write(`FMP_IND_CMDTAB, VREF_TABLE_START + 1, vref_entry(0, 1'b1));
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = VREF_TABLE_START;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = VREF_SLOT_LENGTH;
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_VREF_TRACK, slot);

    rd = {9{8'd128}};
    for (int l = 0; l < NL; l++) begin
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_RD, rd);
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_WR, rd);
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, vref_byte_word(code));
    end
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "initial code stream");

    apb_write(`FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL);
    vref_program(threshold, VREF_EXPONENT, NL > 2 ? 96 : 12);
    apb_write(`FMP_REG_AGE_SOFT, 32'd8000);
    apb_write(`FMP_REG_AGE_HARD, 32'd8100);
    apb_write(`FMP_REG_AGE_MAX, 32'd8190);
    if (!leave_init) begin
      meas_commit();
      if (enable) apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b0, 1'b1));
      return;
    end
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b0));
    meas_wait_dfi_init();
    meas_commit();
    if (enable) apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b1));
  endtask

  // waits and checks

  task automatic vref_wait_clean(int count, int limit);
    longint start = cyc;
    int target = vref_ref.clean_measurements + count;
    while (vref_ref.clean_measurements < target) begin
      if (cyc - start > limit) test_fail($sformatf("%0d clean VREF measurements not seen within %0d cycles", count, limit));
      @(posedge clk);
    end
  endtask

  task automatic vref_wait_measurement(int limit);
    longint start = cyc;
    int target = vref_ref.measurements + 1;
    while (vref_ref.measurements < target) begin
      if (cyc - start > limit) test_fail($sformatf("no VREF measurement ended within %0d cycles", limit));
      @(posedge clk);
    end
  endtask

  // the deltas and responses of the last measurement have settled
  task automatic vref_settle();
    while (dfi_phyupd_req || dfi_phymstr_req || dfi_ctrlupd_ack) @(posedge clk);
    wait_cycles(vref_land_slack + 16);
  endtask

  // VREF_STATUS against the reference
  task automatic vref_check_status(string where);
    logic [31:0] value;
    logic [15:0] hold;
    apb_read(`FMP_REG_VREF_STATUS, value);
    hold = value[`FMP_VREF_STATUS_HOLD_LSB+:`FMP_VREF_STATUS_HOLD_W];
    if (hold !== vref_ref.hold_mask())
      test_fail($sformatf("%s: VREF_STATUS.HOLD 0x%04h, reference 0x%04h", where, hold, vref_ref.hold_mask()));
    if (vref_ref.enabled &&
        int'(value[`FMP_VREF_STATUS_INTERVAL_LSB+:`FMP_VREF_STATUS_INTERVAL_W]) != vref_ref.exponent)
      test_fail($sformatf("%s: VREF_STATUS.INTERVAL %0d, reference %0d", where,
                          value[`FMP_VREF_STATUS_INTERVAL_LSB+:`FMP_VREF_STATUS_INTERVAL_W], vref_ref.exponent));
  endtask

  function automatic int vref_pending(int lane);
    return int'(upd_ref.pending[upd_ref.current_fsp][lane][`FMP_GROUP_BYTE][8*`FMP_VREF_CODE+:8]);
  endfunction

  // read VREF of a lane in the block's pending copy against the reference
  task automatic vref_expect_pending(int lane, string where);
    logic [71:0] word;
    code_read(upd_ref.current_fsp[1:0], lane[3:0], `FMP_GROUP_BYTE, 1'b0, word);
    if (int'(word[8*`FMP_VREF_CODE+:8]) != vref_pending(lane))
      test_fail($sformatf("%s: pending read VREF of lane %0d is %0d, reference %0d", where, lane,
                          word[8*`FMP_VREF_CODE+:8], vref_pending(lane)));
  endtask

  function automatic int vref_phy_code(int lane);
    return phy.code_of(lane, `FMP_GROUP_BYTE, `FMP_VREF_CODE);
  endfunction

  // A ctrlupd that serves every dirty lane. A due measurement can run in its window after the batch, and
  // a PHY request raised first refuses it, so it is asked again.
  task automatic vref_serve();
    int acked;
    for (int attempt = 0; attempt < 8; attempt++) begin
      while (ctrl.ctrlupd_busy || dfi_phyupd_req || dfi_phymstr_req) @(posedge clk);
      acked = ctrl.ctrlupd_acked;
      ctrl.ctrlupd(64);
      wait_cycles(8);
      if (ctrl.ctrlupd_acked != acked) return;
    end
    test_fail("no ctrlupd acknowledged in eight attempts");
  endtask

  task automatic vref_wait_window();
    while (!(dfi_phyupd_req && dfi_phyupd_ack && m_cmd_vertical != '0)) @(posedge clk);
  endtask

  // one lane off its eye centre by more than the vote needs; every other lane centred
  task automatic vref_offset_lane(int lane, real distance);
    for (int l = 0; l < NL; l++) vref_eye_center(l, real'(vref_pending(l)));
    vref_eye_center(lane, real'(vref_pending(lane)) + distance);
  endtask

  task automatic vref_finish(logic [31:0] allowed_errors);
    logic [31:0] status;
    logic [31:0] sat;
    if (vref_ref.enabled) begin
      apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b0));
      meas_wait_reg(`FMP_REG_STATUS, `FMP_STATUS_INJ_BUSY_MASK, 32'h0, 20000, "injector idle");
      while (dfi_phyupd_req || dfi_phymstr_req) @(posedge clk);
      wait_cycles(16);
    end
    if (vref_ref.errors > 0) test_fail(vref_ref.first_error);
    for (int l = 0; l < NL; l++) begin
      apb_read(`FMP_REG_SAT_LANE + 4 * l, sat);
      if (sat[18+`FMP_VREF_CODE] != vref_ref.sat_lane[l])
        test_fail($sformatf("SAT_LANE%0d read VREF bit %0d, reference %0d", l, sat[18+`FMP_VREF_CODE],
                            vref_ref.sat_lane[l]));
    end
    apb_read(`FMP_REG_ERR_STATUS, status);
    if (status[`FMP_ERR_STATUS_SATURATION_LSB] != vref_ref.saturation)
      test_fail($sformatf("ERR_STATUS.SATURATION %0d, reference %0d", status[`FMP_ERR_STATUS_SATURATION_LSB],
                          vref_ref.saturation));
    if (status[`FMP_ERR_STATUS_RD_RETURN_LSB] != (vref_rd_failures > 0))
      test_fail($sformatf("ERR_STATUS.RD_RETURN %0d after %0d failed tags", status[`FMP_ERR_STATUS_RD_RETURN_LSB],
                          vref_rd_failures));
    if ((status & ~allowed_errors & ~`FMP_ERR_STATUS_SATURATION_MASK & ~`FMP_ERR_STATUS_RD_RETURN_MASK) != 0)
      test_fail($sformatf("unexpected ERR_STATUS 0x%04h (allowed 0x%04h)", status, allowed_errors));
    $display("vref: %0d measurements, %0d clean, %0d discarded, %0d steps, %0d served, %0d clamped, %0d dropped",
             vref_ref.measurements, vref_ref.clean_measurements, vref_ref.discarded, vref_ref.steps_total,
             vref_ref.served_total, vref_ref.clamps, vref_ref.drops);
    $display("vref: hold exits served %0d clamp %0d stale %0d train drop %0d train write %0d apb %0d fsp %0d enable %0d",
             vref_ref.exits[0], vref_ref.exits[1], vref_ref.exits[2], vref_ref.exits[3], vref_ref.exits[4],
             vref_ref.exits[5], vref_ref.exits[6], vref_ref.exits[7]);
    upd_finish(40000);
  endtask

  task automatic vref_expect_exits(int kind, int count, string what);
    if (vref_ref.exits[kind] < count)
      test_fail($sformatf("%s: %0d hold exits of this kind, at least %0d expected", what, vref_ref.exits[kind], count));
  endtask

  // tests

  // A lane four codes below its eye steps once, stays on hold through measurements in which it casts no
  // vote, and is freed by the stream that sends its step. A stream that reads the lane before its
  // step lands leaves it on hold.
  task automatic vref_hold_served();
    int lane;
    int steps;
    int rounds;
    set_watchdog(600000);
    vref_setup();
    lane = $urandom_range(NL - 1, 0);
    vref_offset_lane(lane, 4.0);
    vref_wait_clean(1, 20000);
    vref_settle();
    if (vref_ref.steps_total != 1 || !vref_ref.hold[lane]) test_fail("the first measurement did not step the lane once");
    vref_check_status("after the step");
    vref_expect_pending(lane, "after the step");

    // on hold: more measurements, no vote, no second step
    steps = vref_ref.steps_total;
    vref_wait_clean(2, 20000);
    vref_settle();
    if (vref_ref.steps_total != steps) test_fail("a lane on hold stepped again");
    vref_check_status("two measurements on hold");
    if (vref_phy_code(lane) != vref_pending(lane) - 1) test_fail("the step reached the PHY without a window");

    // served: the hold ends, and the lane steps again at the next measurement, which may be the one of
    // the ctrlupd window
    vref_serve();
    vref_settle();
    vref_expect_exits(fmp_ref_vref::EXIT_SERVED, 1, "served");
    vref_check_status("after the stream");
    if (vref_ref.steps_total == steps) vref_wait_clean(1, 20000);
    vref_settle();
    if (vref_ref.steps_total != steps + 1) test_fail("the served lane did not step again");
    vref_serve();
    vref_settle();

    // every lane dirty, and a ctrlupd as the measurement window closes: its stream reads the lane before
    // the step lands, so the hold stays until the next stream
    for (rounds = 0; rounds < 8 && vref_ref.early_stream_reads == 0; rounds++) begin
      vref_offset_lane(lane, 4.0);
      for (int l = 0; l < NL; l++) rev_masked_write(meas_fsp, l, `FMP_GROUP_WR, {$urandom, $urandom, $urandom}, 9'h0);
      vref_wait_window();
      while (dfi_phyupd_req) @(posedge clk);
      while (dfi_phyupd_ack) @(posedge clk);
      ctrl.ctrlupd(64);
      vref_settle();
      vref_check_status($sformatf("round %0d after the first stream", rounds));
      vref_serve();
      vref_settle();
      vref_check_status($sformatf("round %0d after the second stream", rounds));
    end
    $display("RESULT vref_early_stream_rounds %0d", rounds);
    if (vref_ref.early_stream_reads == 0) test_fail("no stream read a stepped lane before its step landed");
    vref_finish('0);
  endtask

  // A lane stepped to 255 by an eye far above: the next step is clamped, sets SAT_LANE and
  // ERR_STATUS.SATURATION and ends the hold without a stream.
  task automatic vref_hold_clamp();
    int lane;
    set_watchdog(400000);
    vref_setup(254);
    lane = $urandom_range(NL - 1, 0);
    vref_eye_center(lane, 280.0);
    vref_wait_clean(1, 20000);
    vref_settle();
    vref_check_status("step to 255");
    vref_serve();
    vref_settle();
    if (vref_phy_code(lane) != 255) test_fail($sformatf("lane %0d read VREF %0d at the PHY, expected 255", lane,
                                                         vref_phy_code(lane)));
    vref_wait_clean(1, 20000);
    vref_settle();
    vref_expect_exits(fmp_ref_vref::EXIT_CLAMP, 1, "clamp");
    vref_check_status("after the clamp");
    meas_wait_reg(`FMP_REG_ERR_STATUS, `FMP_ERR_STATUS_SATURATION_MASK, `FMP_ERR_STATUS_SATURATION_MASK, 1000,
                  "ERR_STATUS.SATURATION");
    vref_wait_clean(2, 20000);
    vref_settle();
    vref_check_status("clamped again");
    vref_serve();
    vref_settle();
    if (vref_phy_code(lane) != 255) test_fail("the read VREF left 255 or wrapped");
    vref_finish(`FMP_ERR_STATUS_SATURATION_MASK);
  endtask

  // In initialization, CTRL.BOOT_FSP moves the current set point just after a measurement that stepped
  // a lane. A change before the tracker has ended the measurement discards it, a step still queued at
  // the change is stale, and a later one has landed. The monitor ends the measurement at its last return,
  // a few cycles before the tracker does, so all three are legal. The hold ends at the change in each
  // case, and the write comes one cycle later each round until a step was dropped as stale.
  task automatic vref_hold_stale();
    int lane;
    int other;
    int home;
    int delay;
    int code;
    logic [31:0] value;
    logic [71:0] word;
    logic [71:0] other_word;
    bit stale_seen;
    int rounds[3] = '{0, 0, 0};
    set_watchdog(1200000);
    home = meas_fsp;
    other = (meas_fsp + 1) % NF;
    vref_setup(128, 32, 1'b0, 1'b0);
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[home][l][g]);
    wait_cycles(upd_ref.land_slack);
    lane = $urandom_range(NL - 1, 0);
    stale_seen = 1'b0;
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b0, 1'b1));
    for (delay = 0; delay < 48 && !stale_seen; delay++) begin
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
      vref_offset_lane(lane, 4.0);
      code = vref_pending(lane);
      while (!vref_ref.open) @(posedge clk);
      while (vref_ref.open) @(posedge clk);
      wait_cycles(delay);

      // the other set point, then home again once the step has settled; the streams of initialization
      // at either set point are left unchecked
      upd_ref_paused = 1'b1;
      value = vref_ctrl_value(1'b0, 1'b1);
      value[`FMP_CTRL_BOOT_FSP_LSB+:2] = other[1:0];
      apb_write(`FMP_REG_CTRL, value);
      upd_ref.set_current_fsp(other);

      // A step taken after the change holds its lane until the stale drop, which came about 60 cycles
      // after the change in the large build, so the reads wait well past that.
      vref_settle();
      wait_cycles(400);
      apb_read(`FMP_REG_ERR_STATUS, value);
      code_read(home[1:0], lane[3:0], `FMP_GROUP_BYTE, 1'b0, word);
      code_read(other[1:0], lane[3:0], `FMP_GROUP_BYTE, 1'b0, other_word);
      $display("vref: delay %0d, DELTA_STALE %0d, read VREF %0d at the old set point and %0d at the new one", delay,
               value[`FMP_ERR_STATUS_DELTA_STALE_LSB], word[8*`FMP_VREF_CODE+:8], other_word[8*`FMP_VREF_CODE+:8]);
      if (other_word[8*`FMP_VREF_CODE+:8] !== upd_ref.pending[other][lane][`FMP_GROUP_BYTE][8*`FMP_VREF_CODE+:8])
        test_fail($sformatf("a step of a measurement started at set point %0d moved read VREF of lane %0d at set point %0d",
                            home, lane, other));
      vref_check_status($sformatf("delay %0d, at the other set point", delay));
      if (value[`FMP_ERR_STATUS_DELTA_STALE_LSB]) begin
        if (int'(word[8*`FMP_VREF_CODE+:8]) != code)
          test_fail($sformatf("stale step moved read VREF of lane %0d to %0d", lane, word[8*`FMP_VREF_CODE+:8]));
        upd_ref.pending[home][lane][`FMP_GROUP_BYTE][8*`FMP_VREF_CODE+:8] = code[7:0];
        vref_ref.step_stale(lane, cyc);
        stale_seen = 1'b1;
        rounds[1]++;
      end else if (int'(word[8*`FMP_VREF_CODE+:8]) == code) begin
        upd_ref.pending[home][lane][`FMP_GROUP_BYTE][8*`FMP_VREF_CODE+:8] = code[7:0];
        vref_ref.measurement_withdrawn(lane);
        rounds[0]++;
      end else if (int'(word[8*`FMP_VREF_CODE+:8]) == code + 1) begin
        rounds[2]++;
      end else begin
        test_fail($sformatf("read VREF of lane %0d is %0d, expected %0d or %0d", lane, word[8*`FMP_VREF_CODE+:8],
                            code, code + 1));
      end
      apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b0, 1'b1));
      upd_ref.set_current_fsp(home);
      wait_cycles(upd_ref.land_slack);
      for (int g = 0; g < 3; g++)
        if (upd_ref.history[lane][g].size() > 0) upd_ref.served_upto[lane][g] = upd_ref.history[lane][g][$].cycle;
    end
    $display("RESULT vref_stale_delay %0d", delay - 1);
    $display("vref: %0d rounds discarded at the change, %0d stale, %0d landed", rounds[0], rounds[1], rounds[2]);
    if (!stale_seen) test_fail("no step was still queued at the set-point change");
    vref_expect_exits(fmp_ref_vref::EXIT_FSP, 1, "set-point change");

    // The update reference did not follow the streams of the rounds. Every BYTE word is written again
    // once initialization has streamed what was dirty, so that it checks every beat from here on.
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b0, 1'b0));
    wait_cycles(400);
    upd_ref_paused = 1'b0;
    for (int l = 0; l < NL; l++) code_write(home[1:0], l[3:0], `FMP_GROUP_BYTE, upd_ref.pending[home][l][`FMP_GROUP_BYTE]);
    wait_served(20000, "BYTE words written again");
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b0));
    meas_wait_dfi_init();
    vref_finish(`FMP_ERR_STATUS_DELTA_STALE_MASK);
  endtask

  // training on the read DQ 2D program while read VREF tracking runs

  task automatic vref_train_setup();
    logic [31:0] slot;
    train_setup(1'b0);
    vref_ref = new(NC, NR);
    upd_ref.vref = vref_ref;
    vref_monitor_on = 1'b1;
    vref_settings_active();
    vref_eye_shape(2.0 * VREF_OFFSET + 5.0, 0.0, 0.0);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.load_pattern(c, r, VREF_PATTERN_INDEX, VREF_PATTERN);
    meas_ind_write(`FMP_IND_PATTERN, VREF_PATTERN_INDEX, {24'd0, VREF_PATTERN});
    meas_ind_write(`FMP_IND_CMDTAB, VREF_TABLE_START, vref_entry(VREF_CAPTURE_GAP - 1, 1'b0));
    meas_ind_write(`FMP_IND_CMDTAB, VREF_TABLE_START + 1, vref_entry(0, 1'b1));
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = VREF_TABLE_START;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = VREF_SLOT_LENGTH;
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_VREF_TRACK, slot);
    for (int l = 0; l < NL; l++) begin
      train_pending[train_fsp][l][2][8*`FMP_BYTE_VREF_OFFSET+:8] = VREF_OFFSET[7:0];
      code_write(train_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, train_pending[train_fsp][l][2]);
      vref_eye_center(l, real'(train_lane_vref[l]));
    end
    wait_served(20000, "read VREF offsets");

    // short sweeps, and a phymstr window that holds the longest program
    train_step = 8;
    train_program_ranges(2);
    train_prepare(2, 16'hffff);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 256);
    apb_write(`FMP_REG_T_PHYMSTR_RESP, 64);
    vref_program(32, VREF_EXPONENT, NL > 2 ? 96 : 12);
    apb_write(`FMP_REG_AGE_SOFT, 32'd8000);
    apb_write(`FMP_REG_AGE_HARD, 32'd8100);
    apb_write(`FMP_REG_AGE_MAX, 32'd8190);
  endtask

  task automatic vref_train_run(logic [15:0] lanes);
    train_program_ranges(2);
    train_prepare(2, lanes);
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    train_ref.run();
    train_start(2, lanes);
  endtask

  // The restore wrote the words of every taking lane, which ends the hold of a lane on hold. The update
  // reference takes them as training writes, served with the beats it did not check.
  task automatic vref_train_restored();
    train_check_results('0);
    train_sync_update_ref();

    // a stream of initialization cut by the pause at START leaves a lane half sent in the update reference
    upd_ref.lane_in_progress = -1;
    for (int l = 0; l < NL; l++) begin
      if (!train_ref.taking[l]) continue;
      for (int g = 0; g < 3; g++)
        if (train_ref.result_written[l][g]) upd_ref.trained_word(train_fsp, l, g, train_ref.word_after(l, g), cyc);
      inv.vref_rebase(l);
    end
  endtask

  // Program 2 is started inside a VREF measurement window that steps one lane. The step reaches a guarded
  // word, is dropped and answered, so the hold ends before the program's window, and the program's
  // result lands as trained.
  task automatic vref_hold_train_drop();
    int lane;
    set_watchdog(900000);
    vref_train_setup();
    train_leave_init();
    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, 1'b0, 1'b0) | `FMP_CTRL_VREF_EN_MASK);
    vref_wait_clean(1, 20000);
    vref_settle();
    lane = $urandom_range(NL - 1, 0);
    vref_offset_lane(lane, 4.0);

    vref_wait_window();
    vref_guard_lanes = 16'((1 << NL) - 1);
    vref_train_run(16'hffff);
    vref_wait_measurement(4000);
    vref_settle();
    if (vref_ref.drops != 1) test_fail($sformatf("%0d steps dropped by the guard, expected one", vref_ref.drops));
    vref_check_status("after the guarded step");

    // no measurement around the restore, whose words the update reference takes only after the program
    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, 1'b0, 1'b0));
    train_wait_end(400000);
    vref_guard_lanes = '0;
    vref_train_restored();
    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, 1'b0, 1'b0) | `FMP_CTRL_VREF_EN_MASK);
    vref_wait_clean(1, 20000);
    vref_expect_exits(fmp_ref_vref::EXIT_TRAIN_DROP, 1, "training guard");
    vref_settle();
    vref_check_status("after training");
    vref_expect_pending(lane, "after training");
    vref_finish('0);
  endtask

  // the hold of one lane and its BYTE beats while a program runs
  int vref_watch_lane = -1;
  int vref_watch_code = -1;
  longint vref_watch_restore;
  longint vref_watch_stepped;

  always @(posedge clk) begin : vref_beat_watch
    int lane;
    if (rst_n && vref_watch_lane >= 0 && m_code_valid && m_code_group == `FMP_GROUP_BYTE) begin
      lane = (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
      if (lane == vref_watch_lane) begin
        if (train_active) vref_watch_restore = cyc;
        if (int'(m_code_data[8*`FMP_VREF_CODE+:8]) == vref_watch_code && vref_watch_stepped < 0) vref_watch_stepped = cyc;
      end
    end
  end

  // A step of one lane and program 2 on that lane in initialization, started 0 to 31 cycles after the
  // measurement, with tracking switched off 200 cycles later so that no measurement runs with the
  // program.
  // Which event ends the hold depends on when the step is taken, lands and is streamed against the
  // program's start, guard and restore, none of which the specification fixes. The test tells them apart
  // by VREF_STATUS.HOLD, read without pause while the program runs, and the lane's beats, and repeats
  // until the hold outlives the restore beat and ends at the restore's write.
  task automatic vref_hold_train_write();
    int lane;
    int delay;
    int outcome[4] = '{0, 0, 0, 0};
    bit polling;
    longint set_last;
    longint clear_first;
    logic [31:0] value;
    set_watchdog(2000000);
    vref_train_setup();
    meas_commit();
    lane = $urandom_range(NL - 1, 0);
    vref_watch_lane = lane;
    for (delay = 0; delay < 32 && outcome[3] == 0; delay++) begin
      apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b0, 1'b0, 1'b0) | `FMP_CTRL_VREF_EN_MASK);
      vref_offset_lane(lane, 4.0);
      while (!vref_ref.open) @(posedge clk);
      while (vref_ref.open) @(posedge clk);
      vref_watch_code = vref_ref.step_to[lane];
      vref_watch_restore = -1;
      vref_watch_stepped = -1;
      set_last = -1;
      clear_first = -1;
      wait_cycles(delay);
      vref_train_run(16'(1 << lane));
      polling = 1'b1;
      fork
        begin
          wait_cycles(200);
          apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b0, 1'b0, 1'b0));
        end
        while (polling) begin
          apb_read(`FMP_REG_VREF_STATUS, value);
          if (value[`FMP_VREF_STATUS_HOLD_LSB+lane]) set_last = apb_done_cycle;
          else if (set_last >= 0 && clear_first < 0) clear_first = apb_done_cycle;

          // a free cycle on the bus, so that the wait for the program's end is not starved
          wait_cycles(2);
        end
      join_none
      train_wait_end(400000);
      wait_cycles(vref_land_slack);
      polling = 1'b0;
      wait_cycles(8);

      // the reference learns the exit from what the ports showed
      if (set_last >= 0 && vref_watch_restore >= 0 && set_last >= vref_watch_restore) begin
        outcome[3]++;
      end else if (vref_watch_stepped >= 0) begin
        outcome[1]++;
        vref_ref.end_hold(lane, fmp_ref_vref::EXIT_SERVED, cyc);
      end else if (set_last >= 0) begin
        outcome[2]++;
        vref_ref.step_dropped(lane, cyc);
      end else begin
        outcome[0]++;
        vref_ref.step_forgotten(lane);
      end
      $display("vref: delay %0d, hold seen until %0d, clear from %0d, restore beat %0d, stepped beat %0d", delay,
               set_last, clear_first, vref_watch_restore, vref_watch_stepped);
      vref_train_restored();
      vref_settle();
      vref_check_status($sformatf("delay %0d", delay));
    end
    vref_watch_lane = -1;
    $display("RESULT vref_train_write_delay %0d", delay - 1);
    $display("vref: %0d rounds without a hold seen, %0d served, %0d dropped, %0d ended by the restore", outcome[0],
             outcome[1], outcome[2], outcome[3]);
    vref_expect_exits(fmp_ref_vref::EXIT_TRAIN_WRITE, 1, "training write");
    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, 1'b0, 1'b0));
    meas_wait_dfi_init();
    vref_finish('0);
  endtask

  // Masked APB writes on a lane on hold: code 7 alone leaves the hold and the step, code 5 ends the hold
  // and clears the lane's votes.
  task automatic vref_hold_apb_write();
    int lane;
    int steps;
    logic [71:0] data;
    set_watchdog(500000);
    vref_setup();
    lane = $urandom_range(NL - 1, 0);
    vref_offset_lane(lane, 4.0);
    vref_wait_clean(1, 20000);
    vref_settle();
    if (!vref_ref.hold[lane]) test_fail("the lane was not stepped");

    data = {$urandom, $urandom, $urandom};
    data[8*`FMP_BYTE_VREF_OFFSET+:8] = 8'(VREF_OFFSET + 1);
    rev_masked_write(meas_fsp, lane, `FMP_GROUP_BYTE, data, 9'h1 << `FMP_BYTE_VREF_OFFSET);
    vref_settle();
    vref_check_status("after a write of code 7");
    if (!vref_ref.hold[lane]) test_fail("the reference ended the hold on a write of code 7");
    vref_expect_pending(lane, "after a write of code 7");

    data[8*`FMP_VREF_CODE+:8] = 8'd120;
    rev_masked_write(meas_fsp, lane, `FMP_GROUP_BYTE, data, 9'h1 << `FMP_VREF_CODE);
    vref_settle();
    vref_check_status("after a write of code 5");
    vref_expect_exits(fmp_ref_vref::EXIT_APB_WRITE, 1, "APB write");
    vref_expect_pending(lane, "after a write of code 5");

    // the write cleared the votes; the eye is now far above the written code
    steps = vref_ref.steps_total;
    vref_wait_clean(1, 20000);
    vref_settle();
    if (vref_ref.steps_total != steps + 1) test_fail("the written lane did not step from its written code");
    vref_serve();
    vref_settle();
    if (vref_phy_code(lane) != 121) test_fail($sformatf("lane %0d read VREF %0d at the PHY, expected 121", lane,
                                                         vref_phy_code(lane)));
    vref_finish('0);
  endtask

  task automatic vref_freq_map(int home, int other);
    logic [31:0] value;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[home][l][g]);
    value = '0;
    value[2*VREF_FREQ_HOME+:2] = home[1:0];
    value[2*VREF_FREQ_OTHER+:2] = other[1:0];
    apb_write(`FMP_REG_FREQ_MAP, value);
    apb_write(`FMP_REG_FREQ_VALID, (32'h1 << VREF_FREQ_HOME) | (32'h1 << VREF_FREQ_OTHER));
    wait_cycles(upd_ref.land_slack);
  endtask

  task automatic vref_freq_change(int fsp, int frequency);
    while (ctrl.ctrlupd_busy || dfi_phyupd_req || dfi_phymstr_req) @(posedge clk);
    upd_ref.pending_switch = fsp;
    ctrl.freq_change(frequency[`FMP_FREQ_W-1:0], 40);
    wait_cycles(8);
    if (upd_ref.current_fsp != fsp) test_fail($sformatf("set point %0d after the change to %0d", upd_ref.current_fsp, fsp));
  endtask

  // A frequency change ends every hold and clears the accumulators. With 72 votes a measurement and
  // THRESHOLD 100, both the lane that was held and the lane that voted once before the change step at
  // the second measurement after it, and neither at the first.
  task automatic vref_hold_fsp();
    int home;
    int other;
    int held;
    int voted;
    int steps;
    set_watchdog(600000);
    home = meas_fsp;
    other = (meas_fsp + 1) % NF;
    vref_setup(128, 100);
    vref_freq_map(home, other);
    held = $urandom_range(NL - 1, 0);
    voted = (held + 1) % NL;
    vref_offset_lane(held, 4.0);
    vref_wait_clean(2, 20000);
    vref_settle();
    if (!vref_ref.hold[held]) test_fail("the first lane did not step");
    vref_eye_center(voted, real'(vref_pending(voted)) + 4.0);
    vref_wait_clean(1, 20000);
    vref_settle();
    if (vref_ref.accumulator[voted] == 0) test_fail("the second lane cast no vote before the change");
    vref_check_status("before the change");

    vref_freq_change(other, VREF_FREQ_OTHER);
    vref_settle();
    vref_expect_exits(fmp_ref_vref::EXIT_FSP, 1, "frequency change");
    vref_check_status("after the change");
    steps = vref_ref.steps_total;
    vref_wait_clean(1, 20000);
    vref_settle();
    if (vref_ref.steps_total != steps) test_fail("the reference stepped on the first measurement after the change");
    vref_expect_pending(voted, "first measurement after the change");
    vref_expect_pending(held, "first measurement after the change");
    vref_wait_clean(1, 20000);
    vref_settle();
    if (vref_ref.steps_total != steps + 2) test_fail("the reference did not step both lanes on the second measurement");
    vref_expect_pending(voted, "second measurement after the change");
    vref_expect_pending(held, "second measurement after the change");
    vref_check_status("second measurement after the change");
    vref_freq_change(home, VREF_FREQ_HOME);
    vref_finish('0);
  endtask

  // Tracking switched off and on while a step waits for its stream: the hold ends at the rise of
  // CTRL.VREF_EN, the interval restarts at MIN and the lane may be stepped again before it is served.
  task automatic vref_hold_reenable();
    int lane;
    set_watchdog(500000);
    vref_setup();
    vref_program(32, VREF_EXPONENT, NL > 2 ? 96 : 12);
    apb_write(`FMP_REG_VREF_INTERVAL, {16'(NL > 2 ? 96 : 12), 3'd0, 5'd13, 3'd0, 5'(VREF_EXPONENT)});
    meas_commit();
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b0));
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b1));
    lane = $urandom_range(NL - 1, 0);
    vref_offset_lane(lane, 5.0);
    vref_wait_clean(1, 20000);
    vref_settle();
    if (!vref_ref.hold[lane]) test_fail("the lane was not stepped");
    vref_check_status("before the disable");

    // no measurement open across the toggle, whose later votes the specification leaves open
    while (vref_ref.open || dfi_phyupd_req || dfi_ctrlupd_ack) @(posedge clk);
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b0));
    wait_cycles(64);
    apb_write(`FMP_REG_CTRL, vref_ctrl_value(1'b1, 1'b1));
    wait_cycles(16);
    vref_expect_exits(fmp_ref_vref::EXIT_REENABLE, 1, "enable");
    vref_check_status("after the enable");

    // a second step before the first is served, which the reference expects
    vref_wait_clean(1, 20000);
    vref_settle();
    vref_check_status("first measurement after the enable");
    vref_expect_pending(lane, "first measurement after the enable");
    vref_serve();
    vref_settle();
    vref_check_status("after the stream");
    vref_finish('0);
  endtask

  // A drift of read VREF past 255 and, from a second start, past 0. The code stops at the limit, sets
  // SAT_LANE and ERR_STATUS.SATURATION, never wraps, and follows the eye back once the drift turns.
  task automatic vref_saturate();
    int start_code;
    int code;
    real worst;
    real error;
    set_watchdog(2500000);
    vref_setup(250);
    apb_write(`FMP_REG_AGE_SOFT, 32'd200);
    apb_write(`FMP_REG_AGE_HARD, 32'd300);
    apb_write(`FMP_REG_AGE_MAX, 32'd1000);
    apb_write(`FMP_REG_VREF_INTERVAL, {16'(NL > 2 ? 96 : 12), 3'd0, 5'd9, 3'd0, 5'd9});
    apb_write(`FMP_REG_MEAS_AGE_HARD, 16);
    meas_commit();
    for (int side = 0; side < 2; side++) begin
      start_code = side == 0 ? 250 : 5;
      if (side == 1) begin
        for (int l = 0; l < NL; l++) begin
          rev_masked_write(meas_fsp, l, `FMP_GROUP_BYTE, vref_byte_word(start_code), 9'h1 << `FMP_VREF_CODE);
          vref_eye_center(l, real'(start_code));
        end
        wait_served(20000, "read VREF written");
      end
      vref_eye_shape(2.0 * VREF_OFFSET + 5.0, 0.0, (side == 0 ? 1.0 : -1.0) / 1024.0);
      meas_wait_reg(`FMP_REG_ERR_STATUS, `FMP_ERR_STATUS_SATURATION_MASK, `FMP_ERR_STATUS_SATURATION_MASK, 200000,
                    "ERR_STATUS.SATURATION");
      wait_cycles(20000);
      for (int l = 0; l < NL; l++) begin
        code = vref_phy_code(l);
        if (side == 0 ? code < start_code : code > start_code)
          test_fail($sformatf("lane %0d read VREF %0d at the PHY past the limit: wrapped", l, code));
      end
      vref_expect_exits(fmp_ref_vref::EXIT_CLAMP, side + 1, "clamp");

      // the eye turns back and is followed
      vref_eye_shape(2.0 * VREF_OFFSET + 5.0, 0.0, (side == 0 ? -1.0 : 1.0) / 1024.0);
      wait_cycles(60000);
      worst = 0.0;
      for (int i = 0; i < 40; i++) begin
        for (int l = 0; l < NL; l++) begin
          error = real'(vref_phy_code(l)) - vref_eye_now(l);
          if (error < 0.0) error = -error;
          if (error > worst) worst = error;
        end
        wait_cycles(1000);
      end
      $display("RESULT vref_saturate_follow_%0d %0.2f", side == 0 ? 255 : 0, worst);
      if (worst > 4.0) test_fail($sformatf("read VREF %0.2f codes from the eye after the turn", worst));
      vref_eye_shape(2.0 * VREF_OFFSET + 5.0, 0.0, 0.0);
      vref_settle();
    end
    vref_finish(`FMP_ERR_STATUS_SATURATION_MASK);
  endtask

  // a frequency change while the VREF sequence plays: the measurement is discarded and no code moves on it
  task automatic vref_freq_mid_meas();
    int home;
    int other;
    int lane;
    int discarded;
    int steps;
    set_watchdog(600000);
    home = meas_fsp;
    other = (meas_fsp + 1) % NF;
    vref_setup();
    vref_freq_map(home, other);
    lane = $urandom_range(NL - 1, 0);
    for (int round = 0; round < 2; round++) begin
      vref_offset_lane(lane, 4.0);
      vref_wait_window();
      wait_cycles(int'($urandom_range(6, 2)));
      discarded = vref_ref.discarded;
      steps = vref_ref.steps_total;
      upd_ref.pending_switch = round == 0 ? other : home;
      ctrl.freq_change(round == 0 ? VREF_FREQ_OTHER : VREF_FREQ_HOME, 40);
      while (!dfi_init_complete) @(posedge clk);
      vref_settle();
      if (upd_ref.current_fsp != (round == 0 ? other : home)) test_fail("the frequency change did not switch the set point");
      if (vref_ref.discarded != discarded + 1) test_fail("the interrupted measurement was not discarded");
      if (vref_ref.steps_total != steps) test_fail("the interrupted measurement stepped");
      vref_expect_pending(lane, "after the interrupted measurement");
      vref_check_status("after the interrupted measurement");
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
      vref_wait_clean(1, 20000);
      vref_settle();
      if (vref_ref.steps_total != steps + 1) test_fail("the next measurement did not step");
      vref_serve();
      vref_settle();
    end
    vref_finish(`FMP_ERR_STATUS_LP_PROTOCOL_MASK | `FMP_ERR_STATUS_DELTA_STALE_MASK);
  endtask

  // Low power requested as the measurement window that steps a lane closes: the step is taken once,
  // lands, and is sent in the residency, whose stream ends the hold.
  task automatic vref_lp_pending();
    int lane;
    int steps;
    logic [31:0] count;
    set_watchdog(600000);
    vref_setup();
    lane = $urandom_range(NL - 1, 0);
    for (int round = 0; round < 3; round++) begin
      vref_offset_lane(lane, 4.0);
      steps = vref_ref.steps_total;
      vref_wait_window();
      while (dfi_phyupd_req) @(posedge clk);
      while (dfi_phyupd_ack) @(posedge clk);
      ctrl.lp_request(round != 1, 1'b1, 4'd2, 3000);
      vref_settle();
      if (vref_ref.steps_total != steps + 1) test_fail("the measurement before the residency did not step");
      if (vref_ref.hold[lane]) test_fail("the residency did not send the step");
      if (vref_phy_code(lane) != vref_pending(lane))
        test_fail($sformatf("lane %0d read VREF %0d at the PHY after the residency, expected %0d", lane,
                            vref_phy_code(lane), vref_pending(lane)));
      vref_check_status($sformatf("residency %0d", round));
    end
    apb_read(`FMP_REG_VREF_CG_LOW, count);
    $display("RESULT vref_cg_low_cycles %0d", count);
    if (count == 0) test_fail("VREF_CG_LOW counted no low-power cycle with the tracker's clock stopped");
    vref_finish('0);
  endtask

  // A return fault on a vertical capture: ERR_STATUS.RD_RETURN, the measurement discarded, no code moves;
  // the measurements after it step as usual. Kind 1 drops a return, kind 3 duplicates one.
  task automatic vref_return_fault(int kind);
    int lane;
    int discarded;
    int steps;
    set_watchdog(400000);
    vref_setup();
    lane = $urandom_range(NL - 1, 0);
    for (int round = 0; round < 2; round++) begin
      vref_offset_lane(lane, 4.0);
      vref_settle();
      discarded = vref_ref.discarded;
      steps = vref_ref.steps_total;
      if (kind == 1) phy.drop_next[lane / (2 * NR)] = 1;
      else begin
        phy.dup_gap = 1;
        phy.dup_next[lane / (2 * NR)] = 1;
      end
      vref_wait_measurement(20000);
      vref_settle();
      if (vref_ref.discarded != discarded + 1) test_fail("the faulted measurement was not discarded");
      if (vref_ref.steps_total != steps) test_fail("the faulted measurement stepped");
      vref_expect_pending(lane, "after the faulted measurement");
      meas_wait_reg(`FMP_REG_ERR_STATUS, `FMP_ERR_STATUS_RD_RETURN_MASK, `FMP_ERR_STATUS_RD_RETURN_MASK, 1000,
                    "ERR_STATUS.RD_RETURN");
      vref_wait_clean(1, 20000);
      vref_settle();
      if (vref_ref.steps_total != steps + 1) test_fail("the clean measurement after the fault did not step");
      vref_serve();
      vref_settle();
    end
    phy.clear_faults();
    vref_finish('0);
  endtask

  // Reset while the VREF sequence plays, then an access in the first cycle after it: the registers read
  // their reset values, no hold is left, and tracking set up again steps as the reference predicts.
  task automatic vref_reset_mid_meas();
    int lane;
    logic [31:0] value;
    set_watchdog(600000);
    for (int round = 0; round < 2; round++) begin
      vref_setup();
      lane = $urandom_range(NL - 1, 0);
      vref_offset_lane(lane, 4.0);
      vref_wait_window();
      wait_cycles(int'($urandom_range(20, 2)));
      tb_reset(4 + round);
      apb_read(`FMP_REG_VREF_STATUS, value);
      if (value != `FMP_VREF_STATUS_RESET)
        test_fail($sformatf("VREF_STATUS 0x%08h in the first access after reset, reset value 0x%08h", value,
                            `FMP_VREF_STATUS_RESET));
      expect_reg(`FMP_REG_VREF_VOTE, 32'hffffffff, `FMP_VREF_VOTE_RESET, "VREF_VOTE after reset");
      expect_reg(`FMP_REG_VREF_INTERVAL, 32'hffffffff, `FMP_VREF_INTERVAL_RESET, "VREF_INTERVAL after reset");
      expect_reg(`FMP_REG_CTRL, `FMP_CTRL_VREF_EN_MASK, 0, "CTRL.VREF_EN after reset");

      // returns of the cut sequence come after the reset with no tag; the synchronizer hides the first
      // cycles from the block, so their error is not predicted
      wait_cycles(64);
      vref_rd_failures = 0;
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    end
    vref_setup();
    lane = $urandom_range(NL - 1, 0);
    vref_offset_lane(lane, 4.0);
    vref_wait_clean(1, 20000);
    vref_settle();
    vref_check_status("after the resets");
    if (vref_ref.steps_total != 1) test_fail("tracking after the resets did not step once");
    vref_serve();
    vref_finish('0);
  endtask

  task automatic run_vref_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "vref_hold_served": vref_hold_served();
      "vref_hold_clamp": vref_hold_clamp();
      "vref_hold_stale": vref_hold_stale();
      "vref_hold_train_drop": vref_hold_train_drop();
      "vref_hold_train_write": vref_hold_train_write();
      "vref_hold_apb_write": vref_hold_apb_write();
      "vref_hold_fsp": vref_hold_fsp();
      "vref_hold_reenable": vref_hold_reenable();
      "vref_saturate": vref_saturate();
      "vref_freq_mid_meas": vref_freq_mid_meas();
      "vref_lp_pending": vref_lp_pending();
      "vref_stray_return": vref_return_fault(3);
      "vref_missing_return": vref_return_fault(1);
      "vref_reset_mid_meas": vref_reset_mid_meas();
      default: found = 1'b0;
    endcase
  endtask
