// Cover points of the test plan, bound into the units that show them.
`define ABR_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// A reset in mid-operation is seen at the falling edge of the reset, against a
// flag of the signal sampled without reset on the last clock edge before it.
// The flag starts at zero, so the first reset of a run from a random initial
// state is not seen as one in mid-operation.
`define ABR_COVER_RESET(name, signal) \
  logic name``_q = 1'b0; \
  always @(posedge clk_i) name``_q <= (signal) && rst_ni; \
  always @(negedge rst_ni) name : cover (name``_q);

// MARCH CONTROL
module abr_engine_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic start,
    input logic fast_col,
    input logic complement,
    input logic program_ops,
    input logic pause_end,
    input logic stop_taken,
    input logic hold_ops,
    input logic hold_pause
);
  `ABR_COVER(cover_march_fast_col, start && fast_col)
  `ABR_COVER(cover_march_complement, start && complement)
  `ABR_COVER(cover_march_program, program_ops)
  `ABR_COVER(cover_march_pause, pause_end)
  `ABR_COVER(cover_march_stop, stop_taken)
  `ABR_COVER(cover_march_hold, hold_ops)
  `ABR_COVER(cover_march_hold_pause, hold_pause)
endmodule

bind abr_march_engine abr_engine_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start      (start_i && state_q == EngIdle),
    .fast_col   (cfg_i.fast_col),
    .complement (cfg_i.complement),
    .program_ops(state_q == EngOps && cfg_i.algo == AlgoProgram),
    .pause_end  (state_q == EngPause && state_d == EngOps),
    .stop_taken (stopped_d && !stopped_q),
    .hold_ops   (state_q == EngOps && hold_i),
    .hold_pause (state_q == EngPause && hold_i)
);

module abr_collect_cover
  import abr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input abr_fail_rec_t [MemsPerGroup-1:0] rec
);
  logic [MemsPerGroup-1:0] fail;
  logic [MemsPerGroup-1:0] report;

  always_comb begin
    for (int s = 0; s < MemsPerGroup; s++) begin
      fail[s]   = rec[s].valid && !rec[s].report;
      report[s] = rec[s].valid && rec[s].report;
    end
  end

  `ABR_COVER(cover_collect_all_fail, &fail)
  `ABR_COVER(cover_collect_all_report, &report)
endmodule

bind abr_fail_collect abr_collect_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rec   (rec_o)
);

// STEERING
module abr_collar_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic direct_spare,
    input logic fn_spare_row,
    input logic fn_spare_col
);
  `ABR_COVER(cover_collar_direct_spare_row, direct_spare)
  `ABR_COVER(cover_collar_fn_spare_row, fn_spare_row)
  `ABR_COVER(cover_collar_fn_spare_col, fn_spare_col)
endmodule

bind abr_collar abr_collar_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .direct_spare(acc_q && test_mode_i && cmd_direct),
    .fn_spare_row(!test_mode_i && fn_en_i && steered_row >= RowW'(Rows)),
    .fn_spare_col(!test_mode_i && fn_en_i && |u_steer.slot_serve)
);

// REPAIR FLOW
module abr_lane_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic early,
    input logic retest
);
  `ABR_COVER(cover_lane_early_verdict, early)
  `ABR_COVER(cover_lane_retest, retest)
endmodule

bind abr_lane_ctrl abr_lane_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .early (state_q == LcMarch && |(sel_q & early_unrep)),
    .retest(state_q == LcRestart)
);

module abr_scheduler_cover
  import abr_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            launch,
    input logic            busy,
    input logic [MemW-1:0] budget
);
  logic [MemW-1:0] budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) budget_q <= '0;
    else budget_q <= budget;
  end

  `ABR_COVER(cover_budget_1, launch && budget == MemW'(1))
  `ABR_COVER(cover_budget_3, launch && budget == MemW'(3))
  `ABR_COVER(cover_budget_4, launch && budget == MemW'(4))
  `ABR_COVER(cover_budget_change, busy && budget != budget_q)
endmodule

bind abr_scheduler abr_scheduler_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .launch(launch),
    .busy  (busy_q),
    .budget(budget)
);

// ANALYSIS
module abr_analyzer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic early,
    input logic group,
    input logic spare_row_bad,
    input logic spare_col_bad,
    input logic global_slot_fail
);
  `ABR_COVER(cover_analysis_early, early)
  `ABR_COVER(cover_analysis_group, group)
  `ABR_COVER(cover_analysis_spare_row_defect, spare_row_bad)
  `ABR_COVER(cover_analysis_spare_col_defect, spare_col_bad)
  `ABR_COVER(cover_analysis_global_slot_fail, global_slot_fail)
endmodule

bind abr_local_analyzer abr_analyzer_cover u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .early           (state_q == StDrain && early),
    .group           (state_q == StReady && group_i),
    .spare_row_bad   (|defect.row_bad),
    .spare_col_bad   (|defect.col_bad),
    .global_slot_fail(|glb_slot_bad)
);

module abr_merge_cover
  import abr_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               valid,
    input logic [LogRowW-1:0] row,
    input logic               overflow
);
  logic               valid_q;
  logic [LogRowW-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid;
  end

  always_ff @(posedge clk_i) row_q <= row;

  `ABR_COVER(cover_merge_back_to_back, valid && valid_q && row != row_q)
  `ABR_COVER(cover_merge_overflow, overflow)
endmodule

bind abr_analyzer_merge abr_merge_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid   (rec_i.valid),
    .row     (rec_i.row),
    .overflow(overflow)
);

// GROUP ALLOCATION
module abr_allocator_cover
  import abr_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       done,
    input logic                       ok,
    input logic                       cap,
    input logic                       group,
    input abr_row_rep_t [GlbRows-1:0] glb_row,
    input abr_com_rep_t [ComCols-1:0] com_col
);
  logic glb_any;
  logic com_any;
  logic com_all;

  always_comb begin
    glb_any = 1'b0;
    com_any = 1'b0;
    com_all = 1'b1;
    for (int g = 0; g < GlbRows; g++) glb_any |= glb_row[g].en;
    for (int c = 0; c < ComCols; c++) begin
      com_any |= com_col[c].en;
      com_all &= com_col[c].en;
    end
  end

  `ABR_COVER(cover_group_global_row, done && ok && glb_any)
  `ABR_COVER(cover_group_common_col, done && ok && com_any)
  `ABR_COVER(cover_group_both_common_cols, done && ok && com_all)
  `ABR_COVER(cover_group_cap, cap && group)
  `ABR_COVER(cover_analysis_cap, cap && !group)
endmodule

bind abr_group_allocator abr_allocator_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .done   (done_o),
    .ok     (ok_o),
    .cap    (capped_d && !capped_q),
    .group  (group_q),
    .glb_row(glb_row_o),
    .com_col(com_col_o)
);

// REGISTERS
module abr_regs_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic psel,
    input logic pslverr,
    input logic start_write,
    input logic loaded,
    input logic home_running,
    input logic program_refused,
    input logic chain_refused
);
  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  `ABR_COVER(cover_regs_pslverr, pslverr)
  `ABR_COVER(cover_regs_first_access, psel && !up_q)
  `ABR_COVER(cover_regs_start_in_broadcast, start_write && !loaded)
  `ABR_COVER(cover_regs_start_unquiesced, start_write && loaded && home_running)
  `ABR_COVER(cover_regs_program_busy, program_refused)
  `ABR_COVER(cover_regs_chain_refused, chain_refused)
  `ABR_COVER_RESET(cover_regs_reset_traffic, psel)
endmodule

bind abr_apb_regs abr_regs_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .psel(psel_i),
    .pslverr(pslverr_o),
    .start_write(acc_valid && acc_write && acc_addr == CmdAddr && acc_wdata[CmdStartLsb]),
    .loaded(loaded_i),
    .home_running(ready_i && !qack_i),
    .program_refused(acc_valid && acc_write && acc_addr == FuseCtrlAddr &&
                     acc_wdata[FuseCtrlProgramLsb] && !prog_open),
    .chain_refused(acc_valid && acc_write && acc_addr == ChainCtrlAddr && acc_err)
);

// TAP
module abr_tap_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic tms_reset,
    input logic bypass_shift,
    input logic idcode_shift,
    input logic busy_capture
);
  `ABR_COVER(cover_tap_tms_reset, tms_reset)
  `ABR_COVER(cover_tap_bypass, bypass_shift)
  `ABR_COVER(cover_tap_idcode, idcode_shift)
  `ABR_COVER(cover_tap_busy_capture, busy_capture)
endmodule

bind abr_tap abr_tap_cover u_cover (
    .clk_i       (tck_i),
    .rst_ni      (rst_ni),
    .tms_reset   (state_q == TapSelectIrScan && tms_i),
    .bypass_shift(state_q == TapShiftDr && sel_bypass),
    .idcode_shift(state_q == TapShiftDr && sel_idcode),
    .busy_capture(state_q == TapCaptureDr && sel_regacc && busy_i)
);

module abr_bridge_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic pending,
    input logic tap_reset,
    input logic core_up,
    input logic launch
);
  `ABR_COVER(cover_bridge_tms_reset_pending, tap_reset && pending)
  `ABR_COVER(cover_bridge_core_reset_pending, pending && !core_up)
  `ABR_COVER(cover_bridge_launch_core_down, launch && !core_up)
  `ABR_COVER_RESET(cover_bridge_trst_pending, pending)
endmodule

bind abr_tap_bridge abr_bridge_cover u_cover (
    .clk_i    (tck_i),
    .rst_ni   (tap_rst_ni),
    .pending  (pending_q),
    .tap_reset(tap_reset_i),
    .core_up  (core_up_sync),
    .launch   (launch_i)
);

// FUSE STORE
module abr_fuse_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic retry,
    input logic verify_fail,
    input logic full,
    input logic strobe
);
  `ABR_COVER(cover_fuse_header_retry, retry)
  `ABR_COVER(cover_fuse_verify_fail, verify_fail)
  `ABR_COVER(cover_fuse_full, full)
  `ABR_COVER_RESET(cover_fuse_reset_strobe, strobe)
endmodule

bind abr_fuse_ctrl abr_fuse_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .retry      (retry_q),
    .verify_fail(vfail_q),
    .full       (full_q),
    .strobe     (fuse_prog_o)
);

// REPAIR CHAIN
module abr_chain_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic drain,
    input logic clear,
    input logic hand
);
  `ABR_COVER(cover_chain_readout_abandon, drain)
  `ABR_COVER(cover_chain_load_abandon, clear)
  `ABR_COVER(cover_chain_rebroadcast, hand)
endmodule

bind abr_repair_chain abr_chain_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .drain (state_q == ChainDrain),
    .clear (state_q == ChainClear),
    .hand  (state_q == ChainHand)
);

// ECC LOG AND RUN-TIME REPAIR
module abr_ecc_log_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic absorb,
    input logic replace,
    input logic full,
    input logic scrub,
    input logic unrep,
    input logic abandon
);
  `ABR_COVER(cover_ecc_absorb, absorb)
  `ABR_COVER(cover_ecc_replace, replace)
  `ABR_COVER(cover_ecc_full, full)
  `ABR_COVER(cover_ecc_scrub, scrub)
  `ABR_COVER(cover_ecc_unrep, unrep)
  `ABR_COVER(cover_ecc_abandon, abandon)
endmodule

bind abr_ecc_table abr_ecc_log_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .absorb (rec_absorb),
    .replace(rec_alloc && free == '0),
    .full   (rec_full),
    .scrub  (spare_taker != '0),
    .unrep  (outcome_i && end_keep != '0),
    .abandon(abandon_i)
);

module abr_ecc_seq_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic timeout,
    input logic stop_quiesce,
    input logic stop_run
);
  `ABR_COVER(cover_ecc_seq_timeout, timeout)
  `ABR_COVER(cover_ecc_seq_stop_quiesce, stop_quiesce)
  `ABR_COVER(cover_ecc_seq_stop_run, stop_run)
endmodule

bind abr_ecc_seq abr_ecc_seq_cover u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .timeout     (quiescing && timeout && !qack_i && !stop_i),
    .stop_quiesce(quiescing && stop_i),
    .stop_run    (run_q && stop_i)
);

module abr_walk_cover
  import abr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic migrate_row,
    input logic migrate_col,
    input logic stop_sweep
);
  `ABR_COVER(cover_walk_migrate_row, migrate_row)
  `ABR_COVER(cover_walk_migrate_col, migrate_col)
  `ABR_COVER(cover_walk_stop_sweep, stop_sweep)
endmodule

bind abr_log_walk abr_walk_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .migrate_row(start_i && prog_i == WalkMigrate && spare_i.kind inside {RepLocRow, RepGlbRow}),
    .migrate_col(start_i && prog_i == WalkMigrate && spare_i.kind inside {RepLocCol, RepComCol}),
    .stop_sweep (state_q == WalkerSweep && stop_seen)
);

// VMIN SWEEP
module abr_vmin_cover
  import abr_pkg::*;
  import abr_vmin_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            busy,
    input logic                            commit,
    input logic                            done,
    input abr_vmin_outcome_e               outcome,
    input abr_vmin_step_e                  step,
    input logic                            stop,
    input logic                            lost,
    input logic                            expired,
    input logic                            nominal,
    input logic                            run,
    input logic                            borrow,
    input logic                            none_left,
    input abr_vmin_state_e   [NumMems-1:0] log_state,
    input logic              [NumMems-1:0] failing,
    input logic                            start_none
);
  logic [NumMems-1:0] was_passed;

  always_comb begin
    for (int m = 0; m < NumMems; m++) was_passed[m] = log_state[m] == VminPassed;
  end

  `ABR_COVER(cover_vmin_commit, commit)
  `ABR_COVER(cover_vmin_done, done && outcome == VminOutDone)
  `ABR_COVER(cover_vmin_stopped, done && outcome == VminOutStopped)
  `ABR_COVER(cover_vmin_timeout, done && outcome == VminOutTimeout)
  `ABR_COVER(cover_vmin_lost, done && outcome == VminOutLost)
  `ABR_COVER(cover_vmin_stop_rise, stop && step == VminStepRise)
  `ABR_COVER(cover_vmin_stop_run, stop && step == VminStepRun && run)
  `ABR_COVER(cover_vmin_stop_commit, stop && step == VminStepCommit)
  `ABR_COVER(cover_vmin_stop_fall, stop && step == VminStepFall)
  `ABR_COVER(cover_vmin_lost_run, lost && !stop && step == VminStepRun && run)
  `ABR_COVER(cover_vmin_lost_commit, lost && !stop && step == VminStepCommit)
  `ABR_COVER(cover_vmin_timeout_rise, expired && step == VminStepRise)
  `ABR_COVER(cover_vmin_timeout_fall, expired && !nominal && step == VminStepFall)
  `ABR_COVER(cover_vmin_borrow_end, step == VminStepFall && nominal && borrow)
  `ABR_COVER(cover_vmin_early_end, step == VminStepFall && nominal && none_left)
  `ABR_COVER(cover_vmin_fail_later, commit && |(failing & was_passed))
  `ABR_COVER(cover_vmin_fail_first, commit && |(failing & ~was_passed))
  `ABR_COVER(cover_vmin_start_none, start_none)
  `ABR_COVER_RESET(cover_vmin_reset_busy, busy)
endmodule

bind abr_vmin abr_vmin_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .busy      (busy_o),
    .commit    (commit),
    .done      (done_o),
    .outcome   (outcome_q),
    .step      (step_q),
    .stop      (stop_i),
    .lost      (!ack_i),
    .expired   (expired),
    .nominal   (nominal),
    .run       (run_q),
    .borrow    (borrow),
    .none_left (mem_en_i != '0 && in_sweep == '0),
    .log_state (log_state_q),
    .failing   (failing),
    .start_none(start_i && mem_en_i == '0)
);

// ROM AND CAM TESTS
// Phases and passes are placed by counting the operations of the instance
// under test at the unit's command port. A detected fault class is a failing
// instance whose faults in the C model are all of that class.
module abr_romcam_cover
  import abr_pkg::*;
  import abr_romcam_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic        [NumRcInsts-1:0] test,
    input abr_rc_cmd_t                  cmd,
    input logic                         stop,
    input logic        [NumRcInsts-1:0] inst_done,
    input logic        [NumRcInsts-1:0] inst_fail
);
  import "DPI-C" abr_rc_fault_classes = function int cover_fault_classes(input int inst);

  localparam int unsigned NumClasses = 12;
  localparam int unsigned CountW = 12;

  logic [NumRcInsts-1:0] test_q;
  logic [    CountW-1:0] count_q;
  logic [    CountW-1:0] index;  // position of this cycle's operation in its instance
  logic                  op;
  logic                  rom;
  logic                  cam;
  logic [NumRcInsts-1:0] failed_q;
  logic [NumClasses-1:0] detected_q;

  assign op    = cmd.rom_rd | cmd.cam_we | cmd.cam_rd | cmd.cam_search;
  assign index = test == test_q ? count_q : '0;
  assign rom   = |test[NumRoms-1:0];
  assign cam   = |test[NumRcInsts-1:NumRoms];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q  <= '0;
      count_q <= '0;
    end else begin
      test_q  <= test;
      count_q <= index + CountW'(op);
    end
  end

  // Newly failed instances and the class of their faults
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q   <= '0;
      detected_q <= '0;
    end else begin
      failed_q   <= inst_done & inst_fail;
      detected_q <= '0;
      for (int i = 0; i < NumRcInsts; i++) begin
        if (inst_done[i] && inst_fail[i] && !failed_q[i]) begin
          int classes;
          classes = cover_fault_classes(i);
          for (int k = 0; k < NumClasses; k++) if (classes == (1 << k)) detected_q[k] <= 1'b1;
        end
      end
    end
  end

  `ABR_COVER(cover_romcam_rom_ascending, rom && cmd.rom_rd && index == 1023 && cmd.addr == 1023)
  `ABR_COVER(cover_romcam_rom_descending, rom && cmd.rom_rd && index == 2047 && cmd.addr == 0)
  `ABR_COVER(cover_romcam_cam_march_solid, cam && cmd.cam_rd && index == 639)
  `ABR_COVER(cover_romcam_cam_march_check, cam && cmd.cam_rd && index == 1279)
  `ABR_COVER(cover_romcam_cam_search_zeros, cam && cmd.cam_search && index == 1392)
  `ABR_COVER(cover_romcam_cam_search_ones, cam && cmd.cam_search && index == 1505)
  `ABR_COVER(cover_romcam_cam_one_hot, cam && cmd.cam_search && index == 1633)
  `ABR_COVER(cover_romcam_cam_invalid, cam && cmd.cam_search && index == 1698)
  `ABR_COVER(cover_romcam_stop_rom_ascending, stop && rom && index < 1024)
  `ABR_COVER(cover_romcam_stop_rom_descending, stop && rom && index >= 1024)
  `ABR_COVER(cover_romcam_stop_march_solid, stop && cam && index < 640)
  `ABR_COVER(cover_romcam_stop_march_check, stop && cam && index >= 640 && index < 1280)
  `ABR_COVER(cover_romcam_stop_search_zeros, stop && cam && index >= 1280 && index < 1393)
  `ABR_COVER(cover_romcam_stop_search_ones, stop && cam && index >= 1393 && index < 1506)
  `ABR_COVER(cover_romcam_stop_one_hot, stop && cam && index >= 1506 && index < 1634)
  `ABR_COVER(cover_romcam_stop_invalid, stop && cam && index >= 1634 && index < 1699)
  `ABR_COVER(cover_romcam_detect_rom_flip, detected_q[0])
  `ABR_COVER(cover_romcam_detect_rom_output, detected_q[1])
  `ABR_COVER(cover_romcam_detect_rom_alias, detected_q[2])
  `ABR_COVER(cover_romcam_detect_rom_stale, detected_q[3])
  `ABR_COVER(cover_romcam_detect_cam_cell, detected_q[4])
  `ABR_COVER(cover_romcam_detect_cam_compare_match, detected_q[5])
  `ABR_COVER(cover_romcam_detect_cam_compare_mismatch, detected_q[6])
  `ABR_COVER(cover_romcam_detect_cam_line0, detected_q[7])
  `ABR_COVER(cover_romcam_detect_cam_line1, detected_q[8])
  `ABR_COVER(cover_romcam_detect_cam_short, detected_q[9])
  `ABR_COVER(cover_romcam_detect_cam_valid, detected_q[10])
  `ABR_COVER(cover_romcam_detect_cam_write, detected_q[11])
  `ABR_COVER_RESET(cover_romcam_reset_in_test, |test)
endmodule

bind abr_romcam abr_romcam_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test     (test_o),
    .cmd      (cmd_o),
    .stop     (stop_i),
    .inst_done(inst_done_o),
    .inst_fail(inst_fail_o)
);

`undef ABR_COVER
`undef ABR_COVER_RESET
