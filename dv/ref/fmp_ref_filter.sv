`ifndef FMP_REF_FILTER_SV
`define FMP_REF_FILTER_SV

// oscillator tracker arithmetic of the interface specification, one filter per set point, channel and rank and
// one reference per lane of it; a set point flagged low-voltage computes with the second bank
class fmp_ref_filter;

  // nominal bank
  int scale = 32'h0040_0000;
  int coef = 16'h2000;
  int hysteresis = 2;
  int rate_mark = 64;

  // low-voltage bank and the flags that select it
  int scale_lv = 32'h0040_0000;
  int coef_lv = 16'h2000;
  int hysteresis_lv = 2;
  int rate_mark_lv = 64;
  bit lv[4];

  int int_min = 12;
  int int_max = 18;

  bit loaded[4][4][2];
  int state[4][4][2];
  int reference[4][4][2][2];

  // interval exponent of each bank
  int exponent;
  int exponent_lv;

  // limit mark per lane of the current set point: 1 at 255, -1 at 0, 0 none
  int mark[4][2][2];

  // last step's values, for dumps and checks
  int last_delay;
  int last_change;
  bit last_loaded;
  bit last_sent[2];
  int last_step[2];
  bit last_held[2];

  function new();
    invalidate_all();
    for (int f = 0; f < 4; f++) lv[f] = 1'b0;
    restart_interval();
  endfunction

  // bank 1 is the low-voltage bank
  function int bank_of(int fsp);
    return lv[fsp] ? 1 : 0;
  endfunction

  function bit any_low_voltage();
    return lv[0] || lv[1] || lv[2] || lv[3];
  endfunction

  function int scale_of(int bank);
    return bank != 0 ? scale_lv : scale;
  endfunction

  function int coef_of(int bank);
    return bank != 0 ? coef_lv : coef;
  endfunction

  function int hysteresis_of(int bank);
    return bank != 0 ? hysteresis_lv : hysteresis;
  endfunction

  function int rate_mark_of(int bank);
    return bank != 0 ? rate_mark_lv : rate_mark;
  endfunction

  function int exponent_of(int bank);
    return bank != 0 ? exponent_lv : exponent;
  endfunction

  function void restart_interval();
    exponent = int_min;
    exponent_lv = int_min;
  endfunction

  function void invalidate_all();
    for (int f = 0; f < 4; f++)
    for (int c = 0; c < 4; c++) for (int r = 0; r < 2; r++) loaded[f][c][r] = 1'b0;
  endfunction

  function void clear_marks();
    for (int c = 0; c < 4; c++) for (int r = 0; r < 2; r++) for (int y = 0; y < 2; y++) mark[c][r][y] = 0;
  endfunction

  // a write DQ byte delay code was set: every set point of that channel and rank reloads
  function void invalidate(int channel, int rank);
    for (int f = 0; f < 4; f++) loaded[f][channel][rank] = 1'b0;
  endfunction

  // a commit changed what a count of this set point means: every channel and rank of it reloads
  function void invalidate_fsp(int fsp);
    for (int c = 0; c < 4; c++) for (int r = 0; r < 2; r++) loaded[fsp][c][r] = 1'b0;
  endfunction

  // restoring shift-subtract division, one quotient bit per step; saturates at 16 bits
  function int reciprocal(longint unsigned k, int count);
    longint unsigned remainder;
    longint unsigned quotient;
    remainder = 0;
    quotient  = 0;
    for (int i = 31; i >= 0; i--) begin
      remainder = (remainder << 1) | ((k >> i) & 1);
      quotient  = quotient << 1;
      if (remainder >= longint'(count)) begin
        remainder -= longint'(count);
        quotient |= 1;
      end
    end
    return quotient > 65535 ? 65535 : int'(quotient);
  endfunction

  // one clean count with the bank latched at the measurement's start; returns 1 when a delta is sent to
  // either lane, with lane 0's step
  function bit update(int fsp, int bank, int channel, int rank, int count, output int step);
    int delay;
    longint product;
    int taps;
    int diff;
    int previous;
    step = 0;
    last_change = 0;
    last_loaded = 1'b0;
    for (int y = 0; y < 2; y++) begin
      last_sent[y] = 1'b0;
      last_step[y] = 0;
      last_held[y] = 1'b0;
    end
    if (count <= 0) return 1'b0;
    delay = reciprocal(longint'(unsigned'(scale_of(bank))), count);
    last_delay = delay;
    if (!loaded[fsp][channel][rank]) begin
      state[fsp][channel][rank] = delay;
      for (int y = 0; y < 2; y++) begin
        reference[fsp][channel][rank][y] = (delay + 128) >>> 8;
        mark[channel][rank][y] = 0;
      end
      loaded[fsp][channel][rank] = 1'b1;
      last_loaded = 1'b1;
      return 1'b0;
    end

    previous = state[fsp][channel][rank];
    product = longint'(coef_of(bank)) * longint'(delay - previous);
    state[fsp][channel][rank] = previous + int'(product >>> 16);
    last_change = state[fsp][channel][rank] - previous;

    taps = (state[fsp][channel][rank] + 128) >>> 8;
    for (int y = 0; y < 2; y++) begin
      diff = taps - reference[fsp][channel][rank][y];
      if (diff >= hysteresis_of(bank) || -diff >= hysteresis_of(bank)) begin
        last_step[y] = diff > 7 ? 7 : (diff < -8 ? -8 : diff);
        if (mark[channel][rank][y] * last_step[y] > 0) begin
          last_held[y] = 1'b1;
          last_step[y] = 0;
        end else begin
          last_sent[y] = 1'b1;
          reference[fsp][channel][rank][y] += last_step[y];
        end
      end
    end
    step = last_step[0];
    return last_sent[0] || last_sent[1];
  endfunction

  // the code file answered a step with the step it applied (zero when dropped), which the reference follows
  function void applied(int fsp, int channel, int rank, int byte_index, int step, int applied_step);
    if (loaded[fsp][channel][rank]) reference[fsp][channel][rank][byte_index] += applied_step - step;
  endfunction

  // a response that landed in the current set point; a dropped step never comes here
  function void landed(int channel, int rank, int byte_index, int step, int applied_step);
    int size;
    size = applied_step < 0 ? -applied_step : applied_step;
    if (size < (step < 0 ? -step : step)) mark[channel][rank][byte_index] = step > 0 ? 1 : -1;
    else if (applied_step != 0 && mark[channel][rank][byte_index] * step < 0) mark[channel][rank][byte_index] = 0;
  endfunction

  // once per measurement, on the largest filter change of the filters it updated, in the measurement's bank
  function void interval(int bank, int largest_change);
    int value;
    value = exponent_of(bank);
    if (largest_change < 0) largest_change = -largest_change;
    if (largest_change > rate_mark_of(bank)) begin
      if (value > int_min) value--;
    end else if (4 * largest_change <= rate_mark_of(bank)) begin
      if (value < int_max) value++;
    end
    if (bank != 0) exponent_lv = value;
    else exponent = value;
  endfunction

endclass

`ifdef FMP_REF_FILTER_RUN

// runs vector files through the model, one count per measurement with the default interval limits; each line
// "sequence flags fsp scale coef hysteresis rate_mark scale_lv coef_lv hysteresis_lv rate_mark_lv count"
module fmp_ref_filter_run;

  initial begin
    fmp_ref_filter model;
    string vectors;
    string dump;
    string line;
    int in_file;
    int out_file;
    int sequence_id;
    int current;
    int index;
    int flags;
    int fsp;
    int bank;
    int setting[8];
    int count;
    int step;
    bit sent;
    if (!$value$plusargs("VECTORS=%s", vectors) || !$value$plusargs("DUMP=%s", dump)) begin
      $error("missing +VECTORS or +DUMP");
      $finish;
    end
    in_file  = $fopen(vectors, "r");
    out_file = $fopen(dump, "w");
    if (in_file == 0 || out_file == 0) begin
      $error("cannot open %s or %s", vectors, dump);
      $finish;
    end
    current = -1;
    index   = 0;
    model   = new();
    while ($fgets(
        line, in_file
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %d %d %d %d %d %d %d", sequence_id, flags, fsp, setting[0], setting[1],
                  setting[2], setting[3], setting[4], setting[5], setting[6], setting[7], count) != 12)
        continue;
      if (sequence_id != current) begin
        model   = new();
        current = sequence_id;
        index   = 0;
      end
      model.scale = setting[0];
      model.coef = setting[1];
      model.hysteresis = setting[2];
      model.rate_mark = setting[3];
      model.scale_lv = setting[4];
      model.coef_lv = setting[5];
      model.hysteresis_lv = setting[6];
      model.rate_mark_lv = setting[7];
      for (int f = 0; f < 4; f++) model.lv[f] = flags[f];
      bank = model.bank_of(fsp);
      sent = model.update(fsp, bank, 0, 0, count, step);
      if (count > 0 && !model.last_loaded) model.interval(bank, model.last_change);
      $fdisplay(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", sequence_id, index, fsp, count,
                model.last_delay, model.state[fsp][0][0], model.reference[fsp][0][0][0], step, sent, model.exponent,
                model.exponent_lv);
      index++;
    end
    $fclose(in_file);
    $fclose(out_file);
    $display("filter model: done");
    $finish;
  end

endmodule

`endif

`endif
