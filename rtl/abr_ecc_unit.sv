// ECC error log and run-time repair sequencer with their glue to the register block and lane 0.
`include "abr_assert.svh"

module abr_ecc_unit
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter bit HasEccLog = 1'b1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // ECC error log port
    input  logic                               ecc_valid_i,
    output logic                               ecc_ready_o,
    input  logic            [        MemW-1:0] ecc_mem_i,
    input  logic            [    EccAddrW-1:0] ecc_addr_i,
    input  logic            [        BitW-1:0] ecc_bit_i,
    input  logic                               ecc_uncorr_i,
    input  logic                               ready_i,
    // Register block
    input  abr_ecc_ctrl_t                      ctrl_i,
    input  abr_ecc_cmd_t                       cmd_i,
    input  logic            [   EccIndexW-1:0] entry_sel_i,
    output abr_ecc_entry_t                     entry_o,
    input  logic            [        MemW-1:0] mem_sel_i,
    output logic            [EccMemSpareW-1:0] mem_spares_o,
    output abr_ecc_status_t                    status_o,
    output abr_ecc_event_t                     event_o,
    input  logic                               claim_i,
    input  logic                               stop_i,
    input  logic                               swq_i,
    output logic                               busy_o,           // busy term of the register block
    // Other owners of the lanes, the repair bus and the handshake
    input  logic                               run_busy_i,
    input  logic                               seq_busy_i,
    input  logic                               dump_busy_i,
    input  logic                               vmin_busy_i,
    input  logic                               chain_busy_i,
    input  logic                               fuse_busy_i,
    input  logic                               nominal_i,
    // Home node
    input  logic                               qack_i,
    input  logic                               qack_ok_i,
    output logic                               qreq_o,
    // Scheduler and lane 0
    output logic                               launch_o,
    output logic            [      GroupW-1:0] group_o,
    output logic                               lane_stop_o,
    input  logic                               lane_log_i,
    input  logic                               lane_finish_i,
    input  logic                               lane_abort_i,
    input  logic                               log_feed_i,
    output abr_fail_rec_t                      log_rec_o,
    output logic                               log_rec_done_o,
    input  abr_ecc_step_e                      log_step_i,
    input  logic                               log_spare_i,
    input  abr_rep_rec_t                       log_spare_rec_i,
    input  logic            [MemsPerGroup-1:0] log_unrep_i
);

  logic ecc_busy;
  logic ecc_pend;

  assign busy_o = run_busy_i | seq_busy_i | dump_busy_i | vmin_busy_i | ecc_busy | ecc_pend;

  if (HasEccLog) begin : g_ecc_log
    logic                             free;
    logic                             rep_req;
    logic          [      GroupW-1:0] rep_group;
    logic                             rep_gnt;
    abr_ecc_step_e                    step;
    logic                             repair_end;
    logic                             repair_abandon;
    logic          [MemsPerGroup-1:0] repair_unrep;
    abr_ecc_rec_t                     rec;

    // A repair starts only when nothing else owns the lanes, the repair bus or
    // the quiesce handshake, and on a nominal supply. The raw acknowledge keeps
    // a repair from starting while the home node still leaves an earlier quiesce.
    assign free = !run_busy_i && !seq_busy_i && !dump_busy_i && !vmin_busy_i && !chain_busy_i &&
        !fuse_busy_i && !swq_i && !qack_i && nominal_i;

    assign rec = '{mem: ecc_mem_i, addr: ecc_addr_i, bit_pos: ecc_bit_i, uncorr: ecc_uncorr_i};

    // ECC LOG
    abr_ecc_log u_ecc_log (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rec_valid_i  (ecc_valid_i),
        .rec_ready_o  (ecc_ready_o),
        .rec_i        (rec),
        .ready_i      (ready_i),
        .ctrl_i       (ctrl_i),
        .cmd_i        (cmd_i),
        .entry_sel_i  (entry_sel_i),
        .entry_o      (entry_o),
        .mem_sel_i    (mem_sel_i),
        .mem_spares_o (mem_spares_o),
        .status_o     (status_o),
        .event_o      (event_o),
        .rep_req_o    (rep_req),
        .rep_group_o  (rep_group),
        .rep_gnt_i    (rep_gnt),
        .busy_o       (ecc_busy),
        .step_i       (step),
        .feed_start_i (log_feed_i),
        .feed_o       (log_rec_o),
        .feed_done_o  (log_rec_done_o),
        .spare_valid_i(log_spare_i),
        .spare_i      (log_spare_rec_i),
        .end_i        (repair_end),
        .end_abandon_i(repair_abandon),
        .end_unrep_i  (repair_unrep)
    );

    // RUN-TIME REPAIR SEQUENCER
    // Lane 0 ends a run-time repair only while it runs in log mode.
    abr_ecc_seq u_ecc_seq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rep_req_i    (rep_req),
        .rep_group_i  (rep_group),
        .rep_gnt_o    (rep_gnt),
        .step_o       (step),
        .end_o        (repair_end),
        .end_abandon_o(repair_abandon),
        .end_unrep_o  (repair_unrep),
        .free_i       (free),
        .claim_i      (claim_i),
        .stop_i       (stop_i),
        .pend_o       (ecc_pend),
        .qreq_o       (qreq_o),
        .qack_i       (qack_ok_i),
        .launch_o     (launch_o),
        .group_o      (group_o),
        .lane_stop_o  (lane_stop_o),
        .lane_step_i  (log_step_i),
        .lane_finish_i(lane_log_i && lane_finish_i),
        .lane_abort_i (lane_log_i && lane_abort_i),
        .lane_unrep_i (log_unrep_i)
    );

    // ASSERTIONS
    // A run-time repair owns the lanes, the bus and the handshake alone
    `ABR_ASSERT(EccRepairAlone_A,
                ecc_busy |-> !run_busy_i && !seq_busy_i && !dump_busy_i && !vmin_busy_i &&
                !chain_busy_i && !fuse_busy_i)
    `ABR_ASSERT(EccGrantFree_A, rep_gnt |-> !ecc_busy && !qreq_o && !swq_i && !seq_busy_i)
    `ABR_ASSERT(EccGrantNominal_A, rep_gnt |-> nominal_i)
  end else begin : g_no_ecc_log
    // The port takes every record and discards it
    logic ready_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ready_q <= 1'b0;
      else ready_q <= 1'b1;
    end

    assign ecc_ready_o    = ready_q;
    assign entry_o        = '0;
    assign mem_spares_o   = '0;
    assign status_o       = '0;
    assign event_o        = '0;
    assign ecc_busy       = 1'b0;
    assign ecc_pend       = 1'b0;
    assign qreq_o         = 1'b0;
    assign launch_o       = 1'b0;
    assign group_o        = '0;
    assign lane_stop_o    = 1'b0;
    assign log_rec_o      = '0;
    assign log_rec_done_o = 1'b0;

    /* verilator lint_off UNUSED */
    // Record fields, log controls, the free terms and lane 0's log outputs have no reader
    logic unused_ecc;
    assign unused_ecc = ^{ecc_valid_i, ecc_mem_i, ecc_addr_i, ecc_bit_i, ecc_uncorr_i, ready_i,
                          ctrl_i, cmd_i, entry_sel_i, mem_sel_i, claim_i, stop_i, swq_i,
                          chain_busy_i, fuse_busy_i, nominal_i, qack_i, qack_ok_i, lane_log_i,
                          lane_finish_i, lane_abort_i, log_feed_i, log_step_i, log_spare_i,
                          log_spare_rec_i, log_unrep_i};
    /* verilator lint_on UNUSED */
  end

endmodule
