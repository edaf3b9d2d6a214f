`include "fmp_defs.vh"

module tb_retrain;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int LANES_PER_CH = NUM_LANES / NUM_CHANNELS;
  localparam int NUM_ENTRIES = NUM_FSP * NUM_CHANNELS;
  localparam logic [3:0] CH_ALL = 4'((1 << NUM_CHANNELS) - 1);
  localparam int SETTLE = 8;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // stimulus
  logic cfg_ca_track_en = 1'b0;
  logic [7:0] cfg_ca_drift = 8'd4;
  logic [4:0] cfg_ca_max_exp = 5'd0;
  logic [7:0] cfg_ca_span = 8'd4;
  logic [3:0] cfg_ca_step = 4'd1;
  logic [15:0] cfg_retrain_backoff = 16'd40;
  logic [3:0] cfg_retrain_strikes = 4'd3;
  logic [23:0] cfg_retrain_age_max = 24'h100000;
  logic [15:0] cfg_tphymstr_window = 16'd2048;
  logic [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len = '0;
  logic [NUM_CHANNELS-1:0] cfg_ch_en = '1;
  logic commit_done = 1'b0;
  logic [3:0] req_set = 4'd0;
  logic [3:0] arm_set = 4'd0;
  logic [`FMP_FSP_W-1:0] cur_fsp = '0;
  logic [`FMP_PACE_W-1:0] pace_count = '0;
  logic filt_toggle = 1'b0;
  logic [`FMP_FSP_W-1:0] filt_fsp = '0;
  logic [`FMP_CH_W-1:0] filt_ch = '0;
  logic [`FMP_RANK_W-1:0] filt_rank = '0;
  logic [8:0] filt_taps = '0;
  logic filt_load = 1'b0;
  logic word_set_valid = 1'b0;
  logic word_set_apb = 1'b0;
  logic [`FMP_FSP_W-1:0] word_set_fsp = '0;
  logic [`FMP_LANE_W-1:0] word_set_lane = '0;
  logic [`FMP_GROUP_SEL_W-1:0] word_set_group = '0;
  logic fw_start = 1'b0;
  logic [2:0] fw_program = 3'd0;
  logic [15:0] fw_lanes = 16'hffff;
  logic train_busy = 1'b0;
  logic train_start_held = 1'b0;
  logic train_clean = 1'b0;

  wire start_pulse;
  wire [2:0] start_program;
  wire [15:0] start_lanes;
  wire start_relative;
  wire retrain_active;
  wire fw_held;
  wire [3:0] due;
  wire [3:0] disarmed;
  wire [15:0] strikes;
  wire busy;
  wire nofit;
  wire err_retrain;
  wire err_retrain_late;
  wire err_config;

  fmp_retrain #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ca_track_en(cfg_ca_track_en),
      .cfg_ca_drift(cfg_ca_drift),
      .cfg_ca_max_exp(cfg_ca_max_exp),
      .cfg_ca_span(cfg_ca_span),
      .cfg_ca_step(cfg_ca_step),
      .cfg_retrain_backoff(cfg_retrain_backoff),
      .cfg_retrain_strikes(cfg_retrain_strikes),
      .cfg_retrain_age_max(cfg_retrain_age_max),
      .cfg_tphymstr_window(cfg_tphymstr_window),
      .cfg_slot_len(cfg_slot_len),
      .cfg_ch_en(cfg_ch_en),
      .commit_done(commit_done),
      .req_set(req_set),
      .arm_set(arm_set),
      .cur_fsp(cur_fsp),
      .pace_count(pace_count),
      .filt_toggle(filt_toggle),
      .filt_fsp(filt_fsp),
      .filt_ch(filt_ch),
      .filt_rank(filt_rank),
      .filt_taps(filt_taps),
      .filt_load(filt_load),
      .word_set_valid(word_set_valid),
      .word_set_apb(word_set_apb),
      .word_set_fsp(word_set_fsp),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .fw_start(fw_start),
      .fw_program(fw_program),
      .fw_lanes(fw_lanes),
      .train_busy(train_busy),
      .train_start_held(train_start_held),
      .train_clean(train_clean),
      .start_pulse(start_pulse),
      .start_program(start_program),
      .start_lanes(start_lanes),
      .start_relative(start_relative),
      .retrain_active(retrain_active),
      .fw_held(fw_held),
      .due(due),
      .disarmed(disarmed),
      .strikes(strikes),
      .busy(busy),
      .nofit(nofit),
      .err_retrain(err_retrain),
      .err_retrain_late(err_retrain_late),
      .err_config(err_config)
  );

  // bookkeeping
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // free-running pacing counter, as the latency timers keep it
  bit pace_run = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) pace_count <= '0;
    else if (pace_run) pace_count <= pace_count + 1'b1;
  end

  // sequencer stand-in: takes a start when idle, sometimes holds it a few cycles first, runs for
  // seq_len cycles and ends with seq_clean
  typedef struct {
    int cycle;
    logic [2:0] train_program;
    logic [15:0] lanes;
    logic relative;
  } start_t;

  start_t taken[$];
  int seq_len = 30;
  bit seq_clean = 1'b1;
  bit seq_hold = 1'b0;
  int held_left = 0;
  int busy_left = 0;
  int ends = 0;
  // a retrain or a released held start runs, so the scheduler presents its own start
  bit presented = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      train_busy <= 1'b0;
      train_start_held <= 1'b0;
      train_clean <= 1'b0;
      busy_left <= 0;
      held_left <= 0;
    end else if (start_pulse && !train_busy && !train_start_held) begin
      taken.push_back('{cycle, start_program, start_lanes, start_relative});
      presented <= start_relative || !fw_start;
      if (seq_hold) begin
        train_start_held <= 1'b1;
        held_left <= 3;
      end else begin
        train_busy <= 1'b1;
        busy_left  <= seq_len;
      end
    end else if (train_start_held) begin
      if (held_left == 1) begin
        train_start_held <= 1'b0;
        train_busy <= 1'b1;
        busy_left <= seq_len;
      end
      held_left <= held_left - 1;
    end else if (train_busy) begin
      if (busy_left == 1) begin
        train_busy <= 1'b0;
        train_clean <= seq_clean;
        ends <= ends + 1;
        presented <= 1'b0;
      end
      busy_left <= busy_left - 1;
    end
  end

  // continuous checks of the start path
  logic [15:0] held_lanes_want;
  logic [2:0] held_program_want;
  bit held_want = 1'b0;
  int late_pulses = 0;
  int retrain_errors = 0;
  int config_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_retrain_late) late_pulses++;
      if (err_retrain) retrain_errors++;
      if (err_config) config_errors++;

      // with nothing presented the firmware start passes in the same cycle
      if (!presented && !retrain_active && !fw_held && fw_start) begin
        check(start_pulse && start_program == fw_program && start_lanes == fw_lanes,
              "firmware START not passed through");
      end

      // never a second start while a retrain is issued and its program runs
      if (start_pulse && (train_busy || train_start_held)) begin
        check(!retrain_active && !start_relative && fw_start,
              "start presented while a train_program runs");
      end
      if (start_pulse && start_relative) begin
        check(start_program == `FMP_TRAIN_CA, "retrain start is not train_program 5");
      end
      check(busy == retrain_active, "RETRAIN_STATUS.BUSY differs from retrain_active");
    end
  end

  // model of the references and drift: reference plus a carry of the drift before each load
  bit m_has_ref[NUM_ENTRIES];
  bit m_retake[NUM_ENTRIES];
  int m_ref[NUM_ENTRIES];
  int m_carry[NUM_ENTRIES];
  int m_taps[NUM_ENTRIES];
  bit m_due[NUM_ENTRIES];
  int m_strikes[4];
  bit m_disarmed[4];

  function automatic int m_drift(int e);
    int d = m_carry[e] + m_taps[e] - m_ref[e];
    if (d > 511) d = 511;
    if (d < -512) d = -512;
    return d;
  endfunction

  function automatic int entry(int fsp, int ch);
    return fsp * NUM_CHANNELS + ch;
  endfunction

  function automatic logic [3:0] m_due_current();
    logic [3:0] v = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) v[c] = m_due[entry(cur_fsp, c)];
    return v;
  endfunction

  function automatic logic [15:0] lanes_of(logic [3:0] channels);
    logic [15:0] v = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int l = 0; l < LANES_PER_CH; l++) v[c*LANES_PER_CH+l] = channels[c];
    end
    return v;
  endfunction

  function automatic logic [3:0] m_disarmed_vec();
    logic [3:0] v = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) v[c] = m_disarmed[c];
    return v;
  endfunction

  function automatic logic [15:0] m_strikes_vec();
    logic [15:0] v = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) v[c*4+:4] = 4'(m_strikes[c]);
    return v;
  endfunction

  // due rules that hold as levels
  function automatic void m_refresh();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      int c = e % NUM_CHANNELS;
      int d = m_drift(e);
      if (!cfg_ca_track_en || !cfg_ch_en[c]) begin
        m_due[e] = 1'b0;
        continue;
      end
      if (!m_has_ref[e] && !m_retake[e]) m_due[e] = 1'b1;
      if (m_has_ref[e] && !m_retake[e] && (d >= int'(cfg_ca_drift) || -d >= int'(cfg_ca_drift))) m_due[e] = 1'b1;
    end
  endfunction

  task automatic settle(input int n = SETTLE);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic compare(input string where);
    m_refresh();
    check(due == m_due_current(), $sformatf("%s: due %b, expected %b", where, due, m_due_current()));
    check(disarmed == m_disarmed_vec(), $sformatf("%s: disarmed %b, expected %b", where, disarmed,
                                                   m_disarmed_vec()));
    check(strikes == m_strikes_vec(), $sformatf("%s: strikes %h, expected %h", where, strikes,
                                                 m_strikes_vec()));
  endtask

  // a filter event of one set point, channel and rank
  task automatic filter_event(input int fsp, input int ch, input int rank, input int taps,
                              input bit load);
    @(negedge clk);
    filt_fsp = fsp;
    filt_ch = ch;
    filt_rank = rank;
    filt_taps = taps;
    filt_load = load;
    filt_toggle = ~filt_toggle;
    if (rank == 0 && ch < NUM_CHANNELS && fsp < NUM_FSP) begin
      int e = entry(fsp, ch);
      if (m_retake[e]) begin
        m_retake[e] = 1'b0;
        m_has_ref[e] = 1'b1;
        m_ref[e] = taps;
        m_taps[e] = taps;
        m_carry[e] = 0;
      end else if (m_has_ref[e]) begin
        if (load) begin
          m_carry[e] = m_drift(e);
          m_ref[e] = taps;
        end
        m_taps[e] = taps;
      end
    end
    @(negedge clk);
  endtask

  task automatic apb_word(input int fsp, input int ch);
    @(negedge clk);
    word_set_valid = 1'b1;
    word_set_apb = 1'b1;
    word_set_fsp = fsp;
    word_set_lane = ch * LANES_PER_CH;
    word_set_group = `FMP_GROUP_CA;
    @(negedge clk);
    word_set_valid = 1'b0;
    m_retake[entry(fsp, ch)] = 1'b1;
    m_carry[entry(fsp, ch)] = 0;
    m_ref[entry(fsp, ch)] = m_taps[entry(fsp, ch)];
  endtask

  // a training write of a CA word (a restore or a write-back) retakes no reference
  task automatic training_word(input int fsp, input int ch);
    @(negedge clk);
    word_set_valid = 1'b1;
    word_set_apb = 1'b0;
    word_set_fsp = fsp;
    word_set_lane = ch * LANES_PER_CH;
    word_set_group = `FMP_GROUP_CA;
    @(negedge clk);
    word_set_valid = 1'b0;
  endtask

  task automatic firmware_start(input logic [2:0] train_program, input logic [15:0] lanes);
    @(negedge clk);
    fw_program = train_program;
    fw_lanes = lanes;
    fw_start = 1'b1;
    @(negedge clk);
    fw_start = 1'b0;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((train_busy || train_start_held || retrain_active || fw_held) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20000, "scheduler never went idle");
    #0.1;
  endtask

  // waits for the next taken start and applies its end to the model
  task automatic expect_start(input string where, input logic [2:0] train_program,
                              input logic [15:0] lanes, input logic relative,
                              input int limit = 200);
    int guard = 0;
    while (taken.size() == 0 && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    #0.1;
    if (taken.size() == 0) begin
      check(1'b0, $sformatf("%s: no start limit %0d cycles", where, limit));
      return;
    end
    begin
      start_t s = taken.pop_front();
      check(s.train_program == train_program && s.lanes == lanes && s.relative == relative,
            $sformatf("%s: start train_program %0d lanes %h relative %0d, expected %0d %h %0d", where,
                      s.train_program, s.lanes, s.relative, train_program, lanes, relative));
    end
  endtask

  // end of a program 5 as the model sees it
  function automatic void m_end(input logic [3:0] channels, input int fsp, input bit clean,
                                input bit retrain);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!channels[c] || !cfg_ch_en[c]) continue;
      if (clean) begin
        m_due[entry(fsp, c)] = 1'b0;
        m_retake[entry(fsp, c)] = 1'b1;
        m_carry[entry(fsp, c)] = 0;
        m_ref[entry(fsp, c)] = m_taps[entry(fsp, c)];
        if (retrain) m_strikes[c] = 0;
      end else if (retrain) begin
        if (m_strikes[c] < 15) m_strikes[c]++;
        if (m_strikes[c] >= int'(cfg_retrain_strikes)) m_disarmed[c] = 1'b1;
      end
    end
  endfunction

  task automatic expect_no_start(input string where, input int cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
    check(taken.size() == 0, $sformatf("%s: unexpected start", where));
    taken.delete();
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    cfg_ca_track_en = 1'b0;
    cfg_ca_max_exp = 5'd0;
    cfg_ch_en = '1;
    cur_fsp = '0;
    seq_clean = 1'b1;
    seq_hold = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    taken.delete();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      m_has_ref[e] = 1'b0;
      m_retake[e] = 1'b0;
      m_ref[e] = 0;
      m_carry[e] = 0;
      m_taps[e] = 0;
      m_due[e] = 1'b0;
    end
    for (int c = 0; c < 4; c++) begin
      m_strikes[c] = 0;
      m_disarmed[c] = 1'b0;
    end
    settle();
  endtask

  // bring every channel of every set point to a reference at the given taps
  task automatic train_all(input int taps);
    for (int f = 0; f < NUM_FSP; f++) begin
      cur_fsp = f;
      firmware_start(`FMP_TRAIN_CA, 16'hffff);
      expect_start("boot training", `FMP_TRAIN_CA, 16'hffff, 1'b0, 5);
      wait_idle();
      m_end(CH_ALL, f, 1'b1, 1'b0);
      for (int c = 0; c < NUM_CHANNELS; c++) filter_event(f, c, 0, taps, 1'b1);
    end
    cur_fsp = 0;
    settle();
  endtask

  // tracking off: the start path passes through and nothing becomes due
  task automatic test_off();
    reset_all();
    for (int i = 0; i < 20; i++) begin
      logic [2:0] train_program = 3'($urandom_range(0, 5));
      logic [15:0] lanes = 16'($urandom);
      firmware_start(train_program, lanes);
      expect_start("tracking off", train_program, lanes, 1'b0, 5);
      wait_idle();
      filter_event($urandom_range(0, NUM_FSP - 1), $urandom_range(0, NUM_CHANNELS - 1), 0,
                   $urandom_range(0, 511), 1'b0);
      @(negedge clk);
      req_set = 4'hf;
      @(negedge clk);
      req_set = 4'h0;
    end
    settle();
    check(due == 4'd0 && !retrain_active && !fw_held, "tracking off: due or retrain");
    check(late_pulses == 0 && retrain_errors == 0, "tracking off: errors raised");
  endtask

  // no reference after reset, then drift, a load carrying the drift, and an APB write
  task automatic test_drift();
    reset_all();
    train_all(100);
    cfg_ca_drift = 8'd4;
    cfg_ca_track_en = 1'b1;
    settle();
    compare("trained, tracking on");
    check(due == 4'd0, "trained channels are due");

    // rank 1 and other set points do not move channel 0 of set point 0
    if (NUM_RANKS > 1) filter_event(0, 0, 1, 140, 1'b0);
    if (NUM_FSP > 1) filter_event(1, 0, 0, 90, 1'b0);
    settle();
    compare("rank 1 and set point 1");
    if (NUM_FSP > 1) begin
      // set point 1 is due but waits for its turn
      check(taken.size() == 0, "a set point not current was retrained");
    end

    // three taps is below DRIFT, and a load keeps them: 97 against the old reference or as a
    // new reference would not reach four at 98
    filter_event(0, 0, 0, 103, 1'b0);
    settle();
    compare("drift 3");
    training_word(0, 0);
    settle();
    compare("drift 3 after a training write of the CA word");
    expect_no_start("drift 3", 20);
    filter_event(0, 0, 0, 97, 1'b1);
    settle();
    compare("load");
    expect_no_start("load", 20);
    filter_event(0, 0, 0, 98, 1'b0);
    settle();
    compare("drift carried over a load");
    expect_start("drift 4", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
    wait_idle();
    m_end(4'b0001, 0, 1'b1, 1'b1);
    settle();
    compare("after the retrain");

    // the retake is the first event after the end
    filter_event(0, 0, 0, 200, 1'b0);
    filter_event(0, 0, 0, 203, 1'b0);
    settle();
    compare("retaken");
    expect_no_start("retaken", 20);

    // an APB write of the CA word retakes the reference too
    apb_word(0, 0);
    filter_event(0, 0, 0, 50, 1'b0);
    filter_event(0, 0, 0, 53, 1'b0);
    settle();
    compare("APB write");
    expect_no_start("APB write", 20);
    filter_event(0, 0, 0, 54, 1'b0);
    expect_start("APB write then drift", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
    wait_idle();
    m_end(4'b0001, 0, 1'b1, 1'b1);

    // a disabled channel is never due
    if (NUM_CHANNELS > 1) begin
      cfg_ch_en = '1;
      cfg_ch_en[1] = 1'b0;
      filter_event(0, 1, 0, 120, 1'b0);
      settle();
      compare("disabled channel");
      expect_no_start("disabled channel", 20);
      cfg_ch_en = '1;
      settle(2);
      expect_start("enabled again", `FMP_TRAIN_CA, lanes_of(4'b0010), 1'b1);
      wait_idle();
      m_end(4'b0010, 0, 1'b1, 1'b1);
    end
    settle();
    compare("drift end");

    // set point 1 becomes current and is retrained
    if (NUM_FSP > 1) begin
      cur_fsp = 1;
      settle(2);
      expect_start("set point 1", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
      wait_idle();
      m_end(4'b0001, 1, 1'b1, 1'b1);
      settle();
      compare("set point 1 end");
      cur_fsp = 0;
    end
    cfg_ca_track_en = 1'b0;
    settle();
    compare("tracking off again");
  endtask

  // nothing trained: every enabled channel of the current set point is due at once
  task automatic test_no_reference();
    reset_all();
    cfg_ca_track_en = 1'b1;
    settle(2);
    expect_start("no reference", `FMP_TRAIN_CA, lanes_of(CH_ALL), 1'b1);
    check(retrain_active && fw_held == 1'b0, "retrain_active low in a retrain");
    wait_idle();
    m_end(CH_ALL, 0, 1'b1, 1'b1);
    settle();
    compare("no reference end");
    cfg_ca_track_en = 1'b0;
  endtask

  // periodic trigger and firmware requests
  task automatic test_periodic_req();
    reset_all();
    train_all(60);
    cfg_ca_track_en = 1'b1;
    settle();
    compare("periodic start");

    // a request makes the named channels of the current set point due
    @(negedge clk);
    req_set = 4'b0001;
    @(negedge clk);
    req_set = 4'b0000;
    m_due[entry(0, 0)] = 1'b1;
    expect_start("request", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
    wait_idle();
    m_end(4'b0001, 0, 1'b1, 1'b1);
    settle();
    compare("request served");

    // every 2^6 pacing cycles every enabled channel is due
    @(negedge clk);
    pace_run = 1'b0;
    pace_count = 24'h000010;
    cfg_ca_max_exp = 5'd6;
    @(negedge clk);
    pace_run = 1'b1;
    expect_no_start("before the period", 40);
    expect_start("period", `FMP_TRAIN_CA, lanes_of(CH_ALL), 1'b1, 40);
    cfg_ca_max_exp = 5'd0;
    wait_idle();
    m_end(CH_ALL, 0, 1'b1, 1'b1);
    settle();
    compare("period served");
    cfg_ca_track_en = 1'b0;
  endtask

  // failed retrains: strikes, backoff, disarm and re-arm
  task automatic test_strikes();
    int last_end;
    reset_all();
    train_all(80);
    cfg_retrain_strikes = 4'd3;
    cfg_retrain_backoff = 16'd50;
    cfg_ca_track_en = 1'b1;
    seq_clean = 1'b0;
    filter_event(0, 0, 0, 90, 1'b0);
    for (int k = 0; k < 3; k++) begin
      expect_start($sformatf("try %0d", k), `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1,
                   k == 0 ? 200 : 200 + cfg_retrain_backoff);
      if (k > 0) begin
        check(cycle - 1 - last_end >= cfg_retrain_backoff, $sformatf(
              "try %0d started %0d cycles after the failure", k, cycle - last_end));
      end
      wait_idle();
      last_end = cycle;
      m_end(4'b0001, 0, 1'b0, 1'b1);
      settle(2);
      compare($sformatf("failure %0d", k));
    end
    check(retrain_errors == 1, $sformatf("err_retrain pulses %0d, expected 1", retrain_errors));
    expect_no_start("disarmed", 300);
    check(due[0], "a disarmed channel lost its due bit");

    // re-arm clears the strikes, the next retrain is clean
    seq_clean = 1'b1;
    @(negedge clk);
    arm_set = 4'b0001;
    @(negedge clk);
    arm_set = 4'b0000;
    m_disarmed[0] = 1'b0;
    m_strikes[0] = 0;
    expect_start("re-armed", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1, 100);
    wait_idle();
    m_end(4'b0001, 0, 1'b1, 1'b1);
    settle();
    compare("re-armed end");
    // a re-arm is not a disarm, so it raises no error
    check(retrain_errors == 1, $sformatf("err_retrain pulses %0d after the re-arm, expected 1", retrain_errors));
    cfg_ca_track_en = 1'b0;
    retrain_errors = 0;
  endtask

  // firmware starts against retrains: held, never lost, first come first served
  task automatic test_held();
    reset_all();
    train_all(70);
    cfg_ca_track_en = 1'b1;
    seq_len = 40;

    // written during a retrain: held with its program and lanes, issued right after
    filter_event(0, 0, 0, 60, 1'b0);
    expect_start("retrain", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
    repeat (5) @(negedge clk);
    firmware_start(3'd2, 16'h00f3);
    fw_program = 3'd4;
    fw_lanes = 16'h0001;
    #0.1;
    check(fw_held, "firmware START not held");
    check(taken.size() == 0, "held START presented during the retrain");
    // sampled at the falling edge: the loop leaves in the end cycle, and the held start is
    // presented in the next one
    begin
      int guard = 0;
      while (train_busy && guard < 1000) begin
        @(negedge clk);
        guard++;
      end
    end
    m_end(4'b0001, 0, 1'b1, 1'b1);
    check(!start_pulse, "start presented in the end cycle");
    @(negedge clk);
    check(start_pulse && start_program == 3'd2 && start_lanes == 16'h00f3 && !start_relative,
          "held START not issued in the cycle after the retrain end");
    check(!retrain_active && fw_held, "held START status");
    expect_start("held", 3'd2, 16'h00f3, 1'b0, 5);
    // a second START during the released firmware program is ignored, as before
    repeat (5) @(negedge clk);
    firmware_start(3'd1, 16'h0002);
    wait_idle();
    check(taken.size() == 0, "START during a firmware train_program was presented");
    taken.delete();

    // written first: the firmware program runs first and the retrain waits for its end
    filter_event(0, 0, 0, 200, 1'b0);
    @(negedge clk);
    fw_program = 3'd0;
    fw_lanes = 16'h0003;
    fw_start = 1'b1;
    filt_fsp = 0;
    filt_ch = 0;
    filt_rank = 0;
    filt_taps = 9'd220;
    filt_load = 1'b0;
    filt_toggle = ~filt_toggle;
    m_taps[entry(0, 0)] = 220;
    @(negedge clk);
    fw_start = 1'b0;
    expect_start("firmware first", 3'd0, 16'h0003, 1'b0, 5);
    check(!retrain_active, "retrain started over a firmware train_program");
    wait_idle();
    expect_start("retrain after firmware", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1, 20);
    wait_idle();
    m_end(4'b0001, 0, 1'b1, 1'b1);

    // a held START behind a held sequencer clock
    seq_hold = 1'b1;
    @(negedge clk);
    req_set = 4'b0001;
    @(negedge clk);
    req_set = 4'b0000;
    m_due[entry(0, 0)] = 1'b1;
    expect_start("retrain, start held", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
    firmware_start(3'd3, 16'h0030);
    check(fw_held, "START not held behind a held retrain");
    wait_idle();
    m_end(4'b0001, 0, 1'b1, 1'b1);
    expect_start("held behind held", 3'd3, 16'h0030, 1'b0, 5);
    seq_hold = 1'b0;
    seq_len = 30;
    settle();
    compare("held end");
    cfg_ca_track_en = 1'b0;
  endtask

  // request age: one err_retrain_late per request at RETRAIN_AGE.MAX
  task automatic test_age();
    int first;
    reset_all();
    train_all(40);
    cfg_retrain_age_max = 24'd300;
    cfg_retrain_strikes = 4'd1;
    cfg_retrain_backoff = 16'd10;
    seq_clean = 1'b0;
    cfg_ca_track_en = 1'b1;
    late_pulses = 0;
    @(negedge clk);
    req_set = 4'b0001;
    @(negedge clk);
    req_set = 4'b0000;
    first = cycle;
    m_due[entry(0, 0)] = 1'b1;
    expect_start("aged request", `FMP_TRAIN_CA, lanes_of(4'b0001), 1'b1);
    wait_idle();
    m_end(4'b0001, 0, 1'b0, 1'b1);
    while (cycle - first < 290) @(posedge clk);
    check(late_pulses == 0, "err_retrain_late before RETRAIN_AGE.MAX");
    while (cycle - first < 310) @(posedge clk);
    check(late_pulses == 1, $sformatf("err_retrain_late pulses %0d at MAX", late_pulses));
    repeat (600) @(posedge clk);
    check(late_pulses == 1, "err_retrain_late repeated");
    seq_clean = 1'b1;
    cfg_retrain_age_max = 24'h100000;
    cfg_retrain_strikes = 4'd3;
    cfg_ca_track_en = 1'b0;
    retrain_errors = 0;
  endtask

  // commit-time cost check against the formula
  function automatic longint cost_of(int span, int step, int s10, int s11, int s12);
    longint points = (2 * span) / step + 1;
    longint r = NUM_RANKS;
    longint c = NUM_CHANNELS;
    return r * (s10 + 3) + 2 * points * (c + r * (s11 + 3) + 8) + c + 8 + r * (s12 + 3);
  endfunction

  task automatic commit_check(input int span, input int step, input int s10, input int s11,
                              input int s12, input int window);
    bit want;
    int errors_before = config_errors;
    @(negedge clk);
    cfg_ca_span = span;
    cfg_ca_step = step;
    cfg_slot_len[`FMP_SLOT_CA_ENTER*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W] = s10;
    cfg_slot_len[`FMP_SLOT_CA_PATTERN*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W] = s11;
    cfg_slot_len[`FMP_SLOT_CA_EXIT*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W] = s12;
    cfg_tphymstr_window = window;
    commit_done = 1'b1;
    @(negedge clk);
    commit_done = 1'b0;
    want = (step == 0) || (cost_of(span, step == 0 ? 1 : step, s10, s11, s12) > window);
    repeat (40) @(posedge clk);
    #0.1;
    check(nofit == want, $sformatf("span %0d step %0d slots %0d %0d %0d window %0d: nofit %0d",
                                   span, step, s10, s11, s12, window, nofit));
    // the error is reported only while tracking is on
    check(config_errors - errors_before == int'(want && cfg_ca_track_en), "err_config pulses");
  endtask

  task automatic test_cost();
    reset_all();
    // the figures of the plan: sequences of 40 cycles, span 4, step 1
    commit_check(4, 1, 40, 40, 40, 2048);
    commit_check(4, 1, 40, 40, 40, 1024);
    commit_check(4, 0, 0, 0, 0, 65535);
    commit_check(255, 1, 65535, 65535, 65535, 65535);
    commit_check(0, 15, 0, 0, 0, 16);
    for (int i = 0; i < 150; i++) begin
      int span = $urandom_range(0, 255);
      int step = $urandom_range(1, 15);
      int s11 = $urandom_range(0, 120);
      int window = $urandom_range(16, 8000);
      commit_check(span, step, $urandom_range(0, 200), s11, $urandom_range(0, 200), window);
    end

    // nothing starts while nofit holds, and a fitting commit releases it
    commit_check(100, 1, 100, 100, 100, 100);
    begin
      int errors_before = config_errors;
      cfg_ca_track_en = 1'b1;
      expect_no_start("nofit", 100);
      check(config_errors - errors_before == 1, "err_config when tracking is turned on with nofit");
    end
    commit_check(4, 1, 0, 0, 0, 2048);
    expect_start("fits again", `FMP_TRAIN_CA, lanes_of(CH_ALL), 1'b1);
    wait_idle();
    cfg_ca_track_en = 1'b0;
  endtask

  initial begin
    test_off();
    test_no_reference();
    test_drift();
    test_periodic_req();
    test_strikes();
    test_held();
    test_age();
    test_cost();
    $display("%0d checks: %0d passed, %0d failed", checks, checks - errors, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

  initial begin
    #4000000;
    $fatal(1, "time-out");
  end

endmodule
