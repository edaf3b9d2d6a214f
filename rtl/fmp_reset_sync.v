module fmp_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-1:0] sync_reg;

  // both edges of the port pass the whole chain, so the internal reset falls and rises at a clock
  // edge and only the first stage samples the asynchronous input
  always @(posedge clk) begin
    sync_reg <= {sync_reg[STAGES-2:0], rst_in_n};
  end

  assign rst_out_n = sync_reg[STAGES-1];

endmodule
