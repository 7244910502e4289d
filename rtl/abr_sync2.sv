// Two-flop synchronizer for a level that is stable over several destination cycles.
`include "abr_assert.svh"

module abr_sync2 #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic d_i,
    output logic q_o
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

  // ASSERTIONS
  // The input is asynchronous, so an edge that meets a change may take either
  // value. An input held over two edges reaches the output by the second.
  `ABR_ASSERT(ResetValueHeld_A, !$past(rst_ni) |-> q_o == ResetValue)
  `ABR_ASSERT(HeldInputPasses_A, $past(rst_ni) && $past(rst_ni, 2) && $past(d_i) == $past(d_i, 2)
                                 |-> q_o == $past(d_i))

endmodule
