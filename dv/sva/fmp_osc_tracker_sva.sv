`include "fmp_defs.vh"

module fmp_osc_tracker_sva #(
  parameter NUM_RANKS = 2,
  parameter NUM_FSP = 4,
  parameter NUM_LANES = 16
) (
  input wire clk,
  input wire free_clk,
  input wire rst_n,
  input wire [`FMP_TIMER_W-1:0] cfg_osc_run,
  input wire [`FMP_SEQ_LEN_W-1:0] cfg_start_len,
  input wire [`FMP_SEQ_LEN_W-1:0] cfg_read_len,
  input wire [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp,
  input wire [`FMP_FSP_W-1:0] cur_fsp,
  input wire discard,
  input wire [`FMP_TIMER_W-1:0] run_wait,
  input wire [`FMP_TIMER_W-1:0] meas_need,
  input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min,
  input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max,
  input wire meas_go,
  input wire meas_end,
  input wire meas_served,
  input wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp,
  input wire seq_req_valid,
  input wire [`FMP_SLOT_W-1:0] seq_req_slot,
  input wire seq_req_rank,
  input wire [`FMP_OPERAND_W-1:0] seq_req_operand,
  input wire seq_req_ready,
  input wire seq_refused,
  input wire delta_valid,
  input wire delta_ready,
  input wire [`FMP_FSP_W-1:0] delta_fsp,
  input wire [`FMP_LANE_W-1:0] delta_lane,
  input wire [`FMP_GROUP_SEL_W-1:0] delta_group,
  input wire [`FMP_DELTA_VEC_W-1:0] delta_step,
  input wire recip_start,
  input wire recip_done,
  input wire [`FMP_OSC_SCALE_W-1:0] scale,
  input wire [`FMP_OSC_DELAY_W-1:0] recip_quotient,
  input wire [`FMP_OSC_COUNT_W-1:0] recip_count,
  input wire busy,
  input wire pipeline_busy,
  input wire pipe_idle,
  input wire meas_active,
  input wire stage_full,
  input wire walk_active,
  input wire walk_start,
  input wire bank_lv,
  input wire recip_busy,
  input wire filter_busy,
  input wire pend_any,
  input wire run_open,
  input wire bank_change,
  input wire [`FMP_MAX_FSP-1:0] bank_fsp,
  input wire [NUM_FSP*NUM_LANES/2-1:0] loaded,
  input wire filter_loaded,
  input wire rate_step,
  input wire [`FMP_INTERVAL_EXP_W-1:0] walk_exp,
  input wire [`FMP_INTERVAL_EXP_W-1:0] exp_new,
  input wire current_lv,
  input wire [`FMP_INTERVAL_EXP_W-1:0] interval_nominal,
  input wire [`FMP_INTERVAL_EXP_W-1:0] interval_lv,
  input wire [NUM_LANES-1:0] sent_lane,
  input wire delta_resp_valid,
  input wire [`FMP_SRC_W-1:0] delta_resp_source,
  input wire [`FMP_LANE_W-1:0] delta_resp_lane,
  input wire [`FMP_GROUP_SEL_W-1:0] delta_resp_group,
  input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask,
  input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat,
  input wire [`FMP_DELTA_VEC_W-1:0] delta_resp_applied,
  input wire [NUM_LANES-1:0] mark_up,
  input wire [NUM_LANES-1:0] mark_down
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam STEP_LSB = `FMP_OSC_CODE * `FMP_DELTA_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // properties hold once a real reset has been seen, since the design starts
  // from random state
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // delta handshake
  a_delta_hold :
  assert property (rst_n && live_q && reset_seen && delta_valid && !delta_ready |=> delta_valid)
  else $error("delta withdrawn before it was taken");

  a_delta_stable :
  assert property (rst_n && live_q && reset_seen && delta_valid && !delta_ready |=>
      $stable(delta_fsp) && $stable(delta_lane) && $stable(delta_group) && $stable(delta_step))
  else $error("delta fields changed while waiting");

  // one step of -8 to 7 in the write DQ byte delay, never zero
  logic [`FMP_DELTA_W-1:0] step;
  logic others_zero;

  always_comb begin
    step = delta_step[STEP_LSB+:`FMP_DELTA_W];
    others_zero = ((delta_step & ~({{(`FMP_DELTA_VEC_W - `FMP_DELTA_W) {1'b0}}, {`FMP_DELTA_W{1'b1}}}
        << STEP_LSB)) == '0);
  end

  a_step_code :
  assert property (reset_seen && delta_valid |-> others_zero && step != '0)
  else $error("delta other than one nonzero step of BYTE code 4");

  a_delta_group :
  assert property (reset_seen && delta_valid |-> delta_group == `FMP_GROUP_BYTE)
  else $error("delta outside the BYTE group");

  a_delta_lane :
  assert property (reset_seen && delta_valid |-> 32'(delta_lane) < NUM_LANES)
  else $error("delta for an absent lane");

  // a lane's reference moves by the applied step of its one unanswered delta,
  // so a second delta must wait for that response
  a_one_delta_per_lane :
  assert property (reset_seen && delta_valid && delta_ready && 32'(delta_lane) < NUM_LANES |->
      !sent_lane[delta_lane])
  else $error("second delta for lane %0d before the first was answered", delta_lane);

  // limit marks: never a delta toward the limit a lane is marked at, and a
  // mark only from a clamped response to a step sent that way
  logic [NUM_LANES-1:0] sent_down_seen;
  logic [NUM_LANES-1:0] clamp_up;
  logic [NUM_LANES-1:0] clamp_down;
  logic [NUM_LANES-1:0] moved;
  logic own_response;

  always @(posedge clk) begin
    if (delta_valid && delta_ready && 32'(delta_lane) < NUM_LANES) sent_down_seen[delta_lane] <= step[`FMP_DELTA_W-1];
  end

  always_comb begin
    own_response = delta_resp_valid && delta_resp_source == `FMP_SRC_OSC && delta_resp_group == `FMP_GROUP_BYTE &&
        delta_resp_mask[`FMP_OSC_CODE];
    clamp_up = '0;
    clamp_down = '0;
    moved = '0;
    if (own_response && 32'(delta_resp_lane) < NUM_LANES && sent_lane[delta_resp_lane]) begin
      clamp_up[delta_resp_lane] = delta_resp_sat[`FMP_OSC_CODE] && !sent_down_seen[delta_resp_lane];
      clamp_down[delta_resp_lane] = delta_resp_sat[`FMP_OSC_CODE] && sent_down_seen[delta_resp_lane];
      moved[delta_resp_lane] = delta_resp_applied[STEP_LSB+:`FMP_DELTA_W] != '0;
    end
  end

  a_no_delta_toward_mark :
  assert property (reset_seen && delta_valid && 32'(delta_lane) < NUM_LANES |->
      !(mark_up[delta_lane] && !step[`FMP_DELTA_W-1]) && !(mark_down[delta_lane] && step[`FMP_DELTA_W-1]))
  else $error("delta for lane %0d toward the limit it is marked at", delta_lane);

  a_mark_one_side :
  assert property (reset_seen |-> (mark_up & mark_down) == '0)
  else $error("lane marked at both limits");

  a_mark_up_from_clamp :
  assert property (rst_n && live_q && reset_seen |=> (mark_up & ~$past(mark_up) & ~$past(clamp_up)) == '0)
  else $error("upper mark without a clamped step up");

  a_mark_down_from_clamp :
  assert property (rst_n && live_q && reset_seen |=>
                   (mark_down & ~$past(mark_down) & ~$past(clamp_down)) == '0)
  else $error("lower mark without a clamped step down");

  c_mark_up :
  cover property (reset_seen && (clamp_up & ~mark_up) != '0);
  c_mark_down :
  cover property (reset_seen && (clamp_down & ~mark_down) != '0);
  c_mark_released :
  cover property (reset_seen && (moved & (mark_up | mark_down)) != '0);
  c_mark_beside_step :
  cover property (reset_seen && delta_valid && delta_ready && 32'(delta_lane) < NUM_LANES &&
      (mark_up[delta_lane ^ 1'b1] || mark_down[delta_lane ^ 1'b1]));

  // requests only inside the tracker's own window, for its two slots, without operand
  a_request_window :
  assert property (reset_seen && seq_req_valid |-> meas_go)
  else $error("sequence request without osc_meas_go");

  a_request_slot :
  assert property (reset_seen && seq_req_valid |->
      (seq_req_slot == `FMP_SLOT_OSC_START || seq_req_slot == `FMP_SLOT_OSC_READ) &&
      seq_req_operand == '0)
  else $error("request for a foreign slot or with an operand");

  a_request_hold :
  assert property (rst_n && live_q && reset_seen && seq_req_valid && !seq_req_ready && !seq_refused |=>
      seq_req_valid && $stable(seq_req_slot) && $stable(seq_req_rank))
  else $error("request changed before its answer");

  a_served_with_end :
  assert property (reset_seen && meas_served |-> meas_end)
  else $error("meas_served without meas_end");

  a_end_pulse :
  assert property (rst_n && live_q && reset_seen && meas_end |=> !meas_end)
  else $error("meas_end longer than one cycle");

  a_interval_range :
  assert property (reset_seen && cfg_osc_int_min <= cfg_osc_int_max |->
      interval_exp >= cfg_osc_int_min && interval_exp <= cfg_osc_int_max)
  else $error("interval exponent outside MIN to MAX");

  // reciprocal against a quotient computed here, for the counts in flight
  logic [`FMP_OSC_COUNT_W-1:0] count_taken;
  logic [`FMP_OSC_SCALE_W-1:0] scale_taken;
  logic taken_valid;
  logic [`FMP_OSC_SCALE_W-1:0] expected_wide;
  logic [`FMP_OSC_DELAY_W-1:0] expected_quotient;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else if (recip_start) begin
      taken_valid <= 1'b1;
      count_taken <= recip_count;
      scale_taken <= scale;
    end else if (recip_done) begin
      taken_valid <= 1'b0;
    end
  end

  always_comb begin
    expected_wide = (count_taken == '0) ? '1 : scale_taken / count_taken;
    expected_quotient = (expected_wide > 32'h0000_ffff) ? 16'hffff : expected_wide[15:0];
  end

  a_reciprocal :
  assert property (reset_seen && recip_done && taken_valid |-> recip_quotient == expected_quotient)
  else $error("reciprocal %0d, expected %0d for %0d / %0d", recip_quotient, expected_quotient,
              scale_taken, count_taken);

  // work in the pipeline keeps the tracker busy, so its clock outside a
  // residency never stops while it drains; the low-power entry term of
  // drain_busy is left out, since it only lets the tracker see the entry
  a_drain_busy :
  assert property (reset_seen && pipeline_busy |-> busy)
  else $error("pipeline busy while the tracker reports itself idle");

  // commit point
  logic pipe_work;

  always_comb begin
    pipe_work = stage_full || walk_active || recip_busy || filter_busy || pend_any || delta_valid ||
        (sent_lane != '0);
  end

  a_pipe_idle :
  assert property (reset_seen && pipe_idle |-> !pipe_work)
  else $error("pipe_idle with counts or deltas in the pipeline");

  // the clock runs while busy, so pipe_idle never stays low behind a stopped clock
  a_pipe_idle_busy :
  assert property (reset_seen && !pipe_idle |-> busy)
  else $error("pipe_idle low while the tracker may stop its clock");

  // a commit needs an idle pipeline, so a bank change never meets a walk
  a_bank_change_idle :
  assert property (reset_seen && bank_change |-> !pipe_work)
  else $error("bank change while counts or deltas are in the pipeline");

  a_operands_held :
  assert property (rst_n && live_q && reset_seen && walk_active |=> $stable(scale) && $stable(bank_lv))
  else $error("bank operands changed during a walk");

  c_bank_change_run :
  cover property (reset_seen && bank_change && run_open);
  c_walk_lv :
  cover property (reset_seen && walk_start && bank_lv);
  c_bank_switch :
  cover property (reset_seen && current_lv != $past(current_lv) && !meas_active);

  // low-voltage bank at work
  localparam NUM_PAIRS = NUM_LANES / 2;
  logic invalidates_loaded;
  logic [`FMP_INTERVAL_EXP_W-1:0] used_nominal;
  logic [`FMP_INTERVAL_EXP_W-1:0] used_lv;

  always_comb begin
    invalidates_loaded = 1'b0;
    for (int entry = 0; entry < NUM_FSP * NUM_PAIRS; entry++) begin
      if (loaded[entry] && bank_fsp[entry/NUM_PAIRS]) invalidates_loaded = 1'b1;
    end
    used_nominal = (interval_nominal > cfg_osc_int_max) ? cfg_osc_int_max : interval_nominal;
    used_nominal = (used_nominal < cfg_osc_int_min) ? cfg_osc_int_min : used_nominal;
    used_lv = (interval_lv > cfg_osc_int_max) ? cfg_osc_int_max : interval_lv;
    used_lv = (used_lv < cfg_osc_int_min) ? cfg_osc_int_min : used_lv;
  end

  c_bank_invalidate :
  cover property (reset_seen && bank_change && invalidates_loaded);
  c_filter_lv :
  cover property (reset_seen && recip_done && bank_lv && filter_loaded);
  c_interval_lv :
  cover property (reset_seen && rate_step && bank_lv && exp_new != walk_exp);
  c_exponent_restored :
  cover property (reset_seen && current_lv != $past(current_lv) && used_nominal != used_lv);

  // checks on the free-running clock, which also see a stopped tracker
  reg free_reset_seen;
  initial free_reset_seen = 1'b0;
  always @(posedge free_clk) if (!rst_n) free_reset_seen <= 1'b1;

  // the exponent in use belongs to the current set point's bank in every cycle
  a_interval_current_bank :
  assert property (@(posedge free_clk) free_reset_seen |->
      interval_exp == (cfg_osc_lv_fsp[cur_fsp] ? used_lv : used_nominal))
  else $error("interval exponent %0d is not that of the bank of set point %0d", interval_exp, cur_fsp);

  // The need is never below what the run will leave the next measurement. A
  // discard leaves no run from its first cycle on. The need lags a change of
  // the lengths or the run time by two cycles, which are left out.
  localparam NEED_W = `FMP_TIMER_W + 3;
  localparam [NEED_W-1:0] RANKS_WIDE = NUM_RANKS;
  logic [NEED_W-1:0] sequences_need;
  logic [NEED_W-1:0] required_wide;
  logic [`FMP_TIMER_W-1:0] required_need;
  logic [`FMP_TIMER_W-1:0] fresh_need;
  logic [NEED_W-1:0] fresh_wide;
  logic need_config_stable;

  always_comb begin
    sequences_need = RANKS_WIDE * (NEED_W'(cfg_start_len) + NEED_W'(cfg_read_len) + NEED_W'(6));
    fresh_wide = sequences_need + NEED_W'(cfg_osc_run);
    required_wide = (run_open && !discard) ? sequences_need + NEED_W'(run_wait) : fresh_wide;
    fresh_need = (fresh_wide > NEED_W'(16'hffff)) ? 16'hffff : fresh_wide[`FMP_TIMER_W-1:0];
    required_need = (required_wide > NEED_W'(16'hffff)) ? 16'hffff : required_wide[`FMP_TIMER_W-1:0];
  end

  localparam CONFIG_W = `FMP_TIMER_W + 2 * `FMP_SEQ_LEN_W;
  logic [CONFIG_W-1:0] need_config;
  logic [CONFIG_W-1:0] need_config_last[2];

  always @(posedge free_clk) begin
    need_config_last[0] <= need_config;
    need_config_last[1] <= need_config_last[0];
  end

  always_comb begin
    need_config = {cfg_osc_run, cfg_start_len, cfg_read_len};
    need_config_stable = (need_config == need_config_last[0]) && (need_config == need_config_last[1]);
  end

  a_need_covers_run :
  assert property (@(posedge free_clk) free_reset_seen && need_config_stable |-> meas_need >= required_need)
  else $error("need %0d below the %0d of the run the next measurement finds", meas_need, required_need);

  a_need_fresh_after_discard :
  assert property (@(posedge free_clk) free_reset_seen && need_config_stable && discard && run_open |->
      meas_need >= fresh_need)
  else $error("need %0d below a fresh run's %0d after a discard", meas_need, fresh_need);

endmodule

bind fmp_osc_tracker fmp_osc_tracker_sva #(
  .NUM_RANKS(NUM_RANKS),
  .NUM_FSP(NUM_FSP),
  .NUM_LANES(NUM_LANES)
) u_osc_tracker_sva (
  .clk(clk),
  .free_clk(free_clk),
  .rst_n(rst_n),
  .cfg_osc_run(cfg_osc_run),
  .cfg_start_len(cfg_start_len),
  .cfg_read_len(cfg_read_len),
  .cfg_osc_lv_fsp(cfg_osc_lv_fsp),
  .cur_fsp(cur_fsp),
  .discard(discard),
  .run_wait(run_wait),
  .meas_need(meas_need),
  .cfg_osc_int_min(cfg_osc_int_min),
  .cfg_osc_int_max(cfg_osc_int_max),
  .meas_go(meas_go),
  .meas_end(meas_end),
  .meas_served(meas_served),
  .interval_exp(interval_exp),
  .seq_req_valid(seq_req_valid),
  .seq_req_slot(seq_req_slot),
  .seq_req_rank(seq_req_rank),
  .seq_req_operand(seq_req_operand),
  .seq_req_ready(seq_req_ready),
  .seq_refused(seq_refused),
  .delta_valid(delta_valid),
  .delta_ready(delta_ready),
  .delta_fsp(delta_fsp),
  .delta_lane(delta_lane),
  .delta_group(delta_group),
  .delta_step(delta_step),
  .recip_start(recip_start),
  .recip_done(recip_done),
  .scale(scale_reg),
  .recip_quotient(recip_quotient),
  .recip_count(u_recip.count),
  .busy(busy),
  .pipeline_busy(drain_reg),
  .pipe_idle(pipe_idle),
  .meas_active(meas_active),
  .stage_full(stage_full),
  .walk_active(walk_active_reg),
  .walk_start(walk_start),
  .bank_lv(bank_lv_reg),
  .recip_busy(recip_busy),
  .filter_busy(filter_busy),
  .pend_any(pend_any),
  .run_open(run_open),
  .bank_change(bank_change),
  .bank_fsp(bank_fsp),
  .loaded(loaded[NUM_FSP*NUM_LANES/2-1:0]),
  .filter_loaded(u_filter.in_loaded),
  .rate_step(rate_step),
  .walk_exp(walk_exp),
  .exp_new(exp_new),
  .current_lv(current_lv),
  .interval_nominal(interval_nominal_reg),
  .interval_lv(interval_lv_reg),
  .sent_lane(sent_lane),
  .delta_resp_valid(delta_resp_valid),
  .delta_resp_source(delta_resp_source),
  .delta_resp_lane(delta_resp_lane),
  .delta_resp_group(delta_resp_group),
  .delta_resp_mask(delta_resp_mask),
  .delta_resp_sat(delta_resp_sat),
  .delta_resp_applied(delta_resp_applied),
  .mark_up(mark_up_reg),
  .mark_down(mark_down_reg)
);
