`ifndef FMP_REF_VREF_SV
`define FMP_REF_VREF_SV

// read VREF tracker of the interface specification, fed with the vertical returns seen at the ports
class fmp_ref_vref;

  // ways a hold ends
  localparam int EXIT_SERVED = 0;
  localparam int EXIT_CLAMP = 1;
  localparam int EXIT_STALE = 2;
  localparam int EXIT_TRAIN_DROP = 3;
  localparam int EXIT_TRAIN_WRITE = 4;
  localparam int EXIT_APB_WRITE = 5;
  localparam int EXIT_FSP = 6;
  localparam int EXIT_REENABLE = 7;
  localparam int EXIT_KINDS = 8;

  typedef struct {
    longint cycle;
    int lane;
    int fsp;
    int direction;
  } step_t;

  typedef struct {
    longint cycle;
    int lane;
    int kind;
  } exit_event_t;

  int num_channels;
  int num_ranks;
  int num_lanes;

  // active settings
  int threshold = 32;
  int quiet = 4;
  int int_min = 10;
  int int_max = 17;
  int high_mark = 96;
  int captures_per_rank = 2;
  logic [3:0] channels_enabled = 4'hf;
  bit enabled;

  // per lane
  int accumulator[16];
  int staged[16];
  bit hold[16];
  bit clamped[16];
  int step_from[16];
  int step_to[16];
  int step_fsp[16];
  bit read_before_landing[16];
  bit sat_lane[16];
  int last_exit[16];

  // interval
  int exponent;
  int quiet_count;
  int free_sum;
  int last_sum;
  int last_free;
  int last_lanes;
  int held_measurements;

  // the open measurement
  bit open;
  int open_fsp;
  int reads;
  int vertical_reads;
  bit fault;

  // predictions, events and counts
  step_t steps[$];
  exit_event_t exit_events[$];
  int exits[8];
  bit saturation;
  int measurements;
  int clean_measurements;
  int discarded;
  int steps_total;
  int clamps;
  int drops;
  int served_total;
  int early_stream_reads;
  int errors;
  string first_error;

  function new(int channels, int ranks);
    num_channels = channels;
    num_ranks = ranks;
    num_lanes = channels * ranks * 2;
    channels_enabled = 4'((1 << channels) - 1);
    for (int kind = 0; kind < EXIT_KINDS; kind++) exits[kind] = 0;
    reset();
  endfunction

  // reset of the block: every lane free, votes and interval cleared, tracking off
  function void reset();
    for (int l = 0; l < 16; l++) begin
      accumulator[l] = 0;
      staged[l] = 0;
      hold[l] = 1'b0;
      clamped[l] = 1'b0;
      read_before_landing[l] = 1'b0;
      sat_lane[l] = 1'b0;
      last_exit[l] = -1;
    end
    enabled = 1'b0;
    saturation = 1'b0;
    exponent = 0;
    quiet_count = 0;
    steps.delete();
    exit_events.delete();
    clear_open();
  endfunction

  function void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    $display("vref reference: %s", message);
  endfunction

  function int lane_of(int channel, int rank, int byte_index);
    return (channel * num_ranks + rank) * 2 + byte_index;
  endfunction

  function bit lane_enabled(int lane);
    return lane < num_lanes && channels_enabled[lane / (2 * num_ranks)];
  endfunction

  function logic [15:0] hold_mask();
    logic [15:0] mask = '0;
    for (int l = 0; l < num_lanes; l++) mask[l] = hold[l];
    return mask;
  endfunction

  function void end_hold(int lane, int kind, longint cycle);
    exit_event_t entry;
    if (!hold[lane]) return;
    hold[lane] = 1'b0;
    clamped[lane] = 1'b0;
    last_exit[lane] = kind;
    exits[kind]++;
    entry.cycle = cycle;
    entry.lane = lane;
    entry.kind = kind;
    exit_events.push_back(entry);
  endfunction

  function void clear_open();
    for (int l = 0; l < 16; l++) staged[l] = 0;
    open = 1'b0;
    reads = 0;
    vertical_reads = 0;
    fault = 1'b0;
    free_sum = 0;
  endfunction

  function void discard_open();
    if (!open) return;
    measurements++;
    discarded++;
    clear_open();
  endfunction

  // CTRL.VREF_EN: a rise restarts the interval and ends every hold; while low nothing is kept
  function void set_enable(bit value, longint cycle);
    if (value && !enabled) begin
      exponent = int_min;
      quiet_count = 0;
      for (int l = 0; l < 16; l++) end_hold(l, EXIT_REENABLE, cycle);
    end
    enabled = value;
    if (value) return;
    for (int l = 0; l < 16; l++) accumulator[l] = 0;
    if (open) fault = 1'b1;
  endfunction

  // a change of the current set point ends every hold, clears every accumulator and discards the
  // measurement open at the change
  function void set_point_changed(longint cycle);
    for (int l = 0; l < 16; l++) begin
      end_hold(l, EXIT_FSP, cycle);
      accumulator[l] = 0;
    end
    discard_open();
  endfunction

  // code 5 of a lane written in the current set point, by training or over APB
  function void code_set(int lane, bit by_training, longint cycle);
    end_hold(lane, by_training ? EXIT_TRAIN_WRITE : EXIT_APB_WRITE, cycle);
    accumulator[lane] = 0;
  endfunction

  // the first vertical command of a measurement
  function void measurement_start(int fsp);
    if (open) return;
    clear_open();
    open = 1'b1;
    open_fsp = fsp;
  endfunction

  // a return accepted for a capture: only a vertical one votes, and never for a lane on hold
  function void add_return(int channel, int rank, bit vertical, logic [71:0] expected, logic [71:0] early,
                           logic [71:0] late);
    int lane;
    int index;
    int vote;
    bit low_wrong;
    bit high_wrong;
    if (!open) return;
    reads++;
    if (!vertical) return;
    vertical_reads++;
    for (int y = 0; y < 2; y++) begin
      lane = lane_of(channel, rank, y);
      if (hold[lane]) continue;
      for (int b = 0; b < 4; b++)
      for (int k = 0; k < 9; k++) begin
        index = 18 * b + 9 * y + k;
        low_wrong = early[index] !== expected[index];
        high_wrong = late[index] !== expected[index];
        vote = 0;
        if (low_wrong && !high_wrong) vote = 1;
        if (high_wrong && !low_wrong) vote = -1;
        staged[lane] += vote;
        if (staged[lane] > 2047) staged[lane] = 2047;
        if (staged[lane] < -2048) staged[lane] = -2048;
      end
    end
  endfunction

  // a failed tag, a stray return or an overrun during the measurement
  function void add_fault();
    if (open) fault = 1'b1;
  endfunction

  function int expected_reads();
    int count = 0;
    for (int c = 0; c < num_channels; c++) if (channels_enabled[c]) count++;
    return count * num_ranks * captures_per_rank;
  endfunction

  // the last sequence of the measurement ended; votes count only when every sequence ended cleanly
  function void measurement_end(longint cycle, bit discard);
    step_t step;
    if (!open) return;
    measurements++;
    if (discard || fault || !enabled || vertical_reads != expected_reads() || reads != vertical_reads) begin
      discarded++;
      clear_open();
      return;
    end
    clean_measurements++;

    // lanes free as the last sequence ends, before the steps of this measurement
    last_lanes = 0;
    last_free = 0;
    for (int l = 0; l < num_lanes; l++) begin
      if (!lane_enabled(l)) continue;
      last_lanes++;
      if (!hold[l]) last_free++;
    end

    for (int l = 0; l < num_lanes; l++) begin
      accumulator[l] += staged[l];
      if (accumulator[l] > 127) accumulator[l] = 127;
      if (accumulator[l] < -128) accumulator[l] = -128;
      if (accumulator[l] < threshold && -accumulator[l] < threshold) continue;
      step.cycle = cycle;
      step.lane = l;
      step.fsp = open_fsp;
      step.direction = accumulator[l] > 0 ? 1 : -1;
      accumulator[l] = 0;
      steps.push_back(step);
      steps_total++;
      hold[l] = 1'b1;
      clamped[l] = 1'b0;
      read_before_landing[l] = 1'b0;
      step_fsp[l] = open_fsp;
    end

    // fewer than half the lanes free: a common step, not quiet
    free_sum = 0;
    for (int l = 0; l < num_lanes; l++) free_sum += staged[l];
    last_sum = free_sum;
    if (2 * last_free < last_lanes) begin
      held_measurements++;
    end else if (free_sum > high_mark || -free_sum > high_mark) begin
      if (exponent > int_min) exponent--;
      quiet_count = 0;
    end else begin
      quiet_count++;
      if (quiet_count >= quiet) begin
        if (exponent < int_max) exponent++;
        quiet_count = 0;
      end
    end
    clear_open();
  endfunction

  // What became of a step in the code file: dropped by the training guard, clamped at the end of the
  // range, or landed on code 5 as it stood. A clamp and a drop end the hold at their response.
  function void step_outcome(step_t step, int code_before, bit guarded, longint cycle);
    int target;
    if (guarded) begin
      drops++;
      end_hold(step.lane, EXIT_TRAIN_DROP, cycle);
      return;
    end
    target = code_before + step.direction;
    step_from[step.lane] = code_before;
    step_to[step.lane] = target;
    if (target < 0 || target > 255) begin
      clamps++;
      sat_lane[step.lane] = 1'b1;
      saturation = 1'b1;
      end_hold(step.lane, EXIT_CLAMP, cycle);
    end
  endfunction

  // The monitor ended the measurement at its last return, and a set-point change came before the
  // tracker ended it, so it was discarded and its step never sent.
  function void measurement_withdrawn(int lane);
    steps_total--;
    clean_measurements--;
    discarded++;
  endfunction

  // a step that the ports showed was never taken: its measurement was discarded in the tracker
  function void step_forgotten(int lane);
    steps_total--;
    hold[lane] = 1'b0;
  endfunction

  // a step dropped by the training guard
  function void step_dropped(int lane, longint cycle);
    drops++;
    end_hold(lane, EXIT_TRAIN_DROP, cycle);
  endfunction

  // a step dropped as stale in the code file
  function void step_stale(int lane, longint cycle);
    exit_event_t entry;
    drops++;
    if (hold[lane]) begin
      end_hold(lane, EXIT_STALE, cycle);
      return;
    end

    // the set-point change that made the step stale has ended the hold already; the drop still counts
    exits[EXIT_STALE]++;
    entry.cycle = cycle;
    entry.lane = lane;
    entry.kind = EXIT_STALE;
    exit_events.push_back(entry);
  endfunction

  // A BYTE beat of the lane: the stepped code ends the hold, the old code shows a stream that read the
  // lane before the step landed, and any other code is a move the reference did not predict.
  function void byte_beat(int lane, int code, longint cycle);
    if (lane >= num_lanes || !hold[lane]) return;
    if (code == step_to[lane]) begin
      served_total++;
      end_hold(lane, EXIT_SERVED, cycle);
    end else if (code == step_from[lane]) begin
      if (!read_before_landing[lane]) early_stream_reads++;
      read_before_landing[lane] = 1'b1;
    end else begin
      fail($sformatf("cycle %0d lane %0d: read VREF %0d on the code bus, expected %0d or %0d", cycle, lane, code,
                     step_from[lane], step_to[lane]));
    end
  endfunction

  function string lane_state(int lane);
    return $sformatf("lane %0d accumulator %0d staged %0d hold %0d from %0d to %0d", lane, accumulator[lane],
                     staged[lane], hold[lane], step_from[lane], step_to[lane]);
  endfunction

endclass

`endif
