`include "fmp_defs.vh"

module fmp_vref_tracker #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_vref_en,
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [7:0] cfg_vref_threshold,
    input wire [7:0] cfg_vref_quiet,
    input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min,
    input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max,
    input wire [15:0] cfg_vref_high_mark,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire fsp_change,
    input wire restart,
    input wire [NUM_LANES-1:0] lane_clear,
    input wire [NUM_LANES-1:0] lane_hold,

    input wire meas_go,
    output wire meas_end,
    output wire meas_served,
    output wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp,
    output wire busy,
    output wire drain_busy,
    input wire meas_discard,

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
    input wire [NUM_CHANNELS-1:0] ret_vertical,
    input wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_early,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_late,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected,

    output wire delta_valid,
    input wire delta_ready,
    output wire [`FMP_FSP_W-1:0] delta_fsp,
    output wire [`FMP_LANE_W-1:0] delta_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] delta_group,
    output wire [`FMP_DELTA_VEC_W-1:0] delta_step
);

  localparam BYTES = `FMP_BYTES_PER_CH;
  localparam CH_LANES = NUM_RANKS * BYTES;
  localparam LANE_VOTE_W = 7;
  localparam STAGE_W = `FMP_VREF_STAGE_W;
  localparam ACC_W = `FMP_VREF_ACC_W;
  localparam CHANNEL_SUM_W = STAGE_W + 2;
  localparam SUM_W = 16;
  localparam EXP_W = `FMP_INTERVAL_EXP_W;
  localparam POINTER_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam BALANCE_W = POINTER_W + 3;
  localparam [31:0] LAST_LANE = NUM_LANES - 1;

  localparam [STAGE_W-1:0] STAGE_MAX = {1'b0, {(STAGE_W - 1) {1'b1}}};
  localparam [STAGE_W-1:0] STAGE_MIN = {1'b1, {(STAGE_W - 1) {1'b0}}};
  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // measurement states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_REQ = 3'd1;
  localparam [STATE_W-1:0] STATE_WAIT = 3'd2;
  localparam [STATE_W-1:0] STATE_DRAIN = 3'd3;
  localparam [STATE_W-1:0] STATE_ADD = 3'd4;
  localparam [STATE_W-1:0] STATE_DECIDE = 3'd5;
  localparam [STATE_W-1:0] STATE_SETTLE = 3'd6;

  // measurement outcomes
  localparam OUTCOME_W = 2;
  localparam [OUTCOME_W-1:0] OUTCOME_COMMIT = 2'd0;
  localparam [OUTCOME_W-1:0] OUTCOME_FAILED = 2'd1;
  localparam [OUTCOME_W-1:0] OUTCOME_REFUSED = 2'd2;

  // a return in the cycle of the last seq_done reaches the staged votes four
  // edges later and the summed vote six edges later (errors, beat votes, lane
  // votes, staged votes, channel sums, sum)
  localparam DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 3'd4;
  localparam [DRAIN_W-1:0] SETTLE_CYCLES = 3'd2;

  localparam [`FMP_DELTA_W-1:0] STEP_UP = 4'b0001;
  localparam [`FMP_DELTA_W-1:0] STEP_DOWN = 4'b1111;
  localparam STEP_LSB = `FMP_VREF_CODE * `FMP_DELTA_W;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [OUTCOME_W-1:0] outcome_reg;
  reg [OUTCOME_W-1:0] outcome_next;
  reg [DRAIN_W-1:0] count_reg;
  reg [DRAIN_W-1:0] count_next;
  reg rank_reg;
  reg rank_next;
  reg seq_req_valid_reg;
  reg seq_req_valid_next;
  reg meas_end_reg;
  reg meas_end_next;
  reg meas_served_reg;
  reg meas_served_next;
  reg [`FMP_FSP_W-1:0] fsp_reg;
  reg moved_reg;

  reg [NUM_LANES-1:0] pend_lane_reg;
  reg pend_load_reg;
  reg delta_valid_reg;
  reg [`FMP_LANE_W-1:0] delta_lane_reg;
  reg [`FMP_DELTA_VEC_W-1:0] delta_step_reg;

  wire pend_any = |pend_lane_reg;
  wire clear_all = ((state_reg == STATE_IDLE) && !cfg_vref_en && !delta_valid_reg) || restart;

  // the deltas of the last commit must be taken first, so that the holds they
  // start are seen by the add and the decide
  wire deltas_taken = !pend_any && !pend_load_reg && !delta_valid_reg;
  // a change that arrives after the last return but before the decide still
  // cancels the measurement, because the summed vote is already in flight
  wire late_cancel = fsp_change || meas_discard || restart;
  wire discard = (state_reg == STATE_DRAIN) && (count_reg == {DRAIN_W{1'b0}}) &&
    ((outcome_reg != OUTCOME_COMMIT) || !cfg_vref_en || moved_reg || late_cancel);
  wire add = (state_reg == STATE_ADD);
  wire decide = (state_reg == STATE_DECIDE);
  wire accept = (state_reg == STATE_REQ) || (state_reg == STATE_WAIT);
  wire last_done = (state_reg == STATE_WAIT) && seq_done && ((NUM_RANKS == 1) || rank_reg);

  // measurement sequencing
  always @(*) begin
    state_next = state_reg;
    outcome_next = outcome_reg;
    count_next = count_reg;
    rank_next = rank_reg;
    seq_req_valid_next = seq_req_valid_reg;
    meas_end_next = 1'b0;
    meas_served_next = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        if (meas_go && !meas_end_reg) begin
          if (cfg_vref_en) begin
            state_next = STATE_REQ;
            rank_next = 1'b0;
            seq_req_valid_next = 1'b1;
          end else begin
            state_next = STATE_SETTLE;
            count_next = SETTLE_CYCLES;
            meas_end_next = 1'b1;
          end
        end
      end

      STATE_REQ: begin
        if (seq_req_ready) begin
          state_next = STATE_WAIT;
          seq_req_valid_next = 1'b0;
        end else if (seq_refused) begin
          state_next = STATE_DRAIN;
          outcome_next = OUTCOME_REFUSED;
          count_next = DRAIN_CYCLES;
          seq_req_valid_next = 1'b0;
        end
      end

      STATE_WAIT: begin
        if (seq_done) begin
          if (!seq_ok) begin
            state_next   = STATE_DRAIN;
            outcome_next = OUTCOME_FAILED;
            count_next   = DRAIN_CYCLES;
          end else if ((NUM_RANKS > 1) && !rank_reg) begin
            state_next = STATE_REQ;
            rank_next = 1'b1;
            seq_req_valid_next = 1'b1;
          end else begin
            state_next   = STATE_DRAIN;
            outcome_next = OUTCOME_COMMIT;
            count_next   = DRAIN_CYCLES;
          end
        end
      end

      STATE_DRAIN: begin
        if (count_reg != {DRAIN_W{1'b0}}) begin
          count_next = count_reg - 1'b1;
        end else if (discard) begin
          state_next = STATE_SETTLE;
          count_next = SETTLE_CYCLES;
          meas_end_next = 1'b1;
          meas_served_next = (outcome_reg != OUTCOME_REFUSED) && cfg_vref_en;
        end else if (deltas_taken) begin
          state_next = STATE_ADD;
        end
      end

      STATE_ADD: begin
        if (late_cancel) begin
          state_next = STATE_SETTLE;
          count_next = SETTLE_CYCLES;
          meas_end_next = 1'b1;
          meas_served_next = cfg_vref_en;
        end else begin
          state_next = STATE_DECIDE;
        end
      end

      STATE_DECIDE: begin
        state_next = STATE_SETTLE;
        count_next = SETTLE_CYCLES;
        meas_end_next = 1'b1;
        meas_served_next = 1'b1;
      end

      STATE_SETTLE: begin
        if (count_reg != {DRAIN_W{1'b0}}) begin
          count_next = count_reg - 1'b1;
        end else begin
          state_next = STATE_IDLE;
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      outcome_reg <= OUTCOME_COMMIT;
      count_reg <= {DRAIN_W{1'b0}};
      rank_reg <= 1'b0;
      seq_req_valid_reg <= 1'b0;
      meas_end_reg <= 1'b0;
      meas_served_reg <= 1'b0;
      fsp_reg <= {`FMP_FSP_W{1'b0}};
    end else begin
      state_reg <= state_next;
      outcome_reg <= outcome_next;
      count_reg <= count_next;
      rank_reg <= rank_next;
      seq_req_valid_reg <= seq_req_valid_next;
      meas_end_reg <= meas_end_next;
      meas_served_reg <= meas_served_next;
      if (state_reg == STATE_IDLE) begin
        fsp_reg <= cur_fsp;
      end
    end
  end

  // a measurement open at a set point change or a discard is dropped at its end
  always @(posedge clk) begin
    if (!rst_n) begin
      moved_reg <= 1'b0;
    end else begin
      moved_reg <= (state_reg != STATE_IDLE) && (moved_reg || fsp_change || meas_discard || restart);
    end
  end

  assign seq_req_valid = seq_req_valid_reg;
  assign seq_req_slot = `FMP_SLOT_VREF_TRACK;
  assign seq_req_rank = rank_reg;
  assign seq_req_operand = {`FMP_OPERAND_W{1'b0}};
  assign meas_end = meas_end_reg;
  assign meas_served = meas_served_reg;

  // per-channel sample pipelines
  wire [NUM_CHANNELS-1:0] vote_valid;
  wire [NUM_CHANNELS-1:0] vote_rank;
  wire [NUM_CHANNELS*BYTES*LANE_VOTE_W-1:0] vote;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      fmp_vref_sample #(
          .NUM_RANKS(NUM_RANKS)
      ) u_sample (
          .clk(clk),
          .rst_n(rst_n),
          .accept(accept && cfg_ch_en[channel]),
          .ret_valid(ret_valid[channel]),
          .ret_req(ret_req[channel*`FMP_REQ_W+:`FMP_REQ_W]),
          .ret_rank(ret_rank[channel]),
          .ret_vertical(ret_vertical[channel]),
          .ret_kind(ret_kind[channel*`FMP_KIND_W+:`FMP_KIND_W]),
          .ret_early(ret_early[channel*`FMP_RD_W+:`FMP_RD_W]),
          .ret_late(ret_late[channel*`FMP_RD_W+:`FMP_RD_W]),
          .ret_expected(ret_expected[channel*`FMP_RD_W+:`FMP_RD_W]),
          .hold(lane_hold[channel*CH_LANES+:CH_LANES]),
          .vote_valid(vote_valid[channel]),
          .vote_rank(vote_rank[channel]),
          .vote(vote[channel*BYTES*LANE_VOTE_W+:BYTES*LANE_VOTE_W])
      );
    end
  endgenerate

  // threshold of zero acts as one, so a zero accumulator never steps
  wire [ACC_W:0] threshold = (cfg_vref_threshold == 8'd0) ? {{ACC_W{1'b0}}, 1'b1} :
    {1'b0, cfg_vref_threshold};

  wire staged_clear = discard || add || clear_all || meas_discard || fsp_change;

  // staged votes and accumulators per lane
  wire [NUM_LANES*STAGE_W-1:0] staged;
  wire [NUM_LANES-1:0] step_up;
  wire [NUM_LANES-1:0] step_down;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam LANE_CHANNEL = lane / CH_LANES;
      localparam LANE_RANK = ((lane / BYTES) % NUM_RANKS) != 0;
      localparam LANE_BYTE = lane % BYTES;
      localparam VOTE_LSB = (LANE_CHANNEL * BYTES + LANE_BYTE) * LANE_VOTE_W;

      reg [STAGE_W-1:0] staged_reg;
      reg [ACC_W-1:0] acc_reg;

      wire lane_vote_valid = vote_valid[LANE_CHANNEL] &&
        ((NUM_RANKS == 1) || (vote_rank[LANE_CHANNEL] == LANE_RANK));
      wire [LANE_VOTE_W-1:0] lane_vote = vote[VOTE_LSB+:LANE_VOTE_W];

      // staged vote, saturating
      wire [STAGE_W:0] staged_wide = {staged_reg[STAGE_W-1], staged_reg} +
        {{(STAGE_W + 1 - LANE_VOTE_W) {lane_vote[LANE_VOTE_W-1]}}, lane_vote};
      wire [STAGE_W-1:0] staged_sat =
        (staged_wide[STAGE_W] == staged_wide[STAGE_W-1]) ? staged_wide[STAGE_W-1:0] :
        staged_wide[STAGE_W] ? STAGE_MIN : STAGE_MAX;

      always @(posedge clk) begin
        if (!rst_n || staged_clear) begin
          staged_reg <= {STAGE_W{1'b0}};
        end else if (lane_vote_valid) begin
          staged_reg <= staged_sat;
        end
      end

      // accumulator, saturating
      wire [STAGE_W:0] acc_wide = {{(STAGE_W + 1 - ACC_W) {acc_reg[ACC_W-1]}}, acc_reg} +
        {staged_reg[STAGE_W-1], staged_reg};
      wire acc_over = (acc_wide[STAGE_W:ACC_W-1] != {(STAGE_W + 2 - ACC_W) {1'b0}}) &&
        (acc_wide[STAGE_W:ACC_W-1] != {(STAGE_W + 2 - ACC_W) {1'b1}});
      wire [ACC_W-1:0] acc_sat = !acc_over ? acc_wide[ACC_W-1:0] :
        acc_wide[STAGE_W] ? ACC_MIN : ACC_MAX;
      wire [ACC_W:0] acc_signed = {acc_reg[ACC_W-1], acc_reg};
      wire [ACC_W:0] acc_negated = {(ACC_W + 1) {1'b0}} - acc_signed;

      // a lane cleared at the decide edge does not step, because the write of
      // its code 5 or the new set point replaces what the votes measured
      wire stepping = decide && !lane_hold[lane] && !lane_clear[lane] && !fsp_change && !restart;

      assign step_up[lane]   = stepping && !acc_reg[ACC_W-1] && (acc_signed >= threshold);
      assign step_down[lane] = stepping && acc_reg[ACC_W-1] && (acc_negated >= threshold);

      always @(posedge clk) begin
        if (!rst_n || clear_all || fsp_change || lane_clear[lane]) begin
          acc_reg <= {ACC_W{1'b0}};
        end else if (add && !lane_hold[lane] && !meas_discard) begin
          acc_reg <= acc_sat;
        end else if (step_up[lane] || step_down[lane]) begin
          acc_reg <= {ACC_W{1'b0}};
        end
      end

      assign staged[lane*STAGE_W+:STAGE_W] = staged_reg;
    end
  endgenerate

  // summed vote of the measurement, from the staged votes in two registered stages
  reg [NUM_CHANNELS*CHANNEL_SUM_W-1:0] channel_sum;
  reg [NUM_CHANNELS*CHANNEL_SUM_W-1:0] channel_sum_reg;
  reg [SUM_W-1:0] sum;
  reg [SUM_W-1:0] sum_reg;
  reg [SUM_W-1:0] sum_size_reg;
  integer c;
  integer m;

  always @(*) begin
    channel_sum = {(NUM_CHANNELS * CHANNEL_SUM_W) {1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      for (m = 0; m < CH_LANES; m = m + 1) begin
        channel_sum[c*CHANNEL_SUM_W+:CHANNEL_SUM_W] =
          channel_sum[c*CHANNEL_SUM_W+:CHANNEL_SUM_W] + {{(CHANNEL_SUM_W - STAGE_W) {
            staged[(c*CH_LANES+m)*STAGE_W+STAGE_W-1]
          }}, staged[(c*CH_LANES+m)*STAGE_W+:STAGE_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_sum_reg <= {(NUM_CHANNELS * CHANNEL_SUM_W) {1'b0}};
    end else begin
      channel_sum_reg <= channel_sum;
    end
  end

  always @(*) begin
    sum = {SUM_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      sum = sum + {{(SUM_W - CHANNEL_SUM_W) {
        channel_sum_reg[c*CHANNEL_SUM_W+CHANNEL_SUM_W-1]
      }}, channel_sum_reg[c*CHANNEL_SUM_W+:CHANNEL_SUM_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_reg <= {SUM_W{1'b0}};
      sum_size_reg <= {SUM_W{1'b0}};
    end else begin
      sum_reg <= sum;
      if (add) begin
        sum_size_reg <= sum_reg[SUM_W-1] ? (~sum_reg + 1'b1) : sum_reg;
      end
    end
  end

  // free lanes against held lanes of the enabled channels, taken at the last seq_done
  wire [NUM_LANES-1:0] lane_enabled;
  reg [NUM_LANES-1:0] free_reg;
  reg [NUM_LANES-1:0] counted_reg;
  reg [BALANCE_W-1:0] balance;
  reg few_free_reg;
  integer n;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_enabled
      assign lane_enabled[lane] = cfg_ch_en[lane/CH_LANES];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= {NUM_LANES{1'b0}};
      counted_reg <= {NUM_LANES{1'b0}};
    end else if (last_done) begin
      counted_reg <= lane_enabled;
      free_reg <= lane_enabled & ~lane_hold;
    end
  end

  always @(*) begin
    balance = {BALANCE_W{1'b0}};
    for (n = 0; n < NUM_LANES; n = n + 1) begin
      balance = balance + (free_reg[n] ? {{(BALANCE_W - 1) {1'b0}}, 1'b1} :
        counted_reg[n] ? {BALANCE_W{1'b1}} : {BALANCE_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      few_free_reg <= 1'b0;
    end else begin
      few_free_reg <= balance[BALANCE_W-1];
    end
  end

  // interval exponent
  reg [EXP_W-1:0] interval_reg;
  reg [EXP_W-1:0] exp_used_reg;
  reg [7:0] quiet_reg;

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

  assign interval_exp = clamp_exp(interval_reg, cfg_vref_int_min, cfg_vref_int_max);

  wire [EXP_W-1:0] exp_down = (exp_used_reg == {EXP_W{1'b0}}) ? {EXP_W{1'b0}} : exp_used_reg - 1'b1;
  wire [EXP_W-1:0] exp_up = (exp_used_reg == {EXP_W{1'b1}}) ? {EXP_W{1'b1}} : exp_used_reg + 1'b1;
  wire [7:0] quiet_inc = (quiet_reg == 8'hff) ? 8'hff : quiet_reg + 1'b1;
  wire sum_high = (sum_size_reg > cfg_vref_high_mark);
  wire quiet_full = (quiet_inc >= cfg_vref_quiet);

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg <= {EXP_W{1'b0}};
      exp_used_reg <= {EXP_W{1'b0}};
      quiet_reg <= 8'd0;
    end else if (clear_all) begin
      // the next enable starts again from the shortest interval
      interval_reg <= {EXP_W{1'b0}};
      quiet_reg <= 8'd0;
    end else begin
      if (add) begin
        exp_used_reg <= interval_exp;
      end
      if (decide && !few_free_reg) begin
        if (sum_high) begin
          interval_reg <= clamp_exp(exp_down, cfg_vref_int_min, cfg_vref_int_max);
          quiet_reg <= 8'd0;
        end else if (quiet_full) begin
          interval_reg <= clamp_exp(exp_up, cfg_vref_int_min, cfg_vref_int_max);
          quiet_reg <= 8'd0;
        end else begin
          quiet_reg <= quiet_inc;
        end
      end
    end
  end

  // pending steps, one delta per lane, less those of cleared lanes
  reg [NUM_LANES-1:0] pend_up_reg;
  reg [NUM_LANES-1:0] pend_down_reg;
  reg [`FMP_FSP_W-1:0] pend_fsp_reg;
  reg [POINTER_W-1:0] pointer_reg;
  reg [`FMP_FSP_W-1:0] delta_fsp_reg;

  wire [NUM_LANES-1:0] pend_keep = ~lane_clear & {NUM_LANES{!fsp_change}};
  wire pointer_pend = pend_lane_reg[pointer_reg] && pend_keep[pointer_reg];
  wire slot_free = !delta_valid_reg || delta_ready;
  wire send = pointer_pend && slot_free && cfg_vref_en;
  wire [POINTER_W-1:0] pointer_last = LAST_LANE[POINTER_W-1:0];
  wire [`FMP_DELTA_W-1:0] pointer_delta = pend_up_reg[pointer_reg] ? STEP_UP : STEP_DOWN;
  wire [`FMP_DELTA_VEC_W-1:0] pointer_step =
    {{(`FMP_DELTA_VEC_W - `FMP_DELTA_W) {1'b0}}, pointer_delta} << STEP_LSB;

  always @(posedge clk) begin
    if (!rst_n || clear_all) begin
      pend_up_reg   <= {NUM_LANES{1'b0}};
      pend_down_reg <= {NUM_LANES{1'b0}};
      pend_lane_reg <= {NUM_LANES{1'b0}};
      pend_load_reg <= 1'b0;
      pointer_reg   <= {POINTER_W{1'b0}};
    end else begin
      pend_load_reg <= decide;
      if (decide) begin
        pend_up_reg   <= step_up;
        pend_down_reg <= step_down;
      end
      if (pend_load_reg) begin
        pend_lane_reg <= (pend_up_reg | pend_down_reg) & pend_keep;
      end else begin
        pend_lane_reg <= pend_lane_reg & pend_keep &
          ~({{(NUM_LANES - 1) {1'b0}}, send} << pointer_reg);
      end
      if (send || !pointer_pend) begin
        pointer_reg <= (pointer_reg == pointer_last) ? {POINTER_W{1'b0}} : pointer_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      pend_fsp_reg <= fsp_reg;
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
      delta_lane_reg <= {{(`FMP_LANE_W - POINTER_W) {1'b0}}, pointer_reg};
      delta_fsp_reg  <= pend_fsp_reg;
      delta_step_reg <= pointer_step;
    end
  end

  assign delta_valid = delta_valid_reg;
  assign delta_fsp   = delta_fsp_reg;
  assign delta_lane  = delta_lane_reg;
  assign delta_group = `FMP_GROUP_BYTE;
  assign delta_step  = delta_step_reg;

  // clock request. Holds and clears are kept on the always-on side, so only
  // work in progress and unsent steps keep the clock.
  reg  busy_reg;
  wire draining = (state_reg != STATE_IDLE) || delta_valid_reg || pend_load_reg || pend_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= draining;
    end
  end

  assign busy = busy_reg;
  assign drain_busy = busy_reg;

endmodule
