`include "fmp_defs.vh"

module fmp_osc_filter #(
    parameter PAIR_W = 3
) (
    input wire clk,
    input wire rst_n,

    // held for the whole walk
    input wire [15:0] coef,
    input wire [ 7:0] hysteresis,

    // drops every entry in the pipeline
    input wire flush,

    input wire in_valid,
    input wire [PAIR_W-1:0] in_pair,
    input wire [`FMP_OSC_DELAY_W-1:0] in_delay,
    input wire in_loaded,
    input wire [`FMP_OSC_DELAY_W-1:0] in_filter,
    input wire [2*`FMP_OSC_REF_W-1:0] in_ref,

    output wire busy,
    output wire out_valid,
    output wire [PAIR_W-1:0] out_pair,
    output wire out_update,
    output wire [`FMP_OSC_DELAY_W-1:0] out_filter,
    output wire [`FMP_OSC_DELAY_W-1:0] out_change,
    output wire [`FMP_OSC_REF_W-1:0] out_taps,
    output wire [1:0] out_send,
    output wire [2*`FMP_DELTA_W-1:0] out_step
);

  localparam DELAY_W = `FMP_OSC_DELAY_W;
  localparam DIFF_W = DELAY_W + 1;
  localparam PRODUCT_W = DIFF_W + 17;
  localparam REF_W = `FMP_OSC_REF_W;
  localparam DIST_W = REF_W + 1;
  localparam STAGES = 6;

  localparam signed [DIST_W-1:0] STEP_MAX = 7;
  localparam signed [DIST_W-1:0] STEP_MIN = -8;
  localparam [`FMP_DELTA_W-1:0] STEP_MAX_CODE = 4'b0111;
  localparam [`FMP_DELTA_W-1:0] STEP_MIN_CODE = 4'b1000;

  reg [STAGES-1:0] valid_reg;
  reg [PAIR_W-1:0] pair_reg[0:STAGES-1];
  reg [STAGES-1:0] update_reg;
  reg [2*REF_W-1:0] ref_reg[0:STAGES-2];

  wire [STAGES-1:0] stage_valid = {valid_reg[STAGES-2:0], in_valid} & {STAGES{~flush}};

  // entry context travels with its data
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= stage_valid;
    end
  end

  always @(posedge clk) begin
    pair_reg[0]   <= in_pair;
    update_reg[0] <= in_loaded;
    ref_reg[0]    <= in_ref;
    for (s = 1; s < STAGES; s = s + 1) begin
      pair_reg[s]   <= pair_reg[s-1];
      update_reg[s] <= update_reg[s-1];
    end
    for (s = 1; s < STAGES - 1; s = s + 1) begin
      ref_reg[s] <= ref_reg[s-1];
    end
  end

  // stage 0: difference
  reg [DELAY_W-1:0] delay0_reg;
  reg [DELAY_W-1:0] filter0_reg;
  reg signed [DIFF_W-1:0] diff1_reg;
  reg [DELAY_W-1:0] filter1_reg;
  reg [DELAY_W-1:0] delay1_reg;

  always @(posedge clk) begin
    delay0_reg  <= in_delay;
    filter0_reg <= in_filter;
  end

  always @(posedge clk) begin
    diff1_reg   <= $signed({1'b0, delay0_reg}) - $signed({1'b0, filter0_reg});
    filter1_reg <= filter0_reg;
    delay1_reg  <= delay0_reg;
  end

  // stage 2: signed product, kept from bit 16 up, which is the arithmetic shift
  wire signed [16:0] coef_signed = $signed({1'b0, coef});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product = diff1_reg * coef_signed;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DELAY_W-1:0] shifted2_reg;
  reg [DELAY_W-1:0] filter2_reg;
  reg [DELAY_W-1:0] delay2_reg;

  always @(posedge clk) begin
    shifted2_reg <= product[16+:DELAY_W];
    filter2_reg  <= filter1_reg;
    delay2_reg   <= delay1_reg;
  end

  // stage 3: new filter state; the true sum lies between the old state and the
  // delay, so it is exact in 16 bits
  wire [DELAY_W-1:0] sum3 = filter2_reg + shifted2_reg;
  reg  [DELAY_W-1:0] filter3_reg;
  reg  [DELAY_W-1:0] old3_reg;

  always @(posedge clk) begin
    filter3_reg <= update_reg[2] ? sum3 : delay2_reg;
    old3_reg    <= filter2_reg;
  end

  // stage 4: rounded taps, (F + 128) >> 8, and the size of the change
  wire [REF_W-1:0] rounded = {1'b0, filter3_reg[DELAY_W-1:8]} + {{(REF_W - 1) {1'b0}}, filter3_reg[7]};
  wire [DIFF_W-1:0] change_raw = {1'b0, filter3_reg} - {1'b0, old3_reg};
  reg [REF_W-1:0] taps4_reg;
  reg [DELAY_W-1:0] change4_reg;
  reg [DELAY_W-1:0] filter4_reg;

  always @(posedge clk) begin
    taps4_reg <= rounded;
    change4_reg <= change_raw[DIFF_W-1] ? (~change_raw[DELAY_W-1:0] + 1'b1) : change_raw[DELAY_W-1:0];
    filter4_reg <= filter3_reg;
  end

  // stage 5: hysteresis and step per lane against its own reference
  wire [DIST_W-1:0] threshold = (hysteresis == 8'd0) ? {{(DIST_W - 1) {1'b0}}, 1'b1} :
      {{(DIST_W - 8) {1'b0}}, hysteresis};

  reg [1:0] send5_next;
  reg [2*`FMP_DELTA_W-1:0] step5_next;
  reg signed [DIST_W-1:0] distance;
  reg [DIST_W-1:0] distance_size;
  reg [`FMP_DELTA_W-1:0] step;
  reg [REF_W-1:0] lane_ref;
  integer y;

  always @(*) begin
    for (y = 0; y < 2; y = y + 1) begin
      lane_ref = ref_reg[4][y*REF_W+:REF_W];
      distance = $signed({1'b0, taps4_reg}) - $signed({1'b0, lane_ref});
      distance_size = distance[DIST_W-1] ? (~distance + 1'b1) : distance;
      step = (distance > STEP_MAX) ? STEP_MAX_CODE : (distance < STEP_MIN) ? STEP_MIN_CODE :
          distance[`FMP_DELTA_W-1:0];
      send5_next[y] = update_reg[4] && (distance_size >= threshold);
      step5_next[y*`FMP_DELTA_W+:`FMP_DELTA_W] = send5_next[y] ? step : {`FMP_DELTA_W{1'b0}};
    end
  end

  reg [DELAY_W-1:0] filter5_reg;
  reg [DELAY_W-1:0] change5_reg;
  reg [REF_W-1:0] taps5_reg;
  reg [1:0] send5_reg;
  reg [2*`FMP_DELTA_W-1:0] step5_reg;

  always @(posedge clk) begin
    filter5_reg <= filter4_reg;
    change5_reg <= change4_reg;
    taps5_reg   <= taps4_reg;
    send5_reg   <= send5_next;
    step5_reg   <= step5_next;
  end

  assign busy = |valid_reg;
  assign out_valid = valid_reg[STAGES-1];
  assign out_pair = pair_reg[STAGES-1];
  assign out_update = update_reg[STAGES-1];
  assign out_filter = filter5_reg;
  assign out_change = change5_reg;
  assign out_taps = taps5_reg;
  assign out_send = send5_reg;
  assign out_step = step5_reg;

endmodule
