`include "fmp_defs.vh"

module fmp_code_file #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire fsp_reload,
    output wire [NUM_FSP-1:0] fsp_valid,

    input wire ind_valid,
    input wire ind_write,
    input wire [`FMP_IND_TARGET_W-1:0] ind_target,
    /* verilator lint_off UNUSEDSIGNAL */
    // code words use the low eight index bits and 72 data bits
    input wire [`FMP_IND_INDEX_W-1:0] ind_index,
    input wire [`FMP_IND_DATA_W-1:0] ind_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_CODES_PER_GROUP-1:0] ind_mask,
    output wire ind_code_done,
    output wire [`FMP_IND_DATA_W-1:0] ind_code_rdata,

    input wire rdc_delta_valid,
    output wire rdc_delta_ready,
    input wire [`FMP_FSP_W-1:0] rdc_delta_fsp,
    input wire [`FMP_LANE_W-1:0] rdc_delta_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] rdc_delta_group,
    input wire [`FMP_DELTA_VEC_W-1:0] rdc_delta_step,

    input wire osc_delta_valid,
    output wire osc_delta_ready,
    input wire [`FMP_FSP_W-1:0] osc_delta_fsp,
    input wire [`FMP_LANE_W-1:0] osc_delta_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] osc_delta_group,
    input wire [`FMP_DELTA_VEC_W-1:0] osc_delta_step,

    input wire vref_delta_valid,
    output wire vref_delta_ready,
    input wire [`FMP_FSP_W-1:0] vref_delta_fsp,
    input wire [`FMP_LANE_W-1:0] vref_delta_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] vref_delta_group,
    input wire [`FMP_DELTA_VEC_W-1:0] vref_delta_step,

    input wire train_wr_valid,
    output wire train_wr_ready,
    input wire [`FMP_FSP_W-1:0] train_wr_fsp,
    input wire [`FMP_LANE_W-1:0] train_wr_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_wr_group,
    input wire [`FMP_GROUP_W-1:0] train_wr_data,
    input wire train_wr_dirty,

    input wire train_rd_valid,
    input wire [`FMP_LANE_W-1:0] train_rd_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_rd_group,
    output wire train_rd_done,
    output wire [`FMP_GROUP_W-1:0] train_rd_data,

    input wire [`FMP_FSP_W-1:0] guard_fsp,
    input wire [`FMP_MAX_LANES-1:0] guard_lanes,
    input wire [`FMP_GUARD_W-1:0] guard_groups,

    input wire train_beat_valid,
    input wire [`FMP_LANE_W-1:0] train_beat_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_beat_group,
    input wire [`FMP_GROUP_W-1:0] train_beat_data,

    output wire word_set_valid,
    output wire word_set_apb,
    output wire [`FMP_LANE_W-1:0] word_set_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] word_set_group,
    output wire [`FMP_FSP_W-1:0] word_set_fsp,
    output wire [`FMP_CODES_PER_GROUP-1:0] word_set_codes,

    output wire delta_resp_valid,
    output wire [`FMP_SRC_W-1:0] delta_resp_source,
    output wire [`FMP_LANE_W-1:0] delta_resp_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] delta_resp_group,
    output wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask,
    output wire [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat,
    output wire [`FMP_DELTA_VEC_W-1:0] delta_resp_applied,
    output wire delta_resp_stale,
    output wire delta_resp_cancel,
    output wire delta_busy,

    output wire [NUM_LANES-1:0] lane_dirty,
    output wire [NUM_LANES-1:0] lane_inflight,
    output wire [NUM_LANES-1:0] lane_served,
    output wire [NUM_CHANNELS-1:0] ca_dirty,
    output wire [NUM_CHANNELS-1:0] ca_inflight,
    output wire [NUM_CHANNELS-1:0] ca_served,
    output wire [NUM_LANES-1:0] lane_queued,
    output wire [NUM_CHANNELS-1:0] ca_queued,
    output wire ca_write_queued,

    input wire batch_start,
    input wire batch_lanes_only,
    input wire win_close,
    input wire win_lost,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire apply_busy,

    output wire m_code_valid,
    output wire [`FMP_CH_W-1:0] m_code_channel,
    output wire [`FMP_RANK_W-1:0] m_code_rank,
    output wire [`FMP_BYTE_W-1:0] m_code_byte,
    output wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
    output wire [`FMP_GROUP_W-1:0] m_code_data
);

  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam LANE_WORDS = NUM_LANES * `FMP_NUM_GROUPS;
  localparam FSP_WORDS = LANE_WORDS + NUM_CHANNELS;
  localparam WORDS = NUM_FSP * FSP_WORDS;
  localparam ADDR_W = $clog2(WORDS);
  localparam ADDR_SPAN = 1 << ADDR_W;
  localparam RECORD_W = ADDR_W + 4;
  localparam [RECORD_W-1:0] FSP_WORDS_R = FSP_WORDS[RECORD_W-1:0];
  localparam [RECORD_W-1:0] LANE_WORDS_R = LANE_WORDS[RECORD_W-1:0];
  localparam [RECORD_W-1:0] LANES_PER_CH_R = LANES_PER_CH[RECORD_W-1:0];
  localparam [`FMP_FSP_W:0] FSP_COUNT = NUM_FSP;
  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam CODE_W = `FMP_CODE_W;
  localparam STEP_W = `FMP_DELTA_W;
  localparam [CODE_W-1:0] CODE_MAX = `FMP_CODE_MAX;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_PTR_W = 4;
  // a training write that dirties its word, landed as an APB write
  localparam [`FMP_SRC_W-1:0] SRC_TRAIN_DIRTY = 3'd5;

  integer k;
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

  function is_delta;
    input [`FMP_SRC_W-1:0] source;
    begin
      is_delta = (source == `FMP_SRC_RDC) || (source == `FMP_SRC_OSC) || (source == `FMP_SRC_VREF);
    end
  endfunction

  // valid bits
  reg [WORDS-1:0] word_valid_reg;
  reg [NUM_FSP-1:0] fsp_valid_reg;

  // landing pipeline
  reg s1_valid_reg;
  reg [`FMP_SRC_W-1:0] s1_source_reg;
  reg [`FMP_FSP_W-1:0] s1_fsp_reg;
  reg [`FMP_LANE_W-1:0] s1_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] s1_group_reg;
  reg [ADDR_W-1:0] s1_addr_reg;
  reg [`FMP_GROUP_W-1:0] s1_data_reg;
  reg [CODES-1:0] s1_touched_reg;
  reg s1_forward_reg;
  reg s1_cancel_reg;

  reg s2_valid_reg;
  reg s2_write_reg;
  reg s2_write_active_reg;
  reg s2_set_dirty_reg;
  reg s2_delta_reg;
  reg s2_stale_reg;
  reg s2_cancel_reg;
  reg [`FMP_GROUP_W-1:0] s2_active_result_reg;
  reg [`FMP_SRC_W-1:0] s2_source_reg;
  reg [`FMP_LANE_W-1:0] s2_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] s2_group_reg;
  reg [`FMP_FSP_W-1:0] s2_fsp_reg;
  reg [ADDR_W-1:0] s2_addr_reg;
  reg [`FMP_GROUP_W-1:0] s2_result_reg;
  reg [CODES-1:0] s2_mask_reg;
  reg [CODES-1:0] s2_sat_reg;
  reg [`FMP_DELTA_VEC_W-1:0] s2_applied_reg;

  // tracker port arbitration
  reg vref_first_reg;

  // indirect read
  reg read_pending_reg;
  reg read_active_reg;
  reg read_train_reg;
  reg read_guard_reg;

  // ram ports
  wire pending_enable;
  wire pending_write;
  wire [ADDR_W-1:0] pending_addr;
  wire [`FMP_GROUP_W-1:0] pending_read_data;
  wire active_enable;
  wire active_write;
  wire [ADDR_W-1:0] active_addr;
  wire [`FMP_GROUP_W-1:0] active_write_data;
  wire [`FMP_GROUP_W-1:0] active_read_data;

  // an index names a set point of the build, and a CA index the first lane of a channel present
  // in the build; any other is answered at once with zero and changes nothing
  wire ind_to_code = (ind_target == `FMP_IND_CODE_PENDING) || (ind_target == `FMP_IND_CODE_ACTIVE);
  wire [`FMP_LANE_W-1:0] ind_lane = ind_index[5:2];
  wire ind_fsp_absent = ({1'b0, ind_index[7:6]} >= FSP_COUNT);
  wire ind_unmapped = ind_fsp_absent || ((ind_index[1:0] == `FMP_GROUP_CA) &&
      (((ind_lane % LANES_PER_CH[`FMP_LANE_W-1:0]) != {`FMP_LANE_W{1'b0}}) ||
      ((ind_lane / LANES_PER_CH[`FMP_LANE_W-1:0]) >= NUM_CHANNELS[`FMP_LANE_W-1:0])));
  wire ind_refused = rst_n && ind_valid && ind_to_code && ind_unmapped;

  // source selection
  wire apb_write_request = ind_valid && ind_write && (ind_target == `FMP_IND_CODE_PENDING) &&
      !ind_unmapped;
  wire apb_active_write = rst_n && ind_valid && ind_write && (ind_target == `FMP_IND_CODE_ACTIVE) &&
      !ind_unmapped;
  wire read_request = ind_valid && !ind_write && ind_to_code && !ind_unmapped;
  wire queue_room;
  // nothing is taken while in reset
  wire queue_ready = rst_n && queue_room;
  wire apb_take = apb_write_request && queue_ready;

  // reads wait for an empty queue, so other sources are held off meanwhile
  assign train_wr_ready = queue_ready && !apb_write_request && !read_request && !train_rd_valid;
  wire tracker_slot = train_wr_ready && !train_wr_valid;

  // tracker ports in the order rdc, osc, vref, except that a vref delta passed over once goes first
  wire vref_ahead = vref_first_reg && vref_delta_valid;

  assign rdc_delta_ready = tracker_slot && !vref_ahead;
  assign osc_delta_ready = rdc_delta_ready && !rdc_delta_valid;
  assign vref_delta_ready = tracker_slot && (vref_first_reg || (!rdc_delta_valid && !osc_delta_valid));

  wire train_take = train_wr_valid && train_wr_ready;
  wire rdc_take = rdc_delta_valid && rdc_delta_ready;
  wire osc_take = osc_delta_valid && osc_delta_ready;
  wire vref_take = vref_delta_valid && vref_delta_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      vref_first_reg <= 1'b0;
    end else begin
      vref_first_reg <= vref_delta_valid && !vref_take && (vref_first_reg || rdc_take || osc_take);
    end
  end

  reg [`FMP_SRC_W-1:0] in_source;
  reg [`FMP_FSP_W-1:0] in_fsp;
  reg [`FMP_LANE_W-1:0] in_lane;
  reg [`FMP_GROUP_SEL_W-1:0] in_group;
  reg [`FMP_GROUP_W-1:0] in_data;

  always @(*) begin
    if (apb_write_request) begin
      in_source = `FMP_SRC_APB;
      in_fsp = ind_index[7:6];
      in_lane = ind_index[5:2];
      in_group = ind_index[1:0];
      in_data = ind_wdata[`FMP_GROUP_W-1:0];
    end else if (train_wr_valid) begin
      // a training write that dirties its lane lands exactly as a code write from APB
      in_source = train_wr_dirty ? SRC_TRAIN_DIRTY : `FMP_SRC_TRAIN;
      in_fsp = train_wr_fsp;
      in_lane = train_wr_lane;
      in_group = train_wr_group;
      in_data = train_wr_data;
    end else if (rdc_delta_valid && !vref_ahead) begin
      in_source = `FMP_SRC_RDC;
      in_fsp = rdc_delta_fsp;
      in_lane = rdc_delta_lane;
      in_group = rdc_delta_group;
      in_data = {{(`FMP_GROUP_W - `FMP_DELTA_VEC_W) {1'b0}}, rdc_delta_step};
    end else if (osc_delta_valid && !vref_ahead) begin
      in_source = `FMP_SRC_OSC;
      in_fsp = osc_delta_fsp;
      in_lane = osc_delta_lane;
      in_group = osc_delta_group;
      in_data = {{(`FMP_GROUP_W - `FMP_DELTA_VEC_W) {1'b0}}, osc_delta_step};
    end else begin
      in_source = `FMP_SRC_VREF;
      in_fsp = vref_delta_fsp;
      in_lane = vref_delta_lane;
      in_group = vref_delta_group;
      in_data = {{(`FMP_GROUP_W - `FMP_DELTA_VEC_W) {1'b0}}, vref_delta_step};
    end
  end

  // update queue
  wire head_valid;
  wire head_ready;
  wire [`FMP_SRC_W-1:0] head_source;
  wire [`FMP_FSP_W-1:0] head_fsp;
  wire [`FMP_LANE_W-1:0] head_lane;
  wire [`FMP_GROUP_SEL_W-1:0] head_group;
  wire [ADDR_W-1:0] head_addr;
  wire [`FMP_GROUP_W-1:0] head_data;
  wire [CODES-1:0] head_touched;
  wire head_cancelled;
  wire queue_empty;
  wire queue_holds_delta;
  wire [`FMP_MAX_FSP-1:0] queue_ca_write_fsps;

  fmp_delta_queue #(
      .ADDR_W(ADDR_W),
      .DEPTH (QUEUE_DEPTH),
      .PTR_W (QUEUE_PTR_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(apb_take || train_take || rdc_take || osc_take || vref_take),
      .s_ready(queue_room),
      .s_source(in_source),
      .s_fsp(in_fsp),
      .s_lane(in_lane),
      .s_group(in_group),
      .s_addr(word_address(in_fsp, in_lane, in_group)),
      .s_data(in_data),
      .s_mask(apb_write_request ? ind_mask : {CODES{1'b1}}),
      .s_cancels(apb_write_request && (ind_index[7:6] == cur_fsp)),
      .guard_fsp(guard_fsp),
      .guard_lanes(guard_lanes),
      .guard_groups(guard_groups),
      .m_valid(head_valid),
      .m_ready(head_ready),
      .m_source(head_source),
      .m_fsp(head_fsp),
      .m_lane(head_lane),
      .m_group(head_group),
      .m_addr(head_addr),
      .m_data(head_data),
      .m_touched(head_touched),
      .m_cancelled(head_cancelled),
      .empty(queue_empty),
      .holds_delta(queue_holds_delta),
      .ca_write_fsps(queue_ca_write_fsps)
  );

  // landing, two entries every four cycles on the one port
  // an entry taken in the batch_start cycle still lands, and the snapshot waits for it
  wire landing_open = !apply_busy;
  wire landing_pop = head_valid && landing_open && !s2_valid_reg;
  wire head_delta = is_delta(head_source);
  // a write of part of a word merges into both copies
  wire head_part = !head_delta && !(&head_touched);
  wire landing_read = landing_pop && (head_delta || head_part);
  wire landing_active_read = landing_pop && head_part;
  assign head_ready = landing_open && !s2_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= landing_pop;
    end
  end

  always @(posedge clk) begin
    if (landing_pop) begin
      s1_source_reg <= head_source;
      s1_fsp_reg <= head_fsp;
      s1_lane_reg <= head_lane;
      s1_group_reg <= head_group;
      s1_addr_reg <= head_addr;
      s1_data_reg <= head_data;
      s1_touched_reg <= head_touched;
      s1_forward_reg <= s1_valid_reg && (s1_addr_reg == head_addr);
      s1_cancel_reg <= head_cancelled;
    end
  end

  // modify: the entry ahead may still be writing the same word
  wire [ADDR_SPAN-1:0] word_valid_span = {{(ADDR_SPAN - WORDS) {1'b0}}, word_valid_reg};
  wire s1_delta = is_delta(s1_source_reg);
  wire s1_train = (s1_source_reg == `FMP_SRC_TRAIN);
  wire s1_current = (s1_fsp_reg == cur_fsp);
  wire s2_same_word = s2_valid_reg && s2_write_reg && (s2_addr_reg == s1_addr_reg);
  // the word number of a set point the build lacks folds onto a word of another, so an entry
  // naming one writes nothing and a delta is stale
  wire s1_present = ({1'b0, s1_fsp_reg} < FSP_COUNT);
  wire s1_word_valid = s1_present && (word_valid_span[s1_addr_reg] || s2_same_word);
  // no tracker owns a CA word, so a delta naming one is stale
  wire s1_ca = (s1_group_reg == `FMP_GROUP_CA);
  wire s1_stale = s1_delta && (!s1_current || !s1_word_valid || s1_ca);

  // guarded deltas and cancelled steps are dropped, not stale
  wire s1_guarded = guard_lanes[s1_lane_reg] && guard_groups[s1_group_reg] && (s1_fsp_reg == guard_fsp);
  wire s1_drop = s1_delta && !s1_ca && (s1_cancel_reg || s1_guarded);
  wire s1_lost = s1_stale || s1_drop || !s1_present;

  // codes outside the mask of a word write keep their value in each copy
  reg [`FMP_GROUP_W-1:0] code_mask;

  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      code_mask[k*CODE_W+:CODE_W] = {CODE_W{s1_touched_reg[k]}};
    end
  end

  wire [`FMP_GROUP_W-1:0] active_base =
      (s1_forward_reg && s2_valid_reg && s2_write_active_reg) ? s2_active_result_reg : active_read_data;
  wire [`FMP_GROUP_W-1:0] active_result = (active_base & ~code_mask) | (s1_data_reg & code_mask);
  wire [`FMP_GROUP_W-1:0] modify_base =
      (s1_forward_reg && s2_valid_reg && s2_write_reg) ? s2_result_reg : pending_read_data;

  reg [`FMP_GROUP_W-1:0] modify_result;
  reg [CODES-1:0] modify_sat;
  reg [`FMP_DELTA_VEC_W-1:0] modify_applied;
  reg [CODE_W+1:0] code_sum;

  // a clamped step is smaller than the step asked for, so the low bits of the
  // new code minus the old hold the step applied
  always @(*) begin
    modify_result = (modify_base & ~code_mask) | (s1_data_reg & code_mask);
    modify_sat = {CODES{1'b0}};
    modify_applied = {`FMP_DELTA_VEC_W{1'b0}};
    code_sum = {(CODE_W + 2) {1'b0}};
    if (s1_delta) begin
      for (k = 0; k < CODES; k = k + 1) begin
        code_sum = {2'b00, modify_base[k*CODE_W+:CODE_W]} +
            {{(CODE_W + 2 - STEP_W) {s1_data_reg[k*STEP_W+STEP_W-1]}}, s1_data_reg[k*STEP_W+:STEP_W]};
        if (code_sum[CODE_W+1]) begin
          modify_result[k*CODE_W+:CODE_W] = {CODE_W{1'b0}};
          modify_sat[k] = 1'b1;
          modify_applied[k*STEP_W+:STEP_W] = {STEP_W{1'b0}} - modify_base[k*CODE_W+:STEP_W];
        end else if (code_sum[CODE_W]) begin
          modify_result[k*CODE_W+:CODE_W] = `FMP_CODE_MAX;
          modify_sat[k] = 1'b1;
          modify_applied[k*STEP_W+:STEP_W] = CODE_MAX[STEP_W-1:0] - modify_base[k*CODE_W+:STEP_W];
        end else begin
          modify_result[k*CODE_W+:CODE_W]  = code_sum[CODE_W-1:0];
          modify_applied[k*STEP_W+:STEP_W] = s1_data_reg[k*STEP_W+:STEP_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_write_reg <= 1'b0;
      s2_write_active_reg <= 1'b0;
      s2_set_dirty_reg <= 1'b0;
      s2_delta_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_write_reg <= s1_valid_reg && !s1_lost;
      s2_write_active_reg <= s1_valid_reg && s1_present && !s1_delta && (!s1_current || s1_train);
      s2_set_dirty_reg <= s1_valid_reg && !s1_lost && s1_current && !s1_train;
      s2_delta_reg <= s1_valid_reg && s1_delta;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_stale_reg <= s1_lost;
      s2_cancel_reg <= s1_drop;
      s2_source_reg <= s1_source_reg;
      s2_lane_reg <= s1_lane_reg;
      s2_group_reg <= s1_group_reg;
      s2_fsp_reg <= s1_fsp_reg;
      s2_addr_reg <= s1_addr_reg;
      s2_result_reg <= modify_result;
      s2_active_result_reg <= active_result;
      s2_mask_reg <= s1_touched_reg;
      s2_sat_reg <= s1_lost ? {CODES{1'b0}} : modify_sat;
      s2_applied_reg <= s1_lost ? {`FMP_DELTA_VEC_W{1'b0}} : modify_applied;
    end
  end

  assign delta_resp_valid = s2_valid_reg && s2_delta_reg;
  assign delta_resp_source = s2_source_reg;
  assign delta_resp_lane = s2_lane_reg;
  assign delta_resp_group = s2_group_reg;
  assign delta_resp_mask = s2_mask_reg;
  assign delta_resp_sat = s2_sat_reg;
  assign delta_resp_applied = s2_applied_reg;
  assign delta_resp_stale = s2_stale_reg;
  assign delta_resp_cancel = s2_cancel_reg;

  // a tracker delta taken and not yet answered, registered; the set point
  // must not change under it, or it lands as stale
  reg delta_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delta_busy_reg <= 1'b0;
    end else begin
      delta_busy_reg <= rdc_take || osc_take || vref_take || queue_holds_delta ||
          (s1_valid_reg && s1_delta) || s2_delta_reg;
    end
  end

  assign delta_busy = delta_busy_reg;

  assign word_set_valid = s2_valid_reg && s2_write_reg && !s2_delta_reg;
  assign word_set_apb = (s2_source_reg == `FMP_SRC_APB);
  assign word_set_lane = s2_lane_reg;
  assign word_set_group = s2_group_reg;

  // A CA write of the current set point refuses low power from the cycle after it is queued
  // until it has landed and made its unit dirty, because a CA unit is never served in a
  // residency.
  reg ca_write_queued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_write_queued_reg <= 1'b0;
    end else begin
      // the unit's own dirty bit takes over in the cycle after the landing stage
      ca_write_queued_reg <= queue_ca_write_fsps[cur_fsp] || (s1_valid_reg && s1_ca && s1_current && !s1_train);
    end
  end

  assign ca_write_queued = ca_write_queued_reg;
  assign word_set_fsp = s2_fsp_reg;
  assign word_set_codes = s2_mask_reg;

  // write: valid bits and set point records
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= {WORDS{1'b0}};
      fsp_valid_reg  <= {NUM_FSP{1'b0}};
    end else begin
      if (s2_valid_reg && s2_write_reg) begin
        word_valid_reg[s2_addr_reg] <= 1'b1;
      end
      for (fsp = 0; fsp < NUM_FSP; fsp = fsp + 1) begin
        fsp_valid_reg[fsp] <= &word_valid_reg[fsp*FSP_WORDS+:LANE_WORDS];
      end
    end
  end

  assign fsp_valid = fsp_valid_reg;

  // batch control, lane state and the code bus
  wire stream_read;
  wire [ADDR_W-1:0] stream_read_addr;
  wire beat_active_write;
  wire [ADDR_W-1:0] beat_active_addr;
  wire [`FMP_GROUP_W-1:0] beat_active_data;

  fmp_code_stream #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES),
      .WORDS(WORDS),
      .ADDR_W(ADDR_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .cur_fsp(cur_fsp),
      .fsp_reload(fsp_reload),
      .word_valid(word_valid_reg),
      .landing_busy(s1_valid_reg || landing_pop),
      .land_dirty_valid(s2_valid_reg && s2_set_dirty_reg),
      .land_dirty_lane(s2_lane_reg),
      .land_dirty_group(s2_group_reg),
      .batch_start(batch_start),
      .batch_lanes_only(batch_lanes_only),
      .win_close(win_close),
      .win_lost(win_lost),
      .win_budget(win_budget),
      .apply_busy(apply_busy),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_served(lane_served),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_served(ca_served),
      .lane_queued(lane_queued),
      .ca_queued(ca_queued),
      .read_enable(stream_read),
      .read_addr(stream_read_addr),
      .read_data(pending_read_data),
      .active_write(beat_active_write),
      .active_addr(beat_active_addr),
      .active_data(beat_active_data),
      .train_beat_valid(train_beat_valid),
      .train_beat_lane(train_beat_lane),
      .train_beat_group(train_beat_group),
      .train_beat_data(train_beat_data),
      .m_code_valid(m_code_valid),
      .m_code_channel(m_code_channel),
      .m_code_rank(m_code_rank),
      .m_code_byte(m_code_byte),
      .m_code_group(m_code_group),
      .m_code_data(m_code_data)
  );

  // indirect and training reads wait for an empty queue and a quiet port, and take turns
  wire read_quiet = !read_pending_reg && !read_guard_reg && !apply_busy && queue_empty &&
      !s1_valid_reg && !s2_valid_reg;
  reg last_read_train_reg;
  wire read_pick_train = train_rd_valid && (!read_request || !last_read_train_reg);
  wire read_issue = read_quiet && (read_request || train_rd_valid);
  wire [ADDR_W-1:0] train_read_addr = word_address(cur_fsp, train_rd_lane, train_rd_group);
  wire [ADDR_W-1:0] ind_read_addr = word_address(ind_index[7:6], ind_index[5:2], ind_index[1:0]);
  wire [ADDR_W-1:0] read_addr = read_pick_train ? train_read_addr : ind_read_addr;
  wire read_active = !read_pick_train && (ind_target == `FMP_IND_CODE_ACTIVE);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      read_guard_reg <= 1'b0;
      read_train_reg <= 1'b0;
      last_read_train_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_issue;
      read_guard_reg   <= read_pending_reg;
      if (read_issue) begin
        read_train_reg <= read_pick_train;
        last_read_train_reg <= read_pick_train;
      end
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      read_active_reg <= read_active;
    end
  end

  assign ind_code_done = rst_n &&
      (apb_take || apb_active_write || (read_pending_reg && !read_train_reg) || ind_refused);
  assign ind_code_rdata = ind_refused ? {`FMP_IND_DATA_W{1'b0}} : {
    {(`FMP_IND_DATA_W - `FMP_GROUP_W) {1'b0}},
    read_active_reg ? active_read_data : pending_read_data
  };
  assign train_rd_done = rst_n && read_pending_reg && read_train_reg;
  assign train_rd_data = pending_read_data;

  // pending copy
  assign pending_write = s2_valid_reg && s2_write_reg;
  assign pending_enable = pending_write || landing_read || stream_read || (read_issue && !read_active);
  assign pending_addr = pending_write ? s2_addr_reg :
      landing_read ? head_addr : stream_read ? stream_read_addr : read_addr;

  fmp_ram_sp #(
      .DEPTH (WORDS),
      .WIDTH (`FMP_GROUP_W),
      .ADDR_W(ADDR_W)
  ) u_pending (
      .clk(clk),
      .enable(pending_enable),
      .write_enable(pending_write),
      .addr(pending_addr),
      .write_data(s2_result_reg),
      .read_data(pending_read_data)
  );

  // active copy
  wire landing_active_write = s2_valid_reg && s2_write_active_reg;
  assign active_write = landing_active_write || beat_active_write;
  assign active_enable = active_write || landing_active_read || (read_issue && read_active);
  assign active_addr = landing_active_write ? s2_addr_reg : beat_active_write ? beat_active_addr :
      landing_active_read ? head_addr : read_addr;
  assign active_write_data = landing_active_write ? s2_active_result_reg : beat_active_data;

  fmp_ram_sp #(
      .DEPTH (WORDS),
      .WIDTH (`FMP_GROUP_W),
      .ADDR_W(ADDR_W)
  ) u_active (
      .clk(clk),
      .enable(active_enable),
      .write_enable(active_write),
      .addr(active_addr),
      .write_data(active_write_data),
      .read_data(active_read_data)
  );

endmodule
