`include "fmp_defs.vh"

module fmp_upd_arbiter_sva #(
    parameter NUM_LANES = 16,
    parameter NUM_CHANNELS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [`FMP_AGE_W-1:0] cfg_age_hard,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    input wire [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input wire [`FMP_TIMER_W-1:0] cfg_retry_gap,
    input wire [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    input wire [NUM_LANES-1:0] lane_dirty,
    input wire [NUM_LANES-1:0] lane_inflight,
    input wire [NUM_LANES-1:0] lane_queued,
    input wire [NUM_LANES*`FMP_AGE_W-1:0] lane_age,
    input wire [NUM_LANES-1:0] lane_at_max,
    input wire [NUM_CHANNELS-1:0] ca_dirty,
    input wire [NUM_CHANNELS-1:0] ca_inflight,
    input wire [NUM_CHANNELS-1:0] ca_queued,
    input wire [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age,
    input wire [NUM_CHANNELS-1:0] ca_at_max,
    input wire retrain_active,
    input wire cfg_phymstr_esc_en,
    input wire batch_start,
    input wire win_close,
    input wire apply_busy,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    input wire meas_grant,
    input wire rdc_meas_go,
    input wire rdc_meas_end,
    input wire osc_meas_go,
    input wire osc_meas_end,
    input wire vref_meas_go,
    input wire vref_meas_end,
    input wire rdc_ready,
    input wire osc_ready,
    input wire vref_ready,
    input wire [`FMP_TIMER_W+2:0] need_sum,
    input wire [`FMP_TIMER_W-1:0] owner_remaining,
    input wire [`FMP_OWNER_W-1:0] owner_reg,
    input wire meas_begin,
    input wire meas_phase,
    input wire follow_ok,
    input wire released_reg,
    input wire [2:0] point_run_set,
    input wire [2:0] point_active,
    input wire [2:0] point_pending,
    input wire train_req,
    input wire train_go,
    input wire train_end,
    input wire upd_start,
    input wire upd_meas_now,
    input wire mstr_start,
    input wire win_release,
    input wire upd_busy,
    input wire mstr_busy,
    input wire phy_last,
    input wire upd_ready,
    input wire mstr_ready,
    input wire phy_win_open,
    input wire ctrlupd_req,
    input wire ctrlupd_claim,
    input wire ctrlupd_grant,
    input wire ctrlupd_win_open,
    input wire ctrlupd_lost,
    input wire ctrlupd_release,
    input wire lp_claim,
    input wire lp_grant,
    input wire lp_win_open,
    input wire freq_claim,
    input wire freq_grant,
    input wire init_window,
    input wire ctrl_request,
    input wire hard_age,
    input wire [`FMP_OWNER_W-1:0] owner,
    input wire safe_point,
    input wire win_event
);

  localparam RESPONSE_BOUND = 8;

  wire owner_none = (owner == `FMP_OWNER_NONE);
  wire owner_phy = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR);
  wire init_only = (owner == `FMP_OWNER_FREQ) && init_window && !freq_claim;
  // a program's restore under a frequency change keeps its grant
  wire init_train = (owner == `FMP_OWNER_FREQ) && init_window && train_go;

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  reg live_q;
  always @(posedge clk) live_q <= rst_n;

  // one owner, changed only through NONE
  a_owner_legal :
  assert property (@(posedge clk) disable iff (!rst_n) owner <= `FMP_OWNER_FREQ);
  a_owner_through_none :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && !owner_none |=> owner == $past(
      owner
  ) || owner == `FMP_OWNER_NONE);
  a_grants_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ctrlupd_grant, lp_grant, freq_grant, owner_phy}
  ));
  a_upd_busy_owned :
  assert property (@(posedge clk) disable iff (!rst_n) upd_busy |-> owner == `FMP_OWNER_PHYUPD);
  a_mstr_busy_owned :
  assert property (@(posedge clk) disable iff (!rst_n) mstr_busy |-> owner == `FMP_OWNER_PHYMSTR);
  a_ctrlupd_window_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ctrlupd_win_open |-> ctrlupd_grant);
  a_lp_window_owned :
  assert property (@(posedge clk) disable iff (!rst_n) lp_win_open |-> lp_grant);

  // requests raised only from NONE
  a_upd_from_none :
  assert property (@(posedge clk) disable iff (!rst_n) upd_start |-> owner_none && upd_ready);
  a_mstr_from_none :
  assert property (@(posedge clk) disable iff (!rst_n) mstr_start |-> owner_none && mstr_ready);
  a_start_no_controller :
  assert property (@(posedge clk) disable iff (!rst_n) upd_start || mstr_start |-> !ctrl_request);
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(upd_start && mstr_start));

  // a measurement phyupd and a training phymstr rise only under the hard-age
  // condition, which refuses every low-power request decided in that cycle
  a_meas_hard_age :
  assert property (@(posedge clk) disable iff (!rst_n) upd_start && upd_meas_now |-> hard_age);
  a_train_hard_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && mstr_start |->
        hard_age || $past(cfg_phymstr_esc_en && ((|lane_at_max) || (|ca_at_max))));
  a_upd_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && upd_start |=> owner == `FMP_OWNER_PHYUPD);
  a_mstr_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && mstr_start |=> owner == `FMP_OWNER_PHYMSTR);

  // ctrlupd and low power granted only from NONE with no PHY request
  a_ctrlupd_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && $rose(
      ctrlupd_grant
  ) |-> $past(
      owner_none && ctrlupd_claim && !upd_start && !mstr_start && !upd_busy && !mstr_busy
  ));
  a_lp_grant :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && $rose(
      lp_grant
  ) |-> $past(
      owner_none && lp_claim && !upd_start && !mstr_start && !upd_busy && !mstr_busy
  ));
  a_upd_blocks_ctrlupd :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && upd_start |=> !ctrlupd_grant);
  a_ctrlupd_before_lp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && $rose(lp_grant) |-> !$past($rose(ctrlupd_req)));
  a_ctrlupd_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ctrlupd_release |-> ctrlupd_grant);

  // low power owns through the first cycle with both acknowledges low, also
  // over a batch taken in the last cycles of the residency
  a_lp_owner_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && lp_grant && !lp_claim && !lp_win_open |=> owner_none && !lp_grant);
  a_lp_owner_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && lp_grant && (lp_claim || lp_win_open) |=> lp_grant);

  // training phase: a phymstr window or initialization, exclusive with the
  // apply stream and the measurements, held until the sequencer ends it or
  // the window is lost; a frequency change leaves it to the sequencer's restore
  wire train_window = (owner == `FMP_OWNER_PHYMSTR && phy_win_open)
      || ((owner == `FMP_OWNER_FREQ) && init_window);
  a_train_window :
  assert property (@(posedge clk) disable iff (!rst_n) train_go |-> train_window);
  a_train_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_go |-> !apply_busy && !batch_start && !rdc_meas_go && !osc_meas_go && !vref_meas_go);
  a_train_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && train_go && !train_end |=> train_go || !train_window);

  // a frequency change starts no work in an open PHY or ctrlupd window
  wire freq_abort = freq_claim && (owner_phy || ctrlupd_grant);
  a_freq_no_batch :
  assert property (@(posedge clk) disable iff (!rst_n) freq_abort |-> !batch_start);
  a_freq_no_meas :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && freq_abort && $past(freq_abort) |->
        !$rose(rdc_meas_go) && !$rose(osc_meas_go) && !$rose(vref_meas_go));

  // window work
  a_batch_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_start |-> (owner == `FMP_OWNER_FREQ && init_window)
                   || (owner_phy && phy_win_open)
                   || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open)
                   || (owner == `FMP_OWNER_LOWPOWER && lp_win_open));
  a_meas_grant_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_grant |-> (owner_phy && phy_win_open) || (owner == `FMP_OWNER_CTRLUPD && ctrlupd_win_open)
                  || init_only || init_train);
  a_rdc_go_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && rdc_meas_go && !rdc_meas_end |=> rdc_meas_go);
  a_osc_go_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && osc_meas_go && !osc_meas_end |=> osc_meas_go);
  a_vref_go_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && vref_meas_go && !vref_meas_end |=> vref_meas_go);
  a_one_go :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(go_rise));

  // whole due point: a window starts the first measurement of a point only
  // when the sum of the point's needs fits its remaining cycles, then runs
  // the trackers of the point in order, each one in the cycle after the one
  // before ends, while the window can take it, and starts no other
  wire [2:0] gos = {vref_meas_go, osc_meas_go, rdc_meas_go};
  reg [2:0] gos_prev;
  wire [2:0] go_rise = gos & ~gos_prev;

  always @(posedge clk) begin
    gos_prev <= rst_n ? gos : 3'b000;
  end
  wire [2:0] ends = {vref_meas_end, osc_meas_end, rdc_meas_end};
  wire [2:0] waiting = point_pending & {vref_ready, osc_ready, rdc_ready};
  wire active_end = meas_phase && (|(point_active & ends));
  wire follows = active_end && (|waiting) && follow_ok && !released_reg;

  function automatic [2:0] first_of(input [2:0] set);
    first_of = set & (~set + 3'd1);
  endfunction

  a_point_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_begin && owner_reg != `FMP_OWNER_FREQ |-> {3'b000, owner_remaining} >= need_sum);
  a_point_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && meas_begin |=> go_rise == first_of($past(point_run_set)));
  a_point_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && follows |=> meas_phase && go_rise == first_of($past(waiting)));
  a_point_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && active_end && !follows |=> !meas_phase);
  a_point_no_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && (|go_rise) |-> $past(meas_begin || follows));
  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) win_release |-> owner_phy);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && win_release && (upd_busy || mstr_busy) && !phy_last |=> win_release);
  // one window event per raised request or acknowledged ctrlupd
  reg ctrlupd_counted;
  reg ctrlupd_seen_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrlupd_counted <= 1'b0;
      ctrlupd_seen_open <= 1'b0;
    end else begin
      ctrlupd_counted <= ctrlupd_grant && (ctrlupd_counted || win_event);
      ctrlupd_seen_open <= ctrlupd_grant && (ctrlupd_seen_open || ctrlupd_win_open);
    end
  end

  a_win_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && win_event |-> $past(upd_start || mstr_start || (ctrlupd_grant && ctrlupd_win_open)));
  a_win_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) win_event && ctrlupd_grant |-> !ctrlupd_counted);
  a_win_event_ctrlupd :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && ctrlupd_grant && ctrlupd_win_open && !ctrlupd_seen_open && !ctrlupd_release |=>
        win_event);

  // one close per acknowledged window, on every way out of it. A PHY or
  // ctrlupd window is taken once per grant, in its first open cycle unless a
  // release came first. A residency or initialization window is taken again
  // after each close, and one seen from NONE is carried into the frequency
  // grant of the next cycle.
  wire [4:0] grant_now = {
    owner == `FMP_OWNER_PHYUPD, owner == `FMP_OWNER_PHYMSTR, ctrlupd_grant, lp_grant, freq_grant
  };
  wire any_release = win_release || ctrlupd_release;
  wire handshake_open = (owner_phy && phy_win_open) || (ctrlupd_grant && ctrlupd_win_open);
  wire idle_init = owner_none && !ctrlupd_grant && init_window;
  wire loop_open = (lp_grant && lp_win_open) || (freq_grant && init_window) || idle_init;
  reg [4:0] grant_prev;
  reg init_prev;
  reg window_taken;
  reg window_withdrawn;
  reg window_pending;
  wire same_grant = (grant_now == grant_prev);
  wire carried = init_prev && (grant_now == 5'b00001) && (grant_prev == 5'b00000);
  wire taken_before = same_grant && window_taken;
  wire withdrawn_before = same_grant && window_withdrawn;
  wire pending_before = (same_grant || carried) && window_pending;
  wire take_now = (handshake_open && !any_release && !taken_before && !withdrawn_before)
      || (loop_open && !pending_before);
  wire pending_now = pending_before || take_now;

  always @(posedge clk) begin
    grant_prev <= grant_now;
    if (!rst_n) begin
      init_prev <= 1'b0;
      window_taken <= 1'b0;
      window_withdrawn <= 1'b0;
      window_pending <= 1'b0;
    end else begin
      init_prev <= idle_init;
      window_taken <= taken_before || (take_now && handshake_open);
      window_withdrawn <= withdrawn_before || (any_release && !taken_before && !take_now);
      window_pending <= pending_now && !win_close;
    end
  end

  a_close_taken :
  assert property (@(posedge clk) disable iff (!rst_n) win_close |-> pending_now);
  a_close_before_leaving :
  assert property (@(posedge clk) disable iff (!rst_n)
      !same_grant && !carried |-> !window_pending);

  // a closed PHY or ctrlupd window gives no budget from the second cycle on,
  // because the budget register lags the close by one cycle
  reg close_seen;
  reg close_settled;

  always @(posedge clk) begin
    if (!rst_n) begin
      close_seen <= 1'b0;
      close_settled <= 1'b0;
    end else begin
      close_seen <= (owner_phy || ctrlupd_grant) && ((same_grant && close_seen) || win_close);
      close_settled <= same_grant && close_seen;
    end
  end

  a_budget_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owner_phy || ctrlupd_grant) && same_grant && close_settled |-> win_budget == 0);

  // a unit is queued only while in flight, and an open window never closes
  // while the next queued unit, a lane before any CA unit, still fits
  localparam LANE_COST = 3 + `FMP_APPLY_DRAIN;
  localparam CA_COST = 1 + `FMP_APPLY_DRAIN;
  wire next_fits = (|lane_queued) ? (win_budget >= LANE_COST) : ((|ca_queued) && (win_budget >= CA_COST));

  a_queued_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_queued & ~lane_inflight) == '0 && (ca_queued & ~ca_inflight) == '0);
  a_close_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_close && handshake_open && !freq_claim && !ctrlupd_lost |-> !next_fits);

  // the start-up of a batch, up to its first beat six cycles on, is over
  // before the next batch, measurement or training starts
  reg [2:0] batch_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      batch_age <= 3'd7;
    end else if (batch_start) begin
      batch_age <= 3'd1;
    end else if (batch_age != 3'd7) begin
      batch_age <= batch_age + 1'b1;
    end
  end

  a_batch_startup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && (batch_start || (|go_rise) || $rose(train_go)) |-> batch_age == 3'd7);

  a_budget_idle :
  assert property (@(posedge clk) disable iff (!rst_n) owner_none |-> win_budget == 0);
  a_safe_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      safe_point |-> (owner_none || init_only) && !upd_busy && !mstr_busy);

  // measurement phyupd only below its limit; lanes and CA units alike
  localparam NUM_UNITS = NUM_LANES + NUM_CHANNELS;
  wire [NUM_UNITS-1:0] unit_dirty = {ca_dirty, lane_dirty};
  wire [NUM_UNITS-1:0] unit_pending = unit_dirty | {ca_inflight, lane_inflight};
  wire [NUM_UNITS*`FMP_AGE_W-1:0] unit_age = {ca_age, lane_age};
  reg [`FMP_AGE_W+5:0] limit;
  reg [`FMP_TIMER_W-1:0] meas_span;
  reg [`FMP_AGE_W-1:0] oldest_dirty;
  reg [`FMP_AGE_W-1:0] oldest_pending;
  reg any_dirty;
  integer lane;

  always @(*) begin
    meas_span = cfg_tphyupd_window[cfg_phyupd_meas_type*`FMP_TIMER_W+:`FMP_TIMER_W];
    if (cfg_retry_gap > meas_span) meas_span = cfg_retry_gap;
    limit = {6'b0, cfg_age_hard} - cfg_tphyupd_resp - meas_span - 2 * `FMP_RELEASE_MARGIN;
    oldest_dirty = 0;
    oldest_pending = 0;
    any_dirty = 1'b0;
    for (lane = 0; lane < NUM_UNITS; lane = lane + 1) begin
      if (unit_dirty[lane]) begin
        any_dirty = 1'b1;
        if (unit_age[lane*`FMP_AGE_W+:`FMP_AGE_W] > oldest_dirty) begin
          oldest_dirty = unit_age[lane*`FMP_AGE_W+:`FMP_AGE_W];
        end
      end
      if (unit_pending[lane] && unit_age[lane*`FMP_AGE_W+:`FMP_AGE_W] > oldest_pending) begin
        oldest_pending = unit_age[lane*`FMP_AGE_W+:`FMP_AGE_W];
      end
    end
  end

  a_meas_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_start && upd_meas_now && any_dirty |-> !limit[`FMP_AGE_W+5] && oldest_dirty < limit);

  // a lane at AGE_HARD gets a request while the engine is ready
  reg [7:0] hard_wait;

  // the checker's own counter starts known, so a random power-up state of
  // the simulator cannot fire the check before the first reset
  initial hard_wait = 8'd0;
  wire hard_waiting = any_dirty && oldest_dirty >= cfg_age_hard && owner_none && upd_ready
      && !upd_busy && !mstr_busy && !init_window && !freq_claim && !ctrl_request;

  always @(posedge clk) begin
    if (!rst_n || !hard_waiting) begin
      hard_wait <= 8'd0;
    end else if (hard_wait != 8'hff) begin
      hard_wait <= hard_wait + 1'b1;
    end
  end

  a_hard_served :
  assert property (@(posedge clk) disable iff (!rst_n) hard_wait <= RESPONSE_BOUND);

  // a dirty CA unit raises the code batch in the first cycle the interface
  // is free for it, unless a phymstr goes first
  wire ca_waiting = (|ca_dirty) && owner_none && !ctrlupd_grant && upd_ready && !upd_busy && !mstr_busy
      && !init_window && !freq_claim && !ctrl_request;

  a_ca_raises :
  assert property (@(posedge clk) disable iff (!rst_n)
      ca_waiting |-> mstr_start || (upd_start && !upd_meas_now));

  // a residency batches lanes only, so it never starts a batch for CA units
  a_lp_batch_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) batch_start && lp_grant |-> |lane_dirty);

  // a retrain raises its phymstr only while every dirty or in-flight unit is
  // below AGE_HARD - T_PHYMSTR_RESP - FMP_PHYMSTR_HANDSHAKE
  wire signed [`FMP_AGE_W+17:0] retrain_limit = $signed({18'd0, cfg_age_hard})
      - $signed({{(`FMP_AGE_W + 2) {1'b0}}, cfg_tphymstr_resp}) - `FMP_PHYMSTR_HANDSHAKE;
  wire retrain_over = (|unit_pending) && (retrain_limit <= $signed({18'd0, oldest_pending}));

  a_retrain_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && mstr_start && retrain_active && !$past(
      cfg_phymstr_esc_en && ((|lane_at_max) || (|ca_at_max))
  ) |-> !retrain_over);

endmodule

bind fmp_upd_arbiter fmp_upd_arbiter_sva #(
    .NUM_LANES(NUM_LANES),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_upd_arbiter_sva (
    .point_run_set(u_meas_sched.run_set),
    .point_active(u_meas_sched.active_reg),
    .point_pending(u_meas_sched.pending_reg),
    .*
);
