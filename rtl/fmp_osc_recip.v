`include "fmp_defs.vh"

module fmp_osc_recip (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`FMP_OSC_SCALE_W-1:0] scale,
    input wire [`FMP_OSC_COUNT_W-1:0] count,
    output wire busy,

    output wire done,
    output wire [`FMP_OSC_DELAY_W-1:0] quotient
);

  localparam COUNT_W = `FMP_OSC_COUNT_W;
  localparam DELAY_W = `FMP_OSC_DELAY_W;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] LAST_STEP = DELAY_W - 1;

  reg busy_reg;
  reg done_reg;
  reg over_reg;
  reg [STEP_W-1:0] step_reg;
  reg [COUNT_W-1:0] divisor_reg;
  reg [COUNT_W-1:0] remainder_reg;
  reg [DELAY_W-1:0] shift_reg;

  // a quotient of 2^16 or more shows in the upper half of the dividend
  wire over = (scale[`FMP_OSC_SCALE_W-1:DELAY_W] >= count);

  // one restoring step; the remainder stays below the divisor
  wire [COUNT_W:0] trial = {remainder_reg, shift_reg[DELAY_W-1]};
  wire take = (trial >= {1'b0, divisor_reg});
  wire [COUNT_W-1:0] trial_rest = trial[COUNT_W-1:0] - divisor_reg;
  wire [COUNT_W-1:0] remainder_next = take ? trial_rest : trial[COUNT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else begin
      done_reg <= busy_reg && (step_reg == LAST_STEP);
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= {STEP_W{1'b0}};
      end else if (busy_reg) begin
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
        end
        step_reg <= step_reg + 1'b1;
      end
    end
  end

  // dividend bits shift out at the top while quotient bits enter at the bottom
  always @(posedge clk) begin
    if (start) begin
      over_reg <= over;
      divisor_reg <= count;
      remainder_reg <= scale[`FMP_OSC_SCALE_W-1:DELAY_W];
      shift_reg <= scale[DELAY_W-1:0];
    end else if (busy_reg) begin
      remainder_reg <= remainder_next;
      shift_reg <= {shift_reg[DELAY_W-2:0], take};
    end
  end

  assign busy = busy_reg | done_reg;
  assign done = done_reg;
  assign quotient = over_reg ? {DELAY_W{1'b1}} : shift_reg;

endmodule
