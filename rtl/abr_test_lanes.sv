// Scheduler with the test lanes and the microcode store that they share.
`include "abr_assert.svh"

module abr_test_lanes
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter int unsigned NumLanes = 2,
    parameter int unsigned GroupCap = AnalysisCap
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        rst_macro_ni,
    // Start multiplexer
    input  logic                                        start_i,
    input  logic                                        stop_i,
    input  abr_run_cfg_t                                cfg_i,
    // Register block
    input  logic          [        MemW-1:0]            mem_sel_i,
    output logic                                        busy_o,
    output logic                                        stopped_o,
    output logic                                        run_done_o,
    output logic                                        unrep_o,
    output logic          [     NumMems-1:0]            done_o,
    output logic          [     NumMems-1:0]            fail_o,
    output abr_mem_info_t                               mem_info_o,
    output logic          [ CycleCountW-1:0]            analysis_cycles_o,
    input  logic                                        uc_we_i,
    input  logic          [  UcodeAddrW-1:0]            uc_addr_i,
    input  abr_elem_t                                   uc_wdata_i,
    output abr_elem_t                                   uc_rdata_o,
    // Collars and group command registers
    output logic          [     NumMems-1:0]            test_mode_o,
    output logic          [     NumMems-1:0]            sel_o,
    output logic          [   NumGroups-1:0]            group_active_o,
    output logic          [   NumGroups-1:0][LaneW-1:0] group_lane_o,
    output abr_cmd_t      [    NumLanes-1:0]            cmd_o,
    input  abr_fail_sum_t [     NumMems-1:0]            sum_i,
    output logic          [    NumLanes-1:0]            lane_busy_o,
    // Dump, on lane 0
    input  logic                                        hold_i,
    output abr_fail_rec_t [MemsPerGroup-1:0]            rec_o,
    // Repair bus
    output abr_bus_req_t  [    NumLanes-1:0]            bus_req_o,
    input  logic          [    NumLanes-1:0]            bus_gnt_i,
    input  logic          [    NumLanes-1:0]            bus_rsp_valid_i,
    input  abr_bus_rsp_t                                bus_rsp_i,
    // Run-time repair, on lane 0
    input  logic                                        ecc_launch_i,
    input  logic          [      GroupW-1:0]            ecc_group_i,
    input  logic                                        ecc_stop_i,
    output logic                                        log_o,
    output logic                                        log_finish_o,
    output logic                                        log_abort_o,
    output logic                                        log_feed_o,
    input  abr_fail_rec_t                               log_rec_i,
    input  logic                                        log_rec_done_i,
    output abr_ecc_step_e                               log_step_o,
    output logic                                        log_spare_o,
    output abr_rep_rec_t                                log_spare_rec_o,
    output logic          [MemsPerGroup-1:0]            log_unrep_o,
    // ROM and CAM tests, group 12
    output logic                                        rc_start_o,
    output logic          [  NumRcInsts-1:0]            rc_en_o,
    output logic                                        rc_stop_o,
    input  logic                                        rc_busy_i,
    input  logic                                        rc_done_i
);

  // SCHEDULER TO LANES
  abr_run_cfg_t                                       run_cfg;
  logic          [    NumLanes-1:0]                   lane_launch;
  logic          [MemsPerGroup-1:0]                   launch_en;
  logic          [ LaunchSizeW-1:0]                   launch_size;
  logic                                               lane_stop;
  logic          [    NumLanes-1:0][      GroupW-1:0] lane_group;
  logic          [    NumLanes-1:0]                   lane_finish;
  logic          [    NumLanes-1:0]                   lane_abort;
  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_sel;
  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_wr;
  abr_mem_info_t [    NumLanes-1:0][MemsPerGroup-1:0] lane_info;
  logic          [    NumLanes-1:0]                   lane_unrep;
  logic          [    NumLanes-1:0]                   lane_ana_valid;
  logic          [    NumLanes-1:0][ CycleCountW-1:0] lane_ana_cycles;
  logic          [    NumLanes-1:0]                   lane_eng_busy;
  logic          [    NumLanes-1:0][  UcodeAddrW-1:0] lane_fetch_addr;
  logic          [    NumLanes-1:0]                   lane_fetch_grant;
  abr_elem_t                                          fetch_elem;
  abr_elem_t                                          first_elem;
  abr_fail_rec_t [    NumLanes-1:0][MemsPerGroup-1:0] lane_rec;
  logic                                               lane_log;

  // Lane 0's log mode
  logic          [    NumLanes-1:0]                   lane_log_in;
  abr_fail_rec_t [    NumLanes-1:0]                   lane_log_rec;
  logic          [    NumLanes-1:0]                   lane_log_rec_done;
  logic          [    NumLanes-1:0]                   lane_log_feed;
  abr_ecc_step_e [    NumLanes-1:0]                   lane_log_step;
  logic          [    NumLanes-1:0]                   lane_log_spare;
  abr_rep_rec_t  [    NumLanes-1:0]                   lane_log_spare_rec;
  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_log_unrep;

  // SCHEDULER
  abr_scheduler #(
      .NumLanes(NumLanes)
  ) u_scheduler (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rst_macro_ni     (rst_macro_ni),
      .start_i          (start_i),
      .stop_i           (stop_i),
      .cfg_i            (cfg_i),
      .mem_sel_i        (mem_sel_i),
      .run_cfg_o        (run_cfg),
      .busy_o           (busy_o),
      .stopped_o        (stopped_o),
      .run_done_o       (run_done_o),
      .unrep_o          (unrep_o),
      .done_o           (done_o),
      .fail_o           (fail_o),
      .mem_info_o       (mem_info_o),
      .analysis_cycles_o(analysis_cycles_o),
      .test_mode_o      (test_mode_o),
      .sel_o            (sel_o),
      .group_active_o   (group_active_o),
      .group_lane_o     (group_lane_o),
      .launch_o         (lane_launch),
      .launch_en_o      (launch_en),
      .launch_size_o    (launch_size),
      .lane_stop_o      (lane_stop),
      .lane_group_o     (lane_group),
      .lane_busy_i      (lane_busy_o),
      .lane_finish_i    (lane_finish),
      .lane_abort_i     (lane_abort),
      .lane_sel_i       (lane_sel),
      .lane_wr_i        (lane_wr),
      .lane_info_i      (lane_info),
      .lane_unrep_i     (lane_unrep),
      .lane_ana_valid_i (lane_ana_valid),
      .lane_ana_cycles_i(lane_ana_cycles),
      .ecc_launch_i     (ecc_launch_i),
      .ecc_group_i      (ecc_group_i),
      .ecc_stop_i       (ecc_stop_i),
      .lane_log_o       (lane_log),
      .rc_start_o       (rc_start_o),
      .rc_en_o          (rc_en_o),
      .rc_stop_o        (rc_stop_o),
      .rc_busy_i        (rc_busy_i),
      .rc_done_i        (rc_done_i)
  );

  // MICROCODE STORE
  // One store of programmable elements serves every lane, since a run uses one algorithm.
  abr_ucode_store #(
      .NumPorts(NumLanes)
  ) u_ucode_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .algo_i       (run_cfg.algo),
      .lock_i       (|lane_eng_busy),
      .we_i         (uc_we_i),
      .addr_i       (uc_addr_i),
      .wdata_i      (uc_wdata_i),
      .rdata_o      (uc_rdata_o),
      .first_o      (first_elem),
      .fetch_addr_i (lane_fetch_addr),
      .fetch_grant_o(lane_fetch_grant),
      .fetch_elem_o (fetch_elem)
  );

  // LANES
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    abr_lane #(
        .CapCycles(GroupCap)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .group_i        (lane_group[l]),
        .launch_i       (lane_launch[l]),
        .en_i           (launch_en),
        .size_i         (launch_size),
        .cfg_i          (run_cfg),
        .stop_i         (lane_stop),
        .busy_o         (lane_busy_o[l]),
        .finish_o       (lane_finish[l]),
        .abort_o        (lane_abort[l]),
        .sel_o          (lane_sel[l]),
        .wr_o           (lane_wr[l]),
        .info_o         (lane_info[l]),
        .unrep_o        (lane_unrep[l]),
        .ana_valid_o    (lane_ana_valid[l]),
        .ana_cycles_o   (lane_ana_cycles[l]),
        .hold_i         (hold_i),
        .fetch_addr_o   (lane_fetch_addr[l]),
        .fetch_grant_i  (lane_fetch_grant[l]),
        .fetch_elem_i   (fetch_elem),
        .first_elem_i   (first_elem),
        .cmd_o          (cmd_o[l]),
        .sum_i          (sum_i),
        .rec_o          (lane_rec[l]),
        .eng_busy_o     (lane_eng_busy[l]),
        .bus_req_o      (bus_req_o[l]),
        .bus_gnt_i      (bus_gnt_i[l]),
        .bus_rsp_valid_i(bus_rsp_valid_i[l]),
        .bus_rsp_i      (bus_rsp_i),
        .log_i          (lane_log_in[l]),
        .log_feed_o     (lane_log_feed[l]),
        .log_rec_i      (lane_log_rec[l]),
        .log_rec_done_i (lane_log_rec_done[l]),
        .log_step_o     (lane_log_step[l]),
        .log_spare_o    (lane_log_spare[l]),
        .log_spare_rec_o(lane_log_spare_rec[l]),
        .log_unrep_o    (lane_log_unrep[l])
    );
  end

  // LANE 0 ALONE
  // Only lane 0 runs a run-time repair or a dump
  always_comb begin
    lane_log_in          = '0;
    lane_log_rec         = '0;
    lane_log_rec_done    = '0;
    lane_log_in[0]       = lane_log;
    lane_log_rec[0]      = log_rec_i;
    lane_log_rec_done[0] = log_rec_done_i;
  end

  assign log_o           = lane_log;
  assign log_finish_o    = lane_finish[0];
  assign log_abort_o     = lane_abort[0];
  assign log_feed_o      = lane_log_feed[0];
  assign log_step_o      = lane_log_step[0];
  assign log_spare_o     = lane_log_spare[0];
  assign log_spare_rec_o = lane_log_spare_rec[0];
  assign log_unrep_o     = lane_log_unrep[0];
  assign rec_o           = lane_rec[0];

  /* verilator lint_off UNUSED */
  // The records of the lanes that never run a dump and the log outputs of
  // those that never run a run-time repair
  logic unused;
  assign unused = ^{lane_rec, lane_log_feed, lane_log_step, lane_log_spare, lane_log_spare_rec,
                    lane_log_unrep};
  /* verilator lint_on UNUSED */

  // ASSERTIONS
  // A lane that is never put in log mode raises none of its log outputs
  `ABR_ASSERT(LogInLaneZero_A, (lane_log_feed & ~NumLanes'(1)) == '0)

endmodule
