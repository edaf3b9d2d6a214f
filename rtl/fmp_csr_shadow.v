`include "fmp_defs.vh"
`include "fmp_regs.vh"

module fmp_csr_shadow (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire [13:0] addr,
    input wire [31:0] wdata,
    input wire commit,
    output reg rd_hit,
    output reg [31:0] rd_data,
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
    output wire [8-1:0] cfg_rdc_threshold,
    output wire [8-1:0] cfg_rdc_quiet,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max,
    output wire [16-1:0] cfg_rdc_high_mark,
    output wire [`FMP_TIMER_W-1:0] cfg_osc_run,
    output wire [32-1:0] cfg_osc_scale,
    output wire [16-1:0] cfg_osc_coef,
    output wire [8-1:0] cfg_osc_hysteresis,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_min,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_osc_int_max,
    output wire [16-1:0] cfg_osc_rate_mark,
    output wire [23:0] cfg_train_range,
    output wire [23:0] cfg_train_vref
);

  // bits outside the fields are constant zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] programmed_t_phyupd_resp;
  wire [31:0] active_t_phyupd_resp;
  wire [31:0] programmed_phyupd_sel;
  wire [31:0] active_phyupd_sel;
  wire [31:0] programmed_t_phymstr_resp;
  wire [31:0] active_t_phymstr_resp;
  wire [31:0] programmed_t_phymstr_window;
  wire [31:0] active_t_phymstr_window;
  wire [31:0] programmed_t_retry_gap;
  wire [31:0] active_t_retry_gap;
  wire [31:0] programmed_t_ctrlupd;
  wire [31:0] active_t_ctrlupd;
  wire [31:0] programmed_t_lp;
  wire [31:0] active_t_lp;
  wire [31:0] programmed_t_init;
  wire [31:0] active_t_init;
  wire [31:0] programmed_age_soft;
  wire [31:0] active_age_soft;
  wire [31:0] programmed_age_hard;
  wire [31:0] active_age_hard;
  wire [31:0] programmed_age_max;
  wire [31:0] active_age_max;
  wire [31:0] programmed_meas_age_hard;
  wire [31:0] active_meas_age_hard;
  wire [31:0] programmed_read_timing;
  wire [31:0] active_read_timing;
  wire [31:0] programmed_rdc_vote;
  wire [31:0] active_rdc_vote;
  wire [31:0] programmed_rdc_interval;
  wire [31:0] active_rdc_interval;
  wire [31:0] programmed_osc_run;
  wire [31:0] active_osc_run;
  wire [31:0] programmed_osc_scale;
  wire [31:0] active_osc_scale;
  wire [31:0] programmed_osc_filter;
  wire [31:0] active_osc_filter;
  wire [31:0] programmed_osc_interval;
  wire [31:0] active_osc_interval;
  wire [31:0] programmed_train_range;
  wire [31:0] active_train_range;
  wire [31:0] programmed_train_vref;
  wire [31:0] active_train_vref;
  wire [`FMP_REG_T_PHYUPD_TYPE_COUNT*32-1:0] programmed_t_phyupd_type;
  wire [`FMP_REG_T_PHYUPD_TYPE_COUNT*32-1:0] active_t_phyupd_type;
  wire [`FMP_REG_T_LP_WAKEUP_COUNT*32-1:0] programmed_t_lp_wakeup;
  wire [`FMP_REG_T_LP_WAKEUP_COUNT*32-1:0] active_t_lp_wakeup;
  /* verilator lint_on UNUSEDSIGNAL */

  // array decode
  wire t_phyupd_type_hit = (addr >= `FMP_REG_T_PHYUPD_TYPE_WORD) && (addr <= `FMP_REG_T_PHYUPD_TYPE_LAST_WORD);
  wire [13:0] t_phyupd_type_index = addr - `FMP_REG_T_PHYUPD_TYPE_WORD;
  wire [`FMP_REG_T_PHYUPD_TYPE_COUNT-1:0] t_phyupd_type_select =
      {{(`FMP_REG_T_PHYUPD_TYPE_COUNT - 1){1'b0}}, t_phyupd_type_hit} << t_phyupd_type_index;

  wire t_lp_wakeup_hit = (addr >= `FMP_REG_T_LP_WAKEUP_WORD) && (addr <= `FMP_REG_T_LP_WAKEUP_LAST_WORD);
  wire [13:0] t_lp_wakeup_index = addr - `FMP_REG_T_LP_WAKEUP_WORD;
  wire [`FMP_REG_T_LP_WAKEUP_COUNT-1:0] t_lp_wakeup_select =
      {{(`FMP_REG_T_LP_WAKEUP_COUNT - 1){1'b0}}, t_lp_wakeup_hit} << t_lp_wakeup_index;

  // single registers
  fmp_csr_shadow_word #(
      .RESET(`FMP_T_PHYUPD_RESP_RESET),
      .MASK (`FMP_T_PHYUPD_RESP_RW_MASK)
  ) u_t_phyupd_resp (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_PHYUPD_RESP_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_phyupd_resp),
      .active(active_t_phyupd_resp)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_PHYUPD_SEL_RESET),
      .MASK (`FMP_PHYUPD_SEL_RW_MASK)
  ) u_phyupd_sel (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_PHYUPD_SEL_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_phyupd_sel),
      .active(active_phyupd_sel)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_PHYMSTR_RESP_RESET),
      .MASK (`FMP_T_PHYMSTR_RESP_RW_MASK)
  ) u_t_phymstr_resp (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_PHYMSTR_RESP_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_phymstr_resp),
      .active(active_t_phymstr_resp)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_PHYMSTR_WINDOW_RESET),
      .MASK (`FMP_T_PHYMSTR_WINDOW_RW_MASK)
  ) u_t_phymstr_window (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_PHYMSTR_WINDOW_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_phymstr_window),
      .active(active_t_phymstr_window)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_RETRY_GAP_RESET),
      .MASK (`FMP_T_RETRY_GAP_RW_MASK)
  ) u_t_retry_gap (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_RETRY_GAP_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_retry_gap),
      .active(active_t_retry_gap)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_CTRLUPD_RESET),
      .MASK (`FMP_T_CTRLUPD_RW_MASK)
  ) u_t_ctrlupd (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_CTRLUPD_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_ctrlupd),
      .active(active_t_ctrlupd)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_LP_RESET),
      .MASK (`FMP_T_LP_RW_MASK)
  ) u_t_lp (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_LP_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_lp),
      .active(active_t_lp)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_INIT_RESET),
      .MASK (`FMP_T_INIT_RW_MASK)
  ) u_t_init (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_T_INIT_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_t_init),
      .active(active_t_init)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_AGE_SOFT_RESET),
      .MASK (`FMP_AGE_SOFT_RW_MASK)
  ) u_age_soft (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_AGE_SOFT_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_age_soft),
      .active(active_age_soft)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_AGE_HARD_RESET),
      .MASK (`FMP_AGE_HARD_RW_MASK)
  ) u_age_hard (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_AGE_HARD_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_age_hard),
      .active(active_age_hard)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_AGE_MAX_RESET),
      .MASK (`FMP_AGE_MAX_RW_MASK)
  ) u_age_max (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_AGE_MAX_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_age_max),
      .active(active_age_max)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_MEAS_AGE_HARD_RESET),
      .MASK (`FMP_MEAS_AGE_HARD_RW_MASK)
  ) u_meas_age_hard (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_MEAS_AGE_HARD_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_meas_age_hard),
      .active(active_meas_age_hard)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_READ_TIMING_RESET),
      .MASK (`FMP_READ_TIMING_RW_MASK)
  ) u_read_timing (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_READ_TIMING_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_read_timing),
      .active(active_read_timing)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_RDC_VOTE_RESET),
      .MASK (`FMP_RDC_VOTE_RW_MASK)
  ) u_rdc_vote (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_RDC_VOTE_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_rdc_vote),
      .active(active_rdc_vote)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_RDC_INTERVAL_RESET),
      .MASK (`FMP_RDC_INTERVAL_RW_MASK)
  ) u_rdc_interval (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_RDC_INTERVAL_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_rdc_interval),
      .active(active_rdc_interval)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_RUN_RESET),
      .MASK (`FMP_OSC_RUN_RW_MASK)
  ) u_osc_run (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_OSC_RUN_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_osc_run),
      .active(active_osc_run)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_SCALE_RESET),
      .MASK (`FMP_OSC_SCALE_RW_MASK)
  ) u_osc_scale (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_OSC_SCALE_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_osc_scale),
      .active(active_osc_scale)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_FILTER_RESET),
      .MASK (`FMP_OSC_FILTER_RW_MASK)
  ) u_osc_filter (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_OSC_FILTER_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_osc_filter),
      .active(active_osc_filter)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_INTERVAL_RESET),
      .MASK (`FMP_OSC_INTERVAL_RW_MASK)
  ) u_osc_interval (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_OSC_INTERVAL_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_osc_interval),
      .active(active_osc_interval)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_TRAIN_RANGE_RESET),
      .MASK (`FMP_TRAIN_RANGE_RW_MASK)
  ) u_train_range (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_TRAIN_RANGE_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_train_range),
      .active(active_train_range)
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_TRAIN_VREF_RESET),
      .MASK (`FMP_TRAIN_VREF_RW_MASK)
  ) u_train_vref (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && (addr == `FMP_REG_TRAIN_VREF_WORD)),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed_train_vref),
      .active(active_train_vref)
  );

  // register arrays
  genvar i;

  generate
    for (i = 0; i < `FMP_REG_T_PHYUPD_TYPE_COUNT; i = i + 1) begin : g_t_phyupd_type
      localparam [`FMP_REG_T_PHYUPD_TYPE_COUNT*32-1:0] RESETS = `FMP_T_PHYUPD_TYPE_RESET_VEC;

      fmp_csr_shadow_word #(
          .RESET(RESETS[32*i+:32]),
          .MASK (`FMP_T_PHYUPD_TYPE_RW_MASK)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .write(write && t_phyupd_type_select[i]),
          .wdata(wdata),
          .commit(commit),
          .programmed(programmed_t_phyupd_type[32*i+:32]),
          .active(active_t_phyupd_type[32*i+:32])
      );
    end

    for (i = 0; i < `FMP_REG_T_LP_WAKEUP_COUNT; i = i + 1) begin : g_t_lp_wakeup
      localparam [`FMP_REG_T_LP_WAKEUP_COUNT*32-1:0] RESETS = `FMP_T_LP_WAKEUP_RESET_VEC;

      fmp_csr_shadow_word #(
          .RESET(RESETS[32*i+:32]),
          .MASK (`FMP_T_LP_WAKEUP_RW_MASK)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .write(write && t_lp_wakeup_select[i]),
          .wdata(wdata),
          .commit(commit),
          .programmed(programmed_t_lp_wakeup[32*i+:32]),
          .active(active_t_lp_wakeup[32*i+:32])
      );
    end

    for (i = 0; i < 4; i = i + 1) begin : g_tphyupd_window
      assign cfg_tphyupd_window[`FMP_TIMER_W*i+:`FMP_TIMER_W] =
          active_t_phyupd_type[32*i+`FMP_T_PHYUPD_TYPE_CYCLES_LSB+:`FMP_T_PHYUPD_TYPE_CYCLES_W];
    end

    for (i = 0; i < 16; i = i + 1) begin : g_tlp_wakeup
      assign cfg_tlp_wakeup[`FMP_TIMER_W*i+:`FMP_TIMER_W] =
          active_t_lp_wakeup[32*i+`FMP_T_LP_WAKEUP_CYCLES_LSB+:`FMP_T_LP_WAKEUP_CYCLES_W];
    end
  endgenerate

  // active fields
  assign cfg_tphyupd_resp = active_t_phyupd_resp[`FMP_T_PHYUPD_RESP_CYCLES_LSB+:`FMP_T_PHYUPD_RESP_CYCLES_W];
  assign cfg_phyupd_code_type = active_phyupd_sel[`FMP_PHYUPD_SEL_CODE_TYPE_LSB+:`FMP_PHYUPD_SEL_CODE_TYPE_W];
  assign cfg_phyupd_meas_type = active_phyupd_sel[`FMP_PHYUPD_SEL_MEAS_TYPE_LSB+:`FMP_PHYUPD_SEL_MEAS_TYPE_W];
  assign cfg_tphymstr_resp = active_t_phymstr_resp[`FMP_T_PHYMSTR_RESP_CYCLES_LSB+:`FMP_T_PHYMSTR_RESP_CYCLES_W];
  assign cfg_tphymstr_window = active_t_phymstr_window[`FMP_T_PHYMSTR_WINDOW_CYCLES_LSB+:`FMP_T_PHYMSTR_WINDOW_CYCLES_W];
  assign cfg_retry_gap = active_t_retry_gap[`FMP_T_RETRY_GAP_CYCLES_LSB+:`FMP_T_RETRY_GAP_CYCLES_W];
  assign cfg_tctrlupd_min = active_t_ctrlupd[`FMP_T_CTRLUPD_MIN_LSB+:`FMP_T_CTRLUPD_MIN_W];
  assign cfg_tctrlupd_max = active_t_ctrlupd[`FMP_T_CTRLUPD_MAX_LSB+:`FMP_T_CTRLUPD_MAX_W];
  assign cfg_tlp_resp = active_t_lp[`FMP_T_LP_RESP_LSB+:`FMP_T_LP_RESP_W];
  assign cfg_lp_drain = active_t_lp[`FMP_T_LP_DRAIN_LSB+:`FMP_T_LP_DRAIN_W];
  assign cfg_tinit_start = active_t_init[`FMP_T_INIT_START_LSB+:`FMP_T_INIT_START_W];
  assign cfg_tinit_complete = active_t_init[`FMP_T_INIT_COMPLETE_LSB+:`FMP_T_INIT_COMPLETE_W];
  assign cfg_age_soft = active_age_soft[`FMP_AGE_SOFT_CYCLES_LSB+:`FMP_AGE_SOFT_CYCLES_W];
  assign cfg_age_hard = active_age_hard[`FMP_AGE_HARD_CYCLES_LSB+:`FMP_AGE_HARD_CYCLES_W];
  assign cfg_age_max = active_age_max[`FMP_AGE_MAX_CYCLES_LSB+:`FMP_AGE_MAX_CYCLES_W];
  assign cfg_meas_age_hard = active_meas_age_hard[`FMP_MEAS_AGE_HARD_CYCLES_LSB+:`FMP_MEAS_AGE_HARD_CYCLES_W];
  assign cfg_read_latency = active_read_timing[`FMP_READ_TIMING_LATENCY_LSB+:`FMP_READ_TIMING_LATENCY_W];
  assign cfg_read_tolerance = active_read_timing[`FMP_READ_TIMING_TOLERANCE_LSB+:`FMP_READ_TIMING_TOLERANCE_W];
  assign cfg_rdc_threshold = active_rdc_vote[`FMP_RDC_VOTE_THRESHOLD_LSB+:`FMP_RDC_VOTE_THRESHOLD_W];
  assign cfg_rdc_quiet = active_rdc_vote[`FMP_RDC_VOTE_QUIET_LSB+:`FMP_RDC_VOTE_QUIET_W];
  assign cfg_rdc_int_min = active_rdc_interval[`FMP_RDC_INTERVAL_MIN_LSB+:`FMP_RDC_INTERVAL_MIN_W];
  assign cfg_rdc_int_max = active_rdc_interval[`FMP_RDC_INTERVAL_MAX_LSB+:`FMP_RDC_INTERVAL_MAX_W];
  assign cfg_rdc_high_mark = active_rdc_interval[`FMP_RDC_INTERVAL_HIGH_MARK_LSB+:`FMP_RDC_INTERVAL_HIGH_MARK_W];
  assign cfg_osc_run = active_osc_run[`FMP_OSC_RUN_CYCLES_LSB+:`FMP_OSC_RUN_CYCLES_W];
  assign cfg_osc_scale = active_osc_scale[`FMP_OSC_SCALE_K_LSB+:`FMP_OSC_SCALE_K_W];
  assign cfg_osc_coef = active_osc_filter[`FMP_OSC_FILTER_COEF_LSB+:`FMP_OSC_FILTER_COEF_W];
  assign cfg_osc_hysteresis = active_osc_filter[`FMP_OSC_FILTER_HYSTERESIS_LSB+:`FMP_OSC_FILTER_HYSTERESIS_W];
  assign cfg_osc_int_min = active_osc_interval[`FMP_OSC_INTERVAL_MIN_LSB+:`FMP_OSC_INTERVAL_MIN_W];
  assign cfg_osc_int_max = active_osc_interval[`FMP_OSC_INTERVAL_MAX_LSB+:`FMP_OSC_INTERVAL_MAX_W];
  assign cfg_osc_rate_mark = active_osc_interval[`FMP_OSC_INTERVAL_RATE_MARK_LSB+:`FMP_OSC_INTERVAL_RATE_MARK_W];
  assign cfg_train_range = {
    active_train_range[`FMP_TRAIN_RANGE_STEP_LSB+:`FMP_TRAIN_RANGE_STEP_W],
    active_train_range[`FMP_TRAIN_RANGE_STOP_LSB+:`FMP_TRAIN_RANGE_STOP_W],
    active_train_range[`FMP_TRAIN_RANGE_START_LSB+:`FMP_TRAIN_RANGE_START_W]
  };
  assign cfg_train_vref = {
    active_train_vref[`FMP_TRAIN_VREF_STEP_LSB+:`FMP_TRAIN_VREF_STEP_W],
    active_train_vref[`FMP_TRAIN_VREF_STOP_LSB+:`FMP_TRAIN_VREF_STOP_W],
    active_train_vref[`FMP_TRAIN_VREF_START_LSB+:`FMP_TRAIN_VREF_START_W]
  };

  // programmed copy read
  integer k;

  always @(*) begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (addr)
      `FMP_REG_T_PHYUPD_RESP_WORD: rd_data = programmed_t_phyupd_resp;
      `FMP_REG_PHYUPD_SEL_WORD: rd_data = programmed_phyupd_sel;
      `FMP_REG_T_PHYMSTR_RESP_WORD: rd_data = programmed_t_phymstr_resp;
      `FMP_REG_T_PHYMSTR_WINDOW_WORD: rd_data = programmed_t_phymstr_window;
      `FMP_REG_T_RETRY_GAP_WORD: rd_data = programmed_t_retry_gap;
      `FMP_REG_T_CTRLUPD_WORD: rd_data = programmed_t_ctrlupd;
      `FMP_REG_T_LP_WORD: rd_data = programmed_t_lp;
      `FMP_REG_T_INIT_WORD: rd_data = programmed_t_init;
      `FMP_REG_AGE_SOFT_WORD: rd_data = programmed_age_soft;
      `FMP_REG_AGE_HARD_WORD: rd_data = programmed_age_hard;
      `FMP_REG_AGE_MAX_WORD: rd_data = programmed_age_max;
      `FMP_REG_MEAS_AGE_HARD_WORD: rd_data = programmed_meas_age_hard;
      `FMP_REG_READ_TIMING_WORD: rd_data = programmed_read_timing;
      `FMP_REG_RDC_VOTE_WORD: rd_data = programmed_rdc_vote;
      `FMP_REG_RDC_INTERVAL_WORD: rd_data = programmed_rdc_interval;
      `FMP_REG_OSC_RUN_WORD: rd_data = programmed_osc_run;
      `FMP_REG_OSC_SCALE_WORD: rd_data = programmed_osc_scale;
      `FMP_REG_OSC_FILTER_WORD: rd_data = programmed_osc_filter;
      `FMP_REG_OSC_INTERVAL_WORD: rd_data = programmed_osc_interval;
      `FMP_REG_TRAIN_RANGE_WORD: rd_data = programmed_train_range;
      `FMP_REG_TRAIN_VREF_WORD: rd_data = programmed_train_vref;
      default: begin
        rd_hit = t_phyupd_type_hit | t_lp_wakeup_hit;
        for (k = 0; k < `FMP_REG_T_PHYUPD_TYPE_COUNT; k = k + 1) begin
          rd_data = rd_data | (programmed_t_phyupd_type[32*k+:32] & {32{t_phyupd_type_select[k]}});
        end
        for (k = 0; k < `FMP_REG_T_LP_WAKEUP_COUNT; k = k + 1) begin
          rd_data = rd_data | (programmed_t_lp_wakeup[32*k+:32] & {32{t_lp_wakeup_select[k]}});
        end
      end
    endcase
  end

endmodule
