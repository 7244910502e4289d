// Memory self-test and repair subsystem for the 48 home-node SRAMs.
`include "abr_assert.svh"

module abr_top
  import abr_pkg::*;
  import abr_ecc_pkg::*;
  import abr_vmin_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter int unsigned                            NumLanes     = 2,
    parameter bit                                     HasSelftest  = 1'b1,
    parameter bit                                     HasFuseProg  = 1'b1,
    parameter bit                                     HasDump      = 1'b1,
    parameter bit                                     HasEccLog    = 1'b1,
    parameter bit                                     HasVmin      = 1'b1,
    parameter int unsigned                            GroupCap     = AnalysisCap,
    parameter bit                                     HasRomCam    = 1'b1,
    // Expected final signature of each ROM, fixed with the mask
    parameter logic        [NumRoms-1:0][RomBits-1:0] RomSignature = '0
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // APB4
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic                                      pwrite_i,
    input  logic [      ApbAddrW-1:0]                 paddr_i,
    input  logic [      ApbDataW-1:0]                 pwdata_i,
    input  logic [      ApbStrbW-1:0]                 pstrb_i,
    input  logic [      ApbProtW-1:0]                 pprot_i,
    // The core reset is the ready of the APB slave and also gates the
    // functional ports, so it is used as data as well as asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    output logic                                      pready_o,
    /* verilator lint_on SYNCASYNCNET */
    output logic [      ApbDataW-1:0]                 prdata_o,
    output logic                                      pslverr_o,
    // TAP
    input  logic                                      tck_i,
    input  logic                                      trst_ni,
    input  logic                                      tms_i,
    input  logic                                      tdi_i,
    output logic                                      tdo_o,
    output logic                                      tdo_en_o,
    // Fuse macro
    output logic [FuseMacroAddrW-1:0]                 fuse_addr_o,
    output logic                                      fuse_rd_o,
    output logic                                      fuse_prog_o,
    output logic [FuseMacroDataW-1:0]                 fuse_wdata_o,
    input  logic [FuseMacroDataW-1:0]                 fuse_rdata_i,
    // Home node
    output logic                                      quiesce_req_o,
    input  logic                                      quiesce_ack_i,
    input  logic                                      selftest_strap_i,
    output logic                                      ready_o,
    output logic                                      repair_loaded_o,
    output logic                                      irq_o,
    // ECC error log
    input  logic                                      ecc_valid_i,
    output logic                                      ecc_ready_o,
    input  logic [          MemW-1:0]                 ecc_mem_i,
    input  logic [      EccAddrW-1:0]                 ecc_addr_i,
    input  logic [          BitW-1:0]                 ecc_bit_i,
    input  logic                                      ecc_uncorr_i,
    // ROMs
    input  logic [       NumRoms-1:0]                 rom_en_i,
    input  logic [       NumRoms-1:0][  RomAddrW-1:0] rom_addr_i,
    output logic [       NumRoms-1:0][   RomBits-1:0] rom_rdata_o,
    // CAMs
    input  logic [       NumCams-1:0]                 cam_we_i,
    input  logic [       NumCams-1:0][ CamEntryW-1:0] cam_wentry_i,
    input  logic [       NumCams-1:0][   CamBits-1:0] cam_wdata_i,
    input  logic [       NumCams-1:0]                 cam_wvalid_i,
    input  logic [       NumCams-1:0]                 cam_search_i,
    input  logic [       NumCams-1:0][   CamBits-1:0] cam_key_i,
    output logic [       NumCams-1:0][CamEntries-1:0] cam_match_o,
    // Supply regulator
    output logic                                      supply_req_o,
    output logic [    VminLevelW-1:0]                 supply_level_o,
    input  logic                                      supply_ack_i,
    // Tag banks
    input  logic [    NumTagMems-1:0]                 tag_en_i,
    input  logic [    NumTagMems-1:0]                 tag_we_i,
    input  logic [    NumTagMems-1:0][  TagAddrW-1:0] tag_addr_i,
    input  logic [    NumTagMems-1:0][   TagBits-1:0] tag_wdata_i,
    output logic [    NumTagMems-1:0][   TagBits-1:0] tag_rdata_o,
    // Data buffers
    input  logic [   NumDbufMems-1:0]                 dbuf_en_i,
    input  logic [   NumDbufMems-1:0]                 dbuf_we_i,
    input  logic [   NumDbufMems-1:0][ DbufAddrW-1:0] dbuf_addr_i,
    input  logic [   NumDbufMems-1:0][  DbufBits-1:0] dbuf_wdata_i,
    output logic [   NumDbufMems-1:0][  DbufBits-1:0] dbuf_rdata_o,
    // Trackers
    input  logic [    NumTrkMems-1:0]                 trk_en_i,
    input  logic [    NumTrkMems-1:0]                 trk_we_i,
    input  logic [    NumTrkMems-1:0][  TrkAddrW-1:0] trk_addr_i,
    input  logic [    NumTrkMems-1:0][   TrkBits-1:0] trk_wdata_i,
    output logic [    NumTrkMems-1:0][   TrkBits-1:0] trk_rdata_o
);

  localparam int unsigned NumSources = NumLanes + 2;
  localparam int unsigned FuseSource = NumLanes;
  localparam int unsigned RegSource = NumLanes + 1;
  localparam int unsigned NumTargets = NumMems + NumTagGroups;

  // Repair chain bits of one register: per spare an enable, a fused flag, a
  // block for common columns and the address
  function automatic int unsigned chain_bits(input int unsigned rows, input int unsigned row_spares,
                                             input int unsigned bits, input int unsigned col_spares,
                                             input int unsigned block_bits);
    return row_spares * (2 + $clog2(rows)) + col_spares * (2 + block_bits + $clog2(bits));
  endfunction

  localparam int unsigned TagChainBits = chain_bits(TagRows, TagLocRows, TagBits, TagLocCols, 0);
  localparam int unsigned DbufChainBits = chain_bits(
      DbufRows, DbufLocRows, DbufBits, DbufLocCols, 0
  );
  localparam int unsigned TrkChainBits = chain_bits(TrkRows, TrkLocRows, TrkBits, TrkLocCols, 0);
  localparam int unsigned GroupChainBits = chain_bits(TagRows, GlbRows, TagBits, ComCols, BlockW);
  localparam int unsigned ChainBits = NumTagMems * TagChainBits + NumDbufMems * DbufChainBits +
      NumTrkMems * TrkChainBits + NumTagGroups * GroupChainBits;

  // VMIN SWEEP AND QUIESCE NETS
  abr_vmin_ctrl_t   vmin_ctrl;
  logic             vmin_start;
  abr_vmin_status_t vmin_status;
  abr_vmin_entry_t  vmin_entry;
  logic             vmin_done;
  logic             vmin_busy;
  logic             nominal;
  logic             qack_ok;  // the acknowledge as it counts for the current request

  // RESET AND SYNCHRONIZERS
  logic             rst_n;
  logic             rst_macro_n;  // of the logic that drives macro pins
  logic             quiesce_ack;

  abr_reset_sync u_reset_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_no      (rst_n),
      .rst_macro_no(rst_macro_n)
  );

  // Resets high: an acknowledge held through a core reset is not counted
  // until it has been seen low (quiesce handshake, armed flag).
  abr_sync2 #(
      .ResetValue(1'b1)
  ) u_sync_qack (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (quiesce_ack_i),
      .q_o   (quiesce_ack)
  );

  // SHARED NETS
  abr_run_cfg_t                                        reg_cfg;
  logic                                                reg_start;
  logic                                                reg_stop;
  logic                                                swq;
  logic                                                run_busy;
  logic                                                run_stopped;
  logic                                                run_done;
  logic                                                run_unrep;
  logic            [     NumMems-1:0]                  mem_done;
  logic            [     NumMems-1:0]                  mem_fail;
  logic            [        MemW-1:0]                  mem_sel;
  abr_mem_info_t                                       mem_info;
  logic            [ CycleCountW-1:0]                  analysis_cycles;
  logic                                                uc_we;
  logic            [  UcodeAddrW-1:0]                  uc_addr;
  abr_elem_t                                           uc_wdata;
  abr_elem_t                                           uc_rdata;
  logic                                                repair_loaded;
  logic                                                fuse_busy;
  logic            [ CycleCountW-1:0]                  powerup_cycles;
  logic                                                tap_req;
  logic                                                tap_we;
  logic            [    ApbAddrW-1:0]                  tap_addr;
  logic            [    ApbDataW-1:0]                  tap_wdata;
  logic                                                tap_done;
  logic            [    ApbDataW-1:0]                  tap_rdata;
  logic                                                tap_err;
  logic                                                fuse_loaded;
  logic                                                fuse_program;
  logic            [ CycleCountW-1:0]                  fuse_pulse;
  logic                                                fuse_full;
  logic                                                fuse_retry;
  logic                                                fuse_vfail;
  logic            [  FuseCountW-1:0]                  fuse_append;
  logic            [  FuseCountW-1:0]                  fuse_records;
  logic                                                chain_read;
  logic                                                chain_load;
  logic                                                chain_data_rd;
  logic                                                chain_data_wr;
  logic            [  ChainWordW-1:0]                  chain_wdata;
  logic            [  ChainWordW-1:0]                  chain_data;
  logic                                                chain_busy;
  logic                                                chain_word;
  logic                                                chain_loading;
  logic                                                chain_failed;
  logic                                                chain_lock;
  logic                                                chain_rebroadcast;
  logic                                                chain_en;

  logic            [     NumMems-1:0]                  test_mode;
  logic            [     NumMems-1:0]                  mem_test_sel;
  logic            [   NumGroups-1:0]                  group_active;
  logic            [   NumGroups-1:0][      LaneW-1:0] group_lane;
  abr_cmd_t        [    NumLanes-1:0]                  lane_cmd;
  abr_fail_sum_t   [     NumMems-1:0]                  mem_sum;

  abr_bus_req_t    [  NumSources-1:0]                  src_req;
  logic            [  NumSources-1:0]                  src_gnt;
  logic            [  NumSources-1:0]                  src_rsp_valid;
  abr_bus_rsp_t                                        bus_rsp;
  abr_bus_req_t                                        bus;
  abr_bus_rsp_t    [  NumTargets-1:0]                  tgt_rsp;

  logic                                                chain_si;
  logic                                                chain_so;

  // Scheduler and lanes
  logic            [    NumLanes-1:0]                  lane_busy;
  logic                                                dump_hold;
  abr_fail_rec_t   [MemsPerGroup-1:0]                  lane_rec;

  // Run starts, self-test sequencer and dump
  logic                                                sched_start;
  logic                                                sched_stop;
  abr_run_cfg_t                                        sched_cfg;
  logic                                                seq_busy;
  logic                                                seq_event;
  logic                                                run_event;  // sets IRQ_STATUS.DONE
  logic                                                seq_qreq;
  logic                                                seq_hold_ready;
  abr_ist_status_t                                     ist_status;
  logic                                                ist_start;
  logic                                                dump_start;
  logic            [        MemW-1:0]                  dump_index;
  logic                                                dump_pop;
  abr_dump_rec_t                                       dump_head;
  logic            [  DumpLevelW-1:0]                  dump_level;
  logic                                                dump_busy;

  // ECC log, run-time repair sequencer and lane 0's log mode
  abr_ecc_ctrl_t                                       ecc_ctrl;
  abr_ecc_cmd_t                                        ecc_cmd;
  logic            [   EccIndexW-1:0]                  ecc_sel;
  abr_ecc_entry_t                                      ecc_entry;
  logic            [EccMemSpareW-1:0]                  ecc_mem_spares;
  abr_ecc_status_t                                     ecc_status;
  abr_ecc_event_t                                      ecc_event;
  logic                                                reg_claim;
  logic                                                regs_busy;
  logic                                                ecc_qreq;
  logic                                                ecc_launch;
  logic            [      GroupW-1:0]                  ecc_group;
  logic                                                ecc_stop;
  logic                                                lane_log;
  logic                                                lane_finish;
  logic                                                lane_abort;
  logic                                                log_feed;
  abr_fail_rec_t                                       log_rec;
  logic                                                log_rec_done;
  abr_ecc_step_e                                       log_step;
  logic                                                log_spare;
  abr_rep_rec_t                                        log_spare_rec;
  logic            [MemsPerGroup-1:0]                  log_unrep;

  // ROM and CAM tests
  logic                                                rc_start;
  logic            [  NumRcInsts-1:0]                  rc_en;
  logic                                                rc_stop;
  logic                                                rc_clear;
  logic                                                rc_busy;
  logic                                                rc_done;
  logic            [  NumRcInsts-1:0]                  rc_inst_done;
  logic            [  NumRcInsts-1:0]                  rc_inst_fail;
  abr_rc_first_t                                       rc_first;
  logic            [    RcCountW-1:0]                  rc_count;
  logic            [       MisrW-1:0]                  rc_sig;
  logic                                                rc_sig_valid;
  logic                                                rc_sig_rom;
  logic            [  NumRcInsts-1:0]                  rc_test;
  abr_rc_cmd_t                                         rc_cmd;
  logic            [     NumCams-1:0][CamWordBits-1:0] rc_cam_rdata;

  // REGISTER BLOCK
  abr_apb_regs #(
      .NumLanes   (NumLanes),
      .HasSelftest(HasSelftest),
      .HasFuseProg(HasFuseProg),
      .HasDump    (HasDump),
      .HasEccLog  (HasEccLog),
      .HasVmin    (HasVmin),
      .HasRomCam  (HasRomCam)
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
      .start_o          (reg_start),
      .stop_o           (reg_stop),
      .cfg_o            (reg_cfg),
      .swq_o            (swq),
      .busy_i           (regs_busy),
      .stopped_i        (run_stopped),
      .run_done_i       (run_event),
      .unrep_i          (run_unrep),
      .done_i           (mem_done),
      .fail_i           (mem_fail),
      .mem_sel_o        (mem_sel),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (uc_we),
      .uc_addr_o        (uc_addr),
      .uc_wdata_o       (uc_wdata),
      .uc_rdata_i       (uc_rdata),
      .rep_req_o        (src_req[RegSource]),
      .rep_gnt_i        (src_gnt[RegSource]),
      .rep_rsp_valid_i  (src_rsp_valid[RegSource]),
      .rep_rsp_i        (bus_rsp),
      .loaded_i         (repair_loaded),
      .ready_i          (ready_o),
      .qreq_i           (quiesce_req_o),
      .qack_i           (quiesce_ack),
      .qack_ok_o        (qack_ok),
      .powerup_cycles_i (powerup_cycles),
      .chain_busy_i     (chain_busy),
      .fuse_busy_i      (fuse_busy),
      .ist_start_o      (ist_start),
      .ist_status_i     (ist_status),
      .dump_start_o     (dump_start),
      .dump_index_o     (dump_index),
      .dump_pop_o       (dump_pop),
      .dump_head_i      (dump_head),
      .dump_level_i     (dump_level),
      .dump_busy_i      (dump_busy),
      .fuse_program_o   (fuse_program),
      .fuse_pulse_o     (fuse_pulse),
      .fuse_full_i      (fuse_full),
      .fuse_retry_i     (fuse_retry),
      .fuse_vfail_i     (fuse_vfail),
      .fuse_append_i    (fuse_append),
      .fuse_records_i   (fuse_records),
      .chain_read_o     (chain_read),
      .chain_load_o     (chain_load),
      .chain_data_rd_o  (chain_data_rd),
      .chain_data_wr_o  (chain_data_wr),
      .chain_wdata_o    (chain_wdata),
      .chain_data_i     (chain_data),
      .chain_word_i     (chain_word),
      .chain_loading_i  (chain_loading),
      .chain_failed_i   (chain_failed),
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
      .nominal_i        (nominal),
      .rc_done_i        (rc_inst_done),
      .rc_fail_i        (rc_inst_fail),
      .rc_busy_i        (rc_busy),
      .rc_first_i       (rc_first),
      .rc_count_i       (rc_count),
      .rc_sig_i         (rc_sig),
      .rc_sig_valid_i   (rc_sig_valid),
      .rc_sig_rom_i     (rc_sig_rom),
      .claim_o          (reg_claim),
      .irq_o            (irq_o)
  );

  assign quiesce_req_o   = swq | seq_qreq | ecc_qreq;
  assign run_event       = run_done | seq_event;

  // A chain operation moves live steering, so it takes repair-loaded down, and
  // ready waits for the power-on self-test where the strap asks for one.
  assign repair_loaded   = fuse_loaded & ~chain_busy;
  assign ready_o         = repair_loaded & ~seq_hold_ready;
  assign repair_loaded_o = repair_loaded;

  // RUN CONTROL
  abr_run_ctrl #(
      .NumLanes   (NumLanes),
      .HasSelftest(HasSelftest),
      .HasDump    (HasDump),
      .HasVmin    (HasVmin),
      .HasRomCam  (HasRomCam)
  ) u_run_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .reg_start_i     (reg_start),
      .reg_stop_i      (reg_stop),
      .reg_cfg_i       (reg_cfg),
      .mem_sel_i       (mem_sel),
      .ist_start_i     (ist_start),
      .ist_status_o    (ist_status),
      .seq_busy_o      (seq_busy),
      .seq_event_o     (seq_event),
      .dump_start_i    (dump_start),
      .dump_index_i    (dump_index),
      .dump_pop_i      (dump_pop),
      .dump_head_o     (dump_head),
      .dump_level_o    (dump_level),
      .dump_busy_o     (dump_busy),
      .vmin_ctrl_i     (vmin_ctrl),
      .vmin_start_i    (vmin_start),
      .vmin_status_o   (vmin_status),
      .vmin_entry_o    (vmin_entry),
      .vmin_done_o     (vmin_done),
      .vmin_busy_o     (vmin_busy),
      .nominal_o       (nominal),
      .selftest_strap_i(selftest_strap_i),
      .loaded_i        (repair_loaded),
      .qack_i          (qack_ok),
      .qreq_o          (seq_qreq),
      .hold_ready_o    (seq_hold_ready),
      .supply_req_o    (supply_req_o),
      .supply_level_o  (supply_level_o),
      .supply_ack_i    (supply_ack_i),
      .start_o         (sched_start),
      .stop_o          (sched_stop),
      .cfg_o           (sched_cfg),
      .rc_clear_o      (rc_clear),
      .run_done_i      (run_done),
      .run_stopped_i   (run_stopped),
      .mem_done_i      (mem_done),
      .mem_fail_i      (mem_fail),
      .rc_fail_i       (rc_inst_fail),
      .lane_cmd_i      (lane_cmd[0]),
      .lane_rec_i      (lane_rec),
      .dump_hold_o     (dump_hold),
      .lane_busy_i     (lane_busy),
      .run_busy_i      (run_busy)
  );

  // ECC LOG AND RUN-TIME REPAIR
  abr_ecc_unit #(
      .HasEccLog(HasEccLog)
  ) u_ecc_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ecc_valid_i    (ecc_valid_i),
      .ecc_ready_o    (ecc_ready_o),
      .ecc_mem_i      (ecc_mem_i),
      .ecc_addr_i     (ecc_addr_i),
      .ecc_bit_i      (ecc_bit_i),
      .ecc_uncorr_i   (ecc_uncorr_i),
      .ready_i        (ready_o),
      .ctrl_i         (ecc_ctrl),
      .cmd_i          (ecc_cmd),
      .entry_sel_i    (ecc_sel),
      .entry_o        (ecc_entry),
      .mem_sel_i      (mem_sel),
      .mem_spares_o   (ecc_mem_spares),
      .status_o       (ecc_status),
      .event_o        (ecc_event),
      .claim_i        (reg_claim),
      .stop_i         (reg_stop),
      .swq_i          (swq),
      .busy_o         (regs_busy),
      .run_busy_i     (run_busy),
      .seq_busy_i     (seq_busy),
      .dump_busy_i    (dump_busy),
      .vmin_busy_i    (vmin_busy),
      .chain_busy_i   (chain_busy),
      .fuse_busy_i    (fuse_busy),
      .nominal_i      (nominal),
      .qack_i         (quiesce_ack),
      .qack_ok_i      (qack_ok),
      .qreq_o         (ecc_qreq),
      .launch_o       (ecc_launch),
      .group_o        (ecc_group),
      .lane_stop_o    (ecc_stop),
      .lane_log_i     (lane_log),
      .lane_finish_i  (lane_finish),
      .lane_abort_i   (lane_abort),
      .log_feed_i     (log_feed),
      .log_rec_o      (log_rec),
      .log_rec_done_o (log_rec_done),
      .log_step_i     (log_step),
      .log_spare_i    (log_spare),
      .log_spare_rec_i(log_spare_rec),
      .log_unrep_i    (log_unrep)
  );

  // TAP
  abr_tap_unit u_tap_unit (
      .tck_i      (tck_i),
      .trst_ni    (trst_ni),
      .tms_i      (tms_i),
      .tdi_i      (tdi_i),
      .tdo_o      (tdo_o),
      .tdo_en_o   (tdo_en_o),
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

  /* verilator lint_off UNUSED */
  // Pins that no unit uses
  logic unused;
  assign unused = ^{pprot_i};
  /* verilator lint_on UNUSED */

  // FUSE CONTROLLER
  abr_fuse_ctrl #(
      .HasFuseProg(HasFuseProg)
  ) u_fuse_ctrl (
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
      .program_i       (fuse_program),
      .pulse_cycles_i  (fuse_pulse),
      .rebroadcast_i   (chain_rebroadcast),
      .loaded_o        (fuse_loaded),
      .busy_o          (fuse_busy),
      .full_o          (fuse_full),
      .header_retry_o  (fuse_retry),
      .verify_fail_o   (fuse_vfail),
      .append_o        (fuse_append),
      .records_o       (fuse_records),
      .powerup_cycles_o(powerup_cycles)
  );

  // REPAIR CHAIN
  if (ChainBits != 1920) begin : g_chain_mismatch
    $error("repair chain length differs from the specification's 1,920 bits");
  end

  abr_repair_chain #(
      .ChainBits(ChainBits)
  ) u_repair_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .read_i       (chain_read),
      .load_i       (chain_load),
      .data_rd_i    (chain_data_rd),
      .data_wr_i    (chain_data_wr),
      .wdata_i      (chain_wdata),
      .data_o       (chain_data),
      .busy_o       (chain_busy),
      .word_o       (chain_word),
      .loading_o    (chain_loading),
      .failed_o     (chain_failed),
      .bus_idle_i   (!bus.valid),
      .lock_o       (chain_lock),
      .rebroadcast_o(chain_rebroadcast),
      .chain_en_o   (chain_en),
      .chain_si_o   (chain_si),
      .chain_so_i   (chain_so)
  );

  // SCHEDULER AND LANES
  abr_test_lanes #(
      .NumLanes(NumLanes),
      .GroupCap(GroupCap)
  ) u_test_lanes (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rst_macro_ni     (rst_macro_n),
      .start_i          (sched_start),
      .stop_i           (sched_stop),
      .cfg_i            (sched_cfg),
      .mem_sel_i        (mem_sel),
      .busy_o           (run_busy),
      .stopped_o        (run_stopped),
      .run_done_o       (run_done),
      .unrep_o          (run_unrep),
      .done_o           (mem_done),
      .fail_o           (mem_fail),
      .mem_info_o       (mem_info),
      .analysis_cycles_o(analysis_cycles),
      .uc_we_i          (uc_we),
      .uc_addr_i        (uc_addr),
      .uc_wdata_i       (uc_wdata),
      .uc_rdata_o       (uc_rdata),
      .test_mode_o      (test_mode),
      .sel_o            (mem_test_sel),
      .group_active_o   (group_active),
      .group_lane_o     (group_lane),
      .cmd_o            (lane_cmd),
      .sum_i            (mem_sum),
      .lane_busy_o      (lane_busy),
      .hold_i           (dump_hold),
      .rec_o            (lane_rec),
      .bus_req_o        (src_req[NumLanes-1:0]),
      .bus_gnt_i        (src_gnt[NumLanes-1:0]),
      .bus_rsp_valid_i  (src_rsp_valid[NumLanes-1:0]),
      .bus_rsp_i        (bus_rsp),
      .ecc_launch_i     (ecc_launch),
      .ecc_group_i      (ecc_group),
      .ecc_stop_i       (ecc_stop),
      .log_o            (lane_log),
      .log_finish_o     (lane_finish),
      .log_abort_o      (lane_abort),
      .log_feed_o       (log_feed),
      .log_rec_i        (log_rec),
      .log_rec_done_i   (log_rec_done),
      .log_step_o       (log_step),
      .log_spare_o      (log_spare),
      .log_spare_rec_o  (log_spare_rec),
      .log_unrep_o      (log_unrep),
      .rc_start_o       (rc_start),
      .rc_en_o          (rc_en),
      .rc_stop_o        (rc_stop),
      .rc_busy_i        (rc_busy),
      .rc_done_i        (rc_done)
  );

  // ROM AND CAM TESTS
  if (HasRomCam) begin : g_romcam
    abr_romcam #(
        .RomSignature(RomSignature)
    ) u_romcam (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .rst_macro_ni(rst_macro_n),
        .start_i     (rc_start),
        .en_i        (rc_en),
        .stop_i      (rc_stop),
        .clear_i     (rc_clear),
        .busy_o      (rc_busy),
        .done_o      (rc_done),
        .inst_done_o (rc_inst_done),
        .inst_fail_o (rc_inst_fail),
        .first_o     (rc_first),
        .count_o     (rc_count),
        .sig_o       (rc_sig),
        .sig_valid_o (rc_sig_valid),
        .sig_rom_o   (rc_sig_rom),
        .test_o      (rc_test),
        .cmd_o       (rc_cmd),
        .rom_rdata_i (rom_rdata_o),
        .cam_rdata_i (rc_cam_rdata),
        .cam_match_i (cam_match_o)
    );
  end else begin : g_no_romcam
    assign rc_busy      = 1'b0;
    assign rc_done      = 1'b0;
    assign rc_inst_done = '0;
    assign rc_inst_fail = '0;
    assign rc_first     = '0;
    assign rc_count     = '0;
    assign rc_sig       = '0;
    assign rc_sig_valid = 1'b0;
    assign rc_sig_rom   = 1'b0;
    assign rc_test      = '0;
    assign rc_cmd       = '0;

    /* verilator lint_off UNUSED */
    // The start multiplexer never gives group 12 instances without the option
    logic unused_romcam;
    assign unused_romcam = ^{rc_start, rc_en, rc_stop, rc_clear, rc_cam_rdata};
    /* verilator lint_on UNUSED */
  end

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
      .lock_i     (chain_lock)
  );

  // MEMORIES
  abr_memories #(
      .NumLanes (NumLanes),
      .HasEccLog(HasEccLog),
      .HasRomCam(HasRomCam)
  ) u_memories (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rst_macro_ni  (rst_macro_n),
      .tag_en_i      (tag_en_i),
      .tag_we_i      (tag_we_i),
      .tag_addr_i    (tag_addr_i),
      .tag_wdata_i   (tag_wdata_i),
      .tag_rdata_o   (tag_rdata_o),
      .dbuf_en_i     (dbuf_en_i),
      .dbuf_we_i     (dbuf_we_i),
      .dbuf_addr_i   (dbuf_addr_i),
      .dbuf_wdata_i  (dbuf_wdata_i),
      .dbuf_rdata_o  (dbuf_rdata_o),
      .trk_en_i      (trk_en_i),
      .trk_we_i      (trk_we_i),
      .trk_addr_i    (trk_addr_i),
      .trk_wdata_i   (trk_wdata_i),
      .trk_rdata_o   (trk_rdata_o),
      .rom_en_i      (rom_en_i),
      .rom_addr_i    (rom_addr_i),
      .rom_rdata_o   (rom_rdata_o),
      .cam_we_i      (cam_we_i),
      .cam_wentry_i  (cam_wentry_i),
      .cam_wdata_i   (cam_wdata_i),
      .cam_wvalid_i  (cam_wvalid_i),
      .cam_search_i  (cam_search_i),
      .cam_key_i     (cam_key_i),
      .cam_match_o   (cam_match_o),
      .rc_test_i     (rc_test),
      .rc_cmd_i      (rc_cmd),
      .rc_cam_rdata_o(rc_cam_rdata),
      .test_mode_i   (test_mode),
      .sel_i         (mem_test_sel),
      .group_active_i(group_active),
      .group_lane_i  (group_lane),
      .lane_cmd_i    (lane_cmd),
      .sum_o         (mem_sum),
      .bus_i         (bus),
      .rsp_o         (tgt_rsp),
      .chain_en_i    (chain_en),
      .chain_si_i    (chain_si),
      .chain_so_o    (chain_so)
  );

  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT_CLK(ReadyLoaded_A, clk_i, rst_n, ready_o |-> repair_loaded)
  `ABR_ASSERT_CLK(ChainAlone_A, clk_i, rst_n,
                  chain_busy |-> lane_busy == '0 && !run_busy && !fuse_busy)

  // A run-time repair launches only at a nominal supply, like every start
  // other than a sweep level
  `ABR_ASSERT_CLK(RepairNominal_A, clk_i, rst_n, ecc_launch |-> nominal)

  // The self-test's bits and its IRQ_STATUS.DONE come in the cycle ready rises
  `ABR_ASSERT_CLK(SelftestReady_A, clk_i, rst_n, $rose(ist_status.selftest_done) |-> $rose(ready_o))
  `ABR_ASSERT_CLK(SelftestIrq_A, clk_i, rst_n, $rose(ist_status.selftest_done) |-> $past(run_event))
  `ABR_ASSERT_CLK(SelftestEventLoaded_A, clk_i, rst_n, seq_event && !seq_qreq |-> repair_loaded)
  /* verilator lint_on SYNCASYNCNET */

endmodule
