`include "fmp_defs.vh"

module fmp_vref_hold #(
    parameter NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,
    input wire cfg_vref_en,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire vref_clk_en,

    input wire step_valid,
    input wire [`FMP_LANE_W-1:0] step_lane,

    input wire delta_resp_valid,
    input wire [`FMP_SRC_W-1:0] delta_resp_source,
    input wire [`FMP_LANE_W-1:0] delta_resp_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] delta_resp_group,
    input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask,
    input wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat,
    input wire delta_resp_stale,
    input wire delta_resp_cancel,

    input wire word_set_valid,
    input wire [`FMP_FSP_W-1:0] word_set_fsp,
    input wire [`FMP_LANE_W-1:0] word_set_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] word_set_group,
    input wire [`FMP_CODES_PER_GROUP-1:0] word_set_codes,

    input wire [NUM_LANES-1:0] lane_inflight,
    input wire [NUM_LANES-1:0] lane_served,

    output wire [NUM_LANES-1:0] lane_hold,
    output wire [NUM_LANES-1:0] lane_clear,
    output wire fsp_change,
    output wire restart
);

  localparam CODE = `FMP_VREF_CODE;

  // events common to all lanes
  reg [`FMP_FSP_W-1:0] fsp_prev_reg;
  reg enable_prev_reg;
  reg [NUM_LANES-1:0] inflight_prev_reg;

  wire fsp_moved = (cur_fsp != fsp_prev_reg);
  wire enable_rose = cfg_vref_en && !enable_prev_reg;

  wire resp_own = delta_resp_valid && (delta_resp_source == `FMP_SRC_VREF) &&
    (delta_resp_group == `FMP_GROUP_BYTE);
  wire resp_drop = delta_resp_stale || delta_resp_cancel;
  wire resp_landed = delta_resp_mask[CODE] && !resp_drop && !delta_resp_sat[CODE];
  wire word_hit = word_set_valid && (word_set_group == `FMP_GROUP_BYTE) &&
    word_set_codes[CODE] && (word_set_fsp == cur_fsp);

  // the previous set point follows cur_fsp through reset, so reset is no change
  always @(posedge clk) begin
    fsp_prev_reg <= cur_fsp;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_prev_reg   <= 1'b0;
      inflight_prev_reg <= {NUM_LANES{1'b0}};
    end else begin
      enable_prev_reg   <= cfg_vref_en;
      inflight_prev_reg <= lane_inflight;
    end
  end

  // holds per lane, with one signal for each way a hold ends
  wire [NUM_LANES-1:0] hold_end_served;
  wire [NUM_LANES-1:0] hold_end_clamp;
  wire [NUM_LANES-1:0] hold_end_drop;
  wire [NUM_LANES-1:0] hold_end_write;
  wire [NUM_LANES-1:0] hold_end_fsp;
  wire [NUM_LANES-1:0] hold_end_enable;
  wire [NUM_LANES-1:0] clear_event;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      localparam [`FMP_LANE_W-1:0] LANE_ID = lane;

      reg  hold_reg;
      reg  landed_reg;
      reg  taken_reg;

      wire set = step_valid && (step_lane == LANE_ID);
      wire resp_hit = resp_own && (delta_resp_lane == LANE_ID);
      wire write_hit = word_hit && (word_set_lane == LANE_ID);

      // only a stream that takes the lane after the landing carries the step
      wire taken = landed_reg && lane_inflight[lane] && !inflight_prev_reg[lane];

      assign hold_end_served[lane] = hold_reg && taken_reg && lane_served[lane];
      assign hold_end_clamp[lane] = hold_reg && resp_hit && delta_resp_sat[CODE];
      assign hold_end_drop[lane] = hold_reg && resp_hit && resp_drop;
      assign hold_end_write[lane] = hold_reg && write_hit;
      assign hold_end_fsp[lane] = hold_reg && fsp_moved;
      assign hold_end_enable[lane] = hold_reg && enable_rose;

      wire hold_end = hold_end_served[lane] || hold_end_clamp[lane] || hold_end_drop[lane] ||
        hold_end_write[lane] || hold_end_fsp[lane] || hold_end_enable[lane];

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_reg   <= 1'b0;
          landed_reg <= 1'b0;
          taken_reg  <= 1'b0;
        end else if (set) begin
          hold_reg   <= 1'b1;
          landed_reg <= 1'b0;
          taken_reg  <= 1'b0;
        end else if (hold_end || !hold_reg) begin
          hold_reg   <= 1'b0;
          landed_reg <= 1'b0;
          taken_reg  <= 1'b0;
        end else begin
          if (resp_hit && resp_landed) begin
            landed_reg <= 1'b1;
          end
          if (taken) begin
            taken_reg <= 1'b1;
          end
        end
      end

      assign lane_hold[lane]   = hold_reg;
      assign clear_event[lane] = write_hit;
    end
  endgenerate

  // clears for the tracker, kept until its clock has run an edge
  reg [NUM_LANES-1:0] clear_reg;
  reg fsp_change_reg;
  reg restart_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= {NUM_LANES{1'b0}};
      fsp_change_reg <= 1'b0;
      restart_reg <= 1'b0;
    end else begin
      clear_reg <= clear_event | (clear_reg & {NUM_LANES{!vref_clk_en}});
      fsp_change_reg <= fsp_moved || (fsp_change_reg && !vref_clk_en);
      // an enable that falls and rises again while the tracker is stopped
      // still restarts it
      restart_reg <= enable_rose || (restart_reg && !vref_clk_en);
    end
  end

  assign lane_clear = clear_reg;
  assign fsp_change = fsp_change_reg;
  assign restart = restart_reg;

endmodule
