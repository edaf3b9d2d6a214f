`include "fmp_defs.vh"

module fmp_tb_dfi_ctrl #(
  parameter NUM_CHANNELS = `FMP_DEFAULT_CHANNELS
) (
  input wire clk,
  input wire rst_n,

  input wire dfi_phyupd_req,
  input wire [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type,
  output wire dfi_phyupd_ack,
  output logic dfi_ctrlupd_req,
  input wire dfi_ctrlupd_ack,
  input wire dfi_phymstr_req,
  output wire dfi_phymstr_ack,

  output logic dfi_lp_ctrl_req,
  output logic [`FMP_WAKEUP_W-1:0] dfi_lp_ctrl_wakeup,
  input wire dfi_lp_ctrl_ack,
  output logic dfi_lp_data_req,
  output logic [`FMP_WAKEUP_W-1:0] dfi_lp_data_wakeup,
  input wire dfi_lp_data_ack,

  output logic dfi_init_start,
  output logic [`FMP_FREQ_W-1:0] dfi_frequency,
  input wire dfi_init_complete,

  output logic [NUM_CHANNELS-1:0] ctrl_cmd_valid,
  output logic [NUM_CHANNELS*`FMP_CMD_W-1:0] ctrl_cmd_data
);

  `include "fmp_tb_cmd_enc.svh"

  // response modes
  localparam int MODE_RANDOM = 0;
  localparam int MODE_NEVER = 1;
  localparam int MODE_FIXED = 2;

  // settings written by the tests
  int phyupd_mode = MODE_RANDOM;
  int phyupd_resp = 64;
  int phyupd_delay_min = 1;
  int phyupd_fixed_delay = 1;
  int phymstr_mode = MODE_RANDOM;
  int phymstr_resp = 256;
  int phymstr_delay_min = 1;
  int phymstr_fixed_delay = 1;
  int phyupd_ack_hold = 0;
  bit collide_ctrlupd = 1'b0;
  bit collide_lp = 1'b0;
  bit collide_phymstr_ctrlupd = 1'b0;
  bit collide_lp_at_raise = 1'b0;
  int ctrlupd_min = 8;
  int ctrlupd_max = 128;
  int lp_resp = 8;
  int lp_wakeup_wait = 65536;
  int init_start_wait = 16;
  int init_complete_wait = 1024;
  int refresh_interval = 0;
  logic [`FMP_CMD_W-1:0] refresh_cmd = enc_refresh();
  logic [`FMP_CMD_W-1:0] refresh_mask = ENC_REFRESH_MASK;
  bit background_ctrlupd = 1'b0;
  bit background_lp = 1'b0;
  int background_gap_min = 200;
  int background_gap_max = 2000;

  // ctrlupd: extra random hold of an unacknowledged request, and the two violations
  int ctrlupd_extra_max = 0;
  int ctrlupd_drop_after_ack = 0;
  int ctrlupd_early_drop = 0;
  // cycles the request stays high after its acknowledge fell, the first cycle with the acknowledge low
  // being the first of them; the legal limit is 15
  int ctrlupd_release_hold = 1;

  // low power: residency range, wakeup codes, a second request, a wakeup code changed in residency
  int lp_residency_min = 20;
  int lp_residency_max = 200;
  int lp_wakeup_max = 3;
  int lp_second_percent = 0;
  bit lp_wakeup_change = 1'b0;

  // A refused request is held while a PHY request that rose after it is served, and dropped once that
  // handshake has ended, or after this many cycles when no PHY request rises. Zero drops it after tlp_resp.
  int lp_refused_hold = 0;
  int lp_held_refusals = 0;
  int lp_held_phy_served = 0;

  // short residencies back to back: lp_ctrl held for less than the drain time, lp_data for a few
  // cycles, each requested in the cycle after the acknowledges of the last one fell; a ctrlupd may
  // take the place of a residency
  bit short_lp = 1'b0;
  int short_ctrl_hold_min = 1;
  int short_ctrl_hold_max = 8;
  int short_data_hold_max = 2;
  int short_data_percent = 25;
  int short_both_percent = 10;
  int short_ctrlupd_percent = 0;
  int short_wakeup_max = 0;
  int short_gap_max = 0;
  int short_requests = 0;
  int short_acked = 0;
  int short_refused = 0;
  int short_ctrlupds = 0;
  bit short_running = 1'b0;

  // frequency change: values the random traffic uses, and the hold after dfi_init_complete falls
  logic [`FMP_FREQ_W-1:0] freq_values[$];
  int freq_hold_max = 200;
  // a controller in a frequency change grants no PHY request
  bit phy_hold_in_freq = 1'b1;

  // mixed random traffic: relative weights of ctrlupd, low power and frequency change
  bit background_mixed = 1'b0;
  int mixed_ctrlupd_weight = 4;
  int mixed_lp_weight = 3;
  int mixed_freq_weight = 1;
  // the testbench holds frequency changes off around its code writes
  longint freq_block_until = 0;
  // no frequency change while a PHY request or acknowledge is high, so that none can meet a granted window
  bit freq_outside_phy = 1'b0;

  logic ctrl_read_pulse;

  // a residency ends early when the testbench releases it
  bit lp_release_now = 1'b0;

  // reads the controller has in flight, sent as NOP words; the data path is busy until this cycle
  int data_latency = 20;
  longint data_busy_until = 0;
  longint cycle_count = 0;

  // statistics
  int phyupd_requests = 0;
  int phyupd_acks = 0;
  int phyupd_withdrawn = 0;
  int phyupd_late_acks = 0;
  int phymstr_requests = 0;
  int phymstr_acks = 0;
  int phymstr_withdrawn = 0;
  int ctrlupd_requests = 0;
  int ctrlupd_acked = 0;
  int ctrlupd_timeouts = 0;
  int lp_requests = 0;
  int lp_acked = 0;
  int lp_timeouts = 0;
  int freq_requests = 0;
  int freq_timeouts = 0;
  int freq_refused = 0;
  int ctrlupd_violations = 0;
  int lp_second_requests = 0;
  int lp_second_acked = 0;
  int mixed_requests = 0;
  int refreshes = 0;
  int protocol_events = 0;

  // request sequencing state
  int phyupd_wait;
  int phyupd_held;
  bit phyupd_dropped;
  int phyupd_delay;
  bit phyupd_seen;
  int phymstr_wait;
  int phymstr_delay;
  bit phymstr_seen;
  logic phyupd_ack_reg;
  logic phymstr_ack_reg;
  // a test sets this to drop the acknowledge of an open phymstr window (a protocol error), once
  bit phymstr_cut = 1'b0;
  bit phymstr_dropped;
  logic phyupd_ack_force;
  logic phymstr_ack_force;
  // set just after an edge by cut_phyupd_ack or cut_phymstr_ack, so that the block sees the acknowledge
  // low from the next edge on, as it would see a register of the controller
  bit phyupd_ack_cut = 1'b0;
  bit phymstr_ack_cut = 1'b0;
  bit ctrlupd_busy;
  bit lp_busy;
  bit freq_busy;
  int refresh_count;

  // a delay of d puts the acknowledge in cycle d + 1 of the request, so the legal range ends at resp - 1
  function automatic int pick_delay(int mode, int fixed_delay, int delay_min, int resp);
    if (mode == MODE_FIXED) return fixed_delay;
    if (delay_min >= resp - 1) return resp - 1;
    return int'($urandom_range(resp - 1, delay_min));
  endfunction

  // acknowledges without a request are forced beside the handshake state
  assign dfi_phyupd_ack = (phyupd_ack_reg || phyupd_ack_force) && !phyupd_ack_cut;
  assign dfi_phymstr_ack = (phymstr_ack_reg || phymstr_ack_force) && !phymstr_ack_cut;

  // phyupd acknowledge, asserted the chosen number of cycles after the request
  always @(posedge clk) begin : phyupd_answer
    int delay;
    if (!rst_n) begin
      phyupd_ack_reg <= 1'b0;
      phyupd_seen <= 1'b0;
      phyupd_wait <= 0;
      phyupd_delay <= 0;
      phyupd_held <= 0;
      phyupd_dropped <= 1'b0;
    end else if (!dfi_phyupd_req) begin
      if (phyupd_seen && !phyupd_ack_reg && !phyupd_dropped) phyupd_withdrawn <= phyupd_withdrawn + 1;
      phyupd_ack_reg <= 1'b0;
      phyupd_seen <= 1'b0;
      phyupd_wait <= 0;
      phyupd_held <= 0;
      phyupd_dropped <= 1'b0;
    end else if (!phyupd_seen) begin
      delay = pick_delay(phyupd_mode, phyupd_fixed_delay, phyupd_delay_min, phyupd_resp);
      phyupd_seen <= 1'b1;
      phyupd_requests <= phyupd_requests + 1;
      phyupd_delay <= delay;
      phyupd_wait <= 1;
      if (phyupd_mode != MODE_NEVER && delay <= 1 && !(phy_hold_in_freq && dfi_init_start)) begin
        phyupd_ack_reg <= 1'b1;
        phyupd_acks <= phyupd_acks + 1;
      end
    end else if (phyupd_ack_reg) begin
      // protocol violation on request: the acknowledge falls while the request is still high
      phyupd_held <= phyupd_held + 1;
      if (phyupd_ack_hold > 0 && phyupd_held + 1 >= phyupd_ack_hold) begin
        phyupd_ack_reg <= 1'b0;
        phyupd_dropped <= 1'b1;
        protocol_events <= protocol_events + 1;
      end
    end else if (phyupd_dropped) begin
      phyupd_held <= phyupd_held;
    end else if (!phyupd_ack_reg) begin
      phyupd_wait <= phyupd_wait + 1;
      if (phyupd_mode != MODE_NEVER && phyupd_wait + 1 >= phyupd_delay && !(phy_hold_in_freq && dfi_init_start)) begin
        phyupd_ack_reg <= 1'b1;
        phyupd_acks <= phyupd_acks + 1;
        if (phyupd_wait + 1 >= phyupd_resp) phyupd_late_acks <= phyupd_late_acks + 1;
      end
    end
    if (phyupd_ack_cut) begin
      phyupd_ack_cut <= 1'b0;
      if (rst_n && dfi_phyupd_req && phyupd_ack_reg) begin
        phyupd_ack_reg <= 1'b0;
        phyupd_dropped <= 1'b1;
        protocol_events <= protocol_events + 1;
      end
    end
  end

  // phymstr acknowledge
  always @(posedge clk) begin : phymstr_answer
    int delay;
    if (!rst_n) begin
      phymstr_ack_reg <= 1'b0;
      phymstr_seen <= 1'b0;
      phymstr_wait <= 0;
      phymstr_delay <= 0;
      phymstr_dropped <= 1'b0;
    end else if (!dfi_phymstr_req) begin
      if (phymstr_seen && !phymstr_ack_reg && !phymstr_dropped) phymstr_withdrawn <= phymstr_withdrawn + 1;
      phymstr_ack_reg <= 1'b0;
      phymstr_seen <= 1'b0;
      phymstr_wait <= 0;
      phymstr_dropped <= 1'b0;
    end else if (!phymstr_seen) begin
      delay = pick_delay(phymstr_mode, phymstr_fixed_delay, phymstr_delay_min, phymstr_resp);
      phymstr_seen <= 1'b1;
      phymstr_requests <= phymstr_requests + 1;
      phymstr_delay <= delay;
      phymstr_wait <= 1;
      if (phymstr_mode != MODE_NEVER && delay <= 1 && !(phy_hold_in_freq && dfi_init_start)) begin
        phymstr_ack_reg <= 1'b1;
        phymstr_acks <= phymstr_acks + 1;
      end
    end else if (phymstr_ack_reg) begin
      if (phymstr_cut) begin
        phymstr_ack_reg <= 1'b0;
        phymstr_dropped <= 1'b1;
        phymstr_cut <= 1'b0;
        protocol_events <= protocol_events + 1;
      end
    end else if (!phymstr_dropped) begin
      phymstr_wait <= phymstr_wait + 1;
      if (phymstr_mode != MODE_NEVER && phymstr_wait + 1 >= phymstr_delay && !(phy_hold_in_freq && dfi_init_start)) begin
        phymstr_ack_reg <= 1'b1;
        phymstr_acks <= phymstr_acks + 1;
      end
    end
    if (phymstr_ack_cut) begin
      phymstr_ack_cut <= 1'b0;
      if (rst_n && dfi_phymstr_req && phymstr_ack_reg) begin
        phymstr_ack_reg <= 1'b0;
        phymstr_dropped <= 1'b1;
        protocol_events <= protocol_events + 1;
      end
    end
  end

  // pulse acknowledges without a request
  task automatic pulse_phyupd_ack();
    protocol_events++;
    phyupd_ack_force <= 1'b1;
    @(posedge clk);
    phyupd_ack_force <= 1'b0;
  endtask

  task automatic pulse_phymstr_ack();
    protocol_events++;
    phymstr_ack_force <= 1'b1;
    @(posedge clk);
    phymstr_ack_force <= 1'b0;
  endtask

  // the acknowledge of an open window falls from the next cycle on; called just after a rising edge
  task automatic cut_phyupd_ack();
    #1;
    phyupd_ack_cut = 1'b1;
  endtask

  task automatic cut_phymstr_ack();
    #1;
    phymstr_ack_cut = 1'b1;
  endtask

  // collisions keyed to the rise of the phyupd request: the controller's request is driven in
  // the same cycle, so the block sees both new at the same edge
  always @(posedge dfi_phyupd_req) begin
    if (rst_n && collide_ctrlupd && !ctrlupd_busy) begin
      fork
        ctrlupd(ctrlupd_min);
      join_none
    end
  end

  always @(posedge dfi_phymstr_req) begin
    if (rst_n && collide_phymstr_ctrlupd && !ctrlupd_busy) begin
      fork
        ctrlupd(ctrlupd_min);
      join_none
    end
  end

  always @(posedge dfi_phyupd_req) begin
    if (rst_n && collide_lp_at_raise && !lp_busy) begin
      fork
        lp_request(1'b1, 1'b0, 4'd0, 32);
      join_none
    end
  end

  always @(posedge clk) begin
    if (rst_n && collide_lp && dfi_phyupd_req && !dfi_phyupd_ack && phyupd_wait == 2 && !lp_busy) begin
      fork
        lp_request(1'b1, 1'b0, 4'd0, 32);
      join_none
    end
  end

  // ctrlupd: hold the request while acknowledged, drop it after the minimum time otherwise
  task automatic ctrlupd(int hold_cycles);
    int count;
    int hold;
    int acked_for;
    if (ctrlupd_busy) return;
    ctrlupd_busy = 1'b1;
    ctrlupd_requests++;
    hold = hold_cycles;
    if (ctrlupd_extra_max > 0) hold += int'($urandom_range(ctrlupd_extra_max, 0));
    if (ctrlupd_early_drop > 0) hold = ctrlupd_early_drop;
    dfi_ctrlupd_req <= 1'b1;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (rst_n && !dfi_ctrlupd_ack && count < ctrlupd_min && !(ctrlupd_early_drop > 0 && count >= hold));
    if (rst_n && dfi_ctrlupd_ack) begin
      ctrlupd_acked++;
      acked_for = 0;
      while (rst_n && dfi_ctrlupd_ack && count < ctrlupd_max + 4 &&
             !(ctrlupd_drop_after_ack > 0 && acked_for >= ctrlupd_drop_after_ack)) begin
        @(posedge clk);
        count++;
        acked_for++;
      end
      if (dfi_ctrlupd_ack && ctrlupd_drop_after_ack > 0) ctrlupd_violations++;
      if (!dfi_ctrlupd_ack) repeat (ctrlupd_release_hold - 1) @(posedge clk);
    end else begin
      if (ctrlupd_early_drop > 0) ctrlupd_violations++;
      while (rst_n && count < hold) begin
        @(posedge clk);
        count++;
      end
      ctrlupd_timeouts++;
    end
    dfi_ctrlupd_req <= 1'b0;
    @(posedge clk);
    ctrlupd_busy = 1'b0;
  endtask

  // low power: no acknowledge within tlp_resp ends the request as a real controller does
  task automatic lp_request(bit use_ctrl, bit use_data, logic [`FMP_WAKEUP_W-1:0] wakeup, int residency);
    int count;
    if (lp_busy) return;
    lp_busy = 1'b1;
    lp_requests++;
    dfi_lp_ctrl_wakeup <= wakeup;
    dfi_lp_data_wakeup <= wakeup;
    dfi_lp_ctrl_req <= use_ctrl;
    dfi_lp_data_req <= use_data;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (rst_n && !(dfi_lp_ctrl_ack || dfi_lp_data_ack) && count < lp_resp);
    if (rst_n && (dfi_lp_ctrl_ack || dfi_lp_data_ack)) begin
      lp_acked++;
      if (lp_wakeup_change) begin
        dfi_lp_ctrl_wakeup <= ~wakeup;
        dfi_lp_data_wakeup <= ~wakeup;
      end
      for (int i = 0; i < residency && !lp_release_now && rst_n; i++) @(posedge clk);
      dfi_lp_ctrl_req <= 1'b0;
      dfi_lp_data_req <= 1'b0;
      count = 0;
      while (rst_n && (dfi_lp_ctrl_ack || dfi_lp_data_ack) && count < lp_wakeup_wait) begin
        @(posedge clk);
        count++;
      end
    end else begin
      lp_timeouts++;
      if (lp_refused_hold > 0 && rst_n) lp_hold_refused();
      dfi_lp_ctrl_req <= 1'b0;
      dfi_lp_data_req <= 1'b0;
      @(posedge clk);
    end
    lp_busy = 1'b0;
  endtask

  // a refused request kept high through the PHY handshake it lets through
  task automatic lp_hold_refused();
    int count;
    bit seen;
    bit served;
    lp_held_refusals++;
    count = 0;
    seen = 1'b0;
    served = 1'b0;
    while (rst_n && (seen ? dfi_phyupd_req || dfi_phyupd_ack || dfi_phymstr_req || dfi_phymstr_ack :
                            count < lp_refused_hold)) begin
      @(posedge clk);
      count++;
      if (dfi_phyupd_req || dfi_phymstr_req) seen = 1'b1;
      if ((dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack)) served = 1'b1;
    end
    if (served) lp_held_phy_served++;
  endtask

  // one request, then the other one during its residency; each is released after its own hold
  task automatic lp_request_pair(bit ctrl_first, int second_after, int first_hold, int second_hold,
                                 logic [`FMP_WAKEUP_W-1:0] first_wakeup, logic [`FMP_WAKEUP_W-1:0] second_wakeup);
    int count;
    bit first_acked;
    bit second_acked;
    longint first_end;
    longint second_end;
    if (lp_busy) return;
    lp_busy = 1'b1;
    lp_requests++;
    if (ctrl_first) begin
      dfi_lp_ctrl_wakeup <= first_wakeup;
      dfi_lp_ctrl_req <= 1'b1;
    end else begin
      dfi_lp_data_wakeup <= first_wakeup;
      dfi_lp_data_req <= 1'b1;
    end
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (rst_n && !(ctrl_first ? dfi_lp_ctrl_ack : dfi_lp_data_ack) && count < lp_resp);
    first_acked = rst_n && (ctrl_first ? dfi_lp_ctrl_ack : dfi_lp_data_ack);
    if (!first_acked) begin
      lp_timeouts++;
      dfi_lp_ctrl_req <= 1'b0;
      dfi_lp_data_req <= 1'b0;
      @(posedge clk);
      lp_busy = 1'b0;
      return;
    end
    lp_acked++;
    first_end = cycle_count + first_hold;
    repeat (second_after) @(posedge clk);
    lp_second_requests++;
    if (ctrl_first) begin
      dfi_lp_data_wakeup <= second_wakeup;
      dfi_lp_data_req <= 1'b1;
    end else begin
      dfi_lp_ctrl_wakeup <= second_wakeup;
      dfi_lp_ctrl_req <= 1'b1;
    end
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (rst_n && !(ctrl_first ? dfi_lp_data_ack : dfi_lp_ctrl_ack) && count < lp_resp);
    second_acked = rst_n && (ctrl_first ? dfi_lp_data_ack : dfi_lp_ctrl_ack);
    if (second_acked) lp_second_acked++;
    second_end = second_acked ? cycle_count + second_hold : cycle_count;
    if (!second_acked) begin
      if (ctrl_first) dfi_lp_data_req <= 1'b0;
      else dfi_lp_ctrl_req <= 1'b0;
    end
    while (rst_n && (dfi_lp_ctrl_req || dfi_lp_data_req)) begin
      if (cycle_count >= first_end) begin
        if (ctrl_first) dfi_lp_ctrl_req <= 1'b0;
        else dfi_lp_data_req <= 1'b0;
      end
      if (second_acked && cycle_count >= second_end) begin
        if (ctrl_first) dfi_lp_data_req <= 1'b0;
        else dfi_lp_ctrl_req <= 1'b0;
      end
      @(posedge clk);
    end
    count = 0;
    while (rst_n && (dfi_lp_ctrl_ack || dfi_lp_data_ack) && count < lp_wakeup_wait) begin
      @(posedge clk);
      count++;
    end
    lp_busy = 1'b0;
  endtask

  task automatic lp_release();
    lp_release_now = 1'b1;
    wait (!lp_busy);
    lp_release_now = 1'b0;
  endtask

  // one step of the short-residency traffic; the next step may start in the cycle this one returns
  task automatic short_step();
    int pick;
    int hold;
    int acked;
    bit use_ctrl;
    bit use_data;
    logic [`FMP_WAKEUP_W-1:0] wakeup;
    pick = int'($urandom_range(99, 0));
    if (pick < short_ctrlupd_percent) begin
      short_ctrlupds++;
      ctrlupd(ctrlupd_min);
      return;
    end
    pick = int'($urandom_range(99, 0));
    use_ctrl = 1'b1;
    use_data = 1'b0;
    if (pick < short_both_percent) use_data = 1'b1;
    else if (pick < short_both_percent + short_data_percent) begin
      use_ctrl = 1'b0;
      use_data = 1'b1;
    end
    if (use_ctrl && !use_data) hold = int'($urandom_range(short_ctrl_hold_max, short_ctrl_hold_min));
    else hold = int'($urandom_range(short_data_hold_max, 1));
    wakeup = `FMP_WAKEUP_W'($urandom_range(short_wakeup_max, 0));
    acked = lp_acked;
    short_requests++;
    lp_request(use_ctrl, use_data, wakeup, hold);
    if (lp_acked != acked) short_acked++;
    else short_refused++;
    if (short_gap_max > 0) repeat (int'($urandom_range(short_gap_max, 0))) @(posedge clk);
  endtask

  // a random legal residency: one request or both, random wakeup codes and length
  task automatic lp_random();
    int kind;
    int residency;
    logic [`FMP_WAKEUP_W-1:0] wakeup;
    kind = int'($urandom_range(2, 0));
    residency = int'($urandom_range(lp_residency_max, lp_residency_min));
    wakeup = `FMP_WAKEUP_W'($urandom_range(lp_wakeup_max, 0));
    if (lp_second_percent > 0 && int'($urandom_range(99, 0)) < lp_second_percent)
      lp_request_pair(kind == 0, int'($urandom_range(residency / 2 + 1, 1)), residency,
                      int'($urandom_range(residency, 1)), wakeup, `FMP_WAKEUP_W'($urandom_range(lp_wakeup_max, 0)));
    else
      lp_request(kind != 1, kind != 0, wakeup, residency);
  endtask

  // reads in flight: the controller sends them as NOP words, so nothing returns on the read path
  task automatic controller_reads(int count);
    for (int i = 0; i < count; i++) begin
      @(posedge clk);
      ctrl_read_pulse <= 1'b1;
      data_busy_until <= cycle_count + 1 + data_latency;
    end
    @(posedge clk);
    ctrl_read_pulse <= 1'b0;
  endtask

  // frequency change in DFI order: init_start until init_complete falls, then release; a change
  // whose init_complete stays high through init_start_wait is taken as refused
  task automatic freq_change(logic [`FMP_FREQ_W-1:0] frequency, int hold_cycles);
    int count;
    if (freq_busy) return;
    freq_busy = 1'b1;
    freq_requests++;
    dfi_frequency <= frequency;
    dfi_init_start <= 1'b1;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (rst_n && dfi_init_complete && count < init_start_wait);
    if (dfi_init_complete) freq_refused++;
    repeat (hold_cycles) @(posedge clk);
    dfi_init_start <= 1'b0;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (rst_n && !dfi_init_complete && count < init_complete_wait);
    if (!dfi_init_complete) freq_timeouts++;
    freq_busy = 1'b0;
  endtask

  // one request of the mixed random traffic
  task automatic mixed_request();
    int pick;
    int total;
    total = mixed_ctrlupd_weight + mixed_lp_weight + (freq_values.size() > 0 ? mixed_freq_weight : 0);
    if (total == 0) return;
    pick = int'($urandom_range(total - 1, 0));
    mixed_requests++;
    if (pick < mixed_ctrlupd_weight) ctrlupd(ctrlupd_min);
    else if (pick < mixed_ctrlupd_weight + mixed_lp_weight) lp_random();
    else if (cycle_count >= freq_block_until &&
             !(freq_outside_phy && (dfi_phyupd_req || dfi_phyupd_ack || dfi_phymstr_req || dfi_phymstr_ack)))
      freq_change(freq_values[$urandom_range(freq_values.size() - 1, 0)], int'($urandom_range(freq_hold_max, 0)));
  endtask

  // refreshes, controller reads and background requests

  always @(posedge clk) cycle_count <= cycle_count + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_cmd_valid <= '0;
      ctrl_cmd_data <= '0;
      refresh_count <= 0;
    end else begin
      ctrl_cmd_valid <= '0;
      if (ctrl_read_pulse) begin
        ctrl_cmd_valid <= '1;
        ctrl_cmd_data <= '0;
        for (int c = 0; c < NUM_CHANNELS; c++) ctrl_cmd_data[c*`FMP_CMD_W+:`FMP_CMD_W] <= enc_word(ENC_NOP, 0, 0, 0, 0);
      end
      if (refresh_interval > 0 && !dfi_phyupd_ack && !dfi_phymstr_ack && !dfi_ctrlupd_ack) begin
        if (refresh_count + 1 >= refresh_interval) begin
          refresh_count <= 0;
          refreshes <= refreshes + 1;
          ctrl_cmd_valid <= '1;
          ctrl_cmd_data <= {NUM_CHANNELS{refresh_cmd}};
        end else begin
          refresh_count <= refresh_count + 1;
        end
      end
    end
  end

  initial begin
    dfi_ctrlupd_req = 1'b0;
    dfi_lp_ctrl_req = 1'b0;
    dfi_lp_ctrl_wakeup = '0;
    dfi_lp_data_req = 1'b0;
    dfi_lp_data_wakeup = '0;
    dfi_init_start = 1'b0;
    dfi_frequency = '0;
    phyupd_ack_reg = 1'b0;
    phymstr_ack_reg = 1'b0;
    phyupd_ack_force = 1'b0;
    phymstr_ack_force = 1'b0;
    ctrl_cmd_valid = '0;
    ctrl_cmd_data = '0;
    ctrlupd_busy = 1'b0;
    lp_busy = 1'b0;
    freq_busy = 1'b0;
    ctrl_read_pulse = 1'b0;
    forever begin
      int gap;
      @(posedge clk);
      if (background_ctrlupd && rst_n) begin
        gap = int'($urandom_range(background_gap_max, background_gap_min));
        repeat (gap) @(posedge clk);
        if (background_ctrlupd && rst_n) ctrlupd(ctrlupd_min);
      end
    end
  end

  // random low-power entries with random wakeup codes
  initial begin
    forever begin
      int gap;
      int kind;
      @(posedge clk);
      if (background_lp && rst_n) begin
        gap = int'($urandom_range(background_gap_max, background_gap_min));
        repeat (gap) @(posedge clk);
        kind = int'($urandom_range(2, 0));
        if (background_lp && rst_n && !ctrlupd_busy)
          lp_request(kind != 1, kind != 0, 4'($urandom_range(3, 0)),
                     int'($urandom_range(lp_residency_max, lp_residency_min)));
      end
    end
  end

  // short residencies without a pause between them
  initial begin
    forever begin
      @(posedge clk);
      while (short_lp && rst_n && !ctrlupd_busy && !lp_busy && !freq_busy) begin
        short_running = 1'b1;
        short_step();
      end
      short_running = 1'b0;
    end
  end

  // mixed random traffic, one request at a time as a legal controller issues them
  initial begin
    forever begin
      int gap;
      @(posedge clk);
      if (background_mixed && rst_n) begin
        gap = int'($urandom_range(background_gap_max, background_gap_min));
        repeat (gap) @(posedge clk);
        if (background_mixed && rst_n && !ctrlupd_busy && !lp_busy && !freq_busy) mixed_request();
      end
    end
  end

  // requests driven by tasks drop in reset
  always @(negedge rst_n) begin
    dfi_ctrlupd_req <= 1'b0;
    dfi_lp_ctrl_req <= 1'b0;
    dfi_lp_data_req <= 1'b0;
    dfi_init_start <= 1'b0;
  end

endmodule
