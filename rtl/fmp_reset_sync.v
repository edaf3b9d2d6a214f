module fmp_reset_sync #(
  parameter STAGES = 2
) (
  input wire clk,
  input wire rst_in_n,
  output wire rst_out_n
);

  reg [STAGES-1:0] sync_reg;

  // asynchronous assertion, synchronous release
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_reg <= {STAGES{1'b0}};
    end else begin
      sync_reg <= {sync_reg[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = sync_reg[STAGES-1];

endmodule
