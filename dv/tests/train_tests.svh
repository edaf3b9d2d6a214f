  `include "fmp_ref_train.sv"

  // firmware of the training slots: a NOP marker names the slot and rank at the start of each sequence
  localparam int TRAIN_VREF_MR = 14;
  localparam int TRAIN_GAP = 7;
  localparam int TRAIN_SEQ_LENGTH = 40;
  localparam int TRAIN_VREF_LENGTH = 32;
  localparam logic [71:0] TRAIN_PATTERN_1 = 72'h96_5a_3c_c3_0f_f0_a5_69_e1;
  localparam logic [71:0] TRAIN_PATTERN_2 = 72'h1e_87_d2_4b_b4_2d_78_e1_5a;
  localparam logic [71:0] TRAIN_PATTERN_3 = 72'hc6_39_9c_63_36_c9_6c_93_a5;
  localparam logic [71:0] TRAIN_PATTERN_4 = 72'h71_8e_e8_17_4d_b2_2b_d4_3c;

  typedef struct {
    int slot;
    int rank;
    int delay;
    int vref;
    longint cycle;
  } train_event_t;

  fmp_ref_train train_ref;
  bit train_monitor_on = 1'b0;
  bit train_active = 1'b0;
  int train_fsp = 0;
  int train_program = 0;
  logic [15:0] train_lanes = '1;
  logic [3:0] train_ch_en = '1;
  int train_lowest_ch = 0;
  real train_sigma = 0.0;
  int train_step = 1;
  int train_slot_length[16];
  train_event_t train_events[$];
  string train_monitor_error = "";
  int train_beats = 0;
  int train_window_beats = 0;
  longint train_first_cycle = -1;
  longint train_last_cycle = -1;
  int train_stray_commands = 0;
  int train_stray_beats = 0;
  int train_phymstr_raised = 0;
  logic train_phymstr_prev = 1'b0;
  logic [71:0] train_phy_before[16][3];
  int train_lane_vref[16];
  logic [71:0] train_pending[4][16][3];
  bit train_written[4][16][3];
  bit train_trace = 1'b0;
  bit train_keep_paused = 1'b0;
  logic [71:0] train_byte_ignore = '0;
  initial train_trace = $test$plusargs("TRAIN_TRACE");

  function automatic int train_lane_count();
    return NC * NR * 2;
  endfunction

  function automatic logic [31:0] train_ctrl_reg(bit init_done, bit rdc_en, bit osc_en);
    logic [31:0] value;
    value = '0;
    value[`FMP_CTRL_CH_EN_LSB+:4] = train_ch_en & 4'((1 << NC) - 1);
    value[`FMP_CTRL_INIT_DONE_LSB] = init_done;
    value[`FMP_CTRL_RDC_EN_LSB] = rdc_en;
    value[`FMP_CTRL_OSC_EN_LSB] = osc_en;
    value[`FMP_CTRL_BOOT_FSP_LSB+:2] = train_fsp[1:0];
    return value;
  endfunction

  function automatic logic [31:0] train_ctrl_word(int prog, logic [15:0] lanes);
    logic [31:0] value;
    value = '0;
    value[`FMP_TRAIN_CTRL_LANES_LSB+:16] = lanes;
    value[`FMP_TRAIN_CTRL_PROGRAM_LSB+:3] = prog[2:0];
    value[`FMP_TRAIN_CTRL_START_LSB] = 1'b1;
    return value;
  endfunction

  function automatic logic [31:0] train_sweep_reg(int first, int last, int step);
    return {8'd0, step[7:0], last[7:0], first[7:0]};
  endfunction

  function automatic int train_rank_of(int lane);
    return (lane / 2) % NR;
  endfunction

  function automatic int train_channel_of(int lane);
    return lane / (2 * NR);
  endfunction

  function automatic int train_slot_of(int prog);
    case (prog)
      0: return `FMP_SLOT_TRAIN_WRLVL;
      1: return `FMP_SLOT_TRAIN_RGATE;
      3: return `FMP_SLOT_TRAIN_WRITE;
      default: return `FMP_SLOT_TRAIN_READ;
    endcase
  endfunction

  function automatic void train_note(string message);
    if (train_monitor_error == "") train_monitor_error = message;
    if (train_trace) $display("train %0d: %s", cyc, message);
  endfunction

  function automatic logic [71:0] train_phy_word(int lane, int group);
    return phy.code_rf[lane][group];
  endfunction

  // the point the PHY holds for a rank when its sequence starts
  function automatic void train_point_at(int slot, int rank, output int delay, output int vref);
    logic [71:0] word;
    int lane_delay;
    int lane_vref;
    int swept_group;
    int swept_code;
    delay = -1;
    vref = -1;
    swept_group = slot == `FMP_SLOT_TRAIN_WRITE ? 1 : (slot == `FMP_SLOT_TRAIN_READ ? 0 : 2);
    swept_code = slot == `FMP_SLOT_TRAIN_WRLVL ? `FMP_BYTE_WRLVL : `FMP_BYTE_RGATE_FINE;
    for (int l = 0; l < train_lane_count(); l++) begin
      if (train_rank_of(l) != rank) continue;
      for (int g = 0; g < 3; g++) begin
        word = train_phy_word(l, g);
        if (!train_ref.taking[l]) begin
          if ((word & ~(g == 2 ? train_byte_ignore : 72'd0)) !== (train_phy_before[l][g] & ~(g == 2 ? train_byte_ignore : 72'd0)))
            train_note($sformatf("lane %0d not taking part: group %0d at the PHY %h, before %h", l, g, word,
                                 train_phy_before[l][g]));
          continue;
        end
        if (g == swept_group) begin
          if (g == 2) begin
            lane_delay = int'(word[8*swept_code+:8]);
            for (int k = 0; k < 9; k++)
              if (k != swept_code && train_byte_ignore[8*k] == 1'b0 && word[8*k+:8] !== train_phy_before[l][2][8*k+:8])
                train_note($sformatf("lane %0d BYTE code %0d moved during the sweep", l, k));
          end else begin
            lane_delay = int'(word[7:0]);
            for (int k = 1; k < 9; k++)
              if (int'(word[8*k+:8]) != lane_delay)
                train_note($sformatf("lane %0d group %0d codes differ at a point: %h", l, g, word));
          end
          if (delay >= 0 && lane_delay != delay)
            train_note($sformatf("lane %0d at point %0d while another lane is at %0d", l, lane_delay, delay));
          delay = lane_delay;
        end else if (g == 2 && train_program == 2) begin
          lane_vref = int'(word[8*`FMP_BYTE_RD_VREF+:8]);
          if (vref >= 0 && lane_vref != vref)
            train_note($sformatf("lane %0d read VREF %0d while another lane has %0d", l, lane_vref, vref));
          vref = lane_vref;
          for (int k = 0; k < 9; k++)
            if (k != `FMP_BYTE_RD_VREF && train_byte_ignore[8*k] == 1'b0 && word[8*k+:8] !== train_phy_before[l][2][8*k+:8])
              train_note($sformatf("lane %0d BYTE code %0d moved during the read sweep", l, k));
        end else if ((word & ~(g == 2 ? train_byte_ignore : 72'd0)) !== (train_phy_before[l][g] & ~(g == 2 ? train_byte_ignore : 72'd0))) begin
          train_note($sformatf("lane %0d group %0d changed during the sweep of slot %0d: %h", l, g, slot, word));
        end
      end
      if (train_program == 3 && train_ref.taking[l]) begin
        lane_vref = int'(phy.mode_reg[train_channel_of(l)][rank][TRAIN_VREF_MR]);
        if (vref >= 0 && lane_vref != vref)
          train_note($sformatf("DRAM VREF %0d on channel %0d rank %0d while another has %0d", lane_vref,
                               train_channel_of(l), rank, vref));
        vref = lane_vref;
      end
    end
  endfunction

  // commands of the training slots, beats of a running program, phymstr requests
  always @(posedge clk) begin : train_monitor
    logic [63:0] word;
    int op;
    int mr;
    int slot;
    train_event_t entry;
    if (!rst_n) begin
      train_phymstr_prev <= 1'b0;
    end else if (train_monitor_on) begin
      train_phymstr_prev <= dfi_phymstr_req;
      if (dfi_phymstr_req && !train_phymstr_prev) train_phymstr_raised++;
      if (m_code_valid) begin
        if (train_active) begin
          train_beats++;
          if (dfi_phymstr_req && dfi_phymstr_ack) train_window_beats++;
          if (train_first_cycle < 0) train_first_cycle = cyc;
          train_last_cycle = cyc;
        end else begin
          train_stray_beats++;
        end
        if (train_trace)
          $display("train %0d: beat ch %0d rank %0d byte %0d group %0d %h", cyc, m_code_channel, m_code_rank,
                   m_code_byte, m_code_group, m_code_data);
      end
      if (m_cmd_valid[train_lowest_ch]) begin
        word = m_cmd_data[train_lowest_ch*`FMP_CMD_W+:`FMP_CMD_W];
        op = int'(word[ENC_OP_LSB+:ENC_OP_W]);
        mr = int'(word[ENC_MR_ADDR_LSB+:8]);
        slot = -1;
        if (op == int'(ENC_NOP) && mr >= 3 && mr <= 6) slot = mr;
        if (op == int'(ENC_MRW) && mr == TRAIN_VREF_MR) slot = 7;
        if (op == int'(ENC_MRR) && mr == TRAIN_VREF_MR) slot = 8;
        if (slot >= 0) begin
          entry.slot = slot;
          entry.rank = NR > 1 ? int'(word[ENC_RANK_BIT]) : 0;
          entry.delay = -1;
          entry.vref = -1;
          entry.cycle = cyc;
          if (slot >= 3 && slot <= 6) train_point_at(slot, entry.rank, entry.delay, entry.vref);
          if (slot == 7) entry.vref = int'(word[ENC_MR_DATA_LSB+:8]);
          train_events.push_back(entry);
          if (!train_active) train_stray_commands++;
          if (train_first_cycle < 0) train_first_cycle = cyc;
          train_last_cycle = cyc;
          if (train_trace)
            $display("train %0d: slot %0d rank %0d delay %0d vref %0d", cyc, slot, entry.rank, entry.delay,
                     entry.vref);
        end
      end
    end
  end

  // the sequences a program plays, in order
  function automatic void train_expected_events(bit aborted, ref train_event_t list[$]);
    train_event_t entry;
    bit rank_taking[2];
    list.delete();
    entry.cycle = 0;
    for (int r = 0; r < 2; r++) begin
      rank_taking[r] = 1'b0;
      for (int l = 0; l < train_lane_count(); l++) if (train_ref.taking[l] && train_rank_of(l) == r) rank_taking[r] = 1'b1;
    end
    if (train_program == 3)
      for (int r = 0; r < NR; r++) begin
        entry.slot = 8;
        entry.rank = r;
        entry.delay = -1;
        entry.vref = -1;
        list.push_back(entry);
      end
    for (int vi = 0; vi < (train_ref.is_2d() ? train_ref.vref_points.size() : 1); vi++) begin
      if (train_program == 3)
        for (int r = 0; r < NR; r++) begin
          entry.slot = 7;
          entry.rank = r;
          entry.delay = -1;
          entry.vref = train_ref.vref_points[vi];
          list.push_back(entry);
        end
      foreach (train_ref.delay_points[di])
        for (int r = 0; r < NR; r++) begin
          entry.slot = train_slot_of(train_program);
          entry.rank = r;
          entry.delay = rank_taking[r] ? train_ref.delay_points[di] : -1;
          entry.vref = -1;
          if (train_program >= 2 && train_program <= 3 && rank_taking[r]) entry.vref = train_ref.vref_points[vi];
          list.push_back(entry);
        end
    end
  endfunction

  function automatic string train_event_text(train_event_t entry);
    return $sformatf("slot %0d rank %0d delay %0d vref %0d", entry.slot, entry.rank, entry.delay, entry.vref);
  endfunction

  // rank width that edge noise can take off the chosen DRAM VREF against the best point, as in the results
  function automatic int train_vref_slack();
    int samples;
    if (train_sigma <= 0.0) return 0;
    samples = noise_samples(train_program);
    return 2 * (noise_inward(train_sigma, samples) + noise_outward(train_sigma, samples));
  endfunction

  // DRAM VREF of a rank's restore: the reference's point, or under edge noise any sweep point of a trained
  // rank whose noise-free width is within the slack of the best point's
  function automatic bit train_restore_vref_ok(int rank, int vref);
    int index;
    int best;
    bit trained;
    if (vref == train_ref.rank_vref[rank]) return 1'b1;
    if (train_vref_slack() == 0 || train_ref.aborted || !train_ref.started) return 1'b0;
    trained = 1'b0;
    for (int l = 0; l < train_lane_count(); l++)
      if (train_ref.taking[l] && train_rank_of(l) == rank && !train_ref.lane_failed[l]) trained = 1'b1;
    if (!trained) return 1'b0;
    index = -1;
    foreach (train_ref.vref_points[i]) if (train_ref.vref_points[i] == vref) index = i;
    if (index < 0) return 1'b0;
    best = 0;
    foreach (train_ref.vref_points[i]) if (noise_rank_width(i, rank) > best) best = noise_rank_width(i, rank);
    return noise_rank_width(index, rank) >= best - train_vref_slack();
  endfunction

  // observed sequences against the grid; an aborted program shows a prefix and then its restore
  task automatic train_check_events(bit aborted);
    train_event_t expected[$];
    int sweep;
    int restore_first;
    train_expected_events(aborted, expected);
    sweep = train_events.size();
    restore_first = train_events.size();
    if (train_program == 3) begin
      restore_first = train_events.size() - NR;
      if (restore_first < 0) restore_first = 0;
      sweep = restore_first;
      for (int i = restore_first; i < train_events.size(); i++)
        if (train_events[i].slot != 7 || train_events[i].rank != i - restore_first ||
            !train_restore_vref_ok(i - restore_first, train_events[i].vref))
          test_fail($sformatf("restore sequence %0d: %s, expected slot 7 rank %0d vref %0d%s", i - restore_first,
                              train_event_text(train_events[i]), i - restore_first,
                              train_ref.rank_vref[i-restore_first],
                              train_vref_slack() > 0 ? $sformatf(" or a point at most %0d taps narrower",
                                                                 train_vref_slack()) : ""));
    end
    if (!aborted && sweep != expected.size())
      test_fail($sformatf("%0d sweep sequences played, %0d expected", sweep, expected.size()));
    if (sweep > expected.size()) test_fail($sformatf("%0d sweep sequences played, at most %0d expected", sweep,
                                                     expected.size()));
    for (int i = 0; i < sweep; i++)
      if (train_events[i].slot != expected[i].slot || train_events[i].rank != expected[i].rank ||
          train_events[i].delay != expected[i].delay || train_events[i].vref != expected[i].vref)
        test_fail($sformatf("sequence %0d: %s, expected %s", i, train_event_text(train_events[i]),
                            train_event_text(expected[i])));
    if (train_monitor_error != "") test_fail(train_monitor_error);
  endtask

  // eyes of the PHY and DRAM model, copied into the reference
  task automatic train_draw_eyes(int skew, int half_min);
    int lane_vref;
    int dram_base[2];
    int middle;
    int half;
    for (int r = 0; r < 2; r++) dram_base[r] = 60 + $urandom_range(8, 0);
    phy.train_rd_slope = 4;
    phy.train_wr_slope = 4;
    train_ref.rd_slope = 4;
    train_ref.wr_slope = 4;
    for (int l = 0; l < train_lane_count(); l++) begin
      phy.train_gate_lo[l] = 90 + $urandom_range(10, 0);
      phy.train_gate_hi[l] = phy.train_gate_lo[l] + 20 + $urandom_range(20, 0);
      phy.train_wrlvl_lo[l] = 100 + $urandom_range(20, 0);
      phy.train_wrlvl_hi[l] = phy.train_wrlvl_lo[l] + 16 + $urandom_range(24, 0);
      lane_vref = 56 + $urandom_range(16, 0);
      train_lane_vref[l] = lane_vref;
      for (int k = 0; k < 9; k++) begin
        middle = 128 - skew + $urandom_range(2 * skew, 0);
        half = half_min + $urandom_range(6, 0);
        phy.train_rd_lo[l*9+k] = middle - half;
        phy.train_rd_hi[l*9+k] = middle + half;
        phy.train_rd_best[l*9+k] = lane_vref - 3 + $urandom_range(6, 0);
        middle = 128 - skew + $urandom_range(2 * skew, 0);
        half = half_min + $urandom_range(6, 0);
        phy.train_wr_lo[l*9+k] = middle - half;
        phy.train_wr_hi[l*9+k] = middle + half;
        phy.train_wr_best[l*9+k] = dram_base[train_rank_of(l)] - 3 + $urandom_range(6, 0);
      end
    end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) phy.mode_reg[c][r][TRAIN_VREF_MR] = 8'(dram_base[r] + c);
    train_copy_eyes();
  endtask

  function automatic void train_copy_eyes();
    for (int l = 0; l < train_lane_count(); l++) begin
      train_ref.gate_lo[l] = phy.train_gate_lo[l];
      train_ref.gate_hi[l] = phy.train_gate_hi[l];
      train_ref.wrlvl_lo[l] = phy.train_wrlvl_lo[l];
      train_ref.wrlvl_hi[l] = phy.train_wrlvl_hi[l];
      for (int k = 0; k < 9; k++) begin
        train_ref.rd_lo[l*9+k] = phy.train_rd_lo[l*9+k];
        train_ref.rd_hi[l*9+k] = phy.train_rd_hi[l*9+k];
        train_ref.rd_best[l*9+k] = phy.train_rd_best[l*9+k];
        train_ref.wr_lo[l*9+k] = phy.train_wr_lo[l*9+k];
        train_ref.wr_hi[l*9+k] = phy.train_wr_hi[l*9+k];
        train_ref.wr_best[l*9+k] = phy.train_wr_best[l*9+k];
      end
    end
  endfunction

  task automatic train_slot(int slot, int start, int length);
    logic [31:0] value;
    value = '0;
    value[`FMP_SLOT_START_LSB+:`FMP_SLOT_START_W] = start[7:0];
    value[`FMP_SLOT_LENGTH_LSB+:`FMP_SLOT_LENGTH_W] = length[15:0];
    apb_write(`FMP_REG_SLOT + 4 * slot, value);
    train_slot_length[slot] = length;
  endtask

  function automatic logic [95:0] train_entry(logic [63:0] word, int wait_cycles, bit last, bit write, bit capture,
                                              int pattern, bit operand, int kind);
    return {13'd0, enc_entry(word, wait_cycles, last, write, capture, pattern, 1'b1, operand, kind)};
  endfunction

  // command table, patterns and slots of every training program and both trackers
  task automatic train_firmware();
    logic [71:0] patterns[5];
    patterns = '{MEAS_PATTERN, TRAIN_PATTERN_1, TRAIN_PATTERN_2, TRAIN_PATTERN_3, TRAIN_PATTERN_4};
    for (int p = 0; p < 5; p++) begin
      meas_ind_write(`FMP_IND_PATTERN, p, {24'd0, patterns[p]});
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++) phy.load_pattern(c, r, p, patterns[p]);
    end

    // read-center and oscillator
    meas_ind_write(`FMP_IND_CMDTAB, 0, train_entry(enc_read(0), MEAS_CAPTURE_GAP - 1, 1'b0, 1'b0, 1'b1, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 1, train_entry(enc_read(0), 0, 1'b1, 1'b0, 1'b1, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 2, train_entry(enc_osc_start(), 0, 1'b1, 1'b0, 1'b0, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 3, train_entry(enc_osc_read(), 0, 1'b1, 1'b0, 1'b1, 0, 1'b0, 2));
    train_slot(`FMP_SLOT_RDC_READ, 0, 40);
    train_slot(`FMP_SLOT_OSC_START, 2, 8);
    train_slot(`FMP_SLOT_OSC_READ, 3, 32);

    // write leveling: write, then read back what was stored
    meas_ind_write(`FMP_IND_CMDTAB, 8, train_entry(enc_word(ENC_NOP, 0, 0, 3, 0), 0, 1'b0, 1'b0, 1'b0, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 9, train_entry(enc_write(3), 2, 1'b0, 1'b1, 1'b0, 3, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 10, train_entry(phy.train_read_stored_word(3), 0, 1'b1, 1'b0, 1'b1, 3, 1'b0, 0));
    train_slot(`FMP_SLOT_TRAIN_WRLVL, 8, TRAIN_SEQ_LENGTH);

    // read gate
    meas_ind_write(`FMP_IND_CMDTAB, 12, train_entry(enc_word(ENC_NOP, 0, 0, 4, 0), 0, 1'b0, 1'b0, 1'b0, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 13, train_entry(enc_read(1), 0, 1'b1, 1'b0, 1'b1, 1, 1'b0, 0));
    train_slot(`FMP_SLOT_TRAIN_RGATE, 12, TRAIN_SEQ_LENGTH);

    // read eye: two captures
    meas_ind_write(`FMP_IND_CMDTAB, 16, train_entry(enc_word(ENC_NOP, 0, 0, 5, 0), 0, 1'b0, 1'b0, 1'b0, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 17, train_entry(enc_read(2), TRAIN_GAP - 1, 1'b0, 1'b0, 1'b1, 2, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 18, train_entry(enc_read(2), 0, 1'b1, 1'b0, 1'b1, 2, 1'b0, 0));
    train_slot(`FMP_SLOT_TRAIN_READ, 16, TRAIN_SEQ_LENGTH);

    // write eye
    meas_ind_write(`FMP_IND_CMDTAB, 20, train_entry(enc_word(ENC_NOP, 0, 0, 6, 0), 0, 1'b0, 1'b0, 1'b0, 0, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 21, train_entry(enc_write(4), 2, 1'b0, 1'b1, 1'b0, 4, 1'b0, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 22, train_entry(phy.train_read_stored_word(4), 0, 1'b1, 1'b0, 1'b1, 4, 1'b0, 0));
    train_slot(`FMP_SLOT_TRAIN_WRITE, 20, TRAIN_SEQ_LENGTH);

    // dram vref write and read
    meas_ind_write(`FMP_IND_CMDTAB, 24, train_entry(enc_mrw(TRAIN_VREF_MR, 0), 0, 1'b1, 1'b0, 1'b0, 0, 1'b1, 0));
    meas_ind_write(`FMP_IND_CMDTAB, 26, train_entry(enc_mrr(TRAIN_VREF_MR), 0, 1'b1, 1'b0, 1'b1, 0, 1'b0, 1));
    train_slot(`FMP_SLOT_VREF_WRITE, 24, 8);
    train_slot(`FMP_SLOT_VREF_READ, 26, TRAIN_VREF_LENGTH);
  endtask

  // codes of a set point: RD and WR at 128, BYTE with the model's gate, leveling and read VREF in the middle
  task automatic train_write_codes(int fsp, bit rd, bit wr, bit byte_group);
    logic [71:0] word;
    for (int l = 0; l < train_lane_count(); l++) begin
      for (int k = 0; k < 9; k++) word[8*k+:8] = 8'd128;
      train_pending[fsp][l][0] = word;
      train_pending[fsp][l][1] = word;
      word[8*`FMP_BYTE_RDQS+:8] = 8'd64;
      word[8*`FMP_BYTE_RGATE_COARSE+:8] = 8'd2;
      word[8*`FMP_BYTE_RGATE_FINE+:8] = 8'((phy.train_gate_lo[l] + phy.train_gate_hi[l]) / 2);
      word[8*`FMP_BYTE_WRLVL+:8] = 8'((phy.train_wrlvl_lo[l] + phy.train_wrlvl_hi[l]) / 2);
      word[8*`FMP_BYTE_WDQ+:8] = 8'd64;
      word[8*`FMP_BYTE_RD_VREF+:8] = 8'(train_lane_vref[l]);
      word[8*`FMP_BYTE_EDGE_OFFSET+:8] = MEAS_EDGE_OFFSET[7:0];
      word[8*`FMP_BYTE_VREF_OFFSET+:8] = 8'h5a;
      word[8*`FMP_BYTE_SPARE+:8] = 8'(l);
      train_pending[fsp][l][2] = word;
      if (rd) code_write(fsp[1:0], l[3:0], `FMP_GROUP_RD, train_pending[fsp][l][0]);
      if (wr) code_write(fsp[1:0], l[3:0], `FMP_GROUP_WR, train_pending[fsp][l][1]);
      if (byte_group) code_write(fsp[1:0], l[3:0], `FMP_GROUP_BYTE, train_pending[fsp][l][2]);
      train_written[fsp][l][0] |= rd;
      train_written[fsp][l][1] |= wr;
      train_written[fsp][l][2] |= byte_group;
    end
  endtask

  function automatic int train_plusarg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // bring the block up with the model's eyes, the firmware and the boot codes; optionally leave initialization
  task automatic train_setup(bit init_done, int skew = 6, int half_min = 18);
    string text;
    train_ref = new(NC, NR);
    train_monitor_on = 1'b1;
    ctrl.phyupd_resp = cfg_phyupd_resp - 1;
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    train_step = train_plusarg("TRAIN_STEP", 1);
    train_lanes = 16'(train_plusarg("TRAIN_LANES", 16'hffff));
    train_ch_en = 4'(train_plusarg("TRAIN_CH_EN", 15));
    if ($value$plusargs("TRAIN_SIGMA=%s", text)) train_sigma = text.atoreal();
    train_lowest_ch = 0;
    while (train_lowest_ch < NC - 1 && !train_ch_en[train_lowest_ch]) train_lowest_ch++;

    phy.train_on = 1'b1;
    phy.edge_sigma = 0.0;
    phy.clear_faults();
    train_draw_eyes(skew, half_min);
    phy.train_sigma = train_sigma;

    meas_write64(`FMP_REG_RANK_MASK, ENC_RANK_MASK);
    meas_write64(`FMP_REG_RANK0_SEL, ENC_RANK0_SEL);
    meas_write64(`FMP_REG_RANK1_SEL, ENC_RANK1_SEL);
    meas_write64(`FMP_REG_OPERAND_MASK, ENC_OPERAND_MASK);
    apb_write(`FMP_REG_OPERAND_SHIFT, ENC_OPERAND_SHIFT);
    train_firmware();

    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b0, 1'b0, 1'b0));
    train_write_codes(train_fsp, 1'b1, 1'b1, 1'b1);
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "initial code stream");
    apb_write(`FMP_REG_ERR_IRQ_EN, MEAS_ERR_ALL);
    if (init_done) train_leave_init();
  endtask

  task automatic train_leave_init(bit rdc_en = 1'b0, bit osc_en = 1'b0);
    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, rdc_en, osc_en));
    meas_wait_dfi_init();
    meas_commit();
  endtask

  // sweep registers of a program, committed
  task automatic train_program_ranges(int prog);
    int first;
    int last;
    case (prog)
      0: begin
        first = 80;
        last = 176;
      end
      1: begin
        first = 72;
        last = 150;
      end
      default: begin
        first = 92;
        last = 164;
      end
    endcase
    train_ref.range_start = first;
    train_ref.range_stop = last;
    train_ref.range_step = train_step;
    train_ref.vref_start = 48;
    train_ref.vref_stop = 80;
    train_ref.vref_step = 8;
    apb_write(`FMP_REG_TRAIN_RANGE, train_sweep_reg(first, last, train_step));
    apb_write(`FMP_REG_TRAIN_VREF, train_sweep_reg(48, 80, 8));
  endtask

  // the reference's view of the program about to start
  function automatic void train_prepare(int prog, logic [15:0] lanes);
    train_program = prog;
    train_ref.select(prog, lanes, train_ch_en & 4'((1 << NC) - 1));
    for (int s = 0; s < 16; s++) train_ref.slot_length[s] = train_slot_length[s];
    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++) begin
        train_ref.saved_word[l][g] = train_pending[train_fsp][l][g];
        train_phy_before[l][g] = phy.code_rf[l][g];
      end
    for (int c = 0; c < NC; c++)
      for (int r = 0; r < NR; r++) train_ref.dram_vref[c][r] = int'(phy.mode_reg[c][r][TRAIN_VREF_MR]);
    train_events.delete();
    train_monitor_error = "";
    train_beats = 0;
    train_window_beats = 0;
    train_first_cycle = -1;
    train_last_cycle = -1;
  endfunction

  task automatic train_start(int prog, logic [15:0] lanes);
    train_active = 1'b1;
    upd_ref_paused = 1'b1;
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(prog, lanes));
  endtask

  // START reads 0 and the sequencer is idle; then the window closes
  task automatic train_wait_end(int limit);
    logic [31:0] value;
    longint start;
    start = cyc;
    forever begin
      apb_read(`FMP_REG_TRAIN_CTRL, value);
      if (!value[`FMP_TRAIN_CTRL_START_LSB]) break;
      if (cyc - start > limit) test_fail($sformatf("training did not end within %0d cycles", limit));
      wait_cycles(64);
    end
    apb_read(`FMP_REG_STATUS, value);
    if (value & `FMP_STATUS_TRAIN_BUSY_MASK) test_fail("STATUS.TRAIN_BUSY high with TRAIN_CTRL.START low");
    for (int i = 0; i < 100000 && dfi_phymstr_req; i++) @(posedge clk);
    wait_cycles(16);
    train_active = 1'b0;
  endtask

  // the restore's words in the update reference, which did not see the training beats
  function automatic void train_sync_update_ref();
    logic [71:0] word;
    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++) begin
        if (!train_ref.taking[l] || !train_ref.result_written[l][g]) continue;
        word = train_ref.word_after(l, g);
        train_pending[train_fsp][l][g] = word;
        train_written[train_fsp][l][g] = 1'b1;
        upd_ref.pending[train_fsp][l][g] = word;
        upd_ref.active[train_fsp][l][g] = word;
        upd_ref.valid[train_fsp][l][g] = 1'b1;
        upd_ref.phy[l][g] = word;
        upd_ref.phy_known[l][g] = 1'b1;
      end
    upd_ref_paused = train_keep_paused;
  endfunction

  function automatic bit train_close(int a, int b, int tolerance);
    return a - b <= tolerance && b - a <= tolerance;
  endfunction

  // TRAIN_ERR, ERR_STATUS, results store, both copies, the PHY and the DRAM VREF against the reference
  task automatic train_check_results(logic [31:0] allowed_errors, bit check_phy = 1'b1);
    logic [31:0] value;
    logic [95:0] entry;
    logic [71:0] word;
    logic [71:0] expected;
    int tolerance;
    int design_left;
    int design_right;
    tolerance = train_sigma > 0.0 ? 1 : 0;

    apb_read(`FMP_REG_TRAIN_ERR, value);
    if (value[15:0] !== train_ref.train_err)
      test_fail($sformatf("TRAIN_ERR 0x%04h, expected 0x%04h", value[15:0], train_ref.train_err));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value[`FMP_ERR_TRAIN] !== train_ref.err_train)
      test_fail($sformatf("ERR_STATUS.TRAIN %0d, expected %0d", value[`FMP_ERR_TRAIN], train_ref.err_train));
    if ((value & ~allowed_errors & ~(32'h1 << `FMP_ERR_TRAIN)) != 0)
      test_fail($sformatf("unexpected ERR_STATUS 0x%04h", value));

    for (int l = 0; l < train_lane_count(); l++) begin
      if (train_trace && train_ref.taking[l]) $display("train: reference %s", train_ref.describe(l));
      if (!train_ref.taking[l] || !train_ref.started) continue;
      for (int k = 0; k < 3; k++) begin
        meas_ind_read(`FMP_IND_RESULTS, train_fsp * 64 + l * 4 + k, entry);
        if (k == 2 || tolerance == 0) begin
          if (entry[71:0] !== train_ref.results_entry[l][k])
            test_fail($sformatf("results store lane %0d word %0d: %h, expected %h", l, k, entry[71:0],
                                train_ref.results_entry[l][k]));
        end else begin
          for (int b = 0; b < 9; b++)
            if (!train_close(int'(entry[8*b+:8]), int'(train_ref.results_entry[l][k][8*b+:8]), tolerance))
              test_fail($sformatf("results store lane %0d word %0d bit %0d: %0d, expected %0d within one tap", l, k,
                                  b, entry[8*b+:8], train_ref.results_entry[l][k][8*b+:8]));
        end
      end
    end

    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++) begin
        expected = train_ref.word_after(l, g);
        if (!train_written[train_fsp][l][g] && !(train_ref.taking[l] && train_ref.result_written[l][g])) continue;
        for (int copy = 0; copy < 3; copy++) begin
          if (copy < 2) code_read(train_fsp[1:0], l[3:0], g[1:0], copy == 1, word);
          else if (check_phy) word = phy.code_rf[l][g];
          else continue;
          if (g == 2) begin
            word = word & ~train_byte_ignore;
            expected = expected & ~train_byte_ignore;
          end
          if (tolerance == 0 || !train_ref.taking[l] || !train_ref.result_written[l][g]) begin
            if (word !== expected)
              test_fail($sformatf("%s lane %0d group %0d: %h, expected %h", copy == 0 ? "pending" :
                                  copy == 1 ? "active" : "PHY", l, g, word, expected));
          end else begin
            for (int k = 0; k < 9; k++)
              if (!train_close(int'(word[8*k+:8]), int'(expected[8*k+:8]), tolerance))
                test_fail($sformatf("%s lane %0d group %0d code %0d: %0d, expected %0d within one tap",
                                    copy == 0 ? "pending" : copy == 1 ? "active" : "PHY", l, g, k, word[8*k+:8],
                                    expected[8*k+:8]));
          end
        end
      end

    if (train_program == 3 && train_ref.taking_count() > 0)
      for (int c = 0; c < NC; c++)
        for (int r = 0; r < NR; r++) begin
          value = train_ch_en[c] && train_ref.started ? train_ref.rank_vref[r] : train_ref.dram_vref[c][r];
          if (int'(phy.mode_reg[c][r][TRAIN_VREF_MR]) != int'(value))
            test_fail($sformatf("DRAM VREF channel %0d rank %0d: %0d, expected %0d", c, r,
                                phy.mode_reg[c][r][TRAIN_VREF_MR], value));
        end
  endtask

  // code-bus beats of one program
  function automatic int train_expected_beats();
    int beats;
    int points;
    int lanes;
    lanes = train_ref.taking_count();
    points = train_ref.delay_points.size() * (train_ref.is_2d() ? train_ref.vref_points.size() : 1);
    beats = points * lanes + lanes;
    if (train_program == 2) beats += train_ref.vref_points.size() * lanes + lanes;
    return beats;
  endfunction

  task automatic train_finish();
    logic [31:0] value;
    if (phy.unknown_commands > 0) test_fail($sformatf("%0d commands the DRAM could not decode", phy.unknown_commands));
    if (phy.command_collisions > 0) test_fail("injected and controller commands in the same cycle");
    if (phy.write_errors > 0) test_fail("write data mismatches at the DRAM");
    if (train_stray_commands > 0) test_fail($sformatf("%0d training commands while no program ran", train_stray_commands));
    apb_read(`FMP_REG_STATUS, value);
    if (value & `FMP_STATUS_TRAIN_BUSY_MASK) test_fail("STATUS.TRAIN_BUSY still high at the end");
  endtask

  // one program, before INIT_DONE or in a phymstr window, checked against the reference
  task automatic train_program_test(int prog);
    bit in_phymstr;
    int cost;
    logic [31:0] value;
    in_phymstr = $test$plusargs("TRAIN_PHYMSTR");
    set_watchdog(400000);
    train_setup(in_phymstr);
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    cost = train_ref.cost();
    if (in_phymstr) begin
      apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256 > 65535 ? 65535 : cost + 256);
      apb_write(`FMP_REG_T_PHYMSTR_RESP, 64);
    end
    meas_commit();
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    train_ref.run();
    if (train_ref.train_err != 0) test_fail($sformatf("reference: lanes 0x%04h fail with open eyes", train_ref.train_err));
    $display("train: program %0d, %0d lanes, %0d delay points, %0d vref points, cost %0d cycles, %s", prog,
             train_ref.taking_count(), train_ref.delay_points.size(), train_ref.vref_points.size(), cost,
             in_phymstr ? "phymstr window" : "initialization");
    train_start(prog, train_lanes);
    train_wait_end(4 * cost + 20000);
    $display("RESULT train_program%0d_cycles %0d", prog, train_last_cycle - train_first_cycle + 1);
    $display("train: %0d sequences, %0d beats, run %0d cycles against a cost of %0d", train_events.size(), train_beats,
             train_last_cycle - train_first_cycle + 1, cost);
    train_check_events(1'b0);
    if (train_last_cycle - train_first_cycle + 1 > cost)
      test_fail($sformatf("program ran %0d cycles, its cost is %0d", train_last_cycle - train_first_cycle + 1, cost));
    if (in_phymstr) begin
      if (train_window_beats != train_expected_beats())
        test_fail($sformatf("%0d beats in the phymstr window, %0d expected", train_window_beats, train_expected_beats()));
      if (train_phymstr_raised != 1) test_fail($sformatf("%0d phymstr requests for one program", train_phymstr_raised));
    end else if (train_beats != train_expected_beats()) begin
      test_fail($sformatf("%0d beats while the program ran, %0d expected", train_beats, train_expected_beats()));
    end
    train_check_results('0);
    train_sync_update_ref();
    if (in_phymstr) begin
      apb_read(`FMP_REG_LANE_STATE, value);
      if (value != 0) test_fail($sformatf("LANE_STATE 0x%08h after the restore", value));
    end else begin
      apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b1, 1'b0, 1'b0));
      meas_wait_dfi_init();
      wait_cycles(200);
      upd_ref.check_delivered("after INIT_DONE");
    end
    train_finish();
  endtask

  // a bit with a closed eye: its lane fails, keeps its saved codes, the others train
  task automatic train_closed_eye();
    int lane;
    int bit_index;
    int prog;
    set_watchdog(400000);
    train_setup(1'b1);
    prog = train_plusarg("TRAIN_PROGRAM", 2);
    lane = $urandom_range(train_lane_count() - 1, 0);
    bit_index = $urandom_range(8, 0);
    if (prog == 3) begin
      phy.train_wr_lo[lane*9+bit_index] = 200;
      phy.train_wr_hi[lane*9+bit_index] = 199;
    end else begin
      phy.train_rd_lo[lane*9+bit_index] = 200;
      phy.train_rd_hi[lane*9+bit_index] = 199;
    end
    train_copy_eyes();
    $display("train: lane %0d bit %0d closed, program %0d", lane, bit_index, prog);
    train_program_ranges(prog);
    train_prepare(prog, 16'hffff);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 256);
    meas_commit();
    train_ref.run();
    if (!train_ref.lane_failed[lane]) test_fail("reference: the closed lane did not fail");
    train_start(prog, 16'hffff);
    train_wait_end(4 * train_ref.cost() + 20000);
    train_check_events(1'b0);
    train_check_results('0);
    wait_cycles(2);
    if (!irq) test_fail("irq low with ERR_STATUS.TRAIN set and enabled");
    train_sync_update_ref();
    train_finish();
  endtask

  // wait until the sweep has played a share of its sequences
  task automatic train_wait_sequences(int count, int limit);
    longint start;
    start = cyc;
    while (train_events.size() < count) begin
      if (cyc - start > limit) test_fail($sformatf("%0d training sequences not seen within %0d cycles", count, limit));
      @(posedge clk);
    end
  endtask

  // the PHY holds the saved words of every taking lane
  task automatic train_check_phy_saved(string when);
    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++)
        if (phy.code_rf[l][g] !== train_phy_before[l][g])
          test_fail($sformatf("%s: PHY lane %0d group %0d %h, before the program %h", when, l, g, phy.code_rf[l][g],
                              train_phy_before[l][g]));
  endtask

  // a read return lost in the middle of the sweep
  task automatic train_abort_readfail();
    int prog;
    set_watchdog(400000);
    train_setup(1'b1);
    prog = train_plusarg("TRAIN_PROGRAM", 3);
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 256);
    meas_commit();
    train_ref.abort();
    train_start(prog, train_lanes);
    train_wait_sequences(train_ref.sequences(train_slot_of(prog)) * NR / 2, 200000);
    phy.drop_next[train_lowest_ch] = 1;
    train_wait_end(4 * train_ref.cost() + 20000);
    $display("train: aborted after %0d sequences", train_events.size());
    train_check_events(1'b1);
    train_check_phy_saved("after the abort");
    train_check_results(32'h1 << `FMP_ERR_RD_RETURN);
    train_sync_update_ref();
    train_finish();
  endtask

  // reset in the middle of a sweep: nothing of the program is used afterwards
  task automatic train_abort_reset();
    int prog;
    int beats;
    int commands;
    logic [31:0] value;
    set_watchdog(400000);
    train_setup(1'b1);
    prog = train_plusarg("TRAIN_PROGRAM", 2);
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 256);
    meas_commit();
    train_start(prog, train_lanes);
    train_wait_sequences(train_ref.sequences(train_slot_of(prog)) * NR / 3, 200000);
    wait_cycles($urandom_range(20, 0));
    tb_reset(8);
    train_active = 1'b0;
    upd_ref_paused = 1'b0;
    beats = phy.code_beats;
    commands = train_events.size();
    train_phymstr_raised = 0;
    wait_cycles(2000);
    if (phy.code_beats != beats) test_fail($sformatf("%0d code beats after the reset", phy.code_beats - beats));
    if (train_events.size() != commands) test_fail("training commands after the reset");
    if (train_phymstr_raised != 0) test_fail("phymstr raised after the reset");
    apb_read(`FMP_REG_TRAIN_CTRL, value);
    if (value[`FMP_TRAIN_CTRL_START_LSB]) test_fail("TRAIN_CTRL.START set after the reset");
    apb_read(`FMP_REG_STATUS, value);
    if (value & `FMP_STATUS_TRAIN_BUSY_MASK) test_fail("STATUS.TRAIN_BUSY set after the reset");
    apb_read(`FMP_REG_TRAIN_ERR, value);
    if (value != 0) test_fail($sformatf("TRAIN_ERR 0x%04h after the reset", value));

    // firmware brings the block up again; the PHY then holds its words and no sweep code
    for (int f = 0; f < 4; f++)
      for (int l = 0; l < 16; l++)
        for (int g = 0; g < 3; g++) train_written[f][l][g] = 1'b0;
    train_firmware();
    meas_write64(`FMP_REG_RANK_MASK, ENC_RANK_MASK);
    meas_write64(`FMP_REG_RANK0_SEL, ENC_RANK0_SEL);
    meas_write64(`FMP_REG_RANK1_SEL, ENC_RANK1_SEL);
    meas_write64(`FMP_REG_OPERAND_MASK, ENC_OPERAND_MASK);
    apb_write(`FMP_REG_OPERAND_SHIFT, ENC_OPERAND_SHIFT);
    apb_write(`FMP_REG_CTRL, train_ctrl_reg(1'b0, 1'b0, 1'b0));
    train_write_codes(train_fsp, 1'b1, 1'b1, 1'b1);
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "code stream after the reset");
    train_leave_init();
    wait_cycles(200);
    upd_ref.check_delivered("after the reset");
    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++)
        if (phy.code_rf[l][g] !== train_pending[train_fsp][l][g])
          test_fail($sformatf("PHY lane %0d group %0d %h after the reset, written %h", l, g, phy.code_rf[l][g],
                              train_pending[train_fsp][l][g]));
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value != 0) test_fail($sformatf("ERR_STATUS 0x%04h after the reset", value));
    train_finish();
  endtask

  // frequency values: 2 maps to set point 0, 3 to set point 1
  task automatic train_freq_map();
    apb_write(`FMP_REG_FREQ_MAP, 32'h0000_0040);
    apb_write(`FMP_REG_FREQ_VALID, 32'h0000_000c);
  endtask

  // a frequency change in the middle of a sweep in a phymstr window
  task automatic train_abort_freq();
    int prog;
    int target;
    logic [71:0] word;
    logic [31:0] value;
    set_watchdog(400000);
    train_setup(1'b0);
    target = NF > 1 ? 1 : 0;
    train_write_codes(target, 1'b1, 1'b1, 1'b1);
    for (int l = 0; l < train_lane_count(); l++) begin
      for (int k = 0; k < 9; k++) word[8*k+:8] = 8'(126 + k % 3);
      code_write(target[1:0], l[3:0], `FMP_GROUP_RD, word);
      train_pending[target][l][0] = word;
    end
    train_freq_map();
    train_leave_init();
    prog = train_plusarg("TRAIN_PROGRAM", 2);
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 256);
    meas_commit();
    train_ref.abort();
    train_start(prog, train_lanes);
    train_wait_sequences(train_ref.sequences(train_slot_of(prog)) * NR / 2, 200000);
    ctrl.init_start_wait = 4000;
    fork
      ctrl.freq_change(5'd3, 40);
    join_none

    // the restore lands before the window closes
    for (int i = 0; i < 200000 && dfi_phymstr_req; i++) @(posedge clk);
    train_check_phy_saved("when the phymstr window closed");
    for (int i = 0; i < 20000 && !(ctrl.freq_busy == 1'b0 && dfi_init_complete); i++) @(posedge clk);
    wait_cycles(64);
    if (ctrl.freq_requests == 0 || ctrl.freq_timeouts != 0) test_fail("the frequency change did not complete");
    train_wait_end(20000);
    train_check_events(1'b1);
    train_check_results((32'h1 << `FMP_ERR_LP_PROTOCOL), 1'b0);
    train_sync_update_ref();
    apb_read(`FMP_REG_STATUS, value);
    if (int'(value[`FMP_STATUS_CUR_FSP_LSB+:2]) != target)
      test_fail($sformatf("current set point %0d after the change, expected %0d", value[`FMP_STATUS_CUR_FSP_LSB+:2],
                          target));
    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++)
        if (phy.code_rf[l][g] !== train_pending[target][l][g])
          test_fail($sformatf("PHY lane %0d group %0d %h after the change, set point %0d holds %h", l, g,
                              phy.code_rf[l][g], target, train_pending[target][l][g]));
    upd_ref.set_current_fsp(target);
    train_finish();
  endtask

  // a program too long for the phymstr window is not started; with room it runs
  task automatic train_no_fit();
    int prog;
    int cost;
    int beats;
    logic [95:0] entry[16][3];
    logic [95:0] now;
    logic [31:0] value;
    set_watchdog(400000);
    train_setup(1'b1);
    prog = train_plusarg("TRAIN_PROGRAM", 4);
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost);
    apb_write(`FMP_REG_T_PHYMSTR_RESP, 64);
    meas_commit();
    ctrl.phymstr_resp = cfg_phymstr_resp - 1;
    for (int l = 0; l < train_lane_count(); l++)
      if (train_ref.taking[l])
        for (int k = 0; k < 3; k++) meas_ind_read(`FMP_IND_RESULTS, train_fsp * 64 + l * 4 + k, entry[l][k]);
    train_ref.not_started();
    beats = phy.code_beats;
    train_start(prog, train_lanes);
    train_wait_end(cost + 20000);
    if (train_events.size() != 0) test_fail($sformatf("%0d training sequences in a window too short", train_events.size()));
    if (phy.code_beats != beats) test_fail($sformatf("%0d code beats for a program that does not fit", phy.code_beats - beats));
    if (train_phymstr_raised == 0) test_fail("no phymstr request for the program");
    for (int l = 0; l < train_lane_count(); l++)
      if (train_ref.taking[l])
        for (int k = 0; k < 3; k++) begin
          meas_ind_read(`FMP_IND_RESULTS, train_fsp * 64 + l * 4 + k, now);
          if (now !== entry[l][k]) test_fail($sformatf("results store lane %0d word %0d changed", l, k));
        end
    train_check_results('0);
    train_sync_update_ref();

    // the same program with room for it
    apb_write(`FMP_REG_TRAIN_ERR, 32'hffff);
    apb_write(`FMP_REG_ERR_STATUS, MEAS_ERR_ALL);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 96);
    meas_commit();
    train_prepare(prog, train_lanes);
    train_ref.run();
    train_phymstr_raised = 0;
    train_start(prog, train_lanes);
    train_wait_end(4 * cost + 20000);
    train_check_events(1'b0);
    train_check_results('0);
    train_sync_update_ref();
    apb_read(`FMP_REG_LANE_STATE, value);
    if (value != 0) test_fail($sformatf("LANE_STATE 0x%08h after the restore", value));
    train_finish();
  endtask

  // a START that is refused at once: no phymstr, no command, no beat
  task automatic train_refused_case(string what, int prog, logic [15:0] lanes, bit expect_error);
    int beats;
    logic [31:0] value;
    train_prepare(prog, lanes);
    train_ref.not_started();
    if (!expect_error) begin
      train_ref.train_err = '0;
      train_ref.err_train = 1'b0;
    end
    beats = phy.code_beats;
    train_phymstr_raised = 0;
    train_start(prog, lanes);
    wait_cycles(8);
    apb_read(`FMP_REG_TRAIN_CTRL, value);
    if (value[`FMP_TRAIN_CTRL_START_LSB]) test_fail($sformatf("%s: START still reads 1", what));
    wait_cycles(2000);
    train_active = 1'b0;
    if (train_phymstr_raised != 0) test_fail($sformatf("%s: phymstr raised", what));
    if (train_events.size() != 0) test_fail($sformatf("%s: training commands", what));
    if (phy.code_beats != beats) test_fail($sformatf("%s: code beats", what));
    train_check_results('0);
    apb_write(`FMP_REG_TRAIN_ERR, 32'hffff);
    apb_write(`FMP_REG_ERR_STATUS, MEAS_ERR_ALL);
    upd_ref_paused = 1'b0;
  endtask

  task automatic train_refused();
    logic [15:0] absent;
    logic [95:0] data;
    logic [95:0] entry;
    logic [31:0] value;
    int cost;
    set_watchdog(600000);
    train_setup(1'b1);
    train_program_ranges(4);
    for (int prog = 6; prog < 8; prog++) train_refused_case($sformatf("PROGRAM %0d", prog), prog, train_lanes, 1'b1);
    train_slot(`FMP_SLOT_TRAIN_READ, 16, 0);
    train_refused_case("slot 5 of length zero", 4, train_lanes, 1'b1);
    train_slot(`FMP_SLOT_TRAIN_READ, 16, TRAIN_SEQ_LENGTH);
    train_slot(`FMP_SLOT_VREF_READ, 26, 0);
    train_refused_case("slot 8 of length zero", 3, train_lanes, 1'b1);
    train_slot(`FMP_SLOT_VREF_READ, 26, TRAIN_VREF_LENGTH);

    // program 5 with one of its slots empty, reported at the channel's rank 0 byte 0 lane alone
    for (int empty = `FMP_SLOT_CA_ENTER; empty <= `FMP_SLOT_CA_EXIT; empty++) begin
      for (int slot = `FMP_SLOT_CA_ENTER; slot <= `FMP_SLOT_CA_EXIT; slot++) train_slot(slot, 16, slot == empty ? 0 : 8);
      train_refused_case($sformatf("program 5, slot %0d of length zero", empty), int'(`FMP_TRAIN_CA), 16'h0162, 1'b1);
    end
    for (int slot = `FMP_SLOT_CA_ENTER; slot <= `FMP_SLOT_CA_EXIT; slot++) train_slot(slot, 0, 0);
    train_refused_case("no lane", 4, 16'h0000, 1'b0);
    absent = ~16'((1 << train_lane_count()) - 1);
    if (absent != 0) train_refused_case("only absent lanes", 4, absent, 1'b0);

    // while a program runs: START ignored, table and pattern writes refused
    train_prepare(4, train_lanes);
    cost = train_ref.cost();
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, cost + 256);
    meas_commit();
    train_ref.run();
    train_phymstr_raised = 0;
    train_start(4, train_lanes);
    train_wait_sequences(4, 100000);
    apb_read(`FMP_REG_STATUS, value);
    if (!(value & `FMP_STATUS_TRAIN_BUSY_MASK)) test_fail("STATUS.TRAIN_BUSY low while the program runs");
    apb_write(`FMP_REG_TRAIN_CTRL, train_ctrl_word(6, train_lanes));
    meas_ind_read(`FMP_IND_CMDTAB, 16, entry);
    meas_ind_write(`FMP_IND_CMDTAB, 16, '0, 1'b1);
    meas_ind_write(`FMP_IND_PATTERN, 2, '0, 1'b1);
    meas_ind_read(`FMP_IND_CMDTAB, 16, data);
    if (data !== entry) test_fail("command entry changed by a write refused while training runs");
    meas_ind_read(`FMP_IND_PATTERN, 2, data);
    if (data[71:0] !== TRAIN_PATTERN_2) test_fail("pattern changed by a write refused while training runs");
    train_wait_end(4 * cost + 20000);
    wait_cycles(3000);
    if (train_phymstr_raised != 1) test_fail($sformatf("%0d phymstr requests, the START while running started another",
                                                       train_phymstr_raised));
    train_check_events(1'b0);
    train_check_results('0);
    train_sync_update_ref();
    meas_ind_write(`FMP_IND_PATTERN, 2, {24'd0, TRAIN_PATTERN_2});
    train_finish();
  endtask

  // training an untrained set point before INIT_DONE, then a frequency change to it
  task automatic train_fsp_switch_init();
    int target;
    logic [31:0] value;
    set_watchdog(400000);
    target = NF - 1;
    train_setup(1'b0);
    train_freq_map();
    apb_write(`FMP_REG_FREQ_MAP, 32'(target) << 6);

    // the update reference follows one set point, so it stays out of this test
    upd_ref_paused = 1'b1;
    upd_ref.reset_all();

    // switch to the untrained set point and give it everything but its RD codes
    apb_write(`FMP_REG_FSP_SWITCH, target | `FMP_FSP_SWITCH_GO_MASK);
    meas_wait_reg(`FMP_REG_FSP_SWITCH, `FMP_FSP_SWITCH_GO_MASK, 32'h0, 20000, "FSP_SWITCH.GO done");
    apb_read(`FMP_REG_STATUS, value);
    if (int'(value[`FMP_STATUS_CUR_FSP_LSB+:2]) != target)
      test_fail($sformatf("current set point %0d after the switch", value[`FMP_STATUS_CUR_FSP_LSB+:2]));
    upd_ref.set_current_fsp(target);
    train_fsp = target;
    train_write_codes(target, 1'b0, 1'b1, 1'b1);
    upd_ref.reset_all();
    wait_cycles(64);
    meas_wait_reg(`FMP_REG_LANE_STATE, 32'hffff_ffff, 32'h0, 20000, "stream of the new set point");
    apb_read(`FMP_REG_STATUS, value);
    if (value[`FMP_STATUS_FSP_VALID_LSB+target]) test_fail("record valid before training");

    // read 2D fills RD and BYTE of every lane
    train_program_ranges(2);
    train_prepare(2, 16'hffff);
    meas_commit();
    train_ref.run();
    if (train_ref.train_err != 0) test_fail("reference: a lane fails in the switch test");
    train_start(2, 16'hffff);
    train_wait_end(4 * train_ref.cost() + 20000);
    train_check_events(1'b0);
    train_check_results('0);
    upd_ref_paused = 1'b1;
    for (int l = 0; l < train_lane_count(); l++) begin
      train_pending[target][l][0] = train_ref.word_after(l, 0);
      train_pending[target][l][2] = train_ref.word_after(l, 2);
    end
    apb_read(`FMP_REG_STATUS, value);
    if (!value[`FMP_STATUS_FSP_VALID_LSB+target]) test_fail("record of the trained set point not valid");

    // back to the boot set point, out of initialization, and a change to the trained one
    train_fsp = 0;
    apb_write(`FMP_REG_FSP_SWITCH, 0 | `FMP_FSP_SWITCH_GO_MASK);
    meas_wait_reg(`FMP_REG_FSP_SWITCH, `FMP_FSP_SWITCH_GO_MASK, 32'h0, 20000, "FSP_SWITCH.GO done");
    train_leave_init();
    fork
      ctrl.freq_change(5'd3, 40);
    join_none
    wait_cycles(4);
    for (int i = 0; i < 20000 && (ctrl.freq_busy || !dfi_init_complete); i++) @(posedge clk);
    wait_cycles(64);
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value[`FMP_ERR_FSP_INVALID]) test_fail("frequency change refused: record not valid");
    apb_read(`FMP_REG_STATUS, value);
    if (int'(value[`FMP_STATUS_CUR_FSP_LSB+:2]) != target)
      test_fail($sformatf("current set point %0d after the change, expected %0d", value[`FMP_STATUS_CUR_FSP_LSB+:2],
                          target));
    for (int l = 0; l < train_lane_count(); l++)
      for (int g = 0; g < 3; g++)
        if (phy.code_rf[l][g] !== train_pending[target][l][g])
          test_fail($sformatf("PHY lane %0d group %0d %h after the change, trained record %h", l, g, phy.code_rf[l][g],
                              train_pending[target][l][g]));
    train_finish();
  endtask

  // retraining in a phymstr window while both trackers run
  task automatic train_retrain_phymstr();
    int prog;
    int reads;
    int osc_reads;
    logic [31:0] value;
    set_watchdog(600000);
    train_setup(1'b0, 2, 22);
    apb_write(`FMP_REG_OSC_RUN, 32'd64);

    // the oscillator tracker moves BYTE code 4 on its own, and no reference of it runs here
    train_keep_paused = 1'b1;
    upd_ref_paused = 1'b1;
    upd_ref.reset_all();
    train_byte_ignore = 72'hff << (8 * `FMP_BYTE_WDQ);
    train_leave_init(1'b1, 1'b1);
    wait_cycles(20000);
    prog = train_plusarg("TRAIN_PROGRAM", 2);
    train_program_ranges(prog);
    train_prepare(prog, train_lanes);
    apb_write(`FMP_REG_T_PHYMSTR_WINDOW, train_ref.cost() + 512);
    meas_commit();
    train_ref.run();
    train_start(prog, train_lanes);
    train_wait_end(4 * train_ref.cost() + 40000);
    train_check_events(1'b0);
    train_check_results('0);
    train_sync_update_ref();
    reads = phy.reads;
    osc_reads = phy.osc_reads;
    wait_cycles(40000);
    $display("train: %0d reads and %0d oscillator reads after the program", phy.reads - reads, phy.osc_reads - osc_reads);
    if (phy.reads == reads) test_fail("no read-center measurement after the program");
    apb_read(`FMP_REG_ERR_STATUS, value);
    if (value != 0) test_fail($sformatf("ERR_STATUS 0x%04h after retraining", value));
    train_finish();
  endtask

  // the model's eyes against the reference's pass rule, point by point, with no program in the block
  task automatic train_model_ref();
    logic [71:0] data;
    logic [71:0] center;
    logic [71:0] early;
    logic [71:0] late;
    logic [71:0] word;
    int channel;
    int rank;
    int vref;
    int checked;
    int passed;
    bit model_pass;
    set_watchdog(200000);
    train_setup(1'b0);
    for (int prog = 0; prog < 5; prog++) begin
      train_program_ranges(prog);
      train_prepare(prog, 16'hffff);
      void'(train_ref.cost());
      for (int vi = 0; vi < (prog == 2 || prog == 3 ? train_ref.vref_points.size() : 1); vi++)
        foreach (train_ref.delay_points[di]) begin
          vref = prog == 2 || prog == 3 ? train_ref.vref_points[vi] : 0;
          for (int l = 0; l < train_lane_count(); l++) begin
            for (int g = 0; g < 3; g++) phy.code_rf[l][g] = train_pending[train_fsp][l][g];
            case (prog)
              0: phy.code_rf[l][2][8*`FMP_BYTE_WRLVL+:8] = 8'(train_ref.delay_points[di]);
              1: phy.code_rf[l][2][8*`FMP_BYTE_RGATE_FINE+:8] = 8'(train_ref.delay_points[di]);
              2: begin
                phy.code_rf[l][0] = {9{8'(train_ref.delay_points[di])}};
                phy.code_rf[l][2][8*`FMP_BYTE_RD_VREF+:8] = 8'(vref);
              end
              3: phy.code_rf[l][1] = {9{8'(train_ref.delay_points[di])}};
              default: phy.code_rf[l][0] = {9{8'(train_ref.delay_points[di])}};
            endcase
          end
          for (int c = 0; c < NC; c++)
            for (int r = 0; r < NR; r++) begin
              if (prog == 3) phy.mode_reg[c][r][TRAIN_VREF_MR] = 8'(vref);
              else phy.mode_reg[c][r][TRAIN_VREF_MR] = 8'(train_ref.dram_vref[c][r]);
              data = TRAIN_PATTERN_3;
              if (prog == 0 || prog == 3) begin
                phy.train_store(c, r, 5, 1'b1, data);
                phy.train_sample_read(c, r, phy.train_stored[c][r][5], phy.train_stored_bad[c][r][5], center, early,
                                      late);
              end else begin
                phy.train_sample_read(c, r, data, '0, center, early, late);
              end
              for (int y = 0; y < 2; y++)
                for (int k = 0; k < 9; k++) begin
                  model_pass = 1'b1;
                  for (int b = 0; b < 4; b++) if (center[18*b+9*y+k] !== data[18*b+9*y+k]) model_pass = 1'b0;
                  checked++;
                  passed += model_pass;
                  if (model_pass != train_ref.bit_passes(prog, (c * NR + r) * 2 + y, k, train_ref.delay_points[di], vref))
                    test_fail($sformatf("program %0d point %0d vref %0d lane %0d bit %0d: model %0d, reference %0d", prog,
                                        train_ref.delay_points[di], vref, (c * NR + r) * 2 + y, k, model_pass, !model_pass));
                end
            end
        end
    end
    $display("train: %0d bit points agree, %0d passing", checked, passed);
    if (passed == 0 || passed == checked) test_fail("the sweep saw only one outcome");
  endtask

  task automatic run_train_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "train_wrlvl": train_program_test(0);
      "train_rgate": train_program_test(1);
      "train_read_2d": train_program_test(2);
      "train_write_2d": train_program_test(3);
      "train_deskew": train_program_test(4);
      "train_closed_eye": train_closed_eye();
      "train_abort_freq": train_abort_freq();
      "train_abort_reset": train_abort_reset();
      "train_abort_readfail": train_abort_readfail();
      "train_fsp_switch_init": train_fsp_switch_init();
      "train_retrain_phymstr": train_retrain_phymstr();
      "train_no_fit": train_no_fit();
      "train_refused": train_refused();
      "train_model_ref": train_model_ref();
      default: found = 1'b0;
    endcase
  endtask
