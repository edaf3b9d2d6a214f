`include "fmp_defs.vh"

module fmp_latency_timers_sva #(
    parameter NUM_LANES = 16,
    parameter NUM_CHANNELS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [`FMP_AGE_W-1:0] cfg_age_max,
    input wire cfg_rdc_en,
    input wire cfg_osc_en,
    input wire cfg_vref_en,
    input wire [NUM_LANES-1:0] lane_dirty,
    input wire [NUM_LANES-1:0] lane_inflight,
    input wire [NUM_LANES-1:0] lane_served,
    input wire [NUM_LANES*`FMP_AGE_W-1:0] lane_age,
    input wire [NUM_LANES-1:0] lane_at_max,
    input wire [NUM_CHANNELS-1:0] ca_dirty,
    input wire [NUM_CHANNELS-1:0] ca_inflight,
    input wire [NUM_CHANNELS-1:0] ca_served,
    input wire [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age,
    input wire [NUM_CHANNELS-1:0] ca_at_max,
    input wire latency_err,
    input wire [`FMP_AGE_W-1:0] worst_latency,
    input wire worst_latency_clear,
    input wire [`FMP_AGE_W-1:0] served_age_reg,
    input wire lowpower_active,
    input wire rdc_meas_served,
    input wire osc_meas_served,
    input wire vref_meas_served,
    input wire rdc_due,
    input wire osc_due,
    input wire vref_due,
    input wire [`FMP_AGE_W-1:0] meas_age,
    input wire [`FMP_PACE_W-1:0] pace_reg,
    input wire [`FMP_PACE_W-1:0] pace_count,
    input wire rdc_tick_reg,
    input wire osc_tick_reg,
    input wire vref_tick_reg
);

  // lanes, then the CA units
  localparam NUM_UNITS = NUM_LANES + NUM_CHANNELS;
  wire [NUM_UNITS-1:0] unit_dirty = {ca_dirty, lane_dirty};
  wire [NUM_UNITS-1:0] unit_served = {ca_served, lane_served};
  wire [NUM_UNITS-1:0] unit_at_max = {ca_at_max, lane_at_max};
  wire [NUM_UNITS*`FMP_AGE_W-1:0] unit_age = {ca_age, lane_age};
  wire [NUM_UNITS-1:0] pending = unit_dirty | {ca_inflight, lane_inflight};

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  reg live_q;
  always @(posedge clk) live_q <= rst_n;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_UNITS; lane = lane + 1) begin : g_lane
      wire [`FMP_AGE_W-1:0] age = unit_age[lane*`FMP_AGE_W+:`FMP_AGE_W];

      // age counting and saturation
      a_idle_zero :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && !pending[lane] |=> age == 0);
      reg [`FMP_AGE_W-1:0] age_prev;
      reg counting_prev;

      always @(posedge clk) begin
        age_prev <= age;
        counting_prev <= rst_n && pending[lane] && !unit_served[lane] && age != `FMP_AGE_SAT;
      end

      a_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          counting_prev |-> age == age_prev + 1'b1);
      a_saturate :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && live_q && pending[lane] && !unit_served[lane] && age == `FMP_AGE_SAT |=>
            age == `FMP_AGE_SAT);
      a_served_clean :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && live_q && unit_served[lane] && !unit_dirty[lane] |=> age == 0);

      // maximum age flag
      a_at_max_set :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && live_q && pending[lane] && age >= cfg_age_max |=> unit_at_max[lane]);
      a_at_max_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && live_q && !(pending[lane] && age >= cfg_age_max) |=> !unit_at_max[lane]);
    end
  endgenerate

  a_err_has_lane :
  assert property (@(posedge clk) disable iff (!rst_n) latency_err |-> |unit_at_max);
  a_err_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && latency_err |-> |(unit_at_max & ~$past(
      unit_at_max
  )));
  a_err_every_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && (|(unit_at_max & ~$past(unit_at_max))) |-> latency_err);

  // worst latency
  a_worst_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && !worst_latency_clear |=> worst_latency >= $past(
      worst_latency
  ));

  // a clear keeps only the latency that shows in the next cycle
  a_clear_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && worst_latency_clear |=> worst_latency == $past(
      served_age_reg
  ));
  a_worst_takes_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && !worst_latency_clear |=> worst_latency == ($past(
      served_age_reg
  ) > $past(
      worst_latency
  ) ? $past(
      served_age_reg
  ) : $past(
      worst_latency
  )));

  // the worst-latency record takes one served unit per cycle
  a_served_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unit_served));

  // due flags held until served
  a_rdc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && rdc_due && cfg_rdc_en && !rdc_meas_served |=> rdc_due);
  a_osc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && osc_due && cfg_osc_en && !osc_meas_served |=> osc_due);
  a_rdc_off :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && !cfg_rdc_en |=> !rdc_due);
  a_osc_off :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && !cfg_osc_en |=> !osc_due);
  a_vref_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && vref_due && cfg_vref_en && !vref_meas_served |=> vref_due);
  a_vref_off :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && !cfg_vref_en |=> !vref_due);

  // the pacing counter and the due ticks run through low power
  a_pace_runs :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q |-> pace_reg == $past(
      pace_reg
  ) + 1'b1);
  a_pace_out :
  assert property (@(posedge clk) disable iff (!rst_n) pace_count == pace_reg);
  a_rdc_due_in_lp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && rdc_tick_reg && cfg_rdc_en |=> rdc_due);
  a_osc_due_in_lp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && osc_tick_reg && cfg_osc_en |=> osc_due);
  a_vref_due_in_lp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && vref_tick_reg && cfg_vref_en |=> vref_due);

  // measurement age
  a_meas_age_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && lowpower_active && (rdc_due || osc_due || vref_due) |=> meas_age == $past(
      meas_age
  ));
  a_meas_age_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && !(rdc_due || osc_due || vref_due) |=> meas_age == 0);
  a_meas_age_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && !lowpower_active && (rdc_due || osc_due || vref_due) && meas_age !=
  `FMP_AGE_SAT
  |=> meas_age == $past(
      meas_age
  ) + 1'b1);

endmodule

bind fmp_latency_timers fmp_latency_timers_sva #(
    .NUM_LANES(NUM_LANES),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_latency_timers_sva (
    .*
);
