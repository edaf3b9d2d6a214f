`include "fmp_defs.vh"

module fmp_train_ctrl #(
    parameter NUM_RANKS = `FMP_DEFAULT_RANKS,
    parameter NUM_LANES = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH
) (
    input wire clk,
    input wire rst_n,

    // program taken at start
    input wire train_start,
    input wire [NUM_LANES-1:0] taking,
    input wire [`FMP_CODE_W-1:0] delay_start,
    input wire [`FMP_CODE_W-1:0] delay_step,
    input wire [`FMP_CODE_W-1:0] vref_start,
    input wire [`FMP_CODE_W-1:0] vref_step,
    input wire [8:0] offset_start,
    input wire [3:0] offset_step,
    input wire init_window,
    input wire init_start,

    // microcode
    output wire [`FMP_UC_ADDR_W-1:0] pc,
    output wire [`FMP_UC_ADDR_W-1:0] pc_ahead,
    /* verilator lint_off UNUSEDSIGNAL */
    // group, mask and source are decoded by the word builder
    input wire [`FMP_UC_W-1:0] instr,
    // only the operation, slot and operand fields of the next instruction are looked at
    input wire [`FMP_UC_W-1:0] instr_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire prog_valid,
    input wire prog_vref_dram,
    input wire prog_ca,
    input wire [`FMP_UC_ADDR_W-1:0] prog_entry,
    input wire [`FMP_UC_ADDR_W-1:0] prog_restore,
    input wire [`FMP_UC_ADDR_W-1:0] prog_tail,
    input wire [`FMP_UC_ADDR_W-1:0] refuse_entry,

    // cost
    input wire slot_zero,
    input wire fsp_moved,
    output wire cost_start,
    input wire cost_done,
    input wire [`FMP_COST_W-1:0] cost,
    input wire [8:0] delay_points,
    input wire [8:0] vref_points,
    output wire refuse_now,

    // window
    output wire train_req,
    input wire train_go,
    input wire [`FMP_BUDGET_W-1:0] win_budget,
    output wire train_end,
    output wire train_busy,
    output wire train_clean,
    output wire running,

    // sequence requests
    output wire seq_req_valid,
    output wire seq_pending,
    output wire [`FMP_SLOT_W-1:0] seq_slot,
    output wire seq_rank,
    output wire [`FMP_OPERAND_W-1:0] seq_operand,
    input wire seq_req_ready,
    input wire seq_done,
    input wire seq_ok,
    input wire seq_refused,

    // saved-word reads and code writes
    output wire rd_valid,
    output wire [`FMP_LANE_W-1:0] rd_lane,
    input wire train_rd_done,
    output wire saved_write,
    output wire wr_valid,
    input wire train_wr_ready,

    // lane pipeline
    output wire lane_issue,
    output wire [`FMP_LANE_W-1:0] issue_lane,
    output wire divert,
    input wire s1_valid,
    input wire beat_pending,
    output wire store_write,
    output wire [1:0] store_word,

    // evaluation datapath
    output wire [`FMP_CODE_W-1:0] point_code,
    output wire [8:0] point_offset,
    output wire [`FMP_CODE_W-1:0] vref_value,
    output reg clear_edges,
    output reg fold,
    output reg clear_best,
    output reg pick_start,
    input wire pick_done,
    input wire [NUM_LANES-1:0] lane_failed,
    input wire [NUM_RANKS*`FMP_CODE_W-1:0] restore_vref,
    output wire aborted,
    output wire lost,
    output wire [NUM_RANKS-1:0] vref_unknown,
    output wire [NUM_RANKS-1:0] vref_saved,
    output wire ca_unknown,

    // errors
    output wire err_train,
    output wire [NUM_LANES-1:0] err_lanes
);

  localparam CW = `FMP_CODE_W;
  localparam AW = `FMP_UC_ADDR_W;
  localparam LW = `FMP_LANE_W;

  // control states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_PREP = 2'd1;
  localparam [STATE_W-1:0] STATE_RUN = 2'd2;

  // phases of an operation
  localparam [1:0] PHASE_0 = 2'd0;
  localparam [1:0] PHASE_1 = 2'd1;
  localparam [1:0] PHASE_2 = 2'd2;
  localparam [1:0] PHASE_3 = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg busy_reg;
  reg busy_next;
  reg clean_reg;
  reg clean_next;
  reg req_reg;
  reg req_next;
  reg end_reg;
  reg end_next;

  // microcode sequencer
  reg [AW-1:0] pc_reg;
  reg [AW-1:0] pc_next;
  reg [1:0] phase_reg;
  reg [1:0] phase_next;
  reg [NUM_LANES-1:0] todo_reg;
  reg [NUM_LANES-1:0] todo_next;
  reg rank_reg;
  reg rank_next;
  reg [CW-1:0] code_reg;
  reg [CW-1:0] code_next;
  reg [8:0] offset_reg;
  reg [8:0] offset_next;
  reg [CW-1:0] vref_reg;
  reg [CW-1:0] vref_next;
  reg [8:0] delay_left_reg;
  reg [8:0] delay_left_next;
  reg [8:0] vref_left_reg;
  reg [8:0] vref_left_next;
  reg aborted_reg;
  reg aborted_next;
  reg lost_reg;
  reg lost_next;
  reg refused_reg;
  reg refused_next;
  reg dram_known_reg;
  reg dram_known_next;
  reg [NUM_RANKS-1:0] restore_ok_reg;
  reg [NUM_RANKS-1:0] restore_ok_next;
  reg [NUM_RANKS-1:0] vref_saved_reg;
  reg [NUM_RANKS-1:0] vref_saved_next;
  reg [NUM_RANKS-1:0] exit_ok_reg;
  reg [NUM_RANKS-1:0] exit_ok_next;

  // handshakes
  reg seq_valid_reg;
  reg seq_valid_next;
  reg seq_rank_reg;
  reg seq_rank_next;
  reg [`FMP_OPERAND_W-1:0] seq_operand_reg;
  reg [`FMP_OPERAND_W-1:0] seq_operand_next;
  reg [`FMP_SLOT_W-1:0] seq_slot_reg;
  reg seq_shown_reg;
  reg [`FMP_SLOT_W-1:0] seq_slot_next;
  reg rd_valid_reg;
  reg rd_valid_next;
  reg [LW-1:0] rd_lane_reg;
  reg [LW-1:0] rd_lane_next;
  reg wr_valid_reg;
  reg wr_valid_next;

  // error pulses
  reg err_reg;
  reg [NUM_LANES-1:0] err_lanes_reg;
  reg err_next;
  reg [NUM_LANES-1:0] err_lanes_next;

  // the instruction after this one, for a sequence requested without an idle cycle
  assign pc_ahead = pc_reg + 1'b1;
  wire [1:0] ahead_operand = instr_ahead[`FMP_UC_OPND_LSB+:`FMP_UC_OPND_W];
  wire ahead_play = (instr_ahead[`FMP_UC_OP_LSB+:`FMP_UC_OP_W] == `FMP_UOP_PLAY);
  wire [`FMP_SLOT_W-1:0] ahead_slot = instr_ahead[`FMP_UC_SLOT_LSB+:`FMP_SLOT_W];

  wire [3:0] op = instr[`FMP_UC_OP_LSB+:`FMP_UC_OP_W];
  wire [`FMP_SLOT_W-1:0] op_slot = instr[`FMP_UC_SLOT_LSB+:`FMP_SLOT_W];
  wire [1:0] op_mode = instr[`FMP_UC_MODE_LSB+:`FMP_UC_MODE_W];
  wire [1:0] op_operand = instr[`FMP_UC_OPND_LSB+:`FMP_UC_OPND_W];
  wire op_restore = instr[`FMP_UC_RESTORE];
  wire op_windowed = instr[`FMP_UC_WINDOWED];
  wire op_abortable = instr[`FMP_UC_ABORTABLE];
  wire [AW-1:0] op_target = instr[`FMP_UC_TARGET_LSB+:AW];

  assign cost_start = (state_reg == STATE_PREP) & prog_valid & ~slot_zero;

  // lowest lane still to do
  integer lane;
  wire [NUM_LANES-1:0] todo_first = todo_reg & (~todo_reg + 1'b1);
  wire todo_last = (todo_reg == todo_first);
  wire todo_any = |todo_reg;
  reg [LW-1:0] todo_lane;
  always @(*) begin
    todo_lane = {LW{1'b0}};
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      if (todo_first[lane]) begin
        todo_lane = lane[LW-1:0];
      end
    end
  end

  assign running = (state_reg == STATE_RUN);
  assign lane_issue = running & (phase_reg == PHASE_0) & todo_any &
      ((op == `FMP_UOP_BEAT) | (op == `FMP_UOP_WRITE) | (op == `FMP_UOP_STORE));

  // saved words are written as they return
  assign saved_write = running & (op == `FMP_UOP_SAVE) & (phase_reg == PHASE_1) & train_rd_done;

  // results words, one per phase
  assign store_write = running & (op == `FMP_UOP_STORE) & (phase_reg != PHASE_0);
  assign store_word = phase_reg - 1'b1;

  // interruptions: a lost window goes to the tail, a frequency change to the restore
  wire in_handshake = (op == `FMP_UOP_PLAY) & (phase_reg != PHASE_0);
  wire lost_now = op_windowed & ~train_go & ~lost_reg & ~(op_restore & (in_handshake | rank_reg));
  wire abort_now = op_abortable & init_start;
  wire cost_over = ~init_window & (cost > {{(`FMP_COST_W - `FMP_BUDGET_W) {1'b0}}, win_budget});
  assign refuse_now = slot_zero | cost_over | fsp_moved;
  assign divert = running & ~in_handshake & (lost_now | abort_now);

  // a beat counts as sent once train_go is still high in the cycle after it left the code
  // stream, because a loss in the stream's cycle drops it and train_go shows that a cycle late
  wire beats_left = ~s1_valid & ~beat_pending;

  // a restore sequence waits for that too, so a dropped restore beat still diverts to the tail
  wire play_ready = ~s1_valid & (~op_restore | ~beat_pending);

  // rank in play
  wire [NUM_RANKS-1:0] rank_onehot;
  wire [CW-1:0] rank_restore_vref;
  generate
    if (NUM_RANKS > 1) begin : g_ranks
      assign rank_onehot = rank_reg ? 2'b10 : 2'b01;
      assign rank_restore_vref = rank_reg ? restore_vref[2*CW-1:CW] : restore_vref[CW-1:0];
    end else begin : g_one_rank
      assign rank_onehot = 1'b1;
      assign rank_restore_vref = restore_vref[CW-1:0];
    end
  endgenerate

  reg [`FMP_OPERAND_W-1:0] operand;
  always @(*) begin
    case (op_operand)
      `FMP_UOPND_VREF: operand = {{(`FMP_OPERAND_W - CW) {1'b0}}, vref_reg};
      `FMP_UOPND_RESTORE: operand = {{(`FMP_OPERAND_W - CW) {1'b0}}, rank_restore_vref};
      default: operand = {`FMP_OPERAND_W{1'b0}};
    endcase
  end

  wire [CW-1:0] rank1_restore_vref;
  generate
    if (NUM_RANKS > 1) begin : g_rank1_vref
      assign rank1_restore_vref = restore_vref[2*CW-1:CW];
    end else begin : g_rank0_vref
      assign rank1_restore_vref = restore_vref[CW-1:0];
    end
  endgenerate

  wire [`FMP_OPERAND_W-1:0] operand_next_rank = (op_operand == `FMP_UOPND_RESTORE) ?
      {{(`FMP_OPERAND_W - CW) {1'b0}}, rank1_restore_vref} : operand;

  // the DRAM VREF of a rank is known only after its restore VREF_WRITE ended cleanly
  wire [NUM_RANKS-1:0] vref_unknown_ranks = {NUM_RANKS{prog_vref_dram}} & ~restore_ok_reg;
  wire [NUM_LANES-1:0] rank_lanes_failed;

  // a CA program leaves a rank in command-bus training unless its exit ended cleanly
  wire ca_unknown_now = prog_ca & ~(&exit_ok_reg);
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin : g_rank_failed
      assign rank_lanes_failed[lane_index] = vref_unknown_ranks[((lane_index>>1)%NUM_RANKS)];
    end
  endgenerate

  // next state
  reg enter;
  reg step;
  always @(*) begin
    state_next = state_reg;
    busy_next = busy_reg;
    clean_next = clean_reg;
    req_next = req_reg;
    end_next = 1'b0;
    pc_next = pc_reg;
    phase_next = phase_reg;
    todo_next = todo_reg;
    rank_next = rank_reg;
    code_next = code_reg;
    offset_next = offset_reg;
    vref_next = vref_reg;
    delay_left_next = delay_left_reg;
    vref_left_next = vref_left_reg;
    aborted_next = aborted_reg;
    lost_next = lost_reg;
    refused_next = refused_reg;
    dram_known_next = dram_known_reg;
    restore_ok_next = restore_ok_reg;
    vref_saved_next = vref_saved_reg;
    exit_ok_next = exit_ok_reg;
    seq_valid_next = seq_valid_reg;
    seq_rank_next = seq_rank_reg;
    seq_slot_next = seq_slot_reg;
    seq_operand_next = seq_operand_reg;
    rd_valid_next = rd_valid_reg;
    rd_lane_next = rd_lane_reg;
    wr_valid_next = wr_valid_reg;
    err_next = 1'b0;
    err_lanes_next = {NUM_LANES{1'b0}};
    enter = 1'b0;
    step = 1'b0;
    clear_edges = 1'b0;
    fold = 1'b0;
    clear_best = 1'b0;
    pick_start = 1'b0;

    case (state_reg)
      STATE_IDLE: begin
        if (train_start) begin
          state_next = STATE_PREP;
          busy_next  = 1'b1;
        end
      end

      STATE_PREP: begin
        if (taking == {NUM_LANES{1'b0}}) begin
          state_next = STATE_IDLE;
          busy_next  = 1'b0;
          clean_next = 1'b0;
        end else if (!prog_valid || slot_zero) begin
          state_next = STATE_IDLE;
          busy_next = 1'b0;
          clean_next = 1'b0;
          err_next = 1'b1;
          err_lanes_next = taking;
        end else begin
          state_next = STATE_RUN;
          pc_next = prog_entry;
          enter = 1'b1;
          aborted_next = 1'b0;
          lost_next = 1'b0;
          refused_next = 1'b0;
          dram_known_next = 1'b0;
          restore_ok_next = {NUM_RANKS{1'b0}};
          vref_saved_next = {NUM_RANKS{1'b0}};
          exit_ok_next = {NUM_RANKS{1'b0}};
        end
      end

      default: begin
        if (divert) begin
          enter = 1'b1;
          aborted_next = 1'b1;
          if (lost_now) begin
            lost_next = 1'b1;
            pc_next   = prog_tail;
          end else begin
            pc_next = prog_restore;
          end
        end else begin
          case (op)
            `FMP_UOP_SAVE: begin
              if (phase_reg == PHASE_0) begin
                rd_valid_next = 1'b1;
                rd_lane_next = todo_lane;
                phase_next = PHASE_1;
              end else if (train_rd_done) begin
                rd_valid_next = 1'b0;
                todo_next = todo_reg & ~todo_first;
                phase_next = PHASE_0;
                if (todo_last) begin
                  pc_next = pc_ahead;
                  step = 1'b1;
                  enter = 1'b1;
                end
              end
            end

            `FMP_UOP_FIT: begin
              // the window is asked for once the saved words and the cost are ready, and
              // the fit is decided in its first cycle
              if (cost_done) begin
                req_next = 1'b1;
              end
              if (req_reg && train_go) begin
                enter = 1'b1;
                if (refuse_now) begin
                  refused_next = 1'b1;
                  pc_next = refuse_entry;
                end else begin
                  pc_next = pc_ahead;
                  step = 1'b1;
                end
              end
            end

            `FMP_UOP_VSTART: begin
              vref_next = (op_mode == `FMP_UMODE_SWEEP) ? vref_start : {CW{1'b0}};
              vref_left_next = vref_points - 1'b1;
              clear_best = 1'b1;
              pc_next = pc_ahead;
              step = 1'b1;
              enter = 1'b1;
            end

            `FMP_UOP_DSTART: begin
              code_next = delay_start;
              offset_next = offset_start;
              delay_left_next = delay_points - 1'b1;
              clear_edges = 1'b1;
              pc_next = pc_ahead;
              step = 1'b1;
              enter = 1'b1;
            end

            `FMP_UOP_BEAT: begin
              if (todo_any) begin
                todo_next = todo_reg & ~todo_first;
                if (todo_last) begin
                  pc_next = pc_ahead;
                  step = 1'b1;
                  enter = 1'b1;
                end
              end else begin
                pc_next = pc_ahead;
                step = 1'b1;
                enter = 1'b1;
              end
            end

            `FMP_UOP_PLAY: begin
              case (phase_reg)
                PHASE_0: begin
                  if ((op_operand == `FMP_UOPND_RESTORE) && !dram_known_reg && play_ready) begin
                    pc_next = pc_ahead;
                    step = 1'b1;
                    enter = 1'b1;
                  end else if (play_ready) begin
                    // the last beat of the point leaves in this cycle, so the sequence
                    // starts only after the PHY has it
                    seq_valid_next = 1'b1;
                    seq_rank_next = rank_reg;
                    seq_slot_next = op_slot;
                    seq_operand_next = operand;
                    phase_next = PHASE_1;
                  end
                end
                PHASE_1: begin
                  if (seq_req_ready) begin
                    seq_valid_next = 1'b0;
                    phase_next = PHASE_2;
                  end else if (seq_refused || (!seq_shown_reg && !train_go)) begin
                    // a request not yet shown when the window is lost is withdrawn
                    seq_valid_next = 1'b0;
                    phase_next = PHASE_3;
                  end
                end
                PHASE_2: begin
                  if (seq_done) begin
                    phase_next = seq_ok ? PHASE_0 : PHASE_3;
                    if (seq_ok && (op_mode == `FMP_UMODE_MODE_REG)) begin
                      vref_saved_next = vref_saved_reg | rank_onehot;
                    end
                    if (seq_ok && (op_operand == `FMP_UOPND_RESTORE)) begin
                      restore_ok_next = restore_ok_reg | rank_onehot;
                    end
                    if (seq_ok && (op_slot == `FMP_SLOT_CA_EXIT)) begin
                      exit_ok_next = exit_ok_reg | rank_onehot;
                    end
                    if (seq_ok) begin
                      if ((NUM_RANKS > 1) && !rank_reg && !lost_now && !abort_now) begin
                        rank_next = 1'b1;
                        seq_valid_next = 1'b1;
                        seq_rank_next = 1'b1;
                        seq_operand_next = operand_next_rank;
                        phase_next = PHASE_1;
                      end else if ((NUM_RANKS > 1) && !rank_reg) begin
                        rank_next = 1'b1;
                      end else begin
                        pc_next = pc_ahead;
                        step = 1'b1;
                        enter = 1'b1;
                        if (op_mode == `FMP_UMODE_MODE_REG) begin
                          dram_known_next = 1'b1;
                        end
                      end
                    end
                  end
                end
                default: begin
                  // failed or refused
                  if (op_restore) begin
                    if ((NUM_RANKS > 1) && !rank_reg) begin
                      rank_next  = 1'b1;
                      phase_next = PHASE_0;
                    end else begin
                      pc_next = pc_ahead;
                      step = 1'b1;
                      enter = 1'b1;
                    end
                  end else begin
                    enter = 1'b1;
                    aborted_next = 1'b1;
                    if (lost_now) begin
                      lost_next = 1'b1;
                      pc_next   = prog_tail;
                    end else begin
                      pc_next = prog_restore;
                    end
                  end
                end
              endcase
            end

            `FMP_UOP_FOLD: begin
              fold = 1'b1;
              code_next = code_reg + delay_step;
              offset_next = offset_reg + {5'd0, offset_step};
              enter = 1'b1;
              if (delay_left_reg != 9'd0) begin
                delay_left_next = delay_left_reg - 1'b1;
                pc_next = op_target;
              end else begin
                pc_next = pc_ahead;
                step = 1'b1;
              end
            end

            `FMP_UOP_PICK: begin
              if (phase_reg == PHASE_0) begin
                pick_start = 1'b1;
                phase_next = PHASE_1;
              end else if (pick_done) begin
                vref_next = vref_reg + vref_step;
                enter = 1'b1;
                if (vref_left_reg != 9'd0) begin
                  vref_left_next = vref_left_reg - 1'b1;
                  pc_next = op_target;
                end else begin
                  pc_next = pc_ahead;
                  step = 1'b1;
                end
              end
            end

            `FMP_UOP_ENDWIN: begin
              // the window is released only once the last restore beat is known to be sent
              if (beats_left) begin
                end_next = 1'b1;
                req_next = 1'b0;
                pc_next = pc_ahead;
                step = 1'b1;
                enter = 1'b1;
              end
            end

            `FMP_UOP_WRITE: begin
              case (phase_reg)
                PHASE_0: begin
                  todo_next  = todo_reg & ~todo_first;
                  phase_next = PHASE_1;
                end
                PHASE_1: begin
                  wr_valid_next = 1'b1;
                  phase_next = PHASE_2;
                end
                default: begin
                  if (train_wr_ready) begin
                    wr_valid_next = 1'b0;
                    phase_next = PHASE_0;
                    if (!todo_any) begin
                      pc_next = pc_ahead;
                      step = 1'b1;
                      enter = 1'b1;
                    end
                  end
                end
              endcase
            end

            `FMP_UOP_STORE: begin
              if (phase_reg == PHASE_0) begin
                todo_next  = todo_reg & ~todo_first;
                phase_next = PHASE_1;
              end else begin
                phase_next = phase_reg + 1'b1;
                if ((phase_reg == PHASE_3) && !todo_any) begin
                  pc_next = pc_ahead;
                  step = 1'b1;
                  enter = 1'b1;
                end
              end
            end

            default: begin
              // done: report failed lanes and release
              state_next = STATE_IDLE;
              busy_next = 1'b0;
              err_lanes_next = taking & ((refused_reg ? {NUM_LANES{1'b1}} : lane_failed) |
                  rank_lanes_failed | {NUM_LANES{ca_unknown_now}});
              err_next = |err_lanes_next;
              clean_next = ~refused_reg & ~aborted_reg & ~err_next;
            end
          endcase
        end
      end
    endcase

    if (enter) begin
      phase_next = PHASE_0;
      todo_next  = taking;
      rank_next  = 1'b0;
    end

    // a sequence that follows in the next instruction is requested at once, except the
    // restore's VREF_WRITE when slot 8 never returned the DRAM VREF. Only a step to the next
    // address is looked at, because no jump of the table lands on a PLAY just after itself.
    if (step && ahead_play && !lane_issue &&
        !((ahead_operand == `FMP_UOPND_RESTORE) && !dram_known_next)) begin
      seq_valid_next = 1'b1;
      seq_rank_next = 1'b0;
      seq_slot_next = ahead_slot;
      phase_next = PHASE_1;
      case (ahead_operand)
        `FMP_UOPND_VREF: seq_operand_next = {{(`FMP_OPERAND_W - CW) {1'b0}}, vref_next};
        `FMP_UOPND_RESTORE:
        seq_operand_next = {{(`FMP_OPERAND_W - CW) {1'b0}}, restore_vref[CW-1:0]};
        default: seq_operand_next = {`FMP_OPERAND_W{1'b0}};
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      busy_reg <= 1'b0;
      clean_reg <= 1'b0;
      req_reg <= 1'b0;
      end_reg <= 1'b0;
      pc_reg <= {AW{1'b0}};
      phase_reg <= PHASE_0;
      aborted_reg <= 1'b0;
      lost_reg <= 1'b0;
      refused_reg <= 1'b0;
      dram_known_reg <= 1'b0;
      restore_ok_reg <= {NUM_RANKS{1'b0}};
      vref_saved_reg <= {NUM_RANKS{1'b0}};
      exit_ok_reg <= {NUM_RANKS{1'b0}};
      seq_valid_reg <= 1'b0;
      seq_shown_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
      wr_valid_reg <= 1'b0;
      err_reg <= 1'b0;
      err_lanes_reg <= {NUM_LANES{1'b0}};
    end else begin
      state_reg <= state_next;
      busy_reg <= busy_next;
      clean_reg <= clean_next;
      req_reg <= req_next;
      end_reg <= end_next;
      pc_reg <= pc_next;
      phase_reg <= phase_next;
      aborted_reg <= aborted_next;
      lost_reg <= lost_next;
      refused_reg <= refused_next;
      dram_known_reg <= dram_known_next;
      restore_ok_reg <= restore_ok_next;
      vref_saved_reg <= vref_saved_next;
      exit_ok_reg <= exit_ok_next;
      seq_valid_reg <= seq_valid_next;
      seq_shown_reg <= seq_req_valid & ~seq_req_ready & ~seq_refused;
      rd_valid_reg <= rd_valid_next;
      wr_valid_reg <= wr_valid_next;
      err_reg <= err_next;
      err_lanes_reg <= err_lanes_next;
    end
  end

  always @(posedge clk) begin
    todo_reg <= todo_next;
    rank_reg <= rank_next;
    code_reg <= code_next;
    offset_reg <= offset_next;
    vref_reg <= vref_next;
    delay_left_reg <= delay_left_next;
    vref_left_reg <= vref_left_next;
    seq_rank_reg <= seq_rank_next;
    seq_slot_reg <= seq_slot_next;
    seq_operand_reg <= seq_operand_next;
    rd_lane_reg <= rd_lane_next;
  end

  // ports
  assign pc = pc_reg;
  assign issue_lane = todo_lane;
  assign train_req = req_reg;
  assign train_end = end_reg;
  assign train_busy = busy_reg;
  assign train_clean = clean_reg;
  assign point_code = code_reg;
  assign point_offset = offset_reg;
  assign vref_value = vref_reg;
  assign aborted = aborted_reg;
  assign lost = lost_reg;
  assign vref_unknown = vref_unknown_ranks;
  assign vref_saved = vref_saved_reg;
  assign ca_unknown = ca_unknown_now;

  // a request first shows with train_go and is then held until its answer
  assign seq_req_valid = seq_valid_reg & (train_go | seq_shown_reg);
  assign seq_pending = seq_valid_reg;
  assign seq_slot = seq_slot_reg;
  assign seq_rank = seq_rank_reg;
  assign seq_operand = seq_operand_reg;

  assign rd_valid = rd_valid_reg;
  assign rd_lane = rd_lane_reg;
  assign wr_valid = wr_valid_reg;

  assign err_train = err_reg;
  assign err_lanes = err_lanes_reg;

endmodule
