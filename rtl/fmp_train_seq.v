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
    input wire train_relative,
    input wire [7:0] cfg_ca_span,
    input wire [3:0] cfg_ca_step,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire init_window,
    input wire init_start,

    // window
    output wire train_req,
    input wire train_go,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire train_end,
    output wire train_busy,
    output wire train_clean,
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

  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;

  // program taken at start
  reg [`FMP_TRAIN_PROG_W-1:0] program_reg;
  reg [NUM_LANES-1:0] taking_reg;
  reg [23:0] range_reg;
  reg [23:0] vref_cfg_reg;
  reg [`FMP_FSP_W-1:0] fsp_reg;
  reg [4:0] lane_count_reg;
  reg relative_reg;
  reg [7:0] ca_span_reg;
  reg [3:0] ca_step_reg;

  // taking lanes: selected, present and on an enabled channel
  wire [NUM_LANES-1:0] lane_present;
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_taking
      assign lane_present[lane_index] = cfg_train_lanes[lane_index] &
          cfg_ch_en[lane_index/LANES_PER_CH];
    end
  endgenerate

  // the CA program takes a channel with any lane selected, named by its rank 0 byte 0 lane
  wire start_ca = (cfg_train_program == `FMP_TRAIN_CA);
  wire [NUM_LANES-1:0] channel_present;
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_channel
      if (lane_index % LANES_PER_CH == 0) begin : g_first
        assign channel_present[lane_index] = |lane_present[lane_index+:LANES_PER_CH];
      end else begin : g_other
        assign channel_present[lane_index] = 1'b0;
      end
    end
  endgenerate

  wire [NUM_LANES-1:0] start_taking = start_ca ? channel_present : lane_present;

  integer lane;
  reg [4:0] present_count;
  always @(*) begin
    present_count = 5'd0;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      present_count = present_count + {4'd0, start_taking[lane]};
    end
  end

  wire busy;
  wire idle = ~busy;

  // a set point change before the window leaves the saved words stale, so the program is refused
  reg  fsp_moved_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fsp_moved_reg <= 1'b0;
    end else if (idle) begin
      fsp_moved_reg <= 1'b0;
    end else if (cur_fsp != fsp_reg) begin
      fsp_moved_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (idle && train_start) begin
      program_reg <= cfg_train_program;
      taking_reg <= start_taking;
      lane_count_reg <= present_count;
      relative_reg <= train_relative & start_ca;
      ca_span_reg <= cfg_ca_span;
      ca_step_reg <= cfg_ca_step;
      range_reg <= cfg_train_range;
      vref_cfg_reg <= cfg_train_vref;
      fsp_reg <= cur_fsp;
    end
  end

  // microcode
  wire [`FMP_UC_ADDR_W-1:0] pc;
  wire [`FMP_UC_ADDR_W-1:0] pc_ahead;
  wire [`FMP_UC_W-1:0] instr;
  wire [`FMP_UC_W-1:0] instr_ahead;
  wire prog_valid;
  wire [`FMP_UC_ADDR_W-1:0] prog_entry;
  wire [`FMP_UC_ADDR_W-1:0] prog_restore;
  wire [`FMP_UC_ADDR_W-1:0] prog_tail;
  wire [`FMP_SLOT_W-1:0] prog_slot;
  wire prog_two_d;
  wire prog_vref_beat;
  wire prog_vref_dram;
  wire prog_restore_two;
  wire prog_ca;
  wire [`FMP_UC_ADDR_W-1:0] refuse_entry;

  fmp_train_ucode u_ucode (
      .addr(pc),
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
      .prog_ca(prog_ca),
      .refuse_entry(refuse_entry)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // the remaining fields are decoded by the sequencer
  wire [`FMP_UC_W-1:0] instr_fields = instr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] op = instr_fields[`FMP_UC_OP_LSB+:`FMP_UC_OP_W];
  wire [`FMP_GROUP_SEL_W-1:0] op_group = instr_fields[`FMP_UC_GROUP_LSB+:`FMP_GROUP_SEL_W];
  wire [`FMP_CODES_PER_GROUP-1:0] op_mask = instr_fields[`FMP_UC_MASK_LSB+:`FMP_CODES_PER_GROUP];
  wire [1:0] op_src = instr_fields[`FMP_UC_SRC_LSB+:`FMP_UC_SRC_W];
  wire [1:0] op_mode = instr_fields[`FMP_UC_MODE_LSB+:`FMP_UC_MODE_W];
  wire [1:0] op_operand = instr_fields[`FMP_UC_OPND_LSB+:`FMP_UC_OPND_W];
  wire op_restore = instr_fields[`FMP_UC_RESTORE];

  // cost of the program
  wire slot_zero;
  wire cost_start;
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
      .ca(prog_ca),
      .relative(relative_reg),
      .ca_span(ca_span_reg),
      .ca_step(ca_step_reg),
      .cfg_slot_len(cfg_slot_len),
      .slot_zero(slot_zero),
      .done(cost_done),
      .delay_points(delay_points),
      .vref_points(vref_points),
      .cost(cost)
  );

  // a beat taken by the code stream is on the bus in the next cycle, where a lost window can
  // still drop it
  wire beat_valid;
  reg  beat_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_out_reg <= 1'b0;
    end else begin
      beat_out_reg <= train_beat_valid;
    end
  end

  // sequencer
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  wire refuse_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seq_pending;
  wire running;
  wire rd_valid;
  wire [`FMP_LANE_W-1:0] rd_lane;
  wire saved_write;
  wire wr_valid;
  wire lane_issue;
  wire [`FMP_LANE_W-1:0] issue_lane;
  wire divert;
  wire s1_valid;
  wire store_write;
  wire [1:0] store_word;
  wire [`FMP_CODE_W-1:0] point_code;
  wire [8:0] point_offset;
  wire ca_unknown;
  wire clean;
  wire [`FMP_CODE_W-1:0] vref_value;
  wire clear_edges;
  wire fold;
  wire clear_best;
  wire pick_start;
  wire pick_done;
  wire [NUM_LANES-1:0] lane_failed;
  wire [NUM_RANKS*`FMP_CODE_W-1:0] restore_vref;
  wire aborted;
  wire lost;
  wire [NUM_RANKS-1:0] vref_unknown;
  wire [NUM_RANKS-1:0] vref_saved;
  wire [NUM_RANKS*`FMP_CODE_W-1:0] dram_vref;
  wire [NUM_LANES-1:0] err_lanes;

  fmp_train_ctrl #(
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .train_start(train_start),
      .taking(taking_reg),
      .delay_start(range_reg[7:0]),
      .delay_step(range_reg[23:16]),
      .vref_start(vref_cfg_reg[7:0]),
      .vref_step(vref_cfg_reg[23:16]),
      .offset_start(-{1'b0, ca_span_reg}),
      .offset_step((ca_step_reg == 4'd0) ? 4'd1 : ca_step_reg),
      .init_window(init_window),
      .init_start(init_start),
      .pc(pc),
      .pc_ahead(pc_ahead),
      .instr(instr),
      .instr_ahead(instr_ahead),
      .prog_valid(prog_valid),
      .prog_vref_dram(prog_vref_dram),
      .prog_ca(prog_ca),
      .prog_entry(prog_entry),
      .prog_restore(prog_restore),
      .prog_tail(prog_tail),
      .refuse_entry(refuse_entry),
      .slot_zero(slot_zero),
      .fsp_moved(fsp_moved_reg | (cur_fsp != fsp_reg)),
      .cost_start(cost_start),
      .cost_done(cost_done),
      .cost(cost),
      .delay_points(delay_points),
      .vref_points(vref_points),
      .refuse_now(refuse_now),
      .train_req(train_req),
      .train_go(train_go),
      .win_budget(win_budget),
      .train_end(train_end),
      .train_busy(busy),
      .train_clean(clean),
      .running(running),
      .seq_req_valid(seq_req_valid),
      .seq_pending(seq_pending),
      .seq_slot(seq_req_slot),
      .seq_rank(seq_req_rank),
      .seq_operand(seq_req_operand),
      .seq_req_ready(seq_req_ready),
      .seq_done(seq_done),
      .seq_ok(seq_ok),
      .seq_refused(seq_refused),
      .rd_valid(rd_valid),
      .rd_lane(rd_lane),
      .train_rd_done(train_rd_done),
      .saved_write(saved_write),
      .wr_valid(wr_valid),
      .train_wr_ready(train_wr_ready),
      .lane_issue(lane_issue),
      .issue_lane(issue_lane),
      .divert(divert),
      .s1_valid(s1_valid),
      .beat_pending(beat_valid | beat_out_reg),
      .store_write(store_write),
      .store_word(store_word),
      .point_code(point_code),
      .point_offset(point_offset),
      .vref_value(vref_value),
      .clear_edges(clear_edges),
      .fold(fold),
      .clear_best(clear_best),
      .pick_start(pick_start),
      .pick_done(pick_done),
      .lane_failed(lane_failed),
      .restore_vref(restore_vref),
      .aborted(aborted),
      .lost(lost),
      .vref_unknown(vref_unknown),
      .vref_saved(vref_saved),
      .ca_unknown(ca_unknown),
      .err_train(err_train),
      .err_lanes(err_lanes)
  );

  // evaluation datapath
  wire op_play = running & (op == `FMP_UOP_PLAY);
  wire capture_compare = op_play & (op_mode == `FMP_UMODE_COMPARE);
  wire capture_mode_reg = op_play & (op_mode == `FMP_UMODE_MODE_REG);
  wire [`FMP_GROUP_W-1:0] sel_left;
  wire [`FMP_GROUP_W-1:0] sel_right;
  wire [`FMP_CODES_PER_GROUP-1:0] sel_seen;
  wire [`FMP_CODE_W-1:0] sel_vref;
  wire sel_failed;
  wire eval_busy;

  fmp_train_eval #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ch_en(cfg_ch_en),
      .taking(taking_reg),
      .abort_all(aborted),
      .ca(prog_ca),
      .relative(relative_reg),
      .point_offset(point_offset),
      .saved_write(saved_write),
      .saved_lane(rd_lane),
      .saved_data(train_rd_data),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_center(ret_center),
      .ret_expected(ret_expected),
      .capture_compare(capture_compare),
      .capture_mode_reg(capture_mode_reg),
      .point_code(point_code),
      .vref_value(vref_value),
      .clear_edges(clear_edges),
      .fold(fold),
      .fold_lane(op_mode == `FMP_UMODE_LANE),
      .clear_best(clear_best),
      .pick_start(pick_start),
      .pick_mode(op_mode),
      .pick_done(pick_done),
      .sel_valid(lane_issue),
      .sel_lane(issue_lane),
      .sel_left(sel_left),
      .sel_right(sel_right),
      .sel_seen(sel_seen),
      .sel_vref(sel_vref),
      .sel_failed(sel_failed),
      .lane_failed(lane_failed),
      .restore_vref(restore_vref),
      .dram_vref(dram_vref),
      .busy(eval_busy)
  );

  // saved words and the words built from them
  wire result_valid;
  wire [`FMP_LANE_W-1:0] result_lane;
  wire [1:0] result_word;
  wire [`FMP_GROUP_W-1:0] result_data;

  fmp_train_word #(
      .NUM_RANKS(NUM_RANKS),
      .NUM_LANES(NUM_LANES)
  ) u_word (
      .clk(clk),
      .rst_n(rst_n),
      .op(op),
      .op_group(op_group),
      .op_mask(op_mask),
      .op_src(op_src),
      .op_mode(op_mode),
      .op_operand(op_operand),
      .op_restore(op_restore),
      .program_select(program_reg),
      .lost(lost),
      .aborted(aborted),
      .point_code(point_code),
      .point_offset(point_offset),
      .relative(relative_reg),
      .ca_unknown(ca_unknown),
      .vref_value(vref_value),
      .saved_write(saved_write),
      .saved_lane(rd_lane),
      .saved_data(train_rd_data),
      .lane_issue(lane_issue),
      .divert(divert),
      .issue_lane(issue_lane),
      .s1_valid(s1_valid),
      .sel_left(sel_left),
      .sel_right(sel_right),
      .sel_seen(sel_seen),
      .sel_vref(sel_vref),
      .sel_failed(sel_failed),
      .restore_vref(restore_vref),
      .dram_vref(dram_vref),
      .vref_unknown(vref_unknown),
      .vref_saved(vref_saved),
      .beat_valid(beat_valid),
      .beat_lane(train_beat_lane),
      .beat_group(train_beat_group),
      .beat_data(train_beat_data),
      .wr_lane(train_wr_lane),
      .wr_group(train_wr_group),
      .wr_data(train_wr_data),
      .wr_dirty(train_wr_dirty),
      .store_write(store_write),
      .store_word(store_word),
      .result_valid(result_valid),
      .result_lane(result_lane),
      .result_word(result_word),
      .result_data(result_data)
  );

  // results store
  wire results_wanted;
  wire results_busy;

  fmp_train_results #(
      .NUM_FSP  (NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(result_valid),
      .wr_fsp(fsp_reg),
      .wr_lane(result_lane),
      .wr_word(result_word),
      .wr_data(result_data),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_done(ind_train_done),
      .ind_rdata(ind_train_rdata),
      .read_wanted(results_wanted),
      .busy(results_busy)
  );

  // ports
  assign train_busy = busy;
  assign train_clean = clean;
  assign train_drain_busy = s1_valid | beat_valid | beat_out_reg | wr_valid | result_valid |
      seq_pending | rd_valid | train_end | err_train | eval_busy | results_busy | results_wanted;
  assign train_wake = train_start | results_wanted;

  assign train_rd_valid = rd_valid;
  assign train_rd_lane = rd_lane;
  assign train_rd_group = op_group;

  assign train_beat_valid = beat_valid & train_go;

  assign train_wr_valid = wr_valid;
  assign train_wr_fsp = fsp_reg;

  assign train_err_set = {{(`FMP_MAX_LANES - NUM_LANES) {1'b0}}, err_lanes};

endmodule
