`include "fmp_defs.vh"

module tb_ctrlupd;

  localparam int ROUNDS = 400;
  localparam int DROP_WAIT = 16;
  localparam int TIMER_LIMIT = 65535;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`FMP_OWNER_W-1:0] owner;
  logic [15:0] cfg_min = 16'd8;
  logic [15:0] cfg_max = 16'd64;
  logic phy_req = 1'b0;
  logic work = 1'b0;
  logic release_window = 1'b0;
  logic dfi_ctrlupd_req = 1'b0;
  logic steal = 1'b0;
  wire dfi_ctrlupd_ack;
  wire ctrlupd_claim;
  wire ctrlupd_win_open;
  wire ctrlupd_lost;
  wire [`FMP_TIMER_W-1:0] ctrlupd_remaining;
  wire [`FMP_TIMER_W-1:0] ctrlupd_room;
  wire err_ctrlupd;
  wire ctrlupd_req_live;
  int errors = 0;
  longint cycle = 0;

  // coverage of the round kinds
  int acked_rounds = 0;
  int bound_rounds = 0;
  int min3_acks = 0;
  int lost_claims = 0;
  int long_holds = 0;
  int limit_losses = 0;
  int limit_delays = 0;
  int claims_again = 0;

  always #5 clk = ~clk;

  // arbiter model: a claim from NONE is granted in the next edge, unless the
  // round leaves it waiting for some edges or lets a frequency change take
  // the interface in that edge instead
  int other_left = 0;
  int withhold_left = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      owner <= `FMP_OWNER_NONE;
      other_left <= 0;
    end else if (owner == `FMP_OWNER_FREQ) begin
      other_left <= other_left - 1;
      if (other_left <= 1) owner <= `FMP_OWNER_NONE;
    end else if (owner == `FMP_OWNER_NONE && ctrlupd_claim && withhold_left != 0) begin
      withhold_left <= withhold_left - 1;
    end else if (owner == `FMP_OWNER_NONE && ctrlupd_claim && steal) begin
      owner <= `FMP_OWNER_FREQ;
      other_left <= 3;
    end else if (ctrlupd_claim) begin
      owner <= `FMP_OWNER_CTRLUPD;
    end else begin
      owner <= `FMP_OWNER_NONE;
    end
  end

  fmp_ctrlupd dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tctrlupd_min(cfg_min),
      .cfg_tctrlupd_max(cfg_max),
      .owner(owner),
      .phy_req(phy_req),
      .ctrlupd_grant(owner == `FMP_OWNER_CTRLUPD),
      .ctrlupd_work(work),
      .ctrlupd_release(release_window),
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

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED ctrlupd: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // a round is described by its stimulus; the expected outputs follow from the
  // interface specification (ctrlupd, Interface ownership) and the engine's
  // claim rule (microarchitecture, ctrlupd engine)
  typedef struct {
    int work_from;    // request cycle from which work is offered, 0 for never
    int phy_at;       // request cycle with a PHY request high, 0 for none
    bit take;         // another owner takes the grant edge
    int withhold;     // edges in which the arbiter leaves a claim waiting
    int hold;         // window cycles before the release, -1 for the timer
    int cut_at;       // window cycle in which the request falls under the acknowledge, 0 for none
    bit cut_release;  // the release comes in the cycle the request falls
    int cut_back;     // cycles the request stays low before it rises again under the acknowledge
    int keep;         // acknowledge-low cycles after the first in which the request stays high
    int unacked_len;  // length of a request that is not acknowledged
    int limit_at;     // request cycle from which a new T_CTRLUPD.MAX is active, 0 for none
    int new_max;      // that value
    int work_gap;     // request cycle in which the work is gone again, 0 for none
  } round_t;

  // one sampled cycle
  typedef struct {
    bit req;
    bit ack;
    bit claim;
    bit err;
    bit live;
    bit win_open;
    bit lost;
    int remaining;
    int room;
    logic [`FMP_OWNER_W-1:0] owner;
  } sample_t;

  sample_t trace[$];

  // drive after the rising edge, sample in the middle of the cycle
  task automatic next_cycle();
    @(negedge clk);
    trace.push_back('{dfi_ctrlupd_req, dfi_ctrlupd_ack, ctrlupd_claim, err_ctrlupd, ctrlupd_req_live,
                      ctrlupd_win_open, ctrlupd_lost, int'(ctrlupd_remaining), int'(ctrlupd_room), owner});
    @(posedge clk);
    #1;
  endtask

  function automatic int clamp_zero(int value);
    return (value < 0) ? 0 : value;
  endfunction

  function automatic int timer(int value);
    return (value > TIMER_LIMIT) ? TIMER_LIMIT : value;
  endfunction

  // the limits of a cycle and of the two before it must be equal for a claim
  // or an acknowledge decision, because the fit was taken two cycles back
  function automatic bit limits_steady(round_t r, int c);
    return (r.limit_at == 0) || (c < r.limit_at) || (c > r.limit_at + 1);
  endfunction

  function automatic int max_of_cycle(round_t r, int c, int old_max);
    return (r.limit_at != 0 && c >= r.limit_at) ? r.new_max : old_max;
  endfunction

  function automatic bit work_in(round_t r, int c);
    return (r.work_from != 0) && (c >= r.work_from) && (c != r.work_gap);
  endfunction

  // Cycle of the claim that leads to the acknowledge decision, 0 for none. A
  // claim whose work is gone in its decision cycle is dropped there, and the
  // arbiter model shows the owner NONE again one cycle later.
  function automatic int claim_cycle(round_t r, int min_cycles);
    if (r.work_from == 0) return 0;
    if (r.phy_at != 0 && r.phy_at <= r.work_from) return 0;
    for (int c = r.work_from; c + 2 <= min_cycles; c++) begin
      if (work_in(r, c) && limits_steady(r, c)) begin
        if (work_in(r, c + 1)) return c;
        c = c + 2;
      end
    end
    return 0;
  endfunction

  // cycle of a claim dropped because its work was gone, 0 for none
  function automatic int dropped_claim(round_t r, int min_cycles);
    if (r.work_gap == 0 || r.work_gap - 1 < r.work_from || r.work_gap + 1 > min_cycles) return 0;
    return r.work_gap - 1;
  endfunction

  // a request that is not acknowledged: no acknowledge, the claim (if any) up
  // to its loss, an error only for a request shorter than T_CTRLUPD.MIN
  task automatic check_unacked(round_t r, int claim_at, int length, int min_cycles, int max_cycles,
                               bit lost);
    int claim_last;
    int room_cycle;
    int err_at = (length < min_cycles) ? length + 2 : 0;
    // a claim whose grant edge went to another owner, or whose limits changed,
    // is dropped in the next cycle, one left waiting once T_CTRLUPD.MIN is too
    // close, and one whose request fell in the cycle after its request's last
    claim_last = (r.take || lost) ? claim_at + 1 : min_cycles - 1;
    if (claim_last > length + 1) claim_last = length + 1;
    for (int i = 0; i < trace.size(); i++) begin
      int c = i + 1;
      bit claim_expected = (claim_at != 0) && (claim_at <= length) && (c >= claim_at) && (c <= claim_last);
      if (trace[i].ack) fail($sformatf("acknowledge in cycle %0d of a request that must not be acknowledged", c));
      if (trace[i].claim != claim_expected)
        fail($sformatf("claim %0d in cycle %0d, expected %0d (claim cycle %0d)", trace[i].claim, c,
                       claim_expected, claim_at));
      if (trace[i].err != (c == err_at))
        fail($sformatf("error %0d in cycle %0d of an unacknowledged request of %0d cycles (T_CTRLUPD.MIN %0d)",
                       trace[i].err, c, length, min_cycles));
      if (trace[i].live != trace[i].req) fail($sformatf("live request differs in cycle %0d", c));
      // the room of a claim is held into its decision cycle
      room_cycle = (claim_at != 0 && c == claim_at + 1) ? claim_at : c;
      if (c <= length && trace[i].room != clamp_zero(max_of_cycle(r, room_cycle - 1, max_cycles) - timer(room_cycle) - 2))
        fail($sformatf("room %0d in cycle %0d, expected %0d", trace[i].room, c,
                       clamp_zero(max_of_cycle(r, room_cycle - 1, max_cycles) - timer(room_cycle) - 2)));
    end
  endtask

  task automatic run_round(round_t r);
    int min_cycles = int'(cfg_min);
    int max_cycles = int'(cfg_max);
    int claim_at = claim_cycle(r, min_cycles);
    int ack_at = claim_at + r.withhold + 2;
    bit lost = (claim_at != 0) && !limits_steady(r, claim_at + 1);
    bit expect_ack = (claim_at != 0) && !r.take && !lost && (ack_at <= min_cycles);
    int fall_at;  // first cycle with the request low
    int ack_low_at;  // first cycle with the acknowledge low after the window
    int cut_fall;
    int release_at;
    int owned_end;
    int err_first;
    int err_bound;
    bit bound_applies;
    int n;
    int length;
    int dropped = dropped_claim(r, min_cycles);

    trace.delete();
    dfi_ctrlupd_req = 1'b1;
    n = 1;
    steal = r.take;
    withhold_left = r.withhold;
    forever begin
      work = work_in(r, n);
      phy_req = (n == r.phy_at);
      if (n == r.limit_at) cfg_max = 16'(r.new_max);
      next_cycle();
      if (trace[trace.size()-1].ack || (!expect_ack && n >= r.unacked_len) || (expect_ack && n > ack_at + 4)) break;
      n++;
    end
    steal = 1'b0;
    phy_req = 1'b0;

    if (!expect_ack) begin
      length = n;
      dfi_ctrlupd_req = 1'b0;
      work = 1'b0;
      repeat (3) next_cycle();
      check_unacked(r, claim_at, length, min_cycles, max_cycles, lost);
      if ((r.take || r.withhold != 0 || lost) && claim_at != 0) lost_claims++;
      if (lost) limit_losses++;
      if (length > TIMER_LIMIT) long_holds++;
      return;
    end

    if (n != ack_at) begin
      fail($sformatf("acknowledge in cycle %0d, expected %0d (T_CTRLUPD.MIN %0d)", n, ack_at, min_cycles));
      dfi_ctrlupd_req = 1'b0;
      work = 1'b0;
      repeat (20) next_cycle();
      return;
    end
    acked_rounds++;
    if (dropped != 0) claims_again++;
    if (min_cycles == 3) min3_acks++;
    if (r.limit_at != 0) limit_delays++;

    // window: release, timer, or a request dropped under the acknowledge,
    // which may rise again while the acknowledge is still high
    release_at = (r.hold >= 0) ? ack_at + 1 + r.hold : 0;
    cut_fall = (r.cut_at != 0 && ack_at + r.cut_at + 6 < max_cycles) ? ack_at + r.cut_at : 0;
    forever begin
      n++;
      if (cut_fall == 0) release_window = (release_at != 0) && (n >= release_at);
      else release_window = r.cut_release && (n >= cut_fall);
      if (cut_fall != 0 && n >= cut_fall) dfi_ctrlupd_req = (r.cut_back != 0) && (n >= cut_fall + r.cut_back);
      next_cycle();
      if (!trace[trace.size()-1].ack || n > max_cycles + 8) break;
    end
    ack_low_at = n;
    work = 1'b0;
    release_window = 1'b0;

    // after the first cycle with the acknowledge low the request stays high
    // for keep cycles
    bound_applies = (cut_fall == 0) || (r.cut_back != 0);
    if (bound_applies) begin
      for (int k = 1; k <= r.keep; k++) begin
        n++;
        next_cycle();
      end
      dfi_ctrlupd_req = 1'b0;
      fall_at = n + 1;
    end else begin
      fall_at = cut_fall;
    end
    repeat (4) next_cycle();

    if (cut_fall != 0) begin
      int latest = r.cut_release ? cut_fall + 1 : cut_fall + 4;
      if (ack_low_at < cut_fall + 1 || ack_low_at > latest)
        fail($sformatf("acknowledge low in cycle %0d for a request dropped under it in cycle %0d",
                       ack_low_at, cut_fall));
    end else begin
      // low after the release, or once the remaining count of the cycle before is at most one
      int expected_low = ack_at + 1;
      while (!((release_at != 0 && release_at <= expected_low - 1) ||
               (max_of_cycle(r, expected_low - 2, max_cycles) - (expected_low - 1) <= 1)))
        expected_low++;
      if (ack_low_at != expected_low)
        fail($sformatf("acknowledge low in cycle %0d, expected %0d (release %0d, T_CTRLUPD.MAX %0d)",
                       ack_low_at, expected_low, release_at, max_cycles));
    end

    // error pulses: a drop under the acknowledge, and the release bound
    err_first = (cut_fall != 0) ? cut_fall + 1 : 0;
    err_bound = (bound_applies && r.keep + 1 >= DROP_WAIT) ? ack_low_at + DROP_WAIT : 0;
    if (err_bound != 0) bound_rounds++;

    // the claim holds from the decision through the last owned cycle
    if (!bound_applies) owned_end = ack_low_at;
    else owned_end = (fall_at < ack_low_at + DROP_WAIT - 1) ? fall_at : ack_low_at + DROP_WAIT - 1;

    for (int i = 0; i < trace.size(); i++) begin
      int c = i + 1;
      bit owned = ((c >= claim_at) && (c < owned_end)) || (dropped != 0 && (c == dropped || c == dropped + 1));
      bit live_expected = trace[i].req && !(err_bound != 0 && c >= ack_low_at + DROP_WAIT - 1);
      if (trace[i].err != (c == err_first || c == err_bound))
        fail($sformatf("error %0d in cycle %0d, expected in cycles %0d and %0d (acknowledge low from %0d)",
                       trace[i].err, c, err_first, err_bound, ack_low_at));
      if (c >= ack_at && c < ack_low_at && !trace[i].ack) fail($sformatf("acknowledge low in window cycle %0d", c));
      if (c >= ack_low_at && trace[i].ack) fail($sformatf("second acknowledge in cycle %0d", c));
      if (trace[i].claim != owned)
        fail($sformatf("claim %0d in cycle %0d, expected %0d (acknowledge low from %0d, request low from %0d)",
                       trace[i].claim, c, owned, ack_low_at, fall_at));
      if (c > claim_at + r.withhold && c <= owned_end && trace[i].owner != `FMP_OWNER_CTRLUPD)
        fail($sformatf("owner %0d in owned cycle %0d", trace[i].owner, c));
      if (c > owned_end && trace[i].owner != `FMP_OWNER_NONE)
        fail($sformatf("owner %0d in cycle %0d after the last owned cycle %0d", trace[i].owner, c, owned_end));
      if (trace[i].live != live_expected)
        fail($sformatf("live request %0d in cycle %0d, expected %0d", trace[i].live, c, live_expected));
      // a request raised again under the acknowledge opens no window
      if (trace[i].win_open != (trace[i].ack && trace[i].req && (cut_fall == 0 || c < cut_fall)))
        fail($sformatf("window open %0d in cycle %0d", trace[i].win_open, c));
      if (trace[i].win_open && trace[i].remaining != max_of_cycle(r, c - 1, max_cycles) - c)
        fail($sformatf("remaining %0d in cycle %0d, expected %0d", trace[i].remaining, c,
                       max_of_cycle(r, c - 1, max_cycles) - c));
      if (!trace[i].win_open && trace[i].remaining != 0)
        fail($sformatf("remaining %0d with the window closed in cycle %0d", trace[i].remaining, c));
      if (trace[i].lost != (cut_fall != 0 && c >= cut_fall && trace[i].ack))
        fail($sformatf("lost %0d in cycle %0d (request dropped in %0d)", trace[i].lost, c, cut_fall));
    end
  endtask

  function automatic round_t pick_round(int min_cycles, int max_cycles);
    round_t r;
    int kind = $urandom_range(13, 0);
    r.work_from = 1;
    r.phy_at = 0;
    r.take = 1'b0;
    r.withhold = 0;
    r.hold = $urandom_range(12, 0);
    r.cut_at = 0;
    r.cut_release = 1'b0;
    r.cut_back = 0;
    r.keep = $urandom_range(3, 0);
    r.unacked_len = $urandom_range(min_cycles + 4, 1);
    r.limit_at = 0;
    r.new_max = max_cycles;
    r.work_gap = 0;
    case (kind)
      // release bound: keep the request around the sixteenth cycle
      0, 1: r.keep = $urandom_range(DROP_WAIT + 6, DROP_WAIT - 3);
      2: r.keep = $urandom_range(DROP_WAIT - 1, 4);
      // dropped under the acknowledge, with the release, or raised again
      3: r.cut_at = $urandom_range(6, 1);
      4: begin
        r.cut_at = $urandom_range(6, 1);
        r.cut_release = 1'b1;
      end
      5: begin
        r.cut_at = $urandom_range(6, 1);
        r.cut_back = $urandom_range(2, 1);
        r.keep = $urandom_range(DROP_WAIT + 2, 0);
      end
      // no work, or work too late for T_CTRLUPD.MIN
      6: begin
        r.work_from = $urandom_range(1, 0) ? 0 : $urandom_range(min_cycles + 2, 1);
        r.unacked_len = $urandom_range(max_cycles + 8, 1);
      end
      // a PHY request first, another owner in the grant edge, or a grant left waiting
      7: begin
        r.work_from = $urandom_range(3, 1);
        r.phy_at = $urandom_range(r.work_from, 1);
      end
      8: r.take = 1'b1;
      9: r.withhold = $urandom_range(4, 1);
      // the window runs to T_CTRLUPD.MAX
      10: r.hold = -1;
      // the work gone in the decision cycle, so that the request is claimed again
      12: begin
        if (min_cycles >= 6) begin
          r.work_from = $urandom_range(min_cycles - 5, 1);
          r.work_gap = r.work_from + 1;
        end
      end
      // a commit of a new T_CTRLUPD.MAX around the claim
      11: begin
        r.limit_at = $urandom_range(3, 1);
        r.new_max = $urandom_range(max_cycles + 20, 16);
        if (r.new_max == max_cycles) r.new_max++;
        r.unacked_len = min_cycles + 2;
      end
      default: ;
    endcase
    return r;
  endfunction

  initial begin
    int seed;
    round_t r;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;

    // T_CTRLUPD.MIN at its lower limit acknowledges pending work
    cfg_min = 16'd3;
    cfg_max = 16'd16;
    repeat (2) next_cycle();
    r = '{work_from: 1, phy_at: 0, take: 1'b0, withhold: 0, hold: 2, cut_at: 0, cut_release: 1'b0, cut_back: 0,
          keep: 0, unacked_len: 1, limit_at: 0, new_max: 16, work_gap: 0};
    run_round(r);
    repeat (2) next_cycle();

    // a request held past the cycle counter's limit, and past T_CTRLUPD.MAX
    cfg_min = 16'd6;
    cfg_max = 16'd40;
    repeat (2) next_cycle();
    r = '{work_from: 0, phy_at: 0, take: 1'b0, withhold: 0, hold: 0, cut_at: 0, cut_release: 1'b0, cut_back: 0,
          keep: 0, unacked_len: TIMER_LIMIT + 40, limit_at: 0, new_max: 40, work_gap: 0};
    run_round(r);
    repeat (2) next_cycle();

    for (int round = 0; round < ROUNDS; round++) begin
      cfg_min = 16'($urandom_range(12, 3));
      cfg_max = 16'($urandom_range(int'(cfg_min) + 60, (int'(cfg_min) > 16) ? int'(cfg_min) + 1 : 16));
      r = pick_round(int'(cfg_min), int'(cfg_max));
      repeat (2) next_cycle();
      run_round(r);
      repeat ($urandom_range(3, 1)) next_cycle();
    end

    $display("RESULT ctrlupd rounds %0d acknowledged %0d release-bound errors %0d MIN-3 acknowledges %0d lost claims %0d long holds %0d",
             ROUNDS + 2, acked_rounds, bound_rounds, min3_acks, lost_claims, long_holds);
    $display("RESULT ctrlupd limits committed around the claim: %0d acknowledged later, %0d claims dropped",
             limit_delays, limit_losses);
    $display("RESULT ctrlupd claims dropped in their decision cycle and made again: %0d", claims_again);
    if (bound_rounds == 0 || min3_acks == 0 || lost_claims == 0 || long_holds == 0 || limit_delays == 0 ||
        limit_losses == 0 || claims_again == 0)
      fail("a round kind was never reached");
    if (errors == 0) $display("TEST PASSED ctrlupd");
    else $display("TEST FAILED ctrlupd: %0d errors", errors);
    $finish;
  end

endmodule
