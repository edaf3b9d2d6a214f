`include "fmp_defs.vh"

module fmp_rdc_tracker_sva #(
  parameter NUM_LANES = 16
) (
  input wire clk,
  input wire rst_n,
  input wire cfg_rdc_en,
  input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_min,
  input wire [`FMP_INTERVAL_EXP_W-1:0] cfg_rdc_int_max,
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
  input wire [NUM_LANES*`FMP_CODES_PER_GROUP-1:0] hold,
  input wire [`FMP_FSP_W-1:0] cur_fsp,
  input wire fsp_change,
  input wire add,
  input wire decide,
  input wire clear_all,
  input wire few_free,
  input wire [`FMP_INTERVAL_EXP_W-1:0] interval,
  input wire [7:0] quiet
);

  localparam CODES = `FMP_CODES_PER_GROUP;
  localparam NUM_BITS = NUM_LANES * CODES;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  logic live_q;
  always @(posedge clk) live_q <= rst_n;

  // step encoding
  logic [CODES-1:0] step_legal;
  logic [CODES-1:0] step_nonzero;

  always_comb begin
    for (int k = 0; k < CODES; k++) begin
      step_legal[k] = (delta_step[k*`FMP_DELTA_W+:`FMP_DELTA_W] == 4'b0000) ||
        (delta_step[k*`FMP_DELTA_W+:`FMP_DELTA_W] == 4'b0001) ||
        (delta_step[k*`FMP_DELTA_W+:`FMP_DELTA_W] == 4'b1111);
      step_nonzero[k] = (delta_step[k*`FMP_DELTA_W+:`FMP_DELTA_W] != 4'b0000);
    end
  end

  a_step_legal :
  assert property (delta_valid |-> &step_legal)
  else $error("delta step other than -1, 0 or +1");

  a_step_nonempty :
  assert property (delta_valid |-> |step_nonzero)
  else $error("delta with no step");

  a_delta_group :
  assert property (delta_valid |-> delta_group == `FMP_GROUP_RD)
  else $error("delta outside the RD group");

  a_delta_lane :
  assert property (delta_valid |-> 32'(delta_lane) < NUM_LANES)
  else $error("delta for an absent lane");

  // one step per hold: a stepping bit is on hold from its decision, and a
  // second step for it is illegal until that hold has ended
  logic [NUM_BITS-1:0] sent_reg;
  logic [CODES-1:0] lane_hold;
  logic [CODES-1:0] lane_sent;

  always_comb begin
    for (int k = 0; k < CODES; k++) begin
      lane_hold[k] = hold[delta_lane*CODES+k];
      lane_sent[k] = sent_reg[delta_lane*CODES+k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= '0;
    end else begin
      for (int b = 0; b < NUM_BITS; b++) begin
        if (!hold[b]) begin
          sent_reg[b] <= 1'b0;
        end else if (delta_valid && delta_ready && (32'(delta_lane) == b / CODES) &&
                     step_nonzero[b%CODES]) begin
          sent_reg[b] <= 1'b1;
        end
      end
    end
  end

  a_step_held :
  assert property (delta_valid |-> (step_nonzero & ~lane_hold) == '0)
  else $error("delta step for a bit that is not held for it");

  a_step_once :
  assert property (delta_valid |-> (step_nonzero & lane_sent) == '0)
  else $error("second step for a bit still on hold");

  a_delta_stable :
  assert property (rst_n && live_q && delta_valid && !delta_ready |=>
    delta_valid && $stable(delta_fsp) && $stable(delta_lane) && $stable(delta_group) &&
    $stable(delta_step))
  else $error("delta changed while waiting for ready");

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
    seq_req_slot == `FMP_SLOT_RDC_READ && seq_req_operand == '0)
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

  a_drain_delta :
  assert property (rst_n && live_q && delta_valid |-> ##1 drain_busy)
  else $error("delta pending with drain busy low");

  a_busy_hold :
  assert property (|hold |-> busy)
  else $error("bit on hold with busy low");

  // interval limits
  a_interval :
  assert property (cfg_rdc_int_min <= cfg_rdc_int_max |->
    interval_exp >= cfg_rdc_int_min && interval_exp <= cfg_rdc_int_max)
  else $error("interval exponent outside its limits");

  // a measurement open across a set point change adds no votes; a change is
  // the held event or a set point that differs between two edges of the tracker
  logic [`FMP_FSP_W-1:0] fsp_prev;
  logic go_prev;
  logic moved;

  always_ff @(posedge clk) begin
    fsp_prev <= cur_fsp;
    go_prev <= rst_n && meas_go;
    moved <= rst_n && meas_go && !meas_end &&
      (moved || (go_prev && (fsp_change || cur_fsp != fsp_prev)));
  end

  a_moved_not_added :
  assert property (add |-> !moved)
  else $error("votes of a measurement added after the set point changed under it");

  // a measurement with fewer than half the bits free leaves the interval
  a_few_free_interval :
  assert property (rst_n && live_q && decide && few_free && !clear_all |=> $stable(interval) && $stable(quiet))
  else $error("interval or quiet count moved by a measurement with too few free bits");

  // coverage of the main events
  c_step_up :
  cover property (delta_valid && delta_ready && delta_step[3:0] == 4'b0001);
  c_step_down :
  cover property (delta_valid && delta_ready && delta_step[3:0] == 4'b1111);
  c_delta_stall :
  cover property (delta_valid && !delta_ready);
  c_refused :
  cover property (seq_req_valid && seq_refused);
  c_end_unserved :
  cover property (meas_end && !meas_served && cfg_rdc_en);

  // control state leaves reset idle; the power-up state before the first
  // reset is random in simulation, so the check waits for a real reset
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_after_reset :
  assert property (@(posedge clk) reset_seen && $rose(rst_n) |-> !busy);

endmodule

bind fmp_rdc_tracker fmp_rdc_tracker_sva #(
  .NUM_LANES(NUM_LANES)
) u_rdc_tracker_sva (
  .clk(clk),
  .rst_n(rst_n),
  .cfg_rdc_en(cfg_rdc_en),
  .cfg_rdc_int_min(cfg_rdc_int_min),
  .cfg_rdc_int_max(cfg_rdc_int_max),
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
  .hold(hold),
  .cur_fsp(cur_fsp),
  .fsp_change(fsp_change),
  .add(add),
  .decide(decide),
  .clear_all(clear_all),
  .few_free(few_free_reg),
  .interval(interval_reg),
  .quiet(quiet_reg)
);

module fmp_rdc_sample_sva (
  input wire clk,
  input wire rst_n,
  input wire inc_valid,
  input wire [9:0] channel_sum
);

  // the sample pipeline leaves a real reset empty
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_sample_reset :
  assert property (@(posedge clk) reset_seen && $rose(rst_n) |-> !inc_valid && channel_sum == 10'd0);

endmodule

bind fmp_rdc_sample fmp_rdc_sample_sva u_rdc_sample_sva (.*);
