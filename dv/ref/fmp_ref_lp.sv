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

    // The other two cases of the hard-age condition. A tracker falls due when the pacing counter, zero
    // in a cycle from pacing_zero to pacing_zero + pacing_slack, passes a multiple of 2^exponent after
    // meas_armed, the exponent lying from meas_exp_min to meas_exp_max. The measurement age counts
    // outside low power from the due point, so the ports give it within meas_lag, and restarts once a
    // window has carried the measurement. Without meas_model a due measurement is always possible
    // while meas_possible is set. A training start waits for its phymstr from some cycle after
    // train_from, at the latest from train_sure_from, until its phymstr window opens.
    bit meas_model = 1'b0;
    int meas_exp_min;
    int meas_exp_max;
    int meas_age_hard;
    longint pacing_zero;
    int pacing_slack = 5;
    int meas_lag = 4;
    longint meas_armed;
    int meas_room = 0;
    int retry_gap = 0;
    bit phyupd_meas = 1'b0;
    bit meas_due_possible;
    bit meas_due_sure;
    longint meas_due_point;
    longint meas_age_high;
    longint meas_age_low;
    bit mw_open;
    bit mw_commands;
    longint mw_opened;
    bit pu_acked;
    bit pm_acked;
    longint phyupd_gap_end;
    longint phymstr_gap_end;
    bit train_wait = 1'b0;
    longint train_from;
    longint train_sure_from;

    // Windows of the update reference, oldest first. The reference holds back the landing of a change
    // through every window that opens before it has landed. For an APB code write the bound of the
    // specification counts only from the end of the stream that holds the pending copy when the
    // write completes, so the tests name those writes. A tracker delta has no such bound.
    longint win_open_log[$];
    longint win_close_log[$];
    longint win_seen_open;
    bit apb_write_at[longint];

    // Interface owner of the present cycle as the ports give it, or OWNER_UNKNOWN. A handshake's last
    // owned cycle is the first one with its request and acknowledge low, so the mirror keeps each
    // handshake's live flag of the previous cycle. A stray PHY acknowledge can hide a hold, an
    // acknowledge left high after the request can reach the response time, and a frequency change
    // can be deferred behind another owner. The mirror then waits for a quiet interface.
    localparam int OWNER_UNKNOWN = -1;
    int owner_now;
    bit owner_lost;
    int owner_quiet;
    bit pu_live_prev;
    bit pm_live_prev;
    bit cu_live_prev;
    bit lp_live_prev;
    bit cu_owned;
    // cycles of the ctrlupd request after its acknowledge fell; a request still high in the 16th is
    // ignored from then on until it falls
    int cu_release;
    bit cu_ignored;
    int pu_release;
    int pm_release;

    // STATUS.OWNER reads against the mirror, and the last owned cycles of the handshakes
    bit owner_check = 1'b1;
    int status_checked;
    int status_unknown;
    longint status_log[$];
    int end_kind_log[$];
    longint end_cycle_log[$];

    // errors the traffic must have set, and those it may set
    logic [31:0] err_must = '0;
    logic [31:0] err_allowed = '0;

    // port state of the previous cycles
    bit phy_req_prev;
    bit phyupd_req_prev;
    bit phymstr_req_prev;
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
    bit lp_hard_band[2];
    // a refusal that must come with a measurement phyupd (1) or a phymstr (2) in the next cycle, or
    // that may do so when the verdict was left open for a due measurement or training start
    int lp_expect_raise[2];
    bit lp_raise_band[2];
    // decision cycle, known once reached; a request rising in a PHY or ctrlupd handshake's last owned
    // cycle is decided in its cycle 2
    bit lp_pending[2];
    bit lp_waiting[2];
    longint lp_decision[2];
    bit lp_decided[2];
    int lp_exact;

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
    int lp_meas_refusals;
    int lp_train_refusals;
    int lp_meas_unsure;
    int lp_meas_unsure_refused;
    int phy_raised_over_lp;
    int meas_raised_over_lp;
    int phymstr_raised_over_lp;
    int ctrlupd_ignored;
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
      phyupd_req_prev = 1'b0;
      phymstr_req_prev = 1'b0;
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
      owner_now = `FMP_OWNER_FREQ;
      owner_lost = 1'b0;
      owner_quiet = 0;
      pu_live_prev = 1'b0;
      pm_live_prev = 1'b0;
      cu_live_prev = 1'b0;
      lp_live_prev = 1'b0;
      cu_owned = 1'b0;
      cu_release = 0;
      cu_ignored = 1'b0;
      meas_model = 1'b0;
      meas_due_possible = 1'b0;
      meas_due_sure = 1'b0;
      meas_age_high = 0;
      meas_age_low = 0;
      mw_open = 1'b0;
      mw_commands = 1'b0;
      pu_acked = 1'b0;
      pm_acked = 1'b0;
      phyupd_gap_end = NEVER;
      phymstr_gap_end = NEVER;
      train_wait = 1'b0;
      pu_release = 0;
      pm_release = 0;
      cu_active = 1'b0;
      fr_active = 1'b0;
      for (int i = 0; i < 2; i++) begin
        lp_req_prev[i] = 1'b0;
        lp_ack_prev[i] = 1'b0;
        lp_active[i] = 1'b0;
        lp_pending[i] = 1'b0;
        lp_waiting[i] = 1'b0;
        lp_decided[i] = 1'b0;
        lp_expect_raise[i] = 0;
        lp_raise_band[i] = 1'b0;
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

    // measurement pacing as the tests set it: the cycle in which the enable was written, the exponents
    // and the age from the committed registers
    function void meas_arm(longint cycle, longint zero, int exp_min, int exp_max, int age_hard);
      meas_model = 1'b1;
      meas_armed = cycle;
      pacing_zero = zero;
      meas_exp_min = exp_min;
      meas_exp_max = exp_max;
      meas_age_hard = age_hard;
      meas_due_possible = 1'b0;
      meas_due_sure = 1'b0;
      meas_age_high = 0;
      meas_age_low = 0;
    endfunction

    function void train_started(longint cycle, int sure_after);
      train_wait = 1'b1;
      train_from = cycle;
      train_sure_from = cycle + sure_after;
    endfunction

    // a measurement phyupd is due for certain: age, room rule and the retry gap of phyupd
    function bit meas_sure(longint cycle);
      longint sure;
      longint possible;
      if (!meas_possible || !meas_model || !meas_due_sure || meas_age_low - meas_lag < meas_age_hard) return 1'b0;
      if (cycle < phyupd_gap_end + hard_lag) return 1'b0;
      unserved_ages(cycle, sure, possible);
      return possible < 0 || possible + hard_lag + hard_margin < meas_room;
    endfunction

    // a measurement phyupd may be due in this cycle or in any of the next ahead cycles
    function bit meas_maybe(longint cycle, int ahead);
      if (!meas_possible) return 1'b0;
      if (!meas_model) return 1'b1;
      return meas_due_possible && meas_age_high + ahead + meas_lag >= meas_age_hard;
    endfunction

    function bit train_sure(longint cycle);
      return train_wait && cycle >= train_sure_from && cycle >= phymstr_gap_end + hard_lag;
    endfunction

    function bit train_maybe(longint cycle);
      return train_wait && cycle >= train_from;
    endfunction

    // a stray PHY acknowledge can hide a hold only while the block may have PHY work
    function bit phy_work_possible();
      return !upd.all_served() || meas_possible || train_wait;
    endfunction

    // due points, the measurement age, windows that carry measurements, and the retry gaps
    function void meas_follow(longint cycle, bit phyupd_req, bit phyupd_ack, bit phymstr_req, bit phymstr_ack,
                              bit ctrlupd_ack, bit command);
      bit open;
      bit in_lp;
      longint step;
      open = (phyupd_req && phyupd_ack && phyupd_meas) || (phymstr_req && phymstr_ack) || ctrlupd_ack;
      in_lp = owner_now == `FMP_OWNER_LOWPOWER;
      if (meas_model && cycle >= meas_armed) begin
        step = longint'(1) << meas_exp_min;
        if ((cycle - pacing_zero) % step == 0 && !meas_due_possible) begin
          meas_due_possible = 1'b1;
          meas_due_point = cycle;
          meas_age_high = 0;
          if (trace) $display("%0d measurement may be due from here", cycle);
        end
        step = longint'(1) << meas_exp_max;
        if ((cycle - pacing_zero - pacing_slack) % step == 0 && cycle - pacing_slack > meas_armed + 3 && !open &&
            !mw_open && !meas_due_sure) begin
          meas_due_sure = 1'b1;
          meas_age_low = 0;
          if (trace) $display("%0d measurement due for certain from here", cycle);
        end
      end
      if (meas_due_possible && !in_lp) meas_age_high++;
      if (meas_due_sure && !in_lp && owner_now != OWNER_UNKNOWN) meas_age_low++;

      // a window may serve the measurement from its first cycle; one that injected commands did
      if (open && !mw_open) begin
        mw_opened = cycle;
        mw_commands = 1'b0;
        meas_due_sure = 1'b0;
        meas_age_low = 0;
      end
      if (open && command) mw_commands = 1'b1;
      if (!open && mw_open && mw_commands) begin
        if (meas_due_possible && meas_due_point >= mw_opened) meas_age_high = cycle - meas_due_point;
        else begin
          meas_due_possible = 1'b0;
          meas_age_high = 0;
        end
      end
      mw_open = open;
      if (phymstr_req && phymstr_ack) train_wait = 1'b0;

      // a request that falls without a window starts its retry gap
      if (phyupd_req && phyupd_ack) pu_acked = 1'b1;
      if (!phyupd_req && phyupd_req_prev && !pu_acked) phyupd_gap_end = cycle + retry_gap;
      if (!phyupd_req) pu_acked = 1'b0;
      if (phymstr_req && phymstr_ack) pm_acked = 1'b1;
      if (!phymstr_req && phymstr_req_prev && !pm_acked) phymstr_gap_end = cycle + retry_gap;
      if (!phymstr_req) pm_acked = 1'b0;
    endfunction

    function string owner_name(int owner);
      case (owner)
        `FMP_OWNER_NONE: return "NONE";
        `FMP_OWNER_CTRLUPD: return "CTRLUPD";
        `FMP_OWNER_PHYUPD: return "PHYUPD";
        `FMP_OWNER_PHYMSTR: return "PHYMSTR";
        `FMP_OWNER_LOWPOWER: return "LOWPOWER";
        `FMP_OWNER_FREQ: return "FREQ";
        default: return "unknown";
      endcase
    endfunction

    // the owner of this cycle from the ports of this cycle and the live flags of the last one
    function void owner_update(longint cycle, bit phyupd_req, bit phyupd_ack, bit phymstr_req, bit phymstr_ack,
                               bit ctrlupd_req, bit ctrlupd_ack, bit lp_reqs, bit lp_acks, bit init_start,
                               bit init_complete);
      bit pu_live;
      bit pm_live;
      bit cu_live;
      bit lp_live;
      bit freq_live;
      int claims;
      int owner;
      pu_live = phyupd_held;
      pm_live = phymstr_held;
      if (ctrlupd_ack) cu_owned = 1'b1;
      cu_release = ctrlupd_req && !ctrlupd_ack && cu_owned ? cu_release + 1 : 0;
      if (cu_release >= 16) begin
        cu_owned = 1'b0;
        cu_ignored = 1'b1;
      end
      if (!ctrlupd_req) cu_ignored = 1'b0;
      cu_live = ctrlupd_ack || (ctrlupd_req && cu_owned);
      // a refused request owns nothing, also beside an acknowledged one
      lp_live = lp_acks;
      freq_live = init_start || !init_complete;
      pu_release = !phyupd_req && phyupd_ack && phyupd_held ? pu_release + 1 : 0;
      pm_release = !phymstr_req && phymstr_ack && phymstr_held ? pm_release + 1 : 0;

      claims = 0;
      owner = `FMP_OWNER_NONE;
      if (pu_live || pu_live_prev) begin
        owner = `FMP_OWNER_PHYUPD;
        claims++;
      end
      if (pm_live || pm_live_prev) begin
        owner = `FMP_OWNER_PHYMSTR;
        claims++;
      end
      if (cu_live || cu_live_prev) begin
        owner = `FMP_OWNER_CTRLUPD;
        claims++;
      end
      if (lp_live || lp_live_prev) begin
        owner = `FMP_OWNER_LOWPOWER;
        claims++;
      end
      if (freq_live) begin
        owner = `FMP_OWNER_FREQ;
        claims++;
      end
      // A hold over a stray acknowledge ends with a request in the cycle after the acknowledge falls,
      // so the mirror trusts NONE again only after two quiet cycles.
      if (claims == 0 && !phyupd_ack && !phymstr_ack && !ctrlupd_req && !lp_reqs) owner_quiet++;
      else owner_quiet = 0;
      if (claims > 1 || (phyupd_ack && !phyupd_held && phy_work_possible()) ||
          (phymstr_ack && !phymstr_held && phy_work_possible()) || pu_release > 1 || pm_release > 1)
        owner_lost = 1'b1;
      else if (owner_lost && owner_quiet >= 2)
        owner_lost = 1'b0;

      // the last owned cycle of a handshake that has just ended
      if (owner_now >= 0 && !owner_lost && owner != owner_now && owner_now != `FMP_OWNER_NONE) begin
        end_kind_log.push_back(owner_now);
        end_cycle_log.push_back(cycle - 1);
        while (end_kind_log.size() > 4096) begin
          void'(end_kind_log.pop_front());
          void'(end_cycle_log.pop_front());
        end
      end
      owner_now = owner_lost ? OWNER_UNKNOWN : owner;

      pu_live_prev = pu_live;
      pm_live_prev = pm_live;
      cu_live_prev = cu_live;
      lp_live_prev = lp_live;
      if (!ctrlupd_req && !ctrlupd_ack) cu_owned = 1'b0;
    endfunction

    // a STATUS read completing in this cycle; call after sample() of the same cycle
    function void status_read(longint cycle, int owner);
      if (!owner_check) return;
      if (owner_now == OWNER_UNKNOWN) begin
        status_unknown++;
        return;
      end
      status_checked++;
      status_log.push_back(cycle);
      while (status_log.size() > 65536) void'(status_log.pop_front());
      if (owner != owner_now)
        fail($sformatf("STATUS.OWNER read in cycle %0d shows %s, the owner of that cycle is %s", cycle,
                       owner_name(owner), owner_name(owner_now)));
    endfunction

    // the ack of request i rises in the cycle after its decision cycle, and only on a MUST or MAY verdict
    function void lp_decide(int i, longint cycle, bit phy_req, bit phy_busy, bit ctrlupd_req, bit ctrlupd_ack,
                            bit lp_req[2], bit lp_ack[2], bit freq_busy);
      int number;
      lp_decided[i] = 1'b1;
      lp_decision[i] = cycle;
      number = int'(cycle - lp_start[i]) + 1;
      lp_verdict[i] = MAY;
      lp_reason[i] = "";
      lp_expect_raise[i] = 0;
      lp_raise_band[i] = 1'b0;
      if (!lp_req[i]) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = "the request fell before its decision cycle";
      end else if (owner_now == OWNER_UNKNOWN) begin
        lp_reason[i] = "the owner is not known from the ports";
        lp_decided[i] = 1'b0;
      end else if (number >= lp_resp) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = $sformatf("its decision cycle %0d is not before cycle T_LP.RESP", number);
      end else if (owner_now == `FMP_OWNER_LOWPOWER && !(lp_ack[1-i] && lp_req[1-i])) begin
        lp_reason[i] = "the other request was releasing its residency";
      end else if (owner_now != `FMP_OWNER_NONE && owner_now != `FMP_OWNER_LOWPOWER) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = $sformatf("the owner of its decision cycle %0d was %s", number, owner_name(owner_now));
      end else if (phy_req || phy_busy) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = "a PHY request was raised";
      end else if (ctrlupd_ack) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = "an acknowledged ctrlupd owned the interface";
      end else if (ctrlupd_req && !ctrlupd_req_prev && number == 1) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = "ctrlupd rose in the same cycle";
      end else if (freq_busy) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = "a frequency change or initialization owned the interface";
      end else if (hard_sure(cycle)) begin
        lp_verdict[i] = MUST_NOT;
        lp_reason[i] = "a lane had reached AGE_HARD";
        lp_hard_refusals++;
      end else if (meas_sure(cycle) || train_sure(cycle)) begin
        lp_verdict[i] = MUST_NOT;
        lp_hard_refusals++;
        // with the owner NONE and no other controller request the PHY request rises in the next cycle
        if (meas_sure(cycle)) begin
          lp_reason[i] = "a measurement phyupd was due";
          lp_meas_refusals++;
          if (owner_now == `FMP_OWNER_NONE && !ctrlupd_req) lp_expect_raise[i] = 1;
        end else begin
          lp_reason[i] = "a training program waited for its phymstr";
          lp_train_refusals++;
          if (owner_now == `FMP_OWNER_NONE && !ctrlupd_req) lp_expect_raise[i] = 2;
        end
      end else if (hard_possible(cycle, lp_resp)) begin
        lp_hard_unsure++;
        lp_hard_band[i] = 1'b1;
      end else if (ctrlupd_req) begin
        // the block may be about to acknowledge it, which turns low power away
        lp_reason[i] = "a ctrlupd request was high";
      end else if (lp_req[1-i] && !lp_ack[1-i] && !(lp_waiting[1-i] || lp_start[1-i] == lp_start[i] ||
                                                    (lp_decided[1-i] && lp_decision[1-i] == cycle))) begin
        lp_reason[i] = "the other request was high and not acknowledged";
      end else begin
        lp_verdict[i] = MUST;
        lp_reason[i] = $sformatf("its decision cycle %0d found the owner %s with no request raised", number,
                                 owner_name(owner_now));
      end
      // near a due measurement or a training start either outcome is legal, but a refusal raises it
      if (lp_verdict[i] == MUST && (meas_maybe(cycle, 2) || train_maybe(cycle))) begin
        lp_verdict[i] = MAY;
        lp_reason[i] = "a measurement phyupd or a training phymstr may have been due";
        lp_raise_band[i] = owner_now == `FMP_OWNER_NONE;
        lp_meas_unsure++;
      end
      if (lp_verdict[i] != MAY) lp_exact++;
      if (lp_verdict[i] == MUST) lp_must++;
      if (lp_verdict[i] == MUST_NOT) lp_must_not++;
      if (trace)
        $display("%0d %s requested at %0d, decision cycle %0d: %s", cycle, i == 0 ? "lp_ctrl" : "lp_data",
                 lp_start[i], number, lp_verdict[i] == MUST ? "must acknowledge" :
                                      lp_verdict[i] == MUST_NOT ? "must not acknowledge" : "may acknowledge");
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
      owner_update(cycle, phyupd_req, phyupd_ack, phymstr_req, phymstr_ack, ctrlupd_req, ctrlupd_ack,
                   lp_ctrl_req || lp_data_req, lp_any_ack, init_start, init_complete);
      meas_follow(cycle, phyupd_req, phyupd_ack, phymstr_req, phymstr_ack, ctrlupd_ack, command);

      // a PHY request rises over a low-power request only while the hard-age condition may hold
      if (phy_req && !phy_req_prev && (lp_req_prev[0] || lp_req_prev[1])) begin
        phy_raised_over_lp++;
        if (phyupd_req && phyupd_meas) meas_raised_over_lp++;
        if (phymstr_req) phymstr_raised_over_lp++;
        if (!hard_possible(cycle - 1, 0) && !(phyupd_req && phyupd_meas && meas_maybe(cycle - 1, 0)) &&
            !(phymstr_req && train_maybe(cycle - 1)))
          fail($sformatf("%s raised at cycle %0d while a low-power request was high and neither a lane at AGE_HARD, a due measurement nor a training start could hold",
                         phyupd_req ? "dfi_phyupd_req" : "dfi_phymstr_req", cycle));
      end
      // a measurement phyupd rises only at its age
      if (phyupd_req && !phyupd_req_prev && phyupd_meas && meas_model && meas_possible && !meas_maybe(cycle - 1, 0))
        fail($sformatf("measurement phyupd raised at cycle %0d with the measurement age at most %0d, MEAS_AGE_HARD %0d",
                       cycle, meas_age_high, meas_age_hard));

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
        if (cu_ignored && cu_release == 16) begin
          ctrlupd_ignored++;
          err_must[`FMP_ERR_CTRLUPD] = 1'b1;
          err_allowed[`FMP_ERR_CTRLUPD] = 1'b1;
        end
        if (ctrlupd_ack && !ctrlupd_ack_prev && (cu_ignored || cu_acked))
          fail($sformatf("ctrlupd requested at cycle %0d acknowledged again at cycle %0d", cu_start, cycle));
        if (ctrlupd_ack && !ctrlupd_ack_prev) begin
          cu_acked = 1'b1;
          cu_ack_cycle = cycle;
          ctrlupd_acks++;
          if (cycle - cu_start + 1 > ctrlupd_min)
            fail($sformatf("ctrlupd requested at cycle %0d acknowledged in its cycle %0d, T_CTRLUPD.MIN %0d", cu_start,
                           cycle - cu_start + 1, ctrlupd_min));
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
          lp_decided[i] = 1'b0;
          lp_pending[i] = 1'b1;
          lp_waiting[i] = (owner_now == `FMP_OWNER_PHYUPD && !phyupd_held) ||
                          (owner_now == `FMP_OWNER_PHYMSTR && !phymstr_held) ||
                          (owner_now == `FMP_OWNER_CTRLUPD && (!ctrlupd_req || cu_ignored) && !ctrlupd_ack);
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (lp_active[i] && lp_pending[i] && !(lp_waiting[i] && cycle == lp_start[i])) begin
          lp_pending[i] = 1'b0;
          lp_waiting[i] = 1'b0;
          lp_decide(i, cycle, phy_req, phy_busy, ctrlupd_req && !cu_ignored, ctrlupd_ack, lp_req, lp_ack, freq_busy);
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (lp_active[i]) begin
          if (lp_ack[i] && !lp_ack_prev[i]) begin
            lp_acked[i] = 1'b1;
            lp_acks++;
            if (lp_verdict[i] == MUST_NOT)
              fail($sformatf("%s requested at cycle %0d acknowledged at cycle %0d although %s",
                             i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle, lp_reason[i]));
            else if (lp_decided[i] && cycle != lp_decision[i] + 1)
              fail($sformatf("%s requested at cycle %0d acknowledged in its cycle %0d, its decision cycle is %0d",
                             i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle - lp_start[i] + 1,
                             lp_decision[i] - lp_start[i] + 1));
          end
          if (!lp_acked[i] && lp_verdict[i] == MUST && lp_decided[i] && cycle == lp_decision[i] + 1) begin
            fail($sformatf("%s requested at cycle %0d not acknowledged in its cycle %0d although %s",
                           i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle - lp_start[i] + 1, lp_reason[i]));
          end
          if (!lp_acked[i] && lp_decided[i] && cycle == lp_decision[i] + 1) begin
            if (lp_expect_raise[i] == 1 && !(phyupd_req && !phyupd_req_prev && phyupd_meas))
              fail($sformatf("%s requested at cycle %0d refused for a due measurement, but no measurement phyupd rose in its cycle %0d",
                             i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle - lp_start[i] + 1));
            if (lp_expect_raise[i] == 2 && !(phymstr_req && !phymstr_req_prev))
              fail($sformatf("%s requested at cycle %0d refused for a training start, but no phymstr rose in its cycle %0d",
                             i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle - lp_start[i] + 1));
            if (lp_raise_band[i]) begin
              lp_meas_unsure_refused++;
              if (!(phyupd_req && !phyupd_req_prev && phyupd_meas) && !(phymstr_req && !phymstr_req_prev))
                fail($sformatf("%s requested at cycle %0d refused with no measurement phyupd or phymstr rising in its cycle %0d",
                               i == 0 ? "lp_ctrl" : "lp_data", lp_start[i], cycle - lp_start[i] + 1));
            end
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
      phyupd_req_prev = phyupd_req;
      phymstr_req_prev = phymstr_req;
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
      $display("lp reference: %0d low-power requests with an exact verdict, STATUS.OWNER checked in %0d reads (%0d with the owner unknown)",
               lp_exact, status_checked, status_unknown);
      $display("lp reference: %0d low-power requests at AGE_HARD, %0d near it (%0d of them refused), %0d PHY requests raised over a low-power request",
               lp_hard_refusals, lp_hard_unsure, lp_hard_unsure_refused, phy_raised_over_lp);
      $display("lp reference: %0d requests refused for a due measurement and %0d for a training start, %0d near one (%0d refused), %0d measurement phyupd and %0d phymstr raised over a low-power request, %0d ctrlupd requests held past the release bound",
               lp_meas_refusals, lp_train_refusals, lp_meas_unsure, lp_meas_unsure_refused, meas_raised_over_lp,
               phymstr_raised_over_lp, ctrlupd_ignored);
    endfunction

  endclass
