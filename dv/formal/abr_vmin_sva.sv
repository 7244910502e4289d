// Vmin sweep handshake properties of the proof and their invariants, bound into every simulation.
`include "abr_assert.svh"

module abr_vmin_sva
  import abr_pkg::*;
  import abr_vmin_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 stop_i,
    input logic                                 ack_i,
    input logic                                 req_o,
    input logic              [  VminLevelW-1:0] level_o,
    input logic                                 nominal_o,
    input logic                                 run_start_o,
    input logic                                 run_done_i,
    input logic                                 run_stopped_i,
    input abr_vmin_status_t                     status_o,
    input abr_vmin_step_e                       step_q,
    input abr_vmin_outcome_e                    outcome_q,
    input logic                                 run_q,
    input logic              [  VminTimerW-1:0] timer_q,
    input logic              [VminNominalW-1:0] wait_q,
    input logic                                 commit
);

  localparam int unsigned EndW = $clog2(VminCommitWait + 1);
  localparam logic [VminNominalW-1:0] SinceMax = '1;

  // SUPPLY REFERENCE
  // Cycles since the request fell or the reset was released, saturating
  logic [VminNominalW-1:0] since_q;
  logic                    supply_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_q <= '0;
    else if (req_o) since_q <= '0;
    else if (since_q != SinceMax) since_q <= since_q + 1'b1;
  end

  assign supply_ok = !req_o && !ack_i && since_q >= VminNominalW'(VminNominalWait);

  // LEVEL RUN TRACKER
  // A run that this unit started, whether the acknowledge has been high with
  // no stop in every cycle since its start, and the cycles since it ended
  // normally.
  logic            running_q;
  logic            held_q;
  logic [EndW-1:0] ended_q;
  logic            held_now;

  assign held_now = held_q && ack_i && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      held_q    <= 1'b0;
      ended_q   <= '0;
    end else begin
      if (run_start_o) begin
        running_q <= 1'b1;
        held_q    <= ack_i && !stop_i;
        ended_q   <= '0;
      end else begin
        held_q <= held_now;
        if (running_q && run_done_i) begin
          running_q <= 1'b0;
          ended_q   <= EndW'(held_now && !run_stopped_i);
        end else if (ended_q != '0 && ended_q != '1) begin
          ended_q <= ended_q + 1'b1;
        end
      end
    end
  end

  // PROOF TERMS
  // Registered copies for the one-expression form of the proof
  logic                  req_prev_q;
  logic [VminLevelW-1:0] level_prev_q;
  logic                  supply_ok_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_prev_q       <= 1'b0;
      level_prev_q     <= '0;
      supply_ok_prev_q <= 1'b0;
    end else begin
      req_prev_q       <= req_o;
      level_prev_q     <= level_o;
      supply_ok_prev_q <= supply_ok;
    end
  end

  logic rise_ok;
  logic level_ok;
  logic commit_ok;
  logic nominal_ok;

  assign rise_ok    = !(req_o && !req_prev_q) || supply_ok_prev_q;
  assign level_ok   = !(req_o && req_prev_q) || level_o == level_prev_q;
  assign commit_ok  = !commit || (held_now && ended_q == EndW'(VminCommitWait));
  assign nominal_ok = nominal_o == supply_ok && status_o.nominal == supply_ok;

  // INVARIANTS
  // They hold in every reachable state and make the properties inductive.
  logic wait_ok;
  logic step_ok;
  logic run_ok;

  assign wait_ok = req_o || (since_q >= VminNominalW'(VminNominalWait) ? wait_q == '0 :
      {1'b0, wait_q} == (VminNominalW + 1)'(VminNominalWait) - {1'b0, since_q});
  assign step_ok = (step_q inside {VminStepIdle, VminStepFall} && !req_o) ||
      (step_q inside {VminStepRun, VminStepCommit} && req_o) || step_q == VminStepRise;
  assign run_ok = run_q == running_q && (!run_q || step_q == VminStepRun) &&
      (!(run_q && outcome_q == VminOutNone) || held_q) &&
      (step_q != VminStepCommit || (held_q && outcome_q == VminOutNone &&
       timer_q == VminTimerW'(ended_q) && ended_q != '0 && ended_q <= EndW'(VminCommitWait)));

`ifdef ABR_SYNTH
  // Proof form, one clocked expression each
  RiseOnlyNominal :
  assert property (@(posedge clk_i) !rst_ni || rise_ok);
  LevelHeldWithRequest :
  assert property (@(posedge clk_i) !rst_ni || level_ok);
  CommitAfterHeldAck :
  assert property (@(posedge clk_i) !rst_ni || commit_ok);
  NominalStatus :
  assert property (@(posedge clk_i) !rst_ni || nominal_ok);
  WaitFromFall :
  assert property (@(posedge clk_i) !rst_ni || wait_ok);
  StepRequest :
  assert property (@(posedge clk_i) !rst_ni || step_ok);
  RunTracked :
  assert property (@(posedge clk_i) !rst_ni || run_ok);

  LevelCommitted :
  cover property (@(posedge clk_i) rst_ni && commit);
  LevelLost :
  cover property (@(posedge clk_i) rst_ni && running_q && run_done_i && !held_now);
`else
  `ABR_ASSERT(RiseOnlyNominal_A, $rose(req_o) |-> $past
                                 (!req_o && !ack_i && since_q >= VminNominalW'(VminNominalWait)))
  `ABR_ASSERT(LevelHeldWithRequest_A, req_o && $past(req_o) |-> $stable(level_o))
  `ABR_ASSERT(CommitAfterHeldAck_A,
              commit |-> ack_i && !stop_i && $past(ack_i && !stop_i, 1) && $past
              (ack_i && !stop_i && running_q && run_done_i && !run_stopped_i, 2) && held_q)
  `ABR_ASSERT(NominalStatus_A, nominal_o == supply_ok && status_o.nominal == supply_ok)
  `ABR_ASSERT(WaitFromFall_A, wait_ok)
  `ABR_ASSERT(StepRequest_A, step_ok)
  `ABR_ASSERT(RunTracked_A, run_ok)
`endif

endmodule

bind abr_vmin abr_vmin_sva u_vmin_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_i       (stop_i),
    .ack_i        (ack_i),
    .req_o        (req_o),
    .level_o      (level_o),
    .nominal_o    (nominal_o),
    .run_start_o  (run_start_o),
    .run_done_i   (run_done_i),
    .run_stopped_i(run_stopped_i),
    .status_o     (status_o),
    .step_q       (step_q),
    .outcome_q    (outcome_q),
    .run_q        (run_q),
    .timer_q      (timer_q),
    .wait_q       (wait_q),
    .commit       (commit)
);
