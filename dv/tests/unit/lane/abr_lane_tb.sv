// Unit testbench of a lane's run-time repair and logical test-only run on real collars.
`include "abr_verdict.svh"

module abr_lane_tb;
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
  import abr_ecc_pkg::*;

  import "DPI-C" function void abr_dpi_mem_fill(
    input int mem,
    input int mode,
    input int seed
  );
  import "DPI-C" function void abr_dpi_fault_clear(input int mem);
  import "DPI-C" function int abr_dpi_fault_stuck(
    input int mem,
    input int row,
    input int col,
    input int bit_pos,
    input int value
  );
  import "DPI-C" function int abr_dpi_peek(
    input int mem,
    input int row,
    input int col,
    input int bit_pos
  );
  import "DPI-C" function int abr_dpi_bad_accesses();

  // GROUPS
  // Tracker group 10 (memories 40 to 43) and tag group 1 (memories 4 to 7)
  localparam int TrkGroup = 10;
  localparam int TagGroup = 1;
  localparam int NumColl = 8;
  localparam int CollMem[NumColl] = '{40, 41, 42, 43, 4, 5, 6, 7};

  function automatic int mem_rows(int mem);
    return mem < 32 ? 512 : (mem < 40 ? 128 : 64);
  endfunction

  function automatic int mem_bits(int mem);
    return mem < 32 ? 80 : (mem < 40 ? 144 : 96);
  endfunction

  logic clk = 1'b0;
  logic rst_pin_n = 1'b1;  // rst_ni of the chip
  logic rst_n;
  logic rst_macro_n;

  always #5 clk = ~clk;

  // The bench takes its resets from the chip's synchronizer
  abr_reset_sync u_reset_sync (
      .clk_i       (clk),
      .rst_ni      (rst_pin_n),
      .rst_no      (rst_n),
      .rst_macro_no(rst_macro_n)
  );

  // LANE
  logic          [        GroupW-1:0] group;
  logic                               launch;
  logic                               stop;
  abr_run_cfg_t                       cfg;
  logic                               busy;
  logic                               finish;
  logic                               abort;
  logic          [  MemsPerGroup-1:0] sel;
  logic          [  MemsPerGroup-1:0] wr;
  abr_mem_info_t [  MemsPerGroup-1:0] info;
  logic                               unrep;
  logic                               ana_valid;
  logic          [AnalysisCycleW-1:0] ana_cycles;
  logic          [    UcodeAddrW-1:0] fetch_addr;
  abr_cmd_t                           lane_cmd;
  abr_fail_sum_t [       NumMems-1:0] sum;
  abr_fail_rec_t [  MemsPerGroup-1:0] lane_rec;
  logic                               eng_busy;
  abr_bus_req_t                       bus_req;
  logic                               bus_gnt;
  logic                               bus_rsp_valid;
  abr_bus_rsp_t                       bus_rsp;
  logic                               log_feed;
  abr_fail_rec_t                      log_rec;
  logic                               log_rec_done;
  abr_ecc_step_e                      log_step;
  logic                               log_spare;
  abr_rep_rec_t                       log_spare_rec;
  logic          [  MemsPerGroup-1:0] log_unrep;
  logic                               log_mode;
  logic          [  MemsPerGroup-1:0] en;
  logic          [     PassSizeW-1:0] size;
  logic                               fetch_grant;
  abr_elem_t                          fetch_elem;
  abr_elem_t                          first_elem;

  abr_lane u_lane (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .group_i        (group),
      .launch_i       (launch),
      .en_i           (en),
      .size_i         (size),
      .cfg_i          (cfg),
      .stop_i         (stop),
      .busy_o         (busy),
      .finish_o       (finish),
      .abort_o        (abort),
      .sel_o          (sel),
      .wr_o           (wr),
      .info_o         (info),
      .unrep_o        (unrep),
      .ana_valid_o    (ana_valid),
      .ana_cycles_o   (ana_cycles),
      .hold_i         (1'b0),
      .fetch_addr_o   (fetch_addr),
      .fetch_grant_i  (fetch_grant),
      .fetch_elem_i   (fetch_elem),
      .first_elem_i   (first_elem),
      .cmd_o          (lane_cmd),
      .sum_i          (sum),
      .rec_o          (lane_rec),
      .eng_busy_o     (eng_busy),
      .bus_req_o      (bus_req),
      .bus_gnt_i      (bus_gnt),
      .bus_rsp_valid_i(bus_rsp_valid),
      .bus_rsp_i      (bus_rsp),
      .log_i          (log_mode),
      .log_feed_o     (log_feed),
      .log_rec_i      (log_rec),
      .log_rec_done_i (log_rec_done),
      .log_step_o     (log_step),
      .log_spare_o    (log_spare),
      .log_spare_rec_o(log_spare_rec),
      .log_unrep_o    (log_unrep)
  );

  // MICROCODE STORE
  abr_elem_t uc_rdata;

  abr_ucode_store #(
      .NumPorts(1)
  ) u_store (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .algo_i       (cfg.algo),
      .lock_i       (busy),
      .we_i         (1'b0),
      .addr_i       ('0),
      .wdata_i      ('0),
      .rdata_o      (uc_rdata),
      .first_o      (first_elem),
      .fetch_addr_i (fetch_addr),
      .fetch_grant_o(fetch_grant),
      .fetch_elem_o (fetch_elem)
  );

  // GROUP COMMAND REGISTERS
  logic     [NumGroups-1:0] active;
  abr_cmd_t [NumGroups-1:0] group_cmd;

  abr_group_cmd #(
      .NumLanes(1)
  ) u_group_cmd (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lane_cmd_i(lane_cmd),
      .active_i  (active),
      .lane_i    ('0),
      .cmd_o     (group_cmd)
  );

  // COLLARS
  localparam int NumTargets = NumColl + 1;

  abr_bus_req_t                   bus;
  abr_bus_rsp_t  [NumTargets-1:0] rsp;
  abr_row_rep_t  [   GlbRows-1:0] glb_row;
  abr_com_rep_t  [   ComCols-1:0] com_col;
  logic          [   NumColl-1:0] coll_sel;
  logic          [   NumColl-1:0] coll_test;
  abr_fail_sum_t [   NumColl-1:0] coll_sum;
  logic          [   NumColl-1:0] chain_so;

  for (genvar c = 0; c < NumColl; c++) begin : g_coll
    localparam int Mem = CollMem[c];
    localparam int Group = Mem / 4;
    localparam abr_shape_e Shape = (Mem < 32) ? ShapeTag : ShapeTrk;
    localparam int AddrW = (Mem < 32) ? 11 : 8;
    logic [        AddrW-1:0] fn_addr;
    logic [mem_bits(Mem)-1:0] fn_rdata;

    assign coll_test[c] = active[Group];
    assign coll_sel[c]  = active[Group] && int'(group) == Group && sel[Mem%4];
    assign fn_addr      = '0;

    abr_collar #(
        .Shape(Shape)
    ) u_collar (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .rst_macro_ni(rst_macro_n),
        .mem_i       (MemW'(Mem)),
        .fn_en_i     (1'b0),
        .fn_we_i     (1'b0),
        .fn_addr_i   (fn_addr),
        .fn_wdata_i  ('0),
        .fn_rdata_o  (fn_rdata),
        .test_mode_i (coll_test[c]),
        .sel_i       (coll_sel[c]),
        .cmd_i       (group_cmd[Group]),
        .sum_o       (coll_sum[c]),
        .bus_i       (bus),
        .rsp_o       (rsp[c]),
        .glb_row_i   (Mem < 32 ? glb_row : '0),
        .com_col_i   (Mem < 32 ? com_col : '0),
        .chain_en_i  (1'b0),
        .chain_si_i  (1'b0),
        .chain_so_o  (chain_so[c])
    );
  end

  always_comb begin
    sum = '0;
    for (int c = 0; c < NumColl; c++) sum[CollMem[c]] = coll_sum[c];
  end

  logic group_so;

  abr_group_repair u_group_repair (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_macro_ni(rst_macro_n),
      .group_i     (GroupW'(TagGroup)),
      .bus_i       (bus),
      .rsp_o       (rsp[NumColl]),
      .glb_row_o   (glb_row),
      .com_col_o   (com_col),
      .chain_en_i  (1'b0),
      .chain_si_i  (1'b0),
      .chain_so_o  (group_so)
  );

  // REPAIR BUS
  logic gnt;
  logic rsp_valid;

  abr_repair_bus #(
      .NumSources(1),
      .NumTargets(NumTargets)
  ) u_bus (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (bus_req),
      .gnt_o      (gnt),
      .bus_o      (bus),
      .rsp_i      (rsp),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (bus_rsp),
      .lock_i     (1'b0)
  );

  assign bus_gnt       = gnt;
  assign bus_rsp_valid = rsp_valid;

  // CHECKS
  string first_error = "";
  int    errors = 0;
  int    checks = 0;
  int    monitor_checks = 0;

  `ABR_FAIL_AT_TIME
  `ABR_CHECK
  `ABR_MONITOR_CHECK

  // ECC LOG MODEL
  // Entry i of the table goes out in the (i + 1)th cycle after the feed pulse when it is in
  // the repair, and the done flag in the ninth.
  abr_fail_rec_t feed_entry[EccEntries];
  int            feeds;

  function automatic abr_fail_rec_t cell_rec(int mem, int row, int col, int bit_pos);
    abr_fail_rec_t rec = '0;
    abr_fail_sum_t failed = '0;
    failed.fail = 1'b1;
    failed.lo   = BitW'(bit_pos);
    failed.hi   = BitW'(bit_pos);
    rec.valid   = 1'b1;
    rec.mem     = MemW'(mem);
    rec.row     = RowW'(row);
    rec.col     = ColW'(col);
    rec.sum     = failed;
    return rec;
  endfunction

  function automatic abr_fail_rec_t word_rec(int mem, int row, int col);
    abr_fail_rec_t rec = '0;
    abr_fail_sum_t failed = '0;
    failed.fail  = 1'b1;
    failed.multi = 1'b1;
    rec.valid    = 1'b1;
    rec.mem      = MemW'(mem);
    rec.row      = RowW'(row);
    rec.col      = ColW'(col);
    rec.sum      = failed;
    return rec;
  endfunction

  initial begin
    log_rec      = '0;
    log_rec_done = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && log_feed) begin
        feeds++;
        for (int i = 0; i < EccEntries; i++) begin
          #1 log_rec = feed_entry[i];
          @(posedge clk);
          check(!log_feed, "a second feed pulse while the log feeds");
        end
        #1 log_rec = '0;
        log_rec_done = 1'b1;
        @(posedge clk);
        #1 log_rec_done = 1'b0;
      end
    end
  end

  // MONITORS
  int                 cycle;
  int                 launch_cycle;
  int                 end_cycle;
  int                 finishes;
  int                 aborts;
  int                 grants;
  int                 answers;
  int                 bus_requests;
  int                 feed_cycle;
  int                 analyze_cycle;
  bit                 ana_valid_seen;
  abr_rep_rec_t       sent            [$];
  int                 steps           [$];
  logic         [3:0] unrep_at_finish;
  abr_rep_rec_t       cur_spare;
  logic         [3:0] cur_sel;
  bit                 tally_open;
  int                 copy_reads      [4];  // per block, of the current migration
  int                 copy_writes     [4];
  int                 migrated        [$];  // words per block of each migration, in bus order

  function automatic logic [3:0] spare_sel(abr_rep_rec_t rec);
    case (rec.kind)
      RepLocRow, RepLocCol: return 4'(1 << (rec.target % 4));
      RepGlbRow: return 4'b1111;
      default: return 4'(1 << rec.block);
    endcase
  endfunction

  function automatic void close_tally();
    if (tally_open) begin
      for (int s = 0; s < 4; s++) begin
        migrated.push_back(copy_reads[s]);
        check(copy_reads[s] == copy_writes[s], $sformatf(
              "block %0d: %0d copy reads and %0d copy writes", s, copy_reads[s], copy_writes[s]));
      end
    end
    tally_open = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (steps.size() == 0 || steps[$] != int'(log_step)) steps.push_back(int'(log_step));
      if (launch) ana_valid_seen = 1'b0;
      if (ana_valid) ana_valid_seen = 1'b1;
      if (finish) begin
        finishes++;
        unrep_at_finish = log_unrep;
        end_cycle       = cycle;
        close_tally();
      end else begin
        monitor_check(log_unrep == '0, "log_unrep_o outside finish_o");
      end
      if (abort) begin
        aborts++;
        end_cycle = cycle;
      end
      if (log_mode) begin
        monitor_check(wr == '0 && !unrep, "status write in log mode");
        monitor_check(!eng_busy, "March engine busy in log mode");
      end
      if (log_feed) feed_cycle = cycle;
      if (u_lane.u_lane_ctrl.alloc_start_o) analyze_cycle = cycle;
      if (bus_req.valid) bus_requests++;
      if (bus_req.valid && bus_gnt) begin
        monitor_check(log_spare && log_spare_rec == bus_req.rec,
                      "log_spare_o missing with a grant");
        monitor_check(bus_req.op == BusWrite && !bus_req.fused, "run-time spare not a plain write");
        close_tally();
        sent.push_back(bus_req.rec);
        grants++;
        cur_spare   = bus_req.rec;
        cur_sel     = spare_sel(bus_req.rec);
        copy_reads  = '{default: 0};
        copy_writes = '{default: 0};
        tally_open  = 1'b1;
      end else begin
        monitor_check(!log_spare, "log_spare_o without a grant");
      end
      if (bus_rsp_valid) begin
        answers++;
        monitor_check(bus_rsp.hit && !bus_rsp.refuse, "run-time spare refused");
      end
      // Commands at the collars of the group while spares are migrated, with their selects
      if (log_step == EccStepMigrate && group_cmd[group].valid) begin
        abr_cmd_t op;
        op = group_cmd[group];
        monitor_check(op.copy && !op.test, $sformatf("migration command not a copy: %p", op));
        monitor_check(sel == cur_sel, $sformatf(
                      "migration select %b, expected %b for %p", sel, cur_sel, cur_spare));
        for (int s = 0; s < 4; s++) begin
          if (sel[s] && op.op == OpRead) copy_reads[s]++;
          if (sel[s] && op.op == OpWrite) copy_writes[s]++;
        end
      end
    end
  end

  // LOGICAL RUN MONITORS
  // Memories of each engine pass, the commands of the run and the status writes
  logic          [3:0] pass_sel     [$];
  int                  run_cmds;
  int                  status_writes[4];
  abr_mem_info_t       written      [4];
  logic                eng_busy_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_busy_q <= 1'b0;
    end else if (!log_mode) begin
      eng_busy_q <= eng_busy;
      if (eng_busy && !eng_busy_q) pass_sel.push_back(sel);
      monitor_check(!bus_req.valid, "bus request in a logical run");
      monitor_check(!log_feed && log_step == EccStepIdle, "log step in a logical run");
      monitor_check(!unrep, "unrepairable verdict in a logical run");
      if (group_cmd[group].valid && cfg.logical) begin
        abr_cmd_t op;
        op = group_cmd[group];
        run_cmds++;
        monitor_check(!op.test && !op.copy && op.op != OpReport, $sformatf(
                      "logical run command not a retest access: %p", op));
        monitor_check(int'(op.row) < mem_rows(4 * int'(group)), $sformatf(
                      "logical run command on physical row %0d", op.row));
      end
      for (int s = 0; s < 4; s++) begin
        if (wr[s]) begin
          status_writes[s]++;
          written[s] = info[s];
        end
      end
    end
  end

  // REFERENCE DATA
  // Logical cells of the group before the repair, and what each new spare must hold
  bit old_cell[int];

  function automatic int cell_key(int mem, int row, int col, int bit_pos);
    return ((mem * 1024 + row) * 4 + col) * 256 + bit_pos;
  endfunction

  function automatic void snapshot(int grp);
    old_cell.delete();
    for (int m = 4 * grp; m < 4 * grp + 4; m++) begin
      for (int r = 0; r < mem_rows(m); r++) begin
        for (int c = 0; c < 4; c++) begin
          for (int k = 0; k < mem_bits(m); k++) begin
            old_cell[cell_key(m, r, c, k)] = 1'(abr_dpi_peek(m, r, c, k));
          end
        end
      end
    end
  endfunction

  // Every logical cell keeps its value, so the sweeps and copies lose no data
  function automatic void check_logical(int grp);
    int bad = 0;
    for (int m = 4 * grp; m < 4 * grp + 4; m++) begin
      for (int r = 0; r < mem_rows(m); r++) begin
        for (int c = 0; c < 4; c++) begin
          for (int k = 0; k < mem_bits(m); k++) begin
            if (1'(abr_dpi_peek(m, r, c, k)) != old_cell[cell_key(m, r, c, k)]) bad++;
          end
        end
      end
    end
    check(bad == 0, $sformatf("group %0d: %0d logical cells changed", grp, bad));
  endfunction

  // A spare row holds the four words of the row it replaced
  function automatic void check_row_copy(int mem, int phys_row, int row);
    int bad = 0;
    for (int c = 0; c < 4; c++) begin
      for (int k = 0; k < mem_bits(mem); k++) begin
        if (1'(abr_dpi_peek(mem, phys_row, c, k)) != old_cell[cell_key(mem, row, c, k)]) bad++;
      end
    end
    check(bad == 0, $sformatf(
          "memory %0d: spare row %0d differs from row %0d in %0d bits", mem, phys_row, row, bad));
  endfunction

  // A spare column slot holds the bit it replaced in every word
  function automatic void check_col_copy(int mem, int slot_pos, int bit_pos);
    int bad = 0;
    for (int r = 0; r < mem_rows(mem); r++) begin
      for (int c = 0; c < 4; c++) begin
        if (1'(abr_dpi_peek(mem, r, c, slot_pos)) != old_cell[cell_key(mem, r, c, bit_pos)]) bad++;
      end
    end
    check(bad == 0, $sformatf(
          "memory %0d: slot %0d differs from bit %0d in %0d words", mem, slot_pos, bit_pos, bad));
  endfunction

  function automatic abr_rep_rec_t rep(abr_rep_kind_e kind, int target, int spare, int block,
                                       int addr);
    abr_rep_rec_t rec = '0;
    rec.kind   = kind;
    rec.target = MemW'(target);
    rec.spare  = 1'(spare);
    rec.block  = BlockW'(block);
    rec.addr   = LogRowW'(addr);
    return rec;
  endfunction

  // The records sent, compared as a set, since the order of the spares is free
  function automatic void check_sent(abr_rep_rec_t want[$]);
    abr_rep_rec_t got[$] = sent;
    check(got.size() == want.size(), $sformatf(
          "%0d spares sent, expected %0d: %p", got.size(), want.size(), got));
    foreach (want[i]) begin
      int at[$] = got.find_first_index(x) with (x == want[i]);
      check(at.size() == 1, $sformatf("spare %p not sent", want[i]));
      if (at.size() == 1) got.delete(at[0]);
    end
  endfunction

  // SEQUENCE
  task automatic reset_all();
    rst_pin_n = 1'b0;
    launch    = 1'b0;
    stop      = 1'b0;
    active    = '0;
    group     = '0;
    cfg       = '0;
    log_mode  = 1'b1;
    en        = '1;
    size      = PassSizeW'(MemsPerGroup);
    foreach (feed_entry[i]) feed_entry[i] = '0;
    for (int c = 0; c < NumColl; c++) begin
      abr_dpi_fault_clear(CollMem[c]);
      abr_dpi_mem_fill(CollMem[c], 2, 7 + c);
    end
    repeat (3) @(negedge clk);
    rst_pin_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Launch the group in log mode. The run settings ask for a test-only run, which a
  // run-time repair must ignore.
  task automatic launch_repair(int grp);
    cycle         = 0;
    finishes      = 0;
    aborts        = 0;
    grants        = 0;
    answers       = 0;
    bus_requests  = 0;
    feeds         = 0;
    feed_cycle    = -1;
    analyze_cycle = -1;
    end_cycle     = -1;
    tally_open    = 1'b0;
    sent.delete();
    steps.delete();
    migrated.delete();
    snapshot(grp);
    @(negedge clk);
    group        = GroupW'(grp);
    active[grp]  = 1'b1;
    cfg.mode     = ModeTest;
    cfg.passes   = 2'd1;
    launch       = 1'b1;
    launch_cycle = cycle;
    @(negedge clk);
    launch = 1'b0;
  endtask

  // A Vmin sweep level is a test-only run over the logical space. The same run without
  // the logical flag covers the physical array.
  task automatic launch_logical(int grp, logic [3:0] enabled, int pass_size, bit logical = 1'b1);
    cycle         = 0;
    finishes      = 0;
    aborts        = 0;
    bus_requests  = 0;
    feeds         = 0;
    run_cmds      = 0;
    status_writes = '{default: 0};
    written       = '{default: '0};
    pass_sel.delete();
    @(negedge clk);
    group       = GroupW'(grp);
    active[grp] = 1'b1;
    log_mode    = 1'b0;
    en          = enabled;
    size        = PassSizeW'(pass_size);
    cfg         = '0;
    cfg.mode    = ModeTest;
    cfg.passes  = 2'd1;
    cfg.logical = logical;
    launch      = 1'b1;
    @(negedge clk);
    launch = 1'b0;
  endtask

  // The run is split into passes of at most the pass size that cover every enabled memory
  // once. Each enabled memory is written once with StFail when the bench put a fault into
  // its logical cells and StPass otherwise, with no spare and no repair pass counted.
  function automatic void check_logical_run(logic [3:0] enabled, int pass_size,
                                            logic [3:0] failing);
    logic [3:0] covered = '0;
    int         count = 0;
    for (int s = 0; s < 4; s++) count += int'(enabled[s]);
    check(finishes == 1 && aborts == 0, "logical run did not finish once");
    check(bus_requests == 0 && feeds == 0, "bus request or log feed in a logical run");
    check(run_cmds > 0, "no command in the logical run");
    check(pass_sel.size() == (count + pass_size - 1) / pass_size, $sformatf(
          "%0d passes for %0d memories in passes of %0d", pass_sel.size(), count, pass_size));
    foreach (pass_sel[i]) begin
      check(pass_sel[i] != '0 && $countones(pass_sel[i]) <= pass_size, $sformatf(
            "pass %0d selects %b", i, pass_sel[i]));
      check((pass_sel[i] & (covered | ~enabled)) == '0, $sformatf(
            "pass %0d selects %b again or outside %b", i, pass_sel[i], enabled));
      covered |= pass_sel[i];
    end
    check(covered == enabled, $sformatf("passes cover %b, enabled %b", covered, enabled));
    for (int s = 0; s < 4; s++) begin
      if (enabled[s]) begin
        abr_mem_info_t want = '0;
        want.state = failing[s] ? StFail : StPass;
        check(status_writes[s] == 1, $sformatf("block %0d: %0d status writes", s, status_writes[s]
              ));
        check(written[s] == want && info[s] == want, $sformatf(
              "block %0d: status %p, expected %p", s, info[s], want));
      end else begin
        check(status_writes[s] == 0 && info[s] == '0, $sformatf(
              "block %0d not enabled: status %p", s, info[s]));
      end
    end
  endfunction

  task automatic wait_end(int limit);
    int waited = 0;
    while ((busy || launch) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(!busy, "repair did not end");
    repeat (4) @(negedge clk);
    active = '0;
    stop   = 1'b0;
    check(abr_dpi_bad_accesses() == 0, "collar access outside an array");
  endtask

  function automatic void check_steps(int want[$]);
    check(steps == want, $sformatf("steps %p, expected %p", steps, want));
  endfunction

  function automatic void report_cycles(string name);
    $display("%s: %0d cycles from launch to end, feed pulse at %0d, analysis start at %0d", name,
             end_cycle - launch_cycle, feed_cycle - launch_cycle, analyze_cycle - launch_cycle);
  endfunction

  // TESTS
  // Tracker group: a word error in block 1 whose first spare row is defective, and a bit
  // line of block 3 whose first column slot is defective. Each gets the only sound spare
  // that can cover it.
  task automatic test_repair();
    void'(abr_dpi_fault_stuck(41, 64, 2, 11, 1));
    void'(abr_dpi_fault_stuck(43, 5, 1, 96, 1));
    feed_entry[1] = word_rec(41, 20, 2);
    feed_entry[3] = cell_rec(43, 1, 0, 50);
    feed_entry[4] = cell_rec(43, 2, 3, 50);
    feed_entry[6] = cell_rec(43, 3, 1, 50);
    launch_repair(TrkGroup);
    wait_end(20000);
    report_cycles("tracker, one row and one column");
    check(finishes == 1 && aborts == 0, "repair did not finish once");
    check(feeds == 1, $sformatf("%0d feed pulses", feeds));
    check(unrep_at_finish == '0, $sformatf("unrepairable %b", unrep_at_finish));
    check_steps('{0, 3, 4, 5, 0});
    check_sent('{rep(RepLocRow, 41, 1, 0, 20), rep(RepLocCol, 43, 1, 0, 50)});
    check(answers == grants, "answers missing");
    // A row moves four words, a column every word of its memory
    check(migrated.size() == 8, $sformatf("%0d migrations seen", migrated.size() / 4));
    for (int i = 0; i < sent.size() && 4 * i + 3 < migrated.size(); i++) begin
      for (int s = 0; s < 4; s++) begin
        int want = !spare_sel(sent[i]) [s] ? 0 : (sent[i].kind == RepLocRow ? 4 : 64 * 4);
        check(migrated[4*i+s] == want, $sformatf(
              "spare %p: %0d words migrated in block %0d, expected %0d",
              sent[i],
              migrated[4*i+s],
              s,
              want
              ));
      end
    end
    check_logical(TrkGroup);
    check_row_copy(41, 65, 20);
    check_col_copy(43, 97, 50);
  endtask

  // Tracker group: block 0 has three must-repair rows for two spare rows and gets nothing,
  // block 2 gets its first spare row.
  task automatic test_unrep();
    feed_entry[0] = word_rec(40, 7, 0);
    feed_entry[2] = word_rec(40, 8, 1);
    feed_entry[5] = word_rec(40, 9, 2);
    feed_entry[7] = word_rec(42, 30, 3);
    launch_repair(TrkGroup);
    wait_end(20000);
    report_cycles("tracker, one row and an unrepairable memory");
    check(finishes == 1 && aborts == 0, "repair did not finish once");
    check(unrep_at_finish == 4'b0001, $sformatf("unrepairable %b, expected 0001", unrep_at_finish));
    check_steps('{0, 3, 4, 5, 0});
    check_sent('{rep(RepLocRow, 42, 0, 0, 30)});
    check_logical(TrkGroup);
    check_row_copy(42, 64, 30);
  endtask

  // Tracker group: nothing to repair after the analysis ends the repair with an outcome
  task automatic test_nothing();
    feed_entry[0] = word_rec(40, 7, 0);
    feed_entry[1] = word_rec(40, 8, 1);
    feed_entry[2] = word_rec(40, 9, 2);
    launch_repair(TrkGroup);
    wait_end(20000);
    check(finishes == 1 && aborts == 0, "repair did not finish once");
    check(unrep_at_finish == 4'b0001, $sformatf("unrepairable %b, expected 0001", unrep_at_finish));
    check_steps('{0, 3, 4, 0});
    check(bus_requests == 0, "bus request without a spare to send");
    check_logical(TrkGroup);
  endtask

  // A stop in the spare test ends it, and the repair is abandoned with every word kept
  task automatic test_stop_spare_test();
    feed_entry[0] = word_rec(41, 20, 2);
    launch_repair(TrkGroup);
    repeat (700) @(negedge clk);
    check(log_step == EccStepSpareTest, "stop not raised in the spare test");
    stop = 1'b1;
    wait_end(20000);
    check(aborts == 1 && finishes == 0, "repair not abandoned once");
    check(feeds == 0, "records fed after a stop in the spare test");
    check(bus_requests == 0, "bus request after a stop");
    check_steps('{0, 3, 0});
    check_logical(TrkGroup);
  endtask

  // A one-cycle stop during the report abandons the repair as well, with every word kept
  task automatic test_stop_report();
    feed_entry[0] = word_rec(41, 20, 2);
    launch_repair(TrkGroup);
    repeat (4) @(negedge clk);
    stop = 1'b1;
    @(negedge clk);
    stop = 1'b0;
    wait_end(20000);
    check(aborts == 1 && finishes == 0, "repair not abandoned once");
    check(feeds == 0, "records fed after a stop in the report");
    check(bus_requests == 0, "bus request after a stop");
    check_steps('{0, 3, 0});
    check_logical(TrkGroup);
  endtask

  // A stop during the analysis lets it end and abandons the repair before any record
  task automatic test_stop_analysis();
    feed_entry[0] = word_rec(41, 20, 2);
    launch_repair(TrkGroup);
    while (!log_feed && busy) @(negedge clk);
    stop = 1'b1;
    wait_end(20000);
    check(aborts == 1 && finishes == 0, "repair not abandoned once");
    check(feeds == 1, "records not fed");
    check(ana_valid_seen, "analysis did not end before the abandon");
    check(bus_requests == 0, "bus request after a stop");
    check_steps('{0, 3, 4, 0});
    check_logical(TrkGroup);
  endtask

  // A stop after the first spare has no effect
  task automatic test_stop_migrate();
    feed_entry[1] = word_rec(41, 20, 2);
    feed_entry[3] = word_rec(43, 40, 1);
    launch_repair(TrkGroup);
    while (!log_spare && busy) @(negedge clk);
    stop = 1'b1;
    wait_end(20000);
    check(finishes == 1 && aborts == 0, "repair did not finish once");
    check_steps('{0, 3, 4, 5, 0});
    check_sent('{rep(RepLocRow, 41, 0, 0, 20), rep(RepLocRow, 43, 0, 0, 40)});
    check_logical(TrkGroup);
    check_row_copy(41, 64, 20);
    check_row_copy(43, 64, 40);
  endtask

  // Tracker group: the first spare row of blocks 2 and 3 holds one stuck cell, which makes
  // it defective for a run-time repair even where a spare column could cover the cell. Block
  // 2 has two must-repair words for its one sound spare row and is unrepairable. In block 3
  // three cells of one word make a must-repair row, which the second spare row takes.
  task automatic test_defective_spare_row();
    void'(abr_dpi_fault_stuck(42, 64, 2, 10, 1));
    void'(abr_dpi_fault_stuck(43, 64, 0, 30, 0));
    feed_entry[0] = word_rec(42, 13, 1);
    feed_entry[2] = word_rec(42, 14, 3);
    feed_entry[3] = cell_rec(43, 40, 1, 50);
    feed_entry[5] = cell_rec(43, 40, 1, 51);
    feed_entry[6] = cell_rec(43, 40, 1, 52);
    launch_repair(TrkGroup);
    wait_end(20000);
    check(finishes == 1 && aborts == 0, "repair did not finish once");
    check(unrep_at_finish == 4'b0100, $sformatf("unrepairable %b, expected 0100", unrep_at_finish));
    check_steps('{0, 3, 4, 5, 0});
    check_sent('{rep(RepLocRow, 43, 1, 0, 40)});
    check_logical(TrkGroup);
    check_row_copy(43, 65, 40);
  endtask

  // Tag group: one word line fails in all four blocks, whose local spare rows are all
  // defective, so the first global row takes it and receives the line of every block.
  task automatic test_tag_global();
    for (int m = 4; m < 8; m++) begin
      void'(abr_dpi_fault_stuck(m, 512, 0, 3, 1));
      void'(abr_dpi_fault_stuck(m, 513, 3, 70, 0));
    end
    for (int b = 0; b < 4; b++) feed_entry[2*b] = word_rec(4 + b, 100, b);
    launch_repair(TagGroup);
    wait_end(60000);
    report_cycles("tag, one global row");
    check(finishes == 1 && aborts == 0, "repair did not finish once");
    check(unrep_at_finish == '0, $sformatf("unrepairable %b", unrep_at_finish));
    check_steps('{0, 3, 4, 5, 0});
    check_sent('{rep(RepGlbRow, TagGroup, 0, 0, 100)});
    for (int s = 0; s < 4 && s < migrated.size(); s++) begin
      check(migrated[s] == 4, $sformatf(
            "%0d words migrated in block %0d, expected 4", migrated[s], s));
    end
    check_logical(TagGroup);
    for (int m = 4; m < 8; m++) check_row_copy(m, 514, 100);
  endtask

  // Tracker group: a stuck cell in a logical row of block 1 fails its memory
  task automatic test_logical_fail();
    void'(abr_dpi_fault_stuck(41, 20, 2, 11, 1));
    launch_logical(TrkGroup, 4'b1111, 4);
    wait_end(20000);
    check_logical_run(4'b1111, 4, 4'b0010);
  endtask

  // Tracker group: faults only in the unused spare row of block 2 and the unused column
  // slots of block 3 are outside a logical run, which passes. A test-only run of the
  // physical array then finds both.
  task automatic test_logical_spare();
    void'(abr_dpi_fault_stuck(42, 64, 1, 30, 1));
    void'(abr_dpi_fault_stuck(42, 65, 3, 7, 0));
    void'(abr_dpi_fault_stuck(43, 17, 0, 96, 1));
    void'(abr_dpi_fault_stuck(43, 50, 2, 97, 0));
    launch_logical(TrkGroup, 4'b1111, 4);
    wait_end(20000);
    check_logical_run(4'b1111, 4, 4'b0000);
    launch_logical(TrkGroup, 4'b1111, 4, 1'b0);
    wait_end(20000);
    check(finishes == 1 && bus_requests == 0, "test-only run did not finish alone");
    for (int s = 0; s < 4; s++) begin
      check(info[s].state == (s >= 2 ? StFail : StPass), $sformatf(
            "test-only run, block %0d: %p", s, info[s]));
    end
  endtask

  // Tag group: a clean group passes in every block
  task automatic test_logical_clean();
    launch_logical(TagGroup, 4'b1111, 4);
    wait_end(60000);
    check_logical_run(4'b1111, 4, 4'b0000);
  endtask

  // Tracker group: three memories in passes of two, one of them failing, and a fault in the
  // memory left out
  task automatic test_logical_budget();
    void'(abr_dpi_fault_stuck(43, 63, 3, 95, 0));
    void'(abr_dpi_fault_stuck(42, 5, 0, 4, 1));
    launch_logical(TrkGroup, 4'b1011, 2);
    wait_end(40000);
    check_logical_run(4'b1011, 2, 4'b1000);
  endtask

  // HARNESS
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lane_log_repair";
    // The reset starts high and falls before the first clock edge, so the
    // synchronizer's asynchronous reset sees an edge whatever its random start.
    #1;
    reset_all();
    case (test_name)
      "lane_log_repair": test_repair();
      "lane_log_unrep": test_unrep();
      "lane_log_nothing": test_nothing();
      "lane_log_stop_spare_test": test_stop_spare_test();
      "lane_log_stop_report": test_stop_report();
      "lane_log_stop_analysis": test_stop_analysis();
      "lane_log_stop_migrate": test_stop_migrate();
      "lane_log_tag_global": test_tag_global();
      "lane_log_defective_spare_row": test_defective_spare_row();
      "lane_logical_fail": test_logical_fail();
      "lane_logical_spare": test_logical_spare();
      "lane_logical_clean": test_logical_clean();
      "lane_logical_budget": test_logical_budget();
      default: begin
        $display("TEST FAILED %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    $display("%s: %0d checks of the test, %0d by the cycle monitors", test_name, checks,
             monitor_checks);
    `ABR_VERDICT
  end

  initial begin
    #20ms;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
