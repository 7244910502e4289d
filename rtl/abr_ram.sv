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
  // The logical words sit in the main macros and the spare-row words in
  // fakeram7_64x28 tiles of their own, so a word's region is a fixed address
  // bit. The tag bank fills three fakeram7_2048x39 side by side. The data
  // buffer and tracker use fakeram7_256x256, one bank per 256 words, which
  // wastes width but keeps the read multiplexer at two or three inputs on a
  // registered select.
  localparam int unsigned WordW = RowW + ColW;
  localparam bit TagMain = Shape == ShapeTag;
  localparam int unsigned MainAddrW = TagMain ? 11 : 8;
  localparam int unsigned MainWidth = TagMain ? 39 : 256;
  localparam int unsigned LogWordW = $clog2(int'(shape_rows(Shape)) * ColMux);
  localparam int unsigned Banks = 1 << (LogWordW - MainAddrW);
  localparam int unsigned MainCols = (PhysBits + MainWidth - 1) / MainWidth;
  localparam int unsigned SpareAddrW = 6;
  localparam int unsigned SpareWidth = 28;
  localparam int unsigned SpareCols = (PhysBits + SpareWidth - 1) / SpareWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  logic [WordW-1:0] word;
  logic             spare;
  logic [BankW-1:0] bank;

  assign word  = {row_i, col_i};
  assign spare = word[LogWordW];

  if (Banks > 1) begin : g_banked
    assign bank = word[MainAddrW+:BankW];
  end else begin : g_one_bank
    assign bank = '0;
  end

  // Main region
  logic [             Banks-1:0][MainCols*MainWidth-1:0] main_rdata;
  logic [MainCols*MainWidth-1:0]                         main_wdata;

  assign main_wdata = (MainCols * MainWidth)'(wdata_i);

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar c = 0; c < MainCols; c++) begin : g_main
      if (TagMain) begin : g_tag
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && !spare),
            .we_in  (we_i),
            .addr_in(word[MainAddrW-1:0]),
            .wd_in  (main_wdata[c*MainWidth+:MainWidth]),
            .rd_out (main_rdata[b][c*MainWidth+:MainWidth])
        );
      end else begin : g_wide
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && !spare && (bank == BankW'(b))),
            .we_in  (we_i),
            .addr_in(word[MainAddrW-1:0]),
            .wd_in  (main_wdata[c*MainWidth+:MainWidth]),
            .rd_out (main_rdata[b][c*MainWidth+:MainWidth])
        );
      end
    end
  end

  // Spare region
  logic [SpareCols*SpareWidth-1:0] spare_wdata;
  logic [SpareCols*SpareWidth-1:0] spare_rdata;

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
  // The macros hold rd_out until their next read, so the select follows reads
  // only. It needs no reset because read data before the first read is
  // undefined anyway.
  logic             spare_q;
  logic [BankW-1:0] bank_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      spare_q <= spare;
      bank_q  <= bank;
    end
  end

  assign rdata_o = spare_q ? spare_rdata[PhysBits-1:0] : main_rdata[bank_q][PhysBits-1:0];

  // Unused address and data bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{word, main_rdata, spare_rdata, mem_i};
  /* verilator lint_on UNUSEDSIGNAL */

`endif

endmodule
