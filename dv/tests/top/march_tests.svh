// March detection tests
task automatic march_dispatch(input string name, output bit found);
  found = 1'b0;
endtask
