// Global spare rows and common spare columns of one tag group.
`include "abr_assert.svh"

module abr_group_repair
  import abr_pkg::*;
(
    input  logic                       clk_i,
    // The core reset only disables the assertions, which Verilator counts as a
    // synchronous use of an asynchronous reset, and synthesis leaves unused.
    /* verilator lint_off SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on SYNCASYNCNET */
    // The register steers the tag collars' macro rows and columns, so it resets
    // on the macro reset, which changes nothing between clock edges.
    input  logic                       rst_macro_ni,
    input  logic         [ GroupW-1:0] group_i,
    input  abr_bus_req_t               bus_i,
    output abr_bus_rsp_t               rsp_o,
    output abr_row_rep_t [GlbRows-1:0] glb_row_o,
    output abr_com_rep_t [ComCols-1:0] com_col_o,
    input  logic                       chain_en_i,
    input  logic                       chain_si_i,
    output logic                       chain_so_o
);

  localparam int unsigned RowAW = $clog2(TagRows);
  localparam int unsigned BitAW = $clog2(TagBits);

  // Register as one shift vector. Fields from the top: global row 0, global row
  // 1, common column 0, common column 1, each as its enable, its fused flag,
  // its block (columns only) and its address from the MSB down. The chain
  // shifts towards the top, so chain_so_o first carries the enable of global
  // row 0.
  localparam int unsigned RowFieldW = 2 + RowAW;
  localparam int unsigned ColFieldW = 2 + BlockW + BitAW;
  localparam int unsigned RepW = GlbRows * RowFieldW + ComCols * ColFieldW;

  function automatic int unsigned row_lsb(input int unsigned spare);
    return ComCols * ColFieldW + (GlbRows - 1 - spare) * RowFieldW;
  endfunction

  function automatic int unsigned col_lsb(input int unsigned spare);
    return (ComCols - 1 - spare) * ColFieldW;
  endfunction

  logic [   RepW-1:0]             rep_q;
  logic [   RepW-1:0]             rep_d;

  // FIELDS
  logic [GlbRows-1:0]             row_en;
  logic [GlbRows-1:0]             row_fused;
  logic [GlbRows-1:0][ RowAW-1:0] row_addr;
  logic [ComCols-1:0]             col_en;
  logic [ComCols-1:0]             col_fused;
  logic [ComCols-1:0][BlockW-1:0] col_block;
  logic [ComCols-1:0][ BitAW-1:0] col_addr;

  for (genvar j = 0; j < GlbRows; j++) begin : g_row
    assign row_en[j]        = rep_q[row_lsb(j)+RowAW+1];
    assign row_fused[j]     = rep_q[row_lsb(j)+RowAW];
    assign row_addr[j]      = rep_q[row_lsb(j)+:RowAW];
    assign glb_row_o[j].en  = row_en[j];
    assign glb_row_o[j].row = LogRowW'(row_addr[j]);
  end

  for (genvar c = 0; c < ComCols; c++) begin : g_col
    assign col_en[c]            = rep_q[col_lsb(c)+BlockW+BitAW+1];
    assign col_fused[c]         = rep_q[col_lsb(c)+BlockW+BitAW];
    assign col_block[c]         = rep_q[col_lsb(c)+BitAW+:BlockW];
    assign col_addr[c]          = rep_q[col_lsb(c)+:BitAW];
    assign com_col_o[c].en      = col_en[c];
    assign com_col_o[c].block   = col_block[c];
    assign com_col_o[c].bit_pos = BitW'(col_addr[c]);
  end

  // BUS DECODE
  logic               bus_row;
  logic               bus_col;
  logic               bus_hit;
  logic               bus_range_ok;
  logic               bus_spare_en;
  logic               bus_spare_fused;
  logic [ BlockW-1:0] bus_spare_block;
  logic [LogRowW-1:0] bus_spare_addr;
  logic               bus_write;
  logic               bus_mark;

  assign bus_row      = bus_i.rec.kind == RepGlbRow;
  assign bus_col      = bus_i.rec.kind == RepComCol;
  assign bus_hit      = bus_i.valid && (bus_row || bus_col) && bus_i.rec.target == MemW'(group_i);
  assign bus_range_ok = {1'b0, bus_i.rec.addr} < (LogRowW + 1)'(bus_row ? TagRows : TagBits);

  always_comb begin
    bus_spare_en    = 1'b0;
    bus_spare_fused = 1'b0;
    bus_spare_block = '0;
    bus_spare_addr  = '0;
    for (int j = 0; j < GlbRows; j++) begin
      if (bus_row && bus_i.rec.spare == 1'(j)) begin
        bus_spare_en    = row_en[j];
        bus_spare_fused = row_fused[j];
        bus_spare_addr  = LogRowW'(row_addr[j]);
      end
    end
    for (int c = 0; c < ComCols; c++) begin
      if (bus_col && bus_i.rec.spare == 1'(c)) begin
        bus_spare_en    = col_en[c];
        bus_spare_fused = col_fused[c];
        bus_spare_block = col_block[c];
        bus_spare_addr  = LogRowW'(col_addr[c]);
      end
    end
  end

  // A mark is refused for a free spare and for one already fused
  always_comb begin
    rsp_o     = '0;
    rsp_o.hit = bus_hit;
    unique case (bus_i.op)
      BusWrite: rsp_o.refuse = bus_hit && (bus_spare_en || !bus_range_ok);
      BusMark:  rsp_o.refuse = bus_hit && (!bus_spare_en || bus_spare_fused);
      default:  rsp_o.refuse = 1'b0;
    endcase
    if (bus_hit) begin
      rsp_o.en    = bus_spare_en;
      rsp_o.fused = bus_spare_fused;
      rsp_o.block = bus_spare_block;
      rsp_o.addr  = bus_spare_addr;
    end
  end

  assign bus_write = bus_hit && bus_i.op == BusWrite && !rsp_o.refuse;
  assign bus_mark  = bus_hit && bus_i.op == BusMark && !rsp_o.refuse;

  // REGISTER
  always_comb begin
    rep_d = rep_q;
    if (chain_en_i) begin
      rep_d = {rep_q[RepW-2:0], chain_si_i};
    end else if (bus_write || bus_mark) begin
      for (int j = 0; j < GlbRows; j++) begin
        if (bus_row && bus_i.rec.spare == 1'(j)) begin
          if (bus_write) begin
            rep_d[row_lsb(j)+:RowFieldW] = {1'b1, bus_i.fused, bus_i.rec.addr[RowAW-1:0]};
          end else begin
            rep_d[row_lsb(j)+RowAW] = 1'b1;
          end
        end
      end
      for (int c = 0; c < ComCols; c++) begin
        if (bus_col && bus_i.rec.spare == 1'(c)) begin
          if (bus_write) begin
            rep_d[col_lsb(c)+:ColFieldW] = {1'b1, bus_i.fused, bus_i.rec.block,
                                            bus_i.rec.addr[BitAW-1:0]};
          end else begin
            rep_d[col_lsb(c)+BlockW+BitAW] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_macro_ni) begin
    if (!rst_macro_ni) begin
      rep_q <= '0;
    end else begin
      rep_q <= rep_d;
    end
  end

  assign chain_so_o = rep_q[RepW-1];

  // ASSERTIONS
  `ABR_ASSERT(GroupIsTag_A, group_i < GroupW'(NumTagGroups))
  `ABR_ASSERT(NoChainDuringBus_A, !(chain_en_i && bus_hit))

  for (genvar j = 0; j < GlbRows; j++) begin : g_row_check
    `ABR_ASSERT(RowSpareKept_A, row_en[j] && !chain_en_i |=> row_en[j] && $stable(row_addr[j]))
    `ABR_ASSERT(RowFusedKept_A, row_en[j] && row_fused[j] && !chain_en_i |=> row_fused[j])
  end

  for (genvar c = 0; c < ComCols; c++) begin : g_col_check
    `ABR_ASSERT(
        ColSpareKept_A,
        col_en[c] && !chain_en_i |=> col_en[c] && $stable(col_block[c]) && $stable(col_addr[c]))
    `ABR_ASSERT(ColFusedKept_A, col_en[c] && col_fused[c] && !chain_en_i |=> col_fused[c])
  end

  // Bus answer and register updates
  `ABR_ASSERT(RepairFromBusOrChain_A, !bus_write && !bus_mark && !chain_en_i |=> $stable(rep_q))
  `ABR_ASSERT(EnabledSpareWriteRefused_A,
              bus_hit && bus_i.op == BusWrite && bus_spare_en |-> rsp_o.refuse)
  `ABR_ASSERT(FreeSpareMarkRefused_A,
              bus_hit && bus_i.op == BusMark && !bus_spare_en |-> rsp_o.refuse)

  for (genvar j = 0; j < GlbRows; j++) begin : g_row_write_check
    `ABR_ASSERT(RowWriteEnables_A,
                bus_write && bus_row && bus_i.rec.spare == 1'(j) |=>
                row_en[j] && row_fused[j] == $past(
                    bus_i.fused
                ) && row_addr[j] == $past(
                    bus_i.rec.addr[RowAW-1:0]
                ))
  end

  for (genvar c = 0; c < ComCols; c++) begin : g_col_write_check
    `ABR_ASSERT(ColWriteEnables_A,
                bus_write && bus_col && bus_i.rec.spare == 1'(c) |=>
                col_en[c] && col_fused[c] == $past(
                    bus_i.fused
                ) && col_block[c] == $past(
                    bus_i.rec.block
                ) && col_addr[c] == $past(
                    bus_i.rec.addr[BitAW-1:0]
                ))
  end

endmodule
