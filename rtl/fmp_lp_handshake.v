`include "fmp_defs.vh"

module fmp_lp_handshake (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_TIMER_W-1:0] cfg_tlp_resp,
    input wire [16*`FMP_TIMER_W-1:0] cfg_tlp_wakeup,

    input wire req,
    input wire [`FMP_WAKEUP_W-1:0] wakeup,
    output wire ack,

    input wire eligible,
    input wire tail_ok,
    input wire release_ok,

    output wire take,
    output wire holding,
    output wire exiting,
    output wire settled,
    output wire [`FMP_TIMER_W-1:0] wake_cycles,
    output wire [`FMP_TIMER_W-1:0] ack_cycles,
    output wire proto_err
);

  localparam [`FMP_TIMER_W-1:0] TIMER_ZERO = {`FMP_TIMER_W{1'b0}};
  localparam [`FMP_TIMER_W-1:0] TIMER_MAX = {`FMP_TIMER_W{1'b1}};
  // cycle of the acknowledge of a request decided in its cycle 2
  localparam [`FMP_TIMER_W-1:0] TAIL_ACK_CYCLE = 3;

  reg req_prev_reg;
  reg ack_reg;
  reg exit_reg;
  reg settled_reg;
  reg wait_reg;
  reg [`FMP_TIMER_W-1:0] wake_cycles_reg;
  reg [`FMP_TIMER_W-1:0] ack_cycles_reg;
  reg [`FMP_TIMER_W-1:0] exit_cycles_reg;

  // request edges
  wire rise = req & ~req_prev_reg;
  wire reraise = rise & ack_reg;

  // a request that rises in the last owned cycle of the previous owner is
  // decided in the next cycle, the first with the owner NONE, if its
  // acknowledge can still come by cycle T_LP.RESP. The tail is a single
  // cycle, so a request waits at most one cycle.
  wire in_time = (cfg_tlp_resp >= TAIL_ACK_CYCLE);
  wire taken = req & ~ack_reg & eligible & (rise | (wait_reg & in_time));
  wire waiting = rise & ~ack_reg & ~taken & tail_ok;

  // exit: the request fell, or rose again before the acknowledge fell
  wire leaving = ack_reg & (exit_reg | ~req);
  wire [`FMP_TIMER_W-1:0] elapsed = exit_reg ? exit_cycles_reg : TIMER_ZERO;
  wire [`FMP_TIMER_W:0] elapsed_next = {1'b0, elapsed} + 1'b1;
  // the legal wakeup times are at least 16 cycles, so the bound never falls
  // due in the first cycle of the acknowledge, before the code is registered.
  // The acknowledge falls once the count reaches the wakeup time, so the count
  // stays below it and needs no saturation.
  wire deadline = settled_reg & (elapsed_next >= {1'b0, wake_cycles_reg});
  wire release_now = leaving & (release_ok | deadline);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_prev_reg <= 1'b0;
      ack_reg <= 1'b0;
      exit_reg <= 1'b0;
      settled_reg <= 1'b0;
      wait_reg <= 1'b0;
      wake_cycles_reg <= TIMER_MAX;
      ack_cycles_reg <= TIMER_ZERO;
      exit_cycles_reg <= TIMER_ZERO;
    end else begin
      req_prev_reg <= req;

      if (taken) begin
        ack_reg <= 1'b1;
      end else if (release_now) begin
        ack_reg <= 1'b0;
      end

      wait_reg <= waiting;

      exit_reg <= leaving & ~release_now;
      exit_cycles_reg <= (leaving & ~release_now) ? elapsed_next[`FMP_TIMER_W-1:0] : TIMER_ZERO;

      // wakeup code taken in the first cycle the acknowledge is high
      settled_reg <= ack_reg & ~release_now;
      if (ack_reg && !settled_reg) begin
        wake_cycles_reg <= cfg_tlp_wakeup[wakeup*`FMP_TIMER_W+:`FMP_TIMER_W];
      end

      if (!ack_reg) begin
        ack_cycles_reg <= TIMER_ZERO;
      end else if (ack_cycles_reg != TIMER_MAX) begin
        ack_cycles_reg <= ack_cycles_reg + 1'b1;
      end
    end
  end

  assign ack = ack_reg;
  assign take = taken;
  assign holding = ack_reg & ~exit_reg & req;
  assign exiting = leaving;
  assign settled = settled_reg;
  assign wake_cycles = wake_cycles_reg;
  assign ack_cycles = ack_cycles_reg;
  assign proto_err = reraise;

endmodule
