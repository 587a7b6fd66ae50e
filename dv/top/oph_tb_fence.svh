  // Engine fencing tests

  task automatic run_fence_test(input string name, output bit found);
    found = 1'b0;
  endtask
