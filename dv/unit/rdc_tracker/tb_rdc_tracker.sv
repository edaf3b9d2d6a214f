`timescale 1ns / 10ps
`include "fmp_defs.vh"

module tb_rdc_tracker;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int CODES = `FMP_CODES_PER_GROUP;
  localparam int NUM_BITS = NUM_LANES * CODES;
  localparam int BEATS = `FMP_READ_BEATS;
  localparam int BEAT_W = `FMP_BEAT_W;
  localparam int RD_W = `FMP_RD_W;
  localparam int TIMEOUT = 2000;

  // measurement kinds
  localparam int KIND_OK = 0;
  localparam int KIND_REFUSE = 1;
  localparam int KIND_FAIL = 2;
  localparam int KIND_DISABLED = 3;
  localparam int KIND_DROP = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  // configuration
  logic cfg_rdc_en;
  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [7:0] cfg_rdc_threshold;
  logic [7:0] cfg_rdc_quiet;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max;
  logic [15:0] cfg_rdc_high_mark;
  logic [`FMP_FSP_W-1:0] cur_fsp;

  // arbiter and timer side
  logic due;
  logic meas_go;
  wire meas_end;
  wire meas_served;
  wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp;
  wire busy;
  wire drain_busy;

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
  logic [NUM_CHANNELS*RD_W-1:0] ret_center;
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
  logic delta_resp_valid;
  logic [`FMP_SRC_W-1:0] delta_resp_source;
  logic [`FMP_LANE_W-1:0] delta_resp_lane;
  logic [`FMP_GROUP_SEL_W-1:0] delta_resp_group;
  logic [CODES-1:0] delta_resp_mask;
  logic [CODES-1:0] delta_resp_sat;
  logic delta_resp_stale;
  logic [NUM_LANES-1:0] lane_served;

  // gated clock, with the enables and held events of the top level
  logic lowpower;
  wire clk_en;
  wire gclk;
  wire [NUM_LANES-1:0] tracker_lane_served;
  wire fsp_change;

  fmp_lp_clock_enables #(
    .NUM_LANES(NUM_LANES)
  ) u_clock_enables (
    .clk(clk),
    .rst_n(rst_n),
    .lowpower_active(lowpower),
    .meas_discard(1'b0),
    .cur_fsp(cur_fsp),
    .delta_resp_valid(delta_resp_valid),
    .delta_resp_source(delta_resp_source),
    .lane_served(lane_served),
    .word_set_valid(1'b0),
    .word_set_lane('0),
    .word_set_group('0),
    .cfg_rdc_en(cfg_rdc_en),
    .rdc_due(due),
    .rdc_meas_go(meas_go),
    .rdc_busy(busy),
    .rdc_drain_busy(drain_busy),
    .cfg_osc_en(1'b0),
    .osc_due(1'b0),
    .osc_meas_go(1'b0),
    .osc_busy(1'b0),
    .osc_drain_busy(1'b0),
    .train_busy(1'b0),
    .train_wake(1'b0),
    .train_start(1'b0),
    .train_drain_busy(1'b0),
    .rdc_clk_en(clk_en),
    .osc_clk_en(),
    .seq_clk_en(),
    .rdc_lane_served(tracker_lane_served),
    .rdc_fsp_change(fsp_change),
    .osc_word_set_valid(),
    .osc_word_set_lane(),
    .osc_word_set_group(),
    .seq_train_start(),
    .train_start_held()
  );

  fmp_clock_gate u_clock_gate (
    .clk(clk),
    .enable(clk_en),
    .test_enable(1'b0),
    .gclk(gclk)
  );

  fmp_rdc_tracker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS(NUM_RANKS),
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk(gclk),
    .rst_n(rst_n),
    .cfg_rdc_en(cfg_rdc_en),
    .cfg_ch_en(cfg_ch_en),
    .cfg_rdc_threshold(cfg_rdc_threshold),
    .cfg_rdc_quiet(cfg_rdc_quiet),
    .cfg_rdc_int_min(cfg_rdc_int_min),
    .cfg_rdc_int_max(cfg_rdc_int_max),
    .cfg_rdc_high_mark(cfg_rdc_high_mark),
    .cur_fsp(cur_fsp),
    .fsp_change(fsp_change),
    .meas_go(meas_go),
    .meas_end(meas_end),
    .meas_served(meas_served),
    .interval_exp(interval_exp),
    .busy(busy),
    .drain_busy(drain_busy),
    .meas_discard(1'b0),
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
    .ret_center(ret_center),
    .ret_early(ret_early),
    .ret_late(ret_late),
    .ret_expected(ret_expected),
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
    .delta_resp_stale(delta_resp_stale),
    .lane_served(tracker_lane_served)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // reference model of the vote
  int model_vote[NUM_BITS];
  int model_staged[NUM_BITS];
  bit model_hold[NUM_BITS];
  bit model_landed[NUM_BITS];
  bit model_sent[NUM_BITS];
  int model_sum;
  int model_exp;
  int model_quiet;
  int model_fsp;
  // set point of the votes; the scenarios with fixed expectations keep it
  int model_vote_fsp;
  int fsp_keep = 1;
  int fsp_move_mid = 0;

  // bias of each bit, in percent per beat
  int early_rate[NUM_BITS];
  int late_rate[NUM_BITS];

  // expected deltas per lane, oldest first
  typedef struct {
    logic [`FMP_FSP_W-1:0] fsp;
    logic [`FMP_DELTA_VEC_W-1:0] step;
  } delta_t;
  delta_t expected_delta[NUM_LANES][$];

  // accepted deltas waiting for a response
  typedef struct {
    int lane;
    logic [CODES-1:0] mask;
  } accepted_t;
  accepted_t accepted[$];

  int deltas_seen = 0;
  int steps_up = 0;
  int steps_down = 0;
  int holds_ended_sat = 0;
  int holds_ended_stale = 0;
  int holds_ended_served = 0;
  int blocked_steps = 0;
  int gated_cycles = 0;
  int halvings = 0;
  int doublings = 0;
  int set_point_clears = 0;
  int moved_measurements = 0;
  int held_measurements = 0;
  int stopped_clears = 0;

  function automatic int saturate(input int value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  function automatic int clamp_interval(input int value);
    if (value < int'(cfg_rdc_int_min)) return int'(cfg_rdc_int_min);
    if (value > int'(cfg_rdc_int_max)) return int'(cfg_rdc_int_max);
    return value;
  endfunction

  function automatic int lane_of(input int channel, input int rank, input int byte_index);
    return (channel * NUM_RANKS + rank) * `FMP_BYTES_PER_CH + byte_index;
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < NUM_BITS; b++) begin
      model_vote[b] = 0;
      model_staged[b] = 0;
      model_hold[b] = 0;
      model_landed[b] = 0;
      model_sent[b] = 0;
    end
    model_sum = 0;
    // tracking off: the next enable starts from the shortest interval
    model_exp = 0;
    model_quiet = 0;
  endfunction

  // the votes and the staged votes of an open measurement are dropped when the
  // current set point changes (interface specification, Read-center tracker)
  function automatic void model_set_point(input int fsp);
    bit any = 0;
    if (fsp == model_vote_fsp) return;
    model_vote_fsp = fsp;
    for (int b = 0; b < NUM_BITS; b++) begin
      if (model_vote[b] != 0) any = 1;
      model_vote[b] = 0;
      model_staged[b] = 0;
    end
    model_sum = 0;
    if (any) set_point_clears++;
  endfunction

  function automatic void model_discard();
    for (int b = 0; b < NUM_BITS; b++) model_staged[b] = 0;
    model_sum = 0;
  endfunction

  // one capture of one channel and rank
  function automatic void model_capture(input int channel, input int rank,
                                        input logic [RD_W-1:0] early_err,
                                        input logic [RD_W-1:0] late_err);
    if (!cfg_ch_en[channel]) return;
    for (int y = 0; y < `FMP_BYTES_PER_CH; y++) begin
      for (int k = 0; k < CODES; k++) begin
        int b = lane_of(channel, rank, y) * CODES + k;
        int inc = 0;
        for (int beat = 0; beat < BEATS; beat++) begin
          inc += early_err[beat*BEAT_W+y*CODES+k];
          inc -= late_err[beat*BEAT_W+y*CODES+k];
        end
        if (!model_hold[b]) begin
          model_staged[b] = saturate(model_staged[b] + inc);
          model_sum += inc;
        end
      end
    end
  endfunction

  function automatic void model_commit();
    int threshold = (cfg_rdc_threshold == 0) ? 1 : int'(cfg_rdc_threshold);
    int exp_used = clamp_interval(model_exp);
    int size = (model_sum < 0) ? -model_sum : model_sum;
    int free_bits = 0;
    int all_bits = 0;
    // the bits of the enabled channels, free when not on hold as the last sequence ends
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!cfg_ch_en[lane/(NUM_RANKS*`FMP_BYTES_PER_CH)]) continue;
      for (int k = 0; k < CODES; k++) begin
        all_bits++;
        if (!model_hold[lane*CODES+k]) free_bits++;
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [`FMP_DELTA_VEC_W-1:0] step = '0;
      for (int k = 0; k < CODES; k++) begin
        int b = lane * CODES + k;
        if (model_hold[b]) begin
          if (model_staged[b] != 0) fail("model staged a held bit");
          if ((early_rate[b] > 50 || late_rate[b] > 50)) blocked_steps++;
          continue;
        end
        model_vote[b] = saturate(model_vote[b] + model_staged[b]);
        if (model_vote[b] >= threshold) begin
          step[k*4+:4] = 4'b0001;
          steps_up++;
        end else if (model_vote[b] <= -threshold) begin
          step[k*4+:4] = 4'b1111;
          steps_down++;
        end
        if (step[k*4+:4] != 0) begin
          model_vote[b] = 0;
          model_hold[b] = 1;
          model_landed[b] = 0;
          model_sent[b] = 0;
        end
      end
      if (step != 0) begin
        delta_t entry;
        entry.fsp = model_fsp[`FMP_FSP_W-1:0];
        entry.step = step;
        expected_delta[lane].push_back(entry);
      end
    end
    for (int b = 0; b < NUM_BITS; b++) model_staged[b] = 0;
    if (2 * free_bits < all_bits) begin
      held_measurements++;
    end else if (size > cfg_rdc_high_mark) begin
      model_exp = clamp_interval(exp_used - 1);
      model_quiet = 0;
      halvings++;
    end else begin
      model_quiet++;
      if (model_quiet >= cfg_rdc_quiet) begin
        model_exp = clamp_interval(exp_used + 1);
        model_quiet = 0;
        doublings++;
      end
    end
    model_sum = 0;
  endfunction

  // code file responses and served lanes; a response counts for a bit only
  // once the delta carrying its step was accepted
  function automatic void model_response(input int lane, input logic [CODES-1:0] mask,
                                         input logic [CODES-1:0] sat, input bit stale);
    for (int k = 0; k < CODES; k++) begin
      int b = lane * CODES + k;
      if (!mask[k] || !model_hold[b] || !model_sent[b]) continue;
      if (stale || sat[k]) begin
        model_hold[b] = 0;
        model_landed[b] = 0;
        model_sent[b] = 0;
        model_vote[b] = 0;
        if (stale) holds_ended_stale++;
        else holds_ended_sat++;
      end else begin
        model_landed[b] = 1;
      end
    end
  endfunction

  function automatic void model_served(input logic [NUM_LANES-1:0] lanes);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lanes[lane]) continue;
      for (int k = 0; k < CODES; k++) begin
        int b = lane * CODES + k;
        if (model_hold[b] && model_landed[b]) begin
          model_hold[b] = 0;
          model_landed[b] = 0;
          model_sent[b] = 0;
          model_vote[b] = 0;
          holds_ended_served++;
        end
      end
    end
  endfunction

  function automatic bit model_any_hold();
    for (int b = 0; b < NUM_BITS; b++) if (model_hold[b]) return 1;
    return 0;
  endfunction

  function automatic bit deltas_outstanding();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (expected_delta[lane].size() != 0) return 1;
    end
    return 0;
  endfunction

  // delta port
  int ready_rate = 100;

  always @(posedge clk) begin
    delta_ready <= ($urandom_range(99) < ready_rate);
  end

  // monitors sample in mid-cycle, so the model sees an acceptance before any
  // stimulus that the tracker can only see after it
  always @(negedge clk) begin
    if (rst_n && delta_valid && delta_ready) begin
      int lane;
      lane = int'(delta_lane);
      deltas_seen++;
      if (lane >= NUM_LANES) begin
        fail($sformatf("delta for lane %0d", lane));
      end else if (expected_delta[lane].size() == 0) begin
        fail($sformatf("unexpected delta lane %0d step %h", lane, delta_step));
      end else begin
        delta_t entry;
        accepted_t taken;
        entry = expected_delta[lane].pop_front();
        if (delta_step !== entry.step || delta_fsp !== entry.fsp) begin
          fail($sformatf("lane %0d delta step %h fsp %0d, expected %h fsp %0d", lane,
                         delta_step, delta_fsp, entry.step, entry.fsp));
        end
        if (delta_group !== `FMP_GROUP_RD) fail("delta group");
        taken.lane = lane;
        for (int k = 0; k < CODES; k++) begin
          taken.mask[k] = (entry.step[k*4+:4] != 0);
          if (taken.mask[k] && model_hold[lane*CODES+k]) model_sent[lane*CODES+k] = 1;
        end
        accepted.push_back(taken);
      end
    end
  end

  // measurement ends
  int end_count = 0;
  int served_count = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (meas_end) end_count++;
      if (meas_served) served_count++;
      if (!clk_en) gated_cycles++;
    end
  end

  // stimulus helpers
  // stimulus changes shortly after the edge, never at it
  task automatic tick(input int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #0.3;
    end
  endtask

  task automatic idle_inputs();
    due = 1'b0;
    meas_go = 1'b0;
    seq_req_ready = 1'b0;
    seq_done = 1'b0;
    seq_ok = 1'b0;
    seq_refused = 1'b0;
    ret_valid = '0;
    ret_req = '0;
    ret_rank = '0;
    delta_resp_valid = 1'b0;
    delta_resp_source = '0;
    delta_resp_lane = '0;
    delta_resp_group = '0;
    delta_resp_mask = '0;
    delta_resp_sat = '0;
    delta_resp_stale = 1'b0;
    lane_served = '0;
  endtask

  task automatic wait_request(input int rank);
    int cycles = 0;
    while (!seq_req_valid) begin
      tick();
      if (++cycles > TIMEOUT) begin
        fail("no sequence request");
        return;
      end
    end
    if (seq_req_rank !== rank[0] && NUM_RANKS > 1) fail("request for the wrong rank");
    if (seq_req_slot !== `FMP_SLOT_RDC_READ) fail("request for the wrong slot");
    if (seq_req_operand !== '0) fail("request with an operand");
  endtask

  task automatic wait_end(input int ends_before, input bit expect_served,
                          input int served_before);
    int cycles = 0;
    while (end_count == ends_before) begin
      tick();
      if (++cycles > TIMEOUT) begin
        fail("no meas_end");
        return;
      end
    end
    if (end_count != ends_before + 1) fail("more than one meas_end");
    if (served_count != served_before + (expect_served ? 1 : 0)) begin
      fail($sformatf("meas_served count %0d, expected %0d", served_count,
                     served_before + (expect_served ? 1 : 0)));
    end
  endtask

  // random samples for one capture of one channel
  task automatic make_capture(input int channel, input int rank, output logic [RD_W-1:0] early,
                              output logic [RD_W-1:0] late, output logic [RD_W-1:0] expected,
                              output logic [RD_W-1:0] early_err,
                              output logic [RD_W-1:0] late_err);
    for (int i = 0; i < RD_W; i++) expected[i] = 1'($urandom_range(1));
    early_err = '0;
    late_err = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int y = 0; y < `FMP_BYTES_PER_CH; y++) begin
        for (int k = 0; k < CODES; k++) begin
          int b = lane_of(channel, rank, y) * CODES + k;
          int position = beat * BEAT_W + y * CODES + k;
          early_err[position] = ($urandom_range(99) < early_rate[b]);
          late_err[position] = ($urandom_range(99) < late_rate[b]);
        end
      end
    end
    early = expected ^ early_err;
    late = expected ^ late_err;
  endtask

  // the captures of one sequence on every channel, some foreign returns mixed
  // in; seq_done can come with the last capture
  task automatic play_captures(input int rank, input bit done_with_last, input bit ok);
    int remaining[NUM_CHANNELS];
    bit pending = 1;
    for (int c = 0; c < NUM_CHANNELS; c++) remaining[c] = 1 + $urandom_range(2);
    tick(1 + $urandom_range(2));
    while (pending) begin
      logic [NUM_CHANNELS-1:0] valid = '0;
      logic [NUM_CHANNELS*`FMP_REQ_W-1:0] requester = '0;
      logic [NUM_CHANNELS-1:0] ranks = '0;
      logic [NUM_CHANNELS*RD_W-1:0] center = '0;
      logic [NUM_CHANNELS*RD_W-1:0] early = '0;
      logic [NUM_CHANNELS*RD_W-1:0] late = '0;
      logic [NUM_CHANNELS*RD_W-1:0] expected = '0;
      pending = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [RD_W-1:0] e;
        logic [RD_W-1:0] l;
        logic [RD_W-1:0] x;
        logic [RD_W-1:0] early_err;
        logic [RD_W-1:0] late_err;
        if (remaining[c] > 0 && $urandom_range(2) != 0) begin
          bit foreign = ($urandom_range(9) == 0);
          make_capture(c, rank, e, l, x, early_err, late_err);
          valid[c] = 1'b1;
          requester[c*`FMP_REQ_W+:`FMP_REQ_W] = foreign ? `FMP_REQ_OSC : `FMP_REQ_RDC;
          ranks[c] = rank[0];
          for (int i = 0; i < RD_W; i++) center[c*RD_W+i] = 1'($urandom_range(1));
          early[c*RD_W+:RD_W] = e;
          late[c*RD_W+:RD_W] = l;
          expected[c*RD_W+:RD_W] = x;
          if (!foreign) begin
            model_capture(c, rank, early_err, late_err);
            remaining[c]--;
          end
        end
        if (remaining[c] > 0) pending = 1;
      end
      ret_valid = valid;
      ret_req = requester;
      ret_rank = ranks;
      ret_center = center;
      ret_early = early;
      ret_late = late;
      ret_expected = expected;
      if (!pending && done_with_last) begin
        seq_done = 1'b1;
        seq_ok = ok;
      end
      tick();
    end
    ret_valid = '0;
    seq_done = 1'b0;
    seq_ok = 1'b0;
  endtask

  // one measurement window as the arbiter and the injector would run it
  task automatic measure(input int kind, input int bad_rank = 0);
    int ends_before = end_count;
    int served_before = served_count;
    bit disabled = (kind == KIND_DISABLED);
    bit failing;
    bit with_last;
    bit moved = 0;
    if (disabled) cfg_rdc_en = 1'b0;
    if (fsp_keep == 0 && $urandom_range(3) == 0) cur_fsp = `FMP_FSP_W'($urandom_range(3));
    model_set_point(int'(cur_fsp));
    due = 1'b1;
    tick(1 + $urandom_range(3));
    model_fsp = int'(cur_fsp);
    meas_go = 1'b1;
    if (disabled) begin
      tick();
      model_reset();
      wait_end(ends_before, 0, served_before);
      if (seq_req_valid) fail("request while disabled");
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        wait_request(rank);
        tick($urandom_range(3));
        if (kind == KIND_REFUSE && rank == bad_rank) begin
          seq_refused = 1'b1;
          tick();
          seq_refused = 1'b0;
          model_discard();
          wait_end(ends_before, 0, served_before);
          break;
        end
        seq_req_ready = 1'b1;
        tick();
        seq_req_ready = 1'b0;
        // a set point change inside the measurement discards it
        if (fsp_move_mid != 0 || (fsp_keep == 0 && $urandom_range(9) == 0)) begin
          cur_fsp = cur_fsp + 1'b1;
          model_set_point(int'(cur_fsp));
          moved = 1;
        end
        if (kind == KIND_DROP && rank == NUM_RANKS - 1) cfg_rdc_en = 1'b0;
        failing = (kind == KIND_FAIL && rank == bad_rank);
        with_last = ($urandom_range(2) == 0);
        play_captures(rank, with_last, !failing);
        if (!with_last) begin
          tick($urandom_range(2));
          seq_done = 1'b1;
          seq_ok = !failing;
          tick();
          seq_done = 1'b0;
          seq_ok = 1'b0;
        end
        if (failing) begin
          model_discard();
          wait_end(ends_before, 1, served_before);
          break;
        end
        if (kind == KIND_DROP && rank == NUM_RANKS - 1) begin
          wait_end(ends_before, 0, served_before);
          break;
        end
        if (rank == NUM_RANKS - 1 && moved) begin
          model_discard();
          moved_measurements++;
          wait_end(ends_before, 1, served_before);
        end else if (rank == NUM_RANKS - 1) begin
          model_commit();
          wait_end(ends_before, 1, served_before);
        end
      end
    end
    meas_go = 1'b0;
    due = 1'b0;
    if (disabled) cfg_rdc_en = 1'b1;
    tick();
    if (kind == KIND_DROP) begin
      // keep the clock running until the tracker is back in idle and clears
      due = 1'b1;
      tick(6);
      due = 1'b0;
      model_reset();
      cfg_rdc_en = 1'b1;
    end
    if (int'(interval_exp) != clamp_interval(model_exp)) begin
      fail($sformatf("interval %0d, expected %0d", interval_exp, clamp_interval(model_exp)));
    end
  endtask

  task automatic drain_deltas();
    int cycles = 0;
    while (deltas_outstanding()) begin
      tick();
      if (++cycles > TIMEOUT) begin
        fail("expected deltas never came");
        for (int lane = 0; lane < NUM_LANES; lane++) expected_delta[lane].delete();
        return;
      end
    end
  endtask

  // answer accepted deltas; sat_rate and stale_rate in percent
  task automatic respond(input int count, input int sat_rate, input int stale_rate);
    while (count > 0 && accepted.size() > 0) begin
      int index = $urandom_range(accepted.size() - 1);
      accepted_t item = accepted[index];
      logic [CODES-1:0] sat = '0;
      bit stale = ($urandom_range(99) < stale_rate);
      accepted.delete(index);
      for (int k = 0; k < CODES; k++) sat[k] = item.mask[k] && ($urandom_range(99) < sat_rate);
      delta_resp_valid = 1'b1;
      delta_resp_source = `FMP_SRC_RDC;
      delta_resp_lane = `FMP_LANE_W'(item.lane);
      delta_resp_group = `FMP_GROUP_RD;
      delta_resp_mask = item.mask;
      delta_resp_sat = sat;
      delta_resp_stale = stale;
      model_response(item.lane, item.mask, sat, stale);
      tick();
      delta_resp_valid = 1'b0;
      tick($urandom_range(3));
      count--;
    end
  endtask

  // responses that are not the tracker's own
  task automatic foreign_responses(input int count);
    repeat (count) begin
      bit by_source = 1'($urandom_range(1));
      delta_resp_valid = 1'b1;
      delta_resp_source = by_source ? `FMP_SRC_OSC : `FMP_SRC_RDC;
      delta_resp_lane = `FMP_LANE_W'($urandom_range(NUM_LANES - 1));
      delta_resp_group = by_source ? `FMP_GROUP_RD : `FMP_GROUP_BYTE;
      delta_resp_mask = CODES'($urandom);
      delta_resp_sat = CODES'($urandom);
      delta_resp_stale = 1'($urandom_range(1));
      tick();
      delta_resp_valid = 1'b0;
      tick($urandom_range(2));
    end
  endtask

  task automatic serve(input logic [NUM_LANES-1:0] lanes);
    model_served(lanes);
    lane_served = lanes;
    tick();
    lane_served = '0;
  endtask

  // a response and a served pulse for one lane in the same cycle; the served
  // pulse must not count for the step that lands with it
  task automatic respond_with_serve();
    accepted_t item;
    logic [NUM_LANES-1:0] lanes = '0;
    if (accepted.size() == 0) return;
    item = accepted.pop_front();
    lanes[item.lane] = 1'b1;
    model_served(lanes);
    model_response(item.lane, item.mask, '0, 0);
    delta_resp_valid = 1'b1;
    delta_resp_source = `FMP_SRC_RDC;
    delta_resp_lane = `FMP_LANE_W'(item.lane);
    delta_resp_group = `FMP_GROUP_RD;
    delta_resp_mask = item.mask;
    delta_resp_sat = '0;
    delta_resp_stale = 1'b0;
    lane_served = lanes;
    tick();
    delta_resp_valid = 1'b0;
    lane_served = '0;
  endtask

  // random served lanes, landed or not
  task automatic serve_random();
    logic [NUM_LANES-1:0] lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) lanes[lane] = 1'($urandom_range(1));
    serve(lanes);
  endtask

  task automatic serve_all();
    serve('1);
  endtask

  // once nothing is held or pending the clock must stop
  task automatic check_quiet();
    int cycles = 0;
    drain_deltas();
    if (model_any_hold()) return;
    while (busy) begin
      tick();
      if (++cycles > 8) begin
        fail("busy stays high with nothing held");
        return;
      end
    end
    tick(3);
    if (clk_en) fail("clock enable high while idle");
  endtask

  task automatic set_bias(input int early_percent, input int late_percent, input int bit_index);
    early_rate[bit_index] = early_percent;
    late_rate[bit_index] = late_percent;
  endtask

  // bias classes: drifting late, drifting early, noise and clean
  task automatic random_bias();
    for (int b = 0; b < NUM_BITS; b++) begin
      case ($urandom_range(5))
        0: set_bias(85, 5, b);
        1: set_bias(5, 85, b);
        2, 3: set_bias(30, 30, b);
        default: set_bias(0, 0, b);
      endcase
    end
  endtask

  // scenarios
  task automatic scenario_double_step();
    int steps_before;
    $display("double step: biased bits, second measurement before the first step is applied");
    for (int b = 0; b < NUM_BITS; b++) begin
      set_bias((b % 3 == 0) ? 100 : 0, (b % 3 == 1) ? 100 : 0, b);
    end
    cfg_rdc_threshold = 3;
    tick();
    measure(KIND_OK);
    drain_deltas();
    steps_before = steps_up + steps_down;
    if (!model_any_hold()) fail("the biased bits did not step");
    measure(KIND_OK);
    measure(KIND_OK);
    drain_deltas();
    respond(accepted.size(), 0, 0);
    measure(KIND_OK);
    drain_deltas();
    if (steps_up + steps_down != steps_before) fail("model stepped a held bit");
    serve_all();
    measure(KIND_OK);
    drain_deltas();
    if (steps_up + steps_down == steps_before) fail("no step after the hold ended");
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
  endtask

  task automatic scenario_saturation();
    $display("saturated and stale responses end the hold at the response");
    for (int b = 0; b < NUM_BITS; b++) set_bias(95, 0, b);
    measure(KIND_OK);
    drain_deltas();
    respond(1, 0, 100);
    respond(1, 100, 0);
    respond(accepted.size() / 2 + 1, 60, 0);
    respond(accepted.size() / 2 + 1, 0, 100);
    measure(KIND_OK);
    drain_deltas();
    respond(accepted.size(), 50, 50);
    serve_all();
    measure(KIND_OK);
    drain_deltas();
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
  endtask

  task automatic scenario_refuse_fail();
    $display("refusals and failed sequences discard the staged data");
    for (int b = 0; b < NUM_BITS; b++) set_bias(90, 0, b);
    cfg_rdc_threshold = 100;
    tick();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      measure(KIND_REFUSE, rank);
      measure(KIND_FAIL, rank);
      measure(KIND_REFUSE, rank);
      measure(KIND_FAIL, rank);
    end
    measure(KIND_DISABLED);
    check_quiet();
    cfg_rdc_threshold = 6;
    tick();
    measure(KIND_OK);
    drain_deltas();
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
  endtask

  task automatic scenario_interval();
    $display("interval halves on a large summed vote and doubles after quiet measurements");
    cfg_rdc_int_min = 5;
    cfg_rdc_int_max = 9;
    cfg_rdc_quiet = 2;
    cfg_rdc_high_mark = 10;
    cfg_rdc_threshold = 120;
    tick();
    for (int b = 0; b < NUM_BITS; b++) set_bias(60, 10, b);
    for (int i = 0; i < 7; i++) measure(KIND_OK);
    if (interval_exp !== 5) fail("interval did not reach its minimum");
    for (int b = 0; b < NUM_BITS; b++) set_bias(0, 0, b);
    for (int i = 0; i < 12; i++) measure(KIND_OK);
    if (interval_exp !== 9) fail("interval did not reach its maximum");
    cfg_rdc_int_max = 7;
    tick();
    if (interval_exp !== 7) fail("interval not clamped to a lowered maximum");
    cfg_rdc_int_min = 10;
    cfg_rdc_int_max = 12;
    tick();
    if (interval_exp !== 10) fail("interval not clamped to a raised minimum");
    cfg_rdc_quiet = 0;
    measure(KIND_OK);
    cfg_rdc_high_mark = 0;
    for (int b = 0; b < NUM_BITS; b++) set_bias(0, 5, b);
    measure(KIND_OK);
    cfg_rdc_int_min = 4;
    cfg_rdc_int_max = 17;
    cfg_rdc_quiet = 4;
    cfg_rdc_high_mark = 24;
    cfg_rdc_threshold = 8;
    tick();
    drain_deltas();
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
  endtask

  task automatic scenario_disable();
    int cycles = 0;
    int kept;
    $display("disable drops votes and holds once the presented delta is accepted");
    for (int b = 0; b < NUM_BITS; b++) set_bias(100, 0, b);
    cfg_rdc_threshold = 3;
    ready_rate = 0;
    measure(KIND_OK);
    while (!delta_valid) begin
      tick();
      if (++cycles > TIMEOUT) begin
        fail("no delta presented");
        break;
      end
    end
    cfg_rdc_en = 1'b0;
    kept = int'(delta_lane);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      while (expected_delta[lane].size() > ((lane == kept) ? 1 : 0)) begin
        void'(expected_delta[lane].pop_back());
      end
    end
    tick(4);
    ready_rate = 100;
    drain_deltas();
    tick(5);
    // the tracker sees the enable fall only while its clock runs
    due = 1'b1;
    tick(2);
    due = 1'b0;
    tick(6);
    model_reset();
    accepted.delete();
    if (busy) fail("busy after disable");
    cfg_rdc_en = 1'b1;
    measure(KIND_OK);
    drain_deltas();
    measure(KIND_DROP);
    check_quiet();
    for (int b = 0; b < NUM_BITS; b++) set_bias(40, 20, b);
    measure(KIND_OK);
    measure(KIND_OK);
    drain_deltas();
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
  endtask

  task automatic scenario_set_point();
    int steps_before;
    int clears_before;
    $display("votes of one set point do not count at another, also across a stopped clock");
    for (int b = 0; b < NUM_BITS; b++) set_bias(100, 0, b);
    // one measurement stays below the threshold, two reach it
    cfg_rdc_threshold = 8'(BEATS * 3 + 1);
    fsp_keep = 1;
    cur_fsp = cur_fsp + 1'b1;
    model_set_point(int'(cur_fsp));
    tick();
    steps_before = steps_up + steps_down;
    clears_before = set_point_clears;
    for (int i = 0; i < 6; i++) begin
      measure(KIND_OK);
      check_quiet();
      if (clk_en) fail("clock running before the set point change");
      cur_fsp = cur_fsp + 1'b1;
      model_set_point(int'(cur_fsp));
      tick(5);
    end
    if (steps_up + steps_down != steps_before) fail("a step from votes of two set points");
    if (set_point_clears == clears_before) fail("no votes were cleared");
    // the same votes at one set point step within four measurements
    repeat (4) measure(KIND_OK);
    drain_deltas();
    if (steps_up + steps_down == steps_before) fail("no step from four measurements at one set point");
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
    // a change inside a measurement discards it
    fsp_move_mid = 1;
    measure(KIND_OK);
    fsp_move_mid = 0;
    measure(KIND_OK);
    drain_deltas();
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
    cfg_rdc_threshold = 6;
    tick();
  endtask

  // a set point left and taken again while the clock is stopped, once outside a
  // residency, where the change wakes the clock, and once inside one, where it is held
  task automatic scenario_set_point_stopped();
    int first;
    int clears_before;
    $display("a set point left and taken again while the clock is stopped clears the votes");
    for (int b = 0; b < NUM_BITS; b++) set_bias(100, 0, b);
    fsp_keep = 1;
    for (int pass = 0; pass < 2; pass++) begin
      cfg_rdc_threshold = 120;
      tick();
      repeat (3) measure(KIND_OK);
      check_quiet();
      if (clk_en) fail("clock running before the set point change");
      clears_before = set_point_clears;
      first = int'(cur_fsp);
      if (pass == 1) begin
        lowpower = 1'b1;
        tick(2);
      end
      cur_fsp = cur_fsp + 1'b1;
      model_set_point(int'(cur_fsp));
      tick((pass == 0) ? 1 : 4);
      cur_fsp = first[`FMP_FSP_W-1:0];
      model_set_point(first);
      if (pass == 1) begin
        repeat (6) begin
          tick();
          if (clk_en) fail("clock running for a set point change in a residency");
        end
        lowpower = 1'b0;
      end
      tick(4);
      stopped_clears += set_point_clears - clears_before;
      // three measurements of votes left over would step every bit here
      cfg_rdc_threshold = 8'(BEATS * 3 + 1);
      tick();
      measure(KIND_OK);
      drain_deltas();
      respond(accepted.size(), 0, 0);
      serve_all();
      check_quiet();
    end
    cfg_rdc_threshold = 6;
    tick();
  endtask

  // every bit steps at once and is held, so the next measurements leave the interval
  task automatic scenario_common_step();
    int exp_before;
    int held_before;
    $display("a common step holds the interval until half the bits are free again");
    cfg_rdc_quiet = 1;
    cfg_rdc_threshold = 3;
    for (int b = 0; b < NUM_BITS; b++) set_bias(100, 0, b);
    tick();
    measure(KIND_OK);
    drain_deltas();
    for (int b = 0; b < NUM_BITS; b++) begin
      if (!model_hold[b]) fail("a biased bit did not step");
    end
    for (int b = 0; b < NUM_BITS; b++) set_bias(0, 0, b);
    exp_before = int'(interval_exp);
    held_before = held_measurements;
    repeat (3) measure(KIND_OK);
    if (int'(interval_exp) != exp_before) fail("interval moved while every bit was held");
    if (held_measurements != held_before + 3) fail("model counted a held measurement");
    respond(accepted.size(), 0, 0);
    serve_all();
    measure(KIND_OK);
    if (int'(interval_exp) == exp_before) fail("interval did not move once the holds ended");
    // exactly half the bits held still counts
    for (int b = 0; b < NUM_BITS; b++) set_bias((b % 2 == 0) ? 100 : 0, 0, b);
    measure(KIND_OK);
    drain_deltas();
    for (int b = 0; b < NUM_BITS; b++) set_bias(0, 0, b);
    held_before = held_measurements;
    exp_before = int'(interval_exp);
    measure(KIND_OK);
    if (held_measurements != held_before) fail("half the bits free taken as too few");
    if (int'(interval_exp) == exp_before) fail("interval did not move with half the bits free");
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
    cfg_rdc_quiet = 4;
    cfg_rdc_threshold = 6;
    tick();
  endtask

  task automatic scenario_random(input int rounds);
    $display("random measurements, responses and served lanes, %0d rounds", rounds);
    fsp_keep = 0;
    for (int round = 0; round < rounds; round++) begin
      int pick = $urandom_range(19);
      if ($urandom_range(7) == 0) random_bias();
      if ($urandom_range(5) == 0) begin
        for (int c = 0; c < NUM_CHANNELS; c++) cfg_ch_en[c] = ($urandom_range(3) != 0);
      end
      if ($urandom_range(5) == 0) cfg_rdc_threshold = 8'($urandom_range(1, 12));
      ready_rate = ($urandom_range(3) == 0) ? 30 : 100;
      tick();
      if (pick < 14) measure(KIND_OK);
      else if (pick < 16) measure(KIND_REFUSE, $urandom_range(NUM_RANKS - 1));
      else if (pick < 18) measure(KIND_FAIL, $urandom_range(NUM_RANKS - 1));
      else begin
        drain_deltas();
        measure((pick == 18) ? KIND_DISABLED : KIND_DROP);
      end
      if ($urandom_range(1) != 0) drain_deltas();
      case ($urandom_range(6))
        0: respond($urandom_range(1, 4), 0, 0);
        1: respond($urandom_range(1, 4), 20, 10);
        2: serve_random();
        3: respond_with_serve();
        4: foreign_responses($urandom_range(1, 3));
        5: begin
          respond($urandom_range(1, 3), 0, 0);
          serve_random();
        end
        default: tick($urandom_range(20));
      endcase
      tick($urandom_range(10));
    end
    ready_rate = 100;
    cfg_ch_en = '1;
    fsp_keep = 1;
    drain_deltas();
    respond(accepted.size(), 0, 0);
    serve_all();
    check_quiet();
  endtask

  initial begin
    $display("tb_rdc_tracker: %0d channels, %0d ranks, %0d lanes", NUM_CHANNELS, NUM_RANKS,
             NUM_LANES);
    idle_inputs();
    lowpower = 1'b0;
    cfg_rdc_en = 1'b1;
    cfg_ch_en = '1;
    cfg_rdc_threshold = 6;
    cfg_rdc_quiet = 4;
    cfg_rdc_int_min = 4;
    cfg_rdc_int_max = 17;
    cfg_rdc_high_mark = 24;
    cur_fsp = 0;
    ret_center = '0;
    ret_early = '0;
    ret_late = '0;
    ret_expected = '0;
    for (int b = 0; b < NUM_BITS; b++) set_bias(0, 0, b);
    model_reset();
    model_exp = 0;
    model_quiet = 0;
    model_vote_fsp = 0;
    tick(4);
    rst_n = 1'b1;
    tick(2);
    if (interval_exp !== 4) fail("interval after reset is not the minimum");
    check_quiet();

    scenario_double_step();
    scenario_saturation();
    scenario_refuse_fail();
    scenario_interval();
    scenario_disable();
    scenario_set_point();
    scenario_set_point_stopped();
    scenario_common_step();
    scenario_random(120);

    tick(20);
    if (deltas_outstanding()) fail("deltas left over");
    $display("deltas %0d, steps up %0d down %0d, blocked by hold %0d", deltas_seen, steps_up,
             steps_down, blocked_steps);
    $display("holds ended: served %0d, saturated %0d, stale %0d", holds_ended_served,
             holds_ended_sat, holds_ended_stale);
    $display("interval halvings %0d, doublings %0d, gated cycles %0d", halvings, doublings,
             gated_cycles);
    $display("set point changes that cleared votes %0d, measurements discarded by a change %0d",
             set_point_clears, moved_measurements);
    $display("clears across a stopped clock %0d, measurements with too few free bits %0d",
             stopped_clears, held_measurements);
    if (steps_up == 0 || steps_down == 0 || holds_ended_sat == 0 || holds_ended_stale == 0 ||
        halvings == 0 || doublings == 0 || gated_cycles == 0 || set_point_clears == 0 ||
        moved_measurements == 0 || stopped_clears < 2 || held_measurements == 0) begin
      fail("a scenario did not reach its case");
    end
    if (errors == 0) $display("TEST PASSED tb_rdc_tracker");
    else $fatal(1, "TEST FAILED tb_rdc_tracker: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "FAIL tb_rdc_tracker: time limit");
  end

endmodule
