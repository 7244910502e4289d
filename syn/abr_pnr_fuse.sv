// Layout unit of the fuse controller, repair bus, repair chain, self-test sequencer and bitmap dump.
module abr_pnr_fuse
  import abr_pkg::*;
#(
    parameter int unsigned NumLanes = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Fuse macro
    output logic            [      FuseMacroAddrW-1:0] fuse_addr_o,
    output logic                                       fuse_rd_o,
    output logic                                       fuse_prog_o,
    output logic            [      FuseMacroDataW-1:0] fuse_wdata_o,
    input  logic            [      FuseMacroDataW-1:0] fuse_rdata_i,
    // Fuse control from the register block
    input  logic                                       fuse_program_i,
    input  logic            [         CycleCountW-1:0] fuse_pulse_i,
    output logic                                       fuse_busy_o,
    output logic                                       fuse_full_o,
    output logic                                       fuse_retry_o,
    output logic                                       fuse_vfail_o,
    output logic            [          FuseCountW-1:0] fuse_append_o,
    output logic            [          FuseCountW-1:0] fuse_records_o,
    output logic            [         CycleCountW-1:0] powerup_cycles_o,
    output logic                                       repair_loaded_o,
    // Repair bus
    input  abr_bus_req_t    [            NumLanes-1:0] lane_req_i,
    input  abr_bus_req_t                               reg_req_i,
    output logic            [            NumLanes+1:0] src_gnt_o,
    output logic            [            NumLanes+1:0] src_rsp_valid_o,
    output abr_bus_rsp_t                               bus_rsp_o,
    output abr_bus_req_t                               bus_o,
    input  abr_bus_rsp_t    [NumMems+NumTagGroups-1:0] tgt_rsp_i,
    // Repair chain
    input  logic                                       chain_read_i,
    input  logic                                       chain_load_i,
    input  logic                                       chain_data_rd_i,
    input  logic                                       chain_data_wr_i,
    input  logic            [          ChainWordW-1:0] chain_wdata_i,
    output logic            [          ChainWordW-1:0] chain_data_o,
    output logic                                       chain_busy_o,
    output logic                                       chain_word_o,
    output logic                                       chain_loading_o,
    output logic                                       chain_failed_o,
    output logic                                       chain_en_o,
    output logic                                       chain_si_o,
    input  logic                                       chain_so_i,
    // Self-test sequencer
    input  logic                                       selftest_strap_i,
    input  logic                                       nominal_i,
    input  logic                                       ist_start_i,
    input  logic                                       seq_stop_i,
    output abr_ist_status_t                            ist_status_o,
    output logic                                       seq_busy_o,
    output logic                                       seq_event_o,
    input  logic                                       qack_i,
    output logic                                       seq_qreq_o,
    output logic                                       seq_hold_ready_o,
    output logic                                       seq_start_o,
    output logic                                       seq_selftest_o,
    output logic                                       seq_stop_o,
    input  logic                                       run_done_i,
    input  logic                                       run_stopped_i,
    input  logic            [             NumMems-1:0] fail_i,
    input  logic            [          NumRcInsts-1:0] rc_fail_i,
    // Bitmap dump
    input  logic                                       dump_start_i,
    input  logic            [              BlockW-1:0] dump_slot_i,
    input  logic                                       dump_pop_i,
    output abr_dump_rec_t                              dump_head_o,
    output logic            [          DumpLevelW-1:0] dump_level_o,
    output logic                                       dump_busy_o,
    input  abr_cmd_t                                   dump_cmd_i,
    input  abr_fail_rec_t   [        MemsPerGroup-1:0] dump_rec_i,
    output logic                                       dump_hold_o
);

  localparam int unsigned NumSources = NumLanes + 2;
  localparam int unsigned FuseSource = NumLanes;
  localparam int unsigned RegSource = NumLanes + 1;

  abr_bus_req_t [NumSources-1:0] src_req;
  abr_bus_req_t                  bus;
  logic                          fuse_loaded;
  logic                          chain_busy;
  logic                          chain_lock;
  logic                          chain_rebroadcast;
  logic                          repair_loaded;

  assign bus_o                 = bus;
  assign chain_busy_o          = chain_busy;
  assign src_req[NumLanes-1:0] = lane_req_i;
  assign src_req[RegSource]    = reg_req_i;
  assign repair_loaded         = fuse_loaded & ~chain_busy;
  assign repair_loaded_o       = repair_loaded;

  // FUSE CONTROLLER
  abr_fuse_ctrl u_fuse_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_rd_o       (fuse_rd_o),
      .fuse_prog_o     (fuse_prog_o),
      .fuse_wdata_o    (fuse_wdata_o),
      .fuse_rdata_i    (fuse_rdata_i),
      .bus_req_o       (src_req[FuseSource]),
      .bus_gnt_i       (src_gnt_o[FuseSource]),
      .bus_rsp_valid_i (src_rsp_valid_o[FuseSource]),
      .bus_rsp_i       (bus_rsp_o),
      .program_i       (fuse_program_i),
      .pulse_cycles_i  (fuse_pulse_i),
      .rebroadcast_i   (chain_rebroadcast),
      .loaded_o        (fuse_loaded),
      .busy_o          (fuse_busy_o),
      .full_o          (fuse_full_o),
      .header_retry_o  (fuse_retry_o),
      .verify_fail_o   (fuse_vfail_o),
      .append_o        (fuse_append_o),
      .records_o       (fuse_records_o),
      .powerup_cycles_o(powerup_cycles_o)
  );

  // REPAIR BUS
  abr_repair_bus #(
      .NumSources(NumSources),
      .NumTargets(NumMems + NumTagGroups)
  ) u_repair_bus (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_req),
      .gnt_o      (src_gnt_o),
      .bus_o      (bus),
      .rsp_i      (tgt_rsp_i),
      .rsp_valid_o(src_rsp_valid_o),
      .rsp_o      (bus_rsp_o),
      .lock_i     (chain_lock)
  );

  // REPAIR CHAIN
  abr_repair_chain u_repair_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (chain_read_i),
      .load_i       (chain_load_i),
      .data_rd_i    (chain_data_rd_i),
      .data_wr_i    (chain_data_wr_i),
      .wdata_i      (chain_wdata_i),
      .data_o       (chain_data_o),
      .busy_o       (chain_busy),
      .word_o       (chain_word_o),
      .loading_o    (chain_loading_o),
      .failed_o     (chain_failed_o),
      .bus_idle_i   (!bus.valid),
      .lock_o       (chain_lock),
      .rebroadcast_o(chain_rebroadcast),
      .chain_en_o   (chain_en_o),
      .chain_si_o   (chain_si_o),
      .chain_so_i   (chain_so_i)
  );

  // SELF-TEST SEQUENCER
  logic selftest_strap;

  abr_sync2 u_sync_strap (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (selftest_strap_i),
      .q_o   (selftest_strap)
  );

  abr_selftest u_selftest (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .loaded_i     (repair_loaded),
      .strap_i      (selftest_strap),
      .nominal_i    (nominal_i),
      .ist_start_i  (ist_start_i),
      .stop_i       (seq_stop_i),
      .status_o     (ist_status_o),
      .busy_o       (seq_busy_o),
      .event_o      (seq_event_o),
      .qack_i       (qack_i),
      .qreq_o       (seq_qreq_o),
      .hold_ready_o (seq_hold_ready_o),
      .start_o      (seq_start_o),
      .selftest_o   (seq_selftest_o),
      .stop_o       (seq_stop_o),
      .run_done_i   (run_done_i),
      .run_stopped_i(run_stopped_i),
      .fail_i       (fail_i),
      .rc_fail_i    (rc_fail_i)
  );

  // BITMAP DUMP
  abr_dump u_dump (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (dump_start_i),
      .slot_i    (dump_slot_i),
      .pop_i     (dump_pop_i),
      .head_o    (dump_head_o),
      .level_o   (dump_level_o),
      .busy_o    (dump_busy_o),
      .run_done_i(run_done_i),
      .cmd_i     (dump_cmd_i),
      .rec_i     (dump_rec_i),
      .hold_o    (dump_hold_o)
  );

endmodule
