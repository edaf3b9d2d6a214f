`timescale 1ns / 1ps
`include "fmp_defs.vh"

module tb_batch_window;

  localparam int NUM_CHANNELS = `FMP_DEFAULT_CHANNELS;
  localparam int NUM_RANKS = `FMP_DEFAULT_RANKS;
  localparam int NUM_FSP = `FMP_DEFAULT_FSP;
  localparam int NUM_LANES = NUM_CHANNELS * NUM_RANKS * `FMP_BYTES_PER_CH;
  localparam int NUM_UNITS = NUM_LANES + NUM_CHANNELS;
  localparam int WORDS = NUM_FSP * (NUM_LANES * `FMP_NUM_GROUPS + NUM_CHANNELS);
  localparam int ADDR_W = $clog2(WORDS);
  // a unit starts only when the window's cycles left at its first beat cover
  // its beats, the drain of four cycles and the release margin of four
  localparam int START_MARGIN = 8;
  localparam int RESP = 16;
  localparam int CTRLUPD_MIN = 16;

  localparam int KIND_PHYUPD = 0;
  localparam int KIND_PHYMSTR = 1;
  localparam int KIND_CTRLUPD = 2;

  logic clk = 1'b0;
  always #1.39 clk = ~clk;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, message);
  endtask

  // configuration
  logic [4*`FMP_TIMER_W-1:0] cfg_tphyupd_window;
  logic [`FMP_TIMER_W-1:0] cfg_tphymstr_window;
  logic [`FMP_TIMER_W-1:0] cfg_tctrlupd_max;

  // stimulus
  logic hold;
  logic at_max;
  logic [`FMP_AGE_W-1:0] age_value;
  logic land_dirty_valid;
  logic [`FMP_LANE_W-1:0] land_dirty_lane;
  logic [`FMP_GROUP_SEL_W-1:0] land_dirty_group;
  int landing_mode;
  logic landing_tail;
  int ack_cycle;
  logic dfi_ctrlupd_req;

  // unit state
  logic [NUM_LANES-1:0] lane_dirty;
  logic [NUM_LANES-1:0] lane_inflight;
  logic [NUM_LANES-1:0] lane_queued;
  logic [NUM_LANES-1:0] lane_served;
  logic [NUM_CHANNELS-1:0] ca_dirty;
  logic [NUM_CHANNELS-1:0] ca_inflight;
  logic [NUM_CHANNELS-1:0] ca_queued;
  logic [NUM_CHANNELS-1:0] ca_served;
  wire [NUM_UNITS-1:0] unit_dirty = {ca_dirty, lane_dirty};

  // arbiter
  logic batch_start;
  logic win_close;
  logic arb_win_lost;
  logic [`FMP_BUDGET_W-1:0] win_budget;
  logic apply_busy;
  logic meas_grant;
  logic rdc_meas_go;
  logic osc_meas_go;
  logic vref_meas_go;
  logic train_go;
  logic upd_start;
  logic [`FMP_PHYUPD_TYPE_W-1:0] upd_type;
  logic mstr_start;
  logic win_release;
  logic ctrlupd_grant;
  logic ctrlupd_work;
  logic ctrlupd_release;
  logic lp_grant;
  logic freq_grant;
  logic hard_age;
  logic [`FMP_OWNER_W-1:0] owner;
  logic safe_point;
  logic win_event;
  logic err_phyupd_timeout;
  logic err_meas_timeout;

  // handshake engines
  logic upd_busy;
  logic mstr_busy;
  logic phy_last;
  logic upd_ready;
  logic mstr_ready;
  logic phy_win_open;
  logic phy_win_lost;
  logic [`FMP_TIMER_W-1:0] phy_win_remaining;
  logic upd_timeout;
  logic mstr_timeout;
  logic phy_proto_err;
  logic upd_ack_stale;
  logic mstr_ack_stale;
  logic dfi_phyupd_req;
  logic [`FMP_PHYUPD_TYPE_W-1:0] dfi_phyupd_type;
  logic dfi_phyupd_ack;
  logic dfi_phymstr_req;
  logic dfi_phymstr_ack;
  logic ctrlupd_claim;
  logic ctrlupd_win_open;
  logic ctrlupd_lost;
  logic [`FMP_TIMER_W-1:0] ctrlupd_remaining;
  logic [`FMP_TIMER_W-1:0] ctrlupd_room;
  logic err_ctrlupd;
  logic ctrlupd_req_live;
  logic dfi_ctrlupd_ack;

  // code bus
  logic read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic active_write;
  logic [ADDR_W-1:0] active_addr;
  logic [`FMP_GROUP_W-1:0] active_data;
  logic m_code_valid;
  logic [`FMP_CH_W-1:0] m_code_channel;
  logic [`FMP_RANK_W-1:0] m_code_rank;
  logic [`FMP_BYTE_W-1:0] m_code_byte;
  logic [`FMP_GROUP_SEL_W-1:0] m_code_group;
  logic [`FMP_GROUP_W-1:0] m_code_data;

  fmp_upd_arbiter #(
      .NUM_LANES(NUM_LANES),
      .NUM_RANKS(NUM_RANKS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_upd_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_age_soft(13'd2000),
      .cfg_age_hard(13'd100),
      .cfg_meas_age_hard(13'd4000),
      .cfg_phyupd_code_type(2'd0),
      .cfg_phyupd_meas_type(2'd2),
      .cfg_tphyupd_resp(16'(RESP)),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_retry_gap(16'd16),
      .cfg_tphymstr_resp(16'(RESP)),
      .commit_waiting(1'b0),
      .cfg_phymstr_esc_en(1'b1),
      .cfg_refresh_align_en(1'b0),
      .cfg_rdc_len('0),
      .cfg_vref_len('0),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_queued(lane_queued),
      .lane_age({NUM_LANES{age_value}}),
      .lane_at_max({{(NUM_LANES - 1) {1'b0}}, at_max}),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_queued(ca_queued),
      .ca_age({NUM_CHANNELS{age_value}}),
      .ca_at_max('0),
      .rdc_due(1'b0),
      .osc_due(1'b0),
      .vref_due(1'b0),
      .meas_age('0),
      .osc_meas_need('0),
      .refresh_seen(1'b0),
      .batch_start(batch_start),
      .win_close(win_close),
      .win_lost(arb_win_lost),
      .win_budget(win_budget),
      .apply_busy(apply_busy),
      .meas_grant(meas_grant),
      .inj_busy(1'b0),
      .rdc_meas_go(rdc_meas_go),
      .rdc_meas_end(1'b0),
      .rdc_seq_done(1'b0),
      .rdc_seq_ok(1'b0),
      .rdc_seq_refused(1'b0),
      .osc_meas_go(osc_meas_go),
      .osc_meas_end(1'b0),
      .osc_meas_blocked(1'b0),
      .vref_meas_go(vref_meas_go),
      .vref_meas_end(1'b0),
      .vref_seq_done(1'b0),
      .vref_seq_ok(1'b0),
      .vref_seq_refused(1'b0),
      .train_req(1'b0),
      .retrain_active(1'b0),
      .train_go(train_go),
      .train_end(1'b0),
      .upd_start(upd_start),
      .upd_type(upd_type),
      .mstr_start(mstr_start),
      .win_release(win_release),
      .upd_busy(upd_busy),
      .mstr_busy(mstr_busy),
      .phy_last(phy_last),
      .upd_ready(upd_ready),
      .mstr_ready(mstr_ready),
      .phy_win_open(phy_win_open),
      .phy_win_remaining(phy_win_remaining),
      .upd_timeout(upd_timeout),
      .ctrlupd_req(ctrlupd_req_live),
      .ctrlupd_ack(dfi_ctrlupd_ack),
      .ctrlupd_claim(ctrlupd_claim),
      .ctrlupd_grant(ctrlupd_grant),
      .ctrlupd_win_open(ctrlupd_win_open),
      .ctrlupd_lost(ctrlupd_lost),
      .ctrlupd_remaining(ctrlupd_remaining),
      .ctrlupd_room(ctrlupd_room),
      .ctrlupd_work(ctrlupd_work),
      .ctrlupd_release(ctrlupd_release),
      .lp_claim(1'b0),
      .lp_grant(lp_grant),
      .lp_win_open(1'b0),
      .lp_remaining('0),
      .freq_claim(1'b0),
      .freq_grant(freq_grant),
      .init_window(1'b0),
      .ctrl_request(ctrlupd_req_live | hold),
      .hard_age(hard_age),
      .owner(owner),
      .safe_point(safe_point),
      .win_event(win_event),
      .err_phyupd_timeout(err_phyupd_timeout),
      .err_meas_timeout(err_meas_timeout)
  );

  fmp_phyupd u_phyupd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tphyupd_resp(16'(RESP)),
      .cfg_tphyupd_window(cfg_tphyupd_window),
      .cfg_tphymstr_resp(16'(RESP)),
      .cfg_tphymstr_window(cfg_tphymstr_window),
      .cfg_retry_gap(16'd16),
      .upd_start(upd_start),
      .upd_type(upd_type),
      .mstr_start(mstr_start),
      .win_release(win_release),
      .upd_busy(upd_busy),
      .mstr_busy(mstr_busy),
      .phy_last(phy_last),
      .upd_ready(upd_ready),
      .mstr_ready(mstr_ready),
      .win_open(phy_win_open),
      .win_lost(phy_win_lost),
      .win_remaining(phy_win_remaining),
      .upd_timeout(upd_timeout),
      .mstr_timeout(mstr_timeout),
      .proto_err(phy_proto_err),
      .upd_ack_stale(upd_ack_stale),
      .mstr_ack_stale(mstr_ack_stale),
      .dfi_phyupd_req(dfi_phyupd_req),
      .dfi_phyupd_type(dfi_phyupd_type),
      .dfi_phyupd_ack(dfi_phyupd_ack),
      .dfi_phymstr_req(dfi_phymstr_req),
      .dfi_phymstr_ack(dfi_phymstr_ack)
  );

  fmp_ctrlupd u_ctrlupd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tctrlupd_min(16'(CTRLUPD_MIN)),
      .cfg_tctrlupd_max(cfg_tctrlupd_max),
      .owner(owner),
      .phy_req(dfi_phyupd_req | dfi_phymstr_req),
      .ctrlupd_grant(ctrlupd_grant),
      .ctrlupd_work(ctrlupd_work),
      .ctrlupd_release(ctrlupd_release),
      .ctrlupd_claim(ctrlupd_claim),
      .ctrlupd_win_open(ctrlupd_win_open),
      .ctrlupd_lost(ctrlupd_lost),
      .ctrlupd_remaining(ctrlupd_remaining),
      .ctrlupd_room(ctrlupd_room),
      .err_ctrlupd(err_ctrlupd),
      .ctrlupd_req_live(ctrlupd_req_live),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack)
  );

  // a change landing when the batch starts holds the snapshot for one or two cycles
  wire landing_busy = (landing_mode != 0 && batch_start) || landing_tail;

  always @(posedge clk) landing_tail <= rst_n && landing_mode == 2 && batch_start;

  fmp_code_stream #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_RANKS(NUM_RANKS),
      .NUM_FSP(NUM_FSP),
      .NUM_LANES(NUM_LANES),
      .WORDS(WORDS),
      .ADDR_W(ADDR_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .cur_fsp('0),
      .fsp_reload(1'b0),
      .word_valid({WORDS{1'b1}}),
      .landing_busy(landing_busy),
      .land_dirty_valid(land_dirty_valid),
      .land_dirty_lane(land_dirty_lane),
      .land_dirty_group(land_dirty_group),
      .batch_start(batch_start),
      .batch_lanes_only(1'b0),
      .win_close(win_close),
      .win_lost(arb_win_lost | phy_win_lost),
      .win_budget(win_budget),
      .apply_busy(apply_busy),
      .lane_dirty(lane_dirty),
      .lane_inflight(lane_inflight),
      .lane_served(lane_served),
      .ca_dirty(ca_dirty),
      .ca_inflight(ca_inflight),
      .ca_served(ca_served),
      .lane_queued(lane_queued),
      .ca_queued(ca_queued),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .read_data({`FMP_GROUP_W{1'b0}} | read_addr),
      .active_write(active_write),
      .active_addr(active_addr),
      .active_data(active_data),
      .train_beat_valid(1'b0),
      .train_beat_lane('0),
      .train_beat_group('0),
      .train_beat_data('0),
      .m_code_valid(m_code_valid),
      .m_code_channel(m_code_channel),
      .m_code_rank(m_code_rank),
      .m_code_byte(m_code_byte),
      .m_code_group(m_code_group),
      .m_code_data(m_code_data)
  );

  // controller: a PHY request is acknowledged in its ack_cycle-th cycle and
  // the acknowledge falls with the request
  int upd_cycles;
  int mstr_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_cycles <= 0;
      mstr_cycles <= 0;
      dfi_phyupd_ack <= 1'b0;
      dfi_phymstr_ack <= 1'b0;
    end else begin
      upd_cycles <= dfi_phyupd_req ? upd_cycles + 1 : 0;
      mstr_cycles <= dfi_phymstr_req ? mstr_cycles + 1 : 0;
      dfi_phyupd_ack <= dfi_phyupd_req && (upd_cycles + 2 >= ack_cycle);
      dfi_phymstr_ack <= dfi_phymstr_req && (mstr_cycles + 2 >= ack_cycle);
    end
  end

  // window record
  int kind;
  int window_limit;
  longint window_first;
  longint window_last;
  longint window_fall;
  longint request_rise;
  logic window_seen;
  logic [NUM_UNITS-1:0] batch_units;
  int beat_unit[$];
  int beat_group[$];
  longint beat_cycle[$];

  wire phy_open = (dfi_phyupd_req && dfi_phyupd_ack) || (dfi_phymstr_req && dfi_phymstr_ack);
  wire owned = (kind == KIND_CTRLUPD) ? dfi_ctrlupd_ack : phy_open;

  function automatic int beat_unit_of(input logic [`FMP_CH_W-1:0] channel, input logic [`FMP_RANK_W-1:0] rank,
                                      input logic [`FMP_BYTE_W-1:0] byte_number,
                                      input logic [`FMP_GROUP_SEL_W-1:0] group);
    if (group == `FMP_GROUP_CA) return NUM_LANES + int'(channel);
    return (int'(channel) * NUM_RANKS + int'(rank)) * `FMP_BYTES_PER_CH + int'(byte_number);
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_code_valid) begin
      if (!owned) fail("code beat outside the window");
      beat_unit.push_back(beat_unit_of(m_code_channel, m_code_rank, m_code_byte, m_code_group));
      beat_group.push_back(int'(m_code_group));
      beat_cycle.push_back(cycle);
    end
    if (rst_n && owned && !window_seen) begin
      window_seen  <= 1'b1;
      window_first <= cycle;
    end
    if (rst_n && window_seen && !owned && window_fall < 0) window_fall <= cycle;
  end

  // units are made dirty one landing at a time while a held controller
  // request keeps every PHY request down
  task automatic make_dirty(input logic [NUM_UNITS-1:0] units);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (units[unit]) begin
        @(negedge clk);
        land_dirty_valid = 1'b1;
        if (unit < NUM_LANES) begin
          land_dirty_lane  = `FMP_LANE_W'(unit);
          land_dirty_group = `FMP_GROUP_RD;
        end else begin
          land_dirty_lane  = `FMP_LANE_W'((unit - NUM_LANES) * NUM_RANKS * `FMP_BYTES_PER_CH);
          land_dirty_group = `FMP_GROUP_CA;
        end
      end
    end
    @(negedge clk);
    land_dirty_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (unit_dirty != units) fail($sformatf("dirty units %h, expected %h", unit_dirty, units));
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    hold = 1'b1;
    at_max = 1'b0;
    age_value = '0;
    land_dirty_valid = 1'b0;
    dfi_ctrlupd_req = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) @(negedge clk);
  endtask

  // expected stream: units in ascending order, each started only when the
  // cycles left at its first beat cover its beats and the start margin; the
  // first unit that does not fit ends the batch
  task automatic check_window(input string name);
    longint expect_cycle[$];
    int expect_unit[$];
    int expect_group[$];
    longint beat_time;
    longint left;
    longint last_beat;
    logic [NUM_UNITS-1:0] unsent;
    int beats;
    int ca_words;
    int next_unit;
    string summary;

    if (!window_seen) begin
      fail($sformatf("%s: no window", name));
      return;
    end
    if (beat_cycle.size() == 0) begin
      fail($sformatf("%s: no beat", name));
      return;
    end

    beat_time = beat_cycle[0];
    unsent = batch_units;
    next_unit = -1;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (batch_units[unit]) begin
        beats = (unit < NUM_LANES) ? `FMP_NUM_GROUPS : 1;
        left  = window_last - beat_time + 1;
        if (left < beats + START_MARGIN) begin
          next_unit = unit;
          break;
        end
        for (int beat = 0; beat < beats; beat++) begin
          expect_cycle.push_back(beat_time + beat);
          expect_unit.push_back(unit);
          expect_group.push_back((unit < NUM_LANES) ? beat : int'(`FMP_GROUP_CA));
        end
        beat_time += beats;
        unsent[unit] = 1'b0;
      end
    end

    if (beat_cycle.size() != expect_cycle.size())
      fail($sformatf("%s: %0d beats, expected %0d", name, beat_cycle.size(), expect_cycle.size()));
    for (int i = 0; i < beat_cycle.size() && i < expect_cycle.size(); i++) begin
      if (beat_cycle[i] != expect_cycle[i] || beat_unit[i] != expect_unit[i] || beat_group[i] != expect_group[i])
        fail($sformatf("%s: beat %0d unit %0d group %0d at %0d, expected unit %0d group %0d at %0d", name, i,
                       beat_unit[i], beat_group[i], beat_cycle[i] - window_first, expect_unit[i],
                       expect_group[i], expect_cycle[i] - window_first));
    end

    // a PHY window's first beat comes in cycle a+5, later by the cycles a
    // landing holds the snapshot, and its request falls in the fourth cycle
    // after the last beat, or by cycle a+13 after a batch that ends early; a
    // ctrlupd acknowledge falls within eight cycles of the last beat
    last_beat = beat_cycle[$];
    if (kind != KIND_CTRLUPD && beat_cycle[0] != window_first + 5 + landing_mode)
      fail($sformatf("%s: first beat in cycle a+%0d", name, beat_cycle[0] - window_first));
    if (window_fall < 0) fail($sformatf("%s: window still open", name));
    else if (kind == KIND_CTRLUPD && window_fall > last_beat + 8)
      fail($sformatf("%s: acknowledge falls %0d cycles after the last beat", name, window_fall - last_beat));
    else if (kind != KIND_CTRLUPD && last_beat >= window_first + 9) begin
      if (window_fall != last_beat + 4)
        fail($sformatf("%s: request falls %0d cycles after the last beat", name, window_fall - last_beat));
    end else if (kind != KIND_CTRLUPD && window_fall > window_first + 13)
      fail($sformatf("%s: request falls in cycle a+%0d", name, window_fall - window_first));
    if (window_fall > window_last + 1) fail($sformatf("%s: window held past its limit", name));
    if (unit_dirty != unsent) fail($sformatf("%s: dirty after the window %h, expected %h", name, unit_dirty, unsent));

    ca_words = 0;
    foreach (beat_group[i]) if (beat_group[i] == int'(`FMP_GROUP_CA)) ca_words++;
    summary = $sformatf("%s: limit %0d, first beat a+%0d, %0d beats, %0d CA words, last beat a+%0d, fall a+%0d",
                        name, window_limit, beat_cycle[0] - window_first, beat_cycle.size(), ca_words,
                        last_beat - window_first, window_fall - window_first);
    if (next_unit >= 0) summary = {summary, $sformatf(", unit %0d left", next_unit)};
    $display("%s", summary);
  endtask

  task automatic clear_record();
    window_seen = 1'b0;
    window_fall = -1;
    beat_unit.delete();
    beat_group.delete();
    beat_cycle.delete();
  endtask

  // one PHY window over the given units
  task automatic phy_window(input int window_kind, input logic [NUM_UNITS-1:0] units, input int limit,
                            input int ack_at, input int landing, input string name);
    reset_block();
    kind = window_kind;
    window_limit = limit;
    ack_cycle = ack_at;
    landing_mode = landing;
    if (kind == KIND_PHYMSTR) cfg_tphymstr_window = 16'(limit);
    else cfg_tphyupd_window[15:0] = 16'(limit);
    make_dirty(units);
    batch_units = unit_dirty;
    clear_record();
    // the escalation flag is registered, so it is raised ahead of the
    // release, and a dirty CA unit does not take the code-batch phyupd first
    if (kind == KIND_PHYMSTR) at_max = 1'b1;
    else age_value = 13'd200;
    repeat (4) @(negedge clk);
    hold = 1'b0;
    fork
      begin
        wait (window_seen);
        @(negedge clk);
        at_max = 1'b0;
        window_last = window_first + limit - 1;
      end
      begin
        repeat (limit + 200) @(negedge clk);
      end
    join_any
    disable fork;
    hold = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 4 * RESP && owner != `FMP_OWNER_NONE; wait_cycles++) @(negedge clk);
    repeat (8) @(negedge clk);
    check_window(name);
  endtask

  // one ctrlupd window; the request is held until the acknowledge falls
  task automatic ctrlupd_window(input logic [NUM_UNITS-1:0] units, input int limit, input string name);
    int high;
    reset_block();
    kind = KIND_CTRLUPD;
    window_limit = limit;
    landing_mode = 0;
    cfg_tctrlupd_max = 16'(limit);
    repeat (4) @(negedge clk);
    make_dirty(units);
    batch_units = unit_dirty;
    clear_record();
    dfi_ctrlupd_req = 1'b1;
    request_rise = cycle;
    window_last = request_rise + limit - 2;
    high = 1;
    while (high < CTRLUPD_MIN || dfi_ctrlupd_ack) begin
      @(negedge clk);
      high++;
      if (high > limit + 32) break;
    end
    dfi_ctrlupd_req = 1'b0;
    repeat (8) @(negedge clk);
    check_window(name);
  endtask

  logic [NUM_UNITS-1:0] all_units;
  logic [NUM_UNITS-1:0] lanes_only;
  logic [NUM_UNITS-1:0] ca_only;
  logic [NUM_UNITS-1:0] units;

  initial begin
    cfg_tphyupd_window = {16'd1024, 16'd512, 16'd256, 16'd64};
    cfg_tphymstr_window = 16'd2048;
    cfg_tctrlupd_max = 16'd64;
    landing_mode = 0;
    ack_cycle = 2;
    kind = KIND_PHYUPD;
    all_units = '1;
    lanes_only = {{NUM_CHANNELS{1'b0}}, {NUM_LANES{1'b1}}};
    ca_only = {{NUM_CHANNELS{1'b1}}, {NUM_LANES{1'b0}}};
    window_fall = -1;
    window_seen = 1'b0;

    // every unit dirty, acknowledged in cycle 2, across the window limit
    for (int limit = 56; limit <= 72; limit++) begin
      for (int landing = 0; landing <= 2; landing++) begin
        phy_window(KIND_PHYUPD, all_units, limit, 2, landing, $sformatf("phyupd all, landing %0d", landing));
      end
    end

    // CA words alone, lanes alone, one lane before the CA words
    for (int limit = 16; limit <= 40; limit++) begin
      phy_window(KIND_PHYUPD, ca_only, limit, 2, 0, "phyupd CA only");
      phy_window(KIND_PHYUPD, ca_only | 1, limit, 2, 0, "phyupd one lane and CA");
    end
    for (int limit = 40; limit <= 66; limit++) begin
      phy_window(KIND_PHYUPD, lanes_only, limit, 2, 0, "phyupd lanes only");
    end

    // phymstr and ctrlupd windows over every unit
    for (int limit = 40; limit <= 72; limit++) begin
      phy_window(KIND_PHYMSTR, all_units, limit, 3, 0, "phymstr all");
    end
    for (int limit = 40; limit <= 80; limit++) begin
      ctrlupd_window(all_units, limit, "ctrlupd all");
    end

    // random unit sets, acknowledge cycles and landings
    for (int round = 0; round < 200; round++) begin
      units = '0;
      for (int unit = 0; unit < NUM_UNITS; unit++) units[unit] = 1'($urandom_range(0, 1));
      if (units == '0) units[NUM_UNITS-1] = 1'b1;
      case ($urandom_range(0, 2))
        0:
        phy_window(KIND_PHYUPD, units, $urandom_range(24, 72), $urandom_range(2, RESP), $urandom_range(0, 2),
                   "phyupd random");
        1: phy_window(KIND_PHYMSTR, units, $urandom_range(24, 72), $urandom_range(2, RESP), 0, "phymstr random");
        default: ctrlupd_window(units, $urandom_range(32, 80), "ctrlupd random");
      endcase
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
