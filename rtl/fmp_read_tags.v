`include "fmp_defs.vh"

module fmp_read_tags #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_READ_LAT_W-1:0] cfg_read_latency,
    input wire [`FMP_READ_TOL_W-1:0] cfg_read_tolerance,
    input wire [`FMP_PAT_DEPTH*`FMP_RD_W-1:0] pattern_flat,

    // tag of a capture on the command port this cycle
    input wire push_valid,
    input wire [`FMP_REQ_W-1:0] push_req,
    input wire push_rank,
    input wire [`FMP_KIND_W-1:0] push_kind,
    input wire [`FMP_FSP_W-1:0] push_fsp,
    input wire [`FMP_PAT_ADDR_W-1:0] push_pat,
    input wire push_vertical,
    input wire flush_all,

    output wire tag_full,
    output wire tags_empty,
    output wire tag_fail,
    output wire err_rd_return,

    input wire [NUM_CHANNELS-1:0] s_rd_valid,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_center,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_early,
    input wire [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_late,

    output wire [NUM_CHANNELS-1:0] ret_valid,
    output wire [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req,
    output wire [NUM_CHANNELS-1:0] ret_rank,
    output wire [NUM_CHANNELS-1:0] ret_vertical,
    output wire [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind,
    output wire [NUM_CHANNELS*`FMP_FSP_W-1:0] ret_fsp,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_center,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_early,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_late,
    output wire [NUM_CHANNELS*`FMP_RD_W-1:0] ret_expected
);

  // the counter spans the read latency twice over, so a signed difference
  // between any queued tag and the current cycle never wraps
  localparam CYCLE_W = `FMP_READ_LAT_W + 2;
  localparam TAG_DEPTH = `FMP_TAG_DEPTH;
  localparam TAG_ADDR_W = $clog2(TAG_DEPTH);
  localparam COUNT_W = TAG_ADDR_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = TAG_DEPTH;
  localparam [COUNT_W-1:0] COUNT_ALMOST_FULL = TAG_DEPTH - 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam DROP_W = `FMP_READ_LAT_W + 1;

  // tag fields
  localparam TAG_EXP_LSB = 0;
  localparam TAG_PAT_LSB = TAG_EXP_LSB + CYCLE_W;
  localparam TAG_KIND_LSB = TAG_PAT_LSB + `FMP_PAT_ADDR_W;
  localparam TAG_FSP_LSB = TAG_KIND_LSB + `FMP_KIND_W;
  localparam TAG_RANK = TAG_FSP_LSB + `FMP_FSP_W;
  localparam TAG_REQ_LSB = TAG_RANK + 1;
  localparam TAG_VERTICAL = TAG_REQ_LSB + `FMP_REQ_W;
  localparam TAG_W = TAG_VERTICAL + 1;

  reg [CYCLE_W-1:0] cycle_reg;
  reg [CYCLE_W-1:0] expected_base_reg;
  reg [CYCLE_W-1:0] early_base_reg;
  reg [CYCLE_W-1:0] late_base_reg;

  // one store shared by the channels, every enabled channel takes each push
  reg [TAG_W-1:0] tag_store_reg[0:TAG_DEPTH-1];
  reg [TAG_ADDR_W-1:0] wr_ptr_reg;
  reg [NUM_CHANNELS*TAG_ADDR_W-1:0] rd_ptr_reg;
  reg [NUM_CHANNELS*COUNT_W-1:0] count_reg;
  reg [NUM_CHANNELS-1:0] open_reg;
  reg [NUM_CHANNELS-1:0] late_reg;
  reg [NUM_CHANNELS*DROP_W-1:0] drop_count_reg;
  reg [NUM_CHANNELS-1:0] dropping_reg;
  reg err_rd_return_reg;

  wire [TAG_ADDR_W-1:0] wr_ptr_next = wr_ptr_reg + {{(TAG_ADDR_W - 1) {1'b0}}, push_valid};
  wire [NUM_CHANNELS*TAG_ADDR_W-1:0] rd_ptr_next;
  wire [NUM_CHANNELS*COUNT_W-1:0] count_next;
  wire [NUM_CHANNELS-1:0] early_next;
  wire [NUM_CHANNELS-1:0] late_next;
  wire [NUM_CHANNELS-1:0] empty_next;
  wire [NUM_CHANNELS-1:0] channel_full;
  wire [NUM_CHANNELS-1:0] channel_empty;
  wire [NUM_CHANNELS-1:0] channel_flush;
  wire [NUM_CHANNELS-1:0] channel_fail;
  wire [NUM_CHANNELS-1:0] channel_err;
  wire [NUM_CHANNELS*DROP_W-1:0] drop_count_next;
  wire [NUM_CHANNELS-1:0] dropping_next;

  wire [CYCLE_W-1:0] tolerance = {{(CYCLE_W - `FMP_READ_TOL_W) {1'b0}}, cfg_read_tolerance};
  wire [CYCLE_W-1:0] latency = {{(CYCLE_W - `FMP_READ_LAT_W) {1'b0}}, cfg_read_latency};
  wire [CYCLE_W-1:0] cycle_two_ahead = cycle_reg + {{(CYCLE_W - 2) {1'b0}}, 2'd2};

  // returns of failed tags are dropped for this many cycles after the failure
  wire [DROP_W-1:0] drop_length = {1'b0, cfg_read_latency} +
      {{(DROP_W - `FMP_READ_TOL_W) {1'b0}}, cfg_read_tolerance};
  wire drop_length_zero = (drop_length == {DROP_W{1'b0}});

  wire [TAG_W-1:0] push_tag = {
    push_vertical, push_req, push_rank, push_fsp, push_kind, push_pat, expected_base_reg
  };

  wire [`FMP_RD_W-1:0] pattern_word[0:`FMP_PAT_DEPTH-1];
  genvar index;
  generate
    for (index = 0; index < `FMP_PAT_DEPTH; index = index + 1) begin : g_pattern
      assign pattern_word[index] = pattern_flat[index*`FMP_RD_W+:`FMP_RD_W];
    end
  endgenerate

  // cycle counter and window bases for the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= {CYCLE_W{1'b0}};
      expected_base_reg <= {CYCLE_W{1'b0}};
      early_base_reg <= {CYCLE_W{1'b0}};
      late_base_reg <= {CYCLE_W{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      expected_base_reg <= cycle_reg + latency + 1'b1;
      early_base_reg <= cycle_two_ahead + tolerance;
      late_base_reg <= cycle_two_ahead - tolerance;
    end
  end

  // tag store, not reset
  always @(posedge clk) begin
    if (push_valid) begin
      tag_store_reg[wr_ptr_reg] <= push_tag;
    end
  end

  // per-channel queue and return check
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin : g_channel
      wire [COUNT_W-1:0] count = count_reg[ch*COUNT_W+:COUNT_W];
      wire [TAG_ADDR_W-1:0] rd_ptr = rd_ptr_reg[ch*TAG_ADDR_W+:TAG_ADDR_W];
      wire [TAG_ADDR_W-1:0] rd_ptr_inc = rd_ptr + 1'b1;
      wire [TAG_W-1:0] head_tag = tag_store_reg[rd_ptr];
      wire [`FMP_PAT_ADDR_W-1:0] head_pat = head_tag[TAG_PAT_LSB+:`FMP_PAT_ADDR_W];
      wire head_valid = |count;
      wire [DROP_W-1:0] drop_count = drop_count_reg[ch*DROP_W+:DROP_W];
      wire dropping = dropping_reg[ch];

      wire window_ok = head_valid & open_reg[ch];
      wire missing = head_valid & late_reg[ch];
      wire stray = s_rd_valid[ch] & ~window_ok;
      wire accept = s_rd_valid[ch] & window_ok & ~flush_all;
      wire error = missing | (stray & ~dropping);
      wire flush = error | flush_all;
      wire push = push_valid & cfg_ch_en[ch] & ~flush;

      // next head and its window
      wire empty_after_pop = ~head_valid | ((count == COUNT_ONE) & accept);
      // both candidates are read before the return is known, to keep the
      // pop off the store mux
      wire [TAG_ADDR_W-1:0] head_next_ptr = accept ? rd_ptr_inc : rd_ptr;
      wire [CYCLE_W-1:0] head_expected = head_tag[TAG_EXP_LSB+:CYCLE_W];
      wire [CYCLE_W-1:0] second_expected = tag_store_reg[rd_ptr_inc][TAG_EXP_LSB+:CYCLE_W];
      wire [CYCLE_W-1:0] head_next_expected = empty_after_pop ? expected_base_reg :
          (accept ? second_expected : head_expected);
      wire [CYCLE_W-1:0] early_margin = early_base_reg - head_next_expected;
      wire [CYCLE_W-1:0] late_margin = head_next_expected - late_base_reg;

      reg ret_valid_reg;
      reg [`FMP_REQ_W-1:0] ret_req_reg;
      reg ret_rank_reg;
      reg ret_vertical_reg;
      reg [`FMP_KIND_W-1:0] ret_kind_reg;
      reg [`FMP_FSP_W-1:0] ret_fsp_reg;
      reg [`FMP_RD_W-1:0] ret_center_reg;
      reg [`FMP_RD_W-1:0] ret_early_reg;
      reg [`FMP_RD_W-1:0] ret_late_reg;
      reg [`FMP_RD_W-1:0] ret_expected_reg;

      assign empty_next[ch] = flush | (empty_after_pop & ~push);
      assign early_next[ch] = early_margin[CYCLE_W-1];
      assign late_next[ch] = late_margin[CYCLE_W-1];
      assign count_next[ch*COUNT_W+:COUNT_W] = flush ? {COUNT_W{1'b0}} :
          count + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, accept};
      assign rd_ptr_next[ch*TAG_ADDR_W+:TAG_ADDR_W] = empty_next[ch] ? wr_ptr_next : head_next_ptr;

      // a capture already on the port adds one more tag before the issue
      // stage sees the count
      assign channel_full[ch] = (count == COUNT_FULL) | ((count == COUNT_ALMOST_FULL) & push_valid);
      assign channel_empty[ch] = ~head_valid;
      assign channel_flush[ch] = flush;
      // an error on an enabled channel fails the sequence even with no tag queued
      assign channel_fail[ch] = (error & cfg_ch_en[ch]) |
          (channel_flush[ch] & (head_valid | (push_valid & cfg_ch_en[ch])));
      assign channel_err[ch] = error;

      // drop window, restarted by every failure
      assign drop_count_next[ch*DROP_W+:DROP_W] = flush ? drop_length :
          drop_count - {{(DROP_W - 1) {1'b0}}, dropping};
      assign dropping_next[ch] = flush ? ~drop_length_zero : |drop_count[DROP_W-1:1];

      // routed return
      always @(posedge clk) begin
        if (!rst_n) begin
          ret_valid_reg <= 1'b0;
        end else begin
          ret_valid_reg <= accept;
        end
      end

      always @(posedge clk) begin
        if (accept) begin
          ret_req_reg <= head_tag[TAG_REQ_LSB+:`FMP_REQ_W];
          ret_rank_reg <= head_tag[TAG_RANK];
          ret_vertical_reg <= head_tag[TAG_VERTICAL];
          ret_kind_reg <= head_tag[TAG_KIND_LSB+:`FMP_KIND_W];
          ret_fsp_reg <= head_tag[TAG_FSP_LSB+:`FMP_FSP_W];
          ret_center_reg <= s_rd_center[ch*`FMP_RD_W+:`FMP_RD_W];
          ret_early_reg <= s_rd_early[ch*`FMP_RD_W+:`FMP_RD_W];
          ret_late_reg <= s_rd_late[ch*`FMP_RD_W+:`FMP_RD_W];
          ret_expected_reg <= pattern_word[head_pat];
        end
      end

      assign ret_valid[ch] = ret_valid_reg;
      assign ret_req[ch*`FMP_REQ_W+:`FMP_REQ_W] = ret_req_reg;
      assign ret_rank[ch] = ret_rank_reg;
      assign ret_vertical[ch] = ret_vertical_reg;
      assign ret_kind[ch*`FMP_KIND_W+:`FMP_KIND_W] = ret_kind_reg;
      assign ret_fsp[ch*`FMP_FSP_W+:`FMP_FSP_W] = ret_fsp_reg;
      assign ret_center[ch*`FMP_RD_W+:`FMP_RD_W] = ret_center_reg;
      assign ret_early[ch*`FMP_RD_W+:`FMP_RD_W] = ret_early_reg;
      assign ret_late[ch*`FMP_RD_W+:`FMP_RD_W] = ret_late_reg;
      assign ret_expected[ch*`FMP_RD_W+:`FMP_RD_W] = ret_expected_reg;
    end
  endgenerate

  // queue state
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {TAG_ADDR_W{1'b0}};
      rd_ptr_reg <= {(NUM_CHANNELS * TAG_ADDR_W) {1'b0}};
      count_reg <= {(NUM_CHANNELS * COUNT_W) {1'b0}};
      open_reg <= {NUM_CHANNELS{1'b0}};
      late_reg <= {NUM_CHANNELS{1'b0}};
      drop_count_reg <= {(NUM_CHANNELS * DROP_W) {1'b0}};
      dropping_reg <= {NUM_CHANNELS{1'b0}};
      err_rd_return_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg <= count_next;
      open_reg <= ~early_next & ~late_next & ~empty_next;
      late_reg <= late_next & ~empty_next;
      drop_count_reg <= drop_count_next;
      dropping_reg <= dropping_next;
      err_rd_return_reg <= |channel_err;
    end
  end

  assign tag_full = |channel_full;
  assign tags_empty = &channel_empty;
  assign tag_fail = |channel_fail;
  assign err_rd_return = err_rd_return_reg;

endmodule
