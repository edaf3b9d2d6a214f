`include "fmp_defs.vh"

module fmp_gate_top #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_FSP = `FMP_DEFAULT_FSP,
    parameter realtime OUTPUT_DELAY = 0.1
) (
    input wire clk,
    input wire rst_n,
    input wire test_enable,

    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [15:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,

    output wire dfi_phyupd_req,
    output wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type,
    input wire dfi_phyupd_ack,
    input wire dfi_ctrlupd_req,
    output wire dfi_ctrlupd_ack,
    output wire dfi_phymstr_req,
    input wire dfi_phymstr_ack,

    input wire dfi_lp_ctrl_req,
    input wire [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup,
    output wire dfi_lp_ctrl_ack,
    input wire dfi_lp_data_req,
    input wire [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup,
    output wire dfi_lp_data_ack,

    input wire dfi_init_start,
    input wire [`FMP_FREQ_W-1:0] dfi_frequency,
    output wire dfi_init_complete,

    output wire m_code_valid,
    output wire [`FMP_CH_W-1:0] m_code_channel,
    output wire [`FMP_RANK_W-1:0] m_code_rank,
    output wire [`FMP_BYTE_W-1:0] m_code_byte,
    output wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
    output wire [`FMP_GROUP_W-1:0] m_code_data,

    output wire [NUM_CHANNELS-1:0] m_cmd_valid,
    output wire [NUM_CHANNELS*`FMP_CMD_W-1:0] m_cmd_data,
    output wire [NUM_CHANNELS-1:0] m_cmd_vertical,
    output wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
    output wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] m_cmd_wrdata,

    input wire [NUM_CHANNELS-1:0] s_mon_valid,
    input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] s_mon_data,

    input wire [NUM_CHANNELS-1:0] s_rd_valid,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_early,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_late
);

  // the netlist holds one build only
  initial begin
    if (NUM_CHANNELS != `FMP_DEFAULT_CHANNELS || NUM_RANKS != `FMP_DEFAULT_RANKS || NUM_FSP != `FMP_DEFAULT_FSP)
      $fatal(1, "netlist of %0d channels, %0d ranks and %0d set points asked for %0d, %0d and %0d",
             `FMP_DEFAULT_CHANNELS, `FMP_DEFAULT_RANKS, `FMP_DEFAULT_FSP, NUM_CHANNELS, NUM_RANKS, NUM_FSP);
  end

  wire [31:0] netlist_prdata;
  wire netlist_pready;
  wire netlist_pslverr;
  wire netlist_irq;
  wire netlist_phyupd_req;
  wire [`FMP_PHYUPD_TYPE_W-1:0] netlist_phyupd_type;
  wire netlist_ctrlupd_ack;
  wire netlist_phymstr_req;
  wire netlist_lp_ctrl_ack;
  wire netlist_lp_data_ack;
  wire netlist_init_complete;
  wire netlist_code_valid;
  wire [`FMP_CH_W-1:0] netlist_code_channel;
  wire [`FMP_RANK_W-1:0] netlist_code_rank;
  wire [`FMP_BYTE_W-1:0] netlist_code_byte;
  wire [`FMP_GROUP_SEL_W-1:0] netlist_code_group;
  wire [`FMP_GROUP_W-1:0] netlist_code_data;
  wire [NUM_CHANNELS-1:0] netlist_cmd_valid;
  wire [NUM_CHANNELS*`FMP_CMD_W-1:0] netlist_cmd_data;
  wire [NUM_CHANNELS-1:0] netlist_cmd_vertical;
  wire [NUM_CHANNELS-1:0] netlist_cmd_wrdata_valid;
  wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] netlist_cmd_wrdata;

  fmp_top u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .test_enable(test_enable),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(netlist_prdata),
      .s_apb_pready(netlist_pready),
      .s_apb_pslverr(netlist_pslverr),
      .irq(netlist_irq),
      .dfi_phyupd_req(netlist_phyupd_req),
      .dfi_phyupd_type(netlist_phyupd_type),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(netlist_ctrlupd_ack),
      .dfi_phymstr_req(netlist_phymstr_req),
      .dfi_phymstr_ack(dfi_phymstr_ack),
      .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
      .dfi_lp_ctrl_wakeup(dfi_lp_ctrl_wakeup),
      .dfi_lp_ctrl_ack(netlist_lp_ctrl_ack),
      .dfi_lp_data_req(dfi_lp_data_req),
      .dfi_lp_data_wakeup(dfi_lp_data_wakeup),
      .dfi_lp_data_ack(netlist_lp_data_ack),
      .dfi_init_start(dfi_init_start),
      .dfi_frequency(dfi_frequency),
      .dfi_init_complete(netlist_init_complete),
      .m_code_valid(netlist_code_valid),
      .m_code_channel(netlist_code_channel),
      .m_code_rank(netlist_code_rank),
      .m_code_byte(netlist_code_byte),
      .m_code_group(netlist_code_group),
      .m_code_data(netlist_code_data),
      .m_cmd_valid(netlist_cmd_valid),
      .m_cmd_data(netlist_cmd_data),
      .m_cmd_vertical(netlist_cmd_vertical),
      .m_cmd_wrdata_valid(netlist_cmd_wrdata_valid),
      .m_cmd_wrdata(netlist_cmd_wrdata),
      .s_mon_valid(s_mon_valid),
      .s_mon_data(s_mon_data),
      .s_rd_valid(s_rd_valid),
      .s_rd_center(s_rd_center),
      .s_rd_early(s_rd_early),
      .s_rd_late(s_rd_late)
  );

  // The netlist's registers are cell primitives that change in the time step of the clock edge,
  // while RTL registers change only after every process woken by that edge has run. The outputs
  // therefore reach the testbench OUTPUT_DELAY after they settle, so that a test process which
  // reads an output just after an edge sees the same value as in the RTL run.
  assign #(OUTPUT_DELAY) s_apb_prdata = netlist_prdata;
  assign #(OUTPUT_DELAY) s_apb_pready = netlist_pready;
  assign #(OUTPUT_DELAY) s_apb_pslverr = netlist_pslverr;
  assign #(OUTPUT_DELAY) irq = netlist_irq;
  assign #(OUTPUT_DELAY) dfi_phyupd_req = netlist_phyupd_req;
  assign #(OUTPUT_DELAY) dfi_phyupd_type = netlist_phyupd_type;
  assign #(OUTPUT_DELAY) dfi_ctrlupd_ack = netlist_ctrlupd_ack;
  assign #(OUTPUT_DELAY) dfi_phymstr_req = netlist_phymstr_req;
  assign #(OUTPUT_DELAY) dfi_lp_ctrl_ack = netlist_lp_ctrl_ack;
  assign #(OUTPUT_DELAY) dfi_lp_data_ack = netlist_lp_data_ack;
  assign #(OUTPUT_DELAY) dfi_init_complete = netlist_init_complete;
  assign #(OUTPUT_DELAY) m_code_valid = netlist_code_valid;
  assign #(OUTPUT_DELAY) m_code_channel = netlist_code_channel;
  assign #(OUTPUT_DELAY) m_code_rank = netlist_code_rank;
  assign #(OUTPUT_DELAY) m_code_byte = netlist_code_byte;
  assign #(OUTPUT_DELAY) m_code_group = netlist_code_group;
  assign #(OUTPUT_DELAY) m_code_data = netlist_code_data;
  assign #(OUTPUT_DELAY) m_cmd_valid = netlist_cmd_valid;
  assign #(OUTPUT_DELAY) m_cmd_data = netlist_cmd_data;
  assign #(OUTPUT_DELAY) m_cmd_vertical = netlist_cmd_vertical;
  assign #(OUTPUT_DELAY) m_cmd_wrdata_valid = netlist_cmd_wrdata_valid;
  assign #(OUTPUT_DELAY) m_cmd_wrdata = netlist_cmd_wrdata;

endmodule
