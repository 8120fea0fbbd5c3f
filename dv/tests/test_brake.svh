  // POWER BRAKE TESTS

  task automatic dispatch_brake(input string name, output bit found);
    found = 1'b0;
  endtask
