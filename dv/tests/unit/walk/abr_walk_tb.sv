// Unit testbench of the log walker against command lists built from the walk programs.
`include "abr_verdict.svh"

module abr_walk_tb;
  import abr_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  abr_shape_e                shape;
  logic           [MemW-1:0] mem_base;
  logic                      start;
  abr_walk_prog_e            prog;
  abr_rep_rec_t              spare;
  logic                      stop;
  logic                      busy;
  logic                      done;
  abr_cmd_t                  cmd;
  logic           [     3:0] sel;

  abr_log_walk u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .shape_i   (shape),
      .mem_base_i(mem_base),
      .start_i   (start),
      .prog_i    (prog),
      .spare_i   (spare),
      .stop_i    (stop),
      .busy_o    (busy),
      .done_o    (done),
      .cmd_o     (cmd),
      .sel_o     (sel)
  );

  // CHECKS
  string first_error = "";
  int    errors = 0;
  int    checks = 0;

  `ABR_FAIL_AT_TIME
  `ABR_CHECK

  // REFERENCE
  // Each walk as a list of commands, with the address that each belongs to,
  // built from the walk programs. Rows, spare rows and words per shape.
  function automatic int rows_of(abr_shape_e s);
    case (s)
      ShapeTag:  return 512;
      ShapeDbuf: return 128;
      default:   return 64;
    endcase
  endfunction

  function automatic int spare_rows_of(abr_shape_e s);
    return s == ShapeTag ? 4 : 2;
  endfunction

  abr_cmd_t want     [$];
  int       want_addr[$];  // address index of each command, for a stop

  function automatic abr_cmd_t base_cmd(abr_op_e op, int row, int col);
    abr_cmd_t c = '0;
    c.valid = 1'b1;
    c.op    = op;
    c.row   = RowW'(row);
    c.col   = ColW'(col);
    c.bg    = BgSolid;
    return c;
  endfunction

  function automatic void push(abr_cmd_t c, int addr);
    want.push_back(c);
    want_addr.push_back(addr);
  endfunction

  function automatic void build_report();
    abr_cmd_t c;
    for (int r = 0; r < 8; r++) begin
      c      = base_cmd(OpReport, r, 0);
      c.test = 1'b1;
      push(c, r);
    end
  endfunction

  // March C- on the spare rows in fast-row order, then three sweeps of a
  // copy read and a copy write over every logical word in address order
  function automatic void build_spare_test(abr_shape_e s);
    int n = spare_rows_of(s);
    int words = 4 * n;
    int addr = 0;
    // element: direction down, operations as {write, pol}
    bit down[6] = '{0, 0, 0, 1, 1, 0};
    int num_ops[6] = '{1, 2, 2, 2, 2, 1};
    bit [1:0] ops[6][2] = '{
        '{2'b10, 2'b00},
        '{2'b00, 2'b11},
        '{2'b01, 2'b10},
        '{2'b00, 2'b11},
        '{2'b01, 2'b10},
        '{2'b00, 2'b00}
    };
    abr_cmd_t c;
    for (int e = 0; e < 6; e++) begin
      for (int j = 0; j < words; j++) begin
        int p = down[e] ? words - 1 - j : j;
        for (int o = 0; o < num_ops[e]; o++) begin
          c      = base_cmd(ops[e][o][1] ? OpWrite : OpRead, rows_of(s) + p % n, p / n);
          c.test = 1'b1;
          c.pol  = ops[e][o][0];
          push(c, addr);
        end
        addr++;
      end
    end
    for (int sweep = 0; sweep < 3; sweep++) begin
      for (int w = 0; w < 4 * rows_of(s); w++) begin
        c      = base_cmd(OpRead, w / 4, w % 4);
        c.copy = 1'b1;
        c.test = sweep != 0;
        c.pol  = sweep == 2;
        push(c, addr);
        c      = base_cmd(OpWrite, w / 4, w % 4);
        c.copy = 1'b1;
        c.pol  = sweep == 1;
        push(c, addr);
        addr++;
      end
    end
  endfunction

  // Migration of one new spare, and the memories it selects
  function automatic void build_migrate(abr_shape_e s, abr_rep_rec_t rec, int base,
                                        output logic [3:0] sel_want);
    abr_cmd_t    c;
    int          words[$];
    abr_report_e code;
    sel_want = '0;
    case (rec.kind)
      RepLocRow: begin
        code = rec.spare ? RptLocRow1 : RptLocRow0;
        for (int col = 0; col < 4; col++) words.push_back(4 * int'(rec.addr) + col);
        if (int'(rec.target) >= base && int'(rec.target) < base + 4) begin
          sel_want[int'(rec.target)-base] = 1'b1;
        end
      end
      RepGlbRow: begin
        code = rec.spare ? RptGlbRow1 : RptGlbRow0;
        for (int col = 0; col < 4; col++) words.push_back(4 * int'(rec.addr) + col);
        if (int'(rec.target) * 4 == base) sel_want = '1;
      end
      RepLocCol: begin
        code = rec.spare ? RptLocCol1 : RptLocCol0;
        for (int w = 0; w < 4 * rows_of(s); w++) words.push_back(w);
        if (int'(rec.target) >= base && int'(rec.target) < base + 4) begin
          sel_want[int'(rec.target)-base] = 1'b1;
        end
      end
      default: begin
        code = rec.spare ? RptComCol1 : RptComCol0;
        for (int w = 0; w < 4 * rows_of(s); w++) words.push_back(w);
        if (int'(rec.target) * 4 == base) sel_want[rec.block] = 1'b1;
      end
    endcase
    foreach (words[i]) begin
      c            = base_cmd(OpRead, words[i] / 4, words[i] % 4);
      c.copy       = 1'b1;
      c.skip       = 1'b1;
      c.skip_spare = code;
      push(c, i);
      c      = base_cmd(OpWrite, words[i] / 4, words[i] % 4);
      c.copy = 1'b1;
      push(c, i);
    end
  endfunction

  // A stop seen while command k is on cmd_o ends the walk with the address of
  // command k + 1, the command registered at the end of that cycle.
  function automatic void cut_at_stop(int k);
    int last_addr;
    if (k + 1 >= want.size()) return;
    last_addr = want_addr[k+1];
    while (want_addr.size() > 0 && want_addr[want_addr.size()-1] != last_addr) begin
      void'(want.pop_back());
      void'(want_addr.pop_back());
    end
  endfunction

  // DRIVER
  int walk_cycles[string];

  task automatic idle_inputs();
    start = 1'b0;
    prog  = WalkReport;
    spare = '0;
  endtask

  // Starts a walk at the next edge and checks every cycle up to its done.
  // A stop at command stop_at (-1 none) is raised while that command is on
  // cmd_o, or in the start cycle for -2, and held to the end.
  task automatic run_walk(string name, abr_walk_prog_e p, abr_rep_rec_t rec, logic [3:0] sel_want,
                          int stop_at = -1);
    int n;
    int got = 0;
    if (stop_at != -1 && p == WalkSpareTest) cut_at_stop(stop_at == -2 ? -1 : stop_at);
    n = want.size();
    check(!busy, $sformatf("%s: started while busy", name));
    start = 1'b1;
    prog  = p;
    spare = rec;
    stop  = stop_at == -2;
    @(posedge clk);
    #1;
    idle_inputs();
    spare = $urandom;  // the record counts only with start
    while (busy && got < n + 2) begin
      check(cmd == want[got], $sformatf(
            "%s command %0d of %0d: %p, expected %p", name, got, n, cmd, want[got]));
      check(sel == sel_want, $sformatf("%s select %b, expected %b", name, sel, sel_want));
      check(!done, $sformatf("%s done while busy", name));
      if (got == stop_at) stop = 1'b1;
      got++;
      @(posedge clk);
      #1;
    end
    check(got == n, $sformatf("%s: %0d commands, expected %0d", name, got, n));
    check(done && !cmd.valid, $sformatf(
          "%s: done %b, command %p after the last command", name, done, cmd));
    check(sel == sel_want, $sformatf("%s select %b after done, expected %b", name, sel, sel_want));
    walk_cycles[name] = got;
    stop              = 1'b0;
    want.delete();
    want_addr.delete();
  endtask

  task automatic wait_done_clear();
    @(posedge clk);
    #1;
    check(!done && !busy && !cmd.valid, "done longer than one cycle, or a command after it");
  endtask

  function automatic abr_rep_rec_t make_rec(abr_rep_kind_e kind, int target, int spare_idx,
                                            int block, int addr);
    abr_rep_rec_t r = '0;
    r.kind   = kind;
    r.target = MemW'(target);
    r.spare  = 1'(spare_idx);
    r.block  = BlockW'(block);
    r.addr   = LogRowW'(addr);
    return r;
  endfunction

  task automatic set_group(abr_shape_e s, int group);
    shape    = s;
    mem_base = MemW'(4 * group);
  endtask

  // TESTS
  task automatic test_programs();
    abr_shape_e         shapes   [3] = '{ShapeTag, ShapeDbuf, ShapeTrk};
    int                 groups   [3] = '{3, 9, 11};
    logic         [3:0] sel_want;
    abr_rep_rec_t       rec;
    foreach (shapes[i]) begin
      set_group(shapes[i], groups[i]);
      build_report();
      run_walk($sformatf("report_%s", shapes[i].name()), WalkReport, '0, '1);
      build_spare_test(shapes[i]);
      // back to back: the next start in the done cycle
      run_walk($sformatf("spare_test_%s", shapes[i].name()), WalkSpareTest, '0, '1);
      // every local spare of every block, rows and columns
      for (int b = 0; b < 4; b++) begin
        for (int k = 0; k < 2; k++) begin
          rec = make_rec(RepLocRow, 4 * groups[i] + b, k, 0,
                         $urandom_range(0, rows_of(shapes[i]) - 1));
          build_migrate(shapes[i], rec, 4 * groups[i], sel_want);
          run_walk($sformatf("migrate_row_%s", shapes[i].name()), WalkMigrate, rec, sel_want);
        end
        rec = make_rec(RepLocCol, 4 * groups[i] + b, b % 2, 0, $urandom_range(0, 79));
        build_migrate(shapes[i], rec, 4 * groups[i], sel_want);
        run_walk($sformatf("migrate_column_%s", shapes[i].name()), WalkMigrate, rec, sel_want);
      end
    end
    // group spares of a tag group, the edge rows and every block
    set_group(ShapeTag, 5);
    foreach (groups[k]) begin
      rec = make_rec(RepGlbRow, 5, k % 2, 0, k == 0 ? 0 : k == 1 ? 511 : 77);
      build_migrate(ShapeTag, rec, 20, sel_want);
      run_walk("migrate_global_ShapeTag", WalkMigrate, rec, sel_want);
    end
    for (int b = 0; b < 4; b++) begin
      rec = make_rec(RepComCol, 5, b / 2, b, 3 + b);
      build_migrate(ShapeTag, rec, 20, sel_want);
      run_walk("migrate_common_ShapeTag", WalkMigrate, rec, sel_want);
    end
    wait_done_clear();
  endtask

  // A stop ends the spare test after the address in progress, in the March
  // and in the sweeps, on a read and on a write. The other walks ignore it.
  task automatic test_stop();
    int                 points   [$];
    logic         [3:0] sel_want;
    abr_rep_rec_t       rec;
    set_group(ShapeTrk, 10);
    build_spare_test(ShapeTrk);
    points = '{-2, 0, 1, 2, 3, 7, 8, 9, 40, 78, 79, 80, 81, 82, 300, 301, 1614};
    points.push_back(want.size() - 2);
    points.push_back(want.size() - 1);
    want.delete();
    want_addr.delete();
    foreach (points[i]) begin
      build_spare_test(ShapeTrk);
      run_walk($sformatf("stop_%0d", points[i]), WalkSpareTest, '0, '1, points[i]);
      repeat ($urandom_range(0, 2)) wait_done_clear();
    end
    set_group(ShapeDbuf, 8);
    for (int i = 0; i < 20; i++) begin
      build_spare_test(ShapeDbuf);
      run_walk("stop_random", WalkSpareTest, '0, '1, $urandom_range(0, want.size() - 1));
    end
    rec = make_rec(RepLocCol, 33, 1, 0, 5);
    build_migrate(ShapeDbuf, rec, 32, sel_want);
    run_walk("stop_ignored_migrate", WalkMigrate, rec, sel_want, 10);
    build_report();
    run_walk("stop_ignored_report", WalkReport, '0, '1, 2);
    wait_done_clear();
  endtask

  // A reset in the middle of a walk leaves it idle and quiet, and a walk that
  // starts in the first cycle after the reset runs in full.
  task automatic test_reset();
    logic         [3:0] sel_want;
    abr_rep_rec_t       rec;
    set_group(ShapeTag, 2);
    for (int i = 0; i < 4; i++) begin
      start = 1'b1;
      prog  = abr_walk_prog_e'(i % 3);
      spare = make_rec(RepGlbRow, 2, 1, 0, 9);
      @(posedge clk);
      #1;
      idle_inputs();
      repeat ($urandom_range(1, 3000)) @(posedge clk);
      #1;
      check(busy || i % 3 == 2 || i % 3 == 0, "walk ended early");
      rst_n = 1'b0;
      #1;
      check(!busy && !done && cmd == '0 && sel == '0, $sformatf(
            "in reset: busy %b done %b select %b command %p", busy, done, sel, cmd));
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      rec   = make_rec(RepLocRow, 9, i % 2, 0, 500);
      build_migrate(ShapeTag, rec, 8, sel_want);
      run_walk("migrate_after_reset", WalkMigrate, rec, sel_want);
    end
    wait_done_clear();
  endtask

  // HARNESS
  initial begin
    string test_name;
    idle_inputs();
    stop = 1'b0;
    set_group(ShapeTag, 0);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "walk_programs";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(!busy && !done && !cmd.valid, "not idle after reset");
    case (test_name)
      "walk_programs": test_programs();
      "walk_stop": test_stop();
      "walk_reset": test_reset();
      default: begin
        $display("TEST FAILED %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    foreach (walk_cycles[name]) $display("walk %s: %0d commands", name, walk_cycles[name]);
    `ABR_VERDICT
  end

  initial begin
    #20ms;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
