module fmp_clock_gate (
  input wire clk,
  input wire enable,
  input wire test_enable,
  output wire gclk
);

`ifdef FMP_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
    .CLK(clk),
    .ENA(enable),
    .SE(test_enable),
    .GCLK(gclk)
  );
`else
  reg enable_latch;

  // latch open while the clock is low, so the enable cannot glitch gclk
  always @(clk or enable or test_enable) begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end

  assign gclk = clk & enable_latch;
`endif

endmodule
