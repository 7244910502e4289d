// Register block settings: run configuration, selects and unit controls.
`include "abr_assert.svh"

module abr_reg_settings
  import abr_pkg::*;
  import abr_reg_pkg::*;
  import abr_ecc_pkg::*;
  import abr_vmin_pkg::*;
#(
    parameter bit HasEccLog = 1'b1,
    parameter bit HasRomCam = 1'b1
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register access
    input  logic                                  wr_ok_i,
    input  logic           [        RegAddrW-1:0] acc_addr_i,
    input  logic           [        ApbDataW-1:0] acc_wdata_i,
    // Settings
    output abr_run_cfg_t                          cfg_o,
    output logic                                  swq_o,
    output logic           [      UcodeAddrW-1:0] uc_addr_o,
    output logic           [            MemW-1:0] mem_sel_o,
    output abr_rep_rec_t                          rep_sel_o,
    output logic           [IrqEnableEnWidth-1:0] irq_enable_o,
    output logic           [     CycleCountW-1:0] fuse_pulse_o,
    output logic           [            MemW-1:0] dump_index_o,
    output abr_ecc_ctrl_t                         ecc_ctrl_o,
    output logic           [       EccIndexW-1:0] ecc_sel_o,
    output abr_vmin_ctrl_t                        vmin_ctrl_o
);

  localparam bit EccOn = HasEccLog;
  localparam bit RomCamOn = HasRomCam;

  localparam int unsigned NumCauses = IrqEnableEnWidth;

  function automatic logic wr_to(input logic ok, input logic [RegAddrW-1:0] addr,
                                 input logic [RegAddrW-1:0] target);
    return ok && addr == target;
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
  logic           [           NumCauses-1:0] irq_enable_q;
  logic           [FusePulseCyclesWidth-1:0] fuse_pulse_q;
  logic           [                MemW-1:0] dump_index_q;
  abr_ecc_ctrl_t                             ecc_ctrl_q;
  logic           [           EccIndexW-1:0] ecc_sel_q;
  abr_vmin_ctrl_t                            vmin_ctrl_q;
  logic           [          NumRcInsts-1:0] rc_en_q;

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
      irq_enable_q <= IrqEnableReset[IrqEnableEnLsb+:IrqEnableEnWidth];
      fuse_pulse_q <= FusePulseReset[FusePulseCyclesLsb+:FusePulseCyclesWidth];
      dump_index_q <= DumpCtrlReset[DumpCtrlIndexLsb+:DumpCtrlIndexWidth];
      ecc_ctrl_q.log_en <= EccCtrlReset[EccCtrlLogEnLsb];
      ecc_ctrl_q.auto_repair <= EccCtrlReset[EccCtrlAutoLsb];
      ecc_ctrl_q.threshold <= EccCtrlReset[EccCtrlThresholdLsb+:EccCtrlThresholdWidth];
      ecc_sel_q <= EccSelReset[EccSelIndexLsb+:EccSelIndexWidth];
      vmin_ctrl_q.first <= VminCtrlReset[VminCtrlFirstLsb+:VminCtrlFirstWidth];
      vmin_ctrl_q.last <= VminCtrlReset[VminCtrlLastLsb+:VminCtrlLastWidth];
      vmin_ctrl_q.step <= VminCtrlReset[VminCtrlStepLsb+:VminCtrlStepWidth];
      vmin_ctrl_q.timeout <= VminCtrlReset[VminCtrlTimeoutLsb+:VminCtrlTimeoutWidth];
      rc_en_q <= RcEnReset[RcEnEnLsb+:RcEnEnWidth];
    end else begin
      if (wr_to(wr_ok_i, acc_addr_i, CtrlAddr)) begin
        mode_q   <= abr_mode_e'(acc_wdata_i[CtrlModeLsb+:CtrlModeWidth]);
        passes_q <= acc_wdata_i[CtrlPassesLsb+:CtrlPassesWidth];
        swq_q    <= acc_wdata_i[CtrlSwqLsb];
      end
      if (wr_to(wr_ok_i, acc_addr_i, BudgetAddr)) begin
        budget_q <= acc_wdata_i[BudgetMemsLsb+:BudgetMemsWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, AlgoAddr)) begin
        algo_q <= abr_algo_e'(acc_wdata_i[AlgoSelLsb+:AlgoSelWidth]);
      end
      if (wr_to(wr_ok_i, acc_addr_i, RunoptAddr)) begin
        fast_col_q   <= acc_wdata_i[RunoptFastColLsb];
        complement_q <= acc_wdata_i[RunoptComplementLsb];
        bg_mask_q    <= acc_wdata_i[RunoptBgLsb+:RunoptBgWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, RetentionAddr)) begin
        retention_q <= acc_wdata_i[RetentionCyclesLsb+:RetentionCyclesWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, UcAddrAddr)) begin
        uc_addr_q <= acc_wdata_i[UcAddrAddrLsb+:UcAddrAddrWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, MemEn0Addr)) begin
        mem_en_q[MemEn0EnWidth-1:0] <= acc_wdata_i[MemEn0EnLsb+:MemEn0EnWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, MemEn1Addr)) begin
        mem_en_q[NumMems-1-:MemEn1EnWidth] <= acc_wdata_i[MemEn1EnLsb+:MemEn1EnWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, MemSelAddr)) begin
        mem_sel_q <= acc_wdata_i[MemSelIndexLsb+:MemSelIndexWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, RepSelAddr)) begin
        rep_sel_q <= abr_rep_rec_t'(acc_wdata_i[RepSelRecLsb+:RepSelRecWidth]);
      end
      if (wr_to(wr_ok_i, acc_addr_i, IrqEnableAddr)) begin
        irq_enable_q <= acc_wdata_i[IrqEnableEnLsb+:IrqEnableEnWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, FusePulseAddr)) begin
        fuse_pulse_q <= acc_wdata_i[FusePulseCyclesLsb+:FusePulseCyclesWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, DumpCtrlAddr)) begin
        dump_index_q <= acc_wdata_i[DumpCtrlIndexLsb+:DumpCtrlIndexWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, EccCtrlAddr)) begin
        ecc_ctrl_q.log_en      <= acc_wdata_i[EccCtrlLogEnLsb];
        ecc_ctrl_q.auto_repair <= acc_wdata_i[EccCtrlAutoLsb];
        ecc_ctrl_q.threshold   <= acc_wdata_i[EccCtrlThresholdLsb+:EccCtrlThresholdWidth];
      end
      // Without the log the index is accepted and kept nowhere
      if (EccOn && wr_to(wr_ok_i, acc_addr_i, EccSelAddr)) begin
        ecc_sel_q <= acc_wdata_i[EccSelIndexLsb+:EccSelIndexWidth];
      end
      if (wr_to(wr_ok_i, acc_addr_i, VminCtrlAddr)) begin
        vmin_ctrl_q.first   <= acc_wdata_i[VminCtrlFirstLsb+:VminCtrlFirstWidth];
        vmin_ctrl_q.last    <= acc_wdata_i[VminCtrlLastLsb+:VminCtrlLastWidth];
        vmin_ctrl_q.step    <= acc_wdata_i[VminCtrlStepLsb+:VminCtrlStepWidth];
        vmin_ctrl_q.timeout <= acc_wdata_i[VminCtrlTimeoutLsb+:VminCtrlTimeoutWidth];
      end
      if (RomCamOn && wr_to(wr_ok_i, acc_addr_i, RcEnAddr)) begin
        rc_en_q <= acc_wdata_i[RcEnEnLsb+:RcEnEnWidth];
      end
    end
  end

  // OUTPUTS
  assign cfg_o.mode       = mode_q;
  assign cfg_o.passes     = passes_q;
  assign cfg_o.budget     = budget_q;
  assign cfg_o.algo       = algo_q;
  assign cfg_o.fast_col   = fast_col_q;
  assign cfg_o.complement = complement_q;
  assign cfg_o.bg_mask    = bg_mask_q;
  assign cfg_o.retention  = retention_q;
  assign cfg_o.mem_en     = mem_en_q;
  assign cfg_o.logical    = 1'b0;
  assign cfg_o.rc_en      = RomCamOn ? rc_en_q : '0;

  assign swq_o            = swq_q;
  assign uc_addr_o        = uc_addr_q;
  assign mem_sel_o        = mem_sel_q;
  assign rep_sel_o        = rep_sel_q;
  assign irq_enable_o     = irq_enable_q;
  assign fuse_pulse_o     = fuse_pulse_q;
  assign dump_index_o     = dump_index_q;
  assign ecc_ctrl_o       = ecc_ctrl_q;
  assign ecc_sel_o        = ecc_sel_q;
  assign vmin_ctrl_o      = vmin_ctrl_q;

  // ASSERTIONS
  `ABR_ASSERT(EccThresholdNonZero_A, ecc_ctrl_o.threshold != '0)
  `ABR_ASSERT(
      VminSettingsValid_A,
      vmin_ctrl_o.step != '0 && vmin_ctrl_o.last <= vmin_ctrl_o.first && 32'(vmin_ctrl_o.timeout) >= VminCtrlTimeoutMin && 32'(vmin_ctrl_o.timeout) <= VminCtrlTimeoutMax)

endmodule
