// Black box of the 64-entry CAM macro with a 48-bit word and a valid bit per entry.

/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module abr_cam_macro (
  input         clk,
  input         we_in,
  input  [5:0]  waddr_in,
  input  [47:0] wd_in,
  input         wvalid_in,
  input         re_in,
  input  [5:0]  raddr_in,
  output [48:0] rd_out,
  input         search_in,
  input  [47:0] key_in,
  output [63:0] match_out
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
