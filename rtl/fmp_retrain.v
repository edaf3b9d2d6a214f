`include "fmp_defs.vh"

module fmp_retrain #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // active configuration
    input wire cfg_ca_track_en,
    input wire [7:0] cfg_ca_drift,
    input wire [4:0] cfg_ca_max_exp,
    input wire [7:0] cfg_ca_span,
    input wire [3:0] cfg_ca_step,
    input wire [`FMP_BACKOFF_W-1:0] cfg_retrain_backoff,
    input wire [`FMP_STRIKE_W-1:0] cfg_retrain_strikes,
    input wire [`FMP_RETRAIN_AGE_W-1:0] cfg_retrain_age_max,
    input wire [`FMP_TIMER_W-1:0] cfg_tphymstr_window,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the CA slots count
    input wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire commit_done,

    // firmware requests and re-arms
    input wire [`FMP_MAX_CHANNELS-1:0] req_set,
    input wire [`FMP_MAX_CHANNELS-1:0] arm_set,

    input wire [ `FMP_FSP_W-1:0] cur_fsp,
    input wire [`FMP_PACE_W-1:0] pace_count,

    // oscillator filter events, from the tracker's gated clock
    input wire filt_toggle,
    input wire [`FMP_FSP_W-1:0] filt_fsp,
    input wire [`FMP_CH_W-1:0] filt_ch,
    input wire [`FMP_RANK_W-1:0] filt_rank,
    input wire [`FMP_OSC_TAPS_W-1:0] filt_taps,
    input wire filt_load,

    // code word writes
    input wire word_set_valid,
    input wire word_set_apb,
    input wire [`FMP_FSP_W-1:0] word_set_fsp,
    input wire [`FMP_LANE_W-1:0] word_set_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] word_set_group,

    // firmware start
    input wire fw_start,
    input wire [`FMP_TRAIN_PROG_W-1:0] fw_program,
    input wire [`FMP_MAX_LANES-1:0] fw_lanes,

    // sequencer
    input wire train_busy,
    input wire train_start_held,
    input wire train_clean,

    // start path
    output wire start_pulse,
    output wire [`FMP_TRAIN_PROG_W-1:0] start_program,
    output wire [`FMP_MAX_LANES-1:0] start_lanes,
    output wire start_relative,
    output wire retrain_active,
    output wire fw_held,

    // status and errors
    output wire [`FMP_MAX_CHANNELS-1:0] due,
    output wire [`FMP_MAX_CHANNELS-1:0] disarmed,
    output wire [`FMP_MAX_CHANNELS*`FMP_STRIKE_W-1:0] strikes,
    output wire busy,
    output wire nofit,
    output wire err_retrain,
    output wire err_retrain_late,
    output wire err_config
);

  localparam LANES_PER_CH = NUM_LANES / NUM_CHANNELS;
  localparam NUM_ENTRIES = NUM_FSP * NUM_CHANNELS;
  localparam TAPS_W = `FMP_OSC_TAPS_W;
  localparam DRIFT_W = `FMP_CA_DRIFT_W;
  localparam STRIKE_W = `FMP_STRIKE_W;
  localparam AGE_W = `FMP_RETRAIN_AGE_W;
  localparam LEN_W = `FMP_SEQ_LEN_W;
  localparam [31:0] CHANNELS_WIDE = NUM_CHANNELS;
  localparam [31:0] FSP_WIDE = NUM_FSP;
  localparam [31:0] LANES_PER_CH_WIDE = LANES_PER_CH;
  localparam [`FMP_LANE_W-1:0] CA_LANE_MASK = LANES_PER_CH_WIDE[`FMP_LANE_W-1:0] - 1'b1;
  localparam signed [DRIFT_W:0] DRIFT_TOP = (1 << (DRIFT_W - 1)) - 1;
  localparam signed [DRIFT_W:0] DRIFT_BOTTOM = -(1 << (DRIFT_W - 1));

  // cost of the largest retrain
  localparam COST_W = 30;
  localparam POINTS_W = 9;
  localparam [COST_W-1:0] COST_CHANNELS = NUM_CHANNELS;
  localparam [COST_W-1:0] COST_RANKS = NUM_RANKS;

  wire running = train_busy | train_start_held;

  // channels taking part through a lane set
  function [`FMP_MAX_CHANNELS-1:0] lanes_channels;
    input [`FMP_MAX_LANES-1:0] lanes;
    input [NUM_CHANNELS-1:0] enabled;
    integer c;
    begin
      lanes_channels = {`FMP_MAX_CHANNELS{1'b0}};
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        lanes_channels[c] = enabled[c] && (|lanes[c*LANES_PER_CH+:LANES_PER_CH]);
      end
    end
  endfunction

  // every lane of a channel set
  function [`FMP_MAX_LANES-1:0] channels_lanes;
    input [`FMP_MAX_CHANNELS-1:0] channels;
    integer c;
    begin
      channels_lanes = {`FMP_MAX_LANES{1'b0}};
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        channels_lanes[c*LANES_PER_CH+:LANES_PER_CH] = {LANES_PER_CH{channels[c]}};
      end
    end
  endfunction

  // filter events, seen once per toggle on this clock
  reg toggle_seen_reg;
  reg event_valid_reg;
  reg [`FMP_FSP_W-1:0] event_fsp_reg;
  reg [`FMP_CH_W-1:0] event_ch_reg;
  reg [TAPS_W-1:0] event_taps_reg;
  reg event_load_reg;

  wire event_seen = (filt_toggle != toggle_seen_reg) && (filt_rank == {`FMP_RANK_W{1'b0}}) &&
      ({30'd0, filt_ch} < CHANNELS_WIDE) && ({30'd0, filt_fsp} < FSP_WIDE);

  always @(posedge clk) begin
    if (!rst_n) begin
      toggle_seen_reg <= 1'b0;
      event_valid_reg <= 1'b0;
    end else begin
      toggle_seen_reg <= filt_toggle;
      event_valid_reg <= event_seen;
    end
  end

  always @(posedge clk) begin
    if (event_seen) begin
      event_fsp_reg  <= filt_fsp;
      event_ch_reg   <= filt_ch;
      event_taps_reg <= filt_taps;
      event_load_reg <= filt_load;
    end
  end

  // APB writes of a CA word
  reg apb_valid_reg;
  reg [`FMP_FSP_W-1:0] apb_fsp_reg;
  reg [`FMP_LANE_W-1:0] apb_lane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_valid_reg <= 1'b0;
    end else begin
      apb_valid_reg <= word_set_valid && word_set_apb && (word_set_group == `FMP_GROUP_CA) &&
          ((word_set_lane & CA_LANE_MASK) == {`FMP_LANE_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    apb_fsp_reg  <= word_set_fsp;
    apb_lane_reg <= word_set_lane;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`FMP_LANE_W-1:0] apb_channel = apb_lane_reg / LANES_PER_CH_WIDE[`FMP_LANE_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // periodic trigger
  reg [`FMP_PACE_W-1:0] period_mask_reg;
  reg period_on_reg;
  reg tick_reg;
  reg [`FMP_PACE_W-1:0] period_mask_next;
  integer b;

  always @(*) begin
    for (b = 0; b < `FMP_PACE_W; b = b + 1) begin
      period_mask_next[b] = (b < cfg_ca_max_exp);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      period_mask_reg <= {`FMP_PACE_W{1'b0}};
      period_on_reg <= 1'b0;
      tick_reg <= 1'b0;
    end else begin
      period_mask_reg <= period_mask_next;
      period_on_reg <= (cfg_ca_max_exp != 5'd0);
      tick_reg <= period_on_reg && ((pace_count & period_mask_reg) == {`FMP_PACE_W{1'b0}});
    end
  end

  // scheduler state
  reg prog_reg;
  reg rose_reg;
  reg prog_ca_reg;
  reg [`FMP_FSP_W-1:0] prog_fsp_reg;
  reg [`FMP_MAX_CHANNELS-1:0] prog_channels_reg;
  reg present_reg;
  reg present_retrain_reg;
  reg issue_reg;
  reg [`FMP_TRAIN_PROG_W-1:0] present_program_reg;
  reg [`FMP_MAX_LANES-1:0] present_lanes_reg;
  reg held_reg;
  reg [`FMP_TRAIN_PROG_W-1:0] held_program_reg;
  reg [`FMP_MAX_LANES-1:0] held_lanes_reg;
  reg [`FMP_BACKOFF_W-1:0] backoff_reg;
  reg [`FMP_MAX_CHANNELS*STRIKE_W-1:0] strikes_reg;
  reg [`FMP_MAX_CHANNELS-1:0] disarmed_reg;
  reg err_retrain_reg;
  reg nofit_reg;
  reg check_busy_reg;

  wire program_end = prog_reg && rose_reg && !running;
  wire retrain_end = program_end && present_retrain_reg;
  wire clean_end = program_end && train_clean && (present_retrain_reg || prog_ca_reg);
  wire failed_end = retrain_end && !train_clean;

  // A START during a retrain is held, and one during a firmware program is ignored as before.
  // A START in the end cycle of a presented program is presented again after it, because the
  // sequencer would have taken it in that cycle.
  wire hold_now = fw_start && present_reg && present_retrain_reg && !held_reg;
  wire relay = program_end && present_reg && (held_reg || fw_start);
  wire pass_new = fw_start && !present_reg && !running && (!prog_reg || program_end);

  // per set point and channel: reference, drift and due
  reg [NUM_ENTRIES-1:0] has_ref_reg;
  reg [NUM_ENTRIES-1:0] retake_reg;
  reg [NUM_ENTRIES-1:0] far_reg;
  reg [NUM_ENTRIES-1:0] due_reg;
  reg [NUM_ENTRIES*TAPS_W-1:0] last_reg;
  reg [NUM_ENTRIES*DRIFT_W-1:0] drift_reg;

  wire [`FMP_MAX_CHANNELS-1:0] ch_en_wide = {
    {(`FMP_MAX_CHANNELS - NUM_CHANNELS) {1'b0}}, cfg_ch_en
  };

  genvar e;
  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_entry
      localparam [31:0] ENTRY_FSP = e / NUM_CHANNELS;
      localparam [31:0] ENTRY_CH = e % NUM_CHANNELS;
      localparam [`FMP_FSP_W-1:0] FSP_ID = ENTRY_FSP[`FMP_FSP_W-1:0];
      localparam [`FMP_CH_W-1:0] CH_ID = ENTRY_CH[`FMP_CH_W-1:0];

      wire current = (cur_fsp == FSP_ID);
      wire enabled = cfg_ch_en[ENTRY_CH];
      wire hit = event_valid_reg && (event_fsp_reg == FSP_ID) && (event_ch_reg == CH_ID);
      wire apb_hit = apb_valid_reg && (apb_fsp_reg == FSP_ID) &&
          (apb_channel[`FMP_CH_W-1:0] == CH_ID);
      wire cleaned = clean_end && (prog_fsp_reg == FSP_ID) && prog_channels_reg[ENTRY_CH];
      wire retake_mark = cleaned || apb_hit;

      wire [TAPS_W-1:0] last = last_reg[e*TAPS_W+:TAPS_W];
      wire signed [DRIFT_W-1:0] drift = drift_reg[e*DRIFT_W+:DRIFT_W];
      wire signed [DRIFT_W:0] moved = $signed({2'b00, event_taps_reg}) - $signed({2'b00, last});
      wire signed [DRIFT_W:0] sum = $signed({drift[DRIFT_W-1], drift}) + moved;
      wire [DRIFT_W-1:0] sum_held = (sum > DRIFT_TOP) ? DRIFT_TOP[DRIFT_W-1:0] :
          (sum < DRIFT_BOTTOM) ? DRIFT_BOTTOM[DRIFT_W-1:0] : sum[DRIFT_W-1:0];
      wire [DRIFT_W-1:0] drift_size = drift[DRIFT_W-1] ? (~drift + 1'b1) : drift;

      wire no_ref = !has_ref_reg[e] && !retake_reg[e];
      wire tracking = has_ref_reg[e] && !retake_reg[e];
      wire due_set = no_ref || (tracking && far_reg[e]) || (current && (tick_reg || req_set[ENTRY_CH]));

      always @(posedge clk) begin
        if (!rst_n) begin
          has_ref_reg[e] <= 1'b0;
          retake_reg[e] <= 1'b0;
          far_reg[e] <= 1'b0;
          due_reg[e] <= 1'b0;
        end else begin
          if (retake_mark) begin
            retake_reg[e] <= 1'b1;
          end else if (hit && retake_reg[e]) begin
            retake_reg[e]  <= 1'b0;
            has_ref_reg[e] <= 1'b1;
          end

          far_reg[e] <= tracking && (drift_size >= {{(DRIFT_W - 8) {1'b0}}, cfg_ca_drift});
          due_reg[e] <= cfg_ca_track_en && enabled && !cleaned && (due_reg[e] || due_set);
        end
      end

      // the first event after a retake sets the reference, and a load keeps the drift so far
      always @(posedge clk) begin
        if (retake_mark) begin
          drift_reg[e*DRIFT_W+:DRIFT_W] <= {DRIFT_W{1'b0}};
        end else if (hit && retake_reg[e]) begin
          drift_reg[e*DRIFT_W+:DRIFT_W] <= {DRIFT_W{1'b0}};
          last_reg[e*TAPS_W+:TAPS_W] <= event_taps_reg;
        end else if (hit && has_ref_reg[e]) begin
          if (!event_load_reg) begin
            drift_reg[e*DRIFT_W+:DRIFT_W] <= sum_held;
          end
          last_reg[e*TAPS_W+:TAPS_W] <= event_taps_reg;
        end
      end
    end
  endgenerate

  // due channels of the current set point
  reg [`FMP_MAX_CHANNELS-1:0] due_current;
  integer c;
  integer f;

  always @(*) begin
    due_current = {`FMP_MAX_CHANNELS{1'b0}};
    for (f = 0; f < NUM_FSP; f = f + 1) begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        due_current[c] = due_current[c] | (due_reg[f*NUM_CHANNELS+c] && (cur_fsp == f[`FMP_FSP_W-1:0]));
      end
    end
  end

  wire [`FMP_MAX_CHANNELS-1:0] start_set = due_current & ~disarmed_reg & ch_en_wide;
  wire backoff_done = (backoff_reg == {`FMP_BACKOFF_W{1'b0}});
  wire retrain_go = cfg_ca_track_en && !nofit_reg && !check_busy_reg && backoff_done &&
      !prog_reg && !present_reg && !held_reg && !running && !fw_start && (|start_set);

  // start path
  always @(posedge clk) begin
    if (!rst_n) begin
      prog_reg <= 1'b0;
      rose_reg <= 1'b0;
      present_reg <= 1'b0;
      present_retrain_reg <= 1'b0;
      issue_reg <= 1'b0;
      held_reg <= 1'b0;
    end else begin
      issue_reg <= relay || retrain_go;

      if (relay || retrain_go || pass_new) begin
        prog_reg <= 1'b1;
        rose_reg <= 1'b0;
      end else if (program_end) begin
        prog_reg <= 1'b0;
        rose_reg <= 1'b0;
      end else if (prog_reg && running) begin
        rose_reg <= 1'b1;
      end

      if (relay || retrain_go) begin
        present_reg <= 1'b1;
        present_retrain_reg <= retrain_go;
      end else if (program_end) begin
        present_reg <= 1'b0;
        present_retrain_reg <= 1'b0;
      end

      if (relay) begin
        held_reg <= 1'b0;
      end else if (hold_now) begin
        held_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_now) begin
      held_program_reg <= fw_program;
      held_lanes_reg   <= fw_lanes;
    end

    if (relay) begin
      present_program_reg <= held_reg ? held_program_reg : fw_program;
      present_lanes_reg   <= held_reg ? held_lanes_reg : fw_lanes;
    end else if (retrain_go) begin
      present_program_reg <= `FMP_TRAIN_CA;
      present_lanes_reg   <= channels_lanes(start_set);
    end

    if (relay) begin
      prog_ca_reg <= (held_reg ? held_program_reg : fw_program) == `FMP_TRAIN_CA;
      prog_channels_reg <= lanes_channels(held_reg ? held_lanes_reg : fw_lanes, cfg_ch_en);
      prog_fsp_reg <= cur_fsp;
    end else if (retrain_go) begin
      prog_ca_reg <= 1'b1;
      prog_channels_reg <= start_set;
      prog_fsp_reg <= cur_fsp;
    end else if (pass_new) begin
      prog_ca_reg <= (fw_program == `FMP_TRAIN_CA);
      prog_channels_reg <= lanes_channels(fw_lanes, cfg_ch_en);
      prog_fsp_reg <= cur_fsp;
    end
  end

  assign start_pulse = present_reg ? issue_reg : fw_start;
  assign start_program = present_reg ? present_program_reg : fw_program;
  assign start_lanes = present_reg ? present_lanes_reg : fw_lanes;
  assign start_relative = present_retrain_reg;
  assign retrain_active = present_retrain_reg;
  assign fw_held = held_reg || (issue_reg && !present_retrain_reg);

  // strikes, disarm and backoff
  reg [`FMP_MAX_CHANNELS*STRIKE_W-1:0] strikes_next;
  reg [`FMP_MAX_CHANNELS-1:0] disarm_now;
  reg [STRIKE_W-1:0] strike_count;

  always @(*) begin
    strikes_next = strikes_reg;
    disarm_now   = {`FMP_MAX_CHANNELS{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      strike_count = strikes_reg[c*STRIKE_W+:STRIKE_W];
      if (retrain_end && prog_channels_reg[c]) begin
        if (train_clean) begin
          strike_count = {STRIKE_W{1'b0}};
        end else if (strike_count != {STRIKE_W{1'b1}}) begin
          strike_count = strike_count + 1'b1;
        end
        disarm_now[c] = !train_clean && !disarmed_reg[c] && (strike_count >= cfg_retrain_strikes);
      end
      if (arm_set[c]) begin
        strike_count  = {STRIKE_W{1'b0}};
        disarm_now[c] = 1'b0;
      end
      strikes_next[c*STRIKE_W+:STRIKE_W] = strike_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      strikes_reg <= {(`FMP_MAX_CHANNELS * STRIKE_W) {1'b0}};
      disarmed_reg <= {`FMP_MAX_CHANNELS{1'b0}};
      err_retrain_reg <= 1'b0;
      backoff_reg <= {`FMP_BACKOFF_W{1'b0}};
    end else begin
      strikes_reg <= strikes_next;
      disarmed_reg <= (disarmed_reg | disarm_now) & ~arm_set;
      err_retrain_reg <= |disarm_now;
      if (failed_end) begin
        backoff_reg <= cfg_retrain_backoff;
      end else if (!backoff_done) begin
        backoff_reg <= backoff_reg - 1'b1;
      end
    end
  end

  // request age from the first due channel of the current set point
  reg [AGE_W-1:0] age_reg;
  reg late_reg;
  reg err_late_reg;
  wire waiting = |due_current;
  wire late_now = waiting && !late_reg && (age_reg >= cfg_retrain_age_max);

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= {AGE_W{1'b0}};
      late_reg <= 1'b0;
      err_late_reg <= 1'b0;
    end else begin
      err_late_reg <= late_now;
      if (!waiting) begin
        age_reg  <= {AGE_W{1'b0}};
        late_reg <= 1'b0;
      end else begin
        if (age_reg != {AGE_W{1'b1}}) begin
          age_reg <= age_reg + 1'b1;
        end
        if (late_now) begin
          late_reg <= 1'b1;
        end
      end
    end
  end

  // Commit-time cost check: R*S10 + 2*D*(C + R*S11 + 8) + C + 8 + R*S12 against the window,
  // with D = 2*SPAN/STEP + 1, one divide and one multiply step per cycle. A zero step never
  // ends a sweep, so it does not fit.
  localparam CHECK_IDLE = 2'd0;
  localparam CHECK_DIVIDE = 2'd1;
  localparam CHECK_MULTIPLY = 2'd2;
  localparam CHECK_SUM = 2'd3;

  reg [1:0] check_state_reg;
  reg [3:0] check_count_reg;
  reg [POINTS_W-1:0] dividend_reg;
  reg [3:0] divisor_reg;
  reg [3:0] remainder_reg;
  reg [POINTS_W-1:0] points_reg;
  reg [COST_W-1:0] term_reg;
  reg [COST_W-1:0] product_reg;
  reg [COST_W-1:0] base_reg;
  reg [`FMP_TIMER_W-1:0] window_reg;
  reg step_zero_reg;
  reg err_config_reg;
  reg track_en_prev_reg;

  // the check also runs when tracking is turned on, and reports only while it is on, so that a
  // block with tracking off never flags a setting it does not use
  wire check_start = commit_done | (cfg_ca_track_en & ~track_en_prev_reg);

  wire [LEN_W-1:0] len_enter = cfg_slot_len[`FMP_SLOT_CA_ENTER*LEN_W+:LEN_W];
  wire [LEN_W-1:0] len_pattern = cfg_slot_len[`FMP_SLOT_CA_PATTERN*LEN_W+:LEN_W];
  wire [LEN_W-1:0] len_exit = cfg_slot_len[`FMP_SLOT_CA_EXIT*LEN_W+:LEN_W];
  wire [COST_W-1:0] ranks_pattern = ({{(COST_W - LEN_W) {1'b0}}, len_pattern} + 30'd3) * COST_RANKS;
  wire [COST_W-1:0] ranks_enter = ({{(COST_W - LEN_W) {1'b0}}, len_enter} + 30'd3) * COST_RANKS;
  wire [COST_W-1:0] ranks_exit = ({{(COST_W - LEN_W) {1'b0}}, len_exit} + 30'd3) * COST_RANKS;

  wire [4:0] remainder_shift = {remainder_reg, dividend_reg[POINTS_W-1]};
  wire divide_fits = (remainder_shift >= {1'b0, divisor_reg});
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] remainder_difference = remainder_shift - {1'b0, divisor_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COST_W-1:0] cost = {product_reg[COST_W-2:0], 1'b0} + base_reg;
  wire check_last = (check_count_reg == 4'd0);
  wire cost_over = step_zero_reg || (cost > {{(COST_W - `FMP_TIMER_W) {1'b0}}, window_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      check_state_reg <= CHECK_IDLE;
      check_busy_reg <= 1'b0;
      nofit_reg <= 1'b0;
      err_config_reg <= 1'b0;
      track_en_prev_reg <= 1'b0;
    end else begin
      err_config_reg <= 1'b0;
      track_en_prev_reg <= cfg_ca_track_en;
      if (check_start) begin
        check_state_reg <= CHECK_DIVIDE;
        check_busy_reg  <= 1'b1;
      end else begin
        case (check_state_reg)
          CHECK_DIVIDE: begin
            if (check_last) begin
              check_state_reg <= CHECK_MULTIPLY;
            end
          end
          CHECK_MULTIPLY: begin
            if (check_last) begin
              check_state_reg <= CHECK_SUM;
            end
          end
          CHECK_SUM: begin
            check_state_reg <= CHECK_IDLE;
            check_busy_reg <= 1'b0;
            nofit_reg <= cost_over;
            err_config_reg <= cost_over & cfg_ca_track_en;
          end
          default: begin
            check_busy_reg <= 1'b0;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (check_start) begin
      check_count_reg <= POINTS_W[3:0] - 4'd1;
      dividend_reg <= {cfg_ca_span, 1'b0};
      divisor_reg <= cfg_ca_step;
      remainder_reg <= 4'd0;
      points_reg <= {POINTS_W{1'b0}};
      step_zero_reg <= (cfg_ca_step == 4'd0);
      window_reg <= cfg_tphymstr_window;
      term_reg <= ranks_pattern + COST_CHANNELS + 30'd8;
      base_reg <= ranks_enter + ranks_exit + COST_CHANNELS + 30'd8;
      product_reg <= {COST_W{1'b0}};
    end else begin
      case (check_state_reg)
        CHECK_DIVIDE: begin
          check_count_reg <= check_last ? POINTS_W[3:0] - 4'd1 : check_count_reg - 4'd1;
          dividend_reg <= {dividend_reg[POINTS_W-2:0], 1'b0};
          remainder_reg <= divide_fits ? remainder_difference[3:0] : remainder_shift[3:0];
          // the last step adds the point at offset zero
          points_reg <= {points_reg[POINTS_W-2:0], divide_fits} + {{(POINTS_W - 1) {1'b0}}, check_last};
        end
        CHECK_MULTIPLY: begin
          check_count_reg <= check_count_reg - 4'd1;
          points_reg <= {1'b0, points_reg[POINTS_W-1:1]};
          if (points_reg[0]) begin
            product_reg <= product_reg + term_reg;
          end
          term_reg <= {term_reg[COST_W-2:0], 1'b0};
        end
        default: begin
        end
      endcase
    end
  end

  assign due = due_current;
  assign disarmed = disarmed_reg;
  assign strikes = strikes_reg;
  assign busy = present_retrain_reg;
  assign nofit = nofit_reg;
  assign err_retrain = err_retrain_reg;
  assign err_retrain_late = err_late_reg;
  assign err_config = err_config_reg;

endmodule
