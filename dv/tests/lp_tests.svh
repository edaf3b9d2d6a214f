  // wait for a condition, failing after a bound
`define LP_WAIT(condition, limit, what) \
  begin \
    int lp_waited = 0; \
    while (!(condition)) begin \
      @(posedge clk); \
      if (++lp_waited > (limit)) test_fail($sformatf("%s not seen within %0d cycles", what, limit)); \
    end \
  end

  fmp_ref_lp lp_ref;

  // frequency map as written
  logic [31:0] lp_freq_map_word[2];
  logic [31:0] lp_freq_valid_word;

  // residency counts of the testbench: low power owning the interface, and the enables low in it
  logic lp_owner;
  longint lp_own_cycles = 0;
  longint lp_rdc_low = 0;
  longint lp_osc_low = 0;
  longint lp_seq_low = 0;
  int lp_residencies = 0;

  // an enable that fell in a residency stays low until the residency ends
  logic lp_rdc_fell;
  int lp_enable_rises = 0;

  // measurement phyupd requests, for the pacing checks
  longint lp_meas_raises[$];
  logic lp_meas_req_prev;

  // first cycle after the last reset, from which the pacing counter runs
  longint lp_reset_release = 0;
  logic lp_in_reset = 1'b1;

  // clock enables seen by the testbench; the flat netlist has no such hierarchy
`ifdef FMP_GATE_LEVEL
  wire lp_rdc_enable = 1'bx;
  wire lp_osc_enable = 1'bx;
  wire lp_seq_enable = 1'bx;
`else
  wire lp_rdc_enable = dut.u_rdc_clock_gate.enable;
  wire lp_osc_enable = dut.u_osc_clock_gate.enable;
  wire lp_seq_enable = dut.u_seq_clock_gate.enable;
`endif

  always @(posedge clk) begin : lp_monitor
    logic owner_next;
    if (!rst_n) begin
      // the block's limits return to their reset values
      if (lp_ref != null) begin
        lp_ref.reset();
        lp_ref.ctrlupd_min = `FMP_T_CTRLUPD_MIN_RESET;
        lp_ref.ctrlupd_max = `FMP_T_CTRLUPD_MAX_RESET;
        lp_ref.lp_resp = `FMP_T_LP_RESP_RESET;
        lp_ref.init_start_limit = `FMP_T_INIT_START_RESET;
        inv.ctrlupd_min = `FMP_T_CTRLUPD_MIN_RESET;
        inv.ctrlupd_max = `FMP_T_CTRLUPD_MAX_RESET;
        inv.lp_resp = `FMP_T_LP_RESP_RESET;
        inv.init_complete_limit = `FMP_T_INIT_COMPLETE_RESET;
        inv.lp_wakeup = '{16, 32, 64, 128, 256, 512, 1024, 2048, 4096, 8192, 16384, 32768, 65535, 65535, 65535, 65535};
        upd_ref.lp_drain = `FMP_T_LP_DRAIN_RESET;
      end
      lp_owner <= 1'b0;
      lp_rdc_fell <= 1'b0;
      lp_meas_req_prev <= 1'b0;
      lp_in_reset <= 1'b1;
    end else begin
      if (lp_in_reset) lp_reset_release = cyc;
      lp_in_reset <= 1'b0;
      if (lp_ref != null) begin
        lp_ref.age_hard_low = inv.age_hard;
        lp_ref.age_hard_high = age_hard_high;
        lp_ref.retry_gap = cfg_retry_gap;
        lp_ref.meas_room = inv.age_hard - (cfg_phyupd_resp + larger(cfg_type_window[cfg_meas_type], cfg_retry_gap) + 8);
        lp_ref.phyupd_meas = dfi_phyupd_type == cfg_meas_type[1:0] && cfg_meas_type != cfg_code_type;
        lp_ref.sample(cyc, dfi_phyupd_req, dfi_phyupd_ack, dfi_phymstr_req, dfi_phymstr_ack, dfi_ctrlupd_req,
                      dfi_ctrlupd_ack, dfi_lp_ctrl_req, dfi_lp_ctrl_ack, dfi_lp_data_req, dfi_lp_data_ack,
                      dfi_init_start, dfi_init_complete, int'(dfi_frequency), m_code_valid, m_cmd_valid != '0);
        if (apb_psel && apb_penable && s_apb_pready && !apb_pwrite && !s_apb_pslverr && apb_paddr == `FMP_REG_STATUS)
          lp_ref.status_read(cyc, int'(s_apb_prdata[`FMP_STATUS_OWNER_LSB+:`FMP_STATUS_OWNER_W]));
      end

      // owner LOWPOWER from the first acknowledge until both requests and acknowledges are low
      owner_next = lp_owner ? (dfi_lp_ctrl_req || dfi_lp_ctrl_ack || dfi_lp_data_req || dfi_lp_data_ack) :
                              (dfi_lp_ctrl_ack || dfi_lp_data_ack);
      lp_owner <= owner_next;
      if (owner_next && !lp_owner) lp_residencies++;
      if (owner_next) begin
        lp_own_cycles++;
        if (!lp_rdc_enable) lp_rdc_low++;
        if (!lp_osc_enable) lp_osc_low++;
        if (!lp_seq_enable) lp_seq_low++;
        if (!lp_rdc_enable) lp_rdc_fell <= 1'b1;
        if (lp_rdc_fell && lp_rdc_enable && (dfi_lp_ctrl_req || dfi_lp_data_req)) begin
          if (trace && lp_enable_rises == 0) $display("%0d read-center clock enable rose in a residency", cyc);
          lp_enable_rises++;
        end
      end else begin
        lp_rdc_fell <= 1'b0;
      end

      lp_meas_req_prev <= dfi_phyupd_req && dfi_phyupd_type == cfg_meas_type[1:0];
      if (dfi_phyupd_req && dfi_phyupd_type == cfg_meas_type[1:0] && !lp_meas_req_prev) lp_meas_raises.push_back(cyc);
    end
  end

  // set-up

  task automatic lp_wakeup_time(int code, int cycles);
    apb_write(`FMP_REG_T_LP_WAKEUP + 4 * code, cycles);
    inv.lp_wakeup[code] = cycles;
  endtask

  task automatic lp_config(int ctrlupd_min = 8, int ctrlupd_max = 128, int lp_resp = 8, int lp_drain = 32,
                           int init_start = 16, int init_complete = 1024);
    apb_write(`FMP_REG_T_CTRLUPD, {ctrlupd_max[15:0], ctrlupd_min[15:0]});
    apb_write(`FMP_REG_T_LP, {lp_drain[15:0], lp_resp[15:0]});
    apb_write(`FMP_REG_T_INIT, {init_complete[15:0], init_start[15:0]});
    apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
    wait_commit(4000);
    limits_settled();
    ctrl.ctrlupd_min = ctrlupd_min;
    ctrl.ctrlupd_max = ctrlupd_max;
    ctrl.lp_resp = lp_resp;
    ctrl.init_start_wait = init_start + 2;
    ctrl.init_complete_wait = init_complete + 16;
    inv.ctrlupd_min = ctrlupd_min;
    inv.ctrlupd_max = ctrlupd_max;
    inv.lp_resp = lp_resp;
    inv.init_complete_limit = init_complete;
    upd_ref.lp_drain = lp_drain;
    lp_ref.ctrlupd_min = ctrlupd_min;
    lp_ref.ctrlupd_max = ctrlupd_max;
    lp_ref.lp_resp = lp_resp;
    lp_ref.init_start_limit = init_start;
  endtask

  // one dfi_frequency value mapped to a set point, or its mapping removed
  task automatic lp_map(int value, int fsp, bit is_valid);
    lp_freq_map_word[value / 16][2*(value%16)+:2] = fsp[1:0];
    lp_freq_valid_word[value] = is_valid;
    apb_write(`FMP_REG_FREQ_MAP + 4 * (value / 16), lp_freq_map_word[value/16]);
    apb_write(`FMP_REG_FREQ_VALID, lp_freq_valid_word);
    lp_ref.map_frequency(value, fsp, is_valid);
  endtask

  function automatic void lp_map_reset();
    lp_freq_map_word[0] = '0;
    lp_freq_map_word[1] = '0;
    lp_freq_valid_word = '0;
  endfunction

  // every word of a set point that is not current, so its record is valid
  task automatic lp_fill_fsp(int fsp);
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++) code_write(fsp[1:0], lane[3:0], group[1:0], random_word());
  endtask

  // boot, every set point valid, value v mapped to set point v % NF
  task automatic lp_boot(bit fill_all = 1'b1);
    lp_map_reset();
    upd_boot();
    wait_served(8192, "boot");
    if (fill_all)
      for (int fsp = 0; fsp < NF; fsp++)
        if (fsp != upd_ref.current_fsp) lp_fill_fsp(fsp);
    wait_cycles(upd_ref.land_slack);
    for (int value = 0; value < 8; value++) lp_map(value, value % NF, fill_all);
  endtask

  // a code write that no frequency change overtakes
  task automatic lp_code_write(int lane, int group, logic [71:0] value);
    ctrl.freq_block_until = cyc + 1000000;
    @(posedge clk);
    while (dfi_init_start || !dfi_init_complete || ctrl.freq_busy) @(posedge clk);
    code_write(upd_ref.current_fsp, lane[3:0], group[1:0], value);
    lp_ref.note_apb_write(lane, group, value);
    ctrl.freq_block_until = cyc + upd_ref.land_slack + 8;
  endtask

  task automatic lp_traffic(int count, int gap_max);
    for (int i = 0; i < count && !traffic_stop; i++) begin
      lp_code_write(random_lane(), int'($urandom_range(2, 0)), random_word());
      traffic_writes++;
      wait_cycles(int'($urandom_range(gap_max, 0)));
    end
  endtask

  // write-group changes only, which the read-center reference ignores
  task automatic lp_wr_traffic(int count, int gap_min, int gap_max);
    logic [71:0] value;
    for (int i = 0; i < count && !traffic_stop; i++) begin
      for (int k = 0; k < 9; k++) value[8*k+:8] = 8'($urandom_range(140, 116));
      lp_code_write(random_lane(), `FMP_GROUP_WR, value);
      wait_cycles(int'($urandom_range(gap_max, gap_min)));
    end
  endtask

  task automatic lp_dirty_lanes(int count);
    for (int lane = 0; lane < count && lane < NL; lane++)
      for (int group = 0; group < 3; group++) lp_code_write(lane, group, random_word());
  endtask

  // read-center interval fixed at one exponent
  function automatic logic [31:0] lp_interval_word(int exponent);
    logic [31:0] word;
    word = '0;
    word[31:16] = rdc_ref.high_mark;
    word[12:8] = exponent;
    word[4:0] = exponent;
    return word;
  endfunction

  // slow code-batch path, so that only the controller-initiated windows serve lanes
  task automatic lp_quiet_phyupd();
    upd_config(7000, 7600, 8190, 64, 64);
  endtask

  // no handshake of any kind open or starting
  task automatic lp_wait_idle(int limit, string what);
    int count = 0;
    while (ctrl.ctrlupd_busy || ctrl.lp_busy || ctrl.freq_busy || dfi_phyupd_req || dfi_phyupd_ack || dfi_phymstr_req ||
           dfi_phymstr_ack || dfi_ctrlupd_ack || dfi_lp_ctrl_ack || dfi_lp_data_ack || !dfi_init_complete) begin
      @(posedge clk);
      if (++count > limit) test_fail($sformatf("%s: handshakes still open after %0d cycles", what, limit));
    end
  endtask

  task automatic lp_wait_beat(int limit, string what);
    int count = 0;
    while (!m_code_valid) begin
      @(posedge clk);
      if (++count > limit) test_fail($sformatf("%s: no code-bus beat within %0d cycles", what, limit));
    end
  endtask

  // a residency, requested again while a PHY request or window turns it away
  task automatic lp_enter(bit use_ctrl, bit use_data, logic [3:0] wakeup, int residency);
    int acked;
    for (int attempt = 0; attempt < 50; attempt++) begin
      acked = ctrl.lp_acked;
      ctrl.lp_request(use_ctrl, use_data, wakeup, residency);
      if (ctrl.lp_acked != acked) return;
      while (dfi_phyupd_req || dfi_phyupd_ack || dfi_phymstr_req || dfi_phymstr_ack) @(posedge clk);
      wait_cycles(2);
    end
    test_fail("low-power request not acknowledged in 50 attempts");
  endtask

  // every valid word of the current set point at the PHY
  task automatic lp_check_phy(string where);
    int fsp = upd_ref.current_fsp;
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++)
        if (upd_ref.valid[fsp][lane][group] && phy.code_rf[lane][group] !== upd_ref.pending[fsp][lane][group])
          test_fail($sformatf("%s: PHY lane %0d group %0d holds %h, set point %0d has %h", where, lane, group,
                              phy.code_rf[lane][group], fsp, upd_ref.pending[fsp][lane][group]));
  endtask

  task automatic lp_check_status(string where);
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_CUR_FSP_MASK, upd_ref.current_fsp << `FMP_STATUS_CUR_FSP_LSB,
               {where, ": current set point"});
  endtask

  // a frequency change, checked once init_complete is high again
  task automatic lp_freq(int value, int hold);
    int count = 0;
    ctrl.freq_change(value[`FMP_FREQ_W-1:0], hold);
    while (lp_ref.fr_active || !dfi_init_complete) begin
      @(posedge clk);
      if (++count > 70000) test_fail("frequency change did not end");
    end
    wait_cycles(4);
    lp_check_phy($sformatf("after the change to value %0d", value));
    lp_check_status($sformatf("after the change to value %0d", value));
  endtask

  // ERR_STATUS against what the traffic must and may have set
  task automatic lp_check_errors(logic [31:0] must, logic [31:0] allowed, string what);
    logic [31:0] status;
    logic [31:0] all_must;
    logic [31:0] all_allowed;
    apb_read(`FMP_REG_ERR_STATUS, status);
    all_must = must | lp_ref.err_must;
    all_allowed = allowed | all_must | lp_ref.err_allowed;
    if ((status & all_must) != all_must)
      test_fail($sformatf("%s: ERR_STATUS 0x%04h lacks 0x%04h", what, status, all_must & ~status));
    if ((status & ~all_allowed) != 0)
      test_fail($sformatf("%s: ERR_STATUS 0x%04h has 0x%04h unexpected", what, status, status & ~all_allowed));
  endtask

  task automatic lp_clear_errors();
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    lp_ref.err_must = '0;
    lp_ref.err_allowed = '0;
  endtask

  // tracking off only once the deltas of the last measurement have landed
  task automatic lp_meas_finish(logic [31:0] allowed);
    while (dfi_phyupd_req || dfi_phymstr_req || dfi_ctrlupd_req || m_cmd_valid != '0) @(posedge clk);
    wait_cycles(256);
    meas_finish(allowed);
  endtask

  task automatic lp_finish(int limit, logic [31:0] must, logic [31:0] allowed);
    traffic_stop = 1'b1;
    ctrl.background_mixed = 1'b0;
    ctrl.background_ctrlupd = 1'b0;
    ctrl.background_lp = 1'b0;
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    lp_wait_idle(200000, "end of test");
    upd_finish(limit);
    lp_check_phy("end of test");
    lp_check_status("end of test");
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK, `FMP_OWNER_NONE, "owner NONE at the end");
    lp_check_errors(must, allowed, "end of test");
    lp_ref.report();
    if (lp_ref.errors > 0) test_fail(lp_ref.first_error);
  endtask

  // tests

  // ctrlupd against a PHY request rising in the same cycle, or already raised
  task automatic lp_ctrlupd_phyupd_collision();
    int acked;
    set_watchdog(400000);
    lp_boot();
    lp_config();
    upd_config(128, 256, 1024, 32, 64);
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 12;
    ctrl.collide_ctrlupd = 1'b1;
    for (int round = 0; round < 6; round++) begin
      acked = ctrl.ctrlupd_acked;
      lp_code_write(random_lane(), round % 3, random_word());
      `LP_WAIT(dfi_phyupd_req, 20000, "phyupd request")
      wait_served(4096, "phyupd after a colliding ctrlupd");
      lp_wait_idle(4096, "collision round");
      if (ctrl.ctrlupd_acked != acked) test_fail("ctrlupd rising with dfi_phyupd_req was acknowledged");
    end
    ctrl.collide_ctrlupd = 1'b0;

    // ctrlupd while the phyupd request is already high
    for (int round = 0; round < 4; round++) begin
      acked = ctrl.ctrlupd_acked;
      lp_code_write(random_lane(), 0, random_word());
      `LP_WAIT(dfi_phyupd_req, 20000, "phyupd request")
      wait_cycles(1 + round);
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      wait_served(4096, "phyupd with ctrlupd during its request");
      if (ctrl.ctrlupd_acked != acked) test_fail("ctrlupd during a raised phyupd was acknowledged");
    end

    // the same against phymstr: an escalated lane with phyupd unanswered
    ctrl.phyupd_mode = CTRL_NEVER;
    ctrl.phymstr_mode = CTRL_FIXED;
    ctrl.phymstr_fixed_delay = 20;
    ctrl.collide_phymstr_ctrlupd = 1'b1;
    acked = ctrl.ctrlupd_acked;
    lp_code_write(random_lane(), 1, random_word());
    `LP_WAIT(dfi_phymstr_req, 20000, "phymstr request")
    wait_served(8192, "phymstr after a colliding ctrlupd");
    if (ctrl.ctrlupd_acked != acked) test_fail("ctrlupd rising with dfi_phymstr_req was acknowledged");
    if (ctrl.phymstr_acks == 0) test_fail("phymstr window never opened");
    ctrl.collide_phymstr_ctrlupd = 1'b0;
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    lp_finish(8192, `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_LATENCY_MASK, '0);
  endtask

  // low-power entry with an update pending
  task automatic lp_entry_update_pending();
    longint ack_cycle;
    set_watchdog(400000);
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();

    // no PHY request raised: acknowledged, dirty lanes applied once the data path is idle
    for (int round = 0; round < 6; round++) begin
      lp_dirty_lanes(int'($urandom_range(NL, 1)));
      wait_cycles(upd_ref.land_slack + int'($urandom_range(20, 0)));
      case (round % 3)
        0: ctrl.lp_request(1'b0, 1'b1, 4'd1, 120);
        1: ctrl.lp_request(1'b1, 1'b0, 4'd1, 200);
        default: ctrl.lp_request(1'b1, 1'b1, 4'd2, 150);
      endcase
      if (!upd_ref.all_served()) test_fail($sformatf("round %0d: dirty lanes left after a residency", round));
      lp_wait_idle(4096, "residency");
    end

    // a raised and unacknowledged PHY request: not acknowledged, and the PHY request is still answered
    upd_config(64, 128, 4096, 64, 64);
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 30;
    for (int round = 0; round < 4; round++) begin
      int acks = ctrl.lp_acked;
      lp_code_write(random_lane(), 2, random_word());
      `LP_WAIT(dfi_phyupd_req, 20000, "phyupd request")
      wait_cycles(round);
      ctrl.lp_request(round[0], !round[0] || round[1], 4'd0, 50);
      if (ctrl.lp_acked != acks) test_fail("low power acknowledged while a phyupd request was raised");
      wait_served(4096, "phyupd after a refused low-power request");
    end

    // low power rising in the cycle the request rises
    ctrl.collide_lp_at_raise = 1'b1;
    for (int round = 0; round < 3; round++) begin
      int acks = ctrl.lp_acked;
      lp_code_write(random_lane(), 0, random_word());
      wait_served(4096, "phyupd with low power at its rise");
      lp_wait_idle(4096, "collision at the rise");
      if (ctrl.lp_acked != acks) test_fail("low power rising with dfi_phyupd_req was acknowledged");
    end
    ctrl.collide_lp_at_raise = 1'b0;
    ctrl.phyupd_mode = CTRL_RANDOM;
    lp_finish(8192, '0, '0);
  endtask

  // dfi_init_start in the middle of a read-center measurement window
  task automatic lp_freq_mid_measurement();
    int other;
    int value;
    int discarded;
    int deltas;
    longint start;
    longint closed;
    logic [71:0] word;
    set_watchdog(400000);
    lp_map_reset();
    meas_setup(128, 0.5, 1.5);
    lp_config();
    other = (meas_fsp + 1) % NF;

    // the other set point gets the same codes, so the eye stays where it is
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++)
        code_write(other[1:0], lane[3:0], group[1:0], upd_ref.pending[meas_fsp][lane][group]);
    lp_map(3, other, 1'b1);
    lp_map(4, meas_fsp, 1'b1);
    meas_wait_clean(1, 100000);

    for (int round = 0; round < 2; round++) begin
      value = round == 0 ? 3 : 4;

      // a measurement window with its commands under way
      while (!(dfi_phyupd_req && dfi_phyupd_ack && dfi_phyupd_type == cfg_meas_type[1:0] && m_cmd_valid != '0))
        @(posedge clk);
      wait_cycles(int'($urandom_range(6, 2)));
      if (!(dfi_phyupd_req && dfi_phyupd_ack)) test_fail("measurement window closed before the change");
      meas_discard_all = 1'b1;

      // the tracker moves to the new set point; held steps of the old one are served by the stream
      for (int lane = 0; lane < NL; lane++) begin
        rdc_ref.phy_known[lane] = 1'b0;
        for (int k = 0; k < 9; k++) begin
          rdc_ref.pending_step[lane][k] = 0;
        end
      end
      discarded = rdc_ref.discarded;
      deltas = rdc_ref.steps_total;
      start = cyc;
      ctrl.init_start_wait = 400;
      fork
        lp_freq(value, 30);
      join_none
      while (dfi_phyupd_req) @(posedge clk);
      closed = cyc;
      $display("lp: measurement window closed %0d cycles after dfi_init_start", closed - start);
      while (!dfi_init_complete || dfi_init_start) @(posedge clk);
      wait fork;
      meas_discard_all = 1'b0;
      if (rdc_ref.discarded == discarded) test_fail("the interrupted measurement was not discarded");
      if (rdc_ref.steps_total != deltas) test_fail("the interrupted measurement moved a code");

      meas_fsp = upd_ref.current_fsp;
      lp_check_errors(`FMP_ERR_STATUS_LP_PROTOCOL_MASK,
                      `FMP_ERR_STATUS_RD_RETURN_MASK | `FMP_ERR_STATUS_DELTA_STALE_MASK,
                      "change in a measurement window");
      lp_clear_errors();
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
      meas_wait_clean(1, 100000);
    end
    ctrl.init_start_wait = lp_ref.init_start_limit + 2;
    lp_meas_finish(`FMP_ERR_STATUS_RD_RETURN_MASK | `FMP_ERR_STATUS_DELTA_STALE_MASK);
    lp_finish(8192, '0, `FMP_ERR_STATUS_RD_RETURN_MASK | `FMP_ERR_STATUS_DELTA_STALE_MASK);
  endtask

  // a controller that grants no phyupd and whose low-power requests only meet PHY requests or end
  // before the drain time, while a lane ages to AGE_MAX
  task automatic lp_no_ack_age_max();
    int withdrawn;
    set_watchdog(600000);
    lp_boot();
    lp_config(8, 128, 8, 64);
    upd_config(1024, 1500, 2000, 32, 64);
    inv.escalation_check = 1'b1;
    ctrl.phyupd_mode = CTRL_NEVER;
    ctrl.phymstr_mode = CTRL_NEVER;
    ctrl.collide_lp = 1'b1;
    withdrawn = ctrl.phyupd_withdrawn;
    lp_code_write(random_lane(), 0, random_word());
    traffic_stop = 1'b0;
    fork
      while (!traffic_stop) begin
        wait_cycles(int'($urandom_range(300, 60)));
        if (!dfi_phyupd_req && !dfi_phymstr_req && !traffic_stop)
          ctrl.lp_request(1'b1, 1'b0, 4'd0, int'($urandom_range(40, 4)));
      end
    join_none
    wait_cycles(cfg_age_max + 3000);
    traffic_stop = 1'b1;
    wait fork;
    traffic_stop = 1'b0;
    if (ctrl.phyupd_withdrawn == withdrawn) test_fail("no phyupd withdrawal");
    if (ctrl.phymstr_requests == 0) test_fail("no phymstr escalation at AGE_MAX");
    lp_check_errors(`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_LATENCY_MASK |
                    `FMP_ERR_STATUS_PHYMSTR_TIMEOUT_MASK, '0, "unanswered controller");
    expect_reg(`FMP_REG_ID, 32'hffffffff, `FMP_ID_RESET, "APB still answers");
    if (upd_ref.all_served()) test_fail("lane served although nothing could serve it");

    // later service
    ctrl.collide_lp = 1'b0;
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    wait_served(8192, "served once the controller answers");
    lp_clear_errors();
    lp_traffic(20, 300);
    lp_finish(8192, '0, '0);
  endtask

  // reads in flight at lp_ctrl entry, lp_data alone, and a long lp_data residency
  task automatic lp_r2_drain();
    int drain = 40;
    longint ack_cycle;
    longint first_beat;
    int worst;
    set_watchdog(600000);
    lp_boot();
    lp_config(8, 128, 8, drain);
    lp_quiet_phyupd();

    for (int round = 0; round < 4; round++) begin
      lp_dirty_lanes(NL);
      wait_cycles(upd_ref.land_slack);
      ctrl.controller_reads(4);
      fork
        ctrl.lp_request(1'b1, 1'b0, 4'd1, drain + 100);
      join_none
      `LP_WAIT(dfi_lp_ctrl_ack, 20000, "lp_ctrl acknowledge")
      ack_cycle = cyc;
      lp_wait_beat(drain + 200, "lp_ctrl residency");
      first_beat = cyc;
      $display("lp: lp_ctrl acknowledged at %0d, first beat %0d, reads done at %0d", ack_cycle, first_beat,
               ctrl.data_busy_until);
      if (first_beat < ack_cycle + drain)
        test_fail($sformatf("beat %0d cycles after the lp_ctrl acknowledge, drain time %0d", first_beat - ack_cycle,
                            drain));
      if (first_beat <= ctrl.data_busy_until) test_fail("beat while read data was in flight");
      wait (!ctrl.lp_busy);
      wait_served(8192, "after the lp_ctrl residency");
    end

    // lp_data alone lets lanes go at once
    for (int round = 0; round < 4; round++) begin
      lp_dirty_lanes(NL);
      wait_cycles(upd_ref.land_slack);
      fork
        ctrl.lp_request(1'b0, 1'b1, 4'd1, 120);
      join_none
      `LP_WAIT(dfi_lp_data_ack, 20000, "lp_data acknowledge")
      ack_cycle = cyc;
      lp_wait_beat(64, "lp_data residency");
      if (cyc - ack_cycle > 8)
        test_fail($sformatf("first beat %0d cycles after the lp_data acknowledge", cyc - ack_cycle));
      wait (!ctrl.lp_busy);
      if (!upd_ref.all_served()) test_fail("lp_data residency left lanes dirty");
    end

    // a residency longer than AGE_MAX with changes arriving in it
    upd_config(2048, 3904, 4096, 64, 64);
    upd_ref.clear_worst();
    apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
    lp_dirty_lanes(NL);
    fork
      ctrl.lp_request(1'b0, 1'b1, 4'd2, 3 * cfg_age_max);
    join_none
    `LP_WAIT(dfi_lp_data_ack, 20000, "lp_data acknowledge")
    while (ctrl.lp_busy) begin
      if (dfi_lp_data_req) lp_code_write(random_lane(), int'($urandom_range(2, 0)), random_word());
      wait_cycles(int'($urandom_range(600, 100)));
    end
    lp_check_errors('0, '0, "long lp_data residency");
    report_latency();
    lp_finish(8192, '0, '0);
  endtask

  // dfi_init_start falling before, during and after the stream
  task automatic lp_r3_freq_order();
    int holds[4] = '{0, 12, 40, 300};
    int value;
    set_watchdog(600000);
    lp_boot();
    lp_config(8, 128, 8, 32, 16, 1024);
    lp_quiet_phyupd();
    for (int round = 0; round < 12; round++) begin
      value = (upd_ref.current_fsp + 1 + round / 4) % NF;
      if (value == upd_ref.current_fsp && round % 2 == 0) value = (value + 1) % NF;
      // changes of the old set point at the change count as served
      if (round % 3 == 1) lp_dirty_lanes(int'($urandom_range(NL, 1)));
      lp_freq(value, holds[round % 4] + int'($urandom_range(4, 0)));
      lp_wait_idle(4096, "after a change");
      $display("lp: change %0d to set point %0d done", round, upd_ref.current_fsp);
    end
    lp_traffic(30, 200);
    lp_finish(8192, '0, '0);
  endtask

  // the measurement age across residencies: held in low power, and after exit a measurement only
  // once its interval has elapsed
  task automatic lp_r5_selfrefresh();
    int exponent = 13;
    int meas_age = 1024;
    longint due;
    longint entry;
    longint exit_cycle;
    longint raised;
    int residency;
    set_watchdog(1200000);
    lp_map_reset();
    meas_setup(128, 0.5, 0.0, 1'b0);
    lp_config(8, 128, 8, 32);
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(exponent));
    apb_write(`FMP_REG_MEAS_AGE_HARD, meas_age);
    meas_commit();
    rdc_ref.int_min = exponent;
    rdc_ref.int_max = exponent;
    apb_write(`FMP_REG_ERR_IRQ_EN, 32'h3fff);
    meas_enable();
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, exponent, exponent, meas_age);

    // the pacing phase, from the first measurement request
    lp_meas_raises.delete();
    while (lp_meas_raises.size() == 0) begin
      @(posedge clk);
      if (cyc > 400000) test_fail("no measurement phyupd");
    end
    due = lp_meas_raises[0] - meas_age;
    $display("lp: first measurement raised at %0d, due about %0d", lp_meas_raises[0], due);

    for (int round = 0; round < 3; round++) begin
      // next due point, then a residency around it
      due += longint'(1) << exponent;
      while (cyc < due - 2000) @(posedge clk);
      lp_meas_raises.delete();
      residency = 4000 + 1000 * round;
      fork
        lp_enter(1'b1, 1'b1, 4'd1, residency);
      join_none
      `LP_WAIT(dfi_lp_ctrl_ack, 20000, "lp_ctrl acknowledge")
      entry = cyc;
      wait (!ctrl.lp_busy);
      exit_cycle = cyc;
      if (irq) test_fail("interrupt after a residency");
      if (ctrl.phymstr_requests != 0) test_fail("phymstr raised in a residency");
      if (lp_meas_raises.size() != 0) test_fail("measurement raised in a residency");
      while (lp_meas_raises.size() == 0 && cyc < exit_cycle + 4 * meas_age) @(posedge clk);
      if (lp_meas_raises.size() == 0) test_fail("measurement due in the residency never raised");
      raised = lp_meas_raises[0];
      $display("lp: residency %0d to %0d over the due point %0d, measurement raised %0d after exit", entry, exit_cycle,
               due, raised - exit_cycle);
      if (raised < exit_cycle + meas_age - 16 || raised > exit_cycle + meas_age + 16)
        test_fail($sformatf("measurement raised %0d cycles after exit; its age held at zero, MEAS_AGE_HARD %0d",
                            raised - exit_cycle, meas_age));
    end

    // a measurement due before entry keeps its held age
    due += longint'(1) << exponent;
    while (cyc < due + 400) @(posedge clk);
    lp_meas_raises.delete();
    fork
      lp_enter(1'b1, 1'b1, 4'd1, 3000);
    join_none
    `LP_WAIT(dfi_lp_ctrl_ack, 20000, "lp_ctrl acknowledge")
    entry = cyc;
    wait (!ctrl.lp_busy);
    exit_cycle = cyc;
    while (lp_meas_raises.size() == 0 && cyc < exit_cycle + 4 * meas_age) @(posedge clk);
    if (lp_meas_raises.size() == 0) test_fail("measurement due before entry never raised");
    raised = lp_meas_raises[0];
    $display("lp: age %0d at entry, raised %0d after exit", entry - due, raised - exit_cycle);
    if (raised - exit_cycle + (entry - due) < meas_age - 16 || raised - exit_cycle + (entry - due) > meas_age + 16)
      test_fail($sformatf("measurement raised %0d cycles after exit with age %0d held, MEAS_AGE_HARD %0d",
                          raised - exit_cycle, entry - due, meas_age));

    // self-refresh over several intervals: no latency error, interrupt or phymstr
    lp_code_write(0, 1, random_word());
    wait_cycles(upd_ref.land_slack);
    lp_enter(1'b1, 1'b1, 4'd3, 6 * (1 << exponent));
    if (irq) test_fail("interrupt after self-refresh");
    if (ctrl.phymstr_requests != 0) test_fail("phymstr raised in self-refresh");
    lp_meas_finish(32'h0);
    lp_finish(8192, '0, '0);
  endtask

  // idle block with random ctrlupd traffic at the longest interval
  task automatic lp_r7_idle_windows();
    int span = 4 * 65536;
    int events;
    int acks;
    logic [31:0] count;
    real rate;
    set_watchdog(span + 300000);
    lp_map_reset();
    meas_setup(128, 0.5, 0.0, 1'b0);
    lp_config(8, 256, 8, 32);
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(17));
    meas_commit();
    rdc_ref.int_min = 17;
    rdc_ref.int_max = 17;
    meas_enable();
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, 17, 17, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    ctrl.background_gap_min = 50;
    ctrl.background_gap_max = 1500;
    ctrl.background_ctrlupd = 1'b1;
    wait_cycles(20000);
    apb_write(`FMP_REG_WIN_COUNT, 32'h0);
    events = meas_win_events;
    acks = ctrl.ctrlupd_acked;
    wait_cycles(span);
    events = meas_win_events - events;
    acks = ctrl.ctrlupd_acked - acks;
    apb_read(`FMP_REG_WIN_COUNT, count);
    ctrl.background_ctrlupd = 1'b0;
    rate = real'(events) * 65536.0 / real'(span);
    $display("RESULT idle_windows_ctrlupd_per_65536 %0.2f", rate);
    $display("lp: %0d windows (%0d acknowledged ctrlupd) of %0d ctrlupd requests in %0d cycles, WIN_COUNT %0d",
             events, acks, ctrl.ctrlupd_requests, span, count);
    if (count > events + 1 || count + 1 < events)
      test_fail($sformatf("WIN_COUNT %0d against %0d windows at the ports", count, events));
    if (rate > 1.0) test_fail($sformatf("%0.2f windows per 65,536 cycles at idle", rate));
    lp_meas_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // lanes batched at entry, released during the third lane; a ctrlupd window too short for the batch
  task automatic lp_case1_unsent_lanes();
    int target;
    int beats;
    logic [31:0] state;
    longint written;
    set_watchdog(600000);
    lp_boot();
    lp_config(8, 40, 8, 32);
    upd_config(7000, 7600, 8190, 64, 64);
    target = NL >= 3 ? 2 : 1;

    for (int round = 0; round < 3; round++) begin
      lp_dirty_lanes(NL);
      written = apb_done_cycle;
      wait_cycles(upd_ref.land_slack);
      upd_ref.clear_worst();
      apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
      fork
        ctrl.lp_request(1'b0, 1'b1, 4'd1, 100000);
      join_none
      `LP_WAIT(dfi_lp_data_ack, 20000, "lp_data acknowledge")

      // release in the first beat of the target lane
      beats = 0;
      while (beats < 3 * target + 1) begin
        @(posedge clk);
        if (m_code_valid) beats++;
      end
      ctrl.lp_release();
      wait_cycles(4);
      apb_read(`FMP_REG_LANE_STATE, state);
      $display("lp: LANE_STATE 0x%08h after a release in lane %0d", state, target);
      if (state[31:16] != 0) test_fail("lanes still in flight after the residency");
      for (int lane = 0; lane < NL; lane++)
        if (state[lane] != (lane > target)) test_fail($sformatf("lane %0d dirty bit %0d after the release", lane,
                                                                state[lane]));

      // served later by ctrlupd windows with their original age
      while (!upd_ref.all_served()) begin
        ctrl.ctrlupd(ctrl.ctrlupd_min);
        wait_cycles(4);
      end
      report_latency();
      if (upd_ref.worst_latency < cyc - written - 200)
        test_fail("worst latency does not include the unsent lanes");
    end

    // ctrlupd windows too short for the batch
    for (int round = 0; round < 3; round++) begin
      int sent;
      upd_ref.clear_worst();
      apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
      lp_dirty_lanes(NL);
      wait_cycles(upd_ref.land_slack);
      sent = upd_ref.lanes_applied;
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      sent = upd_ref.lanes_applied - sent;
      apb_read(`FMP_REG_LANE_STATE, state);
      $display("lp: short ctrlupd window sent %0d lanes, LANE_STATE 0x%08h", sent, state);
      if (NL > 4 && sent >= NL) test_fail("a 40-cycle ctrlupd window carried every lane");
      if (state[31:16] != 0) test_fail("lanes still in flight after a ctrlupd window");
      while (!upd_ref.all_served()) begin
        wait_cycles(20);
        ctrl.ctrlupd(ctrl.ctrlupd_min);
      end
      report_latency();
    end
    lp_finish(8192, '0, '0);
  endtask

  // low-power entry right behind a measurement, so that its delta is in flight
  task automatic lp_case2_delta_once();
    longint armed;
    int entries = 0;
    int steps;
    set_watchdog(800000);
    lp_map_reset();
    armed = cyc;
    meas_setup(128, 0.5, 2.5);
    lp_config(8, 128, 8, 16);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(armed, lp_reset_release, rdc_ref.int_min, rdc_ref.int_max, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    steps = rdc_ref.steps_total;
    for (int round = 0; round < 12; round++) begin
      meas_wait_window_end();
      wait_phyupd_idle(64);
      lp_enter(1'b1, round % 2 == 0, 4'd1, int'($urandom_range(1500, 300)));
    end
    $display("lp: %0d residencies behind a measurement, %0d steps predicted, %0d applied, enable rises %0d",
             lp_residencies, rdc_ref.steps_total - steps, rdc_ref.applied_total, lp_enable_rises);
    if (lp_enable_rises != 0) test_fail("a clock enable rose again during a residency");
    if (ctrl.lp_acked < 6) test_fail($sformatf("only %0d of 12 entries acknowledged", ctrl.lp_acked));
    if (rdc_ref.steps_total == steps) test_fail("no step was in flight at any entry");
    lp_meas_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // traffic and low power without ctrlupd: measurements neither starve nor exceed one per interval
  task automatic lp_case3_exit_pacing();
    int exponent = 12;
    int span = 24 * 4096;
    int measured_before;
    int measured;
    set_watchdog(span + 300000);
    lp_map_reset();
    meas_setup(128, 0.5, 0.0, 1'b0);
    lp_config(8, 128, 8, 32);
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(exponent));
    meas_commit();
    rdc_ref.int_min = exponent;
    rdc_ref.int_max = exponent;
    meas_enable();
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, exponent, exponent, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    wait_cycles(10000);
    measured_before = rdc_ref.measurements;
    traffic_stop = 1'b0;
    ctrl.lp_residency_min = 100;
    ctrl.lp_residency_max = 3000;
    ctrl.background_gap_min = 50;
    ctrl.background_gap_max = 2500;
    ctrl.background_lp = 1'b1;
    fork
      lp_wr_traffic(100000, 300, 1500);
    join_none
    wait_cycles(span);
    traffic_stop = 1'b1;
    wait fork;
    ctrl.background_lp = 1'b0;
    measured = rdc_ref.measurements - measured_before;
    $display("RESULT lp_exit_pacing_measurements %0d", measured);
    $display("lp: %0d measurements in %0d intervals with %0d residencies", measured, span >> exponent, lp_residencies);
    if (lp_residencies < 10) test_fail($sformatf("only %0d residencies", lp_residencies));
    if (measured > (span >> exponent) + 1) test_fail("more than one measurement per interval");
    if (measured < 3 * (span >> exponent) / 4) test_fail("measurements starved by low power");
    lp_meas_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // changes to an unmapped value or an invalid record are refused; the training switch
  task automatic lp_case4_untrained_fsp();
    logic [31:0] word;
    int other;
    int beats;
    logic [71:0] data;
    set_watchdog(400000);
    lp_boot(1'b0);
    lp_config(8, 128, 8, 32, 16, 1024);
    lp_quiet_phyupd();
    other = (upd_ref.current_fsp + 1) % NF;
    for (int lane = 0; lane < NL; lane++) code_write(other[1:0], lane[3:0], 2'd0, random_word());
    lp_map(9, other, 1'b1);
    lp_map(10, other, 1'b0);

    // refused: init_complete high through tinit_start, nothing streamed, set point kept
    for (int round = 0; round < 4; round++) begin
      beats = upd_ref.beats;
      lp_freq(round % 2 ? 9 : 10, int'($urandom_range(8, 0)));
      if (upd_ref.beats != beats) test_fail("code-bus beats for a refused change");
      if (upd_ref.current_fsp == other) test_fail("refused change made the set point current");
      lp_check_errors(round % 2 ? `FMP_ERR_STATUS_FSP_INVALID_MASK : `FMP_ERR_STATUS_FREQ_UNMAPPED_MASK, '0,
                      "refused change");
      lp_clear_errors();
    end
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_FSP_VALID_MASK, 32'h1 << (`FMP_STATUS_FSP_VALID_LSB + upd_ref.current_fsp),
               "only the boot record valid");

    // filled, the same value is served
    lp_fill_fsp(other);
    wait_cycles(upd_ref.land_slack);
    lp_freq(9, 10);
    if (upd_ref.current_fsp != other) test_fail("change to a valid record not made");

    // training switch during initialization to an invalid set point
    traffic_stop = 1'b1;
    tb_reset(5);
    lp_map_reset();
    if (NF < 4) apb_write_expect_error(`FMP_REG_FSP_SWITCH, NF | `FMP_FSP_SWITCH_GO_MASK);
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++) code_write(2'd0, lane[3:0], group[1:0], random_word());
    code_write(2'd1, 4'd0, 2'd1, random_word());
    wait_served(8192, "boot stream");
    apb_write(`FMP_REG_FSP_SWITCH, 32'h1);
    apb_write(`FMP_REG_FSP_SWITCH, 32'h1 | `FMP_FSP_SWITCH_GO_MASK);
    upd_ref.freq_switch(1, apb_done_cycle);
    for (int i = 0; i < 1000; i++) begin
      apb_read(`FMP_REG_FSP_SWITCH, word);
      if (!word[`FMP_FSP_SWITCH_GO_LSB]) break;
      if (i == 999) test_fail("FSP_SWITCH.GO still 1 after the switch");
    end
    lp_check_phy("after the training switch");
    lp_check_status("after the training switch");
    upd_boot(1'b0);
    apb_write_expect_error(`FMP_REG_FSP_SWITCH, 32'h0 | `FMP_FSP_SWITCH_GO_MASK);
    lp_check_status("after a refused switch");
    lp_finish(8192, '0, '0);
  endtask

  // ctrlupd acknowledged only with work that fits, and released when it is done
  task automatic lp_ctrlupd_work();
    int acked;
    longint first_command;
    longint last_beat;
    set_watchdog(800000);
    lp_map_reset();
    meas_setup(128, 0.5, 0.0, 1'b0);
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();
    ctrl.ctrlupd_extra_max = 8;

    // idle: never acknowledged
    acked = ctrl.ctrlupd_acked;
    for (int round = 0; round < 20; round++) begin
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      wait_cycles(int'($urandom_range(30, 1)));
    end
    if (ctrl.ctrlupd_acked != acked) test_fail("idle block acknowledged ctrlupd");

    // dirty lanes: acknowledged, the batch carried, released
    for (int round = 0; round < 10; round++) begin
      lp_dirty_lanes(int'($urandom_range(NL, 1)));
      wait_cycles(upd_ref.land_slack);
      acked = ctrl.ctrlupd_acked;
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      if (ctrl.ctrlupd_acked == acked) test_fail("ctrlupd with dirty lanes not acknowledged");
      if (!upd_ref.all_served()) test_fail("ctrlupd window left lanes of its batch");
    end

    // random writes and random requests
    traffic_stop = 1'b0;
    ctrl.background_gap_min = 20;
    ctrl.background_gap_max = 400;
    ctrl.background_ctrlupd = 1'b1;
    lp_traffic(150, 300);
    ctrl.background_ctrlupd = 1'b0;
    wait (!ctrl.ctrlupd_busy);
    while (!upd_ref.all_served()) ctrl.ctrlupd(ctrl.ctrlupd_min);

    // a due measurement alone is work; with dirty lanes the batch goes first, in a window long
    // enough for a full batch and the sequences of both ranks
    lp_config(8, 400, 8, 32);
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(11));
    apb_write(`FMP_REG_MEAS_AGE_HARD, 8000);
    meas_commit();
    rdc_ref.int_min = 11;
    rdc_ref.int_max = 11;
    meas_enable();
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, 11, 11, 8000);
    for (int round = 0; round < 4; round++) begin
      wait_cycles(2100);
      if (round % 2) begin
        lp_wr_traffic(2, 0, 0);
        wait_cycles(upd_ref.land_slack);
      end
      first_command = 0;
      last_beat = 0;
      acked = ctrl.ctrlupd_acked;
      fork
        ctrl.ctrlupd(ctrl.ctrlupd_min);
        begin
          while (!dfi_ctrlupd_ack && ctrl.ctrlupd_busy) @(posedge clk);
          while (dfi_ctrlupd_ack) begin
            if (m_code_valid) last_beat = cyc;
            if (m_cmd_valid != '0 && first_command == 0) first_command = cyc;
            @(posedge clk);
          end
        end
      join
      $display("lp: ctrlupd window last beat %0d, first command %0d", last_beat, first_command);
      if (ctrl.ctrlupd_acked == acked) test_fail("ctrlupd with a due measurement not acknowledged");
      else if (first_command == 0) test_fail("ctrlupd window without the due measurement");
      else if (round % 2 && last_beat == 0) test_fail("ctrlupd window without the code batch");
      else if (round % 2 && first_command < last_beat) test_fail("measurement commands before the code batch ended");
    end
    lp_meas_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // ctrlupd violations and collisions
  task automatic lp_ctrlupd_protocol();
    int acked;
    logic [31:0] state;
    longint dropped;
    set_watchdog(600000);
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();

    // request dropped under the acknowledge
    for (int round = 0; round < 4; round++) begin
      lp_dirty_lanes(NL);
      wait_cycles(upd_ref.land_slack);
      ctrl.ctrlupd_drop_after_ack = 2 + 3 * round;
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      dropped = cyc;
      while (dfi_ctrlupd_ack) begin
        @(posedge clk);
        if (cyc - dropped > 6) test_fail("ctrlupd acknowledge held after the request was dropped");
      end
      ctrl.ctrlupd_drop_after_ack = 0;
      lp_check_errors(`FMP_ERR_STATUS_CTRLUPD_MASK, '0, "request dropped under the acknowledge");
      lp_clear_errors();
      wait_cycles(4);
      apb_read(`FMP_REG_LANE_STATE, state);
      if (state[31:16] != 0) test_fail("lanes in flight after the window closed");
      while (!upd_ref.all_served()) ctrl.ctrlupd(ctrl.ctrlupd_min);
    end

    // request shorter than tctrlupd_min on an idle block: a controller violation, otherwise ignored
    for (int round = 0; round < 4; round++) begin
      lp_clear_errors();
      ctrl.ctrlupd_early_drop = 1 + round;
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      ctrl.ctrlupd_early_drop = 0;
      wait_cycles(8);
      lp_check_errors(`FMP_ERR_STATUS_CTRLUPD_MASK, '0, "short request on an idle block");
    end
    lp_clear_errors();

    // ctrlupd and low power rising together with dirty lanes: ctrlupd served, low power not
    for (int round = 0; round < 3; round++) begin
      int lp_acks = ctrl.lp_acked;
      lp_dirty_lanes(4);
      wait_cycles(upd_ref.land_slack);
      acked = ctrl.ctrlupd_acked;
      fork
        ctrl.ctrlupd(ctrl.ctrlupd_min);
        ctrl.lp_request(round != 1, round != 0, 4'd0, 40);
      join
      if (ctrl.ctrlupd_acked == acked) test_fail("ctrlupd rising with low power not served");
      if (ctrl.lp_acked != lp_acks) test_fail("low power rising with ctrlupd acknowledged");
    end

    // ctrlupd in a residency and in a frequency change: not acknowledged
    for (int round = 0; round < 2; round++) begin
      lp_dirty_lanes(2);
      wait_cycles(upd_ref.land_slack);
      acked = ctrl.ctrlupd_acked;
      fork
        if (round == 0) ctrl.lp_request(1'b1, 1'b0, 4'd0, 20);
        else lp_freq((upd_ref.current_fsp + 1) % NF, 40);
        begin
          wait_cycles(2);
          while (round == 0 && !dfi_lp_ctrl_ack) @(posedge clk);
          wait_cycles(2);
          ctrl.ctrlupd(ctrl.ctrlupd_min);
        end
      join
      if (ctrl.ctrlupd_acked != acked) test_fail("ctrlupd acknowledged while another handshake owned the interface");
      while (!upd_ref.all_served()) ctrl.ctrlupd(ctrl.ctrlupd_min);
    end
    lp_finish(8192, '0, '0);
  endtask

  // low-power handshake rules
  task automatic lp_handshake();
    int acks;
    int beats;
    set_watchdog(800000);
    lp_boot();
    lp_wakeup_time(0, 16);
    lp_wakeup_time(1, 24);
    lp_wakeup_time(2, 40);
    lp_wakeup_time(3, 64);
    lp_config(8, 128, 6, 32);
    lp_quiet_phyupd();

    // each request alone and both, random wakeup codes, one changed in residency
    for (int round = 0; round < 12; round++) begin
      acks = ctrl.lp_acked;
      if (round % 4 == 3) lp_dirty_lanes(2);
      ctrl.lp_wakeup_change = round % 2;
      ctrl.lp_request(round % 3 != 1, round % 3 != 0, 4'($urandom_range(3, 0)), int'($urandom_range(80, 1)));
      ctrl.lp_wakeup_change = 1'b0;
      if (ctrl.lp_acked == acks) test_fail("low-power request on an idle block not acknowledged");
      wait_cycles(int'($urandom_range(10, 2)));
    end

    // a second request during a residency
    for (int round = 0; round < 6; round++) begin
      acks = ctrl.lp_second_acked;
      ctrl.lp_request_pair(round % 2, int'($urandom_range(30, 2)), int'($urandom_range(120, 40)),
                           int'($urandom_range(120, 1)), 4'($urandom_range(3, 0)), 4'($urandom_range(3, 0)));
      if (ctrl.lp_second_acked == acks) test_fail("second request of a residency not acknowledged");
      wait_cycles(8);
    end

    // low power against a phyupd window, an acknowledged ctrlupd and a frequency change
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 4;
    acks = ctrl.lp_acked;
    lp_dirty_lanes(NL);
    wait_cycles(200);
    upd_config(64, 128, 4096, 64, 64);
    `LP_WAIT(dfi_phyupd_req && dfi_phyupd_ack, 8192, "phyupd window");
    ctrl.lp_request(1'b1, 1'b1, 4'd0, 20);
    lp_quiet_phyupd();
    wait_served(4096, "phyupd window");
    lp_dirty_lanes(NL);
    wait_cycles(upd_ref.land_slack);
    fork
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      begin
        `LP_WAIT(dfi_ctrlupd_ack, 20000, "ctrlupd acknowledge")
        ctrl.lp_request(1'b0, 1'b1, 4'd0, 20);
      end
    join
    fork
      lp_freq((upd_ref.current_fsp + 1) % NF, 40);
      begin
        wait_cycles(3);
        ctrl.lp_request(1'b1, 1'b0, 4'd0, 20);
      end
    join
    if (ctrl.lp_acked != acks) test_fail("low power acknowledged while another handshake owned the interface");

    // LP_PROTOCOL: dfi_init_start in a residency is deferred until low power has ended
    ctrl.init_start_wait = 2000;
    fork
      ctrl.lp_request(1'b1, 1'b1, 4'd1, 300);
      begin
        `LP_WAIT(dfi_lp_ctrl_ack, 20000, "lp_ctrl acknowledge")
        wait_cycles(20);
        lp_freq((upd_ref.current_fsp + 1) % NF, 20);
      end
    join
    lp_check_errors(`FMP_ERR_STATUS_LP_PROTOCOL_MASK, '0, "change in a residency");
    lp_clear_errors();

    // LP_PROTOCOL: dfi_init_start in a phyupd window and in an acknowledged ctrlupd
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 4;
    lp_dirty_lanes(NL);
    wait_cycles(200);
    upd_config(64, 128, 4096, 64, 64);
    `LP_WAIT(dfi_phyupd_req && dfi_phyupd_ack, 8192, "phyupd window");
    wait_cycles(NL > 2 ? 6 : 2);
    if (!(dfi_phyupd_req && dfi_phyupd_ack)) test_fail("phyupd window closed before the change");
    lp_freq((upd_ref.current_fsp + 1) % NF, 20);
    lp_check_errors(`FMP_ERR_STATUS_LP_PROTOCOL_MASK, '0, "change in a phyupd window");
    lp_clear_errors();
    lp_quiet_phyupd();
    ctrl.phyupd_mode = CTRL_RANDOM;
    lp_dirty_lanes(NL);
    wait_cycles(upd_ref.land_slack);
    fork
      ctrl.ctrlupd(ctrl.ctrlupd_min);
      begin
        `LP_WAIT(dfi_ctrlupd_ack, 20000, "ctrlupd acknowledge")
        wait_cycles(NL > 2 ? 4 : 1);
        if (!dfi_ctrlupd_ack) test_fail("ctrlupd window closed before the change");
        lp_freq((upd_ref.current_fsp + 1) % NF, 20);
      end
    join
    lp_check_errors(`FMP_ERR_STATUS_LP_PROTOCOL_MASK, '0, "change in a ctrlupd window");
    lp_clear_errors();
    ctrl.init_start_wait = lp_ref.init_start_limit + 2;
    while (!upd_ref.all_served()) ctrl.ctrlupd(ctrl.ctrlupd_min);

    // a request in the first cycle in which the owner is NONE after a phyupd handshake
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_config(64, 128, 4096, 64, 64);
    for (int round = 0; round < 4; round++) begin
      acks = ctrl.lp_acked;
      lp_code_write(random_lane(), 0, random_word());
      `LP_WAIT(dfi_phyupd_req, 8192, "phyupd request");
      `LP_WAIT(!dfi_phyupd_req && !dfi_phyupd_ack, 8192, "end of the phyupd handshake");
      ctrl.lp_request(round % 3 != 1, round % 3 != 0, 4'd0, 40);
      if (ctrl.lp_acked == acks) test_fail("low-power request in the first cycle with the owner NONE not acknowledged");
    end
    lp_quiet_phyupd();
    lp_finish(8192, '0, '0);
  endtask

  // clock enables in a self-refresh residency with both trackers on
  task automatic lp_selfrefresh_gating();
    logic [31:0] lp_cycles;
    logic [31:0] low[3];
    longint own[4];
    real percent[3];
    string names[3] = '{"rdc", "osc", "seq"};
    set_watchdog(400000);
    lp_map_reset();
    osc_setup();
    lp_config(8, 128, 8, 32);
    osc_enable(1'b1);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, rdc_ref.int_min < osc_min ? rdc_ref.int_min : osc_min,
                    rdc_ref.int_max < osc_max ? rdc_ref.int_max : osc_max, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    meas_wait_clean(1, 200000);
    meas_wait_window_end();
    wait_cycles(16);
    lp_wait_idle(20000, "before self-refresh");
    apb_write(`FMP_REG_LP_CYCLES, 0);
    apb_write(`FMP_REG_RDC_CG_LOW, 0);
    apb_write(`FMP_REG_OSC_CG_LOW, 0);
    apb_write(`FMP_REG_SEQ_CG_LOW, 0);
    own = '{lp_own_cycles, lp_rdc_low, lp_osc_low, lp_seq_low};
    lp_enter(1'b1, 1'b1, 4'd2, 60000);
    own = '{lp_own_cycles - own[0], lp_rdc_low - own[1], lp_osc_low - own[2], lp_seq_low - own[3]};
    apb_read(`FMP_REG_LP_CYCLES, lp_cycles);
    apb_read(`FMP_REG_RDC_CG_LOW, low[0]);
    apb_read(`FMP_REG_OSC_CG_LOW, low[1]);
    apb_read(`FMP_REG_SEQ_CG_LOW, low[2]);
    $display("lp: LP_CYCLES %0d, counted %0d", lp_cycles, own[0]);
    if (lp_cycles > own[0] + 2 || lp_cycles + 2 < own[0])
      test_fail($sformatf("LP_CYCLES %0d against %0d low-power cycles at the ports", lp_cycles, own[0]));
    for (int i = 0; i < 3; i++) begin
      percent[i] = own[0] > 0 ? 100.0 * real'(own[i+1]) / real'(own[0]) : 0.0;
      $display("RESULT cg_low_%s_percent %0.2f", names[i], percent[i]);
      $display("lp: %s enable low %0d cycles counted, %0d in the register", names[i], own[i+1], low[i]);
      if (low[i] > own[i+1] + 2 || low[i] + 2 < own[i+1])
        test_fail($sformatf("%s enable low %0d cycles by the register, %0d counted", names[i], low[i], own[i+1]));
      if (percent[i] < 95.0) test_fail($sformatf("%s enable low in %0.2f%% of the residency", names[i], percent[i]));
    end
    osc_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // the update latency under mixed legal controller traffic
  task automatic lp_latency_mixed();
    set_watchdog(1500000);
    lp_boot();
    lp_config(8, 128, 8, 32, 16, 1024);
    for (int value = 0; value < 8; value++) ctrl.freq_values.push_back(value[`FMP_FREQ_W-1:0]);
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    ctrl.ctrlupd_extra_max = 16;
    ctrl.lp_second_percent = 25;
    ctrl.lp_residency_min = 10;
    ctrl.lp_residency_max = 600;
    ctrl.background_gap_min = 20;
    ctrl.background_gap_max = 900;
    ctrl.background_mixed = 1'b1;
    traffic_stop = 1'b0;
    fork
      begin
        for (int phase = 0; phase < 6 && !traffic_stop; phase++) begin
          ctrl.phyupd_delay_min = phase % 2 ? 1 : cfg_phyupd_resp / 2;
          wait_cycles(30000);
        end
      end
      lp_traffic(500, 400);
    join_any
    traffic_stop = 1'b1;
    wait fork;
    ctrl.background_mixed = 1'b0;
    ctrl.phyupd_delay_min = 1;
    lp_wait_idle(200000, "end of mixed traffic");
    wait_served(3 * cfg_age_max, "final drain");
    $display("RESULT worst_update_latency_mixed %0d", upd_ref.worst_latency);
    $display("lp: %0d mixed requests, %0d ctrlupd acknowledged, %0d residencies, %0d frequency changes",
             ctrl.mixed_requests, ctrl.ctrlupd_acked, lp_residencies, lp_ref.freq_accepted);
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK, 0,
                 "no latency error or phyupd timeout under a legal controller");
    report_latency();
    lp_finish(8192, '0, '0);
  endtask

  // every request kind at random, legal and not, with resets in mid-traffic
  task automatic lp_random_stress();
    logic [31:0] allowed;
    set_watchdog(2500000);
    allowed = `FMP_ERR_STATUS_CTRLUPD_MASK | `FMP_ERR_STATUS_LP_PROTOCOL_MASK | `FMP_ERR_STATUS_PROTOCOL_MASK |
              `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_PHYMSTR_TIMEOUT_MASK | `FMP_ERR_STATUS_LATENCY_MASK;
    for (int epoch = 0; epoch < 3; epoch++) begin
      lp_boot();
      lp_config(int'($urandom_range(16, 4)), int'($urandom_range(200, 40)), int'($urandom_range(12, 3)),
                int'($urandom_range(64, 0)), 16, 1024);
      ctrl.freq_values.delete();
      for (int value = 0; value < 8; value++) ctrl.freq_values.push_back(value[`FMP_FREQ_W-1:0]);
      ctrl.lp_second_percent = 30;
      ctrl.lp_residency_min = 1;
      ctrl.lp_residency_max = 800;
      ctrl.background_gap_min = 5;
      ctrl.background_gap_max = 600;
      ctrl.background_mixed = 1'b1;
      traffic_stop = 1'b0;
      fork
        begin : violations
          forever begin
            wait_cycles(int'($urandom_range(3000, 500)));
            case ($urandom_range(5, 0))
              0: ctrl.ctrlupd_drop_after_ack = int'($urandom_range(6, 1));
              1: ctrl.ctrlupd_early_drop = int'($urandom_range(4, 1));
              2: ctrl.collide_ctrlupd = 1'b1;
              3: ctrl.collide_lp = 1'b1;
              4: ctrl.phyupd_mode = CTRL_NEVER;
              default: begin
                ctrl.ctrlupd_drop_after_ack = 0;
                ctrl.ctrlupd_early_drop = 0;
                ctrl.collide_ctrlupd = 1'b0;
                ctrl.collide_lp = 1'b0;
                ctrl.phyupd_mode = CTRL_RANDOM;
              end
            endcase
          end
        end
        lp_traffic(epoch < 2 ? 60 + 40 * epoch : 250, 300);
      join_any
      disable violations;
      ctrl.ctrlupd_drop_after_ack = 0;
      ctrl.ctrlupd_early_drop = 0;
      ctrl.collide_ctrlupd = 1'b0;
      ctrl.collide_lp = 1'b0;
      ctrl.phyupd_mode = CTRL_RANDOM;
      lp_ref.err_allowed |= allowed;
      if (epoch < 2) begin
        ctrl.background_mixed = 1'b0;
        traffic_stop = 1'b1;
        wait_cycles(int'($urandom_range(40, 0)));
        tb_reset(4 + int'($urandom_range(6, 0)));
        lp_ref.err_must = '0;
        lp_ref.err_allowed = '0;
        wait_cycles(4);
      end
    end
    ctrl.background_mixed = 1'b0;
    lp_finish(4 * cfg_age_max, '0, allowed);
  endtask

  // a DFI request and an APB access in the first cycle after reset ends
  task automatic lp_first_cycle_after_reset(string where);
    logic [31:0] word;
    int lp_acks;
    int ctrlupd_acks;
    traffic_stop = 1'b1;
    tb_reset(4 + int'($urandom_range(6, 0)));
    lp_map_reset();
    lp_acks = ctrl.lp_acked;
    ctrlupd_acks = ctrl.ctrlupd_acked;
    fork
      ctrl.lp_request(1'b1, 1'b1, 4'd0, 20);
      ctrl.ctrlupd(8);
      apb_read(`FMP_REG_ID, word);
    join
    if (word !== `FMP_ID_RESET) test_fail($sformatf("%s: ID reads 0x%08h after reset", where, word));
    if (ctrl.lp_acked != lp_acks) test_fail($sformatf("%s: low power acknowledged in initialization", where));
    if (ctrl.ctrlupd_acked != ctrlupd_acks) test_fail($sformatf("%s: ctrlupd acknowledged after reset", where));
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK | `FMP_STATUS_CUR_FSP_MASK | `FMP_STATUS_FSP_VALID_MASK,
               `FMP_OWNER_FREQ, {where, ": status after reset"});
    expect_reg(`FMP_REG_ERR_STATUS, 32'hffffffff, 0, {where, ": no error after reset"});
    expect_reg(`FMP_REG_LANE_STATE, 32'hffffffff, 0, {where, ": lanes clean after reset"});
    expect_reg(`FMP_REG_LP_CYCLES, 32'hffffffff, 0, {where, ": LP_CYCLES after reset"});
    expect_reg(`FMP_REG_T_LP, 32'hffffffff, `FMP_T_LP_RESET, {where, ": T_LP reset value"});
    expect_reg(`FMP_REG_FREQ_VALID, 32'hffffffff, 0, {where, ": FREQ_VALID reset value"});
    if (dfi_init_complete || dfi_lp_ctrl_ack || dfi_lp_data_ack || dfi_ctrlupd_ack)
      test_fail($sformatf("%s: DFI outputs not idle after reset", where));
    lp_ref.err_must = '0;
    lp_ref.err_allowed = '0;
    traffic_stop = 1'b0;
  endtask

  task automatic lp_reset_mid_residency();
    set_watchdog(400000);
    for (int round = 0; round < 2; round++) begin
      lp_boot();
      lp_config(8, 128, 8, 32);
      lp_quiet_phyupd();
      lp_dirty_lanes(NL);
      wait_cycles(upd_ref.land_slack);
      fork
        ctrl.lp_request(round == 0, 1'b1, 4'd1, 400);
      join_none
      if (round == 0) lp_wait_beat(200, "residency stream");
      else `LP_WAIT(dfi_lp_data_ack, 20000, "lp_data acknowledge")
      wait_cycles(int'($urandom_range(4, 1)));
      lp_first_cycle_after_reset(round == 0 ? "reset in a residency stream" : "reset in a residency");
    end
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_dirty_lanes(NL);
    ctrl.lp_request(1'b0, 1'b1, 4'd1, 200);
    lp_finish(8192, '0, '0);
  endtask

  task automatic lp_reset_mid_freq();
    set_watchdog(400000);
    for (int round = 0; round < 2; round++) begin
      lp_boot();
      lp_config(8, 128, 8, 32, 16, 1024);
      fork
        ctrl.freq_change((upd_ref.current_fsp + 1) % NF, 200);
      join_none
      if (round == 0) lp_wait_beat(400, "frequency stream");
      else `LP_WAIT(dfi_init_start, 20000, "dfi_init_start")
      wait_cycles(int'($urandom_range(3, 1)));
      lp_first_cycle_after_reset(round == 0 ? "reset in a frequency stream" : "reset at dfi_init_start");
      wait (!ctrl.freq_busy);
    end
    lp_boot();
    lp_config(8, 128, 8, 32, 16, 1024);
    lp_freq((upd_ref.current_fsp + 1) % NF, 30);
    lp_finish(8192, '0, '0);
  endtask

  // ctrlupd request dropped at every offset of a full batch window
  task automatic lp_ctrlupd_drop_sweep();
    longint fell;
    longint last_beat;
    longint ack_fell;
    longint longest = 0;
    set_watchdog(1500000);
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();

    for (int offset = 1; offset <= 40; offset++) begin
      lp_dirty_lanes(NL);
      wait_cycles(upd_ref.land_slack);
      ctrl.ctrlupd_drop_after_ack = offset;
      fell = 0;
      last_beat = 0;
      ack_fell = 0;
      fork
        ctrl.ctrlupd(ctrl.ctrlupd_min);
        begin
          while (!dfi_ctrlupd_ack && ctrl.ctrlupd_busy) @(posedge clk);
          while (dfi_ctrlupd_ack) begin
            if (fell == 0 && !dfi_ctrlupd_req) fell = cyc;
            if (m_code_valid) last_beat = cyc;
            @(posedge clk);
          end
          ack_fell = cyc;
          repeat (8) begin
            if (m_code_valid) test_fail($sformatf("code beat after the acknowledge fell, drop at %0d", offset));
            @(posedge clk);
          end
        end
      join
      ctrl.ctrlupd_drop_after_ack = 0;

      // a window that ended before the drop point has nothing to check
      if (fell != 0) begin
        if (ack_fell - fell > longest) longest = ack_fell - fell;
        if (ack_fell - fell > 4)
          test_fail($sformatf("acknowledge fell %0d cycles after the request, drop at %0d", ack_fell - fell, offset));
        lp_check_errors(`FMP_ERR_STATUS_CTRLUPD_MASK, '0, "request dropped under the acknowledge");
      end
      lp_clear_errors();
      wait_cycles(4);
      while (!upd_ref.all_served()) ctrl.ctrlupd(ctrl.ctrlupd_min);
    end
    $display("lp: acknowledge fell at most %0d cycles after a dropped request", longest);
    lp_finish(8192, '0, '0);
  endtask

  // the oscillator clock stops once tracking is off, and stays off in a residency
  task automatic lp_osc_disable_gating();
    logic [31:0] lp_cycles;
    logic [31:0] low;
    longint cleared;
    set_watchdog(400000);
    lp_map_reset();
    osc_setup();
    lp_config(8, 128, 8, 32);
    osc_enable(1'b1);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, rdc_ref.int_min < osc_min ? rdc_ref.int_min : osc_min,
                    rdc_ref.int_max < osc_max ? rdc_ref.int_max : osc_max, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    meas_wait_clean(1, 200000);
    meas_wait_window_end();
    osc_finish('0);
    lp_wait_idle(20000, "after tracking was turned off");

    // the tracker is idle and disabled, so nothing should run its clock
    cleared = cyc;
    while (lp_osc_enable && cyc - cleared < 64) @(posedge clk);
    if (lp_osc_enable) test_fail("oscillator clock enable high 64 cycles after tracking was turned off");
    repeat (2000) begin
      @(posedge clk);
      if (lp_osc_enable) test_fail("oscillator clock enable rose with tracking off and the block idle");
    end

    apb_write(`FMP_REG_LP_CYCLES, 0);
    apb_write(`FMP_REG_OSC_CG_LOW, 0);
    lp_enter(1'b1, 1'b1, 4'd2, 4000);
    apb_read(`FMP_REG_LP_CYCLES, lp_cycles);
    apb_read(`FMP_REG_OSC_CG_LOW, low);
    if (low + 2 < lp_cycles)
      test_fail($sformatf("oscillator enable low in %0d of %0d residency cycles with tracking off", low, lp_cycles));
    repeat (64) @(posedge clk);
    if (lp_osc_enable) test_fail("oscillator clock enable high after the residency with tracking off");
    lp_finish(8192, '0, '0);
  endtask

  // ctrlupd request held a fixed number of cycles, without waiting for the
  // acknowledge, so that some fall in the cycle the acknowledge rises
  task automatic lp_ctrlupd_blind_drop();
    longint fell;
    longint ack_fell;
    longint longest = 0;
    int caught = 0;
    set_watchdog(1500000);
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();

    for (int round = 0; round < 3; round++)
      for (int hold = 1; hold <= 14; hold++) begin
        lp_dirty_lanes(round == 1 ? 1 : NL);
        wait_cycles(upd_ref.land_slack);
        wait (!ctrl.ctrlupd_busy);

        // the controller model stands aside while the request is driven here
        ctrl.ctrlupd_busy = 1'b1;
        @(posedge clk);
        ctrl.dfi_ctrlupd_req <= 1'b1;
        repeat (hold) @(posedge clk);
        ctrl.dfi_ctrlupd_req <= 1'b0;
        @(posedge clk);
        fell = cyc;
        if (dfi_ctrlupd_ack) caught++;
        while (dfi_ctrlupd_ack && cyc - fell < 64) @(posedge clk);
        ack_fell = cyc;
        if (ack_fell - fell > longest) longest = ack_fell - fell;
        if (ack_fell - fell > 4)
          test_fail($sformatf("acknowledge fell %0d cycles after the request, held %0d", ack_fell - fell, hold));
        @(posedge clk);
        ctrl.ctrlupd_busy = 1'b0;

        wait_cycles(8);
        lp_check_errors('0, `FMP_ERR_STATUS_CTRLUPD_MASK, "request dropped at a fixed cycle");
        lp_clear_errors();
        while (!upd_ref.all_served()) ctrl.ctrlupd(ctrl.ctrlupd_min);
      end
    $display("lp: %0d requests fell under the acknowledge, which fell at most %0d cycles later", caught, longest);
    if (caught == 0) test_fail("no request fell under the acknowledge");
    lp_finish(8192, '0, '0);
  endtask

  // A legal controller that enters residencies too short to apply a lane, back to back, while APB
  // writes and read-center deltas keep lanes dirty. Ctrlupd comes only in some phases, so that lanes
  // reach AGE_HARD in the others and only the hard-age rule can serve them.
  task automatic lp_short_residencies();
    longint armed;
    int drain = 32;
    int latency;
    int requests;
    int acked;
    int refused;
    logic [31:0] word;
    set_watchdog(700000);
    lp_map_reset();
    armed = cyc;
    meas_setup(128, 0.5, 2.5);
    lp_config(8, 128, 8, drain);
    lp_ref.meas_possible = 1'b1;
    lp_ref.meas_arm(armed, lp_reset_release, rdc_ref.int_min, rdc_ref.int_max, `FMP_MEAS_AGE_HARD_CYCLES_RESET);
    phy.ramp = 1.0 / 8192.0;
    phy.ramp_start = phy.cycle;
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    ctrl.short_ctrl_hold_min = 1;
    ctrl.short_ctrl_hold_max = drain - 2;
    ctrl.short_data_hold_max = 2;
    ctrl.short_data_percent = 25;
    ctrl.short_both_percent = 10;
    ctrl.short_wakeup_max = 1;
    upd_ref.clear_worst();
    apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
    requests = ctrl.short_requests;
    acked = ctrl.short_acked;
    refused = ctrl.short_refused;
    traffic_stop = 1'b0;
    fork
      lp_wr_traffic(100000, 150, 1200);
    join_none
    for (int phase = 0; phase < 8; phase++) begin
      ctrl.short_ctrlupd_percent = phase % 2 == 0 ? 4 : 0;
      // every other phase without ctrlupd answers each phyupd in its last legal cycle
      ctrl.phyupd_delay_min = phase % 4 == 3 ? ctrl.phyupd_resp - 1 : 1;
      ctrl.short_lp = 1'b1;
      wait_cycles(phase % 2 == 0 ? 3000 : 9000);
    end
    ctrl.short_lp = 1'b0;
    ctrl.phyupd_delay_min = 1;
    wait (!ctrl.short_running);
    traffic_stop = 1'b1;
    wait fork;
    lp_wait_idle(20000, "end of short residencies");
    wait_served(3 * cfg_age_max, "after short residencies");
    apb_read(`FMP_REG_WORST_LATENCY, word);
    latency = word[`FMP_WORST_LATENCY_CYCLES_LSB+:`FMP_WORST_LATENCY_CYCLES_W];
    $display("RESULT worst_update_latency_short_residencies %0d", upd_ref.worst_latency);
    $display("lp: worst latency %0d cycles from the APB transfer, %0d to %0d from landing, WORST_LATENCY reads %0d",
             upd_ref.worst_latency, upd_ref.worst_latency_low, upd_ref.worst_latency_high, latency);
    $display("lp: %0d short requests, %0d acknowledged, %0d refused, %0d ctrlupd, %0d phyupd requests, %0d measurements",
             ctrl.short_requests - requests, ctrl.short_acked - acked, ctrl.short_refused - refused,
             ctrl.short_ctrlupds, ctrl.phyupd_requests, rdc_ref.measurements);
    if (ctrl.short_acked - acked < 100) test_fail("fewer than 100 short residencies acknowledged");
    if (lp_ref.lp_hard_refusals + lp_ref.lp_hard_unsure_refused == 0)
      test_fail("no low-power request refused with a lane at AGE_HARD");
    if (lp_ref.phy_raised_over_lp == 0) test_fail("no phyupd raised over a low-power request");
    if (rdc_ref.applied_total == 0) test_fail("no read-center step applied");
    apb_read(`FMP_REG_ERR_STATUS, word);
    if (word[`FMP_ERR_LATENCY]) test_fail("ERR_STATUS.LATENCY set under a legal controller");
    if (word[`FMP_ERR_PHYUPD_TIMEOUT]) test_fail("ERR_STATUS.PHYUPD_TIMEOUT set under a legal controller");
    // the bound is on the age from landing, which may follow the APB transfer by the landing slack
    if (upd_ref.worst_latency_low >= cfg_age_max)
      test_fail($sformatf("update latency %0d (%0d from the latest landing) reaches AGE_MAX %0d", upd_ref.worst_latency,
                          upd_ref.worst_latency_low, cfg_age_max));
    if (latency >= cfg_age_max) test_fail($sformatf("WORST_LATENCY %0d reaches AGE_MAX %0d", latency, cfg_age_max));
    if (latency + 2 < upd_ref.worst_latency_low || latency > upd_ref.worst_latency_high + 2)
      test_fail($sformatf("WORST_LATENCY %0d outside %0d to %0d seen at the ports", latency, upd_ref.worst_latency_low,
                          upd_ref.worst_latency_high));
    // Tracking goes off just after a window, so that it cuts no measurement: what the block does with
    // a measurement whose enable is cleared in its window is not specified.
    meas_wait_window_end();
    wait_cycles(64);
    meas_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // one low-power request driven by the test, outside the controller model's tasks
  task automatic lp_drive(bit data_path, bit value);
    if (data_path) begin
      ctrl.dfi_lp_data_wakeup <= 4'd0;
      ctrl.dfi_lp_data_req <= value;
    end else begin
      ctrl.dfi_lp_ctrl_wakeup <= 4'd0;
      ctrl.dfi_lp_ctrl_req <= value;
    end
  endtask

  // watch a refused request until it falls: no acknowledge, and the code-batch phyupd raised and
  // acknowledged while the request is high
  task automatic lp_watch_refused(bit data_path, string what);
    bit acked = 1'b0;
    bit raised = 1'b0;
    bit answered = 1'b0;
    int count = 0;
    do begin
      @(posedge clk);
      count++;
      if (data_path ? dfi_lp_data_ack : dfi_lp_ctrl_ack) acked = 1'b1;
      if ((data_path ? dfi_lp_data_req : dfi_lp_ctrl_req) && dfi_phyupd_req) raised = 1'b1;
      if ((data_path ? dfi_lp_data_req : dfi_lp_ctrl_req) && dfi_phyupd_req && dfi_phyupd_ack) answered = 1'b1;
      // dropped after tlp_resp, as a controller does with a request left unanswered
      if (count == lp_ref.lp_resp) lp_drive(data_path, 1'b0);
    end while (count <= lp_ref.lp_resp);
    $display("lp: %s: acknowledged %b, phyupd raised %b and acknowledged %b while the request was high", what, acked,
             raised, answered);
    if (acked) test_fail($sformatf("%s: low-power request acknowledged with a lane at AGE_HARD", what));
    if (!raised) test_fail($sformatf("%s: no phyupd raised while the refused request was high", what));
    if (!answered) test_fail($sformatf("%s: phyupd not served while the refused request was high", what));
  endtask

  // a lane held to AGE_HARD, then low-power requests that must be refused while the phyupd goes on
  task automatic lp_refuse_at_hard();
    int hard = 500;
    int lp_resp = 64;
    set_watchdog(200000);
    lp_boot();
    lp_config(8, 128, lp_resp, 8000);
    upd_config(300, hard, 2000, 64, 64);
    apb_write(`FMP_REG_T_RETRY_GAP, 16);
    apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
    wait_commit(1000);
    limits_settled();
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 3;
    ctrl.lp_busy = 1'b1;

    // the second request of a residency whose drain time keeps the lane back
    lp_code_write(0, `FMP_GROUP_RD, random_word());
    wait_cycles(upd_ref.land_slack);
    lp_drive(1'b0, 1'b1);
    `LP_WAIT(dfi_lp_ctrl_ack, lp_resp, "lp_ctrl acknowledge of a young lane")
    while (!lp_ref.hard_sure(cyc)) @(posedge clk);
    wait_cycles(4);
    if (upd_ref.all_served()) test_fail("lane applied in an lp_ctrl residency shorter than its drain time");
    if (!dfi_lp_ctrl_ack) test_fail("lp_ctrl acknowledge fell while its request was high");
    lp_drive(1'b1, 1'b1);
    fork
      lp_watch_refused(1'b1, "second request");
      begin
        wait_cycles(4);
        lp_drive(1'b0, 1'b0);
      end
    join
    wait_served(2000, "lane served in the phyupd");

    // a first request in the retry gap of a withdrawn phyupd, where no PHY request can rise at once
    ctrl.phyupd_mode = CTRL_NEVER;
    lp_code_write(1, `FMP_GROUP_WR, random_word());
    `LP_WAIT(dfi_phyupd_req, hard + 200, "code-batch phyupd at AGE_HARD")
    while (dfi_phyupd_req) @(posedge clk);
    ctrl.phyupd_mode = CTRL_FIXED;
    wait_cycles(2);
    lp_drive(1'b0, 1'b1);
    lp_watch_refused(1'b0, "request in the retry gap");
    wait_served(2000, "lane served after the retry gap");
    lp_check_errors(`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK, '0, "refused requests");
    lp_clear_errors();

    // with every lane served a request is acknowledged again
    ctrl.lp_busy = 1'b0;
    wait_cycles(4);
    lp_enter(1'b1, 1'b0, 4'd0, 40);
    $display("lp: %0d low-power requests met a lane at AGE_HARD", lp_ref.lp_hard_refusals);
    if (lp_ref.lp_hard_refusals < 2) test_fail("the model did not see both requests at AGE_HARD");
    lp_finish(8192, '0, '0);
  endtask

  // STATUS.OWNER around the end of every kind of handshake, and low-power requests in its first cycles

  localparam int OWN_PHYUPD = 0;
  localparam int OWN_PHYMSTR = 1;
  localparam int OWN_CTRLUPD = 2;
  localparam int OWN_LOWPOWER = 3;
  localparam int OWN_MEAS = 4;
  localparam int OWN_MEAS_CTRLUPD = 5;
  localparam int OWN_KINDS = 6;
  localparam int OWN_SPAN = 3;
  localparam int OWN_RETRIES = 8;

  bit own_reading = 1'b0;
  bit own_covered[OWN_KINDS][2*OWN_SPAN+1];
  bit own_fresh[OWN_KINDS];
  int own_shift[OWN_KINDS];
  longint own_read_start;
  int own_requests[OWN_KINDS][4];
  string own_names[OWN_KINDS] = '{"phyupd", "phymstr", "ctrlupd", "low power", "measurement phyupd",
                                  "measurement ctrlupd"};

  // The block's outputs and the controller model's change just after an edge, so one time unit later
  // they show the values of the next sampled cycle, whose number cyc already holds.
  task automatic own_step();
    @(posedge clk);
    #1;
  endtask

  task automatic own_reader(int delay);
    logic [31:0] word;
    repeat (delay) @(posedge clk);
    own_read_start = cyc;
    while (own_reading) apb_read(`FMP_REG_STATUS, word);
  endtask

  // a request that rises in the coming cycle, held for the given cycles once acknowledged, else dropped
  // after tlp_resp; released is the first cycle with its acknowledge low again
  task automatic own_lp_request(bit data_path, int hold, output longint rise, output longint ack_cycle,
                                output longint released);
    int count;
    rise = cyc;
    ack_cycle = -1;
    lp_drive(data_path, 1'b1);
    while (ack_cycle < 0 && cyc < rise + lp_ref.lp_resp) begin
      own_step();
      if (data_path ? dfi_lp_data_ack : dfi_lp_ctrl_ack) ack_cycle = cyc;
    end
    if (ack_cycle >= 0) repeat (hold) own_step();
    lp_drive(data_path, 1'b0);
    count = 0;
    while (data_path ? dfi_lp_data_ack : dfi_lp_ctrl_ack) begin
      own_step();
      if (++count > 2000) test_fail("low-power acknowledge did not fall");
    end
    released = cyc;
  endtask

  // the last owned cycle of the first handshake of this owner that ended at or after the given cycle
  function automatic longint own_last_end(int owner, longint after);
    longint found = -1;
    for (int e = lp_ref.end_kind_log.size() - 1; e >= 0; e--) begin
      if (lp_ref.end_cycle_log[e] < after) break;
      if (lp_ref.end_kind_log[e] == owner) found = lp_ref.end_cycle_log[e];
    end
    return found;
  endfunction

  // The request rises offset cycles after the handshake's last owned cycle. Rising in that cycle it is
  // decided in its cycle 2, and earlier it meets the owner of the handshake.
  task automatic own_request_after(int kind, int offset, bit data_path, longint last_owned, longint rise,
                                   longint ack_cycle);
    int idx;
    longint decision;
    idx = data_path ? 1 : 0;
    decision = offset == 0 ? rise + 1 : rise;
    if (rise != last_owned + offset)
      test_fail($sformatf("%s: request meant for offset %0d rose in cycle %0d, last owned cycle %0d", own_names[kind],
                          offset, rise, last_owned));
    if (lp_ref.lp_start[idx] != rise) test_fail($sformatf("%s: the reference missed the request", own_names[kind]));
    if (offset < 0) begin
      if (lp_ref.lp_verdict[idx] != fmp_ref_lp::MUST_NOT)
        test_fail($sformatf("%s: request in the owned cycle %0d not refused by the reference (%s)", own_names[kind],
                            rise, lp_ref.lp_reason[idx]));
      if (ack_cycle >= 0)
        test_fail($sformatf("%s: request in the owned cycle %0d acknowledged in cycle %0d", own_names[kind], rise,
                            ack_cycle));
    end else begin
      if (lp_ref.lp_verdict[idx] != fmp_ref_lp::MUST || lp_ref.lp_decision[idx] != decision)
        test_fail($sformatf("%s: reference decided the request of cycle %0d in cycle %0d (%s), expected %0d",
                            own_names[kind], rise, lp_ref.lp_decision[idx], lp_ref.lp_reason[idx], decision));
      if (ack_cycle != decision + 1)
        test_fail($sformatf("%s: request %0d cycles after the last owned cycle %0d acknowledged in cycle %0d, expected %0d",
                            own_names[kind], offset, last_owned, ack_cycle, decision + 1));
    end
    own_requests[kind][offset+1]++;
  endtask

  // reads of the finished round against its last owned cycle
  task automatic own_cover(int kind, longint last_owned);
    int o;
    own_fresh[kind] = 1'b0;
    for (int r = lp_ref.status_log.size() - 1; r >= 0; r--) begin
      if (lp_ref.status_log[r] < last_owned - OWN_SPAN) break;
      if (lp_ref.status_log[r] <= last_owned + OWN_SPAN) begin
        o = int'(lp_ref.status_log[r] - last_owned) + OWN_SPAN;
        if (!own_covered[kind][o]) own_fresh[kind] = 1'b1;
        own_covered[kind][o] = 1'b1;
      end
    end
  endtask

  function automatic bit own_missing(int kind);
    for (int o = 0; o <= 2 * OWN_SPAN; o++)
      if (!own_covered[kind][o]) return 1'b1;
    return 1'b0;
  endfunction

  // The reads repeat at a fixed period from a start set by the aim, and the window length, which the
  // work in it decides, moves the last owned cycle against them. After the planned rounds, a round that
  // reached no new offset shifts the start of the next one by a cycle.
  function automatic int own_aim(int kind, int round, int planned);
    if (round < planned) return round / 4;
    if (!own_fresh[kind]) own_shift[kind] = (own_shift[kind] + 1) % 4;
    return own_shift[kind];
  endfunction

  function automatic bit own_more(int kind, int round, int planned);
    return round < planned || (own_missing(kind) && round < planned + OWN_RETRIES);
  endfunction

  // one PHY-initiated handshake, found by its request, then a low-power request after its end
  task automatic own_phy_round(int kind, int offset, int parity);
    longint x;
    longint last_owned;
    longint rise;
    longint ack_cycle;
    longint released;
    int count = 0;
    bit data_path;
    data_path = parity[0] ^ offset[0];
    while (!(kind == OWN_PHYMSTR ? dfi_phymstr_req :
             dfi_phyupd_req && (kind == OWN_MEAS) == (dfi_phyupd_type == cfg_meas_type[1:0]))) begin
      own_step();
      if (++count > 40000) test_fail($sformatf("%s: no request raised", own_names[kind]));
    end
    own_reading = 1'b1;
    fork
      own_reader(parity);
    join_none
    while (kind == OWN_PHYMSTR ? dfi_phymstr_req : dfi_phyupd_req) begin
      own_step();
      if (++count > 40000) test_fail($sformatf("%s: request not released", own_names[kind]));
    end
    x = cyc;
    // the controller model drops its acknowledge in the cycle after the request, the last owned cycle
    repeat (offset + 1) own_step();
    own_lp_request(data_path, 16, rise, ack_cycle, released);
    repeat (OWN_SPAN + 2) own_step();
    own_reading = 1'b0;
    wait_cycles(4);
    last_owned = own_last_end(kind == OWN_PHYMSTR ? `FMP_OWNER_PHYMSTR : `FMP_OWNER_PHYUPD, x);
    if (last_owned != x + 1)
      test_fail($sformatf("%s: request low from cycle %0d, last owned cycle %0d", own_names[kind], x, last_owned));
    own_request_after(kind, offset, data_path, last_owned, rise, ack_cycle);
    own_cover(kind, last_owned);
    $display("own: %s round at offset %0d, reads from %0d, request low from %0d, last owned cycle %0d",
             own_names[kind], offset, own_read_start, x, last_owned);
    if (ack_cycle >= 0) own_cover(OWN_LOWPOWER, own_last_end(`FMP_OWNER_LOWPOWER, rise));
  endtask

  task automatic own_ctrlupd_round(int kind, int offset, int parity);
    longint y;
    longint last_owned;
    longint rise;
    longint ack_cycle;
    longint released;
    longint ack_rise;
    int count = 0;
    bit data_path;
    data_path = parity[0] ^ offset[0];
    if (kind == OWN_CTRLUPD) begin
      lp_code_write(random_lane(), int'($urandom_range(2, 0)), random_word());
      wait_cycles(upd_ref.land_slack);
    end
    own_reading = 1'b1;
    fork
      own_reader(parity);
      ctrl.ctrlupd(ctrl.ctrlupd_min);
    join_none
    while (!dfi_ctrlupd_ack) begin
      own_step();
      if (++count > 200) test_fail($sformatf("%s: ctrlupd with work not acknowledged", own_names[kind]));
    end
    ack_rise = cyc;
    while (dfi_ctrlupd_ack) begin
      own_step();
      if (++count > 1000) test_fail($sformatf("%s: ctrlupd acknowledge did not fall", own_names[kind]));
    end
    y = cyc;
    // the controller model drops its request in the cycle after the acknowledge, the last owned cycle
    repeat (offset + 1) own_step();
    own_lp_request(data_path, 16, rise, ack_cycle, released);
    repeat (OWN_SPAN + 2) own_step();
    own_reading = 1'b0;
    wait_cycles(4);
    last_owned = own_last_end(`FMP_OWNER_CTRLUPD, y);
    if (last_owned != y + 1)
      test_fail($sformatf("%s: acknowledge low from cycle %0d, last owned cycle %0d", own_names[kind], y,
                          last_owned));
    own_request_after(kind, offset, data_path, last_owned, rise, ack_cycle);
    own_cover(kind, last_owned);
    $display("own: %s round at offset %0d, reads from %0d, acknowledge %0d to %0d, last owned cycle %0d",
             own_names[kind], offset, own_read_start, ack_rise, y - 1, last_owned);
  endtask

  // a residency, then a second one that rises offset cycles after the first one's last owned cycle
  task automatic own_lp_round(int offset, int parity);
    longint rise;
    longint ack_cycle;
    longint released;
    longint last_owned;
    bit data_path;
    data_path = parity[0];
    own_reading = 1'b1;
    fork
      own_reader(parity);
    join_none
    own_step();
    own_lp_request(!data_path, int'($urandom_range(30, 4)), rise, ack_cycle, released);
    if (ack_cycle < 0) test_fail("low-power request on an idle block not acknowledged");
    repeat (offset) own_step();
    own_lp_request(data_path, 16, rise, ack_cycle, released);
    repeat (OWN_SPAN + 2) own_step();
    own_reading = 1'b0;
    wait_cycles(4);
    last_owned = own_last_end(`FMP_OWNER_LOWPOWER, rise - offset - 1);
    if (last_owned != rise - offset)
      test_fail($sformatf("low power: second request rose in cycle %0d, last owned cycle of the first %0d", rise,
                          last_owned));
    own_request_after(OWN_LOWPOWER, offset, data_path, last_owned, rise, ack_cycle);
    own_cover(OWN_LOWPOWER, last_owned);
  endtask

  task automatic own_status_cycles();
    int rounds = 8;
    int rdc_before;
    int osc_before;
    int exponent = 11;
    int meas_age = 256;
    longint due;
    set_watchdog(400000);
    lp_map_reset();
    osc_setup();
    lp_config(8, 512, 8, 32);
    lp_ref.owner_check = 1'b1;
    ctrl.lp_busy = 1'b1;
    for (int k = 0; k < OWN_KINDS; k++) begin
      own_fresh[k] = 1'b0;
      own_shift[k] = 0;
      for (int o = 0; o <= 2 * OWN_SPAN; o++) own_covered[k][o] = 1'b0;
    end

    // code-batch phyupd
    upd_config(64, 128, 4096, 64, 64);
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 2;
    for (int round = 0; own_more(OWN_PHYUPD, round, rounds); round++) begin
      lp_code_write(random_lane(), int'($urandom_range(2, 0)), random_word());
      own_phy_round(OWN_PHYUPD, round % 4 - 1, own_aim(OWN_PHYUPD, round, rounds));
      wait_served(4096, "phyupd round");
    end

    // acknowledged ctrlupd
    lp_quiet_phyupd();
    for (int round = 0; own_more(OWN_CTRLUPD, round, rounds); round++)
      own_ctrlupd_round(OWN_CTRLUPD, round % 4 - 1, own_aim(OWN_CTRLUPD, round, rounds));
    wait_served(4096, "ctrlupd rounds");

    // low power after low power; rising in the first cycle with everything low would extend the residency
    for (int round = 0; own_more(OWN_LOWPOWER, round, rounds); round++)
      own_lp_round(round % 2 + 1, round < rounds ? round / 2 % 2 : own_aim(OWN_LOWPOWER, round, rounds));

    // phymstr escalation, with phyupd never answered
    upd_config(100, 200, 500, 32, 64);
    ctrl.phyupd_mode = CTRL_NEVER;
    ctrl.phymstr_mode = CTRL_FIXED;
    ctrl.phymstr_fixed_delay = 2;
    inv.escalation_check = 1'b0;
    for (int round = 0; own_more(OWN_PHYMSTR, round, rounds); round++) begin
      lp_code_write(random_lane(), int'($urandom_range(2, 0)), random_word());
      own_phy_round(OWN_PHYMSTR, round % 4 - 1, own_aim(OWN_PHYMSTR, round, rounds));
      wait_served(4096, "phymstr round");
    end
    lp_check_errors(`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_LATENCY_MASK, '0, "phymstr escalation");
    lp_clear_errors();
    ctrl.phyupd_mode = CTRL_FIXED;
    lp_quiet_phyupd();
    inv.escalation_check = 1'b1;

    // measurement phyupd windows carrying both trackers, due at the same points; the eye sits late,
    // so that read-center steps are still in the tracker when the window closes
    for (int l = 0; l < meas_lanes(); l++)
      for (int k = 0; k < 9; k++) phy.set_center(l, k, 130.5 + real'($urandom_range(1000, 0)) / 1000.0 - 0.5);
    osc_min = exponent;
    osc_max = exponent;
    osc_reprogram();
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(exponent));
    apb_write(`FMP_REG_MEAS_AGE_HARD, meas_age);
    meas_commit();
    rdc_ref.int_min = exponent;
    rdc_ref.int_max = exponent;
    lp_ref.meas_possible = 1'b1;
    osc_enable(1'b1);
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, exponent, exponent, meas_age);
    rdc_before = rdc_ref.measurements;
    osc_before = osc_ref.measurements;
    for (int round = 0; own_more(OWN_MEAS, round, rounds); round++)
      own_phy_round(OWN_MEAS, round % 4 - 1, own_aim(OWN_MEAS, round, rounds));
    $display("own: %0d read-center and %0d oscillator measurements in %0d measurement rounds",
             rdc_ref.measurements - rdc_before, osc_ref.measurements - osc_before, rounds);
    if (rdc_ref.measurements - rdc_before < rounds - 1 || osc_ref.measurements - osc_before < rounds - 1)
      test_fail("measurement windows did not carry both trackers");

    // ctrlupd in the pacing phase, requested soon after a due point so that it carries the measurements
    due = lp_meas_raises[lp_meas_raises.size()-1] - meas_age;
    rdc_before = rdc_ref.measurements;
    osc_before = osc_ref.measurements;
    for (int round = 0; own_more(OWN_MEAS_CTRLUPD, round, rounds); round++) begin
      while (due < cyc) due += longint'(1) << exponent;
      while (cyc < due + 32) @(posedge clk);
      own_ctrlupd_round(OWN_MEAS_CTRLUPD, round % 4 - 1, own_aim(OWN_MEAS_CTRLUPD, round, rounds));
    end
    $display("own: %0d read-center and %0d oscillator measurements in %0d ctrlupd rounds",
             rdc_ref.measurements - rdc_before, osc_ref.measurements - osc_before, rounds);
    if (rdc_ref.measurements - rdc_before < rounds - 1 || osc_ref.measurements - osc_before < rounds - 1)
      test_fail("ctrlupd windows did not carry both trackers");

    for (int k = 0; k < OWN_KINDS; k++) begin
      string seen = "";
      for (int o = 0; o <= 2 * OWN_SPAN; o++) seen = {seen, own_covered[k][o] ? "x" : "."};
      $display("own: %s: STATUS read at last owned cycle -%0d to +%0d: %s, requests at -1 to +2: %0d %0d %0d %0d",
               own_names[k], OWN_SPAN, OWN_SPAN, seen, own_requests[k][0], own_requests[k][1], own_requests[k][2],
               own_requests[k][3]);
      for (int o = 0; o <= 2 * OWN_SPAN; o++)
        if (!own_covered[k][o])
          test_fail($sformatf("%s: no STATUS read %0d cycles from the last owned cycle", own_names[k], o - OWN_SPAN));
    end
    ctrl.lp_busy = 1'b0;
    osc_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // ctrlupd request left unacknowledged under dfi_init_start
  task automatic lp_ctrlupd_across_freq();
    longint raised;
    longint init_rose = 0;
    longint acked_at = 0;
    set_watchdog(400000);
    lp_boot();
    lp_config(3000, 4000, 8, 32);
    lp_quiet_phyupd();
    wait_cycles(50);
    wait (!ctrl.ctrlupd_busy);
    ctrl.ctrlupd_busy = 1'b1;
    @(posedge clk);
    ctrl.dfi_ctrlupd_req <= 1'b1;
    raised = cyc;
    fork
      begin
        wait_cycles(10);
        init_rose = cyc;
        lp_freq((upd_ref.current_fsp + 1) % NF, 20);
        $display("frequency change done at %0d (request raised at %0d, init_start at %0d)", cyc, raised, init_rose);
        lp_code_write(0, `FMP_GROUP_RD, random_word());
      end
      begin
        while (cyc - raised < 2990 && acked_at == 0) begin
          @(posedge clk);
          if (dfi_ctrlupd_ack && acked_at == 0) acked_at = cyc;
        end
      end
    join
    $display("ctrlupd acknowledged at %0d, cycle %0d of the request; init_start rose at %0d", acked_at,
             acked_at == 0 ? 0 : acked_at - raised + 1, init_rose);
    while (dfi_ctrlupd_ack) @(posedge clk);
    while (cyc - raised < 3005) @(posedge clk);
    ctrl.dfi_ctrlupd_req <= 1'b0;
    @(posedge clk);
    ctrl.ctrlupd_busy = 1'b0;
    if (acked_at != 0) test_fail("ctrlupd acknowledged after dfi_init_start rose under it unacknowledged");
    lp_finish(8192, '0, '1);
  endtask

  // dfi_init_start against a raised, unacknowledged phyupd, then phymstr

  longint init_phy_raised;
  longint init_phy_rose;
  longint init_phy_withdrawn;
  longint init_phy_complete_fell;
  string init_phy_failures[$];

  // The checks of both rounds are collected, so that the phymstr round also runs after a failing
  // phyupd round.
  function automatic void init_phy_fail(string message);
    $display("lp: check failed: %s", message);
    init_phy_failures.push_back(message);
  endfunction

  // cycles of one collision as the ports show them; called in the cycle dfi_init_start is driven
  task automatic init_watch(bit phymstr);
    string kind = phymstr ? "phymstr" : "phyupd";
    init_phy_rose = -1;
    init_phy_withdrawn = -1;
    init_phy_complete_fell = -1;
    #1;
    while (init_phy_complete_fell < 0 || init_phy_withdrawn < 0) begin
      if (cyc - init_phy_raised > 4000) test_fail("collision with dfi_init_start did not resolve");
      if (init_phy_rose < 0 && dfi_init_start) begin
        init_phy_rose = cyc;
        if (!(phymstr ? dfi_phymstr_req && !dfi_phymstr_ack : dfi_phyupd_req && !dfi_phyupd_ack))
          test_fail($sformatf("dfi_init_start rose in cycle %0d with no %s request waiting", cyc, kind));
      end
      if (init_phy_withdrawn < 0 && !(phymstr ? dfi_phymstr_req : dfi_phyupd_req)) init_phy_withdrawn = cyc;
      if (phymstr ? dfi_phymstr_ack : dfi_phyupd_ack) test_fail($sformatf("%s acknowledged in cycle %0d", kind, cyc));
      if (init_phy_complete_fell < 0 && init_phy_rose >= 0 && !dfi_init_complete) init_phy_complete_fell = cyc;
      own_step();
    end
  endtask

  task automatic lp_init_against_phy_request();
    int hard = 200;
    int age_max = 4000;
    int gap = 2000;
    int resp = 64;
    int original;
    int withdrawals;
    longint written;
    longint rise;
    set_watchdog(400000);
    lp_boot();
    lp_config();
    upd_config(100, hard, age_max, resp, 64);
    apb_write(`FMP_REG_T_RETRY_GAP, gap);
    apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
    wait_commit(1000);
    limits_settled();
    ctrl.init_start_wait = 64;
    original = upd_ref.current_fsp;
    init_phy_failures.delete();

    for (int round = 0; round < 2; round++) begin
      bit phymstr = round == 1;
      string kind = phymstr ? "phymstr" : "phyupd";
      ctrl.phyupd_mode = CTRL_NEVER;
      ctrl.phymstr_mode = CTRL_NEVER;
      lp_wait_idle(20000, "before the round");
      lp_clear_errors();
      for (int lane = 0; lane < NL; lane++) lp_code_write(lane, lane % 3, random_word());
      withdrawals = phymstr ? ctrl.phymstr_withdrawn : ctrl.phyupd_withdrawn;

      // the request waits unanswered, then dfi_init_start rises under it
      `LP_WAIT(phymstr ? dfi_phymstr_req : dfi_phyupd_req, age_max + 2000, $sformatf("%s request", kind))
      init_phy_raised = cyc;
      if (phymstr) begin
        lp_clear_errors();
        wait_cycles(2);
      end else begin
        wait_cycles(6);
      end
      if (!(phymstr ? dfi_phymstr_req : dfi_phyupd_req)) test_fail($sformatf("%s request fell before the change", kind));
      fork
        lp_freq((original + 1) % NF, 20);
        init_watch(phymstr);
      join
      $display("lp: %s raised in cycle %0d, dfi_init_start in %0d, withdrawn in %0d, dfi_init_complete fell in %0d",
               kind, init_phy_raised, init_phy_rose, init_phy_withdrawn, init_phy_complete_fell);

      // withdrawn with no error, the change served after it with tinit_start counted from it
      if (init_phy_withdrawn - init_phy_raised >= (phymstr ? `FMP_T_PHYMSTR_RESP_CYCLES_RESET : resp))
        init_phy_fail($sformatf("%s request withdrawn in cycle %0d, at its own timeout", kind, init_phy_withdrawn));
      if (init_phy_complete_fell < init_phy_withdrawn)
        init_phy_fail($sformatf("dfi_init_start rose in cycle %0d under a waiting %s request, dfi_init_complete fell in %0d, before the withdrawal in %0d",
                                init_phy_rose, kind, init_phy_complete_fell, init_phy_withdrawn));
      if (init_phy_complete_fell - init_phy_withdrawn > lp_ref.init_start_limit)
        init_phy_fail($sformatf("dfi_init_complete fell %0d cycles after the %s withdrawal, tinit_start %0d",
                                init_phy_complete_fell - init_phy_withdrawn, kind, lp_ref.init_start_limit));
      if ((phymstr ? ctrl.phymstr_withdrawn : ctrl.phyupd_withdrawn) == withdrawals)
        init_phy_fail($sformatf("controller model saw no %s withdrawal", kind));
      lp_check_errors('0, phymstr ? `FMP_ERR_STATUS_LATENCY_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK : '0,
                      $sformatf("%s withdrawn by dfi_init_start", kind));

      // the withdrawn lanes reach the PHY with their own set point
      ctrl.phyupd_mode = CTRL_FIXED;
      ctrl.phyupd_fixed_delay = 3;
      ctrl.phymstr_mode = CTRL_FIXED;
      ctrl.phymstr_fixed_delay = 3;
      lp_freq(original, 20);
      if (!upd_ref.all_served()) test_fail($sformatf("lanes of the withdrawn %s not served after the change", kind));

      // The retry gap holds back the withdrawn kind only. The phymstr round first lets the gap of the
      // phyupd withdrawals before its escalation run out.
      if (phymstr) while (inv.phyupd_withdrawn && inv.phyupd_gap < gap) @(posedge clk);
      if (cyc - init_phy_withdrawn + hard + 100 > gap)
        test_fail($sformatf("%0d cycles from the %s withdrawal to the code write, retry gap %0d", cyc - init_phy_withdrawn,
                            kind, gap));
      lp_code_write(NL - 1, `FMP_GROUP_WR, random_word());
      written = cyc;
      `LP_WAIT(dfi_phyupd_req, gap + hard + 200, "code-batch phyupd after the change")
      rise = cyc;
      $display("lp: phyupd raised %0d cycles after the code write, %0d after the %s withdrawal", rise - written,
               rise - init_phy_withdrawn, kind);
      if (!phymstr && rise - init_phy_withdrawn < gap)
        init_phy_fail($sformatf("phyupd raised %0d cycles after its withdrawal, retry gap %0d",
                                rise - init_phy_withdrawn, gap));
      if (!phymstr && rise - init_phy_withdrawn > gap + 16)
        init_phy_fail($sformatf("phyupd held back %0d cycles after its withdrawal, retry gap %0d",
                                rise - init_phy_withdrawn, gap));
      if (phymstr && rise - written > hard + 32)
        init_phy_fail($sformatf("phyupd raised %0d cycles after the write, within the retry gap of phymstr",
                                rise - written));
      wait_served(2000, "lane written after the change");
    end
    if (init_phy_failures.size() > 0) test_fail(init_phy_failures[0]);
    lp_finish(8192, '0, `FMP_ERR_STATUS_LATENCY_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK);
  endtask

  // phyupd acknowledge left high after its request, and low-power requests during and after that wait

  // the coming code-batch window, with the acknowledge held high past it; returns the first cycle
  // with the request low
  task automatic stale_window(output longint fell);
    int count = 0;
    lp_code_write(NL - 1, `FMP_GROUP_RD, random_word());
    while (!(dfi_phyupd_req && dfi_phyupd_ack)) begin
      own_step();
      if (++count > 4000) test_fail("no phyupd window");
    end
    ctrl.phyupd_ack_force = 1'b1;
    while (dfi_phyupd_req) begin
      own_step();
      if (++count > 4000) test_fail("phyupd request not released");
    end
    fell = cyc;
  endtask

  // a request rising in the given cycle, held 16 cycles once acknowledged; returns the acknowledge cycle
  task automatic stale_request(bit data_path, longint rise, output longint ack_cycle);
    longint dummy_rise;
    longint released;
    while (cyc < rise) own_step();
    if (!dfi_phyupd_ack) test_fail($sformatf("phyupd acknowledge low in cycle %0d", cyc));
    own_lp_request(data_path, 16, dummy_rise, ack_cycle, released);
  endtask

  task automatic lp_stale_ack();
    int resp = 24;
    longint fell;
    longint last_owned;
    longint ack_cycle;
    set_watchdog(200000);
    lp_boot();
    lp_config(8, 128, 16, 32);
    upd_config(100, 200, 8000, resp, 64);
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 3;
    lp_wait_idle(20000, "before the first window");
    ctrl.lp_busy = 1'b1;
    lp_clear_errors();

    // request three cycles after the wait ended: owner NONE, decided in its cycle 1
    stale_window(fell);
    last_owned = fell + resp - 1;
    stale_request(1'b0, last_owned + 3, ack_cycle);
    $display("lp: phyupd request low from cycle %0d, wait ends in %0d, lp_ctrl raised in %0d acknowledged in %0d", fell,
             last_owned, last_owned + 3, ack_cycle);
    if (ack_cycle != last_owned + 4)
      test_fail($sformatf("lp_ctrl raised in cycle %0d beside a stale phyupd acknowledge acknowledged in cycle %0d, expected %0d",
                          last_owned + 3, ack_cycle, last_owned + 4));
    ctrl.phyupd_ack_force = 1'b0;
    lp_check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK, '0, "stale phyupd acknowledge");
    lp_clear_errors();
    wait_cycles(8);

    // request in the last owned cycle of the wait: decided in its cycle 2
    stale_window(fell);
    last_owned = fell + resp - 1;
    stale_request(1'b1, last_owned, ack_cycle);
    $display("lp: phyupd request low from cycle %0d, wait ends in %0d, lp_data raised in %0d acknowledged in %0d", fell,
             last_owned, last_owned, ack_cycle);
    if (ack_cycle != last_owned + 2)
      test_fail($sformatf("lp_data raised in the last owned cycle %0d of a stale acknowledge acknowledged in cycle %0d, expected %0d",
                          last_owned, ack_cycle, last_owned + 2));
    ctrl.phyupd_ack_force = 1'b0;
    lp_check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK, '0, "second stale phyupd acknowledge");
    lp_clear_errors();
    ctrl.lp_busy = 1'b0;
    lp_finish(8192, '0, '0);
  endtask

  // hard-age rule for held-off work

  // back-to-back lp_ctrl residencies shorter than the drain time, each refused request held through
  // the PHY handshake it lets through
  task automatic hard_short_lp(int drain);
    ctrl.short_ctrl_hold_min = 1;
    ctrl.short_ctrl_hold_max = drain - 2;
    ctrl.short_data_percent = 0;
    ctrl.short_both_percent = 0;
    ctrl.short_ctrlupd_percent = 0;
    ctrl.short_wakeup_max = 0;
    ctrl.short_gap_max = 0;
    ctrl.lp_refused_hold = 64;
  endtask

  task automatic hard_short_stop();
    ctrl.short_lp = 1'b0;
    wait (!ctrl.short_running);
    ctrl.lp_refused_hold = 0;
  endtask

  // Both trackers on, no lane dirty, a noise-free eye and a constant oscillator delay, so that no
  // step makes a lane dirty. Each round the measurement age grows by about one per residency, and the
  // measurement phyupd must rise over a held request once the age reaches MEAS_AGE_HARD.
  task automatic lp_hard_meas();
    int exponent = 11;
    int meas_age = 48;
    int rounds = 3;
    int drain = 32;
    int rdc_before;
    int osc_before;
    int raised;
    int must_before;
    int acked;
    longint start;
    set_watchdog(200000);
    lp_map_reset();
    osc_setup();
    phy.edge_sigma = 0.0;
    lp_config(8, 128, 8, drain);
    osc_min = exponent;
    osc_max = exponent;
    osc_reprogram();
    apb_write(`FMP_REG_RDC_INTERVAL, lp_interval_word(exponent));
    apb_write(`FMP_REG_MEAS_AGE_HARD, meas_age);
    meas_commit();
    rdc_ref.int_min = exponent;
    rdc_ref.int_max = exponent;
    lp_ref.meas_possible = 1'b1;
    hard_short_lp(drain);
    ctrl.short_lp = 1'b1;
    wait_cycles(64);
    osc_enable(1'b1);
    lp_ref.meas_arm(apb_done_cycle, lp_reset_release, exponent, exponent, meas_age);
    must_before = lp_ref.lp_must;
    acked = ctrl.short_acked;
    for (int round = 0; round < rounds; round++) begin
      rdc_before = rdc_ref.measurements;
      osc_before = osc_ref.measurements;
      raised = lp_ref.meas_raised_over_lp;
      start = cyc;
      while (rdc_ref.measurements == rdc_before || osc_ref.measurements == osc_before) begin
        @(posedge clk);
        if (cyc - start > 4 * (1 << exponent))
          test_fail($sformatf("round %0d: no measurement within %0d cycles of back-to-back residencies", round,
                              4 * (1 << exponent)));
      end
      if (lp_ref.meas_raised_over_lp == raised)
        test_fail($sformatf("round %0d: measurement ran without a phyupd raised over a low-power request", round));
      $display("lp: round %0d: measurement after %0d cycles, %0d residencies acknowledged so far", round, cyc - start,
               ctrl.short_acked - acked);
    end
    hard_short_stop();
    $display("lp: %0d short requests acknowledged, %0d refused and held, %0d of them through a PHY window",
             ctrl.short_acked - acked, ctrl.lp_held_refusals, ctrl.lp_held_phy_served);
    if (lp_ref.meas_raised_over_lp < rounds) test_fail("fewer measurement phyupds over a held request than rounds");
    if (lp_ref.lp_meas_refusals + lp_ref.lp_meas_unsure_refused < rounds)
      test_fail("fewer refusals for a due measurement than rounds");
    if (ctrl.lp_held_phy_served < rounds) test_fail("the measurement phyupd was not served under the held request");
    if (lp_ref.lp_must - must_before < 10 * rounds)
      test_fail($sformatf("only %0d requests had to be acknowledged", lp_ref.lp_must - must_before));
    meas_wait_window_end();
    wait_cycles(64);
    osc_finish('0);
    lp_finish(8192, '0, '0);
  endtask

  // TRAIN_CTRL.START after INIT_DONE under the same controller: the training phymstr rises over a
  // held, refused request and the program runs in its window
  task automatic lp_hard_train();
    int drain = 32;
    int counted;
    longint written;
    int cost;
    int acked;
    int must_before;
    longint start;
    set_watchdog(300000);
    lp_map_reset();
    train_setup(1'b1);
    lp_config(8, 128, 8, drain);
    train_step = 8;
    train_program_ranges(0);
    train_prepare(0, train_lanes);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256);
    apb_write(`FMP_REG_T_PHYMSTR_RESP, 64);
    meas_commit();
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    train_ref.run();
    ctrl.phymstr_mode = CTRL_RANDOM;
    hard_short_lp(drain);
    ctrl.short_lp = 1'b1;
    wait_cycles(200);
    must_before = lp_ref.lp_must;
    acked = ctrl.short_acked;
    start_wait_arm();
    train_start(0, train_lanes);
    written = apb_done_cycle;
    // The sequencer's work before its request runs only while its clock does, mostly in the one cycle
    // between residencies, so its wait for the phymstr starts late: about 3,000 cycles after the
    // start here, against under 200 with an idle controller.
    lp_ref.train_started(cyc, 12000);
    start = cyc;
    while (lp_ref.phymstr_raised_over_lp == 0) begin
      @(posedge clk);
      if (cyc - start > 12000) test_fail("no phymstr raised over a low-power request within 12000 cycles of the start");
    end
    $display("lp: training phymstr raised %0d cycles after the start", cyc - start);
    while (!start_wait_acked && cyc - start < 12000) @(posedge clk);
    start_wait_check(written, 0, train_ref.taking_count(), "lp", counted);
    $display("RESULT train_start_wait_counted_short_residencies %0d", counted);
    train_wait_end(4 * cost + 20000);
    wait_cycles(400);
    hard_short_stop();
    lp_wait_idle(20000, "end of residencies");
    $display("lp: %0d short requests acknowledged, %0d refused and held, %0d of them through a PHY window",
             ctrl.short_acked - acked, ctrl.lp_held_refusals, ctrl.lp_held_phy_served);
    train_check_events(1'b0);
    train_check_results('0);
    train_sync_update_ref();
    if (train_phymstr_raised != 1) test_fail($sformatf("%0d phymstr requests for one program", train_phymstr_raised));
    if (lp_ref.lp_train_refusals + lp_ref.lp_meas_unsure_refused == 0)
      test_fail("no request refused for the training start");
    if (ctrl.lp_held_phy_served == 0) test_fail("the training phymstr was not served under the held request");
    if (lp_ref.lp_must - must_before < 10) test_fail("too few requests had to be acknowledged");
    if (train_window_beats != train_expected_beats())
      test_fail($sformatf("%0d beats in the phymstr window, %0d expected", train_window_beats, train_expected_beats()));
    train_finish();
    lp_check_errors('0, '0, "end of test");
    lp_ref.report();
    if (lp_ref.errors > 0) test_fail(lp_ref.first_error);
  endtask

  // A PHY acknowledge with no request, raised lead cycles before a low-power request and held for
  // length cycles: the request is acknowledged in its cycle 2 and ERR_STATUS.PROTOCOL is set.
  task automatic stray_round(bit phymstr, bit data_path, int lead, int length, int parity);
    longint stray;
    longint rise;
    longint ack_cycle;
    longint released;
    string what;
    what = $sformatf("%s acknowledge from %0d cycles before the %s request, %0d cycles long", phymstr ? "phymstr" :
                     "phyupd", lead, data_path ? "lp_data" : "lp_ctrl", length);
    lp_clear_errors();
    own_reading = 1'b1;
    fork
      own_reader(parity);
    join_none
    own_step();
    stray = cyc;
    if (phymstr) ctrl.phymstr_ack_force = 1'b1;
    else ctrl.phyupd_ack_force = 1'b1;
    ctrl.protocol_events++;
    repeat (lead) own_step();
    fork
      begin
        repeat (length - lead) own_step();
        ctrl.phymstr_ack_force = 1'b0;
        ctrl.phyupd_ack_force = 1'b0;
      end
      own_lp_request(data_path, 16, rise, ack_cycle, released);
    join
    own_reading = 1'b0;
    wait_cycles(8);
    $display("lp: %s: acknowledge from %0d, request at %0d, low power acknowledged at %0d", what, stray, rise,
             ack_cycle);
    if (ack_cycle != rise + 1)
      test_fail($sformatf("%s: acknowledged in cycle %0d, expected %0d", what, ack_cycle, rise + 1));
    lp_check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK, '0, what);
    lp_clear_errors();
  endtask

  task automatic lp_stray_ack();
    set_watchdog(100000);
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();
    lp_wait_idle(20000, "before the rounds");
    ctrl.lp_busy = 1'b1;
    for (int phymstr = 0; phymstr < 2; phymstr++) begin
      stray_round(phymstr, 1'b0, 0, 1, 0);
      stray_round(phymstr, 1'b1, 0, 2, 1);
      stray_round(phymstr, 1'b0, 2, 4, 0);
      stray_round(phymstr, 1'b1, 3, 40, 1);
      stray_round(phymstr, 1'b0, 1, 12, 1);
    end
    ctrl.lp_busy = 1'b0;
    lp_finish(8192, '0, '0);
  endtask

  // ctrlupd release bound: the request kept high after the acknowledge fell

  // one ctrlupd with work, its request held hold cycles from the first cycle with the acknowledge low;
  // a low-power request rises lp_offset cycles after that cycle (none when negative), and with
  // late_write a lane is written 20 cycles after it, to raise a phyupd at AGE_HARD under the request
  task automatic bound_round(int hold, int parity, int lp_offset, bit late_write);
    longint ack_low;
    longint fell;
    longint irq_rose;
    longint last_owned;
    longint rise;
    longint ack_cycle;
    longint released;
    longint phy_rose;
    int acks;
    int count;
    bit data_path;
    string what;
    what = $sformatf("request held %0d cycles after the acknowledge", hold);
    data_path = parity[0];
    lp_clear_errors();
    lp_code_write(random_lane(), int'($urandom_range(2, 0)), random_word());
    wait_cycles(upd_ref.land_slack);
    acks = ctrl.ctrlupd_acked;
    ctrl.ctrlupd_release_hold = hold;
    own_reading = 1'b1;
    fork
      own_reader(parity);
      ctrl.ctrlupd(ctrl.ctrlupd_min);
    join_none
    count = 0;
    while (!dfi_ctrlupd_ack) begin
      own_step();
      if (++count > 200) test_fail($sformatf("%s: ctrlupd with work not acknowledged", what));
    end
    while (dfi_ctrlupd_ack) begin
      own_step();
      if (++count > 1000) test_fail($sformatf("%s: acknowledge did not fall", what));
    end
    ack_low = cyc;
    irq_rose = -1;
    phy_rose = -1;
    ack_cycle = -1;
    rise = -1;
    fell = -1;
    while (dfi_ctrlupd_req || cyc < ack_low + 20) begin
      if (irq && irq_rose < 0) irq_rose = cyc;
      if (dfi_phyupd_req && phy_rose < 0) phy_rose = cyc;
      if (dfi_ctrlupd_ack) test_fail($sformatf("%s: acknowledged again in cycle %0d", what, cyc));
      if (lp_offset >= 0 && cyc == ack_low + lp_offset) begin
        fork
          own_lp_request(data_path, 16, rise, ack_cycle, released);
        join_none
      end
      // the back-to-back reads would keep the code write off the bus
      if (late_write && cyc == ack_low + 18) own_reading = 1'b0;
      if (late_write && cyc == ack_low + 20) begin
        fork
          lp_code_write(NL - 1, `FMP_GROUP_RD, random_word());
        join_none
      end
      own_step();
      if (!dfi_ctrlupd_req && fell < 0) fell = cyc;
      if (++count > 4000) test_fail($sformatf("%s: request did not fall", what));
    end
    while (dfi_phyupd_req || dfi_phyupd_ack || dfi_lp_ctrl_req || dfi_lp_data_req || dfi_lp_ctrl_ack ||
           dfi_lp_data_ack) begin
      if (irq && irq_rose < 0) irq_rose = cyc;
      own_step();
      if (++count > 8000) test_fail($sformatf("%s: handshakes still open", what));
    end
    wait_cycles(4);
    own_reading = 0;
    wait_cycles(4);
    last_owned = own_last_end(`FMP_OWNER_CTRLUPD, ack_low);
    $display("lp: %s: acknowledge low from %0d, request low from %0d, last owned cycle %0d, irq from %0d", what,
             ack_low, fell, last_owned, irq_rose);
    if (ctrl.ctrlupd_acked != acks + 1) test_fail($sformatf("%s: %0d acknowledges", what, ctrl.ctrlupd_acked - acks));
    if (last_owned != ack_low + (hold < 15 ? hold : 15))
      test_fail($sformatf("%s: last owned cycle %0d, expected %0d", what, last_owned,
                          ack_low + (hold < 15 ? hold : 15)));
    if (hold >= 16 && irq_rose != ack_low + 17)
      test_fail($sformatf("%s: irq of ERR_STATUS.CTRLUPD rose in cycle %0d, expected %0d", what, irq_rose,
                          ack_low + 17));
    if (hold < 16 && irq_rose >= 0) test_fail($sformatf("%s: irq rose in cycle %0d", what, irq_rose));
    lp_check_errors(hold >= 16 ? `FMP_ERR_STATUS_CTRLUPD_MASK : '0, '0, what);
    // a request from the cycle after the last owned one is decided in its cycle 1, in that cycle in its cycle 2
    if (lp_offset >= 0) begin
      if (rise != ack_low + lp_offset) test_fail($sformatf("%s: low-power request rose in cycle %0d", what, rise));
      if (rise < last_owned && ack_cycle >= 0)
        test_fail($sformatf("%s: low-power request in the owned cycle %0d acknowledged", what, rise));
      if (rise == last_owned && ack_cycle != rise + 2)
        test_fail($sformatf("%s: low-power request in the last owned cycle %0d acknowledged in cycle %0d, expected %0d",
                            what, rise, ack_cycle, rise + 2));
      if (rise > last_owned && ack_cycle != rise + 1)
        test_fail($sformatf("%s: low-power request in cycle %0d acknowledged in cycle %0d, expected %0d", what, rise,
                            ack_cycle, rise + 1));
    end
    if (late_write) begin
      if (phy_rose < 0 || phy_rose >= fell)
        test_fail($sformatf("%s: no phyupd raised while the ignored request was high", what));
      wait_served(4096, "lane written under the ignored request");
    end
    own_cover(OWN_CTRLUPD, last_owned);
    lp_clear_errors();
    ctrl.ctrlupd_release_hold = 1;
  endtask

  task automatic lp_ctrlupd_release_bound();
    set_watchdog(200000);
    lp_boot();
    lp_config(8, 128, 8, 32);
    lp_quiet_phyupd();
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 3;
    apb_write(`FMP_REG_ERR_IRQ_EN, `FMP_ERR_STATUS_CTRLUPD_MASK);
    lp_wait_idle(20000, "before the rounds");
    ctrl.lp_busy = 1'b1;
    for (int o = 0; o <= 2 * OWN_SPAN; o++) own_covered[OWN_CTRLUPD][o] = 1'b0;
    bound_round(15, 0, 15, 1'b0);
    bound_round(15, 1, 16, 1'b0);
    bound_round(16, 0, 15, 1'b0);
    bound_round(16, 1, 16, 1'b0);
    bound_round(17, 0, 14, 1'b0);
    bound_round(17, 1, 17, 1'b0);
    bound_round(40, 0, 20, 1'b0);
    bound_round(14, 1, -1, 1'b0);
    upd_config(64, 160, 4096, 64, 64);
    bound_round(600, 0, -1, 1'b1);
    bound_round(600, 1, -1, 1'b1);
    for (int o = 0; o <= 2 * OWN_SPAN; o++)
      if (!own_covered[OWN_CTRLUPD][o])
        test_fail($sformatf("no STATUS read %0d cycles from the last owned cycle", o - OWN_SPAN));
    apb_write(`FMP_REG_ERR_IRQ_EN, 0);
    ctrl.lp_busy = 1'b0;
    lp_finish(8192, '0, '0);
  endtask

  // T_CTRLUPD.MIN at its lower limit of 3: a request with work is acknowledged by its cycle 3
  task automatic lp_ctrlupd_min3();
    int acked;
    longint rose;
    longint ack_rose;
    set_watchdog(100000);
    lp_boot();
    lp_config(3, 128, 8, 32);
    lp_quiet_phyupd();
    lp_wait_idle(20000, "before the rounds");
    for (int round = 0; round < 12; round++) begin
      if (round % 4 != 3) begin
        lp_dirty_lanes(int'($urandom_range(NL, 1)));
        wait_cycles(upd_ref.land_slack + int'($urandom_range(20, 0)));
      end
      acked = ctrl.ctrlupd_acked;
      @(posedge clk);
      rose = cyc + 1;
      ack_rose = -1;
      fork
        ctrl.ctrlupd(3);
        while (ctrl.ctrlupd_busy) begin
          @(posedge clk);
          if (dfi_ctrlupd_ack && ack_rose < 0) ack_rose = cyc;
        end
      join
      $display("lp: round %0d: request from %0d, acknowledge in its cycle %0d", round, rose,
               ack_rose < 0 ? 0 : ack_rose - rose + 1);
      if (round % 4 != 3 && ctrl.ctrlupd_acked != acked + 1) test_fail("ctrlupd with work not acknowledged");
      if (round % 4 == 3 && ctrl.ctrlupd_acked != acked) test_fail("ctrlupd of an idle block acknowledged");
      if (ack_rose >= 0 && ack_rose - rose + 1 > 3)
        test_fail($sformatf("acknowledge in cycle %0d of the request, T_CTRLUPD.MIN 3", ack_rose - rose + 1));
      wait_served(4096, "ctrlupd window");
      lp_wait_idle(4096, "ctrlupd round");
    end
    lp_finish(8192, '0, '0);
  endtask

  // tinit_complete at its lower limit: every lane dirty at the old set point, every group valid at the
  // target, deltas of both trackers computed or queued when dfi_init_start rises, and dfi_init_start
  // high for one cycle only
  task automatic lp_init_complete_min();
    int limit;
    int other;
    int value;
    int offset;
    int delay;
    int worst = 0;
    int rdc_steps;
    int osc_steps;
    real center;
    logic [31:0] state;
    limit = int'(`FMP_T_INIT_COMPLETE_MIN);
    set_watchdog(600000);
    lp_map_reset();
    osc_setup();
    osc_min = 11;
    osc_max = 12;
    osc_reprogram();
    lp_config(.init_start(int'(`FMP_T_INIT_START_MIN)), .init_complete(limit));
    lp_quiet_phyupd();

    // read eye six taps above the codes, so that every measurement steps most bits
    for (int lane = 0; lane < meas_lanes(); lane++)
      for (int k = 0; k < 9; k++) begin
        center = 134.0 + 0.5 * (2.0 * real'($urandom_range(1000, 0)) / 1000.0 - 1.0);
        phy.set_center(lane, k, center);
      end
    for (int c = 0; c < NC; c++) for (int r = 0; r < NR; r++) phy.osc_delay_ramp[c][r] = 1.0 / 4096.0;

    other = (meas_fsp + 1) % NF;
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++)
        code_write(other[1:0], lane[3:0], group[1:0], upd_ref.pending[meas_fsp][lane][group]);
    lp_map(3, other, 1'b1);
    lp_map(4, meas_fsp, 1'b1);
    osc_enable(1'b1);
    osc_wait_used(2, 100000, "first counts");

    for (int round = 0; round < 8; round++) begin
      value = round % 2 == 0 ? 3 : 4;
      offset = round % 4;

      // every lane dirty: the read group written back unchanged, so that neither tracker reloads
      for (int lane = 0; lane < NL; lane++)
        lp_code_write(lane, `FMP_GROUP_RD, upd_ref.pending[upd_ref.current_fsp][lane][`FMP_GROUP_RD]);
      wait_cycles(upd_ref.land_slack);
      apb_read(`FMP_REG_LANE_STATE, state);
      if (state[`FMP_LANE_STATE_DIRTY_LSB+:NL] != {NL{1'b1}})
        test_fail($sformatf("LANE_STATE 0x%08h: not every lane dirty before the change", state));

      // the change just after a measurement window whose deltas are still computed or queued
      ctrl.freq_busy = 1'b1;
      do begin
        rdc_steps = rdc_ref.steps_total;
        osc_steps = osc_ref.steps_total;
        osc_wait_window_close();
      end while (osc_ref.steps_total == osc_steps || rdc_ref.steps_total == rdc_steps);
      wait_cycles(offset);

      ctrl.dfi_frequency <= value[`FMP_FREQ_W-1:0];
      ctrl.dfi_init_start <= 1'b1;
      @(posedge clk);
      ctrl.dfi_init_start <= 1'b0;

      // cycles with dfi_init_start low and dfi_init_complete still low
      delay = 0;
      @(posedge clk);
      while (!dfi_init_complete) begin
        if (++delay > limit + 400) test_fail("dfi_init_complete did not rise after a one-cycle dfi_init_start");
        @(posedge clk);
      end
      if (delay > worst) worst = delay;
      $display("lp: round %0d, offset %0d, %0d read-center and %0d oscillator steps: set point %0d, dfi_init_complete low %0d cycles after dfi_init_start fell",
               round, offset, rdc_ref.steps_total - rdc_steps, osc_ref.steps_total - osc_steps, upd_ref.current_fsp,
               delay);
      ctrl.freq_busy = 1'b0;
      wait_cycles(4);
      lp_check_phy($sformatf("after the change to value %0d", value));
      lp_check_status($sformatf("after the change to value %0d", value));
      meas_fsp = upd_ref.current_fsp;
    end
    $display("RESULT init_complete_low_after_start_fell %0d", worst);
    if (worst > limit)
      test_fail($sformatf("dfi_init_complete low %0d cycles after dfi_init_start fell, tinit_complete %0d", worst, limit));
    osc_finish(`FMP_ERR_STATUS_RD_RETURN_MASK);
    lp_finish(8192, '0, `FMP_ERR_STATUS_RD_RETURN_MASK);
  endtask

  task automatic run_lp_test(input string name, output bit found);
    found = 1'b1;
    if (name.substr(0, 2) != "lp_" && name.substr(0, 3) != "own_") begin
      found = 1'b0;
      return;
    end
    lp_ref = new(upd_ref);
    lp_ref.trace = trace;
    traffic_stop = 1'b0;
    case (name)
      "lp_ctrlupd_phyupd_collision": lp_ctrlupd_phyupd_collision();
      "lp_entry_update_pending": lp_entry_update_pending();
      "lp_freq_mid_measurement": lp_freq_mid_measurement();
      "lp_no_ack_age_max": lp_no_ack_age_max();
      "lp_r2_drain": lp_r2_drain();
      "lp_r3_freq_order": lp_r3_freq_order();
      "lp_r5_selfrefresh": lp_r5_selfrefresh();
      "lp_r7_idle_windows": lp_r7_idle_windows();
      "lp_case1_unsent_lanes": lp_case1_unsent_lanes();
      "lp_case2_delta_once": lp_case2_delta_once();
      "lp_case3_exit_pacing": lp_case3_exit_pacing();
      "lp_case4_untrained_fsp": lp_case4_untrained_fsp();
      "lp_ctrlupd_work": lp_ctrlupd_work();
      "lp_ctrlupd_protocol": lp_ctrlupd_protocol();
      "lp_handshake": lp_handshake();
      "lp_selfrefresh_gating": lp_selfrefresh_gating();
      "lp_latency_mixed": lp_latency_mixed();
      "lp_random_stress": lp_random_stress();
      "lp_reset_mid_residency": lp_reset_mid_residency();
      "lp_reset_mid_freq": lp_reset_mid_freq();
      "lp_ctrlupd_drop_sweep": lp_ctrlupd_drop_sweep();
      "lp_osc_disable_gating": lp_osc_disable_gating();
      "lp_ctrlupd_blind_drop": lp_ctrlupd_blind_drop();
      "lp_short_residencies": lp_short_residencies();
      "lp_refuse_at_hard": lp_refuse_at_hard();
      "own_status_cycles": own_status_cycles();
      "lp_ctrlupd_across_freq": lp_ctrlupd_across_freq();
      "lp_init_against_phy_request": lp_init_against_phy_request();
      "lp_stale_ack": lp_stale_ack();
      "lp_hard_meas": lp_hard_meas();
      "lp_hard_train": lp_hard_train();
      "lp_stray_ack": lp_stray_ack();
      "lp_ctrlupd_release_bound": lp_ctrlupd_release_bound();
      "lp_ctrlupd_min3": lp_ctrlupd_min3();
      "lp_init_complete_min": lp_init_complete_min();
      default: found = 1'b0;
    endcase
  endtask
