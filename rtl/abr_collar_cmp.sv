// Failing-bit summary of one compared word: lowest and highest failing bit and more than two.
module abr_collar_cmp
  import abr_pkg::*;
#(
    parameter int unsigned Width = TagPhysBits
) (
    input  logic          [Width-1:0] fail_i,
    output abr_fail_sum_t             sum_o
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned Nodes = 2 * Leaves;

  // Heap of merge nodes, leaves at Leaves..Nodes-1, root at 1. A node sees its
  // lower half on the left child, so the tree depth is Levels muxes for lo and hi.
  logic [Nodes-1:0]           any;
  logic [Nodes-1:0]           two;  // at least two failing bits
  logic [Nodes-1:0]           multi;  // at least three
  logic [Nodes-1:0][BitW-1:0] lo;
  logic [Nodes-1:0][BitW-1:0] hi;

  // LEAVES
  for (genvar k = 0; k < Leaves; k++) begin : g_leaf
    if (k < Width) begin : g_bit
      assign any[Leaves+k] = fail_i[k];
    end else begin : g_pad
      assign any[Leaves+k] = 1'b0;
    end
    assign two[Leaves+k]   = 1'b0;
    assign multi[Leaves+k] = 1'b0;
    assign lo[Leaves+k]    = BitW'(k);
    assign hi[Leaves+k]    = BitW'(k);
  end

  // MERGE TREE
  for (genvar n = 1; n < Leaves; n++) begin : g_node
    assign any[n] = any[2*n] | any[2*n+1];
    assign two[n] = two[2*n] | two[2*n+1] | (any[2*n] & any[2*n+1]);
    assign multi[n] = multi[2*n] | multi[2*n+1] | (two[2*n] & any[2*n+1]) | (any[2*n] & two[2*n+1]);
    assign lo[n] = any[2*n] ? lo[2*n] : lo[2*n+1];
    assign hi[n] = any[2*n+1] ? hi[2*n+1] : hi[2*n];
  end

  // Node 0 of the heap is never used, nor is the pair count of the root.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_root;
  assign unused_root = ^{any[0], two[1:0], multi[0], lo[0], hi[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign any[0]      = 1'b0;
  assign two[0]      = 1'b0;
  assign multi[0]    = 1'b0;
  assign lo[0]       = '0;
  assign hi[0]       = '0;

  // SUMMARY
  always_comb begin
    sum_o = '0;
    if (any[1]) begin
      sum_o.fail  = 1'b1;
      sum_o.multi = multi[1];
      sum_o.lo    = lo[1];
      sum_o.hi    = hi[1];
    end
  end

endmodule
