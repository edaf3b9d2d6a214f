`timescale 1ns / 10ps
`include "fmp_defs.vh"

module tb_train_wait;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int TW = `FMP_TIMER_W;

  // how a run ends
  localparam int END_GO = 0;
  localparam int END_REFUSED = 1;
  localparam int END_IGNORED = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [`FMP_TRAIN_PROG_W-1:0] cfg_train_program;
  logic [`FMP_MAX_LANES-1:0] cfg_train_lanes;
  logic [TW-1:0] cfg_retry_gap;
  logic [TW-1:0] cfg_tctrlupd_max;
  logic [TW-1:0] cfg_tphyupd_resp;
  logic [4*TW-1:0] cfg_tphyupd_window;
  logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type;
  logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type;
  logic [TW-1:0] cfg_tphymstr_resp;
  logic train_start;
  logic train_running;
  logic train_busy;
  logic train_go;
  logic [`FMP_OWNER_W-1:0] owner;
  wire err_train_wait;

  fmp_train_wait #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ch_en(cfg_ch_en),
    .cfg_train_program(cfg_train_program),
    .cfg_train_lanes(cfg_train_lanes),
    .cfg_retry_gap(cfg_retry_gap),
    .cfg_tctrlupd_max(cfg_tctrlupd_max),
    .cfg_tphyupd_resp(cfg_tphyupd_resp),
    .cfg_tphyupd_window(cfg_tphyupd_window),
    .cfg_phyupd_code_type(cfg_phyupd_code_type),
    .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
    .cfg_tphymstr_resp(cfg_tphymstr_resp),
    .train_start(train_start),
    .train_running(train_running),
    .train_busy(train_busy),
    .train_go(train_go),
    .owner(owner),
    .err_train_wait(err_train_wait)
  );

  int errors = 0;
  longint cycle = 0;
  bit verbose = 1'b0;
  int runs_over = 0;
  int runs_at_bound = 0;
  int runs_under = 0;
  int runs_refused = 0;
  int runs_changed = 0;
  int freq_restarts = 0;
  int err_pulses = 0;
  longint last_err = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && err_train_wait) begin
      err_pulses++;
      last_err = cycle;
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
  endfunction

  // the bound of the specification, from the register values of the run
  function automatic int spec_bound();
    int lanes;
    int reads;
    int code_window;
    int meas_window;
    int window_max;
    lanes = 0;
    for (int l = 0; l < NUM_LANES; l++) if (cfg_train_lanes[l] && cfg_ch_en[l/(2*NUM_RANKS)]) lanes++;
    reads = cfg_train_program == 2 ? 2 * lanes : lanes;

    // program 5 reads one CA word per enabled channel with a lane selected
    if (cfg_train_program == 5) begin
      reads = 0;
      for (int c = 0; c < NUM_CHANNELS; c++)
        if (cfg_ch_en[c] && cfg_train_lanes[c*2*NUM_RANKS+:2*NUM_RANKS] != 0) reads++;
    end
    code_window = int'(cfg_tphyupd_window[cfg_phyupd_code_type*TW+:TW]);
    meas_window = int'(cfg_tphyupd_window[cfg_phyupd_meas_type*TW+:TW]);
    window_max = code_window > meas_window ? code_window : meas_window;
    return (256 + 3 * NUM_LANES + 18 * NUM_CHANNELS * NUM_RANKS) + reads * (32 + 3 * NUM_LANES) + int'(cfg_retry_gap) + int'(cfg_tctrlupd_max) +
        4 * int'(cfg_tphyupd_resp) + 2 * window_max + int'(cfg_tphymstr_resp);
  endfunction

  function automatic int timer(bit wide);
    return wide ? $urandom_range(65535, 4) : $urandom_range(300, 4);
  endfunction

  task automatic draw_config(bit wide);
    cfg_ch_en = NUM_CHANNELS'($urandom);
    if (cfg_ch_en == 0) cfg_ch_en[0] = 1'b1;
    cfg_train_program = 3'($urandom_range(5, 0));
    cfg_train_lanes = 16'($urandom);
    if ($urandom_range(3, 0) == 0) cfg_train_lanes = 16'hffff;
    cfg_retry_gap = TW'(timer(wide));
    cfg_tctrlupd_max = TW'(timer(wide));
    cfg_tphyupd_resp = TW'(timer(wide));
    for (int t = 0; t < 4; t++) cfg_tphyupd_window[t*TW+:TW] = TW'(timer(wide));
    cfg_phyupd_code_type = 2'($urandom);
    cfg_phyupd_meas_type = 2'($urandom);
    cfg_tphymstr_resp = TW'(timer(wide));
  endtask

  // owner of the next cycle: runs of one owner, residencies and frequency changes among them
  int owner_left = 0;

  function automatic logic [`FMP_OWNER_W-1:0] next_owner(int freq_percent);
    int pick;
    if (owner_left > 0) begin
      owner_left--;
      return owner;
    end
    pick = $urandom_range(99, 0);
    owner_left = $urandom_range(40, 0);
    if (pick < freq_percent) return `FMP_OWNER_FREQ;
    if (pick < 40) return `FMP_OWNER_LOWPOWER;
    if (pick < 60) return `FMP_OWNER_NONE;
    if (pick < 75) return `FMP_OWNER_CTRLUPD;
    if (pick < 90) return `FMP_OWNER_PHYUPD;
    return `FMP_OWNER_PHYMSTR;
  endfunction

  // One start. The model counts the cycles that the specification counts and raises train_go once that
  // count reaches the drawn wait. A start written in a residency is held, as the sequencer's clock is.
  task automatic one_run(int kind, int target, bit change, int freq_percent);
    int bound;
    int count;
    int flag_limit;
    int pulses;
    bit held;
    bit passed;
    bit busy_started;
    longint start;
    longint crossed;
    string what;

    @(negedge clk);
    bound = spec_bound();
    what = $sformatf("run kind %0d wait %0d bound %0d", kind, target, bound);
    if (verbose) $display("%0d: %s", cycle, what);
    pulses = err_pulses;
    count = 0;
    crossed = -1;
    passed = 1'b0;
    held = 1'b0;
    busy_started = 1'b0;
    start = cycle;

    // the cycle of the start is the first that may count
    train_start = 1'b1;
    if (kind == END_IGNORED) train_running = 1'b1;
    owner = next_owner(freq_percent);
    if (kind == END_IGNORED) target = 60;
    forever begin
      @(posedge clk);
      #0.1;
      if (owner == `FMP_OWNER_FREQ) begin
        if (count > 0) freq_restarts++;
        count = 0;
      end else if (owner != `FMP_OWNER_LOWPOWER && owner != `FMP_OWNER_CTRLUPD && !train_go) begin
        count++;
        if (count == bound + 1 && !passed) crossed = cycle - 1;
        if (count > bound && kind == END_GO) passed = 1'b1;
      end
      if (train_go || (kind != END_GO && busy_started && !train_busy)) break;
      if (kind == END_IGNORED && count > target) break;
      @(negedge clk);
      train_start = 1'b0;

      // the sequencer starts once no residency holds its clock, and a refused program ends at once
      if (kind != END_IGNORED) begin
        held = owner == `FMP_OWNER_LOWPOWER && !busy_started;
        train_running = held || train_busy;
        if (!held && !busy_started) begin
          train_busy = 1'b1;
          busy_started = 1'b1;
          train_running = 1'b1;
        end else if (kind == END_REFUSED && busy_started) begin
          train_busy = 1'b0;
          train_running = 1'b0;
        end
      end

      // a commit while the start waits
      if (change && cycle - start == 20) begin
        cfg_tctrlupd_max = TW'($urandom_range(600, 4));
        cfg_retry_gap = TW'($urandom_range(600, 4));
        bound = spec_bound();
        what = $sformatf("%s, then %0d", what, bound);
      end
      owner = next_owner(count < 100 ? freq_percent : 0);
      train_go = kind == END_GO && count == target && owner != `FMP_OWNER_LOWPOWER && owner != `FMP_OWNER_CTRLUPD &&
          owner != `FMP_OWNER_FREQ;
      if (train_go) owner = `FMP_OWNER_PHYMSTR;
    end

    // the program runs on; its end is of no interest here
    @(negedge clk);
    train_go = 1'b0;
    train_start = 1'b0;
    train_busy = 1'b0;
    train_running = 1'b0;
    owner = `FMP_OWNER_NONE;
    owner_left = 0;
    repeat (8) @(posedge clk);

    pulses = err_pulses - pulses;
    if (passed) begin
      flag_limit = 3;
      if (pulses != 1) fail($sformatf("%s: %0d flags for a wait past the bound", what, pulses));
      else if (last_err > crossed + flag_limit)
        fail($sformatf("%s: flagged %0d cycles after the bound was passed", what, last_err - crossed));
    end else if (pulses != 0) begin
      fail($sformatf("%s: %0d flags for a wait of %0d within the bound", what, pulses, count));
    end
  endtask

  initial begin
    int iterations;
    int kind;
    int target;
    int bound;
    bit change;
    if (!$value$plusargs("runs=%d", iterations)) iterations = 200;
    verbose = $test$plusargs("verbose");
    train_start = 1'b0;
    train_running = 1'b0;
    train_busy = 1'b0;
    train_go = 1'b0;
    owner = `FMP_OWNER_NONE;
    draw_config(1'b0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // the largest bound fits the counter
    @(negedge clk);
    draw_config(1'b0);
    cfg_ch_en = '1;
    cfg_train_lanes = 16'hffff;
    cfg_train_program = 3'd2;
    cfg_retry_gap = '1;
    cfg_tctrlupd_max = '1;
    cfg_tphyupd_resp = '1;
    cfg_tphyupd_window = '1;
    cfg_tphymstr_resp = '1;
    bound = spec_bound();
    one_run(END_REFUSED, 0, 1'b0, 0);
    if (int'(dut.bound_reg) != bound) fail($sformatf("largest bound %0d, expected %0d", dut.bound_reg, bound));

    for (int i = 0; i < iterations && errors < 20; i++) begin
      draw_config($urandom_range(39, 0) == 0);
      if ($urandom_range(19, 0) == 0) begin
        draw_config(1'b0);
        cfg_retry_gap = '1;
        cfg_tphyupd_window = '1;
      end
      change = $urandom_range(9, 0) == 0;
      kind = $urandom_range(9, 0);
      kind = kind < 7 ? END_GO : (kind < 9 ? END_REFUSED : END_IGNORED);
      bound = spec_bound();
      case ($urandom_range(5, 0))
        0: target = bound;
        1: target = bound + 1;
        2: target = bound - $urandom_range(3, 1);
        3: target = bound + $urandom_range(5, 2);
        4: target = $urandom_range(bound, 1);
        default: target = bound + $urandom_range(bound, 1);
      endcase
      if (change) begin
        target = $urandom_range(3000, 400);
        runs_changed++;
      end
      if (kind == END_GO && target > bound) runs_over++;
      else if (kind == END_GO && target == bound) runs_at_bound++;
      else if (kind == END_GO) runs_under++;
      else runs_refused++;
      one_run(kind, target, change, $urandom_range(1, 0) ? 0 : 4);
      repeat ($urandom_range(10, 1)) @(posedge clk);
    end
    $display("%0d runs past the bound, %0d at it, %0d within it, %0d refused or ignored, %0d with a commit, %0d counts restarted by a frequency change",
             runs_over, runs_at_bound, runs_under, runs_refused, runs_changed, freq_restarts);
    if (runs_over == 0 || runs_at_bound == 0 || runs_under == 0 || runs_refused == 0 || freq_restarts == 0)
      fail("a kind of run was not reached");
    if (errors == 0) $display("TEST PASSED tb_train_wait");
    else $display("TEST FAILED tb_train_wait: %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000000;
    wait (cycle > limit);
    $display("TEST FAILED tb_train_wait: watchdog after %0d cycles", limit);
    $finish;
  end

endmodule
