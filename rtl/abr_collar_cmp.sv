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
  // lower half on the left child, so the tree depth is Levels muxes for lo and
  // hi. The nodes are walked in a loop, so a simulator can keep the loop.
  logic [Leaves-1:0] leaf;
  logic              any  [Nodes];
  logic              two  [Nodes];  // at least two failing bits
  logic              multi[Nodes];  // at least three
  logic [  BitW-1:0] lo   [Nodes];
  logic [  BitW-1:0] hi   [Nodes];

  assign leaf = Leaves'(fail_i);

  always_comb begin
    any[0]   = 1'b0;
    two[0]   = 1'b0;
    multi[0] = 1'b0;
    lo[0]    = '0;
    hi[0]    = '0;

    // Leaves
    for (int k = 0; k < Leaves; k++) begin
      any[Leaves+k]   = leaf[k];
      two[Leaves+k]   = 1'b0;
      multi[Leaves+k] = 1'b0;
      lo[Leaves+k]    = BitW'(k);
      hi[Leaves+k]    = BitW'(k);
    end

    // Merge tree
    for (int n = Leaves - 1; n >= 1; n--) begin
      any[n] = any[2*n] || any[2*n+1];
      two[n] = two[2*n] || two[2*n+1] || (any[2*n] && any[2*n+1]);
      multi[n] = multi[2*n] || multi[2*n+1] || (two[2*n] && any[2*n+1]) || (any[2*n] && two[2*n+1]);
      lo[n] = any[2*n] ? lo[2*n] : lo[2*n+1];
      hi[n] = any[2*n+1] ? hi[2*n+1] : hi[2*n];
    end
  end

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
