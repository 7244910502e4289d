// Unit testbench of the run-time repair sequencer against a cycle model of its timing.
`include "abr_verdict.svh"

module abr_eccseq_tb;
  timeunit 1ns; timeprecision 1ps;
  import abr_pkg::*;
  import abr_ecc_pkg::*;

  localparam int unsigned WaitCycles = 4096;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned WatchdogCycles = 200000;

  // CLOCK AND RESET
  // The reset falls after time zero so that it is seen as an edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic                             rep_req = 1'b0;
  logic          [      GroupW-1:0] rep_group = '0;
  logic                             rep_gnt;
  abr_ecc_step_e                    step;
  logic                             end_valid;
  logic                             end_abandon;
  logic          [MemsPerGroup-1:0] end_unrep;
  logic                             free = 1'b0;
  logic                             claim = 1'b0;
  logic                             stop = 1'b0;
  logic                             pend;
  logic                             qreq;
  logic                             qack = 1'b0;
  logic                             launch;
  logic          [      GroupW-1:0] group;
  logic                             lane_stop;
  abr_ecc_step_e                    lane_step = EccStepIdle;
  logic                             lane_finish = 1'b0;
  logic                             lane_abort = 1'b0;
  logic          [MemsPerGroup-1:0] lane_unrep = '0;

  abr_ecc_seq u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rep_req_i    (rep_req),
      .rep_group_i  (rep_group),
      .rep_gnt_o    (rep_gnt),
      .step_o       (step),
      .end_o        (end_valid),
      .end_abandon_o(end_abandon),
      .end_unrep_o  (end_unrep),
      .free_i       (free),
      .claim_i      (claim),
      .stop_i       (stop),
      .pend_o       (pend),
      .qreq_o       (qreq),
      .qack_i       (qack),
      .launch_o     (launch),
      .group_o      (group),
      .lane_stop_o  (lane_stop),
      .lane_step_i  (lane_step),
      .lane_finish_i(lane_finish),
      .lane_abort_i (lane_abort),
      .lane_unrep_i (lane_unrep)
  );

  // CHECKS
  string       test_name = "";
  string       first_error = "";
  int          errors = 0;
  int          checks = 0;
  int unsigned cycle = 0;

  `ABR_FAIL_AT_CYCLE
  `ABR_CHECK

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED %s: cycle watchdog expired", test_name);
      $fatal(1);
    end
  end

  // REFERENCE MODEL
  // The four flops, the wait timer and the group. The outputs of a cycle come
  // from the state and the inputs of that cycle, and the state moves at its
  // closing edge.
  bit                       m_pend;
  bit                       m_req;
  bit                       m_run;
  bit                       m_stop;
  int unsigned              m_timer;
  logic        [GroupW-1:0] m_group;

  typedef struct {
    bit                      pend;
    bit                      gnt;
    bit                      qreq;
    bit                      launch;
    bit                      lane_stop;
    bit                      end_valid;
    bit                      end_abandon;
    logic [MemsPerGroup-1:0] end_unrep;
    abr_ecc_step_e           step;
    logic [GroupW-1:0]       group;
  } seq_out_t;

  function automatic void model_reset();
    m_pend  = 1'b0;
    m_req   = 1'b0;
    m_run   = 1'b0;
    m_stop  = 1'b0;
    m_timer = 0;
    m_group = '0;
  endfunction

  function automatic seq_out_t model_out();
    seq_out_t o;
    bit       waiting = m_req && !m_run;
    bit       expired = m_timer == WaitCycles - 1;
    o.pend = m_pend;
    o.gnt = m_pend && rep_req && free;
    o.qreq = m_req;
    o.launch = waiting && qack && !stop;
    o.end_valid   = (waiting && (stop || (expired && !qack))) || (m_run && (lane_finish || lane_abort));
    o.end_abandon = waiting || lane_abort;
    o.end_unrep = lane_unrep;
    o.lane_stop = m_run && (m_stop || stop || !qack);
    if (waiting) o.step = EccStepQuiesce;
    else o.step = lane_step == EccStepIdle ? EccStepSpareTest : lane_step;
    o.group = m_group;
    return o;
  endfunction

  function automatic void model_edge(seq_out_t o);
    bit idle = !m_pend && !m_req;
    bit waiting = m_req && !m_run;
    m_stop  = m_run && o.lane_stop && !o.end_valid;
    m_run   = (m_run || o.launch) && !o.end_valid;
    m_timer = o.gnt ? 0 : waiting ? m_timer + 1 : m_timer;
    if (o.gnt) m_group = rep_group;
    m_req  = o.gnt || (m_req && !o.end_valid);
    m_pend = idle && rep_req && free && !claim;
  endfunction

  // Cases the model saw, so that a test can show it reached its case
  int seen_grants = 0;
  int seen_lost = 0;
  int seen_claim_blocks = 0;
  int seen_idle_stops = 0;
  int seen_timeouts = 0;
  int seen_last_acks = 0;
  int seen_wait_stops = 0;
  int seen_stop_acks = 0;
  int seen_launches = 0;
  int seen_finishes = 0;
  int seen_aborts = 0;
  int seen_lane_stops = 0;
  int seen_ack_drops = 0;
  int seen_resets = 0;

  function automatic void count_cases(seq_out_t o);
    bit waiting = m_req && !m_run;
    bit expired = m_timer == WaitCycles - 1;
    if (o.gnt) seen_grants++;
    if (m_pend && !o.gnt) seen_lost++;
    if (!m_pend && !m_req && rep_req && free && claim) seen_claim_blocks++;
    if (!m_pend && !m_req && stop) seen_idle_stops++;
    if (waiting && expired && !qack && !stop) seen_timeouts++;
    if (waiting && expired && o.launch) seen_last_acks++;
    if (waiting && stop) seen_wait_stops++;
    if (waiting && stop && qack) seen_stop_acks++;
    if (o.launch) seen_launches++;
    if (m_run && lane_finish) seen_finishes++;
    if (m_run && lane_abort) seen_aborts++;
    if (m_run && !m_stop && stop) seen_lane_stops++;
    if (m_run && !m_stop && !qack) seen_ack_drops++;
  endfunction

  // Every output of the cycle against the model. The end qualifiers count
  // only with the end, the step while the request is high and the group with
  // the launch.
  function automatic void compare(seq_out_t o);
    check(pend == o.pend, $sformatf("pend_o %b, expected %b", pend, o.pend));
    check(rep_gnt == o.gnt, $sformatf("rep_gnt_o %b, expected %b", rep_gnt, o.gnt));
    check(qreq == o.qreq, $sformatf("qreq_o %b, expected %b", qreq, o.qreq));
    check(launch == o.launch, $sformatf("launch_o %b, expected %b", launch, o.launch));
    check(lane_stop == o.lane_stop, $sformatf("lane_stop_o %b, expected %b", lane_stop, o.lane_stop
          ));
    check(end_valid == o.end_valid, $sformatf("end_o %b, expected %b", end_valid, o.end_valid));
    if (o.end_valid) begin
      check(end_abandon == o.end_abandon, $sformatf(
            "end_abandon_o %b, expected %b", end_abandon, o.end_abandon));
    end
    if (o.end_valid && !o.end_abandon) begin
      check(end_unrep == o.end_unrep, $sformatf(
            "end_unrep_o %b, expected %b", end_unrep, o.end_unrep));
    end
    if (o.qreq) begin
      check(step == o.step, $sformatf("step_o %0d, expected %0d", step, o.step));
    end
    if (o.launch) begin
      check(group == o.group, $sformatf("group_o %0d, expected %0d", group, o.group));
    end
  endfunction

  function automatic void check_quiet(string what);
    check(!qreq && !pend && !rep_gnt && !launch && !lane_stop && !end_valid, $sformatf(
          "%s: request %b pend %b grant %b launch %b lane stop %b end %b",
          what,
          qreq,
          pend,
          rep_gnt,
          launch,
          lane_stop,
          end_valid
          ));
  endfunction

  // Inputs change 1 ns after a rising edge, so the outputs have settled by
  // the falling edge.
  seq_out_t expected;

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      check_quiet("in reset");
    end else begin
      expected = model_out();
      compare(expected);
      count_cases(expected);
      model_edge(expected);
    end
  end

  always @(negedge rst_n) model_reset();

  // DRIVING
  task automatic tick(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Outputs of the current cycle once the inputs set in it have settled
  task automatic expect_cycle(string what, bit want_pend, bit want_gnt, bit want_qreq,
                              bit want_launch, bit want_end);
    #0.1;
    check(
        pend == want_pend && rep_gnt == want_gnt && qreq == want_qreq && launch == want_launch
          && end_valid == want_end,
        $sformatf(
        "%s: pend %b grant %b request %b launch %b end %b, expected %b %b %b %b %b",
        what,
        pend,
        rep_gnt,
        qreq,
        launch,
        end_valid,
        want_pend,
        want_gnt,
        want_qreq,
        want_launch,
        want_end
        ));
  endtask

  task automatic expect_step(string what, abr_ecc_step_e want);
    #0.1;
    check(step == want, $sformatf("%s: step_o %0d, expected %0d", what, step, want));
  endtask

  task automatic expect_lane_stop(string what, bit want);
    #0.1;
    check(lane_stop == want, $sformatf("%s: lane_stop_o %b, expected %b", what, lane_stop, want));
  endtask

  task automatic expect_end(string what, bit want_abandon, logic [MemsPerGroup-1:0] want_unrep);
    #0.1;
    check(end_valid && end_abandon == want_abandon, $sformatf(
          "%s: end %b abandoned %b, expected 1 %b", what, end_valid, end_abandon, want_abandon));
    if (!want_abandon) begin
      check(end_unrep == want_unrep, $sformatf(
            "%s: end_unrep_o %b, expected %b", what, end_unrep, want_unrep));
    end
  endtask

  task automatic idle_inputs();
    rep_req     = 1'b0;
    free        = 1'b1;
    claim       = 1'b0;
    stop        = 1'b0;
    qack        = 1'b0;
    lane_step   = EccStepIdle;
    lane_finish = 1'b0;
    lane_abort  = 1'b0;
    lane_unrep  = '0;
  endtask

  task automatic reset_dut(input int cycles = 2);
    rst_n = 1'b0;
    idle_inputs();
    #0.1;
    check_quiet("as the reset is asserted");
    tick(cycles);
    rst_n = 1'b1;
    seen_resets++;
  endtask

  // The log requests in the current cycle with nothing else owning the lanes.
  // The pending cycle follows, with the grant, and the repair waits from the
  // cycle after it. Returns in the first cycle of the wait with the grant
  // cycle.
  task automatic grant_repair(input int grp, output int unsigned granted);
    rep_req   = 1'b1;
    rep_group = GroupW'(grp);
    free      = 1'b1;
    claim     = 1'b0;
    expect_cycle("request", 0, 0, 0, 0, 0);
    tick();
    expect_cycle("pending cycle", 1, 1, 0, 0, 0);
    granted = cycle;
    tick();
    rep_req   = 1'b0;
    rep_group = GroupW'((grp + 1) % NumGroups);
    expect_cycle("first wait cycle", 0, 0, 1, 0, 0);
    expect_step("first wait cycle", EccStepQuiesce);
    check(cycle == granted + 1, "the wait did not start in the cycle after the grant");
  endtask

  // Waits in the quiesce step for delay cycles and then acknowledges. Returns
  // in the acknowledge cycle.
  task automatic acknowledge(input int delay);
    for (int k = 0; k < delay; k++) begin
      expect_cycle($sformatf("wait %0d", k), 0, 0, 1, 0, 0);
      expect_lane_stop("wait", 1'b0);
      tick();
    end
    qack = 1'b1;
    expect_cycle("acknowledge", 0, 0, 1, 1, 0);
    expect_step("acknowledge cycle", EccStepQuiesce);
    expect_lane_stop("acknowledge cycle", 1'b0);
  endtask

  // From the acknowledge cycle to the lane's first busy cycle: step 3 with the
  // lane still idle, then the lane's own step.
  task automatic lane_begins(input int grp);
    #0.1;
    check(group == GroupW'(grp), $sformatf("group_o %0d, expected %0d", group, grp));
    tick();
    lane_step = EccStepIdle;
    expect_cycle("cycle after the launch", 0, 0, 1, 0, 0);
    expect_step("cycle after the launch", EccStepSpareTest);
    tick();
    lane_step = EccStepSpareTest;
    expect_cycle("lane busy", 0, 0, 1, 0, 0);
    expect_step("lane busy", EccStepSpareTest);
  endtask

  // Lane 0 ends in the current cycle. The request falls at the edge of the
  // end and the sequencer is idle after it.
  task automatic lane_ends(string what, bit abort, logic [MemsPerGroup-1:0] unrep);
    lane_finish = !abort;
    lane_abort  = abort;
    lane_unrep  = unrep;
    expect_end(what, abort, unrep);
    check(qreq, $sformatf("%s: request low in the end cycle", what));
    tick();
    lane_finish = 1'b0;
    lane_abort  = 1'b0;
    lane_unrep  = '0;
    lane_step   = EccStepIdle;
    qack        = 1'b0;
    stop        = 1'b0;
    expect_cycle($sformatf("%s, cycle after the end", what), 0, 0, 0, 0, 0);
    expect_lane_stop($sformatf("%s, cycle after the end", what), 1'b0);
  endtask

  // A whole repair that completes, for tests about something else
  task automatic complete_repair(input int grp);
    int unsigned granted;
    grant_repair(grp, granted);
    acknowledge(3);
    lane_begins(grp);
    tick(5);
    lane_ends("repair", 1'b0, 4'b0010);
  endtask

  // TESTS
  // The two-cycle grant: a claim blocks the first cycle, the grant follows in
  // the pending cycle, and the group is the one requested in that cycle.
  task automatic test_grant();
    int unsigned granted;
    idle_inputs();
    tick(3);
    expect_cycle("idle", 0, 0, 0, 0, 0);

    // No pending cycle without free_i, or with a claim
    rep_req = 1'b1;
    free    = 1'b0;
    for (int i = 0; i < 4; i++) begin
      tick();
      expect_cycle("request while not free", 0, 0, 0, 0, 0);
    end
    free  = 1'b1;
    claim = 1'b1;
    for (int i = 0; i < 4; i++) begin
      tick();
      expect_cycle("request with a claim", 0, 0, 0, 0, 0);
    end

    // A stop while due is ignored
    claim = 1'b0;
    free  = 1'b0;
    stop  = 1'b1;
    tick();
    stop = 1'b0;
    expect_cycle("after an idle stop", 0, 0, 0, 0, 0);

    // The claim falls: pending in the next cycle, granted there
    free      = 1'b1;
    rep_group = 4'd5;
    tick();
    rep_group = 4'd9;
    expect_cycle("pending cycle", 1, 1, 0, 0, 0);
    granted = cycle;
    tick();
    rep_req = 1'b0;
    expect_cycle("first wait cycle", 0, 0, 1, 0, 0);
    expect_step("first wait cycle", EccStepQuiesce);
    check(cycle == granted + 1, "request not in the cycle after the grant");
    acknowledge(6);
    lane_begins(9);
    lane_ends("grant", 1'b0, '0);

    // Grants of every group, with free_i and the claim changing in the wait
    for (int g = 0; g < 12; g++) begin
      grant_repair(g, granted);
      free  = 1'b0;
      claim = 1'b1;
      acknowledge(g % 3);
      claim = 1'b0;
      lane_begins(g);
      lane_ends("grant", 1'b0, MemsPerGroup'(g));
    end
    check(seen_grants == 13 && seen_claim_blocks >= 4 && seen_idle_stops >= 1, $sformatf(
          "%0d grants, %0d blocked by a claim", seen_grants, seen_claim_blocks));
  endtask

  // A request or free_i falling in the pending cycle loses the grant, and a
  // later grant works
  task automatic test_grant_lost();
    idle_inputs();
    tick(2);
    for (int i = 0; i < 3; i++) begin
      rep_req = 1'b1;
      free    = 1'b1;
      tick();
      rep_req = i != 1;
      free    = i == 1;
      expect_cycle($sformatf("pending cycle %0d", i), 1, 0, 0, 0, 0);
      tick();
      expect_cycle($sformatf("after the lost grant %0d", i), 0, 0, 0, 0, 0);
      rep_req = 1'b0;
      free    = 1'b1;
      tick();
      expect_cycle($sformatf("idle after the lost grant %0d", i), 0, 0, 0, 0, 0);
    end

    // Both falling, then a request that stays while free_i returns
    rep_req = 1'b1;
    tick();
    rep_req = 1'b0;
    free    = 1'b0;
    expect_cycle("pending cycle, both fall", 1, 0, 0, 0, 0);
    tick();
    rep_req = 1'b1;
    expect_cycle("request without free", 0, 0, 0, 0, 0);
    tick();
    free = 1'b1;
    expect_cycle("free again", 0, 0, 0, 0, 0);
    tick();
    expect_cycle("pending cycle after the losses", 1, 1, 0, 0, 0);
    tick();
    rep_req = 1'b0;
    expect_cycle("wait after the losses", 0, 0, 1, 0, 0);
    acknowledge(2);
    lane_begins(0);
    lane_ends("after lost grants", 1'b0, 4'b1000);

    // A request that returns in the cycle after a lost grant
    rep_req = 1'b1;
    tick();
    rep_req = 1'b0;
    expect_cycle("pending cycle, request falls", 1, 0, 0, 0, 0);
    tick();
    rep_req = 1'b1;
    expect_cycle("request returns", 0, 0, 0, 0, 0);
    tick();
    expect_cycle("pending cycle of the return", 1, 1, 0, 0, 0);
    tick();
    rep_req = 1'b0;
    expect_cycle("wait of the return", 0, 0, 1, 0, 0);
    acknowledge(0);
    lane_begins(0);
    lane_ends("after the return", 1'b0, '0);
    check(seen_lost == 5 && seen_grants == 2, $sformatf(
          "%0d lost grants, %0d grants", seen_lost, seen_grants));
  endtask

  // Without an acknowledge the request falls exactly 4,096 cycles after it
  // rose. An acknowledge in the last cycle wins, one a cycle later is too late.
  task automatic test_timeout();
    int unsigned granted;
    int unsigned rose;
    idle_inputs();
    tick(2);

    // Time-out
    grant_repair(3, granted);
    rose = cycle;
    for (int k = 0; k < int'(WaitCycles) - 1; k++) begin
      expect_cycle($sformatf("wait %0d", k), 0, 0, 1, 0, 0);
      expect_step("wait", EccStepQuiesce);
      tick();
    end
    check(cycle == granted + WaitCycles, "last wait cycle misplaced");
    expect_end("time-out", 1'b1, '0);
    check(qreq && !launch, "time-out cycle: request low or a launch");
    tick();
    expect_cycle("after the time-out", 0, 0, 0, 0, 0);
    check(cycle - rose == WaitCycles, $sformatf("request held %0d cycles", cycle - rose));

    // The acknowledge in the last cycle
    grant_repair(4, granted);
    tick(WaitCycles - 1);
    qack = 1'b1;
    expect_cycle("acknowledge in the last cycle", 0, 0, 1, 1, 0);
    lane_begins(4);
    lane_ends("last-cycle acknowledge", 1'b0, 4'b0001);

    // The acknowledge one cycle before the last
    grant_repair(5, granted);
    tick(WaitCycles - 2);
    qack = 1'b1;
    expect_cycle("acknowledge one cycle before the last", 0, 0, 1, 1, 0);
    lane_begins(5);
    lane_ends("acknowledge before the last", 1'b0, 4'b0000);

    // One cycle after the last: already ended, and ignored while idle
    grant_repair(6, granted);
    tick(WaitCycles - 1);
    expect_end("time-out before a late acknowledge", 1'b1, '0);
    tick();
    qack = 1'b1;
    expect_cycle("late acknowledge", 0, 0, 0, 0, 0);
    tick(3);
    expect_cycle("after the late acknowledge", 0, 0, 0, 0, 0);
    qack = 1'b0;

    // A stop in the last cycle, alone and with the acknowledge
    for (int i = 0; i < 2; i++) begin
      grant_repair(7, granted);
      tick(WaitCycles - 1);
      stop = 1'b1;
      qack = i == 1;
      expect_cycle("stop in the last cycle", 0, 0, 1, 0, 1);
      expect_end("stop in the last cycle", 1'b1, '0);
      tick();
      stop = 1'b0;
      qack = 1'b0;
      expect_cycle("after the stop in the last cycle", 0, 0, 0, 0, 0);
    end

    // A full time-out again after a reset in the wait
    grant_repair(8, granted);
    tick(100);
    reset_dut();
    tick(2);
    grant_repair(8, granted);
    rose = cycle;
    tick(WaitCycles - 1);
    expect_end("time-out after a reset", 1'b1, '0);
    tick();
    expect_cycle("after the time-out after a reset", 0, 0, 0, 0, 0);
    check(cycle - rose == WaitCycles, $sformatf(
          "request held %0d cycles after a reset", cycle - rose));
    check(seen_timeouts == 3 && seen_last_acks == 1, $sformatf(
          "%0d time-outs, %0d acknowledges in the last cycle", seen_timeouts, seen_last_acks));
  endtask

  // A stop ends the wait abandoned and wins over the acknowledge
  task automatic test_stop_wait();
    int unsigned granted;
    int          points  [4] = '{0, 1, 37, 600};
    idle_inputs();
    tick(2);
    foreach (points[i]) begin
      grant_repair(i, granted);
      tick(points[i]);
      stop = 1'b1;
      expect_cycle($sformatf("stop at wait cycle %0d", points[i]), 0, 0, 1, 0, 1);
      expect_end("stop in the wait", 1'b1, '0);
      expect_lane_stop("stop in the wait", 1'b0);
      tick();
      stop = 1'b0;
      expect_cycle("after a stop in the wait", 0, 0, 0, 0, 0);
      // An idle stop right after the end changes nothing
      stop = 1'b1;
      tick();
      stop = 1'b0;
      expect_cycle("idle stop after the end", 0, 0, 0, 0, 0);
    end

    // The stop and the acknowledge in one cycle
    grant_repair(10, granted);
    tick(7);
    stop = 1'b1;
    qack = 1'b1;
    expect_cycle("stop with the acknowledge", 0, 0, 1, 0, 1);
    expect_end("stop with the acknowledge", 1'b1, '0);
    tick();
    stop = 1'b0;
    expect_cycle("acknowledge after the stop", 0, 0, 0, 0, 0);
    qack = 1'b0;
    tick();

    // The acknowledge in the first wait cycle with a stop
    grant_repair(11, granted);
    stop = 1'b1;
    qack = 1'b1;
    expect_cycle("stop with the acknowledge in the first wait cycle", 0, 0, 1, 0, 1);
    tick();
    stop = 1'b0;
    qack = 1'b0;
    expect_cycle("after it", 0, 0, 0, 0, 0);
    complete_repair(12);
    check(seen_wait_stops == 6 && seen_stop_acks == 2 && seen_launches == 1, $sformatf(
          "%0d stops in the wait, %0d with the acknowledge, %0d launches",
          seen_wait_stops,
          seen_stop_acks,
          seen_launches
          ));
  endtask

  // step_o by step, launch_o and group_o, and the end with the lane's
  // unrepairable memories
  task automatic test_steps();
    int unsigned   granted;
    int unsigned   launched;
    abr_ecc_step_e lane_steps[3] = '{EccStepSpareTest, EccStepAnalysis, EccStepMigrate};
    idle_inputs();
    tick(2);
    for (int i = 0; i < 6; i++) begin
      grant_repair(11 - i, granted);
      acknowledge(i * 5);
      launched = cycle;
      check(launched == granted + 1 + i * 5, "launch misplaced");
      lane_begins(11 - i);
      foreach (lane_steps[s]) begin
        lane_step = lane_steps[s];
        for (int k = 0; k < 3 + i; k++) begin
          expect_cycle("lane step", 0, 0, 1, 0, 0);
          expect_step("lane step", lane_steps[s]);
          tick();
        end
        // The lane may end in any of its steps
        if (s == i % 3) break;
      end
      lane_step = lane_steps[i%3];
      expect_step("end cycle", lane_steps[i%3]);
      lane_ends("steps", 1'b0,
                MemsPerGroup'(4'b1010 >> (i % 4)) | MemsPerGroup'(i == 5 ? 4'hf : 0));
    end
    check(seen_finishes == 6 && seen_launches == 6, $sformatf(
          "%0d finishes, %0d launches", seen_finishes, seen_launches));
  endtask

  // A stop or a low acknowledge once running raises lane_stop_o in the same
  // cycle and holds it to the end, whatever the lane does
  task automatic test_lane_stop();
    int unsigned granted;
    idle_inputs();
    tick(2);

    // A stop pulse in step 3, the lane finishing later
    grant_repair(2, granted);
    acknowledge(4);
    lane_begins(2);
    tick(3);
    expect_lane_stop("before the stop", 1'b0);
    stop = 1'b1;
    expect_lane_stop("stop", 1'b1);
    tick();
    stop = 1'b0;
    for (int k = 0; k < 5; k++) begin
      expect_lane_stop("held after the stop", 1'b1);
      expect_cycle("held after the stop", 0, 0, 1, 0, 0);
      tick();
    end
    lane_step = EccStepMigrate;
    expect_lane_stop("end cycle after a stop", 1'b1);
    lane_ends("finish after a stop", 1'b0, 4'b0100);

    // A stop in the first cycle after the launch, the lane aborting
    grant_repair(3, granted);
    acknowledge(1);
    tick();
    stop = 1'b1;
    expect_lane_stop("stop in the cycle after the launch", 1'b1);
    tick();
    stop      = 1'b0;
    lane_step = EccStepSpareTest;
    expect_lane_stop("held", 1'b1);
    tick(2);
    lane_ends("abort after a stop", 1'b1, '0);

    // The acknowledge falling in step 4 and returning
    grant_repair(4, granted);
    acknowledge(2);
    lane_begins(4);
    lane_step = EccStepAnalysis;
    tick(4);
    qack = 1'b0;
    expect_lane_stop("acknowledge falls", 1'b1);
    expect_cycle("acknowledge falls", 0, 0, 1, 0, 0);
    tick();
    qack = 1'b1;
    expect_lane_stop("acknowledge returns", 1'b1);
    tick(3);
    expect_lane_stop("held after the acknowledge returned", 1'b1);
    lane_ends("abort after the acknowledge fell", 1'b1, '0);

    // The acknowledge falling in the first cycle after the launch
    grant_repair(5, granted);
    acknowledge(0);
    tick();
    qack = 1'b0;
    expect_lane_stop("acknowledge falls after the launch", 1'b1);
    tick();
    lane_step = EccStepSpareTest;
    tick(2);
    lane_step = EccStepMigrate;
    expect_lane_stop("held in step 5", 1'b1);
    lane_ends("finish after the acknowledge fell", 1'b0, 4'b1111);

    // A stop and a falling acknowledge in the end cycle only
    grant_repair(6, granted);
    acknowledge(0);
    lane_begins(6);
    tick(2);
    stop = 1'b1;
    qack = 1'b0;
    expect_lane_stop("stop in the end cycle", 1'b1);
    lane_ends("stop in the end cycle", 1'b0, 4'b0011);

    // The next repair starts without a stop
    grant_repair(7, granted);
    acknowledge(0);
    lane_begins(7);
    for (int k = 0; k < 10; k++) begin
      expect_lane_stop("next repair", 1'b0);
      tick();
    end
    lane_ends("next repair", 1'b0, '0);
    check(seen_lane_stops == 3 && seen_ack_drops == 3 && seen_aborts == 2, $sformatf(
          "%0d lane stops, %0d acknowledge drops, %0d aborts",
          seen_lane_stops,
          seen_ack_drops,
          seen_aborts
          ));
  endtask

  // Each way to end, with the earliest next grant after it: the request
  // returns in the cycle after the end, pending one cycle later
  task automatic test_back_to_back();
    int unsigned granted;
    int unsigned ended;
    idle_inputs();
    tick(2);
    for (int way = 0; way < 5; way++) begin
      grant_repair(way, granted);
      case (way)
        0: begin
          tick(WaitCycles - 1);
          expect_end("time-out", 1'b1, '0);
        end
        1: begin
          tick(20);
          stop = 1'b1;
          expect_end("stop", 1'b1, '0);
        end
        2: begin
          acknowledge(2);
          lane_begins(way);
          lane_finish = 1'b1;
          lane_unrep  = 4'b0110;
          expect_end("finish", 1'b0, 4'b0110);
        end
        3: begin
          acknowledge(2);
          lane_begins(way);
          lane_abort = 1'b1;
          lane_unrep = 4'b1111;
          expect_end("abort", 1'b1, '0);
        end
        default: begin
          acknowledge(1);
          lane_begins(way);
          qack        = 1'b0;
          lane_finish = 1'b1;
          expect_end("finish with the acknowledge low", 1'b0, '0);
        end
      endcase
      ended = cycle;
      tick();
      idle_inputs();
      rep_req = 1'b1;
      expect_cycle("request after the end", 0, 0, 0, 0, 0);
      tick();
      expect_cycle("pending after the end", 1, 1, 0, 0, 0);
      check(cycle == ended + 2, "pending cycle not two cycles after the end");
      tick();
      rep_req = 1'b0;
      expect_cycle("wait after the end", 0, 0, 1, 0, 0);
      stop = 1'b1;
      expect_end("stop after a quick grant", 1'b1, '0);
      tick();
      stop = 1'b0;
      tick();
    end
  endtask

  // A core reset in each step. In reset every output that starts something
  // is low, and a request in the first cycle after the release is granted.
  task automatic test_reset();
    int unsigned granted;
    for (int where = 0; where < 9; where++) begin
      idle_inputs();
      rep_req = 1'b1;
      tick();
      if (where > 0) begin
        tick();
        rep_req = 1'b0;
      end
      case (where)
        0: ;  // pending cycle
        1: tick(30);  // wait
        2: qack = 1'b1;  // acknowledge cycle
        3: begin
          qack = 1'b1;
          tick();  // cycle after the launch
        end
        4, 5, 6: begin
          qack = 1'b1;
          tick(2);
          lane_step = EccStepSpareTest;
          tick(2);
          lane_step = abr_ecc_step_e'(where - 1);
          tick(3);
        end
        7: begin
          qack = 1'b1;
          tick(2);
          lane_step = EccStepAnalysis;
          stop      = 1'b1;
          tick();
          stop = 1'b0;
          tick(3);  // stop held
        end
        default: begin
          qack = 1'b1;
          tick(2);
          lane_step   = EccStepMigrate;
          lane_finish = 1'b1;  // end cycle
        end
      endcase
      #0.1;
      check(where == 0 ? pend : qreq, $sformatf("reset case %0d not reached", where));
      reset_dut(where % 3 + 1);
      expect_cycle($sformatf("first cycle after reset %0d", where), 0, 0, 0, 0, 0);
      expect_lane_stop("first cycle after reset", 1'b0);
      rep_req   = 1'b1;
      rep_group = GroupW'(where);
      tick();
      expect_cycle("pending cycle after reset", 1, 1, 0, 0, 0);
      tick();
      rep_req = 1'b0;
      expect_cycle("wait after reset", 0, 0, 1, 0, 0);
      acknowledge(1);
      lane_begins(where);
      tick(2);
      expect_lane_stop("repair after reset", 1'b0);
      lane_ends("repair after reset", 1'b0, MemsPerGroup'(where));
    end
    check(seen_resets == 9, "resets missing");
  endtask

  // RANDOM TEST
  // The log, the owners, the home node and lane 0 act at random within the
  // contract, and the model checks every cycle.
  function automatic bit chance(int one_in);
    return $urandom_range(0, one_in - 1) == 0;
  endfunction

  typedef enum int {
    PlanAck,
    PlanNoAck,
    PlanLateAck,
    PlanStop
  } plan_e;

  task automatic test_random();
    plan_e plan = PlanAck;
    int    wait_age = 0;
    int    ack_age = 0;
    int    stop_age = 0;
    bit    stop_ack = 1'b0;
    int    run_age = 0;
    int    lane_level = 3;
    bit    was_req = 1'b0;
    int    last_reset = 0;
    idle_inputs();
    tick(2);
    for (int i = 0; i < int'(RandomCycles); i++) begin
      // A core reset now and then, in any step
      if (i - last_reset > 6000 && chance(300)) begin
        last_reset = i;
        reset_dut($urandom_range(1, 4));
        was_req = 1'b0;
        run_age = 0;
        if (chance(2)) begin
          rep_req = 1'b1;
          free    = 1'b1;
        end
        tick();
        continue;
      end

      // Log: a level that may fall before the grant, low while busy
      if (m_req) rep_req = 1'b0;
      else if (rep_req ? chance(25) : chance(12)) rep_req = !rep_req;
      if (chance(8)) rep_group = GroupW'($urandom_range(0, NumGroups - 1));

      // Owners: the claim stays low in the pending cycle
      if (free ? chance(20) : chance(4)) free = !free;
      claim = !m_pend && chance(6);

      // Plan of each repair, drawn in its first wait cycle
      if (m_req && !was_req) begin
        int pick = $urandom_range(0, 99);
        wait_age = 0;
        stop_ack = chance(2);
        if (pick < 4) begin
          plan = PlanNoAck;
        end else if (pick < 7) begin
          plan    = PlanLateAck;
          ack_age = int'(WaitCycles) - 2 + $urandom_range(0, 2);
        end else if (pick < 17) begin
          plan     = PlanStop;
          stop_age = $urandom_range(0, 30);
          ack_age  = stop_ack ? stop_age : stop_age + 1 + $urandom_range(0, 5);
        end else begin
          plan    = PlanAck;
          ack_age = $urandom_range(0, 40);
        end
      end else if (m_req) begin
        wait_age++;
      end
      was_req = m_req;

      // Home node and stop
      stop    = 1'b0;
      if (m_req && !m_run) begin
        qack = plan != PlanNoAck && wait_age >= ack_age;
        stop = plan == PlanStop && wait_age == stop_age;
      end else if (m_run) begin
        if (qack ? chance(300) : chance(15)) qack = !qack;
        stop = chance(150);
      end else begin
        if (qack ? chance(3) : chance(200)) qack = !qack;
        stop = !m_pend && chance(40);
      end

      // Lane 0: idle in the cycle after the launch, then busy in steps 3 to 5
      run_age     = m_run ? run_age + 1 : 0;
      lane_finish = 1'b0;
      lane_abort  = 1'b0;
      lane_unrep  = MemsPerGroup'($urandom);
      if (run_age <= 1) begin
        lane_step  = EccStepIdle;
        lane_level = 3;
      end else begin
        if (lane_level < 5 && chance(30)) lane_level++;
        lane_step = abr_ecc_step_e'(lane_level);
        if (chance(50)) begin
          if (chance(4)) lane_abort = 1'b1;
          else lane_finish = 1'b1;
        end
      end
      tick();
    end
    idle_inputs();
    tick(2);
    $display("random: %0d grants, %0d lost, %0d claim blocks, %0d idle stops", seen_grants,
             seen_lost, seen_claim_blocks, seen_idle_stops);
    $display("random: %0d time-outs, %0d last-cycle acknowledges, %0d wait stops (%0d with ack)",
             seen_timeouts, seen_last_acks, seen_wait_stops, seen_stop_acks);
    $display("random: %0d launches, %0d finishes, %0d aborts, %0d lane stops, %0d ack drops",
             seen_launches, seen_finishes, seen_aborts, seen_lane_stops, seen_ack_drops);
    $display("random: %0d resets", seen_resets);
    check(seen_grants >= 40 && seen_lost >= 5 && seen_claim_blocks >= 20 && seen_idle_stops >= 20,
          "the random test saw too few grants, lost grants, claim blocks or idle stops");
    check(seen_timeouts >= 1 && seen_wait_stops >= 3 && seen_stop_acks >= 1,
          "the random test saw no time-out, too few stops in the wait, or none with the ack");
    check(seen_finishes >= 10 && seen_aborts >= 3 && seen_lane_stops >= 3 && seen_ack_drops >= 3,
          "the random test saw too few finishes, aborts, lane stops or acknowledge drops");
    check(seen_resets >= 3, "the random test had fewer than three resets");
  endtask

  // HARNESS
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    model_reset();
    idle_inputs();
    #1;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick();
    seen_resets = 0;
    case (test_name)
      "eccseq_grant": test_grant();
      "eccseq_grant_lost": test_grant_lost();
      "eccseq_timeout": test_timeout();
      "eccseq_stop_wait": test_stop_wait();
      "eccseq_steps": test_steps();
      "eccseq_lane_stop": test_lane_stop();
      "eccseq_back_to_back": test_back_to_back();
      "eccseq_reset": test_reset();
      "eccseq_random": test_random();
      default: fail("unknown test");
    endcase
    tick(2);
    `ABR_VERDICT
  end

endmodule
