// Register access decode: APB and TAP select, write checks and read data.
`include "abr_assert.svh"

module abr_reg_decode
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
    // Clock of the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // APB4
    input  logic                                    psel_i,
    input  logic                                    penable_i,
    input  logic                                    pwrite_i,
    input  logic             [        ApbAddrW-1:0] paddr_i,
    input  logic             [        ApbDataW-1:0] pwdata_i,
    input  logic             [        ApbStrbW-1:0] pstrb_i,
    output logic                                    pready_o,
    output logic             [        ApbDataW-1:0] prdata_o,
    output logic                                    pslverr_o,
    // TAP bridge
    input  logic                                    tap_req_i,
    input  logic                                    tap_we_i,
    input  logic             [        ApbAddrW-1:0] tap_addr_i,
    input  logic             [        ApbDataW-1:0] tap_wdata_i,
    output logic                                    tap_done_o,
    output logic             [        ApbDataW-1:0] tap_rdata_o,
    output logic                                    tap_err_o,
    // Access to the register state
    output logic                                    acc_valid_o,
    output logic                                    acc_write_o,
    output logic             [        RegAddrW-1:0] acc_addr_o,
    output logic             [        ApbDataW-1:0] acc_wdata_o,
    output logic                                    acc_err_o,
    output logic                                    wr_ok_o,
    // Settings
    /* verilator lint_off UNUSEDSIGNAL */  // the logical flag is no register field
    input  abr_run_cfg_t                            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    swq_i,
    input  logic             [      UcodeAddrW-1:0] uc_addr_i,
    input  logic             [            MemW-1:0] mem_sel_i,
    input  abr_rep_rec_t                            rep_sel_i,
    input  logic             [IrqEnableEnWidth-1:0] irq_enable_i,
    input  logic             [     CycleCountW-1:0] fuse_pulse_i,
    input  logic             [            MemW-1:0] dump_index_i,
    input  abr_ecc_ctrl_t                           ecc_ctrl_i,
    input  logic             [       EccIndexW-1:0] ecc_sel_i,
    input  abr_vmin_ctrl_t                          vmin_ctrl_i,
    // Start gating and command state
    input  logic                                    run_busy_i,
    input  logic                                    vmin_busy_i,
    input  logic                                    open_i,
    input  logic                                    prog_open_i,
    input  logic                                    ist_open_i,
    input  logic                                    nominal_i,
    input  logic                                    rec_busy_i,
    input  logic                                    rep_refused_i,
    input  logic                                    rep_valid_i,
    input  logic                                    rep_en_i,
    input  logic                                    rep_fused_i,
    input  logic             [          BlockW-1:0] rep_block_i,
    input  logic             [         LogRowW-1:0] rep_addr_i,
    input  logic             [IrqEnableEnWidth-1:0] irq_status_i,
    input  logic                                    fuse_refused_i,
    // Run status
    input  logic                                    stopped_i,
    input  logic             [         NumMems-1:0] done_i,
    input  logic             [         NumMems-1:0] fail_i,
    input  abr_mem_info_t                           mem_info_i,
    input  logic             [     CycleCountW-1:0] analysis_cycles_i,
    input  abr_elem_t                               uc_rdata_i,
    // Subsystem state
    input  logic                                    loaded_i,
    input  logic                                    ready_i,
    input  logic                                    qreq_i,
    input  logic                                    qack_i,
    input  logic             [     CycleCountW-1:0] powerup_cycles_i,
    input  logic                                    chain_busy_i,
    input  logic                                    fuse_busy_i,
    // Self-test sequencer
    input  abr_ist_status_t                         ist_status_i,
    // Bitmap dump
    output logic                                    dump_pop_o,
    input  abr_dump_rec_t                           dump_head_i,
    input  logic             [      DumpLevelW-1:0] dump_level_i,
    input  logic                                    dump_busy_i,
    // Fuse controller
    input  logic                                    fuse_full_i,
    input  logic                                    fuse_retry_i,
    input  logic                                    fuse_vfail_i,
    input  logic             [      FuseCountW-1:0] fuse_append_i,
    input  logic             [      FuseCountW-1:0] fuse_records_i,
    // Repair chain
    output logic                                    chain_data_rd_o,
    input  logic             [      ChainWordW-1:0] chain_data_i,
    input  logic                                    chain_word_i,
    input  logic                                    chain_loading_i,
    input  logic                                    chain_failed_i,
    // ECC log
    input  abr_ecc_entry_t                          ecc_entry_i,
    input  logic             [    EccMemSpareW-1:0] ecc_mem_spares_i,
    input  abr_ecc_status_t                         ecc_status_i,
    // Vmin sweep
    /* verilator lint_off UNUSEDSIGNAL */  // busy arrives with the start pulse as vmin_busy_i
    input  abr_vmin_status_t                        vmin_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  abr_vmin_entry_t                         vmin_entry_i,
    // ROM and CAM tests
    input  logic             [      NumRcInsts-1:0] rc_done_i,
    input  logic             [      NumRcInsts-1:0] rc_fail_i,
    input  logic                                    rc_busy_i,
    input  abr_rc_first_t                           rc_first_i,
    input  logic             [        RcCountW-1:0] rc_count_i,
    input  logic             [           MisrW-1:0] rc_sig_i,
    input  logic                                    rc_sig_valid_i,
    input  logic                                    rc_sig_rom_i
);

  localparam bit SelftestOn = HasSelftest;
  localparam bit FuseProgOn = HasFuseProg;
  localparam bit DumpOn = HasDump;
  localparam bit EccOn = HasEccLog;
  localparam bit VminOn = HasVmin;
  localparam bit RomCamOn = HasRomCam;

  localparam int unsigned NumCauses = IrqEnableEnWidth;
  localparam int unsigned EccCmdBits = 4;

  function automatic logic [ApbDataW-1:0] field(input logic [ApbDataW-1:0] data,
                                                input int unsigned lsb, input int unsigned width);
    return (data >> lsb) & ((32'd1 << width) - 32'd1);
  endfunction

  function automatic logic outside(input logic [ApbDataW-1:0] data, input int unsigned lsb,
                                   input int unsigned width, input int unsigned min,
                                   input int unsigned max);
    logic [ApbDataW-1:0] value;
    value = field(data, lsb, width);
    return value < min || value > max;
  endfunction

  // ACCESS SELECT
  // The bridge holds a TAP request and its fields until they are answered. The
  // request is served in its first cycle unless an APB access phase takes that
  // cycle, and then in the next one, which can never be another access phase.
  logic                apb_access;
  logic                tap_take;
  logic                acc_valid;
  logic                acc_write;
  logic [RegAddrW-1:0] acc_addr;
  logic [ApbDataW-1:0] acc_wdata;
  logic                acc_strobes;

  assign apb_access = psel_i & penable_i;
  assign tap_take   = tap_req_i & ~apb_access;
  assign acc_valid  = apb_access | tap_take;

  always_comb begin
    if (apb_access) begin
      acc_write   = pwrite_i;
      acc_addr    = paddr_i;
      acc_wdata   = pwdata_i;
      acc_strobes = &pstrb_i;
    end else begin
      acc_write   = tap_we_i;
      acc_addr    = tap_addr_i;
      acc_wdata   = tap_wdata_i;
      acc_strobes = 1'b1;
    end
  end

  // DECODE, READ DATA AND REFUSALS
  logic [ApbDataW-1:0] rdata;
  logic                mapped;
  logic [ApbDataW-1:0] wr_mask;
  logic                refuse;
  logic                acc_err;
  logic                wr_ok;

  always_comb begin
    rdata   = '0;
    mapped  = 1'b1;
    wr_mask = '0;
    refuse  = 1'b0;
    unique case (acc_addr)
      IdAddr: rdata = IdReset;
      FeatureAddr: begin
        rdata                                     = FeatureReset;
        rdata[FeatureLanesLsb+:FeatureLanesWidth] = FeatureLanesWidth'(NumLanes);
        rdata[FeatureSelftestLsb]                 = SelftestOn;
        rdata[FeatureFuseProgLsb]                 = FuseProgOn;
        rdata[FeatureDumpLsb]                     = DumpOn;
        rdata[FeatureEccLsb]                      = EccOn;
        rdata[FeatureVminLsb]                     = VminOn;
        rdata[FeatureRomcamLsb]                   = RomCamOn;
      end
      CmdAddr: begin
        wr_mask = CmdWrMask;
        refuse  = acc_wdata[CmdStartLsb] & (acc_wdata[CmdStopLsb] | ~open_i | ~nominal_i);
      end
      CtrlAddr: begin
        rdata[CtrlModeLsb+:CtrlModeWidth] = cfg_i.mode;
        rdata[CtrlPassesLsb+:CtrlPassesWidth] = cfg_i.passes;
        rdata[CtrlSwqLsb] = swq_i;
        wr_mask = CtrlWrMask;
        refuse = outside(acc_wdata, CtrlModeLsb, CtrlModeWidth, CtrlModeMin, CtrlModeMax) |
            outside(acc_wdata, CtrlPassesLsb, CtrlPassesWidth, CtrlPassesMin, CtrlPassesMax);
      end
      StatusAddr: begin
        rdata[StatusBusyLsb]    = run_busy_i;
        rdata[StatusLoadedLsb]  = loaded_i;
        rdata[StatusReadyLsb]   = ready_i;
        rdata[StatusQreqLsb]    = qreq_i;
        rdata[StatusQackLsb]    = qack_i;
        rdata[StatusOpenLsb]    = open_i;
        rdata[StatusRecBusyLsb] = rec_busy_i;
        rdata[StatusStoppedLsb] = stopped_i;
      end
      BudgetAddr: begin
        rdata[BudgetMemsLsb+:BudgetMemsWidth] = cfg_i.budget;
        wr_mask = BudgetWrMask;
        refuse = outside(acc_wdata, BudgetMemsLsb, BudgetMemsWidth, BudgetMemsMin, BudgetMemsMax);
      end
      AlgoAddr: begin
        rdata[AlgoSelLsb+:AlgoSelWidth] = cfg_i.algo;
        wr_mask = AlgoWrMask;
        refuse = outside(acc_wdata, AlgoSelLsb, AlgoSelWidth, AlgoSelMin, AlgoSelMax);
      end
      RunoptAddr: begin
        rdata[RunoptFastColLsb] = cfg_i.fast_col;
        rdata[RunoptComplementLsb] = cfg_i.complement;
        rdata[RunoptBgLsb+:RunoptBgWidth] = cfg_i.bg_mask;
        wr_mask = RunoptWrMask;
        refuse = outside(acc_wdata, RunoptBgLsb, RunoptBgWidth, RunoptBgMin, RunoptBgMax);
      end
      RetentionAddr: begin
        rdata[RetentionCyclesLsb+:RetentionCyclesWidth] = cfg_i.retention;
        wr_mask                                         = RetentionWrMask;
      end
      UcAddrAddr: begin
        rdata[UcAddrAddrLsb+:UcAddrAddrWidth] = uc_addr_i;
        wr_mask                               = UcAddrWrMask;
      end
      UcDataAddr: begin
        rdata[UcDataLastLsb]                      = uc_rdata_i.last;
        rdata[UcDataPauseLsb]                     = uc_rdata_i.pause;
        rdata[UcDataChkLsb]                       = uc_rdata_i.chk;
        rdata[UcDataDirLsb+:UcDataDirWidth]       = uc_rdata_i.dir;
        rdata[UcDataNumOpsLsb+:UcDataNumOpsWidth] = uc_rdata_i.num_ops;
        rdata[UcDataOpsLsb+:UcDataOpsWidth]       = uc_rdata_i.ops;
        wr_mask                                   = UcDataWrMask;
        refuse                                    = run_busy_i;
      end
      MemEn0Addr: begin
        rdata[MemEn0EnLsb+:MemEn0EnWidth] = cfg_i.mem_en[MemEn0EnWidth-1:0];
        wr_mask                           = MemEn0WrMask;
        refuse                            = vmin_busy_i;
      end
      MemEn1Addr: begin
        rdata[MemEn1EnLsb+:MemEn1EnWidth] = cfg_i.mem_en[NumMems-1-:MemEn1EnWidth];
        wr_mask                           = MemEn1WrMask;
        refuse                            = vmin_busy_i;
      end
      Done0Addr: rdata[Done0DoneLsb+:Done0DoneWidth] = done_i[Done0DoneWidth-1:0];
      Done1Addr: rdata[Done1DoneLsb+:Done1DoneWidth] = done_i[NumMems-1-:Done1DoneWidth];
      Fail0Addr: rdata[Fail0FailLsb+:Fail0FailWidth] = fail_i[Fail0FailWidth-1:0];
      Fail1Addr: rdata[Fail1FailLsb+:Fail1FailWidth] = fail_i[NumMems-1-:Fail1FailWidth];
      MemSelAddr: begin
        rdata[MemSelIndexLsb+:MemSelIndexWidth] = mem_sel_i;
        wr_mask = MemSelWrMask;
        refuse =
            outside(acc_wdata, MemSelIndexLsb, MemSelIndexWidth, MemSelIndexMin, MemSelIndexMax);
      end
      MemStatusAddr: begin
        rdata[MemStatusStateLsb+:MemStatusStateWidth]     = mem_info_i.state;
        rdata[MemStatusEarlyLsb]                          = mem_info_i.early;
        rdata[MemStatusPassesLsb+:MemStatusPassesWidth]   = mem_info_i.passes;
        rdata[MemStatusNewRowsLsb+:MemStatusNewRowsWidth] = mem_info_i.new_rows;
        rdata[MemStatusNewColsLsb+:MemStatusNewColsWidth] = mem_info_i.new_cols;
      end
      RepWrAddr: begin
        wr_mask = RepWrWrMask;
        refuse  = ~open_i;
      end
      RepSelAddr: begin
        rdata[RepSelRecLsb+:RepSelRecWidth] = rep_sel_i;
        wr_mask                             = RepSelWrMask;
        refuse                              = ~open_i;
      end
      RepStatusAddr: begin
        rdata[RepStatusBusyLsb]                       = rec_busy_i;
        rdata[RepStatusRefusedLsb]                    = rep_refused_i;
        rdata[RepStatusValidLsb]                      = rep_valid_i;
        rdata[RepStatusEnLsb]                         = rep_en_i;
        rdata[RepStatusFusedLsb]                      = rep_fused_i;
        rdata[RepStatusBlockLsb+:RepStatusBlockWidth] = rep_block_i;
        rdata[RepStatusAddrLsb+:RepStatusAddrWidth]   = rep_addr_i;
      end
      IrqStatusAddr: begin
        rdata[NumCauses-1:0] = irq_status_i;
        wr_mask              = IrqStatusWrMask;
      end
      IrqEnableAddr: begin
        rdata[IrqEnableEnLsb+:IrqEnableEnWidth] = irq_enable_i;
        wr_mask                                 = IrqEnableWrMask;
      end
      PowerupCyclesAddr: rdata[PowerupCyclesCyclesLsb+:PowerupCyclesCyclesWidth] = powerup_cycles_i;
      AnalysisCyclesAddr:
      rdata[AnalysisCyclesCyclesLsb+:AnalysisCyclesCyclesWidth] = analysis_cycles_i;
      FuseCtrlAddr: begin
        wr_mask = FuseCtrlWrMask;
        refuse  = ~FuseProgOn | (acc_wdata[FuseCtrlProgramLsb] & ~prog_open_i);
      end
      FuseStatusAddr: begin
        rdata[FuseStatusBusyLsb]                            = fuse_busy_i;
        rdata[FuseStatusVerifyFailLsb]                      = fuse_vfail_i;
        rdata[FuseStatusFullLsb]                            = fuse_full_i;
        rdata[FuseStatusHeaderRetryLsb]                     = fuse_retry_i;
        rdata[FuseStatusRefusedLsb]                         = fuse_refused_i;
        rdata[FuseStatusAppendLsb+:FuseStatusAppendWidth]   = fuse_append_i;
        rdata[FuseStatusRecordsLsb+:FuseStatusRecordsWidth] = fuse_records_i;
      end
      FusePulseAddr: begin
        rdata[FusePulseCyclesLsb+:FusePulseCyclesWidth] = fuse_pulse_i;
        wr_mask = FusePulseWrMask;
        refuse = outside(
          acc_wdata,
          FusePulseCyclesLsb,
          FusePulseCyclesWidth,
          FusePulseCyclesMin,
          FusePulseCyclesMax
        );
      end
      ChainCtrlAddr: begin
        wr_mask = ChainCtrlWrMask;
        refuse  = (acc_wdata[ChainCtrlReadLsb] | acc_wdata[ChainCtrlLoadLsb]) &
            (~open_i | (acc_wdata[ChainCtrlReadLsb] & acc_wdata[ChainCtrlLoadLsb]));
      end
      // Only a readout word reads back, so nothing else leaks through the port
      ChainDataAddr: begin
        if (chain_word_i && !chain_loading_i) rdata = chain_data_i;
        wr_mask = ChainDataWrMask;
        refuse  = ~(chain_word_i & chain_loading_i);
      end
      ChainStatusAddr: begin
        rdata[ChainStatusBusyLsb]   = chain_busy_i;
        rdata[ChainStatusFailedLsb] = chain_failed_i;
        rdata[ChainStatusWordLsb]   = chain_word_i;
      end
      DumpCtrlAddr: begin
        rdata[DumpCtrlIndexLsb+:DumpCtrlIndexWidth] = dump_index_i;
        wr_mask = DumpCtrlWrMask;
        refuse = ~DumpOn | run_busy_i | (acc_wdata[DumpCtrlStartLsb] & (~open_i | ~nominal_i)) | outside(
            acc_wdata, DumpCtrlIndexLsb, DumpCtrlIndexWidth, DumpCtrlIndexMin, DumpCtrlIndexMax);
      end
      DumpDataAddr: begin
        if (DumpOn && dump_level_i != '0) begin
          rdata[DumpDataValidLsb]                 = 1'b1;
          rdata[DumpDataTestLsb]                  = dump_head_i.test;
          rdata[DumpDataMultiLsb]                 = dump_head_i.multi;
          rdata[DumpDataColLsb+:DumpDataColWidth] = dump_head_i.col;
          rdata[DumpDataRowLsb+:DumpDataRowWidth] = dump_head_i.row;
          rdata[DumpDataHiLsb+:DumpDataHiWidth]   = dump_head_i.hi;
          rdata[DumpDataLoLsb+:DumpDataLoWidth]   = dump_head_i.lo;
        end
      end
      DumpStatusAddr: begin
        if (DumpOn) begin
          rdata[DumpStatusLevelLsb+:DumpLevelW] = dump_level_i;
          rdata[DumpStatusBusyLsb]              = dump_busy_i;
        end
      end
      IstCtrlAddr: begin
        wr_mask = IstCtrlWrMask;
        refuse  = ~SelftestOn | (acc_wdata[IstCtrlStartLsb] & (~ist_open_i | ~nominal_i));
      end
      IstStatusAddr: begin
        if (SelftestOn) begin
          rdata[IstStatusBusyLsb]         = ist_status_i.busy;
          rdata[IstStatusSelftestDoneLsb] = ist_status_i.selftest_done;
          rdata[IstStatusSelftestFailLsb] = ist_status_i.selftest_fail;
          rdata[IstStatusDoneLsb]         = ist_status_i.done;
          rdata[IstStatusTimeoutLsb]      = ist_status_i.timeout;
          rdata[IstStatusStoppedLsb]      = ist_status_i.stopped;
          rdata[IstStatusFailLsb]         = ist_status_i.fail;
        end
      end
      EccCtrlAddr: begin
        rdata[EccCtrlLogEnLsb] = ecc_ctrl_i.log_en;
        rdata[EccCtrlAutoLsb] = ecc_ctrl_i.auto_repair;
        rdata[EccCtrlThresholdLsb+:EccCtrlThresholdWidth] = ecc_ctrl_i.threshold;
        wr_mask = EccCtrlWrMask;
        refuse = ~EccOn | outside(
          acc_wdata,
          EccCtrlThresholdLsb,
          EccCtrlThresholdWidth,
          EccCtrlThresholdMin,
          EccCtrlThresholdMax
        );
      end
      EccCmdAddr: begin
        wr_mask = EccCmdWrMask;
        // More than one command bit: a bit stays set after the lowest is cleared
        refuse  = ~EccOn |
            (|(acc_wdata[EccCmdBits-1:0] & (acc_wdata[EccCmdBits-1:0] - EccCmdBits'(1))));
      end
      EccStatusAddr: begin
        if (EccOn) begin
          rdata[EccStatusBusyLsb]                       = ecc_status_i.busy;
          rdata[EccStatusDueLsb]                        = ecc_status_i.due;
          rdata[EccStatusHeldLsb]                       = ecc_status_i.held;
          rdata[EccStatusPendingLsb]                    = ecc_status_i.pending;
          rdata[EccStatusStepLsb+:EccStatusStepWidth]   = ecc_status_i.step;
          rdata[EccStatusGroupLsb+:EccStatusGroupWidth] = ecc_status_i.group;
        end
      end
      EccCount0Addr: begin
        if (EccOn) begin
          rdata[EccCount0TakenLsb+:EccCount0TakenWidth]     = ecc_status_i.taken;
          rdata[EccCount0DroppedLsb+:EccCount0DroppedWidth] = ecc_status_i.dropped;
        end
      end
      EccCount1Addr: begin
        if (EccOn) begin
          rdata[EccCount1ConfirmedLsb+:EccCount1ConfirmedWidth] = ecc_status_i.confirmed;
          rdata[EccCount1RepairsLsb+:EccCount1RepairsWidth]     = ecc_status_i.repairs;
          rdata[EccCount1UnrepLsb+:EccCount1UnrepWidth]         = ecc_status_i.unrep;
        end
      end
      EccSelAddr: begin
        rdata[EccSelIndexLsb+:EccSelIndexWidth] = ecc_sel_i;
        wr_mask                                 = EccSelWrMask;
      end
      EccEntry0Addr: begin
        if (EccOn) begin
          rdata[EccEntry0StateLsb+:EccEntry0StateWidth] = ecc_entry_i.state;
          rdata[EccEntry0KindLsb+:EccEntry0KindWidth]   = ecc_entry_i.slot.kind;
          rdata[EccEntry0CountLsb+:EccEntry0CountWidth] = ecc_entry_i.slot.count;
          rdata[EccEntry0MemLsb+:EccEntry0MemWidth]     = ecc_entry_i.slot.mem;
        end
      end
      EccEntry1Addr: begin
        if (EccOn) begin
          rdata[EccEntry1AddrLsb+:EccEntry1AddrWidth] = ecc_entry_i.slot.addr;
          rdata[EccEntry1BitLsb+:EccEntry1BitWidth]   = ecc_entry_i.slot.bit_pos;
        end
      end
      EccMemAddr: begin
        if (EccOn) rdata[EccMemSparesLsb+:EccMemSparesWidth] = ecc_mem_spares_i;
      end
      // Limits are those of the written word, so a refused write changes no field
      VminCtrlAddr: begin
        if (VminOn) begin
          rdata[VminCtrlFirstLsb+:VminCtrlFirstWidth]     = vmin_ctrl_i.first;
          rdata[VminCtrlLastLsb+:VminCtrlLastWidth]       = vmin_ctrl_i.last;
          rdata[VminCtrlStepLsb+:VminCtrlStepWidth]       = vmin_ctrl_i.step;
          rdata[VminCtrlTimeoutLsb+:VminCtrlTimeoutWidth] = vmin_ctrl_i.timeout;
        end
        wr_mask = VminCtrlWrMask;
        refuse = ~VminOn | vmin_busy_i | outside(
          acc_wdata, VminCtrlStepLsb, VminCtrlStepWidth, VminCtrlStepMin, VminCtrlStepMax
        ) | outside(
          acc_wdata,
          VminCtrlTimeoutLsb,
          VminCtrlTimeoutWidth,
          VminCtrlTimeoutMin,
          VminCtrlTimeoutMax
        ) | (acc_wdata[VminCtrlLastLsb+:VminCtrlLastWidth] >
             acc_wdata[VminCtrlFirstLsb+:VminCtrlFirstWidth]) |
            (acc_wdata[VminCtrlStartLsb] & (~open_i | ~nominal_i));
      end
      VminStatusAddr: begin
        if (VminOn) begin
          rdata[VminStatusBusyLsb]                            = vmin_busy_i;
          rdata[VminStatusNominalLsb]                         = vmin_status_i.nominal;
          rdata[VminStatusStepLsb+:VminStatusStepWidth]       = vmin_status_i.step;
          rdata[VminStatusOutcomeLsb+:VminStatusOutcomeWidth] = vmin_status_i.outcome;
          rdata[VminStatusLevelLsb+:VminStatusLevelWidth]     = vmin_status_i.level;
          rdata[VminStatusCountLsb+:VminStatusCountWidth]     = vmin_status_i.count;
        end
      end
      VminLogAddr: begin
        if (VminOn) begin
          rdata[VminLogStateLsb+:VminLogStateWidth] = vmin_entry_i.state;
          rdata[VminLogLevelLsb+:VminLogLevelWidth] = vmin_entry_i.level;
        end
      end
      RcEnAddr: begin
        if (RomCamOn) rdata[RcEnEnLsb+:RcEnEnWidth] = cfg_i.rc_en;
        wr_mask = RcEnWrMask;
        refuse  = ~RomCamOn;
      end
      RcStatusAddr: begin
        if (RomCamOn) begin
          rdata[RcStatusDoneLsb+:RcStatusDoneWidth] = rc_done_i;
          rdata[RcStatusFailLsb+:RcStatusFailWidth] = rc_fail_i;
          rdata[RcStatusBusyLsb]                    = rc_busy_i;
          rdata[RcStatusSigValidLsb]                = rc_sig_valid_i;
          // The index reads zero with the signature while the flag is clear
          rdata[RcStatusSigRomLsb]                  = rc_sig_valid_i && rc_sig_rom_i;
        end
      end
      RcFirstAddr: begin
        if (RomCamOn) begin
          rdata[RcFirstInstLsb+:RcFirstInstWidth]   = rc_first_i.inst;
          rdata[RcFirstPhaseLsb+:RcFirstPhaseWidth] = rc_first_i.phase;
          rdata[RcFirstElemLsb+:RcFirstElemWidth]   = rc_first_i.elem;
          rdata[RcFirstIndexLsb+:RcFirstIndexWidth] = rc_first_i.index;
          rdata[RcFirstPosLsb+:RcFirstPosWidth]     = rc_first_i.pos;
          rdata[RcFirstValidLsb]                    = rc_first_i.valid;
        end
      end
      RcCountAddr: begin
        if (RomCamOn) rdata[RcCountCountLsb+:RcCountCountWidth] = rc_count_i;
      end
      // The unit leaves its signature register as it is, so the valid flag gates it
      RcSig0Addr: begin
        if (RomCamOn && rc_sig_valid_i)
          rdata[RcSig0SigLsb+:RcSig0SigWidth] = rc_sig_i[RcSig0SigWidth-1:0];
      end
      RcSig1Addr: begin
        if (RomCamOn && rc_sig_valid_i)
          rdata[RcSig1SigLsb+:RcSig1SigWidth] = rc_sig_i[MisrW-1-:RcSig1SigWidth];
      end
      default: mapped = 1'b0;
    endcase
  end

  // A write needs all strobes and a writable register. An unaligned address
  // never matches the table, so it lands in the unmapped case.
  assign acc_err = ~mapped | (acc_write & (~acc_strobes | wr_mask == '0 | refuse));
  assign wr_ok = acc_valid & acc_write & ~acc_err;

  // READ STROBES
  // A read of DUMP_DATA removes the word it returns, and one of an empty FIFO
  // removes nothing.
  assign chain_data_rd_o = acc_valid & ~acc_write & acc_addr == ChainDataAddr;
  assign dump_pop_o = DumpOn && acc_valid && !acc_write && acc_addr == DumpDataAddr &&
      dump_level_i != '0;

  // OUTPUTS
  assign acc_valid_o = acc_valid;
  assign acc_write_o = acc_write;
  assign acc_addr_o = acc_addr;
  assign acc_wdata_o = acc_wdata;
  assign acc_err_o = acc_err;
  assign wr_ok_o = wr_ok;

  // The synchronized reset is itself the ready flag, so the first cycle after
  // release already serves an access without a wait state.
  assign pready_o = rst_ni;
  assign prdata_o = rdata;
  assign pslverr_o = apb_access & acc_err;
  assign tap_done_o = tap_take;
  assign tap_rdata_o = rdata;
  assign tap_err_o = acc_err;

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic                                apb_setup;
  logic [ApbAddrW+ApbDataW+ApbStrbW:0] apb_request;
  logic [         ApbAddrW+ApbDataW:0] tap_request;

  assign apb_setup   = psel_i & ~penable_i;
  assign apb_request = {pwrite_i, pstrb_i, paddr_i, pwdata_i};
  assign tap_request = {tap_we_i, tap_addr_i, tap_wdata_i};
`endif

  `ABR_ASSERT(ApbSetupThenAccess_A, apb_setup |=> apb_access)
  `ABR_ASSERT(ApbRequestStable_A, apb_setup |=> $stable(apb_request))
  `ABR_ASSERT(ApbAccessOneCycle_A, apb_access |=> !penable_i)
  `ABR_ASSERT(ApbEnableSelected_A, penable_i |-> psel_i)
  `ABR_ASSERT(TapHeldBehindApb_A, tap_req_i && apb_access |=> tap_req_i && $stable(tap_request))

endmodule
