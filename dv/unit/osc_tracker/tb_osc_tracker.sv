`timescale 1ns / 10ps
`include "fmp_defs.vh"

module tb_osc_tracker;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int NUM_PAIRS = NUM_CHANNELS * NUM_RANKS;
  localparam int RD_W = `FMP_RD_W;
  localparam int CODES = `FMP_CODES_PER_GROUP;
  localparam int TIMEOUT = 20000;

  // window variants
  localparam int WIN_NORMAL = 0;
  localparam int WIN_REFUSE_FIRST = 1;
  localparam int WIN_REFUSE_LATER = 2;
  localparam int WIN_FAIL = 3;
  localparam int WIN_ZERO = 4;
  localparam int WIN_SHORT = 5;
  localparam int WIN_DISCARD = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  // configuration
  logic cfg_osc_en;
  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [15:0] cfg_osc_run;
  logic [31:0] cfg_osc_scale;
  logic [15:0] cfg_osc_coef;
  logic [7:0] cfg_osc_hysteresis;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max;
  logic [15:0] cfg_osc_rate_mark;
  logic [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp;
  logic [31:0] cfg_osc_lv_scale;
  logic [15:0] cfg_osc_lv_coef;
  logic [7:0] cfg_osc_lv_hysteresis;
  logic [15:0] cfg_osc_lv_rate_mark;
  logic [15:0] cfg_start_len;
  logic [15:0] cfg_read_len;
  logic [`FMP_FSP_W-1:0] cur_fsp;
  logic [`FMP_BUDGET_W-1:0] win_budget;

  // arbiter, timers and low-power side
  logic due;
  logic meas_go;
  wire meas_end;
  wire meas_served;
  wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp;
  wire [15:0] meas_need;
  wire busy;
  wire drain_busy;
  wire pipe_idle;
  logic meas_discard;
  logic lowpower_active;
  logic word_set_valid;
  logic [`FMP_LANE_W-1:0] word_set_lane;
  logic [`FMP_GROUP_SEL_W-1:0] word_set_group;

  // injector side
  wire seq_req_valid;
  wire [`FMP_SLOT_W-1:0] seq_req_slot;
  wire seq_req_rank;
  wire [`FMP_OPERAND_W-1:0] seq_req_operand;
  logic seq_req_ready;
  logic seq_done;
  logic seq_ok;
  logic seq_refused;
  logic [NUM_CHANNELS-1:0] ret_valid;
  logic [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req;
  logic [NUM_CHANNELS-1:0] ret_rank;
  logic [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind;
  logic [NUM_CHANNELS*RD_W-1:0] ret_center;

  // code file side
  wire delta_valid;
  logic delta_ready;
  wire [`FMP_FSP_W-1:0] delta_fsp;
  wire [`FMP_LANE_W-1:0] delta_lane;
  wire [`FMP_GROUP_SEL_W-1:0] delta_group;
  wire [`FMP_DELTA_VEC_W-1:0] delta_step;
  logic delta_resp_valid;
  logic [`FMP_SRC_W-1:0] delta_resp_source;
  logic [`FMP_LANE_W-1:0] delta_resp_lane;
  logic [`FMP_GROUP_SEL_W-1:0] delta_resp_group;
  logic [CODES-1:0] delta_resp_mask;
  logic [CODES-1:0] delta_resp_sat;
  logic [`FMP_DELTA_VEC_W-1:0] delta_resp_applied;

  // gated clock with the enable the top uses until the low-power controller drives it
  logic en_seen;

  always @(posedge clk) begin
    if (!rst_n) en_seen <= 1'b0;
    else en_seen <= cfg_osc_en | (en_seen & busy);
  end

  // set points of a commit, pending until the tracker's clock runs, as the register block keeps them
  logic [`FMP_MAX_FSP-1:0] bank_commit_mask;
  logic [`FMP_MAX_FSP-1:0] bank_pending;
  wire bank_change = (bank_pending != '0);

  wire clk_en = ~rst_n | due | meas_go | busy | drain_busy | meas_discard | word_set_valid |
      (delta_resp_valid & (delta_resp_source == `FMP_SRC_OSC)) | (en_seen & ~cfg_osc_en);
  wire gclk;

  fmp_clock_gate u_clock_gate (
      .clk(clk),
      .enable(clk_en),
      .test_enable(1'b0),
      .gclk(gclk)
  );

  always @(posedge clk) begin
    if (!rst_n) bank_pending <= '0;
    else bank_pending <= (clk_en ? '0 : bank_pending) | bank_commit_mask;
  end

  fmp_osc_tracker #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk(gclk),
      .free_clk(clk),
      .rst_n(rst_n),
      .cfg_osc_en(cfg_osc_en),
      .cfg_ch_en(cfg_ch_en),
      .cfg_osc_run(cfg_osc_run),
      .cfg_osc_scale(cfg_osc_scale),
      .cfg_osc_coef(cfg_osc_coef),
      .cfg_osc_hysteresis(cfg_osc_hysteresis),
      .cfg_osc_int_min(cfg_osc_int_min),
      .cfg_osc_int_max(cfg_osc_int_max),
      .cfg_osc_rate_mark(cfg_osc_rate_mark),
      .cfg_osc_lv_fsp(cfg_osc_lv_fsp),
      .cfg_osc_lv_scale(cfg_osc_lv_scale),
      .cfg_osc_lv_coef(cfg_osc_lv_coef),
      .cfg_osc_lv_hysteresis(cfg_osc_lv_hysteresis),
      .cfg_osc_lv_rate_mark(cfg_osc_lv_rate_mark),
      .bank_change(bank_change),
      .bank_fsp(bank_pending),
      .cfg_start_len(cfg_start_len),
      .cfg_read_len(cfg_read_len),
      .cur_fsp(cur_fsp),
      .win_budget(win_budget),
      .meas_go(meas_go),
      .meas_end(meas_end),
      .meas_served(meas_served),
      .interval_exp(interval_exp),
      .meas_need(meas_need),
      .busy(busy),
      .drain_busy(drain_busy),
      .pipe_idle(pipe_idle),
      .meas_discard(meas_discard),
      .lowpower_active(lowpower_active),
      .word_set_valid(word_set_valid),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .seq_req_valid(seq_req_valid),
      .seq_req_slot(seq_req_slot),
      .seq_req_rank(seq_req_rank),
      .seq_req_operand(seq_req_operand),
      .seq_req_ready(seq_req_ready),
      .seq_done(seq_done),
      .seq_ok(seq_ok),
      .seq_refused(seq_refused),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_center(ret_center),
      .delta_valid(delta_valid),
      .delta_ready(delta_ready),
      .delta_fsp(delta_fsp),
      .delta_lane(delta_lane),
      .delta_group(delta_group),
      .delta_step(delta_step),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .delta_resp_lane(delta_resp_lane),
      .delta_resp_group(delta_resp_group),
      .delta_resp_mask(delta_resp_mask),
      .delta_resp_sat(delta_resp_sat),
      .delta_resp_applied(delta_resp_applied)
  );

  int errors = 0;
  longint cycle = 0;
  bit verbose = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%0t: %s", $time, message);
  endfunction

  // reference model, written from the specification's arithmetic
  bit model_loaded[NUM_FSP][NUM_PAIRS];
  longint model_filter[NUM_FSP][NUM_PAIRS];
  longint model_ref[NUM_FSP][NUM_LANES];
  // interval exponent per bank, 0 nominal and 1 low-voltage
  int model_exp[2];
  bit model_run_open;
  longint model_run_cycle;
  // limit mark per lane (1 at 255, -1 at 0, 0 none), cleared by a load of its pair
  int model_mark[NUM_LANES];
  logic [`FMP_FSP_W-1:0] model_fsp_seen;

  typedef struct {
    int fsp;
    int step;
  } delta_t;
  delta_t expected_delta[NUM_LANES][$];

  typedef struct {
    int lane;
    int fsp;
    int step;
    longint due_cycle;
  } response_t;
  response_t responses[$];

  int deltas_seen = 0;
  int loads = 0;
  int updates = 0;
  int bank_loads[2] = '{0, 0};
  int bank_updates[2] = '{0, 0};
  // the code file: write DQ byte code of every set point and lane, and the
  // direction of a lane's last clamp (1 up, -1 down, 0 none since)
  int code[NUM_FSP][NUM_LANES];
  int clamp_side[NUM_FSP][NUM_LANES];
  int stale_steps = 0;
  int clamps = 0;
  int partial_clamps = 0;
  int turn_backs = 0;
  int held_steps = 0;
  int marks_set = 0;
  int marks_released = 0;
  int lane_deltas[NUM_LANES];
  int lane_clamps[NUM_LANES];
  int lane_held[NUM_LANES];
  int saturated_delays = 0;
  int halvings = 0;
  int doublings = 0;
  int gated_cycles = 0;
  int windows_served = 0;
  int fresh_windows = 0;
  int steady_windows = 0;
  int stale_rate = 10;

  // parameters of a set point's bank, as a measurement takes them at its start
  typedef struct {
    int lv;
    longint scale;
    longint coef;
    longint hysteresis;
    longint rate_mark;
  } bank_t;

  function automatic int lv_of(input int fsp);
    return int'(cfg_osc_lv_fsp[fsp]);
  endfunction

  function automatic bank_t bank_of(input int fsp);
    bank_t bank;
    bank.lv = lv_of(fsp);
    bank.scale = longint'(bank.lv ? cfg_osc_lv_scale : cfg_osc_scale);
    bank.coef = longint'(bank.lv ? cfg_osc_lv_coef : cfg_osc_coef);
    bank.hysteresis = longint'(bank.lv ? cfg_osc_lv_hysteresis : cfg_osc_hysteresis);
    bank.rate_mark = longint'(bank.lv ? cfg_osc_lv_rate_mark : cfg_osc_rate_mark);
    return bank;
  endfunction

  function automatic longint threshold(input bank_t bank);
    return (bank.hysteresis == 0) ? 1 : bank.hysteresis;
  endfunction

  function automatic int clamp_interval(input int value);
    if (value > int'(cfg_osc_int_max)) value = int'(cfg_osc_int_max);
    if (value < int'(cfg_osc_int_min)) value = int'(cfg_osc_int_min);
    return value;
  endfunction

  function automatic void model_unmark_all();
    for (int lane = 0; lane < NUM_LANES; lane++) model_mark[lane] = 0;
  endfunction

  function automatic void model_clear();
    for (int f = 0; f < NUM_FSP; f++) begin
      for (int p = 0; p < NUM_PAIRS; p++) model_loaded[f][p] = 0;
    end
    model_exp[0] = 0;
    model_exp[1] = 0;
    model_run_open = 0;
  endfunction

  function automatic longint delay_of(input longint scale, input longint count);
    longint quotient = scale / count;
    if (quotient > 65535) begin
      saturated_delays++;
      return 65535;
    end
    return quotient;
  endfunction

  function automatic longint rounded(input longint filter);
    return (filter + 128) >>> 8;
  endfunction

  // arithmetic shift of a signed product, rounding toward minus infinity
  function automatic longint shift_down(input longint value);
    if (value >= 0) return value / 65536;
    return -((-value + 65535) / 65536);
  endfunction

  // one measurement's counts, in ascending pair order
  function automatic void model_commit(input int fsp, input bank_t bank, input bit valid[NUM_PAIRS],
                                       input longint count[NUM_PAIRS]);
    longint largest = 0;
    bit any_update = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      longint delay;
      if (!valid[p]) continue;
      delay = delay_of(bank.scale, count[p]);
      if (!model_loaded[fsp][p]) begin
        model_filter[fsp][p] = delay;
        if (verbose) $display("%0t load fsp %0d pair %0d count %0d delay %0d", $time, fsp, p, count[p], delay);
        for (int y = 0; y < 2; y++) begin
          model_ref[fsp][2*p+y] = rounded(delay);
          model_mark[2*p+y] = 0;
        end
        model_loaded[fsp][p] = 1;
        loads++;
        bank_loads[bank.lv]++;
      end else begin
        longint old_filter = model_filter[fsp][p];
        longint change;
        model_filter[fsp][p] = old_filter +
            shift_down(bank.coef * (delay - old_filter));
        if (model_filter[fsp][p] < 0 || model_filter[fsp][p] > 65535) fail("model filter out of range");
        change = model_filter[fsp][p] - old_filter;
        if (verbose) $display("%0t update fsp %0d pair %0d count %0d delay %0d filter %0d -> %0d refs %0d %0d", $time, fsp, p, count[p], delay, old_filter, model_filter[fsp][p], model_ref[fsp][2*p], model_ref[fsp][2*p+1]);
        if (change < 0) change = -change;
        if (change > largest) largest = change;
        any_update = 1;
        updates++;
        bank_updates[bank.lv]++;
        for (int y = 0; y < 2; y++) begin
          int lane = 2 * p + y;
          longint distance = rounded(model_filter[fsp][p]) - model_ref[fsp][lane];
          longint size = (distance < 0) ? -distance : distance;
          if (size >= threshold(bank)) begin
            delta_t entry;
            int step;
            step = (distance > 7) ? 7 : (distance < -8) ? -8 : int'(distance);
            if ((step > 0 && model_mark[lane] > 0) || (step < 0 && model_mark[lane] < 0)) begin
              held_steps++;
              lane_held[lane]++;
              continue;
            end
            entry.fsp = fsp;
            entry.step = step;
            expected_delta[lane].push_back(entry);
            if (verbose) $display("%0t expect lane %0d step %0d fsp %0d", $time, lane, step, fsp);
          end
        end
      end
    end
    if (any_update) begin
      int used = clamp_interval(model_exp[bank.lv]);
      if (largest > bank.rate_mark) begin
        model_exp[bank.lv] = clamp_interval(used - 1);
        halvings++;
      end else if (4 * largest <= bank.rate_mark) begin
        model_exp[bank.lv] = clamp_interval(used + 1);
        doublings++;
      end
    end
  endfunction

  function automatic void model_invalidate(input int lane, input int group);
    if (group != `FMP_GROUP_WR && group != `FMP_GROUP_BYTE) return;
    for (int f = 0; f < NUM_FSP; f++) model_loaded[f][lane/2] = 0;
  endfunction

  // every mark goes when the current set point changes
  always @(posedge clk) begin
    if (!rst_n) begin
      model_fsp_seen <= cur_fsp;
    end else if (cur_fsp != model_fsp_seen) begin
      model_fsp_seen <= cur_fsp;
      if (responses.size() != 0) fail("set point changed with responses due");
      model_unmark_all();
    end
  end

  // OSC_START and OSC_READ of every rank, each with three cycles for its
  // request and completion (interface specification, Oscillator tracker)
  function automatic int model_need();
    int total = NUM_RANKS * ((int'(cfg_start_len) + 3) + (int'(cfg_read_len) + 3));
    if (model_run_open) begin
      longint left = model_run_cycle + longint'(cfg_osc_run) - cycle;
      total += (left > 0) ? int'(left) : 0;
    end else begin
      total += int'(cfg_osc_run);
    end
    return (total > 65535) ? 65535 : total;
  endfunction

  function automatic int model_fresh_need();
    int total = NUM_RANKS * ((int'(cfg_start_len) + 3) + (int'(cfg_read_len) + 3)) + int'(cfg_osc_run);
    return (total > 65535) ? 65535 : total;
  endfunction

  // a whole-word write; WR and BYTE words invalidate their channel and rank
  task automatic word_write(input int lane, input int group);
    word_set_valid = 1'b1;
    word_set_lane = `FMP_LANE_W'(lane);
    word_set_group = `FMP_GROUP_SEL_W'(group);
    tick();
    word_set_valid = 1'b0;
    model_invalidate(lane, group);
  endtask

  // code file: random back-pressure, checks against the model, delayed responses
  always @(posedge clk) begin
    delta_ready <= ($urandom_range(99) < 70);
  end

  always @(negedge clk) begin
    if (rst_n && delta_valid && delta_ready) begin
      int lane;
      logic [`FMP_DELTA_W-1:0] code;
      int step;
      lane = int'(delta_lane);
      code = delta_step[`FMP_OSC_CODE*`FMP_DELTA_W+:`FMP_DELTA_W];
      step = int'($signed(code));
      deltas_seen++;
      if (delta_group !== `FMP_GROUP_BYTE) fail("delta outside the BYTE group");
      if ((delta_step & ~({`FMP_DELTA_VEC_W{1'b0}} | (36'hf << (`FMP_OSC_CODE * 4)))) !== '0) begin
        fail("delta steps a code other than the write DQ byte delay");
      end
      if (lane >= NUM_LANES) begin
        fail($sformatf("delta for lane %0d", lane));
      end else if (expected_delta[lane].size() == 0) begin
        fail($sformatf("unexpected delta lane %0d step %0d fsp %0d", lane, step, delta_fsp));
      end else begin
        delta_t entry;
        response_t response;
        entry = expected_delta[lane].pop_front();
        if (step != entry.step || int'(delta_fsp) != entry.fsp) begin
          fail($sformatf("lane %0d delta step %0d fsp %0d, expected %0d fsp %0d", lane, step,
                         delta_fsp, entry.step, entry.fsp));
        end
        if (clamp_side[entry.fsp][lane] * step < 0) turn_backs++;
        lane_deltas[lane]++;
        response.lane = lane;
        response.fsp = entry.fsp;
        response.step = entry.step;
        response.due_cycle = cycle + 2 + $urandom_range(12);
        responses.push_back(response);
      end
    end
  end

  // one response per cycle, foreign ones mixed in
  always @(posedge clk) begin
    #0.3;
    delta_resp_valid = 1'b0;
    delta_resp_source = '0;
    delta_resp_lane = '0;
    delta_resp_group = '0;
    delta_resp_mask = '0;
    delta_resp_sat = '0;
    delta_resp_applied = '0;
    if (rst_n && responses.size() != 0 && responses[0].due_cycle <= cycle) begin
      response_t response;
      int applied;
      int landed;
      response = responses.pop_front();
      applied = 0;
      if ($urandom_range(99) < stale_rate) begin
        stale_steps++;
      end else begin
        landed = code[response.fsp][response.lane] + response.step;
        if (landed < 0) landed = 0;
        if (landed > 255) landed = 255;
        applied = landed - code[response.fsp][response.lane];
        code[response.fsp][response.lane] = landed;
        if (applied != response.step) begin
          clamps++;
          lane_clamps[response.lane]++;
          if (applied != 0) partial_clamps++;
          clamp_side[response.fsp][response.lane] = (response.step > 0) ? 1 : -1;
          delta_resp_sat[`FMP_OSC_CODE] = 1'b1;
        end else begin
          clamp_side[response.fsp][response.lane] = 0;
        end
        // a clamp in the current set point marks the lane, and a step that moved the code clears it
        if (applied != response.step && response.fsp == int'(cur_fsp)) begin
          model_mark[response.lane] = (response.step > 0) ? 1 : -1;
          marks_set++;
        end else if (applied != 0) begin
          if (model_mark[response.lane] != 0) marks_released++;
          model_mark[response.lane] = 0;
        end
      end
      delta_resp_valid = 1'b1;
      delta_resp_source = `FMP_SRC_OSC;
      delta_resp_lane = response.lane[`FMP_LANE_W-1:0];
      delta_resp_group = `FMP_GROUP_BYTE;
      delta_resp_mask[`FMP_OSC_CODE] = 1'b1;
      delta_resp_applied[`FMP_OSC_CODE*`FMP_DELTA_W+:`FMP_DELTA_W] = `FMP_DELTA_W'(applied);
      // the reference moves with the code
      model_ref[response.fsp][response.lane] += applied;
    end else if (rst_n && $urandom_range(19) == 0) begin
      delta_resp_valid = 1'b1;
      delta_resp_source = `FMP_SRC_RDC;
      delta_resp_lane = `FMP_LANE_W'($urandom_range(NUM_LANES - 1));
      delta_resp_group = `FMP_GROUP_RD;
      delta_resp_mask = CODES'($urandom);
      delta_resp_sat = CODES'($urandom);
      delta_resp_applied = {$urandom, $urandom};
    end
  end

  // measurement ends and served pulses
  int end_count = 0;
  int served_count = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (meas_end) end_count++;
      if (meas_served) served_count++;
      if (!clk_en) gated_cycles++;
    end
  end

  // requests never outside a window
  always @(negedge clk) begin
    if (rst_n && seq_req_valid && !meas_go) fail("sequence request outside a window");
    if (rst_n && seq_req_valid && seq_req_operand !== '0) fail("request with an operand");
  end

  // pipe_idle: never with a delta expected, presented or unanswered, and never low behind a stopped clock
  int idle_with_run = 0;
  int busy_cycles = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      bit deltas_due;
      deltas_due = (responses.size() != 0) || delta_valid;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (expected_delta[lane].size() != 0) deltas_due = 1;
      end
      if (pipe_idle && deltas_due) fail($sformatf("pipe_idle with a delta expected or unanswered (%0d %0d)", responses.size(), delta_valid));
      if (!pipe_idle && !clk_en) fail("pipe_idle low while the tracker's clock is stopped");
      if (pipe_idle && model_run_open) idle_with_run++;
      if (!pipe_idle) busy_cycles++;
    end
  end

  // Between windows the need is never below what the next measurement will
  // find. A discard (frequency change, low-power entry, or a commit that
  // concerns a set point of the build) leaves no run from its first cycle on,
  // also while the tracker's clock is stopped. The need lags a change of the
  // lengths or the run time by two cycles, so those cycles are left out.
  int need_checks = 0;
  int discard_need_checks = 0;
  int commit_need_checks = 0;
  logic [48:0] need_config_before[2];

  always @(negedge clk) begin
    logic [48:0] need_config;
    need_config = {cfg_osc_en, cfg_osc_run, cfg_start_len, cfg_read_len};
    if (rst_n && cfg_osc_en && !meas_go && need_config == need_config_before[0] &&
        need_config == need_config_before[1]) begin
      bit discarding;
      int required;
      discarding = meas_discard || lowpower_active || (bank_pending[NUM_FSP-1:0] != '0);
      required = (model_run_open && !discarding) ? model_need() : model_fresh_need();
      need_checks++;
      if (model_run_open && discarding) discard_need_checks++;
      if (bank_pending[NUM_FSP-1:0] != '0) commit_need_checks++;
      if (int'(meas_need) < required)
        fail($sformatf("need %0d below the %0d of the run the next measurement finds (discard %0d)", meas_need,
                       required, discarding));
    end
    need_config_before[1] = need_config_before[0];
    need_config_before[0] = need_config;
  end

  // The exponent in use is the current set point's bank's from the cycle in
  // which the set point or its flag moves to the other bank.
  int interval_switch_checks = 0;
  int lv_before = -1;

  always @(negedge clk) begin
    int lv;
    lv = lv_of(int'(cur_fsp));
    if (rst_n && cfg_osc_en && lv_before >= 0 && lv != lv_before && pipe_idle && !meas_go) begin
      interval_switch_checks++;
      if (int'(interval_exp) != clamp_interval(model_exp[lv]))
        fail($sformatf("interval %0d in the cycle of the switch to bank %0d, expected %0d", interval_exp, lv,
                       clamp_interval(model_exp[lv])));
    end
    lv_before = rst_n ? lv : -1;
  end

  // stimulus changes shortly after the edge, never at it
  // A window sized exactly to the need, whose budget falls by one every cycle
  // while the injector takes every sequence to its full declared length: the
  // request is answered one cycle after it is seen, and seq_done comes
  // LENGTH + 2 cycles after that decision, the latest the injector allows.
  bit exact = 0;
  longint request_cycle = 0;
  int exact_fresh = 0;
  int exact_steady = 0;

  task automatic tick(input int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #0.3;
      if (exact && win_budget != 0) win_budget = win_budget - 1'b1;
    end
  endtask

  task automatic idle_inputs();
    due = 1'b0;
    meas_go = 1'b0;
    meas_discard = 1'b0;
    lowpower_active = 1'b0;
    word_set_valid = 1'b0;
    word_set_lane = '0;
    word_set_group = '0;
    seq_req_ready = 1'b0;
    seq_done = 1'b0;
    seq_ok = 1'b0;
    seq_refused = 1'b0;
    ret_valid = '0;
    ret_req = '0;
    ret_rank = '0;
    ret_kind = '0;
    ret_center = '0;
  endtask

  // counts per channel and rank, drifting
  longint base_count[NUM_CHANNELS][NUM_RANKS];
  bit quiet = 0;
  int drift = 1;
  int fixed_fsp = -1;
  bit steady = 0;

  function automatic longint next_count(input int channel, input int rank);
    longint value = base_count[channel][rank];
    if (steady) return value;
    if (quiet) return (value >= 65535) ? 65534 : value + $urandom_range(2) - 1;
    value += (fixed_fsp >= 0) ? drift * (200 + $urandom_range(400)) : drift * ($urandom_range(300) - 50);
    if ($urandom_range(19) == 0) value += $urandom_range(4000) - 2000;
    if (value < 40) value = 40;
    if (value > 65535) value = 65535;
    // counts stay mostly between 300 and 8000, where a count step moves the delay by taps
    if (fixed_fsp < 0 && value > 8000 && drift > 0) drift = -1;
    if (fixed_fsp < 0 && value < 300 && drift < 0) drift = 1;
    if (fixed_fsp >= 0 && value > 8000) value = 8000;
    if (fixed_fsp >= 0 && value < 1000) value = 1000;
    base_count[channel][rank] = value;
    if ($urandom_range(29) == 0) return 1 + $urandom_range(60);
    return value;
  endfunction

  task automatic wait_request(output bit ended);
    int cycles = 0;
    ended = 0;
    while (!seq_req_valid) begin
      if (end_count != 0 && meas_end) begin
        ended = 1;
        return;
      end
      tick();
      if (++cycles > TIMEOUT) begin
        fail("no sequence request");
        ended = 1;
        return;
      end
    end
    request_cycle = cycle;
  endtask

  task automatic wait_end(input int ends_before, input bit expect_served, input int served_before);
    int cycles = 0;
    while (end_count == ends_before) begin
      tick();
      if (seq_req_valid) fail("request after the measurement should have ended");
      if (++cycles > TIMEOUT) begin
        fail("no meas_end");
        return;
      end
    end
    tick(1);
    if (end_count != ends_before + 1) fail("more than one meas_end");
    if (served_count != served_before + (expect_served ? 1 : 0)) begin
      fail($sformatf("meas_served count %0d, expected %0d", served_count,
                     served_before + (expect_served ? 1 : 0)));
    end
  endtask

  // plays one sequence; for a read, returns the counts of every enabled channel
  task automatic play(input int slot, input int rank, input bit ok, input bit zero,
                      inout bit stage_valid[NUM_PAIRS], inout longint stage_count[NUM_PAIRS]);
    int length = (slot == `FMP_SLOT_OSC_READ) ? int'(cfg_read_len) : int'(cfg_start_len);
    int spend = length / 2 + $urandom_range(length / 2);
    int zero_channel;
    do zero_channel = $urandom_range(NUM_CHANNELS - 1); while (!cfg_ch_en[zero_channel]);
    if (exact) tick();
    seq_req_ready = 1'b1;
    tick();
    seq_req_ready = 1'b0;
    if ($urandom_range(3) == 0 && fixed_fsp < 0) cur_fsp = cur_fsp + 1'b1;
    tick(2);
    if (slot == `FMP_SLOT_OSC_READ) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        longint count;
        if (!cfg_ch_en[c]) continue;
        count = (zero && c == zero_channel) ? 0 : next_count(c, rank);
        // a foreign return first now and then
        if (!exact && $urandom_range(3) == 0) begin
          if (ret_valid != '0) tick();
          ret_valid = '0;
          ret_valid[c] = 1'b1;
          ret_req[c*`FMP_REQ_W+:`FMP_REQ_W] = ($urandom_range(1) != 0) ? `FMP_REQ_RDC : `FMP_REQ_OSC;
          ret_kind[c*`FMP_KIND_W+:`FMP_KIND_W] =
              (ret_req[c*`FMP_REQ_W+:`FMP_REQ_W] == `FMP_REQ_OSC) ? `FMP_KIND_MODE_REG : `FMP_KIND_OSC_COUNT;
          ret_rank[c] = rank[0];
          ret_center[c*RD_W+:RD_W] = {$urandom, $urandom, $urandom};
          tick();
          ret_valid = '0;
        end
        ret_valid[c] = 1'b1;
        ret_req[c*`FMP_REQ_W+:`FMP_REQ_W] = `FMP_REQ_OSC;
        ret_kind[c*`FMP_KIND_W+:`FMP_KIND_W] = `FMP_KIND_OSC_COUNT;
        ret_rank[c] = rank[0];
        ret_center[c*RD_W+:RD_W] = {$urandom, $urandom, $urandom};
        ret_center[c*RD_W+:8] = count[7:0];
        ret_center[c*RD_W+9+:8] = count[15:8];
        if (ok && count != 0) begin
          stage_valid[c*NUM_RANKS+rank] = 1;
          stage_count[c*NUM_RANKS+rank] = count;
        end
        if (ok && count == 0) stage_valid[c*NUM_RANKS+rank] = 0;
        if ($urandom_range(1) == 0) begin
          tick();
          ret_valid = '0;
        end
      end
      tick();
      ret_valid = '0;
    end
    if (!exact && fixed_fsp < 0 && slot == `FMP_SLOT_OSC_START && $urandom_range(9) == 0) begin
      word_write($urandom_range(NUM_LANES - 1), 1 + $urandom_range(1));
      spend--;
    end
    if (exact) begin
      if (cycle > request_cycle + length + 2) fail("exact window: the returns took longer than the sequence");
      while (cycle < request_cycle + length + 2) tick();
    end else begin
      tick(spend > 4 ? spend - 4 : 0);
    end
    seq_done = 1'b1;
    seq_ok = ok;
    tick();
    seq_done = 1'b0;
    seq_ok = 1'b0;
  endtask

  // one window as the arbiter and the injector would run it
  task automatic window(input int variant);
    int ends_before = end_count;
    int served_before = served_count;
    int need = model_need();
    int fsp;
    bank_t bank;
    int parts[$];
    int chosen_part;
    int chosen_rank = $urandom_range(NUM_RANKS - 1);
    bit stage_valid[NUM_PAIRS];
    longint stage_count[NUM_PAIRS];
    bit any_zero = 0;
    bit commit_due = 0;
    longint last_start = -1;

    for (int p = 0; p < NUM_PAIRS; p++) stage_valid[p] = 0;
    if (model_run_open) begin
      parts = '{`FMP_SLOT_OSC_READ, `FMP_SLOT_OSC_START};
      steady_windows++;
      last_start = model_run_cycle;
    end else begin
      parts = '{`FMP_SLOT_OSC_START, `FMP_SLOT_OSC_READ, `FMP_SLOT_OSC_START};
      fresh_windows++;
    end
    chosen_part = $urandom_range(parts.size() - 1);
    if (variant == WIN_ZERO) chosen_part = model_run_open ? 0 : 1;
    if (variant == WIN_REFUSE_LATER && chosen_part == 0 && chosen_rank == 0) chosen_part = 1;

    cur_fsp = (fixed_fsp >= 0) ? `FMP_FSP_W'(fixed_fsp) : `FMP_FSP_W'($urandom_range(NUM_FSP - 1));
    fsp = int'(cur_fsp);
    bank = bank_of(fsp);
    // a short window stays short while an open run's wait counts down to the decision
    win_budget = (variant == WIN_SHORT) ? 16'(need - 6 - $urandom_range(need / 2)) :
        ($urandom_range(1) != 0) ? 16'hffff : 16'(need + $urandom_range(50));
    due = 1'b1;
    tick(1 + $urandom_range(3));
    meas_go = 1'b1;
    // the tracker decides in the cycle after it sees the go
    if (exact) win_budget = 16'(model_need() + 1);
    tick();
    if (exact && model_run_open) exact_steady++;
    if (exact && !model_run_open) exact_fresh++;

    if (variant == WIN_SHORT) begin
      wait_end(ends_before, 0, served_before);
      meas_go = 1'b0;
      due = 1'b0;
      return;
    end

    for (int part = 0; part < parts.size(); part++) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        bit ended;
        bit chosen = (part == chosen_part) && (rank == chosen_rank);
        bit first = (part == 0) && (rank == 0);
        wait_request(ended);
        if (ended) begin
          fail("measurement ended early");
          meas_go = 1'b0;
          due = 1'b0;
          return;
        end
        if (seq_req_slot !== parts[part][`FMP_SLOT_W-1:0]) begin
          fail($sformatf("slot %0d, expected %0d", seq_req_slot, parts[part]));
        end
        if (NUM_RANKS > 1 && seq_req_rank !== rank[0]) fail("request for the wrong rank");
        // the injector's fit: a rank 0 request needs room for every rank
        if (exact) begin
          int length = (parts[part] == `FMP_SLOT_OSC_READ) ? int'(cfg_read_len) : int'(cfg_start_len);
          int room = (NUM_RANKS > 1 && rank == 0) ? NUM_RANKS * length : length;
          bit final_start = !model_run_open && (part == parts.size() - 1);
          if (int'(win_budget) < room && !final_start)
            fail($sformatf("exact window: slot %0d rank %0d needs %0d with %0d left", parts[part], rank, room,
                           win_budget));
          // the final OSC_START of a fresh measurement is outside the need
          if (int'(win_budget) < room && final_start) begin
            seq_refused = 1'b1;
            tick();
            seq_refused = 1'b0;
            model_run_open = 0;
            wait_end(ends_before, 1, served_before);
            if (commit_due) model_commit(fsp, bank, stage_valid, stage_count);
            meas_go = 1'b0;
            due = 1'b0;
            windows_served++;
            return;
          end
        end
        if (parts[part] == `FMP_SLOT_OSC_READ && rank == 0 && last_start >= 0 &&
            cycle - last_start < longint'(cfg_osc_run)) begin
          fail($sformatf("read-back %0d cycles after the start, run time %0d",
                         cycle - last_start, cfg_osc_run));
        end
        if (!exact) tick($urandom_range(2));
        if (variant == WIN_DISCARD && chosen) begin
          meas_discard = 1'b1;
          tick();
          meas_discard = 1'b0;
        end
        if ((variant == WIN_REFUSE_FIRST && first) || (variant == WIN_REFUSE_LATER && chosen)) begin
          seq_refused = 1'b1;
          tick();
          seq_refused = 1'b0;
          if (!first) model_run_open = 0;
          wait_end(ends_before, !first && (part == parts.size() - 1), served_before);
          if (commit_due) model_commit(fsp, bank, stage_valid, stage_count);
          meas_go = 1'b0;
          due = (first || part != parts.size() - 1);
          return;
        end
        play(parts[part], rank, !(variant == WIN_FAIL && chosen),
             (variant == WIN_ZERO) && (part == chosen_part) && (rank == chosen_rank),
             stage_valid, stage_count);
        if ((variant == WIN_FAIL || variant == WIN_DISCARD) && chosen) begin
          model_run_open = 0;
          wait_end(ends_before, 1, served_before);
          if (commit_due) model_commit(fsp, bank, stage_valid, stage_count);
          meas_go = 1'b0;
          due = 1'b0;
          windows_served++;
          return;
        end
        if (parts[part] == `FMP_SLOT_OSC_START && rank == NUM_RANKS - 1) last_start = cycle;
      end
      if (parts[part] == `FMP_SLOT_OSC_READ) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (!cfg_ch_en[p/NUM_RANKS]) stage_valid[p] = 0;
        end
        any_zero = (variant == WIN_ZERO);
        commit_due = 1;
        if (any_zero) begin
          model_run_open = 0;
          wait_end(ends_before, 1, served_before);
          model_commit(fsp, bank, stage_valid, stage_count);
          meas_go = 1'b0;
          due = 1'b0;
          windows_served++;
          return;
        end
      end
    end
    model_run_open = 1;
    model_run_cycle = last_start;
    wait_end(ends_before, 1, served_before);
    model_commit(fsp, bank, stage_valid, stage_count);
    meas_go = 1'b0;
    due = 1'b0;
    windows_served++;
  endtask

  // the exponent of the current set point's bank
  task automatic check_interval();
    int lv = lv_of(int'(cur_fsp));
    if (int'(interval_exp) != clamp_interval(model_exp[lv])) begin
      fail($sformatf("interval %0d, expected %0d (bank %0d)", interval_exp, clamp_interval(model_exp[lv]), lv));
      model_exp[lv] = int'(interval_exp);
    end
  endtask

  // settle: every delta taken and answered, the pipeline empty
  task automatic quiesce();
    int cycles = 0;
    bit pending = 1;
    while (pending) begin
      pending = drain_busy || responses.size() != 0 || delta_valid;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (expected_delta[lane].size() != 0) pending = 1;
      end
      tick();
      if (++cycles > TIMEOUT) begin
        fail("tracker never drained");
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (expected_delta[lane].size() != 0) begin
            fail($sformatf("lane %0d still expects %0d deltas", lane, expected_delta[lane].size()));
            expected_delta[lane].delete();
          end
        end
        return;
      end
    end
    tick(3);
    check_interval();
    cycles = 0;
    while (!pipe_idle) begin
      tick();
      if (++cycles > 8) begin
        fail("pipe_idle low with the tracker drained");
        break;
      end
    end
  endtask

  task automatic check_need();
    int expected = model_need();
    if (model_run_open && cycle < model_run_cycle + longint'(cfg_osc_run) + 4) return;
    if (int'(meas_need) != expected) fail($sformatf("need %0d, expected %0d", meas_need, expected));
  endtask

  // every enabled channel and rank counts as if its delay were the given taps
  task automatic set_delay(input int fsp, input int taps);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) base_count[c][r] = bank_of(fsp).scale / (taps * 256);
    end
  endtask

  task automatic hold_windows(input int count);
    repeat (count) begin
      quiesce();
      check_need();
      window(WIN_NORMAL);
      quiesce();
      check_need();
      tick(int'(cfg_osc_run) + $urandom_range(100));
    end
  endtask

  // filter of every enabled pair within a quarter tap of its steady delay
  function automatic bit filters_settled(input int fsp);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      longint target;
      if (!cfg_ch_en[p/NUM_RANKS]) continue;
      target = bank_of(fsp).scale / base_count[p/NUM_RANKS][p%NUM_RANKS];
      if (model_filter[fsp][p] > target + 64 || model_filter[fsp][p] < target - 64) return 0;
    end
    return 1;
  endfunction

  // Byte 0 of every pair starts near a limit of its code and byte 1 in the
  // middle. The delay drives byte 0 into the limit and on past it, where the
  // lane's mark must hold back every further step while byte 1 goes on
  // stepping. A set-point change drops the marks, so byte 0 is sent one more
  // step, which clamps again. A whole-word write then moves byte 0 back from
  // the limit, and the reload drops the mark, so byte 0 must step on as the
  // delay pushes further, until it clamps again. Then the delay turns, byte 0
  // must leave the limit
  // in the first measurement that puts the filter the hysteresis inside it,
  // and every code must end within the hysteresis of its load value plus the
  // filter's change since the load.
  task automatic clamp_turn(input bit upper);
    int fsp;
    int offset[NUM_LANES];
    int windows;
    bit quiet_window;
    int limit = upper ? 255 : 0;
    int side = upper ? 1 : -1;
    longint hysteresis;
    int clamps_before[NUM_LANES];
    int held_before[NUM_LANES];
    int deltas_before[NUM_LANES];
    int own_at_clamp[NUM_LANES];
    int other_at_clamp[NUM_LANES];
    bit marked[NUM_LANES];
    if (fixed_fsp < 0) fixed_fsp = $urandom_range(NUM_FSP - 1);
    fsp = fixed_fsp;
    hysteresis = threshold(bank_of(fsp));
    quiet = 0;
    steady = 1;
    stale_rate = 0;

    // fresh references at 30 taps
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!cfg_ch_en[p/NUM_RANKS]) continue;
      word_write(2 * p, `FMP_GROUP_BYTE);
      code[fsp][2*p] = upper ? 250 : 5;
      code[fsp][2*p+1] = 128;
    end
    set_delay(fsp, 30);
    hold_windows(2);
    for (int lane = 0; lane < NUM_LANES; lane++) offset[lane] = code[fsp][lane] - int'(model_ref[fsp][lane]);

    // past the limit
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      clamps_before[lane] = lane_clamps[lane];
      held_before[lane] = lane_held[lane];
      marked[lane] = 0;
    end
    set_delay(fsp, upper ? 60 : 12);
    repeat (8) begin
      hold_windows(1);
      for (int lane = 0; lane < NUM_LANES; lane += 2) begin
        if (marked[lane] || lane_clamps[lane] == clamps_before[lane]) continue;
        marked[lane] = 1;
        own_at_clamp[lane] = lane_deltas[lane];
        other_at_clamp[lane] = lane_deltas[lane+1];
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane += 2) begin
      if (!cfg_ch_en[lane/(2*NUM_RANKS)]) continue;
      if (code[fsp][lane] != limit) fail($sformatf("clamp phase: lane %0d code %0d, expected %0d", lane,
                                                   code[fsp][lane], limit));
      if (!marked[lane]) begin
        fail($sformatf("clamp phase: lane %0d never clamped", lane));
        continue;
      end
      if (lane_clamps[lane] != clamps_before[lane] + 1)
        fail($sformatf("clamp phase: lane %0d clamped %0d times, expected once", lane,
                       lane_clamps[lane] - clamps_before[lane]));
      if (lane_deltas[lane] != own_at_clamp[lane])
        fail($sformatf("clamp phase: lane %0d sent %0d deltas after its clamp", lane,
                       lane_deltas[lane] - own_at_clamp[lane]));
      if (lane_held[lane] == held_before[lane])
        fail($sformatf("clamp phase: the drift never pushed lane %0d past its limit", lane));
      if (lane_deltas[lane+1] == other_at_clamp[lane])
        fail($sformatf("clamp phase: lane %0d took no step while lane %0d was marked", lane + 1, lane));
    end

    // a set-point change, as a frequency change makes it, drops every mark
    if (NUM_FSP > 1) begin
      for (int lane = 0; lane < NUM_LANES; lane++) clamps_before[lane] = lane_clamps[lane];
      due = 1'b1;
      cur_fsp = `FMP_FSP_W'((fsp + 1) % NUM_FSP);
      meas_discard = 1'b1;
      tick();
      meas_discard = 1'b0;
      model_run_open = 0;
      tick(2);
      cur_fsp = `FMP_FSP_W'(fsp);
      tick(3);
      due = 1'b0;
      hold_windows(1);
      for (int lane = 0; lane < NUM_LANES; lane += 2) begin
        int beyond;
        if (!cfg_ch_en[lane/(2*NUM_RANKS)]) continue;
        beyond = side * (offset[lane] + int'(rounded(model_filter[fsp][lane/2])) - limit);
        if (beyond >= hysteresis && lane_clamps[lane] != clamps_before[lane] + 1)
          fail($sformatf("set-point change: lane %0d clamped %0d times, expected once", lane,
                         lane_clamps[lane] - clamps_before[lane]));
      end
    end

    // a write of byte 0 and the reload that follows drop the mark
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!cfg_ch_en[p/NUM_RANKS]) continue;
      word_write(2 * p, `FMP_GROUP_BYTE);
      code[fsp][2*p] = limit - side * 6;
    end
    hold_windows(1);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      offset[lane] = code[fsp][lane] - int'(model_ref[fsp][lane]);
      deltas_before[lane] = lane_deltas[lane];
      clamps_before[lane] = lane_clamps[lane];
    end
    set_delay(fsp, upper ? 80 : 1);
    windows = 0;
    do begin
      hold_windows(1);
      windows++;
      quiet_window = 1;
      for (int lane = 0; lane < NUM_LANES; lane += 2) begin
        if (cfg_ch_en[lane/(2*NUM_RANKS)] && lane_clamps[lane] == clamps_before[lane]) quiet_window = 0;
      end
    end while (!quiet_window && windows < 40);
    for (int lane = 0; lane < NUM_LANES; lane += 2) begin
      if (!cfg_ch_en[lane/(2*NUM_RANKS)]) continue;
      if (lane_deltas[lane] == deltas_before[lane])
        fail($sformatf("rewrite: lane %0d took no step after its reload", lane));
      if (lane_clamps[lane] == clamps_before[lane])
        fail($sformatf("rewrite: lane %0d did not reach its limit again", lane));
    end

    // and back, until the filters have settled and a measurement sends no delta
    set_delay(fsp, upper ? 10 : 40);
    windows = 0;
    do begin
      int deltas_before = deltas_seen;
      hold_windows(1);
      windows++;
      quiet_window = (deltas_seen == deltas_before);
      for (int lane = 0; lane < NUM_LANES; lane += 2) begin
        int margin;
        if (!cfg_ch_en[lane/(2*NUM_RANKS)] || code[fsp][lane] != limit) continue;
        margin = side * (limit - offset[lane] - int'(rounded(model_filter[fsp][lane/2])));
        if (margin >= hysteresis)
          fail($sformatf("turn: lane %0d held at %0d with the filter %0d taps inside", lane, limit, margin));
      end
    end while (!(filters_settled(fsp) && quiet_window) && windows < 150);
    if (!quiet_window || !filters_settled(fsp)) fail("clamp phase: the codes did not settle");
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int expected;
      if (!cfg_ch_en[lane/(2*NUM_RANKS)]) continue;
      expected = offset[lane] + int'(rounded(model_filter[fsp][lane/2]));
      if (code[fsp][lane] - expected >= hysteresis || expected - code[fsp][lane] >= hysteresis)
        fail($sformatf("clamp phase: lane %0d code %0d after the turn, expected %0d within %0d", lane,
                       code[fsp][lane], expected, hysteresis - 1));
    end
    steady = 0;
  endtask

  // A commit of the bank registers at an idle pipeline, as the register block
  // makes it: every set point whose flag changes, and every set point (by the
  // new flags) of a bank whose K changes, is invalidated and the open run is
  // discarded. Other changes invalidate nothing. The flag of an absent set
  // point is passed on as pending, as an unmasked register block would, and
  // must change nothing.
  int csr_commits = 0;
  int bank_invalidations = 0;
  int gated_pending = 0;
  int absent_commits = 0;

  task automatic csr_commit(input logic [`FMP_MAX_FSP-1:0] lv_fsp, input logic [31:0] scale,
                            input logic [31:0] lv_scale, input bit retune);
    logic [`FMP_MAX_FSP-1:0] concerned = '0;
    logic [`FMP_MAX_FSP-1:0] pending;
    int cycles = 0;
    while (!pipe_idle) begin
      tick();
      if (++cycles > TIMEOUT) begin
        fail("pipe_idle never rose for a commit");
        break;
      end
    end
    for (int f = 0; f < NUM_FSP; f++) begin
      if (lv_fsp[f] != cfg_osc_lv_fsp[f]) concerned[f] = 1'b1;
      if (lv_fsp[f] && lv_scale != cfg_osc_lv_scale) concerned[f] = 1'b1;
      if (!lv_fsp[f] && scale != cfg_osc_scale) concerned[f] = 1'b1;
    end
    pending = concerned;
    for (int f = NUM_FSP; f < `FMP_MAX_FSP; f++) begin
      if (lv_fsp[f] != cfg_osc_lv_fsp[f]) begin
        pending[f] = 1'b1;
        absent_commits++;
      end
    end
    if (verbose) $display("%0t commit flags %b -> %b, set points %b", $time, cfg_osc_lv_fsp, lv_fsp, concerned);
    cfg_osc_lv_fsp = lv_fsp;
    cfg_osc_scale = scale;
    cfg_osc_lv_scale = lv_scale;
    if (retune) random_filters();
    csr_commits++;
    bank_commit_mask = pending;
    tick();
    bank_commit_mask = '0;
    for (int f = 0; f < NUM_FSP; f++) begin
      if (!concerned[f]) continue;
      for (int p = 0; p < NUM_PAIRS; p++) model_loaded[f][p] = 0;
    end
    if (concerned != '0) begin
      bank_invalidations++;
      model_run_open = 0;
      tick();
      if (!clk_en && bank_change) gated_pending++;
    end
  endtask

  // filter parameters, different in the two banks
  function automatic void random_filters();
    cfg_osc_coef = 16'(16'h2000 + $urandom_range(16'hd000));
    do cfg_osc_lv_coef = 16'(16'h2000 + $urandom_range(16'hd000)); while (cfg_osc_lv_coef == cfg_osc_coef);
    cfg_osc_hysteresis = 8'(1 + $urandom_range(2));
    cfg_osc_lv_hysteresis = 8'(1 + cfg_osc_hysteresis % 3);
    cfg_osc_rate_mark = 16'(32 + $urandom_range(200));
    do cfg_osc_lv_rate_mark = 16'(32 + $urandom_range(200)); while (cfg_osc_lv_rate_mark == cfg_osc_rate_mark);
  endfunction

  function automatic logic [31:0] random_scale(input bit lv);
    return lv ? 32'h0050_0000 + 32'($urandom_range(32'h004f_ffff)) :
        32'h0040_0000 + 32'($urandom_range(32'h003f_ffff));
  endfunction

  // random flags with at least one set point in each bank
  function automatic logic [`FMP_MAX_FSP-1:0] random_flags();
    logic [`FMP_MAX_FSP-1:0] flags = '0;
    int lv = $urandom_range(NUM_FSP - 1);
    int nominal;
    do nominal = $urandom_range(NUM_FSP - 1); while (nominal == lv);
    for (int f = 0; f < NUM_FSP; f++) flags[f] = $urandom_range(1);
    flags[lv] = 1'b1;
    flags[nominal] = 1'b0;
    return flags;
  endfunction

  task automatic random_commit();
    logic [`FMP_MAX_FSP-1:0] flags = cfg_osc_lv_fsp;
    logic [31:0] scale = cfg_osc_scale;
    logic [31:0] lv_scale = cfg_osc_lv_scale;
    bit retune = 0;
    case ($urandom_range(5))
      0: flags[$urandom_range(NUM_FSP - 1)] ^= 1'b1;
      5: flags[$urandom_range(`FMP_MAX_FSP - 1)] ^= 1'b1;
      1: scale = random_scale(0);
      2: lv_scale = random_scale(1);
      3: retune = 1;
      default: ;
    endcase
    csr_commit(flags, scale, lv_scale, retune);
  endtask

  // first set point of a bank
  function automatic int fsp_in_bank(input int lv);
    for (int f = 0; f < NUM_FSP; f++) begin
      if (lv_of(f) == lv) return f;
    end
    return -1;
  endfunction

  // A nominal and a low-voltage set point take turns, each on its own bank.
  // Still counts on the nominal one back its exponent off to MAX, and a delay
  // that swings by 40 taps on the other holds its own at MIN. Every switch,
  // with a run open and with or without the discard of a frequency change,
  // must show the exponent of the new set point's bank at once.
  int exp_restores = 0;

  task automatic switch_fsp(input int fsp, input bit with_discard);
    int exp_before = int'(interval_exp);
    fixed_fsp = fsp;
    cur_fsp = `FMP_FSP_W'(fsp);
    if (with_discard) begin
      meas_discard = 1'b1;
      tick();
      meas_discard = 1'b0;
      model_run_open = 0;
    end
    tick(2);
    check_interval();
    if (int'(interval_exp) != exp_before) exp_restores++;
  endtask

  task automatic bank_turns();
    int nominal;
    int low;
    csr_commit(random_flags(), cfg_osc_scale, cfg_osc_lv_scale, 0);
    nominal = fsp_in_bank(0);
    low = fsp_in_bank(1);
    stale_rate = 0;
    steady = 1;
    for (int turn = 0; turn < 4; turn++) begin
      switch_fsp(nominal, turn[0]);
      if (turn > 0 && int'(interval_exp) != int'(cfg_osc_int_max)) fail("nominal exponent not restored");
      set_delay(nominal, 30);
      // at least one measurement, so that the tracker's clock sees the change
      for (int w = 0; w == 0 || (w < 80 && int'(interval_exp) != int'(cfg_osc_int_max)); w++) hold_windows(1);
      if (int'(interval_exp) != int'(cfg_osc_int_max))
        fail($sformatf("nominal exponent %0d after still counts", interval_exp));
      switch_fsp(low, turn[1]);
      if (turn > 0 && int'(interval_exp) != int'(cfg_osc_int_min)) fail("low-voltage exponent not restored");
      for (int w = 0; w < 12; w++) begin
        set_delay(low, (w % 2 == 0) ? 60 : 20);
        hold_windows(1);
      end
      if (int'(interval_exp) != int'(cfg_osc_int_min))
        fail($sformatf("low-voltage exponent %0d after a fast drift", interval_exp));
    end
    switch_fsp(nominal, 1);
    if (int'(interval_exp) != int'(cfg_osc_int_max)) fail("nominal exponent not restored");
    steady = 0;
    fixed_fsp = -1;
  endtask

  // With counts held still, a commit of each kind: the ones that concern the
  // measured set point reload it without a delta and restart the run, the
  // others leave it loaded. No code may move.
  task automatic bank_commits();
    int fsp;
    int codes[NUM_LANES];
    int loads_before;
    int pairs = 0;
    logic [15:0] run_before = cfg_osc_run;
    for (int p = 0; p < NUM_PAIRS; p++) pairs += cfg_ch_en[p/NUM_RANKS];
    // a run time long enough for a commit while it counts; the open run goes first
    meas_discard = 1'b1;
    tick();
    meas_discard = 1'b0;
    model_run_open = 0;
    cfg_osc_run = 16'd400;
    fsp = $urandom_range(NUM_FSP - 1);
    fixed_fsp = fsp;
    cur_fsp = `FMP_FSP_W'(fsp);
    steady = 1;
    stale_rate = 0;
    // a reload puts every filter exactly on its delay
    for (int p = 0; p < NUM_PAIRS; p++) word_write(2 * p, `FMP_GROUP_BYTE);
    hold_windows(2);
    for (int kind = 0; kind < 8; kind++) begin
      logic [`FMP_MAX_FSP-1:0] flags = cfg_osc_lv_fsp;
      logic [31:0] scale = cfg_osc_scale;
      logic [31:0] lv_scale = cfg_osc_lv_scale;
      bit own;
      bit clock_stopped;
      case (kind)
        0: flags[fsp] ^= 1'b1;
        1: if (flags[fsp]) lv_scale = lv_scale + (lv_scale >> 3); else scale = scale + (scale >> 3);
        2: if (flags[fsp]) scale = scale + (scale >> 3); else lv_scale = lv_scale + (lv_scale >> 3);
        3: flags[fsp] ^= 1'b1;
        7: if (NUM_FSP < `FMP_MAX_FSP) flags[`FMP_MAX_FSP-1] ^= 1'b1;
        default: ;
      endcase
      own = (kind <= 1) || (kind == 3);
      // half the commits come while the run timer keeps the clock running,
      // the others once it has stopped
      clock_stopped = (kind % 2 == 0);
      quiesce();
      window(WIN_NORMAL);
      quiesce();
      if (clock_stopped) tick(int'(cfg_osc_run) + 20);
      for (int lane = 0; lane < NUM_LANES; lane++) codes[lane] = code[fsp][lane];
      loads_before = bank_loads[0] + bank_loads[1];
      if (!model_run_open) fail("no run open before the commit");
      if (clock_stopped == clk_en) fail($sformatf("commit kind %0d: clock enable %0d", kind, clk_en));
      csr_commit(flags, scale, lv_scale, kind == 4);
      if (kind != 2 && model_run_open == own) fail($sformatf("commit kind %0d: run left %0d", kind, model_run_open));
      tick(4);
      check_need();
      tick(int'(cfg_osc_run));
      hold_windows(2);
      if ((bank_loads[0] + bank_loads[1] - loads_before) != (own ? pairs : 0))
        fail($sformatf("commit kind %0d: %0d loads, expected %0d", kind, bank_loads[0] + bank_loads[1] - loads_before,
                       own ? pairs : 0));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (code[fsp][lane] != codes[lane]) fail($sformatf("commit kind %0d: lane %0d code moved", kind, lane));
      end
    end
    meas_discard = 1'b1;
    tick();
    meas_discard = 1'b0;
    model_run_open = 0;
    cfg_osc_run = run_before;
    steady = 0;
    fixed_fsp = -1;
  endtask

  int num_windows = 200;

  initial begin
    int seed_value;
    if ($value$plusargs("windows=%d", num_windows)) begin
    end
    verbose = $test$plusargs("verbose");
    idle_inputs();
    delta_resp_valid = 1'b0;
    delta_resp_source = '0;
    cfg_osc_en = 1'b0;
    cfg_ch_en = '1;
    if (NUM_CHANNELS > 1) cfg_ch_en[$urandom_range(NUM_CHANNELS - 1)] = 1'b0;
    cfg_osc_run = 16'(40 + $urandom_range(200));
    cfg_osc_scale = random_scale(0);
    random_filters();
    cfg_osc_int_min = 5'd12;
    cfg_osc_int_max = 5'd18;
    cfg_osc_lv_fsp = random_flags();
    cfg_osc_lv_scale = random_scale(1);
    bank_commit_mask = '0;
    cfg_start_len = 16'(8 + $urandom_range(24));
    cfg_read_len = 16'(16 + $urandom_range(24));
    cur_fsp = '0;
    win_budget = '1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) base_count[c][r] = 300 + $urandom_range(6000);
    end
    model_clear();
    model_unmark_all();
    for (int f = 0; f < NUM_FSP; f++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        code[f][lane] = ($urandom_range(3) == 0) ? $urandom_range(6) : 20 + $urandom_range(215);
        clamp_side[f][lane] = 0;
      end
    end

    rst_n = 1'b0;
    tick(6);
    rst_n = 1'b1;
    tick(4);
    cfg_osc_en = 1'b1;
    tick(2);

    for (int w = 0; w < num_windows; w++) begin
      int pick;
      int variant;
      if (w % 40 == 20) quiet = 1;
      if (w % 40 == 0) quiet = 0;
      if (w % 20 == 10) drift = -drift;
      // a stretch on one set point with codes near a limit and quick turns
      if (w == num_windows - 100) begin
        fixed_fsp = $urandom_range(NUM_FSP - 1);
        stale_rate = 0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          code[fixed_fsp][lane] = (drift > 0) ? $urandom_range(5) : 250 + $urandom_range(5);
        end
      end
      if (w >= num_windows - 100 && w % 8 == 0) drift = -drift;
      pick = $urandom_range(99);
      variant = (pick < 70) ? WIN_NORMAL : (pick < 74) ? WIN_REFUSE_FIRST :
          (pick < 78) ? WIN_REFUSE_LATER : (pick < 83) ? WIN_FAIL : (pick < 88) ? WIN_ZERO :
          (pick < 93) ? WIN_SHORT : WIN_DISCARD;
      // the clamp stretch takes whole measurements, so that its codes swing back
      if (fixed_fsp >= 0) variant = WIN_NORMAL;
      quiesce();
      check_need();
      // every fifth normal window is sized exactly, once the need has settled
      exact = (variant == WIN_NORMAL) && (w % 5 == 2) &&
          (!model_run_open || cycle > model_run_cycle + longint'(cfg_osc_run) + 4);
      if (verbose) $display("%0t window %0d variant %0d run_open %0d", $time, w, variant, model_run_open);
      window(variant);
      exact = 0;
      if ($urandom_range(9) == 0 && fixed_fsp < 0) begin
        tick($urandom_range(30));
        word_write($urandom_range(NUM_LANES - 1), 1 + $urandom_range(1));
      end
      quiesce();
      check_need();

      // events between windows; the clamp stretch keeps its references, so
      // that a clamped lane turns back from the reference it clamped at
      pick = $urandom_range(99);
      if (fixed_fsp >= 0 && (pick < 10 || (pick >= 20 && pick < 30))) pick = 99;
      if (pick < 10) begin
        word_write($urandom_range(NUM_LANES - 1), $urandom_range(2));
      end else if (pick < 15) begin
        meas_discard = 1'b1;
        tick();
        meas_discard = 1'b0;
        model_run_open = 0;
      end else if (pick < 20) begin
        lowpower_active = 1'b1;
        tick(5 + $urandom_range(50));
        lowpower_active = 1'b0;
        model_run_open = 0;
      end else if (pick < 22) begin
        cfg_osc_en = 1'b0;
        tick(4 + $urandom_range(10));
        if (!pipe_idle) fail("pipe_idle low with tracking off");
        cfg_osc_en = 1'b1;
        model_clear();
      end else if (pick < 30) begin
        random_commit();
      end
      // start the next window early now and then, inside the run
      if ($urandom_range(3) != 0) tick(int'(cfg_osc_run) + $urandom_range(100));
      else tick($urandom_range(20));
    end
    quiesce();
    bank_turns();
    bank_commits();
    clamp_turn(1'b1);
    clamp_turn(1'b0);

    // a need past the timer's width reads as its largest value
    begin
      logic [15:0] start_len = cfg_start_len;
      logic [15:0] read_len = cfg_read_len;
      cfg_start_len = 16'(40000 + $urandom_range(20000));
      cfg_read_len = 16'(30000 + $urandom_range(30000));
      tick(4);
      if (model_need() != 65535 || meas_need != 16'hffff)
        fail($sformatf("need %0d with lengths %0d and %0d, expected 65535", meas_need, cfg_start_len,
                       cfg_read_len));
      cfg_start_len = start_len;
      cfg_read_len = read_len;
      tick(4);
      check_need();
    end

    $display("osc tracker: %0d windows served (%0d fresh, %0d steady), %0d loads, %0d updates, %0d deltas",
             windows_served, fresh_windows, steady_windows, loads, updates, deltas_seen);
    $display("osc tracker: %0d stale steps, %0d saturated delays, %0d halvings, %0d doublings, %0d gated cycles",
             stale_steps, saturated_delays, halvings, doublings, gated_cycles);
    $display("osc tracker: %0d clamped steps (%0d moved the code), %0d turn-backs after a clamp", clamps,
             partial_clamps, turn_backs);
    $display("osc tracker: %0d marks set, %0d released by a step back, %0d steps held back by a mark", marks_set,
             marks_released, held_steps);
    $display("osc tracker: windows sized exactly to the need %0d fresh, %0d steady", exact_fresh, exact_steady);
    $display("osc tracker: loads %0d nominal, %0d low-voltage; updates %0d nominal, %0d low-voltage", bank_loads[0],
             bank_loads[1], bank_updates[0], bank_updates[1]);
    $display("osc tracker: %0d commits, %0d invalidating (%0d pending behind a stopped clock), %0d exponent restores",
             csr_commits, bank_invalidations, gated_pending, exp_restores);
    $display("osc tracker: %0d commits of an absent set point's flag", absent_commits);
    $display("osc tracker: %0d cycles idle with a run open, %0d cycles with the pipeline busy", idle_with_run,
             busy_cycles);
    $display("osc tracker: need checked in %0d cycles, %0d discarding an open run, %0d with a commit pending",
             need_checks, discard_need_checks, commit_need_checks);
    $display("osc tracker: exponent checked in the cycle of %0d bank switches", interval_switch_checks);
    if (deltas_seen == 0 || updates == 0 || loads == 0 || stale_steps == 0 || halvings == 0 ||
        doublings == 0 || saturated_delays == 0 || fresh_windows == 0 || steady_windows == 0 ||
        clamps == partial_clamps || partial_clamps == 0 || turn_backs == 0 || exact_fresh == 0 || exact_steady == 0 ||
        marks_set == 0 || marks_released == 0 || held_steps == 0 ||
        gated_cycles == 0 || bank_loads[0] == 0 || bank_loads[1] == 0 || bank_updates[0] == 0 ||
        bank_updates[1] == 0 || bank_invalidations == 0 || gated_pending == 0 || exp_restores == 0 ||
        idle_with_run == 0 || busy_cycles == 0 || discard_need_checks == 0 || commit_need_checks == 0 ||
        interval_switch_checks == 0 || (NUM_FSP < `FMP_MAX_FSP && absent_commits == 0)) begin
      fail("a case was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (20_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
