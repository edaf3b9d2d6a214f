`timescale 1ns / 1ps
`include "fmp_defs.vh"

module tb_cmd_inject;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_REQ = `FMP_NUM_REQ;
  localparam int ENTRY_W = `FMP_ENTRY_W;
  localparam int RD_W = `FMP_RD_W;
  localparam int TAG_DEPTH = `FMP_TAG_DEPTH;
  localparam logic [7:0] READ_OP = 8'hA5;
  localparam int START_LATENCY = 3;

  // faults of the dram model
  localparam int FAULT_NONE = 0;
  localparam int FAULT_DROP = 1;
  localparam int FAULT_DELAY = 2;
  localparam int FAULT_DUPLICATE = 3;
  localparam int FAULT_EARLY = 4;

  logic clk = 1'b0;
  always #1.39 clk = ~clk;

  logic rst_n;
  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [`FMP_NUM_SLOTS*`FMP_CMDTAB_ADDR_W-1:0] cfg_slot_start;
  logic [`FMP_NUM_SLOTS*`FMP_SEQ_LEN_W-1:0] cfg_slot_len;
  logic [63:0] cfg_rank_mask;
  logic [63:0] cfg_rank0_sel;
  logic [63:0] cfg_rank1_sel;
  logic [63:0] cfg_operand_mask;
  logic [5:0] cfg_operand_shift;
  logic [63:0] cfg_refresh_match;
  logic [63:0] cfg_refresh_mask;
  logic [`FMP_READ_LAT_W-1:0] cfg_read_latency;
  logic [`FMP_READ_TOL_W-1:0] cfg_read_tolerance;
  logic [`FMP_FSP_W-1:0] cur_fsp;
  logic ind_valid;
  logic ind_write;
  logic [`FMP_IND_TARGET_W-1:0] ind_target;
  logic [`FMP_IND_INDEX_W-1:0] ind_index;
  logic [`FMP_IND_DATA_W-1:0] ind_wdata;
  logic ind_cmd_done;
  logic [`FMP_IND_DATA_W-1:0] ind_cmd_rdata;
  logic meas_grant;
  logic win_lost;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  logic inj_busy;
  logic refresh_seen;
  logic [NUM_REQ-1:0] seq_req_valid;
  logic [NUM_REQ*`FMP_SLOT_W-1:0] seq_req_slot;
  logic [NUM_REQ-1:0] seq_req_rank;
  logic [NUM_REQ*`FMP_OPERAND_W-1:0] seq_req_operand;
  logic [NUM_REQ-1:0] seq_req_ready;
  logic [NUM_REQ-1:0] seq_done;
  logic [NUM_REQ-1:0] seq_ok;
  logic [NUM_REQ-1:0] seq_refused;
  logic [NUM_CHANNELS-1:0] ret_valid;
  logic [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req;
  logic [NUM_CHANNELS-1:0] ret_rank;
  logic [NUM_CHANNELS-1:0] ret_vertical;
  logic [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind;
  logic [NUM_CHANNELS*`FMP_FSP_W-1:0] ret_fsp;
  logic [NUM_CHANNELS*RD_W-1:0] ret_center;
  logic [NUM_CHANNELS*RD_W-1:0] ret_early;
  logic [NUM_CHANNELS*RD_W-1:0] ret_late;
  logic [NUM_CHANNELS*RD_W-1:0] ret_expected;
  logic err_rd_return;
  logic err_seq_overrun;
  logic [NUM_CHANNELS-1:0] m_cmd_valid;
  logic [NUM_CHANNELS*64-1:0] m_cmd_data;
  logic [NUM_CHANNELS-1:0] m_cmd_vertical;
  logic [NUM_CHANNELS-1:0] m_cmd_wrdata_valid;
  logic [NUM_CHANNELS*72-1:0] m_cmd_wrdata;
  logic [NUM_CHANNELS-1:0] s_mon_valid;
  logic [NUM_CHANNELS*64-1:0] s_mon_data;
  logic [NUM_CHANNELS-1:0] s_rd_valid;
  logic [NUM_CHANNELS*RD_W-1:0] s_rd_center;
  logic [NUM_CHANNELS*RD_W-1:0] s_rd_early;
  logic [NUM_CHANNELS*RD_W-1:0] s_rd_late;

  fmp_cmd_inject #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ch_en(cfg_ch_en),
      .cfg_slot_start(cfg_slot_start),
      .cfg_slot_len(cfg_slot_len),
      .cfg_rank_mask(cfg_rank_mask),
      .cfg_rank0_sel(cfg_rank0_sel),
      .cfg_rank1_sel(cfg_rank1_sel),
      .cfg_operand_mask(cfg_operand_mask),
      .cfg_operand_shift(cfg_operand_shift),
      .cfg_refresh_match(cfg_refresh_match),
      .cfg_refresh_mask(cfg_refresh_mask),
      .cfg_read_latency(cfg_read_latency),
      .cfg_read_tolerance(cfg_read_tolerance),
      .cur_fsp(cur_fsp),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_wdata(ind_wdata),
      .ind_cmd_done(ind_cmd_done),
      .ind_cmd_rdata(ind_cmd_rdata),
      .meas_grant(meas_grant),
      .win_lost(win_lost),
      .win_budget(win_budget),
      .inj_busy(inj_busy),
      .refresh_seen(refresh_seen),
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
      .ret_vertical(ret_vertical),
      .ret_kind(ret_kind),
      .ret_fsp(ret_fsp),
      .ret_center(ret_center),
      .ret_early(ret_early),
      .ret_late(ret_late),
      .ret_expected(ret_expected),
      .err_rd_return(err_rd_return),
      .err_seq_overrun(err_seq_overrun),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_data(m_cmd_data),
      .m_cmd_vertical(m_cmd_vertical),
      .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
      .m_cmd_wrdata(m_cmd_wrdata),
      .s_mon_valid(s_mon_valid),
      .s_mon_data(s_mon_data),
      .s_rd_valid(s_rd_valid),
      .s_rd_center(s_rd_center),
      .s_rd_early(s_rd_early),
      .s_rd_late(s_rd_late)
  );

  int errors = 0;
  int now = 0;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", now, message);
  endtask

  // table and pattern contents as written
  logic [ENTRY_W-1:0] table_model[256];
  logic [71:0] pattern_model[16];

  function automatic logic [ENTRY_W-1:0] make_entry(
      input logic [63:0] word, input int wait_count, input bit last, input bit write,
      input bit capture, input int pat, input bit rank_insert, input bit operand_insert,
      input int kind, input bit vertical = 0);
    logic [ENTRY_W-1:0] entry;
    entry = '0;
    entry[`FMP_ENTRY_CMD_LSB+:64] = word;
    entry[`FMP_ENTRY_WAIT_LSB+:`FMP_ENTRY_WAIT_W] = 8'(wait_count);
    entry[`FMP_ENTRY_LAST] = last;
    entry[`FMP_ENTRY_WRITE] = write;
    entry[`FMP_ENTRY_CAPTURE] = capture;
    entry[`FMP_ENTRY_PAT_LSB+:4] = 4'(pat);
    entry[`FMP_ENTRY_RANK_INS] = rank_insert;
    entry[`FMP_ENTRY_OPERAND_INS] = operand_insert;
    entry[`FMP_ENTRY_KIND_LSB+:2] = 2'(kind);
    entry[`FMP_ENTRY_VERTICAL] = vertical;
    return entry;
  endfunction

  function automatic logic [63:0] inserted_word(input logic [ENTRY_W-1:0] entry, input bit rank,
                                                input logic [15:0] operand);
    logic [63:0] word;
    word = entry[63:0];
    if (entry[`FMP_ENTRY_RANK_INS]) begin
      word = (word & ~cfg_rank_mask) | ((rank ? cfg_rank1_sel : cfg_rank0_sel) & cfg_rank_mask);
    end
    if (entry[`FMP_ENTRY_OPERAND_INS]) begin
      word = (word & ~cfg_operand_mask) | ((64'(operand) << cfg_operand_shift) & cfg_operand_mask);
    end
    return word;
  endfunction

  // read data the dram model returns for a command word on a channel
  function automatic logic [3*RD_W-1:0] read_data(input logic [63:0] word, input int ch);
    logic [RD_W-1:0] center;
    center = {word[7:0] ^ 8'(ch), word};
    return {~center, {word, word[15:8]} ^ 72'h5a_5a5a_5a5a_5a5a_5a5a, center};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // dram model: reads answer after cfg_read_latency plus the channel's offset, with faults

  int dram_offset[NUM_CHANNELS];
  int fault_kind[NUM_CHANNELS];
  int fault_amount[NUM_CHANNELS];
  int fault_reads[NUM_CHANNELS];
  logic [3*RD_W-1:0] dram_schedule[NUM_CHANNELS][int];
  int returns_driven = 0;

  task automatic dram_command(input int ch, input logic [63:0] word);
    int at;
    int kind;
    if (word[7:0] != READ_OP) return;
    at   = now + int'(cfg_read_latency) + dram_offset[ch];
    kind = FAULT_NONE;
    if (fault_reads[ch] > 0) begin
      kind = fault_kind[ch];
      fault_reads[ch]--;
    end
    case (kind)
      FAULT_DROP: return;
      FAULT_DELAY: at += fault_amount[ch];
      FAULT_EARLY: at -= fault_amount[ch];
      default: ;
    endcase
    if (at <= now) at = now + 1;
    dram_schedule[ch][at] = read_data(word, ch);
    if (kind == FAULT_DUPLICATE) dram_schedule[ch][at+fault_amount[ch]] = read_data(word, ch);
  endtask

  always @(posedge clk) begin
    // inputs change just after the edge, the model samples on the falling edge
    #0.2;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (dram_schedule[ch].exists(now + 1)) begin
        s_rd_valid[ch] = 1'b1;
        s_rd_center[ch*RD_W+:RD_W] = dram_schedule[ch][now+1][0+:RD_W];
        s_rd_early[ch*RD_W+:RD_W] = dram_schedule[ch][now+1][RD_W+:RD_W];
        s_rd_late[ch*RD_W+:RD_W] = dram_schedule[ch][now+1][2*RD_W+:RD_W];
        dram_schedule[ch].delete(now + 1);
        returns_driven++;
      end else begin
        s_rd_valid[ch] = 1'b0;
        s_rd_center[ch*RD_W+:RD_W] = {$urandom, $urandom, $urandom};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // reference model of sequences and tags, stepped on each falling side

  typedef struct packed {
    logic [1:0] req;
    logic rank;
    logic vertical;
    logic [1:0] kind;
    logic [1:0] fsp;
    logic [3:0] pat;
    int expected;
    logic [63:0] word;
  } tag_t;

  tag_t tag_queue[NUM_CHANNELS][$];
  // last cycle of each channel's drop window after a failure
  int drop_until[NUM_CHANNELS];

  // sequence in progress
  bit model_active = 0;
  bit model_aborted = 0;
  bit model_failed = 0;
  bit model_last_done = 0;
  int model_start = 0;
  int model_len = 0;
  int model_owner = 0;
  bit model_rank = 0;
  logic [15:0] model_operand = '0;
  logic [1:0] model_fsp = '0;
  // the set point is taken in the cycle of the decision, one before the start pulse
  logic [1:0] decision_fsp = '0;
  logic [ENTRY_W-1:0] model_entries[$];
  int model_index = 0;
  int model_prev_cmd = 0;
  int model_prev_wait = 0;
  bit model_stalled = 0;
  // the grant a cycle ago, and a playing sequence that saw the grant low then
  bit prev_grant = 0;
  bit lost_pending = 0;

  // expectations for the next cycle
  bit [NUM_CHANNELS-1:0] expect_ret = '0;
  tag_t expect_ret_tag[NUM_CHANNELS];
  logic [3*RD_W-1:0] expect_ret_data[NUM_CHANNELS];
  bit expect_err_rd = 0;
  bit expect_overrun = 0;
  bit [NUM_REQ-1:0] expect_ready = '0;
  bit [NUM_REQ-1:0] expect_refused = '0;
  bit [NUM_REQ-1:0] expect_done = '0;
  bit [NUM_REQ-1:0] expect_ok = '0;
  bit expect_refresh = 0;

  // counters the tests read
  int count_err_rd = 0;
  int count_overrun = 0;
  int count_ret = 0;
  int count_cmd = 0;
  int count_refresh = 0;
  int count_refused = 0;
  int count_stall = 0;
  int count_dropped = 0;
  int count_vertical_cmd = 0;
  int count_vertical_ret = 0;
  int count_vref_ret = 0;
  bit check_routing = 1;

  function automatic bit all_queues_empty();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (tag_queue[ch].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic int deepest_queue();
    int deepest = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (tag_queue[ch].size() > deepest) deepest = tag_queue[ch].size();
    end
    return deepest;
  endfunction

  task automatic model_start_sequence(input int owner);
    int slot;
    int index;
    slot = int'(seq_req_slot[owner*`FMP_SLOT_W+:`FMP_SLOT_W]);
    model_active = 1;
    model_aborted = 0;
    model_failed = 0;
    model_last_done = 0;
    model_start = now;
    model_len = int'(cfg_slot_len[slot*16+:16]);
    model_owner = owner;
    model_rank = (NUM_RANKS > 1) ? seq_req_rank[owner] : 1'b0;
    model_operand = seq_req_operand[owner*16+:16];
    model_fsp = decision_fsp;
    model_entries.delete();
    index = int'(cfg_slot_start[slot*8+:8]);
    for (int n = 0; n < 256; n++) begin
      model_entries.push_back(table_model[(index+n)%256]);
      if (table_model[(index+n)%256][`FMP_ENTRY_LAST]) break;
    end
    model_index   = 0;
    model_stalled = 0;
  endtask

  task automatic model_step();
    bit abort_now;
    bit overrun_now;
    bit lost_now;
    bit finish_now;
    bit consider;
    int need;
    bit capture;
    bit [NUM_CHANNELS-1:0] flush;
    bit any_error;
    logic [ENTRY_W-1:0] entry;
    tag_t tag;
    int pick;
    int slot;
    int len;

    // outputs due this cycle
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ret_valid[ch] !== expect_ret[ch]) begin
        fail($sformatf("channel %0d ret_valid %b, expected %b", ch, ret_valid[ch], expect_ret[ch]));
      end else if (expect_ret[ch]) begin
        count_ret++;
        if (ret_req[ch*2+:2] !== expect_ret_tag[ch].req || ret_rank[ch] !== expect_ret_tag[ch].rank ||
            ret_kind[ch*2+:2] !== expect_ret_tag[ch].kind || ret_fsp[ch*2+:2] !== expect_ret_tag[ch].fsp)
          fail($sformatf("channel %0d return tag fields", ch));
        if (ret_vertical[ch] !== expect_ret_tag[ch].vertical)
          fail($sformatf("channel %0d ret_vertical %b, expected %b", ch, ret_vertical[ch],
                         expect_ret_tag[ch].vertical));
        count_vertical_ret += int'(expect_ret_tag[ch].vertical);
        count_vref_ret += int'(expect_ret_tag[ch].req == `FMP_REQ_VREF);
        if ({ret_late[ch*RD_W+:RD_W], ret_early[ch*RD_W+:RD_W], ret_center[ch*RD_W+:RD_W]} !==
            expect_ret_data[ch])
          fail($sformatf("channel %0d return samples", ch));
        if (ret_expected[ch*RD_W+:RD_W] !== pattern_model[expect_ret_tag[ch].pat])
          fail($sformatf("channel %0d expected pattern", ch));
        if (check_routing && expect_ret_data[ch] !== read_data(expect_ret_tag[ch].word, ch))
          fail($sformatf("channel %0d return routed to the wrong capture", ch));
      end
    end
    if (err_rd_return !== expect_err_rd) fail($sformatf("err_rd_return %b", err_rd_return));
    if (err_seq_overrun !== expect_overrun) fail($sformatf("err_seq_overrun %b", err_seq_overrun));
    if (seq_req_ready !== expect_ready)
      fail($sformatf("seq_req_ready %b, expected %b", seq_req_ready, expect_ready));
    if (seq_refused !== expect_refused)
      fail($sformatf("seq_refused %b, expected %b", seq_refused, expect_refused));
    if (seq_done !== expect_done)
      fail($sformatf("seq_done %b, expected %b", seq_done, expect_done));
    if (seq_ok !== expect_ok) fail($sformatf("seq_ok %b, expected %b", seq_ok, expect_ok));
    if (refresh_seen !== expect_refresh) fail($sformatf("refresh_seen %b", refresh_seen));
    count_err_rd += int'(err_rd_return);
    count_overrun += int'(err_seq_overrun);
    count_refresh += int'(refresh_seen);
    count_refused += int'(|seq_refused);

    // start
    if (|seq_req_ready) begin
      for (int r = 0; r < NUM_REQ; r++) if (seq_req_ready[r]) model_start_sequence(r);
    end

    // completion, then overrun and grant loss; a loss acts a cycle after the grant was low
    consider = !model_active && !(|seq_req_ready) && !(|seq_refused);
    finish_now = 0;
    abort_now = 0;
    overrun_now = 0;
    lost_now = lost_pending && model_active && !model_aborted;
    expect_done = '0;
    expect_ok = '0;
    if (model_active && !lost_now && (model_last_done || model_aborted) && all_queues_empty()) begin
      finish_now = 1;
      expect_done[model_owner] = 1'b1;
    end else if (model_active && !model_aborted) begin
      if (now == model_start + model_len) overrun_now = 1;
      abort_now = overrun_now || lost_now;
    end
    // entries still to go out while the grant is low or the window is lost in this cycle
    lost_pending = model_active && !model_aborted && !model_last_done && (!meas_grant || win_lost);

    // command port
    capture = 0;
    entry = '0;
    if (m_cmd_valid != '0 && win_lost) begin
      fail("command in the first cycle of a lost window");
    end else if (m_cmd_valid != '0) begin
      count_cmd++;
      if (!model_active || model_aborted || model_index >= model_entries.size()) begin
        fail("command outside a sequence");
      end else begin
        entry = model_entries[model_index];
        if (m_cmd_valid !== cfg_ch_en) fail($sformatf("command on channels %b", m_cmd_valid));
        if (m_cmd_vertical !== (entry[`FMP_ENTRY_VERTICAL] ? cfg_ch_en : '0))
          fail($sformatf("m_cmd_vertical %b for entry %0d", m_cmd_vertical, model_index));
        count_vertical_cmd += int'(entry[`FMP_ENTRY_VERTICAL]);
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (!cfg_ch_en[ch]) continue;
          if (m_cmd_data[ch*64+:64] !== inserted_word(entry, model_rank, model_operand))
            fail($sformatf(
                 "channel %0d entry %0d word %h, expected %h",
                 ch,
                 model_index,
                 m_cmd_data[ch*64+:64],
                 inserted_word(
                     entry, model_rank, model_operand
                 )
                 ));
          if (m_cmd_wrdata_valid[ch] !== entry[`FMP_ENTRY_WRITE])
            fail($sformatf("channel %0d write data valid", ch));
          else if (entry[`FMP_ENTRY_WRITE] &&
                   m_cmd_wrdata[ch*72+:72] !== pattern_model[entry[`FMP_ENTRY_PAT_LSB+:4]])
            fail($sformatf("channel %0d write data", ch));
          dram_command(ch, m_cmd_data[ch*64+:64]);
        end
        if (model_index == 0) begin
          if (now != model_start + START_LATENCY)
            fail($sformatf("first entry at +%0d", now - model_start));
        end else if (model_stalled) begin
          if (now < model_prev_cmd + model_prev_wait + 1) fail("entry issued before its wait");
          if (now != model_prev_cmd + model_prev_wait + 1) count_stall++;
        end else if (now != model_prev_cmd + model_prev_wait + 1) begin
          fail($sformatf(
               "entry %0d gap %0d, wait %0d", model_index, now - model_prev_cmd, model_prev_wait));
        end
        model_prev_cmd  = now;
        model_prev_wait = int'(entry[`FMP_ENTRY_WAIT_LSB+:8]);
        model_index++;
        if (entry[`FMP_ENTRY_LAST]) model_last_done = 1;
        capture = entry[`FMP_ENTRY_CAPTURE];
      end
    end else if (m_cmd_wrdata_valid != '0) begin
      fail("write data without a command");
    end else if (m_cmd_vertical != '0) begin
      fail("m_cmd_vertical without a command");
    end else if (model_active && !model_aborted && !abort_now && !model_last_done &&
                 model_index > 0 && !model_stalled &&
                 now > model_prev_cmd + model_prev_wait + 1) begin
      fail($sformatf("entry %0d missing", model_index));
    end else if (model_active && !model_aborted && !abort_now && model_index == 0 &&
                 now > model_start + START_LATENCY) begin
      fail("first entry missing");
    end
    // a full tag queue may hold the next entry back
    model_stalled = (deepest_queue() >= TAG_DEPTH - 2);

    // returns
    expect_ret = '0;
    any_error = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      bit head_valid;
      bit late;
      bit in_window;
      head_valid = tag_queue[ch].size() != 0;
      late = head_valid && (now > tag_queue[ch][0].expected + int'(cfg_read_tolerance));
      in_window = head_valid && !late && (now >= tag_queue[ch][0].expected - int'(cfg_read_tolerance));
      flush[ch] = abort_now;
      if (late || (s_rd_valid[ch] && !in_window && now > drop_until[ch])) begin
        any_error = 1;
        flush[ch] = 1;
        // any error on one of the sequence's channels fails it, tags queued or not
        if (model_active && cfg_ch_en[ch]) model_failed = 1;
      end else if (s_rd_valid[ch] && !in_window) begin
        count_dropped++;
      end else if (s_rd_valid[ch] && !abort_now) begin
        expect_ret[ch] = 1;
        expect_ret_tag[ch] = tag_queue[ch].pop_front();
        expect_ret_data[ch] = {
          s_rd_late[ch*RD_W+:RD_W], s_rd_early[ch*RD_W+:RD_W], s_rd_center[ch*RD_W+:RD_W]
        };
      end
      if (capture && cfg_ch_en[ch]) begin
        tag.req = 2'(model_owner);
        tag.rank = model_rank;
        tag.vertical = entry[`FMP_ENTRY_VERTICAL];
        tag.kind = entry[`FMP_ENTRY_KIND_LSB+:2];
        tag.fsp = model_fsp;
        tag.pat = entry[`FMP_ENTRY_PAT_LSB+:4];
        tag.expected = now + int'(cfg_read_latency);
        tag.word = inserted_word(entry, model_rank, model_operand);
        if (flush[ch]) model_failed = 1;
        else tag_queue[ch].push_back(tag);
      end
      if (flush[ch]) begin
        if (tag_queue[ch].size() != 0) model_failed = 1;
        tag_queue[ch].delete();
        drop_until[ch] = now + int'(cfg_read_latency) + int'(cfg_read_tolerance);
      end
    end
    expect_err_rd  = any_error;
    expect_overrun = overrun_now;
    if (abort_now) begin
      model_aborted = 1;
      model_failed  = 1;
    end
    if (finish_now) begin
      expect_ok[model_owner] = !model_failed;
      model_active = 0;
    end

    // arbitration for the next cycle
    expect_ready   = '0;
    expect_refused = '0;
    if (consider && (seq_req_valid != '0)) begin
      pick = 0;
      while (!seq_req_valid[pick]) pick++;
      slot = int'(seq_req_slot[pick*`FMP_SLOT_W+:`FMP_SLOT_W]);
      len  = int'(cfg_slot_len[slot*16+:16]);
      // a rank 0 measurement needs its length once for every rank
      need = len;
      if (pick != `FMP_REQ_TRAIN && !seq_req_rank[pick]) need = len * NUM_RANKS;
      if (meas_grant && prev_grant) begin
        if (len == 0 || need > int'(win_budget)) expect_refused[pick] = 1'b1;
        else expect_ready[pick] = 1'b1;
      end else if (!meas_grant && !prev_grant) begin
        expect_refused[pick] = 1'b1;
      end
    end
    prev_grant = meas_grant;

    decision_fsp = cur_fsp;

    // refresh detection
    expect_refresh = 0;
    if (cfg_refresh_mask != '0) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (s_mon_valid[ch] && (((s_mon_data[ch*64+:64] ^ cfg_refresh_match) & cfg_refresh_mask) == '0))
          expect_refresh = 1;
      end
    end
  endtask

  task automatic model_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tag_queue[ch].delete();
      drop_until[ch] = -1;
    end
    model_active = 0;
    model_aborted = 0;
    prev_grant = 0;
    lost_pending = 0;
    expect_ret = '0;
    expect_err_rd = 0;
    expect_overrun = 0;
    expect_ready = '0;
    expect_refused = '0;
    expect_done = '0;
    expect_ok = '0;
    expect_refresh = 0;
  endtask

  always @(negedge clk) begin
    now++;
    if (rst_n) model_step();
    else model_reset();
  end

  // ---------------------------------------------------------------------------------------------
  // drivers

  task automatic step();
    @(posedge clk);
    #0.2;
  endtask

  task automatic idle_cycles(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic ind_access(input bit write, input logic [3:0] target, input int index,
                            input logic [95:0] data, output logic [95:0] rdata);
    int waited = 0;
    ind_valid  = 1'b1;
    ind_write  = write;
    ind_target = target;
    ind_index  = 12'(index);
    ind_wdata  = data;
    do begin
      step();
      waited++;
    end while (!ind_cmd_done && waited < 400);
    if (!ind_cmd_done) fail("indirect access never answered");
    rdata = ind_cmd_rdata;
    step();
    ind_valid = 1'b0;
    ind_wdata = {$urandom, $urandom, $urandom};
  endtask

  task automatic write_entry(input int index, input logic [ENTRY_W-1:0] entry);
    logic [95:0] rdata;
    ind_access(1, `FMP_IND_CMDTAB, index, {$urandom, entry}, rdata);
    table_model[index] = entry;
  endtask

  task automatic write_pattern(input int index, input logic [71:0] pattern);
    logic [95:0] rdata;
    ind_access(1, `FMP_IND_PATTERN, index, {$urandom, pattern}, rdata);
    pattern_model[index] = pattern;
  endtask

  task automatic set_slot(input int slot, input int start, input int len);
    cfg_slot_start[slot*8+:8] = 8'(start);
    cfg_slot_len[slot*16+:16] = 16'(len);
  endtask

  // one request, held until it is answered
  task automatic request(input int r, input int slot, input bit rank, input int operand,
                         output bit started);
    int waited = 0;
    seq_req_valid[r] = 1'b1;
    seq_req_slot[r*4+:4] = 4'(slot);
    seq_req_rank[r] = rank;
    seq_req_operand[r*16+:16] = 16'(operand);
    do begin
      step();
      waited++;
    end while (!seq_req_ready[r] && !seq_refused[r] && waited < 20000);
    if (!seq_req_ready[r] && !seq_refused[r]) fail("request never answered");
    started = seq_req_ready[r];
    step();
    seq_req_valid[r] = 1'b0;
  endtask

  task automatic wait_done(input int r, output bit ok);
    int waited = 0;
    do begin
      step();
      waited++;
    end while (!seq_done[r] && waited < 20000);
    if (!seq_done[r]) fail("sequence never done");
    ok = seq_ok[r];
  endtask

  task automatic run_sequence(input int r, input int slot, input bit rank, input int operand,
                              output bit started, output bit ok);
    ok = 0;
    request(r, slot, rank, operand, started);
    if (started) wait_done(r, ok);
  endtask

  task automatic wait_quiet(input int cycles);
    int waited = 0;
    while ((inj_busy || dram_pending()) && waited < 20000) begin
      step();
      waited++;
    end
    idle_cycles(cycles);
  endtask

  function automatic bit dram_pending();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) if (dram_schedule[ch].num() != 0) return 1;
    return 0;
  endfunction

  task automatic clear_faults();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      fault_kind[ch]   = FAULT_NONE;
      fault_amount[ch] = 0;
      fault_reads[ch]  = 0;
      dram_offset[ch]  = 0;
    end
  endtask

  task automatic expect_true(input bit condition, input string message);
    if (!condition) fail(message);
  endtask

  function automatic logic [63:0] random_word(input bit is_read);
    logic [63:0] word;
    word = {$urandom, $urandom};
    if (is_read) word[7:0] = READ_OP;
    else if (word[7:0] == READ_OP) word[7:0] = 8'h00;
    return word;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // tests

  // sequence of slot 0: plain, write, three captures and a closing entry
  task automatic load_basic_sequence();
    write_entry(0, make_entry(64'h1111_2222_3333_4400, 0, 0, 0, 0, 0, 1, 0, 0));
    write_entry(1, make_entry(64'h0123_4567_89ab_cd01, 2, 0, 1, 0, 3, 0, 1, 0));
    write_entry(2, make_entry(
                {56'h00_0000_0000_0101, READ_OP}, 0, 0, 0, 1, 3, 1, 0, `FMP_KIND_PATTERN));
    write_entry(3, make_entry(
                {56'h00_0000_0000_0202, READ_OP}, 0, 0, 0, 1, 5, 0, 0, `FMP_KIND_PATTERN));
    write_entry(4, make_entry(
                {56'hff_ffff_ffff_0303, READ_OP}, 1, 0, 0, 1, 0, 1, 1, `FMP_KIND_MODE_REG));
    write_entry(5, make_entry(64'h0000_0000_0000_0055, 3, 1, 0, 0, 0, 0, 0, 0));
    set_slot(`FMP_SLOT_RDC_READ, 0, 200);
  endtask

  task automatic test_indirect();
    logic [95:0] rdata;
    logic [ENTRY_W-1:0] entry;
    logic [71:0] pattern;
    int index;
    for (int n = 0; n < 16; n++) write_pattern(n, {$urandom, $urandom, $urandom});
    for (int n = 0; n < 16; n++) begin
      ind_access(0, `FMP_IND_PATTERN, n, '0, rdata);
      expect_true(rdata === {24'h0, pattern_model[n]}, $sformatf("pattern %0d read back", n));
    end
    for (int n = 0; n < 40; n++) begin
      index = $urandom_range(0, 255);
      entry = {$urandom, $urandom, $urandom};
      write_entry(index, entry);
      ind_access(0, `FMP_IND_CMDTAB, index, '0, rdata);
      expect_true(rdata === {{(96 - ENTRY_W) {1'b0}}, entry}, $sformatf("entry %0d read back", index));
    end
    // other targets belong to other units
    ind_valid  = 1'b1;
    ind_write  = 1'b0;
    ind_target = `FMP_IND_RESULTS;
    repeat (8) begin
      step();
      expect_true(!ind_cmd_done, "answered a foreign target");
    end
    ind_valid = 1'b0;
    pattern = '0;
    entry = '0;
    $display("indirect access: passed checks so far %0d errors", errors);
  endtask

  task automatic test_basic();
    bit started;
    bit ok;
    int returns_before;
    load_basic_sequence();
    for (int rank = 0; rank < 2; rank++) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        returns_before = count_ret;
        fork
          run_sequence(r, `FMP_SLOT_RDC_READ, rank[0], 16'h1234 + r * 16'h0101, started, ok);
          // table reads wait for the playback to leave the port
          begin
            logic [95:0] rdata;
            int index;
            idle_cycles(r);
            for (int n = 0; n < 3; n++) begin
              index = (n * 2 + r) % 6;
              ind_access(0, `FMP_IND_CMDTAB, index, '0, rdata);
              expect_true(rdata === {{(96 - ENTRY_W) {1'b0}}, table_model[index]}, $sformatf(
                          "table read %0d during playback: %h", index, rdata));
            end
          end
        join
        expect_true(started && ok, $sformatf("basic sequence, requester %0d rank %0d", r, rank));
        wait_quiet(2);
        expect_true(count_ret - returns_before == 3 * $countones(cfg_ch_en),
                    "basic sequence returns");
      end
    end
  endtask

  task automatic test_refusal();
    bit started;
    bit ok;
    int refused_before = count_refused;
    set_slot(5, 0, 0);
    request(`FMP_REQ_RDC, 5, 0, 0, started);
    expect_true(!started, "zero length started");
    set_slot(5, 0, 100);
    win_budget = 16'd99;
    request(`FMP_REQ_OSC, 5, 0, 0, started);
    expect_true(!started, "length above budget started");
    win_budget = 16'd100;
    run_sequence(`FMP_REQ_TRAIN, 5, 1, 0, started, ok);
    expect_true(started && ok, "length equal to budget refused");
    expect_true(count_refused - refused_before == 2, "refusal count");
    win_budget = 16'hffff;
    wait_quiet(2);
  endtask

  // all requests raised together under the grant: one plays, the others wait their turn
  task automatic test_priority();
    int order[$];
    set_slot(6, 20, 50);
    write_entry(20, make_entry(64'h0000_0000_0000_0011, 0, 0, 0, 0, 0, 0, 0, 0));
    write_entry(21, make_entry({56'h0, READ_OP}, 0, 1, 0, 1, 1, 0, 0, `FMP_KIND_OSC_COUNT));
    for (int r = 0; r < NUM_REQ; r++) begin
      automatic int rr = r;
      fork
        begin
          bit started;
          bit ok;
          run_sequence(rr, 6, 0, rr, started, ok);
          expect_true(started && ok, "priority sequence");
          order.push_back(rr);
        end
      join_none
    end
    wait fork;
    expect_true(order.size() == NUM_REQ, "priority sequences");
    foreach (order[n]) expect_true(order[n] == n, $sformatf("priority order %0d at %0d", order[n], n));
    wait_quiet(2);
  endtask

  task automatic test_overrun();
    bit started;
    bit ok;
    int overrun_before = count_overrun;
    int cmd_before = count_cmd;
    // six entries with waits and three captures cannot finish in 10 cycles
    set_slot(7, 0, 10);
    run_sequence(`FMP_REQ_RDC, 7, 0, 16'h55aa, started, ok);
    expect_true(started && !ok, "overrun sequence ok");
    expect_true(count_overrun - overrun_before == 1, "overrun flag");
    expect_true(count_cmd - cmd_before < 6, "overrun sequence played to the end");
    wait_quiet(4);
    // grant falls in the middle
    set_slot(7, 0, 200);
    overrun_before = count_overrun;
    fork
      run_sequence(`FMP_REQ_OSC, 7, 0, 16'h55aa, started, ok);
      begin
        idle_cycles(6);
        meas_grant = 1'b0;
        idle_cycles(3);
        meas_grant = 1'b1;
      end
    join
    expect_true(started && !ok, "grant loss sequence ok");
    expect_true(count_overrun == overrun_before, "grant loss flagged as an overrun");
    wait_quiet(4);
  endtask

  // requests with no grant are refused, so a requester never waits on a closed window
  task automatic test_grant();
    bit started;
    bit ok;
    int refused_before = count_refused;
    int overrun_before = count_overrun;
    int cmd_before;
    int asked;
    load_basic_sequence();

    meas_grant = 1'b0;
    idle_cycles(3);
    asked = now;
    request(`FMP_REQ_RDC, `FMP_SLOT_RDC_READ, 0, 0, started);
    expect_true(!started, "started with no grant");
    expect_true(now - asked <= 3, "refusal with no grant late");

    // the grant falls as the request rises
    meas_grant = 1'b1;
    idle_cycles(3);
    asked = now;
    fork
      request(`FMP_REQ_OSC, `FMP_SLOT_RDC_READ, 0, 0, started);
      meas_grant = 1'b0;
    join
    expect_true(!started, "started as the grant fell");
    expect_true(now - asked <= 4, "refusal as the grant fell late");

    // the grant rises as the request rises
    idle_cycles(3);
    fork
      run_sequence(`FMP_REQ_TRAIN, `FMP_SLOT_RDC_READ, 1, 16'h2222, started, ok);
      meas_grant = 1'b1;
    join
    expect_true(started && ok, "sequence as the grant rose");
    wait_quiet(2);

    // rank 0 done, the grant gone before the rank 1 request
    run_sequence(`FMP_REQ_RDC, `FMP_SLOT_RDC_READ, 0, 16'h3333, started, ok);
    expect_true(started && ok, "rank 0 before the grant fell");
    wait_quiet(1);
    meas_grant = 1'b0;
    idle_cycles(1);
    request(`FMP_REQ_RDC, `FMP_SLOT_RDC_READ, 1, 16'h3333, started);
    expect_true(!started, "rank 1 started after the grant fell");

    // the grant lost in the middle of a sequence, then a request while it stays low
    // the last entry goes out 11 cycles after the start, so every delay here cuts the playback
    for (int delay = 1; delay <= 10; delay++) begin
      meas_grant = 1'b1;
      idle_cycles(2);
      cmd_before = count_cmd;
      fork
        run_sequence(`FMP_REQ_OSC, `FMP_SLOT_RDC_READ, delay[0], 16'h4444, started, ok);
        begin
          idle_cycles(delay);
          meas_grant = 1'b0;
        end
      join
      expect_true(started && !ok, $sformatf("grant lost after %0d cycles, sequence ok", delay));
      expect_true(count_cmd - cmd_before < 6, "grant loss played to the end");
      request(`FMP_REQ_RDC, `FMP_SLOT_RDC_READ, 1, 16'h5555, started);
      expect_true(!started, "started after a grant loss");
      wait_quiet(2);
    end

    // the grant lost around the last entry of a sequence with no capture, which is on
    // the port 19 cycles after the request
    load_plain_sequence();
    for (int delay = 15; delay <= 21; delay++) begin
      meas_grant = 1'b1;
      idle_cycles(2);
      fork
        run_sequence(`FMP_REQ_TRAIN, `FMP_SLOT_OSC_START, 0, 0, started, ok);
        begin
          idle_cycles(delay);
          meas_grant = 1'b0;
        end
      join
      expect_true(started && ok == (delay > 19), $sformatf(
                  "grant lost after %0d cycles, last entry suppressed, sequence ok %b", delay, ok));
      wait_quiet(2);
    end
    expect_true(count_overrun == overrun_before, "grant loss flagged as an overrun");
    expect_true(count_refused - refused_before == 13, "grant refusal count");
    meas_grant = 1'b1;
    idle_cycles(2);
  endtask

  // a lost acknowledge: the loss shows for one cycle while the grant still shows the window, and the
  // grant falls in the next cycle
  task automatic lose_window();
    win_lost = 1'b1;
    step();
    win_lost = 1'b0;
    meas_grant = 1'b0;
  endtask

  task automatic test_live_loss();
    bit started;
    bit ok;
    int overrun_before = count_overrun;
    int refused_before = count_refused;
    int cmd_before;
    load_basic_sequence();

    // the last entry goes out 11 cycles after the start, so every delay here cuts the playback
    for (int delay = 1; delay <= 11; delay++) begin
      meas_grant = 1'b1;
      idle_cycles(2);
      cmd_before = count_cmd;
      fork
        run_sequence(`FMP_REQ_RDC, `FMP_SLOT_RDC_READ, delay[0], 16'h6666, started, ok);
        begin
          idle_cycles(delay);
          lose_window();
        end
      join
      expect_true(started && !ok, $sformatf("window lost after %0d cycles, sequence ok", delay));
      expect_true(count_cmd - cmd_before < 6, "window loss played to the end");
      request(`FMP_REQ_VREF, `FMP_SLOT_RDC_READ, 0, 16'h7777, started);
      expect_true(!started, "started after a window loss");
      wait_quiet(2);
    end

    // the loss around the last entry of a sequence with no capture, on the port 19 cycles after
    // the request: the entry in the cycle of the loss is not sent and fails the sequence
    load_plain_sequence();
    for (int delay = 15; delay <= 21; delay++) begin
      meas_grant = 1'b1;
      idle_cycles(2);
      fork
        run_sequence(`FMP_REQ_TRAIN, `FMP_SLOT_OSC_START, 0, 0, started, ok);
        begin
          idle_cycles(delay);
          lose_window();
        end
      join
      expect_true(started && ok == (delay > 19), $sformatf(
                  "window lost after %0d cycles, last entry dropped, sequence ok %b", delay, ok));
      wait_quiet(2);
    end
    expect_true(count_overrun == overrun_before, "window loss flagged as an overrun");
    expect_true(count_refused - refused_before == 11, "refusals after a window loss");
    meas_grant = 1'b1;
    idle_cycles(2);
  endtask

  // a rank 0 measurement needs room for its sequence on every rank
  task automatic test_rank_budget();
    bit started;
    bit ok;
    load_basic_sequence();
    set_slot(`FMP_SLOT_OSC_READ, 0, 100);
    for (int r = 0; r < NUM_REQ; r++) begin
      win_budget = 16'(100 * NUM_RANKS - 1);
      run_sequence(r, `FMP_SLOT_OSC_READ, 0, 0, started, ok);
      expect_true(started == (r == `FMP_REQ_TRAIN && NUM_RANKS > 1), $sformatf(
                  "requester %0d rank 0 against a budget one short of every rank", r));
      wait_quiet(1);
      win_budget = 16'(100 * NUM_RANKS);
      run_sequence(r, `FMP_SLOT_OSC_READ, 0, 0, started, ok);
      expect_true(started && ok, $sformatf("requester %0d rank 0 against a budget for every rank", r
                  ));
      wait_quiet(1);
      win_budget = 16'd100;
      run_sequence(r, `FMP_SLOT_OSC_READ, 1, 0, started, ok);
      expect_true(started && ok, $sformatf("requester %0d rank 1 against its own length", r));
      wait_quiet(1);
      win_budget = 16'd99;
      run_sequence(r, `FMP_SLOT_OSC_READ, 1, 0, started, ok);
      expect_true(!started, $sformatf("requester %0d rank 1 above its own length", r));
      wait_quiet(1);
    end
    win_budget = 16'hffff;
  endtask

  // four plain entries five cycles apart, no capture
  task automatic load_plain_sequence();
    for (int n = 0; n < 4; n++) begin
      write_entry(70 + n, make_entry(64'h0000_0000_0000_0090 + n, 4, n == 3, 0, 0, 0, 0, 0, 0));
    end
    set_slot(`FMP_SLOT_OSC_START, 70, 100);
  endtask

  // a return with no tag queued fails the sequence on one of its channels
  task automatic test_stray();
    bit started;
    bit ok;
    int err_before;
    int stray_channel;
    load_plain_sequence();
    // the sequence runs for 19 cycles from its start
    for (int delay = 0; delay < 18; delay += 3) begin
      stray_channel = delay % NUM_CHANNELS;
      err_before = count_err_rd;
      fork
        run_sequence(`FMP_REQ_OSC, `FMP_SLOT_OSC_START, 0, 0, started, ok);
        begin
          idle_cycles(delay);
          dram_schedule[stray_channel][now+2] = read_data(64'h99, stray_channel);
        end
      join
      wait_quiet(2);
      expect_true(count_err_rd == err_before + 1, "stray return not flagged");
      expect_true(started && !ok, $sformatf("stray return after %0d cycles passed", delay));
    end
    // a stray between sequences touches neither
    dram_schedule[0][now+2] = read_data(64'h99, 0);
    wait_quiet(2);
    run_sequence(`FMP_REQ_OSC, `FMP_SLOT_OSC_START, 0, 0, started, ok);
    expect_true(started && ok, "stray return before the sequence failed it");
    wait_quiet(2);
    if (NUM_CHANNELS > 1) begin
      // a disabled channel is none of the sequence's
      cfg_ch_en = '1;
      cfg_ch_en[0] = 1'b0;
      err_before = count_err_rd;
      fork
        run_sequence(`FMP_REQ_OSC, `FMP_SLOT_OSC_START, 0, 0, started, ok);
        begin
          idle_cycles(6);
          dram_schedule[0][now+2] = read_data(64'h99, 0);
        end
      join
      wait_quiet(2);
      expect_true(count_err_rd == err_before + 1, "stray return on a disabled channel not flagged");
      expect_true(started && ok, "stray return on a disabled channel failed the sequence");
      cfg_ch_en = '1;
    end
  endtask

  task automatic test_length_boundary();
    bit started;
    bit ok;
    int need;
    // one capture, no waits: done condition one cycle after the return
    write_entry(30, make_entry({56'h0, READ_OP}, 0, 1, 0, 1, 2, 0, 0, `FMP_KIND_PATTERN));
    need = START_LATENCY + int'(cfg_read_latency) + 1;
    set_slot(8, 30, need);
    run_sequence(`FMP_REQ_RDC, 8, 0, 0, started, ok);
    expect_true(started && ok, "length at its minimum");
    wait_quiet(2);
    set_slot(8, 30, need - 1);
    run_sequence(`FMP_REQ_RDC, 8, 0, 0, started, ok);
    expect_true(started && !ok, "length one short");
    wait_quiet(2);
  endtask

  task automatic test_faults();
    bit started;
    bit ok;
    int err_before;
    int fault_channel;
    int tolerance;
    int kinds[4] = '{FAULT_DROP, FAULT_DELAY, FAULT_DUPLICATE, FAULT_EARLY};
    // captures three cycles apart, so windows of tolerance one never overlap
    write_entry(60, make_entry(64'h0000_0000_0000_0077, 0, 0, 0, 0, 0, 1, 0, 0));
    for (int n = 0; n < 3; n++) begin
      write_entry(61 + n, make_entry(
                  {48'h0, 8'(n), READ_OP}, 2, 0, 0, 1, 4 + n, 1, 1, `FMP_KIND_PATTERN));
    end
    write_entry(64, make_entry(64'h0000_0000_0000_0078, 0, 1, 1, 0, 9, 0, 0, 0));
    set_slot(`FMP_SLOT_TRAIN_RGATE, 60, 300);
    cfg_read_tolerance = 4'd1;
    tolerance = 1;
    fault_channel = NUM_CHANNELS - 1;

    // returns at the edges of the window are taken
    for (int side = -1; side <= 1; side += 2) begin
      clear_faults();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) dram_offset[ch] = side * tolerance;
      err_before = count_err_rd;
      run_sequence(`FMP_REQ_RDC, `FMP_SLOT_TRAIN_RGATE, 1, 7, started, ok);
      expect_true(started && ok, "returns at the window side");
      wait_quiet(2);
      expect_true(count_err_rd == err_before, "error at the window side");
    end

    foreach (kinds[k]) begin
      for (int target = 0; target < 3; target++) begin
        clear_faults();
        fault_kind[fault_channel]   = kinds[k];
        fault_amount[fault_channel] = (kinds[k] == FAULT_DUPLICATE) ? 1 : tolerance + 1;
        // skip the first captures so the fault hits the first, second or third one
        fault_reads[fault_channel]  = 1;
        if (target > 0) begin
          fault_kind[fault_channel]  = FAULT_NONE;
          fault_reads[fault_channel] = 0;
        end
        err_before = count_err_rd;
        fork
          run_sequence(`FMP_REQ_OSC, `FMP_SLOT_TRAIN_RGATE, 0, 3, started, ok);
          begin
            if (target > 0) begin
              // arm the fault once the earlier captures have gone out
              wait (model_index >= 1 + target);
              fault_kind[fault_channel]  = kinds[k];
              fault_reads[fault_channel] = 1;
            end
          end
        join
        wait_quiet(4);
        expect_true(started && !ok, $sformatf(
                    "fault %0d on capture %0d not failed", kinds[k], target));
        expect_true(count_err_rd > err_before, $sformatf("fault %0d gave no error", kinds[k]));
      end
    end
    clear_faults();

    // a clean sequence afterwards
    run_sequence(`FMP_REQ_RDC, `FMP_SLOT_TRAIN_RGATE, 0, 3, started, ok);
    expect_true(started && ok, "clean sequence after faults");
    wait_quiet(2);
    cfg_read_tolerance = 4'd2;
  endtask

  // a late return of a failed tag, and the on-time returns of the tags failed with it, land
  // in the next sequence started at once: dropped inside the drop window, a stray past it
  task automatic test_late_return();
    bit started;
    bit ok;
    bit pending;
    int err_before;
    int dropped_before;
    int fault_channel;
    int latency;
    int tolerance;
    int window_end;
    int delays[4];
    write_entry(120, make_entry(64'h0000_0000_0000_0031, 0, 0, 0, 0, 0, 0, 0, 0));
    for (int n = 0; n < 3; n++) begin
      write_entry(121 + n, make_entry(
                  {48'h0, 8'(n + 8), READ_OP}, 2, 0, 0, 1, 2 + n, 1, 0, `FMP_KIND_PATTERN));
    end
    write_entry(124, make_entry(64'h0000_0000_0000_0032, 0, 1, 0, 0, 0, 0, 0, 0));
    set_slot(`FMP_SLOT_TRAIN_WRLVL, 120, 300);
    cfg_read_tolerance = 4'd1;
    latency = int'(cfg_read_latency);
    tolerance = 1;
    fault_channel = NUM_CHANNELS - 1;
    // the first capture fails as missing one cycle after its range, so its return can be
    // this late and still fall in the window
    window_end = latency + 2 * tolerance + 1;
    delays = '{tolerance + 3, latency, window_end, window_end + 1};

    foreach (delays[d]) begin
      clear_faults();
      fault_kind[fault_channel] = FAULT_DELAY;
      fault_amount[fault_channel] = delays[d];
      fault_reads[fault_channel] = 1;
      err_before = count_err_rd;
      dropped_before = count_dropped;
      run_sequence(`FMP_REQ_RDC, `FMP_SLOT_TRAIN_WRLVL, 0, 0, started, ok);
      expect_true(started && !ok, $sformatf("return %0d cycles late not failed", delays[d]));
      expect_true(count_err_rd == err_before + 1, $sformatf(
                  "return %0d cycles late: %0d errors", delays[d], count_err_rd - err_before));
      request(`FMP_REQ_RDC, `FMP_SLOT_TRAIN_WRLVL, 1, 0, started);
      pending = dram_pending();
      if (started) wait_done(`FMP_REQ_RDC, ok);
      if (delays[d] >= latency)
        expect_true(started && pending, "the late return came before the next sequence");
      if (delays[d] <= window_end) begin
        expect_true(ok, $sformatf("return %0d cycles late failed the next sequence", delays[d]));
        expect_true(count_err_rd == err_before + 1, $sformatf(
                    "return %0d cycles late flagged twice", delays[d]));
        expect_true(count_dropped == dropped_before + 3, $sformatf(
                    "%0d returns dropped", count_dropped - dropped_before));
      end else begin
        expect_true(!ok, "return past the drop window not flagged");
        expect_true(count_err_rd == err_before + 2, "return past the drop window not flagged");
        expect_true(count_dropped >= dropped_before + 2, $sformatf(
                    "%0d returns dropped", count_dropped - dropped_before));
      end
      wait_quiet(2);
    end

    // an extra return fails its own sequence only
    clear_faults();
    fault_kind[fault_channel] = FAULT_DUPLICATE;
    fault_amount[fault_channel] = 1;
    fault_reads[fault_channel] = 3;
    err_before = count_err_rd;
    run_sequence(`FMP_REQ_RDC, `FMP_SLOT_TRAIN_WRLVL, 0, 0, started, ok);
    expect_true(started && !ok, "duplicated returns not failed");
    clear_faults();
    run_sequence(`FMP_REQ_RDC, `FMP_SLOT_TRAIN_WRLVL, 1, 0, started, ok);
    expect_true(started && ok, "duplicated returns failed the next sequence");
    expect_true(count_err_rd == err_before + 1, "duplicated returns flagged twice");
    wait_quiet(2);
    clear_faults();
    cfg_read_tolerance = 4'd2;
  endtask

  // vertical reads of the VREF requester on every rank, beside normal reads and a vertical entry with
  // no capture; the flag goes with the entry whatever the requester
  task automatic test_vertical();
    bit started;
    bit ok;
    int vertical_before;
    int cmd_before;
    int err_before;
    write_entry(140, make_entry(64'h0000_0000_0000_0041, 1, 0, 0, 0, 0, 1, 0, 0, 1));
    for (int n = 0; n < 4; n++) begin
      write_entry(141 + n, make_entry(
                  {48'h0, 8'(n + 32), READ_OP}, n % 2, 0, 0, 1, 6 + n, 1, 0, `FMP_KIND_PATTERN, n != 2));
    end
    write_entry(145, make_entry(64'h0000_0000_0000_0042, 0, 1, 0, 0, 0, 0, 0, 0, 0));
    set_slot(`FMP_SLOT_VREF_TRACK, 140, 120);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      vertical_before = count_vertical_ret;
      cmd_before = count_vertical_cmd;
      run_sequence(`FMP_REQ_VREF, `FMP_SLOT_VREF_TRACK, rank[0], 16'h0707, started, ok);
      expect_true(started && ok, $sformatf("vertical sequence, rank %0d", rank));
      wait_quiet(2);
      expect_true(count_vertical_ret - vertical_before == 3 * $countones(cfg_ch_en), $sformatf(
                  "%0d vertical returns", count_vertical_ret - vertical_before));
      expect_true(count_vertical_cmd - cmd_before == 4, "vertical commands");
    end
    vertical_before = count_vertical_ret;
    run_sequence(`FMP_REQ_RDC, `FMP_SLOT_VREF_TRACK, 1, 0, started, ok);
    expect_true(started && ok, "vertical entries of another requester");
    wait_quiet(2);
    expect_true(count_vertical_ret - vertical_before == 3 * $countones(cfg_ch_en),
                "vertical returns of another requester");

    // a vertical capture that fails drops its returns as any other; the windows of these captures
    // overlap, so the return behind a missing one may be taken for it
    check_routing = 0;
    clear_faults();
    fault_kind[NUM_CHANNELS-1] = FAULT_DROP;
    fault_reads[NUM_CHANNELS-1] = 1;
    err_before = count_err_rd;
    run_sequence(`FMP_REQ_VREF, `FMP_SLOT_VREF_TRACK, 0, 0, started, ok);
    expect_true(started && !ok, "missing vertical return not failed");
    expect_true(count_err_rd > err_before, "missing vertical return not flagged");
    wait_quiet(2);
    clear_faults();
    check_routing = 1;
    run_sequence(`FMP_REQ_VREF, `FMP_SLOT_VREF_TRACK, 0, 0, started, ok);
    expect_true(started && ok, "vertical sequence after a failure");
    wait_quiet(2);
  endtask

  task automatic test_tag_full();
    bit started;
    bit ok;
    int stall_before = count_stall;
    // twenty back-to-back captures against a long latency
    for (int n = 0; n < 20; n++) begin
      write_entry(40 + n, make_entry(
                  {48'h0, 8'(n), READ_OP}, 0, n == 19, 0, 1, n % 16, 0, 0, `FMP_KIND_PATTERN));
    end
    set_slot(9, 40, 1000);
    cfg_read_latency = 8'd60;
    run_sequence(`FMP_REQ_TRAIN, 9, 1, 0, started, ok);
    expect_true(started && ok, "long capture sequence");
    expect_true(count_stall > stall_before, "no stall on a full tag queue");
    wait_quiet(2);
    cfg_read_latency = 8'd12;
  endtask

  task automatic test_refresh();
    int seen_before = count_refresh;
    cfg_refresh_match = 64'h0000_0000_0000_0c30;
    cfg_refresh_mask  = 64'h0000_0000_0000_0ff0;
    for (int n = 0; n < 40; n++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        s_mon_valid[ch] = $urandom_range(0, 1);
        s_mon_data[ch*64+:64] = (n % 3 == 0) ? {$urandom, 20'h0, 12'hc3f} : {$urandom, $urandom};
      end
      step();
    end
    s_mon_valid = '0;
    step();
    cfg_refresh_mask = '0;
    for (int n = 0; n < 10; n++) begin
      s_mon_valid = '1;
      s_mon_data  = '0;
      step();
    end
    s_mon_valid = '0;
    idle_cycles(3);
    expect_true(count_refresh > seen_before, "refresh never seen");
  endtask

  // reset in the middle of a sequence, then an access in the first cycle after it
  task automatic test_reset();
    bit started;
    bit ok;
    logic [95:0] rdata;
    load_basic_sequence();
    set_slot(5, 0, 0);
    for (int trial = 0; trial < 6; trial++) begin
      fork
        run_sequence(trial % NUM_REQ, `FMP_SLOT_RDC_READ, 1, 16'h0f0f, started, ok);
        idle_cycles(3 + trial * 3);
      join_any
      disable fork;
      rst_n = 1'b0;
      seq_req_valid = '0;
      ind_valid = 1'b0;
      step();
      repeat (2) begin
        step();
        expect_true(
            m_cmd_valid == '0 && m_cmd_vertical == '0 && m_cmd_wrdata_valid == '0 && ret_valid == '0 &&
                    seq_req_ready == '0 && seq_refused == '0 && seq_done == '0 &&
                    !ind_cmd_done && !inj_busy && !err_rd_return && !err_seq_overrun,
            "outputs active in reset");
      end
      rst_n = 1'b1;
      fork
        write_pattern(trial, {$urandom, $urandom, $urandom});
        request(`FMP_REQ_OSC, 5, 0, 0, started);
      join
      expect_true(!started, "zero length started after reset");
      ind_access(0, `FMP_IND_PATTERN, trial, '0, rdata);
      expect_true(rdata === {24'h0, pattern_model[trial]}, "pattern after reset");
      wait_quiet(2);
      run_sequence(`FMP_REQ_RDC, `FMP_SLOT_RDC_READ, 0, 16'h0f0f, started, ok);
      expect_true(started && ok, "sequence after reset");
      wait_quiet(2);
    end
  endtask

  task automatic test_random(input int sequences);
    bit started;
    bit ok;
    int base;
    int entries;
    int captures;
    int slot;
    bit unmatched;
    bit stray;
    for (int s = 0; s < sequences; s++) begin
      // a new sequence in slots 10 to 15
      slot = 10 + (s % 6);
      base = 100 + 16 * (s % 6);
      entries = $urandom_range(1, 12);
      captures = 0;
      unmatched = 0;
      for (int n = 0; n < entries; n++) begin
        bit is_read;
        bit capture;
        is_read = $urandom_range(0, 2) != 0;
        capture = is_read ? ($urandom_range(0, 15) != 0) : ($urandom_range(0, 31) == 0);
        captures += int'(capture);
        if (capture != is_read) unmatched = 1;
        write_entry(base + n, make_entry(
                    random_word(
                        is_read
                    ),
                    $urandom_range(
                        0, 3
                    ) == 0 ? $urandom_range(
                        0, 4
                    ) : 0,
                    n == entries - 1,
                    $urandom_range(
                        0, 3
                    ) == 0,
                    capture,
                    $urandom_range(
                        0, 15
                    ),
                    $urandom_range(
                        0, 1
                    ),
                    $urandom_range(
                        0, 1
                    ),
                    $urandom_range(
                        0, 2),
                    $urandom_range(
                        0, 1)
                    ));
      end
      set_slot(slot, base, $urandom_range(0, 7) == 0 ? $urandom_range(0, 30) : 400);
      // mostly short latencies, sometimes the full range of both fields
      if ($urandom_range(0, 7) == 0) begin
        cfg_read_latency   = 8'($urandom_range(1, 255));
        cfg_read_tolerance = 4'($urandom_range(0, 15));
      end else begin
        cfg_read_latency   = 8'($urandom_range(6, 40));
        cfg_read_tolerance = 4'($urandom_range(0, 4));
      end
      if (NUM_CHANNELS > 1) begin
        cfg_ch_en = $urandom_range(0, 1) ? '1 :
            NUM_CHANNELS'($urandom_range(1, (1 << NUM_CHANNELS) - 1));
      end
      cfg_rank_mask = {$urandom, $urandom} & 64'hffff_ffff_ffff_ff00;
      cfg_operand_mask = {$urandom, $urandom} & 64'hffff_ffff_ffff_ff00;
      cfg_operand_shift = 6'($urandom_range(8, 63));
      cfg_rank0_sel = {$urandom, $urandom};
      cfg_rank1_sel = {$urandom, $urandom};
      cur_fsp = 2'($urandom);
      win_budget = 16'($urandom_range(0, 3) == 0 ? $urandom_range(0, 400) : 16'hffff);
      clear_faults();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if ($urandom_range(0, 3) == 0) begin
          fault_kind[ch]   = $urandom_range(1, 4);
          fault_amount[ch] = $urandom_range(1, 8);
          fault_reads[ch]  = 1;
        end
        dram_offset[ch] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) - 1 : 0;
      end
      // a missing or extra return may shift data under overlapping windows
      check_routing = !unmatched;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (fault_reads[ch] != 0 || dram_offset[ch] > int'(cfg_read_tolerance) ||
            -dram_offset[ch] > int'(cfg_read_tolerance))
          check_routing = 0;
      end
      // now and then a request with no grant, or a stray return in the sequence
      stray = $urandom_range(0, 7) == 0;
      if (stray) check_routing = 0;
      if ($urandom_range(0, 15) == 0) meas_grant = 1'b0;
      fork
        run_sequence($urandom_range(0, NUM_REQ - 1), slot, $urandom_range(0, 1), $urandom, started,
                     ok);
        begin
          if (stray) begin
            int ch;
            idle_cycles($urandom_range(0, 40));
            ch = $urandom_range(0, NUM_CHANNELS - 1);
            if (!dram_schedule[ch].exists(now + 2)) begin
              dram_schedule[ch][now+2] = read_data({$urandom, $urandom}, ch);
            end
          end
        end
        begin
          if ($urandom_range(0, 3) == 0) begin
            idle_cycles($urandom_range(0, 8));
            cur_fsp = 2'($urandom);
          end
          if ($urandom_range(0, 9) == 0) begin
            idle_cycles($urandom_range(1, 30));
            meas_grant = 1'b0;
            idle_cycles($urandom_range(1, 5));
            meas_grant = 1'b1;
          end
        end
      join
      wait_quiet($urandom_range(0, 3));
      meas_grant = 1'b1;
    end
    win_budget = 16'hffff;
    cfg_ch_en = '1;
    cfg_read_latency = 8'd12;
    cfg_read_tolerance = 4'd2;
    clear_faults();
    check_routing = 1;
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    rst_n = 1'b0;
    cfg_ch_en = '1;
    cfg_slot_start = '0;
    cfg_slot_len = '0;
    cfg_rank_mask = 64'h0000_0000_00f0_0000;
    cfg_rank0_sel = 64'hffff_ffff_ff3f_ffff;
    cfg_rank1_sel = 64'h0000_0000_00c0_0000;
    cfg_operand_mask = 64'h00ff_ff00_0000_0000;
    cfg_operand_shift = 6'd36;
    cfg_refresh_match = '0;
    cfg_refresh_mask = '0;
    cfg_read_latency = 8'd12;
    cfg_read_tolerance = 4'd2;
    cur_fsp = 2'd1;
    ind_valid = 1'b0;
    ind_write = 1'b0;
    ind_target = '0;
    ind_index = '0;
    ind_wdata = '0;
    meas_grant = 1'b1;
    win_lost = 1'b0;
    win_budget = 16'hffff;
    seq_req_valid = '0;
    seq_req_slot = '0;
    seq_req_rank = '0;
    seq_req_operand = '0;
    s_mon_valid = '0;
    s_mon_data = '0;
    s_rd_valid = '0;
    s_rd_center = '0;
    s_rd_early = '0;
    s_rd_late = '0;
    clear_faults();
    for (int n = 0; n < 256; n++) table_model[n] = 'x;
    for (int n = 0; n < 16; n++) pattern_model[n] = 'x;
    idle_cycles(5);
    rst_n = 1'b1;
    idle_cycles(2);

    test_indirect();
    test_basic();
    test_refusal();
    test_priority();
    test_overrun();
    test_grant();
    test_live_loss();
    test_rank_budget();
    test_stray();
    test_length_boundary();
    test_faults();
    test_late_return();
    test_vertical();
    test_tag_full();
    test_refresh();
    if (NUM_CHANNELS > 1) begin
      cfg_ch_en = 4'b1010;
      test_basic();
      test_faults();
      test_vertical();
      cfg_ch_en = '1;
    end
    test_reset();
    test_random(300);
    test_basic();

    $display("RESULT cmd_inject_commands %0d", count_cmd);
    $display("RESULT cmd_inject_returns %0d", count_ret);
    $display("RESULT cmd_inject_read_errors %0d", count_err_rd);
    $display("RESULT cmd_inject_overruns %0d", count_overrun);
    $display("vertical commands %0d, vertical returns %0d, returns to the VREF requester %0d",
             count_vertical_cmd, count_vertical_ret, count_vref_ret);
    expect_true(count_vertical_cmd != 0 && count_vertical_ret != 0 && count_vref_ret != 0,
                "no vertical command or return");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #2000000;
    $error("time-out");
    $display("TEST FAILED (time-out)");
    $finish;
  end

endmodule
