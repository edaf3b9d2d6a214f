`include "fmp_defs.vh"

module fmp_lp_clock_enables #(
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

    input wire cfg_vref_en,
    input wire vref_due,
    input wire vref_meas_go,
    input wire vref_busy,
    input wire vref_drain_busy,

    input wire train_busy,
    input wire train_wake,
    input wire train_start,
    input wire train_drain_busy,

    output wire rdc_clk_en,
    output wire osc_clk_en,
    output wire seq_clk_en,
    output wire vref_clk_en,

    // always-on events as the gated units see them
    output wire [NUM_LANES-1:0] rdc_lane_served,
    output wire rdc_fsp_change,
    output wire osc_word_set_valid,
    output wire [`FMP_LANE_W-1:0] osc_word_set_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] osc_word_set_group,
    output wire seq_train_start,
    output wire train_start_held
);

  reg rdc_en_seen_reg;
  reg osc_en_seen_reg;
  reg vref_en_seen_reg;
  reg lowpower_prev_reg;
  reg [NUM_LANES-1:0] served_held_reg;
  reg [NUM_LANES-1:0] word_set_held_reg;
  reg start_held_reg;
  reg [`FMP_FSP_W-1:0] fsp_prev_reg;
  reg fsp_held_reg;
  wire vref_enable;

  // a disable while the clock is stopped must still reach the tracker, so
  // the clock runs until the tracker has seen the enable fall. The VREF
  // tracker's disable is also kept while its clock is stopped, so that a
  // disable written in a residency reaches the tracker after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      rdc_en_seen_reg   <= 1'b0;
      osc_en_seen_reg   <= 1'b0;
      vref_en_seen_reg  <= 1'b0;
      lowpower_prev_reg <= 1'b0;
    end else begin
      rdc_en_seen_reg   <= cfg_rdc_en | (rdc_en_seen_reg & rdc_busy);
      osc_en_seen_reg   <= cfg_osc_en | (osc_en_seen_reg & osc_busy);
      vref_en_seen_reg  <= cfg_vref_en | (vref_en_seen_reg & (vref_busy | ~vref_enable));
      lowpower_prev_reg <= lowpower_active;
    end
  end

  // every change of the current set point clears the read-center votes. The
  // tracker cannot see a change that is undone while its clock is stopped,
  // so the change is an event of its own, held until the tracker's next edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      fsp_prev_reg <= {`FMP_FSP_W{1'b0}};
    end else begin
      fsp_prev_reg <= cur_fsp;
    end
  end

  wire fsp_event = (cur_fsp != fsp_prev_reg) | fsp_held_reg;

  wire lowpower_entry = lowpower_active & ~lowpower_prev_reg;
  wire rdc_disable = rdc_en_seen_reg & ~cfg_rdc_en;
  wire osc_disable = osc_en_seen_reg & ~cfg_osc_en;
  wire vref_disable = vref_en_seen_reg & ~cfg_vref_en;
  wire rdc_held = |served_held_reg;
  wire osc_held = |word_set_held_reg;

  // single-cycle wakes for events of the always-on logic, outside a residency
  wire rdc_wake = (delta_resp_valid & (delta_resp_source == `FMP_SRC_RDC)) |
      ((|lane_served) & rdc_busy) | rdc_disable | meas_discard | rdc_held | fsp_event;
  wire osc_wake = (delta_resp_valid & (delta_resp_source == `FMP_SRC_OSC)) |
      word_set_valid | osc_disable | meas_discard | osc_held;
  wire vref_wake = vref_disable | meas_discard;
  wire seq_wake = train_start | start_held_reg;

  // own demand outside a residency
  wire rdc_want = rdc_due | rdc_meas_go | rdc_busy;
  wire osc_want = osc_due | osc_meas_go | osc_busy;
  wire vref_want = vref_due | vref_meas_go | vref_busy;
  wire seq_want = train_busy | train_wake;

  // in a residency only the drain keeps a clock running; the oscillator
  // tracker also takes the first cycle, so that it sees the entry
  wire rdc_enable = ~rst_n | rdc_drain_busy | (~lowpower_active & (rdc_want | rdc_wake));
  // The oscillator tracker's busy also covers deltas still waiting for their
  // response, which its drain busy leaves out, and nothing else once the entry
  // has discarded its run.
  wire osc_enable = ~rst_n | osc_drain_busy | lowpower_entry | (lowpower_active & osc_busy) |
      (~lowpower_active & (osc_want | osc_wake));
  wire seq_enable = ~rst_n | train_drain_busy | (~lowpower_active & (seq_want | seq_wake));
  assign vref_enable = ~rst_n | vref_drain_busy | (~lowpower_active & (vref_want | vref_wake));

  // events that arrive while a unit is stopped in a residency are held and
  // given to it in the first cycle its clock runs again
  wire word_set_path = (word_set_group == `FMP_GROUP_WR) | (word_set_group == `FMP_GROUP_BYTE);
  wire [NUM_LANES-1:0] word_set_select = {{(NUM_LANES - 1) {1'b0}}, 1'b1} << word_set_lane;
  reg [NUM_LANES-1:0] replay_select;
  reg [`FMP_LANE_W-1:0] replay_lane;
  integer lane;

  always @(*) begin
    replay_select = {NUM_LANES{1'b0}};
    replay_lane   = {`FMP_LANE_W{1'b0}};
    for (lane = NUM_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (word_set_held_reg[lane]) begin
        replay_select = {{(NUM_LANES - 1) {1'b0}}, 1'b1} << lane;
        replay_lane   = lane[`FMP_LANE_W-1:0];
      end
    end
  end

  // held events are given once the residency is over, when the wakes below
  // run the clock
  wire replay = ~lowpower_active & osc_held & ~word_set_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      served_held_reg <= {NUM_LANES{1'b0}};
      word_set_held_reg <= {NUM_LANES{1'b0}};
      start_held_reg <= 1'b0;
      fsp_held_reg <= 1'b0;
    end else begin
      if (!lowpower_active) begin
        served_held_reg <= {NUM_LANES{1'b0}};
      end else if (!rdc_enable) begin
        served_held_reg <= served_held_reg | lane_served;
      end

      if (replay) begin
        word_set_held_reg <= word_set_held_reg & ~replay_select;
      end else if (!osc_enable && lowpower_active && word_set_valid && word_set_path) begin
        word_set_held_reg <= word_set_held_reg | word_set_select;
      end

      fsp_held_reg <= fsp_event & ~rdc_enable;

      if (!lowpower_active) begin
        start_held_reg <= 1'b0;
      end else if (!seq_enable && train_start) begin
        start_held_reg <= 1'b1;
      end
    end
  end

  assign rdc_clk_en = rdc_enable;
  assign osc_clk_en = osc_enable;
  assign seq_clk_en = seq_enable;
  assign vref_clk_en = vref_enable;
  assign rdc_lane_served = lane_served | (served_held_reg & {NUM_LANES{~lowpower_active}});
  assign rdc_fsp_change = fsp_event;
  assign osc_word_set_valid = word_set_valid | replay;
  assign osc_word_set_lane = word_set_valid ? word_set_lane : replay_lane;
  assign osc_word_set_group = word_set_valid ? word_set_group : `FMP_GROUP_BYTE;
  assign seq_train_start = train_start | (start_held_reg & ~lowpower_active);
  assign train_start_held = start_held_reg;

endmodule
