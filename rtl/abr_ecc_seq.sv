// Run-time repair sequencer: grant, quiesce handshake, lane launch and end.
`include "abr_assert.svh"

module abr_ecc_seq
  import abr_pkg::*;
  import abr_ecc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // ECC log
    input  logic                             rep_req_i,
    input  logic          [      GroupW-1:0] rep_group_i,
    output logic                             rep_gnt_o,
    output abr_ecc_step_e                    step_o,
    output logic                             end_o,
    output logic                             end_abandon_o,
    output logic          [MemsPerGroup-1:0] end_unrep_o,
    // Top level and register block
    input  logic                             free_i,
    input  logic                             claim_i,
    input  logic                             stop_i,
    output logic                             pend_o,
    // Home node
    output logic                             qreq_o,
    input  logic                             qack_i,
    // Scheduler and lane 0
    output logic                             launch_o,
    output logic          [      GroupW-1:0] group_o,
    output logic                             lane_stop_o,
    input  abr_ecc_step_e                    lane_step_i,
    input  logic                             lane_finish_i,
    input  logic                             lane_abort_i,
    input  logic          [MemsPerGroup-1:0] lane_unrep_i
);

  localparam int unsigned TimerW = $clog2(QuiesceTimeout);

  // SEQUENCE STATE
  // The request is high from the grant to the end. The lane runs from the
  // acknowledge to the end.
  logic              pend_q;  // granted, the log starts in this cycle
  logic              qreq_q;
  logic              run_q;
  logic              stop_q;
  logic [TimerW-1:0] timer_q;
  logic [GroupW-1:0] group_q;

  logic              grant;
  logic              quiescing;
  logic              timeout;
  logic              quiesce_end;
  logic              lane_end;
  logic              stop_seen;

  assign quiescing   = qreq_q && !run_q;
  assign timeout     = timer_q == TimerW'(QuiesceTimeout - 1);

  // A stop wins over the acknowledge, and the acknowledge over the time-out.
  assign launch_o    = quiescing && !stop_i && qack_i;
  assign quiesce_end = quiescing && (stop_i || (!qack_i && timeout));

  assign lane_end    = run_q && (lane_finish_i || lane_abort_i);

  // A stop or a falling acknowledge is held for the lane, which acts on it or
  // ignores it by its own step.
  assign stop_seen   = run_q && (stop_i || !qack_i);

  // The grant is registered to keep the bus access decode behind the claim
  // out of the log's start. The pending cycle counts as busy, so the register
  // block refuses every start-type write in it, and the log starts only if
  // its request and the free terms still hold.
  assign grant       = rep_req_i && free_i && !claim_i && !qreq_q && !pend_q;
  assign rep_gnt_o   = pend_q && rep_req_i && free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= 1'b0;
      qreq_q  <= 1'b0;
      run_q   <= 1'b0;
      stop_q  <= 1'b0;
      timer_q <= '0;
      group_q <= '0;
    end else begin
      pend_q <= grant;

      if (rep_gnt_o) begin
        qreq_q  <= 1'b1;
        timer_q <= '0;
        group_q <= rep_group_i;
      end else if (quiescing) begin
        timer_q <= timer_q + 1'b1;
      end

      if (launch_o) run_q <= 1'b1;
      if (stop_seen) stop_q <= 1'b1;

      if (quiesce_end || lane_end) begin
        qreq_q <= 1'b0;
        run_q  <= 1'b0;
        stop_q <= 1'b0;
      end
    end
  end

  // STEP
  // The lane shows its step only while it is busy, so the cycles between the
  // acknowledge and the lane's start show the report step.
  always_comb begin
    step_o = EccStepIdle;
    if (quiescing) begin
      step_o = EccStepQuiesce;
    end else if (run_q) begin
      step_o = EccStepSpareTest;
      if (lane_step_i inside {EccStepSpareTest, EccStepAnalysis, EccStepMigrate}) begin
        step_o = lane_step_i;
      end
    end
  end

  // OUTPUTS
  assign pend_o        = pend_q;
  assign qreq_o        = qreq_q;
  assign group_o       = group_q;
  assign lane_stop_o   = stop_q || stop_seen;
  assign end_o         = quiesce_end || lane_end;
  assign end_abandon_o = quiesce_end || (run_q && lane_abort_i);
  assign end_unrep_o   = (run_q && lane_finish_i) ? lane_unrep_i : '0;

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic [TimerW:0] held_q;  // cycles of the request before this one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else if (!qreq_o) held_q <= '0;
    else if (held_q != '1) held_q <= held_q + 1'b1;
  end
`endif

  `ABR_ASSERT(GrantWhenIdle_A, rep_gnt_o |-> pend_q && rep_req_i && free_i && !qreq_o)
  `ABR_ASSERT(PendOneCycle_A, pend_q |=> !pend_q)
  `ABR_ASSERT(PendAfterFreeCycle_A, pend_q |-> $past(rep_req_i && free_i && !claim_i && !qreq_q))
  `ABR_ASSERT(RunInsideRequest_A, run_q |-> qreq_q)
  `ABR_ASSERT(LaneEndOnlyRunning_A, lane_finish_i || lane_abort_i |-> run_q)
  `ABR_ASSERT(LaneEndOnce_A, !(lane_finish_i && lane_abort_i))
  `ABR_ASSERT(StopOnlyRunning_A, lane_stop_o |-> run_q)
  `ABR_ASSERT(
      StepWhileBusy_A,
      qreq_o |-> step_o inside {EccStepQuiesce, EccStepSpareTest, EccStepAnalysis, EccStepMigrate})

  // Quiesce handshake
  `ABR_ASSERT(RequestAfterGrant_A, rep_gnt_o |=> qreq_o && step_o == EccStepQuiesce)
  `ABR_ASSERT(RequestFromGrant_A, $rose(qreq_o) |-> $past(rep_gnt_o))
  `ABR_ASSERT(RequestHeld_A, qreq_o && !end_o |=> qreq_o)
  `ABR_ASSERT(RequestFallsAtEnd_A, end_o |-> qreq_o ##1 !qreq_o)
  `ABR_ASSERT(LaunchNeedsAcknowledge_A, launch_o |-> qreq_o && qack_i && !stop_i && !run_q)
  `ABR_ASSERT(StopBeatsAcknowledge_A, quiescing && stop_i |-> !launch_o && end_o && end_abandon_o)
  `ABR_ASSERT(AcknowledgeBeatsTimeout_A, quiescing && qack_i && !stop_i |-> !end_o)
  `ABR_ASSERT(TimeoutAbandons_A,
              quiescing && timeout && !qack_i && !stop_i |-> end_o && end_abandon_o)
  `ABR_ASSERT(WaitBounded_A, quiescing |-> held_q < (TimerW + 1)'(QuiesceTimeout))
  `ABR_ASSERT(TimeoutAtLimit_A,
              quiesce_end && !stop_i |-> held_q == (TimerW + 1)'(QuiesceTimeout - 1))
  `ABR_ASSERT(QuiesceEndAbandons_A, quiescing && end_o |-> end_abandon_o && end_unrep_o == '0)
  `ABR_ASSERT(AbandonWithoutUnrep_A, end_abandon_o |-> end_o && end_unrep_o == '0)

endmodule
