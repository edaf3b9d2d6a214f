`include "fmp_defs.vh"

module fmp_code_file_sva #(
  parameter int NUM_CHANNELS = 4,
  parameter int NUM_RANKS = 2,
  parameter int NUM_FSP = 4,
  parameter int NUM_LANES = 16,
  parameter int ADDR_W = 8,
  parameter int WORDS = 208
) (
  input logic clk,
  input logic rst_n,
  input logic [`FMP_FSP_W-1:0] cur_fsp,

  input logic ind_code_done,
  input logic rdc_delta_valid,
  input logic rdc_delta_ready,
  input logic osc_delta_valid,
  input logic osc_delta_ready,
  input logic vref_delta_valid,
  input logic vref_delta_ready,
  input logic [`FMP_FSP_W-1:0] vref_delta_fsp,
  input logic [`FMP_LANE_W-1:0] vref_delta_lane,
  input logic [`FMP_GROUP_SEL_W-1:0] vref_delta_group,
  input logic [`FMP_DELTA_VEC_W-1:0] vref_delta_step,
  input logic train_wr_valid,
  input logic train_wr_ready,
  input logic [`FMP_FSP_W-1:0] train_wr_fsp,
  input logic apb_take,

  input logic [NUM_LANES-1:0] lane_dirty,
  input logic [NUM_LANES-1:0] lane_inflight,
  input logic [NUM_LANES-1:0] lane_served,
  input logic [NUM_CHANNELS-1:0] ca_dirty,
  input logic [NUM_CHANNELS-1:0] ca_inflight,
  input logic [NUM_CHANNELS-1:0] ca_served,
  input logic batch_start,
  input logic batch_lanes_only,
  input logic snapshot,
  input logic win_close,
  input logic [`FMP_BUDGET_W-1:0] win_budget,
  input logic apply_busy,
  input logic m_code_valid,
  input logic [`FMP_CH_W-1:0] m_code_channel,
  input logic [`FMP_RANK_W-1:0] m_code_rank,
  input logic [`FMP_BYTE_W-1:0] m_code_byte,
  input logic [`FMP_GROUP_SEL_W-1:0] m_code_group,

  input logic [1:0] state,
  input logic [`FMP_FSP_W-1:0] stream_fsp,
  input logic [WORDS-1:0] word_valid,
  input logic [4:0] queue_count,
  input logic queue_stage_valid,
  input logic queue_append,
  input logic queue_pop,
  input logic queue_merge,
  input logic [ADDR_W-1:0] queue_stage_addr,
  input logic [ADDR_W-1:0] queue_entry_addr[16],
  input logic [15:0] queue_slot_valid,
  input logic [15:0] queue_youngest,
  input logic [15:0] queue_head_select,
  input logic [15:0] queue_match,
  input logic [15:0] queue_candidate,
  input logic landing_pop,
  input logic pending_write,
  input logic active_landing_write,
  input logic s1_valid,
  input logic [`FMP_FSP_W-1:0] s1_fsp,
  input logic s2_valid,
  input logic s2_set_dirty,
  input logic b2_last,
  input logic [`FMP_UNIT_W-1:0] b2_unit,
  input logic b2_stream,
  input logic kill_b2,

  input logic win_lost,
  input logic train_beat_valid,
  input logic [`FMP_LANE_W-1:0] train_beat_lane,
  input logic [`FMP_GROUP_SEL_W-1:0] train_beat_group,
  input logic [`FMP_GROUP_W-1:0] train_beat_data,
  input logic [`FMP_GROUP_W-1:0] m_code_data,
  input logic train_rd_valid,
  input logic [`FMP_LANE_W-1:0] train_rd_lane,
  input logic [`FMP_GROUP_SEL_W-1:0] train_rd_group,
  input logic train_rd_done,
  input logic word_set_valid,
  input logic [`FMP_LANE_W-1:0] word_set_lane,
  input logic [`FMP_GROUP_SEL_W-1:0] word_set_group,
  input logic [`FMP_FSP_W-1:0] word_set_fsp,
  input logic [`FMP_CODES_PER_GROUP-1:0] word_set_codes,
  input logic [`FMP_FSP_W-1:0] s2_fsp,
  input logic [`FMP_CODES_PER_GROUP-1:0] s2_mask,
  input logic queue_empty,
  input logic [`FMP_SRC_W-1:0] queue_stage_source,
  input logic [`FMP_SRC_W-1:0] queue_entry_source[16],
  input logic [`FMP_SRC_W-1:0] s1_source,
  input logic delta_busy,
  input logic s2_write,
  input logic s2_delta,
  input logic [`FMP_LANE_W-1:0] s2_lane,
  input logic [`FMP_GROUP_SEL_W-1:0] s2_group,
  input logic beat_active_write,

  input logic [`FMP_GROUP_W-1:0] s1_data,
  input logic delta_resp_valid,
  input logic [`FMP_GROUP_SEL_W-1:0] delta_resp_group,
  input logic delta_resp_cancel,
  input logic [`FMP_CODES_PER_GROUP-1:0] delta_resp_mask,
  input logic [`FMP_CODES_PER_GROUP-1:0] delta_resp_sat,
  input logic [`FMP_DELTA_VEC_W-1:0] delta_resp_applied,
  input logic delta_resp_stale
);

  localparam int QueueDepth = 16;
  localparam int Groups = `FMP_NUM_GROUPS;
  localparam int Slots = `FMP_GUARD_W;
  localparam int CaGroup = int'(`FMP_GROUP_CA);
  localparam int NumUnits = NUM_LANES + NUM_CHANNELS;
  localparam int FspWords = NUM_LANES * Groups + NUM_CHANNELS;
  localparam logic [1:0] StateStream = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // a check that looks three edges back also waits for the two edges before
  logic live_2q;
  logic live_3q;
  always @(posedge clk) {live_3q, live_2q} <= {live_2q, live_q};

  // unit of the beat: its lane from channel, rank and byte, or the channel's CA unit for group 3
  logic [`FMP_LANE_W-1:0] beat_lane;
  int beat_unit;
  logic [Slots-1:0] beat_unit_groups;
  logic has_next_group;
  logic [`FMP_GROUP_SEL_W-1:0] next_group;
  logic [`FMP_GROUP_SEL_W-1:0] first_group;
  logic [NumUnits-1:0] units_dirty;
  logic [NumUnits-1:0] units_inflight;
  logic [NumUnits-1:0] units_served;

  assign units_dirty = {ca_dirty, lane_dirty};
  assign units_inflight = {ca_inflight, lane_inflight};
  assign units_served = {ca_served, lane_served};

  always_comb begin
    if (NUM_RANKS > 1) begin
      beat_lane = {m_code_channel, m_code_rank, m_code_byte};
    end else begin
      beat_lane = `FMP_LANE_W'({m_code_channel, m_code_byte});
    end
    beat_unit_groups = '0;
    if (int'(m_code_group) == CaGroup) begin
      int word;
      beat_unit = NUM_LANES + int'(m_code_channel);
      word = int'(stream_fsp) * FspWords + NUM_LANES * Groups + int'(m_code_channel);
      if (word < WORDS && int'(m_code_channel) < NUM_CHANNELS) beat_unit_groups[CaGroup] = word_valid[word];
    end else begin
      beat_unit = int'(beat_lane);
      for (int g = 0; g < Groups; g++) begin
        int word;
        word = int'(stream_fsp) * FspWords + int'(beat_lane) * Groups + g;
        if (word < WORDS) beat_unit_groups[g] = word_valid[word];
      end
    end
    has_next_group = 1'b0;
    next_group = '0;
    for (int g = Slots - 1; g >= 0; g--) begin
      if (g > int'(m_code_group) && beat_unit_groups[g]) begin
        has_next_group = 1'b1;
        next_group = g[`FMP_GROUP_SEL_W-1:0];
      end
    end
    first_group = '0;
    for (int g = Slots - 1; g >= 0; g--) begin
      if (beat_unit_groups[g]) first_group = g[`FMP_GROUP_SEL_W-1:0];
    end
  end

  // batch window as seen from the ports
  logic batch_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_open <= 1'b0;
    end else if (batch_start) begin
      batch_open <= 1'b1;
    end else if (!apply_busy) begin
      batch_open <= 1'b0;
    end
  end

  // queue
  a_queue_bound :
  assert property (int'(queue_count) <= QueueDepth);
  a_queue_no_overflow :
  assert property (queue_append && !queue_pop |-> int'(queue_count) < QueueDepth);
  a_queue_no_underflow :
  assert property (queue_pop |-> queue_count != 0);
  a_stage_has_room :
  assert property (queue_stage_valid |-> int'(queue_count) < QueueDepth);
  a_ready_low_full :
  assert property ((int'(queue_count) + int'(queue_stage_valid) >= QueueDepth) |->
                   !rdc_delta_ready && !osc_delta_ready && !vref_delta_ready && !train_wr_ready && !apb_take);
  // the match taken at the push agrees with a compare of the staged word
  logic [QueueDepth-1:0] stage_word_match;
  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      stage_word_match[i] = queue_slot_valid[i] && queue_entry_addr[i] == queue_stage_addr;
    end
  end

  a_queue_match_current :
  assert property (queue_stage_valid |-> queue_match == stage_word_match);
  a_queue_youngest_single :
  assert property (queue_stage_valid |-> $onehot0(stage_word_match & queue_youngest));
  a_queue_candidate_youngest :
  assert property (queue_stage_valid |->
                   $onehot0(queue_candidate) && (queue_candidate & ~(queue_match & queue_youngest)) == '0);
  a_queue_merge_needs_candidate :
  assert property (queue_merge |-> queue_stage_valid && queue_candidate != '0);
  a_queue_no_merge_into_leaving_head :
  assert property (queue_merge && queue_pop |-> (queue_candidate & queue_head_select) == '0);
  a_one_entry_per_cycle :
  assert property ($onehot0(
      {apb_take, train_wr_valid && train_wr_ready, rdc_delta_valid && rdc_delta_ready,
       osc_delta_valid && osc_delta_ready, vref_delta_valid && vref_delta_ready}
  ));

  // tracker ports: the vref port waits behind at most one delta of another port, and a waiting rdc or
  // osc delta behind at most one vref delta
  logic rdc_take;
  logic osc_take;
  logic vref_take;
  assign rdc_take = rdc_delta_valid && rdc_delta_ready;
  assign osc_take = osc_delta_valid && osc_delta_ready;
  assign vref_take = vref_delta_valid && vref_delta_ready;

  a_vref_passed_once :
  assert property (rst_n && live_q && vref_delta_valid && !vref_take && (rdc_take || osc_take) |=>
                   !(rdc_take || osc_take));
  a_others_passed_once :
  assert property (rst_n && live_q &&
                   ((rdc_delta_valid && !rdc_take) || (osc_delta_valid && !osc_take)) && vref_take |=>
                   !vref_take);
  c_vref_passed :
  cover property (vref_delta_valid && !vref_take && (rdc_take || osc_take) ##1 vref_take);
  c_vref_ahead :
  cover property (rdc_delta_valid && vref_take);

  // the vref port holds its delta until it is taken
  a_vref_held :
  assert property (rst_n && live_q && vref_delta_valid && !vref_delta_ready |=>
                   vref_delta_valid && $stable(vref_delta_fsp) && $stable(vref_delta_lane) &&
                   $stable(vref_delta_group) && $stable(vref_delta_step));

  // landing
  a_no_landing_in_stream :
  assert property (state == StateStream |-> !landing_pop && !pending_write && !active_landing_write);
  a_dirty_current_fsp :
  assert property (rst_n && live_q && s2_valid && s2_set_dirty |-> $past(s1_valid && s1_fsp == cur_fsp));
  a_fsp_change_clears_dirty :
  assert property (rst_n && live_q && cur_fsp != $past(cur_fsp) |=> units_dirty == '0);

  // a set point the build lacks has no words of its own, so it is never current and never written
  a_cur_fsp_present :
  assert property (cur_fsp < NUM_FSP);
  a_write_fsp_present :
  assert property (s2_valid && (s2_write || active_landing_write) |-> s2_fsp < NUM_FSP);

  // stream
  logic stream_beat;
  assign stream_beat = m_code_valid && b2_stream;

  a_beat_in_stream :
  assert property (stream_beat |-> state == StateStream && apply_busy && batch_open);
  a_beat_unit_in_flight :
  assert property (stream_beat |-> beat_unit < NumUnits && units_inflight[beat_unit]);
  a_beat_word_valid :
  assert property (stream_beat |-> beat_unit_groups[m_code_group]);
  a_unit_first_group :
  assert property (rst_n && live_q && stream_beat && !($past(stream_beat) && $past(beat_unit) == beat_unit) |->
                   m_code_group == first_group);
  a_unit_consecutive :
  assert property (rst_n && live_q && stream_beat && has_next_group |=>
                   stream_beat && beat_unit == $past(beat_unit) && m_code_group == $past(next_group));
  a_units_ascending :
  assert property (rst_n && live_q && stream_beat && $past(stream_beat) |-> beat_unit >= $past(beat_unit));
  a_ca_beat_fields :
  assert property (m_code_valid && int'(m_code_group) == CaGroup |->
                   m_code_rank == '0 && m_code_byte == '0 && int'(m_code_channel) < NUM_CHANNELS);
  a_served_after_last_beat :
  assert property (rst_n && live_q && b2_last && !kill_b2 |=>
                   units_served == (NumUnits'(1) << $past(b2_unit)));
  a_served_in_flight :
  assert property (rst_n && live_q && units_served != '0 |-> $onehot(units_served) &&
                   ((units_served & $past(units_inflight)) == units_served));
  a_served_clears :
  assert property ((units_served & units_inflight) == '0);
  a_busy_until_served :
  assert property (b2_last |-> apply_busy);
  a_dirty_or_in_flight :
  assert property ((units_inflight & units_dirty) == '0);
  a_idle_nothing_in_flight :
  assert property (state == 2'd0 |-> units_inflight == '0);

  // a residency batch takes the lanes only, and the CA units keep their dirty bits
  a_lanes_only_snapshot :
  assert property (rst_n && live_q && snapshot && batch_lanes_only |=>
                   ca_inflight == '0 && (ca_dirty & $past(ca_dirty)) == $past(ca_dirty));
  a_ca_beat_budget :
  assert property (rst_n && live_q && live_2q && live_3q && stream_beat && int'(m_code_group) == CaGroup |->
                   int'($past(win_budget, 3)) >= 1 + `FMP_APPLY_DRAIN);

  // no tracker owns a CA word
  a_ca_delta_stale :
  assert property (delta_resp_valid && int'(delta_resp_group) == CaGroup |->
                   delta_resp_stale && !delta_resp_cancel);
  c_ca_beat :
  cover property (stream_beat && int'(m_code_group) == CaGroup);
  c_ca_after_lane :
  cover property (stream_beat && int'(m_code_group) != CaGroup ##1 stream_beat && int'(m_code_group) == CaGroup);
  c_lanes_only_kept :
  cover property (snapshot && batch_lanes_only && ca_dirty != '0);

  // training beats: only while no stream runs, on the bus one cycle later unless the
  // acknowledge is lost, and never into the active copy
  a_train_beat_no_stream :
  assert property (train_beat_valid |-> !apply_busy && !batch_start);
  a_train_beat_latency :
  assert property (rst_n && live_q && train_beat_valid && !win_lost |=> win_lost || (m_code_valid && !b2_stream
                   && beat_lane == $past(train_beat_lane) && m_code_group == $past(train_beat_group)
                   && m_code_data == $past(train_beat_data)));
  a_train_beat_lost :
  assert property (rst_n && live_q && train_beat_valid && win_lost |=> !m_code_valid || b2_stream);
  a_beat_from_somewhere :
  assert property (rst_n && live_q && m_code_valid && !b2_stream |-> $past(train_beat_valid && !win_lost));
  a_train_beat_no_active :
  assert property (m_code_valid && !b2_stream |-> !beat_active_write);

  // training reads: held until done, served like an APB read
  a_train_rd_held :
  assert property (rst_n && live_q && train_rd_valid && !train_rd_done |=>
                   train_rd_valid && $stable(train_rd_lane) && $stable(train_rd_group));
  a_train_rd_done_requested :
  assert property (train_rd_done |-> train_rd_valid);
  a_train_rd_done_pulse :
  assert property (rst_n && live_q && train_rd_done |=> !train_rd_done);
  a_train_rd_quiet :
  assert property (rst_n && live_q && train_rd_done |->
                   $past(state == 2'd0 && queue_empty && !s1_valid && !s2_valid));
  a_train_rd_holds_queue :
  assert property (train_rd_valid |-> !train_wr_ready && !rdc_delta_ready && !osc_delta_ready &&
                   !vref_delta_ready);

  // one word_set pulse per whole-word write taken to a set point of the build, in the cycle it is
  // written
  logic [5:0] words_pending;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_pending <= '0;
    end else begin
      words_pending <= words_pending + 6'(apb_take) +
          6'(train_wr_valid && train_wr_ready && train_wr_fsp < NUM_FSP) - 6'(word_set_valid);
    end
  end

  a_word_set_landing :
  assert property (word_set_valid == (s2_valid && s2_write && !s2_delta));
  a_word_set_fields :
  assert property (word_set_valid |-> word_set_lane == s2_lane && word_set_group == s2_group &&
                   word_set_fsp == s2_fsp && word_set_codes == s2_mask);
  a_word_set_taken :
  assert property (word_set_valid |-> words_pending != '0);
  a_word_set_all_landed :
  assert property (queue_empty && !s1_valid && !s2_valid |-> words_pending == '0);

  // delta_busy: a tracker delta taken, staged, queued or landing in the cycle before
  function automatic logic is_delta(input logic [`FMP_SRC_W-1:0] source);
    return source == `FMP_SRC_RDC || source == `FMP_SRC_OSC || source == `FMP_SRC_VREF;
  endfunction

  logic delta_held;
  always_comb begin
    delta_held = rdc_take || osc_take || vref_take ||
        (queue_stage_valid && is_delta(queue_stage_source)) || (s1_valid && is_delta(s1_source)) ||
        (s2_valid && s2_delta);
    for (int i = 0; i < QueueDepth; i++) begin
      if (queue_slot_valid[i] && is_delta(queue_entry_source[i])) delta_held = 1'b1;
    end
  end

  a_delta_busy :
  assert property (rst_n && live_q |=> delta_busy == $past(delta_held));

  // applied steps: the step asked for unless clamped, then smaller and of the
  // same sign, and none for a stale entry
  logic [`FMP_DELTA_VEC_W-1:0] asked;
  logic [`FMP_CODES_PER_GROUP-1:0] applied_as_asked;
  logic [`FMP_CODES_PER_GROUP-1:0] applied_short;
  logic [`FMP_CODES_PER_GROUP-1:0] applied_partial;

  always_comb begin
    for (int k = 0; k < `FMP_CODES_PER_GROUP; k++) begin
      int step;
      int applied;
      step = int'($signed(asked[k*`FMP_DELTA_W+:`FMP_DELTA_W]));
      applied = int'($signed(delta_resp_applied[k*`FMP_DELTA_W+:`FMP_DELTA_W]));
      applied_as_asked[k] = applied == step;
      applied_short[k] = (step > 0) ? (applied >= 0 && applied < step) : (applied <= 0 && applied > step);
      applied_partial[k] = delta_resp_sat[k] && applied != 0;
    end
  end

  always_ff @(posedge clk) asked <= s1_data[`FMP_DELTA_VEC_W-1:0];

  a_applied_stale :
  assert property (delta_resp_valid && delta_resp_stale |-> delta_resp_applied == '0);
  a_applied_unclamped :
  assert property (rst_n && live_q && delta_resp_valid && !delta_resp_stale |->
                   (applied_as_asked | delta_resp_sat) == '1);
  a_applied_clamped :
  assert property (rst_n && live_q && delta_resp_valid && !delta_resp_stale |->
                   (applied_short | ~delta_resp_sat) == '1);

  // batches
  a_batch_start_idle :
  assert property (batch_start |-> !apply_busy);

  // coverage
  c_landing_at_batch_start :
  cover property (landing_pop && batch_start);
  c_queue_full :
  cover property (int'(queue_count) + int'(queue_stage_valid) >= QueueDepth);
  c_queue_merge_beside_pop :
  cover property (queue_merge && queue_pop);
  c_queue_append_at_leaving_head :
  cover property (queue_append && queue_pop && (queue_candidate & queue_head_select) != '0);
  c_landing_back_to_back :
  cover property (landing_pop ##1 landing_pop);
  c_stream_full_batch :
  cover property (stream_beat && int'(beat_lane) == NUM_LANES - 1 && m_code_group == `FMP_GROUP_BYTE);
  c_stream_full_ca_batch :
  cover property (stream_beat && beat_unit == NumUnits - 1);
  c_train_beat_lost :
  cover property (train_beat_valid ##1 win_lost);
  c_train_read_beside_apb_read :
  cover property (train_rd_valid && ind_code_done);
  c_applied_partial :
  cover property (delta_resp_valid && applied_partial != '0);
  c_applied_none :
  cover property (delta_resp_valid && !delta_resp_stale && (delta_resp_sat & ~applied_partial) != '0);
  c_budget_refused :
  cover property (state == StateStream && int'(win_budget) < (Groups + `FMP_APPLY_DRAIN) && lane_inflight != '0);
  c_ca_budget_refused :
  cover property (state == StateStream && int'(win_budget) < (1 + `FMP_APPLY_DRAIN) && ca_inflight != '0);

endmodule

bind fmp_code_file fmp_code_file_sva #(
  .NUM_CHANNELS(NUM_CHANNELS),
  .NUM_RANKS(NUM_RANKS),
  .NUM_FSP(NUM_FSP),
  .NUM_LANES(NUM_LANES),
  .ADDR_W(ADDR_W),
  .WORDS(WORDS)
) u_code_file_sva (
  .clk(clk),
  .rst_n(rst_n),
  .cur_fsp(cur_fsp),
  .ind_code_done(ind_code_done),
  .rdc_delta_valid(rdc_delta_valid),
  .rdc_delta_ready(rdc_delta_ready),
  .osc_delta_valid(osc_delta_valid),
  .osc_delta_ready(osc_delta_ready),
  .vref_delta_valid(vref_delta_valid),
  .vref_delta_ready(vref_delta_ready),
  .vref_delta_fsp(vref_delta_fsp),
  .vref_delta_lane(vref_delta_lane),
  .vref_delta_group(vref_delta_group),
  .vref_delta_step(vref_delta_step),
  .train_wr_valid(train_wr_valid),
  .train_wr_ready(train_wr_ready),
  .train_wr_fsp(train_wr_fsp),
  .apb_take(apb_take),
  .lane_dirty(lane_dirty),
  .lane_inflight(lane_inflight),
  .lane_served(lane_served),
  .ca_dirty(ca_dirty),
  .ca_inflight(ca_inflight),
  .ca_served(ca_served),
  .batch_start(batch_start),
  .batch_lanes_only(batch_lanes_only),
  .snapshot(u_stream.snapshot),
  .win_close(win_close),
  .win_budget(win_budget),
  .apply_busy(apply_busy),
  .m_code_valid(m_code_valid),
  .m_code_channel(m_code_channel),
  .m_code_rank(m_code_rank),
  .m_code_byte(m_code_byte),
  .m_code_group(m_code_group),
  .state(u_stream.state_reg),
  .stream_fsp(u_stream.stream_fsp_reg),
  .word_valid(word_valid_reg),
  .queue_count(u_queue.count_reg),
  .queue_stage_valid(u_queue.stage_valid_reg),
  .queue_append(u_queue.do_append),
  .queue_pop(u_queue.pop),
  .queue_merge(u_queue.do_merge),
  .queue_stage_addr(u_queue.stage_addr_reg),
  .queue_entry_addr(u_queue.entry_addr_reg),
  .queue_slot_valid(u_queue.slot_valid_reg),
  .queue_youngest(u_queue.youngest_reg),
  .queue_head_select(u_queue.head_select),
  .queue_match(u_queue.stage_match_reg),
  .queue_candidate(u_queue.stage_candidate_reg),
  .landing_pop(landing_pop),
  .pending_write(pending_write),
  .active_landing_write(landing_active_write),
  .s1_valid(s1_valid_reg),
  .s1_fsp(s1_fsp_reg),
  .s2_valid(s2_valid_reg),
  .s2_set_dirty(s2_set_dirty_reg),
  .b2_last(u_stream.b2_last_reg),
  .b2_unit(u_stream.b2_unit_reg),
  .b2_stream(u_stream.b2_stream_reg),
  .kill_b2(u_stream.kill_b2),
  .win_lost(win_lost),
  .train_beat_valid(train_beat_valid),
  .train_beat_lane(train_beat_lane),
  .train_beat_group(train_beat_group),
  .train_beat_data(train_beat_data),
  .m_code_data(m_code_data),
  .train_rd_valid(train_rd_valid),
  .train_rd_lane(train_rd_lane),
  .train_rd_group(train_rd_group),
  .train_rd_done(train_rd_done),
  .word_set_valid(word_set_valid),
  .word_set_lane(word_set_lane),
  .word_set_group(word_set_group),
  .word_set_fsp(word_set_fsp),
  .word_set_codes(word_set_codes),
  .s2_fsp(s2_fsp_reg),
  .s2_mask(s2_mask_reg),
  .queue_empty(queue_empty),
  .queue_stage_source(u_queue.stage_source_reg),
  .queue_entry_source(u_queue.entry_source_reg),
  .s1_source(s1_source_reg),
  .delta_busy(delta_busy_reg),
  .s2_write(s2_write_reg),
  .s2_delta(s2_delta_reg),
  .s2_lane(s2_lane_reg),
  .s2_group(s2_group_reg),
  .beat_active_write(beat_active_write),
  .s1_data(s1_data_reg),
  .delta_resp_valid(delta_resp_valid),
  .delta_resp_group(delta_resp_group),
  .delta_resp_cancel(delta_resp_cancel),
  .delta_resp_mask(delta_resp_mask),
  .delta_resp_sat(delta_resp_sat),
  .delta_resp_applied(delta_resp_applied),
  .delta_resp_stale(delta_resp_stale)
);

// cancelled and guarded steps
module fmp_code_file_drop_sva #(
  parameter int CODES = `FMP_CODES_PER_GROUP,
  parameter int DEPTH = 16
) (
  input logic clk,
  input logic rst_n,

  input logic [DEPTH-1:0] slot_delta,
  input logic [DEPTH-1:0] head_select,
  input logic [DEPTH-1:0] match,
  input logic [DEPTH-1:0] candidate,
  input logic [DEPTH-1:0] entry_guarded,
  input logic [CODES-1:0] entry_touched[DEPTH],
  input logic [CODES-1:0] entry_cancel[DEPTH],
  input logic [CODES-1:0] stage_touched,
  input logic write_cancel,
  input logic queue_take,
  input logic queue_split,
  input logic queue_merge,

  input logic landing_pop,
  input logic s1_valid,
  input logic s1_delta,
  input logic s1_cancel,
  input logic s1_guarded,
  input logic s2_valid,
  input logic s2_write,
  input logic s2_delta,

  input logic delta_resp_valid,
  input logic delta_resp_stale,
  input logic delta_resp_cancel,
  input logic [CODES-1:0] delta_resp_sat
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  logic [DEPTH-1:0] entry_cancelling;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) entry_cancelling[i] = entry_cancel[i] != '0;
  end

  // cancelled codes are codes of the delta, and only deltas have them
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_cancel_within_touched :
    assert property (slot_delta[i] |-> (entry_cancel[i] & ~entry_touched[i]) == '0);

    // a guarded entry has every step cancelled from the next cycle, unless it leaves now
    a_guard_marks_queued :
    assert property (rst_n && live_q && entry_guarded[i] && !(queue_take && head_select[i]) |=>
                     entry_cancel[i] == entry_touched[i]);

    // a cancelling code write marks the deltas of its word queued ahead of it
    a_write_cancel_marks :
    assert property (rst_n && live_q && write_cancel && match[i] && slot_delta[i] |=>
                     (entry_touched[i] & $past(stage_touched) & ~entry_cancel[i]) == '0);
  end

  a_head_waits_for_cancel :
  assert property (write_cancel && (match & head_select & slot_delta) != '0 |-> !landing_pop);
  a_no_merge_into_cancelled :
  assert property (queue_merge |-> (candidate & entry_cancelling) == '0);
  a_split_keeps_head :
  assert property (queue_split |-> queue_take);

  // dropped deltas never write the pending copy, and report as stale without a clamp
  a_dropped_no_write :
  assert property (rst_n && live_q && s1_valid && s1_delta && (s1_cancel || s1_guarded) |=>
                   s2_valid && !s2_write);
  a_drop_reported_stale :
  assert property (delta_resp_valid && delta_resp_cancel |-> delta_resp_stale && delta_resp_sat == '0);
  a_drop_only_deltas :
  assert property (s2_valid && !s2_delta |-> !delta_resp_cancel || !delta_resp_valid);

  c_write_cancel :
  cover property (write_cancel && (match & slot_delta) != '0);
  c_head_waits_for_cancel :
  cover property (write_cancel && (match & head_select & slot_delta) != '0);
  c_split :
  cover property (queue_split);
  c_guard_marks_queued :
  cover property ((entry_guarded & ~entry_cancelling) != '0);
  c_guard_at_modify :
  cover property (s1_valid && s1_guarded && !s1_cancel);

endmodule

bind fmp_code_file fmp_code_file_drop_sva u_code_file_drop_sva (
  .clk(clk),
  .rst_n(rst_n),
  .slot_delta(u_queue.slot_delta),
  .head_select(u_queue.head_select),
  .match(u_queue.stage_match_reg),
  .candidate(u_queue.stage_candidate_reg),
  .entry_guarded(u_queue.entry_guarded),
  .entry_touched(u_queue.entry_touched_reg),
  .entry_cancel(u_queue.entry_cancel_reg),
  .stage_touched(u_queue.stage_touched_reg),
  .write_cancel(u_queue.write_cancel),
  .queue_take(u_queue.take),
  .queue_split(u_queue.take && u_queue.split),
  .queue_merge(u_queue.do_merge),
  .landing_pop(landing_pop),
  .s1_valid(s1_valid_reg),
  .s1_delta(s1_delta),
  .s1_cancel(s1_cancel_reg),
  .s1_guarded(s1_guarded),
  .s2_valid(s2_valid_reg),
  .s2_write(s2_write_reg),
  .s2_delta(s2_delta_reg),
  .delta_resp_valid(delta_resp_valid),
  .delta_resp_stale(delta_resp_stale),
  .delta_resp_cancel(delta_resp_cancel),
  .delta_resp_sat(delta_resp_sat)
);

// the guard follows the training program from START until the sequencer is idle
module fmp_train_guard_sva #(
  parameter int LANES_PER_CH = 4
) (
  input logic clk,
  input logic rst_n,
  input logic running,
  input logic taken,
  input logic joined,
  input logic [`FMP_FSP_W-1:0] guard_fsp,
  input logic [`FMP_MAX_LANES-1:0] guard_lanes,
  input logic [`FMP_GUARD_W-1:0] guard_groups
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  a_guard_off_when_idle :
  assert property (!running |-> guard_lanes == '0 && guard_groups == '0);
  a_guard_steady :
  assert property (rst_n && live_q && running && $past(running) && !$past(joined) && !$past(taken) |->
                   $stable(guard_lanes) && $stable(guard_groups) && $stable(guard_fsp));
  a_guard_grows_only :
  assert property (rst_n && live_q && running && $past(running) |->
                   (guard_lanes & $past(guard_lanes)) == $past(guard_lanes) &&
                   (guard_groups & $past(guard_groups)) == $past(guard_groups));
  a_guard_from_start :
  assert property (rst_n && live_q && taken |=> running);

  // a CA program alone names each channel by its first lane
  logic [`FMP_MAX_LANES-1:0] channel_lanes;
  always_comb begin
    for (int l = 0; l < `FMP_MAX_LANES; l++) channel_lanes[l] = (l % LANES_PER_CH) == 0;
  end

  a_guard_ca_channel_lanes :
  assert property (guard_groups == (`FMP_GUARD_W'(1) << `FMP_GROUP_CA) |-> (guard_lanes & ~channel_lanes) == '0);
  c_guard_ca :
  cover property (guard_groups[`FMP_GROUP_CA] && guard_lanes != '0);

  c_guard_joined :
  cover property (joined);

endmodule

bind fmp_train_guard fmp_train_guard_sva #(
  .LANES_PER_CH(LANES_PER_CH)
) u_train_guard_sva (
  .clk(clk),
  .rst_n(rst_n),
  .running(running),
  .taken(taken),
  .joined(joined),
  .guard_fsp(guard_fsp),
  .guard_lanes(guard_lanes),
  .guard_groups(guard_groups)
);
