module fmp_csr_shadow_word #(
    parameter [31:0] RESET = 32'h0000_0000,
    parameter [31:0] MASK  = 32'hffff_ffff
) (
    input wire clk,
    input wire rst_n,
    input wire write,
    input wire [31:0] wdata,
    input wire commit,
    output wire [31:0] programmed,
    output wire [31:0] active
);

  reg [31:0] programmed_reg;
  reg [31:0] active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      programmed_reg <= RESET & MASK;
      active_reg <= RESET & MASK;
    end else begin
      if (write) begin
        programmed_reg <= wdata & MASK;
      end
      if (commit) begin
        active_reg <= programmed_reg;
      end
    end
  end

  assign programmed = programmed_reg;
  assign active = active_reg;

endmodule
