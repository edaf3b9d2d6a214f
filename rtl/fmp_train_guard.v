`include "fmp_defs.vh"

module fmp_train_guard #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CHANNELS-1:0] cfg_ch_en,
    input wire [`FMP_TRAIN_PROG_W-1:0] cfg_train_program,
    input wire [`FMP_MAX_LANES-1:0] cfg_train_lanes,
    input wire [`FMP_FSP_W-1:0] cur_fsp,

    input wire train_start,
    input wire seq_train_start,
    input wire train_start_held,
    input wire train_busy,

    output wire [`FMP_FSP_W-1:0] guard_fsp,
    output wire [`FMP_MAX_LANES-1:0] guard_lanes,
    output wire [`FMP_GUARD_W-1:0] guard_groups
);

  localparam LANES_PER_CH = NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam [`FMP_TRAIN_PROG_W-1:0] PROGRAM_WRITE_LEVEL = 3'd0;
  localparam [`FMP_TRAIN_PROG_W-1:0] PROGRAM_READ_GATE = 3'd1;
  localparam [`FMP_TRAIN_PROG_W-1:0] PROGRAM_READ_EYE = 3'd2;
  localparam [`FMP_TRAIN_PROG_W-1:0] PROGRAM_WRITE_EYE = 3'd3;
  localparam [`FMP_TRAIN_PROG_W-1:0] PROGRAM_DESKEW = 3'd4;
  localparam [`FMP_TRAIN_PROG_W-1:0] PROGRAM_CA = `FMP_TRAIN_CA;

  // taking lanes
  reg [`FMP_MAX_LANES-1:0] taking;
  reg [`FMP_MAX_LANES-1:0] ca_lanes;
  integer lane;
  integer channel;

  always @(*) begin
    taking = {`FMP_MAX_LANES{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      taking[lane] = cfg_train_lanes[lane] && cfg_ch_en[lane/LANES_PER_CH];
    end
  end

  // a CA program takes a whole channel, named by its first lane
  always @(*) begin
    ca_lanes = {`FMP_MAX_LANES{1'b0}};
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      ca_lanes[channel*LANES_PER_CH] = |taking[channel*LANES_PER_CH+:LANES_PER_CH];
    end
  end

  // groups the restore and the result writes replace
  localparam [`FMP_GUARD_W-1:0] ONE_GROUP = 1;
  localparam [`FMP_GUARD_W-1:0] RD = ONE_GROUP << `FMP_GROUP_RD;
  localparam [`FMP_GUARD_W-1:0] WR = ONE_GROUP << `FMP_GROUP_WR;
  localparam [`FMP_GUARD_W-1:0] BYTE = ONE_GROUP << `FMP_GROUP_BYTE;
  localparam [`FMP_GUARD_W-1:0] CA = ONE_GROUP << `FMP_GROUP_CA;

  reg [`FMP_GUARD_W-1:0] replaced;

  always @(*) begin
    case (cfg_train_program)
      PROGRAM_WRITE_LEVEL, PROGRAM_READ_GATE: replaced = BYTE;
      PROGRAM_READ_EYE: replaced = RD | BYTE;
      PROGRAM_WRITE_EYE: replaced = WR;
      PROGRAM_DESKEW: replaced = RD;
      PROGRAM_CA: replaced = CA;
      default: replaced = {`FMP_GUARD_W{1'b0}};
    endcase
  end

  wire [`FMP_MAX_LANES-1:0] guarded_lanes = (cfg_train_program == PROGRAM_CA) ? ca_lanes : taking;

  // STATUS.TRAIN_BUSY
  wire running = train_busy || train_start_held;
  wire taken = train_start && !running;

  // a START held through a residency reaches the sequencer later, which then takes the registers
  // again, so their words are added
  wire joined = seq_train_start && train_start_held && !train_busy;

  reg [`FMP_FSP_W-1:0] fsp_reg;
  reg [`FMP_MAX_LANES-1:0] lanes_reg;
  reg [`FMP_GUARD_W-1:0] groups_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fsp_reg <= {`FMP_FSP_W{1'b0}};
      lanes_reg <= {`FMP_MAX_LANES{1'b0}};
      groups_reg <= {`FMP_GUARD_W{1'b0}};
    end else if (taken) begin
      fsp_reg <= cur_fsp;
      lanes_reg <= guarded_lanes;
      groups_reg <= replaced;
    end else if (joined) begin
      fsp_reg <= cur_fsp;
      lanes_reg <= lanes_reg | guarded_lanes;
      groups_reg <= groups_reg | replaced;
    end
  end

  assign guard_fsp = fsp_reg;
  assign guard_lanes = lanes_reg & {`FMP_MAX_LANES{running}};
  assign guard_groups = groups_reg & {`FMP_GUARD_W{running}};

endmodule
