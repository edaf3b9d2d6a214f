`include "fmp_defs.vh"

module tb_gate_reset;

  localparam int NC = `FMP_DEFAULT_CHANNELS;
  localparam int IDLE_CYCLES = 500;
  localparam int REPORT_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;
  wire dfi_phyupd_req;
  wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type;
  wire dfi_ctrlupd_ack;
  wire dfi_phymstr_req;
  wire dfi_lp_ctrl_ack;
  wire dfi_lp_data_ack;
  wire dfi_init_complete;
  wire m_code_valid;
  wire [`FMP_CH_W-1:0] m_code_channel;
  wire [`FMP_RANK_W-1:0] m_code_rank;
  wire [`FMP_BYTE_W-1:0] m_code_byte;
  wire [`FMP_GROUP_SEL_W-1:0] m_code_group;
  wire [`FMP_GROUP_W-1:0] m_code_data;
  wire [NC-1:0] m_cmd_valid;
  wire [NC*`FMP_CMD_W-1:0] m_cmd_data;
  wire [NC-1:0] m_cmd_vertical;
  wire [NC-1:0] m_cmd_wrdata_valid;
  wire [NC*`FMP_WRDATA_W-1:0] m_cmd_wrdata;

  fmp_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_enable(1'b0),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(16'd0),
      .s_apb_pwdata(32'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_type(dfi_phyupd_type),
      .dfi_phyupd_ack(1'b0),
      .dfi_ctrlupd_req(1'b0),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
      .dfi_phymstr_req(dfi_phymstr_req),
      .dfi_phymstr_ack(1'b0),
      .dfi_lp_ctrl_req(1'b0),
      .dfi_lp_ctrl_wakeup({`FMP_WAKEUP_W{1'b0}}),
      .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
      .dfi_lp_data_req(1'b0),
      .dfi_lp_data_wakeup({`FMP_WAKEUP_W{1'b0}}),
      .dfi_lp_data_ack(dfi_lp_data_ack),
      .dfi_init_start(1'b0),
      .dfi_frequency({`FMP_FREQ_W{1'b0}}),
      .dfi_init_complete(dfi_init_complete),
      .m_code_valid(m_code_valid),
      .m_code_channel(m_code_channel),
      .m_code_rank(m_code_rank),
      .m_code_byte(m_code_byte),
      .m_code_group(m_code_group),
      .m_code_data(m_code_data),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_data(m_cmd_data),
      .m_cmd_vertical(m_cmd_vertical),
      .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
      .m_cmd_wrdata(m_cmd_wrdata),
      .s_mon_valid({NC{1'b0}}),
      .s_mon_data({NC * `FMP_CMD_W{1'b0}}),
      .s_rd_valid({NC{1'b0}}),
      .s_rd_center({NC * `FMP_RD_W{1'b0}}),
      .s_rd_early({NC * `FMP_RD_W{1'b0}}),
      .s_rd_late({NC * `FMP_RD_W{1'b0}})
  );

  // outputs are sampled at the falling edge, where the zero-delay netlist has settled
  always #5 clk = ~clk;

  int reset_cycles = 8;
  // the synchronizer takes two edges to assert the internal reset, so outputs are checked from the
  // third cycle
  localparam int UNSPECIFIED_CYCLES = 2;
  int errors = 0;
  int cycle = 0;
  string phase = "start";

  task automatic report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR cycle %0d (%s): %s", cycle, phase, what);
  endtask

  function automatic string bits(logic [1023:0] value, int width);
    string text = "";
    for (int i = width - 1; i >= 0; i--) text = {text, $sformatf("%b", value[i])};
    return text;
  endfunction

  task automatic expect_known(string name, logic [1023:0] value, int width);
    for (int i = 0; i < width; i++)
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        report($sformatf("%s is %s, not known", name, bits(value, width)));
        return;
      end
  endtask

  task automatic expect_low(string name, logic [1023:0] value, int width);
    for (int i = 0; i < width; i++)
      if (value[i] !== 1'b0) begin
        report($sformatf("%s is %s, not low", name, bits(value, width)));
        return;
      end
  endtask

  // every control output, known in every cycle
  task automatic check_controls();
    expect_known("s_apb_pready", s_apb_pready, 1);
    expect_known("s_apb_pslverr", s_apb_pslverr, 1);
    expect_known("irq", irq, 1);
    expect_known("dfi_phyupd_req", dfi_phyupd_req, 1);
    expect_known("dfi_phyupd_type", dfi_phyupd_type, `FMP_PHYUPD_TYPE_W);
    expect_known("dfi_ctrlupd_ack", dfi_ctrlupd_ack, 1);
    expect_known("dfi_phymstr_req", dfi_phymstr_req, 1);
    expect_known("dfi_lp_ctrl_ack", dfi_lp_ctrl_ack, 1);
    expect_known("dfi_lp_data_ack", dfi_lp_data_ack, 1);
    expect_known("dfi_init_complete", dfi_init_complete, 1);
    expect_known("m_code_valid", m_code_valid, 1);
    for (int c = 0; c < NC; c++) begin
      expect_known($sformatf("m_cmd_valid[%0d]", c), m_cmd_valid[c], 1);
      expect_known($sformatf("m_cmd_vertical[%0d]", c), m_cmd_vertical[c], 1);
      expect_known($sformatf("m_cmd_wrdata_valid[%0d]", c), m_cmd_wrdata_valid[c], 1);
    end
  endtask

  // data outputs, known while their valid is high, and the values the port table gives otherwise
  task automatic check_data();
    if (s_apb_pready === 1'b1) expect_known("s_apb_prdata", s_apb_prdata, 32);
    else expect_low("s_apb_prdata with s_apb_pready low", s_apb_prdata, 32);
    if (dfi_phyupd_req !== 1'b1) expect_low("dfi_phyupd_type with dfi_phyupd_req low", dfi_phyupd_type,
                                            `FMP_PHYUPD_TYPE_W);
    if (m_code_valid === 1'b1) begin
      expect_known("m_code_channel", m_code_channel, `FMP_CH_W);
      expect_known("m_code_rank", m_code_rank, `FMP_RANK_W);
      expect_known("m_code_byte", m_code_byte, `FMP_BYTE_W);
      expect_known("m_code_group", m_code_group, `FMP_GROUP_SEL_W);
      expect_known("m_code_data", m_code_data, `FMP_GROUP_W);
    end
    for (int c = 0; c < NC; c++) begin
      if (m_cmd_valid[c] === 1'b1)
        expect_known($sformatf("m_cmd_data[%0d]", c), m_cmd_data[c*`FMP_CMD_W+:`FMP_CMD_W], `FMP_CMD_W);
      if (m_cmd_wrdata_valid[c] === 1'b1)
        expect_known($sformatf("m_cmd_wrdata[%0d]", c), m_cmd_wrdata[c*`FMP_WRDATA_W+:`FMP_WRDATA_W],
                     `FMP_WRDATA_W);
    end
  endtask

  // low while the internal reset is asserted
  task automatic check_reset_values();
    expect_low("s_apb_pready", s_apb_pready, 1);
    expect_low("dfi_phyupd_req", dfi_phyupd_req, 1);
    expect_low("dfi_phyupd_type", dfi_phyupd_type, `FMP_PHYUPD_TYPE_W);
    expect_low("dfi_ctrlupd_ack", dfi_ctrlupd_ack, 1);
    expect_low("dfi_phymstr_req", dfi_phymstr_req, 1);
    expect_low("dfi_lp_ctrl_ack", dfi_lp_ctrl_ack, 1);
    expect_low("dfi_lp_data_ack", dfi_lp_data_ack, 1);
    expect_low("dfi_init_complete", dfi_init_complete, 1);
    expect_low("m_code_valid", m_code_valid, 1);
    expect_low("m_cmd_valid", m_cmd_valid, NC);
    expect_low("m_cmd_vertical", m_cmd_vertical, NC);
    expect_low("m_cmd_wrdata_valid", m_cmd_wrdata_valid, NC);
  endtask

  // outputs that are unknown before the first edge, which shows that the run starts from X
  function automatic int unknown_outputs();
    int count = 0;
    logic [15:0] controls;
    controls = {s_apb_pready, s_apb_pslverr, irq, dfi_phyupd_req, dfi_ctrlupd_ack, dfi_phymstr_req,
                dfi_lp_ctrl_ack, dfi_lp_data_ack, dfi_init_complete, m_code_valid, m_cmd_valid[0],
                m_cmd_wrdata_valid[0], 4'd0};
    for (int i = 0; i < 16; i++) if (controls[i] !== 1'b0 && controls[i] !== 1'b1) count++;
    return count;
  endfunction

  initial begin
    int unknown;
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    if (reset_cycles < 1) begin
      $display("TEST FAILED gate_reset: +RESET_CYCLES=%0d, at least one cycle is needed", reset_cycles);
      $error("no reset cycle");
      $finish;
    end

    // before the first edge
    #1;
    unknown = unknown_outputs();
    $display("%0d of 12 control outputs unknown before the first clock edge", unknown);
    if (unknown == 0) begin
      $display("TEST FAILED gate_reset: no output starts unknown, so the run did not start from X");
      $error("the run did not start from X");
      $finish;
    end

    // reset seen at the first edge, held for the rest of the reset time
    phase = "reset";
    for (cycle = 1; cycle <= reset_cycles; cycle++) begin
      @(negedge clk);
      if (cycle > UNSPECIFIED_CYCLES) begin
        check_controls();
        check_data();
        check_reset_values();
      end
    end
    rst_n = 1'b1;

    // idle after the release; the internal reset ends within three of these cycles
    phase = "idle";
    for (cycle = reset_cycles + 1; cycle <= reset_cycles + IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > UNSPECIFIED_CYCLES) begin
        check_controls();
        check_data();
      end
    end

    if (errors > REPORT_LIMIT) $display("%0d more errors not shown", errors - REPORT_LIMIT);
    $display("%0d cycles of reset and %0d idle cycles checked, %0d errors", reset_cycles, IDLE_CYCLES, errors);
    if (errors > 0) begin
      $display("TEST FAILED gate_reset: %0d errors", errors);
      $error("outputs unknown or not at their reset values");
    end else begin
      $display("TEST PASSED gate_reset");
    end
    $finish;
  end

endmodule
