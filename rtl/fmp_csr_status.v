`include "fmp_defs.vh"
`include "fmp_regs.vh"

module fmp_csr_status #(
    parameter NUM_LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire capture,
    input wire [13:0] capture_addr,
    input wire [31:0] wdata,
    output wire rd_hit,
    output wire [31:0] rd_data,
    output wire irq,
    input wire [`FMP_ERR_W-1:0] err_set,
    input wire win_event,
    input wire lowpower_active,
    input wire rdc_clk_en,
    input wire osc_clk_en,
    input wire seq_clk_en,
    input wire vref_clk_en,
    input wire sat_valid,
    input wire [`FMP_LANE_W-1:0] sat_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] sat_group,
    input wire [`FMP_CODES_PER_GROUP-1:0] sat_codes,
    input wire [`FMP_MAX_LANES-1:0] train_err_set
);

  localparam ERR_BITS = `FMP_ERR_IRQ_EN_EN_W;
  localparam NUM_COUNTERS = 6;
  localparam SAT_W = `FMP_SAT_LANE_BYTE_LSB + `FMP_SAT_LANE_BYTE_W;
  localparam TRAIN_W = `FMP_TRAIN_ERR_LANES_W;

  // decode at capture
  wire [NUM_COUNTERS-1:0] counter_next = {
    capture_addr == `FMP_REG_VREF_CG_LOW_WORD,
    capture_addr == `FMP_REG_SEQ_CG_LOW_WORD,
    capture_addr == `FMP_REG_OSC_CG_LOW_WORD,
    capture_addr == `FMP_REG_RDC_CG_LOW_WORD,
    capture_addr == `FMP_REG_LP_CYCLES_WORD,
    capture_addr == `FMP_REG_WIN_COUNT_WORD
  };
  wire sat_next = (capture_addr >= `FMP_REG_SAT_LANE_WORD) &&
      (capture_addr <= `FMP_REG_SAT_LANE_LAST_WORD);
  wire [13:0] sat_index = capture_addr - `FMP_REG_SAT_LANE_WORD;

  reg err_status_select_reg;
  reg train_err_select_reg;
  reg [NUM_COUNTERS-1:0] counter_select_reg;
  reg [NUM_LANES-1:0] sat_select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_status_select_reg <= 1'b0;
      train_err_select_reg <= 1'b0;
      counter_select_reg <= {NUM_COUNTERS{1'b0}};
      sat_select_reg <= {NUM_LANES{1'b0}};
    end else if (capture) begin
      err_status_select_reg <= capture_addr == `FMP_REG_ERR_STATUS_WORD;
      train_err_select_reg <= capture_addr == `FMP_REG_TRAIN_ERR_WORD;
      counter_select_reg <= counter_next;
      sat_select_reg <= {{(NUM_LANES - 1) {1'b0}}, sat_next} << sat_index;
    end
  end

  // error status
  reg [ERR_BITS-1:0] err_status_reg;
  reg irq_reg;
  wire irq_en_hit;
  wire [31:0] irq_en_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits above the enables are constant zero
  wire [31:0] irq_en;
  // err_set carries spare bits above ERR_STATUS
  wire [`FMP_ERR_W-1:0] err_set_all = err_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ERR_BITS-1:0] err_clear = {ERR_BITS{write && err_status_select_reg}} & wdata[ERR_BITS-1:0];
  wire [ERR_BITS-1:0] err_status_next = (err_status_reg & ~err_clear) | err_set_all[ERR_BITS-1:0];
  wire [ERR_BITS-1:0] irq_en_next = (write && irq_en_hit) ?
      wdata[`FMP_ERR_IRQ_EN_EN_LSB+:ERR_BITS] : irq_en[`FMP_ERR_IRQ_EN_EN_LSB+:ERR_BITS];

  // irq is registered from the next state, so it rises with the status bit
  always @(posedge clk) begin
    if (!rst_n) begin
      err_status_reg <= {ERR_BITS{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      err_status_reg <= err_status_next;
      irq_reg <= |(err_status_next & irq_en_next);
    end
  end

  fmp_csr_array #(
      .COUNT (1),
      .BASE  (`FMP_REG_ERR_IRQ_EN_WORD),
      .RESETS(`FMP_ERR_IRQ_EN_RESET),
      .MASK  (`FMP_ERR_IRQ_EN_RW_MASK)
  ) u_irq_en (
      .clk(clk),
      .rst_n(rst_n),
      .write(write),
      .capture(capture),
      .capture_addr(capture_addr),
      .wdata(wdata),
      .rd_hit(irq_en_hit),
      .rd_data(irq_en_data),
      .value(irq_en)
  );

  // residency and window counters
  wire [NUM_COUNTERS-1:0] counter_event = {
    lowpower_active & ~vref_clk_en,
    lowpower_active & ~seq_clk_en,
    lowpower_active & ~osc_clk_en,
    lowpower_active & ~rdc_clk_en,
    lowpower_active,
    win_event
  };
  reg [32*NUM_COUNTERS-1:0] counter_reg;
  reg [31:0] counter_data;

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      counter_reg <= {(32 * NUM_COUNTERS) {1'b0}};
    end else begin
      for (k = 0; k < NUM_COUNTERS; k = k + 1) begin
        if (write && counter_select_reg[k]) begin
          counter_reg[32*k+:32] <= 32'd0;
        end else if (counter_event[k] && !(&counter_reg[32*k+:32])) begin
          counter_reg[32*k+:32] <= counter_reg[32*k+:32] + 32'd1;
        end
      end
    end
  end

  always @(*) begin
    counter_data = 32'd0;
    for (k = 0; k < NUM_COUNTERS; k = k + 1) begin
      counter_data = counter_data | (counter_reg[32*k+:32] & {32{counter_select_reg[k]}});
    end
  end

  // saturation flags per lane
  wire [SAT_W-1:0] sat_field = {
    {`FMP_CODES_PER_GROUP{sat_group == `FMP_GROUP_BYTE}} & sat_codes,
    {`FMP_CODES_PER_GROUP{sat_group == `FMP_GROUP_WR}} & sat_codes,
    {`FMP_CODES_PER_GROUP{sat_group == `FMP_GROUP_RD}} & sat_codes
  };
  wire [SAT_W-1:0] sat_clear = {SAT_W{write}} & wdata[SAT_W-1:0];
  reg [SAT_W*NUM_LANES-1:0] sat_reg;
  reg [31:0] sat_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_reg <= {(SAT_W * NUM_LANES) {1'b0}};
    end else begin
      for (k = 0; k < NUM_LANES; k = k + 1) begin
        sat_reg[SAT_W*k+:SAT_W] <= (sat_reg[SAT_W*k+:SAT_W] & ~(sat_clear & {SAT_W{sat_select_reg[k]}})) |
            (sat_field & {SAT_W{sat_valid && (sat_lane == k[`FMP_LANE_W-1:0])}});
      end
    end
  end

  always @(*) begin
    sat_data = 32'd0;
    for (k = 0; k < NUM_LANES; k = k + 1) begin
      sat_data[SAT_W-1:0] = sat_data[SAT_W-1:0] | (sat_reg[SAT_W*k+:SAT_W] & {SAT_W{sat_select_reg[k]}});
    end
  end

  // training failures
  reg  [TRAIN_W-1:0] train_err_reg;
  wire [TRAIN_W-1:0] train_clear = {TRAIN_W{write && train_err_select_reg}} & wdata[TRAIN_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      train_err_reg <= {TRAIN_W{1'b0}};
    end else begin
      train_err_reg <= (train_err_reg & ~train_clear) | train_err_set[TRAIN_W-1:0];
    end
  end

  // read
  assign rd_hit = err_status_select_reg | irq_en_hit | (|counter_select_reg) | (|sat_select_reg) | train_err_select_reg;
  assign rd_data = ({{(32 - ERR_BITS) {1'b0}}, err_status_reg} & {32{err_status_select_reg}}) |
      irq_en_data | counter_data | sat_data |
      ({{(32 - TRAIN_W) {1'b0}}, train_err_reg} & {32{train_err_select_reg}});
  assign irq = irq_reg;

endmodule
