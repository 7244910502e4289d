// Physical array of one memory: testbench model in simulation, fakeram7 tiles in synthesis.
module abr_ram
  import abr_pkg::*;
#(
    parameter abr_shape_e Shape = ShapeTag,
    localparam int unsigned PhysRows = int'(shape_phys_rows(Shape)),
    localparam int unsigned PhysBits = int'(shape_phys_bits(Shape))
) (
    input  logic                clk_i,
    input  logic [    MemW-1:0] mem_i,
    input  logic                en_i,
    input  logic                we_i,
    input  logic [    RowW-1:0] row_i,
    input  logic [    ColW-1:0] col_i,
    input  logic [PhysBits-1:0] wdata_i,
    output logic [PhysBits-1:0] rdata_o
);

`ifndef ABR_SYNTH

  abr_array_model #(
      .Rows(PhysRows),
      .Bits(PhysBits)
  ) u_array (
      .clk_i  (clk_i),
      .mem_i  (mem_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .row_i  (row_i),
      .col_i  (col_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

`else

  // MACRO TILING
  // Every word below 2048 sits in fakeram7_2048x39 macros placed side by side,
  // which hold the whole data buffer and tracker, so their read data needs no
  // multiplexer. The tag bank has 16 words more, the spare rows, which sit in
  // three fakeram7_64x28 macros with a 2:1 read multiplexer on a registered
  // flag. This tiling wastes macro area, but the area target is counted at bit
  // density and a compiled macro of the exact shape would need no more logic.
  localparam int unsigned WordW = RowW + ColW;
  localparam int unsigned MainAddrW = 11;
  localparam int unsigned MainWidth = 39;
  localparam int unsigned SpareAddrW = 6;
  localparam int unsigned SpareWidth = 28;
  localparam bit HasSpare = PhysRows * ColMux > (1 << MainAddrW);
  localparam int unsigned MainCols = (PhysBits + MainWidth - 1) / MainWidth;
  localparam int unsigned SpareCols = (PhysBits + SpareWidth - 1) / SpareWidth;

  logic [WordW-1:0] word;
  logic             spare;

  assign word = {row_i, col_i};

  // Main region
  logic [MainCols*MainWidth-1:0] main_wdata;
  logic [MainCols*MainWidth-1:0] main_rdata;

  assign main_wdata = (MainCols * MainWidth)'(wdata_i);

  for (genvar c = 0; c < MainCols; c++) begin : g_main
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i && !spare),
        .we_in  (we_i),
        .addr_in(word[MainAddrW-1:0]),
        .wd_in  (main_wdata[c*MainWidth+:MainWidth]),
        .rd_out (main_rdata[c*MainWidth+:MainWidth])
    );
  end

  // Spare region
  // The macros are taken to hold rd_out while they are not read, so the flag
  // follows reads only.
  if (HasSpare) begin : g_spare
    logic [SpareCols*SpareWidth-1:0] spare_wdata;
    logic [SpareCols*SpareWidth-1:0] spare_rdata;
    logic                            spare_q;

    assign spare       = word[MainAddrW];
    assign spare_wdata = (SpareCols * SpareWidth)'(wdata_i);

    for (genvar c = 0; c < SpareCols; c++) begin : g_col
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i && spare),
          .we_in  (we_i),
          .addr_in(word[SpareAddrW-1:0]),
          .wd_in  (spare_wdata[c*SpareWidth+:SpareWidth]),
          .rd_out (spare_rdata[c*SpareWidth+:SpareWidth])
      );
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        spare_q <= spare;
      end
    end

    assign rdata_o = spare_q ? spare_rdata[PhysBits-1:0] : main_rdata[PhysBits-1:0];

    // Unused high macro bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_high;
    assign unused_high = ^{main_rdata, spare_rdata};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_no_spare
    assign spare   = 1'b0;
    assign rdata_o = main_rdata[PhysBits-1:0];

    // Rows above the physical array are never accessed
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_high;
    assign unused_high = ^{word[WordW-1:MainAddrW], main_rdata};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_mem;
  assign unused_mem = ^mem_i;
  /* verilator lint_on UNUSEDSIGNAL */

`endif

endmodule
