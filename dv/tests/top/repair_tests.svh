// End-to-end repair tests

// FAULT BOOKKEEPING
typedef struct {
  int mem;
  int row;
  int col;
  int bit_pos;
} repair_cell_t;

repair_cell_t repair_cells[$];
logic [NumMems-1:0] repair_faulty = '0;
bit repair_check_cells = 1'b1;  // test records must name injected cells

localparam logic [NumMems-1:0] RepairAllMems = '1;

function automatic logic [NumMems-1:0] repair_group_mask(input int group);
  return NumMems'(48'hF) << (4 * group);
endfunction

function automatic void repair_clear_faults();
  tb_dpi_fault_clear(-1);
  for (int m = 0; m < NumMems; m++) begin
    tb_dpi_fault_clear(m);
    fn_hot_rows[m].delete();
  end
  repair_cells.delete();
  repair_faulty = '0;
endfunction

function automatic void repair_stuck(input int mem, input int row, input int col, input int bit_pos,
                                     input int value);
  repair_cell_t entry;
  int           rc;
  rc = tb_dpi_fault_stuck(mem, row, col, bit_pos, value);
  if (rc != 0)
    tb_error($sformatf(
             "fault injection refused: mem %0d row %0d col %0d bit %0d", mem, row, col, bit_pos));
  entry = '{mem, row, col, bit_pos};
  repair_cells.push_back(entry);
  repair_faulty[mem] = 1'b1;
  if (row < int'(mem_rows(mem)) && !(row inside {fn_hot_rows[mem]}))
    fn_hot_rows[mem].push_back(row);
endfunction

function automatic bit repair_is_cell(input int mem, input int row, input int col,
                                      input int bit_pos);
  foreach (repair_cells[i])
  if (repair_cells[i].mem == mem && repair_cells[i].row == row && repair_cells[i].col == col &&
        repair_cells[i].bit_pos == bit_pos)
    return 1'b1;
  return 1'b0;
endfunction

// Random faults that local spares can always cover: up to the local spare
// rows of faulty rows with one to three cells each, and up to the local spare
// columns of faulty bits with one cell or three to four cells in other rows.
// At most eight rows fail, so the bitmap never fills.
function automatic void repair_random_faults(input int mem);
  int rows     [$];
  int loc_cols;
  int num_rows, num_cols;
  loc_cols = (mem < NumTagMems) ? TagLocCols : MaxLocCols;
  if ($urandom % 5 == 0) return;
  num_rows = $urandom % (MaxLocRows + 1);
  num_cols = $urandom % (loc_cols + 1);
  if (num_rows + num_cols == 0) num_rows = 1;
  for (int r = 0; r < num_rows; r++) begin
    int row, cells;
    do row = $urandom % mem_rows(mem); while (row inside {rows});
    rows.push_back(row);
    cells = 1 + $urandom % 3;
    for (int c = 0; c < cells; c++)
    repair_stuck(mem, row, $urandom % ColMux, $urandom % mem_bits(mem), $urandom % 2);
  end
  for (int k = 0; k < num_cols; k++) begin
    int bit_pos, cells;
    bit_pos = $urandom % mem_bits(mem);
    cells   = ($urandom % 2 == 0) ? 1 : 3 + $urandom % 2;
    for (int c = 0; c < cells; c++) begin
      int row;
      do row = $urandom % mem_rows(mem); while (row inside {rows});
      rows.push_back(row);
      repair_stuck(mem, row, $urandom % ColMux, bit_pos, $urandom % 2);
    end
  end
endfunction

// RUN HELPERS
task automatic repair_run(input logic [NumMems-1:0] mems, input abr_mode_e mode,
                          input int unsigned budget, input logic [31:0] runopt = 32'h10,
                          input abr_algo_e algo = AlgoMarchCm,
                          input longint unsigned limit = 3_000_000);
  bit err;
  quiesce(1'b1);
  run_setup(mode, 1, budget, algo, mems, runopt);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  active_seen = '0;
  active_max  = 0;
  run_start(err);
  if (err) tb_fatal("CMD.START refused with the access open");
  run_wait(limit);
  fn_forget(mems);
  tb_info($sformatf("run done: %0d records, at most %0d memories active", rec_log.size(), active_max
          ));
endtask

// Final states, DONE and FAIL after a repair run in which every faulty
// memory must end repaired and every other enabled memory pass
task automatic repair_expect_repaired(input logic [NumMems-1:0] mems, input string what);
  logic [NumMems-1:0] done, fail;
  abr_mem_info_t info;
  run_summary(done, fail);
  tb_check(done == mems, $sformatf("%s: DONE 0x%012h, expected 0x%012h", what, done, mems));
  tb_check(fail == '0, $sformatf("%s: FAIL 0x%012h, expected none", what, fail));
  for (int m = 0; m < NumMems; m++) begin
    abr_mem_status_e expected;
    if (!mems[m]) continue;
    expected = repair_faulty[m] ? StRepaired : StPass;
    mem_status(m, info);
    if (tb_mismatch(info.state != expected))
      tb_error($sformatf("%s: memory %0d state %0d, expected %0d", what, m, info.state, expected));
  end
endtask

// Records of the last run: no retest failure, every faulty memory detected,
// and every test-pass failure lies on an injected cell
function automatic void repair_check_records(input logic [NumMems-1:0] mems, input string what);
  logic        [NumMems-1:0] detected;
  int unsigned               retest_fails;
  detected     = '0;
  retest_fails = 0;
  foreach (rec_log[i]) begin
    abr_fail_rec_t rec;
    abr_fail_sum_t summary;
    rec     = rec_log[i].rec;
    summary = abr_fail_sum_t'(rec[$bits(abr_fail_sum_t)-1:0]);
    if (rec.report) continue;
    if (tb_mismatch(!mems[rec.mem])) begin
      tb_error($sformatf("%s: record for memory %0d, which is not enabled", what, rec.mem));
      continue;
    end
    if (tb_mismatch(!rec.test)) begin
      retest_fails++;
      if (retest_fails <= 4)
        tb_error($sformatf(
                 "%s: retest failure mem %0d row %0d col %0d lo %0d hi %0d at %0d",
                 what,
                 rec.mem,
                 rec.row,
                 rec.col,
                 summary.lo,
                 summary.hi,
                 rec_log[i].cycle
                 ));
      continue;
    end
    detected[rec.mem] = 1'b1;
    if (tb_mismatch(
            repair_check_cells && (!repair_is_cell(
                rec.mem, rec.row, rec.col, summary.lo
            ) || !repair_is_cell(
                rec.mem, rec.row, rec.col, summary.hi))
        ))
      tb_error($sformatf(
               "%s: record mem %0d row %0d col %0d lo %0d hi %0d names no injected cell",
               what,
               rec.mem,
               rec.row,
               rec.col,
               summary.lo,
               summary.hi
               ));
  end
  tb_check((detected & repair_faulty & mems) == (repair_faulty & mems), $sformatf(
           "%s: faulty memories 0x%012h, detected 0x%012h", what, repair_faulty & mems, detected));
endfunction

// Home-node traffic through the steered memories, rows on spares preferred
task automatic repair_traffic(input logic [NumMems-1:0] mems, input int unsigned cycles,
                              input string what);
  longint unsigned errors_before;
  quiesce(1'b0);
  fn_clear_stats();
  fn_allow  = mems;
  fn_rate   = 60;
  fn_enable = 1'b1;
  tb_idle(cycles);
  fn_enable = 1'b0;
  tb_idle(4);
  fn_allow = '1;
  tb_check(fn_min_checked(mems) >= 20, $sformatf(
           "%s: only %0d functional reads checked", what, fn_min_checked(mems)));
  for (int m = 0; m < NumMems; m++) begin
    longint unsigned hot_checks;
    if (!mems[m] || fn_hot_rows[m].size() == 0) continue;
    hot_checks = 0;
    foreach (fn_written[m][i]) if (fn_written[m][i] / ColMux inside {fn_hot_rows[m]}) hot_checks++;
    tb_check(hot_checks > 0, $sformatf("%s: no word written in a faulty row of memory %0d", what, m
             ));
  end
endtask

// Word read through the functional port right after it was written
task automatic repair_word_check(input int mem, input int addr, input logic [MaxLogBits-1:0] data,
                                 output bit ok);
  logic [MaxLogBits-1:0] seen;
  fn_access(mem, 1'b1, addr, data, seen);
  fn_access(mem, 1'b0, addr, '0, seen);
  ok = (seen == (data & mem_mask(mem)));
endtask

task automatic repair_query(input abr_rep_rec_t rec, output logic [31:0] status);
  reg_write(RegRepSel, 32'(rec));
  do reg_read(RegRepStatus, status); while (status[0]);
endtask

task automatic repair_write_record(input abr_rep_rec_t rec, output logic [31:0] status);
  reg_write(RegRepWr, 32'(rec));
  do reg_read(RegRepStatus, status); while (status[0]);
endtask

// Local spares of a data buffer or tracker that serve a cell, by query
task automatic repair_covered(input int mem, input int row, input int bit_pos, output bit covered,
                              output int used);
  logic [31:0] status;
  covered = 1'b0;
  used    = 0;
  for (int k = 0; k < 2; k++) begin
    for (int spare = 0; spare < 2; spare++) begin
      repair_query(repair_rec(k == 0 ? RepLocRow : RepLocCol, mem, spare, 0, 0), status);
      if (status[2] && status[3]) begin
        used++;
        if (status[24:16] == (k == 0 ? row : bit_pos)) covered = 1'b1;
      end
    end
  end
endtask

function automatic abr_rep_rec_t repair_rec(input abr_rep_kind_e kind, input int target,
                                            input int spare, input int block, input int addr);
  abr_rep_rec_t rec;
  rec.kind   = kind;
  rec.target = MemW'(target);
  rec.spare  = 1'(spare);
  rec.block  = BlockW'(block);
  rec.addr   = LogRowW'(addr);
  return rec;
endfunction

// Every injected cell in the logical space of a memory is served by an
// enabled local spare, and the spare counts in MEM_STATUS match the spares
// enabled, read back over REP_SEL
task automatic repair_check_spares(input logic [NumMems-1:0] mems, input string what);
  quiesce(1'b1);
  for (int m = 0; m < NumMems; m++) begin
    int rows[$], bits[$];
    abr_mem_info_t        info;
    logic          [31:0] status;
    if (!mems[m]) continue;
    for (int k = 0; k < 2; k++) begin
      for (int spare = 0; spare < 2; spare++) begin
        repair_query(repair_rec(k == 0 ? RepLocRow : RepLocCol, m, spare, 0, 0), status);
        if (status[2] && status[3]) begin
          if (k == 0) rows.push_back(int'(status[24:16]));
          else bits.push_back(int'(status[24:16]));
        end
      end
    end
    // A global row serves all four blocks of its tag group, and a common
    // column the block it names
    if (m < NumTagMems) begin
      for (int spare = 0; spare < 2; spare++) begin
        repair_query(repair_rec(RepGlbRow, m / 4, spare, 0, 0), status);
        if (status[2] && status[3]) rows.push_back(int'(status[24:16]));
        repair_query(repair_rec(RepComCol, m / 4, spare, 0, 0), status);
        if (status[2] && status[3] && int'(status[5:4]) == m % 4)
          bits.push_back(int'(status[24:16]));
      end
    end
    mem_status(m, info);

    if (tb_mismatch(int'(info.new_rows) != rows.size() || int'(info.new_cols) != bits.size()))
      tb_error($sformatf(
               "%s: memory %0d MEM_STATUS counts %0d rows %0d columns, enabled %0d and %0d",
               what,
               m,
               info.new_rows,
               info.new_cols,
               rows.size(),
               bits.size()
               ));
    foreach (repair_cells[i]) begin
      if (repair_cells[i].mem != m || repair_cells[i].row >= int'(mem_rows(
              m
          )) || repair_cells[i].bit_pos >= int'(mem_bits(
              m
          )))
        continue;
      if (tb_mismatch(
              !(repair_cells[i].row inside {rows}) && !(repair_cells[i].bit_pos inside {bits})
          ))
        tb_error($sformatf(
                 "%s: memory %0d cell row %0d bit %0d served by no spare",
                 what,
                 m,
                 repair_cells[i].row,
                 repair_cells[i].bit_pos
                 ));
    end
  end
  quiesce(1'b0);
endtask

// Every word the traffic wrote, read back outside the shadow and compared with it
task automatic repair_read_back(input logic [NumMems-1:0] mems, input string what);
  int unsigned wrong;
  wrong = 0;
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m]) continue;
    foreach (fn_written[m][i]) begin
      logic [MaxLogBits-1:0] data;
      int                    key;
      key = fn_key(m, fn_written[m][i]);
      if (!fn_shadow.exists(key)) continue;
      fn_access(m, 1'b0, fn_written[m][i], '0, data);
      if (tb_mismatch((data & mem_mask(m)) !== fn_shadow[key])) begin
        wrong++;
        if (wrong <= 4)
          tb_error($sformatf(
                   "%s: mem %0d addr 0x%0h reads 0x%0h, written 0x%0h",
                   what,
                   m,
                   fn_written[m][i],
                   data & mem_mask(
                       m
                   ),
                   fn_shadow[key]
                   ));
      end
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d words differ from what was written", what, wrong));
endtask

// TESTS
task automatic repair_fn_traffic();
  repair_clear_faults();
  wait_loaded();
  repair_traffic(RepairAllMems, 3000, "no repair");
  repair_read_back(RepairAllMems, "no repair");
endtask

task automatic repair_all_random();
  void'($urandom(7));
  repair_clear_faults();
  for (int m = 0; m < NumMems; m++) repair_random_faults(m);
  tb_info($sformatf("%0d cells on memories 0x%012h", repair_cells.size(), repair_faulty));
  tb_check($countones(repair_faulty) >= 30, "fewer faulty memories than intended");
  wait_loaded();
  repair_run(RepairAllMems, ModeRepair, 8);
  repair_expect_repaired(RepairAllMems, "all memories");
  repair_check_records(RepairAllMems, "all memories");
  begin
    logic [31:0] data;
    reg_read(RegAnalysisCycles, data);
    tb_info($sformatf("ANALYSIS_CYCLES %0d", data));
    tb_check(data[15:0] != 0 && data[15:0] <= AnalysisCap, $sformatf(
             "ANALYSIS_CYCLES %0d outside 1 to %0d", data[15:0], AnalysisCap));
  end
  repair_check_spares(RepairAllMems, "all memories");
  tb_check(active_seen == RepairAllMems, $sformatf("memories never active 0x%012h", ~active_seen));
  repair_traffic(RepairAllMems, 3000, "all memories");
endtask

// The functional checker sees unrepaired faults, and only where they are
task automatic repair_fn_control();
  logic [NumMems-1:0] faulty;
  repair_clear_faults();
  repair_stuck(2, 100, 0, 5, 1);
  repair_stuck(2, 100, 1, 6, 0);
  repair_stuck(33, 9, 2, 143, 1);
  repair_stuck(46, 60, 3, 0, 0);
  faulty = repair_faulty;
  wait_loaded();
  fn_quiet = 1'b1;
  repair_traffic(RepairAllMems, 3000, "unrepaired faults");
  fn_quiet = 1'b0;
  tb_check(fn_mem_errors == faulty, $sformatf(
           "functional mismatches on memories 0x%012h, faults on 0x%012h", fn_mem_errors, faulty));
endtask

// Second random map with fast-column complement order over two backgrounds
task automatic repair_all_random_order();
  void'($urandom(21));
  repair_clear_faults();
  for (int m = 0; m < NumMems; m++) repair_random_faults(m);
  wait_loaded();
  repair_run(RepairAllMems, ModeRepair, 8, 32'h33);
  repair_expect_repaired(RepairAllMems, "fast-column complement");
  repair_check_records(RepairAllMems, "fast-column complement");
  repair_check_spares(RepairAllMems, "fast-column complement");
  repair_traffic(RepairAllMems, 2000, "fast-column complement");
endtask

// Test-only and analyze modes report without enabling a spare
task automatic repair_modes();
  abr_mem_info_t info;
  logic [NumMems-1:0] done, fail;
  bit covered;
  int used;
  repair_clear_faults();
  repair_stuck(41, 12, 1, 30, 1);
  repair_stuck(41, 40, 2, 31, 0);
  wait_loaded();
  for (int mode = 0; mode < 2; mode++) begin
    repair_run(repair_group_mask(10), abr_mode_e'(mode), 8);
    run_summary(done, fail);
    tb_check(done == repair_group_mask(10) && fail == NumMems'(1) << 41, $sformatf(
             "mode %0d: DONE 0x%012h FAIL 0x%012h", mode, done, fail));
    mem_status(41, info);
    tb_check(info.state == (mode == 0 ? StFail : StRepairable), $sformatf(
             "mode %0d: memory 41 state %0d", mode, info.state));
    mem_status(40, info);
    tb_check(info.state == StPass, $sformatf("mode %0d: memory 40 state %0d", mode, info.state));
    quiesce(1'b1);
    repair_covered(41, 12, 30, covered, used);
    tb_check(used == 0, $sformatf("mode %0d: %0d spares of memory 41 enabled", mode, used));
    quiesce(1'b0);
  end
endtask

// Stuck bit in row 7 and in unused spare row 0 of a data buffer
task automatic repair_defective_spare_row_retest();
  repair_clear_faults();
  repair_stuck(32, 7, 1, 50, 1);
  repair_stuck(32, DbufRows, 2, 90, 0);
  wait_loaded();
  repair_run(repair_group_mask(8), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(8), "defective spare row");
  repair_check_records(repair_group_mask(8), "defective spare row");
  repair_check_spares(repair_group_mask(8), "defective spare row");
  repair_traffic(repair_group_mask(8), 1500, "defective spare row");
endtask

// A defective spare column slot: bit 3 fails in three rows, so it needs a
// spare column, and local column 0 (slot 144) is stuck
task automatic repair_spare_col_defect();
  logic [31:0] status;
  repair_clear_faults();
  repair_stuck(33, 10, 0, 3, 1);
  repair_stuck(33, 20, 1, 3, 0);
  repair_stuck(33, 30, 2, 3, 1);
  repair_stuck(33, 40, 3, 3, 0);
  repair_stuck(33, 5, 0, DbufBits, 1);
  repair_stuck(33, 6, 1, DbufBits, 0);
  wait_loaded();
  repair_run(repair_group_mask(8), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(8), "defective spare column");
  repair_check_records(repair_group_mask(8), "defective spare column");
  quiesce(1'b1);
  repair_query(repair_rec(RepLocCol, 33, 0, 0, 0), status);
  tb_check(status[2] && !status[3], $sformatf(
           "defective local column 0 of memory 33 allocated, REP_STATUS 0x%08h", status));
  repair_query(repair_rec(RepLocCol, 33, 1, 0, 0), status);
  tb_check(status[2] && status[3] && status[24:16] == 3, $sformatf(
           "local column 1 of memory 33 should serve bit 3, REP_STATUS 0x%08h", status));
  repair_traffic(repair_group_mask(8), 1500, "defective spare column");
endtask

// More distinct faulty rows than bitmap entries
task automatic repair_early_verdict();
  abr_mem_info_t        info;
  logic          [31:0] data;
  longint unsigned start, normal_cycles, early_cycles;
  bit seen_early_running;

  // Reference duration of a fault-free group
  repair_clear_faults();
  wait_loaded();
  start = cycle;
  repair_run(repair_group_mask(10), ModeRepair, 8);
  normal_cycles = cycle - start;

  // One memory with BitmapDepth + 2 faulty rows, each on its own bit
  for (int r = 0; r < BitmapDepth + 2; r++) repair_stuck(40, 3 + 5 * r, r % ColMux, 7 * r, 1);
  quiesce(1'b1);
  run_setup(ModeRepair, 1, 8, AlgoMarchCm, repair_group_mask(10));
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegCmd, 32'h1);
  seen_early_running = 1'b0;
  forever begin
    reg_read(RegStatus, data);
    if (!data[StatusBusy]) break;
    mem_status(40, info);
    if (info.state == StUnrepair) begin
      mem_status(41, info);
      if (info.state == StRunning) seen_early_running = 1'b1;
    end
  end
  tb_check(seen_early_running, "memory 40 not unrepairable while its group was still running");
  mem_status(40, info);
  tb_check(info.state == StUnrepair && info.early, $sformatf(
           "memory 40 state %0d early %0d, expected unrepairable and early", info.state, info.early
           ));
  for (int m = 41; m < 44; m++) begin
    mem_status(m, info);
    tb_check(info.state == StPass, $sformatf("memory %0d state %0d, expected pass", m, info.state));
  end
  reg_expect(RegIrqStatus, 32'h5, 32'h5, "IRQ_STATUS.DONE and UNREP");
  reg_expect(RegFail1, 32'h100, 32'hFFFF, "FAIL1 with memory 40 unrepairable");
  reg_write(RegIrqStatus, 32'hF);

  // Every memory of the group unrepairable ends the March early
  for (int m = 41; m < 44; m++)
    for (int r = 0; r < BitmapDepth + 2; r++) repair_stuck(m, 2 + 5 * r, r % ColMux, 5 * r, 0);
  start = cycle;
  repair_run(repair_group_mask(10), ModeRepair, 8);
  early_cycles = cycle - start;
  for (int m = 40; m < 44; m++) begin
    mem_status(m, info);
    tb_check(
        info.state == StUnrepair && info.early, $sformatf(
        "memory %0d state %0d early %0d, expected early unrepairable", m, info.state, info.early));
  end
  tb_check(early_cycles < normal_cycles * 3 / 4, $sformatf(
           "group with every memory unrepairable took %0d cycles, fault-free %0d",
           early_cycles,
           normal_cycles
           ));
endtask

// All memories of a group fail in the same cycle
task automatic repair_same_cycle();
  int unsigned same;
  repair_clear_faults();
  for (int m = 36; m < 40; m++) begin
    repair_stuck(m, 17, 2, 11, 1);
    repair_stuck(m, 90, 1, 100, 0);
  end
  for (int m = 0; m < 4; m++) repair_stuck(m, 300, 3, 42, 1);
  wait_loaded();
  repair_run(repair_group_mask(0) | repair_group_mask(9), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(0) | repair_group_mask(9), "same cycle");
  repair_check_records(repair_group_mask(0) | repair_group_mask(9), "same cycle");

  // Four records of one lane in one cycle
  same = 0;
  foreach (rec_log[i]) begin
    int count;
    if (rec_log[i].rec.report || !rec_log[i].rec.test) continue;
    count = 0;
    foreach (rec_log[j])
    if (rec_log[j].cycle == rec_log[i].cycle && rec_log[j].lane == rec_log[i].lane &&
          !rec_log[j].rec.report)
      count++;
    if (count == 4) same++;
  end
  tb_check(same >= 8, $sformatf("only %0d records arrived four to a cycle", same));
  repair_traffic(repair_group_mask(0) | repair_group_mask(9), 1500, "same cycle");
endtask

// Budget checks on the data-buffer and tracker groups: launches in ascending
// group order, and never more than min(enabled, budget) memories at once
task automatic repair_budget(input int unsigned budget);
  longint unsigned               first_running[NumGroups];
  int unsigned                   max_groups;
  longint unsigned               first_report [NumGroups];
  logic            [NumMems-1:0] mems;
  mems = repair_group_mask(8) | repair_group_mask(9) | repair_group_mask(10) |
      repair_group_mask(11);
  repair_clear_faults();
  for (int g = 8; g < 12; g++) repair_stuck(4 * g + 1, 9 + g, 1, 20 + g, 1);
  wait_loaded();
  active_limit = active_limit_of(budget);
  repair_run_polled(mems, budget, 8, first_running, max_groups);
  active_limit = 0;
  tb_check(max_groups == 1, $sformatf("budget %0d: %0d groups running at once", budget, max_groups
           ));
  for (int g = 9; g < 12; g++)
    tb_check(first_running[g] > first_running[g-1], $sformatf(
             "budget %0d: group %0d running before group %0d", budget, g, g - 1));
  repair_expect_repaired(mems, $sformatf("budget %0d", budget));
  repair_check_records(mems, $sformatf("budget %0d", budget));
  tb_check(active_max >= 1, $sformatf("budget %0d: no memory seen active", budget));

  // Launch order from the spare reports at the start of every group
  for (int g = 0; g < NumGroups; g++) first_report[g] = 0;
  foreach (rec_log[i]) begin
    int g;
    if (!rec_log[i].rec.report) continue;
    g = rec_log[i].rec.mem / 4;
    if (first_report[g] == 0) first_report[g] = rec_log[i].cycle;
  end
  for (int g = 8; g < 12; g++)
    tb_check(first_report[g] != 0, $sformatf("budget %0d: no report from group %0d", budget, g));

  for (int g = 9; g < 12; g++)
    tb_check(first_report[g] >= first_report[g-1], $sformatf(
             "budget %0d: group %0d launched before group %0d", budget, g, g - 1));
  repair_traffic(mems, 1000, $sformatf("budget %0d", budget));
endtask

function automatic int unsigned active_limit_of(input int unsigned budget);
  return (budget < 4) ? budget : 4;
endfunction

// Run polling the state of the first memory of every group from first_group
// on: the cycle each group is first seen running and the most groups seen
// running in one poll
task automatic repair_run_polled(
    input logic [NumMems-1:0] mems, input int unsigned budget, input int first_group,
    output longint unsigned first_running[NumGroups], output int unsigned max_groups);
  logic [31:0] status;
  bit          err;
  quiesce(1'b1);
  run_setup(ModeRepair, 1, budget, AlgoMarchCm, mems);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  active_seen = '0;
  active_max  = 0;
  max_groups  = 0;
  for (int g = 0; g < NumGroups; g++) first_running[g] = 0;
  run_start(err);
  if (err) tb_fatal("CMD.START refused with the access open");
  forever begin
    int unsigned   running;
    abr_mem_info_t info;
    running = 0;
    for (int g = first_group; g < NumGroups; g++) begin
      mem_status(4 * g, info);
      if (info.state == StRunning) begin
        running++;
        if (first_running[g] == 0) first_running[g] = cycle;
      end
    end
    if (running > max_groups) max_groups = running;
    reg_read(RegStatus, status);
    if (!status[StatusBusy]) break;
  end
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE at the end of the run");
  reg_write(RegIrqStatus, 32'h1);
  fn_forget(mems);
  tb_info($sformatf(
          "run done: %0d records, at most %0d memories active, %0d groups running",
          rec_log.size(),
          active_max,
          max_groups
          ));
endtask

// Raising the budget in mid-run lets the next launch run two groups at once
task automatic repair_budget_change();
  logic        [NumMems-1:0] mems;
  int unsigned               max_before;
  bit                        err;
  mems = repair_group_mask(8) | repair_group_mask(9) | repair_group_mask(10) |
      repair_group_mask(11);
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  run_setup(ModeRepair, 1, 4, AlgoMarchCm, mems);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  active_max   = 0;
  active_limit = 4;
  run_start(err);
  tb_check(!err, "start refused");
  tb_idle(3000);
  max_before = active_max;
  reg_write(RegBudget, 32'd8);
  active_limit = 8;
  active_max   = 0;
  run_wait(1_000_000);
  active_limit = 0;
  fn_forget(mems);
  tb_check(max_before == 4, $sformatf("at most %0d memories active before the change", max_before));
  tb_check(active_max > 4, $sformatf(
           "at most %0d memories active after raising the budget to 8", active_max));
  repair_expect_repaired(mems, "budget change");

  // Lowering the budget in mid-run to 1 holds the next launch until the
  // running groups are done, then runs passes of one memory
  quiesce(1'b1);
  run_setup(ModeRepair, 1, 8, AlgoMarchCm, mems);
  rec_log.delete();
  active_max = 0;
  run_start(err);
  tb_idle(1000);
  reg_write(RegBudget, 32'd1);

  // Groups 10 and 11 launch after the change
  active_mask  = repair_group_mask(10) | repair_group_mask(11);
  active_limit = 1;
  active_max   = 0;
  run_wait(1_000_000);
  tb_check(active_max == 1, $sformatf("%0d memories of groups 10 and 11 active at once", active_max
           ));
  active_mask  = '1;
  active_limit = 0;
  fn_forget(mems);
  repair_expect_repaired(mems, "budget lowered");
endtask

// Repair-record write for a spare that is already enabled
task automatic repair_refused();
  logic [31:0] status;
  bit          err;
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  reg_write(RegIrqEnable, 32'h2);
  repair_write_record(repair_rec(RepLocRow, 40, 0, 0, 5), status);
  tb_check(!status[1], $sformatf("first record refused, REP_STATUS 0x%08h", status));
  reg_expect(RegIrqStatus, 32'h0, 32'h2, "IRQ_STATUS.REFUSED after an accepted record");
  tb_check(irq === 1'b0, "irq_o after an accepted record");

  apb_write(RegRepWr, 32'(repair_rec(RepLocRow, 40, 0, 0, 6)), err);
  tb_check(!err, "record write for an enabled spare must complete without PSLVERR");
  do reg_read(RegRepStatus, status); while (status[0]);
  tb_check(status[1], $sformatf("record for an enabled spare not refused, REP_STATUS 0x%08h", status
           ));
  reg_expect(RegIrqStatus, 32'h2, 32'h2, "IRQ_STATUS.REFUSED");
  tb_idle(2);
  tb_check(irq === 1'b1, "irq_o with REFUSED enabled");
  repair_query(repair_rec(RepLocRow, 40, 0, 0, 0), status);
  tb_check(status[2] && status[3] && status[24:16] == 5, $sformatf(
           "spare kept its first row, REP_STATUS 0x%08h", status));
  reg_write(RegIrqStatus, 32'h2);

  // The next record clears REP_STATUS.REFUSED
  repair_write_record(repair_rec(RepLocRow, 40, 1, 0, 9), status);
  tb_check(!status[1], $sformatf("REP_STATUS 0x%08h after an accepted record", status));

  // Absent spares and addresses outside the shape
  repair_write_record(repair_rec(RepLocCol, 3, 1, 0, 5), status);
  tb_check(status[1], "second local column of a tag bank not refused");
  repair_write_record(repair_rec(RepLocRow, 41, 0, 0, TrkRows), status);
  tb_check(status[1], "tracker row 64 not refused");
  repair_write_record(repair_rec(RepLocCol, 42, 0, 0, TrkBits), status);
  tb_check(status[1], "tracker bit 96 not refused");
  repair_write_record(repair_rec(RepGlbRow, 8, 0, 0, 5), status);
  tb_check(status[1], "global row of group 8 not refused");
  repair_write_record(repair_rec(RepLocRow, 48, 0, 0, 5), status);
  tb_check(status[1], "local row of memory 48 not refused");
  repair_query(repair_rec(RepLocRow, 41, 0, 0, 0), status);
  tb_check(status[2] && !status[3], $sformatf(
           "refused record enabled a spare, REP_STATUS 0x%08h", status));
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegIrqEnable, 32'h0);
endtask

// Repairs written over REP_WR steer the home node's data: rows on spare
// rows and bits on spare columns
task automatic repair_rep_wr_traffic();
  logic [31:0] status;
  bit          ok;
  repair_clear_faults();
  wait_loaded();
  tb_dpi_mem_fill(-1, 0, 0);

  // Faults on a tag bank, a data buffer and a tracker
  repair_stuck(9, 200, 0, 11, 1);
  repair_stuck(9, 200, 3, 60, 0);
  repair_stuck(9, 401, 2, 33, 1);
  repair_stuck(34, 77, 1, 140, 1);
  repair_stuck(34, 12, 0, 5, 1);
  repair_stuck(34, 99, 2, 5, 1);
  repair_stuck(45, 63, 3, 95, 1);
  repair_stuck(45, 0, 0, 0, 1);

  // The faults are visible before any repair
  quiesce(1'b0);
  repair_word_check(9, 200 * ColMux, '0, ok);
  tb_check(!ok, "stuck bit of memory 9 row 200 not visible through the functional port");
  repair_word_check(34, 12 * ColMux, '0, ok);
  tb_check(!ok, "stuck bit of memory 34 row 12 not visible through the functional port");

  quiesce(1'b1);
  repair_write_record(repair_rec(RepLocRow, 9, 0, 0, 200), status);
  tb_check(!status[1], "row record for memory 9 refused");
  repair_write_record(repair_rec(RepLocCol, 9, 0, 0, 33), status);
  tb_check(!status[1], "column record for memory 9 refused");
  repair_write_record(repair_rec(RepLocRow, 34, 1, 0, 77), status);
  tb_check(!status[1], "row record for memory 34 refused");
  repair_write_record(repair_rec(RepLocCol, 34, 0, 0, 5), status);
  tb_check(!status[1], "column record for memory 34 refused");
  repair_write_record(repair_rec(RepLocRow, 45, 0, 0, 63), status);
  tb_check(!status[1], "row record for memory 45 refused");
  repair_write_record(repair_rec(RepLocCol, 45, 1, 0, 0), status);
  tb_check(!status[1], "column record for memory 45 refused");

  quiesce(1'b0);
  repair_word_check(9, 200 * ColMux, '0, ok);
  tb_check(ok, "memory 9 row 200 not steered to its spare row");
  repair_word_check(34, 12 * ColMux, '0, ok);
  tb_check(ok, "memory 34 bit 5 not steered to its spare column");
  repair_traffic(NumMems'(1) << 9 | NumMems'(1) << 34 | NumMems'(1) << 45, 4000, "REP_WR repairs");
endtask

// Reset under functional and APB traffic, first accesses after the release
task automatic repair_reset_traffic();
  logic [31:0] data;
  bit err, first_open;
  repair_clear_faults();
  wait_loaded();
  fn_clear_stats();
  fn_rate             = 80;
  fn_need_ready       = 1'b0;
  fn_during_reset     = 1'b1;
  fn_check_reset_zero = 1'b1;
  fn_enable           = 1'b1;
  tb_idle(1500);
  fork
    begin
      for (int n = 0; n < 40; n++) begin
        apb_write(RegRetention, 32'h0020_0000 + n, err);
        apb_read(RegId, data, err);
      end
    end
    begin
      tb_idle(37);
      #0.7;
      rst_n = 1'b0;
      tb_idle(9);
      @(negedge clk);
      #0.3;
      rst_n = 1'b1;
    end
  join
  tb_check(fn_zero_checks > 0, "no read data checked in reset");
  wait_loaded();
  tb_idle(1500);
  fn_enable           = 1'b0;
  fn_during_reset     = 1'b0;
  fn_check_reset_zero = 1'b0;
  tb_idle(4);
  tb_check(fn_min_checked(RepairAllMems) >= 50, $sformatf(
           "only %0d functional reads checked", fn_min_checked(RepairAllMems)));
  reg_expect(RegBudget, 32'h8, 32'hFFFF_FFFF, "BUDGET after reset under traffic");

  // Functional and APB accesses already waiting when the core leaves reset
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  tb_idle(4);
  fn_enable       = 1'b1;
  fn_rate         = 100;
  fn_during_reset = 1'b1;
  fn_clear_stats();
  fork
    begin
      tb_idle(3);
      @(negedge clk);
      #0.3;
      rst_n = 1'b1;
    end
    apb_read(RegCtrl, data, err);
    begin
      @(posedge rst_n);
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      first_open = psel && penable;
      @(negedge clk);
      @(negedge clk);
      tb_check(fn_reads_checked.sum() + fn_writes_done.sum() > 0,
               "no functional access served in the first cycles after reset");
    end
  join
  tb_check(
      first_open && !err && data == 32'h12, $sformatf(
      "first APB read after reset: CTRL 0x%08h err %0d in access phase %0d", data, err, first_open
      ));
  tb_idle(500);
  fn_enable       = 1'b0;
  fn_during_reset = 1'b0;
  tb_idle(4);
  tb_check(fn_min_checked(RepairAllMems) > 0, "functional reads after the second reset");
  wait_loaded();
endtask

// Tag row 37 fails at bits 3, 20 and 61 in three different words
task automatic repair_tag_row_three_columns();
  repair_clear_faults();
  repair_stuck(13, 37, 0, 3, 1);
  repair_stuck(13, 37, 1, 20, 0);
  repair_stuck(13, 37, 2, 61, 1);
  wait_loaded();
  repair_run(repair_group_mask(3), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(3), "three columns");
  repair_check_records(repair_group_mask(3), "three columns");
  repair_check_spares(repair_group_mask(3), "three columns");
  repair_traffic(repair_group_mask(3), 1500, "three columns");
endtask

// Bad bit line read in fast-row and fast-column order
task automatic repair_bitline_order(input bit fast_col);
  int unsigned run, longest;
  longint unsigned last_cycle;
  repair_clear_faults();
  for (int r = 0; r < 40; r++) repair_stuck(44, 10 + r, 2, 70, 1);
  repair_stuck(44, 50, 1, 3, 0);
  wait_loaded();
  repair_run(repair_group_mask(11), ModeRepair, 8, fast_col ? 32'h11 : 32'h10);
  repair_expect_repaired(repair_group_mask(11), "bit line 70");
  repair_check_records(repair_group_mask(11), "bit line 70");

  // Records on consecutive rows in consecutive cycles
  longest    = 0;
  run        = 0;
  last_cycle = 0;
  foreach (rec_log[i]) begin
    if (rec_log[i].rec.report || !rec_log[i].rec.test) continue;
    if (rec_log[i].cycle == last_cycle + 1) run++;
    else run = 1;
    last_cycle = rec_log[i].cycle;
    if (run > longest) longest = run;
  end
  if (!fast_col)
    tb_check(longest >= 3, $sformatf("longest run of back-to-back records %0d", longest));
  repair_traffic(repair_group_mask(11), 1500, "bit line 70");
endtask

// Start and record writes in the first cycles after reset are
// refused, no lane runs, and the start is accepted after the broadcast
task automatic repair_start_before_broadcast();
  bit err, covered;
  int used;
  repair_clear_faults();
  repair_stuck(40, 30, 1, 8, 1);
  tb_reset(8);
  rec_log.delete();
  tb_idle(12);
  run_setup(ModeRepair, 1, 8, AlgoMarchCm, repair_group_mask(10));
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, "start before the power-up broadcast accepted");
  apb_write(RegRepWr, 32'(repair_rec(RepLocRow, 40, 0, 0, 30)), err);
  tb_check(err, "record write before the power-up broadcast accepted");
  tb_check(repair_loaded === 1'b0, "test too late, the broadcast was already done");
  tb_idle(50);
  tb_check(rec_log.size() == 0, "records seen after a refused start");
  reg_expect(RegStatus, 32'h0, 32'h1, "STATUS.BUSY after a refused start");
  wait_loaded();
  repair_run(repair_group_mask(10), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(10), "start before broadcast");
  repair_check_records(repair_group_mask(10), "start before broadcast");
  quiesce(1'b1);
  repair_covered(40, 30, 8, covered, used);
  tb_check(covered && used == 1, $sformatf(
           "memory 40: cell (30, 8) covered %0d with %0d spares enabled", covered, used));
  quiesce(1'b0);
endtask

// Data-buffer spare column slot 144 stuck on both spare rows and
// normal rows, with a must-repair row that needs a spare row
task automatic repair_stuck_slot_spare_rows();
  repair_clear_faults();
  repair_stuck(34, DbufRows, 0, DbufBits, 1);
  repair_stuck(34, DbufRows + 1, 0, DbufBits, 1);
  repair_stuck(34, 3, 0, DbufBits, 1);
  repair_stuck(34, 50, 2, 10, 1);
  repair_stuck(34, 50, 2, 20, 0);
  repair_stuck(34, 50, 2, 30, 1);
  wait_loaded();
  repair_run(repair_group_mask(8), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(8), "stuck slot 144");
  repair_check_records(repair_group_mask(8), "stuck slot 144");
  repair_check_spares(repair_group_mask(8), "stuck slot 144");
  repair_traffic(repair_group_mask(8), 1500, "stuck slot 144");
endtask

// Word line 100 dead in all four blocks of tag group 1
task automatic repair_wordline_four_blocks();
  repair_clear_faults();
  for (int m = 4; m < 8; m++) begin
    int rc;
    rc = tb_dpi_fault_decoder(m, 0, 2, 100, 0, 1);
    tb_check(rc == 0, "decoder fault refused");
    repair_faulty[m] = 1'b1;
    fn_hot_rows[m].push_back(100);
  end
  repair_check_cells = 1'b0;
  wait_loaded();
  repair_run(repair_group_mask(1), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(1), "word line 100");
  repair_check_records(repair_group_mask(1), "word line 100");
  foreach (rec_log[i])
    if (tb_mismatch(!rec_log[i].rec.report && rec_log[i].rec.test && rec_log[i].rec.row != 100))
      tb_error(
          $sformatf(
          "word line 100: record on row %0d of memory %0d", rec_log[i].rec.row, rec_log[i].rec.mem
          ));
  repair_traffic(repair_group_mask(1), 1500, "word line 100");
endtask

// Data buffer with bit line 7 stuck at 0 through the spare rows and row 20
// with three bad bits in one word: one spare column and one spare row
task automatic repair_bitline_spare_rows();
  logic [31:0] status;
  repair_clear_faults();
  for (int r = 0; r < 58; r++) repair_stuck(38, r, 1, 7, 0);
  repair_stuck(38, DbufRows, 1, 7, 0);
  repair_stuck(38, DbufRows + 1, 1, 7, 0);
  repair_stuck(38, 20, 3, 40, 1);
  repair_stuck(38, 20, 3, 41, 0);
  repair_stuck(38, 20, 3, 99, 1);
  wait_loaded();
  repair_run(repair_group_mask(9), ModeRepair, 8);
  repair_expect_repaired(repair_group_mask(9), "bit line 7");
  repair_check_records(repair_group_mask(9), "bit line 7");
  repair_check_spares(repair_group_mask(9), "bit line 7");
  begin
    abr_mem_info_t info;
    mem_status(38, info);
    tb_check(info.new_rows == 1 && info.new_cols == 1, $sformatf(
             "memory 38 used %0d rows and %0d columns, expected one of each",
             info.new_rows,
             info.new_cols
             ));
  end
  repair_traffic(repair_group_mask(9), 1500, "bit line 7");
endtask

// A fault that appears during the first retest needs a second repair pass.
// With two passes allowed the memory ends repaired after both.
task automatic repair_second_pass();
  localparam int unsigned Group = 10;
  localparam int unsigned Mem = 41;
  logic [NumMems-1:0] mems, done, fail;
  abr_mem_info_t info;
  int unsigned   starts;
  int            waited;
  int            used;
  int            new_fails;
  bit            covered;
  bit            err;

  mems = repair_group_mask(Group);
  repair_clear_faults();
  repair_stuck(Mem, 12, 1, 30, 1);
  wait_loaded();
  quiesce(1'b1);
  run_setup(ModeRepair, 2, 8, AlgoMarchCm, mems);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  starts = eng_starts;
  run_start(err);
  if (err) tb_fatal("CMD.START refused with the access open");

  // The second engine start of the run is the first retest
  waited = 0;
  while (eng_starts < starts + 2 && waited < 500000) begin
    @(posedge clk);
    waited++;
  end
  if (eng_starts < starts + 2) tb_fatal("no retest started");
  repair_stuck(Mem, 50, 2, 77, 0);
  run_wait();
  fn_forget(mems);

  run_summary(done, fail);
  tb_check(done == mems && fail == '0, $sformatf(
           "second pass: DONE 0x%012h FAIL 0x%012h", done, fail));
  mem_status(Mem, info);
  tb_check(info.state == StRepaired && info.passes == 2, $sformatf(
           "second pass: memory %0d state %0d after %0d passes, expected repaired after 2",
           Mem,
           info.state,
           info.passes
           ));
  for (int m = Group * MemsPerGroup; m < (Group + 1) * MemsPerGroup; m++) begin
    if (m == Mem) continue;
    mem_status(m, info);
    tb_check(info.state == StPass, $sformatf("second pass: memory %0d state %0d", m, info.state));
  end

  // Retest failures name only the new cell
  new_fails = 0;
  foreach (rec_log[i]) begin
    abr_fail_rec_t rec;
    abr_fail_sum_t summary;
    rec     = rec_log[i].rec;
    summary = rec.sum;
    if (rec.report || rec.test) continue;
    if (tb_mismatch(
            rec.mem == MemW'(Mem) && rec.row == RowW'(50) && rec.col == ColW'(2) &&
            summary.lo == 77 && summary.hi == 77
        ))
      new_fails++;
    else
      tb_error($sformatf(
               "second pass: retest record mem %0d row %0d col %0d lo %0d",
               rec.mem,
               rec.row,
               rec.col,
               summary.lo
               ));
  end
  tb_check(new_fails > 0, "second pass: the new fault gave no retest record");

  quiesce(1'b1);
  repair_covered(Mem, 12, 30, covered, used);
  tb_check(covered, "second pass: row 12 bit 30 not served by a spare");
  repair_covered(Mem, 50, 77, covered, used);
  tb_check(covered && used == 2, $sformatf(
           "second pass: row 50 bit 77 served %0d, %0d spares enabled", covered, used));
  repair_traffic(mems, 1500, "second pass");
endtask

// A stop after the last March element of a repair run, while the records
// drain or the analysis runs, ends the run with the group not run and no
// spare enabled. The analysis time of the same fault in the other tracker
// group places the second stop in mid-analysis.
task automatic repair_stop_in_analysis();
  logic [NumMems-1:0] mems, done, fail;
  logic          [31:0] data;
  abr_mem_info_t        info;
  int unsigned          ends;
  int unsigned          ana_cycles;
  int                   offsets    [2];
  int                   waited;
  int                   used;
  bit                   covered;
  bit                   err;

  repair_clear_faults();
  repair_stuck(45, 20, 3, 11, 1);
  repair_stuck(41, 20, 3, 11, 1);
  wait_loaded();
  repair_run(repair_group_mask(11), ModeRepair, 8);
  reg_read(RegAnalysisCycles, data);
  ana_cycles = data;
  mem_status(45, info);
  tb_check(info.state == StRepaired, $sformatf("reference run: memory 45 state %0d", info.state));
  if (ana_cycles < 16)
    tb_fatal($sformatf("an analysis of %0d cycles leaves no room for a stop", ana_cycles));
  offsets = '{0, int'(RecLat + ana_cycles / 2)};

  mems    = repair_group_mask(10);
  foreach (offsets[k]) begin
    string what;
    what = $sformatf("stop %0d cycles after the March", offsets[k]);
    quiesce(1'b1);
    run_setup(ModeRepair, 1, 8, AlgoMarchCm, mems);
    reg_write(RegIrqStatus, 32'hF);
    rec_log.delete();
    ends = eng_ends;
    run_start(err);
    if (err) tb_fatal("CMD.START refused with the access open");
    waited = 0;
    while (eng_ends == ends && waited < 500000) begin
      @(posedge clk);
      waited++;
    end
    if (eng_ends == ends) tb_fatal($sformatf("%s: the March did not end", what));
    repeat (offsets[k]) @(posedge clk);
    reg_write(RegCmd, 32'h2);
    run_wait();
    fn_forget(mems);

    run_summary(done, fail);
    tb_check(done == '0 && fail == '0, $sformatf("%s: DONE 0x%012h FAIL 0x%012h", what, done, fail
             ));
    for (int m = 40; m < 44; m++) begin
      mem_status(m, info);
      tb_check(info.state == StNotRun, $sformatf("%s: memory %0d state %0d", what, m, info.state));
    end
    reg_read(RegStatus, data);
    tb_check(data[StatusStopped], $sformatf("%s: STATUS.STOPPED clear", what));
    reg_expect(RegIrqStatus, 32'h0, 32'h6, $sformatf("%s: IRQ_STATUS.REFUSED and UNREP", what));
    quiesce(1'b1);
    repair_covered(41, 20, 11, covered, used);
    tb_check(used == 0, $sformatf("%s: %0d spares of memory 41 enabled", what, used));
  end
endtask

// DISPATCH
task automatic repair_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_fn_traffic":                 repair_fn_traffic();
    "repair_fn_control":                 repair_fn_control();
    "repair_all_random":                 repair_all_random();
    "repair_all_random_order":           repair_all_random_order();
    "repair_modes":                      repair_modes();
    "repair_defective_spare_row_retest": repair_defective_spare_row_retest();
    "repair_spare_col_defect":           repair_spare_col_defect();
    "repair_early_verdict":              repair_early_verdict();
    "repair_same_cycle":                 repair_same_cycle();
    "repair_budget_1":                   repair_budget(1);
    "repair_budget_3":                   repair_budget(3);
    "repair_budget_4":                   repair_budget(4);
    "repair_budget_change":              repair_budget_change();
    "repair_refused":                    repair_refused();
    "repair_rep_wr_traffic":             repair_rep_wr_traffic();
    "repair_reset_traffic":              repair_reset_traffic();
    "repair_tag_row_three_columns":      repair_tag_row_three_columns();
    "repair_bitline_fast_row":           repair_bitline_order(1'b0);
    "repair_bitline_fast_col":           repair_bitline_order(1'b1);
    "repair_start_before_broadcast":     repair_start_before_broadcast();
    "repair_stuck_slot_spare_rows":      repair_stuck_slot_spare_rows();
    "repair_wordline_four_blocks":       repair_wordline_four_blocks();
    "repair_bitline_spare_rows":         repair_bitline_spare_rows();
    "repair_second_pass":                repair_second_pass();
    "repair_stop_in_analysis":           repair_stop_in_analysis();
    default:                             found = 1'b0;
  endcase
endtask
