  `include "fmp_tb_cmd_enc.svh"
  `include "fmp_ref_rdc.sv"

  localparam logic [71:0] MEAS_PATTERN = 72'h5a_c3_96_3c_a5_0f_f0_69_e1;
  localparam int MEAS_EDGE_OFFSET = 13;
  localparam int MEAS_CAPTURE_GAP = 7;
  localparam int MEAS_ERR_ALL = 32'h3fff;
  localparam int MEAS_AGE_HARD_DEFAULT = 3904;
  localparam int RDC_HIGH_MARK_SMALL = 8;

  fmp_ref_rdc rdc_ref;
  bit meas_monitor_on = 1'b0;
  bit meas_discard_all = 1'b0;
  bit meas_window_prev = 1'b0;
  int meas_fsp = 0;
  int meas_slot_length = 40;
  // a lane whose BYTE word the boot leaves not valid
  int meas_skip_byte = -1;

  // window events counted at the ports: raised phyupd and phymstr, acknowledged ctrlupd
  int meas_win_events = 0;
  logic meas_phyupd_prev;
  logic meas_phymstr_prev;
  logic meas_ctrlupd_ack_prev;

  // measurement-type windows against the oldest dirty lane: none may be raised inside the zone
  int meas_windows_in_hard_zone = 0;
  int meas_hard_zone = 0;
  longint meas_age_at_meas_raise = 0;
  bit meas_zone_seen = 1'b0;

  // sequence starts and command limit for the overrun test
  longint meas_seq_start = 0;
  longint meas_last_cmd = -1000;
  int meas_cmd_late = 0;
  int meas_cmd_limit = 0;

  // phyupd response: cycle of the acknowledge and of a withdrawal, cycle 1 being the request's first
  int meas_req_cycle = 0;
  bit meas_req_acked = 1'b0;
  bit meas_req_freq = 1'b0;
  int meas_ack_cycle_max = 0;
  int meas_withdrawals = 0;
  int meas_withdraw_cycle = 0;
  int meas_withdraw_wrong = 0;

  // +MEAS_TRACE prints windows, measurements and predicted deltas
  bit meas_trace = 1'b0;
  initial meas_trace = $test$plusargs("MEAS_TRACE");

  // one-tap watch of one bit
  int meas_watch_lane = -1;
  int meas_watch_bit = 0;
  int meas_watch_code = -1;
  int meas_watch_jumps = 0;
  int meas_watch_max = 0;

  function automatic int meas_lanes();
    return NC * NR * 2;
  endfunction

  function automatic logic [31:0] meas_ch_en();
    return ((32'h1 << NC) - 1) << `FMP_CTRL_CH_EN_LSB;
  endfunction

  function automatic logic [31:0] meas_ctrl_value(bit init_done, bit rdc_en, bit refresh_align);
    logic [31:0] value;
    value = meas_ch_en();
    value[`FMP_CTRL_INIT_DONE_LSB] = init_done;
    value[`FMP_CTRL_RDC_EN_LSB] = rdc_en;
    value[`FMP_CTRL_VREF_EN_LSB] = rdc_en && vref_tracking;
    value[`FMP_CTRL_PHYMSTR_ESC_EN_LSB] = 1'b1;
    value[`FMP_CTRL_REFRESH_ALIGN_EN_LSB] = refresh_align;
    value[`FMP_CTRL_BOOT_FSP_LSB+:2] = meas_fsp[1:0];
    return value;
  endfunction

  // set point the read-center reference last saw, and reads of the measurement open in initialization
  int meas_fsp_seen = -1;
  int meas_init_reads = 0;

  // port monitor: code beats, reads and window ends feed the read-center reference
  always @(posedge clk) begin : meas_monitor
    bit open;
    bit meas_window;
    int lane;
    longint read_cycle;
    int channel;
    int rank;
    int op;
    int fault;
    logic [71:0] data;
    logic [71:0] center;
    logic [71:0] early;
    logic [71:0] late;
    if (!rst_n) begin
      meas_window_prev <= 1'b0;
      meas_phyupd_prev <= 1'b0;
      meas_phymstr_prev <= 1'b0;
      meas_ctrlupd_ack_prev <= 1'b0;
    end else begin
      meas_phyupd_prev <= dfi_phyupd_req;
      meas_phymstr_prev <= dfi_phymstr_req;
      meas_ctrlupd_ack_prev <= dfi_ctrlupd_ack;
      if ((dfi_phyupd_req && !meas_phyupd_prev) || (dfi_phymstr_req && !meas_phymstr_prev) ||
          (dfi_ctrlupd_ack && !meas_ctrlupd_ack_prev))
        meas_win_events++;

      if (dfi_phyupd_req) begin
        meas_req_cycle++;
        // a frequency change withdraws an unacknowledged request at once
        if (dfi_init_start && !meas_req_acked) meas_req_freq = 1'b1;
        if (dfi_phyupd_ack && !meas_req_acked) begin
          meas_req_acked = 1'b1;
          if (meas_req_cycle > meas_ack_cycle_max) meas_ack_cycle_max = meas_req_cycle;
        end
      end else begin
        if (meas_req_cycle > 0 && !meas_req_acked) begin
          meas_withdrawals++;
          meas_withdraw_cycle = meas_req_cycle + 1;
          if (meas_withdraw_cycle != cfg_phyupd_resp + 1 && !meas_req_freq) meas_withdraw_wrong++;
        end
        meas_req_cycle = 0;
        meas_req_acked = 1'b0;
        meas_req_freq = 1'b0;
      end

      open = (dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack) ||
             (dfi_ctrlupd_req && dfi_ctrlupd_ack) || !dfi_init_complete;
      meas_window = dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0];
      if (dfi_phyupd_req && !meas_phyupd_prev && dfi_phyupd_type == cfg_meas_type[1:0] &&
          upd_ref.oldest_unserved(cyc) > meas_age_at_meas_raise)
        meas_age_at_meas_raise = upd_ref.oldest_unserved(cyc);
      if (meas_window && meas_hard_zone > 0 && !meas_zone_seen && upd_ref.oldest_unserved(cyc) >= meas_hard_zone) begin
        meas_windows_in_hard_zone++;
        meas_zone_seen = 1'b1;
      end
      if (!meas_window) meas_zone_seen = 1'b0;

      // commands only in owned windows, and never past a sequence's declared length
      if (m_cmd_valid != '0) begin
        if (!open) test_fail($sformatf("command injected at cycle %0d outside an owned window", cyc));
        if (cyc - meas_last_cmd > 64) meas_seq_start = cyc;
        meas_last_cmd = cyc;
        if (meas_cmd_limit > 0 && cyc - meas_seq_start >= meas_cmd_limit) meas_cmd_late++;
      end

      if (meas_monitor_on && rdc_ref != null) begin
        if (meas_fsp_seen >= 0 && upd_ref.current_fsp != meas_fsp_seen) begin
          if (meas_trace) $display("trace %0d: set point %0d to %0d, votes cleared", cyc, meas_fsp_seen, upd_ref.current_fsp);
          rdc_ref.set_point_changed();
          meas_init_reads = 0;
        end
        meas_fsp_seen = upd_ref.current_fsp;

        if (m_code_valid && m_code_group == `FMP_GROUP_RD && !upd_ref_paused) begin
          lane = (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
          if (meas_trace) $display("trace %0d: RD beat lane %0d %h", cyc, lane, m_code_data);
          rdc_ref.rd_beat(cyc, lane, m_code_data);
          if (lane == meas_watch_lane) begin
            if (meas_watch_code >= 0) begin
              if (int'(m_code_data[8*meas_watch_bit+:8]) - meas_watch_code > 1 ||
                  meas_watch_code - int'(m_code_data[8*meas_watch_bit+:8]) > 1)
                meas_watch_jumps++;
            end
            meas_watch_code = int'(m_code_data[8*meas_watch_bit+:8]);
            if (meas_watch_code > meas_watch_max) meas_watch_max = meas_watch_code;
          end
        end

        while (phy.log_cycle.size() > 0) begin
          read_cycle = phy.log_cycle.pop_front();
          channel = phy.log_channel.pop_front();
          rank = phy.log_rank.pop_front();
          op = phy.log_op.pop_front();
          fault = phy.log_fault.pop_front();
          data = phy.log_data.pop_front();
          center = phy.log_center.pop_front();
          early = phy.log_early.pop_front();
          late = phy.log_late.pop_front();
          if (op == int'(ENC_READ)) begin
            rdc_ref.add_read(channel, rank, fault, data, center, early, late);
            if (!dfi_init_complete) meas_init_reads++;
          end
        end

        // initialization is one long window, so its measurements end by their read count
        if (!dfi_init_complete && meas_init_reads >= rdc_ref.channels_enabled * NR * rdc_ref.captures_per_rank) begin
          meas_init_reads = 0;
          meas_measurement_end();
        end

        if (meas_trace && open && !meas_window_prev)
          $display("trace %0d: window opens, phyupd %b type %0d, phymstr %b, ctrlupd %b", cyc,
                   dfi_phyupd_req && dfi_phyupd_ack, dfi_phyupd_type, dfi_phymstr_req && dfi_phymstr_ack,
                   dfi_ctrlupd_req && dfi_ctrlupd_ack);
        if (meas_window_prev && !open) begin
          if (meas_trace) begin
            $display("trace %0d: window closes, %0d reads staged, fault %b", cyc, rdc_ref.staged_reads,
                     rdc_ref.staged_fault);
            for (int l = 0; l < meas_lanes() && l < 2; l++)
              $display("trace %0d: lane %0d votes before%s", cyc, l, rdc_ref.lane_state(l));
          end
          meas_init_reads = 0;
          meas_measurement_end();
        end
        if (rdc_ref.errors > 0) test_fail(rdc_ref.first_error);
      end
      meas_window_prev <= open;
    end
  end

  // cycles a predicted delta may take to land after its window closed
  int meas_land_slack = 20;

  // a measurement ends: votes into the reference, predicted deltas into the update reference
  function automatic void meas_measurement_end();
    fmp_ref_rdc::delta_t delta;
    int slack;
    rdc_ref.measurement_end(cyc, meas_discard_all);
    if (meas_trace)
      $display("trace %0d: sum %0d, exponent %0d, quiet %0d", cyc, rdc_ref.last_sum, rdc_ref.exponent,
               rdc_ref.quiet_count);
    while (rdc_ref.deltas.size() > 0) begin
      delta = rdc_ref.deltas.pop_front();
      if (meas_trace) $display("trace %0d: delta lane %0d steps %p", cyc, delta.lane, delta.steps);
      if (rev_guarded(delta.lane, `FMP_GROUP_RD)) begin
        rdc_ref.dropped(delta.lane, delta.steps);
      end else begin
        slack = upd_ref.land_slack;
        upd_ref.land_slack = meas_land_slack;
        void'(upd_ref.apply_delta(upd_ref.current_fsp, delta.lane, 0, delta.steps, delta.cycle));
        upd_ref.land_slack = slack;
      end
    end
  endfunction

  // indirect access
  task automatic meas_ind_addr(int target, int index);
    logic [31:0] value;
    value = '0;
    value[`FMP_IND_ADDR_INDEX_LSB+:`FMP_IND_ADDR_INDEX_W] = index[`FMP_IND_ADDR_INDEX_W-1:0];
    value[`FMP_IND_ADDR_TARGET_LSB+:`FMP_IND_ADDR_TARGET_W] = target[`FMP_IND_ADDR_TARGET_W-1:0];
    apb_write(`FMP_REG_IND_ADDR, value);
  endtask

  task automatic meas_ind_write(int target, int index, logic [95:0] data, bit expect_error = 1'b0);
    meas_ind_addr(target, index);
    apb_write(`FMP_REG_IND_DATA, data[31:0]);
    apb_write(`FMP_REG_IND_DATA + 4, data[63:32]);
    apb_write(`FMP_REG_IND_DATA + 8, data[95:64]);
    if (expect_error) apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
    else apb_write(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
  endtask

  task automatic meas_ind_read(int target, int index, output logic [95:0] data);
    logic [31:0] word;
    meas_ind_addr(target, index);
    apb_write(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    apb_read(`FMP_REG_IND_DATA, word);
    data[31:0] = word;
    apb_read(`FMP_REG_IND_DATA + 4, word);
    data[63:32] = word;
    apb_read(`FMP_REG_IND_DATA + 8, word);
    data[95:64] = word;
  endtask

  task automatic meas_write64(logic [15:0] addr, logic [63:0] value);
    apb_write(addr, value[31:0]);
    apb_write(addr + 4, value[63:32]);
  endtask

  task automatic meas_commit();
    logic [31:0] value;
    apb_write(`FMP_REG_COMMIT, 32'h1);
    for (int i = 0; i < 4096; i++) begin
      apb_read(`FMP_REG_COMMIT, value);
      if (!value[0]) begin
        limits_settled();
        return;
      end
      wait_cycles(8);
    end
    test_fail("COMMIT never reached a commit point");
  endtask

  task automatic meas_wait_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, int limit, string what);
    logic [31:0] data;
    longint start;
    start = cyc;
    forever begin
      apb_read(addr, data);
      if ((data & mask) == value) return;
      if (cyc - start > limit) test_fail($sformatf("%s not seen within %0d cycles", what, limit));
      wait_cycles(64);
    end
  endtask

  task automatic meas_wait_clean(int count, int limit);
    longint start;
    int target;
    start = cyc;
    target = rdc_ref.clean_measurements + count;
    while (rdc_ref.clean_measurements < target) begin
      if (cyc - start > limit) test_fail($sformatf("%0d clean measurements not seen within %0d cycles", count, limit));
      wait_cycles(32);
    end
  endtask

  task automatic meas_wait_window_end();
    @(posedge clk);
    while (!(meas_window_prev && !((dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack) ||
                                   (dfi_ctrlupd_req && dfi_ctrlupd_ack))))
      @(posedge clk);
  endtask

  // bring the block up with centered codes, tables loaded and the read-center tracker enabled
  task automatic meas_setup(int code = 128, real skew = 0.5, real offset = 0.0, bit enable = 1'b1,
                            bit refresh = 1'b0, bit leave_init = 1'b1);
    logic [71:0] rd;
    logic [71:0] wr;
    logic [71:0] byte_codes;
    logic [31:0] slot;
    real center;

    rdc_ref = new(NC, NR);

    // the controller model's acknowledge lands one cycle after its chosen delay
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;
    meas_monitor_on = 1'b1;
    meas_discard_all = 1'b0;

    // phy and dram
    phy.eye_width = 32.0;
    phy.edge_sigma = 1.25;
    phy.ramp = 0.0;
    phy.read_latency = 16;
    phy.clear_faults();
    for (int l = 0; l < meas_lanes(); l++)
      for (int k = 0; k < 9; k++) begin
        center = real'(code) + offset + skew * (2.0 * real'($urandom_range(1000, 0)) / 1000.0 - 1.0);
        phy.set_center(l, k, center);
      end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.load_pattern(c, r, 0, MEAS_PATTERN);

    // command path
    meas_write64(`FMP_REG_RANK_MASK, ENC_RANK_MASK);
    meas_write64(`FMP_REG_RANK0_SEL, ENC_RANK0_SEL);
    meas_write64(`FMP_REG_RANK1_SEL, ENC_RANK1_SEL);
    if (refresh) begin
      meas_write64(`FMP_REG_REFRESH_MATCH, enc_refresh());
      meas_write64(`FMP_REG_REFRESH_MASK, ENC_REFRESH_MASK);
      ctrl.refresh_cmd = enc_refresh();
      ctrl.refresh_interval = 977;
    end
    meas_ind_write(`FMP_IND_PATTERN, 0, {24'd0, MEAS_PATTERN});
    meas_ind_write(`FMP_IND_CMDTAB, 0,
                   {13'd0, enc_entry(enc_read(0), MEAS_CAPTURE_GAP - 1, 1'b0, 1'b0, 1'b1, 0, 1'b1, 1'b0, 0)});
    meas_ind_write(`FMP_IND_CMDTAB, 1, {13'd0, enc_entry(enc_read(0), 0, 1'b1, 1'b0, 1'b1, 0, 1'b1, 1'b0, 0)});
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = 0;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = meas_slot_length[15:0];
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_RDC_READ, slot);

    // codes of the boot set point, streamed during initialization
    for (int k = 0; k < 9; k++) begin
      rd[8*k+:8] = code[7:0];
      wr[8*k+:8] = 8'd128;
      byte_codes[8*k+:8] = 8'd64;
    end
    byte_codes[8*`FMP_BYTE_EDGE_OFFSET+:8] = MEAS_EDGE_OFFSET[7:0];
    for (int l = 0; l < meas_lanes(); l++) begin
      byte_codes[8*`FMP_BYTE_RD_VREF+:8] = VREF_START[7:0];
      byte_codes[8*`FMP_BYTE_VREF_OFFSET+:8] = 8'(vref_monitor_offset(l));
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_RD, rd);
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_WR, wr);
      if (l != meas_skip_byte) code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, byte_codes);
    end
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "initial code stream");

    apb_write(`FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL);
    // the noise on a sum of 18 bits is about a third of that on 144
    if (meas_lanes() == 2) begin
      apb_write(`FMP_REG_RDC_INTERVAL, {16'(RDC_HIGH_MARK_SMALL), 3'd0, 5'd17, 3'd0, 5'd10});
      rdc_ref.high_mark = RDC_HIGH_MARK_SMALL;
    end
    if (!leave_init) begin
      meas_commit();
      return;
    end
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b0, refresh));
    meas_wait_dfi_init();
    meas_commit();
    if (enable) meas_enable(refresh);
  endtask

  task automatic meas_wait_dfi_init();
    for (int i = 0; i < 1000 && !dfi_init_complete; i++) @(posedge clk);
    if (!dfi_init_complete) test_fail("dfi_init_complete did not rise after INIT_DONE");
  endtask

  task automatic meas_enable(bit refresh = 1'b0);
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b1, refresh));
    rdc_ref.arm();
    phy.ramp_start = phy.cycle;
  endtask

  // end-of-test checks shared by every test
  task automatic meas_finish(logic [31:0] allowed_errors);
    logic [31:0] status;

    // stop tracking and let the last sequence and window end
    if (rdc_ref.armed) begin
      apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b0, 1'b0));
      meas_wait_reg(`FMP_REG_STATUS, `FMP_STATUS_INJ_BUSY_MASK, 32'h0, 20000, "injector idle");
      for (int i = 0; i < 20000 && (dfi_phyupd_req || dfi_phymstr_req); i++) @(posedge clk);
      wait_cycles(16);
    end
    if (rdc_ref.errors > 0) test_fail(rdc_ref.first_error);
    if (phy.unknown_commands > 0) test_fail($sformatf("%0d commands the DRAM could not decode", phy.unknown_commands));
    if (phy.command_collisions > 0) test_fail("injected and controller commands in the same cycle");
    if (phy.write_errors > 0) test_fail("write data mismatches at the DRAM");
    if (meas_withdrawals > 0)
      $display("meas: %0d phyupd withdrawals, last low in cycle %0d, controller late acknowledges %0d",
               meas_withdrawals, meas_withdraw_cycle, ctrl.phyupd_late_acks);
    if (meas_withdraw_wrong > 0) test_fail($sformatf("%0d withdrawals not in cycle tphyupd_resp + 1", meas_withdraw_wrong));
    $display("meas: latest phyupd acknowledge in cycle %0d of its request", meas_ack_cycle_max);
    $display("meas: %0d measurements, %0d clean, %0d discarded, %0d steps, %0d applied, %0d reads, %0d beats",
             rdc_ref.measurements, rdc_ref.clean_measurements, rdc_ref.discarded, rdc_ref.steps_total,
             rdc_ref.applied_total, phy.reads, phy.code_beats);
    apb_read(`FMP_REG_ERR_STATUS, status);
    if ((status & ~allowed_errors) != 0)
      test_fail($sformatf("unexpected ERR_STATUS 0x%04h (allowed 0x%04h)", status, allowed_errors));
  endtask

  function automatic int meas_plusarg_cycles(int fallback);
    int value;
    if ($value$plusargs("MEAS_CYCLES=%d", value)) return value;
    return fallback;
  endfunction

  // tests

  task automatic meas_smoke();
    set_watchdog(200000);
    meas_setup();
    meas_wait_clean(3, 150000);
    if (rdc_ref.steps_total > 0)
      $display("meas: %0d steps from noise on a centered eye", rdc_ref.steps_total);
    meas_finish('0);
  endtask

  task automatic meas_tracking_accuracy();
    int cycles;
    real percent;
    cycles = meas_plusarg_cycles(393216);
    set_watchdog(cycles + 100000);
    meas_setup();
    phy.ramp = 1.0 / 32768.0;
    phy.accuracy_period = 61;
    phy.accuracy_clear();
    wait_cycles(cycles);
    percent = phy.accuracy_samples > 0 ? 100.0 * real'(phy.accuracy_within) / real'(phy.accuracy_samples) : 0.0;
    $display("RESULT tracking_accuracy %0.2f", percent);
    $display("meas: %0d samples, worst error %0.2f taps", phy.accuracy_samples, phy.accuracy_worst);
    if (rdc_ref.applied_total == 0) test_fail("the ramp moved no code");
    if (percent < 99.0) test_fail($sformatf("tracking accuracy %0.2f%% below 99%%", percent));
    meas_finish('0);
  endtask

  task automatic meas_idle_noise();
    logic [31:0] status;
    logic [31:0] count;
    int events;
    int span;
    real rate;
    longint start;
    set_watchdog(meas_plusarg_cycles(1400000) + 1200000);
    meas_setup();

    // back-off to the longest interval
    start = cyc;
    forever begin
      apb_read(`FMP_REG_STATUS, status);
      if (status[`FMP_STATUS_RDC_INTERVAL_LSB+:5] == 5'd17) break;
      if (cyc - start > meas_plusarg_cycles(1400000)) test_fail("interval did not back off to 2^17");
      wait_cycles(4096);
    end
    $display("meas: interval at 2^17 after %0d cycles, reference exponent %0d", cyc - start, rdc_ref.exponent);
    if (rdc_ref.exponent != 17) test_fail($sformatf("reference exponent %0d, block 17", rdc_ref.exponent));

    span = 16 * 65536;
    apb_write(`FMP_REG_WIN_COUNT, 32'h0);
    events = meas_win_events;
    wait_cycles(span);
    events = meas_win_events - events;
    apb_read(`FMP_REG_WIN_COUNT, count);
    rate = real'(events) * 65536.0 / real'(span);
    $display("RESULT idle_windows_per_65536 %0.2f", rate);
    $display("meas: %0d windows in %0d cycles, WIN_COUNT %0d", events, span, count);
    if (count > events + 1 || count + 1 < events)
      test_fail($sformatf("WIN_COUNT %0d against %0d windows at the ports", count, events));
    if (rate > 1.0) test_fail($sformatf("%0.2f windows per 65,536 cycles at idle", rate));
    meas_finish('0);
  endtask

  task automatic meas_saturation();
    logic [31:0] status;
    logic [31:0] sat;
    logic [31:0] sat_any;
    logic [71:0] word;
    set_watchdog(300000);
    meas_setup(250);
    phy.ramp = 1.0 / 4096.0;
    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_SATURATION, 32'h1 << `FMP_ERR_SATURATION, 250000,
                  "ERR_STATUS.SATURATION");
    wait_cycles(2);
    if (!irq) test_fail("irq low with SATURATION set and enabled");
    sat_any = '0;
    for (int l = 0; l < meas_lanes(); l++) begin
      apb_read(`FMP_REG_SAT_LANE + 4 * l, sat);
      sat_any |= sat;
      if (sat[31:9] != '0) test_fail($sformatf("SAT_LANE%0d 0x%08h flags a group the tracker never moves", l, sat));
    end
    if (sat_any[8:0] == '0) test_fail("no SAT_LANE RD flag set");
    wait_cycles(20000);
    for (int l = 0; l < meas_lanes(); l++) begin
      for (int k = 0; k < 9; k++)
        if (phy.code_of(l, 0, k) < 250)
          test_fail($sformatf("lane %0d bit %0d code %0d at the PHY: wrapped", l, k, phy.code_of(l, 0, k)));
      code_read(meas_fsp[1:0], l[3:0], `FMP_GROUP_RD, 1'b1, word);
      for (int k = 0; k < 9; k++)
        if (word[8*k+:8] < 8'd250) test_fail($sformatf("lane %0d bit %0d active code %0d", l, k, word[8*k+:8]));
    end
    apb_read(`FMP_REG_ERR_STATUS, status);
    meas_finish(32'h1 << `FMP_ERR_SATURATION);
  endtask

  // a read fault in the middle of tracking; kind 1 drop, 2 delay, 3 duplicate
  task automatic meas_read_fault(int kind, int count);
    int discarded_before;
    set_watchdog(400000);
    meas_setup(128, 0.5, 3.0);
    meas_wait_clean(2, 100000);
    for (int i = 0; i < count; i++) begin
      meas_wait_window_end();
      discarded_before = rdc_ref.discarded;
      case (kind)
        1: phy.drop_next[i % NC] = 1;
        2: begin
          phy.fault_delay = 8;
          phy.delay_next[i % NC] = 1;
        end
        default: begin
          phy.dup_gap = 1;
          phy.dup_next[i % NC] = 1;
        end
      endcase
      while (rdc_ref.discarded == discarded_before) wait_cycles(32);
    end
    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RD_RETURN, 32'h1 << `FMP_ERR_RD_RETURN, 1000,
                  "ERR_STATUS.RD_RETURN");
    meas_wait_clean(4, 100000);
    if (rdc_ref.applied_total == 0) test_fail("no code moved on the clean measurements");
    meas_finish(32'h1 << `FMP_ERR_RD_RETURN);
  endtask

  task automatic meas_r10();
    int cycles;
    cycles = meas_plusarg_cycles(200000);
    set_watchdog(cycles + 200000);
    meas_setup(128, 0.5, 2.5);
    phy.ramp = 1.0 / 16384.0;
    phy.drop_percent = 2;
    phy.delay_percent = 2;
    phy.fault_delay = 8;
    fork
      begin : duplicates
        forever begin
          meas_wait_window_end();
          if ($urandom_range(9, 0) == 0) phy.dup_next[$urandom_range(NC - 1, 0)] = 1;
        end
      end
    join_none
    wait_cycles(cycles);
    disable duplicates;
    phy.clear_faults();
    meas_wait_clean(2, 100000);
    $display("meas: %0d dropped, %0d delayed, %0d duplicated returns", phy.returns_dropped, phy.returns_delayed,
             phy.returns_duplicated);
    if (rdc_ref.discarded == 0) test_fail("no measurement was hit by a fault");
    if (rdc_ref.applied_total == 0) test_fail("no code moved");
    meas_finish(32'h1 << `FMP_ERR_RD_RETURN);
  endtask

  task automatic meas_seq_overrun();
    set_watchdog(200000);
    meas_slot_length = 5;
    meas_setup(128, 0.5, 3.0);
    meas_discard_all = 1'b1;
    meas_cmd_limit = meas_slot_length;
    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_SEQ_OVERRUN, 32'h1 << `FMP_ERR_SEQ_OVERRUN, 20000,
                  "ERR_STATUS.SEQ_OVERRUN");
    wait_cycles(30000);
    if (meas_cmd_late > 0) test_fail($sformatf("%0d commands sent past the declared length", meas_cmd_late));
    if (rdc_ref.measurements == 0) test_fail("no measurement was attempted");
    meas_slot_length = 40;
    meas_finish((32'h1 << `FMP_ERR_SEQ_OVERRUN) | (32'h1 << `FMP_ERR_RD_RETURN));
  endtask

  task automatic meas_table_lock();
    logic [95:0] data;
    logic [95:0] entry;
    logic [95:0] pattern;
    logic [31:0] ctrl_value;
    bit err;
    logic [31:0] rdata;
    set_watchdog(200000);
    meas_setup(128, 0.5, 0.0, 1'b0);
    entry = {13'd0, enc_entry(enc_mrr(5), 3, 1'b1, 1'b0, 1'b1, 2, 1'b0, 1'b0, 1)};
    pattern = {24'd0, ~MEAS_PATTERN};
    meas_ind_write(`FMP_IND_CMDTAB, 5, entry);
    meas_ind_write(`FMP_IND_PATTERN, 3, pattern);
    meas_enable();

    // refused while tracking runs, contents kept
    meas_ind_write(`FMP_IND_CMDTAB, 5, '1, 1'b1);
    meas_ind_write(`FMP_IND_PATTERN, 3, '0, 1'b1);
    meas_ind_read(`FMP_IND_CMDTAB, 5, data);
    if (data[82:0] !== entry[82:0]) test_fail($sformatf("command entry changed by a refused write: %h", data));
    meas_ind_read(`FMP_IND_PATTERN, 3, data);
    if (data[71:0] !== pattern[71:0]) test_fail($sformatf("pattern changed by a refused write: %h", data));

    // indirect cases refused at any time
    meas_ind_addr(5, 0);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    meas_ind_addr(`FMP_IND_PATTERN, 16);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    meas_ind_addr(`FMP_IND_CMDTAB, 256);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    meas_ind_addr(`FMP_IND_CODE_PENDING, 7);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    meas_ind_addr(`FMP_IND_CODE_PENDING, NF * 64);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    meas_ind_addr(`FMP_IND_CODE_ACTIVE, 0);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
    meas_ind_addr(`FMP_IND_RESULTS, 0);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
    meas_ind_addr(`FMP_IND_PATTERN, 0);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK | `FMP_IND_CTRL_READ_MASK);
    if (meas_lanes() < 16) begin
      apb_access(1'b0, `FMP_REG_SAT_LANE + 4 * meas_lanes(), '0, rdata, err);
      if (!err) test_fail("no PSLVERR on SAT_LANE of an absent lane");
    end

    // code writes are still taken while tracking runs
    code_write(meas_fsp[1:0], 4'd0, `FMP_GROUP_WR, {9{8'd131}});

    // accepted again once tracking is off
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b0, 1'b0));
    wait_cycles(2000);
    meas_ind_write(`FMP_IND_PATTERN, 3, {24'd0, MEAS_PATTERN});
    meas_ind_read(`FMP_IND_PATTERN, 3, data);
    if (data[71:0] !== MEAS_PATTERN) test_fail("pattern write refused with tracking off");
    apb_read(`FMP_REG_CTRL, ctrl_value);
    meas_finish('0);
  endtask

  // code writes to WR groups of random lanes in the background; the writer stops between
  // transfers, because a process killed in mid-transfer leaves the bus and its lock behind
  bit meas_writer_stop = 1'b0;
  bit meas_writer_busy = 1'b0;

  task automatic meas_background_writes(int gap_min, int gap_max);
    int lane;
    logic [71:0] value;
    meas_writer_busy = 1'b1;
    while (!meas_writer_stop) begin
      wait_cycles($urandom_range(gap_max, gap_min));
      if (meas_writer_stop) break;
      lane = $urandom_range(meas_lanes() - 1, 0);
      for (int k = 0; k < 9; k++) value[8*k+:8] = 8'($urandom_range(140, 116));
      code_write(meas_fsp[1:0], lane[3:0], `FMP_GROUP_WR, value);
    end
    meas_writer_busy = 1'b0;
  endtask

  task automatic meas_stop_writer();
    meas_writer_stop = 1'b1;
    while (meas_writer_busy) @(posedge clk);
    meas_writer_stop = 1'b0;
  endtask

  task automatic meas_r8();
    int cycles;
    logic [31:0] worst;
    logic [31:0] status;
    cycles = meas_plusarg_cycles(300000);
    set_watchdog(cycles + 100000);
    meas_setup();
    phy.ramp = 1.0 / 8192.0;
    for (int c = 0; c < NC; c++) phy.ramp_scale[c] = 1.0 - 0.15 * real'(c);
    ctrl.phyupd_delay_min = 1;
    meas_hard_zone = MEAS_AGE_HARD_DEFAULT - (cfg_phyupd_resp + cfg_type_window[cfg_meas_type] + 8);
    fork
      begin : writer
        meas_background_writes(200, 1500);
      end
    join_none
    wait_cycles(cycles);
    meas_stop_writer();
    apb_read(`FMP_REG_WORST_LATENCY, worst);
    apb_read(`FMP_REG_ERR_STATUS, status);
    $display("RESULT worst_latency %0d", worst[12:0]);
    for (int t = 0; t < 4; t++)
      if (phyupd_window_max[t] > 0) $display("RESULT max_window_type%0d %0d", t, phyupd_window_max[t]);
    $display("RESULT r8_meas_windows_near_hard_age %0d", meas_windows_in_hard_zone);
    $display("RESULT r8_oldest_age_at_meas_raise %0d", meas_age_at_meas_raise);
    if (meas_age_at_meas_raise >= meas_hard_zone + 24)
      test_fail($sformatf("measurement phyupd raised with a lane %0d cycles old, limit %0d", meas_age_at_meas_raise,
                          meas_hard_zone));
    $display("meas: reference worst latency %0d", upd_ref.worst_latency);
    if (worst[12:0] >= cfg_age_max) test_fail($sformatf("worst latency %0d at or above AGE_MAX", worst[12:0]));
    for (int t = 0; t < 4; t++)
      if (phyupd_window_max[t] > cfg_type_window[t])
        test_fail($sformatf("phyupd type %0d window %0d cycles", t, phyupd_window_max[t]));
    meas_finish('0);
  endtask

  task automatic meas_r12();
    int cycles;
    int code_window;
    cycles = meas_plusarg_cycles(200000);
    set_watchdog(cycles + 100000);
    meas_setup(128, 0.5, 0.0, 1'b1, 1'b1);
    phy.ramp = 1.0 / 8192.0;
    for (int c = 0; c < NC; c++) phy.ramp_scale[c] = 1.0 + 0.1 * real'(c);
    fork
      begin : writer
        meas_background_writes(20, 200);
      end
    join_none
    wait_cycles(cycles);
    meas_stop_writer();
    code_window = phyupd_window_max[cfg_code_type];
    $display("RESULT max_code_window %0d", code_window);
    if (code_window > 64) test_fail($sformatf("code-batch window of %0d cycles", code_window));
    if (code_window == 0) test_fail("no code-batch window");
    meas_finish('0);
  endtask

  task automatic meas_one_tap();
    set_watchdog(300000);
    meas_setup(128, 0.0, 0.0, 1'b0);
    phy.set_center(0, 0, 131.0);
    apb_write(`FMP_REG_AGE_SOFT, 32'd8000);
    apb_write(`FMP_REG_AGE_HARD, 32'd8100);
    apb_write(`FMP_REG_AGE_MAX, 32'd8190);
    meas_commit();
    meas_watch_lane = 0;
    meas_watch_bit = 0;
    meas_watch_code = 128;
    meas_watch_max = 128;
    meas_enable();
    wait_cycles(200000);
    $display("RESULT one_tap_max_code %0d", meas_watch_max);
    $display("RESULT one_tap_locked_measurements %0d", rdc_ref.locked_skips);
    if (rdc_ref.locked_skips < 2) test_fail("the stepped bit was never measured before its step was applied");
    if (meas_watch_jumps > 0) test_fail($sformatf("%0d beats moved the bit by more than one tap", meas_watch_jumps));
    if (meas_watch_max < 129) test_fail("the offset bit never stepped");
    meas_finish('0);
  endtask

  // the interval exponent follows the reference through back-off and a fast ramp
  task automatic meas_rdc_interval();
    logic [31:0] status;
    int checks;
    int highest;
    int lowest_after;
    longint phase_end;
    set_watchdog(500000);
    meas_setup();
    checks = 0;
    highest = 0;
    lowest_after = 99;
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) begin
        phy.ramp_start = phy.cycle;
        phy.ramp = 1.0 / 8192.0;
      end
      phase_end = cyc + (phase == 0 ? 120000 : 150000);
      while (cyc < phase_end) begin
        meas_wait_window_end();
        wait_cycles(8);
        apb_read(`FMP_REG_STATUS, status);
        checks++;
        if (int'(status[`FMP_STATUS_RDC_INTERVAL_LSB+:5]) != rdc_ref.exponent)
          test_fail($sformatf("interval exponent %0d, reference %0d after %0d measurements",
                              status[`FMP_STATUS_RDC_INTERVAL_LSB+:5], rdc_ref.exponent, rdc_ref.measurements));
        if (phase == 0 && rdc_ref.exponent > highest) highest = rdc_ref.exponent;
        if (phase == 1 && rdc_ref.exponent < lowest_after) lowest_after = rdc_ref.exponent;
      end
    end
    $display("meas: %0d exponent checks, highest %0d without drift, lowest %0d on the ramp", checks, highest,
             lowest_after);
    $display("meas: %0d clean measurements with fewer than half the bits free", rdc_ref.held_measurements);
    if (highest <= 10 || lowest_after >= highest) test_fail("the interval did not both grow and shrink");
    meas_finish('0);
  endtask

  // A noise-free eye common to every bit, with an edge-monitor offset of 15 taps, gives every bit
  // the same votes, so every bit steps in the same measurement once the center is a tap or more
  // past its code. A code batch only at AGE_HARD and a measurement at every due point keep every
  // bit on hold for several measurements after each common step.
  localparam int RAMP_EDGE_OFFSET = 15;
  localparam int RAMP_AGE_HARD = 7000;

  task automatic meas_rdc_common_ramp();
    logic [31:0] status;
    logic [71:0] word;
    int cycles;
    int exponent;
    int previous;
    int measured;
    int steps;
    int held;
    int held_run;
    int longest_run;
    int common_steps;
    int partial_steps;
    real percent;
    longint finish;
    cycles = meas_plusarg_cycles(393216);
    set_watchdog(cycles + 100000);
    meas_setup(128, 0.0, 0.0, 1'b0);
    phy.edge_sigma = 0.0;
    for (int l = 0; l < meas_lanes(); l++) begin
      word = upd_ref.pending[meas_fsp][l][`FMP_GROUP_BYTE];
      word[8*`FMP_BYTE_EDGE_OFFSET+:8] = RAMP_EDGE_OFFSET[7:0];
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, word);
    end
    wait_served(10000, "edge-monitor offsets");
    apb_write(`FMP_REG_AGE_SOFT, RAMP_AGE_HARD - 1000);
    apb_write(`FMP_REG_AGE_HARD, RAMP_AGE_HARD);
    apb_write(`FMP_REG_AGE_MAX, 8190);
    apb_write(`FMP_REG_MEAS_AGE_HARD, 16);
    // the raise rule of the measurement phyupd counts its window, so the runs of held measurements
    // are sized with a window of 512 cycles
    apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, 32'd512);
    meas_commit();
    meas_enable();
    phy.ramp = 1.0 / 16384.0;
    phy.accuracy_period = 61;
    phy.accuracy_clear();

    held = 0;
    held_run = 0;
    longest_run = 0;
    common_steps = 0;
    partial_steps = 0;
    apb_read(`FMP_REG_STATUS, status);
    previous = int'(status[`FMP_STATUS_RDC_INTERVAL_LSB+:5]);
    finish = cyc + cycles;
    while (cyc < finish) begin
      measured = rdc_ref.clean_measurements;
      steps = rdc_ref.steps_total;
      meas_wait_window_end();
      wait_cycles(8);
      apb_read(`FMP_REG_STATUS, status);
      exponent = int'(status[`FMP_STATUS_RDC_INTERVAL_LSB+:5]);
      if (exponent != rdc_ref.exponent)
        test_fail($sformatf("interval exponent %0d, reference %0d after %0d measurements", exponent,
                            rdc_ref.exponent, rdc_ref.measurements));

      // one measurement since the last read
      if (rdc_ref.clean_measurements > measured + 1) held_run = 0;
      if (rdc_ref.clean_measurements == measured + 1) begin
        steps = rdc_ref.steps_total - steps;
        if (steps == rdc_ref.last_bits) common_steps++;
        else if (steps != 0) partial_steps++;
        if (rdc_ref.last_free == 0) begin
          held++;
          held_run++;
          if (held_run > longest_run) longest_run = held_run;
          if (exponent > previous)
            test_fail($sformatf("interval exponent %0d to %0d in measurement %0d with every bit on hold", previous,
                                exponent, rdc_ref.measurements));
        end else begin
          held_run = 0;
        end
      end
      previous = exponent;
    end

    percent = phy.accuracy_samples > 0 ? 100.0 * real'(phy.accuracy_within) / real'(phy.accuracy_samples) : 0.0;
    $display("RESULT common_ramp_accuracy %0.2f", percent);
    $display("RESULT common_ramp_held_measurements %0d", held);
    $display("meas: %0d common steps, %0d partial, %0d measurements with every bit on hold, at most %0d in a row",
             common_steps, partial_steps, held, longest_run);
    $display("meas: %0d samples, worst error %0.2f taps", phy.accuracy_samples, phy.accuracy_worst);
    if (common_steps < 4) test_fail($sformatf("every bit stepped at once in only %0d measurements", common_steps));
    if (partial_steps > 0) test_fail($sformatf("%0d measurements stepped only some of the bits", partial_steps));
    if (longest_run <= rdc_ref.quiet)
      test_fail($sformatf("at most %0d measurements in a row with every bit on hold, RDC_VOTE.QUIET %0d", longest_run,
                          rdc_ref.quiet));
    if (phy.accuracy_samples == 0) test_fail("no accuracy sample");
    if (phy.accuracy_within != phy.accuracy_samples)
      test_fail($sformatf("applied center more than two taps from the true center in %0d of %0d samples",
                          phy.accuracy_samples - phy.accuracy_within, phy.accuracy_samples));
    meas_finish('0);
  endtask

  // a commit requested during initialization completes before INIT_DONE
  task automatic meas_init_commit();
    logic [31:0] value;
    set_watchdog(50000);
    rdc_ref = new(NC, NR);
    apb_write(`FMP_REG_RDC_VOTE, 32'h0004_000a);
    apb_write(`FMP_REG_COMMIT, 32'h1);
    for (int i = 0; i < 256; i++) begin
      apb_read(`FMP_REG_COMMIT, value);
      if (!value[0]) break;
      wait_cycles(8);
    end
    if (value[0]) test_fail("COMMIT still pending during initialization after 2,000 cycles");
    meas_finish('0);
  endtask

  // INIT_DONE set while the initial code stream still runs: no beat after dfi_init_complete rises
  task automatic meas_init_race();
    logic [71:0] value;
    set_watchdog(50000);
    rdc_ref = new(NC, NR);
    for (int l = 0; l < meas_lanes(); l++)
      for (int g = 0; g < 3; g++) begin
        for (int k = 0; k < 9; k++) value[8*k+:8] = 8'($urandom_range(200, 50));
        code_write(meas_fsp[1:0], l[3:0], g[1:0], value);
      end
    apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b0, 1'b0));
    meas_wait_dfi_init();
    wait_cycles(2000);
    meas_finish('0);
  endtask

  // a late return for a failed tag, made on the last read-center capture of a window so that the
  // oscillator sequences that follow have their tags queued when it arrives
  localparam int STRAY_LATENCY = 64;
  localparam int STRAY_TOLERANCE = 2;

  int stray_channel = -1;
  int stray_delay = 0;
  bit stray_armed = 1'b0;
  bit stray_done = 1'b0;
  longint stray_command = 0;
  int stray_reads = 0;
  int stray_osc_after = 0;
  logic stray_open_prev = 1'b0;

  always @(posedge clk) begin : stray_monitor
    logic [63:0] word;
    logic [3:0] op;
    bit open;
    if (!rst_n) begin
      stray_open_prev <= 1'b0;
    end else begin
      open = osc_window_now();
      if (open && !stray_open_prev) stray_reads = 0;
      stray_open_prev <= open;
      if (stray_armed && stray_channel >= 0 && m_cmd_valid[stray_channel]) begin
        word = m_cmd_data[stray_channel*`FMP_CMD_W+:`FMP_CMD_W];
        op = word[ENC_OP_LSB+:ENC_OP_W];
        if (op == ENC_READ) begin
          stray_reads++;

          // the DRAM model takes the fault for the next read it decodes, which is the window's last capture
          if (stray_reads == 2 * NR - 1) begin
            phy.fault_delay = stray_delay;
            phy.delay_next[stray_channel] = 1;
          end
          if (stray_reads == 2 * NR) begin
            stray_command = cyc;
            stray_armed = 1'b0;
            stray_done = 1'b1;
          end
        end
      end
      if (stray_done && stray_channel >= 0 && m_cmd_valid[stray_channel] &&
          cyc <= stray_command + STRAY_LATENCY + stray_delay) begin
        word = m_cmd_data[stray_channel*`FMP_CMD_W+:`FMP_CMD_W];
        if (word[ENC_OP_LSB+:ENC_OP_W] == ENC_OSC_READ) stray_osc_after++;
      end
    end
  end

  task automatic meas_rd_late_stray();
    logic [31:0] value;
    longint cleared;
    longint arrival;
    int discarded;
    int osc_before;
    int checked;
    int behind_osc;
    int rounds;
    rounds = 6;
    set_watchdog(600000);

    // both trackers at one interval, so that every window plays the read-center and then the oscillator
    // sequences, with a read latency long enough to clear an error before the late return arrives
    meas_slot_length = 96;
    osc_setup();
    value = '0;
    value[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = OSC_ENTRY_READ;
    value[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = 16'(STRAY_LATENCY + 16);
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_OSC_READ, value);
    apb_write(`FMP_REG_READ_TIMING, (STRAY_TOLERANCE << `FMP_READ_TIMING_TOLERANCE_LSB) | STRAY_LATENCY);
    apb_write(`FMP_REG_RDC_INTERVAL, {16'(NL > 2 ? 24 : RDC_HIGH_MARK_SMALL), 3'd0, 5'd11, 3'd0, 5'd11});
    osc_min = 11;
    osc_max = 11;
    osc_reprogram();
    phy.read_latency = STRAY_LATENCY;
    rdc_ref.int_min = 11;
    rdc_ref.int_max = 11;
    for (int l = 0; l < NL; l++)
      for (int k = 0; k < 9; k++) phy.set_center(l, k, 130.5 + real'($urandom_range(1000, 0)) / 1000.0 - 0.5);
    phy.ramp = 1.0 / 32768.0;
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 16384.0;
    osc_enable(1'b1);
    osc_wait_used(2, 100000, "first counts");
    meas_wait_clean(2, 100000);
    apb_write(`FMP_REG_ERR_STATUS, MEAS_ERR_ALL);

    checked = 0;
    behind_osc = 0;
    for (int round = 0; round < rounds; round++) begin
      meas_wait_window_end();
      discarded = rdc_ref.discarded;
      osc_before = osc_ref.clean_measurements;
      stray_channel = $urandom_range(NC - 1, 0);
      stray_delay = $urandom_range(60, 20);
      stray_done = 1'b0;
      stray_osc_after = 0;
      stray_armed = 1'b1;
      while (!stray_done) @(posedge clk);
      arrival = stray_command + STRAY_LATENCY + stray_delay;

      // the tag fails once its range has passed; the error is cleared before the late return comes
      meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RD_RETURN, 32'h1 << `FMP_ERR_RD_RETURN, 2000,
                    "ERR_STATUS.RD_RETURN for the late tag");
      apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RD_RETURN);
      cleared = apb_done_cycle;
      while (cyc < arrival + STRAY_LATENCY + 2 * STRAY_TOLERANCE + 8) @(posedge clk);
      apb_read(`FMP_REG_ERR_STATUS, value);
      $display("meas: late return on channel %0d, %0d cycles late, error cleared %0d cycles before it, %0d oscillator reads queued",
               stray_channel, stray_delay, arrival - cleared, stray_osc_after);
      if (stray_osc_after > 0) behind_osc++;
      if (cleared < arrival) begin
        checked++;
        if (value[`FMP_ERR_RD_RETURN])
          test_fail($sformatf("the return of a failed tag, %0d cycles late, set ERR_STATUS.RD_RETURN again",
                              stray_delay));
      end
      meas_wait_window_end();
      wait_cycles(2);
      if (rdc_ref.discarded != discarded + 1)
        test_fail($sformatf("%0d read-center measurements discarded for one late return", rdc_ref.discarded - discarded));
      meas_wait_clean(2, 100000);
      if (osc_ref.clean_measurements == osc_before) test_fail("no oscillator measurement after the late return");
    end
    if (checked < rounds / 2) test_fail($sformatf("only %0d late returns came after the error was cleared", checked));
    if (behind_osc < rounds / 2) test_fail($sformatf("only %0d late returns came behind an oscillator read", behind_osc));
    phy.clear_faults();
    osc_finish(32'h1 << `FMP_ERR_RD_RETURN);
  endtask

  // votes taken at one set point never count toward a step at another
  localparam int FSP_VOTE_THRESHOLD = 20;

  // every word of a set point as the boot set point holds it, with one RD code for every bit
  task automatic meas_fsp_fill(int fsp, int rd_code);
    logic [71:0] word;
    for (int l = 0; l < meas_lanes(); l++)
      for (int g = 0; g < 3; g++) begin
        word = upd_ref.pending[meas_fsp][l][g];
        if (g == `FMP_GROUP_RD) word = {9{rd_code[7:0]}};
        code_write(fsp[1:0], l[3:0], g[1:0], word);
      end
  endtask

  task automatic meas_expect_rd(int fsp, int rd_code, string what);
    logic [71:0] word;
    for (int l = 0; l < meas_lanes(); l++) begin
      code_read(fsp[1:0], l[3:0], `FMP_GROUP_RD, 1'b0, word);
      if (word !== {9{rd_code[7:0]}})
        test_fail($sformatf("%s: pending RD word of lane %0d at set point %0d is %h, every code should be %0d", what, l,
                            fsp, word, rd_code));
    end
  endtask

  // Without edge noise every bit gains 8 votes per clean measurement (four beats, two captures), so
  // two measurements leave 16 of 20 at the first set point. A step at the second set point must
  // wait for its third measurement there, where votes kept across the change would step at the first.
  task automatic meas_rdc_fsp(bit by_switch);
    int other;
    logic [31:0] value;
    set_watchdog(400000);
    other = (meas_fsp + 1) % NF;
    meas_setup(128, 0.0, 5.0, 1'b0, 1'b0, !by_switch);
    phy.edge_sigma = 0.0;
    apb_write(`FMP_REG_RDC_VOTE, (rdc_ref.quiet << 16) | FSP_VOTE_THRESHOLD);
    rdc_ref.threshold = FSP_VOTE_THRESHOLD;

    // a stepped lane is served long before the next measurement
    apb_write(`FMP_REG_AGE_SOFT, 32'd200);
    apb_write(`FMP_REG_AGE_HARD, 32'd300);
    apb_write(`FMP_REG_AGE_MAX, 32'd1000);
    meas_fsp_fill(other, 127);
    if (!by_switch) begin
      value = '0;
      value[2*5+:2] = meas_fsp[1:0];
      value[2*6+:2] = other[1:0];
      apb_write(`FMP_REG_FREQ_MAP, value);
      apb_write(`FMP_REG_FREQ_VALID, (32'h1 << 5) | (32'h1 << 6));
    end
    meas_commit();
    wait_cycles(upd_ref.land_slack);
    if (by_switch) begin
      apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b0, 1'b1, 1'b0));
      rdc_ref.arm();
    end else begin
      meas_enable();
    end

    meas_wait_clean(2, 20000);
    if (rdc_ref.steps_total != 0) test_fail("the reference stepped below the threshold");
    wait_cycles(64);
    if (by_switch) begin
      apb_write(`FMP_REG_FSP_SWITCH, other);
      apb_write(`FMP_REG_FSP_SWITCH, other | `FMP_FSP_SWITCH_GO_MASK);
      upd_ref.freq_switch(other, apb_done_cycle);
      meas_wait_reg(`FMP_REG_FSP_SWITCH, `FMP_FSP_SWITCH_GO_MASK, 32'h0, 2000, "FSP_SWITCH.GO done");
    end else begin
      upd_ref.pending_switch = other;
      ctrl.freq_change(6, 40);
    end
    apb_read(`FMP_REG_STATUS, value);
    if (int'(value[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W]) != other)
      test_fail($sformatf("current set point %0d after the change to %0d", value[`FMP_STATUS_CUR_FSP_LSB+:2], other));
    if (rdc_ref.set_point_changes != 1) test_fail("the reference did not see the set point change");
    $display("meas: set point %0d current at cycle %0d, %0d clean measurements before", other, cyc,
             rdc_ref.clean_measurements);

    for (int n = 1; n <= 2; n++) begin
      meas_wait_clean(1, 20000);
      wait_cycles(by_switch ? 100 : 400);
      if (rdc_ref.steps_total != 0) test_fail("the reference stepped below the threshold");
      meas_expect_rd(other, 127, $sformatf("after measurement %0d at the new set point", n));
    end
    meas_wait_clean(1, 20000);
    if (rdc_ref.steps_total != 9 * meas_lanes())
      test_fail($sformatf("the reference predicts %0d steps, expected one per bit", rdc_ref.steps_total));
    for (int i = 0; i < 200 && rdc_ref.applied_total < 9 * meas_lanes(); i++) wait_cycles(32);
    if (rdc_ref.applied_total != 9 * meas_lanes())
      test_fail($sformatf("%0d of %0d steps reached the PHY", rdc_ref.applied_total, 9 * meas_lanes()));
    meas_expect_rd(other, 128, "after the third measurement at the new set point");
    $display("RESULT rdc_fsp_votes_steps %0d", rdc_ref.applied_total);
    if (by_switch) begin
      apb_write(`FMP_REG_CTRL, meas_ctrl_value(1'b1, 1'b1, 1'b0));
      meas_wait_dfi_init();
    end
    meas_finish('0);
  endtask

  // WORST_LATENCY cleared at every offset around the last beats of a ctrlupd batch
  task automatic meas_worst_clear();
    int lanes;
    int seen[7];
    int offset;
    int latency;
    longint ack_cycle;
    longint done;
    logic [31:0] word;
    logic [71:0] value;
    string beats;
    set_watchdog(200000);
    meas_setup(128, 0.5, 0.0, 1'b0);
    lanes = meas_lanes() < 4 ? meas_lanes() : 4;
    for (int o = 0; o < 7; o++) seen[o] = 0;
    for (int round = 0; round < 24; round++) begin
      // the lowest lane has the oldest change, so the record tells which lanes it holds
      for (int l = 0; l < lanes; l++) begin
        value = upd_ref.pending[meas_fsp][l][`FMP_GROUP_WR];
        value[7:0] = value[7:0] + 8'd1;
        code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_WR, value);
        wait_cycles(40);
      end
      wait_cycles(upd_ref.land_slack);
      fork
        ctrl.ctrlupd(ctrl.ctrlupd_min);
      join_none
      for (int i = 0; i < 64 && !dfi_ctrlupd_ack; i++) @(posedge clk);
      if (!dfi_ctrlupd_ack) test_fail("ctrlupd not acknowledged with lanes dirty");
      ack_cycle = cyc;
      wait_cycles(round);
      apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
      done = apb_done_cycle;
      upd_ref.clear_worst_at(done);
      while (ctrl.ctrlupd_busy) @(posedge clk);
      wait_cycles(8);
      beats = "";
      foreach (upd_ref.recent_served[i])
        if (upd_ref.recent_served[i].cycle >= ack_cycle && upd_ref.recent_served[i].high > 0) begin
          offset = int'(done - upd_ref.recent_served[i].cycle);
          if (offset >= -3 && offset <= 3) seen[offset+3]++;
          beats = {beats, $sformatf(" %0d (%0d to %0d)", offset, upd_ref.recent_served[i].low,
                                    upd_ref.recent_served[i].high)};
        end
      apb_read(`FMP_REG_WORST_LATENCY, word);
      latency = int'(word[`FMP_WORST_LATENCY_CYCLES_LSB+:`FMP_WORST_LATENCY_CYCLES_W]);
      $display("meas: clear done %0d cycles after the acknowledge, WORST_LATENCY %0d, reference %0d to %0d, last beats before the clear:%s",
               done - ack_cycle, latency, upd_ref.worst_latency_low, upd_ref.worst_latency_high, beats);
      if (upd_ref.worst_latency_high == 0 && latency != 0)
        test_fail($sformatf("WORST_LATENCY %0d after a clear that followed every last beat by three cycles or more",
                            latency));
      if (upd_ref.worst_latency_high != 0 &&
          (latency + 2 < upd_ref.worst_latency_low || latency > upd_ref.worst_latency_high + 2))
        test_fail($sformatf("WORST_LATENCY %0d after the clear completed at cycle %0d, reference %0d to %0d", latency,
                            done, upd_ref.worst_latency_low, upd_ref.worst_latency_high));
    end
    for (int o = 0; o < 7; o++)
      if (seen[o] == 0) test_fail($sformatf("no lane had its last beat %0d cycles before the clear", 3 - o));
    meas_finish('0);
  endtask

  // Writes during a residency: each one reaches the PHY with its value in a later batch of the same
  // residency, before the deadline of a landing plus two full streams.
  typedef struct {
    int lane;
    int group;
    logic [71:0] value;
    longint done;
    longint sent;
  } lp_write_t;

  lp_write_t lp_writes[$];
  bit lp_writes_on = 1'b0;
  longint lp_idle_from = 0;
  int lp_write_deadline = 0;
  int lp_write_worst = 0;

  always @(posedge clk) begin : lp_write_watch
    int lane;
    if (rst_n && lp_writes_on) begin
      if (m_code_valid) begin
        lane = (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
        foreach (lp_writes[i])
          if (lp_writes[i].sent < 0 && lp_writes[i].lane == lane && lp_writes[i].group == int'(m_code_group) &&
              lp_writes[i].value === m_code_data) begin
            lp_writes[i].sent = cyc;
            if (int'(cyc - lp_writes[i].done) > lp_write_worst) lp_write_worst = int'(cyc - lp_writes[i].done);
            if (!dfi_lp_data_ack && !dfi_lp_ctrl_ack)
              test_fail($sformatf("lane %0d group %0d written at %0d sent outside the residency", lane,
                                  lp_writes[i].group, lp_writes[i].done));
          end
      end
      foreach (lp_writes[i])
        if (lp_writes[i].sent < 0 &&
            cyc > (lp_writes[i].done > lp_idle_from ? lp_writes[i].done : lp_idle_from) + lp_write_deadline)
          test_fail($sformatf("lane %0d group %0d written in the residency at cycle %0d not sent by cycle %0d",
                              lp_writes[i].lane, lp_writes[i].group, lp_writes[i].done, cyc));
    end
  end

  task automatic meas_lp_writes();
    int lane;
    int group;
    int residency;
    longint entered;
    lp_write_t entry;
    logic [71:0] value;
    set_watchdog(200000);
    meas_setup(128, 0.5, 0.0, 1'b0);
    lp_write_deadline = upd_ref.land_slack + 8 + 2 * meas_lanes() * (3 + 3);
    residency = 12000;
    // lp_data, then lp_ctrl alone, whose data path is idle only after the drain time
    for (int round = 0; round < 2; round++) begin
      fork
        ctrl.lp_request(round == 1, round == 0, 4'd2, residency);
      join_none
      for (int i = 0; i < 64 && !(dfi_lp_data_ack || dfi_lp_ctrl_ack); i++) @(posedge clk);
      if (!(dfi_lp_data_ack || dfi_lp_ctrl_ack)) test_fail("low power not acknowledged");
      entered = cyc;
      lp_idle_from = round == 0 ? entered : entered + upd_ref.lp_drain;
      lp_writes.delete();
      lp_writes_on = 1'b1;

      // bursts to one lane, to neighbours and to random words, the last well before the exit
      while (cyc < entered + residency - 4 * lp_write_deadline) begin
        lane = $urandom_range(meas_lanes() - 1, 0);
        group = $urandom_range(2, 0);
        value = upd_ref.pending[meas_fsp][lane][group];
        for (int k = 0; k < 9; k++) value[8*k+:8] = 8'($urandom_range(160, 96));
        code_write(meas_fsp[1:0], lane[3:0], group[1:0], value);
        foreach (lp_writes[i])
          if (lp_writes[i].sent < 0 && lp_writes[i].lane == lane && lp_writes[i].group == group) lp_writes[i].sent = 0;
        entry = '{lane, group, value, apb_done_cycle, -1};
        lp_writes.push_back(entry);
        wait_cycles($urandom_range(3, 0) == 0 ? $urandom_range(4, 0) : $urandom_range(200, 20));
      end
      while (ctrl.lp_busy) @(posedge clk);
      lp_writes_on = 1'b0;
      foreach (lp_writes[i])
        if (lp_writes[i].sent < 0) test_fail($sformatf("lane %0d group %0d written at %0d not sent in the residency",
                                                       lp_writes[i].lane, lp_writes[i].group, lp_writes[i].done));
      $display("meas: residency %0d, %0d writes, latest sent %0d cycles after its write", round, lp_writes.size(),
               lp_write_worst);
      wait_cycles(200);
    end
    $display("RESULT lp_write_to_beat_cycles %0d", lp_write_worst);
    wait_served(2000, "after the residencies");
    meas_finish('0);
  endtask

  task automatic run_meas_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "meas_smoke": meas_smoke();
      "meas_tracking_accuracy": meas_tracking_accuracy();
      "meas_idle_noise": meas_idle_noise();
      "meas_saturation": meas_saturation();
      "meas_rd_drop": meas_read_fault(1, 2);
      "meas_rd_delay": meas_read_fault(2, 2);
      "meas_rd_duplicate": meas_read_fault(3, 2);
      "meas_r10": meas_r10();
      "meas_seq_overrun": meas_seq_overrun();
      "meas_table_lock": meas_table_lock();
      "meas_r8": meas_r8();
      "meas_r12": meas_r12();
      "meas_one_tap": meas_one_tap();
      "meas_init_commit": meas_init_commit();
      "meas_rdc_interval": meas_rdc_interval();
      "meas_rdc_common_ramp": meas_rdc_common_ramp();
      "meas_init_race": meas_init_race();
      "meas_rd_late_stray": meas_rd_late_stray();
      "meas_rdc_fsp_freq": meas_rdc_fsp(1'b0);
      "meas_rdc_fsp_switch": meas_rdc_fsp(1'b1);
      "meas_worst_clear": meas_worst_clear();
      "meas_lp_writes": meas_lp_writes();
      default: found = 1'b0;
    endcase
  endtask
