`include "fmp_defs.vh"

module fmp_upd_policy #(
    parameter NUM_LANES = 16,
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_AGE_W-1:0] cfg_age_soft,
    input wire [`FMP_AGE_W-1:0] cfg_age_hard,
    input wire [`FMP_AGE_W-1:0] cfg_meas_age_hard,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    input wire [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input wire [`FMP_TIMER_W-1:0] cfg_retry_gap,
    input wire [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    input wire commit_waiting,
    input wire cfg_phymstr_esc_en,
    input wire cfg_refresh_align_en,

    input wire [NUM_LANES-1:0] lane_dirty,
    input wire [NUM_LANES-1:0] lane_inflight,
    input wire [NUM_LANES*`FMP_AGE_W-1:0] lane_age,
    input wire [NUM_LANES-1:0] lane_at_max,
    input wire [NUM_CHANNELS-1:0] ca_dirty,
    input wire [NUM_CHANNELS-1:0] ca_inflight,
    input wire [NUM_CHANNELS*`FMP_AGE_W-1:0] ca_age,
    input wire [NUM_CHANNELS-1:0] ca_at_max,
    input wire rdc_due,
    input wire osc_due,
    input wire vref_due,
    input wire [`FMP_AGE_W-1:0] meas_age,
    input wire refresh_seen,

    input wire rdc_ready,
    input wire osc_ready,
    input wire vref_ready,
    input wire [`FMP_TIMER_W+2:0] need_sum,
    input wire need_valid,
    input wire train_due,
    input wire retrain_active,
    input wire upd_ready,
    input wire mstr_ready,
    input wire phy_free,
    input wire apply_idle,
    input wire [`FMP_TIMER_W-1:0] ctrlupd_room,

    output wire code_wanted,
    output wire meas_wanted,
    output wire esc_wanted,
    output wire ctrlupd_work,
    output wire hard_age
);

  localparam GROUPS = (NUM_LANES + 3) / 4;

  // the flags lag the ages by three cycles, so the measurement limit is
  // taken in by one more than that
  localparam AGE_PIPE_LAG = 4;
  localparam LANE_COST = 3 + `FMP_APPLY_DRAIN;

  // two timer values and a constant, signed
  localparam LIMIT_W = `FMP_TIMER_W + 3;
  localparam [LIMIT_W-1:0] LIMIT_FIXED = 2 * `FMP_RELEASE_MARGIN + AGE_PIPE_LAG;
  localparam [`FMP_AGE_W-1:0] AGE_ZERO = {`FMP_AGE_W{1'b0}};

  // room a ctrlupd window needs for one lane, counted from the acknowledge
  // decision
  localparam SUM_W = `FMP_TIMER_W + 3;
  localparam [SUM_W-1:0] CODE_NEED = LANE_COST + `FMP_RELEASE_MARGIN + `FMP_CTRLUPD_BATCH_LAG;
  localparam CA_COST = 1 + `FMP_APPLY_DRAIN;
  localparam [SUM_W-1:0] CA_NEED = CA_COST + `FMP_RELEASE_MARGIN + `FMP_CTRLUPD_BATCH_LAG;

  // retrain limit, AGE_HARD - T_PHYMSTR_RESP - FMP_PHYMSTR_HANDSHAKE, taken
  // in by the flag lag as the measurement limit is
  localparam [LIMIT_W-1:0] RETRAIN_FIXED = `FMP_PHYMSTR_HANDSHAKE + AGE_PIPE_LAG;

  // raise hold-off after a limit change, counted from the cycle after it
  localparam LIMIT_SETTLE_W = 3;
  localparam [LIMIT_SETTLE_W-1:0] LIMIT_SETTLE = 3'd5;

  function [`FMP_AGE_W-1:0] age_max;
    input [`FMP_AGE_W-1:0] first;
    input [`FMP_AGE_W-1:0] second;
    begin
      age_max = (second > first) ? second : first;
    end
  endfunction

  // oldest pending age, stage 1: groups of four lanes
  wire [NUM_LANES-1:0] pending = lane_dirty | lane_inflight;
  wire [NUM_CHANNELS-1:0] ca_pending = ca_dirty | ca_inflight;
  wire any_pending_now = (|pending) | (|ca_pending);
  reg [4*GROUPS-1:0] pending_pad;
  reg [4*GROUPS*`FMP_AGE_W-1:0] age_pad;
  reg [`FMP_AGE_W-1:0] masked_age[0:4*GROUPS-1];
  reg [`FMP_AGE_W-1:0] group_oldest_reg[0:3];
  reg [3:0] group_any_reg;
  integer i;
  integer g;

  always @(*) begin
    pending_pad = {(4 * GROUPS) {1'b0}};
    pending_pad[NUM_LANES-1:0] = pending;
    age_pad = {(4 * GROUPS * `FMP_AGE_W) {1'b0}};
    age_pad[NUM_LANES*`FMP_AGE_W-1:0] = lane_age;
    for (i = 0; i < 4 * GROUPS; i = i + 1) begin
      if (pending_pad[i]) begin
        masked_age[i] = age_pad[i*`FMP_AGE_W+:`FMP_AGE_W];
      end else begin
        masked_age[i] = AGE_ZERO;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (g = 0; g < 4; g = g + 1) begin
        group_oldest_reg[g] <= AGE_ZERO;
      end
      group_any_reg <= 4'b0000;
    end else begin
      for (g = 0; g < 4; g = g + 1) begin
        if (g < GROUPS) begin
          group_oldest_reg[g] <= age_max(
              age_max(
                  masked_age[4*g], masked_age[4*g+1]
              ),
              age_max(
                  masked_age[4*g+2], masked_age[4*g+3])
          );
          group_any_reg[g] <= |pending_pad[4*g+:4];
        end else begin
          group_oldest_reg[g] <= AGE_ZERO;
          group_any_reg[g] <= 1'b0;
        end
      end
    end
  end

  // stage 2: the four group maxima
  reg [`FMP_AGE_W-1:0] oldest_reg;
  reg any_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_reg <= AGE_ZERO;
      any_pending_reg <= 1'b0;
    end else begin
      oldest_reg <= age_max(
          age_max(
              group_oldest_reg[0], group_oldest_reg[1]
          ),
          age_max(
              group_oldest_reg[2], group_oldest_reg[3])
      );
      any_pending_reg <= |group_any_reg;
    end
  end

  // measurement limit from the configuration
  reg [`FMP_TIMER_W-1:0] meas_span_reg;
  reg [LIMIT_W-1:0] limit_sum_reg;
  reg [`FMP_AGE_W-1:0] limit_reg;
  reg limit_neg_reg;
  wire [`FMP_TIMER_W-1:0] meas_window = cfg_tphyupd_window[cfg_phyupd_meas_type*`FMP_TIMER_W+:`FMP_TIMER_W];
  wire [`FMP_TIMER_W-1:0] meas_span_next = (cfg_retry_gap > meas_window) ? cfg_retry_gap : meas_window;
  wire [LIMIT_W-1:0] limit_diff = {{(LIMIT_W - `FMP_AGE_W) {1'b0}}, cfg_age_hard} - limit_sum_reg;

  // a withdrawn measurement holds off the code batch for the retry gap, and
  // the flag lag is taken off on top, so the limit is AGE_HARD - (T_PHYUPD_RESP
  // + max(T_PHYUPD_TYPE[MEAS_TYPE], T_RETRY_GAP) + 8 + AGE_PIPE_LAG)
  always @(posedge clk) begin
    if (!rst_n) begin
      meas_span_reg <= {`FMP_TIMER_W{1'b0}};
      limit_sum_reg <= {LIMIT_W{1'b0}};
      limit_reg <= AGE_ZERO;
      limit_neg_reg <= 1'b1;
    end else begin
      meas_span_reg <= meas_span_next;
      limit_sum_reg <= {3'b000, cfg_tphyupd_resp} + {3'b000, meas_span_reg} + LIMIT_FIXED;
      limit_reg <= limit_diff[`FMP_AGE_W-1:0];
      limit_neg_reg <= limit_diff[LIMIT_W-1];
    end
  end

  reg [LIMIT_W-1:0] retrain_sum_reg;
  reg [`FMP_AGE_W-1:0] retrain_limit_reg;
  reg retrain_none_reg;
  wire [LIMIT_W-1:0] retrain_diff = {{(LIMIT_W - `FMP_AGE_W) {1'b0}}, cfg_age_hard} - retrain_sum_reg;

  // a limit at or below zero admits no pending unit at all. The sum starts
  // at its maximum, so the limit admits none until the configuration is in.
  always @(posedge clk) begin
    if (!rst_n) begin
      retrain_sum_reg   <= {1'b0, {(LIMIT_W - 1) {1'b1}}};
      retrain_limit_reg <= AGE_ZERO;
      retrain_none_reg  <= 1'b1;
    end else begin
      retrain_sum_reg   <= {3'b000, cfg_tphymstr_resp} + RETRAIN_FIXED;
      retrain_limit_reg <= retrain_diff[`FMP_AGE_W-1:0];
      retrain_none_reg  <= retrain_diff[LIMIT_W-1] || (retrain_diff == {LIMIT_W{1'b0}});
    end
  end

  // A raise takes a new AGE_HARD, T_PHYUPD_RESP, measurement window, retry
  // gap or T_PHYMSTR_RESP through up to six registers, the deepest being a CA
  // unit's room flag. The raises are held off from the cycle the value
  // changes until every flag has been taken with it.
  reg [`FMP_AGE_W-1:0] age_hard_last_reg;
  reg [`FMP_TIMER_W-1:0] tphyupd_resp_last_reg;
  reg [`FMP_TIMER_W-1:0] tphymstr_resp_last_reg;
  reg [LIMIT_SETTLE_W-1:0] limit_settle_reg;
  wire limits_moved = (cfg_age_hard != age_hard_last_reg) || (cfg_tphyupd_resp != tphyupd_resp_last_reg)
      || (meas_span_next != meas_span_reg) || (cfg_tphymstr_resp != tphymstr_resp_last_reg);
  wire limits_settled = ~limits_moved & (limit_settle_reg == {LIMIT_SETTLE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      age_hard_last_reg <= AGE_ZERO;
      tphyupd_resp_last_reg <= {`FMP_TIMER_W{1'b0}};
      tphymstr_resp_last_reg <= {`FMP_TIMER_W{1'b0}};
      limit_settle_reg <= LIMIT_SETTLE;
    end else begin
      age_hard_last_reg <= cfg_age_hard;
      tphyupd_resp_last_reg <= cfg_tphyupd_resp;
      tphymstr_resp_last_reg <= cfg_tphymstr_resp;
      if (limits_moved) begin
        limit_settle_reg <= LIMIT_SETTLE;
      end else if (limit_settle_reg != {LIMIT_SETTLE_W{1'b0}}) begin
        limit_settle_reg <= limit_settle_reg - 1'b1;
      end
    end
  end

  // CA units: per-unit threshold flags, then their reduction, so that they
  // join the lane flags in stage 3 with the same lag
  reg [NUM_CHANNELS-1:0] ca_soft_reg;
  reg [NUM_CHANNELS-1:0] ca_hard_reg;
  reg [NUM_CHANNELS-1:0] ca_room_reg;
  reg [NUM_CHANNELS-1:0] ca_retrain_reg;
  reg ca_soft_any_reg;
  reg ca_hard_any_reg;
  reg ca_room_all_reg;
  reg ca_retrain_all_reg;
  reg [NUM_CHANNELS-1:0] ca_soft_next;
  reg [NUM_CHANNELS-1:0] ca_hard_next;
  reg [NUM_CHANNELS-1:0] ca_room_next;
  reg [NUM_CHANNELS-1:0] ca_retrain_next;
  reg [`FMP_AGE_W-1:0] unit_age;
  integer c;

  always @(*) begin
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      unit_age = ca_age[c*`FMP_AGE_W+:`FMP_AGE_W];
      ca_soft_next[c] = ca_pending[c] && (unit_age >= cfg_age_soft);
      ca_hard_next[c] = ca_pending[c] && (unit_age >= cfg_age_hard);
      ca_room_next[c] = !ca_pending[c] || (!limit_neg_reg && (unit_age < limit_reg));
      ca_retrain_next[c] = !ca_pending[c] || (!retrain_none_reg && (unit_age < retrain_limit_reg));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_soft_reg <= {NUM_CHANNELS{1'b0}};
      ca_hard_reg <= {NUM_CHANNELS{1'b0}};
      ca_room_reg <= {NUM_CHANNELS{1'b1}};
      ca_retrain_reg <= {NUM_CHANNELS{1'b1}};
      ca_soft_any_reg <= 1'b0;
      ca_hard_any_reg <= 1'b0;
      ca_room_all_reg <= 1'b1;
      ca_retrain_all_reg <= 1'b1;
    end else begin
      ca_soft_reg <= ca_soft_next;
      ca_hard_reg <= ca_hard_next;
      ca_room_reg <= ca_room_next;
      ca_retrain_reg <= ca_retrain_next;
      ca_soft_any_reg <= |ca_soft_reg;
      ca_hard_any_reg <= |ca_hard_reg;
      ca_room_all_reg <= &ca_room_reg;
      ca_retrain_all_reg <= &ca_retrain_reg;
    end
  end

  // terms of a measurement phyupd and a training phymstr that are not ages;
  // with no room at all, a lane that turned dirty after the flags sampled
  // it still blocks the measurement
  wire any_due = rdc_ready | osc_ready | vref_ready;
  wire meas_ready = any_due & ~(limit_neg_reg & any_pending_now) & upd_ready;
  wire train_ready = train_due & mstr_ready;
  wire hard_next = (any_pending_reg && (oldest_reg >= cfg_age_hard)) || ca_hard_any_reg;
  wire meas_hard_next = (rdc_due || osc_due || vref_due) && (meas_age >= cfg_meas_age_hard);
  wire meas_room_next = (!any_pending_reg || (!limit_neg_reg && (oldest_reg < limit_reg))) && ca_room_all_reg;
  wire retrain_ok_next = (!any_pending_reg || (!retrain_none_reg && (oldest_reg < retrain_limit_reg)))
      && ca_retrain_all_reg;
  wire meas_hold_next = meas_hard_next && meas_room_next && meas_ready && limits_settled;

  // stage 3: registered threshold flags. A measurement or training request
  // rises only while its own flag is set, so low power, refused on the OR of
  // the flags, is never acknowledged in a cycle that raises one. The OR has a
  // flop of its own to keep the low-power decision shallow.
  reg soft_flag_reg;
  reg hard_flag_reg;
  reg meas_hold_reg;
  reg train_hold_reg;
  reg hard_age_reg;
  reg at_max_reg;
  reg refresh_reg;
  reg retrain_age_ok_reg;
  reg meas_age_only_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_flag_reg <= 1'b0;
      hard_flag_reg <= 1'b0;
      meas_hold_reg <= 1'b0;
      train_hold_reg <= 1'b0;
      hard_age_reg <= 1'b0;
      at_max_reg <= 1'b0;
      refresh_reg <= 1'b0;
      retrain_age_ok_reg <= 1'b0;
      meas_age_only_reg <= 1'b0;
    end else begin
      soft_flag_reg <= (any_pending_reg && (oldest_reg >= cfg_age_soft)) || ca_soft_any_reg;
      hard_flag_reg <= hard_next;
      meas_hold_reg <= meas_hold_next;
      train_hold_reg <= train_ready;
      hard_age_reg <= hard_next || meas_hold_next || train_ready;
      at_max_reg <= cfg_phymstr_esc_en && ((|lane_at_max) || (|ca_at_max));
      refresh_reg <= cfg_refresh_align_en && refresh_seen;
      retrain_age_ok_reg <= retrain_ok_next && limits_settled;
      meas_age_only_reg <= meas_hold_next && !hard_next && !train_ready;
    end
  end

  // A retrain raises its phymstr only below the retrain limit. With no
  // limit left, a unit that turned dirty after the flags sampled it still
  // holds the raise off.
  wire retrain_ok = ~retrain_active | (retrain_age_ok_reg & ~limits_moved & ~commit_waiting &
      ~(retrain_none_reg & any_pending_now));

  // a dirty CA unit is never served in a residency, so it raises the code
  // batch at once
  wire ca_dirty_any = |ca_dirty;

  // requests wanted
  assign code_wanted = (hard_flag_reg | ca_dirty_any | (refresh_reg & soft_flag_reg)) & upd_ready & phy_free;
  // a commit waiting for its safe point loads new limits in the cycle it is taken, which is too late
  // for a raise decided in that cycle, so the raises wait for it
  assign meas_wanted = meas_hold_reg & ~limits_moved & ~commit_waiting & meas_ready & phy_free;
  assign esc_wanted  = (at_max_reg | (train_hold_reg & train_due & retrain_ok)) & mstr_ready & phy_free;

  // ctrlupd fit: the room of a window acknowledged for a claim made now
  // against the code batch or the whole due point. The room is compared in
  // the cycle of the claim, so that a T_CTRLUPD.MAX committed in the cycle
  // before the request rises is already taken into account, and again in the
  // acknowledge decision with the same room. A busy apply stream would hold
  // the window's start back, so it holds the fit off.
  wire [SUM_W-1:0] room_ext = {3'b000, ctrlupd_room};
  wire code_fits = ((|lane_dirty) & (room_ext >= CODE_NEED)) | (ca_dirty_any & (room_ext >= CA_NEED));
  wire point_fits = need_valid & (room_ext >= need_sum);

  assign ctrlupd_work = apply_idle & (code_fits | point_fits);
  // a limit change in this cycle or a waiting commit holds the measurement
  // phyupd off, so it takes back a hard age that rests on that phyupd alone
  assign hard_age = hard_age_reg & ~(meas_age_only_reg & (limits_moved | commit_waiting));

endmodule
