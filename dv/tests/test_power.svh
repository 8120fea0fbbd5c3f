// Tests of the power group.

task automatic dispatch_power(input string name, output bit found);
  found = 1'b0;
endtask
