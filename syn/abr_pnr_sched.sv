// Layout unit of the scheduler and the shared microcode store.
module abr_pnr_sched
  import abr_pkg::*;
#(
    parameter int unsigned NumLanes = 2
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               rst_macro_ni,
    // Register block
    input  logic                                               start_i,
    input  logic                                               stop_i,
    input  abr_run_cfg_t                                       cfg_i,
    input  logic          [        MemW-1:0]                   mem_sel_i,
    output abr_run_cfg_t                                       run_cfg_o,
    output logic                                               busy_o,
    output logic                                               stopped_o,
    output logic                                               run_done_o,
    output logic                                               unrep_o,
    output logic          [     NumMems-1:0]                   done_o,
    output logic          [     NumMems-1:0]                   fail_o,
    output abr_mem_info_t                                      mem_info_o,
    output logic          [ CycleCountW-1:0]                   analysis_cycles_o,
    input  logic                                               uc_we_i,
    input  logic          [  UcodeAddrW-1:0]                   uc_addr_i,
    input  abr_elem_t                                          uc_wdata_i,
    output abr_elem_t                                          uc_rdata_o,
    // Collars and group command registers
    output logic          [     NumMems-1:0]                   test_mode_o,
    output logic          [     NumMems-1:0]                   sel_o,
    output logic          [   NumGroups-1:0]                   group_active_o,
    output logic          [   NumGroups-1:0][       LaneW-1:0] group_lane_o,
    // Lanes
    output logic          [    NumLanes-1:0]                   launch_o,
    output logic          [MemsPerGroup-1:0]                   launch_en_o,
    output logic          [ LaunchSizeW-1:0]                   launch_size_o,
    output logic                                               lane_stop_o,
    output logic          [    NumLanes-1:0][      GroupW-1:0] lane_group_o,
    input  logic          [    NumLanes-1:0]                   lane_busy_i,
    input  logic          [    NumLanes-1:0]                   lane_finish_i,
    input  logic          [    NumLanes-1:0]                   lane_abort_i,
    input  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_sel_i,
    input  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_wr_i,
    input  abr_mem_info_t [    NumLanes-1:0][MemsPerGroup-1:0] lane_info_i,
    input  logic          [    NumLanes-1:0]                   lane_unrep_i,
    input  logic          [    NumLanes-1:0]                   lane_ana_valid_i,
    input  logic          [    NumLanes-1:0][ CycleCountW-1:0] lane_ana_cycles_i,
    input  logic          [    NumLanes-1:0]                   lane_eng_busy_i,
    input  logic          [    NumLanes-1:0][  UcodeAddrW-1:0] lane_fetch_addr_i,
    output logic          [    NumLanes-1:0]                   lane_fetch_grant_o,
    output abr_elem_t                                          fetch_elem_o,
    output abr_elem_t                                          first_elem_o,
    // Run-time repair
    input  logic                                               ecc_launch_i,
    input  logic          [      GroupW-1:0]                   ecc_group_i,
    input  logic                                               ecc_stop_i,
    output logic                                               lane_log_o,
    // ROM and CAM tests
    output logic                                               rc_start_o,
    output logic          [  NumRcInsts-1:0]                   rc_en_o,
    output logic                                               rc_stop_o,
    input  logic                                               rc_busy_i,
    input  logic                                               rc_done_i
);

  abr_run_cfg_t run_cfg;

  assign run_cfg_o = run_cfg;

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
      .launch_o         (launch_o),
      .launch_en_o      (launch_en_o),
      .launch_size_o    (launch_size_o),
      .lane_stop_o      (lane_stop_o),
      .lane_group_o     (lane_group_o),
      .lane_busy_i      (lane_busy_i),
      .lane_finish_i    (lane_finish_i),
      .lane_abort_i     (lane_abort_i),
      .lane_sel_i       (lane_sel_i),
      .lane_wr_i        (lane_wr_i),
      .lane_info_i      (lane_info_i),
      .lane_unrep_i     (lane_unrep_i),
      .lane_ana_valid_i (lane_ana_valid_i),
      .lane_ana_cycles_i(lane_ana_cycles_i),
      .ecc_launch_i     (ecc_launch_i),
      .ecc_group_i      (ecc_group_i),
      .ecc_stop_i       (ecc_stop_i),
      .lane_log_o       (lane_log_o),
      .rc_start_o       (rc_start_o),
      .rc_en_o          (rc_en_o),
      .rc_stop_o        (rc_stop_o),
      .rc_busy_i        (rc_busy_i),
      .rc_done_i        (rc_done_i)
  );

  // MICROCODE STORE
  abr_ucode_store #(
      .NumPorts(NumLanes)
  ) u_ucode_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .algo_i       (run_cfg.algo),
      .lock_i       (|lane_eng_busy_i),
      .we_i         (uc_we_i),
      .addr_i       (uc_addr_i),
      .wdata_i      (uc_wdata_i),
      .rdata_o      (uc_rdata_o),
      .first_o      (first_elem_o),
      .fetch_addr_i (lane_fetch_addr_i),
      .fetch_grant_o(lane_fetch_grant_o),
      .fetch_elem_o (fetch_elem_o)
  );

endmodule
