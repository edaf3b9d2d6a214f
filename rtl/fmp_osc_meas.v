`include "fmp_defs.vh"

module fmp_osc_meas #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_PAIRS = NUM_CHANNELS * NUM_RANKS
) (
    input wire clk,
    input wire rst_n,

    input wire cfg_osc_en,
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_TIMER_W-1:0] cfg_osc_run,
    input wire [`FMP_FSP_W-1:0] cur_fsp,
    input wire [`FMP_BUDGET_W-1:0] win_budget,

    input wire meas_go,
    output wire meas_end,
    output wire meas_served,
    input wire [`FMP_TIMER_W-1:0] meas_need,

    // run discarded by a frequency change or a low-power entry
    input wire discard,
    // tracking off: forget the run
    input wire clear,

    output wire seq_req_valid,
    output wire [`FMP_SLOT_W-1:0] seq_req_slot,
    output wire seq_req_rank,
    input wire seq_req_ready,
    input wire seq_done,
    input wire seq_ok,
    input wire seq_refused,

    input wire [NUM_CHANNELS-1:0] ret_valid,
    input wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    input wire [NUM_CHANNELS-1:0] ret_rank,
    input wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    input wire [NUM_CHANNELS*`FMP_OSC_COUNT_W-1:0] ret_count,

    // staged counts of the last clean read-back
    input wire stage_release,
    output wire stage_full,
    output wire [`FMP_FSP_W-1:0] stage_fsp,
    output wire [NUM_PAIRS-1:0] stage_valid,
    output wire [NUM_PAIRS*`FMP_OSC_COUNT_W-1:0] stage_count,

    output wire active,
    output wire ended,
    output wire run_open,
    output wire [`FMP_TIMER_W-1:0] run_wait
);

  localparam COUNT_W = `FMP_OSC_COUNT_W;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_CHECK = 3'd1;
  localparam [STATE_W-1:0] STATE_REQ = 3'd2;
  localparam [STATE_W-1:0] STATE_PLAY = 3'd3;
  localparam [STATE_W-1:0] STATE_WAIT = 3'd4;
  localparam [STATE_W-1:0] STATE_SEAL = 3'd5;
  localparam [STATE_W-1:0] STATE_SETTLE = 3'd6;

  // parts of a measurement
  localparam PART_W = 2;
  localparam [PART_W-1:0] PART_FIRST_START = 2'd0;
  localparam [PART_W-1:0] PART_READ = 2'd1;
  localparam [PART_W-1:0] PART_NEXT_START = 2'd2;

  localparam COUNT_DOWN_W = 2;
  localparam [COUNT_DOWN_W-1:0] SETTLE_CYCLES = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [PART_W-1:0] part_reg;
  reg [PART_W-1:0] part_next;
  reg [COUNT_DOWN_W-1:0] count_reg;
  reg [COUNT_DOWN_W-1:0] count_next;
  reg rank_reg;
  reg rank_next;
  reg first_reg;
  reg first_next;
  reg seq_req_valid_reg;
  reg seq_req_valid_next;
  reg meas_end_reg;
  reg meas_end_next;
  reg meas_served_reg;
  reg meas_served_next;
  reg run_open_reg;
  reg kill_reg;
  reg [`FMP_FSP_W-1:0] fsp_reg;
  reg [`FMP_TIMER_W-1:0] wait_reg;

  reg run_close;
  reg run_start;
  reg stage_open;
  reg stage_seal;
  reg stage_abandon;

  reg stage_full_reg;
  reg stage_zero_reg;

  wire last_rank = (NUM_RANKS == 1) || rank_reg;
  wire need_fits = (meas_need <= win_budget);
  wire wait_over = (wait_reg == {`FMP_TIMER_W{1'b0}});

  // measurement sequencing
  always @(*) begin
    state_next = state_reg;
    part_next = part_reg;
    count_next = count_reg;
    rank_next = rank_reg;
    first_next = first_reg;
    seq_req_valid_next = seq_req_valid_reg;
    meas_end_next = 1'b0;
    meas_served_next = 1'b0;
    run_close = 1'b0;
    run_start = 1'b0;
    stage_open = 1'b0;
    stage_seal = 1'b0;
    stage_abandon = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        if (meas_go && !meas_end_reg) begin
          if (cfg_osc_en && !stage_full_reg) begin
            state_next = STATE_CHECK;
          end else begin
            state_next = STATE_SETTLE;
            count_next = SETTLE_CYCLES;
            meas_end_next = 1'b1;
          end
        end
      end

      STATE_CHECK: begin
        rank_next  = 1'b0;
        first_next = 1'b1;
        if (!need_fits) begin
          state_next = STATE_SETTLE;
          count_next = SETTLE_CYCLES;
          meas_end_next = 1'b1;
        end else if (run_open_reg) begin
          // a wait already over costs no cycle of the need
          part_next = PART_READ;
          stage_open = 1'b1;
          state_next = wait_over ? STATE_REQ : STATE_WAIT;
          seq_req_valid_next = wait_over;
        end else begin
          part_next = PART_FIRST_START;
          state_next = STATE_REQ;
          seq_req_valid_next = 1'b1;
        end
      end

      STATE_REQ: begin
        if (seq_req_ready) begin
          state_next = STATE_PLAY;
          seq_req_valid_next = 1'b0;
        end else if (seq_refused) begin
          // the first refusal leaves the run as it was; a later one has
          // left it half started or half read
          state_next = STATE_SETTLE;
          count_next = SETTLE_CYCLES;
          seq_req_valid_next = 1'b0;
          meas_end_next = 1'b1;
          meas_served_next = (part_reg == PART_NEXT_START) && cfg_osc_en;
          run_close = !first_reg;
          stage_abandon = !first_reg && (part_reg == PART_READ);
        end
      end

      STATE_PLAY: begin
        if (seq_done) begin
          first_next = 1'b0;
          if (!seq_ok || kill_reg) begin
            state_next = STATE_SETTLE;
            count_next = SETTLE_CYCLES;
            meas_end_next = 1'b1;
            meas_served_next = cfg_osc_en;
            run_close = 1'b1;
            stage_abandon = (part_reg == PART_READ);
          end else if (!last_rank) begin
            state_next = STATE_REQ;
            rank_next = 1'b1;
            seq_req_valid_next = 1'b1;
          end else if (part_reg == PART_FIRST_START) begin
            run_start  = 1'b1;
            part_next  = PART_READ;
            stage_open = 1'b1;
            state_next = STATE_WAIT;
          end else if (part_reg == PART_READ) begin
            state_next = STATE_SEAL;
          end else begin
            run_start = 1'b1;
            state_next = STATE_SETTLE;
            count_next = SETTLE_CYCLES;
            meas_end_next = 1'b1;
            meas_served_next = cfg_osc_en;
          end
        end
      end

      STATE_WAIT: begin
        rank_next = 1'b0;
        if (kill_reg) begin
          state_next = STATE_SETTLE;
          count_next = SETTLE_CYCLES;
          meas_end_next = 1'b1;
          meas_served_next = cfg_osc_en;
          run_close = 1'b1;
          stage_abandon = 1'b1;
        end else if (wait_over) begin
          state_next = STATE_REQ;
          seq_req_valid_next = 1'b1;
        end
      end

      // the last count is staged a cycle before seq_done, so one cycle here
      // is enough, and the need leaves no more before the next start
      STATE_SEAL: begin
        if (kill_reg) begin
          state_next = STATE_SETTLE;
          count_next = SETTLE_CYCLES;
          meas_end_next = 1'b1;
          meas_served_next = cfg_osc_en;
          run_close = 1'b1;
          stage_abandon = 1'b1;
        end else begin
          stage_seal = 1'b1;
          rank_next  = 1'b0;
          if (stage_zero_reg) begin
            // a zero count ends the run; the next measurement starts afresh
            state_next = STATE_SETTLE;
            count_next = SETTLE_CYCLES;
            meas_end_next = 1'b1;
            meas_served_next = cfg_osc_en;
            run_close = 1'b1;
          end else begin
            part_next = PART_NEXT_START;
            state_next = STATE_REQ;
            seq_req_valid_next = 1'b1;
          end
        end
      end

      STATE_SETTLE: begin
        if (count_reg != {COUNT_DOWN_W{1'b0}}) begin
          count_next = count_reg - 1'b1;
        end else begin
          state_next = STATE_IDLE;
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      part_reg <= PART_FIRST_START;
      count_reg <= {COUNT_DOWN_W{1'b0}};
      rank_reg <= 1'b0;
      first_reg <= 1'b0;
      seq_req_valid_reg <= 1'b0;
      meas_end_reg <= 1'b0;
      meas_served_reg <= 1'b0;
      fsp_reg <= {`FMP_FSP_W{1'b0}};
    end else begin
      state_reg <= state_next;
      part_reg <= part_next;
      count_reg <= count_next;
      rank_reg <= rank_next;
      first_reg <= first_next;
      seq_req_valid_reg <= seq_req_valid_next;
      meas_end_reg <= meas_end_next;
      meas_served_reg <= meas_served_next;
      if (state_reg == STATE_IDLE) begin
        fsp_reg <= cur_fsp;
      end
    end
  end

  // run state; a discard during a measurement fails it at its next step
  always @(posedge clk) begin
    if (!rst_n) begin
      run_open_reg <= 1'b0;
      kill_reg <= 1'b0;
      wait_reg <= {`FMP_TIMER_W{1'b0}};
    end else begin
      if (clear || discard || run_close) begin
        run_open_reg <= 1'b0;
      end else if (run_start) begin
        run_open_reg <= 1'b1;
      end

      if (state_reg == STATE_IDLE) begin
        kill_reg <= 1'b0;
      end else if (discard) begin
        kill_reg <= 1'b1;
      end

      if (clear || discard) begin
        wait_reg <= {`FMP_TIMER_W{1'b0}};
      end else if (run_start) begin
        wait_reg <= cfg_osc_run;
      end else if (!wait_over) begin
        wait_reg <= wait_reg - 1'b1;
      end
    end
  end

  // count capture
  wire reading = ((state_reg == STATE_PLAY) || (state_reg == STATE_SEAL)) && (part_reg == PART_READ);
  wire [NUM_CHANNELS-1:0] zero_seen;

  genvar channel;
  genvar rank;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      wire own = ret_valid[channel] && cfg_ch_en[channel] && reading &&
          (ret_req[channel*`FMP_REQ_W+:`FMP_REQ_W] == `FMP_REQ_OSC) &&
          (ret_kind[channel*`FMP_KIND_W+:`FMP_KIND_W] == `FMP_KIND_OSC_COUNT);
      wire [COUNT_W-1:0] count = ret_count[channel*COUNT_W+:COUNT_W];
      wire zero = (count == {COUNT_W{1'b0}});

      assign zero_seen[channel] = own && zero;

      for (rank = 0; rank < NUM_RANKS; rank = rank + 1) begin : g_rank
        localparam PAIR = channel * NUM_RANKS + rank;
        wire hit = own && ((NUM_RANKS == 1) || (ret_rank[channel] == (rank != 0)));
        reg valid_reg;
        reg [COUNT_W-1:0] value_reg;

        always @(posedge clk) begin
          if (!rst_n || clear || stage_open || stage_abandon || (hit && zero)) begin
            valid_reg <= 1'b0;
          end else if (hit) begin
            valid_reg <= 1'b1;
          end
        end

        always @(posedge clk) begin
          if (hit) begin
            value_reg <= count;
          end
        end

        assign stage_valid[PAIR] = valid_reg;
        assign stage_count[PAIR*COUNT_W+:COUNT_W] = value_reg;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_full_reg <= 1'b0;
      stage_zero_reg <= 1'b0;
    end else begin
      if (stage_open) begin
        stage_zero_reg <= 1'b0;
      end else if (|zero_seen) begin
        stage_zero_reg <= 1'b1;
      end

      if (stage_seal) begin
        stage_full_reg <= |stage_valid;
      end else if (stage_release) begin
        stage_full_reg <= 1'b0;
      end
    end
  end

  reg [`FMP_FSP_W-1:0] stage_fsp_reg;

  always @(posedge clk) begin
    if (stage_seal) begin
      stage_fsp_reg <= fsp_reg;
    end
  end

  assign seq_req_valid = seq_req_valid_reg;
  assign seq_req_slot = (part_reg == PART_READ) ? `FMP_SLOT_OSC_READ : `FMP_SLOT_OSC_START;
  assign seq_req_rank = rank_reg;
  assign meas_end = meas_end_reg;
  assign meas_served = meas_served_reg;
  assign stage_full = stage_full_reg;
  assign stage_fsp = stage_fsp_reg;
  assign active = (state_reg != STATE_IDLE);
  assign ended = (state_reg == STATE_SETTLE) || (state_reg == STATE_IDLE);
  assign run_open = run_open_reg;
  assign run_wait = wait_reg;

endmodule
