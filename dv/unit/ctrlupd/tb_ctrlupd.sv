`include "fmp_defs.vh"

module tb_ctrlupd;

  localparam int MIN_CYCLES = 8;
  localparam int MAX_CYCLES = 64;
  localparam int ROUNDS = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`FMP_OWNER_W-1:0] owner;
  logic release_window = 1'b0;
  logic dfi_ctrlupd_req = 1'b0;
  wire dfi_ctrlupd_ack;
  wire ctrlupd_claim;
  wire ctrlupd_win_open;
  wire ctrlupd_lost;
  wire [`FMP_TIMER_W-1:0] ctrlupd_remaining;
  wire [`FMP_TIMER_W-1:0] ctrlupd_room;
  wire err_ctrlupd;
  int errors = 0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // arbiter model: the claim is granted from NONE in the next cycle and held while claimed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) owner <= `FMP_OWNER_NONE;
    else if (ctrlupd_claim) owner <= `FMP_OWNER_CTRLUPD;
    else owner <= `FMP_OWNER_NONE;
  end

  fmp_ctrlupd dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tctrlupd_min(16'(MIN_CYCLES)),
      .cfg_tctrlupd_max(16'(MAX_CYCLES)),
      .owner(owner),
      .phy_req(1'b0),
      .ctrlupd_grant(owner == `FMP_OWNER_CTRLUPD),
      .ctrlupd_work(1'b1),
      .ctrlupd_release(release_window),
      .ctrlupd_claim(ctrlupd_claim),
      .ctrlupd_win_open(ctrlupd_win_open),
      .ctrlupd_lost(ctrlupd_lost),
      .ctrlupd_remaining(ctrlupd_remaining),
      .ctrlupd_room(ctrlupd_room),
      .err_ctrlupd(err_ctrlupd),
      .dfi_ctrlupd_req(dfi_ctrlupd_req),
      .dfi_ctrlupd_ack(dfi_ctrlupd_ack)
  );

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // one request: held until the acknowledge, then either released by the window's end or
  // dropped under the acknowledge with the release withheld
  task automatic request(bit drop, int hold);
    int count;
    int err_seen;
    dfi_ctrlupd_req <= 1'b1;
    count = 0;
    do begin
      @(posedge clk);
      count++;
    end while (!dfi_ctrlupd_ack && count <= MIN_CYCLES);
    if (!dfi_ctrlupd_ack) begin
      fail("no acknowledge within T_CTRLUPD.MIN with work pending");
      dfi_ctrlupd_req <= 1'b0;
      return;
    end
    repeat (hold) @(posedge clk);
    err_seen = 0;
    if (drop) begin
      // the acknowledge must fall within four cycles of the request although the window is not released
      dfi_ctrlupd_req <= 1'b0;
      count = 0;
      do begin
        @(posedge clk);
        count++;
        if (err_ctrlupd) err_seen++;
      end while (dfi_ctrlupd_ack && count < MAX_CYCLES);
      // count 1 is the first cycle with the request low, so the acknowledge is low by count 5
      if (count > 5) fail($sformatf("acknowledge low only in cycle %0d after the request dropped under it", count));
      repeat (3) begin
        @(posedge clk);
        if (err_ctrlupd) err_seen++;
      end
      if (err_seen != 1) fail($sformatf("%0d error pulses for a request dropped under the acknowledge", err_seen));
    end else begin
      release_window <= 1'b1;
      count = 0;
      do begin
        @(posedge clk);
        count++;
      end while (dfi_ctrlupd_ack && count < MAX_CYCLES);
      if (dfi_ctrlupd_ack) fail("acknowledge held after the release");
      dfi_ctrlupd_req <= 1'b0;
      @(posedge clk);
      release_window <= 1'b0;
      repeat (2) begin
        @(posedge clk);
        if (err_ctrlupd) fail("error pulse for a legal request");
      end
    end
    repeat ($urandom_range(6, 1)) @(posedge clk);
  endtask

  // the acknowledge never outlives T_CTRLUPD.MAX of its request
  int high_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      high_cycles <= dfi_ctrlupd_req ? high_cycles + 1 : 0;
      if (dfi_ctrlupd_ack && high_cycles >= MAX_CYCLES) fail("acknowledge past T_CTRLUPD.MAX");
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    for (int round = 0; round < ROUNDS; round++) request($urandom_range(1, 0), $urandom_range(20, 0));
    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED ctrlupd");
    else $display("TEST FAILED ctrlupd: %0d errors", errors);
    $finish;
  end

endmodule
