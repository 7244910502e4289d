// CAM array of one instance: testbench model in simulation, the CAM macro black box in synthesis.
module abr_cam_ram
  import abr_pkg::*;
  import abr_romcam_pkg::*;
#(
    // The instance number serves the testbench model alone
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned Inst = NumRoms
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                   clk_i,
    // Write
    input  logic                   we_i,
    input  logic [  CamEntryW-1:0] wentry_i,
    input  logic [    CamBits-1:0] wdata_i,
    input  logic                   wvalid_i,
    // Read, {valid, data}
    input  logic                   re_i,
    input  logic [  CamEntryW-1:0] rentry_i,
    output logic [CamWordBits-1:0] rdata_o,
    // Search
    input  logic                   search_i,
    input  logic [    CamBits-1:0] key_i,
    output logic [ CamEntries-1:0] match_o
);

`ifndef ABR_SYNTH

  abr_cam_model #(
      .Inst(Inst)
  ) u_array (
      .clk_i   (clk_i),
      .we_i    (we_i),
      .wentry_i(wentry_i),
      .wdata_i (wdata_i),
      .wvalid_i(wvalid_i),
      .re_i    (re_i),
      .rentry_i(rentry_i),
      .rdata_o (rdata_o),
      .search_i(search_i),
      .key_i   (key_i),
      .match_o (match_o)
  );

`else

  abr_cam_macro u_macro (
      .clk      (clk_i),
      .we_in    (we_i),
      .waddr_in (wentry_i),
      .wd_in    (wdata_i),
      .wvalid_in(wvalid_i),
      .re_in    (re_i),
      .raddr_in (rentry_i),
      .rd_out   (rdata_o),
      .search_in(search_i),
      .key_in   (key_i),
      .match_out(match_o)
  );

`endif

endmodule
