`timescale 1ns / 10ps
`include "fmp_defs.vh"

module tb_vref_hold;

  localparam int NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int CODES = `FMP_CODES_PER_GROUP;
  localparam int CODE = `FMP_VREF_CODE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  logic cfg_vref_en;
  logic [`FMP_FSP_W-1:0] cur_fsp;
  logic vref_clk_en;
  logic step_valid;
  logic [`FMP_LANE_W-1:0] step_lane;
  logic delta_resp_valid;
  logic [`FMP_SRC_W-1:0] delta_resp_source;
  logic [`FMP_LANE_W-1:0] delta_resp_lane;
  logic [`FMP_GROUP_SEL_W-1:0] delta_resp_group;
  logic [CODES-1:0] delta_resp_mask;
  logic [CODES-1:0] delta_resp_sat;
  logic delta_resp_stale;
  logic delta_resp_cancel;
  logic word_set_valid;
  logic [`FMP_FSP_W-1:0] word_set_fsp;
  logic [`FMP_LANE_W-1:0] word_set_lane;
  logic [`FMP_GROUP_SEL_W-1:0] word_set_group;
  logic [CODES-1:0] word_set_codes;
  logic [NUM_LANES-1:0] lane_inflight;
  logic [NUM_LANES-1:0] lane_served;
  wire [NUM_LANES-1:0] lane_hold;
  wire [NUM_LANES-1:0] lane_clear;
  wire fsp_change;
  wire restart;

  fmp_vref_hold #(
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_vref_en(cfg_vref_en),
    .cur_fsp(cur_fsp),
    .vref_clk_en(vref_clk_en),
    .step_valid(step_valid),
    .step_lane(step_lane),
    .delta_resp_valid(delta_resp_valid),
    .delta_resp_source(delta_resp_source),
    .delta_resp_lane(delta_resp_lane),
    .delta_resp_group(delta_resp_group),
    .delta_resp_mask(delta_resp_mask),
    .delta_resp_sat(delta_resp_sat),
    .delta_resp_stale(delta_resp_stale),
    .delta_resp_cancel(delta_resp_cancel),
    .word_set_valid(word_set_valid),
    .word_set_fsp(word_set_fsp),
    .word_set_lane(word_set_lane),
    .word_set_group(word_set_group),
    .word_set_codes(word_set_codes),
    .lane_inflight(lane_inflight),
    .lane_served(lane_served),
    .lane_hold(lane_hold),
    .lane_clear(lane_clear),
    .fsp_change(fsp_change),
    .restart(restart)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // model of the holds, written from the interface specification
  bit model_hold[NUM_LANES];
  bit model_landed[NUM_LANES];
  bit model_taken[NUM_LANES];
  bit model_clear[NUM_LANES];
  bit model_fsp_change;
  bit model_restart;
  int model_prev_fsp;
  bit model_prev_en;
  bit model_prev_inflight[NUM_LANES];

  // ways a hold ended, and served reports that rightly did not end one
  int ended_served = 0;
  int ended_clamp = 0;
  int ended_drop = 0;
  int ended_write = 0;
  int ended_fsp = 0;
  int ended_enable = 0;
  int early_served = 0;
  int clears_waited = 0;

  function automatic void model_reset();
    for (int l = 0; l < NUM_LANES; l++) begin
      model_hold[l] = 0;
      model_landed[l] = 0;
      model_taken[l] = 0;
      model_clear[l] = 0;
      model_prev_inflight[l] = 0;
    end
    model_fsp_change = 0;
    model_restart = 0;
    model_prev_fsp = cur_fsp;
    model_prev_en = 0;
  endfunction

  // one clock edge of the model, from the inputs that the edge samples
  function automatic void model_edge();
    bit fsp_moved = (int'(cur_fsp) != model_prev_fsp);
    bit enable_rose = cfg_vref_en && !model_prev_en;
    bit write_ok = word_set_valid && word_set_group == `FMP_GROUP_BYTE && word_set_codes[CODE] &&
      word_set_fsp == cur_fsp;
    bit resp_ok = delta_resp_valid && delta_resp_source == `FMP_SRC_VREF &&
      delta_resp_group == `FMP_GROUP_BYTE;
    for (int l = 0; l < NUM_LANES; l++) begin
      bit set = step_valid && int'(step_lane) == l;
      bit resp = resp_ok && int'(delta_resp_lane) == l;
      bit write = write_ok && int'(word_set_lane) == l;
      bit served = model_hold[l] && model_taken[l] && lane_served[l];
      bit clamp = model_hold[l] && resp && delta_resp_sat[CODE];
      bit drop = model_hold[l] && resp && (delta_resp_stale || delta_resp_cancel);
      bit written = model_hold[l] && write;
      bit moved = model_hold[l] && fsp_moved;
      bit enabled = model_hold[l] && enable_rose;
      bit rise = lane_inflight[l] && !model_prev_inflight[l];
      if (model_hold[l] && !model_taken[l] && lane_served[l] && !set) early_served++;
      if (set) begin
        model_hold[l] = 1;
        model_landed[l] = 0;
        model_taken[l] = 0;
      end else if (served || clamp || drop || written || moved || enabled) begin
        ended_served += served;
        ended_clamp += clamp;
        ended_drop += drop;
        ended_write += written;
        ended_fsp += moved;
        ended_enable += enabled;
        model_hold[l] = 0;
        model_landed[l] = 0;
        model_taken[l] = 0;
      end else if (model_hold[l]) begin
        if (model_landed[l] && rise) model_taken[l] = 1;
        if (resp && delta_resp_mask[CODE] && !delta_resp_stale && !delta_resp_cancel &&
            !delta_resp_sat[CODE]) begin
          model_landed[l] = 1;
        end
      end
      if (model_clear[l] && !vref_clk_en) clears_waited++;
      model_clear[l] = write || (model_clear[l] && !vref_clk_en);
      model_prev_inflight[l] = lane_inflight[l];
    end
    model_fsp_change = fsp_moved || (model_fsp_change && !vref_clk_en);
    model_restart = enable_rose || (model_restart && !vref_clk_en);
    model_prev_fsp = cur_fsp;
    model_prev_en = cfg_vref_en;
  endfunction

  task automatic compare(input string where);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_hold[l] !== model_hold[l]) begin
        fail($sformatf("%s: lane %0d hold %b, expected %b", where, l, lane_hold[l], model_hold[l]));
      end
      if (lane_clear[l] !== model_clear[l]) begin
        fail($sformatf("%s: lane %0d clear %b, expected %b", where, l, lane_clear[l], model_clear[l]));
      end
    end
    if (fsp_change !== model_fsp_change) begin
      fail($sformatf("%s: fsp_change %b, expected %b", where, fsp_change, model_fsp_change));
    end
    if (restart !== model_restart) begin
      fail($sformatf("%s: restart %b, expected %b", where, restart, model_restart));
    end
  endtask

  // inputs are driven after the falling edge; the model steps there with the
  // values of the edge before and is compared at the next falling edge
  task automatic idle_inputs();
    step_valid = 0;
    step_lane = '0;
    delta_resp_valid = 0;
    delta_resp_source = `FMP_SRC_VREF;
    delta_resp_lane = '0;
    delta_resp_group = `FMP_GROUP_BYTE;
    delta_resp_mask = '0;
    delta_resp_sat = '0;
    delta_resp_stale = 0;
    delta_resp_cancel = 0;
    word_set_valid = 0;
    word_set_fsp = cur_fsp;
    word_set_lane = '0;
    word_set_group = `FMP_GROUP_BYTE;
    word_set_codes = '0;
    lane_served = '0;
  endtask

  task automatic cycle(input string where);
    @(posedge clk);
    if (rst_n) model_edge();
    else model_reset();
    @(negedge clk);
    compare(where);
    idle_inputs();
  endtask

  task automatic step(input int lane);
    if (model_hold[lane]) fail($sformatf("testbench steps lane %0d on hold", lane));
    step_valid = 1;
    step_lane = lane;
  endtask

  task automatic respond(input int lane, input logic [`FMP_SRC_W-1:0] source, input bit sat,
                         input bit stale, input bit cancel);
    delta_resp_valid = 1;
    delta_resp_source = source;
    delta_resp_lane = lane;
    delta_resp_group = `FMP_GROUP_BYTE;
    delta_resp_mask = 9'b1 << CODE;
    delta_resp_sat = sat ? (9'b1 << CODE) : '0;
    delta_resp_stale = stale;
    delta_resp_cancel = cancel;
  endtask

  task automatic write_word(input int lane, input int fsp, input logic [`FMP_GROUP_SEL_W-1:0] group,
                            input logic [CODES-1:0] codes);
    word_set_valid = 1;
    word_set_lane = lane;
    word_set_fsp = fsp;
    word_set_group = group;
    word_set_codes = codes;
  endtask

  // a stream takes the lanes of the mask and serves them one by one: in-flight
  // falls in the cycle before the served pulse
  task automatic stream_take(input logic [NUM_LANES-1:0] lanes);
    lane_inflight = lane_inflight | lanes;
  endtask

  task automatic stream_serve(input int lane);
    lane_inflight[lane] = 0;
    cycle("serve");
    lane_served[lane] = 1;
  endtask

  task automatic expect_hold(input int lane, input bit value, input string where);
    if (lane_hold[lane] !== value) fail($sformatf("%s: lane %0d hold %b, expected %b", where, lane,
                                                  lane_hold[lane], value));
  endtask

  task automatic directed();
    int lane = NUM_LANES - 1;

    // landed, then served by a stream that read the lane before the landing: held
    step(0);
    cycle("step");
    expect_hold(0, 1, "step");
    stream_take(1);
    cycle("early stream");
    respond(0, `FMP_SRC_VREF, 0, 0, 0);
    cycle("landed");
    stream_serve(0);
    cycle("early served");
    expect_hold(0, 1, "served by the stream of before the landing");
    repeat (3) cycle("wait");
    stream_take(1);
    cycle("late stream");
    stream_serve(0);
    cycle("late served");
    expect_hold(0, 0, "served after the landing");

    // a response of another source or group, or a stale one of another lane, is ignored
    step(lane);
    cycle("step");
    respond(lane, `FMP_SRC_OSC, 0, 1, 0);
    cycle("other source");
    respond(lane, `FMP_SRC_RDC, 1, 0, 0);
    cycle("other source");
    respond((lane + 1) % NUM_LANES, `FMP_SRC_VREF, 0, 1, 0);
    cycle("other lane");
    expect_hold(lane, (NUM_LANES == 1) ? 0 : 1, "foreign responses");
    if (NUM_LANES > 1) begin
      respond(lane, `FMP_SRC_VREF, 0, 0, 0);
      delta_resp_group = `FMP_GROUP_RD;
      delta_resp_stale = 1;
      cycle("other group");
      expect_hold(lane, 1, "response of another group");
    end

    // clamp
    respond(lane, `FMP_SRC_VREF, 1, 0, 0);
    cycle("clamp");
    expect_hold(lane, 0, "clamp");

    // stale and cancelled drops
    step(lane);
    cycle("step");
    respond(lane, `FMP_SRC_VREF, 0, 1, 0);
    cycle("stale");
    expect_hold(lane, 0, "stale drop");
    step(lane);
    cycle("step");
    respond(lane, `FMP_SRC_VREF, 0, 0, 1);
    cycle("cancel");
    expect_hold(lane, 0, "cancel drop");

    // writes: another set point, another group or without code 5 keep the hold
    step(lane);
    cycle("step");
    if (NUM_FSP > 1) begin
      write_word(lane, (cur_fsp + 1) % NUM_FSP, `FMP_GROUP_BYTE, '1);
      cycle("write of another set point");
    end
    write_word(lane, cur_fsp, `FMP_GROUP_RD, '1);
    cycle("write of RD");
    write_word(lane, cur_fsp, `FMP_GROUP_BYTE, ~(9'b1 << CODE));
    cycle("write without code 5");
    expect_hold(lane, 1, "writes of other codes");
    vref_clk_en = 0;
    write_word(lane, cur_fsp, `FMP_GROUP_BYTE, 9'b1 << CODE);
    cycle("write of code 5");
    expect_hold(lane, 0, "write of code 5");
    repeat (5) cycle("clear kept while the tracker clock is stopped");
    if (lane_clear[lane] !== 1'b1) fail("clear lost while the tracker clock is stopped");
    vref_clk_en = 1;
    cycle("clock runs");
    cycle("clear taken");
    if (lane_clear[lane] !== 1'b0) fail("clear kept after the tracker ran");

    // set point change ends every hold, and the change waits for the tracker
    for (int l = 0; l < NUM_LANES; l++) begin
      step(l);
      cycle("step");
    end
    vref_clk_en = 0;
    cur_fsp = (cur_fsp + 1) % NUM_FSP;
    cycle("set point change");
    if (NUM_FSP > 1 && lane_hold !== '0) fail("holds kept over a set point change");
    repeat (4) cycle("change kept while the tracker clock is stopped");
    vref_clk_en = 1;
    repeat (2) cycle("change taken");

    // enable rising ends every hold
    for (int l = 0; l < NUM_LANES; l++) begin
      step(l);
      cycle("step");
    end
    cfg_vref_en = 0;
    cycle("disable");
    if (lane_hold !== '1) fail("holds ended by the fall of the enable");
    cfg_vref_en = 1;
    cycle("enable");
    if (lane_hold !== '0) fail("holds kept over the rise of the enable");
  endtask

  // random traffic: steps, responses after a delay, streams, writes, set point
  // and enable changes, the tracker clock and resets
  int outstanding[NUM_LANES];
  int streaming[$];

  task automatic random_cycles(input int cycles);
    int lane;
    int served_lane;
    logic [NUM_LANES-1:0] taken_lanes;
    logic [NUM_LANES-1:0] serve_next = '0;
    for (int n = 0; n < cycles; n++) begin
      lane = $urandom_range(NUM_LANES - 1);
      vref_clk_en = ($urandom_range(99) < 60);

      if ($urandom_range(99) < 8 && !model_hold[lane] && outstanding[lane] == 0) begin
        step(lane);
        outstanding[lane] = $urandom_range(40, 2);
      end

      // the response of an accepted step, of a random kind
      for (int l = 0; l < NUM_LANES; l++) begin
        if (outstanding[l] > 0) begin
          outstanding[l]--;
          if (outstanding[l] == 0 && !delta_resp_valid) begin
            case ($urandom_range(9))
              0: respond(l, `FMP_SRC_VREF, 1, 0, 0);
              1: respond(l, `FMP_SRC_VREF, 0, 1, 0);
              2: respond(l, `FMP_SRC_VREF, 0, 0, 1);
              default: respond(l, `FMP_SRC_VREF, 0, 0, 0);
            endcase
          end else if (outstanding[l] == 0) begin
            outstanding[l] = 1;
          end
        end
      end
      if (!delta_resp_valid && $urandom_range(99) < 3) begin
        respond(lane, $urandom_range(3), $urandom_range(1), $urandom_range(1), 0);
        delta_resp_group = $urandom_range(2);
      end

      // streams take lanes and serve one lane a cycle
      if (streaming.size() == 0 && $urandom_range(99) < 6) begin
        taken_lanes = $urandom();
        stream_take(taken_lanes);
        for (int l = 0; l < NUM_LANES; l++) if (taken_lanes[l]) streaming.push_back(l);
      end else if (streaming.size() > 0 && $urandom_range(99) < 40) begin
        served_lane = streaming.pop_front();
        lane_inflight[served_lane] = 0;
        serve_next[served_lane] = 1;
      end

      if ($urandom_range(999) < 4) begin
        write_word(lane, $urandom_range(NUM_FSP - 1), $urandom_range(2), $urandom());
        if ($urandom_range(1)) word_set_fsp = cur_fsp;
      end
      if ($urandom_range(9999) < 3) cur_fsp = $urandom_range(NUM_FSP - 1);
      if ($urandom_range(9999) < 3) cfg_vref_en = !cfg_vref_en;

      // the served pulse follows the fall of in-flight by one cycle
      cycle("random");
      lane_served = serve_next;
      serve_next = '0;

      if ($urandom_range(9999) < 5) begin
        rst_n = 0;
        for (int l = 0; l < NUM_LANES; l++) outstanding[l] = 0;
        streaming.delete();
        lane_inflight = '0;
        serve_next = '0;
        repeat (3) cycle("reset");
        rst_n = 1;
      end
    end
  endtask

  int cycles_arg;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles_arg)) cycles_arg = 60000;
    cfg_vref_en = 1;
    cur_fsp = '0;
    vref_clk_en = 1;
    lane_inflight = '0;
    idle_inputs();
    for (int l = 0; l < NUM_LANES; l++) outstanding[l] = 0;
    @(negedge clk);
    repeat (4) cycle("reset");
    rst_n = 1;
    cycle("out of reset");

    directed();
    random_cycles(cycles_arg);

    $display("exits: served %0d, clamp %0d, drop %0d, write %0d, set point %0d, enable %0d",
             ended_served, ended_clamp, ended_drop, ended_write, ended_fsp, ended_enable);
    $display("served reports of earlier streams that kept a hold: %0d; clears kept while stopped: %0d",
             early_served, clears_waited);
    if (ended_served == 0 || ended_clamp == 0 || ended_drop == 0 || ended_write == 0 ||
        ended_enable == 0 || (NUM_FSP > 1 && ended_fsp == 0)) begin
      fail("an exit of the hold was never taken");
    end
    if (early_served == 0) fail("no served report of an earlier stream was seen on a hold");
    if (clears_waited == 0) fail("no clear waited for the tracker clock");
    if (errors == 0) $display("TEST PASSED tb_vref_hold");
    else $fatal(1, "TEST FAILED tb_vref_hold: %0d errors", errors);
    $finish;
  end

endmodule
