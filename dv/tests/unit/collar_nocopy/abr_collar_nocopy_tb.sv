// Collar testbench on collars built without the copy path.
`include "../collar/abr_collar_tb.sv"

module abr_collar_nocopy_tb;
  abr_collar_tb #(.HasCopy(1'b0)) u_tb ();
endmodule
