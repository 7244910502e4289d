// Top-level tests of specified behaviour at the edges of the flows

// Programs in the programmed area: write then read, and write, read up, read down
localparam logic [20:0] SpecElemW0 = 21'h022002;
localparam logic [20:0] SpecElemR0Last = 21'h102000;
localparam logic [20:0] SpecElemR0Up = 21'h002000;
localparam logic [20:0] SpecElemR0DownLast = 21'h112000;

// Idle cycles of a memory that mark the end of a pass
localparam int unsigned SpecPassGap = 12;

// HELPERS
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

// The array of mem has been accessed at least min_accesses times from now
// and then rests for SpecPassGap cycles: one pass of a March is over
task automatic spec_wait_pass_end(input int mem, input longint unsigned min_accesses,
                                  input string what);
  longint unsigned base, last, quiet, waited;
  bit found;
  base   = abr_dpi_access_count(mem);
  last   = base;
  quiet  = 0;
  waited = 0;
  found  = 1'b0;
  while (!found && waited < 400_000) begin
    @(posedge clk);
    waited++;
    if (abr_dpi_access_count(mem) != last) begin
      last  = abr_dpi_access_count(mem);
      quiet = 0;
    end else begin
      quiet++;
      if (last - base >= min_accesses && quiet >= SpecPassGap) found = 1'b1;
    end
  end
  if (!found) tb_fatal($sformatf("%s: no end of a pass of memory %0d seen", what, mem));
  tb_info($sformatf("%s: pass of memory %0d over, %0d accesses", what, mem, last - base));
endtask

task automatic spec_expect_state(input int mem, input abr_mem_status_e state, input int passes,
                                 input string what);
  abr_mem_info_t info;
  mem_status(mem, info);
  if (info.state != state || (passes >= 0 && int'(info.passes) != passes))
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
  if (done != done_want || fail != fail_want)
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
    if (int'(rec.mem) != mem || !(int'(rec.row) inside {rows}))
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
  if (!seen.exists(rows[i]))
    tb_error($sformatf("%s: no retest record for memory %0d row %0d", what, mem, rows[i]));
endfunction

// TESTS
// Failures that appear only on retest: a stuck cell lands on tracker 41
// after the test pass and another after the first retest. With three
// repair passes the memory ends repaired after three passes. With two it
// ends in retest fail after two, and with one after one.
task automatic spec_retest_passes();
  logic [NumMems-1:0] mems;
  mems = repair_group_mask(10);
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
    spec_wait_pass_end(41, 2000, {what, ", test pass"});
    repair_stuck(41, 30, 2, 10, 1);
    late_rows.push_back(30);
    if (passes >= 2) begin
      spec_wait_pass_end(41, 2000, {what, ", first retest"});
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
    if (data[15:12] != 0) begin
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
      if (words[i] !== exp_word) begin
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
    if (data[15:12] != 0 || cycle > 3_000_000) begin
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

// DISPATCH
task automatic spec_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "spec_retest_passes":     spec_retest_passes();
    "spec_budget_tag_global": spec_budget_tag_global();
    "spec_second_run_status": spec_second_run_status();
    "spec_run_no_memories":   spec_run_no_memories();
    "spec_budget_partial":    spec_budget_partial();
    "spec_selftest_stop":     spec_selftest_stop();
    "spec_dump_edges":        spec_dump_edges();
    "spec_ist_resets":        spec_ist_resets();
    "spec_rep_status_edges":  spec_rep_status_edges();
    default:                  found = 1'b0;
  endcase
endtask
