`include "fmp_defs.vh"

module fmp_latency_timers #(
    parameter NUM_LANES = 16,
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS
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
    output wire [NUM_LANES*`FMP_AGE_W-1:0] lane_age,
    output wire [NUM_LANES-1:0] lane_at_max,
    input wire [NUM_CHANNELS-1:0] ca_dirty,
    input wire [NUM_CHANNELS-1:0] ca_inflight,
    input wire [NUM_CHANNELS-1:0] ca_served,
    output wire [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age,
    output wire [NUM_CHANNELS-1:0] ca_at_max,
    output wire latency_err,
    output wire [`FMP_AGE_W-1:0] worst_latency,
    input wire worst_latency_clear,

    input wire lowpower_active,
    input wire [`FMP_INTERVAL_EXP_W-1:0] rdc_interval_exp,
    input wire [`FMP_INTERVAL_EXP_W-1:0] osc_interval_exp,
    input wire [`FMP_INTERVAL_EXP_W-1:0] vref_interval_exp,
    input wire rdc_meas_served,
    input wire osc_meas_served,
    input wire vref_meas_served,
    output wire rdc_due,
    output wire osc_due,
    output wire vref_due,
    output wire [`FMP_AGE_W-1:0] meas_age,
    output wire [`FMP_PACE_W-1:0] pace_count
);


  localparam [`FMP_AGE_W-1:0] AGE_ZERO = {`FMP_AGE_W{1'b0}};
  localparam [`FMP_AGE_W-1:0] AGE_ONE = {{(`FMP_AGE_W - 1) {1'b0}}, 1'b1};
  localparam [`FMP_PACE_W-1:0] PACE_ONE = {{(`FMP_PACE_W - 1) {1'b0}}, 1'b1};

  // lanes first, then one CA unit per channel
  localparam NUM_UNITS = NUM_LANES + NUM_CHANNELS;

  wire [NUM_UNITS-1:0] unit_dirty = {ca_dirty, lane_dirty};
  wire [NUM_UNITS-1:0] unit_inflight = {ca_inflight, lane_inflight};
  wire [NUM_UNITS-1:0] unit_served = {ca_served, lane_served};

  // per-unit ages
  reg [`FMP_AGE_W-1:0] age_reg[0:NUM_UNITS-1];
  reg [`FMP_AGE_W-1:0] age_next[0:NUM_UNITS-1];
  reg [`FMP_AGE_W-1:0] redirty_reg[0:NUM_UNITS-1];
  reg [`FMP_AGE_W-1:0] redirty_next[0:NUM_UNITS-1];
  reg [`FMP_AGE_W-1:0] redirty_inc[0:NUM_UNITS-1];
  reg [NUM_UNITS-1:0] at_max_reg;
  reg [NUM_UNITS-1:0] at_max_next;
  reg latency_err_reg;

  wire [NUM_UNITS-1:0] pending = unit_dirty | unit_inflight;
  wire [NUM_UNITS-1:0] redirty = unit_dirty & unit_inflight;

  integer i;

  always @(*) begin
    for (i = 0; i < NUM_UNITS; i = i + 1) begin
      if (redirty_reg[i] == `FMP_AGE_SAT) begin
        redirty_inc[i] = redirty_reg[i];
      end else begin
        redirty_inc[i] = redirty_reg[i] + AGE_ONE;
      end
      redirty_next[i] = redirty[i] ? redirty_inc[i] : AGE_ZERO;

      // the served pulse may follow the fall of the in-flight bit by a
      // cycle, so a change that landed behind the stream is aged from the
      // redirty counter of the cycle before
      if (!pending[i]) begin
        age_next[i] = AGE_ZERO;
      end else if (unit_served[i]) begin
        age_next[i] = unit_dirty[i] ? redirty_inc[i] : AGE_ZERO;
      end else if (age_reg[i] == `FMP_AGE_SAT) begin
        age_next[i] = age_reg[i];
      end else begin
        age_next[i] = age_reg[i] + AGE_ONE;
      end

      at_max_next[i] = pending[i] && (age_reg[i] >= cfg_age_max);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_UNITS; i = i + 1) begin
        age_reg[i] <= AGE_ZERO;
        redirty_reg[i] <= AGE_ZERO;
      end
      at_max_reg <= {NUM_UNITS{1'b0}};
      latency_err_reg <= 1'b0;
    end else begin
      for (i = 0; i < NUM_UNITS; i = i + 1) begin
        age_reg[i] <= age_next[i];
        redirty_reg[i] <= redirty_next[i];
      end
      at_max_reg <= at_max_next;
      latency_err_reg <= |(at_max_next & ~at_max_reg);
    end
  end

  genvar unit;
  generate
    for (unit = 0; unit < NUM_LANES; unit = unit + 1) begin : g_age_out
      assign lane_age[unit*`FMP_AGE_W+:`FMP_AGE_W] = age_reg[unit];
    end
    for (unit = 0; unit < NUM_CHANNELS; unit = unit + 1) begin : g_ca_age_out
      assign ca_age[unit*`FMP_AGE_W+:`FMP_AGE_W] = age_reg[NUM_LANES+unit];
    end
  endgenerate

  assign lane_at_max = at_max_reg[NUM_LANES-1:0];
  assign ca_at_max   = at_max_reg[NUM_UNITS-1:NUM_LANES];
  assign latency_err = latency_err_reg;

  // worst served latency; the stream serves at most one unit per cycle,
  // so the served age is an or of the masked ages
  reg [`FMP_AGE_W-1:0] served_age;
  reg [`FMP_AGE_W-1:0] served_age_reg;
  reg [`FMP_AGE_W-1:0] worst_reg;

  always @(*) begin
    served_age = AGE_ZERO;
    for (i = 0; i < NUM_UNITS; i = i + 1) begin
      served_age = served_age | (unit_served[i] ? age_reg[i] : AGE_ZERO);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      served_age_reg <= AGE_ZERO;
      worst_reg <= AGE_ZERO;
    end else begin
      served_age_reg <= served_age;
      // the clear comes with the write, and a latency about to show starts the new record
      if (worst_latency_clear) begin
        worst_reg <= served_age_reg;
      end else if (served_age_reg > worst_reg) begin
        worst_reg <= served_age_reg;
      end
    end
  end

  assign worst_latency = worst_reg;

  // pacing counter, never stopped
  reg [`FMP_PACE_W-1:0] pace_reg;
  reg [`FMP_PACE_W-1:0] rdc_mask_reg;
  reg [`FMP_PACE_W-1:0] osc_mask_reg;
  reg [`FMP_PACE_W-1:0] vref_mask_reg;
  reg rdc_tick_reg;
  reg osc_tick_reg;
  reg vref_tick_reg;
  reg rdc_due_reg;
  reg osc_due_reg;
  reg vref_due_reg;
  reg [`FMP_AGE_W-1:0] meas_age_reg;
  reg [`FMP_PACE_W-1:0] rdc_mask_next;
  reg [`FMP_PACE_W-1:0] osc_mask_next;
  reg [`FMP_PACE_W-1:0] vref_mask_next;
  integer b;

  always @(*) begin
    for (b = 0; b < `FMP_PACE_W; b = b + 1) begin
      rdc_mask_next[b]  = (b < rdc_interval_exp);
      osc_mask_next[b]  = (b < osc_interval_exp);
      vref_mask_next[b] = (b < vref_interval_exp);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pace_reg <= {`FMP_PACE_W{1'b0}};
      rdc_mask_reg <= {`FMP_PACE_W{1'b0}};
      osc_mask_reg <= {`FMP_PACE_W{1'b0}};
      vref_mask_reg <= {`FMP_PACE_W{1'b0}};
      rdc_tick_reg <= 1'b0;
      osc_tick_reg <= 1'b0;
      vref_tick_reg <= 1'b0;
    end else begin
      pace_reg <= pace_reg + PACE_ONE;
      rdc_mask_reg <= rdc_mask_next;
      osc_mask_reg <= osc_mask_next;
      vref_mask_reg <= vref_mask_next;
      rdc_tick_reg <= ((pace_reg & rdc_mask_reg) == {`FMP_PACE_W{1'b0}});
      osc_tick_reg <= ((pace_reg & osc_mask_reg) == {`FMP_PACE_W{1'b0}});
      vref_tick_reg <= ((pace_reg & vref_mask_reg) == {`FMP_PACE_W{1'b0}});
    end
  end

  // due flags and measurement age
  wire any_due = rdc_due_reg | osc_due_reg | vref_due_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdc_due_reg  <= 1'b0;
      osc_due_reg  <= 1'b0;
      vref_due_reg <= 1'b0;
      meas_age_reg <= AGE_ZERO;
    end else begin
      if (!cfg_rdc_en) begin
        rdc_due_reg <= 1'b0;
      end else if (rdc_tick_reg) begin
        rdc_due_reg <= 1'b1;
      end else if (rdc_meas_served) begin
        rdc_due_reg <= 1'b0;
      end

      if (!cfg_osc_en) begin
        osc_due_reg <= 1'b0;
      end else if (osc_tick_reg) begin
        osc_due_reg <= 1'b1;
      end else if (osc_meas_served) begin
        osc_due_reg <= 1'b0;
      end

      if (!cfg_vref_en) begin
        vref_due_reg <= 1'b0;
      end else if (vref_tick_reg) begin
        vref_due_reg <= 1'b1;
      end else if (vref_meas_served) begin
        vref_due_reg <= 1'b0;
      end

      // held, not cleared, while low power owns the interface
      if (!any_due) begin
        meas_age_reg <= AGE_ZERO;
      end else if (!lowpower_active && meas_age_reg != `FMP_AGE_SAT) begin
        meas_age_reg <= meas_age_reg + AGE_ONE;
      end
    end
  end

  assign rdc_due = rdc_due_reg;
  assign osc_due = osc_due_reg;
  assign vref_due = vref_due_reg;
  assign meas_age = meas_age_reg;
  assign pace_count = pace_reg;

endmodule
