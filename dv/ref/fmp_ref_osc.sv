`ifndef FMP_REF_OSC_SV
`define FMP_REF_OSC_SV

`include "fmp_ref_filter.sv"

// oscillator tracker of the interface specification at the level of runs and measurements, fed with the
// starts and counts the DRAM model saw and the window, low-power and frequency events at the ports
class fmp_ref_osc;

  typedef struct {
    longint cycle;
    int fsp;
    int channel;
    int rank;
    int lane;
    int step;
  } delta_t;

  typedef struct {
    longint cycle;
    int channel;
    int rank;
    int count;
    bit tainted;
    bit fresh;
  } count_t;

  int num_channels;
  int num_ranks;
  int num_fsp;
  fmp_ref_filter filter;

  // active OSC_RUN
  int run_cycles = 512;

  // runs per channel and rank
  bit started[4][2];
  longint start_cycle[4][2];
  bit tainted[4][2];
  bit fresh_needed[4][2];
  bit armed;

  // the open window and its counts
  bit window_open;
  longint window_start;
  int window_fsp;
  int window_bank;
  count_t staged[$];
  bit staged_fault;

  // predictions; the exponent is the one of the current set point's bank
  delta_t deltas[$];
  int current_fsp;
  int exponent;
  int last_largest;
  bit last_updated;

  // statistics
  int measurements;
  int clean_measurements;
  int failed_measurements;
  int counts_used;
  int loads;
  int runs_discarded;
  int tainted_reads;
  int zero_counts;
  int steps_total;
  int clamps;
  int drops;
  int marks_set;
  int marks_released;
  int held[16];
  longint last_clamp_cycle;
  int interrupts;
  int runs_interrupted;
  int carried_runs;
  int bank_commits;
  int bank_discards;
  int used[4][2];
  int load_count[4][2];
  int delta_count[4][2];
  int step_sum[4][2];
  int errors;
  string first_error;

  // filter events in taps, (F + 128) >> 8, for the command/address drift reference
  typedef struct {
    longint cycle;
    int fsp;
    int channel;
    int rank;
    int taps;
    bit load;
  } filter_event_t;

  filter_event_t filter_events[$];
  bit filter_log = 1'b0;

  function new(int channels, int ranks, int fsps = 4);
    num_channels = channels;
    num_ranks = ranks;
    num_fsp = fsps;
    filter = new();
    current_fsp = 0;
    reset();
  endfunction

  function void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    $display("osc reference: %s", message);
  endfunction

  function int lane_of(int channel, int rank, int byte_index);
    return (channel * num_ranks + rank) * 2 + byte_index;
  endfunction

  function void abandon_runs();
    for (int c = 0; c < 4; c++)
      for (int r = 0; r < 2; r++) begin
        started[c][r] = 1'b0;
        tainted[c][r] = 1'b0;
        fresh_needed[c][r] = 1'b0;
      end
  endfunction

  // reset of the block
  function void reset();
    abandon_runs();
    filter.invalidate_all();
    armed = 1'b0;
    window_open = 1'b0;
    staged.delete();
    staged_fault = 1'b0;
    deltas.delete();
    filter.clear_marks();
    filter.restart_interval();
    exponent = filter.int_min;
  endfunction

  // CTRL.OSC_EN set: every filter reloads and the interval of both banks restarts at its minimum
  function void arm();
    armed = 1'b1;
    abandon_runs();
    filter.invalidate_all();
    filter.restart_interval();
    exponent = filter.int_min;
  endfunction

  function void disarm();
    armed = 1'b0;
    abandon_runs();
  endfunction

  // an accepted BYTE word write of a lane of this channel and rank
  function void invalidate(int channel, int rank);
    filter.invalidate(channel, rank);
  endfunction

  // low-power acknowledge or dfi_init_start: every run in flight is discarded
  function void interrupt();
    interrupts++;
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++)
        if (started[c][r]) begin
          if (!tainted[c][r]) runs_interrupted++;
          tainted[c][r] = 1'b1;
          fresh_needed[c][r] = 1'b1;
        end
  endfunction

  function int mark_of(int lane);
    return filter.mark[lane / (2 * num_ranks)][(lane / 2) % num_ranks][lane % 2];
  endfunction

  // a step that landed in the current set point, whole or clamped, sets or releases the lane's limit mark
  function void landed(int lane, int step, int applied_step);
    int previous;
    previous = mark_of(lane);
    filter.landed(lane / (2 * num_ranks), (lane / 2) % num_ranks, lane % 2, step, applied_step);
    if (mark_of(lane) != 0 && mark_of(lane) != previous) marks_set++;
    if (mark_of(lane) == 0 && previous != 0) marks_released++;
  endfunction

  // the update path clamped a predicted step at 0 or 255 and applied only part of it
  function void clamped(longint cycle, int fsp, int lane, int step, int applied_step);
    clamps++;
    last_clamp_cycle = cycle;
    filter.applied(fsp, lane / (2 * num_ranks), (lane / 2) % num_ranks, lane % 2, step, applied_step);
    landed(lane, step, applied_step);
  endfunction

  function void applied_whole(int lane, int step);
    landed(lane, step, step);
  endfunction

  // every mark belongs to the set point that was current
  function void set_point_changed();
    filter.clear_marks();
  endfunction

  // the exponent in use follows the bank of the current set point
  function void set_current_fsp(int fsp);
    current_fsp = fsp;
    exponent = filter.exponent_of(filter.bank_of(fsp));
  endfunction

  // A commit of the flags and the two scales. Every present set point whose flag changed, or whose bank
  // (by the new flags) got a new scale, reloads on every channel and rank, and any such set point
  // discards the open runs. Returns the mask of those set points.
  // A commit never falls inside a window, so a window seen open here opened after the commit, with
  // the new bank and with runs of its own.
  function int commit_banks(logic [3:0] flags, int scale_nominal, int scale_low);
    int concerned;
    concerned = 0;
    for (int f = 0; f < num_fsp; f++)
      if (flags[f] != filter.lv[f] || (flags[f] ? scale_low != filter.scale_lv : scale_nominal != filter.scale))
        concerned |= 1 << f;
    for (int f = 0; f < 4; f++) filter.lv[f] = flags[f];
    filter.scale = scale_nominal;
    filter.scale_lv = scale_low;
    if (concerned != 0) begin
      bank_commits++;
      for (int f = 0; f < num_fsp; f++) if (concerned[f]) filter.invalidate_fsp(f);
      for (int c = 0; c < num_channels; c++)
        for (int r = 0; r < num_ranks; r++)
          if (started[c][r] && !(window_open && start_cycle[c][r] >= window_start)) begin
            if (!tainted[c][r]) bank_discards++;
            tainted[c][r] = 1'b1;
            fresh_needed[c][r] = 1'b1;
          end
    end
    if (window_open) window_bank = filter.bank_of(window_fsp);
    exponent = filter.exponent_of(filter.bank_of(current_fsp));
    return concerned;
  endfunction

  function void dropped(int fsp, int lane, int step);
    drops++;
    filter.applied(fsp, lane / (2 * num_ranks), (lane / 2) % num_ranks, lane % 2, step, 0);
  endfunction

  // no run stays open after a failed measurement or one with a zero count
  function void close_runs();
    for (int c = 0; c < num_channels; c++)
      for (int r = 0; r < num_ranks; r++)
        if (started[c][r] && start_cycle[c][r] >= window_start) begin
          tainted[c][r] = 1'b1;
          fresh_needed[c][r] = 1'b1;
        end
  endfunction

  function void window_opened(longint cycle, int fsp);
    window_open = 1'b1;
    window_start = cycle;
    window_fsp = fsp;
    window_bank = filter.bank_of(fsp);
  endfunction

  function void start(longint cycle, int channel, int rank);
    started[channel][rank] = 1'b1;
    start_cycle[channel][rank] = cycle;
    tainted[channel][rank] = 1'b0;
  endfunction

  // an OSC_READ as the DRAM decoded it; a faulted return fails the whole measurement
  function void read(longint cycle, int channel, int rank, int count, int fault);
    count_t entry;
    if (fault != 0) staged_fault = 1'b1;
    if (!armed) return;
    if (!window_open) fail($sformatf("cycle %0d: oscillator read of channel %0d rank %0d outside a window", cycle,
                                     channel, rank));
    if (!started[channel][rank]) begin
      fail($sformatf("cycle %0d: oscillator read of channel %0d rank %0d with no run started since tracking was enabled",
                     cycle, channel, rank));
      return;
    end
    if (cycle - start_cycle[channel][rank] < longint'(run_cycles))
      fail($sformatf("cycle %0d: oscillator read of channel %0d rank %0d %0d cycles after its start, OSC_RUN %0d",
                     cycle, channel, rank, cycle - start_cycle[channel][rank], run_cycles));
    entry.cycle = cycle;
    entry.channel = channel;
    entry.rank = rank;
    entry.count = count;
    entry.tainted = tainted[channel][rank];
    entry.fresh = start_cycle[channel][rank] >= window_start;
    staged.push_back(entry);
    started[channel][rank] = 1'b0;
  endfunction

  // the window closed: the staged counts form one measurement
  function void window_closed(longint cycle);
    count_t entry;
    delta_t delta;
    int step;
    int change;
    bit sent;
    bit zero_seen;
    window_open = 1'b0;
    zero_seen = 1'b0;
    last_updated = 1'b0;
    last_largest = 0;
    if (staged.size() == 0 && !staged_fault) return;
    measurements++;
    if (staged_fault || !armed) begin
      failed_measurements++;
      runs_discarded += staged.size();
      foreach (staged[i]) fresh_needed[staged[i].channel][staged[i].rank] = 1'b1;
      close_runs();
      staged.delete();
      staged_fault = 1'b0;
      return;
    end
    clean_measurements++;

    foreach (staged[i]) begin
      entry = staged[i];
      if (entry.tainted) begin
        tainted_reads++;
        runs_discarded++;
        continue;
      end
      if (fresh_needed[entry.channel][entry.rank] && !entry.fresh)
        fail($sformatf("cycle %0d: after a discarded run, channel %0d rank %0d read back a run started before its window",
                       entry.cycle, entry.channel, entry.rank));
      fresh_needed[entry.channel][entry.rank] = 1'b0;
      if (entry.count == 0) begin
        zero_counts++;
        runs_discarded++;
        zero_seen = 1'b1;
        continue;
      end

      sent = filter.update(window_fsp, window_bank, entry.channel, entry.rank, entry.count, step);
      if (filter_log) begin
        filter_event_t event_entry;
        event_entry.cycle = cycle;
        event_entry.fsp = window_fsp;
        event_entry.channel = entry.channel;
        event_entry.rank = entry.rank;
        event_entry.taps = (filter.state[window_fsp][entry.channel][entry.rank] + 128) >>> 8;
        event_entry.load = filter.last_loaded;
        filter_events.push_back(event_entry);
      end
      counts_used++;
      if (!entry.fresh) carried_runs++;
      used[entry.channel][entry.rank]++;
      if (filter.last_loaded) begin
        loads++;
        load_count[entry.channel][entry.rank]++;
      end else begin
        change = filter.last_change < 0 ? -filter.last_change : filter.last_change;
        if (!last_updated || change > last_largest) last_largest = change;
        last_updated = 1'b1;
      end
      for (int y = 0; y < 2; y++)
        if (filter.last_held[y]) held[lane_of(entry.channel, entry.rank, y)]++;
      if (sent) begin
        steps_total++;
        delta_count[entry.channel][entry.rank]++;
        step_sum[entry.channel][entry.rank] += filter.last_sent[0] ? filter.last_step[0] : filter.last_step[1];
        for (int y = 0; y < 2; y++) begin
          if (!filter.last_sent[y]) continue;
          delta.cycle = cycle;
          delta.fsp = window_fsp;
          delta.channel = entry.channel;
          delta.rank = entry.rank;
          delta.lane = lane_of(entry.channel, entry.rank, y);
          delta.step = filter.last_step[y];
          deltas.push_back(delta);
        end
      end
    end
    if (last_updated) filter.interval(window_bank, last_largest);
    exponent = filter.exponent_of(filter.bank_of(current_fsp));
    if (zero_seen) close_runs();
    staged.delete();
  endfunction

  function string summary();
    int held_total;
    string banks;
    held_total = 0;
    foreach (held[l]) held_total += held[l];
    banks = "";
    if (bank_commits > 0 || filter.any_low_voltage())
      banks = $sformatf(", nominal exponent %0d, low-voltage %0d, %0d reloading commits", filter.exponent,
                        filter.exponent_lv, bank_commits);
    return {$sformatf("%0d measurements (%0d clean, %0d failed), %0d counts used, %0d loads, %0d runs interrupted, %0d read back and %0d more discarded (%0d zero), %0d steps, %0d clamps, %0d marks set, %0d released, %0d steps held, exponent %0d",
                      measurements, clean_measurements, failed_measurements, counts_used, loads, runs_interrupted,
                      tainted_reads, runs_discarded - tainted_reads, zero_counts, steps_total, clamps, marks_set,
                      marks_released, held_total, exponent), banks};
  endfunction

endclass

`ifdef FMP_REF_OSC_RUN

// runs an event file through the model; lines: "set scale coef hysteresis rate_mark min max run",
// "bank scale_lv coef_lv hysteresis_lv rate_mark_lv flags", "arm", "open fsp cycle", "close cycle",
// "start ch rank cycle", "read ch rank cycle count fault", "interrupt", "invalidate ch rank", "fsp fsp",
// "commit flags scale scale_lv"
module fmp_ref_osc_run;

  initial begin
    fmp_ref_osc model;
    string events;
    string dump;
    string line;
    string kind;
    int in_file;
    int out_file;
    int a[7];
    longint at;
    int fields;
    fmp_ref_osc::delta_t delta;
    if (!$value$plusargs("EVENTS=%s", events) || !$value$plusargs("DUMP=%s", dump)) begin
      $error("missing +EVENTS or +DUMP");
      $finish;
    end
    in_file  = $fopen(events, "r");
    out_file = $fopen(dump, "w");
    if (in_file == 0 || out_file == 0) begin
      $error("cannot open %s or %s", events, dump);
      $finish;
    end
    model = new(4, 2);
    while ($fgets(line, in_file)) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%s %d %d %d %d %d %d %d", kind, a[0], a[1], a[2], a[3], a[4], a[5], a[6]);
      case (kind)
        "set": begin
          model.filter.scale = a[0];
          model.filter.coef = a[1];
          model.filter.hysteresis = a[2];
          model.filter.rate_mark = a[3];
          model.filter.int_min = a[4];
          model.filter.int_max = a[5];
          model.run_cycles = a[6];
        end
        "bank": begin
          model.filter.scale_lv = a[0];
          model.filter.coef_lv = a[1];
          model.filter.hysteresis_lv = a[2];
          model.filter.rate_mark_lv = a[3];
          for (int f = 0; f < 4; f++) model.filter.lv[f] = a[4][f];
          model.set_current_fsp(model.current_fsp);
        end
        "fsp": model.set_current_fsp(a[0]);
        "commit": $fdisplay(out_file, "commit %0d", model.commit_banks(a[0][3:0], a[1], a[2]));
        "arm": model.arm();
        "open": model.window_opened(longint'(a[1]), a[0]);
        "close": begin
          model.window_closed(longint'(a[0]));
          while (model.deltas.size() > 0) begin
            delta = model.deltas.pop_front();
            $fdisplay(out_file, "delta %0d %0d %0d", delta.fsp, delta.lane, delta.step);
          end
          $fdisplay(out_file, "close %0d %0d %0d %0d %0d", model.measurements, model.counts_used, model.exponent,
                    model.filter.exponent, model.filter.exponent_lv);
        end
        "start": model.start(longint'(a[2]), a[0], a[1]);
        "read": begin
          at = longint'(a[2]);
          model.read(at, a[0], a[1], a[3], a[4]);
        end
        "interrupt": model.interrupt();
        "invalidate": model.invalidate(a[0], a[1]);
        default: $fdisplay(out_file, "unparsed %s", line);
      endcase
    end
    $fdisplay(out_file, "errors %0d", model.errors);
    $fclose(in_file);
    $fclose(out_file);
    $display("oscillator model: done");
    $finish;
  end

endmodule

`endif

`endif
