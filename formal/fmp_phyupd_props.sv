`include "fmp_defs.vh"

module fmp_phyupd_props (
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
  input logic dfi_phyupd_ack,
  input logic dfi_phymstr_ack
);

  localparam int TimerW = `FMP_TIMER_W;
  localparam int TypeW = `FMP_PHYUPD_TYPE_W;
  localparam int CountW = 5;
  localparam int RespMax = 4;
  localparam int WindowMax = 6;
  localparam int GapMax = 3;

  logic upd_busy;
  logic mstr_busy;
  logic upd_ready;
  logic mstr_ready;
  logic win_open;
  logic win_lost;
  logic [TimerW-1:0] win_remaining;
  logic upd_timeout;
  logic mstr_timeout;
  logic proto_err;
  logic dfi_phyupd_req;
  logic [TypeW-1:0] dfi_phyupd_type;
  logic dfi_phymstr_req;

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
    .dfi_phymstr_ack(dfi_phymstr_ack)
  );

  // reset first, then a small configuration that only a reset changes
  logic started;
  logic in_reset_q;
  logic [TimerW-1:0] upd_resp_q;
  logic [4*TimerW-1:0] upd_window_q;
  logic [TimerW-1:0] mstr_resp_q;
  logic [TimerW-1:0] mstr_window_q;
  logic [TimerW-1:0] gap_q;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    upd_resp_q <= cfg_tphyupd_resp;
    upd_window_q <= cfg_tphyupd_window;
    mstr_resp_q <= cfg_tphymstr_resp;
    mstr_window_q <= cfg_tphymstr_window;
    gap_q <= cfg_retry_gap;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (cfg_tphyupd_resp <= RespMax);
    assume (cfg_tphymstr_resp <= RespMax);
    assume (cfg_tphymstr_window <= WindowMax);
    assume (cfg_retry_gap <= GapMax);
    for (int i = 0; i < 4; i++) begin
      assume (cfg_tphyupd_window[i*TimerW+:TimerW] <= WindowMax);
    end
    if (started && !in_reset_q) begin
      assume (cfg_tphyupd_resp == upd_resp_q);
      assume (cfg_tphyupd_window == upd_window_q);
      assume (cfg_tphymstr_resp == mstr_resp_q);
      assume (cfg_tphymstr_window == mstr_window_q);
      assume (cfg_retry_gap == gap_q);
    end
  end

  // limits of the live request
  logic [CountW-1:0] upd_limit;
  logic [CountW-1:0] mstr_limit;
  logic [CountW-1:0] upd_window_limit;
  logic [CountW-1:0] mstr_window_limit;

  assign upd_limit = (cfg_tphyupd_resp == '0) ? CountW'(1) : CountW'(cfg_tphyupd_resp);
  assign mstr_limit = (cfg_tphymstr_resp == '0) ? CountW'(1) : CountW'(cfg_tphymstr_resp);
  assign upd_window_limit = CountW'(cfg_tphyupd_window[dfi_phyupd_type*TimerW+:TimerW]);
  assign mstr_window_limit = CountW'(cfg_tphymstr_window);

  // request history
  logic [CountW-1:0] upd_high_q;
  logic [CountW-1:0] mstr_high_q;
  logic [CountW-1:0] upd_acked_for_q;
  logic [CountW-1:0] mstr_acked_for_q;
  logic upd_acked_q;
  logic mstr_acked_q;
  logic upd_req_q;
  logic upd_ack_q;
  logic mstr_req_q;
  logic mstr_ack_q;
  logic [TypeW-1:0] upd_type_q;
  logic [CountW-1:0] upd_quiet_q;
  logic [CountW-1:0] mstr_quiet_q;
  logic [CountW-1:0] upd_busy_q;
  logic [CountW-1:0] mstr_busy_q;
  logic [1:0] upd_lost_q;
  logic [1:0] mstr_lost_q;
  logic upd_raised_q;
  logic mstr_raised_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_high_q <= '0;
      mstr_high_q <= '0;
      upd_acked_for_q <= '0;
      mstr_acked_for_q <= '0;
      upd_acked_q <= 1'b0;
      mstr_acked_q <= 1'b0;
      upd_req_q <= 1'b0;
      upd_ack_q <= 1'b0;
      mstr_req_q <= 1'b0;
      mstr_ack_q <= 1'b0;
      upd_type_q <= '0;
      in_reset_q <= 1'b1;
      upd_quiet_q <= '0;
      mstr_quiet_q <= '0;
      upd_busy_q <= '0;
      mstr_busy_q <= '0;
      upd_lost_q <= '0;
      mstr_lost_q <= '0;
      upd_raised_q <= 1'b0;
      mstr_raised_q <= 1'b0;
    end else begin
      upd_quiet_q <= !(upd_busy && !dfi_phyupd_req) ? '0 : (&upd_quiet_q ? upd_quiet_q : upd_quiet_q + 1'b1);
      mstr_quiet_q <= !(mstr_busy && !dfi_phymstr_req) ? '0 : (&mstr_quiet_q ? mstr_quiet_q : mstr_quiet_q + 1'b1);
      upd_busy_q <= !upd_busy ? '0 : (&upd_busy_q ? upd_busy_q : upd_busy_q + 1'b1);
      mstr_busy_q <= !mstr_busy ? '0 : (&mstr_busy_q ? mstr_busy_q : mstr_busy_q + 1'b1);
      upd_lost_q <= (win_lost && dfi_phyupd_req) ? 2'd1 :
          ((upd_lost_q != 2'd0 && dfi_phyupd_req && upd_lost_q != 2'd3) ? upd_lost_q + 1'b1 : 2'd0);
      mstr_lost_q <= (win_lost && dfi_phymstr_req) ? 2'd1 :
          ((mstr_lost_q != 2'd0 && dfi_phymstr_req && mstr_lost_q != 2'd3) ? mstr_lost_q + 1'b1 : 2'd0);
      upd_raised_q <= upd_busy && (upd_raised_q || dfi_phyupd_req);
      mstr_raised_q <= mstr_busy && (mstr_raised_q || dfi_phymstr_req);

      upd_high_q <= !dfi_phyupd_req ? '0 : (&upd_high_q ? upd_high_q : upd_high_q + 1'b1);
      mstr_high_q <= !dfi_phymstr_req ? '0 : (&mstr_high_q ? mstr_high_q : mstr_high_q + 1'b1);
      upd_acked_q <= dfi_phyupd_req && (upd_acked_q || dfi_phyupd_ack);
      mstr_acked_q <= dfi_phymstr_req && (mstr_acked_q || dfi_phymstr_ack);
      upd_acked_for_q <= !(dfi_phyupd_req && (upd_acked_q || dfi_phyupd_ack)) ? '0 :
          (&upd_acked_for_q ? upd_acked_for_q : upd_acked_for_q + 1'b1);
      mstr_acked_for_q <= !(dfi_phymstr_req && (mstr_acked_q || dfi_phymstr_ack)) ? '0 :
          (&mstr_acked_for_q ? mstr_acked_for_q : mstr_acked_for_q + 1'b1);
      upd_req_q <= dfi_phyupd_req;
      upd_ack_q <= dfi_phyupd_ack;
      mstr_req_q <= dfi_phymstr_req;
      mstr_ack_q <= dfi_phymstr_ack;
      upd_type_q <= dfi_phyupd_type;
      in_reset_q <= 1'b0;
    end
  end

  // request withdrawn by cycle T+1 without an acknowledge
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phyupd_req && !upd_acked_q && upd_high_q >= upd_limit));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phymstr_req && !mstr_acked_q && mstr_high_q >= mstr_limit));
  end

  // no window without an acknowledged request
  always @(posedge clk) begin
    if (rst_n) assert (!win_open || (dfi_phyupd_req && upd_acked_q)
        || (dfi_phymstr_req && mstr_acked_q));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(win_open && (upd_timeout || mstr_timeout)));
  end

  // one request at a time
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phyupd_req && dfi_phymstr_req));
  end

  // type held while the request is high
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phyupd_req && upd_req_q) || dfi_phyupd_type == upd_type_q);
  end

  // window length per type
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phyupd_req && upd_acked_q && upd_acked_for_q >= upd_window_limit));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phymstr_req && mstr_acked_q
        && mstr_acked_for_q >= mstr_window_limit));
  end

  // never raised while its acknowledge is high
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phyupd_req && !upd_req_q && upd_ack_q));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phymstr_req && !mstr_req_q && mstr_ack_q));
  end

  // a lost acknowledge: window closed at once, request down within three cycles
  always @(posedge clk) begin
    if (rst_n) assert (win_lost == (win_open && (dfi_phyupd_req ? !dfi_phyupd_ack : !dfi_phymstr_ack)));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(win_open && (upd_lost_q != 2'd0 || mstr_lost_q != 2'd0)));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phyupd_req && upd_lost_q == 2'd3));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(dfi_phymstr_req && mstr_lost_q == 2'd3));
  end

  // busy with the request low (held back at a start, or waiting for the
  // acknowledge to fall) for at most the response time
  always @(posedge clk) begin
    if (rst_n) assert (!(upd_busy && !dfi_phyupd_req && upd_quiet_q >= upd_limit));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(mstr_busy && !dfi_phymstr_req && mstr_quiet_q >= mstr_limit));
  end

  // and it ends as a protocol error when the acknowledge is still high
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && $past(upd_busy && !dfi_phyupd_req && dfi_phyupd_ack
        && (upd_raised_q || !win_release) && upd_quiet_q + 1'b1 >= upd_limit)) begin
      assert (proto_err && !upd_busy);
    end
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q && $past(mstr_busy && !dfi_phymstr_req && dfi_phymstr_ack
        && (mstr_raised_q || !win_release) && mstr_quiet_q + 1'b1 >= mstr_limit)) begin
      assert (proto_err && !mstr_busy);
    end
  end

  // whatever the controller does, a handshake ends: held back, response,
  // window, lost-acknowledge hold and the wait for the acknowledge to fall
  always @(posedge clk) begin
    if (rst_n) assert (upd_busy_q <= 3 * RespMax + WindowMax + 3);
  end
  always @(posedge clk) begin
    if (rst_n) assert (mstr_busy_q <= 3 * RespMax + WindowMax + 3);
  end

  // outputs low in the cycle after reset
  always @(posedge clk) begin
    if (rst_n && in_reset_q) assert (!dfi_phyupd_req && !dfi_phymstr_req && !upd_ready
        && !mstr_ready && dfi_phyupd_type == '0);
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) cover (win_open && dfi_phyupd_req && dfi_phyupd_type == 2'd3);
  end
  always @(posedge clk) begin
    if (rst_n) cover (win_open && dfi_phymstr_req);
  end
  always @(posedge clk) begin
    if (rst_n) cover (upd_timeout && dfi_phyupd_ack);
  end
  always @(posedge clk) begin
    if (rst_n) cover (mstr_timeout);
  end
  always @(posedge clk) begin
    if (rst_n) cover (upd_req_q && !dfi_phyupd_req && upd_acked_for_q == upd_window_limit);
  end
  always @(posedge clk) begin
    if (rst_n) cover (proto_err && upd_busy);
  end
  always @(posedge clk) begin
    if (rst_n) cover (upd_lost_q == 2'd2 && dfi_phyupd_req);
  end
  always @(posedge clk) begin
    if (rst_n) cover (proto_err && !upd_busy && !dfi_phyupd_req && dfi_phyupd_ack && upd_req_q == 1'b0
        && upd_quiet_q == 5'd0);
  end
  always @(posedge clk) begin
    if (rst_n) cover (proto_err && !mstr_busy && dfi_phymstr_ack && !mstr_raised_q && mstr_ack_q);
  end

endmodule
