// Unit testbench of the Vmin sweep against a cycle model of its specification.
`include "abr_verdict.svh"

module abr_vmin_tb;
  timeunit 1ns; timeprecision 1ps;
  import abr_pkg::*;
  import abr_vmin_pkg::*;

  localparam int unsigned NumLevels = 2 ** VminLevelW;
  localparam int unsigned RandomCycles = 1500000;
  // Only the long time-out test needs more than a few million cycles, so a
  // fault that hangs any other test ends at the short bound.
  localparam int unsigned WatchdogCycles = 8000000;
  localparam int unsigned LongWatchdogCycles = 80000000;
  localparam int unsigned BoundAnswer = VminResponseBound - 1;  // latest withdrawn answer

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT
  abr_vmin_ctrl_t                    ctrl = '{first: 6'd40, last: 6'd20, step: 6'd4, timeout: 5'd8};
  logic                              start = 1'b0;
  logic                              stop = 1'b0;
  logic             [   NumMems-1:0] mem_en = '0;
  logic             [      MemW-1:0] mem_sel = '0;
  abr_vmin_entry_t                   entry;
  abr_vmin_status_t                  status;
  logic                              done;
  logic                              busy;
  logic                              nominal;
  logic                              run_start;
  logic                              run_stop;
  logic             [   NumMems-1:0] run_mem_en;
  logic                              run_done = 1'b0;
  logic                              run_stopped = 1'b0;
  logic             [   NumMems-1:0] mem_done = '0;
  logic             [   NumMems-1:0] mem_fail = '0;
  logic                              req;
  logic             [VminLevelW-1:0] level;
  logic                              ack_raw = 1'b0;
  logic                              ack;

  // The acknowledge passes the same synchronizer as in the top level
  abr_sync2 #(
      .ResetValue(1'b1)
  ) u_ack_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (ack_raw),
      .q_o   (ack)
  );

  abr_vmin u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ctrl_i       (ctrl),
      .start_i      (start),
      .stop_i       (stop),
      .mem_en_i     (mem_en),
      .mem_sel_i    (mem_sel),
      .entry_o      (entry),
      .status_o     (status),
      .done_o       (done),
      .busy_o       (busy),
      .nominal_o    (nominal),
      .run_start_o  (run_start),
      .run_stop_o   (run_stop),
      .run_mem_en_o (run_mem_en),
      .run_done_i   (run_done),
      .run_stopped_i(run_stopped),
      .mem_done_i   (mem_done),
      .mem_fail_i   (mem_fail),
      .req_o        (req),
      .level_o      (level),
      .ack_i        (ack)
  );

  // CHECKS
  string       test_name = "";
  string       first_error = "";
  int          errors = 0;
  int          checks = 0;
  int          monitor_checks = 0;
  int unsigned cycle = 0;

  `ABR_FAIL_AT_CYCLE
  `ABR_CHECK
  `ABR_MONITOR_CHECK

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > (test_name == "vmin_timeout_long" ? LongWatchdogCycles : WatchdogCycles)) begin
      $display("TEST FAILED %s: cycle watchdog expired", test_name);
      $fatal(1);
    end
  end

  function automatic bit chance(int one_in);
    return $urandom_range(0, one_in - 1) == 0;
  endfunction

  // REFERENCE MODEL
  // The sweep as the specification words it: ages count the cycles of a step
  // from zero, and the supply is nominal once 19 cycles have passed since the
  // request fell or the reset was released. The outputs of a cycle come from
  // the state and the inputs of that cycle, and the state moves at its
  // closing edge.
  int                m_step;
  bit                m_req;
  int                m_level;
  int                m_count;
  abr_vmin_outcome_e m_outcome;  // of the last sweep
  abr_vmin_outcome_e m_cause;  // early end of the sweep in progress
  int                m_age;
  bit                m_run;
  int                m_since;
  bit                m_done;
  abr_vmin_state_e   m_state                                        [NumMems];
  int                m_lvl                                          [NumMems];

  typedef struct {
    bit                 req;
    int                 level;
    bit                 busy;
    bit                 nominal;
    int                 step;
    abr_vmin_outcome_e  outcome;
    int                 count;
    bit                 done;
    bit                 run_start;
    bit                 run_stop;
    logic [NumMems-1:0] run_en;
    abr_vmin_entry_t    entry;
  } vmin_out_t;

  function automatic void model_reset();
    m_step    = 0;
    m_req     = 1'b0;
    m_level   = 0;
    m_count   = 0;
    m_outcome = VminOutNone;
    m_cause   = VminOutNone;
    m_age     = 0;
    m_run     = 1'b0;
    m_since   = 0;
    m_done    = 1'b0;
    foreach (m_state[m]) begin
      m_state[m] = VminNotRun;
      m_lvl[m]   = 0;
    end
  endfunction

  function automatic bit model_failed(int m);
    return m_state[m] inside {VminFailed, VminFailFirst};
  endfunction

  function automatic logic [NumMems-1:0] model_in_sweep();
    logic [NumMems-1:0] in_sweep;
    for (int m = 0; m < NumMems; m++) in_sweep[m] = mem_en[m] && !model_failed(m);
    return in_sweep;
  endfunction

  function automatic bit model_nominal();
    return !m_req && !ack && m_since >= VminNominalWait;
  endfunction

  function automatic abr_vmin_entry_t model_entry(int m);
    abr_vmin_entry_t e = '0;
    if (m < NumMems && m_state[m] != VminNotRun) begin
      e.state = m_state[m];
      e.level = VminLevelW'(m_lvl[m]);
    end
    return e;
  endfunction

  function automatic vmin_out_t model_out();
    vmin_out_t o;
    o.req       = m_req;
    o.level     = m_level;
    o.busy      = m_step != 0;
    o.nominal   = model_nominal();
    o.step      = m_step;
    o.outcome   = m_step != 0 || start ? VminOutNone : m_outcome;
    o.count     = start ? 0 : m_count;
    o.done      = m_done;
    o.run_start = m_step == 2 && !m_run && !stop && ack;
    o.run_stop  = m_run && (m_cause != VminOutNone || stop || !ack);
    o.run_en    = o.run_start ? model_in_sweep() : '0;
    o.entry     = start ? '{state: VminNotRun, level: '0} : model_entry(int'(mem_sel));
    return o;
  endfunction

  // The level after this one, if the sweep goes on to it
  function automatic bit model_more(output int next);
    next = m_level - int'(ctrl.step);
    return next >= 0 && next >= int'(ctrl.last) && model_in_sweep() != '0;
  endfunction

  function automatic void model_commit();
    logic [NumMems-1:0] in_sweep = model_in_sweep();
    for (int m = 0; m < NumMems; m++) begin
      if (in_sweep[m] && mem_done[m] && !mem_fail[m]) begin
        m_state[m] = VminPassed;
        m_lvl[m]   = m_level;
      end else if (in_sweep[m] && mem_fail[m]) begin
        if (m_state[m] == VminNotRun) begin
          m_state[m] = VminFailFirst;
          m_lvl[m]   = m_level;
        end else begin
          m_state[m] = VminFailed;
        end
      end
    end
    m_count++;
  endfunction

  function automatic void model_fall(abr_vmin_outcome_e cause);
    if (m_cause == VminOutNone) m_cause = cause;
    m_step = 4;
    m_req  = 1'b0;
    m_age  = 0;
  endfunction

  function automatic void model_finish(abr_vmin_outcome_e outcome);
    m_outcome = m_cause != VminOutNone ? m_cause : outcome;
    m_step    = 0;
    m_done    = 1'b1;
  endfunction

  function automatic void model_edge(vmin_out_t o);
    bit expired = m_age == 2 ** int'(ctrl.timeout) - 1;
    int next;
    int since = m_req ? 0 : (m_since < 1000 ? m_since + 1 : m_since);
    m_done = 1'b0;
    unique case (m_step)
      0: begin
        if (start) begin
          foreach (m_state[m]) m_state[m] = VminNotRun;
          m_count = 0;
          m_cause = VminOutNone;
          if (mem_en == '0) begin
            model_finish(VminOutDone);
          end else begin
            m_step  = 1;
            m_level = int'(ctrl.first);
            m_req   = o.nominal;
            m_age   = 0;
          end
        end
      end
      1: begin
        if (stop) model_fall(VminOutStopped);
        else if (m_req && ack) m_step = 2;
        else if (expired) model_fall(VminOutTimeout);
        else begin
          // the time-out counts from the rise of the request
          if (!m_req && o.nominal) begin
            m_req = 1'b1;
            m_age = 0;
          end else m_age++;
        end
      end
      2: begin
        if (!m_run) begin
          if (stop) model_fall(VminOutStopped);
          else if (!ack) model_fall(VminOutLost);
          else m_run = 1'b1;
        end else begin
          if (m_cause == VminOutNone) begin
            if (stop) m_cause = VminOutStopped;
            else if (!ack) m_cause = VminOutLost;
          end
          if (run_done) begin
            m_run = 1'b0;
            if (run_stopped) model_fall(VminOutStopped);
            else if (m_cause != VminOutNone) model_fall(m_cause);
            else begin
              m_step = 3;
              m_age  = 0;
            end
          end
        end
      end
      3: begin
        if (stop) model_fall(VminOutStopped);
        else if (!ack) model_fall(VminOutLost);
        else if (m_age == VminCommitWait - 1) begin
          model_commit();
          model_fall(VminOutNone);
        end else m_age++;
      end
      default: begin
        if (stop && m_cause == VminOutNone) m_cause = VminOutStopped;
        if (o.nominal) begin
          if (m_cause == VminOutNone && model_more(next)) begin
            m_step  = 1;
            m_level = next;
            m_req   = 1'b1;
            m_age   = 0;
          end else begin
            model_finish(VminOutDone);
          end
        end else if (expired) begin
          model_finish(VminOutTimeout);
        end else begin
          m_age++;
        end
      end
    endcase
    m_since = since;
  endfunction

  // Every output of the cycle against the model. run_mem_en_o counts only
  // with the run start. The message is built only for a mismatch, because
  // this runs in every cycle.
  function automatic void compare(vmin_out_t o);
    bit ok = req == o.req && int'(level) == o.level && busy == o.busy && nominal == o.nominal &&
        done == o.done && run_start == o.run_start && run_stop == o.run_stop &&
        (!o.run_start || run_mem_en == o.run_en) && status.busy == o.busy &&
        status.nominal == o.nominal && int'(status.step) == o.step &&
        status.outcome == o.outcome && int'(status.level) == o.level &&
        int'(status.count) == o.count && entry == o.entry;
    monitor_checks++;
    if (!ok) begin
      fail($sformatf(
           {
             "outputs req %b level %0d busy %b nominal %b done %b run start %b stop %b en %h, ",
             "status step %0d outcome %0d level %0d count %0d, entry %0d of memory %0d; ",
             "expected req %b level %0d busy %b nominal %b done %b run start %b stop %b en %h, ",
             "status step %0d outcome %0d count %0d, entry %0d"
           },
           req,
           level,
           busy,
           nominal,
           done,
           run_start,
           run_stop,
           run_mem_en,
           status.step,
           status.outcome,
           status.level,
           status.count,
           entry,
           mem_sel,
           o.req,
           o.level,
           o.busy,
           o.nominal,
           o.done,
           o.run_start,
           o.run_stop,
           o.run_en,
           o.step,
           o.outcome,
           o.count,
           o.entry
           ));
    end
  endfunction

  // CASES SEEN
  int seen_starts = 0;
  int seen_empty_starts = 0;
  int seen_waiting_starts = 0;
  int seen_commits = 0;
  int seen_runs = 0;
  int seen_outcomes[5] = '{default: 0};
  int seen_early_ends = 0;
  int seen_stops[5] = '{default: 0};  // stops by step
  int seen_losses[4] = '{default: 0};  // losses by step
  int seen_rise_timeouts = 0;
  int seen_fall_timeouts = 0;
  int seen_last_acks = 0;
  int seen_withdrawn = 0;
  int seen_resets[5] = '{default: 0};  // resets by step
  int seen_levels[$];  // levels sampled by the regulator since the last clear
  logic [NumMems-1:0] seen_run_en[$];

  function automatic void count_cases(vmin_out_t o);
    bit expired = m_age == 2 ** int'(ctrl.timeout) - 1;
    int next;
    if (m_step == 0 && start) begin
      seen_starts++;
      if (mem_en == '0) seen_empty_starts++;
      else if (!o.nominal) seen_waiting_starts++;
    end
    if (m_step != 0 && stop) seen_stops[m_step]++;
    if (m_step inside {2, 3} && !stop && !ack && m_cause == VminOutNone) seen_losses[m_step]++;
    if (m_step == 1 && expired && !stop) begin
      if (m_req && ack) seen_last_acks++;
      else seen_rise_timeouts++;
    end
    if (m_step == 4 && expired && !o.nominal) seen_fall_timeouts++;
    if (m_step == 3 && !stop && ack && m_age == VminCommitWait - 1) seen_commits++;
    if (m_step == 4 && o.nominal && m_cause == VminOutNone && !stop && !model_more(
            next
        ) && next >= 0 && next >= int'(ctrl.last)) begin
      seen_early_ends++;
    end
    if (o.run_start) seen_runs++;
  endfunction

  // REGULATOR MODEL
  // The port side of the supply, not reset by the core reset. Knobs set the
  // behaviour of each request; in random mode they are drawn at every rise.
  typedef enum int {
    RegNominal,
    RegSettling,
    RegSettled,
    RegWithdrawn,
    RegReturning
  } reg_phase_e;

  reg_phase_e r_phase = RegNominal;
  int         r_age = 0;
  int         r_level = 0;
  bit         r_left = 1'b0;
  bit         r_dropped = 1'b0;
  bit         r_was_req = 1'b0;
  bit         r_random = 1'b0;
  bit         r_ack = 1'b0;
  bit         k_force_ack = 1'b0;  // acknowledge high whatever the request

  int         k_settle = 3;  // cycles from the rise to the acknowledge
  bit         k_never = 1'b0;  // no acknowledge
  int         k_leave = 0;  // cycles from the rise until the supply leaves nominal
  int         k_drop = -1;  // cycles after the acknowledge until it falls with the request high
  int         k_back = -1;  // cycles after that fall until it rises again
  int         k_answer = 4;  // cycles after a withdrawal until the acknowledge rises
  int         k_return = 5;  // cycles after the fall until nominal, -1 holds the acknowledge

  function automatic void regulator_draw();
    int pick = $urandom_range(0, 99);
    int limit = 2 ** int'(ctrl.timeout);
    k_never = pick < 3;
    k_settle = pick < 8 ? limit - 3 + $urandom_range(0, 4) : $urandom_range(0, 30);
    k_leave = $urandom_range(0, k_settle + 2);
    k_drop = chance(8) ? $urandom_range(0, 60) : -1;
    k_back = chance(3) ? $urandom_range(0, 6) : -1;
    k_answer = $urandom_range(0, BoundAnswer);
    pick = $urandom_range(0, 99);
    k_return = pick < 4 ? limit + $urandom_range(0, 200) :
        pick < 6 ? limit - 25 + $urandom_range(0, 50) : $urandom_range(0, 30);
  endfunction

  // One cycle of the regulator, from the request of this cycle. The
  // acknowledge it sets is driven in the next cycle.
  function automatic void regulator_step();
    bit rise = req && !r_was_req;
    bit fall = !req && r_was_req;
    r_was_req = req;
    if (rise) begin
      monitor_check(
          r_phase == RegNominal && !r_ack, $sformatf(
          "request rose with the regulator away from nominal (phase %0d, ack %b)", r_phase, r_ack));
      if (r_random) regulator_draw();
      r_phase   = RegSettling;
      r_age     = 0;
      r_level   = int'(level);
      r_left    = 1'b0;
      r_dropped = 1'b0;
      seen_levels.push_back(r_level);
    end
    if (req) begin
      monitor_checks++;
      if (int'(level) != r_level) begin
        fail($sformatf("level code %0d changed from %0d with the request high", level, r_level));
      end
    end
    unique case (r_phase)
      RegNominal: r_ack = 1'b0;
      RegSettling: begin
        if (r_age >= k_leave) r_left = 1'b1;
        if (fall) begin
          r_phase = r_left ? RegWithdrawn : RegNominal;
          r_age   = 0;
          if (r_left) seen_withdrawn++;
        end else if (!k_never && r_age >= k_settle) begin
          r_phase = RegSettled;
          r_ack   = 1'b1;
          r_age   = 0;
        end else begin
          r_age++;
        end
      end
      RegSettled: begin
        if (fall) begin
          r_phase = r_ack ? RegReturning : RegWithdrawn;
          r_age   = 0;
        end else begin
          if (k_drop >= 0 && r_age == k_drop) begin
            r_ack     = 1'b0;
            r_dropped = 1'b1;
          end
          if (r_dropped && k_back >= 0 && r_age == k_drop + 1 + k_back) r_ack = 1'b1;
          r_age++;
        end
      end
      RegWithdrawn: begin
        if (r_age >= k_answer) begin
          r_ack   = 1'b1;
          r_phase = RegReturning;
          r_age   = 0;
        end else begin
          r_age++;
        end
      end
      default: begin
        if (k_return >= 0 && r_age >= k_return) begin
          r_ack   = 1'b0;
          r_phase = RegNominal;
        end
        r_age++;
      end
    endcase
  endfunction

  // SCHEDULER MODEL
  // A run of a programmable length, ended early by a stop after a delay (the
  // element boundary). Its done and fail summaries come from a per-level,
  // per-memory fail table and hold until the next run starts.
  logic [NumMems-1:0] fail_table                                                    [NumLevels];
  bit                 s_busy = 1'b0;
  int                 s_age = 0;
  int                 s_len = 0;
  bit                 s_stop = 1'b0;
  int                 s_stop_age = 0;
  logic [NumMems-1:0] s_en = '0;
  int                 s_level = 0;
  bit                 s_random = 1'b0;

  int                 k_len = 12;  // cycles from the start to the end
  int                 k_stop_delay = 3;
  bit                 k_spurious = 1'b0;  // the run reports a stop nobody asked for
  bit                 k_junk = 1'b0;  // summary bits outside the run

  bit                 n_run_done = 1'b0;
  bit                 n_stopped = 1'b0;
  logic [NumMems-1:0] n_done = '0;
  logic [NumMems-1:0] n_fail = '0;

  function automatic void fail_from_thresholds(int threshold[NumMems]);
    for (int l = 0; l < int'(NumLevels); l++) begin
      for (int m = 0; m < NumMems; m++) fail_table[l][m] = l < threshold[m];
    end
  endfunction

  function automatic void scheduler_reset();
    s_busy     = 1'b0;
    n_run_done = 1'b0;
    n_stopped  = 1'b0;
    n_done     = '0;
    n_fail     = '0;
  endfunction

  function automatic void scheduler_step();
    n_run_done = 1'b0;
    if (run_start) begin
      monitor_check(!s_busy, "run started while the scheduler is busy");
      monitor_check(run_mem_en != '0, "run started with no memory");
      monitor_check((run_mem_en & ~mem_en) == '0, "run started on a memory outside MEM_EN");
      monitor_check(r_phase == RegSettled && r_level == int'(level), $sformatf(
                    "run started with the regulator in phase %0d at level %0d, requested %0d",
                    r_phase,
                    r_level,
                    level
                    ));
      s_busy  = 1'b1;
      s_age   = 0;
      s_en    = run_mem_en;
      s_level = int'(level);
      s_stop  = 1'b0;
      s_len   = s_random ? (chance(10) ? $urandom_range(60, 300) : $urandom_range(1, 40)) : k_len;
      n_done  = '0;
      n_fail  = '0;
      if (s_random) begin
        k_stop_delay = $urandom_range(0, 12);
        k_spurious   = chance(60);
        k_junk       = chance(4);
      end
      seen_run_en.push_back(run_mem_en);
    end else if (s_busy) begin
      s_age++;
      if (!s_stop && (stop || run_stop)) begin
        s_stop     = 1'b1;
        s_stop_age = s_age;
      end
      if (s_age >= s_len || (s_stop && s_age >= s_stop_age + k_stop_delay)) begin
        s_busy     = 1'b0;
        n_run_done = 1'b1;
        n_stopped  = s_stop || k_spurious;
        if (n_stopped) begin
          n_done = s_en & NumMems'({$urandom, $urandom});
          n_fail = n_done & NumMems'({$urandom, $urandom});
        end else begin
          n_done = s_en;
          n_fail = s_en & fail_table[s_level];
        end
        if (k_junk) begin
          n_done |= ~s_en & NumMems'({$urandom, $urandom});
          n_fail |= ~s_en & NumMems'({$urandom, $urandom});
        end
      end
    end
  endfunction

  // CYCLE LOOP
  // Inputs change 1 ns after a rising edge, so every output has settled by
  // the falling edge, where the model checks and moves and the regulator and
  // scheduler decide their outputs for the next cycle.
  vmin_out_t expected;
  bit        hold_sel = 1'b0;
  bit        quiet_sel = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      scheduler_reset();
      monitor_check(
          !req && !busy && !done && !run_start && !run_stop && !nominal && entry == '0 &&
            status.count == '0 && status.outcome == VminOutNone,
          "outputs in reset");
    end else begin
      expected = model_out();
      compare(expected);
      count_cases(expected);
      model_edge(expected);
      scheduler_step();
    end
    regulator_step();
  end

  always @(posedge clk) begin
    #1;
    ack_raw     = r_ack || k_force_ack;
    run_done    = n_run_done;
    run_stopped = n_stopped;
    mem_done    = n_done;
    mem_fail    = n_fail;
    if (!hold_sel) mem_sel = quiet_sel ? MemW'($urandom_range(0, NumMems - 1)) : MemW'($urandom);
  end

  // DRIVING
  task automatic tick(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_dut(input int cycles = 2);
    int step_now = m_step;
    rst_n = 1'b0;
    start = 1'b0;
    stop  = 1'b0;
    #0.1;
    check(!req && !busy && !run_start, "outputs as the reset is asserted");
    tick(cycles);
    rst_n = 1'b1;
    seen_resets[step_now]++;
  endtask

  // The regulator's default behaviour, for tests about something else
  task automatic regulator_defaults();
    r_random = 1'b0;
    k_settle = 3;
    k_never  = 1'b0;
    k_leave  = 0;
    k_drop   = -1;
    k_back   = -1;
    k_answer = 4;
    k_return = 5;
  endtask

  task automatic scheduler_defaults();
    s_random     = 1'b0;
    k_len        = 12;
    k_stop_delay = 3;
    k_spurious   = 1'b0;
    k_junk       = 1'b0;
  endtask

  task automatic settings(int first, int last, int step, int timeout);
    ctrl = '{
        first: VminLevelW'(first),
        last: VminLevelW'(last),
        step: VminLevelW'(step),
        timeout: VminExpW'(timeout)
    };
  endtask

  // Waits until the supply is nominal, so that the register block would take a start
  task automatic wait_nominal(input int limit = 100000);
    int n = 0;
    while (!nominal) begin
      tick();
      n++;
      if (n > limit) begin
        fail("the supply never became nominal");
        return;
      end
    end
  endtask

  // One start pulse in the current cycle
  task automatic pulse_start();
    seen_levels.delete();
    seen_run_en.delete();
    start = 1'b1;
    tick();
    start = 1'b0;
  endtask

  // Waits for the end of the sweep and its done pulse in the first idle cycle
  task automatic wait_end(input int limit = 1000000);
    int n = 0;
    #0.1;
    while (busy) begin
      tick();
      #0.1;
      n++;
      if (n > limit) begin
        fail("the sweep never ended");
        return;
      end
    end
    check(done, "no done pulse in the first idle cycle");
  endtask

  task automatic sweep(input logic [NumMems-1:0] en);
    mem_en = en;
    wait_nominal();
    pulse_start();
    wait_end();
    tick();
  endtask

  // Returns in the first cycle of the step, or fails
  task automatic wait_step(input int step, input int limit = 100000);
    int n = 0;
    #0.1;
    while (int'(status.step) != step) begin
      tick();
      #0.1;
      n++;
      if (n > limit) begin
        fail($sformatf("step %0d never reached", step));
        return;
      end
    end
  endtask

  task automatic expect_outcome(string what, abr_vmin_outcome_e want, int count);
    #0.1;
    check(!busy && status.outcome == want && int'(status.count) == count, $sformatf(
          "%s: busy %b outcome %0d count %0d, expected outcome %0d count %0d",
          what,
          busy,
          status.outcome,
          status.count,
          want,
          count
          ));
  endtask

  // Reads one entry through the memory select
  task automatic read_entry(input int m, output abr_vmin_entry_t e);
    hold_sel = 1'b1;
    tick();
    mem_sel = MemW'(m);
    #0.1;
    e        = entry;
    hold_sel = 1'b0;
  endtask

  task automatic expect_entry(string what, int m, abr_vmin_state_e state, int lvl);
    abr_vmin_entry_t e;
    read_entry(m, e);
    check(e.state == state && int'(e.level) == (state == VminNotRun ? 0 : lvl), $sformatf(
          "%s: memory %0d entry %0d/%0d, expected %0d/%0d", what, m, e.state, e.level, state, lvl));
  endtask

  // Every entry and the selects past the last memory
  task automatic read_all_entries();
    abr_vmin_entry_t e;
    for (int m = 0; m < 64; m++) begin
      read_entry(m, e);
      if (m >= NumMems) check(e == '0, $sformatf("entry past the memories at %0d", m));
    end
  endtask

  // Expected log of a clean sweep over memories with a threshold each,
  // reckoned here from the levels the regulator saw
  task automatic expect_threshold_log(string what, logic [NumMems-1:0] en, int threshold[NumMems]);
    for (int m = 0; m < NumMems; m++) begin
      abr_vmin_state_e state = VminNotRun;
      int              lvl = 0;
      if (en[m]) begin
        foreach (seen_levels[i]) begin
          if (seen_levels[i] >= threshold[m]) begin
            state = VminPassed;
            lvl   = seen_levels[i];
          end else begin
            state = state == VminNotRun ? VminFailFirst : VminFailed;
            if (state == VminFailFirst) lvl = seen_levels[i];
            break;
          end
        end
      end
      expect_entry(what, m, state, lvl);
    end
  endtask

  task automatic expect_levels(string what, int want[$]);
    check(seen_levels == want, $sformatf("%s: levels %p, expected %p", what, seen_levels, want));
  endtask

  // TESTS
  // Sweeps over memories with thresholds, regulators of several speeds, and a
  // second sweep that clears the log of the first
  task automatic test_sweep();
    int                 threshold[NumMems];
    logic [NumMems-1:0] en;
    int                 levels   [      $];
    regulator_defaults();
    scheduler_defaults();
    tick(25);
    for (int pass = 0; pass < 6; pass++) begin
      for (int m = 0; m < NumMems; m++) threshold[m] = $urandom_range(8, 45);
      threshold[3] = 0;
      threshold[5] = 63;
      fail_from_thresholds(threshold);
      en       = NumMems'({$urandom, $urandom}) | 48'h28;
      k_settle = pass * 7;
      k_return = pass * 11;
      k_len    = 4 + pass * 9;
      settings(44 - pass, 12 + pass, 3 + pass % 3, 9);
      sweep(en);
      expect_outcome("sweep", VminOutDone, seen_levels.size());
      levels.delete();
      for (int l = 44 - pass; l >= 12 + pass; l -= 3 + pass % 3) levels.push_back(l);
      // Memory 3 never fails, so every level of the range is run
      expect_levels("sweep", levels);
      expect_threshold_log("sweep", en, threshold);
      expect_entry("memory 5 fails at the first level", 5, en[5] ? VminFailFirst : VminNotRun,
                   44 - pass);
      read_all_entries();
      // Memories that failed leave the later runs
      foreach (seen_run_en[i]) begin
        for (int m = 0; m < NumMems; m++) begin
          if (i > 0 && seen_run_en[i][m]) check(seen_run_en[i-1][m], "failed memory run again");
        end
      end
    end
    check(seen_commits >= 20 && seen_outcomes[VminOutDone] == 6, "too few commits or sweeps");
  endtask

  // The level arithmetic with its borrow
  task automatic test_levels();
    int threshold[NumMems];
    regulator_defaults();
    scheduler_defaults();
    k_settle = 1;
    k_return = 0;
    k_len    = 2;
    foreach (threshold[m]) threshold[m] = 0;
    fail_from_thresholds(threshold);
    tick(25);

    settings(5, 0, 2, 6);
    sweep(48'h1);
    expect_levels("5/0/2", '{5, 3, 1});
    expect_outcome("5/0/2", VminOutDone, 3);
    expect_entry("5/0/2", 0, VminPassed, 1);

    settings(10, 3, 20, 6);
    sweep(48'h1);
    expect_levels("step above the range", '{10});
    expect_outcome("step above the range", VminOutDone, 1);

    settings(7, 7, 1, 6);
    sweep(48'h1);
    expect_levels("first equal to last", '{7});
    expect_entry("first equal to last", 0, VminPassed, 7);

    settings(0, 0, 5, 6);
    sweep(48'h1);
    expect_levels("level 0", '{0});
    expect_entry("level 0", 0, VminPassed, 0);

    settings(2, 0, 1, 6);
    sweep(48'h1);
    expect_levels("down to 0", '{2, 1, 0});

    settings(63, 0, 63, 6);
    sweep(48'h1);
    expect_levels("63/0/63", '{63, 0});

    settings(63, 1, 31, 6);
    sweep(48'h1);
    expect_levels("63/1/31", '{63, 32, 1});

    settings(62, 0, 63, 6);
    sweep(48'h1);
    expect_levels("borrow at the first step", '{62});

    settings(63, 0, 1, 6);
    sweep({NumMems{1'b1}});
    check(seen_levels.size() == 64 && seen_levels[63] == 0, "64 levels from 63 to 0");
    expect_outcome("63/0/1", VminOutDone, 64);
    for (int m = 0; m < NumMems; m++) expect_entry("63/0/1", m, VminPassed, 0);
  endtask

  // A level at which every memory still in the sweep fails ends the sweep
  task automatic test_early_end();
    int threshold[NumMems];
    regulator_defaults();
    scheduler_defaults();
    tick(25);

    // Two memories fail at 30 and 26, a third fails at the first level
    foreach (threshold[m]) threshold[m] = 0;
    threshold[2]  = 31;
    threshold[9]  = 27;
    threshold[40] = 60;
    fail_from_thresholds(threshold);
    settings(40, 0, 2, 8);
    sweep(48'h0100_0000_0204);
    expect_levels("early end", '{40, 38, 36, 34, 32, 30, 28, 26});
    expect_outcome("early end", VminOutDone, 8);
    expect_entry("early end", 2, VminFailed, 32);
    expect_entry("early end", 9, VminFailed, 28);
    expect_entry("early end", 40, VminFailFirst, 40);
    check(seen_run_en[1] == 48'h0000_0000_0204 && seen_run_en[7] == 48'h0000_0000_0200,
          "runs after a failure left the failed memories in");

    // Every memory fails at the first level
    foreach (threshold[m]) threshold[m] = 50;
    fail_from_thresholds(threshold);
    settings(40, 0, 2, 8);
    sweep(48'hffff_0000_00ff);
    expect_levels("all fail at the first level", '{40});
    expect_outcome("all fail at the first level", VminOutDone, 1);
    for (int m = 0; m < NumMems; m++) begin
      expect_entry("all fail at the first level", m,
                   (m < 8 || m >= 32) ? VminFailFirst : VminNotRun, 40);
    end

    // A memory that is done but not failing neither passes nor fails when
    // the run reports it outside the run, and junk bits change nothing
    foreach (threshold[m]) threshold[m] = m == 7 ? 21 : 0;
    fail_from_thresholds(threshold);
    k_junk = 1'b1;
    settings(24, 18, 1, 8);
    sweep(48'h80);
    expect_levels("junk summary bits", '{24, 23, 22, 21, 20});
    expect_entry("junk summary bits", 7, VminFailed, 21);
    for (int m = 0; m < NumMems; m++) begin
      if (m != 7) expect_entry("junk summary bits", m, VminNotRun, 0);
    end
    check(seen_early_ends >= 3, "early ends not seen");
  endtask

  // A start with no memory enabled requests nothing and ends at once
  task automatic test_no_mem();
    int threshold[NumMems];
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = 10;
    fail_from_thresholds(threshold);
    tick(25);
    settings(20, 5, 5, 8);
    sweep(48'hf0);
    expect_outcome("first sweep", VminOutDone, 4);
    mem_en = '0;
    tick();
    start = 1'b1;
    #0.1;
    check(!busy && !done, "busy or done in the start cycle");
    tick();
    start = 1'b0;
    #0.1;
    check(!busy && done && !req, "no done pulse in the cycle after an empty start");
    expect_outcome("empty start", VminOutDone, 0);
    tick();
    #0.1;
    check(!done, "done pulse longer than a cycle");
    for (int i = 0; i < 40; i++) begin
      check(!req && !busy && !run_start, "activity after an empty start");
      tick();
    end
    for (int m = 0; m < NumMems; m++) expect_entry("empty start", m, VminNotRun, 0);
    check(seen_empty_starts == 1, "empty start not seen");
  endtask

  // Stop in every step and with a loss or a time-out in the same cycle
  typedef enum int {
    StopIdle,
    StopRise,
    StopRiseLeft,
    StopRunFirst,
    StopRunMid,
    StopRunEnd,
    StopCommitFirst,
    StopCommitLast,
    StopFallCommitted,
    StopFallNominal,
    StopLastLevelFall,
    StopWithLoss,
    StopWithRiseTimeout,
    StopWithFallTimeout,
    StopCases
  } stop_case_e;

  task automatic test_stop();
    int threshold[NumMems];
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = m % 7 * 4;
    fail_from_thresholds(threshold);
    tick(25);
    for (int c = 0; c < int'(StopCases); c++) begin
      stop_case_e        which = stop_case_e'(c);
      abr_vmin_outcome_e want = VminOutStopped;
      int                committed = 1;
      regulator_defaults();
      if (which == StopLastLevelFall) settings(30, 26, 4, 6);
      else settings(30, 10, 4, 6);
      mem_en = 48'h0000_ffff_00ff;
      wait_nominal();
      // A first level is committed, so that a discarded level can be told
      if (which != StopIdle) begin
        pulse_start();
        wait_step(4);
        wait_step(1);
      end
      case (which)
        StopIdle: begin
          stop = 1'b1;
          tick();
          stop = 1'b0;
          #0.1;
          check(!busy && !req, "a stop while idle started something");
          pulse_start();
          wait_step(3);
          tick();
          stop      = 1'b1;  // commit cycle of the first level
          committed = 0;
        end
        StopRise: begin
          k_settle = 30;
          tick(5);
          stop = 1'b1;
        end
        StopRiseLeft: begin
          k_never  = 1'b1;
          k_answer = BoundAnswer;
          tick(20);
          stop = 1'b1;
        end
        StopRunFirst: begin
          wait_step(2);
          stop = 1'b1;
        end
        StopRunMid: begin
          wait_step(2);
          tick(5);
          stop = 1'b1;
        end
        StopRunEnd: begin
          wait_step(2);
          while (!run_done) tick();
          stop = 1'b1;
        end
        StopCommitFirst: begin
          wait_step(3);
          stop = 1'b1;
        end
        StopCommitLast: begin
          wait_step(3);
          tick();
          stop = 1'b1;
        end
        StopFallCommitted: begin
          wait_step(4);
          tick(3);
          stop      = 1'b1;
          committed = 2;
        end
        StopFallNominal: begin
          wait_step(4);
          while (!nominal) tick();
          stop      = 1'b1;
          committed = 2;
        end
        StopLastLevelFall: begin
          wait_step(4);
          tick();
          stop      = 1'b1;
          committed = 2;
        end
        StopWithLoss: begin
          k_drop = 4;
          wait_step(2);
          while (ack) tick();
          stop = 1'b1;
        end
        StopWithRiseTimeout: begin
          k_never = 1'b1;
          tick(2 ** 6 - 1);
          stop = 1'b1;
        end
        default: begin
          k_return = -1;
          wait_step(4);
          tick(2 ** 6 - 1);
          stop      = 1'b1;
          committed = 2;
        end
      endcase
      #0.1;
      check(busy, $sformatf("stop case %0d: idle at the stop", c));
      tick();
      stop = 1'b0;
      wait_end();
      expect_outcome($sformatf("stop case %0d", c), want, committed);
      if (which == StopWithFallTimeout) begin
        k_return = 10;
        tick(20);
      end
      for (int m = 0; m < NumMems; m++) begin
        abr_vmin_state_e state = VminNotRun;
        int              lvl = 0;
        if (mem_en[m] && committed > 0) begin
          state = threshold[m] <= 30 ? VminPassed : VminFailFirst;
          lvl   = 30;
          if (committed > 1 && state == VminPassed) begin
            if (threshold[m] > 26) state = VminFailed;
            else lvl = 26;
          end
        end
        expect_entry($sformatf("stop case %0d", c), m, state, lvl);
      end
    end
    check(seen_stops[1] == 3 && seen_stops[2] == 4 && seen_stops[3] == 3 && seen_stops[4] == 4,
          $sformatf("stops by step %p", seen_stops));
  endtask

  // The synchronized acknowledge low in each cycle of steps 2 and 3, for one
  // cycle or for good, and after the commit
  task automatic test_loss();
    int threshold[NumMems];
    int offsets  [      $] = '{0, 1, 3, 8, 10, 11, 12, 13, 14, 15, 16, 17, 30};
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = m % 5 * 3;
    fail_from_thresholds(threshold);
    tick(25);
    foreach (offsets[i]) begin
      for (int back = -1; back <= 0; back++) begin
        bit lost;
        regulator_defaults();
        k_settle = 2;
        settings(20, 10, 10, 7);
        k_len  = 10;
        k_drop = offsets[i];
        k_back = back;
        mem_en = 48'h0fff;
        wait_nominal();
        pulse_start();
        wait_end();
        // The acknowledge reads high at the port from cycle a, in the sweep
        // from a + 2, so the run starts at a + 3 and ends at a + 4 + k_len,
        // and the commit falls at a + 6 + k_len. The drop reaches the sweep
        // at a + 3 + k_drop.
        lost = offsets[i] <= k_len + 3;
        check(lost == (seen_losses[2] + seen_losses[3] > 0), $sformatf(
              "drop at %0d: the model saw %0d losses", offsets[i], seen_losses[2] + seen_losses[3]
              ));
        if (lost) begin
          expect_outcome($sformatf("drop at %0d", offsets[i]), VminOutLost, 0);
          for (int m = 0; m < 12; m++) expect_entry("lost level", m, VminNotRun, 0);
        end else begin
          expect_outcome($sformatf("drop at %0d after the commit", offsets[i]), VminOutDone, 2);
        end
        if (offsets[i] == 0) check(seen_losses[2] == 1, "no loss in the run start cycle");
        if (offsets[i] inside {12, 13}) check(seen_losses[3] == 1, "no loss in the commit wait");
        seen_losses = '{default: 0};
      end
    end
  endtask

  // Time-outs of steps 1 and 4, the acknowledge in the last cycle, a
  // withdrawn request answered at the bound, and TIMEOUT 4
  task automatic test_timeout();
    int threshold[NumMems];
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = 0;
    fail_from_thresholds(threshold);
    tick(25);
    mem_en = 48'h3;

    // No acknowledge, every exponent to 16: the request is withdrawn
    // exactly 2^TIMEOUT cycles after it rose
    for (int t = 4; t <= 16; t++) begin
      int rose;
      regulator_defaults();
      k_never  = 1'b1;
      k_leave  = t % 2 ? 0 : 1 << 30;
      k_answer = t % 3 == 0 ? BoundAnswer : 0;
      settings(33, 20, 1, t);
      wait_nominal();
      pulse_start();
      rose = cycle;
      while (req) tick();
      check(cycle - rose == 2 ** t, $sformatf(
            "TIMEOUT %0d: request held %0d cycles", t, cycle - rose));
      wait_end();
      expect_outcome($sformatf("rise time-out %0d", t), VminOutTimeout, 0);
      check(seen_levels.size() == 1, "a level after the time-out");
    end

    // The acknowledge in the last cycle before the time-out wins
    for (int late = 0; late <= 2; late++) begin
      regulator_defaults();
      settings(33, 33, 1, 5);
      k_settle = 32 - 2 - 2 + late;
      wait_nominal();
      pulse_start();
      wait_end();
      expect_outcome($sformatf("late acknowledge %0d", late),
                     late == 0 ? VminOutDone : VminOutTimeout, late == 0 ? 1 : 0);
    end
    check(seen_last_acks == 1, "acknowledge in the last cycle not seen");

    // The acknowledge held after the fall: the sweep ends with the time-out
    // 2^TIMEOUT cycles after the fall, and the supply stays not nominal until
    // 19 cycles after the acknowledge falls
    for (int t = 5; t <= 7; t++) begin
      int fell;
      regulator_defaults();
      k_return = -1;
      settings(33, 30, 1, t);
      wait_nominal();
      pulse_start();
      wait_step(4);
      fell = cycle;
      wait_end();
      check(cycle - fell == 2 ** t, $sformatf("fall time-out %0d after %0d cycles", t, cycle - fell
            ));
      expect_outcome("fall time-out", VminOutTimeout, 1);
      expect_entry("fall time-out keeps the level", 0, VminPassed, 33);
      for (int i = 0; i < 50; i++) begin
        check(!nominal && !busy, "nominal with the acknowledge held");
        tick();
      end
      // The wait runs from the request's fall, so the supply is nominal as
      // soon as the synchronized acknowledge reads low
      k_return = 0;
      tick(2);
      #0.1;
      check(!nominal && ack, "nominal before the acknowledge passed the synchronizer");
      tick();
      #0.1;
      check(nominal, "not nominal once the acknowledge fell");
    end

    // A slow return within the time-out is no time-out
    regulator_defaults();
    // The regulator drops its acknowledge k_return + 2 cycles after the
    // fall, and the synchronizer shows it two cycles later
    k_return = 2 ** 6 - 5;
    settings(40, 38, 1, 6);
    sweep(48'h1);
    expect_outcome("nominal in the last cycle", VminOutDone, 3);
    k_return = 2 ** 6 - 4;
    sweep(48'h1);
    expect_outcome("slow return past the time-out", VminOutTimeout, 1);

    // TIMEOUT 4 is shorter than the nominal wait, so step 4 always times out
    regulator_defaults();
    k_return = 0;
    settings(40, 30, 1, 4);
    sweep(48'h1);
    expect_outcome("TIMEOUT 4", VminOutTimeout, 1);
    check(seen_rise_timeouts == 15 && seen_fall_timeouts >= 5, $sformatf(
          "%0d rise and %0d fall time-outs", seen_rise_timeouts, seen_fall_timeouts));
    check(seen_withdrawn >= 6, "withdrawn requests not answered");
  endtask

  // The largest exponent, which the short tests cannot reach
  task automatic test_timeout_long();
    int threshold[NumMems];
    int rose;
    int fell;
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = 0;
    fail_from_thresholds(threshold);
    tick(25);
    k_never = 1'b1;
    settings(50, 40, 2, VminExpMax);
    mem_en = 48'h1;
    wait_nominal();
    pulse_start();
    rose = cycle;
    while (req) tick();
    check(cycle - rose == 2 ** VminExpMax, $sformatf(
          "TIMEOUT %0d: request held %0d cycles", VminExpMax, cycle - rose));
    wait_end();
    expect_outcome("rise time-out at the largest exponent", VminOutTimeout, 0);

    // Step 4 shares the timer and its select, so a smaller exponent is enough
    regulator_defaults();
    k_return = -1;
    settings(50, 48, 2, VminExpMax - 3);
    wait_nominal();
    pulse_start();
    wait_step(4);
    fell = cycle;
    wait_end(2 ** VminTimerW);
    check(cycle - fell == 2 ** (VminExpMax - 3), $sformatf(
          "fall time-out %0d after %0d cycles", VminExpMax - 3, cycle - fell));
    expect_outcome("fall time-out at the largest exponent", VminOutTimeout, 1);
    k_return = 0;
    tick(5);
    check(seen_rise_timeouts == 1 && seen_fall_timeouts == 1, "time-outs not seen");
  endtask

  // The supply-nominal status after a reset and a fall, and a start that
  // finds the supply not nominal
  task automatic test_nominal();
    int threshold[NumMems];
    int since;
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = 0;
    fail_from_thresholds(threshold);

    // After the release: the synchronizer reads one for two edges, then 19 cycles
    reset_dut(3);
    for (int i = 0; i < int'(VminNominalWait); i++) begin
      #0.1;
      check(!nominal, $sformatf("nominal %0d cycles after the release", i));
      tick();
    end
    #0.1;
    check(nominal, "not nominal 19 cycles after the release");

    // A start in the first cycle after a reset waits for the nominal supply
    settings(12, 10, 1, 8);
    mem_en = 48'h1;
    reset_dut(2);
    pulse_start();
    #0.1;
    check(busy && !req && int'(status.step) == 1, "start after a reset did not wait");
    since = 1;
    while (!req) begin
      tick();
      since++;
    end
    check(since == VminNominalWait + 1, $sformatf("request rose %0d cycles after the release", since
          ));
    wait_end();
    expect_outcome("start after a reset", VminOutDone, 3);

    // A start while the regulator raises its acknowledge on its own
    wait_nominal();
    k_force_ack = 1'b1;
    tick(3);
    #0.1;
    check(!nominal, "nominal with the acknowledge high");
    pulse_start();
    tick(10);
    check(!req, "request rose with the acknowledge high");
    k_force_ack = 1'b0;
    wait_end();
    expect_outcome("start with the acknowledge high", VminOutDone, 3);

    // Nominal only 19 cycles after each fall, at every level
    settings(30, 20, 5, 8);
    k_return = 0;
    wait_nominal();
    pulse_start();
    for (int l = 0; l < 3; l++) begin
      wait_step(4);
      for (int i = 0; i < int'(VminNominalWait); i++) begin
        #0.1;
        check(!nominal, "nominal too early after a fall");
        tick();
      end
      #0.1;
      check(nominal && int'(status.step) == 4, "not nominal 19 cycles after a fall");
      tick();
    end
    wait_end();
    check(seen_waiting_starts == 2, "starts that wait not seen");
  endtask

  // A core reset in each step. The regulator returns slowly, so the supply
  // is not nominal until it does, and a clean sweep follows.
  task automatic test_reset();
    int threshold[NumMems];
    regulator_defaults();
    scheduler_defaults();
    foreach (threshold[m]) threshold[m] = m % 4 * 6;
    fail_from_thresholds(threshold);
    tick(25);
    for (int where = 0; where < 10; where++) begin
      int rel;
      regulator_defaults();
      k_settle = 6;
      k_return = 40;
      settings(30, 10, 5, 8);
      mem_en = 48'h00ff_0000_ffff;
      wait_nominal();
      pulse_start();
      case (where)
        0: tick(2);  // step 1 before the supply left
        1: begin
          k_leave  = 0;
          k_settle = 60;
          tick(20);  // step 1 with the supply away
        end
        2: wait_step(2);  // run start cycle
        3: begin
          wait_step(2);
          tick(6);
        end
        4: begin
          wait_step(3);
        end
        5: begin
          wait_step(3);
          tick();  // commit cycle
        end
        6: begin
          wait_step(4);
          tick(5);
        end
        7: begin
          wait_step(4);
          wait_step(1);  // second level's request
        end
        8: begin
          wait_step(4);
          wait_step(1);
          wait_step(3);
        end
        default: begin
          wait_end();
          tick(2);  // idle, after a sweep
        end
      endcase
      reset_dut(where % 3 + 1);
      rel = cycle;
      #0.1;
      check(
          !busy && !req && !nominal && status.count == 0 && status.outcome == VminOutNone &&
              status.level == 0,
          $sformatf("reset %0d: status not cleared", where));
      for (int m = 0; m < NumMems; m++) expect_entry("after a reset", m, VminNotRun, 0);
      wait_nominal();
      // The regulator held its acknowledge through the return
      if (where inside {1, 2, 3, 4, 5, 7, 8}) begin
        check(cycle - rel > 40, $sformatf("reset %0d: nominal before the regulator returned", where
              ));
      end
      settings(30, 10, 5, 8);
      sweep(48'h0000_00ff_0000);
      expect_outcome($sformatf("sweep after reset %0d", where), VminOutDone, 5);
      for (int m = 16; m < 24; m++) begin
        expect_entry(
            "sweep after a reset", m,
            threshold[m] > 30 ? VminFailFirst : (threshold[m] > 10 ? VminFailed : VminPassed),
            threshold[m] > 30 ? 30 : (threshold[m] > 10 ? ((threshold[m] + 4) / 5) * 5 : 10));
      end
    end
    check(seen_resets[1] >= 3 && seen_resets[2] >= 2 && seen_resets[3] >= 2 && seen_resets[4] >= 1,
          "resets missing in some step");
  endtask

  function automatic string counts(int values[5], int first);
    string text = $sformatf("%0d", values[first]);
    for (int i = first + 1; i < 5; i++) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  // RANDOM TEST
  // Settings, enables, fail tables, the regulator and the scheduler at random
  // within their contracts, with stops and core resets, against the model
  // in every cycle.
  task automatic test_random();
    int last_reset = 0;
    r_random  = 1'b1;
    s_random  = 1'b1;
    quiet_sel = 1'b1;
    tick(25);
    for (int i = 0; i < int'(RandomCycles); i++) begin
      if (i - last_reset > 20000 && chance(3000)) begin
        last_reset = i;
        reset_dut($urandom_range(1, 4));
        continue;
      end

      stop = m_step != 0 ? chance(700) : chance(40);
      if (m_step == 0 && chance(30)) begin
        int first = $urandom_range(0, 63);
        int last = chance(4) ? first : $urandom_range(0, first);
        settings(first, last, chance(3) ? $urandom_range(1, 4) : $urandom_range(1, 63), chance(20
                 ) ? 4 : $urandom_range(5, 9));
        mem_en = chance(15) ? '0 : chance(3) ? NumMems'(1) << $urandom_range(0, NumMems - 1) :
            NumMems'({$urandom, $urandom});
        for (int l = 0; l < int'(NumLevels); l++) begin
          fail_table[l] = NumMems'({$urandom, $urandom}) & NumMems'({$urandom, $urandom}) &
              NumMems'({$urandom, $urandom});
          if (l < 10 && chance(2)) fail_table[l] = '1;
        end
        quiet_sel = chance(2);
      end
      start = m_step == 0 && (nominal || chance(50)) && chance(20);
      tick();
      start = 1'b0;
    end
    stop     = 1'b0;
    r_random = 1'b0;
    regulator_defaults();
    k_return = 0;
    while (busy || r_phase != RegNominal) tick();
    tick(30);
    $display("random: %0d starts (%0d empty, %0d waiting), %0d runs, %0d commits", seen_starts,
             seen_empty_starts, seen_waiting_starts, seen_runs, seen_commits);
    $display("random: outcomes done, stopped, time-out, lost %s, %0d early ends", counts(
             seen_outcomes, 1), seen_early_ends);
    $display("random: stops in steps 1 to 4 %s, losses in steps 2 and 3 %0d %0d", counts(
             seen_stops, 1), seen_losses[2], seen_losses[3]);
    $display("random: %0d rise and %0d fall time-outs, %0d last-cycle acks, %0d withdrawn",
             seen_rise_timeouts, seen_fall_timeouts, seen_last_acks, seen_withdrawn);
    $display("random: resets in steps 0 to 4 %s", counts(seen_resets, 0));
    check(seen_commits >= 300 && seen_empty_starts >= 3 && seen_waiting_starts >= 3,
          "too few commits, empty starts or waiting starts");
    check(
        seen_outcomes[VminOutDone] >= 30 && seen_outcomes[VminOutStopped] >= 10 &&
            seen_outcomes[VminOutTimeout] >= 10 && seen_outcomes[VminOutLost] >= 10,
        "some outcome seen too rarely");
    check(seen_stops[1] >= 2 && seen_stops[2] >= 2 && seen_stops[3] >= 1 && seen_stops[4] >= 2,
          "stops missing in some step");
    check(seen_losses[2] >= 5 && seen_losses[3] >= 1, "losses missing in step 2 or 3");
    check(seen_rise_timeouts >= 3 && seen_fall_timeouts >= 3 && seen_early_ends >= 10,
          "too few time-outs or early ends");
    check(seen_resets[0] + seen_resets[1] + seen_resets[2] + seen_resets[3] + seen_resets[4] >= 5,
          "fewer than five resets");
  endtask

  // Outcomes as the sweeps end
  always @(negedge clk) begin
    if (rst_n && done) seen_outcomes[status.outcome]++;
  end

  // HARNESS
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    model_reset();
    #1;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick();
    seen_resets = '{default: 0};
    case (test_name)
      "vmin_sweep": test_sweep();
      "vmin_levels": test_levels();
      "vmin_seq_early_end": test_early_end();
      "vmin_no_mem": test_no_mem();
      "vmin_stop": test_stop();
      "vmin_loss": test_loss();
      "vmin_timeout": test_timeout();
      "vmin_timeout_long": test_timeout_long();
      "vmin_nominal": test_nominal();
      "vmin_reset": test_reset();
      "vmin_random": test_random();
      default: fail("unknown test");
    endcase
    tick(2);
    $display("%s: %0d checks of the test, %0d by the cycle monitors", test_name, checks,
             monitor_checks);
    `ABR_VERDICT
  end

endmodule
