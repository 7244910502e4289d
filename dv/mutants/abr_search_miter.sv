// Miter of the lane search against its mutated copy, which the configuration below takes from the mutant library.
module abr_search_miter
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               start_i,
    input logic                               abort_i,
    input logic            [             1:0] loc_cols_i,
    input logic            [      BlockW-1:0] slot_i,
    input abr_slot_view_t  [MemsPerGroup-1:0] view_i,
    input logic                               group_i,
    input abr_search_cmd_t                    cmd_i
);

  localparam int unsigned Idle = 0;

  // COPIES
  logic gold_busy, mutant_busy;
  abr_row_rep_t [MaxLocRows-1:0] gold_new_row, mutant_new_row;
  abr_col_rep_t [MaxLocCols-1:0] gold_new_col, mutant_new_col;
  logic [ColTableDepth-1:0] gold_sol_cols, mutant_sol_cols;
  abr_search_rsp_t gold_rsp, mutant_rsp;

  abr_analyzer_search u_gold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start_i),
      .abort_i   (abort_i),
      .loc_cols_i(loc_cols_i),
      .slot_i    (slot_i),
      .view_i    (view_i),
      .busy_o    (gold_busy),
      .new_row_o (gold_new_row),
      .new_col_o (gold_new_col),
      .sol_cols_o(gold_sol_cols),
      .group_i   (group_i),
      .cmd_i     (cmd_i),
      .rsp_o     (gold_rsp)
  );

  abr_analyzer_search u_mutant (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start_i),
      .abort_i   (abort_i),
      .loc_cols_i(loc_cols_i),
      .slot_i    (slot_i),
      .view_i    (view_i),
      .busy_o    (mutant_busy),
      .new_row_o (mutant_new_row),
      .new_col_o (mutant_new_col),
      .sol_cols_o(mutant_sol_cols),
      .group_i   (group_i),
      .cmd_i     (cmd_i),
      .rsp_o     (mutant_rsp)
  );

  // ENVIRONMENT
  // Both copies leave reset together. The allocator walks only stored entries.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (cmd_i.walk_entry < EntryIdW'(BitmapDepth));
  end

  // OUTPUTS
  // The walk fields read an entry by the column walk's index while the search runs,
  // which is past the bitmap and undefined in both copies, so they are compared while
  // idle, the only time the allocator reads them.
  abr_search_rsp_t gold_rsp_seen, mutant_rsp_seen;

  always_comb begin
    gold_rsp_seen   = gold_rsp;
    mutant_rsp_seen = mutant_rsp;
    if (u_gold.state_q != Idle) begin
      {gold_rsp_seen.walk_ok, gold_rsp_seen.walk_top, gold_rsp_seen.walk_row}       = '0;
      {mutant_rsp_seen.walk_ok, mutant_rsp_seen.walk_top, mutant_rsp_seen.walk_row} = '0;
    end
    assert (gold_busy == mutant_busy);
    assert (gold_new_row == mutant_new_row);
    assert (gold_new_col == mutant_new_col);
    assert (gold_sol_cols == mutant_sol_cols);
    assert (gold_rsp_seen == mutant_rsp_seen);
  end

  // STATE
  // Every register of the two copies agrees, except the group flag while the search is
  // idle, since a search start writes the flag in both.
  always_comb begin
    assert (u_gold.state_q == u_mutant.state_q);
    assert (u_gold.grp_q == u_mutant.grp_q || u_gold.state_q == Idle);
    assert (u_gold.score_q == u_mutant.score_q);
    assert (u_gold.excl_q == u_mutant.excl_q);
    assert (u_gold.mask_q == u_mutant.mask_q);
    assert (u_gold.best_q == u_mutant.best_q);
    assert (u_gold.extra_q == u_mutant.extra_q);
    assert (u_gold.first_q == u_mutant.first_q);
    assert (u_gold.second_q == u_mutant.second_q);
    assert (u_gold.cand_valid_q == u_mutant.cand_valid_q);
    assert (u_gold.cand_q == u_mutant.cand_q);
    assert (u_gold.cand_rows_q == u_mutant.cand_rows_q);
    assert (u_gold.ev_valid_q == u_mutant.ev_valid_q);
    assert (u_gold.ev_cand_q == u_mutant.ev_cand_q);
    assert (u_gold.ev_base_q == u_mutant.ev_base_q);
    assert (u_gold.ev_use_q == u_mutant.ev_use_q);
    assert (u_gold.ev_a_ok_q == u_mutant.ev_a_ok_q);
    assert (u_gold.ev_b_ok_q == u_mutant.ev_b_ok_q);
    assert (u_gold.ev_shape_q == u_mutant.ev_shape_q);
    assert (u_gold.ev_x_q == u_mutant.ev_x_q);
    assert (u_gold.sol_found_q == u_mutant.sol_found_q);
    assert (u_gold.sol_rows_q == u_mutant.sol_rows_q);
    assert (u_gold.sol_use_q == u_mutant.sol_use_q);
    assert (u_gold.sol_cols_q == u_mutant.sol_cols_q);
    assert (u_gold.sol_avail_q == u_mutant.sol_avail_q);
    assert (u_gold.new_row_q == u_mutant.new_row_q);
    assert (u_gold.new_col_q == u_mutant.new_col_q);
    assert (u_gold.grp_ext_q == u_mutant.grp_ext_q);
    assert (u_gold.grp_cols_q == u_mutant.grp_cols_q);
    assert (u_gold.walk_q == u_mutant.walk_q);
    assert (u_gold.needed_q == u_mutant.needed_q);
    assert (u_gold.check_fail_q == u_mutant.check_fail_q);
  end

  // ENUMERATION
  // The candidate counters stay on stored entries, which the comparison above needs
  // because an entry past the bitmap reads as undefined.
  always_comb begin
    assert (u_gold.first_q < EntryIdW'(BitmapDepth));
    assert (u_gold.second_q < EntryIdW'(BitmapDepth));
    assert (u_gold.extra_q != 2'd2 || u_gold.first_q < u_gold.second_q);
  end

endmodule

// verilog_format: off
config abr_search_miter_cfg;
  design work.abr_search_miter;
  instance abr_search_miter.u_mutant use mutant.abr_analyzer_search;
endconfig
// verilog_format: on
