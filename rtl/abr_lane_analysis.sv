// Analysis of one lane: four bitmap slots, the lane search and the group allocator.
`include "abr_assert.svh"

module abr_lane_analysis
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
#(
    parameter int unsigned CapCycles = AnalysisCap
) (
    input logic clk_i,
    input logic rst_ni,
    input abr_shape_e shape_i,
    input logic group_i,  // tag group with group spares
    input logic whole_i,  // all four blocks are in the analysis
    input logic strict_i,  // run-time repair, steady through it
    // Bitmap slots
    input logic [MemsPerGroup-1:0] clear_i,
    input logic [MemsPerGroup-1:0] restart_i,
    input abr_fail_rec_t [MemsPerGroup-1:0] rec_i,
    input logic [MemsPerGroup-1:0] analyze_i,
    input logic [MemsPerGroup-1:0] commit_i,
    output logic [MemsPerGroup-1:0] busy_o,
    output logic [MemsPerGroup-1:0] done_o,
    output logic [MemsPerGroup-1:0] unrep_o,
    output logic [MemsPerGroup-1:0] early_o,
    output logic [MemsPerGroup-1:0] fault_o,
    output abr_row_rep_t [MemsPerGroup-1:0][MaxLocRows-1:0] new_row_o,
    output abr_col_rep_t [MemsPerGroup-1:0][MaxLocCols-1:0] new_col_o,
    // Allocator
    input logic start_i,
    input logic [MemsPerGroup-1:0] run_i,  // blocks in the analysis
    output logic alloc_busy_o,
    output logic alloc_done_o,
    output logic alloc_ok_o,
    output logic alloc_capped_o,
    output abr_row_rep_t [GlbRows-1:0] glb_row_o,  // new global rows
    output abr_com_rep_t [ComCols-1:0] com_col_o,  // new common columns
    output logic search_busy_o
);

  abr_alloc_cmd_t  [ MemsPerGroup-1:0] alloc_cmd;
  abr_alloc_rsp_t  [ MemsPerGroup-1:0] alloc_rsp;
  abr_slot_view_t  [ MemsPerGroup-1:0] view;
  logic            [       BlockW-1:0] search_slot;
  logic                                search_start;
  logic                                search_abort;
  abr_search_cmd_t                     search_cmd;
  abr_search_rsp_t                     search_rsp;
  abr_row_rep_t    [   MaxLocRows-1:0] sol_row;
  abr_col_rep_t    [   MaxLocCols-1:0] sol_col;
  logic            [ColTableDepth-1:0] sol_cols;

  // BITMAP SLOTS
  for (genvar s = 0; s < MemsPerGroup; s++) begin : g_slot
    abr_local_analyzer u_analyzer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i[s]),
        .shape_i    (shape_i),
        .restart_i  (restart_i[s]),
        .strict_i   (strict_i),
        .rec_i      (rec_i[s]),
        .analyze_i  (analyze_i[s]),
        .busy_o     (busy_o[s]),
        .done_o     (done_o[s]),
        .unrep_o    (unrep_o[s]),
        .early_o    (early_o[s]),
        .fault_o    (fault_o[s]),
        .new_row_o  (new_row_o[s]),
        .new_col_o  (new_col_o[s]),
        .commit_i   (commit_i[s]),
        .block_i    (BlockW'(s)),
        .group_i    (group_i),
        .whole_i    (whole_i),
        .alloc_cmd_i(alloc_cmd[s]),
        .alloc_rsp_o(alloc_rsp[s]),
        .view_o     (view[s]),
        .sol_row_i  (sol_row),
        .sol_col_i  (sol_col),
        .sol_cols_i (sol_cols),
        .grp_row_i  (glb_row_o),
        .grp_col_i  (com_col_o)
    );
  end

  // SEARCH AND CHECK
  abr_analyzer_search u_search (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (search_start),
      .abort_i   (search_abort),
      .loc_cols_i(shape_loc_cols(shape_i)),
      .slot_i    (search_slot),
      .view_i    (view),
      .busy_o    (search_busy_o),
      .new_row_o (sol_row),
      .new_col_o (sol_col),
      .sol_cols_o(sol_cols),
      .group_i   (group_i),
      .cmd_i     (search_cmd),
      .rsp_o     (search_rsp)
  );

  // ALLOCATOR
  // The slots are cleared together, so slot 0's clear also clears the allocator.
  abr_group_allocator #(
      .CapCycles(CapCycles)
  ) u_allocator (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i[0]),
      .start_i       (start_i),
      .group_i       (group_i),
      .run_i         (run_i),
      .rsp_i         (alloc_rsp),
      .cmd_o         (alloc_cmd),
      .slot_o        (search_slot),
      .search_start_o(search_start),
      .search_abort_o(search_abort),
      .search_cmd_o  (search_cmd),
      .search_i      (search_rsp),
      .busy_o        (alloc_busy_o),
      .done_o        (alloc_done_o),
      .ok_o          (alloc_ok_o),
      .capped_o      (alloc_capped_o),
      .glb_row_o     (glb_row_o),
      .com_col_o     (com_col_o)
  );

  // ASSERTIONS
  `ABR_ASSERT(SlotsClearedTogether_A, clear_i == '0 || clear_i == '1)

endmodule
