`include "fmp_defs.vh"

module fmp_lp_freq_props (
  input logic clk,
  input logic rst_n,
  input logic [`FMP_TIMER_W-1:0] cfg_tlp_resp,
  input logic [16*`FMP_TIMER_W-1:0] cfg_tlp_wakeup,
  input logic req,
  input logic [`FMP_WAKEUP_W-1:0] wakeup,
  input logic eligible,
  input logic tail_ok,
  input logic release_ok,
  input logic [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
  input logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
  input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,
  input logic [`FMP_TIMER_W-1:0] cfg_tphymstr_window,
  input logic [`FMP_TIMER_W-1:0] cfg_retry_gap,
  input logic upd_start,
  input logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type,
  input logic mstr_start,
  input logic win_release,
  input logic dfi_phyupd_ack,
  input logic dfi_phymstr_ack,
  input logic [`FMP_OWNER_W-1:0] owner,
  input logic ctrlupd_claim,
  input logic hard_age,
  input logic freq_quiet,
  input logic dfi_init_start,
  input logic dfi_ctrlupd_req,
  input logic dfi_ctrlupd_ack
);

  localparam int TimerW = `FMP_TIMER_W;
  localparam int WakeMax = 6;
  localparam int RespMax = 5;

  logic ack;
  logic take;
  logic holding;
  logic exiting;
  logic settled;
  logic [TimerW-1:0] wake_cycles;
  logic [TimerW-1:0] ack_cycles;
  logic proto_err;

  fmp_lp_handshake u_handshake (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_tlp_resp(cfg_tlp_resp),
    .cfg_tlp_wakeup(cfg_tlp_wakeup),
    .req(req),
    .wakeup(wakeup),
    .ack(ack),
    .eligible(eligible),
    .tail_ok(tail_ok),
    .release_ok(release_ok),
    .take(take),
    .holding(holding),
    .exiting(exiting),
    .settled(settled),
    .wake_cycles(wake_cycles),
    .ack_cycles(ack_cycles),
    .proto_err(proto_err)
  );

  // the PHY engine whose stale acknowledges low power ignores
  logic dfi_phyupd_req;
  logic dfi_phymstr_req;
  logic upd_ack_stale;
  logic mstr_ack_stale;

  fmp_phyupd u_phyupd (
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
    .upd_busy(),
    .mstr_busy(),
    .phy_last(),
    .upd_ready(),
    .mstr_ready(),
    .win_open(),
    .win_lost(),
    .win_remaining(),
    .upd_timeout(),
    .mstr_timeout(),
    .proto_err(),
    .upd_ack_stale(upd_ack_stale),
    .mstr_ack_stale(mstr_ack_stale),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_type(),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack)
  );

  // the admission of a low-power request, against the same PHY engine
  logic admit_eligible;
  logic admit_tail_ok;

  fmp_lp_admit u_admit (
    .clk(clk),
    .rst_n(rst_n),
    .owner(owner),
    .ctrlupd_claim(ctrlupd_claim),
    .hard_age(hard_age),
    .freq_quiet(freq_quiet),
    .dfi_init_start(dfi_init_start),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack),
    .phyupd_ack_stale(upd_ack_stale),
    .phymstr_ack_stale(mstr_ack_stale),
    .eligible(admit_eligible),
    .tail_ok(admit_tail_ok)
  );

  // reset first, then wakeup times that the depth can cover, changed only by a reset
  // like active copies
  logic started;
  logic in_reset_q;
  logic [16*TimerW-1:0] wakeup_q;
  logic [TimerW-1:0] resp_q;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    wakeup_q <= cfg_tlp_wakeup;
    resp_q <= cfg_tlp_resp;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    for (int i = 0; i < 16; i++) begin
      assume (cfg_tlp_wakeup[i*TimerW+:TimerW] >= 2);
      assume (cfg_tlp_wakeup[i*TimerW+:TimerW] <= WakeMax);
    end
    assume (cfg_tlp_resp >= 2);
    assume (cfg_tlp_resp <= RespMax);
    if (started && !in_reset_q) assume (cfg_tlp_wakeup == wakeup_q);
    if (started && !in_reset_q) assume (cfg_tlp_resp == resp_q);
  end

  // an independent account of the handshake
  logic req_q;
  logic ack_q;
  logic take_q;
  logic leaving_q;
  logic [TimerW-1:0] limit_q;
  logic [TimerW-1:0] since_fall_q;
  logic [TimerW-1:0] high_q;
  logic [TimerW-1:0] req_high_q;
  logic refused_q;

  wire first = req && !req_q;
  wire [TimerW-1:0] sampled = cfg_tlp_wakeup[wakeup*TimerW+:TimerW];
  wire leaving = ack && (leaving_q || !req);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      ack_q <= 1'b0;
      take_q <= 1'b0;
      leaving_q <= 1'b0;
      limit_q <= '0;
      since_fall_q <= '0;
      high_q <= '0;
      req_high_q <= '0;
      in_reset_q <= 1'b1;
      refused_q <= 1'b0;
    end else begin
      req_q <= req;
      ack_q <= ack;
      take_q <= take;
      leaving_q <= leaving;
      if (ack && !ack_q) limit_q <= sampled;
      since_fall_q <= leaving ? since_fall_q + 1'b1 : '0;
      high_q <= !ack ? '0 : (&high_q ? high_q : high_q + 1'b1);
      req_high_q <= !req ? '0 : (&req_high_q ? req_high_q : req_high_q + 1'b1);
      in_reset_q <= 1'b0;
      refused_q <= req && (refused_q || (!ack && !take && !tail_ok));
    end
  end

  // taken only when allowed, with the acknowledge low, in the first cycle of a request or
  // in time for an acknowledge by cycle T_LP.RESP
  always @(posedge clk) begin
    if (rst_n) assert (!take || (req && eligible && !ack && (first || req_high_q + 2 <= cfg_tlp_resp)));
  end

  // a request not allowed in its first cycle is taken later only behind the release tail,
  // which lasts one cycle, so in its second cycle
  always @(posedge clk) begin
    if (rst_n && take && !first) assert (req_q && req_high_q == 1);
  end

  // a request neither taken nor waiting behind a release, as one refused at the
  // hard age, is never taken before it falls
  always @(posedge clk) begin
    if (rst_n) assert (!(take && refused_q));
  end

  // the acknowledge is seen no later than cycle T_LP.RESP of its request
  always @(posedge clk) begin
    if (rst_n && ack && !ack_q && !in_reset_q) assert (req_high_q + 1 <= cfg_tlp_resp);
  end

  // the acknowledge rises exactly one cycle after a take
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert ((ack && !ack_q) == take_q);
  end

  // held while its request is high, until the request first falls
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!(ack_q && !ack && !leaving_q));
  end

  // low again within the wakeup time sampled when it rose
  always @(posedge clk) begin
    if (rst_n) assert (!(ack && leaving_q && since_fall_q >= limit_q));
  end

  // the sampled wakeup time is what the unit reports through the residency
  always @(posedge clk) begin
    if (rst_n && ack && ack_q) assert (settled && wake_cycles == limit_q);
  end

  // the drain count is the number of cycles the acknowledge has been high
  always @(posedge clk) begin
    if (rst_n && ack) assert (ack_cycles == high_q);
  end

  // a request raised again before the acknowledge fell is flagged and never taken
  always @(posedge clk) begin
    if (rst_n) assert (proto_err == (first && ack));
  end

  // a stale mark never hides the answer to a raised request
  always @(posedge clk) begin
    if (rst_n) assert (!(upd_ack_stale & dfi_phyupd_req) && !(mstr_ack_stale & dfi_phymstr_req));
  end

  // an eligible request is taken in its first cycle unless its acknowledge is
  // still high
  always @(posedge clk) begin
    if (rst_n) assert (!(first && eligible && !ack) || take);
  end

  // admission: with the owner NONE a PHY acknowledge holds off nothing, stale
  // or with no request; in the release cycles of an ended handshake only a
  // live acknowledge does; the hard-age condition holds off every request
  logic ctrlupd_req_q;

  always @(posedge clk) begin
    ctrlupd_req_q <= rst_n && dfi_ctrlupd_req;
  end

  wire admit_free = (owner == `FMP_OWNER_NONE) && !ctrlupd_claim && !(dfi_ctrlupd_req && !ctrlupd_req_q)
      && !dfi_phyupd_req && !dfi_phymstr_req && freq_quiet && !dfi_init_start && !hard_age;
  wire admit_leaving = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR)
      || (owner == `FMP_OWNER_CTRLUPD);

  always @(posedge clk) begin
    if (rst_n) assert (!admit_free || admit_eligible);
  end
  always @(posedge clk) begin
    if (rst_n) assert (!hard_age || !admit_eligible);
  end
  always @(posedge clk) begin
    if (rst_n) assert (!admit_eligible || (owner == `FMP_OWNER_NONE) || (owner == `FMP_OWNER_LOWPOWER));
  end
  always @(posedge clk) begin
    if (rst_n)
      assert (admit_tail_ok == (admit_leaving && freq_quiet && !dfi_init_start && !dfi_ctrlupd_req
        && !dfi_ctrlupd_ack && !dfi_phyupd_req && !dfi_phymstr_req
        && (!dfi_phyupd_ack || upd_ack_stale) && (!dfi_phymstr_ack || mstr_ack_stale)));
  end

  // residency flags
  always @(posedge clk) begin
    if (rst_n) assert (holding == (ack && req && !leaving_q));
  end
  always @(posedge clk) begin
    if (rst_n) assert (exiting == leaving);
  end

  // outputs low in the cycle after reset
  always @(posedge clk) begin
    if (rst_n && in_reset_q) assert (!ack && !proto_err && !exiting);
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) cover (ack_q && !ack && since_fall_q == limit_q - 1'b1 && limit_q == WakeMax);
  end
  always @(posedge clk) begin
    if (rst_n) cover (proto_err);
  end
  always @(posedge clk) begin
    if (rst_n) cover (take && !first && cfg_tlp_resp == RespMax);
  end
  always @(posedge clk) begin
    if (rst_n) cover (holding && ack_cycles == 4);
  end
  always @(posedge clk) begin
    if (rst_n) cover (refused_q && req && !ack && eligible && tail_ok);
  end
  always @(posedge clk) begin
    if (rst_n) cover (upd_ack_stale && dfi_phyupd_ack && upd_start);
  end
  // an acknowledge with no request, a request admitted beside it
  always @(posedge clk) begin
    if (rst_n) cover (admit_eligible && dfi_phyupd_ack && !upd_ack_stale && !dfi_phyupd_req);
  end
  always @(posedge clk) begin
    if (rst_n) cover (admit_tail_ok && dfi_phymstr_ack && mstr_ack_stale);
  end

endmodule
