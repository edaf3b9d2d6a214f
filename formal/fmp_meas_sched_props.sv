`include "fmp_defs.vh"

module fmp_meas_sched_props #(
    parameter NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [`FMP_SEQ_LEN_W-1:0] cfg_rdc_len,
    input logic [`FMP_SEQ_LEN_W-1:0] cfg_vref_len,
    input logic [`FMP_TIMER_W-1:0] osc_meas_need,
    input logic rdc_due,
    input logic osc_due,
    input logic vref_due,
    input logic osc_blocked,
    input logic train_running,
    input logic init_only,
    input logic point_hold,
    input logic start,
    input logic meas_phase,
    input logic follow_ok,
    input logic released,
    input logic unlimited,
    input logic [`FMP_TIMER_W-1:0] remaining,
    input logic inj_busy,
    input logic rdc_meas_end,
    input logic rdc_seq_done,
    input logic rdc_seq_ok,
    input logic rdc_seq_refused,
    input logic osc_meas_end,
    input logic vref_meas_end,
    input logic vref_seq_done,
    input logic vref_seq_ok,
    input logic vref_seq_refused
);

  localparam SUM_W = `FMP_TIMER_W + 3;
  localparam [SUM_W-1:0] MEAS_LAG = `FMP_CTRLUPD_MEAS_LAG;
  localparam [SUM_W-1:0] RANKS = NUM_RANKS;

  logic point_go;
  logic meas_over;
  logic meas_release;
  logic units_busy;
  logic rdc_ready;
  logic osc_ready;
  logic vref_ready;
  logic [SUM_W-1:0] need_sum;
  logic need_valid;
  logic rdc_meas_go;
  logic osc_meas_go;
  logic vref_meas_go;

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
      .osc_blocked(osc_blocked),
      .train_running(train_running),
      .init_only(init_only),
      .point_hold(point_hold),
      .start(start),
      .meas_phase(meas_phase),
      .follow_ok(follow_ok),
      .released(released),
      .unlimited(unlimited),
      .remaining(remaining),
      .inj_busy(inj_busy),
      .point_go(point_go),
      .meas_over(meas_over),
      .meas_release(meas_release),
      .units_busy(units_busy),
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

  // reset first, every other input free
  logic started;
  logic in_reset_q;

  initial started = 1'b0;
  initial in_reset_q = 1'b1;

  always @(posedge clk) begin
    started <= 1'b1;
    in_reset_q <= !rst_n;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // the start comes only outside the measurement phase, as the arbiter gives it
  always @(*) begin
    assume (!(start && meas_phase));
  end

  // a tracker is busy from its go to its end pulse and settles for four
  // cycles after it
  wire [2:0] gos = {vref_meas_go, osc_meas_go, rdc_meas_go};
  wire [2:0] ends = {vref_meas_end, osc_meas_end, rdc_meas_end};
  wire [2:0] dues = {vref_due, osc_due, rdc_due};
  logic [2:0] busy_q;
  logic [2:0] quiet_q[0:2];

  always @(posedge clk) begin
    busy_q <= rst_n ? (~ends & (busy_q | gos)) : 3'b000;
    for (int t = 0; t < 3; t++) begin
      if (!rst_n) quiet_q[t] <= 3'd0;
      else if (ends[t]) quiet_q[t] <= 3'd4;
      else if (quiet_q[t] != 3'd0) quiet_q[t] <= quiet_q[t] - 1'b1;
    end
  end

  wire [2:0] free_now = dues & ~busy_q & ~{1'b0, osc_blocked, 1'b0} & {quiet_q[2] == 3'd0, quiet_q[1] == 3'd0, quiet_q[0] == 3'd0};
  wire [2:0] ready_now = free_now & {3{!train_running}};

  // the need of each measurement over all ranks, then the point and its sum;
  // a held point keeps its trackers, and the sum follows their needs
  logic [SUM_W-1:0] need_q[0:2];
  logic [2:0] need_ok_q;
  logic [2:0] point_q;
  logic [SUM_W-1:0] sum_q;
  wire [2:0] point_next = point_hold ? point_q : free_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 3; t++) need_q[t] <= {1'b0, {(SUM_W - 1) {1'b1}}};
      need_ok_q <= 3'b000;
      point_q <= 3'b000;
      sum_q <= '0;
    end else begin
      need_q[0] <= RANKS * {3'b000, cfg_rdc_len} + MEAS_LAG;
      need_q[1] <= {3'b000, osc_meas_need} + MEAS_LAG;
      need_q[2] <= RANKS * {3'b000, cfg_vref_len} + MEAS_LAG;
      need_ok_q <= {cfg_vref_len != '0, osc_meas_need != '0, cfg_rdc_len != '0};
      point_q <= point_next;
      sum_q <= (point_next[0] ? need_q[0] : '0) + (point_next[1] ? need_q[1] : '0)
          + (point_next[2] ? need_q[2] : '0);
    end
  end

  // a rise of a slot length or of the oscillator need, now or one cycle
  // back, for a tracker of the point
  logic [`FMP_TIMER_W-1:0] osc_need_q;
  logic [`FMP_SEQ_LEN_W-1:0] rdc_len_q;
  logic [`FMP_SEQ_LEN_W-1:0] vref_len_q;
  logic [2:0] rise_q;
  wire [2:0] rise_now = {cfg_vref_len > vref_len_q, osc_meas_need > osc_need_q, cfg_rdc_len > rdc_len_q};
  wire osc_rise_q = rise_q[1];
  wire point_stale = |(point_q & (rise_now | rise_q));

  always @(posedge clk) begin
    if (!rst_n) begin
      osc_need_q <= '1;
      rdc_len_q <= '1;
      vref_len_q <= '1;
      rise_q <= 3'b000;
    end else begin
      osc_need_q <= osc_meas_need;
      rdc_len_q <= cfg_rdc_len;
      vref_len_q <= cfg_vref_len;
      rise_q <= rise_now;
    end
  end

  // the registered sum and the ctrlupd work flag are those of the point
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (need_sum == sum_q);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (need_valid == ((|(point_q & ready_now & need_ok_q)) && !point_stale));
  end

`ifdef FMP_NEED_BOUND
  // The need bound and the invariants that carry it are checked by the bounded
  // task only, because the unbounded engine does not decide the invariants.
  // invariants that carry the bound through the stages: the needs leave their
  // reset value together and then stay below the wrap of the sum, and the sum
  // of a point with the oscillator holds the need of the cycle before unless
  // that need rose
  localparam [SUM_W-1:0] NEED_RESET = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam [SUM_W-1:0] SLOT_NEED_MAX = RANKS * {3'b000, {`FMP_SEQ_LEN_W{1'b1}}} + MEAS_LAG;
  wire needs_reset = (need_q[1] == NEED_RESET);

  always @(posedge clk) begin
    if (rst_n && !in_reset_q)
      assert (((need_q[0] == NEED_RESET) == needs_reset) && ((need_q[2] == NEED_RESET) == needs_reset));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q)
      assert (needs_reset ? (osc_need_q == '1) : ((need_q[1] == {3'b000, osc_need_q} + MEAS_LAG)
          && (need_q[0] <= SLOT_NEED_MAX) && (need_q[2] <= SLOT_NEED_MAX)));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && point_q[1] && !osc_rise_q) assert (sum_q >= {3'b000, osc_need_q} + MEAS_LAG);
  end

  // a point is never sized on a need below that of one of its trackers now
  wire sized = (point_go && !unlimited && !init_only) || need_valid;

  always @(posedge clk) begin
    if (rst_n && !in_reset_q && point_q[1] && sized) assert (need_sum >= {3'b000, osc_meas_need} + MEAS_LAG);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && point_q[0] && sized) assert (need_sum >= RANKS * {3'b000, cfg_rdc_len} + MEAS_LAG);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && point_q[2] && sized) assert (need_sum >= RANKS * {3'b000, cfg_vref_len} + MEAS_LAG);
  end
`endif

  // a window's point starts only when it fits, and only with a tracker of the
  // registered point ready
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && point_go && !init_only)
      assert ((unlimited || {3'b000, remaining} >= sum_q) && (|(point_q & ready_now)));
  end

  // ready trackers and the busy flag as the model has them
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert ({vref_ready, osc_ready, rdc_ready} == ready_now);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (units_busy == (|busy_q));
  end

  // one go rises at a time, and only in the measurement phase
  logic [2:0] gos_q;
  always @(posedge clk) gos_q <= rst_n ? gos : 3'b000;
  wire [2:0] go_rise = gos & ~gos_q;

  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert ((go_rise & (go_rise - 1'b1)) == 3'b000);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (go_rise == 3'b000 || meas_phase);
  end

  // a point of all three measurements that fits
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) cover (point_go && !unlimited && !init_only && point_q == 3'b111 && ready_now == 3'b111);
  end

  // a point held back by a rise that would have fitted on the older need
  always @(posedge clk) begin
    if (rst_n && !in_reset_q)
      cover (point_stale && !unlimited && !init_only && ready_now[1] && {3'b000, remaining} >= sum_q);
  end

  // a held point that keeps a tracker no longer free and leaves out one now free
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) cover (point_hold && (point_q & ~free_now) != 3'b000 && (free_now & ~point_q) != 3'b000);
  end

endmodule
