`include "fmp_defs.vh"
`include "fmp_regs.vh"

// directed checks of the low-power and frequency-change controller through the block's ports
module tb_lp_freq;

  localparam int NC = `FMP_DEFAULT_CHANNELS;
  localparam int NR = `FMP_DEFAULT_RANKS;
  localparam int NF = `FMP_DEFAULT_FSP;
  localparam int NL = NC * NR * `FMP_BYTES_PER_CH;
  localparam int APB_TIMEOUT = 400;
  localparam int WATCHDOG = 400000;
  localparam int DRAIN = 32;

  // dfi_frequency values of the tests
  localparam int FREQ_GOOD = 3;
  localparam int FREQ_INVALID = 5;
  localparam int FREQ_UNMAPPED = 7;
  localparam int FREQ_FIRST = 9;

  logic clk;
  // starts high, so that the power-up reset is a falling edge also in a simulator without X
  logic rst_n = 1'b1;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  wire dfi_phyupd_req;
  wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type;
  logic dfi_phyupd_ack;
  logic dfi_ctrlupd_req;
  wire dfi_ctrlupd_ack;
  wire dfi_phymstr_req;
  logic dfi_phymstr_ack;
  logic dfi_lp_ctrl_req;
  logic [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup;
  wire dfi_lp_ctrl_ack;
  logic dfi_lp_data_req;
  logic [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup;
  wire dfi_lp_data_ack;
  logic dfi_init_start;
  logic [`FMP_FREQ_W-1:0] dfi_frequency;
  wire dfi_init_complete;

  wire m_code_valid;
  wire [`FMP_CH_W-1:0] m_code_channel;
  wire [`FMP_RANK_W-1:0] m_code_rank;
  wire [`FMP_BYTE_W-1:0] m_code_byte;
  wire [`FMP_GROUP_SEL_W-1:0] m_code_group;
  wire [`FMP_GROUP_W-1:0] m_code_data;
  wire [NC-1:0] m_cmd_valid;
  wire [NC*`FMP_CMD_W-1:0] m_cmd_data;
  wire [NC-1:0] m_cmd_wrdata_valid;
  wire [NC*`FMP_WRDATA_W-1:0] m_cmd_wrdata;

  fmp_top #(
      .NUM_CHANNELS(NC),
      .NUM_RANKS(NR),
      .NUM_FSP(NF)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_enable(1'b0),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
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
      .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
      .m_cmd_wrdata(m_cmd_wrdata),
      .s_mon_valid('0),
      .s_mon_data('0),
      .s_rd_valid('0),
      .s_rd_center('0),
      .s_rd_early('0),
      .s_rd_late('0)
  );

  int errors = 0;
  longint cycle = 0;
  longint beats = 0;
  logic [71:0] phy[NL][3];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // code bus: the PHY's register file
  always @(posedge clk) begin
    if (rst_n && m_code_valid) begin
      beats++;
      phy[(m_code_channel * NR + m_code_rank) * 2 + m_code_byte][m_code_group] <= m_code_data;
    end
  end

  // a controller that acknowledges PHY requests after two cycles and holds until they fall
  logic phyupd_prev;
  logic phymstr_prev;
  bit phy_answer = 1'b1;
  // the controller may hold its phyupd acknowledge, or raise it with no request
  bit upd_ack_hold = 1'b0;
  bit upd_ack_stray = 1'b0;
  bit mstr_ack_stray = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dfi_phyupd_ack <= 1'b0;
      dfi_phymstr_ack <= 1'b0;
      phyupd_prev <= 1'b0;
      phymstr_prev <= 1'b0;
    end else begin
      phyupd_prev <= dfi_phyupd_req;
      phymstr_prev <= dfi_phymstr_req;
      dfi_phyupd_ack <= (dfi_phyupd_req && phyupd_prev && (phy_answer || dfi_phyupd_ack)) ||
          (upd_ack_hold && dfi_phyupd_ack) || upd_ack_stray;
      dfi_phymstr_ack <= (dfi_phymstr_req && phymstr_prev) || mstr_ack_stray;
    end
  end

  // cycle of the first beat after arming, and of the last lp_ctrl acknowledge rise
  bit first_beat_armed = 1'b0;
  longint first_beat = 0;
  longint ctrl_ack_cycle = 0;
  logic ctrl_ack_prev = 1'b0;

  always @(posedge clk) begin
    ctrl_ack_prev <= dfi_lp_ctrl_ack;
    if (dfi_lp_ctrl_ack && !ctrl_ack_prev) ctrl_ack_cycle <= cycle;
    if (rst_n && m_code_valid && first_beat_armed && first_beat == 0) first_beat <= cycle;
  end

  // apb3, driven after the falling edge
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data, output logic [31:0] rdata,
                     output bit err);
    int waits = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
      if (++waits > APB_TIMEOUT) begin
        check(1'b0, $sformatf("apb transfer to %h timed out", addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    check(!err, $sformatf("write to %h refused", addr));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'd0, data, err);
    check(!err, $sformatf("read of %h refused", addr));
  endtask

  function automatic logic [71:0] word_of(int fsp, int lane, int group);
    return {8'(fsp * 64 + lane * 4 + group), 64'hc0de_0000_0000_0000 ^ {32'(fsp), 16'(lane), 16'(group)}};
  endfunction

  task automatic code_write(input int fsp, input int lane, input int group, input logic [71:0] value);
    write_reg(`FMP_REG_IND_ADDR, (32'(`FMP_IND_CODE_PENDING) << `FMP_IND_ADDR_TARGET_LSB) |
              32'(fsp * 64 + lane * 4 + group));
    write_reg(`FMP_REG_IND_DATA, value[31:0]);
    write_reg(`FMP_REG_IND_DATA + 4, value[63:32]);
    write_reg(`FMP_REG_IND_DATA + 8, {24'd0, value[71:64]});
    write_reg(`FMP_REG_IND_CTRL, 32'd1 << `FMP_IND_CTRL_WRITE_LSB);
  endtask

  function automatic int owner_now();
    return int'(dut.owner);
  endfunction

  task automatic wait_owner_none(input int limit);
    int count = 0;
    while (owner_now() != `FMP_OWNER_NONE || dfi_phyupd_req || dfi_phymstr_req) begin
      @(posedge clk);
      if (++count > limit) begin
        check(1'b0, "owner did not return to NONE");
        break;
      end
    end
  endtask

  task automatic expect_err(input int bit_index, input bit expected, input string what);
    logic [31:0] data;
    read_reg(`FMP_REG_ERR_STATUS, data);
    check(data[bit_index] == expected, $sformatf("%s: ERR_STATUS %h", what, data));
    if (data[bit_index]) write_reg(`FMP_REG_ERR_STATUS, 32'd1 << bit_index);
  endtask

  function automatic int status_fsp(logic [31:0] status);
    return int'(status[`FMP_STATUS_CUR_FSP_LSB+:2]);
  endfunction

  // every valid word of a set point at the PHY
  task automatic expect_phy(input int fsp, input int lanes, input string what);
    for (int lane = 0; lane < lanes; lane++)
      for (int group = 0; group < 3; group++)
        check(phy[lane][group] === word_of(fsp, lane, group),
              $sformatf("%s: lane %0d group %0d holds %h", what, lane, group, phy[lane][group]));
  endtask

  // the training switch, before INIT_DONE
  task automatic test_switch();
    logic [31:0] data;
    longint start_beats;
    int count;
    // the initialization stream of the boot set point first
    repeat (40) @(posedge clk);
    read_reg(`FMP_REG_LANE_STATE, data);
    check(data == 32'd0, $sformatf("initialization left LANE_STATE %h", data));
    start_beats = beats;
    write_reg(`FMP_REG_FSP_SWITCH, (32'd1 << `FMP_FSP_SWITCH_GO_LSB) | 32'(NF - 1));
    read_reg(`FMP_REG_FSP_SWITCH, data);
    check(data[`FMP_FSP_SWITCH_GO_LSB], "FSP_SWITCH.GO does not read 1 during the switch");
    count = 0;
    do begin
      read_reg(`FMP_REG_FSP_SWITCH, data);
      count++;
    end while (data[`FMP_FSP_SWITCH_GO_LSB] && count < 200);
    check(!data[`FMP_FSP_SWITCH_GO_LSB], "FSP_SWITCH.GO stuck at 1");
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == NF - 1, $sformatf("switch: current set point %0d", status_fsp(data)));
    check(beats - start_beats == 3 * NL, $sformatf("switch streamed %0d beats", beats - start_beats));
    expect_phy(NF - 1, NL, "after the switch");

    // back to the boot set point, whose record is not valid
    start_beats = beats;
    write_reg(`FMP_REG_FSP_SWITCH, 32'd1 << `FMP_FSP_SWITCH_GO_LSB);
    count = 0;
    do begin
      read_reg(`FMP_REG_FSP_SWITCH, data);
      count++;
    end while (data[`FMP_FSP_SWITCH_GO_LSB] && count < 200);
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == 0, "switch to an invalid record not made");
    check(beats - start_beats == 1, $sformatf("switch to set point 0 streamed %0d beats", beats - start_beats));
    check(!dfi_init_complete, "dfi_init_complete high before INIT_DONE");
  endtask

  task automatic test_init_done();
    logic [31:0] data;
    bit err;
    int count = 0;
    read_reg(`FMP_REG_CTRL, data);
    write_reg(`FMP_REG_CTRL, data | 32'd1);
    while (!dfi_init_complete && count < 64) begin
      @(posedge clk);
      count++;
    end
    check(dfi_init_complete && count <= 16, $sformatf("dfi_init_complete %0d cycles after INIT_DONE", count));
    wait_owner_none(64);
    apb(1'b1, `FMP_REG_FSP_SWITCH, 32'd1 << `FMP_FSP_SWITCH_GO_LSB, data, err);
    check(err, "FSP_SWITCH.GO after INIT_DONE not refused");
  endtask

  // acknowledge timing of one low-power request
  task automatic lp_enter(input bit use_ctrl, input bit use_data, input int code, output longint ack_cycle);
    dfi_lp_ctrl_wakeup = 4'(code);
    dfi_lp_data_wakeup = 4'(code);
    dfi_lp_ctrl_req = use_ctrl;
    dfi_lp_data_req = use_data;
    @(posedge clk);
    #1;
    check((!use_ctrl || dfi_lp_ctrl_ack) && (!use_data || dfi_lp_data_ack), "low power not acknowledged in cycle 2");
    ack_cycle = cycle;
    check(owner_now() == `FMP_OWNER_LOWPOWER, "owner not LOWPOWER with the acknowledge");
    // a changed code is ignored
    dfi_lp_ctrl_wakeup = 4'hf;
    dfi_lp_data_wakeup = 4'hf;
  endtask

  task automatic lp_exit(input int wakeup_cycles);
    int count = 0;
    @(negedge clk);
    dfi_lp_ctrl_req = 1'b0;
    dfi_lp_data_req = 1'b0;
    do begin
      @(posedge clk);
      #1;
      count++;
    end while ((dfi_lp_ctrl_ack || dfi_lp_data_ack) && count < 70000);
    check(count <= wakeup_cycles, $sformatf("acknowledge fell %0d cycles after the request (wakeup %0d)", count,
                                            wakeup_cycles));
    wait_owner_none(16);
  endtask

  task automatic test_lp_data();
    longint ack_cycle;
    longint start_beats;
    // a lane dirty at entry and one written during the residency
    code_write(0, 0, 0, word_of(0, 0, 0));
    @(negedge clk);
    wait_owner_none(1000);
    @(negedge clk);
    start_beats = beats;
    lp_enter(1'b0, 1'b1, 1, ack_cycle);
    repeat (40) @(posedge clk);
    check(beats - start_beats == 1, $sformatf("lp_data residency sent %0d beats of the dirty lane", beats - start_beats));
    code_write(0, NL - 1, 0, word_of(0, NL - 1, 0));
    repeat (40) @(posedge clk);
    check(beats - start_beats == 2, "write during the residency not sent in it");
    check(phy[NL-1][0] === word_of(0, NL - 1, 0), "lane written in the residency holds a wrong word");
    lp_exit(32);
  endtask

  task automatic test_lp_ctrl_drain();
    longint ack_cycle;
    code_write(0, 1, 0, word_of(0, 1, 0));
    @(negedge clk);
    wait_owner_none(1000);
    @(negedge clk);
    first_beat = 0;
    first_beat_armed = 1'b1;
    lp_enter(1'b1, 1'b0, 2, ack_cycle);
    repeat (DRAIN + 20) @(posedge clk);
    first_beat_armed = 1'b0;
    check(first_beat != 0, "lp_ctrl residency never sent its dirty lane");
    check(first_beat >= ctrl_ack_cycle + DRAIN, $sformatf("first beat %0d cycles after the lp_ctrl acknowledge",
                                                        first_beat - ctrl_ack_cycle));
    $display("lp_ctrl residency: first beat %0d cycles after the acknowledge", first_beat - ctrl_ack_cycle);
    lp_exit(64);
  endtask

  // a ctrlupd request rising with the low-power request wins
  task automatic test_lp_collision();
    wait_owner_none(1000);
    @(negedge clk);
    dfi_ctrlupd_req = 1'b1;
    dfi_lp_data_req = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #1;
      check(!dfi_lp_data_ack, "low power acknowledged against a rising ctrlupd");
    end
    @(negedge clk);
    dfi_ctrlupd_req = 1'b0;
    dfi_lp_data_req = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // one frequency change in DFI order
  task automatic freq_change(input int frequency, input int hold, output int fall, output int rise);
    int count = 0;
    repeat (4) @(negedge clk);
    dfi_frequency = 5'(frequency);
    dfi_init_start = 1'b1;
    fall = 0;
    while (dfi_init_complete && count < hold) begin
      @(posedge clk);
      #1;
      count++;
    end
    fall = dfi_init_complete ? -1 : count;
    while (count < hold) begin
      @(posedge clk);
      #1;
      count++;
      check(!(fall >= 0 && dfi_init_complete), "dfi_init_complete rose while dfi_init_start is high");
    end
    @(negedge clk);
    dfi_init_start = 1'b0;
    count = 0;
    while (!dfi_init_complete && count < 2000) begin
      @(posedge clk);
      #1;
      count++;
    end
    rise = count;
    check(dfi_init_complete, "dfi_init_complete did not rise");
  endtask

  task automatic test_freq();
    logic [31:0] data;
    int fall;
    int rise;
    longint start_beats;

    // accepted change to the last set point
    start_beats = beats;
    freq_change(FREQ_GOOD, 20, fall, rise);
    check(fall == 1, $sformatf("dfi_init_complete fell in cycle %0d", fall + 1));
    check(owner_now() == `FMP_OWNER_NONE, "owner not NONE when dfi_init_complete rose");
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == NF - 1, "frequency change did not make the target current");
    check(beats - start_beats == 3 * NL, $sformatf("frequency change streamed %0d beats", beats - start_beats));
    expect_phy(NF - 1, NL, "after the frequency change");

    // a change to the set point already current streams its whole record again
    start_beats = beats;
    freq_change(FREQ_GOOD, 8, fall, rise);
    check(beats - start_beats == 3 * NL, $sformatf("change to the current set point streamed %0d beats",
                                                   beats - start_beats));

    // refusals keep dfi_init_complete high and change nothing
    start_beats = beats;
    freq_change(FREQ_UNMAPPED, 24, fall, rise);
    check(fall < 0, "unmapped frequency lowered dfi_init_complete");
    expect_err(`FMP_ERR_FREQ_UNMAPPED, 1'b1, "unmapped frequency");
    freq_change(FREQ_INVALID, 24, fall, rise);
    check(fall < 0, "invalid record lowered dfi_init_complete");
    expect_err(`FMP_ERR_FSP_INVALID, 1'b1, "invalid record");
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == NF - 1, "refused change moved the set point");
    check(beats == start_beats, "refused change sent beats");
    expect_err(`FMP_ERR_LP_PROTOCOL, 1'b0, "refusals");
  endtask

  // dfi_init_start during a residency is deferred
  task automatic test_freq_behind_lp();
    longint ack_cycle;
    int count = 0;
    wait_owner_none(1000);
    @(negedge clk);
    lp_enter(1'b0, 1'b1, 0, ack_cycle);
    @(negedge clk);
    dfi_frequency = 5'(FREQ_GOOD);
    dfi_init_start = 1'b1;
    repeat (20) begin
      @(posedge clk);
      #1;
      check(dfi_init_complete, "dfi_init_complete fell during the residency");
    end
    @(negedge clk);
    dfi_lp_data_req = 1'b0;
    while (dfi_lp_data_ack && count < 100) begin
      @(posedge clk);
      #1;
      count++;
    end
    count = 0;
    while (dfi_init_complete && count < 100) begin
      @(posedge clk);
      #1;
      count++;
    end
    check(count <= 2, $sformatf("deferred change lowered dfi_init_complete %0d cycles after the residency", count));
    repeat (10) @(posedge clk);
    @(negedge clk);
    dfi_init_start = 1'b0;
    count = 0;
    while (!dfi_init_complete && count < 2000) begin
      @(posedge clk);
      count++;
    end
    check(dfi_init_complete, "deferred change did not complete");
    expect_err(`FMP_ERR_LP_PROTOCOL, 1'b1, "dfi_init_start during a residency");
  endtask

  // a long self-refresh residency: every clock enable low in at least 95% of it
  task automatic test_selfrefresh();
    longint ack_cycle;
    logic [31:0] lp_cycles;
    logic [31:0] low[4];
    wait_owner_none(1000);
    write_reg(`FMP_REG_LP_CYCLES, 32'd0);
    write_reg(`FMP_REG_RDC_CG_LOW, 32'd0);
    write_reg(`FMP_REG_OSC_CG_LOW, 32'd0);
    write_reg(`FMP_REG_SEQ_CG_LOW, 32'd0);
    write_reg(`FMP_REG_VREF_CG_LOW, 32'd0);
    @(negedge clk);
    lp_enter(1'b1, 1'b1, 3, ack_cycle);
    repeat (20000) @(posedge clk);
    lp_exit(128);
    read_reg(`FMP_REG_LP_CYCLES, lp_cycles);
    read_reg(`FMP_REG_RDC_CG_LOW, low[0]);
    read_reg(`FMP_REG_OSC_CG_LOW, low[1]);
    read_reg(`FMP_REG_SEQ_CG_LOW, low[2]);
    read_reg(`FMP_REG_VREF_CG_LOW, low[3]);
    check(lp_cycles >= 20000, $sformatf("LP_CYCLES %0d", lp_cycles));
    for (int k = 0; k < 4; k++)
      check(low[k] * 100 >= lp_cycles * 95, $sformatf("clock enable %0d low in %0d of %0d cycles", k, low[k], lp_cycles));
    $display("RESULT lp_selfrefresh enables low %0d %0d %0d of %0d cycles", low[0], low[1], low[2], lp_cycles);
    $display("RESULT lp_selfrefresh vref enable low %0d of %0d cycles", low[3], lp_cycles);
  endtask

  // low-power requests at the hard age: refused in their cycle 1, never
  // acknowledged later in the same request, and the phyupd rises over them
  bit refusing = 1'b0;

  always @(posedge clk) begin
    if (refusing) check(!dfi_lp_ctrl_ack && !dfi_lp_data_ack, "low-power request acknowledged at the hard age");
  end

  task automatic test_lp_hard_age();
    longint ack_cycle;
    int count = 0;
    logic [31:0] data;
    wait_owner_none(1000);
    expect_err(`FMP_ERR_PHYUPD_TIMEOUT, 1'b0, "before the hard-age case");

    // an unanswered code-batch phyupd at AGE_HARD, then its retry gap
    phy_answer = 1'b0;
    code_write(NF - 1, 0, 1, ~word_of(NF - 1, 0, 1));
    while (!dfi_phyupd_req && count < 8000) begin
      @(posedge clk);
      count++;
    end
    check(dfi_phyupd_req, "no code-batch phyupd at AGE_HARD");
    count = 0;
    while (dfi_phyupd_req && count < 200) begin
      @(posedge clk);
      count++;
    end
    check(!dfi_phyupd_req, "unanswered phyupd not withdrawn");
    repeat (4) @(negedge clk);
    check(dut.hard_age, "hard age not seen in the retry gap");

    // both requests rise in the gap and are held through the next phyupd
    refusing = 1'b1;
    dfi_lp_ctrl_wakeup = 4'd2;
    dfi_lp_data_wakeup = 4'd2;
    dfi_lp_ctrl_req = 1'b1;
    dfi_lp_data_req = 1'b1;
    phy_answer = 1'b1;
    count = 0;
    while (!dfi_phyupd_req && count < 400) begin
      @(posedge clk);
      count++;
    end
    check(dfi_phyupd_req, "phyupd held off by low-power requests refused at the hard age");
    count = 0;
    while (dfi_phyupd_req && count < 400) begin
      @(posedge clk);
      count++;
    end
    wait_owner_none(400);
    check(!dut.hard_age, "hard age still seen after the window");
    check(phy[0][1] === ~word_of(NF - 1, 0, 1), "dirty lane not sent in the phyupd window");

    // the flag has cleared, but the refused requests stay unacknowledged
    repeat (40) @(posedge clk);
    @(negedge clk);
    refusing = 1'b0;
    dfi_lp_ctrl_req = 1'b0;
    dfi_lp_data_req = 1'b0;
    repeat (4) @(negedge clk);
    expect_err(`FMP_ERR_PHYUPD_TIMEOUT, 1'b1, "unanswered phyupd");
    expect_err(`FMP_ERR_LP_PROTOCOL, 1'b0, "refused low-power requests");

    // a fresh request is acknowledged as usual
    @(negedge clk);
    lp_enter(1'b0, 1'b1, 0, ack_cycle);
    lp_exit(32);
    read_reg(`FMP_REG_LANE_STATE, data);
    check(data == 32'd0, $sformatf("LANE_STATE %h after the hard-age case", data));
  endtask

  // a phyupd acknowledge held past T_PHYUPD_RESP holds off no low-power
  // request once the handshake has ended, in its last owned cycle or later
  task automatic test_lp_stale_ack();
    longint ack_cycle;
    int count = 0;
    logic [31:0] data;
    wait_owner_none(1000);
    expect_err(`FMP_ERR_PROTOCOL, 1'b0, "before the stale acknowledge case");
    upd_ack_hold = 1'b1;
    code_write(NF - 1, 1, 1, ~word_of(NF - 1, 1, 1));
    while (!dfi_phyupd_req && count < 8000) begin
      @(posedge clk);
      count++;
    end
    check(dfi_phyupd_req, "no code-batch phyupd at AGE_HARD");

    // request rising in the last owned cycle, decided in its cycle 2
    count = 0;
    @(negedge clk);
    while (!(dut.phy_last && owner_now() == `FMP_OWNER_PHYUPD && !dfi_phyupd_req) && count < 1000) begin
      @(negedge clk);
      count++;
    end
    check(dfi_phyupd_ack, "phyupd acknowledge low at the end of the wait");
    dfi_lp_data_wakeup = 4'd1;
    dfi_lp_data_req = 1'b1;
    @(posedge clk);
    #1;
    check(!dfi_lp_data_ack, "low power acknowledged in the last owned cycle of the phyupd");
    check(owner_now() == `FMP_OWNER_NONE, "owner not NONE after the wait reached its bound");
    @(posedge clk);
    #1;
    check(dfi_lp_data_ack, "request from the last owned cycle not acknowledged in its cycle 3");
    check(dfi_phyupd_ack, "phyupd acknowledge fell during the case");
    lp_exit(32);

    // request raised later under the same acknowledge
    repeat (4) @(negedge clk);
    check(dfi_phyupd_ack && owner_now() == `FMP_OWNER_NONE, "stale acknowledge case not set up");
    lp_enter(1'b0, 1'b1, 1, ack_cycle);
    lp_exit(32);
    @(negedge clk);
    lp_enter(1'b1, 1'b0, 1, ack_cycle);
    lp_exit(64);
    expect_err(`FMP_ERR_PROTOCOL, 1'b1, "acknowledge held past T_PHYUPD_RESP");
    check(phy[1][1] === ~word_of(NF - 1, 1, 1), "dirty lane not sent in the phyupd window");

    // falls, then rises again with no request
    @(negedge clk);
    upd_ack_hold = 1'b0;
    repeat (4) @(negedge clk);
    check(!dfi_phyupd_ack, "phyupd acknowledge not released");
    expect_err(`FMP_ERR_PROTOCOL, 1'b0, "released acknowledge");
    upd_ack_stray = 1'b1;
    upd_ack_hold = 1'b1;
    @(negedge clk);
    upd_ack_stray = 1'b0;
    repeat (4) @(negedge clk);
    check(!dut.upd_ack_stale, "acknowledge raised again read as stale");

    // an acknowledge with no request is ignored, so low power is taken beside it
    check(dfi_phyupd_ack && owner_now() == `FMP_OWNER_NONE, "stray acknowledge case not set up");
    lp_enter(1'b1, 1'b1, 1, ack_cycle);
    check(dfi_phyupd_ack, "stray acknowledge fell during the case");
    lp_exit(64);
    upd_ack_hold = 1'b0;
    repeat (4) @(negedge clk);
    expect_err(`FMP_ERR_PROTOCOL, 1'b1, "acknowledge with no request");

    // the same for phymstr, with a request rising in the acknowledge's first cycle
    mstr_ack_stray = 1'b1;
    dfi_lp_data_wakeup = 4'd1;
    dfi_lp_data_req = 1'b1;
    @(posedge clk);
    #1;
    check(dfi_phymstr_ack && !dfi_phymstr_req, "stray phymstr acknowledge case not set up");
    @(posedge clk);
    #1;
    check(dfi_lp_data_ack, "low power not acknowledged beside a phymstr acknowledge with no request");
    dfi_lp_data_wakeup = 4'hf;
    @(negedge clk);
    mstr_ack_stray = 1'b0;
    lp_exit(32);
    expect_err(`FMP_ERR_PROTOCOL, 1'b1, "phymstr acknowledge with no request");
    read_reg(`FMP_REG_LANE_STATE, data);
    check(data == 32'd0, $sformatf("LANE_STATE %h after the stale acknowledge case", data));
  endtask

  // a measurement phyupd due while low-power requests are held refused: the
  // requests are refused in their first cycle and the phyupd rises over them
  task automatic test_lp_meas_due();
    longint ack_cycle;
    int count = 0;
    logic [31:0] ctrl;
    logic [31:0] data;
    wait_owner_none(1000);
    expect_err(`FMP_ERR_MEAS_TIMEOUT, 1'b0, "before the measurement case");

    // a ctrlupd request with no work for it holds the phyupd back while the
    // measurement ages past MEAS_AGE_HARD
    @(negedge clk);
    dfi_ctrlupd_req = 1'b1;
    read_reg(`FMP_REG_CTRL, ctrl);
    write_reg(`FMP_REG_CTRL, ctrl | `FMP_CTRL_RDC_EN_MASK);
    while (!(dut.rdc_due && dut.meas_age >= `FMP_MEAS_AGE_HARD_CYCLES_RESET + 4) && count < 4000) begin
      @(posedge clk);
      count++;
    end
    check(dut.rdc_due && !dfi_phyupd_req && !dfi_ctrlupd_ack, "measurement not held back by the ctrlupd request");
    check(dut.hard_age, "hard-age condition not seen for a due measurement");

    refusing = 1'b1;
    dfi_lp_ctrl_wakeup = 4'd2;
    dfi_lp_data_wakeup = 4'd2;
    dfi_lp_ctrl_req = 1'b1;
    dfi_lp_data_req = 1'b1;
    repeat (6) @(negedge clk);
    dfi_ctrlupd_req = 1'b0;
    count = 0;
    while (!dfi_phyupd_req && count < 16) begin
      @(posedge clk);
      #1;
      count++;
    end
    check(dfi_phyupd_req && dfi_phyupd_type == `FMP_PHYUPD_SEL_MEAS_TYPE_RESET,
          "measurement phyupd held off by refused low-power requests");
    check(count <= 4, $sformatf("measurement phyupd rose %0d cycles after the ctrlupd request fell", count));

    // the tracker stays due, so the measurement is raised again until it is disabled
    repeat (200) @(posedge clk);
    @(negedge clk);
    write_reg(`FMP_REG_CTRL, ctrl);
    wait_owner_none(1000);
    repeat (40) @(posedge clk);
    @(negedge clk);
    refusing = 1'b0;
    dfi_lp_ctrl_req = 1'b0;
    dfi_lp_data_req = 1'b0;
    repeat (4) @(negedge clk);
    expect_err(`FMP_ERR_LP_PROTOCOL, 1'b0, "low-power requests refused for a measurement");
    expect_err(`FMP_ERR_MEAS_TIMEOUT, 1'b0, "answered measurement phyupd");
    read_reg(`FMP_REG_ERR_STATUS, data);
    if (data[`FMP_ERR_CTRLUPD]) write_reg(`FMP_REG_ERR_STATUS, 32'd1 << `FMP_ERR_CTRLUPD);

    @(negedge clk);
    lp_enter(1'b1, 1'b1, 0, ack_cycle);
    lp_exit(64);
  endtask

  // an lp_ctrl residency longer than the 16-bit count of its acknowledge: the
  // data path stays idle, so a lane written then is applied at once
  task automatic test_lp_ctrl_long();
    localparam int LONG_DRAIN = 200;
    localparam int SPAN = 65536;
    longint ack_cycle;
    longint written;
    logic [31:0] data;
    int count = 0;
    wait_owner_none(1000);
    write_reg(`FMP_REG_T_LP, (32'(LONG_DRAIN) << `FMP_T_LP_DRAIN_LSB) | 32'(`FMP_T_LP_RESP_RESET));
    write_reg(`FMP_REG_COMMIT, 32'd1);
    do begin
      read_reg(`FMP_REG_COMMIT, data);
      count++;
    end while (data[0] && count < 200);
    check(!data[0], "commit of T_LP not taken");
    @(negedge clk);
    lp_enter(1'b1, 1'b0, 3, ack_cycle);
    while (cycle < ack_cycle + SPAN - 30) @(posedge clk);
    @(negedge clk);
    code_write(NF - 1, NL - 1, 2, ~word_of(NF - 1, NL - 1, 2));
    written = cycle;
    first_beat = 0;
    first_beat_armed = 1'b1;
    repeat (LONG_DRAIN + 40) @(posedge clk);
    first_beat_armed = 1'b0;
    check(first_beat != 0 && first_beat - written <= 100,
          $sformatf("lane written %0d cycles into the residency sent %0d cycles later", written - ack_cycle,
                    first_beat == 0 ? -1 : first_beat - written));
    check(phy[NL-1][2] === ~word_of(NF - 1, NL - 1, 2), "lane written late in the residency holds a wrong word");
    check(dfi_lp_ctrl_ack, "acknowledge fell during the long residency");
    lp_exit(200);
    write_reg(`FMP_REG_T_LP, `FMP_T_LP_RESET);
    write_reg(`FMP_REG_COMMIT, 32'd1);
    read_reg(`FMP_REG_LANE_STATE, data);
    check(data == 32'd0, $sformatf("LANE_STATE %h after the long residency", data));
  endtask

  // lp_data released in the first beat of a lane: the lane finishes, its
  // acknowledge stays high until then, and the next lane stays dirty
  task automatic test_lp_release_in_lane();
    localparam logic [71:0] FLIP = 72'h5a;
    longint ack_cycle;
    longint start_beats;
    int count = 0;
    int held = 0;
    logic [31:0] data;
    logic [71:0] last_word[3];
    wait_owner_none(1000);
    for (int group = 0; group < 3; group++) last_word[group] = phy[NL-1][group];
    for (int group = 0; group < 3; group++) begin
      code_write(NF - 1, 0, group, word_of(NF - 1, 0, group) ^ FLIP);
      code_write(NF - 1, NL - 1, group, word_of(NF - 1, NL - 1, group) ^ FLIP);
    end
    @(negedge clk);
    wait_owner_none(1000);
    @(negedge clk);
    lp_enter(1'b0, 1'b1, 0, ack_cycle);
    while (!m_code_valid && count < 40) begin
      @(posedge clk);
      #1;
      count++;
    end
    check(m_code_valid, "lp_data residency sent no beat");
    // low from the cycle after the first beat
    @(posedge clk);
    @(negedge clk);
    start_beats = beats;
    dfi_lp_data_req = 1'b0;
    count = 0;
    do begin
      @(posedge clk);
      #1;
      count++;
      if (dfi_lp_data_ack) held++;
    end while (dfi_lp_data_ack && count < 40);
    check(!dfi_lp_data_ack && count <= 16, $sformatf("acknowledge fell %0d cycles after the request", count));
    check(held >= 1, "acknowledge fell before the lane in progress finished");
    repeat (8) @(posedge clk);
    check(beats - start_beats == 2, $sformatf("lane in progress sent %0d beats in all", beats - start_beats + 1));
    for (int group = 0; group < 3; group++) begin
      check(phy[0][group] === (word_of(NF - 1, 0, group) ^ FLIP), "lane in progress not finished");
      check(phy[NL-1][group] === last_word[group], "lane started after the request fell");
    end
    wait_owner_none(16);
    read_reg(`FMP_REG_LANE_STATE, data);
    check(data == 32'(1) << (NL - 1), $sformatf("LANE_STATE %h after the release", data));

    // the lane left dirty is applied in the next residency
    @(negedge clk);
    lp_enter(1'b0, 1'b1, 0, ack_cycle);
    repeat (20) @(posedge clk);
    lp_exit(32);
    for (int group = 0; group < 3; group++)
      check(phy[NL-1][group] === (word_of(NF - 1, NL - 1, group) ^ FLIP), "dirty lane not applied later");
    read_reg(`FMP_REG_LANE_STATE, data);
    check(data == 32'd0, $sformatf("LANE_STATE %h after the second residency", data));
  endtask

  // a delta still in the code file when the drains end holds the set point:
  // the code file's status is forced high for a while, as a stub of queued deltas
  task automatic test_freq_delta_wait();
    localparam int HOLD = 40;
    logic [31:0] data;
    int count = 0;
    int fall = -1;
    longint start_beats;
    wait_owner_none(1000);

    // set point 0 gets a full record, written to both copies while it is not current
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++) code_write(0, lane, group, word_of(0, lane, group));
    write_reg(`FMP_REG_FREQ_MAP, (32'(NF - 1) << (2 * FREQ_GOOD)) | (32'd0 << (2 * FREQ_FIRST)));
    write_reg(`FMP_REG_FREQ_VALID, (32'd1 << FREQ_GOOD) | (32'd1 << FREQ_FIRST));
    repeat (40) @(posedge clk);
    check(dut.cur_fsp == NF - 1, "delta wait case not set up on the last set point");

    @(negedge clk);
    force dut.u_lp_freq.delta_busy = 1'b1;
    start_beats = beats;
    dfi_frequency = 5'(FREQ_FIRST);
    dfi_init_start = 1'b1;
    while (count < HOLD) begin
      @(posedge clk);
      #1;
      count++;
      if (fall < 0 && !dfi_init_complete) fall = count;
      check(dut.cur_fsp == NF - 1, "current set point changed while a delta was held in the code file");
      check(!dut.meas_discard, "measurements discarded while a delta was held in the code file");
    end
    check(fall == 1, $sformatf("dfi_init_complete fell in cycle %0d of the change", fall + 1));
    check(beats == start_beats, "stream started while a delta was held in the code file");

    @(negedge clk);
    release dut.u_lp_freq.delta_busy;
    count = 0;
    while (dut.cur_fsp != 0 && count < 8) begin
      @(posedge clk);
      #1;
      count++;
    end
    check(dut.cur_fsp == 0 && count <= 2, $sformatf("set point changed %0d cycles after the delta landed", count));
    repeat (HOLD) @(posedge clk);
    @(negedge clk);
    dfi_init_start = 1'b0;
    count = 0;
    while (!dfi_init_complete && count < 2000) begin
      @(posedge clk);
      count++;
    end
    check(dfi_init_complete, "change after a held delta did not complete");
    check(beats - start_beats == 3 * NL, $sformatf("change after a held delta streamed %0d beats",
                                                   beats - start_beats));
    expect_phy(0, NL, "after the change behind a held delta");
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == 0, "change behind a held delta did not make the target current");
    expect_err(`FMP_ERR_DELTA_STALE, 1'b0, "change behind a held delta");
  endtask

  // the VREF tracker's clock runs in every discard and in reset
  always @(posedge clk) begin
    if (dut.u_lp_freq.meas_discard) check(dut.u_lp_freq.vref_clk_en, "read VREF clock stopped at a discard");
    if (!dut.u_lp_freq.rst_n) check(dut.u_lp_freq.vref_clk_en, "read VREF clock stopped in reset");
  end

  // a read VREF tracker that drains at the entry of a residency keeps its clock until the
  // drain ends, then stays stopped to the end although it is still busy
  task automatic test_vref_gate();
    localparam int DRAIN_HOLD = 50;
    localparam int GATED = 600;
    longint ack_cycle;
    logic [31:0] lp_cycles;
    logic [31:0] low;
    int drained = 0;
    int count = 0;
    wait_owner_none(1000);
    write_reg(`FMP_REG_LP_CYCLES, 32'd0);
    write_reg(`FMP_REG_VREF_CG_LOW, 32'd0);

    @(negedge clk);
    force dut.u_lp_freq.vref_busy = 1'b1;
    force dut.u_lp_freq.vref_drain_busy = 1'b1;
    #1;
    check(dut.u_lp_freq.vref_clk_en, "read VREF clock stopped while busy outside a residency");
    lp_enter(1'b1, 1'b1, 3, ack_cycle);
    repeat (DRAIN_HOLD) begin
      check(dut.u_lp_freq.vref_clk_en, "read VREF clock stopped while it drains in a residency");
      if (dut.u_lp_freq.lowpower_active) drained++;
      @(posedge clk);
      #1;
    end
    @(negedge clk);
    force dut.u_lp_freq.vref_drain_busy = 1'b0;
    #1;
    repeat (GATED) begin
      check(!dut.u_lp_freq.vref_clk_en, "read VREF clock running in a residency after its drain");
      @(posedge clk);
      #1;
    end
    lp_exit(128);
    while (!dut.u_lp_freq.vref_clk_en && count < 8) begin
      @(posedge clk);
      #1;
      count++;
    end
    check(dut.u_lp_freq.vref_clk_en, "busy read VREF tracker not clocked after the residency");
    @(negedge clk);
    release dut.u_lp_freq.vref_busy;
    release dut.u_lp_freq.vref_drain_busy;

    read_reg(`FMP_REG_LP_CYCLES, lp_cycles);
    read_reg(`FMP_REG_VREF_CG_LOW, low);
    check(lp_cycles >= DRAIN_HOLD + GATED, $sformatf("LP_CYCLES %0d", lp_cycles));
    check(low == lp_cycles - 32'(drained), $sformatf("VREF_CG_LOW %0d, expected %0d of %0d cycles less %0d drained",
                                                     low, lp_cycles - 32'(drained), lp_cycles, drained));
    $display("RESULT lp_vref_gate drained %0d cycles, enable low %0d of %0d", drained, low, lp_cycles);
  endtask

  // a frequency change waits for the read VREF tracker's drain, like the others
  task automatic test_vref_freq_drain();
    localparam int HOLD = 40;
    logic [31:0] data;
    int count = 0;
    longint start_beats;
    wait_owner_none(1000);
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == 0, "VREF drain case not set up on set point 0");

    // busy is forced with the drain, as the tracker never drains while idle
    @(negedge clk);
    force dut.u_lp_freq.vref_busy = 1'b1;
    force dut.u_lp_freq.vref_drain_busy = 1'b1;
    start_beats = beats;
    dfi_frequency = 5'(FREQ_GOOD);
    dfi_init_start = 1'b1;
    while (count < HOLD) begin
      @(posedge clk);
      #1;
      count++;
      check(dut.cur_fsp == 0, "current set point changed while the read VREF tracker drains");
      check(!dut.meas_discard, "measurements discarded while the read VREF tracker drains");
    end
    check(beats == start_beats, "stream started while the read VREF tracker drains");

    @(negedge clk);
    release dut.u_lp_freq.vref_busy;
    release dut.u_lp_freq.vref_drain_busy;
    count = 0;
    while (dut.cur_fsp != NF - 1 && count < 8) begin
      @(posedge clk);
      #1;
      count++;
    end
    check(dut.cur_fsp == NF - 1 && count <= 2,
          $sformatf("set point changed %0d cycles after the read VREF drain ended", count));
    repeat (HOLD) @(posedge clk);
    @(negedge clk);
    dfi_init_start = 1'b0;
    count = 0;
    while (!dfi_init_complete && count < 2000) begin
      @(posedge clk);
      count++;
    end
    check(dfi_init_complete, "change after the read VREF drain did not complete");
    check(beats - start_beats == 3 * NL, $sformatf("change after the read VREF drain streamed %0d beats",
                                                   beats - start_beats));
    read_reg(`FMP_REG_STATUS, data);
    check(status_fsp(data) == NF - 1, "change behind the read VREF drain did not make the target current");
  endtask

  initial begin
    logic [31:0] data;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    dfi_ctrlupd_req = 1'b0;
    dfi_lp_ctrl_req = 1'b0;
    dfi_lp_ctrl_wakeup = '0;
    dfi_lp_data_req = 1'b0;
    dfi_lp_data_wakeup = '0;
    dfi_init_start = 1'b0;
    dfi_frequency = '0;
    rst_n = 1'b0;

    // the block runs from its random start until the synchronizer has taken the reset
    $assertoff(0, dut);
    fork
      begin
        repeat (3) @(posedge clk);
        $asserton(0, dut);
      end
    join_none
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    read_reg(`FMP_REG_STATUS, data);
    check(data[`FMP_STATUS_OWNER_LSB+:3] == `FMP_OWNER_FREQ, "owner after reset");
    check(!dfi_init_complete, "dfi_init_complete high after reset");

    // the last set point gets a valid record, set point 0 one word
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++) code_write(NF - 1, lane, group, word_of(NF - 1, lane, group));
    code_write(0, 0, 0, word_of(0, 0, 0));
    write_reg(`FMP_REG_FREQ_MAP, (32'(NF - 1) << (2 * FREQ_GOOD)) | (32'd0 << (2 * FREQ_INVALID)));
    write_reg(`FMP_REG_FREQ_VALID, (32'd1 << FREQ_GOOD) | (32'd1 << FREQ_INVALID));

    test_switch();
    test_init_done();
    test_lp_data();
    test_lp_ctrl_drain();
    test_lp_collision();
    test_freq();
    test_freq_behind_lp();
    test_selfrefresh();
    test_lp_hard_age();
    test_lp_stale_ack();
    test_lp_meas_due();
    test_lp_ctrl_long();
    test_lp_release_in_lane();
    test_freq_delta_wait();
    test_vref_gate();
    test_vref_freq_drain();

    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
