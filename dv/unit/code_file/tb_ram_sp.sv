`timescale 1ns / 1ps

module tb_ram_sp;

  logic clk = 1'b0;
  always #1.39 clk = ~clk;

  int errors = 0;

  // flops, one macro column set, and banked macros
  `define FMP_RAM_CASE(NAME, D, W, A) \
    logic NAME``_enable; \
    logic NAME``_write_enable; \
    logic [A-1:0] NAME``_addr; \
    logic [W-1:0] NAME``_write_data; \
    logic [W-1:0] NAME``_read_data; \
    fmp_ram_sp #(.DEPTH(D), .WIDTH(W), .ADDR_W(A)) u_``NAME ( \
      .clk(clk), \
      .enable(NAME``_enable), \
      .write_enable(NAME``_write_enable), \
      .addr(NAME``_addr), \
      .write_data(NAME``_write_data), \
      .read_data(NAME``_read_data) \
    ); \
    initial begin : run_``NAME \
      logic [W-1:0] model [0:D-1]; \
      logic [W-1:0] expected; \
      bit written [0:D-1]; \
      bit expect_valid; \
      expect_valid = 1'b0; \
      NAME``_enable = 1'b0; \
      NAME``_write_enable = 1'b0; \
      NAME``_addr = '0; \
      NAME``_write_data = '0; \
      for (int i = 0; i < D; i++) written[i] = 1'b0; \
      repeat (4000) begin \
        @(posedge clk); \
        #0.1; \
        if (expect_valid && NAME``_read_data !== expected) begin \
          $error("%s: read data %h, expected %h", `"NAME`", NAME``_read_data, expected); \
          errors++; \
        end \
        NAME``_enable = ($urandom_range(0, 3) != 0); \
        NAME``_write_enable = 1'($urandom_range(0, 1)); \
        NAME``_addr = A'($urandom_range(0, D - 1)); \
        NAME``_write_data = W'({$urandom, $urandom, $urandom}); \
        if (NAME``_enable && NAME``_write_enable) begin \
          model[NAME``_addr] = NAME``_write_data; \
          written[NAME``_addr] = 1'b1; \
        end else if (NAME``_enable && written[NAME``_addr]) begin \
          expected = model[NAME``_addr]; \
          expect_valid = 1'b1; \
        end else if (NAME``_enable) begin \
          expect_valid = 1'b0; \
        end \
      end \
    end

  `FMP_RAM_CASE(small, 12, 72, 4)
  `FMP_RAM_CASE(code, 192, 72, 8)
  `FMP_RAM_CASE(table, 256, 84, 8)
  `FMP_RAM_CASE(banked, 600, 40, 10)

  initial begin
    repeat (4010) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
