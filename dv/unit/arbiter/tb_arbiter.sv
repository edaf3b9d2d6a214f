`timescale 1ns / 1ps
`include "fmp_defs.vh"

module tb_arbiter;

  localparam NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH;
  localparam NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  // update units: the lanes, then one CA unit per channel
  localparam NUM_UNITS = NUM_LANES + NUM_CHANNELS;
  localparam int CA_BEATS = 1;
  localparam int CA_COST = 1 + `FMP_APPLY_DRAIN;
  localparam int CA_NEED = CA_COST + `FMP_RELEASE_MARGIN + 7;
  localparam AGE_W = `FMP_AGE_W;
  localparam int AGE_SAT = `FMP_AGE_SAT;
  localparam int LANE_BEATS = 3;
  localparam int LANE_COST = 3 + `FMP_APPLY_DRAIN;
  // ctrlupd fit: one lane's cost, the release margin and the batch's
  // start-up, or a measurement's need and its start-up
  localparam int CODE_NEED = LANE_COST + `FMP_RELEASE_MARGIN + 7;
  localparam int MEAS_LAG = 12;
  localparam int FLAG_LAG = 3;
  localparam int LIMIT_MARGIN = 4;
  localparam int HIST = 8;

  localparam int MODE_LEGAL = 0;
  localparam int MODE_RUDE = 1;
  localparam int MODE_NEGLIMIT = 2;
  localparam int MODE_CLAIMS = 3;
  localparam int MODE_STALL = 4;

  logic clk = 1'b0;
  always #1.39 clk = ~clk;
  logic rst_n;

  int errors = 0;
  int mode;
  int cycles;
  int debug;
  int debug_from;
  int debug_to;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, message);
  endtask

  // configuration
  logic [AGE_W-1:0] cfg_age_soft;
  logic [AGE_W-1:0] cfg_age_hard;
  logic [AGE_W-1:0] cfg_age_max;
  logic [AGE_W-1:0] cfg_meas_age_hard;
  logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type;
  logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type;
  logic [`FMP_TIMER_W-1:0] cfg_tphyupd_resp;
  logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window;
  logic [`FMP_TIMER_W-1:0] cfg_retry_gap;
  logic cfg_phymstr_esc_en;
  logic cfg_refresh_align_en;
  logic [`FMP_SEQ_LEN_W-1:0] cfg_rdc_len;
  logic [`FMP_SEQ_LEN_W-1:0] cfg_vref_len;
  logic [`FMP_TIMER_W-1:0] osc_meas_need;
  logic cfg_rdc_en;
  logic cfg_osc_en;
  logic cfg_vref_en;
  logic [`FMP_INTERVAL_EXP_W-1:0] rdc_interval_exp;
  logic [`FMP_INTERVAL_EXP_W-1:0] osc_interval_exp;
  logic [`FMP_INTERVAL_EXP_W-1:0] vref_interval_exp;
  int mstr_resp;
  logic [`FMP_TIMER_W-1:0] cfg_tphymstr_resp;
  int mstr_window;
  int retry_gap;
  int ctrlupd_max;

  // unit signals
  logic [NUM_LANES-1:0] lane_dirty;
  logic [NUM_LANES-1:0] lane_inflight;
  logic [NUM_LANES-1:0] lane_queued;
  logic [NUM_LANES-1:0] lane_served;
  logic [NUM_LANES*AGE_W-1:0] lane_age;
  logic [NUM_LANES-1:0] lane_at_max;
  logic [NUM_CHANNELS-1:0] ca_dirty;
  logic [NUM_CHANNELS-1:0] ca_inflight;
  logic [NUM_CHANNELS-1:0] ca_queued;
  logic [NUM_CHANNELS-1:0] ca_served;
  logic [NUM_CHANNELS*AGE_W-1:0] ca_age;
  logic [NUM_CHANNELS-1:0] ca_at_max;
  logic [`FMP_PACE_W-1:0] pace_count;
  logic retrain_active;
  logic latency_err;
  logic [AGE_W-1:0] worst_latency;
  logic worst_latency_clear;
  logic lowpower_active;
  logic rdc_meas_served;
  logic osc_meas_served;
  logic vref_meas_served;
  logic rdc_due;
  logic osc_due;
  logic vref_due;
  logic [AGE_W-1:0] meas_age;
  logic refresh_seen;
  logic batch_start;
  logic win_close;
  logic win_lost;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  logic apply_busy;
  logic meas_grant;
  logic inj_busy;
  logic rdc_meas_go;
  logic rdc_meas_end;
  logic osc_meas_go;
  logic osc_meas_end;
  logic vref_meas_go;
  logic vref_meas_end;
  logic upd_start;
  logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type;
  logic mstr_start;
  logic win_release;
  logic upd_busy;
  logic mstr_busy;
  logic phy_last;
  logic upd_ready;
  logic mstr_ready;
  logic phy_win_open;
  logic [`FMP_TIMER_W-1:0] phy_win_remaining;
  logic upd_timeout;
  logic ctrlupd_claim;
  logic ctrlupd_grant;
  logic ctrlupd_win_open;
  logic [`FMP_TIMER_W-1:0] ctrlupd_remaining;
  logic ctrlupd_work;
  logic ctrlupd_release;
  logic [`FMP_TIMER_W-1:0] ctrlupd_room;
  logic train_req;
  logic train_go;
  logic train_end;
  logic lp_claim;
  logic lp_grant;
  logic lp_win_open;
  logic [`FMP_TIMER_W-1:0] lp_remaining;
  logic freq_claim;
  logic freq_grant;
  logic init_window;
  logic ctrl_request;
  logic hard_age;
  logic [`FMP_OWNER_W-1:0] owner;
  logic safe_point;
  logic win_event;
  logic err_phyupd_timeout;
  logic err_meas_timeout;

  // models and checks
  int drain_left;
  logic seen_age_sat;
  logic seen_meas_sat;
  logic seen_due_off;
  int count_latency_err;
  int count_latency_err_esc;
  int lp_room;
  int eng_state;
  logic eng_mstr;
  logic eng_meas;
  int eng_timer;
  int eng_ack_at;
  int eng_elapsed;
  int eng_drop;
  int upd_gap;
  int mstr_gap;
  logic eng_ack;
  logic eng_withdrawn;
  logic eng_opened;
  int count_timeouts_code;
  int count_timeouts_meas;
  int count_withdraw;
  logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type_reg;
  logic [NUM_UNITS-1:0] started;
  logic init_window_prev;
  logic [NUM_UNITS-1:0] unit_dirty;
  logic [NUM_UNITS-1:0] unit_inflight;
  logic [NUM_UNITS-1:0] unit_served;
  int ca_rate;
  int retrain_pct;
  int count_ca_raise;
  int count_ca_served[8];
  int count_ca_lp_left;
  int count_retrain_raise;
  int count_retrain_held;
  int count_retrain_over;
  int count_ca_returned;
  int stream_lane;
  int stream_count;
  int landing_wait;
  logic landing_busy;
  logic snapshot_pending;
  logic beat;
  int change_rate;
  int count_returned;
  int count_lanes_served;
  int served_late;
  logic late_served_mode;
  int play_left;
  int play_tail;
  logic playing;
  int play_for;
  int count_served[3];
  int count_refused;
  logic ctrl_req;
  int ctrl_len;
  int ctrl_age;
  int ctrl_claim_wait;
  logic ctrl_ack;
  int count_ctrl_grants;
  int count_ctrl_refused;
  logic lp_req;
  int lp_len;
  int lp_age;
  int lp_drain;
  int lp_claim_wait;
  logic lp_ack;
  logic lp_open;
  int lp_wake;
  int count_lp_grants;
  int init_left;
  logic freq_active;
  int freq_len;
  int count_freq_grants;
  int expected_owner;
  logic expect_owner_valid;
  logic refresh_prev;
  logic esc_en_prev;
  logic align_en_prev;
  logic due_prev;
  int meas_age_prev;
  logic [NUM_UNITS-1:0] at_max_prev;
  int decision;
  int count_dec[7];
  int count_refresh_raise;
  int meas_limit;
  logic snipe;
  int count_snipe_hits;
  longint start_cycle[NUM_UNITS];
  longint redirty_cycle[NUM_UNITS];
  logic [NUM_UNITS-1:0] redirty_run;
  int model_age[NUM_UNITS];
  logic [NUM_UNITS-1:0] model_at_max;
  logic model_latency_err;
  int model_worst;
  int model_worst_low;
  int served_now;
  int served_hist[2];
  longint last_served_or_clear;
  int max_served_latency;
  // a CA unit left dirty in a residency ages there, because a residency
  // serves lanes only; its latency is kept apart unless the strict check
  // is asked for
  logic [NUM_UNITS-1:0] waited_lp;
  logic ca_lp_strict;
  int max_lp_latency;
  int count_esc_lp;
  longint pace_start;
  logic model_rdc_due;
  logic model_osc_due;
  logic model_vref_due;
  int model_meas_age;
  int hist_oldest[HIST];
  logic hist_any[HIST];
  int win_batches;
  int win_closes;
  int win_meas;
  logic win_opened;
  logic win_meas_kind;
  int release_wait;
  int withdraw_wait;
  int count_escalations;
  logic [`FMP_OWNER_W-1:0] owner_prev;
  logic prev_rdc_go;
  logic prev_osc_go;
  logic prev_vref_go;
  logic prev_upd_start;
  logic prev_mstr_start;
  logic prev_owner_none;
  logic work_model;
  logic ctrl_opened;
  logic prev_ctrl_open_event;
  logic train_active;
  logic train_restore;
  int train_left;
  logic train_tried_model;
  int train_hold;
  int count_train_mstr;
  int count_train_init;
  int count_train_lost;
  int count_train_freq;
  int count_train_req_mstr;
  int count_freq_abort;
  int count_freq_meas;
  int abort_wait;
  int release_late;
  logic win_trained;
  logic freq_prev;
  logic rdc_seq_done;
  logic rdc_seq_refused;
  logic vref_seq_done;
  logic vref_seq_refused;
  int count_early_release;
  logic ctrl_req_prev;
  int prev_remaining;
  int esc_wait;
  int count_blocked;
  int count_init_meas;
  int count_init_safe;
  int count_init_cut;
  int count_ack_cut;
  logic ack_cut;
  logic bare_aim;
  logic bare_req;
  int bare_left;
  logic init_cut;
  int cut_wait;
  logic after_reset;
  int since_batch;
  logic prev_train_go;
  logic lp_late;
  logic ctrl_chase;
  logic prev_lp_last;
  logic prev_lp_held;
  int count_lp_late;
  int count_ctrl_settling;
  logic lp_claim_q;
  logic lp_refused;
  int lp_refuse_left;
  logic lp_aim;
  logic meas_ready_prev;
  logic train_ready_prev;
  logic hard_age_model;
  int count_lp_refused;
  int count_meas_over_lp;
  int count_train_over_lp;
  int count_code_over_lp;

  fmp_upd_arbiter #(
      .NUM_LANES(NUM_LANES),
      .NUM_RANKS(NUM_RANKS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_upd_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_age_soft(cfg_age_soft),
      .cfg_age_hard(cfg_age_hard),
      .cfg_meas_age_hard(cfg_meas_age_hard),
      .cfg_phyupd_code_type(cfg_phyupd_code_type),
      .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_retry_gap(cfg_retry_gap),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .commit_waiting(1'b0),
      .cfg_phymstr_esc_en(cfg_phymstr_esc_en),
      .cfg_refresh_align_en(cfg_refresh_align_en),
      .cfg_rdc_len(cfg_rdc_len),
      .cfg_vref_len(cfg_vref_len),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_queued(lane_queued),
      .lane_age(lane_age),
      .lane_at_max(lane_at_max),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_queued(ca_queued),
      .ca_age(ca_age),
      .ca_at_max(ca_at_max),
      .rdc_due(rdc_due),
      .osc_due(osc_due),
      .vref_due(vref_due),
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
      .rdc_seq_done(rdc_seq_done),
      .rdc_seq_ok(1'b1),
      .rdc_seq_refused(rdc_seq_refused),
      .osc_meas_go(osc_meas_go),
      .osc_meas_end(osc_meas_end),
      .osc_meas_blocked(1'b0),
      .vref_meas_go(vref_meas_go),
      .vref_meas_end(vref_meas_end),
      .vref_seq_done(vref_seq_done),
      .vref_seq_ok(1'b1),
      .vref_seq_refused(vref_seq_refused),
      .train_req(train_req),
      .retrain_active(retrain_active),
      .train_go(train_go),
      .train_end(train_end),
      .upd_start(upd_start),
      .upd_type(upd_type),
      .mstr_start(mstr_start),
      .win_release(win_release),
      .upd_busy(upd_busy),
      .mstr_busy(mstr_busy),
      .phy_last(phy_last),
      .upd_ready(upd_ready),
      .mstr_ready(mstr_ready),
      .phy_win_open(phy_win_open),
      .phy_win_remaining(phy_win_remaining),
      .upd_timeout(upd_timeout),
      .ctrlupd_req(ctrl_req),
      .ctrlupd_ack(ctrl_ack),
      .ctrlupd_claim(ctrlupd_claim),
      .ctrlupd_grant(ctrlupd_grant),
      .ctrlupd_win_open(ctrlupd_win_open),
      .ctrlupd_lost(1'b0),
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

  fmp_latency_timers #(
      .NUM_LANES(NUM_LANES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_latency_timers (
      .clk(clk),
      .rst_n(rst_n),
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

  assign {ca_dirty, lane_dirty} = unit_dirty;
  assign {ca_inflight, lane_inflight} = unit_inflight;
  assign {ca_queued, lane_queued} = unit_inflight & ~started;
  assign {ca_served, lane_served} = unit_served;
  wire [NUM_UNITS*AGE_W-1:0] unit_age = {ca_age, lane_age};
  wire [NUM_UNITS-1:0] unit_at_max = {ca_at_max, lane_at_max};
  wire ca_dirty_any = |ca_dirty;

  assign lowpower_active = (owner == `FMP_OWNER_LOWPOWER);

  function automatic int chance(input int percent_times_ten);
    return ($urandom_range(0, 999) < percent_times_ten) ? 1 : 0;
  endfunction

  // window kinds for the checks
  wire owner_phy = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR);
  wire init_only = (owner == `FMP_OWNER_FREQ) && init_window && !freq_claim;
  wire dram_window = (owner_phy && phy_win_open) || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open)
      || init_only;

  // controller requests at the DFI: ctrlupd, low power and frequency change;
  // under the hard-age condition or with a CA unit dirty a low-power request
  // holds off nothing
  assign ctrl_request = ctrl_req || (lp_req && !(hard_age || ca_dirty_any)) || freq_claim || bare_req;
  wire cut_seen = ack_cut || init_cut;

  // phyupd and phymstr engine with the controller answering it
  localparam int ENG_IDLE = 0;
  localparam int ENG_RESP = 1;
  localparam int ENG_WINDOW = 2;
  localparam int ENG_WAIT = 3;

  assign upd_busy = (eng_state != ENG_IDLE) && !eng_mstr;
  assign mstr_busy = (eng_state != ENG_IDLE) && eng_mstr;
  assign phy_win_open = (eng_state == ENG_WINDOW);
  // the engine's last owned cycle: request and acknowledge both low
  assign phy_last = (eng_state == ENG_WAIT) && (eng_drop == 0);
  assign phy_win_remaining = phy_win_open ? eng_timer[`FMP_TIMER_W-1:0] : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_state <= ENG_IDLE;
      eng_mstr <= 1'b0;
      eng_meas <= 1'b0;
      eng_timer <= 0;
      eng_ack_at <= 0;
      eng_elapsed <= 0;
      eng_drop <= 0;
      upd_gap <= 0;
      mstr_gap <= 0;
      eng_ack <= 1'b0;
      eng_withdrawn <= 1'b0;
      eng_opened <= 1'b0;
      upd_timeout <= 1'b0;
      upd_ready <= 1'b0;
      mstr_ready <= 1'b0;
      ack_cut <= 1'b0;
    end else begin
      upd_timeout <= 1'b0;
      if (owner == `FMP_OWNER_NONE) ack_cut <= 1'b0;
      if (upd_gap > 0) upd_gap <= upd_gap - 1;
      if (mstr_gap > 0) mstr_gap <= mstr_gap - 1;
      case (eng_state)
        ENG_IDLE: begin
          if (upd_start || mstr_start) begin
            eng_mstr <= mstr_start;
            eng_meas <= upd_start && (upd_type == cfg_phyupd_meas_type);
            eng_state <= ENG_RESP;
            eng_timer <= mstr_start ? mstr_resp : int'(cfg_tphyupd_resp);
            eng_elapsed <= 0;
            eng_withdrawn <= 1'b0;
            eng_opened <= 1'b0;
            // the controller answers within the response time, or never
            if (mode == MODE_RUDE && upd_start && chance(800)) eng_ack_at <= 1 << 20;
            else if (mode == MODE_RUDE && mstr_start && chance(150)) eng_ack_at <= 1 << 20;
            else if (mode == MODE_STALL) eng_ack_at <= 1 << 20;
            else if (mode == MODE_CLAIMS && upd_start && chance(30)) eng_ack_at <= 1 << 20;
            else
              eng_ack_at <= $urandom_range(
                  1, (mstr_start ? mstr_resp : int'(cfg_tphyupd_resp)) - 2
              );
          end
        end
        ENG_RESP: begin
          eng_elapsed <= eng_elapsed + 1;
          if (eng_elapsed + 1 >= eng_ack_at) begin
            eng_ack <= 1'b1;
            eng_state <= ENG_WINDOW;
            eng_opened <= 1'b1;
            eng_timer <= (eng_mstr ? mstr_window :
                int'(cfg_tphyupd_window[upd_type_reg*`FMP_TIMER_W+:`FMP_TIMER_W])) - 1;
          end else if (win_release) begin
            eng_state <= ENG_WAIT;
            eng_withdrawn <= 1'b1;
            eng_drop <= 0;
            count_withdraw <= count_withdraw + 1;
          end else if (eng_timer <= 1) begin
            eng_state <= ENG_WAIT;
            eng_withdrawn <= 1'b1;
            eng_drop <= 0;
            upd_timeout <= !eng_mstr;
            if (!eng_mstr && eng_meas) count_timeouts_meas <= count_timeouts_meas + 1;
            if (!eng_mstr && !eng_meas) count_timeouts_code <= count_timeouts_code + 1;
          end else begin
            eng_timer <= eng_timer - 1;
          end
        end
        ENG_WINDOW: begin
          if (!win_release && eng_timer <= 1) fail("window ran out before the release");
          if (mode == MODE_RUDE && !win_release && (any_win_go || train_go) && chance(20)) begin
            // the acknowledge falls in the middle of a measurement
            eng_state <= ENG_WAIT;
            eng_drop <= $urandom_range(0, 3);
            ack_cut <= 1'b1;
            count_ack_cut <= count_ack_cut + 1;
          end else if (win_release || eng_timer <= 1) begin
            eng_state <= ENG_WAIT;
            eng_drop  <= $urandom_range(0, 3);
          end else begin
            eng_timer <= eng_timer - 1;
          end
        end
        default: begin
          if (eng_drop > 0) begin
            eng_drop <= eng_drop - 1;
          end else begin
            eng_ack   <= 1'b0;
            eng_state <= ENG_IDLE;
            if (eng_withdrawn && eng_mstr) mstr_gap <= retry_gap;
            if (eng_withdrawn && !eng_mstr) upd_gap <= retry_gap;
          end
        end
      endcase
      upd_ready  <= (eng_state == ENG_IDLE) && !upd_start && !mstr_start && upd_gap <= 1;
      mstr_ready <= (eng_state == ENG_IDLE) && !upd_start && !mstr_start && mstr_gap <= 1;
    end
  end

  always @(posedge clk) if (upd_start) upd_type_reg <= upd_type;

  // code file: dirty and in-flight units, unit-atomic stream; a residency
  // snapshot takes lanes only
  function automatic int unit_beats(input int unit);
    return (unit < NUM_LANES) ? LANE_BEATS : CA_BEATS;
  endfunction

  function automatic int unit_cost(input int unit);
    return (unit < NUM_LANES) ? LANE_COST : CA_COST;
  endfunction

  assign apply_busy = (|unit_inflight) || (stream_lane >= 0) || (drain_left > 0)
      || (snapshot_pending && landing_busy);

  always @(posedge clk) begin
    logic [NUM_UNITS-1:0] dirty_next;
    logic [NUM_UNITS-1:0] inflight_next;
    logic [NUM_UNITS-1:0] take;
    if (!rst_n) begin
      unit_dirty <= '0;
      unit_inflight <= '0;
      unit_served <= '0;
      started <= '0;
      stream_lane <= -1;
      served_late <= -1;
      drain_left <= 0;
      stream_count <= 0;
      landing_wait <= 0;
      landing_busy <= 1'b0;
      snapshot_pending <= 1'b0;
      beat <= 1'b0;
      init_window_prev <= 1'b0;
    end else begin
      dirty_next = unit_dirty;
      inflight_next = unit_inflight;
      unit_served <= '0;
      beat <= 1'b0;
      served_late <= -1;
      if (served_late >= 0) begin
        inflight_next[served_late] = 1'b0;
        started[served_late] <= 1'b0;
      end

      // units left unstarted go back to dirty and keep their age
      if (win_close) begin
        for (int i = 0; i < NUM_UNITS; i++) begin
          if (unit_inflight[i] && !started[i]) begin
            inflight_next[i] = 1'b0;
            dirty_next[i] = 1'b1;
            count_returned <= count_returned + 1;
            if (i >= NUM_LANES) count_ca_returned <= count_ca_returned + 1;
          end
        end
      end

      if (win_close && snapshot_pending) begin
        // a window closed before the snapshot takes no units
        snapshot_pending <= 1'b0;
      end else if (batch_start) begin
        if (snapshot_pending) fail("batch_start while a batch is still landing");
        snapshot_pending <= 1'b1;
        landing_wait <= $urandom_range(0, 3);
        landing_busy <= 1'($urandom_range(0, 1));
      end else if (snapshot_pending) begin
        if (landing_wait > 0) begin
          landing_wait <= landing_wait - 1;
        end else begin
          snapshot_pending <= 1'b0;
          take = dirty_next;
          if (owner == `FMP_OWNER_LOWPOWER) take[NUM_UNITS-1:NUM_LANES] = '0;
          inflight_next = inflight_next | take;
          dirty_next = dirty_next & ~take;
        end
      end

      // units streamed back to back, each started only with budget for it
      if (drain_left > 0) drain_left <= drain_left - 1;
      if (stream_lane >= 0) begin
        beat <= 1'b1;
        if (stream_count == unit_beats(stream_lane) - 1) begin
          // either the served pulse follows the in-flight bit, as in the
          // code file, or it comes in the last in-flight cycle
          unit_served[stream_lane] <= 1'b1;
          if (late_served_mode) inflight_next[stream_lane] = 1'b0;
          else served_late <= stream_lane;
          if (late_served_mode) started[stream_lane] <= 1'b0;
          stream_lane <= -1;
          drain_left <= `FMP_APPLY_DRAIN;
          count_lanes_served <= count_lanes_served + 1;
          if (stream_lane >= NUM_LANES) count_ca_served[owner] <= count_ca_served[owner] + 1;
        end
        stream_count <= stream_count + 1;
      end
      if ((stream_lane < 0 || stream_count == unit_beats(stream_lane) - 1) && !snapshot_pending
          && !win_close) begin
        for (int i = 0; i < NUM_UNITS; i++) begin
          if (unit_inflight[i] && !started[i] && i != stream_lane && win_budget >= unit_cost(i)) begin
            stream_lane  <= i;
            stream_count <= 0;
            started[i]   <= 1'b1;
            break;
          end
        end
      end

      // changes land at any time, also behind the stream
      for (int i = 0; i < NUM_LANES; i++) begin
        if ($urandom_range(0, 99999) < change_rate) dirty_next[i] = 1'b1;
      end
      if (ca_rate > 0) begin
        for (int i = NUM_LANES; i < NUM_UNITS; i++) begin
          if ($urandom_range(0, 99999) < ca_rate) dirty_next[i] = 1'b1;
        end
        // a CA word written while a ctrlupd claim waits for its acknowledge,
        // which only the ctrlupd window can then serve
        if (ctrlupd_grant && !ctrlupd_win_open && chance(100))
          dirty_next[$urandom_range(NUM_UNITS - 1, NUM_LANES)] = 1'b1;
        // a set point's record, CA words included, is sent in each
        // initialization or frequency-change window
        if (init_window && !init_window_prev) dirty_next[NUM_UNITS-1:NUM_LANES] = '1;
      end
      init_window_prev <= init_window;

      unit_dirty <= dirty_next;
      unit_inflight <= inflight_next;
    end
  end

  // a lane is streamed only inside its window
  always @(posedge clk) begin
    if (rst_n && beat) begin
      case (owner)
        `FMP_OWNER_PHYUPD, `FMP_OWNER_PHYMSTR:
        if (!phy_win_open) fail("code beat outside the phyupd or phymstr window");
        `FMP_OWNER_CTRLUPD: if (!ctrlupd_win_open) fail("code beat outside the ctrlupd window");
        `FMP_OWNER_LOWPOWER, `FMP_OWNER_FREQ: ;
        default: fail("code beat with no owner");
      endcase
    end
  end

  // trackers and injector

  // a tracker is busy from its go to its end pulse and settles for four
  // cycles more; no go may reach it meanwhile
  logic model_rdc_busy;
  logic model_osc_busy;
  logic model_vref_busy;
  int model_rdc_quiet;
  int model_osc_quiet;
  int model_vref_quiet;
  wire model_rdc_free = !model_rdc_busy && model_rdc_quiet == 0;
  wire model_osc_free = !model_osc_busy && model_osc_quiet == 0;
  wire model_vref_free = !model_vref_busy && model_vref_quiet == 0;
  // nor while the sequencer is still busy from its window
  wire model_train_running;
  wire model_rdc_ready = model_rdc_free && !model_train_running;
  wire model_osc_ready = model_osc_free && !model_train_running;
  wire model_vref_ready = model_vref_free && !model_train_running;
  wire [2:0] model_free = {vref_due && model_vref_free, osc_due && model_osc_free, rdc_due && model_rdc_free};
  wire [2:0] model_ready = model_free & {3{!model_train_running}};

  always @(posedge clk) begin
    if (!rst_n) begin
      model_rdc_busy   <= 1'b0;
      model_osc_busy   <= 1'b0;
      model_vref_busy  <= 1'b0;
      model_rdc_quiet  <= 0;
      model_osc_quiet  <= 0;
      model_vref_quiet <= 0;
    end else begin
      if (rdc_meas_go && !model_rdc_busy && !model_rdc_free) fail("read-center go while its tracker is busy");
      if (osc_meas_go && !model_osc_busy && !model_osc_free) fail("oscillator go while its tracker is busy");
      if (vref_meas_go && !model_vref_busy && !model_vref_free) fail("VREF go while its tracker is busy");
      model_rdc_busy   <= !rdc_meas_end && (model_rdc_busy || rdc_meas_go);
      model_osc_busy   <= !osc_meas_end && (model_osc_busy || osc_meas_go);
      model_vref_busy  <= !vref_meas_end && (model_vref_busy || vref_meas_go);
      model_rdc_quiet  <= rdc_meas_end ? 4 : (model_rdc_quiet > 0 ? model_rdc_quiet - 1 : 0);
      model_osc_quiet  <= osc_meas_end ? 4 : (model_osc_quiet > 0 ? model_osc_quiet - 1 : 0);
      model_vref_quiet <= vref_meas_end ? 4 : (model_vref_quiet > 0 ? model_vref_quiet - 1 : 0);
    end
  end

  // a go stays high through its end pulse, also after its window; the
  // checks of window contents count only a go raised in the current window
  int win_serial;
  int rdc_go_serial;
  int osc_go_serial;
  int vref_go_serial;
  wire owner_changed = owner != owner_prev;
  wire [31:0] cur_serial = win_serial + (owner_changed ? 1 : 0);
  wire rdc_win_go = rdc_meas_go && (!prev_rdc_go || rdc_go_serial == cur_serial);
  wire osc_win_go = osc_meas_go && (!prev_osc_go || osc_go_serial == cur_serial);
  wire vref_win_go = vref_meas_go && (!prev_vref_go || vref_go_serial == cur_serial);
  wire any_win_go = rdc_win_go || osc_win_go || vref_win_go;
  wire [2:0] go_rise = {vref_meas_go && !prev_vref_go, osc_meas_go && !prev_osc_go, rdc_meas_go && !prev_rdc_go};

  always @(posedge clk) begin
    if (!rst_n) begin
      win_serial <= 0;
      rdc_go_serial <= 0;
      osc_go_serial <= 0;
      vref_go_serial <= 0;
    end else begin
      win_serial <= cur_serial;
      if (rdc_meas_go && !prev_rdc_go) rdc_go_serial <= cur_serial;
      if (osc_meas_go && !prev_osc_go) osc_go_serial <= cur_serial;
      if (vref_meas_go && !prev_vref_go) vref_go_serial <= cur_serial;
    end
  end

  // owner against the cycle rule: a PHY owner for exactly the engine's busy
  // cycles, ctrlupd from its acknowledge through the first cycle with request
  // and acknowledge low, low power through the first cycle with its claim
  // and window low
  logic ctrl_tail;
  wire  ctrl_owned = ctrl_ack || ctrl_tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_tail <= 1'b0;
      prev_lp_last <= 1'b0;
      prev_lp_held <= 1'b0;
    end else begin
      ctrl_tail <= (ctrl_ack || ctrl_tail) && (ctrl_req || ctrl_ack);
      prev_lp_last <= (owner == `FMP_OWNER_LOWPOWER) && !lp_claim && !lp_open;
      prev_lp_held <= (owner == `FMP_OWNER_LOWPOWER) && (lp_claim || lp_open);
      if (prev_lp_last && owner != `FMP_OWNER_NONE)
        fail($sformatf("owner %0d in the cycle after the last low-power owned cycle", owner));
      if (prev_lp_last && since_batch <= 8) count_lp_late <= count_lp_late + 1;
      if (prev_lp_held && owner != `FMP_OWNER_LOWPOWER)
        fail($sformatf("owner %0d while the low-power handshake runs", owner));
      if ((owner == `FMP_OWNER_PHYUPD) != upd_busy)
        fail($sformatf("owner %0d, phyupd engine busy %0d", owner, upd_busy));
      if ((owner == `FMP_OWNER_PHYMSTR) != mstr_busy)
        fail($sformatf("owner %0d, phymstr engine busy %0d", owner, mstr_busy));
      if ((owner == `FMP_OWNER_CTRLUPD) != ctrl_owned)
        fail($sformatf("owner %0d, ctrlupd owned %0d", owner, ctrl_owned));
    end
  end

  assign inj_busy = playing || (play_tail > 0);

  // trackers by index: 0 read-center, 1 oscillator, 2 VREF. The read-center
  // and VREF trackers report one done pulse per rank and then drain. A
  // sequence plays for at most its declared length, and the injector refuses
  // one whose declared length does not fit the budget.
  wire [2:0] meas_go = {vref_meas_go, osc_meas_go, rdc_meas_go};
  logic [2:0] meas_end;
  logic [2:0] meas_served;
  logic [2:0] active;
  int wait_left[3];
  logic tail_on;
  int tail_for;
  logic tail_ok;
  int tail_done;
  int tail_drain;
  logic [2:0] seq_done;
  logic [2:0] seq_refused;
  assign {vref_meas_end, osc_meas_end, rdc_meas_end} = meas_end;
  assign {vref_meas_served, osc_meas_served, rdc_meas_served} = meas_served;
  assign rdc_seq_done = seq_done[0];
  assign vref_seq_done = seq_done[2];
  assign rdc_seq_refused = seq_refused[0];
  assign vref_seq_refused = seq_refused[2];

  function automatic int declared_need(input int tracker);
    case (tracker)
      0: return NUM_RANKS * int'(cfg_rdc_len);
      1: return int'(osc_meas_need);
      default: return NUM_RANKS * int'(cfg_vref_len);
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      play_left <= 0;
      play_tail <= 0;
      playing <= 1'b0;
      play_for <= 0;
      meas_end <= '0;
      meas_served <= '0;
      seq_done <= '0;
      seq_refused <= '0;
      tail_on <= 1'b0;
      tail_for <= 0;
      tail_ok <= 1'b0;
      tail_done <= 0;
      tail_drain <= 0;
      for (int t = 0; t < 3; t++) wait_left[t] <= 0;
    end else begin
      meas_end <= '0;
      meas_served <= '0;
      seq_done <= '0;
      seq_refused <= '0;
      if (play_tail > 0) play_tail <= play_tail - 1;

      if (playing && !dram_window && !cut_seen)
        fail("sequence playing outside a window that allows DRAM commands");
      if (playing && (!dram_window || !meas_grant)) begin
        // the window fell under the sequence, or a frequency change took the
        // grant, and the sequence is aborted
        playing <= 1'b0;
        play_tail <= $urandom_range(0, 3);
        meas_end[play_for] <= 1'b1;
        active[play_for] <= 1'b0;
      end else if (playing) begin
        if (play_left > 1) begin
          play_left <= play_left - 1;
        end else begin
          playing   <= 1'b0;
          play_tail <= $urandom_range(0, 3);
          if (play_for == 1) begin
            meas_end[1] <= 1'b1;
            meas_served[1] <= 1'b1;
            active[1] <= 1'b0;
            count_served[1] <= count_served[1] + 1;
          end else begin
            tail_on <= 1'b1;
            tail_for <= play_for;
            tail_ok <= 1'b1;
            tail_done <= NUM_RANKS;
            tail_drain <= $urandom_range(0, 8);
          end
        end
      end else if (tail_on) begin
        if (tail_done > 0) begin
          seq_done[tail_for] <= 1'b1;
          tail_done <= tail_done - 1;
        end else if (tail_drain > 0) begin
          tail_drain <= tail_drain - 1;
        end else begin
          tail_on <= 1'b0;
          meas_end[tail_for] <= 1'b1;
          meas_served[tail_for] <= tail_ok;
          active[tail_for] <= 1'b0;
          if (tail_ok) count_served[tail_for] <= count_served[tail_for] + 1;
        end
      end else begin
        int starting;
        starting = -1;
        for (int t = 0; t < 3; t++) begin
          if (starting < 0 && meas_go[t] && !active[t] && !meas_end[t]) starting = t;
        end
        if (starting >= 0) begin
          active[starting] <= 1'b1;
          wait_left[starting] <= $urandom_range(1, 4);
        end else begin
          for (int t = 0; t < 3; t++) begin
            if (active[t] && starting < 0) begin
              starting = t;
              if (wait_left[t] > 1) begin
                wait_left[t] <= wait_left[t] - 1;
              end else if (meas_grant && declared_need(t) != 0 && int'(win_budget) >= declared_need(t)) begin
                playing <= 1'b1;
                play_left <= $urandom_range(1, declared_need(t));
                play_for <= t;
              end else begin
                count_refused <= count_refused + 1;
                if (t == 1) begin
                  meas_end[1] <= 1'b1;
                  active[1] <= 1'b0;
                end else begin
                  seq_refused[t] <= 1'b1;
                  tail_on <= 1'b1;
                  tail_for <= t;
                  tail_ok <= 1'b0;
                  tail_done <= 0;
                  tail_drain <= $urandom_range(0, 4);
                end
              end
            end
          end
        end
      end
    end
  end

  // ctrlupd engine with the controller

  assign ctrlupd_win_open  = ctrl_req && ctrl_ack;
  assign ctrlupd_remaining = ctrlupd_win_open ? `FMP_TIMER_W'(ctrl_len - ctrl_age) : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_req <= 1'b0;
      ctrl_len <= 0;
      ctrl_age <= 0;
      ctrl_claim_wait <= 0;
      ctrl_ack <= 1'b0;
      ctrlupd_claim <= 1'b0;
    end else begin
      if (!ctrl_req && !ctrl_ack && !ctrlupd_grant) begin
        if ((mode != MODE_STALL && chance(mode == MODE_CLAIMS ? 4 : 2)) || snipe || ctrl_chase) begin
          ctrl_req <= 1'b1;
          // short windows over dirty lanes in the claims mode, so that a
          // batch runs out of budget also with the small build's two lanes
          if (mode == MODE_CLAIMS && (|lane_dirty) && chance(300))
            ctrl_len <= $urandom_range(12, 24);
          else ctrl_len <= $urandom_range(12, ctrlupd_max);
          ctrl_age <= 0;
          ctrlupd_claim <= 1'b1;
          ctrl_claim_wait <= 0;
        end
      end else begin
        ctrl_age <= ctrl_age + 1;
        if (ctrl_age + 1 >= ctrl_len) ctrl_req <= 1'b0;
        // the engine drops its acknowledge at the release and the controller
        // its request with it
        if (ctrl_ack && ctrl_req && ctrlupd_release) ctrl_req <= 1'b0;
        if (ctrlupd_claim && !ctrl_ack) begin
          if (ctrlupd_grant && ctrl_req && !ctrlupd_release) begin
            ctrl_ack <= 1'b1;
            count_ctrl_grants <= count_ctrl_grants + 1;
          end else if (ctrl_claim_wait >= 4 || !ctrl_req || ctrlupd_release) begin
            ctrlupd_claim <= 1'b0;
            count_ctrl_refused <= count_ctrl_refused + 1;
          end
          ctrl_claim_wait <= ctrl_claim_wait + 1;
        end
        if (ctrl_ack && !ctrl_req) begin
          ctrl_ack <= 1'b0;
          ctrlupd_claim <= 1'b0;
        end
      end
    end
  end

  // the sequencer is busy from its go to its end pulse, also after the window
  logic model_train_busy;
  wire  train_wanted_model = train_req && !train_tried_model && !model_train_busy
      && !model_rdc_busy && !model_osc_busy && !model_vref_busy;

  always @(posedge clk) begin
    if (!rst_n) model_train_busy <= 1'b0;
    else model_train_busy <= !train_end && (model_train_busy || train_go);
  end
  assign model_train_running = model_train_busy && !train_end;

  // room of a ctrlupd window if acknowledged now, and the oscillator's need
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrlupd_room  <= '0;
      osc_meas_need <= 16'd30;
    end else begin
      if (chance(200)) ctrlupd_room <= `FMP_TIMER_W'($urandom_range(0, ctrlupd_max - 10));
      else if (ctrlupd_room != 0) ctrlupd_room <= ctrlupd_room - 1'b1;
      if (chance(2)) osc_meas_need <= `FMP_TIMER_W'($urandom_range(0, 40));
    end
  end

  // a retrain asked for now would be held by the age rule; asked for so in
  // the legal mode only, where no escalation can meet it
  wire retrain_aim = hist_any[0]
      && hist_oldest[0] >= int'(cfg_age_hard) - int'(cfg_tphymstr_resp) - `FMP_PHYMSTR_HANDSHAKE;

  // training sequencer: a program waits for its window, runs while train_go
  // is high, and restores for a few cycles when train_go falls early or a
  // frequency change arrives
  always @(posedge clk) begin
    if (!rst_n) begin
      train_req <= 1'b0;
      train_end <= 1'b0;
      train_active <= 1'b0;
      train_restore <= 1'b0;
      train_left <= 0;
      train_tried_model <= 1'b0;
      train_hold <= 0;
      retrain_active <= 1'b0;
    end else begin
      if (!train_req) retrain_active <= 1'b0;
      train_end <= 1'b0;
      train_tried_model <= train_req && (train_tried_model || train_end);
      if (train_hold > 0) begin
        train_hold <= train_hold - 1;
        if (train_hold == 1) train_req <= 1'b0;
      end
      if (train_active) begin
        if ((!train_go || freq_claim) && !train_restore) begin
          train_restore <= 1'b1;
          train_left <= $urandom_range(0, 6);
          if (freq_claim) count_train_freq <= count_train_freq + 1;
          else count_train_lost <= count_train_lost + 1;
        end else if (train_left > 0) begin
          train_left <= train_left - 1;
        end else begin
          train_end <= 1'b1;
          train_active <= 1'b0;
          train_restore <= 1'b0;
          // the request falls with the end or a few cycles after it
          if (chance(500)) train_req <= 1'b0;
          else train_hold <= $urandom_range(1, 3);
        end
      end else if (train_go && !train_end) begin
        if (!train_req) fail("train_go with no program waiting");
        train_active <= 1'b1;
        train_left <= $urandom_range(4, 40);
        if (owner == `FMP_OWNER_PHYMSTR) count_train_mstr <= count_train_mstr + 1;
        else count_train_init <= count_train_init + 1;
      end else if (!train_req && train_hold == 0 && mode != MODE_STALL
                   && ((chance(init_window ? 100 : (retrain_pct > 0 ? 5 : 1)) && chance(100))
                       || (mode == MODE_LEGAL && retrain_pct > 0 && retrain_aim && chance(20)))) begin
        train_req <= 1'b1;
        if (retrain_pct > 0) retrain_active <= chance(retrain_pct) != 0;
      end
    end
  end

  // unclaimed controller request, dropped after a few cycles as a ctrlupd
  // request is after tctrlupd_min
  always @(posedge clk) begin
    if (!rst_n) begin
      bare_req  <= 1'b0;
      bare_left <= 0;
    end else if (bare_req) begin
      if (bare_left > 0) bare_left <= bare_left - 1;
      else bare_req <= 1'b0;
    end else if (bare_aim) begin
      bare_req  <= 1'b1;
      bare_left <= $urandom_range(0, 20);
    end
  end

  // low-power engine with the controller

  assign lp_win_open  = lp_open;
  assign lp_remaining = lp_open ? `FMP_TIMER_W'(lp_room) : '0;
  // a request whose first cycle meets the hard-age condition or a dirty CA
  // unit is refused and claims nothing until it falls
  wire lp_first = lp_req && !lp_ack && !lp_refused && lp_age == 0;
  wire lp_refuse_now = lp_first && (hard_age || ca_dirty_any);
  assign lp_claim = lp_claim_q && !lp_refused && !lp_refuse_now;
  wire lp_held_refused = lp_req && !lp_ack && (lp_refused || lp_refuse_now);
  // a request timed to meet a training program's hard-age condition in its
  // first cycle, so that phymstr is raised over the refused request
  wire lp_train_aim = (mode == MODE_RUDE || mode == MODE_CLAIMS) && train_wanted_model && mstr_ready
      && !init_window && !freq_claim;

  always @(posedge clk) begin
    if (!rst_n) begin
      lp_req <= 1'b0;
      lp_ack <= 1'b0;
      lp_open <= 1'b0;
      lp_claim_q <= 1'b0;
      lp_refused <= 1'b0;
      lp_refuse_left <= 0;
      lp_age <= 0;
      lp_len <= 0;
      lp_drain <= 0;
      lp_room <= 300;
      lp_wake <= 0;
      lp_claim_wait <= 0;
      lp_late <= 1'b0;
      ctrl_chase <= 1'b0;
    end else begin
      ctrl_chase <= 1'b0;
      if (!lp_req && !lp_ack && !lp_claim_q && !lp_grant) begin
        if (mode != MODE_STALL && ((chance(mode == MODE_CLAIMS ? 2 : 1) && chance(400))
                                   || (lp_aim && chance(100)) || (lp_train_aim && chance(300)))) begin
          lp_req <= 1'b1;
          lp_len <= $urandom_range(60, 1200);
          lp_age <= 0;
          lp_drain <= $urandom_range(0, 30);
          lp_room <= chance(200) ? $urandom_range(LANE_COST + 8, LANE_COST + 14) : 300;
          lp_claim_q <= 1'b1;
          lp_claim_wait <= 0;
        end
      end else begin
        lp_age <= lp_age + 1;
        // held for a while after a refusal, as a controller that waits for
        // its acknowledge until tlp_resp and then gives up
        if (lp_refuse_now) begin
          if (ca_dirty_any && !hard_age) count_ca_lp_left <= count_ca_lp_left + 1;
          lp_refused <= 1'b1;
          lp_refuse_left <= $urandom_range(1, 60);
          count_lp_refused <= count_lp_refused + 1;
        end else if (lp_refused) begin
          if (lp_refuse_left > 0) begin
            lp_refuse_left <= lp_refuse_left - 1;
          end else begin
            lp_req <= 1'b0;
            lp_claim_q <= 1'b0;
            lp_refused <= 1'b0;
          end
        end
        if (lp_claim && !lp_ack) begin
          if (lp_grant) begin
            lp_ack <= 1'b1;
            count_lp_grants <= count_lp_grants + 1;
          end else if (lp_claim_wait >= 4) begin
            lp_claim_q <= 1'b0;
            lp_req <= 1'b0;
          end
          lp_claim_wait <= lp_claim_wait + 1;
        end
        if (lp_ack && lp_req) begin
          if (lp_age >= lp_len) begin
            lp_req  <= 1'b0;
            lp_open <= 1'b0;
            lp_wake <= lp_late ? (chance(500) ? 0 : $urandom_range(1, 2)) : $urandom_range(8, 16);
          end else if (lp_age >= lp_drain) begin
            lp_open <= 1'b1;
          end
        end

        // the request sometimes falls a few cycles after a batch and its
        // acknowledge soon after, while the batch still starts up. Half of
        // them fall in the next cycle and wake at once, which lets the
        // chasing ctrlupd open inside the start-up.
        if (lp_open && lp_req && batch_start && !lp_late && chance(600)) begin
          lp_len  <= lp_age + (chance(500) ? 1 : $urandom_range(2, 4));
          lp_late <= 1'b1;
        end

        // the released acknowledge waits for the stream
        if (lp_ack && !lp_req) begin
          if (lp_wake > 0) begin
            lp_wake <= lp_wake - 1;
          end else if (!apply_busy) begin
            lp_ack <= 1'b0;
            lp_claim_q <= 1'b0;
            lp_late <= 1'b0;
            ctrl_chase <= lp_late && chance(900);
          end
        end
      end
    end
  end

  // initialization and frequency change

  always @(posedge clk) begin
    if (!rst_n) begin
      init_window <= 1'b1;
      init_left <= 1200;
      freq_claim <= 1'b0;
      freq_active <= 1'b0;
      freq_len <= 0;
      init_cut <= 1'b0;
    end else begin
      if (owner == `FMP_OWNER_NONE) init_cut <= 1'b0;
      if (init_left > 0 && (mode == MODE_RUDE || mode == MODE_CLAIMS) && owner ==
          `FMP_OWNER_FREQ
          && playing && chance(
              300
          )) begin
        // initialization ends in the middle of a measurement
        init_left <= 0;
        init_window <= 1'b0;
        init_cut <= 1'b1;
        count_init_cut <= count_init_cut + 1;
      end else if (init_left > 0) begin
        init_left <= init_left - 1;
        if (init_left == 1) init_window <= 1'b0;
      end else if (!freq_claim) begin
        if ((chance(
                mode == MODE_CLAIMS ? 2 : 0
            ) && chance(
                100
            )) || (mode == MODE_CLAIMS && (upd_busy || mstr_busy) && !phy_win_open &&
                   !win_release && chance(
                10
            )) || (mode == MODE_CLAIMS && (phy_win_open || ctrlupd_win_open || train_go) && chance(
                4
            ))) begin
          freq_claim <= 1'b1;
          freq_len   <= $urandom_range(40, 200);
        end
      end else if (freq_grant && !freq_active && !init_window) begin
        freq_active <= 1'b1;
        init_window <= 1'b1;
        count_freq_grants <= count_freq_grants + 1;
      end else if (freq_active && init_window) begin
        if (freq_len > 0) freq_len <= freq_len - 1;
        else init_window <= 1'b0;
      end else if (freq_active && !apply_busy) begin
        freq_active <= 1'b0;
        freq_claim  <= 1'b0;
      end
    end
  end

  // refresh seen by the command monitor
  always @(posedge clk) begin
    if (!rst_n) refresh_seen <= 1'b0;
    else refresh_seen <= chance(3) != 0;
  end

  // enables switched at safe points, as the register block commits them
  always @(posedge clk) begin
    if (rst_n && safe_point && (mode == MODE_LEGAL || mode == MODE_RUDE) && chance(
            1
        ) && chance(
            100
        )) begin
      cfg_refresh_align_en <= !cfg_refresh_align_en;
      if (mode == MODE_RUDE) cfg_phymstr_esc_en <= !cfg_phymstr_esc_en;
      if (mode == MODE_LEGAL) begin
        cfg_rdc_len <= chance(100) ? 16'd0 : 16'($urandom_range(4, 20));
        cfg_vref_len <= chance(100) ? 16'd0 : 16'($urandom_range(4, 20));
        cfg_rdc_en <= 1'($urandom_range(0, 1));
        cfg_osc_en <= 1'($urandom_range(0, 1));
        cfg_vref_en <= 1'($urandom_range(0, 1));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) worst_latency_clear <= 1'b0;
    else worst_latency_clear <= chance(1) != 0 && chance(100) != 0;
  end

  // reference model of the policy at owner NONE
  localparam int DEC_NONE = 0;
  localparam int DEC_FREQ = 1;
  localparam int DEC_MSTR = 2;
  localparam int DEC_CODE = 3;
  localparam int DEC_MEAS = 4;
  localparam int DEC_CTRL = 5;
  localparam int DEC_LP = 6;

  task automatic policy_check();
    logic hard_hit;
    logic soft_hit;
    logic meas_ok;
    logic esc;
    logic busy;
    logic meas_flag_ok;
    logic meas_ready;
    logic meas_hold;
    logic train_ready;
    logic train_hold;
    logic retrain_ok;
    logic retrain_flag_ok;
    int   retrain_limit;
    int   meas_span;
    int   flag_age;
    logic flag_any;
    flag_age  = hist_oldest[FLAG_LAG];
    flag_any  = hist_any[FLAG_LAG];
    hard_hit  = flag_any && flag_age >= cfg_age_hard;
    soft_hit  = flag_any && flag_age >= cfg_age_soft;
    meas_span = int'(cfg_tphyupd_window[cfg_phyupd_meas_type*`FMP_TIMER_W+:`FMP_TIMER_W]);
    if (int'(cfg_retry_gap) > meas_span) meas_span = int'(cfg_retry_gap);
    meas_limit = int'(cfg_age_hard) - int'(cfg_tphyupd_resp) - meas_span - 2 *
    `FMP_RELEASE_MARGIN
    - LIMIT_MARGIN;
    meas_flag_ok = !flag_any || (meas_limit >= 0 && flag_age < meas_limit);
    meas_ok = meas_flag_ok && !(meas_limit < 0 && (|(unit_dirty | unit_inflight)));
    esc = esc_en_prev && (|at_max_prev);

    // a retrain's phymstr waits for every pending unit below the retrain
    // limit, taken in by the flag lag as the measurement limit is
    retrain_limit = int'(cfg_age_hard) - int'(cfg_tphymstr_resp) - `FMP_PHYMSTR_HANDSHAKE - LIMIT_MARGIN;
    retrain_flag_ok = !flag_any || (retrain_limit > 0 && flag_age < retrain_limit);
    retrain_ok = !retrain_active
        || (retrain_flag_ok && !(retrain_limit <= 0 && (|(unit_dirty | unit_inflight))));
    busy = upd_busy || mstr_busy || ctrl_request;

    // hard-age condition: a lane at AGE_HARD, a due measurement phyupd or a
    // training program waiting for phymstr, the last two judged on the
    // previous cycle's terms
    meas_ready = (|model_ready) && !(meas_limit < 0 && (|(unit_dirty | unit_inflight))) && upd_ready;
    meas_hold = due_prev && meas_age_prev >= cfg_meas_age_hard && meas_flag_ok && meas_ready_prev;
    train_ready = train_wanted_model && mstr_ready;
    train_hold = train_ready_prev;
    hard_age_model = hard_hit || meas_hold || train_hold;
    if (hard_age !== hard_age_model)
      fail($sformatf("hard_age %0d, model %0d (lane %0d, measurement %0d, training %0d)", hard_age,
                     hard_age_model, hard_hit, meas_hold, train_hold));
    meas_ready_prev = meas_ready;
    train_ready_prev = train_ready;

    // a granted ctrlupd shows no owner until its acknowledge
    if (expect_owner_valid && expected_owner == `FMP_OWNER_CTRLUPD) begin
      if (!ctrlupd_grant || owner != (ctrl_ack ? `FMP_OWNER_CTRLUPD : `FMP_OWNER_NONE))
        fail($sformatf("owner %0d grant %0d after a ctrlupd decision", owner, ctrlupd_grant));
    end else if (expect_owner_valid && owner != expected_owner)
      fail($sformatf("owner %0d after the decision, model %0d", owner, expected_owner));

    decision = DEC_NONE;
    if (owner == `FMP_OWNER_NONE && !ctrlupd_grant) begin
      if (init_window || freq_claim) decision = DEC_FREQ;
      else if ((esc || (train_wanted_model && train_hold && retrain_ok)) && mstr_ready && !busy)
        decision = DEC_MSTR;
      else if ((hard_hit || ca_dirty_any || (refresh_prev && align_en_prev && soft_hit)) && upd_ready && !busy)
        decision = DEC_CODE;
      else if (meas_hold && meas_ready && !busy) decision = DEC_MEAS;
      else if (ctrlupd_claim && !upd_busy && !mstr_busy) decision = DEC_CTRL;
      else if (lp_claim && !upd_busy && !mstr_busy && !(ctrl_req && !ctrl_req_prev)) decision = DEC_LP;
      if (!init_window && !freq_claim && ctrl_request && upd_ready && !upd_busy && !mstr_busy
          && (hard_hit || (esc && mstr_ready)))
        count_blocked++;

      if (upd_start != (decision == DEC_CODE || decision == DEC_MEAS))
        fail($sformatf("upd_start %0d, model decision %0d", upd_start, decision));
      if (mstr_start != (decision == DEC_MSTR))
        fail($sformatf("mstr_start %0d, model decision %0d", mstr_start, decision));
      if (decision == DEC_CODE && upd_type != cfg_phyupd_code_type) fail("code phyupd type");
      if (decision == DEC_MEAS && upd_type != cfg_phyupd_meas_type) fail("measurement phyupd type");
      if (decision == DEC_CODE && !hard_hit && !ca_dirty_any) count_refresh_raise++;
      if (decision == DEC_CODE && !hard_hit && ca_dirty_any) count_ca_raise++;
      if (!esc && train_wanted_model && train_hold && !retrain_ok && mstr_ready && !busy) count_retrain_held++;
      if (lp_held_refused && decision == DEC_CODE) count_code_over_lp++;
      if (lp_held_refused && decision == DEC_MEAS) count_meas_over_lp++;
      if (lp_held_refused && decision == DEC_MSTR && !esc) count_train_over_lp++;
      count_dec[decision]++;
      expect_owner_valid <= 1'b1;
      case (decision)
        DEC_FREQ: expected_owner <= `FMP_OWNER_FREQ;
        DEC_MSTR: expected_owner <= `FMP_OWNER_PHYMSTR;
        DEC_CODE, DEC_MEAS: expected_owner <= `FMP_OWNER_PHYUPD;
        DEC_CTRL: expected_owner <= `FMP_OWNER_CTRLUPD;
        DEC_LP: expected_owner <= `FMP_OWNER_LOWPOWER;
        default: expected_owner <= `FMP_OWNER_NONE;
      endcase
    end else begin
      expect_owner_valid <= 1'b0;
      if (upd_start || mstr_start) fail("request raised while an owner holds the interface");
    end
    if (prev_upd_start && ctrl_req && ctrl_age == 0 && ctrlupd_claim && !ctrl_ack)
      count_snipe_hits++;

    // a controller request that no engine claims, timed to rise in the cycle
    // a hard lane would raise phyupd
    bare_aim <= mode != MODE_STALL && owner == `FMP_OWNER_NONE && upd_ready && hist_any[FLAG_LAG-2]
        && hist_oldest[FLAG_LAG-2] >= cfg_age_hard && !(hist_any[FLAG_LAG-1]
        && hist_oldest[FLAG_LAG-1] >= cfg_age_hard) && !init_window && !freq_claim && chance(
        500
    );

    // low-power requests aimed at the hard-age condition or a dirty CA unit
    // while another request or owner holds the raise back
    lp_aim <= (hard_age_model || ca_dirty_any) && owner != `FMP_OWNER_LOWPOWER
        && (owner != `FMP_OWNER_NONE || ctrl_req || bare_req) && !init_window && !freq_claim;

    // a ctrlupd request timed to rise in the cycle the phyupd request rises,
    // one cycle after the raise
    snipe <= mode == MODE_CLAIMS && owner == `FMP_OWNER_NONE && !ctrl_req && !ctrl_ack
        && !ctrlupd_claim && !lp_req && upd_ready && hist_any[FLAG_LAG-1]
        && hist_oldest[FLAG_LAG-1] >= cfg_age_hard && !(hist_any[FLAG_LAG]
        && hist_oldest[FLAG_LAG] >= cfg_age_hard) && !init_window && !freq_claim
        && !(|model_at_max);
  endtask

  // reference model of the timer bank

  function automatic int sat_age(input longint value);
    return (value > AGE_SAT) ? AGE_SAT : int'(value);
  endfunction

  function automatic logic tick(input longint pace, input int exponent);
    longint mask;
    mask = (exponent >= `FMP_PACE_W) ? ((64'd1 << `FMP_PACE_W) - 1) : ((64'd1 << exponent) - 1);
    return ((pace & mask) == 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_UNITS; i++) begin
        start_cycle[i] = cycle + 1;
        redirty_cycle[i] = cycle + 1;
        redirty_run[i] = 1'b0;
        model_age[i] = 0;
      end
      model_at_max = '0;
      model_latency_err = 1'b0;
      model_worst = 0;
      model_worst_low = 0;
      served_hist[0] = 0;
      served_hist[1] = 0;
      last_served_or_clear = cycle;
      pace_start = cycle + 1;
      model_rdc_due = 1'b0;
      model_osc_due = 1'b0;
      model_vref_due = 1'b0;
      model_meas_age = 0;
      for (int h = 0; h < HIST; h++) begin
        hist_oldest[h] = 0;
        hist_any[h] = 1'b0;
      end
      at_max_prev = '0;
      expect_owner_valid <= 1'b0;
      refresh_prev = 1'b0;
      esc_en_prev = 1'b0;
      align_en_prev = 1'b0;
      due_prev = 1'b0;
      meas_age_prev = 0;
      snipe <= 1'b0;
      bare_aim <= 1'b0;
      lp_aim <= 1'b0;
      meas_ready_prev = 1'b0;
      train_ready_prev = 1'b0;
    end else begin
      logic [NUM_UNITS-1:0] pending;
      logic [NUM_UNITS-1:0] at_max_next;
      int oldest;
      logic any;
      pending = unit_dirty | unit_inflight;

      // compare this cycle's outputs
      for (int i = 0; i < NUM_UNITS; i++) begin
        model_age[i] = sat_age(cycle - start_cycle[i]);
        if (unit_age[i*AGE_W+:AGE_W] != model_age[i])
          fail($sformatf("unit %0d age %0d, model %0d", i, unit_age[i*AGE_W+:AGE_W], model_age[i]));
      end
      if (unit_at_max != model_at_max)
        fail($sformatf("at-max flags %h, model %h", unit_at_max, model_at_max));
      if (pace_count != `FMP_PACE_W'(cycle - pace_start))
        fail($sformatf("pace_count %0d, model %0d", pace_count, cycle - pace_start));

      // escalations, apart from those of CA units left dirty in a residency
      if (mstr_start && !train_wanted_model && !ca_lp_strict && (at_max_prev & ~waited_lp) == '0)
        count_esc_lp++;
      else if (mstr_start && !train_wanted_model) count_escalations++;

      // the raise rule of a retrain, on the ages themselves
      if (mstr_start && retrain_active && !(esc_en_prev && (|at_max_prev))) begin
        count_retrain_raise++;
        if (|pending) count_retrain_over++;
        for (int i = 0; i < NUM_UNITS; i++) begin
          if (pending[i] && model_age[i] >= int'(cfg_age_hard) - int'(cfg_tphymstr_resp) - `FMP_PHYMSTR_HANDSHAKE)
            fail($sformatf("retrain raised with unit %0d at age %0d", i, model_age[i]));
        end
      end
      if (latency_err != model_latency_err) fail("latency_err differs from the model");
      if (rdc_due != model_rdc_due) fail("rdc_due differs from the model");
      if (osc_due != model_osc_due) fail("osc_due differs from the model");
      if (vref_due != model_vref_due) fail("vref_due differs from the model");
      if (meas_age != model_meas_age)
        fail($sformatf("meas_age %0d, model %0d", meas_age, model_meas_age));
      if (cycle - last_served_or_clear > 5 && worst_latency != model_worst
          && worst_latency != model_worst_low)
        fail($sformatf("worst_latency %0d, model %0d or %0d", worst_latency, model_worst_low,
                       model_worst));

      // oldest pending age, kept for the policy model
      oldest = 0;
      any = 1'b0;
      for (int i = 0; i < NUM_UNITS; i++) begin
        if (pending[i]) begin
          any = 1'b1;
          if (model_age[i] > oldest) oldest = model_age[i];
        end
      end
      for (int h = HIST - 1; h > 0; h--) begin
        hist_oldest[h] = hist_oldest[h-1];
        hist_any[h] = hist_any[h-1];
      end
      hist_oldest[0] = oldest;
      hist_any[0] = any;
      policy_check();

      // advance to the next cycle
      at_max_next = '0;
      served_now  = 0;
      for (int i = 0; i < NUM_UNITS; i++) begin
        longint redirty_from;
        redirty_from = redirty_run[i] ? redirty_cycle[i] : cycle;
        if (unit_dirty[i] && unit_inflight[i] && !redirty_run[i]) redirty_cycle[i] = cycle;
        redirty_run[i] = unit_dirty[i] && unit_inflight[i];
        at_max_next[i] = pending[i] && model_age[i] >= cfg_age_max;
        if (unit_served[i]) begin
          if (model_age[i] > served_now) served_now = model_age[i];
          if (waited_lp[i] && !ca_lp_strict) begin
            if (model_age[i] > max_lp_latency) max_lp_latency = model_age[i];
          end else if (model_age[i] > max_served_latency) begin
            max_served_latency = model_age[i];
          end
          if (debug && model_age[i] > debug)
            $display("cycle %0d served lane %0d age %0d owner %0d", cycle, i, model_age[i], owner);
          last_served_or_clear = cycle;
        end
        if (!pending[i]) start_cycle[i] = cycle + 1;
        else if (unit_served[i]) start_cycle[i] = unit_dirty[i] ? redirty_from : cycle + 1;
        if (!pending[i] || unit_served[i]) waited_lp[i] = 1'b0;
        if (i >= NUM_LANES && unit_dirty[i] && owner == `FMP_OWNER_LOWPOWER) waited_lp[i] = 1'b1;
      end
      // a clear comes with its write and keeps the latencies served in that
      // cycle and the one before, which show from the next cycle on
      if (worst_latency_clear) begin
        model_worst = served_now;
        if (served_hist[0] > model_worst) model_worst = served_hist[0];
        model_worst_low = model_worst;
        last_served_or_clear = cycle;
      end else begin
        if (served_now > model_worst) model_worst = served_now;
        if (served_now > model_worst_low) model_worst_low = served_now;
      end
      served_hist[1] = served_hist[0];
      served_hist[0] = served_now;
      model_latency_err = |(at_max_next & ~model_at_max);
      at_max_prev = model_at_max;
      model_at_max = at_max_next;
      refresh_prev = refresh_seen;
      esc_en_prev = cfg_phymstr_esc_en;
      align_en_prev = cfg_refresh_align_en;
      due_prev = rdc_due || osc_due || vref_due;
      meas_age_prev = meas_age;

      if (!(model_rdc_due || model_osc_due || model_vref_due)) model_meas_age = 0;
      else if (!lowpower_active && model_meas_age < AGE_SAT) model_meas_age++;
      // the rollover is seen two cycles after the counter passes zero
      if (!cfg_rdc_en) model_rdc_due = 1'b0;
      else if (cycle - 1 >= pace_start && tick(cycle - 1 - pace_start, rdc_interval_exp))
        model_rdc_due = 1'b1;
      else if (rdc_meas_served) model_rdc_due = 1'b0;
      if (!cfg_osc_en) model_osc_due = 1'b0;
      else if (cycle - 1 >= pace_start && tick(cycle - 1 - pace_start, osc_interval_exp))
        model_osc_due = 1'b1;
      else if (osc_meas_served) model_osc_due = 1'b0;
      if (!cfg_vref_en) model_vref_due = 1'b0;
      else if (cycle - 1 >= pace_start && tick(cycle - 1 - pace_start, vref_interval_exp))
        model_vref_due = 1'b1;
      else if (vref_meas_served) model_vref_due = 1'b0;
    end
  end

  // window contents

  always @(posedge clk) begin
    if (!rst_n) begin
      win_batches <= 0;
      win_closes <= 0;
      win_meas <= 0;
      win_opened <= 1'b0;
      win_meas_kind <= 1'b0;
      seen_age_sat <= 1'b0;
      seen_meas_sat <= 1'b0;
      seen_due_off <= 1'b0;
      release_wait <= 0;
      withdraw_wait <= 0;
      owner_prev <= `FMP_OWNER_NONE;
    end else begin
      owner_prev <= owner;
      if (upd_start) win_meas_kind <= (upd_type == cfg_phyupd_meas_type);
      if (owner != owner_prev) begin
        // a window that opened ends with one win_close
        if ((owner_prev == `FMP_OWNER_PHYUPD || owner_prev ==
            `FMP_OWNER_PHYMSTR
            || owner_prev == `FMP_OWNER_CTRLUPD) && win_opened && win_closes != 1)
          fail($sformatf("window of owner %0d closed %0d times", owner_prev, win_closes));
        // a ctrlupd window shows its owner from the acknowledge, so the
        // events of that cycle count
        win_batches <= batch_start ? 1 : 0;
        win_closes <= win_close ? 1 : 0;
        win_meas <= (|go_rise) ? 1 : 0;
        win_opened <= ctrlupd_win_open;
      end else begin
        if (batch_start) win_batches <= win_batches + 1;
        if (win_close) win_closes <= win_closes + 1;
        if (|go_rise) win_meas <= win_meas + 1;
        // a window acknowledged after the withdrawal carries no work
        if ((owner_phy && phy_win_open && !win_release) || ctrlupd_win_open) win_opened <= 1'b1;
      end

      case (owner)
        `FMP_OWNER_PHYUPD: begin
          if (win_meas_kind && batch_start) fail("code batch in a measurement phyupd");
          if (!win_meas_kind && any_win_go)
            fail("measurement in a code-batch phyupd");
          if (!win_meas_kind && batch_start && win_batches != 0) fail("second batch in a phyupd");
        end
        `FMP_OWNER_PHYMSTR, `FMP_OWNER_CTRLUPD: begin
          if (batch_start && win_meas != 0) fail("code batch after measurements");
          if (batch_start && win_batches != 0) fail("second batch in one window");
        end
        `FMP_OWNER_LOWPOWER: begin
          if (any_win_go || meas_grant) fail("measurement in a low-power window");
        end
        `FMP_OWNER_FREQ: begin
          // measurements during initialization, none in a frequency change
          if (meas_grant && !init_only && !train_active && !train_go)
            fail("measurement grant outside initialization");
          if (any_win_go && (freq_claim || freq_active))
            fail("measurement in a frequency change");
          if (batch_start && any_win_go) fail("code batch during a measurement");
          if (|go_rise) count_init_meas <= count_init_meas + 1;
        end
        default: ;
      endcase

      // release once the work of a phyupd window is done
      if (owner_phy && phy_win_open && !win_release && !apply_busy && !inj_busy
          && !any_win_go && !train_go && !train_active && win_batches > 0)
        release_wait <= release_wait + 1;
      else release_wait <= 0;
      if (release_wait > 12) fail("window work done but not released");

      // a frequency change withdraws an unacknowledged request
      if (owner_phy && freq_claim && !win_opened && !phy_win_open && (upd_busy || mstr_busy)
          && !win_release)
        withdraw_wait <= withdraw_wait + 1;
      else withdraw_wait <= 0;
      if (withdraw_wait > 2) fail("unacknowledged request not withdrawn for a frequency change");

      if (latency_err) count_latency_err <= count_latency_err + 1;
      for (int i = 0; i < NUM_UNITS; i++) begin
        if (unit_age[i*AGE_W+:AGE_W] == AGE_SAT) seen_age_sat <= 1'b1;
      end
      if (meas_age == AGE_SAT) seen_meas_sat <= 1'b1;
      if (!cfg_rdc_en || !cfg_osc_en || !cfg_vref_en) seen_due_off <= 1'b1;
      if (latency_err && cfg_phymstr_esc_en) count_latency_err_esc <= count_latency_err_esc + 1;

      // measurements start only in an open window and end before the release
      if (|go_rise) begin
        if (!dram_window && !cut_seen) fail("measurement started outside an open window");
      end
      // a frequency change releases the window under an aborted sequence
      if (win_release && inj_busy && !freq_claim) fail("window released while the injector is busy");
    end
  end

  // training phase: only in a phymstr window or initialization, after the
  // batch and before measurements, with no stream and no measurement
  always @(posedge clk) begin
    if (!rst_n) begin
      win_trained <= 1'b0;
      abort_wait <= 0;
      release_late <= 0;
    end else begin
      if (owner != owner_prev) win_trained <= 1'b0;
      else if (train_go) win_trained <= 1'b1;
      if (train_go) begin
        if (!((owner == `FMP_OWNER_PHYMSTR && phy_win_open) || (owner == `FMP_OWNER_FREQ && init_window)))
          fail("train_go outside a phymstr window or initialization");
        if (apply_busy) fail("train_go while the apply stream runs");
        if (any_win_go) fail("train_go during a measurement");
        if (freq_claim && freq_prev && !train_active && !train_end) fail("training started under a frequency change");
      end
      if ((train_active || train_go) && batch_start) fail("code batch during training");
      if (train_active && (|go_rise))
        fail("measurement started during training");
      if (owner == `FMP_OWNER_PHYMSTR && win_trained && batch_start) fail("code batch after training");
      if (owner == `FMP_OWNER_PHYMSTR && train_go && !win_trained && win_meas != 0)
        fail("training after measurements");
      if (train_active && !train_go && ((owner == `FMP_OWNER_PHYMSTR && phy_win_open)
          || (owner == `FMP_OWNER_FREQ && init_window)))
        fail("train_go fell with the window open");

      // a frequency change closes an open PHY or ctrlupd window once its work
      // in progress has stopped
      if (freq_claim && ((owner_phy && phy_win_open && !win_release)
          || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open && !ctrlupd_release))
          && !apply_busy && !train_active && !train_go && !playing && !any_win_go)
        abort_wait <= abort_wait + 1;
      else abort_wait <= 0;
      if (abort_wait > 8)
        fail($sformatf("window kept open under a frequency change, owner %0d phase %0d",
                       owner, u_upd_arbiter.phase_reg));
      if (freq_claim && !freq_prev && ((owner_phy && phy_win_open) || ctrlupd_win_open))
        count_freq_abort <= count_freq_abort + 1;

      // the release follows the last lane in flight at once and never waits for a tracker
      if (freq_claim && ((owner_phy && phy_win_open && !win_release)
          || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open && !ctrlupd_release))
          && unit_inflight == '0 && !train_active && !train_go)
        release_late <= release_late + 1;
      else release_late <= 0;
      if (release_late > 1)
        fail($sformatf("window with no lane in flight not released under a frequency change, owner %0d phase %0d",
                       owner, u_upd_arbiter.phase_reg));
      if (freq_claim && !freq_prev && ((owner_phy && phy_win_open) || ctrlupd_win_open)
          && (playing || any_win_go || inj_busy))
        count_freq_meas <= count_freq_meas + 1;
      if (freq_claim && freq_prev && (batch_start || (|go_rise))
          && owner != `FMP_OWNER_FREQ && owner != `FMP_OWNER_LOWPOWER)
        fail($sformatf("window work started under a frequency change, owner %0d phase %0d batch %0d",
                       owner, u_upd_arbiter.phase_reg, batch_start));
    end
    freq_prev <= freq_claim;
  end

  // event and error outputs

  always @(posedge clk) begin
    if (rst_n) begin
      // the flags follow the engine's timeout in the same cycle
      if (err_phyupd_timeout != (upd_timeout && !eng_meas))
        fail("err_phyupd_timeout differs from the engine's timeout");
      if (err_meas_timeout != (upd_timeout && eng_meas))
        fail("err_meas_timeout differs from the engine's timeout");
      if (win_event != (prev_upd_start || prev_mstr_start || prev_ctrl_open_event))
        fail("win_event differs from one pulse per raised request or ctrlupd window");
      if (owner !=
          `FMP_OWNER_FREQ
          && safe_point !=
              (owner == `FMP_OWNER_NONE && !upd_busy && !mstr_busy && !inj_busy && !apply_busy))
        fail("safe_point");
      if (owner == `FMP_OWNER_FREQ && safe_point
          && !(init_only && !inj_busy && !apply_busy && !any_win_go))
        fail("safe_point in FREQ outside a quiet initialization");
      if (ctrlupd_work != work_model) fail("ctrlupd_work differs from the fit model");
      if (owner == `FMP_OWNER_FREQ && win_budget != {`FMP_BUDGET_W{1'b1}}) fail("budget in FREQ");
      if (owner_phy && int'(win_budget) > prev_remaining - `FMP_RELEASE_MARGIN - 1 && win_budget != 0)
        fail("phy window budget above the remaining time less the margin");
    end
    prev_rdc_go <= rdc_meas_go;
    prev_osc_go <= osc_meas_go;
    prev_vref_go <= vref_meas_go;
    prev_upd_start <= upd_start;
    prev_mstr_start <= mstr_start;
    prev_owner_none <= (owner == `FMP_OWNER_NONE);
    ctrl_req_prev <= ctrl_req;
    prev_ctrl_open_event <= owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open && !ctrl_opened;
    ctrl_opened <= owner == `FMP_OWNER_CTRLUPD && (ctrl_opened || ctrlupd_win_open);
    prev_remaining <= int'(phy_win_remaining);
  end

  // the apply stream is idle with no lane or CA unit in flight and no batch
  // in its first seven cycles
  wire apply_idle_model = !apply_busy && !(|lane_inflight) && !(|ca_inflight) && since_batch > 7;

  // A ctrlupd grant keeps the point until its window starts work: the window
  // opens with the stream idle, a frequency change takes the claim, or a
  // window that opened while the stream was busy falls.
  logic ctrl_started;
  logic ctrl_open_seen;
  wire ctrl_start_now = (ctrlupd_win_open && apply_idle_model) || freq_claim
      || (ctrl_open_seen && !ctrlupd_win_open);
  wire point_hold_model = ctrlupd_grant && !ctrl_started;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_started <= 1'b0;
      ctrl_open_seen <= 1'b0;
    end else begin
      ctrl_started <= ctrlupd_grant && (ctrl_started || ctrl_start_now);
      ctrl_open_seen <= ctrlupd_grant && !ctrl_started && (ctrl_open_seen || ctrlupd_win_open);
    end
  end

  // due point: each measurement's need over all ranks and its start-up, one
  // cycle after the configuration, then the set of ready trackers and the
  // sum of their needs, one cycle after that
  int need_model[3];
  logic [2:0] need_ok_model;
  int sum_model;
  logic [2:0] point_model;
  wire [2:0] point_ready = model_ready & point_model;
  wire [2:0] point_first = point_ready & (~point_ready + 3'd1);
  wire [2:0] point_next_model = point_hold_model ? point_model : model_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 3; t++) need_model[t] <= (1 << (`FMP_TIMER_W + 2)) - 1;
      need_ok_model <= '0;
      sum_model <= 0;
      point_model <= '0;
    end else begin
      int sum;
      need_model[0] <= NUM_RANKS * int'(cfg_rdc_len) + MEAS_LAG;
      need_model[1] <= int'(osc_meas_need) + MEAS_LAG;
      need_model[2] <= NUM_RANKS * int'(cfg_vref_len) + MEAS_LAG;
      need_ok_model <= {cfg_vref_len != 0, osc_meas_need != 0, cfg_rdc_len != 0};
      sum = 0;
      for (int t = 0; t < 3; t++) if (point_next_model[t]) sum += need_model[t];
      point_model <= point_next_model;
      sum_model <= sum;
    end
  end

  // a rise of a slot length or of the oscillator need makes a point with
  // that tracker no work in the cycle of the rise and the next one
  logic [`FMP_TIMER_W-1:0] osc_need_prev;
  logic [`FMP_SEQ_LEN_W-1:0] rdc_len_prev;
  logic [`FMP_SEQ_LEN_W-1:0] vref_len_prev;
  logic [2:0] rise_prev;
  wire [2:0] rise_now = {cfg_vref_len > vref_len_prev, osc_meas_need > osc_need_prev, cfg_rdc_len > rdc_len_prev};
  wire point_stale = |(point_model & (rise_now | rise_prev));

  always @(posedge clk) begin
    if (!rst_n) begin
      osc_need_prev <= '1;
      rdc_len_prev <= '1;
      vref_len_prev <= '1;
      rise_prev <= '0;
    end else begin
      osc_need_prev <= osc_meas_need;
      rdc_len_prev <= cfg_rdc_len;
      vref_len_prev <= cfg_vref_len;
      rise_prev <= rise_now;
    end
  end

  // ctrlupd fit against the room of this cycle, so that a commit of
  // T_CTRLUPD.MAX just before a request is seen by its claim
  assign work_model = apply_idle_model && (((|lane_dirty) && int'(ctrlupd_room) >= CODE_NEED)
      || (ca_dirty_any && int'(ctrlupd_room) >= CA_NEED)
      || ((|(point_ready & need_ok_model)) && !point_stale && int'(ctrlupd_room) >= sum_model));

  // whole due point: the first measurement of a window starts only when the
  // sum of the due point fits the remaining window, and each tracker of the
  // point follows the one before as long as the window can take it
  int remaining_now;
  assign remaining_now = (owner == `FMP_OWNER_CTRLUPD) ? int'(ctrlupd_remaining) : int'(phy_win_remaining);
  logic [2:0] owed;
  int running_for;
  logic [2:0] point_ready_q;
  logic [2:0] point_first_q;
  int sum_q;
  int remaining_q;
  logic follow_due;
  logic [2:0] follow_which;
  int points_started;
  int points_whole[4];
  int points_cut;
  int ran_in_window;

  function automatic int index_of(input logic [2:0] onehot);
    return onehot[0] ? 0 : onehot[1] ? 1 : 2;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      running_for <= -1;
      follow_due <= 1'b0;
      follow_which <= '0;
      ran_in_window <= 0;
    end else begin
      logic [2:0] owed_next;
      logic [2:0] waiting;
      int running_next;
      owed_next = owed;
      running_next = running_for;
      if (owner_changed) begin
        if (running_for >= 0 && ran_in_window > 0) points_whole[ran_in_window]++;
        if (owed != 0) points_cut++;
        owed_next = '0;
        running_next = -1;
        ran_in_window <= 0;
      end else if (owner != `FMP_OWNER_FREQ && (|go_rise)) begin
        if (running_for < 0) begin
          points_started++;
          if (go_rise != point_first_q)
            fail($sformatf("first measurement %b of a window, due point %b", go_rise, point_ready_q));
          if (sum_q > remaining_q)
            fail($sformatf("due point of need %0d started with %0d cycles left", sum_q, remaining_q));
          owed_next = point_ready_q & ~go_rise;
        end else begin
          if (!follow_due || go_rise != follow_which)
            fail($sformatf("measurement %b started, expected %b (follow %0d)", go_rise, follow_which, follow_due));
          owed_next = owed & ~go_rise;
        end
        running_next = index_of(go_rise);
        ran_in_window <= ran_in_window + 1;
      end else if (follow_due) begin
        fail($sformatf("measurement %b of the due point did not follow", follow_which));
      end

      // the running measurement ends; the next one of the point follows at once
      waiting = owed_next & model_ready;
      follow_due <= 1'b0;
      if (!owner_changed && owner != `FMP_OWNER_FREQ && running_next >= 0 && meas_end[running_next]
          && (|waiting) && dram_window && remaining_now > `FMP_RELEASE_MARGIN + 4 && !freq_claim
          && !win_release && !ctrlupd_release) begin
        follow_due <= 1'b1;
        follow_which <= waiting & (~waiting + 3'd1);
      end
      owed <= owed_next;
      running_for <= running_next;
    end
    point_ready_q <= point_ready;
    point_first_q <= point_first;
    sum_q <= sum_model;
    remaining_q <= remaining_now;
  end

  // the start-up of a batch (its first beat at most six cycles after
  // batch_start) is over before any new batch, measurement or training,
  // also when its window has ended
  always @(posedge clk) begin
    if (!rst_n) begin
      since_batch <= 1000;
      prev_train_go <= 1'b0;
    end else begin
      since_batch <= batch_start ? 1 : (since_batch < 1000 ? since_batch + 1 : since_batch);
      prev_train_go <= train_go;
      if (since_batch <= 6 && batch_start) fail("batch_start while the previous batch starts up");
      if (since_batch <= 6 && ((|go_rise) || (train_go && !prev_train_go)))
        fail("measurement or training started while a batch starts up");
      if (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open && !ctrl_opened
          && (apply_busy || since_batch <= 7))
        count_ctrl_settling <= count_ctrl_settling + 1;
    end
  end

  // initialization: owner FREQ from reset, commits possible, and a window
  // cut under a measurement still ends
  always @(posedge clk) begin
    if (!rst_n) begin
      after_reset <= 1'b1;
      cut_wait <= 0;
    end else begin
      after_reset <= 1'b0;
      if (after_reset && owner != `FMP_OWNER_FREQ)
        fail("owner not FREQ in the first cycle after reset");
      if (owner == `FMP_OWNER_FREQ && safe_point) count_init_safe <= count_init_safe + 1;
      if (cut_seen && owner != `FMP_OWNER_NONE) cut_wait <= cut_wait + 1;
      else cut_wait <= 0;
      if (cut_wait == 64) fail("owner not released after its window fell under a measurement");
    end
  end

  // escalation at AGE_MAX
  always @(posedge clk) begin
    if (!rst_n) esc_wait <= 0;
    else if (((cfg_phymstr_esc_en && (|unit_at_max)) || (train_wanted_model && !retrain_active))
             && owner == `FMP_OWNER_NONE && mstr_ready
             && !init_window && !freq_claim && !ctrl_request)
      esc_wait <= esc_wait + 1;
    else esc_wait <= 0;
    if (esc_wait > 3) fail("lane at AGE_MAX or a training program without a phymstr request");
  end

  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = MODE_LEGAL;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("debug=%d", debug)) debug = 0;
    if (!$value$plusargs("debug_from=%d", debug_from)) debug_from = 0;
    if (!$value$plusargs("debug_to=%d", debug_to)) debug_to = 0;
    late_served_mode = 1'($urandom_range(0, 1));
    cfg_age_max = 700;
    cfg_age_hard = 480;
    cfg_age_soft = 240;
    cfg_meas_age_hard = 200;
    cfg_phyupd_code_type = 2'd0;
    cfg_phyupd_meas_type = 2'd1;
    cfg_tphyupd_resp = 24;
    // short code windows in the claims mode, so that a batch outruns its budget
    cfg_tphyupd_window = {16'd200, 16'd40, 16'd120, (mode == MODE_CLAIMS) ? 16'd36 : 16'd80};
    cfg_phymstr_esc_en = 1'b1;
    cfg_refresh_align_en = 1'b1;
    cfg_rdc_en = 1'b1;
    cfg_osc_en = 1'b1;
    cfg_vref_en = 1'b1;
    cfg_rdc_len = 16'd12;
    cfg_vref_len = 16'd10;
    rdc_interval_exp = (mode == MODE_CLAIMS) ? 6 : 9;
    osc_interval_exp = 10;
    vref_interval_exp = 11;
    mstr_resp = 32;
    cfg_tphymstr_resp = `FMP_TIMER_W'(mstr_resp);
    if (!$value$plusargs("ca_rate=%d", ca_rate)) ca_rate = 0;
    if (!$value$plusargs("retrain=%d", retrain_pct)) retrain_pct = 0;
    count_ca_raise = 0;
    for (int k = 0; k < 8; k++) count_ca_served[k] = 0;
    count_ca_lp_left = 0;
    count_retrain_raise = 0;
    count_retrain_held = 0;
    count_retrain_over = 0;
    count_ca_returned = 0;
    mstr_window = 160;
    // a retry gap above the measurement window in the legal mode, so that
    // the gap sets the measurement limit
    retry_gap = (mode == MODE_LEGAL) ? 180 : 16;
    cfg_retry_gap = `FMP_TIMER_W'(retry_gap);
    ctrlupd_max = 140;
    change_rate = 40;
    if (mode == MODE_NEGLIMIT) begin
      cfg_age_hard = 140;
      cfg_age_soft = 70;
      cfg_age_max  = 300;
      change_rate  = 5;
    end
    if (mode == MODE_RUDE) change_rate = 60;
    count_timeouts_code = 0;
    count_timeouts_meas = 0;
    count_withdraw = 0;
    count_returned = 0;
    count_lanes_served = 0;
    for (int t = 0; t < 3; t++) count_served[t] = 0;
    points_started = 0;
    points_cut = 0;
    for (int k = 0; k < 4; k++) points_whole[k] = 0;
    count_refused = 0;
    count_ctrl_grants = 0;
    count_ctrl_refused = 0;
    count_snipe_hits = 0;
    count_lp_grants = 0;
    count_freq_grants = 0;
    count_refresh_raise = 0;
    count_escalations = 0;
    count_blocked = 0;
    count_init_meas = 0;
    count_init_safe = 0;
    count_init_cut = 0;
    count_ack_cut = 0;
    count_latency_err = 0;
    count_train_mstr = 0;
    count_train_init = 0;
    count_train_lost = 0;
    count_train_freq = 0;
    count_freq_abort = 0;
    count_freq_meas = 0;
    count_latency_err_esc = 0;
    count_lp_late = 0;
    count_ctrl_settling = 0;
    count_lp_refused = 0;
    count_meas_over_lp = 0;
    count_train_over_lp = 0;
    count_code_over_lp = 0;
    max_served_latency = 0;
    max_lp_latency = 0;
    count_esc_lp = 0;
    waited_lp = '0;
    ca_lp_strict = $test$plusargs("ca_lp_strict");
    for (int d = 0; d < 7; d++) count_dec[d] = 0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);

    // results and coverage of the paths
    $display("RESULT arbiter_worst_latency %0d", max_served_latency);
    $display("decisions: freq %0d mstr %0d code %0d meas %0d ctrlupd %0d lp %0d",
             count_dec[DEC_FREQ], count_dec[DEC_MSTR], count_dec[DEC_CODE], count_dec[DEC_MEAS],
             count_dec[DEC_CTRL], count_dec[DEC_LP]);
    $display("refresh-aligned %0d, lanes served %0d, returned %0d, rdc %0d, osc %0d, vref %0d, refused %0d",
             count_refresh_raise, count_lanes_served, count_returned, count_served[0], count_served[1],
             count_served[2], count_refused);
    $display("due points started in a window %0d: one measurement %0d, two %0d, three %0d; cut %0d",
             points_started, points_whole[1], points_whole[2], points_whole[3], points_cut);
    $display("timeouts code %0d meas %0d, withdrawals %0d, escalations %0d, snipes %0d",
             count_timeouts_code, count_timeouts_meas, count_withdraw, count_escalations,
             count_snipe_hits);
    $display("ctrlupd grants %0d refused %0d, lp grants %0d, freq grants %0d", count_ctrl_grants,
             count_ctrl_refused, count_lp_grants, count_freq_grants);
    $display("raises held by a controller request %0d, init measurements %0d, init safe cycles %0d",
             count_blocked, count_init_meas, count_init_safe);
    $display("windows cut under a measurement: initialization %0d, acknowledge %0d",
             count_init_cut, count_ack_cut);
    $display("training in phymstr %0d, in initialization %0d, window lost %0d, frequency change %0d",
             count_train_mstr, count_train_init, count_train_lost, count_train_freq);
    $display("windows closed by a frequency change %0d, under a measurement %0d", count_freq_abort,
             count_freq_meas);
    $display("low-power releases just after a batch %0d, ctrlupd windows opened while a batch settles %0d",
             count_lp_late, count_ctrl_settling);
    $display("low-power requests refused %0d; raised over a refused request: code %0d, measurement %0d, training %0d",
             count_lp_refused, count_code_over_lp, count_meas_over_lp, count_train_over_lp);

    if (mode != MODE_STALL && count_lanes_served == 0) fail("no lane served");
    if (count_init_safe == 0) fail("no safe point during initialization");
    if (count_init_meas == 0) fail("no measurement during initialization");
    if (mode != MODE_STALL && points_whole[3] == 0) fail("no window ran all three measurements");
    if (mode != MODE_STALL && points_whole[2] == 0) fail("no window ran two measurements");
    if (mode != MODE_STALL && mode != MODE_CLAIMS && count_blocked == 0)
      fail("no raise held by a controller request");
    if (mode == MODE_RUDE && count_ack_cut == 0) fail("no acknowledge fell under a measurement");
    if ((mode == MODE_RUDE || mode == MODE_CLAIMS) && count_init_cut == 0)
      fail("initialization never ended under a measurement");
    if (count_dec[DEC_CODE] == 0) fail("no code-batch phyupd");
    if (mode != MODE_STALL) begin
      if (mode != MODE_NEGLIMIT && count_dec[DEC_CTRL] == 0) fail("no ctrlupd grant");
      if (count_dec[DEC_MEAS] == 0) fail("no measurement phyupd");
      if (count_dec[DEC_LP] == 0) fail("no low-power grant");
      if (count_lp_late == 0) fail("no low-power release just after a batch");
      if (mode != MODE_NEGLIMIT && count_ctrl_settling == 0)
        fail("no ctrlupd window opened while a batch settles");
      if (count_lp_refused == 0) fail("no low-power request refused under the hard-age condition");
      if (count_meas_over_lp == 0) fail("no measurement phyupd raised over a refused low-power request");
      if ((mode == MODE_RUDE || mode == MODE_CLAIMS) && count_train_over_lp == 0)
        fail("no training phymstr raised over a refused low-power request");
    end else begin
      if (!seen_age_sat) fail("no lane age saturated");
      if (!seen_meas_sat) fail("measurement age never saturated");
      if (count_escalations == 0) fail("no escalation");
    end
    if (mode == MODE_LEGAL && !seen_due_off) fail("tracker enables never switched off");
    if (mode == MODE_LEGAL || mode == MODE_NEGLIMIT) begin
      if (max_served_latency >= cfg_age_max) fail("a unit was served at or after AGE_MAX");
      if (count_escalations != 0) fail("escalation with a legal controller");
    end
    if (mode == MODE_RUDE) begin
      if (count_latency_err == 0)
        fail("no lane reached AGE_MAX with a controller that does not answer");
      if (count_latency_err_esc != 0 && count_escalations == 0) fail("no escalation at AGE_MAX");
      if (count_timeouts_code == 0 || count_timeouts_meas == 0)
        fail("timeouts of both kinds not seen");
    end
    if (mode != MODE_STALL && count_train_mstr == 0) fail("no training in a phymstr window");
    if (mode == MODE_LEGAL && count_train_init == 0) fail("no training in initialization");
    if (mode == MODE_RUDE && count_train_lost == 0) fail("no training window lost");
    if (mode == MODE_CLAIMS) begin
      if (count_freq_grants == 0) fail("no frequency change");
      if (count_freq_abort == 0) fail("no open window met a frequency change");
      if (count_freq_meas == 0) fail("no measurement met a frequency change");
      if (count_train_freq == 0) fail("no training ended by a frequency change");
      if (count_withdraw == 0) fail("no withdrawal for a frequency change");
      if (count_snipe_hits == 0) fail("ctrlupd never met a phyupd raise in one cycle");
      if (count_returned == 0) fail("no lane returned by win_close");
      if (count_refresh_raise == 0) fail("no refresh-aligned phyupd");
    end

    if (ca_rate > 0 || retrain_pct > 0) begin
      $display("CA raises %0d, CA served: phyupd %0d phymstr %0d ctrlupd %0d init %0d, returned %0d",
               count_ca_raise, count_ca_served[`FMP_OWNER_PHYUPD], count_ca_served[`FMP_OWNER_PHYMSTR],
               count_ca_served[`FMP_OWNER_CTRLUPD], count_ca_served[`FMP_OWNER_FREQ], count_ca_returned);
      $display("low-power requests refused for a dirty CA unit alone %0d", count_ca_lp_left);
      $display("CA units left dirty in a residency: worst latency %0d, escalations %0d", max_lp_latency,
               count_esc_lp);
      $display("retrain phymstr raised %0d (%0d with units pending), held by the age rule %0d cycles",
               count_retrain_raise, count_retrain_over, count_retrain_held);
      if (count_ca_served[`FMP_OWNER_LOWPOWER] != 0) fail("CA unit served in a residency");
    end
    if (ca_rate > 0 && mode != MODE_STALL) begin
      if (count_ca_raise == 0) fail("no code-batch phyupd raised for a dirty CA unit alone");
      if (count_ca_served[`FMP_OWNER_PHYUPD] == 0) fail("no CA unit served in a phyupd window");
      if (count_ca_served[`FMP_OWNER_CTRLUPD] == 0 && mode != MODE_NEGLIMIT)
        fail("no CA unit served in a ctrlupd window");
      if (count_ca_served[`FMP_OWNER_FREQ] == 0) fail("no CA unit served in initialization");
      if (count_ca_lp_left == 0) fail("no low-power request refused for a dirty CA unit alone");
    end
    if (retrain_pct > 0 && mode != MODE_STALL) begin
      if (count_retrain_raise == 0) fail("no retrain phymstr");
      if (count_retrain_over == 0) fail("no retrain phymstr with units pending");
      // ctrlupd windows in the claims mode serve lanes long before the limit
      if (count_retrain_held == 0 && mode != MODE_CLAIMS) fail("no retrain phymstr held by the age rule");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (debug != 0 && cycle >= debug_from && cycle <= debug_to)
      $display(
          "%0d own %0d ph %0d dirty %h infl %h lpopen %0d lpclaim %0d budget %0d busy %0d batch %0d close %0d age0 %0d",
          cycle,
          owner,
          u_upd_arbiter.phase_reg,
          unit_dirty,
          unit_inflight,
          lp_win_open,
          lp_claim,
          win_budget,
          apply_busy,
          batch_start,
          win_close,
          lane_age[AGE_W-1:0]
      );
  end

endmodule
