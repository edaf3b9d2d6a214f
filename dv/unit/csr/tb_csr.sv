`include "fmp_defs.vh"
`include "fmp_regs.vh"

// expected values come from the register header, field by field
`define RST(R, F) (32'(`FMP_``R``_``F``_RESET) << `FMP_``R``_``F``_LSB)
`define VEC(R, F, I) \
  (32'(`FMP_``R``_``F``_RESET_VEC >> (`FMP_``R``_``F``_W * (I))) & \
   ((32'd1 << `FMP_``R``_``F``_W) - 32'd1)) << `FMP_``R``_``F``_LSB
`define MSK(R, F) `FMP_``R``_``F``_MASK
`define FLD(VALUE, R, F) (((VALUE) & `FMP_``R``_``F``_MASK) >> `FMP_``R``_``F``_LSB)

module tb_csr;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int TIMEOUT = 200;
  localparam logic [31:0] CH_PRESENT = (32'd1 << NUM_CHANNELS) - 32'd1;

  typedef enum int {
    K_RW,
    K_SHADOW,
    K_RO,
    K_W1C,
    K_WC,
    K_SPECIAL
  } kind_t;

  typedef struct {
    string name;
    int addr;
    logic [31:0] reset;
    logic [31:0] rw;
    kind_t kind;
  } reg_t;

  typedef enum int {
    H_NONE,
    H_SAFE_POINT,
    H_ERR_SET,
    H_SAT,
    H_TRAIN_ERR,
    H_WIN_EVENT,
    H_LOWPOWER
  } hook_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = 16'd0;
  logic [31:0] pwdata = 32'd0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // inputs
  logic safe_point = 1'b0;
  logic write_hold = 1'b0;
  logic ind_cmd_done = 1'b0;
  logic [`FMP_IND_DATA_W-1:0] ind_cmd_rdata = '0;
  logic ind_code_done = 1'b0;
  logic [`FMP_IND_DATA_W-1:0] ind_code_rdata = '0;
  logic ind_train_done = 1'b0;
  logic [`FMP_IND_DATA_W-1:0] ind_train_rdata = '0;
  logic [`FMP_OWNER_W-1:0] owner = `FMP_STATUS_OWNER_RESET;
  logic [`FMP_FSP_W-1:0] cur_fsp = '0;
  logic [`FMP_MAX_FSP-1:0] fsp_valid = '0;
  logic train_busy = 1'b0;
  logic inj_busy = 1'b0;
  logic [`FMP_INTERVAL_EXP_W-1:0] rdc_interval = `FMP_STATUS_RDC_INTERVAL_RESET;
  logic [`FMP_INTERVAL_EXP_W-1:0] osc_interval = `FMP_STATUS_OSC_INTERVAL_RESET;
  logic [`FMP_INTERVAL_EXP_W-1:0] vref_interval = `FMP_VREF_STATUS_INTERVAL_RESET;
  logic [`FMP_MAX_LANES-1:0] vref_hold = '0;
  logic [`FMP_MAX_LANES-1:0] lane_dirty = '0;
  logic [`FMP_MAX_LANES-1:0] lane_inflight = '0;
  logic [`FMP_AGE_W-1:0] worst_latency = '0;
  logic win_event = 1'b0;
  logic lowpower_active = 1'b0;
  logic rdc_clk_en = 1'b1;
  logic osc_clk_en = 1'b1;
  logic seq_clk_en = 1'b1;
  logic vref_clk_en = 1'b1;
  logic [`FMP_ERR_W-1:0] err_set = '0;
  logic sat_valid = 1'b0;
  logic [`FMP_LANE_W-1:0] sat_lane = '0;
  logic [`FMP_GROUP_SEL_W-1:0] sat_group = '0;
  logic [`FMP_CODES_PER_GROUP-1:0] sat_codes = '0;
  logic [`FMP_MAX_LANES-1:0] train_err_set = '0;
  logic [`FMP_MAX_CHANNELS-1:0] ca_dirty = '0;
  logic [`FMP_MAX_CHANNELS-1:0] ca_inflight = '0;
  logic retrain_active = 1'b0;
  logic retrain_fw_held = 1'b0;
  logic retrain_busy = 1'b0;
  logic retrain_nofit = 1'b0;
  logic [`FMP_MAX_CHANNELS-1:0] retrain_due = '0;
  logic [`FMP_MAX_CHANNELS-1:0] retrain_disarmed = '0;
  logic [`FMP_MAX_CHANNELS*`FMP_STRIKE_W-1:0] retrain_strikes = '0;

  // outputs
  logic cfg_init_done;
  logic cfg_rdc_en;
  logic cfg_osc_en;
  logic cfg_vref_en;
  logic [`FMP_MAX_CHANNELS-1:0] cfg_ch_en;
  logic [`FMP_FSP_W-1:0] cfg_boot_fsp;
  logic cfg_phymstr_esc_en;
  logic cfg_refresh_align_en;
  logic cfg_ca_track_en;
  logic [7:0] cfg_ca_drift;
  logic [4:0] cfg_ca_max_exp;
  logic [7:0] cfg_ca_span;
  logic [3:0] cfg_ca_step;
  logic [`FMP_BACKOFF_W-1:0] cfg_retrain_backoff;
  logic [`FMP_STRIKE_W-1:0] cfg_retrain_strikes;
  logic [`FMP_RETRAIN_AGE_W-1:0] cfg_retrain_age_max;
  logic commit_done;
  logic [`FMP_MAX_CHANNELS-1:0] retrain_req;
  logic [`FMP_MAX_CHANNELS-1:0] retrain_arm;
  logic [`FMP_TIMER_W-1:0] cfg_tphyupd_resp;
  logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window;
  logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type;
  logic [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type;
  logic [`FMP_TIMER_W-1:0] cfg_tphymstr_resp;
  logic [`FMP_TIMER_W-1:0] cfg_tphymstr_window;
  logic [`FMP_TIMER_W-1:0] cfg_retry_gap;
  logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_min;
  logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_max;
  logic [`FMP_TIMER_W-1:0] cfg_tlp_resp;
  logic [`FMP_TIMER_W-1:0] cfg_lp_drain;
  logic [`FMP_TIMER_W-1:0] cfg_tinit_start;
  logic [`FMP_TIMER_W-1:0] cfg_tinit_complete;
  logic [16*`FMP_TIMER_W-1:0] cfg_tlp_wakeup;
  logic [`FMP_AGE_W-1:0] cfg_age_soft;
  logic [`FMP_AGE_W-1:0] cfg_age_hard;
  logic [`FMP_AGE_W-1:0] cfg_age_max;
  logic [`FMP_AGE_W-1:0] cfg_meas_age_hard;
  logic [`FMP_READ_LAT_W-1:0] cfg_read_latency;
  logic [`FMP_READ_TOL_W-1:0] cfg_read_tolerance;
  logic [7:0] cfg_rdc_threshold;
  logic [7:0] cfg_rdc_quiet;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max;
  logic [15:0] cfg_rdc_high_mark;
  logic [`FMP_TIMER_W-1:0] cfg_osc_run;
  logic [31:0] cfg_osc_scale;
  logic [15:0] cfg_osc_coef;
  logic [7:0] cfg_osc_hysteresis;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max;
  logic [15:0] cfg_osc_rate_mark;
  logic [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp;
  logic [31:0] cfg_osc_lv_scale;
  logic [15:0] cfg_osc_lv_coef;
  logic [7:0] cfg_osc_lv_hysteresis;
  logic [15:0] cfg_osc_lv_rate_mark;
  logic osc_bank_change;
  logic [`FMP_MAX_FSP-1:0] osc_bank_fsp;
  logic [7:0] cfg_vref_threshold;
  logic [7:0] cfg_vref_quiet;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min;
  logic [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max;
  logic [15:0] cfg_vref_high_mark;
  logic [23:0] cfg_train_range;
  logic [23:0] cfg_train_vref;
  logic [2:0] cfg_train_program;
  logic [`FMP_MAX_LANES-1:0] cfg_train_lanes;
  logic train_start;
  logic fsp_switch_go;
  logic [`FMP_FSP_W-1:0] fsp_switch_fsp;
  logic fsp_switch_busy;
  int switch_count;
  logic [2*`FMP_NUM_FREQ-1:0] cfg_freq_map;
  logic [`FMP_NUM_FREQ-1:0] cfg_freq_valid;
  logic [`FMP_CMD_W-1:0] cfg_refresh_match;
  logic [`FMP_CMD_W-1:0] cfg_refresh_mask;
  logic [`FMP_CMD_W-1:0] cfg_rank_mask;
  logic [`FMP_CMD_W-1:0] cfg_rank0_sel;
  logic [`FMP_CMD_W-1:0] cfg_rank1_sel;
  logic [`FMP_CMD_W-1:0] cfg_operand_mask;
  logic [5:0] cfg_operand_shift;
  logic [`FMP_NUM_SLOTS*`FMP_CMDTAB_ADDR_W-1:0] cfg_slot_start;
  logic [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len;
  logic ind_valid;
  logic ind_write;
  logic [`FMP_IND_TARGET_W-1:0] ind_target;
  logic [`FMP_IND_INDEX_W-1:0] ind_index;
  logic [`FMP_IND_DATA_W-1:0] ind_wdata;
  logic [`FMP_CODES_PER_GROUP-1:0] ind_mask;
  logic worst_latency_clear;

  fmp_csr #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS(NUM_RANKS),
    .NUM_FSP(NUM_FSP),
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(psel),
    .s_apb_penable(penable),
    .s_apb_pwrite(pwrite),
    .s_apb_paddr(paddr),
    .s_apb_pwdata(pwdata),
    .s_apb_prdata(prdata),
    .s_apb_pready(pready),
    .s_apb_pslverr(pslverr),
    .irq(irq),
    .safe_point(safe_point),
    .write_hold(write_hold),
    .commit_done(commit_done),
    .cfg_ca_track_en(cfg_ca_track_en),
    .cfg_ca_drift(cfg_ca_drift),
    .cfg_ca_max_exp(cfg_ca_max_exp),
    .cfg_ca_span(cfg_ca_span),
    .cfg_ca_step(cfg_ca_step),
    .cfg_retrain_backoff(cfg_retrain_backoff),
    .cfg_retrain_strikes(cfg_retrain_strikes),
    .cfg_retrain_age_max(cfg_retrain_age_max),
    .retrain_req(retrain_req),
    .retrain_arm(retrain_arm),
    .ca_dirty(ca_dirty),
    .ca_inflight(ca_inflight),
    .retrain_active(retrain_active),
    .retrain_fw_held(retrain_fw_held),
    .retrain_busy(retrain_busy),
    .retrain_nofit(retrain_nofit),
    .retrain_due(retrain_due),
    .retrain_disarmed(retrain_disarmed),
    .retrain_strikes(retrain_strikes),
    .cfg_init_done(cfg_init_done),
    .cfg_rdc_en(cfg_rdc_en),
    .cfg_osc_en(cfg_osc_en),
    .cfg_vref_en(cfg_vref_en),
    .cfg_ch_en(cfg_ch_en),
    .cfg_boot_fsp(cfg_boot_fsp),
    .cfg_phymstr_esc_en(cfg_phymstr_esc_en),
    .cfg_refresh_align_en(cfg_refresh_align_en),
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
    .osc_bank_change(osc_bank_change),
    .osc_bank_fsp(osc_bank_fsp),
    .cfg_vref_threshold(cfg_vref_threshold),
    .cfg_vref_quiet(cfg_vref_quiet),
    .cfg_vref_int_min(cfg_vref_int_min),
    .cfg_vref_int_max(cfg_vref_int_max),
    .cfg_vref_high_mark(cfg_vref_high_mark),
    .cfg_train_range(cfg_train_range),
    .cfg_train_vref(cfg_train_vref),
    .cfg_train_program(cfg_train_program),
    .cfg_train_lanes(cfg_train_lanes),
    .train_start(train_start),
    .train_start_held(1'b0),
    .fsp_switch_go(fsp_switch_go),
    .fsp_switch_fsp(fsp_switch_fsp),
    .fsp_switch_busy(fsp_switch_busy),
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
    .cfg_slot_len(cfg_slot_len),
    .ind_valid(ind_valid),
    .ind_write(ind_write),
    .ind_target(ind_target),
    .ind_index(ind_index),
    .ind_wdata(ind_wdata),
    .ind_mask(ind_mask),
    .ind_cmd_done(ind_cmd_done),
    .ind_cmd_rdata(ind_cmd_rdata),
    .ind_code_done(ind_code_done),
    .ind_code_rdata(ind_code_rdata),
    .ind_train_done(ind_train_done),
    .ind_train_rdata(ind_train_rdata),
    .owner(owner),
    .cur_fsp(cur_fsp),
    .fsp_valid(fsp_valid),
    .train_busy(train_busy),
    .inj_busy(inj_busy),
    .rdc_interval(rdc_interval),
    .osc_interval(osc_interval),
    .vref_interval(vref_interval),
    .vref_hold(vref_hold),
    .lane_dirty(lane_dirty),
    .lane_inflight(lane_inflight),
    .worst_latency(worst_latency),
    .worst_latency_clear(worst_latency_clear),
    .win_event(win_event),
    .lowpower_active(lowpower_active),
    .rdc_clk_en(rdc_clk_en),
    .osc_clk_en(osc_clk_en),
    .seq_clk_en(seq_clk_en),
    .vref_clk_en(vref_clk_en),
    .err_set(err_set),
    .sat_valid(sat_valid),
    .sat_lane(sat_lane),
    .sat_group(sat_group),
    .sat_codes(sat_codes),
    .train_err_set(train_err_set)
  );

  // every configuration and indirect output, for no-change checks
  wire [2047:0] outputs_all = {
    cfg_init_done, cfg_rdc_en, cfg_osc_en, cfg_ch_en, cfg_boot_fsp, cfg_phymstr_esc_en,
    cfg_refresh_align_en, cfg_tphyupd_resp, cfg_tphyupd_window, cfg_phyupd_code_type,
    cfg_phyupd_meas_type, cfg_tphymstr_resp, cfg_tphymstr_window, cfg_retry_gap,
    cfg_tctrlupd_min, cfg_tctrlupd_max, cfg_tlp_resp, cfg_lp_drain, cfg_tinit_start,
    cfg_tinit_complete, cfg_tlp_wakeup, cfg_age_soft, cfg_age_hard, cfg_age_max,
    cfg_meas_age_hard, cfg_read_latency, cfg_read_tolerance, cfg_rdc_threshold, cfg_rdc_quiet,
    cfg_rdc_int_min, cfg_rdc_int_max, cfg_rdc_high_mark, cfg_osc_run, cfg_osc_scale,
    cfg_osc_coef, cfg_osc_hysteresis, cfg_osc_int_min, cfg_osc_int_max, cfg_osc_rate_mark,
    cfg_osc_lv_fsp, cfg_osc_lv_scale, cfg_osc_lv_coef, cfg_osc_lv_hysteresis, cfg_osc_lv_rate_mark,
    cfg_vref_en, cfg_vref_threshold, cfg_vref_quiet, cfg_vref_int_min, cfg_vref_int_max, cfg_vref_high_mark,
    cfg_ca_track_en, cfg_ca_drift, cfg_ca_max_exp, cfg_ca_span, cfg_ca_step, cfg_retrain_backoff,
    cfg_retrain_strikes, cfg_retrain_age_max,
    cfg_train_range, cfg_train_vref, cfg_train_program, cfg_train_lanes, cfg_freq_map,
    cfg_freq_valid, cfg_refresh_match, cfg_refresh_mask, cfg_rank_mask, cfg_rank0_sel,
    cfg_rank1_sel, cfg_operand_mask, cfg_operand_shift, cfg_slot_start, cfg_slot_len,
    ind_target, ind_index, ind_wdata, ind_mask, irq
  };

  // bookkeeping
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  reg_t regs[$];
  logic [31:0] prog[int];
  logic [31:0] act[int];

  always @(posedge clk) cycle <= cycle + 1;

  // set-point switch stand-in: busy for a fixed time after each GO
  localparam int SWITCH_CYCLES = 20;

  always @(posedge clk) begin
    if (!rst_n) switch_count <= 0;
    else if (fsp_switch_go) switch_count <= SWITCH_CYCLES;
    else if (switch_count > 0) switch_count <= switch_count - 1;
  end

  assign fsp_switch_busy = (switch_count != 0);

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_value(input logic [31:0] got, input logic [31:0] want, input string what);
    check(got === want, $sformatf("%s: got %h, expected %h", what, got, want));
  endtask

  // register table, from the header
  function automatic void add(input string name, input int addr, input logic [31:0] reset,
                              input logic [31:0] rw, input kind_t kind);
    reg_t entry;
    entry.name = name;
    entry.addr = addr;
    entry.reset = reset;
    entry.rw = rw;
    entry.kind = kind;
    regs.push_back(entry);
  endfunction

  function automatic void build_table();
    add("ID", `FMP_REG_ID, `RST(ID, ID), 32'd0, K_RO);
    add("BUILD", `FMP_REG_BUILD,
        (32'(NUM_CHANNELS) << `FMP_BUILD_CHANNELS_LSB) | (32'(NUM_RANKS) << `FMP_BUILD_RANKS_LSB) |
        (32'(NUM_FSP) << `FMP_BUILD_FSPS_LSB) | (32'(NUM_LANES) << `FMP_BUILD_LANES_LSB),
        32'd0, K_RO);
    add("CTRL", `FMP_REG_CTRL,
        `RST(CTRL, INIT_DONE) | `RST(CTRL, RDC_EN) | `RST(CTRL, OSC_EN) | `RST(CTRL, VREF_EN) |
        (CH_PRESENT << `FMP_CTRL_CH_EN_LSB) | `RST(CTRL, BOOT_FSP) |
        `RST(CTRL, PHYMSTR_ESC_EN) | `RST(CTRL, REFRESH_ALIGN_EN) | `RST(CTRL, CA_TRACK_EN),
        `MSK(CTRL, INIT_DONE) | `MSK(CTRL, RDC_EN) | `MSK(CTRL, OSC_EN) | `MSK(CTRL, VREF_EN) |
        (CH_PRESENT << `FMP_CTRL_CH_EN_LSB) | `MSK(CTRL, BOOT_FSP) |
        `MSK(CTRL, PHYMSTR_ESC_EN) | `MSK(CTRL, REFRESH_ALIGN_EN) | `MSK(CTRL, CA_TRACK_EN),
        K_RW);
    add("COMMIT", `FMP_REG_COMMIT, `RST(COMMIT, COMMIT), 32'd0, K_SPECIAL);
    add("STATUS", `FMP_REG_STATUS,
        `RST(STATUS, OWNER) | `RST(STATUS, CUR_FSP) | `RST(STATUS, FSP_VALID) |
        `RST(STATUS, TRAIN_BUSY) | `RST(STATUS, INJ_BUSY) | `RST(STATUS, RDC_INTERVAL) |
        `RST(STATUS, OSC_INTERVAL),
        32'd0, K_RO);
    add("ERR_STATUS", `FMP_REG_ERR_STATUS,
        `RST(ERR_STATUS, PHYUPD_TIMEOUT) | `RST(ERR_STATUS, PHYMSTR_TIMEOUT) |
        `RST(ERR_STATUS, LATENCY) | `RST(ERR_STATUS, SATURATION) | `RST(ERR_STATUS, RD_RETURN) |
        `RST(ERR_STATUS, SEQ_OVERRUN) | `RST(ERR_STATUS, PROTOCOL) |
        `RST(ERR_STATUS, FREQ_UNMAPPED) | `RST(ERR_STATUS, FSP_INVALID) |
        `RST(ERR_STATUS, MEAS_TIMEOUT) | `RST(ERR_STATUS, DELTA_STALE) | `RST(ERR_STATUS, TRAIN) |
        `RST(ERR_STATUS, LP_PROTOCOL) | `RST(ERR_STATUS, CTRLUPD) | `RST(ERR_STATUS, TRAIN_WAIT) |
        `RST(ERR_STATUS, RETRAIN) | `RST(ERR_STATUS, RETRAIN_LATE) | `RST(ERR_STATUS, CONFIG),
        `MSK(ERR_STATUS, PHYUPD_TIMEOUT) | `MSK(ERR_STATUS, PHYMSTR_TIMEOUT) |
        `MSK(ERR_STATUS, LATENCY) | `MSK(ERR_STATUS, SATURATION) | `MSK(ERR_STATUS, RD_RETURN) |
        `MSK(ERR_STATUS, SEQ_OVERRUN) | `MSK(ERR_STATUS, PROTOCOL) |
        `MSK(ERR_STATUS, FREQ_UNMAPPED) | `MSK(ERR_STATUS, FSP_INVALID) |
        `MSK(ERR_STATUS, MEAS_TIMEOUT) | `MSK(ERR_STATUS, DELTA_STALE) | `MSK(ERR_STATUS, TRAIN) |
        `MSK(ERR_STATUS, LP_PROTOCOL) | `MSK(ERR_STATUS, CTRLUPD) | `MSK(ERR_STATUS, TRAIN_WAIT) |
        `MSK(ERR_STATUS, RETRAIN) | `MSK(ERR_STATUS, RETRAIN_LATE) | `MSK(ERR_STATUS, CONFIG),
        K_W1C);
    add("ERR_IRQ_EN", `FMP_REG_ERR_IRQ_EN, `RST(ERR_IRQ_EN, EN), `MSK(ERR_IRQ_EN, EN), K_RW);
    add("WORST_LATENCY", `FMP_REG_WORST_LATENCY,
        `RST(WORST_LATENCY, CYCLES) | `RST(WORST_LATENCY, CLEAR), 32'd0, K_SPECIAL);
    add("WIN_COUNT", `FMP_REG_WIN_COUNT, `RST(WIN_COUNT, COUNT), 32'd0, K_WC);
    add("LP_CYCLES", `FMP_REG_LP_CYCLES, `RST(LP_CYCLES, COUNT), 32'd0, K_WC);
    add("RDC_CG_LOW", `FMP_REG_RDC_CG_LOW, `RST(RDC_CG_LOW, COUNT), 32'd0, K_WC);
    add("OSC_CG_LOW", `FMP_REG_OSC_CG_LOW, `RST(OSC_CG_LOW, COUNT), 32'd0, K_WC);
    add("SEQ_CG_LOW", `FMP_REG_SEQ_CG_LOW, `RST(SEQ_CG_LOW, COUNT), 32'd0, K_WC);
    add("VREF_CG_LOW", `FMP_REG_VREF_CG_LOW, `RST(VREF_CG_LOW, COUNT), 32'd0, K_WC);
    add("VREF_STATUS", `FMP_REG_VREF_STATUS, `RST(VREF_STATUS, INTERVAL) | `RST(VREF_STATUS, HOLD), 32'd0, K_RO);
    add("LANE_STATE", `FMP_REG_LANE_STATE,
        `RST(LANE_STATE, DIRTY) | `RST(LANE_STATE, IN_FLIGHT), 32'd0, K_RO);
    add("CA_STATE", `FMP_REG_CA_STATE, `RST(CA_STATE, DIRTY) | `RST(CA_STATE, IN_FLIGHT), 32'd0, K_RO);
    add("RETRAIN_STATUS", `FMP_REG_RETRAIN_STATUS,
        `RST(RETRAIN_STATUS, DUE) | `RST(RETRAIN_STATUS, DISARMED) | `RST(RETRAIN_STATUS, BUSY) |
        `RST(RETRAIN_STATUS, NOFIT) | `RST(RETRAIN_STATUS, FW_HELD), 32'd0, K_RO);
    add("STRIKE_COUNT", `FMP_REG_STRIKE_COUNT,
        `RST(STRIKE_COUNT, CH0) | `RST(STRIKE_COUNT, CH1) | `RST(STRIKE_COUNT, CH2) |
        `RST(STRIKE_COUNT, CH3), 32'd0, K_RO);
    add("RETRAIN_CTRL", `FMP_REG_RETRAIN_CTRL, `RST(RETRAIN_CTRL, REQ) | `RST(RETRAIN_CTRL, ARM), 32'd0,
        K_SPECIAL);

    add("T_PHYUPD_RESP", `FMP_REG_T_PHYUPD_RESP, `RST(T_PHYUPD_RESP, CYCLES),
        `MSK(T_PHYUPD_RESP, CYCLES), K_SHADOW);
    for (int i = 0; i < `FMP_REG_T_PHYUPD_TYPE_COUNT; i++) begin
      add($sformatf("T_PHYUPD_TYPE%0d", i), `FMP_REG_T_PHYUPD_TYPE + i * `FMP_REG_T_PHYUPD_TYPE_STRIDE,
          `VEC(T_PHYUPD_TYPE, CYCLES, i), `MSK(T_PHYUPD_TYPE, CYCLES), K_SHADOW);
    end
    add("PHYUPD_SEL", `FMP_REG_PHYUPD_SEL, `RST(PHYUPD_SEL, CODE_TYPE) | `RST(PHYUPD_SEL, MEAS_TYPE),
        `MSK(PHYUPD_SEL, CODE_TYPE) | `MSK(PHYUPD_SEL, MEAS_TYPE), K_SHADOW);
    add("T_PHYMSTR_RESP", `FMP_REG_T_PHYMSTR_RESP, `RST(T_PHYMSTR_RESP, CYCLES),
        `MSK(T_PHYMSTR_RESP, CYCLES), K_SHADOW);
    add("T_PHYMSTR_WINDOW", `FMP_REG_T_PHYMSTR_WINDOW, `RST(T_PHYMSTR_WINDOW, CYCLES),
        `MSK(T_PHYMSTR_WINDOW, CYCLES), K_SHADOW);
    add("T_RETRY_GAP", `FMP_REG_T_RETRY_GAP, `RST(T_RETRY_GAP, CYCLES), `MSK(T_RETRY_GAP, CYCLES),
        K_SHADOW);
    add("T_CTRLUPD", `FMP_REG_T_CTRLUPD, `RST(T_CTRLUPD, MIN) | `RST(T_CTRLUPD, MAX),
        `MSK(T_CTRLUPD, MIN) | `MSK(T_CTRLUPD, MAX), K_SHADOW);
    add("T_LP", `FMP_REG_T_LP, `RST(T_LP, RESP) | `RST(T_LP, DRAIN),
        `MSK(T_LP, RESP) | `MSK(T_LP, DRAIN), K_SHADOW);
    add("T_INIT", `FMP_REG_T_INIT, `RST(T_INIT, START) | `RST(T_INIT, COMPLETE),
        `MSK(T_INIT, START) | `MSK(T_INIT, COMPLETE), K_SHADOW);
    add("AGE_SOFT", `FMP_REG_AGE_SOFT, `RST(AGE_SOFT, CYCLES), `MSK(AGE_SOFT, CYCLES), K_SHADOW);
    add("AGE_HARD", `FMP_REG_AGE_HARD, `RST(AGE_HARD, CYCLES), `MSK(AGE_HARD, CYCLES), K_SHADOW);
    add("AGE_MAX", `FMP_REG_AGE_MAX, `RST(AGE_MAX, CYCLES), `MSK(AGE_MAX, CYCLES), K_SHADOW);
    add("MEAS_AGE_HARD", `FMP_REG_MEAS_AGE_HARD, `RST(MEAS_AGE_HARD, CYCLES),
        `MSK(MEAS_AGE_HARD, CYCLES), K_SHADOW);
    add("READ_TIMING", `FMP_REG_READ_TIMING, `RST(READ_TIMING, LATENCY) | `RST(READ_TIMING, TOLERANCE),
        `MSK(READ_TIMING, LATENCY) | `MSK(READ_TIMING, TOLERANCE), K_SHADOW);
    add("RDC_VOTE", `FMP_REG_RDC_VOTE, `RST(RDC_VOTE, THRESHOLD) | `RST(RDC_VOTE, QUIET),
        `MSK(RDC_VOTE, THRESHOLD) | `MSK(RDC_VOTE, QUIET), K_SHADOW);
    add("RDC_INTERVAL", `FMP_REG_RDC_INTERVAL,
        `RST(RDC_INTERVAL, MIN) | `RST(RDC_INTERVAL, MAX) | `RST(RDC_INTERVAL, HIGH_MARK),
        `MSK(RDC_INTERVAL, MIN) | `MSK(RDC_INTERVAL, MAX) | `MSK(RDC_INTERVAL, HIGH_MARK), K_SHADOW);
    add("OSC_RUN", `FMP_REG_OSC_RUN, `RST(OSC_RUN, CYCLES), `MSK(OSC_RUN, CYCLES), K_SHADOW);
    add("OSC_SCALE", `FMP_REG_OSC_SCALE, `RST(OSC_SCALE, K), `MSK(OSC_SCALE, K), K_SHADOW);
    add("OSC_FILTER", `FMP_REG_OSC_FILTER, `RST(OSC_FILTER, COEF) | `RST(OSC_FILTER, HYSTERESIS),
        `MSK(OSC_FILTER, COEF) | `MSK(OSC_FILTER, HYSTERESIS), K_SHADOW);
    add("OSC_INTERVAL", `FMP_REG_OSC_INTERVAL,
        `RST(OSC_INTERVAL, MIN) | `RST(OSC_INTERVAL, MAX) | `RST(OSC_INTERVAL, RATE_MARK),
        `MSK(OSC_INTERVAL, MIN) | `MSK(OSC_INTERVAL, MAX) | `MSK(OSC_INTERVAL, RATE_MARK), K_SHADOW);
    add("OSC_LV", `FMP_REG_OSC_LV, `RST(OSC_LV, FSP), `MSK(OSC_LV, FSP), K_SHADOW);
    add("OSC_SCALE_LV", `FMP_REG_OSC_SCALE_LV, `RST(OSC_SCALE_LV, K), `MSK(OSC_SCALE_LV, K), K_SHADOW);
    add("OSC_FILTER_LV", `FMP_REG_OSC_FILTER_LV,
        `RST(OSC_FILTER_LV, COEF) | `RST(OSC_FILTER_LV, HYSTERESIS),
        `MSK(OSC_FILTER_LV, COEF) | `MSK(OSC_FILTER_LV, HYSTERESIS), K_SHADOW);
    add("OSC_RATE_LV", `FMP_REG_OSC_RATE_LV, `RST(OSC_RATE_LV, RATE_MARK), `MSK(OSC_RATE_LV, RATE_MARK),
        K_SHADOW);
    add("CA_TRACK", `FMP_REG_CA_TRACK,
        `RST(CA_TRACK, DRIFT) | `RST(CA_TRACK, MAX_EXP) | `RST(CA_TRACK, SPAN) | `RST(CA_TRACK, STEP),
        `MSK(CA_TRACK, DRIFT) | `MSK(CA_TRACK, MAX_EXP) | `MSK(CA_TRACK, SPAN) | `MSK(CA_TRACK, STEP),
        K_SHADOW);
    add("RETRAIN", `FMP_REG_RETRAIN, `RST(RETRAIN, BACKOFF) | `RST(RETRAIN, STRIKES),
        `MSK(RETRAIN, BACKOFF) | `MSK(RETRAIN, STRIKES), K_SHADOW);
    add("RETRAIN_AGE", `FMP_REG_RETRAIN_AGE, `RST(RETRAIN_AGE, MAX), `MSK(RETRAIN_AGE, MAX), K_SHADOW);
    add("TRAIN_RANGE", `FMP_REG_TRAIN_RANGE,
        `RST(TRAIN_RANGE, START) | `RST(TRAIN_RANGE, STOP) | `RST(TRAIN_RANGE, STEP),
        `MSK(TRAIN_RANGE, START) | `MSK(TRAIN_RANGE, STOP) | `MSK(TRAIN_RANGE, STEP), K_SHADOW);
    add("TRAIN_VREF", `FMP_REG_TRAIN_VREF,
        `RST(TRAIN_VREF, START) | `RST(TRAIN_VREF, STOP) | `RST(TRAIN_VREF, STEP),
        `MSK(TRAIN_VREF, START) | `MSK(TRAIN_VREF, STOP) | `MSK(TRAIN_VREF, STEP), K_SHADOW);
    add("VREF_VOTE", `FMP_REG_VREF_VOTE, `RST(VREF_VOTE, THRESHOLD) | `RST(VREF_VOTE, QUIET),
        `MSK(VREF_VOTE, THRESHOLD) | `MSK(VREF_VOTE, QUIET), K_SHADOW);
    add("VREF_INTERVAL", `FMP_REG_VREF_INTERVAL,
        `RST(VREF_INTERVAL, MIN) | `RST(VREF_INTERVAL, MAX) | `RST(VREF_INTERVAL, HIGH_MARK),
        `MSK(VREF_INTERVAL, MIN) | `MSK(VREF_INTERVAL, MAX) | `MSK(VREF_INTERVAL, HIGH_MARK), K_SHADOW);
    for (int i = 0; i < `FMP_REG_T_LP_WAKEUP_COUNT; i++) begin
      add($sformatf("T_LP_WAKEUP%0d", i), `FMP_REG_T_LP_WAKEUP + i * `FMP_REG_T_LP_WAKEUP_STRIDE,
          `VEC(T_LP_WAKEUP, CYCLES, i), `MSK(T_LP_WAKEUP, CYCLES), K_SHADOW);
    end

    for (int i = 0; i < `FMP_REG_FREQ_MAP_COUNT; i++) begin
      add($sformatf("FREQ_MAP%0d", i), `FMP_REG_FREQ_MAP + i * `FMP_REG_FREQ_MAP_STRIDE,
          `RST(FREQ_MAP, FSP), `MSK(FREQ_MAP, FSP), K_RW);
    end
    add("FREQ_VALID", `FMP_REG_FREQ_VALID, `RST(FREQ_VALID, VALID), `MSK(FREQ_VALID, VALID), K_RW);
    for (int i = 0; i < 2; i++) begin
      add($sformatf("REFRESH_MATCH%0d", i), `FMP_REG_REFRESH_MATCH + i * `FMP_REG_REFRESH_MATCH_STRIDE,
          `RST(REFRESH_MATCH, BITS), `MSK(REFRESH_MATCH, BITS), K_RW);
      add($sformatf("REFRESH_MASK%0d", i), `FMP_REG_REFRESH_MASK + i * `FMP_REG_REFRESH_MASK_STRIDE,
          `RST(REFRESH_MASK, BITS), `MSK(REFRESH_MASK, BITS), K_RW);
      add($sformatf("RANK_MASK%0d", i), `FMP_REG_RANK_MASK + i * `FMP_REG_RANK_MASK_STRIDE,
          `RST(RANK_MASK, BITS), `MSK(RANK_MASK, BITS), K_RW);
      add($sformatf("RANK0_SEL%0d", i), `FMP_REG_RANK0_SEL + i * `FMP_REG_RANK0_SEL_STRIDE,
          `RST(RANK0_SEL, BITS), `MSK(RANK0_SEL, BITS), K_RW);
      add($sformatf("RANK1_SEL%0d", i), `FMP_REG_RANK1_SEL + i * `FMP_REG_RANK1_SEL_STRIDE,
          `RST(RANK1_SEL, BITS), `MSK(RANK1_SEL, BITS), K_RW);
      add($sformatf("OPERAND_MASK%0d", i), `FMP_REG_OPERAND_MASK + i * `FMP_REG_OPERAND_MASK_STRIDE,
          `RST(OPERAND_MASK, BITS), `MSK(OPERAND_MASK, BITS), K_RW);
    end
    add("OPERAND_SHIFT", `FMP_REG_OPERAND_SHIFT, `RST(OPERAND_SHIFT, SHIFT), `MSK(OPERAND_SHIFT, SHIFT),
        K_RW);
    for (int i = 0; i < `FMP_REG_SLOT_COUNT; i++) begin
      add($sformatf("SLOT%0d", i), `FMP_REG_SLOT + i * `FMP_REG_SLOT_STRIDE,
          `RST(SLOT, START) | `RST(SLOT, LENGTH), `MSK(SLOT, START) | `MSK(SLOT, LENGTH), K_RW);
    end
    add("IND_ADDR", `FMP_REG_IND_ADDR, `RST(IND_ADDR, INDEX) | `RST(IND_ADDR, TARGET),
        `MSK(IND_ADDR, INDEX) | `MSK(IND_ADDR, TARGET), K_RW);
    for (int i = 0; i < `FMP_REG_IND_DATA_COUNT; i++) begin
      add($sformatf("IND_DATA%0d", i), `FMP_REG_IND_DATA + i * `FMP_REG_IND_DATA_STRIDE,
          `RST(IND_DATA, DATA), `MSK(IND_DATA, DATA), K_RW);
    end
    add("IND_MASK", `FMP_REG_IND_MASK, `RST(IND_MASK, CODES), `MSK(IND_MASK, CODES), K_RW);
    add("IND_CTRL", `FMP_REG_IND_CTRL, `RST(IND_CTRL, WRITE) | `RST(IND_CTRL, READ), 32'd0, K_SPECIAL);
    for (int i = 0; i < NUM_LANES; i++) begin
      add($sformatf("SAT_LANE%0d", i), `FMP_REG_SAT_LANE + i * `FMP_REG_SAT_LANE_STRIDE,
          `RST(SAT_LANE, RD) | `RST(SAT_LANE, WR) | `RST(SAT_LANE, BYTE),
          `MSK(SAT_LANE, RD) | `MSK(SAT_LANE, WR) | `MSK(SAT_LANE, BYTE), K_W1C);
    end
    add("TRAIN_CTRL", `FMP_REG_TRAIN_CTRL,
        `RST(TRAIN_CTRL, START) | `RST(TRAIN_CTRL, PROGRAM) | `RST(TRAIN_CTRL, LANES),
        `MSK(TRAIN_CTRL, PROGRAM) | `MSK(TRAIN_CTRL, LANES), K_RW);
    add("TRAIN_ERR", `FMP_REG_TRAIN_ERR, `RST(TRAIN_ERR, LANES), `MSK(TRAIN_ERR, LANES), K_W1C);
    add("FSP_SWITCH", `FMP_REG_FSP_SWITCH, `RST(FSP_SWITCH, FSP) | `RST(FSP_SWITCH, GO),
        `MSK(FSP_SWITCH, FSP), K_RW);
  endfunction

  function automatic bit is_mapped(input int addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // apb master; every task starts and ends at a falling edge
  hook_t hook_kind;
  logic [31:0] hook_data;

  task automatic hook_on(input hook_t kind, input logic [31:0] data);
    case (kind)
      H_SAFE_POINT: safe_point = 1'b1;
      H_ERR_SET: err_set = data[`FMP_ERR_W-1:0];
      H_SAT: begin
        sat_valid = 1'b1;
        sat_lane = data[19:16];
        sat_group = data[13:12];
        sat_codes = data[8:0];
      end
      H_TRAIN_ERR: train_err_set = data[15:0];
      H_WIN_EVENT: win_event = 1'b1;
      H_LOWPOWER: begin
        lowpower_active = 1'b1;
        rdc_clk_en = 1'b0;
        osc_clk_en = 1'b0;
        seq_clk_en = 1'b0;
        vref_clk_en = 1'b0;
      end
      default: ;
    endcase
  endtask

  task automatic hook_off();
    safe_point = 1'b0;
    err_set = '0;
    sat_valid = 1'b0;
    train_err_set = '0;
    win_event = 1'b0;
    lowpower_active = 1'b0;
    rdc_clk_en = 1'b1;
    osc_clk_en = 1'b1;
    seq_clk_en = 1'b1;
    vref_clk_en = 1'b1;
  endtask

  task automatic apb(input bit write, input int addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, output int waits,
                     input hook_t hook = H_NONE, input logic [31:0] hdata = 32'd0);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[15:0];
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    if (hook != H_NONE) hook_on(hook, hdata);
    waits = 0;
    while (!pready) begin
      @(negedge clk);
      if (hook != H_NONE) hook_off();
      waits++;
      if (waits > TIMEOUT) begin
        check(1'b0, $sformatf("apb transfer to %h timed out", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    if (write) check(prdata === 32'd0, "prdata not zero on a write");
    @(negedge clk);
    if (hook != H_NONE) hook_off();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = $urandom();
    pwdata = $urandom();
  endtask

  task automatic write_reg(input int addr, input logic [31:0] data, input string what = "");
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, rdata, err, waits);
    check(!err, $sformatf("write %s %h refused", what, addr));
    check(waits == 0, $sformatf("write %s %h took %0d wait states", what, addr, waits));
  endtask

  task automatic read_reg(input int addr, output logic [31:0] data, input string what = "");
    bit err;
    int waits;
    apb(1'b0, addr, 32'd0, data, err, waits);
    check(!err, $sformatf("read %s %h refused", what, addr));
    check(waits == 0, $sformatf("read %s %h took %0d wait states", what, addr, waits));
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    read_reg(addr, data, what);
    check_value(data, want, $sformatf("read %s", what));
  endtask

  task automatic expect_refused(input bit write, input int addr, input logic [31:0] data,
                                input string what);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(write, addr, data, rdata, err, waits);
    check(err, $sformatf("%s not refused", what));
    check(rdata === 32'd0, $sformatf("%s returned %h", what, rdata));
    check(waits == 0, $sformatf("%s took %0d wait states", what, waits));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // active configuration from the model
  function automatic logic [31:0] model(input int addr);
    if (act.exists(addr)) return act[addr];
    return prog[addr];
  endfunction

  task automatic check_outputs(input string when);
    logic [31:0] ctrl;
    logic [31:0] train;
    ctrl = model(`FMP_REG_CTRL);
    train = model(`FMP_REG_TRAIN_CTRL);
    check_value(32'(cfg_init_done), `FLD(ctrl, CTRL, INIT_DONE), {when, " cfg_init_done"});
    check_value(32'(cfg_rdc_en), `FLD(ctrl, CTRL, RDC_EN), {when, " cfg_rdc_en"});
    check_value(32'(cfg_vref_en), `FLD(ctrl, CTRL, VREF_EN), {when, " cfg_vref_en"});
    check_value(32'(cfg_osc_en), `FLD(ctrl, CTRL, OSC_EN), {when, " cfg_osc_en"});
    check_value(32'(cfg_ch_en), `FLD(ctrl, CTRL, CH_EN), {when, " cfg_ch_en"});
    check_value(32'(cfg_boot_fsp), `FLD(ctrl, CTRL, BOOT_FSP), {when, " cfg_boot_fsp"});
    check_value(32'(cfg_phymstr_esc_en), `FLD(ctrl, CTRL, PHYMSTR_ESC_EN), {when, " cfg_phymstr_esc_en"});
    check_value(32'(cfg_refresh_align_en), `FLD(ctrl, CTRL, REFRESH_ALIGN_EN),
                {when, " cfg_refresh_align_en"});
    check_value(32'(cfg_ca_track_en), `FLD(ctrl, CTRL, CA_TRACK_EN), {when, " cfg_ca_track_en"});
    check_value(32'(cfg_ca_drift), `FLD(model(`FMP_REG_CA_TRACK), CA_TRACK, DRIFT), {when, " cfg_ca_drift"});
    check_value(32'(cfg_ca_max_exp), `FLD(model(`FMP_REG_CA_TRACK), CA_TRACK, MAX_EXP),
                {when, " cfg_ca_max_exp"});
    check_value(32'(cfg_ca_span), `FLD(model(`FMP_REG_CA_TRACK), CA_TRACK, SPAN), {when, " cfg_ca_span"});
    check_value(32'(cfg_ca_step), `FLD(model(`FMP_REG_CA_TRACK), CA_TRACK, STEP), {when, " cfg_ca_step"});
    check_value(32'(cfg_retrain_backoff), `FLD(model(`FMP_REG_RETRAIN), RETRAIN, BACKOFF),
                {when, " cfg_retrain_backoff"});
    check_value(32'(cfg_retrain_strikes), `FLD(model(`FMP_REG_RETRAIN), RETRAIN, STRIKES),
                {when, " cfg_retrain_strikes"});
    check_value(32'(cfg_retrain_age_max), `FLD(model(`FMP_REG_RETRAIN_AGE), RETRAIN_AGE, MAX),
                {when, " cfg_retrain_age_max"});
    check_value(32'(cfg_train_program), `FLD(train, TRAIN_CTRL, PROGRAM), {when, " cfg_train_program"});
    check_value(32'(cfg_train_lanes), `FLD(train, TRAIN_CTRL, LANES), {when, " cfg_train_lanes"});

    check_value(32'(cfg_tphyupd_resp), `FLD(model(`FMP_REG_T_PHYUPD_RESP), T_PHYUPD_RESP, CYCLES),
                {when, " cfg_tphyupd_resp"});
    for (int i = 0; i < 4; i++) begin
      check_value(32'(cfg_tphyupd_window[16*i+:16]),
                  `FLD(model(`FMP_REG_T_PHYUPD_TYPE + 4 * i), T_PHYUPD_TYPE, CYCLES),
                  $sformatf("%s cfg_tphyupd_window %0d", when, i));
    end
    check_value(32'(cfg_phyupd_code_type), `FLD(model(`FMP_REG_PHYUPD_SEL), PHYUPD_SEL, CODE_TYPE),
                {when, " cfg_phyupd_code_type"});
    check_value(32'(cfg_phyupd_meas_type), `FLD(model(`FMP_REG_PHYUPD_SEL), PHYUPD_SEL, MEAS_TYPE),
                {when, " cfg_phyupd_meas_type"});
    check_value(32'(cfg_tphymstr_resp), `FLD(model(`FMP_REG_T_PHYMSTR_RESP), T_PHYMSTR_RESP, CYCLES),
                {when, " cfg_tphymstr_resp"});
    check_value(32'(cfg_tphymstr_window),
                `FLD(model(`FMP_REG_T_PHYMSTR_WINDOW), T_PHYMSTR_WINDOW, CYCLES),
                {when, " cfg_tphymstr_window"});
    check_value(32'(cfg_retry_gap), `FLD(model(`FMP_REG_T_RETRY_GAP), T_RETRY_GAP, CYCLES),
                {when, " cfg_retry_gap"});
    check_value(32'(cfg_tctrlupd_min), `FLD(model(`FMP_REG_T_CTRLUPD), T_CTRLUPD, MIN),
                {when, " cfg_tctrlupd_min"});
    check_value(32'(cfg_tctrlupd_max), `FLD(model(`FMP_REG_T_CTRLUPD), T_CTRLUPD, MAX),
                {when, " cfg_tctrlupd_max"});
    check_value(32'(cfg_tlp_resp), `FLD(model(`FMP_REG_T_LP), T_LP, RESP), {when, " cfg_tlp_resp"});
    check_value(32'(cfg_lp_drain), `FLD(model(`FMP_REG_T_LP), T_LP, DRAIN), {when, " cfg_lp_drain"});
    check_value(32'(cfg_tinit_start), `FLD(model(`FMP_REG_T_INIT), T_INIT, START),
                {when, " cfg_tinit_start"});
    check_value(32'(cfg_tinit_complete), `FLD(model(`FMP_REG_T_INIT), T_INIT, COMPLETE),
                {when, " cfg_tinit_complete"});
    for (int i = 0; i < 16; i++) begin
      check_value(32'(cfg_tlp_wakeup[16*i+:16]),
                  `FLD(model(`FMP_REG_T_LP_WAKEUP + 4 * i), T_LP_WAKEUP, CYCLES),
                  $sformatf("%s cfg_tlp_wakeup %0d", when, i));
    end
    check_value(32'(cfg_age_soft), `FLD(model(`FMP_REG_AGE_SOFT), AGE_SOFT, CYCLES),
                {when, " cfg_age_soft"});
    check_value(32'(cfg_age_hard), `FLD(model(`FMP_REG_AGE_HARD), AGE_HARD, CYCLES),
                {when, " cfg_age_hard"});
    check_value(32'(cfg_age_max), `FLD(model(`FMP_REG_AGE_MAX), AGE_MAX, CYCLES), {when, " cfg_age_max"});
    check_value(32'(cfg_meas_age_hard), `FLD(model(`FMP_REG_MEAS_AGE_HARD), MEAS_AGE_HARD, CYCLES),
                {when, " cfg_meas_age_hard"});
    check_value(32'(cfg_read_latency), `FLD(model(`FMP_REG_READ_TIMING), READ_TIMING, LATENCY),
                {when, " cfg_read_latency"});
    check_value(32'(cfg_read_tolerance), `FLD(model(`FMP_REG_READ_TIMING), READ_TIMING, TOLERANCE),
                {when, " cfg_read_tolerance"});
    check_value(32'(cfg_rdc_threshold), `FLD(model(`FMP_REG_RDC_VOTE), RDC_VOTE, THRESHOLD),
                {when, " cfg_rdc_threshold"});
    check_value(32'(cfg_rdc_quiet), `FLD(model(`FMP_REG_RDC_VOTE), RDC_VOTE, QUIET),
                {when, " cfg_rdc_quiet"});
    check_value(32'(cfg_rdc_int_min), `FLD(model(`FMP_REG_RDC_INTERVAL), RDC_INTERVAL, MIN),
                {when, " cfg_rdc_int_min"});
    check_value(32'(cfg_rdc_int_max), `FLD(model(`FMP_REG_RDC_INTERVAL), RDC_INTERVAL, MAX),
                {when, " cfg_rdc_int_max"});
    check_value(32'(cfg_rdc_high_mark), `FLD(model(`FMP_REG_RDC_INTERVAL), RDC_INTERVAL, HIGH_MARK),
                {when, " cfg_rdc_high_mark"});
    check_value(32'(cfg_vref_threshold), `FLD(model(`FMP_REG_VREF_VOTE), VREF_VOTE, THRESHOLD),
                {when, " cfg_vref_threshold"});
    check_value(32'(cfg_vref_quiet), `FLD(model(`FMP_REG_VREF_VOTE), VREF_VOTE, QUIET),
                {when, " cfg_vref_quiet"});
    check_value(32'(cfg_vref_int_min), `FLD(model(`FMP_REG_VREF_INTERVAL), VREF_INTERVAL, MIN),
                {when, " cfg_vref_int_min"});
    check_value(32'(cfg_vref_int_max), `FLD(model(`FMP_REG_VREF_INTERVAL), VREF_INTERVAL, MAX),
                {when, " cfg_vref_int_max"});
    check_value(32'(cfg_vref_high_mark), `FLD(model(`FMP_REG_VREF_INTERVAL), VREF_INTERVAL, HIGH_MARK),
                {when, " cfg_vref_high_mark"});
    check_value(32'(cfg_osc_run), `FLD(model(`FMP_REG_OSC_RUN), OSC_RUN, CYCLES), {when, " cfg_osc_run"});
    check_value(cfg_osc_scale, `FLD(model(`FMP_REG_OSC_SCALE), OSC_SCALE, K), {when, " cfg_osc_scale"});
    check_value(32'(cfg_osc_coef), `FLD(model(`FMP_REG_OSC_FILTER), OSC_FILTER, COEF),
                {when, " cfg_osc_coef"});
    check_value(32'(cfg_osc_hysteresis), `FLD(model(`FMP_REG_OSC_FILTER), OSC_FILTER, HYSTERESIS),
                {when, " cfg_osc_hysteresis"});
    check_value(32'(cfg_osc_int_min), `FLD(model(`FMP_REG_OSC_INTERVAL), OSC_INTERVAL, MIN),
                {when, " cfg_osc_int_min"});
    check_value(32'(cfg_osc_int_max), `FLD(model(`FMP_REG_OSC_INTERVAL), OSC_INTERVAL, MAX),
                {when, " cfg_osc_int_max"});
    check_value(32'(cfg_osc_rate_mark), `FLD(model(`FMP_REG_OSC_INTERVAL), OSC_INTERVAL, RATE_MARK),
                {when, " cfg_osc_rate_mark"});
    check_value(32'(cfg_osc_lv_fsp), `FLD(model(`FMP_REG_OSC_LV), OSC_LV, FSP), {when, " cfg_osc_lv_fsp"});
    check_value(cfg_osc_lv_scale, `FLD(model(`FMP_REG_OSC_SCALE_LV), OSC_SCALE_LV, K),
                {when, " cfg_osc_lv_scale"});
    check_value(32'(cfg_osc_lv_coef), `FLD(model(`FMP_REG_OSC_FILTER_LV), OSC_FILTER_LV, COEF),
                {when, " cfg_osc_lv_coef"});
    check_value(32'(cfg_osc_lv_hysteresis), `FLD(model(`FMP_REG_OSC_FILTER_LV), OSC_FILTER_LV, HYSTERESIS),
                {when, " cfg_osc_lv_hysteresis"});
    check_value(32'(cfg_osc_lv_rate_mark), `FLD(model(`FMP_REG_OSC_RATE_LV), OSC_RATE_LV, RATE_MARK),
                {when, " cfg_osc_lv_rate_mark"});
    check_value(32'(cfg_train_range),
                {8'd0, 8'(`FLD(model(`FMP_REG_TRAIN_RANGE), TRAIN_RANGE, STEP)),
                 8'(`FLD(model(`FMP_REG_TRAIN_RANGE), TRAIN_RANGE, STOP)),
                 8'(`FLD(model(`FMP_REG_TRAIN_RANGE), TRAIN_RANGE, START))},
                {when, " cfg_train_range"});
    check_value(32'(cfg_train_vref),
                {8'd0, 8'(`FLD(model(`FMP_REG_TRAIN_VREF), TRAIN_VREF, STEP)),
                 8'(`FLD(model(`FMP_REG_TRAIN_VREF), TRAIN_VREF, STOP)),
                 8'(`FLD(model(`FMP_REG_TRAIN_VREF), TRAIN_VREF, START))},
                {when, " cfg_train_vref"});

    check_value(cfg_freq_map[31:0], model(`FMP_REG_FREQ_MAP), {when, " cfg_freq_map low"});
    check_value(cfg_freq_map[63:32], model(`FMP_REG_FREQ_MAP + 4), {when, " cfg_freq_map high"});
    check_value(cfg_freq_valid, model(`FMP_REG_FREQ_VALID), {when, " cfg_freq_valid"});
    check_value(cfg_refresh_match[31:0], model(`FMP_REG_REFRESH_MATCH), {when, " refresh_match low"});
    check_value(cfg_refresh_match[63:32], model(`FMP_REG_REFRESH_MATCH + 4), {when, " refresh_match high"});
    check_value(cfg_refresh_mask[31:0], model(`FMP_REG_REFRESH_MASK), {when, " refresh_mask low"});
    check_value(cfg_refresh_mask[63:32], model(`FMP_REG_REFRESH_MASK + 4), {when, " refresh_mask high"});
    check_value(cfg_rank_mask[31:0], model(`FMP_REG_RANK_MASK), {when, " rank_mask low"});
    check_value(cfg_rank_mask[63:32], model(`FMP_REG_RANK_MASK + 4), {when, " rank_mask high"});
    check_value(cfg_rank0_sel[31:0], model(`FMP_REG_RANK0_SEL), {when, " rank0_sel low"});
    check_value(cfg_rank0_sel[63:32], model(`FMP_REG_RANK0_SEL + 4), {when, " rank0_sel high"});
    check_value(cfg_rank1_sel[31:0], model(`FMP_REG_RANK1_SEL), {when, " rank1_sel low"});
    check_value(cfg_rank1_sel[63:32], model(`FMP_REG_RANK1_SEL + 4), {when, " rank1_sel high"});
    check_value(cfg_operand_mask[31:0], model(`FMP_REG_OPERAND_MASK), {when, " operand_mask low"});
    check_value(cfg_operand_mask[63:32], model(`FMP_REG_OPERAND_MASK + 4), {when, " operand_mask high"});
    check_value(32'(cfg_operand_shift), `FLD(model(`FMP_REG_OPERAND_SHIFT), OPERAND_SHIFT, SHIFT),
                {when, " cfg_operand_shift"});
    for (int i = 0; i < `FMP_NUM_SLOTS; i++) begin
      check_value(32'(cfg_slot_start[8*i+:8]), `FLD(model(`FMP_REG_SLOT + 4 * i), SLOT, START),
                  $sformatf("%s cfg_slot_start %0d", when, i));
      check_value(32'(cfg_slot_len[16*i+:16]), `FLD(model(`FMP_REG_SLOT + 4 * i), SLOT, LENGTH),
                  $sformatf("%s cfg_slot_len %0d", when, i));
    end
    check_value(32'(ind_target), `FLD(model(`FMP_REG_IND_ADDR), IND_ADDR, TARGET), {when, " ind_target"});
    check_value(32'(ind_index), `FLD(model(`FMP_REG_IND_ADDR), IND_ADDR, INDEX), {when, " ind_index"});
    for (int i = 0; i < 3; i++) begin
      check_value(ind_wdata[32*i+:32], model(`FMP_REG_IND_DATA + 4 * i), $sformatf("%s ind_wdata %0d", when, i));
    end
    check_value(32'(ind_mask), `FLD(model(`FMP_REG_IND_MASK), IND_MASK, CODES), {when, " ind_mask"});
  endtask

  // behavioural indirect targets
  logic [`FMP_IND_DATA_W-1:0] cmd_mem[`FMP_CMDTAB_DEPTH];
  logic [`FMP_IND_DATA_W-1:0] pattern_mem[`FMP_PAT_DEPTH];
  logic [`FMP_IND_DATA_W-1:0] pending_mem[256];
  logic [`FMP_IND_DATA_W-1:0] active_mem[256];
  logic [`FMP_CODES_PER_GROUP-1:0] code_write_mask;
  logic [`FMP_IND_DATA_W-1:0] results_mem[256];
  int target_delay = 0;
  int target_wait = 0;
  bit target_served = 1'b0;
  int ind_starts = 0;
  int done_cycle = -1;
  int ready_cycle = -1;
  logic ind_valid_seen = 1'b0;

  function automatic logic [`FMP_IND_DATA_W-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  always @(negedge clk) begin
    ind_cmd_done = 1'b0;
    ind_code_done = 1'b0;
    ind_train_done = 1'b0;
    ind_cmd_rdata = random_word();
    ind_code_rdata = random_word();
    ind_train_rdata = random_word();
    if (ind_valid && !ind_valid_seen) ind_starts++;
    ind_valid_seen = ind_valid;
    if (!ind_valid) begin
      target_wait = 0;
      target_served = 1'b0;
    end else if (!target_served) begin
      if (target_wait >= target_delay) begin
        target_served = 1'b1;
        done_cycle = cycle;
        case (ind_target)
          `FMP_IND_CMDTAB: begin
            ind_cmd_done = 1'b1;
            if (ind_write) cmd_mem[ind_index] = ind_wdata;
            else ind_cmd_rdata = cmd_mem[ind_index];
          end
          `FMP_IND_PATTERN: begin
            ind_cmd_done = 1'b1;
            if (ind_write) pattern_mem[ind_index] = ind_wdata;
            else ind_cmd_rdata = pattern_mem[ind_index];
          end
          `FMP_IND_CODE_PENDING: begin
            ind_code_done = 1'b1;
            if (ind_write) begin
              pending_mem[ind_index] = ind_wdata;
              code_write_mask = ind_mask;
            end
            else ind_code_rdata = pending_mem[ind_index];
          end
          `FMP_IND_CODE_ACTIVE: begin
            ind_code_done = 1'b1;
            check(!ind_write, "write reached the active codes");
            ind_code_rdata = active_mem[ind_index];
          end
          `FMP_IND_RESULTS: begin
            ind_train_done = 1'b1;
            check(!ind_write, "write reached the training results");
            ind_train_rdata = results_mem[ind_index];
          end
          default: check(1'b0, $sformatf("indirect access to target %0d", ind_target));
        endcase
      end else begin
        target_wait++;
      end
    end
    if (pready && psel && penable && pwrite && paddr == `FMP_REG_IND_CTRL && pwdata[1:0] != 2'b00)
      ready_cycle = cycle;
  end

  // indirect access through IND_ADDR, IND_DATA and IND_CTRL
  task automatic indirect(input bit write, input int target, input int index,
                          input logic [`FMP_IND_DATA_W-1:0] data, output int waits, output bit err);
    logic [31:0] rdata;
    write_reg(`FMP_REG_IND_ADDR, (32'(target) << `FMP_IND_ADDR_TARGET_LSB) |
              (32'(index) << `FMP_IND_ADDR_INDEX_LSB), "IND_ADDR");
    prog[`FMP_REG_IND_ADDR] = ((32'(target) << `FMP_IND_ADDR_TARGET_LSB) |
                               (32'(index) << `FMP_IND_ADDR_INDEX_LSB));
    if (write) begin
      for (int i = 0; i < 3; i++) begin
        write_reg(`FMP_REG_IND_DATA + 4 * i, data[32*i+:32], "IND_DATA");
        prog[`FMP_REG_IND_DATA + 4 * i] = data[32*i+:32];
      end
    end
    target_delay = $urandom_range(0, 5);
    apb(1'b1, `FMP_REG_IND_CTRL, write ? `MSK(IND_CTRL, WRITE) : `MSK(IND_CTRL, READ), rdata, err,
        waits);
  endtask

  // snapshot of every readable register and every output
  logic [31:0] snap_regs[int];
  logic [2047:0] snap_outputs;

  task automatic snapshot();
    logic [31:0] data;
    snap_regs.delete();
    foreach (regs[i]) begin
      read_reg(regs[i].addr, data, regs[i].name);
      snap_regs[regs[i].addr] = data;
    end
    snap_outputs = outputs_all;
  endtask

  task automatic check_unchanged(input string what);
    logic [31:0] data;
    foreach (regs[i]) begin
      read_reg(regs[i].addr, data, regs[i].name);
      check_value(data, snap_regs[regs[i].addr], $sformatf("%s changed %s", what, regs[i].name));
    end
    check(outputs_all === snap_outputs, $sformatf("%s changed an output", what));
  endtask

  // invalidation mask model, kept from the bus, safe_point and osc_clk_en by the commit rule
  localparam logic [`FMP_MAX_FSP-1:0] FSP_PRESENT = `FMP_MAX_FSP'((1 << NUM_FSP) - 1);

  typedef enum int {
    B_FLAG,
    B_NOMINAL,
    B_LOW_VOLTAGE,
    B_NOMINAL_UNUSED,
    B_LOW_VOLTAGE_UNUSED,
    B_EMPTY,
    B_ADDED,
    B_HELD,
    B_CONSUMED,
    B_COUNT
  } bank_event_t;

  logic [`FMP_MAX_FSP-1:0] bank_expected;
  logic [31:0] lv_programmed;
  logic [31:0] lv_active;
  logic [31:0] scale_programmed;
  logic [31:0] scale_active;
  logic [31:0] lv_scale_programmed;
  logic [31:0] lv_scale_active;
  bit commit_wanted;
  int bank_seen[B_COUNT];
  int bank_checks = 0;

  // per set point: a flag change, or a K change of the bank the new flag names
  function automatic logic [`FMP_MAX_FSP-1:0] bank_rule(
      input logic [31:0] flags_old, input logic [31:0] flags_new, input bit nominal_change,
      input bit low_voltage_change);
    logic [`FMP_MAX_FSP-1:0] result;
    result = '0;
    for (int fsp = 0; fsp < NUM_FSP; fsp++) begin
      if (flags_new[fsp] != flags_old[fsp]) result[fsp] = 1'b1;
      else if (flags_new[fsp] && low_voltage_change) result[fsp] = 1'b1;
      else if (!flags_new[fsp] && nominal_change) result[fsp] = 1'b1;
    end
    return result;
  endfunction

  always @(posedge clk) begin
    logic [`FMP_MAX_FSP-1:0] next;
    logic [`FMP_MAX_FSP-1:0] flags;
    logic [`FMP_MAX_FSP-1:0] concerned;
    bit commit;
    bit written;
    if (!rst_n) begin
      bank_expected = '0;
      lv_programmed = `FMP_OSC_LV_RESET;
      scale_programmed = `FMP_OSC_SCALE_RESET;
      lv_scale_programmed = `FMP_OSC_SCALE_LV_RESET;
      lv_active = lv_programmed;
      scale_active = scale_programmed;
      lv_scale_active = lv_scale_programmed;
      commit_wanted = 1'b0;
    end else begin
      bank_checks++;
      if (osc_bank_fsp !== bank_expected || osc_bank_change !== (bank_expected != '0)) begin
        errors++;
        $display("ERROR at cycle %0d: osc_bank_fsp %b osc_bank_change %b, expected %b", cycle,
                 osc_bank_fsp, osc_bank_change, bank_expected);
      end
      if (bank_expected != '0) bank_seen[osc_clk_en ? B_CONSUMED : B_HELD]++;

      commit = commit_wanted && safe_point;
      next = osc_clk_en ? '0 : bank_expected;
      if (commit) begin
        flags = lv_programmed[`FMP_MAX_FSP-1:0] & FSP_PRESENT;
        concerned = bank_rule(lv_active, lv_programmed, scale_programmed != scale_active,
                              lv_scale_programmed != lv_scale_active);
        if (((lv_programmed ^ lv_active) & FSP_PRESENT) != '0) bank_seen[B_FLAG]++;
        if (scale_programmed != scale_active) bank_seen[(flags != FSP_PRESENT) ? B_NOMINAL : B_NOMINAL_UNUSED]++;
        if (lv_scale_programmed != lv_scale_active) bank_seen[(flags != '0) ? B_LOW_VOLTAGE : B_LOW_VOLTAGE_UNUSED]++;
        if (concerned == '0) bank_seen[B_EMPTY]++;
        if (next != '0 && (concerned & ~next) != '0) bank_seen[B_ADDED]++;
        next |= concerned;
        lv_active = lv_programmed;
        scale_active = scale_programmed;
        lv_scale_active = lv_scale_programmed;
        commit_wanted = 1'b0;
      end

      written = psel && penable && pready && pwrite && !pslverr;
      if (written) begin
        case (paddr)
          `FMP_REG_OSC_LV: lv_programmed = pwdata & `FMP_OSC_LV_RW_MASK;
          `FMP_REG_OSC_SCALE: scale_programmed = pwdata & `FMP_OSC_SCALE_RW_MASK;
          `FMP_REG_OSC_SCALE_LV: lv_scale_programmed = pwdata & `FMP_OSC_SCALE_LV_RW_MASK;
          `FMP_REG_COMMIT: if (pwdata[`FMP_COMMIT_COMMIT_LSB]) commit_wanted = 1'b1;
          default: ;
        endcase
      end
      bank_expected = next;
    end
  end

  // tests
  task automatic test_reset();
    logic [31:0] data;
    int waits;

    // a transfer held through reset completes afterwards
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = `FMP_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    for (int i = 0; i < 8; i++) begin
      check(!pready && !pslverr && prdata === 32'd0, "apb response during reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    waits = 0;
    while (!pready && waits < TIMEOUT) begin
      @(negedge clk);
      waits++;
    end
    check(pready && !pslverr, "transfer held through reset did not complete");
    check_value(prdata, `RST(ID, ID), "ID after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // reset arriving in an access cycle holds the response
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = `FMP_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    rst_n = 1'b0;
    @(posedge clk);
    check(!pready && !pslverr && prdata === 32'd0, "apb response in the cycle reset arrives");
    idle(2);
    rst_n = 1'b1;
    waits = 0;
    while (!pready && waits < TIMEOUT) begin
      @(negedge clk);
      waits++;
    end
    check(pready && prdata === `RST(ID, ID), "transfer cut by reset did not complete");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // an access in the first cycle after reset
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    read_reg(`FMP_REG_ID, data, "ID in the first cycle after reset");
    check_value(data, `RST(ID, ID), "ID in the first cycle after reset");
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) begin
      expect_reg(regs[i].addr, regs[i].reset, $sformatf("reset %s", regs[i].name));
    end
    check_outputs("reset");
    check(!irq, "irq after reset");
    // every code of a word is written until firmware narrows the mask
    expect_reg(`FMP_REG_IND_MASK, 32'h0000_01ff, "IND_MASK reset selects all nine codes");
    check_value(32'(ind_mask), 32'h1ff, "ind_mask after reset");
  endtask

  task automatic test_read_back(input int rounds);
    logic [31:0] data;
    for (int round = 0; round < rounds; round++) begin
      foreach (regs[i]) begin
        if (regs[i].kind == K_RW || regs[i].kind == K_SHADOW) begin
          data = $urandom();
          if (regs[i].addr == `FMP_REG_TRAIN_CTRL) data &= ~`MSK(TRAIN_CTRL, START);
          if (regs[i].addr == `FMP_REG_FSP_SWITCH) data &= ~`MSK(FSP_SWITCH, GO);
          // a BOOT_FSP that the build lacks refuses the write
          if (regs[i].addr == `FMP_REG_CTRL) begin
            data[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W] = `FMP_CTRL_BOOT_FSP_W'($urandom_range(0, NUM_FSP - 1));
          end
          write_reg(regs[i].addr, data, regs[i].name);
          prog[regs[i].addr] = data & regs[i].rw;
        end
      end
      foreach (regs[i]) begin
        if (regs[i].kind == K_RW || regs[i].kind == K_SHADOW) begin
          expect_reg(regs[i].addr, prog[regs[i].addr], $sformatf("read back %s", regs[i].name));
        end
      end
      check_outputs($sformatf("read back round %0d", round));
    end
    check(ind_starts == 0, "plain writes started an indirect access");
  endtask

  // Writes of CTRL and the slot words wait while write_hold is high and land in the cycle it falls;
  // reads of them and writes of other registers do not wait.
  task automatic hold_write(input int addr, input logic [31:0] data, input int hold_cycles, input string what);
    logic [31:0] rdata;
    bit err;
    int waits;
    logic [31:0] old_value;
    old_value = prog[addr];
    write_hold = 1'b1;
    fork
      apb(1'b1, addr, data, rdata, err, waits);
      // the hold falls just after an edge, away from the master's sampling at the falling edge
      begin
        @(posedge clk);
        for (int cycle = 0; cycle < hold_cycles; cycle++) begin
          @(negedge clk);
          check(!pready, $sformatf("%s completed in held cycle %0d", what, cycle));
          check_outputs($sformatf("%s held %0d cycles", what, cycle));
          @(posedge clk);
        end
        #1;
        write_hold = 1'b0;
      end
    join
    check(!err, $sformatf("%s refused after the hold", what));
    check(waits == hold_cycles, $sformatf("%s waited %0d cycles for a hold of %0d", what, waits, hold_cycles));
    prog[addr] = data & reg_rw(addr);
    check(prog[addr] != old_value || data == old_value, $sformatf("%s did not change the model", what));
    expect_reg(addr, prog[addr], $sformatf("%s after the hold", what));
    check_outputs($sformatf("%s after the hold", what));
  endtask

  function automatic logic [31:0] reg_rw(input int addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) return regs[i].rw;
    end
    return 32'd0;
  endfunction

  task automatic test_hold();
    logic [31:0] data;
    logic [31:0] rdata;
    bit err;
    int waits;
    data = prog[`FMP_REG_CTRL] ^ (32'(1) << `FMP_CTRL_RDC_EN_LSB) ^ (32'(1) << `FMP_CTRL_OSC_EN_LSB);
    hold_write(`FMP_REG_CTRL, data, 1, "CTRL write under a one-cycle hold");
    data ^= 32'(1) << `FMP_CTRL_VREF_EN_LSB;
    hold_write(`FMP_REG_CTRL, data, 7, "CTRL write under a seven-cycle hold");
    for (int i = 0; i < `FMP_REG_SLOT_COUNT; i += 5) begin
      data = $urandom();
      hold_write(`FMP_REG_SLOT + i * `FMP_REG_SLOT_STRIDE, data, 1 + i % 4, $sformatf("SLOT%0d write", i));
    end

    // reads and other writes go through the hold
    write_hold = 1'b1;
    apb(1'b0, `FMP_REG_CTRL, 32'd0, rdata, err, waits);
    check(!err && waits == 0, "CTRL read waited under the hold");
    check_value(rdata, prog[`FMP_REG_CTRL], "CTRL read under the hold");
    data = $urandom();
    apb(1'b1, `FMP_REG_AGE_SOFT, data, rdata, err, waits);
    check(!err && waits == 0, "AGE_SOFT write waited under the hold");
    prog[`FMP_REG_AGE_SOFT] = data & reg_rw(`FMP_REG_AGE_SOFT);
    write_hold = 1'b0;
    expect_reg(`FMP_REG_AGE_SOFT, prog[`FMP_REG_AGE_SOFT], "AGE_SOFT after a write under the hold");
  endtask

  task automatic commit_now();
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
  endtask

  task automatic test_commit();
    logic [31:0] data;
    logic [31:0] rdata;
    bit err;
    int waits;
    int target;

    // nothing moves without a commit point
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      check_outputs("commit pending without safe point");
    end
    expect_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT pending");

    // the first safe point loads every active copy
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
    check_outputs("after commit");
    expect_reg(`FMP_REG_COMMIT, 32'd0, "COMMIT after commit point");

    // safe point alone does nothing
    foreach (regs[i]) begin
      if (regs[i].kind == K_SHADOW) begin
        data = $urandom();
        write_reg(regs[i].addr, data, regs[i].name);
        prog[regs[i].addr] = data & regs[i].rw;
      end
    end
    safe_point = 1'b1;
    idle(4);
    safe_point = 1'b0;
    check_outputs("safe point without request");

    // writing 0 requests nothing
    write_reg(`FMP_REG_COMMIT, 32'd0, "COMMIT zero");
    expect_reg(`FMP_REG_COMMIT, 32'd0, "COMMIT after writing 0");
    safe_point = 1'b1;
    idle(2);
    safe_point = 1'b0;
    check_outputs("commit written 0");

    // a write in the commit cycle waits for the next commit
    commit_now();
    check_outputs("second commit");
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    data = $urandom();
    apb(1'b1, `FMP_REG_T_LP, data, rdata, err, waits, H_SAFE_POINT);
    check(!err && waits == 0, "T_LP write in the commit cycle");
    prog[`FMP_REG_T_LP] = data & (`MSK(T_LP, RESP) | `MSK(T_LP, DRAIN));
    check_outputs("write in the commit cycle");
    expect_reg(`FMP_REG_COMMIT, 32'd0, "COMMIT after the commit cycle");
    expect_reg(`FMP_REG_T_LP, prog[`FMP_REG_T_LP], "T_LP programmed copy");
    commit_now();
    check_outputs("commit after the write");

    // a commit request in the commit cycle stays pending
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    target = `FMP_REG_AGE_MAX;
    data = $urandom();
    write_reg(target, data, "AGE_MAX");
    prog[target] = data & `MSK(AGE_MAX, CYCLES);
    apb(1'b1, `FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), rdata, err, waits, H_SAFE_POINT);
    foreach (act[addr]) act[addr] = prog[addr];
    check_outputs("commit requested in the commit cycle");
    expect_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT requested in the commit cycle");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    expect_reg(`FMP_REG_COMMIT, 32'd0, "COMMIT cleared");
  endtask

  task automatic test_errors();
    logic [31:0] data;
    bit err;
    int waits;
    int addr;
    int starts;
    logic [`FMP_IND_DATA_W-1:0] word;
    int holes[12];

    prog[`FMP_REG_CTRL] &= ~(`MSK(CTRL, RDC_EN) | `MSK(CTRL, OSC_EN) | `MSK(CTRL, VREF_EN));
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
    holes = '{16'h0040, 16'h00fc, 16'h01fc, 16'h017c, 16'h01c0, 16'h020c, 16'h0244, 16'h02c0,
              16'h0314, 16'h044c, 16'h0500, 16'hfffc};
    snapshot();
    starts = ind_starts;

    // unmapped and misaligned
    for (int i = 0; i < 200; i++) begin
      addr = $urandom_range(0, 16'hfffc) & ~3;
      if (i < 12) addr = holes[i];
      if (!is_mapped(addr) && !(addr >= `FMP_REG_SAT_LANE && addr < `FMP_REG_SAT_LANE + 64)) begin
        expect_refused(1'b0, addr, 32'd0, $sformatf("read of unmapped %h", addr));
        expect_refused(1'b1, addr, $urandom(), $sformatf("write of unmapped %h", addr));
      end
    end
    foreach (regs[i]) begin
      for (int low = 1; low < 4; low++) begin
        expect_refused(1'b0, regs[i].addr + low, 32'd0, $sformatf("misaligned read %s", regs[i].name));
        expect_refused(1'b1, regs[i].addr + low, 32'hffff_ffff,
                       $sformatf("misaligned write %s", regs[i].name));
      end
    end

    // read-only registers
    foreach (regs[i]) begin
      if (regs[i].kind == K_RO) begin
        expect_refused(1'b1, regs[i].addr, $urandom(), $sformatf("write of %s", regs[i].name));
      end
    end

    // lanes beyond the build
    for (int lane = NUM_LANES; lane < `FMP_REG_SAT_LANE_COUNT; lane++) begin
      addr = `FMP_REG_SAT_LANE + lane * `FMP_REG_SAT_LANE_STRIDE;
      expect_refused(1'b0, addr, 32'd0, $sformatf("read of SAT_LANE%0d", lane));
      expect_refused(1'b1, addr, 32'hffff_ffff, $sformatf("write of SAT_LANE%0d", lane));
    end

    // CTRL naming a set point the build lacks, before and after INIT_DONE
    for (int fsp = NUM_FSP; fsp < 4; fsp++) begin
      data = prog[`FMP_REG_CTRL] ^ `MSK(CTRL, INIT_DONE) ^ `MSK(CTRL, PHYMSTR_ESC_EN);
      data[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W] = `FMP_CTRL_BOOT_FSP_W'(fsp);
      expect_refused(1'b1, `FMP_REG_CTRL, data, $sformatf("CTRL with BOOT_FSP %0d", fsp));
      write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] | `MSK(CTRL, INIT_DONE), "CTRL");
      expect_refused(1'b1, `FMP_REG_CTRL, data | `MSK(CTRL, INIT_DONE),
                     $sformatf("CTRL with BOOT_FSP %0d after INIT_DONE", fsp));
      write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
    end
    check_unchanged("refused plain access");

    // indirect requests
    word = random_word();
    indirect(1'b1, `FMP_IND_CMDTAB, 0, word, waits, err);
    check(err == 0, "valid command table write refused");
    snapshot();
    starts = ind_starts;
    apb(1'b1, `FMP_REG_IND_CTRL, `MSK(IND_CTRL, WRITE) | `MSK(IND_CTRL, READ), data, err, waits);
    check(err && waits == 0, "IND_CTRL with WRITE and READ not refused");
    for (int target = 5; target < 16; target++) begin
      write_reg(`FMP_REG_IND_ADDR, 32'(target) << `FMP_IND_ADDR_TARGET_LSB, "IND_ADDR");
      apb(1'b1, `FMP_REG_IND_CTRL, `MSK(IND_CTRL, READ), data, err, waits);
      check(err && waits == 0, $sformatf("read of target %0d not refused", target));
      apb(1'b1, `FMP_REG_IND_CTRL, `MSK(IND_CTRL, WRITE), data, err, waits);
      check(err && waits == 0, $sformatf("write of target %0d not refused", target));
    end

    // index ranges
    for (int i = 0; i < 60; i++) begin
      int target;
      int index;
      bit bad;
      target = $urandom_range(0, 4);
      index = (i < 20) ? $urandom_range(0, 4095) : $urandom_range(0, 511);
      case (target)
        `FMP_IND_CMDTAB: bad = index >= `FMP_CMDTAB_DEPTH;
        `FMP_IND_PATTERN: bad = index >= `FMP_PAT_DEPTH;
        // group 3 is the CA word of the channel's first lane, for the code targets only
        default:
        bad = (index / 64 >= NUM_FSP) || ((index / 4) % 16 >= NUM_LANES) ||
            ((index % 4 == 3) && ((target == `FMP_IND_RESULTS) ||
                                  (((index / 4) % 16) % (NUM_RANKS * `FMP_BYTES_PER_CH) != 0)));
      endcase
      if (!bad) continue;
      indirect(1'b0, target, index, '0, waits, err);
      check(err && waits == 0, $sformatf("read of target %0d index %0d not refused", target, index));
      if (target <= `FMP_IND_CODE_PENDING) begin
        indirect(1'b1, target, index, random_word(), waits, err);
        check(err && waits == 0, $sformatf("write of target %0d index %0d not refused", target, index));
      end
    end

    // writes to read-only targets
    indirect(1'b1, `FMP_IND_CODE_ACTIVE, 0, random_word(), waits, err);
    check(err && waits == 0, "write to the active codes not refused");
    indirect(1'b1, `FMP_IND_RESULTS, 0, random_word(), waits, err);
    check(err && waits == 0, "write to the training results not refused");

    // table writes while tracking or training
    for (int cause = 0; cause < 4; cause++) begin
      for (int target = `FMP_IND_CMDTAB; target <= `FMP_IND_PATTERN; target++) begin
        case (cause)
          0: write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] | `MSK(CTRL, RDC_EN), "CTRL");
          1: write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] | `MSK(CTRL, OSC_EN), "CTRL");
          2: write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] | `MSK(CTRL, VREF_EN), "CTRL");
          default: train_busy = 1'b1;
        endcase
        indirect(1'b1, target, 1, random_word(), waits, err);
        check(err && waits == 0, $sformatf("table write refused for cause %0d target %0d", cause, target));
        train_busy = 1'b0;
        write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
      end
    end

    // set-point switch
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] | `MSK(CTRL, INIT_DONE), "CTRL");
    apb(1'b1, `FMP_REG_FSP_SWITCH, `MSK(FSP_SWITCH, GO), data, err, waits);
    check(err && waits == 0, "FSP_SWITCH.GO after INIT_DONE not refused");
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] & ~`MSK(CTRL, INIT_DONE), "CTRL");
    for (int fsp = NUM_FSP; fsp < 4; fsp++) begin
      apb(1'b1, `FMP_REG_FSP_SWITCH, `MSK(FSP_SWITCH, GO) | (32'(fsp) << `FMP_FSP_SWITCH_FSP_LSB),
          data, err, waits);
      check(err && waits == 0, $sformatf("FSP_SWITCH.GO to set point %0d not refused", fsp));
    end
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
    prog[`FMP_REG_IND_ADDR] = snap_regs[`FMP_REG_IND_ADDR];
    write_reg(`FMP_REG_IND_ADDR, prog[`FMP_REG_IND_ADDR], "IND_ADDR");
    for (int i = 0; i < 3; i++) begin
      prog[`FMP_REG_IND_DATA + 4 * i] = snap_regs[`FMP_REG_IND_DATA + 4 * i];
      write_reg(`FMP_REG_IND_DATA + 4 * i, prog[`FMP_REG_IND_DATA + 4 * i], "IND_DATA");
    end
    check(ind_starts == starts, "a refused request started an indirect access");
    check_unchanged("refused indirect access");
  endtask

  task automatic test_indirect();
    logic [`FMP_IND_DATA_W-1:0] word;
    logic [31:0] data;
    bit err;
    int waits;
    int index;
    int starts;

    prog[`FMP_REG_CTRL] &= ~(`MSK(CTRL, RDC_EN) | `MSK(CTRL, OSC_EN) | `MSK(CTRL, VREF_EN));
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
    for (int i = 0; i < `FMP_CMDTAB_DEPTH; i++) cmd_mem[i] = random_word();
    for (int i = 0; i < `FMP_PAT_DEPTH; i++) pattern_mem[i] = random_word();
    for (int i = 0; i < 256; i++) begin
      pending_mem[i] = random_word();
      active_mem[i] = random_word();
      results_mem[i] = random_word();
    end

    for (int i = 0; i < 80; i++) begin
      int target;
      bit write;
      target = $urandom_range(0, 4);
      write = (target <= `FMP_IND_CODE_PENDING) ? $urandom_range(0, 1) : 1'b0;
      case (target)
        `FMP_IND_CMDTAB: index = $urandom_range(0, `FMP_CMDTAB_DEPTH - 1);
        `FMP_IND_PATTERN: index = $urandom_range(0, `FMP_PAT_DEPTH - 1);
        default:
        index = $urandom_range(0, NUM_FSP - 1) * 64 + $urandom_range(0, NUM_LANES - 1) * 4 +
            $urandom_range(0, 2);
      endcase
      word = random_word();
      if (i % 3 == 0) begin
        prog[`FMP_REG_IND_MASK] = 32'($urandom_range(0, 511));
        write_reg(`FMP_REG_IND_MASK, prog[`FMP_REG_IND_MASK], "IND_MASK");
      end
      code_write_mask = 'x;
      starts = ind_starts;
      indirect(write, target, index, word, waits, err);
      check(!err, $sformatf("indirect %s of target %0d index %0d refused", write ? "write" : "read",
                            target, index));
      check(ind_starts == starts + 1, "indirect access did not raise ind_valid once");
      check(waits == target_delay + 2, $sformatf("indirect access took %0d waits, done after %0d",
                                                 waits, target_delay));
      check(ready_cycle == done_cycle + 1, "pready not in the cycle after done");
      if (write) begin
        case (target)
          `FMP_IND_CMDTAB: check(cmd_mem[index] === word, "command table word");
          `FMP_IND_PATTERN: check(pattern_mem[index] === word, "pattern word");
          default: begin
            check(pending_mem[index] === word, "code word");
            check_value(32'(code_write_mask), prog[`FMP_REG_IND_MASK], "mask of a code write");
          end
        endcase
      end else begin
        case (target)
          `FMP_IND_CMDTAB: word = cmd_mem[index];
          `FMP_IND_PATTERN: word = pattern_mem[index];
          `FMP_IND_CODE_PENDING: word = pending_mem[index];
          `FMP_IND_CODE_ACTIVE: word = active_mem[index];
          default: word = results_mem[index];
        endcase
        for (int w = 0; w < 3; w++) begin
          prog[`FMP_REG_IND_DATA + 4 * w] = word[32*w+:32];
          expect_reg(`FMP_REG_IND_DATA + 4 * w, word[32*w+:32], $sformatf("IND_DATA%0d after read", w));
        end
      end
      expect_reg(`FMP_REG_IND_CTRL, 32'd0, "IND_CTRL after the access");
      expect_reg(`FMP_REG_IND_MASK, prog[`FMP_REG_IND_MASK], "IND_MASK after the access");
    end

    // table reads are allowed while tracking
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL] | `MSK(CTRL, RDC_EN), "CTRL");
    train_busy = 1'b1;
    indirect(1'b0, `FMP_IND_CMDTAB, 7, '0, waits, err);
    check(!err, "command table read refused while tracking");
    train_busy = 1'b0;
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
    for (int w = 0; w < 3; w++) prog[`FMP_REG_IND_DATA + 4 * w] = cmd_mem[7][32*w+:32];

    // neither bit set
    starts = ind_starts;
    apb(1'b1, `FMP_REG_IND_CTRL, 32'hffff_fffc, data, err, waits);
    check(!err && waits == 0 && ind_starts == starts, "IND_CTRL without WRITE or READ");
    check_outputs("after indirect accesses");
  endtask

  task automatic test_sticky();
    logic [31:0] expected;
    logic [31:0] set;
    logic [31:0] clear;
    logic [31:0] rdata;
    logic [31:0] lanes[16];
    bit err;
    int waits;
    logic [31:0] err_mask;
    logic [`FMP_ERR_W-1:0] one;

    one = 1;
    err_mask = 32'd0;
    foreach (regs[i]) if (regs[i].addr == `FMP_REG_ERR_STATUS) err_mask = regs[i].rw;
    expected = 32'd0;

    // error status and interrupt
    write_reg(`FMP_REG_ERR_IRQ_EN, 32'd0, "ERR_IRQ_EN");
    prog[`FMP_REG_ERR_IRQ_EN] = 32'd0;
    for (int i = 0; i < 40; i++) begin
      set = $urandom() & $urandom();
      @(negedge clk);
      err_set = set[`FMP_ERR_W-1:0];
      @(negedge clk);
      err_set = '0;
      expected |= set & err_mask;
      expect_reg(`FMP_REG_ERR_STATUS, expected, "ERR_STATUS after set");
      clear = $urandom();
      write_reg(`FMP_REG_ERR_STATUS, clear, "ERR_STATUS clear");
      expected &= ~clear;
      expect_reg(`FMP_REG_ERR_STATUS, expected, "ERR_STATUS after clear");
    end

    // set and clear in one cycle
    set = err_mask;
    apb(1'b1, `FMP_REG_ERR_STATUS, 32'hffff_ffff, rdata, err, waits, H_ERR_SET, set);
    expect_reg(`FMP_REG_ERR_STATUS, err_mask, "ERR_STATUS set wins");
    expected = err_mask;

    // interrupt follows the enabled bits one cycle later
    for (int bit_index = 0; bit_index < `FMP_ERR_IRQ_EN_EN_W; bit_index++) begin
      write_reg(`FMP_REG_ERR_STATUS, 32'hffff_ffff, "ERR_STATUS clear all");
      write_reg(`FMP_REG_ERR_IRQ_EN, 32'd1 << bit_index, "ERR_IRQ_EN");
      idle(2);
      check(!irq, "irq with no status");
      err_set = one << ((bit_index + 1) % `FMP_ERR_IRQ_EN_EN_W);
      @(negedge clk);
      err_set = '0;
      idle(3);
      check(!irq, "irq from a disabled bit");
      err_set = one << bit_index;
      check(!irq, "irq in the cycle of the set pulse");
      @(negedge clk);
      err_set = '0;
      check(irq, "irq missing in the cycle the bit reads 1");
      idle(3);
      check(irq, "irq dropped");
      apb(1'b1, `FMP_REG_ERR_IRQ_EN, 32'd0, rdata, err, waits);
      check(!irq, "irq in the cycle after disable");
      write_reg(`FMP_REG_ERR_IRQ_EN, 32'd1 << bit_index, "ERR_IRQ_EN");
      check(irq, "irq after enable");
      apb(1'b1, `FMP_REG_ERR_STATUS, 32'd1 << bit_index, rdata, err, waits);
      check(!irq, "irq in the cycle after clear");
      write_reg(`FMP_REG_ERR_IRQ_EN, 32'd0, "ERR_IRQ_EN off");
    end
    write_reg(`FMP_REG_ERR_STATUS, 32'hffff_ffff, "ERR_STATUS clear all");
    prog[`FMP_REG_ERR_IRQ_EN] = 32'd0;

    // saturation flags
    foreach (lanes[i]) lanes[i] = 32'd0;
    for (int i = 0; i < 60; i++) begin
      int lane;
      int group;
      logic [8:0] codes;
      lane = $urandom_range(0, 15);
      group = $urandom_range(0, 3);
      codes = $urandom();
      @(negedge clk);
      sat_valid = 1'b1;
      sat_lane = lane[3:0];
      sat_group = group[1:0];
      sat_codes = codes;
      @(negedge clk);
      sat_valid = 1'b0;
      if (lane < NUM_LANES && group < 3) lanes[lane] |= 32'(codes) << (9 * group);
      if (lane < NUM_LANES) begin
        expect_reg(`FMP_REG_SAT_LANE + 4 * lane, lanes[lane], $sformatf("SAT_LANE%0d", lane));
        if (i % 3 == 0) begin
          clear = $urandom();
          write_reg(`FMP_REG_SAT_LANE + 4 * lane, clear, "SAT_LANE clear");
          lanes[lane] &= ~clear;
        end
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      expect_reg(`FMP_REG_SAT_LANE + 4 * lane, lanes[lane], $sformatf("SAT_LANE%0d", lane));
    end
    apb(1'b1, `FMP_REG_SAT_LANE, 32'hffff_ffff, rdata, err, waits, H_SAT,
        (32'd0 << 16) | (32'(`FMP_GROUP_WR) << 12) | 32'h1a5);
    expect_reg(`FMP_REG_SAT_LANE, 32'h1a5 << 9, "SAT_LANE set wins");
    write_reg(`FMP_REG_SAT_LANE, 32'hffff_ffff, "SAT_LANE clear");
    lanes[0] = 32'd0;
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      expect_reg(`FMP_REG_SAT_LANE + 4 * lane, lanes[lane], $sformatf("SAT_LANE%0d untouched", lane));
    end

    // training failures
    expected = 32'd0;
    for (int i = 0; i < 20; i++) begin
      set = $urandom() & $urandom() & 32'hffff;
      @(negedge clk);
      train_err_set = set[15:0];
      @(negedge clk);
      train_err_set = '0;
      expected |= set;
      expect_reg(`FMP_REG_TRAIN_ERR, expected, "TRAIN_ERR after set");
      clear = $urandom();
      write_reg(`FMP_REG_TRAIN_ERR, clear, "TRAIN_ERR clear");
      expected &= ~clear & 32'hffff;
      expect_reg(`FMP_REG_TRAIN_ERR, expected, "TRAIN_ERR after clear");
    end
    apb(1'b1, `FMP_REG_TRAIN_ERR, 32'hffff_ffff, rdata, err, waits, H_TRAIN_ERR, 32'h8001);
    expect_reg(`FMP_REG_TRAIN_ERR, 32'h8001, "TRAIN_ERR set wins");
    write_reg(`FMP_REG_TRAIN_ERR, 32'hffff_ffff, "TRAIN_ERR clear");
  endtask

  task automatic test_counters();
    int count[6];
    int addr[6];
    logic [31:0] rdata;
    bit err;
    int waits;

    addr = '{`FMP_REG_WIN_COUNT, `FMP_REG_LP_CYCLES, `FMP_REG_RDC_CG_LOW, `FMP_REG_OSC_CG_LOW,
             `FMP_REG_SEQ_CG_LOW, `FMP_REG_VREF_CG_LOW};
    for (int i = 0; i < 6; i++) begin
      write_reg(addr[i], $urandom(), "counter clear");
      count[i] = 0;
    end
    for (int i = 0; i < 300; i++) begin
      @(negedge clk);
      win_event = $urandom_range(0, 2) == 0;
      lowpower_active = $urandom_range(0, 1);
      rdc_clk_en = $urandom_range(0, 1);
      osc_clk_en = $urandom_range(0, 1);
      seq_clk_en = $urandom_range(0, 1);
      vref_clk_en = $urandom_range(0, 1);
      count[0] += win_event;
      count[1] += lowpower_active;
      count[2] += lowpower_active & !rdc_clk_en;
      count[3] += lowpower_active & !osc_clk_en;
      count[4] += lowpower_active & !seq_clk_en;
      count[5] += lowpower_active & !vref_clk_en;
    end
    @(negedge clk);
    hook_off();
    for (int i = 0; i < 6; i++) expect_reg(addr[i], count[i], $sformatf("counter %0d", i));

    // any write clears, an event in the same cycle included
    apb(1'b1, addr[0], 32'd0, rdata, err, waits, H_WIN_EVENT);
    expect_reg(addr[0], 32'd0, "WIN_COUNT cleared with an event");
    for (int i = 1; i < 6; i++) begin
      apb(1'b1, addr[i], $urandom(), rdata, err, waits, H_LOWPOWER);
      expect_reg(addr[i], 32'd0, $sformatf("counter %0d cleared with an event", i));
    end
    for (int i = 0; i < 6; i++) begin
      if (i == 0) expect_reg(addr[i], 32'd0, "WIN_COUNT");
    end

    // events during a read are counted by the time of the next read
    apb(1'b0, addr[0], 32'd0, rdata, err, waits, H_WIN_EVENT);
    check_value(rdata, 32'd0, "WIN_COUNT read in its event cycle");
    expect_reg(addr[0], 32'd1, "WIN_COUNT after the event");

    // saturation
    @(negedge clk);
    force dut.u_status.counter_reg = {6{32'hffff_fffd}};
    @(negedge clk);
    release dut.u_status.counter_reg;
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      hook_on(H_WIN_EVENT, 32'd0);
      hook_on(H_LOWPOWER, 32'd0);
      @(negedge clk);
      hook_off();
    end
    for (int i = 0; i < 6; i++) expect_reg(addr[i], 32'hffff_ffff, $sformatf("counter %0d saturated", i));
    for (int i = 0; i < 6; i++) write_reg(addr[i], 32'd0, "counter clear");
  endtask

  task automatic test_live();
    logic [31:0] data;
    logic [31:0] expected;
    int seen;
    logic [31:0] rdata;
    bit err;
    int waits;

    // status inputs
    for (int i = 0; i < 20; i++) begin
      owner = $urandom();
      cur_fsp = $urandom();
      fsp_valid = $urandom();
      train_busy = $urandom();
      inj_busy = $urandom();
      rdc_interval = $urandom();
      osc_interval = $urandom();
      vref_interval = $urandom();
      vref_hold = $urandom();
      lane_dirty = $urandom();
      lane_inflight = $urandom();
      worst_latency = $urandom();
      expected = (32'(owner) << `FMP_STATUS_OWNER_LSB) | (32'(cur_fsp) << `FMP_STATUS_CUR_FSP_LSB) |
          (32'(fsp_valid) << `FMP_STATUS_FSP_VALID_LSB) |
          (32'(train_busy) << `FMP_STATUS_TRAIN_BUSY_LSB) |
          (32'(inj_busy) << `FMP_STATUS_INJ_BUSY_LSB) |
          (32'(rdc_interval) << `FMP_STATUS_RDC_INTERVAL_LSB) |
          (32'(osc_interval) << `FMP_STATUS_OSC_INTERVAL_LSB);
      expect_reg(`FMP_REG_STATUS, expected, "STATUS");
      expect_reg(`FMP_REG_VREF_STATUS, (32'(vref_interval) << `FMP_VREF_STATUS_INTERVAL_LSB) |
                 (32'(vref_hold) << `FMP_VREF_STATUS_HOLD_LSB), "VREF_STATUS");
      expect_reg(`FMP_REG_LANE_STATE, (32'(lane_inflight) << `FMP_LANE_STATE_IN_FLIGHT_LSB) |
                 (32'(lane_dirty) << `FMP_LANE_STATE_DIRTY_LSB), "LANE_STATE");
      expect_reg(`FMP_REG_WORST_LATENCY, 32'(worst_latency) << `FMP_WORST_LATENCY_CYCLES_LSB,
                 "WORST_LATENCY");
      expect_reg(`FMP_REG_TRAIN_CTRL, prog[`FMP_REG_TRAIN_CTRL] |
                 (32'(train_busy) << `FMP_TRAIN_CTRL_START_LSB), "TRAIN_CTRL.START");
    end
    owner = `FMP_STATUS_OWNER_RESET;
    cur_fsp = '0;
    fsp_valid = '0;
    train_busy = 1'b0;
    inj_busy = 1'b0;
    rdc_interval = '0;
    osc_interval = '0;
    vref_interval = '0;
    vref_hold = '0;
    lane_dirty = '0;
    lane_inflight = '0;

    // worst latency clear is one pulse after a write of 1
    seen = 0;
    fork
      begin
        repeat (6) begin
          @(negedge clk);
          if (worst_latency_clear) seen++;
        end
      end
      write_reg(`FMP_REG_WORST_LATENCY, `MSK(WORST_LATENCY, CLEAR), "WORST_LATENCY clear");
    join
    check(seen == 1, $sformatf("worst_latency_clear pulsed %0d cycles", seen));
    seen = 0;
    fork
      begin
        repeat (6) begin
          @(negedge clk);
          if (worst_latency_clear) seen++;
        end
      end
      write_reg(`FMP_REG_WORST_LATENCY, ~`MSK(WORST_LATENCY, CLEAR), "WORST_LATENCY no clear");
    join
    check(seen == 0, "worst_latency_clear without CLEAR");

    // training start
    seen = 0;
    fork
      begin
        repeat (6) begin
          @(negedge clk);
          if (train_start) seen++;
        end
      end
      begin
        data = prog[`FMP_REG_TRAIN_CTRL] | `MSK(TRAIN_CTRL, START);
        write_reg(`FMP_REG_TRAIN_CTRL, data, "TRAIN_CTRL start");
      end
    join
    check(seen == 1, $sformatf("train_start pulsed %0d cycles", seen));
    seen = 0;
    fork
      begin
        repeat (6) begin
          @(negedge clk);
          if (train_start) seen++;
        end
      end
      write_reg(`FMP_REG_TRAIN_CTRL, prog[`FMP_REG_TRAIN_CTRL], "TRAIN_CTRL no start");
    join
    check(seen == 0, "train_start without START");
    check_outputs("after live registers");

    // the set-point switch is accepted before INIT_DONE
    prog[`FMP_REG_CTRL] &= ~`MSK(CTRL, INIT_DONE);
    write_reg(`FMP_REG_CTRL, prog[`FMP_REG_CTRL], "CTRL");
    seen = 0;
    fork
      begin
        repeat (6) begin
          @(negedge clk);
          if (fsp_switch_go) begin
            seen++;
            check(fsp_switch_fsp == `FMP_FSP_W'(NUM_FSP - 1), "fsp_switch_fsp");
          end
        end
      end
      write_reg(`FMP_REG_FSP_SWITCH, `MSK(FSP_SWITCH, GO) | (32'(NUM_FSP - 1) << `FMP_FSP_SWITCH_FSP_LSB),
                "FSP_SWITCH.GO");
    join
    check(seen == 1, $sformatf("fsp_switch_go pulsed %0d cycles", seen));
    prog[`FMP_REG_FSP_SWITCH] = 32'(NUM_FSP - 1) << `FMP_FSP_SWITCH_FSP_LSB;
    // GO reads 1 while the switch model is busy, then 0
    expect_reg(`FMP_REG_FSP_SWITCH, prog[`FMP_REG_FSP_SWITCH] | `MSK(FSP_SWITCH, GO), "FSP_SWITCH busy");
    repeat (SWITCH_CYCLES + 2) @(posedge clk);
    expect_reg(`FMP_REG_FSP_SWITCH, prog[`FMP_REG_FSP_SWITCH], "FSP_SWITCH");
  endtask

  // command/address tracking: live status, request pulses, commit_done, START with a retrain
  task automatic test_retrain();
    logic [31:0] data;
    logic [31:0] want;
    int seen;
    int waits;
    bit err;
    logic [3:0] bits;

    for (int i = 0; i < 20; i++) begin
      ca_dirty = 4'($urandom);
      ca_inflight = 4'($urandom);
      retrain_due = 4'($urandom);
      retrain_disarmed = 4'($urandom);
      retrain_strikes = 16'($urandom);
      retrain_busy = 1'($urandom);
      retrain_nofit = 1'($urandom);
      retrain_fw_held = 1'($urandom);
      expect_reg(`FMP_REG_CA_STATE, (32'(ca_dirty) << `FMP_CA_STATE_DIRTY_LSB) |
                 (32'(ca_inflight) << `FMP_CA_STATE_IN_FLIGHT_LSB), "CA_STATE");
      want = (32'(retrain_due) << `FMP_RETRAIN_STATUS_DUE_LSB) |
          (32'(retrain_disarmed) << `FMP_RETRAIN_STATUS_DISARMED_LSB) |
          (32'(retrain_busy) << `FMP_RETRAIN_STATUS_BUSY_LSB) |
          (32'(retrain_nofit) << `FMP_RETRAIN_STATUS_NOFIT_LSB) |
          (32'(retrain_fw_held) << `FMP_RETRAIN_STATUS_FW_HELD_LSB);
      expect_reg(`FMP_REG_RETRAIN_STATUS, want, "RETRAIN_STATUS");
      expect_reg(`FMP_REG_STRIKE_COUNT, 32'(retrain_strikes), "STRIKE_COUNT");
    end
    ca_dirty = '0;
    ca_inflight = '0;
    retrain_due = '0;
    retrain_disarmed = '0;
    retrain_strikes = '0;
    retrain_busy = 1'b0;
    retrain_nofit = 1'b0;
    retrain_fw_held = 1'b0;

    // REQ and ARM pulse once with the written bits and read 0
    for (int i = 0; i < 8; i++) begin
      logic [3:0] req_seen = '0;
      logic [3:0] arm_seen = '0;
      data = 32'($urandom);
      seen = 0;
      fork
        begin
          repeat (6) begin
            @(negedge clk);
            if (retrain_req != 0 || retrain_arm != 0) begin
              seen++;
              req_seen = retrain_req;
              arm_seen = retrain_arm;
            end
          end
        end
        write_reg(`FMP_REG_RETRAIN_CTRL, data, "RETRAIN_CTRL");
      join
      bits = 4'(data >> `FMP_RETRAIN_CTRL_REQ_LSB) | 4'(data >> `FMP_RETRAIN_CTRL_ARM_LSB);
      check(seen == (bits != 0), $sformatf("RETRAIN_CTRL pulses %0d", seen));
      check(req_seen == 4'(data >> `FMP_RETRAIN_CTRL_REQ_LSB) &&
            arm_seen == 4'(data >> `FMP_RETRAIN_CTRL_ARM_LSB), "RETRAIN_CTRL pulse bits");
      expect_reg(`FMP_REG_RETRAIN_CTRL, 32'd0, "RETRAIN_CTRL reads 0");
    end

    // commit_done: once, in the first cycle the new active values show
    write_model(`FMP_REG_CA_TRACK, $urandom(), "CA_TRACK");
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    seen = 0;
    repeat (3) begin
      @(negedge clk);
      check(!commit_done, "commit_done before the safe point");
    end
    check(!commit_done, "commit_done in the load cycle");
    safe_point = 1'b1;
    foreach (act[addr]) act[addr] = prog[addr];
    repeat (4) begin
      @(negedge clk);
      safe_point = 1'b0;
      if (commit_done) begin
        seen++;
        check_value(32'(cfg_ca_span), `FLD(act[`FMP_REG_CA_TRACK], CA_TRACK, SPAN),
                    "cfg_ca_span with commit_done");
      end
    end
    check(seen == 1, $sformatf("commit_done pulsed %0d cycles", seen));

    // START reads a firmware program, not a retrain alone
    data = prog[`FMP_REG_TRAIN_CTRL];
    train_busy = 1'b1;
    retrain_active = 1'b1;
    expect_reg(`FMP_REG_TRAIN_CTRL, data, "TRAIN_CTRL during a retrain");
    retrain_fw_held = 1'b1;
    expect_reg(`FMP_REG_TRAIN_CTRL, data | `MSK(TRAIN_CTRL, START), "TRAIN_CTRL with a held START");
    retrain_fw_held = 1'b0;
    retrain_active = 1'b0;
    expect_reg(`FMP_REG_TRAIN_CTRL, data | `MSK(TRAIN_CTRL, START), "TRAIN_CTRL firmware program");
    train_busy = 1'b0;
    expect_reg(`FMP_REG_TRAIN_CTRL, data, "TRAIN_CTRL idle");

    // a START written during a retrain is still given to the scheduler
    retrain_active = 1'b1;
    train_busy = 1'b1;
    seen = 0;
    fork
      begin
        repeat (6) begin
          @(negedge clk);
          if (train_start) seen++;
        end
      end
      write_reg(`FMP_REG_TRAIN_CTRL, data | `MSK(TRAIN_CTRL, START), "TRAIN_CTRL start in a retrain");
    join
    check(seen == 1, "START during a retrain not passed on");
    retrain_active = 1'b0;
    train_busy = 1'b0;

    // CA words are indexed at their channel's first lane only
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int offset = 0; offset < 2; offset++) begin
        int index = (ch * NUM_RANKS * `FMP_BYTES_PER_CH + offset) * 4 + 3;
        indirect(1'b0, `FMP_IND_CODE_PENDING, index, '0, waits, err);
        check(err == (offset != 0), $sformatf("CA index %0d refused %0d", index, err));
        if (!err) begin
          for (int w = 0; w < 3; w++) prog[`FMP_REG_IND_DATA + 4 * w] = pending_mem[index][32*w+:32];
        end
      end
    end
  endtask

  task automatic test_random(input int count);
    logic [31:0] data;
    logic [31:0] rdata;
    bit err;
    int waits;
    int index;
    for (int i = 0; i < count; i++) begin
      index = $urandom_range(0, regs.size() - 1);
      if (!(regs[index].kind inside {K_RW, K_SHADOW})) continue;
      if (regs[index].addr inside {`FMP_REG_TRAIN_CTRL, `FMP_REG_FSP_SWITCH}) continue;
      if ($urandom_range(0, 1)) begin
        bit refused;
        data = $urandom();
        refused = regs[index].addr == `FMP_REG_CTRL &&
            int'(data[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W]) >= NUM_FSP;
        apb(1'b1, regs[index].addr, data, rdata, err, waits);
        check(err == refused && waits == 0, {"random write ", regs[index].name});
        if (!refused) prog[regs[index].addr] = data & regs[index].rw;
      end else begin
        apb(1'b0, regs[index].addr, 32'd0, rdata, err, waits);
        check(!err && waits == 0, {"random read ", regs[index].name});
        check_value(rdata, prog[regs[index].addr], {"random read ", regs[index].name});
      end
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end
    commit_now();
    check_outputs("after random traffic");
  endtask

  // oscillator invalidation mask
  task automatic write_model(input int addr, input logic [31:0] data, input string what);
    write_reg(addr, data, what);
    foreach (regs[i]) if (regs[i].addr == addr) prog[addr] = data & regs[i].rw;
  endtask

  task automatic expect_bank(input logic [`FMP_MAX_FSP-1:0] want, input string what);
    check_value(32'(osc_bank_fsp), 32'(want), {what, " osc_bank_fsp"});
    check_value(32'(osc_bank_change), 32'(want != '0), {what, " osc_bank_change"});
  endtask

  // commit with the oscillator clock stopped, then hold, one enabled cycle and the clear
  task automatic bank_commit(input logic [`FMP_MAX_FSP-1:0] want, input string what);
    osc_clk_en = 1'b0;
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
    check_outputs(what);
    expect_bank(want, {what, " with the new active copies"});
    repeat ($urandom_range(1, 12)) begin
      @(negedge clk);
      expect_bank(want, {what, " held"});
    end
    osc_clk_en = 1'b1;
    @(negedge clk);
    osc_clk_en = 1'b0;
    expect_bank('0, {what, " after the clock ran"});
  endtask

  task automatic test_bank();
    logic [31:0] scale;
    logic [31:0] lv_scale;
    logic [31:0] rdata;
    logic [`FMP_MAX_FSP-1:0] absent;
    bit err;
    int waits;

    absent = ~FSP_PRESENT;
    osc_clk_en = 1'b1;
    @(negedge clk);
    write_model(`FMP_REG_OSC_LV, 32'd0, "OSC_LV");
    bank_commit(FSP_PRESENT & `FMP_MAX_FSP'(act[`FMP_REG_OSC_LV]), "flags cleared");
    scale = prog[`FMP_REG_OSC_SCALE];
    lv_scale = prog[`FMP_REG_OSC_SCALE_LV];

    // nothing changed
    bank_commit('0, "empty commit");
    write_model(`FMP_REG_OSC_LV, 32'd0, "OSC_LV");
    write_model(`FMP_REG_OSC_SCALE, scale, "OSC_SCALE");
    write_model(`FMP_REG_OSC_SCALE_LV, lv_scale, "OSC_SCALE_LV");
    bank_commit('0, "same values written");
    write_model(`FMP_REG_OSC_SCALE, ~scale, "OSC_SCALE");
    write_model(`FMP_REG_OSC_LV, 32'hf, "OSC_LV");
    write_model(`FMP_REG_OSC_SCALE, scale, "OSC_SCALE");
    write_model(`FMP_REG_OSC_LV, 32'd0, "OSC_LV");
    bank_commit('0, "changed and written back");

    // filter, hysteresis and rate marks of both banks
    write_model(`FMP_REG_OSC_FILTER, prog[`FMP_REG_OSC_FILTER] ^ 32'h0000_1234, "OSC_FILTER COEF");
    bank_commit('0, "nominal COEF");
    write_model(`FMP_REG_OSC_FILTER, prog[`FMP_REG_OSC_FILTER] ^ 32'h0005_0000, "OSC_FILTER HYSTERESIS");
    bank_commit('0, "nominal HYSTERESIS");
    write_model(`FMP_REG_OSC_INTERVAL, prog[`FMP_REG_OSC_INTERVAL] ^ `MSK(OSC_INTERVAL, RATE_MARK),
                "OSC_INTERVAL RATE_MARK");
    bank_commit('0, "nominal RATE_MARK");
    write_model(`FMP_REG_OSC_FILTER_LV, $urandom(), "OSC_FILTER_LV");
    write_model(`FMP_REG_OSC_RATE_LV, $urandom(), "OSC_RATE_LV");
    write_model(`FMP_REG_OSC_INTERVAL, $urandom(), "OSC_INTERVAL");
    write_model(`FMP_REG_OSC_RUN, $urandom(), "OSC_RUN");
    bank_commit('0, "low-voltage COEF, HYSTERESIS and RATE_MARK");

    // K of the nominal bank with every set point in it, then of the unused bank
    scale = scale + 32'd1;
    write_model(`FMP_REG_OSC_SCALE, scale, "OSC_SCALE");
    bank_commit(FSP_PRESENT, "nominal K, all set points nominal");
    lv_scale = lv_scale ^ 32'h8000_0000;
    write_model(`FMP_REG_OSC_SCALE_LV, lv_scale, "OSC_SCALE_LV");
    bank_commit('0, "low-voltage K, no low-voltage set point");

    // one low-voltage set point
    write_model(`FMP_REG_OSC_LV, 32'b0010, "OSC_LV");
    bank_commit(4'b0010, "set point 1 flagged");
    lv_scale = lv_scale + 32'd7;
    write_model(`FMP_REG_OSC_SCALE_LV, lv_scale, "OSC_SCALE_LV");
    bank_commit(4'b0010, "low-voltage K, set point 1 low-voltage");
    scale = scale ^ 32'h0001_0000;
    write_model(`FMP_REG_OSC_SCALE, scale, "OSC_SCALE");
    bank_commit(FSP_PRESENT & 4'b1101, "nominal K, set point 1 low-voltage");
    write_model(`FMP_REG_OSC_LV, 32'b0001, "OSC_LV");
    lv_scale = lv_scale - 32'd3;
    write_model(`FMP_REG_OSC_SCALE_LV, lv_scale, "OSC_SCALE_LV");
    bank_commit(4'b0011, "flag moved to set point 0 with a low-voltage K");
    write_model(`FMP_REG_OSC_LV, 32'b0000, "OSC_LV");
    lv_scale = lv_scale ^ 32'h0000_00f0;
    write_model(`FMP_REG_OSC_SCALE_LV, lv_scale, "OSC_SCALE_LV");
    bank_commit(4'b0001, "flag cleared with a low-voltage K");

    // every set point low-voltage, so the nominal bank is unused
    write_model(`FMP_REG_OSC_LV, 32'hf, "OSC_LV");
    bank_commit(FSP_PRESENT, "every set point flagged");
    scale = scale + 32'd100;
    write_model(`FMP_REG_OSC_SCALE, scale, "OSC_SCALE");
    bank_commit('0, "nominal K, no nominal set point");
    write_model(`FMP_REG_OSC_LV, FSP_PRESENT, "OSC_LV");
    bank_commit('0, "flags of absent set points cleared");
    write_model(`FMP_REG_OSC_LV, 32'hf, "OSC_LV");
    bank_commit('0, "flags of absent set points set");
    check(absent != '0 || NUM_FSP == `FMP_MAX_FSP, "absent set points");

    // a write in the cycle before the commit cycle is committed
    osc_clk_en = 1'b0;
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    write_model(`FMP_REG_OSC_LV, 32'hb, "OSC_LV");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
    check_outputs("write before the commit cycle");
    expect_bank(FSP_PRESENT & 4'b0100, "write before the commit cycle");
    osc_clk_en = 1'b1;
    @(negedge clk);
    expect_bank('0, "write before the commit cycle, consumed");

    // a write in the commit cycle waits for the next commit
    osc_clk_en = 1'b0;
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    lv_scale = lv_scale + 32'd1;
    apb(1'b1, `FMP_REG_OSC_SCALE_LV, lv_scale, rdata, err, waits, H_SAFE_POINT);
    check(!err && waits == 0, "OSC_SCALE_LV write in the commit cycle");
    osc_clk_en = 1'b0;
    prog[`FMP_REG_OSC_SCALE_LV] = lv_scale;
    check_outputs("OSC_SCALE_LV written in the commit cycle");
    expect_bank('0, "OSC_SCALE_LV written in the commit cycle");
    bank_commit(FSP_PRESENT & 4'b1011, "OSC_SCALE_LV at the next commit");

    // commits while the clock is stopped add up
    osc_clk_en = 1'b0;
    write_model(`FMP_REG_OSC_LV, 32'ha, "OSC_LV");
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
    expect_bank(FSP_PRESENT & 4'b0001, "first of two commits");
    lv_scale = lv_scale - 32'd1;
    write_model(`FMP_REG_OSC_SCALE_LV, lv_scale, "OSC_SCALE_LV");
    idle(5);
    expect_bank(FSP_PRESENT & 4'b0001, "between two commits");
    bank_commit(FSP_PRESENT & 4'b1011, "second of two commits");

    // the clock running in the commit cycle does not take the new mask
    write_model(`FMP_REG_OSC_LV, 32'h0, "OSC_LV");
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    osc_clk_en = 1'b1;
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    osc_clk_en = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
    expect_bank(FSP_PRESENT & 4'b1010, "clock running in the commit cycle");
    idle(3);
    expect_bank(FSP_PRESENT & 4'b1010, "clock running in the commit cycle, held");
    osc_clk_en = 1'b1;
    @(negedge clk);
    expect_bank('0, "clock running in the commit cycle, consumed");

    // with the clock running the mask shows for one cycle
    scale = scale ^ 32'h0f00_0000;
    write_model(`FMP_REG_OSC_SCALE, scale, "OSC_SCALE");
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    foreach (act[addr]) act[addr] = prog[addr];
    expect_bank(FSP_PRESENT, "clock running");
    @(negedge clk);
    expect_bank('0, "clock running, next cycle");

    // reset clears a pending mask
    osc_clk_en = 1'b0;
    write_model(`FMP_REG_OSC_LV, 32'h1, "OSC_LV");
    write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
    safe_point = 1'b1;
    @(negedge clk);
    safe_point = 1'b0;
    expect_bank(4'b0001, "before reset");
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    expect_bank('0, "after reset");
    foreach (regs[i]) begin
      if (regs[i].kind == K_RW || regs[i].kind == K_SHADOW) prog[regs[i].addr] = regs[i].reset;
      if (regs[i].kind == K_SHADOW) act[regs[i].addr] = regs[i].reset;
    end
    check_outputs("after reset");
    osc_clk_en = 1'b1;
  endtask

  // random writes of the oscillator words, with safe_point and osc_clk_en random in every cycle
  task automatic test_bank_random(input int count);
    int addrs[7];
    int addr;
    bit running;
    logic [31:0] data;

    addrs = '{`FMP_REG_OSC_LV, `FMP_REG_OSC_SCALE, `FMP_REG_OSC_SCALE_LV, `FMP_REG_OSC_FILTER,
              `FMP_REG_OSC_FILTER_LV, `FMP_REG_OSC_RATE_LV, `FMP_REG_OSC_INTERVAL};
    running = 1'b1;
    fork
      while (running) begin
        @(negedge clk);
        safe_point = $urandom_range(0, 3) == 0;
        osc_clk_en = $urandom_range(0, 4) == 0;
      end
      begin
        for (int i = 0; i < count; i++) begin
          addr = addrs[$urandom_range(0, 6)];
          case ($urandom_range(0, 3))
            0: data = prog[addr];
            1: data = prog[addr] ^ (32'd1 << $urandom_range(0, 31));
            default: data = $urandom();
          endcase
          write_model(addr, data, "oscillator word");
          if ($urandom_range(0, 2) == 0) write_reg(`FMP_REG_COMMIT, `MSK(COMMIT, COMMIT), "COMMIT");
          if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 20));
        end
        running = 1'b0;
      end
    join
    @(negedge clk);
    safe_point = 1'b0;
    osc_clk_en = 1'b1;
    commit_now();
    check_outputs("after random oscillator words");
    idle(2);
    expect_bank('0, "after random oscillator words");
  endtask

  int seed;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    build_table();
    foreach (regs[i]) begin
      if (regs[i].kind == K_RW || regs[i].kind == K_SHADOW) prog[regs[i].addr] = regs[i].reset;
      if (regs[i].kind == K_SHADOW) act[regs[i].addr] = regs[i].reset;
    end
    @(negedge clk);
    test_reset();
    test_reset_values();
    test_read_back(2);
    test_hold();
    test_commit();
    test_errors();
    test_indirect();
    test_sticky();
    test_counters();
    test_live();
    test_retrain();
    test_random(400);
    test_bank();
    test_bank_random(300);
    for (int i = 0; i < B_COUNT; i++) begin
      bank_event_t event_kind;
      event_kind = bank_event_t'(i);
      check(bank_seen[i] > 0, $sformatf("invalidation case %s not reached", event_kind.name()));
    end
    check(bank_checks > 0, "invalidation mask never compared");
    $display("%0d checks: %0d passed, %0d failed", checks, checks - errors, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d checks failed", errors);
    end
  end

  initial begin
    #2000000;
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
