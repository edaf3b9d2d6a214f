`include "fmp_defs.vh"
`include "fmp_regs.vh"

module fmp_csr_sva #(
  parameter int ACTIVE_W = 32,
  parameter int NUM_FSP = `FMP_MAX_FSP
) (
  input logic clk,
  input logic rst_n,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [15:0] paddr,
  input logic [31:0] pwdata,
  input logic [31:0] prdata,
  input logic pready,
  input logic pslverr,
  input logic safe_point,
  input logic commit_pending,
  input logic commit_request,
  input logic write_hold,
  input logic [ACTIVE_W-1:0] active,
  input logic osc_clk_en,
  input logic osc_bank_change,
  input logic [`FMP_MAX_FSP-1:0] osc_bank_fsp,
  input logic ind_valid,
  input logic ind_write,
  input logic [`FMP_IND_TARGET_W-1:0] ind_target,
  input logic [`FMP_IND_INDEX_W-1:0] ind_index,
  input logic [`FMP_IND_DATA_W-1:0] ind_wdata,
  input logic ind_cmd_done,
  input logic ind_code_done,
  input logic ind_train_done,
  input logic worst_latency_clear,
  input logic train_start
);

  logic setup;
  logic access;
  logic ind_request;
  logic ind_done;
  logic held_write;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign ind_request = pwrite && (paddr == `FMP_REG_IND_CTRL) &&
      (pwdata[`FMP_IND_CTRL_WRITE_LSB] || pwdata[`FMP_IND_CTRL_READ_LSB]);
  assign held_write = pwrite && ((paddr[15:2] == `FMP_REG_CTRL_WORD) ||
      ((paddr[15:2] >= `FMP_REG_SLOT_WORD) && (paddr[15:2] <= `FMP_REG_SLOT_LAST_WORD)));

  always_comb begin
    case (ind_target)
      `FMP_IND_CMDTAB, `FMP_IND_PATTERN: ind_done = ind_cmd_done;
      `FMP_IND_CODE_PENDING, `FMP_IND_CODE_ACTIVE: ind_done = ind_code_done;
      `FMP_IND_RESULTS: ind_done = ind_train_done;
      default: ind_done = 1'b0;
    endcase
  end

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == 32'd0)
  else $error("apb response during reset");

  // master side of apb3
  a_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && setup |=> access)
  else $error("apb setup phase not followed by the access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && access && !pready |=> access && $stable(paddr) && $stable(pwrite) && $stable(pwdata))
  else $error("apb transfer changed while waiting");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && access && pready |=> !access)
  else $error("apb access phase held after pready");

  // slave response
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  a_rdata_only_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != 32'd0 |-> pready && !pwrite)
  else $error("prdata not zero outside a completing read");

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && setup && !ind_request && !held_write |=> pready)
  else $error("plain register did not answer in the first access cycle");

  // writes of CTRL and the slot words wait exactly while the hold is high
  a_hold_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && held_write && write_hold |-> !pready)
  else $error("CTRL or slot write completed under the ctrlupd hold");

  a_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n) access && held_write && !write_hold |-> pready)
  else $error("CTRL or slot write waited with the ctrlupd hold low");

  // indirect handshake
  a_ind_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && $rose(ind_valid) |-> access && ind_request && !pready)
  else $error("ind_valid rose outside an indirect access");

  a_ind_open :
  assert property (@(posedge clk) disable iff (!rst_n) ind_valid |-> access && !pready)
  else $error("apb transfer completed while the indirect access runs");

  a_ind_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && ind_valid && !ind_done |=> ind_valid && $stable(ind_write) && $stable(ind_target) &&
      $stable(ind_index) && $stable(ind_wdata))
  else $error("ind_valid or its fields changed before done");

  a_ind_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && ind_valid && ind_done |=> !ind_valid && pready)
  else $error("ind_valid held after done or pready late");

  a_ind_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && $fell(ind_valid) |-> !pslverr)
  else $error("accepted indirect access ended with pslverr");

  // commit
  a_commit_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && !(commit_pending && safe_point) |=> $stable(active))
  else $error("active copy changed outside a commit point");

  a_commit_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && commit_pending && safe_point && !commit_request |=> !commit_pending)
  else $error("COMMIT still pending after the commit point");

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && commit_pending && !safe_point |=> commit_pending)
  else $error("COMMIT dropped without a commit point");

  // oscillator invalidation mask
  logic commit;
  logic [`FMP_MAX_FSP-1:0] fsp_absent;

  assign commit = commit_pending && safe_point;
  assign fsp_absent = ~((`FMP_MAX_FSP)'((1 << NUM_FSP) - 1));

  a_bank_any :
  assert property (@(posedge clk) disable iff (!rst_n) osc_bank_change == |osc_bank_fsp)
  else $error("osc_bank_change does not follow osc_bank_fsp");

  a_bank_absent :
  assert property (@(posedge clk) disable iff (!rst_n) (osc_bank_fsp & fsp_absent) == '0)
  else $error("osc_bank_fsp names a set point outside the build");

  a_bank_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && !commit |=> (osc_bank_fsp & ~$past(osc_bank_fsp)) == '0)
  else $error("osc_bank_fsp rose without a commit");

  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && !osc_clk_en |=> ($past(osc_bank_fsp) & ~osc_bank_fsp) == '0)
  else $error("osc_bank_fsp dropped while the oscillator clock was stopped");

  a_bank_consumed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && osc_clk_en && !commit |=> !osc_bank_change)
  else $error("osc_bank_fsp still pending after a cycle of the oscillator clock");

  // pulses
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && worst_latency_clear |=> !worst_latency_clear)
  else $error("worst_latency_clear longer than one cycle");

  a_clear_at_write :
  assert property (@(posedge clk) disable iff (!rst_n) worst_latency_clear == (pready && !pslverr && pwrite &&
                   paddr == `FMP_REG_WORST_LATENCY && pwdata[`FMP_WORST_LATENCY_CLEAR_LSB]))
  else $error("worst_latency_clear not in the cycle its write completes");

  a_train_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && train_start |=> !train_start)
  else $error("train_start longer than one cycle");

endmodule

// active is every output of a shadowed register, 854 bits
bind fmp_csr fmp_csr_sva #(
  .ACTIVE_W(854),
  .NUM_FSP(NUM_FSP)
) u_fmp_csr_sva (
  .clk(clk),
  .rst_n(rst_n),
  .psel(s_apb_psel),
  .penable(s_apb_penable),
  .pwrite(s_apb_pwrite),
  .paddr(s_apb_paddr),
  .pwdata(s_apb_pwdata),
  .prdata(s_apb_prdata),
  .pready(s_apb_pready),
  .pslverr(s_apb_pslverr),
  .safe_point(safe_point),
  .commit_pending(commit_pending_reg),
  .commit_request(commit_request),
  .write_hold(write_hold),
  .active({
    cfg_tphyupd_resp,
    cfg_tphyupd_window,
    cfg_phyupd_code_type,
    cfg_phyupd_meas_type,
    cfg_tphymstr_resp,
    cfg_tphymstr_window,
    cfg_retry_gap,
    cfg_tctrlupd_min,
    cfg_tctrlupd_max,
    cfg_tlp_resp,
    cfg_lp_drain,
    cfg_tinit_start,
    cfg_tinit_complete,
    cfg_tlp_wakeup,
    cfg_age_soft,
    cfg_age_hard,
    cfg_age_max,
    cfg_meas_age_hard,
    cfg_read_latency,
    cfg_read_tolerance,
    cfg_rdc_threshold,
    cfg_rdc_quiet,
    cfg_rdc_int_min,
    cfg_rdc_int_max,
    cfg_rdc_high_mark,
    cfg_osc_run,
    cfg_osc_scale,
    cfg_osc_coef,
    cfg_osc_hysteresis,
    cfg_osc_int_min,
    cfg_osc_int_max,
    cfg_osc_rate_mark,
    cfg_vref_threshold,
    cfg_vref_quiet,
    cfg_vref_int_min,
    cfg_vref_int_max,
    cfg_vref_high_mark,
    cfg_train_range,
    cfg_train_vref,
    cfg_osc_lv_fsp,
    cfg_osc_lv_scale,
    cfg_osc_lv_coef,
    cfg_osc_lv_hysteresis,
    cfg_osc_lv_rate_mark
  }),
  .osc_clk_en(osc_clk_en),
  .osc_bank_change(osc_bank_change),
  .osc_bank_fsp(osc_bank_fsp),
  .ind_valid(ind_valid),
  .ind_write(ind_write),
  .ind_target(ind_target),
  .ind_index(ind_index),
  .ind_wdata(ind_wdata),
  .ind_cmd_done(ind_cmd_done),
  .ind_code_done(ind_code_done),
  .ind_train_done(ind_train_done),
  .worst_latency_clear(worst_latency_clear),
  .train_start(train_start)
);
