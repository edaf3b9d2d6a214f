`include "fmp_defs.vh"

module fmp_osc_need #(
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
    input wire clk,
    input wire rst_n,

    input wire [  `FMP_TIMER_W-1:0] cfg_osc_run,
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_start_len,
    input wire [`FMP_SEQ_LEN_W-1:0] cfg_read_len,

    input wire run_open,
    input wire [`FMP_TIMER_W-1:0] run_wait,
    input wire settle,

    output wire [`FMP_TIMER_W-1:0] meas_need
);

  localparam NEED_W = `FMP_TIMER_W + 3;
  localparam [NEED_W-1:0] RANKS = NUM_RANKS;
  // request and completion of each sequence, counted as in the training cost
  localparam [NEED_W-1:0] SEQ_COSTS = 2 * `FMP_TRAIN_SEQ_COST;

  // sequence costs over every rank, then the sum
  reg [NEED_W-1:0] sequence_part_reg;
  reg [`FMP_TIMER_W-1:0] run_part_reg;
  reg [`FMP_TIMER_W-1:0] wait_part_reg;
  reg open_part_reg;
  reg [`FMP_TIMER_W-1:0] need_reg;
  reg [`FMP_TIMER_W-1:0] fresh_need_reg;

  always @(posedge clk) begin
    sequence_part_reg <= RANKS * ({{(NEED_W - `FMP_SEQ_LEN_W) {1'b0}}, cfg_start_len} +
        {{(NEED_W - `FMP_SEQ_LEN_W) {1'b0}}, cfg_read_len} + SEQ_COSTS);
    run_part_reg <= cfg_osc_run;
    wait_part_reg <= run_wait;
    open_part_reg <= run_open;
  end

  // a fresh measurement needs the whole run time, a steady one what is left of it
  wire [`FMP_TIMER_W-1:0] wait_part = open_part_reg ? wait_part_reg : run_part_reg;
  wire [NEED_W-1:0] need_sum = sequence_part_reg + {{(NEED_W - `FMP_TIMER_W) {1'b0}}, wait_part};
  wire [NEED_W-1:0] fresh_sum = sequence_part_reg + {{(NEED_W - `FMP_TIMER_W) {1'b0}}, run_part_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      need_reg <= {`FMP_TIMER_W{1'b1}};
      fresh_need_reg <= {`FMP_TIMER_W{1'b1}};
    end else begin
      need_reg <= (need_sum[NEED_W-1:`FMP_TIMER_W] != 3'd0) ? {`FMP_TIMER_W{1'b1}} :
          need_sum[`FMP_TIMER_W-1:0];
      fresh_need_reg <= (fresh_sum[NEED_W-1:`FMP_TIMER_W] != 3'd0) ? {`FMP_TIMER_W{1'b1}} :
          fresh_sum[`FMP_TIMER_W-1:0];
    end
  end

  // A new OSC_RUN or slot length reaches the need two cycles late, so the
  // need reads its largest value until then. A longer run or slot therefore
  // raises the need in the cycle the setting changes, as a discard does.
  reg [`FMP_SEQ_LEN_W-1:0] start_len_reg;
  reg [`FMP_SEQ_LEN_W-1:0] read_len_reg;
  reg moved_reg;
  wire moved = (cfg_osc_run != run_part_reg) || (cfg_start_len != start_len_reg) || (cfg_read_len != read_len_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      start_len_reg <= {`FMP_SEQ_LEN_W{1'b0}};
      read_len_reg <= {`FMP_SEQ_LEN_W{1'b0}};
      moved_reg <= 1'b1;
    end else begin
      start_len_reg <= cfg_start_len;
      read_len_reg <= cfg_read_len;
      moved_reg <= moved;
    end
  end

  // The stages lag the run by two cycles, so a run that has just closed or
  // opened, or been restarted by the measurement now settling, shows the need
  // of a fresh run, which is never smaller. The select is a few gates on
  // registers and keeps the adders off the path.
  wire steady = run_open && open_part_reg && !settle;

  assign meas_need = (moved || moved_reg) ? {`FMP_TIMER_W{1'b1}} : steady ? need_reg : fresh_need_reg;

endmodule
