`include "fmp_defs.vh"

module fmp_code_stream #(
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = 16,
    parameter WORDS = 192,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire fsp_reload,
    input wire [WORDS-1:0] word_valid,

    input wire landing_busy,
    input wire land_dirty_valid,
    input wire [`FMP_LANE_W-1:0] land_dirty_lane,

    input wire batch_start,
    input wire win_close,
    input wire win_lost,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire apply_busy,

    output wire [NUM_LANES-1:0] lane_dirty,
    output wire [NUM_LANES-1:0] lane_inflight,
    output wire [NUM_LANES-1:0] lane_served,

    output wire read_enable,
    output wire [ADDR_W-1:0] read_addr,
    input wire [`FMP_GROUP_W-1:0] read_data,

    output wire active_write,
    output wire [ADDR_W-1:0] active_addr,
    output wire [`FMP_GROUP_W-1:0] active_data,

    input wire train_beat_valid,
    input wire [`FMP_LANE_W-1:0] train_beat_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_beat_group,
    input wire [`FMP_GROUP_W-1:0] train_beat_data,

    output wire m_code_valid,
    output wire [`FMP_CH_W-1:0] m_code_channel,
    output wire [`FMP_RANK_W-1:0] m_code_rank,
    output wire [`FMP_BYTE_W-1:0] m_code_byte,
    output wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
    output wire [`FMP_GROUP_W-1:0] m_code_data
);

  localparam [`FMP_BUDGET_W-1:0] LANE_BUDGET = `FMP_NUM_GROUPS + `FMP_APPLY_DRAIN;

  // batch states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd1;
  localparam [STATE_W-1:0] STATE_STREAM = 2'd2;

  integer lane;
  integer fsp;

  /* verilator lint_off UNUSEDSIGNAL */
  // the upper bits of the record number are zero for every legal word
  function [ADDR_W-1:0] word_address;
    input [`FMP_FSP_W-1:0] word_fsp;
    input [`FMP_LANE_W-1:0] word_lane;
    input [`FMP_GROUP_SEL_W-1:0] word_group;
    reg [ADDR_W+1:0] record;
    begin
      record = {{ADDR_W{1'b0}}, word_fsp} * NUM_LANES[ADDR_W+1:0] + {{(ADDR_W - 2) {1'b0}}, word_lane};
      word_address = record[ADDR_W-1:0] * 2'd3 + {{(ADDR_W - 2) {1'b0}}, word_group};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lane state
  reg [STATE_W-1:0] state_reg;
  reg [`FMP_FSP_W-1:0] stream_fsp_reg;
  reg [`FMP_FSP_W-1:0] last_fsp_reg;
  reg [NUM_LANES-1:0] dirty_reg;
  reg [NUM_LANES-1:0] inflight_reg;
  reg [NUM_LANES-1:0] queued_reg;
  reg [NUM_LANES-1:0] served_reg;
  reg switch_mark_reg;

  // issue and beat pipeline
  reg issue_valid_reg;
  reg issue_first_reg;
  reg [`FMP_LANE_W-1:0] issue_lane_reg;
  reg [`FMP_NUM_GROUPS-1:0] issue_groups_reg;

  reg b1_beat_reg;
  reg b1_first_reg;
  reg b1_last_reg;
  reg [`FMP_LANE_W-1:0] b1_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] b1_group_reg;
  reg [ADDR_W-1:0] b1_addr_reg;

  reg b2_beat_reg;
  reg b2_first_reg;
  reg b2_stream_reg;
  reg b2_last_reg;
  reg [`FMP_LANE_W-1:0] b2_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] b2_group_reg;
  reg [ADDR_W-1:0] b2_addr_reg;
  reg [`FMP_GROUP_W-1:0] b2_data_reg;

  // batch control; a lost window ends the batch at once, whenever win_close follows
  wire win_end = win_close || win_lost;
  wire snapshot_allowed = !landing_busy && !win_end;
  wire snapshot = ((state_reg == STATE_IDLE) && batch_start && snapshot_allowed) ||
      ((state_reg == STATE_DRAIN) && snapshot_allowed);
  // a frequency change to the current set point sends its whole record as a switch does
  wire fsp_changed = (cur_fsp != last_fsp_reg) || fsp_reload;

  // a lost acknowledge withdraws every lane whose first beat has not been sent before it, and
  // everything behind such a lane; only the lane in progress finishes. The first beat on the bus
  // in that cycle is dropped through a path from the acknowledge input, which the output delay
  // budget allows.
  wire kill_b2 = win_lost && b2_first_reg;
  wire kill_b1 = win_lost && (b2_first_reg || b1_first_reg);
  wire kill_issue = win_lost && issue_valid_reg && (b2_first_reg || b1_first_reg || issue_first_reg);
  wire [NUM_LANES-1:0] b2_lane_select = {{(NUM_LANES - 1) {1'b0}}, 1'b1} << b2_lane_reg;
  wire [NUM_LANES-1:0] b1_lane_select = {{(NUM_LANES - 1) {1'b0}}, 1'b1} << b1_lane_reg;
  wire [NUM_LANES-1:0] issue_lane_select = {{(NUM_LANES - 1) {1'b0}}, 1'b1} << issue_lane_reg;
  wire b2_lane_held = b2_stream_reg || b2_last_reg;
  wire b1_lane_held = b1_beat_reg || b1_last_reg;
  wire [NUM_LANES-1:0] withdrawn_lanes = (b2_lane_select & {NUM_LANES{kill_b2 && b2_lane_held}}) |
      (b1_lane_select & {NUM_LANES{kill_b1 && b1_lane_held}}) |
      (issue_lane_select & {NUM_LANES{kill_issue}});

  reg [NUM_LANES-1:0] landing_dirty;
  reg [NUM_LANES-1:0] switch_dirty;
  reg [NUM_LANES-1:0] served_lane;

  always @(*) begin
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      landing_dirty[lane] = land_dirty_valid && (land_dirty_lane == lane[`FMP_LANE_W-1:0]);
      served_lane[lane] = b2_last_reg && !kill_b2 && (b2_lane_reg == lane[`FMP_LANE_W-1:0]);
    end
  end

  // a new set point sends its whole record: every lane with a valid word turns dirty one cycle
  // after the switch, and the cycle between lets the old lanes count as served
  always @(*) begin
    switch_dirty = {NUM_LANES{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      for (fsp = 0; fsp < NUM_FSP; fsp = fsp + 1) begin
        if (switch_mark_reg && (cur_fsp == fsp[`FMP_FSP_W-1:0])) begin
          switch_dirty[lane] = |word_valid[(fsp*NUM_LANES+lane)*`FMP_NUM_GROUPS+:`FMP_NUM_GROUPS];
        end
      end
    end
  end

  wire [NUM_LANES-1:0] new_dirty = landing_dirty | switch_dirty;

  // stream issue
  reg [`FMP_LANE_W-1:0] next_lane;
  reg [`FMP_NUM_GROUPS-1:0] next_groups;
  reg [`FMP_NUM_GROUPS-1:0] lane_groups[0:NUM_LANES-1];
  reg [`FMP_GROUP_SEL_W-1:0] issue_group;
  reg [NUM_LANES-1:0] next_select;

  always @(*) begin
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      lane_groups[lane] = {`FMP_NUM_GROUPS{1'b0}};
      for (fsp = 0; fsp < NUM_FSP; fsp = fsp + 1) begin
        if (stream_fsp_reg == fsp[`FMP_FSP_W-1:0]) begin
          lane_groups[lane] = word_valid[(fsp*NUM_LANES+lane)*`FMP_NUM_GROUPS+:`FMP_NUM_GROUPS];
        end
      end
    end
  end

  // lowest queued lane
  always @(*) begin
    next_lane   = {`FMP_LANE_W{1'b0}};
    next_select = {NUM_LANES{1'b0}};
    for (lane = NUM_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (queued_reg[lane]) begin
        next_lane   = lane[`FMP_LANE_W-1:0];
        next_select = {{(NUM_LANES - 1) {1'b0}}, 1'b1} << lane;
      end
    end
    next_groups = {`FMP_NUM_GROUPS{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      next_groups = next_groups | (lane_groups[lane] & {`FMP_NUM_GROUPS{next_select[lane]}});
    end
  end

  always @(*) begin
    if (issue_groups_reg[0]) begin
      issue_group = `FMP_GROUP_RD;
    end else if (issue_groups_reg[1]) begin
      issue_group = `FMP_GROUP_WR;
    end else begin
      issue_group = `FMP_GROUP_BYTE;
    end
  end

  wire [`FMP_NUM_GROUPS-1:0] issue_groups_after = issue_groups_reg & (issue_groups_reg - 1'b1);
  wire issue_beat = issue_valid_reg && (|issue_groups_reg);
  wire issue_last = issue_valid_reg && !(|issue_groups_after);
  wire budget_ok = (win_budget >= LANE_BUDGET);
  wire lane_start = (state_reg == STATE_STREAM) && (|queued_reg) &&
      (!issue_valid_reg || issue_last) && budget_ok && !win_end;
  wire [ADDR_W-1:0] issue_addr = word_address(stream_fsp_reg, issue_lane_reg, issue_group);
  wire stream_done = (state_reg == STATE_STREAM) && !(|queued_reg) && !issue_valid_reg &&
      !b1_beat_reg && !b1_last_reg && !b2_stream_reg && !b2_last_reg;

  // training beats share the last stage and never write the active copy
  wire train_beat_take = rst_n && train_beat_valid && !b1_beat_reg && !b1_last_reg && !win_lost;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      stream_fsp_reg <= {`FMP_FSP_W{1'b0}};
      last_fsp_reg <= {`FMP_FSP_W{1'b0}};
      dirty_reg <= {NUM_LANES{1'b0}};
      inflight_reg <= {NUM_LANES{1'b0}};
      queued_reg <= {NUM_LANES{1'b0}};
      served_reg <= {NUM_LANES{1'b0}};
      switch_mark_reg <= 1'b0;
      issue_valid_reg <= 1'b0;
      issue_first_reg <= 1'b0;
      b1_beat_reg <= 1'b0;
      b1_first_reg <= 1'b0;
      b1_last_reg <= 1'b0;
      b2_beat_reg <= 1'b0;
      b2_first_reg <= 1'b0;
      b2_stream_reg <= 1'b0;
      b2_last_reg <= 1'b0;
    end else begin
      last_fsp_reg <= cur_fsp;
      served_reg <= served_lane;
      issue_first_reg <= lane_start;
      b1_beat_reg <= issue_beat && !kill_issue;
      b1_first_reg <= issue_valid_reg && issue_first_reg && !kill_issue;
      b1_last_reg <= issue_last && !kill_issue;
      b2_beat_reg <= (b1_beat_reg && !kill_b1) || train_beat_take;
      b2_first_reg <= (b1_first_reg && !kill_b1) || train_beat_take;
      b2_stream_reg <= b1_beat_reg && !kill_b1;
      b2_last_reg <= b1_last_reg && !kill_b1;

      case (state_reg)
        STATE_IDLE: begin
          if (batch_start && !win_end) begin
            state_reg <= snapshot ? STATE_STREAM : STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (win_end) begin
            state_reg <= STATE_IDLE;
          end else if (snapshot) begin
            state_reg <= STATE_STREAM;
          end
        end
        STATE_STREAM: begin
          if (stream_done) begin
            state_reg <= STATE_IDLE;
          end
        end
        /* verilator coverage_off */
        // the fourth encoding is never entered
        default: begin
          state_reg <= STATE_IDLE;
        end
        /* verilator coverage_on */
      endcase

      if (snapshot) begin
        stream_fsp_reg <= cur_fsp;
      end

      // dirty and in-flight lanes
      switch_mark_reg <= fsp_changed;
      if (fsp_changed) begin
        dirty_reg <= {NUM_LANES{1'b0}};
      end else if (snapshot) begin
        dirty_reg <= {NUM_LANES{1'b0}};
      end else if (win_end) begin
        dirty_reg <= dirty_reg | queued_reg | new_dirty | withdrawn_lanes;
      end else begin
        dirty_reg <= dirty_reg | new_dirty | withdrawn_lanes;
      end

      if (snapshot) begin
        inflight_reg <= dirty_reg | new_dirty;
        queued_reg   <= dirty_reg | new_dirty;
      end else if (win_end) begin
        inflight_reg <= inflight_reg & ~queued_reg & ~served_lane & ~withdrawn_lanes;
        queued_reg   <= {NUM_LANES{1'b0}};
      end else begin
        inflight_reg <= inflight_reg & ~served_lane & ~withdrawn_lanes;
        if (lane_start) begin
          queued_reg <= queued_reg & ~next_select;
        end
      end

      // lane issue
      if (lane_start) begin
        issue_valid_reg <= 1'b1;
      end else if (issue_last || kill_issue) begin
        issue_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lane_start) begin
      issue_lane_reg   <= next_lane;
      issue_groups_reg <= next_groups;
    end else if (issue_valid_reg) begin
      issue_groups_reg <= issue_groups_after;
    end
  end

  // beat pipeline
  always @(posedge clk) begin
    b1_lane_reg  <= issue_lane_reg;
    b1_group_reg <= issue_group;
    b1_addr_reg  <= issue_addr;
    b2_lane_reg  <= train_beat_take ? train_beat_lane : b1_lane_reg;
    b2_group_reg <= train_beat_take ? train_beat_group : b1_group_reg;
    b2_addr_reg  <= b1_addr_reg;
    if (b1_beat_reg) begin
      b2_data_reg <= read_data;
    end else if (train_beat_take) begin
      b2_data_reg <= train_beat_data;
    end
  end

  assign lane_dirty = dirty_reg;
  assign lane_inflight = inflight_reg;
  assign lane_served = served_reg;
  assign apply_busy = (state_reg != STATE_IDLE);

  // pending copy read and active copy write of the stream
  assign read_enable = issue_beat;
  assign read_addr = issue_addr;
  assign active_write = b2_stream_reg && !kill_b2;
  assign active_addr = b2_addr_reg;
  assign active_data = b2_data_reg;

  assign m_code_valid = b2_beat_reg && !kill_b2;
  assign m_code_group = b2_group_reg;
  assign m_code_data = b2_data_reg;
  assign m_code_byte = b2_lane_reg[0];

  generate
    if (NUM_RANKS > 1) begin : g_two_ranks
      assign m_code_rank = b2_lane_reg[1];
      assign m_code_channel = b2_lane_reg[3:2];
    end else begin : g_one_rank
      assign m_code_rank = 1'b0;
      assign m_code_channel = b2_lane_reg[2:1];
    end
  endgenerate

endmodule
