// Group-to-lane multiplexer that turns collar summaries into addressed failure records.
`include "abr_assert.svh"

module abr_fail_collect
  import abr_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [      GroupW-1:0] group_i,
    input  abr_cmd_t                         cmd_i,
    input  abr_fail_sum_t [     NumMems-1:0] sum_i,
    output abr_fail_rec_t [MemsPerGroup-1:0] rec_o
);

  localparam int unsigned AlignDepth = RecLat - 1;  // engine command to collar summary

  // COMMAND ALIGNMENT
  abr_cmd_t [AlignDepth-1:0] cmd_d;
  abr_cmd_t [AlignDepth-1:0] cmd_q;

  always_comb begin
    cmd_d[0] = cmd_i;
    for (int unsigned i = 1; i < AlignDepth; i++) cmd_d[i] = cmd_q[i-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmd_q <= '0;
    else cmd_q <= cmd_d;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // polarity and background end at the collars
  abr_cmd_t cmd_aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cmd_aligned = cmd_q[AlignDepth-1];

  logic report;
  assign report = cmd_aligned.valid && (cmd_aligned.op == OpReport);

  // GROUP SELECT
  abr_fail_sum_t [MemsPerGroup-1:0] sum_group;

  always_comb begin
    sum_group = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_i == GroupW'(g)) begin
        for (int unsigned s = 0; s < MemsPerGroup; s++) sum_group[s] = sum_i[g*MemsPerGroup+s];
      end
    end
  end

  // RECORDS
  abr_fail_rec_t [MemsPerGroup-1:0] rec_d;
  abr_fail_rec_t [MemsPerGroup-1:0] rec_q;

  always_comb begin
    for (int unsigned s = 0; s < MemsPerGroup; s++) begin
      rec_d[s].valid  = sum_group[s].fail || report;
      rec_d[s].report = report;
      rec_d[s].test   = cmd_aligned.test;
      rec_d[s].mem    = MemW'(group_i) * MemW'(MemsPerGroup) + MemW'(s);
      rec_d[s].row    = cmd_aligned.row;
      rec_d[s].col    = cmd_aligned.col;
      rec_d[s].sum    = sum_group[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rec_q <= '0;
    else rec_q <= rec_d;
  end

  assign rec_o = rec_q;

  // ASSERTIONS
  // The checker flops are kept for formal runs too, where the properties are written as
  // single clocked expressions because the proof front end takes no implication.
`ifndef ABR_SYNTH
  `define ABR_COLLECT_CHECKS
`endif
`ifdef FORMAL
  `define ABR_COLLECT_CHECKS
`endif

`ifdef ABR_COLLECT_CHECKS
  for (genvar s = 0; s < MemsPerGroup; s++) begin : g_check
    abr_fail_sum_t sum_slot;
    abr_fail_sum_t sum_seen_q;
    logic          owed_q;
    assign sum_slot = sum_i[int'(group_i)*MemsPerGroup+s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q     <= 1'b0;
        sum_seen_q <= '0;
      end else begin
        owed_q     <= sum_slot.fail || report;
        sum_seen_q <= sum_slot;
      end
    end

`ifdef FORMAL
    NoRecordLost_A :
    assert property (@(posedge clk_i) !owed_q || (rec_o[s].valid && rec_o[s].sum == sum_seen_q));
    NoRecordInvented_A :
    assert property (@(posedge clk_i) !rec_o[s].valid || owed_q);
`else
    // Exactly one record, one cycle later, for every failing summary of the group.
    `ABR_ASSERT(NoRecordLost_A, owed_q |-> rec_o[s].valid && rec_o[s].sum == sum_seen_q)
    `ABR_ASSERT(NoRecordInvented_A, rec_o[s].valid |-> owed_q)
    `ABR_ASSERT(MemoryOfSlot_A, rec_o[s].valid |-> rec_o[s].mem[BlockW-1:0] == BlockW'(s))
    `ABR_ASSERT(FailOnReadOnly_A,
                sum_slot.fail |-> cmd_aligned.valid &&
                (cmd_aligned.op == OpRead || cmd_aligned.op == OpReport))
`endif
  end

`ifdef FORMAL
  // Proofs start in reset, since no flop relies on its initial value.
  logic formal_first_q = 1'b1;
  always_ff @(posedge clk_i) formal_first_q <= 1'b0;
  InitialReset :
  assume property (@(posedge clk_i) !formal_first_q || !rst_ni);
  LegalGroup :
  assume property (@(posedge clk_i) group_i < GroupW'(NumGroups));
`else
  `ABR_ASSERT(GroupInRange_A, group_i < GroupW'(NumGroups))
`endif
  `undef ABR_COLLECT_CHECKS
`endif

endmodule
