module fmp_fifo_tb;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one queue under test with its own reference
  `define FIFO_CASE(NAME, W, D, A)                                                         \
  logic NAME``_flush;                                                                       \
  logic NAME``_s_valid;                                                                     \
  logic NAME``_s_ready;                                                                     \
  logic [W-1:0] NAME``_s_data;                                                              \
  logic NAME``_m_valid;                                                                     \
  logic NAME``_m_ready;                                                                     \
  logic [W-1:0] NAME``_m_data;                                                              \
  logic [A:0] NAME``_count;                                                                 \
  logic [W-1:0] NAME``_model[$];                                                            \
  int NAME``_pushes;                                                                        \
  int NAME``_pops;                                                                          \
  int NAME``_full;                                                                          \
  fmp_fifo #(                                                                               \
    .WIDTH(W),                                                                              \
    .DEPTH(D),                                                                              \
    .ADDR_W(A)                                                                              \
  ) u_``NAME (                                                                              \
    .clk(clk),                                                                              \
    .rst_n(rst_n),                                                                          \
    .flush(NAME``_flush),                                                                   \
    .s_valid(NAME``_s_valid),                                                               \
    .s_ready(NAME``_s_ready),                                                               \
    .s_data(NAME``_s_data),                                                                 \
    .m_valid(NAME``_m_valid),                                                               \
    .m_ready(NAME``_m_ready),                                                               \
    .m_data(NAME``_m_data),                                                                 \
    .count(NAME``_count)                                                                    \
  );                                                                                        \
  task automatic NAME``_step(input int push_pct, input int pop_pct, input int flush_pct);   \
    bit room;                                                                               \
    checks++;                                                                               \
    if (NAME``_s_ready !== (NAME``_model.size() < D)                                        \
        || NAME``_m_valid !== (NAME``_model.size() != 0)                                    \
        || int'(NAME``_count) != NAME``_model.size()) begin                                 \
      errors++;                                                                             \
      $error("%s cycle %0d: ready %b valid %b count %0d, model holds %0d", `"NAME`", cycle, \
             NAME``_s_ready, NAME``_m_valid, NAME``_count, NAME``_model.size());            \
    end                                                                                     \
    if (NAME``_model.size() != 0 && NAME``_m_data !== NAME``_model[0]) begin                \
      errors++;                                                                             \
      $error("%s cycle %0d: head %h, expected %h", `"NAME`", cycle, NAME``_m_data,          \
             NAME``_model[0]);                                                              \
    end                                                                                     \
    if (NAME``_model.size() == D) NAME``_full++;                                            \
    NAME``_flush = ($urandom_range(99, 0) < flush_pct);                                     \
    NAME``_s_valid = ($urandom_range(99, 0) < push_pct);                                    \
    NAME``_s_data = W'({$urandom, $urandom});                                               \
    NAME``_m_ready = ($urandom_range(99, 0) < pop_pct);                                     \
    if (NAME``_flush) begin                                                                 \
      NAME``_model.delete();                                                                \
    end else begin                                                                          \
      room = (NAME``_model.size() < D);                                                     \
      if (NAME``_m_ready && NAME``_model.size() != 0) begin                                 \
        void'(NAME``_model.pop_front());                                                    \
        NAME``_pops++;                                                                      \
      end                                                                                   \
      if (NAME``_s_valid && room) begin                                                     \
        NAME``_model.push_back(NAME``_s_data);                                              \
        NAME``_pushes++;                                                                    \
      end                                                                                   \
    end                                                                                     \
  endtask

  `FIFO_CASE(pow2, 8, 4, 2)
  `FIFO_CASE(odd, 13, 5, 3)
  `FIFO_CASE(single, 72, 1, 1)
  `FIFO_CASE(deep, 16, 16, 4)

  task automatic idle_all();
    pow2_flush = 1'b0;
    pow2_s_valid = 1'b0;
    pow2_s_data = '0;
    pow2_m_ready = 1'b0;
    odd_flush = 1'b0;
    odd_s_valid = 1'b0;
    odd_s_data = '0;
    odd_m_ready = 1'b0;
    single_flush = 1'b0;
    single_s_valid = 1'b0;
    single_s_data = '0;
    single_m_ready = 1'b0;
    deep_flush = 1'b0;
    deep_s_valid = 1'b0;
    deep_s_data = '0;
    deep_m_ready = 1'b0;
  endtask

  task automatic clear_models();
    pow2_model.delete();
    odd_model.delete();
    single_model.delete();
    deep_model.delete();
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // phases of fill and drain pressure
  task automatic run_phase(input int cycles, input int push_pct, input int pop_pct,
                           input int flush_pct);
    repeat (cycles) begin
      pow2_step(push_pct, pop_pct, flush_pct);
      odd_step(push_pct, pop_pct, flush_pct);
      single_step(push_pct, pop_pct, flush_pct);
      deep_step(push_pct, pop_pct, flush_pct);
      tick();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    idle_all();
    repeat (3) tick();
    rst_n = 1'b1;
    clear_models();

    run_phase(2000, 50, 50, 0);
    run_phase(1000, 90, 20, 0);
    run_phase(1000, 20, 90, 0);
    run_phase(2000, 70, 70, 2);
    run_phase(1000, 100, 100, 0);

    // reset with the queues partly full, then traffic in the first cycle after it
    run_phase(7, 100, 0, 0);
    rst_n = 1'b0;
    idle_all();
    tick();
    rst_n = 1'b1;
    clear_models();
    run_phase(2000, 60, 40, 1);

    $display("pushes %0d %0d %0d %0d, full cycles %0d %0d %0d %0d", pow2_pushes, odd_pushes,
             single_pushes, deep_pushes, pow2_full, odd_full, single_full, deep_full);
    if (errors == 0 && checks > 0 && pow2_full > 0 && odd_full > 0 && deep_full > 0) begin
      $display("TEST PASSED fmp_fifo_tb: %0d checks over %0d cycles", checks, cycle);
    end else begin
      $error("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
