// Unit testbench of the March engine against a command generator written from the specification.
`include "abr_verdict.svh"

module abr_engine_tb;
  import abr_pkg::*;

  // BENCH TYPES
  typedef struct {
    bit down;
    bit chk;
    bit pause;
    int nops;
    bit write[6];
    bit pol[6];
  } march_elem_s;

  typedef struct {
    abr_op_e op;
    int      row;
    int      col;
    bit      pol;
    abr_bg_e bg;
    int      gap;    // idle cycles expected before this command
    int      group;  // element instance, the reports are one group
  } exp_cmd_s;

  typedef struct {
    int       algo;
    int       shape;
    bit       test;
    bit       report;
    bit       fast_col;
    bit       complement;
    bit [3:0] bg_mask;
    int       retention;
    int       hold_at;      // command index after which hold is raised, -1 for none
    int       hold_len;
    int       hold2_at;
    int       hold2_len;
    int       hold_noise;   // percent of cycles held at random
    int       stop_mode;    // 0 none, 1 pulse, 2 level, 3 in the load cycle, 4 with start
    int       stop_at;      // command index at which stop is raised, -1 before the first pause
    int       restart_at;   // command index at which a start is sent to the busy engine
    int       scramble_at;  // command index at which the store is written during the run
  } run_s;

  // DUT SIGNALS
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          start;
  abr_shape_e                    shape;
  logic                          test;
  logic                          report;
  abr_run_cfg_t                  cfg;
  logic                          stop;
  logic                          hold;
  logic                          uc_we;
  logic         [UcodeAddrW-1:0] uc_addr;
  abr_elem_t                     uc_wdata;
  abr_elem_t                     uc_rdata;
  logic         [UcodeAddrW-1:0] fetch_addr;
  logic         [UcodeAddrW-1:0] other_addr  [MaxLanes-1];  // lanes the bench does not model
  logic         [  MaxLanes-1:0] fetch_grant;
  abr_elem_t                     fetch_elem;
  abr_elem_t                     first_elem;
  abr_cmd_t                      cmd;
  logic                          busy;
  logic                          done;
  logic                          stopped;

  always #5 clk = ~clk;

  abr_march_engine dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .shape_i      (shape),
      .test_i       (test),
      .report_i     (report),
      .cfg_i        (cfg),
      .stop_i       (stop),
      .hold_i       (hold),
      .fetch_addr_o (fetch_addr),
      .fetch_grant_i(fetch_grant[MaxLanes-1]),
      .fetch_elem_i (fetch_elem),
      .first_elem_i (first_elem),
      .cmd_o        (cmd),
      .busy_o       (busy),
      .done_o       (done),
      .stopped_o    (stopped)
  );

  logic [MaxLanes-1:0][UcodeAddrW-1:0] port_addr;

  always_comb begin
    for (int i = 0; i < MaxLanes - 1; i++) port_addr[i] = other_addr[i];
    port_addr[MaxLanes-1] = fetch_addr;
  end

  // The store is locked by the engine's busy, as the top level locks it by every lane's.
  // The engine sits on the last of the largest number of fetch ports, so its turn comes
  // as rarely as in any build.
  abr_ucode_store #(
      .NumPorts(MaxLanes)
  ) u_store (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .algo_i       (cfg.algo),
      .lock_i       (busy),
      .we_i         (uc_we),
      .addr_i       (uc_addr),
      .wdata_i      (uc_wdata),
      .rdata_o      (uc_rdata),
      .first_o      (first_elem),
      .fetch_addr_i (port_addr),
      .fetch_grant_o(fetch_grant),
      .fetch_elem_o (fetch_elem)
  );

  // BENCH STATE
  string     test_name = "engine";
  longint    cycle = 0;
  abr_elem_t prog_mirror          [16];  // what the bench wrote into the programmable area
  exp_cmd_s  expected             [ $];
  int        runs_done = 0;
  longint    commands_checked = 0;
  int        pauses_measured = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // CHECKS
  string  first_error = "";
  int     errors = 0;
  longint checks = 0;
  longint monitor_checks = 0;

  `ABR_FAIL_AT_CYCLE
  `ABR_CHECK
  `ABR_MONITOR_CHECK

  // A hang or a lost command stream ends the test at once with the first error
  `ABR_ABORT

  // Global cycle watchdog
  initial begin
    #(10 * 64'd40_000_000);
    abort("watchdog, 40M cycles elapsed");
  end

  // SPECIFICATION MODEL
  function automatic int rows_of(input int shape_code, input bit test_pass);
    case (shape_code)
      0: return test_pass ? 516 : 512;
      1: return test_pass ? 130 : 128;
      default: return test_pass ? 66 : 64;
    endcase
  endfunction

  // Element text: optional P (pause) and C (chk) flags, then U, D or E, then the operations.
  function automatic march_elem_s parse_elem(input string text);
    march_elem_s elem;
    int          pos = 0;
    elem.nops  = 0;
    elem.down  = 1'b0;
    elem.chk   = 1'b0;
    elem.pause = 1'b0;
    while (text[pos] != " ") begin
      case (text[pos])
        "P": elem.pause = 1'b1;
        "C": elem.chk = 1'b1;
        "D": elem.down = 1'b1;
        default: ;
      endcase
      pos++;
    end
    pos++;
    while (pos < text.len()) begin
      elem.write[elem.nops] = (text[pos] == "w");
      elem.pol[elem.nops]   = (text[pos+1] == "1");
      elem.nops++;
      pos += 3;
    end
    return elem;
  endfunction

  function automatic void builtin_program(input int algo, ref march_elem_s prog[$]);
    string text[$];
    case (algo)
      0: text = '{"E w0", "U r0,w1", "U r1,w0", "D r0,w1", "D r1,w0", "E r0"};
      1:
      text = '{
          "E w0",
          "U r0,r0,w0,r0,w1",
          "U r1,r1,w1,r1,w0",
          "D r0,r0,w0,r0,w1",
          "D r1,r1,w1,r1,w0",
          "E r0"
      };
      2: text = '{"CE w0", "CE r0", "CE w1", "CE r1"};
      default: text = '{"E w0", "PE r0,w1", "PE r1"};
    endcase
    prog.delete();
    foreach (text[i]) prog.push_back(parse_elem(text[i]));
  endfunction

  // Decoding of a programmed element word
  function automatic void programmed(ref march_elem_s prog[$]);
    prog.delete();
    for (int i = 0; i < 16; i++) begin
      march_elem_s elem;
      abr_elem_t   word = prog_mirror[i];
      elem.pause = word.pause;
      elem.chk   = word.chk;
      elem.down  = (word.dir == 2'd1);
      elem.nops  = (word.num_ops == 3'd0) ? 1 : (word.num_ops == 3'd7) ? 6 : int'(word.num_ops);
      for (int k = 0; k < 6; k++) begin
        elem.write[k] = word.ops[k].write;
        elem.pol[k]   = word.ops[k].pol;
      end
      prog.push_back(elem);
      if (word.last) break;
    end
  endfunction

  function automatic void generate_commands(input run_s run);
    march_elem_s prog                                [$];
    int          rows = rows_of(run.shape, run.test);
    int          words = 4 * rows;
    int          group = 0;
    exp_cmd_s    entry;

    if (run.algo < 4) builtin_program(run.algo, prog);
    else programmed(prog);
    expected.delete();

    if (run.report) begin
      for (int i = 0; i < 8; i++) begin
        entry = '{op: OpReport, row: i, col: 0, pol: 1'b0, bg: BgSolid, gap: 0, group: 0};
        expected.push_back(entry);
      end
      group = 1;
    end

    for (int bg = 0; bg < 4; bg++) begin
      if (!run.bg_mask[bg]) continue;
      foreach (prog[e]) begin
        for (int j = 0; j < words; j++) begin
          int seq = prog[e].down ? words - 1 - j : j;
          int pos;
          int row;
          int col;
          if (!run.complement) pos = seq;
          else if (seq % 2 == 0) pos = seq / 2;
          else pos = words - 1 - (seq - 1) / 2;
          if (run.fast_col) begin
            row = pos / 4;
            col = pos % 4;
          end else begin
            row = pos % rows;
            col = pos / rows;
          end
          for (int k = 0; k < prog[e].nops; k++) begin
            entry.op    = prog[e].write[k] ? OpWrite : OpRead;
            entry.row   = row;
            entry.col   = col;
            entry.pol   = prog[e].pol[k];
            entry.bg    = prog[e].chk ? BgChecker : abr_bg_e'(bg);
            entry.gap   = (j == 0 && k == 0 && prog[e].pause) ? run.retention : 0;
            entry.group = group;
            expected.push_back(entry);
          end
        end
        group++;
      end
    end
  endfunction

  // STIMULUS HELPERS
  function automatic abr_run_cfg_t random_cfg();
    abr_run_cfg_t value;
    value.mode       = abr_mode_e'($urandom_range(0, 2));
    value.passes     = 2'($urandom);
    value.budget     = MemW'($urandom);
    value.algo       = abr_algo_e'($urandom_range(0, 7));
    value.fast_col   = 1'($urandom);
    value.complement = 1'($urandom);
    value.bg_mask    = 4'($urandom);
    value.retention  = RetentionW'($urandom);
    value.mem_en     = NumMems'({$urandom, $urandom});
    return value;
  endfunction

  // The run settings are held by the scheduler while any lane runs, so only the fields the
  // engine ignores change during a run.
  task automatic scramble_inputs();
    abr_run_cfg_t noise = random_cfg();
    foreach (other_addr[i]) other_addr[i] = UcodeAddrW'($urandom);
    // A new register address takes the store's port from the lanes for a cycle
    if ($urandom_range(0, 2) == 0) uc_addr = UcodeAddrW'($urandom);
    shape      = abr_shape_e'($urandom_range(0, 2));
    test       = 1'($urandom);
    report     = 1'($urandom);
    cfg.mode   = noise.mode;
    cfg.passes = noise.passes;
    cfg.budget = noise.budget;
    cfg.mem_en = noise.mem_en;
  endtask

  task automatic write_program(input abr_elem_t words[16]);
    for (int i = 0; i < 16; i++) begin
      @(negedge clk);
      uc_we          = 1'b1;
      uc_addr        = UcodeAddrW'(i);
      uc_wdata       = words[i];
      prog_mirror[i] = words[i];
    end
    @(negedge clk);
    uc_we = 1'b0;
    for (int i = 0; i < 16; i++) begin
      uc_addr = UcodeAddrW'(i);
      #1;
      check(uc_rdata === prog_mirror[i], $sformatf(
            "store element %0d reads %h, wrote %h", i, uc_rdata, prog_mirror[i]));
    end
  endtask

  function automatic abr_elem_t elem_word(input bit last, input bit pause, input bit chk,
                                          input int dir, input int num_ops, input string ops);
    abr_elem_t word = '0;
    word.last    = last;
    word.pause   = pause;
    word.chk     = chk;
    word.dir     = abr_dir_e'(dir);
    word.num_ops = 3'(num_ops);
    for (int k = 0; 3 * k < ops.len(); k++) begin
      word.ops[k].write = (ops[3*k] == "w");
      word.ops[k].pol   = (ops[3*k+1] == "1");
    end
    return word;
  endfunction

  // Fixed programs: 0 mixes every element option, 1 has no last element and odd counts,
  // 2 opens with a paused element.
  function automatic void fixed_program(input int index, output abr_elem_t words[16]);
    for (int i = 0; i < 16; i++) words[i] = abr_elem_t'($urandom);
    if (index == 2) begin
      words[0] = elem_word(0, 1, 0, 0, 2, "w1,w0");
      words[1] = elem_word(0, 1, 1, 1, 5, "r0,r0,w1,r1,r1");
      words[2] = elem_word(1, 0, 0, 3, 0, "r1");
    end else if (index == 0) begin
      words[0] = elem_word(0, 0, 0, 2, 1, "w1");
      words[1] = elem_word(0, 0, 1, 0, 3, "r1,w0,r0");
      words[2] = elem_word(0, 1, 0, 1, 2, "r0,w1");
      words[3] = elem_word(0, 0, 0, 3, 6, "r1,w0,w1,r1,w0,r0");
      words[4] = elem_word(0, 1, 1, 1, 4, "r0,w1,r1,w0");
      words[5] = elem_word(1, 0, 0, 0, 1, "r0");
    end else begin
      for (int i = 0; i < 16; i++) begin
        words[i] =
            elem_word(0, i == 9, i % 5 == 2, i % 4, (i % 2 == 0) ? 0 : 7, "w1,r1,w0,r0,w1,r1");
        words[i].ops[i%6].pol = ~words[i].ops[i%6].pol;
      end
    end
  endfunction

  function automatic void random_program(output abr_elem_t words[16]);
    int length = $urandom_range(1, 16);
    for (int i = 0; i < 16; i++) begin
      words[i]       = abr_elem_t'($urandom);
      words[i].last  = (i == length - 1) && ($urandom_range(0, 3) != 0);
      words[i].pause = ($urandom_range(0, 5) == 0);
    end
  endfunction

  // RUN AND CHECK
  // Starts a run in the current cycle and checks every cycle until done. The task returns at
  // the falling edge of the done cycle, so the caller can start again in that cycle.
  task automatic run_case(input run_s run);
    longint start_cycle;
    longint prev_cycle;
    longint done_cycle = -1;
    longint stop_cycle = -1;
    longint limit;
    int     index = 0;
    int     hold_left = 0;
    int     held = 0;  // hold cycles since the last command that delay the stream
    int     full_size;
    int     truncate_to;
    bit     stop_now = 1'b0;
    bit     expect_stopped = 1'b0;
    bit     stop_in_pause = 1'b0;
    int     stop_at = run.stop_at;

    generate_commands(run);
    full_size = expected.size();

    // Stop index before the first pause
    if ((run.stop_mode == 1 || run.stop_mode == 2) && stop_at < 0) begin
      stop_at = 0;
      for (int i = 1; i < expected.size(); i++) begin
        if (expected[i].gap > 0) begin
          stop_at = i - 1;
          break;
        end
      end
    end

    // Commands cut by the stop
    truncate_to = full_size;
    if (run.stop_mode == 3) begin
      truncate_to = 0;
    end else if ((run.stop_mode == 1 || run.stop_mode == 2) && stop_at + 1 < full_size) begin
      if (expected[stop_at+1].gap > 0) begin
        truncate_to   = stop_at + 1;
        stop_in_pause = 1'b1;
      end else begin
        truncate_to = stop_at + 1;
        while (truncate_to < full_size &&
               expected[truncate_to].group == expected[stop_at+1].group) begin
          truncate_to++;
        end
      end
    end
    expect_stopped = (truncate_to < full_size);
    while (expected.size() > truncate_to) void'(expected.pop_back());

    limit = 100;
    foreach (expected[i]) limit += longint'(expected[i].gap) + 64'd1;

    // Start
    start          = 1'b1;
    shape          = abr_shape_e'(run.shape);
    test           = run.test;
    report         = run.report;
    cfg            = random_cfg();
    cfg.algo       = abr_algo_e'(run.algo);
    cfg.fast_col   = run.fast_col;
    cfg.complement = run.complement;
    cfg.bg_mask    = run.bg_mask;
    cfg.retention  = RetentionW'(run.retention);
    stop           = (run.stop_mode == 4);
    hold           = 1'b0;
    start_cycle    = cycle;
    prev_cycle     = start_cycle + 2;

    forever begin
      @(negedge clk);
      start = 1'b0;
      stop  = 1'b0;
      hold  = 1'b0;
      scramble_inputs();

      // Outputs of this cycle
      if (cmd.valid) begin
        exp_cmd_s want;
        bit       same;
        int       gap = int'(cycle - prev_cycle - 1);
        if (index >= expected.size()) begin
          abort($sformatf(
                "extra command %0d: op %0d row %0d col %0d", index, cmd.op, cmd.row, cmd.col));
        end
        want = expected[index];
        same = cmd.op === want.op && int'(cmd.row) == want.row && cmd.test === run.test &&
            (want.op == OpReport || (int'(cmd.col) == want.col && cmd.pol === want.pol &&
            cmd.bg === want.bg));
        check(same, $sformatf(
              "command %0d is op %0d row %0d col %0d pol %0d bg %0d test %0d, expected op %0d row %0d col %0d pol %0d bg %0d",
              index,
              cmd.op,
              cmd.row,
              cmd.col,
              cmd.pol,
              cmd.bg,
              cmd.test,
              want.op,
              want.row,
              want.col,
              want.pol,
              want.bg
              ));
        check(gap == want.gap + held, $sformatf(
              "command %0d after %0d idle cycles, expected %0d (%0d pause, %0d held)",
              index,
              gap,
              want.gap + held,
              want.gap,
              held
              ));
        if (want.gap > 0) pauses_measured++;
        prev_cycle = cycle;
        held       = 0;
        index++;
        commands_checked++;
      end

      if (done) begin
        done_cycle = cycle;
        break;
      end
      monitor_check(busy === 1'b1, $sformatf("busy low in cycle %0d of the run", cycle - start_cycle
                    ));
      if (cycle - start_cycle > limit) begin
        abort($sformatf("run hung after %0d of %0d commands", index, expected.size()));
      end

      // Inputs of this cycle
      if (cmd.valid && (index - 1 == run.hold_at)) hold_left = run.hold_len;
      if (cmd.valid && (index - 1 == run.hold2_at)) hold_left = run.hold2_len;
      if (hold_left > 0) begin
        hold = 1'b1;
        hold_left--;
      end else if (run.hold_noise > 0 && index > 0 && $urandom_range(0, 99) < run.hold_noise) begin
        hold = 1'b1;
      end
      if (hold && cycle >= start_cycle + 2) begin
        held++;
        limit++;
      end

      if (run.stop_mode == 3 && cycle == start_cycle + 1) stop = 1'b1;
      if ((run.stop_mode == 1 || run.stop_mode == 2) && cmd.valid && index - 1 == stop_at) begin
        stop_now   = 1'b1;
        stop_cycle = cycle;
      end
      if (stop_now) begin
        stop = 1'b1;
        if (run.stop_mode == 1) stop_now = 1'b0;
      end

      if (cmd.valid && index - 1 == run.restart_at) start = 1'b1;

      if (cmd.valid && index - 1 == run.scramble_at) begin
        uc_we    = 1'b1;
        uc_addr  = UcodeAddrW'($urandom);
        uc_wdata = abr_elem_t'($urandom);
      end else begin
        uc_we = 1'b0;
      end
    end

    // End of run
    check(index == expected.size(), $sformatf(
          "done after %0d of %0d commands", index, expected.size()));
    check(busy === 1'b0, "busy high in the done cycle");
    check(stopped === expect_stopped, $sformatf(
          "stopped is %0d, expected %0d", stopped, expect_stopped));
    if (run.stop_mode == 3) begin
      check(done_cycle == start_cycle + 3, $sformatf(
            "stop in the load cycle gave done %0d cycles after start", done_cycle - start_cycle));
    end else if (stop_in_pause) begin
      check(done_cycle == stop_cycle + 2, $sformatf(
            "stop in a pause gave done %0d cycles after the stop", done_cycle - stop_cycle));
    end else begin
      check(done_cycle == prev_cycle + 1, $sformatf(
            "done %0d cycles after the last command", done_cycle - prev_cycle));
    end
    uc_we = 1'b0;
    runs_done++;
  endtask

  // Runs one configuration and checks the engine stays silent for a cycle afterwards.
  task automatic run_and_settle(input run_s run);
    run_case(run);
    @(negedge clk);
    check(!cmd.valid && !busy && !done, "engine active in the cycle after done");
  endtask

  function automatic run_s default_run();
    run_s run;
    run.algo        = 0;
    run.shape       = 0;
    run.test        = 1'b1;
    run.report      = 1'b0;
    run.fast_col    = 1'b0;
    run.complement  = 1'b0;
    run.bg_mask     = 4'b0001;
    run.retention   = 64;
    run.hold_at     = -1;
    run.hold_len    = 0;
    run.hold2_at    = -1;
    run.hold2_len   = 0;
    run.hold_noise  = 0;
    run.stop_mode   = 0;
    run.stop_at     = -1;
    run.restart_at  = -1;
    run.scramble_at = -1;
    return run;
  endfunction

  function automatic run_s random_run();
    run_s run = default_run();
    run.algo       = $urandom_range(0, 4);
    run.shape      = $urandom_range(0, 2);
    run.test       = 1'($urandom);
    run.report     = 1'($urandom);
    run.fast_col   = 1'($urandom);
    run.complement = 1'($urandom);
    run.bg_mask    = 4'($urandom_range(1, 15));
    case ($urandom_range(
        0, 3
    ))
      0: run.retention = 0;
      1: run.retention = 1;
      2: run.retention = $urandom_range(2, 40);
      default: run.retention = $urandom_range(100, 5000);
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: run.hold_noise = $urandom_range(1, 30);
      1: begin
        run.stop_mode = $urandom_range(1, 2);
        run.stop_at   = $urandom_range(0, 3000);
      end
      default: ;
    endcase
    return run;
  endfunction

  // TEST SEQUENCES
  initial begin
    run_s      base;
    run_s      run;
    int        shape_first;
    int        shape_last;
    int        pass_first;
    int        pass_last;
    int        value;
    int        seed;
    int        runs;
    int        prog_index;
    abr_elem_t words       [16];

    shape_first = 0;
    shape_last  = 2;
    pass_first  = 0;
    pass_last   = 1;
    runs        = 0;
    prog_index  = -1;

    void'($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);

    base = default_run();
    if ($value$plusargs("ALGO=%d", value)) base.algo = value;
    if ($value$plusargs("ORDER=%d", value)) base.fast_col = 1'(value);
    if ($value$plusargs("COMP=%d", value)) base.complement = 1'(value);
    if ($value$plusargs("BG=%d", value)) base.bg_mask = 4'(value);
    if ($value$plusargs("RET=%d", value)) base.retention = value;
    if ($value$plusargs("REPORT=%d", value)) base.report = 1'(value);
    if ($value$plusargs("HOLD=%d", value)) base.hold_at = value;
    if ($value$plusargs("HOLDLEN=%d", value)) base.hold_len = value;
    if ($value$plusargs("HOLD2=%d", value)) base.hold2_at = value;
    if ($value$plusargs("HOLD2LEN=%d", value)) base.hold2_len = value;
    if ($value$plusargs("NOISE=%d", value)) base.hold_noise = value;
    if ($value$plusargs("STOP=%d", value)) base.stop_mode = value;
    if ($value$plusargs("AT=%d", value)) base.stop_at = value;
    if ($value$plusargs("RESTART=%d", value)) base.restart_at = value;
    if ($value$plusargs("SCRAMBLE=%d", value)) base.scramble_at = value;
    if ($value$plusargs("SHAPE=%d", value)) begin
      shape_first = value;
      shape_last  = value;
    end
    if ($value$plusargs("PASS=%d", value)) begin
      pass_first = value;
      pass_last  = value;
    end
    void'($value$plusargs("PROG=%d", prog_index));
    void'($value$plusargs("RANDOM=%d", runs));

    // Reset from a random state
    rst_n    = 1'b0;
    start    = 1'b0;
    stop     = 1'b0;
    hold     = 1'b0;
    uc_we    = 1'b0;
    uc_addr  = '0;
    uc_wdata = '0;
    cfg      = random_cfg();
    scramble_inputs();
    repeat (3) @(negedge clk);
    check(cmd === '0 && busy === 1'b0 && done === 1'b0 && stopped === 1'b0,
          "outputs not idle in reset");
    rst_n = 1'b1;
    @(negedge clk);
    for (int i = 0; i < 16; i++) begin
      uc_addr = UcodeAddrW'(i);
      #1;
      check(uc_rdata === '0, $sformatf("store element %0d not cleared by reset", i));
      prog_mirror[i] = '0;
    end

    if (prog_index >= 0) begin
      fixed_program(prog_index, words);
      write_program(words);
    end

    if ($test$plusargs("RESET")) begin
      // Reset in mid-run, then a clean run
      run = base;
      @(negedge clk);
      fork
        run_case(run);
        begin
          repeat (500) @(negedge clk);
          #1 rst_n = 1'b0;
        end
      join_any
      disable fork;
      #2;
      check(cmd === '0 && busy === 1'b0 && done === 1'b0, "outputs not idle in mid-run reset");
      repeat (2) @(negedge clk);
      check(cmd === '0 && busy === 1'b0 && uc_rdata === '0, "outputs not idle in reset");
      rst_n = 1'b1;
      for (int i = 0; i < 16; i++) prog_mirror[i] = '0;
      @(negedge clk);
      run_and_settle(run);
    end else if (runs > 0) begin
      for (int i = 0; i < runs; i++) begin
        run = random_run();
        if (run.algo == 4) begin
          random_program(words);
          write_program(words);
        end
        @(negedge clk);
        run_and_settle(run);
      end
    end else if ($test$plusargs("CHAIN")) begin
      // Back-to-back runs, each started in the done cycle of the one before
      @(negedge clk);
      for (int shape_code = shape_first; shape_code <= shape_last; shape_code++) begin
        for (int pass = pass_first; pass <= pass_last; pass++) begin
          run       = base;
          run.shape = shape_code;
          run.test  = 1'(pass);
          run_case(run);
        end
      end
      @(negedge clk);
      check(!cmd.valid && !busy && !done, "engine active after the last run");
    end else begin
      for (int shape_code = shape_first; shape_code <= shape_last; shape_code++) begin
        for (int pass = pass_first; pass <= pass_last; pass++) begin
          run       = base;
          run.shape = shape_code;
          run.test  = 1'(pass);
          @(negedge clk);
          run_and_settle(run);
        end
      end
    end

    // The store keeps what the bench wrote
    for (int i = 0; i < 16; i++) begin
      uc_addr = UcodeAddrW'(i);
      #1;
      check(uc_rdata === prog_mirror[i], $sformatf(
            "store element %0d changed to %h during the runs", i, uc_rdata));
    end

    // Stop while idle is ignored
    @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    check(!busy && !done && !cmd.valid, "stop while idle had an effect");

    // Scenario checks, not counted
    if (runs_done == 0) fail("no run checked");
    if (base.algo == 3 && runs == 0 && base.retention > 0 && base.stop_mode == 0 &&
        pauses_measured == 0) begin
      fail("no retention pause measured");
    end
    $display("engine bench: %0d runs, %0d commands, %0d pauses of the expected length", runs_done,
             commands_checked, pauses_measured);
    $display("%0d checks of the test, %0d by the cycle monitors, %0d errors", checks,
             monitor_checks, errors);
    `ABR_VERDICT
  end

endmodule
