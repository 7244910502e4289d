// Behavioural models of the ASAP7 fakeram7 macros tiled by abr_ram and abr_rom_ram, for lint, elaboration and simulation.

// A read loads rd_out at the clock edge, and rd_out holds through writes and idle
// cycles, which is what abr_ram relies on. Synthesis reads these modules as black
// boxes. The macros share one file.
/* verilator lint_off DECLFILENAME */

(* blackbox *)
module fakeram7_2048x39 (
  output reg [38:0] rd_out,
  input      [10:0] addr_in,
  input             we_in,
  input      [38:0] wd_in,
  input             clk,
  input             ce_in
);
  reg [38:0] mem [0:2047];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

(* blackbox *)
module fakeram7_64x28 (
  output reg [27:0] rd_out,
  input      [5:0]  addr_in,
  input             we_in,
  input      [27:0] wd_in,
  input             clk,
  input             ce_in
);
  reg [27:0] mem [0:63];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

(* blackbox *)
module fakeram7_256x256 (
  output reg [255:0] rd_out,
  input      [7:0]   addr_in,
  input              we_in,
  input      [255:0] wd_in,
  input              clk,
  input              ce_in
);
  reg [255:0] mem [0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

/* verilator lint_on DECLFILENAME */

