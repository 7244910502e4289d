// Directed Vmin sweep tests

task automatic vmin_dispatch(input string name, output bit found);
  found = 1'b0;
endtask
