// Vmin sweep sequencer, regulator handshake and per-memory log.
`include "abr_assert.svh"

module abr_vmin
  import abr_pkg::*;
  import abr_vmin_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register block
    input  abr_vmin_ctrl_t                    ctrl_i,
    input  logic                              start_i,
    input  logic                              stop_i,
    input  logic             [   NumMems-1:0] mem_en_i,
    input  logic             [      MemW-1:0] mem_sel_i,
    output abr_vmin_entry_t                   entry_o,
    output abr_vmin_status_t                  status_o,
    output logic                              done_o,
    output logic                              busy_o,
    output logic                              nominal_o,
    // Scheduler, through the start multiplexer
    output logic                              run_start_o,
    output logic                              run_stop_o,
    output logic             [   NumMems-1:0] run_mem_en_o,
    input  logic                              run_done_i,
    input  logic                              run_stopped_i,
    input  logic             [   NumMems-1:0] mem_done_i,
    input  logic             [   NumMems-1:0] mem_fail_i,
    // Regulator, acknowledge already synchronized
    output logic                              req_o,
    output logic             [VminLevelW-1:0] level_o,
    input  logic                              ack_i
);

  localparam int unsigned CommitW = $clog2(VminCommitWait + 1);
  localparam int unsigned ExpCodes = 2 ** VminExpW;

  // SWEEP STATE
  // While the sweep is busy the outcome holds the reason of an early end, so
  // the status shows it only once the sweep is idle.
  abr_vmin_step_e step_q;
  abr_vmin_step_e step_d;
  abr_vmin_outcome_e outcome_q;
  abr_vmin_outcome_e outcome_d;
  logic req_q;
  logic req_d;
  logic run_q;  // the level's run is in the scheduler
  logic run_d;
  logic done_q;
  logic done_d;
  logic [VminLevelW-1:0] level_q;
  logic [VminLevelW-1:0] level_d;
  logic [VminCountW-1:0] count_q;
  logic [VminCountW-1:0] count_d;
  logic [VminTimerW-1:0] timer_q;  // loaded with one at a step's entry
  logic [VminTimerW-1:0] timer_d;
  logic [VminNominalW-1:0] wait_q;
  logic [VminNominalW-1:0] wait_d;

  // LOG
  abr_vmin_state_e [NumMems-1:0] log_state_q;
  logic [NumMems-1:0][VminLevelW-1:0] log_level_q;

  logic [NumMems-1:0] failed;
  logic [NumMems-1:0] in_sweep;
  logic [NumMems-1:0] passed;
  logic [NumMems-1:0] failing;
  logic [NumMems-1:0] level_we;

  // SUPPLY AND LEVEL TERMS
  logic nominal;
  logic timed;  // a step that reads the timer
  logic expired;
  logic [ExpCodes-1:0] timer_wide;
  logic commit_cycle;
  logic borrow;
  logic [VminLevelW-1:0] next_level;
  logic more;
  abr_vmin_outcome_e event_cause;

  logic clear;
  logic commit;

  assign nominal              = !req_q && !ack_i && wait_q == '0;
  assign timed                = step_q inside {VminStepRise, VminStepCommit, VminStepFall};

  // The time-out is one bit of the timer: loaded with one, bit TIMEOUT rises
  // in the 2^TIMEOUT-th cycle of the step.
  assign timer_wide           = ExpCodes'(timer_q);
  assign expired              = timer_wide[ctrl_i.timeout];
  assign commit_cycle         = timer_q[CommitW-1:0] == CommitW'(VminCommitWait);

  assign {borrow, next_level} = {1'b0, level_q} - {1'b0, ctrl_i.step};

  // States 2 and 3 have bit 1 set
  for (genvar m = 0; m < NumMems; m++) begin : g_sweep
    assign failed[m] = log_state_q[m][1];
  end

  assign in_sweep = mem_en_i & ~failed;
  assign passed   = in_sweep & mem_done_i & ~mem_fail_i;
  assign failing  = in_sweep & mem_fail_i;
  assign more     = !borrow && next_level >= ctrl_i.last && |in_sweep;

  // A stop wins over a supply loss
  always_comb begin
    event_cause = VminOutNone;
    if (stop_i) event_cause = VminOutStopped;
    else if (!ack_i) event_cause = VminOutLost;
  end

  // SEQUENCER
  always_comb begin
    step_d      = step_q;
    outcome_d   = outcome_q;
    req_d       = req_q;
    run_d       = run_q;
    level_d     = level_q;
    count_d     = count_q;
    timer_d     = timer_q + VminTimerW'(timed);
    done_d      = 1'b0;
    run_start_o = 1'b0;
    clear       = 1'b0;
    commit      = 1'b0;

    unique case (step_q)
      VminStepIdle: begin
        if (start_i) begin
          clear     = 1'b1;
          count_d   = '0;
          outcome_d = VminOutNone;
          if (|mem_en_i) begin
            step_d  = VminStepRise;
            level_d = ctrl_i.first;
            req_d   = nominal;
            timer_d = VminTimerW'(1);
          end else begin
            outcome_d = VminOutDone;
            done_d    = 1'b1;
          end
        end
      end

      // The request waits here for a nominal supply only if the supply left
      // nominal between the register check and the start.
      VminStepRise: begin
        if (stop_i || (expired && !(req_q && ack_i))) begin
          outcome_d = stop_i ? VminOutStopped : VminOutTimeout;
          step_d    = VminStepFall;
          req_d     = 1'b0;
          timer_d   = VminTimerW'(1);
        end else if (req_q && ack_i) begin
          step_d = VminStepRun;
        end else if (!req_q && nominal) begin
          req_d   = 1'b1;
          timer_d = VminTimerW'(1);
        end
      end

      // A stop or a loss in the start cycle starts no run. Later ones stop
      // the run and wait for its end.
      VminStepRun: begin
        if (!run_q) begin
          if (event_cause != VminOutNone) begin
            outcome_d = event_cause;
            step_d    = VminStepFall;
            req_d     = 1'b0;
            timer_d   = VminTimerW'(1);
          end else begin
            run_start_o = 1'b1;
            run_d       = 1'b1;
          end
        end else begin
          if (outcome_q == VminOutNone) outcome_d = event_cause;
          if (run_done_i) begin
            run_d = 1'b0;
            if (outcome_d == VminOutNone && run_stopped_i) outcome_d = VminOutStopped;
            timer_d = VminTimerW'(1);
            if (outcome_d == VminOutNone) begin
              step_d = VminStepCommit;
            end else begin
              step_d = VminStepFall;
              req_d  = 1'b0;
            end
          end
        end
      end

      VminStepCommit: begin
        if (event_cause != VminOutNone || commit_cycle) begin
          outcome_d = event_cause;
          commit    = event_cause == VminOutNone;
          step_d    = VminStepFall;
          req_d     = 1'b0;
          timer_d   = VminTimerW'(1);
          if (commit) count_d = count_q + 1'b1;
        end
      end

      VminStepFall: begin
        if (outcome_q == VminOutNone && stop_i) outcome_d = VminOutStopped;
        if (nominal && outcome_d == VminOutNone && more) begin
          step_d  = VminStepRise;
          level_d = next_level;
          req_d   = 1'b1;
          timer_d = VminTimerW'(1);
        end else if (nominal || expired) begin
          step_d = VminStepIdle;
          done_d = 1'b1;
          if (outcome_d == VminOutNone) outcome_d = nominal ? VminOutDone : VminOutTimeout;
        end
      end

      default: step_d = VminStepIdle;
    endcase
  end

  // The wait is held at its full count while the request is high, so it
  // starts from it in the first cycle after the fall.
  assign wait_d = req_q ? VminNominalW'(VminNominalWait) : wait_q - VminNominalW'(wait_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= VminStepIdle;
      outcome_q <= VminOutNone;
      req_q     <= 1'b0;
      run_q     <= 1'b0;
      done_q    <= 1'b0;
      level_q   <= '0;
      count_q   <= '0;
      timer_q   <= '0;
      wait_q    <= VminNominalW'(VminNominalWait);
    end else begin
      step_q    <= step_d;
      outcome_q <= outcome_d;
      req_q     <= req_d;
      run_q     <= run_d;
      done_q    <= done_d;
      level_q   <= level_d;
      count_q   <= count_d;
      timer_q   <= timer_d;
      wait_q    <= wait_d;
    end
  end

  // LOG UPDATE
  // Only the states are reset. A level is read only behind a state other
  // than not run, and it is written whenever its state takes 1 or 3.
  for (genvar m = 0; m < NumMems; m++) begin : g_level
    assign level_we[m] = commit && (passed[m] || (failing[m] && !log_state_q[m][0]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_state_q <= '{default: VminNotRun};
    end else begin
      for (int m = 0; m < NumMems; m++) begin
        if (clear) begin
          log_state_q[m] <= VminNotRun;
        end else if (commit && passed[m]) begin
          log_state_q[m] <= VminPassed;
        end else if (commit && failing[m]) begin
          log_state_q[m] <= log_state_q[m] == VminNotRun ? VminFailFirst : VminFailed;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumMems; m++) begin
      if (level_we[m]) log_level_q[m] <= level_q;
    end
  end

  // OUTPUTS
  // The read select is an AND-OR of the decoded memory select, which comes
  // out smaller than an indexed select. A select past the last memory reads
  // zero.
  logic [$bits(abr_vmin_state_e)-1:0] read_state;
  logic [             VminLevelW-1:0] read_level;

  always_comb begin
    read_state = '0;
    read_level = '0;
    for (int m = 0; m < NumMems; m++) begin
      if (mem_sel_i == MemW'(m)) begin
        read_state = read_state | log_state_q[m];
        read_level = read_level | log_level_q[m];
      end
    end
  end

  // A start in this cycle clears the log at its end, and the register block
  // already shows the sweep busy, so the entry reads as cleared now.
  assign entry_o = '{
          state: start_i ? VminNotRun : abr_vmin_state_e'(read_state),
          level: start_i || read_state == VminNotRun ? '0 : read_level
      };

  assign busy_o = step_q != VminStepIdle;
  assign nominal_o = nominal;
  assign done_o = done_q;
  assign req_o = req_q;
  assign level_o = level_q;
  assign run_mem_en_o = in_sweep;
  assign run_stop_o = run_q && (outcome_q != VminOutNone || event_cause != VminOutNone);

  assign status_o = '{
          busy: busy_o,
          nominal: nominal,
          step: step_q,
          outcome: busy_o || start_i ? VminOutNone : outcome_q,
          level: level_q,
          count: start_i ? '0 : count_q
      };

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic               sched_run_q;  // a run this unit started has not ended
  logic               held_q;  // acknowledge high and no stop since the level's step 2 began
  logic               normal_end_q;  // the level's run ended without a stop
  logic [CommitW-1:0] since_end_q;  // cycles since that end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_run_q  <= 1'b0;
      held_q       <= 1'b0;
      normal_end_q <= 1'b0;
      since_end_q  <= '0;
    end else begin
      if (run_start_o) sched_run_q <= 1'b1;
      else if (run_done_i) sched_run_q <= 1'b0;

      if (step_q == VminStepRise && step_d == VminStepRun) held_q <= 1'b1;
      else if (!ack_i || stop_i) held_q <= 1'b0;

      if (run_start_o) normal_end_q <= 1'b0;
      else if (sched_run_q && run_done_i && !run_stopped_i) normal_end_q <= 1'b1;

      if (sched_run_q && run_done_i) since_end_q <= CommitW'(1);
      else if (since_end_q != '1) since_end_q <= since_end_q + 1'b1;
    end
  end
`endif

  // Regulator handshake
  `ABR_ASSERT(RequestOnlyBusy_A, req_o |-> busy_o)
  `ABR_ASSERT(LevelHeldWithRequest_A, req_o && $past(req_o) |-> level_o == $past(level_o))
  `ABR_ASSERT(RiseOnlyNominal_A, $rose(req_o) |-> $past(!req_o && !ack_i && wait_q == '0))
  `ABR_ASSERT(RunStartSettled_A, run_start_o |-> req_o && ack_i && !stop_i && !run_q)
  `ABR_ASSERT(TimerHeldUntimed_A, !timed && step_d == step_q |=> $stable(timer_q))

  // Commit
  `ABR_ASSERT(
      CommitAfterHeldAck_A,
      commit |-> held_q && ack_i && !stop_i && normal_end_q && since_end_q == CommitW'(VminCommitWait) && step_q == VminStepCommit)
  `ABR_ASSERT(CountOnlyAtCommit_A, count_q != $past(count_q) |-> $past(commit) || ($past(start_i)
                                   && count_q == '0))
  `ABR_ASSERT(CountBounded_A, count_q <= VminCountW'(2 ** VminLevelW))

  // Log states: 0 to 1 or 3 and 1 to 2 at a commit, anything to 0 only at a start
  for (genvar m = 0; m < NumMems; m++) begin : g_log_a
    `ABR_ASSERT(LogStateMove_A,
                log_state_q[m] != $past(
                    log_state_q[m]
                ) |-> ($past(
                    start_i
                ) && log_state_q[m] == VminNotRun) || ($past(
                    commit
                ) && $past(
                    log_state_q[m]
                ) == VminNotRun && log_state_q[m] inside {VminPassed, VminFailFirst}) || ($past(
                    commit
                ) && $past(
                    log_state_q[m]
                ) == VminPassed && log_state_q[m] == VminFailed))
    `ABR_ASSERT(LogLevelAtCommit_A,
                log_level_q[m] != $past(
                    log_level_q[m]
                ) |-> $past(
                    commit && in_sweep[m]
                ) && log_level_q[m] == $past(
                    level_q
                ))
  end

  // Scheduler and register block
  `ABR_ASSERT(StartWhenIdle_A, start_i |-> !busy_o)
  `ABR_ASSERT(SettingsHeldWhileBusy_A, busy_o && $past(busy_o) |-> $stable(ctrl_i) && $stable
                                       (mem_en_i))
  `ABR_ASSERT(BusyWhileRunning_A, sched_run_q |-> busy_o && run_q)
  `ABR_ASSERT(OutcomeFirstEventHeld_A, busy_o && $past(busy_o && outcome_q != VminOutNone)
                                       |-> $stable(outcome_q))
  `ABR_ASSERT(DoneAtEnd_A, done_o |-> $past(busy_o) || $past(start_i && mem_en_i == '0))
  `ABR_ASSERT(DonePulse_A, done_o && !(start_i && mem_en_i == '0) |=> !done_o)
  `ABR_ASSERT(DoneWhenIdle_A, done_o |-> !busy_o)

endmodule
