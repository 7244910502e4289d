// Run starts into the scheduler: self-test sequencer, bitmap dump, Vmin sweep and their multiplexer.
`include "abr_assert.svh"

module abr_run_ctrl
  import abr_pkg::*;
  import abr_vmin_pkg::*;
#(
    parameter int unsigned NumLanes    = 2,
    parameter bit          HasSelftest = 1'b1,
    parameter bit          HasDump     = 1'b1,
    parameter bit          HasVmin     = 1'b1,
    parameter bit          HasRomCam   = 1'b1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Register block
    input  logic                                reg_start_i,
    input  logic                                reg_stop_i,
    input  abr_run_cfg_t                        reg_cfg_i,
    input  logic             [        MemW-1:0] mem_sel_i,
    input  logic                                ist_start_i,
    output abr_ist_status_t                     ist_status_o,
    output logic                                seq_busy_o,
    output logic                                seq_event_o,
    input  logic                                dump_start_i,
    input  logic             [        MemW-1:0] dump_index_i,
    input  logic                                dump_pop_i,
    output abr_dump_rec_t                       dump_head_o,
    output logic             [  DumpLevelW-1:0] dump_level_o,
    output logic                                dump_busy_o,
    input  abr_vmin_ctrl_t                      vmin_ctrl_i,
    input  logic                                vmin_start_i,
    output abr_vmin_status_t                    vmin_status_o,
    output abr_vmin_entry_t                     vmin_entry_o,
    output logic                                vmin_done_o,
    output logic                                vmin_busy_o,
    output logic                                nominal_o,
    // Home node
    input  logic                                selftest_strap_i,
    input  logic                                loaded_i,
    input  logic                                qack_i,
    output logic                                qreq_o,
    output logic                                hold_ready_o,
    // Supply regulator
    output logic                                supply_req_o,
    output logic             [  VminLevelW-1:0] supply_level_o,
    input  logic                                supply_ack_i,
    // Scheduler
    output logic                                start_o,
    output logic                                stop_o,
    output abr_run_cfg_t                        cfg_o,
    output logic                                rc_clear_o,
    input  logic                                run_done_i,
    input  logic                                run_stopped_i,
    input  logic             [     NumMems-1:0] mem_done_i,
    input  logic             [     NumMems-1:0] mem_fail_i,
    input  logic             [  NumRcInsts-1:0] rc_fail_i,
    // Lane 0 to the dump
    input  abr_cmd_t                            lane_cmd_i,
    input  abr_fail_rec_t    [MemsPerGroup-1:0] lane_rec_i,
    output logic                                dump_hold_o,
    // Lanes and scheduler as the assertions see them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [    NumLanes-1:0] lane_busy_i,
    input  logic                                run_busy_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // NETS
  logic               seq_start;
  logic               seq_selftest;
  logic               seq_stop;
  logic               vmin_run_start;
  logic               vmin_run_stop;
  logic [NumMems-1:0] vmin_mem_en;

  // SELF-TEST SEQUENCER
  if (HasSelftest) begin : g_selftest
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
        .loaded_i     (loaded_i),
        .strap_i      (selftest_strap),
        .nominal_i    (nominal_o),
        .ist_start_i  (ist_start_i),
        .stop_i       (reg_stop_i),
        .status_o     (ist_status_o),
        .busy_o       (seq_busy_o),
        .event_o      (seq_event_o),
        .qack_i       (qack_i),
        .qreq_o       (qreq_o),
        .hold_ready_o (hold_ready_o),
        .start_o      (seq_start),
        .selftest_o   (seq_selftest),
        .stop_o       (seq_stop),
        .run_done_i   (run_done_i),
        .run_stopped_i(run_stopped_i),
        .fail_i       (mem_fail_i),
        .rc_fail_i    (rc_fail_i)
    );
  end else begin : g_no_selftest
    assign ist_status_o = '0;
    assign seq_busy_o   = 1'b0;
    assign seq_event_o  = 1'b0;
    assign qreq_o       = 1'b0;
    assign hold_ready_o = 1'b0;
    assign seq_start    = 1'b0;
    assign seq_selftest = 1'b0;
    assign seq_stop     = 1'b0;

    /* verilator lint_off UNUSED */
    // The strap and the in-system start have no function without the sequencer
    logic unused_selftest;
    assign unused_selftest = ^{selftest_strap_i, ist_start_i, loaded_i, qack_i, rc_fail_i};
    /* verilator lint_on UNUSED */
  end

  // BITMAP DUMP
  // The dump starts with every lane idle, and the scheduler launches on the
  // lowest free lane, so the dumped group always runs in lane 0.
  if (HasDump) begin : g_dump
    abr_dump u_dump (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .start_i   (dump_start_i),
        .slot_i    (dump_index_i[BlockW-1:0]),
        .pop_i     (dump_pop_i),
        .head_o    (dump_head_o),
        .level_o   (dump_level_o),
        .busy_o    (dump_busy_o),
        .run_done_i(run_done_i),
        .cmd_i     (lane_cmd_i),
        .rec_i     (lane_rec_i),
        .hold_o    (dump_hold_o)
    );
  end else begin : g_no_dump
    assign dump_head_o  = '0;
    assign dump_level_o = '0;
    assign dump_busy_o  = 1'b0;
    assign dump_hold_o  = 1'b0;

    /* verilator lint_off UNUSED */
    // Register block outputs and lane 0's records that only the dump reads
    logic unused_dump;
    assign unused_dump = ^{dump_pop_i, lane_cmd_i, lane_rec_i};
    /* verilator lint_on UNUSED */
  end

  // VMIN SWEEP
  if (HasVmin) begin : g_vmin
    logic supply_ack;

    // The synchronizer resets to one, so after a core reset the supply counts
    // as not nominal until the regulator is seen to have returned.
    abr_sync2 #(
        .ResetValue(1'b1)
    ) u_sync_supply_ack (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (supply_ack_i),
        .q_o   (supply_ack)
    );

    abr_vmin u_vmin (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctrl_i       (vmin_ctrl_i),
        .start_i      (vmin_start_i),
        .stop_i       (reg_stop_i),
        .mem_en_i     (reg_cfg_i.mem_en),
        .mem_sel_i    (mem_sel_i),
        .entry_o      (vmin_entry_o),
        .status_o     (vmin_status_o),
        .done_o       (vmin_done_o),
        .busy_o       (vmin_busy_o),
        .nominal_o    (nominal_o),
        .run_start_o  (vmin_run_start),
        .run_stop_o   (vmin_run_stop),
        .run_mem_en_o (vmin_mem_en),
        .run_done_i   (run_done_i),
        .run_stopped_i(run_stopped_i),
        .mem_done_i   (mem_done_i),
        .mem_fail_i   (mem_fail_i),
        .req_o        (supply_req_o),
        .level_o      (supply_level_o),
        .ack_i        (supply_ack)
    );
  end else begin : g_no_vmin
    assign supply_req_o   = 1'b0;
    assign supply_level_o = '0;
    assign nominal_o      = 1'b1;
    assign vmin_status_o  = '0;
    assign vmin_entry_o   = '0;
    assign vmin_done_o    = 1'b0;
    assign vmin_busy_o    = 1'b0;
    assign vmin_run_start = 1'b0;
    assign vmin_run_stop  = 1'b0;
    assign vmin_mem_en    = '0;

    /* verilator lint_off UNUSED */
    // The regulator's acknowledge and the sweep settings have no reader
    logic unused_vmin;
    assign unused_vmin = ^{supply_ack_i, vmin_ctrl_i, vmin_start_i, mem_sel_i, mem_done_i};
    /* verilator lint_on UNUSED */
  end

  // RUN START MULTIPLEXER
  // The scheduler samples its settings at start only, except the budget, which
  // it reads at every launch and which always comes from the register block.
  // CMD.START and the in-system test take the ROM and CAM instances from the
  // register block.
  always_comb begin
    cfg_o = reg_cfg_i;
    if (seq_selftest) begin
      cfg_o.mode       = ModeRepair;
      cfg_o.passes     = 2'(SelftestPasses);
      cfg_o.algo       = AlgoMarchCm;
      cfg_o.fast_col   = 1'b0;
      cfg_o.complement = 1'b0;
      cfg_o.bg_mask    = 4'b0001;
      cfg_o.mem_en     = '1;
      cfg_o.rc_en      = '1;
    end else if (seq_start) begin
      cfg_o.mode = ModeRepair;
    end else if (dump_start_i) begin
      cfg_o.mode   = ModeTest;
      cfg_o.mem_en = NumMems'(1) << dump_index_i;
      cfg_o.rc_en  = '0;
    end else if (vmin_run_start) begin
      cfg_o.mode    = ModeTest;
      cfg_o.logical = 1'b1;
      cfg_o.mem_en  = vmin_mem_en;
      cfg_o.rc_en   = '0;
    end
    if (!HasRomCam) cfg_o.rc_en = '0;
  end

  assign start_o    = reg_start_i | seq_start | dump_start_i | vmin_run_start;
  assign stop_o     = reg_stop_i | seq_stop | vmin_run_stop;

  // The ROM and CAM status belongs to the runs that can include group 12
  assign rc_clear_o = reg_start_i | seq_start;

  // ASSERTIONS
  // The dump reads the records of lane 0 only. A dump starts with every lane
  // idle and its one group goes to the lowest free lane, so no other lane runs.
  `ABR_ASSERT(DumpStartsIdle_A, dump_start_i |-> lane_busy_i == '0)
  `ABR_ASSERT(DumpInLaneZero_A, dump_busy_o |-> (lane_busy_i & ~NumLanes'(1)) == '0)

  // Start sources
  `ABR_ASSERT(StartsApart_A, $onehot0({reg_start_i, seq_start, dump_start_i, vmin_run_start}))

  // Supply
  // Only a sweep level runs a March below nominal. Every other start sees a
  // nominal supply.
  `ABR_ASSERT(StartsNominal_A, reg_start_i || seq_start || dump_start_i |-> nominal_o)
  `ABR_ASSERT(LevelRunsInSweep_A, vmin_run_start |-> vmin_busy_o && !run_busy_i)

  // A clear never lands on a running group 12
  `ABR_ASSERT(RcClearIdle_A, rc_clear_o |-> !run_busy_i)

endmodule
