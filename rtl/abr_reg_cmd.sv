// Register block commands: start gating, busy terms, repair records and interrupts.
`include "abr_assert.svh"

module abr_reg_cmd
  import abr_pkg::*;
  import abr_reg_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter bit HasEccLog = 1'b1,
    parameter bit HasVmin   = 1'b1
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register access
    input  logic                                  acc_valid_i,
    input  logic                                  acc_write_i,
    input  logic           [        RegAddrW-1:0] acc_addr_i,
    input  logic           [        ApbDataW-1:0] acc_wdata_i,
    input  logic                                  acc_err_i,
    input  logic                                  wr_ok_i,
    // Settings
    input  logic                                  swq_i,
    input  logic           [IrqEnableEnWidth-1:0] irq_enable_i,
    // Start gating
    output logic                                  run_busy_o,
    output logic                                  vmin_busy_o,
    output logic                                  open_o,
    output logic                                  prog_open_o,
    output logic                                  ist_open_o,
    // Run control
    output logic                                  start_o,
    output logic                                  stop_o,
    input  logic                                  busy_i,
    input  logic                                  run_done_i,
    input  logic                                  unrep_i,
    // Microcode store
    output logic                                  uc_we_o,
    output abr_elem_t                             uc_wdata_o,
    // Repair bus
    output abr_bus_req_t                          rep_req_o,
    input  logic                                  rep_gnt_i,
    input  logic                                  rep_rsp_valid_i,
    // The bus refuses a query that hits no register, so hit adds nothing here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  abr_bus_rsp_t                          rep_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  rec_busy_o,
    output logic                                  rep_refused_o,
    output logic                                  rep_valid_o,
    output logic                                  rep_en_o,
    output logic                                  rep_fused_o,
    output logic           [          BlockW-1:0] rep_block_o,
    output logic           [         LogRowW-1:0] rep_addr_o,
    // Subsystem state
    input  logic                                  loaded_i,
    input  logic                                  ready_i,
    input  logic                                  qreq_i,
    input  logic                                  qack_i,
    output logic                                  qack_ok_o,
    input  logic                                  chain_busy_i,
    input  logic                                  fuse_busy_i,
    // Checked by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                  nominal_i,
    input  logic                                  chain_word_i,
    input  logic                                  chain_loading_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Self-test sequencer and bitmap dump
    output logic                                  ist_start_o,
    output logic                                  dump_start_o,
    // Fuse controller
    output logic                                  fuse_program_o,
    output logic                                  fuse_refused_o,
    // Repair chain
    output logic                                  chain_read_o,
    output logic                                  chain_load_o,
    output logic                                  chain_data_wr_o,
    output logic           [      ChainWordW-1:0] chain_wdata_o,
    // ECC log
    output abr_ecc_cmd_t                          ecc_cmd_o,
    input  abr_ecc_event_t                        ecc_event_i,
    // Vmin sweep
    output logic                                  vmin_start_o,
    input  logic                                  vmin_busy_i,
    input  logic                                  vmin_done_i,
    // Interrupts and claim
    output logic           [IrqEnableEnWidth-1:0] irq_status_o,
    output logic                                  claim_o,
    output logic                                  irq_o
);

  localparam bit EccOn = HasEccLog;
  localparam bit VminOn = HasVmin;

  localparam int unsigned NumCauses = IrqEnableEnWidth;
  localparam int unsigned NumEccCauses = $bits(abr_ecc_event_t);
  localparam int unsigned EccCmdBits = 4;

  function automatic logic wr_to(input logic ok, input logic [RegAddrW-1:0] addr,
                                 input logic [RegAddrW-1:0] target);
    return ok && addr == target;
  endfunction

  // STATE
  abr_bus_req_t                 rep_req_q;
  logic                         rec_busy_q;  // record sent, answer not back
  logic                         rep_refused_q;
  logic                         rep_valid_q;
  logic                         rep_en_q;
  logic                         rep_fused_q;
  logic         [   BlockW-1:0] rep_block_q;
  logic         [  LogRowW-1:0] rep_addr_q;
  logic         [NumCauses-1:0] irq_status_q;
  logic                         loaded_q;
  logic                         fuse_refused_q;  // last program command refused
  logic                         start_q;
  logic                         stop_q;
  logic                         ist_start_q;
  logic                         dump_start_q;
  logic                         vmin_start_q;
  logic                         qack_armed_q;

  // QUIESCE ACKNOWLEDGE
  // An acknowledge still high after the request fell belongs to the quiesce
  // that is ending. It counts again only after it has been seen low, so a
  // request raised again before the home node dropped it is not granted by it.
  logic                         qack_armed_d;
  logic                         qack_ok;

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
  assign vmin_busy = VminOn & (vmin_busy_i | vmin_start_q);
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
  assign ist_open  = idle & (~qack_i | swq_i);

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

  assign start_d = wr_to(wr_ok_i, acc_addr_i, CmdAddr) & acc_wdata_i[CmdStartLsb];
  assign ist_start_d = wr_to(wr_ok_i, acc_addr_i, IstCtrlAddr) & acc_wdata_i[IstCtrlStartLsb];
  assign dump_start_d = wr_to(wr_ok_i, acc_addr_i, DumpCtrlAddr) & acc_wdata_i[DumpCtrlStartLsb];
  assign vmin_start_d = wr_to(wr_ok_i, acc_addr_i, VminCtrlAddr) & acc_wdata_i[VminCtrlStartLsb];
  assign stop_d = wr_to(wr_ok_i, acc_addr_i, CmdAddr) & acc_wdata_i[CmdStopLsb] & run_busy;
  assign rep_send = wr_to(wr_ok_i, acc_addr_i, RepWrAddr) | wr_to(wr_ok_i, acc_addr_i, RepSelAddr);
  assign bus_refusal = rep_rsp_valid_i & rec_busy_q & (rep_req_q.op == BusWrite) & rep_rsp_i.refuse;

  // Any FUSE_CTRL write with PROGRAM set, from APB or the TAP, accepted or not
  assign prog_write = wr_to(
      acc_valid_i & acc_write_i, acc_addr_i, FuseCtrlAddr
  ) & acc_wdata_i[FuseCtrlProgramLsb];

  always_comb begin
    rep_req_d       = rep_req_q;
    rep_req_d.valid = rep_req_q.valid & ~rep_gnt_i;
    if (rep_send) begin
      rep_req_d.valid = 1'b1;
      if (acc_addr_i == RepSelAddr) begin
        rep_req_d.op  = BusQuery;
        rep_req_d.rec = abr_rep_rec_t'(acc_wdata_i[RepSelRecLsb+:RepSelRecWidth]);
      end else begin
        rep_req_d.op  = BusWrite;
        rep_req_d.rec = abr_rep_rec_t'(acc_wdata_i[RepWrRecLsb+:RepWrRecWidth]);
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
    if (wr_to(wr_ok_i, acc_addr_i, IrqStatusAddr)) begin
      irq_clear = acc_wdata_i[NumCauses-1:0] & IrqStatusClrMask[NumCauses-1:0];
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_req_q      <= '0;
      rec_busy_q     <= 1'b0;
      rep_refused_q  <= RepStatusReset[RepStatusRefusedLsb];
      rep_valid_q    <= RepStatusReset[RepStatusValidLsb];
      rep_en_q       <= RepStatusReset[RepStatusEnLsb];
      rep_fused_q    <= RepStatusReset[RepStatusFusedLsb];
      rep_block_q    <= RepStatusReset[RepStatusBlockLsb+:RepStatusBlockWidth];
      rep_addr_q     <= RepStatusReset[RepStatusAddrLsb+:RepStatusAddrWidth];
      irq_status_q   <= IrqStatusReset[NumCauses-1:0];
      loaded_q       <= 1'b0;
      fuse_refused_q <= FuseStatusReset[FuseStatusRefusedLsb];
      start_q        <= 1'b0;
      stop_q         <= 1'b0;
      ist_start_q    <= 1'b0;
      dump_start_q   <= 1'b0;
      vmin_start_q   <= 1'b0;
      qack_armed_q   <= 1'b0;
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
        fuse_refused_q <= acc_err_i;
      end
    end
  end

  // MICROCODE PORT
  // The store is written in the access cycle itself, so a read of UC_DATA in the
  // next cycle (a TAP access right behind APB) already sees the new element.
  assign uc_we_o = wr_to(wr_ok_i, acc_addr_i, UcDataAddr);
  assign uc_wdata_o.last = acc_wdata_i[UcDataLastLsb];
  assign uc_wdata_o.pause = acc_wdata_i[UcDataPauseLsb];
  assign uc_wdata_o.chk = acc_wdata_i[UcDataChkLsb];
  assign uc_wdata_o.dir = abr_dir_e'(acc_wdata_i[UcDataDirLsb+:UcDataDirWidth]);
  assign uc_wdata_o.num_ops = acc_wdata_i[UcDataNumOpsLsb+:UcDataNumOpsWidth];
  assign uc_wdata_o.ops = acc_wdata_i[UcDataOpsLsb+:UcDataOpsWidth];

  // FUSE AND CHAIN COMMANDS
  // Commands go out in the access cycle, so the unit is busy from the next one.
  assign fuse_program_o = wr_to(
      wr_ok_i, acc_addr_i, FuseCtrlAddr
  ) & acc_wdata_i[FuseCtrlProgramLsb];
  assign chain_read_o = wr_to(wr_ok_i, acc_addr_i, ChainCtrlAddr) & acc_wdata_i[ChainCtrlReadLsb];
  assign chain_load_o = wr_to(wr_ok_i, acc_addr_i, ChainCtrlAddr) & acc_wdata_i[ChainCtrlLoadLsb];
  assign chain_data_wr_o = wr_to(wr_ok_i, acc_addr_i, ChainDataAddr);
  assign chain_wdata_o = acc_wdata_i;

  // ECC LOG
  // A command leaves in its access cycle, so the log samples it at the edge
  // that ends the access phase.
  logic ecc_cmd_write;

  assign ecc_cmd_write = wr_to(wr_ok_i, acc_addr_i, EccCmdAddr) & (|acc_wdata_i[EccCmdBits-1:0]);

  always_comb begin
    ecc_cmd_o = '0;
    if (ecc_cmd_write) begin
      ecc_cmd_o.valid = 1'b1;
      ecc_cmd_o.index = acc_wdata_i[EccCmdIndexLsb+:EccCmdIndexWidth];
      if (acc_wdata_i[EccCmdClearLsb]) ecc_cmd_o.op = EccCmdClear;
      else if (acc_wdata_i[EccCmdReleaseLsb]) ecc_cmd_o.op = EccCmdRelease;
      else if (acc_wdata_i[EccCmdUnblockLsb]) ecc_cmd_o.op = EccCmdUnblock;
      else ecc_cmd_o.op = EccCmdRepair;
    end
  end

  // Lanes, bus and quiesce claimed against a run-time repair start. A start
  // pulse is claimed again in the cycle it leaves, because the run, in-system
  // test or dump that it starts is busy only from the cycle after.
  assign claim_o = start_d | ist_start_d | dump_start_d | vmin_start_d | wr_to(
      wr_ok_i, acc_addr_i, ChainCtrlAddr
  ) | rep_send | fuse_program_o | start_q | ist_start_q | dump_start_q | vmin_start_q | rec_busy_q;

  // OUTPUTS
  assign run_busy_o = run_busy;
  assign vmin_busy_o = vmin_busy;
  assign open_o = open;
  assign prog_open_o = prog_open;
  assign ist_open_o = ist_open;

  assign start_o = start_q;
  assign stop_o = stop_q;
  assign ist_start_o = ist_start_q;
  assign dump_start_o = dump_start_q;
  assign vmin_start_o = vmin_start_q;
  assign qack_ok_o = qack_ok;

  assign rep_req_o = rep_req_q;
  assign rec_busy_o = rec_busy_q;
  assign rep_refused_o = rep_refused_q;
  assign rep_valid_o = rep_valid_q;
  assign rep_en_o = rep_en_q;
  assign rep_fused_o = rep_fused_q;
  assign rep_block_o = rep_block_q;
  assign rep_addr_o = rep_addr_q;
  assign fuse_refused_o = fuse_refused_q;
  assign irq_status_o = irq_status_q;
  assign irq_o = |(irq_status_q & irq_enable_i);

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic rep_waiting;

  assign rep_waiting = rep_req_o.valid & ~rep_gnt_i;
`endif

  `ABR_ASSERT(RepRequestHeld_A, rep_waiting |=> rep_req_o.valid && $stable(rep_req_o))
  `ABR_ASSERT(RepGrantRequested_A, rep_gnt_i |-> rep_req_o.valid)
  `ABR_ASSERT(RepAnswerExpected_A, rep_rsp_valid_i |-> rec_busy_q && !rep_req_o.valid)
  `ABR_ASSERT(StartStopApart_A, !(start_o && stop_o))
  `ABR_ASSERT(OneStart_A, $onehot0({start_o, ist_start_o, dump_start_o, vmin_start_o}))
  `ABR_ASSERT(ProgramClearsRefused_A, fuse_program_o |=> !fuse_refused_q)

  // Refusals and acceptance
  // Every accepted command meets the conditions of its register.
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
      ist_start_d |-> loaded_i && !run_busy && !rec_busy_q && !chain_busy_i && !fuse_busy_i && (!qack_i || swq_i) && nominal_i)
  `ABR_ASSERT(ChainWordWhenWaiting_A, chain_data_wr_o |-> chain_word_i && chain_loading_i)
  if (!EccOn) begin : g_no_ecc_check
    `ABR_ASSERT(EccCommandBuilt_A, !ecc_cmd_o.valid)
  end
  if (!VminOn) begin : g_no_vmin_check
    `ABR_ASSERT(VminStartBuilt_A, !vmin_start_o)
  end

  // Quiesce acknowledge
  `ABR_ASSERT(QackOkFollowsRaw_A, qack_ok_o |-> qack_i)
  `ABR_ASSERT(QackOldNotCounted_A, !qreq_i && qack_i ##1 qack_i |-> !qack_ok_o)

endmodule
