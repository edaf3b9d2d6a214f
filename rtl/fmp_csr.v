`include "fmp_defs.vh"
`include "fmp_regs.vh"

module fmp_csr #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // apb3
    input wire s_apb_psel,
    // the capture cycle is the setup phase, so the access phase is implied
    /* verilator lint_off UNUSEDSIGNAL */
    input wire s_apb_penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_apb_pwrite,
    input wire [15:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,

    // commit point
    input  wire safe_point,
    output wire commit_done,
    output wire commit_waiting,
    input wire write_hold,

    // configuration
    output wire cfg_init_done,
    output wire cfg_rdc_en,
    output wire cfg_osc_en,
    output wire cfg_vref_en,
    output wire [`FMP_MAX_CHANNELS-1:0] cfg_ch_en,
    output wire [`FMP_FSP_W-1:0] cfg_boot_fsp,
    output wire cfg_phymstr_esc_en,
    output wire cfg_refresh_align_en,
    output wire cfg_ca_track_en,
    output wire [7:0] cfg_ca_drift,
    output wire [4:0] cfg_ca_max_exp,
    output wire [7:0] cfg_ca_span,
    output wire [3:0] cfg_ca_step,
    output wire [`FMP_BACKOFF_W-1:0] cfg_retrain_backoff,
    output wire [`FMP_STRIKE_W-1:0] cfg_retrain_strikes,
    output wire [`FMP_RETRAIN_AGE_W-1:0] cfg_retrain_age_max,
    output wire [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    output wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    output wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type,
    output wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    output wire [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    output wire [`FMP_TIMER_W-1:0] cfg_tphymstr_window,
    output wire [`FMP_TIMER_W-1:0] cfg_retry_gap,
    output wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_min,
    output wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_max,
    output wire [`FMP_TIMER_W-1:0] cfg_tlp_resp,
    output wire [`FMP_TIMER_W-1:0] cfg_lp_drain,
    output wire [`FMP_TIMER_W-1:0] cfg_tinit_start,
    output wire [`FMP_TIMER_W-1:0] cfg_tinit_complete,
    output wire [16*`FMP_TIMER_W-1:0] cfg_tlp_wakeup,
    output wire [`FMP_AGE_W-1:0] cfg_age_soft,
    output wire [`FMP_AGE_W-1:0] cfg_age_hard,
    output wire [`FMP_AGE_W-1:0] cfg_age_max,
    output wire [`FMP_AGE_W-1:0] cfg_meas_age_hard,
    output wire [`FMP_READ_LAT_W-1:0] cfg_read_latency,
    output wire [`FMP_READ_TOL_W-1:0] cfg_read_tolerance,
    output wire [7:0] cfg_rdc_threshold,
    output wire [7:0] cfg_rdc_quiet,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max,
    output wire [15:0] cfg_rdc_high_mark,
    output wire [`FMP_TIMER_W-1:0] cfg_osc_run,
    output wire [31:0] cfg_osc_scale,
    output wire [15:0] cfg_osc_coef,
    output wire [7:0] cfg_osc_hysteresis,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max,
    output wire [15:0] cfg_osc_rate_mark,
    output wire [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp,
    output wire [31:0] cfg_osc_lv_scale,
    output wire [15:0] cfg_osc_lv_coef,
    output wire [7:0] cfg_osc_lv_hysteresis,
    output wire [15:0] cfg_osc_lv_rate_mark,
    output wire osc_bank_change,
    output wire [`FMP_MAX_FSP-1:0] osc_bank_fsp,
    output wire [7:0] cfg_vref_threshold,
    output wire [7:0] cfg_vref_quiet,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max,
    output wire [15:0] cfg_vref_high_mark,
    output wire [23:0] cfg_train_range,
    output wire [23:0] cfg_train_vref,
    output wire [2:0] cfg_train_program,
    output wire [`FMP_MAX_LANES-1:0] cfg_train_lanes,
    output wire train_start,
    input wire train_start_held,
    output wire [`FMP_MAX_CHANNELS-1:0] retrain_req,
    output wire [`FMP_MAX_CHANNELS-1:0] retrain_arm,
    output wire fsp_switch_go,
    output wire [`FMP_FSP_W-1:0] fsp_switch_fsp,
    input wire fsp_switch_busy,
    output wire [2*`FMP_NUM_FREQ-1:0] cfg_freq_map,
    output wire [`FMP_NUM_FREQ-1:0] cfg_freq_valid,
    output wire [`FMP_CMD_W-1:0] cfg_refresh_match,
    output wire [`FMP_CMD_W-1:0] cfg_refresh_mask,
    output wire [`FMP_CMD_W-1:0] cfg_rank_mask,
    output wire [`FMP_CMD_W-1:0] cfg_rank0_sel,
    output wire [`FMP_CMD_W-1:0] cfg_rank1_sel,
    output wire [`FMP_CMD_W-1:0] cfg_operand_mask,
    output wire [5:0] cfg_operand_shift,
    output wire [`FMP_NUM_SLOTS*`FMP_CMDTAB_ADDR_W-1:0] cfg_slot_start,
    output wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,

    // indirect access
    output wire ind_valid,
    output wire ind_write,
    output wire [`FMP_IND_TARGET_W-1:0] ind_target,
    output wire [`FMP_IND_INDEX_W-1:0] ind_index,
    output wire [`FMP_IND_DATA_W-1:0] ind_wdata,
    output wire [`FMP_CODES_PER_GROUP-1:0] ind_mask,
    input wire ind_cmd_done,
    input wire [`FMP_IND_DATA_W-1:0] ind_cmd_rdata,
    input wire ind_code_done,
    input wire [`FMP_IND_DATA_W-1:0] ind_code_rdata,
    input wire ind_train_done,
    input wire [`FMP_IND_DATA_W-1:0] ind_train_rdata,

    // status
    input wire [`FMP_OWNER_W-1:0] owner,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire [`FMP_MAX_FSP-1:0] fsp_valid,
    input wire train_busy,
    input wire inj_busy,
    input wire [`FMP_INTERVAL_EXP_W-1:0] rdc_interval,
    input wire [`FMP_INTERVAL_EXP_W-1:0] osc_interval,
    input wire [`FMP_INTERVAL_EXP_W-1:0] vref_interval,
    input wire [`FMP_MAX_LANES-1:0] vref_hold,
    input wire [`FMP_MAX_LANES-1:0] lane_dirty,
    input wire [`FMP_MAX_LANES-1:0] lane_inflight,
    input wire [`FMP_MAX_CHANNELS-1:0] ca_dirty,
    input wire [`FMP_MAX_CHANNELS-1:0] ca_inflight,
    input wire retrain_active,
    input wire retrain_fw_held,
    input wire retrain_busy,
    input wire retrain_nofit,
    input wire [`FMP_MAX_CHANNELS-1:0] retrain_due,
    input wire [`FMP_MAX_CHANNELS-1:0] retrain_disarmed,
    input wire [`FMP_MAX_CHANNELS*`FMP_STRIKE_W-1:0] retrain_strikes,
    input wire [`FMP_AGE_W-1:0] worst_latency,
    output wire worst_latency_clear,

    // counters
    input wire win_event,
    input wire lowpower_active,
    input wire rdc_clk_en,
    input wire osc_clk_en,
    input wire seq_clk_en,
    input wire vref_clk_en,

    // errors
    input wire [`FMP_ERR_W-1:0] err_set,
    input wire sat_valid,
    input wire [`FMP_LANE_W-1:0] sat_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] sat_group,
    input wire [`FMP_CODES_PER_GROUP-1:0] sat_codes,
    input wire [`FMP_MAX_LANES-1:0] train_err_set
);

  localparam IND_WORDS = `FMP_REG_IND_DATA_COUNT;

  // transfer capture
  reg taken_reg;
  reg answer_reg;
  reg misaligned_reg;
  reg write_reg;
  reg start_write_reg;
  reg start_read_reg;
  reg switch_go_reg;
  reg [`FMP_FSP_SWITCH_FSP_W-1:0] switch_fsp_reg;
  reg [`FMP_MAX_CHANNELS-1:0] req_bits_reg;
  reg [`FMP_MAX_CHANNELS-1:0] arm_bits_reg;
  reg ind_valid_reg;
  reg ind_write_reg;
  reg ind_ready_reg;
  reg point_word_reg;

  wire [13:0] capture_addr = s_apb_paddr[15:2];
  wire [31:0] wdata = s_apb_pwdata;
  wire capture = s_apb_psel & ~taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      misaligned_reg <= 1'b0;
      write_reg <= 1'b0;
      start_write_reg <= 1'b0;
      start_read_reg <= 1'b0;
      switch_go_reg <= 1'b0;
      switch_fsp_reg <= {`FMP_FSP_SWITCH_FSP_W{1'b0}};
      req_bits_reg <= {`FMP_MAX_CHANNELS{1'b0}};
      arm_bits_reg <= {`FMP_MAX_CHANNELS{1'b0}};
      point_word_reg <= 1'b0;
    end else if (capture) begin
      misaligned_reg <= |s_apb_paddr[1:0];
      write_reg <= s_apb_pwrite;
      start_write_reg <= s_apb_pwdata[`FMP_IND_CTRL_WRITE_LSB];
      start_read_reg <= s_apb_pwdata[`FMP_IND_CTRL_READ_LSB];
      switch_go_reg <= s_apb_pwdata[`FMP_FSP_SWITCH_GO_LSB];
      switch_fsp_reg <= s_apb_pwdata[`FMP_FSP_SWITCH_FSP_LSB+:`FMP_FSP_SWITCH_FSP_W];
      req_bits_reg <= s_apb_pwdata[`FMP_RETRAIN_CTRL_REQ_LSB+:`FMP_RETRAIN_CTRL_REQ_W];
      arm_bits_reg <= s_apb_pwdata[`FMP_RETRAIN_CTRL_ARM_LSB+:`FMP_RETRAIN_CTRL_ARM_W];
      point_word_reg <= (capture_addr == `FMP_REG_CTRL_WORD) ||
          ((capture_addr >= `FMP_REG_SLOT_WORD) && (capture_addr <= `FMP_REG_SLOT_LAST_WORD));
    end
  end

  wire access_error;
  wire ind_start;
  wire ind_go = ind_start & ~access_error;
  wire ind_done;

  // Writes land in the first access cycle. A write of CTRL or a slot length
  // waits in its access phase while write_hold is high, because it would
  // change the work of a ctrlupd window already decided.
  wire write_held = answer_reg & write_reg & point_word_reg & write_hold;
  wire reg_write = answer_reg & write_reg & ~access_error & ~write_held;

  // local decode at capture
  localparam NUM_LOCAL = 13;
  localparam L_ID = 0;
  localparam L_BUILD = 1;
  localparam L_COMMIT = 2;
  localparam L_STATUS = 3;
  localparam L_WORST = 4;
  localparam L_LANE_STATE = 5;
  localparam L_IND_CTRL = 6;
  localparam L_FSP_SWITCH = 7;
  localparam L_VREF_STATUS = 8;
  localparam L_CA_STATE = 9;
  localparam L_RETRAIN_STATUS = 10;
  localparam L_STRIKE_COUNT = 11;
  localparam L_RETRAIN_CTRL = 12;

  wire [NUM_LOCAL-1:0] local_next = {
    capture_addr == `FMP_REG_RETRAIN_CTRL_WORD,
    capture_addr == `FMP_REG_STRIKE_COUNT_WORD,
    capture_addr == `FMP_REG_RETRAIN_STATUS_WORD,
    capture_addr == `FMP_REG_CA_STATE_WORD,
    capture_addr == `FMP_REG_VREF_STATUS_WORD,
    capture_addr == `FMP_REG_FSP_SWITCH_WORD,
    capture_addr == `FMP_REG_IND_CTRL_WORD,
    capture_addr == `FMP_REG_LANE_STATE_WORD,
    capture_addr == `FMP_REG_WORST_LATENCY_WORD,
    capture_addr == `FMP_REG_STATUS_WORD,
    capture_addr == `FMP_REG_COMMIT_WORD,
    capture_addr == `FMP_REG_BUILD_WORD,
    capture_addr == `FMP_REG_ID_WORD
  };
  wire ind_data_next = (capture_addr >= `FMP_REG_IND_DATA_WORD) &&
      (capture_addr <= `FMP_REG_IND_DATA_LAST_WORD);
  wire [13:0] ind_data_index = capture_addr - `FMP_REG_IND_DATA_WORD;

  reg [NUM_LOCAL-1:0] local_select_reg;
  reg [IND_WORDS-1:0] ind_data_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      local_select_reg <= {NUM_LOCAL{1'b0}};
      ind_data_select_reg <= {IND_WORDS{1'b0}};
    end else if (capture) begin
      local_select_reg <= local_next;
      ind_data_select_reg <= {{(IND_WORDS - 1) {1'b0}}, ind_data_next} << ind_data_index;
    end
  end

  wire id_hit = local_select_reg[L_ID];
  wire build_hit = local_select_reg[L_BUILD];
  wire commit_hit = local_select_reg[L_COMMIT];
  wire status_hit = local_select_reg[L_STATUS];
  wire worst_hit = local_select_reg[L_WORST];
  wire lane_state_hit = local_select_reg[L_LANE_STATE];
  wire ind_ctrl_hit = local_select_reg[L_IND_CTRL];
  wire fsp_switch_hit = local_select_reg[L_FSP_SWITCH];
  wire vref_status_hit = local_select_reg[L_VREF_STATUS];
  wire ca_state_hit = local_select_reg[L_CA_STATE];
  wire retrain_status_hit = local_select_reg[L_RETRAIN_STATUS];
  wire strike_count_hit = local_select_reg[L_STRIKE_COUNT];
  wire retrain_ctrl_hit = local_select_reg[L_RETRAIN_CTRL];
  wire ind_data_hit = |ind_data_select_reg;
  wire [IND_WORDS-1:0] ind_data_select = ind_data_select_reg;
  wire read_only_hit = id_hit | build_hit | status_hit | lane_state_hit | vref_status_hit |
      ca_state_hit | retrain_status_hit | strike_count_hit;

  // commit request
  reg commit_pending_reg;
  reg commit_done_reg;
  wire commit_load = commit_pending_reg & safe_point;
  wire commit_request = reg_write & commit_hit & wdata[`FMP_COMMIT_COMMIT_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pending_reg <= 1'b0;
    end else if (commit_request) begin
      commit_pending_reg <= 1'b1;
    end else if (commit_load) begin
      commit_pending_reg <= 1'b0;
    end
  end

  // first cycle with the committed values on the active outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_done_reg <= 1'b0;
    end else begin
      commit_done_reg <= commit_load;
    end
  end

  assign commit_done = commit_done_reg;
  assign commit_waiting = commit_pending_reg;

  // retrain requests and re-arms
  reg [`FMP_MAX_CHANNELS-1:0] retrain_req_reg;
  reg [`FMP_MAX_CHANNELS-1:0] retrain_arm_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retrain_req_reg <= {`FMP_MAX_CHANNELS{1'b0}};
      retrain_arm_reg <= {`FMP_MAX_CHANNELS{1'b0}};
    end else begin
      retrain_req_reg <= {`FMP_MAX_CHANNELS{reg_write & retrain_ctrl_hit}} & req_bits_reg;
      retrain_arm_reg <= {`FMP_MAX_CHANNELS{reg_write & retrain_ctrl_hit}} & arm_bits_reg;
    end
  end

  assign retrain_req = retrain_req_reg;
  assign retrain_arm = retrain_arm_reg;

  // worst latency clear, given in the cycle the write completes so that the record is zero in the
  // next cycle, as any other register written then
  assign worst_latency_clear = reg_write & worst_hit & wdata[`FMP_WORST_LATENCY_CLEAR_LSB];

  // indirect address and data
  wire ind_addr_hit;
  wire [31:0] ind_addr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits outside the fields are constant zero
  wire [31:0] ind_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_IND_ADDR_WORD),
      .RESETS(`FMP_IND_ADDR_RESET),
      .MASK  (`FMP_IND_ADDR_RW_MASK)
  ) u_ind_addr (
      .clk(clk),
      .rst_n(rst_n),
      .write(reg_write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(ind_addr_hit),
      .rd_data(ind_addr_data),
      .value(ind_addr)
  );

  // code write mask
  wire ind_mask_hit;
  wire [31:0] ind_mask_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits outside the field are constant zero
  wire [31:0] ind_mask_value;
  /* verilator lint_on UNUSEDSIGNAL */

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_IND_MASK_WORD),
      .RESETS(`FMP_IND_MASK_RESET),
      .MASK  (`FMP_IND_MASK_RW_MASK)
  ) u_ind_mask (
      .clk(clk),
      .rst_n(rst_n),
      .write(reg_write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(ind_mask_hit),
      .rd_data(ind_mask_data),
      .value(ind_mask_value)
  );

  assign ind_mask   = ind_mask_value[`FMP_IND_MASK_CODES_LSB+:`FMP_IND_MASK_CODES_W];

  assign ind_target = ind_addr[`FMP_IND_ADDR_TARGET_LSB+:`FMP_IND_ADDR_TARGET_W];
  assign ind_index  = ind_addr[`FMP_IND_ADDR_INDEX_LSB+:`FMP_IND_ADDR_INDEX_W];

  // indirect request checks
  wire ind_to_cmd = (ind_target == `FMP_IND_CMDTAB) | (ind_target == `FMP_IND_PATTERN);
  wire ind_to_code = (ind_target == `FMP_IND_CODE_PENDING) | (ind_target == `FMP_IND_CODE_ACTIVE);
  wire ind_to_train = ind_target == `FMP_IND_RESULTS;
  wire ind_start_write = start_write_reg;
  wire ind_start_read = start_read_reg;
  assign ind_start = write_reg & ind_ctrl_hit & (ind_start_write | ind_start_read);

  wire [`FMP_IND_INDEX_W-7:0] code_fsp = ind_index[`FMP_IND_INDEX_W-1:6];
  wire [3:0] code_lane = ind_index[5:2];
  wire [1:0] code_group = ind_index[1:0];
  // a CA word sits at group 3 of its channel's rank 0 byte 0 lane, and results have no group 3
  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam [3:0] CA_LANE_MASK = LANES_PER_CH[3:0] - 4'd1;
  wire ca_lane = (code_lane & CA_LANE_MASK) == 4'd0;
  wire code_group_bad = (code_group == `FMP_GROUP_CA) & (~ca_lane | ind_to_train);
  wire code_index_bad = (code_fsp >= NUM_FSP[`FMP_IND_INDEX_W-7:0]) |
      ({1'b0, code_lane} >= NUM_LANES[4:0]) | code_group_bad;

  reg ind_index_bad;

  always @(*) begin
    case (ind_target)
      `FMP_IND_CMDTAB: ind_index_bad = ind_index >= `FMP_CMDTAB_DEPTH;
      `FMP_IND_PATTERN: ind_index_bad = ind_index >= `FMP_PAT_DEPTH;
      `FMP_IND_CODE_PENDING, `FMP_IND_CODE_ACTIVE, `FMP_IND_RESULTS: ind_index_bad = code_index_bad;
      default: ind_index_bad = 1'b0;
    endcase
  end

  // a START held for the sequencer while its clock is stopped counts as running
  wire train_running = train_busy | train_start_held;
  // a retrain alone leaves START at 0, while a firmware START held behind it reads 1
  wire fw_train_running = retrain_fw_held | (train_running & ~retrain_active);
  wire table_locked = cfg_rdc_en | cfg_osc_en | cfg_vref_en | train_running;
  wire ind_refused = (ind_start_write & ind_start_read) |
      ~(ind_to_cmd | ind_to_code | ind_to_train) |
      ind_index_bad |
      (ind_start_write & ((ind_target == `FMP_IND_CODE_ACTIVE) | ind_to_train)) |
      (ind_start_write & ind_to_cmd & table_locked);

  // indirect handshake
  reg [IND_WORDS*32-1:0] ind_data_reg;

  assign ind_done = ind_valid_reg &
      ((ind_to_cmd & ind_cmd_done) | (ind_to_code & ind_code_done) | (ind_to_train & ind_train_done));
  wire [`FMP_IND_DATA_W-1:0] ind_rdata =
      ({`FMP_IND_DATA_W{ind_to_cmd}} & ind_cmd_rdata) |
      ({`FMP_IND_DATA_W{ind_to_code}} & ind_code_rdata) |
      ({`FMP_IND_DATA_W{ind_to_train}} & ind_train_rdata);

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      ind_data_reg <= `FMP_IND_DATA_RESET_VEC;
    end else if (ind_done & ~ind_write_reg) begin
      ind_data_reg <= ind_rdata;
    end else begin
      for (k = 0; k < IND_WORDS; k = k + 1) begin
        if (reg_write && ind_data_select[k]) begin
          ind_data_reg[32*k+:32] <= wdata & `FMP_IND_DATA_RW_MASK;
        end
      end
    end
  end

  assign ind_valid = ind_valid_reg;
  assign ind_write = ind_write_reg;
  assign ind_wdata = ind_data_reg;

  // configuration
  wire config_hit;
  wire [31:0] config_data;
  wire config_refused;

  fmp_csr_config #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_FSP(NUM_FSP)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .write(reg_write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(config_hit),
      .rd_data(config_data),
      .write_refused(config_refused),
      .train_busy(fw_train_running),
      .cfg_init_done(cfg_init_done),
      .cfg_rdc_en(cfg_rdc_en),
      .cfg_osc_en(cfg_osc_en),
      .cfg_vref_en(cfg_vref_en),
      .cfg_ch_en(cfg_ch_en),
      .cfg_boot_fsp(cfg_boot_fsp),
      .cfg_phymstr_esc_en(cfg_phymstr_esc_en),
      .cfg_refresh_align_en(cfg_refresh_align_en),
      .cfg_ca_track_en(cfg_ca_track_en),
      .cfg_train_program(cfg_train_program),
      .cfg_train_lanes(cfg_train_lanes),
      .train_start(train_start),
      .cfg_freq_map(cfg_freq_map),
      .cfg_freq_valid(cfg_freq_valid),
      .cfg_refresh_match(cfg_refresh_match),
      .cfg_refresh_mask(cfg_refresh_mask),
      .cfg_rank_mask(cfg_rank_mask),
      .cfg_rank0_sel(cfg_rank0_sel),
      .cfg_rank1_sel(cfg_rank1_sel),
      .cfg_operand_mask(cfg_operand_mask),
      .cfg_operand_shift(cfg_operand_shift),
      .cfg_slot_start(cfg_slot_start),
      .cfg_slot_len(cfg_slot_len)
  );

  // shadowed timers and thresholds
  wire shadow_hit;
  wire [31:0] shadow_data;

  fmp_csr_shadow #(
      .NUM_FSP(NUM_FSP)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .write(reg_write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .commit(commit_load),
      .rd_hit(shadow_hit),
      .rd_data(shadow_data),
      .cfg_tphyupd_resp(cfg_tphyupd_resp),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_phyupd_code_type(cfg_phyupd_code_type),
      .cfg_phyupd_meas_type(cfg_phyupd_meas_type),
      .cfg_tphymstr_resp(cfg_tphymstr_resp),
      .cfg_tphymstr_window(cfg_tphymstr_window),
      .cfg_retry_gap(cfg_retry_gap),
      .cfg_tctrlupd_min(cfg_tctrlupd_min),
      .cfg_tctrlupd_max(cfg_tctrlupd_max),
      .cfg_tlp_resp(cfg_tlp_resp),
      .cfg_lp_drain(cfg_lp_drain),
      .cfg_tinit_start(cfg_tinit_start),
      .cfg_tinit_complete(cfg_tinit_complete),
      .cfg_tlp_wakeup(cfg_tlp_wakeup),
      .cfg_age_soft(cfg_age_soft),
      .cfg_age_hard(cfg_age_hard),
      .cfg_age_max(cfg_age_max),
      .cfg_meas_age_hard(cfg_meas_age_hard),
      .cfg_read_latency(cfg_read_latency),
      .cfg_read_tolerance(cfg_read_tolerance),
      .cfg_rdc_threshold(cfg_rdc_threshold),
      .cfg_rdc_quiet(cfg_rdc_quiet),
      .cfg_rdc_int_min(cfg_rdc_int_min),
      .cfg_rdc_int_max(cfg_rdc_int_max),
      .cfg_rdc_high_mark(cfg_rdc_high_mark),
      .cfg_osc_run(cfg_osc_run),
      .cfg_osc_scale(cfg_osc_scale),
      .cfg_osc_coef(cfg_osc_coef),
      .cfg_osc_hysteresis(cfg_osc_hysteresis),
      .cfg_osc_int_min(cfg_osc_int_min),
      .cfg_osc_int_max(cfg_osc_int_max),
      .cfg_osc_rate_mark(cfg_osc_rate_mark),
      .cfg_osc_lv_fsp(cfg_osc_lv_fsp),
      .cfg_osc_lv_scale(cfg_osc_lv_scale),
      .cfg_osc_lv_coef(cfg_osc_lv_coef),
      .cfg_osc_lv_hysteresis(cfg_osc_lv_hysteresis),
      .cfg_osc_lv_rate_mark(cfg_osc_lv_rate_mark),
      .osc_clk_en(osc_clk_en),
      .osc_bank_change(osc_bank_change),
      .osc_bank_fsp(osc_bank_fsp),
      .cfg_vref_threshold(cfg_vref_threshold),
      .cfg_vref_quiet(cfg_vref_quiet),
      .cfg_vref_int_min(cfg_vref_int_min),
      .cfg_vref_int_max(cfg_vref_int_max),
      .cfg_vref_high_mark(cfg_vref_high_mark),
      .cfg_train_range(cfg_train_range),
      .cfg_train_vref(cfg_train_vref),
      .cfg_ca_drift(cfg_ca_drift),
      .cfg_ca_max_exp(cfg_ca_max_exp),
      .cfg_ca_span(cfg_ca_span),
      .cfg_ca_step(cfg_ca_step),
      .cfg_retrain_backoff(cfg_retrain_backoff),
      .cfg_retrain_strikes(cfg_retrain_strikes),
      .cfg_retrain_age_max(cfg_retrain_age_max)
  );

  // sticky status and counters
  wire sticky_hit;
  wire [31:0] sticky_data;

  fmp_csr_status #(
      .NUM_LANES(NUM_LANES)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .write(reg_write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(sticky_hit),
      .rd_data(sticky_data),
      .irq(irq),
      .err_set(err_set),
      .win_event(win_event),
      .lowpower_active(lowpower_active),
      .rdc_clk_en(rdc_clk_en),
      .osc_clk_en(osc_clk_en),
      .seq_clk_en(seq_clk_en),
      .vref_clk_en(vref_clk_en),
      .sat_valid(sat_valid),
      .sat_lane(sat_lane),
      .sat_group(sat_group),
      .sat_codes(sat_codes),
      .train_err_set(train_err_set)
  );

  // training set-point switch; GO reads 1 from the write until the switch is done
  reg switch_start_reg;
  reg [`FMP_FSP_W-1:0] switch_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_start_reg  <= 1'b0;
      switch_target_reg <= {`FMP_FSP_W{1'b0}};
    end else begin
      switch_start_reg <= reg_write & fsp_switch_hit & switch_go_reg;
      if (reg_write && fsp_switch_hit && switch_go_reg) begin
        switch_target_reg <= switch_fsp_reg[`FMP_FSP_W-1:0];
      end
    end
  end

  assign fsp_switch_go  = switch_start_reg;
  assign fsp_switch_fsp = switch_target_reg;

  // local read values
  wire [31:0] build_value =
      ({29'd0, NUM_CHANNELS[2:0]} << `FMP_BUILD_CHANNELS_LSB) |
      ({30'd0, NUM_RANKS[1:0]} << `FMP_BUILD_RANKS_LSB) |
      ({29'd0, NUM_FSP[2:0]} << `FMP_BUILD_FSPS_LSB) |
      ({27'd0, NUM_LANES[4:0]} << `FMP_BUILD_LANES_LSB);
  wire [31:0] status_value =
      ({29'd0, owner} << `FMP_STATUS_OWNER_LSB) |
      ({30'd0, cur_fsp} << `FMP_STATUS_CUR_FSP_LSB) |
      ({28'd0, fsp_valid} << `FMP_STATUS_FSP_VALID_LSB) |
      ({31'd0, train_running} << `FMP_STATUS_TRAIN_BUSY_LSB) |
      ({31'd0, inj_busy} << `FMP_STATUS_INJ_BUSY_LSB) |
      ({27'd0, rdc_interval} << `FMP_STATUS_RDC_INTERVAL_LSB) |
      ({27'd0, osc_interval} << `FMP_STATUS_OSC_INTERVAL_LSB);
  wire [31:0] lane_state_value =
      ({16'd0, lane_dirty} << `FMP_LANE_STATE_DIRTY_LSB) |
      ({16'd0, lane_inflight} << `FMP_LANE_STATE_IN_FLIGHT_LSB);
  wire [31:0] vref_status_value =
      ({27'd0, vref_interval} << `FMP_VREF_STATUS_INTERVAL_LSB) |
      ({16'd0, vref_hold} << `FMP_VREF_STATUS_HOLD_LSB);
  wire [31:0] ca_state_value =
      ({28'd0, ca_dirty} << `FMP_CA_STATE_DIRTY_LSB) |
      ({28'd0, ca_inflight} << `FMP_CA_STATE_IN_FLIGHT_LSB);
  wire [31:0] retrain_status_value =
      ({28'd0, retrain_due} << `FMP_RETRAIN_STATUS_DUE_LSB) |
      ({28'd0, retrain_disarmed} << `FMP_RETRAIN_STATUS_DISARMED_LSB) |
      ({31'd0, retrain_busy} << `FMP_RETRAIN_STATUS_BUSY_LSB) |
      ({31'd0, retrain_nofit} << `FMP_RETRAIN_STATUS_NOFIT_LSB) |
      ({31'd0, retrain_fw_held} << `FMP_RETRAIN_STATUS_FW_HELD_LSB);
  wire [31:0] strike_count_value = {16'd0, retrain_strikes} << `FMP_STRIKE_COUNT_CH0_LSB;
  wire [31:0] worst_value = {19'd0, worst_latency} << `FMP_WORST_LATENCY_CYCLES_LSB;
  wire [31:0] commit_value = {31'd0, commit_pending_reg} << `FMP_COMMIT_COMMIT_LSB;
  wire [31:0] switch_value = {31'd0, fsp_switch_busy | switch_start_reg} << `FMP_FSP_SWITCH_GO_LSB;

  reg [31:0] ind_data_value;

  always @(*) begin
    ind_data_value = 32'd0;
    for (k = 0; k < IND_WORDS; k = k + 1) begin
      ind_data_value = ind_data_value | (ind_data_reg[32*k+:32] & {32{ind_data_select[k]}});
    end
  end

  // the indirect bits read 0 because the bus is held while an access runs
  wire local_hit = read_only_hit | commit_hit | worst_hit | ind_ctrl_hit | ind_data_hit |
      ind_addr_hit | ind_mask_hit | retrain_ctrl_hit;
  wire [31:0] local_data =
      ({32{id_hit}} & `FMP_ID_RESET) |
      ({32{build_hit}} & build_value) |
      ({32{status_hit}} & status_value) |
      ({32{lane_state_hit}} & lane_state_value) |
      ({32{vref_status_hit}} & vref_status_value) |
      ({32{ca_state_hit}} & ca_state_value) |
      ({32{retrain_status_hit}} & retrain_status_value) |
      ({32{strike_count_hit}} & strike_count_value) |
      ({32{worst_hit}} & worst_value) |
      ({32{commit_hit}} & commit_value) |
      ({32{fsp_switch_hit}} & switch_value) |
      ind_addr_data | ind_mask_data | ind_data_value;

  wire [31:0] read_value = local_data | config_data | shadow_data | sticky_data;
  wire mapped = local_hit | config_hit | shadow_hit | sticky_hit;

  // slave response
  wire fsp_switch_refused = write_reg & fsp_switch_hit & switch_go_reg &
      (cfg_init_done | ({1'b0, switch_fsp_reg} >= NUM_FSP[`FMP_FSP_SWITCH_FSP_W:0]));
  assign access_error = misaligned_reg | ~mapped | (write_reg & read_only_hit) |
      (ind_start & ind_refused) | fsp_switch_refused | (write_reg & config_refused);
  wire transfer_done = (answer_reg & ~ind_go & ~write_held) | ind_ready_reg;

  // a transfer held in its access phase through reset is captured afterwards
  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= 1'b0;
      answer_reg <= 1'b0;
      ind_valid_reg <= 1'b0;
      ind_write_reg <= 1'b0;
      ind_ready_reg <= 1'b0;
    end else begin
      answer_reg <= capture | write_held;
      if (capture) begin
        taken_reg <= 1'b1;
      end else if (transfer_done) begin
        taken_reg <= 1'b0;
      end

      if (answer_reg & ind_go) begin
        ind_valid_reg <= 1'b1;
        ind_write_reg <= start_write_reg;
      end else if (ind_done) begin
        ind_valid_reg <= 1'b0;
      end
      ind_ready_reg <= ind_done;
    end
  end

  // the registers clear at the edge after the reset falls, so no transfer may complete there
  assign s_apb_pready  = transfer_done & rst_n;
  assign s_apb_pslverr = answer_reg & access_error & ~write_held & rst_n;
  assign s_apb_prdata  = read_value & {32{answer_reg & ~write_reg & ~access_error & rst_n}};

endmodule
