`timescale 1ns / 1ps
`include "fmp_defs.vh"

module tb_code_file;

`ifdef FMP_BUILD_SMALL
  localparam int NumChannels = 1;
  localparam int NumRanks = 1;
  localparam int NumFsp = 2;
`else
  localparam int NumChannels = 4;
  localparam int NumRanks = 2;
  localparam int NumFsp = 4;
`endif
  localparam int NumLanes = NumChannels * NumRanks * `FMP_BYTES_PER_CH;
  localparam int Groups = `FMP_NUM_GROUPS;
  localparam int GuardGroups = `FMP_GUARD_W;
  localparam int Codes = `FMP_CODES_PER_GROUP;
  localparam int QueueEntries = 16;
  localparam int LaneBudget = Groups + `FMP_APPLY_DRAIN;
  localparam int CaBudget = 1 + `FMP_APPLY_DRAIN;
  // word slots of a lane: RD, WR, BYTE, and CA at the first lane of each channel
  localparam int Slots = Groups + 1;
  localparam int CaGroup = int'(`FMP_GROUP_CA);
  localparam int LanesPerChannel = NumRanks * `FMP_BYTES_PER_CH;
  localparam int NumUnits = NumLanes + NumChannels;
  // cycles from a lane's start, where the budget is sampled, to its first beat
  localparam int StartToBeat = 3;
  localparam int MaxBatchCycles = 56;
  // a window may hold the code bus for this many cycles from batch_start
  localparam int WindowCycles = 64;
  // latest first beat after batch_start, with a landing to finish first
  localparam int FirstBeatLimit = 6;
  localparam int HistoryDepth = 1 << 16;

  localparam int SrcRdc = int'(`FMP_SRC_RDC);
  localparam int SrcOsc = int'(`FMP_SRC_OSC);
  localparam int SrcVref = int'(`FMP_SRC_VREF);
  localparam int VrefCode = `FMP_VREF_CODE;
  localparam int SrcTrain = int'(`FMP_SRC_TRAIN);
  localparam int SrcApb = int'(`FMP_SRC_APB);
  // a dirtying training write lands as a code write under a source of its own
  localparam int SrcTrainDirty = 5;
  localparam int TargetPending = int'(`FMP_IND_CODE_PENDING);
  localparam int TargetActive = int'(`FMP_IND_CODE_ACTIVE);
  localparam int AllOnes = 'hffff;

  typedef logic [`FMP_GROUP_W-1:0] word_t;

  typedef struct {
    int source;
    int fsp;
    int lane;
    int group;
    word_t data;
    logic [Codes-1:0] touched;
    logic [Codes-1:0] cancel;
    bit dirty;
    bit merged;
  } entry_t;

  typedef struct {
    bit is_read;
    int target;
    int fsp;
    int lane;
    int group;
    word_t data;
    logic [Codes-1:0] mask;
  } ind_item_t;

  typedef struct {
    int source;
    int lane;
    int group;
    logic [Codes-1:0] mask;
    logic [Codes-1:0] sat;
    logic [`FMP_DELTA_VEC_W-1:0] applied;
    bit stale;
    bit cancel;
    bit merged;
  } response_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.39 clk = ~clk;

  // dut ports
  logic [`FMP_FSP_W-1:0] cur_fsp;
  logic fsp_reload;
  logic [NumFsp-1:0] fsp_valid;
  logic ind_valid;
  logic ind_write;
  logic [`FMP_IND_TARGET_W-1:0] ind_target;
  logic [`FMP_IND_INDEX_W-1:0] ind_index;
  logic [`FMP_IND_DATA_W-1:0] ind_wdata;
  logic [Codes-1:0] ind_mask;
  logic ind_code_done;
  logic [`FMP_IND_DATA_W-1:0] ind_code_rdata;
  logic rdc_delta_valid;
  logic rdc_delta_ready;
  logic [`FMP_FSP_W-1:0] rdc_delta_fsp;
  logic [`FMP_LANE_W-1:0] rdc_delta_lane;
  logic [`FMP_GROUP_SEL_W-1:0] rdc_delta_group;
  logic [`FMP_DELTA_VEC_W-1:0] rdc_delta_step;
  logic osc_delta_valid;
  logic osc_delta_ready;
  logic [`FMP_FSP_W-1:0] osc_delta_fsp;
  logic [`FMP_LANE_W-1:0] osc_delta_lane;
  logic [`FMP_GROUP_SEL_W-1:0] osc_delta_group;
  logic [`FMP_DELTA_VEC_W-1:0] osc_delta_step;
  logic vref_delta_valid;
  logic vref_delta_ready;
  logic [`FMP_FSP_W-1:0] vref_delta_fsp;
  logic [`FMP_LANE_W-1:0] vref_delta_lane;
  logic [`FMP_GROUP_SEL_W-1:0] vref_delta_group;
  logic [`FMP_DELTA_VEC_W-1:0] vref_delta_step;
  logic train_wr_valid;
  logic train_wr_ready;
  logic [`FMP_FSP_W-1:0] train_wr_fsp;
  logic [`FMP_LANE_W-1:0] train_wr_lane;
  logic [`FMP_GROUP_SEL_W-1:0] train_wr_group;
  logic [`FMP_GROUP_W-1:0] train_wr_data;
  logic train_wr_dirty;
  logic train_rd_valid;
  logic [`FMP_LANE_W-1:0] train_rd_lane;
  logic [`FMP_GROUP_SEL_W-1:0] train_rd_group;
  logic train_rd_done;
  logic [`FMP_GROUP_W-1:0] train_rd_data;
  logic train_beat_valid;
  logic [`FMP_LANE_W-1:0] train_beat_lane;
  logic [`FMP_GROUP_SEL_W-1:0] train_beat_group;
  logic [`FMP_GROUP_W-1:0] train_beat_data;
  logic word_set_valid;
  logic [`FMP_LANE_W-1:0] word_set_lane;
  logic [`FMP_GROUP_SEL_W-1:0] word_set_group;
  logic [`FMP_FSP_W-1:0] word_set_fsp;
  logic [Codes-1:0] word_set_codes;
  logic delta_resp_valid;
  logic [`FMP_SRC_W-1:0] delta_resp_source;
  logic [`FMP_LANE_W-1:0] delta_resp_lane;
  logic [`FMP_GROUP_SEL_W-1:0] delta_resp_group;
  logic [Codes-1:0] delta_resp_mask;
  logic [Codes-1:0] delta_resp_sat;
  logic [`FMP_DELTA_VEC_W-1:0] delta_resp_applied;
  logic delta_resp_stale;
  logic delta_resp_cancel;
  logic delta_busy;
  logic [NumLanes-1:0] lane_dirty;
  logic [NumLanes-1:0] lane_inflight;
  logic [NumLanes-1:0] lane_served;
  logic [NumChannels-1:0] ca_dirty;
  logic [NumChannels-1:0] ca_inflight;
  logic [NumChannels-1:0] ca_served;
  logic batch_lanes_only;
  logic word_set_apb;
  logic batch_start;
  logic win_close;
  logic win_lost;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  logic apply_busy;
  logic m_code_valid;
  logic [`FMP_CH_W-1:0] m_code_channel;
  logic [`FMP_RANK_W-1:0] m_code_rank;
  logic [`FMP_BYTE_W-1:0] m_code_byte;
  logic [`FMP_GROUP_SEL_W-1:0] m_code_group;
  logic [`FMP_GROUP_W-1:0] m_code_data;

  // training state seen by the guard
  logic [NumChannels-1:0] cfg_ch_en;
  logic [`FMP_TRAIN_PROG_W-1:0] cfg_train_program;
  logic [`FMP_MAX_LANES-1:0] cfg_train_lanes;
  logic train_start;
  logic seq_train_start;
  logic train_start_held;
  logic train_busy;
  logic [`FMP_FSP_W-1:0] guard_fsp;
  logic [`FMP_MAX_LANES-1:0] guard_lanes;
  logic [`FMP_GUARD_W-1:0] guard_groups;

  fmp_train_guard #(
    .NUM_CHANNELS(NumChannels),
    .NUM_RANKS(NumRanks),
    .NUM_LANES(NumLanes)
  ) u_guard (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_ch_en(cfg_ch_en),
    .cfg_train_program(cfg_train_program),
    .cfg_train_lanes(cfg_train_lanes),
    .cur_fsp(cur_fsp),
    .train_start(train_start),
    .seq_train_start(seq_train_start),
    .train_start_held(train_start_held),
    .train_busy(train_busy),
    .guard_fsp(guard_fsp),
    .guard_lanes(guard_lanes),
    .guard_groups(guard_groups)
  );

  fmp_code_file #(
    .NUM_CHANNELS(NumChannels),
    .NUM_RANKS(NumRanks),
    .NUM_FSP(NumFsp),
    .NUM_LANES(NumLanes)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .cur_fsp(cur_fsp),
    .fsp_reload(fsp_reload),
    .fsp_valid(fsp_valid),
    .ind_valid(ind_valid),
    .ind_write(ind_write),
    .ind_target(ind_target),
    .ind_index(ind_index),
    .ind_wdata(ind_wdata),
    .ind_mask(ind_mask),
    .ind_code_done(ind_code_done),
    .ind_code_rdata(ind_code_rdata),
    .rdc_delta_valid(rdc_delta_valid),
    .rdc_delta_ready(rdc_delta_ready),
    .rdc_delta_fsp(rdc_delta_fsp),
    .rdc_delta_lane(rdc_delta_lane),
    .rdc_delta_group(rdc_delta_group),
    .rdc_delta_step(rdc_delta_step),
    .osc_delta_valid(osc_delta_valid),
    .osc_delta_ready(osc_delta_ready),
    .osc_delta_fsp(osc_delta_fsp),
    .osc_delta_lane(osc_delta_lane),
    .osc_delta_group(osc_delta_group),
    .osc_delta_step(osc_delta_step),
    .vref_delta_valid(vref_delta_valid),
    .vref_delta_ready(vref_delta_ready),
    .vref_delta_fsp(vref_delta_fsp),
    .vref_delta_lane(vref_delta_lane),
    .vref_delta_group(vref_delta_group),
    .vref_delta_step(vref_delta_step),
    .train_wr_valid(train_wr_valid),
    .train_wr_ready(train_wr_ready),
    .train_wr_fsp(train_wr_fsp),
    .train_wr_lane(train_wr_lane),
    .train_wr_group(train_wr_group),
    .train_wr_data(train_wr_data),
    .train_wr_dirty(train_wr_dirty),
    .train_rd_valid(train_rd_valid),
    .train_rd_lane(train_rd_lane),
    .train_rd_group(train_rd_group),
    .train_rd_done(train_rd_done),
    .train_rd_data(train_rd_data),
    .guard_fsp(guard_fsp),
    .guard_lanes(guard_lanes),
    .guard_groups(guard_groups),
    .train_beat_valid(train_beat_valid),
    .train_beat_lane(train_beat_lane),
    .train_beat_group(train_beat_group),
    .train_beat_data(train_beat_data),
    .word_set_valid(word_set_valid),
    .word_set_apb(word_set_apb),
    .word_set_lane(word_set_lane),
    .word_set_group(word_set_group),
    .word_set_fsp(word_set_fsp),
    .word_set_codes(word_set_codes),
    .delta_resp_valid(delta_resp_valid),
    .delta_resp_source(delta_resp_source),
    .delta_resp_lane(delta_resp_lane),
    .delta_resp_group(delta_resp_group),
    .delta_resp_mask(delta_resp_mask),
    .delta_resp_sat(delta_resp_sat),
    .delta_resp_applied(delta_resp_applied),
    .delta_resp_stale(delta_resp_stale),
    .delta_resp_cancel(delta_resp_cancel),
    .delta_busy(delta_busy),
    .lane_dirty(lane_dirty),
    .lane_inflight(lane_inflight),
    .lane_served(lane_served),
    .ca_dirty(ca_dirty),
    .ca_inflight(ca_inflight),
    .ca_served(ca_served),
    .batch_start(batch_start),
    .batch_lanes_only(batch_lanes_only),
    .win_close(win_close),
    .win_lost(win_lost),
    .win_budget(win_budget),
    .apply_busy(apply_busy),
    .m_code_valid(m_code_valid),
    .m_code_channel(m_code_channel),
    .m_code_rank(m_code_rank),
    .m_code_byte(m_code_byte),
    .m_code_group(m_code_group),
    .m_code_data(m_code_data)
  );

  int errors = 0;
  int cycle = 0;

  // stop at the twentieth mismatch, so a broken design ends the run quickly
  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endtask

  // reference copies
  word_t pending_model[NumFsp][NumLanes][Slots];
  word_t active_model[NumFsp][NumLanes][Slots];
  bit valid_model[NumFsp][NumLanes][Slots];
  bit active_known[NumFsp][NumLanes][Slots];
  // update units: the lanes, then the CA unit of each channel
  bit [NumUnits-1:0] dirty_model;
  bit [NumUnits-1:0] inflight_model;
  bit [NumUnits-1:0] queued_model;

  entry_t queue_model[$];
  entry_t stage_model;
  bit stage_model_valid;
  response_t response_model[$];

  // entry in the read-modify-write, and whether its steps were dropped before it left the queue
  entry_t s1_model;
  bit s1_model_valid;
  bit s1_model_cancelled;
  bit split_this_cycle;
  // the batch snapshot waits for an entry that left the queue in the batch_start cycle
  bit snapshot_late;

  // guard model: the words that a running training program replaces
  int guard_fsp_model;
  bit [NumLanes-1:0] guard_lanes_model;
  bit [GuardGroups-1:0] guard_groups_model;

  // training port model
  typedef struct {
    int fsp;
    int lane;
    int group;
    word_t data;
    logic [Codes-1:0] codes;
    bit apb;
  } word_ref_t;

  word_ref_t word_set_model[$];
  word_ref_t train_read_items[$];
  word_ref_t train_beat_items[$];
  word_ref_t train_beat_last;
  bit train_read_taken;
  bit train_beat_expect;
  int word_sets;
  int train_reads;
  int train_beats_seen;
  int train_beats_dropped;
  int reads_both_waiting;

  // stimulus queues
  entry_t rdc_items[$];
  entry_t osc_items[$];
  entry_t vref_items[$];
  entry_t train_items[$];
  ind_item_t ind_items[$];
  word_t read_results[$];

  bit rdc_taken;
  bit osc_taken;
  bit vref_taken;
  // a vref delta passed over by another tracker port goes first
  bit vref_first_model;
  bit train_taken;
  bit ind_taken;

  // budget and window history
  int budget_history[HistoryDepth];
  bit close_history[HistoryDepth];
  bit budget_countdown;

  // stream state of the model
  bit batch_active;
  int batch_cycle;
  bit close_seen;
  int close_cycle;
  bit close_pending;
  bit lost_seen;
  int lost_cycle;
  int lanes_withdrawn;
  int current_lane;
  bit [Slots-1:0] current_groups;
  int last_beat_cycle;
  int last_lane_end;
  bit expect_next_lane;
  bit [NumUnits-1:0] served_expected;
  int beats_in_batch;
  int first_beat_offset;
  int batch_length;
  int worst_full_batch;
  int queue_full_cycles;
  int merges;
  int stale_responses;
  int saturations;
  int partial_clamps;
  int merged_applied;
  int merged_clamps;
  int forwarded;
  bit delta_busy_expected;
  int delta_busy_cycles;
  int masked_writes;
  int write_cancels;
  int splits;
  int cancel_responses;
  int guard_drops;
  int guard_queued_drops;
  int guard_unguarded;
  int vref_responses;
  int vref_merges;
  int vref_clamps;
  int vref_cancels;
  int vref_write_cancels;
  int vref_guard_drops;
  int vref_guard_queued;
  int vref_passed;
  int vref_ahead_takes;
  int partial_word_sets;
  int ca_stale_responses;
  int ca_word_sets;
  int ca_served_count;
  int ca_kept_dirty;
  int ca_withdrawn;
  int ca_beats;
  int ca_refused;
  int absent_refused;
  bit ca_mode;
  int worst_ca_batch;
  int worst_ca_first_beat;

  function automatic int index_of(input int fsp, input int lane, input int group);
    return fsp * 64 + lane * 4 + group;
  endfunction

  function automatic int unit_of(input int lane, input int group);
    return (group == CaGroup) ? NumLanes + lane / LanesPerChannel : lane;
  endfunction

  function automatic int unit_lane(input int unit);
    return (unit < NumLanes) ? unit : (unit - NumLanes) * LanesPerChannel;
  endfunction

  function automatic bit fsp_exists(input int fsp);
    return fsp < NumFsp;
  endfunction

  // an index the code file serves: any lane group, or the CA group at the first lane of a channel
  function automatic bit word_exists(input int lane, input int group);
    if (group != CaGroup) return 1'b1;
    return (lane % LanesPerChannel) == 0 && lane / LanesPerChannel < NumChannels;
  endfunction

  // valid words of a unit in slot order
  function automatic bit [Slots-1:0] unit_slots(input int fsp, input int unit);
    bit [Slots-1:0] slots;
    slots = '0;
    if (unit < NumLanes) begin
      for (int g = 0; g < Groups; g++) slots[g] = valid_model[fsp][unit][g];
    end else begin
      slots[CaGroup] = valid_model[fsp][unit_lane(unit)][CaGroup];
    end
    return slots;
  endfunction

  function automatic bit is_delta(input int source);
    return source == SrcRdc || source == SrcOsc || source == SrcVref;
  endfunction

  function automatic logic [Codes-1:0] nonzero_steps(input word_t steps);
    logic [Codes-1:0] mask;
    for (int k = 0; k < Codes; k++) mask[k] = steps[4*k+:4] != 4'd0;
    return mask;
  endfunction

  function automatic int step_of(input word_t steps, input int k);
    return int'($signed(steps[4*k+:4]));
  endfunction

  function automatic word_t code_mask(input logic [Codes-1:0] mask);
    word_t expanded;
    for (int k = 0; k < Codes; k++) expanded[8*k+:8] = {8{mask[k]}};
    return expanded;
  endfunction

  // groups that each program's restore and result writes replace
  function automatic bit [GuardGroups-1:0] replaced_groups(input int program_number);
    case (program_number)
      0, 1: return 4'b0100;
      2: return 4'b0101;
      3: return 4'b0010;
      4: return 4'b0001;
      5: return 4'b1000;
      default: return 4'b0000;
    endcase
  endfunction

  // program 5 names each taking channel by its first lane
  function automatic bit [NumLanes-1:0] taking_lanes();
    bit [NumLanes-1:0] lanes;
    bit [NumLanes-1:0] channel_lanes;
    for (int l = 0; l < NumLanes; l++) lanes[l] = cfg_train_lanes[l] && cfg_ch_en[l/(NumRanks*2)];
    if (int'(cfg_train_program) != 5) return lanes;
    channel_lanes = '0;
    for (int l = 0; l < NumLanes; l++) if (lanes[l]) channel_lanes[l-l%(NumRanks*2)] = 1'b1;
    return channel_lanes;
  endfunction

  // lowest queued unit, so lanes before CA units
  function automatic int next_unit();
    for (int u = 0; u < NumUnits; u++) if (queued_model[u]) return u;
    return -1;
  endfunction

  function automatic int unit_budget(input int unit);
    return (unit >= NumLanes) ? CaBudget : LaneBudget;
  endfunction

  function automatic bit [NumUnits-1:0] batch_mask(input bit lanes_only);
    bit [NumUnits-1:0] mask;
    mask = '1;
    if (lanes_only) for (int u = NumLanes; u < NumUnits; u++) mask[u] = 1'b0;
    return mask;
  endfunction

  function automatic bit training_running();
    return train_busy || train_start_held;
  endfunction

  // a delta to a word that a running program replaces, in the current cycle
  function automatic bit guard_hit(input entry_t entry);
    return is_delta(entry.source) && training_running() && guard_lanes_model[entry.lane] &&
        guard_groups_model[entry.group] && entry.fsp == guard_fsp_model;
  endfunction

  // queue model: merge or append; no delta merges into an entry with cancelled steps
  task automatic model_enqueue(input entry_t entry);
    int young;
    young = -1;
    entry.cancel = '0;
    for (int i = 0; i < queue_model.size(); i++) begin
      if (queue_model[i].fsp == entry.fsp && queue_model[i].lane == entry.lane &&
          queue_model[i].group == entry.group) begin
        young = i;
      end
    end
    if (young >= 0 && is_delta(entry.source) && queue_model[young].source == entry.source &&
        queue_model[young].cancel == '0 && !(young == 0 && split_this_cycle)) begin
      bit fits;
      word_t merged;
      fits = 1'b1;
      merged = '0;
      for (int k = 0; k < Codes; k++) begin
        int sum;
        sum = step_of(queue_model[young].data, k) + step_of(entry.data, k);
        if (sum < -8 || sum > 7) fits = 1'b0;
        merged[4*k+:4] = 4'(sum);
      end
      if (fits) begin
        queue_model[young].data = merged;
        queue_model[young].touched |= entry.touched;
        queue_model[young].merged = 1'b1;
        merges++;
        if (entry.source == SrcVref) vref_merges++;
        return;
      end
    end
    queue_model.push_back(entry);
  endtask

  // the oldest entry leaves the queue; an entry with cancelled and live steps leaves its cancelled
  // codes first and stays
  task automatic model_land();
    entry_t entry;
    entry_t view;
    bit cancelled;
    if (queue_model.size() == 0) begin
      fail("landing with an empty model queue");
      return;
    end
    entry = queue_model[0];
    if (u_dut.head_source != entry.source[`FMP_SRC_W-1:0] ||
        u_dut.head_fsp != entry.fsp[`FMP_FSP_W-1:0] ||
        u_dut.head_lane != entry.lane[`FMP_LANE_W-1:0] ||
        u_dut.head_group != entry.group[`FMP_GROUP_SEL_W-1:0]) begin
      fail($sformatf("landing entry source %0d fsp %0d lane %0d group %0d, expected %0d %0d %0d %0d",
                     u_dut.head_source, u_dut.head_fsp, u_dut.head_lane, u_dut.head_group,
                     entry.source, entry.fsp, entry.lane, entry.group));
    end
    view = entry;
    if (entry.cancel != '0 && (entry.touched & ~entry.cancel) != '0) begin
      view.touched = entry.cancel;
      cancelled = 1'b1;
      queue_model[0].touched = entry.touched & ~entry.cancel;
      for (int k = 0; k < Codes; k++) if (entry.cancel[k]) queue_model[0].data[4*k+:4] = 4'd0;
      queue_model[0].cancel = '0;
      split_this_cycle = 1'b1;
      splits++;
    end else begin
      void'(queue_model.pop_front());
      cancelled = entry.cancel != '0 || guard_hit(entry);
      if (guard_hit(entry)) guard_drops++;
      if (guard_hit(entry) && entry.source == SrcVref) vref_guard_drops++;
    end
    if (u_dut.head_touched !== view.touched || u_dut.head_cancelled !== cancelled) begin
      fail($sformatf("leaving entry codes %h cancelled %b, expected %h %b", u_dut.head_touched,
                     u_dut.head_cancelled, view.touched, cancelled));
    end
    s1_model = view;
    s1_model_cancelled = cancelled;
    s1_model_valid = 1'b1;
  endtask

  task automatic model_dirty(input int lane);
    if (snapshot_late) begin
      inflight_model[lane] = 1'b1;
      queued_model[lane] = 1'b1;
    end else begin
      dirty_model[lane] = 1'b1;
    end
  endtask

  // read-modify-write, one cycle after the entry left the queue
  task automatic model_modify();
    entry_t entry;
    response_t response;
    word_t mask;
    entry = s1_model;
    s1_model_valid = 1'b0;
    // a set point the build lacks has no words, so a write naming one lands nowhere
    if (!is_delta(entry.source) && !fsp_exists(entry.fsp)) return;
    if (!is_delta(entry.source)) begin
      word_ref_t landed;
      landed.fsp = entry.fsp;
      landed.lane = entry.lane;
      landed.group = entry.group;
      landed.data = entry.data;
      landed.codes = entry.touched;
      landed.apb = entry.source == SrcApb;
      word_set_model.push_back(landed);
      mask = code_mask(entry.touched);
      pending_model[entry.fsp][entry.lane][entry.group] =
          (pending_model[entry.fsp][entry.lane][entry.group] & ~mask) | (entry.data & mask);
      valid_model[entry.fsp][entry.lane][entry.group] = 1'b1;
      if (entry.fsp == int'(cur_fsp) && entry.source != SrcTrain) begin
        model_dirty(unit_of(entry.lane, entry.group));
      end else begin
        active_model[entry.fsp][entry.lane][entry.group] =
            (active_model[entry.fsp][entry.lane][entry.group] & ~mask) | (entry.data & mask);
        if (entry.touched == '1) active_known[entry.fsp][entry.lane][entry.group] = 1'b1;
      end
      return;
    end
    response.source = entry.source;
    response.lane = entry.lane;
    response.group = entry.group;
    response.mask = entry.touched;
    response.sat = '0;
    response.applied = '0;
    response.merged = entry.merged;
    // no tracker owns a CA word: a delta naming one is stale and never counts as dropped
    response.cancel = entry.group != CaGroup && (s1_model_cancelled || guard_hit(entry));
    response.stale = response.cancel || entry.fsp != int'(cur_fsp) || entry.group == CaGroup ||
        !fsp_exists(entry.fsp) || !valid_model[entry.fsp][entry.lane][entry.group];
    if (entry.group == CaGroup) ca_stale_responses++;
    if (response.cancel) cancel_responses++;
    if (response.cancel && guard_hit(entry)) guard_drops++;
    if (response.cancel && guard_hit(entry) && entry.source == SrcVref) vref_guard_drops++;
    if (!response.stale) begin
      word_t word;
      word = pending_model[entry.fsp][entry.lane][entry.group];
      for (int k = 0; k < Codes; k++) begin
        int code;
        code = int'(word[8*k+:8]) + step_of(entry.data, k);
        if (code < 0) begin
          code = 0;
          response.sat[k] = 1'b1;
        end else if (code > 255) begin
          code = 255;
          response.sat[k] = 1'b1;
        end
        response.applied[4*k+:4] = 4'(code - int'(word[8*k+:8]));
        word[8*k+:8] = 8'(code);
      end
      pending_model[entry.fsp][entry.lane][entry.group] = word;
      model_dirty(entry.lane);
      if (training_running()) guard_unguarded++;
    end
    response_model.push_back(response);
  endtask

  // cancels of the current cycle, after this cycle's entry has joined the queue
  task automatic model_cancel(input bit write_taken, input entry_t write);
    foreach (queue_model[i]) begin
      if (guard_hit(queue_model[i]) && queue_model[i].cancel != queue_model[i].touched) begin
        queue_model[i].cancel = queue_model[i].touched;
        guard_queued_drops++;
        if (queue_model[i].source == SrcVref) vref_guard_queued++;
      end
      if (write_taken && is_delta(queue_model[i].source) && write.fsp == int'(cur_fsp) &&
          queue_model[i].fsp == write.fsp && queue_model[i].lane == write.lane &&
          queue_model[i].group == write.group && (queue_model[i].touched & write.touched) != '0) begin
        queue_model[i].cancel |= queue_model[i].touched & write.touched;
        write_cancels++;
        if (queue_model[i].source == SrcVref) vref_write_cancels++;
      end
    end
  endtask

  // guard registers, updated at the edge
  task automatic model_guard();
    if (guard_lanes !== (training_running() ? `FMP_MAX_LANES'(guard_lanes_model) : '0) ||
        guard_groups !== (training_running() ? guard_groups_model : '0) ||
        (training_running() && int'(guard_fsp) != guard_fsp_model)) begin
      fail($sformatf("guard lanes %h groups %b fsp %0d, expected %h %b %0d", guard_lanes, guard_groups,
                     guard_fsp, guard_lanes_model, guard_groups_model, guard_fsp_model));
    end
    if (train_start && !training_running()) begin
      guard_fsp_model = int'(cur_fsp);
      guard_lanes_model = taking_lanes();
      guard_groups_model = replaced_groups(int'(cfg_train_program));
    end else if (seq_train_start && train_start_held && !train_busy) begin
      guard_fsp_model = int'(cur_fsp);
      guard_lanes_model |= taking_lanes();
      guard_groups_model |= replaced_groups(int'(cfg_train_program));
    end
  endtask

  // monitor and model, on values before the edge
  always @(posedge clk) begin
    if (rst_n) begin
      bit room;
      bit apb_write;
      bit ind_mapped;
      bit read_request;
      bit train_ready_expected;
      bit rdc_ready_expected;
      bit osc_ready_expected;
      bit vref_ready_expected;
      bit tracker_slot;
      bit vref_ahead;
      bit train_beat_now;
      bit delta_held;
      int beat_lane;

      // a delta staged, queued or awaiting its response, or taken in the cycle before
      if (delta_busy !== delta_busy_expected) begin
        fail($sformatf("delta_busy %b, expected %b", delta_busy, delta_busy_expected));
      end
      if (delta_busy) delta_busy_cycles++;
      delta_held = (stage_model_valid && is_delta(stage_model.source)) || response_model.size() != 0 ||
          (s1_model_valid && is_delta(s1_model.source));
      foreach (queue_model[i]) if (is_delta(queue_model[i].source)) delta_held = 1'b1;

      budget_history[cycle%HistoryDepth] = int'(win_budget);
      close_history[cycle%HistoryDepth] = win_close;

      // back-pressure
      room = (queue_model.size() + int'(stage_model_valid)) < QueueEntries;
      if (!room) queue_full_cycles++;
      // an index naming no word of the build is answered at once and changes nothing
      ind_mapped = fsp_exists(int'(ind_index[7:6])) && word_exists(int'(ind_index[5:2]), int'(ind_index[1:0]));
      if (ind_valid && !ind_mapped) begin
        if (fsp_exists(int'(ind_index[7:6]))) ca_refused++;
        else absent_refused++;
        if (ind_code_done !== 1'b1 || ind_code_rdata !== '0) begin
          fail($sformatf("unmapped index %h: done %b data %h", ind_index, ind_code_done, ind_code_rdata));
        end
      end
      apb_write = ind_valid && ind_write && int'(ind_target) == TargetPending && ind_mapped;
      read_request = ind_valid && !ind_write && ind_mapped &&
          (int'(ind_target) == TargetPending || int'(ind_target) == TargetActive);
      train_ready_expected = room && !apb_write && !read_request && !train_rd_valid;
      if (read_request && train_rd_valid) reads_both_waiting++;
      // tracker ports in the order rdc, osc, vref, with a vref delta that was passed over first
      tracker_slot = train_ready_expected && !train_wr_valid;
      vref_ahead = vref_first_model && vref_delta_valid;
      rdc_ready_expected = tracker_slot && !vref_ahead;
      osc_ready_expected = tracker_slot && !vref_ahead && !rdc_delta_valid;
      vref_ready_expected = tracker_slot && (vref_first_model || (!rdc_delta_valid && !osc_delta_valid));
      if (train_wr_ready !== train_ready_expected || rdc_delta_ready !== rdc_ready_expected ||
          osc_delta_ready !== osc_ready_expected || vref_delta_ready !== vref_ready_expected) begin
        fail($sformatf("ready train %b rdc %b osc %b vref %b, expected %b %b %b %b (queue %0d)",
                       train_wr_ready, rdc_delta_ready, osc_delta_ready, vref_delta_ready,
                       train_ready_expected, rdc_ready_expected, osc_ready_expected,
                       vref_ready_expected, queue_model.size()));
      end
      if (apb_write && (ind_code_done !== room)) begin
        fail($sformatf("code write done %b with room %b", ind_code_done, room));
      end

      // landing, then the entry taken last cycle, then this cycle's entry
      split_this_cycle = 1'b0;
      if (s1_model_valid) model_modify();
      snapshot_late = 1'b0;
      if (u_dut.landing_pop) begin
        if (u_dut.s1_valid_reg && u_dut.s1_addr_reg == u_dut.head_addr) forwarded++;
        model_land();
      end
      if (stage_model_valid) begin
        model_enqueue(stage_model);
        stage_model_valid = 1'b0;
      end
      rdc_taken = rdc_delta_valid && rdc_delta_ready;
      osc_taken = osc_delta_valid && osc_delta_ready;
      vref_taken = vref_delta_valid && vref_delta_ready;
      if (vref_delta_valid && !vref_taken && (rdc_taken || osc_taken)) vref_passed++;
      if (vref_taken && (rdc_delta_valid || osc_delta_valid)) vref_ahead_takes++;
      vref_first_model = vref_delta_valid && !vref_taken && (vref_first_model || rdc_taken || osc_taken);
      delta_busy_expected = delta_held || rdc_taken || osc_taken || vref_taken;
      train_taken = train_wr_valid && train_wr_ready;
      ind_taken = ind_valid && ind_code_done;
      if (apb_write && ind_code_done) begin
        stage_model.source = SrcApb;
        stage_model.fsp = int'(ind_index[7:6]);
        stage_model.lane = int'(ind_index[5:2]);
        stage_model.group = int'(ind_index[1:0]);
        stage_model.data = ind_wdata[`FMP_GROUP_W-1:0];
        stage_model.touched = ind_mask;
        stage_model.merged = 1'b0;
        stage_model_valid = 1'b1;
        if (ind_mask != '1) masked_writes++;
      end else if (train_taken) begin
        stage_model = train_items[0];
        if (stage_model.dirty) stage_model.source = SrcTrainDirty;
        stage_model_valid = 1'b1;
      end else if (rdc_taken) begin
        stage_model = rdc_items[0];
        stage_model_valid = 1'b1;
      end else if (osc_taken) begin
        stage_model = osc_items[0];
        stage_model_valid = 1'b1;
      end else if (vref_taken) begin
        stage_model = vref_items[0];
        stage_model_valid = 1'b1;
      end
      model_cancel(apb_write && ind_code_done, stage_model);
      model_guard();
      if (ind_taken && !ind_write) begin
        read_results.push_back(ind_code_rdata[`FMP_GROUP_W-1:0]);
        if (ind_code_rdata[`FMP_IND_DATA_W-1:`FMP_GROUP_W] != '0) fail("upper read data bits set");
      end

      // delta responses
      if (delta_resp_valid) begin
        if (response_model.size() == 0) begin
          fail("unexpected delta response");
        end else begin
          response_t expected;
          expected = response_model.pop_front();
          if (int'(delta_resp_source) != expected.source || int'(delta_resp_lane) != expected.lane ||
              int'(delta_resp_group) != expected.group || delta_resp_mask != expected.mask ||
              delta_resp_sat != expected.sat || delta_resp_applied != expected.applied ||
              delta_resp_stale != expected.stale || delta_resp_cancel != expected.cancel) begin
            fail($sformatf(
                 "response src %0d lane %0d group %0d mask %h sat %h applied %h stale %b cancel %b, expected %0d %0d %0d %h %h %h %b %b",
                 delta_resp_source, delta_resp_lane, delta_resp_group, delta_resp_mask,
                 delta_resp_sat, delta_resp_applied, delta_resp_stale, delta_resp_cancel, expected.source,
                 expected.lane, expected.group, expected.mask, expected.sat, expected.applied, expected.stale,
                 expected.cancel));
          end
          if (expected.stale) stale_responses++;
          if (expected.source == SrcVref) begin
            vref_responses++;
            if (expected.sat[VrefCode]) vref_clamps++;
            if (expected.cancel) vref_cancels++;
          end
          if (expected.sat != '0) saturations++;
          for (int k = 0; k < Codes; k++) begin
            if (expected.sat[k] && expected.applied[4*k+:4] != 4'd0) partial_clamps++;
          end
          if (expected.merged && expected.applied != '0) merged_applied++;
          if (expected.merged && expected.sat != '0) merged_clamps++;
        end
      end

      // whole-word landings, two cycles after the entry left the queue
      if (word_set_valid) begin
        word_sets++;
        if (word_set_model.size() == 0) begin
          fail("word_set_valid with no whole-word landing");
        end else begin
          word_ref_t landed;
          landed = word_set_model.pop_front();
          if (int'(word_set_lane) != landed.lane || int'(word_set_group) != landed.group ||
              int'(word_set_fsp) != landed.fsp || word_set_codes !== landed.codes ||
              word_set_apb !== landed.apb) begin
            fail($sformatf("word_set fsp %0d lane %0d group %0d codes %h apb %b, expected %0d %0d %0d %h %b",
                           word_set_fsp, word_set_lane, word_set_group, word_set_codes, word_set_apb,
                           landed.fsp, landed.lane, landed.group, landed.codes, landed.apb));
          end
          if (landed.group == CaGroup) ca_word_sets++;
          if (landed.codes != '1) partial_word_sets++;
        end
      end

      // training reads see every change queued before them
      if (train_rd_done) begin
        word_t expected;
        train_reads++;
        if (!train_rd_valid) fail("train_rd_done without a request");
        expected = pending_model[int'(cur_fsp)][int'(train_rd_lane)][int'(train_rd_group)];
        if (train_rd_data !== expected) begin
          fail($sformatf("training read lane %0d group %0d gave %h, expected %h", train_rd_lane,
                         train_rd_group, train_rd_data, expected));
        end
        train_read_taken = 1'b1;
      end

      // served units, one cycle after their last beat
      if ({ca_served, lane_served} !== served_expected) begin
        fail($sformatf("served CA %b lanes %b, expected %b", ca_served, lane_served, served_expected));
      end
      if (ca_served != '0) ca_served_count++;
      inflight_model &= ~served_expected;
      served_expected = '0;

      // batch snapshot, after a landing taken in this cycle
      if (batch_start) begin
        if (batch_active) fail("batch_start while a batch is active");
        batch_active = 1'b1;
        batch_cycle = cycle;
        close_seen = 1'b0;
        close_pending = 1'b0;
        lost_seen = 1'b0;
        // a residency batch leaves the CA units dirty
        inflight_model = dirty_model & batch_mask(batch_lanes_only);
        queued_model = inflight_model;
        dirty_model &= ~batch_mask(batch_lanes_only);
        if (batch_lanes_only && dirty_model != '0) ca_kept_dirty++;
        snapshot_late = s1_model_valid;
        current_lane = -1;
        expect_next_lane = 1'b0;
        beats_in_batch = 0;
        batch_length = 0;
      end
      // a lost acknowledge: only a lane whose first beat came before this cycle may go on
      if (win_lost && batch_active && !lost_seen) begin
        lost_seen = 1'b1;
        lost_cycle = cycle;
        for (int u = 0; u < NumUnits; u++) if (queued_model[u]) lanes_withdrawn++;
        for (int u = NumLanes; u < NumUnits; u++) if (queued_model[u]) ca_withdrawn++;
      end
      if (win_close && batch_active && !close_seen) begin
        close_seen = 1'b1;
        close_cycle = cycle;
        close_pending = 1'b1;
      end

      // code bus beats against the pending copy
      beat_lane = (int'(m_code_channel) * NumRanks + int'(m_code_rank)) * 2 + int'(m_code_byte);

      // training beats one cycle after they were offered; a lost acknowledge drops the beat due in
      // its cycle and the one offered in it
      train_beat_now = train_beat_expect && !win_lost;
      if (train_beat_expect && win_lost) begin
        train_beats_dropped++;
        if (m_code_valid) fail("training beat sent in the cycle of a lost acknowledge");
      end
      if (train_beat_now) begin
        train_beats_seen++;
        if (!m_code_valid || beat_lane != train_beat_last.lane || int'(m_code_group) != train_beat_last.group ||
            m_code_data !== train_beat_last.data) begin
          fail($sformatf("training beat valid %b lane %0d group %0d data %h, expected lane %0d group %0d data %h",
                         m_code_valid, beat_lane, m_code_group, m_code_data, train_beat_last.lane,
                         train_beat_last.group, train_beat_last.data));
        end
      end
      train_beat_expect = train_beat_valid && !win_lost;
      train_beat_last.lane = int'(train_beat_lane);
      train_beat_last.group = int'(train_beat_group);
      train_beat_last.data = train_beat_data;

      if (expect_next_lane && !m_code_valid && !lost_seen) begin
        fail("next lane not started back to back");
      end
      expect_next_lane = 1'b0;
      if (current_lane >= 0 && !m_code_valid) begin
        fail($sformatf("lane %0d torn", current_lane));
      end
      if (m_code_valid && !train_beat_now) begin
        int group;
        if (!batch_active) fail("beat outside a batch");
        if (!apply_busy) fail("beat without apply_busy");
        // current_lane holds the unit: a CA beat names group 3 at the first lane of its channel
        if (current_lane < 0) begin
          int start;
          int expected_unit;
          int unit;
          unit = (int'(m_code_group) == CaGroup) ? NumLanes + int'(m_code_channel) : beat_lane;
          if (int'(m_code_group) == CaGroup && (m_code_rank !== '0 || m_code_byte !== '0)) begin
            fail($sformatf("CA beat with rank %0d byte %0d", m_code_rank, m_code_byte));
          end
          expected_unit = next_unit();
          if (unit != expected_unit) begin
            fail($sformatf("unit %0d started, expected %0d", unit, expected_unit));
          end
          start = cycle - StartToBeat;
          if (budget_history[start%HistoryDepth] < unit_budget(unit)) begin
            fail($sformatf("unit %0d started with budget %0d", unit, budget_history[start%HistoryDepth]));
          end
          if (close_seen && start >= close_cycle) fail("unit started after win_close");
          if (lost_seen) fail($sformatf("unit %0d started at or after the lost acknowledge", unit));
          if (unit >= 0 && unit < NumUnits) begin
            queued_model[unit] = 1'b0;
            current_lane = unit;
            current_groups = unit_slots(int'(cur_fsp), unit);
            if (unit >= NumLanes) ca_beats++;
          end
        end else if ((current_lane < NumLanes && (beat_lane != current_lane || int'(m_code_group) == CaGroup)) ||
                     (current_lane >= NumLanes && int'(m_code_group) != CaGroup)) begin
          fail($sformatf("beat for lane %0d group %0d inside unit %0d", beat_lane, m_code_group, current_lane));
        end
        group = -1;
        for (int g = Slots - 1; g >= 0; g--) if (current_groups[g]) group = g;
        if (group < 0 || int'(m_code_group) != group || current_lane < 0) begin
          fail($sformatf("lane %0d group %0d, expected %0d", beat_lane, m_code_group, group));
        end else begin
          int lane;
          lane = unit_lane(current_lane);
          if (m_code_data !== pending_model[int'(cur_fsp)][lane][group]) begin
            fail($sformatf("lane %0d group %0d data %h, expected %h", lane, group,
                           m_code_data, pending_model[int'(cur_fsp)][lane][group]));
          end
          active_model[int'(cur_fsp)][lane][group] = pending_model[int'(cur_fsp)][lane][group];
          active_known[int'(cur_fsp)][lane][group] = 1'b1;
          current_groups[group] = 1'b0;
        end
        beats_in_batch++;
        if (beats_in_batch == 1) first_beat_offset = cycle - batch_cycle;
        batch_length = cycle - batch_cycle;
        if (current_groups == '0 && current_lane >= 0) begin
          served_expected[current_lane] = 1'b1;
          last_lane_end = cycle;
          if (queued_model != '0 && !lost_seen &&
              budget_history[(cycle - 2)%HistoryDepth] >= unit_budget(next_unit()) &&
              !(close_seen && close_cycle <= cycle - 2)) begin
            expect_next_lane = 1'b1;
          end
          current_lane = -1;
        end
      end
      if (batch_active && current_lane < 0 && beats_in_batch == 0 &&
          cycle == batch_cycle + FirstBeatLimit + 1 && queued_model != '0 &&
          budget_history[(batch_cycle + FirstBeatLimit - StartToBeat)%HistoryDepth] >= unit_budget(next_unit()) &&
          !close_seen && !lost_seen) begin
        fail("first unit late");
      end

      // lanes not started return to dirty when the window closes
      if (close_pending && cycle == close_cycle + StartToBeat) begin
        dirty_model |= queued_model;
        inflight_model &= ~queued_model;
        queued_model = '0;
        close_pending = 1'b0;
      end
      if (batch_active && cycle > batch_cycle && !close_seen && !apply_busy) begin
        fail("apply_busy low inside a batch");
      end
      if (batch_active && queued_model == '0 && current_lane < 0 && served_expected == '0 &&
          !close_pending && cycle > batch_cycle) begin
        batch_active = 1'b0;
      end
    end else begin
      // reset: nothing is taken, and the model starts over
      if (rdc_delta_ready || osc_delta_ready || vref_delta_ready || train_wr_ready || ind_code_done) begin
        fail("a port took a transfer in reset");
      end
      queue_model.delete();
      response_model.delete();
      s1_model_valid = 1'b0;
      guard_fsp_model = 0;
      guard_lanes_model = '0;
      guard_groups_model = '0;
      word_set_model.delete();
      train_beat_expect = 1'b0;
      stage_model_valid = 1'b0;
      dirty_model = '0;
      inflight_model = '0;
      queued_model = '0;
      served_expected = '0;
      batch_active = 1'b0;
      close_pending = 1'b0;
      close_seen = 1'b0;
      lost_seen = 1'b0;
      current_lane = -1;
      expect_next_lane = 1'b0;
      rdc_taken = 1'b0;
      osc_taken = 1'b0;
      vref_taken = 1'b0;
      vref_first_model = 1'b0;
      train_taken = 1'b0;
      ind_taken = 1'b0;
      delta_busy_expected = 1'b0;
      for (int f = 0; f < NumFsp; f++)
      for (int l = 0; l < NumLanes; l++)
      for (int g = 0; g < Slots; g++) begin
        valid_model[f][l][g] = 1'b0;
        active_known[f][l][g] = 1'b0;
      end
    end
    cycle++;
  end

  // source drivers
  always @(negedge clk) begin
    if (rdc_taken) void'(rdc_items.pop_front());
    if (osc_taken) void'(osc_items.pop_front());
    if (vref_taken) void'(vref_items.pop_front());
    if (train_taken) void'(train_items.pop_front());
    if (ind_taken) void'(ind_items.pop_front());
    rdc_taken = 1'b0;
    osc_taken = 1'b0;
    vref_taken = 1'b0;
    train_taken = 1'b0;
    ind_taken = 1'b0;

    rdc_delta_valid = rdc_items.size() != 0;
    if (rdc_delta_valid) begin
      rdc_delta_fsp = rdc_items[0].fsp[`FMP_FSP_W-1:0];
      rdc_delta_lane = rdc_items[0].lane[`FMP_LANE_W-1:0];
      rdc_delta_group = rdc_items[0].group[`FMP_GROUP_SEL_W-1:0];
      rdc_delta_step = rdc_items[0].data[`FMP_DELTA_VEC_W-1:0];
    end
    osc_delta_valid = osc_items.size() != 0;
    if (osc_delta_valid) begin
      osc_delta_fsp = osc_items[0].fsp[`FMP_FSP_W-1:0];
      osc_delta_lane = osc_items[0].lane[`FMP_LANE_W-1:0];
      osc_delta_group = osc_items[0].group[`FMP_GROUP_SEL_W-1:0];
      osc_delta_step = osc_items[0].data[`FMP_DELTA_VEC_W-1:0];
    end
    vref_delta_valid = vref_items.size() != 0;
    if (vref_delta_valid) begin
      vref_delta_fsp = vref_items[0].fsp[`FMP_FSP_W-1:0];
      vref_delta_lane = vref_items[0].lane[`FMP_LANE_W-1:0];
      vref_delta_group = vref_items[0].group[`FMP_GROUP_SEL_W-1:0];
      vref_delta_step = vref_items[0].data[`FMP_DELTA_VEC_W-1:0];
    end
    train_wr_valid = train_items.size() != 0;
    if (train_wr_valid) begin
      train_wr_fsp = train_items[0].fsp[`FMP_FSP_W-1:0];
      train_wr_lane = train_items[0].lane[`FMP_LANE_W-1:0];
      train_wr_group = train_items[0].group[`FMP_GROUP_SEL_W-1:0];
      train_wr_data = train_items[0].data;
      train_wr_dirty = train_items[0].dirty;
    end
    if (train_read_taken) void'(train_read_items.pop_front());
    train_read_taken = 1'b0;
    train_rd_valid = train_read_items.size() != 0;
    if (train_rd_valid) begin
      train_rd_lane = train_read_items[0].lane[`FMP_LANE_W-1:0];
      train_rd_group = train_read_items[0].group[`FMP_GROUP_SEL_W-1:0];
    end
    train_beat_valid = train_beat_items.size() != 0;
    if (train_beat_valid) begin
      word_ref_t beat;
      beat = train_beat_items.pop_front();
      train_beat_lane = beat.lane[`FMP_LANE_W-1:0];
      train_beat_group = beat.group[`FMP_GROUP_SEL_W-1:0];
      train_beat_data = beat.data;
    end
    ind_valid = ind_items.size() != 0;
    if (ind_valid) begin
      ind_write = !ind_items[0].is_read;
      ind_target = ind_items[0].target[`FMP_IND_TARGET_W-1:0];
      ind_index = `FMP_IND_INDEX_W'(index_of(ind_items[0].fsp, ind_items[0].lane, ind_items[0].group));
      ind_wdata = {{(`FMP_IND_DATA_W - `FMP_GROUP_W) {1'b0}}, ind_items[0].data};
      ind_mask = ind_items[0].mask;
    end

    if (budget_countdown && win_budget != '0) win_budget = win_budget - 1'b1;
  end

  // stimulus helpers
  function automatic word_t random_word();
    word_t word;
    for (int k = 0; k < Codes; k++) begin
      case ($urandom_range(0, 5))
        0: word[8*k+:8] = 8'($urandom_range(0, 3));
        1: word[8*k+:8] = 8'($urandom_range(252, 255));
        default: word[8*k+:8] = 8'($urandom);
      endcase
    end
    return word;
  endfunction

  function automatic word_t random_steps(input bit wide);
    word_t steps;
    steps = '0;
    for (int k = 0; k < Codes; k++) begin
      if (wide) steps[4*k+:4] = 4'($urandom);
      else steps[4*k+:4] = 4'($urandom_range(0, 2) - 1);
    end
    return steps;
  endfunction

  task automatic apb_write(input int fsp, input int lane, input int group, input word_t data,
                           input logic [Codes-1:0] mask = '1);
    ind_item_t item;
    item.is_read = 1'b0;
    item.target = TargetPending;
    item.fsp = fsp;
    item.lane = lane;
    item.group = group;
    item.data = data;
    item.mask = mask;
    ind_items.push_back(item);
  endtask

  task automatic train_write(input int fsp, input int lane, input int group, input word_t data,
                             input bit dirty = 1'b0);
    entry_t item;
    item.source = SrcTrain;
    item.dirty = dirty;
    item.fsp = fsp;
    item.lane = lane;
    item.group = group;
    item.data = data;
    item.touched = '1;
    item.merged = 1'b0;
    train_items.push_back(item);
  endtask

  task automatic delta(input int source, input int fsp, input int lane, input int group,
                       input word_t steps);
    entry_t item;
    item.source = source;
    item.fsp = fsp;
    item.lane = lane;
    item.group = group;
    item.data = steps;
    item.touched = nonzero_steps(steps);
    item.dirty = 1'b0;
    item.merged = 1'b0;
    if (source == SrcRdc) rdc_items.push_back(item);
    else if (source == SrcVref) vref_items.push_back(item);
    else osc_items.push_back(item);
  endtask

  // a random mask where the codes outside it are known in every copy the write reaches
  function automatic logic [Codes-1:0] write_mask(input int fsp, input int lane, input int group);
    if (!valid_model[fsp][lane][group] || (fsp != int'(cur_fsp) && !active_known[fsp][lane][group]) ||
        $urandom_range(0, 1) == 0) begin
      return '1;
    end
    return Codes'($urandom);
  endfunction

  // a change of a CA word: a code write, a training write, or a tracker delta that must come back stale
  task automatic ca_change(input bit any_fsp);
    int fsp;
    int lane;
    fsp = any_fsp ? $urandom_range(0, NumFsp - 1) : int'(cur_fsp);
    lane = $urandom_range(0, NumChannels - 1) * LanesPerChannel;
    case ($urandom_range(0, 5))
      0, 1: apb_write(fsp, lane, CaGroup, random_word(), write_mask(fsp, lane, CaGroup));
      2: train_write(fsp, lane, CaGroup, random_word(), $urandom_range(0, 1) != 0);
      3: delta(SrcRdc, fsp, lane, CaGroup, random_steps(1'b1));
      4: delta(SrcOsc, fsp, lane, CaGroup, random_steps(1'b1));
      default: delta(SrcVref, fsp, lane, CaGroup, random_steps(1'b1));
    endcase
  endtask

  task automatic random_change(input bit any_fsp, input int lane_limit);
    int fsp;
    int lane;
    int group;
    if (ca_mode && $urandom_range(0, 5) == 0) begin
      ca_change(any_fsp);
      return;
    end
    fsp = any_fsp ? $urandom_range(0, NumFsp - 1) : int'(cur_fsp);
    lane = $urandom_range(0, lane_limit - 1);
    group = $urandom_range(0, Groups - 1);
    case ($urandom_range(0, 11))
      0: apb_write(fsp, lane, group, random_word(), write_mask(fsp, lane, group));
      1: train_write(fsp, lane, group, random_word(), $urandom_range(0, 1) != 0);
      2, 3, 4, 5: delta(SrcRdc, fsp, lane, group, random_steps($urandom_range(0, 3) == 0));
      6, 7, 8: delta(SrcOsc, fsp, lane, group, random_steps($urandom_range(0, 3) == 0));
      9: delta(SrcVref, fsp, lane, group, random_steps($urandom_range(0, 3) == 0));
      default: vref_step(fsp, lane, $urandom_range(0, 1) != 0);
    endcase
  endtask

  // a read VREF step as the tracker sends it: BYTE group, code 5 up or down by one
  task automatic vref_step(input int fsp, input int lane, input bit up);
    word_t steps;
    steps = '0;
    steps[4*VrefCode+:4] = up ? 4'd1 : 4'hf;
    delta(SrcVref, fsp, lane, int'(`FMP_GROUP_BYTE), steps);
  endtask

  function automatic bit sources_idle();
    return rdc_items.size() == 0 && osc_items.size() == 0 && vref_items.size() == 0 && train_items.size() == 0 &&
        ind_items.size() == 0 && train_read_items.size() == 0 && train_beat_items.size() == 0;
  endfunction

  task automatic wait_taken();
    while (!sources_idle()) @(negedge clk);
  endtask

  // a training program as the guard sees it: START, an optional hold through a residency in which
  // the registers may change, then the sequencer busy
  task automatic train_program(input int program_number, input logic [`FMP_MAX_LANES-1:0] lanes, input int busy_cycles,
                               input int held_cycles);
    cfg_train_program = `FMP_TRAIN_PROG_W'(program_number);
    cfg_train_lanes = lanes;
    train_start = 1'b1;
    seq_train_start = held_cycles == 0;
    @(negedge clk);
    train_start = 1'b0;
    seq_train_start = 1'b0;
    if (held_cycles > 0) begin
      train_start_held = 1'b1;
      repeat (held_cycles) @(negedge clk);
      cfg_train_program = `FMP_TRAIN_PROG_W'($urandom_range(0, 4));
      cfg_train_lanes = `FMP_MAX_LANES'($urandom);
      seq_train_start = 1'b1;
      @(negedge clk);
      seq_train_start = 1'b0;
      train_start_held = 1'b0;
    end
    train_busy = 1'b1;
    repeat (busy_cycles) begin
      // a START while the program runs is ignored
      train_start = $urandom_range(0, 15) == 0;
      cfg_train_lanes = `FMP_MAX_LANES'($urandom);
      @(negedge clk);
    end
    train_start = 1'b0;
    train_busy = 1'b0;
  endtask

  // a tracker delta to a valid word of the current set point
  task automatic valid_delta();
    int lane;
    int group;
    pick_valid_word(lane, group);
    if (lane >= 0 && group == int'(`FMP_GROUP_BYTE) && $urandom_range(0, 2) == 0) begin
      vref_step(int'(cur_fsp), lane, $urandom_range(0, 1) != 0);
    end else if (lane >= 0) begin
      delta($urandom_range(0, 1) != 0 ? SrcRdc : SrcOsc, int'(cur_fsp), lane, group,
            random_steps($urandom_range(0, 1) != 0));
    end
  endtask

  // every lane dirty, then a window whose budget starts no lane, so the stream holds the landing
  task automatic hold_landing();
    for (int l = 0; l < NumLanes; l++) apb_write(int'(cur_fsp), l, 0, random_word());
    check_state("before a held landing");
    pulse_batch(`FMP_APPLY_DRAIN + 2, 1'b0);
  endtask

  task automatic train_read(input int lane, input int group);
    word_ref_t item;
    item.lane = lane;
    item.group = group;
    item.data = '0;
    train_read_items.push_back(item);
  endtask

  task automatic train_beat(input int lane, input int group, input word_t data);
    word_ref_t item;
    item.lane = lane;
    item.group = group;
    item.data = data;
    train_beat_items.push_back(item);
  endtask

  // a valid word of the current set point, or lane -1
  task automatic pick_valid_word(output int lane, output int group);
    lane = -1;
    group = 0;
    for (int tries = 0; tries < 64 && lane < 0; tries++) begin
      int l;
      int g;
      l = $urandom_range(0, NumLanes - 1);
      g = $urandom_range(0, Groups - 1);
      if (valid_model[int'(cur_fsp)][l][g]) begin
        lane = l;
        group = g;
      end
    end
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    do begin
      @(negedge clk);
      guard++;
      if (guard > 20000) begin
        fail("time-out waiting for the queue to drain");
        return;
      end
    end while (!sources_idle() || !u_dut.u_queue.empty || u_dut.s1_valid_reg ||
               u_dut.s2_valid_reg || apply_busy || batch_active || stage_model_valid);
    repeat (2) @(negedge clk);
  endtask

  task automatic pulse_batch(input int budget, input bit countdown);
    win_budget = `FMP_BUDGET_W'(budget);
    budget_countdown = countdown;
    batch_start = 1'b1;
    @(negedge clk);
    batch_start = 1'b0;
  endtask

  task automatic pulse_close();
    win_close = 1'b1;
    @(negedge clk);
    win_close = 1'b0;
    budget_countdown = 1'b0;
    win_budget = '0;
  endtask

  // the acknowledge lost in the window, then the close the arbiter sends a cycle later
  task automatic pulse_lost();
    win_lost = 1'b1;
    @(negedge clk);
    win_lost = 1'b0;
    pulse_close();
  endtask

  task automatic wait_stream_end(input int limit);
    int guard;
    guard = 0;
    while (batch_active && guard < limit) begin
      @(negedge clk);
      guard++;
    end
    if (batch_active) fail("stream did not end");
  endtask

  task automatic read_word(input int target, input int fsp, input int lane, input int group,
                           output word_t data);
    ind_item_t item;
    item.is_read = 1'b1;
    item.target = target;
    item.fsp = fsp;
    item.lane = lane;
    item.group = group;
    item.data = '0;
    item.mask = Codes'($urandom);
    ind_items.push_back(item);
    while (read_results.size() == 0) @(negedge clk);
    data = read_results.pop_front();
  endtask

  task automatic check_state(input string label);
    bit [NumFsp-1:0] fsp_expected;
    word_t data;
    wait_quiet();
    if ({ca_dirty, lane_dirty} !== dirty_model) begin
      fail($sformatf("%s: dirty CA %b lanes %b, expected %b", label, ca_dirty, lane_dirty, dirty_model));
    end
    if (lane_inflight !== '0 || ca_inflight !== '0) begin
      fail($sformatf("%s: in flight CA %b lanes %b", label, ca_inflight, lane_inflight));
    end
    if (response_model.size() != 0) fail($sformatf("%s: responses missing", label));
    if (word_set_model.size() != 0) fail($sformatf("%s: word_set pulses missing", label));
    for (int f = 0; f < NumFsp; f++) begin
      fsp_expected[f] = 1'b1;
      for (int l = 0; l < NumLanes; l++)
      for (int g = 0; g < Groups; g++) if (!valid_model[f][l][g]) fsp_expected[f] = 1'b0;
    end
    if (fsp_valid !== fsp_expected) begin
      fail($sformatf("%s: fsp_valid %b, expected %b", label, fsp_valid, fsp_expected));
    end
    for (int f = 0; f < NumFsp; f++) begin
      for (int l = 0; l < NumLanes; l++) begin
        for (int g = 0; g < Slots; g++) begin
          if (valid_model[f][l][g] && word_exists(l, g)) begin
            read_word(TargetPending, f, l, g, data);
            if (data !== pending_model[f][l][g]) begin
              fail($sformatf("%s: pending %0d/%0d/%0d reads %h, expected %h", label, f, l, g, data,
                             pending_model[f][l][g]));
            end
            read_word(TargetActive, f, l, g, data);
            if (active_known[f][l][g] && data !== active_model[f][l][g]) begin
              fail($sformatf("%s: active %0d/%0d/%0d reads %h, expected %h", label, f, l, g, data,
                             active_model[f][l][g]));
            end
          end
        end
      end
    end
    $display("%s: checked at cycle %0d", label, cycle);
  endtask

  // full batch with all-ones budget, sending every dirty lane
  task automatic flush_batch(input string label, input bit measure);
    bit all_lanes;
    all_lanes = (dirty_model == '1);
    pulse_batch(AllOnes, 1'b0);
    wait_stream_end(400);
    if (measure && all_lanes) begin
      if (batch_length > MaxBatchCycles) begin
        fail($sformatf("%s: full batch took %0d cycles", label, batch_length));
      end
      if (batch_length > worst_full_batch) worst_full_batch = batch_length;
    end
    pulse_close();
  endtask

  initial begin
    word_t data;
    int accepted;

    cur_fsp = '0;
    fsp_reload = 1'b0;
    ind_mask = '1;
    cfg_ch_en = '1;
    cfg_train_program = '0;
    cfg_train_lanes = '0;
    train_start = 1'b0;
    seq_train_start = 1'b0;
    train_start_held = 1'b0;
    train_busy = 1'b0;
    masked_writes = 0;
    write_cancels = 0;
    splits = 0;
    cancel_responses = 0;
    guard_drops = 0;
    guard_queued_drops = 0;
    guard_unguarded = 0;
    vref_responses = 0;
    vref_merges = 0;
    vref_clamps = 0;
    vref_cancels = 0;
    vref_write_cancels = 0;
    vref_guard_drops = 0;
    vref_guard_queued = 0;
    vref_passed = 0;
    vref_ahead_takes = 0;
    partial_word_sets = 0;
    ca_stale_responses = 0;
    ca_word_sets = 0;
    ca_served_count = 0;
    ca_kept_dirty = 0;
    ca_withdrawn = 0;
    ca_beats = 0;
    ca_refused = 0;
    absent_refused = 0;
    batch_lanes_only = 1'b0;
    ca_mode = $test$plusargs("ca");
    worst_ca_batch = 0;
    worst_ca_first_beat = 0;
    ind_valid = 1'b0;
    ind_write = 1'b0;
    ind_target = '0;
    ind_index = '0;
    ind_wdata = '0;
    rdc_delta_valid = 1'b0;
    osc_delta_valid = 1'b0;
    vref_delta_valid = 1'b0;
    vref_first_model = 1'b0;
    train_wr_valid = 1'b0;
    rdc_delta_fsp = '0;
    rdc_delta_lane = '0;
    rdc_delta_group = '0;
    rdc_delta_step = '0;
    osc_delta_fsp = '0;
    osc_delta_lane = '0;
    osc_delta_group = '0;
    osc_delta_step = '0;
    vref_delta_fsp = '0;
    vref_delta_lane = '0;
    vref_delta_group = '0;
    vref_delta_step = '0;
    train_wr_fsp = '0;
    train_wr_lane = '0;
    train_wr_group = '0;
    train_wr_data = '0;
    train_wr_dirty = 1'b0;
    train_rd_valid = 1'b0;
    train_rd_lane = '0;
    train_rd_group = '0;
    train_beat_valid = 1'b0;
    train_beat_lane = '0;
    train_beat_group = '0;
    train_beat_data = '0;
    batch_start = 1'b0;
    win_close = 1'b0;
    win_lost = 1'b0;
    win_budget = '0;
    budget_countdown = 1'b0;
    lanes_withdrawn = 0;
    dirty_model = '0;
    inflight_model = '0;
    queued_model = '0;
    served_expected = '0;
    stage_model_valid = 1'b0;
    batch_active = 1'b0;
    current_lane = -1;
    worst_full_batch = 0;
    word_sets = 0;
    train_reads = 0;
    train_beats_seen = 0;
    train_beats_dropped = 0;
    reads_both_waiting = 0;
    train_read_taken = 1'b0;
    train_beat_expect = 1'b0;
    for (int f = 0; f < NumFsp; f++)
    for (int l = 0; l < NumLanes; l++)
    for (int g = 0; g < Slots; g++) begin
      valid_model[f][l][g] = 1'b0;
      active_known[f][l][g] = 1'b0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (lane_dirty !== '0 || lane_inflight !== '0 || fsp_valid !== '0 || apply_busy !== 1'b0 ||
        m_code_valid !== 1'b0 || delta_resp_valid !== 1'b0 || lane_served !== '0) begin
      fail("outputs not idle after reset");
    end

    // an initialization window that closes with nothing to stream
    pulse_close();
    repeat (2) @(negedge clk);
    if ({ca_dirty, lane_dirty} !== dirty_model || lane_inflight !== '0 || ca_inflight !== '0 ||
        apply_busy !== 1'b0) begin
      fail($sformatf("close with no batch: dirty CA %b lanes %b, in flight CA %b lanes %b", ca_dirty,
                     lane_dirty, ca_inflight, lane_inflight));
    end

    // stale deltas: no word is valid yet
    for (int i = 0; i < 12; i++) begin
      delta((i % 3 == 2) ? SrcVref : (i % 3 == 1) ? SrcOsc : SrcRdc, $urandom_range(0, NumFsp - 1),
            $urandom_range(0, NumLanes - 1), $urandom_range(0, Groups - 1), random_steps(1'b1));
    end
    check_state("stale deltas");

    // a delta right behind the first write of its word lands on the new value
    for (int g = 0; g < Groups; g++) begin
      apb_write(int'(cur_fsp), 0, g, random_word());
      delta(SrcRdc, int'(cur_fsp), 0, g, random_steps(1'b1));
      wait_quiet();
    end
    check_state("delta behind first write");

    // every word of every set point, the current one last
    for (int f = NumFsp - 1; f >= 0; f--) begin
      for (int l = 0; l < NumLanes; l++) begin
        for (int g = 0; g < Groups; g++) begin
          if ((l + g) % 3 == 0) train_write(f, l, g, random_word());
          else apb_write(f, l, g, random_word());
        end
      end
    end
    check_state("initial load");
    flush_batch("initial batch", 1'b1);
    check_state("initial batch");

    // deltas with saturation and merging
    for (int i = 0; i < 400; i++) begin
      int lane;
      lane = $urandom_range(0, NumLanes - 1);
      delta($urandom_range(0, 2) == 0 ? SrcVref : $urandom_range(0, 1) != 0 ? SrcRdc : SrcOsc, int'(cur_fsp), lane % 2,
            $urandom_range(0, Groups - 1), random_steps($urandom_range(0, 1) != 0));
      if (i % 7 == 0) apb_write(int'(cur_fsp), lane % 2, $urandom_range(0, Groups - 1), random_word());
      if (i % 40 == 0) repeat (3) @(negedge clk);
    end
    check_state("deltas");
    flush_batch("delta batch", 1'b0);
    check_state("delta batch");

    // writes to other set points go to both copies and dirty nothing
    for (int i = 0; i < 40; i++) begin
      int fsp;
      fsp = (int'(cur_fsp) + 1 + $urandom_range(0, NumFsp - 2)) % NumFsp;
      if ((i % 2) != 0) apb_write(fsp, $urandom_range(0, NumLanes - 1), $urandom_range(0, Groups - 1),
                           random_word());
      else delta(SrcRdc, fsp, $urandom_range(0, NumLanes - 1), $urandom_range(0, Groups - 1),
                 random_steps(1'b0));
    end
    check_state("other set points");

    // full batch with changes offered in every cycle of the stream
    for (int l = 0; l < NumLanes; l++) apb_write(int'(cur_fsp), l, $urandom_range(0, Groups - 1), random_word());
    check_state("all lanes dirty");
    pulse_batch(AllOnes, 1'b0);
    while (batch_active) begin
      if (rdc_items.size() < 2) random_change(1'b0, NumLanes);
      if (ind_items.size() < 2) apb_write(int'(cur_fsp), $urandom_range(0, NumLanes - 1),
                                          $urandom_range(0, Groups - 1), random_word());
      if (osc_items.size() < 2) delta(SrcOsc, int'(cur_fsp), $urandom_range(0, NumLanes - 1),
                                      int'(`FMP_GROUP_BYTE), random_steps(1'b1));
      @(negedge clk);
    end
    if (batch_length > MaxBatchCycles) fail($sformatf("busy batch took %0d cycles", batch_length));
    if (batch_length > worst_full_batch) worst_full_batch = batch_length;
    pulse_close();
    check_state("changes during stream");
    if (dirty_model == '0) fail("no lane dirty after changes during the stream");
    flush_batch("follow-up batch", 1'b0);
    check_state("follow-up batch");
    if (lane_dirty !== '0) fail("lanes still dirty after the follow-up batch");
    for (int l = 0; l < NumLanes; l++)
    for (int g = 0; g < Groups; g++)
    if (active_model[int'(cur_fsp)][l][g] !== pending_model[int'(cur_fsp)][l][g]) begin
      fail($sformatf("lane %0d group %0d never reached the code bus", l, g));
    end

    // budget-limited batches closed by the window
    for (int trial = 0; trial < 6; trial++) begin
      for (int l = 0; l < NumLanes; l++) apb_write(int'(cur_fsp), l, $urandom_range(0, Groups - 1), random_word());
      check_state("dirty before a short window");
      pulse_batch(8 + trial * 5, 1'b1);
      while (win_budget != '0) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      pulse_close();
      wait_stream_end(200);
      check_state("short window");
      if (NumLanes > 2 && dirty_model == '0) fail("short window served every lane");
    end
    flush_batch("after short windows", 1'b0);
    check_state("after short windows");

    // queue full: no lane can start, so the stream holds the port until the window closes
    for (int l = 0; l < NumLanes; l++) apb_write(int'(cur_fsp), l, 0, random_word());
    check_state("before back-pressure");
    pulse_batch(`FMP_APPLY_DRAIN + 2, 1'b0);
    accepted = 0;
    for (int i = 0; i < 24; i++) begin
      train_write(int'(cur_fsp), i % NumLanes, i % Groups, random_word());
    end
    repeat (60) @(negedge clk);
    if (train_items.size() != 24 - QueueEntries) begin
      fail($sformatf("%0d entries taken while the stream held the port",
                     24 - train_items.size()));
    end
    apb_write(int'(cur_fsp), 0, 1, random_word());
    repeat (10) @(negedge clk);
    if (ind_items.size() != 1) fail("code write taken into a full queue");
    pulse_close();
    check_state("back-pressure");
    flush_batch("after back-pressure", 1'b0);
    check_state("after back-pressure");

    // a window closing right behind batch_start, with landings still in flight
    for (int trial = 0; trial < 12; trial++) begin
      for (int i = 0; i < 4; i++) begin
        apb_write(int'(cur_fsp), $urandom_range(0, NumLanes - 1), $urandom_range(0, Groups - 1),
                  random_word());
      end
      repeat (4 + trial % 4) @(negedge clk);
      pulse_batch(AllOnes, 1'b0);
      pulse_close();
      wait_stream_end(200);
    end
    check_state("window closed behind batch_start");
    flush_batch("after early closes", 1'b0);
    check_state("after early closes");

    // training reads among code writes, deltas and APB reads, served between landings
    for (int i = 0; i < 60; i++) begin
      int lane;
      int group;
      pick_valid_word(lane, group);
      if (lane >= 0) train_read(lane, group);
      if (i % 3 == 0) random_change(1'b0, NumLanes);
      if (i % 5 == 0) begin
        ind_item_t item;
        item.is_read = 1'b1;
        item.target = (i % 2 != 0) ? TargetActive : TargetPending;
        item.fsp = int'(cur_fsp);
        pick_valid_word(item.lane, item.group);
        item.data = '0;
        item.mask = Codes'($urandom);
        if (item.lane >= 0) ind_items.push_back(item);
      end
      repeat ($urandom_range(0, 4)) @(negedge clk);
    end
    wait_quiet();
    read_results.delete();
    check_state("training reads");

    // back-to-back APB reads do not starve a training read, the two take turns
    for (int i = 0; i < 30; i++) begin
      ind_item_t item;
      item.is_read = 1'b1;
      item.target = TargetPending;
      item.fsp = int'(cur_fsp);
      pick_valid_word(item.lane, item.group);
      item.data = '0;
      item.mask = Codes'($urandom);
      if (item.lane >= 0) ind_items.push_back(item);
    end
    for (int i = 0; i < 10; i++) begin
      int lane;
      int group;
      pick_valid_word(lane, group);
      if (lane >= 0) train_read(lane, group);
    end
    while (train_read_items.size() != 0 && ind_items.size() != 0) @(negedge clk);
    if (train_read_items.size() != 0) fail("training reads waited behind every APB read");
    wait_quiet();
    read_results.delete();

    // training writes: without dirty to both copies of any set point, with dirty as a code write
    for (int i = 0; i < 80; i++) begin
      train_write($urandom_range(0, NumFsp - 1), $urandom_range(0, NumLanes - 1),
                  $urandom_range(0, Groups - 1), random_word(), $urandom_range(0, 3) == 0);
      if (i % 4 == 0) random_change(1'b0, NumLanes);
    end
    check_state("training writes");
    flush_batch("after training writes", 1'b0);
    check_state("after training writes");
    for (int l = 0; l < NumLanes; l++) begin
      for (int g = 0; g < Groups; g++) train_write(int'(cur_fsp), l, g, random_word());
    end
    check_state("training restore");
    if (lane_dirty !== '0) fail("a training write without dirty made a lane dirty");

    // training beats between windows, with a lost acknowledge now and then and changes landing
    for (int i = 0; i < 200; i++) begin
      train_beat($urandom_range(0, NumLanes - 1), $urandom_range(0, Groups - 1), random_word());
      if (i % 9 == 0) random_change(1'b0, NumLanes);
      if (i % 50 == 17) begin
        win_lost = 1'b1;
        @(negedge clk);
        win_lost = 1'b0;
      end else if (i % 25 == 0) begin
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end else begin
        @(negedge clk);
      end
    end
    check_state("training beats");
    flush_batch("after training beats", 1'b0);
    check_state("after training beats");

    // acknowledge lost at every offset into a full batch, and right after a budget close
    for (int trial = 0; trial < 24; trial++) begin
      for (int l = 0; l < NumLanes; l++) begin
        for (int g = 0; g < Groups; g++) begin
          if ($urandom_range(0, 2) != 0) apb_write(int'(cur_fsp), l, g, random_word());
        end
      end
      check_state("dirty before a lost acknowledge");
      if (trial % 3 == 2) begin
        pulse_batch(12 + trial, 1'b1);
        while (win_budget >= LaneBudget) @(negedge clk);
        pulse_close();
        repeat (trial % 4) @(negedge clk);
        win_lost = 1'b1;
        @(negedge clk);
        win_lost = 1'b0;
      end else begin
        pulse_batch(AllOnes, 1'b0);
        repeat (trial) @(negedge clk);
        pulse_lost();
      end
      wait_stream_end(200);
      check_state("lost acknowledge");
    end
    flush_batch("after lost acknowledges", 1'b0);
    check_state("after lost acknowledges");

    // masked code writes change only the codes in the mask, in the pending copy and, for another set
    // point, in both copies; training writes take whole words whatever the mask
    for (int i = 0; i < 160; i++) begin
      int fsp;
      int lane;
      int group;
      fsp = $urandom_range(0, NumFsp - 1);
      lane = $urandom_range(0, NumLanes - 1);
      group = $urandom_range(0, Groups - 1);
      apb_write(fsp, lane, group, random_word(), write_mask(fsp, lane, group));
      if (i % 5 == 0) train_write(fsp, lane, group, random_word(), $urandom_range(0, 1) != 0);
      if (i % 3 == 0) valid_delta();
      if (i % 20 == 0) wait_quiet();
    end
    check_state("masked writes");
    flush_batch("masked writes", 1'b0);
    check_state("masked writes batch");

    // a code write cancels, on its mask, the steps of its word queued ahead of it
    for (int trial = 0; trial < 24; trial++) begin
      int lane;
      int group;
      logic [Codes-1:0] mask;
      if (trial % 2 == 0) hold_landing();
      pick_valid_word(lane, group);
      if (lane < 0) continue;
      delta(SrcRdc, int'(cur_fsp), lane, group, random_steps(1'b1));
      delta(SrcOsc, int'(cur_fsp), lane, group, random_steps(1'b1));
      wait_taken();
      repeat (trial % 4) @(negedge clk);
      mask = Codes'($urandom);
      apb_write(int'(cur_fsp), lane, group, random_word(), trial % 6 == 5 ? '1 : mask);
      wait_taken();
      delta(SrcRdc, int'(cur_fsp), lane, group, random_steps(1'b1));
      wait_taken();
      if (trial % 3 == 0) apb_write(int'(cur_fsp), lane, group, random_word(), ~mask);
      delta(SrcRdc, int'(cur_fsp), lane, group, random_steps(1'b1));
      wait_taken();
      if (trial % 2 == 0) begin
        repeat (10) @(negedge clk);
        pulse_close();
      end
      check_state("cancelled steps");
      flush_batch("cancelled steps", 1'b0);
    end
    check_state("after cancelled steps");

    // a running training program drops every delta to the words it replaces
    for (int trial = 0; trial < 36; trial++) begin
      int program_number;
      int held;
      bit hold;
      program_number = trial % 6;
      held = (trial % 3 == 2) ? int'($urandom_range(1, 6)) : 0;
      hold = trial % 2 == 0;
      if (hold) hold_landing();
      for (int i = 0; i < 6; i++) valid_delta();
      wait_taken();
      fork
        train_program(program_number, `FMP_MAX_LANES'($urandom), $urandom_range(1, 80), held);
        begin
          if (hold) begin
            repeat ($urandom_range(1, 6)) @(negedge clk);
            pulse_close();
          end
        end
        begin
          for (int i = 0; i < 60; i++) begin
            if ($urandom_range(0, 2) == 0) valid_delta();
            if ($urandom_range(0, 9) == 0) begin
              int lane;
              int group;
              pick_valid_word(lane, group);
              if (lane >= 0) apb_write(int'(cur_fsp), lane, group, random_word(), write_mask(int'(cur_fsp), lane, group));
            end
            @(negedge clk);
          end
        end
      join
      check_state("training guard");
      flush_batch("training guard", 1'b0);
    end
    check_state("after training guard");

    // read VREF steps: clamped at either end of code 5, cancelled by a masked write of code 5, kept by
    // a masked write of code 7 alone
    for (int trial = 0; trial < 16; trial++) begin
      int lane;
      word_t word;
      logic [Codes-1:0] mask;
      lane = $urandom_range(0, NumLanes - 1);
      word = random_word();
      word[8*VrefCode+:8] = (trial % 2 == 0) ? 8'd255 : 8'd0;
      apb_write(int'(cur_fsp), lane, int'(`FMP_GROUP_BYTE), word);
      vref_step(int'(cur_fsp), lane, trial % 2 == 0);
      wait_quiet();
      if (trial % 4 < 2) hold_landing();
      vref_step(int'(cur_fsp), lane, trial % 2 != 0);
      wait_taken();
      mask = '0;
      mask[(trial % 4 == 1) ? 7 : VrefCode] = 1'b1;
      apb_write(int'(cur_fsp), lane, int'(`FMP_GROUP_BYTE), random_word(), mask);
      vref_step(int'(cur_fsp), lane, $urandom_range(0, 1) != 0);
      wait_taken();
      if (trial % 4 < 2) begin
        repeat (4) @(negedge clk);
        pulse_close();
      end
      check_state("read VREF steps");
      flush_batch("read VREF steps", 1'b0);
    end
    check_state("after read VREF steps");

    // a read DQ 2D program drops the VREF steps to its lanes from START to its end, one queued before
    // START included, and VREF steps to other lanes land
    for (int trial = 0; trial < 12; trial++) begin
      logic [`FMP_MAX_LANES-1:0] lanes;
      lanes = `FMP_MAX_LANES'($urandom) | `FMP_MAX_LANES'(1);
      hold_landing();
      for (int l = 0; l < NumLanes; l++) vref_step(int'(cur_fsp), l, $urandom_range(0, 1) != 0);
      wait_taken();
      fork
        train_program(2, lanes, $urandom_range(10, 60), (trial % 3 == 2) ? int'($urandom_range(1, 4)) : 0);
        begin
          repeat ($urandom_range(2, 8)) @(negedge clk);
          pulse_close();
        end
        begin
          for (int i = 0; i < 40; i++) begin
            if ($urandom_range(0, 3) == 0) vref_step(int'(cur_fsp), $urandom_range(0, NumLanes - 1), $urandom_range(0, 1) != 0);
            @(negedge clk);
          end
        end
      join
      check_state("read DQ 2D guard");
      flush_batch("read DQ 2D guard", 1'b0);
    end
    check_state("after read DQ 2D guard");

    // all three tracker ports busy at once, with code writes taking turns
    for (int i = 0; i < 400; i++) begin
      int lane;
      int group;
      if (rdc_items.size() < 3) random_change(1'b0, NumLanes);
      pick_valid_word(lane, group);
      if (lane >= 0 && rdc_items.size() < 3) delta(SrcRdc, int'(cur_fsp), lane, group, random_steps(1'b0));
      if (lane >= 0 && osc_items.size() < 3) delta(SrcOsc, int'(cur_fsp), lane, group, random_steps(1'b0));
      if (lane >= 0 && vref_items.size() < 3) vref_step(int'(cur_fsp), lane, $urandom_range(0, 1) != 0);
      if (i % 16 == 0) apb_write(int'(cur_fsp), $urandom_range(0, NumLanes - 1), $urandom_range(0, Groups - 1),
                                 random_word(), '1);
      @(negedge clk);
    end
    check_state("three tracker ports");
    flush_batch("three tracker ports", 1'b0);
    check_state("after three tracker ports");

    // random traffic with random windows
    for (int round = 0; round < 30; round++) begin
      int length;
      length = $urandom_range(5, 60);
      for (int i = 0; i < length; i++) begin
        if ($urandom_range(0, 2) != 0) random_change(1'b1, NumLanes);
        @(negedge clk);
      end
      if (!batch_active && !apply_busy) begin
        batch_lanes_only = ca_mode && $urandom_range(0, 3) == 0;
        pulse_batch($urandom_range(0, 1) != 0 ? AllOnes : int'($urandom_range(0, 40)),
                    $urandom_range(0, 1) != 0);
        for (int i = 0; i < $urandom_range(4, 70); i++) begin
          if ($urandom_range(0, 1) != 0) random_change(1'b1, NumLanes);
          @(negedge clk);
        end
        pulse_close();
        batch_lanes_only = 1'b0;
      end
    end
    check_state("random traffic");

    if (ca_mode) begin
      // CA words of every channel and set point, the current one last
      for (int f = NumFsp - 1; f >= 0; f--) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (c % 2 == 0) apb_write(f, c * LanesPerChannel, CaGroup, random_word());
          else train_write(f, c * LanesPerChannel, CaGroup, random_word(), f == int'(cur_fsp));
        end
      end
      check_state("CA words loaded");
      flush_batch("CA words loaded", 1'b0);
      check_state("CA batch");

      // every lane word and every CA word in one window of 64 cycles
      for (int trial = 0; trial < 4; trial++) begin
        for (int l = 0; l < NumLanes; l++) begin
          for (int g = 0; g < Groups; g++) apb_write(int'(cur_fsp), l, g, random_word());
        end
        for (int c = 0; c < NumChannels; c++) apb_write(int'(cur_fsp), c * LanesPerChannel, CaGroup, random_word());
        check_state("every unit dirty");
        if (dirty_model != '1) fail("not every unit dirty before the full window");
        pulse_batch(WindowCycles, 1'b1);
        wait_stream_end(200);
        if (beats_in_batch != NumLanes * Groups + NumChannels) begin
          fail($sformatf("full window sent %0d beats", beats_in_batch));
        end
        if (first_beat_offset > FirstBeatLimit) fail($sformatf("first beat %0d cycles after batch_start", first_beat_offset));
        if (batch_length >= WindowCycles) fail($sformatf("full window took %0d cycles", batch_length + 1));
        if (batch_length > worst_ca_batch) worst_ca_batch = batch_length;
        if (first_beat_offset > worst_ca_first_beat) worst_ca_first_beat = first_beat_offset;
        pulse_close();
        check_state("full window");
        if (dirty_model != '0) fail("a unit missed the full window");
      end

      // a residency window takes the lanes only
      for (int trial = 0; trial < 4; trial++) begin
        for (int c = 0; c < NumChannels; c++) apb_write(int'(cur_fsp), c * LanesPerChannel, CaGroup, random_word());
        for (int l = 0; l < NumLanes; l += 3) apb_write(int'(cur_fsp), l, trial % Groups, random_word());
        check_state("before a residency batch");
        batch_lanes_only = 1'b1;
        pulse_batch(AllOnes, 1'b0);
        wait_stream_end(200);
        pulse_close();
        batch_lanes_only = 1'b0;
        check_state("residency batch");
        if (ca_dirty != '1 || lane_dirty != '0) fail("a residency batch did not leave exactly the CA units");
        flush_batch("after a residency batch", 1'b0);
        check_state("after a residency batch");
      end

      // budgets: a CA unit starts with room for its beat and the drain, a lane needs more
      for (int trial = 0; trial < 10; trial++) begin
        int budget;
        budget = (trial < 8) ? CaBudget - 1 + trial % 4 : CaBudget + NumChannels - 1;
        for (int c = 0; c < NumChannels; c++) apb_write(int'(cur_fsp), c * LanesPerChannel, CaGroup, random_word());
        if (trial % 8 >= 4) apb_write(int'(cur_fsp), NumLanes - 1, 0, random_word());
        check_state("before a small budget");
        pulse_batch(budget, trial >= 8);
        repeat (20) @(negedge clk);
        pulse_close();
        wait_stream_end(200);
        check_state("small budget");
        flush_batch("after a small budget", 1'b0);
      end
      flush_batch("after small budgets", 1'b0);
      check_state("after small budgets");

      // lost acknowledges at every offset into the CA part of a batch
      for (int trial = 0; trial < 3 * NumChannels + 6; trial++) begin
        for (int c = 0; c < NumChannels; c++) apb_write(int'(cur_fsp), c * LanesPerChannel, CaGroup, random_word());
        apb_write(int'(cur_fsp), 0, trial % Groups, random_word());
        check_state("CA dirty before a lost acknowledge");
        pulse_batch(AllOnes, 1'b0);
        repeat (trial) @(negedge clk);
        pulse_lost();
        wait_stream_end(200);
        check_state("CA lost acknowledge");
      end
      flush_batch("after CA lost acknowledges", 1'b0);
      check_state("after CA lost acknowledges");

      // tracker deltas naming a CA word come back stale
      for (int i = 0; i < 24; i++) begin
        delta(i % 3 == 0 ? SrcRdc : i % 3 == 1 ? SrcOsc : SrcVref, int'(cur_fsp),
              $urandom_range(0, NumChannels - 1) * LanesPerChannel, CaGroup, random_steps(1'b1));
      end
      check_state("CA deltas");

      // training reads, beats and writes of CA words
      for (int i = 0; i < 40; i++) begin
        int lane;
        lane = $urandom_range(0, NumChannels - 1) * LanesPerChannel;
        case (i % 4)
          0: train_read(lane, CaGroup);
          1: train_beat(lane, CaGroup, random_word());
          2: train_write(int'(cur_fsp), lane, CaGroup, random_word(), 1'b0);
          default: train_write($urandom_range(0, NumFsp - 1), lane, CaGroup, random_word(), i % 8 == 7);
        endcase
        if (i % 5 == 0) random_change(1'b0, NumLanes);
        @(negedge clk);
      end
      check_state("CA training traffic");
      flush_batch("after CA training traffic", 1'b0);
      for (int c = 0; c < NumChannels; c++) train_write(int'(cur_fsp), c * LanesPerChannel, CaGroup, random_word());
      check_state("CA training restore");
      if (ca_dirty !== '0) fail("a training write without dirty made a CA unit dirty");

      // an index naming group 3 at any other lane is refused
      for (int l = 0; l < `FMP_MAX_LANES; l++) begin
        if (!word_exists(l, CaGroup)) begin
          word_t data;
          apb_write(int'(cur_fsp), l, CaGroup, random_word());
          read_word(TargetPending, int'(cur_fsp), l, CaGroup, data);
          if (data !== '0) fail($sformatf("unmapped CA index at lane %0d read %h", l, data));
        end
      end
      check_state("unmapped CA indexes");
    end

    // a set point switch sends the whole record of the new set point
    for (int l = 0; l < NumLanes; l++) apb_write(int'(cur_fsp), l, 2, random_word());
    check_state("before set point change");
    cur_fsp = `FMP_FSP_W'((int'(cur_fsp) + 1) % NumFsp);
    dirty_model = '0;
    @(negedge clk);
    if (lane_dirty !== '0 || ca_dirty !== '0) fail("old set point still dirty after the switch");
    for (int u = 0; u < NumUnits; u++) dirty_model[u] = unit_slots(int'(cur_fsp), u) != '0;
    repeat (3) @(negedge clk);
    if ({ca_dirty, lane_dirty} !== dirty_model) begin
      fail($sformatf("units dirty after the switch CA %b lanes %b, expected %b", ca_dirty, lane_dirty,
                     dirty_model));
    end
    for (int i = 0; i < 30; i++) random_change(1'b0, NumLanes);
    check_state("new set point");
    flush_batch("new set point", 1'b0);
    check_state("new set point batch");

    // a frequency change to the current set point sends its whole record again
    for (int l = 0; l < NumLanes; l += 2) apb_write(int'(cur_fsp), l, 0, random_word());
    check_state("before a reload");
    fsp_reload = 1'b1;
    dirty_model = '0;
    @(negedge clk);
    fsp_reload = 1'b0;
    if (lane_dirty !== '0 || ca_dirty !== '0) fail("dirty units not cleared by the reload");
    for (int u = 0; u < NumUnits; u++) dirty_model[u] = unit_slots(int'(cur_fsp), u) != '0;
    repeat (3) @(negedge clk);
    if ({ca_dirty, lane_dirty} !== dirty_model) begin
      fail($sformatf("units dirty after the reload CA %b lanes %b, expected %b", ca_dirty, lane_dirty,
                     dirty_model));
    end
    check_state("reload");
    flush_batch("reload", 1'b0);
    check_state("reload batch");

    // a set point the build lacks names no word: indirect accesses are refused at once, and a
    // training write or a delta naming one changes nothing
    if (NumFsp < 4) begin
      word_t data;
      for (int f = NumFsp; f < 4; f++) begin
        for (int l = 0; l < NumLanes; l++) begin
          for (int g = 0; g < Groups; g++) begin
            apb_write(f, l, g, random_word());
            read_word(TargetPending, f, l, g, data);
            if (data !== '0)
              fail($sformatf("pending word of absent set point %0d lane %0d group %0d read %h", f, l, g, data));
            read_word(TargetActive, f, l, g, data);
            if (data !== '0)
              fail($sformatf("active word of absent set point %0d lane %0d group %0d read %h", f, l, g, data));
            train_write(f, l, g, random_word(), (l + g) % 2 == 0);
            delta(SrcRdc, f, l, g, random_steps(1'b1));
            delta(SrcOsc, f, l, g, random_steps(1'b1));
            delta(SrcVref, f, l, g, random_steps(1'b1));
          end
        end
      end
      check_state("absent set points");
      if (absent_refused == 0) fail("no index of an absent set point reached the code file");
    end

    // reset in the middle of a stream with every source busy, then a code write and a delta in
    // the first cycle after it
    for (int l = 0; l < NumLanes; l++) apb_write(int'(cur_fsp), l, 1, random_word());
    check_state("before reset");
    pulse_batch(AllOnes, 1'b0);
    repeat (5) begin
      random_change(1'b0, NumLanes);
      apb_write(int'(cur_fsp), $urandom_range(0, NumLanes - 1), 0, random_word());
      @(negedge clk);
    end
    rst_n = 1'b0;
    win_budget = '0;
    rdc_items.delete();
    osc_items.delete();
    vref_items.delete();
    train_items.delete();
    ind_items.delete();
    repeat (2) @(negedge clk);
    apb_write(int'(cur_fsp), 1, 2, random_word());
    delta(SrcRdc, int'(cur_fsp), 1, 2, random_steps(1'b1));
    train_write(int'(cur_fsp), 0, 0, random_word());
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (lane_inflight !== '0 || apply_busy !== 1'b0 || m_code_valid !== 1'b0 || lane_served !== '0) begin
      fail("outputs not idle after a reset in mid-stream");
    end
    check_state("after reset");
    if (lane_dirty === '0) fail("nothing landed after reset");
    flush_batch("after reset", 1'b0);
    check_state("after reset batch");

    $display("RESULT code_file_full_batch_cycles %0d", worst_full_batch);
    if (ca_mode) begin
      $display("RESULT code_file_ca_window_cycles %0d", worst_ca_batch + 1);
      $display("RESULT code_file_ca_first_beat_cycles %0d", worst_ca_first_beat);
      $display("CA: stale deltas %0d, word sets %0d, served %0d, kept dirty by a residency %0d, withdrawn %0d, units started %0d, refused indexes %0d",
               ca_stale_responses, ca_word_sets, ca_served_count, ca_kept_dirty, ca_withdrawn, ca_beats,
               ca_refused);
      if (ca_stale_responses == 0 || ca_word_sets == 0 || ca_served_count == 0 || ca_kept_dirty == 0 ||
          ca_withdrawn == 0 || ca_beats == 0 || ca_refused == 0) begin
        fail("a case of the CA units was not reached");
      end
    end
    $display("merges %0d, stale %0d, saturated %0d, forwarded %0d, full-queue cycles %0d, withdrawn %0d",
             merges, stale_responses, saturations, forwarded, queue_full_cycles, lanes_withdrawn);
    $display("clamps that moved the code %0d, merged responses with a step applied %0d, with a clamp %0d",
             partial_clamps, merged_applied, merged_clamps);
    $display("delta_busy high in %0d cycles", delta_busy_cycles);
    $display("training reads %0d (%0d cycles beside an APB read), beats %0d sent %0d dropped, word sets %0d",
             train_reads, reads_both_waiting, train_beats_seen, train_beats_dropped, word_sets);
    $display("masked writes %0d, cancels %0d, splits %0d, dropped responses %0d, guard drops %0d (%0d queued), unguarded during training %0d",
             masked_writes, write_cancels, splits, cancel_responses, guard_drops, guard_queued_drops,
             guard_unguarded);
    $display("vref merges %0d", vref_merges);
    $display("vref responses %0d, clamped %0d, dropped %0d, cancelled by writes %0d, guard drops %0d (%0d queued), passed over %0d, taken ahead %0d, partial word sets %0d",
             vref_responses, vref_clamps, vref_cancels, vref_write_cancels, vref_guard_drops,
             vref_guard_queued, vref_passed, vref_ahead_takes, partial_word_sets);
    if (vref_responses == 0 || vref_merges == 0 || vref_clamps == 0 || vref_cancels == 0 || vref_write_cancels == 0 ||
        vref_guard_drops == 0 || vref_guard_queued == 0 || vref_passed == 0 || vref_ahead_takes == 0 ||
        partial_word_sets == 0) begin
      fail("a case of the read VREF port was not reached");
    end
    if (masked_writes == 0 || write_cancels == 0 || splits == 0 || cancel_responses == 0 || guard_drops == 0 ||
        guard_queued_drops == 0 || guard_unguarded == 0) begin
      fail("a case of the mask, the cancel or the guard was not reached");
    end
    if (merges == 0 || stale_responses == 0 || saturations == 0 || forwarded == 0 ||
        queue_full_cycles == 0 || lanes_withdrawn == 0 || train_reads == 0 || reads_both_waiting == 0 ||
        train_beats_seen == 0 || train_beats_dropped == 0 || word_sets == 0 || delta_busy_cycles == 0 ||
        partial_clamps == 0 || merged_applied == 0 || merged_clamps == 0) begin
      fail("a case was not reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: time-out");
    $fatal(1, "time-out");
  end

endmodule
