`timescale 1ns / 10ps
`include "fmp_defs.vh"

module tb_train_seq_smoke;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int CODES = `FMP_CODES_PER_GROUP;
  localparam int RD_W = `FMP_RD_W;
  localparam int LW = `FMP_SEQ_LEN_W;
  localparam int SEQ_LEN = 14;
  localparam int VREF_LEN = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  // configuration
  logic [NUM_CHANNELS-1:0] cfg_ch_en;
  logic [23:0] cfg_train_range;
  logic [23:0] cfg_train_vref;
  logic [2:0] cfg_train_program;
  logic [`FMP_MAX_LANES-1:0] cfg_train_lanes;
  logic [`FMP_NUM_SLOTS*LW-1:0] cfg_slot_len;
  logic train_start;
  logic [`FMP_FSP_W-1:0] cur_fsp;
  logic init_window;
  logic init_start;

  // window
  wire train_req;
  logic train_go;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  wire train_end;
  wire train_busy;
  wire train_drain_busy;
  wire train_wake;

  // injector
  wire seq_req_valid;
  wire [`FMP_SLOT_W-1:0] seq_req_slot;
  wire seq_req_rank;
  wire [`FMP_OPERAND_W-1:0] seq_req_operand;
  logic seq_req_ready;
  logic seq_done;
  logic seq_ok;
  logic seq_refused;
  logic [NUM_CHANNELS-1:0] ret_valid;
  logic [NUM_CHANNELS*`FMP_REQ_W-1:0] ret_req;
  logic [NUM_CHANNELS-1:0] ret_rank;
  logic [NUM_CHANNELS*`FMP_KIND_W-1:0] ret_kind;
  logic [NUM_CHANNELS*RD_W-1:0] ret_center;
  logic [NUM_CHANNELS*RD_W-1:0] ret_expected;

  // code file
  wire train_rd_valid;
  wire [`FMP_LANE_W-1:0] train_rd_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_rd_group;
  logic train_rd_done;
  logic [`FMP_GROUP_W-1:0] train_rd_data;
  wire train_beat_valid;
  wire [`FMP_LANE_W-1:0] train_beat_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_beat_group;
  wire [`FMP_GROUP_W-1:0] train_beat_data;
  wire train_wr_valid;
  logic train_wr_ready;
  wire [`FMP_FSP_W-1:0] train_wr_fsp;
  wire [`FMP_LANE_W-1:0] train_wr_lane;
  wire [`FMP_GROUP_SEL_W-1:0] train_wr_group;
  wire [`FMP_GROUP_W-1:0] train_wr_data;
  wire train_wr_dirty;

  // results
  logic ind_valid;
  logic ind_write;
  logic [`FMP_IND_TARGET_W-1:0] ind_target;
  logic [`FMP_IND_INDEX_W-1:0] ind_index;
  wire ind_train_done;
  wire [`FMP_IND_DATA_W-1:0] ind_train_rdata;
  wire err_train;
  wire [`FMP_MAX_LANES-1:0] train_err_set;

  fmp_train_seq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ch_en(cfg_ch_en),
      .cfg_train_range(cfg_train_range),
      .cfg_train_vref(cfg_train_vref),
      .cfg_train_program(cfg_train_program),
      .cfg_train_lanes(cfg_train_lanes),
      .cfg_slot_len(cfg_slot_len),
      .train_start(train_start),
      .train_relative(1'b0),
      .cfg_ca_span(8'd4),
      .cfg_ca_step(4'd1),
      .cur_fsp(cur_fsp),
      .init_window(init_window),
      .init_start(init_start),
      .train_req(train_req),
      .train_go(train_go),
      .win_budget(win_budget),
      .train_end(train_end),
      .train_busy(train_busy),
      .train_clean(),
      .train_drain_busy(train_drain_busy),
      .train_wake(train_wake),
      .seq_req_valid(seq_req_valid),
      .seq_req_slot(seq_req_slot),
      .seq_req_rank(seq_req_rank),
      .seq_req_operand(seq_req_operand),
      .seq_req_ready(seq_req_ready),
      .seq_done(seq_done),
      .seq_ok(seq_ok),
      .seq_refused(seq_refused),
      .ret_valid(ret_valid),
      .ret_req(ret_req),
      .ret_rank(ret_rank),
      .ret_kind(ret_kind),
      .ret_center(ret_center),
      .ret_expected(ret_expected),
      .train_rd_valid(train_rd_valid),
      .train_rd_lane(train_rd_lane),
      .train_rd_group(train_rd_group),
      .train_rd_done(train_rd_done),
      .train_rd_data(train_rd_data),
      .train_beat_valid(train_beat_valid),
      .train_beat_lane(train_beat_lane),
      .train_beat_group(train_beat_group),
      .train_beat_data(train_beat_data),
      .train_wr_valid(train_wr_valid),
      .train_wr_ready(train_wr_ready),
      .train_wr_fsp(train_wr_fsp),
      .train_wr_lane(train_wr_lane),
      .train_wr_group(train_wr_group),
      .train_wr_data(train_wr_data),
      .train_wr_dirty(train_wr_dirty),
      .ind_valid(ind_valid),
      .ind_write(ind_write),
      .ind_target(ind_target),
      .ind_index(ind_index),
      .ind_train_done(ind_train_done),
      .ind_train_rdata(ind_train_rdata),
      .err_train(err_train),
      .train_err_set(train_err_set)
  );

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  task automatic tick(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  // ---------------------------------------------------------------- models

  // code file copies and the codes at the PHY
  logic [71:0] pending[NUM_FSP][NUM_LANES][3];
  logic [71:0] active[NUM_FSP][NUM_LANES][3];
  logic [NUM_LANES-1:0] dirty;
  logic [71:0] phy[NUM_LANES][3];
  logic [7:0] dram_vref[NUM_RANKS];

  // eye per bit: center and half width; VREF optimum per lane (read) and per rank (DRAM)
  int eye_center[NUM_LANES][CODES];
  int eye_half[NUM_LANES][CODES];
  int read_vref_best[NUM_LANES];
  int dram_vref_best[NUM_RANKS];

  // run state
  int program_run;
  int fail_sequence;
  int lost_at;
  int abort_at;
  int sequences;
  int end_pulses;
  int beats_outside;
  int refusals;
  logic [NUM_LANES-1:0] err_seen;
  int err_pulses;

  function automatic int lane_rank(int lane);
    return (NUM_RANKS > 1) ? ((lane >> 1) % NUM_RANKS) : 0;
  endfunction

  function automatic int lane_channel(int lane);
    return lane / (NUM_RANKS * 2);
  endfunction

  function automatic int code_of(logic [71:0] word, int k);
    return int'(word[k*8+:8]);
  endfunction

  function automatic int iabs(int value);
    return (value < 0) ? -value : value;
  endfunction

  // pass of one bit for the program, given a code and a VREF
  function automatic bit bit_pass(int prog, int lane, int k, int code, int vref);
    int half;
    int bit_index;
    bit_index = (prog <= 1) ? 0 : k;
    half = eye_half[lane][bit_index];
    if (prog == 2) half = half - iabs(vref - read_vref_best[lane]) / 8;
    if (prog == 3) half = half - iabs(vref - dram_vref_best[lane_rank(lane)]) / 8;
    if (half < 0) return 1'b0;
    return iabs(code - eye_center[lane][bit_index]) <= half;
  endfunction

  // pass of a bit with the codes now at the PHY
  function automatic bit phy_pass(int lane, int k);
    case (program_run)
      0: return bit_pass(0, lane, k, code_of(phy[lane][2], 3), 0);
      1: return bit_pass(1, lane, k, code_of(phy[lane][2], 2), 0);
      2: return bit_pass(2, lane, k, code_of(phy[lane][0], k), code_of(phy[lane][2], 5));
      3: return bit_pass(3, lane, k, code_of(phy[lane][1], k), int'(dram_vref[lane_rank(lane)]));
      default: return bit_pass(4, lane, k, code_of(phy[lane][0], k), 0);
    endcase
  endfunction

  // code file
  int rd_delay;
  always @(posedge clk) begin
    train_rd_done  <= 1'b0;
    train_wr_ready <= 1'b0;
    if (rst_n) begin
      if (train_rd_valid && !train_rd_done) begin
        rd_delay <= rd_delay + 1;
        if (rd_delay == 2) begin
          train_rd_done <= 1'b1;
          train_rd_data <= pending[cur_fsp][train_rd_lane][train_rd_group];
          rd_delay <= 0;
        end
      end
      if (train_wr_valid && !train_wr_ready) begin
        train_wr_ready <= ($urandom_range(0, 2) == 0);
      end
      if (train_wr_valid && train_wr_ready) begin
        pending[train_wr_fsp][train_wr_lane][train_wr_group] <= train_wr_data;
        if (train_wr_dirty) begin
          dirty[train_wr_lane] <= 1'b1;
        end else begin
          active[train_wr_fsp][train_wr_lane][train_wr_group] <= train_wr_data;
        end
      end
      if (train_beat_valid) begin
        phy[train_beat_lane][train_beat_group] <= train_beat_data;
      end
    end
  end

  // arbiter: window, budget and loss
  int budget_left;
  int end_budget;
  bit window_mode;
  int go_delay;
  int go_cycles;
  always @(posedge clk) begin
    if (!rst_n) begin
      train_go  <= 1'b0;
      go_delay  <= 0;
      go_cycles <= 0;
    end else begin
      if (train_req && !train_go && !train_end) begin
        go_delay <= go_delay + 1;
        if (go_delay == 5) begin
          train_go  <= 1'b1;
          go_delay  <= 0;
          go_cycles <= 0;
        end
      end
      if (train_go) begin
        go_cycles <= go_cycles + 1;
        if (lost_at >= 0 && go_cycles == lost_at) train_go <= 1'b0;
      end
      if (train_end) train_go <= 1'b0;
      if (train_go) budget_left <= budget_left - 1;
    end
  end

  always @(*) begin
    if (!window_mode) win_budget = 16'hffff;
    else if (!train_go || budget_left < 0) win_budget = 16'd0;
    else win_budget = budget_left[15:0];
  end

  // frequency change during the sweep
  always @(posedge clk) begin
    if (!rst_n) begin
      init_start <= 1'b0;
    end else if (abort_at >= 0 && train_go && go_cycles == abort_at) begin
      init_start <= 1'b1;
    end else if (!train_busy) begin
      init_start <= 1'b0;
    end
  end

  // injector: ready a cycle after the request, done after the declared length
  int seq_timer;
  bit seq_running;
  int seq_len;
  int seq_slot_run;
  int seq_rank_run;
  logic [71:0] pattern;
  always @(posedge clk) begin
    seq_req_ready <= 1'b0;
    seq_refused <= 1'b0;
    seq_done <= 1'b0;
    seq_ok <= 1'b0;
    ret_valid <= '0;
    if (!rst_n) begin
      seq_running <= 1'b0;
    end else begin
      if (seq_req_valid && !seq_req_ready && !seq_refused && !seq_running) begin
        seq_len = int'(cfg_slot_len[seq_req_slot*LW+:LW]);
        if (!train_go || seq_len == 0 || seq_len > int'(win_budget)) begin
          seq_refused <= 1'b1;
          refusals++;
        end else begin
          seq_req_ready <= 1'b1;
          seq_running <= 1'b1;
          // done as late as the injector may give it: two cycles after the declared length
          seq_timer <= seq_len + 1;
          seq_slot_run <= int'(seq_req_slot);
          seq_rank_run <= int'(seq_req_rank);
          sequences++;
          if (seq_req_slot == `FMP_SLOT_VREF_WRITE) dram_vref[seq_req_rank] <= seq_req_operand[7:0];
        end
      end
      if (seq_running) begin
        seq_timer <= seq_timer - 1;
        if (!train_go) begin
          seq_running <= 1'b0;
          seq_done <= 1'b1;
        end else if (seq_timer == 2) begin
          send_returns();
        end else if (seq_timer == 1) begin
          seq_running <= 1'b0;
          seq_done <= 1'b1;
          seq_ok <= (sequences != fail_sequence);
        end
      end
    end
  end

  task automatic send_returns();
    logic [71:0] center;
    int lane;
    if (seq_slot_run == `FMP_SLOT_VREF_WRITE) return;
    pattern = {$urandom(), $urandom(), $urandom()};
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!cfg_ch_en[ch]) continue;
      center = pattern;
      if (seq_slot_run == `FMP_SLOT_VREF_READ) begin
        center[7:0] = dram_vref[seq_rank_run];
      end else begin
        for (int y = 0; y < 2; y++) begin
          lane = (ch * NUM_RANKS + seq_rank_run) * 2 + y;
          for (int k = 0; k < CODES; k++) begin
            if (!phy_pass(lane, k)) center[18*$urandom_range(0, 3)+9*y+k] ^= 1'b1;
          end
        end
      end
      ret_valid[ch] <= 1'b1;
      ret_req[ch*`FMP_REQ_W+:`FMP_REQ_W] <= `FMP_REQ_TRAIN;
      ret_rank[ch] <= seq_rank_run[0];
      ret_kind[ch*`FMP_KIND_W+:`FMP_KIND_W] <= (seq_slot_run == `FMP_SLOT_VREF_READ) ?
          `FMP_KIND_MODE_REG : `FMP_KIND_PATTERN;
      ret_center[ch*RD_W+:RD_W] <= center;
      ret_expected[ch*RD_W+:RD_W] <= pattern;
    end
  endtask

  // observed pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (train_end) begin
        end_pulses++;
        end_budget = budget_left;
        if (window_mode && budget_left < 0) fail("window used past the cost");
      end
      if (train_beat_valid && !train_go) beats_outside++;
      if (err_train) err_pulses++;
      err_seen <= err_seen | train_err_set[NUM_LANES-1:0];
      if ((|train_err_set) != err_train) fail("err_train and train_err_set disagree");
    end
  end

  // ------------------------------------------------------------- reference

  int exp_left[NUM_LANES][CODES];
  int exp_right[NUM_LANES][CODES];
  bit exp_seen[NUM_LANES][CODES];
  int exp_vref_lane[NUM_LANES];
  int exp_vref_rank[NUM_RANKS];
  bit exp_failed[NUM_LANES];
  logic [NUM_LANES-1:0] taking;
  logic [7:0] saved_dram[NUM_RANKS];

  function automatic int points(logic [23:0] range, output int list[$]);
    int value;
    list.delete();
    value = int'(range[7:0]);
    do begin
      list.push_back(value);
      value += int'(range[23:16]);
    end while (value <= int'(range[15:8]));
    return list.size();
  endfunction

  task automatic reference(input int prog);
    int delay_list[$];
    int vref_list[$];
    int left[NUM_LANES][CODES];
    int right[NUM_LANES][CODES];
    bit seen[NUM_LANES][CODES];
    int lane_min[NUM_LANES];
    int best_lane[NUM_LANES];
    int best_rank[NUM_RANKS];
    int rank_min[NUM_RANKS];
    int width;
    bit pass;
    bit first;
    void'(points(cfg_train_range, delay_list));
    if (prog == 2 || prog == 3) void'(points(cfg_train_vref, vref_list));
    else begin
      vref_list.delete();
      vref_list.push_back(0);
    end
    first = 1'b1;
    foreach (vref_list[vi]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int k = 0; k < CODES; k++) seen[lane][k] = 1'b0;
      end
      foreach (delay_list[di]) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int k = 0; k < CODES; k++) begin
            pass = bit_pass(prog, lane, k, delay_list[di], vref_list[vi]);
            if (pass) begin
              if (!seen[lane][k]) left[lane][k] = delay_list[di];
              right[lane][k] = delay_list[di];
              seen[lane][k]  = 1'b1;
            end
          end
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) rank_min[r] = 1 << 20;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_min[lane] = 1 << 20;
        for (int k = 0; k < CODES; k++) begin
          width = seen[lane][k] ? right[lane][k] - left[lane][k] + 1 : 0;
          if (width < lane_min[lane]) lane_min[lane] = width;
        end
        if (taking[lane] && lane_min[lane] < rank_min[lane_rank(lane)]) begin
          rank_min[lane_rank(lane)] = lane_min[lane];
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit take;
        take = first || (prog == 2 && lane_min[lane] > best_lane[lane]) ||
            (prog == 3 && rank_min[lane_rank(lane)] > best_rank[lane_rank(lane)]);
        if (take) begin
          best_lane[lane] = lane_min[lane];
          exp_vref_lane[lane] = vref_list[vi];
          for (int k = 0; k < CODES; k++) begin
            exp_left[lane][k]  = left[lane][k];
            exp_right[lane][k] = right[lane][k];
            exp_seen[lane][k]  = seen[lane][k];
          end
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (first || rank_min[r] > best_rank[r]) begin
          best_rank[r] = rank_min[r];
          exp_vref_rank[r] = vref_list[vi];
        end
      end
      first = 1'b0;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      exp_failed[lane] = 1'b0;
      for (int k = 0; k < CODES; k++) if (!exp_seen[lane][k]) exp_failed[lane] = 1'b1;
    end
  endtask

  // ------------------------------------------------------------- scenarios

  task automatic setup_eyes();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      read_vref_best[lane] = $urandom_range(20, 100);
      for (int k = 0; k < CODES; k++) begin
        eye_center[lane][k] = $urandom_range(60, 190);
        eye_half[lane][k]   = $urandom_range(6, 20);
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) dram_vref_best[r] = $urandom_range(20, 100);
    // one bit of lane 1 sits between two points, so it never passes
    eye_center[1][(NUM_LANES>2)?4 : 0] = 42 + 3 * $urandom_range(5, 40);
    eye_half[1][(NUM_LANES>2)?4 : 0]   = 0;
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    train_start = 1'b0;
    ind_valid = 1'b0;
    lost_at = -1;
    abort_at = -1;
    fail_sequence = -1;
    tick(3);
    rst_n = 1'b1;
    tick(1);
  endtask

  // read one result word through the indirect port
  task automatic read_result(input int fsp, input int lane, input int word,
                             output logic [71:0] data);
    int waited;
    ind_valid = 1'b1;
    ind_write = 1'b0;
    ind_target = `FMP_IND_RESULTS;
    ind_index = 12'(fsp * 64 + lane * 4 + word);
    waited = 0;
    while (!ind_train_done) begin
      tick(1);
      waited++;
      if (waited > 20) begin
        fail("results read not answered");
        break;
      end
    end
    data = ind_train_rdata[71:0];
    tick(1);
    ind_valid = 1'b0;
    tick(1);
  endtask

  function automatic logic [71:0] replace_codes(logic [71:0] word, logic [8:0] mask,
                                                int value[CODES]);
    for (int k = 0; k < CODES; k++) if (mask[k]) word[k*8+:8] = 8'(value[k]);
    return word;
  endfunction

  // one program, checked against the reference
  // kind: 0 normal, 1 refused, 2 aborted, 3 lost
  task automatic run_program(input int prog, input logic [15:0] lanes, input int kind,
                             input bit in_window, input int budget_offset);
    int waited;
    int fsp;
    int centers[CODES];
    int expected_cost;
    int restore_group[2];
    int restore_count;
    logic [8:0] restore_mask[2];
    logic [71:0] saved[NUM_LANES][3];
    logic [71:0] expected_word;
    logic [71:0] data;
    logic [NUM_LANES-1:0] expected_err;
    logic [7:0] restore_dram[NUM_RANKS];
    int vref_field;
    int delay_list[$];
    int vref_list[$];
    int taking_count;

    program_run = prog;
    fsp = $urandom_range(0, NUM_FSP - 1);
    cur_fsp = 2'(fsp);
    cfg_train_program = 3'(prog);
    cfg_train_lanes = lanes;
    taking = '0;
    taking_count = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      taking[lane] = lanes[lane] & cfg_ch_en[lane_channel(lane)];
      if (taking[lane]) taking_count++;
    end

    // codes before the program
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int g = 0; g < 3; g++) begin
        pending[fsp][lane][g] = {$urandom(), $urandom(), $urandom()};
        active[fsp][lane][g] = pending[fsp][lane][g];
        phy[lane][g] = pending[fsp][lane][g];
        saved[lane][g] = pending[fsp][lane][g];
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      dram_vref[r]  = 8'($urandom_range(0, 127));
      saved_dram[r] = dram_vref[r];
    end
    dirty = '0;

    // cost as the specification defines it
    void'(points(cfg_train_range, delay_list));
    if (prog == 2 || prog == 3) void'(points(cfg_train_vref, vref_list));
    else begin
      vref_list.delete();
      vref_list.push_back(0);
    end
    begin
      int seq_slot;
      int sweep_cost;
      int beats;
      seq_slot = (prog == 0) ? 3 : (prog == 1) ? 4 : (prog == 3) ? 6 : 5;
      sweep_cost = (int'(cfg_slot_len[seq_slot*LW+:LW]) + 3) * delay_list.size() * vref_list.size();
      if (prog == 3) begin
        sweep_cost += (int'(cfg_slot_len[7*LW+:LW]) + 3) * (vref_list.size() + 1);
        sweep_cost += int'(cfg_slot_len[8*LW+:LW]) + 3;
      end
      beats = taking_count * (delay_list.size() * vref_list.size() +
                              ((prog == 2) ? vref_list.size() : 0) + ((prog == 2) ? 2 : 1));
      expected_cost = sweep_cost * NUM_RANKS + beats +
          8 * (delay_list.size() * vref_list.size() + vref_list.size());
    end

    window_mode = in_window;
    init_window = !in_window;
    budget_left = expected_cost + budget_offset;
    sequences = 0;
    end_pulses = 0;
    beats_outside = 0;
    refusals = 0;
    err_seen = '0;
    err_pulses = 0;

    reference(prog);

    // start
    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    waited = 0;
    while (train_busy || train_drain_busy) begin
      tick(1);
      waited++;
      if (waited > 200000) begin
        fail("program did not end");
        break;
      end
    end
    tick(2);

    // expectations
    restore_count = (prog == 2) ? 2 : 1;
    case (prog)
      0: begin
        restore_group[0] = 2;
        restore_mask[0]  = 9'h008;
      end
      1: begin
        restore_group[0] = 2;
        restore_mask[0]  = 9'h004;
      end
      2: begin
        restore_group[0] = 0;
        restore_mask[0]  = 9'h1ff;
        restore_group[1] = 2;
        restore_mask[1]  = 9'h020;
      end
      3: begin
        restore_group[0] = 1;
        restore_mask[0]  = 9'h1ff;
      end
      default: begin
        restore_group[0] = 0;
        restore_mask[0]  = 9'h1ff;
      end
    endcase

    expected_err = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!taking[lane]) continue;
      if (kind != 0 || exp_failed[lane]) expected_err[lane] = 1'b1;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      bit any_pass;
      any_pass = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (taking[lane] && lane_rank(lane) == r && !expected_err[lane]) any_pass = 1'b1;
      end
      restore_dram[r] = any_pass ? 8'(exp_vref_rank[r]) : saved_dram[r];
    end

    if (end_pulses != ((taking_count == 0 || kind == 4) ? 0 : 1))
      fail($sformatf("train_end pulses %0d", end_pulses));
    if (beats_outside != 0) fail("beat without train_go");
    if (err_seen != expected_err) begin
      fail($sformatf("TRAIN_ERR %h, expected %h", err_seen, expected_err));
    end
    if (err_pulses > 1) fail("more than one error pulse");
    if (kind == 0 && refusals != 0) fail("sequence refused in a window that fit");

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int i = 0; i < restore_count; i++) begin
        int g;
        g = restore_group[i];
        if (!taking[lane] || kind == 1 || kind == 4) begin
          expected_word = saved[lane][g];
        end else if (expected_err[lane]) begin
          expected_word = saved[lane][g];
        end else begin
          for (int k = 0; k < CODES; k++) begin
            centers[k] = (g == 2 && restore_mask[i] == 9'h020) ? exp_vref_lane[lane] :
                ((exp_left[lane][(prog <= 1) ? 0 : k] + exp_right[lane][(prog <= 1) ? 0 : k]) >> 1);
          end
          expected_word = replace_codes(saved[lane][g], restore_mask[i], centers);
        end
        if (pending[fsp][lane][g] !== expected_word) begin
          fail($sformatf(
               "prog %0d lane %0d group %0d pending %h, expected %h",
               prog,
               lane,
               g,
               pending[fsp][lane][g],
               expected_word
               ));
        end
        if (kind != 3 && active[fsp][lane][g] !== expected_word) begin
          fail($sformatf(
               "prog %0d lane %0d group %0d active %h, expected %h",
               prog,
               lane,
               g,
               active[fsp][lane][g],
               expected_word
               ));
        end
        if (kind != 3 && phy[lane][g] !== expected_word) begin
          fail($sformatf(
               "prog %0d lane %0d group %0d at the PHY %h, expected %h",
               prog,
               lane,
               g,
               phy[lane][g],
               expected_word
               ));
        end
        if (kind == 3 && taking[lane] && !dirty[lane]) fail("lost window left a lane clean");
      end
    end
    if (prog == 3 && kind != 1 && kind != 3 && kind != 4) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (dram_vref[r] !== restore_dram[r]) begin
          fail($sformatf("rank %0d DRAM VREF %0d, expected %0d", r, dram_vref[r], restore_dram[r]));
        end
      end
    end

    // results store
    if (kind != 1 && kind != 4) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!taking[lane]) continue;
        for (int word = 0; word < 3; word++) begin
          read_result(fsp, lane, word, data);
          expected_word = '0;
          if (word < 2) begin
            for (int k = 0; k < CODES; k++) begin
              int b;
              b = (prog <= 1) ? 0 : k;
              if (kind == 0 && exp_seen[lane][b]) begin
                expected_word[k*8+:8] = 8'((word == 0) ? exp_left[lane][b] : exp_right[lane][b]);
              end
            end
          end else begin
            vref_field = 0;
            if (prog == 2)
              vref_field = expected_err[lane] ? code_of(saved[lane][2], 5) : exp_vref_lane[lane];
            if (prog == 3) vref_field = restore_dram[lane_rank(lane)];
            expected_word[7:0]  = 8'(vref_field);
            expected_word[10:8] = 3'(prog);
            expected_word[16]   = expected_err[lane];
          end
          if (data !== expected_word) begin
            fail($sformatf(
                 "prog %0d lane %0d result %0d: %h, expected %h",
                 prog,
                 lane,
                 word,
                 data,
                 expected_word
                 ));
          end
        end
      end
    end
    $display("program %0d kind %0d lanes %h: cost %0d, sequences %0d, failed lanes %h, left %0d",
             prog, kind, taking, expected_cost, sequences, expected_err,
             window_mode ? end_budget : -1);
  endtask

  initial begin
    cfg_ch_en = '1;
    cfg_train_range = {8'd3, 8'd230, 8'd41};
    cfg_train_vref = {8'd12, 8'd110, 8'd10};
    cfg_slot_len = '0;
    for (int s = 3; s <= 6; s++) cfg_slot_len[s*LW+:LW] = 16'(SEQ_LEN);
    cfg_slot_len[7*LW+:LW] = 16'(VREF_LEN);
    cfg_slot_len[8*LW+:LW] = 16'(VREF_LEN);
    cur_fsp = '0;
    init_window = 1'b1;
    window_mode = 1'b0;
    ind_write = 1'b0;
    ind_target = '0;
    ind_index = '0;
    train_start = 1'b0;
    setup_eyes();
    reset_block();

    // every program during initialization, all lanes
    for (int prog = 0; prog < 5; prog++) run_program(prog, 16'hffff, 0, 1'b0, 0);

    // in a window whose budget exactly fits, and one cycle short
    for (int prog = 0; prog < 5; prog++) run_program(prog, 16'hffff, 0, 1'b1, 0);
    run_program(2, 16'hffff, 1, 1'b1, -1);
    run_program(3, 16'h5a5a, 1, 1'b1, -1);

    // one point only, where the fixed part of the cost counts most
    cfg_train_range = {8'd3, 8'd100, 8'd100};
    cfg_train_vref  = {8'd12, 8'd50, 8'd50};
    for (int prog = 0; prog < 5; prog++) run_program(prog, 16'hffff, 0, 1'b1, 0);
    cfg_train_range = {8'd3, 8'd230, 8'd41};
    cfg_train_vref = {8'd12, 8'd110, 8'd10};

    // lanes and channels
    cfg_ch_en = (NUM_CHANNELS > 1) ? 4'b1010 : 1'b1;
    run_program(4, 16'h3c3c, 0, 1'b0, 0);
    cfg_ch_en = '1;
    run_program(0, 16'h0000, 0, 1'b0, 0);

    // a sequence that fails, a frequency change and a lost window
    fail_sequence = 7;
    run_program(2, 16'hffff, 2, 1'b1, 0);
    fail_sequence = -1;
    abort_at = 150;
    run_program(3, 16'hffff, 2, 1'b1, 0);
    abort_at = -1;
    lost_at  = 200;
    run_program(4, 16'hffff, 3, 1'b1, 0);
    lost_at = -1;

    // program 6 does not exist and is not started
    run_program(6, 16'hffff, 4, 1'b1, 0);

    // a reset in the middle of a sweep
    fork
      run_program(2, 16'hffff, 0, 1'b0, 0);
      begin
        tick(300);
        rst_n = 1'b0;
        tick(2);
        rst_n = 1'b1;
      end
    join_any
    disable fork;
    reset_block();
    if (train_busy || train_req || train_rd_valid || train_wr_valid || seq_req_valid) begin
      fail("state left after reset");
    end
    run_program(1, 16'hffff, 0, 1'b0, 0);

    if (errors == 0) $display("TEST PASSED tb_train_seq_smoke");
    else $fatal(1, "TEST FAILED tb_train_seq_smoke: %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "TEST FAILED tb_train_seq_smoke: time limit");
  end

endmodule
