module fmp_fifo #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,

    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [ADDR_W:0] count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [ADDR_W-1:0] LAST_SLOT = LAST_INDEX[ADDR_W-1:0];
  localparam [ADDR_W:0] FULL_COUNT = DEPTH_VALUE[ADDR_W:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] count_reg;

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;

  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

  // pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_SLOT) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_SLOT) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // storage, not reset
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
