// Port-only models of the ASAP7 fakeram7 macros tiled by abr_ram, for lint and elaboration.

// A model has no contents, so its read data is undriven and its inputs are unused. The
// macros share one file.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

(* blackbox *)
module fakeram7_2048x39 (
  output [38:0] rd_out,
  input  [10:0] addr_in,
  input         we_in,
  input  [38:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x28 (
  output [27:0] rd_out,
  input  [5:0]  addr_in,
  input         we_in,
  input  [27:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */
