`include "fmp_defs.vh"

module fmp_vref_hold_sva #(
  parameter NUM_LANES = 16
) (
  input wire clk,
  input wire rst_n,
  input wire vref_clk_en,
  input wire step_valid,
  input wire [`FMP_LANE_W-1:0] step_lane,
  input wire [NUM_LANES-1:0] lane_served,
  input wire [NUM_LANES-1:0] lane_hold,
  input wire [NUM_LANES-1:0] lane_clear,
  input wire fsp_change,
  input wire [NUM_LANES-1:0] clear_event,
  input wire fsp_moved,
  input wire [NUM_LANES-1:0] hold_end_served,
  input wire [NUM_LANES-1:0] hold_end_clamp,
  input wire [NUM_LANES-1:0] hold_end_drop,
  input wire [NUM_LANES-1:0] hold_end_write,
  input wire [NUM_LANES-1:0] hold_end_fsp,
  input wire [NUM_LANES-1:0] hold_end_enable
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // after a one-cycle reset the edge that clears the block and the next one still sample values from
  // before the clear, so checks that look back or span cycles start only past both
  reg live_q;
  always @(posedge clk) live_q <= rst_n;

  wire [NUM_LANES-1:0] hold_end = hold_end_served | hold_end_clamp | hold_end_drop |
    hold_end_write | hold_end_fsp | hold_end_enable;
  wire [NUM_LANES-1:0] step_select = step_valid ? (NUM_LANES'(1) << step_lane) : '0;

  // one step per applied update
  a_step_not_held :
  assert property (step_valid |-> 32'(step_lane) < NUM_LANES && !lane_hold[step_lane])
  else $error("VREF step accepted for a lane on hold");

  a_step_holds :
  assert property (rst_n && live_q && step_valid |=> lane_hold[$past(step_lane)])
  else $error("accepted VREF step left its lane without a hold");

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_hold_kept :
    assert property (rst_n && live_q && lane_hold[lane] && !hold_end[lane] |=> lane_hold[lane])
    else $error("hold of lane %0d ended without an exit", lane);

    a_hold_ends :
    assert property (rst_n && live_q && hold_end[lane] && !step_select[lane] |=> !lane_hold[lane])
    else $error("hold of lane %0d kept after an exit", lane);

    a_hold_rises :
    assert property (rst_n && live_q && !lane_hold[lane] && !step_select[lane] |=> !lane_hold[lane])
    else $error("hold of lane %0d set without a step", lane);

    a_clear_kept :
    assert property (rst_n && live_q && lane_clear[lane] && !vref_clk_en |=> lane_clear[lane])
    else $error("clear of lane %0d lost before the tracker ran", lane);

    a_clear_taken :
    assert property (rst_n && live_q && lane_clear[lane] && vref_clk_en && !clear_event[lane] |=>
                     !lane_clear[lane])
    else $error("clear of lane %0d kept after the tracker ran", lane);
  end

  a_fsp_kept :
  assert property (rst_n && live_q && fsp_change && !vref_clk_en |=> fsp_change)
  else $error("set point change lost before the tracker ran");

  a_fsp_taken :
  assert property (rst_n && live_q && fsp_change && vref_clk_en && !fsp_moved |=> !fsp_change)
  else $error("set point change kept after the tracker ran");

  // every exit, and the served report of an earlier stream that must not end a hold
  c_end_served :
  cover property (|hold_end_served);
  c_end_clamp :
  cover property (|hold_end_clamp);
  c_end_drop :
  cover property (|hold_end_drop);
  c_end_write :
  cover property (|hold_end_write);
  c_end_fsp :
  cover property (|hold_end_fsp);
  c_end_enable :
  cover property (|hold_end_enable);
  c_served_kept :
  cover property (|(lane_served & lane_hold & ~hold_end));
  c_clear_waits :
  cover property (|lane_clear && !vref_clk_en);

endmodule

bind fmp_vref_hold fmp_vref_hold_sva #(
  .NUM_LANES(NUM_LANES)
) u_vref_hold_sva (
  .clk(clk),
  .rst_n(rst_n),
  .vref_clk_en(vref_clk_en),
  .step_valid(step_valid),
  .step_lane(step_lane),
  .lane_served(lane_served),
  .lane_hold(lane_hold),
  .lane_clear(lane_clear),
  .fsp_change(fsp_change),
  .clear_event(clear_event),
  .fsp_moved(fsp_moved),
  .hold_end_served(hold_end_served),
  .hold_end_clamp(hold_end_clamp),
  .hold_end_drop(hold_end_drop),
  .hold_end_write(hold_end_write),
  .hold_end_fsp(hold_end_fsp),
  .hold_end_enable(hold_end_enable)
);
