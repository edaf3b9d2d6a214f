  task automatic run_lp_test(input string name, output bit found);
    found = 1'b0;
  endtask
