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
  // The read port is judged as the SRAM array model judges its pins
  // The processes share the monitor's state, so it is written with blocking
  // assignments.
  /* verilator lint_off BLKSEQ */
  realtime                edge_time;
  realtime                fall_time;
  bit                     edge_seen;
  realtime                move_stamps[$];
  string                  move_pins  [$];
  logic                   en_last;
  logic    [RomAddrW-1:0] addr_last;

  initial begin
    edge_time = 0.0;
    fall_time = -1.0;
    edge_seen = 1'b0;
  end

  always @(negedge abr_pin_watch_pkg::core_rst_n) fall_time = $realtime;

  always @(en_i or addr_i) begin
    string moved;
    moved = "";
    if (en_i !== en_last) moved = {moved, " en_i"};
    if (addr_i !== addr_last) moved = {moved, " addr_i"};
    en_last   = en_i;
    addr_last = addr_i;
    if (moved != "" && $realtime > edge_time) begin
      if (move_stamps.size() != 0 && move_stamps[$] <= edge_time) begin
        move_stamps.delete();
        move_pins.delete();
      end
      move_stamps.push_back($realtime);
      move_pins.push_back(moved);
    end
  end

  always @(posedge clk_i) begin
    if (edge_seen && fall_time > edge_time)
      abr_pin_watch_pkg::judge($sformatf("ROM %0d", Inst), fall_time, $realtime, move_stamps,
                               move_pins);
    edge_time = $realtime;
    edge_seen = 1'b1;
  end
  /* verilator lint_on BLKSEQ */

endmodule
