`include "fmp_defs.vh"

module fmp_lp_handshake_sva (
  input wire clk,
  input wire rst_n,
  input wire req,
  input wire ack,
  input wire take,
  input wire eligible,
  input wire leaving,
  input wire wait_reg,
  input wire exit_reg,
  input wire settled_reg,
  input wire [`FMP_TIMER_W-1:0] exit_cycles_reg,
  input wire [`FMP_TIMER_W-1:0] wake_cycles,
  input wire proto_err
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  reg live_q;
  initial live_q = 1'b0;
  always @(posedge clk) live_q <= rst_n;

  // taken in the first cycle of a request, or later only behind the release of
  // the previous owner, and only when allowed
  a_take_first :
  assert property (take |-> req && eligible && !ack && live_q && (!$past(req) || wait_reg))
  else $error("low-power request taken outside its first cycle or a wait");

  // the acknowledge rises only after a take
  a_ack_rise :
  assert property (rst_n && live_q && $rose(ack) |-> $past(take))
  else $error("low-power acknowledge rose without a taken request");

  a_ack_follows :
  assert property (rst_n && live_q && take |=> ack)
  else $error("taken request not acknowledged in the next cycle");

  // held while the request is high, released only after it fell
  a_ack_hold :
  assert property (rst_n && live_q && ack && req && !exit_reg |=> ack)
  else $error("low-power acknowledge fell while its request is high");

  a_ack_fall :
  assert property (rst_n && live_q && $fell(ack) |-> $past(leaving))
  else $error("low-power acknowledge fell before its request");

  // the acknowledge is low again within the wakeup time of the sampled code
  a_wakeup :
  assert property (ack && exit_reg |-> exit_cycles_reg < wake_cycles)
  else $error("low-power acknowledge still high %0d cycles after the request fell (wakeup %0d)",
              exit_cycles_reg, wake_cycles);

  // a code changing during the residency is ignored
  a_code_held :
  assert property (rst_n && live_q && ack && settled_reg && $past(ack && settled_reg) |-> $stable(wake_cycles))
  else $error("wakeup time changed during the residency");

  // a request raised again before its acknowledge fell is a protocol error and is not taken
  a_reraise :
  assert property (rst_n && live_q && req && !$past(req) && ack |-> proto_err && !take)
  else $error("request raised during the wakeup not flagged");

endmodule

module fmp_lp_freq_sva #(
  parameter NUM_FSP = 4,
  parameter NUM_LANES = 16
) (
  input wire clk,
  input wire rst_n,
  input wire cfg_init_done,
  input wire [`FMP_TIMER_W-1:0] cfg_lp_drain,
  input wire dfi_lp_ctrl_req,
  input wire dfi_lp_ctrl_ack,
  input wire dfi_lp_data_req,
  input wire dfi_lp_data_ack,
  input wire dfi_init_start,
  input wire dfi_init_complete,
  input wire dfi_ctrlupd_req,
  input wire dfi_phyupd_req,
  input wire dfi_phyupd_ack,
  input wire dfi_phymstr_req,
  input wire dfi_phymstr_ack,
  input wire phyupd_ack_stale,
  input wire phymstr_ack_stale,
  input wire [`FMP_OWNER_W-1:0] owner,
  input wire hard_age,
  input wire ctrl_take,
  input wire data_take,
  input wire lp_claim,
  input wire lp_win_open,
  input wire [`FMP_TIMER_W-1:0] lp_remaining,
  input wire freq_claim,
  input wire init_window,
  input wire [`FMP_FSP_W-1:0] cur_fsp,
  input wire meas_discard,
  input wire fsp_switch_busy,
  input wire [NUM_LANES-1:0] lane_dirty,
  input wire [NUM_LANES-1:0] lane_inflight,
  input wire ca_dirty_any,
  input wire ca_inflight_any,
  input wire apply_busy,
  input wire delta_busy,
  input wire rdc_drain_busy,
  input wire osc_drain_busy,
  input wire vref_drain_busy,
  input wire train_drain_busy,
  input wire rdc_clk_en,
  input wire osc_clk_en,
  input wire seq_clk_en,
  input wire vref_clk_en,
  input wire lowpower_active,
  input wire [`FMP_FREQ_STATE_W-1:0] state_reg,
  input wire switch_reg,
  input wire switched_reg,
  input wire [`FMP_TIMER_W-1:0] ctrl_ack_cycles
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  reg live_q;
  initial live_q = 1'b0;
  always @(posedge clk) live_q <= rst_n;

  // a check that looks two edges back also waits for the edge before
  reg live_2q;
  initial live_2q = 1'b0;
  always @(posedge clk) live_2q <= live_q;

  reg reset_cycle;
  initial reset_cycle = 1'b0;
  always @(posedge clk) reset_cycle <= !rst_n;

  wire lp_acked = dfi_lp_ctrl_ack | dfi_lp_data_ack;
  wire stream_done = ~apply_busy & ~(|lane_inflight) & ~(|lane_dirty) & ~ca_inflight_any & ~ca_dirty_any;
  // a dirty CA unit refuses low power as the hard age does
  wire refused_now = hard_age | ca_dirty_any;
  wire changing = (state_reg == `FMP_FREQ_DRAIN) | (state_reg == `FMP_FREQ_SWITCH) |
      (state_reg == `FMP_FREQ_STREAM);

  // low power owns the interface while an acknowledge is high
  a_ack_owner :
  assert property (lp_acked |-> owner == `FMP_OWNER_LOWPOWER)
  else $error("low-power acknowledge high with owner %0d", owner);

  a_ack_from_free :
  assert property (rst_n && live_q && ($rose(dfi_lp_ctrl_ack) || $rose(dfi_lp_data_ack)) |->
                   $past(owner == `FMP_OWNER_NONE || owner == `FMP_OWNER_LOWPOWER))
  else $error("low-power acknowledge raised while another owner held the interface");

  // stale PHY acknowledges: high in the last owned cycle of their handshake
  // and in every cycle since, with the owner gone to NONE
  reg [`FMP_OWNER_W-1:0] owner_prev_reg;
  reg upd_ack_prev_reg;
  reg mstr_ack_prev_reg;
  reg upd_stale_reg;
  reg mstr_stale_reg;
  wire upd_stale = dfi_phyupd_ack & (upd_stale_reg | (upd_ack_prev_reg & (owner_prev_reg == `FMP_OWNER_PHYUPD) &
                                                      (owner == `FMP_OWNER_NONE)));
  wire mstr_stale = dfi_phymstr_ack & (mstr_stale_reg | (mstr_ack_prev_reg & (owner_prev_reg == `FMP_OWNER_PHYMSTR) &
                                                         (owner == `FMP_OWNER_NONE)));

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_prev_reg <= `FMP_OWNER_NONE;
      upd_ack_prev_reg <= 1'b0;
      mstr_ack_prev_reg <= 1'b0;
      upd_stale_reg <= 1'b0;
      mstr_stale_reg <= 1'b0;
    end else begin
      owner_prev_reg <= owner;
      upd_ack_prev_reg <= dfi_phyupd_ack;
      mstr_ack_prev_reg <= dfi_phymstr_ack;
      upd_stale_reg <= upd_stale;
      mstr_stale_reg <= mstr_stale;
    end
  end

  a_upd_stale :
  assert property (owner == `FMP_OWNER_NONE && dfi_phyupd_ack |-> phyupd_ack_stale == upd_stale)
  else $error("phyupd acknowledge read as %s", phyupd_ack_stale ? "stale" : "live");

  a_mstr_stale :
  assert property (owner == `FMP_OWNER_NONE && dfi_phymstr_ack |-> phymstr_ack_stale == mstr_stale)
  else $error("phymstr acknowledge read as %s", phymstr_ack_stale ? "stale" : "live");

  // the collision rules of the first cycle; with the owner NONE a PHY
  // acknowledge is stale or answers no request, and holds off nothing
  a_ack_collision :
  assert property (rst_n && live_q && live_2q && $rose(dfi_lp_ctrl_ack) && $past(owner == `FMP_OWNER_NONE) |->
                   $past(!dfi_phyupd_req && !dfi_phymstr_req && !dfi_init_start) &&
                   !($past(dfi_ctrlupd_req) && !$past(dfi_ctrlupd_req, 2)))
  else $error("lp_ctrl acknowledged against a PHY request, a frequency change or a rising ctrlupd");

  a_ack_collision_data :
  assert property (rst_n && live_q && live_2q && $rose(dfi_lp_data_ack) && $past(owner == `FMP_OWNER_NONE) |->
                   $past(!dfi_phyupd_req && !dfi_phymstr_req && !dfi_init_start) &&
                   !($past(dfi_ctrlupd_req) && !$past(dfi_ctrlupd_req, 2)))
  else $error("lp_data acknowledged against a PHY request, a frequency change or a rising ctrlupd");

  // a request whose first cycle finds the interface free apart from a PHY
  // acknowledge, stale or with no request, is acknowledged in its second cycle
  wire lp_free = (owner == `FMP_OWNER_NONE) & ~dfi_phyupd_req & ~dfi_phymstr_req & ~dfi_ctrlupd_req &
      ~dfi_init_start & ~refused_now & ~lp_acked & (state_reg == `FMP_FREQ_IDLE) & (dfi_phyupd_ack | dfi_phymstr_ack);

  a_phy_ack_ctrl :
  assert property (rst_n && live_q && lp_free && dfi_lp_ctrl_req && !$past(dfi_lp_ctrl_req) |=>
                   dfi_lp_ctrl_ack)
  else $error("lp_ctrl request beside a stale or unrequested PHY acknowledge not acknowledged");

  a_phy_ack_data :
  assert property (rst_n && live_q && lp_free && dfi_lp_data_req && !$past(dfi_lp_data_req) |=>
                   dfi_lp_data_ack)
  else $error("lp_data request beside a stale or unrequested PHY acknowledge not acknowledged");

  // hard-age rule: no take at the hard age or with a CA unit dirty, and a
  // request refused for either is never taken before it falls
  reg ctrl_refused_reg;
  reg data_refused_reg;
  wire decision_owner = (owner == `FMP_OWNER_NONE) | (owner == `FMP_OWNER_LOWPOWER);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_refused_reg <= 1'b0;
      data_refused_reg <= 1'b0;
    end else begin
      ctrl_refused_reg <= dfi_lp_ctrl_req & (ctrl_refused_reg | (~dfi_lp_ctrl_ack & refused_now & decision_owner));
      data_refused_reg <= dfi_lp_data_req & (data_refused_reg | (~dfi_lp_data_ack & refused_now & decision_owner));
    end
  end

  a_hard_no_take :
  assert property (refused_now |-> !ctrl_take && !data_take)
  else $error("low-power request taken under the hard-age condition or with a CA unit dirty");

  a_hard_refused_ctrl :
  assert property (ctrl_refused_reg |-> !ctrl_take)
  else $error("lp_ctrl request refused at the hard age taken later in the same request");

  a_hard_refused_data :
  assert property (data_refused_reg |-> !data_take)
  else $error("lp_data request refused at the hard age taken later in the same request");

  // claims
  a_lp_claim :
  assert property (lp_acked |-> lp_claim)
  else $error("low-power acknowledge without lp_claim");

  a_claims_apart :
  assert property (!(lp_claim && freq_claim))
  else $error("low-power and frequency claims both high");

  a_freq_owner :
  assert property (changing |-> freq_claim && owner == `FMP_OWNER_FREQ)
  else $error("set-point change running without the interface");

  a_freq_claim_gapless :
  assert property (rst_n && live_q && $fell(freq_claim) |->
                   $past(state_reg == `FMP_FREQ_REFUSE || state_reg == `FMP_FREQ_STREAM))
  else $error("frequency claim dropped before the change ended");

  // the residency window
  // a released request closes the window unless the other one keeps the data path idle
  a_win_residency :
  assert property (lp_win_open |-> owner == `FMP_OWNER_LOWPOWER &&
                   (!(dfi_lp_ctrl_ack && !dfi_lp_ctrl_req) || (dfi_lp_data_ack && dfi_lp_data_req)) &&
                   (!(dfi_lp_data_ack && !dfi_lp_data_req) ||
                    (dfi_lp_ctrl_ack && dfi_lp_ctrl_req && ctrl_ack_cycles >= cfg_lp_drain)))
  else $error("residency window open while a released request leaves the data path busy");

  a_win_idle_path :
  assert property (lp_win_open && lp_remaining != '0 |-> dfi_lp_data_ack || ctrl_ack_cycles >= cfg_lp_drain)
  else $error("residency budget given before the data path is idle");

  // initialization and frequency-change order
  a_complete_after_start :
  assert property (rst_n && live_q && $rose(dfi_init_complete) |-> !dfi_init_start && !init_window)
  else $error("dfi_init_complete rose while dfi_init_start or the stream window is high");

  a_complete_in_window :
  assert property (dfi_init_complete |-> !init_window)
  else $error("dfi_init_complete high during initialization or a stream");

  a_complete_low_in_change :
  assert property (changing && !switch_reg |-> !dfi_init_complete)
  else $error("dfi_init_complete high during a frequency change");

  a_complete_stream :
  assert property (rst_n && live_q && $rose(dfi_init_complete) && $past(state_reg == `FMP_FREQ_INIT) |->
                   $past(stream_done && cfg_init_done))
  else $error("initialization ended before its stream");

  a_change_stream :
  assert property (rst_n && live_q && state_reg == `FMP_FREQ_END && $past(state_reg == `FMP_FREQ_STREAM) |->
                   $past(stream_done && !dfi_init_start))
  else $error("frequency change ended before its stream or with dfi_init_start high");

  a_refused_complete :
  assert property (rst_n && live_q && state_reg == `FMP_FREQ_REFUSE && $past(state_reg == `FMP_FREQ_IDLE) |->
                   dfi_init_complete)
  else $error("refused change dropped dfi_init_complete");

  // the set point moves only at a switch, after the drains
  a_fsp_moves :
  assert property (rst_n && live_q && $past(switched_reg) && $changed(cur_fsp) |-> meas_discard &&
                   $past(state_reg == `FMP_FREQ_DRAIN))
  else $error("current set point changed outside a switch");

  // before the first switch the set point follows CTRL.BOOT_FSP only in initialization, and only
  // to a set point of the build
  a_fsp_boot :
  assert property (rst_n && live_q && !$past(switched_reg) && $changed(cur_fsp) |-> meas_discard ||
                   $past(state_reg == `FMP_FREQ_INIT && !cfg_init_done))
  else $error("current set point followed CTRL.BOOT_FSP outside initialization");

  a_fsp_present :
  assert property (cur_fsp < NUM_FSP)
  else $error("current set point absent from the build");

  a_discard_drained :
  assert property (rst_n && live_q && meas_discard |->
                   $past(!rdc_drain_busy && !osc_drain_busy && !vref_drain_busy &&
                                          !train_drain_busy && !apply_busy))
  else $error("measurements discarded before the trackers delivered their deltas");

  a_discard_landed :
  assert property (rst_n && live_q && meas_discard |-> $past(!delta_busy))
  else $error("set point changed while a delta of the old set point was still in the code file");

  // the change held back only by a delta still in the code file
  c_drain_waits_for_delta :
  cover property (state_reg == `FMP_FREQ_DRAIN && !rdc_drain_busy && !osc_drain_busy && !vref_drain_busy &&
                  !train_drain_busy && !apply_busy && lane_inflight == '0 && delta_busy);

  a_switch_busy :
  assert property (fsp_switch_busy |-> switch_reg && state_reg != `FMP_FREQ_IDLE)
  else $error("FSP_SWITCH busy outside a switch");

  // a clock enable never falls while its unit still has work or an undelivered delta
  a_rdc_enable :
  assert property (rdc_drain_busy |-> rdc_clk_en)
  else $error("read-center clock stopped while it drains");

  a_osc_enable :
  assert property (osc_drain_busy |-> osc_clk_en)
  else $error("oscillator clock stopped while it drains");

  a_seq_enable :
  assert property (train_drain_busy |-> seq_clk_en)
  else $error("sequencer clock stopped while it drains");

  a_vref_enable :
  assert property (vref_drain_busy |-> vref_clk_en)
  else $error("read VREF clock stopped while it drains");

  // once stopped in a residency, a tracker clock stays stopped until it ends
  a_rdc_stays_low :
  assert property (rst_n && live_q && lowpower_active && $past(lowpower_active) && !$past(rdc_clk_en) |->
                   !rdc_clk_en)
  else $error("read-center clock enable rose again in a residency");

  a_osc_stays_low :
  assert property (rst_n && live_q && lowpower_active && $past(lowpower_active) && !$past(osc_clk_en) |->
                   !osc_clk_en)
  else $error("oscillator clock enable rose again in a residency");

  a_vref_stays_low :
  assert property (rst_n && live_q && lowpower_active && $past(lowpower_active) && !$past(vref_clk_en) |->
                   !vref_clk_en)
  else $error("read VREF clock enable rose again in a residency");

  a_reset_enables :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> rdc_clk_en && osc_clk_en && seq_clk_en &&
                   vref_clk_en)
  else $error("gated clock stopped in reset");

  // reset is applied at the clock edge, so the check starts in its second cycle
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && reset_cycle |->
                   !dfi_lp_ctrl_ack && !dfi_lp_data_ack && !dfi_init_complete && !meas_discard)
  else $error("low-power or frequency output active in reset");

endmodule

bind fmp_lp_handshake fmp_lp_handshake_sva u_lp_handshake_sva (
  .clk(clk),
  .rst_n(rst_n),
  .req(req),
  .ack(ack),
  .take(take),
  .eligible(eligible),
  .leaving(leaving),
  .wait_reg(wait_reg),
  .exit_reg(exit_reg),
  .settled_reg(settled_reg),
  .exit_cycles_reg(exit_cycles_reg),
  .wake_cycles(wake_cycles),
  .proto_err(proto_err)
);

bind fmp_lp_freq fmp_lp_freq_sva #(
  .NUM_FSP(NUM_FSP),
  .NUM_LANES(NUM_LANES)
) u_lp_freq_sva (
  .clk(clk),
  .rst_n(rst_n),
  .cfg_init_done(cfg_init_done),
  .cfg_lp_drain(cfg_lp_drain),
  .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
  .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
  .dfi_lp_data_req(dfi_lp_data_req),
  .dfi_lp_data_ack(dfi_lp_data_ack),
  .dfi_init_start(dfi_init_start),
  .dfi_init_complete(dfi_init_complete),
  .dfi_ctrlupd_req(dfi_ctrlupd_req),
  .dfi_phyupd_req(dfi_phyupd_req),
  .dfi_phyupd_ack(dfi_phyupd_ack),
  .dfi_phymstr_req(dfi_phymstr_req),
  .dfi_phymstr_ack(dfi_phymstr_ack),
  .phyupd_ack_stale(phyupd_ack_stale),
  .phymstr_ack_stale(phymstr_ack_stale),
  .owner(owner),
  .hard_age(hard_age),
  .ctrl_take(ctrl_take),
  .data_take(data_take),
  .lp_claim(lp_claim),
  .lp_win_open(lp_win_open),
  .lp_remaining(lp_remaining),
  .freq_claim(freq_claim),
  .init_window(init_window),
  .cur_fsp(cur_fsp),
  .meas_discard(meas_discard),
  .fsp_switch_busy(fsp_switch_busy),
  .lane_dirty(lane_dirty),
  .lane_inflight(lane_inflight),
  .ca_dirty_any(ca_dirty_any),
  .ca_inflight_any(ca_inflight_any),
  .apply_busy(apply_busy),
  .delta_busy(delta_busy),
  .rdc_drain_busy(rdc_drain_busy),
  .osc_drain_busy(osc_drain_busy),
  .vref_drain_busy(vref_drain_busy),
  .train_drain_busy(train_drain_busy),
  .rdc_clk_en(rdc_clk_en),
  .osc_clk_en(osc_clk_en),
  .seq_clk_en(seq_clk_en),
  .vref_clk_en(vref_clk_en),
  .lowpower_active(lowpower_active),
  .state_reg(state_reg),
  .switch_reg(switch_reg),
  .switched_reg(switched_reg),
  .ctrl_ack_cycles(ctrl_ack_cycles)
);
