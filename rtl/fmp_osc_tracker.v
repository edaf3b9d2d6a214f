`include "fmp_defs.vh"

module fmp_osc_tracker #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    // free-running clock of the budget register, which is read while clk is stopped
    input wire free_clk,
    input wire rst_n,

    input wire cfg_osc_en,
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_TIMER_W-1:0] cfg_osc_run,
    input wire [`FMP_OSC_SCALE_W-1:0] cfg_osc_scale,
    input wire [15:0] cfg_osc_coef,
    input wire [7:0] cfg_osc_hysteresis,
    input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min,
    input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max,
    input wire [15:0] cfg_osc_rate_mark,
    input wire [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp,
    input wire [31:0] cfg_osc_lv_scale,
    input wire [15:0] cfg_osc_lv_coef,
    input wire [7:0] cfg_osc_lv_hysteresis,
    input wire [15:0] cfg_osc_lv_rate_mark,
    // set points invalidated by a commit, held until this clock runs
    input wire bank_change,
    // the small build has no state for the upper two set points
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`FMP_MAX_FSP-1:0] bank_fsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_start_len,
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_read_len,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire [`FMP_BUDGET_W-1:0] win_budget,

    input wire meas_go,
    output wire meas_end,
    output wire meas_served,
    output wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp,
    output wire [`FMP_TIMER_W-1:0] meas_need,
    output wire busy,
    output wire meas_blocked,
    output wire drain_busy,
    output wire pipe_idle,

    input wire meas_discard,
    input wire lowpower_active,

    input wire word_set_valid,
    // a lane's channel and rank are all that matter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`FMP_LANE_W-1:0] word_set_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_GROUP_SEL_W-1:0] word_set_group,

    output wire seq_req_valid,
    output wire [`FMP_SLOT_W-1:0] seq_req_slot,
    output wire seq_req_rank,
    output wire [`FMP_OPERAND_W-1:0] seq_req_operand,
    input wire seq_req_ready,
    input wire seq_done,
    input wire seq_ok,
    input wire seq_refused,

    input wire [NUM_CHANNELS-1:0] ret_valid,
    input wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    input wire [NUM_CHANNELS-1:0] ret_rank,
    input wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    // the count sits in beat 0; the rest of the return is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire delta_valid,
    input wire delta_ready,
    output wire [`FMP_FSP_W-1:0] delta_fsp,
    output wire [`FMP_LANE_W-1:0] delta_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] delta_group,
    output wire [`FMP_DELTA_VEC_W-1:0] delta_step,

    input wire delta_resp_valid,
    input wire [`FMP_SRC_W-1:0] delta_resp_source,
    input wire [`FMP_GROUP_SEL_W-1:0] delta_resp_group,
    // only the write DQ byte delay is ever stepped, and the small build has two lanes
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`FMP_LANE_W-1:0] delta_resp_lane,
    input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask,
    input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat,
    input wire [`FMP_DELTA_VEC_W-1:0] delta_resp_applied,
    /* verilator lint_on UNUSEDSIGNAL */

    // filter events for the drift trigger
    output wire filt_toggle,
    output wire [`FMP_FSP_W-1:0] filt_fsp,
    output wire [`FMP_CH_W-1:0] filt_ch,
    output wire [`FMP_RANK_W-1:0] filt_rank,
    output wire [`FMP_OSC_TAPS_W-1:0] filt_taps,
    output wire filt_load
);

  localparam NUM_PAIRS = NUM_CHANNELS * NUM_RANKS;
  localparam PAIR_W = (NUM_PAIRS > 1) ? $clog2(NUM_PAIRS) : 1;
  localparam INDEX_W = PAIR_W + 1;
  localparam PAIR_SPACE = 1 << PAIR_W;
  localparam NUM_ENTRIES = NUM_FSP * NUM_PAIRS;
  localparam NUM_REFS = NUM_FSP * NUM_LANES;
  localparam LANE_PTR_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam ENTRY_W = `FMP_FSP_W + PAIR_W;
  localparam ENTRY_SPACE = 1 << ENTRY_W;
  localparam [31:0] PAIRS_WIDE = NUM_PAIRS;
  localparam [ENTRY_W-1:0] PAIRS_SIZED = PAIRS_WIDE[ENTRY_W-1:0];
  localparam COUNT_W = `FMP_OSC_COUNT_W;
  localparam DELAY_W = `FMP_OSC_DELAY_W;
  localparam REF_W = `FMP_OSC_REF_W;
  localparam EXP_W = `FMP_INTERVAL_EXP_W;
  localparam STEP_W = `FMP_DELTA_W;
  localparam [INDEX_W-1:0] LAST_INDEX = NUM_PAIRS;
  localparam [31:0] LAST_LANE = NUM_LANES - 1;

  // run discards and tracking off
  reg lowpower_seen_reg;
  wire meas_active;
  wire meas_ended;
  wire run_open;
  wire [`FMP_TIMER_W-1:0] run_wait;
  wire run_waiting = (run_wait != {`FMP_TIMER_W{1'b0}});
  wire lowpower_entry = lowpower_active & ~lowpower_seen_reg;
  // only set points of this build discard the run
  wire bank_discard = bank_change && (bank_fsp[NUM_FSP-1:0] != {NUM_FSP{1'b0}});
  wire discard = meas_discard | lowpower_entry | bank_discard;
  wire clear_all = ~cfg_osc_en & ~meas_active;

  always @(posedge clk) begin
    if (!rst_n) begin
      lowpower_seen_reg <= 1'b0;
    end else begin
      lowpower_seen_reg <= lowpower_active;
    end
  end

  // invalidation by whole-word writes of the write path
  wire set_write_path = word_set_valid &&
      ((word_set_group == `FMP_GROUP_WR) || (word_set_group == `FMP_GROUP_BYTE));
  wire [NUM_PAIRS-1:0] write_pair;
  wire [NUM_PAIRS-1:0] invalid_pair;

  genvar pair;
  generate
    for (pair = 0; pair < NUM_PAIRS; pair = pair + 1) begin : g_invalid
      localparam [`FMP_LANE_W-2:0] PAIR_ID = pair;
      assign write_pair[pair] = set_write_path && (word_set_lane[`FMP_LANE_W-1:1] == PAIR_ID);
    end
  endgenerate

  // counts from beat 0 of each channel's return
  wire [NUM_CHANNELS*COUNT_W-1:0] ret_count;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_count
      localparam BASE = channel * `FMP_RD_W;
      assign ret_count[channel*COUNT_W+:COUNT_W] = {
        ret_center[BASE+`FMP_OSC_COUNT_HI_LSB+:8], ret_center[BASE+`FMP_OSC_COUNT_LO_LSB+:8]
      };
    end
  endgenerate

  // measurement sequencing and the staged counts
  wire stage_release;
  wire stage_full;
  wire [`FMP_FSP_W-1:0] stage_fsp;
  wire [NUM_PAIRS-1:0] stage_valid;
  wire [NUM_PAIRS*COUNT_W-1:0] stage_count;

  fmp_osc_meas #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_meas (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_osc_en(cfg_osc_en),
      .cfg_ch_en(cfg_ch_en),
      .cfg_osc_run(cfg_osc_run),
      .cur_fsp(cur_fsp),
      .win_budget(win_budget),
      .meas_go(meas_go),
      .meas_end(meas_end),
      .meas_served(meas_served),
      .meas_need(meas_need),
      .discard(discard),
      .clear(clear_all),
      .seq_req_valid(seq_req_valid),
      .seq_req_slot(seq_req_slot),
      .seq_req_rank(seq_req_rank),
      .seq_req_ready(seq_req_ready),
      .seq_done(seq_done),
      .seq_ok(seq_ok),
      .seq_refused(seq_refused),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_count(ret_count),
      .stage_release(stage_release),
      .stage_full(stage_full),
      .stage_fsp(stage_fsp),
      .stage_valid(stage_valid),
      .stage_count(stage_count),
      .active(meas_active),
      .ended(meas_ended),
      .run_open(run_open),
      .run_wait(run_wait)
  );

  // a discard takes the run at this clock's next edge, so the need counts a
  // fresh run from the discard's first cycle, also while the clock is stopped
  fmp_osc_need #(
      .NUM_RANKS(NUM_RANKS)
  ) u_need (
      .clk(free_clk),
      .rst_n(rst_n),
      .cfg_osc_run(cfg_osc_run),
      .cfg_start_len(cfg_start_len),
      .cfg_read_len(cfg_read_len),
      .run_open(run_open & ~discard),
      .run_wait(run_wait),
      .settle(meas_active & meas_ended),
      .meas_need(meas_need)
  );

  assign seq_req_operand = {`FMP_OPERAND_W{1'b0}};

  // bank operands, taken when a measurement starts and held through its walk
  wire bank_hold = meas_active | stage_full;
  reg bank_lv_reg;
  reg [`FMP_OSC_SCALE_W-1:0] scale_reg;
  reg [15:0] coef_reg;
  reg [7:0] hysteresis_reg;
  reg [15:0] rate_mark_reg;
  wire current_lv = cfg_osc_lv_fsp[cur_fsp];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_lv_reg <= 1'b0;
    end else if (!bank_hold) begin
      bank_lv_reg <= current_lv;
    end
  end

  always @(posedge clk) begin
    if (!bank_hold) begin
      scale_reg <= current_lv ? cfg_osc_lv_scale : cfg_osc_scale;
      coef_reg <= current_lv ? cfg_osc_lv_coef : cfg_osc_coef;
      hysteresis_reg <= current_lv ? cfg_osc_lv_hysteresis : cfg_osc_hysteresis;
      rate_mark_reg <= current_lv ? cfg_osc_lv_rate_mark : cfg_osc_rate_mark;
    end
  end

  // walk over the staged pairs, one reciprocal at a time
  reg walk_active_reg;
  reg [INDEX_W-1:0] walk_index_reg;
  reg [`FMP_FSP_W-1:0] walk_fsp_reg;
  reg [PAIR_W-1:0] divide_pair_reg;
  reg walk_update_reg;
  reg [DELAY_W-1:0] walk_change_reg;

  wire recip_busy;
  wire recip_done;
  wire [DELAY_W-1:0] recip_quotient;
  wire filter_busy;
  wire pend_any;
  wire out_any;
  reg delta_valid_reg;

  // pair-indexed vectors padded to a power of two
  wire [PAIR_SPACE-1:0] stage_valid_space;
  wire [PAIR_SPACE*COUNT_W-1:0] stage_count_space;

  generate
    if (PAIR_SPACE > NUM_PAIRS) begin : g_pair_pad
      assign stage_valid_space = {{(PAIR_SPACE - NUM_PAIRS) {1'b0}}, stage_valid};
      assign stage_count_space = {{((PAIR_SPACE - NUM_PAIRS) * COUNT_W) {1'b0}}, stage_count};
    end else begin : g_pair_full
      assign stage_valid_space = stage_valid;
      assign stage_count_space = stage_count;
    end
  endgenerate

  wire [PAIR_W-1:0] walk_pair = walk_index_reg[PAIR_W-1:0];
  wire walk_more = (walk_index_reg != LAST_INDEX);
  wire walk_hit = walk_more && stage_valid_space[walk_pair];
  wire recip_start = walk_active_reg && walk_hit && !recip_busy;
  wire walk_step = walk_active_reg && walk_more && (!walk_hit || !recip_busy);
  wire walk_end = walk_active_reg && !walk_more && !recip_busy && !filter_busy;
  // a walk starts after its measurement has ended and once every delta of the
  // previous walk has been answered, so the references it reads hold every
  // applied step
  wire walk_start = cfg_osc_en && stage_full && !meas_active && !walk_active_reg && !pend_any &&
      !out_any && !delta_valid_reg;

  assign stage_release = walk_end | (clear_all & walk_active_reg);

  always @(posedge clk) begin
    if (!rst_n || clear_all) begin
      walk_active_reg <= 1'b0;
      walk_index_reg  <= {INDEX_W{1'b0}};
    end else if (walk_start) begin
      walk_active_reg <= 1'b1;
      walk_index_reg  <= {INDEX_W{1'b0}};
    end else begin
      if (walk_end) begin
        walk_active_reg <= 1'b0;
      end
      if (walk_step) begin
        walk_index_reg <= walk_index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      walk_fsp_reg <= stage_fsp;
    end
    if (recip_start) begin
      divide_pair_reg <= walk_pair;
    end
  end

  fmp_osc_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .start(recip_start),
      .scale(scale_reg),
      .count(stage_count_space[walk_pair*COUNT_W+:COUNT_W]),
      .busy(recip_busy),
      .done(recip_done),
      .quotient(recip_quotient)
  );

  // filter state and loaded flags per set point, channel and rank, and the
  // references of its two lanes; the index space is padded to a power of two
  wire [ENTRY_SPACE*DELAY_W-1:0] filter_flat;
  wire [ENTRY_SPACE-1:0] loaded;
  wire [ENTRY_SPACE*2*REF_W-1:0] ref_flat;

  wire [ENTRY_W-1:0] read_entry = {{PAIR_W{1'b0}}, walk_fsp_reg} * PAIRS_SIZED +
      {{`FMP_FSP_W{1'b0}}, divide_pair_reg};

  // a write seen after the measurement ended, while its counts wait for or go
  // through the walk, takes effect when the walk ends
  reg [NUM_PAIRS-1:0] deferred_reg;
  wire defer = stage_full && meas_ended;

  assign invalid_pair = !defer ? write_pair : walk_end ? (deferred_reg | write_pair) :
      {NUM_PAIRS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || clear_all || !defer || walk_end) begin
      deferred_reg <= {NUM_PAIRS{1'b0}};
    end else begin
      deferred_reg <= deferred_reg | write_pair;
    end
  end

  wire out_valid;
  wire [PAIR_W-1:0] out_pair;
  wire out_update;
  wire [DELAY_W-1:0] out_filter;
  wire [DELAY_W-1:0] out_change;
  wire [REF_W-1:0] out_taps;
  wire [1:0] out_send;
  wire [2*STEP_W-1:0] out_step;

  fmp_osc_filter #(
      .PAIR_W(PAIR_W)
  ) u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .coef(coef_reg),
      .hysteresis(hysteresis_reg),
      .flush(clear_all),
      .in_valid(recip_done),
      .in_pair(divide_pair_reg),
      .in_delay(recip_quotient),
      .in_loaded(loaded[read_entry]),
      .in_filter(filter_flat[read_entry*DELAY_W+:DELAY_W]),
      .in_ref(ref_flat[read_entry*2*REF_W+:2*REF_W]),
      .busy(filter_busy),
      .out_valid(out_valid),
      .out_pair(out_pair),
      .out_update(out_update),
      .out_filter(out_filter),
      .out_change(out_change),
      .out_taps(out_taps),
      .out_send(out_send),
      .out_step(out_step)
  );

  wire write_back = out_valid && !clear_all;

  // responses: a lane's reference moves by the step the code file applied to
  // its code, which is zero for a stale delta
  wire [LANE_PTR_W-1:0] resp_lane = delta_resp_lane[LANE_PTR_W-1:0];
  wire resp_own = delta_resp_valid && (delta_resp_source == `FMP_SRC_OSC) &&
      (delta_resp_group == `FMP_GROUP_BYTE) && delta_resp_mask[`FMP_OSC_CODE];
  wire [STEP_W-1:0] resp_applied = delta_resp_applied[`FMP_OSC_CODE*STEP_W+:STEP_W];
  wire resp_clamped = delta_resp_sat[`FMP_OSC_CODE];
  wire resp_moved = (resp_applied != {STEP_W{1'b0}});

  wire [NUM_LANES-1:0] sent_lane;
  wire settle = resp_own && sent_lane[resp_lane];

  // set-point changes, seen by the tracker's own clock
  reg [`FMP_FSP_W-1:0] fsp_seen_reg;
  wire fsp_change = (cur_fsp != fsp_seen_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fsp_seen_reg <= {`FMP_FSP_W{1'b0}};
    end else begin
      fsp_seen_reg <= cur_fsp;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin : g_entry
      localparam [31:0] ENTRY_FSP = entry / NUM_PAIRS;
      localparam [31:0] ENTRY_PAIR = entry % NUM_PAIRS;
      localparam [`FMP_FSP_W-1:0] FSP_ID = ENTRY_FSP[`FMP_FSP_W-1:0];
      localparam [PAIR_W-1:0] PAIR_ID = ENTRY_PAIR[PAIR_W-1:0];
      wire write = write_back && (walk_fsp_reg == FSP_ID) && (out_pair == PAIR_ID);
      wire invalid_bank = bank_change && bank_fsp[ENTRY_FSP];
      reg loaded_reg;
      reg [DELAY_W-1:0] filter_reg;

      always @(posedge clk) begin
        if (!rst_n || clear_all || invalid_pair[ENTRY_PAIR] || invalid_bank) begin
          loaded_reg <= 1'b0;
        end else if (write) begin
          loaded_reg <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          filter_reg <= out_filter;
        end
      end

      assign loaded[entry] = loaded_reg;
      assign filter_flat[entry*DELAY_W+:DELAY_W] = filter_reg;
    end

    for (entry = 0; entry < NUM_REFS; entry = entry + 1) begin : g_ref
      localparam [31:0] REF_FSP = entry / NUM_LANES;
      localparam [31:0] REF_LANE = entry % NUM_LANES;
      localparam [31:0] REF_PAIR = REF_LANE / 2;
      localparam [`FMP_FSP_W-1:0] FSP_ID = REF_FSP[`FMP_FSP_W-1:0];
      localparam [PAIR_W-1:0] PAIR_ID = REF_PAIR[PAIR_W-1:0];
      localparam [LANE_PTR_W-1:0] LANE_ID = REF_LANE[LANE_PTR_W-1:0];
      wire load = write_back && !out_update && (walk_fsp_reg == FSP_ID) && (out_pair == PAIR_ID);
      wire move = settle && (walk_fsp_reg == FSP_ID) && (resp_lane == LANE_ID);
      reg [REF_W-1:0] ref_reg;

      always @(posedge clk) begin
        if (load) begin
          ref_reg <= out_taps;
        end else if (move) begin
          ref_reg <= ref_reg + {{(REF_W - STEP_W) {resp_applied[STEP_W-1]}}, resp_applied};
        end
      end

      assign ref_flat[entry*REF_W+:REF_W] = ref_reg;
    end

    if (ENTRY_SPACE > NUM_ENTRIES) begin : g_pad
      assign filter_flat[ENTRY_SPACE*DELAY_W-1:NUM_ENTRIES*DELAY_W] = {((ENTRY_SPACE - NUM_ENTRIES) * DELAY_W) {1'b0}};
      assign loaded[ENTRY_SPACE-1:NUM_ENTRIES] = {(ENTRY_SPACE - NUM_ENTRIES) {1'b0}};
      assign ref_flat[ENTRY_SPACE*2*REF_W-1:NUM_REFS*REF_W] = {((ENTRY_SPACE - NUM_ENTRIES) * 2 * REF_W) {1'b0}};
    end
  endgenerate

  // filter event export, read on the free-running clock by the toggle
  localparam [31:0] RANKS_WIDE = NUM_RANKS;
  localparam [PAIR_W:0] RANKS_SIZED = RANKS_WIDE[PAIR_W:0];

  wire [PAIR_W:0] out_pair_wide = {1'b0, out_pair};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_W:0] out_channel = out_pair_wide / RANKS_SIZED;
  wire [PAIR_W:0] out_rank = out_pair_wide % RANKS_SIZED;
  /* verilator lint_on UNUSEDSIGNAL */

  reg filt_toggle_reg;
  reg [`FMP_FSP_W-1:0] filt_fsp_reg;
  reg [`FMP_CH_W-1:0] filt_ch_reg;
  reg [`FMP_RANK_W-1:0] filt_rank_reg;
  reg [`FMP_OSC_TAPS_W-1:0] filt_taps_reg;
  reg filt_load_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      filt_toggle_reg <= 1'b0;
      filt_fsp_reg <= {`FMP_FSP_W{1'b0}};
      filt_ch_reg <= {`FMP_CH_W{1'b0}};
      filt_rank_reg <= {`FMP_RANK_W{1'b0}};
      filt_taps_reg <= {`FMP_OSC_TAPS_W{1'b0}};
      filt_load_reg <= 1'b0;
    end else if (write_back) begin
      filt_toggle_reg <= ~filt_toggle_reg;
      filt_fsp_reg <= walk_fsp_reg;
      filt_ch_reg <= out_channel[`FMP_CH_W-1:0];
      filt_rank_reg <= out_rank[`FMP_RANK_W-1:0];
      filt_taps_reg <= out_taps;
      filt_load_reg <= ~out_update;
    end
  end

  assign filt_toggle = filt_toggle_reg;
  assign filt_fsp = filt_fsp_reg;
  assign filt_ch = filt_ch_reg;
  assign filt_rank = filt_rank_reg;
  assign filt_taps = filt_taps_reg;
  assign filt_load = filt_load_reg;

  // change of the measurement, for the interval
  always @(posedge clk) begin
    if (!rst_n || walk_start) begin
      walk_update_reg <= 1'b0;
      walk_change_reg <= {DELAY_W{1'b0}};
    end else if (write_back && out_update) begin
      walk_update_reg <= 1'b1;
      if (out_change > walk_change_reg) begin
        walk_change_reg <= out_change;
      end
    end
  end

  // interval exponent per bank
  reg [EXP_W-1:0] interval_nominal_reg;
  reg [EXP_W-1:0] interval_lv_reg;

  function [EXP_W-1:0] clamp_exp;
    input [EXP_W-1:0] value;
    input [EXP_W-1:0] low;
    input [EXP_W-1:0] high;
    reg [EXP_W-1:0] limited;
    begin
      limited   = (value > high) ? high : value;
      clamp_exp = (limited < low) ? low : limited;
    end
  endfunction

  // Both exponents are clamped ahead of the bank select, so the path from
  // cur_fsp through the flags to the APB read data stays shorter than the clamp.
  wire [EXP_W-1:0] nominal_exp = clamp_exp(interval_nominal_reg, cfg_osc_int_min, cfg_osc_int_max);
  wire [EXP_W-1:0] lv_exp = clamp_exp(interval_lv_reg, cfg_osc_int_min, cfg_osc_int_max);

  assign interval_exp = current_lv ? lv_exp : nominal_exp;

  wire [EXP_W-1:0] walk_exp = bank_lv_reg ? lv_exp : nominal_exp;
  wire [EXP_W-1:0] exp_down = (walk_exp == {EXP_W{1'b0}}) ? {EXP_W{1'b0}} : walk_exp - 1'b1;
  wire [EXP_W-1:0] exp_up = (walk_exp == {EXP_W{1'b1}}) ? {EXP_W{1'b1}} : walk_exp + 1'b1;
  wire rate_high = (walk_change_reg > rate_mark_reg);
  wire rate_low = ({walk_change_reg, 2'b00} <= {2'b00, rate_mark_reg});
  wire rate_step = walk_end && walk_update_reg && (rate_high || rate_low);
  wire [EXP_W-1:0] exp_new = clamp_exp(
      rate_high ? exp_down : exp_up, cfg_osc_int_min, cfg_osc_int_max
  );

  always @(posedge clk) begin
    if (!rst_n || clear_all) begin
      interval_nominal_reg <= {EXP_W{1'b0}};
      interval_lv_reg <= {EXP_W{1'b0}};
    end else if (rate_step) begin
      if (bank_lv_reg) begin
        interval_lv_reg <= exp_new;
      end else begin
        interval_nominal_reg <= exp_new;
      end
    end
  end

  // pending steps, one delta per lane, and sent deltas waiting for their response
  wire [NUM_LANES-1:0] pend_lane;
  wire [NUM_LANES*STEP_W-1:0] pend_step;
  wire [NUM_LANES-1:0] answer_lane;
  wire [NUM_LANES-1:0] sent_down;
  wire [NUM_LANES-1:0] load_lane;
  reg [NUM_LANES-1:0] mark_up_reg;
  reg [NUM_LANES-1:0] mark_down_reg;
  reg [LANE_PTR_W-1:0] pointer_reg;
  reg [LANE_PTR_W-1:0] delta_lane_reg;
  reg [STEP_W-1:0] delta_code_reg;
  reg [`FMP_FSP_W-1:0] delta_fsp_reg;

  wire pointer_pend = pend_lane[pointer_reg];
  wire slot_free = !delta_valid_reg || delta_ready;
  wire send = pointer_pend && slot_free && cfg_osc_en;
  wire taken = delta_valid_reg && delta_ready;
  wire [LANE_PTR_W-1:0] pointer_last = LAST_LANE[LANE_PTR_W-1:0];

  assign pend_any = |pend_lane;
  assign out_any  = |sent_lane;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam [31:0] LANE_PAIR = lane / 2;
      localparam LANE_BYTE = lane % 2;
      localparam [PAIR_W-1:0] PAIR_ID = LANE_PAIR[PAIR_W-1:0];
      localparam [LANE_PTR_W-1:0] LANE_ID = lane;
      wire [STEP_W-1:0] lane_step = out_step[LANE_BYTE*STEP_W+:STEP_W];
      wire held = (mark_up_reg[lane] && !lane_step[STEP_W-1]) || (mark_down_reg[lane] && lane_step[STEP_W-1]);
      wire post = write_back && out_update && out_send[LANE_BYTE] && (out_pair == PAIR_ID) && !held;
      reg pend_reg;
      reg [STEP_W-1:0] pend_step_reg;
      reg sent_reg;

      always @(posedge clk) begin
        if (!rst_n || clear_all) begin
          pend_reg <= 1'b0;
        end else if (post) begin
          pend_reg <= 1'b1;
        end else if (send && (pointer_reg == LANE_ID)) begin
          pend_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (post) begin
          pend_step_reg <= out_step[LANE_BYTE*STEP_W+:STEP_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear_all) begin
          sent_reg <= 1'b0;
        end else if (taken && (delta_lane_reg == LANE_ID)) begin
          sent_reg <= 1'b1;
        end else if (resp_own && (resp_lane == LANE_ID)) begin
          sent_reg <= 1'b0;
        end
      end

      assign pend_lane[lane] = pend_reg;
      assign pend_step[lane*STEP_W+:STEP_W] = pend_step_reg;
      assign sent_lane[lane] = sent_reg;

      // the pending step is not written again before the response, so it
      // still gives the direction of the step sent
      assign answer_lane[lane] = resp_own && sent_reg && (resp_lane == LANE_ID);
      assign sent_down[lane] = pend_step_reg[STEP_W-1];
      assign load_lane[lane] = write_back && !out_update && (out_pair == PAIR_ID);
    end
  endgenerate

  // limit marks: a clamped step marks its lane and direction, no further step
  // is sent that way, and a step applied the other way clears the mark.
  // Invalidation and disable clear no mark themselves, because the load that
  // must come before the pair's next step does.
  wire mark_new = resp_clamped && (walk_fsp_reg == cur_fsp);
  integer m;

  always @(posedge clk) begin
    for (m = 0; m < NUM_LANES; m = m + 1) begin
      if (!rst_n || fsp_change || load_lane[m]) begin
        mark_up_reg[m]   <= 1'b0;
        mark_down_reg[m] <= 1'b0;
      end else if (answer_lane[m] && mark_new) begin
        mark_up_reg[m]   <= ~sent_down[m];
        mark_down_reg[m] <= sent_down[m];
      end else if (answer_lane[m] && resp_moved) begin
        mark_up_reg[m]   <= 1'b0;
        mark_down_reg[m] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear_all) begin
      pointer_reg <= {LANE_PTR_W{1'b0}};
    end else if (send || !pointer_pend) begin
      pointer_reg <= (pointer_reg == pointer_last) ? {LANE_PTR_W{1'b0}} : pointer_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delta_valid_reg <= 1'b0;
    end else if (send) begin
      delta_valid_reg <= 1'b1;
    end else if (delta_ready) begin
      delta_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      delta_lane_reg <= pointer_reg;
      delta_code_reg <= pend_step[pointer_reg*STEP_W+:STEP_W];
      delta_fsp_reg  <= walk_fsp_reg;
    end
  end

  assign delta_valid = delta_valid_reg;
  assign delta_fsp = delta_fsp_reg;
  assign delta_lane = {{(`FMP_LANE_W - LANE_PTR_W) {1'b0}}, delta_lane_reg};
  assign delta_group = `FMP_GROUP_BYTE;
  assign delta_step = {
    {(`FMP_DELTA_VEC_W - (`FMP_OSC_CODE + 1) * STEP_W) {1'b0}},
    delta_code_reg,
    {(`FMP_OSC_CODE * STEP_W) {1'b0}}
  };

  // clock requests and the commit point
  reg busy_reg;
  reg drain_reg;
  reg pipe_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      drain_reg <= 1'b0;
      pipe_idle_reg <= 1'b1;
    end else begin
      // Registered, since work enters the pipeline only through a running measurement, which is
      // counted here. The clock stops only with busy low, so the flop reads idle while stopped.
      pipe_idle_reg <= !(meas_active || stage_full || walk_active_reg || recip_busy || filter_busy ||
          pend_any || delta_valid_reg || out_any);
      drain_reg <= stage_full || walk_active_reg || recip_busy || filter_busy || pend_any ||
          delta_valid_reg;
      busy_reg <= meas_active || run_waiting || stage_full || walk_active_reg || recip_busy ||
          filter_busy || pend_any || delta_valid_reg || out_any;
    end
  end

  assign busy = busy_reg;
  // counts still waiting for or going through the walk refuse a new go
  assign meas_blocked = stage_full;
  assign pipe_idle = pipe_idle_reg;
  // a low-power entry must reach an open run before the clock stops
  assign drain_busy = drain_reg | (lowpower_entry & run_open);

endmodule
