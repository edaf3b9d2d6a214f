`include "fmp_defs.vh"

module fmp_train_seq #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [23:0] cfg_train_range,
    input wire [23:0] cfg_train_vref,
    input wire [`FMP_TRAIN_PROG_W-1:0] cfg_train_program,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past the build are ignored
    input wire [`FMP_MAX_LANES-1:0] cfg_train_lanes,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,
    input wire train_start,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire init_window,
    input wire init_start,

    // window
    output wire train_req,
    input wire train_go,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire train_end,
    output wire train_busy,
    output wire train_drain_busy,
    output wire train_wake,

    // sequence requests
    output wire seq_req_valid,
    output wire [`FMP_SLOT_W-1:0] seq_req_slot,
    output wire seq_req_rank,
    output wire [`FMP_OPERAND_W-1:0] seq_req_operand,
    input wire seq_req_ready,
    input wire seq_done,
    input wire seq_ok,
    input wire seq_refused,

    // routed read returns
    input wire [NUM_CHANNELS-1:0] ret_valid,
    input wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    input wire [NUM_CHANNELS-1:0] ret_rank,
    input wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected,

    // saved words
    output wire train_rd_valid,
    output wire [`FMP_LANE_W-1:0] train_rd_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] train_rd_group,
    input wire train_rd_done,
    input wire [`FMP_GROUP_W-1:0] train_rd_data,

    // sweep beats
    output wire train_beat_valid,
    output wire [`FMP_LANE_W-1:0] train_beat_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] train_beat_group,
    output wire [`FMP_GROUP_W-1:0] train_beat_data,

    // result and restore writes
    output wire train_wr_valid,
    input wire train_wr_ready,
    output wire [`FMP_FSP_W-1:0] train_wr_fsp,
    output wire [`FMP_LANE_W-1:0] train_wr_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] train_wr_group,
    output wire [`FMP_GROUP_W-1:0] train_wr_data,
    output wire train_wr_dirty,

    // results store, indirect target 4
    input wire ind_valid,
    input wire ind_write,
    input wire [`FMP_IND_TARGET_W-1:0] ind_target,
    input wire [`FMP_IND_INDEX_W-1:0] ind_index,
    output wire ind_train_done,
    output wire [`FMP_IND_DATA_W-1:0] ind_train_rdata,

    // errors
    output wire err_train,
    output wire [`FMP_MAX_LANES-1:0] train_err_set
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam CW = `FMP_CODE_W;
  localparam AW = `FMP_UC_ADDR_W;
  localparam LW = `FMP_LANE_W;
  localparam LANE_BITS = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam SAVED_ADDR_W = LANE_BITS + 1;
  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;

  // control states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_PREP = 2'd1;
  localparam [STATE_W-1:0] STATE_RUN = 2'd2;

  // phases of an operation
  localparam [1:0] PHASE_0 = 2'd0;
  localparam [1:0] PHASE_1 = 2'd1;
  localparam [1:0] PHASE_2 = 2'd2;
  localparam [1:0] PHASE_3 = 2'd3;

  // lane-pipeline users
  localparam [1:0] USE_BEAT = 2'd0;
  localparam [1:0] USE_WRITE = 2'd1;
  localparam [1:0] USE_STORE = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg busy_reg;
  reg busy_next;
  reg req_reg;
  reg req_next;
  reg end_reg;
  reg end_next;

  // program taken at start
  reg [`FMP_TRAIN_PROG_W-1:0] program_reg;
  reg [NUM_LANES-1:0] taking_reg;
  reg [23:0] range_reg;
  reg [23:0] vref_cfg_reg;
  reg [`FMP_FSP_W-1:0] fsp_reg;
  reg [4:0] lane_count_reg;

  // microcode sequencer
  reg [AW-1:0] pc_reg;
  reg [AW-1:0] pc_next;
  reg [1:0] phase_reg;
  reg [1:0] phase_next;
  reg [NUM_LANES-1:0] todo_reg;
  reg [NUM_LANES-1:0] todo_next;
  reg rank_reg;
  reg rank_next;
  reg [CW-1:0] code_reg;
  reg [CW-1:0] code_next;
  reg [CW-1:0] vref_reg;
  reg [CW-1:0] vref_next;
  reg [8:0] delay_left_reg;
  reg [8:0] delay_left_next;
  reg [8:0] vref_left_reg;
  reg [8:0] vref_left_next;
  reg aborted_reg;
  reg aborted_next;
  reg lost_reg;
  reg lost_next;
  reg refused_reg;
  reg refused_next;
  reg dram_known_reg;
  reg dram_known_next;
  reg [NUM_RANKS-1:0] vref_fail_reg;
  reg [NUM_RANKS-1:0] vref_fail_next;

  // handshakes
  reg seq_valid_reg;
  reg seq_valid_next;
  reg seq_rank_reg;
  reg seq_rank_next;
  reg [`FMP_OPERAND_W-1:0] seq_operand_reg;
  reg [`FMP_OPERAND_W-1:0] seq_operand_next;
  reg [`FMP_SLOT_W-1:0] seq_slot_reg;
  reg seq_shown_reg;
  reg [`FMP_SLOT_W-1:0] seq_slot_next;
  reg rd_valid_reg;
  reg rd_valid_next;
  reg [LW-1:0] rd_lane_reg;
  reg [LW-1:0] rd_lane_next;
  reg wr_valid_reg;
  reg wr_valid_next;
  reg [LW-1:0] wr_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] wr_group_reg;
  reg [`FMP_GROUP_W-1:0] wr_data_reg;
  reg wr_dirty_reg;

  // lane pipeline: issue, then build in stage 1
  reg s1_valid_reg;
  reg [1:0] s1_use_reg;
  reg [LW-1:0] s1_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] s1_group_reg;
  reg [CODES-1:0] s1_mask_reg;
  reg [1:0] s1_src_reg;
  reg s1_restore_reg;
  reg beat_valid_reg;
  reg [LW-1:0] beat_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] beat_group_reg;
  reg [`FMP_GROUP_W-1:0] beat_data_reg;

  // error pulses
  reg err_reg;
  reg [NUM_LANES-1:0] err_lanes_reg;
  reg err_next;
  reg [NUM_LANES-1:0] err_lanes_next;

  // taking lanes: selected, present and on an enabled channel
  wire [NUM_LANES-1:0] lane_present;
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_taking
      assign lane_present[lane_index] = cfg_train_lanes[lane_index] &
          cfg_ch_en[lane_index/LANES_PER_CH];
    end
  endgenerate

  integer lane;
  reg [4:0] present_count;
  always @(*) begin
    present_count = 5'd0;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      present_count = present_count + {4'd0, lane_present[lane]};
    end
  end

  // microcode
  wire [`FMP_UC_W-1:0] instr;
  wire prog_valid;
  wire [AW-1:0] prog_entry;
  wire [AW-1:0] prog_restore;
  wire [AW-1:0] prog_tail;
  wire [`FMP_SLOT_W-1:0] prog_slot;
  wire prog_two_d;
  wire prog_vref_beat;
  wire prog_vref_dram;
  wire prog_restore_two;
  wire [AW-1:0] refuse_entry;

  // the instruction after this one, for a sequence requested without an idle cycle
  wire [AW-1:0] pc_ahead = pc_reg + 1'b1;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the operation, slot and operand fields of the next instruction are looked at
  wire [`FMP_UC_W-1:0] instr_ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] ahead_operand = instr_ahead[`FMP_UC_OPND_LSB+:`FMP_UC_OPND_W];
  wire ahead_play = (instr_ahead[`FMP_UC_OP_LSB+:`FMP_UC_OP_W] == `FMP_UOP_PLAY);
  wire [`FMP_SLOT_W-1:0] ahead_slot = instr_ahead[`FMP_UC_SLOT_LSB+:`FMP_SLOT_W];

  fmp_train_ucode u_ucode (
      .addr(pc_reg),
      .instr(instr),
      .addr_ahead(pc_ahead),
      .instr_ahead(instr_ahead),
      .prog_select(program_reg),
      .prog_valid(prog_valid),
      .prog_entry(prog_entry),
      .prog_restore(prog_restore),
      .prog_tail(prog_tail),
      .prog_slot(prog_slot),
      .prog_two_d(prog_two_d),
      .prog_vref_beat(prog_vref_beat),
      .prog_vref_dram(prog_vref_dram),
      .prog_restore_two(prog_restore_two),
      .refuse_entry(refuse_entry)
  );

  wire [3:0] op = instr[`FMP_UC_OP_LSB+:`FMP_UC_OP_W];
  wire [`FMP_GROUP_SEL_W-1:0] op_group = instr[`FMP_UC_GROUP_LSB+:`FMP_GROUP_SEL_W];
  wire [CODES-1:0] op_mask = instr[`FMP_UC_MASK_LSB+:CODES];
  wire [1:0] op_src = instr[`FMP_UC_SRC_LSB+:`FMP_UC_SRC_W];
  wire [`FMP_SLOT_W-1:0] op_slot = instr[`FMP_UC_SLOT_LSB+:`FMP_SLOT_W];
  wire [1:0] op_mode = instr[`FMP_UC_MODE_LSB+:`FMP_UC_MODE_W];
  wire [1:0] op_operand = instr[`FMP_UC_OPND_LSB+:`FMP_UC_OPND_W];
  wire op_restore = instr[`FMP_UC_RESTORE];
  wire op_windowed = instr[`FMP_UC_WINDOWED];
  wire op_abortable = instr[`FMP_UC_ABORTABLE];
  wire [AW-1:0] op_target = instr[`FMP_UC_TARGET_LSB+:AW];

  // cost of the program
  wire slot_zero;
  wire cost_start = (state_reg == STATE_PREP) & prog_valid & ~slot_zero;
  wire cost_done;
  wire [8:0] delay_points;
  wire [8:0] vref_points;
  wire [`FMP_COST_W-1:0] cost;

  fmp_train_cost #(
      .NUM_RANKS(NUM_RANKS)
  ) u_cost (
      .clk(clk),
      .rst_n(rst_n),
      .start(cost_start),
      .range(range_reg),
      .vref(vref_cfg_reg),
      .lane_count(lane_count_reg),
      .slot(prog_slot),
      .two_d(prog_two_d),
      .vref_beat(prog_vref_beat),
      .vref_dram(prog_vref_dram),
      .restore_two(prog_restore_two),
      .cfg_slot_len(cfg_slot_len),
      .slot_zero(slot_zero),
      .done(cost_done),
      .delay_points(delay_points),
      .vref_points(vref_points),
      .cost(cost)
  );

  // lowest lane still to do
  wire [NUM_LANES-1:0] todo_first = todo_reg & (~todo_reg + 1'b1);
  wire todo_last = (todo_reg == todo_first);
  wire todo_any = |todo_reg;
  reg [LW-1:0] todo_lane;
  always @(*) begin
    todo_lane = {LW{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      if (todo_first[lane]) begin
        todo_lane = lane[LW-1:0];
      end
    end
  end

  // evaluation datapath
  wire results_wanted;
  wire results_busy;
  wire [NUM_LANES-1:0] rank_lanes_failed;
  wire pick_done;
  wire [`FMP_GROUP_W-1:0] sel_left;
  wire [`FMP_GROUP_W-1:0] sel_right;
  wire [CODES-1:0] sel_seen;
  wire [CW-1:0] sel_vref;
  wire sel_failed;
  wire [NUM_LANES-1:0] lane_failed;
  wire [NUM_RANKS*CW-1:0] restore_vref;
  wire eval_busy;

  wire running = (state_reg == STATE_RUN);
  wire op_play = running & (op == `FMP_UOP_PLAY);
  wire capture_compare = op_play & (op_mode == `FMP_UMODE_COMPARE);
  wire capture_mode_reg = op_play & (op_mode == `FMP_UMODE_MODE_REG);
  wire lane_issue = running & (phase_reg == PHASE_0) & todo_any &
      ((op == `FMP_UOP_BEAT) | (op == `FMP_UOP_WRITE) | (op == `FMP_UOP_STORE));
  reg clear_edges;
  reg fold;
  reg clear_best;
  reg pick_start;

  fmp_train_eval #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ch_en(cfg_ch_en),
      .taking(taking_reg),
      .abort_all(aborted_reg),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_center(ret_center),
      .ret_expected(ret_expected),
      .capture_compare(capture_compare),
      .capture_mode_reg(capture_mode_reg),
      .point_code(code_reg),
      .vref_value(vref_reg),
      .clear_edges(clear_edges),
      .fold(fold),
      .fold_lane(op_mode == `FMP_UMODE_LANE),
      .clear_best(clear_best),
      .pick_start(pick_start),
      .pick_mode(op_mode),
      .pick_done(pick_done),
      .sel_valid(lane_issue),
      .sel_lane(todo_lane),
      .sel_left(sel_left),
      .sel_right(sel_right),
      .sel_seen(sel_seen),
      .sel_vref(sel_vref),
      .sel_failed(sel_failed),
      .lane_failed(lane_failed),
      .restore_vref(restore_vref),
      .busy(eval_busy)
  );

  // saved words, two per lane: the swept RD or WR word and the BYTE word
  wire saved_write = running & (op == `FMP_UOP_SAVE) & (phase_reg == PHASE_1) & train_rd_done;
  wire [SAVED_ADDR_W-1:0] saved_write_addr = {
    rd_lane_reg[LANE_BITS-1:0], op_group == `FMP_GROUP_BYTE
  };
  wire [SAVED_ADDR_W-1:0] saved_read_addr = {
    todo_lane[LANE_BITS-1:0], (op == `FMP_UOP_STORE) | (op_group == `FMP_GROUP_BYTE)
  };
  wire [`FMP_GROUP_W-1:0] saved_word;

  fmp_ram_sp #(
      .DEPTH (NUM_LANES * 2),
      .WIDTH (`FMP_GROUP_W),
      .ADDR_W(SAVED_ADDR_W)
  ) u_saved (
      .clk(clk),
      .enable(saved_write | lane_issue),
      .write_enable(saved_write),
      .addr(saved_write ? saved_write_addr : saved_read_addr),
      .write_data(train_rd_data),
      .read_data(saved_word)
  );

  // word of stage 1: the saved word with the masked codes replaced
  reg [`FMP_GROUP_W-1:0] built_word;
  reg [CW-1:0] left_code;
  reg [CW-1:0] right_code;
  reg [CW-1:0] value;
  integer k;
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      left_code  = sel_left[k*CW+:CW];
      right_code = sel_right[k*CW+:CW];
      case (s1_src_reg)
        `FMP_USRC_POINT: value = code_reg;
        `FMP_USRC_VREF: value = vref_reg;
        `FMP_USRC_CENTER:
        value = {1'b0, left_code[CW-1:1]} + {1'b0, right_code[CW-1:1]} +
            {{(CW - 1) {1'b0}}, left_code[0] & right_code[0]};
        default: value = sel_vref;
      endcase
      built_word[k*CW+:CW] = s1_mask_reg[k] ? value : saved_word[k*CW+:CW];
    end
  end

  wire use_saved = lost_reg | (s1_restore_reg & sel_failed);
  wire [`FMP_GROUP_W-1:0] s1_word = use_saved ? saved_word : built_word;

  // per-rank values of the rank in play and of the selected lane's rank
  wire [NUM_RANKS-1:0] rank_onehot;
  wire [CW-1:0] rank_restore_vref;
  wire [CW-1:0] lane_restore_vref;
  wire lane_vref_failed;
  generate
    if (NUM_RANKS > 1) begin : g_ranks
      assign rank_onehot = rank_reg ? 2'b10 : 2'b01;
      assign rank_restore_vref = rank_reg ? restore_vref[2*CW-1:CW] : restore_vref[CW-1:0];
      assign lane_restore_vref = s1_lane_reg[1] ? restore_vref[2*CW-1:CW] : restore_vref[CW-1:0];
      assign lane_vref_failed = s1_lane_reg[1] ? vref_fail_reg[1] : vref_fail_reg[0];
    end else begin : g_one_rank
      assign rank_onehot = 1'b1;
      assign rank_restore_vref = restore_vref[CW-1:0];
      assign lane_restore_vref = restore_vref[CW-1:0];
      assign lane_vref_failed = vref_fail_reg[0];
    end
  endgenerate

  // result words of the selected lane
  reg [`FMP_GROUP_W-1:0] result_left;
  reg [`FMP_GROUP_W-1:0] result_right;
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      result_left[k*CW+:CW]  = (sel_seen[k] & ~aborted_reg) ? sel_left[k*CW+:CW] : {CW{1'b0}};
      result_right[k*CW+:CW] = (sel_seen[k] & ~aborted_reg) ? sel_right[k*CW+:CW] : {CW{1'b0}};
    end
  end

  reg [CW-1:0] result_vref;
  always @(*) begin
    case (op_mode)
      `FMP_UMODE_LANE: result_vref = sel_failed ? saved_word[`FMP_BYTE_RD_VREF*CW+:CW] : sel_vref;
      `FMP_UMODE_RANK: result_vref = lane_restore_vref;
      default: result_vref = {CW{1'b0}};
    endcase
  end

  wire result_failed = sel_failed | lane_vref_failed;
  wire [`FMP_GROUP_W-1:0] result_info = {
    {(`FMP_GROUP_W - `FMP_RESULT_FAIL - 1) {1'b0}},
    result_failed,
    {(`FMP_RESULT_FAIL - `FMP_RESULT_PROG_LSB - `FMP_TRAIN_PROG_W) {1'b0}},
    program_reg,
    result_vref
  };

  wire store_write = running & (op == `FMP_UOP_STORE) & (phase_reg != PHASE_0);
  wire [1:0] store_word = phase_reg - 1'b1;
  wire [`FMP_GROUP_W-1:0] store_data = (phase_reg == PHASE_1) ? result_left :
      (phase_reg == PHASE_2) ? result_right : result_info;

  fmp_train_results #(
      .NUM_FSP  (NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(store_write),
      .wr_fsp(fsp_reg),
      .wr_lane(s1_lane_reg),
      .wr_word(store_word),
      .wr_data(store_data),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_done(ind_train_done),
      .ind_rdata(ind_train_rdata),
      .read_wanted(results_wanted),
      .busy(results_busy)
  );

  // interruptions: a lost window goes to the tail, a frequency change to the restore
  wire in_handshake = (op == `FMP_UOP_PLAY) & (phase_reg != PHASE_0);
  wire lost_now = op_windowed & ~train_go & ~lost_reg;
  wire abort_now = op_abortable & init_start;
  wire cost_over = ~init_window & (cost > {{(`FMP_COST_W - `FMP_BUDGET_W) {1'b0}}, win_budget});
  wire refuse_now = slot_zero | cost_over;
  wire divert = running & ~in_handshake & (lost_now | abort_now);

  reg [`FMP_OPERAND_W-1:0] operand;
  always @(*) begin
    case (op_operand)
      `FMP_UOPND_VREF: operand = {{(`FMP_OPERAND_W - CW) {1'b0}}, vref_reg};
      `FMP_UOPND_RESTORE: operand = {{(`FMP_OPERAND_W - CW) {1'b0}}, rank_restore_vref};
      default: operand = {`FMP_OPERAND_W{1'b0}};
    endcase
  end

  wire [CW-1:0] rank1_restore_vref;
  generate
    if (NUM_RANKS > 1) begin : g_rank1_vref
      assign rank1_restore_vref = restore_vref[2*CW-1:CW];
    end else begin : g_rank0_vref
      assign rank1_restore_vref = restore_vref[CW-1:0];
    end
  endgenerate

  wire [`FMP_OPERAND_W-1:0] operand_next_rank = (op_operand == `FMP_UOPND_RESTORE) ?
      {{(`FMP_OPERAND_W - CW) {1'b0}}, rank1_restore_vref} : operand;

  // next state
  reg enter;
  always @(*) begin
    state_next = state_reg;
    busy_next = busy_reg;
    req_next = req_reg;
    end_next = 1'b0;
    pc_next = pc_reg;
    phase_next = phase_reg;
    todo_next = todo_reg;
    rank_next = rank_reg;
    code_next = code_reg;
    vref_next = vref_reg;
    delay_left_next = delay_left_reg;
    vref_left_next = vref_left_reg;
    aborted_next = aborted_reg;
    lost_next = lost_reg;
    refused_next = refused_reg;
    dram_known_next = dram_known_reg;
    vref_fail_next = vref_fail_reg;
    seq_valid_next = seq_valid_reg;
    seq_rank_next = seq_rank_reg;
    seq_slot_next = seq_slot_reg;
    seq_operand_next = seq_operand_reg;
    rd_valid_next = rd_valid_reg;
    rd_lane_next = rd_lane_reg;
    wr_valid_next = wr_valid_reg;
    err_next = 1'b0;
    err_lanes_next = {NUM_LANES{1'b0}};
    enter = 1'b0;
    clear_edges = 1'b0;
    fold = 1'b0;
    clear_best = 1'b0;
    pick_start = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        if (train_start) begin
          state_next = STATE_PREP;
          busy_next  = 1'b1;
        end
      end

      STATE_PREP: begin
        if (taking_reg == {NUM_LANES{1'b0}}) begin
          state_next = STATE_IDLE;
          busy_next  = 1'b0;
        end else if (!prog_valid || slot_zero) begin
          state_next = STATE_IDLE;
          busy_next = 1'b0;
          err_next = 1'b1;
          err_lanes_next = taking_reg;
        end else begin
          state_next = STATE_RUN;
          pc_next = prog_entry;
          enter = 1'b1;
          aborted_next = 1'b0;
          lost_next = 1'b0;
          refused_next = 1'b0;
          dram_known_next = 1'b0;
          vref_fail_next = {NUM_RANKS{1'b0}};
        end
      end

      default: begin
        if (divert) begin
          enter = 1'b1;
          aborted_next = 1'b1;
          if (lost_now) begin
            lost_next = 1'b1;
            pc_next   = prog_tail;
          end else begin
            pc_next = prog_restore;
          end
        end else begin
          case (op)
            `FMP_UOP_SAVE: begin
              if (phase_reg == PHASE_0) begin
                rd_valid_next = 1'b1;
                rd_lane_next = todo_lane;
                phase_next = PHASE_1;
              end else if (train_rd_done) begin
                rd_valid_next = 1'b0;
                todo_next = todo_reg & ~todo_first;
                phase_next = PHASE_0;
                if (todo_last) begin
                  pc_next = pc_reg + 1'b1;
                  enter   = 1'b1;
                end
              end
            end

            `FMP_UOP_FIT: begin
              // the window is asked for once the saved words and the cost are ready, and
              // the fit is decided in its first cycle
              if (cost_done) begin
                req_next = 1'b1;
              end
              if (req_reg && train_go) begin
                enter = 1'b1;
                if (refuse_now) begin
                  refused_next = 1'b1;
                  pc_next = refuse_entry;
                end else begin
                  pc_next = pc_reg + 1'b1;
                end
              end
            end

            `FMP_UOP_VSTART: begin
              vref_next = (op_mode == `FMP_UMODE_SWEEP) ? vref_cfg_reg[7:0] : {CW{1'b0}};
              vref_left_next = vref_points - 1'b1;
              clear_best = 1'b1;
              pc_next = pc_reg + 1'b1;
              enter = 1'b1;
            end

            `FMP_UOP_DSTART: begin
              code_next = range_reg[7:0];
              delay_left_next = delay_points - 1'b1;
              clear_edges = 1'b1;
              pc_next = pc_reg + 1'b1;
              enter = 1'b1;
            end

            `FMP_UOP_BEAT: begin
              if (todo_any) begin
                todo_next = todo_reg & ~todo_first;
                if (todo_last) begin
                  pc_next = pc_reg + 1'b1;
                  enter   = 1'b1;
                end
              end else begin
                pc_next = pc_reg + 1'b1;
                enter   = 1'b1;
              end
            end

            `FMP_UOP_PLAY: begin
              case (phase_reg)
                PHASE_0: begin
                  if ((op_operand == `FMP_UOPND_RESTORE) && !dram_known_reg) begin
                    pc_next = pc_reg + 1'b1;
                    enter   = 1'b1;
                  end else if (!s1_valid_reg) begin
                    // the last beat of the point leaves in this cycle, so the sequence
                    // starts only after the PHY has it
                    seq_valid_next = 1'b1;
                    seq_rank_next = rank_reg;
                    seq_slot_next = op_slot;
                    seq_operand_next = operand;
                    phase_next = PHASE_1;
                  end
                end
                PHASE_1: begin
                  if (seq_req_ready) begin
                    seq_valid_next = 1'b0;
                    phase_next = PHASE_2;
                  end else if (seq_refused || (!seq_shown_reg && !train_go)) begin
                    // a request not yet shown when the window is lost is withdrawn
                    seq_valid_next = 1'b0;
                    phase_next = PHASE_3;
                  end
                end
                PHASE_2: begin
                  if (seq_done) begin
                    phase_next = seq_ok ? PHASE_0 : PHASE_3;
                    if (seq_ok) begin
                      if ((NUM_RANKS > 1) && !rank_reg && !lost_now && !abort_now) begin
                        rank_next = 1'b1;
                        seq_valid_next = 1'b1;
                        seq_rank_next = 1'b1;
                        seq_operand_next = operand_next_rank;
                        phase_next = PHASE_1;
                      end else if ((NUM_RANKS > 1) && !rank_reg) begin
                        rank_next = 1'b1;
                      end else begin
                        pc_next = pc_reg + 1'b1;
                        enter   = 1'b1;
                        if (op_mode == `FMP_UMODE_MODE_REG) begin
                          dram_known_next = 1'b1;
                        end
                      end
                    end
                  end
                end
                default: begin
                  // failed or refused
                  if (op_restore) begin
                    vref_fail_next = vref_fail_reg | rank_onehot;
                    if ((NUM_RANKS > 1) && !rank_reg) begin
                      rank_next  = 1'b1;
                      phase_next = PHASE_0;
                    end else begin
                      pc_next = pc_reg + 1'b1;
                      enter   = 1'b1;
                    end
                  end else begin
                    enter = 1'b1;
                    aborted_next = 1'b1;
                    if (lost_now) begin
                      lost_next = 1'b1;
                      pc_next   = prog_tail;
                    end else begin
                      pc_next = prog_restore;
                    end
                  end
                end
              endcase
            end

            `FMP_UOP_FOLD: begin
              fold = 1'b1;
              code_next = code_reg + range_reg[23:16];
              enter = 1'b1;
              if (delay_left_reg != 9'd0) begin
                delay_left_next = delay_left_reg - 1'b1;
                pc_next = op_target;
              end else begin
                pc_next = pc_reg + 1'b1;
              end
            end

            `FMP_UOP_PICK: begin
              if (phase_reg == PHASE_0) begin
                pick_start = 1'b1;
                phase_next = PHASE_1;
              end else if (pick_done) begin
                vref_next = vref_reg + vref_cfg_reg[23:16];
                enter = 1'b1;
                if (vref_left_reg != 9'd0) begin
                  vref_left_next = vref_left_reg - 1'b1;
                  pc_next = op_target;
                end else begin
                  pc_next = pc_reg + 1'b1;
                end
              end
            end

            `FMP_UOP_ENDWIN: begin
              // the window is released only once the last restore beat has left with train_go
              if (!s1_valid_reg) begin
                end_next = 1'b1;
                req_next = 1'b0;
                pc_next = pc_reg + 1'b1;
                enter = 1'b1;
              end
            end

            `FMP_UOP_WRITE: begin
              case (phase_reg)
                PHASE_0: begin
                  todo_next  = todo_reg & ~todo_first;
                  phase_next = PHASE_1;
                end
                PHASE_1: begin
                  wr_valid_next = 1'b1;
                  phase_next = PHASE_2;
                end
                default: begin
                  if (train_wr_ready) begin
                    wr_valid_next = 1'b0;
                    phase_next = PHASE_0;
                    if (!todo_any) begin
                      pc_next = pc_reg + 1'b1;
                      enter   = 1'b1;
                    end
                  end
                end
              endcase
            end

            `FMP_UOP_STORE: begin
              if (phase_reg == PHASE_0) begin
                todo_next  = todo_reg & ~todo_first;
                phase_next = PHASE_1;
              end else begin
                phase_next = phase_reg + 1'b1;
                if ((phase_reg == PHASE_3) && !todo_any) begin
                  pc_next = pc_reg + 1'b1;
                  enter   = 1'b1;
                end
              end
            end

            default: begin
              // done: report failed lanes and release
              state_next = STATE_IDLE;
              busy_next = 1'b0;
              err_lanes_next = taking_reg & ((refused_reg ? {NUM_LANES{1'b1}} : lane_failed) |
                  rank_lanes_failed);
              err_next = |err_lanes_next;
            end
          endcase
        end
      end
    endcase

    if (enter) begin
      phase_next = PHASE_0;
      todo_next  = taking_reg;
      rank_next  = 1'b0;
    end

    // a sequence that follows in the next instruction is requested at once, except the
    // restore's VREF_WRITE when slot 8 never returned the DRAM VREF
    if (enter && ahead_play && !lane_issue && (pc_next == pc_ahead) && (state_next == STATE_RUN) &&
        !((ahead_operand == `FMP_UOPND_RESTORE) && !dram_known_next)) begin
      seq_valid_next = 1'b1;
      seq_rank_next = 1'b0;
      seq_slot_next = ahead_slot;
      phase_next = PHASE_1;
      case (ahead_operand)
        `FMP_UOPND_VREF: seq_operand_next = {{(`FMP_OPERAND_W - CW) {1'b0}}, vref_next};
        `FMP_UOPND_RESTORE:
        seq_operand_next = {{(`FMP_OPERAND_W - CW) {1'b0}}, restore_vref[CW-1:0]};
        default: seq_operand_next = {`FMP_OPERAND_W{1'b0}};
      endcase
    end
  end

  // lanes of a rank whose restore VREF_WRITE failed
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_rank_failed
      assign rank_lanes_failed[lane_index] = vref_fail_reg[((lane_index>>1)%NUM_RANKS)];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      busy_reg <= 1'b0;
      req_reg <= 1'b0;
      end_reg <= 1'b0;
      pc_reg <= {AW{1'b0}};
      phase_reg <= PHASE_0;
      aborted_reg <= 1'b0;
      lost_reg <= 1'b0;
      refused_reg <= 1'b0;
      dram_known_reg <= 1'b0;
      vref_fail_reg <= {NUM_RANKS{1'b0}};
      seq_valid_reg <= 1'b0;
      seq_shown_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
      wr_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      err_reg <= 1'b0;
      err_lanes_reg <= {NUM_LANES{1'b0}};
    end else begin
      state_reg <= state_next;
      busy_reg <= busy_next;
      req_reg <= req_next;
      end_reg <= end_next;
      pc_reg <= pc_next;
      phase_reg <= phase_next;
      aborted_reg <= aborted_next;
      lost_reg <= lost_next;
      refused_reg <= refused_next;
      dram_known_reg <= dram_known_next;
      vref_fail_reg <= vref_fail_next;
      seq_valid_reg <= seq_valid_next;
      seq_shown_reg <= seq_req_valid & ~seq_req_ready & ~seq_refused;
      rd_valid_reg <= rd_valid_next;
      wr_valid_reg <= wr_valid_next;
      s1_valid_reg <= lane_issue & ~divert;
      beat_valid_reg <= s1_valid_reg & (s1_use_reg == USE_BEAT);
      err_reg <= err_next;
      err_lanes_reg <= err_lanes_next;
    end
  end

  always @(posedge clk) begin
    todo_reg <= todo_next;
    rank_reg <= rank_next;
    code_reg <= code_next;
    vref_reg <= vref_next;
    delay_left_reg <= delay_left_next;
    vref_left_reg <= vref_left_next;
    seq_rank_reg <= seq_rank_next;
    seq_slot_reg <= seq_slot_next;
    seq_operand_reg <= seq_operand_next;
    rd_lane_reg <= rd_lane_next;
  end

  // program taken at start
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && train_start) begin
      program_reg <= cfg_train_program;
      taking_reg <= lane_present;
      lane_count_reg <= present_count;
      range_reg <= cfg_train_range;
      vref_cfg_reg <= cfg_train_vref;
      fsp_reg <= cur_fsp;
    end
  end

  // lane pipeline
  always @(posedge clk) begin
    if (lane_issue) begin
      s1_lane_reg <= todo_lane;
      s1_group_reg <= op_group;
      s1_mask_reg <= op_mask;
      s1_src_reg <= op_src;
      s1_restore_reg <= op_restore;
      s1_use_reg <= (op == `FMP_UOP_BEAT) ? USE_BEAT : (op == `FMP_UOP_WRITE) ? USE_WRITE :
          USE_STORE;
    end
    if (s1_valid_reg && s1_use_reg == USE_BEAT) begin
      beat_lane_reg  <= s1_lane_reg;
      beat_group_reg <= s1_group_reg;
      beat_data_reg  <= s1_word;
    end
    if (s1_valid_reg && s1_use_reg == USE_WRITE) begin
      wr_lane_reg  <= s1_lane_reg;
      wr_group_reg <= s1_group_reg;
      wr_data_reg  <= s1_word;
      wr_dirty_reg <= lost_reg;
    end
  end

  // ports
  assign train_req = req_reg;
  assign train_end = end_reg;
  assign train_busy = busy_reg;
  assign train_drain_busy = s1_valid_reg | beat_valid_reg | wr_valid_reg | seq_valid_reg |
      rd_valid_reg | end_reg | err_reg | eval_busy | results_busy | results_wanted;
  assign train_wake = train_start | results_wanted;

  // a request first shows with train_go and is then held until its answer
  assign seq_req_valid = seq_valid_reg & (train_go | seq_shown_reg);
  assign seq_req_slot = seq_slot_reg;
  assign seq_req_rank = seq_rank_reg;
  assign seq_req_operand = seq_operand_reg;

  assign train_rd_valid = rd_valid_reg;
  assign train_rd_lane = rd_lane_reg;
  assign train_rd_group = op_group;

  assign train_beat_valid = beat_valid_reg & train_go;
  assign train_beat_lane = beat_lane_reg;
  assign train_beat_group = beat_group_reg;
  assign train_beat_data = beat_data_reg;

  assign train_wr_valid = wr_valid_reg;
  assign train_wr_fsp = fsp_reg;
  assign train_wr_lane = wr_lane_reg;
  assign train_wr_group = wr_group_reg;
  assign train_wr_data = wr_data_reg;
  assign train_wr_dirty = wr_dirty_reg;

  assign err_train = err_reg;
  assign train_err_set = {{(`FMP_MAX_LANES - NUM_LANES) {1'b0}}, err_lanes_reg};

endmodule
