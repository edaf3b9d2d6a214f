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
    input wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,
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

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, cfg_ca_track_en, cfg_ca_drift, cfg_ca_max_exp, cfg_ca_span, cfg_ca_step,
      cfg_retrain_backoff, cfg_retrain_strikes, cfg_retrain_age_max, cfg_tphymstr_window,
      cfg_slot_len, cfg_ch_en, commit_done, req_set, arm_set, cur_fsp, pace_count, filt_toggle,
      filt_fsp, filt_ch, filt_rank, filt_taps, filt_load, word_set_valid, word_set_apb,
      word_set_fsp, word_set_lane, word_set_group, train_busy, train_start_held, train_clean,
      clk, rst_n};
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_pulse = fw_start;
  assign start_program = fw_program;
  assign start_lanes = fw_lanes;
  assign start_relative = 1'b0;
  assign retrain_active = 1'b0;
  assign fw_held = 1'b0;
  assign due = {`FMP_MAX_CHANNELS{1'b0}};
  assign disarmed = {`FMP_MAX_CHANNELS{1'b0}};
  assign strikes = {(`FMP_MAX_CHANNELS * `FMP_STRIKE_W) {1'b0}};
  assign busy = 1'b0;
  assign nofit = 1'b0;
  assign err_retrain = 1'b0;
  assign err_retrain_late = 1'b0;
  assign err_config = 1'b0;

endmodule
