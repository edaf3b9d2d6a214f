`include "fmp_defs.vh"

module fmp_upd_arbiter #(
    parameter NUM_LANES = 16,
    parameter NUM_RANKS = 2,
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_AGE_W-1:0] cfg_age_soft,
    input wire [`FMP_AGE_W-1:0] cfg_age_hard,
    input wire [`FMP_AGE_W-1:0] cfg_meas_age_hard,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    input wire [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input wire [`FMP_TIMER_W-1:0] cfg_retry_gap,
    input wire [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    input wire commit_waiting,
    input wire cfg_phymstr_esc_en,
    input wire cfg_refresh_align_en,
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_rdc_len,
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_vref_len,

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
    input wire rdc_due,
    input wire osc_due,
    input wire vref_due,
    input wire [`FMP_AGE_W-1:0] meas_age,
    input wire [`FMP_TIMER_W-1:0] osc_meas_need,
    input wire refresh_seen,

    output wire batch_start,
    output wire win_close,
    output wire win_lost,
    output wire [`FMP_BUDGET_W-1:0] win_budget,
    input wire apply_busy,
    output wire meas_grant,
    input wire inj_busy,
    output wire rdc_meas_go,
    input wire rdc_meas_end,
    input wire rdc_seq_done,
    input wire rdc_seq_ok,
    input wire rdc_seq_refused,
    output wire osc_meas_go,
    input wire osc_meas_end,
    input wire osc_meas_blocked,
    output wire vref_meas_go,
    input wire vref_meas_end,
    input wire vref_seq_done,
    input wire vref_seq_ok,
    input wire vref_seq_refused,
    input wire train_req,
    input wire retrain_active,
    output wire train_go,
    input wire train_end,

    output wire upd_start,
    output wire [`FMP_PHYUPD_TYPE_W-1:0] upd_type,
    output wire mstr_start,
    output wire win_release,
    input wire upd_busy,
    input wire mstr_busy,
    input wire phy_last,
    input wire upd_ready,
    input wire mstr_ready,
    input wire phy_win_open,
    input wire [`FMP_TIMER_W-1:0] phy_win_remaining,
    input wire upd_timeout,

    input wire ctrlupd_req,
    input wire ctrlupd_ack,
    input wire ctrlupd_claim,
    output wire ctrlupd_grant,
    input wire ctrlupd_win_open,
    input wire ctrlupd_lost,
    input wire [`FMP_TIMER_W-1:0] ctrlupd_remaining,
    input wire [`FMP_TIMER_W-1:0] ctrlupd_room,
    output wire ctrlupd_work,
    output wire ctrlupd_release,
    input wire lp_claim,
    output wire lp_grant,
    input wire lp_win_open,
    input wire [`FMP_TIMER_W-1:0] lp_remaining,
    input wire freq_claim,
    output wire freq_grant,
    input wire init_window,
    input wire ctrl_request,
    output wire hard_age,

    output wire [`FMP_OWNER_W-1:0] owner,
    output wire safe_point,
    output wire win_event,
    output wire err_phyupd_timeout,
    output wire err_meas_timeout
);

  // window phases
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PHASE_WAIT = 3'd1;
  localparam [PHASE_W-1:0] PHASE_BATCH = 3'd2;
  localparam [PHASE_W-1:0] PHASE_MEAS = 3'd3;
  localparam [PHASE_W-1:0] PHASE_MEAS_DRAIN = 3'd4;
  localparam [PHASE_W-1:0] PHASE_RELEASE = 3'd5;
  localparam [PHASE_W-1:0] PHASE_LOOP = 3'd6;
  localparam [PHASE_W-1:0] PHASE_TRAIN = 3'd7;

  // a lane's budget is judged at its first beat on the code bus, which
  // follows the code file's start decision by three cycles, and the budget
  // register adds one more
  localparam BUDGET_LAG = 4;
  // the code file may wait out its landing pipeline before the snapshot
  localparam SETTLE_W = 3;
  localparam [SETTLE_W-1:0] BATCH_SETTLE = 3'd7;
  localparam LANE_COST = 3 + `FMP_APPLY_DRAIN;
  localparam CA_COST = 1 + `FMP_APPLY_DRAIN;

  localparam [`FMP_BUDGET_W:0] BUDGET_TAKE = `FMP_RELEASE_MARGIN + BUDGET_LAG;

  function [`FMP_BUDGET_W-1:0] budget_of;
    input [`FMP_TIMER_W-1:0] remaining;
    reg [`FMP_BUDGET_W:0] difference;
    begin
      difference = {1'b0, remaining} - BUDGET_TAKE;
      budget_of = difference[`FMP_BUDGET_W] ? {`FMP_BUDGET_W{1'b0}} : difference[`FMP_BUDGET_W-1:0];
    end
  endfunction

  // a tracker or the sequencer keeps running after its window closes, so
  // the owner can move on while the unit is still busy
  reg train_busy_reg;
  // a measurement waits for the sequencer, which can still be finishing
  // after its window was lost, as training waits for the trackers
  wire train_running = train_busy_reg & ~train_end;

  wire phy_busy = upd_busy | mstr_busy;
  wire freq_wanted = init_window | freq_claim;
  reg ctrlupd_req_prev_reg;
  wire ctrlupd_rise = ctrlupd_req & ~ctrlupd_req_prev_reg;
  // a PHY request never rises in the cycle after a controller request was
  // high, so the unregistered request gates the start pulses
  wire phy_free = ~phy_busy & ~ctrl_request;

  // owner and window sequencing
  reg [`FMP_OWNER_W-1:0] owner_reg;
  reg [`FMP_OWNER_W-1:0] owner_next;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg carry_codes_reg;
  reg carry_codes_next;
  reg carry_meas_reg;
  reg carry_meas_next;
  reg carry_train_reg;
  reg carry_train_next;
  reg meas_kind_reg;
  reg meas_kind_next;
  reg opened_reg;
  reg opened_next;
  reg closed_reg;
  reg closed_next;
  reg short_reg;
  reg short_next;
  reg [SETTLE_W-1:0] settle_reg;
  reg [SETTLE_W-1:0] settle_next;
  reg [`FMP_BUDGET_W-1:0] budget_reg;
  reg [`FMP_BUDGET_W-1:0] budget_next;
  reg train_tried_reg;
  reg train_seen_reg;

  // a started program raises phymstr under the escalation's conditions, once
  // per program
  // training shares the injector and the read path with the trackers, so it
  // waits until neither is finishing an earlier measurement
  wire trackers_busy;
  wire train_due = train_req & ~train_tried_reg & ~train_busy_reg & ~trackers_busy;

  // measurement scheduling
  wire rdc_ready;
  wire osc_ready;
  wire vref_ready;
  wire [`FMP_TIMER_W+2:0] need_sum;
  wire need_valid;

  // apply stream idle
  wire units_inflight = (|lane_inflight) | (|ca_inflight);
  wire apply_idle = ~apply_busy & ~units_inflight & (settle_reg == {SETTLE_W{1'b0}});

  // ages, thresholds and the requests they call for
  wire code_wanted;
  wire meas_wanted;
  wire esc_wanted;

  fmp_upd_policy #(
      .NUM_LANES(NUM_LANES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_policy (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_age_soft(cfg_age_soft),
      .cfg_age_hard(cfg_age_hard),
      .cfg_meas_age_hard(cfg_meas_age_hard),
      .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_retry_gap(cfg_retry_gap),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .commit_waiting(commit_waiting),
      .cfg_phymstr_esc_en(cfg_phymstr_esc_en),
      .cfg_refresh_align_en(cfg_refresh_align_en),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_age(lane_age),
      .lane_at_max(lane_at_max),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_age(ca_age),
      .ca_at_max(ca_at_max),
      .rdc_due(rdc_due),
      .osc_due(osc_due),
      .vref_due(vref_due),
      .meas_age(meas_age),
      .refresh_seen(refresh_seen),
      .rdc_ready(rdc_ready),
      .osc_ready(osc_ready),
      .vref_ready(vref_ready),
      .need_sum(need_sum),
      .need_valid(need_valid),
      .train_due(train_due),
      .retrain_active(retrain_active),
      .upd_ready(upd_ready),
      .mstr_ready(mstr_ready),
      .phy_free(phy_free),
      .apply_idle(apply_idle),
      .ctrlupd_room(ctrlupd_room),
      .code_wanted(code_wanted),
      .meas_wanted(meas_wanted),
      .esc_wanted(esc_wanted),
      .ctrlupd_work(ctrlupd_work),
      .hard_age(hard_age)
  );

  reg upd_start_now;
  reg upd_meas_now;
  reg mstr_start_now;
  reg batch_now;
  reg close_now;
  reg work_start;
  reg meas_start;

  wire owner_phy = (owner_reg == `FMP_OWNER_PHYUPD) || (owner_reg == `FMP_OWNER_PHYMSTR);
  wire owner_lowpower = (owner_reg == `FMP_OWNER_LOWPOWER);
  wire budget_short = (budget_reg < LANE_COST);
  // units already started finish on their own, so only the queued ones can
  // close the batch: a lane at a lane's cost, the CA units behind the lanes
  // at one beat's cost
  wire lanes_queued = |lane_queued;
  wire units_queued = lanes_queued | (|ca_queued);
  wire batch_short = ((budget_reg < CA_COST) & units_queued) | (budget_short & lanes_queued);

  // a residency batch takes lanes only, so CA units count there for no batch
  wire batch_dirty = (|lane_dirty) | (|ca_dirty);
  wire loop_dirty = (|lane_dirty) | ((owner_reg == `FMP_OWNER_FREQ) & (|ca_dirty));

  // initialization with no frequency change, where measurements also run
  wire init_only = (owner_reg == `FMP_OWNER_FREQ) & init_window & ~freq_claim;
  wire meas_phase = (phase_reg == PHASE_MEAS);
  wire train_phase = (phase_reg == PHASE_TRAIN);

  // a frequency change closes an open PHY or ctrlupd window once its lane in
  // progress or its training restore is done
  wire owner_ctrlupd = (owner_reg == `FMP_OWNER_CTRLUPD);
  wire abort = freq_claim & (owner_phy | owner_ctrlupd);

  // the release of an aborted window comes once its last lane has left the
  // code bus, without waiting for the trackers, whose sequences stopped with
  // the grant
  wire ctrlupd_cut = owner_ctrlupd & ctrlupd_lost;
  wire abort_release = ((abort & ~train_phase & (phase_reg != PHASE_WAIT)) | ctrlupd_cut)
      & ~units_inflight & ((phase_reg != PHASE_BATCH) | closed_reg);

  reg win_open;
  reg handshake_idle;

  // the owner shows CTRLUPD only from the acknowledge on
  reg ctrlupd_acked_reg;
  wire ctrlupd_reserved = owner_ctrlupd & ~ctrlupd_ack & ~ctrlupd_acked_reg;

  // acknowledged while the stream still holds the wait phase
  reg wait_acked_reg;
  // initialization window open again after its close, outside the loop phase
  reg reopened_reg;

  always @(*) begin
    case (owner_reg)
      `FMP_OWNER_PHYUPD: begin
        win_open = phy_win_open;
        handshake_idle = phy_last & upd_busy;
      end
      `FMP_OWNER_PHYMSTR: begin
        win_open = phy_win_open;
        handshake_idle = phy_last & mstr_busy;
      end
      // a request that falls before the acknowledge rises ends the claim at once
      `FMP_OWNER_CTRLUPD: begin
        win_open = ctrlupd_win_open;
        handshake_idle = (~ctrlupd_claim & ~ctrlupd_win_open) | (ctrlupd_reserved & ~ctrlupd_req);
      end
      `FMP_OWNER_LOWPOWER: begin
        win_open = lp_win_open;
        handshake_idle = ~lp_claim & ~lp_win_open;
      end
      `FMP_OWNER_FREQ: begin
        win_open = init_window;
        handshake_idle = ~freq_claim & ~init_window;
      end
      default: begin
        win_open = 1'b0;
        handshake_idle = 1'b1;
      end
    endcase
  end

  wire win_fell = opened_reg & ~win_open & ~closed_reg;
  wire train_go_now = win_open & ~closed_reg & train_phase;

  // a measurement phase starts only while the next cycle's budget is above
  // zero, so that the tracker never sees its go after the window's last cycle
  wire [`FMP_TIMER_W-1:0] owner_remaining = owner_ctrlupd ? ctrlupd_remaining : phy_win_remaining;
  wire meas_room = win_open & ~closed_reg
      & ((owner_reg == `FMP_OWNER_FREQ) | ({1'b0, owner_remaining} > BUDGET_TAKE));

  // the window is released as soon as the last measurement's sequences are
  // over; the tracker's own drain then runs after the window
  reg released_reg;
  wire point_go;
  wire meas_over;
  wire meas_release;
  wire follow_ok = meas_room & ~short_reg & ~freq_claim;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_reg <= 1'b0;
    end else begin
      released_reg <= (phase_reg != PHASE_IDLE) & (released_reg | meas_release);
    end
  end

  always @(*) begin
    owner_next = owner_reg;
    phase_next = phase_reg;
    carry_codes_next = carry_codes_reg;
    carry_meas_next = carry_meas_reg;
    carry_train_next = carry_train_reg;
    meas_kind_next = meas_kind_reg;
    opened_next = opened_reg;
    closed_next = closed_reg;
    short_next = short_reg;
    settle_next = (settle_reg == {SETTLE_W{1'b0}}) ? settle_reg : settle_reg - 1'b1;
    upd_start_now = 1'b0;
    upd_meas_now = 1'b0;
    mstr_start_now = 1'b0;
    batch_now = 1'b0;
    close_now = 1'b0;
    work_start = 1'b0;
    meas_start = 1'b0;

    case (phase_reg)
      PHASE_IDLE: begin
        opened_next = 1'b0;
        closed_next = 1'b0;
        short_next = 1'b0;
        carry_codes_next = 1'b0;
        carry_meas_next = 1'b0;
        carry_train_next = 1'b0;
        if (freq_wanted) begin
          owner_next  = `FMP_OWNER_FREQ;
          phase_next  = PHASE_LOOP;
          opened_next = init_window;
        end else if (esc_wanted) begin
          mstr_start_now = 1'b1;
          owner_next = `FMP_OWNER_PHYMSTR;
          phase_next = PHASE_WAIT;
          carry_codes_next = 1'b1;
          carry_meas_next = 1'b1;
          carry_train_next = 1'b1;
        end else if (code_wanted) begin
          upd_start_now = 1'b1;
          meas_kind_next = 1'b0;
          owner_next = `FMP_OWNER_PHYUPD;
          phase_next = PHASE_WAIT;
          carry_codes_next = 1'b1;
        end else if (meas_wanted) begin
          upd_start_now = 1'b1;
          upd_meas_now = 1'b1;
          meas_kind_next = 1'b1;
          owner_next = `FMP_OWNER_PHYUPD;
          phase_next = PHASE_WAIT;
          carry_meas_next = 1'b1;
        end else if (ctrlupd_claim && !phy_busy) begin
          owner_next = `FMP_OWNER_CTRLUPD;
          phase_next = PHASE_WAIT;
          carry_codes_next = 1'b1;
          carry_meas_next = 1'b1;
        end else if (lp_claim && !phy_busy && !ctrlupd_rise) begin
          // a ctrlupd request that rose with the low-power request is served first
          owner_next = `FMP_OWNER_LOWPOWER;
          phase_next = PHASE_LOOP;
        end
      end

      // lanes of an earlier window may still be leaving the code file
      PHASE_WAIT: begin
        if (win_open && apply_idle) begin
          opened_next = 1'b1;
          work_start  = 1'b1;
        end else if (abort || (wait_acked_reg && !win_open)) begin
          // a frequency change takes over a request not yet acknowledged. A
          // window acknowledged while the stream is still busy has no work
          // phase to close it, so it closes here when it is cut or falls.
          phase_next  = PHASE_RELEASE;
          close_now   = win_open | wait_acked_reg;
          closed_next = 1'b1;
        end else if (handshake_idle) begin
          owner_next = `FMP_OWNER_NONE;
          phase_next = PHASE_IDLE;
        end
      end

      PHASE_BATCH: begin
        if (win_fell || (abort && !closed_reg)
            || (settle_reg == {SETTLE_W{1'b0}} && batch_short && !closed_reg && !apply_idle)) begin
          close_now   = 1'b1;
          closed_next = 1'b1;
          short_next  = 1'b1;
        end else if (apply_idle) begin
          meas_start = 1'b1;
        end
      end

      // the restore of an aborted program still runs under the grant, so a
      // frequency change waits here for the sequencer's end
      // a phase whose train_go never rose has no sequencer to wait for
      PHASE_TRAIN: begin
        if (win_fell) begin
          close_now   = 1'b1;
          closed_next = 1'b1;
        end
        if ((train_end || !(train_seen_reg || train_go_now)) && owner_reg == `FMP_OWNER_FREQ) begin
          phase_next = PHASE_MEAS_DRAIN;
        end else if (train_end || !(train_seen_reg || train_go_now)) begin
          meas_start = 1'b1;
        end
      end

      PHASE_MEAS: begin
        if (win_fell) begin
          close_now   = 1'b1;
          closed_next = 1'b1;
        end
        if (meas_over) begin
          phase_next = PHASE_MEAS_DRAIN;
        end
      end

      PHASE_MEAS_DRAIN: begin
        if (win_fell) begin
          close_now   = 1'b1;
          closed_next = 1'b1;
        end else if (!inj_busy && owner_reg == `FMP_OWNER_FREQ) begin
          phase_next = PHASE_LOOP;
        end else if (!inj_busy) begin
          phase_next  = PHASE_RELEASE;
          close_now   = opened_reg & ~closed_reg;
          closed_next = 1'b1;
        end
      end

      PHASE_RELEASE: begin
        if (handshake_idle) begin
          owner_next = `FMP_OWNER_NONE;
          phase_next = PHASE_IDLE;
        end
      end

      PHASE_LOOP: begin
        if (win_open) begin
          opened_next = 1'b1;
          closed_next = 1'b0;
          if (loop_dirty && apply_idle && (owner_reg == `FMP_OWNER_FREQ || !budget_short)) begin
            batch_now = 1'b1;
          end else if (init_only && apply_idle && train_due) begin
            phase_next = PHASE_TRAIN;
          end else if (init_only && apply_idle && point_go) begin
            phase_next = PHASE_MEAS;
          end
        end else if (opened_reg && !closed_reg && (owner_reg != `FMP_OWNER_FREQ || apply_idle)) begin
          // low power ends its window at once so that unstarted lanes
          // return to dirty; initialization lets its stream finish
          close_now   = 1'b1;
          closed_next = 1'b1;
        end else if (handshake_idle && apply_idle && (closed_reg || !opened_reg)) begin
          owner_next = `FMP_OWNER_NONE;
          phase_next = PHASE_IDLE;
        end
      end

      default: begin
        owner_next = `FMP_OWNER_NONE;
        phase_next = PHASE_IDLE;
      end
    endcase

    // window work: code batch, training, measurements, then release
    if (work_start) begin
      if (carry_codes_reg && batch_dirty && !abort) begin
        batch_now  = 1'b1;
        phase_next = PHASE_BATCH;
      end else begin
        meas_start = 1'b1;
      end
    end

    if (meas_start) begin
      if (carry_train_reg && train_due && !train_phase && win_open && !closed_next && !short_next
          && !abort) begin
        phase_next = PHASE_TRAIN;
      end else if (carry_meas_reg && meas_room && !closed_next && !short_next && !abort && point_go) begin
        phase_next = PHASE_MEAS;
      end else if (train_phase) begin
        // the sequencer's last sequence may still hold the injector
        phase_next = PHASE_MEAS_DRAIN;
      end else begin
        phase_next  = PHASE_RELEASE;
        close_now   = close_now | (opened_next & ~closed_next);
        closed_next = 1'b1;
      end
    end

    if (batch_now) begin
      settle_next = BATCH_SETTLE;
    end

    // a set-point switch can reopen the initialization window while a
    // measurement or training phase drains, and that window gets its own
    // close when it falls
    if (reopened_reg && !win_open) begin
      close_now = 1'b1;
    end

    // a handshake owner ends with its handshake in any phase. A batch still
    // settling keeps apply_idle low, which holds off every new start.
    if ((owner_phy || owner_ctrlupd || owner_lowpower) && handshake_idle) begin
      owner_next = `FMP_OWNER_NONE;
      phase_next = PHASE_IDLE;
    end
  end

  // the sequencer after its window
  always @(posedge clk) begin
    if (!rst_n) begin
      train_busy_reg <= 1'b0;
    end else begin
      train_busy_reg <= ~train_end & (train_busy_reg | train_go_now);
    end
  end

  // the measurements of a due point start together or not at all
  wire meas_begin = (phase_next == PHASE_MEAS) & ~meas_phase;

  fmp_meas_sched #(
      .NUM_RANKS(NUM_RANKS)
  ) u_meas_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_rdc_len(cfg_rdc_len),
      .cfg_vref_len(cfg_vref_len),
      .osc_meas_need(osc_meas_need),
      .rdc_due(rdc_due),
      .osc_due(osc_due),
      .vref_due(vref_due),
      .osc_blocked(osc_meas_blocked),
      .train_running(train_running),
      .init_only(init_only),
      .point_hold(owner_ctrlupd & (phase_reg == PHASE_WAIT)),
      .start(meas_begin),
      .meas_phase(meas_phase),
      .follow_ok(follow_ok),
      .released(released_reg),
      .unlimited(owner_reg == `FMP_OWNER_FREQ),
      .remaining(owner_remaining),
      .inj_busy(inj_busy),
      .point_go(point_go),
      .meas_over(meas_over),
      .meas_release(meas_release),
      .units_busy(trackers_busy),
      .rdc_ready(rdc_ready),
      .osc_ready(osc_ready),
      .vref_ready(vref_ready),
      .need_sum(need_sum),
      .need_valid(need_valid),
      .rdc_meas_go(rdc_meas_go),
      .rdc_meas_end(rdc_meas_end),
      .rdc_seq_done(rdc_seq_done),
      .rdc_seq_ok(rdc_seq_ok),
      .rdc_seq_refused(rdc_seq_refused),
      .osc_meas_go(osc_meas_go),
      .osc_meas_end(osc_meas_end),
      .vref_meas_go(vref_meas_go),
      .vref_meas_end(vref_meas_end),
      .vref_seq_done(vref_seq_done),
      .vref_seq_ok(vref_seq_ok),
      .vref_seq_refused(vref_seq_refused)
  );

  // window budget
  always @(*) begin
    budget_next = {`FMP_BUDGET_W{1'b0}};
    case (owner_reg)
      `FMP_OWNER_PHYUPD, `FMP_OWNER_PHYMSTR: begin
        if (phy_win_open && !closed_reg) begin
          budget_next = budget_of(phy_win_remaining);
        end
      end
      `FMP_OWNER_CTRLUPD: begin
        if (ctrlupd_win_open && !closed_reg) begin
          budget_next = budget_of(ctrlupd_remaining);
        end
      end
      `FMP_OWNER_LOWPOWER: begin
        if (lp_win_open) begin
          budget_next = budget_of(lp_remaining);
        end
      end
      `FMP_OWNER_FREQ: begin
        budget_next = {`FMP_BUDGET_W{1'b1}};
      end
      default: begin
        budget_next = {`FMP_BUDGET_W{1'b0}};
      end
    endcase
  end

  // one event per ctrlupd window, also while the wait for apply_idle holds
  // the phase
  reg  win_event_reg;
  reg  ctrlupd_counted_reg;
  wire ctrlupd_count_ok = owner_ctrlupd & (phase_reg == PHASE_WAIT) & ~ctrlupd_counted_reg;
  wire ctrlupd_opened = ctrlupd_count_ok & ctrlupd_win_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      // reset enters initialization directly, so STATUS.OWNER reads FREQ
      // from the first cycle
      owner_reg <= `FMP_OWNER_FREQ;
      phase_reg <= PHASE_LOOP;
      carry_codes_reg <= 1'b0;
      carry_meas_reg <= 1'b0;
      carry_train_reg <= 1'b0;
      meas_kind_reg <= 1'b0;
      opened_reg <= 1'b0;
      closed_reg <= 1'b0;
      short_reg <= 1'b0;
      ctrlupd_acked_reg <= 1'b0;
      wait_acked_reg <= 1'b0;
      reopened_reg <= 1'b0;
      settle_reg <= {SETTLE_W{1'b0}};
      budget_reg <= {`FMP_BUDGET_W{1'b0}};
      train_tried_reg <= 1'b0;
      train_seen_reg <= 1'b0;
      win_event_reg <= 1'b0;
      ctrlupd_counted_reg <= 1'b0;
      ctrlupd_req_prev_reg <= 1'b0;
    end else begin
      owner_reg <= owner_next;
      phase_reg <= phase_next;
      carry_codes_reg <= carry_codes_next;
      carry_meas_reg <= carry_meas_next;
      carry_train_reg <= carry_train_next;
      meas_kind_reg <= meas_kind_next;
      opened_reg <= opened_next;
      closed_reg <= closed_next;
      short_reg <= short_next;
      ctrlupd_acked_reg <= owner_ctrlupd & (ctrlupd_acked_reg | ctrlupd_ack);
      wait_acked_reg <= (phase_reg == PHASE_WAIT) & (wait_acked_reg | win_open);
      reopened_reg <= (owner_reg == `FMP_OWNER_FREQ) & win_open & closed_next & (closed_reg | reopened_reg);
      settle_reg <= settle_next;
      budget_reg <= budget_next;
      train_tried_reg <= train_req & (train_tried_reg | ((train_phase | train_busy_reg) & train_end));
      train_seen_reg <= (phase_next == PHASE_TRAIN) & (train_seen_reg | train_go_now);
      win_event_reg <= upd_start_now | mstr_start_now | ctrlupd_opened;
      ctrlupd_counted_reg <= owner_ctrlupd & (ctrlupd_counted_reg | ctrlupd_opened);
      ctrlupd_req_prev_reg <= ctrlupd_req;
    end
  end

  // outputs
  assign owner = ctrlupd_reserved ? `FMP_OWNER_NONE : owner_reg;
  assign upd_start = upd_start_now;
  assign upd_type = upd_meas_now ? cfg_phyupd_meas_type : cfg_phyupd_code_type;
  assign mstr_start = mstr_start_now;
  assign win_release = owner_phy & ((phase_reg == PHASE_RELEASE) | abort_release | released_reg);
  assign batch_start = batch_now;
  assign win_close = close_now;
  // from the first cycle of a cut no lane starts whose first beat has not
  // been sent and the lane in progress finishes; the phyupd engine reports
  // its own lost acknowledge
  assign win_lost = ctrlupd_cut | (abort & ~train_phase & opened_reg)
      | ((owner_reg == `FMP_OWNER_LOWPOWER) & opened_reg & ~lp_win_open);
  assign win_budget = (owner_reg == `FMP_OWNER_FREQ) ? {`FMP_BUDGET_W{1'b1}} :
      (owner_reg == `FMP_OWNER_NONE) ? {`FMP_BUDGET_W{1'b0}} : budget_reg;
  assign meas_grant = win_open & ~closed_reg & ((meas_phase & ~freq_claim) | train_phase);
  assign train_go = train_go_now;
  assign ctrlupd_grant = owner_ctrlupd;
  // a frequency change between the grant and the acknowledge drops the
  // claim, so the engine does not acknowledge
  assign ctrlupd_release = owner_ctrlupd
      & ((phase_reg == PHASE_RELEASE) | abort_release | released_reg
         | (abort & (phase_reg == PHASE_WAIT) & ~win_open));
  assign lp_grant = (owner_reg == `FMP_OWNER_LOWPOWER);
  assign freq_grant = (owner_reg == `FMP_OWNER_FREQ);
  assign safe_point = ((owner == `FMP_OWNER_NONE) | (init_only & ~meas_phase & ~train_phase & apply_idle))
      & ~phy_busy & ~inj_busy & ~apply_busy;
  assign win_event = win_event_reg;
  // the withdrawal flags pass straight through, so the interrupt can follow
  // the withdrawal by one cycle
  assign err_phyupd_timeout = upd_timeout & ~meas_kind_reg;
  assign err_meas_timeout = upd_timeout & meas_kind_reg;

endmodule
