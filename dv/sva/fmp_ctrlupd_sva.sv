`include "fmp_defs.vh"

module fmp_ctrlupd_sva (
    input wire clk,
    input wire rst_n,
    input wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_min,
    input wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_max,
    input wire [`FMP_OWNER_W-1:0] owner,
    input wire phy_req,
    input wire ctrlupd_grant,
    input wire ctrlupd_work,
    input wire ctrlupd_release,
    input wire ctrlupd_claim,
    input wire ctrlupd_win_open,
    input wire ctrlupd_lost,
    input wire [`FMP_TIMER_W-1:0] ctrlupd_remaining,
    input wire err_ctrlupd,
    input wire ctrlupd_req_live,
    input wire dfi_ctrlupd_req,
    input wire dfi_ctrlupd_ack
);

  // cycle number of the request, 1 in its first high cycle
  reg [`FMP_TIMER_W:0] req_count;
  reg req_prev;
  reg collided;
  reg fresh;
  reg [1:0] work_hist;
  reg [1:0] none_hist;
  reg [2:0] low_prev;

  // the checker's own state starts known, so a random power-up state of the
  // simulator cannot fire a check before the first reset
  initial begin
    req_count = 0;
    req_prev = 1'b0;
    collided = 1'b0;
    fresh = 1'b0;
    work_hist = 2'b00;
    none_hist = 2'b00;
    low_prev = 3'd0;
  end

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  reg live_q;
  always @(posedge clk) live_q <= rst_n;

  // a check that looks four edges back also waits for the three edges before
  reg live_2q;
  reg live_3q;
  reg live_4q;
  always @(posedge clk) {live_4q, live_3q, live_2q} <= {live_3q, live_2q, live_q};

  // cycles the request has been low, 1 in its first low cycle
  wire [3:0] low_count = dfi_ctrlupd_req ? 4'd0 : {1'b0, low_prev} + 1'b1;

  wire [`FMP_TIMER_W:0] req_cycle = !dfi_ctrlupd_req ? 0 : req_prev ? req_count + 1'b1 : 1;
  // the acknowledge's cycle of the request, also when the request has just
  // fallen under it
  wire [`FMP_TIMER_W+1:0] ack_cycle = req_count + 1'b1;
  wire phy_owner = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR);

  always @(posedge clk) begin
    req_prev <= dfi_ctrlupd_req;
    low_prev <= (low_count > 4'd7) ? 3'd7 : low_count[2:0];
    if (req_cycle != {(`FMP_TIMER_W + 1) {1'b1}}) req_count <= req_cycle;
    collided <= dfi_ctrlupd_req && (collided || ((phy_req || phy_owner) && !dfi_ctrlupd_ack));
    // a request that was already high at the end of reset is not a new one
    fresh <= rst_n && dfi_ctrlupd_req && (fresh || !req_prev);
    work_hist <= {work_hist[0], ctrlupd_work};
    none_hist <= {none_hist[0], owner == `FMP_OWNER_NONE && !phy_req};
  end

  // acknowledge only within T_CTRLUPD.MIN, only for a fresh request with work
  a_ack_in_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && $rose(dfi_ctrlupd_ack) |-> req_prev && ack_cycle <= cfg_tctrlupd_min);
  a_ack_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && $rose(dfi_ctrlupd_ack) |-> fresh);
  a_ack_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && $rose(dfi_ctrlupd_ack) |-> work_hist[1] && none_hist[1]);
  // the fit holds again in the decision cycle, so the window opens on it
  a_ack_work_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && $rose(dfi_ctrlupd_ack) |-> work_hist[0]);
  // the fit behind the acknowledge was taken with the limits of the decision
  wire [2*`FMP_TIMER_W-1:0] limits = {cfg_tctrlupd_min, cfg_tctrlupd_max};
  a_ack_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && live_2q && live_3q && live_4q && $rose(dfi_ctrlupd_ack) |->
      $past(limits, 1) == $past(limits, 2) && $past(limits, 2) == $past(limits, 3) &&
      $past(limits, 3) == $past(limits, 4));
  a_ack_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && $rose(dfi_ctrlupd_ack) |-> !collided);

  // acknowledge falls by T_CTRLUPD.MAX, at the release and with the request
  a_ack_by_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_ctrlupd_ack && req_prev |-> ack_cycle < cfg_tctrlupd_max);
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_ctrlupd_ack |-> dfi_ctrlupd_req || low_count <= 4);
  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrlupd_lost |-> dfi_ctrlupd_ack);
  a_ack_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && dfi_ctrlupd_ack && ctrlupd_release |=> !dfi_ctrlupd_ack);
  a_ack_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_ctrlupd_ack |-> ctrlupd_grant);

  // window and claim
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrlupd_win_open |-> dfi_ctrlupd_ack && dfi_ctrlupd_req);
  a_remaining_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrlupd_win_open |-> ctrlupd_remaining == 0);
  a_claim_from_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && $rose(ctrlupd_claim) |-> owner == `FMP_OWNER_NONE && dfi_ctrlupd_req);
  a_claim_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrlupd_grant && dfi_ctrlupd_ack |-> ctrlupd_claim);

  // protocol errors: a request low under the acknowledge, or an unacknowledged
  // request that fell before T_CTRLUPD.MIN, and nothing else
  reg acked;
  reg quiet_rise;

  initial begin
    acked = 1'b0;
    quiet_rise = 1'b0;
  end

  always @(posedge clk) begin
    acked <= dfi_ctrlupd_req && (acked || dfi_ctrlupd_ack);
    quiet_rise <= rst_n && dfi_ctrlupd_req && (quiet_rise || (!req_prev && !dfi_ctrlupd_ack));
  end

  wire short_fall = quiet_rise && req_prev && !dfi_ctrlupd_req && !dfi_ctrlupd_ack && !acked &&
      (req_count < {1'b0, cfg_tctrlupd_min});

  // release wait: 1 in the first cycle with the acknowledge low, counting
  // while the request stays high
  reg ack_prev;
  reg [4:0] wait_prev;
  reg stale;

  initial begin
    ack_prev = 1'b0;
    wait_prev = 5'd0;
    stale = 1'b0;
  end

  wire [4:0] wait_count = dfi_ctrlupd_ack ? 5'd0 : (ack_prev && req_prev) ? 5'd1 :
      (!req_prev || wait_prev == 5'd0 || wait_prev == 5'd31) ? 5'd0 : wait_prev + 1'b1;
  wire bound_hit = dfi_ctrlupd_req && (wait_count == `FMP_CTRLUPD_DROP_WAIT);

  // the release wait restarts with the block, so a wait cut by a reset is not counted on
  always @(posedge clk) begin
    ack_prev <= rst_n && dfi_ctrlupd_ack;
    wait_prev <= rst_n ? wait_count : 5'd0;
    stale <= rst_n && dfi_ctrlupd_req && (stale || bound_hit);
  end

  a_bound_err :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && bound_hit |=> err_ctrlupd);
  a_bound_owner :
  assert property (@(posedge clk) disable iff (!rst_n) bound_hit |-> !ctrlupd_claim && !ctrlupd_req_live);
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_count > `FMP_CTRLUPD_DROP_WAIT |-> !ctrlupd_claim);
  a_stale_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale |-> !ctrlupd_claim && !dfi_ctrlupd_ack && !ctrlupd_req_live);
  a_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bound_hit && !stale |-> ctrlupd_req_live == dfi_ctrlupd_req);

  a_err_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && err_ctrlupd |->
        $past((dfi_ctrlupd_ack && !dfi_ctrlupd_req && req_prev) || short_fall || bound_hit));
  a_err_short :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && live_q && short_fall |=> err_ctrlupd);
  a_err_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && live_q && dfi_ctrlupd_ack && !dfi_ctrlupd_req && req_prev |=> err_ctrlupd);

endmodule

bind fmp_ctrlupd fmp_ctrlupd_sva u_ctrlupd_sva (.*);
