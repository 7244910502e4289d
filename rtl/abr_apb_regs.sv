// Register block behind the APB4 slave and the TAP access port.
`include "abr_assert.svh"

module abr_apb_regs
  import abr_pkg::*;
  import abr_reg_pkg::*;
  import abr_ecc_pkg::*;
  import abr_vmin_pkg::*;
#(
    parameter int unsigned NumLanes    = 2,
    parameter bit          HasSelftest = 1'b1,
    parameter bit          HasFuseProg = 1'b1,
    parameter bit          HasDump     = 1'b1,
    parameter bit          HasEccLog   = 1'b1,
    parameter bit          HasVmin     = 1'b1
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
    output logic                                claim_o,
    output logic                                irq_o
);

  localparam bit SelftestOn = HasSelftest;
  localparam bit FuseProgOn = HasFuseProg;
  localparam bit DumpOn = HasDump;
  localparam bit EccOn = HasEccLog;
  localparam bit VminOn = HasVmin;

  localparam int unsigned NumCauses = IrqEnableEnWidth;
  localparam int unsigned NumEccCauses = $bits(abr_ecc_event_t);
  localparam int unsigned EccCmdBits = 4;
  localparam int unsigned EccStepW = $bits(abr_ecc_step_e);
  localparam int unsigned EccStateW = $bits(abr_ecc_state_e);
  localparam int unsigned EccKindW = $bits(abr_ecc_kind_e);
  localparam int unsigned VminStepW = $bits(abr_vmin_step_e);
  localparam int unsigned VminOutcomeW = $bits(abr_vmin_outcome_e);
  localparam int unsigned VminStateW = $bits(abr_vmin_state_e);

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

  // STATE
  abr_mode_e                                 mode_q;
  logic           [     CtrlPassesWidth-1:0] passes_q;
  logic                                      swq_q;
  logic           [                MemW-1:0] budget_q;
  abr_algo_e                                 algo_q;
  logic                                      fast_col_q;
  logic                                      complement_q;
  logic           [       RunoptBgWidth-1:0] bg_mask_q;
  logic           [          RetentionW-1:0] retention_q;
  logic           [          UcodeAddrW-1:0] uc_addr_q;
  logic           [             NumMems-1:0] mem_en_q;
  logic           [                MemW-1:0] mem_sel_q;
  abr_rep_rec_t                              rep_sel_q;
  abr_bus_req_t                              rep_req_q;
  logic                                      rec_busy_q;  // record sent, answer not back
  logic                                      rep_refused_q;
  logic                                      rep_valid_q;
  logic                                      rep_en_q;
  logic                                      rep_fused_q;
  logic           [              BlockW-1:0] rep_block_q;
  logic           [             LogRowW-1:0] rep_addr_q;
  logic           [           NumCauses-1:0] irq_status_q;
  logic           [           NumCauses-1:0] irq_enable_q;
  logic                                      loaded_q;
  logic           [FusePulseCyclesWidth-1:0] fuse_pulse_q;
  logic                                      fuse_refused_q;  // last program command refused
  logic                                      start_q;
  logic                                      stop_q;
  logic                                      ist_start_q;
  logic                                      dump_start_q;
  logic           [                MemW-1:0] dump_index_q;
  abr_ecc_ctrl_t                             ecc_ctrl_q;
  logic           [           EccIndexW-1:0] ecc_sel_q;
  abr_vmin_ctrl_t                            vmin_ctrl_q;
  logic                                      vmin_start_q;
  logic                                      qack_armed_q;

  // ACCESS SELECT
  // The bridge holds a TAP request and its fields until they are answered. The
  // request is served in its first cycle unless an APB access phase takes that
  // cycle, and then in the next one, which can never be another access phase.
  logic                                      apb_access;
  logic                                      tap_take;
  logic                                      acc_valid;
  logic                                      acc_write;
  logic           [            RegAddrW-1:0] acc_addr;
  logic           [            ApbDataW-1:0] acc_wdata;
  logic                                      acc_strobes;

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

  // QUIESCE ACKNOWLEDGE
  // An acknowledge still high after the request fell belongs to the quiesce
  // that is ending. It counts again only after it has been seen low, so a
  // request raised again before the home node dropped it is not granted by it.
  logic qack_armed_d;
  logic qack_ok;

  assign qack_armed_d = ~qack_i | (qack_armed_q & qreq_i);
  assign qack_ok      = qack_i & qack_armed_q;

  // OPEN AND BUSY
  // A start is counted as busy in the cycle it leaves, before the scheduler
  // answers, so a TAP access in that cycle cannot start twice.
  logic run_busy;
  logic vmin_busy;
  logic idle;
  logic quiesced;
  logic open;
  logic prog_open;
  logic ist_open;

  assign run_busy  = busy_i | start_q | ist_start_q | dump_start_q | vmin_start_q;
  assign vmin_busy = VminOn & (vmin_status_i.busy | vmin_start_q);
  assign idle      = loaded_i & ~run_busy & ~rec_busy_q & ~chain_busy_i & ~fuse_busy_i;

  // The acknowledge counts only while the request is high. Once the request
  // falls, the home node is leaving quiesce and may use the memories before
  // its acknowledge has come through the synchronizer.
  assign quiesced  = qreq_i & qack_ok;
  assign open      = idle & (~ready_i | quiesced);

  // Fuse programming leaves the memories alone, so it needs no quiesce.
  assign prog_open = idle;

  // The in-system test asks for the quiesce itself, but not while the home node
  // still acknowledges an earlier request.
  assign ist_open  = idle & (~qack_i | swq_q);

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
      end
      CmdAddr: begin
        wr_mask = CmdWrMask;
        refuse  = acc_wdata[CmdStartLsb] & (acc_wdata[CmdStopLsb] | ~open | ~nominal_i);
      end
      CtrlAddr: begin
        rdata[CtrlModeLsb+:CtrlModeWidth] = mode_q;
        rdata[CtrlPassesLsb+:CtrlPassesWidth] = passes_q;
        rdata[CtrlSwqLsb] = swq_q;
        wr_mask = CtrlWrMask;
        refuse = outside(acc_wdata, CtrlModeLsb, CtrlModeWidth, CtrlModeMin, CtrlModeMax) |
            outside(acc_wdata, CtrlPassesLsb, CtrlPassesWidth, CtrlPassesMin, CtrlPassesMax);
      end
      StatusAddr: begin
        rdata[StatusBusyLsb]    = run_busy;
        rdata[StatusLoadedLsb]  = loaded_i;
        rdata[StatusReadyLsb]   = ready_i;
        rdata[StatusQreqLsb]    = qreq_i;
        rdata[StatusQackLsb]    = qack_i;
        rdata[StatusOpenLsb]    = open;
        rdata[StatusRecBusyLsb] = rec_busy_q;
        rdata[StatusStoppedLsb] = stopped_i;
      end
      BudgetAddr: begin
        rdata[BudgetMemsLsb+:BudgetMemsWidth] = budget_q;
        wr_mask = BudgetWrMask;
        refuse = outside(acc_wdata, BudgetMemsLsb, BudgetMemsWidth, BudgetMemsMin, BudgetMemsMax);
      end
      AlgoAddr: begin
        rdata[AlgoSelLsb+:AlgoSelWidth] = algo_q;
        wr_mask = AlgoWrMask;
        refuse = outside(acc_wdata, AlgoSelLsb, AlgoSelWidth, AlgoSelMin, AlgoSelMax);
      end
      RunoptAddr: begin
        rdata[RunoptFastColLsb] = fast_col_q;
        rdata[RunoptComplementLsb] = complement_q;
        rdata[RunoptBgLsb+:RunoptBgWidth] = bg_mask_q;
        wr_mask = RunoptWrMask;
        refuse = outside(acc_wdata, RunoptBgLsb, RunoptBgWidth, RunoptBgMin, RunoptBgMax);
      end
      RetentionAddr: begin
        rdata[RetentionCyclesLsb+:RetentionCyclesWidth] = retention_q;
        wr_mask                                         = RetentionWrMask;
      end
      UcAddrAddr: begin
        rdata[UcAddrAddrLsb+:UcAddrAddrWidth] = uc_addr_q;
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
        refuse                                    = run_busy;
      end
      MemEn0Addr: begin
        rdata[MemEn0EnLsb+:MemEn0EnWidth] = mem_en_q[MemEn0EnWidth-1:0];
        wr_mask                           = MemEn0WrMask;
        refuse                            = vmin_busy;
      end
      MemEn1Addr: begin
        rdata[MemEn1EnLsb+:MemEn1EnWidth] = mem_en_q[NumMems-1-:MemEn1EnWidth];
        wr_mask                           = MemEn1WrMask;
        refuse                            = vmin_busy;
      end
      Done0Addr: rdata[Done0DoneLsb+:Done0DoneWidth] = done_i[Done0DoneWidth-1:0];
      Done1Addr: rdata[Done1DoneLsb+:Done1DoneWidth] = done_i[NumMems-1-:Done1DoneWidth];
      Fail0Addr: rdata[Fail0FailLsb+:Fail0FailWidth] = fail_i[Fail0FailWidth-1:0];
      Fail1Addr: rdata[Fail1FailLsb+:Fail1FailWidth] = fail_i[NumMems-1-:Fail1FailWidth];
      MemSelAddr: begin
        rdata[MemSelIndexLsb+:MemSelIndexWidth] = mem_sel_q;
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
        refuse  = ~open;
      end
      RepSelAddr: begin
        rdata[RepSelRecLsb+:RepSelRecWidth] = rep_sel_q;
        wr_mask                             = RepSelWrMask;
        refuse                              = ~open;
      end
      RepStatusAddr: begin
        rdata[RepStatusBusyLsb]                       = rec_busy_q;
        rdata[RepStatusRefusedLsb]                    = rep_refused_q;
        rdata[RepStatusValidLsb]                      = rep_valid_q;
        rdata[RepStatusEnLsb]                         = rep_en_q;
        rdata[RepStatusFusedLsb]                      = rep_fused_q;
        rdata[RepStatusBlockLsb+:RepStatusBlockWidth] = rep_block_q;
        rdata[RepStatusAddrLsb+:RepStatusAddrWidth]   = rep_addr_q;
      end
      IrqStatusAddr: begin
        rdata[NumCauses-1:0] = irq_status_q;
        wr_mask              = IrqStatusWrMask;
      end
      IrqEnableAddr: begin
        rdata[IrqEnableEnLsb+:IrqEnableEnWidth] = irq_enable_q;
        wr_mask                                 = IrqEnableWrMask;
      end
      PowerupCyclesAddr: rdata[PowerupCyclesCyclesLsb+:PowerupCyclesCyclesWidth] = powerup_cycles_i;
      AnalysisCyclesAddr:
      rdata[AnalysisCyclesCyclesLsb+:AnalysisCyclesCyclesWidth] = analysis_cycles_i;
      FuseCtrlAddr: begin
        wr_mask = FuseCtrlWrMask;
        refuse  = ~FuseProgOn | (acc_wdata[FuseCtrlProgramLsb] & ~prog_open);
      end
      FuseStatusAddr: begin
        rdata[FuseStatusBusyLsb]                            = fuse_busy_i;
        rdata[FuseStatusVerifyFailLsb]                      = fuse_vfail_i;
        rdata[FuseStatusFullLsb]                            = fuse_full_i;
        rdata[FuseStatusHeaderRetryLsb]                     = fuse_retry_i;
        rdata[FuseStatusRefusedLsb]                         = fuse_refused_q;
        rdata[FuseStatusAppendLsb+:FuseStatusAppendWidth]   = fuse_append_i;
        rdata[FuseStatusRecordsLsb+:FuseStatusRecordsWidth] = fuse_records_i;
      end
      FusePulseAddr: begin
        rdata[FusePulseCyclesLsb+:FusePulseCyclesWidth] = fuse_pulse_q;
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
            (~open | (acc_wdata[ChainCtrlReadLsb] & acc_wdata[ChainCtrlLoadLsb]));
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
        rdata[DumpCtrlIndexLsb+:DumpCtrlIndexWidth] = dump_index_q;
        wr_mask = DumpCtrlWrMask;
        refuse = ~DumpOn | run_busy | (acc_wdata[DumpCtrlStartLsb] & (~open | ~nominal_i)) | outside(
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
        refuse  = ~SelftestOn | (acc_wdata[IstCtrlStartLsb] & (~ist_open | ~nominal_i));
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
        rdata[EccCtrlLogEnLsb] = ecc_ctrl_q.log_en;
        rdata[EccCtrlAutoLsb] = ecc_ctrl_q.auto_repair;
        rdata[EccCtrlThresholdLsb+:EccCtrlThresholdWidth] = ecc_ctrl_q.threshold;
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
        rdata[EccSelIndexLsb+:EccSelIndexWidth] = ecc_sel_q;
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
          rdata[VminCtrlFirstLsb+:VminCtrlFirstWidth]     = vmin_ctrl_q.first;
          rdata[VminCtrlLastLsb+:VminCtrlLastWidth]       = vmin_ctrl_q.last;
          rdata[VminCtrlStepLsb+:VminCtrlStepWidth]       = vmin_ctrl_q.step;
          rdata[VminCtrlTimeoutLsb+:VminCtrlTimeoutWidth] = vmin_ctrl_q.timeout;
        end
        wr_mask = VminCtrlWrMask;
        refuse = ~VminOn | vmin_busy | outside(
          acc_wdata, VminCtrlStepLsb, VminCtrlStepWidth, VminCtrlStepMin, VminCtrlStepMax
        ) | outside(
          acc_wdata,
          VminCtrlTimeoutLsb,
          VminCtrlTimeoutWidth,
          VminCtrlTimeoutMin,
          VminCtrlTimeoutMax
        ) | (acc_wdata[VminCtrlLastLsb+:VminCtrlLastWidth] >
             acc_wdata[VminCtrlFirstLsb+:VminCtrlFirstWidth]) |
            (acc_wdata[VminCtrlStartLsb] & (~open | ~nominal_i));
      end
      VminStatusAddr: begin
        if (VminOn) begin
          rdata[VminStatusBusyLsb]                            = vmin_busy;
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
      default: mapped = 1'b0;
    endcase
  end

  // A write needs all strobes and a writable register. An unaligned address
  // never matches the table, so it lands in the unmapped case.
  assign acc_err = ~mapped | (acc_write & (~acc_strobes | wr_mask == '0 | refuse));
  assign wr_ok   = acc_valid & acc_write & ~acc_err;

  function automatic logic wr_to(input logic ok, input logic [RegAddrW-1:0] addr,
                                 input logic [RegAddrW-1:0] target);
    return ok && addr == target;
  endfunction

  // COMMANDS AND EVENTS
  logic                         start_d;
  logic                         stop_d;
  logic                         ist_start_d;
  logic                         dump_start_d;
  logic                         vmin_start_d;
  logic                         rep_send;
  abr_bus_req_t                 rep_req_d;
  logic         [NumCauses-1:0] irq_set;
  logic         [NumCauses-1:0] irq_clear;
  logic                         bus_refusal;
  logic                         prog_write;

  assign start_d = wr_to(wr_ok, acc_addr, CmdAddr) & acc_wdata[CmdStartLsb];
  assign ist_start_d = wr_to(wr_ok, acc_addr, IstCtrlAddr) & acc_wdata[IstCtrlStartLsb];
  assign dump_start_d = wr_to(wr_ok, acc_addr, DumpCtrlAddr) & acc_wdata[DumpCtrlStartLsb];
  assign vmin_start_d = wr_to(wr_ok, acc_addr, VminCtrlAddr) & acc_wdata[VminCtrlStartLsb];
  assign stop_d = wr_to(wr_ok, acc_addr, CmdAddr) & acc_wdata[CmdStopLsb] & run_busy;
  assign rep_send = wr_to(wr_ok, acc_addr, RepWrAddr) | wr_to(wr_ok, acc_addr, RepSelAddr);
  assign bus_refusal = rep_rsp_valid_i & rec_busy_q & (rep_req_q.op == BusWrite) & rep_rsp_i.refuse;

  // Any FUSE_CTRL write with PROGRAM set, from APB or the TAP, accepted or not
  assign prog_write = wr_to(
      acc_valid & acc_write, acc_addr, FuseCtrlAddr
  ) & acc_wdata[FuseCtrlProgramLsb];

  always_comb begin
    rep_req_d       = rep_req_q;
    rep_req_d.valid = rep_req_q.valid & ~rep_gnt_i;
    if (rep_send) begin
      rep_req_d.valid = 1'b1;
      if (acc_addr == RepSelAddr) begin
        rep_req_d.op  = BusQuery;
        rep_req_d.rec = abr_rep_rec_t'(acc_wdata[RepSelRecLsb+:RepSelRecWidth]);
      end else begin
        rep_req_d.op  = BusWrite;
        rep_req_d.rec = abr_rep_rec_t'(acc_wdata[RepWrRecLsb+:RepWrRecWidth]);
      end
    end
  end

  always_comb begin
    irq_set                      = '0;
    irq_set[IrqStatusDoneLsb]    = run_done_i;
    irq_set[IrqStatusRefusedLsb] = bus_refusal;
    irq_set[IrqStatusUnrepLsb]   = unrep_i;
    irq_set[IrqStatusLoadedLsb]  = loaded_i & ~loaded_q;
    if (EccOn) irq_set[IrqStatusEccConfirmedLsb+:NumEccCauses] = ecc_event_i;
    irq_set[IrqStatusVminDoneLsb] = VminOn & vmin_done_i;
    irq_clear                     = '0;
    if (wr_to(wr_ok, acc_addr, IrqStatusAddr)) begin
      irq_clear = acc_wdata[NumCauses-1:0] & IrqStatusClrMask[NumCauses-1:0];
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= abr_mode_e'(CtrlReset[CtrlModeLsb+:CtrlModeWidth]);
      passes_q <= CtrlReset[CtrlPassesLsb+:CtrlPassesWidth];
      swq_q <= CtrlReset[CtrlSwqLsb];
      budget_q <= BudgetReset[BudgetMemsLsb+:BudgetMemsWidth];
      algo_q <= abr_algo_e'(AlgoReset[AlgoSelLsb+:AlgoSelWidth]);
      fast_col_q <= RunoptReset[RunoptFastColLsb];
      complement_q <= RunoptReset[RunoptComplementLsb];
      bg_mask_q <= RunoptReset[RunoptBgLsb+:RunoptBgWidth];
      retention_q <= RetentionReset[RetentionCyclesLsb+:RetentionCyclesWidth];
      uc_addr_q <= UcAddrReset[UcAddrAddrLsb+:UcAddrAddrWidth];
      mem_en_q <= {
        MemEn1Reset[MemEn1EnLsb+:MemEn1EnWidth], MemEn0Reset[MemEn0EnLsb+:MemEn0EnWidth]
      };
      mem_sel_q <= MemSelReset[MemSelIndexLsb+:MemSelIndexWidth];
      rep_sel_q <= abr_rep_rec_t'(RepSelReset[RepSelRecLsb+:RepSelRecWidth]);
      rep_req_q <= '0;
      rec_busy_q <= 1'b0;
      rep_refused_q <= RepStatusReset[RepStatusRefusedLsb];
      rep_valid_q <= RepStatusReset[RepStatusValidLsb];
      rep_en_q <= RepStatusReset[RepStatusEnLsb];
      rep_fused_q <= RepStatusReset[RepStatusFusedLsb];
      rep_block_q <= RepStatusReset[RepStatusBlockLsb+:RepStatusBlockWidth];
      rep_addr_q <= RepStatusReset[RepStatusAddrLsb+:RepStatusAddrWidth];
      irq_status_q <= IrqStatusReset[NumCauses-1:0];
      irq_enable_q <= IrqEnableReset[IrqEnableEnLsb+:IrqEnableEnWidth];
      loaded_q <= 1'b0;
      fuse_pulse_q <= FusePulseReset[FusePulseCyclesLsb+:FusePulseCyclesWidth];
      fuse_refused_q <= FuseStatusReset[FuseStatusRefusedLsb];
      start_q <= 1'b0;
      stop_q <= 1'b0;
      ist_start_q <= 1'b0;
      dump_start_q <= 1'b0;
      dump_index_q <= DumpCtrlReset[DumpCtrlIndexLsb+:DumpCtrlIndexWidth];
      ecc_ctrl_q.log_en <= EccCtrlReset[EccCtrlLogEnLsb];
      ecc_ctrl_q.auto_repair <= EccCtrlReset[EccCtrlAutoLsb];
      ecc_ctrl_q.threshold <= EccCtrlReset[EccCtrlThresholdLsb+:EccCtrlThresholdWidth];
      ecc_sel_q <= EccSelReset[EccSelIndexLsb+:EccSelIndexWidth];
      vmin_ctrl_q.first <= VminCtrlReset[VminCtrlFirstLsb+:VminCtrlFirstWidth];
      vmin_ctrl_q.last <= VminCtrlReset[VminCtrlLastLsb+:VminCtrlLastWidth];
      vmin_ctrl_q.step <= VminCtrlReset[VminCtrlStepLsb+:VminCtrlStepWidth];
      vmin_ctrl_q.timeout <= VminCtrlReset[VminCtrlTimeoutLsb+:VminCtrlTimeoutWidth];
      vmin_start_q <= 1'b0;
      qack_armed_q <= 1'b0;
    end else begin
      start_q      <= start_d;
      stop_q       <= stop_d;
      ist_start_q  <= ist_start_d;
      dump_start_q <= dump_start_d;
      vmin_start_q <= vmin_start_d;
      qack_armed_q <= qack_armed_d;
      loaded_q     <= loaded_i;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      rep_req_q    <= rep_req_d;

      // Record in flight and its answer
      if (rep_send) begin
        rec_busy_q    <= 1'b1;
        rep_refused_q <= 1'b0;
        rep_valid_q   <= 1'b0;
        rep_en_q      <= 1'b0;
        rep_fused_q   <= 1'b0;
        rep_block_q   <= '0;
        rep_addr_q    <= '0;
      end else if (rep_rsp_valid_i && rec_busy_q) begin
        rec_busy_q <= 1'b0;
        if (rep_req_q.op == BusWrite) begin
          rep_refused_q <= rep_rsp_i.refuse;
        end else if (!rep_rsp_i.refuse) begin
          rep_valid_q <= 1'b1;
          rep_en_q    <= rep_rsp_i.en;
          // The fused flag of a free spare carries no meaning
          rep_fused_q <= rep_rsp_i.en & rep_rsp_i.fused;
          rep_block_q <= rep_rsp_i.block;
          rep_addr_q  <= rep_rsp_i.addr;
        end
      end

      // Program command refused or accepted
      if (prog_write) begin
        fuse_refused_q <= acc_err;
      end

      // Settings
      if (wr_to(wr_ok, acc_addr, CtrlAddr)) begin
        mode_q   <= abr_mode_e'(acc_wdata[CtrlModeLsb+:CtrlModeWidth]);
        passes_q <= acc_wdata[CtrlPassesLsb+:CtrlPassesWidth];
        swq_q    <= acc_wdata[CtrlSwqLsb];
      end
      if (wr_to(wr_ok, acc_addr, BudgetAddr)) begin
        budget_q <= acc_wdata[BudgetMemsLsb+:BudgetMemsWidth];
      end
      if (wr_to(wr_ok, acc_addr, AlgoAddr)) begin
        algo_q <= abr_algo_e'(acc_wdata[AlgoSelLsb+:AlgoSelWidth]);
      end
      if (wr_to(wr_ok, acc_addr, RunoptAddr)) begin
        fast_col_q   <= acc_wdata[RunoptFastColLsb];
        complement_q <= acc_wdata[RunoptComplementLsb];
        bg_mask_q    <= acc_wdata[RunoptBgLsb+:RunoptBgWidth];
      end
      if (wr_to(wr_ok, acc_addr, RetentionAddr)) begin
        retention_q <= acc_wdata[RetentionCyclesLsb+:RetentionCyclesWidth];
      end
      if (wr_to(wr_ok, acc_addr, UcAddrAddr)) begin
        uc_addr_q <= acc_wdata[UcAddrAddrLsb+:UcAddrAddrWidth];
      end
      if (wr_to(wr_ok, acc_addr, MemEn0Addr)) begin
        mem_en_q[MemEn0EnWidth-1:0] <= acc_wdata[MemEn0EnLsb+:MemEn0EnWidth];
      end
      if (wr_to(wr_ok, acc_addr, MemEn1Addr)) begin
        mem_en_q[NumMems-1-:MemEn1EnWidth] <= acc_wdata[MemEn1EnLsb+:MemEn1EnWidth];
      end
      if (wr_to(wr_ok, acc_addr, MemSelAddr)) begin
        mem_sel_q <= acc_wdata[MemSelIndexLsb+:MemSelIndexWidth];
      end
      if (wr_to(wr_ok, acc_addr, RepSelAddr)) begin
        rep_sel_q <= abr_rep_rec_t'(acc_wdata[RepSelRecLsb+:RepSelRecWidth]);
      end
      if (wr_to(wr_ok, acc_addr, IrqEnableAddr)) begin
        irq_enable_q <= acc_wdata[IrqEnableEnLsb+:IrqEnableEnWidth];
      end
      if (wr_to(wr_ok, acc_addr, FusePulseAddr)) begin
        fuse_pulse_q <= acc_wdata[FusePulseCyclesLsb+:FusePulseCyclesWidth];
      end
      if (wr_to(wr_ok, acc_addr, DumpCtrlAddr)) begin
        dump_index_q <= acc_wdata[DumpCtrlIndexLsb+:DumpCtrlIndexWidth];
      end
      if (wr_to(wr_ok, acc_addr, EccCtrlAddr)) begin
        ecc_ctrl_q.log_en      <= acc_wdata[EccCtrlLogEnLsb];
        ecc_ctrl_q.auto_repair <= acc_wdata[EccCtrlAutoLsb];
        ecc_ctrl_q.threshold   <= acc_wdata[EccCtrlThresholdLsb+:EccCtrlThresholdWidth];
      end
      // Without the log the index is accepted and kept nowhere
      if (EccOn && wr_to(wr_ok, acc_addr, EccSelAddr)) begin
        ecc_sel_q <= acc_wdata[EccSelIndexLsb+:EccSelIndexWidth];
      end
      if (wr_to(wr_ok, acc_addr, VminCtrlAddr)) begin
        vmin_ctrl_q.first   <= acc_wdata[VminCtrlFirstLsb+:VminCtrlFirstWidth];
        vmin_ctrl_q.last    <= acc_wdata[VminCtrlLastLsb+:VminCtrlLastWidth];
        vmin_ctrl_q.step    <= acc_wdata[VminCtrlStepLsb+:VminCtrlStepWidth];
        vmin_ctrl_q.timeout <= acc_wdata[VminCtrlTimeoutLsb+:VminCtrlTimeoutWidth];
      end
    end
  end

  // MICROCODE PORT
  // The store is written in the access cycle itself, so a read of UC_DATA in the
  // next cycle (a TAP access right behind APB) already sees the new element.
  assign uc_we_o            = wr_to(wr_ok, acc_addr, UcDataAddr);
  assign uc_addr_o          = uc_addr_q;
  assign uc_wdata_o.last    = acc_wdata[UcDataLastLsb];
  assign uc_wdata_o.pause   = acc_wdata[UcDataPauseLsb];
  assign uc_wdata_o.chk     = acc_wdata[UcDataChkLsb];
  assign uc_wdata_o.dir     = abr_dir_e'(acc_wdata[UcDataDirLsb+:UcDataDirWidth]);
  assign uc_wdata_o.num_ops = acc_wdata[UcDataNumOpsLsb+:UcDataNumOpsWidth];
  assign uc_wdata_o.ops     = acc_wdata[UcDataOpsLsb+:UcDataOpsWidth];

  // FUSE AND CHAIN COMMANDS
  // Commands go out in the access cycle, so the unit is busy from the next one.
  assign fuse_program_o     = wr_to(wr_ok, acc_addr, FuseCtrlAddr) & acc_wdata[FuseCtrlProgramLsb];
  assign fuse_pulse_o       = fuse_pulse_q;
  assign chain_read_o       = wr_to(wr_ok, acc_addr, ChainCtrlAddr) & acc_wdata[ChainCtrlReadLsb];
  assign chain_load_o       = wr_to(wr_ok, acc_addr, ChainCtrlAddr) & acc_wdata[ChainCtrlLoadLsb];
  assign chain_data_rd_o    = acc_valid & ~acc_write & acc_addr == ChainDataAddr;
  assign chain_data_wr_o    = wr_to(wr_ok, acc_addr, ChainDataAddr);
  assign chain_wdata_o      = acc_wdata;

  // ECC LOG
  // A command leaves in its access cycle, so the log samples it at the edge
  // that ends the access phase.
  logic ecc_cmd_write;

  assign ecc_cmd_write = wr_to(wr_ok, acc_addr, EccCmdAddr) & (|acc_wdata[EccCmdBits-1:0]);

  always_comb begin
    ecc_cmd_o = '0;
    if (ecc_cmd_write) begin
      ecc_cmd_o.valid = 1'b1;
      ecc_cmd_o.index = acc_wdata[EccCmdIndexLsb+:EccCmdIndexWidth];
      if (acc_wdata[EccCmdClearLsb]) ecc_cmd_o.op = EccCmdClear;
      else if (acc_wdata[EccCmdReleaseLsb]) ecc_cmd_o.op = EccCmdRelease;
      else if (acc_wdata[EccCmdUnblockLsb]) ecc_cmd_o.op = EccCmdUnblock;
      else ecc_cmd_o.op = EccCmdRepair;
    end
  end

  assign ecc_ctrl_o = ecc_ctrl_q;
  assign ecc_sel_o = ecc_sel_q;

  // Lanes, bus and quiesce claimed against a run-time repair start. A start
  // pulse is claimed again in the cycle it leaves, because the run, in-system
  // test or dump that it starts is busy only from the cycle after.
  assign claim_o = start_d | ist_start_d | dump_start_d | vmin_start_d | wr_to(
      wr_ok, acc_addr, ChainCtrlAddr
  ) | rep_send | fuse_program_o | start_q | ist_start_q | dump_start_q | vmin_start_q | rec_busy_q;

  // OUTPUTS
  assign cfg_o.mode = mode_q;
  assign cfg_o.passes = passes_q;
  assign cfg_o.budget = budget_q;
  assign cfg_o.algo = algo_q;
  assign cfg_o.fast_col = fast_col_q;
  assign cfg_o.complement = complement_q;
  assign cfg_o.bg_mask = bg_mask_q;
  assign cfg_o.retention = retention_q;
  assign cfg_o.mem_en = mem_en_q;
  assign cfg_o.logical = 1'b0;
  assign cfg_o.rc_en = '0;

  assign start_o = start_q;
  assign stop_o = stop_q;
  assign ist_start_o = ist_start_q;
  assign dump_start_o = dump_start_q;
  assign dump_index_o = dump_index_q;
  assign vmin_ctrl_o = vmin_ctrl_q;
  assign vmin_start_o = vmin_start_q;
  assign qack_ok_o = qack_ok;

  // A read of DUMP_DATA removes the word it returns, and one of an empty FIFO
  // removes nothing.
  assign dump_pop_o = DumpOn && acc_valid && !acc_write && acc_addr == DumpDataAddr &&
      dump_level_i != '0;
  assign swq_o = swq_q;
  assign mem_sel_o = mem_sel_q;
  assign rep_req_o = rep_req_q;
  assign irq_o = |(irq_status_q & irq_enable_q);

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
  logic                                rep_waiting;
  logic [ApbAddrW+ApbDataW+ApbStrbW:0] apb_request;
  logic [         ApbAddrW+ApbDataW:0] tap_request;

  assign apb_setup   = psel_i & ~penable_i;
  assign rep_waiting = rep_req_o.valid & ~rep_gnt_i;
  assign apb_request = {pwrite_i, pstrb_i, paddr_i, pwdata_i};
  assign tap_request = {tap_we_i, tap_addr_i, tap_wdata_i};
`endif

  `ABR_ASSERT(ApbSetupThenAccess_A, apb_setup |=> apb_access)
  `ABR_ASSERT(ApbRequestStable_A, apb_setup |=> $stable(apb_request))
  `ABR_ASSERT(ApbAccessOneCycle_A, apb_access |=> !penable_i)
  `ABR_ASSERT(ApbEnableSelected_A, penable_i |-> psel_i)
  `ABR_ASSERT(RepRequestHeld_A, rep_waiting |=> rep_req_o.valid && $stable(rep_req_o))
  `ABR_ASSERT(RepGrantRequested_A, rep_gnt_i |-> rep_req_o.valid)
  `ABR_ASSERT(RepAnswerExpected_A, rep_rsp_valid_i |-> rec_busy_q && !rep_req_o.valid)
  `ABR_ASSERT(TapHeldBehindApb_A, tap_req_i && apb_access |=> tap_req_i && $stable(tap_request))
  `ABR_ASSERT(StartStopApart_A, !(start_o && stop_o))
  `ABR_ASSERT(OneStart_A, $onehot0({start_o, ist_start_o, dump_start_o, vmin_start_o}))
  `ABR_ASSERT(ProgramClearsRefused_A, fuse_program_o |=> !fuse_refused_q)

  // Refusals and acceptance
  // A refused access changes no setting, and every accepted command meets
  // the conditions of its register.
`ifndef ABR_SYNTH
  localparam int unsigned RunCfgW = $bits(abr_run_cfg_t);
  localparam int unsigned EccCtrlW = $bits(abr_ecc_ctrl_t);
  localparam int unsigned VminCtrlW = $bits(abr_vmin_ctrl_t);
  localparam int unsigned SettingsW = RunCfgW + UcodeAddrW + MemW + RepRecW + NumCauses +
      FusePulseCyclesWidth + MemW + EccCtrlW + EccIndexW + VminCtrlW;

  logic [SettingsW-1:0] settings;

  assign settings = {
    cfg_o,
    uc_addr_q,
    mem_sel_q,
    rep_sel_q,
    irq_enable_q,
    fuse_pulse_q,
    dump_index_q,
    ecc_ctrl_q,
    ecc_sel_q,
    vmin_ctrl_q
  };
`endif

  `ABR_ASSERT(RefusedChangesNothing_A, acc_valid && acc_err |=> $stable({settings, swq_q}))
  `ABR_ASSERT(OneRecordInFlight_A, rep_send |-> !rec_busy_q && !rep_req_q.valid)
  `ABR_ASSERT(
      StartWhenOpen_A,
      start_d || dump_start_d || vmin_start_d |-> loaded_i && !run_busy && !rec_busy_q && !chain_busy_i && !fuse_busy_i && (!ready_i || qreq_i && qack_ok) && nominal_i)
  `ABR_ASSERT(VminStartAccepted_A, vmin_start_o |-> $past(vmin_start_d && open && nominal_i))
  `ABR_ASSERT(RecordWhenOpen_A,
              rep_send |-> loaded_i && !run_busy && (!ready_i || qreq_i && qack_ok))
  `ABR_ASSERT(
      ChainWhenOpen_A,
      chain_read_o || chain_load_o |-> loaded_i && !run_busy && !rec_busy_q && !fuse_busy_i && !chain_busy_i && (!ready_i || qreq_i && qack_ok) && !(chain_read_o && chain_load_o))
  `ABR_ASSERT(
      ProgramWhenIdle_A,
      fuse_program_o |-> loaded_i && !run_busy && !rec_busy_q && !chain_busy_i && !fuse_busy_i)
  `ABR_ASSERT(
      IstStartWhenIdle_A,
      ist_start_d |-> loaded_i && !run_busy && !rec_busy_q && !chain_busy_i && !fuse_busy_i && (!qack_i || swq_q) && nominal_i)
  `ABR_ASSERT(ChainWordWhenWaiting_A, chain_data_wr_o |-> chain_word_i && chain_loading_i)
  if (!EccOn) begin : g_no_ecc_check
    `ABR_ASSERT(EccCommandBuilt_A, !ecc_cmd_o.valid)
  end
  `ABR_ASSERT(EccThresholdNonZero_A, ecc_ctrl_o.threshold != '0)

  // Sweep settings
  `ABR_ASSERT(VminSettingsHeld_A, vmin_busy |=> $stable({vmin_ctrl_o, cfg_o.mem_en}))
  `ABR_ASSERT(
      VminSettingsValid_A,
      vmin_ctrl_o.step != '0 && vmin_ctrl_o.last <= vmin_ctrl_o.first && 32'(vmin_ctrl_o.timeout) >= VminCtrlTimeoutMin && 32'(vmin_ctrl_o.timeout) <= VminCtrlTimeoutMax)
  if (!VminOn) begin : g_no_vmin_check
    `ABR_ASSERT(VminStartBuilt_A, !vmin_start_o)
  end

  // Quiesce acknowledge
  `ABR_ASSERT(QackOkFollowsRaw_A, qack_ok_o |-> qack_i)
  `ABR_ASSERT(QackOldNotCounted_A, !qreq_i && qack_i ##1 qack_i |-> !qack_ok_o)

endmodule
