`include "fmp_defs.vh"
`include "fmp_regs.vh"

module fmp_csr_shadow #(
    parameter NUM_FSP = `FMP_DEFAULT_FSP
) (
    input wire clk,
    input wire rst_n,
    input wire capture,
    input wire [13:0] capture_addr,
    input wire write,
    input wire [31:0] wdata,
    input wire commit,
    output wire rd_hit,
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
    output wire [`FMP_MAX_FSP-1:0] cfg_osc_lv_fsp,
    output wire [32-1:0] cfg_osc_lv_scale,
    output wire [16-1:0] cfg_osc_lv_coef,
    output wire [8-1:0] cfg_osc_lv_hysteresis,
    output wire [16-1:0] cfg_osc_lv_rate_mark,
    input wire osc_clk_en,
    output wire osc_bank_change,
    output wire [`FMP_MAX_FSP-1:0] osc_bank_fsp,
    output wire [8-1:0] cfg_vref_threshold,
    output wire [8-1:0] cfg_vref_quiet,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min,
    output wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max,
    output wire [16-1:0] cfg_vref_high_mark,
    output wire [23:0] cfg_train_range,
    output wire [23:0] cfg_train_vref,
    output wire [7:0] cfg_ca_drift,
    output wire [4:0] cfg_ca_max_exp,
    output wire [7:0] cfg_ca_span,
    output wire [3:0] cfg_ca_step,
    output wire [`FMP_BACKOFF_W-1:0] cfg_retrain_backoff,
    output wire [`FMP_STRIKE_W-1:0] cfg_retrain_strikes,
    output wire [`FMP_RETRAIN_AGE_W-1:0] cfg_retrain_age_max
);

  localparam NUM_SINGLES = 30;
  localparam S_T_PHYUPD_RESP = 0;
  localparam S_PHYUPD_SEL = 1;
  localparam S_T_PHYMSTR_RESP = 2;
  localparam S_T_PHYMSTR_WINDOW = 3;
  localparam S_T_RETRY_GAP = 4;
  localparam S_T_CTRLUPD = 5;
  localparam S_T_LP = 6;
  localparam S_T_INIT = 7;
  localparam S_AGE_SOFT = 8;
  localparam S_AGE_HARD = 9;
  localparam S_AGE_MAX = 10;
  localparam S_MEAS_AGE_HARD = 11;
  localparam S_READ_TIMING = 12;
  localparam S_RDC_VOTE = 13;
  localparam S_RDC_INTERVAL = 14;
  localparam S_OSC_RUN = 15;
  localparam S_OSC_SCALE = 16;
  localparam S_OSC_FILTER = 17;
  localparam S_OSC_INTERVAL = 18;
  localparam S_TRAIN_RANGE = 19;
  localparam S_TRAIN_VREF = 20;
  localparam S_VREF_VOTE = 21;
  localparam S_VREF_INTERVAL = 22;
  localparam S_OSC_LV = 23;
  localparam S_OSC_SCALE_LV = 24;
  localparam S_OSC_FILTER_LV = 25;
  localparam S_OSC_RATE_LV = 26;
  localparam S_CA_TRACK = 27;
  localparam S_RETRAIN = 28;
  localparam S_RETRAIN_AGE = 29;

  // bits outside the fields are constant zero and never used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32*NUM_SINGLES-1:0] programmed;
  wire [32*NUM_SINGLES-1:0] active;
  wire [`FMP_REG_T_PHYUPD_TYPE_COUNT*32-1:0] programmed_t_phyupd_type;
  wire [`FMP_REG_T_PHYUPD_TYPE_COUNT*32-1:0] active_t_phyupd_type;
  wire [`FMP_REG_T_LP_WAKEUP_COUNT*32-1:0] programmed_t_lp_wakeup;
  wire [`FMP_REG_T_LP_WAKEUP_COUNT*32-1:0] active_t_lp_wakeup;
  /* verilator lint_on UNUSEDSIGNAL */

  // decode at capture
  wire [NUM_SINGLES-1:0] single_hit = {
    capture_addr == `FMP_REG_RETRAIN_AGE_WORD,
    capture_addr == `FMP_REG_RETRAIN_WORD,
    capture_addr == `FMP_REG_CA_TRACK_WORD,
    capture_addr == `FMP_REG_OSC_RATE_LV_WORD,
    capture_addr == `FMP_REG_OSC_FILTER_LV_WORD,
    capture_addr == `FMP_REG_OSC_SCALE_LV_WORD,
    capture_addr == `FMP_REG_OSC_LV_WORD,
    capture_addr == `FMP_REG_VREF_INTERVAL_WORD,
    capture_addr == `FMP_REG_VREF_VOTE_WORD,
    capture_addr == `FMP_REG_TRAIN_VREF_WORD,
    capture_addr == `FMP_REG_TRAIN_RANGE_WORD,
    capture_addr == `FMP_REG_OSC_INTERVAL_WORD,
    capture_addr == `FMP_REG_OSC_FILTER_WORD,
    capture_addr == `FMP_REG_OSC_SCALE_WORD,
    capture_addr == `FMP_REG_OSC_RUN_WORD,
    capture_addr == `FMP_REG_RDC_INTERVAL_WORD,
    capture_addr == `FMP_REG_RDC_VOTE_WORD,
    capture_addr == `FMP_REG_READ_TIMING_WORD,
    capture_addr == `FMP_REG_MEAS_AGE_HARD_WORD,
    capture_addr == `FMP_REG_AGE_MAX_WORD,
    capture_addr == `FMP_REG_AGE_HARD_WORD,
    capture_addr == `FMP_REG_AGE_SOFT_WORD,
    capture_addr == `FMP_REG_T_INIT_WORD,
    capture_addr == `FMP_REG_T_LP_WORD,
    capture_addr == `FMP_REG_T_CTRLUPD_WORD,
    capture_addr == `FMP_REG_T_RETRY_GAP_WORD,
    capture_addr == `FMP_REG_T_PHYMSTR_WINDOW_WORD,
    capture_addr == `FMP_REG_T_PHYMSTR_RESP_WORD,
    capture_addr == `FMP_REG_PHYUPD_SEL_WORD,
    capture_addr == `FMP_REG_T_PHYUPD_RESP_WORD
  };
  wire t_phyupd_type_hit = (capture_addr >= `FMP_REG_T_PHYUPD_TYPE_WORD) && (capture_addr <= `FMP_REG_T_PHYUPD_TYPE_LAST_WORD);
  wire [13:0] t_phyupd_type_index = capture_addr - `FMP_REG_T_PHYUPD_TYPE_WORD;
  wire t_lp_wakeup_hit = (capture_addr >= `FMP_REG_T_LP_WAKEUP_WORD) && (capture_addr <= `FMP_REG_T_LP_WAKEUP_LAST_WORD);
  wire [13:0] t_lp_wakeup_index = capture_addr - `FMP_REG_T_LP_WAKEUP_WORD;

  reg [NUM_SINGLES-1:0] single_select_reg;
  reg [`FMP_REG_T_PHYUPD_TYPE_COUNT-1:0] t_phyupd_type_select_reg;
  reg [`FMP_REG_T_LP_WAKEUP_COUNT-1:0] t_lp_wakeup_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      single_select_reg <= {NUM_SINGLES{1'b0}};
      t_phyupd_type_select_reg <= {`FMP_REG_T_PHYUPD_TYPE_COUNT{1'b0}};
      t_lp_wakeup_select_reg <= {`FMP_REG_T_LP_WAKEUP_COUNT{1'b0}};
    end else if (capture) begin
      single_select_reg <= single_hit;
      t_phyupd_type_select_reg <= {{(`FMP_REG_T_PHYUPD_TYPE_COUNT - 1){1'b0}}, t_phyupd_type_hit} << t_phyupd_type_index;
      t_lp_wakeup_select_reg <= {{(`FMP_REG_T_LP_WAKEUP_COUNT - 1){1'b0}}, t_lp_wakeup_hit} << t_lp_wakeup_index;
    end
  end

  // single registers
  fmp_csr_shadow_word #(
      .RESET(`FMP_T_PHYUPD_RESP_RESET),
      .MASK (`FMP_T_PHYUPD_RESP_RW_MASK)
  ) u_t_phyupd_resp (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_PHYUPD_RESP]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_PHYUPD_RESP+:32]),
      .active(active[32*S_T_PHYUPD_RESP+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_PHYUPD_SEL_RESET),
      .MASK (`FMP_PHYUPD_SEL_RW_MASK)
  ) u_phyupd_sel (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_PHYUPD_SEL]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_PHYUPD_SEL+:32]),
      .active(active[32*S_PHYUPD_SEL+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_PHYMSTR_RESP_RESET),
      .MASK (`FMP_T_PHYMSTR_RESP_RW_MASK)
  ) u_t_phymstr_resp (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_PHYMSTR_RESP]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_PHYMSTR_RESP+:32]),
      .active(active[32*S_T_PHYMSTR_RESP+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_PHYMSTR_WINDOW_RESET),
      .MASK (`FMP_T_PHYMSTR_WINDOW_RW_MASK)
  ) u_t_phymstr_window (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_PHYMSTR_WINDOW]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_PHYMSTR_WINDOW+:32]),
      .active(active[32*S_T_PHYMSTR_WINDOW+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_RETRY_GAP_RESET),
      .MASK (`FMP_T_RETRY_GAP_RW_MASK)
  ) u_t_retry_gap (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_RETRY_GAP]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_RETRY_GAP+:32]),
      .active(active[32*S_T_RETRY_GAP+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_CTRLUPD_RESET),
      .MASK (`FMP_T_CTRLUPD_RW_MASK)
  ) u_t_ctrlupd (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_CTRLUPD]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_CTRLUPD+:32]),
      .active(active[32*S_T_CTRLUPD+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_LP_RESET),
      .MASK (`FMP_T_LP_RW_MASK)
  ) u_t_lp (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_LP]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_LP+:32]),
      .active(active[32*S_T_LP+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_T_INIT_RESET),
      .MASK (`FMP_T_INIT_RW_MASK)
  ) u_t_init (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_T_INIT]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_T_INIT+:32]),
      .active(active[32*S_T_INIT+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_AGE_SOFT_RESET),
      .MASK (`FMP_AGE_SOFT_RW_MASK)
  ) u_age_soft (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_AGE_SOFT]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_AGE_SOFT+:32]),
      .active(active[32*S_AGE_SOFT+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_AGE_HARD_RESET),
      .MASK (`FMP_AGE_HARD_RW_MASK)
  ) u_age_hard (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_AGE_HARD]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_AGE_HARD+:32]),
      .active(active[32*S_AGE_HARD+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_AGE_MAX_RESET),
      .MASK (`FMP_AGE_MAX_RW_MASK)
  ) u_age_max (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_AGE_MAX]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_AGE_MAX+:32]),
      .active(active[32*S_AGE_MAX+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_MEAS_AGE_HARD_RESET),
      .MASK (`FMP_MEAS_AGE_HARD_RW_MASK)
  ) u_meas_age_hard (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_MEAS_AGE_HARD]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_MEAS_AGE_HARD+:32]),
      .active(active[32*S_MEAS_AGE_HARD+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_READ_TIMING_RESET),
      .MASK (`FMP_READ_TIMING_RW_MASK)
  ) u_read_timing (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_READ_TIMING]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_READ_TIMING+:32]),
      .active(active[32*S_READ_TIMING+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_RDC_VOTE_RESET),
      .MASK (`FMP_RDC_VOTE_RW_MASK)
  ) u_rdc_vote (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_RDC_VOTE]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_RDC_VOTE+:32]),
      .active(active[32*S_RDC_VOTE+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_RDC_INTERVAL_RESET),
      .MASK (`FMP_RDC_INTERVAL_RW_MASK)
  ) u_rdc_interval (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_RDC_INTERVAL]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_RDC_INTERVAL+:32]),
      .active(active[32*S_RDC_INTERVAL+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_RUN_RESET),
      .MASK (`FMP_OSC_RUN_RW_MASK)
  ) u_osc_run (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_RUN]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_RUN+:32]),
      .active(active[32*S_OSC_RUN+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_SCALE_RESET),
      .MASK (`FMP_OSC_SCALE_RW_MASK)
  ) u_osc_scale (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_SCALE]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_SCALE+:32]),
      .active(active[32*S_OSC_SCALE+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_FILTER_RESET),
      .MASK (`FMP_OSC_FILTER_RW_MASK)
  ) u_osc_filter (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_FILTER]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_FILTER+:32]),
      .active(active[32*S_OSC_FILTER+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_INTERVAL_RESET),
      .MASK (`FMP_OSC_INTERVAL_RW_MASK)
  ) u_osc_interval (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_INTERVAL]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_INTERVAL+:32]),
      .active(active[32*S_OSC_INTERVAL+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_TRAIN_RANGE_RESET),
      .MASK (`FMP_TRAIN_RANGE_RW_MASK)
  ) u_train_range (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_TRAIN_RANGE]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_TRAIN_RANGE+:32]),
      .active(active[32*S_TRAIN_RANGE+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_TRAIN_VREF_RESET),
      .MASK (`FMP_TRAIN_VREF_RW_MASK)
  ) u_train_vref (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_TRAIN_VREF]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_TRAIN_VREF+:32]),
      .active(active[32*S_TRAIN_VREF+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_VREF_VOTE_RESET),
      .MASK (`FMP_VREF_VOTE_RW_MASK)
  ) u_vref_vote (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_VREF_VOTE]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_VREF_VOTE+:32]),
      .active(active[32*S_VREF_VOTE+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_VREF_INTERVAL_RESET),
      .MASK (`FMP_VREF_INTERVAL_RW_MASK)
  ) u_vref_interval (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_VREF_INTERVAL]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_VREF_INTERVAL+:32]),
      .active(active[32*S_VREF_INTERVAL+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_LV_RESET),
      .MASK (`FMP_OSC_LV_RW_MASK)
  ) u_osc_lv (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_LV]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_LV+:32]),
      .active(active[32*S_OSC_LV+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_SCALE_LV_RESET),
      .MASK (`FMP_OSC_SCALE_LV_RW_MASK)
  ) u_osc_scale_lv (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_SCALE_LV]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_SCALE_LV+:32]),
      .active(active[32*S_OSC_SCALE_LV+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_FILTER_LV_RESET),
      .MASK (`FMP_OSC_FILTER_LV_RW_MASK)
  ) u_osc_filter_lv (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_FILTER_LV]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_FILTER_LV+:32]),
      .active(active[32*S_OSC_FILTER_LV+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_OSC_RATE_LV_RESET),
      .MASK (`FMP_OSC_RATE_LV_RW_MASK)
  ) u_osc_rate_lv (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_OSC_RATE_LV]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_OSC_RATE_LV+:32]),
      .active(active[32*S_OSC_RATE_LV+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_CA_TRACK_RESET),
      .MASK (`FMP_CA_TRACK_RW_MASK)
  ) u_ca_track (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_CA_TRACK]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_CA_TRACK+:32]),
      .active(active[32*S_CA_TRACK+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_RETRAIN_RESET),
      .MASK (`FMP_RETRAIN_RW_MASK)
  ) u_retrain (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_RETRAIN]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_RETRAIN+:32]),
      .active(active[32*S_RETRAIN+:32])
  );

  fmp_csr_shadow_word #(
      .RESET(`FMP_RETRAIN_AGE_RESET),
      .MASK (`FMP_RETRAIN_AGE_RW_MASK)
  ) u_retrain_age (
      .clk(clk),
      .rst_n(rst_n),
      .write(write && single_select_reg[S_RETRAIN_AGE]),
      .wdata(wdata),
      .commit(commit),
      .programmed(programmed[32*S_RETRAIN_AGE+:32]),
      .active(active[32*S_RETRAIN_AGE+:32])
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
          .write(write && t_phyupd_type_select_reg[i]),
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
          .write(write && t_lp_wakeup_select_reg[i]),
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
  assign cfg_tphyupd_resp = active[32*S_T_PHYUPD_RESP+`FMP_T_PHYUPD_RESP_CYCLES_LSB+:`FMP_T_PHYUPD_RESP_CYCLES_W];
  assign cfg_phyupd_code_type = active[32*S_PHYUPD_SEL+`FMP_PHYUPD_SEL_CODE_TYPE_LSB+:`FMP_PHYUPD_SEL_CODE_TYPE_W];
  assign cfg_phyupd_meas_type = active[32*S_PHYUPD_SEL+`FMP_PHYUPD_SEL_MEAS_TYPE_LSB+:`FMP_PHYUPD_SEL_MEAS_TYPE_W];
  assign cfg_tphymstr_resp = active[32*S_T_PHYMSTR_RESP+`FMP_T_PHYMSTR_RESP_CYCLES_LSB+:`FMP_T_PHYMSTR_RESP_CYCLES_W];
  assign cfg_tphymstr_window = active[32*S_T_PHYMSTR_WINDOW+`FMP_T_PHYMSTR_WINDOW_CYCLES_LSB+:`FMP_T_PHYMSTR_WINDOW_CYCLES_W];
  assign cfg_retry_gap = active[32*S_T_RETRY_GAP+`FMP_T_RETRY_GAP_CYCLES_LSB+:`FMP_T_RETRY_GAP_CYCLES_W];
  assign cfg_tctrlupd_min = active[32*S_T_CTRLUPD+`FMP_T_CTRLUPD_MIN_LSB+:`FMP_T_CTRLUPD_MIN_W];
  assign cfg_tctrlupd_max = active[32*S_T_CTRLUPD+`FMP_T_CTRLUPD_MAX_LSB+:`FMP_T_CTRLUPD_MAX_W];
  assign cfg_tlp_resp = active[32*S_T_LP+`FMP_T_LP_RESP_LSB+:`FMP_T_LP_RESP_W];
  assign cfg_lp_drain = active[32*S_T_LP+`FMP_T_LP_DRAIN_LSB+:`FMP_T_LP_DRAIN_W];
  assign cfg_tinit_start = active[32*S_T_INIT+`FMP_T_INIT_START_LSB+:`FMP_T_INIT_START_W];
  assign cfg_tinit_complete = active[32*S_T_INIT+`FMP_T_INIT_COMPLETE_LSB+:`FMP_T_INIT_COMPLETE_W];
  assign cfg_age_soft = active[32*S_AGE_SOFT+`FMP_AGE_SOFT_CYCLES_LSB+:`FMP_AGE_SOFT_CYCLES_W];
  assign cfg_age_hard = active[32*S_AGE_HARD+`FMP_AGE_HARD_CYCLES_LSB+:`FMP_AGE_HARD_CYCLES_W];
  assign cfg_age_max = active[32*S_AGE_MAX+`FMP_AGE_MAX_CYCLES_LSB+:`FMP_AGE_MAX_CYCLES_W];
  assign cfg_meas_age_hard = active[32*S_MEAS_AGE_HARD+`FMP_MEAS_AGE_HARD_CYCLES_LSB+:`FMP_MEAS_AGE_HARD_CYCLES_W];
  assign cfg_read_latency = active[32*S_READ_TIMING+`FMP_READ_TIMING_LATENCY_LSB+:`FMP_READ_TIMING_LATENCY_W];
  assign cfg_read_tolerance = active[32*S_READ_TIMING+`FMP_READ_TIMING_TOLERANCE_LSB+:`FMP_READ_TIMING_TOLERANCE_W];
  assign cfg_rdc_threshold = active[32*S_RDC_VOTE+`FMP_RDC_VOTE_THRESHOLD_LSB+:`FMP_RDC_VOTE_THRESHOLD_W];
  assign cfg_rdc_quiet = active[32*S_RDC_VOTE+`FMP_RDC_VOTE_QUIET_LSB+:`FMP_RDC_VOTE_QUIET_W];
  assign cfg_rdc_int_min = active[32*S_RDC_INTERVAL+`FMP_RDC_INTERVAL_MIN_LSB+:`FMP_RDC_INTERVAL_MIN_W];
  assign cfg_rdc_int_max = active[32*S_RDC_INTERVAL+`FMP_RDC_INTERVAL_MAX_LSB+:`FMP_RDC_INTERVAL_MAX_W];
  assign cfg_rdc_high_mark = active[32*S_RDC_INTERVAL+`FMP_RDC_INTERVAL_HIGH_MARK_LSB+:`FMP_RDC_INTERVAL_HIGH_MARK_W];
  assign cfg_osc_run = active[32*S_OSC_RUN+`FMP_OSC_RUN_CYCLES_LSB+:`FMP_OSC_RUN_CYCLES_W];
  assign cfg_osc_scale = active[32*S_OSC_SCALE+`FMP_OSC_SCALE_K_LSB+:`FMP_OSC_SCALE_K_W];
  assign cfg_osc_coef = active[32*S_OSC_FILTER+`FMP_OSC_FILTER_COEF_LSB+:`FMP_OSC_FILTER_COEF_W];
  assign cfg_osc_hysteresis = active[32*S_OSC_FILTER+`FMP_OSC_FILTER_HYSTERESIS_LSB+:`FMP_OSC_FILTER_HYSTERESIS_W];
  assign cfg_osc_int_min = active[32*S_OSC_INTERVAL+`FMP_OSC_INTERVAL_MIN_LSB+:`FMP_OSC_INTERVAL_MIN_W];
  assign cfg_osc_int_max = active[32*S_OSC_INTERVAL+`FMP_OSC_INTERVAL_MAX_LSB+:`FMP_OSC_INTERVAL_MAX_W];
  assign cfg_osc_rate_mark = active[32*S_OSC_INTERVAL+`FMP_OSC_INTERVAL_RATE_MARK_LSB+:`FMP_OSC_INTERVAL_RATE_MARK_W];
  assign cfg_osc_lv_fsp = active[32*S_OSC_LV+`FMP_OSC_LV_FSP_LSB+:`FMP_OSC_LV_FSP_W];
  assign cfg_osc_lv_scale = active[32*S_OSC_SCALE_LV+`FMP_OSC_SCALE_LV_K_LSB+:`FMP_OSC_SCALE_LV_K_W];
  assign cfg_osc_lv_coef = active[32*S_OSC_FILTER_LV+`FMP_OSC_FILTER_LV_COEF_LSB+:`FMP_OSC_FILTER_LV_COEF_W];
  assign cfg_osc_lv_hysteresis = active[32*S_OSC_FILTER_LV+`FMP_OSC_FILTER_LV_HYSTERESIS_LSB+:`FMP_OSC_FILTER_LV_HYSTERESIS_W];
  assign cfg_osc_lv_rate_mark = active[32*S_OSC_RATE_LV+`FMP_OSC_RATE_LV_RATE_MARK_LSB+:`FMP_OSC_RATE_LV_RATE_MARK_W];
  assign cfg_vref_threshold = active[32*S_VREF_VOTE+`FMP_VREF_VOTE_THRESHOLD_LSB+:`FMP_VREF_VOTE_THRESHOLD_W];
  assign cfg_vref_quiet = active[32*S_VREF_VOTE+`FMP_VREF_VOTE_QUIET_LSB+:`FMP_VREF_VOTE_QUIET_W];
  assign cfg_vref_int_min = active[32*S_VREF_INTERVAL+`FMP_VREF_INTERVAL_MIN_LSB+:`FMP_VREF_INTERVAL_MIN_W];
  assign cfg_vref_int_max = active[32*S_VREF_INTERVAL+`FMP_VREF_INTERVAL_MAX_LSB+:`FMP_VREF_INTERVAL_MAX_W];
  assign cfg_vref_high_mark = active[32*S_VREF_INTERVAL+`FMP_VREF_INTERVAL_HIGH_MARK_LSB+:`FMP_VREF_INTERVAL_HIGH_MARK_W];
  assign cfg_train_range = {
    active[32*S_TRAIN_RANGE+`FMP_TRAIN_RANGE_STEP_LSB+:`FMP_TRAIN_RANGE_STEP_W],
    active[32*S_TRAIN_RANGE+`FMP_TRAIN_RANGE_STOP_LSB+:`FMP_TRAIN_RANGE_STOP_W],
    active[32*S_TRAIN_RANGE+`FMP_TRAIN_RANGE_START_LSB+:`FMP_TRAIN_RANGE_START_W]
  };
  assign cfg_train_vref = {
    active[32*S_TRAIN_VREF+`FMP_TRAIN_VREF_STEP_LSB+:`FMP_TRAIN_VREF_STEP_W],
    active[32*S_TRAIN_VREF+`FMP_TRAIN_VREF_STOP_LSB+:`FMP_TRAIN_VREF_STOP_W],
    active[32*S_TRAIN_VREF+`FMP_TRAIN_VREF_START_LSB+:`FMP_TRAIN_VREF_START_W]
  };

  assign cfg_ca_drift = active[32*S_CA_TRACK+`FMP_CA_TRACK_DRIFT_LSB+:`FMP_CA_TRACK_DRIFT_W];
  assign cfg_ca_max_exp = active[32*S_CA_TRACK+`FMP_CA_TRACK_MAX_EXP_LSB+:`FMP_CA_TRACK_MAX_EXP_W];
  assign cfg_ca_span = active[32*S_CA_TRACK+`FMP_CA_TRACK_SPAN_LSB+:`FMP_CA_TRACK_SPAN_W];
  assign cfg_ca_step = active[32*S_CA_TRACK+`FMP_CA_TRACK_STEP_LSB+:`FMP_CA_TRACK_STEP_W];
  assign cfg_retrain_backoff = active[32*S_RETRAIN+`FMP_RETRAIN_BACKOFF_LSB+:`FMP_RETRAIN_BACKOFF_W];
  assign cfg_retrain_strikes = active[32*S_RETRAIN+`FMP_RETRAIN_STRIKES_LSB+:`FMP_RETRAIN_STRIKES_W];
  assign cfg_retrain_age_max = active[32*S_RETRAIN_AGE+`FMP_RETRAIN_AGE_MAX_LSB+:`FMP_RETRAIN_AGE_MAX_W];

  // oscillator set points invalidated by a commit
  localparam [31:0] FSP_ONES = ~(32'hffff_ffff << NUM_FSP);
  localparam [`FMP_MAX_FSP-1:0] FSP_PRESENT = FSP_ONES[`FMP_MAX_FSP-1:0];

  wire [`FMP_MAX_FSP-1:0] lv_programmed = programmed[32*S_OSC_LV+`FMP_OSC_LV_FSP_LSB+:`FMP_OSC_LV_FSP_W];
  wire nominal_scale_change =
      programmed[32*S_OSC_SCALE+`FMP_OSC_SCALE_K_LSB+:`FMP_OSC_SCALE_K_W] != cfg_osc_scale;
  wire lv_scale_change =
      programmed[32*S_OSC_SCALE_LV+`FMP_OSC_SCALE_LV_K_LSB+:`FMP_OSC_SCALE_LV_K_W] != cfg_osc_lv_scale;
  wire [`FMP_MAX_FSP-1:0] bank_concerned = FSP_PRESENT & ((lv_programmed ^ cfg_osc_lv_fsp) |
      (lv_programmed & {`FMP_MAX_FSP{lv_scale_change}}) |
      (~lv_programmed & {`FMP_MAX_FSP{nominal_scale_change}}));

  // The comparison is registered in every cycle and used in the cycle after the commit, where it
  // still holds what the commit compared, so the mask shows together with the new active copies.
  reg [`FMP_MAX_FSP-1:0] bank_concerned_reg;
  reg bank_commit_reg;
  reg [`FMP_MAX_FSP-1:0] bank_pending_reg;

  wire [`FMP_MAX_FSP-1:0] bank_pending =
      bank_pending_reg | (bank_concerned_reg & {`FMP_MAX_FSP{bank_commit_reg}});

  // held until the first cycle of the oscillator clock
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_concerned_reg <= {`FMP_MAX_FSP{1'b0}};
      bank_commit_reg <= 1'b0;
      bank_pending_reg <= {`FMP_MAX_FSP{1'b0}};
    end else begin
      bank_concerned_reg <= bank_concerned;
      bank_commit_reg <= commit;
      bank_pending_reg <= bank_pending & {`FMP_MAX_FSP{~osc_clk_en}};
    end
  end

  assign osc_bank_fsp = bank_pending;
  assign osc_bank_change = |bank_pending;

  // programmed copy read
  integer k;

  always @(*) begin
    rd_data = 32'd0;
    for (k = 0; k < NUM_SINGLES; k = k + 1) begin
      rd_data = rd_data | (programmed[32*k+:32] & {32{single_select_reg[k]}});
    end
    for (k = 0; k < `FMP_REG_T_PHYUPD_TYPE_COUNT; k = k + 1) begin
      rd_data = rd_data | (programmed_t_phyupd_type[32*k+:32] & {32{t_phyupd_type_select_reg[k]}});
    end
    for (k = 0; k < `FMP_REG_T_LP_WAKEUP_COUNT; k = k + 1) begin
      rd_data = rd_data | (programmed_t_lp_wakeup[32*k+:32] & {32{t_lp_wakeup_select_reg[k]}});
    end
  end

  assign rd_hit = (|single_select_reg) | (|t_phyupd_type_select_reg) | (|t_lp_wakeup_select_reg);

endmodule
