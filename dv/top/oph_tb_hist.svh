  // Score histogram tests

  task automatic run_hist_test(input string name, output bit found);
    found = 1'b0;
  endtask
