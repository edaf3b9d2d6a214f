`include "fmp_defs.vh"

module fmp_train_wait #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // program and limits
    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_TRAIN_PROG_W-1:0] cfg_train_program,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past the build are ignored
    input wire [`FMP_MAX_LANES-1:0] cfg_train_lanes,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`FMP_TIMER_W-1:0] cfg_retry_gap,
    input wire [`FMP_TIMER_W-1:0] cfg_tctrlupd_max,
    input wire [`FMP_TIMER_W-1:0] cfg_tphyupd_resp,
    input wire [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_code_type,
    input wire [`FMP_PHYUPD_TYPE_W-1:0] cfg_phyupd_meas_type,
    input wire [`FMP_TIMER_W-1:0] cfg_tphymstr_resp,

    // start and its window
    input wire train_start,
    input wire train_running,
    input wire train_busy,
    input wire train_go,
    input wire [`FMP_OWNER_W-1:0] owner,

    output wire err_train_wait
);

  localparam TW = `FMP_TIMER_W;
  localparam COUNT_W = 20;
  localparam LANES_PER_CH = NUM_LANES / NUM_CHANNELS;
  localparam PAIRS = NUM_LANES / `FMP_BYTES_PER_CH;

  // fixed steps, a code batch of every lane, an oscillator walk of every channel and rank
  localparam integer FIXED = 256 + 3 * NUM_LANES + 18 * PAIRS;
  localparam integer PER_READ = 32 + 3 * NUM_LANES;

  // lanes of the program, taken at the start
  integer lane;
  reg [5:0] lane_count;
  always @(*) begin
    lane_count = 6'd0;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      lane_count = lane_count + {5'd0, cfg_train_lanes[lane] & cfg_ch_en[lane/LANES_PER_CH]};
    end
  end

  // the CA program reads one word per channel with any lane selected
  integer channel;
  reg [5:0] channel_count;
  always @(*) begin
    channel_count = 6'd0;
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      channel_count = channel_count + {5'd0, cfg_ch_en[channel] &
          (|cfg_train_lanes[channel*LANES_PER_CH+:LANES_PER_CH])};
    end
  end

  reg start_seen_reg;
  reg [5:0] lane_count_reg;
  reg two_reads_reg;
  reg [6:0] reads_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_seen_reg <= 1'b0;
      lane_count_reg <= 6'd0;
      two_reads_reg <= 1'b0;
      reads_reg <= 7'd0;
    end else begin
      start_seen_reg <= train_start;
      if (train_start) begin
        lane_count_reg <= (cfg_train_program == `FMP_TRAIN_CA) ? channel_count : lane_count;
        two_reads_reg  <= (cfg_train_program == `FMP_TRAIN_READ_2D);
      end

      // program 2 reads the RD and the BYTE word of every lane
      if (start_seen_reg) begin
        reads_reg <= two_reads_reg ? {lane_count_reg, 1'b0} : {1'b0, lane_count_reg};
      end
    end
  end

  // bound from the active copies, one add per stage
  wire [TW-1:0] code_window = cfg_tphyupd_window[cfg_phyupd_code_type*TW+:TW];
  wire [TW-1:0] meas_window = cfg_tphyupd_window[cfg_phyupd_meas_type*TW+:TW];

  reg [TW-1:0] window_max_reg;
  reg [TW:0] gap_sum_reg;
  reg [TW+2:0] resp_sum_reg;
  reg [COUNT_W-1:0] read_term_reg;
  reg [COUNT_W-1:0] part_limits_reg;
  reg [COUNT_W-1:0] part_work_reg;
  reg [COUNT_W-1:0] bound_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_max_reg <= {TW{1'b0}};
      gap_sum_reg <= {(TW + 1) {1'b0}};
      resp_sum_reg <= {(TW + 3) {1'b0}};
      read_term_reg <= {COUNT_W{1'b0}};
      part_limits_reg <= {COUNT_W{1'b0}};
      part_work_reg <= {COUNT_W{1'b0}};
      bound_reg <= {COUNT_W{1'b1}};
    end else begin
      window_max_reg <= (code_window > meas_window) ? code_window : meas_window;
      gap_sum_reg <= {1'b0, cfg_retry_gap} + {1'b0, cfg_tctrlupd_max};
      resp_sum_reg <= {1'b0, cfg_tphyupd_resp, 2'b00} + {3'b000, cfg_tphymstr_resp};
      read_term_reg <= {{(COUNT_W - 7) {1'b0}}, reads_reg} * PER_READ[COUNT_W-1:0];

      part_limits_reg <= {{(COUNT_W - TW - 1) {1'b0}}, gap_sum_reg} +
          {{(COUNT_W - TW - 3) {1'b0}}, resp_sum_reg};
      part_work_reg <= {{(COUNT_W - TW - 1) {1'b0}}, window_max_reg, 1'b0} + read_term_reg + FIXED[COUNT_W-1:0];

      bound_reg <= part_limits_reg + part_work_reg;
    end
  end

  // wait of a start, up to its fit decision or its end without a window
  reg waiting_reg;
  wire start_now = train_start & ~train_running & ~waiting_reg;
  wire counted = (owner != `FMP_OWNER_LOWPOWER) & (owner != `FMP_OWNER_CTRLUPD) & ~train_go;

  reg busy_seen_reg;
  reg flagged_reg;
  reg err_reg;
  reg [COUNT_W-1:0] count_reg;

  wire ended = busy_seen_reg & ~train_busy;
  wire over = waiting_reg & ~flagged_reg & (count_reg > bound_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 1'b0;
      busy_seen_reg <= 1'b0;
      flagged_reg <= 1'b0;
      err_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      waiting_reg <= start_now | (waiting_reg & ~train_go & ~ended);
      busy_seen_reg <= ~start_now & waiting_reg & (busy_seen_reg | train_busy);
      flagged_reg <= ~start_now & (flagged_reg | over);
      err_reg <= over;

      // a frequency change or initialization holds the count at zero
      if (start_now || owner == `FMP_OWNER_FREQ) begin
        count_reg <= {{(COUNT_W - 1) {1'b0}}, counted & (owner != `FMP_OWNER_FREQ)};
      end else if (waiting_reg && counted && count_reg != {COUNT_W{1'b1}}) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  assign err_train_wait = err_reg;

endmodule
