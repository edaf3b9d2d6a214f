`include "fmp_defs.vh"

module fmp_latency_timers_ages_props (
  input logic clk,
  input logic rst_n,
  input logic [1:0] lane_dirty,
  input logic [1:0] lane_inflight,
  input logic [1:0] lane_served,
  input logic ca_dirty,
  input logic ca_inflight,
  input logic ca_served,
  input logic [`FMP_AGE_W-1:0] cfg_age_max
);

  localparam int Lanes = 2;
  localparam int Units = Lanes + 1;
  localparam int AgeW = `FMP_AGE_W;

  logic [Lanes*AgeW-1:0] lane_age;
  logic [Lanes-1:0] lane_at_max;
  logic [AgeW-1:0] ca_age;
  logic ca_at_max;
  logic latency_err;
  logic [AgeW-1:0] worst_latency;
  logic rdc_due;
  logic osc_due;
  logic vref_due;
  logic [AgeW-1:0] meas_age;
  logic [`FMP_PACE_W-1:0] pace_count;

  fmp_latency_timers #(
    .NUM_LANES(Lanes),
    .NUM_CHANNELS(1)
  ) u_timers (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_age_max(cfg_age_max),
    .cfg_rdc_en(1'b0),
    .cfg_osc_en(1'b0),
    .cfg_vref_en(1'b0),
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
    .worst_latency_clear(1'b0),
    .lowpower_active(1'b0),
    .rdc_interval_exp(5'd0),
    .osc_interval_exp(5'd0),
    .vref_interval_exp(5'd0),
    .rdc_meas_served(1'b0),
    .osc_meas_served(1'b0),
    .vref_meas_served(1'b0),
    .rdc_due(rdc_due),
    .osc_due(osc_due),
    .vref_due(vref_due),
    .meas_age(meas_age),
    .pace_count(pace_count)
  );

  // reset first, every other input free
  logic started;
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // lanes, then the CA unit
  wire [Units-1:0] unit_pending = {ca_dirty | ca_inflight, lane_dirty | lane_inflight};
  wire [Units-1:0] unit_at_max = {ca_at_max, lane_at_max};
  wire [Units*AgeW-1:0] unit_age = {ca_age, lane_age};
  logic [Units-1:0] pending_q;
  logic [Units*AgeW-1:0] age_q;
  logic in_reset_q;
  logic started_q;
  initial in_reset_q = 1'b1;
  initial started_q = 1'b0;

  always @(posedge clk) begin
    pending_q <= unit_pending;
    age_q <= unit_age;
    in_reset_q <= !rst_n;
    started_q <= started;
  end

  // every age is zero after a cycle with its unit clean or in reset and
  // grows by at most one per cycle, which the policy's proof takes as given.
  // The redirty count never above the age is the induction's helper.
  for (genvar unit = 0; unit < Units; unit++) begin : g_unit
    always @(posedge clk) begin
      if (started && rst_n) begin
        a_redirty_below : assert (u_timers.redirty_reg[unit] <= u_timers.age_reg[unit]);
      end
      if (started_q) begin
        a_clean_zero : assert ((pending_q[unit] && !in_reset_q) || unit_age[unit*AgeW+:AgeW] == '0);
      end
      if (rst_n && !in_reset_q) begin
        a_step_one : assert ({1'b0, unit_age[unit*AgeW+:AgeW]} <= {1'b0, age_q[unit*AgeW+:AgeW]} + 1'b1);
        a_at_max : assert (unit_at_max[unit] == (pending_q[unit] && age_q[unit*AgeW+:AgeW] >= $past(cfg_age_max)));
      end
    end
  end

  // the error pulses once for each unit that reaches the maximum age
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) begin
      a_latency_err : assert (latency_err == (|(unit_at_max & ~$past(unit_at_max))));
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      c_ca_at_max : cover (ca_at_max && !(|lane_at_max) && latency_err);
      c_ca_redirty : cover (ca_served && ca_dirty && ca_age > 13'd3);
    end
  end

endmodule
