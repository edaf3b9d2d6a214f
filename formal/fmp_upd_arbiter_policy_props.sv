`include "fmp_defs.vh"

module fmp_upd_arbiter_policy_props #(
    parameter NUM_LANES = 2,
    parameter NUM_CHANNELS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [`FMP_AGE_W-1:0] cfg_age_soft,
    input logic [`FMP_AGE_W-1:0] cfg_age_hard,
    input logic [`FMP_AGE_W-1:0] cfg_meas_age_hard,
    input logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    input logic [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input logic [`FMP_TIMER_W-1:0] cfg_retry_gap,
    input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    input logic commit_waiting,
    input logic cfg_phymstr_esc_en,
    input logic cfg_refresh_align_en,
    input logic [NUM_LANES-1:0] lane_dirty,
    input logic [NUM_LANES-1:0] lane_inflight,
    input logic [NUM_LANES*`FMP_AGE_W-1:0] lane_age,
    input logic [NUM_LANES-1:0] lane_at_max,
    input logic [NUM_CHANNELS-1:0] ca_dirty,
    input logic [NUM_CHANNELS-1:0] ca_inflight,
    input logic [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age,
    input logic [NUM_CHANNELS-1:0] ca_at_max,
    input logic rdc_due,
    input logic osc_due,
    input logic vref_due,
    input logic [`FMP_AGE_W-1:0] meas_age,
    input logic refresh_seen,
    input logic rdc_ready,
    input logic osc_ready,
    input logic vref_ready,
    input logic [`FMP_TIMER_W+2:0] need_sum,
    input logic need_valid,
    input logic train_due,
    input logic retrain_active,
    input logic upd_ready,
    input logic mstr_ready,
    input logic phy_free,
    input logic apply_idle,
    input logic [`FMP_TIMER_W-1:0] ctrlupd_room
);

  logic code_wanted;
  logic meas_wanted;
  logic esc_wanted;
  logic ctrlupd_work;
  logic hard_age;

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

  // reset first
  logic started;
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // the ages behave as the latency timers' proof shows: zero after a clean
  // or reset cycle, and up by at most one per cycle. The configuration may
  // change in any cycle.
  localparam AGE_W = `FMP_AGE_W;
  localparam UNITS = NUM_LANES + NUM_CHANNELS;
  wire [UNITS-1:0] unit_pending = {ca_dirty | ca_inflight, lane_dirty | lane_inflight};
  wire [UNITS*AGE_W-1:0] unit_age = {ca_age, lane_age};
  logic [UNITS-1:0] pending_q;
  logic [UNITS*AGE_W-1:0] age_q;
  logic in_reset_q;
  logic esc_q;
  initial in_reset_q = 1'b1;

  always @(posedge clk) begin
    pending_q <= unit_pending;
    age_q <= unit_age;
    in_reset_q <= !rst_n;
    esc_q <= cfg_phymstr_esc_en && ((|lane_at_max) || (|ca_at_max));
  end

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_age
    always @(*) begin
      if (started) begin
        assume ((pending_q[unit] && !in_reset_q) || unit_age[unit*AGE_W+:AGE_W] == '0);
        assume ({1'b0, unit_age[unit*AGE_W+:AGE_W]} <= {1'b0, age_q[unit*AGE_W+:AGE_W]} + 1'b1);
      end
    end
  end

  // a retrain's phymstr is wanted only while every dirty or in-flight unit
  // is below AGE_HARD - T_PHYMSTR_RESP - FMP_PHYMSTR_HANDSHAKE, the limit
  // saturating at zero
  wire [AGE_W+16:0] retrain_limit = {17'd0, cfg_age_hard} - {{(AGE_W + 1) {1'b0}}, cfg_tphymstr_resp}
      - `FMP_PHYMSTR_HANDSHAKE;
  logic [UNITS-1:0] unit_over;

  always @(*) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      unit_over[unit] = unit_pending[unit] && (retrain_limit[AGE_W+16]
          || {17'd0, unit_age[unit*AGE_W+:AGE_W]} >= retrain_limit);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset_q && esc_wanted && retrain_active && !esc_q) assert (unit_over == '0);
  end

  // A measurement phyupd is wanted only while every dirty unit is below
  // AGE_HARD - (T_PHYUPD_RESP + max(window, T_RETRY_GAP) + 8), with the
  // configuration of this cycle.
  wire [`FMP_TIMER_W-1:0] meas_window = cfg_tphyupd_window[cfg_phyupd_meas_type*`FMP_TIMER_W+:`FMP_TIMER_W];
  wire [`FMP_TIMER_W-1:0] meas_span = (cfg_retry_gap > meas_window) ? cfg_retry_gap : meas_window;
  wire [AGE_W+17:0] meas_limit = {18'd0, cfg_age_hard} - {{(AGE_W + 2) {1'b0}}, cfg_tphyupd_resp}
      - {{(AGE_W + 2) {1'b0}}, meas_span} - 2 * `FMP_RELEASE_MARGIN;
  wire [UNITS-1:0] unit_dirty = {ca_dirty, lane_dirty};
  logic [UNITS-1:0] meas_over;

  always @(*) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      meas_over[unit] = unit_dirty[unit] && (meas_limit[AGE_W+17]
          || {18'd0, unit_age[unit*AGE_W+:AGE_W]} >= meas_limit);
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && meas_wanted) assert (meas_over == '0);
  end

  // a dirty CA unit asks for the code batch at once whenever a phyupd may rise
  always @(posedge clk) begin
    if (started && rst_n && (|ca_dirty) && upd_ready && phy_free) assert (code_wanted);
  end

  // a retrain wanted with a unit pending, and a firmware program wanted with
  // a unit over the retrain limit
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) cover (esc_wanted && retrain_active && !esc_q && (|unit_pending));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) cover (esc_wanted && !retrain_active && !esc_q && (|unit_over));
  end

endmodule
