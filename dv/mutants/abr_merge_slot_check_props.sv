// Proof harness of the merge's column rejects: a spare column slot is rejected only after it failed.
module abr_merge_slot_check_props
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          clear_i,
    input abr_merge_rec_t                rec_i,
    input logic              [SlotW-1:0] slot_reject_i,
    input abr_spare_defect_t             defect_o
);

  // SLOT FAILURES SEEN
  // A restart keeps the rejects, so only a clear forgets the failures behind them
  logic [SlotW-1:0] seen_q;
  logic             started_q = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_q <= '0;
    else if (clear_i) seen_q <= '0;
    else seen_q <= seen_q | slot_reject_i | (rec_i.valid ? rec_i.slot : '0);
  end

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // ENVIRONMENT
  InitialReset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // PROPERTIES
  SlotRejectAfterFailure_A :
  assert property (@(posedge clk_i) !rst_ni || (defect_o.col_bad & ~seen_q) == '0);

  SlotRejected :
  cover property (@(posedge clk_i) rst_ni && defect_o.col_bad != '0);

endmodule

bind abr_analyzer_merge abr_merge_slot_check_props u_slot_check_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .rec_i        (rec_i),
    .slot_reject_i(slot_reject_i),
    .defect_o     (defect_o)
);
