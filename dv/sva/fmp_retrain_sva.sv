`include "fmp_defs.vh"

module fmp_retrain_sva (
  input logic clk,
  input logic rst_n,
  input logic cfg_ca_track_en,
  input logic fw_start,
  input logic [`FMP_TRAIN_PROG_W-1:0] fw_program,
  input logic [`FMP_MAX_LANES-1:0] fw_lanes,
  input logic train_busy,
  input logic train_start_held,
  input logic start_pulse,
  input logic [`FMP_TRAIN_PROG_W-1:0] start_program,
  input logic [`FMP_MAX_LANES-1:0] start_lanes,
  input logic start_relative,
  input logic retrain_active,
  input logic fw_held,
  input logic busy,
  input logic err_retrain,
  input logic err_retrain_late,
  input logic err_config
);

  wire running = train_busy | train_start_held;

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // a start while a program runs is only a firmware START passed on, which the sequencer ignores
  a_one_program: assert property (@(posedge clk) disable iff (!rst_n)
    start_pulse && running |-> fw_start && !retrain_active && !start_relative);

  // a retrain presents program 5 with the relative sweep, and holds it until its program ends
  a_retrain_program: assert property (@(posedge clk) disable iff (!rst_n)
    start_relative |-> retrain_active && start_program == `FMP_TRAIN_CA);
  a_retrain_stable: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && retrain_active && $past(retrain_active) |->
      $stable(start_program) && $stable(start_lanes) && !start_pulse);

  // a firmware START during a retrain is held and not presented until it ends
  a_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && fw_start && retrain_active && !start_pulse |=> fw_held);
  a_held_kept: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && fw_held && retrain_active |=> fw_held);
  a_held_issued: assert property (@(posedge clk) disable iff (!rst_n)
    fw_held && !retrain_active && !running |-> start_pulse && !start_relative);

  // with tracking off and no retrain in the block since reset, the start passes through
  logic tracked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tracked_q <= 1'b0;
    else if (cfg_ca_track_en || retrain_active) tracked_q <= 1'b1;
  end

  a_pass: assert property (@(posedge clk) disable iff (!rst_n)
    !cfg_ca_track_en && !tracked_q |->
      start_pulse == fw_start && start_program == fw_program && start_lanes == fw_lanes &&
      !start_relative);

  a_busy: assert property (@(posedge clk) disable iff (!rst_n) busy == retrain_active);

  // error outputs are single-cycle pulses
  a_err_retrain: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && err_retrain |=> !err_retrain);
  a_err_config: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && err_config |=> !err_config);
  a_err_late: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && live_q && err_retrain_late |=> !err_retrain_late);

endmodule

bind fmp_retrain fmp_retrain_sva u_retrain_sva (.*);
