module fmp_fifo_sva #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  parameter int ADDR_W = 2
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic s_valid,
  input logic s_ready,
  input logic [WIDTH-1:0] s_data,
  input logic m_valid,
  input logic m_ready,
  input logic [WIDTH-1:0] m_data,
  input logic [ADDR_W:0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  // reference queue
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      expected.delete();
    end else begin
      if (pop) begin
        a_data_order :
        assert (expected.size() != 0 && m_data == expected[0])
        else $error("fifo pops %h, expected %h", m_data, expected.size() != 0 ? expected[0] : '0);
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (push) begin
        expected.push_back(s_data);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      a_count_model :
      assert (int'(count) == expected.size() && expected.size() <= DEPTH)
      else $error("fifo count %0d, expected %0d", count, expected.size());
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_count_bound :
  assert property (count <= DEPTH);
  a_ready_full :
  assert property (s_ready == (count != DEPTH));
  a_valid_empty :
  assert property (m_valid == (count != 0));
  a_no_push_full :
  assert property (count == DEPTH |-> !push);
  a_no_pop_empty :
  assert property (count == 0 |-> !pop);
  a_count_step :
  assert property (!flush |=> int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)));
  a_flush_empty :
  assert property (flush |=> count == 0 && !m_valid);
  a_reset_empty :
  assert property (disable iff (1'b0) !rst_n |=> count == 0 && !m_valid);

endmodule

bind fmp_fifo fmp_fifo_sva #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH),
  .ADDR_W(ADDR_W)
) u_fifo_sva (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .s_valid(s_valid),
  .s_ready(s_ready),
  .s_data(s_data),
  .m_valid(m_valid),
  .m_ready(m_ready),
  .m_data(m_data),
  .count(count)
);
