`include "fmp_defs.vh"

module fmp_meas_sched #(
    parameter NUM_RANKS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [`FMP_SEQ_LEN_W-1:0] cfg_rdc_len,
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_vref_len,
    input wire [`FMP_TIMER_W-1:0] osc_meas_need,
    input wire rdc_due,
    input wire osc_due,
    input wire vref_due,
    input wire osc_blocked,
    input wire train_running,
    input wire init_only,

    input wire point_hold,
    input wire start,
    input wire meas_phase,
    input wire follow_ok,
    input wire released,
    input wire unlimited,
    input wire [`FMP_TIMER_W-1:0] remaining,
    input wire inj_busy,

    output wire point_go,
    output wire meas_over,
    output wire meas_release,
    output wire units_busy,
    output wire rdc_ready,
    output wire osc_ready,
    output wire vref_ready,
    output wire [`FMP_TIMER_W+2:0] need_sum,
    output wire need_valid,

    output wire rdc_meas_go,
    input  wire rdc_meas_end,
    input  wire rdc_seq_done,
    input  wire rdc_seq_ok,
    input  wire rdc_seq_refused,
    output wire osc_meas_go,
    input  wire osc_meas_end,
    output wire vref_meas_go,
    input  wire vref_meas_end,
    input  wire vref_seq_done,
    input  wire vref_seq_ok,
    input  wire vref_seq_refused
);

  // tracker bits, in the order they run
  localparam TRACKERS = 3;
  localparam RDC = 0;
  localparam OSC = 1;
  localparam VREF = 2;

  localparam NEED_W = `FMP_TIMER_W + 2;
  localparam SUM_W = `FMP_TIMER_W + 3;
  localparam [NEED_W-1:0] MEAS_LAG = `FMP_CTRLUPD_MEAS_LAG;

  // a tracker settles for two cycles after its end pulse and ignores a go
  // meanwhile, so a new go waits for this count
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] TRACKER_QUIET = 3'd4;

  localparam RANK_COUNT_W = 2;
  localparam [RANK_COUNT_W-1:0] RANKS_LAST = NUM_RANKS - 1;

  function [TRACKERS-1:0] first_of;
    input [TRACKERS-1:0] set;
    begin
      first_of = set & (~set + 1'b1);
    end
  endfunction

  // trackers free to start; the oscillator tracker refuses a go while its
  // last counts wait for the walk
  reg [TRACKERS-1:0] busy_reg;
  reg [QUIET_W-1:0] quiet_reg[0:TRACKERS-1];
  wire [TRACKERS-1:0] due = {vref_due, osc_due, rdc_due};
  wire [TRACKERS-1:0] ends = {vref_meas_end, osc_meas_end, rdc_meas_end};
  wire [TRACKERS-1:0] quiet_zero = {
    quiet_reg[VREF] == {QUIET_W{1'b0}},
    quiet_reg[OSC] == {QUIET_W{1'b0}},
    quiet_reg[RDC] == {QUIET_W{1'b0}}
  };
  wire [TRACKERS-1:0] blocked = {1'b0, osc_blocked, 1'b0};
  wire [TRACKERS-1:0] free = due & ~busy_reg & ~blocked & quiet_zero;
  wire [TRACKERS-1:0] ready = free & {TRACKERS{~train_running}};

  // stage 1: each measurement's need over all ranks
  reg [NEED_W-1:0] need_reg[0:TRACKERS-1];
  reg [TRACKERS-1:0] need_ok_reg;
  wire [`FMP_SEQ_LEN_W:0] rdc_all_ranks = (NUM_RANKS > 1) ? {cfg_rdc_len, 1'b0} : {1'b0, cfg_rdc_len};
  wire [`FMP_SEQ_LEN_W:0] vref_all_ranks = (NUM_RANKS > 1) ? {cfg_vref_len, 1'b0} : {1'b0, cfg_vref_len};

  always @(posedge clk) begin
    if (!rst_n) begin
      need_reg[RDC] <= {NEED_W{1'b1}};
      need_reg[OSC] <= {NEED_W{1'b1}};
      need_reg[VREF] <= {NEED_W{1'b1}};
      need_ok_reg <= {TRACKERS{1'b0}};
    end else begin
      need_reg[RDC] <= {{(NEED_W - `FMP_SEQ_LEN_W - 1) {1'b0}}, rdc_all_ranks} + MEAS_LAG;
      need_reg[OSC] <= {2'b00, osc_meas_need} + MEAS_LAG;
      need_reg[VREF] <= {{(NEED_W - `FMP_SEQ_LEN_W - 1) {1'b0}}, vref_all_ranks} + MEAS_LAG;
      need_ok_reg <= {
        cfg_vref_len != {`FMP_SEQ_LEN_W{1'b0}},
        osc_meas_need != {`FMP_TIMER_W{1'b0}},
        cfg_rdc_len != {`FMP_SEQ_LEN_W{1'b0}}
      };
    end
  end

  // stage 2: the due point and the sum of its needs. The point takes every
  // free tracker, also while the sequencer runs, so that a phymstr window
  // can start the point in the cycle its program ends. From a ctrlupd
  // acknowledge decision on the point keeps its trackers, so that the window
  // starts the point that was fitted, and the sum follows their needs.
  reg [TRACKERS-1:0] point_reg;
  reg [SUM_W-1:0] sum_reg;
  wire [TRACKERS-1:0] point_next = point_hold ? point_reg : free;
  wire [SUM_W-1:0] rdc_part = point_next[RDC] ? {1'b0, need_reg[RDC]} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] osc_part = point_next[OSC] ? {1'b0, need_reg[OSC]} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] vref_part = point_next[VREF] ? {1'b0, need_reg[VREF]} : {SUM_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      point_reg <= {TRACKERS{1'b0}};
      sum_reg   <= {SUM_W{1'b0}};
    end else begin
      point_reg <= point_next;
      sum_reg   <= rdc_part + osc_part + vref_part;
    end
  end

  // The sum holds the needs of two cycles back, which only errs on the safe
  // side while they fall. A longer slot or a discarded or closed oscillator
  // run raises a need at once, so a point with that tracker is neither
  // fitted nor shown valid in the cycle of the rise and the next one.
  reg [`FMP_SEQ_LEN_W-1:0] rdc_len_last_reg;
  reg [`FMP_TIMER_W-1:0] osc_need_last_reg;
  reg [`FMP_SEQ_LEN_W-1:0] vref_len_last_reg;
  reg [TRACKERS-1:0] rise_reg;
  wire [TRACKERS-1:0] rise = {
    cfg_vref_len > vref_len_last_reg,
    osc_meas_need > osc_need_last_reg,
    cfg_rdc_len > rdc_len_last_reg
  };
  wire point_stale = |(point_reg & (rise | rise_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      rdc_len_last_reg <= {`FMP_SEQ_LEN_W{1'b1}};
      osc_need_last_reg <= {`FMP_TIMER_W{1'b1}};
      vref_len_last_reg <= {`FMP_SEQ_LEN_W{1'b1}};
      rise_reg <= {TRACKERS{1'b0}};
    end else begin
      rdc_len_last_reg <= cfg_rdc_len;
      osc_need_last_reg <= osc_meas_need;
      vref_len_last_reg <= cfg_vref_len;
      rise_reg <= rise;
    end
  end

  // stage 3: the due point against the window. Initialization has no budget
  // and runs every due tracker once per due flag, so that a refused
  // measurement is not replayed until its flag has been served. A tracker
  // that turned ready after the sum was taken waits for the next window.
  reg [TRACKERS-1:0] tried_reg;
  wire [TRACKERS-1:0] run_set = init_only ? (ready & ~tried_reg) : (ready & point_reg);
  wire fits = unlimited | (~point_stale & ({{(SUM_W - `FMP_TIMER_W) {1'b0}}, remaining} >= sum_reg));

  // measurements of the window, one at a time
  reg [TRACKERS-1:0] active_reg;
  reg [TRACKERS-1:0] pending_reg;
  wire [TRACKERS-1:0] waiting = pending_reg & ready;
  wire follows = (|waiting) & follow_ok;
  wire active_end = meas_phase & (|(active_reg & ends));
  wire advance = active_end & follows & ~released;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg  <= {TRACKERS{1'b0}};
      pending_reg <= {TRACKERS{1'b0}};
    end else if (start) begin
      active_reg  <= first_of(run_set);
      pending_reg <= run_set & ~first_of(run_set);
    end else if (advance) begin
      active_reg  <= first_of(waiting);
      pending_reg <= pending_reg & ~first_of(waiting);
    end else if (!meas_phase || active_end) begin
      active_reg  <= {TRACKERS{1'b0}};
      pending_reg <= {TRACKERS{1'b0}};
    end
  end

  wire [TRACKERS-1:0] phase_go = active_reg & {TRACKERS{meas_phase}};

  // a read-center or VREF measurement is over at the PHY once its last
  // sequence is done, so the window is released then if nothing follows
  reg [RANK_COUNT_W-1:0] seq_count_reg;
  reg seqs_over_reg;
  wire seq_done = (active_reg[RDC] & rdc_seq_done) | (active_reg[VREF] & vref_seq_done);
  wire seq_ok = (active_reg[RDC] & rdc_seq_ok) | (active_reg[VREF] & vref_seq_ok);
  wire seq_refused = (active_reg[RDC] & rdc_seq_refused) | (active_reg[VREF] & vref_seq_refused);

  always @(posedge clk) begin
    if (!rst_n || !meas_phase || active_end) begin
      seq_count_reg <= {RANK_COUNT_W{1'b0}};
      seqs_over_reg <= 1'b0;
    end else begin
      if (seq_done) begin
        seq_count_reg <= seq_count_reg + 1'b1;
      end
      if (seq_refused || (seq_done && (!seq_ok || seq_count_reg == RANKS_LAST))) begin
        seqs_over_reg <= 1'b1;
      end
    end
  end

  // busy trackers after their window
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= {TRACKERS{1'b0}};
      tried_reg <= {TRACKERS{1'b0}};
      for (t = 0; t < TRACKERS; t = t + 1) begin
        quiet_reg[t] <= {QUIET_W{1'b0}};
      end
    end else begin
      busy_reg  <= ~ends & (busy_reg | phase_go);
      tried_reg <= due & (tried_reg | (phase_go & {TRACKERS{init_only}}));
      for (t = 0; t < TRACKERS; t = t + 1) begin
        if (ends[t]) begin
          quiet_reg[t] <= TRACKER_QUIET;
        end else if (quiet_reg[t] != {QUIET_W{1'b0}}) begin
          quiet_reg[t] <= quiet_reg[t] - 1'b1;
        end
      end
    end
  end

  assign point_go = (|run_set) & fits;
  assign meas_over = active_end & ~advance;
  assign meas_release = meas_phase & (active_reg[RDC] | active_reg[VREF]) & seqs_over_reg & ~inj_busy & ~follows;
  assign units_busy = |busy_reg;
  assign rdc_ready = ready[RDC];
  assign osc_ready = ready[OSC];
  assign vref_ready = ready[VREF];
  assign need_sum = sum_reg;
  // a tracker that has stopped being ready since the sum was taken is no
  // work, although the sum still counts it
  assign need_valid = (|(ready & point_reg & need_ok_reg)) & ~point_stale;

  // a go holds through the tracker's end pulse, also after its window
  assign rdc_meas_go = phase_go[RDC] | busy_reg[RDC];
  assign osc_meas_go = phase_go[OSC] | busy_reg[OSC];
  assign vref_meas_go = phase_go[VREF] | busy_reg[VREF];

endmodule
