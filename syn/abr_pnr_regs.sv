// Layout unit of the register block, TAP, bridge, ECC unit, Vmin sweep and synchronizers.
module abr_pnr_regs
  import abr_pkg::*;
  import abr_ecc_pkg::*;
  import abr_vmin_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter int unsigned NumLanes = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    output logic                               rst_macro_no,  // to the collars and sequencers
    // APB4
    input  logic                               psel_i,
    input  logic                               penable_i,
    input  logic                               pwrite_i,
    input  logic            [    ApbAddrW-1:0] paddr_i,
    input  logic            [    ApbDataW-1:0] pwdata_i,
    input  logic            [    ApbStrbW-1:0] pstrb_i,
    // The core reset is also the ready of the APB slave
    /* verilator lint_off SYNCASYNCNET */
    output logic                               pready_o,
    /* verilator lint_on SYNCASYNCNET */
    output logic            [    ApbDataW-1:0] prdata_o,
    output logic                               pslverr_o,
    // TAP
    input  logic                               tck_i,
    input  logic                               trst_ni,
    input  logic                               tms_i,
    input  logic                               tdi_i,
    output logic                               tdo_o,
    output logic                               tdo_en_o,
    // Run control and status
    output logic                               start_o,
    output logic                               stop_o,
    output abr_run_cfg_t                       cfg_o,
    output logic                               swq_o,
    input  logic                               run_busy_i,
    input  logic                               stopped_i,
    input  logic                               run_done_i,
    input  logic                               unrep_i,
    input  logic            [     NumMems-1:0] done_i,
    input  logic            [     NumMems-1:0] fail_i,
    output logic            [        MemW-1:0] mem_sel_o,
    input  abr_mem_info_t                      mem_info_i,
    input  logic            [ CycleCountW-1:0] analysis_cycles_i,
    // Microcode store
    output logic                               uc_we_o,
    output logic            [  UcodeAddrW-1:0] uc_addr_o,
    output abr_elem_t                          uc_wdata_o,
    input  abr_elem_t                          uc_rdata_i,
    // Repair bus
    output abr_bus_req_t                       rep_req_o,
    input  logic                               rep_gnt_i,
    input  logic                               rep_rsp_valid_i,
    input  abr_bus_rsp_t                       rep_rsp_i,
    // Home node, fuses, self-test and dump
    input  logic                               loaded_i,
    input  logic                               ready_i,
    input  logic                               qreq_i,
    input  logic                               qack_i,
    output logic                               qack_ok_o,
    output logic                               ecc_qreq_o,
    input  logic            [ CycleCountW-1:0] powerup_cycles_i,
    input  logic                               chain_busy_i,
    input  logic                               fuse_busy_i,
    input  logic                               seq_busy_i,
    output logic                               ist_start_o,
    input  abr_ist_status_t                    ist_status_i,
    output logic                               dump_start_o,
    output logic            [        MemW-1:0] dump_index_o,
    output logic                               dump_pop_o,
    input  abr_dump_rec_t                      dump_head_i,
    input  logic            [  DumpLevelW-1:0] dump_level_i,
    input  logic                               dump_busy_i,
    output logic                               fuse_program_o,
    output logic            [ CycleCountW-1:0] fuse_pulse_o,
    input  logic                               fuse_full_i,
    input  logic                               fuse_retry_i,
    input  logic                               fuse_vfail_i,
    input  logic            [  FuseCountW-1:0] fuse_append_i,
    input  logic            [  FuseCountW-1:0] fuse_records_i,
    // Repair chain
    output logic                               chain_read_o,
    output logic                               chain_load_o,
    output logic                               chain_data_rd_o,
    output logic                               chain_data_wr_o,
    output logic            [  ChainWordW-1:0] chain_wdata_o,
    input  logic            [  ChainWordW-1:0] chain_data_i,
    input  logic                               chain_word_i,
    input  logic                               chain_loading_i,
    input  logic                               chain_failed_i,
    output logic                               irq_o,
    // ECC error log
    input  logic                               ecc_valid_i,
    output logic                               ecc_ready_o,
    input  logic            [        MemW-1:0] ecc_mem_i,
    input  logic            [    EccAddrW-1:0] ecc_addr_i,
    input  logic            [        BitW-1:0] ecc_bit_i,
    input  logic                               ecc_uncorr_i,
    // Scheduler and lane 0
    output logic                               ecc_launch_o,
    output logic            [      GroupW-1:0] ecc_group_o,
    output logic                               ecc_stop_o,
    input  logic                               lane_log_i,
    input  logic                               lane_finish_i,
    input  logic                               lane_abort_i,
    input  logic                               log_feed_i,
    output abr_fail_rec_t                      log_rec_o,
    output logic                               log_rec_done_o,
    input  abr_ecc_step_e                      log_step_i,
    input  logic                               log_spare_i,
    input  abr_rep_rec_t                       log_spare_rec_i,
    input  logic            [MemsPerGroup-1:0] log_unrep_i,
    // Vmin sweep to the start multiplexer and the self-test
    output logic                               vmin_start_o,
    output logic                               vmin_stop_o,
    output logic            [     NumMems-1:0] vmin_mem_en_o,
    output logic                               nominal_o,
    // Supply regulator
    output logic                               supply_req_o,
    output logic            [  VminLevelW-1:0] supply_level_o,
    input  logic                               supply_ack_i,
    // ROM and CAM test status
    input  logic            [  NumRcInsts-1:0] rc_done_i,
    input  logic            [  NumRcInsts-1:0] rc_fail_i,
    input  logic                               rc_busy_i,
    input  abr_rc_first_t                      rc_first_i,
    input  logic            [    RcCountW-1:0] rc_count_i,
    input  logic            [       MisrW-1:0] rc_sig_i,
    input  logic                               rc_sig_valid_i,
    input  logic                               rc_sig_rom_i
);

  // RESETS
  logic rst_n;
  logic tap_rst_n;

  abr_reset_sync u_reset_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_no      (rst_n),
      .rst_macro_no(rst_macro_no)
  );

  // The TAP drives no macro, so its reset has no macro side
  /* verilator lint_off PINCONNECTEMPTY */
  abr_reset_sync u_tap_reset_sync (
      .clk_i       (tck_i),
      .rst_ni      (trst_ni),
      .rst_no      (tap_rst_n),
      .rst_macro_no()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // REGISTER BLOCK
  logic                                tap_req;
  logic                                tap_we;
  logic             [    ApbAddrW-1:0] tap_addr;
  logic             [    ApbDataW-1:0] tap_wdata;
  logic                                tap_done;
  logic             [    ApbDataW-1:0] tap_rdata;
  logic                                tap_err;
  abr_ecc_ctrl_t                       ecc_ctrl;
  abr_ecc_cmd_t                        ecc_cmd;
  logic             [   EccIndexW-1:0] ecc_sel;
  abr_ecc_entry_t                      ecc_entry;
  logic             [EccMemSpareW-1:0] ecc_mem_spares;
  abr_ecc_status_t                     ecc_status;
  abr_ecc_event_t                      ecc_event;
  logic                                claim;
  logic                                regs_busy;
  abr_vmin_ctrl_t                      vmin_ctrl;
  logic                                vmin_start;
  abr_vmin_status_t                    vmin_status;
  abr_vmin_entry_t                     vmin_entry;
  logic                                vmin_done;
  logic                                vmin_busy;

  abr_apb_regs #(
      .NumLanes(NumLanes)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .tap_req_i        (tap_req),
      .tap_we_i         (tap_we),
      .tap_addr_i       (tap_addr),
      .tap_wdata_i      (tap_wdata),
      .tap_done_o       (tap_done),
      .tap_rdata_o      (tap_rdata),
      .tap_err_o        (tap_err),
      .start_o          (start_o),
      .stop_o           (stop_o),
      .cfg_o            (cfg_o),
      .swq_o            (swq_o),
      .busy_i           (regs_busy),
      .stopped_i        (stopped_i),
      .run_done_i       (run_done_i),
      .unrep_i          (unrep_i),
      .done_i           (done_i),
      .fail_i           (fail_i),
      .mem_sel_o        (mem_sel_o),
      .mem_info_i       (mem_info_i),
      .analysis_cycles_i(analysis_cycles_i),
      .uc_we_o          (uc_we_o),
      .uc_addr_o        (uc_addr_o),
      .uc_wdata_o       (uc_wdata_o),
      .uc_rdata_i       (uc_rdata_i),
      .rep_req_o        (rep_req_o),
      .rep_gnt_i        (rep_gnt_i),
      .rep_rsp_valid_i  (rep_rsp_valid_i),
      .rep_rsp_i        (rep_rsp_i),
      .loaded_i         (loaded_i),
      .ready_i          (ready_i),
      .qreq_i           (qreq_i),
      .qack_i           (qack_i),
      .qack_ok_o        (qack_ok_o),
      .powerup_cycles_i (powerup_cycles_i),
      .chain_busy_i     (chain_busy_i),
      .fuse_busy_i      (fuse_busy_i),
      .ist_start_o      (ist_start_o),
      .ist_status_i     (ist_status_i),
      .dump_start_o     (dump_start_o),
      .dump_index_o     (dump_index_o),
      .dump_pop_o       (dump_pop_o),
      .dump_head_i      (dump_head_i),
      .dump_level_i     (dump_level_i),
      .dump_busy_i      (dump_busy_i),
      .fuse_program_o   (fuse_program_o),
      .fuse_pulse_o     (fuse_pulse_o),
      .fuse_full_i      (fuse_full_i),
      .fuse_retry_i     (fuse_retry_i),
      .fuse_vfail_i     (fuse_vfail_i),
      .fuse_append_i    (fuse_append_i),
      .fuse_records_i   (fuse_records_i),
      .chain_read_o     (chain_read_o),
      .chain_load_o     (chain_load_o),
      .chain_data_rd_o  (chain_data_rd_o),
      .chain_data_wr_o  (chain_data_wr_o),
      .chain_wdata_o    (chain_wdata_o),
      .chain_data_i     (chain_data_i),
      .chain_word_i     (chain_word_i),
      .chain_loading_i  (chain_loading_i),
      .chain_failed_i   (chain_failed_i),
      .ecc_ctrl_o       (ecc_ctrl),
      .ecc_cmd_o        (ecc_cmd),
      .ecc_sel_o        (ecc_sel),
      .ecc_entry_i      (ecc_entry),
      .ecc_mem_spares_i (ecc_mem_spares),
      .ecc_status_i     (ecc_status),
      .ecc_event_i      (ecc_event),
      .vmin_ctrl_o      (vmin_ctrl),
      .vmin_start_o     (vmin_start),
      .vmin_status_i    (vmin_status),
      .vmin_entry_i     (vmin_entry),
      .vmin_done_i      (vmin_done),
      .nominal_i        (nominal_o),
      .rc_done_i        (rc_done_i),
      .rc_fail_i        (rc_fail_i),
      .rc_busy_i        (rc_busy_i),
      .rc_first_i       (rc_first_i),
      .rc_count_i       (rc_count_i),
      .rc_sig_i         (rc_sig_i),
      .rc_sig_valid_i   (rc_sig_valid_i),
      .rc_sig_rom_i     (rc_sig_rom_i),
      .claim_o          (claim),
      .irq_o            (irq_o)
  );

  // ECC LOG AND RUN-TIME REPAIR
  abr_ecc_unit u_ecc_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ecc_valid_i    (ecc_valid_i),
      .ecc_ready_o    (ecc_ready_o),
      .ecc_mem_i      (ecc_mem_i),
      .ecc_addr_i     (ecc_addr_i),
      .ecc_bit_i      (ecc_bit_i),
      .ecc_uncorr_i   (ecc_uncorr_i),
      .ready_i        (ready_i),
      .ctrl_i         (ecc_ctrl),
      .cmd_i          (ecc_cmd),
      .entry_sel_i    (ecc_sel),
      .entry_o        (ecc_entry),
      .mem_sel_i      (mem_sel_o),
      .mem_spares_o   (ecc_mem_spares),
      .status_o       (ecc_status),
      .event_o        (ecc_event),
      .claim_i        (claim),
      .stop_i         (stop_o),
      .swq_i          (swq_o),
      .busy_o         (regs_busy),
      .run_busy_i     (run_busy_i),
      .seq_busy_i     (seq_busy_i),
      .dump_busy_i    (dump_busy_i),
      .vmin_busy_i    (vmin_busy),
      .chain_busy_i   (chain_busy_i),
      .fuse_busy_i    (fuse_busy_i),
      .nominal_i      (nominal_o),
      .qack_i         (qack_i),
      .qack_ok_i      (qack_ok_o),
      .qreq_o         (ecc_qreq_o),
      .launch_o       (ecc_launch_o),
      .group_o        (ecc_group_o),
      .lane_stop_o    (ecc_stop_o),
      .lane_log_i     (lane_log_i),
      .lane_finish_i  (lane_finish_i),
      .lane_abort_i   (lane_abort_i),
      .log_feed_i     (log_feed_i),
      .log_rec_o      (log_rec_o),
      .log_rec_done_o (log_rec_done_o),
      .log_step_i     (log_step_i),
      .log_spare_i    (log_spare_i),
      .log_spare_rec_i(log_spare_rec_i),
      .log_unrep_i    (log_unrep_i)
  );

  // VMIN SWEEP
  logic supply_ack;

  abr_sync2 #(
      .ResetValue(1'b1)
  ) u_sync_supply_ack (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (supply_ack_i),
      .q_o   (supply_ack)
  );

  abr_vmin u_vmin (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .ctrl_i       (vmin_ctrl),
      .start_i      (vmin_start),
      .stop_i       (stop_o),
      .mem_en_i     (cfg_o.mem_en),
      .mem_sel_i    (mem_sel_o),
      .entry_o      (vmin_entry),
      .status_o     (vmin_status),
      .done_o       (vmin_done),
      .busy_o       (vmin_busy),
      .nominal_o    (nominal_o),
      .run_start_o  (vmin_start_o),
      .run_stop_o   (vmin_stop_o),
      .run_mem_en_o (vmin_mem_en_o),
      .run_done_i   (run_done_i),
      .run_stopped_i(stopped_i),
      .mem_done_i   (done_i),
      .mem_fail_i   (fail_i),
      .req_o        (supply_req_o),
      .level_o      (supply_level_o),
      .ack_i        (supply_ack)
  );

  // TAP
  logic                                                  tap_reset;
  logic                                                  tap_launch;
  abr_tap_pkg::abr_tap_req_t                             tap_request;
  logic                                                  tap_busy;
  logic                                                  tap_answer_done;
  logic                                                  tap_answer_error;
  logic                      [abr_tap_pkg::TapDataW-1:0] tap_answer_rdata;

  abr_tap u_tap (
      .tck_i   (tck_i),
      .rst_ni  (tap_rst_n),
      .tms_i   (tms_i),
      .tdi_i   (tdi_i),
      .tdo_o   (tdo_o),
      .tdo_en_o(tdo_en_o),
      .reset_o (tap_reset),
      .launch_o(tap_launch),
      .req_o   (tap_request),
      .busy_i  (tap_busy),
      .done_i  (tap_answer_done),
      .error_i (tap_answer_error),
      .rdata_i (tap_answer_rdata)
  );

  abr_tap_bridge u_tap_bridge (
      .tck_i      (tck_i),
      .tap_rst_ni (tap_rst_n),
      .tap_reset_i(tap_reset),
      .launch_i   (tap_launch),
      .req_i      (tap_request),
      .busy_o     (tap_busy),
      .done_o     (tap_answer_done),
      .error_o    (tap_answer_error),
      .rdata_o    (tap_answer_rdata),
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .reg_req_o  (tap_req),
      .reg_we_o   (tap_we),
      .reg_addr_o (tap_addr),
      .reg_wdata_o(tap_wdata),
      .reg_done_i (tap_done),
      .reg_rdata_i(tap_rdata),
      .reg_err_i  (tap_err)
  );

endmodule
