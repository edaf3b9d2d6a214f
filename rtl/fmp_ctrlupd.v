`include "fmp_defs.vh"

module fmp_ctrlupd (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_min,
    input wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_max,

    input wire [`FMP_OWNER_W-1:0] owner,
    input wire phy_req,
    input wire ctrlupd_grant,
    input wire ctrlupd_work,
    input wire ctrlupd_release,
    output wire ctrlupd_claim,
    output wire ctrlupd_win_open,
    output wire ctrlupd_lost,
    output wire [`FMP_TIMER_W-1:0] ctrlupd_remaining,
    output wire [`FMP_TIMER_W-1:0] ctrlupd_room,
    output wire err_ctrlupd,
    output wire ctrlupd_req_live,
    output wire ctrlupd_deciding,

    input  wire dfi_ctrlupd_req,
    output wire dfi_ctrlupd_ack
);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_EVAL = 3'd1;
  localparam [STATE_W-1:0] STATE_CLAIM = 3'd2;
  localparam [STATE_W-1:0] STATE_WINDOW = 3'd3;
  localparam [STATE_W-1:0] STATE_DROP = 3'd4;
  localparam [STATE_W-1:0] STATE_CUT = 3'd5;
  localparam [STATE_W-1:0] STATE_LAST = 3'd6;
  localparam [STATE_W-1:0] STATE_STALE = 3'd7;

  // cycles the acknowledge is held after the request fell under it, so that
  // it falls within four cycles of the request
  localparam CUT_W = 2;
  localparam [CUT_W-1:0] CUT_LAST = 2'd2;

  // the last cycle of the release wait is a state of its own, so the drop
  // count ends one cycle earlier
  localparam DROP_W = 4;
  localparam [31:0] DROP_WAIT_LAST = `FMP_CTRLUPD_DROP_WAIT - 2;
  localparam [DROP_W-1:0] DROP_LAST = DROP_WAIT_LAST[DROP_W-1:0];

  localparam [`FMP_TIMER_W-1:0] TIMER_ZERO = {`FMP_TIMER_W{1'b0}};
  localparam [`FMP_TIMER_W-1:0] TIMER_ONE = {{(`FMP_TIMER_W - 1) {1'b0}}, 1'b1};
  localparam [`FMP_TIMER_W-1:0] TIMER_ALL = {`FMP_TIMER_W{1'b1}};
  localparam [`FMP_TIMER_W:0] ACK_LAG = `FMP_CTRLUPD_ACK_LAG;

  // the arbiter registers its fit flag once more before a claim can use it
  localparam [`FMP_TIMER_W:0] ROOM_LAG = `FMP_CTRLUPD_ACK_LAG;

  localparam LIMITS_W = 2 * `FMP_TIMER_W;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [`FMP_TIMER_W-1:0] cycle_reg;
  reg [`FMP_TIMER_W-1:0] cycle_next;
  reg blocked_reg;
  reg blocked_next;
  reg ack_reg;
  reg ack_next;
  reg err_reg;
  reg err_next;
  reg req_prev_reg;
  reg [CUT_W-1:0] cut_reg;
  reg [DROP_W-1:0] drop_reg;

  // the limits of the last two cycles
  reg [LIMITS_W-1:0] limits_prev_reg;
  reg limits_held_reg;

  // timing flags of the next cycle, registered
  reg claim_time_reg;
  reg ack_time_reg;
  reg short_time_reg;
  reg [`FMP_TIMER_W-1:0] remaining_reg;
  reg [`FMP_TIMER_W-1:0] room_reg;

  wire owner_none = (owner == `FMP_OWNER_NONE);
  wire owner_phy = (owner == `FMP_OWNER_PHYUPD) || (owner == `FMP_OWNER_PHYMSTR);
  wire collision = phy_req | owner_phy | (owner == `FMP_OWNER_FREQ);
  wire req_rise = dfi_ctrlupd_req & ~req_prev_reg;
  wire fresh = (state_reg == STATE_IDLE) & req_rise;
  wire evaluating = fresh | ((state_reg == STATE_EVAL) & dfi_ctrlupd_req);
  // ctrlupd_work rests on the room of two cycles back, so a commit of new
  // limits holds off the claim and the acknowledge for two cycles
  wire [LIMITS_W-1:0] limits = {cfg_tctrlupd_min, cfg_tctrlupd_max};
  wire limits_steady = (limits == limits_prev_reg) & limits_held_reg;
  wire claim_now = evaluating & ~blocked_reg & ~collision & claim_time_reg & owner_none & ctrlupd_work
      & limits_steady;
  wire timer_last = (remaining_reg[`FMP_TIMER_W-1:1] == {(`FMP_TIMER_W - 1) {1'b0}});

  // handshake
  always @(*) begin
    state_next = state_reg;
    cycle_next = (cycle_reg == TIMER_ALL) ? cycle_reg : cycle_reg + TIMER_ONE;
    blocked_next = blocked_reg | collision;
    ack_next = ack_reg;
    err_next = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        cycle_next   = TIMER_ONE;
        blocked_next = 1'b0;
        if (fresh) begin
          cycle_next   = TIMER_ONE + TIMER_ONE;
          blocked_next = collision;
          state_next   = claim_now ? STATE_CLAIM : STATE_EVAL;
        end
      end

      // a request must stay high T_CTRLUPD.MIN cycles unless acknowledged
      STATE_EVAL: begin
        if (!dfi_ctrlupd_req) begin
          state_next = STATE_IDLE;
          err_next   = short_time_reg;
        end else if (claim_now) begin
          state_next = STATE_CLAIM;
        end
      end

      // The owner is CTRLUPD or another owner one cycle after the claim. The
      // fit is taken again here on the room of the claim, so that the
      // acknowledge rests on the point and the lanes that the window starts
      // with. Work gone since the claim drops the claim and leaves the
      // request to be claimed again.
      STATE_CLAIM: begin
        if (!dfi_ctrlupd_req) begin
          state_next = STATE_IDLE;
          err_next   = short_time_reg;
        end else if (ctrlupd_grant && ack_time_reg && !ctrlupd_release && limits_steady) begin
          state_next = ctrlupd_work ? STATE_WINDOW : STATE_EVAL;
          ack_next   = ctrlupd_work;
        end else if (!owner_none || ctrlupd_release || !claim_time_reg || !limits_steady) begin
          state_next   = STATE_EVAL;
          blocked_next = 1'b1;
        end
      end

      // a request dropped under the acknowledge is a protocol error; the
      // acknowledge is held while the lane in progress finishes
      STATE_WINDOW: begin
        if (!dfi_ctrlupd_req && !ctrlupd_release && !timer_last) begin
          state_next = STATE_CUT;
          err_next   = 1'b1;
        end else if (!dfi_ctrlupd_req) begin
          state_next = STATE_IDLE;
          ack_next   = 1'b0;
          err_next   = 1'b1;
        end else if (ctrlupd_release || timer_last) begin
          state_next = STATE_DROP;
          ack_next   = 1'b0;
        end
      end

      // every fall of the request under the acknowledge is an error
      STATE_CUT: begin
        err_next = req_prev_reg & ~dfi_ctrlupd_req;
        if (ctrlupd_release || timer_last || cut_reg == CUT_LAST) begin
          state_next = dfi_ctrlupd_req ? STATE_DROP : STATE_IDLE;
          ack_next   = 1'b0;
        end
      end

      STATE_DROP: begin
        if (!dfi_ctrlupd_req) begin
          state_next = STATE_IDLE;
        end else if (drop_reg == DROP_LAST) begin
          state_next = STATE_LAST;
        end
      end

      // a request still high here owns nothing from the next cycle and is
      // ignored until it falls
      STATE_LAST: begin
        if (!dfi_ctrlupd_req) begin
          state_next = STATE_IDLE;
        end else begin
          state_next = STATE_STALE;
          err_next   = 1'b1;
        end
      end

      STATE_STALE: begin
        if (!dfi_ctrlupd_req) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  // limits of the next cycle against T_CTRLUPD
  wire [`FMP_TIMER_W:0] cycle_ext = {1'b0, cycle_next};
  wire [`FMP_TIMER_W:0] min_ext = {1'b0, cfg_tctrlupd_min};
  wire [`FMP_TIMER_W:0] max_ext = {1'b0, cfg_tctrlupd_max};
  wire [`FMP_TIMER_W:0] remaining_diff = max_ext - cycle_ext;
  wire [`FMP_TIMER_W:0] room_diff = max_ext - cycle_ext - ROOM_LAG;

  // a request seen high through reset is not a new one
  always @(posedge clk) begin
    req_prev_reg <= dfi_ctrlupd_req;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      cut_reg <= {CUT_W{1'b0}};
      drop_reg <= {DROP_W{1'b0}};
      limits_prev_reg <= {LIMITS_W{1'b0}};
      limits_held_reg <= 1'b0;
      cycle_reg <= TIMER_ONE;
      blocked_reg <= 1'b0;
      ack_reg <= 1'b0;
      err_reg <= 1'b0;
      claim_time_reg <= 1'b0;
      ack_time_reg <= 1'b0;
      short_time_reg <= 1'b0;
      remaining_reg <= TIMER_ZERO;
      room_reg <= TIMER_ZERO;
    end else begin
      state_reg <= state_next;
      cut_reg <= (state_reg == STATE_CUT) ? cut_reg + 1'b1 : {CUT_W{1'b0}};
      drop_reg <= (state_reg == STATE_DROP) ? drop_reg + 1'b1 : {DROP_W{1'b0}};
      limits_prev_reg <= limits;
      limits_held_reg <= (limits == limits_prev_reg);
      cycle_reg <= cycle_next;
      blocked_reg <= blocked_next;
      ack_reg <= ack_next;
      err_reg <= err_next;
      claim_time_reg <= (cycle_ext + ACK_LAG <= min_ext);
      ack_time_reg <= (cycle_ext + TIMER_ONE <= min_ext);
      short_time_reg <= (cycle_ext <= min_ext);
      remaining_reg <= remaining_diff[`FMP_TIMER_W] ? TIMER_ZERO : remaining_diff[`FMP_TIMER_W-1:0];
      if (!claim_now) begin
        room_reg <= room_diff[`FMP_TIMER_W] ? TIMER_ZERO : room_diff[`FMP_TIMER_W-1:0];
      end
    end
  end

  // outputs
  assign dfi_ctrlupd_ack = ack_reg;
  // the claim ends in the first cycle with request and acknowledge low, or in
  // the last cycle of the release wait, so the owner is NONE in the next
  assign ctrlupd_claim = claim_now | (state_reg == STATE_CLAIM) | (state_reg == STATE_WINDOW)
      | (state_reg == STATE_CUT) | ((state_reg == STATE_DROP) & dfi_ctrlupd_req);
  assign ctrlupd_win_open = (state_reg == STATE_WINDOW) & dfi_ctrlupd_req;
  assign ctrlupd_lost = ((state_reg == STATE_WINDOW) & ~dfi_ctrlupd_req) | (state_reg == STATE_CUT);
  assign ctrlupd_remaining = ctrlupd_win_open ? remaining_reg : TIMER_ZERO;
  assign ctrlupd_room = room_reg;
  assign err_ctrlupd = err_reg;
  // a request past its release bound holds off no other handshake
  assign ctrlupd_req_live = dfi_ctrlupd_req & (state_reg != STATE_LAST) & (state_reg != STATE_STALE);
  assign ctrlupd_deciding = (state_reg == STATE_CLAIM);

endmodule
