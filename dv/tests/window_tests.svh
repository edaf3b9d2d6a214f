  // the unit rule of the code-bus stream: a unit is started only with its beats plus the drain and the
  // release margin left in the window's budget, the last unit of a full batch included
  localparam int WINDOW_UNIT_MARGIN = 8;
  localparam int WINDOW_LAST_UNIT_MARGIN = 8;
  localparam int WINDOW_LANE_BEATS = 3;
  localparam int WINDOW_CA_BEATS = 1;
  // lead of the first beat after the acknowledge, used only to place the sweeps around the boundary
  localparam int WINDOW_NOMINAL_LEAD = 5;

  // landing span of an APB code write, and the lag of a raise condition after the ages
  localparam int WINDOW_LAND_SLACK = 20;
  localparam int WINDOW_RAISE_LAG = 8;

  bit window_trace = $test$plusargs("WINDOW_TRACE");

  // code windows at the ports: a phyupd of the code type from its acknowledge to the request falling,
  // or an acknowledged ctrlupd from its acknowledge to the acknowledge falling
  bit wcode_active = 1'b0;
  int wcode_kind;
  longint wcode_request;
  longint wcode_ack;
  longint wcode_close;
  int wcode_limit;
  longint wcode_beat_cycle[$];
  int wcode_beat_unit[$];
  int wcode_opened = 0;
  int wcode_closed = 0;
  longint wcode_phyupd_rise = 0;
  longint wcode_ctrlupd_rise = 0;
  logic wcode_phyupd_prev = 1'b0;
  logic wcode_ctrlupd_prev = 1'b0;
  logic wcode_ctrlupd_ack_prev = 1'b0;

  always @(posedge clk) begin : window_code_monitor
    if (!rst_n) begin
      wcode_active = 1'b0;
      wcode_phyupd_prev <= 1'b0;
      wcode_ctrlupd_prev <= 1'b0;
      wcode_ctrlupd_ack_prev <= 1'b0;
    end else begin
      if (dfi_phyupd_req && !wcode_phyupd_prev) wcode_phyupd_rise = cyc;
      if (dfi_ctrlupd_req && !wcode_ctrlupd_prev) wcode_ctrlupd_rise = cyc;

      if (wcode_active && (wcode_kind == WIN_PHYUPD ? !dfi_phyupd_req : !dfi_ctrlupd_ack)) begin
        wcode_close = cyc;
        wcode_active = 1'b0;
        wcode_closed++;
      end else if (!wcode_active && dfi_init_complete &&
                   ((dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_code_type[1:0]) ||
                    (dfi_ctrlupd_ack && !wcode_ctrlupd_ack_prev))) begin
        wcode_active = 1'b1;
        wcode_opened++;
        wcode_ack = cyc;
        wcode_beat_cycle.delete();
        wcode_beat_unit.delete();
        if (dfi_phyupd_req && dfi_phyupd_ack) begin
          wcode_kind = WIN_PHYUPD;
          wcode_request = wcode_phyupd_rise;
          wcode_limit = cfg_type_window[cfg_code_type];
        end else begin
          wcode_kind = WIN_CTRLUPD;
          wcode_request = wcode_ctrlupd_rise;
          wcode_limit = cfg_ctrlupd_max;
        end
      end

      if (wcode_active && m_code_valid) begin
        wcode_beat_cycle.push_back(cyc);
        wcode_beat_unit.push_back(m_code_group == `FMP_GROUP_CA ? NL + int'(m_code_channel) :
                                  (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte));
      end

      wcode_phyupd_prev <= dfi_phyupd_req;
      wcode_ctrlupd_prev <= dfi_ctrlupd_req;
      wcode_ctrlupd_ack_prev <= dfi_ctrlupd_ack;
    end
  end

  // remaining budget of the window in a cycle: from the acknowledge to the latest fall of a phyupd
  // request, or up to cycle T_CTRLUPD.MAX of a ctrlupd request
  function automatic int window_budget_at(longint cycle);
    if (wcode_kind == WIN_PHYUPD) return wcode_limit - int'(cycle - wcode_ack);
    return wcode_limit - int'(cycle - wcode_request + 1);
  endfunction

  // Units that the rule lets a window send from a budget at its first beat, one beat per cycle in
  // stream order. The CA count is known only when every lane fits, because the specification does
  // not say whether the stream passes over a lane that does not fit.
  function automatic void window_units_fit(int budget, int margin, int last_margin, output int lanes,
                                           output int cas, output bit ca_known);
    int left;
    left = budget;
    lanes = 0;
    cas = 0;
    while (lanes < NL && left >= WINDOW_LANE_BEATS + margin) begin
      lanes++;
      left -= WINDOW_LANE_BEATS;
    end
    ca_known = lanes == NL;
    if (ca_known)
      while (cas < NC && left >= WINDOW_CA_BEATS + (cas == NC - 1 ? last_margin : margin)) begin
        cas++;
        left -= WINDOW_CA_BEATS;
      end
  endfunction

  function automatic int window_unit_margin(int unit);
    return unit == NL + NC - 1 ? WINDOW_LAST_UNIT_MARGIN : WINDOW_UNIT_MARGIN;
  endfunction

  // units of the last closed code window, and the first unit started without its budget
  int wsent_lanes;
  int wsent_cas;
  longint wfirst_beat;
  string wrule_error;

  function automatic string window_unit_name(int unit);
    if (unit >= NL) return $sformatf("CA word %0d", unit - NL);
    return $sformatf("lane %0d", unit);
  endfunction

  function automatic void window_code_units();
    int unit;
    int previous;
    int beats;
    int budget;
    wsent_lanes = 0;
    wsent_cas = 0;
    wrule_error = "";
    wfirst_beat = wcode_beat_cycle.size() > 0 ? wcode_beat_cycle[0] : -1;
    previous = -1;
    for (int i = 0; i < wcode_beat_cycle.size(); i++) begin
      unit = wcode_beat_unit[i];
      if (unit != previous || unit >= NL) begin
        beats = unit >= NL ? WINDOW_CA_BEATS : WINDOW_LANE_BEATS;
        budget = window_budget_at(wcode_beat_cycle[i]);
        if (budget < beats + window_unit_margin(unit) && wrule_error == "")
          wrule_error = $sformatf("%s started in cycle a+%0d with a budget of %0d, below its %0d beats plus %0d",
                                  window_unit_name(unit), wcode_beat_cycle[i] - wcode_ack, budget, beats,
                                  window_unit_margin(unit));
        if (unit >= NL) wsent_cas++;
        else wsent_lanes++;
      end
      previous = unit;
    end
  endfunction

  function automatic string window_beat_list();
    string text;
    int previous;
    text = "";
    previous = -1;
    for (int i = 0; i < wcode_beat_cycle.size(); i++) begin
      if (wcode_beat_unit[i] >= NL || wcode_beat_unit[i] != previous)
        text = {text, $sformatf(" %s@a+%0d", wcode_beat_unit[i] >= NL ? $sformatf("ca%0d", wcode_beat_unit[i] - NL) :
                                                                     $sformatf("l%0d", wcode_beat_unit[i]),
                                wcode_beat_cycle[i] - wcode_ack)};
      previous = wcode_beat_unit[i];
    end
    return text;
  endfunction

  // every change delivered and the handshakes quiet
  task automatic window_drain(int limit, string what);
    longint start;
    start = cyc;
    while (!upd_ref.all_served() || ca_ref.any_dirty() || dfi_phyupd_req || dfi_phyupd_ack || dfi_ctrlupd_req ||
           dfi_ctrlupd_ack || dfi_phymstr_req || dfi_phymstr_ack) begin
      @(posedge clk);
      if (cyc - start > limit) test_fail($sformatf("%s: changes not delivered within %0d cycles", what, limit));
    end
  endtask

  // Every lane word and every CA word dirty before a code window opens. The lanes go first, because
  // they raise nothing below AGE_HARD. The first CA word raises a code-batch phyupd at once, which
  // the controller lets lapse, so the others land during its response time and the retry gap. The
  // window then opens on the next phyupd, acknowledged in its cycle 2, or on a ctrlupd raised in the gap.
  bit wdirty_opened;

  task automatic window_dirty_all(bit by_ctrlupd, string what);
    int opened;
    int closed;
    int withdrawn;
    longint last_write;
    longint start;
    opened = wcode_opened;
    closed = wcode_closed;
    withdrawn = ctrl.phyupd_withdrawn;
    ctrl.phyupd_mode = CTRL_NEVER;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) code_write(upd_ref.current_fsp, l, g, upd_ref.pending[upd_ref.current_fsp][l][g]);
    for (int c = 0; c < NC; c++) ca_word_write(upd_ref.current_fsp, c, ca_ref.pending[ca_ref.current_fsp][c]);
    last_write = apb_done_cycle;

    start = cyc;
    while (ctrl.phyupd_withdrawn == withdrawn || dfi_phyupd_req || dfi_phyupd_ack) begin
      @(posedge clk);
      if (cyc - start > 4 * cfg_phyupd_resp + 256)
        test_fail($sformatf("%s: the code-batch phyupd raised by the CA words was not withdrawn", what));
    end

    // a ctrlupd that the block does not take leaves the words to the next phyupd
    if (by_ctrlupd) ctrl.ctrlupd(ctrl.ctrlupd_min);
    ctrl.phyupd_fixed_delay = 1;
    ctrl.phyupd_mode = CTRL_FIXED;
    wdirty_opened = !by_ctrlupd || wcode_opened != opened;
    if (!wdirty_opened) return;

    start = cyc;
    while (wcode_closed == closed) begin
      @(posedge clk);
      if (cyc - start > 4 * cfg_retry_gap + 1024) test_fail($sformatf("%s: no code window after the retry gap", what));
    end
    if (wcode_opened != opened + 1 || wcode_closed != closed + 1)
      test_fail($sformatf("%s: a code window opened before every word was written", what));
    if (wcode_request <= last_write + WINDOW_LAND_SLACK)
      test_fail($sformatf("%s: the window's request rose %0d cycles after the last code write, which may not have landed",
                          what, wcode_request - last_write));
  endtask

  // the first code window after every word was made dirty: units sent, and its length from the
  // acknowledge to the request falling
  task automatic window_full_batch(output int lanes, output int cas, output int length);
    window_dirty_all(1'b0, "all lanes and CA words");
    window_code_units();
    lanes = wsent_lanes;
    cas = wsent_cas;
    length = int'(wcode_close - wcode_ack);
    if (wrule_error != "") test_fail(wrule_error);
  endtask

  // the block out of initialization with every lane word and CA word written and delivered
  task automatic window_code_setup();
    upd_boot();
    for (int c = 0; c < NC; c++) ca_word_write(upd_ref.current_fsp, c, random_word());
    ctrl.phyupd_fixed_delay = 1;
    ctrl.phyupd_mode = CTRL_FIXED;
    window_drain(20000, "setup");
  endtask

  // one sweep point: the first window's units against the rule from its own beat times
  int wpoints;
  int wpoint_errors;
  string wpoint_first_error;

  function automatic void window_point(string setting, int value);
    int lanes;
    int cas;
    bit known;
    int budget;
    string verdict;
    window_code_units();
    wpoints++;
    if (wfirst_beat < 0) begin
      wpoint_errors++;
      if (wpoint_first_error == "") wpoint_first_error = $sformatf("%s %0d: the window sent no beat", setting, value);
      $display("window: %s %0d: no beat", setting, value);
      return;
    end
    budget = window_budget_at(wfirst_beat);
    window_units_fit(budget, WINDOW_UNIT_MARGIN, WINDOW_LAST_UNIT_MARGIN, lanes, cas, known);
    verdict = "";
    if (wrule_error != "") verdict = wrule_error;
    else if (wsent_lanes != lanes)
      verdict = $sformatf("%0d lanes sent where the rule allows %0d", wsent_lanes, lanes);
    else if (known && wsent_cas != cas) verdict = $sformatf("%0d CA words sent where the rule allows %0d", wsent_cas, cas);
    $display("window: %s %0d: %s acknowledged in cycle %0d, first beat a+%0d (budget %0d), %0d lanes and %0d CA words sent, rule %0d and %0s, request or acknowledge low at a+%0d%s",
             setting, value, wcode_kind == WIN_PHYUPD ? "phyupd" : "ctrlupd", wcode_ack - wcode_request + 1,
             wfirst_beat - wcode_ack, budget, wsent_lanes, wsent_cas, lanes, known ? $sformatf("%0d", cas) : "any",
             wcode_close - wcode_ack, verdict == "" ? "" : {", ", verdict});
    if (window_trace) $display("window: beats%s", window_beat_list());
    if (verdict != "") begin
      wpoint_errors++;
      if (wpoint_first_error == "") wpoint_first_error = $sformatf("%s %0d: %s", setting, value, verdict);
    end
  endfunction

  function automatic void window_points_reset();
    wpoints = 0;
    wpoint_errors = 0;
    wpoint_first_error = "";
  endfunction

  task automatic window_points_verdict();
    $display("window: %0d sweep points, %0d against the unit rule (margin %0d, %0d for the last unit)", wpoints,
             wpoint_errors, WINDOW_UNIT_MARGIN, WINDOW_LAST_UNIT_MARGIN);
    if (wpoint_errors > 0) test_fail(wpoint_first_error);
  endtask

  task automatic window_code_finish();
    ctrl.phyupd_mode = CTRL_RANDOM;
    window_drain(20000, "end of test");
    upd_finish(20000);
    check_errors(~`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK, 0, "only the lapsed phyupds set an error");
  endtask

  // T_PHYUPD_TYPE of the code type swept across the boundary of the last CA words
  task automatic window_phyupd_budget();
    int full;
    set_watchdog(400000);
    window_code_setup();
    window_points_reset();
    full = WINDOW_NOMINAL_LEAD + WINDOW_LANE_BEATS * NL + WINDOW_CA_BEATS * NC + WINDOW_UNIT_MARGIN;
    for (int limit = larger(full - 5, `FMP_T_PHYUPD_TYPE_CYCLES_MIN); limit <= full + 3; limit++) begin
      apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_code_type, limit);
      meas_commit();
      window_dirty_all(1'b0, $sformatf("T_PHYUPD_TYPE%0d %0d", cfg_code_type, limit));
      window_point($sformatf("T_PHYUPD_TYPE%0d", cfg_code_type), limit);
      window_drain(20000, "sweep point");
    end
    window_points_verdict();
    window_code_finish();
  endtask

  // T_CTRLUPD.MAX swept in the same way, from the cycle of the first beat in a wide window
  task automatic window_ctrlupd_budget();
    int full;
    int first_beat;
    set_watchdog(400000);
    window_code_setup();
    window_points_reset();
    ctrl.ctrlupd_extra_max = 0;
    first_beat = -1;
    for (int point = 0; point < 9; point++) begin
      int limit;
      if (point == 0) begin
        limit = `FMP_T_CTRLUPD_MAX_RESET;
      end else begin
        full = first_beat + WINDOW_LANE_BEATS * NL + WINDOW_CA_BEATS * NC + WINDOW_UNIT_MARGIN;
        limit = larger(full - 5 + point, `FMP_T_CTRLUPD_MAX_MIN);
      end
      apb_write(`FMP_REG_T_CTRLUPD, {limit[15:0], 16'(ctrl.ctrlupd_min)});
      meas_commit();
      ctrl.ctrlupd_max = limit;
      inv.ctrlupd_max = limit;
      window_dirty_all(1'b1, $sformatf("T_CTRLUPD.MAX %0d", limit));
      if (wdirty_opened) begin
        window_point("T_CTRLUPD.MAX", limit);
        if (point == 0) first_beat = int'(wfirst_beat - wcode_request + 1);
      end else begin
        $display("window: T_CTRLUPD.MAX %0d: not acknowledged", limit);
        if (point == 0) test_fail("a ctrlupd with every word dirty was not acknowledged in a window of T_CTRLUPD.MAX");
      end
      window_drain(20000, "sweep point");
    end
    if (wpoints < 7) test_fail($sformatf("only %0d of the ctrlupd sweep points were acknowledged", wpoints));
    window_points_verdict();
    window_code_finish();
  endtask

  // Raise limits from the active copies, loaded in the commit cycle that the ports give: the first
  // cycle after a COMMIT write in which the owner is NONE and no PHY request is raised. No sequence,
  // read tag, stream or oscillator work is left over at a commit in these tests, so nothing else
  // holds it back.
  bit wlim_on = 1'b0;
  bit wlim_retrain = 1'b0;
  int wlim_age_hard;
  int wlim_phyupd_resp;
  int wlim_type[4];
  int wlim_retry_gap;
  int wlim_meas_type;
  int wlim_code_type;
  int wlim_phymstr_resp;
  bit wlim_commit_pending = 1'b0;
  longint wlim_commit_write = -1;
  longint wlim_commit_cycle = -1;
  int wlim_commits = 0;
  logic wlim_quiet_prev = 1'b0;
  logic wlim_phyupd_prev = 1'b0;
  logic wlim_meas_prev = 1'b0;
  logic wlim_phymstr_prev = 1'b0;
  int wlim_meas_raises = 0;
  int wlim_meas_falls = 0;
  int wlim_retrain_raises = 0;
  longint wlim_last_raise = -1;
  longint wlim_last_raise_age = 0;
  int wlim_checked_after_commit = 0;
  int wlim_violations = 0;
  string wlim_first_violation = "";

  function automatic void window_limits_load();
    wlim_age_hard = cfg_age_hard;
    wlim_phyupd_resp = cfg_phyupd_resp;
    wlim_type = cfg_type_window;
    wlim_retry_gap = cfg_retry_gap;
    wlim_meas_type = cfg_meas_type;
    wlim_code_type = cfg_code_type;
    wlim_phymstr_resp = cfg_phymstr_resp;
  endfunction

  function automatic int window_meas_limit_of(int age_hard, int resp, int type_window, int retry_gap);
    int limit;
    limit = age_hard - (resp + larger(type_window, retry_gap) + 8);
    return limit < 0 ? 0 : limit;
  endfunction

  function automatic int window_retrain_limit_of(int age_hard, int phymstr_resp);
    int limit;
    limit = age_hard - phymstr_resp - 8;
    return limit < 0 ? 0 : limit;
  endfunction

  // the youngest age the oldest dirty unit can have, from the completion of its APB write
  function automatic longint window_oldest_age_low(longint now);
    longint age;
    age = larger(int'(upd_ref.oldest_unserved(now)), int'(ca_ref.oldest_unserved(now)));
    return age > 0 ? age - WINDOW_LAND_SLACK - WINDOW_RAISE_LAG : 0;
  endfunction

  function automatic void window_limit_violation(string kind, longint age, int limit, string rule);
    wlim_violations++;
    if (wlim_first_violation == "")
      wlim_first_violation = $sformatf("cycle %0d: %s raised %0s after the commit cycle %0d with a unit dirty for at least %0d cycles, limit %0d = %s",
                                       cyc, kind, wlim_commit_cycle >= 0 ? $sformatf("%0d cycles", cyc - wlim_commit_cycle) : "",
                                       wlim_commit_cycle, age, limit, rule);
    $display("window: cycle %0d: %s raised %0d cycles after the commit cycle with a unit dirty for at least %0d cycles, limit %0d",
             cyc, kind, cyc - wlim_commit_cycle, age, limit);
  endfunction

  always @(posedge clk) begin : window_limit_monitor
    bit quiet;
    longint age;
    int limit;
    if (!rst_n) begin
      wlim_commit_pending = 1'b0;
      wlim_quiet_prev <= 1'b0;
      wlim_phyupd_prev <= 1'b0;
      wlim_meas_prev <= 1'b0;
      wlim_phymstr_prev <= 1'b0;
    end else begin
      if (wlim_commit_pending && cyc > wlim_commit_write && wlim_quiet_prev && !dfi_phyupd_req && !dfi_phymstr_req) begin
        wlim_commit_pending = 1'b0;
        wlim_commit_cycle = cyc;
        wlim_commits++;
        window_limits_load();
        if (window_trace) $display("window: cycle %0d: commit cycle, COMMIT written in %0d", cyc, wlim_commit_write);
      end
      if (apb_psel && apb_penable && s_apb_pready && apb_pwrite && !s_apb_pslverr && apb_paddr == `FMP_REG_COMMIT &&
          apb_pwdata[`FMP_COMMIT_COMMIT_LSB]) begin
        wlim_commit_pending = 1'b1;
        wlim_commit_write = cyc;
      end

      // a read returns the value at the start of its cycle, so COMMIT reads 1 up to the commit cycle only
      if (wlim_on && apb_psel && apb_penable && s_apb_pready && !apb_pwrite && apb_paddr == `FMP_REG_COMMIT &&
          s_apb_prdata[`FMP_COMMIT_COMMIT_LSB] && !wlim_commit_pending && wlim_commit_cycle >= 0 &&
          cyc > wlim_commit_cycle && wlim_commit_cycle > wlim_commit_write)
        test_fail($sformatf("COMMIT written in cycle %0d still reads 1 in cycle %0d, after the commit cycle %0d that the ports give",
                            wlim_commit_write, cyc, wlim_commit_cycle));

      // a measurement phyupd: every dirty unit younger than the room rule's limit
      if (dfi_phyupd_req && !wlim_phyupd_prev && dfi_phyupd_type == wlim_meas_type[1:0] &&
          wlim_meas_type != wlim_code_type) begin
        wlim_meas_raises++;
        wlim_last_raise = cyc;
        if (wlim_on) begin
          age = window_oldest_age_low(cyc);
          limit = window_meas_limit_of(wlim_age_hard, wlim_phyupd_resp, wlim_type[wlim_meas_type], wlim_retry_gap);
          if (wlim_commit_cycle >= 0 && cyc - wlim_commit_cycle < 64) wlim_checked_after_commit++;
          if (age >= limit)
            window_limit_violation("measurement phyupd", age, limit,
                                   $sformatf("AGE_HARD %0d - (T_PHYUPD_RESP %0d + max(T_PHYUPD_TYPE%0d %0d, T_RETRY_GAP %0d) + 8)",
                                             wlim_age_hard, wlim_phyupd_resp, wlim_meas_type,
                                             wlim_type[wlim_meas_type], wlim_retry_gap));
        end
      end
      if (!dfi_phyupd_req && wlim_phyupd_prev && wlim_meas_prev) wlim_meas_falls++;

      // a retrain's phymstr: every dirty or in-flight unit younger than AGE_HARD - T_PHYMSTR_RESP - 8
      if (dfi_phymstr_req && !wlim_phymstr_prev && wlim_retrain) begin
        wlim_retrain_raises++;
        wlim_last_raise = cyc;
        wlim_last_raise_age = larger(int'(upd_ref.oldest_unserved(cyc)), int'(ca_ref.oldest_unserved(cyc)));
        if (wlim_on) begin
          age = window_oldest_age_low(cyc);
          limit = window_retrain_limit_of(wlim_age_hard, wlim_phymstr_resp);
          if (wlim_commit_cycle >= 0 && cyc - wlim_commit_cycle < 64) wlim_checked_after_commit++;
          if (age >= limit)
            window_limit_violation("retrain phymstr", age, limit,
                                   $sformatf("AGE_HARD %0d - T_PHYMSTR_RESP %0d - 8", wlim_age_hard, wlim_phymstr_resp));
        end
      end

      quiet = !dfi_phyupd_req && !dfi_phyupd_ack && !dfi_phymstr_req && !dfi_phymstr_ack && !dfi_ctrlupd_ack &&
              !dfi_lp_ctrl_ack && !dfi_lp_data_ack && dfi_init_complete;
      wlim_quiet_prev <= quiet;
      wlim_phyupd_prev <= dfi_phyupd_req;
      wlim_meas_prev <= dfi_phyupd_req && dfi_phyupd_type == wlim_meas_type[1:0] && wlim_meas_type != wlim_code_type;
      wlim_phymstr_prev <= dfi_phymstr_req;
    end
  end

  task automatic window_limit_verdict(int trials);
    $display("window: %0d trials, %0d commits, %0d measurement phyupds and %0d retrain phymstrs raised, %0d of them within 64 cycles of a commit, %0d against the limit",
             trials, wlim_commits, wlim_meas_raises, wlim_retrain_raises, wlim_checked_after_commit, wlim_violations);
    if (wlim_violations > 0) test_fail(wlim_first_violation);
  endtask

  // Measurement phyupds raised back to back: RDC_READ is declared longer than any window of the
  // test, so each one starts nothing and is raised again at once, also with a window of 1,024 cycles.
  localparam int WINDOW_MEAS_TYPE = 1;
  localparam int WINDOW_SHORT_TYPE = 24;
  localparam int WINDOW_UNFIT_LENGTH = 1100;
  localparam int WINDOW_OFFSETS = 12;

  task automatic window_meas_setup();
    logic [31:0] value;
    meas_slot_length = WINDOW_UNFIT_LENGTH;
    meas_setup(128, 0.5, 0.0, 1'b0);
    value = '0;
    value[`FMP_PHYUPD_SEL_CODE_TYPE_LSB+:2] = cfg_code_type[1:0];
    value[`FMP_PHYUPD_SEL_MEAS_TYPE_LSB+:2] = WINDOW_MEAS_TYPE;
    apb_write(`FMP_REG_PHYUPD_SEL, value);
    apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * WINDOW_MEAS_TYPE, WINDOW_SHORT_TYPE);
    meas_commit();
    ctrl.phyupd_fixed_delay = 1;
    ctrl.phyupd_mode = CTRL_FIXED;
    window_limits_load();
    wlim_on = 1'b1;
    meas_enable();
  endtask

  // One limit moved by a commit while a lane waits between the two limits. The commit lands at a
  // chosen distance after the fall of a measurement phyupd, and from the commit cycle on no
  // measurement phyupd may rise. The lane is written again once it has been served.
  task automatic window_meas_limit(string variant);
    logic [15:0] addr;
    int old_value;
    int new_value;
    int old_limit;
    int new_limit;
    int low;
    int high;
    int lane;
    int falls;
    int trials;
    longint written;
    set_watchdog(300000);
    window_meas_setup();
    case (variant)
      "type": begin
        addr = `FMP_REG_T_PHYUPD_TYPE + 4 * WINDOW_MEAS_TYPE;
        old_value = WINDOW_SHORT_TYPE;
        new_value = 1024;
        old_limit = window_meas_limit_of(cfg_age_hard, cfg_phyupd_resp, old_value, cfg_retry_gap);
        new_limit = window_meas_limit_of(cfg_age_hard, cfg_phyupd_resp, new_value, cfg_retry_gap);
      end
      "age_hard": begin
        addr = `FMP_REG_AGE_HARD;
        old_value = cfg_age_hard;
        new_value = cfg_age_hard - 1000;
        old_limit = window_meas_limit_of(old_value, cfg_phyupd_resp, WINDOW_SHORT_TYPE, cfg_retry_gap);
        new_limit = window_meas_limit_of(new_value, cfg_phyupd_resp, WINDOW_SHORT_TYPE, cfg_retry_gap);
      end
      "resp": begin
        addr = `FMP_REG_T_PHYUPD_RESP;
        old_value = cfg_phyupd_resp;
        new_value = 400;
        old_limit = window_meas_limit_of(cfg_age_hard, old_value, WINDOW_SHORT_TYPE, cfg_retry_gap);
        new_limit = window_meas_limit_of(cfg_age_hard, new_value, WINDOW_SHORT_TYPE, cfg_retry_gap);
      end
      default: test_fail($sformatf("unknown +LIMIT=%s", variant));
    endcase
    low = new_limit + WINDOW_LAND_SLACK + WINDOW_RAISE_LAG + 16;
    high = old_limit - 40;
    $display("window: %s from %0d to %0d moves the measurement limit from %0d to %0d; commits with the lane %0d to %0d cycles old",
             variant, old_value, new_value, old_limit, new_limit, low, high);

    while (wlim_meas_raises < 4) begin
      @(posedge clk);
      if (cyc > 20000) test_fail("no measurement phyupds raised back to back");
    end
    lane = -1;
    written = 0;
    trials = 0;
    for (int offset = 0; offset < WINDOW_OFFSETS; offset++) begin
      if (lane < 0 || !upd_ref.has_unserved(lane) || cyc - written + 160 > high) begin
        window_drain(20000, "the lane of the last trial");
        lane = (lane + 1) % NL;
        code_write(upd_ref.current_fsp, lane, `FMP_GROUP_RD, upd_ref.pending[upd_ref.current_fsp][lane][`FMP_GROUP_RD]);
        written = apb_done_cycle;
      end
      while (cyc - written < low) @(posedge clk);
      apb_write(addr, new_value);

      falls = wlim_meas_falls;
      while (wlim_meas_falls == falls) @(posedge clk);
      repeat (offset) @(posedge clk);
      meas_commit();
      trials++;
      $display("window: %s trial %0d: commit cycle %0d, %0d cycles after the fall, lane %0d written %0d cycles before",
                 variant, trials, wlim_commit_cycle, offset, lane, wlim_commit_cycle - written);
      if (wlim_commit_cycle - written < low || wlim_commit_cycle - written > high)
        test_fail($sformatf("%s trial %0d: the commit came with the lane %0d cycles old, outside %0d to %0d", variant,
                            trials, wlim_commit_cycle - written, low, high));
      wait_cycles(96);
      if (variant == "age_hard") window_drain(20000, "the lane past the lowered AGE_HARD");
      apb_write(addr, old_value);
      meas_commit();
    end
    window_limit_verdict(trials);
    meas_finish('0);
    upd_finish(20000);
  endtask

  // T_PHYMSTR_RESP raised by a commit that lands within a few cycles of a retrain's phymstr, with a
  // lane between the two retrain limits. The delay from the REQ write to the raise is measured once,
  // and the commit is then aimed at each distance before it.
  localparam int WINDOW_PHYMSTR_RESP = 1000;

  task automatic window_retrain_trial(int lane, int target_age, int lead, bit with_commit, int distance,
                                      int commit_lead, output longint raised, output longint committed,
                                      output longint written);
    int retrains;
    int raises;
    longint requested;
    retrains = ca_retrains[0];
    raises = wlim_retrain_raises;
    code_write(upd_ref.current_fsp, lane, `FMP_GROUP_RD, upd_ref.pending[upd_ref.current_fsp][lane][`FMP_GROUP_RD]);
    written = apb_done_cycle;
    while (cyc - written < target_age - lead) @(posedge clk);
    if (with_commit) apb_write(`FMP_REG_T_PHYMSTR_RESP, WINDOW_PHYMSTR_RESP);
    ca_request(4'b0001);
    requested = apb_done_cycle;
    committed = -1;
    if (with_commit) begin
      while (cyc < requested + lead - distance - commit_lead) @(posedge clk);
      meas_commit();
      committed = wlim_commit_cycle;
    end
    while (wlim_retrain_raises == raises) @(posedge clk);
    raised = wlim_last_raise;
    ca_wait_retrains(0, retrains + 1, 40000, "retrain on request");
    ca_wait_idle(20000);
    window_drain(20000, "after the retrain");
    if (with_commit) begin
      apb_write(`FMP_REG_T_PHYMSTR_RESP, `FMP_T_PHYMSTR_RESP_CYCLES_RESET);
      meas_commit();
    end else begin
      raised = raised - requested;
    end
  endtask

  task automatic window_retrain_limit();
    int old_limit;
    int new_limit;
    int target;
    int lead;
    int commit_lead;
    int trials;
    longint raised;
    longint committed;
    longint written;
    longint start;
    set_watchdog(400000);
    ca_setup(CA_WIDE, 1);
    ca_configure(4, 0, 4, 1);
    ctrl.phyupd_fixed_delay = 1;
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phymstr_fixed_delay = 1;
    ctrl.phymstr_mode = CTRL_FIXED;
    ca_monitor_on = 1'b1;
    ca_enable(1'b1, 1'b0);
    wait_cycles(64);
    window_limits_load();
    wlim_on = 1'b1;
    wlim_retrain = 1'b1;
    old_limit = window_retrain_limit_of(cfg_age_hard, cfg_phymstr_resp);
    new_limit = window_retrain_limit_of(cfg_age_hard, WINDOW_PHYMSTR_RESP);
    target = (old_limit + new_limit) / 2;
    $display("window: T_PHYMSTR_RESP from %0d to %0d moves the retrain limit from %0d to %0d; the lane is %0d cycles old at the raise",
             cfg_phymstr_resp, WINDOW_PHYMSTR_RESP, old_limit, new_limit, target);

    // the delay from the REQ write to the raise, and from the call of a commit to its commit cycle
    window_retrain_trial(0, target, 0, 1'b0, 0, 0, raised, committed, written);
    lead = int'(raised);
    start = cyc;
    meas_commit();
    commit_lead = int'(wlim_commit_cycle - start);
    $display("window: retrain raised %0d cycles after its REQ write, a commit lands %0d cycles after its call", lead,
             commit_lead);

    trials = 0;
    for (int distance = -2; distance <= 10; distance++) begin
      window_retrain_trial((distance + 3) % NL, target, lead, 1'b1, distance, commit_lead, raised, committed, written);
      trials++;
      $display("window: retrain trial %0d: commit aimed %0d cycles before the raise, commit cycle %0d, raise %0d cycles after it, oldest dirty unit %0d cycles old",
               trials, distance, committed, raised - committed, wlim_last_raise_age);
    end
    window_limit_verdict(trials);
    ca_finish('0);
  endtask

  // Acknowledged ctrlupd windows and the work they carry: code beats and injected commands while the
  // acknowledge is high. A window with neither is empty.
  int wwork_windows = 0;
  int wwork_empty = 0;
  int wwork_beats;
  int wwork_commands;
  bit wwork_open = 1'b0;
  longint wwork_ack;
  longint wwork_close = 0;
  longint wwork_gap;
  longint wwork_rise = 0;
  longint wwork_write = 0;
  logic [15:0] wwork_write_addr;
  string wwork_label = "";
  string wwork_first_empty = "";
  logic wwork_req_prev = 1'b0;

  always @(posedge clk) begin : window_work_monitor
    if (!rst_n) begin
      wwork_open = 1'b0;
      wwork_req_prev <= 1'b0;
    end else begin
      if (dfi_ctrlupd_req && !wwork_req_prev) wwork_rise = cyc;
      if (apb_psel && apb_penable && s_apb_pready && apb_pwrite && !s_apb_pslverr) begin
        wwork_write = cyc;
        wwork_write_addr = apb_paddr;
      end
      if (wwork_open && !dfi_ctrlupd_ack) begin
        wwork_open = 1'b0;
        wwork_close = cyc;
        if (wwork_beats == 0 && wwork_commands == 0) begin
          wwork_empty++;
          $display("window: %s: ctrlupd requested in cycle %0d, %0d cycles after the last ctrlupd window, acknowledged in its cycle %0d and released in cycle %0d, EMPTY",
                   wwork_label, wwork_rise, wwork_gap, wwork_ack - wwork_rise + 1, cyc);
          if (wwork_first_empty == "")
            wwork_first_empty = $sformatf("%s: ctrlupd requested in cycle %0d, acknowledged in its cycle %0d, released in cycle %0d with no code beat and no command",
                                          wwork_label, wwork_rise, wwork_ack - wwork_rise + 1, cyc);
        end
      end else if (!wwork_open && dfi_ctrlupd_ack) begin
        wwork_open = 1'b1;
        wwork_windows++;
        wwork_gap = wwork_rise - wwork_close;
        wwork_ack = cyc;
        wwork_beats = 0;
        wwork_commands = 0;
      end
      if (wwork_open && m_code_valid) wwork_beats++;
      if (wwork_open && m_cmd_valid != '0) wwork_commands++;
      wwork_req_prev <= dfi_ctrlupd_req;
    end
  end

  // cycles from a call to the completion of an APB write, and to the first cycle of a ctrlupd request
  int wwork_write_lead;
  int wwork_request_lead;

  task automatic window_work_leads(logic [15:0] addr, logic [31:0] value);
    longint start;
    start = cyc;
    apb_write(addr, value);
    wwork_write_lead = int'(apb_access_cycle - start);
    while (dfi_ctrlupd_req || dfi_ctrlupd_ack) @(posedge clk);
    start = cyc;
    fork
      ctrl.ctrlupd(ctrl.ctrlupd_min);
    join_none
    do @(posedge clk); while (!dfi_ctrlupd_req);
    wait_cycles(1);
    wwork_request_lead = int'(wwork_rise - start);
    wait (!ctrl.ctrlupd_busy);
    while (dfi_ctrlupd_ack) @(posedge clk);
    $display("window: an APB write completes %0d cycles after its call, a ctrlupd request rises %0d cycles after its call",
             wwork_write_lead, wwork_request_lead);
  endtask

  // One APB write and one ctrlupd request placed so that the request rises offset cycles after the
  // write's first access cycle (before it when negative), the cycle in which the write completes
  // unless the block holds it. The window, if acknowledged, is reported.
  int wwork_trials = 0;
  int wwork_acked = 0;
  int wwork_offsets_seen[int];

  task automatic window_work_race(logic [15:0] addr, logic [31:0] value, int offset, string what);
    int write_at;
    int request_at;
    int windows;
    int empty;
    longint written;
    longint accessed;
    write_at = 0;
    request_at = offset + wwork_write_lead - wwork_request_lead;
    if (request_at < 0) begin
      write_at = -request_at;
      request_at = 0;
    end
    windows = wwork_windows;
    empty = wwork_empty;
    wwork_label = $sformatf("%s, request %0d cycles after the write", what, offset);
    fork
      begin
        repeat (write_at) @(posedge clk);
        apb_write(addr, value);
        written = apb_done_cycle;
        accessed = apb_access_cycle;
      end
      begin
        repeat (request_at) @(posedge clk);
        ctrl.ctrlupd(ctrl.ctrlupd_min);
      end
    join
    while (dfi_ctrlupd_ack || dfi_ctrlupd_req) @(posedge clk);
    wwork_trials++;
    if (wwork_windows != windows) wwork_acked++;
    if (written > accessed && written - wwork_rise + 1 > ctrl.ctrlupd_max + 17)
      test_fail($sformatf("%s: the write completed in cycle %0d of the ctrlupd request, after T_CTRLUPD.MAX + 17",
                          what, written - wwork_rise + 1));
    if (wwork_rise - accessed >= -64) wwork_offsets_seen[int'(wwork_rise - accessed)] = 1;
    $display("window: %s, request in cycle %0d, %0d after the write's access, which waited %0d cycles: %s", what,
             wwork_rise, wwork_rise - accessed, written - accessed,
             wwork_windows == windows ? "not acknowledged" :
             $sformatf("acknowledged in cycle %0d, %0d beats and %0d commands%s", wwork_ack - wwork_rise + 1,
                       wwork_beats, wwork_commands, wwork_empty != empty ? ", EMPTY" : ""));
  endtask

  // the relative timings that a sweep must have reached
  task automatic window_work_offsets(int first, int last);
    for (int offset = first; offset <= last; offset++)
      if (!wwork_offsets_seen.exists(offset))
        test_fail($sformatf("no trial with the request %0d cycles after the write", offset));
  endtask

  task automatic window_work_verdict(string what);
    $display("window: %s: %0d trials, %0d ctrlupd requests acknowledged, %0d windows in all, %0d of them empty", what,
             wwork_trials, wwork_acked, wwork_windows, wwork_empty);
    $display("RESULT empty_ctrlupd_windows %0d", wwork_empty);
    if (wwork_empty > 0) test_fail(wwork_first_empty);
  endtask

  // a ctrlupd request at a chosen cycle, after the window that served its tracker closed
  task automatic window_work_request_at(longint at, string what);
    int windows;
    int empty;
    while (cyc < at) @(posedge clk);
    windows = wwork_windows;
    empty = wwork_empty;
    wwork_label = what;
    ctrl.ctrlupd(ctrl.ctrlupd_min);
    while (dfi_ctrlupd_ack || dfi_ctrlupd_req) @(posedge clk);
    wwork_trials++;
    if (wwork_windows != windows) wwork_acked++;
    $display("window: %s, request in cycle %0d: %s", what, wwork_rise,
             wwork_windows == windows ? "not acknowledged" :
             $sformatf("acknowledged in cycle %0d, %0d beats and %0d commands%s", wwork_ack - wwork_rise + 1,
                       wwork_beats, wwork_commands, wwork_empty != empty ? ", EMPTY" : ""));
  endtask

  // ctrlupd requests every few cycles until one is acknowledged, which serves the due point
  task automatic window_work_serve(int limit, string what);
    int windows;
    longint start;
    start = cyc;
    windows = wwork_windows;
    while (wwork_windows == windows) begin
      if (cyc - start > limit) test_fail($sformatf("%s: no ctrlupd acknowledged within %0d cycles", what, limit));
      wwork_label = what;
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      while (dfi_ctrlupd_ack || dfi_ctrlupd_req) @(posedge clk);
      wait_cycles(8);
    end
  endtask

  task automatic window_ctrlupd_limit(int limit);
    apb_write(`FMP_REG_T_CTRLUPD, {limit[15:0], 16'(ctrl.ctrlupd_min)});
    meas_commit();
    ctrl.ctrlupd_max = limit;
    inv.ctrlupd_max = limit;
  endtask

  function automatic logic [31:0] window_slot_word(int start, int length);
    logic [31:0] slot;
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = start[7:0];
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = length[15:0];
    return slot;
  endfunction

  // the read-center tracker alone, due at every rollover of 2^exponent, and no measurement phyupd
  task automatic window_work_rdc(int exponent);
    meas_setup(128, 0.5, 0.0, 1'b0);
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(exponent));
    apb_write(`FMP_REG_MEAS_AGE_HARD, `FMP_MEAS_AGE_HARD_CYCLES_MAX);
    meas_commit();
    rdc_ref.int_min = exponent;
    rdc_ref.int_max = exponent;
    ctrl.ctrlupd_extra_max = 0;
    ctrl.phyupd_fixed_delay = 1;
    ctrl.phyupd_mode = CTRL_FIXED;
  endtask

  // CTRL.RDC_EN cleared as the request rises
  task automatic window_work_enable();
    logic [31:0] off;
    window_work_rdc(10);
    off = meas_ctrl_value(1'b1, 1'b0, 1'b0);
    window_work_leads(`FMP_REG_CTRL, off);
    for (int offset = -6; offset <= 3; offset++) begin
      meas_enable();
      wait_cycles((1 << 10) + 64);
      window_work_race(`FMP_REG_CTRL, off, offset, "CTRL.RDC_EN cleared");
    end
    window_work_offsets(-3, 0);
    window_work_verdict("rdc_enable");
    meas_finish('0);
  endtask

  // SLOT0 lengthened as the request rises, with T_CTRLUPD.MAX the point's need plus 12
  task automatic window_work_slot();
    int need;
    window_work_rdc(10);
    need = NR * meas_slot_length + 12;
    window_ctrlupd_limit(need + 12);
    window_work_leads(`FMP_REG_SLOT + 4 * `FMP_SLOT_RDC_READ, window_slot_word(0, meas_slot_length));
    meas_enable();
    for (int offset = -6; offset <= 3; offset++) begin
      wait_cycles((1 << 10) + 64);
      window_work_race(`FMP_REG_SLOT + 4 * `FMP_SLOT_RDC_READ, window_slot_word(0, meas_slot_length + 20), offset,
                       "SLOT0 lengthened");
      apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_RDC_READ, window_slot_word(0, meas_slot_length));
    end
    window_work_offsets(-3, 0);
    window_work_verdict("slot_length");
    meas_finish('0);
  endtask

  // A rollover of 2^9 makes the VREF tracker due beside the read-center tracker (2^8) just after
  // the request is decided. T_CTRLUPD.MAX holds the read-center point but not both.
  task automatic window_work_rollover();
    logic [31:0] both;
    logic [31:0] rdc_only;
    int rdc_need;
    int vref_need;
    longint rollover;
    window_work_rdc(8);
    vref_firmware();
    apb_write(`FMP_REG_VREF_INTERVAL, vref_interval_word(9, 9, NL == 2 ? VREF_HIGH_MARK_SMALL :
                                                                        `FMP_VREF_INTERVAL_HIGH_MARK_RESET));
    meas_commit();
    rdc_need = NR * meas_slot_length + 12;
    vref_need = NR * VREF_SLOT_LENGTH + 12;
    window_ctrlupd_limit(3 + rdc_need + vref_need / 2);
    rdc_only = meas_ctrl_value(1'b1, 1'b1, 1'b0);
    rdc_only[`FMP_CTRL_VREF_EN_LSB] = 1'b0;
    both = rdc_only;
    both[`FMP_CTRL_VREF_EN_LSB] = 1'b1;
    apb_write(`FMP_REG_CTRL, rdc_only);
    rdc_ref.arm();
    for (int early = -4; early <= 14; early++) begin
      window_work_serve(4096, "read-center point");

      // the first rollover of 2^9 with the last rollover of 2^8 before it still ahead
      rollover = lp_reset_release + ((cyc - lp_reset_release) / 512 + 1) * 512;
      if (rollover - 256 <= cyc + 8) rollover += 512;
      while (cyc < rollover - 200) @(posedge clk);
      apb_write(`FMP_REG_CTRL, both);
      window_work_request_at(rollover - early - wwork_request_lead,
                             $sformatf("VREF due %0d cycles after the request", early));
      wait_cycles(64);
      apb_write(`FMP_REG_CTRL, rdc_only);
      wait_cycles(16);
    end
    window_work_verdict("rollover");
    meas_finish('0);
  endtask

  // A tracker falls due while it still finishes the measurement of the window that served it. The
  // serving window is placed so that it closes a chosen number of cycles before the rollover of
  // 2^9 that makes the tracker due again, and the request follows the rollover.
  localparam int WINDOW_BUSY_EXPONENT = 9;

  task automatic window_work_busy(bit vref);
    logic [31:0] value;
    string what;
    int period;
    int length;
    int first;
    int last;
    int step;
    longint rollover;
    int windows;
    period = 1 << WINDOW_BUSY_EXPONENT;
    if (vref) begin
      window_work_rdc(WINDOW_BUSY_EXPONENT);
      vref_firmware();
      apb_write(`FMP_REG_VREF_INTERVAL, vref_interval_word(WINDOW_BUSY_EXPONENT, WINDOW_BUSY_EXPONENT,
                                                          NL == 2 ? VREF_HIGH_MARK_SMALL :
                                                                    `FMP_VREF_INTERVAL_HIGH_MARK_RESET));
      meas_commit();
      value = meas_ctrl_value(1'b1, 1'b0, 1'b0);
      value[`FMP_CTRL_VREF_EN_LSB] = 1'b1;
      apb_write(`FMP_REG_CTRL, value);
      what = "VREF";
      first = 0;
      last = 23;
      step = 1;
    end else begin
      osc_setup();
      apb_write(`FMP_REG_MEAS_AGE_HARD, 64);
      osc_min = WINDOW_BUSY_EXPONENT;
      osc_max = WINDOW_BUSY_EXPONENT;
      osc_reprogram();
      ctrl.ctrlupd_extra_max = 0;
      ctrl.phyupd_fixed_delay = 1;
      ctrl.phyupd_mode = CTRL_FIXED;
      osc_enable();

      // the first measurement, with no run open, needs more than a ctrlupd window
      osc_wait_used(1, 20000, "first counts");
      apb_write(`FMP_REG_MEAS_AGE_HARD, `FMP_MEAS_AGE_HARD_CYCLES_MAX);
      meas_commit();
      what = "oscillator";
      first = 0;
      last = 200;
      step = 8;
    end
    window_work_leads(`FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL);
    window_work_serve(2 * period, {what, " point"});
    length = int'(wwork_close - wwork_rise);
    $display("window: a ctrlupd window serving the %s point lasts %0d cycles from its request", what, length);
    rollover = lp_reset_release + ((cyc - lp_reset_release) / period + 1) * period;

    for (int lead = first; lead <= last; lead += step) begin
      rollover += 2 * period;
      windows = wwork_windows;
      window_work_request_at(rollover - lead - length - wwork_request_lead, $sformatf("%s point served", what));
      if (wwork_windows == windows || wwork_commands == 0)
        test_fail($sformatf("the %s point due since cycle %0d was not served", what, rollover - period));
      window_work_request_at(rollover + 2 + lead % 5 - wwork_request_lead,
                             $sformatf("%s due %0d cycles after the window that served it", what,
                                       rollover - wwork_close));
    end
    window_work_verdict(vref ? "vref_busy" : "osc_busy");
    if (vref) meas_finish('0);
    else osc_finish('0);
  endtask

  // A commit of a new OSC_SCALE.K as the request rises: it discards the open run, so the oscillator's
  // need grows by OSC_RUN, beyond T_CTRLUPD.MAX. A measurement phyupd opens the next run. The
  // interval of 2^10 leaves the tracker idle at the rollover that makes it due.
  task automatic window_work_scale();
    int steady;
    int scale;
    longint rollover;
    osc_setup();
    osc_min = 10;
    osc_max = 10;
    osc_reprogram();
    ctrl.ctrlupd_extra_max = 0;
    ctrl.phyupd_fixed_delay = 1;
    ctrl.phyupd_mode = CTRL_FIXED;
    apb_write(`FMP_REG_MEAS_AGE_HARD, 300);
    meas_commit();
    steady = NR * (OSC_START_LENGTH + 3 + OSC_READ_LENGTH + 3) + 12;
    window_ctrlupd_limit(3 + steady + osc_run / 2);
    osc_enable();
    osc_wait_used(1, 20000, "first counts");
    scale = int'(longint'(256.0 * OSC_GAIN * real'(osc_run)));
    window_work_leads(`FMP_REG_OSC_SCALE, scale);
    for (int offset = -4; offset <= 4; offset++) begin
      osc_wait_quiet();
      rollover = lp_reset_release + ((cyc - lp_reset_release) / 1024 + 1) * 1024;
      if (rollover < osc_last_close + 256) rollover += 1024;
      scale = (offset + 4) % 2 ? int'(longint'(256.0 * OSC_GAIN * real'(osc_run))) :
                                 int'(longint'(256.0 * OSC_GAIN * real'(osc_run)) * 65 / 64);
      apb_write(`FMP_REG_OSC_SCALE, scale);
      while (cyc < rollover + 8) @(posedge clk);
      window_work_race(`FMP_REG_COMMIT, 32'h1, offset, "COMMIT of a new OSC_SCALE.K");
      meas_commit();
      void'(osc_ref.commit_banks('0, scale, osc_ref.filter.scale_lv));
    end
    window_work_offsets(-1, 1);
    window_work_verdict("scale_commit");
    osc_finish('0);
  endtask

  task automatic window_ctrlupd_work(string variant);
    set_watchdog(400000);
    case (variant)
      "enable": window_work_enable();
      "slot": window_work_slot();
      "rollover": window_work_rollover();
      "osc_busy": window_work_busy(1'b0);
      "vref_busy": window_work_busy(1'b1);
      "scale": window_work_scale();
      default: test_fail($sformatf("unknown +WORK=%s", variant));
    endcase
  endtask

  task automatic run_window_test(input string name, output bit found);
    found = 1'b1;
    if (name.substr(0, 6) != "window_") begin
      found = 1'b0;
      return;
    end

    // the controller-side reference of the low-power tests is not set up for these tests' measurements
    lp_ref = null;
    case (name)
      "window_phyupd_budget": window_phyupd_budget();
      "window_ctrlupd_budget": window_ctrlupd_budget();
      "window_meas_limit": begin
        string variant;
        if (!$value$plusargs("LIMIT=%s", variant)) variant = "type";
        window_meas_limit(variant);
      end
      "window_retrain_limit": window_retrain_limit();
      "window_ctrlupd_work": begin
        string variant;
        if (!$value$plusargs("WORK=%s", variant)) variant = "enable";
        window_ctrlupd_work(variant);
      end
      default: found = 1'b0;
    endcase
  endtask
