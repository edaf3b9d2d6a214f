`include "fmp_defs.vh"

// the clock enables as the oscillator tracker reads them: it decodes the
// word-set lane only in a cycle with the word-set valid high
module fmp_lp_clock_enables_seen #(
    parameter NUM_LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire lowpower_active,
    input wire meas_discard,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire delta_resp_valid,
    input wire [`FMP_SRC_W-1:0] delta_resp_source,
    input wire [NUM_LANES-1:0] lane_served,
    input wire word_set_valid,
    input wire [`FMP_LANE_W-1:0] word_set_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] word_set_group,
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
    output wire seq_clk_en,
    output wire [NUM_LANES-1:0] rdc_lane_served,
    output wire rdc_fsp_change,
    output wire osc_word_set_valid,
    output wire [`FMP_LANE_W-1:0] osc_word_set_lane_seen,
    output wire [`FMP_GROUP_SEL_W-1:0] osc_word_set_group_seen,
    output wire seq_train_start,
    output wire train_start_held
);

  wire [`FMP_LANE_W-1:0] lane;
  wire [`FMP_GROUP_SEL_W-1:0] group;

  fmp_lp_clock_enables #(
      .NUM_LANES(NUM_LANES)
  ) u_enables (
      .clk(clk),
      .rst_n(rst_n),
      .lowpower_active(lowpower_active),
      .meas_discard(meas_discard),
      .cur_fsp(cur_fsp),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .lane_served(lane_served),
      .word_set_valid(word_set_valid),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .cfg_rdc_en(cfg_rdc_en),
      .rdc_due(rdc_due),
      .rdc_meas_go(rdc_meas_go),
      .rdc_busy(rdc_busy),
      .rdc_drain_busy(rdc_drain_busy),
      .cfg_osc_en(cfg_osc_en),
      .osc_due(osc_due),
      .osc_meas_go(osc_meas_go),
      .osc_busy(osc_busy),
      .osc_drain_busy(osc_drain_busy),
      .train_busy(train_busy),
      .train_wake(train_wake),
      .train_start(train_start),
      .train_drain_busy(train_drain_busy),
      .rdc_clk_en(rdc_clk_en),
      .osc_clk_en(osc_clk_en),
      .seq_clk_en(seq_clk_en),
      .rdc_lane_served(rdc_lane_served),
      .rdc_fsp_change(rdc_fsp_change),
      .osc_word_set_valid(osc_word_set_valid),
      .osc_word_set_lane(lane),
      .osc_word_set_group(group),
      .seq_train_start(seq_train_start),
      .train_start_held(train_start_held)
  );

  assign osc_word_set_lane_seen = osc_word_set_valid ? lane : {`FMP_LANE_W{1'b0}};
  assign osc_word_set_group_seen = osc_word_set_valid ? group : {`FMP_GROUP_SEL_W{1'b0}};

endmodule
