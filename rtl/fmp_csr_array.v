module fmp_csr_array #(
    parameter COUNT = 1,
    parameter [13:0] BASE = 14'd0,
    parameter [COUNT*32-1:0] RESETS = {COUNT{32'd0}},
    parameter [31:0] MASK = 32'hffff_ffff
) (
    input wire clk,
    input wire rst_n,
    input wire capture,
    input wire [13:0] capture_addr,
    input wire write,
    input wire [31:0] wdata,
    output wire rd_hit,
    output reg [31:0] rd_data,
    output wire [COUNT*32-1:0] value
);

  localparam [13:0] LAST = BASE + COUNT[13:0] - 14'd1;

  // decode at capture
  wire hit = (capture_addr >= BASE) && (capture_addr <= LAST);
  wire [13:0] index = capture_addr - BASE;
  reg [COUNT-1:0] select_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_reg <= {COUNT{1'b0}};
    end else if (capture) begin
      select_reg <= {{(COUNT - 1) {1'b0}}, hit} << index;
    end
  end

  // storage
  reg [COUNT*32-1:0] value_reg;

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      value_reg <= RESETS & {COUNT{MASK}};
    end else begin
      for (k = 0; k < COUNT; k = k + 1) begin
        if (write && select_reg[k]) begin
          value_reg[32*k+:32] <= wdata & MASK;
        end
      end
    end
  end

  // read
  always @(*) begin
    rd_data = 32'd0;
    for (k = 0; k < COUNT; k = k + 1) begin
      rd_data = rd_data | (value_reg[32*k+:32] & {32{select_reg[k]}});
    end
  end

  assign rd_hit = |select_reg;
  assign value  = value_reg;

endmodule
