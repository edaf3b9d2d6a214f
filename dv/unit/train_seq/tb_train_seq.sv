`timescale 1ns / 10ps
`include "fmp_defs.vh"
`include "fmp_ref_train.sv"

module tb_train_seq;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int RD_W = `FMP_RD_W;
  localparam int GROUP_W = `FMP_GROUP_W;

  // how a run ends
  localparam int END_CLEAN = 0;
  localparam int END_SEQ_FAIL = 1;
  localparam int END_FREQ = 2;
  localparam int END_RESET = 3;
  localparam int END_WINDOW = 4;
  localparam int END_NO_FIT = 5;
  localparam int END_REFUSED = 6;
  localparam int END_FSP_MOVED = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  // configuration
  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [23:0] cfg_train_range;
  logic [23:0] cfg_train_vref;
  logic [`FMP_TRAIN_PROG_W-1:0] cfg_train_program;
  logic [`FMP_MAX_LANES-1:0] cfg_train_lanes;
  logic [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len;
  logic train_start;
  logic train_relative;
  logic [7:0] cfg_ca_span;
  logic [3:0] cfg_ca_step;
  logic [`FMP_FSP_W-1:0] cur_fsp;
  logic init_window;
  logic init_start;

  // window
  wire train_req;
  logic train_go;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  wire train_end;
  wire train_busy;
  wire train_clean;
  wire train_drain_busy;
  wire train_wake;

  // injector
  wire seq_req_valid;
  wire [`FMP_SLOT_W-1:0] seq_req_slot;
  wire seq_req_rank;
  wire [`FMP_OPERAND_W-1:0] seq_req_operand;
  logic seq_req_ready;
  logic seq_done;
  logic seq_ok;
  logic seq_refused;
  logic [NUM_CHANNELS-1:0] ret_valid;
  logic [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req;
  logic [NUM_CHANNELS-1:0] ret_rank;
  logic [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind;
  logic [NUM_CHANNELS*RD_W-1:0] ret_center;
  logic [NUM_CHANNELS*RD_W-1:0] ret_expected;

  // code file
  wire train_rd_valid;
  wire [`FMP_LANE_W-1:0] train_rd_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_rd_group;
  logic train_rd_done;
  logic [GROUP_W-1:0] train_rd_data;
  wire train_beat_valid;
  wire [`FMP_LANE_W-1:0] train_beat_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_beat_group;
  wire [GROUP_W-1:0] train_beat_data;
  wire train_wr_valid;
  logic train_wr_ready;
  wire [`FMP_FSP_W-1:0] train_wr_fsp;
  wire [`FMP_LANE_W-1:0] train_wr_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_wr_group;
  wire [GROUP_W-1:0] train_wr_data;
  wire train_wr_dirty;

  // results store
  logic ind_valid;
  logic ind_write;
  logic [`FMP_IND_TARGET_W-1:0] ind_target;
  logic [`FMP_IND_INDEX_W-1:0] ind_index;
  wire ind_train_done;
  wire [`FMP_IND_DATA_W-1:0] ind_train_rdata;

  wire err_train;
  wire [`FMP_MAX_LANES-1:0] train_err_set;

  fmp_train_seq #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_RANKS(NUM_RANKS),
    .NUM_FSP(NUM_FSP),
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ch_en(cfg_ch_en),
    .cfg_train_range(cfg_train_range),
    .cfg_train_vref(cfg_train_vref),
    .cfg_train_program(cfg_train_program),
    .cfg_train_lanes(cfg_train_lanes),
    .cfg_slot_len(cfg_slot_len),
    .train_start(train_start),
    .train_relative(train_relative),
    .cfg_ca_span(cfg_ca_span),
    .cfg_ca_step(cfg_ca_step),
    .cur_fsp(cur_fsp),
    .init_window(init_window),
    .init_start(init_start),
    .train_req(train_req),
    .train_go(train_go),
    .win_budget(win_budget),
    .train_end(train_end),
    .train_busy(train_busy),
    .train_clean(train_clean),
    .train_drain_busy(train_drain_busy),
    .train_wake(train_wake),
    .seq_req_valid(seq_req_valid),
    .seq_req_slot(seq_req_slot),
    .seq_req_rank(seq_req_rank),
    .seq_req_operand(seq_req_operand),
    .seq_req_ready(seq_req_ready),
    .seq_done(seq_done),
    .seq_ok(seq_ok),
    .seq_refused(seq_refused),
    .ret_valid(ret_valid),
    .ret_req(ret_req),
    .ret_rank(ret_rank),
    .ret_kind(ret_kind),
    .ret_center(ret_center),
    .ret_expected(ret_expected),
    .train_rd_valid(train_rd_valid),
    .train_rd_lane(train_rd_lane),
    .train_rd_group(train_rd_group),
    .train_rd_done(train_rd_done),
    .train_rd_data(train_rd_data),
    .train_beat_valid(train_beat_valid),
    .train_beat_lane(train_beat_lane),
    .train_beat_group(train_beat_group),
    .train_beat_data(train_beat_data),
    .train_wr_valid(train_wr_valid),
    .train_wr_ready(train_wr_ready),
    .train_wr_fsp(train_wr_fsp),
    .train_wr_lane(train_wr_lane),
    .train_wr_group(train_wr_group),
    .train_wr_data(train_wr_data),
    .train_wr_dirty(train_wr_dirty),
    .ind_valid(ind_valid),
    .ind_write(ind_write),
    .ind_target(ind_target),
    .ind_index(ind_index),
    .ind_train_done(ind_train_done),
    .ind_train_rdata(ind_train_rdata),
    .err_train(err_train),
    .train_err_set(train_err_set)
  );

  fmp_ref_train ref_model;

  int errors = 0;
  int runs = 0;
  int lanes_trained = 0;
  int lanes_failed = 0;
  int run_kinds[8];
  int restore_cuts = 0;
  int unknown_slot8 = 0;
  int unknown_sweep = 0;
  int unknown_restore = 0;
  longint cycle = 0;
  bit verbose = 1'b0;
  bit freq_early = 1'b0;
  bit vref_lost = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, message);
    if (errors == 20) $display("further errors not shown");
  endfunction

  function automatic int channel_of(int lane);
    return lane / (2 * NUM_RANKS);
  endfunction

  function automatic int rank_of(int lane);
    return (lane / 2) % NUM_RANKS;
  endfunction

  // code file model: both copies, the PHY's register file and the dirty lanes
  logic [GROUP_W-1:0] pending[4][16][3];
  logic [GROUP_W-1:0] active[4][16][3];
  logic [GROUP_W-1:0] phy[16][3];
  bit dirty[16];
  bit word_valid[4][16][3];
  logic [GROUP_W-1:0] ca_pending[4][4];
  logic [GROUP_W-1:0] ca_active[4][4];
  logic [GROUP_W-1:0] ca_phy[4];
  bit ca_dirty[4];
  int ca_beats[4];
  int ca_writes_clean;
  int ca_writes_dirty;

  // group 3 exists only at the rank 0 byte 0 lane of a channel
  function automatic bit ca_lane(int lane);
    return lane < NUM_LANES && lane % (2 * NUM_RANKS) == 0;
  endfunction
  int rd_wait;
  int wr_ready_percent = 70;
  int beats_seen;
  int beats_outside;
  int writes_clean;
  int writes_dirty;
  longint last_action;
  longint first_action;

  always @(posedge clk) begin : code_file_model
    if (!rst_n) begin
      train_rd_done <= 1'b0;
      train_rd_data <= '0;
      train_wr_ready <= 1'b0;
      rd_wait <= 0;
    end else begin
      train_rd_done <= 1'b0;
      if (train_rd_valid && !train_rd_done) begin
        if (rd_wait >= 2) begin
          train_rd_done <= 1'b1;
          rd_wait <= 0;
          if (train_rd_group == 3) begin
            train_rd_data <= ca_pending[cur_fsp][channel_of(train_rd_lane)];
            if (!ca_lane(train_rd_lane)) fail($sformatf("read of group 3 at lane %0d", train_rd_lane));
          end else begin
            train_rd_data <= pending[cur_fsp][train_rd_lane][train_rd_group];
          end
          if (train_rd_lane >= NUM_LANES) fail("read of an absent lane or group");
        end else begin
          rd_wait <= rd_wait + 1;
        end
      end
      if (train_beat_valid) begin
        if (!train_go) beats_outside++;
        if (train_beat_group == 3) begin
          if (!ca_lane(train_beat_lane)) fail($sformatf("beat of group 3 at lane %0d", train_beat_lane));
          else begin
            ca_phy[channel_of(train_beat_lane)] <= train_beat_data;
            ca_beats[channel_of(train_beat_lane)]++;
          end
        end else if (train_beat_lane >= NUM_LANES) fail("beat to an absent lane or group");
        else phy[train_beat_lane][train_beat_group] <= train_beat_data;
        if (first_action < 0) first_action = cycle;
        last_action = cycle;
      end
      if (train_wr_valid && train_wr_ready && train_wr_group == 3) begin
        if (!ca_lane(train_wr_lane)) fail($sformatf("write of group 3 at lane %0d", train_wr_lane));
        else if (train_wr_dirty) begin
          ca_writes_dirty++;
          ca_pending[train_wr_fsp][channel_of(train_wr_lane)] <= train_wr_data;
          if (train_wr_fsp == cur_fsp) ca_dirty[channel_of(train_wr_lane)] <= 1'b1;
          else ca_active[train_wr_fsp][channel_of(train_wr_lane)] <= train_wr_data;
        end else begin
          ca_writes_clean++;
          ca_pending[train_wr_fsp][channel_of(train_wr_lane)] <= train_wr_data;
          ca_active[train_wr_fsp][channel_of(train_wr_lane)] <= train_wr_data;
        end
        if (train_wr_fsp != cur_fsp) fail($sformatf("write to set point %0d, current %0d", train_wr_fsp, cur_fsp));
      end else if (train_wr_valid && train_wr_ready) begin
        if (train_wr_lane >= NUM_LANES) fail("write to an absent lane or group");
        else if (train_wr_dirty) begin
          writes_dirty++;
          pending[train_wr_fsp][train_wr_lane][train_wr_group] <= train_wr_data;
          word_valid[train_wr_fsp][train_wr_lane][train_wr_group] <= 1'b1;
          if (train_wr_fsp == cur_fsp) dirty[train_wr_lane] <= 1'b1;
          else active[train_wr_fsp][train_wr_lane][train_wr_group] <= train_wr_data;
        end else begin
          writes_clean++;
          pending[train_wr_fsp][train_wr_lane][train_wr_group] <= train_wr_data;
          active[train_wr_fsp][train_wr_lane][train_wr_group] <= train_wr_data;
          word_valid[train_wr_fsp][train_wr_lane][train_wr_group] <= 1'b1;
        end
        if (train_wr_fsp != cur_fsp) fail($sformatf("write to set point %0d, current %0d", train_wr_fsp, cur_fsp));
      end
      train_wr_ready <= int'($urandom_range(99, 0)) < wr_ready_percent;
    end
  end

  // beats sent, counted without a race against the injector model
  int beat_count = 0;
  int beat_base;

  always @(posedge clk) if (rst_n && train_beat_valid) beat_count <= beat_count + 1;

  // The code stream puts a beat on the bus in the cycle after it takes it, and a window lost in
  // either cycle drops it. train_go shows that loss one cycle later, so a beat has reached the PHY
  // only when train_go is still high two cycles after it.
  logic beat_1q;
  logic beat_2q;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_1q <= 1'b0;
      beat_2q <= 1'b0;
    end else begin
      beat_1q <= train_beat_valid;
      beat_2q <= beat_1q && train_go;
      if (beat_2q && train_go) beats_seen++;
    end
  end

  // window model: initialization gives go at once with no budget limit, a phymstr window opens after a
  // delay with a budget that counts down
  int window_budget = 0;
  int window_close_at = -1;
  int window_close_beats = -1;
  int window_close_delay;
  int window_close_seq = -1;
  int sequences;
  int window_beats;
  int close_wait;
  bit window_used;
  int windows_opened;
  int go_cycles;
  int past_budget;
  bit go_fell_early;
  int req_rises;
  logic req_prev;

  always @(posedge clk) begin
    req_prev <= rst_n && train_req;
    if (rst_n && train_req && !req_prev) req_rises++;
  end

  always @(posedge clk) begin : window_model
    if (!rst_n) begin
      train_go <= 1'b0;
      win_budget <= '0;
      go_cycles <= 0;
    end else begin
      if (train_go) go_cycles <= go_cycles + 1;
      if (train_beat_valid) window_beats <= window_beats + 1;
      if (train_go && train_end) begin
        train_go <= 1'b0;
        win_budget <= '0;
      end else if (train_go && !init_window) begin
        if (window_close_at >= 0 && go_cycles >= window_close_at) begin
          train_go <= 1'b0;
          win_budget <= '0;
          go_fell_early = 1'b1;
        end else if (window_close_seq >= 0 && sequences >= window_close_seq && close_wait >= window_close_delay) begin
          train_go <= 1'b0;
          win_budget <= '0;
          go_fell_early = 1'b1;
        end else if (window_close_beats >= 0 && window_beats + int'(train_beat_valid) >= window_close_beats &&
                     close_wait >= window_close_delay) begin
          train_go <= 1'b0;
          win_budget <= '0;
          go_fell_early = 1'b1;
        end else if (win_budget == 0) begin
          past_budget <= past_budget + 1;
          if (past_budget >= 3) begin
            train_go <= 1'b0;
            go_fell_early = 1'b1;
          end
        end else begin
          win_budget <= win_budget - 1'b1;
        end
        if (window_close_beats >= 0 && window_beats + int'(train_beat_valid) >= window_close_beats)
          close_wait <= close_wait + 1;
        if (window_close_seq >= 0 && sequences >= window_close_seq) close_wait <= close_wait + 1;
      end else if (!train_go && train_req && !window_used && $urandom_range(3, 0) == 0) begin
        train_go <= 1'b1;
        window_used = 1'b1;
        windows_opened++;
        go_cycles <= 0;
        past_budget <= 0;
        window_beats <= 0;
        close_wait <= 0;
        win_budget <= init_window ? '1 : `FMP_BUDGET_W'(window_budget);
      end
    end
  end

  // CA eye of the DRAM model per channel, rank and CA bit, and CS eye per channel and rank: a
  // command is decoded only with its rank's CS code inside the CS eye, and a CA bit is then
  // right when its code lies inside its own eye
  int ca_lo[4][2][7];
  int ca_hi[4][2][7];
  int cs_lo[4][2];
  int cs_hi[4][2];
  bit ca_program = 1'b0;

  function automatic bit ca_bit_ok(int c, int r, int i, logic [GROUP_W-1:0] word);
    int code;
    int cs;
    code = int'(word[8*i+:8]);
    cs = int'(word[8*(`FMP_CA_CS0 + r)+:8]);
    return cs >= cs_lo[c][r] && cs <= cs_hi[c][r] && code >= ca_lo[c][r][i] && code <= ca_hi[c][r][i];
  endfunction

  // injector model: the sequence's captures see the PHY model's codes and the DRAM VREF
  int dram_vref[4][2];
  int fail_sequence = -1;
  int freq_sequence = -1;
  int reset_sequence = -1;
  int sequence_slot;
  int sequence_rank;
  int play_left;
  int capture_at[$];
  bit playing;
  int play_length;
  int play_operand;
  bit full_length;

  typedef struct {
    int slot;
    int rank;
    int delay;
    int vref;
    int beats;
    bit clean;
    logic [GROUP_W-1:0] ca_word[4];
  } event_t;
  event_t events[$];
  bit restore_failed[2];

  function automatic int captures_of(int slot);
    case (slot)
      `FMP_SLOT_TRAIN_READ: return 2;
      `FMP_SLOT_VREF_WRITE: return 0;
      `FMP_SLOT_CA_ENTER: return 0;
      `FMP_SLOT_CA_EXIT: return 0;
      `FMP_SLOT_CA_PATTERN: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic logic [RD_W-1:0] random_pattern();
    logic [RD_W-1:0] value;
    for (int i = 0; i < RD_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // the PHY's point at a sequence start, the same rule as the top-level monitor
  function automatic void point_of(int slot, int rank, output int delay, output int vref);
    int lane_delay;
    int group;
    int code;
    delay = -1;
    vref = -1;
    if (slot == `FMP_SLOT_VREF_WRITE || slot == `FMP_SLOT_VREF_READ || slot >= `FMP_SLOT_CA_ENTER) return;
    group = slot == `FMP_SLOT_TRAIN_WRITE ? 1 : (slot == `FMP_SLOT_TRAIN_READ ? 0 : 2);
    code = slot == `FMP_SLOT_TRAIN_WRLVL ? `FMP_BYTE_WRLVL : `FMP_BYTE_RGATE_FINE;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (rank_of(l) != rank || !ref_model.taking[l]) continue;
      lane_delay = group == 2 ? int'(phy[l][2][8*code+:8]) : int'(phy[l][group][7:0]);
      if (delay >= 0 && lane_delay != delay) fail($sformatf("lane %0d at point %0d, another lane at %0d", l, lane_delay, delay));
      delay = lane_delay;
      if (ref_model.program_id == 2) vref = int'(phy[l][2][8*`FMP_BYTE_RD_VREF+:8]);
      if (ref_model.program_id == 3) vref = dram_vref[channel_of(l)][rank];
    end
  endfunction

  task automatic send_returns(int slot, int rank);
    logic [RD_W-1:0] expected;
    logic [RD_W-1:0] center;
    int lane;
    int index;
    bit ok;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ret_valid[c] <= cfg_ch_en[c];
      ret_req[c*`FMP_REQ_W+:`FMP_REQ_W] <= `FMP_REQ_TRAIN;
      ret_rank[c] <= rank[0];
      expected = random_pattern();
      center = ~expected;
      if (slot == `FMP_SLOT_CA_PATTERN) begin
        ret_kind[c*`FMP_KIND_W+:`FMP_KIND_W] <= `FMP_KIND_PATTERN;
        center = random_pattern();
        for (int b = 0; b < 4; b++)
          for (int i = 0; i < `FMP_CA_BITS; i++)
            center[18*b+i] = ca_bit_ok(c, rank, i, ca_phy[c]) ? expected[18*b+i] : ~expected[18*b+i];
      end else if (slot == `FMP_SLOT_VREF_READ) begin
        ret_kind[c*`FMP_KIND_W+:`FMP_KIND_W] <= `FMP_KIND_MODE_REG;
        center = '0;
        center[7:0] = 8'(dram_vref[c][rank]);
        expected = '0;
      end else begin
        ret_kind[c*`FMP_KIND_W+:`FMP_KIND_W] <= `FMP_KIND_PATTERN;
        for (int y = 0; y < 2; y++) begin
          lane = (c * NUM_RANKS + rank) * 2 + y;
          for (int k = 0; k < 9; k++) begin
            ok = ref_model.read_ok(lane, k, phy[lane][0], phy[lane][2]);
            if (slot == `FMP_SLOT_TRAIN_WRLVL || slot == `FMP_SLOT_TRAIN_WRITE)
              ok = ok && ref_model.write_ok(lane, k, phy[lane][1], phy[lane][2], dram_vref[c][rank]);
            for (int b = 0; b < 4; b++) begin
              index = 18 * b + 9 * y + k;
              center[index] = ok ? expected[index] : ~expected[index];
            end
          end
        end
      end
      ret_center[c*RD_W+:RD_W] <= center;
      ret_expected[c*RD_W+:RD_W] <= expected;
    end
  endtask

  always @(posedge clk) begin : injector_model
    event_t entry;
    int slot;
    if (!rst_n) begin
      seq_req_ready <= 1'b0;
      seq_refused <= 1'b0;
      seq_done <= 1'b0;
      seq_ok <= 1'b0;
      ret_valid <= '0;
      playing = 1'b0;
    end else begin
      seq_req_ready <= 1'b0;
      seq_refused <= 1'b0;
      seq_done <= 1'b0;
      seq_ok <= 1'b0;
      ret_valid <= '0;
      if (playing && !train_go) begin
        // the grant fell: the sequence is cut without an error bit and reported failed
        playing = 1'b0;
        seq_done <= 1'b1;
        seq_ok <= 1'b0;
        sequences++;
      end else if (playing) begin
        play_left--;
        if (capture_at.size() > 0 && capture_at[0] == play_length - play_left) begin
          void'(capture_at.pop_front());
          send_returns(sequence_slot, sequence_rank);
        end
        if (play_left == 0) begin
          playing = 1'b0;
          seq_done <= 1'b1;
          seq_ok <= sequences != fail_sequence;
          events[events.size()-1].clean = sequences != fail_sequence;
          if (sequence_slot == `FMP_SLOT_VREF_WRITE)
            for (int c = 0; c < NUM_CHANNELS; c++) if (cfg_ch_en[c]) dram_vref[c][sequence_rank] = play_operand;
          sequences++;
          last_action = cycle;
        end
      end else if (seq_req_valid && !seq_req_ready && !seq_refused && !seq_done) begin
        slot = int'(seq_req_slot);
        if (!train_go) fail($sformatf("sequence of slot %0d requested without go", slot));
        if (!ca_program && (slot < 3 || slot > 8)) fail($sformatf("request of slot %0d", slot));
        if (ca_program && (slot < `FMP_SLOT_CA_ENTER || slot > `FMP_SLOT_CA_EXIT))
          fail($sformatf("request of slot %0d in the CA program", slot));
        if (int'(seq_req_rank) >= NUM_RANKS) fail("request of an absent rank");
        if (!train_go || ref_model.slot_length[slot] == 0 || int'(win_budget) < ref_model.slot_length[slot]) begin
          seq_refused <= 1'b1;
        end else begin
          seq_req_ready <= 1'b1;
          playing = 1'b1;
          sequence_slot = slot;
          sequence_rank = int'(seq_req_rank);
          play_operand = int'(seq_req_operand[7:0]);
          play_length = full_length ? ref_model.slot_length[slot] :
              4 + captures_of(slot) * 3 + $urandom_range(ref_model.slot_length[slot] - 8 - captures_of(slot) * 3, 0);
          play_left = play_length;
          capture_at.delete();
          for (int i = 0; i < captures_of(slot); i++) capture_at.push_back(3 + i * 3 + $urandom_range(2, 0));
          entry.slot = slot;
          entry.rank = sequence_rank;
          entry.clean = 1'b0;
          entry.beats = beat_count + int'(train_beat_valid) - beat_base;
          point_of(slot, sequence_rank, entry.delay, entry.vref);
          for (int c = 0; c < 4; c++) entry.ca_word[c] = ca_phy[c];
          if (slot == `FMP_SLOT_VREF_WRITE) entry.vref = play_operand;
          events.push_back(entry);
          if (first_action < 0) first_action = cycle;
          if (verbose) $display("%0d: slot %0d rank %0d delay %0d vref %0d", cycle, slot, entry.rank, entry.delay, entry.vref);
        end
      end
    end
  end

  // lanes failed and errors raised
  logic [15:0] err_lanes;
  int err_pulses;

  always @(posedge clk) begin
    if (rst_n) begin
      err_lanes <= err_lanes | train_err_set;
      if (err_train) err_pulses <= err_pulses + 1;
    end
  end

  // the sequences a program plays, as the top-level tests build them
  function automatic void expected_events(ref event_t list[$]);
    event_t entry;
    bit rank_taking[2];
    list.delete();
    for (int r = 0; r < 2; r++) begin
      rank_taking[r] = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) if (ref_model.taking[l] && rank_of(l) == r) rank_taking[r] = 1'b1;
    end
    if (ref_model.program_id == 3)
      for (int r = 0; r < NUM_RANKS; r++) begin
        entry.slot = 8;
        entry.rank = r;
        entry.delay = -1;
        entry.vref = -1;
        list.push_back(entry);
      end
    for (int vi = 0; vi < (ref_model.is_2d() ? ref_model.vref_points.size() : 1); vi++) begin
      if (ref_model.program_id == 3)
        for (int r = 0; r < NUM_RANKS; r++) begin
          entry.slot = 7;
          entry.rank = r;
          entry.delay = -1;
          entry.vref = ref_model.vref_points[vi];
          list.push_back(entry);
        end
      foreach (ref_model.delay_points[di])
        for (int r = 0; r < NUM_RANKS; r++) begin
          entry.slot = ref_model.program_slot(ref_model.program_id);
          entry.rank = r;
          entry.delay = rank_taking[r] ? ref_model.delay_points[di] : -1;
          entry.vref = -1;
          if (ref_model.program_id == 2 && rank_taking[r]) entry.vref = ref_model.vref_points[vi];
          if (ref_model.program_id == 3 && rank_taking[r]) entry.vref = ref_model.vref_points[vi];
          list.push_back(entry);
        end
    end
  endfunction

  function automatic string event_text(event_t entry);
    return $sformatf("slot %0d rank %0d delay %0d vref %0d", entry.slot, entry.rank, entry.delay, entry.vref);
  endfunction

  // a window lost after the last restore beat (restore_cut) ends the restore VREF_WRITEs of program 3
  // early: the ones played are a prefix in rank order
  function automatic void check_events(bit aborted, bit lost, bit restore_cut, string what);
    event_t expected[$];
    int sweep;
    int restore_first;
    expected_events(expected);
    sweep = events.size();
    if (ref_model.program_id == 3 && !lost && !(aborted && events.size() == 0)) begin
      restore_first = events.size() - NUM_RANKS;
      if (restore_cut) begin
        restore_first = expected.size();
        if (events.size() < restore_first) begin
          fail($sformatf("%s: %0d sequences before the restore, %0d expected", what, events.size(), restore_first));
          restore_first = events.size();
        end
        if (events.size() - restore_first > NUM_RANKS)
          fail($sformatf("%s: %0d restore sequences", what, events.size() - restore_first));
      end
      if (restore_first < 0) restore_first = 0;
      sweep = restore_first;
      for (int i = restore_first; i < events.size(); i++)
        if (events[i].slot != 7 || events[i].rank != i - restore_first || events[i].vref != ref_model.rank_vref[i-restore_first])
          fail($sformatf("%s: restore sequence %0d %s, expected slot 7 rank %0d vref %0d", what, i - restore_first,
                         event_text(events[i]), i - restore_first, ref_model.rank_vref[i-restore_first]));
    end
    if (!aborted && sweep != expected.size())
      fail($sformatf("%s: %0d sweep sequences, %0d expected", what, sweep, expected.size()));
    for (int i = 0; i < sweep && i < expected.size(); i++)
      if (events[i].slot != expected[i].slot || events[i].rank != expected[i].rank ||
          events[i].delay != expected[i].delay || events[i].vref != expected[i].vref) begin
        fail($sformatf("%s: sequence %0d %s, expected %s", what, i, event_text(events[i]), event_text(expected[i])));
        break;
      end
  endfunction

  // ranks whose restore VREF_WRITE did not end cleanly fail, and keep their restored codes
  function automatic void restore_vref_failures();
    event_t expected[$];
    int index;
    bit failed;
    expected_events(expected);
    for (int r = 0; r < NUM_RANKS; r++) begin
      index = expected.size() + r;
      failed = !(index < events.size() && events[index].slot == `FMP_SLOT_VREF_WRITE && events[index].rank == r &&
                 events[index].clean);
      restore_failed[r] = failed;
      if (!failed) continue;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!ref_model.taking[l] || rank_of(l) != r) continue;
        ref_model.train_err[l] = 1'b1;
        ref_model.results_entry[l][2][`FMP_RESULT_FAIL] = 1'b1;
        ref_model.err_train = 1'b1;
      end
    end
  endfunction

  // Program 3 reports the DRAM VREF of a rank as unknown unless its restore VREF_WRITE ended cleanly.
  // A restore VREF_WRITE is a slot 7 sequence that no beat follows; a lost window plays none.
  function automatic void vref_unknown_expected(bit lost, int saved[2], string what);
    bit restore_clean;
    bit slot8_clean;
    bit sweep_played;
    int beats;
    int value;
    beats = beat_count - beat_base;
    for (int r = 0; r < NUM_RANKS; r++) begin
      restore_clean = 1'b0;
      slot8_clean = 1'b0;
      sweep_played = 1'b0;
      foreach (events[i]) begin
        if (events[i].rank != r) continue;
        if (events[i].slot == `FMP_SLOT_VREF_READ && events[i].clean) slot8_clean = 1'b1;
        if (events[i].slot == `FMP_SLOT_VREF_WRITE && !lost && beats > 0 && events[i].beats == beats && events[i].clean)
          restore_clean = 1'b1;
        if (events[i].slot == `FMP_SLOT_VREF_WRITE && (lost || events[i].beats < beats)) sweep_played = 1'b1;
      end
      if (restore_clean) continue;
      if (lost && !slot8_clean) unknown_slot8++;
      else if (lost && sweep_played) unknown_sweep++;
      else if (!lost) unknown_restore++;
      value = slot8_clean ? saved[r] : 0;
      if (verbose) $display("%0d: %s: rank %0d VREF unknown, reported %0d", cycle, what, r, value);
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!ref_model.taking[l] || rank_of(l) != r) continue;
        ref_model.train_err[l] = 1'b1;
        ref_model.err_train = 1'b1;
        ref_model.results_entry[l][2][`FMP_RESULT_FAIL] = 1'b1;
        ref_model.results_entry[l][2][`FMP_RESULT_VREF_UNKNOWN] = 1'b1;
        ref_model.results_entry[l][2][7:0] = 8'(value);
      end
    end
  endfunction

  function automatic int full_beats();
    int lanes;
    int points;
    lanes = ref_model.taking_count();
    points = ref_model.delay_points.size() * (ref_model.is_2d() ? ref_model.vref_points.size() : 1);
    return points * lanes + lanes + (ref_model.program_id == 2 ? ref_model.vref_points.size() * lanes + lanes : 0);
  endfunction

  // indirect read of the results store
  task automatic ind_read(int index, output logic [`FMP_IND_DATA_W-1:0] data);
    int waited;
    @(negedge clk);
    ind_valid = 1'b1;
    ind_write = 1'b0;
    ind_target = `FMP_IND_RESULTS;
    ind_index = index[`FMP_IND_INDEX_W-1:0];
    waited = 0;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
    end while (!ind_train_done && waited < 64);
    if (!ind_train_done) fail($sformatf("results read of index %0d not done", index));
    data = ind_train_rdata;
    @(negedge clk);
    ind_valid = 1'b0;
  endtask

  // random eyes around random saved codes; a few bits and lanes closed
  function automatic void draw_model(int fsp);
    int middle;
    int half;
    int lane_vref;
    int dram_base[2];
    ref_model = new(NUM_CHANNELS, NUM_RANKS);
    ref_model.rd_slope = $urandom_range(8, 3);
    ref_model.wr_slope = $urandom_range(8, 3);
    for (int r = 0; r < 2; r++) dram_base[r] = $urandom_range(70, 50);
    for (int c = 0; c < 4; c++)
      for (int r = 0; r < 2; r++) begin
        dram_vref[c][r] = dram_base[r] + $urandom_range(2, 0);
        ref_model.dram_vref[c][r] = dram_vref[c][r];
      end
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_vref = $urandom_range(70, 50);
      middle = $urandom_range(140, 100);
      half = $urandom_range(20, 3);
      ref_model.gate_lo[l] = middle - half;
      ref_model.gate_hi[l] = middle + half;
      middle = $urandom_range(140, 100);
      half = $urandom_range(20, 3);
      ref_model.wrlvl_lo[l] = middle - half;
      ref_model.wrlvl_hi[l] = middle + half;
      if ($urandom_range(15, 0) == 0) ref_model.gate_hi[l] = ref_model.gate_lo[l] - 1;
      for (int g = 0; g < 3; g++)
        for (int k = 0; k < 9; k++) pending[fsp][l][g][8*k+:8] = 8'($urandom);
      pending[fsp][l][2][8*`FMP_BYTE_RGATE_FINE+:8] = 8'((ref_model.gate_lo[l] + ref_model.gate_hi[l]) / 2);
      pending[fsp][l][2][8*`FMP_BYTE_WRLVL+:8] = 8'((ref_model.wrlvl_lo[l] + ref_model.wrlvl_hi[l]) / 2);
      pending[fsp][l][2][8*`FMP_BYTE_RD_VREF+:8] = 8'(lane_vref);
      for (int k = 0; k < 9; k++) begin
        middle = $urandom_range(140, 100);
        half = $urandom_range(20, 6);
        ref_model.rd_lo[l*9+k] = middle - half;
        ref_model.rd_hi[l*9+k] = middle + half;
        ref_model.rd_best[l*9+k] = lane_vref + $urandom_range(8, 0) - 4;
        pending[fsp][l][0][8*k+:8] = 8'(middle);
        middle = $urandom_range(140, 100);
        half = $urandom_range(20, 6);
        ref_model.wr_lo[l*9+k] = middle - half;
        ref_model.wr_hi[l*9+k] = middle + half;
        ref_model.wr_best[l*9+k] = dram_base[rank_of(l)] + $urandom_range(8, 0) - 4;
        pending[fsp][l][1][8*k+:8] = 8'(middle);
        if ($urandom_range(60, 0) == 0) ref_model.rd_hi[l*9+k] = ref_model.rd_lo[l*9+k] - 1;
        if ($urandom_range(60, 0) == 0) ref_model.wr_hi[l*9+k] = ref_model.wr_lo[l*9+k] - 1;
      end
      for (int g = 0; g < 3; g++) begin
        active[fsp][l][g] = pending[fsp][l][g];
        phy[l][g] = pending[fsp][l][g];
        ref_model.saved_word[l][g] = pending[fsp][l][g];
      end
      dirty[l] = 1'b0;
    end
  endfunction

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    train_start = 1'b0;
    init_start = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // one program with random settings and a random end
  task automatic one_run(int kind);
    int prog;
    int first;
    int last;
    int step;
    int vfirst;
    int vlast;
    int vstep;
    int cost;
    int limit;
    int fsp;
    int close_seed;
    int dram_expected;
    bit in_window;
    bit aborted;
    bit restore_cut;
    bit expect_run;
    int saved_dram[2];
    logic [15:0] lanes;
    logic [`FMP_IND_DATA_W-1:0] data;
    longint start;
    string what;

    // set up away from the clock edge, where the models update
    @(negedge clk);
    fsp = $urandom_range(NUM_FSP - 1, 0);
    cur_fsp = fsp[`FMP_FSP_W-1:0];
    draw_model(fsp);
    prog = kind == END_REFUSED ? $urandom_range(7, 0) : $urandom_range(4, 0);
    if (prog == `FMP_TRAIN_CA) prog = 6;
    if (vref_lost) prog = 3;
    in_window = kind == END_FREQ || kind == END_WINDOW || kind == END_NO_FIT || $urandom_range(1, 0);
    init_window = !in_window;
    lanes = $urandom_range(3, 0) == 0 ? 16'($urandom) : 16'hffff;
    if (kind != END_REFUSED && lanes[NUM_LANES-1:0] == 0) lanes[0] = 1'b1;
    cfg_ch_en = NUM_CHANNELS'((1 << NUM_CHANNELS) - 1);
    if (NUM_CHANNELS > 1 && $urandom_range(3, 0) == 0) cfg_ch_en[$urandom_range(NUM_CHANNELS - 1, 0)] = 1'b0;
    step = $urandom_range(1, 0) == 0 ? $urandom_range(4, 2) : 1;
    first = $urandom_range(100, 70);
    last = first + step * $urandom_range(40, 12);
    if ($urandom_range(9, 0) == 0) last = first + step * $urandom_range(3, 0);
    if (last > 255) last = 255;
    vstep = $urandom_range(10, 1);
    vfirst = $urandom_range(60, 40);
    vlast = vfirst + vstep * $urandom_range(3, 0);
    cfg_train_range = {8'(step), 8'(last), 8'(first)};
    cfg_train_vref = {8'(vstep), 8'(vlast), 8'(vfirst)};
    cfg_train_program = 3'(prog);
    cfg_train_lanes = lanes;
    for (int s = 0; s < 16; s++) begin
      ref_model.slot_length[s] = s == `FMP_SLOT_VREF_WRITE ? 12 : 24 + $urandom_range(16, 0);
      if (kind == END_REFUSED && $urandom_range(3, 0) == 0) ref_model.slot_length[s] = 0;
      cfg_slot_len[s*16+:16] = 16'(ref_model.slot_length[s]);
    end
    ref_model.select(prog, lanes, cfg_ch_en);
    ref_model.range_start = first;
    ref_model.range_stop = last;
    ref_model.range_step = step;
    ref_model.vref_start = vfirst;
    ref_model.vref_stop = vlast;
    ref_model.vref_step = vstep;
    cost = prog < 5 ? ref_model.cost() : 0;
    window_budget = kind == END_NO_FIT ? cost - 1 - $urandom_range(cost / 4, 0) :
        cost + ($urandom_range(3, 0) == 0 ? 0 : $urandom_range(200, 0));
    full_length = $urandom_range(2, 0) == 0;
    if (window_budget > 65535) window_budget = 65535;
    window_close_at = -1;
    window_close_beats = -1;
    window_close_seq = -1;
    window_close_delay = 0;
    restore_cut = 1'b0;
    restore_failed = '{default: 1'b0};
    window_used = 1'b0;
    windows_opened = 0;
    go_fell_early = 1'b0;
    req_rises = 0;
    fail_sequence = -1;
    freq_sequence = -1;
    reset_sequence = -1;
    sequences = 0;
    events.delete();
    err_lanes = '0;
    err_pulses = 0;
    beats_seen = 0;
    beat_base = beat_count;
    beats_outside = 0;
    writes_clean = 0;
    writes_dirty = 0;
    first_action = -1;
    last_action = -1;

    // the reference's prediction and the end of the run
    expect_run = 1'b1;
    aborted = 1'b0;
    if (ref_model.refused_at_start() || (kind == END_NO_FIT && window_budget < cost)) begin
      ref_model.not_started();
      expect_run = 1'b0;
      if (kind != END_REFUSED) kind = END_NO_FIT;
    end else if (ref_model.taking_count() == 0) begin
      ref_model.not_started();
      ref_model.train_err = '0;
      ref_model.err_train = 1'b0;
      expect_run = 1'b0;
    end else if (kind == END_FSP_MOVED) begin
      ref_model.not_started();
      expect_run = 1'b0;
    end else if (kind == END_WINDOW) begin
      ref_model.run();
      window_close_at = $urandom_range(cost - 1, 1);

      // half of the lost windows close around the last restore beat, drawn apart from $urandom
      close_seed = window_close_at + 7919 * runs;

      // +vref_lost also closes a third of them while slot 8 plays
      if (vref_lost && $urandom_range(2, 0) == 0) begin
        window_close_at = $urandom_range(NUM_RANKS * (ref_model.slot_length[`FMP_SLOT_VREF_READ] + 3), 1);
      end else if ($random(close_seed) & 1) begin
        window_close_at = -1;
        window_close_beats = full_beats() - (($random(close_seed) & 3) == 0 ? 1 : 0);
        window_close_delay = int'($unsigned($random(close_seed)) %
                                  (prog == 3 ? NUM_RANKS * (ref_model.slot_length[`FMP_SLOT_VREF_WRITE] + 3) + 8 : 4));
      end
    end else if (kind == END_SEQ_FAIL || kind == END_FREQ || kind == END_RESET) begin
      ref_model.abort();
      aborted = 1'b1;
      limit = ref_model.sequences(ref_model.program_slot(prog)) * NUM_RANKS;
      if (kind == END_SEQ_FAIL) fail_sequence = $urandom_range(limit - 1, 0) + (prog == 3 ? NUM_RANKS : 0);
      if (kind == END_FREQ) freq_sequence = 1 + $urandom_range(limit - 1, 0) + (prog == 3 ? NUM_RANKS - 1 : 0);

      // +freq_early raises dfi_init_start while slot 8 of program 3 plays, or early in the sweep
      if (kind == END_FREQ && freq_early) freq_sequence = $urandom_range(NUM_RANKS, 1);
      if (kind == END_RESET) reset_sequence = $urandom_range(limit - 1, 0);
    end else begin
      kind = END_CLEAN;
      ref_model.run();
      for (int l = 0; l < NUM_LANES; l++) if (ref_model.taking[l]) lanes_trained += !ref_model.lane_failed[l];
      for (int l = 0; l < NUM_LANES; l++) if (ref_model.taking[l]) lanes_failed += ref_model.lane_failed[l];
    end
    run_kinds[kind]++;
    for (int r = 0; r < 2; r++) begin
      saved_dram[r] = dram_vref[0][r];
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) if (cfg_ch_en[c]) saved_dram[r] = dram_vref[c][r];
    end
    what = $sformatf("run %0d program %0d kind %0d lanes %04h%s", runs, prog, kind, lanes, in_window ? " window" : " init");
    if (verbose) $display("%0d: %s, %0d delay and %0d vref points, cost %0d, budget %0d", cycle, what,
                          ref_model.delay_points.size(), ref_model.vref_points.size(), cost, window_budget);

    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;

    // the set point moves on while the program waits for its window
    if (kind == END_FSP_MOVED) begin
      repeat ($urandom_range(12, 0)) @(negedge clk);
      cur_fsp = `FMP_FSP_W'((fsp + 1) % NUM_FSP);
    end

    // the run, with its abort injected at its sequence
    start = cycle;
    limit = 4 * cost + 2000;
    while (train_busy || train_go || cycle - start < 4) begin
      @(posedge clk);
      #0.1;
      if (freq_sequence >= 0 && sequences >= freq_sequence && !init_start) init_start = 1'b1;
      if (reset_sequence >= 0 && sequences >= reset_sequence) begin
        pulse_reset();
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("%s: did not end within %0d cycles", what, limit));
        break;
      end
    end
    init_start = 1'b0;
    repeat (4) @(posedge clk);

    if (kind == END_RESET) begin
      int beats;
      beats = beats_seen;
      repeat (200) @(posedge clk);
      if (beats_seen != beats || seq_req_valid || train_wr_valid || train_req || train_busy)
        fail($sformatf("%s: activity after reset", what));
      runs++;
      return;
    end

    // a window that closed after the last restore beat leaves a whole run, except for the restore VREF_WRITEs
    // of program 3 that it cut or kept from playing
    if (kind == END_WINDOW) begin
      if (beats_seen == full_beats()) begin
        kind = END_CLEAN;
        restore_cut = go_fell_early;
        if (restore_cut && prog == 3) begin
          restore_vref_failures();
          restore_cuts++;
        end
      end else begin
        ref_model.abort();
        aborted = 1'b1;
      end
    end else if (go_fell_early) begin
      fail($sformatf("%s: the window closed before the program ended, budget %0d, cost %0d", what, window_budget, cost));
    end

    // results
    if (prog == 3 && expect_run) vref_unknown_expected(kind == END_WINDOW, saved_dram, what);
    if (beats_outside > 0) fail($sformatf("%s: %0d beats without go", what, beats_outside));
    if (err_lanes !== ref_model.train_err)
      fail($sformatf("%s: failed lanes %04h, expected %04h", what, err_lanes, ref_model.train_err));
    if ((err_pulses > 0) != ref_model.err_train) fail($sformatf("%s: %0d training error pulses", what, err_pulses));
    if (!expect_run) begin
      if (kind != END_NO_FIT && kind != END_FSP_MOVED && req_rises != 0) fail($sformatf("%s: window requested for a program refused at START", what));
      if (events.size() != 0 || beats_seen != 0 || writes_clean + writes_dirty != 0)
        fail($sformatf("%s: %0d sequences, %0d beats, %0d writes of a program not started", what, events.size(),
                       beats_seen, writes_clean + writes_dirty));
      runs++;
      return;
    end
    check_events(aborted, kind == END_WINDOW, restore_cut, what);
    if (kind != END_WINDOW && first_action >= 0 && last_action - first_action + 1 > cost)
      fail($sformatf("%s: ran %0d cycles, cost %0d", what, last_action - first_action + 1, cost));
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!ref_model.taking[l]) continue;
      for (int k = 0; k < 3; k++) begin
        ind_read(fsp * 64 + l * 4 + k, data);

        if (data[71:0] !== ref_model.results_entry[l][k])
          fail($sformatf("%s: results lane %0d word %0d %h, expected %h", what, l, k, data[71:0],
                         ref_model.results_entry[l][k]));

        // a VREF not marked unknown is the one the DRAM model holds
        if (prog == 3 && k == 2 && !data[`FMP_RESULT_VREF_UNKNOWN])
          for (int c = 0; c < NUM_CHANNELS; c++)
            if (cfg_ch_en[c] && dram_vref[c][rank_of(l)] != int'(data[7:0]))
              fail($sformatf("%s: lane %0d reports DRAM VREF %0d, channel %0d holds %0d", what, l, data[7:0], c,
                             dram_vref[c][rank_of(l)]));
      end
    end
    for (int l = 0; l < NUM_LANES; l++)
      for (int g = 0; g < 3; g++) begin
        if (kind == END_WINDOW) begin
          if (ref_model.taking[l] && pending[fsp][l][g] !== ref_model.saved_word[l][g])
            fail($sformatf("%s: pending lane %0d group %0d %h after a lost window, saved %h", what, l, g,
                           pending[fsp][l][g], ref_model.saved_word[l][g]));
          continue;
        end
        if (pending[fsp][l][g] !== ref_model.word_after(l, g) || active[fsp][l][g] !== ref_model.word_after(l, g) ||
            phy[l][g] !== ref_model.word_after(l, g))
          fail($sformatf("%s: lane %0d group %0d pending %h active %h PHY %h, expected %h", what, l, g,
                         pending[fsp][l][g], active[fsp][l][g], phy[l][g], ref_model.word_after(l, g)));
      end
    if (kind == END_WINDOW) begin
      for (int l = 0; l < NUM_LANES; l++)
        if (ref_model.taking[l] && !dirty[l]) fail($sformatf("%s: lane %0d not dirty after a lost window", what, l));
    end else begin
      if (writes_dirty != 0) fail($sformatf("%s: %0d dirty writes", what, writes_dirty));
      if (prog == 3)
        for (int r = 0; r < NUM_RANKS; r++) begin
          // the model's DRAM keeps the last sweep VREF when the restore VREF_WRITE is cut
          dram_expected = restore_failed[r] ? ref_model.vref_points[$] : ref_model.rank_vref[r];
          for (int c = 0; c < NUM_CHANNELS; c++)
            if (cfg_ch_en[c] && dram_vref[c][r] != dram_expected)
              fail($sformatf("%s: DRAM VREF channel %0d rank %0d %0d, expected %0d", what, c, r, dram_vref[c][r],
                             dram_expected));
        end
    end
    runs++;
  endtask

  // CA training: the expected sweep, edges, result words and results, written from the
  // interface specification
  bit ca_taking[4];
  int ca_taking_count;
  int ca_offsets[$];
  logic [GROUP_W-1:0] ca_saved[4];
  logic [GROUP_W-1:0] ca_result[4];
  logic [GROUP_W-1:0] ca_cs_base[4];
  int ca_left[4][9];
  int ca_right[4][9];
  bit ca_seen[4][9];
  bit ca_failed[4];
  int ca_runs_done[8];
  int ca_channels_failed;
  int ca_unknown_runs;
  int ca_exit_cuts;
  int ca_clamped;

  function automatic int clamp_code(int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  // code k of channel c at sweep point p
  function automatic int ca_point_code(bit relative, int c, int k, int p);
    if (relative) return clamp_code(int'(ca_saved[c][8*k+:8]) + ca_offsets[p]);
    return ca_offsets[p];
  endfunction

  // beat of a CA sweep point and of a CS sweep point
  function automatic logic [GROUP_W-1:0] ca_sweep_word(bit relative, int c, int p);
    logic [GROUP_W-1:0] word;
    word = ca_saved[c];
    for (int k = 0; k < `FMP_CA_BITS; k++) word[8*k+:8] = 8'(ca_point_code(relative, c, k, p));
    return word;
  endfunction

  function automatic logic [GROUP_W-1:0] cs_sweep_word(bit relative, int c, int p);
    logic [GROUP_W-1:0] word;
    word = ca_cs_base[c];
    for (int r = 0; r < NUM_RANKS; r++)
      word[8*(`FMP_CA_CS0 + r)+:8] = 8'(ca_point_code(relative, c, `FMP_CA_CS0 + r, p));
    return word;
  endfunction

  function automatic void ca_record(int c, int k, int value);
    if (!ca_seen[c][k]) ca_left[c][k] = value;
    ca_right[c][k] = value;
    ca_seen[c][k] = 1'b1;
  endfunction

  // both sweeps and the result word of every taking channel
  function automatic void ca_predict(bit relative);
    logic [GROUP_W-1:0] word;
    bit pass;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < 9; k++) begin
        ca_seen[c][k] = 1'b0;
        ca_left[c][k] = 0;
        ca_right[c][k] = 0;
      end
      ca_result[c] = ca_saved[c];
      ca_cs_base[c] = ca_saved[c];
      ca_failed[c] = 1'b0;
      if (!ca_taking[c]) continue;

      // a CA bit passes at a point when it is right on every rank
      foreach (ca_offsets[p]) begin
        word = ca_sweep_word(relative, c, p);
        for (int i = 0; i < `FMP_CA_BITS; i++) begin
          pass = 1'b1;
          for (int r = 0; r < NUM_RANKS; r++) pass &= ca_bit_ok(c, r, i, word);
          if (pass) ca_record(c, i, int'(word[8*i+:8]));
        end
      end
      pass = 1'b1;
      for (int i = 0; i < `FMP_CA_BITS; i++) pass &= ca_seen[c][i];
      if (pass)
        for (int i = 0; i < `FMP_CA_BITS; i++) ca_cs_base[c][8*i+:8] = 8'((ca_left[c][i] + ca_right[c][i]) / 2);

      // a CS code passes when all seven bits are right on its rank
      foreach (ca_offsets[p]) begin
        word = cs_sweep_word(relative, c, p);
        for (int r = 0; r < NUM_RANKS; r++) begin
          pass = 1'b1;
          for (int i = 0; i < `FMP_CA_BITS; i++) pass &= ca_bit_ok(c, r, i, word);
          if (pass) ca_record(c, `FMP_CA_CS0 + r, int'(word[8*(`FMP_CA_CS0 + r)+:8]));
        end
      end
      for (int k = 0; k < `FMP_CA_BITS + NUM_RANKS; k++) ca_failed[c] |= !ca_seen[c][k];
      if (!ca_failed[c])
        for (int k = 0; k < `FMP_CA_BITS + NUM_RANKS; k++) ca_result[c][8*k+:8] = 8'((ca_left[c][k] + ca_right[c][k]) / 2);
    end
  endfunction

  // the specification's cost of program 5
  function automatic int ca_cost();
    int s10;
    int s11;
    int s12;
    int d;
    s10 = ref_model.slot_length[`FMP_SLOT_CA_ENTER] + 3;
    s11 = ref_model.slot_length[`FMP_SLOT_CA_PATTERN] + 3;
    s12 = ref_model.slot_length[`FMP_SLOT_CA_EXIT] + 3;
    d = ca_offsets.size();
    return NUM_RANKS * s10 + 2 * d * (ca_taking_count + NUM_RANKS * s11 + 8) + ca_taking_count + 8 + NUM_RANKS * s12;
  endfunction

  // eyes around the saved codes, a few bits closed, a few eyes against a range end
  function automatic void draw_ca_model(int fsp, bit relative, int span, int first, int last);
    int middle;
    int half;
    int shift;
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < 9; k++) ca_saved[c][8*k+:8] = 8'($urandom);
      for (int r = 0; r < 2; r++) begin
        middle = $urandom_range(last, first);
        half = $urandom_range(20, 8);
        if (relative) half = $urandom_range(span + 2, 1);
        cs_lo[c][r] = middle - half;
        cs_hi[c][r] = middle + half;
        if (r < NUM_RANKS) ca_saved[c][8*(`FMP_CA_CS0 + r)+:8] = 8'(middle + (relative ? $urandom_range(2, 0) - 1 : 0));
      end
      for (int i = 0; i < `FMP_CA_BITS; i++) begin
        middle = $urandom_range(last, first);
        if (relative && $urandom_range(9, 0) == 0) middle = $urandom_range(1, 0) ? $urandom_range(3, 0) : 255 - $urandom_range(3, 0);
        ca_saved[c][8*i+:8] = 8'(middle);
        for (int r = 0; r < 2; r++) begin
          half = relative ? $urandom_range(span, 1) : $urandom_range(20, 4);
          shift = relative ? $urandom_range(3, 0) - 1 : $urandom_range(6, 0) - 3;
          ca_lo[c][r][i] = middle + shift - half;
          ca_hi[c][r][i] = middle + shift + half;
          if ($urandom_range(80, 0) == 0) ca_hi[c][r][i] = ca_lo[c][r][i] - 1;
        end
      end
      ca_pending[fsp][c] = ca_saved[c];
      ca_active[fsp][c] = ca_saved[c];
      ca_phy[c] = ca_saved[c];
      ca_dirty[c] = 1'b0;
      ca_beats[c] = 0;
    end
  endfunction

  function automatic int ca_event_rank(int index);
    return index % NUM_RANKS;
  endfunction

  // sequences in order, and the CA word at the PHY at every pattern
  function automatic void ca_check_events(bit relative, bit full, string what);
    int index;
    int points;
    logic [GROUP_W-1:0] word;
    points = ca_offsets.size();
    index = 0;
    for (int i = 0; i < events.size(); i++) begin
      int slot;
      int rank;
      if (i < NUM_RANKS) slot = `FMP_SLOT_CA_ENTER;
      else if (i < NUM_RANKS + 2 * points * NUM_RANKS) slot = `FMP_SLOT_CA_PATTERN;
      else slot = `FMP_SLOT_CA_EXIT;
      rank = i % NUM_RANKS;
      if (events[i].slot != slot || events[i].rank != rank) begin
        fail($sformatf("%s: sequence %0d slot %0d rank %0d, expected slot %0d rank %0d", what, i, events[i].slot,
                       events[i].rank, slot, rank));
        return;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!ca_taking[c]) continue;
        if (slot == `FMP_SLOT_CA_PATTERN) begin
          index = (i - NUM_RANKS) / NUM_RANKS;
          word = index < points ? ca_sweep_word(relative, c, index) : cs_sweep_word(relative, c, index - points);
        end else if (slot == `FMP_SLOT_CA_ENTER) begin
          word = ca_saved[c];
        end else begin
          word = ca_result[c];
          if (!full) word = ca_saved[c];
        end
        if (events[i].ca_word[c] !== word) begin
          fail($sformatf("%s: sequence %0d slot %0d rank %0d, channel %0d CA word %h, expected %h", what, i, slot,
                         rank, c, events[i].ca_word[c], word));
          return;
        end
      end
    end
    if (full && events.size() != 2 * NUM_RANKS + 2 * points * NUM_RANKS)
      fail($sformatf("%s: %0d sequences, expected %0d", what, events.size(), 2 * NUM_RANKS + 2 * points * NUM_RANKS));
  endfunction

  // one CA training run
  task automatic ca_run(int kind);
    int fsp;
    int first;
    int last;
    int step;
    int span;
    int cost;
    int limit;
    int points;
    int exits_clean;
    int exits_played;
    int failed_count;
    bit relative;
    bit in_window;
    bit expect_run;
    bit aborted;
    bit unknown;
    bit sweep_cut;
    bit expect_clean;
    logic [15:0] lanes;
    logic [15:0] expect_err;
    logic [GROUP_W-1:0] expected_word;
    logic [GROUP_W-1:0] results[3];
    logic [`FMP_IND_DATA_W-1:0] data;
    longint start;
    string what;

    @(negedge clk);
    fsp = $urandom_range(NUM_FSP - 1, 0);
    cur_fsp = fsp[`FMP_FSP_W-1:0];
    draw_model(fsp);
    ca_program = 1'b1;
    relative = $urandom_range(1, 0);
    in_window = kind != END_CLEAN || relative || $urandom_range(1, 0);
    init_window = !in_window;
    lanes = $urandom_range(2, 0) == 0 ? 16'($urandom) : 16'hffff;
    cfg_ch_en = NUM_CHANNELS'((1 << NUM_CHANNELS) - 1);
    if (NUM_CHANNELS > 1 && $urandom_range(3, 0) == 0) cfg_ch_en[$urandom_range(NUM_CHANNELS - 1, 0)] = 1'b0;
    ca_taking_count = 0;
    for (int c = 0; c < 4; c++) begin
      ca_taking[c] = c < NUM_CHANNELS && cfg_ch_en[c] && lanes[c*2*NUM_RANKS+:2*NUM_RANKS] != 0;
      ca_taking_count += ca_taking[c];
    end

    // sweep grid: TRAIN_RANGE, or SPAN taps either side in steps of STEP
    step = $urandom_range(3, 0) == 0 ? $urandom_range(4, 2) : 1;
    first = $urandom_range(100, 70);
    last = first + step * $urandom_range(40, 12);
    if ($urandom_range(9, 0) == 0) last = first + step * $urandom_range(3, 0);
    if (last > 255) last = 255;
    span = $urandom_range(3, 0) == 0 ? $urandom_range(20, 0) : $urandom_range(8, 2);
    cfg_ca_span = 8'(span);
    cfg_ca_step = 4'($urandom_range(3, 0) == 0 ? $urandom_range(15, 0) : $urandom_range(2, 1));
    if ($urandom_range(15, 0) == 0) begin
      cfg_ca_span = 8'($urandom_range(255, 200));
      cfg_ca_step = 4'($urandom_range(15, 8));
    end
    ca_offsets.delete();
    if (relative)
      for (int o = -int'(cfg_ca_span); o <= int'(cfg_ca_span); o += (cfg_ca_step == 0 ? 1 : int'(cfg_ca_step))) ca_offsets.push_back(o);
    else
      for (int v = first; v <= last; v += step) ca_offsets.push_back(v);
    points = ca_offsets.size();
    draw_ca_model(fsp, relative, span, first, last);
    cfg_train_range = {8'(step), 8'(last), 8'(first)};
    cfg_train_vref = {8'($urandom_range(10, 1)), 8'($urandom), 8'($urandom)};
    cfg_train_program = 3'(`FMP_TRAIN_CA);
    cfg_train_lanes = lanes;
    train_relative = relative;
    for (int s = 0; s < 16; s++) begin
      ref_model.slot_length[s] = 24 + $urandom_range(16, 0);
      cfg_slot_len[s*16+:16] = 16'(ref_model.slot_length[s]);
    end
    if (kind == END_REFUSED) begin
      int zero_slot;
      zero_slot = `FMP_SLOT_CA_ENTER + $urandom_range(2, 0);
      ref_model.slot_length[zero_slot] = 0;
      cfg_slot_len[zero_slot*16+:16] = '0;
    end
    ref_model.select(`FMP_TRAIN_CA, lanes, cfg_ch_en);
    cost = ca_cost();
    window_budget = kind == END_NO_FIT ? cost - 1 - ($urandom_range(1, 0) ? 0 : $urandom_range(cost / 4, 0)) :
        cost + ($urandom_range(2, 0) == 0 ? 0 : $urandom_range(200, 0));
    full_length = $urandom_range(2, 0) == 0;
    if (window_budget > 65535) window_budget = 65535;
    window_close_at = -1;
    window_close_beats = -1;
    window_close_seq = -1;
    window_close_delay = 0;
    window_used = 1'b0;
    windows_opened = 0;
    go_fell_early = 1'b0;
    req_rises = 0;
    fail_sequence = -1;
    freq_sequence = -1;
    reset_sequence = -1;
    sequences = 0;
    events.delete();
    err_lanes = '0;
    err_pulses = 0;
    beats_seen = 0;
    beat_base = beat_count;
    beats_outside = 0;
    writes_clean = 0;
    writes_dirty = 0;
    ca_writes_clean = 0;
    ca_writes_dirty = 0;
    first_action = -1;
    last_action = -1;
    ca_predict(relative);
    failed_count = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) failed_count += ca_taking[c] && ca_failed[c];
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int k = 0; k < 9; k++)
        if (relative && ca_taking[c] && (int'(ca_saved[c][8*k+:8]) < span || int'(ca_saved[c][8*k+:8]) > 255 - span)) ca_clamped++;

    // the end of the run
    expect_run = ca_taking_count > 0 && kind != END_REFUSED && kind != END_NO_FIT && kind != END_FSP_MOVED;
    if (ca_taking_count == 0 && kind != END_RESET) kind = END_CLEAN;
    if (kind == END_WINDOW) begin
      case ($urandom_range(3, 0))
        0: window_close_at = $urandom_range(cost - 1, 1);
        1, 2: begin
          window_close_seq = NUM_RANKS + 2 * points * NUM_RANKS - 1 + $urandom_range(NUM_RANKS, 0);
          window_close_delay = $urandom_range(ref_model.slot_length[`FMP_SLOT_CA_EXIT] + 6, 0);
        end
        default: begin
          window_close_seq = $urandom_range(NUM_RANKS + 2 * points * NUM_RANKS, 0);
          window_close_delay = $urandom_range(40, 0);
        end
      endcase
    end
    limit = NUM_RANKS + 2 * points * NUM_RANKS;
    if (kind == END_SEQ_FAIL) fail_sequence = $urandom_range(limit - 1, 0);
    if (kind == END_FREQ) freq_sequence = $urandom_range(limit - 1, 1);
    if (kind == END_RESET) reset_sequence = $urandom_range(limit - 1, 0);
    ca_runs_done[kind]++;
    what = $sformatf("run %0d CA program kind %0d lanes %04h%s%s, %0d points", runs, kind, lanes,
                     relative ? " relative" : " absolute", in_window ? " window" : " init", points);
    if (verbose) $display("%0d: %s, cost %0d, budget %0d, %0d of %0d channels fail", cycle, what, cost, window_budget,
                          failed_count, ca_taking_count);

    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    if (kind == END_FSP_MOVED) begin
      repeat ($urandom_range(12, 0)) @(negedge clk);
      cur_fsp = `FMP_FSP_W'((fsp + 1) % NUM_FSP);
    end

    start = cycle;
    limit = 4 * cost + 2000;
    while (train_busy || train_go || cycle - start < 4) begin
      @(posedge clk);
      #0.1;
      if (freq_sequence >= 0 && sequences >= freq_sequence && !init_start) init_start = 1'b1;
      if (reset_sequence >= 0 && sequences >= reset_sequence) begin
        pulse_reset();
        break;
      end
      if (cycle - start > limit) begin
        fail($sformatf("%s: did not end within %0d cycles", what, limit));
        break;
      end
    end
    init_start = 1'b0;
    repeat (4) @(posedge clk);
    ca_program = 1'b0;
    train_relative = 1'b0;

    if (kind == END_RESET) begin
      int beats;
      beats = beats_seen;
      repeat (200) @(posedge clk);
      if (beats_seen != beats || seq_req_valid || train_wr_valid || train_req || train_busy)
        fail($sformatf("%s: activity after reset", what));
      if (train_clean) fail($sformatf("%s: clean after a reset", what));
      runs++;
      return;
    end

    // outcome: a window lost before every exit played leaves the ranks in training
    exits_clean = 0;
    exits_played = 0;
    foreach (events[i])
      if (events[i].slot == `FMP_SLOT_CA_EXIT) begin
        exits_played++;
        exits_clean += events[i].clean;
      end
    // a window lost before the restore beat reached the PHY ends the program as an abort; one lost
    // later, also before the first exit was shown, keeps the edges
    aborted = kind == END_SEQ_FAIL || kind == END_FREQ;
    unknown = expect_run && exits_clean != NUM_RANKS;
    sweep_cut = aborted || (kind == END_WINDOW && beats_seen != ca_taking_count * (2 * points + 1));
    if (kind == END_WINDOW && unknown) ca_unknown_runs++;
    if (kind == END_WINDOW && unknown && exits_played > 0) ca_exit_cuts++;
    if (kind != END_WINDOW && go_fell_early)
      fail($sformatf("%s: the window closed before the program ended, budget %0d, cost %0d", what, window_budget, cost));
    if (beats_outside > 0) fail($sformatf("%s: %0d beats without go", what, beats_outside));

    // errors
    expect_err = '0;
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (ca_taking[c] && (!expect_run || aborted || unknown || ca_failed[c])) expect_err[c*2*NUM_RANKS] = 1'b1;
    if (err_lanes !== expect_err) fail($sformatf("%s: failed lanes %04h, expected %04h", what, err_lanes, expect_err));
    if ((err_pulses > 0) != (expect_err != 0)) fail($sformatf("%s: %0d training error pulses", what, err_pulses));
    expect_clean = expect_run && !aborted && !unknown && expect_err == 0;
    if (train_clean !== expect_clean) fail($sformatf("%s: train_clean %b, expected %b", what, train_clean, expect_clean));

    if (!expect_run) begin
      if (kind == END_REFUSED && req_rises != 0) fail($sformatf("%s: window requested for a program refused at START", what));
      if (events.size() != 0 || beats_seen != 0 || writes_clean + writes_dirty + ca_writes_clean + ca_writes_dirty != 0)
        fail($sformatf("%s: %0d sequences, %0d beats, %0d writes of a program not started", what, events.size(),
                       beats_seen, writes_clean + writes_dirty + ca_writes_clean + ca_writes_dirty));
      runs++;
      return;
    end
    if (writes_clean + writes_dirty != 0) fail($sformatf("%s: %0d lane writes", what, writes_clean + writes_dirty));

    // sequences and the PHY's words at them; the window fit bounds the time used
    if (!aborted && !unknown) ca_check_events(relative, 1'b1, what);
    if (kind == END_CLEAN && first_action >= 0 && last_action - first_action + 1 > cost)
      fail($sformatf("%s: ran %0d cycles, cost %0d", what, last_action - first_action + 1, cost));
    if (aborted) begin
      for (int i = 0; i < events.size(); i++)
        if (events[i].slot == `FMP_SLOT_CA_EXIT) begin
          for (int c = 0; c < NUM_CHANNELS; c++)
            if (ca_taking[c] && events[i].ca_word[c] !== ca_saved[c])
              fail($sformatf("%s: exit after an abort with channel %0d at %h, saved %h", what, c, events[i].ca_word[c], ca_saved[c]));
        end
      if (exits_played != NUM_RANKS) fail($sformatf("%s: %0d exits after an abort", what, exits_played));
    end

    // results, code words and the PHY
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!ca_taking[c]) begin
        if (ca_pending[fsp][c] !== ca_saved[c] || ca_phy[c] !== ca_saved[c] || ca_beats[c] != 0)
          fail($sformatf("%s: channel %0d not taking, yet changed", what, c));
        continue;
      end
      results[0] = '0;
      results[1] = '0;
      results[2] = '0;
      for (int k = 0; k < 9; k++) begin
        if (sweep_cut || !ca_seen[c][k]) continue;
        results[0][8*k+:8] = 8'(ca_left[c][k]);
        results[1][8*k+:8] = 8'(ca_right[c][k]);
      end
      results[2][`FMP_RESULT_PROG_LSB+:`FMP_TRAIN_PROG_W] = `FMP_TRAIN_CA;
      results[2][`FMP_RESULT_FAIL] = sweep_cut || unknown || ca_failed[c];
      results[2][`FMP_RESULT_CA_UNKNOWN] = unknown;
      for (int k = 0; k < 3; k++) begin
        ind_read(fsp * 64 + c * 2 * NUM_RANKS * 4 + k, data);
        if (data[71:0] !== results[k])
          fail($sformatf("%s: results channel %0d word %0d %h, expected %h", what, c, k, data[71:0], results[k]));
      end
      expected_word = (sweep_cut || ca_failed[c]) ? ca_saved[c] : ca_result[c];
      if (unknown) begin
        if (ca_pending[fsp][c] !== ca_saved[c] || !ca_dirty[c])
          fail($sformatf("%s: channel %0d pending %h dirty %b with a rank left in training, saved %h", what, c,
                         ca_pending[fsp][c], ca_dirty[c], ca_saved[c]));
        if (exits_played > 0 && ca_phy[c] !== expected_word)
          fail($sformatf("%s: channel %0d PHY %h at the exits, expected %h", what, c, ca_phy[c], expected_word));
      end else if (ca_pending[fsp][c] !== expected_word || ca_active[fsp][c] !== expected_word ||
                   ca_phy[c] !== expected_word || ca_dirty[c]) begin
        fail($sformatf("%s: channel %0d pending %h active %h PHY %h dirty %b, expected %h", what, c,
                       ca_pending[fsp][c], ca_active[fsp][c], ca_phy[c], ca_dirty[c], expected_word));
      end
      if (kind == END_CLEAN) ca_channels_failed += ca_failed[c];
    end
    if (unknown ? (ca_writes_dirty != ca_taking_count || ca_writes_clean != 0) :
        (ca_writes_clean != ca_taking_count || ca_writes_dirty != 0))
      fail($sformatf("%s: %0d clean and %0d dirty CA writes", what, ca_writes_clean, ca_writes_dirty));
    runs++;
  endtask

  initial begin
    int iterations;
    int kind;
    int ca_percent;
    if (!$value$plusargs("runs=%d", iterations)) iterations = 60;
    verbose = $test$plusargs("verbose");
    freq_early = $test$plusargs("freq_early");
    vref_lost = $test$plusargs("vref_lost");
    ca_percent = (freq_early || vref_lost) ? 0 : 20;
    if ($test$plusargs("ca")) ca_percent = 100;
    if ($test$plusargs("no_ca")) ca_percent = 0;
    train_relative = 1'b0;
    cfg_ca_span = 8'd4;
    cfg_ca_step = 4'd1;
    cfg_ch_en = '1;
    cfg_train_range = '0;
    cfg_train_vref = '0;
    cfg_train_program = '0;
    cfg_train_lanes = '0;
    cfg_slot_len = '0;
    train_start = 1'b0;
    cur_fsp = '0;
    init_window = 1'b1;
    init_start = 1'b0;
    ind_valid = 1'b0;
    ind_write = 1'b0;
    ind_target = '0;
    ind_index = '0;
    ret_req = '0;
    ret_rank = '0;
    ret_kind = '0;
    ret_center = '0;
    ret_expected = '0;
    for (int f = 0; f < 4; f++)
      for (int l = 0; l < 16; l++)
        for (int g = 0; g < 3; g++) word_valid[f][l][g] = 1'b0;
    ref_model = new(NUM_CHANNELS, NUM_RANKS);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    for (int i = 0; i < iterations && errors < 20; i++) begin
      kind = $urandom_range(99, 0);
      if (kind < 45) kind = END_CLEAN;
      else if (kind < 55) kind = END_SEQ_FAIL;
      else if (kind < 63) kind = END_FREQ;
      else if (kind < 71) kind = END_RESET;
      else if (kind < 79) kind = END_WINDOW;
      else if (kind < 89) kind = END_NO_FIT;
      else if (kind < 95 || NUM_FSP < 2) kind = END_REFUSED;
      else kind = END_FSP_MOVED;
      if (freq_early) kind = END_FREQ;
      if (vref_lost) kind = END_WINDOW;
      if (ca_percent == 100 && $urandom_range(3, 0) == 0) kind = END_WINDOW;
      if (int'($urandom_range(99, 0)) < ca_percent) ca_run(kind);
      else one_run(kind);
      repeat ($urandom_range(20, 2)) @(posedge clk);
    end
    $display("%0d runs: %0d clean, %0d sequence failures, %0d frequency changes, %0d resets, %0d lost windows, %0d not fitting, %0d refused, %0d set point moved",
             runs, run_kinds[0], run_kinds[1], run_kinds[2], run_kinds[3], run_kinds[4], run_kinds[5], run_kinds[6],
             run_kinds[7]);
    $display("clean runs: %0d lanes trained, %0d failed, %0d restores of program 3 cut by the window", lanes_trained,
             lanes_failed, restore_cuts);
    $display("ranks with the DRAM VREF unknown: %0d lost before slot 8 returned, %0d lost after a sweep VREF_WRITE, %0d restores not clean",
             unknown_slot8, unknown_sweep, unknown_restore);
    $display("CA runs: %0d clean, %0d sequence failures, %0d frequency changes, %0d resets, %0d lost windows, %0d not fitting, %0d refused, %0d set point moved",
             ca_runs_done[0], ca_runs_done[1], ca_runs_done[2], ca_runs_done[3], ca_runs_done[4], ca_runs_done[5],
             ca_runs_done[6], ca_runs_done[7]);
    $display("CA runs: %0d channels failed in clean runs, %0d lost windows left a rank in training (%0d during the exits), %0d codes near a range end",
             ca_channels_failed, ca_unknown_runs, ca_exit_cuts, ca_clamped);
    if (ca_percent == 100 && (ca_runs_done[END_CLEAN] == 0 || ca_unknown_runs == 0 || ca_exit_cuts == 0))
      fail("a case of the CA program was not reached");
    if (vref_lost && (unknown_slot8 == 0 || unknown_sweep == 0 || unknown_restore == 0))
      fail("a case of the unknown DRAM VREF was not reached");
    if (errors == 0) $display("TEST PASSED tb_train_seq");
    else $display("TEST FAILED tb_train_seq: %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 3000000;
    wait (cycle > limit);
    $display("TEST FAILED tb_train_seq: watchdog after %0d cycles", limit);
    $finish;
  end

endmodule
