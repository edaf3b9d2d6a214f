  // no injected command and no new code beat in a cycle with request high and acknowledge low

  bit port_ack_check = 1'b0;
  bit port_phyupd_opened = 1'b0;
  bit port_phymstr_opened = 1'b0;
  bit port_ack_low_prev = 1'b0;
  longint port_ack_low_since = 0;
  longint port_beat_cycle = -1;
  longint port_run_start = -1;
  int port_beat_lane = -1;

  // Sampled at the falling edge, where every port already holds the value of the next rising edge, so
  // this check reports a command sent with the acknowledge low before the owned-window monitors do.
  always @(negedge clk) begin : port_ack_watch
    bit low;
    int lane;
    if (!rst_n) begin
      port_phyupd_opened = 1'b0;
      port_phymstr_opened = 1'b0;
      port_ack_low_prev = 1'b0;
      port_beat_cycle = -1;
    end else begin
      if (!dfi_phyupd_req) port_phyupd_opened = 1'b0;
      else if (dfi_phyupd_ack) port_phyupd_opened = 1'b1;
      if (!dfi_phymstr_req) port_phymstr_opened = 1'b0;
      else if (dfi_phymstr_ack) port_phymstr_opened = 1'b1;
      low = (dfi_phyupd_req && port_phyupd_opened && !dfi_phyupd_ack) ||
            (dfi_phymstr_req && port_phymstr_opened && !dfi_phymstr_ack);
      if (low && !port_ack_low_prev) port_ack_low_since = cyc;
      port_ack_low_prev = low;

      // the lane whose first beat came before the acknowledge fell may finish
      lane = (int'(m_code_channel) * NR + int'(m_code_rank)) * 2 + int'(m_code_byte);
      if (m_code_valid && !(lane == port_beat_lane && port_beat_cycle == cyc - 1)) port_run_start = cyc;
      if (port_ack_check && low && m_cmd_valid != '0)
        test_fail($sformatf("command (m_cmd_valid 0x%0h) in cycle %0d, %s high and its acknowledge low since cycle %0d",
                            m_cmd_valid, cyc, dfi_phyupd_req ? "dfi_phyupd_req" : "dfi_phymstr_req",
                            port_ack_low_since));
      if (port_ack_check && low && m_code_valid && port_run_start >= port_ack_low_since)
        test_fail($sformatf("beat of lane %0d group %0d in cycle %0d, %s high and its acknowledge low since cycle %0d",
                            lane, m_code_group, cyc, dfi_phyupd_req ? "dfi_phyupd_req" : "dfi_phymstr_req",
                            port_ack_low_since));
      if (m_code_valid) begin
        port_beat_lane = lane;
        port_beat_cycle = cyc;
      end
    end
  end

  // commands at the command port, on the lowest channel

  int port_osc_starts = 0;
  int port_osc_reads = 0;
  int port_reads = 0;
  longint port_last_osc_start = -1000;
  int port_read_gap = 0;
  int port_meas_requests = 0;
  int port_code_requests = 0;
  logic port_phyupd_prev = 1'b0;

  always @(posedge clk) begin : port_command_monitor
    logic [63:0] word;
    if (!rst_n) begin
      port_phyupd_prev <= 1'b0;
    end else begin
      port_phyupd_prev <= dfi_phyupd_req;
      if (dfi_phyupd_req && !port_phyupd_prev) begin
        if (dfi_phyupd_type == cfg_meas_type[1:0]) port_meas_requests++;
        else port_code_requests++;
      end
      if (m_cmd_valid[0]) begin
        word = m_cmd_data[`FMP_CMD_W-1:0];
        if (word[ENC_OP_LSB+:ENC_OP_W] == ENC_OSC_START && !word[ENC_RANK_BIT]) begin
          port_osc_starts++;
          port_last_osc_start = cyc;
        end
        if (word[ENC_OP_LSB+:ENC_OP_W] == ENC_OSC_READ && !word[ENC_RANK_BIT]) begin
          port_osc_reads++;
          port_read_gap = int'(cyc - port_last_osc_start);
        end
        if (word[ENC_OP_LSB+:ENC_OP_W] == ENC_READ) port_reads++;
      end
    end
  end

  // acknowledged ctrlupd windows that carried neither a beat nor a command

  bit port_ctrlupd_watch = 1'b0;
  int port_ctrlupd_windows = 0;
  int port_ctrlupd_empty = 0;
  int port_ctrlupd_work = 0;
  longint port_ctrlupd_rise = 0;
  logic port_ctrlupd_ack_prev = 1'b0;

  always @(posedge clk) begin : port_ctrlupd_monitor
    if (!rst_n) begin
      port_ctrlupd_ack_prev <= 1'b0;
    end else begin
      if (dfi_ctrlupd_ack && !port_ctrlupd_ack_prev) begin
        port_ctrlupd_work = 0;
        port_ctrlupd_rise = cyc;
      end
      if (dfi_ctrlupd_ack && (m_code_valid || m_cmd_valid != '0)) port_ctrlupd_work++;
      if (!dfi_ctrlupd_ack && port_ctrlupd_ack_prev && port_ctrlupd_watch) begin
        port_ctrlupd_windows++;
        if (port_ctrlupd_work == 0) begin
          port_ctrlupd_empty++;
          $display("port: ctrlupd window acknowledged in cycle %0d carried no beat and no command",
                   port_ctrlupd_rise);
        end
      end
      port_ctrlupd_ack_prev <= dfi_ctrlupd_ack;
    end
  end

  function automatic int port_plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task automatic port_current_fsp(output int current);
    logic [31:0] value;
    apb_read(`FMP_REG_STATUS, value);
    current = int'(value[`FMP_STATUS_CUR_FSP_LSB+:`FMP_STATUS_CUR_FSP_W]);
  endtask

  // firmware of the three trackers with the registers at their reset values

  task automatic port_slot(int slot, int start, int length);
    logic [31:0] value;
    value = '0;
    value[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = start[7:0];
    value[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = length[15:0];
    apb_write(`FMP_REG_SLOT + 4 * slot, value);
  endtask

  // the words of a set point as the measurement tests boot them
  task automatic port_write_codes(int fsp);
    logic [71:0] rd;
    logic [71:0] byte_codes;
    for (int k = 0; k < 9; k++) begin
      rd[8*k+:8] = 8'd128;
      byte_codes[8*k+:8] = 8'd64;
    end
    byte_codes[8*`FMP_BYTE_EDGE_OFFSET+:8] = MEAS_EDGE_OFFSET[7:0];
    byte_codes[8*`FMP_BYTE_RD_VREF+:8] = VREF_START[7:0];
    for (int l = 0; l < NL; l++) begin
      byte_codes[8*`FMP_BYTE_VREF_OFFSET+:8] = 8'(vref_monitor_offset(l));
      code_write(fsp[1:0], l[3:0], `FMP_GROUP_RD, rd);
      code_write(fsp[1:0], l[3:0], `FMP_GROUP_WR, rd);
      code_write(fsp[1:0], l[3:0], `FMP_GROUP_BYTE, byte_codes);
    end
  endtask

  task automatic port_firmware(int set_points);
    logic [31:0] value;
    phy.eye_width = 32.0;
    phy.edge_sigma = 1.25;
    phy.ramp = 0.0;
    phy.read_latency = 16;
    phy.clear_faults();
    for (int l = 0; l < NL; l++)
      for (int k = 0; k < 9; k++) phy.set_center(l, k, 128.0 + 0.001 * real'($urandom_range(1000, 0)) - 0.5);
    for (int c = 0; c < NC; c++) begin
      for (int r = 0; r < NR; r++) begin
        phy.load_pattern(c, r, 0, MEAS_PATTERN);
        phy.osc_delay[c][r] = OSC_DELAY_BASE;
        phy.osc_delay_ramp[c][r] = 0.0;
      end
    end
    phy.osc_run_cycles = int'(`FMP_OSC_RUN_CYCLES_RESET);
    phy.osc_sigma = 0.0;
    phy.osc_ramp_start = phy.cycle;
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;

    // command path, pattern, command table and slots
    meas_write64(`FMP_REG_RANK_MASK, ENC_RANK_MASK);
    meas_write64(`FMP_REG_RANK0_SEL, ENC_RANK0_SEL);
    meas_write64(`FMP_REG_RANK1_SEL, ENC_RANK1_SEL);
    meas_ind_write(`FMP_IND_PATTERN, 0, {24'd0, MEAS_PATTERN});
    meas_ind_write(`FMP_IND_CMDTAB, 0,
                   {13'd0, enc_entry(enc_read(0), MEAS_CAPTURE_GAP - 1, 1'b0, 1'b0, 1'b1, 0, 1'b1, 1'b0, 0)});
    meas_ind_write(`FMP_IND_CMDTAB, 1, {13'd0, enc_entry(enc_read(0), 0, 1'b1, 1'b0, 1'b1, 0, 1'b1, 1'b0, 0)});
    meas_ind_write(`FMP_IND_CMDTAB, OSC_ENTRY_START,
                   {13'd0, enc_entry(enc_osc_start(), 0, 1'b1, 1'b0, 1'b0, 0, 1'b1, 1'b0, 0)});
    meas_ind_write(`FMP_IND_CMDTAB, OSC_ENTRY_READ,
                   {13'd0, enc_entry(enc_osc_read(), 0, 1'b1, 1'b0, 1'b1, 0, 1'b1, 1'b0,
                                     int'(`FMP_KIND_OSC_COUNT))});
    meas_ind_write(`FMP_IND_CMDTAB, VREF_ENTRY,
                   {12'd0, enc_vertical(enc_entry(enc_read(0), MEAS_CAPTURE_GAP - 1, 1'b0, 1'b0, 1'b1, 0, 1'b1,
                                                  1'b0, int'(`FMP_KIND_PATTERN)))});
    meas_ind_write(`FMP_IND_CMDTAB, VREF_ENTRY + 1,
                   {12'd0, enc_vertical(enc_entry(enc_read(0), 0, 1'b1, 1'b0, 1'b1, 0, 1'b1, 1'b0,
                                                  int'(`FMP_KIND_PATTERN)))});
    port_slot(`FMP_SLOT_RDC_READ, 0, meas_slot_length);
    port_slot(`FMP_SLOT_OSC_START, OSC_ENTRY_START, OSC_START_LENGTH);
    port_slot(`FMP_SLOT_OSC_READ, OSC_ENTRY_READ, OSC_READ_LENGTH);
    port_slot(`FMP_SLOT_VREF_TRACK, VREF_ENTRY, VREF_SLOT_LENGTH);

    // frequency values 5 and 6 name set points 0 and 1
    for (int f = 0; f < set_points; f++) port_write_codes(f);
    if (set_points > 1) begin
      apb_write(`FMP_REG_FREQ_MAP, 32'h1 << (2 * 6));
      apb_write(`FMP_REG_FREQ_VALID, (32'h1 << 5) | (32'h1 << 6));
    end
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "initial code stream");

    apb_read(`FMP_REG_CTRL, value);
    value[`FMP_CTRL_INIT_DONE_LSB] = 1'b1;
    apb_write(`FMP_REG_CTRL, value);
    meas_wait_dfi_init();
  endtask

  function automatic logic [31:0] port_ctrl_trackers(logic [31:0] value, bit rdc, bit osc, bit vref);
    value[`FMP_CTRL_RDC_EN_LSB] = rdc;
    value[`FMP_CTRL_OSC_EN_LSB] = osc;
    value[`FMP_CTRL_VREF_EN_LSB] = vref;
    return value;
  endfunction

  // CTRL.BOOT_FSP naming a set point the build lacks

  localparam int PORT_ABSENT_FSP = 3;

  task automatic port_boot_fsp_absent();
    logic [31:0] value;
    logic [31:0] rdata;
    logic [71:0] word;
    bit refused;
    int current;
    int boot_fsp;
    longint start;
    set_watchdog(200000);
    if (NF > PORT_ABSENT_FSP)
      test_fail($sformatf("CTRL.BOOT_FSP names only set points of this build (NUM_FSP %0d)", NF));

    // every word of every set point, the eye 10 taps earlier than the codes
    meas_setup(128, 0.5, -10.0, 1'b0, 1'b0, 1'b0);
    for (int f = 1; f < NF; f++)
      for (int l = 0; l < NL; l++)
        for (int g = 0; g < 3; g++) code_write(f[1:0], l[3:0], g[1:0], upd_ref.pending[0][l][g]);
    wait_cycles(upd_ref.land_slack);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "initial code stream");

    // Refused, ignored or reduced are all legal outcomes of the write. The set point that the block
    // reports current must be one of the build, and the reference follows it.
    value = meas_ctrl_value(1'b0, 1'b0, 1'b0);
    value[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W] = PORT_ABSENT_FSP[1:0];
    apb_access(1'b1, `FMP_REG_CTRL, value, rdata, refused);
    port_current_fsp(current);
    apb_read(`FMP_REG_CTRL, rdata);
    $display("port: CTRL.BOOT_FSP %0d written (%s), CTRL reads 0x%08h, STATUS.CUR_FSP %0d", PORT_ABSENT_FSP,
             refused ? "refused" : "accepted", rdata, current);
    if (current >= NF)
      test_fail($sformatf("STATUS.CUR_FSP reads %0d after CTRL.BOOT_FSP %0d, the build has set points 0 to %0d",
                          current, PORT_ABSENT_FSP, NF - 1));
    if (current != upd_ref.current_fsp) upd_ref.set_current_fsp(current);

    // INIT_DONE and read-center tracking, still with the absent set point, then as CTRL reads back
    value = meas_ctrl_value(1'b1, 1'b1, 1'b0);
    value[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W] = PORT_ABSENT_FSP[1:0];
    apb_access(1'b1, `FMP_REG_CTRL, value, rdata, refused);
    boot_fsp = PORT_ABSENT_FSP;
    if (refused) begin
      apb_read(`FMP_REG_CTRL, rdata);
      boot_fsp = int'(rdata[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W]);
      value[`FMP_CTRL_BOOT_FSP_LSB+:`FMP_CTRL_BOOT_FSP_W] = boot_fsp[1:0];
      apb_write(`FMP_REG_CTRL, value);
    end
    rdc_ref.arm();
    phy.ramp_start = phy.cycle;
    meas_wait_dfi_init();
    port_current_fsp(current);
    if (current >= NF)
      test_fail($sformatf("STATUS.CUR_FSP reads %0d after INIT_DONE with CTRL.BOOT_FSP %0d, the build has %0d",
                          current, boot_fsp, NF));
    if (current != upd_ref.current_fsp) upd_ref.set_current_fsp(current);

    // random ctrlupd requests while the tracker pulls the codes toward the eye
    port_ctrlupd_watch = 1'b1;
    ctrl.background_gap_min = 100;
    ctrl.background_gap_max = 600;
    ctrl.background_ctrlupd = 1'b1;
    start = cyc;
    while (cyc - start < 30000) begin
      wait_cycles(512);
      port_current_fsp(current);
      if (current != upd_ref.current_fsp)
        test_fail($sformatf("STATUS.CUR_FSP reads %0d in cycle %0d, set point %0d was current after INIT_DONE",
                            current, cyc, upd_ref.current_fsp));
    end
    ctrl.background_ctrlupd = 1'b0;
    while (ctrl.ctrlupd_busy) @(posedge clk);

    // tracking off after the last measurement, every change delivered
    value[`FMP_CTRL_RDC_EN_LSB] = 1'b0;
    apb_write(`FMP_REG_CTRL, value);
    meas_wait_reg(`FMP_REG_STATUS, `FMP_STATUS_INJ_BUSY_MASK, 32'h0, 20000, "injector idle");
    for (int i = 0; i < 20000 && (dfi_phyupd_req || dfi_phymstr_req); i++) @(posedge clk);
    wait_cycles(64);
    wait_served(20000, "deltas of the read-center tracker");
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "every lane served");
    port_ctrlupd_watch = 1'b0;
    if (rdc_ref.errors > 0) test_fail(rdc_ref.first_error);
    $display("port: %0d read-center steps predicted, %0d applied, %0d clean measurements", rdc_ref.steps_total,
             rdc_ref.applied_total, rdc_ref.clean_measurements);
    if (rdc_ref.applied_total == 0) test_fail("no read-center step reached the PHY with the eye 10 taps early");

    // every word of every set point of the build, in both copies, and the current one at the PHY
    for (int f = 0; f < NF; f++)
      for (int l = 0; l < NL; l++)
        for (int g = 0; g < 3; g++) begin
          code_read(f[1:0], l[3:0], g[1:0], 1'b0, word);
          if (word !== upd_ref.pending[f][l][g])
            test_fail($sformatf("set point %0d lane %0d group %0d pending copy %h, expected %h", f, l, g, word,
                                upd_ref.pending[f][l][g]));
          code_read(f[1:0], l[3:0], g[1:0], 1'b1, word);
          if (word !== upd_ref.pending[f][l][g])
            test_fail($sformatf("set point %0d lane %0d group %0d active copy %h, expected %h", f, l, g, word,
                                upd_ref.pending[f][l][g]));
          if (f == upd_ref.current_fsp && phy.code_rf[l][g] !== upd_ref.pending[f][l][g])
            test_fail($sformatf("PHY lane %0d group %0d holds %h, set point %0d holds %h", l, g, phy.code_rf[l][g],
                                f, upd_ref.pending[f][l][g]));
        end
    upd_ref.check_delivered("end of test");

    // every acknowledged window carried work
    $display("port: %0d ctrlupd requests, %0d acknowledged windows, %0d without a beat or a command",
             ctrl.ctrlupd_requests, port_ctrlupd_windows, port_ctrlupd_empty);
    if (port_ctrlupd_windows == 0) test_fail("no ctrlupd window was acknowledged");
    if (port_ctrlupd_empty > 0)
      test_fail($sformatf("%0d of %0d acknowledged ctrlupd windows carried no beat and no command",
                          port_ctrlupd_empty, port_ctrlupd_windows));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value != 0) test_fail($sformatf("ERR_STATUS 0x%05h at the end, no error expected", value));
  endtask

  // acknowledge of a measurement phyupd dropped while the request is high

  // an interval register whose longest interval is its shortest
  function automatic logic [31:0] port_pinned(logic [31:0] reset_value, logic [31:0] max_mask, int max_lsb,
                                              int exponent);
    return (reset_value & ~max_mask) | (32'(exponent) << max_lsb);
  endfunction

  // step between the distances at which windows are cut from their acknowledge
  localparam int PORT_SWEEP_STEP = 23;

  task automatic port_meas_ack_cut();
    logic [31:0] value;
    logic [63:0] word;
    int windows;
    int cuts;
    int aimed;
    int k;
    int first_reads;
    int target_index;
    longint ack_cycle;
    longint read_at;
    longint cut_at;
    longint last_read;
    bit cut;
    set_watchdog(400000);
    port_firmware(1);
    upd_ref_paused = 1'b1;

    // A run of 64 cycles, so that a point of all three trackers fits the default measurement window, and
    // every interval held at its shortest, so that windows come often.
    apb_write(`FMP_REG_OSC_RUN, 32'd64);
    apb_write(`FMP_REG_MEAS_AGE_HARD, 32'd256);
    apb_write(`FMP_REG_RDC_INTERVAL, port_pinned(`FMP_RDC_INTERVAL_RESET, `FMP_RDC_INTERVAL_MAX_MASK,
                                                 `FMP_RDC_INTERVAL_MAX_LSB, `FMP_RDC_INTERVAL_MIN_RESET));
    apb_write(`FMP_REG_VREF_INTERVAL, port_pinned(`FMP_VREF_INTERVAL_RESET, `FMP_VREF_INTERVAL_MAX_MASK,
                                                  `FMP_VREF_INTERVAL_MAX_LSB, `FMP_VREF_INTERVAL_MIN_RESET));
    apb_write(`FMP_REG_OSC_INTERVAL, port_pinned(`FMP_OSC_INTERVAL_RESET, `FMP_OSC_INTERVAL_MAX_MASK,
                                                 `FMP_OSC_INTERVAL_MAX_LSB, `FMP_OSC_INTERVAL_MIN_RESET));
    meas_commit();
    apb_read(`FMP_REG_CTRL, value);
    apb_write(`FMP_REG_CTRL, port_ctrl_trackers(value, 1'b1, 1'b1, 1'b1));
    port_ack_check = 1'b1;

    // Odd windows are cut where the second read of a two-read sequence falls due, seven cycles after the
    // first, because entries 0 and 28 wait six cycles. Even windows are cut at a swept distance.
    windows = port_plusarg("PORT_WINDOWS", 24);
    cuts = 0;
    aimed = 0;
    for (int n = 0; n < windows; n++) begin
      while (!(dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0])) @(posedge clk);
      ack_cycle = cyc;
      k = 1 + (n / 2 * PORT_SWEEP_STEP) % 200;
      target_index = (n / 2) % (2 * NR);
      first_reads = 0;
      last_read = -1000;
      cut_at = -1;
      cut = 1'b0;
      while (dfi_phyupd_req && !cut) begin
        if (n % 2 == 0 && cyc == ack_cycle + k - 1) begin
          cut_at = ack_cycle + k;
          cut = 1'b1;
        end
        if (n % 2 == 1 && m_cmd_valid[0]) begin
          word = m_cmd_data[`FMP_CMD_W-1:0];
          if (word[ENC_OP_LSB+:ENC_OP_W] == ENC_READ) begin
            if (cyc - last_read != MEAS_CAPTURE_GAP) begin
              if (first_reads == target_index) read_at = cyc;
              first_reads++;
            end
            last_read = cyc;
          end
        end
        if (n % 2 == 1 && first_reads > target_index && cyc == read_at + MEAS_CAPTURE_GAP - 1) begin
          cut_at = read_at + MEAS_CAPTURE_GAP;
          cut = 1'b1;
        end
        if (cut) ctrl.cut_phyupd_ack();
        else @(posedge clk);
      end
      if (!cut) continue;
      cuts++;
      if (n % 2 == 1) aimed++;
      if (trace) $display("port: window acknowledged in cycle %0d cut from cycle %0d (k %0d)%s", ack_cycle, cut_at,
                          cut_at - ack_cycle, n % 2 == 1 ? ", a read due" : "");
      while (dfi_phyupd_req || dfi_phyupd_ack) @(posedge clk);
    end
    $display("port: %0d measurement windows, %0d cut, %0d of them in the cycle a read fell due", windows, cuts,
             aimed);
    $display("RESULT port_meas_windows_cut %0d", cuts);
    if (aimed < windows / 4) test_fail($sformatf("only %0d windows cut where a read fell due", aimed));

    // the trackers measure on in windows that are not cut
    first_reads = port_reads;
    k = port_osc_reads;
    for (int i = 0; i < 60000 && (port_reads - first_reads < 4 * NR || port_osc_reads == k); i++) @(posedge clk);
    if (port_reads - first_reads < 4 * NR || port_osc_reads == k)
      test_fail("measurements did not go on after the cut windows");
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (!value[`FMP_ERR_PROTOCOL]) test_fail("ERR_STATUS.PROTOCOL clear after acknowledges fell early");

    // tracking off, and every sequence ends
    apb_read(`FMP_REG_CTRL, value);
    apb_write(`FMP_REG_CTRL, port_ctrl_trackers(value, 1'b0, 1'b0, 1'b0));
    meas_wait_reg(`FMP_REG_STATUS, `FMP_STATUS_INJ_BUSY_MASK, 32'h0, 20000, "injector idle");
    for (int i = 0; i < 20000 && (dfi_phyupd_req || dfi_phymstr_req); i++) @(posedge clk);
    wait_cycles(64);
    if (phy.unknown_commands > 0) test_fail($sformatf("%0d commands the DRAM could not decode", phy.unknown_commands));
    port_ack_check = 1'b0;
  endtask

  // acknowledge of a training phymstr window dropped in the cycle of the restore's last beat

  task automatic port_restore_cut();
    int prog;
    int cost;
    int expected;
    int gap;
    int cut_beat;
    int beats;
    longint beat_cycle[$];
    longint cut_at;
    logic [31:0] value;
    logic [71:0] word;
    logic [71:0] copies[2];
    train_event_t events[$];
    set_watchdog(600000);
    prog = port_plusarg("PORT_PROGRAM", 0);
    if (prog == int'(`FMP_TRAIN_CA)) begin
      port_restore_cut_ca();
      return;
    end
    train_setup(1'b1);
    train_step = 4;
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256);
    meas_commit();

    // a whole run first, which gives the cycles of the restore beats
    train_ref.run();
    if (train_ref.train_err != 0)
      test_fail($sformatf("reference: lanes 0x%04h fail with open eyes", train_ref.train_err));
    expected = train_expected_beats();
    fork
      begin : beat_log
        forever begin
          @(posedge clk);
          if (m_code_valid && train_active) beat_cycle.push_back(cyc);
        end
      end
    join_none
    train_start(prog, train_lanes);
    train_wait_end(4 * cost + 20000);
    disable beat_log;
    if (beat_cycle.size() != expected)
      test_fail($sformatf("%0d beats in the whole run of program %0d, %0d expected", beat_cycle.size(), prog,
                          expected));
    train_check_results('0);
    train_sync_update_ref();
    gap = int'(beat_cycle[expected-1] - beat_cycle[expected-2]);
    $display("port: program %0d, %0d beats, the last restore beat %0d cycles after the one before", prog, expected,
             gap);

    // the same program again, its acknowledge first low in the cycle of the last restore beat
    cut_beat = port_plusarg("PORT_CUT_BEAT", expected);
    train_prepare(prog, train_lanes);
    train_ref.abort();
    if (prog == 3) for (int r = 0; r < NR; r++) train_ref.vref_unknown(r, 1'b1);
    train_expected_events(1'b0, events);
    apb_write(`FMP_REG_ERR_STATUS, 32'hffff_ffff);
    port_ack_check = 1'b1;
    beats = 0;
    cut_at = -1;
    train_start(prog, train_lanes);
    while (beats < cut_beat - 1) begin
      @(posedge clk);
      if (m_code_valid && train_active) beats++;
    end
    repeat (gap - 1) @(posedge clk);
    if (!dfi_phymstr_req || !dfi_phymstr_ack) test_fail("no phymstr window open before the last restore beat");
    cut_at = cyc + 1;
    ctrl.cut_phymstr_ack();
    train_wait_end(4 * cost + 20000);
    $display("port: acknowledge low from cycle %0d, %0d of %0d beats sent", cut_at, train_beats, expected);
    if (train_events.size() != events.size())
      test_fail($sformatf("%0d training sequences played, %0d expected without the restore VREF_WRITE",
                          train_events.size(), events.size()));

    // The saved words go out again in a later window. Their read VREF can differ from the sweep's by
    // any number of codes, so the step check of the read VREF starts over.
    for (int l = 0; l < NL; l++) inv.vref_rebase(l);
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 3 * cfg_age_hard, "saved words served");
    for (int i = 0; i < 20000 && (dfi_phyupd_req || dfi_phymstr_req); i++) @(posedge clk);
    wait_cycles(16);
    port_ack_check = 1'b0;
    for (int l = 0; l < NL; l++)
      for (int g = 0; g < 3; g++) begin
        code_read(train_fsp[1:0], l[3:0], g[1:0], 1'b0, copies[0]);
        code_read(train_fsp[1:0], l[3:0], g[1:0], 1'b1, copies[1]);
        word = phy.code_rf[l][g];
        if (word !== copies[0] || word !== copies[1])
          test_fail($sformatf("PHY lane %0d group %0d holds %h, pending copy %h, active copy %h", l, g, word,
                              copies[0], copies[1]));
      end
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (!value[`FMP_ERR_PROTOCOL]) test_fail("ERR_STATUS.PROTOCOL clear after the acknowledge fell");
    rev_train_check(32'h1 << `FMP_ERR_PROTOCOL);

    // program 3 never played its restore VREF_WRITE
    if (prog == 3)
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++) begin
          value = train_ch_en[c] ? train_ref.vref_points[train_ref.vref_points.size()-1] : train_ref.dram_vref[c][r];
          if (int'(phy.mode_reg[c][r][TRAIN_VREF_MR]) != int'(value))
            test_fail($sformatf("DRAM VREF channel %0d rank %0d: %0d, expected %0d from the last sweep point", c, r,
                                phy.mode_reg[c][r][TRAIN_VREF_MR], value));
        end
    train_sync_update_ref();
    train_finish();
  endtask

  // program 5 on every channel, with the beats of its CA and CS sweeps and of its restore counted on the
  // code bus, one CA word per taking channel and point
  task automatic port_restore_cut_ca();
    logic [71:0] saved[4];
    logic [71:0] copies[2];
    logic [95:0] entry;
    logic [31:0] value;
    logic [15:0] lanes;
    longint beat_cycle[$];
    longint window_end;
    longint cut_at;
    int points;
    int expected;
    int cost;
    int gap;
    int beats;
    ca_setup(CA_WIDE, 1);
    ca_expect_clean = 1'b0;
    lanes = 16'((32'h1 << NL) - 1);
    ca_abs_step = 2;
    points = (ca_abs_last - ca_abs_first) / ca_abs_step + 1;
    expected = (2 * points + 1) * NC;
    cost = NR * (ca_len_enter + 3) + 2 * points * (NC + NR * (ca_len_pattern + 3) + 8) + NC + 8 +
        NR * (ca_len_exit + 3);
    apb_write(`FMP_REG_TRAIN_RANGE, train_sweep_reg(ca_abs_first, ca_abs_last, ca_abs_step));
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256);
    meas_commit();

    // a whole run first, which gives the cycles of the restore beats
    ca_fw_program = 1'b1;
    fork
      begin : ca_beat_log
        forever begin
          @(posedge clk);
          if (m_code_valid && m_code_group == `FMP_GROUP_CA) beat_cycle.push_back(cyc);
        end
      end
    join_none
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(int'(`FMP_TRAIN_CA), lanes));
    meas_wait_reg(`FMP_REG_TRAIN_CTRL, `FMP_TRAIN_CTRL_START_MASK, 32'h0, 4 * cost + 20000, "end of program 5");
    ca_wait_idle(20000);
    disable ca_beat_log;
    if (beat_cycle.size() != expected)
      test_fail($sformatf("%0d CA beats in the whole run of program 5, %0d expected", beat_cycle.size(), expected));
    ca_expect(`FMP_REG_TRAIN_ERR, 32'hffff, 32'h0, "TRAIN_ERR after the whole run");
    gap = int'(beat_cycle[expected-1] - beat_cycle[expected-2]);
    $display("port: program 5, %0d beats, the last restore beat %0d cycles after the one before", expected, gap);

    // the same program again, its acknowledge first low in the cycle of the last restore beat
    for (int c = 0; c < NC; c++) saved[c] = ca_ref.pending[ca_ref.current_fsp][c];
    apb_write(`FMP_REG_ERR_STATUS, 32'hffff_ffff);
    port_ack_check = 1'b1;
    beats = 0;
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(int'(`FMP_TRAIN_CA), lanes));
    while (beats < expected - 1) begin
      @(posedge clk);
      if (m_code_valid && m_code_group == `FMP_GROUP_CA) beats++;
    end
    repeat (gap - 1) @(posedge clk);
    if (!dfi_phymstr_req || !dfi_phymstr_ack) test_fail("no phymstr window open before the last restore beat");
    cut_at = cyc + 1;
    ctrl.cut_phymstr_ack();
    while (dfi_phymstr_req) @(posedge clk);
    window_end = cyc;

    // the ranks stay in command-bus training, and the saved words go back to the pending copy
    for (int c = 0; c < NC; c++) begin
      ca_running[c] = 1'b0;
      ca_end_pending[c] = 0;
      ca_ref.window_lost(ca_ref.current_fsp, c, saved[c], window_end);
    end
    ca_fw_program = 1'b0;
    $display("port: acknowledge low from cycle %0d, request low in cycle %0d", cut_at, window_end);
    meas_wait_reg(`FMP_REG_TRAIN_CTRL, `FMP_TRAIN_CTRL_START_MASK, 32'h0, 20000, "end of program 5");

    // the saved words go out again at once, so the PHY and both copies agree
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_CA_STATE, 32'hffff_ffff, 32'h0, 4000, "saved CA words served");
    for (int i = 0; i < 20000 && (dfi_phyupd_req || dfi_phymstr_req); i++) @(posedge clk);
    wait_cycles(16);
    port_ack_check = 1'b0;
    for (int c = 0; c < NC; c++) begin
      ca_word_read(ca_ref.current_fsp, c, 1'b0, copies[0]);
      ca_word_read(ca_ref.current_fsp, c, 1'b1, copies[1]);
      if (phy.ca_word[c] !== copies[0] || phy.ca_word[c] !== copies[1])
        test_fail($sformatf("PHY CA word of channel %0d %h, pending copy %h, active copy %h", c, phy.ca_word[c],
                            copies[0], copies[1]));
      if (copies[0] !== saved[c])
        test_fail($sformatf("CA word of channel %0d %h after the lost window, saved %h", c, copies[0], saved[c]));
    end

    // the program ends as an abort with the CA mode unknown
    value = '0;
    for (int c = 0; c < NC; c++) value[ca_ref.lane_of(c)] = 1'b1;
    ca_expect(`FMP_REG_TRAIN_ERR, 32'hffff, value, "TRAIN_ERR after the lost window");
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (!value[`FMP_ERR_TRAIN] || !value[`FMP_ERR_PROTOCOL])
      test_fail($sformatf("ERR_STATUS 0x%05h after the lost window, TRAIN and PROTOCOL expected", value));
    for (int c = 0; c < NC; c++)
      for (int k = 0; k < 3; k++) begin
        meas_ind_read(`FMP_IND_RESULTS, ca_ref.current_fsp * 64 + ca_ref.lane_of(c) * 4 + k, entry);
        if (entry[71:0] !== (k == 2 ? ca_ref.status_word(c, 1'b1) : 72'd0))
          test_fail($sformatf("results channel %0d word %0d %h, expected %h", c, k, entry[71:0],
                              k == 2 ? ca_ref.status_word(c, 1'b1) : 72'd0));
      end
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.ca_mode[c][r] = 1'b0;
    if (ca_ref.errors > 0) test_fail(ca_ref.first_error);
  endtask

  // asynchronous assertion of the reset at the outputs

  // the outputs of the block
  wire [`FMP_CH_W+`FMP_RANK_W+`FMP_BYTE_W+`FMP_GROUP_SEL_W+`FMP_GROUP_W:0] port_code_outputs =
      {m_code_valid, m_code_channel, m_code_rank, m_code_byte, m_code_group, m_code_data};
  wire [NC*(3+`FMP_CMD_W+`FMP_WRDATA_W)-1:0] port_cmd_outputs =
      {m_cmd_valid, m_cmd_data, m_cmd_vertical, m_cmd_wrdata_valid, m_cmd_wrdata};
  wire [34:0] port_apb_outputs = {s_apb_prdata, s_apb_pready, s_apb_pslverr, irq};
  wire [`FMP_PHYUPD_TYPE_W+6:0] port_dfi_outputs =
      {dfi_phyupd_req, dfi_phyupd_type, dfi_ctrlupd_ack, dfi_phymstr_req, dfi_lp_ctrl_ack, dfi_lp_data_ack,
       dfi_init_complete};

  typedef struct packed {
    logic [34:0] apb;
    logic [`FMP_PHYUPD_TYPE_W+6:0] dfi;
    logic [`FMP_CH_W+`FMP_RANK_W+`FMP_BYTE_W+`FMP_GROUP_SEL_W+`FMP_GROUP_W:0] code;
    logic [NC*(3+`FMP_CMD_W+`FMP_WRDATA_W)-1:0] cmd;
  } port_outputs_t;

  function automatic port_outputs_t port_sample();
    port_outputs_t now;
    now.apb = port_apb_outputs;
    now.dfi = port_dfi_outputs;
    now.code = port_code_outputs;
    now.cmd = port_cmd_outputs;
    return now;
  endfunction

  function automatic string port_changes(port_outputs_t earlier, port_outputs_t later);
    string text;
    text = "";
    if (earlier.apb[34:3] !== later.apb[34:3])
      text = {text, $sformatf(" s_apb_prdata %h to %h", earlier.apb[34:3], later.apb[34:3])};
    if (earlier.apb[2] !== later.apb[2])
      text = {text, $sformatf(" s_apb_pready %b to %b", earlier.apb[2], later.apb[2])};
    if (earlier.apb[1] !== later.apb[1])
      text = {text, $sformatf(" s_apb_pslverr %b to %b", earlier.apb[1], later.apb[1])};
    if (earlier.apb[0] !== later.apb[0]) text = {text, $sformatf(" irq %b to %b", earlier.apb[0], later.apb[0])};
    if (earlier.dfi !== later.dfi) text = {text, $sformatf(" DFI outputs %b to %b", earlier.dfi, later.dfi)};
    if (earlier.code !== later.code) text = {text, " code bus"};
    if (earlier.cmd !== later.cmd) text = {text, " command port"};
    return text;
  endfunction

  // rst_n falls lead time units before the rising edge at which the APB bridge takes the answer of an
  // access in its last access cycle
  localparam int PORT_PERIOD = 10;

  task automatic port_reset_in_access(bit write, logic [15:0] addr, logic [31:0] data, int lead, string where);
    port_outputs_t earlier;
    port_outputs_t later;
    logic [31:0] rdata;
    bit changed;
    time fell;
    time moved;
    port_outputs_t idle;
    idle = '0;

    // the access, up to its last access cycle
    traffic_stop = 1'b1;
    apb_take();
    apb_active = 1'b1;
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    repeat (PORT_PERIOD - 1 - lead) #1;
    if (!s_apb_pready) test_fail($sformatf("%s: pready low in the first access cycle of 0x%04h", where, addr));

    // the fall, then nothing may move before the edge
    earlier = port_sample();
    fell = $time;
    reset_active = 1'b1;
    rst_n = 1'b0;
    changed = 1'b0;
    fork
      begin
        fork
          begin
            @(port_apb_outputs or port_dfi_outputs or port_code_outputs or port_cmd_outputs);
            changed = 1'b1;
            moved = $time;
          end
          @(posedge clk);
        join_any
        disable fork;
      end
    join
    later = port_sample();
    if (changed)
      test_fail($sformatf("%s: rst_n fell %0d time units before a rising edge, outputs changed %0t after the fall:%s",
                          where, lead, moved - fell, port_changes(earlier, later)));
    if (later !== earlier)
      test_fail($sformatf("%s: outputs changed before the rising edge after rst_n fell:%s", where,
                          port_changes(earlier, later)));

    // so the bridge takes the whole answer at this edge
    rdata = s_apb_prdata;
    if (!s_apb_pready || s_apb_pslverr)
      test_fail($sformatf("%s: pready %b pslverr %b at the edge that ends the access to 0x%04h", where, s_apb_pready,
                          s_apb_pslverr, addr));
    if (!write && rdata !== data)
      test_fail($sformatf("%s: read of 0x%04h completed with 0x%08h, the register holds 0x%08h", where, addr, rdata,
                          data));
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_active = 1'b0;

    // the edge above is R; pready, pslverr and prdata are low from R + 2, every other output from R + 3
    repeat (2) @(posedge clk);
    if (s_apb_pready || s_apb_pslverr || s_apb_prdata != '0)
      test_fail($sformatf("%s: APB outputs not low in cycle R + 2 of the reset:%s", where,
                          port_changes(idle, port_sample())));
    @(posedge clk);
    if (s_apb_pready || dfi_phyupd_req || dfi_ctrlupd_ack || dfi_phymstr_req || dfi_lp_ctrl_ack || dfi_lp_data_ack ||
        dfi_init_complete || m_code_valid || m_cmd_valid != '0 || m_cmd_wrdata_valid != '0 || irq)
      test_fail($sformatf("%s: outputs not idle in cycle R + 3 of the reset:%s", where,
                          port_changes(idle, port_sample())));
    repeat (4) @(posedge clk);

    // release, and an access in the first cycle after it
    upd_ref.reset_all();
    ca_reset_seen();
    limits_reset();
    limits_settled();
    rst_n <= 1'b1;
    reset_active = 1'b0;
    apb_give();
    fork
      apb_read(`FMP_REG_ID, rdata);
      ctrl.pulse_phyupd_ack();
    join
    if (rdata !== `FMP_ID_RESET)
      test_fail($sformatf("%s: ID reads 0x%08h in the first access after reset", where, rdata));
    apb_read(addr, rdata);
    if (addr == `FMP_REG_ERR_IRQ_EN && rdata !== 32'h0)
      test_fail($sformatf("%s: ERR_IRQ_EN reads 0x%08h after reset", where, rdata));
    apb_read(`FMP_REG_CTRL, rdata);
    if (rdata !== (`FMP_CTRL_RESET_FIXED | meas_ch_en()))
      test_fail($sformatf("%s: CTRL reads 0x%08h after reset", where, rdata));
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK, `FMP_OWNER_FREQ, {where, ": owner FREQ after reset"});
    expect_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 0, {where, ": lanes clean after reset"});
    if (dfi_init_complete) test_fail($sformatf("%s: dfi_init_complete high after reset", where));
    apb_write(`FMP_REG_ERR_STATUS, 32'hffff_ffff);
    $display("port: %s: rst_n fell %0d time units before the edge that ends the %s", where, lead,
             write ? "write" : "read");
  endtask

  // traffic before each reset: initialization left, irq high, code writes
  task automatic port_reset_setup();
    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    wait_served(8192, "boot");
    apb_write(`FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL);
    ctrl.pulse_phyupd_ack();
    wait_cycles(4);
    if (!irq) test_fail("irq low with ERR_STATUS.PROTOCOL set and enabled");
  endtask

  task automatic port_reset_async();
    set_watchdog(200000);

    // a read in a phyupd request, with the acknowledge still to come
    port_reset_setup();
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 40;
    code_write(upd_ref.current_fsp, random_lane(), 0, random_word());
    while (!dfi_phyupd_req) @(posedge clk);
    port_reset_in_access(1'b0, `FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL, 3, "read in a phyupd request");

    // a write and a read in a code stream
    ctrl.phyupd_mode = CTRL_RANDOM;
    port_reset_setup();
    dirty_all_lanes();
    while (!m_code_valid) @(posedge clk);
    port_reset_in_access(1'b1, `FMP_REG_ERR_IRQ_EN, 32'h1, 3, "write in a code stream");
    port_reset_setup();
    dirty_all_lanes();
    while (!m_code_valid) @(posedge clk);
    port_reset_in_access(1'b0, `FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL, 1, "read in a code stream");

    // a write late in the cycle of a phyupd request
    port_reset_setup();
    ctrl.phyupd_mode = CTRL_FIXED;
    code_write(upd_ref.current_fsp, random_lane(), 2, random_word());
    while (!dfi_phyupd_req) @(posedge clk);
    port_reset_in_access(1'b1, `FMP_REG_ERR_IRQ_EN, 32'h1, 7, "write in a phyupd request");
    ctrl.phyupd_mode = CTRL_RANDOM;

    // the block works again
    traffic_stop = 1'b0;
    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    traffic(20, 100);
    upd_finish(8192);
  endtask

  // the measurement phyupd with every timer and threshold at its reset value

  localparam int PORT_MEAS_CYCLES = 20000;

  // need of a point of the enabled trackers after a discarded run, from the table of the measurement path
  function automatic int port_point_need(bit rdc, bit vref);
    int need;
    need = NR * (OSC_START_LENGTH + 3 + OSC_READ_LENGTH + 3) + int'(`FMP_OSC_RUN_CYCLES_RESET) + 12;
    if (rdc) need += NR * meas_slot_length + 12;
    if (vref) need += NR * VREF_SLOT_LENGTH + 12;
    return need;
  endfunction

  // measurement phyupd requests allowed: one per due point, and one more for each event that can take a
  // raised request back
  function automatic int port_request_bound(longint cycles, int exponent, int events);
    return int'(cycles >> exponent) + 1 + events;
  endfunction

  // After a discarded run the next oscillator read-back on channel 0 rank 0 reads a run started in its own
  // window, at least OSC_RUN cycles after the start.
  task automatic port_wait_fresh_run(int window, string what);
    int target;
    longint start;
    target = port_osc_reads + 1;
    start = cyc;
    while (port_osc_reads < target && cyc - start < PORT_MEAS_CYCLES) @(posedge clk);
    if (port_osc_reads < target)
      test_fail($sformatf("%s: no oscillator read-back in %0d cycles, %0d measurement phyupd requests since the enable",
                          what, PORT_MEAS_CYCLES, port_meas_requests));
    if (port_read_gap < int'(`FMP_OSC_RUN_CYCLES_RESET) || port_read_gap >= window)
      test_fail($sformatf("%s: read-back %0d cycles after its OSC_START, OSC_RUN %0d and a window of %0d", what,
                          port_read_gap, `FMP_OSC_RUN_CYCLES_RESET, window));
    while (dfi_phyupd_req || dfi_phymstr_req) @(posedge clk);
  endtask

  task automatic port_default_meas();
    int trackers;
    int exponent;
    int window;
    int meas_type;
    int events;
    int acked;
    longint start;
    int bound;
    logic [31:0] value;
    set_watchdog(400000);
    trackers = port_plusarg("PORT_TRACKERS", 1);
    meas_type = int'(`FMP_PHYUPD_SEL_MEAS_TYPE_RESET);
    window = int'(`FMP_T_PHYUPD_TYPE_CYCLES_RESET_VEC >> (16 * meas_type)) & 16'hffff;
    exponent = int'(`FMP_OSC_INTERVAL_MIN_RESET);
    if (trackers > 1) begin
      if (int'(`FMP_RDC_INTERVAL_MIN_RESET) < exponent) exponent = int'(`FMP_RDC_INTERVAL_MIN_RESET);
      if (int'(`FMP_VREF_INTERVAL_MIN_RESET) < exponent) exponent = int'(`FMP_VREF_INTERVAL_MIN_RESET);
    end
    $display("port: T_PHYUPD_TYPE%0d %0d cycles, OSC_RUN %0d, a point after a discarded run needs %0d", meas_type,
             window, `FMP_OSC_RUN_CYCLES_RESET, port_point_need(trackers > 1, trackers > 1));

    // both set points, then the trackers on, the oscillator drifting so that its interval stays short
    port_firmware(2);
    upd_ref_paused = 1'b1;
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 4096.0;
    phy.osc_ramp_start = phy.cycle;
    apb_read(`FMP_REG_CTRL, value);
    apb_write(`FMP_REG_CTRL, port_ctrl_trackers(value, trackers > 1, 1'b1, trackers > 1));
    start = cyc;
    port_meas_requests = 0;
    port_code_requests = 0;
    events = 0;
    wait_cycles(PORT_MEAS_CYCLES);
    while (dfi_phyupd_req || dfi_phyupd_ack) @(posedge clk);
    bound = port_request_bound(cyc - start, exponent, events);
    $display("port: %0d measurement phyupd requests and %0d oscillator read-backs in the first %0d cycles",
             port_meas_requests, port_osc_reads, cyc - start);
    if (port_meas_requests > bound || port_osc_reads < 2)
      test_fail($sformatf({"%0d measurement phyupd requests and %0d oscillator read-backs in %0d cycles from the ",
                           "enable, at most %0d requests (due points of 2^%0d) and 2 read-backs expected"},
                          port_meas_requests, port_osc_reads, cyc - start, bound, exponent));

    // a residency discards the open run
    acked = ctrl.lp_acked;
    for (int i = 0; i < 40 && ctrl.lp_acked == acked; i++) begin
      ctrl.lp_request(1'b1, 1'b1, 4'd0, 200);
      wait_cycles(16);
    end
    if (ctrl.lp_acked == acked) test_fail("no low-power request acknowledged");
    events++;
    $display("port: low power at cycle %0d, %0d oscillator starts and %0d read-backs so far", cyc, port_osc_starts,
             port_osc_reads);
    port_wait_fresh_run(window, "after the residency");

    // so does a frequency change
    while (dfi_phyupd_req || dfi_phyupd_ack) @(posedge clk);
    ctrl.freq_change(5'd6, 40);
    events++;
    if (ctrl.freq_timeouts != 0 || ctrl.freq_refused != 0)
      test_fail("the frequency change to set point 1 did not complete");
    $display("port: frequency change at cycle %0d", cyc);
    port_wait_fresh_run(window, "after the frequency change");
    wait_cycles(PORT_MEAS_CYCLES / 2);

    // one measurement phyupd per due point
    while (dfi_phyupd_req || dfi_phyupd_ack) @(posedge clk);
    bound = port_request_bound(cyc - start, exponent, events);
    $display("port: %0d measurement and %0d code-batch phyupd requests in %0d cycles, %0d oscillator read-backs",
             port_meas_requests, port_code_requests, cyc - start, port_osc_reads);
    $display("RESULT port_meas_requests_%0d %0d", trackers, port_meas_requests);
    if (port_meas_requests > bound)
      test_fail($sformatf("%0d measurement phyupd requests in %0d cycles, at most %0d due points with interval 2^%0d",
                          port_meas_requests, cyc - start, bound, exponent));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value & ((32'h1 << `FMP_ERR_MEAS_TIMEOUT) | (32'h1 << `FMP_ERR_SEQ_OVERRUN) | (32'h1 << `FMP_ERR_RD_RETURN)))
      test_fail($sformatf("ERR_STATUS 0x%05h", value));
    if (phy.unknown_commands > 0) test_fail($sformatf("%0d commands the DRAM could not decode", phy.unknown_commands));
  endtask

  // one-edge reset pulses

  // rst_n falls this many time units before the edge that samples it low
  localparam int PORT_PULSE_LEAD = 3;
  // cycles after the pulse in which returns of commands sent before the reset arrive
  localparam int PORT_PULSE_DRAIN = 64;

  bit port_pulse_quiet = 1'b0;

  // no output leaves its reset value until firmware writes again
  always @(posedge clk) begin : port_pulse_watch
    if (port_pulse_quiet && rst_n &&
        (m_code_valid || m_cmd_valid != '0 || dfi_phyupd_req || dfi_phymstr_req || dfi_ctrlupd_ack ||
         dfi_lp_ctrl_ack || dfi_lp_data_ack || dfi_init_complete || irq))
      test_fail($sformatf("outputs left their reset values in cycle %0d after a one-edge reset in cycle %0d:%s", cyc,
                          reset_pulse_cycle, port_changes('0, port_sample())));
  end

  // The pulse, with an ERR_IRQ_EN read whose setup phase is in cycle R + 1. Q is R + 1, so the read waits
  // in its access phase through cycles R + 2 and R + 3 and is answered in cycle R + 4 with the reset
  // value. Then registers at their reset values, and returns of commands sent before the reset.
  task automatic port_pulse_reset(string where);
    logic [31:0] rdata;
    logic [31:0] value;
    longint access;
    longint done;
    longint edge_r;
    fork
      tb_reset_pulse(PORT_PULSE_LEAD);
      begin
        @(reset_pulse_edge);
        apb_read(`FMP_REG_ERR_IRQ_EN, rdata);
        access = apb_access_cycle;
        done = apb_done_cycle;
      end
    join
    edge_r = reset_pulse_cycle;
    port_pulse_quiet = 1'b1;
    $display("port: %s: rst_n low at the edge of cycle %0d only, ERR_IRQ_EN read from cycle %0d answered in %0d",
             where, edge_r, access - 1, done);
    if (access != edge_r + 2 || done != edge_r + 4)
      test_fail($sformatf({"%s: read with its setup phase in cycle R + 1 (R %0d) had its first access cycle at ",
                           "R + %0d and was answered at R + %0d, R + 2 and Q + 3 = R + 4 expected"}, where, edge_r,
                          access - edge_r, done - edge_r));
    if (rdata !== `FMP_ERR_IRQ_EN_RESET)
      test_fail($sformatf("%s: ERR_IRQ_EN read across the reset returned 0x%08h", where, rdata));

    apb_read(`FMP_REG_CTRL, value);
    if (value !== (`FMP_CTRL_RESET_FIXED | meas_ch_en()))
      test_fail($sformatf("%s: CTRL reads 0x%08h after the reset", where, value));
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK | `FMP_STATUS_TRAIN_BUSY_MASK | `FMP_STATUS_INJ_BUSY_MASK,
               `FMP_STATUS_RESET, {where, ": STATUS owner and busy bits after the reset"});
    expect_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, `FMP_LANE_STATE_RESET, {where, ": LANE_STATE after the reset"});
    expect_reg(`FMP_REG_TRAIN_CTRL, 32'hffff_ffff, `FMP_TRAIN_CTRL_RESET, {where, ": TRAIN_CTRL after the reset"});
    expect_reg(`FMP_REG_TRAIN_ERR, 32'hffff_ffff, `FMP_TRAIN_ERR_RESET, {where, ": TRAIN_ERR after the reset"});
    expect_reg(`FMP_REG_VREF_STATUS, 32'hffff_ffff, `FMP_VREF_STATUS_RESET, {where, ": VREF_STATUS after the reset"});
    expect_reg(`FMP_REG_T_PHYMSTR_WINDOW, 32'hffff_ffff, `FMP_T_PHYMSTR_WINDOW_RESET,
               {where, ": T_PHYMSTR_WINDOW after the reset"});

    // Reads sent in cycles R + 1 and R + 2 come back to a block that holds no tag for them. Only
    // RD_RETURN may be set by them.
    while (cyc - edge_r < PORT_PULSE_DRAIN) @(posedge clk);
    apb_read(`FMP_REG_ERR_STATUS, value);
    if ((value & ~`FMP_ERR_STATUS_RD_RETURN_MASK) != `FMP_ERR_STATUS_RESET)
      test_fail($sformatf("%s: ERR_STATUS 0x%05h after the reset", where, value));
    apb_write(`FMP_REG_ERR_STATUS, 32'hffff_ffff);
    port_pulse_quiet = 1'b0;
  endtask

  // A training program on every lane (4 unless +PORT_PROGRAM names another of 0 to 4) in a phymstr
  // window that holds it, reset by a one-edge pulse while its sequences play in the acknowledged window.
  // Firmware brings the block up and runs the same program again, which the reference checks.
  task automatic port_reset_pulse_train();
    int prog;
    int cost;
    int target;
    longint start;
    logic [31:0] value;
    set_watchdog(600000);
    prog = port_plusarg("PORT_PROGRAM", 4);
    if (prog < 0 || prog >= int'(`FMP_TRAIN_CA))
      test_fail($sformatf("+PORT_PROGRAM=%0d, programs 0 to 4 only", prog));
    port_pulse_train_setup(prog, cost);
    apb_read(`FMP_REG_ERR_IRQ_EN, value);
    if (value == `FMP_ERR_IRQ_EN_RESET) test_fail("ERR_IRQ_EN at its reset value before the reset");

    // a third of the sweep played in the acknowledged window
    target = train_ref.sequences(train_slot_of(prog)) * NR / 3;
    train_start(prog, train_lanes);
    start = cyc;
    while (!(dfi_phymstr_req && dfi_phymstr_ack && train_events.size() >= target)) begin
      if (cyc - start > 4 * cost + 20000) test_fail($sformatf("%0d sequences of program %0d not played", target, prog));
      @(posedge clk);
    end
    $display("port: program %0d, %0d of %0d sequences played in the phymstr window at cycle %0d", prog,
             train_events.size(), train_ref.sequences(train_slot_of(prog)) * NR, cyc);
    port_pulse_reset($sformatf("program %0d", prog));
    train_active = 1'b0;
    upd_ref_paused = 1'b0;

    // firmware again, and the same program from its start
    for (int f = 0; f < 4; f++)
      for (int l = 0; l < 16; l++)
        for (int g = 0; g < 3; g++) train_written[f][l][g] = 1'b0;
    port_pulse_train_setup(prog, cost);
    train_phymstr_raised = 0;
    train_stray_commands = 0;
    train_start(prog, train_lanes);
    train_wait_end(4 * cost + 20000);
    $display("port: program %0d again, %0d sequences, %0d beats in the window", prog, train_events.size(),
             train_window_beats);
    train_check_events(1'b0);
    if (train_window_beats != train_expected_beats())
      test_fail($sformatf("%0d beats in the phymstr window, %0d expected", train_window_beats, train_expected_beats()));
    if (train_phymstr_raised != 1)
      test_fail($sformatf("%0d phymstr requests for one program after the reset", train_phymstr_raised));
    train_check_results('0);
    train_sync_update_ref();
    apb_read(`FMP_REG_LANE_STATE, value);
    if (value != 0) test_fail($sformatf("LANE_STATE 0x%08h after the restore", value));
    train_finish();
  endtask

  // the block up with the training firmware, the program's sweep fitted to the phymstr window
  task automatic port_pulse_train_setup(int prog, output int cost);
    train_setup(1'b1);
    train_step = 4;
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256);
    meas_commit();
    train_ref.run();
    if (train_ref.train_err != 0)
      test_fail($sformatf("reference: lanes 0x%04h fail with open eyes", train_ref.train_err));
  endtask

  // cycles of tracking after the reset
  localparam int PORT_PULSE_TRAFFIC = 12000;

  // the block up with the firmware of all three trackers, tracking on, the oscillator measured every
  // 2^10 cycles with a fast filter so that it steps within the run
  task automatic port_pulse_meas_setup();
    osc_coef = 'h8000;
    osc_min = 10;
    osc_max = 10;
    osc_setup();
    vref_firmware();
    osc_enable(1'b1);
  endtask

  // All three trackers, reset by a one-edge pulse while read-center sequences play in an acknowledged
  // measurement window. Tracking set up again runs against the references.
  task automatic port_reset_pulse_meas();
    logic [31:0] value;
    logic [63:0] word;
    longint start;
    int vref_before;
    int lane;
    set_watchdog(400000);
    port_pulse_meas_setup();
    apb_read(`FMP_REG_ERR_IRQ_EN, value);
    if (value == `FMP_ERR_IRQ_EN_RESET) test_fail("ERR_IRQ_EN at its reset value before the reset");

    // a read-center read on the command port in a measurement window
    start = cyc;
    forever begin
      @(posedge clk);
      word = m_cmd_data[`FMP_CMD_W-1:0];
      if (dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0] && m_cmd_valid[0] &&
          !m_cmd_vertical[0] && word[ENC_OP_LSB+:ENC_OP_W] == ENC_READ)
        break;
      if (cyc - start > 100000) test_fail("no read-center sequence in a measurement window");
    end
    $display("port: read-center read in the measurement window at cycle %0d, %0d clean measurements so far", cyc,
             rdc_ref.clean_measurements);

    // the cut measurement is left to no reference, and the references start afresh with the firmware
    meas_monitor_on = 1'b0;
    osc_monitor_on = 1'b0;
    port_pulse_reset("measurement");
    expect_reg(`FMP_REG_OSC_RUN, 32'hffff_ffff, `FMP_OSC_RUN_RESET, "OSC_RUN after the reset");
    expect_reg(`FMP_REG_OSC_INTERVAL, 32'hffff_ffff, `FMP_OSC_INTERVAL_RESET, "OSC_INTERVAL after the reset");
    expect_reg(`FMP_REG_RDC_INTERVAL, 32'hffff_ffff, `FMP_RDC_INTERVAL_RESET, "RDC_INTERVAL after the reset");
    expect_reg(`FMP_REG_VREF_INTERVAL, 32'hffff_ffff, `FMP_VREF_INTERVAL_RESET, "VREF_INTERVAL after the reset");
    port_flush_read_log();
    vref_rd_failures = 0;

    // tracking again, every tracker with a drift to follow
    port_pulse_meas_setup();
    start = cyc;
    lane = $urandom_range(NL - 1, 0);
    vref_offset_lane(lane, 4.0);
    phy.ramp = 1.0 / 2048.0;
    phy.ramp_start = phy.cycle;
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) osc_set_ramp(c, r, 1.0 / 1024.0);
    vref_before = vref_ref.clean_measurements;
    while (cyc - start < PORT_PULSE_TRAFFIC) @(posedge clk);
    $display("port: %0d cycles of tracking after the reset", cyc - start);
    $display("port: read-center %0d measurements, %0d steps, read VREF %0d measurements, %0d steps (lane %0d moved)",
             rdc_ref.clean_measurements, rdc_ref.steps_total, vref_ref.clean_measurements - vref_before,
             vref_ref.steps_total, lane);
    $display("port: oscillator %s", osc_ref.summary());
    if (rdc_ref.steps_total == 0 || vref_ref.steps_total == 0 || osc_ref.steps_total == 0)
      test_fail("a tracker predicted no step on its drift after the reset");
    vtarget_quiet();
    osc_finish('0);
  endtask

  // reads of the read-center log that no reference took
  function automatic void port_flush_read_log();
    phy.log_cycle.delete();
    phy.log_channel.delete();
    phy.log_rank.delete();
    phy.log_op.delete();
    phy.log_fault.delete();
    phy.log_data.delete();
    phy.log_center.delete();
    phy.log_early.delete();
    phy.log_late.delete();
  endfunction

  // the handshake reference of earlier lists does not know the measurement work of these tests
  task automatic run_port_test(input string name, output bit found);
    found = 1'b1;
    lp_ref = null;
    case (name)
      "port_boot_fsp_absent": port_boot_fsp_absent();
      "port_meas_ack_cut": port_meas_ack_cut();
      "port_restore_cut": port_restore_cut();
      "port_reset_async": port_reset_async();
      "port_default_meas": port_default_meas();
      "port_reset_pulse_train": port_reset_pulse_train();
      "port_reset_pulse_meas": port_reset_pulse_meas();
      default: found = 1'b0;
    endcase
  endtask
