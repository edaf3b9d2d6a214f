  // controller-initiated handshakes: which requests the block must, may or must not acknowledge,
  // the timing of their acknowledges and of a frequency change, and the errors they set
  class fmp_ref_lp;

    typedef enum int {
      MAY = 0,
      MUST = 1,
      MUST_NOT = 2
    } verdict_t;

    fmp_ref_model upd;

    // active limits
    int ctrlupd_min = 8;
    int ctrlupd_max = 128;
    int lp_resp = 8;
    int init_start_limit = 16;
    // cycles after the last beat of a ctrlupd window by which its acknowledge has fallen
    int done_slack = 8;
    // cycles after dfi_init_start rose in a window by which the window has closed
    int close_limit = 8;

    // frequency map as programmed
    int freq_map[32];
    bit freq_valid[32];

    bit trace = 1'b0;

    // a measurement may be due (trackers on); the tests say so
    bit meas_possible = 1'b0;

    // Hard-age rule: AGE_HARD as the two copies that may be active, the lag of the block's condition
    // behind the ages, and a margin for a lane whose last beats are still to come. A change lands
    // between its land_min and settle cycles, so its lane's age is known only within that span.
    int age_hard_low = `FMP_AGE_HARD_CYCLES_RESET;
    int age_hard_high = `FMP_AGE_HARD_CYCLES_RESET;
    int hard_lag = 8;
    int hard_margin = 4;

    // Windows of the update reference, oldest first. The reference holds back the landing of a change
    // through every window that opens before it has landed. For an APB code write the bound of the
    // specification counts only from the end of the stream that holds the pending copy when the
    // write completes, so the tests name those writes. A tracker delta has no such bound.
    longint win_open_log[$];
    longint win_close_log[$];
    longint win_seen_open;
    bit apb_write_at[longint];

    // After a window that injected commands the block holds the owner until the tracker has ended
    // the measurement, which the ports do not show, so a request within this many cycles of the last
    // injected command need not be acknowledged.
    int meas_hold = 512;
    longint last_command;

    // errors the traffic must have set, and those it may set
    logic [31:0] err_must = '0;
    logic [31:0] err_allowed = '0;

    // port state of the previous cycles
    bit phy_req_prev;
    bit phy_busy_prev;
    bit phyupd_held;
    bit phymstr_held;
    bit ctrlupd_req_prev;
    bit ctrlupd_ack_prev;
    bit lp_req_prev[2];
    bit lp_ack_prev[2];
    bit init_start_prev;
    bit init_complete_prev;
    bit init_was_complete;
    int quiet;

    // ctrlupd handshake
    bit cu_active;
    longint cu_start;
    verdict_t cu_verdict;
    string cu_reason;
    bit cu_acked;
    longint cu_ack_cycle;
    longint cu_last_beat;
    bit cu_commands;
    bit cu_dropped;
    bit cu_no_work;

    // low-power handshakes, 0 lp_ctrl and 1 lp_data
    bit lp_active[2];
    longint lp_start[2];
    verdict_t lp_verdict[2];
    string lp_reason[2];
    bit lp_acked[2];
    int lp_quiet_start[2];
    bit lp_hard_band[2];

    // frequency change
    bit fr_active;
    longint fr_start;
    bit fr_refused;
    int fr_target;
    bit fr_held_off;
    int fr_wait;
    longint fr_base;
    bit fr_fell;
    longint fr_window_close;
    localparam int WAIT_NONE = 0;
    localparam int WAIT_PHY = 1;
    localparam int WAIT_CTRLUPD = 2;
    localparam int WAIT_LP = 3;

    // results
    int ctrlupd_requests;
    int ctrlupd_acks;
    int ctrlupd_must;
    int ctrlupd_must_not;
    int lp_requests;
    int lp_acks;
    int lp_must;
    int lp_must_not;
    int lp_hard_refusals;
    int lp_hard_unsure;
    int lp_hard_unsure_refused;
    int phy_raised_over_lp;
    int freq_accepted;
    int freq_refused;
    int freq_deferred;
    longint worst_ctrlupd_release;
    int errors;
    string first_error;

    function new(fmp_ref_model model);
      upd = model;
      for (int f = 0; f < 32; f++) begin
        freq_map[f] = 0;
        freq_valid[f] = 1'b0;
      end
      errors = 0;
      first_error = "";
      reset();
    endfunction

    function void fail(string message);
      errors++;
      if (first_error == "") first_error = message;
      $display("LP REF MISMATCH: %s", message);
    endfunction

    // block reset: handshakes idle, frequency map back to its reset value
    function void reset();
      phy_req_prev = 1'b0;
      phy_busy_prev = 1'b0;
      phyupd_held = 1'b0;
      phymstr_held = 1'b0;
      ctrlupd_req_prev = 1'b0;
      ctrlupd_ack_prev = 1'b0;
      init_start_prev = 1'b0;
      init_complete_prev = 1'b0;
      init_was_complete = 1'b0;
      quiet = 0;
      win_open_log.delete();
      win_close_log.delete();
      win_seen_open = NEVER;
      apb_write_at.delete();
      last_command = NEVER;
      cu_active = 1'b0;
      fr_active = 1'b0;
      for (int i = 0; i < 2; i++) begin
        lp_req_prev[i] = 1'b0;
        lp_ack_prev[i] = 1'b0;
        lp_active[i] = 1'b0;
      end
      for (int f = 0; f < 32; f++) begin
        freq_map[f] = 0;
        freq_valid[f] = 1'b0;
      end
    endfunction

    function void map_frequency(int value, int fsp, bit is_valid);
      freq_map[value] = fsp;
      freq_valid[value] = is_valid;
    endfunction

    // lanes whose change has surely landed, or a change that may still land
    function bit work_sure(longint cycle);
      return upd.dirty_count(cycle) > 0;
    endfunction

    function bit work_possible();
      return !upd.all_served() || meas_possible;
    endfunction

    function void window_log(longint cycle);
      if (upd.window_is_open && upd.window_open_cycle != win_seen_open) begin
        if (win_seen_open != NEVER) begin
          win_open_log.push_back(win_seen_open);
          win_close_log.push_back(cycle);
        end
        win_seen_open = upd.window_open_cycle;
      end else if (!upd.window_is_open && win_seen_open != NEVER) begin
        win_open_log.push_back(win_seen_open);
        win_close_log.push_back(cycle);
        win_seen_open = NEVER;
      end
      while (win_open_log.size() > 8192) begin
        void'(win_open_log.pop_front());
        void'(win_close_log.pop_front());
      end
    endfunction

    // an APB code write of this value has just completed; the newest change with it is that write
    function void note_apb_write(int lane, int group, logic [71:0] value);
      for (int i = upd.history[lane][group].size() - 1; i >= 0; i--)
        if (upd.history[lane][group][i].value === value) begin
          apb_write_at[upd.history[lane][group][i].cycle * 64 + lane * 4 + group] = 1'b1;
          return;
        end
    endfunction

    // latest landing of a change, zero while it is not known: for an APB write the end of the first
    // window that holds the pending copy between its completion and the landing slack, plus that slack
    function longint landing_bound(write_t entry, int lane, int group);
      longint bound;
      if (!apb_write_at.exists(entry.cycle * 64 + lane * 4 + group)) return entry.settle;
      bound = entry.cycle + upd.land_slack;
      if (win_seen_open != NEVER && win_seen_open <= entry.cycle + upd.land_slack) bound = 0;
      for (int w = win_open_log.size() - 1; w >= 0; w--) begin
        if (win_close_log[w] < entry.cycle) break;
        if (win_open_log[w] <= entry.cycle + upd.land_slack) bound = win_close_log[w] + upd.land_slack;
      end
      if (entry.settle != 0 && (bound == 0 || entry.settle < bound)) bound = entry.settle;
      return bound;
    endfunction

    // the oldest undelivered change: the age its lane has surely reached, and the age it may have
    function void unserved_ages(longint cycle, output longint sure, output longint possible);
      longint bound;
      sure = -1;
      possible = -1;
      for (int l = 0; l < upd.num_lanes; l++)
        for (int g = 0; g < NUM_GROUPS; g++)
          for (int i = 0; i < upd.history[l][g].size(); i++)
            if (upd.history[l][g][i].cycle > upd.served_upto[l][g]) begin
              if (cycle - upd.history[l][g][i].land_min > possible) possible = cycle - upd.history[l][g][i].land_min;
              bound = landing_bound(upd.history[l][g][i], l, g);
              if (bound != 0 && bound <= cycle && cycle - bound > sure) sure = cycle - bound;
            end
    endfunction

    // the block's hard-age condition holds for certain in this cycle
    function bit hard_sure(longint cycle);
      longint sure;
      longint possible;
      unserved_ages(cycle, sure, possible);
      return sure >= 0 && sure - hard_lag >= age_hard_high;
    endfunction

    // the condition may hold in this cycle or in any of the next ahead cycles
    function bit hard_possible(longint cycle, int ahead);
      longint sure;
      longint possible;
      unserved_ages(cycle, sure, possible);
      return possible >= 0 && possible + ahead + hard_margin >= age_hard_low;
    endfunction

    // one cycle of the ports, sampled at the rising edge
    function void sample(longint cycle, bit phyupd_req, bit phyupd_ack, bit phymstr_req, bit phymstr_ack,
                         bit ctrlupd_req, bit ctrlupd_ack, bit lp_ctrl_req, bit lp_ctrl_ack, bit lp_data_req,
                         bit lp_data_ack, bit init_start, bit init_complete, int frequency, bit code_valid,
                         bit command);
      bit phy_req;
      bit phy_busy;
      bit lp_req[2];
      bit lp_ack[2];
      bit lp_any_ack;
      bit lp_any_prev;
      bit freq_busy;
      bit phy_window;
      phy_req = phyupd_req || phymstr_req;
      phyupd_held = phyupd_req || (phyupd_ack && phyupd_held);
      phymstr_held = phymstr_req || (phymstr_ack && phymstr_held);
      phy_busy = phy_req || (phyupd_ack && phyupd_held) || (phymstr_ack && phymstr_held);
      phy_window = (phyupd_req && phyupd_ack) || (phymstr_req && phymstr_ack);
      lp_req[0] = lp_ctrl_req;
      lp_req[1] = lp_data_req;
      lp_ack[0] = lp_ctrl_ack;
      lp_ack[1] = lp_data_ack;
      lp_any_ack = lp_ctrl_ack || lp_data_ack;
      lp_any_prev = lp_ack_prev[0] || lp_ack_prev[1];
      freq_busy = init_start || init_start_prev || !init_complete || fr_active;
      if (init_complete) init_was_complete = 1'b1;

      window_log(cycle);
      if (command) last_command = cycle;

      // a PHY request rises over a low-power request only while the hard-age condition may hold
      if (phy_req && !phy_req_prev && (lp_req_prev[0] || lp_req_prev[1])) begin
        phy_raised_over_lp++;
        if (!hard_possible(cycle - 1, 0))
          fail($sformatf("%s raised at cycle %0d while a low-power request was high and no lane could be at AGE_HARD",
                         phyupd_req ? "dfi_phyupd_req" : "dfi_phymstr_req", cycle));
      end

      // ctrlupd
      if (ctrlupd_req && !ctrlupd_req_prev && !cu_active) begin
        cu_active = 1'b1;
        cu_start = cycle;
        cu_acked = 1'b0;
        cu_last_beat = NEVER;
        cu_commands = 1'b0;
        cu_dropped = 1'b0;
        ctrlupd_requests++;
        cu_verdict = MAY;
        cu_no_work = 1'b0;
        cu_reason = "";
        if (phy_req || phy_busy_prev) begin
          cu_verdict = MUST_NOT;
          cu_reason = "a PHY request was raised";
        end else if (lp_any_ack || lp_any_prev) begin
          cu_verdict = MUST_NOT;
          cu_reason = "low power owned the interface";
        end else if (freq_busy) begin
          cu_verdict = MUST_NOT;
          cu_reason = "a frequency change or initialization owned the interface";
        end else if (!work_possible()) begin
          cu_verdict = MUST_NOT;
          cu_no_work = 1'b1;
          cu_reason = "the block had no work";
        end else if (work_sure(cycle) && quiet >= 2 && !lp_req_prev[0] && !lp_req_prev[1]) begin
          cu_verdict = MUST;
          cu_reason = "the block was idle with dirty lanes";
        end
        if (cu_verdict == MUST) ctrlupd_must++;
        if (cu_verdict == MUST_NOT) ctrlupd_must_not++;
      end
      if (cu_active) begin
        if (ctrlupd_ack && !ctrlupd_ack_prev) begin
          cu_acked = 1'b1;
          cu_ack_cycle = cycle;
          ctrlupd_acks++;
          // work may have landed since the request rose
          if (cu_verdict == MUST_NOT && !(cu_no_work && work_possible()))
            fail($sformatf("ctrlupd requested at cycle %0d acknowledged at cycle %0d although %s", cu_start, cycle,
                           cu_reason));
        end
        if (!cu_acked && cu_verdict == MUST && cycle - cu_start + 1 > ctrlupd_min && ctrlupd_req) begin
          fail($sformatf("ctrlupd requested at cycle %0d not acknowledged by cycle %0d although %s", cu_start,
                         cu_start + ctrlupd_min - 1, cu_reason));
          cu_verdict = MAY;
        end
        if (cu_acked && ctrlupd_ack && code_valid) cu_last_beat = cycle;
        if (cu_acked && ctrlupd_ack && command) cu_commands = 1'b1;
        if (cu_acked && ctrlupd_ack && !ctrlupd_req && !cu_dropped) begin
          cu_dropped = 1'b1;
          err_must[`FMP_ERR_CTRLUPD] = 1'b1;
          err_allowed[`FMP_ERR_CTRLUPD] = 1'b1;
        end
        // the acknowledge falls once the work is done
        if (cu_acked && !ctrlupd_ack && ctrlupd_ack_prev) begin
          longint done;
          done = cu_last_beat == NEVER ? cu_ack_cycle : cu_last_beat;
          if (cycle - done > worst_ctrlupd_release) worst_ctrlupd_release = cycle - done;
          if (!meas_possible && !cu_commands && !cu_dropped && cycle - done > done_slack)
            fail($sformatf("ctrlupd acknowledge fell at cycle %0d, %0d cycles after its work ended", cycle,
                           cycle - done));
        end
        // a request dropped unacknowledged before tctrlupd_min is the controller's violation
        if (!ctrlupd_req && !ctrlupd_ack && !cu_acked && cycle - cu_start < ctrlupd_min) begin
          err_must[`FMP_ERR_CTRLUPD] = 1'b1;
          err_allowed[`FMP_ERR_CTRLUPD] = 1'b1;
        end
        if (!ctrlupd_req && !ctrlupd_ack) cu_active = 1'b0;
      end

      // low power, each request alike
      for (int i = 0; i < 2; i++) begin
        if (lp_req[i] && !lp_req_prev[i] && !lp_active[i]) begin
          lp_active[i] = 1'b1;
          lp_start[i] = cycle;
          lp_acked[i] = 1'b0;
          lp_requests++;
          lp_verdict[i] = MAY;
          lp_reason[i] = "";
          lp_hard_band[i] = 1'b0;
          // a request that rises once the other handshake's request and acknowledge are low waits for
          // the owner NONE, so only a handshake still visible in cycle 1 turns it away
          if (phy_busy) begin
            lp_verdict[i] = MUST_NOT;
            lp_reason[i] = "a PHY request was raised or its window open";
          end else if (ctrlupd_ack) begin
            lp_verdict[i] = MUST_NOT;
            lp_reason[i] = "an acknowledged ctrlupd owned the interface";
          end else if (ctrlupd_req && !ctrlupd_req_prev && quiet >= 1) begin
            lp_verdict[i] = MUST_NOT;
            lp_reason[i] = "ctrlupd rose in the same cycle";
          end else if (freq_busy) begin
            lp_verdict[i] = MUST_NOT;
            lp_reason[i] = "a frequency change or initialization owned the interface";
          end else if (hard_sure(cycle)) begin
            lp_verdict[i] = MUST_NOT;
            lp_reason[i] = "a lane had reached AGE_HARD";
            lp_hard_refusals++;
          end else if (hard_possible(cycle, lp_resp)) begin
            lp_hard_unsure++;
            lp_hard_band[i] = 1'b1;
          end else if (last_command != NEVER && cycle - last_command <= meas_hold && !lp_ack[1-i]) begin
            lp_reason[i] = "the owner may still be held for a measurement";
          end else if (quiet >= 1 && !ctrlupd_req && !lp_req_prev[1-i]) begin
            lp_verdict[i] = MUST;
            lp_reason[i] = "the owner was NONE with no request raised";
          end else if (lp_ack[1-i] && lp_ack_prev[1-i] && lp_req[1-i] && lp_req_prev[1-i] && !ctrlupd_req &&
                       !phy_busy_prev) begin
            lp_verdict[i] = MUST;
            lp_reason[i] = "it was the second request of a residency";
          end
          lp_quiet_start[i] = quiet;
          if (lp_verdict[i] == MUST) lp_must++;
          if (lp_verdict[i] == MUST_NOT) lp_must_not++;
        end
        if (lp_active[i]) begin
          if (lp_ack[i] && !lp_ack_prev[i]) begin
            lp_acked[i] = 1'b1;
            lp_acks++;
            if (lp_verdict[i] == MUST_NOT)
              fail($sformatf("%s requested at cycle %0d acknowledged at cycle %0d although %s",
                             i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle, lp_reason[i]));
            // after two idle cycles the decision cycle is cycle 1, so the acknowledge rises in cycle 2
            if (lp_verdict[i] == MUST && lp_quiet_start[i] >= 2 && cycle != lp_start[i] + 1)
              fail($sformatf("%s requested at cycle %0d acknowledged in its cycle %0d, not in cycle 2",
                             i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle - lp_start[i] + 1));
          end
          if (!lp_acked[i] && lp_verdict[i] == MUST && cycle - lp_start[i] + 1 > lp_resp && lp_req[i]) begin
            fail($sformatf("%s requested at cycle %0d not acknowledged by cycle %0d although %s",
                           i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], lp_start[i] + lp_resp - 1, lp_reason[i]));
            lp_verdict[i] = MAY;
          end
          if (!lp_req[i] && !lp_ack[i]) begin
            lp_active[i] = 1'b0;
            if (lp_hard_band[i] && !lp_acked[i]) lp_hard_unsure_refused++;
          end
        end
      end

      // frequency change
      if (init_start && !init_start_prev && !fr_active) begin
        int value;
        fr_active = 1'b1;
        fr_start = cycle;
        fr_fell = 1'b0;
        fr_refused = 1'b0;
        fr_held_off = !init_complete && !init_was_complete;
        fr_wait = WAIT_NONE;
        fr_base = cycle;
        value = frequency;
        if (!freq_valid[value]) begin
          fr_refused = 1'b1;
          err_must[`FMP_ERR_FREQ_UNMAPPED] = 1'b1;
          err_allowed[`FMP_ERR_FREQ_UNMAPPED] = 1'b1;
        end else begin
          fr_target = freq_map[value];
          if (!upd.record_valid(fr_target)) begin
            fr_refused = 1'b1;
            err_must[`FMP_ERR_FSP_INVALID] = 1'b1;
            err_allowed[`FMP_ERR_FSP_INVALID] = 1'b1;
          end
        end
        if (phy_window || (phy_busy_prev && !phy_req_prev && (phyupd_ack || phymstr_ack))) begin
          fr_wait = WAIT_PHY;
          err_must[`FMP_ERR_LP_PROTOCOL] = 1'b1;
          err_allowed[`FMP_ERR_LP_PROTOCOL] = 1'b1;
        end else if (phy_req) begin
          fr_wait = WAIT_PHY;
        end else if (ctrlupd_ack) begin
          fr_wait = WAIT_CTRLUPD;
          err_must[`FMP_ERR_LP_PROTOCOL] = 1'b1;
          err_allowed[`FMP_ERR_LP_PROTOCOL] = 1'b1;
        end else if (lp_any_ack) begin
          fr_wait = WAIT_LP;
          freq_deferred++;
          err_must[`FMP_ERR_LP_PROTOCOL] = 1'b1;
          err_allowed[`FMP_ERR_LP_PROTOCOL] = 1'b1;
        end
        if (trace)
          $display("%0d frequency change to value %0d: %s, set point %0d to %0d", cycle, value,
                   fr_refused ? "refused" : "accepted", upd.current_fsp, fr_target);
        if (fr_refused) freq_refused++;
        else begin
          freq_accepted++;
          upd.pending_switch = fr_target;
        end
      end
      if (fr_active) begin
        // the block closes an open window, then counts tinit_start from the close
        case (fr_wait)
          WAIT_PHY: begin
            if (phy_req && cycle - fr_start + 1 > close_limit && (phyupd_ack || phymstr_ack)) begin
              fail($sformatf("window still open %0d cycles after dfi_init_start rose at cycle %0d", cycle - fr_start + 1,
                             fr_start));
              fr_wait = WAIT_NONE;
            end
            if (!phy_req) begin
              fr_wait = WAIT_NONE;
              fr_base = cycle;
            end
          end
          WAIT_CTRLUPD: begin
            if (ctrlupd_ack && cycle - fr_start + 1 > close_limit) begin
              fail($sformatf("ctrlupd window still open %0d cycles after dfi_init_start rose at cycle %0d",
                             cycle - fr_start + 1, fr_start));
              fr_wait = WAIT_NONE;
            end
            if (!ctrlupd_ack) begin
              fr_wait = WAIT_NONE;
              fr_base = cycle;
            end
          end
          WAIT_LP: begin
            if (!lp_ctrl_req && !lp_ctrl_ack && !lp_data_req && !lp_data_ack) begin
              fr_wait = WAIT_NONE;
              fr_base = cycle;
            end else if (!init_complete && !fr_fell) begin
              fail($sformatf("dfi_init_complete fell at cycle %0d while low power owned the interface", cycle));
              fr_fell = 1'b1;
            end
          end
          default: ;
        endcase
        if (!init_complete && init_complete_prev) begin
          fr_fell = 1'b1;
          if (fr_refused)
            fail($sformatf("dfi_init_complete fell at cycle %0d for a refused change", cycle));
          else if (!fr_held_off && fr_wait == WAIT_NONE && cycle - fr_base > init_start_limit)
            fail($sformatf("dfi_init_complete fell %0d cycles after dfi_init_start (cycle %0d), tinit_start %0d",
                           cycle - fr_base, fr_start, init_start_limit));
        end
        if (init_start && init_complete && !fr_fell && !fr_refused && !fr_held_off && fr_wait == WAIT_NONE &&
            cycle - fr_base >= init_start_limit) begin
          fail($sformatf("dfi_init_complete still high %0d cycles after dfi_init_start (cycle %0d), tinit_start %0d",
                         cycle - fr_base + 1, fr_start, init_start_limit));
          fr_fell = 1'b1;
        end
        // the change ends when init_complete is high again with init_start low
        if (!init_start && init_complete && (fr_fell || fr_refused)) fr_active = 1'b0;
        if (!init_start && init_complete && !fr_fell && !fr_refused && fr_wait == WAIT_NONE) begin
          fail($sformatf("dfi_init_start fell at cycle %0d before dfi_init_complete fell", cycle));
          fr_active = 1'b0;
        end
      end

      // the interface is quiet: no handshake of any kind and initialization over
      if (!phy_busy && !ctrlupd_req && !ctrlupd_ack && !lp_req[0] && !lp_req[1] && !lp_any_ack && !init_start &&
          init_complete && !fr_active)
        quiet++;
      else quiet = 0;

      phy_req_prev = phy_req;
      phy_busy_prev = phy_busy;
      ctrlupd_req_prev = ctrlupd_req;
      ctrlupd_ack_prev = ctrlupd_ack;
      for (int i = 0; i < 2; i++) begin
        lp_req_prev[i] = lp_req[i];
        lp_ack_prev[i] = lp_ack[i];
      end
      init_start_prev = init_start;
      init_complete_prev = init_complete;
    endfunction

    function void report();
      $display("lp reference: ctrlupd %0d requests %0d acknowledged (%0d must, %0d must not), low power %0d %0d (%0d, %0d), frequency %0d accepted %0d refused %0d deferred, ctrlupd release after work up to %0d cycles",
               ctrlupd_requests, ctrlupd_acks, ctrlupd_must, ctrlupd_must_not, lp_requests, lp_acks, lp_must,
               lp_must_not, freq_accepted, freq_refused, freq_deferred, worst_ctrlupd_release);
      $display("lp reference: %0d low-power requests at AGE_HARD, %0d near it (%0d of them refused), %0d PHY requests raised over a low-power request",
               lp_hard_refusals, lp_hard_unsure, lp_hard_unsure_refused, phy_raised_over_lp);
    endfunction

  endclass
