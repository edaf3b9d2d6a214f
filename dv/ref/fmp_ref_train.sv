`ifndef FMP_REF_TRAIN_SV
`define FMP_REF_TRAIN_SV

// training results of the interface specification, predicted from the pass regions of the
// PHY and DRAM model and the sweep grid
class fmp_ref_train;

  int num_channels;
  int num_ranks;
  int num_lanes;

  // pass regions of the model, noise free; a region is lo to hi inclusive
  int gate_lo[16];
  int gate_hi[16];
  int wrlvl_lo[16];
  int wrlvl_hi[16];
  int rd_lo[144];
  int rd_hi[144];
  int rd_best[144];
  int rd_slope = 8;
  int wr_lo[144];
  int wr_hi[144];
  int wr_best[144];
  int wr_slope = 8;

  // state at the start of the program: codes in both copies and at the PHY, DRAM VREF per channel and rank
  logic [71:0] saved_word[16][3];
  int dram_vref[4][2];

  // program
  int program_id;
  bit taking[16];
  int channel_enable;
  int range_start;
  int range_stop;
  int range_step;
  int vref_start;
  int vref_stop;
  int vref_step;
  int slot_length[16];

  // sweep grid
  int delay_points[$];
  int vref_points[$];

  // results per vref point index, lane and bit
  int left_at[][16][9];
  int right_at[][16][9];

  // predictions
  int chosen_vref[16];
  int rank_vref[2];
  int left[16][9];
  int right[16][9];
  int center[16][9];
  bit bit_failed[16][9];
  bit lane_failed[16];
  logic [71:0] result_word[16][3];
  bit result_written[16][3];
  logic [71:0] results_entry[16][3];
  logic [15:0] train_err;
  bit err_train;
  bit aborted;
  bit started;

  function new(int channels, int ranks);
    num_channels = channels;
    num_ranks = ranks;
    num_lanes = channels * ranks * 2;
    rd_slope = 8;
    wr_slope = 8;
    for (int l = 0; l < 16; l++) begin
      gate_lo[l] = 0;
      gate_hi[l] = 255;
      wrlvl_lo[l] = 0;
      wrlvl_hi[l] = 255;
      for (int g = 0; g < 3; g++) saved_word[l][g] = '0;
    end
    for (int b = 0; b < 144; b++) begin
      rd_lo[b] = 0;
      rd_hi[b] = 255;
      rd_best[b] = 0;
      wr_lo[b] = 0;
      wr_hi[b] = 255;
      wr_best[b] = 0;
    end
    for (int c = 0; c < 4; c++)
      for (int r = 0; r < 2; r++) dram_vref[c][r] = 0;
    for (int s = 0; s < 16; s++) slot_length[s] = 0;
  endfunction

  function int channel_of(int lane);
    return lane / (2 * num_ranks);
  endfunction

  function int rank_of(int lane);
    return (lane / 2) % num_ranks;
  endfunction

  function int code(logic [71:0] word, int k);
    return int'(word[8*k+:8]);
  endfunction

  function logic [71:0] with_code(logic [71:0] word, int k, int value);
    logic [71:0] result;
    result = word;
    result[8*k+:8] = value[7:0];
    return result;
  endfunction

  function logic [71:0] all_codes(int value);
    logic [71:0] result;
    for (int k = 0; k < 9; k++) result[8*k+:8] = value[7:0];
    return result;
  endfunction

  function int shrink(int vref, int best, int slope);
    int distance;
    distance = vref > best ? vref - best : best - vref;
    return distance / slope;
  endfunction

  // pass of one bit with the given codes at the PHY and DRAM VREF, the model's rules without noise
  function bit read_ok(int lane, int k, logic [71:0] rd, logic [71:0] byte_codes);
    int b;
    int s;
    int position;
    b = lane * 9 + k;
    if (code(byte_codes, `FMP_BYTE_RGATE_FINE) < gate_lo[lane] || code(byte_codes, `FMP_BYTE_RGATE_FINE) > gate_hi[lane])
      return 1'b0;
    s = shrink(code(byte_codes, `FMP_BYTE_RD_VREF), rd_best[b], rd_slope);
    position = code(rd, k);
    return position >= rd_lo[b] + s && position <= rd_hi[b] - s;
  endfunction

  function bit write_ok(int lane, int k, logic [71:0] wr, logic [71:0] byte_codes, int vref);
    int b;
    int s;
    int position;
    b = lane * 9 + k;
    if (code(byte_codes, `FMP_BYTE_WRLVL) < wrlvl_lo[lane] || code(byte_codes, `FMP_BYTE_WRLVL) > wrlvl_hi[lane])
      return 1'b0;
    s = shrink(vref, wr_best[b], wr_slope);
    position = code(wr, k);
    return position >= wr_lo[b] + s && position <= wr_hi[b] - s;
  endfunction

  // slot of a program
  function int program_slot(int prog);
    case (prog)
      0: return `FMP_SLOT_TRAIN_WRLVL;
      1: return `FMP_SLOT_TRAIN_RGATE;
      3: return `FMP_SLOT_TRAIN_WRITE;
      5: return `FMP_SLOT_CA_PATTERN;
      default: return `FMP_SLOT_TRAIN_READ;
    endcase
  endfunction

  function bit bit_passes(int prog, int lane, int k, int delay, int vref);
    logic [71:0] rd;
    logic [71:0] wr;
    logic [71:0] byte_codes;
    int dram;
    rd = saved_word[lane][0];
    wr = saved_word[lane][1];
    byte_codes = saved_word[lane][2];
    dram = dram_vref[channel_of(lane)][rank_of(lane)];
    case (prog)
      0: byte_codes = with_code(byte_codes, `FMP_BYTE_WRLVL, delay);
      1: byte_codes = with_code(byte_codes, `FMP_BYTE_RGATE_FINE, delay);
      2: begin
        rd = all_codes(delay);
        byte_codes = with_code(byte_codes, `FMP_BYTE_RD_VREF, vref);
      end
      3: begin
        wr = all_codes(delay);
        dram = vref;
      end
      default: rd = all_codes(delay);
    endcase
    if (prog == 0 || prog == 3) return write_ok(lane, k, wr, byte_codes, dram) && read_ok(lane, k, rd, byte_codes);
    return read_ok(lane, k, rd, byte_codes);
  endfunction

  function void points(int first, int last, int step, ref int list[$]);
    list.delete();
    if (step < 1) step = 1;
    for (int value = first; value <= last && value <= 255; value += step) list.push_back(value);
  endfunction

  function int taking_count();
    int count;
    count = 0;
    for (int l = 0; l < num_lanes; l++) count += taking[l];
    return count;
  endfunction

  // taking lanes of a START write
  function void select(int prog, logic [15:0] lanes, logic [3:0] ch_en);
    program_id = prog;
    channel_enable = ch_en;
    for (int l = 0; l < 16; l++) taking[l] = l < num_lanes && lanes[l] && ch_en[channel_of(l)];
  endfunction

  function bit is_2d();
    return program_id == 2 || program_id == 3;
  endfunction

  // cost in cycles, as the specification defines it
  function int cost();
    int d;
    int v;
    int lanes;
    int r;
    int s;
    int s7;
    int s8;
    points(range_start, range_stop, range_step, delay_points);
    points(vref_start, vref_stop, vref_step, vref_points);
    d = delay_points.size();
    v = is_2d() ? vref_points.size() : 1;
    lanes = taking_count();
    r = num_ranks;

    // every sequence costs its declared length and three cycles of request and completion
    s = slot_length[program_slot(program_id)] + 3;
    s7 = slot_length[`FMP_SLOT_VREF_WRITE] + 3;
    s8 = slot_length[`FMP_SLOT_VREF_READ] + 3;
    case (program_id)
      2: return v * (lanes + 8 + d * (lanes + r * s + 8)) + 2 * lanes;
      3: return r * s8 + v * (r * s7 + 8 + d * (lanes + r * s + 8)) + lanes + r * s7;
      default: return d * (lanes + r * s + 8) + 8 + lanes;
    endcase
  endfunction

  // sequences of each slot the program plays, per rank
  function int sequences(int slot);
    int d;
    int v;
    points(range_start, range_stop, range_step, delay_points);
    points(vref_start, vref_stop, vref_step, vref_points);
    d = delay_points.size();
    v = is_2d() ? vref_points.size() : 1;
    if (slot == program_slot(program_id)) return d * v;
    if (program_id == 3 && slot == `FMP_SLOT_VREF_READ) return 1;
    if (program_id == 3 && slot == `FMP_SLOT_VREF_WRITE) return v + 1;
    return 0;
  endfunction

  // refused at START or in the window
  function bit refused_at_start();
    if (program_id > 5) return 1'b1;
    if (slot_length[program_slot(program_id)] == 0) return 1'b1;
    if (program_id == 5 && (slot_length[`FMP_SLOT_CA_ENTER] == 0 || slot_length[`FMP_SLOT_CA_EXIT] == 0)) return 1'b1;
    if (program_id == 3 && (slot_length[`FMP_SLOT_VREF_WRITE] == 0 || slot_length[`FMP_SLOT_VREF_READ] == 0)) return 1'b1;
    return 1'b0;
  endfunction

  function void not_started();
    aborted = 1'b0;
    started = 1'b0;
    for (int r = 0; r < 2; r++) rank_vref[r] = saved_rank_vref(r);
    train_err = '0;
    for (int l = 0; l < num_lanes; l++)
      if (taking[l]) begin
        if (program_id == 5) train_err[channel_of(l) * num_ranks * 2] = 1'b1;
        else train_err[l] = 1'b1;
      end
    err_train = train_err != '0;
    for (int l = 0; l < 16; l++)
      for (int g = 0; g < 3; g++) result_written[l][g] = 1'b0;
  endfunction

  // the sweep, the vref choice and the restore
  function void run();
    int nv;
    int vref;
    int width;
    int smallest;
    int best_index[16];
    int best_width[16];
    int rank_best_index[2];
    int rank_best_width[2];
    int index;
    bit seen;
    bit rank_has_lane[2];
    bit rank_all_failed[2];

    aborted = 1'b0;
    started = 1'b1;
    points(range_start, range_stop, range_step, delay_points);
    points(vref_start, vref_stop, vref_step, vref_points);
    if (!is_2d()) begin
      vref_points.delete();
      vref_points.push_back(-1);
    end
    nv = vref_points.size();
    left_at = new[nv];
    right_at = new[nv];

    // edges per vref point, per bit, or per lane for programs 0 and 1
    for (int vi = 0; vi < nv; vi++)
      for (int l = 0; l < num_lanes; l++) begin
        if (!taking[l]) continue;
        for (int k = 0; k < 9; k++) begin
          left_at[vi][l][k] = -1;
          right_at[vi][l][k] = -1;
        end
        foreach (delay_points[di]) begin
          bit lane_pass;
          lane_pass = 1'b1;
          for (int k = 0; k < 9; k++) begin
            vref = vref_points[vi];
            if (program_id == 4) vref = code(saved_word[l][2], `FMP_BYTE_RD_VREF);
            if (!bit_passes(program_id, l, k, delay_points[di], vref)) lane_pass = 1'b0;
            else if (program_id >= 2) begin
              if (left_at[vi][l][k] < 0) left_at[vi][l][k] = delay_points[di];
              right_at[vi][l][k] = delay_points[di];
            end
          end
          if (program_id < 2 && lane_pass)
            for (int k = 0; k < 9; k++) begin
              if (left_at[vi][l][k] < 0) left_at[vi][l][k] = delay_points[di];
              right_at[vi][l][k] = delay_points[di];
            end
        end
      end

    // vref choice: the largest smallest width, a tie keeping the lower point
    for (int l = 0; l < num_lanes; l++) begin
      best_index[l] = 0;
      best_width[l] = -1;
      if (!taking[l]) continue;
      for (int vi = 0; vi < nv; vi++) begin
        smallest = 1 << 30;
        for (int k = 0; k < 9; k++) begin
          width = left_at[vi][l][k] < 0 ? 0 : right_at[vi][l][k] - left_at[vi][l][k] + 1;
          if (width < smallest) smallest = width;
        end
        if (smallest > best_width[l]) begin
          best_width[l] = smallest;
          best_index[l] = vi;
        end
      end
    end
    for (int r = 0; r < num_ranks; r++) begin
      rank_best_index[r] = 0;
      rank_best_width[r] = -1;
      rank_has_lane[r] = 1'b0;
      for (int l = 0; l < num_lanes; l++) if (taking[l] && rank_of(l) == r) rank_has_lane[r] = 1'b1;
      for (int vi = 0; vi < nv; vi++) begin
        smallest = 1 << 30;
        seen = 1'b0;
        for (int l = 0; l < num_lanes; l++) begin
          if (!taking[l] || rank_of(l) != r) continue;
          seen = 1'b1;
          for (int k = 0; k < 9; k++) begin
            width = left_at[vi][l][k] < 0 ? 0 : right_at[vi][l][k] - left_at[vi][l][k] + 1;
            if (width < smallest) smallest = width;
          end
        end
        if (seen && smallest > rank_best_width[r]) begin
          rank_best_width[r] = smallest;
          rank_best_index[r] = vi;
        end
      end
    end

    // edges at the chosen point
    train_err = '0;
    for (int l = 0; l < 16; l++) begin
      lane_failed[l] = 1'b0;
      chosen_vref[l] = 0;
      for (int g = 0; g < 3; g++) result_written[l][g] = 1'b0;
    end
    for (int l = 0; l < num_lanes; l++) begin
      if (!taking[l]) continue;
      index = program_id == 3 ? rank_best_index[rank_of(l)] : best_index[l];
      chosen_vref[l] = vref_points[index];
      for (int k = 0; k < 9; k++) begin
        bit_failed[l][k] = left_at[index][l][k] < 0;
        left[l][k] = bit_failed[l][k] ? 0 : left_at[index][l][k];
        right[l][k] = bit_failed[l][k] ? 0 : right_at[index][l][k];
        center[l][k] = (left[l][k] + right[l][k]) >> 1;
        if (bit_failed[l][k]) lane_failed[l] = 1'b1;
      end
      train_err[l] = lane_failed[l];
    end

    // dram vref after the restore
    for (int r = 0; r < 2; r++) rank_vref[r] = saved_rank_vref(r);
    if (program_id == 3)
      for (int r = 0; r < num_ranks; r++) begin
        rank_all_failed[r] = 1'b1;
        for (int l = 0; l < num_lanes; l++) if (taking[l] && rank_of(l) == r && !lane_failed[l]) rank_all_failed[r] = 1'b0;
        if (rank_has_lane[r] && !rank_all_failed[r]) rank_vref[r] = vref_points[rank_best_index[r]];
      end

    restore_words();
  endfunction

  // the dram vref saved by slot 8: the lowest enabled channel
  function int saved_rank_vref(int r);
    for (int c = 0; c < num_channels; c++) if (channel_enable[c]) return dram_vref[c][r];
    return dram_vref[0][r];
  endfunction

  // an abort: every taking lane failed, saved words restored, zero edges
  function void abort();
    aborted = 1'b1;
    started = 1'b1;
    points(range_start, range_stop, range_step, delay_points);
    points(vref_start, vref_stop, vref_step, vref_points);
    train_err = '0;
    for (int l = 0; l < 16; l++) begin
      lane_failed[l] = 1'b0;
      for (int g = 0; g < 3; g++) result_written[l][g] = 1'b0;
    end
    for (int l = 0; l < num_lanes; l++) begin
      if (!taking[l]) continue;
      lane_failed[l] = 1'b1;
      train_err[l] = 1'b1;
      for (int k = 0; k < 9; k++) begin
        bit_failed[l][k] = 1'b1;
        left[l][k] = 0;
        right[l][k] = 0;
      end
    end
    for (int r = 0; r < 2; r++) rank_vref[r] = saved_rank_vref(r);
    restore_words();
  endfunction

  // result words and results-store entries
  function void restore_words();
    logic [71:0] word;
    logic [71:0] vref_entry;
    int vref;
    err_train = train_err != '0;
    for (int l = 0; l < num_lanes; l++) begin
      if (!taking[l]) continue;
      case (program_id)
        0, 1: begin
          result_written[l][2] = 1'b1;
          word = with_code(saved_word[l][2], program_id == 0 ? `FMP_BYTE_WRLVL : `FMP_BYTE_RGATE_FINE, center[l][0]);
          result_word[l][2] = lane_failed[l] ? saved_word[l][2] : word;
        end
        2: begin
          result_written[l][0] = 1'b1;
          result_written[l][2] = 1'b1;
          for (int k = 0; k < 9; k++) word[8*k+:8] = center[l][k][7:0];
          result_word[l][0] = lane_failed[l] ? saved_word[l][0] : word;
          result_word[l][2] = lane_failed[l] ? saved_word[l][2] :
              with_code(saved_word[l][2], `FMP_BYTE_RD_VREF, chosen_vref[l]);
        end
        3: begin
          result_written[l][1] = 1'b1;
          for (int k = 0; k < 9; k++) word[8*k+:8] = center[l][k][7:0];
          result_word[l][1] = lane_failed[l] ? saved_word[l][1] : word;
        end
        default: begin
          result_written[l][0] = 1'b1;
          for (int k = 0; k < 9; k++) word[8*k+:8] = center[l][k][7:0];
          result_word[l][0] = lane_failed[l] ? saved_word[l][0] : word;
        end
      endcase

      // results store
      for (int k = 0; k < 9; k++) begin
        results_entry[l][0][8*k+:8] = bit_failed[l][k] ? 8'd0 : left[l][k][7:0];
        results_entry[l][1][8*k+:8] = bit_failed[l][k] ? 8'd0 : right[l][k][7:0];
      end
      case (program_id)
        2: vref = code(result_word[l][2], `FMP_BYTE_RD_VREF);
        3: vref = rank_vref[rank_of(l)];
        default: vref = 0;
      endcase
      vref_entry = '0;
      vref_entry[7:0] = vref[7:0];
      vref_entry[10:8] = program_id[2:0];
      vref_entry[16] = lane_failed[l];
      results_entry[l][2] = vref_entry;
    end
  endfunction

  // Program 3 lost its window before slot 8 returned for the rank or after a sweep VREF_WRITE reached it,
  // or the rank's restore VREF_WRITE was cut: the DRAM VREF is unknown. Every taking lane of the rank is
  // flagged, and bits 7:0 hold the saved VREF when slot 8 returned it. The codes stay as restored.
  function void vref_unknown(int rank, bit saved_known);
    for (int l = 0; l < num_lanes; l++) begin
      if (!taking[l] || rank_of(l) != rank) continue;
      train_err[l] = 1'b1;
      results_entry[l][2][7:0] = saved_known ? 8'(saved_rank_vref(rank)) : 8'd0;
      results_entry[l][2][16] = 1'b1;
      results_entry[l][2][17] = 1'b1;
    end
    err_train = train_err != '0;
  endfunction

  // codes of a lane after the restore, for a group the program did not write the saved word
  function logic [71:0] word_after(int lane, int group);
    if (taking[lane] && result_written[lane][group]) return result_word[lane][group];
    return saved_word[lane][group];
  endfunction

  function string describe(int lane);
    string text;
    text = $sformatf("lane %0d%s%s vref %0d:", lane, taking[lane] ? "" : " (not taking)", lane_failed[lane] ? " failed" : "",
                     chosen_vref[lane]);
    for (int k = 0; k < 9; k++) text = {text, $sformatf(" %0d-%0d", left[lane][k], right[lane][k])};
    return text;
  endfunction

endclass

`endif
