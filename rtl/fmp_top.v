`include "fmp_defs.vh"

module fmp_top #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP
) (
    input wire clk,
    input wire rst_n,
    input wire test_enable,

    // apb3
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [15:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,

    // dfi update and phy master
    output wire dfi_phyupd_req,
    output wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type,
    input wire dfi_phyupd_ack,
    input wire dfi_ctrlupd_req,
    output wire dfi_ctrlupd_ack,
    output wire dfi_phymstr_req,
    input wire dfi_phymstr_ack,

    // dfi low power
    input wire dfi_lp_ctrl_req,
    input wire [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup,
    output wire dfi_lp_ctrl_ack,
    input wire dfi_lp_data_req,
    input wire [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup,
    output wire dfi_lp_data_ack,

    // dfi initialization and frequency change
    input wire dfi_init_start,
    input wire [`FMP_FREQ_W-1:0] dfi_frequency,
    output wire dfi_init_complete,

    // code bus
    output wire m_code_valid,
    output wire [`FMP_CH_W-1:0] m_code_channel,
    output wire [`FMP_RANK_W-1:0] m_code_rank,
    output wire [`FMP_BYTE_W-1:0] m_code_byte,
    output wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
    output wire [`FMP_GROUP_W-1:0] m_code_data,

    // command injection, per channel
    output wire [NUM_CHANNELS-1:0] m_cmd_valid,
    output wire [NUM_CHANNELS*`FMP_CMD_W-1:0] m_cmd_data,
    output wire [NUM_CHANNELS-1:0] m_cmd_vertical,
    output wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
    output wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] m_cmd_wrdata,

    // command monitor, per channel
    input wire [NUM_CHANNELS-1:0] s_mon_valid,
    input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] s_mon_data,

    // read return, per channel
    input wire [NUM_CHANNELS-1:0] s_rd_valid,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_early,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_late
);

  localparam NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam RET_REQ_W = NUM_CHANNELS * `FMP_REQ_W;
  localparam RET_DATA_W = NUM_CHANNELS * `FMP_RD_W;

  // reset
  wire rst_sync_n;

  // active configuration
  wire cfg_init_done;
  wire cfg_rdc_en;
  wire cfg_osc_en;
  wire cfg_vref_en;
  wire [`FMP_MAX_CHANNELS-1:0] cfg_ch_en;
  wire [`FMP_FSP_W-1:0] cfg_boot_fsp;
  wire cfg_phymstr_esc_en;
  wire cfg_refresh_align_en;
  wire [`FMP_TIMER_W-1:0] cfg_tphyupd_resp;
  wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window;
  wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type;
  wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type;
  wire [`FMP_TIMER_W-1:0] cfg_tphymstr_resp;
  wire [`FMP_TIMER_W-1:0] cfg_tphymstr_window;
  wire [`FMP_TIMER_W-1:0] cfg_retry_gap;
  wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_min;
  wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_max;
  wire [`FMP_TIMER_W-1:0] cfg_tlp_resp;
  wire [`FMP_TIMER_W-1:0] cfg_lp_drain;
  wire [`FMP_TIMER_W-1:0] cfg_tinit_start;
  wire [`FMP_TIMER_W-1:0] cfg_tinit_complete;
  wire [16*`FMP_TIMER_W-1:0] cfg_tlp_wakeup;
  wire [`FMP_AGE_W-1:0] cfg_age_soft;
  wire [`FMP_AGE_W-1:0] cfg_age_hard;
  wire [`FMP_AGE_W-1:0] cfg_age_max;
  wire [`FMP_AGE_W-1:0] cfg_meas_age_hard;
  wire [`FMP_READ_LAT_W-1:0] cfg_read_latency;
  wire [`FMP_READ_TOL_W-1:0] cfg_read_tolerance;
  wire [7:0] cfg_rdc_threshold;
  wire [7:0] cfg_rdc_quiet;
  wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min;
  wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max;
  wire [15:0] cfg_rdc_high_mark;
  wire [`FMP_TIMER_W-1:0] cfg_osc_run;
  wire [31:0] cfg_osc_scale;
  wire [15:0] cfg_osc_coef;
  wire [7:0] cfg_osc_hysteresis;
  wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min;
  wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max;
  wire [15:0] cfg_osc_rate_mark;
  wire [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp;
  wire [31:0] cfg_osc_lv_scale;
  wire [15:0] cfg_osc_lv_coef;
  wire [7:0] cfg_osc_lv_hysteresis;
  wire [15:0] cfg_osc_lv_rate_mark;
  wire osc_bank_change;
  wire [`FMP_MAX_FSP-1:0] osc_bank_fsp;
  wire osc_pipe_idle;
  wire [7:0] cfg_vref_threshold;
  wire [7:0] cfg_vref_quiet;
  wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min;
  wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max;
  wire [15:0] cfg_vref_high_mark;
  wire [23:0] cfg_train_range;
  wire [23:0] cfg_train_vref;
  wire [2:0] cfg_train_program;
  wire [`FMP_MAX_LANES-1:0] cfg_train_lanes;
  wire train_start;
  wire cfg_ca_track_en;
  wire [7:0] cfg_ca_drift;
  wire [4:0] cfg_ca_max_exp;
  wire [7:0] cfg_ca_span;
  wire [3:0] cfg_ca_step;
  wire [`FMP_BACKOFF_W-1:0] cfg_retrain_backoff;
  wire [`FMP_STRIKE_W-1:0] cfg_retrain_strikes;
  wire [`FMP_RETRAIN_AGE_W-1:0] cfg_retrain_age_max;
  wire commit_done;
  wire commit_waiting;
  wire [`FMP_MAX_CHANNELS-1:0] retrain_req;
  wire [`FMP_MAX_CHANNELS-1:0] retrain_arm;
  wire [2*`FMP_NUM_FREQ-1:0] cfg_freq_map;
  wire [`FMP_NUM_FREQ-1:0] cfg_freq_valid;
  wire [`FMP_CMD_W-1:0] cfg_refresh_match;
  wire [`FMP_CMD_W-1:0] cfg_refresh_mask;
  wire [`FMP_CMD_W-1:0] cfg_rank_mask;
  wire [`FMP_CMD_W-1:0] cfg_rank0_sel;
  wire [`FMP_CMD_W-1:0] cfg_rank1_sel;
  wire [`FMP_CMD_W-1:0] cfg_operand_mask;
  wire [5:0] cfg_operand_shift;
  wire [`FMP_NUM_SLOTS*`FMP_CMDTAB_ADDR_W-1:0] cfg_slot_start;
  wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len;

  // indirect access
  wire ind_valid;
  wire ind_write;
  wire [`FMP_IND_TARGET_W-1:0] ind_target;
  wire [`FMP_IND_INDEX_W-1:0] ind_index;
  wire [`FMP_IND_DATA_W-1:0] ind_wdata;
  wire [`FMP_CODES_PER_GROUP-1:0] ind_mask;
  wire ind_cmd_done;
  wire [`FMP_IND_DATA_W-1:0] ind_cmd_rdata;
  wire ind_code_done;
  wire [`FMP_IND_DATA_W-1:0] ind_code_rdata;
  wire ind_train_done;
  wire [`FMP_IND_DATA_W-1:0] ind_train_rdata;

  // ownership and windows
  wire [`FMP_OWNER_W-1:0] owner;
  wire phy_last;
  wire safe_point;
  // A commit waits out the cycle of a ctrlupd acknowledge decision, so that
  // the window opens on the settings it was fitted with. Writes of CTRL and
  // the slot lengths wait from the decision until the claim ends, because the
  // trackers read them until their last sequence has been placed.
  wire ctrlupd_deciding;
  wire win_event;
  wire [`FMP_BUDGET_W-1:0] win_budget;
  wire batch_start;
  wire win_close;
  wire apply_busy;
  wire meas_grant;
  wire inj_busy;
  wire refresh_seen;
  wire init_window;
  wire lowpower_active;

  // phyupd engine
  wire upd_start;
  wire [`FMP_PHYUPD_TYPE_W-1:0] upd_type;
  wire mstr_start;
  wire win_release;
  wire upd_busy;
  wire mstr_busy;
  wire upd_ready;
  wire mstr_ready;
  wire phy_win_open;
  wire [`FMP_TIMER_W-1:0] phy_win_remaining;
  wire upd_timeout;
  wire mstr_timeout;
  wire phy_proto_err;
  wire upd_ack_stale;
  wire mstr_ack_stale;

  // ctrlupd, low power and frequency claims
  wire ctrlupd_claim;
  wire ctrlupd_grant;
  wire ctrlupd_win_open;
  wire [`FMP_TIMER_W-1:0] ctrlupd_remaining;
  wire ctrlupd_work;
  wire lp_claim;
  wire lp_grant;
  wire hard_age;
  wire lp_win_open;
  wire lp_win_lost;
  wire fsp_reload;
  wire [NUM_LANES-1:0] rdc_lane_served;
  wire rdc_fsp_change;
  wire osc_word_set_valid;
  wire [`FMP_LANE_W-1:0] osc_word_set_lane;
  wire [`FMP_GROUP_SEL_W-1:0] osc_word_set_group;
  wire seq_train_start;
  wire train_start_held;
  wire [`FMP_TIMER_W-1:0] lp_remaining;
  wire freq_claim;
  wire freq_grant;
  wire [`FMP_FSP_W-1:0] cur_fsp;

  // lanes and ages
  wire [NUM_LANES-1:0] lane_dirty;
  wire [NUM_LANES-1:0] lane_inflight;
  wire [NUM_LANES-1:0] lane_served;
  wire [NUM_LANES-1:0] lane_queued;
  wire [NUM_LANES*`FMP_AGE_W-1:0] lane_age;
  wire [NUM_LANES-1:0] lane_at_max;
  wire latency_err;
  wire [`FMP_AGE_W-1:0] worst_latency;
  wire worst_latency_clear;
  wire [NUM_FSP-1:0] fsp_valid;
  wire [NUM_CHANNELS-1:0] ca_dirty;
  wire [NUM_CHANNELS-1:0] ca_inflight;
  wire [NUM_CHANNELS-1:0] ca_served;
  wire [NUM_CHANNELS-1:0] ca_queued;
  wire ca_write_queued;
  // a dirty CA unit, or a queued write that will make one dirty, refuses low power
  wire ca_lp_hold = (|ca_dirty) | ca_write_queued;
  wire [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age;
  wire [NUM_CHANNELS-1:0] ca_at_max;
  wire [`FMP_MAX_CHANNELS-1:0] ca_dirty_status;
  wire [`FMP_MAX_CHANNELS-1:0] ca_inflight_status;
  wire [`FMP_PACE_W-1:0] pace_count;

  // command/address retraining: start path, drift events and status
  wire start_pulse;
  wire [`FMP_TRAIN_PROG_W-1:0] start_program;
  wire [`FMP_MAX_LANES-1:0] start_lanes;
  wire start_relative;
  wire retrain_active;
  wire retrain_fw_held;
  wire [`FMP_MAX_CHANNELS-1:0] retrain_due;
  wire [`FMP_MAX_CHANNELS-1:0] retrain_disarmed;
  wire [`FMP_MAX_CHANNELS*`FMP_STRIKE_W-1:0] retrain_strikes;
  wire retrain_busy;
  wire retrain_nofit;
  wire err_retrain;
  wire err_retrain_late;
  wire err_config;
  wire train_clean;
  wire filt_toggle;
  wire [`FMP_FSP_W-1:0] filt_fsp;
  wire [`FMP_CH_W-1:0] filt_ch;
  wire [`FMP_RANK_W-1:0] filt_rank;
  wire [`FMP_OSC_TAPS_W-1:0] filt_taps;
  wire filt_load;

  // measurements
  wire rdc_due;
  wire osc_due;
  wire vref_due;
  wire [`FMP_AGE_W-1:0] meas_age;
  wire rdc_meas_go;
  wire rdc_meas_end;
  wire rdc_meas_served;
  wire osc_meas_go;
  wire osc_meas_end;
  wire osc_meas_served;
  wire vref_meas_go;
  wire vref_meas_end;
  wire vref_meas_served;
  wire [`FMP_INTERVAL_EXP_W-1:0] rdc_interval_exp;
  wire [`FMP_INTERVAL_EXP_W-1:0] osc_interval_exp;
  wire [`FMP_INTERVAL_EXP_W-1:0] vref_interval_exp;
  wire rdc_busy;
  wire rdc_clk_en;
  wire rdc_clk;
  wire osc_clk_en;
  wire seq_clk_en;
  wire vref_busy;
  wire vref_drain_busy;
  wire vref_clk_en;
  wire vref_clk;
  wire train_busy;

  // sequence requests, one per requester
  wire [`FMP_NUM_REQ-1:0] seq_req_valid;
  wire [`FMP_NUM_REQ*`FMP_SLOT_W-1:0] seq_req_slot;
  wire [`FMP_NUM_REQ-1:0] seq_req_rank;
  wire [`FMP_NUM_REQ*`FMP_OPERAND_W-1:0] seq_req_operand;
  wire [`FMP_NUM_REQ-1:0] seq_req_ready;
  wire [`FMP_NUM_REQ-1:0] seq_done;
  wire [`FMP_NUM_REQ-1:0] seq_ok;
  wire [`FMP_NUM_REQ-1:0] seq_refused;

  // routed read returns
  wire [NUM_CHANNELS-1:0] ret_valid;
  wire [RET_REQ_W-1:0] ret_req;
  wire [NUM_CHANNELS-1:0] ret_rank;
  wire [NUM_CHANNELS-1:0] ret_vertical;
  wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind;
  wire [NUM_CHANNELS*`FMP_FSP_W-1:0] ret_fsp;
  wire [RET_DATA_W-1:0] ret_center;
  wire [RET_DATA_W-1:0] ret_early;
  wire [RET_DATA_W-1:0] ret_late;
  wire [RET_DATA_W-1:0] ret_expected;
  wire err_rd_return;
  wire err_seq_overrun;

  // deltas
  wire rdc_delta_valid;
  wire rdc_delta_ready;
  wire [`FMP_FSP_W-1:0] rdc_delta_fsp;
  wire [`FMP_LANE_W-1:0] rdc_delta_lane;
  wire [`FMP_GROUP_SEL_W-1:0] rdc_delta_group;
  wire [`FMP_DELTA_VEC_W-1:0] rdc_delta_step;
  wire osc_delta_valid;
  wire osc_delta_ready;
  wire [`FMP_FSP_W-1:0] osc_delta_fsp;
  wire [`FMP_LANE_W-1:0] osc_delta_lane;
  wire [`FMP_GROUP_SEL_W-1:0] osc_delta_group;
  wire [`FMP_DELTA_VEC_W-1:0] osc_delta_step;
  wire vref_delta_valid;
  wire vref_delta_ready;
  wire [`FMP_FSP_W-1:0] vref_delta_fsp;
  wire [`FMP_LANE_W-1:0] vref_delta_lane;
  wire [`FMP_GROUP_SEL_W-1:0] vref_delta_group;
  wire [`FMP_DELTA_VEC_W-1:0] vref_delta_step;
  wire train_wr_valid;
  wire train_wr_ready;
  wire [`FMP_FSP_W-1:0] train_wr_fsp;
  wire [`FMP_LANE_W-1:0] train_wr_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_wr_group;
  wire [`FMP_GROUP_W-1:0] train_wr_data;
  wire delta_resp_valid;
  wire [`FMP_SRC_W-1:0] delta_resp_source;
  wire [`FMP_LANE_W-1:0] delta_resp_lane;
  wire [`FMP_GROUP_SEL_W-1:0] delta_resp_group;
  wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask;
  wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat;
  wire [`FMP_DELTA_VEC_W-1:0] delta_resp_applied;
  wire delta_resp_stale;
  wire delta_resp_cancel;
  wire delta_busy;

  // errors
  wire err_phyupd_timeout;
  wire err_meas_timeout;
  wire [`FMP_ERR_W-1:0] err_set;
  wire err_train_wait;
  wire [`FMP_MAX_LANES-1:0] train_err_set;
  wire [`FMP_MAX_LANES-1:0] lane_dirty_status;
  wire [`FMP_MAX_LANES-1:0] lane_inflight_status;
  wire [`FMP_MAX_FSP-1:0] fsp_valid_status;

  // training sequencer and its code-file ports
  wire train_req;
  wire train_go;
  wire train_end;
  wire train_drain_busy;
  wire train_wake;
  wire train_rd_valid;
  wire [`FMP_LANE_W-1:0] train_rd_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_rd_group;
  wire train_rd_done;
  wire [`FMP_GROUP_W-1:0] train_rd_data;
  wire train_beat_valid;
  wire [`FMP_LANE_W-1:0] train_beat_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_beat_group;
  wire [`FMP_GROUP_W-1:0] train_beat_data;
  wire train_wr_dirty;
  wire err_train;

  // code writes by training and APB, for the oscillator tracker's
  // invalidation and the VREF holds
  wire word_set_valid;
  wire [`FMP_FSP_W-1:0] word_set_fsp;
  wire [`FMP_LANE_W-1:0] word_set_lane;
  wire [`FMP_GROUP_SEL_W-1:0] word_set_group;
  wire [`FMP_CODES_PER_GROUP-1:0] word_set_codes;
  wire word_set_apb;

  // read VREF holds, always on
  wire [NUM_LANES-1:0] vref_lane_hold;
  wire [NUM_LANES-1:0] vref_lane_clear;
  wire vref_fsp_change;
  wire vref_restart;
  wire [`FMP_MAX_LANES-1:0] vref_hold_status;

  // oscillator tracker state seen by the low-power controller and the ctrlupd engine
  wire osc_busy;
  wire osc_meas_blocked;
  wire osc_drain_busy;
  wire [`FMP_TIMER_W-1:0] osc_meas_need;
  wire osc_clk;
  wire seq_clk;
  wire rdc_drain_busy;

  // low-power and frequency-change controller
  wire meas_discard;
  wire fsp_switch_go;
  wire [`FMP_FSP_W-1:0] fsp_switch_fsp;
  wire fsp_switch_busy;
  wire err_lp_protocol;
  wire err_freq_unmapped;
  wire err_fsp_invalid;
  wire err_ctrlupd;

  fmp_reset_sync u_reset_sync (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(rst_sync_n)
  );

  // registers
  fmp_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .safe_point(safe_point & osc_pipe_idle & ~ctrlupd_deciding),
      .write_hold(ctrlupd_deciding | ctrlupd_grant),
      .commit_done(commit_done),
      .commit_waiting(commit_waiting),
      .cfg_ca_track_en(cfg_ca_track_en),
      .cfg_ca_drift(cfg_ca_drift),
      .cfg_ca_max_exp(cfg_ca_max_exp),
      .cfg_ca_span(cfg_ca_span),
      .cfg_ca_step(cfg_ca_step),
      .cfg_retrain_backoff(cfg_retrain_backoff),
      .cfg_retrain_strikes(cfg_retrain_strikes),
      .cfg_retrain_age_max(cfg_retrain_age_max),
      .retrain_req(retrain_req),
      .retrain_arm(retrain_arm),
      .ca_dirty(ca_dirty_status),
      .ca_inflight(ca_inflight_status),
      .retrain_active(retrain_active),
      .retrain_fw_held(retrain_fw_held),
      .retrain_busy(retrain_busy),
      .retrain_nofit(retrain_nofit),
      .retrain_due(retrain_due),
      .retrain_disarmed(retrain_disarmed),
      .retrain_strikes(retrain_strikes),
      .cfg_init_done(cfg_init_done),
      .cfg_rdc_en(cfg_rdc_en),
      .cfg_osc_en(cfg_osc_en),
      .cfg_vref_en(cfg_vref_en),
      .cfg_ch_en(cfg_ch_en),
      .cfg_boot_fsp(cfg_boot_fsp),
      .cfg_phymstr_esc_en(cfg_phymstr_esc_en),
      .cfg_refresh_align_en(cfg_refresh_align_en),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_phyupd_code_type(cfg_phyupd_code_type),
      .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .cfg_tphymstr_window(cfg_tphymstr_window),
      .cfg_retry_gap(cfg_retry_gap),
      .cfg_tctrlupd_min(cfg_tctrlupd_min),
      .cfg_tctrlupd_max(cfg_tctrlupd_max),
      .cfg_tlp_resp(cfg_tlp_resp),
      .cfg_lp_drain(cfg_lp_drain),
      .cfg_tinit_start(cfg_tinit_start),
      .cfg_tinit_complete(cfg_tinit_complete),
      .cfg_tlp_wakeup(cfg_tlp_wakeup),
      .cfg_age_soft(cfg_age_soft),
      .cfg_age_hard(cfg_age_hard),
      .cfg_age_max(cfg_age_max),
      .cfg_meas_age_hard(cfg_meas_age_hard),
      .cfg_read_latency(cfg_read_latency),
      .cfg_read_tolerance(cfg_read_tolerance),
      .cfg_rdc_threshold(cfg_rdc_threshold),
      .cfg_rdc_quiet(cfg_rdc_quiet),
      .cfg_rdc_int_min(cfg_rdc_int_min),
      .cfg_rdc_int_max(cfg_rdc_int_max),
      .cfg_rdc_high_mark(cfg_rdc_high_mark),
      .cfg_osc_run(cfg_osc_run),
      .cfg_osc_scale(cfg_osc_scale),
      .cfg_osc_coef(cfg_osc_coef),
      .cfg_osc_hysteresis(cfg_osc_hysteresis),
      .cfg_osc_int_min(cfg_osc_int_min),
      .cfg_osc_int_max(cfg_osc_int_max),
      .cfg_osc_rate_mark(cfg_osc_rate_mark),
      .cfg_osc_lv_fsp(cfg_osc_lv_fsp),
      .cfg_osc_lv_scale(cfg_osc_lv_scale),
      .cfg_osc_lv_coef(cfg_osc_lv_coef),
      .cfg_osc_lv_hysteresis(cfg_osc_lv_hysteresis),
      .cfg_osc_lv_rate_mark(cfg_osc_lv_rate_mark),
      .osc_bank_change(osc_bank_change),
      .osc_bank_fsp(osc_bank_fsp),
      .cfg_vref_threshold(cfg_vref_threshold),
      .cfg_vref_quiet(cfg_vref_quiet),
      .cfg_vref_int_min(cfg_vref_int_min),
      .cfg_vref_int_max(cfg_vref_int_max),
      .cfg_vref_high_mark(cfg_vref_high_mark),
      .cfg_train_range(cfg_train_range),
      .cfg_train_vref(cfg_train_vref),
      .cfg_train_program(cfg_train_program),
      .cfg_train_lanes(cfg_train_lanes),
      .train_start(train_start),
      .train_start_held(train_start_held),
      .fsp_switch_go(fsp_switch_go),
      .fsp_switch_fsp(fsp_switch_fsp),
      .fsp_switch_busy(fsp_switch_busy),
      .cfg_freq_map(cfg_freq_map),
      .cfg_freq_valid(cfg_freq_valid),
      .cfg_refresh_match(cfg_refresh_match),
      .cfg_refresh_mask(cfg_refresh_mask),
      .cfg_rank_mask(cfg_rank_mask),
      .cfg_rank0_sel(cfg_rank0_sel),
      .cfg_rank1_sel(cfg_rank1_sel),
      .cfg_operand_mask(cfg_operand_mask),
      .cfg_operand_shift(cfg_operand_shift),
      .cfg_slot_start(cfg_slot_start),
      .cfg_slot_len(cfg_slot_len),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_wdata(ind_wdata),
      .ind_mask(ind_mask),
      .ind_cmd_done(ind_cmd_done),
      .ind_cmd_rdata(ind_cmd_rdata),
      .ind_code_done(ind_code_done),
      .ind_code_rdata(ind_code_rdata),
      .ind_train_done(ind_train_done),
      .ind_train_rdata(ind_train_rdata),
      .owner(owner),
      .cur_fsp(cur_fsp),
      .fsp_valid(fsp_valid_status),
      .train_busy(train_busy),
      .inj_busy(inj_busy),
      .rdc_interval(rdc_interval_exp),
      .osc_interval(osc_interval_exp),
      .vref_interval(vref_interval_exp),
      .vref_hold(vref_hold_status),
      .lane_dirty(lane_dirty_status),
      .lane_inflight(lane_inflight_status),
      .worst_latency(worst_latency),
      .worst_latency_clear(worst_latency_clear),
      .win_event(win_event),
      .lowpower_active(lowpower_active),
      .rdc_clk_en(rdc_clk_en),
      .osc_clk_en(osc_clk_en),
      .seq_clk_en(seq_clk_en),
      .vref_clk_en(vref_clk_en),
      .err_set(err_set),
      .sat_valid(delta_resp_valid),
      .sat_lane(delta_resp_lane),
      .sat_group(delta_resp_group),
      .sat_codes(delta_resp_sat),
      .train_err_set(train_err_set)
  );

  // status padding to the register widths
  generate
    if (NUM_LANES < `FMP_MAX_LANES) begin : g_lane_pad
      assign lane_dirty_status = {{(`FMP_MAX_LANES - NUM_LANES) {1'b0}}, lane_dirty};
      assign lane_inflight_status = {{(`FMP_MAX_LANES - NUM_LANES) {1'b0}}, lane_inflight};
      assign vref_hold_status = {{(`FMP_MAX_LANES - NUM_LANES) {1'b0}}, vref_lane_hold};
    end else begin : g_lane_full
      assign lane_dirty_status = lane_dirty;
      assign lane_inflight_status = lane_inflight;
      assign vref_hold_status = vref_lane_hold;
    end
    if (NUM_CHANNELS < `FMP_MAX_CHANNELS) begin : g_channel_pad
      assign ca_dirty_status = {{(`FMP_MAX_CHANNELS - NUM_CHANNELS) {1'b0}}, ca_dirty};
      assign ca_inflight_status = {{(`FMP_MAX_CHANNELS - NUM_CHANNELS) {1'b0}}, ca_inflight};
    end else begin : g_channel_full
      assign ca_dirty_status = ca_dirty;
      assign ca_inflight_status = ca_inflight;
    end
    if (NUM_FSP < `FMP_MAX_FSP) begin : g_fsp_pad
      assign fsp_valid_status = {{(`FMP_MAX_FSP - NUM_FSP) {1'b0}}, fsp_valid};
    end else begin : g_fsp_full
      assign fsp_valid_status = fsp_valid;
    end
  endgenerate

  // error sources
  assign err_set[`FMP_ERR_PHYUPD_TIMEOUT] = err_phyupd_timeout;
  assign err_set[`FMP_ERR_PHYMSTR_TIMEOUT] = mstr_timeout;
  assign err_set[`FMP_ERR_LATENCY] = latency_err;
  assign err_set[`FMP_ERR_SATURATION] = delta_resp_valid & (|delta_resp_sat);
  assign err_set[`FMP_ERR_RD_RETURN] = err_rd_return;
  assign err_set[`FMP_ERR_SEQ_OVERRUN] = err_seq_overrun;
  assign err_set[`FMP_ERR_PROTOCOL] = phy_proto_err;
  assign err_set[`FMP_ERR_FREQ_UNMAPPED] = err_freq_unmapped;
  assign err_set[`FMP_ERR_FSP_INVALID] = err_fsp_invalid;
  assign err_set[`FMP_ERR_MEAS_TIMEOUT] = err_meas_timeout;
  assign err_set[`FMP_ERR_DELTA_STALE] = delta_resp_valid & delta_resp_stale & ~delta_resp_cancel;
  assign err_set[`FMP_ERR_TRAIN] = err_train;
  assign err_set[`FMP_ERR_LP_PROTOCOL] = err_lp_protocol;
  assign err_set[`FMP_ERR_CTRLUPD] = err_ctrlupd;
  assign err_set[`FMP_ERR_TRAIN_WAIT] = err_train_wait;
  assign err_set[`FMP_ERR_RETRAIN] = err_retrain;
  assign err_set[`FMP_ERR_RETRAIN_LATE] = err_retrain_late;
  assign err_set[`FMP_ERR_CONFIG] = err_config;

  // ctrlupd handshake
  wire ctrlupd_release;
  wire ctrlupd_lost;
  wire ctrlupd_req_live;
  wire win_lost;
  wire [`FMP_TIMER_W-1:0] ctrlupd_room;

  fmp_ctrlupd u_ctrlupd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_tctrlupd_min(cfg_tctrlupd_min),
      .cfg_tctrlupd_max(cfg_tctrlupd_max),
      .owner(owner),
      .phy_req(dfi_phyupd_req | dfi_phymstr_req),
      .ctrlupd_grant(ctrlupd_grant),
      .ctrlupd_work(ctrlupd_work),
      .ctrlupd_release(ctrlupd_release),
      .ctrlupd_claim(ctrlupd_claim),
      .ctrlupd_win_open(ctrlupd_win_open),
      .ctrlupd_lost(ctrlupd_lost),
      .ctrlupd_remaining(ctrlupd_remaining),
      .ctrlupd_room(ctrlupd_room),
      .err_ctrlupd(err_ctrlupd),
      .ctrlupd_req_live(ctrlupd_req_live),
      .ctrlupd_deciding(ctrlupd_deciding),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack)
  );

  // low power, frequency change, set point and clock enables
  fmp_lp_freq #(
      .NUM_FSP  (NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_lp_freq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_init_done(cfg_init_done),
      .cfg_boot_fsp(cfg_boot_fsp),
      .cfg_rdc_en(cfg_rdc_en),
      .cfg_osc_en(cfg_osc_en),
      .cfg_vref_en(cfg_vref_en),
      .cfg_tlp_resp(cfg_tlp_resp),
      .cfg_tinit_start(cfg_tinit_start),
      .cfg_tinit_complete(cfg_tinit_complete),
      .cfg_lp_drain(cfg_lp_drain),
      .cfg_tlp_wakeup(cfg_tlp_wakeup),
      .cfg_freq_map(cfg_freq_map),
      .cfg_freq_valid(cfg_freq_valid),
      .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
      .dfi_lp_ctrl_wakeup(dfi_lp_ctrl_wakeup),
      .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
      .dfi_lp_data_req(dfi_lp_data_req),
      .dfi_lp_data_wakeup(dfi_lp_data_wakeup),
      .dfi_lp_data_ack(dfi_lp_data_ack),
      .dfi_init_start(dfi_init_start),
      .dfi_frequency(dfi_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_ctrlupd_req(ctrlupd_req_live),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_phymstr_req(dfi_phymstr_req),
      .dfi_phymstr_ack(dfi_phymstr_ack),
      .phyupd_ack_stale(upd_ack_stale),
      .phymstr_ack_stale(mstr_ack_stale),
      .owner(owner),
      .ctrlupd_claim(ctrlupd_claim),
      .hard_age(hard_age),
      .lp_claim(lp_claim),
      .lp_win_open(lp_win_open),
      .lp_win_lost(lp_win_lost),
      .lp_remaining(lp_remaining),
      .freq_claim(freq_claim),
      .init_window(init_window),
      .lowpower_active(lowpower_active),
      .cur_fsp(cur_fsp),
      .fsp_reload(fsp_reload),
      .fsp_valid(fsp_valid),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_served(lane_served),
      .ca_dirty_any(ca_lp_hold),
      .ca_inflight_any(|ca_inflight),
      .apply_busy(apply_busy),
      .delta_busy(delta_busy),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .word_set_valid(word_set_valid),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .fsp_switch_go(fsp_switch_go),
      .fsp_switch_fsp(fsp_switch_fsp),
      .fsp_switch_busy(fsp_switch_busy),
      .meas_discard(meas_discard),
      .rdc_due(rdc_due),
      .rdc_meas_go(rdc_meas_go),
      .rdc_busy(rdc_busy),
      .rdc_drain_busy(rdc_drain_busy),
      .osc_due(osc_due),
      .osc_meas_go(osc_meas_go),
      .osc_busy(osc_busy),
      .osc_drain_busy(osc_drain_busy),
      .vref_due(vref_due),
      .vref_meas_go(vref_meas_go),
      .vref_busy(vref_busy),
      .vref_drain_busy(vref_drain_busy),
      .train_busy(train_busy),
      .train_wake(train_wake),
      .train_start(start_pulse),
      .train_drain_busy(train_drain_busy),
      .rdc_clk_en(rdc_clk_en),
      .osc_clk_en(osc_clk_en),
      .seq_clk_en(seq_clk_en),
      .vref_clk_en(vref_clk_en),
      .rdc_lane_served(rdc_lane_served),
      .rdc_fsp_change(rdc_fsp_change),
      .osc_word_set_valid(osc_word_set_valid),
      .osc_word_set_lane(osc_word_set_lane),
      .osc_word_set_group(osc_word_set_group),
      .seq_train_start(seq_train_start),
      .train_start_held(train_start_held),
      .err_lp_protocol(err_lp_protocol),
      .err_freq_unmapped(err_freq_unmapped),
      .err_fsp_invalid(err_fsp_invalid)
  );



  // update arbiter
  // a low-power request at the hard age is refused in the same cycle, so it
  // holds off no phyupd, and neither does a ctrlupd request past its release
  // bound
  wire ctrl_request = ctrlupd_req_live | ((dfi_lp_ctrl_req | dfi_lp_data_req) & ~hard_age & ~ca_lp_hold) | dfi_init_start;

  // The due flags lag the enables by one cycle. A cleared enable takes its
  // tracker out of the due point at once, so that a ctrlupd acknowledge
  // decided in that cycle does not count it.
  fmp_upd_arbiter #(
      .NUM_LANES(NUM_LANES),
      .NUM_RANKS(NUM_RANKS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_upd_arbiter (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_age_soft(cfg_age_soft),
      .cfg_age_hard(cfg_age_hard),
      .cfg_meas_age_hard(cfg_meas_age_hard),
      .cfg_phyupd_code_type(cfg_phyupd_code_type),
      .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_retry_gap(cfg_retry_gap),
      .cfg_phymstr_esc_en(cfg_phymstr_esc_en),
      .cfg_refresh_align_en(cfg_refresh_align_en),
      .cfg_rdc_len(cfg_slot_len[`FMP_SLOT_RDC_READ*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W]),
      .cfg_vref_len(cfg_slot_len[`FMP_SLOT_VREF_TRACK*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W]),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_queued(lane_queued),
      .lane_age(lane_age),
      .lane_at_max(lane_at_max),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .commit_waiting(commit_waiting),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_queued(ca_queued),
      .ca_age(ca_age),
      .ca_at_max(ca_at_max),
      .retrain_active(retrain_active),
      .rdc_due(rdc_due & cfg_rdc_en),
      .osc_due(osc_due & cfg_osc_en),
      .vref_due(vref_due & cfg_vref_en),
      .meas_age(meas_age),
      .osc_meas_need(osc_meas_need),
      .refresh_seen(refresh_seen),
      .batch_start(batch_start),
      .win_close(win_close),
      .win_lost(win_lost),
      .win_budget(win_budget),
      .apply_busy(apply_busy),
      .meas_grant(meas_grant),
      .inj_busy(inj_busy),
      .rdc_meas_go(rdc_meas_go),
      .rdc_meas_end(rdc_meas_end),
      .rdc_seq_done(seq_done[`FMP_REQ_RDC]),
      .rdc_seq_ok(seq_ok[`FMP_REQ_RDC]),
      .rdc_seq_refused(seq_refused[`FMP_REQ_RDC]),
      .osc_meas_go(osc_meas_go),
      .osc_meas_end(osc_meas_end),
      .osc_meas_blocked(osc_meas_blocked),
      .vref_meas_go(vref_meas_go),
      .vref_meas_end(vref_meas_end),
      .vref_seq_done(seq_done[`FMP_REQ_VREF]),
      .vref_seq_ok(seq_ok[`FMP_REQ_VREF]),
      .vref_seq_refused(seq_refused[`FMP_REQ_VREF]),
      .train_req(train_req),
      .train_go(train_go),
      .train_end(train_end),
      .upd_start(upd_start),
      .upd_type(upd_type),
      .mstr_start(mstr_start),
      .win_release(win_release),
      .upd_busy(upd_busy),
      .phy_last(phy_last),
      .mstr_busy(mstr_busy),
      .upd_ready(upd_ready),
      .mstr_ready(mstr_ready),
      .phy_win_open(phy_win_open),
      .phy_win_remaining(phy_win_remaining),
      .upd_timeout(upd_timeout),
      .ctrlupd_req(ctrlupd_req_live),
      .ctrlupd_ack(dfi_ctrlupd_ack),
      .ctrlupd_claim(ctrlupd_claim),
      .ctrlupd_grant(ctrlupd_grant),
      .ctrlupd_win_open(ctrlupd_win_open),
      .ctrlupd_lost(ctrlupd_lost),
      .ctrlupd_remaining(ctrlupd_remaining),
      .ctrlupd_room(ctrlupd_room),
      .ctrlupd_work(ctrlupd_work),
      .ctrlupd_release(ctrlupd_release),
      .lp_claim(lp_claim),
      .lp_grant(lp_grant),
      .lp_win_open(lp_win_open),
      .lp_remaining(lp_remaining),
      .freq_claim(freq_claim),
      .freq_grant(freq_grant),
      .init_window(init_window),
      .ctrl_request(ctrl_request),
      .hard_age(hard_age),
      .owner(owner),
      .safe_point(safe_point),
      .win_event(win_event),
      .err_phyupd_timeout(err_phyupd_timeout),
      .err_meas_timeout(err_meas_timeout)
  );

  // phyupd and phymstr handshakes
  wire phy_win_lost;

  // the window lost in this cycle, which cuts the code bus and the command port
  wire window_lost = phy_win_lost | win_lost | lp_win_lost;

  fmp_phyupd u_phyupd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .cfg_tphymstr_window(cfg_tphymstr_window),
      .cfg_retry_gap(cfg_retry_gap),
      .upd_start(upd_start),
      .upd_type(upd_type),
      .mstr_start(mstr_start),
      .win_release(win_release),
      .upd_busy(upd_busy),
      .phy_last(phy_last),
      .mstr_busy(mstr_busy),
      .upd_ready(upd_ready),
      .mstr_ready(mstr_ready),
      .win_open(phy_win_open),
      .win_lost(phy_win_lost),
      .win_remaining(phy_win_remaining),
      .upd_timeout(upd_timeout),
      .mstr_timeout(mstr_timeout),
      .proto_err(phy_proto_err),
      .upd_ack_stale(upd_ack_stale),
      .mstr_ack_stale(mstr_ack_stale),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_type(dfi_phyupd_type),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_phymstr_req(dfi_phymstr_req),
      .dfi_phymstr_ack(dfi_phymstr_ack)
  );

  // ages, measurement due and pacing
  fmp_latency_timers #(
      .NUM_LANES(NUM_LANES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_latency_timers (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_age_max(cfg_age_max),
      .cfg_rdc_en(cfg_rdc_en),
      .cfg_osc_en(cfg_osc_en),
      .cfg_vref_en(cfg_vref_en),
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
      .rdc_interval_exp(rdc_interval_exp),
      .osc_interval_exp(osc_interval_exp),
      .vref_interval_exp(vref_interval_exp),
      .rdc_meas_served(rdc_meas_served),
      .osc_meas_served(osc_meas_served),
      .vref_meas_served(vref_meas_served),
      .rdc_due(rdc_due),
      .osc_due(osc_due),
      .vref_due(vref_due),
      .meas_age(meas_age),
      .pace_count(pace_count)
  );

  // words that a running training program will replace
  wire [`FMP_FSP_W-1:0] guard_fsp;
  wire [`FMP_MAX_LANES-1:0] guard_lanes;
  wire [`FMP_GUARD_W-1:0] guard_groups;

  fmp_train_guard #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_train_guard (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_train_program(start_program),
      .cfg_train_lanes(start_lanes),
      .cur_fsp(cur_fsp),
      .train_start(start_pulse),
      .seq_train_start(seq_train_start),
      .train_start_held(train_start_held),
      .train_busy(train_busy),
      .guard_fsp(guard_fsp),
      .guard_lanes(guard_lanes),
      .guard_groups(guard_groups)
  );

  // code storage and apply stream
  fmp_code_file #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_code_file (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cur_fsp(cur_fsp),
      .fsp_reload(fsp_reload),
      .fsp_valid(fsp_valid),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_wdata(ind_wdata),
      .ind_mask(ind_mask),
      .ind_code_done(ind_code_done),
      .ind_code_rdata(ind_code_rdata),
      .rdc_delta_valid(rdc_delta_valid),
      .rdc_delta_ready(rdc_delta_ready),
      .rdc_delta_fsp(rdc_delta_fsp),
      .rdc_delta_lane(rdc_delta_lane),
      .rdc_delta_group(rdc_delta_group),
      .rdc_delta_step(rdc_delta_step),
      .osc_delta_valid(osc_delta_valid),
      .osc_delta_ready(osc_delta_ready),
      .osc_delta_fsp(osc_delta_fsp),
      .osc_delta_lane(osc_delta_lane),
      .osc_delta_group(osc_delta_group),
      .osc_delta_step(osc_delta_step),
      .vref_delta_valid(vref_delta_valid),
      .vref_delta_ready(vref_delta_ready),
      .vref_delta_fsp(vref_delta_fsp),
      .vref_delta_lane(vref_delta_lane),
      .vref_delta_group(vref_delta_group),
      .vref_delta_step(vref_delta_step),
      .train_wr_valid(train_wr_valid),
      .train_wr_ready(train_wr_ready),
      .train_wr_fsp(train_wr_fsp),
      .train_wr_lane(train_wr_lane),
      .train_wr_group(train_wr_group),
      .train_wr_data(train_wr_data),
      .train_wr_dirty(train_wr_dirty),
      .train_rd_valid(train_rd_valid),
      .train_rd_lane(train_rd_lane),
      .train_rd_group(train_rd_group),
      .train_rd_done(train_rd_done),
      .train_rd_data(train_rd_data),
      .guard_fsp(guard_fsp),
      .guard_lanes(guard_lanes),
      .guard_groups(guard_groups),
      .train_beat_valid(train_beat_valid),
      .train_beat_lane(train_beat_lane),
      .train_beat_group(train_beat_group),
      .train_beat_data(train_beat_data),
      .word_set_valid(word_set_valid),
      .word_set_fsp(word_set_fsp),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .word_set_codes(word_set_codes),
      .word_set_apb(word_set_apb),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .delta_resp_lane(delta_resp_lane),
      .delta_resp_group(delta_resp_group),
      .delta_resp_mask(delta_resp_mask),
      .delta_resp_sat(delta_resp_sat),
      .delta_resp_applied(delta_resp_applied),
      .delta_resp_stale(delta_resp_stale),
      .delta_resp_cancel(delta_resp_cancel),
      .delta_busy(delta_busy),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_served(lane_served),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_served(ca_served),
      .lane_queued(lane_queued),
      .ca_queued(ca_queued),
      .ca_write_queued(ca_write_queued),
      .batch_lanes_only(owner == `FMP_OWNER_LOWPOWER),
      .batch_start(batch_start),
      .win_close(win_close),
      .win_lost(window_lost),
      .win_budget(win_budget),
      .apply_busy(apply_busy),
      .m_code_valid(m_code_valid),
      .m_code_channel(m_code_channel),
      .m_code_rank(m_code_rank),
      .m_code_byte(m_code_byte),
      .m_code_group(m_code_group),
      .m_code_data(m_code_data)
  );

  // command table, playback and read-return routing
  fmp_cmd_inject #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS)
  ) u_cmd_inject (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_slot_start(cfg_slot_start),
      .cfg_slot_len(cfg_slot_len),
      .cfg_rank_mask(cfg_rank_mask),
      .cfg_rank0_sel(cfg_rank0_sel),
      .cfg_rank1_sel(cfg_rank1_sel),
      .cfg_operand_mask(cfg_operand_mask),
      .cfg_operand_shift(cfg_operand_shift),
      .cfg_refresh_match(cfg_refresh_match),
      .cfg_refresh_mask(cfg_refresh_mask),
      .cfg_read_latency(cfg_read_latency),
      .cfg_read_tolerance(cfg_read_tolerance),
      .cur_fsp(cur_fsp),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_wdata(ind_wdata),
      .ind_cmd_done(ind_cmd_done),
      .ind_cmd_rdata(ind_cmd_rdata),
      .meas_grant(meas_grant),
      .win_lost(window_lost),
      .win_budget(win_budget),
      .inj_busy(inj_busy),
      .refresh_seen(refresh_seen),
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
      .ret_vertical(ret_vertical),
      .ret_kind(ret_kind),
      .ret_fsp(ret_fsp),
      .ret_center(ret_center),
      .ret_early(ret_early),
      .ret_late(ret_late),
      .ret_expected(ret_expected),
      .err_rd_return(err_rd_return),
      .err_seq_overrun(err_seq_overrun),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_data(m_cmd_data),
      .m_cmd_vertical(m_cmd_vertical),
      .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
      .m_cmd_wrdata(m_cmd_wrdata),
      .s_mon_valid(s_mon_valid),
      .s_mon_data(s_mon_data),
      .s_rd_valid(s_rd_valid),
      .s_rd_center(s_rd_center),
      .s_rd_early(s_rd_early),
      .s_rd_late(s_rd_late)
  );

  // read-center tracker on its own gated clock
  fmp_clock_gate u_rdc_clock_gate (
      .clk(clk),
      .enable(rdc_clk_en),
      .test_enable(test_enable),
      .gclk(rdc_clk)
  );

  fmp_rdc_tracker #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_rdc_tracker (
      .clk(rdc_clk),
      .rst_n(rst_sync_n),
      .cfg_rdc_en(cfg_rdc_en),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_rdc_threshold(cfg_rdc_threshold),
      .cfg_rdc_quiet(cfg_rdc_quiet),
      .cfg_rdc_int_min(cfg_rdc_int_min),
      .cfg_rdc_int_max(cfg_rdc_int_max),
      .cfg_rdc_high_mark(cfg_rdc_high_mark),
      .cur_fsp(cur_fsp),
      .fsp_change(rdc_fsp_change),
      .meas_go(rdc_meas_go),
      .meas_end(rdc_meas_end),
      .meas_served(rdc_meas_served),
      .interval_exp(rdc_interval_exp),
      .busy(rdc_busy),
      .drain_busy(rdc_drain_busy),
      .meas_discard(meas_discard),
      .seq_req_valid(seq_req_valid[`FMP_REQ_RDC]),
      .seq_req_slot(seq_req_slot[`FMP_REQ_RDC*`FMP_SLOT_W+:`FMP_SLOT_W]),
      .seq_req_rank(seq_req_rank[`FMP_REQ_RDC]),
      .seq_req_operand(seq_req_operand[`FMP_REQ_RDC*`FMP_OPERAND_W+:`FMP_OPERAND_W]),
      .seq_req_ready(seq_req_ready[`FMP_REQ_RDC]),
      .seq_done(seq_done[`FMP_REQ_RDC]),
      .seq_ok(seq_ok[`FMP_REQ_RDC]),
      .seq_refused(seq_refused[`FMP_REQ_RDC]),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_center(ret_center),
      .ret_early(ret_early),
      .ret_late(ret_late),
      .ret_expected(ret_expected),
      .delta_valid(rdc_delta_valid),
      .delta_ready(rdc_delta_ready),
      .delta_fsp(rdc_delta_fsp),
      .delta_lane(rdc_delta_lane),
      .delta_group(rdc_delta_group),
      .delta_step(rdc_delta_step),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .delta_resp_lane(delta_resp_lane),
      .delta_resp_group(delta_resp_group),
      .delta_resp_mask(delta_resp_mask),
      .delta_resp_sat(delta_resp_sat),
      .delta_resp_stale(delta_resp_stale),
      .lane_served(rdc_lane_served)
  );

  fmp_clock_gate u_osc_clock_gate (
      .clk(clk),
      .enable(osc_clk_en),
      .test_enable(test_enable),
      .gclk(osc_clk)
  );

  fmp_osc_tracker #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_osc_tracker (
      .clk(osc_clk),
      .free_clk(clk),
      .rst_n(rst_sync_n),
      .cfg_osc_en(cfg_osc_en),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_osc_run(cfg_osc_run),
      .cfg_osc_scale(cfg_osc_scale),
      .cfg_osc_coef(cfg_osc_coef),
      .cfg_osc_hysteresis(cfg_osc_hysteresis),
      .cfg_osc_int_min(cfg_osc_int_min),
      .cfg_osc_int_max(cfg_osc_int_max),
      .cfg_osc_rate_mark(cfg_osc_rate_mark),
      .cfg_osc_lv_fsp(cfg_osc_lv_fsp),
      .cfg_osc_lv_scale(cfg_osc_lv_scale),
      .cfg_osc_lv_coef(cfg_osc_lv_coef),
      .cfg_osc_lv_hysteresis(cfg_osc_lv_hysteresis),
      .cfg_osc_lv_rate_mark(cfg_osc_lv_rate_mark),
      .bank_change(osc_bank_change),
      .bank_fsp(osc_bank_fsp),
      .pipe_idle(osc_pipe_idle),
      .cfg_start_len(cfg_slot_len[`FMP_SLOT_OSC_START*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W]),
      .cfg_read_len(cfg_slot_len[`FMP_SLOT_OSC_READ*`FMP_SEQ_LEN_W+:`FMP_SEQ_LEN_W]),
      .cur_fsp(cur_fsp),
      .win_budget(win_budget),
      .meas_go(osc_meas_go),
      .meas_end(osc_meas_end),
      .meas_served(osc_meas_served),
      .interval_exp(osc_interval_exp),
      .meas_need(osc_meas_need),
      .busy(osc_busy),
      .meas_blocked(osc_meas_blocked),
      .drain_busy(osc_drain_busy),
      .meas_discard(meas_discard),
      .lowpower_active(lowpower_active),
      .word_set_valid(osc_word_set_valid),
      .word_set_lane(osc_word_set_lane),
      .word_set_group(osc_word_set_group),
      .seq_req_valid(seq_req_valid[`FMP_REQ_OSC]),
      .seq_req_slot(seq_req_slot[`FMP_REQ_OSC*`FMP_SLOT_W+:`FMP_SLOT_W]),
      .seq_req_rank(seq_req_rank[`FMP_REQ_OSC]),
      .seq_req_operand(seq_req_operand[`FMP_REQ_OSC*`FMP_OPERAND_W+:`FMP_OPERAND_W]),
      .seq_req_ready(seq_req_ready[`FMP_REQ_OSC]),
      .seq_done(seq_done[`FMP_REQ_OSC]),
      .seq_ok(seq_ok[`FMP_REQ_OSC]),
      .seq_refused(seq_refused[`FMP_REQ_OSC]),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_center(ret_center),
      .delta_valid(osc_delta_valid),
      .delta_ready(osc_delta_ready),
      .delta_fsp(osc_delta_fsp),
      .delta_lane(osc_delta_lane),
      .delta_group(osc_delta_group),
      .delta_step(osc_delta_step),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .delta_resp_lane(delta_resp_lane),
      .delta_resp_group(delta_resp_group),
      .delta_resp_mask(delta_resp_mask),
      .delta_resp_sat(delta_resp_sat),
      .delta_resp_applied(delta_resp_applied),
      .filt_toggle(filt_toggle),
      .filt_fsp(filt_fsp),
      .filt_ch(filt_ch),
      .filt_rank(filt_rank),
      .filt_taps(filt_taps),
      .filt_load(filt_load)
  );

  // read VREF tracker on its own gated clock, with its holds always on
  fmp_vref_hold #(
      .NUM_LANES(NUM_LANES)
  ) u_vref_hold (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_vref_en(cfg_vref_en),
      .cur_fsp(cur_fsp),
      .vref_clk_en(vref_clk_en),
      .step_valid(vref_delta_valid & vref_delta_ready),
      .step_lane(vref_delta_lane),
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
      .lane_hold(vref_lane_hold),
      .lane_clear(vref_lane_clear),
      .fsp_change(vref_fsp_change),
      .restart(vref_restart)
  );

  fmp_clock_gate u_vref_clock_gate (
      .clk(clk),
      .enable(vref_clk_en),
      .test_enable(test_enable),
      .gclk(vref_clk)
  );

  fmp_vref_tracker #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_vref_tracker (
      .clk(vref_clk),
      .rst_n(rst_sync_n),
      .cfg_vref_en(cfg_vref_en),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_vref_threshold(cfg_vref_threshold),
      .cfg_vref_quiet(cfg_vref_quiet),
      .cfg_vref_int_min(cfg_vref_int_min),
      .cfg_vref_int_max(cfg_vref_int_max),
      .cfg_vref_high_mark(cfg_vref_high_mark),
      .cur_fsp(cur_fsp),
      .fsp_change(vref_fsp_change),
      .restart(vref_restart),
      .lane_clear(vref_lane_clear),
      .lane_hold(vref_lane_hold),
      .meas_go(vref_meas_go),
      .meas_end(vref_meas_end),
      .meas_served(vref_meas_served),
      .interval_exp(vref_interval_exp),
      .busy(vref_busy),
      .drain_busy(vref_drain_busy),
      .meas_discard(meas_discard),
      .seq_req_valid(seq_req_valid[`FMP_REQ_VREF]),
      .seq_req_slot(seq_req_slot[`FMP_REQ_VREF*`FMP_SLOT_W+:`FMP_SLOT_W]),
      .seq_req_rank(seq_req_rank[`FMP_REQ_VREF]),
      .seq_req_operand(seq_req_operand[`FMP_REQ_VREF*`FMP_OPERAND_W+:`FMP_OPERAND_W]),
      .seq_req_ready(seq_req_ready[`FMP_REQ_VREF]),
      .seq_done(seq_done[`FMP_REQ_VREF]),
      .seq_ok(seq_ok[`FMP_REQ_VREF]),
      .seq_refused(seq_refused[`FMP_REQ_VREF]),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_vertical(ret_vertical),
      .ret_kind(ret_kind),
      .ret_early(ret_early),
      .ret_late(ret_late),
      .ret_expected(ret_expected),
      .delta_valid(vref_delta_valid),
      .delta_ready(vref_delta_ready),
      .delta_fsp(vref_delta_fsp),
      .delta_lane(vref_delta_lane),
      .delta_group(vref_delta_group),
      .delta_step(vref_delta_step)
  );

  // command/address drift trigger and retrain scheduler, always on
  fmp_retrain #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_retrain (
      .clk(clk),
      .rst_n(rst_sync_n),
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
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .commit_done(commit_done),
      .req_set(retrain_req),
      .arm_set(retrain_arm),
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
      .fw_start(train_start),
      .fw_program(cfg_train_program),
      .fw_lanes(cfg_train_lanes),
      .train_busy(train_busy),
      .train_start_held(train_start_held),
      .train_clean(train_clean),
      .start_pulse(start_pulse),
      .start_program(start_program),
      .start_lanes(start_lanes),
      .start_relative(start_relative),
      .retrain_active(retrain_active),
      .fw_held(retrain_fw_held),
      .due(retrain_due),
      .disarmed(retrain_disarmed),
      .strikes(retrain_strikes),
      .busy(retrain_busy),
      .nofit(retrain_nofit),
      .err_retrain(err_retrain),
      .err_retrain_late(err_retrain_late),
      .err_config(err_config)
  );

  // wait of a training start for its window, on the free-running clock
  fmp_train_wait #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_LANES(NUM_LANES)
  ) u_train_wait (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_train_program(start_program),
      .cfg_train_lanes(start_lanes),
      .cfg_retry_gap(cfg_retry_gap),
      .cfg_tctrlupd_max(cfg_tctrlupd_max),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_phyupd_code_type(cfg_phyupd_code_type),
      .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .train_start(start_pulse),
      .train_running(train_busy | train_start_held),
      .train_busy(train_busy),
      .train_go(train_go),
      .owner(owner),
      .err_train_wait(err_train_wait)
  );

  fmp_clock_gate u_seq_clock_gate (
      .clk(clk),
      .enable(seq_clk_en),
      .test_enable(test_enable),
      .gclk(seq_clk)
  );

  fmp_train_seq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_train_seq (
      .clk(seq_clk),
      .rst_n(rst_sync_n),
      .cfg_ch_en(cfg_ch_en[NUM_CHANNELS-1:0]),
      .cfg_train_range(cfg_train_range),
      .cfg_train_vref(cfg_train_vref),
      .cfg_train_program(start_program),
      .cfg_train_lanes(start_lanes),
      .cfg_slot_len(cfg_slot_len),
      .train_start(seq_train_start),
      .train_relative(start_relative),
      .cfg_ca_span(cfg_ca_span),
      .cfg_ca_step(cfg_ca_step),
      .train_clean(train_clean),
      .cur_fsp(cur_fsp),
      .init_window(init_window),
      .init_start(dfi_init_start),
      .train_req(train_req),
      .train_go(train_go),
      .win_budget(win_budget),
      .train_end(train_end),
      .train_busy(train_busy),
      .train_drain_busy(train_drain_busy),
      .train_wake(train_wake),
      .seq_req_valid(seq_req_valid[`FMP_REQ_TRAIN]),
      .seq_req_slot(seq_req_slot[`FMP_REQ_TRAIN*`FMP_SLOT_W+:`FMP_SLOT_W]),
      .seq_req_rank(seq_req_rank[`FMP_REQ_TRAIN]),
      .seq_req_operand(seq_req_operand[`FMP_REQ_TRAIN*`FMP_OPERAND_W+:`FMP_OPERAND_W]),
      .seq_req_ready(seq_req_ready[`FMP_REQ_TRAIN]),
      .seq_done(seq_done[`FMP_REQ_TRAIN]),
      .seq_ok(seq_ok[`FMP_REQ_TRAIN]),
      .seq_refused(seq_refused[`FMP_REQ_TRAIN]),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_center(ret_center),
      .ret_expected(ret_expected),
      .train_rd_valid(train_rd_valid),
      .train_rd_lane(train_rd_lane),
      .train_rd_group(train_rd_group),
      .train_rd_done(train_rd_done),
      .train_rd_data(train_rd_data),
      .train_beat_valid(train_beat_valid),
      .train_beat_lane(train_beat_lane),
      .train_beat_group(train_beat_group),
      .train_beat_data(train_beat_data),
      .train_wr_valid(train_wr_valid),
      .train_wr_ready(train_wr_ready),
      .train_wr_fsp(train_wr_fsp),
      .train_wr_lane(train_wr_lane),
      .train_wr_group(train_wr_group),
      .train_wr_data(train_wr_data),
      .train_wr_dirty(train_wr_dirty),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_train_done(ind_train_done),
      .ind_train_rdata(ind_train_rdata),
      .err_train(err_train),
      .train_err_set(train_err_set)
  );

endmodule
