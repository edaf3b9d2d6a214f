`include "fmp_defs.vh"

// read VREF clock enable against its rule, with a tracker stand-in that moves only on enabled edges
module tb_lp_clock_enables;

  localparam int NL = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH;
  localparam int CYCLES = 200000;

  // minimum count of every case the run must reach
  localparam int MIN_CASES = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic lowpower_active = 1'b0;
  logic meas_discard = 1'b0;
  logic [`FMP_FSP_W-1:0] cur_fsp = '0;
  logic delta_resp_valid = 1'b0;
  logic [`FMP_SRC_W-1:0] delta_resp_source = '0;
  logic [NL-1:0] lane_served = '0;
  logic word_set_valid = 1'b0;
  logic [`FMP_LANE_W-1:0] word_set_lane = '0;
  logic [`FMP_GROUP_SEL_W-1:0] word_set_group = '0;
  logic cfg_rdc_en = 1'b0;
  logic rdc_due = 1'b0;
  logic rdc_meas_go = 1'b0;
  logic rdc_busy = 1'b0;
  logic rdc_drain_busy = 1'b0;
  logic cfg_osc_en = 1'b0;
  logic osc_due = 1'b0;
  logic osc_meas_go = 1'b0;
  logic osc_busy = 1'b0;
  logic osc_drain_busy = 1'b0;
  logic cfg_vref_en = 1'b0;
  logic vref_due = 1'b0;
  logic vref_meas_go = 1'b0;
  logic vref_busy;
  logic vref_drain_busy;
  logic train_busy = 1'b0;
  logic train_wake = 1'b0;
  logic train_start = 1'b0;
  logic train_drain_busy = 1'b0;

  wire rdc_clk_en;
  wire osc_clk_en;
  wire seq_clk_en;
  wire vref_clk_en;
  wire [NL-1:0] rdc_lane_served;
  wire rdc_fsp_change;
  wire osc_word_set_valid;
  wire [`FMP_LANE_W-1:0] osc_word_set_lane;
  wire [`FMP_GROUP_SEL_W-1:0] osc_word_set_group;
  wire seq_train_start;
  wire train_start_held;

  fmp_lp_clock_enables #(
      .NUM_LANES(NL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lowpower_active(lowpower_active),
      .meas_discard(meas_discard),
      .cur_fsp(cur_fsp),
      .delta_resp_valid(delta_resp_valid),
      .delta_resp_source(delta_resp_source),
      .lane_served(lane_served),
      .word_set_valid(word_set_valid),
      .word_set_lane(word_set_lane),
      .word_set_group(word_set_group),
      .cfg_rdc_en(cfg_rdc_en),
      .rdc_due(rdc_due),
      .rdc_meas_go(rdc_meas_go),
      .rdc_busy(rdc_busy),
      .rdc_drain_busy(rdc_drain_busy),
      .cfg_osc_en(cfg_osc_en),
      .osc_due(osc_due),
      .osc_meas_go(osc_meas_go),
      .osc_busy(osc_busy),
      .osc_drain_busy(osc_drain_busy),
      .cfg_vref_en(cfg_vref_en),
      .vref_due(vref_due),
      .vref_meas_go(vref_meas_go),
      .vref_busy(vref_busy),
      .vref_drain_busy(vref_drain_busy),
      .train_busy(train_busy),
      .train_wake(train_wake),
      .train_start(train_start),
      .train_drain_busy(train_drain_busy),
      .rdc_clk_en(rdc_clk_en),
      .osc_clk_en(osc_clk_en),
      .seq_clk_en(seq_clk_en),
      .vref_clk_en(vref_clk_en),
      .rdc_lane_served(rdc_lane_served),
      .rdc_fsp_change(rdc_fsp_change),
      .osc_word_set_valid(osc_word_set_valid),
      .osc_word_set_lane(osc_word_set_lane),
      .osc_word_set_group(osc_word_set_group),
      .seq_train_start(seq_train_start),
      .train_start_held(train_start_held)
  );

  int errors = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // tracker stand-in: a measurement, its deltas (drain busy), then a tail
  // of busy alone; every register moves only on an edge its clock reaches
  typedef enum int {
    T_IDLE,
    T_MEAS,
    T_DELTA,
    T_TAIL
  } phase_t;

  phase_t phase = T_IDLE;
  int phase_count = 0;
  logic seen_en = 1'b0;
  int discards_seen = 0;
  int disables_seen = 0;

  assign vref_busy = (phase != T_IDLE);
  assign vref_drain_busy = (phase == T_MEAS) || (phase == T_DELTA);

  always @(posedge clk) begin
    if (vref_clk_en) begin
      seen_en <= cfg_vref_en;
      if (!rst_n || meas_discard) begin
        phase <= T_IDLE;
        if (rst_n) discards_seen <= discards_seen + 1;
      end else begin
        if (!cfg_vref_en) disables_seen <= disables_seen + 1;
        case (phase)
          T_IDLE: begin
            if (vref_meas_go && cfg_vref_en) begin
              phase <= T_MEAS;
              phase_count <= $urandom_range(2, 30);
            end
          end
          T_MEAS: begin
            if (phase_count == 0) begin
              phase <= T_DELTA;
              phase_count <= $urandom_range(0, 6);
            end else phase_count <= phase_count - 1;
          end
          T_DELTA: begin
            if (phase_count == 0) begin
              phase <= T_TAIL;
              phase_count <= $urandom_range(0, 8);
            end else phase_count <= phase_count - 1;
          end
          default: begin
            if (phase_count == 0 || !cfg_vref_en) phase <= T_IDLE;
            else phase_count <= phase_count - 1;
          end
        endcase
      end
    end
  end

  // rule: a fall of VREF_EN is pending until the tracker has taken an edge
  // with the enable low and its busy low
  logic pending = 1'b0;
  logic cfg_prev = 1'b0;
  wire disable_wake = !cfg_vref_en && (pending || cfg_prev);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      cfg_prev <= 1'b0;
    end else begin
      cfg_prev <= cfg_vref_en;
      pending  <= disable_wake && !(vref_clk_en && !vref_busy);
    end
  end
  wire expected = !rst_n || vref_drain_busy ||
      (!lowpower_active && (vref_due || vref_meas_go || vref_busy || meas_discard || disable_wake));

  // a disable is owed to the tracker once its low period reaches a cycle
  // outside a residency; a low period wholly inside one is not seen
  int falls = 0;
  int falls_in_residency = 0;
  int falls_owed = 0;
  int falls_delivered = 0;
  bit low_outside = 1'b0;
  bit low_seen = 1'b0;

  // cases the run must reach
  int entries_draining = 0;
  int gated_after_drain = 0;
  int disables_after_residency = 0;
  int discards = 0;
  bit entry_draining = 1'b0;
  bit fell_in_residency = 1'b0;
  logic enable_prev = 1'b1;
  logic lowpower_prev = 1'b0;

  // checked at the edge, on the values of the cycle that ends
  always @(posedge clk) begin
    cycle <= cycle + 1;
    check(vref_clk_en === expected, $sformatf("vref_clk_en %b, expected %b (lp %b drain %b busy %b due %b go %b discard %b disable %b)",
                                              vref_clk_en, expected, lowpower_active, vref_drain_busy, vref_busy,
                                              vref_due, vref_meas_go, meas_discard, disable_wake));
    if (!rst_n) check(vref_clk_en, "vref_clk_en low in reset");
    if (vref_drain_busy) check(vref_clk_en, "vref_clk_en low while the tracker drains");
    if (rst_n && lowpower_active && lowpower_prev && !enable_prev)
      check(!vref_clk_en, "vref_clk_en rose again in a residency");

    // reset reaches the tracker as well as a disable
    if (!rst_n) low_seen = 1'b1;

    if (rst_n) begin
      if (lowpower_active && !lowpower_prev) begin
        entry_draining = vref_drain_busy;
        if (vref_drain_busy) entries_draining++;
      end
      if (lowpower_active && entry_draining && !vref_clk_en) begin
        gated_after_drain++;
        entry_draining = 1'b0;
      end
      if (meas_discard) discards++;

      if (cfg_prev && !cfg_vref_en) begin
        falls++;
        low_outside = 1'b0;
        low_seen = 1'b0;
        fell_in_residency = lowpower_active;
      end
      if (!cfg_vref_en && !lowpower_active) low_outside = 1'b1;
      if (!cfg_vref_en && vref_clk_en) begin
        low_seen = 1'b1;
        if (fell_in_residency && !lowpower_active) begin
          disables_after_residency++;
          fell_in_residency = 1'b0;
        end
      end
      if (!cfg_prev && cfg_vref_en && falls > 0) begin
        if (low_outside) begin
          falls_owed++;
          if (low_seen) falls_delivered++;
          check(low_seen, "a VREF_EN fall never reached the tracker");
        end else begin
          falls_in_residency++;
        end
      end
    end
    enable_prev <= vref_clk_en;
    lowpower_prev <= lowpower_active;
  end

  // stimulus, after the falling edge
  int residency_left = 0;
  int gap_left = 20;
  int reset_left = 6;

  task automatic drive();
    // reset now and then
    if (reset_left > 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
    end else if ($urandom_range(0, 40000) == 0) begin
      reset_left = $urandom_range(1, 4);
      rst_n = 1'b0;
    end

    // residencies of one cycle to a few hundred
    if (residency_left > 0) begin
      residency_left--;
      lowpower_active = (residency_left != 0);
      if (residency_left == 0) gap_left = $urandom_range(1, 120);
    end else if (gap_left > 0) begin
      gap_left--;
    end else begin
      residency_left = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 4) : $urandom_range(5, 300);
      lowpower_active = 1'b1;
    end
    if (!rst_n) lowpower_active = 1'b0;

    // enable changes, some short and some inside a residency
    if ($urandom_range(0, 700) == 0) cfg_vref_en = !cfg_vref_en;
    else if (lowpower_active && cfg_vref_en && $urandom_range(0, 900) == 0) cfg_vref_en = 1'b0;
    else if (!cfg_vref_en && $urandom_range(0, 150) == 0) cfg_vref_en = 1'b1;

    // due flag from the timers, served by the measurement start
    if (!cfg_vref_en) vref_due = 1'b0;
    else if (!vref_due && $urandom_range(0, 60) == 0) vref_due = 1'b1;
    vref_meas_go = vref_due && !vref_busy && !lowpower_active && rst_n && $urandom_range(0, 3) == 0;
    if (vref_meas_go) vref_due = 1'b0;

    // a change of set point discards only once the drains are low, outside a residency
    meas_discard = rst_n && !lowpower_active && !vref_drain_busy && !vref_meas_go && $urandom_range(0, 250) == 0;

    // the other units' inputs move freely and must not reach the VREF enable
    cur_fsp = ($urandom_range(0, 50) == 0) ? $urandom() : cur_fsp;
    delta_resp_valid = $urandom_range(0, 5) == 0;
    delta_resp_source = $urandom();
    lane_served = ($urandom_range(0, 5) == 0) ? $urandom() : '0;
    word_set_valid = $urandom_range(0, 20) == 0;
    word_set_lane = $urandom();
    word_set_group = $urandom();
    cfg_rdc_en = $urandom_range(0, 1);
    cfg_osc_en = $urandom_range(0, 1);
    {rdc_due, rdc_meas_go, rdc_busy, rdc_drain_busy} = $urandom();
    {osc_due, osc_meas_go, osc_busy, osc_drain_busy} = $urandom();
    {train_busy, train_wake, train_start, train_drain_busy} = $urandom();
  endtask

  int seed;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (CYCLES) begin
      @(negedge clk);
      #1;
      drive();
    end
    @(negedge clk);

    $display("residencies entered while draining %0d, gated after the drain %0d", entries_draining,
             gated_after_drain);
    $display("VREF_EN falls %0d: %0d owed and %0d delivered (%0d after a residency), %0d within one residency",
             falls, falls_owed, falls_delivered, disables_after_residency, falls_in_residency);
    $display("discards %0d, seen by the tracker %0d; tracker edges with VREF_EN low %0d", discards, discards_seen,
             disables_seen);
    check(entries_draining >= MIN_CASES, "too few residencies entered while the tracker drains");
    check(gated_after_drain >= MIN_CASES, "too few residencies gated after the drain");
    check(falls_owed >= MIN_CASES, "too few VREF_EN falls");
    check(disables_after_residency >= MIN_CASES / 4, "too few VREF_EN falls delivered after a residency");
    check(discards >= MIN_CASES, "too few discards");
    check(discards_seen == discards, $sformatf("tracker saw %0d of %0d discards", discards_seen, discards));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
