`include "fmp_defs.vh"

module fmp_rdc_tracker #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_rdc_en,
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [7:0] cfg_rdc_threshold,
    input wire [7:0] cfg_rdc_quiet,
    input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min,
    input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max,
    input wire [15:0] cfg_rdc_high_mark,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire fsp_change,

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
    // center samples are not part of the vote
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_early,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_late,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected,

    output wire delta_valid,
    input wire delta_ready,
    output wire [`FMP_FSP_W-1:0] delta_fsp,
    output wire [`FMP_LANE_W-1:0] delta_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] delta_group,
    output wire [`FMP_DELTA_VEC_W-1:0] delta_step,

    input wire delta_resp_valid,
    input wire [`FMP_SRC_W-1:0] delta_resp_source,
    input wire [`FMP_LANE_W-1:0] delta_resp_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] delta_resp_group,
    input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask,
    input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat,
    input wire delta_resp_stale,

    input wire [NUM_LANES-1:0] lane_served
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam NUM_BITS = NUM_LANES * CODES;
  localparam CH_BITS = `FMP_BYTES_PER_CH * CODES;
  localparam CH_LANE_BITS = NUM_RANKS * CH_BITS;
  localparam VOTE_W = `FMP_VOTE_W;
  localparam SUM_W = `FMP_VOTE_SUM_W;
  localparam INC_W = 4;
  localparam CHANNEL_SUM_W = 10;
  localparam CAPTURE_SUM_W = 12;
  localparam EXP_W = `FMP_INTERVAL_EXP_W;
  localparam POINTER_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam BALANCE_W = 5;
  localparam BALANCE_SUM_W = BALANCE_W + POINTER_W;
  localparam [BALANCE_W-1:0] LANE_BITS = CODES;
  localparam [31:0] LAST_LANE = NUM_LANES - 1;

  localparam [VOTE_W-1:0] VOTE_MAX = {1'b0, {(VOTE_W - 1) {1'b1}}};
  localparam [VOTE_W-1:0] VOTE_MIN = {1'b1, {(VOTE_W - 1) {1'b0}}};
  localparam [SUM_W-1:0] SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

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

  // the last return reaches the summed vote five edges after seq_done
  // (errors, beat counts, increments, byte and channel sums)
  localparam DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 3'd4;
  localparam [DRAIN_W-1:0] SETTLE_CYCLES = 3'd2;

  localparam [`FMP_DELTA_W-1:0] STEP_UP = 4'b0001;
  localparam [`FMP_DELTA_W-1:0] STEP_DOWN = 4'b1111;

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
  reg delta_valid_reg;
  reg [`FMP_LANE_W-1:0] delta_lane_reg;
  reg [`FMP_DELTA_VEC_W-1:0] delta_step_reg;

  wire pend_any = |pend_lane_reg;
  wire clear_all = (state_reg == STATE_IDLE) & ~cfg_rdc_en & ~delta_valid_reg;

  wire discard = (state_reg == STATE_DRAIN) && (count_reg == {DRAIN_W{1'b0}}) &&
    ((outcome_reg != OUTCOME_COMMIT) || !cfg_rdc_en || moved_reg);
  wire add = (state_reg == STATE_ADD);
  wire decide = (state_reg == STATE_DECIDE);
  wire accept = (state_reg == STATE_REQ) | (state_reg == STATE_WAIT);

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
          if (cfg_rdc_en) begin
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
          meas_served_next = (outcome_reg != OUTCOME_REFUSED) && cfg_rdc_en;
        end else if (!pend_any) begin
          state_next = STATE_ADD;
        end
      end

      STATE_ADD: begin
        state_next = STATE_DECIDE;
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

  // a measurement open when the set point changes is discarded
  always @(posedge clk) begin
    if (!rst_n) begin
      moved_reg <= 1'b0;
    end else begin
      moved_reg <= (state_reg != STATE_IDLE) & (moved_reg | fsp_change);
    end
  end

  assign seq_req_valid = seq_req_valid_reg;
  assign seq_req_slot = `FMP_SLOT_RDC_READ;
  assign seq_req_rank = rank_reg;
  assign seq_req_operand = {`FMP_OPERAND_W{1'b0}};
  assign meas_end = meas_end_reg;
  assign meas_served = meas_served_reg;

  // per-channel sample pipelines
  wire [NUM_BITS-1:0] hold;
  wire [NUM_BITS-1:0] unanswered;
  wire [NUM_CHANNELS-1:0] inc_valid;
  wire [NUM_CHANNELS-1:0] inc_rank;
  wire [NUM_CHANNELS*CH_BITS*INC_W-1:0] inc;
  wire [NUM_CHANNELS*CHANNEL_SUM_W-1:0] channel_sum;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      fmp_rdc_sample #(
          .NUM_RANKS(NUM_RANKS)
      ) u_sample (
          .clk(clk),
          .rst_n(rst_n),
          .accept(accept & cfg_ch_en[channel]),
          .ret_valid(ret_valid[channel]),
          .ret_req(ret_req[channel*`FMP_REQ_W+:`FMP_REQ_W]),
          .ret_rank(ret_rank[channel]),
          .ret_early(ret_early[channel*`FMP_RD_W+:`FMP_RD_W]),
          .ret_late(ret_late[channel*`FMP_RD_W+:`FMP_RD_W]),
          .ret_expected(ret_expected[channel*`FMP_RD_W+:`FMP_RD_W]),
          .hold(hold[channel*CH_LANE_BITS+:CH_LANE_BITS]),
          .inc_valid(inc_valid[channel]),
          .inc_rank(inc_rank[channel]),
          .inc(inc[channel*CH_BITS*INC_W+:CH_BITS*INC_W]),
          .channel_sum(channel_sum[channel*CHANNEL_SUM_W+:CHANNEL_SUM_W])
      );
    end
  endgenerate

  // summed vote of the measurement
  reg [CAPTURE_SUM_W-1:0] capture_sum;
  reg [SUM_W-1:0] meas_sum_reg;
  reg [SUM_W-1:0] sum_size_reg;
  integer c;

  always @(*) begin
    capture_sum = {CAPTURE_SUM_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      capture_sum = capture_sum + {{(CAPTURE_SUM_W - CHANNEL_SUM_W) {
        channel_sum[c*CHANNEL_SUM_W+CHANNEL_SUM_W-1]
      }}, channel_sum[c*CHANNEL_SUM_W+:CHANNEL_SUM_W]};
    end
  end

  wire [SUM_W:0] meas_sum_wide = {meas_sum_reg[SUM_W-1], meas_sum_reg} +
    {{(SUM_W + 1 - CAPTURE_SUM_W) {capture_sum[CAPTURE_SUM_W-1]}}, capture_sum};
  wire sum_over = (meas_sum_wide[SUM_W] != meas_sum_wide[SUM_W-1]);
  wire [SUM_W-1:0] meas_sum_sat = !sum_over ? meas_sum_wide[SUM_W-1:0] :
    meas_sum_wide[SUM_W] ? SUM_MIN : SUM_MAX;

  always @(posedge clk) begin
    if (!rst_n || discard || add || clear_all || meas_discard || fsp_change) begin
      meas_sum_reg <= {SUM_W{1'b0}};
    end else begin
      meas_sum_reg <= meas_sum_sat;
    end
  end

  // the size of the most negative sum still fits unsigned
  always @(posedge clk) begin
    if (!rst_n) begin
      sum_size_reg <= {SUM_W{1'b0}};
    end else if (add) begin
      sum_size_reg <= meas_sum_reg[SUM_W-1] ? (~meas_sum_reg + 1'b1) : meas_sum_reg;
    end
  end

  // free bits against held bits of the enabled channels, per lane and then
  // summed; a negative balance means that fewer than half were free
  wire [NUM_LANES*BALANCE_W-1:0] lane_balance;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_balance
      localparam BALANCE_CHANNEL = lane_index / (NUM_RANKS * `FMP_BYTES_PER_CH);

      reg [BALANCE_W-1:0] free_count;
      reg [BALANCE_W-1:0] balance_reg;
      integer f;

      always @(*) begin
        free_count = {BALANCE_W{1'b0}};
        for (f = 0; f < CODES; f = f + 1) begin
          free_count = free_count + {{(BALANCE_W - 1) {1'b0}}, ~hold[lane_index*CODES+f]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          balance_reg <= {BALANCE_W{1'b0}};
        end else begin
          balance_reg <= cfg_ch_en[BALANCE_CHANNEL] ?
            ({free_count[BALANCE_W-2:0], 1'b0} - LANE_BITS) : {BALANCE_W{1'b0}};
        end
      end

      assign lane_balance[lane_index*BALANCE_W+:BALANCE_W] = balance_reg;
    end
  endgenerate

  reg [BALANCE_SUM_W-1:0] balance_sum;
  reg [BALANCE_SUM_W-1:0] balance_sum_reg;
  reg few_free_reg;
  integer n;

  always @(*) begin
    balance_sum = {BALANCE_SUM_W{1'b0}};
    for (n = 0; n < NUM_LANES; n = n + 1) begin
      balance_sum = balance_sum + {{(BALANCE_SUM_W - BALANCE_W) {
        lane_balance[n*BALANCE_W+BALANCE_W-1]
      }}, lane_balance[n*BALANCE_W+:BALANCE_W]};
    end
  end

  // the balance of the holds in the cycle of the last seq_done reaches the
  // sum register two edges later, in the second drain cycle
  wire balance_taken = (state_reg == STATE_DRAIN) && (count_reg == DRAIN_CYCLES - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      balance_sum_reg <= {BALANCE_SUM_W{1'b0}};
      few_free_reg <= 1'b0;
    end else begin
      balance_sum_reg <= balance_sum;
      if (balance_taken) begin
        few_free_reg <= balance_sum_reg[BALANCE_SUM_W-1];
      end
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

  assign interval_exp = clamp_exp(interval_reg, cfg_rdc_int_min, cfg_rdc_int_max);

  wire [EXP_W-1:0] exp_down = (exp_used_reg == {EXP_W{1'b0}}) ? {EXP_W{1'b0}} : exp_used_reg - 1'b1;
  wire [EXP_W-1:0] exp_up = (exp_used_reg == {EXP_W{1'b1}}) ? {EXP_W{1'b1}} : exp_used_reg + 1'b1;
  wire [7:0] quiet_inc = (quiet_reg == 8'hff) ? 8'hff : quiet_reg + 1'b1;
  wire sum_high = (sum_size_reg > cfg_rdc_high_mark);
  wire quiet_full = (quiet_inc >= cfg_rdc_quiet);

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg <= {EXP_W{1'b0}};
      exp_used_reg <= {EXP_W{1'b0}};
      quiet_reg <= 8'd0;
    end else if (clear_all) begin
      // tracking off: the next enable starts again from the shortest interval
      interval_reg <= {EXP_W{1'b0}};
      quiet_reg <= 8'd0;
    end else begin
      if (add) begin
        exp_used_reg <= interval_exp;
      end
      // a measurement with fewer than half the bits free leaves the interval
      if (decide && !few_free_reg) begin
        if (sum_high) begin
          interval_reg <= clamp_exp(exp_down, cfg_rdc_int_min, cfg_rdc_int_max);
          quiet_reg <= 8'd0;
        end else if (quiet_full) begin
          interval_reg <= clamp_exp(exp_up, cfg_rdc_int_min, cfg_rdc_int_max);
          quiet_reg <= 8'd0;
        end else begin
          quiet_reg <= quiet_inc;
        end
      end
    end
  end

  // response decode
  wire resp_own = delta_resp_valid && (delta_resp_source == `FMP_SRC_RDC) &&
    (delta_resp_group == `FMP_GROUP_RD);

  // threshold of zero acts as one, so a zero vote never steps
  wire [VOTE_W:0] threshold = (cfg_rdc_threshold == 8'd0) ? {{(VOTE_W) {1'b0}}, 1'b1} :
    {1'b0, cfg_rdc_threshold};

  // per-bit staged increment, vote and hold
  wire [NUM_BITS-1:0] step_up;
  wire [NUM_BITS-1:0] step_down;

  genvar lane;
  genvar code;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam LANE_CHANNEL = lane / (NUM_RANKS * `FMP_BYTES_PER_CH);
      localparam LANE_RANK = ((lane / `FMP_BYTES_PER_CH) % NUM_RANKS) != 0;
      localparam [`FMP_LANE_W-1:0] LANE_ID = lane;
      localparam LANE_BYTE = lane % `FMP_BYTES_PER_CH;

      wire lane_capture = inc_valid[LANE_CHANNEL] &&
        ((NUM_RANKS == 1) || (inc_rank[LANE_CHANNEL] == LANE_RANK));
      wire lane_resp = resp_own && (delta_resp_lane == LANE_ID);
      wire lane_taken = delta_valid_reg && delta_ready && (delta_lane_reg == LANE_ID);

      for (code = 0; code < CODES; code = code + 1) begin : g_code
        localparam BIT = lane * CODES + code;
        localparam INC_LSB = (LANE_CHANNEL * CH_BITS + LANE_BYTE * CODES + code) * INC_W;

        reg [VOTE_W-1:0] staged_reg;
        reg [VOTE_W-1:0] vote_reg;
        reg hold_reg;
        reg sent_reg;
        reg landed_reg;

        // staged increment, saturating
        wire [INC_W-1:0] bit_inc = inc[INC_LSB+:INC_W];
        wire [VOTE_W:0] staged_wide = {staged_reg[VOTE_W-1], staged_reg} +
          {{(VOTE_W + 1 - INC_W) {bit_inc[INC_W-1]}}, bit_inc};
        wire [VOTE_W-1:0] staged_sat =
          (staged_wide[VOTE_W] == staged_wide[VOTE_W-1]) ? staged_wide[VOTE_W-1:0] :
          staged_wide[VOTE_W] ? VOTE_MIN : VOTE_MAX;

        always @(posedge clk) begin
          if (!rst_n || discard || add || clear_all || meas_discard || fsp_change) begin
            staged_reg <= {VOTE_W{1'b0}};
          end else if (lane_capture) begin
            staged_reg <= staged_sat;
          end
        end

        // vote, saturating
        wire [VOTE_W:0] vote_wide = {vote_reg[VOTE_W-1], vote_reg} +
          {staged_reg[VOTE_W-1], staged_reg};
        wire [VOTE_W-1:0] vote_sat =
          (vote_wide[VOTE_W] == vote_wide[VOTE_W-1]) ? vote_wide[VOTE_W-1:0] :
          vote_wide[VOTE_W] ? VOTE_MIN : VOTE_MAX;
        wire [VOTE_W:0] vote_signed = {vote_reg[VOTE_W-1], vote_reg};
        wire [VOTE_W:0] vote_negated = {VOTE_W + 1{1'b0}} - vote_signed;

        assign step_up[BIT] = decide && !hold_reg && !vote_reg[VOTE_W-1] &&
          (vote_signed >= threshold);
        assign step_down[BIT] = decide && !hold_reg && vote_reg[VOTE_W-1] &&
          (vote_negated >= threshold);

        // hold until the step is landed and served, or refused; a response
        // counts only once the delta carrying the step has been accepted,
        // so a late response to an older delta cannot end the hold early
        wire resp_hit = lane_resp && delta_resp_mask[code] && sent_reg;
        wire hold_end = hold_reg &&
          ((landed_reg && lane_served[lane]) ||
           (resp_hit && (delta_resp_stale || delta_resp_sat[code])));

        // a discard keeps, of the holds, only those still waiting for their
        // response, whose delta may yet land in the new set point
        wire hold_dropped = meas_discard && hold_reg && (!sent_reg || landed_reg);

        always @(posedge clk) begin
          if (!rst_n || clear_all || hold_dropped) begin
            vote_reg   <= {VOTE_W{1'b0}};
            hold_reg   <= 1'b0;
            sent_reg   <= 1'b0;
            landed_reg <= 1'b0;
          end else begin
            if (fsp_change) begin
              vote_reg <= {VOTE_W{1'b0}};
            end else if (add && !hold_reg) begin
              vote_reg <= vote_sat;
            end else if (step_up[BIT] || step_down[BIT] || hold_end) begin
              vote_reg <= {VOTE_W{1'b0}};
            end

            if (step_up[BIT] || step_down[BIT]) begin
              hold_reg <= 1'b1;
            end else if (hold_end) begin
              hold_reg <= 1'b0;
            end

            if (hold_end || !hold_reg) begin
              sent_reg <= 1'b0;
            end else if (lane_taken && delta_step_reg[code*`FMP_DELTA_W]) begin
              sent_reg <= 1'b1;
            end

            if (hold_end || !hold_reg) begin
              landed_reg <= 1'b0;
            end else if (resp_hit) begin
              landed_reg <= 1'b1;
            end
          end
        end

        assign hold[BIT] = hold_reg;
        assign unanswered[BIT] = hold_reg & sent_reg & ~landed_reg;
      end
    end
  endgenerate

  // hold summary per lane, for busy
  reg [NUM_LANES-1:0] lane_hold_reg;
  integer l;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_hold_reg <= {NUM_LANES{1'b0}};
    end else begin
      for (l = 0; l < NUM_LANES; l = l + 1) begin
        lane_hold_reg[l] <= |hold[l*CODES+:CODES];
      end
    end
  end

  // pending steps, one delta per lane
  reg [NUM_BITS-1:0] pend_up_reg;
  reg [NUM_BITS-1:0] pend_down_reg;
  reg pend_load_reg;
  reg [`FMP_FSP_W-1:0] pend_fsp_reg;
  reg [POINTER_W-1:0] pointer_reg;
  reg [`FMP_FSP_W-1:0] delta_fsp_reg;

  wire [CODES-1:0] pointer_up = pend_up_reg[pointer_reg*CODES+:CODES];
  wire [CODES-1:0] pointer_down = pend_down_reg[pointer_reg*CODES+:CODES];
  wire pointer_pend = pend_lane_reg[pointer_reg];
  wire slot_free = !delta_valid_reg || delta_ready;
  wire send = pointer_pend && slot_free && cfg_rdc_en;
  wire [POINTER_W-1:0] pointer_last = LAST_LANE[POINTER_W-1:0];

  reg [`FMP_DELTA_VEC_W-1:0] pointer_step;
  integer k;

  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      pointer_step[k*`FMP_DELTA_W+:`FMP_DELTA_W] = pointer_up[k] ? STEP_UP :
        pointer_down[k] ? STEP_DOWN : {`FMP_DELTA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear_all) begin
      pend_up_reg   <= {NUM_BITS{1'b0}};
      pend_down_reg <= {NUM_BITS{1'b0}};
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
        for (l = 0; l < NUM_LANES; l = l + 1) begin
          pend_lane_reg[l] <= |(pend_up_reg[l*CODES+:CODES] | pend_down_reg[l*CODES+:CODES]);
        end
      end else if (send) begin
        pend_lane_reg[pointer_reg] <= 1'b0;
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
  assign delta_group = `FMP_GROUP_RD;
  assign delta_step  = delta_step_reg;

  // clock request, and the part of it that low power waits for: work in
  // progress and every delta until its response has come. The unanswered
  // bits are not registered first, so drain busy has no gap behind the
  // accepted delta.
  reg busy_reg;
  reg drain_busy_reg;
  wire draining = (state_reg != STATE_IDLE) || delta_valid_reg || pend_load_reg || pend_any ||
    (|unanswered);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      drain_busy_reg <= 1'b0;
    end else begin
      busy_reg <= draining || (|lane_hold_reg);
      drain_busy_reg <= draining;
    end
  end

  assign busy = busy_reg;
  assign drain_busy = drain_busy_reg;

endmodule
