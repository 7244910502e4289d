// Testbench CAM array whose contents and faults live in the C model.
module abr_cam_model
  import abr_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter int unsigned Inst = NumRoms
) (
    input  logic                   clk_i,
    input  logic                   we_i,
    input  logic [  CamEntryW-1:0] wentry_i,
    input  logic [    CamBits-1:0] wdata_i,
    input  logic                   wvalid_i,
    input  logic                   re_i,
    input  logic [  CamEntryW-1:0] rentry_i,
    output logic [CamWordBits-1:0] rdata_o,
    input  logic                   search_i,
    input  logic [    CamBits-1:0] key_i,
    output logic [ CamEntries-1:0] match_o
);

  import "DPI-C" function void abr_rc_cam_write(
    input int              inst,
    input int              entry,
    input longint unsigned data,
    input int              valid
  );

  import "DPI-C" function longint unsigned abr_rc_cam_read(
    input int inst,
    input int entry
  );

  import "DPI-C" function void abr_rc_cam_search(
    input  int              inst,
    input  longint unsigned key,
    output longint unsigned match
  );

  // Read and search go before the write of the same edge, so they see the
  // array as it was before it. Outputs hold until the next read or search.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    longint unsigned word;
    longint unsigned match;
    if (re_i) begin
      word = abr_rc_cam_read(int'(Inst), int'(rentry_i));
      rdata_o <= word[CamWordBits-1:0];
    end
    if (search_i) begin
      abr_rc_cam_search(int'(Inst), 64'(key_i), match);
      match_o <= match[CamEntries-1:0];
    end
    if (we_i) begin
      abr_rc_cam_write(int'(Inst), int'(wentry_i), 64'(wdata_i), int'(wvalid_i));
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // RESET WINDOW MONITOR
  abr_pin_watch_pkg::reset_window                 window = new();
  logic                                           we_last;
  logic                           [CamEntryW-1:0] wentry_last;
  logic                           [  CamBits-1:0] wdata_last;
  logic                                           wvalid_last;
  logic                                           re_last;
  logic                           [CamEntryW-1:0] rentry_last;
  logic                                           search_last;
  logic                           [  CamBits-1:0] key_last;

  always @(negedge abr_pin_watch_pkg::core_rst_n) window.fall();

  always @(we_i or wentry_i or wdata_i or wvalid_i or re_i or rentry_i or search_i or key_i) begin
    string moved;
    moved = "";
    if (we_i !== we_last) moved = {moved, " we_i"};
    if (wentry_i !== wentry_last) moved = {moved, " wentry_i"};
    if (wdata_i !== wdata_last) moved = {moved, " wdata_i"};
    if (wvalid_i !== wvalid_last) moved = {moved, " wvalid_i"};
    if (re_i !== re_last) moved = {moved, " re_i"};
    if (rentry_i !== rentry_last) moved = {moved, " rentry_i"};
    if (search_i !== search_last) moved = {moved, " search_i"};
    if (key_i !== key_last) moved = {moved, " key_i"};
    we_last     = we_i;
    wentry_last = wentry_i;
    wdata_last  = wdata_i;
    wvalid_last = wvalid_i;
    re_last     = re_i;
    rentry_last = rentry_i;
    search_last = search_i;
    key_last    = key_i;
    window.note(moved);
  end

  always @(posedge clk_i) if (window.clock_edge()) window.judge($sformatf("CAM %0d", Inst));

endmodule
