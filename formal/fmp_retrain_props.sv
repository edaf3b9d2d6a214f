`include "fmp_defs.vh"

module fmp_retrain_props (
  input logic clk,
  input logic rst_n,
  input logic cfg_ca_track_en,
  input logic [7:0] cfg_ca_drift,
  input logic [4:0] cfg_ca_max_exp,
  input logic [7:0] cfg_ca_span,
  input logic [3:0] cfg_ca_step,
  input logic [`FMP_BACKOFF_W-1:0] cfg_retrain_backoff,
  input logic [`FMP_STRIKE_W-1:0] cfg_retrain_strikes,
  input logic [`FMP_RETRAIN_AGE_W-1:0] cfg_retrain_age_max,
  input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_window,
  input logic [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,
  input logic [1:0] cfg_ch_en,
  input logic commit_done,
  input logic [3:0] req_set,
  input logic [3:0] arm_set,
  input logic [`FMP_FSP_W-1:0] cur_fsp,
  input logic [`FMP_PACE_W-1:0] pace_count,
  input logic filt_toggle,
  input logic [`FMP_FSP_W-1:0] filt_fsp,
  input logic [`FMP_CH_W-1:0] filt_ch,
  input logic [`FMP_RANK_W-1:0] filt_rank,
  input logic [`FMP_OSC_TAPS_W-1:0] filt_taps,
  input logic filt_load,
  input logic word_set_valid,
  input logic word_set_apb,
  input logic [`FMP_FSP_W-1:0] word_set_fsp,
  input logic [`FMP_LANE_W-1:0] word_set_lane,
  input logic [`FMP_GROUP_SEL_W-1:0] word_set_group,
  input logic fw_start,
  input logic [`FMP_TRAIN_PROG_W-1:0] fw_program,
  input logic [`FMP_MAX_LANES-1:0] fw_lanes,
  input logic seq_done,
  input logic train_clean
);

  // two channels of one rank and one set point keep the state small; the scheduler does not
  // depend on the sizes
  logic start_pulse;
  logic [`FMP_TRAIN_PROG_W-1:0] start_program;
  logic [`FMP_MAX_LANES-1:0] start_lanes;
  logic start_relative;
  logic retrain_active;
  logic fw_held;
  logic [3:0] due;
  logic [3:0] disarmed;
  logic [15:0] strikes;
  logic busy;
  logic nofit;
  logic err_retrain;
  logic err_retrain_late;
  logic err_config;
  logic train_busy;

  fmp_retrain #(
    .NUM_CHANNELS(2),
    .NUM_RANKS(1),
    .NUM_FSP(1),
    .NUM_LANES(4)
  ) u_retrain (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ca_track_en(cfg_ca_track_en),
    .cfg_ca_drift(cfg_ca_drift),
    .cfg_ca_max_exp(cfg_ca_max_exp),
    .cfg_ca_span(cfg_ca_span),
    .cfg_ca_step(cfg_ca_step),
    .cfg_retrain_backoff(cfg_retrain_backoff),
    .cfg_retrain_strikes(cfg_retrain_strikes),
    .cfg_retrain_age_max(cfg_retrain_age_max),
    .cfg_tphymstr_window(cfg_tphymstr_window),
    .cfg_slot_len(cfg_slot_len),
    .cfg_ch_en(cfg_ch_en),
    .commit_done(commit_done),
    .req_set(req_set),
    .arm_set(arm_set),
    .cur_fsp(cur_fsp),
    .pace_count(pace_count),
    .filt_toggle(filt_toggle),
    .filt_fsp(filt_fsp),
    .filt_ch(filt_ch),
    .filt_rank(filt_rank),
    .filt_taps(filt_taps),
    .filt_load(filt_load),
    .word_set_valid(word_set_valid),
    .word_set_apb(word_set_apb),
    .word_set_fsp(word_set_fsp),
    .word_set_lane(word_set_lane),
    .word_set_group(word_set_group),
    .fw_start(fw_start),
    .fw_program(fw_program),
    .fw_lanes(fw_lanes),
    .train_busy(train_busy),
    .train_start_held(1'b0),
    .train_clean(train_clean),
    .start_pulse(start_pulse),
    .start_program(start_program),
    .start_lanes(start_lanes),
    .start_relative(start_relative),
    .retrain_active(retrain_active),
    .fw_held(fw_held),
    .due(due),
    .disarmed(disarmed),
    .strikes(strikes),
    .busy(busy),
    .nofit(nofit),
    .err_retrain(err_retrain),
    .err_retrain_late(err_retrain_late),
    .err_config(err_config)
  );

  // reset first, one set point
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (cur_fsp == '0);
  end

  // sequencer: takes a start when idle, is busy from the next cycle and ends when seq_done
  logic busy_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (!busy_q) busy_q <= start_pulse;
    else busy_q <= !seq_done;
  end

  assign train_busy = busy_q;

  // a firmware START behind a retrain, its program and lanes, and the end it waits for
  logic busy_prev_q = 1'b0;
  logic pend_q = 1'b0;
  logic expect_q = 1'b0;
  logic [`FMP_TRAIN_PROG_W-1:0] program_q;
  logic [`FMP_MAX_LANES-1:0] lanes_q;
  logic [`FMP_TRAIN_PROG_W-1:0] expect_program_q;
  logic [`FMP_MAX_LANES-1:0] expect_lanes_q;

  wire program_end = busy_prev_q && !busy_q;
  logic ever_on_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) ever_on_q <= 1'b0;
    else if (cfg_ca_track_en) ever_on_q <= 1'b1;
  end
  wire hold_now = fw_start && retrain_active && !pend_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_prev_q <= 1'b0;
      pend_q <= 1'b0;
      expect_q <= 1'b0;
    end else begin
      busy_prev_q <= busy_q;
      expect_q <= (pend_q || hold_now) && program_end;
      if (program_end) pend_q <= 1'b0;
      else if (hold_now) pend_q <= 1'b1;
    end
    if (hold_now) begin
      program_q <= fw_program;
      lanes_q <= fw_lanes;
    end
    expect_program_q <= pend_q ? program_q : fw_program;
    expect_lanes_q <= pend_q ? lanes_q : fw_lanes;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // one program at a time: while a program runs only an ignored firmware START passes
      if (start_pulse && busy_q) begin
        assert (fw_start && !retrain_active && !start_relative);
      end
      // a retrain presents program 5 with the relative sweep
      if (start_pulse && start_relative) begin
        assert (start_program == `FMP_TRAIN_CA);
      end
      // a held START is kept until the retrain ends and presented in the next cycle
      if (pend_q) begin
        assert (fw_held);
      end
      if (expect_q) begin
        assert (start_pulse && !start_relative && start_program == expect_program_q &&
                start_lanes == expect_lanes_q);
      end
      // with tracking never on, the firmware START passes in its own cycle
      if (!ever_on_q && !cfg_ca_track_en) begin
        assert (start_pulse == fw_start && start_program == fw_program && start_lanes == fw_lanes);
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (start_pulse && start_relative);
      cover (expect_q);
      cover (err_retrain);
    end
  end

endmodule
