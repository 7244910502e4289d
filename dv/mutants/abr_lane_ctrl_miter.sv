// Miter of the lane control against its mutated copy, which the configuration below takes from the mutant library.
module abr_lane_ctrl_miter
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
  import abr_ecc_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            launch_i,
    input logic         [MemsPerGroup-1:0]                 en_i,
    input logic         [   PassSizeW-1:0]                 size_i,
    input abr_mode_e                                       mode_i,
    input logic         [ RepairPassW-1:0]                 passes_i,
    input logic                                            logical_i,
    input logic                                            stop_i,
    input logic         [        MemW-1:0]                 mem_base_i,
    input logic                                            eng_busy_i,
    input logic                                            eng_done_i,
    input logic         [MemsPerGroup-1:0]                 an_done_i,
    input logic         [MemsPerGroup-1:0]                 an_unrep_i,
    input logic         [MemsPerGroup-1:0]                 an_early_i,
    input logic         [MemsPerGroup-1:0]                 an_fault_i,
    input abr_row_rep_t [MemsPerGroup-1:0][MaxLocRows-1:0] an_new_row_i,
    input abr_col_rep_t [MemsPerGroup-1:0][MaxLocCols-1:0] an_new_col_i,
    input abr_row_rep_t [     GlbRows-1:0]                 glb_row_i,
    input abr_com_rep_t [     ComCols-1:0]                 com_col_i,
    input logic                                            bus_gnt_i,
    input logic                                            bus_rsp_valid_i,
    input abr_bus_rsp_t                                    bus_rsp_i,
    input logic                                            log_i,
    input logic                                            log_rec_done_i,
    input logic                                            walk_busy_i,
    input logic                                            walk_done_i,
    input logic         [MemsPerGroup-1:0]                 walk_sel_i
);

  // COPIES
  logic                                gold_busy;
  logic                                mutant_busy;
  logic                                gold_finish;
  logic                                mutant_finish;
  logic                                gold_abort;
  logic                                mutant_abort;
  logic           [  MemsPerGroup-1:0] gold_sel;
  logic           [  MemsPerGroup-1:0] mutant_sel;
  logic           [  MemsPerGroup-1:0] gold_wr;
  logic           [  MemsPerGroup-1:0] mutant_wr;
  abr_mem_info_t  [  MemsPerGroup-1:0] gold_info;
  abr_mem_info_t  [  MemsPerGroup-1:0] mutant_info;
  logic                                gold_unrep;
  logic                                mutant_unrep;
  logic                                gold_ana_valid;
  logic                                mutant_ana_valid;
  logic           [AnalysisCycleW-1:0] gold_ana_cycles;
  logic           [AnalysisCycleW-1:0] mutant_ana_cycles;
  logic                                gold_eng_start;
  logic                                mutant_eng_start;
  logic                                gold_eng_test;
  logic                                mutant_eng_test;
  logic                                gold_eng_report;
  logic                                mutant_eng_report;
  logic                                gold_eng_stop;
  logic                                mutant_eng_stop;
  logic           [  MemsPerGroup-1:0] gold_an_clear;
  logic           [  MemsPerGroup-1:0] mutant_an_clear;
  logic           [  MemsPerGroup-1:0] gold_an_restart;
  logic           [  MemsPerGroup-1:0] mutant_an_restart;
  logic           [  MemsPerGroup-1:0] gold_an_analyze;
  logic           [  MemsPerGroup-1:0] mutant_an_analyze;
  logic           [  MemsPerGroup-1:0] gold_an_commit;
  logic           [  MemsPerGroup-1:0] mutant_an_commit;
  logic                                gold_group;
  logic                                mutant_group;
  logic                                gold_whole;
  logic                                mutant_whole;
  logic                                gold_alloc_start;
  logic                                mutant_alloc_start;
  abr_bus_req_t                        gold_bus_req;
  abr_bus_req_t                        mutant_bus_req;
  logic                                gold_log;
  logic                                mutant_log;
  logic                                gold_log_feed;
  logic                                mutant_log_feed;
  logic                                gold_log_take;
  logic                                mutant_log_take;
  abr_ecc_step_e                       gold_log_step;
  abr_ecc_step_e                       mutant_log_step;
  logic                                gold_log_spare;
  logic                                mutant_log_spare;
  abr_rep_rec_t                        gold_log_spare_rec;
  abr_rep_rec_t                        mutant_log_spare_rec;
  logic           [  MemsPerGroup-1:0] gold_log_unrep;
  logic           [  MemsPerGroup-1:0] mutant_log_unrep;
  logic                                gold_walk_start;
  logic                                mutant_walk_start;
  abr_walk_prog_e                      gold_walk_prog;
  abr_walk_prog_e                      mutant_walk_prog;
  abr_rep_rec_t                        gold_walk_spare;
  abr_rep_rec_t                        mutant_walk_spare;
  logic                                gold_walk_stop;
  logic                                mutant_walk_stop;

  abr_lane_ctrl u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_i       (launch_i),
      .en_i           (en_i),
      .size_i         (size_i),
      .mode_i         (mode_i),
      .passes_i       (passes_i),
      .logical_i      (logical_i),
      .stop_i         (stop_i),
      .mem_base_i     (mem_base_i),
      .busy_o         (gold_busy),
      .finish_o       (gold_finish),
      .abort_o        (gold_abort),
      .sel_o          (gold_sel),
      .wr_o           (gold_wr),
      .info_o         (gold_info),
      .unrep_o        (gold_unrep),
      .ana_valid_o    (gold_ana_valid),
      .ana_cycles_o   (gold_ana_cycles),
      .eng_start_o    (gold_eng_start),
      .eng_test_o     (gold_eng_test),
      .eng_report_o   (gold_eng_report),
      .eng_stop_o     (gold_eng_stop),
      .eng_busy_i     (eng_busy_i),
      .eng_done_i     (eng_done_i),
      .an_clear_o     (gold_an_clear),
      .an_restart_o   (gold_an_restart),
      .an_analyze_o   (gold_an_analyze),
      .an_commit_o    (gold_an_commit),
      .an_done_i      (an_done_i),
      .an_unrep_i     (an_unrep_i),
      .an_early_i     (an_early_i),
      .an_fault_i     (an_fault_i),
      .an_new_row_i   (an_new_row_i),
      .an_new_col_i   (an_new_col_i),
      .group_o        (gold_group),
      .whole_o        (gold_whole),
      .alloc_start_o  (gold_alloc_start),
      .glb_row_i      (glb_row_i),
      .com_col_i      (com_col_i),
      .bus_req_o      (gold_bus_req),
      .bus_gnt_i      (bus_gnt_i),
      .bus_rsp_valid_i(bus_rsp_valid_i),
      .bus_rsp_i      (bus_rsp_i),
      .log_i          (log_i),
      .log_o          (gold_log),
      .log_feed_o     (gold_log_feed),
      .log_take_o     (gold_log_take),
      .log_rec_done_i (log_rec_done_i),
      .log_step_o     (gold_log_step),
      .log_spare_o    (gold_log_spare),
      .log_spare_rec_o(gold_log_spare_rec),
      .log_unrep_o    (gold_log_unrep),
      .walk_start_o   (gold_walk_start),
      .walk_prog_o    (gold_walk_prog),
      .walk_spare_o   (gold_walk_spare),
      .walk_stop_o    (gold_walk_stop),
      .walk_busy_i    (walk_busy_i),
      .walk_done_i    (walk_done_i),
      .walk_sel_i     (walk_sel_i)
  );

  abr_lane_ctrl u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_i       (launch_i),
      .en_i           (en_i),
      .size_i         (size_i),
      .mode_i         (mode_i),
      .passes_i       (passes_i),
      .logical_i      (logical_i),
      .stop_i         (stop_i),
      .mem_base_i     (mem_base_i),
      .busy_o         (mutant_busy),
      .finish_o       (mutant_finish),
      .abort_o        (mutant_abort),
      .sel_o          (mutant_sel),
      .wr_o           (mutant_wr),
      .info_o         (mutant_info),
      .unrep_o        (mutant_unrep),
      .ana_valid_o    (mutant_ana_valid),
      .ana_cycles_o   (mutant_ana_cycles),
      .eng_start_o    (mutant_eng_start),
      .eng_test_o     (mutant_eng_test),
      .eng_report_o   (mutant_eng_report),
      .eng_stop_o     (mutant_eng_stop),
      .eng_busy_i     (eng_busy_i),
      .eng_done_i     (eng_done_i),
      .an_clear_o     (mutant_an_clear),
      .an_restart_o   (mutant_an_restart),
      .an_analyze_o   (mutant_an_analyze),
      .an_commit_o    (mutant_an_commit),
      .an_done_i      (an_done_i),
      .an_unrep_i     (an_unrep_i),
      .an_early_i     (an_early_i),
      .an_fault_i     (an_fault_i),
      .an_new_row_i   (an_new_row_i),
      .an_new_col_i   (an_new_col_i),
      .group_o        (mutant_group),
      .whole_o        (mutant_whole),
      .alloc_start_o  (mutant_alloc_start),
      .glb_row_i      (glb_row_i),
      .com_col_i      (com_col_i),
      .bus_req_o      (mutant_bus_req),
      .bus_gnt_i      (bus_gnt_i),
      .bus_rsp_valid_i(bus_rsp_valid_i),
      .bus_rsp_i      (bus_rsp_i),
      .log_i          (log_i),
      .log_o          (mutant_log),
      .log_feed_o     (mutant_log_feed),
      .log_take_o     (mutant_log_take),
      .log_rec_done_i (log_rec_done_i),
      .log_step_o     (mutant_log_step),
      .log_spare_o    (mutant_log_spare),
      .log_spare_rec_o(mutant_log_spare_rec),
      .log_unrep_o    (mutant_log_unrep),
      .walk_start_o   (mutant_walk_start),
      .walk_prog_o    (mutant_walk_prog),
      .walk_spare_o   (mutant_walk_spare),
      .walk_stop_o    (mutant_walk_stop),
      .walk_busy_i    (walk_busy_i),
      .walk_done_i    (walk_done_i),
      .walk_sel_i     (walk_sel_i)
  );

  // ENVIRONMENT
  // Both copies leave reset together, and every other input is free.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // OUTPUTS
  // The engine takes the test and report flags only with its start, which is
  // never given while the lane is idle.
  always_comb begin
    assert (gold_busy == mutant_busy);
    assert (gold_finish == mutant_finish);
    assert (gold_abort == mutant_abort);
    assert (gold_sel == mutant_sel);
    assert (gold_wr == mutant_wr);
    assert (gold_info == mutant_info);
    assert (gold_unrep == mutant_unrep);
    assert (gold_ana_valid == mutant_ana_valid);
    assert (gold_ana_cycles == mutant_ana_cycles);
    assert (gold_eng_start == mutant_eng_start);
    assert (gold_eng_stop == mutant_eng_stop);
    assert (gold_an_clear == mutant_an_clear);
    assert (gold_an_restart == mutant_an_restart);
    assert (gold_an_analyze == mutant_an_analyze);
    assert (gold_an_commit == mutant_an_commit);
    assert (gold_group == mutant_group);
    assert (gold_whole == mutant_whole);
    assert (gold_alloc_start == mutant_alloc_start);
    assert (gold_bus_req == mutant_bus_req);
    assert (gold_log == mutant_log);
    assert (gold_log_feed == mutant_log_feed);
    assert (gold_log_take == mutant_log_take);
    assert (gold_log_step == mutant_log_step);
    assert (gold_log_spare == mutant_log_spare);
    assert (gold_log_spare_rec == mutant_log_spare_rec);
    assert (gold_log_unrep == mutant_log_unrep);
    assert (gold_walk_start == mutant_walk_start);
    assert (gold_walk_prog == mutant_walk_prog);
    assert (gold_walk_spare == mutant_walk_spare);
    assert (gold_walk_stop == mutant_walk_stop);
    assert (gold_eng_test == mutant_eng_test || u_gold.state_q == LcIdle);
    assert (gold_eng_report == mutant_eng_report || u_gold.state_q == LcIdle);
    assert (!gold_eng_start || u_gold.state_q != LcIdle);
  end

  // STATE
  // Every register of the two copies agrees, except the test flag while the lane
  // is idle, since a launch sets the flag in both.
  always_comb begin
    assert (u_gold.state_q == u_mutant.state_q);
    assert (u_gold.en_q == u_mutant.en_q);
    assert (u_gold.size_q == u_mutant.size_q);
    assert (u_gold.todo_q == u_mutant.todo_q);
    assert (u_gold.run_q == u_mutant.run_q);
    assert (u_gold.sel_q == u_mutant.sel_q);
    assert (u_gold.done_seen_q == u_mutant.done_seen_q);
    assert (u_gold.test_q == u_mutant.test_q || u_gold.state_q == LcIdle);
    assert (u_gold.round_q == u_mutant.round_q);
    assert (u_gold.busy_seen_q == u_mutant.busy_seen_q);
    assert (u_gold.eng_stop_q == u_mutant.eng_stop_q);
    assert (u_gold.drain_q == u_mutant.drain_q);
    assert (u_gold.ana_cnt_q == u_mutant.ana_cnt_q);
    assert (u_gold.ana_valid_q == u_mutant.ana_valid_q);
    assert (u_gold.pend_q == u_mutant.pend_q);
    assert (u_gold.out_q == u_mutant.out_q);
    assert (u_gold.info_q == u_mutant.info_q);
    assert (u_gold.wr_q == u_mutant.wr_q);
    assert (u_gold.unrep_q == u_mutant.unrep_q);
    assert (u_gold.log_q == u_mutant.log_q);
    assert (u_gold.step_q == u_mutant.step_q);
    assert (u_gold.prog_q == u_mutant.prog_q);
    assert (u_gold.spare_q == u_mutant.spare_q);
    assert (u_gold.stopped_q == u_mutant.stopped_q);
    assert (u_gold.sent_q == u_mutant.sent_q);
    assert (u_gold.log_unrep_q == u_mutant.log_unrep_q);
  end

endmodule

// verilog_format: off
config abr_lane_ctrl_miter_cfg;
  design work.abr_lane_ctrl_miter;
  instance abr_lane_ctrl_miter.u_mutant use mutant.abr_lane_ctrl;
endconfig
// verilog_format: on
