`timescale 1ns / 10ps
`include "fmp_defs.vh"

module tb_vref_tracker;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int BYTES = `FMP_BYTES_PER_CH;
  localparam int CH_LANES = NUM_RANKS * BYTES;
  localparam int NUM_LANES = NUM_CHANNELS * CH_LANES;
  localparam int CODES = `FMP_CODES_PER_GROUP;
  localparam int BEATS = `FMP_READ_BEATS;
  localparam int BEAT_W = `FMP_BEAT_W;
  localparam int RD_W = `FMP_RD_W;
  localparam int SAMPLES = BEATS * CODES;
  localparam int TIMEOUT = 20000;

  // measurement kinds
  localparam int KIND_OK = 0;
  localparam int KIND_FAIL = 1;
  localparam int KIND_REFUSE = 2;
  localparam int KIND_DISCARD = 3;
  localparam int KIND_MOVE = 4;
  localparam int KIND_DISABLED = 5;
  localparam int KIND_RESET = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  // configuration
  logic cfg_vref_en;
  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [7:0] cfg_vref_threshold;
  logic [7:0] cfg_vref_quiet;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max;
  logic [15:0] cfg_vref_high_mark;
  logic [`FMP_FSP_W-1:0] cur_fsp;

  // always-on side
  logic fsp_change;
  logic [NUM_LANES-1:0] lane_clear;
  logic [NUM_LANES-1:0] lane_hold;

  // arbiter and injector side
  logic meas_go;
  wire meas_end;
  wire meas_served;
  wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp;
  wire busy;
  wire drain_busy;
  logic meas_discard;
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
  logic [NUM_CHANNELS-1:0] ret_vertical;
  logic [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind;
  logic [NUM_CHANNELS*RD_W-1:0] ret_early;
  logic [NUM_CHANNELS*RD_W-1:0] ret_late;
  logic [NUM_CHANNELS*RD_W-1:0] ret_expected;

  // code file side
  wire delta_valid;
  logic delta_ready;
  wire [`FMP_FSP_W-1:0] delta_fsp;
  wire [`FMP_LANE_W-1:0] delta_lane;
  wire [`FMP_GROUP_SEL_W-1:0] delta_group;
  wire [`FMP_DELTA_VEC_W-1:0] delta_step;

  // gated clock: reset, work, a disabled tracker and random wakes run it
  logic wake;
  wire clk_en = !rst_n || meas_go || busy || !cfg_vref_en || wake;
  wire gclk;

  fmp_clock_gate u_clock_gate (
    .clk(clk),
    .enable(clk_en),
    .test_enable(1'b0),
    .gclk(gclk)
  );

  fmp_vref_tracker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS(NUM_RANKS),
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk(gclk),
    .rst_n(rst_n),
    .cfg_vref_en(cfg_vref_en),
    .cfg_ch_en(cfg_ch_en),
    .cfg_vref_threshold(cfg_vref_threshold),
    .cfg_vref_quiet(cfg_vref_quiet),
    .cfg_vref_int_min(cfg_vref_int_min),
    .cfg_vref_int_max(cfg_vref_int_max),
    .cfg_vref_high_mark(cfg_vref_high_mark),
    .cur_fsp(cur_fsp),
    .fsp_change(fsp_change),
    .restart(1'b0),
    .lane_clear(lane_clear),
    .lane_hold(lane_hold),
    .meas_go(meas_go),
    .meas_end(meas_end),
    .meas_served(meas_served),
    .interval_exp(interval_exp),
    .busy(busy),
    .drain_busy(drain_busy),
    .meas_discard(meas_discard),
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
    .ret_vertical(ret_vertical),
    .ret_kind(ret_kind),
    .ret_early(ret_early),
    .ret_late(ret_late),
    .ret_expected(ret_expected),
    .delta_valid(delta_valid),
    .delta_ready(delta_ready),
    .delta_fsp(delta_fsp),
    .delta_lane(delta_lane),
    .delta_group(delta_group),
    .delta_step(delta_step)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // reference model, written from the interface specification
  int model_acc[NUM_LANES];
  int model_staged[NUM_LANES];
  int model_exp;
  int model_quiet;
  int model_fsp;
  bit model_moved;
  bit model_free[NUM_LANES];
  bit model_counted[NUM_LANES];
  // expected step per lane: +1, -1 or 0, and its set point
  int expect_dir[NUM_LANES];
  int expect_fsp[NUM_LANES];
  // lanes cleared at the edge of the decision, in the directed test of that case
  logic [NUM_LANES-1:0] decide_clear_mask = '0;

  // testbench state of the always-on side: holds start when a step is taken
  // and end after a random time, which stands still while a measurement is
  // being added
  bit hold[NUM_LANES];
  int hold_left[NUM_LANES];
  bit hold_frozen;
  int hold_min = 20;
  int hold_max = 600;
  logic [NUM_LANES-1:0] clear_pend;
  logic [NUM_LANES-1:0] clear_request;
  logic [NUM_LANES-1:0] consume_clear;
  bit fsp_pend;
  bit fsp_request;
  bit consume_fsp;
  int accepted_lane;
  int ready_rate = 80;

  // arbiter state seen by the model
  int meas_kind;
  bit meas_open;
  bit seq_open;
  bit last_rank_open;
  bit meas_end_seen;
  bit meas_active;

  // event counts
  int steps_up = 0;
  int lane_up[NUM_LANES];
  int lane_down[NUM_LANES];
  int steps_down = 0;
  int steps_dropped = 0;
  int halvings = 0;
  int doublings = 0;
  int quiet_counts = 0;
  int few_free_skips = 0;
  int masked_samples = 0;
  int acc_saturations = 0;
  int staged_saturations = 0;
  int clears_waited = 0;
  int clears_taken = 0;
  int stalls = 0;
  int commits = 0;
  int kinds_run[7];

  function automatic int lane_of(input int channel, input int rank, input int byte_index);
    return (channel * NUM_RANKS + rank) * BYTES + byte_index;
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int clamp_interval(input int value);
    return clamp(value, int'(cfg_vref_int_min), int'(cfg_vref_int_max));
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < NUM_LANES; l++) begin
      model_acc[l] = 0;
      model_staged[l] = 0;
      expect_dir[l] = 0;
    end
    model_exp = clamp_interval(0);
    model_quiet = 0;
    model_moved = 0;
  endfunction

  // vote of one lane in one return
  function automatic int lane_vote(input int channel, input int byte_index);
    int vote = 0;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int k = 0; k < CODES; k++) begin
        int index = channel * RD_W + beat * BEAT_W + byte_index * CODES + k;
        bit low_right = (ret_early[index] == ret_expected[index]);
        bit high_right = (ret_late[index] == ret_expected[index]);
        if (!low_right && high_right) vote++;
        if (low_right && !high_right) vote--;
      end
    end
    return vote;
  endfunction

  function automatic void model_returns();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int rank = (NUM_RANKS > 1) ? int'(ret_rank[c]) : 0;
      if (!seq_open || !ret_valid[c] || !cfg_ch_en[c]) continue;
      if (ret_req[c*`FMP_REQ_W+:`FMP_REQ_W] != `FMP_REQ_VREF || !ret_vertical[c] ||
          ret_kind[c*`FMP_KIND_W+:`FMP_KIND_W] != `FMP_KIND_PATTERN) continue;
      for (int y = 0; y < BYTES; y++) begin
        int lane = lane_of(c, rank, y);
        int vote = lane_vote(c, y);
        int sum = model_staged[lane] + vote;
        if (hold[lane]) begin
          if (vote != 0) masked_samples++;
          continue;
        end
        if (sum != clamp(sum, -2048, 2047)) staged_saturations++;
        model_staged[lane] = clamp(sum, -2048, 2047);
      end
    end
  endfunction

  // a clean measurement: add, step and adapt the interval
  function automatic void model_commit();
    int threshold = (cfg_vref_threshold == 0) ? 1 : int'(cfg_vref_threshold);
    int sum = 0;
    int size;
    int free_lanes = 0;
    int counted_lanes = 0;
    commits++;
    for (int l = 0; l < NUM_LANES; l++) begin
      sum += model_staged[l];
      counted_lanes += model_counted[l];
      free_lanes += model_free[l];
    end
    size = (sum < 0) ? -sum : sum;
    for (int l = 0; l < NUM_LANES; l++) begin
      int total;
      if (hold[l]) continue;
      total = model_acc[l] + model_staged[l];
      if (total != clamp(total, -128, 127)) acc_saturations++;
      model_acc[l] = clamp(total, -128, 127);
      if (decide_clear_mask[l]) begin
        model_acc[l] = 0;
        continue;
      end
      if (model_acc[l] >= threshold || model_acc[l] <= -threshold) begin
        if (expect_dir[l] != 0) fail($sformatf("model steps lane %0d with a step outstanding", l));
        expect_dir[l] = (model_acc[l] > 0) ? 1 : -1;
        expect_fsp[l] = model_fsp;
        if (model_acc[l] > 0) begin
          steps_up++;
          lane_up[l]++;
        end else begin
          steps_down++;
          lane_down[l]++;
        end
        model_acc[l] = 0;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) model_staged[l] = 0;
    if (2 * free_lanes < counted_lanes) begin
      few_free_skips++;
    end else if (size > cfg_vref_high_mark) begin
      model_exp = clamp_interval(model_exp - 1);
      model_quiet = 0;
      halvings++;
    end else begin
      model_quiet = (model_quiet == 255) ? 255 : model_quiet + 1;
      quiet_counts++;
      if (model_quiet >= cfg_vref_quiet) begin
        model_exp = clamp_interval(model_exp + 1);
        model_quiet = 0;
        doublings++;
      end
    end
  endfunction

  function automatic void model_drop_unsent(input int lane);
    if (expect_dir[lane] != 0 && !(delta_valid && int'(delta_lane) == lane)) begin
      expect_dir[lane] = 0;
      steps_dropped++;
    end
  endfunction

  function automatic void model_delta();
    int lane = delta_lane;
    int dir;
    if (delta_group != `FMP_GROUP_BYTE) fail("delta outside the BYTE group");
    if ((delta_step & ~(36'hf << (`FMP_VREF_CODE * 4))) != 0) fail("delta moves a code other than 5");
    case (delta_step[`FMP_VREF_CODE*4+:4])
      4'b0001: dir = 1;
      4'b1111: dir = -1;
      default: dir = 0;
    endcase
    if (lane >= NUM_LANES) begin
      fail($sformatf("delta for absent lane %0d", lane));
      return;
    end
    if (hold[lane]) fail($sformatf("delta for lane %0d on hold", lane));
    if (expect_dir[lane] == 0) begin
      fail($sformatf("unexpected delta for lane %0d, step %0d", lane, dir));
    end else begin
      if (dir != expect_dir[lane]) fail($sformatf("lane %0d stepped %0d, expected %0d", lane, dir,
                                                  expect_dir[lane]));
      if (int'(delta_fsp) != expect_fsp[lane]) fail($sformatf("lane %0d step for set point %0d, expected %0d",
                                                            lane, delta_fsp, expect_fsp[lane]));
    end
    expect_dir[lane] = 0;
    accepted_lane = lane;
  endfunction

  function automatic bit steps_outstanding();
    for (int l = 0; l < NUM_LANES; l++) if (expect_dir[l] != 0) return 1;
    return 0;
  endfunction

  // the end of a measurement as the tracker reports it
  function automatic void model_end();
    bit served_expected = cfg_vref_en && meas_kind != KIND_REFUSE && meas_kind != KIND_DISABLED;
    if (meas_served !== served_expected) begin
      fail($sformatf("meas_served %b for a measurement of kind %0d", meas_served, meas_kind));
    end
    if (meas_kind == KIND_OK && !model_moved && cfg_vref_en) model_commit();
    for (int l = 0; l < NUM_LANES; l++) model_staged[l] = 0;
    model_moved = 0;
    decide_clear_mask = '0;
    meas_end_seen = 1;
    hold_frozen = 0;
  endfunction

  // always-on side and model, one step per cycle after the falling edge: the
  // testbench drives first, and the model samples what the next edge will see
  always @(negedge clk) begin
    clear_pend = (clear_pend & ~consume_clear) | clear_request;
    fsp_pend = (fsp_pend && !consume_fsp) || fsp_request;
    clear_request = '0;
    fsp_request = 0;
    consume_clear = '0;
    consume_fsp = 0;
    if (accepted_lane >= 0) begin
      hold[accepted_lane] = 1;
      hold_left[accepted_lane] = $urandom_range(hold_max, hold_min);
      accepted_lane = -1;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (hold[l] && !hold_frozen) begin
        if (hold_left[l] == 0) hold[l] = 0;
        else hold_left[l]--;
      end
      lane_hold[l] = hold[l];
    end
    lane_clear = clear_pend;
    fsp_change = fsp_pend;
    delta_ready = ($urandom_range(99) < ready_rate);

    #0.1;
    if (!rst_n) begin
      model_reset();
    end else begin
      // the end of a measurement belongs to the edge before
      if (meas_end && meas_active) model_end();
      if (interval_exp !== model_exp[`FMP_INTERVAL_EXP_W-1:0]) begin
        fail($sformatf("interval exponent %0d, expected %0d", interval_exp, model_exp));
      end

      // tracking off clears the votes and restarts the interval at its minimum
      if (!cfg_vref_en) begin
        for (int l = 0; l < NUM_LANES; l++) model_acc[l] = 0;
        model_exp = clamp_interval(0);
        model_quiet = 0;
      end

      // clears and set point changes are taken at an edge of the gated clock
      if (clk_en) begin
        consume_clear = clear_pend;
        consume_fsp = fsp_pend;
      end else if ((|clear_pend) || fsp_pend) begin
        clears_waited++;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (consume_clear[l]) begin
          clears_taken++;
          if (!decide_clear_mask[l]) model_acc[l] = 0;
          model_drop_unsent(l);
        end
      end
      if (consume_fsp) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          model_acc[l] = 0;
          model_staged[l] = 0;
          model_drop_unsent(l);
        end
        if (meas_open) model_moved = 1;
      end
      if (meas_discard) begin
        for (int l = 0; l < NUM_LANES; l++) model_staged[l] = 0;
        if (meas_open) model_moved = 1;
      end

      model_returns();

      // the free lanes at the end of the last sequence
      if (seq_done && last_rank_open) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          model_counted[l] = cfg_ch_en[l/CH_LANES];
          model_free[l] = cfg_ch_en[l/CH_LANES] && !hold[l];
        end
        hold_frozen = 1;
      end

      if (delta_valid && delta_ready) model_delta();
      if (delta_valid && !delta_ready) stalls++;
    end
  end

  // stimulus, driven right after the falling edge
  bit random_clears = 0;
  int early_rate[NUM_LANES];
  int late_rate[NUM_LANES];
  int forced_vote[NUM_LANES];
  bit force_votes;

  task automatic idle_returns();
    ret_valid = '0;
    ret_req = '0;
    ret_rank = '0;
    ret_vertical = '0;
    ret_kind = '0;
    ret_early = '0;
    ret_late = '0;
    ret_expected = '0;
  endtask

  // a return of one channel: random data with the bias of each lane, or an
  // exact vote per lane
  task automatic drive_return(input int channel, input int rank);
    logic [RD_W-1:0] expected = {$urandom(), $urandom(), $urandom()};
    logic [RD_W-1:0] early = expected;
    logic [RD_W-1:0] late = expected;
    for (int y = 0; y < BYTES; y++) begin
      int lane = lane_of(channel, rank, y);
      int count = 0;
      for (int beat = 0; beat < BEATS; beat++) begin
        for (int k = 0; k < CODES; k++) begin
          int index = beat * BEAT_W + y * CODES + k;
          if (force_votes) begin
            if (count < forced_vote[lane]) begin
              early[index] = !expected[index];
            end else if (count < -forced_vote[lane]) begin
              late[index] = !expected[index];
            end else if ($urandom_range(3) == 0) begin
              early[index] = !expected[index];
              late[index] = !expected[index];
            end
            count++;
          end else begin
            if ($urandom_range(99) < early_rate[lane]) early[index] = !expected[index];
            if ($urandom_range(99) < late_rate[lane]) late[index] = !expected[index];
          end
        end
      end
    end
    ret_valid[channel] = 1;
    ret_req[channel*`FMP_REQ_W+:`FMP_REQ_W] = `FMP_REQ_VREF;
    ret_rank[channel] = (NUM_RANKS > 1) ? rank[0] : $urandom_range(1);
    ret_vertical[channel] = 1;
    ret_kind[channel*`FMP_KIND_W+:`FMP_KIND_W] = `FMP_KIND_PATTERN;
    ret_early[channel*RD_W+:RD_W] = early;
    ret_late[channel*RD_W+:RD_W] = late;
    ret_expected[channel*RD_W+:RD_W] = expected;
  endtask

  // a return that must cast no vote: another requester, no vertical flag or
  // another capture kind
  task automatic drive_foreign(input int channel, input int rank);
    force_votes = 0;
    drive_return(channel, rank);
    case ($urandom_range(2))
      0: ret_req[channel*`FMP_REQ_W+:`FMP_REQ_W] = $urandom_range(2);
      1: ret_vertical[channel] = 0;
      default: ret_kind[channel*`FMP_KIND_W+:`FMP_KIND_W] = $urandom_range(2, 1);
    endcase
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_returns();
    seq_req_ready = 0;
    seq_refused = 0;
    seq_done = 0;
    seq_ok = 0;
    meas_discard = 0;
  endtask

  task automatic set_bias(input int mode);
    for (int l = 0; l < NUM_LANES; l++) begin
      int pick = (mode < 0) ? $urandom_range(4) : mode;
      case (pick)
        0: begin early_rate[l] = 60; late_rate[l] = 5; end
        1: begin early_rate[l] = 5; late_rate[l] = 60; end
        2: begin early_rate[l] = 20; late_rate[l] = 20; end
        3: begin early_rate[l] = 0; late_rate[l] = 0; end
        default: begin early_rate[l] = $urandom_range(40); late_rate[l] = $urandom_range(40); end
      endcase
    end
  endtask

  // one measurement from the arbiter's side; the return count is per channel
  // and sequence
  task automatic measure(input int kind, input int returns, input bit exact);
    int bad_rank = $urandom_range(NUM_RANKS - 1);
    int cycles;
    bit stop = 0;
    kinds_run[kind]++;
    meas_kind = kind;
    if (kind == KIND_DISABLED) cfg_vref_en = 0;
    model_fsp = cur_fsp;
    meas_go = 1;
    meas_active = 1;
    meas_end_seen = 0;
    meas_open = 0;
    force_votes = exact;
    next_cycle();
    meas_open = cfg_vref_en;

    for (int rank = 0; rank < NUM_RANKS && !stop && kind != KIND_DISABLED; rank++) begin
      cycles = 0;
      do begin
        next_cycle();
        cycles++;
      end while (!seq_req_valid && cycles < TIMEOUT);
      if (!seq_req_valid) begin
        fail("no sequence request");
        return;
      end
      if (seq_req_slot != `FMP_SLOT_VREF_TRACK || int'(seq_req_rank) != rank) begin
        fail($sformatf("request for slot %0d rank %0d, expected slot 9 rank %0d", seq_req_slot,
                       seq_req_rank, rank));
      end
      repeat ($urandom_range(3)) next_cycle();
      if (kind == KIND_REFUSE && rank == bad_rank) begin
        seq_refused = 1;
        next_cycle();
        break;
      end
      seq_req_ready = 1;
      next_cycle();
      seq_open = 1;
      last_rank_open = (rank == NUM_RANKS - 1);

      for (int n = 0; n < returns; n++) begin
        repeat ($urandom_range(2)) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if ($urandom_range(99) < 15) drive_foreign(c, rank);
          end
          next_cycle();
        end
        force_votes = exact;
        for (int c = 0; c < NUM_CHANNELS; c++) drive_return(c, rank);
        if (n == returns / 2 && rank == bad_rank) begin
          if (kind == KIND_DISCARD) meas_discard = 1;
          if (kind == KIND_MOVE) begin
            cur_fsp = (cur_fsp + 1) % NUM_FSP;
            fsp_request = 1;
          end
          if (kind == KIND_RESET) begin
            rst_n = 0;
            stop = 1;
            break;
          end
          if (random_clears && $urandom_range(3) == 0 && !steps_outstanding()) clear_request = $urandom();
        end
        if (n < returns - 1) next_cycle();
      end
      if (stop) break;

      // seq_done may come with the last return
      if ($urandom_range(1)) next_cycle();
      repeat ($urandom_range(2)) next_cycle();
      seq_done = 1;
      seq_ok = !(kind == KIND_FAIL && rank == bad_rank);
      next_cycle();
      seq_open = 0;
      last_rank_open = 0;
      if (kind == KIND_FAIL && rank == bad_rank) break;
    end

    if (kind == KIND_RESET) begin
      seq_open = 0;
      last_rank_open = 0;
      meas_go = 0;
      meas_active = 0;
      meas_open = 0;
      repeat (4) next_cycle();
      for (int l = 0; l < NUM_LANES; l++) hold[l] = 0;
      clear_pend = '0;
      fsp_pend = 0;
      accepted_lane = -1;
      rst_n = 1;
      next_cycle();
      return;
    end

    cycles = 0;
    while (!meas_end_seen && cycles < TIMEOUT) begin
      next_cycle();
      cycles++;
    end
    if (!meas_end_seen) fail("no meas_end");
    // meas_go stays high in the cycle of meas_end
    next_cycle();
    meas_go = 0;
    meas_active = 0;
    meas_open = 0;
    next_cycle();
    if (kind == KIND_DISABLED) begin
      repeat (3) next_cycle();
      cfg_vref_en = 1;
    end
  endtask

  task automatic wait_idle();
    int cycles = 0;
    while ((busy || steps_outstanding()) && cycles < TIMEOUT) begin
      next_cycle();
      cycles++;
    end
    if (steps_outstanding()) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (expect_dir[l] != 0) fail($sformatf("no delta for lane %0d", l));
        expect_dir[l] = 0;
      end
    end
  endtask

  task automatic settle(input int cycles);
    wake = 1;
    repeat (cycles) next_cycle();
  endtask

  function automatic void set_exact(input int lane, input int vote);
    for (int l = 0; l < NUM_LANES; l++) forced_vote[l] = 0;
    forced_vote[lane] = vote;
  endfunction

  // accumulator saturation: 127 - 130 = -3 steps down at 3, -128 + 135 = 7 steps up
  task automatic directed_saturation();
    wait_idle();
    hold_max = 10;
    hold_min = 5;
    repeat (hold_max + 5) next_cycle();
    cfg_ch_en = '1;
    cfg_vref_threshold = 8'd255;
    set_exact(0, 36);
    measure(KIND_OK, 10 / NUM_RANKS + 1, 1);
    cfg_vref_threshold = 8'd3;
    set_exact(0, -26);
    begin
      int count_before = lane_down[0];
      measure(KIND_OK, 5, 1);
      if (lane_down[0] != count_before + 1) fail("saturated accumulator did not step down");
    end
    wait_idle();
    repeat (hold_max + 5) next_cycle();

    cfg_vref_threshold = 8'd255;
    set_exact(0, -36);
    measure(KIND_OK, 10 / NUM_RANKS + 1, 1);
    cfg_vref_threshold = 8'd3;
    set_exact(0, 27);
    begin
      int count_before = lane_up[0];
      measure(KIND_OK, 5, 1);
      if (lane_up[0] != count_before + 1) fail("saturated accumulator did not step up");
    end
    wait_idle();
    repeat (hold_max + 5) next_cycle();

    // staged vote: 60 returns of +36 saturate at 2047, below a high mark of 2100
    cfg_vref_high_mark = 16'd2100;
    cfg_vref_threshold = 8'd255;
    set_exact(0, 36);
    begin
      int exp_before = model_exp;
      int saturations = staged_saturations;
      measure(KIND_OK, 60, 1);
      if (staged_saturations == saturations) fail("staged vote did not saturate");
      if (model_exp < exp_before) fail("saturated staged vote halved the interval");
    end

    // a staged vote that wrapped would have left the accumulator negative
    cfg_vref_threshold = 8'd100;
    set_exact(0, 0);
    begin
      int count_before = lane_up[0];
      measure(KIND_OK, 1, 1);
      if (lane_up[0] != count_before + 1) fail("accumulator after a saturated staged vote did not step up");
    end
    wait_idle();
    cfg_vref_high_mark = 16'd96;
  endtask

  // a clear of a lane in the cycle of the decision wins over its step, and a
  // clear or set point change drops the steps not yet offered
  task automatic directed_clears();
    int cycles;
    int first_up;
    int last_up;
    wait_idle();
    repeat (hold_max + 5) next_cycle();
    cfg_vref_threshold = 8'd4;
    set_exact(0, 36);
    forced_vote[NUM_LANES-1] = 36;
    first_up = lane_up[0] + lane_down[0];
    last_up = lane_up[NUM_LANES-1];
    fork
      measure(KIND_OK, 2, 1);
      begin
        cycles = 0;
        while (!dut.decide && cycles < TIMEOUT) begin
          @(negedge clk);
          cycles++;
        end
        decide_clear_mask[0] = 1;
        clear_pend[0] = 1;
        lane_clear[0] = 1;
      end
    join
    if (lane_up[0] + lane_down[0] != first_up) fail("lane cleared at the decision stepped");
    if (lane_up[NUM_LANES-1] != last_up + 1) fail("lane beside the cleared one did not step");
    wait_idle();
    repeat (hold_max + 5) next_cycle();

    // steps held back by the code file, then a clear and a set point change
    for (int round = 0; round < 2; round++) begin
      int dropped = steps_dropped;
      ready_rate = 0;
      for (int l = 0; l < NUM_LANES; l++) forced_vote[l] = 36;
      measure(KIND_OK, 2, 1);
      repeat (8) next_cycle();
      if (round == 0) begin
        clear_request = '1;
      end else begin
        cur_fsp = (cur_fsp + 1) % NUM_FSP;
        fsp_request = 1;
      end
      repeat (3) next_cycle();
      ready_rate = 80;
      wait_idle();
      if (NUM_LANES > 1 && steps_dropped == dropped) fail("no unsent step was dropped");
      repeat (hold_max + 5) next_cycle();
    end
  endtask

  // a common ramp steps every lane together; while most lanes are held the
  // interval must stand still
  task automatic directed_ramp();
    int skips = few_free_skips;
    wait_idle();
    hold_min = 2000;
    hold_max = 4000;
    cfg_ch_en = '1;
    cfg_vref_threshold = 8'd8;
    cfg_vref_high_mark = 16'd0;
    set_bias(0);
    repeat (4) begin
      measure(KIND_OK, 3, 0);
      repeat (20) next_cycle();
    end
    if (few_free_skips == skips) fail("no measurement with fewer than half the lanes free");
    wait_idle();
    repeat (hold_max + 5) next_cycle();
    hold_min = 20;
    hold_max = 600;
    cfg_vref_high_mark = 16'd96;
  endtask

  // the interval at the ends of its range: a halving at exponent 0 and a
  // doubling at 31 stay where they are
  task automatic set_limits(input int low, input int high);
    cfg_vref_int_min = low;
    cfg_vref_int_max = high;
    model_exp = clamp_interval(model_exp);
  endtask

  task automatic directed_limits();
    int halved = halvings;
    int doubled = doublings;
    wait_idle();
    repeat (hold_max + 5) next_cycle();
    cfg_vref_threshold = 8'd255;
    set_limits(0, 0);
    cfg_vref_high_mark = 16'd0;
    set_exact(0, 10);
    measure(KIND_OK, 1, 1);
    set_limits(31, 31);
    cfg_vref_high_mark = 16'hffff;
    cfg_vref_quiet = 8'd1;
    measure(KIND_OK, 1, 1);
    set_limits(3, 8);
    measure(KIND_OK, 1, 1);
    if (halvings != halved + 1 || doublings != doubled + 2) fail("interval limits not reached");
    cfg_vref_high_mark = 16'd96;
    cfg_vref_quiet = 8'd3;
  endtask

  task automatic random_measurements(input int count);
    for (int n = 0; n < count; n++) begin
      int pick = $urandom_range(99);
      int kind = (pick < 55) ? KIND_OK : (pick < 65) ? KIND_FAIL : (pick < 72) ? KIND_REFUSE :
        (pick < 79) ? KIND_DISCARD : (pick < 86) ? KIND_MOVE : (pick < 93) ? KIND_DISABLED :
        KIND_RESET;
      if (kind == KIND_MOVE && NUM_FSP < 2) kind = KIND_OK;
      // a disable waits for the steps, which it would otherwise lose
      if (kind == KIND_DISABLED) wait_idle();
      if ($urandom_range(3) == 0) set_bias(-1);
      if ($urandom_range(4) == 0) begin
        cfg_vref_threshold = $urandom_range(40);
        cfg_vref_quiet = $urandom_range(6);
        cfg_vref_high_mark = $urandom_range(300);
        cfg_ch_en = ($urandom_range(5) == 0) ? NUM_CHANNELS'($urandom()) : '1;
        ready_rate = ($urandom_range(3) == 0) ? 10 : 80;
      end
      if ($urandom_range(9) == 0 && !steps_outstanding()) clear_request = $urandom();
      if ($urandom_range(19) == 0 && !steps_outstanding() && NUM_FSP > 1) begin
        cur_fsp = $urandom_range(NUM_FSP - 1);
        fsp_request = 1;
      end
      if ($urandom_range(19) == 0) meas_discard = 1;
      // returns outside a measurement are never counted
      wake = ($urandom_range(2) == 0);
      repeat ($urandom_range(40, 1)) begin
        next_cycle();
        if ($urandom_range(9) == 0) drive_return($urandom_range(NUM_CHANNELS - 1), 0);
      end
      next_cycle();
      wake = 0;
      measure(kind, $urandom_range(4, 1), 0);
    end
  endtask

  int measurements;

  initial begin
    if (!$value$plusargs("measurements=%d", measurements)) measurements = 600;
    cfg_vref_en = 1;
    cfg_ch_en = '1;
    cfg_vref_threshold = 8'd12;
    cfg_vref_quiet = 8'd3;
    cfg_vref_int_min = 5'd3;
    cfg_vref_int_max = 5'd8;
    cfg_vref_high_mark = 16'd96;
    cur_fsp = '0;
    meas_go = 0;
    meas_discard = 0;
    seq_req_ready = 0;
    seq_refused = 0;
    seq_done = 0;
    seq_ok = 0;
    wake = 0;
    clear_pend = '0;
    clear_request = '0;
    consume_clear = '0;
    fsp_pend = 0;
    fsp_request = 0;
    consume_fsp = 0;
    accepted_lane = -1;
    hold_frozen = 0;
    force_votes = 0;
    meas_active = 0;
    meas_open = 0;
    seq_open = 0;
    last_rank_open = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      hold[l] = 0;
      hold_left[l] = 0;
      forced_vote[l] = 0;
      lane_up[l] = 0;
      lane_down[l] = 0;
    end
    for (int k = 0; k < 7; k++) kinds_run[k] = 0;
    idle_returns();
    set_bias(-1);
    repeat (4) next_cycle();
    rst_n = 1;
    settle(4);
    wake = 0;

    directed_saturation();
    directed_clears();
    directed_ramp();
    directed_limits();
    random_clears = 1;
    random_measurements(measurements);
    wait_idle();

    $display("commits %0d, steps up %0d, down %0d, dropped %0d; halvings %0d, doublings %0d, quiet %0d, few free %0d",
             commits, steps_up, steps_down, steps_dropped, halvings, doublings, quiet_counts, few_free_skips);
    $display("masked samples %0d, accumulator saturations %0d, staged saturations %0d, stalls %0d",
             masked_samples, acc_saturations, staged_saturations, stalls);
    $display("clears taken %0d, cycles with a clear waiting %0d; kinds ok %0d fail %0d refuse %0d discard %0d move %0d disabled %0d reset %0d",
             clears_taken, clears_waited, kinds_run[KIND_OK], kinds_run[KIND_FAIL], kinds_run[KIND_REFUSE],
             kinds_run[KIND_DISCARD], kinds_run[KIND_MOVE], kinds_run[KIND_DISABLED], kinds_run[KIND_RESET]);
    if (steps_up == 0 || steps_down == 0 || halvings == 0 || doublings == 0 || few_free_skips == 0 ||
        masked_samples == 0 || acc_saturations == 0 || staged_saturations == 0 || stalls == 0 ||
        clears_taken == 0 || clears_waited == 0) begin
      fail("an event of the test plan was never reached");
    end
    if (errors == 0) $display("TEST PASSED tb_vref_tracker");
    else $fatal(1, "TEST FAILED tb_vref_tracker: %0d errors", errors);
    $finish;
  end

endmodule
