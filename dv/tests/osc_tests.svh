  `include "fmp_ref_osc.sv"

  // command table entries and declared lengths of the oscillator sequences
  localparam int OSC_ENTRY_START = 2;
  localparam int OSC_ENTRY_READ = 3;
  localparam int OSC_START_LENGTH = 4;
  localparam int OSC_READ_LENGTH = 24;

  // a run of 64 cycles at 2,048 counts per cycle and tap gives the delay in Q8.8 with OSC_SCALE 2^25
  localparam int OSC_RUN_DEFAULT = 64;
  localparam real OSC_GAIN = 2048.0;
  localparam real OSC_DELAY_BASE = 40.0;
  localparam int OSC_SAT_BIT = 18 + `FMP_BYTE_WDQ;

  fmp_ref_osc osc_ref;
  bit osc_monitor_on = 1'b0;
  logic osc_window_prev;
  logic osc_lp_prev;
  logic osc_init_start_prev;
  int osc_fsp_seen;

  // settings as programmed and committed
  int osc_run = OSC_RUN_DEFAULT;
  int osc_coef = 'h2000;
  int osc_hysteresis = 2;
  int osc_rate_mark = 64;
  int osc_min = 12;
  int osc_max = 18;

  // cycles a predicted delta may take to land after its window closed
  int osc_land_slack = 1024;


  // port events and predictions
  int osc_windows_closed = 0;
  longint osc_last_close = 0;
  int osc_lp_entries = 0;
  int osc_freq_entries = 0;
  int osc_sat_predicted[16];
  int osc_sat_cleared[16];
  int osc_lane_deltas[16];
  int osc_lane_beats[16];
  int osc_code_requests = 0;
  logic osc_code_request_prev;
  int osc_interval_checks = 0;
  real osc_load_delay[4][2];
  real osc_read_delay[4][2];
  int osc_load_code[4][2];
  bit osc_load_seen[4][2];

  // +OSC_TRACE prints runs, measurements and predicted deltas
  bit osc_trace = 1'b0;
  initial osc_trace = $test$plusargs("OSC_TRACE");

  function automatic int osc_pairs();
    return NC * NR;
  endfunction

  function automatic logic [31:0] osc_ctrl_value(bit osc_en, bit rdc_en);
    logic [31:0] value;
    value = meas_ctrl_value(1'b1, rdc_en, 1'b0);
    value[`FMP_CTRL_OSC_EN_LSB] = osc_en;
    return value;
  endfunction

  function automatic bit osc_window_now();
    return (dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack) ||
           (dfi_ctrlupd_req && dfi_ctrlupd_ack) || !dfi_init_complete;
  endfunction

  // a whole-word write of the write path reloads the filters of the lane's channel and rank
  function automatic void osc_code_written(int lane, int group);
    if (osc_ref == null || (group != `FMP_GROUP_BYTE && group != `FMP_GROUP_WR)) return;
    osc_ref.invalidate(lane / (2 * NR), (lane / 2) % NR);
  endfunction

  // a predicted delta enters the update reference; its landing may trail the window by the tracker's latency
  function automatic void osc_apply(fmp_ref_osc::delta_t delta);
    int steps[9];
    int code;
    int slack;
    if (rev_guarded(delta.lane, `FMP_GROUP_BYTE)) begin
      osc_ref.dropped(delta.fsp, delta.lane, delta.step);
      return;
    end
    for (int k = 0; k < 9; k++) steps[k] = 0;
    steps[`FMP_BYTE_WDQ] = delta.step;
    if (delta.fsp == upd_ref.current_fsp && upd_ref.valid[delta.fsp][delta.lane][`FMP_GROUP_BYTE]) begin
      code = int'(upd_ref.pending[delta.fsp][delta.lane][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8]) + delta.step;
      if (code < 0 || code > 255) begin
        osc_sat_predicted[delta.lane]++;
        osc_ref.clamped(delta.cycle, delta.fsp, delta.lane, delta.step, delta.step - (code < 0 ? code : code - 255));
      end else begin
        osc_ref.applied_whole(delta.lane, delta.step);
      end
    end else begin
      osc_ref.dropped(delta.fsp, delta.lane, delta.step);
    end
    osc_lane_deltas[delta.lane]++;
    if (osc_trace)
      $display("trace %0d: osc delta fsp %0d lane %0d step %0d", delta.cycle, delta.fsp, delta.lane, delta.step);
    slack = upd_ref.land_slack;
    upd_ref.land_slack = osc_land_slack;
    void'(upd_ref.apply_delta(delta.fsp, delta.lane, `FMP_GROUP_BYTE, steps, delta.cycle));
    upd_ref.land_slack = slack;
  endfunction

  // port monitor: runs and counts from the DRAM model, windows, low-power and frequency events
  always @(posedge clk) begin : osc_monitor
    bit open;
    bit lp_now;
    int loads_before[4][2];
    longint event_cycle;
    int channel;
    int rank;
    bit read;
    int count;
    int fault;
    real delay;
    if (!rst_n) begin
      osc_window_prev <= 1'b0;
      osc_lp_prev <= 1'b0;
      osc_init_start_prev <= 1'b0;
    end else begin
      lp_now = dfi_lp_ctrl_ack || dfi_lp_data_ack;
      open = osc_window_now();
      osc_lp_prev <= lp_now;
      osc_init_start_prev <= dfi_init_start;
      osc_window_prev <= open;
      if (osc_monitor_on && osc_ref != null) begin
        if ((lp_now && !osc_lp_prev) || (dfi_init_start && !osc_init_start_prev)) begin
          if (lp_now && !osc_lp_prev) osc_lp_entries++;
          else osc_freq_entries++;
          if (osc_trace) $display("trace %0d: osc runs interrupted (%s)", cyc, lp_now ? "low power" : "frequency");
          osc_ref.interrupt();
          phy.osc_interrupt();
        end
        if (upd_ref.current_fsp != osc_fsp_seen) begin
          if (osc_trace) $display("trace %0d: osc limit marks cleared, set point %0d", cyc, upd_ref.current_fsp);
          osc_ref.set_point_changed();
          osc_fsp_seen = upd_ref.current_fsp;
        end
        if (open && !osc_window_prev) osc_ref.window_opened(cyc, upd_ref.current_fsp);

        while (phy.osc_log_cycle.size() > 0) begin
          event_cycle = phy.osc_log_cycle.pop_front();
          channel = phy.osc_log_channel.pop_front();
          rank = phy.osc_log_rank.pop_front();
          read = phy.osc_log_read.pop_front();
          count = phy.osc_log_count.pop_front();
          fault = phy.osc_log_fault.pop_front();
          delay = phy.osc_log_delay.pop_front();
          if (osc_trace)
            $display("trace %0d: osc %s ch %0d rank %0d count %0d fault %0d delay %0.3f", event_cycle,
                     read ? "read" : "start", channel, rank, count, fault, delay);
          if (read) begin
            osc_ref.read(event_cycle, channel, rank, count, fault);
            osc_read_delay[channel][rank] = delay;
          end else begin
            osc_ref.start(event_cycle, channel, rank);
          end
        end

        if (!open && osc_window_prev) begin
          loads_before = osc_ref.load_count;
          osc_ref.window_closed(cyc);
          osc_windows_closed++;
          osc_last_close = cyc;
          for (int c = 0; c < NC; c++)
            for (int r = 0; r < NR; r++)
              if (osc_ref.load_count[c][r] != loads_before[c][r]) begin
                osc_load_seen[c][r] = 1'b1;
                osc_load_delay[c][r] = osc_read_delay[c][r];
                osc_load_code[c][r] = int'(upd_ref.pending[upd_ref.current_fsp][(c*NR+r)*2][`FMP_GROUP_BYTE]
                                           [8*`FMP_BYTE_WDQ+:8]);
              end
          if (osc_trace && osc_ref.measurements > 0)
            $display("trace %0d: osc window closed, %s", cyc, osc_ref.summary());
          while (osc_ref.deltas.size() > 0) osc_apply(osc_ref.deltas.pop_front());
        end
        if (osc_ref.errors > 0) test_fail(osc_ref.first_error);
      end
    end
  end

  // code-bus beats per lane, and requests of a window that carries codes
  always @(posedge clk) begin : osc_code_watch
    bit request;
    if (!rst_n) begin
      osc_code_request_prev <= 1'b0;
    end else begin
      if (m_code_valid) osc_lane_beats[(int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte)]++;
      request = (dfi_phyupd_req && dfi_phyupd_type == cfg_code_type[1:0]) || dfi_phymstr_req;
      if (request && !osc_code_request_prev) osc_code_requests++;
      osc_code_request_prev <= request;
    end
  end

  // active settings into the reference and the DRAM model
  function automatic void osc_settings_to_models();
    osc_ref.run_cycles = osc_run;
    osc_ref.filter.scale = int'(longint'(256.0 * OSC_GAIN * real'(osc_run)));
    osc_ref.filter.coef = osc_coef;
    osc_ref.filter.hysteresis = osc_hysteresis;
    osc_ref.filter.rate_mark = osc_rate_mark;
    osc_ref.filter.int_min = osc_min;
    osc_ref.filter.int_max = osc_max;
    phy.osc_run_cycles = osc_run;
    phy.osc_gain = OSC_GAIN;
  endfunction

  task automatic osc_program();
    logic [31:0] value;
    apb_write(`FMP_REG_OSC_RUN, osc_run);
    apb_write(`FMP_REG_OSC_SCALE, 32'(longint'(256.0 * OSC_GAIN * real'(osc_run))));
    value = '0;
    value[`FMP_OSC_FILTER_COEF_LSB+:16] = osc_coef[15:0];
    value[`FMP_OSC_FILTER_HYSTERESIS_LSB+:8] = osc_hysteresis[7:0];
    apb_write(`FMP_REG_OSC_FILTER, value);
    value = '0;
    value[31:16] = osc_rate_mark[15:0];
    value[12:8] = osc_max[4:0];
    value[4:0] = osc_min[4:0];
    apb_write(`FMP_REG_OSC_INTERVAL, value);
  endtask

  // the block up as in the measurement tests, with oscillator sequences, settings and a constant delay
  task automatic osc_setup();
    logic [31:0] slot;
    osc_ref = new(NC, NR);
    meas_setup(128, 0.5, 0.0, 1'b0);

    meas_ind_write(`FMP_IND_CMDTAB, OSC_ENTRY_START,
                   {13'd0, enc_entry(enc_osc_start(), 0, 1'b1, 1'b0, 1'b0, 0, 1'b1, 1'b0, 0)});
    meas_ind_write(`FMP_IND_CMDTAB, OSC_ENTRY_READ,
                   {13'd0, enc_entry(enc_osc_read(), 0, 1'b1, 1'b0, 1'b1, 0, 1'b1, 1'b0, int'(`FMP_KIND_OSC_COUNT))});
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = OSC_ENTRY_START;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = OSC_START_LENGTH;
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_OSC_START, slot);
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = OSC_ENTRY_READ;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = OSC_READ_LENGTH;
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_OSC_READ, slot);

    // a start and read-back of both ranks after the read-center sequences needs more than the default window
    apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, 32'd512);
    osc_program();
    meas_commit();
    osc_settings_to_models();

    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = OSC_DELAY_BASE;
        phy.osc_delay_ramp[c][r] = 0.0;
        osc_load_seen[c][r] = 1'b0;
      end
    for (int l = 0; l < 16; l++) begin
      osc_sat_predicted[l] = 0;
      osc_sat_cleared[l] = 0;
      osc_lane_deltas[l] = 0;
    end
    phy.osc_sigma = 0.0;
    phy.osc_ramp_start = phy.cycle;
    phy.osc_log_cycle.delete();
    phy.osc_log_channel.delete();
    phy.osc_log_rank.delete();
    phy.osc_log_read.delete();
    phy.osc_log_count.delete();
    phy.osc_log_fault.delete();
    phy.osc_log_delay.delete();
    phy.osc_log_enable = 1'b1;
    osc_fsp_seen = upd_ref.current_fsp;
    osc_monitor_on = 1'b1;
  endtask

  // settings changed by a test after osc_setup
  task automatic osc_reprogram();
    osc_program();
    meas_commit();
    osc_settings_to_models();
  endtask

  task automatic osc_enable(bit rdc = 1'b0);
    apb_write(`FMP_REG_CTRL, osc_ctrl_value(1'b1, rdc));
    osc_ref.arm();
    if (rdc) begin
      rdc_ref.arm();
      phy.ramp_start = phy.cycle;
    end
  endtask

  // ramps continue from the delay they have reached
  task automatic osc_set_ramp(int channel, int rank, real ramp);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.osc_delay[c][r] = phy.osc_true_delay(c, r, phy.cycle);
    phy.osc_ramp_start = phy.cycle;
    phy.osc_delay_ramp[channel][rank] = ramp;
  endtask

  task automatic osc_wait_window_close();
    int seen;
    seen = osc_windows_closed;
    while (osc_windows_closed == seen) @(posedge clk);
  endtask

  task automatic osc_wait_quiet();
    while (osc_window_now() || dfi_phyupd_req || dfi_phymstr_req) @(posedge clk);
  endtask

  // counts used on every channel and rank
  task automatic osc_wait_used(int count, int limit, string what);
    longint start;
    int target[4][2];
    bit done;
    start = cyc;
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) target[c][r] = osc_ref.used[c][r] + count;
    forever begin
      done = 1'b1;
      for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) if (osc_ref.used[c][r] < target[c][r]) done = 1'b0;
      if (done) return;
      if (cyc - start > limit)
        test_fail($sformatf("%s: %0d more counts per channel and rank not used within %0d cycles (%s)", what, count,
                            limit, osc_ref.summary()));
      wait_cycles(64);
    end
  endtask

  // STATUS.OSC_INTERVAL against the reference after every window, once the tracker has had time to finish
  task automatic osc_interval_watch();
    int closes;
    int expected;
    logic [31:0] status;
    forever begin
      osc_wait_window_close();
      closes = osc_windows_closed;
      expected = osc_ref.exponent;
      wait_cycles(512);
      if (osc_windows_closed != closes || osc_window_now() || !osc_ref.armed) continue;
      apb_read(`FMP_REG_STATUS, status);
      if (osc_windows_closed != closes) continue;
      osc_interval_checks++;
      if (int'(status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W]) != expected)
        test_fail($sformatf("STATUS.OSC_INTERVAL %0d, reference %0d after %0d measurements",
                            status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W], expected,
                            osc_ref.measurements));
    end
  endtask

  // both trackers off after a window, every change delivered, then the common end checks
  task automatic osc_finish(logic [31:0] allowed_errors);
    longint last_close;

    // the deltas of the last measurement land before tracking is turned off
    do begin
      osc_wait_quiet();
      last_close = osc_last_close;
      while (cyc - osc_last_close < osc_land_slack && osc_last_close == last_close && !osc_window_now())
        @(posedge clk);
    end while (osc_last_close != last_close || osc_window_now());
    apb_write(`FMP_REG_CTRL, osc_ctrl_value(1'b0, 1'b0));
    osc_ref.disarm();
    meas_wait_reg(`FMP_REG_STATUS, `FMP_STATUS_INJ_BUSY_MASK, 32'h0, 20000, "injector idle");
    osc_wait_quiet();
    wait_cycles(osc_land_slack);
    upd_finish(40000);
    $display("osc: %s", osc_ref.summary());
    $display("osc: %0d low-power entries, %0d frequency changes, %0d oscillator runs interrupted in the DRAM",
             osc_lp_entries, osc_freq_entries, phy.osc_interrupts);
    if (osc_interval_checks > 0) $display("osc: %0d interval checks", osc_interval_checks);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        $display("osc: channel %0d rank %0d: %0d counts used, %0d loads, %0d deltas, steps sum %0d", c, r,
                 osc_ref.used[c][r], osc_ref.load_count[c][r], osc_ref.delta_count[c][r], osc_ref.step_sum[c][r]);
    if (osc_ref.errors > 0) test_fail(osc_ref.first_error);
    meas_finish(allowed_errors);
  endtask

  function automatic int osc_code(int lane);
    return phy.code_of(lane, `FMP_GROUP_BYTE, `FMP_BYTE_WDQ);
  endfunction

  // a lane's write DQ byte code against the change of the true delay since its filter loaded, clamped as the code is
  function automatic real osc_follow_error(int channel, int rank, int code);
    real ideal;
    ideal = real'(osc_load_code[channel][rank]) + phy.osc_true_delay(channel, rank, phy.cycle) -
        osc_load_delay[channel][rank];
    if (ideal > 255.0) ideal = 255.0;
    if (ideal < 0.0) ideal = 0.0;
    ideal = real'(code) - ideal;
    return ideal < 0.0 ? -ideal : ideal;
  endfunction

  // Lanes whose drift pushes on past their limit. Once each is marked and its clamped step has been sent,
  // the saturation flags are cleared and the drift must then leave the lanes alone for the given cycles.
  task automatic osc_limit_hold(logic [15:0] lanes, int cycles);
    logic [31:0] value;
    longint start;
    bit ready;
    int beats[16];
    int held[16];
    int deltas[16];
    int steps;
    int requests;
    int polls;

    // every lane marked, with its clamped step landed and streamed
    start = cyc;
    do begin
      ready = 1'b1;
      for (int l = 0; l < meas_lanes(); l++)
        if (lanes[l] && (osc_ref.mark_of(l) == 0 || upd_ref.has_unserved(l))) ready = 1'b0;
      if (cyc - osc_ref.last_clamp_cycle < osc_land_slack || osc_window_now()) ready = 1'b0;
      if (!ready) begin
        if (cyc - start > 200000)
          test_fail($sformatf("lanes 0x%04h not all marked and served within 200000 cycles (%s)", lanes,
                              osc_ref.summary()));
        wait_cycles(64);
      end
    end while (!ready);

    // the clamps were flagged, then the flags are cleared
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (!value[`FMP_ERR_SATURATION]) test_fail("ERR_STATUS.SATURATION clear with every lane at its limit");
    if (!irq) test_fail("irq low with SATURATION set and enabled");
    for (int l = 0; l < meas_lanes(); l++) begin
      if (!lanes[l]) continue;
      apb_read(`FMP_REG_SAT_LANE + 4 * l, value);
      if (!value[OSC_SAT_BIT]) test_fail($sformatf("SAT_LANE%0d 0x%08h at the limit, write DQ bit clear", l, value));
    end
    apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_SATURATION);
    for (int l = 0; l < meas_lanes(); l++) apb_write(`FMP_REG_SAT_LANE + 4 * l, 32'h1 << OSC_SAT_BIT);
    osc_sat_cleared = osc_sat_predicted;
    beats = osc_lane_beats;
    held = osc_ref.held;
    deltas = osc_lane_deltas;
    steps = osc_ref.steps_total;
    requests = osc_code_requests;
    $display("osc: lanes 0x%04h marked at cycle %0d, flags cleared", lanes, cyc);

    // the drift pushes on: no delta, dirty lane, beat, window or saturation for the marked lanes
    start = cyc;
    polls = 0;
    while (cyc - start < cycles) begin
      wait_cycles(500);
      apb_read(`FMP_REG_LANE_STATE, value);
      polls++;
      for (int l = 0; l < meas_lanes(); l++) begin
        if (!lanes[l]) continue;
        if (osc_ref.mark_of(l) == 0 || osc_lane_deltas[l] != deltas[l])
          test_fail($sformatf("the reference released lane %0d from its limit while the drift pushes on", l));
        if (value[`FMP_LANE_STATE_DIRTY_LSB+l])
          test_fail($sformatf("lane %0d dirty at its limit (LANE_STATE 0x%08h)", l, value));
        if (osc_lane_beats[l] != beats[l]) test_fail($sformatf("lane %0d sent at its limit", l));
      end
      apb_read(`FMP_REG_ERR_STATUS, value);
      if (value[`FMP_ERR_SATURATION]) test_fail("ERR_STATUS.SATURATION set again at the limit");
    end
    if (osc_ref.steps_total != steps)
      test_fail($sformatf("%0d deltas predicted at the limit", osc_ref.steps_total - steps));
    if (osc_code_requests != requests)
      test_fail($sformatf("%0d code windows requested with every stepping lane at its limit",
                          osc_code_requests - requests));
    for (int l = 0; l < meas_lanes(); l++) begin
      apb_read(`FMP_REG_SAT_LANE + 4 * l, value);
      if (value != 0) test_fail($sformatf("SAT_LANE%0d 0x%08h set again at the limit", l, value));
      if (lanes[l] && osc_ref.held[l] == held[l])
        test_fail($sformatf("lane %0d: no step held back at its limit, the drift did not push on", l));
      if (lanes[l] && osc_code(l) != (osc_ref.mark_of(l) > 0 ? 255 : 0))
        test_fail($sformatf("lane %0d write DQ byte code %0d at its limit", l, osc_code(l)));
    end
    if (irq) test_fail("irq high at the limit after the flags were cleared");
    $display("osc: %0d cycles at the limit, %0d register polls, %0d steps held back", cyc - start, polls,
             osc_ref.held.sum() - held.sum());
  endtask

  // tests

  task automatic osc_smoke();
    set_watchdog(250000);
    osc_setup();
    osc_max = 16;
    osc_reprogram();
    osc_enable();
    osc_wait_used(5, 200000, "constant count");
    if (osc_ref.loads != osc_pairs())
      test_fail($sformatf("%0d filter loads, expected one per channel and rank", osc_ref.loads));
    if (osc_ref.steps_total != 0) test_fail("the reference predicts a delta on a constant count");
    for (int l = 0; l < meas_lanes(); l++)
      if (osc_code(l) != 64) test_fail($sformatf("lane %0d write DQ byte code %0d at the PHY, expected 64", l,
                                                 osc_code(l)));
    meas_wait_reg(`FMP_REG_STATUS, `FMP_STATUS_OSC_INTERVAL_MASK, 32'(osc_ref.exponent) << `FMP_STATUS_OSC_INTERVAL_LSB,
                  2000, "STATUS.OSC_INTERVAL at the reference exponent");
    osc_finish('0);
  endtask

  task automatic osc_predict();
    int coefs[4] = '{'h1000, 'h2000, 'h4000, 'h8000};
    int marks[3] = '{16, 32, 64};
    int cycles;
    cycles = meas_plusarg_cycles(240000);
    set_watchdog(cycles + 150000);
    osc_setup();
    osc_coef = coefs[$urandom_range(3, 0)];
    osc_hysteresis = $urandom_range(3, 1);
    osc_rate_mark = marks[$urandom_range(2, 0)];
    osc_min = 11;
    osc_max = 14;
    osc_reprogram();
    phy.osc_sigma = real'($urandom_range(40, 0)) / 10.0;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = 20.0 + real'($urandom_range(400, 0)) / 10.0;
        phy.osc_delay_ramp[c][r] = ($urandom_range(1, 0) ? 1.0 : -1.0) * real'($urandom_range(150, 50)) / 100.0 /
            32768.0;
      end
    $display("osc: coefficient 0x%04h, hysteresis %0d, rate mark %0d, count sigma %0.1f", osc_coef, osc_hysteresis,
             osc_rate_mark, phy.osc_sigma);
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none
    wait_cycles(cycles / 2);

    // the ramps turn around halfway
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) osc_set_ramp(c, r, -phy.osc_delay_ramp[c][r]);
    wait_cycles(cycles / 2);
    disable interval_watch;
    if (osc_ref.steps_total == 0) test_fail("no delta predicted on the ramps");
    if (osc_interval_checks < 10) test_fail($sformatf("only %0d interval checks", osc_interval_checks));
    osc_finish('0);
  endtask

  task automatic osc_ramp();
    int cycles;
    real worst;
    real error;
    real worst_pair[4][2];
    int lane;
    cycles = meas_plusarg_cycles(300000);
    set_watchdog(cycles + 150000);
    osc_setup();
    osc_coef = 'h4000;
    osc_rate_mark = 16;
    osc_min = 12;
    osc_max = 16;
    osc_reprogram();
    phy.osc_sigma = 1.0;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay_ramp[c][r] = ((c + r) % 2 == 0 ? 1.0 : -1.0) * (1.0 - 0.1 * real'(c * NR + r)) / 32768.0;
        worst_pair[c][r] = 0.0;
      end
    osc_enable();
    worst = 0.0;
    for (int i = 0; i < cycles / 61; i++) begin
      wait_cycles(61);
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++) begin
          if (!osc_load_seen[c][r]) continue;
          for (int y = 0; y < 2; y++) begin
            lane = (c * NR + r) * 2 + y;
            error = real'(osc_code(lane) - osc_load_code[c][r]) -
                (phy.osc_true_delay(c, r, phy.cycle) - osc_load_delay[c][r]);
            if (error < 0.0) error = -error;
            if (error > worst_pair[c][r]) worst_pair[c][r] = error;
            if (error > worst) worst = error;
          end
        end
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        $display("osc: channel %0d rank %0d: delay moved %0.2f taps, worst error %0.2f taps", c, r,
                 phy.osc_true_delay(c, r, phy.cycle) - osc_load_delay[c][r], worst_pair[c][r]);
    $display("RESULT osc_ramp_worst_error_taps %0.2f", worst);
    if (osc_ref.steps_total == 0) test_fail("the ramp moved no code");
    if (worst > real'(osc_hysteresis + 1))
      test_fail($sformatf("write DQ byte code %0.2f taps from the delay change, bound %0d", worst,
                          osc_hysteresis + 1));
    osc_finish('0);
  endtask

  task automatic osc_noise_backoff();
    logic [31:0] status;
    longint start;
    set_watchdog(1400000);
    osc_setup();
    phy.osc_sigma = 6.0;
    osc_enable();
    fork
      begin : interval_watch
        osc_interval_watch();
      end
    join_none
    start = cyc;
    forever begin
      apb_read(`FMP_REG_STATUS, status);
      if (int'(status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W]) == osc_max) break;
      if (cyc - start > 1200000) test_fail($sformatf("interval did not back off to 2^%0d", osc_max));
      wait_cycles(4096);
    end
    $display("RESULT osc_backoff_cycles %0d", cyc - start);
    if (osc_ref.exponent != osc_max)
      test_fail($sformatf("reference exponent %0d, block %0d", osc_ref.exponent, osc_max));

    // and it stays there
    osc_wait_window_close();
    wait_cycles(600);
    apb_read(`FMP_REG_STATUS, status);
    disable interval_watch;
    if (int'(status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W]) != osc_max)
      test_fail("interval left its maximum on noise");
    if (osc_ref.steps_total != 0) $display("osc: %0d deltas from noise", osc_ref.steps_total);
    osc_finish('0);
  endtask

  task automatic osc_idle_windows();
    logic [31:0] status;
    logic [31:0] count;
    int events;
    int span;
    real rate;
    longint start;
    set_watchdog(meas_plusarg_cycles(1400000) + 800000);
    osc_setup();
    osc_max = 17;
    osc_reprogram();
    phy.osc_sigma = 4.0;
    osc_enable(1'b1);

    // both intervals at their maximum
    start = cyc;
    forever begin
      apb_read(`FMP_REG_STATUS, status);
      if (status[`FMP_STATUS_RDC_INTERVAL_LSB+:5] == 5'd17 &&
          int'(status[`FMP_STATUS_OSC_INTERVAL_LSB+:`FMP_STATUS_OSC_INTERVAL_W]) == osc_max)
        break;
      if (cyc - start > meas_plusarg_cycles(1400000))
        test_fail($sformatf("intervals did not back off: STATUS 0x%08h", status));
      wait_cycles(4096);
    end
    $display("osc: both intervals at their maximum after %0d cycles", cyc - start);
    if (osc_ref.exponent != osc_max) test_fail($sformatf("reference exponent %0d at the block's maximum",
                                                         osc_ref.exponent));

    span = 8 * 65536;
    apb_write(`FMP_REG_WIN_COUNT, 32'h0);
    events = meas_win_events;
    wait_cycles(span);
    events = meas_win_events - events;
    apb_read(`FMP_REG_WIN_COUNT, count);
    rate = real'(events) * 65536.0 / real'(span);
    $display("RESULT osc_idle_windows_per_65536 %0.2f", rate);
    $display("osc: %0d windows in %0d cycles, WIN_COUNT %0d", events, span, count);
    if (count > events + 1 || count + 1 < events)
      test_fail($sformatf("WIN_COUNT %0d against %0d windows at the ports", count, events));
    if (rate > 1.0) test_fail($sformatf("%0.2f windows per 65,536 cycles at idle", rate));
    if (osc_ref.clean_measurements < 4) test_fail("too few oscillator measurements");
    osc_finish('0);
  endtask

  task automatic osc_r13_per_channel();
    int index;
    int cycles;
    cycles = meas_plusarg_cycles(300000);
    set_watchdog(cycles + 150000);
    osc_setup();
    osc_min = 11;
    osc_max = 14;
    osc_reprogram();
    phy.osc_sigma = 1.0;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        index = c * NR + r;
        phy.osc_delay[c][r] = OSC_DELAY_BASE + 3.0 * real'(index);
        phy.osc_delay_ramp[c][r] = real'(index % 3 - (NC * NR > 1 ? 1 : -1)) * (1.0 + 0.25 * real'(index)) / 32768.0;
      end
    osc_enable();
    wait_cycles(cycles);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        if (phy.osc_delay_ramp[c][r] == 0.0 && osc_ref.delta_count[c][r] != 0)
          test_fail($sformatf("channel %0d rank %0d: deltas without drift", c, r));
        if (phy.osc_delay_ramp[c][r] > 0.0 && osc_ref.step_sum[c][r] <= 0)
          test_fail($sformatf("channel %0d rank %0d: no upward steps on a rising delay", c, r));
        if (phy.osc_delay_ramp[c][r] < 0.0 && osc_ref.step_sum[c][r] >= 0)
          test_fail($sformatf("channel %0d rank %0d: no downward steps on a falling delay", c, r));
      end
    osc_finish('0);
  endtask

  // a low-power entry after every window that leaves a run in flight
  task automatic osc_lp_after_runs();
    bit in_flight;
    forever begin
      osc_wait_window_close();
      for (int attempt = 0; attempt < 8; attempt++) begin
        in_flight = 1'b0;
        for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) if (osc_ref.started[c][r]) in_flight = 1'b1;
        if (!in_flight || osc_ref.tainted[0][0]) break;
        wait_cycles(2);
        ctrl.lp_request(1'b1, 1'b1, 4'd0, 40);
        wait_cycles(20);
      end
    end
  endtask

  task automatic osc_r11_lp_starve();
    int cycles;
    cycles = meas_plusarg_cycles(300000);
    set_watchdog(cycles + 150000);
    osc_setup();
    osc_min = 11;
    osc_max = 13;
    osc_reprogram();
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 32768.0;
    osc_enable();
    fork
      begin : lp_driver
        osc_lp_after_runs();
      end
    join_none
    wait_cycles(cycles);
    disable lp_driver;
    $display("osc: %0d low-power requests, %0d acknowledged", ctrl.lp_requests, ctrl.lp_acked);
    if (osc_lp_entries < 4) test_fail($sformatf("only %0d low-power residencies acknowledged", osc_lp_entries));
    if (osc_ref.runs_interrupted == 0 || phy.osc_interrupts == 0) test_fail("no oscillator run was interrupted");
    if (osc_ref.steps_total == 0) test_fail("no delta on the ramp");
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++)
        if (osc_ref.used[c][r] < 6)
          test_fail($sformatf("channel %0d rank %0d: %0d counts used, measurements starve", c, r, osc_ref.used[c][r]));
    osc_finish('0);
  endtask

  // a retrained write DQ byte delay: the filter reloads on the new delay and sends nothing for it
  task automatic osc_reload_step(int fsp, int lane, int group, string what);
    logic [71:0] word;
    int loads_earlier;
    int code;
    osc_wait_window_close();
    osc_wait_quiet();
    loads_earlier = osc_ref.load_count[0][0];
    phy.osc_delay[0][0] += 6.0;
    word = upd_ref.pending[meas_fsp][lane][group];
    if (group == `FMP_GROUP_BYTE) begin
      code = int'(word[8*`FMP_BYTE_WDQ+:8]) + 6;
      word[8*`FMP_BYTE_WDQ+:8] = code[7:0];
    end
    code_write(fsp[1:0], lane[3:0], group[1:0], word);
    osc_wait_used(3, 200000, what);
    if (osc_ref.load_count[0][0] != loads_earlier + 1)
      test_fail($sformatf("%s: %0d reloads of channel 0 rank 0, expected one", what,
                          osc_ref.load_count[0][0] - loads_earlier));
  endtask

  task automatic osc_case5_reload();
    int other;
    set_watchdog(500000);
    osc_setup();
    osc_min = 11;
    osc_max = 12;
    osc_reprogram();
    osc_enable();
    osc_wait_used(3, 100000, "first counts");

    // current set point, another one, then the WR group
    osc_reload_step(meas_fsp, 0, `FMP_GROUP_BYTE, "BYTE write to the current set point");
    other = (meas_fsp + 1) % NF;
    osc_reload_step(other, 1, `FMP_GROUP_BYTE, "BYTE write to another set point");
    osc_reload_step(meas_fsp, 1, `FMP_GROUP_WR, "WR write to the current set point");
    if (osc_ref.delta_count[0][0] != 0)
      test_fail($sformatf("the reference predicts %0d deltas after reloads", osc_ref.delta_count[0][0]));
    osc_finish('0);
  endtask

  // frequency changes right after a window that left runs in flight, alternating between two set points
  task automatic osc_freq_mid_run();
    logic [31:0] value;
    logic [31:0] status;
    int other;
    int target;
    int fell;
    set_watchdog(500000);
    osc_setup();
    osc_min = 11;
    osc_max = 13;

    // a long run, so that the change falls inside it after the deltas of the window have landed
    osc_run = 192;
    osc_reprogram();
    other = (meas_fsp + 1) % NF;
    for (int l = 0; l < meas_lanes(); l++)
      for (int g = 0; g < 3; g++) code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[meas_fsp][l][g]);
    value = '0;
    value[2*5+:2] = meas_fsp[1:0];
    value[2*6+:2] = other[1:0];
    apb_write(`FMP_REG_FREQ_MAP, value);
    apb_write(`FMP_REG_FREQ_VALID, (32'h1 << 5) | (32'h1 << 6));
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 8192.0;
    osc_enable();
    osc_wait_used(3, 100000, "first counts");

    for (int n = 0; n < 4; n++) begin
      target = n % 2 == 0 ? other : meas_fsp;
      // late enough for the window's deltas to have landed, well before the runs are read back
      osc_wait_window_close();
      wait_cycles(100);
      upd_ref.pending_switch = target;
      fork
        ctrl.freq_change(target == meas_fsp ? 5 : 6, 40);
      join_none
      fell = 0;
      for (int i = 0; i < 200 && !fell; i++) begin
        @(posedge clk);
        if (!dfi_init_complete) fell = 1;
      end
      if (!fell) test_fail("dfi_init_complete did not fall on dfi_init_start");
      while (!dfi_init_complete || dfi_init_start) @(posedge clk);
      apb_read(`FMP_REG_STATUS, status);
      if (int'(status[`FMP_STATUS_CUR_FSP_LSB+:2]) != target)
        test_fail($sformatf("current set point %0d after the change to %0d", status[`FMP_STATUS_CUR_FSP_LSB+:2],
                            target));
      osc_wait_used(2, 100000, "after the frequency change");
    end
    if (osc_freq_entries < 4) test_fail("frequency changes not seen");
    if (osc_ref.runs_interrupted == 0 || phy.osc_interrupts == 0) test_fail("no oscillator run was interrupted");
    osc_finish('0);
  endtask

  // a start and read-back in one window needs both ranks' sequences and one run time, not one run per rank
  task automatic osc_start_budget();
    set_watchdog(200000);
    osc_setup();
    osc_run = 400;
    osc_reprogram();
    osc_enable();
    osc_wait_used(3, 100000, "run time of 400 cycles in a window of 512");
    osc_finish('0);
  endtask

  task automatic osc_lost_count();
    int failed;
    set_watchdog(400000);
    osc_setup();
    osc_min = 11;
    osc_max = 13;
    osc_reprogram();
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 8192.0;
    osc_enable();
    osc_wait_used(3, 100000, "first counts");
    for (int kind = 0; kind < 2; kind++) begin
      osc_wait_window_close();
      failed = osc_ref.failed_measurements;
      if (kind == 0) phy.osc_drop_next[0] = 1;
      else phy.osc_late_next[NC-1] = 1;
      while (osc_ref.failed_measurements == failed) wait_cycles(32);
      meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RD_RETURN, 32'h1 << `FMP_ERR_RD_RETURN, 2000,
                    "ERR_STATUS.RD_RETURN");
      apb_write(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_RD_RETURN);
      osc_wait_used(3, 100000, kind == 0 ? "after a lost count" : "after a late count");
    end
    if (osc_ref.steps_total == 0) test_fail("no delta on the ramp");
    osc_finish(32'h1 << `FMP_ERR_RD_RETURN);
  endtask

  // a frequency change to a set point of FREQ_MAP entries 5 and 6, once the last window's deltas have landed
  task automatic osc_switch_to(int target);
    int fell;
    osc_wait_window_close();
    wait_cycles(100);
    upd_ref.pending_switch = target;
    fork
      ctrl.freq_change(target == meas_fsp ? 5 : 6, 40);
    join_none
    fell = 0;
    for (int i = 0; i < 200 && !fell; i++) begin
      @(posedge clk);
      if (!dfi_init_complete) fell = 1;
    end
    if (!fell) test_fail("dfi_init_complete did not fall on dfi_init_start");
    while (!dfi_init_complete || dfi_init_start) @(posedge clk);
  endtask

  task automatic osc_saturation();
    logic [71:0] word;
    logic [31:0] sat;
    logic [31:0] value;
    logic [15:0] lanes;
    int low_pair;
    int other;
    int previous[16];
    int clamps[16];
    int code;
    set_watchdog(900000);
    osc_setup();
    osc_min = 11;
    osc_max = 12;
    osc_reprogram();

    // channel 0 rank 0 starts near 255; the last pair, if it is another one, near 0
    low_pair = osc_pairs() - 1;
    lanes = 16'h0003;
    if (low_pair > 0) lanes |= 16'h0003 << (2 * low_pair);
    for (int l = 0; l < meas_lanes(); l++) begin
      word = upd_ref.pending[meas_fsp][l][`FMP_GROUP_BYTE];
      if (l / 2 == 0) word[8*`FMP_BYTE_WDQ+:8] = 8'd250;
      else if (l / 2 == low_pair) word[8*`FMP_BYTE_WDQ+:8] = 8'd5;
      code_write(meas_fsp[1:0], l[3:0], `FMP_GROUP_BYTE, word);
    end
    wait_served(20000, "byte codes");

    // the same codes in a second set point
    other = (meas_fsp + 1) % NF;
    for (int l = 0; l < meas_lanes(); l++)
      for (int g = 0; g < 3; g++) code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[meas_fsp][l][g]);
    value = '0;
    value[2*5+:2] = meas_fsp[1:0];
    value[2*6+:2] = other[1:0];
    apb_write(`FMP_REG_FREQ_MAP, value);
    apb_write(`FMP_REG_FREQ_VALID, (32'h1 << 5) | (32'h1 << 6));

    for (int l = 0; l < meas_lanes(); l++) previous[l] = osc_code(l);
    // the falling delay starts high enough to stay well above zero until the turn
    phy.osc_delay_ramp[0][0] = 1.0 / 4096.0;
    if (low_pair > 0) begin
      phy.osc_delay[low_pair / NR][low_pair % NR] = 100.0;
      phy.osc_delay_ramp[low_pair / NR][low_pair % NR] = -1.0 / 4096.0;
    end
    osc_enable();
    fork
      begin : wrap_watch
        forever begin
          @(posedge clk);
          for (int l = 0; l < meas_lanes(); l++) begin
            code = osc_code(l);
            if (code - previous[l] > 100 || previous[l] - code > 100)
              test_fail($sformatf("lane %0d write DQ byte code jumped from %0d to %0d", l, previous[l], code));
            previous[l] = code;
          end
        end
      end
    join_none

    // drift past both ends, held there, then back
    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_SATURATION, 32'h1 << `FMP_ERR_SATURATION, 300000,
                  "ERR_STATUS.SATURATION");
    osc_limit_hold(lanes, 30000);

    // away and back: the marks are cleared, so every marked lane costs one more clamped step
    osc_switch_to(other);
    osc_wait_used(2, 100000, "in the other set point");
    osc_switch_to(meas_fsp);
    clamps = osc_sat_predicted;
    osc_limit_hold(lanes, 10000);
    for (int l = 0; l < meas_lanes(); l++)
      if (lanes[l] && osc_sat_predicted[l] != clamps[l] + 1)
        test_fail($sformatf("lane %0d: %0d clamps predicted after the set point came back, expected one", l,
                            osc_sat_predicted[l] - clamps[l]));

    // lane 0 written six taps back: the reload clears the marks of its pair, which step up and clamp once more
    osc_wait_window_close();
    osc_wait_quiet();
    word = upd_ref.pending[meas_fsp][0][`FMP_GROUP_BYTE];
    word[8*`FMP_BYTE_WDQ+:8] = 8'd249;
    code_write(meas_fsp[1:0], 4'd0, `FMP_GROUP_BYTE, word);
    clamps = osc_sat_predicted;
    osc_limit_hold(16'h0003, 10000);
    for (int l = 0; l < 2; l++)
      if (osc_sat_predicted[l] != clamps[l] + 1)
        test_fail($sformatf("lane %0d: %0d clamps predicted after the reload, expected one", l,
                            osc_sat_predicted[l] - clamps[l]));

    osc_set_ramp(0, 0, -1.0 / 4096.0);
    if (low_pair > 0) osc_set_ramp(low_pair / NR, low_pair % NR, 1.0 / 4096.0);
    wait_cycles(200000);
    disable wrap_watch;

    for (int l = 0; l < meas_lanes(); l++) begin
      apb_read(`FMP_REG_SAT_LANE + 4 * l, sat);
      if (sat[OSC_SAT_BIT] != (osc_sat_predicted[l] > osc_sat_cleared[l]))
        test_fail($sformatf("SAT_LANE%0d 0x%08h, %0d clamps predicted since it was cleared", l, sat,
                            osc_sat_predicted[l] - osc_sat_cleared[l]));
      if ((sat & ~(32'h1 << OSC_SAT_BIT)) != 0) test_fail($sformatf("SAT_LANE%0d 0x%08h flags another code", l, sat));
      if (!lanes[l]) continue;
      if (osc_sat_predicted[l] == 0) test_fail($sformatf("no clamp predicted on lane %0d", l));
      if (osc_ref.mark_of(l) != 0) test_fail($sformatf("the reference keeps lane %0d marked after the turn", l));
      code = osc_code(l);
      if (code == 0 || code == 255)
        test_fail($sformatf("lane %0d write DQ byte code %0d did not come back from the limit", l, code));
    end
    $display("osc: %0d marks set, %0d released, codes after the turn %0d and %0d, delays %0.1f and %0.1f taps",
             osc_ref.marks_set, osc_ref.marks_released, osc_code(0), osc_code(2 * low_pair),
             phy.osc_true_delay(0, 0, phy.cycle), phy.osc_true_delay(low_pair / NR, low_pair % NR, phy.cycle));
    osc_finish(32'h1 << `FMP_ERR_SATURATION);
  endtask

  task automatic osc_zero_count();
    int zeros;
    set_watchdog(400000);
    osc_setup();
    osc_min = 11;
    osc_max = 13;
    osc_reprogram();
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 8192.0;
    osc_enable();
    osc_wait_used(3, 100000, "first counts");

    // one channel and rank, then all of them
    for (int phase = 0; phase < 2; phase++) begin
      osc_wait_window_close();
      zeros = osc_ref.zero_counts;
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++) if (phase == 1 || c * NR + r == osc_pairs() - 1) phy.osc_zero_next[c][r] = 1;
      while (osc_ref.zero_counts == zeros) wait_cycles(32);
      osc_wait_used(3, 100000, "after a zero count");
    end
    if (osc_ref.zero_counts != osc_pairs() + 1)
      test_fail($sformatf("%0d zero counts, expected %0d", osc_ref.zero_counts, osc_pairs() + 1));
    if (osc_ref.steps_total == 0) test_fail("no delta on the ramp");
    osc_finish('0);
  endtask

  // training that writes WR or BYTE reloads the filters of its channels and ranks
  bit otr_window_done = 1'b0;
  bit otr_reload[4][2];
  int otr_code_errors = 0;

  // the true delay steps as the window opens, and the restore reaches both references as it closes
  task automatic otr_window_watch(real step);
    int channel;
    int rank;
    while (!(dfi_phymstr_req && dfi_phymstr_ack)) @(posedge clk);
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay[c][r] += step;
    while (dfi_phymstr_req) @(posedge clk);
    for (int l = 0; l < NL; l++)
      if (phy.code_rf[l][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8] !== train_phy_before[l][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8]) begin
        otr_code_errors++;
        $display("osc: lane %0d write DQ byte code %0d at the PHY after the restore, %0d before the program", l,
                 phy.code_rf[l][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8],
                 train_phy_before[l][`FMP_GROUP_BYTE][8*`FMP_BYTE_WDQ+:8]);
      end
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++)
        if (train_ref.taking[l] && train_ref.result_written[l][g]) begin
          train_pending[train_fsp][l][g] = train_ref.word_after(l, g);
          upd_ref.trained_word(train_fsp, l, g, train_pending[train_fsp][l][g], cyc);
        end
    upd_ref_paused = 1'b0;
    for (int c = 0; c < 4; c++) for (int r = 0; r < 2; r++) otr_reload[c][r] = 1'b0;
    for (int l = 0; l < NL; l++)
      if (train_ref.taking[l] && (train_ref.result_written[l][`FMP_GROUP_WR] ||
                                  train_ref.result_written[l][`FMP_GROUP_BYTE])) begin
        channel = train_channel_of(l);
        rank = train_rank_of(l);
        otr_reload[channel][rank] = 1'b1;
        osc_ref.invalidate(channel, rank);
      end
    otr_window_done = 1'b1;
  endtask

  // deltas of the last measurement landed and no window open
  task automatic otr_settle();
    osc_wait_used(4, 200000, "settling");
    osc_wait_window_close();
    wait_served(20000, "settling");
    osc_wait_quiet();
  endtask

  task automatic otr_program(int prog, logic [15:0] lanes, real step);
    int loads[4][2];
    int deltas[4][2];
    int cost;
    string what;
    what = $sformatf("program %0d", prog);
    otr_settle();
    otr_window_done = 1'b0;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) train_pending[train_fsp][l][g] = upd_ref.pending[train_fsp][l][g];
    train_program_ranges(prog);
    train_prepare(prog, lanes);
    cost = train_ref.cost();

    // room for the program and less than an oscillator measurement, which would otherwise follow it in the window
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 32);
    meas_commit();
    train_ref.run();
    if (train_ref.train_err != 0) test_fail($sformatf("%s: the reference fails lanes 0x%04h", what, train_ref.train_err));
    loads = osc_ref.load_count;
    deltas = osc_ref.delta_count;
    fork
      otr_window_watch(step);
    join_none
    train_start(prog, lanes);
    train_wait_end(4 * cost + 40000);
    while (!otr_window_done) @(posedge clk);
    train_check_events(1'b0);
    train_check_results('0);
    if (otr_code_errors > 0) test_fail($sformatf("%s: write DQ byte codes moved by the program", what));
    osc_wait_used(4, 200000, what);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        $display("osc: %s, channel %0d rank %0d: reload %0d, %0d loads and %0d deltas since the program", what, c, r,
                 otr_reload[c][r], osc_ref.load_count[c][r] - loads[c][r], osc_ref.delta_count[c][r] - deltas[c][r]);
        if (osc_ref.load_count[c][r] - loads[c][r] != int'(otr_reload[c][r]))
          test_fail($sformatf("%s: channel %0d rank %0d loaded %0d times", what, c, r,
                              osc_ref.load_count[c][r] - loads[c][r]));
        if (otr_reload[c][r] && osc_ref.delta_count[c][r] != deltas[c][r])
          test_fail($sformatf("%s: the reference sends a delta after a reload", what));
        if (!otr_reload[c][r] && osc_ref.delta_count[c][r] == deltas[c][r])
          test_fail($sformatf("%s: no delta on a delay step without a reload", what));
      end
  endtask

  task automatic osc_train_reload();
    logic [15:0] subset;
    set_watchdog(900000);
    train_setup(1'b0);
    train_step = train_plusarg("TRAIN_STEP", 3);
    train_byte_ignore = 72'hff << (8 * `FMP_BYTE_WDQ);

    // the oscillator settings as osc_setup makes them, on the training firmware's slots
    osc_ref = new(NC, NR);
    rdc_ref = new(NC, NR);
    osc_coef = 'h8000;
    osc_min = 11;
    osc_max = 12;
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
    osc_fsp_seen = upd_ref.current_fsp;
    osc_monitor_on = 1'b1;
    osc_enable();
    osc_wait_used(3, 100000, "first counts");

    // a drift moves every write DQ byte code away from its written value first
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = ((c + r) % 2 ? -1.0 : 1.0) / 4096.0;
    phy.osc_ramp_start = phy.cycle;
    wait_cycles(24000);
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) begin
        phy.osc_delay[c][r] = phy.osc_true_delay(c, r, phy.cycle);
        phy.osc_delay_ramp[c][r] = 0.0;
      end
    phy.osc_ramp_start = phy.cycle;
    if (osc_ref.steps_total == 0) test_fail("the drift moved no write DQ byte code");

    // deskew writes RD only, write leveling BYTE on a subset of lanes, write DQ 2D WR on all of them
    otr_program(4, 16'hffff, 6.0);
    subset = NL > 2 ? 16'h0021 : 16'h0001;
    otr_program(0, subset, -5.0);
    otr_program(3, 16'hffff, 4.0);
    otr_settle();
    train_finish();
    osc_finish('0);
  endtask

  // Oscillator need against the window. The sequences take about their declared lengths: the start
  // entry idles to the end of its length, and the read-back's return comes four cycles before the
  // end of its length, which is as late as the block takes it without an overrun.
  localparam int NEED_START_LENGTH = 6;
  localparam int NEED_READ_LATENCY = 16;
  localparam int NEED_INTERVAL = 13;

  int need_starts = 0;
  int need_reads = 0;

  always @(posedge clk) begin : need_commands
    logic [3:0] op;
    if (rst_n && m_cmd_valid[0]) begin
      op = m_cmd_data[ENC_OP_LSB+:ENC_OP_W];
      if (op == ENC_OSC_START) need_starts++;
      if (op == ENC_OSC_READ) need_reads++;
    end
  end

  task automatic need_ctrlupd_max(int cycles);
    apb_write(`FMP_REG_T_CTRLUPD, {cycles[15:0], 16'(ctrl.ctrlupd_min)});
    meas_commit();
    ctrl.ctrlupd_max = cycles;
    inv.ctrlupd_max = cycles;
  endtask

  // the measurement phyupd window of the next raise after the commit of its size; a window that
  // plays no oscillator sequence counts as refused
  task automatic need_meas_window(output bit acked, output longint ack_cycle);
    while (!(dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0])) @(posedge clk);
    ack_cycle = cyc;
    need_starts = 0;
    need_reads = 0;
    while (dfi_phyupd_req) @(posedge clk);
    acked = need_starts + need_reads != 0;
  endtask

  // one ctrlupd request; returns whether it was acknowledged
  task automatic need_request(output bit acked, output longint ack_cycle);
    int acked_before;
    acked_before = ctrl.ctrlupd_acked;
    ack_cycle = 0;
    fork
      ctrl.ctrlupd(ctrl.ctrlupd_min);
    join_none
    @(posedge clk);
    while (ctrl.ctrlupd_busy) begin
      if (dfi_ctrlupd_ack && ack_cycle == 0) ack_cycle = cyc;
      @(posedge clk);
    end
    acked = ctrl.ctrlupd_acked != acked_before;
  endtask

  // the smallest T_CTRLUPD.MAX that takes the due measurement, which must then play every sequence
  // of its need; every smaller window is refused before the first sequence
  task automatic need_scan(int need, bit open_run, bit by_phyupd, int period_end, output int fit,
                           output longint fit_cycle);
    bit acked;
    longint ack_cycle;
    int used_before[4][2];
    string kind;
    kind = by_phyupd ? "oscillator sequences in a measurement phyupd window" : "acknowledged ctrlupd";
    fit = -1;
    for (int window = need - 2; window <= need + 64 && fit < 0; window++) begin
      used_before = osc_ref.used;
      if (by_phyupd) begin
        apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, window);
        meas_commit();
        need_meas_window(acked, ack_cycle);
      end else begin
        need_ctrlupd_max(window);
        need_starts = 0;
        need_reads = 0;
        need_request(acked, ack_cycle);
      end
      wait_cycles(8);
      if (osc_trace)
        $display("trace %0d: window of %0d cycles from %0d, %0d OSC_START and %0d OSC_READ sequences", cyc, window,
                 ack_cycle, need_starts, need_reads);
      if (!acked) begin
        if (need_starts + need_reads != 0)
          test_fail($sformatf("oscillator commands in an unacknowledged ctrlupd of %0d cycles", window));
        continue;
      end
      fit = window;
      fit_cycle = ack_cycle;
      if (window < need)
        test_fail($sformatf("%s of %0d cycles for an oscillator need of %0d", kind, window, need));
      if (need_reads != NR)
        test_fail($sformatf("window of %0d cycles (%s): %0d OSC_READ and %0d OSC_START sequences, expected %0d read-backs",
                            window, open_run ? "run open" : "no run", need_reads, need_starts, NR));
      if (need_starts < NR || (open_run && need_starts != NR))
        test_fail($sformatf("window of %0d cycles (%s): %0d OSC_START sequences", window,
                            open_run ? "run open" : "no run", need_starts));
      if (ack_cycle >= period_end)
        test_fail("the measurement refused before was not taken within its interval");
      wait_cycles(256);
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++)
          if (osc_ref.used[c][r] != used_before[c][r] + 1)
            test_fail($sformatf("window of %0d cycles: channel %0d rank %0d count not used", window, c, r));
    end
    if (fit < 0) test_fail($sformatf("no window up to %0d cycles took the oscillator measurement", need + 64));
  endtask

  task automatic osc_need_fit(bit by_phyupd);
    logic [31:0] slot;
    bit acked;
    longint ack_cycle;
    longint probe;
    longint period_start;
    longint fit_cycle;
    int read_length;
    int sequences;
    int need_open;
    int need_fresh;
    int fit_open;
    int fit_fresh;
    int period;
    string kind;
    set_watchdog(200000);
    osc_setup();
    read_length = NEED_READ_LATENCY + 4;
    sequences = NR * (NEED_START_LENGTH + 3 + read_length + 3);
    need_open = sequences;
    need_fresh = sequences + osc_run;
    period = 1 << NEED_INTERVAL;
    meas_ind_write(`FMP_IND_CMDTAB, OSC_ENTRY_START,
                   {13'd0, enc_entry(enc_osc_start(), NEED_START_LENGTH - 1, 1'b1, 1'b0, 1'b0, 0, 1'b1, 1'b0, 0)});
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = OSC_ENTRY_START;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = NEED_START_LENGTH;
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_OSC_START, slot);
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = OSC_ENTRY_READ;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = 16'(read_length);
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_OSC_READ, slot);
    apb_write(`FMP_REG_READ_TIMING, (2 << `FMP_READ_TIMING_TOLERANCE_LSB) | NEED_READ_LATENCY);
    phy.read_latency = NEED_READ_LATENCY;

    // only ctrlupd windows, where the measurement age never reaches its hard age within the scans,
    // or only measurement phyupd windows, raised soon after the measurement falls due
    apb_write(`FMP_REG_MEAS_AGE_HARD, by_phyupd ? 32'd64 : 32'd8190);
    osc_min = NEED_INTERVAL;
    osc_max = NEED_INTERVAL;
    osc_reprogram();
    need_ctrlupd_max(need_fresh + 96);
    osc_enable();

    // the first measurement fixes the phase of the interval and leaves a run open
    probe = 0;
    for (int i = 0; i < 2 * period / 64 && probe == 0; i++) begin
      if (by_phyupd) need_meas_window(acked, ack_cycle);
      else need_request(acked, ack_cycle);
      if (acked) probe = ack_cycle;
      else if (!by_phyupd) wait_cycles(48);
    end
    if (probe == 0) test_fail("no oscillator measurement in a large ctrlupd window");
    wait_cycles(256);

    // Steady state: the run has long ended, so none of it is left to wait. The test asks for a
    // ctrlupd only once the measurement is due again, and a measurement phyupd comes by itself.
    period_start = probe + period;
    if (by_phyupd) begin
      apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, need_open - 2);
      meas_commit();
    end
    while (!by_phyupd && cyc < period_start + 64) @(posedge clk);
    need_scan(need_open, 1'b1, by_phyupd, period_start + period - 64, fit_open, fit_cycle);

    // a residency discards the run that measurement started
    wait_cycles(64);
    ctrl.lp_request(1'b1, 1'b1, 4'd0, 40);
    while (ctrl.lp_busy || dfi_lp_ctrl_ack || dfi_lp_data_ack) @(posedge clk);
    period_start += period;
    if (by_phyupd) begin
      apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_meas_type, need_fresh - 2);
      meas_commit();
    end
    while (!by_phyupd && cyc < period_start + 64) @(posedge clk);
    need_scan(need_fresh, 1'b0, by_phyupd, period_start + period - 64, fit_fresh, fit_cycle);

    kind = by_phyupd ? "phyupd" : "ctrlupd";
    $display("osc: need %0d with a run open fits a %s window of %0d cycles, need %0d with no run one of %0d", need_open,
             kind, fit_open, need_fresh, fit_fresh);
    $display("RESULT osc_need_%s_overhead %0d", kind, fit_open - need_open);
    if (fit_fresh - need_fresh != fit_open - need_open)
      test_fail($sformatf("window beyond the need %0d cycles with a run open, %0d with none", fit_open - need_open,
                          fit_fresh - need_fresh));
    osc_finish('0);
  endtask

  // A step for a lane whose BYTE word is not valid is dropped as stale: no beat for it and
  // ERR_STATUS.DELTA_STALE, while the other lane of the channel and rank takes the same step.
  task automatic osc_stale_step();
    logic [31:0] status;
    int code_before;
    set_watchdog(300000);
    meas_skip_byte = 1;
    osc_setup();
    meas_skip_byte = -1;
    osc_min = 11;
    osc_max = 12;
    osc_reprogram();
    osc_enable();
    osc_wait_used(2, 100000, "first counts");
    apb_read(`FMP_REG_ERR_STATUS, status);
    if (status[`FMP_ERR_DELTA_STALE]) test_fail("ERR_STATUS.DELTA_STALE set before any step");
    code_before = osc_code(0);
    osc_set_ramp(0, 0, 0.0);
    phy.osc_delay[0][0] += 6.0;
    for (int i = 0; i < 2000 && osc_ref.drops == 0; i++) wait_cycles(64);
    if (osc_ref.drops == 0) test_fail("no step predicted for the lane without a BYTE word");
    meas_wait_reg(`FMP_REG_ERR_STATUS, 32'h1 << `FMP_ERR_DELTA_STALE, 32'h1 << `FMP_ERR_DELTA_STALE, 2000,
                  "ERR_STATUS.DELTA_STALE");
    wait_served(20000, "the step of the lane with a BYTE word");
    $display("osc: %0d steps, %0d dropped as stale, lane 0 write DQ byte code %0d to %0d", osc_ref.steps_total,
             osc_ref.drops, code_before, osc_code(0));
    if (osc_code(0) == code_before) test_fail("lane 0 did not take the step");
    osc_finish(32'h1 << `FMP_ERR_DELTA_STALE);
  endtask

  // A frequency change requested right after a read-back, while the tracker still computes: the
  // change waits for the deltas, which land in the old set point's pending copy and are not stale.
  // The old set point's stream carries them once it is current again.
  task automatic osc_freq_after_read();
    logic [31:0] value;
    int other;
    int target;
    int steps;
    set_watchdog(500000);
    osc_setup();
    osc_min = 11;
    osc_max = 12;
    osc_reprogram();
    other = (meas_fsp + 1) % NF;
    for (int l = 0; l < meas_lanes(); l++)
      for (int g = 0; g < 3; g++) code_write(other[1:0], l[3:0], g[1:0], upd_ref.pending[meas_fsp][l][g]);
    value = '0;
    value[2*5+:2] = meas_fsp[1:0];
    value[2*6+:2] = other[1:0];
    apb_write(`FMP_REG_FREQ_MAP, value);
    apb_write(`FMP_REG_FREQ_VALID, (32'h1 << 5) | (32'h1 << 6));
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 4096.0;
    osc_enable();
    osc_wait_used(2, 100000, "first counts");
    for (int n = 0; n < 4; n++) begin
      target = n % 2 == 0 ? other : meas_fsp;

      // the change follows the window at once, and the handshake's end is all it waits for
      do begin
        steps = osc_ref.steps_total;
        osc_wait_window_close();
      end while (osc_ref.steps_total == steps);
      osc_wait_quiet();
      $display("osc: change to set point %0d at cycle %0d, %0d cycles after a read-back window with %0d steps", target,
               cyc, cyc - osc_last_close, osc_ref.steps_total - steps);
      upd_ref.pending_switch = target;
      ctrl.freq_change(target == meas_fsp ? 5 : 6, 40);
      apb_read(`FMP_REG_STATUS, value);
      if (int'(value[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W]) != target)
        test_fail($sformatf("current set point %0d after the change to %0d", value[`FMP_STATUS_CUR_FSP_LSB+:2], target));
      apb_read(`FMP_REG_ERR_STATUS, value);
      if (value[`FMP_ERR_DELTA_STALE]) test_fail("ERR_STATUS.DELTA_STALE after the change: a delivered delta was dropped");
      osc_wait_used(2, 100000, "after the change");
    end
    osc_finish('0);
  endtask

  task automatic run_osc_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "osc_smoke": osc_smoke();
      "osc_predict": osc_predict();
      "osc_ramp": osc_ramp();
      "osc_noise_backoff": osc_noise_backoff();
      "osc_idle_windows": osc_idle_windows();
      "osc_r13_per_channel": osc_r13_per_channel();
      "osc_r11_lp_starve": osc_r11_lp_starve();
      "osc_case5_reload": osc_case5_reload();
      "osc_freq_mid_run": osc_freq_mid_run();
      "osc_lost_count": osc_lost_count();
      "osc_saturation": osc_saturation();
      "osc_zero_count": osc_zero_count();
      "osc_start_budget": osc_start_budget();
      "osc_train_reload": osc_train_reload();
      "osc_need_fit": osc_need_fit(1'b0);
      "osc_need_fit_phyupd": osc_need_fit(1'b1);
      "osc_stale_step": osc_stale_step();
      "osc_freq_after_read": osc_freq_after_read();
      default: found = 1'b0;
    endcase
  endtask
