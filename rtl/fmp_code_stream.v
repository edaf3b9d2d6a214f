`include "fmp_defs.vh"

module fmp_code_stream #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = 16,
    parameter WORDS = 208,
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
    input wire [`FMP_GROUP_SEL_W-1:0] land_dirty_group,

    input wire batch_start,
    input wire batch_lanes_only,
    input wire win_close,
    input wire win_lost,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire apply_busy,

    output wire [NUM_LANES-1:0] lane_dirty,
    output wire [NUM_LANES-1:0] lane_inflight,
    output wire [NUM_LANES-1:0] lane_served,
    output wire [NUM_CHANNELS-1:0] ca_dirty,
    output wire [NUM_CHANNELS-1:0] ca_inflight,
    output wire [NUM_CHANNELS-1:0] ca_served,
    output wire [NUM_LANES-1:0] lane_queued,
    output wire [NUM_CHANNELS-1:0] ca_queued,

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
  localparam [`FMP_BUDGET_W-1:0] CA_BUDGET = 1 + `FMP_APPLY_DRAIN;

  // units: the lanes, then one CA unit per channel
  localparam UNITS = NUM_LANES + NUM_CHANNELS;
  localparam UNIT_W = `FMP_UNIT_W;
  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam SLOTS = `FMP_GUARD_W;

  // word layout of a set point: three words per lane, then the CA words
  localparam LANE_WORDS = NUM_LANES * `FMP_NUM_GROUPS;
  localparam FSP_WORDS = LANE_WORDS + NUM_CHANNELS;
  localparam RECORD_W = ADDR_W + 4;
  localparam [RECORD_W-1:0] FSP_WORDS_R = FSP_WORDS[RECORD_W-1:0];
  localparam [RECORD_W-1:0] LANE_WORDS_R = LANE_WORDS[RECORD_W-1:0];
  localparam [RECORD_W-1:0] LANES_PER_CH_R = LANES_PER_CH[RECORD_W-1:0];

  // batch states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd1;
  localparam [STATE_W-1:0] STATE_STREAM = 2'd2;

  integer unit;
  integer fsp;

  /* verilator lint_off UNUSEDSIGNAL */
  // the upper bits of the word number are zero for every legal word
  function [ADDR_W-1:0] word_address;
    input [`FMP_FSP_W-1:0] word_fsp;
    input [`FMP_LANE_W-1:0] word_lane;
    input [`FMP_GROUP_SEL_W-1:0] word_group;
    reg [RECORD_W-1:0] record;
    begin
      record = {{(RECORD_W - `FMP_FSP_W) {1'b0}}, word_fsp} * FSP_WORDS_R;
      if (word_group == `FMP_GROUP_CA) begin
        record = record + LANE_WORDS_R + {{(RECORD_W - `FMP_LANE_W) {1'b0}}, word_lane} / LANES_PER_CH_R;
      end else begin
        record = record + {{(RECORD_W - `FMP_LANE_W) {1'b0}}, word_lane} * 3'd3 +
            {{(RECORD_W - `FMP_GROUP_SEL_W) {1'b0}}, word_group};
      end
      word_address = record[ADDR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // unit state
  reg [STATE_W-1:0] state_reg;
  reg [`FMP_FSP_W-1:0] stream_fsp_reg;
  reg [`FMP_FSP_W-1:0] last_fsp_reg;
  reg [UNITS-1:0] dirty_reg;
  reg [UNITS-1:0] inflight_reg;
  reg [UNITS-1:0] queued_reg;
  reg [UNITS-1:0] served_reg;
  reg switch_mark_reg;

  // issue and beat pipeline
  reg issue_valid_reg;
  reg issue_first_reg;
  reg [UNIT_W-1:0] issue_unit_reg;
  reg [`FMP_LANE_W-1:0] issue_lane_reg;
  reg [SLOTS-1:0] issue_groups_reg;

  reg b1_beat_reg;
  reg b1_first_reg;
  reg b1_last_reg;
  reg [UNIT_W-1:0] b1_unit_reg;
  reg [`FMP_LANE_W-1:0] b1_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] b1_group_reg;
  reg [ADDR_W-1:0] b1_addr_reg;

  reg b2_beat_reg;
  reg b2_first_reg;
  reg b2_stream_reg;
  reg b2_last_reg;
  reg [UNIT_W-1:0] b2_unit_reg;
  reg [`FMP_LANE_W-1:0] b2_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] b2_group_reg;
  reg [ADDR_W-1:0] b2_addr_reg;
  reg [`FMP_GROUP_W-1:0] b2_data_reg;

  // bus lane of each unit; a CA unit goes out as rank 0, byte 0 of its channel
  wire [`FMP_LANE_W-1:0] unit_lane[0:UNITS-1];
  wire [`FMP_LANE_W-1:0] unit_channel[0:UNITS-1];

  genvar unit_number;
  generate
    for (unit_number = 0; unit_number < UNITS; unit_number = unit_number + 1) begin : g_unit
      if (unit_number < NUM_LANES) begin : g_lane
        localparam [`FMP_LANE_W-1:0] LANE = unit_number;
        assign unit_lane[unit_number] = LANE;
        assign unit_channel[unit_number] = {`FMP_LANE_W{1'b0}};
      end else begin : g_ca
        localparam integer CHANNEL_NUMBER = unit_number - NUM_LANES;
        localparam integer LANE_NUMBER = CHANNEL_NUMBER * LANES_PER_CH;
        localparam [`FMP_LANE_W-1:0] CHANNEL = CHANNEL_NUMBER[`FMP_LANE_W-1:0];
        localparam [`FMP_LANE_W-1:0] LANE = LANE_NUMBER[`FMP_LANE_W-1:0];
        assign unit_lane[unit_number] = LANE;
        assign unit_channel[unit_number] = CHANNEL;
      end
    end
  endgenerate

  // batch control; a lost window ends the batch at once, whenever win_close follows
  wire win_end = win_close || win_lost;
  wire snapshot_allowed = !landing_busy && !win_end;
  wire snapshot = ((state_reg == STATE_IDLE) && batch_start && snapshot_allowed) ||
      ((state_reg == STATE_DRAIN) && snapshot_allowed);
  // a frequency change to the current set point sends its whole record as a switch does
  wire fsp_changed = (cur_fsp != last_fsp_reg) || fsp_reload;
  // the DRAM of a residency holds its CS pins, so the CA units wait for another window
  wire [UNITS-1:0] batch_units = {{NUM_CHANNELS{!batch_lanes_only}}, {NUM_LANES{1'b1}}};

  // a lost acknowledge withdraws every unit whose first beat has not been sent before it, and
  // everything behind such a unit; only the unit in progress finishes. The first beat on the bus
  // in that cycle is dropped through a path from the acknowledge input, which the output delay
  // budget allows.
  wire kill_b2 = win_lost && b2_first_reg;
  wire kill_b1 = win_lost && (b2_first_reg || b1_first_reg);
  wire kill_issue = win_lost && issue_valid_reg && (b2_first_reg || b1_first_reg || issue_first_reg);
  wire [UNITS-1:0] b2_unit_select = {{(UNITS - 1) {1'b0}}, 1'b1} << b2_unit_reg;
  wire [UNITS-1:0] b1_unit_select = {{(UNITS - 1) {1'b0}}, 1'b1} << b1_unit_reg;
  wire [UNITS-1:0] issue_unit_select = {{(UNITS - 1) {1'b0}}, 1'b1} << issue_unit_reg;
  wire b2_unit_held = b2_stream_reg || b2_last_reg;
  wire b1_unit_held = b1_beat_reg || b1_last_reg;
  wire [UNITS-1:0] withdrawn_units = (b2_unit_select & {UNITS{kill_b2 && b2_unit_held}}) |
      (b1_unit_select & {UNITS{kill_b1 && b1_unit_held}}) |
      (issue_unit_select & {UNITS{kill_issue}});

  // unit of a landed write
  wire land_ca = (land_dirty_group == `FMP_GROUP_CA);
  wire [`FMP_LANE_W-1:0] land_channel = land_dirty_lane / LANES_PER_CH[`FMP_LANE_W-1:0];


  reg [UNITS-1:0] landing_dirty;
  reg [UNITS-1:0] switch_dirty;
  reg [UNITS-1:0] served_unit;

  always @(*) begin
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      if (unit < NUM_LANES) begin
        landing_dirty[unit] = land_dirty_valid && !land_ca &&
            (land_dirty_lane == unit[`FMP_LANE_W-1:0]);
      end else begin
        landing_dirty[unit] = land_dirty_valid && land_ca && (land_channel == unit_channel[unit]);
      end
      served_unit[unit] = b2_last_reg && !kill_b2 && (b2_unit_reg == unit[UNIT_W-1:0]);
    end
  end

  // valid words of each unit, in the order RD, WR, BYTE, CA
  reg [SLOTS-1:0] current_groups[0:UNITS-1];
  reg [SLOTS-1:0] unit_groups[0:UNITS-1];

  always @(*) begin
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      current_groups[unit] = {SLOTS{1'b0}};
      unit_groups[unit] = {SLOTS{1'b0}};
      for (fsp = 0; fsp < NUM_FSP; fsp = fsp + 1) begin
        if (unit < NUM_LANES) begin
          if (cur_fsp == fsp[`FMP_FSP_W-1:0]) begin
            current_groups[unit] = {
              1'b0, word_valid[fsp*FSP_WORDS+unit*`FMP_NUM_GROUPS+:`FMP_NUM_GROUPS]
            };
          end
          if (stream_fsp_reg == fsp[`FMP_FSP_W-1:0]) begin
            unit_groups[unit] = {
              1'b0, word_valid[fsp*FSP_WORDS+unit*`FMP_NUM_GROUPS+:`FMP_NUM_GROUPS]
            };
          end
        end else begin
          if (cur_fsp == fsp[`FMP_FSP_W-1:0]) begin
            current_groups[unit] = {
              word_valid[fsp*FSP_WORDS+LANE_WORDS+unit-NUM_LANES], {`FMP_NUM_GROUPS{1'b0}}
            };
          end
          if (stream_fsp_reg == fsp[`FMP_FSP_W-1:0]) begin
            unit_groups[unit] = {
              word_valid[fsp*FSP_WORDS+LANE_WORDS+unit-NUM_LANES], {`FMP_NUM_GROUPS{1'b0}}
            };
          end
        end
      end
    end
  end

  // a new set point sends its whole record: every unit with a valid word turns dirty one cycle
  // after the switch, and the cycle between lets the old units count as served
  always @(*) begin
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      switch_dirty[unit] = switch_mark_reg && (|current_groups[unit]);
    end
  end

  wire [UNITS-1:0] new_dirty = landing_dirty | switch_dirty;

  // lowest queued unit, so the lanes go first
  reg [UNIT_W-1:0] next_unit;
  reg [`FMP_LANE_W-1:0] next_lane;
  reg [SLOTS-1:0] next_groups;
  reg [UNITS-1:0] next_select;
  reg [`FMP_GROUP_SEL_W-1:0] issue_group;

  always @(*) begin
    next_unit   = {UNIT_W{1'b0}};
    next_select = {UNITS{1'b0}};
    for (unit = UNITS - 1; unit >= 0; unit = unit - 1) begin
      if (queued_reg[unit]) begin
        next_unit   = unit[UNIT_W-1:0];
        next_select = {{(UNITS - 1) {1'b0}}, 1'b1} << unit;
      end
    end
    next_groups = {SLOTS{1'b0}};
    next_lane   = {`FMP_LANE_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      next_groups = next_groups | (unit_groups[unit] & {SLOTS{next_select[unit]}});
      next_lane   = next_lane | (unit_lane[unit] & {`FMP_LANE_W{next_select[unit]}});
    end
  end

  always @(*) begin
    if (issue_groups_reg[0]) begin
      issue_group = `FMP_GROUP_RD;
    end else if (issue_groups_reg[1]) begin
      issue_group = `FMP_GROUP_WR;
    end else if (issue_groups_reg[2]) begin
      issue_group = `FMP_GROUP_BYTE;
    end else begin
      issue_group = `FMP_GROUP_CA;
    end
  end

  // a CA unit is one beat, so it starts on a smaller budget than a lane
  wire next_is_ca = !(|queued_reg[NUM_LANES-1:0]);
  wire [SLOTS-1:0] issue_groups_after = issue_groups_reg & (issue_groups_reg - 1'b1);
  wire issue_beat = issue_valid_reg && (|issue_groups_reg);
  wire issue_last = issue_valid_reg && !(|issue_groups_after);
  wire budget_ok = (win_budget >= (next_is_ca ? CA_BUDGET : LANE_BUDGET));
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
      dirty_reg <= {UNITS{1'b0}};
      inflight_reg <= {UNITS{1'b0}};
      queued_reg <= {UNITS{1'b0}};
      served_reg <= {UNITS{1'b0}};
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
      served_reg <= served_unit;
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

      // dirty and in-flight units
      switch_mark_reg <= fsp_changed;
      if (fsp_changed) begin
        dirty_reg <= {UNITS{1'b0}};
      end else if (snapshot) begin
        dirty_reg <= (dirty_reg | new_dirty) & ~batch_units;
      end else if (win_end) begin
        dirty_reg <= dirty_reg | queued_reg | new_dirty | withdrawn_units;
      end else begin
        dirty_reg <= dirty_reg | new_dirty | withdrawn_units;
      end

      if (snapshot) begin
        inflight_reg <= (dirty_reg | new_dirty) & batch_units;
        queued_reg   <= (dirty_reg | new_dirty) & batch_units;
      end else if (win_end) begin
        inflight_reg <= inflight_reg & ~queued_reg & ~served_unit & ~withdrawn_units;
        queued_reg   <= {UNITS{1'b0}};
      end else begin
        inflight_reg <= inflight_reg & ~served_unit & ~withdrawn_units;
        if (lane_start) begin
          queued_reg <= queued_reg & ~next_select;
        end
      end

      // unit issue
      if (lane_start) begin
        issue_valid_reg <= 1'b1;
      end else if (issue_last || kill_issue) begin
        issue_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lane_start) begin
      issue_unit_reg   <= next_unit;
      issue_lane_reg   <= next_lane;
      issue_groups_reg <= next_groups;
    end else if (issue_valid_reg) begin
      issue_groups_reg <= issue_groups_after;
    end
  end

  // beat pipeline
  always @(posedge clk) begin
    b1_unit_reg  <= issue_unit_reg;
    b1_lane_reg  <= issue_lane_reg;
    b1_group_reg <= issue_group;
    b1_addr_reg  <= issue_addr;
    b2_unit_reg  <= b1_unit_reg;
    b2_lane_reg  <= train_beat_take ? train_beat_lane : b1_lane_reg;
    b2_group_reg <= train_beat_take ? train_beat_group : b1_group_reg;
    b2_addr_reg  <= b1_addr_reg;
    if (b1_beat_reg) begin
      b2_data_reg <= read_data;
    end else if (train_beat_take) begin
      b2_data_reg <= train_beat_data;
    end
  end

  assign lane_dirty = dirty_reg[NUM_LANES-1:0];
  assign lane_inflight = inflight_reg[NUM_LANES-1:0];
  assign lane_served = served_reg[NUM_LANES-1:0];
  assign ca_dirty = dirty_reg[UNITS-1:NUM_LANES];
  assign ca_inflight = inflight_reg[UNITS-1:NUM_LANES];
  assign ca_served = served_reg[UNITS-1:NUM_LANES];
  assign lane_queued = queued_reg[NUM_LANES-1:0];
  assign ca_queued = queued_reg[UNITS-1:NUM_LANES];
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
      /* verilator lint_off UNUSEDSIGNAL */
      // one rank: the top lane bit is zero
      wire unused_lane_top = b2_lane_reg[3];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
