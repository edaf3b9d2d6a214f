`include "fmp_defs.vh"

// Knobs, all reachable hierarchically from the testbench:
//   eye_width, edge_sigma       eye width and Gaussian edge noise, in taps
//   ramp, ramp_start            common drift of every eye center, taps per cycle from cycle ramp_start
//   center_base[bit]            true center of each bit at ramp_start (bit = lane * 9 + k)
//   ramp_scale[channel]         per-channel multiplier of the ramp
//   read_latency                cycles from a read command to its return
//   drop_next, delay_next, dup_next [channel]   faults on the next returns of a channel
//   drop_percent, delay_percent, dup_percent    random faults on every return
//   fault_delay, dup_gap        extra cycles of a delayed return and of a duplicate
//   osc_rate, osc_rate_drift [channel][rank]    oscillator counts per cycle and its drift per cycle
//   osc_run_cycles              the oscillator stops this many cycles after its start (0: runs until read)
//   osc_delay, osc_delay_ramp [channel][rank]   true delay in taps at osc_ramp_start and its ramp per cycle;
//                               a nonzero delay gives counts of osc_gain * run / delay instead of osc_rate
//   osc_sigma                   Gaussian noise of a count
//   osc_fsp                     set point the DRAM runs at; a run counts with the set point of its start
//   osc_fsp_offset, osc_fsp_ramp_scale, osc_fsp_gain_scale [fsp]
//                               per set point: delay added to every channel and rank, multiplier of the
//                               ramps and of osc_gain (0, 1 and 1 leave every set point alike)
//   osc_zero_next, osc_drop_next, osc_late_next  count faults on the next oscillator reads
//   accuracy_period, accuracy_lanes             sampling of |RD code - true center| <= 2
// Vertical eye of each lane, in VREF codes, seen by reads whose command came with m_cmd_vertical:
//   vertical_base[lane], vertical_height[lane]  center at vertical_ramp_start and full height
//   vertical_ramp, vertical_ramp_scale[lane]    drift of the center, codes per cycle, and its per-lane multiplier
//   vertical_sigma                              Gaussian noise on the sampled level, drawn per sample
//   vertical_accuracy_period                    sampling of |BYTE code 5 - true center| <= 2
//   vertical_log_enable                         log of vertical reads, popped by the testbench
// Tasks: load_pattern, set_center, set_vertical, set_vertical_ramp, clear_faults, accuracy_clear, osc_interrupt.
// Training eyes (train_on set), see the training part at the end of the module:
//   train_gate_lo/hi[lane]      read gate pass region of BYTE code 2
//   train_wrlvl_lo/hi[lane]     write leveling pass region of BYTE code 3
//   train_rd_lo/hi[bit], train_rd_best[bit], train_rd_slope
//                               read eye at the best read VREF (BYTE code 5); each side shrinks one tap
//                               per train_rd_slope of VREF distance
//   train_wr_lo/hi[bit], train_wr_best[bit], train_wr_slope
//                               write eye against the DRAM VREF in mode register train_vref_mr
//   train_sigma                 Gaussian edge noise of the training eyes and of the gate and leveling
//                               regions, in taps, drawn per beat
// Command bus (ca_check set), see the command-bus part before the command decoder:
//   ca_base[channel][rank][k], ca_width[channel][rank][k]
//                               eye of CA bit k (0..6) and of the rank's CS (k = 7) at ca_anchor, in taps
//   ca_gain                     eye movement per tap of the oscillator delay of the channel's rank 0
//   ca_shift[channel]           extra offset of every eye of a channel
module fmp_tb_phy_dram #(
    parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS,
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS
) (
    input wire clk,
    input wire rst_n,

    input wire m_code_valid,
    input wire [`FMP_CH_W-1:0] m_code_channel,
    input wire [`FMP_RANK_W-1:0] m_code_rank,
    input wire [`FMP_BYTE_W-1:0] m_code_byte,
    input wire [`FMP_GROUP_SEL_W-1:0] m_code_group,
    input wire [`FMP_GROUP_W-1:0] m_code_data,

    input wire [NUM_CHANNELS-1:0] m_cmd_valid,
    input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] m_cmd_data,
    input wire [NUM_CHANNELS-1:0] m_cmd_vertical,
    input wire [NUM_CHANNELS-1:0] m_cmd_wrdata_valid,
    input wire [NUM_CHANNELS*`FMP_WRDATA_W-1:0] m_cmd_wrdata,

    input wire [NUM_CHANNELS-1:0] ctrl_cmd_valid,
    input wire [NUM_CHANNELS*`FMP_CMD_W-1:0] ctrl_cmd_data,

    output logic [NUM_CHANNELS-1:0] s_mon_valid,
    output logic [NUM_CHANNELS*`FMP_CMD_W-1:0] s_mon_data,
    output logic [NUM_CHANNELS-1:0] s_rd_valid,
    output logic [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_center,
    output logic [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_early,
    output logic [NUM_CHANNELS*`FMP_RD_W-1:0] s_rd_late
);

  `include "fmp_tb_cmd_enc.svh"

  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * 2;
  localparam int NUM_BITS = NUM_LANES * 9;

  // fault kinds of a logged read
  localparam int FAULT_NONE = 0;
  localparam int FAULT_DROP = 1;
  localparam int FAULT_DELAY = 2;
  localparam int FAULT_DUP = 3;

  // eye
  real eye_width = 32.0;
  real edge_sigma = 1.25;
  real ramp = 0.0;
  longint ramp_start = 0;
  real center_base[NUM_BITS];
  real ramp_scale[NUM_CHANNELS];

  // read path and faults
  int read_latency = 16;
  int drop_next[NUM_CHANNELS];
  int delay_next[NUM_CHANNELS];
  int dup_next[NUM_CHANNELS];
  int drop_percent = 0;
  int delay_percent = 0;
  int dup_percent = 0;
  int fault_delay = 8;
  int dup_gap = 1;

  // oscillator
  real osc_rate[NUM_CHANNELS][NUM_RANKS];
  real osc_rate_drift[NUM_CHANNELS][NUM_RANKS];
  int osc_run_cycles = 0;
  real osc_delay[NUM_CHANNELS][NUM_RANKS];
  real osc_delay_ramp[NUM_CHANNELS][NUM_RANKS];
  longint osc_ramp_start = 0;
  real osc_gain = 32.0;
  real osc_sigma = 0.0;
  int osc_zero_next[NUM_CHANNELS][NUM_RANKS];
  int osc_drop_next[NUM_CHANNELS];
  int osc_late_next[NUM_CHANNELS];
  int osc_interrupts = 0;
  int osc_fsp = 0;
  real osc_fsp_offset[4];
  real osc_fsp_ramp_scale[4];
  real osc_fsp_gain_scale[4];

  // accuracy sampling
  int accuracy_period = 0;
  logic [NUM_LANES-1:0] accuracy_lanes = '1;
  longint accuracy_samples = 0;
  longint accuracy_within = 0;
  real accuracy_worst = 0.0;

  // vertical eye
  real vertical_base[NUM_LANES];
  real vertical_height[NUM_LANES];
  real vertical_ramp = 0.0;
  real vertical_ramp_scale[NUM_LANES];
  longint vertical_ramp_start = 0;
  real vertical_sigma = 0.8;

  // vertical accuracy sampling
  int vertical_accuracy_period = 0;
  logic [NUM_LANES-1:0] vertical_accuracy_lanes = '1;
  longint vertical_accuracy_samples = 0;
  longint vertical_accuracy_within = 0;
  real vertical_accuracy_worst = 0.0;

  // statistics
  int code_beats = 0;
  int reads = 0;
  int vertical_reads = 0;
  int vertical_not_read = 0;
  int vertical_without_valid = 0;
  int writes = 0;
  int write_errors = 0;
  int mode_writes = 0;
  int mode_reads = 0;
  int osc_starts = 0;
  int osc_reads = 0;
  int refreshes = 0;
  int unknown_commands = 0;
  int command_collisions = 0;
  int returns_sent = 0;
  int returns_dropped = 0;
  int returns_delayed = 0;
  int returns_duplicated = 0;
  int return_collisions = 0;

  // phy code register file, what the code bus wrote
  logic [`FMP_GROUP_W-1:0] code_rf[NUM_LANES][3];
  bit code_known[NUM_LANES][3];

  // dram state
  logic [7:0] mode_reg[NUM_CHANNELS][NUM_RANKS][256];
  longint osc_start_cycle[NUM_CHANNELS][NUM_RANKS];
  longint osc_stop_cycle[NUM_CHANNELS][NUM_RANKS];
  bit osc_running[NUM_CHANNELS][NUM_RANKS];
  int osc_start_fsp[NUM_CHANNELS][NUM_RANKS];

  // oscillator starts and reads as decoded, popped by the testbench; a read logs the delay its count stands for
  longint osc_log_cycle[$];
  int osc_log_channel[$];
  int osc_log_rank[$];
  bit osc_log_read[$];
  int osc_log_count[$];
  int osc_log_fault[$];
  real osc_log_delay[$];
  bit osc_log_enable = 1'b0;
  real osc_count_delay;
  int last_fault = 0;

  // log of reads as decoded, popped by the testbench
  longint log_cycle[$];
  int log_channel[$];
  int log_rank[$];
  int log_op[$];
  int log_fault[$];
  logic [`FMP_RD_W-1:0] log_data[$];
  logic [`FMP_RD_W-1:0] log_center[$];
  logic [`FMP_RD_W-1:0] log_early[$];
  logic [`FMP_RD_W-1:0] log_late[$];
  bit log_enable = 1'b1;

  // log of vertical reads; they stay out of the log above, which feeds the read-center reference
  longint vertical_log_cycle[$];
  int vertical_log_channel[$];
  int vertical_log_rank[$];
  int vertical_log_fault[$];
  logic [`FMP_RD_W-1:0] vertical_log_data[$];
  logic [`FMP_RD_W-1:0] vertical_log_center[$];
  logic [`FMP_RD_W-1:0] vertical_log_early[$];
  logic [`FMP_RD_W-1:0] vertical_log_late[$];
  bit vertical_log_enable = 1'b0;

  // returns waiting for their cycle
  typedef struct {
    longint due;
    logic [`FMP_RD_W-1:0] center;
    logic [`FMP_RD_W-1:0] early;
    logic [`FMP_RD_W-1:0] late;
  } ret_t;

  ret_t   ret_queue [NUM_CHANNELS][$];
  longint cycle = 0;

  initial begin
    for (int b = 0; b < NUM_BITS; b++) center_base[b] = 128.0;
    for (int f = 0; f < 4; f++) begin
      osc_fsp_offset[f] = 0.0;
      osc_fsp_ramp_scale[f] = 1.0;
      osc_fsp_gain_scale[f] = 1.0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ramp_scale[c] = 1.0;
      osc_drop_next[c] = 0;
      osc_late_next[c] = 0;
      drop_next[c]  = 0;
      delay_next[c] = 0;
      dup_next[c]   = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        osc_rate[c][r] = 4.0;
        osc_rate_drift[c][r] = 0.0;
        osc_delay[c][r] = 0.0;
        osc_delay_ramp[c][r] = 0.0;
        osc_zero_next[c][r] = 0;
        osc_running[c][r] = 1'b0;
        osc_start_fsp[c][r] = 0;
        for (int a = 0; a < 256; a++) mode_reg[c][r][a] = 8'h00;
      end
    end
    for (int l = 0; l < NUM_LANES; l++)
    for (int g = 0; g < 3; g++) begin
      code_rf[l][g] = '0;
      code_known[l][g] = 1'b0;
    end

    // heights differ per lane, drawn from no random stream so that no other draw moves
    for (int l = 0; l < NUM_LANES; l++) begin
      vertical_base[l] = 64.0;
      vertical_height[l] = 48.0 + 2.0 * real'((5 * l) % 7);
      vertical_ramp_scale[l] = 1.0;
    end
  end

  function automatic int lane_of(int channel, int rank, int byte_index);
    return (channel * NUM_RANKS + rank) * 2 + byte_index;
  endfunction

  // standard normal by Box-Muller
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic real true_center(int channel, int bit_index);
    real elapsed;
    elapsed = cycle > ramp_start ? real'(cycle - ramp_start) : 0.0;
    return center_base[bit_index] + ramp * ramp_scale[channel] * elapsed;
  endfunction

  function automatic real vertical_center(int lane);
    real elapsed;
    elapsed = cycle > vertical_ramp_start ? real'(cycle - vertical_ramp_start) : 0.0;
    return vertical_base[lane] + vertical_ramp * vertical_ramp_scale[lane] * elapsed;
  endfunction

  // a sample at reference level is right when the level plus its noise lies inside the vertical eye
  function automatic bit vertical_inside(int lane, real level);
    real distance;
    distance = level - vertical_center(lane);
    if (vertical_sigma > 0.0) distance += vertical_sigma * gauss();
    if (distance < 0.0) distance = -distance;
    return distance < vertical_height[lane] / 2.0;
  endfunction

  function automatic real osc_fsp_true_delay(int fsp, int channel, int rank, longint at_cycle);
    real elapsed;
    elapsed = at_cycle > osc_ramp_start ? real'(at_cycle - osc_ramp_start) : 0.0;
    return osc_delay[channel][rank] + osc_fsp_offset[fsp] +
        osc_delay_ramp[channel][rank] * osc_fsp_ramp_scale[fsp] * elapsed;
  endfunction

  function automatic real osc_true_delay(int channel, int rank, longint at_cycle);
    return osc_fsp_true_delay(osc_fsp, channel, rank, at_cycle);
  endfunction

  // self-refresh or a clock change stops every running oscillator where it is
  task automatic osc_interrupt();
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int r = 0; r < NUM_RANKS; r++)
        if (osc_running[c][r] && osc_stop_cycle[c][r] > cycle) begin
          osc_stop_cycle[c][r] = cycle;
          osc_interrupts++;
        end
  endtask

  function automatic int osc_count(int channel, int rank);
    longint stop;
    real elapsed;
    real value;
    int fsp;
    fsp = osc_start_fsp[channel][rank];
    stop = osc_stop_cycle[channel][rank] < cycle ? osc_stop_cycle[channel][rank] : cycle;
    elapsed = real'(stop - osc_start_cycle[channel][rank]);
    osc_count_delay = osc_fsp_true_delay(fsp, channel, rank,
                                         osc_start_cycle[channel][rank] + longint'(elapsed / 2.0));
    if (osc_delay[channel][rank] > 0.0) value = osc_gain * osc_fsp_gain_scale[fsp] * elapsed / osc_count_delay;
    else value = (osc_rate[channel][rank] + osc_rate_drift[channel][rank] * real'(cycle)) * elapsed;
    if (osc_sigma > 0.0) value += osc_sigma * gauss();
    if (value > 65535.0) return 65535;
    if (value < 0.0) return 0;
    return int'(value);
  endfunction

  function automatic void osc_log_push(int channel, int rank, bit read, int count, int fault, real delay);
    osc_log_cycle.push_back(cycle);
    osc_log_channel.push_back(channel);
    osc_log_rank.push_back(rank);
    osc_log_read.push_back(read);
    osc_log_count.push_back(count);
    osc_log_fault.push_back(fault);
    osc_log_delay.push_back(delay);
  endfunction

  function automatic int code_of(int lane, int group, int k);
    return int'(code_rf[lane][group][8*k+:8]);
  endfunction

  // dram pattern registers
  function automatic logic [`FMP_RD_W-1:0] pattern_of(int channel, int rank, int pattern);
    logic [`FMP_RD_W-1:0] data;
    for (int i = 0; i < 9; i++) data[8*i+:8] = mode_reg[channel][rank][ENC_PAT_MR_BASE+9*pattern+i];
    return data;
  endfunction

  task automatic load_pattern(int channel, int rank, int pattern, logic [`FMP_RD_W-1:0] data);
    for (int i = 0; i < 9; i++) mode_reg[channel][rank][ENC_PAT_MR_BASE+9*pattern+i] = data[8*i+:8];
  endtask

  task automatic set_center(int lane, int k, real center);
    center_base[lane*9+k] = center;
  endtask

  // a new ramp continues from the center every lane has reached
  task automatic set_vertical_ramp(real codes_per_cycle);
    for (int l = 0; l < NUM_LANES; l++) vertical_base[l] = vertical_center(l);
    vertical_ramp_start = cycle;
    vertical_ramp = codes_per_cycle;
  endtask

  task automatic set_vertical(int lane, real center, real height);
    set_vertical_ramp(vertical_ramp);
    vertical_base[lane] = center;
    vertical_height[lane] = height;
  endtask

  task automatic clear_faults();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      drop_next[c]  = 0;
      delay_next[c] = 0;
      dup_next[c]   = 0;
    end
    drop_percent  = 0;
    delay_percent = 0;
    dup_percent   = 0;
  endtask

  task automatic accuracy_clear();
    accuracy_samples = 0;
    accuracy_within  = 0;
    accuracy_worst   = 0.0;
    vertical_accuracy_samples = 0;
    vertical_accuracy_within = 0;
    vertical_accuracy_worst = 0.0;
  endtask

  // one pattern read through the eye: each beat draws both edges once for its three samplers
  task automatic sample_read(int channel, int rank, logic [`FMP_RD_W-1:0] data,
                             output logic [`FMP_RD_W-1:0] center,
                             output logic [`FMP_RD_W-1:0] early, output logic [`FMP_RD_W-1:0] late);
    int  lane;
    int  position;
    int  offset;
    int  index;
    real middle;
    real left;
    real right;
    for (int y = 0; y < 2; y++) begin
      lane   = lane_of(channel, rank, y);
      offset = code_of(lane, 2, `FMP_BYTE_EDGE_OFFSET);
      for (int k = 0; k < 9; k++) begin
        position = code_of(lane, 0, k);
        middle   = true_center(channel, lane * 9 + k);
        for (int b = 0; b < `FMP_READ_BEATS; b++) begin
          index = 18 * b + 9 * y + k;
          left = middle - eye_width / 2.0 + edge_sigma * gauss();
          right = middle + eye_width / 2.0 + edge_sigma * gauss();
          center[index] = (real'(position) > left && real'(position) < right) ? data[index] : ~data[index];
          early[index] = (real'(position - offset) > left && real'(position - offset) < right) ? data[index] :
              ~data[index];
          late[index] = (real'(position + offset) > left && real'(position + offset) < right) ? data[index] :
              ~data[index];
        end
      end
    end
  endtask

  // A vertical read samples each bit at its RD code through the same horizontal eye, and at read VREF
  // (BYTE code 5) for the center, minus and plus the VREF monitor offset (BYTE code 7) for early and late.
  task automatic sample_vertical_read(int channel, int rank, logic [`FMP_RD_W-1:0] data,
                                      output logic [`FMP_RD_W-1:0] center,
                                      output logic [`FMP_RD_W-1:0] early, output logic [`FMP_RD_W-1:0] late);
    int  lane;
    int  position;
    int  index;
    real vref;
    real offset;
    real middle;
    real left;
    real right;
    bit  in_eye;
    for (int y = 0; y < 2; y++) begin
      lane   = lane_of(channel, rank, y);
      vref   = real'(code_of(lane, 2, `FMP_BYTE_RD_VREF));
      offset = real'(code_of(lane, 2, `FMP_BYTE_VREF_OFFSET));
      for (int k = 0; k < 9; k++) begin
        position = code_of(lane, 0, k);
        middle   = true_center(channel, lane * 9 + k);
        for (int b = 0; b < `FMP_READ_BEATS; b++) begin
          index = 18 * b + 9 * y + k;
          left = middle - eye_width / 2.0 + edge_sigma * gauss();
          right = middle + eye_width / 2.0 + edge_sigma * gauss();
          in_eye = real'(position) > left && real'(position) < right;
          center[index] = in_eye && vertical_inside(lane, vref) ? data[index] : ~data[index];
          early[index] = in_eye && vertical_inside(lane, vref - offset) ? data[index] : ~data[index];
          late[index] = in_eye && vertical_inside(lane, vref + offset) ? data[index] : ~data[index];
        end
      end
    end
  endtask

  function automatic bit chance(int percent);
    return percent > 0 && int'($urandom_range(99, 0)) < percent;
  endfunction

  // a return with its faults
  task automatic schedule_return(int channel, int rank, int op, logic [`FMP_RD_W-1:0] data,
                                 logic [`FMP_RD_W-1:0] center, logic [`FMP_RD_W-1:0] early,
                                 logic [`FMP_RD_W-1:0] late, bit vertical = 1'b0);
    ret_t entry;
    int   fault;
    fault = FAULT_NONE;
    if (drop_next[channel] > 0 || chance(drop_percent)) begin
      if (drop_next[channel] > 0) drop_next[channel]--;
      fault = FAULT_DROP;
    end else if (delay_next[channel] > 0 || chance(delay_percent)) begin
      if (delay_next[channel] > 0) delay_next[channel]--;
      fault = FAULT_DELAY;
    end else if (dup_next[channel] > 0 || chance(dup_percent)) begin
      if (dup_next[channel] > 0) dup_next[channel]--;
      fault = FAULT_DUP;
    end

    last_fault = fault;
    entry.due = cycle + longint'(read_latency);
    entry.center = center;
    entry.early = early;
    entry.late = late;
    case (fault)
      FAULT_DROP: returns_dropped++;
      FAULT_DELAY: begin
        entry.due += longint'(fault_delay);
        returns_delayed++;
        ret_queue[channel].push_back(entry);
      end
      FAULT_DUP: begin
        returns_duplicated++;
        ret_queue[channel].push_back(entry);
        entry.due += longint'(dup_gap);
        ret_queue[channel].push_back(entry);
      end
      default: ret_queue[channel].push_back(entry);
    endcase

    if (vertical) begin
      if (vertical_log_enable) begin
        vertical_log_cycle.push_back(cycle);
        vertical_log_channel.push_back(channel);
        vertical_log_rank.push_back(rank);
        vertical_log_fault.push_back(fault);
        vertical_log_data.push_back(data);
        vertical_log_center.push_back(center);
        vertical_log_early.push_back(early);
        vertical_log_late.push_back(late);
      end
    end else if (log_enable) begin
      log_cycle.push_back(cycle);
      log_channel.push_back(channel);
      log_rank.push_back(rank);
      log_op.push_back(op);
      log_fault.push_back(fault);
      log_data.push_back(data);
      log_center.push_back(center);
      log_early.push_back(early);
      log_late.push_back(late);
    end
  endtask

  // training eyes

  localparam logic [3:0] TRAIN_OP_READ_STORED = 4'd8;

  bit train_on = 1'b0;
  real train_sigma = 0.0;
  int train_gate_lo[NUM_LANES];
  int train_gate_hi[NUM_LANES];
  int train_wrlvl_lo[NUM_LANES];
  int train_wrlvl_hi[NUM_LANES];
  int train_rd_lo[NUM_BITS];
  int train_rd_hi[NUM_BITS];
  int train_rd_best[NUM_BITS];
  int train_rd_slope = 8;
  int train_wr_lo[NUM_BITS];
  int train_wr_hi[NUM_BITS];
  int train_wr_best[NUM_BITS];
  int train_wr_slope = 8;
  int train_vref_mr = 14;
  int train_stored_reads = 0;
  int train_stores = 0;

  // written data per channel, rank and pattern index, and the bits the write corrupted
  logic [`FMP_RD_W-1:0] train_stored[NUM_CHANNELS][NUM_RANKS][8];
  logic [`FMP_RD_W-1:0] train_stored_bad[NUM_CHANNELS][NUM_RANKS][8];

  initial begin
    for (int l = 0; l < NUM_LANES; l++) begin
      train_gate_lo[l]  = 0;
      train_gate_hi[l]  = 255;
      train_wrlvl_lo[l] = 0;
      train_wrlvl_hi[l] = 255;
    end
    for (int b = 0; b < NUM_BITS; b++) begin
      train_rd_lo[b]   = 0;
      train_rd_hi[b]   = 255;
      train_rd_best[b] = 0;
      train_wr_lo[b]   = 0;
      train_wr_hi[b]   = 255;
      train_wr_best[b] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++)
    for (int r = 0; r < NUM_RANKS; r++)
    for (int p = 0; p < 8; p++) begin
      train_stored[c][r][p] = '0;
      train_stored_bad[c][r][p] = '1;
    end
  end

  function automatic logic [63:0] train_read_stored_word(int pattern);
    logic [63:0] word;
    word = enc_word(ENC_READ, 0, pattern, 0, 0);
    word[ENC_OP_LSB+:ENC_OP_W] = TRAIN_OP_READ_STORED;
    return word;
  endfunction

  function automatic int train_shrink(int vref, int best, int slope);
    int distance;
    distance = vref > best ? vref - best : best - vref;
    return distance / slope;
  endfunction

  // inside lo..hi when noise free; each edge moves by its own draw
  function automatic bit train_inside(int position, int lo, int hi);
    real left;
    real right;
    left  = real'(lo) - 0.5;
    right = real'(hi) + 0.5;
    if (train_sigma > 0.0) begin
      left  = left + train_sigma * gauss();
      right = right + train_sigma * gauss();
    end
    return real'(position) > left && real'(position) < right;
  endfunction

  function automatic bit train_read_bit(int lane, int k, int position);
    int b;
    int s;
    b = lane * 9 + k;
    s = train_shrink(code_of(lane, 2, `FMP_BYTE_RD_VREF), train_rd_best[b], train_rd_slope);
    return train_inside(position, train_rd_lo[b] + s, train_rd_hi[b] - s);
  endfunction

  // read through the gate and the read eye; bad bits of the stored data read wrong whatever the path
  task automatic train_sample_read(int channel, int rank, logic [`FMP_RD_W-1:0] data,
                                   logic [`FMP_RD_W-1:0] bad, output logic [`FMP_RD_W-1:0] center,
                                   output logic [`FMP_RD_W-1:0] early, output logic [`FMP_RD_W-1:0] late);
    int lane;
    int gate;
    int offset;
    int position;
    int index;
    bit gate_ok[`FMP_READ_BEATS];
    for (int y = 0; y < 2; y++) begin
      lane = lane_of(channel, rank, y);
      gate = code_of(lane, 2, `FMP_BYTE_RGATE_FINE);
      for (int b = 0; b < `FMP_READ_BEATS; b++) gate_ok[b] = train_inside(gate, train_gate_lo[lane], train_gate_hi[lane]);
      offset = code_of(lane, 2, `FMP_BYTE_EDGE_OFFSET);
      for (int k = 0; k < 9; k++) begin
        position = code_of(lane, 0, k);
        for (int b = 0; b < `FMP_READ_BEATS; b++) begin
          index = 18 * b + 9 * y + k;
          center[index] = (gate_ok[b] && !bad[index] && train_read_bit(lane, k, position)) ? data[index] : ~data[index];
          early[index] = (gate_ok[b] && !bad[index] && train_read_bit(lane, k, position - offset)) ? data[index] :
              ~data[index];
          late[index] = (gate_ok[b] && !bad[index] && train_read_bit(lane, k, position + offset)) ? data[index] :
              ~data[index];
        end
      end
    end
  endtask

  // a write lands per bit when write leveling and the write eye at the DRAM VREF pass
  task automatic train_store(int channel, int rank, int pattern, bit valid, logic [`FMP_WRDATA_W-1:0] wrdata);
    int lane;
    int b;
    int s;
    int level;
    int vref;
    int index;
    bit level_ok[`FMP_READ_BEATS];
    train_stores++;
    vref = int'(mode_reg[channel][rank][train_vref_mr]);
    train_stored[channel][rank][pattern] = wrdata;
    for (int y = 0; y < 2; y++) begin
      lane = lane_of(channel, rank, y);
      level = code_of(lane, 2, `FMP_BYTE_WRLVL);
      for (int beat = 0; beat < `FMP_READ_BEATS; beat++)
        level_ok[beat] = valid && train_inside(level, train_wrlvl_lo[lane], train_wrlvl_hi[lane]);
      for (int k = 0; k < 9; k++) begin
        b = lane * 9 + k;
        s = train_shrink(vref, train_wr_best[b], train_wr_slope);
        for (int beat = 0; beat < `FMP_READ_BEATS; beat++) begin
          index = 18 * beat + 9 * y + k;
          train_stored_bad[channel][rank][pattern][index] =
              !(level_ok[beat] && train_inside(code_of(lane, 1, k), train_wr_lo[b] + s, train_wr_hi[b] - s));
        end
      end
    end
  endtask

  // command bus

  localparam int CA_CODES = 9;
  localparam int CA_CS0 = 7;

  bit ca_check = 1'b0;
  real ca_base[NUM_CHANNELS][NUM_RANKS][8];
  real ca_width[NUM_CHANNELS][NUM_RANKS][8];
  real ca_gain = 1.0;
  real ca_shift[NUM_CHANNELS];
  real ca_anchor[NUM_CHANNELS];

  logic [`FMP_GROUP_W-1:0] ca_word[NUM_CHANNELS];
  bit ca_known[NUM_CHANNELS];
  bit ca_mode[NUM_CHANNELS][NUM_RANKS];

  int ca_beats = 0;
  int ca_bad_beats = 0;
  int ca_misdecodes[NUM_CHANNELS];
  int ca_enters[NUM_CHANNELS][NUM_RANKS];
  int ca_exits[NUM_CHANNELS][NUM_RANKS];
  int ca_patterns[NUM_CHANNELS][NUM_RANKS];
  int ca_mode_commands = 0;
  longint ca_last_exit[NUM_CHANNELS];
  longint ca_last_enter[NUM_CHANNELS];

  initial begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ca_word[c] = '0;
      ca_known[c] = 1'b0;
      ca_shift[c] = 0.0;
      ca_anchor[c] = 0.0;
      ca_misdecodes[c] = 0;
      ca_last_exit[c] = -1;
      ca_last_enter[c] = -1;
      for (int r = 0; r < NUM_RANKS; r++) begin
        ca_mode[c][r] = 1'b0;
        ca_enters[c][r] = 0;
        ca_exits[c][r] = 0;
        ca_patterns[c][r] = 0;
        for (int k = 0; k < 8; k++) begin
          ca_base[c][r][k] = 128.0;
          ca_width[c][r][k] = 7.0;
        end
      end
    end
  end

  // the eyes move with the delay the oscillator of rank 0 sees, from the value it had at the anchor
  task automatic ca_anchor_now();
    for (int c = 0; c < NUM_CHANNELS; c++) ca_anchor[c] = osc_true_delay(c, 0, cycle);
  endtask

  function automatic real ca_center(int channel, int rank, int k);
    return ca_base[channel][rank][k] + ca_shift[channel] + ca_gain * (osc_true_delay(channel, 0, cycle) - ca_anchor[channel]);
  endfunction

  function automatic int ca_code(int channel, int k);
    return int'(ca_word[channel][8*k+:8]);
  endfunction

  // CA bit k (0..6) or the CS of rank (k = 7) at a code
  function automatic bit ca_inside(int channel, int rank, int k, int code);
    real distance;
    distance = real'(code) - ca_center(channel, rank, k);
    if (distance < 0.0) distance = -distance;
    return distance < ca_width[channel][rank][k] / 2.0;
  endfunction

  function automatic bit ca_cs_inside(int channel, int rank);
    return ca_inside(channel, rank, CA_CS0, ca_code(channel, CA_CS0 + rank));
  endfunction

  // a command is taken as sent only when every CA code and the rank's CS code sit inside their eyes
  function automatic bit ca_decoded(int channel, int rank);
    if (!ca_check) return 1'b1;
    if (!ca_known[channel] || !ca_cs_inside(channel, rank)) return 1'b0;
    for (int k = 0; k < 7; k++) if (!ca_inside(channel, rank, k, ca_code(channel, k))) return 1'b0;
    return 1'b1;
  endfunction

  // center of the passing region common to every rank, the point a sweep of CA bit k finds
  function automatic real ca_common_center(int channel, int k);
    real lo;
    real hi;
    lo = -1.0e9;
    hi = 1.0e9;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (ca_center(channel, r, k) - ca_width[channel][r][k] / 2.0 > lo)
        lo = ca_center(channel, r, k) - ca_width[channel][r][k] / 2.0;
      if (ca_center(channel, r, k) + ca_width[channel][r][k] / 2.0 < hi)
        hi = ca_center(channel, r, k) + ca_width[channel][r][k] / 2.0;
    end
    return (lo + hi) / 2.0;
  endfunction

  // worst distance of a channel's codes from the centers a sweep finds
  function automatic real ca_worst_error(int channel);
    real worst;
    real error;
    worst = 0.0;
    for (int k = 0; k < 7; k++) begin
      error = real'(ca_code(channel, k)) - ca_common_center(channel, k);
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      error = real'(ca_code(channel, CA_CS0 + r)) - ca_center(channel, r, CA_CS0);
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    return worst;
  endfunction

  // In training mode a capture returns the pattern on byte 0 center bit k of each beat where CA bit k
  // and the rank's CS are inside their eyes, and its inverse where not.
  function automatic logic [`FMP_RD_W-1:0] ca_capture(int channel, int rank, logic [`FMP_RD_W-1:0] data);
    logic [`FMP_RD_W-1:0] center;
    bit cs_ok;
    center = data;
    cs_ok = ca_known[channel] && ca_cs_inside(channel, rank);
    for (int k = 0; k < 7; k++)
      if (!(cs_ok && ca_inside(channel, rank, k, ca_code(channel, k))))
        for (int b = 0; b < `FMP_READ_BEATS; b++) center[18*b+k] = ~data[18*b+k];
    return center;
  endfunction

  // dram command decoder
  task automatic dram_command(int channel, logic [63:0] word, bit vertical, bit wrdata_valid,
                              logic [`FMP_WRDATA_W-1:0] wrdata);
    int rank;
    int pattern;
    int count;
    logic [3:0] op;
    logic [`FMP_RD_W-1:0] data;
    logic [`FMP_RD_W-1:0] center;
    logic [`FMP_RD_W-1:0] early;
    logic [`FMP_RD_W-1:0] late;
    if (word[ENC_MARK_LSB+:8] != ENC_MARK) begin
      unknown_commands++;
      return;
    end
    op = word[ENC_OP_LSB+:ENC_OP_W];
    rank = NUM_RANKS > 1 ? int'(word[ENC_RANK_BIT]) : 0;
    pattern = int'(word[ENC_PAT_LSB+:ENC_PAT_W]);
    if (vertical && op != ENC_READ) vertical_not_read++;

    // a rank in training mode samples the CA pins of a capture without decoding them
    if (op == ENC_CA_PATTERN && ca_mode[channel][rank]) begin
      ca_patterns[channel][rank]++;
      data = pattern_of(channel, rank, pattern);
      center = ca_capture(channel, rank, data);
      schedule_return(channel, rank, int'(op), data, center, center, center);
      return;
    end
    if (ca_mode[channel][rank] && op != ENC_CA_EXIT) ca_mode_commands++;

    // a command outside the eyes is taken wrongly: a read returns the inverse, a count is halved,
    // anything else is lost
    if (!ca_decoded(channel, rank)) begin
      ca_misdecodes[channel]++;
      if (op == ENC_READ) begin
        reads++;
        data = pattern_of(channel, rank, pattern);
        schedule_return(channel, rank, int'(op), data, ~data, ~data, ~data, vertical);
      end else if (op == ENC_OSC_READ) begin
        osc_reads++;
        count = osc_running[channel][rank] ? osc_count(channel, rank) / 2 : 0;
        data = '0;
        data[7:0] = count[7:0];
        data[16:9] = count[15:8];
        schedule_return(channel, rank, int'(op), data, data, data, data);
      end else if (op == ENC_WRITE) begin
        writes++;
        write_errors++;
      end
      return;
    end

    case (op)
      ENC_NOP: ;
      ENC_READ: begin
        reads++;
        data = pattern_of(channel, rank, pattern);
        if (vertical) begin
          vertical_reads++;
          sample_vertical_read(channel, rank, data, center, early, late);
        end else if (train_on) begin
          train_sample_read(channel, rank, data, '0, center, early, late);
        end else begin
          sample_read(channel, rank, data, center, early, late);
        end
        schedule_return(channel, rank, int'(op), data, center, early, late, vertical);
      end
      ENC_WRITE: begin
        writes++;
        if (!wrdata_valid || wrdata !== pattern_of(channel, rank, pattern)) write_errors++;
        if (train_on) train_store(channel, rank, pattern, wrdata_valid, wrdata);
      end
      TRAIN_OP_READ_STORED: begin
        train_stored_reads++;
        data = train_stored[channel][rank][pattern];
        train_sample_read(channel, rank, data, train_stored_bad[channel][rank][pattern], center, early, late);
        schedule_return(channel, rank, int'(op), data, center, early, late);
      end
      ENC_MRW: begin
        mode_writes++;
        mode_reg[channel][rank][word[ENC_MR_ADDR_LSB+:8]] = word[ENC_MR_DATA_LSB+:8];
      end
      ENC_MRR: begin
        mode_reads++;
        data = '0;
        data[7:0] = mode_reg[channel][rank][word[ENC_MR_ADDR_LSB+:8]];
        schedule_return(channel, rank, int'(op), data, data, data, data);
      end
      ENC_OSC_START: begin
        osc_starts++;
        osc_start_cycle[channel][rank] = cycle;
        osc_stop_cycle[channel][rank] = osc_run_cycles > 0 ? cycle + longint'(osc_run_cycles) : 64'h7fff_ffff_ffff;
        osc_running[channel][rank] = 1'b1;
        osc_start_fsp[channel][rank] = osc_fsp;
        if (osc_log_enable) osc_log_push(channel, rank, 1'b0, 0, 0, osc_true_delay(channel, rank, cycle));
      end
      ENC_OSC_READ: begin
        osc_reads++;
        osc_count_delay = 0.0;
        count = osc_running[channel][rank] ? osc_count(channel, rank) : 0;
        if (osc_zero_next[channel][rank] > 0) begin
          osc_zero_next[channel][rank]--;
          count = 0;
        end
        if (osc_drop_next[channel] > 0) begin
          osc_drop_next[channel]--;
          drop_next[channel]++;
        end else if (osc_late_next[channel] > 0) begin
          osc_late_next[channel]--;
          delay_next[channel]++;
        end
        data = '0;
        data[7:0] = count[7:0];
        data[16:9] = count[15:8];
        schedule_return(channel, rank, int'(op), data, data, data, data);
        if (osc_log_enable) osc_log_push(channel, rank, 1'b1, count, last_fault, osc_count_delay);
      end
      ENC_REFRESH: refreshes++;
      ENC_CA_ENTER: begin
        ca_enters[channel][rank]++;
        ca_mode[channel][rank] = 1'b1;
        ca_last_enter[channel] = cycle;
      end
      ENC_CA_EXIT: begin
        ca_exits[channel][rank]++;
        ca_mode[channel][rank] = 1'b0;
        ca_last_exit[channel] = cycle;
      end
      ENC_CA_PATTERN: ca_mode_commands++;
      default: unknown_commands++;
    endcase
  endtask

  task automatic accuracy_sample();
    real error;
    int  channel;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!accuracy_lanes[l] || !code_known[l][0]) continue;
      channel = l / (2 * NUM_RANKS);
      for (int k = 0; k < 9; k++) begin
        error = real'(code_of(l, 0, k)) - true_center(channel, l * 9 + k);
        if (error < 0.0) error = -error;
        accuracy_samples++;
        if (error <= 2.0) accuracy_within++;
        if (error > accuracy_worst) accuracy_worst = error;
      end
    end
  endtask

  task automatic vertical_accuracy_sample();
    real error;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!vertical_accuracy_lanes[l] || !code_known[l][2]) continue;
      error = real'(code_of(l, 2, `FMP_BYTE_RD_VREF)) - vertical_center(l);
      if (error < 0.0) error = -error;
      vertical_accuracy_samples++;
      if (error <= 2.0) vertical_accuracy_within++;
      if (error > vertical_accuracy_worst) vertical_accuracy_worst = error;
    end
  endtask

  // code bus
  always @(posedge clk) begin
    int lane;
    if (rst_n && m_code_valid) begin
      lane = lane_of(int'(m_code_channel), int'(m_code_rank), int'(m_code_byte));
      code_beats++;
      if (lane < NUM_LANES && m_code_group < 3) begin
        code_rf[lane][m_code_group] <= m_code_data;
        code_known[lane][m_code_group] <= 1'b1;
      end
      if (m_code_group == `FMP_GROUP_CA) begin
        ca_beats++;
        if (m_code_rank != 0 || m_code_byte != 0 || m_code_channel >= NUM_CHANNELS) begin
          ca_bad_beats++;
        end else begin
          ca_word[m_code_channel] <= m_code_data;
          ca_known[m_code_channel] <= 1'b1;
        end
      end
    end
  end

  // command path, monitor and dram
  always @(posedge clk) begin
    logic [63:0] word;
    cycle <= cycle + 1;
    if (!rst_n) begin
      s_mon_valid <= '0;
      s_mon_data  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        s_mon_valid[c] <= m_cmd_valid[c] || ctrl_cmd_valid[c];
        word = m_cmd_valid[c] ? m_cmd_data[c*`FMP_CMD_W+:`FMP_CMD_W] : ctrl_cmd_data[c*`FMP_CMD_W+:`FMP_CMD_W];
        s_mon_data[c*`FMP_CMD_W+:`FMP_CMD_W] <= (m_cmd_valid[c] || ctrl_cmd_valid[c]) ? word : '0;
        if (m_cmd_valid[c] && ctrl_cmd_valid[c]) command_collisions++;
        if (m_cmd_vertical[c] === 1'b1 && !m_cmd_valid[c]) vertical_without_valid++;
        if (m_cmd_valid[c] || ctrl_cmd_valid[c])
          dram_command(c, word, m_cmd_valid[c] && m_cmd_vertical[c] === 1'b1, m_cmd_valid[c] && m_cmd_wrdata_valid[c],
                       m_cmd_wrdata[c*`FMP_WRDATA_W+:`FMP_WRDATA_W]);
        else if (m_cmd_wrdata_valid[c]) write_errors++;
      end
      if (accuracy_period > 0 && cycle % accuracy_period == 0) accuracy_sample();
      if (vertical_accuracy_period > 0 && cycle % vertical_accuracy_period == 0) vertical_accuracy_sample();
    end
  end

  // read returns, driven so that the block samples them read_latency cycles after the command
  always @(posedge clk) begin
    int hits;
    if (!rst_n) begin
      s_rd_valid  <= '0;
      s_rd_center <= '0;
      s_rd_early  <= '0;
      s_rd_late   <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) ret_queue[c].delete();
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        hits = 0;
        s_rd_valid[c] <= 1'b0;
        s_rd_center[c*`FMP_RD_W+:`FMP_RD_W] <= '0;
        s_rd_early[c*`FMP_RD_W+:`FMP_RD_W] <= '0;
        s_rd_late[c*`FMP_RD_W+:`FMP_RD_W] <= '0;
        for (int i = ret_queue[c].size() - 1; i >= 0; i--) begin
          if (ret_queue[c][i].due == cycle + 1) begin
            s_rd_valid[c] <= 1'b1;
            s_rd_center[c*`FMP_RD_W+:`FMP_RD_W] <= ret_queue[c][i].center;
            s_rd_early[c*`FMP_RD_W+:`FMP_RD_W] <= ret_queue[c][i].early;
            s_rd_late[c*`FMP_RD_W+:`FMP_RD_W] <= ret_queue[c][i].late;
            ret_queue[c].delete(i);
            hits++;
            returns_sent++;
          end else if (ret_queue[c][i].due <= cycle) begin
            ret_queue[c].delete(i);
          end
        end
        if (hits > 1) return_collisions++;
      end
    end
  end

endmodule
