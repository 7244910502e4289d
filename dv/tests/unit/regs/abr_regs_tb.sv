// Unit testbench of the register block, checked against the register table.
`include "abr_verdict.svh"

module abr_regs_tb;
  timeunit 1ns; timeprecision 1ps;
  import abr_pkg::*;
  import abr_reg_pkg::*;
  import abr_ecc_pkg::*;
  import abr_vmin_pkg::*;
  import abr_romcam_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic             [            11:0] paddr = '0;
  logic             [            31:0] pwdata = '0;
  logic             [             3:0] pstrb = '0;
  logic                                pready;
  logic             [            31:0] prdata;
  logic                                pslverr;
  logic                                pready_min;
  logic             [            31:0] prdata_min;
  logic                                pslverr_min;
  logic                                tap_req = 1'b0;
  logic                                tap_we = 1'b0;
  logic             [            11:0] tap_addr = '0;
  logic             [            31:0] tap_wdata = '0;
  logic                                tap_done;
  logic             [            31:0] tap_rdata;
  logic                                tap_err;
  logic                                start;
  logic                                stop;
  abr_run_cfg_t                        cfg;
  logic                                swq;
  logic                                busy = 1'b0;
  logic                                stopped = 1'b0;
  logic                                run_done = 1'b0;
  logic                                unrep = 1'b0;
  logic             [     NumMems-1:0] done_bits = '0;
  logic             [     NumMems-1:0] fail_bits = '0;
  logic             [        MemW-1:0] mem_sel;
  abr_mem_info_t                       mem_info = '0;
  logic             [            15:0] analysis_cycles = '0;
  logic                                uc_we;
  logic             [  UcodeAddrW-1:0] uc_addr;
  abr_elem_t                           uc_wdata;
  abr_elem_t                           uc_rdata;
  abr_bus_req_t                        rep_req;
  logic                                rep_gnt;
  logic                                rep_rsp_valid;
  abr_bus_rsp_t                        rep_rsp;
  logic                                loaded = 1'b0;
  logic                                ready = 1'b0;
  logic                                qreq = 1'b0;
  logic                                qack = 1'b0;
  logic             [            15:0] powerup_cycles = '0;
  logic                                chain_busy = 1'b0;
  logic                                fuse_busy = 1'b0;
  logic                                irq;
  logic                                ist_start;
  abr_ist_status_t                     ist_status = '0;
  logic                                dump_start;
  logic             [        MemW-1:0] dump_index;
  logic                                dump_pop;
  abr_dump_rec_t                       dump_head = '0;
  logic             [  DumpLevelW-1:0] dump_level = '0;
  logic                                dump_busy = 1'b0;
  logic                                dump_pop_min;
  logic                                fuse_program;
  logic             [            15:0] fuse_pulse;
  logic                                fuse_full = 1'b0;
  logic                                fuse_retry = 1'b0;
  logic                                fuse_vfail = 1'b0;
  logic             [             7:0] fuse_append = '0;
  logic             [             7:0] fuse_records = '0;
  logic                                chain_read;
  logic                                chain_load;
  logic                                chain_data_rd;
  logic                                chain_data_wr;
  logic             [            31:0] chain_wdata;
  logic             [            31:0] chain_data = '0;
  logic                                chain_word = 1'b0;
  logic                                chain_loading = 1'b0;
  logic                                chain_failed = 1'b0;
  abr_ecc_ctrl_t                       ecc_ctrl;
  abr_ecc_cmd_t                        ecc_cmd;
  logic             [   EccIndexW-1:0] ecc_sel;
  abr_ecc_entry_t                      ecc_entry;
  logic             [EccMemSpareW-1:0] ecc_mem_spares;
  abr_ecc_status_t                     ecc_status = '0;
  abr_ecc_event_t                      ecc_event = '0;
  logic                                claim;
  logic                                pready_noecc;
  logic             [            31:0] prdata_noecc;
  logic                                pslverr_noecc;
  abr_ecc_ctrl_t                       ecc_ctrl_noecc;
  abr_ecc_cmd_t                        ecc_cmd_noecc;
  logic                                irq_noecc;
  abr_vmin_ctrl_t                      vmin_ctrl;
  logic                                vmin_start;
  abr_vmin_status_t                    vmin_status;
  abr_vmin_status_t                    vmin_status_drv = '0;
  abr_vmin_entry_t                     vmin_entry = '0;
  logic                                vmin_done = 1'b0;
  logic                                nominal = 1'b1;
  logic                                qack_ok;
  logic                                pready_novmin;
  logic             [            31:0] prdata_novmin;
  logic                                pslverr_novmin;
  logic                                irq_novmin;
  logic                                vmin_start_novmin;
  logic             [  NumRcInsts-1:0] rc_done = '0;
  logic             [  NumRcInsts-1:0] rc_fail = '0;
  logic                                rc_busy = 1'b0;
  abr_rc_first_t                       rc_first = '0;
  logic             [    RcCountW-1:0] rc_count = '0;
  logic             [       MisrW-1:0] rc_sig = '0;
  logic                                rc_sig_valid = 1'b0;
  logic                                rc_sig_rom = 1'b0;
  logic                                pready_norc;
  logic             [            31:0] prdata_norc;
  logic                                pslverr_norc;
  abr_run_cfg_t                        cfg_norc;

  // The sweep shows its supply-nominal status in VMIN_STATUS and on nominal_o
  always_comb begin
    vmin_status         = vmin_status_drv;
    vmin_status.nominal = nominal;
  end

  // ECC log readout model: the entry and the spare count follow their selects
  // combinationally, as the log's readout does.
  abr_ecc_entry_t                    entry_table [EccEntries];
  logic           [EccMemSpareW-1:0] spares_table[   NumMems];

  assign ecc_entry      = entry_table[ecc_sel];
  assign ecc_mem_spares = spares_table[mem_sel];

  // DEFAULT BUILD
  abr_apb_regs #(
      .NumLanes   (2),
      .HasSelftest(1'b1),
      .HasFuseProg(1'b1),
      .HasDump    (1'b1)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .tap_req_i        (tap_req),
      .tap_we_i         (tap_we),
      .tap_addr_i       (tap_addr),
      .tap_wdata_i      (tap_wdata),
      .tap_done_o       (tap_done),
      .tap_rdata_o      (tap_rdata),
      .tap_err_o        (tap_err),
      .start_o          (start),
      .stop_o           (stop),
      .cfg_o            (cfg),
      .swq_o            (swq),
      .busy_i           (busy),
      .stopped_i        (stopped),
      .run_done_i       (run_done),
      .unrep_i          (unrep),
      .done_i           (done_bits),
      .fail_i           (fail_bits),
      .mem_sel_o        (mem_sel),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (uc_we),
      .uc_addr_o        (uc_addr),
      .uc_wdata_o       (uc_wdata),
      .uc_rdata_i       (uc_rdata),
      .rep_req_o        (rep_req),
      .rep_gnt_i        (rep_gnt),
      .rep_rsp_valid_i  (rep_rsp_valid),
      .rep_rsp_i        (rep_rsp),
      .loaded_i         (loaded),
      .ready_i          (ready),
      .qreq_i           (qreq),
      .qack_i           (qack),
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
      .rc_done_i        (rc_done),
      .rc_fail_i        (rc_fail),
      .rc_busy_i        (rc_busy),
      .rc_first_i       (rc_first),
      .rc_count_i       (rc_count),
      .rc_sig_i         (rc_sig),
      .rc_sig_valid_i   (rc_sig_valid),
      .rc_sig_rom_i     (rc_sig_rom),
      .claim_o          (claim),
      .irq_o            (irq)
  );

  // MINIMAL BUILD
  // Shares every input, and is read back only through its APB outputs.
  /* verilator lint_off PINCONNECTEMPTY */
  abr_apb_regs #(
      .NumLanes   (1),
      .HasSelftest(1'b0),
      .HasFuseProg(1'b0),
      .HasDump    (1'b0)
  ) u_dut_min (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_o         (pready_min),
      .prdata_o         (prdata_min),
      .pslverr_o        (pslverr_min),
      .tap_req_i        (1'b0),
      .tap_we_i         (1'b0),
      .tap_addr_i       ('0),
      .tap_wdata_i      ('0),
      .tap_done_o       (),
      .tap_rdata_o      (),
      .tap_err_o        (),
      .start_o          (),
      .stop_o           (),
      .cfg_o            (),
      .swq_o            (),
      .busy_i           (busy),
      .stopped_i        (stopped),
      .run_done_i       (run_done),
      .unrep_i          (unrep),
      .done_i           (done_bits),
      .fail_i           (fail_bits),
      .mem_sel_o        (),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (),
      .uc_addr_o        (),
      .uc_wdata_o       (),
      .uc_rdata_i       ('0),
      .rep_req_o        (),
      .rep_gnt_i        (rep_gnt),
      .rep_rsp_valid_i  (rep_rsp_valid),
      .rep_rsp_i        (rep_rsp),
      .loaded_i         (loaded),
      .ready_i          (ready),
      .qreq_i           (qreq),
      .qack_i           (qack),
      .qack_ok_o        (),
      .powerup_cycles_i (powerup_cycles),
      .chain_busy_i     (chain_busy),
      .fuse_busy_i      (fuse_busy),
      .ist_start_o      (),
      .ist_status_i     (ist_status),
      .dump_start_o     (),
      .dump_index_o     (),
      .dump_pop_o       (dump_pop_min),
      .dump_head_i      (dump_head),
      .dump_level_i     (dump_level),
      .dump_busy_i      (dump_busy),
      .fuse_program_o   (),
      .fuse_pulse_o     (),
      .fuse_full_i      (fuse_full),
      .fuse_retry_i     (fuse_retry),
      .fuse_vfail_i     (fuse_vfail),
      .fuse_append_i    (fuse_append),
      .fuse_records_i   (fuse_records),
      .chain_read_o     (),
      .chain_load_o     (),
      .chain_data_rd_o  (),
      .chain_data_wr_o  (),
      .chain_wdata_o    (),
      .chain_data_i     (chain_data),
      .chain_word_i     (chain_word),
      .chain_loading_i  (chain_loading),
      .chain_failed_i   (chain_failed),
      .ecc_ctrl_o       (),
      .ecc_cmd_o        (),
      .ecc_sel_o        (),
      .ecc_entry_i      (ecc_entry),
      .ecc_mem_spares_i (ecc_mem_spares),
      .ecc_status_i     (ecc_status),
      .ecc_event_i      (ecc_event),
      .vmin_ctrl_o      (),
      .vmin_start_o     (),
      .vmin_status_i    (vmin_status),
      .vmin_entry_i     (vmin_entry),
      .vmin_done_i      (vmin_done),
      .nominal_i        (nominal),
      .rc_done_i        (rc_done),
      .rc_fail_i        (rc_fail),
      .rc_busy_i        (rc_busy),
      .rc_first_i       (rc_first),
      .rc_count_i       (rc_count),
      .rc_sig_i         (rc_sig),
      .rc_sig_valid_i   (rc_sig_valid),
      .rc_sig_rom_i     (rc_sig_rom),
      .claim_o          (),
      .irq_o            ()
  );

  // BUILD WITHOUT THE ECC LOG
  // Every other option as the default build, every input shared, and no TAP.
  abr_apb_regs #(
      .NumLanes   (2),
      .HasSelftest(1'b1),
      .HasFuseProg(1'b1),
      .HasDump    (1'b1),
      .HasEccLog  (1'b0)
  ) u_dut_noecc (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_o         (pready_noecc),
      .prdata_o         (prdata_noecc),
      .pslverr_o        (pslverr_noecc),
      .tap_req_i        (1'b0),
      .tap_we_i         (1'b0),
      .tap_addr_i       ('0),
      .tap_wdata_i      ('0),
      .tap_done_o       (),
      .tap_rdata_o      (),
      .tap_err_o        (),
      .start_o          (),
      .stop_o           (),
      .cfg_o            (),
      .swq_o            (),
      .busy_i           (busy),
      .stopped_i        (stopped),
      .run_done_i       (run_done),
      .unrep_i          (unrep),
      .done_i           (done_bits),
      .fail_i           (fail_bits),
      .mem_sel_o        (),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (),
      .uc_addr_o        (),
      .uc_wdata_o       (),
      .uc_rdata_i       ('0),
      .rep_req_o        (),
      .rep_gnt_i        (rep_gnt),
      .rep_rsp_valid_i  (rep_rsp_valid),
      .rep_rsp_i        (rep_rsp),
      .loaded_i         (loaded),
      .ready_i          (ready),
      .qreq_i           (qreq),
      .qack_i           (qack),
      .qack_ok_o        (),
      .powerup_cycles_i (powerup_cycles),
      .chain_busy_i     (chain_busy),
      .fuse_busy_i      (fuse_busy),
      .ist_start_o      (),
      .ist_status_i     (ist_status),
      .dump_start_o     (),
      .dump_index_o     (),
      .dump_pop_o       (),
      .dump_head_i      (dump_head),
      .dump_level_i     (dump_level),
      .dump_busy_i      (dump_busy),
      .fuse_program_o   (),
      .fuse_pulse_o     (),
      .fuse_full_i      (fuse_full),
      .fuse_retry_i     (fuse_retry),
      .fuse_vfail_i     (fuse_vfail),
      .fuse_append_i    (fuse_append),
      .fuse_records_i   (fuse_records),
      .chain_read_o     (),
      .chain_load_o     (),
      .chain_data_rd_o  (),
      .chain_data_wr_o  (),
      .chain_wdata_o    (),
      .chain_data_i     (chain_data),
      .chain_word_i     (chain_word),
      .chain_loading_i  (chain_loading),
      .chain_failed_i   (chain_failed),
      .ecc_ctrl_o       (ecc_ctrl_noecc),
      .ecc_cmd_o        (ecc_cmd_noecc),
      .ecc_sel_o        (),
      .ecc_entry_i      (ecc_entry),
      .ecc_mem_spares_i (ecc_mem_spares),
      .ecc_status_i     (ecc_status),
      .ecc_event_i      (ecc_event),
      .vmin_ctrl_o      (),
      .vmin_start_o     (),
      .vmin_status_i    (vmin_status),
      .vmin_entry_i     (vmin_entry),
      .vmin_done_i      (vmin_done),
      .nominal_i        (nominal),
      .rc_done_i        (rc_done),
      .rc_fail_i        (rc_fail),
      .rc_busy_i        (rc_busy),
      .rc_first_i       (rc_first),
      .rc_count_i       (rc_count),
      .rc_sig_i         (rc_sig),
      .rc_sig_valid_i   (rc_sig_valid),
      .rc_sig_rom_i     (rc_sig_rom),
      .claim_o          (),
      .irq_o            (irq_noecc)
  );

  // BUILD WITHOUT THE SWEEP
  // Every other option as the default build and no TAP. The top ties nominal_i
  // high in this build. The other sweep inputs are shared, so a live status,
  // log entry or done pulse must not show through.
  abr_apb_regs #(
      .NumLanes   (2),
      .HasSelftest(1'b1),
      .HasFuseProg(1'b1),
      .HasDump    (1'b1),
      .HasEccLog  (1'b1),
      .HasVmin    (1'b0)
  ) u_dut_novmin (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_o         (pready_novmin),
      .prdata_o         (prdata_novmin),
      .pslverr_o        (pslverr_novmin),
      .tap_req_i        (1'b0),
      .tap_we_i         (1'b0),
      .tap_addr_i       ('0),
      .tap_wdata_i      ('0),
      .tap_done_o       (),
      .tap_rdata_o      (),
      .tap_err_o        (),
      .start_o          (),
      .stop_o           (),
      .cfg_o            (),
      .swq_o            (),
      .busy_i           (busy),
      .stopped_i        (stopped),
      .run_done_i       (run_done),
      .unrep_i          (unrep),
      .done_i           (done_bits),
      .fail_i           (fail_bits),
      .mem_sel_o        (),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (),
      .uc_addr_o        (),
      .uc_wdata_o       (),
      .uc_rdata_i       ('0),
      .rep_req_o        (),
      .rep_gnt_i        (rep_gnt),
      .rep_rsp_valid_i  (rep_rsp_valid),
      .rep_rsp_i        (rep_rsp),
      .loaded_i         (loaded),
      .ready_i          (ready),
      .qreq_i           (qreq),
      .qack_i           (qack),
      .qack_ok_o        (),
      .powerup_cycles_i (powerup_cycles),
      .chain_busy_i     (chain_busy),
      .fuse_busy_i      (fuse_busy),
      .ist_start_o      (),
      .ist_status_i     (ist_status),
      .dump_start_o     (),
      .dump_index_o     (),
      .dump_pop_o       (),
      .dump_head_i      (dump_head),
      .dump_level_i     (dump_level),
      .dump_busy_i      (dump_busy),
      .fuse_program_o   (),
      .fuse_pulse_o     (),
      .fuse_full_i      (fuse_full),
      .fuse_retry_i     (fuse_retry),
      .fuse_vfail_i     (fuse_vfail),
      .fuse_append_i    (fuse_append),
      .fuse_records_i   (fuse_records),
      .chain_read_o     (),
      .chain_load_o     (),
      .chain_data_rd_o  (),
      .chain_data_wr_o  (),
      .chain_wdata_o    (),
      .chain_data_i     (chain_data),
      .chain_word_i     (chain_word),
      .chain_loading_i  (chain_loading),
      .chain_failed_i   (chain_failed),
      .ecc_ctrl_o       (),
      .ecc_cmd_o        (),
      .ecc_sel_o        (),
      .ecc_entry_i      (ecc_entry),
      .ecc_mem_spares_i (ecc_mem_spares),
      .ecc_status_i     (ecc_status),
      .ecc_event_i      (ecc_event),
      .vmin_ctrl_o      (),
      .vmin_start_o     (vmin_start_novmin),
      .vmin_status_i    (vmin_status),
      .vmin_entry_i     (vmin_entry),
      .vmin_done_i      (vmin_done),
      .nominal_i        (1'b1),
      .rc_done_i        (rc_done),
      .rc_fail_i        (rc_fail),
      .rc_busy_i        (rc_busy),
      .rc_first_i       (rc_first),
      .rc_count_i       (rc_count),
      .rc_sig_i         (rc_sig),
      .rc_sig_valid_i   (rc_sig_valid),
      .rc_sig_rom_i     (rc_sig_rom),
      .claim_o          (),
      .irq_o            (irq_novmin)
  );

  // BUILD WITHOUT THE ROM AND CAM TESTS
  // Every other option as the default build and every input shared, the TAP
  // port included, so it differs from the default build only in RC_EN, the
  // RC_* registers and FEATURE.ROMCAM.
  abr_apb_regs #(
      .NumLanes   (2),
      .HasSelftest(1'b1),
      .HasFuseProg(1'b1),
      .HasDump    (1'b1),
      .HasEccLog  (1'b1),
      .HasVmin    (1'b1),
      .HasRomCam  (1'b0)
  ) u_dut_norc (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pready_o         (pready_norc),
      .prdata_o         (prdata_norc),
      .pslverr_o        (pslverr_norc),
      .tap_req_i        (tap_req),
      .tap_we_i         (tap_we),
      .tap_addr_i       (tap_addr),
      .tap_wdata_i      (tap_wdata),
      .tap_done_o       (),
      .tap_rdata_o      (),
      .tap_err_o        (),
      .start_o          (),
      .stop_o           (),
      .cfg_o            (cfg_norc),
      .swq_o            (),
      .busy_i           (busy),
      .stopped_i        (stopped),
      .run_done_i       (run_done),
      .unrep_i          (unrep),
      .done_i           (done_bits),
      .fail_i           (fail_bits),
      .mem_sel_o        (),
      .mem_info_i       (mem_info),
      .analysis_cycles_i(analysis_cycles),
      .uc_we_o          (),
      .uc_addr_o        (),
      .uc_wdata_o       (),
      .uc_rdata_i       (uc_rdata),
      .rep_req_o        (),
      .rep_gnt_i        (rep_gnt),
      .rep_rsp_valid_i  (rep_rsp_valid),
      .rep_rsp_i        (rep_rsp),
      .loaded_i         (loaded),
      .ready_i          (ready),
      .qreq_i           (qreq),
      .qack_i           (qack),
      .qack_ok_o        (),
      .powerup_cycles_i (powerup_cycles),
      .chain_busy_i     (chain_busy),
      .fuse_busy_i      (fuse_busy),
      .ist_start_o      (),
      .ist_status_i     (ist_status),
      .dump_start_o     (),
      .dump_index_o     (),
      .dump_pop_o       (),
      .dump_head_i      (dump_head),
      .dump_level_i     (dump_level),
      .dump_busy_i      (dump_busy),
      .fuse_program_o   (),
      .fuse_pulse_o     (),
      .fuse_full_i      (fuse_full),
      .fuse_retry_i     (fuse_retry),
      .fuse_vfail_i     (fuse_vfail),
      .fuse_append_i    (fuse_append),
      .fuse_records_i   (fuse_records),
      .chain_read_o     (),
      .chain_load_o     (),
      .chain_data_rd_o  (),
      .chain_data_wr_o  (),
      .chain_wdata_o    (),
      .chain_data_i     (chain_data),
      .chain_word_i     (chain_word),
      .chain_loading_i  (chain_loading),
      .chain_failed_i   (chain_failed),
      .ecc_ctrl_o       (),
      .ecc_cmd_o        (),
      .ecc_sel_o        (),
      .ecc_entry_i      (ecc_entry),
      .ecc_mem_spares_i (ecc_mem_spares),
      .ecc_status_i     (ecc_status),
      .ecc_event_i      (ecc_event),
      .vmin_ctrl_o      (),
      .vmin_start_o     (),
      .vmin_status_i    (vmin_status),
      .vmin_entry_i     (vmin_entry),
      .vmin_done_i      (vmin_done),
      .nominal_i        (nominal),
      .rc_done_i        (rc_done),
      .rc_fail_i        (rc_fail),
      .rc_busy_i        (rc_busy),
      .rc_first_i       (rc_first),
      .rc_count_i       (rc_count),
      .rc_sig_i         (rc_sig),
      .rc_sig_valid_i   (rc_sig_valid),
      .rc_sig_rom_i     (rc_sig_rom),
      .claim_o          (),
      .irq_o            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESULT REPORTING
  string test_name = "";

  string first_error = "";
  int    errors = 0;
  int    checks = 0;

  // Checks of the monitors below, which compare the outputs in every cycle,
  // and of the APB access task, which compares the three other builds in
  // every access
  int    monitor_checks = 0;
  int    access_checks = 0;

  `ABR_FAIL_AT_ONCE
  `ABR_CHECK
  `ABR_MONITOR_CHECK
  `ABR_ACCESS_CHECK

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");
  end

  // pready must follow reset exactly, with no wait state out of reset.
  always @(negedge clk) begin
    monitor_check(
        rst_n === pready && rst_n === pready_min && rst_n === pready_noecc &&
          rst_n === pready_novmin && rst_n === pready_norc,
        $sformatf("pready %b with reset %b at cycle %0d", pready, rst_n, cycle));
  end

  // The build without the ROM and CAM tests keeps RC_EN at zero and every
  // other run setting as the default build.
  abr_run_cfg_t cfg_without_rc;

  always @(negedge clk) begin
    if (rst_n) begin
      cfg_without_rc       = cfg;
      cfg_without_rc.rc_en = '0;
      monitor_check(
          cfg_norc === cfg_without_rc, $sformatf(
          "build without the ROM and CAM tests run settings 0x%0x, default 0x%0x", cfg_norc, cfg));
    end
  end

  // MICROCODE STORE MODEL
  abr_elem_t                  uc_store      [UcodeProgDepth];
  int                         uc_writes = 0;
  abr_elem_t                  uc_last_write;
  logic      [UcodeAddrW-1:0] uc_last_addr;

  assign uc_rdata = uc_store[uc_addr];

  always @(posedge clk) begin
    if (rst_n && uc_we === 1'b1) begin
      uc_store[uc_addr] <= uc_wdata;
      uc_last_write     <= uc_wdata;
      uc_last_addr      <= uc_addr;
      uc_writes         <= uc_writes + 1;
    end
  end

  // COMMAND PULSE COUNTERS
  int          starts = 0;
  int          stops = 0;
  int          ist_starts = 0;
  int          dump_starts = 0;
  int          vmin_starts = 0;
  int          pops = 0;
  int          programs = 0;
  int          chain_reads = 0;
  int          chain_loads = 0;
  int          data_reads = 0;
  int          data_writes = 0;
  logic [31:0] data_written;

  always @(posedge clk) begin
    if (rst_n && start === 1'b1) starts <= starts + 1;
    if (rst_n && stop === 1'b1) stops <= stops + 1;
    if (rst_n && ist_start === 1'b1) ist_starts <= ist_starts + 1;
    if (rst_n && dump_start === 1'b1) dump_starts <= dump_starts + 1;
    if (rst_n && vmin_start === 1'b1) vmin_starts <= vmin_starts + 1;
    if (rst_n) monitor_check(vmin_start_novmin === 1'b0, "build without the sweep started a sweep");
    if (rst_n && dump_pop === 1'b1) pops <= pops + 1;
    if (rst_n) monitor_check(dump_pop_min === 1'b0, "minimal build popped the dump FIFO");
    if (rst_n && fuse_program === 1'b1) programs <= programs + 1;
    if (rst_n && chain_read === 1'b1) chain_reads <= chain_reads + 1;
    if (rst_n && chain_load === 1'b1) chain_loads <= chain_loads + 1;
    if (rst_n && chain_data_rd === 1'b1) data_reads <= data_reads + 1;
    if (rst_n && chain_data_wr === 1'b1) begin
      data_writes  <= data_writes + 1;
      data_written <= chain_wdata;
    end
  end

  function automatic int commands_sent();
    return starts + stops + programs + chain_reads + chain_loads + data_writes + ecc_cmds +
        vmin_starts;
  endfunction

  // ECC REGISTER LAYOUT
  // Field positions typed in from the software interface table, so the
  // register table is checked as well.
  localparam logic [31:0] EccCtrlAtReset = 32'h0000_0201;  // LOG_EN 1, AUTO 0, THRESHOLD 2
  localparam logic [31:0] FeatureEccBit = 32'h0000_0080;
  localparam logic [31:0] IrqEccBits = 32'h0000_01f0;

  // VMIN REGISTER LAYOUT
  // Typed in from the register table of the sweep, as the ECC layout is.
  localparam logic [31:0] VminCtrlAtReset = 32'h1001_003f;  // FIRST 63, LAST 0, STEP 1, TIMEOUT 16
  localparam logic [31:0] VminStartBit = 32'h8000_0000;
  localparam logic [31:0] FeatureVminBit = 32'h0010_0000;
  localparam logic [31:0] IrqVminBit = 32'h0000_0200;

  function automatic logic [31:0] vmin_ctrl_word(input int first, input int last, input int step,
                                                 input int timeout, input bit start = 1'b0);
    return (32'(first) & 32'h3f) | ((32'(last) & 32'h3f) << 8) | ((32'(step) & 32'h3f) << 16) |
        ((32'(timeout) & 32'h1f) << 24) | (start ? VminStartBit : 32'h0);
  endfunction

  // Fields a VMIN_CTRL word sets on vmin_ctrl_o
  function automatic abr_vmin_ctrl_t vmin_ctrl_of(input logic [31:0] word);
    return '{first: word[5:0], last: word[13:8], step: word[21:16], timeout: word[28:24]};
  endfunction

  // ROM AND CAM REGISTER LAYOUT
  // Offsets and field positions typed in from the register map of the ROM
  // and CAM tests, as the ECC and sweep layouts are.
  localparam logic [11:0] RcEnOffset = 12'h110;
  localparam logic [11:0] RcStatusOffset = 12'h114;
  localparam logic [11:0] RcFirstOffset = 12'h118;
  localparam logic [11:0] RcCountOffset = 12'h11C;
  localparam logic [11:0] RcSig0Offset = 12'h120;
  localparam logic [11:0] RcSig1Offset = 12'h124;
  localparam logic [31:0] RcEnBits = 32'h0000_003f;
  localparam logic [31:0] FeatureRomCamBit = 32'h0020_0000;

  function automatic logic [31:0] rc_status_word(input logic [5:0] done_in,
                                                 input logic [5:0] fail_in, input logic busy_in,
                                                 input logic sig_valid_in, input logic sig_rom_in);
    // The ROM index reads zero with the signature while the flag is clear
    return 32'(done_in) | (32'(fail_in) << 8) | (32'(busy_in) << 16) | (32'(sig_valid_in) << 24) |
        (32'(sig_valid_in && sig_rom_in) << 25);
  endfunction

  function automatic logic [31:0] rc_first_word(input abr_rc_first_t first);
    return 32'(first.inst) | (32'(first.phase) << 4) | (32'(first.elem) << 8) |
        (32'(first.index) << 16) | (32'(first.pos) << 24) | (32'(first.valid) << 31);
  endfunction

  function automatic logic [31:0] vmin_status_word(input abr_vmin_status_t status);
    return 32'(status.busy) | (32'(status.nominal) << 1) | (32'(status.step) << 4) |
        (32'(status.outcome) << 8) | (32'(status.level) << 16) | (32'(status.count) << 24);
  endfunction

  // The status input as the bench drives it, ahead of the combinational copy
  function automatic abr_vmin_status_t vmin_status_now();
    abr_vmin_status_t status = vmin_status_drv;
    status.nominal = nominal;
    return status;
  endfunction

  function automatic logic [31:0] vmin_log_word(input abr_vmin_entry_t entry);
    return 32'(entry.state) | (32'(entry.level) << 8);
  endfunction

  function automatic logic [31:0] ecc_ctrl_word(input abr_ecc_ctrl_t ctrl);
    return 32'(ctrl.log_en) | (32'(ctrl.auto_repair) << 1) | (32'(ctrl.threshold) << 8);
  endfunction

  function automatic logic [31:0] ecc_status_word(input abr_ecc_status_t status);
    return 32'(status.busy) | (32'(status.due) << 1) | (32'(status.held) << 2) |
        (32'(status.pending) << 3) | (32'(status.step) << 4) | (32'(status.group) << 8);
  endfunction

  function automatic logic [31:0] ecc_count0_word(input abr_ecc_status_t status);
    return 32'(status.taken) | (32'(status.dropped) << 16);
  endfunction

  function automatic logic [31:0] ecc_count1_word(input abr_ecc_status_t status);
    return 32'(status.confirmed) | (32'(status.repairs) << 8) | (32'(status.unrep) << 16);
  endfunction

  function automatic logic [31:0] ecc_entry0_word(input abr_ecc_entry_t entry);
    return 32'(entry.state) | (32'(entry.slot.kind) << 4) | (32'(entry.slot.count) << 8) |
        (32'(entry.slot.mem) << 16);
  endfunction

  function automatic logic [31:0] ecc_entry1_word(input abr_ecc_entry_t entry);
    return 32'(entry.slot.addr) | (32'(entry.slot.bit_pos) << 16);
  endfunction

  // IRQ_STATUS bit of each cause of event_o
  function automatic logic [31:0] ecc_irq_word(input abr_ecc_event_t event_bits);
    return (32'(event_bits.confirmed) << 4) | (32'(event_bits.full) << 5) |
        (32'(event_bits.done) << 6) | (32'(event_bits.unrep) << 7) |
        (32'(event_bits.abandoned) << 8);
  endfunction

  // Command of a write with one command bit: REPAIR, CLEAR, RELEASE, UNBLOCK
  function automatic abr_ecc_op_e ecc_op_of(input logic [3:0] bits);
    case (bits)
      4'b0001: return EccCmdRepair;
      4'b0010: return EccCmdClear;
      4'b0100: return EccCmdRelease;
      default: return EccCmdUnblock;
    endcase
  endfunction

  // ACCESS MONITOR
  // Sampled in the middle of each cycle: the access served in it, if any.
  typedef struct {
    int           cycle;
    abr_ecc_cmd_t cmd;
  } ecc_cmd_seen_t;

  ecc_cmd_seen_t         ecc_cmds_seen           [ $];
  int                    ecc_cmds = 0;
  bit                    claim_start_prev = 1'b0;
  bit                    claim_rec_busy = 1'b0;
  int                    claim_cycles            [10];  // by cause, see claim_cause
  int                    access_cycle = -1;
  logic                  access_claim;
  logic                  served;
  logic                  served_write;
  logic           [11:0] served_addr;
  logic           [31:0] served_data;
  logic                  listed_now;
  logic                  start_now;
  logic                  claim_expected;
  bit                    vmin_start_next = 1'b0;
  abr_vmin_ctrl_t        vmin_ctrl_model;

  // Claim causes: 0 CMD.START, 1 IST_CTRL.START, 2 DUMP_CTRL.START,
  // 3 VMIN_CTRL.START, 4 CHAIN_CTRL, 5 REP_WR, 6 REP_SEL, 7 FUSE_CTRL.PROGRAM,
  // 8 start pulse, 9 REP_STATUS.BUSY
  localparam int ClaimStartPulse = 8;
  localparam int ClaimRecord = 9;

  function automatic int claim_cause(input logic [11:0] addr, input logic [31:0] data);
    if (addr == CmdAddr && data[0]) return 0;
    if (addr == IstCtrlAddr && data[0]) return 1;
    if (addr == DumpCtrlAddr && data[0]) return 2;
    if (addr == VminCtrlAddr && data[31]) return 3;
    if (addr == ChainCtrlAddr) return 4;
    if (addr == RepWrAddr) return 5;
    if (addr == RepSelAddr) return 6;
    if (addr == FuseCtrlAddr && data[0]) return 7;
    return -1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      claim_start_prev = 1'b0;
      claim_rec_busy   = 1'b0;
      vmin_start_next  = 1'b0;
      vmin_ctrl_model  = vmin_ctrl_of(VminCtrlAtReset);
    end else begin
      served       = 1'b0;
      served_write = 1'b0;
      served_addr  = '0;
      served_data  = '0;
      if (psel && penable) begin
        served       = 1'b1;
        served_write = pwrite && !pslverr;
        served_addr  = paddr;
        served_data  = pwdata;
      end else if (tap_done) begin
        served       = 1'b1;
        served_write = tap_we && !tap_err;
        served_addr  = tap_addr;
        served_data  = tap_wdata;
      end

      // ECC_CMD: on the output in the access cycle of an accepted write with a
      // command bit, and in no other cycle
      monitor_check(
          ecc_cmd.valid === (served_write && served_addr == EccCmdAddr && served_data[3:0] != 4'h0),
          $sformatf("ecc_cmd_o valid %b at cycle %0d", ecc_cmd.valid, cycle));
      if (ecc_cmd.valid) begin
        monitor_check(ecc_cmd.op === ecc_op_of(served_data[3:0]), $sformatf(
                      "ecc_cmd_o op %0d for write 0x%08x", ecc_cmd.op, served_data));
        if (ecc_cmd.op == EccCmdRelease || ecc_cmd.op == EccCmdUnblock) begin
          monitor_check(ecc_cmd.index === served_data[10:8], $sformatf(
                        "ecc_cmd_o index %0d for write 0x%08x", ecc_cmd.index, served_data));
        end
        ecc_cmds_seen.push_back('{cycle: cycle, cmd: ecc_cmd});
        ecc_cmds++;
      end
      monitor_check(ecc_cmd_noecc.valid === 1'b0, "build without the log sent an ECC command");
      monitor_check(ecc_ctrl_word(ecc_ctrl_noecc) === EccCtrlAtReset,
                    "build without the log changed ecc_ctrl_o");

      // claim_o: a listed write accepted in this cycle, the cycle after an
      // accepted start (its unit is busy only from the cycle after the start
      // pulse), and every cycle with a record in flight
      listed_now     = served_write && claim_cause(served_addr, served_data) >= 0;
      start_now      = listed_now && claim_cause(served_addr, served_data) <= 3;
      claim_expected = listed_now || claim_start_prev || claim_rec_busy;
      monitor_check(claim === claim_expected, $sformatf(
                    "claim_o %b at cycle %0d, expected %b (write %b at 0x%03x, start %b, record %b)",
                    claim,
                    cycle,
                    claim_expected,
                    listed_now,
                    served_addr,
                    claim_start_prev,
                    claim_rec_busy
                    ));
      if (listed_now) claim_cycles[claim_cause(served_addr, served_data)]++;
      if (claim_start_prev) claim_cycles[ClaimStartPulse]++;
      if (claim_rec_busy) claim_cycles[ClaimRecord]++;
      claim_start_prev = start_now;
      if (listed_now && (served_addr == RepWrAddr || served_addr == RepSelAddr)) begin
        claim_rec_busy = 1'b1;
      end else if (rep_rsp_valid) begin
        claim_rec_busy = 1'b0;
      end

      // VMIN_CTRL: the fields of an accepted write on vmin_ctrl_o from the next
      // cycle, and a one-cycle start pulse in that same cycle
      monitor_check(vmin_start === vmin_start_next, $sformatf(
                    "vmin_start_o %b at cycle %0d, expected %b", vmin_start, cycle, vmin_start_next
                    ));
      monitor_check(
          vmin_ctrl === vmin_ctrl_model, $sformatf(
          "vmin_ctrl_o 0x%06x at cycle %0d, expected 0x%06x", vmin_ctrl, cycle, vmin_ctrl_model));
      vmin_start_next = served_write && served_addr == VminCtrlAddr && served_data[31];
      if (served_write && served_addr == VminCtrlAddr) vmin_ctrl_model = vmin_ctrl_of(served_data);
    end
  end

  // REPAIR BUS MODEL
  // Grants a held request after a random wait, broadcasts it in the next cycle
  // and answers one cycle later, as the repair bus does.
  bit           bus_enable = 1'b1;
  abr_bus_rsp_t bus_answer = '0;
  abr_bus_req_t bus_seen           [$];
  int           bus_wait = 0;
  logic         gnt_q = 1'b0;
  logic         bcast_q = 1'b0;
  logic         rsp_valid_q = 1'b0;

  assign rep_gnt       = gnt_q;
  assign rep_rsp_valid = rsp_valid_q;
  assign rep_rsp       = rsp_valid_q ? bus_answer : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_q       <= 1'b0;
      bcast_q     <= 1'b0;
      rsp_valid_q <= 1'b0;
      bus_wait    <= 0;
    end else begin
      gnt_q       <= 1'b0;
      bcast_q     <= gnt_q;
      rsp_valid_q <= bcast_q;
      if (gnt_q) bus_seen.push_back(rep_req);
      if (bus_enable && rep_req.valid && !gnt_q) begin
        if (bus_wait == 0) begin
          gnt_q    <= 1'b1;
          bus_wait <= $urandom_range(0, 3);
        end else begin
          bus_wait <= bus_wait - 1;
        end
      end
    end
  end

  // MINIMAL BUILD FUSE_STATUS.REFUSED
  // Without fuse programming every FUSE_CTRL write with PROGRAM set is refused,
  // so the flag is set from the first one until a reset.
  bit min_prog_refused = 1'b0;

  always @(negedge rst_n) min_prog_refused = 1'b0;

  // BUILD WITHOUT THE SWEEP
  // Its supply is always nominal and it has no sweep to be busy, so its
  // refusals match the default build only while the default build's supply is
  // nominal and no sweep runs. The sweep tests read its answer to the last
  // write from novmin_write_err.
  logic novmin_write_err;
  bit   sweep_quiet;

  // BUILD WITHOUT THE ROM AND CAM TESTS
  // Its answer to the last write, for the tests of RC_EN.
  logic norc_write_err;

  // APB AND TAP DRIVERS
  // Inputs change 1 time unit after the rising edge, outputs are sampled 4 units
  // after it, inside the access phase.
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [31:0] rdata, output logic err);
    string message;
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobes : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    #3;
    access_check(pready === 1'b1, $sformatf("pready low in the access phase at 0x%03x", addr));
    rdata        = prdata;
    err          = pslverr;
    access_cycle = cycle;
    access_claim = claim;
    if (write) novmin_write_err = pslverr_novmin;
    // Without the sweep, VMIN_CTRL refuses every write, the sweep registers and
    // IRQ_STATUS.VMIN_DONE read zero and FEATURE.VMIN is clear.
    sweep_quiet = nominal && !vmin_status_drv.busy;
    if (write && addr == VminCtrlAddr) begin
      access_check(pslverr_novmin === 1'b1, "build without the sweep accepted a VMIN_CTRL write");
    end else if (sweep_quiet) begin
      access_check(
          pslverr_novmin === pslverr, $sformatf(
          "build without the sweep pslverr %b, default %b at 0x%03x", pslverr_novmin, pslverr, addr
          ));
    end
    if (!write) begin
      message = $sformatf("build without the sweep reads 0x%08x at 0x%03x", prdata_novmin, addr);
      if (addr inside {VminCtrlAddr, VminStatusAddr, VminLogAddr}) begin
        access_check(prdata_novmin === 32'h0, message);
      end else if (addr == FeatureAddr) begin
        access_check(prdata_novmin === (prdata & ~FeatureVminBit), message);
      end else if (addr == IrqStatusAddr) begin
        access_check((prdata_novmin & IrqVminBit) === 32'h0, message);
      end
    end
    // Without the ROM and CAM tests, RC_EN refuses every write, the RC_*
    // registers read zero and FEATURE.ROMCAM is clear. Everything else answers
    // as the default build.
    if (write) norc_write_err = pslverr_norc;
    if (write && addr == RcEnOffset) begin
      access_check(pslverr_norc === 1'b1,
                   "build without the ROM and CAM tests accepted an RC_EN write");
    end else begin
      access_check(pslverr_norc === pslverr, $sformatf(
                   "build without the ROM and CAM tests pslverr %b, default %b at 0x%03x",
                   pslverr_norc,
                   pslverr,
                   addr
                   ));
    end
    if (!write) begin
      message = $sformatf(
          "build without the ROM and CAM tests reads 0x%08x at 0x%03x, default 0x%08x",
          prdata_norc,
          addr,
          prdata
      );
      if (addr inside {RcEnOffset, RcStatusOffset, RcFirstOffset, RcCountOffset, RcSig0Offset,
                       RcSig1Offset}) begin
        access_check(prdata_norc === 32'h0, message);
      end else if (addr == FeatureAddr) begin
        access_check(prdata_norc === (prdata & ~FeatureRomCamBit), message);
      end else begin
        access_check(prdata_norc === prdata, message);
      end
    end
    // Without the ECC log, ECC_CTRL and ECC_CMD refuse every write, the other
    // ECC registers and causes read zero and ECC_CTRL keeps its reset value.
    if (write && (addr == EccCtrlAddr || addr == EccCmdAddr)) begin
      access_check(pslverr_noecc === 1'b1, $sformatf(
                   "build without the log accepted a write to 0x%03x", addr));
    end else begin
      access_check(
          pslverr_noecc === pslverr, $sformatf(
          "build without the log pslverr %b, default %b at 0x%03x", pslverr_noecc, pslverr, addr));
    end
    if (!write) begin
      message = $sformatf("build without the log reads 0x%08x at 0x%03x", prdata_noecc, addr);
      if (addr == EccCtrlAddr) begin
        access_check(prdata_noecc === EccCtrlAtReset, message);
      end else if (addr inside {EccCmdAddr, EccStatusAddr, EccCount0Addr, EccCount1Addr, EccSelAddr,
                                EccEntry0Addr, EccEntry1Addr, EccMemAddr}) begin
        access_check(prdata_noecc === 32'h0, message);
      end else if (addr == FeatureAddr) begin
        access_check(prdata_noecc === (prdata & ~FeatureEccBit), message);
      end else if (addr == IrqStatusAddr) begin
        access_check((prdata_noecc & IrqEccBits) === 32'h0, message);
      end
    end
    // The minimal build refuses every command to the units it leaves out and
    // reads their status as zero. Everything else answers as the default build.
    if (write && (addr == DumpCtrlAddr || addr == IstCtrlAddr || addr == FuseCtrlAddr)) begin
      access_check(pslverr_min === 1'b1, $sformatf("minimal build accepted a write to 0x%03x", addr
                   ));
      if (addr == FuseCtrlAddr && data[FuseCtrlProgramLsb]) min_prog_refused = 1'b1;
    end else begin
      access_check(pslverr_min === pslverr, $sformatf(
                   "minimal build pslverr %b, default %b at 0x%03x", pslverr_min, pslverr, addr));
    end
    if (!write && (addr == DumpDataAddr || addr == DumpStatusAddr || addr == IstStatusAddr ||
                   addr == DumpCtrlAddr)) begin
      access_check(prdata_min === 32'h0, $sformatf(
                   "minimal build reads 0x%08x at 0x%03x", prdata_min, addr));
    end
    if (!write && addr == FuseStatusAddr) begin
      access_check(
          prdata_min === ((prdata & ~FuseStatusRefusedMask) |
                            (min_prog_refused ? FuseStatusRefusedMask : 32'h0)),
          $sformatf(
          "minimal build FUSE_STATUS 0x%08x, default 0x%08x, REFUSED expected %b",
          prdata_min,
          prdata,
          min_prog_refused
          ));
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_err = 1'b0, input logic [3:0] strobes = 4'hf);
    logic  [31:0] rdata;
    logic         err;
    string        message;
    apb_access(1'b1, addr, data, strobes, rdata, err);
    message = $sformatf(
        "write 0x%08x to 0x%03x strobes %h: pslverr %b, expected %b",
        data,
        addr,
        strobes,
        err,
        expect_err
    );
    // An error the test asks for is its own check
    if (expect_err) check(err === expect_err, message);
    else access_check(err === expect_err, message);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0);
    logic  err;
    string message;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
    message = $sformatf("read of 0x%03x: pslverr %b, expected %b", addr, err, expect_err);
    if (expect_err) check(err === expect_err, message);
    else access_check(err === expect_err, message);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === value, $sformatf(
          "%s: read 0x%08x at 0x%03x, expected 0x%08x", what, data, addr, value));
  endtask

  // One TAP request, held with its fields until tap_done as the bridge holds it
  task automatic tap_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    int waited = 0;
    @(posedge clk);
    #1;
    tap_req   = 1'b1;
    tap_we    = write;
    tap_addr  = addr;
    tap_wdata = data;
    #3;
    while (tap_done !== 1'b1) begin
      @(posedge clk);
      #4;
      waited++;
      if (waited > 1) fail("TAP access not done within one cycle of a clash");
    end
    rdata        = tap_rdata;
    err          = tap_err;
    access_cycle = cycle;
    access_claim = claim;
    @(posedge clk);
    #1;
    tap_req = 1'b0;
  endtask

  // REGISTER TABLE HELPERS
  function automatic int reg_index(input logic [11:0] addr);
    for (int i = 0; i < NumRegs; i++) if (RegAddrs[i] == addr) return i;
    return -1;
  endfunction

  // FEATURE values from the interface: lanes, and the self-test, fuse
  // programming and the dump as built.
  function automatic logic [31:0] feature_value(input int unsigned lanes, input bit options);
    return FeatureReset | (32'(lanes) << FeatureLanesLsb) | FeatureEccBit | FeatureVminBit |
        FeatureRomCamBit |
        (options ? FeatureSelftestMask | FeatureFuseProgMask | FeatureDumpMask : 32'h0);
  endfunction

  function automatic logic [31:0] expected_reset(input int i);
    if (RegAddrs[i] == FeatureAddr) return feature_value(2, 1'b1);
    if (RegAddrs[i] == EccCtrlAddr) return EccCtrlAtReset;
    if (RegAddrs[i] == VminCtrlAddr) return VminCtrlAtReset;
    // VMIN_STATUS shows the sweep's status input, whose NOMINAL the bench drives
    if (RegAddrs[i] == VminStatusAddr) return vmin_status_word(vmin_status_now());
    // STATUS.QACK shows the register block's acknowledge input as the bench
    // drives it; its synchronizer, which resets to 1, is in the top level
    if (RegAddrs[i] == StatusAddr)
      return RegResets[i] & RegRdMasks[i] & ~StatusQackMask | (qack ? StatusQackMask : 32'h0);
    return RegResets[i] & RegRdMasks[i];
  endfunction

  task automatic take_snapshot(output logic [31:0] values[NumRegs]);
    for (int i = 0; i < NumRegs; i++) apb_read(RegAddrs[i], values[i]);
  endtask

  task automatic expect_unchanged(input logic [31:0] prior[NumRegs], input string what);
    logic [31:0] now;
    for (int i = 0; i < NumRegs; i++) begin
      apb_read(RegAddrs[i], now);
      check(now === prior[i], $sformatf(
            "%s changed 0x%03x from 0x%08x to 0x%08x", what, RegAddrs[i], prior[i], now));
    end
  endtask

  // A refused write raises pslverr, sends nothing and changes no register, but
  // a refused program command sets FUSE_STATUS.REFUSED.
  task automatic expect_refused(input logic [11:0] addr, input logic [31:0] data, input string what,
                                input logic [3:0] strobes = 4'hf);
    logic           [         31:0] prior      [NumRegs];
    int                             starts0;
    int                             stops0;
    int                             ucw0;
    int                             bus0;
    int                             ist0;
    int                             dump0;
    int                             vmin0;
    abr_vmin_ctrl_t                 vmin_ctrl0;
    int                             commands0;
    abr_run_cfg_t                   cfg0;
    abr_bus_req_t                   req0;
    abr_ecc_ctrl_t                  ecc_ctrl0;
    logic           [EccIndexW-1:0] ecc_sel0;
    take_snapshot(prior);
    ecc_ctrl0  = ecc_ctrl;
    ecc_sel0   = ecc_sel;
    starts0    = starts;
    stops0     = stops;
    ist0       = ist_starts;
    dump0      = dump_starts;
    vmin0      = vmin_starts;
    vmin_ctrl0 = vmin_ctrl;
    commands0  = commands_sent();
    ucw0       = uc_writes;
    bus0       = bus_seen.size();
    cfg0       = cfg;
    req0       = rep_req;
    apb_write(addr, data, 1'b1, strobes);
    repeat (4) @(posedge clk);
    check(
        starts == starts0 && stops == stops0 && ist_starts == ist0 &&
          dump_starts == dump0 && vmin_starts == vmin0 && commands_sent() == commands0,
        {what, ": refused write sent a command"});
    check(uc_writes == ucw0, {what, ": refused write reached the microcode store"});
    check(bus_seen.size() == bus0 && rep_req === req0, {what, ": refused write sent a record"});
    check(cfg === cfg0, {what, ": refused write changed the run settings"});
    check(vmin_ctrl === vmin_ctrl0, {what, ": refused write changed the sweep settings"});
    check(ecc_ctrl === ecc_ctrl0 && ecc_sel === ecc_sel0, {
          what, ": refused write changed an ECC log output"});
    if (addr == FuseCtrlAddr && data[FuseCtrlProgramLsb]) begin
      prior[reg_index(FuseStatusAddr)] |= FuseStatusRefusedMask;
    end
    expect_unchanged(prior, what);
  endtask

  task automatic reset_dut(input int cycles = 5);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic set_open();
    vmin_status_drv.busy = 1'b0;
    nominal              = 1'b1;
    busy                 = 1'b0;
    chain_busy           = 1'b0;
    fuse_busy            = 1'b0;
    loaded               = 1'b1;
    ready                = 1'b0;
    qreq                 = 1'b0;
    qack                 = 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_record_done();
    int          waited = 0;
    logic [31:0] status;
    do begin
      apb_read(RepStatusAddr, status);
      if (++waited > 20) fail("record answer never arrived");
    end while (status[RepStatusBusyLsb]);
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    for (int i = 0; i < NumRegs; i++) begin
      apb_read(RegAddrs[i], data);
      check(data === expected_reset(i), $sformatf(
            "reset value of 0x%03x is 0x%08x, expected 0x%08x", RegAddrs[i], data, expected_reset(i)
            ));
      if (RegAddrs[i] == FeatureAddr) begin
        check(prdata_min === feature_value(1, 1'b0), $sformatf(
              "minimal build FEATURE 0x%08x", prdata_min));
      end
    end
    check(
        cfg.mode === abr_mode_e'(CtrlReset[CtrlModeLsb+:CtrlModeWidth]) &&
          cfg.passes === CtrlReset[CtrlPassesLsb+:CtrlPassesWidth] &&
          cfg.budget === BudgetReset[BudgetMemsLsb+:BudgetMemsWidth] &&
          cfg.algo === abr_algo_e'(AlgoReset[AlgoSelLsb+:AlgoSelWidth]) &&
          cfg.bg_mask === RunoptReset[RunoptBgLsb+:RunoptBgWidth] &&
          cfg.retention === RetentionReset[RetentionCyclesLsb+:RetentionCyclesWidth] &&
          cfg.mem_en === {MemEn1Reset[15:0], MemEn0Reset},
        "run settings at reset differ from the register table");
    check(
        !start && !stop && !swq && !rep_req.valid && !irq && !uc_we && mem_sel == 0 &&
          !ist_start && !dump_start && !dump_pop && dump_index == 0 && !ecc_cmd.valid &&
          ecc_sel == 0 && !claim && !vmin_start &&
          vmin_ctrl === vmin_ctrl_of(
        VminCtrlAtReset) && !irq_novmin && !qack_ok && ecc_ctrl_word(ecc_ctrl
        ) === EccCtrlAtReset && !irq_noecc, "an output is active at reset");
  endtask

  // Write a value to a register, read it back masked by the readable bits.
  task automatic write_back(input logic [11:0] addr, input logic [31:0] data, input string what);
    int i = reg_index(addr);
    apb_write(addr, data);
    expect_read(addr, data & RegWrMasks[i] & RegRdMasks[i], what);
  endtask

  task automatic test_access();
    logic      [31:0] data;
    logic      [31:0] prior   [NumRegs];
    abr_elem_t        element;

    // Plain settings
    write_back(CtrlAddr, 32'hffff_fe21, "CTRL");
    check(cfg.mode === ModeAnalyze && cfg.passes === 2'd2 && swq === 1'b0, "CTRL outputs");
    write_back(CtrlAddr, 32'h0000_0132, "CTRL");
    check(cfg.mode === ModeRepair && cfg.passes === 2'd3 && swq === 1'b1, "CTRL outputs");
    write_back(BudgetAddr, 32'hffff_ffc1, "BUDGET");
    check(cfg.budget === 6'd1, "BUDGET output");
    write_back(BudgetAddr, 32'd48, "BUDGET");
    check(cfg.budget === 6'd48, "BUDGET output");
    write_back(AlgoAddr, 32'hffff_fff4, "ALGO");
    check(cfg.algo === AlgoProgram, "ALGO output");
    write_back(RunoptAddr, 32'hffff_ffff, "RUNOPT");
    check(cfg.fast_col && cfg.complement && cfg.bg_mask === 4'hf, "RUNOPT outputs");
    write_back(RunoptAddr, 32'h0000_0020, "RUNOPT");
    check(!cfg.fast_col && !cfg.complement && cfg.bg_mask === 4'h2, "RUNOPT outputs");
    write_back(RetentionAddr, 32'hffff_ffff, "RETENTION");
    write_back(RetentionAddr, 32'h00a5_5a5a, "RETENTION");
    check(cfg.retention === 24'ha55a5a, "RETENTION output");
    write_back(MemEn0Addr, 32'h1234_5678, "MEM_EN0");
    write_back(MemEn1Addr, 32'hffff_9abc, "MEM_EN1");
    check(cfg.mem_en === 48'h9abc_1234_5678, "MEM_EN outputs");
    write_back(MemSelAddr, 32'hffff_ffef, "MEM_SEL");
    check(mem_sel === 6'd47, "MEM_SEL output");
    write_back(IrqEnableAddr, 32'hffff_fff0, "IRQ_ENABLE");
    write_back(FusePulseAddr, 32'hdead_beef, "FUSE_PULSE");
    check(fuse_pulse === 16'hbeef, "FUSE_PULSE output");
    write_back(FusePulseAddr, 32'h0000_0001, "FUSE_PULSE");

    // CHAIN_DATA shows a readout word only while one waits, and takes a write
    // only while a load waits
    chain_data = 32'h5a5a_0ff0;
    expect_read(ChainDataAddr, 32'h0, "CHAIN_DATA with no word");
    chain_word = 1'b1;
    expect_read(ChainDataAddr, 32'h5a5a_0ff0, "CHAIN_DATA readout word");
    chain_loading = 1'b1;
    expect_read(ChainDataAddr, 32'h0, "CHAIN_DATA during a load");
    apb_write(ChainDataAddr, 32'hdead_beef);
    @(posedge clk);
    check(data_writes == 1 && data_written === 32'hdead_beef, "CHAIN_DATA write not passed on");
    check(data_reads == 3, $sformatf("%0d CHAIN_DATA read pulses, expected 3", data_reads));
    chain_word = 1'b0;
    expect_refused(ChainDataAddr, 32'h0123_4567, "CHAIN_DATA while the load shifts");
    chain_loading = 1'b0;
    expect_refused(ChainDataAddr, 32'h0123_4567, "CHAIN_DATA with no load");
    chain_word = 1'b1;
    expect_refused(ChainDataAddr, 32'h0123_4567, "CHAIN_DATA during a readout");
    chain_word = 1'b0;

    // Write-only and command registers read as zero
    expect_read(CmdAddr, 32'h0, "CMD");
    expect_read(RepWrAddr, 32'h0, "REP_WR");
    expect_read(FuseCtrlAddr, 32'h0, "FUSE_CTRL");
    expect_read(ChainCtrlAddr, 32'h0, "CHAIN_CTRL");
    expect_read(IstCtrlAddr, 32'h0, "IST_CTRL");
    expect_read(EccCmdAddr, 32'h0, "ECC_CMD");

    // Read-only registers refuse every write and keep their value
    for (int i = 0; i < NumRegs; i++) begin
      if (RegWrMasks[i] == 0) begin
        take_snapshot(prior);
        apb_write(RegAddrs[i], 32'hffff_ffff, 1'b1);
        apb_write(RegAddrs[i], 32'h0, 1'b1);
        expect_unchanged(prior, "write to a read-only register");
      end
    end

    // Microcode element, with bit 12 unused in both directions
    write_back(UcAddrAddr, 32'hffff_fff5, "UC_ADDR");
    check(uc_addr === 4'd5, "UC_ADDR output");
    data = (32'd1 << UcDataLastLsb) | (32'd1 << UcDataChkLsb) | (32'd2 << UcDataDirLsb) |
        (32'd5 << UcDataNumOpsLsb) | (32'ha5a << UcDataOpsLsb) | (32'd1 << 12) | 32'hffe0_0000;
    apb_write(UcDataAddr, data);
    element = '{
        last: 1'b1,
        pause: 1'b0,
        chk: 1'b1,
        dir: DirEither,
        num_ops: 3'd5,
        ops: 12'ha5a
    };
    check(uc_writes == 1 && uc_last_write === element && uc_last_addr === 4'd5, $sformatf(
          "microcode write %0d times, element 0x%05x at %0d", uc_writes, uc_last_write, uc_last_addr
          ));
    expect_read(UcDataAddr, data & UcDataRdMask, "UC_DATA");
    check(UcDataRdMask[12] === 1'b0, "UC_DATA bit 12 is mapped");
    write_back(UcAddrAddr, 32'd6, "UC_ADDR");
    uc_store[6] = '{
        last: 1'b0,
        pause: 1'b1,
        chk: 1'b0,
        dir: DirDown,
        num_ops: 3'd6,
        ops: 12'hfff
    };
    expect_read(UcDataAddr,
                (32'd1 << UcDataPauseLsb) | (32'd1 << UcDataDirLsb) |
                (32'd6 << UcDataNumOpsLsb) | (32'hfff << UcDataOpsLsb),
                "UC_DATA read");

    // Status mirrors its inputs
    loaded  = 1'b1;
    ready   = 1'b1;
    qreq    = 1'b1;
    qack    = 1'b1;
    stopped = 1'b1;
    expect_read(StatusAddr,
                (32'd1 << StatusLoadedLsb) | (32'd1 << StatusReadyLsb) |
                (32'd1 << StatusQreqLsb) | (32'd1 << StatusQackLsb) | (32'd1 << StatusOpenLsb) |
                (32'd1 << StatusStoppedLsb),
                "STATUS");
    busy = 1'b1;
    expect_read(StatusAddr,
                (32'd1 << StatusBusyLsb) | (32'd1 << StatusLoadedLsb) |
                (32'd1 << StatusReadyLsb) | (32'd1 << StatusQreqLsb) | (32'd1 << StatusQackLsb) |
                (32'd1 << StatusStoppedLsb),
                "STATUS busy");
    busy      = 1'b0;
    loaded    = 1'b0;
    ready     = 1'b0;
    qreq      = 1'b0;
    qack      = 1'b0;
    stopped   = 1'b0;
    done_bits = 48'ha5a5_0123_4567;
    fail_bits = 48'h5a5a_89ab_cdef;
    expect_read(Done0Addr, 32'h0123_4567, "DONE0");
    expect_read(Done1Addr, 32'h0000_a5a5, "DONE1");
    expect_read(Fail0Addr, 32'h89ab_cdef, "FAIL0");
    expect_read(Fail1Addr, 32'h0000_5a5a, "FAIL1");
    mem_info = '{
        state: StRetestFail,
        early: 1'b1,
        passes: 2'd3,
        new_rows: 3'd4,
        new_cols: 3'd6
    };
    expect_read(MemStatusAddr,
                (32'd4 << MemStatusStateLsb) | (32'd1 << MemStatusEarlyLsb) |
                (32'd3 << MemStatusPassesLsb) | (32'd4 << MemStatusNewRowsLsb) |
                (32'd6 << MemStatusNewColsLsb),
                "MEM_STATUS");
    powerup_cycles  = 16'hbeef;
    analysis_cycles = 16'h07d0;
    expect_read(PowerupCyclesAddr, 32'h0000_beef, "POWERUP_CYCLES");
    expect_read(AnalysisCyclesAddr, 32'h0000_07d0, "ANALYSIS_CYCLES");
    fuse_busy    = 1'b1;
    chain_busy   = 1'b1;
    fuse_append  = 8'd128;
    fuse_records = 8'd201;
    expect_read(
        FuseStatusAddr,
        FuseStatusBusyMask | (32'd128 << FuseStatusAppendLsb) | (32'd201 << FuseStatusRecordsLsb),
        "FUSE_STATUS");
    expect_read(ChainStatusAddr, ChainStatusBusyMask, "CHAIN_STATUS");
    {fuse_busy, fuse_vfail, fuse_full, fuse_retry} = 4'b0100;
    expect_read(FuseStatusAddr,
                FuseStatusVerifyFailMask | (32'd128 << FuseStatusAppendLsb) |
                (32'd201 << FuseStatusRecordsLsb),
                "FUSE_STATUS verify");
    {fuse_vfail, fuse_full, fuse_retry} = 3'b011;
    fuse_append                         = 8'd0;
    fuse_records                        = 8'd0;
    expect_read(FuseStatusAddr, FuseStatusFullMask | FuseStatusHeaderRetryMask, "FUSE_STATUS full");
    {fuse_full, fuse_retry}                = 2'b00;
    {chain_busy, chain_failed, chain_word} = 3'b011;
    expect_read(ChainStatusAddr, ChainStatusFailedMask | ChainStatusWordMask, "CHAIN_STATUS");
    {chain_failed, chain_word} = 2'b00;
    expect_read(DumpStatusAddr, DumpStatusReset, "DUMP_STATUS");
    expect_read(DumpDataAddr, DumpDataReset, "DUMP_DATA");
    expect_read(IstStatusAddr, IstStatusReset, "IST_STATUS");

    // Dump index, dump status and in-system test status
    write_back(DumpCtrlAddr, 32'hffff_eefe & ~DumpCtrlStartMask, "DUMP_CTRL INDEX 46");
    check(dump_index === 6'd46 && dump_starts == 0, "DUMP_CTRL INDEX output");
    ist_status = '{busy: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusBusyMask, "IST_STATUS.BUSY");
    ist_status = '{selftest_done: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusSelftestDoneMask, "IST_STATUS.SELFTEST_DONE");
    ist_status = '{selftest_fail: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusSelftestFailMask, "IST_STATUS.SELFTEST_FAIL");
    ist_status = '{done: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusDoneMask, "IST_STATUS.DONE");
    ist_status = '{timeout: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusTimeoutMask, "IST_STATUS.TIMEOUT");
    ist_status = '{stopped: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusStoppedMask, "IST_STATUS.STOPPED");
    ist_status = '{fail: 1'b1, default: 1'b0};
    expect_read(IstStatusAddr, IstStatusFailMask, "IST_STATUS.FAIL");
    ist_status = '0;
    dump_level = DumpLevelW'(DumpDepth);
    dump_busy  = 1'b1;
    expect_read(DumpStatusAddr, (32'(DumpDepth) << DumpStatusLevelLsb) | DumpStatusBusyMask,
                "DUMP_STATUS");
    dump_level = '0;
    dump_busy  = 1'b0;
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [31:0] prior[NumRegs];

    // Every unmapped word address and every unaligned address of a register
    take_snapshot(prior);
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (reg_index(12'(addr)) < 0) begin
        apb_read(12'(addr), data, 1'b1);
        apb_write(12'(addr), 32'hffff_ffff, 1'b1);
      end
    end
    for (int i = 0; i < NumRegs; i++) begin
      for (int offset = 1; offset < 4; offset++) begin
        apb_read(RegAddrs[i] + 12'(offset), data, 1'b1);
        apb_write(RegAddrs[i] + 12'(offset), 32'h0000_0001, 1'b1);
      end
    end
    expect_unchanged(prior, "unmapped or unaligned access");

    // Cleared strobes
    for (int strobes = 0; strobes < 15; strobes++) begin
      expect_refused(BudgetAddr, 32'd3, "strobe cleared", 4'(strobes));
    end

    // Refused values and their accepted neighbours
    expect_refused(BudgetAddr, 32'd0, "BUDGET 0");
    expect_refused(BudgetAddr, 32'd49, "BUDGET 49");
    expect_refused(BudgetAddr, 32'd63, "BUDGET 63");
    expect_refused(BudgetAddr, 32'h40, "BUDGET 64 wraps to 0");
    expect_refused(CtrlAddr, 32'h13, "MODE 3");
    expect_refused(CtrlAddr, 32'h02, "PASSES 0");
    for (int algo = 5; algo < 8; algo++) expect_refused(AlgoAddr, 32'(algo), "ALGO 5 to 7");
    expect_refused(RunoptAddr, 32'h0000_0003, "RUNOPT.BG 0");
    expect_refused(MemSelAddr, 32'd48, "MEM_SEL 48");
    expect_refused(MemSelAddr, 32'd63, "MEM_SEL 63");
    apb_write(BudgetAddr, 32'd1);
    apb_write(BudgetAddr, 32'd48);
    apb_write(CtrlAddr, 32'h32);
    apb_write(CtrlAddr, 32'h10);
    apb_write(AlgoAddr, 32'd4);
    apb_write(RunoptAddr, 32'h10);
    apb_write(MemSelAddr, 32'd47);

    // Fuse and chain commands before the broadcast
    expect_refused(FuseCtrlAddr, 32'h1, "FUSE_CTRL before the broadcast");
    expect_refused(ChainCtrlAddr, 32'h1, "CHAIN_CTRL READ before the broadcast");
    expect_refused(ChainCtrlAddr, 32'h2, "CHAIN_CTRL LOAD before the broadcast");
    // Dump and in-system test commands before the broadcast, out of range or busy
    expect_refused(DumpCtrlAddr, 32'h0000_0301, "DUMP_CTRL START before the broadcast");
    expect_refused(IstCtrlAddr, 32'h1, "IST_CTRL START before the broadcast");
    expect_refused(DumpCtrlAddr, 32'h0000_3000, "DUMP_CTRL INDEX 48");
    expect_refused(DumpCtrlAddr, 32'h0000_3f00, "DUMP_CTRL INDEX 63");
    busy = 1'b1;
    expect_refused(DumpCtrlAddr, 32'h0000_0500, "DUMP_CTRL INDEX while busy");
    busy   = 1'b0;

    // Start, records and microcode against the open rule
    loaded = 1'b0;
    expect_refused(CmdAddr, 32'h1, "START before the broadcast");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR before the broadcast");
    expect_refused(RepSelAddr, 32'h0_1000, "REP_SEL before the broadcast");
    set_open();
    ready = 1'b1;
    expect_refused(CmdAddr, 32'h1, "START with the home node released");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR with the home node released");
    expect_refused(RepSelAddr, 32'h0_1005, "REP_SEL with the home node released");
    set_open();
    busy = 1'b1;
    expect_refused(CmdAddr, 32'h1, "START while busy");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR while busy");
    expect_refused(RepSelAddr, 32'h0_1005, "REP_SEL while busy");
    expect_refused(UcDataAddr, 32'h1f_ffff, "UC_DATA while busy");
    set_open();
    chain_busy = 1'b1;
    expect_refused(CmdAddr, 32'h1, "START while the chain shifts");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR while the chain shifts");
    set_open();
    fuse_busy = 1'b1;
    expect_refused(CmdAddr, 32'h1, "START while the fuses are read");
    expect_refused(RepSelAddr, 32'h0_1005, "REP_SEL while the fuses are read");
    set_open();
    expect_refused(CmdAddr, 32'h3, "START with STOP");
    expect_refused(ChainCtrlAddr, 32'h3, "CHAIN_CTRL READ with LOAD");

    // Fuse programming needs no quiesce but every unit idle
    for (int mask = 1; mask < 16; mask++) begin
      set_open();
      {busy, chain_busy, fuse_busy} = 3'(mask);
      loaded                        = !mask[3];
      expect_refused(FuseCtrlAddr, 32'h1, $sformatf("FUSE_CTRL with busy inputs %04b", mask[3:0]));
    end
    set_open();
    expect_read(FuseStatusAddr, FuseStatusRefusedMask, "FUSE_STATUS after refused programs");
    set_open();
    ready = 1'b1;
    expect_refused(ChainCtrlAddr, 32'h1, "CHAIN_CTRL READ with the home node released");
    expect_refused(ChainCtrlAddr, 32'h2, "CHAIN_CTRL LOAD with the home node released");
    // Only an accepted program command clears FUSE_STATUS.REFUSED
    expect_refused(FuseCtrlAddr, 32'h0, "FUSE_CTRL without PROGRAM, strobe cleared", 4'h7);
    apb_write(FuseCtrlAddr, 32'h0);
    expect_read(FuseStatusAddr, FuseStatusRefusedMask, "FUSE_STATUS after a write without PROGRAM");
    apb_write(FuseCtrlAddr, 32'h1);
    repeat (2) @(posedge clk);
    check(programs == 1, $sformatf("%0d program pulses, expected 1", programs));
    expect_read(FuseStatusAddr, 32'h0, "FUSE_STATUS after an accepted program command");
    expect_refused(FuseCtrlAddr, 32'h1, "FUSE_CTRL.PROGRAM with a strobe cleared", 4'hb);
    apb_write(FuseCtrlAddr, 32'h1);
    expect_read(FuseStatusAddr, 32'h0, "FUSE_STATUS after a second accepted program command");
    repeat (2) @(posedge clk);
    check(programs == 2, $sformatf("%0d program pulses, expected 2", programs));
    qreq = 1'b1;
    qack = 1'b1;
    apb_write(ChainCtrlAddr, 32'h0);
    apb_write(ChainCtrlAddr, 32'h1);
    apb_write(ChainCtrlAddr, 32'h2);
    repeat (2) @(posedge clk);
    check(chain_reads == 1 && chain_loads == 1, $sformatf(
          "%0d readout and %0d load pulses, expected 1 each", chain_reads, chain_loads));
    set_open();

    // A record in flight closes the access
    bus_enable = 1'b0;
    apb_write(RepWrAddr, 32'h0_1005);
    expect_refused(CmdAddr, 32'h1, "START with a record in flight");
    expect_refused(RepWrAddr, 32'h0_1006, "REP_WR with a record in flight");
    expect_refused(RepSelAddr, 32'h0_1006, "REP_SEL with a record in flight");
    expect_refused(FuseCtrlAddr, 32'h1, "FUSE_CTRL with a record in flight");
    expect_refused(ChainCtrlAddr, 32'h1, "CHAIN_CTRL with a record in flight");
    bus_enable = 1'b1;
    wait_record_done();
  endtask

  // One cycle that leaves the armed flag set (acknowledge seen low) or clear
  // (request low with the acknowledge high)
  task automatic quiesce_history(input bit seen_low);
    @(posedge clk);
    #1;
    qreq = seen_low;
    qack = !seen_low;
    @(posedge clk);
    #1;
  endtask

  // OPEN for every combination of its inputs, from the interface definition,
  // after each history of the acknowledge. The acknowledge counts only while
  // the request is high, and only once seen low since the request last fell.
  task automatic test_open();
    logic [31:0] data;
    logic        expected;
    logic        counted;
    for (int history = 0; history < 2; history++) begin
      for (int mask = 0; mask < 128; mask++) begin
        quiesce_history(history[0]);
        {loaded, busy, chain_busy, fuse_busy, ready, qreq, qack} = 7'(mask);
        counted = qreq & qack & history[0];
        expected = loaded & ~busy & ~chain_busy & ~fuse_busy & (~ready | counted);
        apb_read(StatusAddr, data);
        check(
            data[StatusOpenLsb] === expected && data[StatusQackLsb] === qack &&
              data[StatusQreqLsb] === qreq,
            $sformatf(
            "STATUS 0x%08x for inputs %07b after the acknowledge was %s",
            data,
            mask[6:0],
            history[0] ? "seen low" : "high with the request low"
            ));
        check(qack_ok === counted, $sformatf(
              "qack_ok_o %b for inputs %07b, history %0d", qack_ok, mask[6:0], history));
      end
    end
    set_open();
  endtask

  // Quiesce ending: the request has fallen and the acknowledge is still high.
  // Every command that needs the access open is refused, over APB and the TAP,
  // and the same commands are accepted with request and acknowledge high.
  task automatic test_quiesce_window();
    logic [31:0] data;
    logic        err;
    int          prior;
    set_open();
    ready = 1'b1;
    qreq  = 1'b1;
    qack  = 1'b1;
    apb_write(CtrlAddr, 32'h12 | CtrlSwqMask);
    qreq = 1'b0;
    apb_write(CtrlAddr, 32'h12);
    expect_refused(ChainCtrlAddr, ChainCtrlReadMask, "CHAIN_CTRL.READ while quiesce ends");
    expect_refused(ChainCtrlAddr, ChainCtrlLoadMask, "CHAIN_CTRL.LOAD while quiesce ends");
    expect_read(StatusAddr, StatusLoadedMask | StatusReadyMask | StatusQackMask,
                "STATUS with the request fallen and the acknowledge high");
    expect_refused(CmdAddr, CmdStartMask, "CMD.START while quiesce ends");
    expect_refused(DumpCtrlAddr, 32'h0000_0101, "DUMP_CTRL.START while quiesce ends");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR while quiesce ends");
    expect_refused(RepSelAddr, 32'h0_1005, "REP_SEL while quiesce ends");
    expect_refused(IstCtrlAddr, IstCtrlStartMask, "IST_CTRL.START while quiesce ends");
    prior = commands_sent();
    tap_access(1'b1, ChainCtrlAddr, ChainCtrlReadMask, data, err);
    repeat (2) @(posedge clk);
    check(err, "TAP CHAIN_CTRL.READ accepted while quiesce ends");
    check(commands_sent() == prior, "TAP CHAIN_CTRL.READ sent a command while quiesce ends");
    // Fuse programming does not depend on the handshake
    apb_write(FuseCtrlAddr, FuseCtrlProgramMask);
    repeat (2) @(posedge clk);
    check(programs == 1, "FUSE_CTRL.PROGRAM refused while quiesce ends");

    // The home node drops the acknowledge and acknowledges the new request:
    // one pulse per accepted command
    qack = 1'b0;
    @(posedge clk);
    #1;
    qreq = 1'b1;
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_read(
        StatusAddr,
        StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask | StatusOpenMask,
        "STATUS with request and acknowledge high");
    apb_write(ChainCtrlAddr, ChainCtrlReadMask);
    apb_write(ChainCtrlAddr, ChainCtrlLoadMask);
    tap_access(1'b1, ChainCtrlAddr, ChainCtrlReadMask, data, err);
    repeat (2) @(posedge clk);
    check(!err, "TAP CHAIN_CTRL.READ refused with request and acknowledge high");
    check(chain_reads == 2 && chain_loads == 1, $sformatf(
          "%0d readout and %0d load pulses, expected 2 and 1", chain_reads, chain_loads));
    apb_write(CmdAddr, CmdStartMask);
    repeat (2) @(posedge clk);
    check(starts == 1, "CMD.START refused with request and acknowledge high");
  endtask

  task automatic test_commands();
    logic [31:0] data;
    logic        err;
    set_open();

    // Start when open gives one pulse
    apb_write(CmdAddr, 32'h1);
    repeat (3) @(posedge clk);
    check(starts == 1 && stops == 0, $sformatf("%0d starts, %0d stops", starts, stops));

    // Stop while idle is ignored, stop while busy gives one pulse
    apb_write(CmdAddr, 32'h2);
    repeat (3) @(posedge clk);
    check(stops == 0, "stop while idle was passed on");
    busy = 1'b1;
    apb_write(CmdAddr, 32'h2);
    repeat (3) @(posedge clk);
    check(stops == 1, "stop while busy was not passed on");
    busy = 1'b0;

    // A TAP start right behind an APB start is refused in that cycle
    fork
      apb_write(CmdAddr, 32'h1);
      begin
        @(posedge clk);
        @(posedge clk);
        tap_access(1'b1, CmdAddr, 32'h1, data, err);
        check(err, "second start right after the first was accepted");
      end
    join
    repeat (3) @(posedge clk);
    check(starts == 2, $sformatf("%0d starts after the double start", starts));
  endtask

  task automatic test_repair();
    logic         [31:0] data;
    abr_bus_req_t        sent;
    set_open();
    apb_write(IrqStatusAddr, IrqStatusLoadedMask);

    // Write accepted by the bus
    bus_answer = '{hit: 1'b1, refuse: 1'b0, en: 1'b0, fused: 1'b0, block: '0, addr: '0};
    apb_write(RepWrAddr, 32'hfff4_7a55);
    apb_read(StatusAddr, data);
    check(data[StatusRecBusyLsb] || bus_seen.size() != 0, "record not shown in flight");
    wait_record_done();
    check(bus_seen.size() == 1, "record not sent once");
    sent = bus_seen.pop_front();
    check(sent.op === BusWrite && sent.rec === abr_rep_rec_t'(20'h4_7a55), $sformatf(
          "record sent as op %0d rec 0x%05x", sent.op, sent.rec));
    expect_read(RepStatusAddr, 32'h0, "REP_STATUS after an accepted write");
    expect_read(IrqStatusAddr, 32'h0, "IRQ_STATUS after an accepted write");

    // Write refused by the bus
    bus_answer.refuse = 1'b1;
    apb_write(RepWrAddr, 32'h0_0123);
    wait_record_done();
    void'(bus_seen.pop_front());
    expect_read(RepStatusAddr, RepStatusRefusedMask, "REP_STATUS after a refused write");
    expect_read(IrqStatusAddr, IrqStatusRefusedMask, "IRQ_STATUS after a refused write");
    apb_write(IrqStatusAddr, IrqStatusRefusedMask);

    // Query of an enabled common column
    bus_answer = '{hit: 1'b1, refuse: 1'b0, en: 1'b1, fused: 1'b0, block: 2'd3, addr: 9'h14f};
    apb_write(RepSelAddr, 32'h000c_2600);
    expect_read(RepSelAddr, 32'h000c_2600, "REP_SEL");
    wait_record_done();
    sent = bus_seen.pop_front();
    check(sent.op === BusQuery && sent.rec === abr_rep_rec_t'(20'hc_2600), "query sent");
    expect_read(RepStatusAddr,
                RepStatusValidMask | RepStatusEnMask |
                (32'd3 << RepStatusBlockLsb) | (32'h14f << RepStatusAddrLsb),
                "query result");
    expect_read(IrqStatusAddr, 32'h0, "IRQ_STATUS after a query");

    // Fused flag: shown for an enabled spare, zero for a free one
    bus_answer = '{hit: 1'b1, refuse: 1'b0, en: 1'b0, fused: 1'b1, block: '0, addr: '0};
    apb_write(RepSelAddr, 32'h0000_1100);
    wait_record_done();
    void'(bus_seen.pop_front());
    expect_read(RepStatusAddr, RepStatusValidMask, "query of a free spare with its fused flag set");
    bus_answer = '{hit: 1'b1, refuse: 1'b0, en: 1'b1, fused: 1'b1, block: '0, addr: 9'h1a3};
    apb_write(RepSelAddr, 32'h0002_b000);
    wait_record_done();
    void'(bus_seen.pop_front());
    expect_read(
        RepStatusAddr,
        RepStatusValidMask | RepStatusEnMask | RepStatusFusedMask | (32'h1a3 << RepStatusAddrLsb),
        "query of a fused spare");

    // Query of an absent spare, then a new write clears the result
    bus_answer = '{hit: 1'b0, refuse: 1'b1, en: 1'b0, fused: 1'b0, block: '0, addr: '0};
    apb_write(RepSelAddr, 32'h0004_0800);
    wait_record_done();
    void'(bus_seen.pop_front());
    expect_read(RepStatusAddr, 32'h0, "query of an absent spare");
    expect_read(IrqStatusAddr, 32'h0, "IRQ_STATUS after a refused query");

    // Held request under a slow grant
    bus_enable = 1'b0;
    apb_write(RepWrAddr, 32'h1_2345);
    repeat (10) @(posedge clk);
    check(rep_req.valid && rep_req.rec === abr_rep_rec_t'(20'h1_2345), "request dropped");
    expect_read(StatusAddr, (32'd1 << StatusLoadedLsb) | (32'd1 << StatusRecBusyLsb),
                "STATUS with a record in flight");
    expect_read(RepStatusAddr, RepStatusBusyMask, "REP_STATUS in flight");
    bus_answer = '{hit: 1'b1, refuse: 1'b0, en: 1'b0, fused: 1'b0, block: '0, addr: '0};
    bus_enable = 1'b1;
    wait_record_done();
    void'(bus_seen.pop_front());
    expect_read(StatusAddr, (32'd1 << StatusLoadedLsb) | (32'd1 << StatusOpenLsb),
                "STATUS after the record");
  endtask

  task automatic pulse(ref logic signal);
    @(posedge clk);
    #1;
    signal = 1'b1;
    @(posedge clk);
    #1;
    signal = 1'b0;
  endtask

  task automatic test_irq();
    apb_write(IrqEnableAddr, 32'h0);

    // Each cause alone, then its interrupt once enabled
    pulse(run_done);
    expect_read(IrqStatusAddr, IrqStatusDoneMask, "DONE cause");
    pulse(unrep);
    expect_read(IrqStatusAddr, IrqStatusDoneMask | IrqStatusUnrepMask, "UNREP cause");
    loaded = 1'b1;
    expect_read(IrqStatusAddr, IrqStatusDoneMask | IrqStatusUnrepMask | IrqStatusLoadedMask,
                "LOADED cause");
    check(!irq, "interrupt with every cause disabled");
    apb_write(IrqStatusAddr, IrqStatusLoadedMask);
    repeat (4) @(posedge clk);
    expect_read(IrqStatusAddr, IrqStatusDoneMask | IrqStatusUnrepMask,
                "LOADED held high does not set the cause again");
    for (int cause = 0; cause < 4; cause++) begin
      apb_write(IrqEnableAddr, 32'd1 << cause);
      check(irq === (cause == IrqStatusDoneLsb || cause == IrqStatusUnrepLsb), $sformatf(
            "irq %b with only cause %0d enabled", irq, cause));
    end
    apb_write(IrqEnableAddr, 32'hf);
    apb_write(IrqStatusAddr, IrqStatusDoneMask | IrqStatusUnrepMask);
    check(!irq, "interrupt after every cause was cleared");

    // A cause arriving with its clear stays set
    fork
      apb_write(IrqStatusAddr, IrqStatusDoneMask);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        run_done = 1'b1;
        @(posedge clk);
        #1;
        run_done = 1'b0;
      end
    join
    expect_read(IrqStatusAddr, IrqStatusDoneMask, "cause set in the cycle of its clear");
    check(irq, "interrupt missing");
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    expect_read(IrqStatusAddr, 32'h0, "clear of every cause");
    loaded = 1'b0;
    @(posedge clk);
    #1;
    loaded = 1'b1;
    expect_read(IrqStatusAddr, IrqStatusLoadedMask, "second rising edge of LOADED");
    apb_write(IrqStatusAddr, 32'hf);
  endtask

  // APB and TAP in one cycle: APB first, TAP done in the next cycle.
  task automatic clash(input logic apb_we, input logic [11:0] apb_addr, input logic [31:0] apb_data,
                       input logic tap_write, input logic [11:0] tap_address,
                       input logic [31:0] tap_data, output logic [31:0] apb_rdata,
                       output logic apb_err, output logic [31:0] tap_result,
                       output logic tap_error);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = apb_we;
    paddr   = apb_addr;
    pwdata  = apb_data;
    pstrb   = apb_we ? 4'hf : 4'h0;
    @(posedge clk);
    #1;
    penable   = 1'b1;
    tap_req   = 1'b1;
    tap_we    = tap_write;
    tap_addr  = tap_address;
    tap_wdata = tap_data;
    #3;
    check(tap_done === 1'b0, "TAP access done in the APB access cycle");
    apb_rdata = prdata;
    apb_err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    #3;
    check(tap_done === 1'b1, "TAP access not done in the cycle after the clash");
    tap_result = tap_rdata;
    tap_error  = tap_err;
    @(posedge clk);
    #1;
    tap_req  = 1'b0;
    tap_addr = ~tap_address;
    #3;
    check(tap_done === 1'b0, "TAP access done twice");
  endtask

  task automatic test_tap();
    logic [31:0] data;
    logic [31:0] apb_data;
    logic        err;
    logic        apb_err;

    // Alone: done in the request cycle, same map and errors as APB
    tap_access(1'b0, IdAddr, '0, data, err);
    check(!err && data === IdReset, "TAP read of ID");
    tap_access(1'b1, BudgetAddr, 32'd17, data, err);
    check(!err, "TAP write of BUDGET refused");
    expect_read(BudgetAddr, 32'd17, "BUDGET written over the TAP");
    tap_access(1'b1, BudgetAddr, 32'd0, data, err);
    check(err, "TAP write of BUDGET 0 accepted");
    tap_access(1'b0, 12'h02c, '0, data, err);
    check(err, "TAP read of an unmapped address");
    tap_access(1'b0, 12'h016, '0, data, err);
    check(err, "TAP read of an unaligned address");
    tap_access(1'b1, IdAddr, 32'h0, data, err);
    check(err, "TAP write to a read-only register");
    tap_access(1'b1, FuseCtrlAddr, 32'h1, data, err);
    check(err, "TAP program before the broadcast");
    expect_read(FuseStatusAddr, FuseStatusRefusedMask, "FUSE_STATUS after a refused TAP program");
    loaded = 1'b0;
    tap_access(1'b1, CmdAddr, 32'h1, data, err);
    check(err, "TAP start before the broadcast");
    expect_read(BudgetAddr, 32'd17, "BUDGET after refused TAP writes");

    // APB write and TAP read of one register: the TAP sees the new value
    clash(1'b1, BudgetAddr, 32'd9, 1'b0, BudgetAddr, '0, apb_data, apb_err, data, err);
    check(!apb_err && !err && data === 32'd9, $sformatf("TAP read 0x%08x after APB write", data));

    // APB read and TAP write: APB sees the old value, the TAP write lands
    clash(1'b0, BudgetAddr, '0, 1'b1, BudgetAddr, 32'd33, apb_data, apb_err, data, err);
    check(!apb_err && !err && apb_data === 32'd9, "APB read during a TAP write");
    expect_read(BudgetAddr, 32'd33, "TAP write after APB read");

    // Both write: the TAP value is last
    clash(1'b1, RetentionAddr, 32'h11, 1'b1, RetentionAddr, 32'h22, apb_data, apb_err, data, err);
    check(!apb_err && !err, "double write refused");
    expect_read(RetentionAddr, 32'h22, "TAP write after APB write");

    // An APB error does not spill into the TAP access, and the reverse
    clash(1'b0, 12'h02c, '0, 1'b0, IdAddr, '0, apb_data, apb_err, data, err);
    check(apb_err && !err && data === IdReset, "APB error with a TAP read");
    clash(1'b0, IdAddr, '0, 1'b1, IdAddr, 32'h1, apb_data, apb_err, data, err);
    check(!apb_err && err && apb_data === IdReset, "TAP error with an APB read");

    // Microcode: APB writes, the deferred TAP read sees the element
    write_back(UcAddrAddr, 32'd3, "UC_ADDR");
    clash(1'b1, UcDataAddr, 32'h0012_3456 & UcDataWrMask, 1'b0, UcDataAddr, '0, apb_data, apb_err,
          data, err);
    check(!apb_err && !err && data === (32'h0012_3456 & UcDataRdMask), $sformatf(
          "TAP read 0x%08x of a microcode element written by APB", data));

    // An accepted TAP program command clears FUSE_STATUS.REFUSED
    set_open();
    tap_access(1'b1, FuseCtrlAddr, 32'h1, data, err);
    check(!err, "TAP program with every unit idle refused");
    repeat (2) @(posedge clk);
    check(programs == 1, $sformatf("%0d program pulses after a TAP program", programs));
    expect_read(FuseStatusAddr, 32'h0, "FUSE_STATUS after an accepted TAP program");
  endtask

  // In-system test start against its own open rule, and the TAP right behind it
  task automatic test_ist_start();
    logic [31:0] data;
    logic        err;
    logic        expected;
    logic        swq_set;
    int          prior_starts;
    for (int mask = 0; mask < 128; mask++) begin
      {loaded, busy, chain_busy, fuse_busy, ready, qack, swq_set} = 7'(mask);
      apb_write(CtrlAddr, 32'h12 | (32'(swq_set) << CtrlSwqLsb));
      expected     = loaded & ~busy & ~chain_busy & ~fuse_busy & (~qack | swq_set);
      prior_starts = ist_starts;
      apb_write(IstCtrlAddr, 32'h1, !expected);
      repeat (2) @(posedge clk);
      check(ist_starts == prior_starts + int'(expected), $sformatf(
            "IST_CTRL start gave %0d pulses for inputs %07b", ist_starts - prior_starts, mask[6:0]
            ));
    end
    check(starts == 0 && dump_starts == 0, "IST_CTRL start reached another unit");
    apb_write(CtrlAddr, 32'h12);
    set_open();

    // The start counts as busy in the cycle it leaves
    fork
      apb_write(IstCtrlAddr, 32'h1);
      begin
        @(posedge clk);
        @(posedge clk);
        tap_access(1'b1, CmdAddr, 32'h1, data, err);
        check(err, "CMD start right after an in-system test start was accepted");
      end
    join
    repeat (3) @(posedge clk);
    check(starts == 0, "run started behind an in-system test start");
  endtask

  // Dump start, DUMP_DATA words and removal, from the interface word format
  task automatic test_dump();
    logic          [31:0] data;
    logic                 err;
    abr_dump_rec_t        rec;
    logic          [31:0] word;
    set_open();

    // Start with the index of the same write
    apb_write(DumpCtrlAddr, 32'h0000_2901);
    repeat (2) @(posedge clk);
    check(dump_starts == 1 && dump_index === 6'd41 && starts == 0, "dump start");
    expect_read(DumpCtrlAddr, 32'h0000_2900, "DUMP_CTRL after a start");
    ready = 1'b1;
    expect_refused(DumpCtrlAddr, 32'h0000_0101, "DUMP_CTRL START with the home node released");
    set_open();
    expect_refused(DumpCtrlAddr, 32'h0000_3001, "DUMP_CTRL START with INDEX 48");
    fork
      apb_write(DumpCtrlAddr, 32'h0000_0201);
      begin
        @(posedge clk);
        @(posedge clk);
        tap_access(1'b1, DumpCtrlAddr, 32'h0000_0301, data, err);
        check(err, "second dump start right after the first was accepted");
      end
    join
    repeat (3) @(posedge clk);
    check(dump_starts == 2 && dump_index === 6'd2, "dump start behind a dump start");

    // Empty FIFO: zero, nothing removed, no error
    expect_read(DumpDataAddr, 32'h0, "DUMP_DATA of an empty FIFO");
    check(pops == 0, "read of an empty FIFO removed a word");

    // Words in the FIFO: each read returns the head and removes it
    for (int i = 0; i < 8; i++) begin
      rec = abr_dump_rec_t'($urandom);
      rec.row = RowW'($urandom_range(0, 515));
      dump_head = rec;
      dump_level = DumpLevelW'($urandom_range(1, DumpDepth));
      word = 32'h8000_0000 | (32'(rec.test) << 29) | (32'(rec.multi) << 28) |
          (32'(rec.col) << 26) | (32'(rec.row) << 16) | (32'(rec.hi) << 8) | 32'(rec.lo);
      if (i % 2 == 0) begin
        apb_read(DumpDataAddr, data);
      end else begin
        tap_access(1'b0, DumpDataAddr, '0, data, err);
        check(!err, "TAP read of DUMP_DATA refused");
      end
      check(data === word, $sformatf("DUMP_DATA 0x%08x, expected 0x%08x", data, word));
      check(pops == i + 1, $sformatf("%0d words removed after %0d reads", pops, i + 1));
    end

    // Status reads and writes remove nothing
    expect_read(DumpStatusAddr, 32'(dump_level) << DumpStatusLevelLsb, "DUMP_STATUS");
    apb_write(DumpDataAddr, 32'h0, 1'b1);
    check(pops == 8, "a status read or a refused write removed a word");
    dump_level = '0;
    dump_head  = '0;
  endtask

  // Reset in mid-traffic, then accesses in the first cycle after release.
  task automatic test_first_cycle();
    logic [31:0] data;
    logic        err;
    set_open();
    fuse_busy = 1'b1;
    apb_write(FuseCtrlAddr, 32'h1, 1'b1);
    fuse_busy = 1'b0;
    expect_read(FuseStatusAddr, FuseStatusRefusedMask, "FUSE_STATUS before the reset");
    apb_write(BudgetAddr, 32'd5);
    apb_write(CtrlAddr, 32'h131);
    pulse(run_done);
    bus_enable = 1'b0;
    apb_write(RepWrAddr, 32'h0_1005);
    check(rep_req.valid, "record not requested");

    // Reset during an access phase with a TAP request waiting behind it
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = AlgoAddr;
    pwdata  = 32'd2;
    pstrb   = 4'hf;
    @(posedge clk);
    #1;
    penable   = 1'b1;
    tap_req   = 1'b1;
    tap_we    = 1'b1;
    tap_addr  = MemSelAddr;
    tap_wdata = 32'd7;
    #2;
    rst_n  = 1'b0;
    loaded = 1'b0;
    #1;
    check(pready === 1'b0, "pready high in reset");
    @(posedge clk);
    #1;
    psel       = 1'b0;
    penable    = 1'b0;
    tap_req    = 1'b0;
    bus_enable = 1'b1;
    repeat (3) @(posedge clk);

    // Setup phase in the last reset cycle, access phase in the first cycle after
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = BudgetAddr;
    pstrb   = 4'h0;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    penable = 1'b1;
    #3;
    check(pready === 1'b1 && pslverr === 1'b0, "access in the first cycle after reset");
    check(prdata === BudgetReset, $sformatf("BUDGET 0x%08x after reset", prdata));
    check(!rep_req.valid, "record request survived the reset");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;

    // Every register is back at its reset value and nothing is pending
    test_reset_values();
    check(starts == 0 && stops == 0 && bus_seen.size() == 0, "command left after reset");

    // Write in the first cycle after a second reset, TAP in the second
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = BudgetAddr;
    pwdata  = 32'd21;
    pstrb   = 4'hf;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    penable = 1'b1;
    tap_req = 1'b0;
    #3;
    check(pslverr === 1'b0, "write in the first cycle after reset refused");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    tap_access(1'b0, BudgetAddr, '0, data, err);
    check(!err && data === 32'd21, "TAP read after a first-cycle write");
  endtask

  // ECC LOG TESTS
  task automatic pulse_event(input abr_ecc_event_t bits);
    @(posedge clk);
    #1;
    ecc_event = bits;
    @(posedge clk);
    #1;
    ecc_event = '0;
  endtask

  // ECC_CTRL and ECC_SEL settings, the THRESHOLD refusal and the output timing
  task automatic test_ecc_fields();
    abr_ecc_ctrl_t        ctrl;
    abr_ecc_ctrl_t        prior;
    logic          [31:0] data;
    logic                 err;

    // Reset values of the interface table
    expect_read(EccCtrlAddr, EccCtrlAtReset, "ECC_CTRL at reset");
    check(ecc_ctrl.log_en === 1'b1 && ecc_ctrl.auto_repair === 1'b0 && ecc_ctrl.threshold === 4'd2,
          "ecc_ctrl_o at reset");
    expect_read(EccSelAddr, 32'h0, "ECC_SEL at reset");

    // Every threshold, with random enables and every unmapped bit set
    for (int threshold = 1; threshold < 16; threshold++) begin
      ctrl = '{log_en: 1'($urandom), auto_repair: 1'($urandom), threshold: 4'(threshold)};
      apb_write(EccCtrlAddr, ecc_ctrl_word(ctrl) | 32'hffff_f0fc);
      expect_read(EccCtrlAddr, ecc_ctrl_word(ctrl), "ECC_CTRL");
      check(ecc_ctrl === ctrl, $sformatf("ecc_ctrl_o for threshold %0d", threshold));
    end
    for (int bits = 0; bits < 4; bits++) begin
      ctrl = '{log_en: bits[0], auto_repair: bits[1], threshold: 4'd7};
      apb_write(EccCtrlAddr, ecc_ctrl_word(ctrl));
      expect_read(EccCtrlAddr, ecc_ctrl_word(ctrl), "ECC_CTRL LOG_EN and AUTO");
      check(ecc_ctrl === ctrl, $sformatf("ecc_ctrl_o for LOG_EN and AUTO %02b", bits[1:0]));
    end

    // THRESHOLD 0 is refused whatever the other bits hold
    expect_refused(EccCtrlAddr, 32'h0000_0000, "ECC_CTRL.THRESHOLD 0");
    expect_refused(EccCtrlAddr, 32'h0000_0003, "ECC_CTRL.THRESHOLD 0 with LOG_EN and AUTO");
    expect_refused(EccCtrlAddr, 32'hffff_f0ff, "ECC_CTRL.THRESHOLD 0 with every other bit set");
    expect_refused(EccCtrlAddr, 32'h0000_0f03, "ECC_CTRL with a strobe cleared", 4'h7);

    // The new value is on ecc_ctrl_o from the edge that ends the access phase
    prior = ecc_ctrl;
    ctrl  = '{log_en: ~prior.log_en, auto_repair: ~prior.auto_repair, threshold: 4'd9};
    fork
      apb_write(EccCtrlAddr, ecc_ctrl_word(ctrl));
      begin
        do @(negedge clk); while (!(psel && penable));
        check(ecc_ctrl === prior, "ecc_ctrl_o changed before the access phase ended");
        @(negedge clk);
        check(ecc_ctrl === ctrl, "ecc_ctrl_o not changed in the cycle after the access phase");
      end
    join
    prior = ecc_ctrl;
    ctrl  = '{log_en: 1'b1, auto_repair: 1'b0, threshold: 4'd15};
    fork
      begin
        tap_access(1'b1, EccCtrlAddr, ecc_ctrl_word(ctrl), data, err);
        check(!err, "TAP write of ECC_CTRL refused");
      end
      begin
        do @(negedge clk); while (!tap_done);
        check(ecc_ctrl === prior, "ecc_ctrl_o changed before the TAP access ended");
        @(negedge clk);
        check(ecc_ctrl === ctrl, "ecc_ctrl_o not changed in the cycle after the TAP access");
      end
    join

    // Accepted whatever the run, the handshake or a run-time repair does
    busy   = 1'b1;
    loaded = 1'b0;
    ready  = 1'b1;
    ctrl   = '{log_en: 1'b0, auto_repair: 1'b1, threshold: 4'd1};
    apb_write(EccCtrlAddr, ecc_ctrl_word(ctrl));
    expect_read(EccCtrlAddr, ecc_ctrl_word(ctrl), "ECC_CTRL written while busy");
    set_open();

    // ECC_SEL takes every index and ignores the unmapped bits
    for (int index = 0; index < 8; index++) begin
      apb_write(EccSelAddr, 32'(index) | 32'hffff_fff8);
      expect_read(EccSelAddr, 32'(index), "ECC_SEL");
      check(ecc_sel === 3'(index), $sformatf("ecc_sel_o %0d for index %0d", ecc_sel, index));
    end

    // ECC_CMD reads zero after a write
    apb_write(EccCmdAddr, 32'h0000_0704);
    expect_read(EccCmdAddr, 32'h0, "ECC_CMD after a write");

    // A core reset restores the settings
    reset_dut();
    expect_read(EccCtrlAddr, EccCtrlAtReset, "ECC_CTRL after a reset");
    expect_read(EccSelAddr, 32'h0, "ECC_SEL after a reset");
    check(ecc_ctrl_word(ecc_ctrl) === EccCtrlAtReset && ecc_sel === '0,
          "ECC log outputs after a reset");
  endtask

  // ECC_CMD encodings on ecc_cmd_o, their timing and the refusals
  task automatic test_ecc_cmd();
    abr_ecc_op_e          ops      [4] = '{EccCmdRepair, EccCmdClear, EccCmdRelease, EccCmdUnblock};
    ecc_cmd_seen_t        seen;
    ecc_cmd_seen_t        second;
    logic          [31:0] data;
    logic          [31:0] apb_data;
    logic                 err;
    logic                 apb_err;
    int                   count;
    set_open();

    // Each command with each index, every unmapped bit set
    for (int command = 0; command < 4; command++) begin
      for (int index = 0; index < 8; index++) begin
        ecc_cmds_seen.delete();
        apb_write(EccCmdAddr, (32'd1 << command) | (32'(index) << 8) | 32'hffff_f8f0);
        check(ecc_cmds_seen.size() == 1, $sformatf(
              "%0d ECC commands for command bit %0d", ecc_cmds_seen.size(), command));
        seen = ecc_cmds_seen.pop_front();
        check(seen.cycle == access_cycle, $sformatf(
              "ECC command in cycle %0d, access phase in cycle %0d", seen.cycle, access_cycle));
        check(seen.cmd.op === ops[command], $sformatf(
              "command bit %0d sent as op %0d", command, seen.cmd.op));
        if (command >= 2)
          check(seen.cmd.index === 3'(index), $sformatf(
                "command bit %0d sent with index %0d, written %0d", command, seen.cmd.index, index
                ));
      end
    end

    // No command bit: accepted and nothing sent
    count = ecc_cmds;
    apb_write(EccCmdAddr, 32'h0000_0700);
    apb_write(EccCmdAddr, 32'hffff_fff0);
    repeat (2) @(posedge clk);
    check(ecc_cmds == count, "ECC_CMD write without a command bit sent a command");

    // Two or more command bits, or a strobe cleared: refused
    for (int bits = 0; bits < 16; bits++) begin
      if ($countones(bits) > 1) begin
        expect_refused(EccCmdAddr, 32'(bits) | 32'h0000_0300, $sformatf(
                       "ECC_CMD with command bits %04b", bits[3:0]));
      end
    end
    for (int strobes = 0; strobes < 15; strobes++) begin
      expect_refused(EccCmdAddr, 32'h0000_0001, "ECC_CMD.REPAIR with a strobe cleared",
                     4'(strobes));
    end
    check(ecc_cmds == count, "refused ECC_CMD write sent a command");

    // Never refused during a run-time repair or with the access closed
    busy  = 1'b1;
    ready = 1'b1;
    qreq  = 1'b1;
    qack  = 1'b1;
    for (int command = 0; command < 4; command++)
      apb_write(EccCmdAddr, 32'h0000_0500 | (32'd1 << command));
    loaded = 1'b0;
    qreq   = 1'b0;
    for (int command = 0; command < 4; command++)
      apb_write(EccCmdAddr, 32'h0000_0200 | (32'd1 << command));
    repeat (2) @(posedge clk);
    check(ecc_cmds == count + 8, "ECC_CMD refused while busy or closed");
    set_open();

    // Over the TAP, in the cycle that serves it
    ecc_cmds_seen.delete();
    tap_access(1'b1, EccCmdAddr, 32'h0000_0604, data, err);
    check(!err, "TAP ECC_CMD.RELEASE refused");
    check(ecc_cmds_seen.size() == 1, "TAP ECC_CMD.RELEASE not sent once");
    seen = ecc_cmds_seen.pop_front();
    check(seen.cycle == access_cycle && seen.cmd.op === EccCmdRelease && seen.cmd.index === 3'd6,
          "TAP ECC_CMD.RELEASE sent in another cycle or with another command");
    tap_access(1'b1, EccCmdAddr, 32'h0000_0003, data, err);
    check(err, "TAP ECC_CMD with two command bits accepted");
    check(ecc_cmds_seen.size() == 0, "refused TAP ECC_CMD sent a command");

    // APB and TAP in one cycle: two commands in consecutive cycles, APB first
    clash(1'b1, EccCmdAddr, 32'h0000_0208, 1'b1, EccCmdAddr, 32'h0000_0102, apb_data, apb_err, data,
          err);
    check(!apb_err && !err, "ECC_CMD clash refused");
    check(ecc_cmds_seen.size() == 2, $sformatf("%0d commands from a clash", ecc_cmds_seen.size()));
    seen   = ecc_cmds_seen.pop_front();
    second = ecc_cmds_seen.pop_front();
    check(
        seen.cmd.op === EccCmdUnblock && seen.cmd.index === 3'd2 &&
          second.cmd.op === EccCmdClear && second.cycle == seen.cycle + 1,
        "ECC_CMD clash order or timing");
    expect_read(EccCmdAddr, 32'h0, "ECC_CMD reads zero");
  endtask

  // Entry, spare count, status and counts from the log's outputs
  task automatic test_ecc_readout();
    abr_ecc_entry_t        entry;
    logic           [31:0] data;
    logic                  err;
    int                    index;
    int                    mem;

    // A table of random entries, one with every bit set
    for (int i = 0; i < EccEntries; i++) begin
      entry           = abr_ecc_entry_t'({$urandom, $urandom});
      entry.state     = abr_ecc_state_e'($urandom_range(1, 5));
      entry.slot.kind = abr_ecc_kind_e'($urandom_range(0, 5));
      entry.slot.mem  = MemW'($urandom_range(0, NumMems - 1));
      entry_table[i]  = entry;
    end
    entry_table[5] = '1;

    // Each index over APB in ascending order, then over the TAP in descending order
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < EccEntries; i++) begin
        index = round == 0 ? i : EccEntries - 1 - i;
        apb_write(EccSelAddr, 32'(index));
        if (round == 0) begin
          expect_read(EccEntry0Addr, ecc_entry0_word(entry_table[index]), "ECC_ENTRY0");
          expect_read(EccEntry1Addr, ecc_entry1_word(entry_table[index]), "ECC_ENTRY1");
        end else begin
          tap_access(1'b0, EccEntry0Addr, '0, data, err);
          check(!err && data === ecc_entry0_word(entry_table[index]), $sformatf(
                "TAP ECC_ENTRY0 0x%08x of entry %0d", data, index));
          tap_access(1'b0, EccEntry1Addr, '0, data, err);
          check(!err && data === ecc_entry1_word(entry_table[index]), $sformatf(
                "TAP ECC_ENTRY1 0x%08x of entry %0d", data, index));
        end
      end
    end

    // The readout follows the entry without a new select
    entry_table[index] = '0;
    expect_read(EccEntry0Addr, 32'h0, "ECC_ENTRY0 of an entry freed under the select");
    expect_read(EccEntry1Addr, 32'h0, "ECC_ENTRY1 of an entry freed under the select");

    // Spares of the memory at MEM_SEL
    for (int i = 0; i < NumMems; i++) spares_table[i] = EccMemSpareW'($urandom);
    spares_table[0]  = 3'd7;
    spares_table[47] = 3'd5;
    for (int i = 0; i < 12; i++) begin
      mem = i == 0 ? 0 : i == 1 ? 47 : $urandom_range(0, NumMems - 1);
      apb_write(MemSelAddr, 32'(mem));
      expect_read(EccMemAddr, 32'(spares_table[mem]), $sformatf("ECC_MEM of memory %0d", mem));
    end

    // Status and counts, random and with every bit set
    for (int i = 0; i < 21; i++) begin
      ecc_status = abr_ecc_status_t'({$urandom, $urandom, $urandom, $urandom});
      if (i < 20) begin
        ecc_status.step  = abr_ecc_step_e'($urandom_range(0, 5));
        ecc_status.group = GroupW'($urandom_range(0, NumGroups - 1));
      end else begin
        ecc_status = '1;
      end
      expect_read(EccStatusAddr, ecc_status_word(ecc_status), "ECC_STATUS");
      expect_read(EccCount0Addr, ecc_count0_word(ecc_status), "ECC_COUNT0");
      tap_access(1'b0, EccCount1Addr, '0, data, err);
      check(!err && data === ecc_count1_word(ecc_status), $sformatf("TAP ECC_COUNT1 0x%08x", data));
    end
    ecc_status = '0;
    for (int i = 0; i < EccEntries; i++) entry_table[i] = '0;
    for (int i = 0; i < NumMems; i++) spares_table[i] = '0;
  endtask


  // The five ECC causes, their enables and their timing against event_o
  task automatic test_ecc_irq();
    abr_ecc_event_t        one;
    logic           [31:0] bit_mask;
    logic           [31:0] data;
    apb_write(IrqEnableAddr, 32'h0);
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    expect_read(IrqStatusAddr, 32'h0, "IRQ_STATUS cleared");

    // IRQ_ENABLE.EN is bits 9:0
    apb_write(IrqEnableAddr, 32'hffff_ffff);
    expect_read(IrqEnableAddr, 32'h0000_03ff, "IRQ_ENABLE with every bit written");
    apb_write(IrqEnableAddr, 32'h0);

    // Each cause alone at its bit, then its enable alone
    for (int cause = 0; cause < 5; cause++) begin
      one = '0;
      case (cause)
        0: one.confirmed = 1'b1;
        1: one.full = 1'b1;
        2: one.done = 1'b1;
        3: one.unrep = 1'b1;
        default: one.abandoned = 1'b1;
      endcase
      bit_mask = 32'd1 << (4 + cause);
      pulse_event(one);
      expect_read(IrqStatusAddr, bit_mask, $sformatf("IRQ_STATUS after ECC cause %0d", cause));
      check(!irq, $sformatf("interrupt with ECC cause %0d disabled", cause));
      apb_write(IrqEnableAddr, bit_mask);
      check(irq, $sformatf("no interrupt with ECC cause %0d enabled", cause));
      apb_write(IrqEnableAddr, 32'h0000_01ff & ~bit_mask);
      check(!irq, $sformatf("interrupt with every enable but ECC cause %0d", cause));
      apb_write(IrqStatusAddr, bit_mask);
      expect_read(IrqStatusAddr, 32'h0, $sformatf("ECC cause %0d cleared", cause));
      apb_write(IrqEnableAddr, 32'h0);
    end

    // The cause is set at the edge that ends the event's cycle: a read whose
    // access phase is that cycle does not see it, a read one cycle later does
    fork
      begin
        apb_read(IrqStatusAddr, data);
        check(data === 32'h0, "ECC_DONE seen in the cycle of its event");
      end
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        ecc_event.done = 1'b1;
        @(posedge clk);
        #1;
        ecc_event.done = 1'b0;
      end
    join
    apb_write(IrqStatusAddr, 32'h0000_01f0);
    fork
      begin
        apb_read(IrqStatusAddr, data);
        check(data === 32'h0000_0040, "ECC_DONE not seen in the cycle after its event");
      end
      begin
        @(posedge clk);
        #1;
        ecc_event.done = 1'b1;
        @(posedge clk);
        #1;
        ecc_event.done = 1'b0;
      end
    join

    // A cause arriving in the cycle of its clear stays set
    fork
      apb_write(IrqStatusAddr, 32'h0000_0040);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        ecc_event.done = 1'b1;
        @(posedge clk);
        #1;
        ecc_event.done = 1'b0;
      end
    join
    expect_read(IrqStatusAddr, 32'h0000_0040, "ECC_DONE set in the cycle of its clear");
    apb_write(IrqStatusAddr, 32'h0000_0040);

    // Every cause at once, beside a run cause; rw1c clears only what is written
    ecc_event = '1;
    pulse(run_done);
    ecc_event = '0;
    expect_read(IrqStatusAddr, 32'h0000_01f1, "every ECC cause and DONE");
    apb_write(IrqEnableAddr, 32'h0000_01ff);
    check(irq && irq_noecc, "interrupt missing with every cause enabled");
    apb_write(IrqStatusAddr, 32'h0000_0001);
    expect_read(IrqStatusAddr, 32'h0000_01f0, "ECC causes after DONE cleared");
    check(irq, "interrupt missing with the ECC causes set");
    check(!irq_noecc, "interrupt from ECC causes in the build without the log");
    apb_write(IrqStatusAddr, 32'h0000_00a0);
    expect_read(IrqStatusAddr, 32'h0000_0150, "ECC_FULL and ECC_UNREP cleared");
    apb_write(IrqStatusAddr, 32'h0000_01f0);
    check(!irq, "interrupt after every cause was cleared");
    apb_write(IrqEnableAddr, 32'h0);
  endtask

  // The build without the ECC log, with every log input driven. The access
  // tasks compare each read and each refusal of that build.
  task automatic test_ecc_off();
    logic [31:0] data;
    for (int i = 0; i < EccEntries; i++)
      entry_table[i] = abr_ecc_entry_t'({$urandom, $urandom}) | 1;
    for (int i = 0; i < NumMems; i++) spares_table[i] = 3'd6;
    ecc_status = '1;
    set_open();

    // Reads: the default build shows the inputs, the other build zero
    for (int i = 0; i < EccEntries; i++) begin
      apb_write(EccSelAddr, 32'(i));
      apb_read(EccEntry0Addr, data);
      check(data != 32'h0, "default build ECC_ENTRY0 zero with a live entry");
      apb_read(EccEntry1Addr, data);
    end
    apb_read(EccStatusAddr, data);
    check(data != 32'h0, "default build ECC_STATUS zero");
    apb_read(EccCount0Addr, data);
    apb_read(EccCount1Addr, data);
    apb_read(EccMemAddr, data);
    check(data == 32'h6, "default build ECC_MEM");
    apb_read(EccSelAddr, data);
    apb_read(EccCtrlAddr, data);
    apb_read(EccCmdAddr, data);
    apb_read(FeatureAddr, data);
    check((data & FeatureEccBit) != 0, "default build FEATURE.ECC zero");

    // ECC_CTRL and ECC_CMD refuse every write, the default build takes them
    for (int threshold = 1; threshold < 16; threshold++) begin
      apb_write(EccCtrlAddr, (32'(threshold) << 8) | 32'(threshold[1:0]));
    end
    for (int command = 0; command < 4; command++) apb_write(EccCmdAddr, 32'd1 << command);
    apb_write(EccCmdAddr, 32'h0);
    apb_write(EccCtrlAddr, EccCtrlAtReset);

    // Causes: never set, never an interrupt
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    apb_write(IrqEnableAddr, 32'h0000_01f0);
    ecc_event = '1;
    repeat (3) @(posedge clk);
    #1;
    ecc_event = '0;
    apb_read(IrqStatusAddr, data);
    check(data === 32'h0000_01f0, "default build missed the ECC causes");
    check(irq_noecc === 1'b0, "interrupt in the build without the log");
    apb_write(IrqStatusAddr, 32'h0000_01f0);
    apb_write(IrqEnableAddr, 32'h0);

    for (int i = 0; i < EccEntries; i++) entry_table[i] = '0;
    for (int i = 0; i < NumMems; i++) spares_table[i] = '0;
    ecc_status = '0;
  endtask

  // claim_o for each listed write, for a start pulse and for a record in
  // flight. The access monitor checks it in every cycle of every test.
  task automatic test_claim();
    int          claims_before[10];
    logic [31:0] data;
    logic        err;
    claims_before = claim_cycles;
    set_open();

    // Each listed write, accepted, over APB
    apb_write(CmdAddr, CmdStartMask);
    check(access_claim, "claim_o low in the access cycle of CMD.START");
    #3;
    check(claim, "claim_o low in the cycle of the start pulse");
    apb_write(IstCtrlAddr, IstCtrlStartMask);
    check(access_claim, "claim_o low in the access cycle of IST_CTRL.START");
    apb_write(DumpCtrlAddr, 32'h0000_0501);
    check(access_claim, "claim_o low in the access cycle of DUMP_CTRL.START");
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 20, 2, 10, 1'b1));
    check(access_claim, "claim_o low in the access cycle of VMIN_CTRL.START");
    #3;
    check(claim, "claim_o low in the cycle of the sweep start pulse");
    apb_write(ChainCtrlAddr, ChainCtrlReadMask);
    check(access_claim, "claim_o low in the access cycle of CHAIN_CTRL.READ");
    #3;
    check(!claim, "claim_o high in the cycle after CHAIN_CTRL.READ");
    apb_write(ChainCtrlAddr, ChainCtrlLoadMask);
    check(access_claim, "claim_o low in the access cycle of CHAIN_CTRL.LOAD");
    apb_write(ChainCtrlAddr, 32'h0);
    check(access_claim, "claim_o low in the access cycle of a CHAIN_CTRL write");
    apb_write(RepWrAddr, 32'h0_1005);
    check(access_claim, "claim_o low in the access cycle of REP_WR");
    wait_record_done();
    apb_write(RepSelAddr, 32'h0_1005);
    check(access_claim, "claim_o low in the access cycle of REP_SEL");
    wait_record_done();
    apb_write(FuseCtrlAddr, FuseCtrlProgramMask);
    check(access_claim, "claim_o low in the access cycle of FUSE_CTRL.PROGRAM");
    #3;
    check(!claim, "claim_o high in the cycle after FUSE_CTRL.PROGRAM");

    // Over the TAP
    tap_access(1'b1, CmdAddr, CmdStartMask, data, err);
    check(!err && access_claim, "TAP CMD.START refused or not claimed");
    tap_access(1'b1, FuseCtrlAddr, FuseCtrlProgramMask, data, err);
    check(!err && access_claim, "TAP FUSE_CTRL.PROGRAM refused or not claimed");

    // Other writes and reads claim nothing
    apb_write(BudgetAddr, 32'd5);
    check(!access_claim, "claim_o with a BUDGET write");
    apb_write(CmdAddr, CmdStopMask);
    check(!access_claim, "claim_o with CMD.STOP");
    apb_write(CmdAddr, 32'h0);
    check(!access_claim, "claim_o with a CMD write without START");
    apb_write(IstCtrlAddr, 32'h0);
    check(!access_claim, "claim_o with an IST_CTRL write without START");
    apb_write(DumpCtrlAddr, 32'h0000_0300);
    check(!access_claim, "claim_o with a DUMP_CTRL write without START");
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 20, 2, 10));
    check(!access_claim, "claim_o with a VMIN_CTRL write without START");
    apb_write(FuseCtrlAddr, 32'h0);
    check(!access_claim, "claim_o with a FUSE_CTRL write without PROGRAM");
    apb_write(EccCmdAddr, 32'h1);
    check(!access_claim, "claim_o with ECC_CMD.REPAIR");
    apb_write(EccCtrlAddr, 32'h0000_0303);
    check(!access_claim, "claim_o with an ECC_CTRL write");
    apb_write(UcDataAddr, 32'h0000_2001);
    check(!access_claim, "claim_o with a UC_DATA write");
    apb_read(RepWrAddr, data);
    check(!access_claim, "claim_o with a REP_WR read");
    apb_read(ChainCtrlAddr, data);
    check(!access_claim, "claim_o with a CHAIN_CTRL read");

    // Refused listed writes claim nothing
    busy = 1'b1;
    expect_refused(CmdAddr, CmdStartMask, "CMD.START while busy");
    check(!access_claim, "claim_o with a refused CMD.START");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR while busy");
    check(!access_claim, "claim_o with a refused REP_WR");
    expect_refused(ChainCtrlAddr, ChainCtrlLoadMask, "CHAIN_CTRL.LOAD while busy");
    check(!access_claim, "claim_o with a refused CHAIN_CTRL");
    expect_refused(FuseCtrlAddr, FuseCtrlProgramMask, "FUSE_CTRL.PROGRAM while busy");
    check(!access_claim, "claim_o with a refused FUSE_CTRL.PROGRAM");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(40, 20, 2, 10, 1'b1), "VMIN_CTRL.START while busy");
    check(!access_claim, "claim_o with a refused VMIN_CTRL.START");
    set_open();

    // A record in flight claims until its answer
    bus_enable = 1'b0;
    apb_write(RepSelAddr, 32'h0_2005);
    repeat (10) begin
      @(negedge clk);
      check(claim, "claim_o low with a record in flight");
    end
    apb_read(RepStatusAddr, data);
    check(data[0] && access_claim, "REP_STATUS.BUSY read without claim_o");
    bus_enable = 1'b1;
    wait_record_done();
    apb_read(RepStatusAddr, data);
    check(!data[0] && !access_claim, "claim_o with REP_STATUS.BUSY low");

    // Every cause seen
    for (int cause = 0; cause < 10; cause++) begin
      check(claim_cycles[cause] != claims_before[cause], $sformatf(
            "claim cause %0d never seen", cause));
    end
  endtask

  // A run-time repair in progress holds STATUS.BUSY (the top ORs the log's busy
  // into busy_i): the start commands, record writes, chain, program and
  // microcode writes are refused, the ECC commands and CMD.STOP are taken.
  task automatic test_ecc_busy();
    logic [31:0] data;
    logic        err;
    int          prior;
    set_open();
    ready = 1'b1;
    qreq  = 1'b1;
    qack  = 1'b1;
    expect_read(
        StatusAddr,
        StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask | StatusOpenMask,
        "STATUS quiesced before the repair");
    busy = 1'b1;
    expect_read(
        StatusAddr,
        StatusBusyMask | StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask,
        "STATUS during a run-time repair");
    expect_refused(CmdAddr, CmdStartMask, "CMD.START during a run-time repair");
    expect_refused(IstCtrlAddr, IstCtrlStartMask, "IST_CTRL.START during a run-time repair");
    expect_refused(DumpCtrlAddr, 32'h0000_0101, "DUMP_CTRL.START during a run-time repair");
    expect_refused(ChainCtrlAddr, ChainCtrlReadMask, "CHAIN_CTRL.READ during a run-time repair");
    expect_refused(ChainCtrlAddr, ChainCtrlLoadMask, "CHAIN_CTRL.LOAD during a run-time repair");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR during a run-time repair");
    expect_refused(RepSelAddr, 32'h0_1005, "REP_SEL during a run-time repair");
    expect_refused(UcDataAddr, 32'h0000_2001, "UC_DATA during a run-time repair");
    expect_refused(FuseCtrlAddr, FuseCtrlProgramMask, "FUSE_CTRL.PROGRAM during a run-time repair");
    expect_read(FuseStatusAddr, FuseStatusRefusedMask,
                "FUSE_STATUS.REFUSED after the refused program");
    tap_access(1'b1, CmdAddr, CmdStartMask, data, err);
    check(err, "TAP CMD.START accepted during a run-time repair");
    tap_access(1'b1, RepWrAddr, 32'h0_1005, data, err);
    check(err, "TAP REP_WR accepted during a run-time repair");

    // ECC commands and settings, and the stop, are taken
    prior = ecc_cmds;
    apb_write(EccCmdAddr, 32'h0000_0001);
    apb_write(EccCmdAddr, 32'h0000_0302);
    apb_write(EccCtrlAddr, 32'h0000_0401);
    apb_write(EccSelAddr, 32'h4);
    check(ecc_cmds == prior + 2, "ECC commands not sent during a run-time repair");
    prior = stops;
    apb_write(CmdAddr, CmdStopMask);
    repeat (2) @(posedge clk);
    check(stops == prior + 1, "CMD.STOP not passed on during a run-time repair");

    // After the repair the program command is taken and clears the flag
    busy = 1'b0;
    apb_write(FuseCtrlAddr, FuseCtrlProgramMask);
    expect_read(FuseStatusAddr, 32'h0, "FUSE_STATUS after an accepted program");
    set_open();
  endtask

  // VMIN SWEEP TESTS
  // Refusal of a VMIN_CTRL word from the register table: the written fields,
  // a sweep in progress, and a start while the access is closed or the supply
  // is not nominal
  function automatic bit vmin_ctrl_refused(input logic [31:0] word, input bit sweep_busy,
                                           input bit access_open, input bit supply_nominal);
    return word[21:16] == 0 || word[28:24] < 5 || word[28:24] > 25 || word[13:8] > word[5:0] ||
        sweep_busy || word[31] && (!access_open || !supply_nominal);
  endfunction

  // VMIN_CTRL fields, the refusal of each, and a refused write changing nothing
  task automatic test_vmin_ctrl();
    logic [31:0] word;
    logic [31:0] current;
    logic [31:0] data;
    logic [31:0] limits   [6];
    int          prior;
    int          accepted;
    bit          refused;
    limits = '{
        vmin_ctrl_word(63, 0, 63, 25),
        vmin_ctrl_word(0, 0, 1, 5),
        vmin_ctrl_word(5, 5, 1, 25),
        vmin_ctrl_word(40, 39, 2, 5),
        vmin_ctrl_word(17, 3, 7, 16),
        vmin_ctrl_word(1, 0, 63, 6)
    };
    set_open();
    expect_read(VminCtrlAddr, VminCtrlAtReset, "VMIN_CTRL at reset");
    current = VminCtrlAtReset;

    // Limits and ordinary values, every unmapped bit set
    foreach (limits[i]) begin
      apb_write(VminCtrlAddr, limits[i] | 32'h60c0_c0c0);
      current = limits[i];
      expect_read(VminCtrlAddr, current, "VMIN_CTRL written");
    end
    check(vmin_starts == 0, "VMIN_CTRL write without START started a sweep");

    // Each field alone, beside fields that differ from the stored ones
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 0, 12), "VMIN_CTRL.STEP 0");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 0, 12, 1'b1),
                   "VMIN_CTRL.STEP 0 with START");
    for (int timeout = 0; timeout < 32; timeout++) begin
      if (timeout < 5 || timeout > 25) begin
        expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, timeout), $sformatf(
                       "VMIN_CTRL.TIMEOUT %0d", timeout));
      end
    end
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 3, 1'b1),
                   "VMIN_CTRL.TIMEOUT 3 with START");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(10, 11, 3, 12), "VMIN_CTRL.LAST one above FIRST");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(0, 63, 3, 12), "VMIN_CTRL.LAST 63 above FIRST 0");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(0, 1, 1, 5, 1'b1),
                   "VMIN_CTRL.LAST above FIRST with START");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12), "VMIN_CTRL with a strobe cleared",
                   4'hd);

    // A sweep in progress refuses settings and start alike
    vmin_status_drv.busy = 1'b1;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12), "VMIN_CTRL during a sweep");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START during a sweep");
    set_open();

    // START with the access closed, each cause alone; the settings of the
    // same write are not taken either
    loaded = 1'b0;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START before the broadcast");
    set_open();
    busy = 1'b1;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START while a run is busy");
    set_open();
    chain_busy = 1'b1;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START while the chain shifts");
    set_open();
    fuse_busy = 1'b1;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START while the fuses are read");
    set_open();
    ready = 1'b1;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START with the home node released");
    set_open();
    nominal = 1'b0;
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START with the supply not nominal");
    set_open();
    bus_enable = 1'b0;
    apb_write(RepWrAddr, 32'h0_1005);
    expect_refused(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12, 1'b1),
                   "VMIN_CTRL.START with a record in flight");
    bus_enable = 1'b1;
    wait_record_done();
    expect_read(VminCtrlAddr, current, "VMIN_CTRL after the refused writes");

    // The same settings are taken without START while the access is closed or
    // the supply is not nominal
    loaded  = 1'b0;
    nominal = 1'b0;
    apb_write(VminCtrlAddr, vmin_ctrl_word(50, 10, 3, 12));
    current = vmin_ctrl_word(50, 10, 3, 12);
    expect_read(VminCtrlAddr, current, "VMIN_CTRL settings with the access closed");
    set_open();

    // Random words against the table, the supply nominal or not
    prior    = vmin_starts;
    accepted = 0;
    for (int i = 0; i < 400; i++) begin
      word = $urandom;
      if (i % 4 == 0) word[28:24] = 5'($urandom_range(4, 25));
      if (i % 3 == 0) word[13:8] = word[5:0] >> 1;
      nominal = (i % 5) != 0;
      refused = vmin_ctrl_refused(word, 1'b0, 1'b1, nominal);
      apb_write(VminCtrlAddr, word, refused);
      if (!refused) begin
        current = word & 32'h1f3f_3f3f;
        accepted++;
        if (word[31]) prior++;
      end
      apb_read(VminCtrlAddr, data);
      check(data === current, $sformatf(
            "VMIN_CTRL 0x%08x after writing 0x%08x, expected 0x%08x", data, word, current));
    end
    check(vmin_starts == prior, $sformatf("%0d sweep starts, expected %0d", vmin_starts, prior));
    check(accepted >= 40, $sformatf("only %0d random VMIN_CTRL words accepted", accepted));
    set_open();
  endtask

  // The start pulse, the settings it carries, claim_o, and the start counted
  // as busy in the cycle it leaves
  task automatic test_vmin_start();
    logic           [31:0] word;
    logic           [31:0] data;
    logic                  err;
    abr_vmin_ctrl_t        prior;
    set_open();

    // One registered pulse in the cycle after the access phase, with the
    // settings of the write already out
    word  = vmin_ctrl_word(45, 12, 3, 20, 1'b1);
    prior = vmin_ctrl;
    fork
      apb_write(VminCtrlAddr, word);
      begin
        do @(negedge clk); while (!(psel && penable));
        check(vmin_start === 1'b0 && vmin_ctrl === prior && claim,
              "sweep start or settings out in the access cycle");
        @(negedge clk);
        check(vmin_start === 1'b1 && vmin_ctrl === vmin_ctrl_of(word) && claim,
              "sweep start pulse, its settings or claim_o missing in the cycle after the access");
        @(negedge clk);
        check(vmin_start === 1'b0, "sweep start pulse longer than one cycle");
      end
    join
    repeat (3) @(posedge clk);
    check(vmin_starts == 1 && starts == 0 && ist_starts == 0 && dump_starts == 0, $sformatf(
          "%0d sweep starts and %0d other starts", vmin_starts, starts + ist_starts + dump_starts));
    expect_read(VminCtrlAddr, word & ~VminStartBit, "VMIN_CTRL after a start, START reads 0");

    // The TAP access in the cycle of the pulse sees the sweep busy: a write is
    // refused, and a read (err set when it shows the sweep busy) reads BUSY
    for (int round = 0; round < 8; round++) begin
      fork
        apb_write(VminCtrlAddr, vmin_ctrl_word(30 + round, 2, 1, 8, 1'b1));
        begin
          @(posedge clk);
          @(posedge clk);
          case (round)
            0: tap_access(1'b1, VminCtrlAddr, vmin_ctrl_word(20, 2, 1, 8, 1'b1), data, err);
            1: tap_access(1'b1, CmdAddr, CmdStartMask, data, err);
            2: tap_access(1'b1, IstCtrlAddr, IstCtrlStartMask, data, err);
            3: tap_access(1'b1, DumpCtrlAddr, 32'h0000_0101, data, err);
            4: tap_access(1'b1, MemEn0Addr, 32'h0000_ffff, data, err);
            5: tap_access(1'b1, VminCtrlAddr, vmin_ctrl_word(20, 2, 1, 8), data, err);
            6: begin
              tap_access(1'b0, StatusAddr, '0, data, err);
              err = data[StatusBusyLsb] && !data[StatusOpenLsb];
            end
            default: begin
              tap_access(1'b0, VminStatusAddr, '0, data, err);
              err = data[0];
            end
          endcase
          check(err, $sformatf("TAP access %0d in the cycle of the sweep start pulse", round));
        end
      join
      repeat (3) @(posedge clk);
      check(vmin_starts == round + 2 && starts == 0 && ist_starts == 0 && dump_starts == 0,
            $sformatf("start counts after TAP access %0d", round));
    end
    expect_read(MemEn0Addr, MemEn0Reset, "MEM_EN0 after the TAP write behind a start");
    expect_read(VminCtrlAddr, vmin_ctrl_word(37, 2, 1, 8), "VMIN_CTRL after the TAP writes");

    // Over the TAP, with the pulse one cycle after the access
    tap_access(1'b1, VminCtrlAddr, vmin_ctrl_word(9, 9, 9, 9, 1'b1), data, err);
    check(!err && access_claim, "TAP VMIN_CTRL.START refused or not claimed");
    repeat (3) @(posedge clk);
    check(vmin_starts == 10, "TAP VMIN_CTRL.START gave no pulse");
  endtask

  // A sweep in progress: the interface table of requests that meet the sweep
  task automatic test_vmin_busy();
    logic [31:0] data;
    int          prior;
    set_open();
    apb_write(MemEn0Addr, 32'h0f0f_0f0f);
    apb_write(MemEn1Addr, 32'h0000_a5a5);
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12, 1'b1));

    // The top ORs the sweep's busy into busy_i
    vmin_status_drv.busy = 1'b1;
    busy                 = 1'b1;
    expect_read(VminStatusAddr, 32'h3, "VMIN_STATUS during a sweep");
    expect_read(StatusAddr, StatusBusyMask | StatusLoadedMask, "STATUS during a sweep");
    expect_refused(MemEn0Addr, 32'h1234_5678, "MEM_EN0 during a sweep");
    check(novmin_write_err === 1'b0, "build without the sweep refused MEM_EN0");
    expect_refused(MemEn1Addr, 32'h0000_5678, "MEM_EN1 during a sweep");
    check(novmin_write_err === 1'b0, "build without the sweep refused MEM_EN1");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(20, 10, 5, 12),
                   "VMIN_CTRL settings during a sweep");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(20, 10, 5, 12, 1'b1),
                   "VMIN_CTRL.START during a sweep");
    expect_refused(CmdAddr, CmdStartMask, "CMD.START during a sweep");
    expect_refused(DumpCtrlAddr, 32'h0000_0101, "DUMP_CTRL.START during a sweep");
    expect_refused(IstCtrlAddr, IstCtrlStartMask, "IST_CTRL.START during a sweep");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR during a sweep");
    expect_refused(ChainCtrlAddr, ChainCtrlReadMask, "CHAIN_CTRL.READ during a sweep");
    expect_refused(UcDataAddr, 32'h0000_2001, "UC_DATA during a sweep");
    expect_refused(FuseCtrlAddr, FuseCtrlProgramMask, "FUSE_CTRL.PROGRAM during a sweep");
    apb_write(BudgetAddr, 32'd7);
    apb_write(CtrlAddr, 32'h12 | CtrlSwqMask);
    apb_write(CtrlAddr, 32'h12);
    prior = stops;
    apb_write(CmdAddr, CmdStopMask);
    repeat (2) @(posedge clk);
    check(stops == prior + 1, "CMD.STOP not passed on during a sweep");

    // The sweep's busy alone refuses the enables and the settings
    busy = 1'b0;
    expect_refused(MemEn0Addr, 32'h1234_5678, "MEM_EN0 with the sweep busy alone");
    expect_refused(MemEn1Addr, 32'h0000_5678, "MEM_EN1 with the sweep busy alone");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(20, 10, 5, 12),
                   "VMIN_CTRL with the sweep busy alone");
    check(cfg.mem_en === 48'ha5a5_0f0f_0f0f, "MEM_EN changed during a sweep");

    // After the sweep every one of them is taken
    vmin_status_drv.busy = 1'b0;
    apb_write(MemEn0Addr, 32'h1234_5678);
    apb_write(MemEn1Addr, 32'h0000_5678);
    check(cfg.mem_en === 48'h5678_1234_5678, "MEM_EN after the sweep");
    apb_write(VminCtrlAddr, vmin_ctrl_word(20, 10, 5, 12));
    expect_read(VminCtrlAddr, vmin_ctrl_word(20, 10, 5, 12), "VMIN_CTRL after the sweep");
    set_open();
  endtask

  // The start commands wait for a nominal supply; nothing else does
  task automatic test_nominal();
    logic [31:0] data;
    logic        err;
    int          prior;
    set_open();
    nominal = 1'b0;
    expect_read(VminStatusAddr, 32'h0, "VMIN_STATUS with the supply not nominal");
    expect_read(StatusAddr, StatusLoadedMask | StatusOpenMask,
                "STATUS with the supply not nominal");
    expect_refused(CmdAddr, CmdStartMask, "CMD.START with the supply not nominal");
    check(novmin_write_err === 1'b0, "build without the sweep refused CMD.START");
    expect_refused(DumpCtrlAddr, 32'h0000_0701, "DUMP_CTRL.START with the supply not nominal");
    check(novmin_write_err === 1'b0, "build without the sweep refused DUMP_CTRL.START");
    expect_refused(IstCtrlAddr, IstCtrlStartMask, "IST_CTRL.START with the supply not nominal");
    check(novmin_write_err === 1'b0, "build without the sweep refused IST_CTRL.START");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12, 1'b1),
                   "VMIN_CTRL.START with the supply not nominal");
    prior = starts;
    tap_access(1'b1, CmdAddr, CmdStartMask, data, err);
    repeat (2) @(posedge clk);
    check(err && starts == prior, "TAP CMD.START accepted with the supply not nominal");
    tap_access(1'b1, IstCtrlAddr, IstCtrlStartMask, data, err);
    check(err, "TAP IST_CTRL.START accepted with the supply not nominal");
    // The start is refused whatever the handshake does
    ready = 1'b1;
    qreq  = 1'b1;
    qack  = 1'b1;
    expect_refused(CmdAddr, CmdStartMask, "CMD.START quiesced, supply not nominal");
    apb_write(CtrlAddr, 32'h12 | CtrlSwqMask);
    expect_refused(IstCtrlAddr, IstCtrlStartMask, "IST_CTRL.START with SWQ, supply not nominal");
    apb_write(CtrlAddr, 32'h12);
    set_open();
    nominal = 1'b0;

    // Requests that move no data or copy records are taken
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12));
    apb_write(DumpCtrlAddr, 32'h0000_0700);
    apb_write(MemEn0Addr, 32'hffff_0000);
    apb_write(MemEn1Addr, 32'h0000_ffff);
    apb_write(UcDataAddr, 32'h0000_2001);
    apb_write(BudgetAddr, 32'd9);
    apb_write(RepWrAddr, 32'h0_1005);
    wait_record_done();
    apb_write(RepSelAddr, 32'h0_1005);
    wait_record_done();
    prior = chain_reads;
    apb_write(ChainCtrlAddr, ChainCtrlReadMask);
    apb_write(FuseCtrlAddr, FuseCtrlProgramMask);
    repeat (2) @(posedge clk);
    check(chain_reads == prior + 1 && programs == 1, "chain or program command lost");
    busy  = 1'b1;
    prior = stops;
    apb_write(CmdAddr, CmdStopMask);
    repeat (2) @(posedge clk);
    check(stops == prior + 1, "CMD.STOP not passed on with the supply not nominal");
    busy = 1'b0;
    check(starts == 0 && dump_starts == 0 && ist_starts == 0 && vmin_starts == 0,
          "a start left with the supply not nominal");

    // Once the supply is nominal each start is taken
    nominal = 1'b1;
    expect_read(VminStatusAddr, 32'h2, "VMIN_STATUS with the supply nominal");
    apb_write(CmdAddr, CmdStartMask);
    apb_write(DumpCtrlAddr, 32'h0000_0701);
    apb_write(IstCtrlAddr, IstCtrlStartMask);
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12, 1'b1));
    tap_access(1'b1, CmdAddr, CmdStartMask, data, err);
    check(!err, "TAP CMD.START refused with the supply nominal");
    repeat (3) @(posedge clk);
    check(starts == 2 && dump_starts == 1 && ist_starts == 1 && vmin_starts == 1, $sformatf(
          "starts %0d, dumps %0d, in-system tests %0d, sweeps %0d",
          starts,
          dump_starts,
          ist_starts,
          vmin_starts
          ));
  endtask

  // VMIN_STATUS, VMIN_LOG, FEATURE.VMIN and IRQ_STATUS.VMIN_DONE
  task automatic test_vmin_readout();
    logic [31:0] data;
    logic        err;
    set_open();
    expect_read(FeatureAddr, feature_value(2, 1'b1), "FEATURE");
    apb_read(FeatureAddr, data);
    check((data & FeatureVminBit) != 0, "FEATURE.VMIN clear in the default build");

    // Status and log entries, random and with every bit set, over APB and TAP
    for (int i = 0; i < 41; i++) begin
      if (i < 40) begin
        vmin_status_drv         = abr_vmin_status_t'({$urandom, $urandom});
        vmin_status_drv.step    = abr_vmin_step_e'($urandom_range(0, 4));
        vmin_status_drv.outcome = abr_vmin_outcome_e'($urandom_range(0, 4));
        vmin_entry              = abr_vmin_entry_t'($urandom);
      end else begin
        vmin_status_drv = '1;
        vmin_entry      = '1;
      end
      nominal = 1'($urandom);
      if (i % 2 == 0) begin
        expect_read(VminStatusAddr, vmin_status_word(vmin_status_now()), "VMIN_STATUS");
        expect_read(VminLogAddr, vmin_log_word(vmin_entry), "VMIN_LOG");
      end else begin
        tap_access(1'b0, VminStatusAddr, '0, data, err);
        check(!err && data === vmin_status_word(vmin_status_now()), $sformatf(
              "TAP VMIN_STATUS 0x%08x", data));
        tap_access(1'b0, VminLogAddr, '0, data, err);
        check(!err && data === vmin_log_word(vmin_entry), $sformatf("TAP VMIN_LOG 0x%08x", data));
      end
    end
    nominal = 1'b1;
    expect_read(VminStatusAddr, 32'h7f3f_0773, "VMIN_STATUS with every field set");
    expect_read(VminLogAddr, 32'h0000_3f03, "VMIN_LOG with every field set");
    vmin_status_drv = '0;
    vmin_entry      = '0;
    set_open();

    // The done cause at bit 9, its enable and its clear
    apb_write(IrqEnableAddr, 32'h0);
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    pulse(vmin_done);
    expect_read(IrqStatusAddr, IrqVminBit, "IRQ_STATUS after the sweep ended");
    check(!irq, "interrupt with VMIN_DONE disabled");
    apb_write(IrqEnableAddr, IrqVminBit);
    check(irq, "no interrupt with VMIN_DONE enabled");
    apb_write(IrqEnableAddr, 32'h0000_01ff);
    check(!irq, "interrupt with every enable but VMIN_DONE");
    apb_write(IrqEnableAddr, 32'h0000_03ff);
    check(!irq_novmin, "interrupt from VMIN_DONE in the build without the sweep");
    apb_write(IrqStatusAddr, 32'h0000_01ff);
    expect_read(IrqStatusAddr, IrqVminBit, "VMIN_DONE kept by a clear of the other causes");
    apb_write(IrqStatusAddr, IrqVminBit);
    expect_read(IrqStatusAddr, 32'h0, "VMIN_DONE cleared");
    check(!irq, "interrupt after VMIN_DONE was cleared");

    // A done pulse in the cycle of the clear stays set
    pulse(vmin_done);
    fork
      apb_write(IrqStatusAddr, IrqVminBit);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        vmin_done = 1'b1;
        @(posedge clk);
        #1;
        vmin_done = 1'b0;
      end
    join
    expect_read(IrqStatusAddr, IrqVminBit, "VMIN_DONE set in the cycle of its clear");
    pulse(run_done);
    expect_read(IrqStatusAddr, IrqVminBit | IrqStatusDoneMask, "VMIN_DONE beside DONE");
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    apb_write(IrqEnableAddr, 32'h0);
  endtask

  // The build without the sweep, with every sweep input live
  task automatic test_vmin_off();
    logic [31:0] data;
    set_open();
    vmin_status_drv = '1;
    vmin_entry      = '1;

    // Reads: the default build shows the inputs, the other build zero
    apb_read(VminStatusAddr, data);
    check(data != 32'h0, "default build VMIN_STATUS zero");
    apb_read(VminLogAddr, data);
    check(data != 32'h0, "default build VMIN_LOG zero");
    apb_read(VminCtrlAddr, data);
    check(data == VminCtrlAtReset, "default build VMIN_CTRL");
    apb_read(FeatureAddr, data);

    // VMIN_CTRL refuses every write; MEM_EN is never refused for a sweep
    vmin_status_drv.busy = 1'b0;
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12));
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12, 1'b1));
    repeat (3) @(posedge clk);
    check(vmin_starts == 1, "default build sweep start");
    vmin_status_drv.busy = 1'b1;
    apb_write(MemEn0Addr, 32'h0000_0001, 1'b1);
    check(novmin_write_err === 1'b0, "build without the sweep refused MEM_EN0 with a busy input");
    apb_write(MemEn1Addr, 32'h0000_0001, 1'b1);
    check(novmin_write_err === 1'b0, "build without the sweep refused MEM_EN1 with a busy input");
    apb_write(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12), 1'b1);

    // Its supply is nominal: the starts the default build refuses are taken
    vmin_status_drv.busy = 1'b0;
    nominal              = 1'b0;
    apb_write(CmdAddr, CmdStartMask, 1'b1);
    check(novmin_write_err === 1'b0, "build without the sweep refused CMD.START");
    nominal = 1'b1;

    // Causes: never set, never an interrupt
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    apb_write(IrqEnableAddr, 32'h0000_03ff);
    pulse(vmin_done);
    expect_read(IrqStatusAddr, IrqVminBit, "default build VMIN_DONE");
    check(irq && !irq_novmin, "VMIN_DONE interrupt in the default build only");
    apb_write(IrqStatusAddr, 32'hffff_ffff);
    apb_write(IrqEnableAddr, 32'h0);
    vmin_status_drv = '0;
    vmin_entry      = '0;
    set_open();
  endtask

  // QUIESCE RE-REQUEST TESTS
  // qack_ok_o at the next falling edge, against its expected value
  task automatic expect_qack_ok(input logic expected, input string what);
    @(negedge clk);
    check(qack_ok === expected, $sformatf("qack_ok_o %b, expected %b: %s", qack_ok, expected, what
          ));
  endtask

  task automatic set_swq(input bit on);
    apb_write(CtrlAddr, 32'h12 | (on ? CtrlSwqMask : 32'h0));
    qreq = on;
  endtask

  // CTRL.SWQ set again while the acknowledge of the last quiesce is still high:
  // nothing is granted until that acknowledge has fallen and risen again
  task automatic test_quiesce_rerequest();
    logic [31:0] data;
    logic        err;
    int          prior;
    set_open();
    ready = 1'b1;
    set_swq(1'b1);
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "acknowledge of the first request");
    expect_read(
        StatusAddr,
        StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask | StatusOpenMask,
        "STATUS quiesced");

    // Request cleared and set again, the home node still acknowledging
    set_swq(1'b0);
    @(posedge clk);
    expect_qack_ok(1'b0, "acknowledge after the request fell");
    set_swq(1'b1);
    for (int i = 0; i < 40; i++) expect_qack_ok(1'b0, "old acknowledge with the new request");
    expect_read(StatusAddr, StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask,
                "STATUS with the old acknowledge");
    expect_refused(CmdAddr, CmdStartMask, "CMD.START on the old acknowledge");
    expect_refused(DumpCtrlAddr, 32'h0000_0101, "DUMP_CTRL.START on the old acknowledge");
    expect_refused(VminCtrlAddr, vmin_ctrl_word(40, 10, 5, 12, 1'b1),
                   "VMIN_CTRL.START on the old acknowledge");
    expect_refused(RepWrAddr, 32'h0_1005, "REP_WR on the old acknowledge");
    expect_refused(RepSelAddr, 32'h0_1005, "REP_SEL on the old acknowledge");
    expect_refused(ChainCtrlAddr, ChainCtrlReadMask, "CHAIN_CTRL.READ on the old acknowledge");
    expect_refused(ChainCtrlAddr, ChainCtrlLoadMask, "CHAIN_CTRL.LOAD on the old acknowledge");
    tap_access(1'b1, CmdAddr, CmdStartMask, data, err);
    check(err, "TAP CMD.START accepted on the old acknowledge");
    tap_access(1'b0, StatusAddr, '0, data, err);
    check(!err && !data[StatusOpenLsb], "TAP STATUS.OPEN high on the old acknowledge");

    // The in-system test keeps its start rule on the raw acknowledge, and its
    // sequencer is given no acknowledge yet
    prior = ist_starts;
    apb_write(IstCtrlAddr, IstCtrlStartMask);
    repeat (2) @(posedge clk);
    check(ist_starts == prior + 1, "IST_CTRL.START with SWQ set refused on the old acknowledge");
    expect_qack_ok(1'b0, "old acknowledge after the in-system test start");

    // The home node drops the acknowledge, then acknowledges the new request
    @(posedge clk);
    #1;
    qack = 1'b0;
    expect_qack_ok(1'b0, "acknowledge low");
    expect_read(StatusAddr, StatusLoadedMask | StatusReadyMask | StatusQreqMask,
                "STATUS with the acknowledge low");
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "new acknowledge in the cycle it is seen");
    expect_read(
        StatusAddr,
        StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask | StatusOpenMask,
        "STATUS with the new acknowledge");
    prior = starts;
    apb_write(CmdAddr, CmdStartMask);
    repeat (2) @(posedge clk);
    check(starts == prior + 1, "CMD.START refused on the new acknowledge");

    // A request low for a single cycle, as an APB write clearing CTRL.SWQ and a
    // TAP write right behind it setting it give: the acknowledge stops
    // counting from the cycle after the fall
    @(posedge clk);
    #1;
    qreq = 1'b0;
    @(posedge clk);
    #1;
    qreq = 1'b1;
    expect_qack_ok(1'b0, "request back after a single low cycle");
    for (int i = 0; i < 10; i++)
      expect_qack_ok(1'b0, "acknowledge held through a short low request");
    tap_access(1'b0, StatusAddr, '0, data, err);
    check(!err && !data[StatusOpenLsb], "STATUS.OPEN after a short low request");

    // A one-cycle drop of the acknowledge counts as seen low
    @(posedge clk);
    #1;
    qack = 1'b0;
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "acknowledge after a one-cycle drop");
    set_swq(1'b0);
    qack = 1'b0;
    set_open();
  endtask

  // The acknowledge falling in the same cycle as the new request rises, and
  // the other meetings of the two edges
  task automatic test_quiesce_same_cycle();
    logic [31:0] data;
    logic        err;
    int          prior;
    set_open();
    ready = 1'b1;
    qreq  = 1'b1;
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "first acknowledge");

    // Request falls with the acknowledge high, then the acknowledge falls in
    // the cycle the request rises again
    @(posedge clk);
    #1;
    qreq = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    qreq = 1'b1;
    qack = 1'b0;
    expect_qack_ok(1'b0, "cycle of the rising request and the falling acknowledge");
    expect_read(StatusAddr, StatusLoadedMask | StatusReadyMask | StatusQreqMask,
                "STATUS after the acknowledge fell with the rising request");
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "acknowledge seen again after falling with the rising request");
    tap_access(1'b0, StatusAddr, '0, data, err);
    check(!err && data[StatusOpenLsb], "STATUS.OPEN low on the new acknowledge");
    prior = starts;
    apb_write(CmdAddr, CmdStartMask);
    repeat (2) @(posedge clk);
    check(starts == prior + 1, "CMD.START refused on the new acknowledge");

    // Acknowledge and request fall together, then rise together: the
    // acknowledge was seen low, so it counts in the cycle both are high
    @(posedge clk);
    #1;
    qreq = 1'b0;
    qack = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    qreq = 1'b1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "request and acknowledge rising together");

    // Request falls in the cycle the acknowledge rises: that acknowledge
    // belongs to the request that fell
    @(posedge clk);
    #1;
    qreq = 1'b0;
    qack = 1'b0;
    @(posedge clk);
    #1;
    qreq = 1'b1;
    @(posedge clk);
    #1;
    qreq = 1'b0;
    qack = 1'b1;
    @(posedge clk);
    #1;
    qreq = 1'b1;
    for (int i = 0; i < 5; i++) expect_qack_ok(1'b0, "acknowledge that rose as the request fell");
    expect_read(StatusAddr, StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask,
                "STATUS on an acknowledge that rose as the request fell");

    // A core reset clears the flag: an acknowledge held through the reset
    // counts only once seen low
    reset_dut();
    loaded = 1'b1;
    ready  = 1'b1;
    for (int i = 0; i < 5; i++) expect_qack_ok(1'b0, "acknowledge held through a reset");
    expect_read(StatusAddr, StatusLoadedMask | StatusReadyMask | StatusQreqMask | StatusQackMask,
                "STATUS after a reset with the acknowledge held");
    @(posedge clk);
    #1;
    qack = 1'b0;
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "acknowledge after a reset, once seen low");

    // As the synchronizer shows it: low in the first cycle after the release
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    qack  = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    qack = 1'b1;
    expect_qack_ok(1'b1, "acknowledge in the second cycle after the release");
    set_open();
  endtask

  // ROM AND CAM REGISTERS
  task automatic test_romcam_enable();
    logic [31:0] data;
    logic        err;

    // Reset value and FEATURE.ROMCAM, which the access task checks clear in the
    // build without the ROM and CAM tests
    expect_read(RcEnOffset, 32'h0, "RC_EN at reset");
    check(cfg.rc_en === '0 && cfg_norc.rc_en === '0, "run setting rc_en not zero at reset");
    apb_read(FeatureAddr, data);
    check((data & FeatureRomCamBit) === FeatureRomCamBit, $sformatf(
          "FEATURE 0x%08x, ROMCAM clear in the default build", data));

    // Write and read back, bits above the six instances ignored
    apb_write(RcEnOffset, 32'hffff_ffff);
    check(norc_write_err === 1'b1, "RC_EN write accepted without the ROM and CAM tests");
    expect_read(RcEnOffset, RcEnBits, "RC_EN after writing all ones");
    check(cfg.rc_en === 6'h3f, $sformatf("rc_en 0x%02x after writing all ones", cfg.rc_en));
    apb_write(RcEnOffset, 32'h0000_0a15);
    check(norc_write_err === 1'b1, "RC_EN write accepted without the ROM and CAM tests");
    expect_read(RcEnOffset, 32'h0000_0015, "RC_EN after writing 0x15");
    check(cfg.rc_en === 6'h15, $sformatf("rc_en 0x%02x after writing 0x15", cfg.rc_en));
    for (int i = 0; i < NumRcInsts; i++) begin
      apb_write(RcEnOffset, 32'd1 << i);
      expect_read(RcEnOffset, 32'd1 << i, $sformatf("RC_EN with instance %0d alone", i));
      check(cfg.rc_en === 6'(1 << i), $sformatf("rc_en 0x%02x with instance %0d alone", cfg.rc_en, i
            ));
    end

    // Writable during a run and a sweep, for the next start
    busy                 = 1'b1;
    vmin_status_drv.busy = 1'b1;
    apb_write(RcEnOffset, 32'h0000_002a);
    expect_read(RcEnOffset, 32'h0000_002a, "RC_EN written during a run");
    check(cfg.rc_en === 6'h2a, "rc_en not taken during a run");
    busy                 = 1'b0;
    vmin_status_drv.busy = 1'b0;

    // The TAP port writes it as APB does
    tap_access(1'b1, RcEnOffset, 32'h0000_0003, data, err);
    check(!err, "RC_EN write through the TAP refused");
    expect_read(RcEnOffset, 32'h0000_0003, "RC_EN written through the TAP");
    tap_access(1'b0, RcEnOffset, '0, data, err);
    check(!err && data === 32'h0000_0003, $sformatf("RC_EN read through the TAP: 0x%08x", data));

    // A refused write of another register leaves it alone
    expect_refused(CtrlAddr, 32'h0000_0003, "CTRL.MODE 3 with RC_EN set");
    check(cfg.rc_en === 6'h03, "rc_en changed by a refused write");

    // Without the option nothing ever reached the setting
    check(cfg_norc.rc_en === '0, "rc_en set without the ROM and CAM tests");

    // A core reset clears it
    reset_dut();
    expect_read(RcEnOffset, 32'h0, "RC_EN after a reset");
    check(cfg.rc_en === '0, "rc_en not cleared by a reset");
  endtask

  task automatic test_romcam_status();
    abr_rc_first_t first;

    // Inputs at rest
    expect_read(RcStatusOffset, 32'h0, "RC_STATUS at rest");
    expect_read(RcFirstOffset, 32'h0, "RC_FIRST at rest");
    expect_read(RcCountOffset, 32'h0, "RC_COUNT at rest");

    // One field at a time
    for (int i = 0; i < NumRcInsts; i++) begin
      rc_done = 6'(1 << i);
      expect_read(RcStatusOffset, 32'd1 << i, $sformatf("RC_STATUS.DONE of instance %0d", i));
      rc_done = '0;
      rc_fail = 6'(1 << i);
      expect_read(RcStatusOffset, 32'd1 << (8 + i), $sformatf("RC_STATUS.FAIL of instance %0d", i));
      rc_fail = '0;
    end
    rc_busy = 1'b1;
    expect_read(RcStatusOffset, 32'h0001_0000, "RC_STATUS.BUSY");
    rc_busy      = 1'b0;
    rc_sig_valid = 1'b1;
    expect_read(RcStatusOffset, 32'h0100_0000, "RC_STATUS.SIG_VALID");
    rc_sig_rom = 1'b1;
    expect_read(RcStatusOffset, 32'h0300_0000, "RC_STATUS.SIG_VALID and SIG_ROM");
    rc_sig_valid = 1'b0;
    expect_read(RcStatusOffset, 32'h0000_0000, "RC_STATUS.SIG_ROM reads zero with SIG_VALID clear");
    rc_sig_rom = 1'b0;

    // RC_FIRST at the largest values its fields take
    rc_first = '{
        valid: 1'b1,
        inst: 3'd5,
        phase: RcPhaseInvalid,
        elem: 3'd5,
        index: 6'd63,
        pos: 6'd48
    };
    expect_read(RcFirstOffset, 32'hb03f_0565, "RC_FIRST at its largest values");
    rc_first = '{
        valid: 1'b1,
        inst: 3'd0,
        phase: RcPhaseRomSig,
        elem: 3'd0,
        index: 6'd0,
        pos: 6'd0
    };
    expect_read(RcFirstOffset, 32'h8000_0000, "RC_FIRST of a ROM signature at bit 0");
    rc_first.valid = 1'b0;
    expect_read(RcFirstOffset, 32'h0, "RC_FIRST cleared");

    // RC_COUNT at its saturated value
    rc_count = 8'd255;
    expect_read(RcCountOffset, 32'h0000_00ff, "RC_COUNT saturated");

    // Random values on every input
    for (int n = 0; n < 32; n++) begin
      rc_done = 6'($urandom);
      rc_fail = 6'($urandom);
      rc_busy = 1'($urandom);
      rc_sig_valid = 1'($urandom);
      rc_sig_rom = 1'($urandom);
      rc_count = 8'($urandom);
      first = '{
          valid: 1'($urandom),
          inst: 3'($urandom_range(0, NumRcInsts - 1)),
          phase: abr_rc_phase_e'($urandom_range(0, 6)),
          elem: 3'($urandom_range(0, 5)),
          index: 6'($urandom),
          pos: 6'($urandom_range(0, 48))
      };
      rc_first = first;
      expect_read(RcStatusOffset, rc_status_word(rc_done, rc_fail, rc_busy, rc_sig_valid, rc_sig_rom
                  ), "RC_STATUS of random inputs");
      expect_read(RcFirstOffset, rc_first_word(first), "RC_FIRST of random inputs");
      expect_read(RcCountOffset, 32'(rc_count), "RC_COUNT of random inputs");
    end

    // The status registers are read only
    expect_refused(RcStatusOffset, 32'hffff_ffff, "RC_STATUS write");
    expect_refused(RcFirstOffset, 32'hffff_ffff, "RC_FIRST write");
    expect_refused(RcCountOffset, 32'hffff_ffff, "RC_COUNT write");
    rc_done      = '0;
    rc_fail      = '0;
    rc_busy      = 1'b0;
    rc_sig_valid = 1'b0;
    rc_sig_rom   = 1'b0;
    rc_count     = '0;
    rc_first     = '0;
  endtask

  task automatic test_romcam_sig();
    logic [31:0] data;
    logic        err;

    // Zero while SIG_VALID is clear, whatever the signature input holds
    rc_sig     = 64'h0123_4567_89ab_cdef;
    rc_sig_rom = 1'b1;
    expect_read(RcSig0Offset, 32'h0, "RC_SIG0 while SIG_VALID is clear");
    expect_read(RcSig1Offset, 32'h0, "RC_SIG1 while SIG_VALID is clear");

    // Low and high halves while it is set
    rc_sig_valid = 1'b1;
    expect_read(RcSig0Offset, 32'h89ab_cdef, "RC_SIG0 of ROM 1");
    expect_read(RcSig1Offset, 32'h0123_4567, "RC_SIG1 of ROM 1");
    expect_read(RcStatusOffset, 32'h0300_0000, "RC_STATUS with the signature of ROM 1");
    rc_sig     = 64'hfedc_ba98_7654_3210;
    rc_sig_rom = 1'b0;
    expect_read(RcSig0Offset, 32'h7654_3210, "RC_SIG0 of ROM 0");
    expect_read(RcSig1Offset, 32'hfedc_ba98, "RC_SIG1 of ROM 0");
    expect_read(RcStatusOffset, 32'h0100_0000, "RC_STATUS with the signature of ROM 0");
    tap_access(1'b0, RcSig1Offset, '0, data, err);
    check(!err && data === 32'hfedc_ba98, $sformatf("RC_SIG1 read through the TAP: 0x%08x", data));
    for (int n = 0; n < 16; n++) begin
      rc_sig = {$urandom, $urandom};
      expect_read(RcSig0Offset, rc_sig[31:0], "RC_SIG0 of a random signature");
      expect_read(RcSig1Offset, rc_sig[63:32], "RC_SIG1 of a random signature");
    end

    // Read only
    expect_refused(RcSig0Offset, 32'h0, "RC_SIG0 write");
    expect_refused(RcSig1Offset, 32'hffff_ffff, "RC_SIG1 write");

    // Zero again once the flag falls, with the signature input held
    rc_sig_valid = 1'b0;
    expect_read(RcSig0Offset, 32'h0, "RC_SIG0 after SIG_VALID fell");
    expect_read(RcSig1Offset, 32'h0, "RC_SIG1 after SIG_VALID fell");
    tap_access(1'b0, RcSig0Offset, '0, data, err);
    check(!err && data === 32'h0, $sformatf(
          "RC_SIG0 read through the TAP while SIG_VALID is clear: 0x%08x", data));
    rc_sig = '0;
  endtask

  // SEQUENCE
  initial begin
    for (int i = 0; i < UcodeProgDepth; i++) uc_store[i] = '0;
    for (int i = 0; i < EccEntries; i++) entry_table[i] = '0;
    for (int i = 0; i < NumMems; i++) spares_table[i] = '0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      fail("no +TEST given");
    end
    reset_dut();
    repeat (2) @(posedge clk);
    case (test_name)
      "regs_reset": test_reset_values();
      "regs_field_access": test_access();
      "regs_errors": test_errors();
      "regs_open": test_open();
      "regs_quiesce_window": test_quiesce_window();
      "regs_commands": test_commands();
      "regs_repair": test_repair();
      "regs_irq": test_irq();
      "regs_tap": test_tap();
      "regs_first_cycle": test_first_cycle();
      "regs_ist_start": test_ist_start();
      "regs_dump": test_dump();
      "regs_ecc_fields": test_ecc_fields();
      "regs_ecc_cmd": test_ecc_cmd();
      "regs_ecc_readout": test_ecc_readout();
      "regs_ecc_irq": test_ecc_irq();
      "regs_ecc_off": test_ecc_off();
      "regs_ecc_busy": test_ecc_busy();
      "regs_claim": test_claim();
      "regs_vmin_ctrl": test_vmin_ctrl();
      "regs_vmin_start": test_vmin_start();
      "regs_vmin_busy": test_vmin_busy();
      "regs_nominal": test_nominal();
      "regs_vmin_readout": test_vmin_readout();
      "regs_vmin_off": test_vmin_off();
      "regs_quiesce_rerequest": test_quiesce_rerequest();
      "regs_quiesce_same_cycle": test_quiesce_same_cycle();
      "regs_romcam_enable": test_romcam_enable();
      "regs_romcam_status": test_romcam_status();
      "regs_romcam_sig": test_romcam_sig();
      default: fail("unknown test");
    endcase
    repeat (5) @(posedge clk);
    $display("%s: %0d checks of the test, %0d by the access tasks, %0d by the cycle monitors",
             test_name, checks, access_checks, monitor_checks);
    `ABR_VERDICT
  end

endmodule
