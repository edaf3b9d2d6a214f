`include "fmp_defs.vh"

module fmp_phyupd_tb;

  localparam int TimerW = `FMP_TIMER_W;
  localparam int TypeW = `FMP_PHYUPD_TYPE_W;
  localparam int KindUpd = 0;
  localparam int KindMstr = 1;
  localparam int Never = 1 << 30;
  // cycles the request stays up after the first cycle with a lost acknowledge
  localparam int DropHold = 2;

  logic clk;
  logic rst_n;

  logic [TimerW-1:0] cfg_tphyupd_resp;
  logic [4*TimerW-1:0] cfg_tphyupd_window;
  logic [TimerW-1:0] cfg_tphymstr_resp;
  logic [TimerW-1:0] cfg_tphymstr_window;
  logic [TimerW-1:0] cfg_retry_gap;

  logic upd_start;
  logic [TypeW-1:0] upd_type;
  logic mstr_start;
  logic win_release;
  logic upd_busy;
  logic mstr_busy;
  logic upd_ready;
  logic mstr_ready;
  logic win_open;
  logic win_lost;
  logic [TimerW-1:0] win_remaining;
  logic upd_timeout;
  logic mstr_timeout;
  logic proto_err;
  logic dfi_phyupd_req;
  logic [TypeW-1:0] dfi_phyupd_type;
  logic dfi_phyupd_ack;
  logic dfi_phymstr_req;
  logic dfi_phymstr_ack;

  fmp_phyupd u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_tphyupd_resp(cfg_tphyupd_resp),
    .cfg_tphyupd_window(cfg_tphyupd_window),
    .cfg_tphymstr_resp(cfg_tphymstr_resp),
    .cfg_tphymstr_window(cfg_tphymstr_window),
    .cfg_retry_gap(cfg_retry_gap),
    .upd_start(upd_start),
    .upd_type(upd_type),
    .mstr_start(mstr_start),
    .win_release(win_release),
    .upd_busy(upd_busy),
    .mstr_busy(mstr_busy),
    .upd_ready(upd_ready),
    .mstr_ready(mstr_ready),
    .win_open(win_open),
    .win_lost(win_lost),
    .win_remaining(win_remaining),
    .upd_timeout(upd_timeout),
    .mstr_timeout(mstr_timeout),
    .proto_err(proto_err),
    .dfi_phyupd_req(dfi_phyupd_req),
    .dfi_phyupd_type(dfi_phyupd_type),
    .dfi_phyupd_ack(dfi_phyupd_ack),
    .dfi_phymstr_req(dfi_phymstr_req),
    .dfi_phymstr_ack(dfi_phymstr_ack)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one handshake as the arbiter and the controller play it
  typedef struct {
    int kind;
    int typ;
    int hold;         // cycles a stray acknowledge is high from the start cycle
    int ack_at;       // first acknowledged cycle, 1 is the first request cycle
    int drop_at;      // acknowledge low from this cycle while the request is high
    int tail;         // cycles the acknowledge stays high after the request falls
    int late_hold;    // cycles a late acknowledge stays high
    int release_at;   // cycle win_release rises
    int other_at;     // cycle the other handshake's acknowledge pulses
  } txn_t;

  // reference state
  int cycle;
  int errors;
  int checks;
  int gap_until[2];
  logic [TypeW-1:0] model_type;
  int proto_due;
  string txn_text;

  // coverage of the scenarios
  int count_window[2][4];
  int count_forced;
  int count_released;
  int count_timeout[2];
  int count_ack_at_limit;
  int count_ack_late;
  int count_drop;
  int count_early;
  int count_hold;
  int count_stray;
  int count_ignored;
  int count_short;
  int count_held_release;
  int count_stuck_wait;
  int count_stuck_hold;

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic check(input string name, input logic [TimerW-1:0] got,
                       input logic [TimerW-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s is %0d, expected %0d (%s)", cycle, name, got, want, txn_text);
    end
  endtask

  function automatic int resp_limit(input int kind);
    int limit;
    limit = (kind == KindMstr) ? int'(cfg_tphymstr_resp) : int'(cfg_tphyupd_resp);
    return (limit == 0) ? 1 : limit;
  endfunction

  function automatic int window_limit(input int kind, input int typ);
    if (kind == KindMstr) return int'(cfg_tphymstr_window);
    return int'(cfg_tphyupd_window[typ*TimerW+:TimerW]);
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // idle expectations for the current cycle
  task automatic check_idle();
    check("dfi_phyupd_req", dfi_phyupd_req, 0);
    check("dfi_phymstr_req", dfi_phymstr_req, 0);
    check("dfi_phyupd_type", dfi_phyupd_type, 0);
    check("upd_busy", upd_busy, 0);
    check("mstr_busy", mstr_busy, 0);
    check("win_open", win_open, 0);
    check("upd_timeout", upd_timeout, 0);
    check("mstr_timeout", mstr_timeout, 0);
    check("proto_err", proto_err, (proto_due == cycle));
    check("upd_ready", upd_ready, (cycle >= gap_until[KindUpd]));
    check("mstr_ready", mstr_ready, (cycle >= gap_until[KindMstr]));
  endtask

  task automatic drive_idle();
    upd_start = 1'b0;
    mstr_start = 1'b0;
    upd_type = TypeW'($urandom);
    win_release = 1'b0;
    dfi_phyupd_ack = 1'b0;
    dfi_phymstr_ack = 1'b0;
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) begin
      drive_idle();
      check_idle();
      tick();
    end
  endtask

  // idle until the given handshake may start
  task automatic wait_ready(input int kind);
    while (cycle < gap_until[kind]) begin
      drive_idle();
      check_idle();
      tick();
    end
  endtask

  // one handshake, from the start cycle to the first idle cycle
  task automatic run_txn(input txn_t t);
    int limit;
    int window;
    int gap;
    int other;
    int win_end;
    int fall_at;
    int req_end;
    int ack_low;
    int idle_at;
    int force_end;
    int release_end;
    int other_end;
    int offset;
    int step;
    bit acked;
    bit timed_out;
    bit withdrawn;
    bit dropped;
    bit stuck;
    bit proto_expected;
    logic own_ack;
    logic own_req;
    logic own_busy;
    logic own_ready;
    logic own_timeout;
    logic other_req;
    logic other_busy;
    logic other_ready;
    logic other_timeout;
    logic [TypeW-1:0] type_before;

    limit = resp_limit(t.kind);
    window = window_limit(t.kind, t.typ);
    gap = int'(cfg_retry_gap);
    other = 1 - t.kind;
    dropped = 1'b0;

    // predicted timeline, in request cycles
    if (t.ack_at != 0 && t.ack_at <= limit && (t.release_at == 0 || t.release_at >= t.ack_at)) begin
      acked = 1'b1;
      timed_out = 1'b0;
      withdrawn = 1'b0;
      force_end = t.ack_at + max2(window, 1);
      release_end = (t.release_at != 0) ? max2(t.release_at, t.ack_at + 1) + 1 : Never;
      other_end = min2(force_end, release_end);
      if (t.drop_at != 0 && t.drop_at <= other_end - 1) begin
        dropped = 1'b1;
        win_end = t.drop_at + 1;
        req_end = min2(t.drop_at + 1 + DropHold, force_end);
        ack_low = t.drop_at;
      end else begin
        req_end = other_end;
        win_end = req_end;
        ack_low = (t.drop_at != 0) ? min2(t.drop_at, req_end + t.tail) : req_end + t.tail;
      end
    end else begin
      acked = 1'b0;
      withdrawn = 1'b1;
      win_end = 0;
      if (t.release_at != 0 && t.release_at <= limit && (t.ack_at == 0 || t.ack_at > t.release_at)) begin
        timed_out = 1'b0;
        req_end = t.release_at + 1;
      end else begin
        timed_out = 1'b1;
        req_end = limit + 1;
      end
      ack_low = (t.ack_at == req_end) ? req_end + t.late_hold : req_end;
    end
    // the wait for the acknowledge to fall is bounded by the response time
    stuck = ack_low > req_end + limit - 1;
    idle_at = stuck ? req_end + limit : max2(req_end, ack_low) + 1;

    if (acked) begin
      count_window[t.kind][t.typ]++;
      if (dropped) count_drop++;
      else if (req_end == force_end) count_forced++;
      else count_released++;
      if (t.ack_at == limit) count_ack_at_limit++;
      if (window <= 1) count_short++;
    end else begin
      if (timed_out) count_timeout[t.kind]++;
      else count_early++;
      if (t.ack_at == req_end) count_ack_late++;
    end
    if (t.hold != 0) count_hold++;
    if (stuck) count_stuck_wait++;

    $sformat(txn_text, "kind %0d type %0d hold %0d ack %0d drop %0d tail %0d late %0d release %0d other %0d, limit %0d window %0d, start %0d",
             t.kind, t.typ, t.hold, t.ack_at, t.drop_at, t.tail, t.late_hold, t.release_at,
             t.other_at, limit, window, cycle);
    if ($test$plusargs("trace")) $display("%s", txn_text);
    type_before = model_type;
    fall_at = -1;
    offset = t.hold;
    step = 0;

    forever begin
      automatic int n = step - offset;

      // outputs seen in this cycle
      own_req = (t.kind == KindMstr) ? dfi_phymstr_req : dfi_phyupd_req;
      if (n >= 1 && !own_req && fall_at < 0) fall_at = n;

      // stimulus
      upd_start = (step == 0) && (t.kind == KindUpd);
      mstr_start = (step == 0) && (t.kind == KindMstr);
      upd_type = (t.kind == KindUpd && step == 0) ? TypeW'(t.typ) : TypeW'($urandom);
      if (step < t.hold) begin
        own_ack = 1'b1;
      end else if (acked) begin
        own_ack = (n >= t.ack_at) && !(t.drop_at != 0 && n >= t.drop_at)
            && !(fall_at >= 0 && n >= fall_at + t.tail);
      end else begin
        own_ack = (t.ack_at != 0) && (n >= t.ack_at) && (n < t.ack_at + t.late_hold);
      end
      win_release = (t.release_at != 0) && (n >= t.release_at)
          && ((t.kind == KindMstr) ? mstr_busy : upd_busy);
      dfi_phyupd_ack = (t.kind == KindUpd) ? own_ack : (t.other_at != 0 && n == t.other_at);
      dfi_phymstr_ack = (t.kind == KindMstr) ? own_ack : (t.other_at != 0 && n == t.other_at);
      #1;

      // expectations
      own_busy = (t.kind == KindMstr) ? mstr_busy : upd_busy;
      own_ready = (t.kind == KindMstr) ? mstr_ready : upd_ready;
      own_timeout = (t.kind == KindMstr) ? mstr_timeout : upd_timeout;
      other_req = (t.kind == KindMstr) ? dfi_phyupd_req : dfi_phymstr_req;
      other_busy = (t.kind == KindMstr) ? upd_busy : mstr_busy;
      other_ready = (t.kind == KindMstr) ? upd_ready : mstr_ready;
      other_timeout = (t.kind == KindMstr) ? upd_timeout : mstr_timeout;

      check("request", own_req, (n >= 1 && n < req_end));
      check("other request", other_req, 0);
      check("busy", own_busy, (step >= 1 && n < idle_at));
      check("other busy", other_busy, 0);
      if (step == 0) begin
        check("ready", own_ready, 1);
      end else if (n < idle_at) begin
        check("ready", own_ready, 0);
      end else begin
        check("ready", own_ready, !(withdrawn || stuck) || gap == 0);
      end
      check("other ready", other_ready, (step >= 1 && n < idle_at) ? 0 : (cycle >= gap_until[other]));
      check("timeout", own_timeout, timed_out && n == limit + 1);
      check("other timeout", other_timeout, 0);
      check("win_open", win_open, acked && n > t.ack_at && n < win_end);
      check("win_lost", win_lost, acked && n > t.ack_at && n < win_end && !own_ack);
      if (acked && n > t.ack_at && n < win_end) begin
        check("win_remaining", win_remaining, TimerW'(window - (n - t.ack_at)));
      end
      proto_expected = (t.hold != 0 && step == 1) || (dropped && n == t.drop_at + 1) || (stuck && n == idle_at)
          || (t.other_at != 0 && n == t.other_at + 1) || (step == 0 && proto_due == cycle);
      check("proto_err", proto_err, proto_expected);
      if (t.kind == KindUpd && step >= 1) begin
        check("dfi_phyupd_type", dfi_phyupd_type, dfi_phyupd_req ? TimerW'(t.typ) : 0);
      end else begin
        check("dfi_phyupd_type", dfi_phyupd_type, dfi_phyupd_req ? type_before : 0);
      end

      if (n >= idle_at) break;
      if (step > t.hold + 100000) begin
        errors++;
        $error("handshake never ended");
        break;
      end
      tick();
      step++;
    end

    // leave the bus idle in this cycle
    drive_idle();
    txn_text = "idle";
    if (proto_expected) proto_due = cycle;
    gap_until[t.kind] = (withdrawn || stuck) ? cycle + gap : cycle;
    if (t.kind == KindUpd) model_type = TypeW'(t.typ);
  endtask

  // random legal handshake of a given class
  typedef enum int {
    ClassWindow,
    ClassDrop,
    ClassNever,
    ClassAtLimit,
    ClassLate,
    ClassEarly,
    ClassStuck,
    ClassStuckLate
  } class_t;

  function automatic txn_t make_txn(input int kind, input class_t kind_class);
    txn_t t;
    int limit;
    int window;
    t.kind = kind;
    t.typ = $urandom_range(3, 0);
    t.hold = 0;
    t.ack_at = 0;
    t.drop_at = 0;
    t.tail = $urandom_range(3, 0);
    t.late_hold = $urandom_range(3, 1);
    t.release_at = 0;
    t.other_at = 0;
    limit = resp_limit(kind);
    window = window_limit(kind, t.typ);
    case (kind_class)
      ClassWindow, ClassAtLimit: begin
        t.ack_at = (kind_class == ClassAtLimit) ? limit : $urandom_range(limit, 1);
        if ($urandom_range(1, 0) == 1) begin
          t.release_at = t.ack_at + $urandom_range(window + 2, 0);
        end
      end
      ClassDrop: begin
        t.ack_at = $urandom_range(limit, 1);
        t.drop_at = t.ack_at + $urandom_range(max2(window, 2) - 1, 1);
        if ($urandom_range(3, 0) == 0) begin
          t.release_at = t.ack_at + $urandom_range(window, 1);
        end
      end
      ClassNever: begin
      end
      ClassLate: begin
        t.ack_at = limit + 1;
      end
      ClassEarly: begin
        t.release_at = $urandom_range(limit, 1);
        if ($urandom_range(1, 0) == 1) t.ack_at = t.release_at + 1;
      end
      ClassStuck: begin
        t.ack_at = $urandom_range(limit, 1);
        t.tail = limit + $urandom_range(4, 0);
      end
      ClassStuckLate: begin
        t.ack_at = limit + 1;
        t.late_hold = limit + $urandom_range(4, 0);
      end
      default: begin
      end
    endcase
    if ($urandom_range(9, 0) == 0) begin
      t.other_at = $urandom_range(limit, 1);
    end
    if ($urandom_range(19, 0) == 0) begin
      t.hold = min2($urandom_range(3, 1), limit);
    end
    return t;
  endfunction

  task automatic random_config();
    cfg_tphyupd_resp = TimerW'($urandom_range(24, 0));
    for (int i = 0; i < 4; i++) begin
      cfg_tphyupd_window[i*TimerW+:TimerW] = TimerW'($urandom_range(40, 2));
    end

    // below the register's range, the request falls right after the acknowledge
    if ($urandom_range(7, 0) == 0) begin
      cfg_tphyupd_window[$urandom_range(3, 0)*TimerW+:TimerW] = TimerW'($urandom_range(1, 0));
    end
    cfg_tphymstr_resp = TimerW'($urandom_range(24, 0));
    cfg_tphymstr_window = TimerW'($urandom_range(40, 2));
    cfg_retry_gap = TimerW'($urandom_range(20, 0));
  endtask

  task automatic default_config();
    cfg_tphyupd_resp = 64;
    cfg_tphyupd_window = {16'd1024, 16'd512, 16'd256, 16'd64};
    cfg_tphymstr_resp = 256;
    cfg_tphymstr_window = 1024;
    cfg_retry_gap = 64;
  endtask

  // reset, with the first cycle after it
  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    dfi_phyupd_ack = 1'b0;
    dfi_phymstr_ack = 1'b0;
    repeat (cycles) begin
      upd_start = 1'($urandom_range(1, 0));
      mstr_start = 1'b0;
      win_release = 1'b0;
      tick();
      check("dfi_phyupd_req", dfi_phyupd_req, 0);
      check("dfi_phymstr_req", dfi_phymstr_req, 0);
      check("dfi_phyupd_type", dfi_phyupd_type, 0);
      check("upd_ready", upd_ready, 0);
      check("mstr_ready", mstr_ready, 0);
      check("win_open", win_open, 0);
    end
    rst_n = 1'b1;
    model_type = '0;
    proto_due = -1;
    gap_until[KindUpd] = cycle + 1;
    gap_until[KindMstr] = cycle + 1;

    // a start in the first cycle is refused, because ready is still low
    drive_idle();
    upd_start = 1'b1;
    check_idle();
    tick();
    count_ignored++;
  endtask

  task automatic stray_ack(input int kind);
    idle_cycles(1);
    drive_idle();
    if (kind == KindUpd) dfi_phyupd_ack = 1'b1;
    else dfi_phymstr_ack = 1'b1;
    check_idle();
    proto_due = cycle + 1;
    if ($test$plusargs("trace")) $display("stray %0d at %0d", kind, cycle);
    tick();
    count_stray++;
    idle_cycles(2);
  endtask

  // a start while ready is low is ignored
  task automatic start_in_gap(input int kind);
    if (cycle >= gap_until[kind]) return;
    drive_idle();
    if (kind == KindUpd) upd_start = 1'b1;
    else mstr_start = 1'b1;
    check_idle();
    tick();
    drive_idle();
    count_ignored++;
  endtask

  // a start over a stray acknowledge, released before the request was raised
  task automatic held_release(input int kind);
    int hold_cycles;
    int release_step;
    int gap;
    int other;
    logic [TypeW-1:0] type_before;
    logic [TypeW-1:0] new_type;
    wait_ready(kind);
    idle_cycles(1);
    new_type = TypeW'($urandom_range(3, 0));
    gap = int'(cfg_retry_gap);
    other = 1 - kind;
    hold_cycles = $urandom_range(12, 4);
    release_step = min2($urandom_range(hold_cycles - 1, 1), resp_limit(kind));
    type_before = model_type;
    txn_text = "release while held";
    for (int step = 0; step <= release_step + 1; step++) begin
      drive_idle();
      upd_start = (step == 0) && (kind == KindUpd);
      mstr_start = (step == 0) && (kind == KindMstr);
      if (step == 0 && kind == KindUpd) upd_type = new_type;
      if (kind == KindUpd) dfi_phyupd_ack = 1'b1;
      else dfi_phymstr_ack = 1'b1;
      win_release = (step >= release_step) && ((kind == KindUpd) ? upd_busy : mstr_busy);
      check("dfi_phyupd_req", dfi_phyupd_req, 0);
      check("dfi_phymstr_req", dfi_phymstr_req, 0);
      check("dfi_phyupd_type", dfi_phyupd_type, 0);
      check("win_open", win_open, 0);
      check("upd_timeout", upd_timeout, 0);
      check("mstr_timeout", mstr_timeout, 0);
      check("proto_err", proto_err, (step == 1) || (step == 0 && proto_due == cycle));
      check("busy", (kind == KindUpd) ? upd_busy : mstr_busy, (step >= 1 && step <= release_step));
      check("other busy", (kind == KindUpd) ? mstr_busy : upd_busy, 0);
      if (step == 0) begin
        check("ready", (kind == KindUpd) ? upd_ready : mstr_ready, 1);
      end else begin
        check("ready", (kind == KindUpd) ? upd_ready : mstr_ready,
              (step > release_step) && gap == 0);
      end
      check("other ready", (kind == KindUpd) ? mstr_ready : upd_ready,
            (step >= 1 && step <= release_step) ? 0 : (cycle >= gap_until[other]));
      if (step <= release_step) tick();
    end
    gap_until[kind] = cycle + gap;
    if (kind == KindUpd) model_type = new_type;
    count_held_release++;

    // the acknowledge stays high a while longer, then falls with no error
    for (int step = release_step + 1; step < hold_cycles; step++) begin
      drive_idle();
      if (kind == KindUpd) dfi_phyupd_ack = 1'b1;
      else dfi_phymstr_ack = 1'b1;
      check_idle();
      tick();
    end
    idle_cycles(1);
  endtask

  // a start over an acknowledge that stays high: no request, and the attempt ends after the
  // response time with a protocol error and the retry gap
  task automatic held_stuck(input int kind);
    int limit;
    int gap;
    int other;
    int extra;
    logic [TypeW-1:0] new_type;
    wait_ready(kind);
    idle_cycles(1);
    limit = resp_limit(kind);
    gap = int'(cfg_retry_gap);
    other = 1 - kind;
    new_type = TypeW'($urandom_range(3, 0));
    txn_text = "start over a stuck acknowledge";
    for (int step = 0; step <= limit + 1; step++) begin
      drive_idle();
      upd_start = (step == 0) && (kind == KindUpd);
      mstr_start = (step == 0) && (kind == KindMstr);
      if (step == 0 && kind == KindUpd) upd_type = new_type;
      if (kind == KindUpd) dfi_phyupd_ack = 1'b1;
      else dfi_phymstr_ack = 1'b1;
      check("dfi_phyupd_req", dfi_phyupd_req, 0);
      check("dfi_phymstr_req", dfi_phymstr_req, 0);
      check("dfi_phyupd_type", dfi_phyupd_type, 0);
      check("win_open", win_open, 0);
      check("upd_timeout", upd_timeout, 0);
      check("mstr_timeout", mstr_timeout, 0);
      check("proto_err", proto_err, (step == 1) || (step == limit + 1) || (step == 0 && proto_due == cycle));
      check("busy", (kind == KindUpd) ? upd_busy : mstr_busy, (step >= 1 && step <= limit));
      check("other busy", (kind == KindUpd) ? mstr_busy : upd_busy, 0);
      if (step == 0) begin
        check("ready", (kind == KindUpd) ? upd_ready : mstr_ready, 1);
      end else begin
        check("ready", (kind == KindUpd) ? upd_ready : mstr_ready, (step > limit) && gap == 0);
      end
      check("other ready", (kind == KindUpd) ? mstr_ready : upd_ready,
            (step >= 1 && step <= limit) ? 0 : (cycle >= gap_until[other]));
      if (step <= limit) tick();
    end
    gap_until[kind] = cycle + gap;
    if (kind == KindUpd) model_type = new_type;
    count_stuck_hold++;

    // still high for a while, then it falls with no error
    extra = $urandom_range(6, 1);
    for (int step = 0; step < extra; step++) begin
      tick();
      drive_idle();
      if (kind == KindUpd) dfi_phyupd_ack = 1'b1;
      else dfi_phymstr_ack = 1'b1;
      check_idle();
    end
    tick();
    idle_cycles(1);
  endtask

  task automatic reset_in_window();
    txn_t t;
    int step;
    drive_idle();
    wait_ready(KindUpd);
    t = make_txn(KindUpd, ClassWindow);
    for (int typ = 0; typ < 4; typ++) begin
      if (window_limit(KindUpd, t.typ) < 2) t.typ = typ;
    end
    if (window_limit(KindUpd, t.typ) < 2) return;
    txn_text = "reset in a window";
    if ($test$plusargs("trace")) $display("reset in a window at %0d", cycle);
    step = 0;
    upd_start = 1'b1;
    upd_type = TypeW'(t.typ);
    forever begin
      if (step == 1) upd_start = 1'b0;
      dfi_phyupd_ack = dfi_phyupd_req || (dfi_phyupd_ack && step > 0 && $urandom_range(1, 0) == 0);
      if (win_open && (win_remaining <= 2 || $urandom_range(3, 0) == 0)) break;
      tick();
      step++;
      if (step > 200) begin
        errors++;
        $error("no window before the reset");
        break;
      end
    end
    apply_reset($urandom_range(3, 1));
    dfi_phyupd_ack = 1'b0;
  endtask

  int num_txn;
  bit scenarios_seen;

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    proto_due = -1;
    model_type = '0;
    drive_idle();
    random_config();
    if (!$value$plusargs("txns=%d", num_txn)) num_txn = 3000;

    apply_reset(4);

    // every class on both handshakes
    for (int kind = 0; kind < 2; kind++) begin
      for (int c = 0; c <= int'(ClassStuckLate); c++) begin
        wait_ready(kind);
        idle_cycles(1);
        run_txn(make_txn(kind, class_t'(c)));
      end
    end

    // random mix, new limits now and then
    for (int i = 0; i < num_txn; i++) begin
      automatic int kind = $urandom_range(1, 0);
      automatic class_t txn_class = class_t'($urandom_range(int'(ClassStuckLate), 0));
      if (i % 100 == 99) begin
        random_config();
      end
      if ($urandom_range(15, 0) == 0) start_in_gap(kind);
      if ($urandom_range(15, 0) == 0) stray_ack($urandom_range(1, 0));
      wait_ready(kind);
      idle_cycles($urandom_range(3, 0));
      if (proto_due >= cycle) idle_cycles(1);
      run_txn(make_txn(kind, txn_class));
      if ($urandom_range(199, 0) == 0) reset_in_window();
      if ($urandom_range(99, 0) == 0) held_release($urandom_range(1, 0));
      if ($urandom_range(99, 0) == 0) held_stuck($urandom_range(1, 0));
    end

    held_release(KindUpd);
    held_release(KindMstr);
    held_stuck(KindUpd);
    held_stuck(KindMstr);

    // reset limits, each type once with a forced end
    default_config();
    for (int typ = 0; typ < 4; typ++) begin
      automatic txn_t t = make_txn(KindUpd, ClassWindow);
      t.typ = typ;
      t.release_at = 0;
      t.drop_at = 0;
      t.other_at = 0;
      wait_ready(KindUpd);
      idle_cycles(1);
      run_txn(t);
    end
    begin
      automatic txn_t t = make_txn(KindMstr, ClassNever);
      t.other_at = 0;
      wait_ready(KindMstr);
      idle_cycles(1);
      run_txn(t);
      start_in_gap(KindMstr);
    end
    reset_in_window();
    wait_ready(KindUpd);
    idle_cycles(2);

    $display("windows upd per type: %0d %0d %0d %0d, mstr per type: %0d",
             count_window[0][0], count_window[0][1], count_window[0][2], count_window[0][3],
             count_window[1][0] + count_window[1][1] + count_window[1][2] + count_window[1][3]);
    $display("forced %0d released %0d dropped %0d timeouts %0d/%0d early %0d", count_forced,
             count_released, count_drop, count_timeout[0], count_timeout[1], count_early);
    $display("ack at limit %0d, ack in withdrawal cycle %0d, held start %0d, stray %0d, ignored %0d",
             count_ack_at_limit, count_ack_late, count_hold, count_stray, count_ignored);
    $display("windows below two cycles %0d, released while held %0d", count_short,
             count_held_release);
    $display("acknowledge stuck after the request %0d, stuck over a start %0d", count_stuck_wait,
             count_stuck_hold);
    // every scenario must have run
    scenarios_seen = count_forced > 0 && count_released > 0 && count_drop > 0 && count_early > 0
        && count_timeout[KindUpd] > 0 && count_timeout[KindMstr] > 0 && count_ack_at_limit > 0
        && count_ack_late > 0 && count_hold > 0 && count_stray > 0 && count_ignored > 0
        && count_short > 0 && count_held_release > 0 && count_stuck_wait > 0 && count_stuck_hold > 0;
    for (int typ = 0; typ < 4; typ++) begin
      if (count_window[KindUpd][typ] == 0) scenarios_seen = 1'b0;
    end
    if (count_window[KindMstr][0] + count_window[KindMstr][1] + count_window[KindMstr][2]
        + count_window[KindMstr][3] == 0) begin
      scenarios_seen = 1'b0;
    end
    if (!scenarios_seen) begin
      errors++;
      $error("a scenario class never ran");
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED fmp_phyupd_tb: %0d checks over %0d cycles", checks, cycle);
    end else begin
      $error("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
