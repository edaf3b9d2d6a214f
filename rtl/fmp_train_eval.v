`include "fmp_defs.vh"

module fmp_train_eval #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [NUM_LANES-1:0] taking,
    input wire abort_all,

    // CA program, one word per channel at lane c * NUM_RANKS * 2
    input wire ca,
    input wire relative,
    input wire [8:0] point_offset,
    input wire saved_write,
    input wire [`FMP_LANE_W-1:0] saved_lane,
    input wire [`FMP_GROUP_W-1:0] saved_data,

    // routed read returns
    input wire [NUM_CHANNELS-1:0] ret_valid,
    input wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    input wire [NUM_CHANNELS-1:0] ret_rank,
    input wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected,
    input wire capture_compare,
    input wire capture_mode_reg,

    // point and VREF control
    input wire [`FMP_CODE_W-1:0] point_code,
    input wire [`FMP_CODE_W-1:0] vref_value,
    input wire clear_edges,
    input wire fold,
    input wire fold_lane,
    input wire clear_best,
    input wire pick_start,
    input wire [1:0] pick_mode,
    output wire pick_done,

    // one lane at the chosen VREF, a cycle after sel_valid
    input wire sel_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // lanes past the build are never selected
    input wire [`FMP_LANE_W-1:0] sel_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`FMP_GROUP_W-1:0] sel_left,
    output wire [`FMP_GROUP_W-1:0] sel_right,
    output wire [`FMP_CODES_PER_GROUP-1:0] sel_seen,
    output wire [`FMP_CODE_W-1:0] sel_vref,
    output wire sel_failed,

    output wire [NUM_LANES-1:0] lane_failed,
    output wire [NUM_RANKS*`FMP_CODE_W-1:0] restore_vref,
    output wire [NUM_RANKS*`FMP_CODE_W-1:0] dram_vref,
    output wire busy
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam NUM_BITS = NUM_LANES * CODES;
  localparam CW = `FMP_CODE_W;
  localparam WW = CW + 1;
  localparam BEAT_W = `FMP_BEAT_W;
  localparam CH_BITS = `FMP_BYTES_PER_CH * CODES;
  localparam LANE_BITS = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam CA_BITS = `FMP_CA_BITS;
  localparam [CODES-1:0] CA_MASK = (1 << CA_BITS) - 1;
  localparam [CODES-1:0] CS_MASK = ~CA_MASK;

  // with one rank the CS1 code is not trained and never fails a channel
  localparam [CODES-1:0] CA_IDLE = (NUM_RANKS > 1) ? {CODES{1'b0}} : (1 << `FMP_CA_CS1);
  localparam [1:0] PICK_CS = 2'd3;

  function [WW-1:0] min2;
    input [WW-1:0] a;
    input [WW-1:0] b;
    begin
      min2 = (b < a) ? b : a;
    end
  endfunction

  function integer lane_rank;
    input integer lane;
    begin
      lane_rank = (NUM_RANKS > 1) ? ((lane >> 1) % NUM_RANKS) : 0;
    end
  endfunction

  // compare stage: per channel, the bits of both bytes that missed in any beat
  reg [NUM_CHANNELS-1:0] c1_valid_reg;
  reg [NUM_CHANNELS-1:0] c1_rank_reg;
  reg [NUM_CHANNELS*CH_BITS-1:0] c1_miss_reg;
  reg [NUM_CHANNELS-1:0] c1_ca_miss_reg;
  reg c1_mr_valid_reg;
  reg c1_mr_rank_reg;
  reg [CW-1:0] c1_mr_value_reg;

  wire [NUM_CHANNELS-1:0] lowest_channel = cfg_ch_en & (~cfg_ch_en + 1'b1);
  wire [NUM_CHANNELS-1:0] train_hit;
  wire [NUM_CHANNELS-1:0] pattern_hit;
  wire [NUM_CHANNELS-1:0] mode_reg_hit;
  wire [NUM_CHANNELS*CH_BITS-1:0] miss;
  reg mr_rank;
  reg [CW-1:0] mr_value;

  genvar ch;
  genvar bit_index;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_compare
      wire [`FMP_RD_W-1:0] diff = ret_center[ch*`FMP_RD_W+:`FMP_RD_W] ^
          ret_expected[ch*`FMP_RD_W+:`FMP_RD_W];
      assign train_hit[ch] = ret_valid[ch] & (ret_req[ch*`FMP_REQ_W+:`FMP_REQ_W] == `FMP_REQ_TRAIN);
      assign pattern_hit[ch] = train_hit[ch] &
          (ret_kind[ch*`FMP_KIND_W+:`FMP_KIND_W] == `FMP_KIND_PATTERN);
      assign mode_reg_hit[ch] = train_hit[ch] & lowest_channel[ch] &
          (ret_kind[ch*`FMP_KIND_W+:`FMP_KIND_W] == `FMP_KIND_MODE_REG);
      for (bit_index = 0; bit_index < CH_BITS; bit_index = bit_index + 1) begin : g_bit
        assign miss[ch*CH_BITS+bit_index] = diff[bit_index] | diff[BEAT_W+bit_index] |
            diff[2*BEAT_W+bit_index] | diff[3*BEAT_W+bit_index];
      end
    end
  endgenerate

  integer c;
  always @(*) begin
    mr_rank  = 1'b0;
    mr_value = {CW{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (lowest_channel[c]) begin
        mr_rank  = ret_rank[c];
        mr_value = ret_center[c*`FMP_RD_W+:CW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg <= {NUM_CHANNELS{1'b0}};
      c1_mr_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= pattern_hit & {NUM_CHANNELS{capture_compare}};
      c1_mr_valid_reg <= (|mode_reg_hit) & capture_mode_reg;
    end
  end

  // any CA bit of byte 0 missed, for the CS of the capture's rank
  wire [NUM_CHANNELS-1:0] ca_miss;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_ca_miss
      assign ca_miss[ch] = |miss[ch*CH_BITS+:CA_BITS];
    end
  endgenerate

  always @(posedge clk) begin
    c1_rank_reg <= ret_rank;
    c1_miss_reg <= miss;
    c1_ca_miss_reg <= ca_miss;
    c1_mr_rank_reg <= mr_rank;
    c1_mr_value_reg <= mr_value;
  end

  // accumulated misses of the point, per lane bit
  reg [NUM_BITS-1:0] fail_reg;
  reg [NUM_BITS-1:0] fail_add;

  integer lane;
  integer k;
  integer r;
  always @(*) begin
    fail_add = {NUM_BITS{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if ((lane / (NUM_RANKS * 2) == c) && c1_valid_reg[c] && ((NUM_RANKS == 1) || (lane_rank(
                lane
            ) == {31'd0, c1_rank_reg[c]}))) begin
          fail_add[lane*CODES+:CODES] = c1_miss_reg[c*CH_BITS+(lane%2)*CODES+:CODES];
        end
      end
    end
  end

  // CA misses, a CA bit on any rank and a CS code when any CA bit of its rank missed
  reg [NUM_BITS-1:0] ca_fail_add;
  integer ca_ch;
  always @(*) begin
    ca_fail_add = {NUM_BITS{1'b0}};
    for (ca_ch = 0; ca_ch < NUM_CHANNELS; ca_ch = ca_ch + 1) begin
      if (c1_valid_reg[ca_ch]) begin
        ca_fail_add[ca_ch*LANES_PER_CH*CODES+:CA_BITS] = c1_miss_reg[ca_ch*CH_BITS+:CA_BITS];
        ca_fail_add[ca_ch*LANES_PER_CH*CODES+`FMP_CA_CS0] = c1_ca_miss_reg[ca_ch] &
            ((NUM_RANKS == 1) || !c1_rank_reg[ca_ch]);
        ca_fail_add[ca_ch*LANES_PER_CH*CODES+`FMP_CA_CS1] = c1_ca_miss_reg[ca_ch] &
            ((NUM_RANKS > 1) && c1_rank_reg[ca_ch]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_reg <= {NUM_BITS{1'b0}};
    end else if (clear_edges || fold) begin
      fail_reg <= {NUM_BITS{1'b0}};
    end else begin
      fail_reg <= fail_reg | (ca ? ca_fail_add : fail_add);
    end
  end

  // saved DRAM VREF per rank
  reg [NUM_RANKS*CW-1:0] dram_vref_reg;

  always @(posedge clk) begin
    for (r = 0; r < NUM_RANKS; r = r + 1) begin
      if (c1_mr_valid_reg && ((NUM_RANKS == 1) || ({31'd0, c1_mr_rank_reg} == r))) begin
        dram_vref_reg[r*CW+:CW] <= c1_mr_value_reg;
      end
    end
  end

  // a return still in the adder counts at the fold, so the fold may follow seq_done at once
  wire [NUM_BITS-1:0] fail_now = fail_reg | (ca ? ca_fail_add : fail_add);

  // saved CA words, and each CA code's point value of a relative sweep
  reg [NUM_CHANNELS*`FMP_GROUP_W-1:0] ca_base_reg;
  reg [NUM_CHANNELS*CODES*CW-1:0] ca_point_reg;
  reg [NUM_CHANNELS*CODES*CW-1:0] ca_point;
  reg signed [CW+1:0] ca_sum;
  integer ca_code;
  integer point_bit;
  integer point_ch;
  integer base_ch;

  always @(posedge clk) begin
    for (base_ch = 0; base_ch < NUM_CHANNELS; base_ch = base_ch + 1) begin
      if (saved_write && ca && ({28'd0, saved_lane} == base_ch * LANES_PER_CH)) begin
        ca_base_reg[base_ch*`FMP_GROUP_W+:`FMP_GROUP_W] <= saved_data;
      end
    end
  end

  always @(*) begin
    for (ca_code = 0; ca_code < NUM_CHANNELS * CODES; ca_code = ca_code + 1) begin
      ca_sum = $signed({2'b00, ca_base_reg[ca_code*CW+:CW]}) +
          $signed({point_offset[8], point_offset});
      ca_point[ca_code*CW+:CW] = ca_sum[CW+1] ? {CW{1'b0}} : ca_sum[CW] ? {CW{1'b1}} : ca_sum[CW-1:0];
    end
  end

  // the offset moves only at DSTART and FOLD, so the registered sums are ready by the next fold
  always @(posedge clk) begin
    ca_point_reg <= ca_point;
  end

  // value of each bit at the point, its own code in a relative CA sweep
  reg [NUM_BITS*CW-1:0] point_value;
  always @(*) begin
    for (point_bit = 0; point_bit < NUM_BITS; point_bit = point_bit + 1) begin
      point_value[point_bit*CW+:CW] = point_code;
    end
    if (relative) begin
      for (point_ch = 0; point_ch < NUM_CHANNELS; point_ch = point_ch + 1) begin
        point_value[point_ch*LANES_PER_CH*CODES*CW+:CODES*CW] = ca_point_reg[point_ch*CODES*CW+:CODES*CW];
      end
    end
  end

  // edges of the current VREF point
  reg [NUM_BITS-1:0] seen_reg;
  reg [NUM_BITS*CW-1:0] left_reg;
  reg [NUM_BITS*CW-1:0] right_reg;
  reg [NUM_BITS-1:0] pass;

  always @(*) begin
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      for (k = 0; k < CODES; k = k + 1) begin
        pass[lane*CODES+k] = fold_lane ? ~(|fail_now[lane*CODES+:CODES]) : ~fail_now[lane*CODES+k];
        if (ca && CA_IDLE[k]) begin
          pass[lane*CODES+k] = 1'b0;
        end
      end
    end
  end

  integer b;
  always @(posedge clk) begin
    if (clear_edges) begin
      seen_reg <= {NUM_BITS{1'b0}};
    end else if (fold) begin
      seen_reg <= seen_reg | pass;
    end
  end

  always @(posedge clk) begin
    if (fold) begin
      for (b = 0; b < NUM_BITS; b = b + 1) begin
        if (pass[b]) begin
          right_reg[b*CW+:CW] <= point_value[b*CW+:CW];
          if (!seen_reg[b]) begin
            left_reg[b*CW+:CW] <= point_value[b*CW+:CW];
          end
        end
      end
    end
  end

  // choice pipeline: widths, minimum of three bits, lane minimum, rank minimum, take
  reg [3:0] stage_reg;
  reg [NUM_BITS*WW-1:0] width_reg;
  reg [NUM_LANES*3*WW-1:0] third_reg;
  reg [NUM_LANES*WW-1:0] lane_min_reg;
  reg [NUM_RANKS*WW-1:0] rank_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= 4'd0;
    end else begin
      stage_reg <= {stage_reg[2:0], pick_start};
    end
  end

  // widths load every cycle, so that train_go does not reach a wide enable through the divert
  always @(posedge clk) begin
    for (b = 0; b < NUM_BITS; b = b + 1) begin
      width_reg[b*WW+:WW] <= seen_reg[b] ?
          ({1'b0, right_reg[b*CW+:CW]} - {1'b0, left_reg[b*CW+:CW]} + 1'b1) : {WW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        for (k = 0; k < 3; k = k + 1) begin
          third_reg[(lane*3+k)*WW+:WW] <= min2(
              min2(
                  width_reg[(lane*CODES+3*k)*WW+:WW], width_reg[(lane*CODES+3*k+1)*WW+:WW]
              ),
              width_reg[(lane*CODES+3*k+2)*WW+:WW]
          );
        end
      end
    end
  end

  // lane minimum, and the minimum of the two taking lanes of each channel and rank
  localparam PAIRS = NUM_LANES / 2;
  reg [NUM_LANES*WW-1:0] lane_min;
  reg [NUM_LANES*WW-1:0] taking_min;
  reg [PAIRS*WW-1:0] pair_min_reg;

  always @(*) begin
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      lane_min[lane*WW+:WW] = min2(min2(third_reg[(lane*3)*WW+:WW], third_reg[(lane*3+1)*WW+:WW]),
                                   third_reg[(lane*3+2)*WW+:WW]);
      taking_min[lane*WW+:WW] = taking[lane] ? lane_min[lane*WW+:WW] : {WW{1'b1}};
    end
  end

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      lane_min_reg <= lane_min;
      for (lane = 0; lane < PAIRS; lane = lane + 1) begin
        pair_min_reg[lane*WW+:WW] <=
            min2(taking_min[(2*lane)*WW+:WW], taking_min[(2*lane+1)*WW+:WW]);
      end
    end
  end

  // minimum over the channels of each rank
  localparam TREE = (NUM_CHANNELS > 2) ? 4 : (NUM_CHANNELS > 1) ? 2 : 1;
  reg [NUM_RANKS*WW-1:0] rank_min;
  reg [TREE*WW-1:0] tree;
  integer step;
  integer slot;
  always @(*) begin
    for (r = 0; r < NUM_RANKS; r = r + 1) begin
      tree = {(TREE * WW) {1'b1}};
      for (slot = 0; slot < NUM_CHANNELS; slot = slot + 1) begin
        tree[slot*WW+:WW] = pair_min_reg[(slot*NUM_RANKS+r)*WW+:WW];
      end
      for (step = 1; step < TREE; step = step * 2) begin
        for (slot = 0; slot + step < TREE; slot = slot + 2 * step) begin
          tree[slot*WW+:WW] = min2(tree[slot*WW+:WW], tree[(slot+step)*WW+:WW]);
        end
      end
      rank_min[r*WW+:WW] = tree[WW-1:0];
    end
  end

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      rank_min_reg <= rank_min;
    end
  end

  // best point so far; the first point is always taken and a tie keeps the lower VREF
  reg first_reg;
  reg [NUM_BITS-1:0] best_seen_reg;
  reg [NUM_BITS*CW-1:0] best_left_reg;
  reg [NUM_BITS*CW-1:0] best_right_reg;
  reg [NUM_LANES*WW-1:0] best_lane_min_reg;
  reg [NUM_RANKS*WW-1:0] best_rank_min_reg;
  reg [NUM_LANES*CW-1:0] chosen_lane_reg;
  reg [NUM_RANKS*CW-1:0] chosen_rank_reg;
  reg [NUM_LANES-1:0] lane_take;
  reg [NUM_RANKS-1:0] rank_take;

  wire take_all = first_reg | (pick_mode == `FMP_UMODE_SINGLE) | (pick_mode == PICK_CS);

  // the CS pick keeps the CA codes of the first one
  wire [CODES-1:0] code_take = (pick_mode == PICK_CS) ? CS_MASK : {CODES{1'b1}};
  reg [CODES*CW-1:0] code_take_wide;
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      code_take_wide[k*CW+:CW] = {CW{code_take[k]}};
    end
  end

  always @(*) begin
    for (r = 0; r < NUM_RANKS; r = r + 1) begin
      rank_take[r] = take_all | (rank_min_reg[r*WW+:WW] > best_rank_min_reg[r*WW+:WW]);
    end
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      if (pick_mode == `FMP_UMODE_RANK) begin
        lane_take[lane] = rank_take[lane_rank(lane)];
      end else begin
        lane_take[lane] = take_all | (lane_min_reg[lane*WW+:WW] > best_lane_min_reg[lane*WW+:WW]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b1;
    end else if (clear_best) begin
      first_reg <= 1'b1;
    end else if (stage_reg[3]) begin
      first_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (clear_best) begin
      best_seen_reg <= {NUM_BITS{1'b0}};
    end else if (stage_reg[3]) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        if (lane_take[lane]) begin
          best_seen_reg[lane*CODES+:CODES] <= (seen_reg[lane*CODES+:CODES] & code_take) |
              (best_seen_reg[lane*CODES+:CODES] & ~code_take);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (stage_reg[3]) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        if (lane_take[lane]) begin
          best_left_reg[lane*CODES*CW+:CODES*CW] <=
              (left_reg[lane*CODES*CW+:CODES*CW] & code_take_wide) |
              (best_left_reg[lane*CODES*CW+:CODES*CW] & ~code_take_wide);
          best_right_reg[lane*CODES*CW+:CODES*CW] <=
              (right_reg[lane*CODES*CW+:CODES*CW] & code_take_wide) |
              (best_right_reg[lane*CODES*CW+:CODES*CW] & ~code_take_wide);
          best_lane_min_reg[lane*WW+:WW] <= lane_min_reg[lane*WW+:WW];
          chosen_lane_reg[lane*CW+:CW] <= vref_value;
        end
      end
      for (r = 0; r < NUM_RANKS; r = r + 1) begin
        if (rank_take[r]) begin
          best_rank_min_reg[r*WW+:WW] <= rank_min_reg[r*WW+:WW];
          chosen_rank_reg[r*CW+:CW]   <= vref_value;
        end
      end
    end
  end

  assign pick_done = stage_reg[3];

  // a lane fails when one of its bits has no passing point at the chosen VREF
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_failed
      assign lane_failed[lane_index] = abort_all |
          ~(&(best_seen_reg[lane_index*CODES+:CODES] | (ca ? CA_IDLE : {CODES{1'b0}})));
    end
  endgenerate

  // DRAM VREF for the restore: chosen while any taking lane of the rank passed
  genvar rank_index;
  generate
    for (rank_index = 0; rank_index < NUM_RANKS; rank_index = rank_index + 1) begin : g_restore
      wire [NUM_LANES-1:0] rank_lanes;
      for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_member
        assign rank_lanes[lane_index] = (((lane_index >> 1) % NUM_RANKS) == rank_index);
      end
      wire rank_pass = |(rank_lanes & taking & ~lane_failed);
      assign restore_vref[rank_index*CW+:CW] = rank_pass ? chosen_rank_reg[rank_index*CW+:CW] :
          dram_vref_reg[rank_index*CW+:CW];
    end
  endgenerate

  // selected lane
  reg [CODES*CW-1:0] sel_left_reg;
  reg [CODES*CW-1:0] sel_right_reg;
  reg [CODES-1:0] sel_seen_reg;
  reg [CW-1:0] sel_vref_reg;

  wire [LANE_BITS-1:0] sel_index = sel_lane[LANE_BITS-1:0];

  always @(posedge clk) begin
    if (sel_valid) begin
      sel_left_reg  <= best_left_reg[sel_index*CODES*CW+:CODES*CW];
      sel_right_reg <= best_right_reg[sel_index*CODES*CW+:CODES*CW];
      sel_seen_reg  <= best_seen_reg[sel_index*CODES+:CODES];
      sel_vref_reg  <= chosen_lane_reg[sel_index*CW+:CW];
    end
  end

  assign sel_left = sel_left_reg;
  assign sel_right = sel_right_reg;
  assign sel_seen = sel_seen_reg;
  assign sel_vref = sel_vref_reg;
  assign sel_failed = abort_all | ~(&(sel_seen_reg | (ca ? CA_IDLE : {CODES{1'b0}})));
  assign dram_vref = dram_vref_reg;

  assign busy = (|c1_valid_reg) | c1_mr_valid_reg | (|stage_reg);

endmodule
