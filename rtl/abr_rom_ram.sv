// ROM array of one instance: testbench model in simulation, a fakeram7 macro read only in synthesis.
module abr_rom_ram
  import abr_romcam_pkg::*;
#(
    // The instance number serves the testbench model alone
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned Inst = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic [RomAddrW-1:0] addr_i,
    output logic [ RomBits-1:0] rdata_o
);

`ifndef ABR_SYNTH

  abr_rom_model #(
      .Inst(Inst)
  ) u_array (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .addr_i (addr_i),
      .rdata_o(rdata_o)
  );

`else

  // MACRO
  // ASAP7 has no ROM macro, so a fakeram7 SRAM of the same bit count stands
  // in and is never written. A row holds four words side by side.
  localparam int unsigned WordSelW = $clog2(RomMux);
  localparam int unsigned RowBits = RomMux * RomBits;

  logic [ RowBits-1:0] row_data;
  logic [WordSelW-1:0] word_q;

  fakeram7_256x256 u_macro (
      .clk    (clk_i),
      .ce_in  (en_i),
      .we_in  (1'b0),
      .addr_in(addr_i[RomAddrW-1:WordSelW]),
      .wd_in  ({RowBits{1'b0}}),
      .rd_out (row_data)
  );

  // Word select
  // The macro holds rd_out until its next read, so the select follows reads
  // only. It needs no reset because read data before the first read is
  // undefined anyway.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      word_q <= addr_i[WordSelW-1:0];
    end
  end

  assign rdata_o = row_data[word_q*RomBits+:RomBits];

`endif

endmodule
