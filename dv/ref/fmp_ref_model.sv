package fmp_ref_model_pkg;

  localparam int MAX_FSP = 4;
  localparam int MAX_LANES = 16;
  localparam int NUM_GROUPS = 3;
  localparam int CODES = 9;
  localparam int HISTORY = 32;
  localparam longint NEVER = -1000000;

  typedef struct {
    longint cycle;
    logic [71:0] value;
  } write_t;

  class fmp_ref_model;

    int num_channels;
    int num_ranks;
    int num_fsp;
    int num_lanes;
    int current_fsp;

    // cycles between a completed APB write and the latest cycle it can land in the pending copy
    int land_slack = 8;

    logic [71:0] pending[MAX_FSP][MAX_LANES][NUM_GROUPS];
    logic [71:0] active[MAX_FSP][MAX_LANES][NUM_GROUPS];
    bit valid[MAX_FSP][MAX_LANES][NUM_GROUPS];

    // changes of the current set point since its last reset, newest last
    write_t history[MAX_LANES][NUM_GROUPS][$];
    longint served_upto[MAX_LANES][NUM_GROUPS];
    longint last_change[MAX_LANES];
    longint last_send_start[MAX_LANES];

    // what the code bus has delivered
    logic [71:0] phy[MAX_LANES][NUM_GROUPS];
    bit phy_known[MAX_LANES][NUM_GROUPS];

    // the open window
    bit window_is_open;
    longint window_open_cycle;
    int window_budget;
    int window_kind;
    int lane_in_progress;
    int group_next;
    int last_lane_sent;
    int lanes_sent_in_window;
    bit sent_in_window[MAX_LANES];
    logic [71:0] carried[NUM_GROUPS];
    longint lane_start_cycle;

    // results
    int errors;
    string first_error;
    longint worst_latency;
    int beats;
    int lanes_applied;
    int windows;
    int windows_with_beats;
    int max_lanes_per_window;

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
        last_send_start[l] = NEVER;
        sent_in_window[l] = 1'b0;
      end
      window_is_open = 1'b0;
      lane_in_progress = -1;
      last_lane_sent = -1;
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
      history[lane][group].push_back(entry);
      if (history[lane][group].size() > HISTORY) begin
        if (history[lane][group][0].cycle > served_upto[lane][group])
          fail($sformatf("history overflow lane %0d group %0d", lane, group));
        void'(history[lane][group].pop_front());
      end
      last_change[lane] = cycle;
    endfunction

    // completed APB code write
    function void code_write(int fsp, int lane, int group, logic [71:0] value, longint cycle);
      change(fsp, lane, group, value, cycle);
    endfunction

    // delta from a tracker: per-code signed step with saturation, stale set points dropped
    function bit apply_delta(int fsp, int lane, int group, int steps[CODES], longint cycle);
      logic [71:0] word;
      int code;
      if (fsp != current_fsp) return 1'b0;
      if (!lane_present(lane)) return 1'b0;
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
          if (history[lane][g][i].cycle > served_upto[lane][g] && history[lane][g][i].cycle + land_slack <= at_cycle)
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
      window_is_open = 1'b1;
      window_open_cycle = cycle;
      window_kind = kind;
      window_budget = budget;
      lane_in_progress = -1;
      last_lane_sent = -1;
      lanes_sent_in_window = 0;
      for (int l = 0; l < MAX_LANES; l++) sent_in_window[l] = 1'b0;
      windows++;
    endfunction

    function void window_close(longint cycle, output int needed, output int sent);
      int fit_beats;
      int lane_cost;
      needed = 0;
      sent = lanes_sent_in_window;
      if (!window_is_open) return;
      window_is_open = 1'b0;
      if (lanes_sent_in_window > 0) windows_with_beats++;
      if (lanes_sent_in_window > max_lanes_per_window) max_lanes_per_window = lanes_sent_in_window;
      if (lane_in_progress >= 0) begin
        fail($sformatf("lane %0d torn: window closed at cycle %0d after group %0d", lane_in_progress, cycle,
                       group_next - 1));
        lane_in_progress = -1;
      end
      for (int l = 0; l < num_lanes; l++)
        if (!sent_in_window[l] && surely_dirty(l, window_open_cycle)) needed++;
      if (window_budget <= 0) return;

      // lanes that were certainly dirty when the window opened, and whether they all fit
      fit_beats = 0;
      for (int l = 0; l < num_lanes; l++)
        if (sent_in_window[l] || surely_dirty(l, window_open_cycle)) fit_beats += lane_beats(l) + 4;
      if (fit_beats + 16 <= window_budget) begin
        for (int l = 0; l < num_lanes; l++)
          if (!sent_in_window[l] && surely_dirty(l, window_open_cycle))
            fail($sformatf("lane %0d dirty since before the window at cycle %0d but not sent (budget %0d)", l,
                           window_open_cycle, window_budget));
      end else begin
        lane_cost = 0;
        for (int l = 0; l < num_lanes; l++)
          if (surely_dirty(l, window_open_cycle)) begin
            lane_cost = lane_beats(l) + 4;
            break;
          end
        if (lanes_sent_in_window == 0 && lane_cost > 0 && lane_cost + 16 <= window_budget)
          fail($sformatf("window at cycle %0d sent nothing although a lane fits (budget %0d)", window_open_cycle,
                         window_budget));
      end
    endfunction

    // one code-bus beat
    function void beat(longint cycle, int channel, int rank, int byte_index, int group, logic [71:0] data);
      int lane;
      int found;
      longint earliest;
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
      if (group >= NUM_GROUPS) begin
        fail($sformatf("beat at cycle %0d with group %0d", cycle, group));
        return;
      end

      // order: lanes ascending, groups RD, WR, BYTE of valid words, no interleaving
      if (lane_in_progress < 0) begin
        if (lane <= last_lane_sent)
          fail($sformatf("lane %0d sent at cycle %0d after lane %0d in the same window", lane, cycle,
                         last_lane_sent));
        if (last_change[lane] + land_slack <= last_send_start[lane] || last_change[lane] == NEVER)
          fail($sformatf("lane %0d sent at cycle %0d without a change since its last apply", lane, cycle));
        lane_in_progress = lane;
        group_next = next_valid_group(lane, 0);
        lane_start_cycle = cycle;
      end else if (lane != lane_in_progress) begin
        fail($sformatf("lane %0d beat at cycle %0d while lane %0d is half sent", lane, cycle, lane_in_progress));
        return;
      end
      if (group != group_next) begin
        fail($sformatf("lane %0d cycle %0d: group %0d sent, group %0d expected", lane, cycle, group, group_next));
        return;
      end

      // data: the pending word at some cycle between the window's opening and this beat
      earliest = window_open_cycle;
      found = -1;
      for (int i = history[lane][group].size() - 1; i >= 0; i--) begin
        if (history[lane][group][i].cycle <= cycle && history[lane][group][i].value === data) begin
          found = i;
          break;
        end
        if (history[lane][group][i].cycle + land_slack <= earliest) break;
      end
      if (found < 0) begin
        fail($sformatf("lane %0d group %0d cycle %0d: data %h is not a pending value of the window (newest %h)",
                       lane, group, cycle, data,
                       history[lane][group].size() ? history[lane][group][$].value : 72'hx));
        return;
      end
      carried[group] = data;
      served_mark(lane, group, found, cycle);
      phy[lane][group] = data;
      phy_known[lane][group] = 1'b1;
      active[current_fsp][lane][group] = data;

      group_next = next_valid_group(lane, group + 1);
      if (group_next >= NUM_GROUPS) begin
        last_send_start[lane] = lane_start_cycle;
        last_lane_sent = lane;
        lane_in_progress = -1;
        sent_in_window[lane] = 1'b1;
        lanes_sent_in_window++;
        lanes_applied++;
      end
    endfunction

    function void served_mark(int lane, int group, int index, longint cycle);
      longint upto = history[lane][group][index].cycle;
      for (int i = 0; i <= index; i++)
        if (history[lane][group][i].cycle > served_upto[lane][group] && cycle - history[lane][group][i].cycle >
            worst_latency)
          worst_latency = cycle - history[lane][group][i].cycle;
      if (upto > served_upto[lane][group]) served_upto[lane][group] = upto;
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

endpackage
