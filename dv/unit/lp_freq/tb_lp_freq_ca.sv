`include "fmp_defs.vh"

// CA units at the low-power and frequency-change controller: a dirty CA unit refuses low power
// as the hard age does, and initialization and a frequency change end only once the CA units are
// streamed; the arbiter stands in as a grant of the claimed owner
module tb_lp_freq_ca;

  localparam int NF = `FMP_DEFAULT_FSP;
  localparam int NL = `FMP_DEFAULT_CHANNELS * `FMP_DEFAULT_RANKS * `FMP_BYTES_PER_CH;
  localparam int CYCLES = 200000;
  localparam int LP_RESP = 8;
  localparam int MIN_CASES = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.39 clk = ~clk;

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, message);
  endtask

  logic cfg_init_done = 1'b0;
  logic [`FMP_FSP_W-1:0] boot_fsp = '0;
  logic dfi_lp_ctrl_req = 1'b0;
  logic dfi_lp_data_req = 1'b0;
  logic dfi_init_start = 1'b0;
  logic [`FMP_OWNER_W-1:0] owner;
  logic hard_age = 1'b0;
  logic ca_dirty_any = 1'b0;
  logic ca_inflight_any = 1'b0;
  logic [NL-1:0] lane_dirty = '0;
  logic [NL-1:0] lane_inflight = '0;
  logic apply_busy = 1'b0;
  wire fsp_switch_go = 1'b0;
  wire [`FMP_FSP_W-1:0] fsp_switch_fsp = '0;

  wire dfi_lp_ctrl_ack;
  wire dfi_lp_data_ack;
  wire dfi_init_complete;
  wire lp_claim;
  wire lp_win_open;
  wire lp_win_lost;
  wire [`FMP_TIMER_W-1:0] lp_remaining;
  wire freq_claim;
  wire init_window;
  wire lowpower_active;
  wire [`FMP_FSP_W-1:0] cur_fsp;
  wire fsp_reload;
  wire fsp_switch_busy;
  wire meas_discard;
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
  wire err_lp_protocol;
  wire err_freq_unmapped;
  wire err_fsp_invalid;

  fmp_lp_freq #(
      .NUM_FSP  (NF),
      .NUM_LANES(NL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_init_done(cfg_init_done),
      .cfg_boot_fsp(boot_fsp),
      .cfg_rdc_en(1'b0),
      .cfg_osc_en(1'b0),
      .cfg_vref_en(1'b0),
      .cfg_tlp_resp(`FMP_TIMER_W'(LP_RESP)),
      .cfg_tinit_start('0),
      .cfg_tinit_complete('0),
      .cfg_lp_drain('0),
      .cfg_tlp_wakeup({16{`FMP_TIMER_W'(16)}}),
      .cfg_freq_map('0),
      .cfg_freq_valid('1),
      .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
      .dfi_lp_ctrl_wakeup('0),
      .dfi_lp_ctrl_ack(dfi_lp_ctrl_ack),
      .dfi_lp_data_req(dfi_lp_data_req),
      .dfi_lp_data_wakeup('0),
      .dfi_lp_data_ack(dfi_lp_data_ack),
      .dfi_init_start(dfi_init_start),
      .dfi_frequency('0),
      .dfi_init_complete(dfi_init_complete),
      .dfi_ctrlupd_req(1'b0),
      .dfi_ctrlupd_ack(1'b0),
      .dfi_phyupd_req(1'b0),
      .dfi_phyupd_ack(1'b0),
      .dfi_phymstr_req(1'b0),
      .dfi_phymstr_ack(1'b0),
      .phyupd_ack_stale(1'b0),
      .phymstr_ack_stale(1'b0),
      .owner(owner),
      .ctrlupd_claim(1'b0),
      .hard_age(hard_age),
      .lp_claim(lp_claim),
      .lp_win_open(lp_win_open),
      .lp_win_lost(lp_win_lost),
      .lp_remaining(lp_remaining),
      .freq_claim(freq_claim),
      .init_window(init_window),
      .lowpower_active(lowpower_active),
      .cur_fsp(cur_fsp),
      .fsp_reload(fsp_reload),
      .fsp_valid('1),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_served('0),
      .ca_dirty_any(ca_dirty_any),
      .ca_inflight_any(ca_inflight_any),
      .apply_busy(apply_busy),
      .delta_busy(1'b0),
      .delta_resp_valid(1'b0),
      .delta_resp_source('0),
      .word_set_valid(1'b0),
      .word_set_lane('0),
      .word_set_group('0),
      .fsp_switch_go(fsp_switch_go),
      .fsp_switch_fsp(fsp_switch_fsp),
      .fsp_switch_busy(fsp_switch_busy),
      .meas_discard(meas_discard),
      .rdc_due(1'b0),
      .rdc_meas_go(1'b0),
      .rdc_busy(1'b0),
      .rdc_drain_busy(1'b0),
      .osc_due(1'b0),
      .osc_meas_go(1'b0),
      .osc_busy(1'b0),
      .osc_drain_busy(1'b0),
      .vref_due(1'b0),
      .vref_meas_go(1'b0),
      .vref_busy(1'b0),
      .vref_drain_busy(1'b0),
      .train_busy(1'b0),
      .train_wake(1'b0),
      .train_start(1'b0),
      .train_drain_busy(1'b0),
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
      .train_start_held(train_start_held),
      .err_lp_protocol(err_lp_protocol),
      .err_freq_unmapped(err_freq_unmapped),
      .err_fsp_invalid(err_fsp_invalid)
  );

  // arbiter stand-in: FREQ from reset and for a claimed change, low power
  // from NONE on its claim until the claim and the window are low
  always @(posedge clk) begin
    if (!rst_n) begin
      owner <= `FMP_OWNER_FREQ;
    end else begin
      case (owner)
        `FMP_OWNER_FREQ: if (!init_window && !freq_claim) owner <= `FMP_OWNER_NONE;
        `FMP_OWNER_LOWPOWER: if (!lp_claim && !lp_win_open) owner <= `FMP_OWNER_NONE;
        default: begin
          if (freq_claim || init_window) owner <= `FMP_OWNER_FREQ;
          else if (lp_claim) owner <= `FMP_OWNER_LOWPOWER;
        end
      endcase
    end
  end

  // the stream: CA units dirty and in flight at random, the in-flight bit
  // following the dirty one as a batch takes it; outside a residency only
  int ca_pct;
  logic force_dirty = 1'b0;
  int stream_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_dirty_any <= 1'b0;
      ca_inflight_any <= 1'b0;
      hard_age <= 1'b0;
    end else begin
      if (force_dirty) begin
        ca_dirty_any <= 1'b1;
      end else if (ca_dirty_any && owner != `FMP_OWNER_LOWPOWER && $urandom_range(0, 99) < 10) begin
        ca_dirty_any <= 1'b0;
        ca_inflight_any <= 1'b1;
      end else if (!ca_dirty_any && $urandom_range(0, 9999) < ca_pct) begin
        ca_dirty_any <= 1'b1;
      end
      if (ca_inflight_any && $urandom_range(0, 99) < 30) ca_inflight_any <= 1'b0;
      hard_age <= $urandom_range(0, 999) < 5;
    end
  end

  // controller low-power requests: raised from idle, held for a while, and
  // dropped; a refused request waits a few cycles before it falls
  int req_len;
  int req_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      dfi_lp_ctrl_req <= 1'b0;
      req_len <= 0;
      req_age <= 0;
    end else if (!dfi_lp_ctrl_req) begin
      if (!dfi_lp_ctrl_ack && owner == `FMP_OWNER_NONE && $urandom_range(0, 99) < 5) begin
        dfi_lp_ctrl_req <= 1'b1;
        req_len <= $urandom_range(LP_RESP + 2, 200);
        req_age <= 0;
      end
    end else begin
      req_age <= req_age + 1;
      if (req_age >= req_len || (!dfi_lp_ctrl_ack && req_age >= LP_RESP + 2)) dfi_lp_ctrl_req <= 1'b0;
    end
  end

  // checks: a request whose first cycle meets a dirty CA unit or the hard
  // age is never acknowledged; one that meets neither with the owner NONE is
  // acknowledged by T_LP.RESP; initialization and a frequency change end only
  // with no CA unit dirty or in flight
  logic req_prev;
  logic refused;
  logic first_clear;
  int count_refused_ca;
  int count_acked;
  int count_init_held;
  int count_switch_held;
  logic init_prev;
  logic dirty_prev;
  logic inflight_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_prev <= 1'b0;
      refused <= 1'b0;
      first_clear <= 1'b0;
      init_prev <= 1'b1;
      dirty_prev <= 1'b0;
      inflight_prev <= 1'b0;
    end else begin
      req_prev <= dfi_lp_ctrl_req;
      init_prev <= init_window;
      dirty_prev <= ca_dirty_any;
      inflight_prev <= ca_inflight_any;
      if (dfi_lp_ctrl_req && !req_prev) begin
        refused <= ca_dirty_any || hard_age || owner != `FMP_OWNER_NONE;
        first_clear <= !ca_dirty_any && !hard_age && owner == `FMP_OWNER_NONE;
        if (ca_dirty_any && !hard_age && owner == `FMP_OWNER_NONE) count_refused_ca++;
      end
      if (err_lp_protocol) fail("low-power protocol error");
      if (dfi_lp_ctrl_ack && refused && dfi_lp_ctrl_req) fail("low power acknowledged over a dirty CA unit or the hard age");
      if (dfi_lp_ctrl_ack && !$past(dfi_lp_ctrl_ack)) count_acked++;
      if (dfi_lp_ctrl_req && first_clear && req_age == LP_RESP && !dfi_lp_ctrl_ack)
        fail("low-power request not acknowledged by T_LP.RESP");
      if (!dfi_lp_ctrl_req) begin
        refused <= 1'b0;
        first_clear <= 1'b0;
      end

      // the end of the stream is registered, so it follows the last CA unit by a cycle
      if (init_prev && !init_window && (dirty_prev || inflight_prev))
        fail("set-point stream ended with a CA unit dirty or in flight");
      if (init_window && cfg_init_done && !freq_claim && (ca_dirty_any || ca_inflight_any)) count_init_held++;
      if (init_window && freq_claim && (ca_dirty_any || ca_inflight_any)) count_switch_held++;
    end
  end

  initial begin
    count_refused_ca = 0;
    count_acked = 0;
    count_init_held = 0;
    count_switch_held = 0;
    ca_pct = 300;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // the boot set point in initialization, where one the build lacks is never taken
    for (int f = 0; f < 4; f++) begin
      boot_fsp <= f[`FMP_FSP_W-1:0];
      repeat (3) @(posedge clk);
      if (int'(cur_fsp) != (f < NF ? f : NF - 1))
        fail($sformatf("current set point %0d with BOOT_FSP %0d", cur_fsp, f));
    end
    boot_fsp <= '0;
    repeat (3) @(posedge clk);
    if (cur_fsp !== '0) fail("boot set point 0 not taken back");

    // initialization held by the CA units of the boot set point
    force_dirty <= 1'b1;
    repeat (50) @(posedge clk);
    cfg_init_done <= 1'b1;
    repeat (40) @(posedge clk);
    if (!init_window) fail("initialization ended with a CA unit dirty");
    force_dirty <= 1'b0;
    wait (!init_window);
    repeat (20) @(posedge clk);

    // once INIT_DONE is set the field no longer moves the current set point
    boot_fsp <= 1;
    repeat (3) @(posedge clk);
    if (cur_fsp !== '0) fail("BOOT_FSP moved the current set point after INIT_DONE");

    // residencies against dirty CA units, and frequency changes between them
    ca_pct = 20;
    for (int k = 0; k < CYCLES; k++) begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (k % 20000 == 10000) begin
        wait (!dfi_lp_ctrl_req && !dfi_lp_ctrl_ack && owner == `FMP_OWNER_NONE);
        dfi_init_start <= 1'b1;
      end else if (dfi_init_start && init_window) begin
        dfi_init_start <= $urandom_range(0, 99) < 95;
      end
      // the new set point's CA words stay dirty for the first cycles of its stream
      stream_cycles <= (freq_claim && init_window) ? stream_cycles + 1 : 0;
      force_dirty <= freq_claim && init_window && stream_cycles < 40;
    end

    $display("low-power requests refused for a dirty CA unit alone %0d, acknowledged %0d", count_refused_ca,
             count_acked);
    $display("stream held by CA units: initialization %0d cycles, frequency change %0d cycles",
             count_init_held, count_switch_held);
    if (count_refused_ca < MIN_CASES) fail("too few requests refused for a dirty CA unit");
    if (count_acked < MIN_CASES) fail("too few requests acknowledged");
    if (count_init_held == 0) fail("initialization never held by a CA unit");
    if (count_switch_held == 0) fail("frequency change never held by a CA unit");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
