`include "fmp_defs.vh"

module fmp_vref_tracker_sva #(
  parameter NUM_LANES = 16
) (
  input wire clk,
  input wire rst_n,
  input wire cfg_vref_en,
  input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_min,
  input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_vref_int_max,
  input wire meas_go,
  input wire meas_end,
  input wire meas_served,
  input wire [`FMP_INTERVAL_EXP_W-1:0] interval_exp,
  input wire busy,
  input wire drain_busy,
  input wire seq_req_valid,
  input wire [`FMP_SLOT_W-1:0] seq_req_slot,
  input wire seq_req_rank,
  input wire [`FMP_OPERAND_W-1:0] seq_req_operand,
  input wire seq_req_ready,
  input wire seq_refused,
  input wire delta_valid,
  input wire delta_ready,
  input wire [`FMP_FSP_W-1:0] delta_fsp,
  input wire [`FMP_LANE_W-1:0] delta_lane,
  input wire [`FMP_GROUP_SEL_W-1:0] delta_group,
  input wire [`FMP_DELTA_VEC_W-1:0] delta_step,
  input wire [NUM_LANES-1:0] lane_hold,
  input wire [NUM_LANES-1:0] lane_clear,
  input wire fsp_change,
  input wire meas_discard,
  input wire add,
  input wire decide,
  input wire clear_all,
  input wire few_free,
  input wire [`FMP_INTERVAL_EXP_W-1:0] interval,
  input wire [7:0] quiet
);

  localparam STEP_LSB = `FMP_VREF_CODE * `FMP_DELTA_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // step encoding: code 5 alone, by one
  wire [`FMP_DELTA_W-1:0] vref_step = delta_step[STEP_LSB+:`FMP_DELTA_W];
  wire [`FMP_DELTA_VEC_W-1:0] other_steps =
    delta_step & ~({{(`FMP_DELTA_VEC_W - `FMP_DELTA_W) {1'b0}}, 4'hf} << STEP_LSB);

  a_step_legal :
  assert property (delta_valid |-> (vref_step == 4'b0001 || vref_step == 4'b1111) && other_steps == '0)
  else $error("VREF delta other than +1 or -1 on code 5 alone");

  a_delta_group :
  assert property (delta_valid |-> delta_group == `FMP_GROUP_BYTE)
  else $error("VREF delta outside the BYTE group");

  a_delta_lane :
  assert property (delta_valid |-> 32'(delta_lane) < NUM_LANES)
  else $error("delta for an absent lane");

  a_delta_stable :
  assert property (rst_n && live_q && delta_valid && !delta_ready |=>
    delta_valid && $stable(delta_fsp) && $stable(delta_lane) && $stable(delta_group) &&
    $stable(delta_step))
  else $error("delta changed while waiting for ready");

  // a lane on hold is never offered a step, and a lane steps once per decide
  logic [NUM_LANES-1:0] sent_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || decide) begin
      sent_reg <= '0;
    end else if (delta_valid && delta_ready) begin
      sent_reg[delta_lane] <= 1'b1;
    end
  end

  a_step_free :
  assert property (delta_valid |-> !lane_hold[delta_lane])
  else $error("VREF delta offered for a lane on hold");

  a_step_once :
  assert property (delta_valid |-> !sent_reg[delta_lane])
  else $error("second VREF delta for a lane from one decision");

  // one end per measurement window
  logic ended_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !meas_go) begin
      ended_reg <= 1'b0;
    end else if (meas_end) begin
      ended_reg <= 1'b1;
    end
  end

  a_end_under_go :
  assert property (meas_end |-> meas_go && !ended_reg)
  else $error("meas_end outside a window or twice in one");

  a_go_until_end :
  assert property (rst_n && live_q && $fell(meas_go) |-> ended_reg)
  else $error("meas_go fell before meas_end");

  a_served_with_end :
  assert property (meas_served |-> meas_end)
  else $error("meas_served without meas_end");

  // sequence requests
  a_req_under_go :
  assert property (seq_req_valid |-> meas_go && !ended_reg)
  else $error("sequence request outside a measurement");

  a_req_slot :
  assert property (seq_req_valid |->
    seq_req_slot == `FMP_SLOT_VREF_TRACK && seq_req_operand == '0)
  else $error("sequence request for a wrong slot or operand");

  a_req_stable :
  assert property (rst_n && live_q && seq_req_valid && !seq_req_ready && !seq_refused |=>
    seq_req_valid && $stable(seq_req_rank))
  else $error("sequence request dropped or changed before an answer");

  // clock request
  a_busy_delta :
  assert property (delta_valid |-> busy)
  else $error("delta pending with busy low");

  a_drain_in_busy :
  assert property (drain_busy |-> busy)
  else $error("drain busy without busy");

  // interval limits
  a_interval :
  assert property (cfg_vref_int_min <= cfg_vref_int_max |->
    interval_exp >= cfg_vref_int_min && interval_exp <= cfg_vref_int_max)
  else $error("interval exponent outside its limits");

  // a measurement open across a set point change or a discard adds no votes;
  // one taken at the first edge of a window comes before any vote
  logic go_prev;
  logic moved;

  always_ff @(posedge clk) begin
    go_prev <= rst_n && meas_go;
    moved <= rst_n && meas_go && !meas_end && (moved || (go_prev && (fsp_change || meas_discard)));
  end

  a_moved_not_added :
  assert property (add |-> !moved)
  else $error("votes added of a measurement that a set point change or discard hit");

  // a measurement with fewer than half the lanes free leaves the interval
  a_few_free_interval :
  assert property (rst_n && live_q && decide && few_free && !clear_all |=> $stable(interval) && $stable(quiet))
  else $error("interval or quiet count moved by a measurement with too few free lanes");

  // coverage of the main events
  c_step_up :
  cover property (delta_valid && delta_ready && vref_step == 4'b0001);
  c_step_down :
  cover property (delta_valid && delta_ready && vref_step == 4'b1111);
  c_delta_stall :
  cover property (delta_valid && !delta_ready);
  c_refused :
  cover property (seq_req_valid && seq_refused);
  c_end_unserved :
  cover property (meas_end && !meas_served && cfg_vref_en);
  c_few_free :
  cover property (decide && few_free);
  c_clear_at_decide :
  cover property (decide && (|lane_clear || fsp_change));

  // control state leaves reset idle; the power-up state before the first
  // reset is random in simulation, so the check waits for a real reset
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_after_reset :
  assert property (@(posedge clk) reset_seen && $rose(rst_n) |-> !busy && !delta_valid);

endmodule

bind fmp_vref_tracker fmp_vref_tracker_sva #(
  .NUM_LANES(NUM_LANES)
) u_vref_tracker_sva (
  .clk(clk),
  .rst_n(rst_n),
  .cfg_vref_en(cfg_vref_en),
  .cfg_vref_int_min(cfg_vref_int_min),
  .cfg_vref_int_max(cfg_vref_int_max),
  .meas_go(meas_go),
  .meas_end(meas_end),
  .meas_served(meas_served),
  .interval_exp(interval_exp),
  .busy(busy),
  .drain_busy(drain_busy),
  .seq_req_valid(seq_req_valid),
  .seq_req_slot(seq_req_slot),
  .seq_req_rank(seq_req_rank),
  .seq_req_operand(seq_req_operand),
  .seq_req_ready(seq_req_ready),
  .seq_refused(seq_refused),
  .delta_valid(delta_valid),
  .delta_ready(delta_ready),
  .delta_fsp(delta_fsp),
  .delta_lane(delta_lane),
  .delta_group(delta_group),
  .delta_step(delta_step),
  .lane_hold(lane_hold),
  .lane_clear(lane_clear),
  .fsp_change(fsp_change),
  .meas_discard(meas_discard),
  .add(add),
  .decide(decide),
  .clear_all(clear_all),
  .few_free(few_free_reg),
  .interval(interval_reg),
  .quiet(quiet_reg)
);
