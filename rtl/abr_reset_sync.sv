// Reset synchronizer: asynchronous assertion, release on the second clock edge.
`include "abr_assert.svh"

module abr_reset_sync (
    input  logic clk_i,
    // The assertions sample the reset, which Verilator counts as a synchronous
    // use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no,
    output logic rst_macro_no  // asserted at a clock edge, released with rst_no
);

  localparam int unsigned Stages = 2;

  // The last stage is the reset of the core, which is the purpose of this cell
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // MACRO RESET
  // The logic that drives macro pins must not change between clock edges, so
  // its reset is a register. It samples the stage before the last, which
  // makes its release meet the core's. It has no reset of its own, since it
  // is the reset; the first edge with rst_ni low defines it. Its input falls
  // asynchronously, so this stage can go metastable on an assertion, and it
  // then has most of a cycle to settle before the macros sample. Its users
  // gate a macro enable with it, and assertions sample it, which Verilator
  // counts as synchronous uses of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  logic macro_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i) begin
    macro_q <= sync_q[Stages-2];
  end

  assign rst_macro_no = macro_q;

  // ASSERTIONS
  // The checked signal is the reset itself, so the checks are never disabled.
  // A release can meet a clock edge, so only the edge before the output rises
  // is sure to have seen the input high.
  `ABR_ASSERT_CLK(AssertAtOnce_A, clk_i, 1'b1, !rst_ni |-> !rst_no)
  `ABR_ASSERT_CLK(ReleaseAfterInput_A, clk_i, 1'b1, $rose(rst_no) |-> $past(rst_ni))

  // The macro reset is asserted by the first edge that sees rst_ni low and
  // released at the edge that releases the core.
  `ABR_ASSERT_CLK(MacroFollowsInput_A, clk_i, 1'b1, !rst_ni ##1 1'b1 |-> !rst_macro_no)
  `ABR_ASSERT_CLK(MacroReleaseWithCore_A, clk_i, 1'b1, rst_no ##1 1'b1 |-> rst_macro_no)

endmodule
