package fmp_tb_bus_pkg;

  localparam int BUS_WRITE = 0;
  localparam int BUS_READ = 1;
  localparam int BUS_WRITE_ERROR = 2;
  localparam int BUS_ACCESS = 3;
  localparam int BUS_CODE_WRITE = 4;
  localparam int BUS_CODE_READ = 5;

  // a code access carries {fsp, lane, group, active} in the address
  typedef struct {
    int ticket;
    int op;
    bit write;
    logic [15:0] addr;
    logic [71:0] data;
  } bus_request_t;

  // requests of the test processes to the bus driver of the testbench; the answer holds the error
  // flag above the read data
  class fmp_tb_bus;

    bus_request_t requests[$];
    logic [72:0] answers[int];
    int tickets = 0;
    event posted;
    event answered;

    task call(int op, bit write, logic [15:0] addr, logic [71:0] data, output logic [72:0] answer);
      int ticket;
      ticket = tickets++;
      requests.push_back('{ticket, op, write, addr, data});
      ->posted;
      while (!answers.exists(ticket)) @(answered);
      answer = answers[ticket];
      answers.delete(ticket);
    endtask

    function void reply(int ticket, logic [72:0] answer);
      answers[ticket] = answer;
      ->answered;
    endfunction

  endclass

endpackage
