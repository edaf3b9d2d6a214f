package fmp_ref_model_pkg;

  localparam int MAX_FSP = 4;
  localparam int MAX_LANES = 16;
  localparam int NUM_GROUPS = 3;
  localparam int CODES = 9;
  localparam int GROUP_BYTE = 2;
  localparam int HISTORY = 32;
  localparam longint NEVER = -1000000;

  // window kinds, as the port monitor reports them
  localparam int WIN_INIT = 0;
  localparam int WIN_PHYUPD = 1;
  localparam int WIN_PHYMSTR = 2;
  localparam int WIN_CTRLUPD = 3;
  localparam int WIN_LOWPOWER = 4;
  localparam int WIN_MEASURE = 5;

  // a lane starts only with its three beats, the drain and the release margin left
  localparam int LANE_COST = 3 + 4 + 4;

  // start-up and gaps the completeness rule allows before it calls a lane left out
  localparam int START_ALLOWANCE = 8;
  localparam int GAP_ALLOWANCE = 3;

  // a change completes at cycle and lands in the pending copy between land_min and settle; settle
  // is zero while a stream defers the landing to an end not yet known, and is then set from the
  // change's own slack
  typedef struct {
    longint cycle;
    logic [71:0] value;
    longint land_min;
    longint settle;
    int slack;
  } write_t;

  // latency of a served lane, as its last beat went out
  typedef struct {
    longint cycle;
    longint latency;
    longint high;
    longint low;
  } served_t;

  `include "fmp_ref_vref.sv"

  class fmp_ref_model;

    int num_channels;
    int num_ranks;
    int num_fsp;
    int num_lanes;
    int current_fsp;

    // cycles between a completed APB write and the latest cycle it can land in the pending copy
    int land_slack = 20;

    logic [71:0] pending[MAX_FSP][MAX_LANES][NUM_GROUPS];
    logic [71:0] active[MAX_FSP][MAX_LANES][NUM_GROUPS];
    bit valid[MAX_FSP][MAX_LANES][NUM_GROUPS];

    // changes of the current set point since its last reset, newest last
    write_t history[MAX_LANES][NUM_GROUPS][$];
    longint served_upto[MAX_LANES][NUM_GROUPS];
    longint last_change[MAX_LANES];
    longint last_send_cutoff[MAX_LANES];

    // what the code bus has delivered
    logic [71:0] phy[MAX_LANES][NUM_GROUPS];
    bit phy_known[MAX_LANES][NUM_GROUPS];

    // the open window; after an acknowledge that fell early only the lane in progress may finish
    bit ack_lost;
    bit window_is_open;
    longint window_open_cycle;
    int window_budget;
    int window_kind;
    int lane_in_progress;
    int group_next;
    int last_lane_sent;
    int lanes_sent_in_window;
    bit sent_in_window[MAX_LANES];
    int carried[NUM_GROUPS];
    longint lane_start_cycle;
    longint lane_cutoff;
    longint last_beat_cycle;
    longint last_lane_end;

    // low power: the data path is idle with lp_data acknowledged, or lp_ctrl acknowledged for the
    // drain time, and a lane starts only while its request is still high
    int lp_drain = 32;
    longint lp_ctrl_ack_since;
    bit lp_ctrl_req_prev;
    bit lp_data_req_prev;
    bit lp_ctrl_ack_prev;
    bit lp_data_ack_prev;
    bit lp_start_ok;
    int lp_idle_run;
    bit lp_idle_run_over;

    // a frequency change the monitor has accepted, applied when dfi_init_complete falls
    int pending_switch;
    int switches;

    // results
    int errors;
    string first_error;
    longint worst_latency;
    longint worst_latency_high;
    longint worst_latency_low;
    int beats;
    int lanes_applied;
    int windows;
    int windows_with_beats;
    int max_lanes_per_window;
    served_t recent_served[$];

    // read VREF reference of the tests that track it
    fmp_ref_vref vref;

    function new(int channels, int ranks, int fsps);
      num_channels = channels;
      num_ranks = ranks;
      num_fsp = fsps;
      num_lanes = channels * ranks * 2;
      reset_all();
      for (int f = 0; f < MAX_FSP; f++)
        for (int l = 0; l < MAX_LANES; l++)
          for (int g = 0; g < NUM_GROUPS; g++) begin
            pending[f][l][g] = 'x;
            active[f][l][g] = 'x;
          end
      for (int l = 0; l < MAX_LANES; l++)
        for (int g = 0; g < NUM_GROUPS; g++) begin
          phy[l][g] = '0;
          phy_known[l][g] = 1'b0;
        end
      errors = 0;
      first_error = "";
      worst_latency = 0;
      worst_latency_high = 0;
      worst_latency_low = 0;
    endfunction

    // lane numbering: lane = (channel * ranks + rank) * 2 + byte
    function int lane_of(int channel, int rank, int byte_index);
      return (channel * num_ranks + rank) * 2 + byte_index;
    endfunction

    function void lane_place(int lane, output int channel, output int rank, output int byte_index);
      byte_index = lane % 2;
      rank = (lane / 2) % num_ranks;
      channel = lane / (2 * num_ranks);
    endfunction

    function void fail(string message);
      errors++;
      if (first_error == "") first_error = message;
      $display("REF MISMATCH: %s", message);
    endfunction

    // reset of the block: records become invalid, lanes clean, RAM contents kept
    function void reset_all();
      current_fsp = 0;
      for (int f = 0; f < MAX_FSP; f++)
        for (int l = 0; l < MAX_LANES; l++)
          for (int g = 0; g < NUM_GROUPS; g++) valid[f][l][g] = 1'b0;
      for (int l = 0; l < MAX_LANES; l++) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          history[l][g].delete();
          served_upto[l][g] = NEVER;
        end
        last_change[l] = NEVER;
        last_send_cutoff[l] = NEVER;
        sent_in_window[l] = 1'b0;
      end
      window_is_open = 1'b0;
      lane_in_progress = -1;
      last_lane_sent = -1;
      lp_ctrl_ack_since = NEVER;
      lp_ctrl_req_prev = 1'b0;
      lp_data_req_prev = 1'b0;
      lp_ctrl_ack_prev = 1'b0;
      lp_data_ack_prev = 1'b0;
      lp_start_ok = 1'b0;
      lp_idle_run = 0;
      lp_idle_run_over = 1'b0;
      pending_switch = -1;
    endfunction

    // low-power port state, sampled every cycle before the beat of that cycle
    function void lp_sample(longint cycle, bit ctrl_req, bit ctrl_ack, bit data_req, bit data_ack);
      if (!lp_ctrl_ack_prev && !lp_data_ack_prev) begin
        lp_idle_run = 0;
        lp_idle_run_over = 1'b0;
      end
      if (ctrl_ack && !lp_ctrl_ack_prev) lp_ctrl_ack_since = cycle;
      if (!ctrl_ack) lp_ctrl_ack_since = NEVER;
      lp_start_ok = (data_ack && data_req) ||
                    (ctrl_ack && ctrl_req && lp_ctrl_ack_since != NEVER && cycle >= lp_ctrl_ack_since + lp_drain);
      if (lp_start_ok && !lp_idle_run_over) lp_idle_run++;
      if (!lp_start_ok && lp_idle_run > 0) lp_idle_run_over = 1'b1;
      lp_ctrl_req_prev = ctrl_req;
      lp_data_req_prev = data_req;
      lp_ctrl_ack_prev = ctrl_ack;
      lp_data_ack_prev = data_ack;
    endfunction

    // the target's pending copy becomes the code set to stream: every lane and every valid group;
    // the old set point's dirty and in-flight lanes count as served
    function void freq_switch(int fsp, longint cycle);
      write_t entry;
      current_fsp = fsp;
      switches++;
      for (int l = 0; l < MAX_LANES; l++) begin
        last_change[l] = NEVER;
        last_send_cutoff[l] = NEVER;
        for (int g = 0; g < NUM_GROUPS; g++) begin
          history[l][g].delete();
          served_upto[l][g] = NEVER;
          if (!lane_present(l) || !valid[fsp][l][g]) continue;
          entry.cycle = cycle;
          entry.value = pending[fsp][l][g];
          entry.land_min = cycle;
          entry.settle = cycle;
          entry.slack = land_slack;
          history[l][g].push_back(entry);
          last_change[l] = cycle;
        end
      end
    endfunction

    function bit record_valid(int fsp);
      if (fsp >= num_fsp) return 1'b0;
      for (int l = 0; l < num_lanes; l++)
        for (int g = 0; g < NUM_GROUPS; g++)
          if (!valid[fsp][l][g]) return 1'b0;
      return 1'b1;
    endfunction

    function void set_current_fsp(int fsp);
      current_fsp = fsp;
    endfunction

    function bit lane_present(int lane);
      return lane >= 0 && lane < num_lanes;
    endfunction

    // a code change that reaches the pending copy no earlier than cycle
    function void change(int fsp, int lane, int group, logic [71:0] value, longint cycle);
      write_t entry;
      if (fsp >= num_fsp || !lane_present(lane) || group >= NUM_GROUPS) return;
      pending[fsp][lane][group] = value;
      valid[fsp][lane][group] = 1'b1;
      if (fsp != current_fsp) begin
        active[fsp][lane][group] = value;
        return;
      end
      entry.cycle = cycle;
      entry.value = value;
      entry.land_min = cycle;
      entry.settle = window_is_open && window_kind != WIN_INIT ? 0 : cycle + land_slack;
      entry.slack = land_slack;
      history[lane][group].push_back(entry);
      if (history[lane][group].size() > HISTORY) begin
        if (history[lane][group][0].cycle > served_upto[lane][group])
          fail($sformatf("history overflow lane %0d group %0d", lane, group));
        void'(history[lane][group].pop_front());
        // a word already sent of the lane in progress keeps pointing at the entry it carried
        if (lane == lane_in_progress) carried[group]--;
      end
      last_change[lane] = cycle;
    endfunction

    // completed APB code write
    function void code_write(int fsp, int lane, int group, logic [71:0] value, longint cycle);
      change(fsp, lane, group, value, cycle);
    endfunction

    // a training write of result or saved words: both copies and valid, and no lane dirtied, because
    // the word's beat has already reached the PHY
    function void trained_word(int fsp, int lane, int group, logic [71:0] value, longint cycle);
      write_t entry;
      if (fsp >= num_fsp || !lane_present(lane) || group >= NUM_GROUPS) return;
      pending[fsp][lane][group] = value;
      active[fsp][lane][group] = value;
      valid[fsp][lane][group] = 1'b1;
      if (fsp != current_fsp) return;
      if (vref != null && group == GROUP_BYTE) vref.code_set(lane, 1'b1, cycle);
      phy[lane][group] = value;
      phy_known[lane][group] = 1'b1;
      entry.cycle = cycle;
      entry.value = value;
      entry.land_min = cycle;
      entry.settle = cycle;
      entry.slack = land_slack;
      history[lane][group].push_back(entry);
      if (history[lane][group].size() > HISTORY) void'(history[lane][group].pop_front());
      served_upto[lane][group] = cycle;
    endfunction

    // delta from a tracker: per-code signed step with saturation; a set point no longer current or a
    // word not valid drops it as stale
    function bit apply_delta(int fsp, int lane, int group, int steps[CODES], longint cycle);
      logic [71:0] word;
      int code;
      if (fsp != current_fsp) return 1'b0;
      if (!lane_present(lane) || !valid[fsp][lane][group]) return 1'b0;
      word = pending[fsp][lane][group];
      for (int c = 0; c < CODES; c++) begin
        code = int'(word[c*8 +: 8]) + steps[c];
        if (code < 0) code = 0;
        if (code > 255) code = 255;
        word[c*8 +: 8] = code[7:0];
      end
      change(fsp, lane, group, word, cycle);
      return 1'b1;
    endfunction

    function void clear_worst();
      worst_latency = 0;
      worst_latency_high = 0;
      worst_latency_low = 0;
    endfunction

    // A clear written in cycle done empties the record in the next cycle. A latency shows from the
    // third cycle after its last beat, so lanes whose last beat came at done - 2 or later stay in it.
    function void clear_worst_at(longint done);
      clear_worst();
      foreach (recent_served[i]) begin
        if (recent_served[i].cycle < done - 2) continue;
        if (recent_served[i].latency > worst_latency) worst_latency = recent_served[i].latency;
        if (recent_served[i].high > worst_latency_high) worst_latency_high = recent_served[i].high;
        if (recent_served[i].low > worst_latency_low) worst_latency_low = recent_served[i].low;
      end
    endfunction

    function bit settled_by(write_t entry, longint at_cycle);
      return entry.settle != 0 && entry.settle <= at_cycle;
    endfunction

    function bit may_land_after(write_t entry, longint at_cycle);
      return entry.settle == 0 || entry.settle > at_cycle;
    endfunction

    // words of a lane in the order the stream sends them
    function int lane_beats(int lane);
      int count = 0;
      for (int g = 0; g < NUM_GROUPS; g++)
        if (valid[current_fsp][lane][g]) count++;
      return count;
    endfunction

    function int next_valid_group(int lane, int from_group);
      for (int g = from_group; g < NUM_GROUPS; g++)
        if (valid[current_fsp][lane][g]) return g;
      return NUM_GROUPS;
    endfunction

    // a change older than the window's opening by the landing slack is certainly in the batch
    function bit surely_dirty(int lane, longint at_cycle);
      for (int g = 0; g < NUM_GROUPS; g++)
        for (int i = 0; i < history[lane][g].size(); i++)
          if (history[lane][g][i].cycle > served_upto[lane][g] && settled_by(history[lane][g][i], at_cycle))
            return 1'b1;
      return 1'b0;
    endfunction

    function bit has_unserved(int lane);
      for (int g = 0; g < NUM_GROUPS; g++)
        if (history[lane][g].size() > 0 && history[lane][g][$].cycle > served_upto[lane][g]) return 1'b1;
      return 1'b0;
    endfunction

    // age of the oldest change not yet delivered
    function longint oldest_unserved(longint now);
      longint oldest = now;
      for (int l = 0; l < num_lanes; l++)
        for (int g = 0; g < NUM_GROUPS; g++)
          for (int i = 0; i < history[l][g].size(); i++)
            if (history[l][g][i].cycle > served_upto[l][g] && history[l][g][i].cycle < oldest)
              oldest = history[l][g][i].cycle;
      return now - oldest;
    endfunction

    function int oldest_lane();
      longint oldest = 64'h7fffffffffffffff;
      int lane = -1;
      for (int l = 0; l < num_lanes; l++)
        for (int g = 0; g < NUM_GROUPS; g++)
          for (int i = 0; i < history[l][g].size(); i++)
            if (history[l][g][i].cycle > served_upto[l][g] && history[l][g][i].cycle < oldest) begin
              oldest = history[l][g][i].cycle;
              lane = l;
            end
      return lane;
    endfunction

    function bit all_served();
      for (int l = 0; l < num_lanes; l++)
        if (has_unserved(l)) return 1'b0;
      return 1'b1;
    endfunction

    function int dirty_count(longint at_cycle);
      int count = 0;
      for (int l = 0; l < num_lanes; l++)
        if (surely_dirty(l, at_cycle)) count++;
      return count;
    endfunction

    // window events from the port monitor; budget 0 means no completeness rule applies
    function void window_open(longint cycle, int kind, int budget);
      if (kind == WIN_INIT && pending_switch >= 0) begin
        freq_switch(pending_switch, cycle);
        pending_switch = -1;
      end
      window_is_open = 1'b1;
      window_open_cycle = cycle;
      ack_lost = 1'b0;
      if (kind != WIN_INIT)
        for (int l = 0; l < num_lanes; l++)
          for (int g = 0; g < NUM_GROUPS; g++)
            for (int i = 0; i < history[l][g].size(); i++)
              if (history[l][g][i].settle > cycle) history[l][g][i].settle = 0;
      window_kind = kind;
      window_budget = budget;
      lane_in_progress = -1;
      last_lane_sent = -1;
      last_lane_end = NEVER;
      lanes_sent_in_window = 0;
      for (int l = 0; l < MAX_LANES; l++) sent_in_window[l] = 1'b0;
      windows++;
    endfunction

    function void window_close(longint cycle, output int needed, output int sent);
      longint next_start;
      int left_out;
      needed = 0;
      sent = lanes_sent_in_window;
      if (!window_is_open) return;
      window_is_open = 1'b0;

      // Changes held back by the stream settle a land slack after its end, or later where the slack
      // a change was made with ends later. A tracker delta made in the cycle its window closes is
      // held back or not depending on which monitor the simulator runs first, and must settle at
      // the same cycle either way.
      for (int l = 0; l < num_lanes; l++)
        for (int g = 0; g < NUM_GROUPS; g++)
          for (int i = 0; i < history[l][g].size(); i++)
            if (history[l][g][i].settle == 0) begin
              history[l][g][i].settle = cycle + land_slack;
              if (history[l][g][i].cycle + history[l][g][i].slack > history[l][g][i].settle)
                history[l][g][i].settle = history[l][g][i].cycle + history[l][g][i].slack;
              if (history[l][g][i].cycle >= window_open_cycle && last_lane_end != NEVER &&
                  history[l][g][i].land_min <= last_lane_end)
                history[l][g][i].land_min = last_lane_end + 1;
            end
      if (lanes_sent_in_window > 0) windows_with_beats++;
      if (window_kind != WIN_INIT && lanes_sent_in_window > max_lanes_per_window)
        max_lanes_per_window = lanes_sent_in_window;
      if (lane_in_progress >= 0) begin
        fail($sformatf("lane %0d torn: window closed at cycle %0d before group %0d", lane_in_progress, cycle,
                       group_next));
        lane_in_progress = -1;
      end

      // initialization ends only once every dirty lane has been streamed
      if (window_kind == WIN_INIT) begin
        for (int l = 0; l < num_lanes; l++)
          if (surely_dirty(l, cycle))
            fail($sformatf("initialization ended at cycle %0d with lane %0d not streamed", cycle, l));
        return;
      end
      // a residency whose data path stayed idle long enough sends every lane batched at entry
      if (window_kind == WIN_LOWPOWER) begin
        for (int l = 0; l < num_lanes; l++)
          if (!sent_in_window[l] && surely_dirty(l, window_open_cycle)) needed++;
        if (needed > 0 && lp_idle_run >= START_ALLOWANCE + (needed + lanes_sent_in_window) * (NUM_GROUPS + GAP_ALLOWANCE)) begin
          for (int l = 0; l < num_lanes; l++)
            if (!sent_in_window[l] && surely_dirty(l, window_open_cycle)) describe_lane(l);
          fail($sformatf("residency opened at cycle %0d left %0d batch lanes unsent with the data path idle %0d cycles",
                         window_open_cycle, needed, lp_idle_run));
        end
        return;
      end
      if (window_budget <= 0 || window_kind == WIN_MEASURE || ack_lost) return;

      // lanes of the batch may stay behind only when the budget ran out
      for (int l = 0; l < num_lanes; l++)
        if (!sent_in_window[l] && surely_dirty(l, window_open_cycle)) needed++;
      if (needed == 0) return;
      next_start = last_lane_end == NEVER ? window_open_cycle + START_ALLOWANCE : last_lane_end + 1 + GAP_ALLOWANCE;
      left_out = window_budget - int'(next_start - window_open_cycle);
      if (left_out >= LANE_COST)
        for (int l = 0; l < num_lanes; l++)
          if (!sent_in_window[l] && surely_dirty(l, window_open_cycle)) describe_lane(l);
      if (left_out >= LANE_COST)
        fail($sformatf("window opened at cycle %0d left %0d batch lanes unsent with %0d cycles of budget left",
                       window_open_cycle, needed, left_out));
    endfunction

    // newest change to a word that may have landed by the cutoff, and the oldest one that surely had
    function int match_value(int lane, int group, longint cutoff, logic [71:0] data);
      for (int i = history[lane][group].size() - 1; i >= 0; i--) begin
        if (history[lane][group][i].cycle <= cutoff && history[lane][group][i].value === data) return i;
        if (settled_by(history[lane][group][i], cutoff)) break;
      end
      return -1;
    endfunction

    // the lane has a change that may have landed by the cutoff and that its last send could not carry
    function bit eligible(int lane, longint cutoff);
      for (int g = 0; g < NUM_GROUPS; g++)
        for (int i = 0; i < history[lane][g].size(); i++)
          if (history[lane][g][i].cycle <= cutoff && may_land_after(history[lane][g][i], last_send_cutoff[lane]))
            return 1'b1;
      return 1'b0;
    endfunction

    // one code-bus beat
    function void beat(longint cycle, int channel, int rank, int byte_index, int group, logic [71:0] data);
      int lane;
      int found;
      int remaining;
      lane = lane_of(channel, rank, byte_index);
      beats++;
      if (!lane_present(lane) || channel >= num_channels || rank >= num_ranks) begin
        fail($sformatf("beat at cycle %0d to absent lane ch %0d rank %0d byte %0d", cycle, channel, rank,
                       byte_index));
        return;
      end
      if (!window_is_open) begin
        fail($sformatf("beat at cycle %0d outside a window, lane %0d group %0d", cycle, lane, group));
        return;
      end
      if (window_kind == WIN_MEASURE) begin
        fail($sformatf("beat at cycle %0d in a measurement phyupd window, lane %0d group %0d", cycle, lane, group));
        return;
      end
      if (group >= NUM_GROUPS) begin
        fail($sformatf("beat at cycle %0d with group %0d", cycle, group));
        return;
      end

      // a new lane: ascending within a batch, eligible, and with budget for the whole lane
      if (lane_in_progress < 0 && ack_lost) begin
        fail($sformatf("lane %0d started at cycle %0d after its window was cut", lane, cycle));
        return;
      end
      if (lane_in_progress < 0 && window_kind == WIN_LOWPOWER && !lp_start_ok) begin
        fail($sformatf("lane %0d started at cycle %0d in a residency without an idle data path", lane, cycle));
        return;
      end
      if (lane_in_progress < 0) begin
        // a residency and initialization stream whatever is dirty, batch after batch
        lane_cutoff = window_kind == WIN_INIT || window_kind == WIN_LOWPOWER ? cycle : window_open_cycle;
        if (window_kind != WIN_INIT && window_kind != WIN_LOWPOWER && lane <= last_lane_sent)
          fail($sformatf("lane %0d sent at cycle %0d after lane %0d in the same window", lane, cycle,
                         last_lane_sent));
        if (!eligible(lane, lane_cutoff))
          fail($sformatf("lane %0d sent at cycle %0d without a change since its last send", lane, cycle));
        if (window_budget > 0) begin
          remaining = window_budget - int'(cycle - window_open_cycle);
          if (remaining < LANE_COST)
            fail($sformatf("lane %0d started at cycle %0d with %0d cycles of window budget left", lane, cycle,
                           remaining));
        end
        lane_in_progress = lane;
        group_next = next_valid_group(lane, 0);
        lane_start_cycle = cycle;
      end else if (lane != lane_in_progress) begin
        fail($sformatf("lane %0d beat at cycle %0d while lane %0d is half sent", lane, cycle, lane_in_progress));
        return;
      end else if (cycle != last_beat_cycle + 1) begin
        fail($sformatf("lane %0d beats not in consecutive cycles (%0d after %0d)", lane, cycle, last_beat_cycle));
      end
      last_beat_cycle = cycle;
      if (group != group_next) begin
        fail($sformatf("lane %0d cycle %0d: group %0d sent, group %0d expected", lane, cycle, group, group_next));
        return;
      end

      // data: the pending word as it stood at the batch cutoff
      found = match_value(lane, group, lane_cutoff, data);
      if (found < 0) begin
        describe_lane(lane);
        fail($sformatf("lane %0d group %0d cycle %0d: data %h is not the pending word at cycle %0d (newest %h)",
                       lane, group, cycle, data, lane_cutoff,
                       history[lane][group].size() ? history[lane][group][$].value : 72'hx));
        return;
      end
      carried[group] = found;
      phy[lane][group] = data;
      phy_known[lane][group] = 1'b1;
      active[current_fsp][lane][group] = data;

      group_next = next_valid_group(lane, group + 1);
      if (group_next >= NUM_GROUPS) begin
        for (int g = 0; g < NUM_GROUPS; g++)
          if (valid[current_fsp][lane][g]) served_mark(lane, g, carried[g], cycle);
        last_send_cutoff[lane] = lane_cutoff;
        last_lane_sent = lane;
        last_lane_end = cycle;
        lane_in_progress = -1;
        sent_in_window[lane] = 1'b1;
        lanes_sent_in_window++;
        lanes_applied++;
      end
    endfunction

    // latency from completion, and the bounds of the block's own count, which starts at landing
    function void served_mark(int lane, int group, int index, longint cycle);
      longint upto;
      write_t entry;
      served_t served;
      if (index < 0) return;
      upto = history[lane][group][index].cycle;
      served = '{cycle, 0, 0, 0};
      for (int i = 0; i <= index; i++) begin
        entry = history[lane][group][i];
        if (entry.cycle <= served_upto[lane][group]) continue;
        if (cycle - entry.cycle > served.latency) served.latency = cycle - entry.cycle;
        if (cycle - entry.land_min > served.high) served.high = cycle - entry.land_min;
        if (entry.settle != 0 && cycle - entry.settle > served.low) served.low = cycle - entry.settle;
      end
      if (served.latency > worst_latency) worst_latency = served.latency;
      if (served.high > worst_latency_high) worst_latency_high = served.high;
      if (served.low > worst_latency_low) worst_latency_low = served.low;
      recent_served.push_back(served);
      while (recent_served.size() > 0 && recent_served[0].cycle < cycle - 64) void'(recent_served.pop_front());
      if (upto > served_upto[lane][group]) served_upto[lane][group] = upto;
    endfunction

    function void describe_lane(int lane);
      $display("lane %0d: last send cutoff %0d", lane, last_send_cutoff[lane]);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        $display("  group %0d valid %0d served up to %0d", g, valid[current_fsp][lane][g], served_upto[lane][g]);
        for (int i = 0; i < history[lane][g].size(); i++)
          $display("    change at %0d value %h lands %0d to %0d", history[lane][g][i].cycle, history[lane][g][i].value,
                   history[lane][g][i].land_min, history[lane][g][i].settle);
      end
    endfunction

    // final state: every valid word of the current set point delivered with its newest value
    function void check_delivered(string where);
      for (int l = 0; l < num_lanes; l++)
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (!valid[current_fsp][l][g]) continue;
          if (!phy_known[l][g] || phy[l][g] !== pending[current_fsp][l][g])
            fail($sformatf("%s: PHY lane %0d group %0d holds %h, expected %h", where, l, g, phy[l][g],
                           pending[current_fsp][l][g]));
        end
    endfunction

  endclass

  `include "fmp_ref_lp.sv"

endpackage
