`include "fmp_defs.vh"

module fmp_vref_sample #(
    parameter NUM_RANKS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire accept,
    input wire ret_valid,
    input wire [`FMP_REQ_W-1:0] ret_req,
    input wire ret_rank,
    input wire ret_vertical,
    input wire [`FMP_KIND_W-1:0] ret_kind,
    input wire [`FMP_RD_W-1:0] ret_early,
    input wire [`FMP_RD_W-1:0] ret_late,
    input wire [`FMP_RD_W-1:0] ret_expected,

    input wire [NUM_RANKS*`FMP_BYTES_PER_CH-1:0] hold,

    output wire vote_valid,
    output wire vote_rank,
    output wire [`FMP_BYTES_PER_CH*7-1:0] vote
);

  localparam BYTES = `FMP_BYTES_PER_CH;
  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam BEATS = `FMP_READ_BEATS;
  localparam BEAT_DIFF_W = 5;
  localparam VOTE_W = 7;

  // errors of the return, with the holds of its lanes
  reg err_valid_reg;
  reg err_rank_reg;
  reg [BYTES-1:0] err_hold_reg;
  reg [`FMP_RD_W-1:0] early_err_reg;
  reg [`FMP_RD_W-1:0] late_err_reg;

  wire capture = accept && ret_valid && (ret_req == `FMP_REQ_VREF) && ret_vertical &&
    (ret_kind == `FMP_KIND_PATTERN);
  wire capture_rank = (NUM_RANKS > 1) ? ret_rank : 1'b0;
  wire [BYTES-1:0] rank_hold = ((NUM_RANKS > 1) && capture_rank) ?
    hold[(NUM_RANKS-1)*BYTES+:BYTES] : hold[BYTES-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_rank_reg  <= 1'b0;
      err_hold_reg  <= {BYTES{1'b0}};
    end else begin
      err_valid_reg <= capture;
      err_rank_reg  <= capture_rank;
      err_hold_reg  <= rank_hold;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      early_err_reg <= ret_early ^ ret_expected;
      late_err_reg  <= ret_late ^ ret_expected;
    end
  end

  // vote of each beat of each byte
  reg diff_valid_reg;
  reg diff_rank_reg;
  reg [BYTES-1:0] diff_hold_reg;
  reg [BYTES*BEATS*BEAT_DIFF_W-1:0] diff_reg;

  genvar byte_index;
  genvar beat;
  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_byte
      for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_beat
        localparam LSB = beat * `FMP_BEAT_W + byte_index * CODES;
        localparam DIFF_LSB = (byte_index * BEATS + beat) * BEAT_DIFF_W;

        wire [CODES-1:0] early_err = early_err_reg[LSB+:CODES];
        wire [CODES-1:0] late_err = late_err_reg[LSB+:CODES];
        wire [CODES-1:0] raise = early_err & ~late_err;
        wire [CODES-1:0] lower = ~early_err & late_err;

        reg [BEAT_DIFF_W-1:0] raise_count;
        reg [BEAT_DIFF_W-1:0] lower_count;
        integer k;

        always @(*) begin
          raise_count = {BEAT_DIFF_W{1'b0}};
          lower_count = {BEAT_DIFF_W{1'b0}};
          for (k = 0; k < CODES; k = k + 1) begin
            raise_count = raise_count + {{(BEAT_DIFF_W - 1) {1'b0}}, raise[k]};
            lower_count = lower_count + {{(BEAT_DIFF_W - 1) {1'b0}}, lower[k]};
          end
        end

        always @(posedge clk) begin
          if (err_valid_reg) begin
            diff_reg[DIFF_LSB+:BEAT_DIFF_W] <= raise_count - lower_count;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
      diff_rank_reg  <= 1'b0;
      diff_hold_reg  <= {BYTES{1'b0}};
    end else begin
      diff_valid_reg <= err_valid_reg;
      diff_rank_reg  <= err_rank_reg;
      diff_hold_reg  <= err_hold_reg;
    end
  end

  // lane votes, zero for a lane on hold
  reg vote_valid_reg;
  reg vote_rank_reg;
  reg [BYTES*VOTE_W-1:0] vote_reg;

  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_vote
      reg [VOTE_W-1:0] lane_vote;
      integer b;

      always @(*) begin
        lane_vote = {VOTE_W{1'b0}};
        for (b = 0; b < BEATS; b = b + 1) begin
          lane_vote = lane_vote + {{(VOTE_W - BEAT_DIFF_W) {
            diff_reg[(byte_index*BEATS+b)*BEAT_DIFF_W+BEAT_DIFF_W-1]
          }}, diff_reg[(byte_index*BEATS+b)*BEAT_DIFF_W+:BEAT_DIFF_W]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          vote_reg[byte_index*VOTE_W+:VOTE_W] <= {VOTE_W{1'b0}};
        end else begin
          vote_reg[byte_index*VOTE_W+:VOTE_W] <=
            (diff_valid_reg && !diff_hold_reg[byte_index]) ? lane_vote : {VOTE_W{1'b0}};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      vote_valid_reg <= 1'b0;
      vote_rank_reg  <= 1'b0;
    end else begin
      vote_valid_reg <= diff_valid_reg;
      vote_rank_reg  <= diff_rank_reg;
    end
  end

  assign vote_valid = vote_valid_reg;
  assign vote_rank = vote_rank_reg;
  assign vote = vote_reg;

endmodule
