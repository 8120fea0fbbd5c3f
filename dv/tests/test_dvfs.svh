// Tests of the dvfs group.

task automatic dispatch_dvfs(input string name, output bit found);
  found = 1'b0;
endtask
