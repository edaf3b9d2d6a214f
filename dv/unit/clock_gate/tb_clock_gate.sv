`timescale 1ns / 1ps

// flops on the gated clock, in a module of their own as the trackers are
module tb_clock_gate_domain (
    input wire clk,
    input wire reset,
    input wire [15:0] data,
    input wire [31:0] cycle,
    input wire busy_next,
    output reg [15:0] data_reg,
    output reg [31:0] cycle_reg,
    output reg busy_reg,
    output reg [31:0] edges_reg
);

  always @(posedge clk) begin
    if (reset) begin
      data_reg  <= 16'd0;
      cycle_reg <= 32'd0;
      busy_reg  <= 1'b0;
      edges_reg <= 32'd0;
    end else begin
      data_reg  <= data;
      cycle_reg <= cycle;
      busy_reg  <= busy_next;
      edges_reg <= edges_reg + 32'd1;
    end
  end

endmodule

module tb_clock_gate;

  localparam int CYCLES = 4000;
  localparam int WATCHDOG_CYCLES = CYCLES + 200;

  logic clk;
  logic reset;
  int errors;
  int checks;

  // stimulus, one entry a cycle
  logic en_table[CYCLES];
  logic te_table[CYCLES];
  logic busy_table[CYCLES];
  logic [15:0] data_table[CYCLES];

  // flops on clk
  logic [31:0] cycle_reg;
  logic en_reg;
  logic te_reg;
  logic [15:0] data_reg;
  logic [15:0] back_data_reg;
  logic [31:0] back_cycle_reg;

  // gate and the gated domain
  wire gclk;
  wire gate_enable;
  wire gate_test_enable;
  wire [15:0] gated_data;
  wire [31:0] gated_cycle;
  wire gated_busy;
  wire [31:0] gated_edges;
  int gclk_rises;

  // reference, in cycles of clk
  logic [31:0] model_cycle;
  logic model_en;
  logic model_te;
  logic [15:0] model_data;
  logic [15:0] model_gated_data;
  logic [31:0] model_gated_cycle;
  logic model_gated_busy;
  int model_gated_edges;
  logic [15:0] model_back_data;
  logic [31:0] model_back_cycle;
  int model_taken;
  int model_skipped;
  int model_scan_taken;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // the enable is the OR of a flop on clk and a flop on the gated clock, as the busy flags of the
  // trackers are; reset opens the gate through test_enable so that the gated flops are cleared
  assign gate_enable = en_reg | gated_busy;
  assign gate_test_enable = reset | te_reg;

  fmp_clock_gate u_clock_gate (
      .clk(clk),
      .enable(gate_enable),
      .test_enable(gate_test_enable),
      .gclk(gclk)
  );

  tb_clock_gate_domain u_domain (
      .clk(gclk),
      .reset(reset),
      .data(data_reg),
      .cycle(cycle_reg),
      .busy_next(busy_table[cycle_reg%CYCLES]),
      .data_reg(gated_data),
      .cycle_reg(gated_cycle),
      .busy_reg(gated_busy),
      .edges_reg(gated_edges)
  );

  always @(posedge clk) begin
    if (reset) begin
      cycle_reg <= 32'd0;
      en_reg <= 1'b0;
      te_reg <= 1'b0;
      data_reg <= 16'd0;
      back_data_reg <= 16'd0;
      back_cycle_reg <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 32'd1;
      en_reg <= en_table[cycle_reg%CYCLES];
      te_reg <= te_table[cycle_reg%CYCLES];
      data_reg <= data_table[cycle_reg%CYCLES];
      back_data_reg <= gated_data;
      back_cycle_reg <= gated_cycle;
    end
  end

  // every rising edge of the gated clock, glitches included
  always @(posedge gclk) begin
    if (!reset) gclk_rises++;
  end

  // the gated clock is high only while clk is high
  always @(gclk or clk) begin
    #0;
    if (gclk === 1'b1 && clk !== 1'b1) begin
      errors++;
      $error("gated clock high while clk is %b at %0t", clk, $time);
    end
  end

  // stimulus phases: enable mostly on, mostly off, toggling every cycle, random, and off with the
  // scan enable held high, as in scan shift
  task automatic fill_tables();
    for (int k = 0; k < CYCLES; k++) begin
      int phase;
      phase = (k / 250) % 5;
      case (phase)
        0: en_table[k] = ($urandom_range(99, 0) < 85);
        1: en_table[k] = ($urandom_range(99, 0) < 15);
        2: en_table[k] = k[0];
        3: en_table[k] = $urandom_range(1, 0);
        default: en_table[k] = 1'b0;
      endcase
      te_table[k]   = (phase == 4) || ($urandom_range(99, 0) < 5);
      busy_table[k] = ($urandom_range(99, 0) < 20);
      data_table[k] = 16'($urandom);
    end
  endtask

  // one rising edge of clk in the reference: a gated flop takes what the flops on clk held
  // before the edge, and a flop on clk takes what the gated flop held before it
  task automatic model_edge();
    logic open;
    logic by_scan;
    logic [31:0] previous;
    open = model_en | model_te | model_gated_busy;
    by_scan = model_te & ~model_en & ~model_gated_busy;
    previous = model_cycle;
    model_back_data = model_gated_data;
    model_back_cycle = model_gated_cycle;
    if (open) begin
      model_gated_data  = model_data;
      model_gated_cycle = previous;
      model_gated_busy  = busy_table[previous%CYCLES];
      model_gated_edges++;
      model_taken++;
      if (by_scan) model_scan_taken++;
    end else begin
      model_skipped++;
    end
    model_cycle = previous + 1;
    model_en = en_table[previous%CYCLES];
    model_te = te_table[previous%CYCLES];
    model_data = data_table[previous%CYCLES];
  endtask

  task automatic model_reset();
    model_cycle = 0;
    model_en = 1'b0;
    model_te = 1'b0;
    model_data = 16'd0;
    model_gated_data = 16'd0;
    model_gated_cycle = 0;
    model_gated_busy = 1'b0;
    model_gated_edges = 0;
    model_back_data = 16'd0;
    model_back_cycle = 0;
  endtask

  task automatic compare();
    checks++;
    if (cycle_reg !== model_cycle) begin
      errors++;
      $error("cycle count %0d, expected %0d", cycle_reg, model_cycle);
    end
    if (gated_cycle !== model_gated_cycle || gated_data !== model_gated_data) begin
      errors++;
      $error("cycle %0d: gated flop holds cycle %0d data %h, expected cycle %0d data %h",
             model_cycle, gated_cycle, gated_data, model_gated_cycle, model_gated_data);
    end
    if (gated_busy !== model_gated_busy) begin
      errors++;
      $error("cycle %0d: gated busy flag %b, expected %b", model_cycle, gated_busy,
             model_gated_busy);
    end
    if (gated_edges !== model_gated_edges || gclk_rises != model_gated_edges) begin
      errors++;
      $error("cycle %0d: %0d gated edges taken, %0d seen, expected %0d", model_cycle, gated_edges,
             gclk_rises, model_gated_edges);
    end
    if (back_cycle_reg !== model_back_cycle || back_data_reg !== model_back_data) begin
      errors++;
      $error("cycle %0d: flop on clk took cycle %0d data %h back, expected cycle %0d data %h",
             model_cycle, back_cycle_reg, back_data_reg, model_back_cycle, model_back_data);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    gclk_rises = 0;
    model_taken = 0;
    model_skipped = 0;
    model_scan_taken = 0;
    fill_tables();
    reset = 1'b1;
    repeat (4) @(negedge clk);
    reset = 1'b0;
    model_reset();
    compare();
    for (int k = 0; k < CYCLES; k++) begin
      @(negedge clk);
      model_edge();
      compare();
    end

    $display("%0d checks, %0d gated edges taken, %0d of them by the scan enable alone, %0d skipped",
             checks, model_taken, model_scan_taken, model_skipped);
    if (errors == 0 && model_taken > CYCLES / 4 && model_skipped > CYCLES / 10 && model_scan_taken > CYCLES / 10) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("clock gate crossing failed");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED (time-out)");
    $fatal(1, "watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
