  task automatic run_train_test(input string name, output bit found);
    found = 1'b0;
  endtask
