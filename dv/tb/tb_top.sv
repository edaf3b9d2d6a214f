`include "fmp_defs.vh"
`include "fmp_regs.vh"

module tb_top;

  import fmp_ref_model_pkg::*;
  import fmp_tb_bus_pkg::*;

  localparam int NC = `FMP_DEFAULT_CHANNELS;
  localparam int NR = `FMP_DEFAULT_RANKS;
  localparam int NF = `FMP_DEFAULT_FSP;
  localparam int NL = NC * NR * `FMP_BYTES_PER_CH;
  localparam int APB_TIMEOUT = 4096;

  logic clk;
  // starts high, so that the power-up reset is a falling edge also in a simulator without X
  logic rst_n = 1'b1;
  longint cyc;
  // scan mode of the clock gates, low unless a test drives it
  logic scan_test_enable = 1'b0;
  // the port checker's reset after a one-edge pulse of rst_n (see tb_reset_pulse)
  bit reset_pulse_hold = 1'b0;

  // apb
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  // dfi
  wire dfi_phyupd_req;
  wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type;
  wire dfi_phyupd_ack;
  wire dfi_ctrlupd_req;
  wire dfi_ctrlupd_ack;
  wire dfi_phymstr_req;
  wire dfi_phymstr_ack;
  wire dfi_lp_ctrl_req;
  wire [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup;
  wire dfi_lp_ctrl_ack;
  wire dfi_lp_data_req;
  wire [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup;
  wire dfi_lp_data_ack;
  wire dfi_init_start;
  wire [`FMP_FREQ_W-1:0] dfi_frequency;
  wire dfi_init_complete;

  // phy side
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
  wire [NC-1:0] ctrl_cmd_valid;
  wire [NC*`FMP_CMD_W-1:0] ctrl_cmd_data;
  wire [NC-1:0] s_mon_valid;
  wire [NC*`FMP_CMD_W-1:0] s_mon_data;
  wire [NC-1:0] s_rd_valid;
  wire [NC*`FMP_RD_W-1:0] s_rd_center;
  wire [NC*`FMP_RD_W-1:0] s_rd_early;
  wire [NC*`FMP_RD_W-1:0] s_rd_late;

`ifdef FMP_GATE_LEVEL
  fmp_gate_top #(
`else
  fmp_top #(
`endif
    .NUM_CHANNELS(NC),
    .NUM_RANKS(NR),
    .NUM_FSP(NF)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .test_enable(scan_test_enable),
    .s_apb_psel(apb_psel),
    .s_apb_penable(apb_penable),
    .s_apb_pwrite(apb_pwrite),
    .s_apb_paddr(apb_paddr),
    .s_apb_pwdata(apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_type(dfi_phyupd_type),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack),
    .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
    .dfi_lp_ctrl_wakeup(dfi_lp_ctrl_wakeup),
    .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
    .dfi_lp_data_req(dfi_lp_data_req),
    .dfi_lp_data_wakeup(dfi_lp_data_wakeup),
    .dfi_lp_data_ack(dfi_lp_data_ack),
    .dfi_init_start(dfi_init_start),
    .dfi_frequency(dfi_frequency),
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
    .s_mon_valid(s_mon_valid),
    .s_mon_data(s_mon_data),
    .s_rd_valid(s_rd_valid),
    .s_rd_center(s_rd_center),
    .s_rd_early(s_rd_early),
    .s_rd_late(s_rd_late)
  );

  fmp_tb_dfi_ctrl #(
    .NUM_CHANNELS(NC)
  ) ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_type(dfi_phyupd_type),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack),
    .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
    .dfi_lp_ctrl_wakeup(dfi_lp_ctrl_wakeup),
    .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
    .dfi_lp_data_req(dfi_lp_data_req),
    .dfi_lp_data_wakeup(dfi_lp_data_wakeup),
    .dfi_lp_data_ack(dfi_lp_data_ack),
    .dfi_init_start(dfi_init_start),
    .dfi_frequency(dfi_frequency),
    .dfi_init_complete(dfi_init_complete),
    .ctrl_cmd_valid(ctrl_cmd_valid),
    .ctrl_cmd_data(ctrl_cmd_data)
  );

  fmp_tb_phy_dram #(
    .NUM_CHANNELS(NC),
    .NUM_RANKS(NR)
  ) phy (
    .clk(clk),
    .rst_n(rst_n),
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
    .ctrl_cmd_valid(ctrl_cmd_valid),
    .ctrl_cmd_data(ctrl_cmd_data),
    .s_mon_valid(s_mon_valid),
    .s_mon_data(s_mon_data),
    .s_rd_valid(s_rd_valid),
    .s_rd_center(s_rd_center),
    .s_rd_early(s_rd_early),
    .s_rd_late(s_rd_late)
  );

  logic [31:0] oldest_age;

  fmp_tb_invariants #(
    .NUM_CHANNELS(NC)
  ) inv (
    .clk(clk),
    .rst_n(rst_n && !reset_pulse_hold),
    .s_apb_psel(apb_psel),
    .s_apb_penable(apb_penable),
    .s_apb_pwrite(apb_pwrite),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_apb_prdata(s_apb_prdata),
    .irq(irq),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_type(dfi_phyupd_type),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack),
    .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
    .dfi_lp_ctrl_wakeup(dfi_lp_ctrl_wakeup),
    .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
    .dfi_lp_data_req(dfi_lp_data_req),
    .dfi_lp_data_wakeup(dfi_lp_data_wakeup),
    .dfi_lp_data_ack(dfi_lp_data_ack),
    .dfi_init_start(dfi_init_start),
    .dfi_init_complete(dfi_init_complete),
    .m_code_valid(m_code_valid),
    .m_code_channel(m_code_channel),
    .m_code_rank(m_code_rank),
    .m_code_byte(m_code_byte),
    .m_code_group(m_code_group),
    .m_code_data(m_code_data),
    .m_cmd_valid(m_cmd_valid),
    .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
    .oldest_age(oldest_age)
  );

  logic [7:0] vref_hold_exit;
  logic [9:0] ca_cover_events = '0;

  fmp_tb_cover cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_ctrlupd_req(dfi_ctrlupd_req),
    .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack),
    .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
    .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
    .dfi_lp_data_req(dfi_lp_data_req),
    .dfi_lp_data_ack(dfi_lp_data_ack),
    .dfi_init_start(dfi_init_start),
    .m_code_valid(m_code_valid),
    .vref_hold_exit(vref_hold_exit),
    .ca_events(ca_cover_events)
  );

  // clock, cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // read VREF tracking follows the read-center enable of every CTRL value the tests write, once a test
  // has loaded its firmware
  bit vref_tracking = 1'b0;

  // VREF_TRACK: two vertical captures per rank, spaced and sized like RDC_READ
  localparam int VREF_ENTRY = 28;
  localparam int VREF_SLOT_LENGTH = 40;
  localparam int VREF_START = 64;
  localparam int VREF_MARGIN = 2;
  localparam int VREF_HIGH_MARK_SMALL = 33;
  localparam int VREF_QUIET_SMALL = 8;

  // test state
  string test_name = "";
  bit test_done = 1'b0;
  int watchdog_limit = 200000;
  bit watchdog_from_plusarg = 1'b0;
  longint watchdog_start = 0;
  fmp_ref_model upd_ref;

  `include "fmp_ref_ca.sv"
  fmp_ref_ca ca_ref;

  // programmed limits, as the tests wrote them
  int cfg_phyupd_resp = `FMP_T_PHYUPD_RESP_CYCLES_RESET;
  int cfg_type_window[4] = '{`FMP_T_PHYUPD_TYPE_CYCLES_RESET_0, `FMP_T_PHYUPD_TYPE_CYCLES_RESET_1,
                             `FMP_T_PHYUPD_TYPE_CYCLES_RESET_2, `FMP_T_PHYUPD_TYPE_CYCLES_RESET_3};
  int cfg_code_type = `FMP_PHYUPD_SEL_CODE_TYPE_RESET;
  int cfg_meas_type = `FMP_PHYUPD_SEL_MEAS_TYPE_RESET;
  int cfg_phymstr_resp = `FMP_T_PHYMSTR_RESP_CYCLES_RESET;
  int cfg_phymstr_window = `FMP_T_PHYMSTR_WINDOW_CYCLES_RESET;
  int cfg_age_max = `FMP_AGE_MAX_CYCLES_RESET;
  int cfg_age_hard = `FMP_AGE_HARD_CYCLES_RESET;
  // the larger of the two copies that may be active until the commit point
  int age_hard_high = `FMP_AGE_HARD_CYCLES_RESET;
  int prog_age_hard;
  int cfg_ctrlupd_max = `FMP_T_CTRLUPD_MAX_RESET;
  int cfg_retry_gap = `FMP_T_RETRY_GAP_CYCLES_RESET;
  int prog_retry_gap;
  int cfg_lp_drain = `FMP_T_LP_DRAIN_RESET;
  int prog_lp_drain;
  int prog_phyupd_resp;
  int prog_type_window[4];
  int prog_phymstr_resp;
  int prog_phymstr_window;
  int prog_age_max;
  int prog_ctrlupd_max;
  int prog_code_type;
  int prog_meas_type;

  task automatic test_fail(string msg);
    if (test_done) return;
    $display("TEST FAILED %s: %s", test_name, msg);
    $error("TEST FAILED %s: %s", test_name, msg);
    test_done = 1'b1;
    $finish;
  endtask

  task automatic test_pass();
    if (test_done) return;
    if (upd_ref.errors > 0) test_fail(upd_ref.first_error);
    $display("scoreboard: %0d beats, %0d lanes applied, %0d windows, %0d with beats, largest batch %0d lanes",
             upd_ref.beats, upd_ref.lanes_applied, upd_ref.windows, upd_ref.windows_with_beats,
             upd_ref.max_lanes_per_window);
    $display("controller: phyupd %0d requests %0d acknowledged %0d withdrawn, phymstr %0d %0d %0d, ctrlupd %0d",
             ctrl.phyupd_requests, ctrl.phyupd_acks, ctrl.phyupd_withdrawn, ctrl.phymstr_requests, ctrl.phymstr_acks,
             ctrl.phymstr_withdrawn, ctrl.ctrlupd_requests);
    test_done = 1'b1;
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // a test sets its own budget unless the command line gave one
  task automatic set_watchdog(int cycles);
    if (!watchdog_from_plusarg) watchdog_limit = cycles;
    watchdog_start = cyc;
  endtask

  always @(posedge clk) begin
    if (!test_done && cyc - watchdog_start > watchdog_limit)
      test_fail($sformatf("watchdog expired after %0d cycles", watchdog_limit));
  end

  // apb3 master; every task starts and ends just after a rising edge. The bus is driven one time
  // unit after the edge with blocking assignments, because Verilator can reorder two nonblocking
  // assignments to one signal made in one time step from different task calls.
  bit apb_aborted;
  longint apb_done_cycle;
  longint apb_access_cycle;
  bit reset_active = 1'b1;
  bit apb_active = 1'b0;

  task automatic bus_access(input bit write, input [15:0] addr, input [31:0] wdata, output [31:0] rdata,
                            output bit err);
    int waits;
    apb_aborted = 1'b0;
    if (reset_active) begin
      apb_aborted = 1'b1;
      err = 1'b0;
      rdata = '0;
      return;
    end
    apb_active = 1'b1;
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    @(posedge clk);
    apb_access_cycle = cyc;
    waits = 0;
    while (!s_apb_pready && rst_n) begin
      waits++;
      if (waits > APB_TIMEOUT) test_fail($sformatf("APB access to 0x%04h not answered", addr));
      @(posedge clk);
    end
    if (!rst_n) apb_aborted = 1'b1;
    rdata = s_apb_prdata;
    err = s_apb_pslverr;
    apb_done_cycle = cyc;
    apb_active = 1'b0;
    fork
      begin
        #1;
        if (!apb_active) begin
          apb_psel = 1'b0;
          apb_penable = 1'b0;
        end
      end
    join_none
  endtask

  // several test processes share the bus, and a code access is five transfers on shared registers
  bit apb_lock = 1'b0;

  task automatic apb_take();
    while (apb_lock) @(posedge clk);
    apb_lock = 1'b1;
  endtask

  task automatic apb_give();
    apb_lock = 1'b0;
  endtask

  task automatic apb_write_unlocked(input [15:0] addr, input [31:0] data);
    logic [31:0] rdata;
    bit err;
    bus_access(1'b1, addr, data, rdata, err);
    if (apb_aborted) return;
    if (err) test_fail($sformatf("PSLVERR on write of 0x%08h to 0x%04h", data, addr));
    note_write(addr, data);
  endtask

  task automatic apb_read_unlocked(input [15:0] addr, output [31:0] data);
    bit err;
    bus_access(1'b0, addr, '0, data, err);
    if (apb_aborted) return;
    if (err) test_fail($sformatf("PSLVERR on read of 0x%04h", addr));
  endtask

  task automatic bus_write(input [15:0] addr, input [31:0] data);
    apb_take();
    apb_write_unlocked(addr, data);
    apb_give();
  endtask

  task automatic bus_read(input [15:0] addr, output [31:0] data);
    apb_take();
    apb_read_unlocked(addr, data);
    apb_give();
  endtask

  task automatic bus_write_expect_error(input [15:0] addr, input [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_take();
    bus_access(1'b1, addr, data, rdata, err);
    apb_give();
    if (apb_aborted) return;
    if (!err) test_fail($sformatf("no PSLVERR on write of 0x%08h to 0x%04h", data, addr));
  endtask

  // limits follow the programmed values; until the commit point either copy can be active
  function automatic int larger(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic void note_write(logic [15:0] addr, logic [31:0] data);
    if (addr == `FMP_REG_T_PHYUPD_RESP) prog_phyupd_resp = data[15:0];
    if (addr >= `FMP_REG_T_PHYUPD_TYPE && addr < `FMP_REG_T_PHYUPD_TYPE + 16)
      prog_type_window[(addr - `FMP_REG_T_PHYUPD_TYPE) / 4] = data[15:0];
    if (addr == `FMP_REG_T_PHYMSTR_RESP) prog_phymstr_resp = data[15:0];
    if (addr == `FMP_REG_T_PHYMSTR_WINDOW) prog_phymstr_window = data[15:0];
    if (addr == `FMP_REG_AGE_MAX) prog_age_max = data[12:0];
    if (addr == `FMP_REG_AGE_HARD) prog_age_hard = data[12:0];
    if (addr == `FMP_REG_T_RETRY_GAP) prog_retry_gap = data[15:0];
    if (addr == `FMP_REG_T_CTRLUPD) prog_ctrlupd_max = data[31:16];
    if (addr == `FMP_REG_T_LP) prog_lp_drain = data[31:16];
    if (addr == `FMP_REG_TRAIN_CTRL && data[`FMP_TRAIN_CTRL_START_LSB]) inv.train_started = 1'b1;
    if (addr == `FMP_REG_PHYUPD_SEL) begin
      prog_code_type = data[1:0];
      prog_meas_type = data[5:4];
    end
    if (addr == `FMP_REG_COMMIT && data[0]) begin
      inv.phyupd_resp = larger(cfg_phyupd_resp, prog_phyupd_resp);
      for (int t = 0; t < 4; t++) inv.type_window[t] = larger(cfg_type_window[t], prog_type_window[t]);
      inv.phymstr_resp = larger(cfg_phymstr_resp, prog_phymstr_resp);
      inv.phymstr_window = larger(cfg_phymstr_window, prog_phymstr_window);
      inv.age_max = larger(cfg_age_max, prog_age_max);
      inv.age_hard = cfg_age_hard < prog_age_hard ? cfg_age_hard : prog_age_hard;
      age_hard_high = larger(cfg_age_hard, prog_age_hard);
      cfg_age_hard = prog_age_hard;
      inv.retry_gap = cfg_retry_gap < prog_retry_gap ? cfg_retry_gap : prog_retry_gap;
      cfg_retry_gap = prog_retry_gap;
      cfg_phyupd_resp = prog_phyupd_resp;
      cfg_type_window = prog_type_window;
      cfg_phymstr_resp = prog_phymstr_resp;
      cfg_phymstr_window = prog_phymstr_window;
      cfg_age_max = prog_age_max;
      cfg_ctrlupd_max = prog_ctrlupd_max;
      cfg_lp_drain = prog_lp_drain;
      cfg_code_type = prog_code_type;
      cfg_meas_type = prog_meas_type;
      inv.meas_type = cfg_meas_type;
    end
  endfunction

  // after the commit point the exact programmed limits apply
  task automatic limits_settled();
    inv.phyupd_resp = cfg_phyupd_resp;
    inv.type_window = cfg_type_window;
    inv.phymstr_resp = cfg_phymstr_resp;
    inv.phymstr_window = cfg_phymstr_window;
    inv.age_max = cfg_age_max;
    inv.age_hard = cfg_age_hard;
    age_hard_high = cfg_age_hard;
    inv.retry_gap = cfg_retry_gap;
    inv.meas_type = cfg_meas_type;
  endtask

  function automatic void limits_reset();
    cfg_phyupd_resp = `FMP_T_PHYUPD_RESP_CYCLES_RESET;
    cfg_type_window = '{`FMP_T_PHYUPD_TYPE_CYCLES_RESET_0, `FMP_T_PHYUPD_TYPE_CYCLES_RESET_1,
                        `FMP_T_PHYUPD_TYPE_CYCLES_RESET_2, `FMP_T_PHYUPD_TYPE_CYCLES_RESET_3};
    cfg_code_type = `FMP_PHYUPD_SEL_CODE_TYPE_RESET;
    cfg_meas_type = `FMP_PHYUPD_SEL_MEAS_TYPE_RESET;
    cfg_phymstr_resp = `FMP_T_PHYMSTR_RESP_CYCLES_RESET;
    cfg_phymstr_window = `FMP_T_PHYMSTR_WINDOW_CYCLES_RESET;
    cfg_age_max = `FMP_AGE_MAX_CYCLES_RESET;
    cfg_age_hard = `FMP_AGE_HARD_CYCLES_RESET;
    prog_age_hard = cfg_age_hard;
    cfg_ctrlupd_max = `FMP_T_CTRLUPD_MAX_RESET;
    cfg_retry_gap = `FMP_T_RETRY_GAP_CYCLES_RESET;
    prog_retry_gap = cfg_retry_gap;
    prog_phyupd_resp = cfg_phyupd_resp;
    prog_type_window = cfg_type_window;
    prog_phymstr_resp = cfg_phymstr_resp;
    prog_phymstr_window = cfg_phymstr_window;
    prog_age_max = cfg_age_max;
    cfg_lp_drain = `FMP_T_LP_DRAIN_RESET;
    prog_lp_drain = cfg_lp_drain;
    prog_ctrlupd_max = cfg_ctrlupd_max;
    prog_code_type = cfg_code_type;
    prog_meas_type = cfg_meas_type;
  endfunction

  // indirect code access, index {fsp, lane, group}
  function automatic logic [31:0] code_index(logic [1:0] fsp, logic [3:0] lane, logic [1:0] group, bit active);
    logic [31:0] value;
    value = '0;
    value[`FMP_IND_ADDR_INDEX_LSB +: `FMP_IND_ADDR_INDEX_W] = {4'd0, fsp, lane, group};
    value[`FMP_IND_ADDR_TARGET_LSB +: `FMP_IND_ADDR_TARGET_W] = active ? `FMP_IND_CODE_ACTIVE :
                                                                         `FMP_IND_CODE_PENDING;
    return value;
  endfunction

  task automatic bus_code_write(input [1:0] fsp, input [3:0] lane, input [1:0] group, input [71:0] data);
    apb_take();
    apb_write_unlocked(`FMP_REG_IND_ADDR, code_index(fsp, lane, group, 1'b0));
    apb_write_unlocked(`FMP_REG_IND_DATA, data[31:0]);
    apb_write_unlocked(`FMP_REG_IND_DATA + 4, data[63:32]);
    apb_write_unlocked(`FMP_REG_IND_DATA + 8, {24'd0, data[71:64]});
    apb_write_unlocked(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
    if (!apb_aborted) begin
      upd_ref.code_write(fsp, lane, group, data, apb_done_cycle);
      osc_code_written(lane, group);
    end
    apb_give();
  endtask

  task automatic bus_code_read(input [1:0] fsp, input [3:0] lane, input [1:0] group, input bit active,
                               output [71:0] data);
    logic [31:0] word;
    apb_take();
    apb_write_unlocked(`FMP_REG_IND_ADDR, code_index(fsp, lane, group, active));
    apb_write_unlocked(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK);
    apb_read_unlocked(`FMP_REG_IND_DATA, word);
    data[31:0] = word;
    apb_read_unlocked(`FMP_REG_IND_DATA + 4, word);
    data[63:32] = word;
    apb_read_unlocked(`FMP_REG_IND_DATA + 8, word);
    data[71:64] = word[7:0];
    apb_give();
  endtask

  // Each transfer runs in a process of its own that the bus driver starts, and a caller only queues
  // its request and waits for the answer. Verilator inlines every task call, and the transfers
  // written out at several thousand call sites made its build take tens of minutes.
  fmp_tb_bus bus = new;

  task automatic bus_serve(bus_request_t request);
    logic [71:0] data;
    logic [31:0] word;
    bit err;
    data = '0;
    err = 1'b0;
    case (request.op)
      BUS_WRITE: bus_write(request.addr, request.data[31:0]);
      BUS_READ: begin
        bus_read(request.addr, word);
        data[31:0] = word;
      end
      BUS_WRITE_ERROR: bus_write_expect_error(request.addr, request.data[31:0]);
      BUS_ACCESS: begin
        bus_access(request.write, request.addr, request.data[31:0], word, err);
        data[31:0] = word;
      end
      BUS_CODE_WRITE: bus_code_write(request.addr[8:7], request.addr[6:3], request.addr[2:1], request.data);
      default: bus_code_read(request.addr[8:7], request.addr[6:3], request.addr[2:1], request.addr[0], data);
    endcase
    bus.reply(request.ticket, {err, data});
  endtask

  initial begin : bus_driver
    bus_request_t request;
    forever begin
      while (bus.requests.size() == 0) @(bus.posted);
      request = bus.requests.pop_front();
      fork
        automatic bus_request_t job = request;
        bus_serve(job);
      join_none
    end
  end

  // what the tests call
  task automatic apb_write(input [15:0] addr, input [31:0] data);
    logic [72:0] answer;
    bus.call(BUS_WRITE, 1'b1, addr, 72'(data), answer);
  endtask

  task automatic apb_read(input [15:0] addr, output [31:0] data);
    logic [72:0] answer;
    bus.call(BUS_READ, 1'b0, addr, '0, answer);
    data = answer[31:0];
  endtask

  task automatic apb_write_expect_error(input [15:0] addr, input [31:0] data);
    logic [72:0] answer;
    bus.call(BUS_WRITE_ERROR, 1'b1, addr, 72'(data), answer);
  endtask

  task automatic apb_access(input bit write, input [15:0] addr, input [31:0] wdata, output [31:0] rdata,
                            output bit err);
    logic [72:0] answer;
    bus.call(BUS_ACCESS, write, addr, 72'(wdata), answer);
    rdata = answer[31:0];
    err = answer[72];
  endtask

  task automatic code_write(input [1:0] fsp, input [3:0] lane, input [1:0] group, input [71:0] data);
    logic [72:0] answer;
    bus.call(BUS_CODE_WRITE, 1'b1, {7'd0, fsp, lane, group, 1'b0}, data, answer);
  endtask

  task automatic code_read(input [1:0] fsp, input [3:0] lane, input [1:0] group, input bit active,
                           output [71:0] data);
    logic [72:0] answer;
    bus.call(BUS_CODE_READ, 1'b0, {7'd0, fsp, lane, group, active}, '0, answer);
    data = answer[71:0];
  endtask

  // reset, also in mid-traffic
  // the caller's next drives reach the block together with the release, in the first cycle after reset
  task automatic tb_reset(int cycles);
    reset_active = 1'b1;
    apb_lock = 1'b0;
    rst_n <= 1'b0;

    // the block enters reset at the second edge that samples rst_n low; the bridge gives up its
    // transfer only then, so a transfer whose access phase ends before that completes
    repeat (2) @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    repeat (cycles) @(posedge clk);
    upd_ref.reset_all();
    ca_reset_seen();
    limits_reset();
    limits_settled();
    rst_n <= 1'b1;
    reset_active = 1'b0;
  endtask

  // A low pulse of rst_n that one rising edge samples (cycle R): it falls lead time units before R and
  // rises at the falling edge after it, so Q = R + 1 and the registers are reset in cycle R + 2 only.
  // A transfer on the bus is kept, because the block holds it in its access phase through the reset.
  // The outputs work on in cycles R + 1 and R + 2, which the update reference still takes, and hold
  // their reset values from R + 3. The port checker is held in reset up to Q + 2, as after a longer
  // reset, so that it checks the table and starts afresh with the outputs.
  event reset_pulse_edge;
  longint reset_pulse_cycle = -1;

  task automatic tb_reset_pulse(int lead);
    if (lead < 1 || lead > 4) test_fail($sformatf("rst_n pulse %0d time units before the edge, 1 to 4 allowed", lead));
    @(negedge clk);
    #(5 - lead);
    rst_n = 1'b0;
    reset_pulse_hold = 1'b1;
    @(posedge clk);
    reset_pulse_cycle = cyc;
    ->reset_pulse_edge;
    @(negedge clk);
    rst_n = 1'b1;

    repeat (2) @(posedge clk);
    #1;
    upd_ref.reset_all();
    ca_reset_seen();
    limits_reset();
    limits_settled();
    @(posedge clk);
    #1;
    reset_pulse_hold = 1'b0;
  endtask

  // window monitor
  bit phyupd_open;
  logic window_prev;
  int window_kind_prev;
  int window_kind_now;
  int window_budget_now;
  longint window_start;
  int phyupd_window_max[4];
  int phymstr_window_max;
  int window_count[6];

  always_comb begin
    window_kind_now = -1;
    window_budget_now = 0;
    if (!dfi_init_complete) begin
      window_kind_now = WIN_INIT;
      window_budget_now = 0;
    end else if (dfi_phyupd_req && (dfi_phyupd_ack || phyupd_open)) begin
      window_kind_now = dfi_phyupd_type == cfg_code_type[1:0] ? WIN_PHYUPD : WIN_MEASURE;
      window_budget_now = cfg_type_window[dfi_phyupd_type];
    end else if (dfi_phymstr_req && dfi_phymstr_ack) begin
      window_kind_now = WIN_PHYMSTR;
      window_budget_now = cfg_phymstr_window;
    end else if (dfi_ctrlupd_ack) begin
      // the acknowledge must fall by cycle tctrlupd_max of the request
      window_kind_now = WIN_CTRLUPD;
      window_budget_now = cfg_ctrlupd_max - int'(inv.ctrlupd_now);
    end else if (dfi_lp_ctrl_ack || dfi_lp_data_ack) begin
      // the batch forms at the first acknowledge; the reference lets lanes start once the data path is idle
      window_kind_now = WIN_LOWPOWER;
      window_budget_now = 0;
    end
  end

  always @(posedge clk) begin : window_monitor
    int needed;
    int sent;
    if (!rst_n) begin
      window_prev <= 1'b0;
    end else begin
      upd_ref.lp_sample(cyc, dfi_lp_ctrl_req, dfi_lp_ctrl_ack, dfi_lp_data_req, dfi_lp_data_ack);
      window_prev <= window_kind_now >= 0;
      window_kind_prev <= window_kind_now;

      // one owner handing over to another without an idle cycle closes one window and opens the next
      if (window_kind_now >= 0 && window_prev && window_kind_now != window_kind_prev) begin
        upd_ref.window_close(cyc, needed, sent);
        upd_ref.window_open(cyc, window_kind_now, window_budget_now);
        window_count[window_kind_now]++;
      end
      if (window_kind_now >= 0 && !window_prev) begin
        upd_ref.window_open(cyc, window_kind_now, window_budget_now);
        window_start = cyc;
        window_count[window_kind_now]++;
      end
      if (window_kind_now < 0 && window_prev) begin
        upd_ref.window_close(cyc, needed, sent);
      end

      // a ctrlupd request dropped under its acknowledge, or dfi_init_start in a window, lets only the
      // lane whose first beat came before that cycle finish
      if (window_kind_now == WIN_CTRLUPD && !dfi_ctrlupd_req) upd_ref.ack_lost = 1'b1;
      if (dfi_init_start && (window_kind_now == WIN_CTRLUPD || window_kind_now == WIN_PHYUPD ||
                             window_kind_now == WIN_PHYMSTR || window_kind_now == WIN_MEASURE))
        upd_ref.ack_lost = 1'b1;

      // beats after the window events of the same cycle
      // CA words have a scoreboard of their own
      if (m_code_valid && m_code_group == `FMP_GROUP_CA) ca_beat(cyc, m_code_channel, m_code_rank, m_code_byte, m_code_data);
      else if (m_code_valid && !upd_ref_paused) upd_ref.beat(cyc, m_code_channel, m_code_rank, m_code_byte, m_code_group, m_code_data);
    end
  end

  // phyupd window length by type, acknowledge to request low
  longint phyupd_ack_cycle;
  logic [1:0] phyupd_open_type;
  longint phymstr_ack_cycle;
  bit phymstr_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      phyupd_open <= 1'b0;
      phymstr_open <= 1'b0;
    end else begin
      if (dfi_phyupd_req && dfi_phyupd_ack && !phyupd_open) begin
        phyupd_open <= 1'b1;
        phyupd_ack_cycle = cyc;
        phyupd_open_type = dfi_phyupd_type;
      end
      if (dfi_phyupd_req && !dfi_phyupd_ack && phyupd_open && !upd_ref.ack_lost) begin
        upd_ref.ack_lost = 1'b1;
      end
      if (!dfi_phyupd_req && phyupd_open) begin
        phyupd_open <= 1'b0;
        if (int'(cyc - phyupd_ack_cycle) > phyupd_window_max[phyupd_open_type])
          phyupd_window_max[phyupd_open_type] = int'(cyc - phyupd_ack_cycle);
      end
      if (dfi_phymstr_req && dfi_phymstr_ack && !phymstr_open) begin
        phymstr_open <= 1'b1;
        phymstr_ack_cycle = cyc;
      end
      if (!dfi_phymstr_req && phymstr_open) begin
        phymstr_open <= 1'b0;
        if (int'(cyc - phymstr_ack_cycle) > phymstr_window_max) phymstr_window_max = int'(cyc - phymstr_ack_cycle);
      end
    end
  end

  // refreshes seen by the block's command monitor, by the mask and match the tests program
  logic [`FMP_CMD_W-1:0] refresh_match_word = '0;
  logic [`FMP_CMD_W-1:0] refresh_mask_word = '0;
  longint last_refresh_cycle = -1000000;

  always @(posedge clk) begin
    for (int c = 0; c < NC; c++)
      if (rst_n && s_mon_valid[c] && refresh_mask_word != 0 &&
          (s_mon_data[c*`FMP_CMD_W +: `FMP_CMD_W] & refresh_mask_word) == (refresh_match_word & refresh_mask_word))
        last_refresh_cycle = cyc;
  end

  // code-bus monitor and scoreboard
  bit trace = 1'b0;
  initial trace = $test$plusargs("UPD_TRACE");

  logic [3:0] trace_prev;
  logic [3:0] trace_controller_prev;
  logic [3:0] trace_block_prev;

  always @(posedge clk) begin
    trace_prev <= {dfi_phyupd_req, dfi_phyupd_ack, dfi_phymstr_req, dfi_phymstr_ack};
    trace_controller_prev <= {dfi_ctrlupd_req, dfi_lp_ctrl_req, dfi_lp_data_req, dfi_init_start};
    trace_block_prev <= {dfi_ctrlupd_ack, dfi_lp_ctrl_ack, dfi_lp_data_ack, dfi_init_complete};
    if (trace && rst_n && {dfi_ctrlupd_ack, dfi_lp_ctrl_ack, dfi_lp_data_ack, dfi_init_complete} != trace_block_prev)
      $display("%0d block answers ctrlupd_ack %b lp_ctrl_ack %b lp_data_ack %b init_complete %b", cyc, dfi_ctrlupd_ack,
               dfi_lp_ctrl_ack, dfi_lp_data_ack, dfi_init_complete);
    if (trace && rst_n && {dfi_ctrlupd_req, dfi_lp_ctrl_req, dfi_lp_data_req, dfi_init_start} != trace_controller_prev)
      $display("%0d controller requests ctrlupd %b lp_ctrl %b lp_data %b init_start %b", cyc, dfi_ctrlupd_req,
               dfi_lp_ctrl_req, dfi_lp_data_req, dfi_init_start);
    if (trace && rst_n) begin
      if (m_code_valid)
        $display("%0d beat ch %0d rank %0d byte %0d group %0d data %h", cyc, m_code_channel, m_code_rank, m_code_byte,
                 m_code_group, m_code_data);
      if ({dfi_phyupd_req, dfi_phyupd_ack} != trace_prev[3:2])
        $display("%0d phyupd req %b ack %b type %0d", cyc, dfi_phyupd_req, dfi_phyupd_ack, dfi_phyupd_type);
      if ({dfi_phymstr_req, dfi_phymstr_ack} != trace_prev[1:0])
        $display("%0d phymstr req %b ack %b", cyc, dfi_phymstr_req, dfi_phymstr_ack);
      if (apb_psel && apb_penable && s_apb_pready)
        $display("%0d apb %s 0x%04h data 0x%08h err %b", cyc, apb_pwrite ? "write" : "read", apb_paddr,
                 apb_pwrite ? apb_pwdata : s_apb_prdata, s_apb_pslverr);
    end
  end

  bit age_described = 1'b0;

  always @(posedge clk) begin
    if (trace && rst_n && !age_described && oldest_age > inv.age_max + inv.age_slack + inv.phyupd_resp &&
        inv.escalation_age > oldest_age - inv.age_max) begin
      age_described = 1'b1;
      $display("%0d oldest change unserved %0d cycles (now %0d)", cyc, oldest_age, upd_ref.oldest_unserved(cyc));
      upd_ref.describe_lane(upd_ref.oldest_lane());
    end
  end

  // training beats are checked by the training monitor, which sets this while a program runs
  bit upd_ref_paused = 1'b0;

  // the age scan is costly, so it runs every eighth cycle and the checker allows for that
  always @(posedge clk) begin
    if (upd_ref == null) oldest_age <= 0;
    else if (cyc % 8 == 0) oldest_age <= 32'(larger(int'(upd_ref.oldest_unserved(cyc)), int'(ca_ref.oldest_unserved(cyc))));
    else if (oldest_age != 0) oldest_age <= oldest_age + 1;
  end

  // +REF_CONTINUE lets a run go on after a mismatch to show what follows; it still fails at the end
  bit ref_continue;
  initial ref_continue = $test$plusargs("REF_CONTINUE");

  always @(posedge clk) begin
    if (!test_done && !ref_continue && upd_ref != null && upd_ref.errors > 0) test_fail(upd_ref.first_error);
  end

  // Each test list runs in a process of its own, started in turn until one knows the test, because
  // the build time in Verilator grows with the square of a process's inlined size.
  int test_list = -1;
  bit test_found = 1'b0;

  initial begin
    wait (test_list == 0);
    run_upd_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 1);
    run_meas_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 2);
    run_lp_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 3);
    run_osc_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 4);
    run_train_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 5);
    run_rel_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 6);
    run_rev_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 7);
    run_vtarget_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 8);
    run_vref_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 9);
    run_lv_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 10);
    run_ca_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 11);
    run_port_test(test_name, test_found);
    test_list = -1;
  end

  initial begin
    wait (test_list == 12);
    run_window_test(test_name, test_found);
    test_list = -1;
  end

  `include "upd_tests.svh"
  `include "meas_tests.svh"
  `include "lp_tests.svh"
  `include "osc_tests.svh"
  `include "train_tests.svh"
  `include "rel_tests.svh"
  `include "rev_tests.svh"

  // read VREF firmware

  // the monitor offset sits VREF_MARGIN codes inside the half height of the lane's eye, or as many as
  // +VREF_MARGIN gives
  function automatic int vref_monitor_offset(int lane);
    int margin;
    if (!$value$plusargs("VREF_MARGIN=%d", margin)) margin = VREF_MARGIN;
    return int'(phy.vertical_height[lane]) / 2 - margin;
  endfunction

  task automatic vref_firmware();
    logic [31:0] slot;
    meas_ind_write(`FMP_IND_CMDTAB, VREF_ENTRY,
                   {12'd0, enc_vertical(enc_entry(enc_read(0), MEAS_CAPTURE_GAP - 1, 1'b0, 1'b0, 1'b1, 0, 1'b1, 1'b0,
                                                  int'(`FMP_KIND_PATTERN)))});
    meas_ind_write(`FMP_IND_CMDTAB, VREF_ENTRY + 1,
                   {12'd0, enc_vertical(enc_entry(enc_read(0), 0, 1'b1, 1'b0, 1'b1, 0, 1'b1, 1'b0,
                                                  int'(`FMP_KIND_PATTERN)))});
    slot = '0;
    slot[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = VREF_ENTRY;
    slot[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = VREF_SLOT_LENGTH;
    apb_write(`FMP_REG_SLOT + 4 * `FMP_SLOT_VREF_TRACK, slot);

    // The small build's sum covers two lanes, so its noise is sqrt 8 times smaller and the mark is too.
    // The slower back-off keeps its interval short enough under a ramp at this mark.
    if (NL == 2) begin
      apb_write(`FMP_REG_VREF_INTERVAL, vref_interval_word(`FMP_VREF_INTERVAL_MIN_RESET,
                                                           `FMP_VREF_INTERVAL_MAX_RESET, VREF_HIGH_MARK_SMALL));
      apb_write(`FMP_REG_VREF_VOTE, (VREF_QUIET_SMALL << `FMP_VREF_VOTE_QUIET_LSB) |
                                    `FMP_VREF_VOTE_THRESHOLD_RESET);
      meas_commit();
    end
    vref_tracking = 1'b1;
  endtask

  function automatic logic [31:0] vref_interval_word(int exp_min, int exp_max, int high_mark);
    logic [31:0] word;
    word = '0;
    word[`FMP_VREF_INTERVAL_MIN_LSB+:`FMP_VREF_INTERVAL_MIN_W] = exp_min;
    word[`FMP_VREF_INTERVAL_MAX_LSB+:`FMP_VREF_INTERVAL_MAX_W] = exp_max;
    word[`FMP_VREF_INTERVAL_HIGH_MARK_LSB+:`FMP_VREF_INTERVAL_HIGH_MARK_W] = high_mark;
    return word;
  endfunction

  `include "vtarget_tests.svh"
  `include "vref_tests.svh"
  `include "lv_tests.svh"
  `include "ca_tests.svh"
  `include "port_tests.svh"
  `include "window_tests.svh"

  initial begin
    int powerup_delay;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    rst_n = 1'b0;

    // the block runs from its random start until the synchronizer has taken the reset
    $assertoff(0, dut);
    fork
      begin
        repeat (3) @(posedge clk);
        $asserton(0, dut);
      end
    join_none
    upd_ref = new(NC, NR, NF);
    ca_ref = new(NC, NR, NF);
    limits_reset();
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_from_plusarg = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      test_fail("no +TEST given");
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    reset_active = 1'b0;

    // tests start once the synchronized reset has surely ended, except the one that accesses the
    // block in the first cycle after the power-up reset
    if (test_name != "upd_powerup_access") repeat (4) @(posedge clk);
    else if ($value$plusargs("POWERUP_DELAY=%d", powerup_delay)) repeat (powerup_delay) @(posedge clk);
    for (int list = 0; list < 13 && !test_found; list++) begin
      test_list = list;
      wait (test_list < 0);
    end
    if (!test_found) test_fail("unknown test");
    test_pass();
  end

endmodule
