// Test lane: March engine, failure collection and the analysis of one group at a time.
`include "abr_assert.svh"

module abr_lane
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
  import abr_ecc_pkg::*;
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
    input  abr_bus_rsp_t                       bus_rsp_i,
    // ECC log and its run-time repair
    input  logic                               log_i,
    output logic                               log_feed_o,
    input  abr_fail_rec_t                      log_rec_i,
    input  logic                               log_rec_done_i,
    output abr_ecc_step_e                      log_step_o,
    output logic                               log_spare_o,
    output abr_rep_rec_t                       log_spare_rec_o,
    output logic          [  MemsPerGroup-1:0] log_unrep_o
);

  abr_shape_e                                        shape;
  logic                                              group;
  logic                                              whole;
  logic                                              alloc_start;
  abr_row_rep_t   [     GlbRows-1:0]                 alloc_glb_row;
  abr_com_rep_t   [     ComCols-1:0]                 alloc_com_col;
  logic                                              alloc_busy;
  logic                                              alloc_done;
  logic                                              alloc_ok;
  logic                                              alloc_capped;
  logic                                              eng_start;
  logic                                              eng_test;
  logic                                              eng_report;
  logic                                              eng_stop;
  logic                                              eng_busy;
  logic                                              eng_done;
  logic                                              eng_stopped;
  abr_fail_rec_t  [MemsPerGroup-1:0]                 rec;
  logic           [MemsPerGroup-1:0]                 an_clear;
  logic           [MemsPerGroup-1:0]                 an_restart;
  logic           [MemsPerGroup-1:0]                 an_analyze;
  logic           [MemsPerGroup-1:0]                 an_commit;
  logic           [MemsPerGroup-1:0]                 an_busy;
  logic           [MemsPerGroup-1:0]                 an_done;
  logic           [MemsPerGroup-1:0]                 an_unrep;
  logic           [MemsPerGroup-1:0]                 an_early;
  logic           [MemsPerGroup-1:0]                 an_fault;
  abr_row_rep_t   [MemsPerGroup-1:0][MaxLocRows-1:0] an_new_row;
  abr_col_rep_t   [MemsPerGroup-1:0][MaxLocCols-1:0] an_new_col;
  logic                                              search_busy;
  logic                                              log;
  logic                                              log_take;
  logic                                              walk_start;
  abr_walk_prog_e                                    walk_prog;
  abr_rep_rec_t                                      walk_spare;
  logic                                              walk_stop;
  logic                                              walk_busy;
  logic                                              walk_done;
  abr_cmd_t                                          walk_cmd;
  logic           [MemsPerGroup-1:0]                 walk_sel;
  abr_cmd_t                                          eng_cmd;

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
      .logical_i      (cfg_i.logical),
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
      .bus_rsp_i      (bus_rsp_i),
      .log_i          (log_i),
      .log_o          (log),
      .log_feed_o     (log_feed_o),
      .log_take_o     (log_take),
      .log_rec_done_i (log_rec_done_i),
      .log_step_o     (log_step_o),
      .log_spare_o    (log_spare_o),
      .log_spare_rec_o(log_spare_rec_o),
      .log_unrep_o    (log_unrep_o),
      .walk_start_o   (walk_start),
      .walk_prog_o    (walk_prog),
      .walk_spare_o   (walk_spare),
      .walk_stop_o    (walk_stop),
      .walk_busy_i    (walk_busy),
      .walk_done_i    (walk_done),
      .walk_sel_i     (walk_sel)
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
      .cmd_o        (eng_cmd),
      .busy_o       (eng_busy),
      .done_o       (eng_done),
      .stopped_o    (eng_stopped)
  );

  // RUN-TIME REPAIR WALKS
  abr_log_walk u_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .shape_i   (shape),
      .mem_base_i(MemW'({group_i, 2'b00})),
      .start_i   (walk_start),
      .prog_i    (walk_prog),
      .spare_i   (walk_spare),
      .stop_i    (walk_stop),
      .busy_o    (walk_busy),
      .done_o    (walk_done),
      .cmd_o     (walk_cmd),
      .sel_o     (walk_sel)
  );

  // The engine stays idle in log mode, so the walker owns the command for the whole repair.
  assign cmd_o = log ? walk_cmd : eng_cmd;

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
  // its own pass. While the ECC log feeds, its records take the place of the collected
  // ones, each in the slot of its block.
  always_comb begin
    for (int s = 0; s < MemsPerGroup; s++) begin
      slot_rec[s]       = rec[s];
      slot_rec[s].valid = rec[s].valid && (!rec[s].report || sel_o[s]);
      if (log_take) begin
        slot_rec[s]       = log_rec_i;
        slot_rec[s].valid = log_rec_i.valid && log_rec_i.mem[BlockW-1:0] == BlockW'(s);
      end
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
      .strict_i      (log),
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

  // ASSERTIONS
  `ABR_ASSERT(LogRecordWhenTaken_A, log_rec_i.valid |-> log_take)
  `ABR_ASSERT(LogRecordOfGroup_A, log_rec_i.valid |-> log_rec_i.mem[MemW-1:BlockW] == group_i)
  `ABR_ASSERT(LogRecordFails_A, log_rec_i.valid |-> log_rec_i.sum.fail && !log_rec_i.report)
  `ABR_ASSERT(EngineIdleInLog_A, log |-> !eng_busy && !eng_cmd.valid)
  `ABR_ASSERT(WalkOnlyInLog_A, walk_busy || walk_cmd.valid |-> log)
  for (genvar s = 0; s < MemsPerGroup; s++) begin : g_check
    `ABR_ASSERT(NoCollectionWhileFed_A, log_take |-> !rec[s].valid)
  end

endmodule
