`include "fmp_defs.vh"

module fmp_tb_phy_dram #(
  parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
  parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
  input wire clk,
  input wire rst_n,

  input wire m_code_valid,
  input wire [`FMP_CH_W-1:0] m_code_channel,
  input wire [`FMP_RANK_W-1:0] m_code_rank,
  input wire [`FMP_BYTE_W-1:0] m_code_byte,
  input wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
  input wire [`FMP_GROUP_W-1:0] m_code_data,

  input wire [NUM_CHANNELS-1:0] m_cmd_valid,
  input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] m_cmd_data,
  input wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
  input wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] m_cmd_wrdata,

  input wire [NUM_CHANNELS-1:0] ctrl_cmd_valid,
  input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] ctrl_cmd_data,

  output logic [NUM_CHANNELS-1:0] s_mon_valid,
  output logic [NUM_CHANNELS*`FMP_CMD_W-1:0] s_mon_data,
  output logic [NUM_CHANNELS-1:0] s_rd_valid,
  output logic [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_center,
  output logic [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_early,
  output logic [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_late
);

  always_comb begin
    s_mon_valid = '0;
    s_mon_data = '0;
    s_rd_valid = '0;
    s_rd_center = '0;
    s_rd_early = '0;
    s_rd_late = '0;
  end

endmodule
