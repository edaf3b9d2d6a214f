`include "fmp_defs.vh"

module fmp_phyupd_sva (
  input logic clk,
  input logic rst_n,
  input logic [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
  input logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
  input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
  input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_window,
  input logic [`FMP_TIMER_W-1:0] cfg_retry_gap,
  input logic upd_start,
  input logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type,
  input logic mstr_start,
  input logic win_release,
  input logic upd_busy,
  input logic mstr_busy,
  input logic upd_ready,
  input logic mstr_ready,
  input logic win_open,
  input logic win_lost,
  input logic [`FMP_TIMER_W-1:0] win_remaining,
  input logic upd_timeout,
  input logic mstr_timeout,
  input logic proto_err,
  input logic dfi_phyupd_req,
  input logic [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type,
  input logic dfi_phyupd_ack,
  input logic dfi_phymstr_req,
  input logic dfi_phymstr_ack,
  input logic withdrawn_reg,
  input logic [`FMP_PHYUPD_TYPE_W-1:0] type_reg
);

  localparam int TimerW = `FMP_TIMER_W;

  // limits of the live request
  logic [TimerW:0] upd_resp_limit;
  logic [TimerW:0] mstr_resp_limit;
  logic [TimerW:0] upd_window_limit;
  logic [TimerW:0] mstr_window_limit;

  assign upd_resp_limit = (cfg_tphyupd_resp == '0) ? 1 : {1'b0, cfg_tphyupd_resp};
  assign mstr_resp_limit = (cfg_tphymstr_resp == '0) ? 1 : {1'b0, cfg_tphymstr_resp};
  assign upd_window_limit = {1'b0, cfg_tphyupd_window[dfi_phyupd_type*TimerW+:TimerW]};
  assign mstr_window_limit = {1'b0, cfg_tphymstr_window};

  // request history per handshake
  logic [TimerW:0] upd_high_q;
  logic [TimerW:0] mstr_high_q;
  logic upd_acked_q;
  logic mstr_acked_q;
  logic [TimerW:0] upd_window_q;
  logic [TimerW:0] mstr_window_q;
  logic upd_withdrawn_q;
  logic mstr_withdrawn_q;
  logic [TimerW:0] upd_idle_q;
  logic [TimerW:0] mstr_idle_q;
  logic out_of_reset_q;
  logic upd_raised_q;
  logic mstr_raised_q;
  logic [TimerW:0] upd_gap_q;
  logic [TimerW:0] mstr_gap_q;
  logic [TimerW:0] upd_quiet_q;
  logic [TimerW:0] mstr_quiet_q;
  logic upd_stuck_q;
  logic mstr_stuck_q;

  // busy with the request low: held back at a start, or waiting for the
  // acknowledge to fall; the response time bounds both
  logic upd_give_up;
  logic mstr_give_up;
  assign upd_give_up = upd_busy && !dfi_phyupd_req && dfi_phyupd_ack && (upd_raised_q || !win_release)
      && upd_quiet_q + 1'b1 >= upd_resp_limit;
  assign mstr_give_up = mstr_busy && !dfi_phymstr_req && dfi_phymstr_ack && (mstr_raised_q || !win_release)
      && mstr_quiet_q + 1'b1 >= mstr_resp_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_high_q <= '0;
      mstr_high_q <= '0;
      upd_acked_q <= 1'b0;
      mstr_acked_q <= 1'b0;
      upd_window_q <= '0;
      mstr_window_q <= '0;
      upd_withdrawn_q <= 1'b0;
      mstr_withdrawn_q <= 1'b0;
      upd_idle_q <= '0;
      mstr_idle_q <= '0;
      out_of_reset_q <= 1'b0;
      upd_raised_q <= 1'b0;
      mstr_raised_q <= 1'b0;
      upd_gap_q <= '0;
      mstr_gap_q <= '0;
      upd_quiet_q <= '0;
      mstr_quiet_q <= '0;
      upd_stuck_q <= 1'b0;
      mstr_stuck_q <= 1'b0;
    end else begin
      upd_quiet_q <= (upd_busy && !dfi_phyupd_req) ? upd_quiet_q + 1'b1 : '0;
      mstr_quiet_q <= (mstr_busy && !dfi_phymstr_req) ? mstr_quiet_q + 1'b1 : '0;
      if (upd_give_up) upd_stuck_q <= 1'b1;
      else if (dfi_phyupd_req) upd_stuck_q <= 1'b0;
      if (mstr_give_up) mstr_stuck_q <= 1'b1;
      else if (dfi_phymstr_req) mstr_stuck_q <= 1'b0;

      out_of_reset_q <= 1'b1;

      // the gap as loaded when the handshake ended
      if (upd_busy) upd_gap_q <= {1'b0, cfg_retry_gap};
      if (mstr_busy) mstr_gap_q <= {1'b0, cfg_retry_gap};

      upd_high_q <= dfi_phyupd_req ? upd_high_q + 1'b1 : '0;
      upd_acked_q <= dfi_phyupd_req & (upd_acked_q | dfi_phyupd_ack);
      upd_window_q <= (dfi_phyupd_req && (upd_acked_q || dfi_phyupd_ack)) ? upd_window_q + 1'b1 : '0;
      if (dfi_phyupd_req && !upd_acked_q && !dfi_phyupd_ack) begin
        upd_withdrawn_q <= 1'b1;
      end else if (dfi_phyupd_req) begin
        upd_withdrawn_q <= 1'b0;
      end
      upd_raised_q <= upd_busy && (upd_raised_q || dfi_phyupd_req);
      if (upd_busy && !dfi_phyupd_req && !upd_raised_q && win_release) begin
        upd_withdrawn_q <= 1'b1;
      end
      upd_idle_q <= upd_busy ? '0 : (upd_idle_q == '1 ? upd_idle_q : upd_idle_q + 1'b1);

      mstr_high_q <= dfi_phymstr_req ? mstr_high_q + 1'b1 : '0;
      mstr_acked_q <= dfi_phymstr_req & (mstr_acked_q | dfi_phymstr_ack);
      mstr_window_q <= (dfi_phymstr_req && (mstr_acked_q || dfi_phymstr_ack)) ? mstr_window_q + 1'b1 : '0;
      if (dfi_phymstr_req && !mstr_acked_q && !dfi_phymstr_ack) begin
        mstr_withdrawn_q <= 1'b1;
      end else if (dfi_phymstr_req) begin
        mstr_withdrawn_q <= 1'b0;
      end
      mstr_raised_q <= mstr_busy && (mstr_raised_q || dfi_phymstr_req);
      if (mstr_busy && !dfi_phymstr_req && !mstr_raised_q && win_release) begin
        mstr_withdrawn_q <= 1'b1;
      end
      mstr_idle_q <= mstr_busy ? '0 : (mstr_idle_q == '1 ? mstr_idle_q : mstr_idle_q + 1'b1);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // outputs in reset
  a_reset_outputs :
  assert property (disable iff (1'b0) !rst_n |=> !dfi_phyupd_req && !dfi_phymstr_req
                   && dfi_phyupd_type == '0 && !upd_ready && !mstr_ready);

  // arbiter side
  a_start_exclusive :
  assert property (!(upd_start && mstr_start));

  // exclusive requests
  a_req_exclusive :
  assert property (!(dfi_phyupd_req && dfi_phymstr_req));
  a_busy_exclusive :
  assert property (!(upd_busy && mstr_busy));
  a_ready_idle :
  assert property ((upd_ready || mstr_ready) |-> !upd_busy && !mstr_busy);

  // start to request
  a_upd_start :
  assert property (rst_n && live_q && upd_start && upd_ready && !mstr_start && !dfi_phyupd_ack |=>
                   dfi_phyupd_req && upd_busy && dfi_phyupd_type == $past(upd_type));
  a_mstr_start :
  assert property (rst_n && live_q && mstr_start && mstr_ready && !upd_start && !dfi_phymstr_ack |=>
                   dfi_phymstr_req && mstr_busy);
  a_upd_req_busy :
  assert property (dfi_phyupd_req |-> upd_busy);
  a_mstr_req_busy :
  assert property (dfi_phymstr_req |-> mstr_busy);
  a_upd_type_stable :
  assert property (rst_n && live_q && dfi_phyupd_req |=> !dfi_phyupd_req || $stable(dfi_phyupd_type));

  // never raised over a high acknowledge
  a_upd_raise_ack_low :
  assert property (rst_n && live_q && !dfi_phyupd_req ##1 dfi_phyupd_req |-> !$past(dfi_phyupd_ack));
  a_mstr_raise_ack_low :
  assert property (rst_n && live_q && !dfi_phymstr_req ##1 dfi_phymstr_req |-> !$past(dfi_phymstr_ack));

  // response limit
  a_upd_resp_limit :
  assert property (dfi_phyupd_req && !upd_acked_q |-> upd_high_q < upd_resp_limit);
  a_mstr_resp_limit :
  assert property (dfi_phymstr_req && !mstr_acked_q |-> mstr_high_q < mstr_resp_limit);
  a_upd_timeout :
  assert property (rst_n && live_q && upd_timeout |-> !dfi_phyupd_req && $past(dfi_phyupd_req)
                   && !$past(upd_acked_q) && !$past(dfi_phyupd_ack));
  a_mstr_timeout :
  assert property (rst_n && live_q && mstr_timeout |-> !dfi_phymstr_req && $past(dfi_phymstr_req)
                   && !$past(mstr_acked_q) && !$past(dfi_phymstr_ack));
  a_upd_timeout_when_due :
  assert property (rst_n && live_q && dfi_phyupd_req && !dfi_phyupd_ack && !upd_acked_q && !win_release
                   && upd_high_q == upd_resp_limit - 1'b1 |=> upd_timeout);
  a_mstr_timeout_when_due :
  assert property (rst_n && live_q && dfi_phymstr_req && !dfi_phymstr_ack && !mstr_acked_q && !win_release
                   && mstr_high_q == mstr_resp_limit - 1'b1 |=> mstr_timeout);

  a_upd_timeout_exact :
  assert property (rst_n && live_q && upd_timeout |-> $past(upd_high_q) + 1'b1 == upd_resp_limit);
  a_mstr_timeout_exact :
  assert property (rst_n && live_q && mstr_timeout |-> $past(mstr_high_q) + 1'b1 == mstr_resp_limit);
  a_upd_resp_held :
  assert property (rst_n && live_q && dfi_phyupd_req && !dfi_phyupd_ack && !upd_acked_q && !win_release
                   && upd_high_q + 1'b1 < upd_resp_limit |=> dfi_phyupd_req);
  a_mstr_resp_held :
  assert property (rst_n && live_q && dfi_phymstr_req && !dfi_phymstr_ack && !mstr_acked_q && !win_release
                   && mstr_high_q + 1'b1 < mstr_resp_limit |=> dfi_phymstr_req);

  // window only after an acknowledged request
  a_window_acked :
  assert property (win_open |-> (dfi_phyupd_req && upd_acked_q)
                   || (dfi_phymstr_req && mstr_acked_q));
  a_upd_window_opens :
  assert property (rst_n && live_q && dfi_phyupd_req && dfi_phyupd_ack && !upd_acked_q
                   && upd_window_limit > 1 |=> win_open);
  a_mstr_window_opens :
  assert property (rst_n && live_q && dfi_phymstr_req && dfi_phymstr_ack && !mstr_acked_q
                   && mstr_window_limit > 1 |=> win_open);
  a_no_window_after_timeout :
  assert property ((upd_timeout || mstr_timeout) |-> !win_open);

  // window length
  a_upd_window_limit :
  assert property (dfi_phyupd_req && upd_acked_q |-> upd_window_q < upd_window_limit);
  a_mstr_window_limit :
  assert property (dfi_phymstr_req && mstr_acked_q |-> mstr_window_q < mstr_window_limit);
  a_upd_remaining :
  assert property (win_open && dfi_phyupd_req |->
                   {1'b0, win_remaining} == upd_window_limit - upd_window_q);
  a_mstr_remaining :
  assert property (win_open && dfi_phymstr_req |->
                   {1'b0, win_remaining} == mstr_window_limit - mstr_window_q);
  a_window_held :
  assert property (rst_n && live_q && win_open && !win_release && win_remaining > 1
                   && (dfi_phyupd_req ? dfi_phyupd_ack : dfi_phymstr_ack) |=> win_open);
  a_release_ends_window :
  assert property (rst_n && live_q && win_open && win_release && !win_lost |=>
                   !dfi_phyupd_req && !dfi_phymstr_req);

  // protocol errors
  // a lost acknowledge closes the window at once and the request falls
  // after the lane in progress, at most three cycles later
  a_upd_ack_drop :
  assert property (rst_n && live_q && win_open && dfi_phyupd_req && !dfi_phyupd_ack |=>
                   proto_err && !win_open);
  a_mstr_ack_drop :
  assert property (rst_n && live_q && win_open && dfi_phymstr_req && !dfi_phymstr_ack |=>
                   proto_err && !win_open);
  a_upd_drop_fall :
  assert property (rst_n && live_q && win_open && dfi_phyupd_req && !dfi_phyupd_ack |->
                   ##[1:3] !dfi_phyupd_req);
  a_mstr_drop_fall :
  assert property (rst_n && live_q && win_open && dfi_phymstr_req && !dfi_phymstr_ack |->
                   ##[1:3] !dfi_phymstr_req);
  a_lost_window :
  assert property (win_lost == (win_open && (dfi_phyupd_req ? !dfi_phyupd_ack : !dfi_phymstr_ack)));
  a_upd_ack_stray :
  assert property (rst_n && live_q && !dfi_phyupd_ack ##1 dfi_phyupd_ack && !upd_busy |=> proto_err);
  a_mstr_ack_stray :
  assert property (rst_n && live_q && !dfi_phymstr_ack ##1 dfi_phymstr_ack && !mstr_busy |=> proto_err);

  // idle only with request and acknowledge low, or an acknowledge that
  // stayed high past the response time
  a_upd_busy_fall :
  assert property (rst_n && live_q && upd_busy ##1 !upd_busy |-> $past(!dfi_phyupd_req
                   && (!dfi_phyupd_ack || win_release || upd_quiet_q + 1'b1 >= upd_resp_limit)));
  a_mstr_busy_fall :
  assert property (rst_n && live_q && mstr_busy ##1 !mstr_busy |-> $past(!dfi_phymstr_req
                   && (!dfi_phymstr_ack || win_release || mstr_quiet_q + 1'b1 >= mstr_resp_limit)));
  a_upd_wait_bound :
  assert property (upd_busy && !dfi_phyupd_req |-> upd_quiet_q < upd_resp_limit);
  a_mstr_wait_bound :
  assert property (mstr_busy && !dfi_phymstr_req |-> mstr_quiet_q < mstr_resp_limit);
  a_upd_give_up :
  assert property (rst_n && live_q && upd_give_up |=> !upd_busy && !dfi_phyupd_req && proto_err);
  a_mstr_give_up :
  assert property (rst_n && live_q && mstr_give_up |=> !mstr_busy && !dfi_phymstr_req && proto_err);

  // retry gap, after a withdrawal or an acknowledge held too long
  a_upd_gap :
  assert property (rst_n && live_q && !upd_busy ##1 upd_busy && (upd_withdrawn_q || upd_stuck_q) |->
                   upd_idle_q > upd_gap_q);
  a_mstr_gap :
  assert property (rst_n && live_q && !mstr_busy ##1 mstr_busy && (mstr_withdrawn_q || mstr_stuck_q) |->
                   mstr_idle_q > mstr_gap_q);
  a_upd_ready_gap :
  assert property (upd_ready && (upd_withdrawn_q || upd_stuck_q) |-> upd_idle_q >= upd_gap_q);
  a_mstr_ready_gap :
  assert property (mstr_ready && (mstr_withdrawn_q || mstr_stuck_q) |-> mstr_idle_q >= mstr_gap_q);
  a_upd_ready_after_window :
  assert property (rst_n && live_q &&
                   out_of_reset_q && !upd_busy && !mstr_busy && !upd_withdrawn_q && !upd_stuck_q
                   && $past(!upd_start) |-> upd_ready);
  a_upd_ready_after_gap :
  assert property (rst_n && live_q &&
                   out_of_reset_q && !upd_busy && !mstr_busy && (upd_withdrawn_q || upd_stuck_q)
                   && upd_idle_q >= upd_gap_q && $past(!upd_start) |-> upd_ready);
  a_mstr_ready_after_window :
  assert property (rst_n && live_q &&
                   out_of_reset_q && !upd_busy && !mstr_busy && !mstr_withdrawn_q && !mstr_stuck_q
                   && $past(!mstr_start) |-> mstr_ready);
  a_mstr_ready_after_gap :
  assert property (rst_n && live_q &&
                   out_of_reset_q && !upd_busy && !mstr_busy && (mstr_withdrawn_q || mstr_stuck_q)
                   && mstr_idle_q >= mstr_gap_q && $past(!mstr_start) |-> mstr_ready);

  // control state leaves a real reset cleared; power-up state before the
  // first reset is random in simulation
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  a_reset_state :
  assert property (@(posedge clk) reset_seen_q && $rose(rst_n) |-> !withdrawn_reg && type_reg == '0);

endmodule

bind fmp_phyupd fmp_phyupd_sva u_phyupd_sva (
  .clk(clk),
  .rst_n(rst_n),
  .cfg_tphyupd_resp(cfg_tphyupd_resp),
  .cfg_tphyupd_window(cfg_tphyupd_window),
  .cfg_tphymstr_resp(cfg_tphymstr_resp),
  .cfg_tphymstr_window(cfg_tphymstr_window),
  .cfg_retry_gap(cfg_retry_gap),
  .upd_start(upd_start),
  .upd_type(upd_type),
  .mstr_start(mstr_start),
  .win_release(win_release),
  .upd_busy(upd_busy),
  .mstr_busy(mstr_busy),
  .upd_ready(upd_ready),
  .mstr_ready(mstr_ready),
  .win_open(win_open),
  .win_lost(win_lost),
  .win_remaining(win_remaining),
  .upd_timeout(upd_timeout),
  .mstr_timeout(mstr_timeout),
  .proto_err(proto_err),
  .dfi_phyupd_req(dfi_phyupd_req),
  .dfi_phyupd_type(dfi_phyupd_type),
  .dfi_phyupd_ack(dfi_phyupd_ack),
  .dfi_phymstr_req(dfi_phymstr_req),
  .dfi_phymstr_ack(dfi_phymstr_ack),
  .withdrawn_reg(withdrawn_reg),
  .type_reg(type_reg)
);

module fmp_window_port_sva #(
    parameter int NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic upd_busy,
    input logic mstr_busy,
    input logic [`FMP_OWNER_W-1:0] owner,
    input logic dfi_phyupd_req,
    input logic dfi_phyupd_ack,
    input logic dfi_phymstr_req,
    input logic dfi_phymstr_ack,
    input logic dfi_ctrlupd_req,
    input logic dfi_ctrlupd_ack,
    input logic [NUM_CHANNELS-1:0] m_cmd_valid,
    input logic m_code_valid,
    input logic code_first
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic phy_busy;
  logic phy_req;
  logic phy_granted;
  logic ctrl_owned;
  logic ctrl_granted;

  assign phy_busy = upd_busy || mstr_busy;
  assign phy_req = upd_busy ? dfi_phyupd_req : dfi_phymstr_req;
  assign phy_granted = upd_busy ? dfi_phyupd_req && dfi_phyupd_ack : dfi_phymstr_req && dfi_phymstr_ack;
  assign ctrl_owned = owner == `FMP_OWNER_CTRLUPD;
  assign ctrl_granted = dfi_ctrlupd_req && dfi_ctrlupd_ack;

  // commands and the first beat of a unit only in cycles with request and acknowledge high; after
  // a loss only the lane in progress finishes, while the request (phyupd, phymstr) or the
  // acknowledge (ctrlupd) stays high
  a_phy_cmd_granted :
  assert property (phy_busy && m_cmd_valid != '0 |-> phy_granted)
  else $error("command in a PHY window cycle without request and acknowledge");
  a_phy_first_beat_granted :
  assert property (phy_busy && m_code_valid && code_first |-> phy_granted)
  else $error("first beat of a unit in a PHY window cycle without request and acknowledge");
  a_phy_beat_requested :
  assert property (phy_busy && m_code_valid |-> phy_req)
  else $error("code beat after the PHY request fell");
  a_ctrl_cmd_granted :
  assert property (ctrl_owned && m_cmd_valid != '0 |-> ctrl_granted)
  else $error("command in a ctrlupd window cycle without request and acknowledge");
  a_ctrl_first_beat_granted :
  assert property (ctrl_owned && m_code_valid && code_first |-> ctrl_granted)
  else $error("first beat of a unit in a ctrlupd window cycle without request and acknowledge");
  a_ctrl_beat_acknowledged :
  assert property (ctrl_owned && m_code_valid |-> dfi_ctrlupd_ack)
  else $error("code beat after the ctrlupd acknowledge fell");

  c_phy_loss_in_sequence :
  cover property (phy_busy && phy_req && !phy_granted && $past(m_cmd_valid != '0));
  c_phy_loss_after_first_beat :
  cover property (phy_busy && phy_req && !phy_granted && $past(m_code_valid && code_first));

endmodule

bind fmp_top fmp_window_port_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_window_port_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .upd_busy(upd_busy),
    .mstr_busy(mstr_busy),
    .owner(owner),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .m_cmd_valid(m_cmd_valid),
    .m_code_valid(m_code_valid),
    .code_first(u_code_file.u_stream.b2_first_reg)
);
