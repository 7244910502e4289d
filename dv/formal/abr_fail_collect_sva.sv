// Failure-collection properties of the proof, bound into every simulation.
`include "abr_assert.svh"

module abr_fail_collect_sva
  import abr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic          [      GroupW-1:0] group_i,
    input abr_cmd_t                         cmd_i,
    input abr_fail_sum_t [     NumMems-1:0] sum_i,
    input abr_fail_rec_t [MemsPerGroup-1:0] rec_o
);

`ifndef SYNTHESIS
  localparam int unsigned SumStage = RecLat - 1;

  // COMMAND DELAY LINE
  abr_cmd_t      [        RecLat:1] cmd_q;
  logic                             group_ok_q;
  logic          [      GroupW-1:0] group_q;
  abr_fail_sum_t [MemsPerGroup-1:0] sum_now;
  abr_fail_sum_t [MemsPerGroup-1:0] sum_q;
  logic                             group_ok;

  // A lane that serves no group may point past the last group
  assign group_ok = group_i < GroupW'(NumGroups);

  always_comb begin
    for (int s = 0; s < MemsPerGroup; s++) begin
      sum_now[s] = group_ok ? sum_i[int'(group_i)*MemsPerGroup+s] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q      <= '0;
      group_ok_q <= 1'b0;
      group_q    <= '0;
      sum_q      <= '0;
    end else begin
      cmd_q[1] <= cmd_i;
      for (int k = 2; k <= RecLat; k++) cmd_q[k] <= cmd_q[k-1];
      group_ok_q <= group_ok;
      group_q    <= group_i;
      sum_q      <= sum_now;
    end
  end

  // COLLAR SIDE
  // Fail bits come only with the summary of a read or report of the group
  logic summary_cmd;
  assign summary_cmd = cmd_q[SumStage].valid &&
      (cmd_q[SumStage].op == OpRead || cmd_q[SumStage].op == OpReport);

  for (genvar s = 0; s < MemsPerGroup; s++) begin : g_slot
    logic owed;
    assign owed = cmd_q[RecLat].valid &&
        (cmd_q[RecLat].op == OpReport || (cmd_q[RecLat].op == OpRead && sum_q[s].fail));

    `ABR_ASSERT(SummaryWithCommand_A, sum_now[s].fail |-> summary_cmd)

    // RECORDS
    // One record per owed record and none otherwise, so nothing is lost or duplicated
    `ABR_ASSERT(RecordOnce_A, group_ok_q |-> rec_o[s].valid == owed)
    `ABR_ASSERT(RecordFields_A,
                group_ok_q && owed |->
                rec_o[s].report == (cmd_q[RecLat].op == OpReport) &&
                rec_o[s].test == cmd_q[RecLat].test &&
                rec_o[s].mem == MemW'(int'(group_q) * MemsPerGroup + s) &&
                rec_o[s].row == cmd_q[RecLat].row && rec_o[s].col == cmd_q[RecLat].col &&
                rec_o[s].sum == sum_q[s])
  end
`endif

endmodule

bind abr_fail_collect abr_fail_collect_sva u_collect_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .group_i(group_i),
    .cmd_i  (cmd_i),
    .sum_i  (sum_i),
    .rec_o  (rec_o)
);
