`include "fmp_defs.vh"

module fmp_phyupd (
    input wire clk,
    input wire rst_n,

    input wire [  `FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input wire [  `FMP_TIMER_W-1:0] cfg_tphymstr_resp,
    input wire [  `FMP_TIMER_W-1:0] cfg_tphymstr_window,
    input wire [  `FMP_TIMER_W-1:0] cfg_retry_gap,

    input wire upd_start,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] upd_type,
    input wire mstr_start,
    input wire win_release,
    output wire upd_busy,
    output wire mstr_busy,
    output wire phy_last,
    output wire upd_ready,
    output wire mstr_ready,
    output wire win_open,
    output wire win_lost,
    output wire [`FMP_TIMER_W-1:0] win_remaining,
    output wire upd_timeout,
    output wire mstr_timeout,
    output wire proto_err,
    output wire upd_ack_stale,
    output wire mstr_ack_stale,

    output wire dfi_phyupd_req,
    output wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type,
    input wire dfi_phyupd_ack,
    output wire dfi_phymstr_req,
    input wire dfi_phymstr_ack
);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_HOLD = 3'd1;
  localparam [STATE_W-1:0] STATE_RESP = 3'd2;
  localparam [STATE_W-1:0] STATE_WINDOW = 3'd3;
  localparam [STATE_W-1:0] STATE_WAIT = 3'd4;
  localparam [STATE_W-1:0] STATE_DROP = 3'd5;

  localparam KIND_UPD = 1'b0;
  localparam KIND_MSTR = 1'b1;

  localparam [`FMP_TIMER_W-1:0] TIMER_ZERO = {`FMP_TIMER_W{1'b0}};
  localparam [`FMP_TIMER_W-1:0] TIMER_ONE = {{(`FMP_TIMER_W - 1) {1'b0}}, 1'b1};

  // after a lost acknowledge the lane in progress has at most two beats left,
  // and the request stays up through both
  localparam HOLD_W = 2;
  localparam [HOLD_W-1:0] DROP_LAST = `FMP_NUM_GROUPS - 2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg kind_reg;
  reg kind_next;
  reg withdrawn_reg;
  reg withdrawn_next;
  reg [`FMP_TIMER_W-1:0] timer_reg;
  reg [`FMP_TIMER_W-1:0] timer_next;
  reg [HOLD_W-1:0] hold_reg;
  reg [HOLD_W-1:0] hold_next;
  reg upd_req_reg;
  reg upd_req_next;
  reg mstr_req_reg;
  reg mstr_req_next;
  reg [`FMP_PHYUPD_TYPE_W-1:0] type_reg;
  reg [`FMP_PHYUPD_TYPE_W-1:0] type_next;
  reg upd_timeout_reg;
  reg upd_timeout_next;
  reg mstr_timeout_reg;
  reg mstr_timeout_next;
  reg ack_drop_err;
  reg ack_stuck_err;
  reg gap_load;

  reg upd_ack_prev_reg;
  reg mstr_ack_prev_reg;
  reg proto_err_reg;

  reg [`FMP_TIMER_W-1:0] upd_gap_reg;
  reg [`FMP_TIMER_W-1:0] upd_gap_next;
  reg [`FMP_TIMER_W-1:0] mstr_gap_reg;
  reg [`FMP_TIMER_W-1:0] mstr_gap_next;
  reg upd_ready_reg;
  reg mstr_ready_reg;

  // start and live handshake
  wire upd_accept = upd_start & ~mstr_start & upd_ready_reg;
  wire mstr_accept = mstr_start & ~upd_start & mstr_ready_reg;
  wire accept_ack = upd_accept ? dfi_phyupd_ack : dfi_phymstr_ack;
  wire live_ack = (kind_reg == KIND_MSTR) ? dfi_phymstr_ack : dfi_phyupd_ack;
  wire [`FMP_TIMER_W-1:0] live_resp = (kind_reg == KIND_MSTR) ? cfg_tphymstr_resp : cfg_tphyupd_resp;
  wire [`FMP_TIMER_W-1:0] upd_window = cfg_tphyupd_window[type_reg*`FMP_TIMER_W+:`FMP_TIMER_W];
  wire [`FMP_TIMER_W-1:0] live_window = (kind_reg == KIND_MSTR) ? cfg_tphymstr_window : upd_window;
  wire [`FMP_TIMER_W-1:0] window_last = (live_window == TIMER_ZERO) ? TIMER_ZERO : live_window - TIMER_ONE;
  wire timer_last = (timer_reg[`FMP_TIMER_W-1:1] == {(`FMP_TIMER_W - 1) {1'b0}});

  // handshake sequence
  always @(*) begin
    state_next = state_reg;
    kind_next = kind_reg;
    withdrawn_next = withdrawn_reg;
    timer_next = timer_reg;
    hold_next = hold_reg;
    upd_req_next = upd_req_reg;
    mstr_req_next = mstr_req_reg;
    type_next = type_reg;
    upd_timeout_next = 1'b0;
    mstr_timeout_next = 1'b0;
    ack_drop_err = 1'b0;
    ack_stuck_err = 1'b0;
    gap_load = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        if (upd_accept || mstr_accept) begin
          kind_next = mstr_accept;
          withdrawn_next = 1'b0;
          if (upd_accept) begin
            type_next = upd_type;
          end

          // a stale acknowledge still high holds the request back
          if (accept_ack) begin
            state_next = STATE_HOLD;
            timer_next = mstr_accept ? cfg_tphymstr_resp : cfg_tphyupd_resp;
          end else begin
            state_next = STATE_RESP;
            timer_next = mstr_accept ? cfg_tphymstr_resp : cfg_tphyupd_resp;
            upd_req_next = upd_accept;
            mstr_req_next = mstr_accept;
          end
        end
      end

      // the request is never raised over an acknowledge; one still high after
      // the response time ends the attempt without a request
      STATE_HOLD: begin
        if (win_release) begin
          state_next = STATE_IDLE;
          gap_load   = 1'b1;
        end else if (!live_ack) begin
          state_next = STATE_RESP;
          timer_next = live_resp;
          upd_req_next = (kind_reg == KIND_UPD);
          mstr_req_next = (kind_reg == KIND_MSTR);
        end else if (timer_last) begin
          state_next = STATE_IDLE;
          gap_load = 1'b1;
          ack_stuck_err = 1'b1;
        end else begin
          timer_next = timer_reg - TIMER_ONE;
        end
      end

      STATE_RESP: begin
        if (live_ack) begin
          timer_next = window_last;
          if (window_last == TIMER_ZERO) begin
            state_next = STATE_WAIT;
            timer_next = live_resp;
            upd_req_next = 1'b0;
            mstr_req_next = 1'b0;
          end else begin
            state_next = STATE_WINDOW;
          end
        end else if (win_release || timer_last) begin
          state_next = STATE_WAIT;
          timer_next = live_resp;
          withdrawn_next = 1'b1;
          upd_req_next = 1'b0;
          mstr_req_next = 1'b0;
          upd_timeout_next = ~win_release & (kind_reg == KIND_UPD);
          mstr_timeout_next = ~win_release & (kind_reg == KIND_MSTR);
        end else begin
          timer_next = timer_reg - TIMER_ONE;
        end
      end

      // an acknowledge lost in the window keeps the request up until the
      // lane in progress has finished, within the window
      STATE_WINDOW: begin
        if (!live_ack && !timer_last) begin
          state_next = STATE_DROP;
          timer_next = timer_reg - TIMER_ONE;
          hold_next = DROP_LAST;
          ack_drop_err = 1'b1;
        end else if (!live_ack || win_release || timer_last) begin
          state_next = STATE_WAIT;
          timer_next = live_resp;
          upd_req_next = 1'b0;
          mstr_req_next = 1'b0;
          ack_drop_err = ~live_ack;
        end else begin
          timer_next = timer_reg - TIMER_ONE;
        end
      end

      STATE_DROP: begin
        if ((hold_reg == {HOLD_W{1'b0}}) || timer_last) begin
          state_next = STATE_WAIT;
          timer_next = live_resp;
          upd_req_next = 1'b0;
          mstr_req_next = 1'b0;
        end else begin
          timer_next = timer_reg - TIMER_ONE;
          hold_next  = hold_reg - 1'b1;
        end
      end

      // an acknowledge still high after the response time ends the handshake
      // as a protocol error, so the other handshakes are not held off
      STATE_WAIT: begin
        if (!live_ack) begin
          state_next = STATE_IDLE;
          gap_load   = withdrawn_reg;
        end else if (timer_last) begin
          state_next = STATE_IDLE;
          gap_load = 1'b1;
          ack_stuck_err = 1'b1;
        end else begin
          timer_next = timer_reg - TIMER_ONE;
        end
      end

      // verilator coverage_off
      // unused encodings, unreachable from reset
      default: begin
        state_next = STATE_IDLE;
        upd_req_next = 1'b0;
        mstr_req_next = 1'b0;
      end
      // verilator coverage_on
    endcase
  end

  // retry gaps
  always @(*) begin
    upd_gap_next  = upd_gap_reg;
    mstr_gap_next = mstr_gap_reg;
    if (upd_gap_reg != TIMER_ZERO) begin
      upd_gap_next = upd_gap_reg - TIMER_ONE;
    end
    if (mstr_gap_reg != TIMER_ZERO) begin
      mstr_gap_next = mstr_gap_reg - TIMER_ONE;
    end
    if (gap_load && kind_reg == KIND_UPD) begin
      upd_gap_next = cfg_retry_gap;
    end
    if (gap_load && kind_reg == KIND_MSTR) begin
      mstr_gap_next = cfg_retry_gap;
    end
  end

  // acknowledge without request
  wire upd_ack_rise = dfi_phyupd_ack & ~upd_ack_prev_reg;
  wire mstr_ack_rise = dfi_phymstr_ack & ~mstr_ack_prev_reg;
  wire upd_in_wait = (state_reg == STATE_WAIT) && (kind_reg == KIND_UPD);
  wire mstr_in_wait = (state_reg == STATE_WAIT) && (kind_reg == KIND_MSTR);
  wire upd_stray = upd_ack_rise & ~upd_req_reg & ~upd_in_wait;
  wire mstr_stray = mstr_ack_rise & ~mstr_req_reg & ~mstr_in_wait;

  // an acknowledge held through reset is not a new edge, so these sample in reset too
  always @(posedge clk) begin
    upd_ack_prev_reg  <= dfi_phyupd_ack;
    mstr_ack_prev_reg <= dfi_phymstr_ack;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      kind_reg <= KIND_UPD;
      withdrawn_reg <= 1'b0;
      timer_reg <= TIMER_ZERO;
      hold_reg <= {HOLD_W{1'b0}};
      upd_req_reg <= 1'b0;
      mstr_req_reg <= 1'b0;
      type_reg <= {`FMP_PHYUPD_TYPE_W{1'b0}};
      upd_timeout_reg <= 1'b0;
      mstr_timeout_reg <= 1'b0;
      proto_err_reg <= 1'b0;
      upd_gap_reg <= TIMER_ZERO;
      mstr_gap_reg <= TIMER_ZERO;
      upd_ready_reg <= 1'b0;
      mstr_ready_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      kind_reg <= kind_next;
      withdrawn_reg <= withdrawn_next;
      timer_reg <= timer_next;
      hold_reg <= hold_next;
      upd_req_reg <= upd_req_next;
      mstr_req_reg <= mstr_req_next;
      type_reg <= type_next;
      upd_timeout_reg <= upd_timeout_next;
      mstr_timeout_reg <= mstr_timeout_next;
      proto_err_reg <= upd_stray | mstr_stray | ack_drop_err | ack_stuck_err;
      upd_gap_reg <= upd_gap_next;
      mstr_gap_reg <= mstr_gap_next;
      upd_ready_reg <= (state_next == STATE_IDLE) && (upd_gap_next == TIMER_ZERO);
      mstr_ready_reg <= (state_next == STATE_IDLE) && (mstr_gap_next == TIMER_ZERO);
    end
  end

  // an acknowledge still high when its handshake ends is stale until it falls
  reg upd_stale_reg;
  reg mstr_stale_reg;
  wire stuck_end = ((state_reg == STATE_WAIT) | (state_reg == STATE_HOLD)) & timer_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_stale_reg  <= 1'b0;
      mstr_stale_reg <= 1'b0;
    end else begin
      upd_stale_reg  <= dfi_phyupd_ack & (upd_stale_reg | (phy_last & (kind_reg == KIND_UPD)));
      mstr_stale_reg <= dfi_phymstr_ack & (mstr_stale_reg | (phy_last & (kind_reg == KIND_MSTR)));
    end
  end

  // outputs
  assign upd_busy = (state_reg != STATE_IDLE) && (kind_reg == KIND_UPD);
  assign mstr_busy = (state_reg != STATE_IDLE) && (kind_reg == KIND_MSTR);
  // last owned cycle: both low after the request, the end of a wait for a
  // stuck acknowledge, or a hold that raises no request
  assign phy_last = ((state_reg == STATE_WAIT) & (~live_ack | timer_last))
      | ((state_reg == STATE_HOLD) & (win_release | (live_ack & timer_last)));
  assign upd_ready = upd_ready_reg;
  assign mstr_ready = mstr_ready_reg;
  // win_open is the registered state and is still high in the first cycle of a lost acknowledge,
  // so the code bus and the command port are cut in that cycle by win_lost at their outputs
  assign win_open = (state_reg == STATE_WINDOW);
  assign win_lost = win_open && !live_ack;
  assign win_remaining = win_open ? timer_reg : TIMER_ZERO;
  assign upd_timeout = upd_timeout_reg;
  assign mstr_timeout = mstr_timeout_reg;
  assign proto_err = proto_err_reg;
  // registered terms only, to keep the acknowledge paths short
  assign upd_ack_stale = upd_stale_reg | (stuck_end & (kind_reg == KIND_UPD));
  assign mstr_ack_stale = mstr_stale_reg | (stuck_end & (kind_reg == KIND_MSTR));

  assign dfi_phyupd_req = upd_req_reg;
  assign dfi_phyupd_type = upd_req_reg ? type_reg : {`FMP_PHYUPD_TYPE_W{1'b0}};
  assign dfi_phymstr_req = mstr_req_reg;

endmodule
