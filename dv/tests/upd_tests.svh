  localparam int CTRL_RANDOM = 0;
  localparam int CTRL_NEVER = 1;
  localparam int CTRL_FIXED = 2;

  bit traffic_stop;
  int traffic_writes;
  int windows_with_changes;
  logic [31:0] ctrl_shadow;

  function automatic logic [71:0] random_word();
    logic [95:0] word;
    word = {$urandom, $urandom, $urandom};
    return word[71:0];
  endfunction

  function automatic int random_lane();
    return int'($urandom_range(NL - 1, 0));
  endfunction

  task automatic expect_reg(input [15:0] addr, input [31:0] mask, input [31:0] expected, input string what);
    logic [31:0] word;
    apb_read(addr, word);
    if ((word & mask) !== (expected & mask))
      test_fail($sformatf("%s: register 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, word,
                          expected, mask));
  endtask

  // the commit point: COMMIT reads back one until the active copies are loaded
  task automatic wait_commit(int limit);
    logic [31:0] word;
    int count = 0;
    do begin
      apb_read(`FMP_REG_COMMIT, word);
      count++;
      if (count > limit) test_fail("COMMIT did not reach a commit point");
    end while (word[`FMP_COMMIT_COMMIT_LSB]);
  endtask

  task automatic upd_config(int age_soft, int age_hard, int age_max, int resp, int code_window);
    apb_write(`FMP_REG_AGE_SOFT, age_soft);
    apb_write(`FMP_REG_AGE_HARD, age_hard);
    apb_write(`FMP_REG_AGE_MAX, age_max);
    apb_write(`FMP_REG_T_PHYUPD_RESP, resp);
    apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_code_type, code_window);
    apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
    wait_commit(1000);
    limits_settled();
    ctrl.phyupd_resp = resp;
  endtask

  task automatic wait_served(int limit, string what);
    longint start = cyc;
    while (!upd_ref.all_served()) begin
      @(posedge clk);
      if (cyc - start > limit) test_fail($sformatf("%s: code changes still unserved after %0d cycles", what, limit));
    end
  endtask

  // fill every word of the current set point, then leave initialization
  task automatic upd_boot(bit all_words = 1'b1);
    logic [31:0] word;
    int count;
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK, `FMP_OWNER_FREQ, "owner FREQ in initialization");
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++)
        if (all_words || $urandom_range(1, 0)) code_write(upd_ref.current_fsp, lane, group, random_word());
    wait_served(8192, "initialization stream");
    apb_read(`FMP_REG_CTRL, word);
    word[`FMP_CTRL_INIT_DONE_LSB] = 1'b1;
    word[`FMP_CTRL_RDC_EN_LSB] = 1'b0;
    word[`FMP_CTRL_OSC_EN_LSB] = 1'b0;
    ctrl_shadow = word;
    apb_write(`FMP_REG_CTRL, word);
    count = 0;
    while (!dfi_init_complete) begin
      @(posedge clk);
      if (++count > 16) test_fail($sformatf("dfi_init_complete not up %0d cycles after INIT_DONE", count));
    end
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK, `FMP_OWNER_NONE, "owner NONE after initialization");
  endtask

  // end of test: everything delivered, both copies and the PHY agree with the reference
  task automatic upd_finish(int limit);
    logic [71:0] data;
    logic [31:0] word;
    traffic_stop = 1'b1;
    wait_served(limit, "final drain");
    wait_cycles(64);
    upd_ref.check_delivered("end of test");
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++)
        if (upd_ref.valid[upd_ref.current_fsp][lane][group] &&
            phy.code_rf[lane][group] !== upd_ref.pending[upd_ref.current_fsp][lane][group])
          test_fail($sformatf("PHY model lane %0d group %0d holds %h, expected %h", lane, group,
                              phy.code_rf[lane][group], upd_ref.pending[upd_ref.current_fsp][lane][group]));
    apb_read(`FMP_REG_LANE_STATE, word);
    if (word != 0) test_fail($sformatf("LANE_STATE reads 0x%08h with every change delivered", word));
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++) begin
        if (!upd_ref.valid[upd_ref.current_fsp][lane][group]) continue;
        code_read(upd_ref.current_fsp, lane, group, 1'b1, data);
        if (data !== upd_ref.pending[upd_ref.current_fsp][lane][group])
          test_fail($sformatf("active copy lane %0d group %0d reads %h, expected %h", lane, group, data,
                              upd_ref.pending[upd_ref.current_fsp][lane][group]));
        code_read(upd_ref.current_fsp, lane, group, 1'b0, data);
        if (data !== upd_ref.pending[upd_ref.current_fsp][lane][group])
          test_fail($sformatf("pending copy lane %0d group %0d reads %h, expected %h", lane, group, data,
                              upd_ref.pending[upd_ref.current_fsp][lane][group]));
      end
    if (upd_ref.errors > 0) test_fail(upd_ref.first_error);
  endtask

  // random code writes with random gaps
  task automatic traffic(int count, int gap_max);
    for (int i = 0; i < count && !traffic_stop; i++) begin
      code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
      traffic_writes++;
      wait_cycles(int'($urandom_range(gap_max, 0)));
    end
  endtask

  task automatic dirty_all_lanes();
    for (int lane = 0; lane < NL; lane++)
      for (int group = 0; group < 3; group++) code_write(upd_ref.current_fsp, lane, group, random_word());
  endtask

  task automatic wait_phyupd_window(int limit);
    int count = 0;
    while (!(dfi_phyupd_req && dfi_phyupd_ack)) begin
      @(posedge clk);
      if (++count > limit) test_fail("no phyupd window opened");
    end
  endtask

  task automatic wait_phyupd_idle(int limit);
    int count = 0;
    while (dfi_phyupd_req || dfi_phyupd_ack) begin
      @(posedge clk);
      if (++count > limit) test_fail("phyupd handshake did not end");
    end
  endtask

  task automatic report_latency();
    logic [31:0] word;
    int reg_latency;
    apb_read(`FMP_REG_WORST_LATENCY, word);
    reg_latency = word[`FMP_WORST_LATENCY_CYCLES_LSB +: `FMP_WORST_LATENCY_CYCLES_W];
    $display("RESULT worst_update_latency %0d", upd_ref.worst_latency);
    $display("worst latency at the ports %0d cycles from completion, %0d to %0d from landing, WORST_LATENCY reads %0d",
             upd_ref.worst_latency, upd_ref.worst_latency_low, upd_ref.worst_latency_high, reg_latency);
    if (upd_ref.worst_latency >= cfg_age_max)
      test_fail($sformatf("update latency %0d at the ports reaches AGE_MAX %0d", upd_ref.worst_latency,
                          cfg_age_max));
    if (reg_latency >= cfg_age_max)
      test_fail($sformatf("WORST_LATENCY %0d reaches AGE_MAX %0d", reg_latency, cfg_age_max));
    if (reg_latency + 2 < upd_ref.worst_latency_low || reg_latency > upd_ref.worst_latency_high + 2)
      test_fail($sformatf("WORST_LATENCY %0d outside %0d to %0d seen at the ports", reg_latency,
                          upd_ref.worst_latency_low, upd_ref.worst_latency_high));
    apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
    expect_reg(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CYCLES_MASK, 0, "WORST_LATENCY cleared");
  endtask

  task automatic check_errors(input [31:0] mask, input [31:0] expected, input string what);
    expect_reg(`FMP_REG_ERR_STATUS, mask, expected, what);
  endtask

  // update latency under random legal response delays
  task automatic test_update_latency();
    set_watchdog(400000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    ctrl.background_ctrlupd = 1'b1;
    ctrl.background_lp = 1'b1;
    upd_boot();
    wait_served(8192, "boot");
    traffic(600, 400);
    ctrl.background_ctrlupd = 1'b0;
    ctrl.background_lp = 1'b0;
    upd_finish(8192);
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK, 0,
                 "no latency error or phyupd timeout under a legal controller");
    report_latency();
  endtask

  // changes during every window
  task automatic changes_in_windows();
    forever begin
      wait (traffic_stop || (dfi_phyupd_req && dfi_phyupd_ack));
      if (traffic_stop) break;
      wait_cycles(int'($urandom_range(3, 0)));
      if (dfi_phyupd_req && !traffic_stop) windows_with_changes++;
      while (dfi_phyupd_req && !traffic_stop) begin
        code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
        traffic_writes++;
      end
    end
  endtask

  // full batches: every lane and group dirty, window held at most 64 cycles
  task automatic test_window_length();
    int rounds = 12;
    int full_windows = 0;
    int code_windows;
    set_watchdog(300000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(256, 1024, 4096, 64, 64);
    wait_served(8192, "boot");
    traffic_stop = 1'b0;
    windows_with_changes = 0;
    code_windows = window_count[WIN_PHYUPD];
    fork
      changes_in_windows();
    join_none
    for (int round = 0; round < rounds; round++) begin
      wait_phyupd_idle(4096);
      dirty_all_lanes();
      wait_phyupd_window(8192);
      if (upd_ref.dirty_count(cyc) == NL) full_windows++;
      wait_phyupd_idle(4096);
    end
    code_windows = window_count[WIN_PHYUPD] - code_windows;
    $display("RESULT max_code_window %0d", phyupd_window_max[cfg_code_type]);
    $display("code windows %0d, with APB code writes during the window %0d", code_windows, windows_with_changes);
    if (windows_with_changes < code_windows) test_fail("a code window passed without a change during it");
    $display("lanes in the largest batch %0d of %0d, full-batch windows %0d", upd_ref.max_lanes_per_window, NL,
             full_windows);
    if (phyupd_window_max[cfg_code_type] > 64)
      test_fail($sformatf("code window held %0d cycles", phyupd_window_max[cfg_code_type]));
    if (upd_ref.max_lanes_per_window < NL)
      test_fail($sformatf("no window carried all %0d lanes (largest batch %0d)", NL, upd_ref.max_lanes_per_window));
    upd_finish(8192);
  endtask

  // refresh-aligned requests: none before AGE_SOFT, and from AGE_SOFT within four cycles of a refresh
  task automatic test_refresh_aligned();
    int age_soft = 600;
    int age_hard = 3000;
    longint written;
    longint raised;
    longint first_due_refresh;
    int aligned = 0;
    set_watchdog(600000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(age_soft, age_hard, 4096, 64, 64);
    wait_served(8192, "boot");
    refresh_match_word = ctrl.refresh_cmd;
    refresh_mask_word = ctrl.refresh_mask;
    apb_write(`FMP_REG_REFRESH_MATCH, refresh_match_word[31:0]);
    apb_write(`FMP_REG_REFRESH_MATCH + 4, refresh_match_word[63:32]);
    apb_write(`FMP_REG_REFRESH_MASK, refresh_mask_word[31:0]);
    apb_write(`FMP_REG_REFRESH_MASK + 4, refresh_mask_word[63:32]);
    for (int round = 0; round < 16; round++) begin
      ctrl.refresh_interval = 150 + 37 * round;
      wait_phyupd_idle(4096);
      wait_cycles(int'($urandom_range(300, 0)));
      code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
      written = apb_done_cycle;
      first_due_refresh = -1;
      while (!dfi_phyupd_req) begin
        @(posedge clk);
        if (first_due_refresh < 0 && last_refresh_cycle > written + age_soft + upd_ref.land_slack)
          first_due_refresh = last_refresh_cycle;
        if (cyc - written > age_hard + 100) test_fail("no phyupd by AGE_HARD");
      end
      raised = cyc;
      if (raised - written < age_soft)
        test_fail($sformatf("phyupd raised at age %0d, below AGE_SOFT %0d", raised - written, age_soft));
      if (raised - written < age_hard) begin
        if (raised - last_refresh_cycle > 5)
          test_fail($sformatf("phyupd raised at age %0d, %0d cycles after the last refresh", raised - written,
                              raised - last_refresh_cycle));
        aligned++;
      end
      if (first_due_refresh >= 0 && raised > first_due_refresh + 5)
        test_fail($sformatf("refresh at cycle %0d past AGE_SOFT raised no phyupd (raised at %0d)", first_due_refresh,
                            raised));
      wait_served(8192, "refresh-aligned window");
    end
    $display("refresh-aligned requests %0d of 16", aligned);
    if (aligned == 0) test_fail("no request was refresh-aligned");

    // alignment off: only AGE_HARD raises the request
    apb_write(`FMP_REG_CTRL, ctrl_value_with(`FMP_CTRL_REFRESH_ALIGN_EN_LSB, 1'b0));
    for (int round = 0; round < 3; round++) begin
      wait_phyupd_idle(4096);
      code_write(upd_ref.current_fsp, random_lane(), 0, random_word());
      written = apb_done_cycle;
      while (!dfi_phyupd_req) @(posedge clk);
      if (cyc - written < age_hard - upd_ref.land_slack)
        test_fail($sformatf("phyupd raised at age %0d with refresh alignment off", cyc - written));
      wait_served(8192, "window at AGE_HARD");
    end
    ctrl.refresh_interval = 0;
    upd_finish(8192);
  endtask

  function automatic logic [31:0] ctrl_value_with(int bit_index, bit value);
    logic [31:0] word;
    word = ctrl_shadow;
    word[bit_index] = value;
    ctrl_shadow = word;
    return word;
  endfunction

  // a controller that does not answer, then answers again
  task automatic test_no_ack();
    int withdrawn;
    set_watchdog(400000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    upd_boot();
    wait_served(8192, "boot");
    inv.escalation_check = 1'b1;

    // neither request answered: withdrawal, errors, escalation, no hang
    ctrl.phyupd_mode = CTRL_NEVER;
    ctrl.phymstr_mode = CTRL_NEVER;
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    code_write(upd_ref.current_fsp, 0, 0, random_word());
    wait_cycles(upd_ref.land_slack);
    expect_reg(`FMP_REG_LANE_STATE, 32'hffffffff, 32'h1, "lane 0 dirty and nothing in flight");
    wait_cycles(cfg_age_max + 2000);
    if (ctrl.phyupd_withdrawn == 0) test_fail("no phyupd request was withdrawn");
    if (ctrl.phymstr_requests == 0) test_fail("no escalation to phymstr at AGE_MAX");
    if (ctrl.phymstr_withdrawn == 0) test_fail("unanswered phymstr request not withdrawn");
    check_errors(`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_PHYMSTR_TIMEOUT_MASK |
                 `FMP_ERR_STATUS_LATENCY_MASK,
                 `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_PHYMSTR_TIMEOUT_MASK |
                 `FMP_ERR_STATUS_LATENCY_MASK, "errors of an unanswered controller");
    expect_reg(`FMP_REG_ID, 32'hffffffff, `FMP_ID_RESET, "APB still answers");

    // phyupd answered again: the lane is served
    ctrl.phyupd_mode = CTRL_RANDOM;
    wait_served(cfg_age_max + 2000, "phyupd answered again");
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);

    // phymstr answered, phyupd not: escalation serves the lane
    ctrl.phyupd_mode = CTRL_NEVER;
    ctrl.phymstr_mode = CTRL_RANDOM;
    withdrawn = ctrl.phymstr_withdrawn;
    code_write(upd_ref.current_fsp, NL - 1, 2, random_word());
    wait_served(cfg_age_max + 4000, "served through phymstr");
    if (ctrl.phymstr_acks == 0) test_fail("phymstr window never opened");
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK, `FMP_ERR_STATUS_LATENCY_MASK, "latency error at AGE_MAX");

    // escalation off: the latency error and its interrupt, no phymstr
    wait_served(cfg_age_max + 4000, "before escalation off");
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    apb_write(`FMP_REG_CTRL, ctrl_value_with(`FMP_CTRL_PHYMSTR_ESC_EN_LSB, 1'b0));
    apb_write(`FMP_REG_ERR_IRQ_EN, `FMP_ERR_STATUS_LATENCY_MASK);
    withdrawn = ctrl.phymstr_requests;
    code_write(upd_ref.current_fsp, 0, 1, random_word());
    wait_cycles(cfg_age_max + 1000);
    if (ctrl.phymstr_requests != withdrawn) test_fail("phymstr raised with escalation disabled");
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK, `FMP_ERR_STATUS_LATENCY_MASK, "latency error without escalation");
    if (!irq) test_fail("irq low with LATENCY set and enabled");
    apb_write(`FMP_REG_CTRL, ctrl_value_with(`FMP_CTRL_PHYMSTR_ESC_EN_LSB, 1'b1));
    apb_write(`FMP_REG_ERR_IRQ_EN, 0);

    // both answered
    ctrl.phyupd_mode = CTRL_RANDOM;
    inv.escalation_check = 1'b1;
    traffic(40, 200);
    upd_finish(cfg_age_max + 2000);
  endtask

  // random controller behaviour in phases, legal and not, under random code traffic
  task automatic controller_phases(int phases);
    int mode;
    for (int phase = 0; phase < phases && !traffic_stop; phase++) begin
      mode = int'($urandom_range(9, 0));
      ctrl.phyupd_mode = CTRL_RANDOM;
      ctrl.phymstr_mode = CTRL_RANDOM;
      ctrl.phyupd_delay_min = 1;
      case (mode)
        0: ctrl.phyupd_mode = CTRL_NEVER;
        1: begin
          ctrl.phyupd_mode = CTRL_NEVER;
          ctrl.phymstr_mode = CTRL_NEVER;
        end
        2: begin
          ctrl.phyupd_mode = CTRL_FIXED;
          ctrl.phyupd_fixed_delay = 1;
        end
        3: begin
          ctrl.phyupd_mode = CTRL_FIXED;
          ctrl.phyupd_fixed_delay = cfg_phyupd_resp - 1;
        end
        4: ctrl.phyupd_delay_min = cfg_phyupd_resp - 4;
        default: ;
      endcase
      for (int step = 0; step < 20 && !traffic_stop; step++) begin
        wait_cycles(int'($urandom_range(400, 50)));
        if (mode == 5 && !dfi_phyupd_req && !dfi_phyupd_ack && !dfi_phymstr_req && !dfi_phymstr_ack &&
            !dfi_ctrlupd_req && !dfi_lp_ctrl_req && !dfi_lp_data_req)
          ctrl.pulse_phyupd_ack();
      end
    end
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    ctrl.phyupd_delay_min = 1;
  endtask

  task automatic test_random_stress();
    set_watchdog(3000000);
    ctrl.background_ctrlupd = 1'b1;
    ctrl.background_lp = 1'b1;
    upd_boot();
    upd_config(int'($urandom_range(1500, 300)), int'($urandom_range(3000, 1600)), 4096,
               int'($urandom_range(64, 4)), int'($urandom_range(64, 24)));
    wait_served(8192, "boot");
    traffic_stop = 1'b0;
    fork
      controller_phases(12);
      traffic(700, 300);
    join_any
    traffic_stop = 1'b1;
    wait fork;
    ctrl.background_ctrlupd = 1'b0;
    ctrl.background_lp = 1'b0;
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    upd_finish(3 * cfg_age_max);
  endtask

  // an access and a controller request in the first cycle after the power-up reset
  task automatic test_powerup_access();
    logic [31:0] word;
    set_watchdog(100000);
    fork
      ctrl.ctrlupd(8);
      apb_read(`FMP_REG_ID, word);
    join
    if (word !== `FMP_ID_RESET) test_fail($sformatf("ID reads 0x%08h in the first access after power-up", word));
    if (dfi_ctrlupd_ack) test_fail("ctrlupd acknowledged with nothing pending");
    upd_boot();
    traffic(20, 200);
    upd_finish(8192);
  endtask

  // words left invalid are skipped by every stream
  task automatic test_partial_valid();
    set_watchdog(400000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot(1'b0);
    upd_config(128, 512, 4096, 64, 64);
    wait_served(8192, "boot");
    for (int round = 0; round < 40; round++) begin
      code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
      wait_cycles(int'($urandom_range(600, 0)));
    end
    upd_finish(8192);
  endtask

  // the latency record after a clear follows the next served lane
  task automatic test_worst_clear();
    set_watchdog(200000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 1024, 4096, 64, 64);
    wait_served(8192, "boot");
    for (int round = 0; round < 3; round++) begin
      upd_ref.clear_worst();
      apb_write(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CLEAR_MASK);
      expect_reg(`FMP_REG_WORST_LATENCY, `FMP_WORST_LATENCY_CYCLES_MASK, 0, "WORST_LATENCY cleared");
      code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
      wait_served(8192, "served after a clear");
      report_latency();
    end
    upd_finish(8192);
  endtask

  // a change left unserved past the age range: the record saturates at 8,191
  task automatic test_latency_saturation();
    logic [31:0] word;
    int hold = 9000;
    int recorded;
    void'($value$plusargs("HOLD=%d", hold));
    set_watchdog(200000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    wait_served(8192, "boot");
    apb_write(`FMP_REG_CTRL, ctrl_value_with(`FMP_CTRL_PHYMSTR_ESC_EN_LSB, 1'b0));
    apb_write(`FMP_REG_ERR_IRQ_EN, `FMP_ERR_STATUS_LATENCY_MASK);
    ctrl.phyupd_mode = CTRL_NEVER;
    ctrl.phymstr_mode = CTRL_NEVER;
    code_write(upd_ref.current_fsp, NL - 1, 1, random_word());
    wait_cycles(hold);
    if (ctrl.phymstr_requests != 0) test_fail("phymstr raised with escalation disabled");
    ctrl.phyupd_mode = CTRL_RANDOM;
    wait_served(8192, "served after a long hold");
    apb_read(`FMP_REG_WORST_LATENCY, word);
    recorded = word[`FMP_WORST_LATENCY_CYCLES_LSB +: `FMP_WORST_LATENCY_CYCLES_W];
    $display("worst latency at the ports %0d, %0d to %0d from landing, WORST_LATENCY reads %0d", upd_ref.worst_latency,
             upd_ref.worst_latency_low, upd_ref.worst_latency_high, recorded);
    if (upd_ref.worst_latency_low > 8191 && recorded != 8191)
      test_fail($sformatf("WORST_LATENCY reads %0d after a latency of %0d, expected the saturated 8191", recorded,
                          upd_ref.worst_latency));
    if (upd_ref.worst_latency_high + 2 < 8191 &&
        (recorded + 2 < upd_ref.worst_latency_low || recorded > upd_ref.worst_latency_high + 2))
      test_fail($sformatf("WORST_LATENCY reads %0d, outside %0d to %0d seen at the ports", recorded,
                          upd_ref.worst_latency_low, upd_ref.worst_latency_high));
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK, `FMP_ERR_STATUS_LATENCY_MASK, "latency error");
    apb_write(`FMP_REG_ERR_IRQ_EN, 0);
    apb_write(`FMP_REG_CTRL, ctrl_value_with(`FMP_CTRL_PHYMSTR_ESC_EN_LSB, 1'b1));
    upd_finish(8192);
  endtask

  // the interrupt follows the timeout flag of a withdrawal by one cycle and falls when it is cleared
  task automatic test_irq_timing();
    set_watchdog(200000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    wait_served(8192, "boot");
    ctrl.phyupd_mode = CTRL_NEVER;
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    apb_write(`FMP_REG_ERR_IRQ_EN, `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK);
    if (irq) test_fail("irq high with every error clear");
    code_write(upd_ref.current_fsp, 0, 0, random_word());
    while (!dfi_phyupd_req) @(posedge clk);
    while (dfi_phyupd_req) @(posedge clk);
    if (irq) test_fail("irq high in the withdrawal cycle, before the flag is set");
    @(posedge clk);
    if (!irq) begin
      int late = 1;
      while (!irq && late < 64) begin
        @(posedge clk);
        late++;
      end
      test_fail($sformatf("irq rose %0d cycles after the withdrawal cycle that sets PHYUPD_TIMEOUT, not 1", late));
    end
    apb_write(`FMP_REG_ERR_STATUS, `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK);
    @(posedge clk);
    if (irq && !dfi_phyupd_req) test_fail("irq still high after PHYUPD_TIMEOUT was cleared");
    apb_write(`FMP_REG_ERR_IRQ_EN, 0);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_finish(8192);
  endtask

  // apb code write completing at every offset of an apply stream; the acknowledge comes a fixed
  // time after the request, so the write can also be placed just before the window opens
  task automatic test_r1_write_during_stream();
    int ack_delay = 12;
    int first = -4;
    int ind_wait = 0;
    longint start_cycle;
    longint request_cycle;
    int last = 3 * NL + 8;
    int span = last - first + 1;
    int hit[int];
    int offset;
    int target;
    int group;
    int missing;
    int start_delay;
    logic [71:0] value;
    set_watchdog(4000000);
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = ack_delay;
    upd_boot();
    upd_config(128, 1024, 4096, 64, 64);
    wait_served(8192, "boot");
    for (int round = 0; round < 3 * span; round++) begin
      offset = first + round % span;
      target = (round / span + round) % NL;
      group = round % 3;
      wait_phyupd_idle(4096);
      dirty_all_lanes();
      value = random_word();
      apb_write(`FMP_REG_IND_ADDR, code_index(upd_ref.current_fsp, target, group, 1'b0));
      apb_write(`FMP_REG_IND_DATA, value[31:0]);
      apb_write(`FMP_REG_IND_DATA + 4, value[63:32]);
      apb_write(`FMP_REG_IND_DATA + 8, {24'd0, value[71:64]});
      while (!dfi_phyupd_req) @(posedge clk);
      request_cycle = cyc;

      // the write completes two cycles after its start plus the wait states seen last time
      start_delay = ack_delay + offset - 2 - ind_wait;
      if (start_delay > 0) wait_cycles(start_delay);
      start_cycle = cyc;
      apb_write(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
      upd_ref.code_write(upd_ref.current_fsp, target, group, value, apb_done_cycle);
      ind_wait = int'(apb_done_cycle - start_cycle) - 2;
      @(posedge clk);
      if (phyupd_ack_cycle < request_cycle) begin
        wait_phyupd_window(8192);
        @(posedge clk);
      end
      offset = int'(apb_done_cycle - phyupd_ack_cycle);
      if (hit.exists(offset)) hit[offset]++;
      else hit[offset] = 1;
    end
    missing = 0;
    for (int i = first; i <= last; i++)
      if (!hit.exists(i)) begin
        missing++;
        $display("completion offset %0d from the acknowledge not reached", i);
      end
    $display("write completion offsets %0d to %0d: %0d missed", first, last, missing);
    if (missing > 0) test_fail($sformatf("%0d completion offsets around the stream not reached", missing));
    upd_finish(8192);
    report_latency();
  endtask

  // writes to a set point that is not current
  task automatic test_r4_write_other_fsp();
    logic [71:0] words[4][16][3];
    logic [71:0] data;
    logic [31:0] word;
    int beats_before;
    set_watchdog(300000);
    upd_boot();
    wait_served(8192, "boot");
    beats_before = upd_ref.beats;
    for (int fsp = 0; fsp < NF; fsp++) begin
      if (fsp == upd_ref.current_fsp) continue;
      for (int lane = 0; lane < NL; lane++)
        for (int group = 0; group < 3; group++) begin
          words[fsp][lane][group] = random_word();
          code_write(fsp, lane, group, words[fsp][lane][group]);
        end
    end
    apb_read(`FMP_REG_LANE_STATE, word);
    if (word != 0) test_fail($sformatf("LANE_STATE 0x%08h after writes to other set points", word));
    wait_cycles(cfg_age_max + 1000);
    if (upd_ref.beats != beats_before)
      test_fail($sformatf("%0d code-bus beats after writes to other set points", upd_ref.beats - beats_before));
    for (int fsp = 0; fsp < NF; fsp++) begin
      if (fsp == upd_ref.current_fsp) continue;
      for (int lane = 0; lane < NL; lane++)
        for (int group = 0; group < 3; group++) begin
          code_read(fsp, lane, group, 1'b0, data);
          if (data !== words[fsp][lane][group])
            test_fail($sformatf("set point %0d lane %0d group %0d pending reads %h, expected %h", fsp, lane, group,
                                data, words[fsp][lane][group]));
          code_read(fsp, lane, group, 1'b1, data);
          if (data !== words[fsp][lane][group])
            test_fail($sformatf("set point %0d lane %0d group %0d active reads %h, expected %h", fsp, lane, group,
                                data, words[fsp][lane][group]));
        end
    end
    word = 0;
    for (int fsp = 0; fsp < NF; fsp++) word[`FMP_STATUS_FSP_VALID_LSB + fsp] = 1'b1;
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_FSP_VALID_MASK, word, "every set point valid");

    // code indexes outside the build and writes to the active copy are refused
    if (NF < 4) refused_code_access(NF, 0, 0, `FMP_IND_CODE_PENDING, "set point beyond the build");
    if (NL < 16) refused_code_access(0, NL, 0, `FMP_IND_CODE_PENDING, "lane beyond the build");
    refused_code_access(0, 1, 3, `FMP_IND_CODE_PENDING, "group 3 at a lane that holds no CA word");
    refused_code_access(0, 0, 0, `FMP_IND_CODE_ACTIVE, "write to the active copy");
    apb_read(`FMP_REG_LANE_STATE, word);
    if (word != 0) test_fail($sformatf("LANE_STATE 0x%08h after refused code writes", word));

    // the current set point still works
    traffic(20, 100);
    upd_finish(8192);
  endtask

  task automatic refused_code_access(int fsp, int lane, int group, logic [3:0] target, string what);
    logic [31:0] address;
    address = '0;
    address[`FMP_IND_ADDR_INDEX_LSB +: `FMP_IND_ADDR_INDEX_W] = fsp * 64 + lane * 4 + group;
    address[`FMP_IND_ADDR_TARGET_LSB +: `FMP_IND_ADDR_TARGET_W] = target;
    apb_write(`FMP_REG_IND_ADDR, address);
    apb_write(`FMP_REG_IND_DATA, $urandom);
    apb_write_expect_error(`FMP_REG_IND_CTRL, `FMP_IND_CTRL_WRITE_MASK);
    if (test_done) return;
    $display("refused as expected: %s", what);
  endtask

  // commit while windows keep coming: the response time changes only between requests
  task automatic test_commit_safe_point();
    int withdrawn;
    int early;
    set_watchdog(400000);
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 40;
    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    wait_served(8192, "boot");
    early = 0;
    for (int round = 0; round < 6; round++) begin
      // a shorter response time committed while a request waits must not cut it short
      withdrawn = ctrl.phyupd_withdrawn;
      inv.phyupd_resp = 64;
      code_write(upd_ref.current_fsp, random_lane(), 0, random_word());
      while (!dfi_phyupd_req) @(posedge clk);
      apb_write(`FMP_REG_T_PHYUPD_RESP, 16);
      apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
      wait_phyupd_idle(4096);
      if (ctrl.phyupd_withdrawn != withdrawn) early++;
      wait_commit(1000);
      limits_settled();
      wait_served(4096, "served with the old response time");

      // now in effect: the next request is withdrawn
      withdrawn = ctrl.phyupd_withdrawn;
      code_write(upd_ref.current_fsp, random_lane(), 1, random_word());
      while (ctrl.phyupd_withdrawn == withdrawn) begin
        @(posedge clk);
        if (upd_ref.all_served()) test_fail("request acknowledged after 40 cycles with a response time of 16");
      end

      // and back, committed while the withdrawn request retries
      apb_write(`FMP_REG_T_PHYUPD_RESP, 64);
      apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
      wait_commit(4096);
      inv.phyupd_resp = 64;
      wait_served(8192, "served after the response time returned");
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    end
    if (early > 0) test_fail($sformatf("%0d requests cut short by a commit before the safe point", early));

    // a shorter window committed while a full batch streams must not cut that batch
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_config(128, 1024, 4096, 64, 64);
    for (int round = 0; round < 4; round++) begin
      int sent_before;
      wait_phyupd_idle(4096);
      dirty_all_lanes();
      wait_phyupd_window(8192);
      sent_before = upd_ref.lanes_applied;
      if (upd_ref.dirty_count(cyc) < NL) test_fail("batch not full in the window-length commit check");
      apb_write(`FMP_REG_T_PHYUPD_TYPE + 4 * cfg_code_type, round % 2 ? 64 : 32);
      apb_write(`FMP_REG_COMMIT, `FMP_COMMIT_COMMIT_MASK);
      wait_phyupd_idle(4096);
      if (round % 2 == 0 && upd_ref.lanes_applied - sent_before < NL)
        test_fail($sformatf("window carried %0d of %0d lanes after a shorter window was committed in it",
                            upd_ref.lanes_applied - sent_before, NL));
      wait_commit(1000);
      limits_settled();
      wait_served(8192, "after a window-length commit");
    end
    upd_finish(8192);
  endtask

  // short window: only whole lanes that fit, the rest in later windows
  task automatic test_case1_short_window();
    int window = 24;
    void'($value$plusargs("SHORT_WINDOW=%d", window));
    set_watchdog(400000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(256, 1024, 4096, 64, window);
    wait_served(8192, "boot");
    for (int round = 0; round < 6; round++) begin
      dirty_all_lanes();
      wait_served(4096, "short windows");
      if (ctrl.phymstr_requests != 0) test_fail("escalation while short windows were answered");
    end
    if (phyupd_window_max[cfg_code_type] > window)
      test_fail($sformatf("window of %0d cycles held %0d", window, phyupd_window_max[cfg_code_type]));
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK, 0, "no latency error");
    upd_finish(8192);
    report_latency();
  endtask

  // reset alone, in a stream and in a handshake, and an access right after it
  task automatic reset_and_first_cycle(string where);
    logic [31:0] word;
    int beats_before;
    traffic_stop = 1'b1;
    tb_reset(4 + int'($urandom_range(6, 0)));
    beats_before = upd_ref.beats;
    fork
      ctrl.ctrlupd(8);
      ctrl.pulse_phyupd_ack();
      apb_read(`FMP_REG_ID, word);
    join
    if (word !== `FMP_ID_RESET) test_fail($sformatf("%s: ID reads 0x%08h after reset", where, word));
    expect_reg(`FMP_REG_LANE_STATE, 32'hffffffff, 0, "lanes clean after reset");
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK | `FMP_STATUS_FSP_VALID_MASK, `FMP_OWNER_FREQ,
               "owner FREQ and no valid record after reset");
    expect_reg(`FMP_REG_ERR_STATUS, 32'hffffffff, 0, "no error after reset");
    expect_reg(`FMP_REG_WORST_LATENCY, 32'hffffffff, 0, "no latency record after reset");
    expect_reg(`FMP_REG_T_PHYUPD_RESP, 32'hffffffff, `FMP_T_PHYUPD_RESP_RESET, "T_PHYUPD_RESP reset value");
    expect_reg(`FMP_REG_AGE_HARD, 32'hffffffff, `FMP_AGE_HARD_RESET, "AGE_HARD reset value");
    expect_reg(`FMP_REG_T_PHYUPD_TYPE, 32'hffffffff, `FMP_T_PHYUPD_TYPE_RESET_0, "T_PHYUPD_TYPE0 reset value");
    expect_reg(`FMP_REG_REFRESH_MASK, 32'hffffffff, 0, "REFRESH_MASK reset value");
    if (dfi_init_complete) test_fail($sformatf("%s: dfi_init_complete high after reset", where));
    wait_cycles(200);
    if (upd_ref.beats != beats_before) test_fail($sformatf("%s: code-bus beats after reset", where));
    if (dfi_ctrlupd_ack) test_fail($sformatf("%s: ctrlupd acknowledged with nothing pending", where));
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    traffic_stop = 1'b0;
  endtask

  task automatic test_reset_mid_traffic();
    set_watchdog(400000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    wait_served(8192, "boot");

    // in a stream
    traffic_stop = 1'b0;
    fork
      traffic(1000, 20);
    join_none
    while (!m_code_valid) @(posedge clk);
    wait_cycles(int'($urandom_range(3, 0)));
    reset_and_first_cycle("reset in a stream");

    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    wait_served(8192, "boot after reset");

    // in a handshake, before the acknowledge
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 30;
    code_write(upd_ref.current_fsp, random_lane(), 0, random_word());
    while (!dfi_phyupd_req) @(posedge clk);
    wait_cycles(10);
    reset_and_first_cycle("reset in a phyupd handshake");

    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 256, 4096, 64, 64);
    wait_served(8192, "boot after second reset");
    traffic(50, 100);
    upd_finish(8192);
  endtask

  // controller misbehaviour: acknowledges without request and in the withdrawal cycle, collisions
  task automatic test_ctrl_protocol();
    int beats_before;
    int delay;
    set_watchdog(600000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 256, 4096, 32, 64);
    wait_served(8192, "boot");

    // acknowledge without request
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    beats_before = upd_ref.beats;
    ctrl.pulse_phyupd_ack();
    wait_cycles(20);
    ctrl.pulse_phymstr_ack();
    wait_cycles(20);
    if (upd_ref.beats != beats_before) test_fail("beats after an acknowledge without request");
    check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK, `FMP_ERR_STATUS_PROTOCOL_MASK, "protocol error flagged");

    // acknowledge around the withdrawal cycle
    for (delay = 30; delay <= 35; delay++) begin
      ctrl.phyupd_mode = CTRL_FIXED;
      ctrl.phyupd_fixed_delay = delay;
      code_write(upd_ref.current_fsp, random_lane(), 0, random_word());
      while (!dfi_phyupd_req) @(posedge clk);
      wait_phyupd_idle(4096);
      ctrl.phyupd_mode = CTRL_RANDOM;
      wait_served(8192, $sformatf("after an acknowledge %0d cycles late", delay));
    end

    // ctrlupd in the cycle phyupd rises, low power while phyupd is outstanding
    ctrl.collide_ctrlupd = 1'b1;
    ctrl.collide_lp = 1'b1;
    ctrl.phyupd_mode = CTRL_FIXED;
    ctrl.phyupd_fixed_delay = 10;
    for (int round = 0; round < 4; round++) begin
      code_write(upd_ref.current_fsp, random_lane(), 1, random_word());
      wait_served(8192, "served despite collisions");
    end
    ctrl.collide_ctrlupd = 1'b0;
    ctrl.collide_lp = 1'b0;
    ctrl.phyupd_mode = CTRL_RANDOM;

    upd_finish(8192);
  endtask

  // acknowledge dropped while the request is high, at every point of the window
  task automatic test_ack_drop();
    set_watchdog(600000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 256, 4096, 32, 64);
    wait_served(8192, "boot");
    // acknowledge dropped while the request is high: flagged, lane finished, request down within four cycles
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    for (int hold = 1; hold <= 12; hold++) begin
      longint fell;
      ctrl.phyupd_mode = CTRL_RANDOM;
      ctrl.phyupd_ack_hold = hold;
      dirty_all_lanes();
      wait_phyupd_window(8192);
      while (dfi_phyupd_ack) @(posedge clk);
      fell = cyc;
      while (dfi_phyupd_req) begin
        @(posedge clk);
        if (cyc - fell > 4 + 3) test_fail($sformatf("request high %0d cycles after the acknowledge fell", cyc - fell));
      end
      ctrl.phyupd_ack_hold = 0;
      check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK, `FMP_ERR_STATUS_PROTOCOL_MASK, "acknowledge fell early");
      apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
      wait_served(8192, "served after an acknowledge fell early");
    end

    upd_finish(8192);
  endtask

  // a controller that never drops its phyupd acknowledge: the wait ends after T_PHYUPD_RESP cycles
  // with PROTOCOL, no request rises over the stuck acknowledge, and updates go on once it falls
  task automatic test_ack_stuck();
    logic [31:0] word;
    longint fell;
    longint last;
    longint stuck_end;
    bit saw_none;
    bit saw_phyupd;
    set_watchdog(200000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_boot();
    upd_config(128, 256, 4096, 32, 64);
    wait_served(8192, "boot");
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);
    apb_write(`FMP_REG_ERR_IRQ_EN, `FMP_ERR_STATUS_PROTOCOL_MASK);
    if (irq) test_fail("irq high with every error clear");

    // a window whose acknowledge then stays high
    code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
    wait_phyupd_window(8192);
    ctrl.phyupd_ack_force <= 1'b1;
    while (dfi_phyupd_req) @(posedge clk);
    fell = cyc;
    last = fell + cfg_phyupd_resp - 1;
    while (cyc <= last + 1) begin
      if (irq) test_fail($sformatf("irq at cycle %0d, before the wait for the acknowledge reached %0d cycles",
                                   cyc - fell + 1, cfg_phyupd_resp));
      @(posedge clk);
    end
    if (!irq) test_fail("irq low in the second cycle after the limit of the wait for the acknowledge");
    if (!dfi_phyupd_ack) test_fail("acknowledge not held by the controller model");
    expect_reg(`FMP_REG_STATUS, `FMP_STATUS_OWNER_MASK, `FMP_OWNER_NONE, "owner NONE with the acknowledge stuck");
    check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK, `FMP_ERR_STATUS_PROTOCOL_MASK, "acknowledge stuck after a window");
    apb_write(`FMP_REG_ERR_STATUS, 32'hffffffff);

    // a lane falls due while the acknowledge is still high: the request is held back, the owner
    // alternates between PHYUPD and NONE, and no request rises
    code_write(upd_ref.current_fsp, random_lane(), int'($urandom_range(2, 0)), random_word());
    saw_none = 1'b0;
    saw_phyupd = 1'b0;
    stuck_end = cyc + 1200;
    fork
      begin
        while (cyc < stuck_end) begin
          if (dfi_phyupd_req) test_fail("phyupd request raised over a stuck acknowledge");
          if (dfi_phymstr_req) test_fail("phymstr request while the lane is below AGE_MAX");
          @(posedge clk);
        end
      end
      begin
        while (cyc < stuck_end - 8) begin
          apb_read(`FMP_REG_STATUS, word);
          if (word[`FMP_STATUS_OWNER_LSB+:`FMP_STATUS_OWNER_W] == `FMP_OWNER_NONE) saw_none = 1'b1;
          if (word[`FMP_STATUS_OWNER_LSB+:`FMP_STATUS_OWNER_W] == `FMP_OWNER_PHYUPD) saw_phyupd = 1'b1;
        end
      end
    join
    if (!saw_phyupd) test_fail("owner never PHYUPD while a lane was due over the stuck acknowledge");
    if (!saw_none) test_fail("owner never back to NONE while the acknowledge was stuck");
    check_errors(`FMP_ERR_STATUS_PROTOCOL_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_LATENCY_MASK,
                 `FMP_ERR_STATUS_PROTOCOL_MASK, "requests held back over a stuck acknowledge");
    apb_write(`FMP_REG_ERR_IRQ_EN, 0);

    // the controller lets go: the lane is served and traffic goes on
    ctrl.phyupd_ack_force <= 1'b0;
    wait_served(8192, "served once the acknowledge fell");
    traffic(40, 200);
    upd_finish(8192);
    check_errors(`FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK | `FMP_ERR_STATUS_LATENCY_MASK, 0,
                 "no timeout or latency error around a stuck acknowledge");
  endtask

  // refused transfers, their read data and the state they leave alone
  int pslv_refused = 0;
  int pslv_in_stream = 0;
  int pslv_legal_ops = 0;
  logic [31:0] pslv_snap[int];
  logic [31:0] pslv_scratch[int];

  function automatic bit pslv_span(logic [15:0] addr, logic [15:0] first, logic [15:0] last);
    return addr >= first && addr <= last;
  endfunction

  // word addresses of the register map
  function automatic bit pslv_mapped(logic [15:0] addr);
    if (addr[1:0] != 2'd0) return 1'b0;
    return pslv_span(addr, `FMP_REG_ID, `FMP_REG_STRIKE_COUNT) ||
           pslv_span(addr, `FMP_REG_T_PHYUPD_RESP, `FMP_REG_CA_TRACK) ||
           pslv_span(addr, `FMP_REG_RETRAIN, `FMP_REG_RETRAIN_AGE) ||
           pslv_span(addr, `FMP_REG_T_LP_WAKEUP, `FMP_REG_T_LP_WAKEUP + 4 * (`FMP_REG_T_LP_WAKEUP_COUNT - 1)) ||
           pslv_span(addr, `FMP_REG_FREQ_MAP, `FMP_REG_FREQ_VALID) ||
           pslv_span(addr, `FMP_REG_REFRESH_MATCH, `FMP_REG_OPERAND_SHIFT) ||
           pslv_span(addr, `FMP_REG_SLOT, `FMP_REG_SLOT + 4 * (`FMP_REG_SLOT_COUNT - 1)) ||
           pslv_span(addr, `FMP_REG_IND_ADDR, `FMP_REG_IND_MASK) ||
           pslv_span(addr, `FMP_REG_SAT_LANE, `FMP_REG_SAT_LANE + 4 * (`FMP_REG_SAT_LANE_COUNT - 1)) ||
           pslv_span(addr, `FMP_REG_TRAIN_CTRL, `FMP_REG_RETRAIN_CTRL);
  endfunction

  function automatic bit pslv_absent_lane(logic [15:0] addr);
    return pslv_span(addr, `FMP_REG_SAT_LANE + 16'(4 * NL), `FMP_REG_SAT_LANE + 4 * (`FMP_REG_SAT_LANE_COUNT - 1)) &&
           addr[1:0] == 2'd0;
  endfunction

  function automatic bit pslv_read_only(logic [15:0] addr);
    return addr == `FMP_REG_ID || addr == `FMP_REG_BUILD || addr == `FMP_REG_STATUS || addr == `FMP_REG_LANE_STATE ||
           addr == `FMP_REG_VREF_STATUS || addr == `FMP_REG_CA_STATE || addr == `FMP_REG_RETRAIN_STATUS ||
           addr == `FMP_REG_STRIKE_COUNT;
  endfunction

  // registers that hold still while tracking and code traffic run
  function automatic bit pslv_steady(logic [15:0] addr);
    return addr == `FMP_REG_ID || addr == `FMP_REG_BUILD || addr == `FMP_REG_CTRL || addr == `FMP_REG_ERR_IRQ_EN ||
           addr == `FMP_REG_TRAIN_ERR || addr == `FMP_REG_TRAIN_CTRL || addr == `FMP_REG_FSP_SWITCH ||
           addr == `FMP_REG_COMMIT || pslv_span(addr, `FMP_REG_T_PHYUPD_RESP, `FMP_REG_VREF_INTERVAL) ||
           pslv_span(addr, `FMP_REG_T_LP_WAKEUP, `FMP_REG_T_LP_WAKEUP + 4 * (`FMP_REG_T_LP_WAKEUP_COUNT - 1)) ||
           pslv_span(addr, `FMP_REG_FREQ_MAP, `FMP_REG_FREQ_VALID) ||
           pslv_span(addr, `FMP_REG_REFRESH_MATCH, `FMP_REG_OPERAND_SHIFT) ||
           pslv_span(addr, `FMP_REG_SLOT, `FMP_REG_SLOT + 4 * (`FMP_REG_SLOT_COUNT - 1));
  endfunction

  task automatic pslv_refuse(bit write, logic [15:0] addr, logic [31:0] data, string what);
    logic [31:0] rdata;
    bit err;
    int beats;
    beats = phy.code_beats;
    apb_access(write, addr, data, rdata, err);
    if (!err)
      test_fail($sformatf("%s: %s of 0x%04h answered without PSLVERR", what, write ? "write" : "read", addr));
    if (rdata !== 32'd0)
      test_fail($sformatf("%s: refused %s of 0x%04h returns 0x%08h", what, write ? "write" : "read", addr, rdata));
    pslv_refused++;
    if (phy.code_beats != beats) pslv_in_stream++;
  endtask

  task automatic pslv_accept(bit write, logic [15:0] addr, logic [31:0] data, output logic [31:0] rdata, input string what);
    bit err;
    apb_access(write, addr, data, rdata, err);
    if (err) test_fail($sformatf("%s: legal %s of 0x%04h refused", what, write ? "write" : "read", addr));
    if (write && rdata !== 32'd0) test_fail($sformatf("%s: write of 0x%04h returns 0x%08h", what, addr, rdata));
  endtask

  // every readable register, or the steady ones only
  task automatic pslv_take_snapshot(bit steady_only);
    logic [31:0] word;
    pslv_snap.delete();
    for (int a = 0; a < 'h1000; a += 4)
      if (pslv_mapped(16'(a)) && !pslv_absent_lane(16'(a)) && (!steady_only || pslv_steady(16'(a)))) begin
        pslv_accept(1'b0, 16'(a), '0, word, "snapshot");
        pslv_snap[a] = word;
      end
  endtask

  task automatic pslv_check_snapshot(string what);
    logic [31:0] word;
    foreach (pslv_snap[a]) begin
      pslv_accept(1'b0, 16'(a), '0, word, what);
      if (pslv_scratch.exists(a)) pslv_snap[a] = pslv_scratch[a];
      if (word !== pslv_snap[a])
        test_fail($sformatf("%s: register 0x%04h reads 0x%08h, 0x%08h earlier", what, a, word, pslv_snap[a]));
    end
  endtask

  // spare slots and the operand mask, which no sequence of this test uses
  function automatic logic [15:0] pslv_scratch_addr();
    int pick;
    pick = $urandom_range(5, 0);
    if (pick < 4) return `FMP_REG_SLOT + 16'(4 * (12 + pick));
    return `FMP_REG_OPERAND_MASK + 16'(4 * (pick - 4));
  endfunction

  // one legal transfer or code write
  task automatic pslv_legal();
    logic [71:0] word;
    logic [31:0] rdata;
    logic [15:0] addr;
    int lane;
    int group;
    pslv_legal_ops++;
    case ($urandom_range(3, 0))
      0, 1: begin
        lane = random_lane();
        // the read-center reference moves RD codes only by its own steps
        group = $urandom_range(1, 0) ? `FMP_GROUP_WR : `FMP_GROUP_BYTE;
        word = upd_ref.pending[upd_ref.current_fsp][lane][group];
        if (group == `FMP_GROUP_WR) for (int k = 0; k < 9; k++) word[8*k+:8] = 8'($urandom_range(140, 116));
        if (group == `FMP_GROUP_BYTE) begin
          word[8*`FMP_BYTE_WDQ+:8] = 8'($urandom_range(70, 58));
          word[8*`FMP_BYTE_VREF_OFFSET+:8] = 8'($urandom);
          word[8*`FMP_BYTE_SPARE+:8] = 8'($urandom);
        end
        code_write(upd_ref.current_fsp, lane[3:0], group[1:0], word);
      end
      2: begin
        addr = pslv_scratch_addr();
        word[31:0] = $urandom;
        pslv_accept(1'b1, addr, word[31:0], rdata, "scratch write");
        pslv_scratch[addr] = word[31:0] & (addr < `FMP_REG_SLOT ? `FMP_OPERAND_MASK_RW_MASK : `FMP_SLOT_RW_MASK);
        addr = pslv_scratch_addr();
        pslv_accept(1'b0, addr, '0, rdata, "scratch read");
        if (pslv_scratch.exists(addr) && rdata !== pslv_scratch[addr])
          test_fail($sformatf("scratch register 0x%04h reads 0x%08h, written 0x%08h", addr, rdata, pslv_scratch[addr]));
      end
      default: pslv_accept(1'b0, `FMP_REG_STATUS, '0, rdata, "status read");
    endcase
  endtask

  function automatic logic [31:0] pslv_ind_addr(int target, int index);
    logic [31:0] value;
    value = '0;
    value[`FMP_IND_ADDR_INDEX_LSB+:`FMP_IND_ADDR_INDEX_W] = index[`FMP_IND_ADDR_INDEX_W-1:0];
    value[`FMP_IND_ADDR_TARGET_LSB+:`FMP_IND_ADDR_TARGET_W] = target[`FMP_IND_ADDR_TARGET_W-1:0];
    return value;
  endfunction

  // a refused IND_CTRL write leaves IND_ADDR and IND_DATA as they were
  task automatic pslv_ind_refuse(int target, int index, logic [31:0] control, string what);
    logic [31:0] data[3];
    logic [31:0] rdata;
    logic [31:0] address;
    address = pslv_ind_addr(target, index);
    for (int n = 0; n < 3; n++) begin
      data[n] = $urandom;
      pslv_accept(1'b1, `FMP_REG_IND_DATA + 16'(4 * n), data[n], rdata, what);
    end
    pslv_accept(1'b1, `FMP_REG_IND_ADDR, address, rdata, what);
    pslv_refuse(1'b1, `FMP_REG_IND_CTRL, control, what);
    pslv_accept(1'b0, `FMP_REG_IND_ADDR, '0, rdata, what);
    if (rdata !== address) test_fail($sformatf("%s: IND_ADDR 0x%08h after the refusal, written 0x%08h", what, rdata,
                                               address));
    for (int n = 0; n < 3; n++) begin
      pslv_accept(1'b0, `FMP_REG_IND_DATA + 16'(4 * n), '0, rdata, what);
      if (rdata !== data[n])
        test_fail($sformatf("%s: IND_DATA%0d 0x%08h after the refusal, written 0x%08h", what, n, rdata, data[n]));
    end
  endtask

  // an entry of the command table or pattern store, read through the indirect port
  task automatic pslv_entry(int target, int index, output logic [95:0] data);
    logic [31:0] rdata;
    pslv_accept(1'b1, `FMP_REG_IND_ADDR, pslv_ind_addr(target, index), rdata, "entry read");
    pslv_accept(1'b1, `FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK, rdata, "entry read");
    for (int n = 0; n < 3; n++) begin
      pslv_accept(1'b0, `FMP_REG_IND_DATA + 16'(4 * n), '0, rdata, "entry read");
      data[32*n+:32] = rdata;
    end
  endtask

  // a refused write to an index that could alias a real entry leaves that entry alone
  task automatic pslv_ind_write_kept(int target, int index, int kept, string what);
    logic [95:0] earlier;
    logic [95:0] after;
    pslv_entry(target, kept, earlier);
    pslv_ind_refuse(target, index, `FMP_IND_CTRL_WRITE_MASK, what);
    pslv_entry(target, kept, after);
    if (after !== earlier)
      test_fail($sformatf("%s: entry %0d of target %0d changed from %h to %h", what, kept, target, earlier, after));
  endtask

  function automatic int pslv_code_index(int fsp, int lane, int group);
    return fsp * 64 + lane * 4 + group;
  endfunction

  // refused IND_CTRL cases that hold at any time
  task automatic pslv_ind_cases(bit tables_locked);
    int fsp;
    int lane;
    int index;
    int target;
    logic [31:0] control;
    fsp = upd_ref.current_fsp;
    lane = random_lane();
    pslv_ind_refuse($urandom_range(4, 0), $urandom_range(15, 0), 32'h3, "IND_CTRL with WRITE and READ");
    for (int t = 5; t < 16; t++)
      pslv_ind_refuse(t, $urandom_range(15, 0), t % 2 ? `FMP_IND_CTRL_READ_MASK : `FMP_IND_CTRL_WRITE_MASK,
                      $sformatf("IND_CTRL to target %0d", t));
    index = 256 + $urandom_range(3839, 0);
    pslv_ind_refuse(`FMP_IND_CMDTAB, index, `FMP_IND_CTRL_READ_MASK, "command table read past 255");
    if (!tables_locked)
      pslv_ind_write_kept(`FMP_IND_CMDTAB, 256 + OSC_ENTRY_READ, OSC_ENTRY_READ, "command table write past 255");
    index = 16 + $urandom_range(4079, 0);
    pslv_ind_refuse(`FMP_IND_PATTERN, index, `FMP_IND_CTRL_READ_MASK, "pattern read past 15");
    if (!tables_locked) pslv_ind_write_kept(`FMP_IND_PATTERN, 16, 0, "pattern write past 15");
    for (int n = 0; n < 3; n++) begin
      target = n == 0 ? `FMP_IND_CODE_PENDING : n == 1 ? `FMP_IND_CODE_ACTIVE : `FMP_IND_RESULTS;
      control = n == 0 && $urandom_range(1, 0) ? `FMP_IND_CTRL_WRITE_MASK : `FMP_IND_CTRL_READ_MASK;
      // group 3 of a channel's rank 0 byte 0 lane is its CA word, so the codes take an odd lane
      pslv_ind_refuse(target, pslv_code_index(fsp, n < 2 ? lane | 1 : lane, 3), control,
                      $sformatf("target %0d group 3", target));
      if (NL < 16)
        pslv_ind_refuse(target, pslv_code_index(fsp, $urandom_range(15, NL), $urandom_range(2, 0)), control,
                        $sformatf("target %0d lane beyond the build", target));
      if (NF < 4)
        pslv_ind_refuse(target, pslv_code_index($urandom_range(3, NF), lane, $urandom_range(2, 0)), control,
                        $sformatf("target %0d set point beyond the build", target));
      pslv_ind_refuse(target, 4 * 64 + $urandom_range(4095 - 256, 0), control,
                      $sformatf("target %0d index past every set point", target));
    end
  endtask

  // writes to the active copy and the results store, with the word read on both sides
  task automatic pslv_read_only_stores();
    logic [95:0] earlier;
    logic [95:0] after;
    logic [31:0] rdata;
    int lane;
    int index;
    for (int target = `FMP_IND_CODE_ACTIVE; target <= `FMP_IND_RESULTS; target++) begin
      lane = random_lane();
      index = pslv_code_index(upd_ref.current_fsp, lane, $urandom_range(2, 0));
      pslv_accept(1'b1, `FMP_REG_IND_ADDR, pslv_ind_addr(target, index), rdata, "store read");
      pslv_accept(1'b1, `FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK, rdata, "store read");
      for (int n = 0; n < 3; n++) begin
        pslv_accept(1'b0, `FMP_REG_IND_DATA + 16'(4 * n), '0, rdata, "store read");
        earlier[32*n+:32] = rdata;
      end
      pslv_ind_refuse(target, index, `FMP_IND_CTRL_WRITE_MASK, $sformatf("write to target %0d", target));
      pslv_accept(1'b1, `FMP_REG_IND_CTRL, `FMP_IND_CTRL_READ_MASK, rdata, "store read");
      for (int n = 0; n < 3; n++) begin
        pslv_accept(1'b0, `FMP_REG_IND_DATA + 16'(4 * n), '0, rdata, "store read");
        after[32*n+:32] = rdata;
      end
      if (after !== earlier)
        test_fail($sformatf("target %0d index %0d changed by a refused write: %h, earlier %h", target, index, after,
                            earlier));
    end
  endtask

  // a refused set-point switch leaves the register and the current set point alone
  task automatic pslv_fsp_switch(int fsp, string what);
    logic [31:0] earlier;
    logic [31:0] after;
    logic [31:0] status_earlier;
    logic [31:0] status_after;
    int beats;
    pslv_accept(1'b0, `FMP_REG_FSP_SWITCH, '0, earlier, what);
    pslv_accept(1'b0, `FMP_REG_STATUS, '0, status_earlier, what);
    beats = phy.code_beats;
    pslv_refuse(1'b1, `FMP_REG_FSP_SWITCH, 32'(fsp) | `FMP_FSP_SWITCH_GO_MASK, what);
    wait_cycles(40);
    pslv_accept(1'b0, `FMP_REG_FSP_SWITCH, '0, after, what);
    pslv_accept(1'b0, `FMP_REG_STATUS, '0, status_after, what);
    if (after !== earlier) test_fail($sformatf("%s: FSP_SWITCH 0x%08h, earlier 0x%08h", what, after, earlier));
    if ((status_after ^ status_earlier) & `FMP_STATUS_CUR_FSP_MASK)
      test_fail($sformatf("%s: STATUS.CUR_FSP moved", what));
    if (!dfi_init_complete && phy.code_beats != beats) test_fail($sformatf("%s: code beats after the refusal", what));
  endtask

  // reads of the low 4 KB, writes to every unmapped, misaligned and aliased word
  task automatic pslv_address_sweep();
    logic [31:0] rdata;
    logic [15:0] addr;
    logic [15:0] alias_bit;
    for (int a = 0; a < 'h1000; a += 4) begin
      addr = 16'(a);
      if (pslv_mapped(addr) && !pslv_absent_lane(addr)) begin
        pslv_accept(1'b0, addr, '0, rdata, "mapped read");
        if (rdata !== pslv_snap[a])
          test_fail($sformatf("register 0x%04h reads 0x%08h, 0x%08h earlier", a, rdata, pslv_snap[a]));
        pslv_refuse(1'b0, addr + 16'($urandom_range(3, 1)), '0, "misaligned read");
        alias_bit = 16'h1000 << $urandom_range(3, 0);
        pslv_refuse(1'b0, addr | alias_bit, '0, "read above the map");
      end else if (pslv_absent_lane(addr)) begin
        pslv_refuse(1'b0, addr, '0, "SAT_LANE of an absent lane");
      end else begin
        pslv_refuse(1'b0, addr, '0, "unmapped read");
      end
    end
    pslv_refuse(1'b0, 16'hfffc, '0, "unmapped read");

    for (int a = 0; a < 'h1000; a += 4) begin
      addr = 16'(a);
      if (pslv_absent_lane(addr)) begin
        pslv_refuse(1'b1, addr, 32'hffff_ffff, "SAT_LANE write of an absent lane");
      end else if (!pslv_mapped(addr)) begin
        pslv_refuse(1'b1, addr, a % 8 ? $urandom : 32'hffff_ffff, "unmapped write");
      end else begin
        for (int offset = 1; offset < 4; offset++)
          pslv_refuse(1'b1, addr + 16'(offset), offset == 2 ? 32'hffff_ffff : $urandom, "misaligned write");
        for (int shift = 0; shift < 4; shift++)
          pslv_refuse(1'b1, addr | (16'h1000 << shift), shift % 2 ? 32'hffff_ffff : $urandom, "write above the map");
        if (pslv_read_only(addr)) begin
          pslv_refuse(1'b1, addr, 32'hffff_ffff, "write to a read-only register");
          pslv_refuse(1'b1, addr, $urandom, "write to a read-only register");
        end
      end
    end
    pslv_refuse(1'b1, 16'hfffc, 32'hffff_ffff, "unmapped write");
  endtask

  // one refused transfer of a random kind
  task automatic pslv_random_refusal(bit tables_locked);
    logic [15:0] addr;
    int pick;
    pick = $urandom_range(tables_locked ? 7 : 6, 0);
    case (pick)
      0: begin
        do addr = 16'($urandom_range('hfff, 0)) << 2; while (pslv_mapped(addr));
        pslv_refuse($urandom_range(1, 0), addr, $urandom, "unmapped address");
      end
      1: begin
        do addr = 16'($urandom_range('h4ff, 0)) << 2; while (!pslv_mapped(addr));
        pslv_refuse($urandom_range(1, 0), addr + 16'($urandom_range(3, 1)), 32'hffff_ffff, "misaligned address");
      end
      2: begin
        case ($urandom_range(3, 0))
          0: addr = `FMP_REG_ID;
          1: addr = `FMP_REG_BUILD;
          2: addr = `FMP_REG_STATUS;
          default: addr = `FMP_REG_LANE_STATE;
        endcase
        pslv_refuse(1'b1, addr, 32'hffff_ffff, "read-only register");
      end
      3: begin
        if (NL < 16) pslv_refuse($urandom_range(1, 0), `FMP_REG_SAT_LANE + 16'(4 * $urandom_range(15, NL)),
                                 32'hffff_ffff, "SAT_LANE of an absent lane");
        else pslv_refuse(1'b0, `FMP_REG_SAT_LANE + 16'h1000, '0, "SAT_LANE above the map");
      end
      4: pslv_ind_refuse($urandom_range(4, 0), $urandom_range(15, 0), 32'h3, "IND_CTRL with WRITE and READ");
      5: pslv_ind_refuse($urandom_range(15, 5), $urandom_range(15, 0), `FMP_IND_CTRL_READ_MASK, "IND_CTRL target");
      6: pslv_fsp_switch($urandom_range(NF - 1, 0), "FSP_SWITCH.GO after INIT_DONE");
      default: begin
        if ($urandom_range(1, 0)) pslv_ind_write_kept(`FMP_IND_CMDTAB, OSC_ENTRY_START, OSC_ENTRY_START,
                                                       "command table write while tracking");
        else pslv_ind_write_kept(`FMP_IND_PATTERN, 0, 0, "pattern write while tracking");
      end
    endcase
  endtask

  // refused and legal transfers mixed, a share of them placed in code-bus streams
  task automatic pslv_mixed(int rounds, bit tables_locked);
    for (int round = 0; round < rounds; round++) begin
      if ($urandom_range(3, 0) == 0) begin
        for (int i = 0; i < 400 && !m_code_valid; i++) @(posedge clk);
      end
      if ($urandom_range(2, 0) == 0) pslv_legal();
      else pslv_random_refusal(tables_locked);
    end
    if (tables_locked) begin
      pslv_ind_write_kept(`FMP_IND_CMDTAB, 0, 0, "command table write while tracking");
      pslv_ind_write_kept(`FMP_IND_PATTERN, 0, 0, "pattern write while tracking");
    end
  endtask

  task automatic test_pslverr();
    logic [31:0] rdata;
    bit err;
    set_watchdog(900000);

    // an access in the first cycle after reset, refused or served, then reset values
    for (int delay = 0; delay < 4; delay++) begin
      tb_reset(4 + delay);
      wait_cycles(delay);
      if (delay % 2 == 0) pslv_refuse(1'b0, `FMP_REG_STRIKE_COUNT + 16'd4, '0, "first access after reset");
      else pslv_refuse(1'b1, `FMP_REG_ID, 32'hffff_ffff, "first access after reset");
      pslv_accept(1'b0, `FMP_REG_ID, '0, rdata, "ID after reset");
      if (rdata !== `FMP_ID_RESET) test_fail($sformatf("ID reads 0x%08h after a refused first access", rdata));
      pslv_accept(1'b0, `FMP_REG_STATUS, '0, rdata, "STATUS after reset");
      if (rdata[`FMP_STATUS_OWNER_LSB+:`FMP_STATUS_OWNER_W] != `FMP_OWNER_FREQ)
        test_fail($sformatf("STATUS 0x%08h after reset", rdata));
    end

    // initialization: the set-point switch out of range, and the indirect cases
    if (NF < 4)
      for (int fsp = NF; fsp < 4; fsp++) pslv_fsp_switch(fsp, $sformatf("FSP_SWITCH.GO to set point %0d", fsp));
    pslv_ind_cases(1'b0);

    // up with the oscillator and read-center firmware, tracking off, one sticky error and a window count
    osc_setup();
    ctrl.phyupd_mode = CTRL_RANDOM;
    upd_config(128, 256, 4096, 64, 64);
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;
    wait_served(8192, "boot");
    ctrl.pulse_phyupd_ack();
    wait_cycles(20);
    for (int i = 0; i < 8; i++) pslv_legal();
    wait_served(8192, "first writes");
    wait_cycles(64);

    // quiet block: every register kept through every address case
    pslv_take_snapshot(1'b0);
    if (pslv_snap[`FMP_REG_ERR_STATUS] == 0 || pslv_snap[`FMP_REG_WIN_COUNT] == 0)
      test_fail("no sticky error or window count to guard");
    pslv_address_sweep();
    pslv_check_snapshot("after the address cases");
    pslv_fsp_switch(NF - 1, "FSP_SWITCH.GO after INIT_DONE");
    pslv_fsp_switch(0, "FSP_SWITCH.GO after INIT_DONE");
    pslv_read_only_stores();
    pslv_ind_cases(1'b0);
    apb_access(1'b1, `FMP_REG_IND_CTRL, 32'h0, rdata, err);
    if (err || rdata !== 0) test_fail("IND_CTRL write with neither bit refused");
    for (int n = 0; n < 4; n++) pslv_snap.delete(`FMP_REG_IND_ADDR + 4 * n);
    pslv_check_snapshot("after the indirect cases");
    $display("pslverr: %0d refused transfers on a quiet block", pslv_refused);

    // oscillator tracking on: tables locked, traffic and code-bus windows in between
    osc_enable();
    pslv_take_snapshot(1'b1);
    pslv_mixed(300, 1'b1);
    pslv_ind_cases(1'b1);
    pslv_check_snapshot("with oscillator tracking");

    // read-center tracking too
    apb_write(`FMP_REG_CTRL, osc_ctrl_value(1'b1, 1'b1));
    rdc_ref.arm();
    phy.ramp_start = phy.cycle;
    pslv_take_snapshot(1'b1);
    pslv_mixed(300, 1'b1);
    pslv_check_snapshot("with both trackers");

    $display("pslverr: %0d refused transfers, %0d during code-bus beats, %0d legal operations", pslv_refused,
             pslv_in_stream, pslv_legal_ops);
    if (pslv_in_stream < 10) test_fail($sformatf("only %0d refused transfers met a code-bus stream", pslv_in_stream));
    osc_finish(`FMP_ERR_STATUS_PROTOCOL_MASK);
  endtask

  // sparse controller windows and late legal acknowledges, so that most lanes wait for the hard age
  task automatic test_latency_stress();
    int writes;
    writes = 100;
    set_watchdog(1200000);
    ctrl.phyupd_mode = CTRL_RANDOM;
    ctrl.phymstr_mode = CTRL_RANDOM;
    upd_boot();
    wait_served(8192, "boot");
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;
    ctrl.phyupd_delay_min = cfg_phyupd_resp / 2;
    ctrl.background_gap_min = 4000;
    ctrl.background_gap_max = 12000;
    ctrl.background_ctrlupd = 1'b1;
    ctrl.background_lp = 1'b1;
    fork
      traffic(writes, 3000);
      changes_in_windows();
    join_any
    traffic_stop = 1'b1;
    wait fork;
    ctrl.background_ctrlupd = 1'b0;
    ctrl.background_lp = 1'b0;
    upd_finish(8192);
    $display("latency stress: %0d writes, %0d of them in windows, %0d phyupd requests, %0d ctrlupd, %0d low power",
             traffic_writes, windows_with_changes, ctrl.phyupd_requests, ctrl.ctrlupd_requests, ctrl.lp_requests);
    check_errors(`FMP_ERR_STATUS_LATENCY_MASK | `FMP_ERR_STATUS_PHYUPD_TIMEOUT_MASK, 0,
                 "no latency error or phyupd timeout under a legal controller");
    if (upd_ref.worst_latency < cfg_age_max / 2)
      test_fail($sformatf("worst latency %0d, the stress did not approach AGE_MAX %0d", upd_ref.worst_latency,
                          cfg_age_max));
    report_latency();
  endtask

  task automatic run_upd_test(input string name, output bit found);
    found = 1'b1;
    traffic_stop = 1'b0;
    traffic_writes = 0;
    case (name)
      "upd_latency": test_update_latency();
      "r12_window_length": test_window_length();
      "upd_no_ack": test_no_ack();
      "r1_write_during_stream": test_r1_write_during_stream();
      "r4_write_other_fsp": test_r4_write_other_fsp();
      "upd_commit_safe_point": test_commit_safe_point();
      "case1_short_window": test_case1_short_window();
      "upd_reset_mid_traffic": test_reset_mid_traffic();
      "upd_ctrl_protocol": test_ctrl_protocol();
      "upd_ack_drop": test_ack_drop();
      "upd_ack_stuck": test_ack_stuck();
      "upd_refresh_aligned": test_refresh_aligned();
      "upd_irq_timing": test_irq_timing();
      "upd_partial_valid": test_partial_valid();
      "upd_powerup_access": test_powerup_access();
      "upd_random_stress": test_random_stress();
      "upd_latency_saturation": test_latency_saturation();
      "upd_worst_clear": test_worst_clear();
      "upd_pslverr": test_pslverr();
      "upd_latency_stress": test_latency_stress();
      default: found = 1'b0;
    endcase
  endtask
