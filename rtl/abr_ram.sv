// Physical array of one memory: testbench model in simulation, fakeram7 tiles in synthesis.
module abr_ram
  import abr_pkg::*;
#(
    parameter abr_shape_e Shape = ShapeTag,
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
      .Rows(int'(shape_phys_rows(Shape))),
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
  // Every shape uses fakeram7_2048x39 side by side. The data buffer and the
  // tracker fit all their physical words, spare rows included, in one macro
  // depth, so their read data needs no multiplexer. The tag bank fills the
  // main macros with its logical words and keeps the spare-row words in
  // fakeram7_64x28 tiles of their own, selected by a fixed address bit.
  localparam int unsigned WordW = RowW + ColW;
  localparam int unsigned MainAddrW = 11;
  localparam int unsigned MainWidth = 39;
  localparam int unsigned MainCols = (PhysBits + MainWidth - 1) / MainWidth;
  localparam int unsigned PhysWords = int'(shape_phys_rows(Shape)) * ColMux;
  localparam bit OneRegion = PhysWords <= (1 << MainAddrW);
  localparam int unsigned LogWordW = $clog2(int'(shape_rows(Shape)) * ColMux);

  logic [             WordW-1:0] word;
  logic                          main_en;
  logic [MainCols*MainWidth-1:0] main_wdata;
  logic [MainCols*MainWidth-1:0] main_rdata;

  assign word       = {row_i, col_i};
  assign main_wdata = (MainCols * MainWidth)'(wdata_i);

  for (genvar c = 0; c < MainCols; c++) begin : g_main
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (main_en),
        .we_in  (we_i),
        .addr_in(word[MainAddrW-1:0]),
        .wd_in  (main_wdata[c*MainWidth+:MainWidth]),
        .rd_out (main_rdata[c*MainWidth+:MainWidth])
    );
  end

  if (OneRegion) begin : g_one_region
    assign main_en = en_i;
    assign rdata_o = main_rdata[PhysBits-1:0];

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_region;
    assign unused_region = ^{word[WordW-1:MainAddrW], main_rdata};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_spare_region
    localparam int unsigned SpareAddrW = 6;
    localparam int unsigned SpareWidth = 28;
    localparam int unsigned SpareCols = (PhysBits + SpareWidth - 1) / SpareWidth;

    logic                            spare;
    logic [SpareCols*SpareWidth-1:0] spare_wdata;
    logic [SpareCols*SpareWidth-1:0] spare_rdata;

    assign spare       = word[LogWordW];
    assign main_en     = en_i && !spare;
    assign spare_wdata = (SpareCols * SpareWidth)'(wdata_i);

    for (genvar c = 0; c < SpareCols; c++) begin : g_spare
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i && spare),
          .we_in  (we_i),
          .addr_in(word[SpareAddrW-1:0]),
          .wd_in  (spare_wdata[c*SpareWidth+:SpareWidth]),
          .rd_out (spare_rdata[c*SpareWidth+:SpareWidth])
      );
    end

    // Read select
    // The macros hold rd_out until their next read, so the select follows
    // reads only. It needs no reset because read data before the first read
    // is undefined anyway.
    logic spare_q;

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        spare_q <= spare;
      end
    end

    assign rdata_o = spare_q ? spare_rdata[PhysBits-1:0] : main_rdata[PhysBits-1:0];

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_region;
    assign unused_region = ^{main_rdata, spare_rdata};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Unused address and data bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MemW-1:0] unused_bits;
  assign unused_bits = mem_i;
  /* verilator lint_on UNUSEDSIGNAL */

`endif

endmodule
