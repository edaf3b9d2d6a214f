`include "fmp_defs.vh"

module fmp_ctrlupd_props (
  input logic clk,
  input logic rst_n,
  input logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_min,
  input logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_max,
  input logic phy_take,
  input logic freq_take,
  input logic other_release,
  input logic phy_req_raise,
  input logic ctrlupd_work,
  input logic release_now,
  input logic dfi_ctrlupd_req
);

  localparam int TimerW = `FMP_TIMER_W;
  localparam int OwnerW = `FMP_OWNER_W;
  localparam int CountW = 6;
  localparam int MinMax = 6;
  localparam int MaxMax = 24;

  logic [OwnerW-1:0] owner;
  logic phy_req;
  logic ctrlupd_grant;
  logic ctrlupd_release;
  logic ctrlupd_claim;
  logic ctrlupd_win_open;
  logic ctrlupd_lost;
  logic [TimerW-1:0] ctrlupd_remaining;
  logic [TimerW-1:0] ctrlupd_room;
  logic err_ctrlupd;
  logic ctrlupd_req_live;
  logic ctrlupd_deciding;
  logic dfi_ctrlupd_ack;

  fmp_ctrlupd u_ctrlupd (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_tctrlupd_min(cfg_tctrlupd_min),
    .cfg_tctrlupd_max(cfg_tctrlupd_max),
    .owner(owner),
    .phy_req(phy_req),
    .ctrlupd_grant(ctrlupd_grant),
    .ctrlupd_work(ctrlupd_work),
    .ctrlupd_release(ctrlupd_release),
    .ctrlupd_claim(ctrlupd_claim),
    .ctrlupd_win_open(ctrlupd_win_open),
    .ctrlupd_lost(ctrlupd_lost),
    .ctrlupd_remaining(ctrlupd_remaining),
    .ctrlupd_room(ctrlupd_room),
    .err_ctrlupd(err_ctrlupd),
    .ctrlupd_req_live(ctrlupd_req_live),
    .ctrlupd_deciding(ctrlupd_deciding),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack)
  );

  // reset first, then a small configuration that only a reset changes
  logic started;
  logic in_reset_q;
  logic [TimerW-1:0] min_q;
  logic [TimerW-1:0] max_q;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    min_q <= cfg_tctrlupd_min;
    max_q <= cfg_tctrlupd_max;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (cfg_tctrlupd_min >= 1 && cfg_tctrlupd_min <= MinMax);
    assume (cfg_tctrlupd_max > cfg_tctrlupd_min && cfg_tctrlupd_max <= MaxMax);
    if (started && !in_reset_q) begin
      assume (cfg_tctrlupd_min == min_q);
      assume (cfg_tctrlupd_max == max_q);
    end
  end

  // the arbiter as the engine sees it: a claim from NONE is granted in the
  // next edge unless another owner takes the interface in that edge; PHY and
  // frequency owners come and go freely, and a PHY request only under its owner
  logic [OwnerW-1:0] owner_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= `FMP_OWNER_FREQ;
    end else begin
      case (owner_q)
        `FMP_OWNER_NONE: begin
          if (freq_take) owner_q <= `FMP_OWNER_FREQ;
          else if (phy_take && !dfi_ctrlupd_req) owner_q <= `FMP_OWNER_PHYUPD;
          else if (ctrlupd_claim) owner_q <= `FMP_OWNER_CTRLUPD;
        end
        `FMP_OWNER_CTRLUPD: begin
          if (!ctrlupd_claim && !ctrlupd_win_open) owner_q <= `FMP_OWNER_NONE;
        end
        default: begin
          if (other_release) owner_q <= `FMP_OWNER_NONE;
        end
      endcase
    end
  end

  assign owner = owner_q;
  assign ctrlupd_grant = (owner_q == `FMP_OWNER_CTRLUPD);
  assign phy_req = phy_req_raise && (owner_q == `FMP_OWNER_PHYUPD);
  assign ctrlupd_release = release_now && ctrlupd_grant;

  // request history
  logic [CountW-1:0] req_count_q;
  logic req_q;
  logic req_qq;
  logic [2:0] low_q;
  logic ack_q;
  logic fresh_q;
  logic collided_q;
  logic [1:0] work_q;
  logic [1:0] none_q;
  logic release_q;
  logic quiet_rise_q;
  logic acked_q;
  logic short_q;
  logic [4:0] wait_q;
  logic bound_q;
  logic stale_q;
  logic claim_q;
  logic claim_rose_q;
  logic [TimerW-1:0] room_q;

  // an unacknowledged request that rose with the acknowledge low and fell
  // before T_CTRLUPD.MIN
  wire short_fall = quiet_rise_q && req_q && !dfi_ctrlupd_req && !dfi_ctrlupd_ack && !acked_q &&
      (req_count_q < cfg_tctrlupd_min);

  // release wait: 1 in the first cycle with the acknowledge low, counting while
  // the request stays high; a request high in its last cycle is past the bound
  wire [4:0] wait_now = dfi_ctrlupd_ack ? 5'd0 : (ack_q && req_q) ? 5'd1 :
      (!req_q || wait_q == 5'd0 || &wait_q) ? 5'd0 : wait_q + 1'b1;
  wire bound_hit = dfi_ctrlupd_req && (wait_now == `FMP_CTRLUPD_DROP_WAIT);

  wire [CountW-1:0] req_cycle = !dfi_ctrlupd_req ? '0 : req_q ? req_count_q + 1'b1 : CountW'(1);
  wire phy_owner = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR);

  // the request history is kept through reset, because a request high
  // through reset is not a new one
  always @(posedge clk) begin
    req_q <= dfi_ctrlupd_req;
    req_qq <= req_q;
    room_q <= ctrlupd_room;
    low_q <= dfi_ctrlupd_req ? 3'd0 : (&low_q ? low_q : low_q + 1'b1);
    if (!rst_n) begin
      req_count_q <= '0;
      ack_q <= 1'b0;
      fresh_q <= 1'b0;
      collided_q <= 1'b0;
      work_q <= '0;
      none_q <= '0;
      release_q <= 1'b0;
      in_reset_q <= 1'b1;
      quiet_rise_q <= 1'b0;
      acked_q <= 1'b0;
      short_q <= 1'b0;
      wait_q <= '0;
      bound_q <= 1'b0;
      stale_q <= 1'b0;
      claim_q <= 1'b0;
      claim_rose_q <= 1'b0;
    end else begin
      req_count_q <= &req_cycle ? req_count_q : req_cycle;
      ack_q <= dfi_ctrlupd_ack;
      fresh_q <= dfi_ctrlupd_req && (fresh_q || !req_q);
      collided_q <= dfi_ctrlupd_req && (collided_q || ((phy_req || phy_owner) && !dfi_ctrlupd_ack));
      work_q <= {work_q[0], ctrlupd_work};
      none_q <= {none_q[0], owner == `FMP_OWNER_NONE && !phy_req};
      release_q <= ctrlupd_release;
      in_reset_q <= 1'b0;
      quiet_rise_q <= dfi_ctrlupd_req && (quiet_rise_q || (!req_q && !dfi_ctrlupd_ack));
      acked_q <= dfi_ctrlupd_req && (acked_q || dfi_ctrlupd_ack);
      short_q <= short_fall;
      wait_q <= wait_now;
      bound_q <= bound_hit;
      stale_q <= dfi_ctrlupd_req && (stale_q || bound_hit);
      claim_q <= ctrlupd_claim;
      claim_rose_q <= ctrlupd_claim && !claim_q;
    end
  end

  wire ack_rise = dfi_ctrlupd_ack && !ack_q;


  // the acknowledge's cycle of the request, also when the request has just
  // fallen under it
  wire [CountW:0] ack_cycle = req_count_q + 1'b1;

  // acknowledge only within MIN, for a fresh request, with work and NONE
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!ack_rise || (req_q && ack_cycle <= cfg_tctrlupd_min));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!ack_rise || fresh_q);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!ack_rise || (work_q[1] && none_q[1]));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!ack_rise || !collided_q);
  end

  // the fit holds again in the decision cycle, on the room of the claim
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!ack_rise || work_q[0]);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!(claim_rose_q && ctrlupd_deciding) || ctrlupd_room == room_q);
  end
  always @(posedge clk) begin
    if (rst_n) assert (!ctrlupd_deciding || (ctrlupd_claim && !dfi_ctrlupd_ack));
  end

  // acknowledge falls before MAX, within four cycles of the request falling
  // and at the release
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!dfi_ctrlupd_ack || !req_q || ack_cycle < cfg_tctrlupd_max);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!dfi_ctrlupd_ack || dfi_ctrlupd_req || low_q < 3'd4);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!(dfi_ctrlupd_ack && release_q && ack_q));
  end

  // acknowledge and window only while CTRLUPD owns the interface
  always @(posedge clk) begin
    if (rst_n) assert (!dfi_ctrlupd_ack || ctrlupd_grant);
  end
  always @(posedge clk) begin
    if (rst_n) assert (!ctrlupd_win_open || (dfi_ctrlupd_ack && dfi_ctrlupd_req));
  end
  always @(posedge clk) begin
    if (rst_n) assert (ctrlupd_win_open || ctrlupd_remaining == '0);
  end
  always @(posedge clk) begin
    if (rst_n) assert (!(ctrlupd_grant && dfi_ctrlupd_ack) || ctrlupd_claim);
  end

  // error exactly when the request falls under the acknowledge, or falls
  // unacknowledged before T_CTRLUPD.MIN, once
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (err_ctrlupd == ((ack_q && !req_q && req_qq) || short_q || bound_q));
  end
  always @(posedge clk) begin
    if (rst_n) assert (!ctrlupd_lost || dfi_ctrlupd_ack);
  end

  // the release bound: the claim ends in the wait's last cycle, and the request
  // is then ignored until it falls
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!bound_hit || (!ctrlupd_claim && !ctrlupd_req_live));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (wait_now <= `FMP_CTRLUPD_DROP_WAIT || !ctrlupd_claim);
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (!stale_q || (!ctrlupd_claim && !dfi_ctrlupd_ack && !ctrlupd_req_live));
  end
  always @(posedge clk) begin
    if (rst_n && !in_reset_q) assert (bound_hit || stale_q || ctrlupd_req_live == dfi_ctrlupd_req);
  end

  // low in the cycle after reset
  always @(posedge clk) begin
    if (rst_n && in_reset_q) assert (!dfi_ctrlupd_ack && !err_ctrlupd);
  end

  // reachability
  always @(posedge clk) begin
    if (rst_n) cover (ctrlupd_deciding && ctrlupd_grant && !ctrlupd_work && dfi_ctrlupd_req);
  end
  always @(posedge clk) begin
    if (rst_n) cover (ack_rise && req_cycle == cfg_tctrlupd_min);
  end
  always @(posedge clk) begin
    if (rst_n) cover (ack_q && !dfi_ctrlupd_ack && req_count_q == cfg_tctrlupd_max - 1);
  end
  always @(posedge clk) begin
    if (rst_n) cover (err_ctrlupd);
  end
  always @(posedge clk) begin
    if (rst_n) cover (bound_q && err_ctrlupd);
  end
  always @(posedge clk) begin
    if (rst_n) cover (ack_rise && cfg_tctrlupd_min == 3);
  end

endmodule
