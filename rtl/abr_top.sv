// Memory self-test and repair subsystem for the 48 home-node SRAMs.
module abr_top
  import abr_pkg::*;
#(
    parameter int unsigned NumLanes    = 2,
    parameter bit          HasSelftest = 1'b1,
    parameter bit          HasFuseProg = 1'b1,
    parameter bit          HasDump     = 1'b1,
    parameter int unsigned GroupCap    = AnalysisCap
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // APB4
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic [           11:0]        paddr_i,
    input  logic [           31:0]        pwdata_i,
    input  logic [            3:0]        pstrb_i,
    input  logic [            2:0]        pprot_i,
    // The core reset is the ready of the APB slave and also gates the
    // functional ports, so it is used as data as well as asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    output logic                          pready_o,
    /* verilator lint_on SYNCASYNCNET */
    output logic [           31:0]        prdata_o,
    output logic                          pslverr_o,
    // TAP
    input  logic                          tck_i,
    input  logic                          trst_ni,
    input  logic                          tms_i,
    input  logic                          tdi_i,
    output logic                          tdo_o,
    output logic                          tdo_en_o,
    // Fuse macro
    output logic [            6:0]        fuse_addr_o,
    output logic                          fuse_rd_o,
    output logic                          fuse_prog_o,
    output logic [           31:0]        fuse_wdata_o,
    input  logic [           31:0]        fuse_rdata_i,
    // Home node
    output logic                          quiesce_req_o,
    input  logic                          quiesce_ack_i,
    input  logic                          selftest_strap_i,
    output logic                          ready_o,
    output logic                          repair_loaded_o,
    output logic                          irq_o,
    // Tag banks
    input  logic [ NumTagMems-1:0]        tag_en_i,
    input  logic [ NumTagMems-1:0]        tag_we_i,
    input  logic [ NumTagMems-1:0][ 10:0] tag_addr_i,
    input  logic [ NumTagMems-1:0][ 79:0] tag_wdata_i,
    output logic [ NumTagMems-1:0][ 79:0] tag_rdata_o,
    // Data buffers
    input  logic [NumDbufMems-1:0]        dbuf_en_i,
    input  logic [NumDbufMems-1:0]        dbuf_we_i,
    input  logic [NumDbufMems-1:0][  8:0] dbuf_addr_i,
    input  logic [NumDbufMems-1:0][143:0] dbuf_wdata_i,
    output logic [NumDbufMems-1:0][143:0] dbuf_rdata_o,
    // Trackers
    input  logic [ NumTrkMems-1:0]        trk_en_i,
    input  logic [ NumTrkMems-1:0]        trk_we_i,
    input  logic [ NumTrkMems-1:0][  7:0] trk_addr_i,
    input  logic [ NumTrkMems-1:0][ 95:0] trk_wdata_i,
    output logic [ NumTrkMems-1:0][ 95:0] trk_rdata_o
);

  localparam int unsigned NumSources = NumLanes + 2;
  localparam int unsigned FuseSource = NumLanes;
  localparam int unsigned RegSource = NumLanes + 1;
  localparam int unsigned NumTargets = NumMems + NumTagGroups;

  // RESET AND SYNCHRONIZERS
  logic rst_n;
  logic quiesce_ack;
  logic selftest_strap;

  abr_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  abr_sync2 u_sync_qack (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (quiesce_ack_i),
      .q_o   (quiesce_ack)
  );

  // The strap only selects the self-test, which this build does not contain.
  abr_sync2 u_sync_strap (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (selftest_strap_i),
      .q_o   (selftest_strap)
  );

  // SHARED NETS
  abr_run_cfg_t                                       reg_cfg;
  abr_run_cfg_t                                       run_cfg;
  logic                                               reg_start;
  logic                                               reg_stop;
  logic                                               swq;
  logic                                               run_busy;
  logic                                               run_stopped;
  logic                                               run_done;
  logic                                               run_unrep;
  logic          [     NumMems-1:0]                   mem_done;
  logic          [     NumMems-1:0]                   mem_fail;
  logic          [        MemW-1:0]                   mem_sel;
  abr_mem_info_t                                      mem_info;
  logic          [            15:0]                   analysis_cycles;
  logic                                               uc_we;
  logic          [  UcodeAddrW-1:0]                   uc_addr;
  abr_elem_t                                          uc_wdata;
  abr_elem_t     [    NumLanes-1:0]                   uc_rdata;
  logic                                               repair_loaded;
  logic                                               fuse_busy;
  logic          [            15:0]                   powerup_cycles;
  logic                                               tap_done;
  logic          [            31:0]                   tap_rdata;
  logic                                               tap_err;

  logic          [     NumMems-1:0]                   test_mode;
  logic          [     NumMems-1:0]                   mem_test_sel;
  logic          [   NumGroups-1:0]                   group_active;
  logic          [   NumGroups-1:0][       LaneW-1:0] group_lane;
  abr_cmd_t      [    NumLanes-1:0]                   lane_cmd;
  abr_cmd_t      [   NumGroups-1:0]                   group_cmd;
  abr_fail_sum_t [     NumMems-1:0]                   mem_sum;

  abr_bus_req_t  [  NumSources-1:0]                   src_req;
  logic          [  NumSources-1:0]                   src_gnt;
  logic          [  NumSources-1:0]                   src_rsp_valid;
  abr_bus_rsp_t                                       bus_rsp;
  abr_bus_req_t                                       bus;
  abr_bus_rsp_t  [  NumTargets-1:0]                   tgt_rsp;

  abr_row_rep_t  [NumTagGroups-1:0][     GlbRows-1:0] glb_row;
  abr_com_rep_t  [NumTagGroups-1:0][     ComCols-1:0] com_col;
  logic          [    NumTargets:0]                   chain;

  // Scheduler to lanes
  logic          [    NumLanes-1:0]                   lane_launch;
  logic          [MemsPerGroup-1:0]                   launch_en;
  logic          [             2:0]                   launch_size;
  logic                                               lane_stop;
  logic          [    NumLanes-1:0][      GroupW-1:0] lane_group;
  logic          [    NumLanes-1:0]                   lane_busy;
  logic          [    NumLanes-1:0]                   lane_finish;
  logic          [    NumLanes-1:0]                   lane_abort;
  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_sel;
  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_wr;
  abr_mem_info_t [    NumLanes-1:0][MemsPerGroup-1:0] lane_info;
  logic          [    NumLanes-1:0]                   lane_unrep;
  logic          [    NumLanes-1:0]                   lane_ana_valid;
  logic          [    NumLanes-1:0][            15:0] lane_ana_cycles;

  // The repair chain is not built, so its enable stays low and the links only
  // keep the fixed order of the repair registers.
  assign chain[0] = 1'b0;

  // REGISTER BLOCK
  abr_apb_regs #(
      .NumLanes   (NumLanes),
      .HasSelftest(HasSelftest),
      .HasFuseProg(HasFuseProg),
      .HasDump    (HasDump)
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
      .tap_req_i        (1'b0),
      .tap_we_i         (1'b0),
      .tap_addr_i       (12'd0),
      .tap_wdata_i      (32'd0),
      .tap_done_o       (tap_done),
      .tap_rdata_o      (tap_rdata),
      .tap_err_o        (tap_err),
      .start_o          (reg_start),
      .stop_o           (reg_stop),
      .cfg_o            (reg_cfg),
      .swq_o            (swq),
      .busy_i           (run_busy),
      .stopped_i        (run_stopped),
      .run_done_i       (run_done),
      .unrep_i          (run_unrep),
      .done_i           (mem_done),
      .fail_i           (mem_fail),
      .mem_sel_o        (mem_sel),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (uc_we),
      .uc_addr_o        (uc_addr),
      .uc_wdata_o       (uc_wdata),
      .uc_rdata_i       (uc_rdata[0]),
      .rep_req_o        (src_req[RegSource]),
      .rep_gnt_i        (src_gnt[RegSource]),
      .rep_rsp_valid_i  (src_rsp_valid[RegSource]),
      .rep_rsp_i        (bus_rsp),
      .loaded_i         (repair_loaded),
      .ready_i          (ready_o),
      .qreq_i           (quiesce_req_o),
      .qack_i           (quiesce_ack),
      .powerup_cycles_i (powerup_cycles),
      .chain_busy_i     (1'b0),
      .fuse_busy_i      (fuse_busy),
      .irq_o            (irq_o)
  );

  assign quiesce_req_o   = swq;

  // The self-test is not built, so ready follows the fuse broadcast alone.
  assign ready_o         = repair_loaded;
  assign repair_loaded_o = repair_loaded;

  // TAP
  assign tdo_o           = 1'b0;
  assign tdo_en_o        = 1'b0;

  /* verilator lint_off UNUSED */
  // Pins and results that only the TAP and the self-test sequencer use, and
  // the end of the repair chain
  logic unused;
  assign unused = ^{pprot_i, tck_i, trst_ni, tms_i, tdi_i, selftest_strap, tap_done, tap_rdata,
                    tap_err, chain[NumTargets], uc_rdata};
  /* verilator lint_on UNUSED */

  // FUSE CONTROLLER
  abr_fuse_ctrl u_fuse_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_rd_o       (fuse_rd_o),
      .fuse_prog_o     (fuse_prog_o),
      .fuse_wdata_o    (fuse_wdata_o),
      .fuse_rdata_i    (fuse_rdata_i),
      .bus_req_o       (src_req[FuseSource]),
      .bus_gnt_i       (src_gnt[FuseSource]),
      .bus_rsp_valid_i (src_rsp_valid[FuseSource]),
      .bus_rsp_i       (bus_rsp),
      .loaded_o        (repair_loaded),
      .busy_o          (fuse_busy),
      .powerup_cycles_o(powerup_cycles)
  );

  // SCHEDULER
  abr_scheduler #(
      .NumLanes(NumLanes)
  ) u_scheduler (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .start_i          (reg_start),
      .stop_i           (reg_stop),
      .cfg_i            (reg_cfg),
      .mem_sel_i        (mem_sel),
      .run_cfg_o        (run_cfg),
      .busy_o           (run_busy),
      .stopped_o        (run_stopped),
      .run_done_o       (run_done),
      .unrep_o          (run_unrep),
      .done_o           (mem_done),
      .fail_o           (mem_fail),
      .mem_info_o       (mem_info),
      .analysis_cycles_o(analysis_cycles),
      .test_mode_o      (test_mode),
      .sel_o            (mem_test_sel),
      .group_active_o   (group_active),
      .group_lane_o     (group_lane),
      .launch_o         (lane_launch),
      .launch_en_o      (launch_en),
      .launch_size_o    (launch_size),
      .lane_stop_o      (lane_stop),
      .lane_group_o     (lane_group),
      .lane_busy_i      (lane_busy),
      .lane_finish_i    (lane_finish),
      .lane_abort_i     (lane_abort),
      .lane_sel_i       (lane_sel),
      .lane_wr_i        (lane_wr),
      .lane_info_i      (lane_info),
      .lane_unrep_i     (lane_unrep),
      .lane_ana_valid_i (lane_ana_valid),
      .lane_ana_cycles_i(lane_ana_cycles)
  );

  // LANES
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    abr_shape_e                                                          shape;
    logic                                                                group;
    logic                                                                whole;
    logic                                                                alloc_start;
    abr_analyzer_pkg::abr_alloc_cmd_t [MemsPerGroup-1:0]                 alloc_cmd;
    abr_analyzer_pkg::abr_alloc_rsp_t [MemsPerGroup-1:0]                 alloc_rsp;
    abr_row_rep_t                     [     GlbRows-1:0]                 alloc_glb_row;
    abr_com_rep_t                     [     ComCols-1:0]                 alloc_com_col;
    logic                                                                alloc_busy;
    logic                                                                alloc_done;
    logic                                                                alloc_ok;
    logic                                                                alloc_capped;
    logic                                                                eng_start;
    logic                                                                eng_test;
    logic                                                                eng_report;
    logic                                                                eng_stop;
    logic                                                                eng_busy;
    logic                                                                eng_done;
    logic                                                                eng_stopped;
    abr_fail_rec_t                    [MemsPerGroup-1:0]                 rec;
    logic                             [MemsPerGroup-1:0]                 an_clear;
    logic                             [MemsPerGroup-1:0]                 an_restart;
    logic                             [MemsPerGroup-1:0]                 an_analyze;
    logic                             [MemsPerGroup-1:0]                 an_commit;
    logic                             [MemsPerGroup-1:0]                 an_busy;
    logic                             [MemsPerGroup-1:0]                 an_done;
    logic                             [MemsPerGroup-1:0]                 an_unrep;
    logic                             [MemsPerGroup-1:0]                 an_early;
    logic                             [MemsPerGroup-1:0]                 an_fault;
    abr_row_rep_t                     [MemsPerGroup-1:0][MaxLocRows-1:0] an_new_row;
    abr_col_rep_t                     [MemsPerGroup-1:0][MaxLocCols-1:0] an_new_col;

    assign shape = group_shape(lane_group[l]);

    abr_lane_ctrl u_lane_ctrl (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .launch_i       (lane_launch[l]),
        .en_i           (launch_en),
        .size_i         (launch_size),
        .mode_i         (run_cfg.mode),
        .passes_i       (run_cfg.passes),
        .stop_i         (lane_stop),
        .busy_o         (lane_busy[l]),
        .finish_o       (lane_finish[l]),
        .abort_o        (lane_abort[l]),
        .sel_o          (lane_sel[l]),
        .wr_o           (lane_wr[l]),
        .info_o         (lane_info[l]),
        .unrep_o        (lane_unrep[l]),
        .ana_valid_o    (lane_ana_valid[l]),
        .ana_cycles_o   (lane_ana_cycles[l]),
        .mem_base_i     (MemW'({lane_group[l], 2'b00})),
        .eng_start_o    (eng_start),
        .eng_test_o     (eng_test),
        .eng_report_o   (eng_report),
        .eng_stop_o     (eng_stop),
        .eng_busy_i     (eng_busy),
        .eng_done_i     (eng_done),
        .an_clear_o     (an_clear),
        .an_restart_o   (an_restart),
        .an_analyze_o   (an_analyze),
        .an_commit_o    (an_commit),
        .an_done_i      (an_done),
        .an_unrep_i     (an_unrep),
        .an_early_i     (an_early),
        .an_fault_i     (an_fault),
        .an_new_row_i   (an_new_row),
        .an_new_col_i   (an_new_col),
        .group_o        (group),
        .whole_o        (whole),
        .alloc_start_o  (alloc_start),
        .glb_row_i      (alloc_glb_row),
        .com_col_i      (alloc_com_col),
        .bus_req_o      (src_req[l]),
        .bus_gnt_i      (src_gnt[l]),
        .bus_rsp_valid_i(src_rsp_valid[l]),
        .bus_rsp_i      (bus_rsp)
    );

    abr_march_engine u_engine (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .start_i   (eng_start),
        .shape_i   (shape),
        .test_i    (eng_test),
        .report_i  (eng_report),
        .cfg_i     (run_cfg),
        .stop_i    (eng_stop),
        .hold_i    (1'b0),
        .uc_we_i   (uc_we),
        .uc_addr_i (uc_addr),
        .uc_wdata_i(uc_wdata),
        .uc_rdata_o(uc_rdata[l]),
        .cmd_o     (lane_cmd[l]),
        .busy_o    (eng_busy),
        .done_o    (eng_done),
        .stopped_o (eng_stopped)
    );

    abr_fail_collect u_fail_collect (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .group_i(lane_group[l]),
        .cmd_i  (lane_cmd[l]),
        .sum_i  (mem_sum),
        .rec_o  (rec)
    );

    /* verilator lint_off UNUSED */
    // Status the lane controller does not need
    logic unused_lane;
    assign unused_lane = ^{eng_stopped, an_busy, alloc_busy, alloc_done, alloc_ok, alloc_capped};
    /* verilator lint_on UNUSED */

    for (genvar s = 0; s < MemsPerGroup; s++) begin : g_slot
      abr_fail_rec_t slot_rec;

      // Report records of a memory outside the current pass carry no spare
      // state, so they are kept from the analyzer to avoid clearing the state
      // that the memory reported in its own pass.
      always_comb begin
        slot_rec       = rec[s];
        slot_rec.valid = rec[s].valid && (!rec[s].report || lane_sel[l][s]);
      end

      abr_local_analyzer u_analyzer (
          .clk_i      (clk_i),
          .rst_ni     (rst_n),
          .clear_i    (an_clear[s]),
          .shape_i    (shape),
          .restart_i  (an_restart[s]),
          .rec_i      (slot_rec),
          .analyze_i  (an_analyze[s]),
          .busy_o     (an_busy[s]),
          .done_o     (an_done[s]),
          .unrep_o    (an_unrep[s]),
          .early_o    (an_early[s]),
          .fault_o    (an_fault[s]),
          .new_row_o  (an_new_row[s]),
          .new_col_o  (an_new_col[s]),
          .commit_i   (an_commit[s]),
          .block_i    (BlockW'(s)),
          .group_i    (group),
          .whole_i    (whole),
          .alloc_cmd_i(alloc_cmd[s]),
          .alloc_rsp_o(alloc_rsp[s]),
          .grp_row_i  (alloc_glb_row),
          .grp_col_i  (alloc_com_col)
      );
    end

    abr_group_allocator #(
        .CapCycles(GroupCap)
    ) u_allocator (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .start_i  (alloc_start),
        .run_i    (an_analyze),
        .rsp_i    (alloc_rsp),
        .cmd_o    (alloc_cmd),
        .busy_o   (alloc_busy),
        .done_o   (alloc_done),
        .ok_o     (alloc_ok),
        .capped_o (alloc_capped),
        .glb_row_o(alloc_glb_row),
        .com_col_o(alloc_com_col)
    );
  end

  // GROUP COMMAND REGISTERS
  abr_group_cmd #(
      .NumLanes(NumLanes)
  ) u_group_cmd (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .lane_cmd_i(lane_cmd),
      .active_i  (group_active),
      .lane_i    (group_lane),
      .cmd_o     (group_cmd)
  );

  // REPAIR BUS
  abr_repair_bus #(
      .NumSources(NumSources),
      .NumTargets(NumTargets)
  ) u_repair_bus (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_i      (src_req),
      .gnt_o      (src_gnt),
      .bus_o      (bus),
      .rsp_i      (tgt_rsp),
      .rsp_valid_o(src_rsp_valid),
      .rsp_o      (bus_rsp),
      .lock_i     (1'b0)
  );

  // GROUP REPAIR REGISTERS
  for (genvar g = 0; g < NumTagGroups; g++) begin : g_group
    abr_group_repair u_group_repair (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .group_i   (GroupW'(g)),
        .bus_i     (bus),
        .rsp_o     (tgt_rsp[NumMems+g]),
        .glb_row_o (glb_row[g]),
        .com_col_o (com_col[g]),
        .chain_en_i(1'b0),
        .chain_si_i(chain[NumMems+g]),
        .chain_so_o(chain[NumMems+g+1])
    );
  end

  // TAG BANKS
  for (genvar i = 0; i < NumTagMems; i++) begin : g_tag
    abr_collar #(
        .Shape(ShapeTag)
    ) u_collar (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .mem_i      (MemW'(i)),
        .fn_en_i    (tag_en_i[i]),
        .fn_we_i    (tag_we_i[i]),
        .fn_addr_i  (tag_addr_i[i]),
        .fn_wdata_i (tag_wdata_i[i]),
        .fn_rdata_o (tag_rdata_o[i]),
        .test_mode_i(test_mode[i]),
        .sel_i      (mem_test_sel[i]),
        .cmd_i      (group_cmd[i/MemsPerGroup]),
        .sum_o      (mem_sum[i]),
        .bus_i      (bus),
        .rsp_o      (tgt_rsp[i]),
        .glb_row_i  (glb_row[i/MemsPerGroup]),
        .com_col_i  (com_col[i/MemsPerGroup]),
        .chain_en_i (1'b0),
        .chain_si_i (chain[i]),
        .chain_so_o (chain[i+1])
    );
  end

  // DATA BUFFERS
  for (genvar i = 0; i < NumDbufMems; i++) begin : g_dbuf
    localparam int unsigned Mem = FirstDbufMem + i;

    abr_collar #(
        .Shape(ShapeDbuf)
    ) u_collar (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .mem_i      (MemW'(Mem)),
        .fn_en_i    (dbuf_en_i[i]),
        .fn_we_i    (dbuf_we_i[i]),
        .fn_addr_i  (dbuf_addr_i[i]),
        .fn_wdata_i (dbuf_wdata_i[i]),
        .fn_rdata_o (dbuf_rdata_o[i]),
        .test_mode_i(test_mode[Mem]),
        .sel_i      (mem_test_sel[Mem]),
        .cmd_i      (group_cmd[Mem/MemsPerGroup]),
        .sum_o      (mem_sum[Mem]),
        .bus_i      (bus),
        .rsp_o      (tgt_rsp[Mem]),
        .glb_row_i  ('0),
        .com_col_i  ('0),
        .chain_en_i (1'b0),
        .chain_si_i (chain[Mem]),
        .chain_so_o (chain[Mem+1])
    );
  end

  // TRACKERS
  for (genvar i = 0; i < NumTrkMems; i++) begin : g_trk
    localparam int unsigned Mem = FirstTrkMem + i;

    abr_collar #(
        .Shape(ShapeTrk)
    ) u_collar (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .mem_i      (MemW'(Mem)),
        .fn_en_i    (trk_en_i[i]),
        .fn_we_i    (trk_we_i[i]),
        .fn_addr_i  (trk_addr_i[i]),
        .fn_wdata_i (trk_wdata_i[i]),
        .fn_rdata_o (trk_rdata_o[i]),
        .test_mode_i(test_mode[Mem]),
        .sel_i      (mem_test_sel[Mem]),
        .cmd_i      (group_cmd[Mem/MemsPerGroup]),
        .sum_o      (mem_sum[Mem]),
        .bus_i      (bus),
        .rsp_o      (tgt_rsp[Mem]),
        .glb_row_i  ('0),
        .com_col_i  ('0),
        .chain_en_i (1'b0),
        .chain_si_i (chain[Mem]),
        .chain_so_o (chain[Mem+1])
    );
  end

endmodule
