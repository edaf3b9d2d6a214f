`timescale 1ns / 1ps
`include "fmp_defs.vh"

module tb_meas_point;

  localparam int NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int MEAS_LAG = 12;
  localparam int LANE_BEATS = 3;
  localparam int LANE_COST = 3 + `FMP_APPLY_DRAIN;
  localparam int RDC = 0;
  localparam int OSC = 1;
  localparam int VREF = 2;

  logic clk = 1'b0;
  always #1.39 clk = ~clk;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, message);
  endtask

  // configuration
  logic [`FMP_SEQ_LEN_W-1:0] cfg_rdc_len;
  logic [`FMP_SEQ_LEN_W-1:0] cfg_vref_len;
  logic [`FMP_TIMER_W-1:0] osc_meas_need;
  logic [`FMP_AGE_W-1:0] cfg_meas_age_hard;
  logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window;
  logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_min;
  logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_max;
  localparam logic [`FMP_PHYUPD_TYPE_W-1:0] MEAS_TYPE = 2'd1;

  // stimulus; the top takes each due flag through its tracker's enable
  logic [2:0] due;
  logic [2:0] enabled;
  logic [`FMP_AGE_W-1:0] meas_age;
  logic init_window;
  logic dfi_ctrlupd_req;
  logic [NUM_LANES-1:0] lane_dirty;
  logic [NUM_LANES-1:0] lane_inflight;
  logic [NUM_LANES-1:0] lane_queued;

  // arbiter outputs
  logic batch_start;
  logic win_close;
  logic win_lost;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  logic meas_grant;
  logic [2:0] meas_go;
  logic [2:0] meas_end;
  logic [2:0] seq_done;
  logic [2:0] seq_refused;
  logic train_go;
  logic upd_start;
  logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type;
  logic mstr_start;
  logic win_release;
  logic ctrlupd_grant;
  logic ctrlupd_work;
  logic ctrlupd_release;
  logic lp_grant;
  logic freq_grant;
  logic hard_age;
  logic [`FMP_OWNER_W-1:0] owner;
  logic safe_point;
  logic win_event;
  logic err_phyupd_timeout;
  logic err_meas_timeout;

  // engines
  logic ctrlupd_claim;
  logic ctrlupd_win_open;
  logic ctrlupd_lost;
  logic [`FMP_TIMER_W-1:0] ctrlupd_remaining;
  logic [`FMP_TIMER_W-1:0] ctrlupd_room;
  logic err_ctrlupd;
  logic ctrlupd_req_live;
  logic dfi_ctrlupd_ack;
  logic upd_busy;
  logic phy_last;
  logic upd_ready;
  logic phy_win_open;
  logic [`FMP_TIMER_W-1:0] phy_win_remaining;
  logic apply_busy;
  logic inj_busy;

  fmp_upd_arbiter #(
      .NUM_LANES(NUM_LANES),
      .NUM_RANKS(NUM_RANKS),
      .NUM_CHANNELS(1)
  ) u_upd_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_age_soft(13'd8000),
      .cfg_age_hard(13'd8100),
      .cfg_meas_age_hard(cfg_meas_age_hard),
      .cfg_phyupd_code_type(2'd0),
      .cfg_phyupd_meas_type(MEAS_TYPE),
      .cfg_tphyupd_resp(16'd16),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_retry_gap(16'd8),
      .cfg_tphymstr_resp(16'd16),
      .commit_waiting(1'b0),
      .cfg_phymstr_esc_en(1'b0),
      .cfg_refresh_align_en(1'b0),
      .cfg_rdc_len(cfg_rdc_len),
      .cfg_vref_len(cfg_vref_len),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_queued(lane_queued),
      .lane_age({NUM_LANES * `FMP_AGE_W{1'b0}}),
      .lane_at_max({NUM_LANES{1'b0}}),
      .ca_dirty(1'b0),
      .ca_inflight(1'b0),
      .ca_queued(1'b0),
      .ca_age({`FMP_AGE_W{1'b0}}),
      .ca_at_max(1'b0),
      .rdc_due(due[RDC] & enabled[RDC]),
      .osc_due(due[OSC] & enabled[OSC]),
      .vref_due(due[VREF] & enabled[VREF]),
      .meas_age(meas_age),
      .osc_meas_need(osc_meas_need),
      .refresh_seen(1'b0),
      .batch_start(batch_start),
      .win_close(win_close),
      .win_lost(win_lost),
      .win_budget(win_budget),
      .apply_busy(apply_busy),
      .meas_grant(meas_grant),
      .inj_busy(inj_busy),
      .rdc_meas_go(meas_go[RDC]),
      .rdc_meas_end(meas_end[RDC]),
      .rdc_seq_done(seq_done[RDC]),
      .rdc_seq_ok(1'b1),
      .rdc_seq_refused(seq_refused[RDC]),
      .osc_meas_go(meas_go[OSC]),
      .osc_meas_end(meas_end[OSC]),
      .osc_meas_blocked(1'b0),
      .vref_meas_go(meas_go[VREF]),
      .vref_meas_end(meas_end[VREF]),
      .vref_seq_done(seq_done[VREF]),
      .vref_seq_ok(1'b1),
      .vref_seq_refused(seq_refused[VREF]),
      .train_req(1'b0),
      .retrain_active(1'b0),
      .train_go(train_go),
      .train_end(1'b0),
      .upd_start(upd_start),
      .upd_type(upd_type),
      .mstr_start(mstr_start),
      .win_release(win_release),
      .upd_busy(upd_busy),
      .mstr_busy(1'b0),
      .phy_last(phy_last),
      .upd_ready(upd_ready),
      .mstr_ready(1'b0),
      .phy_win_open(phy_win_open),
      .phy_win_remaining(phy_win_remaining),
      .upd_timeout(1'b0),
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
      .lp_claim(1'b0),
      .lp_grant(lp_grant),
      .lp_win_open(1'b0),
      .lp_remaining(16'd0),
      .freq_claim(1'b0),
      .freq_grant(freq_grant),
      .init_window(init_window),
      .ctrl_request(ctrlupd_req_live),
      .hard_age(hard_age),
      .owner(owner),
      .safe_point(safe_point),
      .win_event(win_event),
      .err_phyupd_timeout(err_phyupd_timeout),
      .err_meas_timeout(err_meas_timeout)
  );

  fmp_ctrlupd u_ctrlupd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tctrlupd_min(cfg_tctrlupd_min),
      .cfg_tctrlupd_max(cfg_tctrlupd_max),
      .owner(owner),
      .phy_req(upd_busy),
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
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack)
  );

  // phyupd engine: acknowledged two cycles after the request, window of
  // T_PHYUPD_TYPE cycles with W - 1 left in its first cycle
  typedef enum int {
    PHY_IDLE,
    PHY_RESP,
    PHY_WINDOW,
    PHY_LAST
  } phy_state_t;
  phy_state_t phy_state;
  int phy_timer;
  int phy_windows;

  assign upd_busy = (phy_state != PHY_IDLE);
  assign phy_last = (phy_state == PHY_LAST);
  assign phy_win_open = (phy_state == PHY_WINDOW);
  assign phy_win_remaining = phy_win_open ? `FMP_TIMER_W'(phy_timer) : '0;
  assign upd_ready = (phy_state == PHY_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_state <= PHY_IDLE;
      phy_timer <= 0;
    end else begin
      case (phy_state)
        PHY_IDLE: begin
          if (upd_start) begin
            if (upd_type != MEAS_TYPE) fail("code-batch phyupd raised");
            phy_state <= PHY_RESP;
            phy_timer <= 2;
            phy_windows <= phy_windows + 1;
          end
        end
        PHY_RESP: begin
          if (phy_timer > 1) begin
            phy_timer <= phy_timer - 1;
          end else begin
            phy_state <= PHY_WINDOW;
            phy_timer <= int'(cfg_tphyupd_window[MEAS_TYPE*`FMP_TIMER_W+:`FMP_TIMER_W]) - 1;
          end
        end
        PHY_WINDOW: begin
          if (win_release || phy_timer <= 1) phy_state <= PHY_LAST;
          else phy_timer <= phy_timer - 1;
        end
        default: phy_state <= PHY_IDLE;
      endcase
    end
  end

  // code file: a batch takes the dirty lanes two cycles after batch_start
  // and streams them one by one while the budget holds a lane
  int batch_wait;
  int stream_lane;
  int stream_beat;
  int lanes_served;

  assign apply_busy = (|lane_inflight) || (batch_wait > 0);

  always_comb begin
    lane_queued = lane_inflight;
    if (stream_lane >= 0) lane_queued[stream_lane] = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_inflight <= '0;
      batch_wait <= 0;
      stream_lane <= -1;
      stream_beat <= 0;
    end else begin
      if (batch_start) batch_wait <= 2;
      else if (batch_wait > 1) batch_wait <= batch_wait - 1;
      else if (batch_wait == 1) begin
        batch_wait <= 0;
        lane_inflight <= lane_dirty;
        lane_dirty <= '0;
      end
      if (stream_lane >= 0) begin
        if (stream_beat == LANE_BEATS - 1) begin
          lane_inflight[stream_lane] <= 1'b0;
          stream_lane <= -1;
          lanes_served <= lanes_served + 1;
        end
        stream_beat <= stream_beat + 1;
      end else if (win_close) begin
        lane_dirty <= lane_dirty | lane_inflight;
        lane_inflight <= '0;
      end else begin
        int pick;
        pick = -1;
        for (int i = 0; i < NUM_LANES; i++) begin
          if (lane_inflight[i] && pick < 0 && int'(win_budget) >= LANE_COST) pick = i;
        end
        stream_lane <= pick;
        stream_beat <= 0;
      end
    end
  end

  // trackers: a go starts the tracker, which requests two cycles later; the
  // injector plays the declared length of every rank when it fits the
  // budget, and the tracker drains four cycles after its last done pulse
  typedef enum int {
    TRK_IDLE,
    TRK_REQ,
    TRK_PLAY,
    TRK_DRAIN,
    TRK_SETTLE
  } tracker_state_t;
  tracker_state_t trk_state[3];
  int trk_timer[3];
  int trk_rank_left[3];
  logic trk_ok[3];
  logic [2:0] go_prev;
  int started_in_window[3];
  int runs[3];
  int refusals;
  int disabled_gos;
  int window_serial;
  int go_window[3];
  int go_order[$];

  function automatic int declared(input int tracker);
    case (tracker)
      RDC: return int'(cfg_rdc_len);
      VREF: return int'(cfg_vref_len);
      default: return int'(osc_meas_need);
    endcase
  endfunction

  assign inj_busy = (trk_state[RDC] == TRK_PLAY) || (trk_state[OSC] == TRK_PLAY)
      || (trk_state[VREF] == TRK_PLAY);

  always @(posedge clk) begin
    if (!rst_n) begin
      go_prev <= '0;
      meas_end <= '0;
      seq_done <= '0;
      seq_refused <= '0;
      for (int t = 0; t < 3; t++) begin
        trk_state[t] <= TRK_IDLE;
        trk_timer[t] <= 0;
        trk_rank_left[t] <= 0;
        trk_ok[t] <= 1'b0;
      end
    end else begin
      go_prev <= meas_go;
      meas_end <= '0;
      seq_done <= '0;
      seq_refused <= '0;
      for (int t = 0; t < 3; t++) begin
        case (trk_state[t])
          TRK_IDLE: begin
            if (meas_go[t] && !go_prev[t] && !enabled[t]) begin
              disabled_gos <= disabled_gos + 1;
              trk_state[t] <= TRK_DRAIN;
              trk_timer[t] <= 1;
              trk_ok[t] <= 1'b0;
            end else if (meas_go[t] && !go_prev[t]) begin
              trk_state[t] <= TRK_REQ;
              trk_timer[t] <= 2;
              go_order.push_back(t);
              go_window[t] <= window_serial;
            end
          end
          TRK_REQ: begin
            if (trk_timer[t] > 1) begin
              trk_timer[t] <= trk_timer[t] - 1;
            end else if (meas_grant && declared(t) != 0
                         && int'(win_budget) >= (t == OSC ? 1 : NUM_RANKS) * declared(t)) begin
              trk_state[t] <= TRK_PLAY;
              trk_timer[t] <= declared(t) - 1;
              trk_rank_left[t] <= (t == OSC) ? 1 : NUM_RANKS;
            end else begin
              refusals <= refusals + 1;
              seq_refused[t] <= (t != OSC);
              trk_state[t] <= TRK_DRAIN;
              trk_timer[t] <= 4;
              trk_ok[t] <= 1'b0;
            end
          end
          TRK_PLAY: begin
            if (!meas_grant) begin
              trk_state[t] <= TRK_DRAIN;
              trk_timer[t] <= 4;
              trk_ok[t] <= 1'b0;
            end else if (trk_timer[t] > 1) begin
              trk_timer[t] <= trk_timer[t] - 1;
            end else begin
              seq_done[t] <= (t != OSC);
              if (trk_rank_left[t] > 1) begin
                trk_rank_left[t] <= trk_rank_left[t] - 1;
                trk_timer[t] <= declared(t);
              end else begin
                trk_state[t] <= TRK_DRAIN;
                trk_timer[t] <= 4;
                trk_ok[t] <= 1'b1;
              end
            end
          end
          TRK_DRAIN: begin
            if (trk_timer[t] > 1) begin
              trk_timer[t] <= trk_timer[t] - 1;
            end else begin
              meas_end[t] <= 1'b1;
              trk_state[t] <= TRK_SETTLE;
              trk_timer[t] <= 3;
              if (trk_ok[t]) begin
                due[t] <= 1'b0;
                runs[t] <= runs[t] + 1;
              end
            end
          end
          default: begin
            if (trk_timer[t] > 1) trk_timer[t] <= trk_timer[t] - 1;
            else trk_state[t] <= TRK_IDLE;
          end
        endcase
      end
    end
  end

  // windows, counted from the owner
  logic [`FMP_OWNER_W-1:0] owner_prev;
  always @(posedge clk) begin
    owner_prev <= owner;
    if (rst_n && owner != owner_prev && owner != `FMP_OWNER_NONE) window_serial <= window_serial + 1;
  end

  // every acknowledged ctrlupd window starts a batch or a measurement that
  // plays a sequence
  bit window_open;
  bit window_work;
  int empty_windows;
  logic [2:0] plays_prev;
  wire [2:0] plays = {trk_state[VREF] == TRK_PLAY, trk_state[OSC] == TRK_PLAY, trk_state[RDC] == TRK_PLAY};

  always @(posedge clk) begin
    plays_prev <= plays;
    if (dfi_ctrlupd_ack) begin
      window_open <= 1'b1;
      if (!window_open) window_work <= batch_start || (|(plays & ~plays_prev));
      else if (batch_start || (|(plays & ~plays_prev))) window_work <= 1'b1;
    end else if (window_open) begin
      window_open <= 1'b0;
      if (!window_work) empty_windows <= empty_windows + 1;
    end
  end

  // needs of the specification: every rank of the read-center and VREF
  // slots, the oscillator's own need, and the start-up of each
  function automatic int need_of(input int tracker);
    return (tracker == OSC ? int'(osc_meas_need) : NUM_RANKS * declared(tracker)) + MEAS_LAG;
  endfunction

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((owner != `FMP_OWNER_NONE || trk_state[RDC] != TRK_IDLE || trk_state[OSC] != TRK_IDLE
            || trk_state[VREF] != TRK_IDLE || apply_busy) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 5000) fail("block did not return to idle");
    settle(8);
  endtask

  // one ctrlupd request held until the acknowledge falls or for hold cycles
  task automatic ctrlupd_window(input int hold, output bit acked);
    int held;
    acked = 1'b0;
    held = 0;
    @(posedge clk);
    dfi_ctrlupd_req <= 1'b1;
    @(posedge clk);
    while (held < hold || dfi_ctrlupd_ack) begin
      @(posedge clk);
      held++;
      if (dfi_ctrlupd_ack) acked = 1'b1;
      if (acked && !dfi_ctrlupd_ack) break;
    end
    dfi_ctrlupd_req <= 1'b0;
    wait_idle();
  endtask

  // the measurements that started, in order, since the last call
  function automatic string order_text();
    string text;
    text = "";
    foreach (go_order[i]) text = {text, go_order[i] == RDC ? "rdc " : go_order[i] == OSC ? "osc " : "vref "};
    return text;
  endfunction

  // an empty order, for windows that must run no measurement
  int none[$];

  task automatic expect_order(input string name, input int expected[$], input bit one_window);
    bit same;
    same = (go_order.size() == expected.size());
    foreach (expected[i]) if (same && go_order[i] != expected[i]) same = 1'b0;
    if (!same) fail($sformatf("%s: measurements started: %s", name, order_text()));
    if (one_window && go_order.size() > 1) begin
      foreach (go_order[i]) begin
        if (go_window[go_order[i]] != go_window[go_order[0]])
          fail($sformatf("%s: measurements of one due point in two windows", name));
      end
    end
    $display("%s: started %s", name, go_order.size() == 0 ? "none" : order_text());
    go_order.delete();
  endtask

  int sum_two;
  int sum_three;
  int saved_refusals;
  int work_seen;
  bit acked;

  // A discard raises the oscillator need at once. Whenever the point holds
  // every tracker, the sum that sizes a window must hold the need of now.
  localparam logic [`FMP_TIMER_W-1:0] OSC_NEED_LOW = 16'd60;
  localparam logic [`FMP_TIMER_W-1:0] OSC_NEED_HIGH = 16'd160;
  bit rise_watch;
  int whole_point_cycles;
  int rise_violations;
  int point_now;

  always_comb point_now = need_of(RDC) + need_of(OSC) + need_of(VREF);

  always @(posedge clk) begin
    if (due == 3'b111 && trk_state[RDC] == TRK_IDLE && trk_state[OSC] == TRK_IDLE
        && trk_state[VREF] == TRK_IDLE)
      whole_point_cycles <= whole_point_cycles + 1;
    else whole_point_cycles <= 0;
  end

  always @(posedge clk) begin
    if (rise_watch && whole_point_cycles >= 8) begin
      if (ctrlupd_work && lane_dirty == '0 && int'(ctrlupd_room) < point_now) begin
        rise_violations++;
        fail($sformatf("ctrlupd work with room %0d for a point needing %0d", ctrlupd_room, point_now));
      end
      if (u_upd_arbiter.u_meas_sched.need_valid && int'(u_upd_arbiter.u_meas_sched.need_sum) < point_now) begin
        rise_violations++;
        fail($sformatf("need_valid with sum %0d for a point needing %0d",
                       u_upd_arbiter.u_meas_sched.need_sum, point_now));
      end
      if (u_upd_arbiter.u_meas_sched.start && !u_upd_arbiter.u_meas_sched.unlimited
          && int'(u_upd_arbiter.u_meas_sched.need_sum) < point_now) begin
        rise_violations++;
        fail($sformatf("point started on sum %0d, needing %0d", u_upd_arbiter.u_meas_sched.need_sum,
                       point_now));
      end
    end
  end

  // the need rises offset cycles after the cycle in which a ctrlupd request
  // is first seen (negative: before it)
  task automatic ctrlupd_rise(input int offset, output bit acked);
    osc_meas_need = OSC_NEED_LOW;
    due <= 3'b111;
    settle(12);
    if (offset < 0) begin
      osc_meas_need <= OSC_NEED_HIGH;
      repeat (-offset - 1) @(posedge clk);
    end
    fork
      ctrlupd_window(40, acked);
      if (offset >= 0) begin
        @(posedge clk);
        repeat (offset) @(posedge clk);
        osc_meas_need <= OSC_NEED_HIGH;
      end
    join
  endtask

  // the same around the decision of a measurement phyupd window, offset
  // cycles after the cycle of its raise
  task automatic phyupd_rise(input int offset);
    osc_meas_need = OSC_NEED_LOW;
    due <= 3'b111;
    settle(12);
    meas_age = 13'd200;
    @(posedge clk iff upd_start);
    meas_age = 13'd0;
    repeat (offset) @(posedge clk);
    osc_meas_need <= OSC_NEED_HIGH;
    wait_idle();
  endtask

  // One ctrlupd request with a change of the due point that is seen from
  // offset cycles after the request's first cycle (negative: before it). The
  // acknowledge is decided in the request's cycle 2, so a change seen up to
  // then must leave no acknowledged window empty.
  typedef enum int {
    CHANGE_DISABLE,
    CHANGE_DUE,
    CHANGE_LENGTH,
    CHANGE_OSC_NEED
  } change_t;

  task automatic apply_change(input change_t change);
    case (change)
      CHANGE_DISABLE: enabled[RDC] <= 1'b0;
      CHANGE_DUE: due[VREF] <= 1'b1;
      CHANGE_LENGTH: cfg_rdc_len <= cfg_rdc_len + 16'd20;
      default: osc_meas_need <= osc_meas_need + 16'd60;
    endcase
  endtask

  task automatic change_around(input change_t change, input int offset, output bit acked, output bit empty);
    int empty_before;
    cfg_rdc_len = 16'd40;
    osc_meas_need = OSC_NEED_LOW;
    enabled <= 3'b111;
    due <= (change == CHANGE_OSC_NEED) ? 3'b011 : 3'b001;
    settle(12);
    // room for the point as it is, and not for the changed one
    cfg_tctrlupd_max = 16'(((change == CHANGE_OSC_NEED) ? sum_two : need_of(RDC)) + 3 + 4);
    settle(4);
    empty_before = empty_windows;
    if (offset < 0) begin
      apply_change(change);
      repeat (-offset) @(posedge clk);
    end
    fork
      ctrlupd_window(40, acked);
      if (offset >= 0) begin
        @(posedge clk);
        repeat (offset) @(posedge clk);
        apply_change(change);
      end
    join
    empty = (empty_windows != empty_before);
    enabled = 3'b111;
    due = 3'b000;
    go_order.delete();
    wait_idle();
  endtask

  always @(posedge clk) if (ctrlupd_work) work_seen++;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cfg_rdc_len = 16'd40;
    cfg_vref_len = 16'd36;
    osc_meas_need = 16'd60;
    cfg_meas_age_hard = 13'd64;
    cfg_tctrlupd_min = 16'd8;
    cfg_tctrlupd_max = 16'd1000;
    cfg_tphyupd_window = {16'd1024, 16'd512, 16'd256, 16'd64};
    due = '0;
    enabled = '1;
    meas_age = '0;
    init_window = 1'b1;
    dfi_ctrlupd_req = 1'b0;
    lane_dirty = '0;
    refusals = 0;
    disabled_gos = 0;
    empty_windows = 0;
    whole_point_cycles = 0;
    rise_watch = 1'b0;
    window_serial = 0;
    phy_windows = 0;
    lanes_served = 0;
    for (int t = 0; t < 3; t++) runs[t] = 0;
    sum_two = need_of(RDC) + need_of(OSC);
    sum_three = sum_two + need_of(VREF);
    $display("needs: rdc %0d, osc %0d, vref %0d", need_of(RDC), need_of(OSC), need_of(VREF));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // initialization runs every due measurement, with no budget
    settle(4);
    due <= 3'b111;
    settle(600);
    expect_order("initialization", {RDC, OSC, VREF}, 1'b1);
    if (due != 3'b000) fail("a due flag left after initialization");
    init_window = 1'b0;
    wait_idle();

    // a ctrlupd window that fits two measurements and not all three is not
    // acknowledged, and nothing starts
    due <= 3'b111;
    settle(4);
    cfg_tctrlupd_max = 16'(sum_two + 24);
    settle(4);
    work_seen = 0;
    ctrlupd_window(40, acked);
    if (acked) fail("ctrlupd acknowledged with room for two of three due measurements");
    if (work_seen != 0) fail("ctrlupd_work with room for two of three due measurements");
    expect_order("ctrlupd fitting two of three", none, 1'b0);

    // one that fits all three runs them in order in the same window
    cfg_tctrlupd_max = 16'(sum_three + 8);
    settle(4);
    ctrlupd_window(40, acked);
    if (!acked) fail("ctrlupd not acknowledged with room for the due point");
    expect_order("ctrlupd fitting three", {RDC, OSC, VREF}, 1'b1);
    if (due != 3'b000) fail($sformatf("due flags %b after a window that held the due point", due));

    // a code batch that leaves room for two of three: the batch runs, no
    // measurement starts and the window is released
    due <= 3'b111;
    lane_dirty <= 1;
    cfg_tctrlupd_max = 16'(sum_three - 4);
    settle(4);
    ctrlupd_window(40, acked);
    if (!acked) fail("ctrlupd not acknowledged for a dirty lane");
    if (lane_dirty != 0 || lane_inflight != 0) fail("lane not served in the ctrlupd window");
    expect_order("ctrlupd batch then two of three", none, 1'b0);
    if (due != 3'b111) fail("due flags served without a measurement");

    // the same with room for the batch and the whole point
    lane_dirty <= 1;
    cfg_tctrlupd_max = 16'(sum_three + 60);
    settle(4);
    ctrlupd_window(40, acked);
    expect_order("ctrlupd batch then three", {RDC, OSC, VREF}, 1'b1);

    // a tracker due after the point started waits for the next window
    due <= 3'b011;
    fork
      ctrlupd_window(40, acked);
      begin
        wait (meas_go[RDC]);
        due[VREF] <= 1'b1;
      end
    join
    expect_order("VREF due during the window", {RDC, OSC}, 1'b1);
    if (due != 3'b100) fail($sformatf("due flags %b after the window", due));
    ctrlupd_window(40, acked);
    expect_order("VREF in the next window", {VREF}, 1'b1);

    // a measurement phyupd window one cycle short of the point opens and
    // starts nothing; one that holds the point runs all three
    cfg_tctrlupd_max = 16'd1000;
    cfg_tphyupd_window[MEAS_TYPE*`FMP_TIMER_W+:`FMP_TIMER_W] = 16'(sum_three);
    due <= 3'b111;
    meas_age = 13'd200;
    phy_windows = 0;
    settle(300);
    if (phy_windows < 2) fail("measurement phyupd not raised again after an empty window");
    expect_order("measurement window one cycle short", none, 1'b0);
    cfg_tphyupd_window[MEAS_TYPE*`FMP_TIMER_W+:`FMP_TIMER_W] = 16'(sum_three + 1);
    wait (phy_state == PHY_IDLE);
    phy_windows = 0;
    settle(40);
    meas_age = 13'd0;
    wait_idle();
    if (phy_windows != 1) fail($sformatf("%0d measurement phyupd windows for one due point", phy_windows));
    expect_order("measurement window holding the point", {RDC, OSC, VREF}, 1'b1);

    // a discard in each cycle around a window decision, with a window that
    // fits the point on the old need and not on the new one
    rise_violations = 0;
    rise_watch = 1'b1;
    begin
      int low_sum;
      int high_sum;
      int saved_refusals;

      saved_refusals = refusals;
      low_sum = sum_three;
      high_sum = sum_three - int'(OSC_NEED_LOW) + int'(OSC_NEED_HIGH);
      cfg_tctrlupd_max = 16'(low_sum + 8);
      settle(4);
      for (int offset = -3; offset <= 6; offset++) begin
        ctrlupd_rise(offset, acked);
        $display("ctrlupd, need rising at cycle %0d: %s, started %s", offset, acked ? "acknowledged" : "refused",
                 go_order.size() == 0 ? "none" : order_text());
        go_order.delete();
      end

      // a rise in the request's first cycle costs no acknowledge when the
      // new need fits too
      cfg_tctrlupd_max = 16'(high_sum + 8);
      settle(4);
      ctrlupd_rise(0, acked);
      if (!acked) fail("ctrlupd not acknowledged after a need rise, with room for the new need");
      expect_order("ctrlupd after a need rise", {RDC, OSC, VREF}, 1'b1);
      cfg_tctrlupd_max = 16'd1000;

      cfg_tphyupd_window[MEAS_TYPE*`FMP_TIMER_W+:`FMP_TIMER_W] = 16'(low_sum + 1);
      for (int offset = 0; offset <= 8; offset++) begin
        phyupd_rise(offset);
        $display("measurement phyupd, need rising at cycle %0d: started %s", offset,
                 go_order.size() == 0 ? "none" : order_text());
        go_order.delete();
      end

      // a rise after the decision leaves the oscillator to refuse in its window
      $display("oscillator refusals after a need rise %0d", refusals - saved_refusals);
      refusals = saved_refusals;
    end
    rise_watch = 1'b0;
    osc_meas_need = OSC_NEED_LOW;
    if (rise_violations != 0) $display("%0d decisions on a need below the need now", rise_violations);

    // the due point changed around the acknowledge decision: a tracker
    // disabled, a tracker due that does not fit beside the point, a longer
    // slot and a higher oscillator need
    cfg_tctrlupd_min = 16'd8;
    saved_refusals = refusals;
    for (int change = CHANGE_DISABLE; change <= CHANGE_OSC_NEED; change++) begin
      for (int offset = -3; offset <= 4; offset++) begin
        bit empty;
        change_around(change_t'(change), offset, acked, empty);
        $display("%s seen in request cycle %0d: %s%s", change_t'(change).name(), offset + 1,
                 acked ? "acknowledged" : "not acknowledged", empty ? ", window empty" : "");
        if (empty && offset <= 1)
          fail($sformatf("%s seen in request cycle %0d left an acknowledged window empty", change_t'(change).name(),
                         offset + 1));
      end
    end
    cfg_rdc_len = 16'd40;
    osc_meas_need = OSC_NEED_LOW;
    cfg_tctrlupd_max = 16'd1000;
    // a change seen after the decision leaves the tracker to refuse or to
    // take its go disabled
    $display("changes after the decision: %0d refusals, %0d gos to a disabled tracker", refusals - saved_refusals,
             disabled_gos);
    refusals = saved_refusals;

    $display("refusals %0d, lanes served %0d, runs rdc %0d osc %0d vref %0d", refusals, lanes_served,
             runs[RDC], runs[OSC], runs[VREF]);
    if (refusals != 0) fail("a measurement of a started due point was refused");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
