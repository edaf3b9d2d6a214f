`include "fmp_defs.vh"

module fmp_latency_timers_props (
  input logic clk,
  input logic rst_n,
  input logic [1:0] lane_dirty,
  input logic [1:0] lane_inflight,
  input logic [1:0] lane_served,
  input logic ca_dirty,
  input logic ca_inflight,
  input logic ca_served,
  input logic worst_latency_clear,
  input logic lowpower_active,
  input logic rdc_meas_served,
  input logic osc_meas_served,
  input logic vref_meas_served
);

  localparam int Lanes = 2;
  localparam int Units = Lanes + 1;
  localparam int AgeW = `FMP_AGE_W;

  logic [Lanes*AgeW-1:0] lane_age;
  logic [Lanes-1:0] lane_at_max;
  logic latency_err;
  logic [AgeW-1:0] worst_latency;
  logic rdc_due;
  logic osc_due;
  logic vref_due;
  logic [AgeW-1:0] meas_age;
  logic [AgeW-1:0] ca_age;
  logic ca_at_max;
  logic [`FMP_PACE_W-1:0] pace_count;

  fmp_latency_timers #(
    .NUM_LANES(Lanes),
    .NUM_CHANNELS(1)
  ) u_timers (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_age_max(13'd4096),
    .cfg_rdc_en(1'b1),
    .cfg_osc_en(1'b1),
    .cfg_vref_en(1'b1),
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
    .rdc_interval_exp(5'd2),
    .osc_interval_exp(5'd3),
    .vref_interval_exp(5'd4),
    .rdc_meas_served(rdc_meas_served),
    .osc_meas_served(osc_meas_served),
    .vref_meas_served(vref_meas_served),
    .rdc_due(rdc_due),
    .osc_due(osc_due),
    .vref_due(vref_due),
    .meas_age(meas_age),
    .pace_count(pace_count)
  );

  // lanes, then the CA unit
  wire [Units-1:0] unit_served = {ca_served, lane_served};
  wire [Units-1:0] unit_pending = {ca_dirty | ca_inflight, lane_dirty | lane_inflight};
  wire [Units*AgeW-1:0] unit_age = {ca_age, lane_age};

  // reset first; the code file serves at most one unit per cycle
  logic started;
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume ((unit_served & (unit_served - 1'b1)) == '0);
  end

  // values sampled in a reset cycle predate the clear
  logic in_reset_q;
  initial in_reset_q = 1'b1;

  always @(posedge clk) in_reset_q <= !rst_n;

  // the latency of a served unit is its age in the served cycle, one cycle after its last beat
  logic [AgeW-1:0] served_latency;

  always @(*) begin
    served_latency = '0;
    for (int unit = 0; unit < Units; unit++) begin
      if (unit_served[unit]) served_latency = unit_age[unit*AgeW+:AgeW];
    end
  end

  // reference record: a latency shows three cycles after the last beat, and a clear keeps
  // only what shows from the cycle after its write
  logic [AgeW-1:0] shown_next_q;
  logic [AgeW-1:0] record_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      shown_next_q <= '0;
      record_q <= '0;
    end else begin
      shown_next_q <= served_latency;
      if (worst_latency_clear) begin
        record_q <= shown_next_q;
      end else if (shown_next_q > record_q) begin
        record_q <= shown_next_q;
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      a_record : assert (worst_latency == record_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset_q) begin
      a_pace : assert (pace_count == $past(pace_count) + 1'b1);
    end
  end

  // a clear beside serves on both sides
  logic served_q;
  always @(posedge clk) served_q <= rst_n && (unit_served != '0);

  always @(posedge clk) begin
    if (started && rst_n) begin
      c_clear_after_serve : cover (worst_latency_clear && served_q && unit_served != '0);
      c_ca_served_old : cover (ca_served && ca_age > 13'd2 && worst_latency == '0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !in_reset_q) begin
      c_clear_keeps : cover ($past(worst_latency_clear) && worst_latency != '0);
    end
  end

endmodule
