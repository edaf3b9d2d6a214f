`ifndef FMP_REF_CA_SV
`define FMP_REF_CA_SV

// command/address words as update units, program 5 and the retrain scheduler, from the interface specification
class fmp_ref_ca;

  localparam int CA_BITS = 7;
  localparam int CS0 = 7;

  typedef struct {
    longint cycle;
    logic [71:0] value;
  } ca_write_t;

  int num_channels;
  int num_ranks;
  int num_fsp;
  int current_fsp;

  // active settings
  bit track_en;
  int drift = 4;
  int max_exp = 0;
  int span = 4;
  int step = 1;
  int backoff = 4096;
  int strikes_max = 3;
  int age_max = 'h100000;
  int window = 2048;
  int slot_len[16];
  logic [3:0] ch_en = 4'hf;

  // words and update units
  logic [71:0] pending[4][4];
  bit valid[4][4];
  ca_write_t unserved[4][$];
  longint served_cycle[4];
  longint worst_latency;
  int served_units;
  int beats;
  int training_beats;

  // program 5 outcome of one channel
  logic [71:0] result_word[4];
  logic [71:0] left_word[4];
  logic [71:0] right_word[4];
  bit channel_failed[4];
  int points;

  // scheduler
  bit has_ref[4][4];
  bit retake[4][4];
  int ref_taps[4][4];
  int kept_drift[4][4];
  int drift_now[4][4];
  bit due[4];
  longint due_since[4];
  bit late_flagged[4];
  bit err_retrain_late;
  int strikes[4];
  bit disarmed[4];
  bit nofit;
  bit err_retrain;
  bit err_config;
  int retrains_due[4];
  int events;

  int errors;
  string first_error;

  function new(int channels, int ranks, int fsps);
    num_channels = channels;
    num_ranks = ranks;
    num_fsp = fsps;
    for (int s = 0; s < 16; s++) slot_len[s] = 0;
    reset_all();
  endfunction

  function void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    $display("ca reference: %s", message);
  endfunction

  function void reset_all();
    current_fsp = 0;
    track_en = 1'b0;
    drift = 4;
    max_exp = 0;
    span = 4;
    step = 1;
    backoff = 4096;
    strikes_max = 3;
    age_max = 'h100000;
    window = 2048;
    nofit = 1'b0;
    err_retrain = 1'b0;
    err_retrain_late = 1'b0;
    err_config = 1'b0;
    worst_latency = 0;
    for (int c = 0; c < 4; c++) begin
      unserved[c].delete();
      served_cycle[c] = -1;
      due[c] = 1'b0;
      due_since[c] = -1;
      late_flagged[c] = 1'b0;
      strikes[c] = 0;
      disarmed[c] = 1'b0;
      for (int f = 0; f < 4; f++) begin
        pending[f][c] = 'x;
        valid[f][c] = 1'b0;
        has_ref[f][c] = 1'b0;
        retake[f][c] = 1'b0;
        kept_drift[f][c] = 0;
        drift_now[f][c] = 0;
      end
    end
  endfunction

  function int lane_of(int channel);
    return channel * num_ranks * 2;
  endfunction

  // indirect index of the CA word of a channel
  function int index_of(int fsp, int channel);
    return fsp * 64 + lane_of(channel) * 4 + 3;
  endfunction

  // update units

  function void code_write(int fsp, int channel, logic [71:0] value, longint cycle);
    ca_write_t entry;
    pending[fsp][channel] = value;
    valid[fsp][channel] = 1'b1;
    entry.cycle = cycle;
    entry.value = value;
    if (fsp == current_fsp) unserved[channel].push_back(entry);
    retake[fsp][channel] = 1'b1;
  endfunction

  // the restore of program 5 writes both copies without making the unit dirty
  function void trained_word(int fsp, int channel, logic [71:0] value);
    pending[fsp][channel] = value;
    valid[fsp][channel] = 1'b1;
  endfunction

  // A program 5 window lost before every CA_EXIT has played: the saved word goes back to the pending
  // copy and its unit is dirty, as for an APB write, but the reference is not marked.
  function void window_lost(int fsp, int channel, logic [71:0] saved, longint cycle);
    ca_write_t entry;
    channel_failed[channel] = 1'b1;
    result_word[channel] = saved;
    left_word[channel] = '0;
    right_word[channel] = '0;
    pending[fsp][channel] = saved;
    valid[fsp][channel] = 1'b1;
    entry.cycle = cycle;
    entry.value = saved;
    if (fsp == current_fsp) unserved[channel].push_back(entry);
  endfunction

  function bit dirty(int channel);
    return unserved[channel].size() > 0;
  endfunction

  function bit any_dirty();
    for (int c = 0; c < num_channels; c++) if (dirty(c)) return 1'b1;
    return 1'b0;
  endfunction

  function longint oldest_unserved(longint now);
    longint oldest;
    oldest = 0;
    for (int c = 0; c < num_channels; c++)
      if (unserved[c].size() > 0 && now - unserved[c][0].cycle > oldest) oldest = now - unserved[c][0].cycle;
    return oldest;
  endfunction

  // a set-point change streams the target's valid words
  function void set_point_changed(int fsp, longint cycle);
    ca_write_t entry;
    current_fsp = fsp;
    for (int c = 0; c < num_channels; c++) begin
      unserved[c].delete();
      if (!valid[fsp][c]) continue;
      entry.cycle = cycle;
      entry.value = pending[fsp][c];
      unserved[c].push_back(entry);
    end
  endfunction

  // an update beat: the newest value written up to the beat, or an older one still unserved
  function void update_beat(longint cycle, int channel, logic [71:0] data, int window_kind, bit window_open);
    int found;
    beats++;
    if (channel >= num_channels) begin
      fail($sformatf("cycle %0d: CA beat to absent channel %0d", cycle, channel));
      return;
    end
    if (!valid[current_fsp][channel]) begin
      fail($sformatf("cycle %0d: CA beat of channel %0d with no CA word written", cycle, channel));
      return;
    end
    if (!window_open) fail($sformatf("cycle %0d: CA beat of channel %0d outside a window", cycle, channel));
    if (window_kind == WIN_LOWPOWER)
      fail($sformatf("cycle %0d: CA beat of channel %0d in a low-power residency", cycle, channel));
    if (window_kind == WIN_MEASURE)
      fail($sformatf("cycle %0d: CA beat of channel %0d in a measurement phyupd window", cycle, channel));
    found = -1;
    for (int i = 0; i < unserved[channel].size(); i++) if (unserved[channel][i].value === data) found = i;
    if (found < 0) begin
      if (data !== pending[current_fsp][channel])
        fail($sformatf("cycle %0d: CA beat of channel %0d data %h, pending word %h", cycle, channel, data,
                       pending[current_fsp][channel]));
      return;
    end
    if (cycle - unserved[channel][0].cycle > worst_latency) worst_latency = cycle - unserved[channel][0].cycle;
    for (int i = 0; i <= found; i++) void'(unserved[channel].pop_front());
    served_cycle[channel] = cycle;
    served_units++;
  endfunction

  // program 5

  function int sequence_cost(int slot);
    return slot_len[slot] + 3;
  endfunction

  function int relative_points();
    return step > 0 ? (2 * span) / step + 1 : 1;
  endfunction

  function int cost(int channels, int ranks, int delay_points);
    return ranks * sequence_cost(`FMP_SLOT_CA_ENTER) +
        2 * delay_points * (channels + ranks * sequence_cost(`FMP_SLOT_CA_PATTERN) + 8) + channels + 8 +
        ranks * sequence_cost(`FMP_SLOT_CA_EXIT);
  endfunction

  function int largest_cost();
    return cost(num_channels, num_ranks, relative_points());
  endfunction

  // the commit-time check of the largest retrain
  // the check runs at every commit and when tracking is turned on, and reports only while it is on
  function void commit();
    nofit = largest_cost() > window;
    if (nofit && track_en) err_config = 1'b1;
  endfunction

  function bit slots_loaded();
    return slot_len[`FMP_SLOT_CA_ENTER] != 0 && slot_len[`FMP_SLOT_CA_PATTERN] != 0 &&
        slot_len[`FMP_SLOT_CA_EXIT] != 0;
  endfunction

  function int clamp_code(int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  static function bit inside_eye(real center, real width, int code);
    real distance;
    distance = real'(code) - center;
    if (distance < 0.0) distance = -distance;
    return distance < width / 2.0;
  endfunction

  // One channel's sweep against eyes that hold still for the program. A relative sweep moves each code
  // by the same offsets from its code in use; an absolute sweep puts every code at the point value.
  function void train_channel(int channel, logic [71:0] saved, bit relative, int first, int last, int stride,
                              real center[2][8], real width[2][8]);
    int offsets[$];
    int value;
    int left[9];
    int right[9];
    int middle[9];
    bit pass;
    offsets.delete();
    if (relative) begin
      for (int o = -span; o <= span; o += (step > 0 ? step : 1)) offsets.push_back(o);
    end else begin
      for (int p = first; p <= last; p += (stride > 0 ? stride : 1)) offsets.push_back(p);
    end
    points = offsets.size();
    for (int k = 0; k < 9; k++) begin
      left[k] = -1;
      right[k] = -1;
    end

    // CA sweep, both CS codes as saved
    for (int k = 0; k < CA_BITS; k++)
      foreach (offsets[i]) begin
        value = relative ? clamp_code(int'(saved[8*k+:8]) + offsets[i]) : offsets[i];
        pass = 1'b1;
        for (int r = 0; r < num_ranks; r++)
          if (!inside_eye(center[r][CS0], width[r][CS0], int'(saved[8*(CS0+r)+:8])) ||
              !inside_eye(center[r][k], width[r][k], value))
            pass = 1'b0;
        if (pass) begin
          if (left[k] < 0) left[k] = value;
          right[k] = value;
        end
      end
    channel_failed[channel] = 1'b0;
    for (int k = 0; k < CA_BITS; k++) begin
      if (left[k] < 0) channel_failed[channel] = 1'b1;
      middle[k] = left[k] < 0 ? int'(saved[8*k+:8]) : (left[k] + right[k]) >> 1;
    end

    // CS sweep with the CA codes at their new centers, or as saved for a failed channel
    for (int r = 0; r < num_ranks; r++)
      foreach (offsets[i]) begin
        value = relative ? clamp_code(int'(saved[8*(CS0+r)+:8]) + offsets[i]) : offsets[i];
        pass = inside_eye(center[r][CS0], width[r][CS0], value);
        for (int k = 0; k < CA_BITS; k++)
          if (!inside_eye(center[r][k], width[r][k], channel_failed[channel] ? int'(saved[8*k+:8]) : middle[k]))
            pass = 1'b0;
        if (pass) begin
          if (left[CS0+r] < 0) left[CS0+r] = value;
          right[CS0+r] = value;
        end
      end
    for (int r = 0; r < num_ranks; r++) begin
      if (left[CS0+r] < 0) channel_failed[channel] = 1'b1;
      middle[CS0+r] = left[CS0+r] < 0 ? 0 : (left[CS0+r] + right[CS0+r]) >> 1;
    end

    left_word[channel] = '0;
    right_word[channel] = '0;
    result_word[channel] = saved;
    for (int k = 0; k < CS0 + num_ranks; k++) begin
      left_word[channel][8*k+:8] = left[k] < 0 ? 8'd0 : 8'(left[k]);
      right_word[channel][8*k+:8] = right[k] < 0 ? 8'd0 : 8'(right[k]);
      if (!channel_failed[channel]) result_word[channel][8*k+:8] = 8'(middle[k]);
    end
  endfunction

  // results word 2 of a channel
  function logic [71:0] status_word(int channel, bit unknown);
    logic [71:0] word;
    word = '0;
    word[10:8] = `FMP_TRAIN_CA;
    word[16] = channel_failed[channel] || unknown;
    word[`FMP_RESULT_CA_UNKNOWN] = unknown;
    return word;
  endfunction

  // scheduler

  // an event of the oscillator filter; only rank 0 of a channel counts
  function void filter_event(longint cycle, int fsp, int channel, int rank, int taps, bit load);
    if (rank != 0 || channel >= num_channels) return;
    events++;
    if (retake[fsp][channel]) begin
      ref_taps[fsp][channel] = taps;
      kept_drift[fsp][channel] = 0;
      drift_now[fsp][channel] = 0;
      has_ref[fsp][channel] = 1'b1;
      retake[fsp][channel] = 1'b0;
    end else if (has_ref[fsp][channel] && load) begin
      kept_drift[fsp][channel] = drift_now[fsp][channel];
      ref_taps[fsp][channel] = taps;
    end else if (has_ref[fsp][channel]) begin
      drift_now[fsp][channel] = saturate(kept_drift[fsp][channel] + taps - ref_taps[fsp][channel]);
    end
    if (fsp == current_fsp) evaluate(cycle, channel);
  endfunction

  function int saturate(int value);
    return value < -512 ? -512 : (value > 511 ? 511 : value);
  endfunction

  // zero with no reference and while a mark waits
  function int drift_of(int fsp, int channel);
    return has_ref[fsp][channel] && !retake[fsp][channel] ? drift_now[fsp][channel] : 0;
  endfunction

  function void make_due(longint cycle, int channel);
    if (!track_en || !ch_en[channel]) return;
    if (!due[channel]) due_since[channel] = cycle;
    due[channel] = 1'b1;
  endfunction

  function void evaluate(longint cycle, int channel);
    int d;
    if (!track_en) return;
    if (!has_ref[current_fsp][channel] && !retake[current_fsp][channel]) begin
      make_due(cycle, channel);
      return;
    end
    d = drift_of(current_fsp, channel);
    if (d >= drift || -d >= drift) make_due(cycle, channel);
  endfunction

  function void enable(longint cycle, bit on);
    bit rise;
    rise = on && !track_en;
    track_en = on;
    if (rise) commit();
    for (int c = 0; c < num_channels; c++) begin
      if (!on) due[c] = 1'b0;
      else evaluate(cycle, c);
    end
  endfunction

  function void request(longint cycle, logic [3:0] channels);
    for (int c = 0; c < num_channels; c++) if (channels[c]) make_due(cycle, c);
  endfunction

  function void arm(logic [3:0] channels);
    for (int c = 0; c < num_channels; c++)
      if (channels[c]) begin
        disarmed[c] = 1'b0;
        strikes[c] = 0;
      end
  endfunction

  function void retrain_end(logic [3:0] channels, bit clean);
    for (int c = 0; c < num_channels; c++) begin
      if (!channels[c]) continue;
      if (clean) begin
        due[c] = 1'b0;
        strikes[c] = 0;
        late_flagged[c] = 1'b0;
        retake[current_fsp][c] = 1'b1;
      end else begin
        strikes[c]++;
        if (strikes[c] >= strikes_max && !disarmed[c]) begin
          disarmed[c] = 1'b1;
          err_retrain = 1'b1;
        end
      end
    end
  endfunction

  // a clean firmware program 5 clears the due bits of its channels and marks their references,
  // and leaves their strikes
  function void program_clean(logic [3:0] channels);
    for (int c = 0; c < num_channels; c++)
      if (channels[c]) begin
        retake[current_fsp][c] = 1'b1;
        due[c] = 1'b0;
        late_flagged[c] = 1'b0;
      end
  endfunction

  // a request unserved for RETRAIN_AGE.MAX cycles from its first due bit is late, once
  function void age_check(longint now);
    for (int c = 0; c < num_channels; c++)
      if (due[c] && !late_flagged[c] && now - due_since[c] >= age_max) begin
        late_flagged[c] = 1'b1;
        err_retrain_late = 1'b1;
      end
  endfunction

  function logic [3:0] due_mask();
    logic [3:0] mask;
    mask = '0;
    for (int c = 0; c < num_channels; c++) mask[c] = due[c];
    return mask;
  endfunction

  function logic [15:0] lanes_of(logic [3:0] channels);
    logic [15:0] lanes;
    lanes = '0;
    for (int c = 0; c < num_channels; c++)
      if (channels[c]) for (int y = 0; y < 2 * num_ranks; y++) lanes[c*2*num_ranks+y] = 1'b1;
    return lanes;
  endfunction

  function string summary();
    return $sformatf("%0d filter events, due 0x%0h, disarmed %0d%0d%0d%0d, nofit %0d, worst CA latency %0d", events,
                     due_mask(), disarmed[3], disarmed[2], disarmed[1], disarmed[0], nofit, worst_latency);
  endfunction

endclass

`endif
