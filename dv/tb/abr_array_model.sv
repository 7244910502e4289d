// Testbench physical array whose contents and faults live in the C model.
module abr_array_model
  import abr_pkg::*;
#(
    parameter int unsigned Rows = TagPhysRows,
    parameter int unsigned Bits = TagPhysBits
) (
    input  logic            clk_i,
    input  logic [MemW-1:0] mem_i,
    input  logic            en_i,
    input  logic            we_i,
    input  logic [RowW-1:0] row_i,
    input  logic [ColW-1:0] col_i,
    input  logic [Bits-1:0] wdata_i,
    output logic [Bits-1:0] rdata_o
);

  import "DPI-C" function void abr_dpi_write(
    input int                   mem,
    input int                   row,
    input int                   col,
    input bit [MaxPhysBits-1:0] data
  );

  import "DPI-C" function void abr_dpi_read(
    input  int                   mem,
    input  int                   row,
    input  int                   col,
    output bit [MaxPhysBits-1:0] data
  );

  // A row past the array is dropped and counted by the C model, so a bad steered
  // address shows in abr_dpi_bad_accesses instead of stopping the run.
  // The read returns the widest shape, and only the low Bits belong to this one.
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk_i) begin
    bit [MaxPhysBits-1:0] rdata;
    if (en_i) begin
      if (we_i) begin
        abr_dpi_write(int'(mem_i), int'(row_i), int'(col_i), MaxPhysBits'(wdata_i));
      end else begin
        abr_dpi_read(int'(mem_i), int'(row_i), int'(col_i), rdata);
        rdata_o <= rdata[Bits-1:0];
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // RESET WINDOW MONITOR
  abr_pin_watch_pkg::reset_window            window = new();
  logic                                      en_last;
  logic                                      we_last;
  logic                           [RowW-1:0] row_last;
  logic                           [ColW-1:0] col_last;
  logic                           [Bits-1:0] wdata_last;

  always @(negedge abr_pin_watch_pkg::core_rst_n) window.fall();

  always @(en_i or we_i or row_i or col_i or wdata_i) begin
    string moved;
    moved = "";
    if (en_i !== en_last) moved = {moved, " en_i"};
    if (we_i !== we_last) moved = {moved, " we_i"};
    if (row_i !== row_last) moved = {moved, " row_i"};
    if (col_i !== col_last) moved = {moved, " col_i"};
    if (wdata_i !== wdata_last) moved = {moved, " wdata_i"};
    en_last    = en_i;
    we_last    = we_i;
    row_last   = row_i;
    col_last   = col_i;
    wdata_last = wdata_i;
    window.note(moved);
  end

  always @(posedge clk_i) if (window.clock_edge()) window.judge($sformatf("memory %0d", mem_i));

  // SHAPE CHECK
  initial begin
    assert (Rows <= MaxPhysRows && Bits <= MaxPhysBits)
    else $fatal(1, "abr_array_model: %0d x %0d exceeds the largest shape", Rows, Bits);
  end

endmodule
