`include "fmp_defs.vh"

module fmp_train_results #(
    parameter NUM_FSP   = `FMP_DEFAULT_FSP,
    parameter NUM_LANES = 16
) (
    input wire clk,
    input wire rst_n,

    // result words of a finished program
    input wire wr_valid,
    input wire [`FMP_FSP_W-1:0] wr_fsp,
    input wire [`FMP_LANE_W-1:0] wr_lane,
    input wire [1:0] wr_word,
    input wire [`FMP_GROUP_W-1:0] wr_data,

    // indirect reads of target 4
    input wire ind_valid,
    input wire ind_write,
    input wire [`FMP_IND_TARGET_W-1:0] ind_target,
    /* verilator lint_off UNUSEDSIGNAL */
    // the csr block refuses indices past the store, so only the set point, lane and word bits are used
    input wire [`FMP_IND_INDEX_W-1:0] ind_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire ind_done,
    output wire [`FMP_IND_DATA_W-1:0] ind_rdata,
    output wire read_wanted,
    output wire busy
);

  localparam WORDS = NUM_FSP * NUM_LANES * 3;
  localparam ADDR_W = $clog2(WORDS);
  localparam REC_W = ADDR_W + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // the upper bits of the record number are zero for every legal word
  function [ADDR_W-1:0] word_address;
    input [`FMP_FSP_W-1:0] fsp;
    input [`FMP_LANE_W-1:0] lane;
    input [1:0] word;
    reg [REC_W+1:0] record;
    begin
      record = {{REC_W{1'b0}}, fsp} * NUM_LANES[REC_W+1:0] + {{(REC_W - 2) {1'b0}}, lane};
      word_address = record[ADDR_W-1:0] * 2'd3 + {{(ADDR_W - 2) {1'b0}}, word};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg read_pending_reg;
  reg read_guard_reg;

  wire read_request = ind_valid & ~ind_write & (ind_target == `FMP_IND_RESULTS);
  wire read_issue = read_request & ~wr_valid & ~read_pending_reg & ~read_guard_reg;
  wire [ADDR_W-1:0] read_addr = word_address(ind_index[7:6], ind_index[5:2], ind_index[1:0]);
  wire [ADDR_W-1:0] write_addr = word_address(wr_fsp, wr_lane, wr_word);
  wire [`FMP_GROUP_W-1:0] read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      read_guard_reg   <= 1'b0;
    end else begin
      read_pending_reg <= read_issue;
      read_guard_reg   <= read_pending_reg;
    end
  end

  fmp_ram_sp #(
      .DEPTH (WORDS),
      .WIDTH (`FMP_GROUP_W),
      .ADDR_W(ADDR_W)
  ) u_store (
      .clk(clk),
      .enable(wr_valid | read_issue),
      .write_enable(wr_valid),
      .addr(wr_valid ? write_addr : read_addr),
      .write_data(wr_data),
      .read_data(read_data)
  );

  assign ind_done = rst_n & read_pending_reg;
  assign ind_rdata = {{(`FMP_IND_DATA_W - `FMP_GROUP_W) {1'b0}}, read_data};
  assign read_wanted = read_request;
  assign busy = read_pending_reg | read_guard_reg;

endmodule
