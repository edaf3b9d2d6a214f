`ifndef FMP_REF_RDC_SV
`define FMP_REF_RDC_SV

// read-center vote of the interface specification, fed with the samples the PHY model returned
class fmp_ref_rdc;

  typedef struct {
    longint cycle;
    int lane;
    int steps[9];
  } delta_t;

  int num_channels;
  int num_ranks;
  int num_lanes;

  // active settings
  int threshold = 8;
  int quiet = 4;
  int int_min = 10;
  int int_max = 17;
  int high_mark = 24;
  int captures_per_rank = 2;
  int channels_enabled = 4;

  // cycles a step may take from its measurement's end until a beat must carry
  // it: 64 to enter the update queue and land, plus 56 for a batch stream,
  // which holds the queue while it reads the pending copy
  int land_limit = 120;

  // per bit state
  int vote[16][9];
  int pending_step[16][9];
  longint step_cycle[16][9];
  int phy_code[16][9];
  int written_code[16][9];
  bit phy_known[16];
  bit armed;

  // interval
  int exponent;
  int quiet_count;
  int free_sum;
  int last_free;
  int last_bits;
  int held_measurements;

  // staged measurement
  int staged[16][9];
  int staged_reads;
  bit staged_fault;

  // predictions and results
  delta_t deltas[$];
  int measurements;
  int clean_measurements;
  int discarded;
  int steps_total;
  int applied_total;
  int locked_skips;
  int last_sum;
  int set_point_changes;
  int errors;
  string first_error;

  function new(int channels, int ranks);
    num_channels = channels;
    num_ranks = ranks;
    num_lanes = channels * ranks * 2;
    channels_enabled = channels;
    reset();
  endfunction

  function void reset();
    for (int l = 0; l < 16; l++) begin
      phy_known[l] = 1'b0;
      for (int k = 0; k < 9; k++) begin
        vote[l][k] = 0;
        pending_step[l][k] = 0;
        step_cycle[l][k] = 0;
        phy_code[l][k] = 0;
        written_code[l][k] = -1;
        staged[l][k] = 0;
      end
    end
    armed = 1'b0;
    exponent = int_min;
    quiet_count = 0;
    staged_reads = 0;
    staged_fault = 1'b0;
    deltas.delete();
  endfunction

  // tracking enabled: the interval restarts at its minimum
  function void arm();
    armed = 1'b1;
    exponent = int_min;
    quiet_count = 0;
  endfunction

  function void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    $display("rdc reference: %s", message);
  endfunction

  function int lane_of(int channel, int rank, int byte_index);
    return (channel * num_ranks + rank) * 2 + byte_index;
  endfunction

  // the current set point changed: votes are cleared and an open measurement is discarded. The
  // stream of the new set point's words is the beat that ends every hold, and it sets the codes.
  function void set_point_changed();
    for (int l = 0; l < 16; l++) begin
      phy_known[l] = 1'b0;
      for (int k = 0; k < 9; k++) begin
        vote[l][k] = 0;
        pending_step[l][k] = 0;
      end
    end
    if (staged_reads > 0 || staged_fault) begin
      measurements++;
      discarded++;
    end
    clear_staged();
    set_point_changes++;
  endfunction

  // CTRL.BOOT_FSP written in initialization. A change of the current set point clears the votes and
  // discards an open measurement, also when the tracker's clock is stopped and a second write brings the
  // old set point back. No words are streamed, so holds and known codes stay.
  function void boot_fsp_written(int old_fsp, int new_fsp);
    if (old_fsp == new_fsp) return;
    for (int l = 0; l < 16; l++)
      for (int k = 0; k < 9; k++) vote[l][k] = 0;
    if (staged_reads > 0 || staged_fault) begin
      measurements++;
      discarded++;
    end
    clear_staged();
    set_point_changes++;
  endfunction

  // An APB write of one RD code cancels the bit's step not yet landed, or replaces it, so the bit's hold
  // ends and its next beat carries the written value.
  function void code_written(int lane, int k, int value);
    pending_step[lane][k] = 0;
    written_code[lane][k] = value;
  endfunction

  // a delta dropped as stale ends the hold of its bits; their votes restart from zero
  function void dropped(int lane, int steps[9]);
    for (int k = 0; k < 9; k++)
      if (steps[k] != 0) pending_step[lane][k] = 0;
  endfunction

  // one logged pattern read of a measurement
  function void add_read(int channel, int rank, int fault, logic [71:0] data, logic [71:0] center,
                         logic [71:0] early, logic [71:0] late);
    int lane;
    int index;
    bit early_wrong;
    bit late_wrong;
    if (fault != 0) begin
      staged_fault = 1'b1;
      return;
    end
    staged_reads++;
    for (int y = 0; y < 2; y++) begin
      lane = lane_of(channel, rank, y);
      for (int k = 0; k < 9; k++)
      for (int b = 0; b < 4; b++) begin
        index = 18 * b + 9 * y + k;
        early_wrong = early[index] != data[index];
        late_wrong  = late[index] != data[index];
        if (early_wrong && !late_wrong) staged[lane][k] += 1;
        if (late_wrong && !early_wrong) staged[lane][k] -= 1;
        if (pending_step[lane][k] == 0 && early_wrong != late_wrong) free_sum += early_wrong ? 1 : -1;
      end
    end
  endfunction

  // the window holding the measurement closed; commit it if it is complete and clean
  function void measurement_end(longint cycle, bit force_discard);
    int expected;
    delta_t delta;
    bit any;
    if (staged_reads == 0 && !staged_fault) return;
    measurements++;
    expected = channels_enabled * num_ranks * captures_per_rank;
    if (force_discard || staged_fault || staged_reads != expected || !armed) begin
      discarded++;
      clear_staged();
      return;
    end
    clean_measurements++;

    // bits free as the last sequence ends, before this measurement's own steps
    last_bits = 0;
    last_free = 0;
    for (int l = 0; l < channels_enabled * num_ranks * 2; l++)
    for (int k = 0; k < 9; k++) begin
      last_bits++;
      if (pending_step[l][k] == 0) last_free++;
    end

    for (int l = 0; l < num_lanes; l++) begin
      any = 1'b0;
      delta.cycle = cycle;
      delta.lane = l;
      for (int k = 0; k < 9; k++) begin
        delta.steps[k] = 0;
        if (pending_step[l][k] != 0) begin
          locked_skips++;
          continue;
        end
        vote[l][k] += staged[l][k];
        if (vote[l][k] > 127) vote[l][k] = 127;
        if (vote[l][k] < -128) vote[l][k] = -128;
        if (vote[l][k] >= threshold || -vote[l][k] >= threshold) begin
          delta.steps[k] = vote[l][k] > 0 ? 1 : -1;
          pending_step[l][k] = delta.steps[k];
          step_cycle[l][k] = cycle;
          vote[l][k] = 0;
          steps_total++;
          any = 1'b1;
        end
      end
      if (any) deltas.push_back(delta);
    end

    // fewer than half the bits free: a common step, not quiet
    last_sum = free_sum;
    if (2 * last_free < last_bits) begin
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
    clear_staged();
  endfunction

  function void clear_staged();
    for (int l = 0; l < 16; l++) for (int k = 0; k < 9; k++) staged[l][k] = 0;
    staged_reads = 0;
    staged_fault = 1'b0;
    free_sum = 0;
  endfunction

  // an RD group beat at the PHY: a pending step must arrive whole, nothing else may move
  function void rd_beat(longint cycle, int lane, logic [71:0] data);
    int code;
    int expect_code;
    if (lane >= num_lanes) return;
    if (!armed || !phy_known[lane]) begin
      for (int k = 0; k < 9; k++) phy_code[lane][k] = int'(data[8*k+:8]);
      phy_known[lane] = 1'b1;
      return;
    end
    for (int k = 0; k < 9; k++) begin
      code = int'(data[8*k+:8]);
      if (written_code[lane][k] >= 0 && code == written_code[lane][k]) begin
        phy_code[lane][k] = code;
        written_code[lane][k] = -1;
        continue;
      end
      if (pending_step[lane][k] != 0) begin
        // a step taken after a code write moves the written value, which may reach the PHY in the same beat
        expect_code = written_code[lane][k] >= 0 ? written_code[lane][k] : phy_code[lane][k];
        expect_code += pending_step[lane][k];
        if (expect_code > 255) expect_code = 255;
        if (expect_code < 0) expect_code = 0;
        if (code == expect_code) begin
          phy_code[lane][k] = code;
          written_code[lane][k] = -1;
          pending_step[lane][k] = 0;
          vote[lane][k] = 0;
          applied_total++;
        end else if (code == phy_code[lane][k]) begin
          if (cycle - step_cycle[lane][k] > land_limit)
            fail($sformatf(
                 "cycle %0d lane %0d bit %0d: step %0d predicted at cycle %0d not in the beat",
                 cycle,
                 lane,
                 k,
                 pending_step[lane][k],
                 step_cycle[lane][k]
                 ));
        end else begin
          fail($sformatf(
               "cycle %0d lane %0d bit %0d: code %0d, expected %0d or %0d",
               cycle,
               lane,
               k,
               code,
               phy_code[lane][k],
               expect_code
               ));
          phy_code[lane][k] = code;
          pending_step[lane][k] = 0;
        end
      end else if (code != phy_code[lane][k]) begin
        fail($sformatf(
             "cycle %0d lane %0d bit %0d: code moved %0d to %0d with no predicted step",
             cycle,
             lane,
             k,
             phy_code[lane][k],
             code
             ));
        phy_code[lane][k] = code;
      end
    end
  endfunction

  function string lane_state(int lane);
    string text;
    text = "";
    for (int k = 0; k < 9; k++)
      text = {text, $sformatf(" %0d%s/%0d", vote[lane][k], pending_step[lane][k] != 0 ? "p" : "", staged[lane][k])};
    return text;
  endfunction

  function int pending_count();
    int count = 0;
    for (int l = 0; l < num_lanes; l++)
    for (int k = 0; k < 9; k++) if (pending_step[l][k] != 0) count++;
    return count;
  endfunction

endclass

`endif
