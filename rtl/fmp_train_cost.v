`include "fmp_defs.vh"

module fmp_train_cost #(
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [23:0] range,
    input wire [23:0] vref,
    input wire [4:0] lane_count,
    input wire [`FMP_SLOT_W-1:0] slot,
    input wire two_d,
    input wire vref_beat,
    input wire vref_dram,
    input wire restore_two,
    input wire ca,
    input wire relative,
    input wire [7:0] ca_span,
    input wire [3:0] ca_step,
    input wire [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len,

    output wire slot_zero,
    output wire done,
    output wire [8:0] delay_points,
    output wire [8:0] vref_points,
    output wire [`FMP_COST_W-1:0] cost
);

  localparam CW = `FMP_CODE_W;
  localparam LW = `FMP_SEQ_LEN_W;
  localparam MW = 17;
  localparam PW = 2 * MW;
  localparam AW = `FMP_COST_W;
  localparam RANK_SHIFT = (NUM_RANKS > 1) ? 1 : 0;
  localparam [MW-1:0] SEQ_EXTRA = `FMP_TRAIN_SEQ_COST;
  localparam [MW-1:0] POINT_EXTRA = `FMP_TRAIN_POINT_COST;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DIVIDE = 2'd1;
  localparam [STATE_W-1:0] STATE_SUM = 2'd2;
  localparam [STATE_W-1:0] STATE_DONE = 2'd3;

  wire [LW-1:0] sweep_len = cfg_slot_len[slot*LW+:LW];
  wire [LW-1:0] vref_write_len = cfg_slot_len[`FMP_SLOT_VREF_WRITE*LW+:LW];
  wire [LW-1:0] vref_read_len = cfg_slot_len[`FMP_SLOT_VREF_READ*LW+:LW];
  wire [LW-1:0] enter_len = cfg_slot_len[`FMP_SLOT_CA_ENTER*LW+:LW];
  wire [LW-1:0] exit_len = cfg_slot_len[`FMP_SLOT_CA_EXIT*LW+:LW];

  assign slot_zero = (sweep_len == {LW{1'b0}}) |
      (vref_dram & ((vref_write_len == {LW{1'b0}}) | (vref_read_len == {LW{1'b0}}))) |
      (ca & ((enter_len == {LW{1'b0}}) | (exit_len == {LW{1'b0}})));

  // steps of one cost term
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_OPERANDS = 2'd0;
  localparam [PHASE_W-1:0] PHASE_MULTIPLY = 2'd1;
  localparam [PHASE_W-1:0] PHASE_ADD_LOW = 2'd2;
  localparam [PHASE_W-1:0] PHASE_ADD_HIGH = 2'd3;
  localparam HALF_W = AW / 2;
  localparam [4:0] LAST_BIT = MW - 1;

  // use of a product
  localparam [1:0] SUM_HOLD = 2'd0;
  localparam [1:0] SUM_CLEAR = 2'd1;
  localparam [1:0] SUM_SHIFT = 2'd2;
  localparam [1:0] SUM_ADD = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [2:0] count_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [4:0] bit_reg;

  // point counts by restoring division, both ranges together
  reg [CW-1:0] delay_span_reg;
  reg [CW-1:0] vref_span_reg;
  reg [CW-1:0] delay_step_reg;
  reg [CW-1:0] vref_step_reg;
  reg [CW-1:0] delay_rem_reg;
  reg [CW-1:0] vref_rem_reg;
  reg [CW-1:0] delay_quot_reg;
  reg [CW-1:0] vref_quot_reg;
  reg relative_reg;

  wire [CW-1:0] range_start = range[7:0];
  wire [CW-1:0] range_stop = range[15:8];
  wire [CW-1:0] vref_start = vref[7:0];
  wire [CW-1:0] vref_stop = vref[15:8];

  wire [CW:0] delay_trial = {delay_rem_reg, delay_span_reg[CW-1]};
  wire [CW:0] vref_trial = {vref_rem_reg, vref_span_reg[CW-1]};
  wire delay_fits = delay_trial >= {1'b0, delay_step_reg};
  wire vref_fits = vref_trial >= {1'b0, vref_step_reg};
  wire [CW-1:0] delay_left = delay_trial[CW-1:0] - delay_step_reg;
  wire [CW-1:0] vref_left = vref_trial[CW-1:0] - vref_step_reg;

  // lengths and products
  reg [MW-1:0] points_reg;
  reg [MW-1:0] mul_a;
  reg [MW-1:0] mul_b;
  reg [MW-1:0] mul_a_reg;
  reg [MW-1:0] product_high_reg;
  reg [MW-1:0] product_low_reg;
  reg [1:0] sum_op_reg;
  reg carry_reg;
  reg [AW-1:0] sum_reg;
  reg add_product;

  // a relative sweep has floor(2 * SPAN / STEP) + 1 points, from the quotient and remainder of
  // SPAN / STEP
  wire [CW:0] twice_rem = {delay_rem_reg, 1'b0};
  wire [8:0] relative_count = {delay_quot_reg, 1'b0} +
      {8'd0, twice_rem >= {1'b0, delay_step_reg}} + 1'b1;
  wire [8:0] delay_count = relative_reg ? relative_count : {1'b0, delay_quot_reg} + 1'b1;
  wire [8:0] vref_count = two_d ? ({1'b0, vref_quot_reg} + 1'b1) : 9'd1;
  wire [MW-1:0] delay_count_ext = {{(MW - 9) {1'b0}}, delay_count};
  wire [MW-1:0] vref_count_ext = {{(MW - 9) {1'b0}}, vref_count};
  wire [MW-1:0] restore_beats = restore_two ? 17'd2 : 17'd1;

  always @(*) begin
    mul_a = {MW{1'b0}};
    mul_b = {MW{1'b0}};
    add_product = 1'b1;
    case (count_reg)
      3'd0: begin
        mul_a = delay_count_ext;
        mul_b = ca ? 17'd2 : vref_count_ext;
        add_product = 1'b0;
      end
      3'd1: begin
        mul_a = {1'b0, sweep_len} + SEQ_EXTRA;
        mul_b = points_reg;
      end
      3'd2: begin
        mul_a = {1'b0, ca ? enter_len : vref_write_len} + SEQ_EXTRA;
        mul_b = ca ? 17'd1 : vref_count_ext + 1'b1;
        add_product = vref_dram | ca;
      end
      3'd3: begin
        mul_a = {1'b0, ca ? exit_len : vref_read_len} + SEQ_EXTRA;
        mul_b = 17'd1;
        add_product = vref_dram | ca;
      end
      3'd4: begin
        add_product = 1'b0;
      end
      3'd5: begin
        mul_a = {{(MW - 5) {1'b0}}, lane_count};
        mul_b = points_reg + (vref_beat ? vref_count_ext : {MW{1'b0}}) + restore_beats;
      end
      default: begin
        mul_a = POINT_EXTRA;
        mul_b = points_reg + (ca ? 17'd1 : vref_count_ext);
      end
    endcase
  end

  // a start restarts the computation from any state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      count_reg <= 3'd0;
      phase_reg <= PHASE_OPERANDS;
      bit_reg   <= 5'd0;
    end else if (start) begin
      state_reg <= STATE_DIVIDE;
      count_reg <= 3'd7;
    end else begin
      case (state_reg)
        STATE_DIVIDE: begin
          count_reg <= count_reg - 1'b1;
          if (count_reg == 3'd0) begin
            state_reg <= STATE_SUM;
            phase_reg <= PHASE_OPERANDS;
          end
        end
        STATE_SUM: begin
          case (phase_reg)
            PHASE_OPERANDS: begin
              phase_reg <= PHASE_MULTIPLY;
              bit_reg   <= 5'd0;
            end
            PHASE_MULTIPLY: begin
              bit_reg <= bit_reg + 1'b1;
              if (bit_reg == LAST_BIT) begin
                phase_reg <= PHASE_ADD_LOW;
              end
            end
            PHASE_ADD_LOW: phase_reg <= PHASE_ADD_HIGH;
            default: begin
              phase_reg <= PHASE_OPERANDS;
              count_reg <= count_reg + 1'b1;
              if (count_reg == 3'd6) begin
                state_reg <= STATE_DONE;
              end
            end
          endcase
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      relative_reg <= relative;
      if (relative) begin
        delay_span_reg <= ca_span;
        delay_step_reg <= (ca_step == 4'd0) ? 8'd1 : {4'd0, ca_step};
      end else begin
        delay_span_reg <= (range_stop >= range_start) ? range_stop - range_start : {CW{1'b0}};
        delay_step_reg <= range[23:16];
      end
      vref_span_reg <= (vref_stop >= vref_start) ? vref_stop - vref_start : {CW{1'b0}};
      vref_step_reg <= vref[23:16];
      delay_rem_reg <= {CW{1'b0}};
      vref_rem_reg  <= {CW{1'b0}};
    end else if (state_reg == STATE_DIVIDE) begin
      delay_span_reg <= {delay_span_reg[CW-2:0], 1'b0};
      vref_span_reg  <= {vref_span_reg[CW-2:0], 1'b0};
      delay_rem_reg  <= delay_fits ? delay_left : delay_trial[CW-1:0];
      vref_rem_reg   <= vref_fits ? vref_left : vref_trial[CW-1:0];
      delay_quot_reg <= {delay_quot_reg[CW-2:0], delay_fits};
      vref_quot_reg  <= {vref_quot_reg[CW-2:0], vref_fits};
    end
  end

  // shift-and-add product, one multiplier bit a cycle, so no wide multiplier or adder is needed
  wire [MW:0] partial = {1'b0, product_high_reg} +
      {1'b0, product_low_reg[0] ? mul_a_reg : {MW{1'b0}}};
  wire [PW-1:0] product = {product_high_reg, product_low_reg};
  wire [HALF_W:0] sum_low = {1'b0, sum_reg[HALF_W-1:0]} + {1'b0, product[HALF_W-1:0]};
  wire [AW-HALF_W-1:0] sum_high = sum_reg[AW-1:HALF_W] +
      {{(AW - PW) {1'b0}}, product[PW-1:HALF_W]} + {{(AW - HALF_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (state_reg == STATE_SUM) begin
      case (phase_reg)
        PHASE_OPERANDS: begin
          mul_a_reg <= mul_a;
          product_high_reg <= {MW{1'b0}};
          product_low_reg <= mul_b;
          sum_op_reg <= (count_reg == 3'd0) ? SUM_CLEAR : (count_reg == 3'd4) ? SUM_SHIFT :
              add_product ? SUM_ADD : SUM_HOLD;
        end
        PHASE_MULTIPLY: begin
          product_high_reg <= partial[MW:1];
          product_low_reg  <= {partial[0], product_low_reg[MW-1:1]};
        end
        PHASE_ADD_LOW: begin
          case (sum_op_reg)
            SUM_CLEAR: begin
              points_reg <= product[MW-1:0];
              sum_reg <= {AW{1'b0}};
            end
            SUM_SHIFT: sum_reg <= sum_reg << RANK_SHIFT;
            SUM_ADD: begin
              sum_reg[HALF_W-1:0] <= sum_low[HALF_W-1:0];
              carry_reg <= sum_low[HALF_W];
            end
            default: begin
            end
          endcase
        end
        default: begin
          if (sum_op_reg == SUM_ADD) begin
            sum_reg[AW-1:HALF_W] <= sum_high;
          end
        end
      endcase
    end
  end

  assign done = (state_reg == STATE_DONE);
  assign delay_points = delay_count;
  assign vref_points = vref_count;
  assign cost = sum_reg;

endmodule
