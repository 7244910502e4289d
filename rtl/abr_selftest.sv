// Power-on self-test and in-system test sequencer in front of the scheduler.
`include "abr_assert.svh"

module abr_selftest
  import abr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             loaded_i,
    input  logic                             strap_i,
    input  logic                             nominal_i,
    // Register block
    input  logic                             ist_start_i,
    input  logic                             stop_i,
    output abr_ist_status_t                  status_o,
    output logic                             busy_o,
    output logic                             event_o,
    // Home node
    input  logic                             qack_i,
    output logic                             qreq_o,
    output logic                             hold_ready_o,
    // Scheduler
    output logic                             start_o,
    output logic                             selftest_o,
    output logic                             stop_o,
    input  logic                             run_done_i,
    input  logic                             run_stopped_i,
    input  logic            [   NumMems-1:0] fail_i,
    input  logic            [NumRcInsts-1:0] rc_fail_i       // ROM and CAM instances of the run
);

  localparam int unsigned TimerW = $clog2(QuiesceTimeout);

  abr_selftest_state_e              state_q;
  abr_selftest_state_e              state_d;
  abr_ist_status_t                  status_q;
  abr_ist_status_t                  status_d;
  logic                [TimerW-1:0] timer_q;  // loaded on entry to SeqQuiesce
  logic                [TimerW-1:0] timer_d;
  logic                             supply_wait_q;  // self-test due, supply not yet nominal
  logic                             supply_wait_d;
  logic                             stop_held_q;  // stop seen before the broadcast is done
  logic                             stop_held_d;

  logic                             run_fail;

  // A failing ROM or CAM counts as a failing memory
  assign run_fail = |fail_i || |rc_fail_i;

  // SEQUENCER
  always_comb begin
    state_d       = state_q;
    status_d      = status_q;
    timer_d       = timer_q + TimerW'(state_q == SeqQuiesce);
    supply_wait_d = supply_wait_q;
    stop_held_d   = stop_held_q;
    start_o       = 1'b0;
    selftest_o    = 1'b0;
    event_o       = 1'b0;

    unique case (state_q)
      // The strap is read once, when the broadcast ends. A stop while the
      // self-test waits for the broadcast is held until the broadcast ends and
      // then ends the self-test before it starts, so that the status, the
      // event and ready rise together.
      SeqPowerup: begin
        if (loaded_i) begin
          stop_held_d = 1'b0;
          if (strap_i && (stop_i || stop_held_q)) begin
            state_d                = SeqIdle;
            status_d.selftest_done = 1'b1;
            status_d.selftest_fail = 1'b1;
            event_o                = 1'b1;
          end else if (strap_i) begin
            state_d = SeqSelftest;
            if (nominal_i) begin
              start_o    = 1'b1;
              selftest_o = 1'b1;
            end else begin
              supply_wait_d = 1'b1;
            end
          end else begin
            state_d = SeqIdle;
          end
        end else if (strap_i && stop_i) begin
          stop_held_d = 1'b1;
        end
      end

      // A supply still returning from a sweep level holds the start, and a
      // stop in that wait ends the self-test as a held stop does.
      SeqSelftest: begin
        if (supply_wait_q) begin
          if (stop_i) begin
            state_d                = SeqIdle;
            supply_wait_d          = 1'b0;
            status_d.selftest_done = 1'b1;
            status_d.selftest_fail = 1'b1;
            event_o                = 1'b1;
          end else if (nominal_i) begin
            supply_wait_d = 1'b0;
            start_o       = 1'b1;
            selftest_o    = 1'b1;
          end
        end else if (run_done_i) begin
          state_d                = SeqIdle;
          status_d.selftest_done = 1'b1;
          status_d.selftest_fail = run_stopped_i || run_fail;
        end
      end

      SeqIdle: begin
        if (ist_start_i) begin
          state_d          = SeqQuiesce;
          timer_d          = '0;
          status_d.done    = 1'b0;
          status_d.timeout = 1'b0;
          status_d.stopped = 1'b0;
          status_d.fail    = 1'b0;
        end
      end

      // A stop wins over the acknowledge, and the acknowledge over the time-out.
      SeqQuiesce: begin
        if (stop_i) begin
          state_d          = SeqIdle;
          status_d.stopped = 1'b1;
          event_o          = 1'b1;
        end else if (qack_i) begin
          state_d = SeqRun;
          start_o = 1'b1;
        end else if (timer_q == TimerW'(QuiesceTimeout - 1)) begin
          state_d          = SeqIdle;
          status_d.timeout = 1'b1;
          event_o          = 1'b1;
        end
      end

      SeqRun: begin
        if (run_done_i) begin
          state_d          = SeqIdle;
          status_d.done    = !run_stopped_i;
          status_d.stopped = run_stopped_i;
          status_d.fail    = run_fail;
        end
      end

      default: state_d = SeqIdle;
    endcase

    status_d.busy = state_d[2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SeqPowerup;
      status_q      <= '0;
      supply_wait_q <= 1'b0;
      stop_held_q   <= 1'b0;
    end else begin
      state_q       <= state_d;
      status_q      <= status_d;
      supply_wait_q <= supply_wait_d;
      stop_held_q   <= stop_held_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_d;
    end
  end

  // OUTPUTS
  // An acknowledge that falls during the run stops it at the next element
  // boundary, since the home node may already be using the memories.
  assign stop_o = (state_q == SeqRun) && !qack_i;
  assign qreq_o = state_q[2];
  assign busy_o = state_q[2] || (state_q == SeqSelftest) || (state_q == SeqPowerup && strap_i);
  assign hold_ready_o = (state_q == SeqSelftest) || (state_q == SeqPowerup && strap_i);
  assign status_o = status_q;

  // ASSERTIONS
  `ABR_ASSERT(RequestIsBusy_A, qreq_o == status_o.busy)
  `ABR_ASSERT(StartOnce_A, start_o |=> !start_o)
  `ABR_ASSERT(IstStartIdle_A, ist_start_i |-> state_q == SeqIdle)
  `ABR_ASSERT(OneOutcome_A, $onehot0({status_o.done, status_o.timeout, status_o.stopped}))
  `ABR_ASSERT(NoRunWhileWaiting_A, state_q == SeqQuiesce |-> !run_done_i)
  `ABR_ASSERT(SelftestOnce_A, state_q != SeqPowerup |=> state_q != SeqPowerup)
  `ABR_ASSERT(TimerOnlyQuiescing_A, state_q != SeqQuiesce && !ist_start_i |=> $stable(timer_q))

  // Quiesce handshake and starts
  `ABR_ASSERT(RequestAfterStart_A, ist_start_i |=> qreq_o)
  `ABR_ASSERT(RunNeedsAcknowledge_A, start_o && !selftest_o |-> qreq_o && qack_i)
  `ABR_ASSERT(StopBeatsAcknowledge_A, state_q == SeqQuiesce && stop_i |-> !start_o)
  `ABR_ASSERT(RequestFallsAtRunEnd_A, state_q == SeqRun && run_done_i |=> !qreq_o)
  `ABR_ASSERT(SelftestAfterBroadcast_A,
              start_o && selftest_o |-> loaded_i && (strap_i || supply_wait_q))
  `ABR_ASSERT(SelftestNominal_A, start_o && selftest_o |-> nominal_i)
  `ABR_ASSERT(SupplyWaitInSelftest_A, supply_wait_q |-> state_q == SeqSelftest)
  `ABR_ASSERT(NoRunInSupplyWait_A, supply_wait_q |-> !run_done_i)

  // Self-test end and ready
  // Ready is loaded_i with the hold released, so the self-test's bits and its
  // event come only with the broadcast done, and the bits rise with ready.
  `ABR_ASSERT(StopHeldInPowerup_A, stop_held_q |-> state_q == SeqPowerup)
  `ABR_ASSERT(SelftestLoaded_A, state_q == SeqSelftest |-> loaded_i)
  `ABR_ASSERT(SelftestEndsLoaded_A,
              !state_q[2] && state_d == SeqIdle && state_q != SeqIdle |-> loaded_i)
  `ABR_ASSERT(SelftestBitsLoaded_A, status_d.selftest_done && !status_q.selftest_done |-> loaded_i)
  `ABR_ASSERT(
      SelftestEventLoaded_A,
      event_o && !state_q[2] |-> loaded_i && status_d.selftest_done && !status_q.selftest_done)
  `ABR_ASSERT(SelftestBitsWithReady_A, $rose(status_o.selftest_done)
                                       |-> loaded_i && !hold_ready_o && $past(hold_ready_o))
  `ABR_ASSERT(FailWithDone_A, status_o.selftest_fail |-> status_o.selftest_done)

endmodule
