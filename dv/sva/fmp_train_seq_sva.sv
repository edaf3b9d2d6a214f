`include "fmp_defs.vh"

module fmp_train_seq_sva #(
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
    input wire clk,
    input wire rst_n,
    input wire init_window,
    input wire train_req,
    input wire train_go,
    input wire train_end,
    input wire train_busy,
    input wire train_clean,
    input wire prog_ca,
    input wire seq_req_valid,
    input wire [`FMP_SLOT_W-1:0] seq_req_slot,
    input wire seq_req_rank,
    input wire [`FMP_OPERAND_W-1:0] seq_req_operand,
    input wire seq_req_ready,
    input wire seq_refused,
    input wire train_rd_valid,
    input wire [`FMP_LANE_W-1:0] train_rd_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_rd_group,
    input wire train_rd_done,
    input wire train_beat_valid,
    input wire [`FMP_LANE_W-1:0] train_beat_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_beat_group,
    input wire train_wr_valid,
    input wire train_wr_ready,
    input wire [`FMP_FSP_W-1:0] train_wr_fsp,
    input wire [`FMP_LANE_W-1:0] train_wr_lane,
    input wire [`FMP_GROUP_SEL_W-1:0] train_wr_group,
    input wire [`FMP_GROUP_W-1:0] train_wr_data,
    input wire train_wr_dirty,
    input wire lost,
    input wire aborted,
    input wire err_train,
    input wire running,
    input wire [3:0] op,
    input wire cost_done,
    input wire refuse_now,
    input wire [`FMP_COST_W-1:0] cost,
    input wire result_valid,
    input wire [1:0] result_word,
    input wire [`FMP_GROUP_W-1:0] result_data
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // window use
  a_beat_with_go :
  assert property (train_beat_valid |-> train_go)
  else $error("training beat without train_go");

  a_request_with_go :
  assert property (rst_n && live_q && $rose(seq_req_valid) |-> train_go)
  else $error("sequence request raised without train_go");

  a_end_pulse :
  assert property (rst_n && live_q && train_end |=> !train_end)
  else $error("train_end longer than one cycle");

  a_end_after_request :
  assert property (rst_n && live_q && train_end |-> $past(train_req) && !train_req)
  else $error("train_end without a pending request, or the request still high");

  a_busy_with_request :
  assert property (train_req |-> train_busy)
  else $error("train_req while not busy");

  a_request_until_end :
  assert property (rst_n && live_q && $fell(train_req) |-> train_end)
  else $error("train_req withdrawn without train_end");

  a_beat_with_request :
  assert property (train_beat_valid |-> train_req)
  else $error("training beat outside the program's window");

  a_sequence_with_request :
  assert property (seq_req_valid |-> train_req)
  else $error("sequence request outside the program's window");

  // The code stream sends a beat in the cycle after it takes it, and a window lost in either cycle
  // drops it, which train_go shows a cycle later. A program that had a beat dropped ends lost, as
  // an abort, and writes the saved words back dirty.
  logic beat_1q;
  logic beat_2q;
  logic cut_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_1q <= 1'b0;
      beat_2q <= 1'b0;
      cut_q <= 1'b0;
    end else begin
      beat_1q <= train_beat_valid;
      beat_2q <= beat_1q;
      if (train_end) cut_q <= 1'b0;
      else if ((beat_1q || beat_2q) && !train_go && !init_window) cut_q <= 1'b1;
    end
  end

  a_cut_beat_lost :
  assert property (train_end && cut_q |-> lost && aborted)
  else $error("program ended clean after a beat was dropped by a lost window");

  a_lost_writes_dirty :
  assert property (train_wr_valid && lost |-> train_wr_dirty)
  else $error("code write of a lost program not dirty");

  c_last_beat_cut :
  cover property (train_beat_valid ##1 train_go ##1 !train_go);

  // saved words before the window, code writes after it
  a_read_before_window :
  assert property (train_rd_valid |-> !train_req)
  else $error("saved-word read while the window is requested");

  a_write_after_window :
  assert property (train_wr_valid |-> !train_req && train_busy)
  else $error("code write while the window is requested or after the program");

  // handshakes hold until answered
  a_request_held :
  assert property (rst_n && live_q && seq_req_valid && !seq_req_ready && !seq_refused |=>
      seq_req_valid && $stable(seq_req_slot) && $stable(seq_req_rank) && $stable(seq_req_operand))
  else $error("sequence request dropped or changed before its answer");

  a_read_held :
  assert property (rst_n && live_q && train_rd_valid && !train_rd_done |=>
      train_rd_valid && $stable(train_rd_lane) && $stable(train_rd_group))
  else $error("saved-word read dropped or changed before done");

  a_write_held :
  assert property (rst_n && live_q && train_wr_valid && !train_wr_ready |=>
      train_wr_valid && $stable(train_wr_fsp) && $stable(train_wr_lane) &&
      $stable(train_wr_group) && $stable(train_wr_data) && $stable(train_wr_dirty))
  else $error("code write dropped or changed before ready");

  a_error_pulse :
  assert property (rst_n && live_q && err_train |=> !err_train)
  else $error("err_train longer than one cycle");

  // an unknown DRAM VREF is reported by program 3 only, on a failed lane
  a_vref_unknown_failed :
  assert property (result_valid && result_word == 2'd2 && result_data[`FMP_RESULT_VREF_UNKNOWN] |->
      result_data[`FMP_RESULT_FAIL] &&
      result_data[`FMP_RESULT_PROG_LSB+:`FMP_TRAIN_PROG_W] == `FMP_TRAIN_WRITE_2D)
  else $error("results word with the DRAM VREF unknown on a passing lane or another program");

  // the CA program works on group 3 of the channels' rank 0 byte 0 lanes only, and no other
  // program touches group 3
  function automatic bit ca_word(input [`FMP_LANE_W-1:0] lane, input [`FMP_GROUP_SEL_W-1:0] group);
    ca_word = (group == `FMP_GROUP_CA) && (lane % (2 * NUM_RANKS) == 0);
  endfunction

  a_ca_read :
  assert property (train_rd_valid |-> ca_word(train_rd_lane, train_rd_group) == prog_ca)
  else $error("saved-word read of lane %0d group %0d by the wrong program", train_rd_lane, train_rd_group);

  a_ca_beat :
  assert property (train_beat_valid |-> ca_word(train_beat_lane, train_beat_group) == prog_ca)
  else $error("beat to lane %0d group %0d by the wrong program", train_beat_lane, train_beat_group);

  a_ca_write :
  assert property (train_wr_valid |-> ca_word(train_wr_lane, train_wr_group) == prog_ca)
  else $error("code write to lane %0d group %0d by the wrong program", train_wr_lane, train_wr_group);

  a_ca_slots :
  assert property (seq_req_valid && prog_ca |->
      seq_req_slot >= `FMP_SLOT_CA_ENTER && seq_req_slot <= `FMP_SLOT_CA_EXIT)
  else $error("slot %0d requested by the CA program", seq_req_slot);

  // a rank left in command-bus training is reported on a failed channel of the CA program
  a_ca_unknown_failed :
  assert property (result_valid && result_word == 2'd2 && result_data[`FMP_RESULT_CA_UNKNOWN] |->
      result_data[`FMP_RESULT_FAIL] &&
      result_data[`FMP_RESULT_PROG_LSB+:`FMP_TRAIN_PROG_W] == `FMP_TRAIN_CA)
  else $error("results word with CA_MODE_UNKNOWN on a passing channel or another program");

  // the outcome moves only as a program ends
  a_clean_at_end :
  assert property (rst_n && live_q && $changed(train_clean) |-> $fell(train_busy))
  else $error("train_clean changed while the sequencer was not ending a program");

  a_clean_no_error :
  assert property (rst_n && live_q && $fell(train_busy) && train_clean |-> !err_train)
  else $error("train_clean with a training error");

  // the program started in a window ends within the cost it was checked against
  logic counting;
  logic [`FMP_COST_W-1:0] used;
  logic [`FMP_COST_W-1:0] allowed;
  wire decide = running && (op == `FMP_UOP_FIT) && cost_done && train_req && train_go &&
      !refuse_now && !init_window;

  always @(posedge clk) begin
    if (!rst_n) begin
      counting <= 1'b0;
    end else if (decide) begin
      counting <= 1'b1;
      used <= '0;
      allowed <= cost;
    end else if (counting) begin
      used <= used + 1'b1;
      if (train_end) counting <= 1'b0;
    end
  end

  a_within_cost :
  assert property (counting && train_end |-> used < allowed)
  else $error("program used %0d cycles of a cost of %0d", used + 1, allowed);

endmodule

bind fmp_train_seq fmp_train_seq_sva #(.NUM_RANKS(NUM_RANKS)) u_train_seq_sva (.*);

module fmp_train_wait_sva (
    input wire clk,
    input wire rst_n,
    input wire [`FMP_OWNER_W-1:0] owner,
    input wire start_now,
    input wire waiting_reg,
    input wire flagged_reg,
    input wire [19:0] count_reg,
    input wire err_train_wait
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  a_flag_pulse :
  assert property (rst_n && live_q && err_train_wait |=> !err_train_wait)
  else $error("TRAIN_WAIT set for more than one cycle");

  a_flag_once :
  assert property (rst_n && live_q && err_train_wait |-> $past(waiting_reg) && !$past(flagged_reg))
  else $error("TRAIN_WAIT set twice for one start or without a waiting start");

  a_count_held_in_freq :
  assert property (rst_n && live_q && owner == `FMP_OWNER_FREQ && !start_now |=> count_reg == 20'd0)
  else $error("start wait counted while a frequency change owns the interface");

endmodule

bind fmp_train_wait fmp_train_wait_sva u_train_wait_sva (.*);
