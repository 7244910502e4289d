// Test lane: March engine, failure collection and the analysis of one group at a time.

module abr_lane
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
#(
    parameter int unsigned CapCycles = AnalysisCap
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Scheduler
    input  logic          [        GroupW-1:0] group_i,
    input  logic                               launch_i,
    input  logic          [  MemsPerGroup-1:0] en_i,
    input  logic          [     PassSizeW-1:0] size_i,
    input  abr_run_cfg_t                       cfg_i,
    input  logic                               stop_i,
    output logic                               busy_o,
    output logic                               finish_o,
    output logic                               abort_o,
    output logic          [  MemsPerGroup-1:0] sel_o,
    output logic          [  MemsPerGroup-1:0] wr_o,
    output abr_mem_info_t [  MemsPerGroup-1:0] info_o,
    output logic                               unrep_o,
    output logic                               ana_valid_o,
    output logic          [AnalysisCycleW-1:0] ana_cycles_o,
    // Microcode store
    input  logic                               hold_i,
    output logic          [    UcodeAddrW-1:0] fetch_addr_o,
    input  logic                               fetch_grant_i,
    input  abr_elem_t                          fetch_elem_i,
    input  abr_elem_t                          first_elem_i,
    // Collars
    output abr_cmd_t                           cmd_o,
    input  abr_fail_sum_t [       NumMems-1:0] sum_i,
    output abr_fail_rec_t [  MemsPerGroup-1:0] rec_o,
    output logic                               eng_busy_o,
    // Repair bus source
    output abr_bus_req_t                       bus_req_o,
    input  logic                               bus_gnt_i,
    input  logic                               bus_rsp_valid_i,
    input  abr_bus_rsp_t                       bus_rsp_i
);

  abr_shape_e                                       shape;
  logic                                             group;
  logic                                             whole;
  logic                                             alloc_start;
  abr_row_rep_t  [     GlbRows-1:0]                 alloc_glb_row;
  abr_com_rep_t  [     ComCols-1:0]                 alloc_com_col;
  logic                                             alloc_busy;
  logic                                             alloc_done;
  logic                                             alloc_ok;
  logic                                             alloc_capped;
  logic                                             eng_start;
  logic                                             eng_test;
  logic                                             eng_report;
  logic                                             eng_stop;
  logic                                             eng_busy;
  logic                                             eng_done;
  logic                                             eng_stopped;
  abr_fail_rec_t [MemsPerGroup-1:0]                 rec;
  logic          [MemsPerGroup-1:0]                 an_clear;
  logic          [MemsPerGroup-1:0]                 an_restart;
  logic          [MemsPerGroup-1:0]                 an_analyze;
  logic          [MemsPerGroup-1:0]                 an_commit;
  logic          [MemsPerGroup-1:0]                 an_busy;
  logic          [MemsPerGroup-1:0]                 an_done;
  logic          [MemsPerGroup-1:0]                 an_unrep;
  logic          [MemsPerGroup-1:0]                 an_early;
  logic          [MemsPerGroup-1:0]                 an_fault;
  abr_row_rep_t  [MemsPerGroup-1:0][MaxLocRows-1:0] an_new_row;
  abr_col_rep_t  [MemsPerGroup-1:0][MaxLocCols-1:0] an_new_col;
  logic                                             search_busy;

  assign shape = group_shape(group_i);

  // LANE CONTROL
  abr_lane_ctrl u_lane_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_i       (launch_i),
      .en_i           (en_i),
      .size_i         (size_i),
      .mode_i         (cfg_i.mode),
      .passes_i       (cfg_i.passes),
      .stop_i         (stop_i),
      .busy_o         (busy_o),
      .finish_o       (finish_o),
      .abort_o        (abort_o),
      .sel_o          (sel_o),
      .wr_o           (wr_o),
      .info_o         (info_o),
      .unrep_o        (unrep_o),
      .ana_valid_o    (ana_valid_o),
      .ana_cycles_o   (ana_cycles_o),
      .mem_base_i     (MemW'({group_i, 2'b00})),
      .eng_start_o    (eng_start),
      .eng_test_o     (eng_test),
      .eng_report_o   (eng_report),
      .eng_stop_o     (eng_stop),
      .eng_busy_i     (eng_busy),
      .eng_done_i     (eng_done),
      .an_clear_o     (an_clear),
      .an_restart_o   (an_restart),
      .an_analyze_o   (an_analyze),
      .an_commit_o    (an_commit),
      .an_done_i      (an_done),
      .an_unrep_i     (an_unrep),
      .an_early_i     (an_early),
      .an_fault_i     (an_fault),
      .an_new_row_i   (an_new_row),
      .an_new_col_i   (an_new_col),
      .group_o        (group),
      .whole_o        (whole),
      .alloc_start_o  (alloc_start),
      .glb_row_i      (alloc_glb_row),
      .com_col_i      (alloc_com_col),
      .bus_req_o      (bus_req_o),
      .bus_gnt_i      (bus_gnt_i),
      .bus_rsp_valid_i(bus_rsp_valid_i),
      .bus_rsp_i      (bus_rsp_i)
  );

  // MARCH ENGINE
  abr_march_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (eng_start),
      .shape_i      (shape),
      .test_i       (eng_test),
      .report_i     (eng_report),
      .cfg_i        (cfg_i),
      .stop_i       (eng_stop),
      .hold_i       (hold_i),
      .fetch_addr_o (fetch_addr_o),
      .fetch_grant_i(fetch_grant_i),
      .fetch_elem_i (fetch_elem_i),
      .first_elem_i (first_elem_i),
      .cmd_o        (cmd_o),
      .busy_o       (eng_busy),
      .done_o       (eng_done),
      .stopped_o    (eng_stopped)
  );

  // FAILURE COLLECTION
  abr_fail_collect u_fail_collect (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .group_i(group_i),
      .cmd_i  (cmd_o),
      .sum_i  (sum_i),
      .rec_o  (rec)
  );

  assign rec_o      = rec;
  assign eng_busy_o = eng_busy;

  /* verilator lint_off UNUSED */
  // Status the lane controller does not need
  logic unused;
  assign unused = ^{eng_stopped, an_busy, alloc_busy, alloc_done, alloc_ok, alloc_capped,
                    search_busy};
  /* verilator lint_on UNUSED */

  // ANALYSIS
  abr_fail_rec_t [MemsPerGroup-1:0] slot_rec;

  // Report records of a memory outside the current pass carry no spare state, so they
  // are kept from the analyzer to avoid clearing the state that the memory reported in
  // its own pass.
  always_comb begin
    for (int s = 0; s < MemsPerGroup; s++) begin
      slot_rec[s]       = rec[s];
      slot_rec[s].valid = rec[s].valid && (!rec[s].report || sel_o[s]);
    end
  end

  abr_lane_analysis #(
      .CapCycles(CapCycles)
  ) u_analysis (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shape_i       (shape),
      .group_i       (group),
      .whole_i       (whole),
      .clear_i       (an_clear),
      .restart_i     (an_restart),
      .rec_i         (slot_rec),
      .analyze_i     (an_analyze),
      .commit_i      (an_commit),
      .busy_o        (an_busy),
      .done_o        (an_done),
      .unrep_o       (an_unrep),
      .early_o       (an_early),
      .fault_o       (an_fault),
      .new_row_o     (an_new_row),
      .new_col_o     (an_new_col),
      .start_i       (alloc_start),
      .run_i         (an_analyze),
      .alloc_busy_o  (alloc_busy),
      .alloc_done_o  (alloc_done),
      .alloc_ok_o    (alloc_ok),
      .alloc_capped_o(alloc_capped),
      .glb_row_o     (alloc_glb_row),
      .com_col_o     (alloc_com_col),
      .search_busy_o (search_busy)
  );

endmodule
