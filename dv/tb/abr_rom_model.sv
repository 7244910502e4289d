// Testbench ROM array whose image and faults live in the C model.
module abr_rom_model
  import abr_romcam_pkg::*;
#(
    parameter int unsigned Inst = 0
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic [RomAddrW-1:0] addr_i,
    output logic [ RomBits-1:0] rdata_o
);

  import "DPI-C" function longint unsigned abr_rc_rom_read(
    input int inst,
    input int addr
  );

  // The word read is held until the next read
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rdata_o <= abr_rc_rom_read(int'(Inst), int'(addr_i));
    end
  end

  // RESET WINDOW MONITOR
  abr_pin_watch_pkg::reset_window                window = new();
  logic                                          en_last;
  logic                           [RomAddrW-1:0] addr_last;

  always @(negedge abr_pin_watch_pkg::core_rst_n) window.fall();

  always @(en_i or addr_i) begin
    string moved;
    moved = "";
    if (en_i !== en_last) moved = {moved, " en_i"};
    if (addr_i !== addr_last) moved = {moved, " addr_i"};
    en_last   = en_i;
    addr_last = addr_i;
    window.note(moved);
  end

  always @(posedge clk_i) if (window.clock_edge()) window.judge($sformatf("ROM %0d", Inst));

endmodule
