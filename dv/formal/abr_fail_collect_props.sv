// Proof harness of failure collection: every record leaves once, unchanged.
module abr_fail_collect_props
  import abr_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic          [ GroupW-1:0] group_i,
    input abr_cmd_t                    cmd_i,
    input abr_fail_sum_t [NumMems-1:0] sum_i
);

  // The command whose summaries arrive now was issued SumStage cycles ago,
  // and the one whose records leave now RecLat cycles ago.
  localparam int unsigned SumStage = RecLat - 1;

  abr_fail_rec_t [MemsPerGroup-1:0] rec;

  abr_fail_collect u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .group_i(group_i),
      .cmd_i  (cmd_i),
      .sum_i  (sum_i),
      .rec_o  (rec)
  );

  // COMMAND DELAY LINE
  abr_cmd_t      [        RecLat:1] cmd_q;
  logic          [      GroupW-1:0] group_q;
  abr_fail_sum_t [MemsPerGroup-1:0] sum_q;
  abr_fail_sum_t [MemsPerGroup-1:0] sum_now;
  logic                             started_q = 1'b0;

  always_comb begin
    for (int s = 0; s < MemsPerGroup; s++) begin
      sum_now[s] = sum_i[int'(group_i)*MemsPerGroup+s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q   <= '0;
      group_q <= '0;
      sum_q   <= '0;
    end else begin
      cmd_q[1] <= cmd_i;
      for (int k = 2; k <= RecLat; k++) cmd_q[k] <= cmd_q[k-1];
      group_q <= group_i;
      sum_q   <= sum_now;
    end
  end

  // The proof starts in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // ENVIRONMENT
  // A collar raises its fail bit only in the summary of a read or report
  // command of its group, SumStage cycles after the engine issued it. The
  // group may change in any cycle.
  logic sum_legal;
  logic summary_cmd;

  assign summary_cmd = cmd_q[SumStage].valid &&
      (cmd_q[SumStage].op == OpRead || cmd_q[SumStage].op == OpReport);

  always_comb begin
    sum_legal = 1'b1;
    for (int s = 0; s < MemsPerGroup; s++) if (sum_now[s].fail && !summary_cmd) sum_legal = 1'b0;
  end

  InitialReset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  LegalSummaries :
  assume property (@(posedge clk_i) sum_legal);
  LegalGroup :
  assume property (@(posedge clk_i) group_i < GroupW'(NumGroups));

  // EXPECTED RECORDS
  abr_cmd_t                    cmd_out;
  logic     [MemsPerGroup-1:0] want_valid;
  logic     [MemsPerGroup-1:0] valid_ok;
  logic     [MemsPerGroup-1:0] fields_ok;

  assign cmd_out = cmd_q[RecLat];

  always_comb begin
    for (int s = 0; s < MemsPerGroup; s++) begin
      want_valid[s] = cmd_out.valid &&
          (cmd_out.op == OpReport || (cmd_out.op == OpRead && sum_q[s].fail));
      valid_ok[s] = rec[s].valid == want_valid[s];
      fields_ok[s] = !want_valid[s] ||
          (rec[s].report == (cmd_out.op == OpReport) && rec[s].test == cmd_out.test &&
           rec[s].mem == MemW'(int'(group_q) * MemsPerGroup + s) && rec[s].row == cmd_out.row &&
           rec[s].col == cmd_out.col && rec[s].sum == sum_q[s]);
    end
  end

  // PROPERTIES
  // A record leaves exactly when one is owed, so none is lost or duplicated
  for (genvar s = 0; s < MemsPerGroup; s++) begin : g_slot
    RecordOnce :
    assert property (@(posedge clk_i) !rst_ni || valid_ok[s]);
    RecordFields :
    assert property (@(posedge clk_i) !rst_ni || fields_ok[s]);
  end

  // COVER
  // Reachable outcomes, so that the assumptions leave the proof something to check
  logic all_fail;
  logic all_report;
  logic all_fail_q;

  always_comb begin
    all_fail   = 1'b1;
    all_report = 1'b1;
    for (int s = 0; s < MemsPerGroup; s++) begin
      all_fail &= rec[s].valid && !rec[s].report;
      all_report &= rec[s].valid && rec[s].report;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) all_fail_q <= 1'b0;
    else all_fail_q <= all_fail;
  end

  FourFailures :
  cover property (@(posedge clk_i) rst_ni && all_fail);
  FourReports :
  cover property (@(posedge clk_i) rst_ni && all_report);
  BackToBack :
  cover property (@(posedge clk_i) rst_ni && all_fail && all_fail_q);

endmodule
