`include "fmp_defs.vh"

module fmp_delta_queue #(
    parameter ADDR_W = 8,
    parameter DEPTH  = 16,
    parameter PTR_W  = 4
) (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    output wire s_ready,
    input wire [`FMP_SRC_W-1:0] s_source,
    input wire [`FMP_FSP_W-1:0] s_fsp,
    input wire [`FMP_LANE_W-1:0] s_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] s_group,
    input wire [ADDR_W-1:0] s_addr,
    input wire [`FMP_GROUP_W-1:0] s_data,
    input wire [`FMP_CODES_PER_GROUP-1:0] s_mask,
    input wire s_cancels,

    input wire [`FMP_FSP_W-1:0] guard_fsp,
    input wire [`FMP_MAX_LANES-1:0] guard_lanes,
    input wire [`FMP_GUARD_W-1:0] guard_groups,

    output wire m_valid,
    input wire m_ready,
    output wire [`FMP_SRC_W-1:0] m_source,
    output wire [`FMP_FSP_W-1:0] m_fsp,
    output wire [`FMP_LANE_W-1:0] m_lane,
    output wire [`FMP_GROUP_SEL_W-1:0] m_group,
    output wire [ADDR_W-1:0] m_addr,
    output wire [`FMP_GROUP_W-1:0] m_data,
    output wire [`FMP_CODES_PER_GROUP-1:0] m_touched,
    output wire m_cancelled,

    output wire empty,
    output wire holds_delta,
    output reg [`FMP_MAX_FSP-1:0] ca_write_fsps
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam STEP_W = `FMP_DELTA_W;
  localparam STEPS_W = `FMP_DELTA_VEC_W;
  localparam [PTR_W:0] LAST_COUNT = DEPTH - 1;

  integer i;
  integer k;

  function is_delta;
    input [`FMP_SRC_W-1:0] source;
    begin
      is_delta = (source == `FMP_SRC_RDC) || (source == `FMP_SRC_OSC) || (source == `FMP_SRC_VREF);
    end
  endfunction

  // input stage
  reg stage_valid_reg;
  reg [`FMP_SRC_W-1:0] stage_source_reg;
  reg [`FMP_FSP_W-1:0] stage_fsp_reg;
  reg [`FMP_LANE_W-1:0] stage_lane_reg;
  reg [`FMP_GROUP_SEL_W-1:0] stage_group_reg;
  reg [ADDR_W-1:0] stage_addr_reg;
  reg [`FMP_GROUP_W-1:0] stage_data_reg;
  reg [CODES-1:0] stage_touched_reg;
  reg stage_cancels_reg;

  // entries
  reg [DEPTH-1:0] slot_valid_reg;
  reg [DEPTH-1:0] youngest_reg;
  reg [`FMP_SRC_W-1:0] entry_source_reg[0:DEPTH-1];
  reg [`FMP_FSP_W-1:0] entry_fsp_reg[0:DEPTH-1];
  reg [`FMP_LANE_W-1:0] entry_lane_reg[0:DEPTH-1];
  reg [`FMP_GROUP_SEL_W-1:0] entry_group_reg[0:DEPTH-1];
  reg [ADDR_W-1:0] entry_addr_reg[0:DEPTH-1];
  reg [`FMP_GROUP_W-1:0] entry_data_reg[0:DEPTH-1];
  reg [CODES-1:0] entry_touched_reg[0:DEPTH-1];
  reg [CODES-1:0] entry_cancel_reg[0:DEPTH-1];

  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W:0] count_reg;

  // compared in the push cycle to keep the address compare off the merge path
  reg [DEPTH-1:0] stage_match_reg;
  reg [DEPTH-1:0] stage_candidate_reg;

  reg [CODES-1:0] input_touched;
  reg [DEPTH-1:0] match_next;
  reg [DEPTH-1:0] candidate_next;
  reg [STEPS_W-1:0] candidate_steps;
  reg [STEPS_W-1:0] merged_steps;
  reg merged_fits;
  reg [STEP_W:0] step_sum;

  wire take = m_valid && m_ready;
  wire split;
  wire pop = take && !split;
  wire [DEPTH-1:0] head_select = {{(DEPTH - 1) {1'b0}}, 1'b1} << head_reg;
  wire [DEPTH-1:0] tail_select = {{(DEPTH - 1) {1'b0}}, 1'b1} << tail_reg;
  wire push = s_valid && s_ready;
  wire input_is_delta = is_delta(s_source);
  wire input_same_word = (s_addr == stage_addr_reg);
  wire input_same_source = (s_source == stage_source_reg);
  wire candidate_at_head = |(stage_candidate_reg & head_select);
  wire do_merge;
  wire do_append;

  // a code write to the current set point cancels, on its mask, the deltas of its word queued ahead
  wire write_cancel = stage_valid_reg && stage_cancels_reg;

  // the staged entry counts against the depth, so the stage never waits
  assign s_ready = (count_reg < LAST_COUNT) || ((count_reg == LAST_COUNT) && !stage_valid_reg);

  // the head waits one cycle while a code write of its word cancels behind it
  assign m_valid = slot_valid_reg[head_reg] && !(write_cancel && stage_match_reg[head_reg]);
  assign m_source = entry_source_reg[head_reg];
  assign m_fsp = entry_fsp_reg[head_reg];
  assign m_lane = entry_lane_reg[head_reg];
  assign m_group = entry_group_reg[head_reg];
  assign m_addr = entry_addr_reg[head_reg];
  assign m_data = entry_data_reg[head_reg];
  assign empty = (count_reg == {(PTR_W + 1) {1'b0}}) && !stage_valid_reg;

  // set points with a queued word write of a CA word that will make it dirty
  function ca_dirtying;
    input valid;
    input [`FMP_SRC_W-1:0] source;
    input [`FMP_GROUP_SEL_W-1:0] group;
    begin
      ca_dirtying = valid && !is_delta(source) && (source != `FMP_SRC_TRAIN) && (group == `FMP_GROUP_CA);
    end
  endfunction

  integer ca_slot;

  always @(*) begin
    ca_write_fsps = {`FMP_MAX_FSP{1'b0}};
    if (ca_dirtying(stage_valid_reg, stage_source_reg, stage_group_reg)) begin
      ca_write_fsps[stage_fsp_reg] = 1'b1;
    end
    for (ca_slot = 0; ca_slot < DEPTH; ca_slot = ca_slot + 1) begin
      if (ca_dirtying(slot_valid_reg[ca_slot], entry_source_reg[ca_slot], entry_group_reg[ca_slot])) begin
        ca_write_fsps[entry_fsp_reg[ca_slot]] = 1'b1;
      end
    end
  end

  // tracker deltas staged or queued
  reg [DEPTH-1:0] slot_delta;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      slot_delta[i] = slot_valid_reg[i] && is_delta(entry_source_reg[i]);
    end
  end

  wire stage_delta = stage_valid_reg && is_delta(stage_source_reg);
  assign holds_delta = stage_delta || (|slot_delta);

  // codes with a nonzero step, or the codes a whole-word write sets
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      input_touched[k] = input_is_delta ? (|s_data[k*STEP_W+:STEP_W]) : s_mask[k];
    end
  end

  // guarded words
  function guarded;
    input [`FMP_FSP_W-1:0] word_fsp;
    input [`FMP_LANE_W-1:0] word_lane;
    input [`FMP_GROUP_SEL_W-1:0] word_group;
    input [`FMP_FSP_W-1:0] fsp;
    input [`FMP_MAX_LANES-1:0] lanes;
    input [`FMP_GUARD_W-1:0] groups;
    begin
      guarded = lanes[word_lane] && groups[word_group] && (word_fsp == fsp);
    end
  endfunction

  reg [DEPTH-1:0] entry_guarded;
  reg [DEPTH-1:0] entry_cancelling;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_guarded[i] = slot_delta[i] && guarded(
        entry_fsp_reg[i],
        entry_lane_reg[i],
        entry_group_reg[i],
        guard_fsp,
        guard_lanes,
        guard_groups
      );
      entry_cancelling[i] = |entry_cancel_reg[i];
    end
  end

  wire stage_guarded = stage_delta && guarded(
      stage_fsp_reg, stage_lane_reg, stage_group_reg, guard_fsp, guard_lanes, guard_groups
  );

  // a head with cancelled and live steps is taken twice: first its cancelled codes alone, then the
  // rest, so that each part gets its own response
  wire [CODES-1:0] head_cancel = entry_cancel_reg[head_reg];
  wire [CODES-1:0] head_touched = entry_touched_reg[head_reg];
  wire head_cancelling = |head_cancel;
  assign split = head_cancelling && |(head_touched & ~head_cancel);
  assign m_touched = head_cancelling ? head_cancel : head_touched;
  assign m_cancelled = head_cancelling || entry_guarded[head_reg];

  // entries holding the incoming word after this cycle's pop and append
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      match_next[i] = (slot_valid_reg[i] && (entry_addr_reg[i] == s_addr) &&
          !(pop && head_select[i])) || (do_append && tail_select[i] && input_same_word);
    end
  end

  // youngest entry for the word with the same delta source
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (do_append && input_same_word) begin
        candidate_next[i] = tail_select[i] && input_same_source && input_is_delta;
      end else begin
        candidate_next[i] = slot_valid_reg[i] && youngest_reg[i] &&
            (entry_addr_reg[i] == s_addr) && (entry_source_reg[i] == s_source) &&
            input_is_delta && !(pop && head_select[i]);
      end
    end
  end

  always @(*) begin
    candidate_steps = {STEPS_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      candidate_steps = candidate_steps |
          (entry_data_reg[i][STEPS_W-1:0] & {STEPS_W{stage_candidate_reg[i]}});
    end
  end

  // summed steps must stay within 4 bits signed
  always @(*) begin
    merged_fits  = 1'b1;
    merged_steps = {STEPS_W{1'b0}};
    for (k = 0; k < CODES; k = k + 1) begin
      step_sum = {candidate_steps[k*STEP_W+STEP_W-1], candidate_steps[k*STEP_W+:STEP_W]} +
          {stage_data_reg[k*STEP_W+STEP_W-1], stage_data_reg[k*STEP_W+:STEP_W]};
      merged_steps[k*STEP_W+:STEP_W] = step_sum[STEP_W-1:0];
      if (step_sum[STEP_W] != step_sum[STEP_W-1]) begin
        merged_fits = 1'b0;
      end
    end
  end

  // the head is never merged into while it may leave, and no entry with cancelled steps is
  assign do_merge = stage_valid_reg && (|stage_candidate_reg) && merged_fits &&
      !(m_ready && candidate_at_head) && !(|(stage_candidate_reg & entry_cancelling));
  assign do_append = stage_valid_reg && !do_merge;

  // stage
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= push;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      stage_source_reg <= s_source;
      stage_fsp_reg <= s_fsp;
      stage_lane_reg <= s_lane;
      stage_group_reg <= s_group;
      stage_addr_reg <= s_addr;
      stage_data_reg <= s_data;
      stage_touched_reg <= input_touched;
      stage_cancels_reg <= s_cancels;
    end
  end

  // qualified by stage_valid_reg, so loaded every cycle
  always @(posedge clk) begin
    stage_match_reg <= match_next;
    stage_candidate_reg <= candidate_next;
  end

  // pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
      slot_valid_reg <= {DEPTH{1'b0}};
      youngest_reg <= {DEPTH{1'b0}};
    end else begin
      if (pop) begin
        head_reg <= head_reg + 1'b1;
        slot_valid_reg[head_reg] <= 1'b0;
        youngest_reg[head_reg] <= 1'b0;
      end
      if (do_append) begin
        tail_reg <= tail_reg + 1'b1;
        slot_valid_reg[tail_reg] <= 1'b1;
        youngest_reg <= (youngest_reg & ~stage_match_reg) | tail_select;
        if (pop) begin
          youngest_reg[head_reg] <= 1'b0;
        end
      end
      if (do_append && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !do_append) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // touched and cancelled codes
  reg [CODES-1:0] touched_next[0:DEPTH-1];
  reg [CODES-1:0] cancel_next[0:DEPTH-1];
  reg [CODES-1:0] cancel_kept;
  reg guard_now;
  reg write_now;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      touched_next[i] = entry_touched_reg[i];
      cancel_kept = entry_cancel_reg[i];
      guard_now = entry_guarded[i];
      write_now = write_cancel && stage_match_reg[i] && slot_delta[i];
      if (do_append && tail_select[i]) begin
        touched_next[i] = stage_touched_reg;
        cancel_kept = {CODES{1'b0}};
        guard_now = stage_guarded;
        write_now = 1'b0;
      end else if (do_merge && stage_candidate_reg[i]) begin
        touched_next[i] = entry_touched_reg[i] | stage_touched_reg;
      end else if (take && split && head_select[i]) begin
        touched_next[i] = entry_touched_reg[i] & ~entry_cancel_reg[i];
        cancel_kept = {CODES{1'b0}};
      end
      cancel_next[i] = cancel_kept | (touched_next[i] & {CODES{guard_now}}) |
          (touched_next[i] & stage_touched_reg & {CODES{write_now}});
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_touched_reg[i] <= touched_next[i];
      entry_cancel_reg[i]  <= cancel_next[i];
    end
  end

  // entry contents
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (do_merge && stage_candidate_reg[i]) begin
        entry_data_reg[i][STEPS_W-1:0] <= merged_steps;
      end
      for (k = 0; k < CODES; k = k + 1) begin
        if (take && split && head_select[i] && head_cancel[k]) begin
          entry_data_reg[i][k*STEP_W+:STEP_W] <= {STEP_W{1'b0}};
        end
      end
    end
    if (do_append) begin
      entry_source_reg[tail_reg] <= stage_source_reg;
      entry_fsp_reg[tail_reg] <= stage_fsp_reg;
      entry_lane_reg[tail_reg] <= stage_lane_reg;
      entry_group_reg[tail_reg] <= stage_group_reg;
      entry_addr_reg[tail_reg] <= stage_addr_reg;
      entry_data_reg[tail_reg] <= stage_data_reg;
    end
  end

endmodule
