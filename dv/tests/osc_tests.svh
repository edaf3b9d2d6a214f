  task automatic run_osc_test(input string name, output bit found);
    found = 1'b0;
  endtask
