// Register block behind the APB4 slave and the TAP access port.
`include "abr_assert.svh"

module abr_apb_regs
  import abr_pkg::*;
  import abr_reg_pkg::*;
  import abr_ecc_pkg::*;
  import abr_vmin_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter int unsigned NumLanes    = 2,
    parameter bit          HasSelftest = 1'b1,
    parameter bit          HasFuseProg = 1'b1,
    parameter bit          HasDump     = 1'b1,
    parameter bit          HasEccLog   = 1'b1,
    parameter bit          HasVmin     = 1'b1,
    parameter bit          HasRomCam   = 1'b1
) (
    input  logic                                clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // APB4
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic             [    ApbAddrW-1:0] paddr_i,
    input  logic             [    ApbDataW-1:0] pwdata_i,
    input  logic             [    ApbStrbW-1:0] pstrb_i,
    output logic                                pready_o,
    output logic             [    ApbDataW-1:0] prdata_o,
    output logic                                pslverr_o,
    // TAP bridge
    input  logic                                tap_req_i,
    input  logic                                tap_we_i,
    input  logic             [    ApbAddrW-1:0] tap_addr_i,
    input  logic             [    ApbDataW-1:0] tap_wdata_i,
    output logic                                tap_done_o,
    output logic             [    ApbDataW-1:0] tap_rdata_o,
    output logic                                tap_err_o,
    // Run control
    output logic                                start_o,
    output logic                                stop_o,
    output abr_run_cfg_t                        cfg_o,
    output logic                                swq_o,
    input  logic                                busy_i,
    input  logic                                stopped_i,
    input  logic                                run_done_i,
    input  logic                                unrep_i,
    input  logic             [     NumMems-1:0] done_i,
    input  logic             [     NumMems-1:0] fail_i,
    output logic             [        MemW-1:0] mem_sel_o,
    input  abr_mem_info_t                       mem_info_i,
    input  logic             [ CycleCountW-1:0] analysis_cycles_i,
    // Microcode store
    output logic                                uc_we_o,
    output logic             [  UcodeAddrW-1:0] uc_addr_o,
    output abr_elem_t                           uc_wdata_o,
    input  abr_elem_t                           uc_rdata_i,
    // Repair bus
    output abr_bus_req_t                        rep_req_o,
    input  logic                                rep_gnt_i,
    input  logic                                rep_rsp_valid_i,
    // The bus refuses a query that hits no register, so hit adds nothing here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  abr_bus_rsp_t                        rep_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Subsystem state
    input  logic                                loaded_i,
    input  logic                                ready_i,
    input  logic                                qreq_i,
    input  logic                                qack_i,
    output logic                                qack_ok_o,
    input  logic             [ CycleCountW-1:0] powerup_cycles_i,
    input  logic                                chain_busy_i,
    input  logic                                fuse_busy_i,
    // Self-test sequencer
    output logic                                ist_start_o,
    input  abr_ist_status_t                     ist_status_i,
    // Bitmap dump
    output logic                                dump_start_o,
    output logic             [        MemW-1:0] dump_index_o,
    output logic                                dump_pop_o,
    input  abr_dump_rec_t                       dump_head_i,
    input  logic             [  DumpLevelW-1:0] dump_level_i,
    input  logic                                dump_busy_i,
    // Fuse controller
    output logic                                fuse_program_o,
    output logic             [ CycleCountW-1:0] fuse_pulse_o,
    input  logic                                fuse_full_i,
    input  logic                                fuse_retry_i,
    input  logic                                fuse_vfail_i,
    input  logic             [  FuseCountW-1:0] fuse_append_i,
    input  logic             [  FuseCountW-1:0] fuse_records_i,
    // Repair chain
    output logic                                chain_read_o,
    output logic                                chain_load_o,
    output logic                                chain_data_rd_o,
    output logic                                chain_data_wr_o,
    output logic             [  ChainWordW-1:0] chain_wdata_o,
    input  logic             [  ChainWordW-1:0] chain_data_i,
    input  logic                                chain_word_i,
    input  logic                                chain_loading_i,
    input  logic                                chain_failed_i,
    // ECC log
    output abr_ecc_ctrl_t                       ecc_ctrl_o,
    output abr_ecc_cmd_t                        ecc_cmd_o,
    output logic             [   EccIndexW-1:0] ecc_sel_o,
    input  abr_ecc_entry_t                      ecc_entry_i,
    input  logic             [EccMemSpareW-1:0] ecc_mem_spares_i,
    input  abr_ecc_status_t                     ecc_status_i,
    input  abr_ecc_event_t                      ecc_event_i,
    // Vmin sweep
    output abr_vmin_ctrl_t                      vmin_ctrl_o,
    output logic                                vmin_start_o,
    input  abr_vmin_status_t                    vmin_status_i,
    input  abr_vmin_entry_t                     vmin_entry_i,
    input  logic                                vmin_done_i,
    input  logic                                nominal_i,
    // ROM and CAM tests
    input  logic             [  NumRcInsts-1:0] rc_done_i,
    input  logic             [  NumRcInsts-1:0] rc_fail_i,
    input  logic                                rc_busy_i,
    input  abr_rc_first_t                       rc_first_i,
    input  logic             [    RcCountW-1:0] rc_count_i,
    input  logic             [       MisrW-1:0] rc_sig_i,
    input  logic                                rc_sig_valid_i,
    input  logic                                rc_sig_rom_i,
    output logic                                claim_o,
    output logic                                irq_o
);

  localparam int unsigned NumCauses = IrqEnableEnWidth;
  localparam int unsigned NumEccCauses = $bits(abr_ecc_event_t);
  localparam int unsigned EccCmdBits = 4;
  localparam int unsigned EccStepW = $bits(abr_ecc_step_e);
  localparam int unsigned EccStateW = $bits(abr_ecc_state_e);
  localparam int unsigned EccKindW = $bits(abr_ecc_kind_e);
  localparam int unsigned VminStepW = $bits(abr_vmin_step_e);
  localparam int unsigned VminOutcomeW = $bits(abr_vmin_outcome_e);
  localparam int unsigned VminStateW = $bits(abr_vmin_state_e);
  localparam int unsigned RcPhaseW = $bits(abr_rc_phase_e);
  localparam int unsigned RcFirstW = $bits(abr_rc_first_t);

  // TABLE AGAINST SHARED TYPES
  if (BudgetMemsWidth != MemW || MemSelIndexWidth != MemW || UcAddrAddrWidth != UcodeAddrW ||
      RetentionCyclesWidth != RetentionW || RepWrRecWidth != RepRecW ||
      RepSelRecWidth != RepRecW || MemEn0EnWidth + MemEn1EnWidth != NumMems ||
      Done0DoneWidth + Done1DoneWidth != NumMems || Fail0FailWidth + Fail1FailWidth != NumMems ||
      UcDataOpsWidth != 2 * MaxElemOps || RepStatusAddrWidth != LogRowW ||
      RepStatusBlockWidth != BlockW || DumpCtrlIndexWidth != MemW ||
      DumpDataRowWidth != RowW || DumpDataColWidth != ColW || DumpDataLoWidth != BitW ||
      DumpDataHiWidth != BitW || DumpStatusLevelWidth < DumpLevelW || RegAddrW != ApbAddrW ||
      PowerupCyclesCyclesWidth != CycleCountW || AnalysisCyclesCyclesWidth != CycleCountW ||
      FusePulseCyclesWidth != CycleCountW || FuseStatusAppendWidth != FuseCountW ||
      FuseStatusRecordsWidth != FuseCountW || ChainDataDataWidth != ChainWordW ||
      NumCauses != IrqStatusEccConfirmedLsb + NumEccCauses + 1 ||
      IrqStatusVminDoneLsb != NumCauses - 1 || EccCtrlThresholdWidth != EccCountW ||
      EccCmdIndexWidth != EccIndexW || EccSelIndexWidth != EccIndexW ||
      EccCmdUnblockLsb != EccCmdBits - 1 || EccStatusStepWidth != EccStepW ||
      EccStatusGroupWidth != GroupW || EccCount0TakenWidth != EccRecordCountW ||
      EccCount0DroppedWidth != EccRecordCountW || EccCount1ConfirmedWidth != EccEventCountW ||
      EccCount1RepairsWidth != EccEventCountW || EccCount1UnrepWidth != EccEventCountW ||
      EccEntry0StateWidth != EccStateW || EccEntry0KindWidth != EccKindW ||
      EccEntry0CountWidth != EccCountW || EccEntry0MemWidth != MemW ||
      EccEntry1AddrWidth != EccAddrW || EccEntry1BitWidth != BitW ||
      EccMemSparesWidth != EccMemSpareW || VminCtrlFirstWidth != VminLevelW ||
      VminCtrlLastWidth != VminLevelW || VminCtrlStepWidth != VminLevelW ||
      VminCtrlTimeoutWidth != VminExpW || VminCtrlTimeoutMax != VminExpMax ||
      VminStatusStepWidth != VminStepW || VminStatusOutcomeWidth != VminOutcomeW ||
      VminStatusLevelWidth != VminLevelW || VminStatusCountWidth != VminCountW ||
      VminLogStateWidth != VminStateW || VminLogLevelWidth != VminLevelW ||
      IrqStatusVminDoneLsb != IrqStatusEccConfirmedLsb + NumEccCauses) begin : g_table_mismatch
    $error("register table does not match abr_pkg");
  end

  if (RcEnEnWidth != NumRcInsts || RcStatusDoneWidth != NumRcInsts ||
      RcStatusFailWidth != NumRcInsts || RcStatusSigRomWidth != $clog2(
          NumRoms
      ) || RcFirstInstWidth != RcInstW || RcFirstPhaseWidth != RcPhaseW ||
          RcFirstIndexWidth != CamEntryW || RcFirstPosWidth != CamEntryW ||
          RcFirstInstWidth + RcFirstPhaseWidth + RcFirstElemWidth + RcFirstIndexWidth +
          RcFirstPosWidth + RcFirstValidWidth != RcFirstW || RcCountCountWidth != RcCountW ||
          RcSig0SigWidth + RcSig1SigWidth != MisrW) begin : g_romcam_table_mismatch
    $error("register table does not match abr_romcam_pkg");
  end


  // ACCESS DECODE
  logic                         acc_valid;
  logic                         acc_write;
  logic         [ RegAddrW-1:0] acc_addr;
  logic         [ ApbDataW-1:0] acc_wdata;
  logic                         acc_err;
  logic                         wr_ok;
  logic                         run_busy;
  logic                         vmin_busy;
  logic                         open;
  logic                         prog_open;
  logic                         ist_open;
  logic                         rec_busy;
  logic                         rep_refused;
  logic                         rep_valid;
  logic                         rep_en;
  logic                         rep_fused;
  logic         [   BlockW-1:0] rep_block;
  logic         [  LogRowW-1:0] rep_addr;
  logic         [NumCauses-1:0] irq_status;
  logic                         fuse_refused;
  abr_rep_rec_t                 rep_sel;
  logic         [NumCauses-1:0] irq_enable;

  abr_reg_decode #(
      .NumLanes   (NumLanes),
      .HasSelftest(HasSelftest),
      .HasFuseProg(HasFuseProg),
      .HasDump    (HasDump),
      .HasEccLog  (HasEccLog),
      .HasVmin    (HasVmin),
      .HasRomCam  (HasRomCam)
  ) u_decode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .tap_req_i        (tap_req_i),
      .tap_we_i         (tap_we_i),
      .tap_addr_i       (tap_addr_i),
      .tap_wdata_i      (tap_wdata_i),
      .tap_done_o       (tap_done_o),
      .tap_rdata_o      (tap_rdata_o),
      .tap_err_o        (tap_err_o),
      .acc_valid_o      (acc_valid),
      .acc_write_o      (acc_write),
      .acc_addr_o       (acc_addr),
      .acc_wdata_o      (acc_wdata),
      .acc_err_o        (acc_err),
      .wr_ok_o          (wr_ok),
      .cfg_i            (cfg_o),
      .swq_i            (swq_o),
      .uc_addr_i        (uc_addr_o),
      .mem_sel_i        (mem_sel_o),
      .rep_sel_i        (rep_sel),
      .irq_enable_i     (irq_enable),
      .fuse_pulse_i     (fuse_pulse_o),
      .dump_index_i     (dump_index_o),
      .ecc_ctrl_i       (ecc_ctrl_o),
      .ecc_sel_i        (ecc_sel_o),
      .vmin_ctrl_i      (vmin_ctrl_o),
      .run_busy_i       (run_busy),
      .vmin_busy_i      (vmin_busy),
      .open_i           (open),
      .prog_open_i      (prog_open),
      .ist_open_i       (ist_open),
      .nominal_i        (nominal_i),
      .rec_busy_i       (rec_busy),
      .rep_refused_i    (rep_refused),
      .rep_valid_i      (rep_valid),
      .rep_en_i         (rep_en),
      .rep_fused_i      (rep_fused),
      .rep_block_i      (rep_block),
      .rep_addr_i       (rep_addr),
      .irq_status_i     (irq_status),
      .fuse_refused_i   (fuse_refused),
      .stopped_i        (stopped_i),
      .done_i           (done_i),
      .fail_i           (fail_i),
      .mem_info_i       (mem_info_i),
      .analysis_cycles_i(analysis_cycles_i),
      .uc_rdata_i       (uc_rdata_i),
      .loaded_i         (loaded_i),
      .ready_i          (ready_i),
      .qreq_i           (qreq_i),
      .qack_i           (qack_i),
      .powerup_cycles_i (powerup_cycles_i),
      .chain_busy_i     (chain_busy_i),
      .fuse_busy_i      (fuse_busy_i),
      .ist_status_i     (ist_status_i),
      .dump_pop_o       (dump_pop_o),
      .dump_head_i      (dump_head_i),
      .dump_level_i     (dump_level_i),
      .dump_busy_i      (dump_busy_i),
      .fuse_full_i      (fuse_full_i),
      .fuse_retry_i     (fuse_retry_i),
      .fuse_vfail_i     (fuse_vfail_i),
      .fuse_append_i    (fuse_append_i),
      .fuse_records_i   (fuse_records_i),
      .chain_data_rd_o  (chain_data_rd_o),
      .chain_data_i     (chain_data_i),
      .chain_word_i     (chain_word_i),
      .chain_loading_i  (chain_loading_i),
      .chain_failed_i   (chain_failed_i),
      .ecc_entry_i      (ecc_entry_i),
      .ecc_mem_spares_i (ecc_mem_spares_i),
      .ecc_status_i     (ecc_status_i),
      .vmin_status_i    (vmin_status_i),
      .vmin_entry_i     (vmin_entry_i),
      .rc_done_i        (rc_done_i),
      .rc_fail_i        (rc_fail_i),
      .rc_busy_i        (rc_busy_i),
      .rc_first_i       (rc_first_i),
      .rc_count_i       (rc_count_i),
      .rc_sig_i         (rc_sig_i),
      .rc_sig_valid_i   (rc_sig_valid_i),
      .rc_sig_rom_i     (rc_sig_rom_i)
  );

  // COMMANDS
  abr_reg_cmd #(
      .HasEccLog(HasEccLog),
      .HasVmin  (HasVmin)
  ) u_cmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .acc_valid_i    (acc_valid),
      .acc_write_i    (acc_write),
      .acc_addr_i     (acc_addr),
      .acc_wdata_i    (acc_wdata),
      .acc_err_i      (acc_err),
      .wr_ok_i        (wr_ok),
      .swq_i          (swq_o),
      .irq_enable_i   (irq_enable),
      .run_busy_o     (run_busy),
      .vmin_busy_o    (vmin_busy),
      .open_o         (open),
      .prog_open_o    (prog_open),
      .ist_open_o     (ist_open),
      .start_o        (start_o),
      .stop_o         (stop_o),
      .busy_i         (busy_i),
      .run_done_i     (run_done_i),
      .unrep_i        (unrep_i),
      .uc_we_o        (uc_we_o),
      .uc_wdata_o     (uc_wdata_o),
      .rep_req_o      (rep_req_o),
      .rep_gnt_i      (rep_gnt_i),
      .rep_rsp_valid_i(rep_rsp_valid_i),
      .rep_rsp_i      (rep_rsp_i),
      .rec_busy_o     (rec_busy),
      .rep_refused_o  (rep_refused),
      .rep_valid_o    (rep_valid),
      .rep_en_o       (rep_en),
      .rep_fused_o    (rep_fused),
      .rep_block_o    (rep_block),
      .rep_addr_o     (rep_addr),
      .loaded_i       (loaded_i),
      .ready_i        (ready_i),
      .qreq_i         (qreq_i),
      .qack_i         (qack_i),
      .qack_ok_o      (qack_ok_o),
      .chain_busy_i   (chain_busy_i),
      .fuse_busy_i    (fuse_busy_i),
      .nominal_i      (nominal_i),
      .chain_word_i   (chain_word_i),
      .chain_loading_i(chain_loading_i),
      .ist_start_o    (ist_start_o),
      .dump_start_o   (dump_start_o),
      .fuse_program_o (fuse_program_o),
      .fuse_refused_o (fuse_refused),
      .chain_read_o   (chain_read_o),
      .chain_load_o   (chain_load_o),
      .chain_data_wr_o(chain_data_wr_o),
      .chain_wdata_o  (chain_wdata_o),
      .ecc_cmd_o      (ecc_cmd_o),
      .ecc_event_i    (ecc_event_i),
      .vmin_start_o   (vmin_start_o),
      .vmin_busy_i    (vmin_status_i.busy),
      .vmin_done_i    (vmin_done_i),
      .irq_status_o   (irq_status),
      .claim_o        (claim_o),
      .irq_o          (irq_o)
  );

  // SETTINGS
  abr_reg_settings #(
      .HasEccLog(HasEccLog),
      .HasRomCam(HasRomCam)
  ) u_settings (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_ok_i     (wr_ok),
      .acc_addr_i  (acc_addr),
      .acc_wdata_i (acc_wdata),
      .cfg_o       (cfg_o),
      .swq_o       (swq_o),
      .uc_addr_o   (uc_addr_o),
      .mem_sel_o   (mem_sel_o),
      .rep_sel_o   (rep_sel),
      .irq_enable_o(irq_enable),
      .fuse_pulse_o(fuse_pulse_o),
      .dump_index_o(dump_index_o),
      .ecc_ctrl_o  (ecc_ctrl_o),
      .ecc_sel_o   (ecc_sel_o),
      .vmin_ctrl_o (vmin_ctrl_o)
  );

  // ASSERTIONS
  // A refused access changes no setting, and the sweep's settings hold while
  // it runs.
`ifndef ABR_SYNTH
  localparam int unsigned RunCfgW = $bits(abr_run_cfg_t);
  localparam int unsigned EccCtrlW = $bits(abr_ecc_ctrl_t);
  localparam int unsigned VminCtrlW = $bits(abr_vmin_ctrl_t);
  localparam int unsigned SettingsW = RunCfgW + UcodeAddrW + MemW + RepRecW + NumCauses +
      FusePulseCyclesWidth + MemW + EccCtrlW + EccIndexW + VminCtrlW;

  logic [SettingsW-1:0] settings;

  assign settings = {
    cfg_o,
    uc_addr_o,
    mem_sel_o,
    rep_sel,
    irq_enable,
    fuse_pulse_o,
    dump_index_o,
    ecc_ctrl_o,
    ecc_sel_o,
    vmin_ctrl_o
  };
`endif

  `ABR_ASSERT(RefusedChangesNothing_A, acc_valid && acc_err |=> $stable({settings, swq_o}))
  `ABR_ASSERT(VminSettingsHeld_A, vmin_busy |=> $stable({vmin_ctrl_o, cfg_o.mem_en}))

endmodule
