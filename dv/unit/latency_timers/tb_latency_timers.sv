`timescale 1ns / 1ps
`include "fmp_defs.vh"

module tb_latency_timers;

`ifdef FMP_BUILD_SMALL
  localparam int NumLanes = 2;
`else
  localparam int NumLanes = 16;
`endif
  localparam int NumChannels = `FMP_DEFAULT_CHANNELS;
  // lanes first, then one CA unit per channel
  localparam int NumUnits = NumLanes + NumChannels;
  localparam int AgeMax = 4096;
  localparam int AgeSat = int'(`FMP_AGE_SAT);
  // a latency shows in WORST_LATENCY from the third cycle after the lane's last beat
  localparam int ShowDelay = 3;
  localparam int WatchdogCycles = 400000;
  localparam int Trackers = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.39 clk = ~clk;

  // dut ports
  logic [NumLanes-1:0] lane_dirty;
  logic [NumLanes-1:0] lane_inflight;
  logic [NumLanes-1:0] lane_served;
  logic [NumLanes*`FMP_AGE_W-1:0] lane_age;
  logic [NumLanes-1:0] lane_at_max;
  logic [NumChannels-1:0] ca_dirty;
  logic [NumChannels-1:0] ca_inflight;
  logic [NumChannels-1:0] ca_served;
  logic [NumChannels*`FMP_AGE_W-1:0] ca_age;
  logic [NumChannels-1:0] ca_at_max;
  logic [`FMP_PACE_W-1:0] pace_count;
  logic latency_err;
  logic [`FMP_AGE_W-1:0] worst_latency;
  logic worst_latency_clear;
  logic rdc_due;
  logic osc_due;
  logic vref_due;
  logic [`FMP_AGE_W-1:0] meas_age;
  logic lowpower_active;
  logic [Trackers-1:0] enable;
  logic [Trackers-1:0] served;
  logic [`FMP_INTERVAL_EXP_W-1:0] exponent[Trackers];

  fmp_latency_timers #(
      .NUM_LANES(NumLanes),
      .NUM_CHANNELS(NumChannels)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_age_max(13'd4096),
      .cfg_rdc_en(enable[0]),
      .cfg_osc_en(enable[1]),
      .cfg_vref_en(enable[2]),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_served(lane_served),
      .lane_age(lane_age),
      .lane_at_max(lane_at_max),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_served(ca_served),
      .ca_age(ca_age),
      .ca_at_max(ca_at_max),
      .latency_err(latency_err),
      .worst_latency(worst_latency),
      .worst_latency_clear(worst_latency_clear),
      .lowpower_active(lowpower_active),
      .rdc_interval_exp(exponent[0]),
      .osc_interval_exp(exponent[1]),
      .vref_interval_exp(exponent[2]),
      .rdc_meas_served(served[0]),
      .osc_meas_served(served[1]),
      .vref_meas_served(served[2]),
      .rdc_due(rdc_due),
      .osc_due(osc_due),
      .vref_due(vref_due),
      .meas_age(meas_age),
      .pace_count(pace_count)
  );

  // unit protocol of the code file, the same for lanes and CA units: clean, dirty, in flight,
  // served one cycle after the last beat; a change that lands while the unit is in flight makes
  // it dirty again
  typedef enum int {
    LaneClean,
    LaneDirty,
    LaneInflight
  } lane_state_t;

  lane_state_t state[NumUnits];
  bit redirty[NumUnits];
  longint start[NumUnits];
  longint redirty_start[NumUnits];
  bit finish_next[NumUnits];

  // reference of the ages and the maximum-age flags
  bit pending_prev[NumUnits];
  int age_prev[NumUnits];
  bit [NumUnits-1:0] model_at_max;
  bit [NumUnits-1:0] at_max_prev;
  int ca_served_count;
  int ca_at_max_count;
  int latency_err_count;

  // reference of the record: latencies in the order they show, and the last clear
  typedef struct {
    longint show;
    int latency;
  } shown_t;
  shown_t shown[$];
  longint last_clear;

  longint cycle;
  int errors;
  int checks;
  int served_count;
  int clears;
  int clears_near_serve;
  int dirty_pct;
  int snapshot_pct;
  int finish_pct;
  int redirty_pct;
  int clear_per_mille;

  // reference of the due flags and the measurement age. The pacing counter
  // is zero in the first cycle out of reset, a tracker's tick is taken from
  // the counter and the exponent of the cycles before, and the flag follows
  // in the next cycle.
  longint pace;
  logic [Trackers-1:0] model_due;
  int model_meas_age;
  int exponent_hist[Trackers][2];
  longint pace_hist;
  int due_rises[Trackers];
  int due_serves[Trackers];
  int due_offs[Trackers];
  int lp_holds;
  bit meas_age_saturated;
  int enable_pct;
  int serve_pct;
  int lowpower_pct;
  int exponent_pct;

  function automatic bit tick_of(longint counter, int exp_value);
    longint mask;
    mask = (exp_value >= `FMP_PACE_W) ? ((64'd1 << `FMP_PACE_W) - 1) : ((64'd1 << exp_value) - 1);
    return ((counter & mask) == 0);
  endfunction

  task automatic due_inputs();
    for (int t = 0; t < Trackers; t++) begin
      if ($urandom_range(9999, 0) < enable_pct) enable[t] = !enable[t];
      if ($urandom_range(9999, 0) < exponent_pct) exponent[t] = 5'($urandom_range(8, 0));
      served[t] = ($urandom_range(999, 0) < serve_pct);
    end
    if ($urandom_range(9999, 0) < lowpower_pct) lowpower_active = !lowpower_active;
  endtask

  task automatic due_check_and_advance();
    logic [Trackers-1:0] due_now;
    due_now = {vref_due, osc_due, rdc_due};
    if (due_now !== model_due) fail($sformatf("due flags %b, expected %b", due_now, model_due));
    if (int'(meas_age) != model_meas_age)
      fail($sformatf("measurement age %0d, expected %0d", meas_age, model_meas_age));

    if (model_meas_age == AgeSat) meas_age_saturated = 1'b1;
    if ((|model_due) && lowpower_active && model_meas_age != 0) lp_holds++;
    if (|model_due == 1'b0) model_meas_age = 0;
    else if (!lowpower_active && model_meas_age < AgeSat) model_meas_age++;
    for (int t = 0; t < Trackers; t++) begin
      bit tick;
      tick = (pace >= 1) && tick_of(pace_hist, exponent_hist[t][1]);
      if (!enable[t]) begin
        if (model_due[t]) due_offs[t]++;
        model_due[t] = 1'b0;
      end else if (tick) begin
        if (!model_due[t]) due_rises[t]++;
        model_due[t] = 1'b1;
      end else if (served[t]) begin
        if (model_due[t]) due_serves[t]++;
        model_due[t] = 1'b0;
      end
      exponent_hist[t][1] = exponent_hist[t][0];
      exponent_hist[t][0] = exponent[t];
    end
    pace_hist = pace;
    pace++;
  endtask

  function automatic int expected_record(longint at);
    int best;
    best = 0;
    foreach (shown[i]) begin
      if (shown[i].show > last_clear && shown[i].show <= at && shown[i].latency > best) begin
        best = shown[i].latency;
      end
    end
    return best;
  endfunction

  function automatic int saturate(longint value);
    return (value > AgeSat) ? AgeSat : int'(value);
  endfunction

  task automatic fail(input string text);
    errors++;
    $display("cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // drive the current unit values
  task automatic drive();
    for (int unit = 0; unit < NumUnits; unit++) begin
      if (unit < NumLanes) begin
        lane_dirty[unit] = (state[unit] == LaneDirty) || redirty[unit];
        lane_inflight[unit] = (state[unit] == LaneInflight) && !finish_next[unit];
        lane_served[unit] = finish_next[unit];
      end else begin
        ca_dirty[unit-NumLanes] = (state[unit] == LaneDirty) || redirty[unit];
        ca_inflight[unit-NumLanes] = (state[unit] == LaneInflight) && !finish_next[unit];
        ca_served[unit-NumLanes] = finish_next[unit];
      end
    end
  endtask

  function automatic int age_of(int unit);
    if (unit < NumLanes) return int'(lane_age[unit*`FMP_AGE_W+:`FMP_AGE_W]);
    return int'(ca_age[(unit-NumLanes)*`FMP_AGE_W+:`FMP_AGE_W]);
  endfunction

  // ages count from the cycle a unit turned dirty (or dirty again in flight), the flags
  // follow the age of the cycle before, and the error pulses on each new flag
  task automatic age_check();
    bit pending_now;
    bit [NumUnits-1:0] at_max_now;
    at_max_now = {ca_at_max, lane_at_max};
    for (int unit = 0; unit < NumUnits; unit++) begin
      pending_now = (state[unit] == LaneDirty) || redirty[unit] || (state[unit] == LaneInflight && !finish_next[unit]);
      if (pending_now && age_of(unit) != saturate(cycle - start[unit]))
        fail($sformatf("unit %0d age %0d, expected %0d", unit, age_of(unit), saturate(cycle - start[unit])));
      if (!pending_now && !pending_prev[unit] && age_of(unit) != 0)
        fail($sformatf("clean unit %0d age %0d", unit, age_of(unit)));
      model_at_max[unit] = pending_prev[unit] && age_prev[unit] >= AgeMax;
      pending_prev[unit] = pending_now;
      age_prev[unit] = age_of(unit);
      if (finish_next[unit] && unit >= NumLanes) ca_served_count++;
    end
    if (at_max_now != model_at_max) fail($sformatf("at-max flags %h, expected %h", at_max_now, model_at_max));
    if (latency_err != (|(model_at_max & ~at_max_prev)))
      fail($sformatf("latency_err %0d with flags %h after %h", latency_err, model_at_max, at_max_prev));
    if (|(model_at_max[NumUnits-1:NumLanes] & ~at_max_prev[NumUnits-1:NumLanes])) ca_at_max_count++;
    if (latency_err) latency_err_count++;
    at_max_prev = model_at_max;
    if (pace_count != pace[`FMP_PACE_W-1:0]) fail($sformatf("pace_count %0d, expected %0d", pace_count, pace));
  endtask

  // compare, record this cycle's events, and move on to the next cycle
  task automatic step(input bit clear);
    int record;
    record = expected_record(cycle);
    checks++;
    if (int'(worst_latency) != record) begin
      fail($sformatf("WORST_LATENCY %0d, expected %0d", worst_latency, record));
    end

    worst_latency_clear = clear;
    drive();
    age_check();
    due_inputs();
    due_check_and_advance();
    for (int lane = 0; lane < NumUnits; lane++) begin
      if (finish_next[lane]) begin
        shown.push_back('{show: cycle + ShowDelay - 1, latency: saturate(cycle - start[lane])});
        served_count++;
      end
    end
    if (clear) begin
      last_clear = cycle;
      clears++;
      while (shown.size() != 0 && shown[0].show <= cycle) void'(shown.pop_front());
    end

    @(posedge clk);
    #0.1;
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: cycle watchdog");
      $fatal(1, "cycle watchdog");
    end

    // unit transitions for the next cycle
    for (int lane = 0; lane < NumUnits; lane++) begin
      if (finish_next[lane]) begin
        finish_next[lane] = 1'b0;
        if (redirty[lane]) begin
          state[lane] = LaneDirty;
          start[lane] = redirty_start[lane];
          redirty[lane] = 1'b0;
        end else begin
          state[lane] = LaneClean;
        end
      end
    end
  endtask

  // random unit traffic, one unit served per cycle at most
  task automatic random_moves();
    bit finishing;
    finishing = 1'b0;
    for (int lane = 0; lane < NumUnits; lane++) begin
      case (state[lane])
        LaneClean: begin
          if ($urandom_range(99, 0) < dirty_pct) begin
            state[lane] = LaneDirty;
            start[lane] = cycle;
          end
        end
        LaneDirty: begin
          if ($urandom_range(99, 0) < snapshot_pct) state[lane] = LaneInflight;
        end
        default: begin
          if (!redirty[lane] && $urandom_range(99, 0) < redirty_pct) begin
            redirty[lane] = 1'b1;
            redirty_start[lane] = cycle;
          end else if (!finishing && $urandom_range(99, 0) < finish_pct) begin
            finish_next[lane] = 1'b1;
            finishing = 1'b1;
          end
        end
      endcase
    end
  endtask

  task automatic run_random(input int cycles);
    bit clear;
    repeat (cycles) begin
      random_moves();
      clear = ($urandom_range(999, 0) < clear_per_mille);
      for (int lane = 0; lane < NumUnits; lane++) begin
        if (clear && finish_next[lane]) clears_near_serve++;
      end
      step(clear);
    end
  endtask

  task automatic quiet(input int cycles);
    repeat (cycles) step(1'b0);
  endtask

  // one lane served with a given latency, its last beat at offset from the clear's cycle
  task automatic clear_around_serve(input int offset, input int latency, input int old_latency);
    longint clear_cycle;
    longint last_beat;
    int record_value;
    int expected_value;
    bit taken;

    // an old latency in the record first
    state[0] = LaneDirty;
    start[0] = cycle;
    quiet(old_latency - 2);
    state[0] = LaneInflight;
    quiet(1);
    finish_next[0] = 1'b1;
    quiet(ShowDelay + 2);

    // the lane under test, timed so that its last beat falls at clear_cycle + offset
    clear_cycle = cycle + latency + 8;
    last_beat = clear_cycle + offset;
    while (cycle < last_beat + 1 - latency) step(1'b0);
    state[1] = LaneDirty;
    start[1] = cycle;
    while (cycle <= clear_cycle || cycle <= last_beat + 1) begin
      if (cycle == last_beat - 4) state[1] = LaneInflight;
      if (cycle == last_beat + 1) finish_next[1] = 1'b1;
      step(cycle == clear_cycle);
    end
    quiet(ShowDelay + 2);

    // the rule itself, apart from the reference: a last beat up to two cycles before the clear counts
    record_value = int'(worst_latency);
    taken = (offset >= -2);
    expected_value = taken ? latency : 0;
    if (record_value != expected_value) begin
      fail($sformatf("last beat %0d cycles from the clear: record %0d, expected %0d", offset, record_value,
                     expected_value));
    end
    $display("last beat at clear %s%0d: record %0d (%s)", offset < 0 ? "" : "+", offset, record_value,
             taken ? "taken" : "before the clear");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    served_count = 0;
    clears = 0;
    clears_near_serve = 0;
    worst_latency_clear = 1'b0;
    lowpower_active = 1'b0;
    enable = '1;
    served = '0;
    model_due = '0;
    model_meas_age = 0;
    pace = 0;
    pace_hist = 0;
    lp_holds = 0;
    meas_age_saturated = 1'b0;
    enable_pct = 20;
    serve_pct = 20;
    lowpower_pct = 30;
    exponent_pct = 10;
    for (int t = 0; t < Trackers; t++) begin
      exponent[t] = 5'(4 + t);
      exponent_hist[t][0] = exponent[t];
      exponent_hist[t][1] = exponent[t];
      due_rises[t] = 0;
      due_serves[t] = 0;
      due_offs[t] = 0;
    end
    ca_served_count = 0;
    ca_at_max_count = 0;
    latency_err_count = 0;
    at_max_prev = '0;
    for (int lane = 0; lane < NumUnits; lane++) begin
      state[lane] = LaneClean;
      redirty[lane] = 1'b0;
      finish_next[lane] = 1'b0;
      start[lane] = 0;
      redirty_start[lane] = 0;
      pending_prev[lane] = 1'b0;
      age_prev[lane] = 0;
    end
    drive();
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    cycle = 0;
    last_clear = -1;

    // served 0 to 4 cycles on either side of a clear
    for (int offset = -4; offset <= 4; offset++) begin
      clear_around_serve(offset, 40 + offset, 300);
    end

    // random traffic with clears next to serves
    dirty_pct = 10;
    snapshot_pct = 8;
    finish_pct = 20;
    redirty_pct = 3;
    clear_per_mille = 40;
    run_random(60000);
    clear_per_mille = 5;
    finish_pct = 60;
    run_random(20000);

    // due flags never served, so that the measurement age saturates
    serve_pct = 0;
    lowpower_pct = 0;
    lowpower_active = 1'b0;
    enable_pct = 0;
    enable = '1;
    quiet(AgeSat + 100);
    serve_pct = 20;
    lowpower_pct = 30;
    enable_pct = 20;

    // units past saturation, one of them dirty again in flight all that time
    for (int lane = 0; lane < NumUnits; lane++) begin
      state[lane] = LaneClean;
      redirty[lane] = 1'b0;
      finish_next[lane] = 1'b0;
    end
    quiet(8);
    state[0] = LaneDirty;
    start[0] = cycle;
    state[1] = LaneInflight;
    start[1] = cycle;
    state[NumUnits-1] = LaneDirty;
    start[NumUnits-1] = cycle;
    quiet(1);
    redirty[1] = 1'b1;
    redirty_start[1] = cycle;
    quiet(AgeSat + 100);
    state[NumUnits-1] = LaneInflight;
    quiet(1);
    finish_next[NumUnits-1] = 1'b1;
    quiet(1);
    state[0] = LaneInflight;
    quiet(1);
    finish_next[0] = 1'b1;
    quiet(1);
    finish_next[1] = 1'b1;
    quiet(1);
    step(1'b1);
    state[1] = LaneInflight;
    quiet(1);
    finish_next[1] = 1'b1;
    quiet(ShowDelay + 2);
    if (int'(worst_latency) != AgeSat) fail($sformatf("saturated record %0d", worst_latency));

    $display("%0d units served (%0d CA), %0d clears, %0d of them beside a serve, %0d checks", served_count,
             ca_served_count, clears, clears_near_serve, checks);
    $display("latency errors %0d, CA units at the maximum age %0d", latency_err_count, ca_at_max_count);
    if (clears_near_serve == 0) fail("no clear beside a serve");
    if (ca_served_count == 0) fail("no CA unit served");
    if (ca_at_max_count == 0) fail("no CA unit reached the maximum age");
    for (int t = 0; t < Trackers; t++) begin
      $display("tracker %0d: due %0d times, served %0d, disabled while due %0d", t, due_rises[t],
               due_serves[t], due_offs[t]);
      if (due_rises[t] == 0 || due_serves[t] == 0 || due_offs[t] == 0)
        fail($sformatf("tracker %0d: a due flag path never taken", t));
    end
    $display("measurement age held in low power %0d cycles", lp_holds);
    if (lp_holds == 0) fail("measurement age never held in low power");
    if (!meas_age_saturated) fail("measurement age never saturated");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
