`include "fmp_defs.vh"

module fmp_lp_clock_enables #(
    parameter NUM_LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire lowpower_active,
    input wire meas_discard,
    input wire delta_resp_valid,
    input wire [`FMP_SRC_W-1:0] delta_resp_source,
    input wire [NUM_LANES-1:0] lane_served,
    input wire word_set_valid,

    input wire cfg_rdc_en,
    input wire rdc_due,
    input wire rdc_meas_go,
    input wire rdc_busy,
    input wire rdc_drain_busy,

    input wire cfg_osc_en,
    input wire osc_due,
    input wire osc_meas_go,
    input wire osc_busy,
    input wire osc_drain_busy,

    input wire train_busy,
    input wire train_wake,
    input wire train_start,
    input wire train_drain_busy,

    output wire rdc_clk_en,
    output wire osc_clk_en,
    output wire seq_clk_en
);

  reg rdc_en_seen_reg;
  reg osc_en_seen_reg;
  reg lowpower_prev_reg;

  // a disable while the clock is stopped must still reach the tracker, so
  // the clock runs until the tracker has seen the enable fall
  always @(posedge clk) begin
    if (!rst_n) begin
      rdc_en_seen_reg   <= 1'b0;
      osc_en_seen_reg   <= 1'b0;
      lowpower_prev_reg <= 1'b0;
    end else begin
      rdc_en_seen_reg   <= cfg_rdc_en | (rdc_en_seen_reg & rdc_busy);
      osc_en_seen_reg   <= cfg_osc_en | (osc_en_seen_reg & osc_busy);
      lowpower_prev_reg <= lowpower_active;
    end
  end

  wire lowpower_entry = lowpower_active & ~lowpower_prev_reg;
  wire rdc_disable = rdc_en_seen_reg & ~cfg_rdc_en;
  wire osc_disable = osc_en_seen_reg & ~cfg_osc_en;

  // single-cycle wakes for events from the always-on logic
  wire rdc_wake = (delta_resp_valid & (delta_resp_source == `FMP_SRC_RDC)) |
      ((|lane_served) & rdc_busy) | rdc_disable | meas_discard;
  wire osc_wake = (delta_resp_valid & (delta_resp_source == `FMP_SRC_OSC)) |
      word_set_valid | osc_disable | meas_discard | lowpower_entry;
  wire seq_wake = train_start;

  // own demand outside low power
  wire rdc_want = rdc_due | rdc_meas_go | rdc_busy;
  wire osc_want = osc_due | osc_meas_go | osc_busy;
  wire seq_want = train_busy | train_wake;

  // in a residency only the drain keeps a clock running
  assign rdc_clk_en = ~rst_n | rdc_drain_busy | rdc_wake | (rdc_want & ~lowpower_active);
  assign osc_clk_en = ~rst_n | osc_drain_busy | osc_wake | (osc_want & ~lowpower_active);
  assign seq_clk_en = ~rst_n | train_drain_busy | seq_wake | (seq_want & ~lowpower_active);

endmodule
