`include "fmp_defs.vh"

module fmp_rdc_sample #(
    parameter NUM_RANKS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire accept,
    input wire ret_valid,
    input wire [`FMP_REQ_W-1:0] ret_req,
    input wire ret_rank,
    input wire [`FMP_RD_W-1:0] ret_early,
    input wire [`FMP_RD_W-1:0] ret_late,
    input wire [`FMP_RD_W-1:0] ret_expected,

    input wire [NUM_RANKS*`FMP_BYTES_PER_CH*`FMP_CODES_PER_GROUP-1:0] hold,

    output wire inc_valid,
    output wire inc_rank,
    output wire [`FMP_BYTES_PER_CH*`FMP_CODES_PER_GROUP*4-1:0] inc,
    output wire [9:0] channel_sum
);

  localparam BITS = `FMP_BYTES_PER_CH * `FMP_CODES_PER_GROUP;
  localparam INC_W = 4;
  localparam COUNT_W = 3;
  localparam BYTE_SUM_W = 7;
  localparam CHANNEL_SUM_W = 10;

  // error flags per beat
  reg err_valid_reg;
  reg err_rank_reg;
  reg [`FMP_RD_W-1:0] early_err_reg;
  reg [`FMP_RD_W-1:0] late_err_reg;

  wire capture = accept & ret_valid & (ret_req == `FMP_REQ_RDC);
  wire capture_rank = (NUM_RANKS > 1) ? ret_rank : 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_rank_reg  <= 1'b0;
    end else begin
      err_valid_reg <= capture;
      err_rank_reg  <= capture_rank;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      early_err_reg <= ret_early ^ ret_expected;
      late_err_reg  <= ret_late ^ ret_expected;
    end
  end

  // beat counts per bit
  reg count_valid_reg;
  reg count_rank_reg;
  reg [BITS*COUNT_W-1:0] early_count_reg;
  reg [BITS*COUNT_W-1:0] late_count_reg;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_count
      wire [COUNT_W-1:0] early_count = {2'b00, early_err_reg[bit_index]} +
        {2'b00, early_err_reg[`FMP_BEAT_W + bit_index]} +
        {2'b00, early_err_reg[2*`FMP_BEAT_W + bit_index]} +
        {2'b00, early_err_reg[3*`FMP_BEAT_W + bit_index]};
      wire [COUNT_W-1:0] late_count = {2'b00, late_err_reg[bit_index]} +
        {2'b00, late_err_reg[`FMP_BEAT_W + bit_index]} +
        {2'b00, late_err_reg[2*`FMP_BEAT_W + bit_index]} +
        {2'b00, late_err_reg[3*`FMP_BEAT_W + bit_index]};

      always @(posedge clk) begin
        if (err_valid_reg) begin
          early_count_reg[bit_index*COUNT_W+:COUNT_W] <= early_count;
          late_count_reg[bit_index*COUNT_W+:COUNT_W]  <= late_count;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
      count_rank_reg  <= 1'b0;
    end else begin
      count_valid_reg <= err_valid_reg;
      count_rank_reg  <= err_rank_reg;
    end
  end

  // signed increments, bits on hold masked
  reg inc_valid_reg;
  reg inc_rank_reg;
  reg [BITS*INC_W-1:0] inc_reg;

  wire [BITS-1:0] rank_hold = ((NUM_RANKS > 1) && count_rank_reg) ?
    hold[(NUM_RANKS-1)*BITS+:BITS] : hold[BITS-1:0];

  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_inc
      wire [INC_W-1:0] difference =
        {1'b0, early_count_reg[bit_index*COUNT_W+:COUNT_W]} -
        {1'b0, late_count_reg[bit_index*COUNT_W+:COUNT_W]};
      wire counted = count_valid_reg & ~rank_hold[bit_index];

      always @(posedge clk) begin
        if (!rst_n) begin
          inc_reg[bit_index*INC_W+:INC_W] <= {INC_W{1'b0}};
        end else begin
          inc_reg[bit_index*INC_W+:INC_W] <= counted ? difference : {INC_W{1'b0}};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_valid_reg <= 1'b0;
      inc_rank_reg  <= 1'b0;
    end else begin
      inc_valid_reg <= count_valid_reg;
      inc_rank_reg  <= count_rank_reg;
    end
  end

  assign inc_valid = inc_valid_reg;
  assign inc_rank = inc_rank_reg;
  assign inc = inc_reg;

  // byte sums, then the channel sum
  reg [ 2*BYTE_SUM_W-1:0] byte_sum_reg;
  reg [CHANNEL_SUM_W-1:0] channel_sum_reg;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `FMP_BYTES_PER_CH; byte_index = byte_index + 1) begin : g_byte
      reg [BYTE_SUM_W-1:0] byte_sum;
      integer k;

      always @(*) begin
        byte_sum = {BYTE_SUM_W{1'b0}};
        for (k = 0; k < `FMP_CODES_PER_GROUP; k = k + 1) begin
          byte_sum = byte_sum + {{(BYTE_SUM_W - INC_W) {
            inc_reg[(byte_index*`FMP_CODES_PER_GROUP+k)*INC_W+INC_W-1]
          }}, inc_reg[(byte_index*`FMP_CODES_PER_GROUP+k)*INC_W+:INC_W]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          byte_sum_reg[byte_index*BYTE_SUM_W+:BYTE_SUM_W] <= {BYTE_SUM_W{1'b0}};
        end else begin
          byte_sum_reg[byte_index*BYTE_SUM_W+:BYTE_SUM_W] <= byte_sum;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_sum_reg <= {CHANNEL_SUM_W{1'b0}};
    end else begin
      channel_sum_reg <= {{(CHANNEL_SUM_W - BYTE_SUM_W) {byte_sum_reg[BYTE_SUM_W-1]}},
                          byte_sum_reg[BYTE_SUM_W-1:0]} +
        {{(CHANNEL_SUM_W - BYTE_SUM_W) {byte_sum_reg[2*BYTE_SUM_W-1]}},
         byte_sum_reg[2*BYTE_SUM_W-1:BYTE_SUM_W]};
    end
  end

  assign channel_sum = channel_sum_reg;

endmodule
