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
  // The word index {row, col} is split into regions, each a rectangle of words
  // and bits tiled with one macro type. The split below has the least macro
  // area of any tiling with the available fakeram7 macros (um2 per memory):
  //   tag   2064 x 83:  16 of 256x32, 36 of 64x21           7840
  //   dbuf   520 x 146:  8 of 256x32, 15 of 64x21           3735
  //   trk    264 x 98:   256x34, 2 of 256x32, 2 of 64x21,
  //                      2 of 64x28                         1376
  // The spare rows sit in the last words, in small macros of their own.
  typedef enum int unsigned {
    Macro64x21,
    Macro64x28,
    Macro256x32,
    Macro256x34
  } abr_macro_e;

  typedef struct packed {
    int unsigned word;    // first word
    int unsigned words;
    int unsigned bit_lo;  // first bit
    int unsigned bits;
    abr_macro_e  macro;
  } abr_region_t;

  localparam int unsigned MaxRegions = 4;
  localparam int unsigned WordW = RowW + ColW;
  localparam int unsigned MinDepthW = 6;  // address bits of the shallowest macro

  function automatic abr_region_t region(input int unsigned index);
    abr_region_t none;
    none = '{0, 0, 0, 0, Macro64x21};
    case (Shape)
      ShapeTag: begin
        case (index)
          0: return '{0, 2048, 0, 64, Macro256x32};
          1: return '{0, 2048, 64, 19, Macro64x21};
          2: return '{2048, 16, 0, 83, Macro64x21};
          default: return none;
        endcase
      end
      ShapeDbuf: begin
        case (index)
          0: return '{0, 512, 0, 128, Macro256x32};
          1: return '{0, 512, 128, 18, Macro64x21};
          2: return '{512, 8, 0, 146, Macro64x21};
          default: return none;
        endcase
      end
      default: begin
        case (index)
          0: return '{0, 256, 0, 34, Macro256x34};
          1: return '{0, 256, 34, 64, Macro256x32};
          2: return '{256, 8, 0, 42, Macro64x21};
          default: return '{256, 8, 42, 56, Macro64x28};
        endcase
      end
    endcase
  endfunction

  function automatic int unsigned macro_depth(input abr_macro_e macro);
    return (macro == Macro64x21 || macro == Macro64x28) ? 64 : 256;
  endfunction

  function automatic int unsigned macro_width(input abr_macro_e macro);
    case (macro)
      Macro64x21:  return 21;
      Macro64x28:  return 28;
      Macro256x32: return 32;
      default:     return 34;
    endcase
  endfunction

  // Read select
  // The tile read last is kept so that its output can be picked in the next
  // cycles. The macros are taken to hold rd_out while they are not read.
  logic [            WordW-1:0] word;
  logic [RowW-1:MinDepthW-ColW] read_row_q;

  assign word = {row_i, col_i};

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      read_row_q <= row_i[RowW-1:MinDepthW-ColW];
    end
  end

  // TILES
  logic [MaxRegions-1:0][PhysBits-1:0] region_rdata;

  for (genvar r = 0; r < MaxRegions; r++) begin : g_region
    localparam abr_region_t Region = region(r);
    if (Region.words == 0) begin : g_empty
      assign region_rdata[r] = '0;
    end else begin : g_tiles
      localparam int unsigned Depth = macro_depth(Region.macro);
      localparam int unsigned Width = macro_width(Region.macro);
      localparam int unsigned AddrW = $clog2(Depth);
      localparam int unsigned DepthTiles = (Region.words + Depth - 1) / Depth;
      localparam int unsigned WidthTiles = (Region.bits + Width - 1) / Width;

      logic [DepthTiles-1:0][WidthTiles-1:0][PhysBits-1:0] tile_rdata;

      for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
        localparam int unsigned Base = Region.word / Depth + d;

        logic hit;
        logic read_hit;

        assign hit      = word[WordW-1:AddrW] == (WordW - AddrW)'(Base);
        assign read_hit = read_row_q[RowW-1:AddrW-ColW] == (WordW - AddrW)'(Base);

        for (genvar b = 0; b < WidthTiles; b++) begin : g_width
          localparam int unsigned Lsb = Region.bit_lo + b * Width;
          localparam int unsigned Used = (Lsb + Width > Region.bit_lo + Region.bits) ?
              Region.bit_lo + Region.bits - Lsb : Width;

          logic [Width-1:0] wd;
          logic [Width-1:0] rd;

          assign wd = Width'(wdata_i[Lsb+:Used]);

          case (Region.macro)
            Macro64x21: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk_i),
                  .ce_in  (en_i && hit),
                  .we_in  (we_i),
                  .addr_in(word[AddrW-1:0]),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            Macro64x28: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk_i),
                  .ce_in  (en_i && hit),
                  .we_in  (we_i),
                  .addr_in(word[AddrW-1:0]),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            Macro256x32: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk_i),
                  .ce_in  (en_i && hit),
                  .we_in  (we_i),
                  .addr_in(word[AddrW-1:0]),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
            default:
            begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk_i),
                  .ce_in  (en_i && hit),
                  .we_in  (we_i),
                  .addr_in(word[AddrW-1:0]),
                  .wd_in  (wd),
                  .rd_out (rd)
              );
            end
          endcase

          // Unused high bits of a partly filled tile
          /* verilator lint_off UNUSEDSIGNAL */
          logic unused_rd;
          assign unused_rd = ^rd;
          /* verilator lint_on UNUSEDSIGNAL */

          always_comb begin
            tile_rdata[d][b] = '0;
            if (read_hit) begin
              tile_rdata[d][b][Lsb+:Used] = rd[Used-1:0];
            end
          end
        end
      end

      always_comb begin
        region_rdata[r] = '0;
        for (int d = 0; d < DepthTiles; d++) begin
          for (int b = 0; b < WidthTiles; b++) begin
            region_rdata[r] = region_rdata[r] | tile_rdata[d][b];
          end
        end
      end
    end
  end

  always_comb begin
    rdata_o = '0;
    for (int r = 0; r < MaxRegions; r++) begin
      rdata_o = rdata_o | region_rdata[r];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_mem;
  assign unused_mem = ^{mem_i, PhysRows};
  /* verilator lint_on UNUSEDSIGNAL */

`endif

endmodule
