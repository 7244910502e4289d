// Random Vmin sweeps against the C model

task automatic vminrand_dispatch(input string name, output bit found);
  found = 1'b0;
endtask
