`include "fmp_defs.vh"

module fmp_cmd_inject_sva #(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_REQ = 4,
    parameter int TAG_DEPTH = 16,
    parameter int TAG_ADDR_W = 4,
    parameter int TAG_W = 22,
    parameter int CYCLE_W = 10,
    parameter int TOL_W = 4,
    parameter int LAT_W = 8,
    parameter int DROP_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic meas_grant,
    input logic win_lost,
    input logic player_busy,
    input logic inj_busy,
    input logic [NUM_REQ-1:0] seq_req_valid,
    input logic [NUM_REQ-1:0] seq_req_ready,
    input logic [NUM_REQ-1:0] seq_refused,
    input logic [NUM_REQ-1:0] seq_done,
    input logic [NUM_REQ-1:0] seq_ok,
    input logic [NUM_CHANNELS-1:0] m_cmd_valid,
    input logic [NUM_CHANNELS-1:0] m_cmd_vertical,
    input logic [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
    input logic [NUM_CHANNELS-1:0] s_rd_valid,
    input logic [NUM_CHANNELS-1:0] ret_valid,
    input logic ind_valid,
    input logic ind_cmd_done,
    input logic [TOL_W-1:0] cfg_read_tolerance,
    input logic [LAT_W-1:0] cfg_read_latency,
    input logic [CYCLE_W-1:0] cycle,
    input logic [TAG_W-1:0] tag_store[TAG_DEPTH],
    input logic [TAG_ADDR_W-1:0] wr_ptr,
    input logic [NUM_CHANNELS*TAG_ADDR_W-1:0] rd_ptr,
    input logic [NUM_CHANNELS*(TAG_ADDR_W+1)-1:0] count,
    input logic [NUM_CHANNELS-1:0] channel_flush,
    input logic [NUM_CHANNELS*DROP_W-1:0] drop_count,
    input logic [NUM_CHANNELS-1:0] dropping,
    input logic [1:0] prefetch_count,
    input logic prefetch_inflight,
    input logic playing,
    input logic table_wait,
    input logic tag_full,
    input logic grant_lost,
    input logic overrun,
    input logic length_passed,
    input logic err_seq_overrun,
    input logic [NUM_CHANNELS-1:0] cfg_ch_en,
    input logic [NUM_CHANNELS-1:0] channel_err,
    input logic seq_failed
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // a check that looks two edges back also waits for the edge before
  logic live_2q;
  always @(posedge clk) live_2q <= live_q;

  // sequences started and not yet done
  int outstanding;
  logic [NUM_REQ-1:0] owner;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      owner <= '0;
    end else begin
      outstanding <= outstanding + int'(|seq_req_ready) - int'(|seq_done);
      if (|seq_req_ready) begin
        owner <= seq_req_ready;
      end
    end
  end

  a_one_sequence :
  assert property (outstanding <= 1 && outstanding >= 0);
  a_start_idle :
  assert property (rst_n && live_q && (|seq_req_ready) |-> outstanding == 0 && !$past(inj_busy));
  a_done_owner :
  assert property (|seq_done |-> outstanding == 1 && seq_done == owner);
  // a reset in mid-sequence ends the attempt inside the operand too, because Verilator keeps a
  // pending s_eventually alive through disable iff and fails it at the end of the simulation
  a_done_eventually :
  assert property (rst_n && live_q && (|seq_req_ready) |=> s_eventually (|seq_done || !rst_n));
  a_ok_with_done :
  assert property ((seq_ok & ~seq_done) == '0);
  a_ready_onehot :
  assert property ($onehot0(seq_req_ready) && $onehot0(seq_refused));
  a_answer_requested :
  assert property (((seq_req_ready | seq_refused) & ~seq_req_valid) == '0);
  a_ready_or_refused :
  assert property (!(|seq_req_ready && |seq_refused));
  a_refused_silent :
  assert property (|seq_refused |-> !inj_busy && m_cmd_valid == '0);
  a_refused_no_start :
  assert property (rst_n && live_q && (|seq_refused) |=> !inj_busy);

  // grant rules
  logic request_waiting;
  logic error_seen;
  assign request_waiting = |seq_req_valid && !inj_busy && seq_req_ready == '0 && seq_refused == '0;
  assign error_seen = inj_busy && (channel_err & cfg_ch_en) != '0;

  a_start_granted :
  assert property (rst_n && live_q && live_2q && (|seq_req_ready) |->
                   $past(meas_grant) && $past(meas_grant, 2));
  a_refuse_no_grant :
  assert property (rst_n && live_q && request_waiting && !meas_grant && !$past(meas_grant) |=> |seq_refused);

  // overrun flag only past the declared length
  a_overrun_length :
  assert property (rst_n && live_q && err_seq_overrun |-> $past(length_passed));
  a_overrun_not_loss :
  assert property (rst_n && live_q && grant_lost && !overrun |=> !err_seq_overrun);

  // an error on an enabled channel fails the running sequence
  a_error_fails :
  assert property (rst_n && live_q && error_seen |=> seq_failed || (seq_done != '0 && seq_ok == '0));

  // command port
  a_cmd_in_sequence :
  assert property (|m_cmd_valid |-> inj_busy && meas_grant && outstanding == 1);
  a_cmd_after_grant :
  assert property (rst_n && live_q && (|m_cmd_valid) |-> $past(meas_grant));
  a_cmd_not_lost :
  assert property (win_lost |-> m_cmd_valid == '0);
  a_wrdata_with_cmd :
  assert property ((m_cmd_wrdata_valid & ~m_cmd_valid) == '0);
  a_vertical_with_cmd :
  assert property ((m_cmd_vertical & ~m_cmd_valid) == '0);
  a_busy_with_sequence :
  assert property (inj_busy == (|seq_req_ready || (outstanding == 1 && !(|seq_done))));

  // a sequence still playing in the first cycle of a lost window never ends cleanly
  logic cut_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_q <= 1'b0;
    end else if (|seq_done) begin
      cut_q <= 1'b0;
    end else if (win_lost && player_busy) begin
      cut_q <= 1'b1;
    end
  end

  a_cut_fails :
  assert property (|seq_done && cut_q |-> seq_ok == '0);
  c_cut_in_sequence :
  cover property (win_lost && player_busy);

  // prefetch buffer: a read in flight always finds room
  a_prefetch_room :
  assert property (prefetch_inflight && playing |-> prefetch_count != 2'd2);
  a_prefetch_bound :
  assert property (prefetch_count <= 2'd2);

  // corner cases reached
  c_table_read_waits :
  cover property (table_wait);
  c_tag_full :
  cover property (tag_full && playing);
  c_grant_lost :
  cover property (grant_lost);
  c_overrun :
  cover property (overrun);
  c_back_to_back :
  cover property (|m_cmd_valid [* 3]);
  c_vertical :
  cover property (|m_cmd_vertical);

  // indirect access
  a_ind_done_requested :
  assert property (ind_cmd_done |-> ind_valid);
  a_ind_done_pulse :
  assert property (rst_n && live_q && ind_cmd_done |=> !ind_cmd_done);

  // tag queues
  logic [DROP_W-1:0] drop_length;
  assign drop_length = DROP_W'(cfg_read_latency) + DROP_W'(cfg_read_tolerance);

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
      logic [TAG_ADDR_W:0] depth;
      logic [TAG_ADDR_W-1:0] head;
      logic [TAG_W-1:0] head_tag;
      logic signed [CYCLE_W-1:0] offset;
      logic in_window;
      logic missing;
      logic [DROP_W-1:0] remaining;
      logic [DROP_W-1:0] remaining_before;
      logic [DROP_W-1:0] length_before;
      logic stray;

      assign depth = count[ch*(TAG_ADDR_W+1)+:TAG_ADDR_W+1];
      assign head = rd_ptr[ch*TAG_ADDR_W+:TAG_ADDR_W];
      assign head_tag = tag_store[head];
      assign offset = cycle - head_tag[CYCLE_W-1:0];
      assign in_window = (depth != 0) && (offset <= $signed(
          {1'b0, cfg_read_tolerance}
      )) && (offset >= -$signed(
          {1'b0, cfg_read_tolerance}
      ));

      assign missing = (depth != 0) && (offset > $signed({1'b0, cfg_read_tolerance}));
      assign remaining = drop_count[ch*DROP_W+:DROP_W];
      assign stray = s_rd_valid[ch] && !in_window;

      // drop window after a failure; the copies a cycle back are kept by hand because $past of
      // these slices reads zero in Verilator
      always @(posedge clk) begin
        remaining_before <= remaining;
        length_before <= drop_length;
      end

      a_drop_flag :
      assert property (dropping[ch] == (remaining != 0));
      a_drop_length :
      assert property (rst_n && live_q && channel_flush[ch] |=> remaining == length_before);
      a_drop_countdown :
      assert property (rst_n && live_q && dropping[ch] && !channel_flush[ch] |=>
                       remaining == remaining_before - 1'b1);
      a_stray_flagged :
      assert property (stray && !dropping[ch] |-> channel_err[ch]);
      a_stray_dropped :
      assert property (stray && dropping[ch] && !missing |-> !channel_err[ch]);
      c_stray_dropped :
      cover property (stray && dropping[ch] && !missing);

      a_count_bound :
      assert property (depth <= TAG_DEPTH);
      a_pointers :
      assert property (TAG_ADDR_W'(head + depth) == wr_ptr);
      a_ret_in_window :
      assert property (rst_n && live_q && ret_valid[ch] |-> $past(s_rd_valid[ch] && in_window));
      a_ret_busy :
      assert property (rst_n && live_q && ret_valid[ch] |-> $past(inj_busy));
      a_flush_empties :
      assert property (rst_n && live_q && channel_flush[ch] |=> depth == 0);
      c_flush_with_tags :
      cover property (channel_flush[ch] && depth != 0);
      a_tags_in_sequence :
      assert property (depth != 0 |-> inj_busy);
    end
  endgenerate

endmodule

bind fmp_cmd_inject fmp_cmd_inject_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_REQ(`FMP_NUM_REQ)
) u_fmp_cmd_inject_sva (
    .clk(clk),
    .rst_n(rst_n),
    .meas_grant(meas_grant),
    .win_lost(win_lost),
    .player_busy(player_busy),
    .inj_busy(inj_busy),
    .seq_req_valid(seq_req_valid),
    .seq_req_ready(seq_req_ready),
    .seq_refused(seq_refused),
    .seq_done(seq_done),
    .seq_ok(seq_ok),
    .m_cmd_valid(m_cmd_valid),
    .m_cmd_vertical(m_cmd_vertical),
    .m_cmd_wrdata_valid(m_cmd_wrdata_valid),
    .s_rd_valid(s_rd_valid),
    .ret_valid(ret_valid),
    .ind_valid(ind_valid),
    .ind_cmd_done(ind_cmd_done),
    .cfg_read_tolerance(cfg_read_tolerance),
    .cycle(u_read_tags.cycle_reg),
    .tag_store(u_read_tags.tag_store_reg),
    .wr_ptr(u_read_tags.wr_ptr_reg),
    .rd_ptr(u_read_tags.rd_ptr_reg),
    .count(u_read_tags.count_reg),
    .channel_flush(u_read_tags.channel_flush),
    .drop_count(u_read_tags.drop_count_reg),
    .dropping(u_read_tags.dropping_reg),
    .cfg_read_latency(cfg_read_latency),
    .prefetch_count(u_seq_player.buffer_count_reg),
    .prefetch_inflight(u_seq_player.fetch_inflight_reg),
    .playing(u_seq_player.playing_reg),
    .table_wait(ind_table & fetch_valid),
    .tag_full(tag_full),
    .grant_lost(grant_lost),
    .overrun(seq_overrun),
    .length_passed(seq_active_reg && seq_remaining_reg == '0),
    .err_seq_overrun(err_seq_overrun),
    .cfg_ch_en(cfg_ch_en),
    .channel_err(u_read_tags.channel_err),
    .seq_failed(seq_fail_reg)
);
