// Top-level tests of specified behaviour at the edges of the flows

// Programs in the programmed area: write then read, and write, read up, read down
localparam logic [20:0] SpecElemW0 = 21'h022002;
localparam logic [20:0] SpecElemR0Last = 21'h102000;
localparam logic [20:0] SpecElemR0Up = 21'h002000;
localparam logic [20:0] SpecElemR0DownLast = 21'h112000;
localparam logic [20:0] SpecElemW1 = 21'h022003;
localparam logic [20:0] SpecElemR1Last = 21'h102001;

// Array access counts of every memory at the last start
longint unsigned spec_access_base[NumMems];

// HELPERS
function automatic void spec_mark_accesses();
  for (int m = 0; m < NumMems; m++) spec_access_base[m] = abr_dpi_access_count(m);
endfunction

task automatic spec_program(input logic [20:0] elements[$]);
  march_program.delete();
  foreach (elements[i]) begin
    reg_write(RegUcAddr, 32'(i));
    reg_write(RegUcData, 32'(elements[i]));
    march_program.push_back(elements[i]);
  end
endtask

// Program a run and start it with the access open
task automatic spec_start(input logic [NumMems-1:0] mems, input abr_mode_e mode,
                          input int unsigned passes, input int unsigned budget,
                          input abr_algo_e algo, input logic [31:0] runopt = 32'h10);
  bit err;
  quiesce(1'b1);
  run_setup(mode, passes, budget, algo, mems, runopt);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  active_seen = '0;
  active_max  = 0;
  spec_mark_accesses();
  run_start(err);
  if (err) tb_fatal("CMD.START refused with the access open");
endtask

// Wait for IRQ_STATUS.DONE without clearing it
task automatic spec_wait_done(input longint unsigned limit);
  logic            [31:0] data;
  longint unsigned        start;
  start = cycle;
  forever begin
    tb_idle(50);
    reg_read(RegIrqStatus, data);
    if (data[IrqDone]) break;
    if (cycle - start > limit) begin
      tb_fatal($sformatf("run did not end within %0d cycles", limit));
      break;
    end
  end
endtask

// Array accesses of one March pass over every word of mem. A test pass
// covers the physical rows and a retest the logical rows, and ops is the sum
// of the operations per address over the elements. It holds only while no
// spare row of mem is enabled, since a test pass drops the operations of an
// enabled spare row.
function automatic longint unsigned spec_pass_accesses(input int mem, input bit test,
                                                       input int unsigned ops);
  return longint'(test ? march_phys_rows(mem) : int'(mem_rows(mem))) * ColMux * ops;
endfunction

// Wait until mem has made count array accesses since the last start. The
// operations of a pass are fixed by the specification, so the end of a pass
// is found by its length and not by the idle cycles that follow it.
task automatic spec_wait_accesses(input int mem, input longint unsigned count, input string what);
  longint unsigned made, waited;
  made   = abr_dpi_access_count(mem) - spec_access_base[mem];
  waited = 0;
  while (made < count && waited < 400_000) begin
    @(posedge clk);
    waited++;
    made = abr_dpi_access_count(mem) - spec_access_base[mem];
  end
  if (made != count)
    tb_fatal($sformatf(
             "%s: memory %0d made %0d array accesses since the start, %0d expected",
             what,
             mem,
             made,
             count
             ));
  tb_info($sformatf("%s: memory %0d reached %0d accesses", what, mem, count));
endtask

task automatic spec_expect_state(input int mem, input abr_mem_status_e state, input int passes,
                                 input string what);
  abr_mem_info_t info;
  mem_status(mem, info);
  if (tb_mismatch(info.state != state || (passes >= 0 && int'(info.passes) != passes)))
    tb_error($sformatf(
             "%s: memory %0d state %0d passes %0d, expected state %0d passes %0d",
             what,
             mem,
             info.state,
             info.passes,
             state,
             passes
             ));
endtask

task automatic spec_expect_summary(input logic [NumMems-1:0] done_want,
                                   input logic [NumMems-1:0] fail_want, input string what);
  logic [NumMems-1:0] done, fail;
  run_summary(done, fail);
  if (tb_mismatch(done != done_want || fail != fail_want))
    tb_error($sformatf(
             "%s: DONE 0x%012h FAIL 0x%012h, expected 0x%012h and 0x%012h",
             what,
             done,
             fail,
             done_want,
             fail_want
             ));
endtask

// Retest records of the last run lie on the given rows of mem only
function automatic void spec_check_retest_rows(input int mem, input int rows[$], input string what);
  bit seen[int];
  foreach (rec_log[i]) begin
    abr_fail_rec_t rec;
    rec = rec_log[i].rec;
    if (rec.report || rec.test) continue;
    if (tb_mismatch(int'(rec.mem) != mem || !(int'(rec.row) inside {rows})))
      tb_error($sformatf(
               "%s: retest record mem %0d row %0d col %0d, expected only rows of memory %0d",
               what,
               rec.mem,
               rec.row,
               rec.col,
               mem
               ));
    else seen[int'(rec.row)] = 1'b1;
  end
  foreach (rows[i])
  if (tb_mismatch(!seen.exists(rows[i])))
    tb_error($sformatf("%s: no retest record for memory %0d row %0d", what, mem, rows[i]));
endfunction

// TESTS
// Failures that appear only on retest: a stuck cell lands on tracker 41
// after the test pass and another after the first retest. With three
// repair passes the memory ends repaired after three passes. With two it
// ends in retest fail after two, and with one after one.
task automatic spec_retest_passes();
  logic [NumMems-1:0] mems;
  longint unsigned test_pass, retest;
  mems      = repair_group_mask(10);
  test_pass = spec_pass_accesses(41, 1'b1, 10);
  retest    = spec_pass_accesses(41, 1'b0, 10);
  for (int passes = 3; passes >= 1; passes--) begin
    string what;
    int    late_rows[$];
    bit    covered;
    int    used;
    what = $sformatf("%0d repair passes", passes);
    if (passes != 3) begin
      tb_reset(8);
      tb_swq = 1'b0;
    end
    repair_clear_faults();
    wait_loaded();
    repair_stuck(41, 7, 1, 50, 1);
    spec_start(mems, ModeRepair, passes, 8, AlgoMarchCm);

    // After the test pass a cell of row 30 fails, after the first retest one of row 40
    spec_wait_accesses(41, test_pass, {what, ", test pass"});
    repair_stuck(41, 30, 2, 10, 1);
    late_rows.push_back(30);
    if (passes >= 2) begin
      spec_wait_accesses(41, test_pass + retest, {what, ", first retest"});
      repair_stuck(41, 40, 3, 20, 1);
      late_rows.push_back(40);
    end
    spec_wait_done(500_000);
    fn_forget(mems);

    if (passes == 3) begin
      spec_expect_summary(mems, '0, what);
      spec_expect_state(41, StRepaired, 3, what);
      spec_check_retest_rows(41, late_rows, what);
      repair_check_spares(mems, what);
      repair_traffic(mems, 1500, what);
    end else begin
      spec_expect_summary(mems, NumMems'(1) << 41, what);
      spec_expect_state(41, StRetestFail, passes, what);
      spec_check_retest_rows(41, late_rows, what);
      quiesce(1'b1);
      repair_covered(41, 7, 50, covered, used);
      tb_check(covered, $sformatf("%s: row 7 bit 50 served by no spare", what));
      if (passes == 2) begin
        repair_covered(41, 30, 10, covered, used);
        tb_check(covered, $sformatf("%s: row 30 bit 10 served by no spare", what));
        repair_covered(41, 40, 20, covered, used);
        tb_check(!covered, $sformatf(
                 "%s: row 40 bit 20 found after the last pass was repaired", what));
      end else begin
        repair_covered(41, 30, 10, covered, used);
        tb_check(!covered, $sformatf("%s: row 30 bit 10 found on the last retest was repaired", what
                 ));
      end
      quiesce(1'b0);
    end
    for (int m = 40; m < 44; m++) if (m != 41) spec_expect_state(m, StPass, 0, what);
  end
endtask

// A word line failing in all four blocks of tag group 3, run under budgets
// 1 and 3, so the group runs in passes. The passes combine into one
// analysis of all four blocks, so the line goes to global row 0 and no local
// spare is used.
task automatic spec_budget_tag_global();
  logic [NumMems-1:0] mems;
  mems = repair_group_mask(3);
  for (int round = 0; round < 2; round++) begin
    int unsigned        budget;
    string              what;
    logic        [31:0] status;
    budget = (round == 0) ? 1 : 3;
    what   = $sformatf("budget %0d", budget);
    if (round != 0) begin
      tb_reset(8);
      tb_swq = 1'b0;
    end
    repair_clear_faults();
    wait_loaded();
    spec_program('{SpecElemW0, SpecElemR0Last});
    repair_stuck(12, 77, 0, 5, 1);
    repair_stuck(13, 77, 1, 17, 1);
    repair_stuck(14, 77, 2, 40, 1);
    repair_stuck(15, 77, 3, 79, 1);
    active_mask  = mems;
    active_limit = budget;
    spec_start(mems, ModeRepair, 1, budget, AlgoProgram);
    spec_wait_done(1_000_000);
    active_limit = 0;
    active_mask  = '1;
    fn_forget(mems);
    tb_check(active_max == budget, $sformatf(
             "%s: at most %0d blocks active at once", what, active_max));
    repair_expect_repaired(mems, what);
    repair_check_records(mems, what);

    quiesce(1'b1);
    repair_query(repair_rec(RepGlbRow, 3, 0, 0, 0), status);
    tb_check(status[3:2] == 2'b11 && status[24:16] == 77, $sformatf(
             "%s: global row 0 of group 3 should serve row 77, REP_STATUS 0x%08h", what, status));
    repair_query(repair_rec(RepGlbRow, 3, 1, 0, 0), status);
    tb_check(status[3:2] == 2'b01, $sformatf(
             "%s: global row 1 of group 3 used, REP_STATUS 0x%08h", what, status));
    for (int spare = 0; spare < 2; spare++) begin
      repair_query(repair_rec(RepComCol, 3, spare, 0, 0), status);
      tb_check(status[3:2] == 2'b01, $sformatf(
               "%s: common column %0d of group 3 used, REP_STATUS 0x%08h", what, spare, status));
    end
    for (int m = 12; m < 16; m++) begin
      abr_mem_info_t info;
      for (int spare = 0; spare < 2; spare++) begin
        repair_query(repair_rec(RepLocRow, m, spare, 0, 0), status);
        tb_check(status[3:2] == 2'b01, $sformatf(
                 "%s: local row %0d of memory %0d used, REP_STATUS 0x%08h", what, spare, m, status
                 ));
      end
      repair_query(repair_rec(RepLocCol, m, 0, 0, 0), status);
      tb_check(status[3:2] == 2'b01, $sformatf(
               "%s: local column of memory %0d used, REP_STATUS 0x%08h", what, m, status));
      mem_status(m, info);
      tb_check(info.new_rows == 1 && info.new_cols == 0 && info.passes == 1, $sformatf(
               "%s: memory %0d NEW_ROWS %0d NEW_COLS %0d PASSES %0d, expected 1, 0 and 1",
               what,
               m,
               info.new_rows,
               info.new_cols,
               info.passes
               ));
    end
    repair_traffic(mems, 1500, what);
  end
endtask

// Status and summaries over runs without a reset between them: a repair run
// with a repaired and an unrepairable memory, a run of another group, a
// rerun of a repaired memory, a stopped run and a normal run after it.
task automatic spec_second_run_status();
  logic [NumMems-1:0] g10, g11;
  logic          [31:0] data;
  abr_mem_info_t        info;
  bit                   err;
  g10 = repair_group_mask(10);
  g11 = repair_group_mask(11);
  repair_clear_faults();
  repair_stuck(41, 12, 1, 30, 1);
  for (int r = 0; r < BitmapDepth + 2; r++) repair_stuck(45, 3 + 5 * r, r % ColMux, 7 * r, 1);
  wait_loaded();
  reg_write(RegIrqEnable, 32'h5);

  // Run A: memory 41 repaired, memory 45 unrepairable with the early verdict
  spec_start(g10 | g11, ModeRepair, 1, 8, AlgoMarchCm);
  spec_wait_done(500_000);
  fn_forget(g10 | g11);
  reg_expect(RegIrqStatus, 32'h5, 32'h5, "run A: IRQ_STATUS.DONE and UNREP");
  tb_check(irq === 1'b1, "run A: irq_o low with DONE and UNREP enabled and set");
  spec_expect_summary(g10 | g11, NumMems'(1) << 45, "run A");
  spec_expect_state(41, StRepaired, 1, "run A");
  mem_status(41, info);
  tb_check(
      int'(info.new_rows) + int'(info.new_cols) == 1, $sformatf(
      "run A: memory 41 NEW_ROWS %0d NEW_COLS %0d, one spare expected", info.new_rows, info.new_cols
      ));
  mem_status(45, info);
  tb_check(info.state == StUnrepair && info.early, $sformatf(
           "run A: memory 45 state %0d EARLY %0d, expected unrepairable and early",
           info.state,
           info.early
           ));
  for (int m = 40; m < 48; m++) if (m != 41 && m != 45) spec_expect_state(m, StPass, 0, "run A");
  reg_write(RegIrqStatus, 32'hF);
  tb_idle(2);
  tb_check(irq === 1'b0, "irq_o high after the causes were cleared");

  // Run B: another group; the status of groups 10 and 11 is cleared
  spec_start(repair_group_mask(9), ModeRepair, 1, 8, AlgoMarchCm);
  spec_wait_done(500_000);
  fn_forget(repair_group_mask(9));
  reg_expect(RegIrqStatus, 32'h1, 32'h5, "run B: IRQ_STATUS.DONE only");
  spec_expect_summary(repair_group_mask(9), '0, "run B");
  for (int m = 40; m < 48; m++) begin
    mem_status(m, info);
    tb_check(info == '0, $sformatf(
             "run B: memory %0d MEM_STATUS 0x%05h left from the run before, expected zero", m, info
             ));
  end
  reg_write(RegIrqStatus, 32'hF);

  // Run C: memory 41 again; its fault is served by the spare of run A
  spec_start(g10, ModeRepair, 1, 8, AlgoMarchCm);
  spec_wait_done(500_000);
  fn_forget(g10);
  spec_expect_summary(g10, '0, "run C");
  mem_status(41, info);
  tb_check(info.state == StPass && info.new_rows == 0 && info.new_cols == 0 && info.passes == 0,
           $sformatf(
           "run C: memory 41 state %0d NEW_ROWS %0d NEW_COLS %0d PASSES %0d, expected a pass",
           info.state,
           info.new_rows,
           info.new_cols,
           info.passes
           ));
  spec_expect_state(45, StNotRun, 0, "run C");
  reg_write(RegIrqStatus, 32'hF);

  // Run D: groups 10 and 11 one at a time, stopped once group 10 is done
  spec_start(g10 | g11, ModeRepair, 1, 4, AlgoMarchCm);
  forever begin
    reg_read(RegDone1, data);
    if (data[11:8] == 4'hF) break;
    if (tb_mismatch(data[15:12] != 0)) begin
      tb_error($sformatf("run D: DONE1 0x%04h, group 11 done before group 10", data[15:0]));
      break;
    end
  end
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "run D: CMD.STOP refused");
  spec_wait_done(200_000);
  fn_forget(g10 | g11);
  reg_expect(RegStatus, 32'h80, 32'h81, "run D: STATUS.STOPPED");
  spec_expect_summary(g10, '0, "run D");
  for (int m = 44; m < 48; m++) spec_expect_state(m, StNotRun, 0, "run D");
  reg_write(RegIrqStatus, 32'hF);

  // Run E: group 11 alone runs normally after the stopped run
  spec_start(g11, ModeRepair, 1, 8, AlgoMarchCm);
  spec_wait_done(500_000);
  fn_forget(g11);
  reg_expect(RegStatus, 32'h0, 32'h81, "run E: STATUS.STOPPED after a normal run");
  reg_expect(RegIrqStatus, 32'h5, 32'h5, "run E: IRQ_STATUS.DONE and UNREP");
  spec_expect_summary(g11, NumMems'(1) << 45, "run E");
  spec_expect_state(45, StUnrepair, -1, "run E");
  for (int m = 40; m < 44; m++) spec_expect_state(m, StNotRun, 0, "run E");
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// A start with no memory enabled ends the run at once, and a run after it works
task automatic spec_run_no_memories();
  logic [NumMems-1:0] g10;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  spec_start('0, ModeRepair, 1, 8, AlgoMarchCm);
  spec_wait_done(20_000);
  reg_expect(RegStatus, 32'h0, 32'h81, "STATUS after a run with no memory enabled");
  spec_expect_summary('0, '0, "no memory enabled");
  tb_check(active_seen == '0, $sformatf("memories tested: 0x%012h", active_seen));
  spec_start(g10, ModeRepair, 1, 8, AlgoMarchCm);
  spec_wait_done(200_000);
  fn_forget(g10);
  spec_expect_summary(g10, '0, "run after the empty run");
  quiesce(1'b0);
endtask

// Groups with fewer enabled memories than the budget launch beside each
// other when min(enabled, budget) fits in what the budget leaves
task automatic spec_budget_partial();
  for (int round = 0; round < 3; round++) begin
    logic [NumMems-1:0] mems;
    int unsigned budget, want;
    string what;
    case (round)
      0: begin
        mems   = repair_group_mask(8) | (NumMems'(1) << 36);
        budget = 5;
        want   = 5;
      end
      1: begin
        mems   = (NumMems'(3) << 32) | (NumMems'(1) << 38);
        budget = 3;
        want   = 3;
      end
      default: begin
        mems   = repair_group_mask(8) | repair_group_mask(9);
        budget = 5;
        want   = 4;
      end
    endcase
    what = $sformatf("budget %0d, memories 0x%012h", budget, mems);
    if (round == 0) begin
      repair_clear_faults();
      wait_loaded();
      spec_program('{SpecElemW0, SpecElemR0Last});
    end
    active_limit = budget;
    spec_start(mems, ModeTest, 1, budget, AlgoProgram);
    spec_wait_done(200_000);
    active_limit = 0;
    fn_forget(mems);
    tb_check(active_max == want, $sformatf(
             "%s: at most %0d memories active at once, expected %0d", what, active_max, want));
    tb_check(active_seen == mems, $sformatf("%s: memories tested 0x%012h", what, active_seen));
    spec_expect_summary(mems, '0, what);
  end
  quiesce(1'b0);
endtask

// Self-test stopped before the broadcast is done, stopped in mid-run, and
// cut by a core reset, after which it runs again from the start
task automatic spec_selftest_stop();
  logic [31:0] data;
  logic [NumMems-1:0] done, fail;
  bit err;

  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");

  // Stop before the broadcast is done: no memory is tested
  active_seen = '0;
  for (int n = 0; n < 40; n++) begin
    reg_read(RegStatus, data);
    if (data[StatusBusy]) break;
  end
  tb_check(data[StatusBusy] && !data[StatusLoaded], $sformatf(
           "STATUS 0x%02h after reset with the strap set, BUSY expected before LOADED", data[7:0]));
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused while the self-test is pending");
  if (repair_loaded === 1'b1) tb_fatal("test too late, the broadcast was already done");
  wait_loaded();
  for (int n = 0; n < 200 && ready !== 1'b1; n++) tb_idle(10);
  tb_check(ready === 1'b1, "ready_o low after a self-test stopped before it started");
  tb_check(active_seen == '0, $sformatf(
           "memories tested after a stop before the broadcast: 0x%012h", active_seen));
  reg_expect(RegIstStatus, 32'h6, 32'h7F, "IST_STATUS after a stop before the broadcast");
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after a stop before the broadcast");
  reg_expect(RegStatus, 32'h0, 32'h1, "STATUS.BUSY after a stop before the broadcast");
  spec_expect_summary('0, '0, "self-test stopped before the broadcast");

  // Stop once the first group is done
  tb_reset(8);
  active_seen = '0;
  forever begin
    tb_idle(100);
    reg_read(RegDone0, data);
    if (data != 0) break;
    if (ready === 1'b1) begin
      tb_error("self-test ended before a stop could be written");
      break;
    end
  end
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused during the self-test");
  for (int n = 0; n < 2000 && ready !== 1'b1; n++) tb_idle(50);
  tb_check(ready === 1'b1, "ready_o low after a stopped self-test");
  reg_expect(RegIstStatus, 32'h6, 32'h7F, "IST_STATUS after a stopped self-test");
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after a stopped self-test");
  reg_expect(RegStatus, 32'h80, 32'h81, "STATUS.STOPPED after a stopped self-test");
  run_summary(done, fail);
  tb_check(done != '0 && done != '1 && fail == '0, $sformatf(
           "stopped self-test: DONE 0x%012h FAIL 0x%012h", done, fail));
  for (int g = 0; g < int'(NumGroups); g++) begin
    logic [3:0] bits;
    bits = done[4*g+:4];
    tb_check(bits == 4'h0 || bits == 4'hF, $sformatf(
             "stopped self-test: group %0d partly done, DONE 0x%012h", g, done));
  end
  for (int m = 44; m < 48; m++) spec_expect_state(m, StNotRun, 0, "stopped self-test");

  // Core reset in mid-run: the self-test starts again from group 0
  tb_reset(8);
  active_seen = '0;
  for (int n = 0; n < 400 && !active_seen[0]; n++) tb_idle(50);
  tb_check(active_seen[0], "self-test did not test memory 0 after the reset");
  tb_idle(2000);
  tb_reset(8);
  active_seen = '0;
  reg_expect(RegIstStatus, 32'h0, 32'h7F, "IST_STATUS right after a reset in the self-test");
  wait_loaded();
  reg_expect(RegStatus, 32'h1, 32'h5, "STATUS.BUSY and not READY after the broadcast");
  for (int n = 0; n < 400 && !active_seen[0]; n++) tb_idle(10);
  tb_check(active_seen[0], "self-test not run again from group 0 after a reset in mid-run");
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused in the self-test run again");
  for (int n = 0; n < 2000 && ready !== 1'b1; n++) tb_idle(50);
  tb_check(ready === 1'b1, "ready_o low after the self-test run again was stopped");
  reg_expect(RegIstStatus, 32'h6, 32'h7F, "IST_STATUS after the self-test run again was stopped");
endtask

// SELF-TEST STOPPED BEFORE THE BROADCAST
localparam logic [11:0] SpecRegRcStatus = 12'h114;
localparam int SpecStopLeads[6] = '{-1, 4, 3, 2, 1, 0};  // -1 for half way

// Reads that landed in the cycle before ready_o rose and in the cycle of the
// rise, over the cases of one test
bit spec_ist_before_rise, spec_ist_at_rise;
bit spec_irq_before_rise, spec_irq_at_rise;

// A core reset and a power-up with the strap set. As soon as pready_o is
// high, IRQ_ENABLE gets DONE, and CMD.STOP is written with its access phase
// stop_at cycles after the release, or at once when stop_at is 0. After
// read_delay idle cycles IST_STATUS and IRQ_STATUS are read back to back
// until ready_o has risen and each has been read twice more. A read before
// the rise shows neither outcome bit nor DONE, a read from it on shows
// SELFTEST_DONE, SELFTEST_FAIL and DONE. With untested set the stop came at
// least two cycles before repair_loaded_o rose, and no memory may be tested.
task automatic spec_stop_broadcast_case(input string what, input longint unsigned stop_at,
                                        input int unsigned read_delay, input bit untested,
                                        output longint unsigned loaded_after);
  logic [31:0] data, want;
  longint unsigned stop_cycle, release_cycle;
  int unsigned reads_after, reads, wrong_reads;
  longint unsigned ist_cycles[$], irq_cycles[$];
  string first_wrong;
  bit err, ist_turn;

  tb_reset(8);
  while (pready !== 1'b1) @(negedge clk);
  release_cycle = ready_mon_release;
  active_seen   = '0;
  reg_write(RegIrqEnable, 32'h1 << IrqDone);
  if (stop_at != 0) begin
    if (cycle + 2 > release_cycle + stop_at)
      tb_fatal($sformatf("%s: stop at %0d cycles after the release comes too early", what, stop_at
               ));
    while (cycle + 2 < release_cycle + stop_at) @(negedge clk);
  end
  apb_write(RegCmd, 32'h1 << 1, err);
  stop_cycle = apb_rsp_cycle;
  tb_check(!err, {what, ": CMD.STOP refused while the self-test is pending"});
  if (stop_at != 0)
    tb_check(stop_cycle == release_cycle + stop_at, $sformatf(
             "%s: test premise, stop written %0d cycles after the release, %0d planned",
             what,
             stop_cycle - release_cycle,
             stop_at
             ));

  // Status reads across the rise of ready_o
  tb_idle(read_delay);
  reads       = 0;
  reads_after = 0;
  wrong_reads = 0;
  ist_turn    = 1'b1;
  while (reads_after < 4) begin
    logic [11:0] addr;
    bit          after;
    addr = ist_turn ? RegIstStatus : RegIrqStatus;
    reg_read(addr, data);
    after = ready_mon_rise != 0 && apb_rsp_cycle >= ready_mon_rise;
    if (ist_turn) want = after ? (32'h1 << IstSelftestDone) | (32'h1 << IstSelftestFail) : 32'h0;
    else want = after ? 32'h1 << IrqDone : 32'h0;
    if (tb_mismatch((data & (ist_turn ? 32'h7F : 32'h7)) != want)) begin
      if (wrong_reads == 0)
        first_wrong = $sformatf(
            "%s 0x%03h in cycle %0d",
            ist_turn ? "IST_STATUS" : "IRQ_STATUS",
            data[9:0],
            apb_rsp_cycle
        );
      wrong_reads++;
    end
    if (ist_turn) ist_cycles.push_back(apb_rsp_cycle);
    else irq_cycles.push_back(apb_rsp_cycle);
    if (after) reads_after++;
    reads++;
    ist_turn = !ist_turn;
    if (cycle > stop_cycle + 400_000) begin
      tb_fatal($sformatf("%s: ready_o did not rise within 400,000 cycles of the stop", what));
      break;
    end
  end
  foreach (ist_cycles[i]) begin
    if (ist_cycles[i] + 1 == ready_mon_rise) spec_ist_before_rise = 1'b1;
    if (ist_cycles[i] == ready_mon_rise) spec_ist_at_rise = 1'b1;
  end
  foreach (irq_cycles[i]) begin
    if (irq_cycles[i] + 1 == ready_mon_rise) spec_irq_before_rise = 1'b1;
    if (irq_cycles[i] == ready_mon_rise) spec_irq_at_rise = 1'b1;
  end
  $display(
      "%s: release in cycle %0d, stop %0d, repair_loaded_o %0d, ready_o %0d, irq_o %0d cycles after it",
      what, release_cycle, stop_cycle - release_cycle, ready_mon_loaded_rise - release_cycle,
      ready_mon_rise - release_cycle, longint'(ready_mon_irq_rise) - longint'(release_cycle));
  if (wrong_reads != 0)
    tb_error($sformatf(
             "%s: %0d of %0d status reads wrong for ready_o rising in cycle %0d, first %s",
             what,
             wrong_reads,
             reads,
             ready_mon_rise,
             first_wrong
             ));

  // Edges of the home-node signals
  tb_check(ready_mon_on, {what, ": test premise, the self-test monitor is off"});
  tb_check(ready_mon_loaded_rise != 0 && ready_mon_rise >= ready_mon_loaded_rise, $sformatf(
           "%s: ready_o rose in cycle %0d, repair_loaded_o in %0d",
           what,
           ready_mon_rise,
           ready_mon_loaded_rise
           ));
  tb_check(ready_mon_irq_rise == ready_mon_rise, $sformatf(
           "%s: irq_o rose in cycle %0d, ready_o in %0d, IRQ_ENABLE.DONE set",
           what,
           ready_mon_irq_rise,
           ready_mon_rise
           ));
  loaded_after = ready_mon_loaded_rise - release_cycle;
  if (untested) begin
    tb_check(stop_cycle + 2 <= ready_mon_loaded_rise, $sformatf(
             "%s: test premise, stop in cycle %0d and repair_loaded_o rose in %0d",
             what,
             stop_cycle,
             ready_mon_loaded_rise
             ));
    tb_check(active_seen == '0, $sformatf(
             "%s: memories tested after a stop before the broadcast: 0x%012h", what, active_seen));
    spec_expect_summary('0, '0, what);
    reg_expect(SpecRegRcStatus, 32'h0, 32'h0101_3F3F, {what, ": RC_STATUS"});
  end
  reg_expect(RegStatus, 32'h6, 32'h7, {what, ": STATUS after the stopped self-test"});
  reg_write(RegIrqEnable, 32'h0);
endtask

function automatic void spec_rise_reads_clear();
  spec_ist_before_rise = 1'b0;
  spec_ist_at_rise     = 1'b0;
  spec_irq_before_rise = 1'b0;
  spec_irq_at_rise     = 1'b0;
endfunction

function automatic void spec_rise_reads_check(input string what);
  tb_check(spec_ist_before_rise && spec_ist_at_rise && spec_irq_before_rise && spec_irq_at_rise,
           $sformatf(
           "%s: test premise, reads before and at the rise: IST_STATUS %0b%0b, IRQ_STATUS %0b%0b",
           what,
           spec_ist_before_rise,
           spec_ist_at_rise,
           spec_irq_before_rise,
           spec_irq_at_rise
           ));
endfunction

// Blank store, stop written as soon as the register block answers. Six
// cases move the first status read by one cycle each, so that both
// registers are read in the cycle before ready_o rises and in that cycle.
task automatic spec_selftest_stop_broadcast_blank();
  longint unsigned loaded_after;
  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");
  fuse_store_clear();
  spec_rise_reads_clear();
  for (int delay = 0; delay < 6; delay++)
    spec_stop_broadcast_case($sformatf("blank store, reads after %0d cycles", delay), 0, delay,
                             1'b1, loaded_after);
  spec_rise_reads_check("blank store");
endtask

// Full store of the C model, so the broadcast is long. The stop comes as
// soon as the register block answers, half way through the broadcast, and
// 4, 3 and 2 cycles before repair_loaded_o rises. The stops 1 and 0 cycles
// before it meet the end of the broadcast, where the self-test may or may
// not start, so only the cycles of the outcome are checked there. Every
// stop is repeated with the first read moved by one to five cycles. A late
// stop leaves too few reads before the rise to reach every cycle, so the
// reads around the rise are counted over the whole test.
task automatic spec_selftest_stop_broadcast_full();
  longint unsigned loaded_after, length;
  int built;
  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");
  fuse_dpi_reset();
  built = fuse_dpi_build_full(3);
  tb_check(built > 0, "C model could not build the full store");
  fuse_store_from_model();
  spec_rise_reads_clear();

  // Early stop, which also gives the length of the broadcast
  for (int delay = 0; delay < 6; delay++) begin
    spec_stop_broadcast_case($sformatf("full store, early stop, reads after %0d cycles", delay), 0,
                             delay, 1'b1, loaded_after);
    if (delay == 0) length = loaded_after;
    tb_check(loaded_after == length, $sformatf(
             "test premise, broadcast of %0d cycles, %0d in the first case", loaded_after, length));
  end
  tb_check(length > 1000, $sformatf(
           "test premise, broadcast of the full store only %0d cycles long", length));

  // Stops later in the broadcast, by cycles before repair_loaded_o rises
  for (int i = 0; i < $size(SpecStopLeads); i++) begin
    longint unsigned stop_at;
    string           what;
    stop_at = SpecStopLeads[i] < 0 ? length / 2 : length - longint'(SpecStopLeads[i]);
    what = SpecStopLeads[i] < 0 ? "full store, stop half way" :
        $sformatf("full store, stop %0d cycles before the end", SpecStopLeads[i]);
    for (int delay = 0; delay < 6; delay++) begin
      spec_stop_broadcast_case($sformatf("%s, reads after %0d cycles", what, delay), stop_at, delay,
                               SpecStopLeads[i] < 0 || SpecStopLeads[i] >= 2, loaded_after);
      tb_check(loaded_after == length, $sformatf(
               "%s: test premise, broadcast of %0d cycles, %0d with the early stop",
               what,
               loaded_after,
               length
               ));
    end

    // The broadcast stays whole when the self-test is stopped
    if (SpecStopLeads[i] == 2) begin
      fuse_broadcast_check(what);
      quiesce(1'b0);
    end
  end
  spec_rise_reads_check("full store");
  $display("full store: broadcast of %0d cycles from the release", length);
endtask

// Dump edges: a dump in repair mode is a test-only run, words left in the
// FIFO after a run stay until the next dump or a core reset, the FIFO never
// holds more than two words and the engine waits for software, a stop ends
// the dump at an element boundary, and a core reset ends a dump in progress
task automatic spec_dump_edges();
  march_cfg_t                cfg;
  logic        [       31:0] data;
  int unsigned               expected;
  bit                        err;
  bit                        covered;
  int                        used;
  logic        [NumMems-1:0] one45;

  one45 = NumMems'(1) << 45;
  wait_loaded();
  march_clear_all();
  march_reset_spares();
  repair_clear_faults();
  spec_program('{SpecElemW0, SpecElemR0Up, SpecElemR0DownLast});
  cfg           = march_default_cfg(AlgoProgram);
  cfg.retention = 0;

  // One stuck cell at address 0: its second record comes from the last read
  repair_stuck(45, 0, 0, 60, 1);
  expected = march_predict(45, cfg, 1'b1);
  tb_check(expected == 2, $sformatf("%0d records predicted for memory 45, 2 expected", expected));
  quiesce(1'b1);
  reg_write(RegCtrl, 32'h112);
  reg_write(RegAlgo, 32'(AlgoProgram));
  reg_write(RegRunopt, 32'h10);
  reg_write(RegRetention, 32'h0);
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegDumpCtrl, (32'd45 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START refused");
  for (int n = 0; n < 400; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  tb_check(data[8:0] == 9'(expected), $sformatf(
           "DUMP_STATUS 0x%03h after a dump left unread, %0d words expected", data[8:0], expected));
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after the dump");
  spec_expect_state(45, StFail, 0, "dump in repair mode");
  spec_expect_summary(one45, one45, "dump in repair mode");
  repair_covered(45, 0, 60, covered, used);
  tb_check(used == 0, $sformatf("%0d spares of memory 45 enabled by a dump in repair mode", used));

  // The next dump empties the FIFO
  apb_write(RegDumpCtrl, (32'd44 << 8) | 32'h1, err);
  tb_check(!err, "second DUMP_CTRL.START refused");
  for (int n = 0; n < 400; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  tb_check(data[8:0] == 9'h0, $sformatf(
           "DUMP_STATUS 0x%03h after a fault-free dump that followed unread words", data[8:0]));
  reg_expect(RegDumpData, 32'h0, 32'hFFFF_FFFF, "DUMP_DATA after the next dump emptied the FIFO");
  spec_expect_summary(NumMems'(1) << 44, '0, "fault-free dump after a dump");
  spec_expect_state(45, StNotRun, 0, "memory 45 after a dump of memory 44");

  // Many records in fast-column complement order over two backgrounds,
  // left unread: two words wait and the engine holds
  repair_clear_faults();
  march_clear_all();
  for (int k = 0; k < 6; k++) repair_stuck(46, 4 + 11 * k, k % ColMux, 9 + 13 * k, 1);
  cfg.fast_col   = 1'b1;
  cfg.complement = 1'b1;
  cfg.bg         = 4'b0011;
  expected       = march_predict(46, cfg, 1'b1);
  tb_check(expected >= 6, $sformatf("only %0d records predicted for memory 46", expected));
  reg_write(RegRunopt, 32'h33);
  apb_write(RegDumpCtrl, (32'd46 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START of memory 46 refused");
  for (int n = 0; n < 60; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    tb_check(data[7:0] <= 2, $sformatf("DUMP_STATUS.LEVEL %0d, the FIFO holds 2", data[7:0]));
  end
  tb_check(data[8:0] == 9'h102, $sformatf(
           "DUMP_STATUS 0x%03h with nothing read, busy with two words expected", data[8:0]));
  begin
    logic            [31:0] words [$];
    longint unsigned        limit;
    limit = cycle + 200_000;
    while (cycle < limit) begin
      reg_read(RegDumpData, data);
      if (data[31]) words.push_back(data);
      reg_read(RegDumpStatus, data);
      tb_check(data[7:0] <= 2, $sformatf("DUMP_STATUS.LEVEL %0d, the FIFO holds 2", data[7:0]));
      if (!data[8] && data[7:0] == 0) break;
    end
    tb_check(words.size() == expected, $sformatf(
             "%0d records read from the dump of memory 46, %0d predicted", words.size(), expected));
    foreach (words[i]) begin
      march_rec_t        want;
      logic       [31:0] exp_word;
      if (i >= int'(expected)) break;
      want = march_pred[46][i];
      exp_word = {
        1'b1,
        1'b0,
        1'(want.test),
        1'(want.multi),
        2'(want.col),
        10'(want.row),
        8'(want.hi),
        8'(want.lo)
      };
      if (tb_mismatch(words[i] !== exp_word)) begin
        tb_error($sformatf(
                 "dump record %0d of memory 46 0x%08h, predicted 0x%08h", i, words[i], exp_word));
        break;
      end
    end
  end
  spec_expect_summary(NumMems'(1) << 46, NumMems'(1) << 46, "held dump of memory 46");

  // Stop while the engine holds in the read-up element: the dump ends at
  // that element's end, the memory is not run, the records are a prefix
  reg_write(RegRunopt, 32'h10);
  cfg.fast_col   = 1'b0;
  cfg.complement = 1'b0;
  cfg.bg         = 4'b0001;
  expected       = march_predict(46, cfg, 1'b1);
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegDumpCtrl, (32'd46 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START before the stop refused");
  for (int n = 0; n < 100; n++) begin
    tb_idle(20);
    reg_read(RegDumpStatus, data);
    if (data[7:0] == 2) break;
  end
  tb_check(data[8:0] == 9'h102, $sformatf("DUMP_STATUS 0x%03h before the stop", data[8:0]));
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused during a dump");
  begin
    int unsigned     got;
    longint unsigned limit;
    got   = 0;
    limit = cycle + 200_000;
    while (cycle < limit) begin
      reg_read(RegDumpData, data);
      if (data[31]) begin
        march_rec_t want;
        if (got < expected) begin
          want = march_pred[46][got];
          tb_check(
              int'(data[25:16]) == want.row && int'(data[27:26]) == want.col &&
                       int'(data[7:0]) == want.lo,
              $sformatf(
              "record %0d after the stop 0x%08h, predicted row %0d col %0d bit %0d",
              got,
              data,
              want.row,
              want.col,
              want.lo
              ));
        end
        got++;
      end
      reg_read(RegDumpStatus, data);
      if (!data[8] && data[7:0] == 0) break;
    end
    tb_check(got < expected, $sformatf(
             "stopped dump gave %0d records, the whole program gives %0d", got, expected));
    tb_check(got >= 2, $sformatf("stopped dump gave only %0d records", got));
  end
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after a stopped dump");
  reg_expect(RegStatus, 32'h80, 32'h81, "STATUS.STOPPED after a stopped dump");
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after a stopped dump");
  spec_expect_state(46, StNotRun, 0, "stopped dump");
  spec_expect_summary('0, '0, "stopped dump");

  // Words left after a run are gone after a core reset
  repair_stuck(45, 0, 0, 60, 1);
  apb_write(RegDumpCtrl, (32'd45 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START before the reset refused");
  for (int n = 0; n < 400; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  tb_check(data[8:0] == 9'h2, $sformatf("DUMP_STATUS 0x%03h before the reset", data[8:0]));
  tb_reset(8);
  tb_swq = 1'b0;
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after a reset with words left");
  reg_expect(RegDumpData, 32'h0, 32'hFFFF_FFFF, "DUMP_DATA after a reset with words left");

  // A core reset ends a dump in progress
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Up, SpecElemR0DownLast});
  quiesce(1'b1);
  reg_write(RegAlgo, 32'(AlgoProgram));
  reg_write(RegRetention, 32'h0);
  apb_write(RegDumpCtrl, (32'd46 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START before the reset in mid-dump refused");
  tb_idle(400);
  reg_expect(RegDumpStatus, 32'h100, 32'h100, "DUMP_STATUS.BUSY before the reset in mid-dump");
  tb_reset(8);
  tb_swq = 1'b0;
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after a reset in mid-dump");
  reg_expect(RegDumpData, 32'h0, 32'hFFFF_FFFF, "DUMP_DATA after a reset in mid-dump");
  wait_loaded();
  reg_expect(RegStatus, 32'h0, 32'h1, "STATUS.BUSY after a reset in mid-dump");
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after the broadcast");
endtask

// In-system test with CTRL.SWQ held, and with a core reset and a TAP reset
// in the middle of the test
task automatic spec_ist_resets();
  logic [NumMems-1:0] g10, g11;
  logic [31:0] status, data;
  bit err, covered;
  int used;
  g10 = repair_group_mask(10);
  g11 = repair_group_mask(11);
  repair_clear_faults();
  repair_stuck(41, 12, 1, 30, 1);
  repair_stuck(45, 20, 2, 9, 1);
  wait_loaded();

  // CTRL.SWQ set and the acknowledge high: the start is taken, and the
  // request stays high after the test because SWQ holds it
  quiesce(1'b1);
  reg_write(RegCtrl, 32'h110);
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'(g10[47:32]));
  reg_write(RegAlgo, 32'(AlgoMarchCm));
  reg_write(RegRunopt, 32'h10);
  reg_write(RegBudget, 32'd8);
  reg_write(RegIrqStatus, 32'hF);
  periph_edges_clear();
  active_seen = '0;
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused with CTRL.SWQ set and the acknowledge high");
  periph_ist_wait(500_000, status);
  fn_forget(g10);
  tb_check(status[6:0] == 7'h08, $sformatf(
           "IST_STATUS 0x%02h with SWQ held, DONE expected", status[6:0]));
  tb_check(pe_qreq_fall == 0 && quiesce_req === 1'b1,
           "quiesce_req_o fell at the end of the test with CTRL.SWQ set");
  tb_check(active_seen == g10, $sformatf("memories tested 0x%012h", active_seen));
  spec_expect_state(41, StRepaired, 1, "in-system test with SWQ held");
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after the test with SWQ held");
  quiesce(1'b0);
  tb_check(quiesce_req === 1'b0, "quiesce_req_o high after CTRL.SWQ was cleared");

  // Core reset once group 10 is done: the request falls with the reset, and
  // after the release the test and its soft repairs are gone
  tb_reset(8);
  tb_swq = 1'b0;
  wait_loaded();
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'(g10[47:32] | g11[47:32]));
  reg_write(RegBudget, 32'd4);
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused before the core reset");
  forever begin
    tb_idle(50);
    reg_read(RegDone1, data);
    if (data[11:8] == 4'hF) break;
    if (tb_mismatch(data[15:12] != 0 || cycle > 3_000_000)) begin
      tb_error($sformatf("DONE1 0x%04h while waiting for group 10", data[15:0]));
      break;
    end
  end
  tb_check(quiesce_req === 1'b1, "quiesce_req_o low in the in-system test");
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  #0.2;
  tb_check(quiesce_req === 1'b0, "quiesce_req_o still high as the core reset is asserted");
  repeat (8) @(posedge clk);
  @(negedge clk);
  #0.3;
  rst_n = 1'b1;
  fn_forget(g10 | g11);
  reg_expect(RegIstStatus, 32'h0, 32'h7F, "IST_STATUS after a reset in the test");
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after a reset in the test");
  wait_loaded();
  reg_expect(RegStatus, 32'h0, 32'h9, "STATUS.BUSY and QREQ after a reset in the test");
  spec_expect_summary('0, '0, "reset in the in-system test");
  quiesce(1'b1);
  repair_covered(41, 12, 30, covered, used);
  tb_check(used == 0, $sformatf("%0d soft repairs of memory 41 kept through a core reset", used));
  quiesce(1'b0);

  // TAP reset in the middle of a test leaves it alone
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'(g10[47:32]));
  reg_write(RegBudget, 32'd8);
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused before the TAP reset");
  tb_idle(1500);
  trst_n = 1'b0;
  tb_idle(200);
  trst_n = 1'b1;
  periph_ist_wait(500_000, status);
  fn_forget(g10);
  tb_check(status[6:0] == 7'h08, $sformatf(
           "IST_STATUS 0x%02h after a TAP reset in the test, DONE expected", status[6:0]));
  spec_expect_state(41, StRepaired, 1, "in-system test with a TAP reset");
  tb_check(quiesce_req === 1'b0, "quiesce_req_o high after the test");
endtask

// REP_SEL and REP_STATUS at the edges of the spare space: absent spares,
// the written record read back, and the result fields cleared by the next
task automatic spec_rep_status_edges();
  abr_rep_rec_t        absent [5];
  logic         [31:0] status;
  wait_loaded();
  quiesce(1'b1);
  repair_write_record(repair_rec(RepComCol, 4, 1, 2, 66), status);
  tb_check(status[1:0] == 2'b00, $sformatf("common column record refused, REP_STATUS 0x%08h", status
           ));
  repair_query(repair_rec(RepComCol, 4, 1, 0, 0), status);
  tb_check(status[24:16] == 66 && status[6:2] == 5'b0_1011, $sformatf(
           "query of common column 1 of group 4, REP_STATUS 0x%08h", status));
  reg_expect(RegRepSel, 32'(repair_rec(RepComCol, 4, 1, 0, 0)), 32'hFFFF_FFFF, "REP_SEL read back");

  absent = '{
      repair_rec(RepLocCol, 17, 1, 0, 0),
      repair_rec(RepGlbRow, 8, 0, 0, 0),
      repair_rec(RepComCol, 11, 1, 0, 0),
      repair_rec(RepLocRow, 48, 0, 0, 0),
      repair_rec(RepLocRow, 63, 1, 0, 0)
  };
  foreach (absent[i]) begin
    // An enabled spare first, so stale fields would show
    repair_query(repair_rec(RepComCol, 4, 1, 0, 0), status);
    repair_query(absent[i], status);
    tb_check(status[24:0] == 25'h0, $sformatf(
             "query of absent spare 0x%05h: REP_STATUS 0x%08h, all zero expected", absent[i], status
             ));
  end

  // A refused write then a query: the query clears REFUSED
  repair_write_record(repair_rec(RepComCol, 4, 1, 1, 12), status);
  tb_check(status[1], $sformatf("second write of common column 1 not refused, 0x%08h", status));
  repair_query(repair_rec(RepGlbRow, 4, 0, 0, 0), status);
  tb_check(status[3:0] == 4'b0100, $sformatf(
           "query of free global row 0 after a refused write, REP_STATUS 0x%08h", status));
  reg_write(RegIrqStatus, 32'hF);
  quiesce(1'b0);
endtask

// Stop during a retention pause ends the run at once and starts no further
// element. Stop during the last element lets the group end normally, and
// the next group is not launched.
task automatic spec_stop_pause_last();
  logic [NumMems-1:0] g10, g11;
  longint unsigned base40, base44, frozen, stop_cycle;
  logic       [31:0] data;
  bit                err;
  march_cfg_t        cfg;
  int                predicted;
  g10 = repair_group_mask(10);
  g11 = repair_group_mask(11);
  repair_clear_faults();
  wait_loaded();

  // Stop in the pause after element 0 of the retention program
  base44 = abr_dpi_access_count(44);
  reg_write(RegRetention, 32'd20000);
  spec_start(g10 | g11, ModeTest, 1, 4, AlgoRetention);
  spec_wait_accesses(40, spec_pass_accesses(40, 1'b1, 1), "retention element 0");
  frozen = abr_dpi_access_count(40);
  tb_idle(100);
  tb_check(abr_dpi_access_count(40) == frozen, $sformatf(
           "memory 40 accessed %0d times in the first 100 cycles of a 20,000-cycle pause",
           abr_dpi_access_count(
               40
           ) - frozen
           ));
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused in a pause");
  stop_cycle = apb_rsp_cycle;
  forever begin
    reg_read(RegStatus, data);
    if (!data[StatusBusy] || cycle > stop_cycle + 5000) break;
  end
  tb_check(!data[StatusBusy] && cycle < stop_cycle + 300, $sformatf(
           "run still busy %0d cycles after a stop in a 20,000-cycle pause", cycle - stop_cycle));
  tb_check(
      abr_dpi_access_count(40) == frozen, $sformatf(
      "memory 40 accessed %0d times after a stop in the pause", abr_dpi_access_count(40) - frozen));
  tb_check(abr_dpi_access_count(44) == base44, "group 11 tested after a stop in a pause");
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after a stop in a pause");
  reg_expect(RegStatus, 32'h80, 32'h81, "STATUS.STOPPED after a stop in a pause");
  spec_expect_summary('0, '0, "stop in a pause");
  for (int m = 40; m < 48; m++) spec_expect_state(m, StNotRun, 0, "stop in a pause");
  reg_write(RegRetention, 32'h1000);
  fn_forget(g10 | g11);

  // Stop in the last element of March C-
  repair_stuck(41, 60, 3, 5, 1);
  march_reset_spares();
  march_program.delete();
  cfg       = march_default_cfg(AlgoMarchCm);
  predicted = march_predict(41, cfg, 1'b1);
  base40    = abr_dpi_access_count(40);
  base44    = abr_dpi_access_count(44);
  spec_start(g10 | g11, ModeTest, 1, 4, AlgoMarchCm);
  while (abr_dpi_access_count(40) - base40 < 9 * (TrkRows + 2) * ColMux + 40) @(posedge clk);
  tb_check(abr_dpi_access_count(40) - base40 < (TrkRows + 2) * ColMux * 10,
           "March C- of group 10 over before the stop");
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused in the last element");
  spec_wait_done(200_000);
  fn_forget(g10 | g11);
  tb_check(abr_dpi_access_count(40) - base40 == (TrkRows + 2) * ColMux * 10, $sformatf(
           "memory 40 accessed %0d times, the whole March C- is %0d",
           abr_dpi_access_count(
               40
           ) - base40,
           (TrkRows + 2) * ColMux * 10
           ));
  tb_check(abr_dpi_access_count(44) == base44, "group 11 launched after a stop");
  begin
    int got;
    got = 0;
    foreach (rec_log[i]) if (!rec_log[i].rec.report && rec_log[i].rec.mem == 41) got++;
    tb_check(
        got == predicted, $sformatf(
        "%0d records of memory 41 after a stop in the last element, %0d predicted", got, predicted
        ));
  end
  // The program ends normally, but the run is a stopped run: the group is
  // left not run, with no DONE or FAIL bit
  begin
    logic [NumMems-1:0] done, fail;
    abr_mem_info_t info41;
    run_summary(done, fail);
    mem_status(41, info41);
    tb_check(done == '0 && fail == '0 && info41.state == StNotRun, $sformatf(
             "stop in the last element: DONE 0x%012h FAIL 0x%012h, memory 41 state %0d, expected not run",
             done,
             fail,
             info41.state
             ));
    tb_info($sformatf("stop in the last element: DONE 0x%012h", done));
  end
  for (int m = 44; m < 48; m++) spec_expect_state(m, StNotRun, 0, "stop in the last element");
  quiesce(1'b0);
endtask

// Run settings written during a run change only the next run; BUDGET aside
task automatic spec_settings_sampled();
  logic [NumMems-1:0] g10, g11;
  longint unsigned base41, base44;
  bit covered, err;
  int used;
  g10 = repair_group_mask(10);
  g11 = repair_group_mask(11);
  repair_clear_faults();
  repair_stuck(41, 12, 1, 30, 1);
  repair_stuck(45, 20, 2, 9, 1);
  wait_loaded();
  base41 = abr_dpi_access_count(41);
  base44 = abr_dpi_access_count(44);
  spec_start(g10, ModeTest, 1, 8, AlgoMarchCm);
  tb_idle(200);
  reg_write(RegCtrl, 32'h112);
  reg_write(RegMemEn0, 32'hFFFF_FFFF);
  reg_write(RegMemEn1, 32'hFFFF);
  reg_write(RegAlgo, 32'(AlgoMarchSs));
  reg_write(RegRunopt, 32'h33);
  spec_wait_done(200_000);
  fn_forget(g10);
  spec_expect_summary(g10, NumMems'(1) << 41, "run with settings changed in mid-run");
  spec_expect_state(41, StFail, 0, "run with settings changed in mid-run");
  tb_check(abr_dpi_access_count(41) - base41 == (TrkRows + 2) * ColMux * 10, $sformatf(
           "memory 41 accessed %0d times, one March C- pass is %0d",
           abr_dpi_access_count(
               41
           ) - base41,
           (TrkRows + 2) * ColMux * 10
           ));
  tb_check(abr_dpi_access_count(44) == base44, "memory 44 tested by a run that did not enable it");
  repair_covered(41, 12, 30, covered, used);
  tb_check(used == 0, $sformatf("%0d spares of memory 41 enabled by a test-only run", used));

  // The next run takes them: repair mode, March SS over two backgrounds
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'(g11[47:32]));
  reg_write(RegIrqStatus, 32'hF);
  base44 = abr_dpi_access_count(44);
  run_start(err);
  tb_check(!err, "second start refused");
  spec_wait_done(500_000);
  fn_forget(g11);
  spec_expect_summary(g11, '0, "run with the new settings");
  spec_expect_state(45, StRepaired, 1, "run with the new settings");
  tb_check(abr_dpi_access_count(44
           ) - base44 inside {(TrkRows + 2) * ColMux * 22 * 2,
                              (TrkRows + 2) * ColMux * 22 * 2 + TrkRows * ColMux * 22 * 2},
           $sformatf(
           "memory 44 accessed %0d times, March SS over two backgrounds expected",
           abr_dpi_access_count(
               44
           ) - base44
           ));
  quiesce(1'b0);
endtask


// Functional port of a memory under test reads zero, a memory outside the
// run serves normally, and read data holds until the next read
task automatic spec_fn_during_run();
  logic [MaxLogBits-1:0] seen, first, second;
  logic [NumMems-1:0] g10;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  tb_dpi_mem_fill(41, 1, 5);
  first  = fn_random_word(44);
  second = ~first & mem_mask(44);
  spec_start(g10, ModeTest, 1, 8, AlgoMarchCm);
  tb_idle(300);
  for (int n = 0; n < 8; n++) begin
    fn_access(41, 1'b0, 4 * n + 1, '0, seen);
    tb_check(seen == '0, $sformatf(
             "functional read of memory 41 under test returned 0x%0h, zero expected", seen));
  end
  fn_access(44, 1'b1, 37, first, seen);
  fn_access(44, 1'b0, 37, '0, seen);
  tb_check(seen == first, $sformatf(
           "memory 44 outside the run read 0x%0h, written 0x%0h", seen, first));
  spec_wait_done(200_000);
  fn_forget(g10);
  spec_expect_summary(g10, '0, "functional run");

  // Read data holds across a write and idle cycles
  quiesce(1'b0);
  fn_access(44, 1'b0, 37, '0, seen);
  tb_check(seen == first, $sformatf("memory 44 read 0x%0h after the run, 0x%0h written", seen, first
           ));
  fn_access(44, 1'b1, 37, second, seen);
  tb_check(seen == first, $sformatf(
           "read data 0x%0h after a write, the last read gave 0x%0h", seen, first));
  tb_idle(5);
  tb_check(fn_rdata(44) == first, "read data changed without a read");
  fn_access(44, 1'b0, 37, '0, seen);
  tb_check(seen == second, $sformatf("memory 44 read 0x%0h, 0x%0h written", seen, second));
endtask

// Fuse store with exactly three words left: a one-record insertion fits
// exactly (start + L = 128), APPEND reaches 128, the next command finds the
// store full, and power-up decodes the last insertion
task automatic spec_fuse_exact_fit();
  abr_rep_rec_t        fill   [$];
  logic         [31:0] status;
  int pos, len;
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
  pos = 0;
  for (int part = 0; part < 2; part++) begin
    int target_len;
    target_len = (part == 0) ? 100 : FuseWords - 3 - 100;
    fill.delete();
    forever begin
      fill.push_back(repair_rec(
                     RepGlbRow,
                     fill.size() % NumTagGroups,
                     (fill.size() / 8) % 2,
                     0,
                     (fill.size() * 7) % TagRows
                     ));
      len = fuse_encode(fill);
      if (len > target_len || fill.size() > 255) begin
        void'(fill.pop_back());
        len = fuse_encode(fill);
        break;
      end
    end
    for (int i = 0; i < len; i++) fuse_dpi_poke(pos + i, fuse_dpi_enc_word(i));
    pos += len;
  end
  fuse_store_from_model();
  fuse_powerup_check("store with three words left");
  tb_check(fuse_dpi_append() == FuseWords - 3, $sformatf(
           "C model append %0d, 125 expected", fuse_dpi_append()));
  quiesce(1'b1);
  fuse_set_pulse(FuseTestPulse);

  fuse_soft(repair_rec(RepLocRow, 40, 0, 0, 5));
  fuse_program_check("insertion of exactly three words");
  reg_read(RegFuseStatus, status);
  tb_check(!status[FuseStFull] && !status[FuseStVerifyFail] && fuse_status_append(status) == 128,
           $sformatf("FUSE_STATUS 0x%08h after an insertion that fits exactly", status));
  tb_check(fuse_log_addr.size() == 0, "strobes left in the log after the marked check");

  fuse_soft(repair_rec(RepLocRow, 41, 0, 0, 6));
  fuse_program_check("insertion into a full store");
  reg_read(RegFuseStatus, status);
  tb_check(status[FuseStFull] && fuse_status_append(status) == 128, $sformatf(
           "FUSE_STATUS 0x%08h after a command into a store with no word left", status));
  tb_check(fuse_log_addr.size() == 0, $sformatf(
           "%0d strobes into a store with no word left", fuse_log_addr.size()));

  fuse_powerup_check("power-up of a store filled to word 127");
  reg_read(RegFuseStatus, status);
  tb_check(fuse_status_append(status) == 128, $sformatf(
           "FUSE_STATUS.APPEND %0d after the power-up of a full store", fuse_status_append(status)
           ));
  quiesce(1'b1);
  begin
    logic [31:0] rep;
    repair_query(repair_rec(RepLocRow, 40, 0, 0, 0), rep);
    tb_check(rep[6:2] == 5'b1_0011 && rep[24:16] == 5, $sformatf(
             "local row 0 of memory 40 from word 125 not fused at row 5, REP_STATUS 0x%08h", rep));
    repair_query(repair_rec(RepLocRow, 41, 0, 0, 0), rep);
    tb_check(rep[3:2] == 2'b01, $sformatf(
             "local row 0 of memory 41 enabled after a power-up, REP_STATUS 0x%08h", rep));
  end
  quiesce(1'b0);
endtask

// Four lanes: four groups at once under a budget of 16, three under 12,
// with repairs on every data-buffer and tracker group at once
task automatic spec_lanes_four();
  logic [NumMems-1:0] mems;
  mems = repair_group_mask(8) | repair_group_mask(9) | repair_group_mask(10) |
      repair_group_mask(11);
  reg_expect(RegFeature, 32'h003C_30F4, 32'hFFFF_FFFF, "FEATURE of the four-lane build");
  void'($urandom(31));
  repair_clear_faults();
  for (int m = FirstDbufMem; m < NumMems; m++) repair_random_faults(m);
  tb_check((repair_faulty & repair_group_mask(8)) != 0 && (repair_faulty & repair_group_mask(11
           )) != 0, "faults missing from a group");
  wait_loaded();
  active_limit = 16;
  spec_start(mems, ModeRepair, 1, 16, AlgoMarchCm);
  spec_wait_done(1_000_000);
  active_limit = 0;
  fn_forget(mems);
  tb_check(active_max == 16, $sformatf("budget 16: at most %0d memories active", active_max));
  repair_expect_repaired(mems, "four lanes");
  repair_check_records(mems, "four lanes");
  repair_check_spares(mems, "four lanes");
  repair_traffic(mems, 1500, "four lanes");

  spec_program('{SpecElemW0, SpecElemR0Last});
  active_limit = 12;
  spec_start(mems, ModeTest, 1, 12, AlgoProgram);
  spec_wait_done(200_000);
  active_limit = 0;
  fn_forget(mems);
  tb_check(active_max == 12, $sformatf("budget 12: at most %0d memories active", active_max));
  spec_expect_summary(mems, '0, "four lanes, budget 12");
  quiesce(1'b0);
endtask

// Every command that a busy run refuses, with the cause named in what
task automatic spec_refuse_all(input string what);
  logic [31:0] data;
  bit          err;
  reg_read(RegStatus, data);
  tb_check(data[StatusBusy] && !data[StatusOpen], $sformatf(
           "%s: STATUS 0x%02h, BUSY without OPEN expected", what, data[7:0]));
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, {what, ": CMD.START accepted"});
  apb_write(RegDumpCtrl, (32'd40 << 8) | 32'h1, err);
  tb_check(err, {what, ": DUMP_CTRL.START accepted"});
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(err, {what, ": IST_CTRL.START accepted"});
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(err, {what, ": CHAIN_CTRL.READ accepted"});
  apb_write(RegRepWr, 32'(repair_rec(RepLocRow, 40, 0, 0, 3)), err);
  tb_check(err, {what, ": REP_WR accepted"});
  apb_write(RegRepSel, 32'(repair_rec(RepLocRow, 40, 0, 0, 0)), err);
  tb_check(err, {what, ": REP_SEL accepted"});
  apb_write(RegUcData, 32'h0, err);
  tb_check(err, {what, ": UC_DATA write accepted"});
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, {what, ": FUSE_CTRL.PROGRAM accepted"});
  reg_expect(RegFuseStatus, 32'h10, 32'h11, {what, ": FUSE_STATUS.REFUSED without BUSY"});
  reg_expect(RegChainStatus, 32'h0, 32'h1, {what, ": CHAIN_STATUS.BUSY"});
endtask

// Commands refused during a dump, an in-system test waiting for the
// acknowledge and an in-system test running, and nothing programmed
task automatic spec_busy_kinds();
  logic [       31:0] data;
  logic [NumMems-1:0] g10;
  bit                 err;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  reg_write(RegUcAddr, 32'h2);
  reg_write(RegUcData, 32'h00_4009);
  reg_write(RegAlgo, 32'(AlgoMarchCm));
  reg_write(RegRunopt, 32'h10);

  // Dump
  apb_write(RegDumpCtrl, (32'd46 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START refused");
  tb_idle(20);
  reg_expect(RegDumpStatus, 32'h100, 32'h100, "DUMP_STATUS.BUSY");
  spec_refuse_all("dump");
  for (int n = 0; n < 400; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  tb_check(!data[8], "dump did not end");

  // In-system test waiting for the acknowledge
  quiesce(1'b0);
  hn_ack_enable = 1'b0;
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'(g10[47:32]));
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused");
  tb_idle(20);
  reg_expect(RegIstStatus, 32'h1, 32'h1, "IST_STATUS.BUSY while waiting");
  spec_refuse_all("in-system test waiting");
  apb_write(RegCmd, 32'h2, err);
  periph_ist_wait(20_000, data);
  tb_check(data[6:0] == 7'h20, $sformatf("IST_STATUS 0x%02h after a stop while waiting", data[6:0]
           ));
  hn_ack_enable = 1'b1;
  tb_idle(20);

  // In-system test running
  active_seen = '0;
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "second IST_CTRL.START refused");
  for (int n = 0; n < 200 && active_seen == '0; n++) tb_idle(10);
  tb_check(active_seen != '0, "in-system test never started its run");
  spec_refuse_all("in-system test running");
  periph_ist_wait(200_000, data);
  fn_forget(g10);
  tb_check(data[6:0] == 7'h08, $sformatf("IST_STATUS 0x%02h after the test", data[6:0]));
  tb_check(fuse_pulses == 0, $sformatf("%0d fuse words programmed", fuse_pulses));
  reg_write(RegUcAddr, 32'h2);
  reg_expect(RegUcData, 32'h00_4009, 32'hFFFF_FFFF, "UC_DATA after refused writes");
endtask

// FUSE_CTRL.PROGRAM needs no quiesce: with the home node released and
// running, the command is taken, programs and marks the spare, and the home
// node's data stays correct
task automatic spec_fuse_prog_unquiesced();
  logic [31:0] data;
  fuse_dpi_reset();
  fuse_dpi_spare_clear();
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  fuse_soft(repair_rec(RepLocRow, 45, 1, 0, 33));
  fuse_soft(repair_rec(RepComCol, 2, 0, 1, 70));
  quiesce(1'b0);
  reg_read(RegStatus, data);
  tb_check(data[StatusReady] && !data[StatusOpen] && !data[StatusQack], $sformatf(
           "STATUS 0x%02h, home node released without quiesce expected", data[7:0]));
  fuse_set_pulse(FuseTestPulse);
  fn_clear_stats();
  fn_rate   = 60;
  fn_enable = 1'b1;
  fuse_program_check("program with the home node running");
  fn_enable = 1'b0;
  tb_idle(4);
  tb_check(fn_min_checked('1) > 0, "no functional read checked while programming");
  fuse_check_spares("program with the home node running");
  fuse_powerup_check("power-up after programming with the home node running");
endtask

// POWERUP_CYCLES counts the broadcast after a reset only: a readout and an
// abandoned load, which broadcasts the store again, leave it unchanged
task automatic spec_powerup_cycles_chain();
  logic [31:0] cycles_reset, cycles_later, status;
  logic            [31:0] image [ChainWords];
  longint unsigned        start;
  wait_loaded();
  reg_read(RegPowerupCycles, cycles_reset);
  tb_check(cycles_reset[15:0] != 0, "POWERUP_CYCLES zero after the power-up");
  quiesce(1'b1);
  chain_readout("readout");
  reg_expect(RegPowerupCycles, cycles_reset, 32'hFFFF_FFFF, "POWERUP_CYCLES after a readout");
  for (int i = 0; i < ChainWords; i++) image[i] = '0;
  chain_load_words(image, 5, "abandoned load");
  start = cycle;
  forever begin
    tb_idle(200);
    reg_read(RegChainStatus, status);
    if (!status[ChainStBusy] || cycle - start > 20_000) break;
  end
  tb_check(status[2:0] == 3'b010, $sformatf("CHAIN_STATUS 0x%08h after an abandoned load", status));
  wait_loaded();
  reg_read(RegPowerupCycles, cycles_later);
  tb_check(cycles_later == cycles_reset, $sformatf(
           "POWERUP_CYCLES %0d after the broadcast of an abandoned load, %0d after the reset",
           cycles_later,
           cycles_reset
           ));
  reg_expect(RegStatus, 32'h2, 32'h3, "STATUS.LOADED after the broadcast again");
  quiesce(1'b0);
endtask

// Tag group 5 with two repair passes. The test pass fills both local rows
// of block 0, and after it a row with four bad bits appears in block 0. The
// second pass analyzes block 0 alone, so no global row may be given and the
// block ends unrepairable, while the whole group's first pass used local rows.
task automatic spec_tag_pass2_no_global();
  logic          [NumMems-1:0] mems;
  logic          [       31:0] status;
  abr_mem_info_t               info;
  int                          local_rows[$];
  mems = repair_group_mask(5);
  repair_clear_faults();
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  for (int k = 0; k < 4; k++) begin
    repair_stuck(20, 10, 1, 3 + 17 * k, 1);
    repair_stuck(20, 11, 2, 5 + 19 * k, 1);
  end
  spec_start(mems, ModeRepair, 2, 8, AlgoProgram);
  spec_wait_accesses(20, spec_pass_accesses(20, 1'b1, 2), "tag test pass");
  for (int k = 0; k < 4; k++) repair_stuck(20, 300, 1, 7 + 20 * k, 1);
  spec_wait_done(500_000);
  fn_forget(mems);

  quiesce(1'b1);
  for (int spare = 0; spare < 2; spare++) begin
    repair_query(repair_rec(RepLocRow, 20, spare, 0, 0), status);
    if (status[3:2] == 2'b11) local_rows.push_back(int'(status[24:16]));
    repair_query(repair_rec(RepGlbRow, 5, spare, 0, 0), status);
    tb_check(status[3:2] == 2'b01, $sformatf(
             "global row %0d of group 5 enabled by a pass that analyzed block 0 alone, REP_STATUS 0x%08h",
             spare,
             status
             ));
  end
  tb_check(local_rows.size() == 2 && 10 inside {local_rows} && 11 inside {local_rows}, $sformatf(
           "local rows of memory 20 serve %p, rows 10 and 11 expected", local_rows));
  mem_status(20, info);
  tb_check(info.state inside {StUnrepair, StRetestFail}, $sformatf(
           "memory 20 state %0d after a retest failure no local spare can take", info.state));
  for (int m = 21; m < 24; m++) spec_expect_state(m, StPass, 0, "blocks 1 to 3");
  spec_expect_summary(mems, NumMems'(1) << 20, "tag group with a second pass");
  quiesce(1'b0);
endtask

// Dump records of a data buffer and a tag bank: wide bit positions, spare
// rows, spare column slots and multi-bit words, against the prediction
task automatic spec_dump_wide();
  march_cfg_t        cfg;
  logic       [31:0] data;
  bit                err;
  int                mems [2] = '{33, 7};
  wait_loaded();
  march_clear_all();
  march_reset_spares();
  repair_clear_faults();
  spec_program('{SpecElemW0, SpecElemR0Last});
  cfg           = march_default_cfg(AlgoProgram);
  cfg.retention = 0;
  repair_stuck(33, DbufRows + 1, 2, DbufBits + 1, 1);
  repair_stuck(33, 7, 0, 140, 1);
  repair_stuck(33, 7, 0, 141, 1);
  repair_stuck(33, 7, 0, 143, 1);
  repair_stuck(33, 100, 3, 0, 1);
  repair_stuck(7, TagRows + 3, 1, TagBits + 2, 1);
  repair_stuck(7, TagRows + 2, 3, 79, 1);
  repair_stuck(7, 511, 0, 80, 1);
  repair_stuck(7, 300, 2, 1, 1);
  repair_stuck(7, 300, 2, 78, 1);
  quiesce(1'b1);
  reg_write(RegAlgo, 32'(AlgoProgram));
  reg_write(RegRunopt, 32'h10);
  foreach (mems[k]) begin
    int unsigned            expected;
    logic            [31:0] words    [$];
    longint unsigned        limit;
    expected = march_predict(mems[k], cfg, 1'b1);
    tb_check(expected >= 3, $sformatf("only %0d records predicted for memory %0d", expected, mems[k]
             ));
    apb_write(RegDumpCtrl, (32'(mems[k]) << 8) | 32'h1, err);
    tb_check(!err, $sformatf("DUMP_CTRL.START of memory %0d refused", mems[k]));
    limit = cycle + 400_000;
    while (cycle < limit) begin
      tb_idle(20);
      reg_read(RegDumpData, data);
      if (data[31]) words.push_back(data);
      reg_read(RegDumpStatus, data);
      if (!data[8] && data[7:0] == 0) break;
    end
    tb_check(words.size() == expected, $sformatf(
             "memory %0d: %0d dump records, %0d predicted", mems[k], words.size(), expected));
    foreach (words[i]) begin
      march_rec_t        want;
      logic       [31:0] exp_word;
      if (i >= int'(expected)) break;
      want = march_pred[mems[k]][i];
      exp_word = {
        1'b1,
        1'b0,
        1'(want.test),
        1'(want.multi),
        2'(want.col),
        10'(want.row),
        8'(want.hi),
        8'(want.lo)
      };
      tb_check(words[i] === exp_word, $sformatf(
               "memory %0d dump record %0d 0x%08h, predicted 0x%08h", mems[k], i, words[i], exp_word
               ));
    end
    spec_expect_state(mems[k], StFail, 0, $sformatf("dump of memory %0d", mems[k]));
  end
  quiesce(1'b0);
endtask

// FUSE_PULSE at its smallest values: strobes of one and two cycles with the
// strobe low between words, every word against the C model
task automatic spec_fuse_pulse_edges();
  abr_rep_rec_t recs[$];
  fuse_start("pulse edges");
  quiesce(1'b1);
  for (int round = 0; round < 2; round++) begin
    fuse_set_pulse(round + 1);
    recs.delete();
    for (int k = 0; k < 6; k++)
    recs.push_back(repair_rec(RepLocRow, 8 * k + round, round, 0, 3 + 9 * k));
    recs.push_back(repair_rec(RepComCol, round, 1, 2, 60 + round));
    fuse_soft_set(recs);
    fuse_program_check($sformatf("FUSE_PULSE %0d", round + 1));
  end
  fuse_powerup_check("power-up after short strobes");
endtask

// CMD.STOP swept cycle by cycle across the end of group 10 and the launch of
// group 11. Whatever the cycle, the run ends stopped, group 11 either never
// touches its arrays or ends after its first element, and it is not run.
task automatic spec_stop_launch_sweep();
  logic [NumMems-1:0] g10, g11;
  longint unsigned start, end40, first44, base40, base44;
  int step;
  bit err;
  g10 = repair_group_mask(10);
  g11 = repair_group_mask(11);
  repair_clear_faults();
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});

  // Reference run: last access of group 10 and first of group 11
  base40 = abr_dpi_access_count(40);
  base44 = abr_dpi_access_count(44);
  spec_start(g10 | g11, ModeTest, 1, 4, AlgoProgram);
  start   = apb_rsp_cycle;
  end40   = 0;
  first44 = 0;
  while (first44 == 0 && cycle < start + 20_000) begin
    @(posedge clk);
    if (abr_dpi_access_count(40) != base40) begin
      base40 = abr_dpi_access_count(40);
      end40  = cycle;
    end
    if (abr_dpi_access_count(44) != base44) first44 = cycle;
  end
  spec_wait_done(100_000);
  fn_forget(g10 | g11);
  tb_check(end40 != 0 && first44 > end40, $sformatf(
           "reference run: group 10 last access at %0d, group 11 first at %0d", end40, first44));
  tb_info($sformatf(
          "reference: start %0d, group 10 ends %0d, group 11 starts %0d", start, end40, first44));

  step = 1 + int'(first44 - end40) / 32;
  for (int offset = -8; offset <= int'(first44 - end40) + 8; offset += step) begin
    string                  what;
    logic            [31:0] data;
    longint unsigned        when;
    what   = $sformatf("stop at offset %0d", offset);
    base44 = abr_dpi_access_count(44);
    spec_start(g10 | g11, ModeTest, 1, 4, AlgoProgram);
    when = apb_rsp_cycle + (end40 - start) + longint'(offset);
    while (cycle + 2 < when) @(posedge clk);
    apb_write(RegCmd, 32'h2, err);
    tb_check(!err, {what, ": CMD.STOP refused"});
    spec_wait_done(100_000);
    fn_forget(g10 | g11);
    reg_read(RegStatus, data);
    tb_check(data[StatusStopped] && !data[StatusBusy], $sformatf(
             "%s: STATUS 0x%02h, a stopped idle run expected", what, data[7:0]));
    tb_check(abr_dpi_access_count(44) - base44 inside {0, (TrkRows + 2) * ColMux}, $sformatf(
             "%s: memory 44 accessed %0d times, none or its first element expected",
             what,
             abr_dpi_access_count(
                 44
             ) - base44
             ));
    for (int m = 44; m < 48; m++) spec_expect_state(m, StNotRun, 0, what);
    reg_read(RegDone1, data);
    tb_check(data[15:12] == 0, $sformatf("%s: DONE1 0x%04h, group 11 done", what, data[15:0]));
    reg_write(RegIrqStatus, 32'hF);
  end
  quiesce(1'b0);
endtask

// Early verdict in one block of a tag group: a block of the same analysis
// with a repairable failure also ends unrepairable, EARLY only on the first,
// and nothing of the group is enabled. A data buffer with the same pair of
// memories repairs the second one on its own. In analyze and repair mode.
task automatic spec_tag_early_group();
  logic [NumMems-1:0] mems;
  logic [       31:0] status;
  mems = repair_group_mask(6) | repair_group_mask(8);
  repair_clear_faults();
  for (int r = 0; r < BitmapDepth + 2; r++) begin
    repair_stuck(24, 30 + 7 * r, r % ColMux, 3 + 9 * r, 1);
    repair_stuck(32, 10 + 7 * r, r % ColMux, 3 + 17 * r, 1);
  end
  repair_stuck(25, 40, 1, 7, 1);
  repair_stuck(33, 40, 1, 7, 1);
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  for (int mode = 1; mode <= 2; mode++) begin
    string         what;
    abr_mem_info_t info;
    what = (mode == 2) ? "repair mode" : "analyze mode";
    spec_start(mems, abr_mode_e'(mode), 1, 8, AlgoProgram);
    spec_wait_done(200_000);
    fn_forget(mems);
    mem_status(24, info);
    tb_check(info.state == StUnrepair && info.early, $sformatf(
             "%s: memory 24 state %0d EARLY %0d, early unrepairable expected",
             what,
             info.state,
             info.early
             ));
    mem_status(25, info);
    tb_check(info.state == StUnrepair && !info.early, $sformatf(
             "%s: memory 25 state %0d EARLY %0d, unrepairable without EARLY expected",
             what,
             info.state,
             info.early
             ));
    spec_expect_state(26, StPass, 0, what);
    spec_expect_state(27, StPass, 0, what);
    mem_status(32, info);
    tb_check(info.state == StUnrepair && info.early, $sformatf(
             "%s: memory 32 state %0d EARLY %0d", what, info.state, info.early));
    spec_expect_state(33, mode == 2 ? StRepaired : StRepairable, mode == 2 ? 1 : -1, what);
    spec_expect_summary(
        mems,
        (NumMems'(3) << 24) | (NumMems'(1) << 32) | (mode == 2 ? NumMems'(0) : NumMems'(1) << 33),
        what);
    reg_expect(RegIrqStatus, 32'h5, 32'h5, {what, ": IRQ_STATUS.DONE and UNREP"});
    foreach (rec_log[i])
    if (tb_mismatch(!rec_log[i].rec.report && !rec_log[i].rec.test && rec_log[i].rec.mem < 28))
      tb_error($sformatf("%s: retest record of memory %0d", what, rec_log[i].rec.mem));
    for (int spare = 0; spare < 2; spare++) begin
      repair_query(repair_rec(RepGlbRow, 6, spare, 0, 0), status);
      tb_check(status[3:2] == 2'b01, $sformatf(
               "%s: global row %0d of group 6 enabled, REP_STATUS 0x%08h", what, spare, status));
      repair_query(repair_rec(RepComCol, 6, spare, 0, 0), status);
      tb_check(status[3:2] == 2'b01, $sformatf(
               "%s: common column %0d of group 6 enabled, REP_STATUS 0x%08h", what, spare, status));
      for (int m = 24; m < 28; m++) begin
        repair_query(repair_rec(RepLocRow, m, spare, 0, 0), status);
        tb_check(
            status[3:2] == 2'b01, $sformatf(
            "%s: local row %0d of memory %0d enabled, REP_STATUS 0x%08h", what, spare, m, status));
      end
    end
    for (int m = 24; m < 28; m++) begin
      repair_query(repair_rec(RepLocCol, m, 0, 0, 0), status);
      tb_check(status[3:2] == 2'b01, $sformatf(
               "%s: local column of memory %0d enabled, REP_STATUS 0x%08h", what, m, status));
    end
  end
  quiesce(1'b0);
endtask

// The self-test repairs with three passes whatever CTRL.PASSES holds: a cell
// of tag bank 1 fails only after the test pass, so a second pass repairs it.
// The self-test is stopped once group 0 is done.
task automatic spec_selftest_passes();
  logic [31:0] data;
  bit          err;
  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");
  repair_clear_faults();
  repair_stuck(1, 200, 2, 33, 1);
  tb_reset(8);
  spec_mark_accesses();
  wait_loaded();
  spec_wait_accesses(1, spec_pass_accesses(1, 1'b1, 10), "self-test pass of memory 1");
  repair_stuck(1, 401, 1, 70, 1);
  forever begin
    tb_idle(200);
    reg_read(RegDone0, data);
    if (data[3:0] == 4'hF || ready === 1'b1) break;
  end
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused during the self-test");
  for (int n = 0; n < 2000 && ready !== 1'b1; n++) tb_idle(50);
  tb_check(ready === 1'b1, "ready_o low after the stopped self-test");
  reg_expect(RegCtrl, 32'h12, 32'h33, "CTRL at its reset value, one repair pass");
  spec_expect_state(1, StRepaired, 2, "self-test with a failure found on retest");
  for (int m = 0; m < 4; m++) if (m != 1) spec_expect_state(m, StPass, 0, "self-test group 0");
  quiesce(1'b1);
  begin
    bit covered;
    int used;
    repair_query(repair_rec(RepLocRow, 1, 0, 0, 0), data);
    covered = 1'b0;
    used    = 0;
    for (int spare = 0; spare < 2; spare++) begin
      repair_query(repair_rec(RepLocRow, 1, spare, 0, 0), data);
      if (data[3:2] == 2'b11) begin
        used++;
        if (data[24:16] == 401) covered = 1'b1;
      end
    end
    repair_query(repair_rec(RepLocCol, 1, 0, 0, 0), data);
    if (data[3:2] == 2'b11) begin
      used++;
      if (data[24:16] == 70) covered = 1'b1;
    end
    for (int spare = 0; spare < 2; spare++) begin
      repair_query(repair_rec(RepComCol, 0, spare, 0, 0), data);
      if (data[3:2] == 2'b11 && data[5:4] == 2'd1) begin
        used++;
        if (data[24:16] == 70) covered = 1'b1;
      end
    end
    tb_check(covered && used == 2, $sformatf(
             "memory 1: %0d spares enabled, cell of row 401 bit 70 covered %0d", used, covered));
  end
  quiesce(1'b0);
endtask

// irq_o seen high since the flag was cleared
bit spec_irq_seen = 1'b0;
always @(negedge clk) if (irq === 1'b1) spec_irq_seen = 1'b1;

// IRQ_STATUS.DONE cleared by a write swept cycle by cycle across the end of
// a run. A cause that arrives in the cycle of its clear stays set, so the
// run's DONE is either seen on irq_o or still set afterwards, never lost.
task automatic spec_irq_clear_race();
  logic [NumMems-1:0] g10;
  longint unsigned start, rise;
  logic [31:0] data;
  bit          err;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  reg_write(RegIrqEnable, 32'h1);

  // Reference run: cycles from the start write to irq_o rising
  spec_irq_seen = 1'b0;
  spec_start(g10, ModeTest, 1, 8, AlgoProgram);
  start = apb_rsp_cycle;
  while (!spec_irq_seen && cycle < start + 50_000) @(negedge clk);
  rise = cycle;
  tb_check(spec_irq_seen, "irq_o never rose with IRQ_ENABLE.DONE set");
  fn_forget(g10);

  for (int offset = -6; offset <= 6; offset++) begin
    longint unsigned when;
    string           what;
    what = $sformatf("clear at offset %0d", offset);
    spec_start(g10, ModeTest, 1, 8, AlgoProgram);
    tb_idle(4);
    spec_irq_seen = 1'b0;
    when          = apb_rsp_cycle + (rise - start) + longint'(offset);
    while (cycle + 2 < when) @(posedge clk);
    apb_write(RegIrqStatus, 32'h1, err);
    tb_check(!err, {what, ": IRQ_STATUS write refused"});
    forever begin
      reg_read(RegStatus, data);
      if (!data[StatusBusy]) break;
    end
    tb_idle(4);
    reg_read(RegIrqStatus, data);
    tb_info($sformatf("%s: irq_o seen %0b, DONE %0b", what, spec_irq_seen, data[IrqDone]));
    tb_check(spec_irq_seen || data[IrqDone], $sformatf(
             "%s: the run ended, irq_o never rose and IRQ_STATUS.DONE is clear", what));
    tb_check(data[IrqDone] == (irq === 1'b1), $sformatf(
             "%s: irq_o %0b with IRQ_STATUS.DONE %0b", what, irq, data[IrqDone]));
    fn_forget(g10);
  end
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// A loaded chain image sets fused flags as well as enables: a program
// command after the load writes only the spares loaded without the flag,
// and a power-up keeps exactly those
task automatic spec_chain_load_program();
  abr_rep_rec_t        recs [         4];
  logic         [31:0] image[ChainWords];
  repair_clear_faults();
  fuse_start("chain load then program");
  quiesce(1'b1);
  recs = '{
      repair_rec(RepLocRow, 9, 1, 0, 200),
      repair_rec(RepLocCol, 34, 1, 0, 5),
      repair_rec(RepGlbRow, 3, 0, 0, 77),
      repair_rec(RepComCol, 2, 1, 1, 40)
  };
  fuse_dpi_spare_clear();
  foreach (recs[i]) void'(fuse_dpi_spare_write(int'(recs[i]), (i % 2 == 0) ? 1 : 0));
  for (int i = 0; i < ChainWords; i++) image[i] = 32'(fuse_dpi_chain_word(i));
  chain_load_words(image, ChainWords, "load with fused flags");
  chain_wait_idle("load with fused flags", 2000);
  fuse_check_spares("after the load with fused flags");
  fuse_program_check("program after the load");
  tb_check(fuse_exp_records == 2, $sformatf(
           "C model programs %0d records after the load, the two without the flag expected",
           fuse_exp_records
           ));
  tb_check(
      fuse_mem[fuse_exp_start][23:16] == 8'd2, $sformatf(
      "header 0x%08h at word %0d, two records expected", fuse_mem[fuse_exp_start], fuse_exp_start));
  fuse_powerup_check("power-up after programming a loaded image");
  quiesce(1'b1);
  begin
    logic [31:0] rep;
    repair_query(recs[0], rep);
    tb_check(rep[3:2] == 2'b01, $sformatf(
             "local row 1 of memory 9, fused only in the image, enabled after power-up: 0x%08h", rep
             ));
    repair_query(recs[1], rep);
    tb_check(rep[6:2] == 5'b1_0011 && rep[24:16] == 5, $sformatf(
             "local column 1 of memory 34 not fused at bit 5 after power-up: 0x%08h", rep));
  end
  quiesce(1'b0);
endtask

// Functional read expected at one address
typedef struct {
  int                    mem;
  int                    addr;
  logic [MaxLogBits-1:0] want;
} spec_probe_t;

// Steering priority at the functional port of tag group 3: a global row over
// a local row on the same line, a common column through the global row's
// physical cells, and common column 1 over the local column on the same bit.
// Stuck cells in the spares show exactly where the specification reads.
task automatic spec_steer_priority();
  spec_probe_t         probes [6];
  abr_rep_rec_t        recs   [5];
  logic         [31:0] status;
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  recs = '{
      repair_rec(RepLocRow, 12, 0, 0, 77),
      repair_rec(RepGlbRow, 3, 0, 0, 77),
      repair_rec(RepComCol, 3, 0, 1, 40),
      repair_rec(RepLocCol, 14, 0, 0, 12),
      repair_rec(RepComCol, 3, 1, 2, 12)
  };
  foreach (recs[i]) begin
    repair_write_record(recs[i], status);
    tb_check(!status[1], $sformatf("record 0x%05h refused", recs[i]));
  end

  // Local row 0 of memory 12 is overridden, global row 0 serves row 77
  repair_stuck(12, TagRows, 1, 5, 1);
  repair_stuck(12, TagRows + 2, 1, 6, 1);
  // Bit 40 of block 1 comes from common slot 0 in the global row's cells
  repair_stuck(13, TagRows + 2, 2, TagBits + 1, 1);
  repair_stuck(13, TagRows + 2, 2, 40, 1);
  // Bit 12 of block 2 comes from common slot 1, not local slot 0 or the cell
  repair_stuck(14, 30, 0, TagBits, 1);
  repair_stuck(14, 31, 0, TagBits + 2, 1);
  repair_stuck(14, 32, 0, 12, 1);
  probes = '{
      '{12, 77 * ColMux + 1, MaxLogBits'(1) << 6},
      '{13, 77 * ColMux + 2, MaxLogBits'(1) << 40},
      '{14, 30 * ColMux, '0},
      '{14, 31 * ColMux, MaxLogBits'(1) << 12},
      '{14, 32 * ColMux, '0},
      '{15, 77 * ColMux + 3, '0}
  };
  quiesce(1'b0);
  foreach (probes[i]) begin
    logic [MaxLogBits-1:0] seen;
    fn_access(probes[i].mem, 1'b1, probes[i].addr, '0, seen);
    fn_access(probes[i].mem, 1'b0, probes[i].addr, '0, seen);
    tb_check(seen == probes[i].want, $sformatf(
             "memory %0d address 0x%03h read 0x%0h after writing zero, 0x%0h expected",
             probes[i].mem,
             probes[i].addr,
             seen,
             probes[i].want
             ));
  end
endtask

// An in-system test waiting for the acknowledge, with the acknowledge and
// CMD.STOP moved against each other cycle by cycle. Whichever comes first,
// the test ends stopped with the request released. Without a run the
// summaries of the run before stay; a run that started clears them.
task automatic spec_ist_ack_stop_sweep();
  logic [NumMems-1:0] g10, g11;
  logic [31:0] status;
  bit          err;
  int runs, idles;
  g10 = repair_group_mask(10);
  g11 = repair_group_mask(11);
  repair_clear_faults();
  repair_stuck(45, 20, 1, 9, 1);
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Up, SpecElemR0DownLast});
  runs  = 0;
  idles = 0;
  for (int offset = -8; offset <= 8; offset++) begin
    logic [NumMems-1:0] done0, fail0, done, fail;
    abr_mem_info_t info0, info;
    longint unsigned base40;
    string           what;
    what = $sformatf("acknowledge at offset %0d", offset);

    // A test-only run of group 11 leaves summaries behind
    spec_start(g11, ModeTest, 1, 8, AlgoProgram);
    spec_wait_done(100_000);
    fn_forget(g11);
    quiesce(1'b0);
    run_summary(done0, fail0);
    mem_status(45, info0);

    hn_ack_enable = 1'b0;
    reg_write(RegMemEn0, 32'h0);
    reg_write(RegMemEn1, 32'(g10[47:32]));
    reg_write(RegIrqStatus, 32'hF);
    base40 = abr_dpi_access_count(40);
    apb_write(RegIstCtrl, 32'h1, err);
    tb_check(!err, {what, ": IST_CTRL.START refused"});
    tb_idle(40);
    fork
      begin
        if (offset > 0) tb_idle(offset);
        apb_write(RegCmd, 32'h2, err);
      end
      begin
        if (offset < 0) tb_idle(-offset);
        tb_idle(2);
        force quiesce_ack = 1'b1;
      end
    join
    periph_ist_wait(100_000, status);
    release quiesce_ack;
    hn_ack_enable = 1'b1;
    tb_idle(10);
    fn_forget(g10);
    tb_check(status[6:0] == 7'h20, $sformatf(
             "%s: IST_STATUS 0x%02h, STOPPED expected", what, status[6:0]));
    tb_check(quiesce_req === 1'b0, {what, ": quiesce_req_o still high"});
    run_summary(done, fail);
    mem_status(45, info);
    if (done == done0 && fail == fail0 && info == info0) begin
      idles++;
      tb_check(abr_dpi_access_count(40) == base40, $sformatf(
               "%s: summaries kept, yet memory 40 accessed %0d times",
               what,
               abr_dpi_access_count(
                   40
               ) - base40
               ));
    end else begin
      runs++;
      tb_check(abr_dpi_access_count(40) - base40 inside {0, (TrkRows + 2) * ColMux}, $sformatf(
               "%s: memory 40 accessed %0d times, none or the first element expected",
               what,
               abr_dpi_access_count(
                   40
               ) - base40
               ));
      tb_check(done == '0 && fail == '0 && info.state == StNotRun, $sformatf(
               "%s: a stopped run left DONE 0x%012h FAIL 0x%012h, memory 45 state %0d",
               what,
               done,
               fail,
               info.state
               ));
    end
    reg_write(RegIrqStatus, 32'hF);
  end
  tb_info($sformatf("%0d offsets started a run, %0d did not", runs, idles));
  tb_check(runs != 0 && idles != 0, $sformatf(
           "the sweep did not cross the meeting: %0d runs, %0d without", runs, idles));
endtask

// A DUMP_DATA read over the TAP that the core side has taken still removes
// its word when the TAP is reset before the answer is captured
task automatic spec_dump_tap_reset();
  march_cfg_t         cfg;
  tap_answer_t        previous;
  logic        [31:0] data;
  bit                 err;
  int unsigned        expected;
  wait_loaded();
  march_clear_all();
  march_reset_spares();
  repair_clear_faults();
  spec_program('{SpecElemW0, SpecElemR0Up, SpecElemR0DownLast});
  cfg           = march_default_cfg(AlgoProgram);
  cfg.retention = 0;
  repair_stuck(45, 0, 0, 60, 1);
  expected = march_predict(45, cfg, 1'b1);
  tb_check(expected == 2, $sformatf("%0d records predicted for memory 45, 2 expected", expected));
  quiesce(1'b1);
  reg_write(RegAlgo, 32'(AlgoProgram));
  reg_write(RegRunopt, 32'h10);
  reg_write(RegRetention, 32'h0);
  apb_write(RegDumpCtrl, (32'd45 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START refused");
  for (int n = 0; n < 400; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  tb_check(data[8:0] == 9'h2, $sformatf("DUMP_STATUS 0x%03h after the dump", data[8:0]));

  // Launch the read, let it complete, reset the TAP before any capture
  tap_launch(1'b0, RegDumpData, 32'h0, previous);
  tap_idle(4);
  tap_trst();
  reg_expect(RegDumpStatus, 32'h1, 32'h1FF, "DUMP_STATUS after a TAP read cut by trst_ni");
  begin
    march_rec_t want;
    want = march_pred[45][1];
    reg_expect(RegDumpData, {
               1'b1,
               1'b0,
               1'(want.test),
               1'(want.multi),
               2'(want.col),
               10'(want.row),
               8'(want.hi),
               8'(want.lo)
               }, 32'hFFFF_FFFF, "DUMP_DATA after the TAP took the first word");
  end
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after both words were read");
  tap_read(RegId, data, err);
  tb_check(!err && data == 32'hAB15_0100, $sformatf(
           "ID over the TAP after the reset: 0x%08h error %0d", data, err));
  quiesce(1'b0);
endtask

// Quiesce request and acknowledge seen in the setup and access phases of the
// last APB transfer, and the cycles in which repair_loaded_o or ready_o was
// low while spec_loaded_watch was set
logic        spec_setup_qreq = 1'b0;
logic        spec_setup_qack = 1'b0;
logic        spec_access_qreq = 1'b0;
logic        spec_access_qack = 1'b0;
bit          spec_loaded_watch = 1'b0;
int unsigned spec_loaded_drops = 0;

always @(negedge clk) begin
  if (psel && !penable) begin
    spec_setup_qreq = quiesce_req;
    spec_setup_qack = quiesce_ack;
  end
  if (psel && penable) begin
    spec_access_qreq = quiesce_req;
    spec_access_qack = quiesce_ack;
  end
  if (spec_loaded_watch && (repair_loaded !== 1'b1 || ready !== 1'b1)) spec_loaded_drops++;
end

// Clear CTRL.SWQ while the home node keeps acknowledging, and wait for
// quiesce_req_o to fall
task automatic spec_leave_acknowledged(input string what);
  logic        [31:0] data;
  int unsigned        waited;
  tb_check(quiesce_req === 1'b1 && quiesce_ack === 1'b1, {what, ": home node not quiesced"});
  hn_ack_hold = 1'b1;
  tb_swq      = 1'b0;
  reg_read(RegCtrl, data);
  data[8] = 1'b0;
  reg_write(RegCtrl, data);
  waited = 0;
  while (quiesce_req !== 1'b0 && waited < 20) begin
    @(posedge clk);
    waited++;
  end
  tb_check(quiesce_req === 1'b0 && quiesce_ack === 1'b1, $sformatf(
           "%s: quiesce_req_o %b and quiesce_ack_i %b after CTRL.SWQ was cleared",
           what,
           quiesce_req,
           quiesce_ack
           ));
endtask

// The APB access just made saw the request low and the acknowledge high in
// its setup and access phases
function automatic void spec_check_in_window(input string what);
  tb_check(!spec_setup_qreq && spec_setup_qack && !spec_access_qreq && spec_access_qack, $sformatf(
           "%s: request %b and acknowledge %b in the setup phase, %b and %b in the access phase",
           what,
           spec_setup_qreq,
           spec_setup_qack,
           spec_access_qreq,
           spec_access_qack
           ));
endfunction

// A chain command answered err must have been refused and left the chain
// idle. One the design took anyway is finished, a load with image, so the
// test goes on from the same state.
task automatic spec_chain_refused(input bit err, input bit load,
                                  input logic [31:0] image[ChainWords], input string what);
  logic [31:0] status;
  bit          ok;
  tb_idle(20);
  spec_loaded_watch = 1'b0;
  tb_check(err, {what, ": accepted, PSLVERR expected"});
  tb_check(spec_loaded_drops == 0, $sformatf(
           "%s: repair_loaded_o or ready_o low for %0d cycles", what, spec_loaded_drops));
  reg_read(RegChainStatus, status);
  tb_check(status[2:0] == 3'b000, $sformatf("%s: CHAIN_STATUS 0x%08h, idle expected", what, status
           ));
  if (!status[ChainStBusy]) return;
  if (load) begin
    for (int i = 0; i < ChainWords; i++) begin
      chain_wait_word($sformatf("%s, word %0d put back", what, i), ok);
      if (!ok) break;
      reg_write(RegChainData, image[i]);
    end
  end
  chain_drain(what);
endtask

// Leaving quiesce: CTRL.SWQ cleared, so quiesce_req_o is low, while the home
// node still acknowledges. The acknowledge counts only while the request is
// high, so chain commands, record writes and starts are refused in that
// window, and also in the first cycle after the acknowledge falls. With the
// request and the acknowledge both high they are accepted.
task automatic spec_quiesce_leave();
  abr_rep_rec_t               soft_recs   [         $];
  abr_rep_rec_t               rec;
  logic         [       31:0] image       [ChainWords];
  logic         [       31:0] data;
  logic         [       31:0] rep_before;
  logic         [NumMems-1:0] g11;
  bit                         err;
  bit                         rep_refused;
  g11 = repair_group_mask(11);
  rec = repair_rec(RepLocRow, 45, 1, 0, 33);
  chain_set(soft_recs);
  fuse_start("quiesce leave");
  quiesce(1'b1);
  fuse_soft_set(soft_recs);
  tb_check(ready === 1'b1, "ready_o low after the power-up");

  // Request and acknowledge high: a readout is taken
  chain_readout("readout while quiesced");
  chain_check_image("readout while quiesced");
  image = chain_seen;

  // The acknowledge held a few cycles after the request falls, with one
  // CHAIN_CTRL.READ inside
  spec_leave_acknowledged("short window");
  spec_loaded_drops = 0;
  spec_loaded_watch = 1'b1;
  apb_write(RegChainCtrl, 32'h1, err);
  spec_check_in_window("CHAIN_CTRL.READ in the short window");
  hn_ack_hold = 1'b0;
  spec_chain_refused(err, 1'b0, image, "CHAIN_CTRL.READ while leaving quiesce");
  tb_check(quiesce_ack === 1'b0, "quiesce_ack_i still high after the hold");

  // A long window: every command that needs the access open
  quiesce(1'b1);
  run_setup(ModeTest, 1, 8, AlgoMarchCm, g11);
  reg_write(RegIrqStatus, 32'hF);
  reg_read(RegRepStatus, rep_before);
  spec_leave_acknowledged("long window");
  spec_mark_accesses();
  reg_read(RegStatus, data);
  tb_check(
      data[7:0] == 8'h16, $sformatf(
      "STATUS 0x%02h while leaving quiesce, LOADED, READY and QACK without OPEN expected", data[7:0]
      ));

  spec_loaded_drops = 0;
  spec_loaded_watch = 1'b1;
  apb_write(RegChainCtrl, 32'h2, err);
  spec_check_in_window("CHAIN_CTRL.LOAD in the window");
  spec_chain_refused(err, 1'b1, image, "CHAIN_CTRL.LOAD while leaving quiesce");

  apb_write(RegRepWr, 32'(rec), err);
  spec_check_in_window("REP_WR in the window");
  tb_check(err, "REP_WR accepted while leaving quiesce");
  rep_refused = err;
  if (!err) begin
    // Keep the C model in step, so the later checks stay independent
    do reg_read(RegRepStatus, data); while (data[0]);
    void'(fuse_dpi_spare_write(int'(rec), 0));
  end
  apb_write(RegRepSel, 32'(repair_rec(RepLocRow, 0, 0, 0, 0)), err);
  spec_check_in_window("REP_SEL in the window");
  tb_check(err, "REP_SEL accepted while leaving quiesce");
  rep_refused &= err;
  do reg_read(RegRepStatus, data); while (data[0]);
  if (rep_refused)
    tb_check(data == rep_before, $sformatf(
             "REP_STATUS 0x%08h after refused record accesses, 0x%08h before", data, rep_before));

  apb_write(RegCmd, 32'h1, err);
  spec_check_in_window("CMD.START in the window");
  tb_check(err, "CMD.START accepted while leaving quiesce");
  reg_read(RegStatus, data);
  tb_check(!data[StatusBusy], "STATUS.BUSY after CMD.START while leaving quiesce");
  if (data[StatusBusy]) run_wait(500_000);

  apb_write(RegDumpCtrl, (32'd44 << 8) | 32'h1, err);
  spec_check_in_window("DUMP_CTRL.START in the window");
  tb_check(err, "DUMP_CTRL.START accepted while leaving quiesce");
  tb_idle(4);
  reg_read(RegDumpStatus, data);
  tb_check(!data[8], "DUMP_STATUS.BUSY after DUMP_CTRL.START while leaving quiesce");
  for (int n = 0; n < 4000 && data[8]; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
  end

  for (int m = 44; m < 48; m++)
    tb_check(abr_dpi_access_count(m) == spec_access_base[m], $sformatf(
             "memory %0d accessed %0d times while leaving quiesce",
             m,
             abr_dpi_access_count(
                 m
             ) - spec_access_base[m]
             ));
  reg_expect(RegIrqStatus, 32'h0, 32'hF, "IRQ_STATUS after the commands while leaving quiesce");
  spec_expect_summary('0, '0, "commands while leaving quiesce");

  // The acknowledge falls at the edge that starts the access phase of a
  // CHAIN_CTRL.READ
  spec_loaded_drops = 0;
  spec_loaded_watch = 1'b1;
  fork
    apb_write(RegChainCtrl, 32'h1, err);
    begin
      @(posedge psel);
      hn_ack_hold = 1'b0;
    end
  join
  tb_check(!spec_setup_qreq && spec_setup_qack && !spec_access_qreq && !spec_access_qack, $sformatf(
           "acknowledge not falling into the access phase: %b %b in setup, %b %b in access",
           spec_setup_qreq,
           spec_setup_qack,
           spec_access_qreq,
           spec_access_qack
           ));
  spec_chain_refused(err, 1'b0, image, "CHAIN_CTRL.READ in the first cycle after the acknowledge");
  reg_read(RegStatus, data);
  tb_check(data[7:0] == 8'h06, $sformatf(
           "STATUS 0x%02h after leaving quiesce, LOADED and READY expected", data[7:0]));

  // Nothing changed, then request and acknowledge high again: a readout of
  // the same image and a record write are taken
  fuse_check_spares("after the commands while leaving quiesce");
  reg_expect(RegStatus, 32'h3E, 32'hFF, "STATUS quiesced again");
  chain_readout("readout after leaving quiesce");
  chain_check_image("readout after leaving quiesce");
  fuse_soft(rec);
  fuse_check_spares("after a record write while quiesced");
  quiesce(1'b0);
endtask

// QUIESCE RE-REQUEST
// Array accesses of the memories since the last spec_mark_accesses
function automatic longint unsigned spec_accesses_since(input logic [NumMems-1:0] mems);
  longint unsigned total;
  total = 0;
  for (int m = 0; m < NumMems; m++)
  if (mems[m]) total += abr_dpi_access_count(m) - spec_access_base[m];
  return total;
endfunction

// STATUS and a CMD.START that must be refused with nothing started
task automatic spec_rerequest_refused(input logic [7:0] status_want, input string what);
  logic [31:0] data;
  bit          err;
  reg_read(RegStatus, data);
  tb_check(data[7:0] == status_want, $sformatf(
           "%s: STATUS 0x%02h, 0x%02h expected", what, data[7:0], status_want));
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, {what, ": CMD.START accepted"});
  tb_idle(4);
  reg_read(RegStatus, data);
  tb_check(!data[StatusBusy], {what, ": STATUS.BUSY after a refused CMD.START"});
endtask

// A granted request: STATUS.OPEN high and a short run of group 10 accepted
task automatic spec_rerequest_granted(input logic [NumMems-1:0] mems, input string what);
  logic        [31:0] data;
  bit                 err;
  int unsigned        waited;
  waited = 0;
  do begin
    reg_read(RegStatus, data);
    waited++;
  end while (!data[StatusQack] && waited < 100);
  tb_check(data[7:0] == 8'h3E, $sformatf(
           "%s: STATUS 0x%02h once the acknowledge is back, 0x3E expected", what, data[7:0]));
  reg_write(RegIrqStatus, 32'hF);
  spec_mark_accesses();
  run_start(err);
  tb_check(!err, {what, ": CMD.START refused once the acknowledge is back"});
  if (err) return;
  spec_wait_done(100_000);
  reg_write(RegIrqStatus, 32'hF);
  fn_forget(mems);
  tb_check(spec_accesses_since(mems) != 0, {what, ": the accepted run accessed no array"});
endtask

// CTRL.SWQ set again while the home node still holds the acknowledge of the
// last quiesce. That acknowledge has not been seen low since the request
// fell, so the new request is not granted: STATUS.OPEN stays low and
// CMD.START is refused, also while the acknowledge is low, until it has
// fallen and risen again.
task automatic spec_quiesce_rerequest();
  logic [NumMems-1:0] g10;
  logic [       31:0] data;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  quiesce(1'b1);
  run_setup(ModeTest, 1, 8, AlgoProgram, g10);
  reg_expect(RegStatus, 32'h3E, 32'hFF, "STATUS quiesced before the short low request");

  // Short low request, then the request again with the old acknowledge
  spec_leave_acknowledged("short low request");
  tb_swq = 1'b1;
  reg_read(RegCtrl, data);
  data[8] = 1'b1;
  reg_write(RegCtrl, data);
  tb_idle(2);
  tb_check(quiesce_req === 1'b1 && quiesce_ack === 1'b1, $sformatf(
           "request %b acknowledge %b after CTRL.SWQ was set again", quiesce_req, quiesce_ack));
  spec_mark_accesses();
  for (int n = 0; n < 4; n++) begin
    tb_idle(25);
    spec_rerequest_refused(8'h1E, $sformatf("old acknowledge, check %0d", n));
  end

  // The acknowledge falls with the request high
  hn_ack_hold   = 1'b0;
  hn_ack_enable = 1'b0;
  tb_idle(4);
  tb_check(quiesce_ack === 1'b0, "quiesce_ack_i still high with the home node answering nothing");
  spec_rerequest_refused(8'h0E, "acknowledge low");
  tb_check(spec_accesses_since(g10) == 0, $sformatf(
           "%0d array accesses while the request was not granted", spec_accesses_since(g10)));

  // A new acknowledge grants the request
  hn_ack_enable = 1'b1;
  spec_rerequest_granted(g10, "new acknowledge");
  quiesce(1'b0);
endtask

// The home node drops the acknowledge of the last quiesce at the edge at
// which CTRL.SWQ raises the request again, and at offsets of up to three
// edges either side. The acknowledge is seen low after the request fell, so
// the request is refused while it is low and granted once the home node
// acknowledges again.
task automatic spec_quiesce_same_cycle();
  logic [NumMems-1:0] g10;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  quiesce(1'b1);
  run_setup(ModeTest, 1, 8, AlgoProgram, g10);
  for (int offset = -3; offset <= 3; offset++) begin
    string                  what;
    logic            [31:0] data;
    longint unsigned        rise_edge;
    longint unsigned        fall_edge;
    what = $sformatf("acknowledge falling at offset %0d", offset);
    spec_leave_acknowledged(what);
    tb_idle(4);
    reg_read(RegCtrl, data);
    data[8] = 1'b1;
    tb_swq  = 1'b1;

    // The write starts four edges on, so its access phase ends at the edge
    // with index rise_edge, and the acknowledge falls at rise_edge + offset
    @(negedge clk);
    rise_edge = cycle + 6;
    fork
      begin
        tb_idle(4);
        @(negedge clk);
        reg_write(RegCtrl, data);
      end
      begin
        while (cycle < rise_edge + longint'(offset)) @(negedge clk);
        hn_ack_hold   = 1'b0;
        hn_ack_enable = 1'b0;
        @(negedge clk);
        fall_edge = cycle - 1;
      end
    join
    tb_check(apb_rsp_cycle == rise_edge, $sformatf(
             "%s: CTRL write ended at edge %0d, %0d planned", what, apb_rsp_cycle, rise_edge));
    tb_check(fall_edge == rise_edge + longint'(offset) && quiesce_ack === 1'b0, $sformatf(
             "%s: acknowledge %b, dropped at edge %0d for %0d",
             what,
             quiesce_ack,
             fall_edge,
             rise_edge + longint'(offset)
             ));
    spec_mark_accesses();
    spec_rerequest_refused(8'h0E, {what, ", acknowledge low"});
    tb_check(spec_accesses_since(g10) == 0, {what, ": array accessed before the grant"});
    hn_ack_enable = 1'b1;
    spec_rerequest_granted(g10, what);
  end
  quiesce(1'b0);
endtask

// QUIESCE THROUGH A CORE RESET
// Falls of quiesce_ack_i, counted at falling edges of clk
int unsigned spec_ack_falls = 0;
logic        spec_ack_q = 1'b0;

always @(negedge clk) begin
  if (spec_ack_q && quiesce_ack !== 1'b1) spec_ack_falls++;
  spec_ack_q = quiesce_ack === 1'b1;
end

// Core reset with one APB access in its access phase from before the release,
// so it is served in the first cycle the bus allows. first tells that the
// access was in its access phase when pready_o first rose, ack_at_release
// gives quiesce_ack_i as rst_ni rose.
task automatic spec_reset_with_access(
    input bit write, input logic [11:0] addr, input logic [31:0] wdata, output logic [31:0] rdata,
    output bit err, output bit first, output logic ack_at_release);
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  #0.2;
  tb_check(quiesce_req === 1'b0, "quiesce_req_o still high as the core reset is asserted");
  tb_swq = 1'b0;
  tb_idle(6);
  fork
    begin
      tb_idle(3);
      @(negedge clk);
      #0.3;
      rst_n = 1'b1;
    end
    begin
      if (write) apb_write(addr, wdata, err);
      else apb_read(addr, rdata, err);
    end
    begin
      @(posedge rst_n);
      ack_at_release = quiesce_ack;
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      first = psel && penable;
    end
  join
endtask

// STATUS and a CMD.START while the acknowledge held through the reset is still
// high. The exact STATUS value is checked only when repair_loaded_o did not
// change across the two accesses.
task automatic spec_held_refused(input string what, output bit before_loaded);
  logic [31:0] data;
  bit          err;
  bit          loaded_before;
  bit          loaded_after;
  loaded_before = repair_loaded === 1'b1;
  reg_read(RegStatus, data);
  apb_write(RegCmd, 32'h1, err);
  loaded_after = repair_loaded === 1'b1;
  tb_check(quiesce_ack === 1'b1, {what, ": quiesce_ack_i low while the home node holds it"});
  tb_check(err, {what, ": CMD.START accepted with the held acknowledge"});
  if (loaded_before == loaded_after)
    tb_check(data[7:0] == (loaded_after ? 8'h1E : 8'h18), $sformatf(
             "%s: STATUS 0x%02h, 0x%02h expected", what, data[7:0], loaded_after ? 8'h1E : 8'h18));
  else
    tb_check(
        data[7:3] == 5'b00011 && !data[StatusBusy], $sformatf(
        "%s: STATUS 0x%02h as LOADED rose, QREQ and QACK without OPEN expected", what, data[7:0]));
  tb_idle(4);
  reg_read(RegStatus, data);
  tb_check(!data[StatusBusy], {what, ": STATUS.BUSY after a refused CMD.START"});
  if (data[StatusBusy]) spec_wait_done(100_000);
  before_loaded = !loaded_after;
endtask

// One core reset with the acknowledge of a granted quiesce held through it.
// CTRL.SWQ is set by a write served in the first cycle after the release
// (delay below 0), delay cycles after a STATUS read served in that cycle, or
// after the power-up broadcast (late).
task automatic spec_held_round(input int delay, input bit late, input logic [NumMems-1:0] g10);
  string              what;
  logic        [31:0] data;
  bit                 err;
  bit                 first;
  bit                 before_loaded;
  logic               ack_at_release;
  int unsigned        early_checks;
  if (late) what = "CTRL.SWQ set after LOADED";
  else if (delay < 0) what = "CTRL.SWQ set in the first cycle after the release";
  else what = $sformatf("CTRL.SWQ set %0d cycles after the first access", delay);
  quiesce(1'b1);
  reg_expect(RegStatus, 32'h3E, 32'hFF, {what, ": STATUS before the reset"});
  hn_ack_hold = 1'b1;

  // Reset and the first access after it
  if (delay < 0 && !late) begin
    spec_reset_with_access(1'b1, RegCtrl, 32'h112, data, err, first, ack_at_release);
    tb_check(!err, {what, ": CTRL write refused"});
  end else begin
    spec_reset_with_access(1'b0, RegStatus, 32'h0, data, err, first, ack_at_release);
    tb_check(!err && data[7:0] == 8'h10, $sformatf(
             "%s: STATUS 0x%02h err %0d in the first cycle after the release, QACK alone expected",
             what,
             data[7:0],
             err
             ));
  end
  tb_check(first, {what, ": the access was not in its access phase when pready_o rose"});
  tb_check(ack_at_release === 1'b1, {what, ": quiesce_ack_i not held through the reset"});

  // Request with the old acknowledge, before the broadcast ends
  if (!late) begin
    if (delay >= 0) begin
      tb_idle(delay);
      reg_write(RegCtrl, 32'h112);
    end
    tb_swq       = 1'b1;
    early_checks = 0;
    for (int n = 0; n < 2000 && repair_loaded !== 1'b1; n++) begin
      spec_held_refused($sformatf("%s, before LOADED, check %0d", what, n), before_loaded);
      if (before_loaded) early_checks++;
    end
    tb_check(early_checks != 0, {what, ": LOADED rose before a check could be made"});
    tb_info($sformatf("%s: %0d checks before LOADED", what, early_checks));
  end
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  run_setup(ModeTest, 1, 8, AlgoProgram, g10);

  // Request set late: the old acknowledge seen with the request low first
  if (late) begin
    tb_idle(50);
    reg_expect(RegStatus, 32'h16, 32'hFF, {what, ": STATUS before CTRL.SWQ"});
    tb_swq = 1'b1;
    reg_read(RegCtrl, data);
    data[8] = 1'b1;
    reg_write(RegCtrl, data);
  end

  // Refused after the broadcast for a few hundred cycles
  spec_mark_accesses();
  for (int n = 0; n < 8; n++) begin
    tb_idle(25);
    spec_held_refused($sformatf("%s, after LOADED, check %0d", what, n), before_loaded);
  end
  tb_check(spec_accesses_since(g10) == 0, $sformatf(
           "%s: %0d array accesses with the held acknowledge", what, spec_accesses_since(g10)));

  // The acknowledge falls, then a new one grants the request
  hn_ack_hold   = 1'b0;
  hn_ack_enable = 1'b0;
  tb_idle(4);
  tb_check(quiesce_ack === 1'b0, {what, ": quiesce_ack_i still high after the hold"});
  spec_rerequest_refused(8'h0E, {what, ", acknowledge low"});
  hn_ack_enable = 1'b1;
  spec_rerequest_granted(g10, what);
endtask

// The home node holds the acknowledge of a granted quiesce through a core
// reset. Whenever CTRL.SWQ is set after the release, STATUS.OPEN stays low
// and CMD.START is refused, before and after the power-up broadcast, until
// the acknowledge has fallen and risen again.
task automatic spec_quiesce_reset_held();
  logic [NumMems-1:0] g10;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();
  spec_held_round(-1, 1'b0, g10);
  spec_held_round(0, 1'b0, g10);
  spec_held_round(4, 1'b0, g10);
  spec_held_round(0, 1'b1, g10);
  quiesce(1'b0);
endtask

// The acknowledge low through a core reset. STATUS.QACK reads 1 in the first
// cycle after the release and 0 once the low acknowledge has passed the
// synchronizer, and the first request after the release is granted by the
// first acknowledge, whenever CTRL.SWQ is set.
task automatic spec_quiesce_reset_low();
  logic        [NumMems-1:0] g10;
  logic        [       31:0] data;
  bit                        err;
  bit                        first;
  logic                      ack_at_release;
  int unsigned               falls;
  g10 = repair_group_mask(10);
  repair_clear_faults();
  wait_loaded();

  // STATUS read in the first cycle after the release, request set early
  quiesce(1'b1);
  spec_reset_with_access(1'b0, RegStatus, 32'h0, data, err, first, ack_at_release);
  tb_check(first, "STATUS read not in its access phase when pready_o rose");
  tb_check(ack_at_release === 1'b0, "quiesce_ack_i high at the release");
  tb_check(!err && data[7:0] == 8'h10, $sformatf(
           "STATUS 0x%02h err %0d in the first cycle after the release, QACK alone expected",
           data[7:0],
           err
           ));
  tb_idle(4);
  reg_expect(RegStatus, 32'h00, 32'hFF, "STATUS with the low acknowledge synchronized");
  falls  = spec_ack_falls;
  tb_swq = 1'b1;
  reg_write(RegCtrl, 32'h112);
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  run_setup(ModeTest, 1, 8, AlgoProgram, g10);
  spec_rerequest_granted(g10, "first request after the release, set early");
  tb_check(spec_ack_falls == falls, "quiesce_ack_i fell before the first request was granted");

  // CTRL.SWQ set in the first cycle after the release
  spec_reset_with_access(1'b1, RegCtrl, 32'h112, data, err, first, ack_at_release);
  tb_check(first, "CTRL write not in its access phase when pready_o rose");
  tb_check(ack_at_release === 1'b0, "quiesce_ack_i high at the second release");
  tb_check(!err, "CTRL write refused in the first cycle after the release");
  falls  = spec_ack_falls;
  tb_swq = 1'b1;
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  run_setup(ModeTest, 1, 8, AlgoProgram, g10);
  spec_rerequest_granted(g10, "first request after the release, set in the first cycle");
  tb_check(spec_ack_falls == falls, "quiesce_ack_i fell before the request of the first cycle");

  // CTRL.SWQ set after the broadcast
  spec_reset_with_access(1'b0, RegStatus, 32'h0, data, err, first, ack_at_release);
  tb_check(!err && data[7:0] == 8'h10, $sformatf(
           "STATUS 0x%02h err %0d in the first cycle after the third release", data[7:0], err));
  wait_loaded();
  spec_program('{SpecElemW0, SpecElemR0Last});
  run_setup(ModeTest, 1, 8, AlgoProgram, g10);
  reg_expect(RegStatus, 32'h06, 32'hFF, "STATUS after the broadcast with the acknowledge low");
  falls  = spec_ack_falls;
  tb_swq = 1'b1;
  reg_read(RegCtrl, data);
  data[8] = 1'b1;
  reg_write(RegCtrl, data);
  spec_rerequest_granted(g10, "first request after the broadcast");
  tb_check(spec_ack_falls == falls, "quiesce_ack_i fell before the late request was granted");
  quiesce(1'b0);
endtask

// RESET OF THE MACRO PINS
// rst_ni falls at a chosen point of a cycle. The array models judge their
// pins from the fall to the next edge. The access or test operation that
// the macros sample at that edge is carried out, later ones are dropped
// until the release, and no other word changes.
import "DPI-C" abr_dpi_peek = function int spec_dpi_peek(
  input int mem,
  input int row,
  input int col,
  input int bit_pos);

localparam realtime SpecClkPeriod = 2.5;
localparam int unsigned SpecArrayModels = NumMems + NumRcInsts;
localparam int unsigned SpecResetEdges = 8;

typedef logic [MaxPhysBits-1:0] spec_phys_t;

// Physical words of the memories taken, and the bits of each left unspecified
spec_phys_t  spec_image            [int];
spec_phys_t  spec_image_free       [int];
int unsigned spec_windows_base = 0;
bit          spec_writer_on = 1'b0;

function automatic int spec_phys_key(input int mem, input int row, input int col);
  return (mem * int'(MaxPhysRows) + row) * ColMux + col;
endfunction

function automatic int spec_phys_rows(input int mem);
  return int'(shape_phys_rows(mem_shape(MemW'(mem))));
endfunction

function automatic int spec_phys_bits(input int mem);
  return int'(shape_phys_bits(mem_shape(MemW'(mem))));
endfunction

function automatic spec_phys_t spec_peek(input int mem, input int row, input int col);
  spec_phys_t word;
  word = '0;
  for (int b = 0; b < spec_phys_bits(mem); b++) word[b] = spec_dpi_peek(mem, row, col, b) == 1;
  return word;
endfunction

// Expected image: every physical word of mems as it stands
function automatic void spec_image_take(input logic [NumMems-1:0] mems);
  spec_image.delete();
  spec_image_free.delete();
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m]) continue;
    for (int r = 0; r < spec_phys_rows(m); r++)
    for (int c = 0; c < ColMux; c++) spec_image[spec_phys_key(m, r, c)] = spec_peek(m, r, c);
  end
endfunction

// Every word of the expected image against the arrays, unspecified bits aside
function automatic void spec_image_check(input string what);
  int unsigned wrong, words;
  wrong = 0;
  words = 0;
  foreach (spec_image[key]) begin
    int mem, row, col;
    spec_phys_t seen, diff;
    col  = key % ColMux;
    row  = (key / ColMux) % int'(MaxPhysRows);
    mem  = key / ColMux / int'(MaxPhysRows);
    seen = spec_peek(mem, row, col);
    diff = seen ^ spec_image[key];
    if (spec_image_free.exists(key)) diff &= ~spec_image_free[key];
    words++;
    if (tb_mismatch(diff != '0)) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf(
                 "%s: memory %0d physical row %0d column %0d holds 0x%0h, expected 0x%0h, differs at 0x%0h",
                 what,
                 mem,
                 row,
                 col,
                 seen,
                 spec_image[key],
                 diff
                 ));
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d physical words differ", what, wrong));
  tb_check(words != 0, $sformatf("%s: no word in the expected image", what));
endfunction

// rst_ni falls at fraction of the cycle that starts with the next rising
// edge. pready_o and the SRAMs' read data fall with it, before the edge.
task automatic spec_macro_fall(input real fraction);
  logic [NumMems-1:0] nonzero;
  @(posedge clk);
  #(fraction * SpecClkPeriod);
  spec_windows_base = abr_pin_watch_pkg::windows;
  rst_n             = 1'b0;
  #0.05;
  nonzero = '0;
  for (int m = 0; m < NumMems; m++) nonzero[m] = fn_rdata(m) !== '0;
  tb_check(pready === 1'b0 && nonzero == '0, $sformatf(
           "pready_o %b and read data not zero for memories 0x%012h just after rst_ni fell",
           pready,
           nonzero
           ));
endtask

// Called at the first rising edge in reset: at the falling edge after it,
// every array model has judged its window once
task automatic spec_macro_judged(input string what);
  @(negedge clk);
  tb_check(abr_pin_watch_pkg::windows - spec_windows_base == SpecArrayModels, $sformatf(
           "%s: %0d reset windows judged, one for each of the %0d array models expected",
           what,
           abr_pin_watch_pkg::windows - spec_windows_base,
           SpecArrayModels
           ));
endtask

task automatic spec_macro_release();
  @(negedge clk);
  #0.3;
  rst_n = 1'b1;
endtask

// Functional read through the bench's direct path
task automatic spec_read_expect(input int mem, input int addr, input logic [MaxLogBits-1:0] want,
                                input string what);
  logic [MaxLogBits-1:0] seen;
  fn_access(mem, 1'b0, addr, '0, seen);
  seen &= mem_mask(mem);
  if (tb_mismatch(seen !== (want & mem_mask(mem))))
    tb_error($sformatf(
             "%s: memory %0d address 0x%03h reads 0x%0h, expected 0x%0h",
             what,
             mem,
             addr,
             seen,
             want & mem_mask(
                 mem
             )
             ));
endtask

// The home node writes a word of one row in every cycle, one column after
// the other, until spec_writer_on falls
task automatic spec_write_every_cycle(input int mem, input int row);
  int unsigned column;
  column = 0;
  while (spec_writer_on) begin
    logic [MaxLogBits-1:0] data;
    for (int k = 0; k < MaxLogBits; k += 32) data[k+:32] = $urandom;
    fn_request(mem, 1'b1, row * ColMux + column, data & mem_mask(mem));
    wait (!fn_direct_req);
    column = (column + 1) % ColMux;
  end
endtask

// Spare steering of a tag row case: the physical row that serves the
// logical row while the spare is enabled, and the column slot that serves
// one logical bit (-1 for none)
typedef struct {
  int mem;
  int row;
  int spare_row;
  int slot;
  int slot_bit;
} spec_steer_t;

// One write carried out into the expected image. The column slot slot
// (-1 for none) serves logical bit slot_bit, and the other slots of the
// word are left unspecified.
function automatic void spec_image_put(input int mem, input int row, input int col,
                                       input logic [MaxLogBits-1:0] wdata, input int slot,
                                       input int slot_bit);
  int key;
  spec_phys_t word, free;
  key  = spec_phys_key(mem, row, col);
  word = spec_image[key];
  free = '0;
  for (int b = 0; b < spec_phys_bits(mem); b++) begin
    if (b < int'(mem_bits(mem))) word[b] = wdata[b];
    else if (b == slot) word[b] = wdata[slot_bit];
    else free[b] = 1'b1;
  end
  spec_image[key]      = word;
  spec_image_free[key] = free;
endfunction

// Writes of the direct log into the expected image. The bench leaves open
// whether a write sampled while the synchronized release is in progress is
// carried out. It was presented while pready_o was low, so the core was in
// reset and the write is taken as dropped. Writes up to the first edge in
// reset see the spares enabled, later ones see none. Unused column slots of
// a written word are unspecified.
function automatic void spec_image_writes(input spec_steer_t steer, input int first_in_reset);
  foreach (fn_direct_log[i]) begin
    fn_direct_t entry;
    int row, col;
    bit steered;
    entry = fn_direct_log[i];
    if (!entry.we || entry.outcome != FnCarried) continue;
    row     = int'(entry.addr) / ColMux;
    col     = int'(entry.addr) % ColMux;
    steered = i <= first_in_reset;
    if (steered && int'(entry.mem) == steer.mem && row == steer.row) row = steer.spare_row;
    spec_image_put(entry.mem, row, col, entry.wdata, steered ? steer.slot : -1, steer.slot_bit);
  end
endfunction

// Logical word served by a physical row, with one bit from a column slot
function automatic logic [MaxLogBits-1:0] spec_logical(input int mem, input int prow, input int col,
                                                       input int slot, input int slot_bit);
  spec_phys_t word;
  word = spec_image[spec_phys_key(mem, prow, col)];
  if (slot >= 0) word[slot_bit] = word[slot];
  return MaxLogBits'(word) & mem_mask(mem);
endfunction

// One reset while the home node writes a word of steer.row in every cycle,
// and then a word of the next row in every cycle through the release. The
// spares are enabled over REP_WR by recs, and a core reset clears them, so
// the test writes them again after the release.
task automatic spec_reset_row_case(input spec_steer_t steer, input abr_rep_rec_t recs[$],
                                   input real fraction, input string what);
  logic [       31:0] status;
  logic [NumMems-1:0] group;
  int first_in_reset, in_reset, unsure, after;
  group = repair_group_mask(steer.mem / int'(MemsPerGroup));

  quiesce(1'b1);
  foreach (recs[i]) begin
    repair_write_record(recs[i], status);
    tb_check(!status[1], $sformatf("%s: record 0x%05h refused", what, recs[i]));
  end
  quiesce(1'b0);
  spec_image_take(group);

  fn_direct_log.delete();
  fn_direct_trace     = 1'b1;
  fn_check_reset_zero = 1'b1;
  fn_clear_stats();
  spec_writer_on = 1'b1;
  fork
    spec_write_every_cycle(steer.mem, steer.row);
    begin
      tb_idle(20);
      spec_macro_fall(fraction);
      @(posedge clk);
      spec_macro_judged(what);
      repeat (SpecResetEdges) @(posedge clk);
      spec_writer_on = 1'b0;
    end
  join

  // The writer's last access is sampled at the next edge, still in reset.
  // The next row is written from then until the first write after the
  // release has been carried out.
  @(posedge clk);
  spec_writer_on = 1'b1;
  fork
    spec_write_every_cycle(steer.mem, steer.row + 1);
    begin
      spec_macro_release();
      while (!(fn_direct_log[$].outcome == FnCarried && !fn_direct_log[$].in_reset)) @(negedge clk);
      spec_writer_on = 1'b0;
    end
  join

  // The writer's last access is logged at the next edge
  @(posedge clk);
  @(negedge clk);
  fn_direct_trace = 1'b0;
  tb_check(fn_zero_checks > 0, $sformatf("%s: no read data checked in reset", what));
  fn_check_reset_zero = 1'b0;
  wait_loaded();
  tb_idle(20);

  // The rule as the bench applied it: the write at the first edge in reset
  // carried out, every later one in reset dropped
  first_in_reset = -1;
  in_reset       = 0;
  unsure         = 0;
  after          = 0;
  foreach (fn_direct_log[i]) begin
    if (first_in_reset < 0 && !fn_direct_log[i].in_reset) continue;
    if (first_in_reset < 0) first_in_reset = i;
    if (fn_direct_log[i].in_reset) begin
      if (tb_mismatch(fn_direct_log[i].outcome != (in_reset == 0 ? FnCarried : FnDropped)))
        tb_error(
            $sformatf(
            "%s: write %0d in reset taken as %s", what, in_reset, fn_direct_log[i].outcome.name()));
      in_reset++;
    end else if (fn_direct_log[i].outcome == FnUnsure) begin
      unsure++;
    end else begin
      after++;
    end
  end
  tb_check(in_reset > int'(SpecResetEdges) && after != 0, $sformatf(
           "%s: %0d writes presented in reset and %0d after the release", what, in_reset, after));
  tb_info($sformatf("%s: %0d writes during the synchronized release", what, unsure));

  // The arrays: the spare row holds the last words carried out before the
  // reset, the next row the words carried out after it, and every other
  // word of the group is as it was
  spec_image_writes(steer, first_in_reset);
  spec_image_check(what);

  // The home node sees its main rows again, and the spare row once the
  // repairs are written again
  for (int c = 0; c < ColMux; c++) begin
    spec_read_expect(steer.mem, steer.row * ColMux + c, spec_logical(steer.mem, steer.row, c, -1, 0
                     ), {what, ", main row after the release"});
    spec_read_expect(steer.mem, (steer.row + 1) * ColMux + c, spec_logical(
                     steer.mem, steer.row + 1, c, -1, 0), {what, ", row written after the release"
                     });
  end
  quiesce(1'b1);
  foreach (recs[i]) begin
    repair_write_record(recs[i], status);
    tb_check(!status[1], $sformatf("%s: record 0x%05h refused after the release", what, recs[i]));
  end
  quiesce(1'b0);
  for (int c = 0; c < ColMux; c++)
    spec_read_expect(steer.mem, steer.row * ColMux + c, spec_logical(
                     steer.mem, steer.spare_row, c, steer.slot, steer.slot_bit), {
                     what, ", spare row after the release"});

  // Take the repairs back for the next case
  tb_reset(SpecResetEdges);
  wait_loaded();
endtask

// Local spare row 0 of tag bank 9 serves row 200 while the home node writes
// that row in every cycle, rst_ni falling 0.4 of a cycle after an edge and
// 0.05 of a cycle before one
task automatic spec_reset_macro_local_row();
  spec_steer_t steer;
  steer = '{9, 200, int'(TagRows), -1, 0};
  repair_clear_faults();
  wait_loaded();
  spec_reset_row_case(steer, '{repair_rec(RepLocRow, 9, 0, 0, 200)}, 0.4, "local row, fall at 0.4");
  spec_reset_row_case(steer, '{repair_rec(RepLocRow, 9, 0, 0, 200)}, 0.95,
                      "local row, fall at 0.95");
endtask

// Global row 0 of tag group 3 serves row 77 and common column 0 serves bit
// 40 of block 1, which the home node writes in every cycle
task automatic spec_reset_macro_global_row();
  spec_steer_t  steer;
  abr_rep_rec_t recs  [$];
  steer = '{13, 77, int'(TagRows) + 2, int'(TagBits) + 1, 40};
  recs  = '{repair_rec(RepGlbRow, 3, 0, 0, 77), repair_rec(RepComCol, 3, 0, 1, 40)};
  repair_clear_faults();
  wait_loaded();
  spec_reset_row_case(steer, recs, 0.4, "global row, fall at 0.4");
  spec_reset_row_case(steer, recs, 0.95, "global row, fall at 0.95");
endtask

// A March in test mode cut by rst_ni in its first element. Element 0 of
// March C- writes zero on the solid background in fast-row order, one
// operation a cycle, so the arrays must hold the words of the operations
// before the fall, the one of the first edge in reset, and nothing later.
task automatic spec_reset_march_case(input int group, input longint unsigned at,
                                     input real fraction, input string what);
  logic            [NumMems-1:0] mems;
  longint unsigned               at_fall   [NumMems];
  longint unsigned               first     [NumMems];
  int                            first_mem;
  longint unsigned               carried;
  mems      = repair_group_mask(group);
  first_mem = group * int'(MemsPerGroup);
  quiesce(1'b1);
  spec_image_take(mems);
  spec_start(mems, ModeTest, 1, 8, AlgoMarchCm);
  spec_wait_accesses(first_mem, at, what);
  spec_macro_fall(fraction);
  for (int m = 0; m < NumMems; m++) at_fall[m] = abr_dpi_access_count(m);
  @(posedge clk);
  spec_macro_judged(what);

  // One operation at the first edge in reset, in every memory of the group
  for (int m = 0; m < NumMems; m++) begin
    first[m] = abr_dpi_access_count(m);
    if (tb_mismatch(first[m] - at_fall[m] != (mems[m] ? 1 : 0)))
      tb_error($sformatf(
               "%s: memory %0d made %0d array accesses at the first edge in reset, %0d expected",
               what,
               m,
               first[m] - at_fall[m],
               mems[m] ? 1 : 0
               ));
  end
  repeat (SpecResetEdges) @(posedge clk);
  spec_macro_release();
  tb_swq = 1'b0;
  wait_loaded();
  tb_idle(50);
  for (int m = 0; m < NumMems; m++)
    if (tb_mismatch(abr_dpi_access_count(m) != first[m]))
      tb_error($sformatf(
               "%s: memory %0d made %0d array accesses after the first edge in reset",
               what,
               m,
               abr_dpi_access_count(
                   m
               ) - first[m]
               ));

  // The words of every operation carried out are zero in every bit
  carried = at_fall[first_mem] - spec_access_base[first_mem] + 1;
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m]) continue;
    for (longint unsigned j = 0; j < carried; j++)
    spec_image[spec_phys_key(m, int'(j%spec_phys_rows(m)), int'(j/spec_phys_rows(m)))] = '0;
  end
  spec_image_check(what);
endtask

task automatic spec_reset_macro_march();
  repair_clear_faults();
  wait_loaded();
  spec_reset_march_case(2, 1000, 0.4, "tag group 2, fall at 0.4");
  spec_reset_march_case(9, 300, 0.95, "data-buffer group 9, fall at 0.95");
endtask

// A run-time repair of tag bank 25 cut by rst_ni while it migrates the words
// of its new column. No word changes after the first edge in reset, and the
// home node reads its data as before.
task automatic spec_reset_macro_copy();
  logic [NumMems-1:0] mems;
  mems = ecc_group_mems(EccStepMem);
  ecc_step_setup("reset in the migration");
  for (int k = 0; k < 2; k++) begin
    longint unsigned first[NumMems], moving;
    real   fraction;
    string what;
    bit    seen;
    fraction = k == 0 ? 0.4 : 0.95;
    what     = $sformatf("migration, fall at %0.2f", fraction);
    ecc_step_records(what);
    ecc_enter_step(5, what, seen);
    if (!seen) return;
    moving = abr_dpi_access_count(EccStepMem);
    tb_idle(300);
    tb_check(abr_dpi_access_count(EccStepMem) - moving >= 100, $sformatf(
             "%s: memory %0d made %0d array accesses in 300 cycles of step 5",
             what,
             EccStepMem,
             abr_dpi_access_count(
                 EccStepMem
             ) - moving
             ));

    spec_macro_fall(fraction);
    @(posedge clk);
    spec_macro_judged(what);
    spec_image_take(mems);
    for (int m = 0; m < NumMems; m++) first[m] = abr_dpi_access_count(m);
    repeat (SpecResetEdges) @(posedge clk);
    spec_macro_release();
    tb_swq       = 1'b0;
    hn_ack_delay = 4;
    wait_loaded();
    tb_idle(50);
    for (int m = 0; m < NumMems; m++)
    if (tb_mismatch(abr_dpi_access_count(m) != first[m]))
      tb_error($sformatf(
               "%s: memory %0d made %0d array accesses after the first edge in reset",
               what,
               m,
               abr_dpi_access_count(
                   m
               ) - first[m]
               ));
    spec_image_check(what);
    hn_check(mems, {what, ", data"});
  end
endtask

// The CAM test of group 12 cut by rst_ni while it writes element 0 of phase
// 1. The operations carried out are the C model's sequence up to the first
// edge in reset, and the CAM holds what they wrote. CAM 2 with the fall at
// 0.4 of a cycle, CAM 3 at 0.95.
task automatic spec_reset_macro_cam();
  rc_setup();
  for (int k = 0; k < 2; k++) begin
    longint unsigned image[abr_romcam_pkg::CamEntries];
    int inst, count, wrong;
    real   fraction;
    string what;
    inst     = int'(NumRoms) + k;
    fraction = k == 0 ? 0.4 : 0.95;
    what     = $sformatf("CAM %0d, fall at %0.2f", inst, fraction);
    for (int e = 0; e < abr_romcam_pkg::CamEntries; e++) image[e] = rc_dpi_cam_peek(inst, e);
    rc_launch(1 << inst, '0, 8, what);
    rc_wait_ops(inst, 30, what);
    spec_macro_fall(fraction);
    count = rc_dpi_trace_len();
    @(posedge clk);
    spec_macro_judged(what);
    tb_check(rc_dpi_trace_len() == count + 1, $sformatf(
             "%s: %0d CAM operations at the first edge in reset, 1 expected",
             what,
             rc_dpi_trace_len() - count
             ));
    repeat (SpecResetEdges) @(posedge clk);
    spec_macro_release();
    tb_swq = 1'b0;
    rc_dpi_core_reset();
    wait_loaded();
    tb_idle(100);
    tb_check(rc_dpi_trace_len() == count + 1, $sformatf(
             "%s: %0d CAM operations up to the release, %0d expected",
             what,
             rc_dpi_trace_len(),
             count + 1
             ));

    // Every operation carried out against the C model's sequence
    if (rc_dpi_predict(1 << inst, -1, 0) < 0) tb_error({what, ": the C model refuses the run"});
    begin
      int want_inst, want_kind, want_addr, want_valid;
      longint unsigned want_data;
      rc_dpi_pred_op(count, want_inst, want_kind, want_addr, want_data, want_valid);
      tb_check(want_kind == 1, $sformatf(
               "%s: operation %0d, at the first edge in reset, is not a write", what, count));
    end
    wrong = 0;
    for (int n = 0; n < rc_dpi_trace_len(); n++) begin
      int want_inst, want_kind, want_addr, want_valid, seen_inst, seen_kind, seen_addr, seen_valid;
      longint unsigned want_data, seen_data;
      rc_dpi_pred_op(n, want_inst, want_kind, want_addr, want_data, want_valid);
      rc_dpi_trace_op(n, seen_inst, seen_kind, seen_addr, seen_data, seen_valid);
      if (tb_mismatch(
              seen_inst != want_inst || seen_kind != want_kind || seen_addr != want_addr ||
              seen_data != want_data || seen_valid != want_valid
          )) begin
        wrong++;
        if (wrong <= 2)
          tb_error($sformatf(
                   "%s: operation %0d is %s, the C model predicts %s",
                   what,
                   n,
                   rc_op_text(
                       seen_inst, seen_kind, seen_addr, seen_data, seen_valid
                   ),
                   rc_op_text(
                       want_inst, want_kind, want_addr, want_data, want_valid
                   )
                   ));
      end
      if (want_kind == 1)
        image[want_addr] = (want_data & (RcValidBit - 1)) | (want_valid != 0 ? RcValidBit : 64'h0);
    end

    // The CAM holds the writes carried out and nothing else
    wrong = 0;
    for (int e = 0; e < abr_romcam_pkg::CamEntries; e++) begin
      if (tb_mismatch(rc_dpi_cam_peek(inst, e) != image[e])) begin
        wrong++;
        if (wrong <= 2)
          tb_error($sformatf(
                   "%s: entry %0d holds 0x%013h, expected 0x%013h",
                   what,
                   e,
                   rc_dpi_cam_peek(
                       inst, e
                   ),
                   image[e]
                   ));
      end
    end
    quiesce(1'b1);
  end
  quiesce(1'b0);
endtask

// GROUP EDGES AT THE FUNCTIONAL PORT
// Tracker 43 in group 10, the only group of the run. The launch decision D
// and the finish F are derived from the START access, the array accesses of
// the memory, ANALYSIS_CYCLES, irq_o and DONE1, never from the design.
localparam int unsigned SpecEdgeMem = 43;
localparam int unsigned SpecEdgeGroup = 10;
localparam int unsigned SpecEdgeStartToLaunch = 2 + SpecEdgeGroup;  // run start, groups passed over
localparam int unsigned SpecEdgeReports = 16;  // launch decision to the first operation
localparam int unsigned SpecEdgeDrain = 8;  // last operation to the finish, analysis aside
localparam int unsigned SpecEdgeIrq = 3;  // finish to irq_o
localparam int unsigned SpecEdgeReadAddr = 4 * 37 + 2;
localparam int unsigned SpecEdgeOtherAddr = 4 * 12 + 1;

typedef struct {
  longint unsigned launch;
  longint unsigned first_op;
  longint unsigned last_op;
  longint unsigned analysis_cycles;
  longint unsigned finish;
} spec_edge_t;

// Cycles in which memory 43 reached its array, its read data and the first
// cycle of irq_o high, sampled at every falling edge while the watch is on
bit                               spec_edge_watch = 1'b0;
bit                               spec_edge_reading = 1'b0;
longint unsigned                  spec_edge_ops            [$];
logic            [MaxLogBits-1:0] spec_edge_rdata          [longint unsigned];
longint unsigned                  spec_edge_irq = 0;
longint unsigned                  spec_edge_count_q = 0;

always @(negedge clk) begin
  if (spec_edge_watch) begin
    longint unsigned count;
    count = abr_dpi_access_count(SpecEdgeMem);
    if (count - spec_edge_count_q > 1)
      tb_error($sformatf(
               "memory %0d made %0d array accesses in cycle %0d",
               SpecEdgeMem,
               count - spec_edge_count_q,
               cycle - 1
               ));
    if (count != spec_edge_count_q) spec_edge_ops.push_back(cycle - 1);
    spec_edge_count_q      = count;
    spec_edge_rdata[cycle] = fn_rdata(SpecEdgeMem) & mem_mask(SpecEdgeMem);
    if (irq === 1'b1 && spec_edge_irq == 0) spec_edge_irq = cycle;
  end
end

// Clear the watch and the direct log, with IRQ_STATUS already clear
task automatic spec_edge_begin();
  reg_write(RegIrqStatus, 32'hF);
  spec_edge_ops.delete();
  spec_edge_rdata.delete();
  spec_edge_irq     = 0;
  spec_edge_count_q = abr_dpi_access_count(SpecEdgeMem);
  fn_direct_log.delete();
  fn_direct_trace = 1'b1;
  spec_edge_watch = 1'b1;
endtask

task automatic spec_edge_end();
  tb_idle(3);
  @(negedge clk);
  spec_edge_watch = 1'b0;
  fn_direct_trace = 1'b0;
endtask

// Cycle c relative to D and F
function automatic string spec_edge_at(input longint unsigned c, input spec_edge_t times);
  longint from_launch, from_finish;
  from_launch = longint'(c) - longint'(times.launch);
  from_finish = longint'(c) - longint'(times.finish);
  return $sformatf(
      "D%s%0d, F%s%0d",
      march_choose(
          from_launch < 0, "-", "+"
      ),
      from_launch < 0 ? -from_launch : from_launch,
      march_choose(
          from_finish < 0, "-", "+"
      ),
      from_finish < 0 ? -from_finish : from_finish
  );
endfunction

function automatic logic [3:0] spec_edge_done_bits(input logic [31:0] done1);
  return done1[SpecEdgeGroup*MemsPerGroup-32+:MemsPerGroup];
endfunction

// DONE1 read back to back until the group's bits show. The access phases
// of the last read without them and of the first read with them bracket
// the first cycle that shows the result.
task automatic spec_edge_poll_done(output longint unsigned clear_at,
                                   output longint unsigned shown_at);
  logic [31:0] data;
  clear_at = 0;
  shown_at = 0;
  for (int n = 0; n < 20_000 && shown_at == 0; n++) begin
    reg_read(RegDone1, data);
    if (spec_edge_done_bits(data) == 4'hF) shown_at = apb_rsp_cycle;
    else if (tb_mismatch(spec_edge_done_bits(data) != 4'h0))
      tb_error($sformatf("DONE1 0x%04h shows part of group %0d", data[15:0], SpecEdgeGroup));
    else clear_at = apb_rsp_cycle;
  end
  if (shown_at == 0) tb_fatal($sformatf("group %0d never showed its DONE bits", SpecEdgeGroup));
endtask

// The C model's prediction of memory 43 over the loaded program, which must
// record no failure, and the operations of its passes
function automatic longint unsigned spec_edge_predict(input int passes, input string what);
  march_cfg_t      cfg;
  int              predicted;
  longint unsigned ops;
  cfg           = march_default_cfg(AlgoProgram);
  cfg.retention = 0;
  predicted     = march_predict(SpecEdgeMem, cfg, 1'b1);
  ops           = spec_pass_accesses(SpecEdgeMem, 1'b1, passes);
  tb_check(predicted == 0 && longint'(abr_dpi_march_cycles()) == ops, $sformatf(
           "%s: C model predicts %0d records and %0d operations, none and %0d expected",
           what,
           predicted,
           abr_dpi_march_cycles(),
           ops
           ));
  return ops;
endfunction

// D and F of the last run. D is the START access plus the run start and the
// ten groups passed over, and the first operation must come 16 cycles after
// it. The operations run back to back for the length of the March, and no
// other array access may come before F. F is the last operation plus 8 + A,
// and irq_o must rise 3 cycles after it.
task automatic spec_edge_times(input longint unsigned accepted, input longint unsigned ops,
                               input string what, output spec_edge_t times);
  logic [31:0] data;
  int unsigned in_march, late;
  reg_read(RegAnalysisCycles, data);
  times.launch          = accepted + SpecEdgeStartToLaunch;
  times.analysis_cycles = longint'(data[15:0]);
  times.first_op        = 0;
  foreach (spec_edge_ops[i]) begin
    if (spec_edge_ops[i] > times.launch) begin
      times.first_op = spec_edge_ops[i];
      break;
    end
  end
  if (tb_mismatch(times.first_op == 0))
    tb_fatal($sformatf("%s: no array access of memory %0d after D", what, SpecEdgeMem));
  times.last_op = times.first_op + ops - 1;
  times.finish  = times.last_op + SpecEdgeDrain + times.analysis_cycles;

  if (tb_mismatch(times.first_op != times.launch + SpecEdgeReports))
    tb_error($sformatf(
             "%s: START accepted in cycle %0d gives D = %0d, first operation in cycle %0d gives D = %0d",
             what,
             accepted,
             times.launch,
             times.first_op,
             times.first_op - SpecEdgeReports
             ));
  in_march = 0;
  late     = 0;
  foreach (spec_edge_ops[i]) begin
    if (spec_edge_ops[i] >= times.first_op && spec_edge_ops[i] <= times.last_op) in_march++;
    if (spec_edge_ops[i] > times.last_op && spec_edge_ops[i] <= times.finish) late++;
  end
  if (tb_mismatch(in_march != ops || late != 0))
    tb_error($sformatf(
             "%s: %0d array accesses in the %0d cycles of the March from cycle %0d, %0d more up to F = %0d",
             what,
             in_march,
             ops,
             times.first_op,
             late,
             times.finish
             ));
  if (tb_mismatch(spec_edge_irq <= accepted || spec_edge_irq != times.finish + SpecEdgeIrq))
    tb_error($sformatf(
             "%s: last operation %0d + 8 + A (%0d) gives F = %0d, irq_o rising in cycle %0d gives F = %0d",
             what,
             times.last_op,
             times.analysis_cycles,
             times.finish,
             spec_edge_irq,
             spec_edge_irq - SpecEdgeIrq
             ));
  tb_info($sformatf(
          "%s: START %0d, D %0d, operations %0d to %0d, A %0d, F %0d, irq_o %0d",
          what,
          accepted,
          times.launch,
          times.first_op,
          times.last_op,
          times.analysis_cycles,
          times.finish,
          spec_edge_irq
          ));
endtask

function automatic void spec_edge_done_check(input spec_edge_t times,
                                             input longint unsigned clear_at,
                                             input longint unsigned shown_at, input string what);
  if (tb_mismatch(clear_at > times.finish || shown_at < times.finish + 1))
    tb_error($sformatf(
             "%s: DONE1 clear in cycle %0d and set in cycle %0d, the result due in cycle F + 1 = %0d",
             what,
             clear_at,
             shown_at,
             times.finish + 1
             ));
  tb_info($sformatf(
          "%s: DONE1 clear in cycle %s, set in cycle %s",
          what,
          spec_edge_at(
              clear_at, times
          ),
          spec_edge_at(
              shown_at, times
          )
          ));
endfunction

// Reads of memory 43 in every cycle across the run of a March with writes,
// {up or down (w1), up (r1)}, over known words
task automatic spec_edge_reads(input logic [NumMems-1:0] group);
  logic [MaxLogBits-1:0] old_word, new_word, other, seen;
  spec_edge_t times;
  longint unsigned accepted, ops, clear_at, shown_at, first_read, last_read, reads;
  int unsigned early, zero, unsure, later, wrong;
  string what;
  what = "reads";

  // Known words and the prediction of the March
  for (int m = 0; m < NumMems; m++) if (group[m]) tb_dpi_mem_fill(m, 2, 700 + m);
  spec_program('{SpecElemW1, SpecElemR1Last});
  ops = spec_edge_predict(2, what);
  spec_image_take(group);
  old_word = spec_logical(SpecEdgeMem, SpecEdgeReadAddr / ColMux, SpecEdgeReadAddr % ColMux, -1, 0);
  tb_check(old_word != '0, $sformatf(
           "%s: word 0x%03h of memory %0d is zero", what, SpecEdgeReadAddr, SpecEdgeMem));

  // A read in every cycle from before the START access until well after F
  spec_edge_begin();
  spec_edge_reading = 1'b1;
  fork
    begin
      longint unsigned at;
      at = cycle + 2;
      while (spec_edge_reading) begin
        fn_present_at(SpecEdgeMem, 1'b0, SpecEdgeReadAddr, '0, at);
        at++;
      end
    end
    begin
      tb_idle(20);
      spec_start(group, ModeTest, 1, 8, AlgoProgram);
      accepted = apb_rsp_cycle;
      spec_edge_poll_done(clear_at, shown_at);
      tb_idle(40);
      spec_edge_reading = 1'b0;
    end
  join
  spec_edge_end();
  spec_wait_done(20_000);
  spec_edge_times(accepted, ops, what, times);
  spec_edge_done_check(times, clear_at, shown_at, what);
  spec_expect_summary(group, '0, what);

  // The words after the March are its prediction
  tb_check(abr_dpi_march_state_diff(SpecEdgeMem) == 0, $sformatf(
           "%s: memory %0d differs from the predicted contents in %0d cells",
           what,
           SpecEdgeMem,
           abr_dpi_march_state_diff(
               SpecEdgeMem
           )
           ));
  spec_image_take(group);
  new_word = spec_logical(SpecEdgeMem, SpecEdgeReadAddr / ColMux, SpecEdgeReadAddr % ColMux, -1, 0);
  tb_check(new_word != old_word && new_word != '0, $sformatf(
           "%s: word 0x%03h holds 0x%0h after the March and held 0x%0h",
           what,
           SpecEdgeReadAddr,
           new_word,
           old_word
           ));

  // Every read: the stored word up to D, zero from D + 1 to F, the read of
  // cycle F unchecked, the word after the March from F + 2
  early      = 0;
  zero       = 0;
  unsure     = 0;
  later      = 0;
  wrong      = 0;
  reads      = 0;
  first_read = 0;
  last_read  = 0;
  foreach (fn_direct_log[i]) begin
    fn_direct_t                       entry;
    longint unsigned                  shown;
    logic            [MaxLogBits-1:0] want;
    entry = fn_direct_log[i];
    if (entry.mem != SpecEdgeMem || entry.we || entry.addr != SpecEdgeReadAddr) continue;
    if (reads == 0) first_read = entry.cycle;
    last_read = entry.cycle;
    reads++;
    shown = entry.cycle + 1;
    if (shown == times.finish + 1) begin
      unsure++;
      continue;
    end
    if (shown <= times.launch) begin
      want = old_word;
      early++;
    end else if (shown <= times.finish) begin
      want = '0;
      zero++;
    end else begin
      want = new_word;
      later++;
    end
    seen = spec_edge_rdata.exists(shown) ? spec_edge_rdata[shown] : 'x;
    if (tb_mismatch(seen !== want)) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf(
                 "%s: read presented in cycle %s shows 0x%0h in the next cycle, expected 0x%0h",
                 what,
                 spec_edge_at(
                     entry.cycle, times
                 ),
                 seen,
                 want
                 ));
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d reads wrong", what, wrong));
  tb_check(reads == last_read - first_read + 1 && fn_direct_log.size() == reads, $sformatf(
           "%s: %0d direct accesses, %0d reads of memory %0d from cycle %0d to %0d",
           what,
           fn_direct_log.size(),
           reads,
           SpecEdgeMem,
           first_read,
           last_read
           ));
  tb_check(early >= 16 && later >= 16 && unsure == 1 && zero == times.finish - times.launch,
           $sformatf(
           "%s: %0d reads before D, %0d zero, %0d at F and %0d after, with F - D = %0d",
           what,
           early,
           zero,
           unsure,
           later,
           times.finish - times.launch
           ));
  tb_info($sformatf(
          "%s: reads from %s to %s, %0d before D, %0d zero, %0d after F + 1",
          what,
          spec_edge_at(
              first_read, times
          ),
          spec_edge_at(
              last_read, times
          ),
          early,
          zero,
          later
          ));

  // Read data holds through idle cycles and a write, until the next read
  other = fn_random_word(SpecEdgeMem);
  for (int n = 0; n < 6; n++) begin
    @(negedge clk);
    tb_check(fn_rdata(SpecEdgeMem) === new_word, $sformatf(
             "%s: read data 0x%0h in an idle cycle after the reads, 0x%0h read",
             what,
             fn_rdata(
                 SpecEdgeMem
             ),
             new_word
             ));
  end
  fn_access(SpecEdgeMem, 1'b1, SpecEdgeOtherAddr, other, seen);
  tb_check(seen === new_word, $sformatf(
           "%s: read data 0x%0h after a write, 0x%0h read before it", what, seen, new_word));
  fn_access(SpecEdgeMem, 1'b0, SpecEdgeOtherAddr, '0, seen);
  tb_check(seen === other, $sformatf(
           "%s: word 0x%03h reads 0x%0h, 0x%0h written", what, SpecEdgeOtherAddr, seen, other));
  for (int n = 0; n < 6; n++) begin
    @(negedge clk);
    tb_check(fn_rdata(SpecEdgeMem) === other, $sformatf(
             "%s: read data 0x%0h in an idle cycle, 0x%0h read", what, fn_rdata(SpecEdgeMem), other
             ));
  end
  spec_read_expect(SpecEdgeMem, SpecEdgeReadAddr, new_word, {what, ", after the idle cycles"});
endtask

// Writes of memory 43 in D, D + 1, F and F + 1 under a read-only March,
// up (r0), over zero words. A reference run with the writes of D and D + 1
// gives F as an offset from the START access, and two more runs add the
// writes of F and F + 1 there, one reading DONE1 in F and one in F + 1.
task automatic spec_edge_writes(input logic [NumMems-1:0] group);
  spec_edge_t times;
  longint unsigned ops, finish_offset, clear_at, shown_at;
  logic        [MaxLogBits-1:0] words[4];
  int unsigned                  addrs[4];
  addrs = '{4 * 5, 4 * 9 + 1, 4 * 50 + 2, 4 * 63 + 3};
  for (int k = 0; k < 4; k++) begin
    words[k]    = fn_random_word(SpecEdgeMem);
    words[k][k] = 1'b1;
  end
  spec_program('{SpecElemR0Last});
  finish_offset = 0;
  for (int run = 0; run < 3; run++) begin
    logic            [31:0] data;
    longint unsigned        accepted;
    longint unsigned        at       [4];
    bit                     on_time;
    int unsigned stored, dropped;
    string what;
    what = run == 0 ? "reference write run" : $sformatf("write run %0d", run);

    for (int m = 0; m < NumMems; m++) if (group[m]) tb_dpi_mem_fill(m, 0, 0);
    ops = spec_edge_predict(1, what);
    spec_image_take(group);

    spec_edge_begin();
    spec_start(group, ModeTest, 1, 8, AlgoProgram);
    accepted = apb_rsp_cycle;
    at[0]    = accepted + SpecEdgeStartToLaunch;
    at[1]    = at[0] + 1;
    at[2]    = accepted + finish_offset;
    at[3]    = at[2] + 1;
    fork
      begin
        for (int k = 0; k < (run == 0 ? 2 : 4); k++)
        fn_present_at(SpecEdgeMem, 1'b1, addrs[k], words[k], at[k]);
      end
      begin
        if (run == 0) spec_edge_poll_done(clear_at, shown_at);
        else begin
          reg_read_at(RegDone1, at[run+1], data, on_time);
          if (tb_mismatch(!on_time))
            tb_error($sformatf("%s: DONE1 not read in cycle %0d", what, at[run+1]));
        end
      end
    join
    spec_wait_done(20_000);
    spec_edge_end();
    spec_edge_times(accepted, ops, what, times);
    if (run == 0) finish_offset = times.finish - accepted;
    else
      tb_check(times.finish == at[2], $sformatf(
               "%s: F = %0d, cycle %0d after the START access as in the reference run expected",
               what,
               times.finish,
               at[2]
               ));
    if (run == 0) spec_edge_done_check(times, clear_at, shown_at, what);
    else
      tb_check(spec_edge_done_bits(data) == (at[run+1] > times.finish ? 4'hF : 4'h0), $sformatf(
               "%s: DONE1 0x%04h in cycle %s", what, data[15:0], spec_edge_at(at[run+1], times)));

    // Each write presented where planned, and stored unless in D + 1 to F
    stored  = 0;
    dropped = 0;
    foreach (fn_direct_log[i]) begin
      fn_direct_t entry;
      entry = fn_direct_log[i];
      if (tb_mismatch(i >= 4 || !entry.we || entry.cycle != at[i]))
        tb_error($sformatf(
                 "%s: write %0d presented in cycle %0d, planned in cycle %0d",
                 what,
                 i,
                 entry.cycle,
                 i < 4 ? at[i] : 0
                 ));
      if (entry.cycle > times.launch && entry.cycle <= times.finish) begin
        dropped++;
        continue;
      end
      stored++;
      spec_image_put(entry.mem, int'(entry.addr) / ColMux, int'(entry.addr) % ColMux, entry.wdata,
                     -1, 0);
    end
    tb_check(fn_direct_log.size() == (run == 0 ? 2 : 4) && stored == dropped, $sformatf(
             "%s: %0d writes presented, %0d stored and %0d dropped by the rule",
             what,
             fn_direct_log.size(),
             stored,
             dropped
             ));
    spec_image_check(what);
    for (int k = 0; k < 4; k++)
    spec_read_expect(SpecEdgeMem, addrs[k], spec_logical(
                     SpecEdgeMem, addrs[k] / ColMux, addrs[k] % ColMux, -1, 0), {
                     what, ", written word read back"});

    // The word written in D is stored before the March reads it
    spec_expect_summary(group, NumMems'(1) << SpecEdgeMem, what);
  end
endtask

// A functional access to tracker 43 from D + 1 to F is dropped, and read
// data is zero from D + 1 to F and undefined in F + 1
task automatic spec_fn_group_edges();
  logic [NumMems-1:0] group;
  group = repair_group_mask(SpecEdgeGroup);
  repair_clear_faults();
  wait_loaded();
  reg_write(RegIrqEnable, 32'h1 << IrqDone);
  spec_edge_reads(group);
  spec_edge_writes(group);
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// DISPATCH
task automatic spec_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "spec_retest_passes":                 spec_retest_passes();
    "spec_budget_tag_global":             spec_budget_tag_global();
    "spec_second_run_status":             spec_second_run_status();
    "spec_run_no_memories":               spec_run_no_memories();
    "spec_budget_partial":                spec_budget_partial();
    "spec_selftest_stop":                 spec_selftest_stop();
    "spec_selftest_stop_broadcast_blank": spec_selftest_stop_broadcast_blank();
    "spec_selftest_stop_broadcast_full":  spec_selftest_stop_broadcast_full();
    "spec_dump_edges":                    spec_dump_edges();
    "spec_ist_resets":                    spec_ist_resets();
    "spec_rep_status_edges":              spec_rep_status_edges();
    "spec_stop_pause_last":               spec_stop_pause_last();
    "spec_settings_sampled":              spec_settings_sampled();
    "spec_fn_during_run":                 spec_fn_during_run();
    "spec_fuse_exact_fit":                spec_fuse_exact_fit();
    "spec_lanes_four":                    spec_lanes_four();
    "spec_busy_kinds":                    spec_busy_kinds();
    "spec_fuse_prog_unquiesced":          spec_fuse_prog_unquiesced();
    "spec_powerup_cycles_chain":          spec_powerup_cycles_chain();
    "spec_tag_pass2_no_global":           spec_tag_pass2_no_global();
    "spec_dump_wide":                     spec_dump_wide();
    "spec_fuse_pulse_edges":              spec_fuse_pulse_edges();
    "spec_stop_launch_sweep":             spec_stop_launch_sweep();
    "spec_tag_early_group":               spec_tag_early_group();
    "spec_selftest_passes":               spec_selftest_passes();
    "spec_irq_clear_race":                spec_irq_clear_race();
    "spec_chain_load_program":            spec_chain_load_program();
    "spec_steer_priority":                spec_steer_priority();
    "spec_ist_ack_stop_sweep":            spec_ist_ack_stop_sweep();
    "spec_dump_tap_reset":                spec_dump_tap_reset();
    "spec_quiesce_leave":                 spec_quiesce_leave();
    "spec_quiesce_rerequest":             spec_quiesce_rerequest();
    "spec_quiesce_same_cycle":            spec_quiesce_same_cycle();
    "spec_quiesce_reset_held":            spec_quiesce_reset_held();
    "spec_quiesce_reset_low":             spec_quiesce_reset_low();
    "spec_reset_macro_local_row":         spec_reset_macro_local_row();
    "spec_reset_macro_global_row":        spec_reset_macro_global_row();
    "spec_reset_macro_march":             spec_reset_macro_march();
    "spec_reset_macro_copy":              spec_reset_macro_copy();
    "spec_reset_macro_cam":               spec_reset_macro_cam();
    "spec_fn_group_edges":                spec_fn_group_edges();
    default:                              found = 1'b0;
  endcase
endtask
