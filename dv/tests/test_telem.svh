// Tests of the telem group.

task automatic dispatch_telem(input string name, output bit found);
  found = 1'b0;
endtask
