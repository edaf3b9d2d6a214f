`include "fmp_defs.vh"

module fmp_upd_arbiter_props #(
    parameter NUM_LANES = 2,
    parameter NUM_RANKS = 1,
    parameter NUM_CHANNELS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [`FMP_AGE_W-1:0] cfg_age_soft,
    input logic [`FMP_AGE_W-1:0] cfg_age_hard,
    input logic [`FMP_AGE_W-1:0] cfg_meas_age_hard,
    input logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type,
    input logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    input logic [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input logic [`FMP_TIMER_W-1:0] cfg_retry_gap,
    input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    input logic commit_waiting,
    input logic cfg_phymstr_esc_en,
    input logic cfg_refresh_align_en,
    input logic [`FMP_SEQ_LEN_W-1:0] cfg_rdc_len,
    input logic [`FMP_SEQ_LEN_W-1:0] cfg_vref_len,
    input logic [NUM_LANES-1:0] lane_dirty,
    input logic [NUM_LANES-1:0] lane_inflight,
    input logic [NUM_LANES-1:0] lane_queued,
    input logic [NUM_LANES*`FMP_AGE_W-1:0] lane_age,
    input logic [NUM_LANES-1:0] lane_at_max,
    input logic [NUM_CHANNELS-1:0] ca_dirty,
    input logic [NUM_CHANNELS-1:0] ca_inflight,
    input logic [NUM_CHANNELS-1:0] ca_queued,
    input logic [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age,
    input logic [NUM_CHANNELS-1:0] ca_at_max,
    input logic rdc_due,
    input logic osc_due,
    input logic vref_due,
    input logic [`FMP_AGE_W-1:0] meas_age,
    input logic [`FMP_TIMER_W-1:0] osc_meas_need,
    input logic refresh_seen,
    input logic apply_busy,
    input logic inj_busy,
    input logic rdc_meas_end,
    input logic rdc_seq_done,
    input logic rdc_seq_ok,
    input logic rdc_seq_refused,
    input logic osc_meas_end,
    input logic osc_meas_blocked,
    input logic vref_meas_end,
    input logic vref_seq_done,
    input logic vref_seq_ok,
    input logic vref_seq_refused,
    input logic train_req,
    input logic retrain_active,
    input logic train_end,
    input logic upd_busy,
    input logic mstr_busy,
    input logic phy_last,
    input logic upd_ready,
    input logic mstr_ready,
    input logic phy_win_open,
    input logic [`FMP_TIMER_W-1:0] phy_win_remaining,
    input logic upd_timeout,
    input logic ctrlupd_req,
    input logic ctrlupd_ack,
    input logic ctrlupd_claim,
    input logic ctrlupd_win_open,
    input logic ctrlupd_lost,
    input logic [`FMP_TIMER_W-1:0] ctrlupd_remaining,
    input logic [`FMP_TIMER_W-1:0] ctrlupd_room,
    input logic lp_claim,
    input logic lp_win_open,
    input logic [`FMP_TIMER_W-1:0] lp_remaining,
    input logic freq_claim,
    input logic init_window,
    input logic ctrl_request,
    input logic lp_request
);

  logic batch_start;
  logic win_close;
  logic win_lost;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  logic meas_grant;
  logic rdc_meas_go;
  logic osc_meas_go;
  logic vref_meas_go;
  logic upd_start;
  logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type;
  logic mstr_start;
  logic win_release;
  logic ctrlupd_grant;
  logic ctrlupd_work;
  logic ctrlupd_release;
  logic train_go;
  logic lp_grant;
  logic freq_grant;
  logic hard_age;
  logic [`FMP_OWNER_W-1:0] owner;
  logic safe_point;
  logic win_event;
  logic err_phyupd_timeout;
  logic err_meas_timeout;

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
      .commit_waiting(commit_waiting),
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
      .rdc_seq_ok(rdc_seq_ok),
      .rdc_seq_refused(rdc_seq_refused),
      .osc_meas_go(osc_meas_go),
      .osc_meas_end(osc_meas_end),
      .osc_meas_blocked(osc_meas_blocked),
      .vref_meas_go(vref_meas_go),
      .vref_meas_end(vref_meas_end),
      .vref_seq_done(vref_seq_done),
      .vref_seq_ok(vref_seq_ok),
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
      .ctrlupd_req(ctrlupd_req),
      .ctrlupd_ack(ctrlupd_ack),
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

  // reset first, every other input free
  logic started;
  logic in_reset_q;
  logic [`FMP_OWNER_W-1:0] owner_q;

  initial started = 1'b0;
  initial in_reset_q = 1'b1;

  // values sampled in a reset cycle predate the clear
  always @(posedge clk) begin
    started <= 1'b1;
    in_reset_q <= !rst_n;
    owner_q <= owner;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // the ctrlupd engine's window and cut are states with its acknowledge high
  always @(*) begin
    assume (!(ctrlupd_win_open || ctrlupd_lost) || ctrlupd_ack);
  end

  // a queued unit is in flight until the stream starts it
  always @(*) begin
    assume ((lane_queued & ~lane_inflight) == '0);
    assume ((ca_queued & ~ca_inflight) == '0);
  end

  // the phyupd engine's last cycle is never a window cycle
  always @(*) begin
    assume (!(phy_last && phy_win_open));
  end

  // the ctrlupd window and its cut never meet, and no window opens after a
  // cut in the same grant
  logic ctrl_cut_q;

  always @(posedge clk) begin
    ctrl_cut_q <= rst_n && ctrlupd_grant && (ctrl_cut_q || ctrlupd_lost);
  end

  always @(*) begin
    assume (!(ctrlupd_win_open && ctrlupd_lost));
  end
  always @(*) begin
    assume (!(ctrl_cut_q && ctrlupd_win_open));
  end

  // a low-power request counts as a controller request unless the hard-age
  // condition holds or a CA unit is dirty, as the block combines them
  wire ca_dirty_any = |ca_dirty;

  always @(*) begin
    assume (!lp_request || hard_age || ca_dirty_any || ctrl_request);
  end

  wire owner_none = (owner == `FMP_OWNER_NONE);
  wire owner_phy = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR);
  wire init_only = (owner == `FMP_OWNER_FREQ) && init_window && !freq_claim;
  // a program's restore under a frequency change keeps its grant
  wire init_train = (owner == `FMP_OWNER_FREQ) && init_window && train_go;

  // at most one owner
  always @(posedge clk) begin
    if (started) assert (owner <= `FMP_OWNER_FREQ);
  end
  always @(posedge clk) begin
    if (started) assert ($countones({ctrlupd_grant, lp_grant, freq_grant, owner_phy}) <= 1);
  end
  always @(posedge clk) begin
    if (started) assert (!(upd_start && mstr_start));
  end

  // an owner is left only for NONE
  always @(posedge clk) begin
    if (!in_reset_q) assert (owner_q == `FMP_OWNER_NONE || owner == owner_q || owner_none);
  end

  // requests raised only from NONE, with no controller request
  always @(posedge clk) begin
    if (started) assert (!(upd_start || mstr_start) || owner_none);
  end
  always @(posedge clk) begin
    if (started) assert (!(upd_start || mstr_start) || !ctrl_request);
  end

  // commit point
  always @(posedge clk) begin
    if (started)
      assert (!safe_point || ((owner_none || init_only) && !upd_busy && !mstr_busy
        && !inj_busy && !apply_busy));
  end

  // work only inside an owned window
  always @(posedge clk) begin
    if (started)
      assert (!batch_start || (owner == `FMP_OWNER_FREQ && init_window)
        || (owner_phy && phy_win_open) || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open)
        || (owner == `FMP_OWNER_LOWPOWER && lp_win_open));
  end
  always @(posedge clk) begin
    if (started)
      assert (!meas_grant || (owner_phy && phy_win_open)
        || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open) || init_only || init_train);
  end
  always @(posedge clk) begin
    if (started) assert (!owner_none || win_budget == '0);
  end

  // an open PHY or ctrlupd window closes its batch only when the next queued
  // unit, a lane before any CA unit, no longer fits the budget. The inputs
  // leave units queued in any phase, so the check is held to the batch phase,
  // the only one in which the stream queues units.
  localparam [2:0] PHASE_BATCH = 3'd2;
  localparam [`FMP_BUDGET_W-1:0] LANE_COST = 3 + `FMP_APPLY_DRAIN;
  localparam [`FMP_BUDGET_W-1:0] CA_COST = 1 + `FMP_APPLY_DRAIN;
  wire next_fits = (|lane_queued) ? (win_budget >= LANE_COST) : ((|ca_queued) && (win_budget >= CA_COST));
  wire window_live = (owner_phy && phy_win_open) || (ctrlupd_grant && ctrlupd_win_open);
  wire batch_phase = (u_upd_arbiter.phase_reg == PHASE_BATCH);

  always @(posedge clk) begin
    if (started) assert (!(win_close && batch_phase && window_live && !freq_claim && !ctrlupd_lost && next_fits));
  end

  // a batch whose last lane is still on the bus keeps its window open for a
  // queued CA unit on a budget too short for a lane
  always @(posedge clk) begin
    if (rst_n && !in_reset_q)
      cover (batch_phase && window_live && !win_close && (|lane_inflight) && !(|lane_queued) && (|ca_queued)
        && win_budget < LANE_COST && win_budget >= CA_COST);
  end

  // training phase only in a phymstr window or initialization, with no
  // batch or measurement beside it
  always @(posedge clk) begin
    if (started) assert (!train_go || (owner == `FMP_OWNER_PHYMSTR && phy_win_open) || init_train);
  end
  always @(posedge clk) begin
    if (started) assert (!train_go || (!batch_start && !rdc_meas_go && !osc_meas_go && !vref_meas_go));
  end

  // a frequency change starts no work in an open PHY or ctrlupd window
  always @(posedge clk) begin
    if (started) assert (!(freq_claim && (owner_phy || ctrlupd_grant) && batch_start));
  end

  // a measurement phase starts only from a cycle whose window has budget for
  // the next one, so the tracker's go is seen with the window still open
  // unless it was cut
  localparam [`FMP_TIMER_W-1:0] ROOM_LEFT = `FMP_RELEASE_MARGIN + 4;
  wire meas_room = ((owner == `FMP_OWNER_FREQ) && init_window)
      || (owner_phy && phy_win_open && phy_win_remaining > ROOM_LEFT)
      || (ctrlupd_grant && ctrlupd_win_open && ctrlupd_remaining > ROOM_LEFT);
  logic meas_room_q;
  logic rdc_go_q;
  logic osc_go_q;
  logic vref_go_q;
  wire go_rise_any = (rdc_meas_go && !rdc_go_q) || (osc_meas_go && !osc_go_q) || (vref_meas_go && !vref_go_q);

  logic osc_blocked_q;

  always @(posedge clk) begin
    meas_room_q <= meas_room;
    osc_blocked_q <= osc_meas_blocked;
    rdc_go_q <= rdc_meas_go;
    osc_go_q <= osc_meas_go;
    vref_go_q <= vref_meas_go;
  end

  // an oscillator go starts from a cycle in which its tracker took one
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!(osc_meas_go && !osc_go_q) || !osc_blocked_q);
  end

  always @(posedge clk) begin
    if (!in_reset_q) assert (!go_rise_any || meas_room_q);
  end

  // owner cycle rule: NONE in the cycle after a handshake's last owned
  // cycle, for low power also over a batch still starting up
  wire phy_end = ((owner == `FMP_OWNER_PHYUPD) && upd_busy && phy_last)
      || ((owner == `FMP_OWNER_PHYMSTR) && mstr_busy && phy_last);
  wire ctrl_reserved = ctrlupd_grant && owner_none;
  wire ctrl_end = ctrlupd_grant && ((!ctrlupd_claim && !ctrlupd_win_open) || (ctrl_reserved && !ctrlupd_req));
  wire lp_end = lp_grant && !lp_claim && !lp_win_open;
  logic end_q;
  logic ctrl_acked_q;

  always @(posedge clk) begin
    end_q <= rst_n && (phy_end || ctrl_end || lp_end);
    ctrl_acked_q <= rst_n && ctrlupd_grant && (ctrl_acked_q || ctrlupd_ack);
  end

  always @(posedge clk) begin
    if (!in_reset_q && end_q) assert (owner_none && !ctrlupd_grant);
  end

  // ctrlupd shows as owner from its acknowledge only
  always @(posedge clk) begin
    if (!in_reset_q) assert ((owner != `FMP_OWNER_CTRLUPD) || (ctrlupd_grant && (ctrlupd_ack || ctrl_acked_q)));
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!ctrl_reserved || (!ctrlupd_ack && !ctrl_acked_q));
  end

  // no go reaches a tracker or the sequencer still busy from an earlier window
  logic rdc_busy_q;
  logic osc_busy_q;
  logic vref_busy_q;
  logic train_busy_q;
  logic train_go_q;

  always @(posedge clk) begin
    rdc_busy_q <= rst_n && !rdc_meas_end && (rdc_busy_q || rdc_meas_go);
    osc_busy_q <= rst_n && !osc_meas_end && (osc_busy_q || osc_meas_go);
    vref_busy_q <= rst_n && !vref_meas_end && (vref_busy_q || vref_meas_go);
    train_busy_q <= rst_n && !train_end && (train_busy_q || train_go);
    train_go_q <= train_go;
  end

  always @(posedge clk) begin
    if (!in_reset_q) assert (!(rdc_meas_go && !rdc_go_q) || !rdc_busy_q);
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!(osc_meas_go && !osc_go_q) || !osc_busy_q);
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!(vref_meas_go && !vref_go_q) || !vref_busy_q);
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!(train_go && !train_go_q) || !train_busy_q);
  end
  // nor a tracker go while the sequencer is still busy
  always @(posedge clk) begin
    if (!in_reset_q) assert (!go_rise_any || !train_busy_q);
  end

  // one window event per ctrlupd window, in the cycle after it opens
  logic ctrl_counted_q;
  logic ctrl_open_q;
  logic ctrl_first_q;

  always @(posedge clk) begin
    ctrl_counted_q <= rst_n && ctrlupd_grant && (ctrl_counted_q || win_event);
    ctrl_open_q <= rst_n && ctrlupd_grant && (ctrl_open_q || ctrlupd_win_open);
    ctrl_first_q <= rst_n && ctrlupd_grant && ctrlupd_win_open && !ctrl_open_q && !ctrlupd_release;
  end

  always @(posedge clk) begin
    if (!in_reset_q) assert (!(win_event && ctrlupd_grant && ctrl_counted_q));
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!ctrl_first_q || win_event);
  end

  // nothing starts while a batch starts up, also after its window
  logic [2:0] batch_age_q;

  always @(posedge clk) begin
    if (!rst_n) batch_age_q <= 3'd7;
    else if (batch_start) batch_age_q <= 3'd1;
    else if (batch_age_q != 3'd7) batch_age_q <= batch_age_q + 1'b1;
  end

  always @(posedge clk) begin
    if (!in_reset_q)
      assert (!(batch_start || go_rise_any || (train_go && !train_go_q)) || batch_age_q == 3'd7);
  end

  // hard-age rule: a measurement phyupd and a training phymstr rise only
  // under the condition that refuses low power, so one whose request is held
  // refused never meets an acknowledged residency; a code-batch phyupd that
  // is not refresh-aligned too
  logic esc_q;
  logic refresh_q;
  logic lp_request_q;
  logic lp_refused_q;
  wire types_apart = (cfg_phyupd_code_type != cfg_phyupd_meas_type);
  wire meas_start = upd_start && types_apart && (upd_type == cfg_phyupd_meas_type);
  wire code_start = upd_start && types_apart && (upd_type == cfg_phyupd_code_type);

  always @(posedge clk) begin
    esc_q <= cfg_phymstr_esc_en && ((|lane_at_max) || (|ca_at_max));
    refresh_q <= cfg_refresh_align_en && refresh_seen;
    lp_request_q <= rst_n && lp_request;
    lp_refused_q <= rst_n && lp_request && (lp_refused_q || (!lp_request_q && hard_age));
  end

  always @(posedge clk) begin
    if (!in_reset_q) assert (!meas_start || hard_age);
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!mstr_start || hard_age || esc_q);
  end
  always @(posedge clk) begin
    if (!in_reset_q) assert (!code_start || hard_age || refresh_q || ca_dirty_any);
  end

  // a dirty CA unit raises the code batch at once while the interface is
  // free, unless a phymstr goes first
  wire interface_free = owner_none && !ctrlupd_grant && !upd_busy && !mstr_busy && !ctrl_request
      && !init_window && !freq_claim;

  always @(posedge clk) begin
    if (rst_n && !in_reset_q && ca_dirty_any && interface_free && upd_ready)
      assert (mstr_start || (upd_start && !u_upd_arbiter.upd_meas_now));
  end

  // a phymstr is raised only on the policy's request, whose raise rule for a
  // retrain is proved on the policy alone (fmp_upd_arbiter_policy.sby)
  always @(posedge clk) begin
    if (!in_reset_q) assert (!mstr_start || u_upd_arbiter.u_policy.esc_wanted);
  end

  // whole due point. The model registers the point over the free trackers
  // one cycle ahead, as the scheduler does, and keeps it while a ctrlupd
  // grant waits for its window's work; the oscillator tracker is not free
  // while it refuses a go; that its registered sum is the sum of
  // the point's needs is proved in the scheduler's own job.
  localparam SUM_W = `FMP_TIMER_W + 3;
  localparam [2:0] PHASE_WAIT = 3'd1;
  wire [2:0] due_now = {vref_due, osc_due, rdc_due};
  wire [2:0] end_now = {vref_meas_end, osc_meas_end, rdc_meas_end};
  wire [2:0] busy_now = {vref_busy_q, osc_busy_q, rdc_busy_q};
  wire [2:0] go_rise = {vref_meas_go && !vref_go_q, osc_meas_go && !osc_go_q, rdc_meas_go && !rdc_go_q};
  logic [2:0] quiet_q[0:2];
  logic [2:0] point_q;
  wire [2:0] free_now = due_now & ~busy_now & ~{1'b0, osc_meas_blocked, 1'b0}
      & {quiet_q[2] == 3'd0, quiet_q[1] == 3'd0, quiet_q[0] == 3'd0};
  wire [2:0] ready_now = free_now & {3{!(train_busy_q && !train_end)}};
  wire [2:0] point_ready = ready_now & point_q;
  wire [2:0] point_first = point_ready & (~point_ready + 3'd1);
  wire [SUM_W-1:0] remaining_now = {3'b000, ctrlupd_grant ? ctrlupd_remaining : phy_win_remaining};

  always @(posedge clk) begin
    for (int t = 0; t < 3; t++) begin
      if (!rst_n) quiet_q[t] <= 3'd0;
      else if (end_now[t]) quiet_q[t] <= 3'd4;
      else if (quiet_q[t] != 3'd0) quiet_q[t] <= quiet_q[t] - 1'b1;
    end
    point_q <= !rst_n ? 3'b000 : (ctrlupd_grant && (u_upd_arbiter.phase_reg == PHASE_WAIT)) ? point_q : free_now;
  end

  // the first measurement of a window starts only when the registered sum of
  // the due point fits the remaining window, and it is the first tracker of
  // that point
  logic [`FMP_OWNER_W-1:0] point_owner_q;
  logic point_started_q;
  logic [2:0] owed_q;
  logic [2:0] running_q;
  logic [2:0] ran_q;
  logic begin_past;
  logic [2:0] point_ready_past;
  logic [2:0] point_first_past;
  logic closed_q;
  wire same_window = (owner == point_owner_q);
  wire window_start = !in_reset_q && same_window && !point_started_q && (owner != `FMP_OWNER_FREQ) && (|go_rise);
  wire point_started_now = point_started_q || window_start;
  wire [2:0] owed_now = window_start ? (point_ready_past & ~go_rise) : (owed_q & ~go_rise);
  wire [2:0] running_now = (point_started_now && (|go_rise)) ? go_rise : running_q;

  // once a point has started, each of its trackers follows in the cycle
  // after the one before ends, unless the window is closed, lost or has no
  // budget left
  wire [2:0] waiting = owed_now & ready_now;
  wire running_end = point_started_now && (|(running_now & end_now));
  wire follow_due = !in_reset_q && same_window && running_end && (|waiting)
      && !closed_q && !freq_claim && !win_release && !ctrlupd_release
      && ((owner_phy && phy_win_open) || (ctrlupd_grant && ctrlupd_win_open))
      && (remaining_now > ROOM_LEFT);

  always @(posedge clk) begin
    begin_past <= u_upd_arbiter.meas_begin;
    point_ready_past <= point_ready;
    point_first_past <= point_first;
    point_owner_q <= owner;
    if (!rst_n || !same_window) begin
      point_started_q <= 1'b0;
      owed_q <= 3'b000;
      running_q <= 3'b000;
      ran_q <= 3'b000;
      closed_q <= 1'b0;
    end else begin
      if (win_close) closed_q <= 1'b1;
      ran_q <= ran_q | go_rise;
      point_started_q <= point_started_now;
      if (point_started_now) begin
        owed_q <= owed_now;
        running_q <= running_end ? 3'b000 : running_now;
      end
    end
  end

  always @(posedge clk) begin
    if (window_start) assert (begin_past);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && u_upd_arbiter.meas_begin && (u_upd_arbiter.owner_reg != `FMP_OWNER_FREQ))
      assert (u_upd_arbiter.need_sum <= {3'b000, u_upd_arbiter.owner_remaining});
  end
  always @(posedge clk) begin
    if (window_start) assert (go_rise == point_first_past);
  end

  logic follow_due_q;
  logic [2:0] follow_which_q;

  always @(posedge clk) begin
    follow_due_q <= rst_n && follow_due;
    follow_which_q <= waiting & (~waiting + 3'd1);
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset_q && follow_due_q && same_window) assert (go_rise == follow_which_q);
  end

  // and no tracker outside the point starts in its window
  always @(posedge clk) begin
    if (!in_reset_q && same_window && point_started_q && (owner != `FMP_OWNER_FREQ))
      assert ((go_rise & ~owed_q) == 3'b000);
  end

  // a window that runs all three measurements of one due point
  always @(posedge clk) begin
    if (!in_reset_q) cover (point_started_q && same_window && ran_q == 3'b011 && go_rise == 3'b100
      && (owner == `FMP_OWNER_CTRLUPD));
  end

  // one close per acknowledged window, on every way out of it. A PHY or
  // ctrlupd window is taken once per grant, in its first open cycle unless a
  // release came first. A residency or initialization window is taken
  // again after each close. An initialization window seen from NONE is
  // taken there and carried into the frequency grant of the next cycle.
  wire [4:0] grant_now = {
    owner == `FMP_OWNER_PHYUPD, owner == `FMP_OWNER_PHYMSTR, ctrlupd_grant, lp_grant, freq_grant
  };
  wire any_release = win_release || ctrlupd_release;
  wire handshake_open = (owner_phy && phy_win_open) || (ctrlupd_grant && ctrlupd_win_open);
  wire idle_init = owner_none && !ctrlupd_grant && init_window;
  wire loop_open = (lp_grant && lp_win_open) || (freq_grant && init_window) || idle_init;
  logic [4:0] grant_q;
  logic init_q;
  logic taken_q;
  logic withdrawn_q;
  logic pending_q;
  wire same_grant = !in_reset_q && (grant_now == grant_q);
  wire carried = !in_reset_q && init_q && (grant_now == 5'b00001) && (grant_q == 5'b00000);
  wire taken_before = same_grant && taken_q;
  wire withdrawn_before = same_grant && withdrawn_q;
  wire pending_before = (same_grant || carried) && pending_q;
  wire take_now = (handshake_open && !any_release && !taken_before && !withdrawn_before)
      || (loop_open && !pending_before);
  wire pending_now = pending_before || take_now;

  always @(posedge clk) begin
    grant_q <= grant_now;
    init_q <= rst_n && idle_init;
    if (!rst_n) begin
      taken_q <= 1'b0;
      withdrawn_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      taken_q <= taken_before || (take_now && handshake_open);
      withdrawn_q <= withdrawn_before || (any_release && !taken_before && !take_now);
      pending_q <= pending_now && !win_close;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!win_close || pending_now);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && !same_grant && !carried) assert (!pending_q);
  end

  // a ctrlupd window acknowledged behind a busy stream and cut by a
  // frequency change in the arbiter's wait phase

  always @(posedge clk) begin
    if (rst_n && !in_reset_q)
      cover (win_close && freq_claim && ctrlupd_grant && (u_upd_arbiter.phase_reg == PHASE_WAIT));
  end

  // the same wait ended by the window's own fall, and an initialization
  // window reopened after its close and falling outside the loop phase
  always @(posedge clk) begin
    if (rst_n && !in_reset_q)
      cover (win_close && !freq_claim && owner_phy && (u_upd_arbiter.phase_reg == PHASE_WAIT));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) cover (win_close && freq_grant && u_upd_arbiter.reopened_reg);
  end

  // releases go to the owner's engine only
  always @(posedge clk) begin
    if (started) assert (!ctrlupd_release || ctrlupd_grant);
  end
  always @(posedge clk) begin
    if (started) assert (!win_release || owner_phy);
  end

endmodule
