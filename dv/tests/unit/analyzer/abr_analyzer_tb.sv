// Directed testbench of the local analyzer and the failure collection unit.
`include "abr_verdict.svh"

module abr_analyzer_tb
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
;

  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned ShortCap = 8;
  localparam int unsigned DoneTimeout = AnalysisCap + 16;
  localparam int unsigned GroupShortCap = 48;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ANALYZERS
  // Four copies of a lane's analysis, its four bitmap slots, the search and the
  // allocator: local spares with the default deadline and with one too short for any
  // search, and a tag group with the same two deadlines. The local lanes run slot 0.
  localparam int unsigned Lanes = 4;
  localparam int unsigned LocalLane = 0;
  localparam int unsigned CappedLane = 1;
  localparam int unsigned GroupLane = 2;

  logic                                                               clear;
  abr_shape_e                                                         shape;
  logic                                                               restart;
  abr_fail_rec_t                                                      rec;
  logic                                                               analyze;
  logic                                                               commit;
  logic                                                               busy;
  logic                                                               done;
  logic                                                               unrep;
  logic                                                               early;
  logic                                                               fault;
  abr_row_rep_t  [  MaxLocRows-1:0]                                   new_row;
  abr_col_rep_t  [  MaxLocCols-1:0]                                   new_col;
  logic                                                               capped_busy;
  logic                                                               capped_done;
  logic                                                               capped_unrep;
  logic                                                               capped_early;
  logic                                                               capped_fault;
  abr_row_rep_t  [  MaxLocRows-1:0]                                   capped_row;
  abr_col_rep_t  [  MaxLocCols-1:0]                                   capped_col;

  // GROUP LANES
  abr_shape_e                                                         grp_shape;
  logic                                                               grp_whole;
  logic          [MemsPerGroup-1:0]                                   grp_run;
  abr_fail_rec_t [MemsPerGroup-1:0]                                   grp_rec;
  logic                                                               grp_analyze;
  logic          [             1:0][MemsPerGroup-1:0]                 grp_done;
  logic          [             1:0][MemsPerGroup-1:0]                 grp_unrep;
  logic          [             1:0][MemsPerGroup-1:0]                 grp_early;
  logic          [             1:0][MemsPerGroup-1:0]                 grp_fault;
  abr_row_rep_t  [             1:0][MemsPerGroup-1:0][MaxLocRows-1:0] grp_row;
  abr_col_rep_t  [             1:0][MemsPerGroup-1:0][MaxLocCols-1:0] grp_col;
  abr_row_rep_t  [             1:0][     GlbRows-1:0]                 grp_glb;
  abr_com_rep_t  [             1:0][     ComCols-1:0]                 grp_com;
  logic          [             1:0]                                   grp_ok;
  logic          [             1:0]                                   grp_capped;
  logic          [             1:0]                                   grp_alloc_done;

  logic          [       Lanes-1:0]                                   search_busy_all;

  for (genvar h = 0; h < Lanes; h++) begin : g_harness
    localparam bit IsGroup = h >= GroupLane;
    localparam int unsigned Deadline = (h == CappedLane) ? ShortCap :
        (h == GroupLane + 1) ? GroupShortCap : AnalysisCap;

    logic                                             lane_clear;
    abr_shape_e                                       lane_shape;
    logic                                             lane_group;
    logic                                             lane_restart;
    logic                                             lane_commit;
    logic          [MemsPerGroup-1:0]                 lane_run;
    logic                                             lane_whole;
    logic                                             lane_analyze;
    abr_fail_rec_t [MemsPerGroup-1:0]                 lane_rec;
    logic          [MemsPerGroup-1:0]                 slot_busy;
    logic          [MemsPerGroup-1:0]                 slot_done;
    logic          [MemsPerGroup-1:0]                 slot_unrep;
    logic          [MemsPerGroup-1:0]                 slot_early;
    logic          [MemsPerGroup-1:0]                 slot_fault;
    abr_row_rep_t  [MemsPerGroup-1:0][MaxLocRows-1:0] slot_row;
    abr_col_rep_t  [MemsPerGroup-1:0][MaxLocCols-1:0] slot_col;
    logic                                             search_busy;
    logic                                             alloc_busy;
    logic                                             alloc_done;
    logic                                             alloc_ok;
    logic                                             alloc_capped;
    abr_row_rep_t  [     GlbRows-1:0]                 glb_row;
    abr_com_rep_t  [     ComCols-1:0]                 com_col;

    if (IsGroup) begin : g_group_drive
      assign lane_shape                  = grp_shape;
      assign lane_run                    = grp_run;
      assign lane_whole                  = grp_whole;
      assign lane_analyze                = grp_analyze;
      assign lane_rec                    = grp_rec;
      assign grp_done[h-GroupLane]       = slot_done;
      assign grp_unrep[h-GroupLane]      = slot_unrep;
      assign grp_early[h-GroupLane]      = slot_early;
      assign grp_fault[h-GroupLane]      = slot_fault;
      assign grp_row[h-GroupLane]        = slot_row;
      assign grp_col[h-GroupLane]        = slot_col;
      assign grp_glb[h-GroupLane]        = glb_row;
      assign grp_com[h-GroupLane]        = com_col;
      assign grp_ok[h-GroupLane]         = alloc_ok;
      assign grp_capped[h-GroupLane]     = alloc_capped;
      assign grp_alloc_done[h-GroupLane] = alloc_done;
    end else begin : g_local_drive
      assign lane_shape   = shape;
      assign lane_run     = 4'b0001;
      assign lane_whole   = 1'b0;
      assign lane_analyze = analyze;
      always_comb begin
        lane_rec    = '0;
        lane_rec[0] = rec;
      end
    end

    // A tag group has group spares, other shapes run their four slots locally
    assign lane_group   = IsGroup && lane_shape == ShapeTag;
    assign lane_clear   = clear;
    assign lane_restart = restart;
    assign lane_commit  = commit;

    abr_lane_analysis #(
        .CapCycles(Deadline)
    ) u_analysis (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .shape_i       (lane_shape),
        .group_i       (lane_group),
        .whole_i       (lane_whole),
        .strict_i      (1'b0),
        .clear_i       ({MemsPerGroup{lane_clear}}),
        .restart_i     ({MemsPerGroup{lane_restart}}),
        .rec_i         (lane_rec),
        .analyze_i     (lane_run & {MemsPerGroup{lane_analyze}}),
        .commit_i      ({MemsPerGroup{lane_commit}}),
        .busy_o        (slot_busy),
        .done_o        (slot_done),
        .unrep_o       (slot_unrep),
        .early_o       (slot_early),
        .fault_o       (slot_fault),
        .new_row_o     (slot_row),
        .new_col_o     (slot_col),
        .start_i       (lane_analyze),
        .run_i         (lane_run),
        .alloc_busy_o  (alloc_busy),
        .alloc_done_o  (alloc_done),
        .alloc_ok_o    (alloc_ok),
        .alloc_capped_o(alloc_capped),
        .glb_row_o     (glb_row),
        .com_col_o     (com_col),
        .search_busy_o (search_busy)
    );

    assign search_busy_all[h] = search_busy;
  end

  assign busy         = g_harness[LocalLane].slot_busy[0];
  assign done         = g_harness[LocalLane].slot_done[0];
  assign unrep        = g_harness[LocalLane].slot_unrep[0];
  assign early        = g_harness[LocalLane].slot_early[0];
  assign fault        = g_harness[LocalLane].slot_fault[0];
  assign new_row      = g_harness[LocalLane].slot_row[0];
  assign new_col      = g_harness[LocalLane].slot_col[0];
  assign capped_busy  = g_harness[CappedLane].slot_busy[0];
  assign capped_done  = g_harness[CappedLane].slot_done[0];
  assign capped_unrep = g_harness[CappedLane].slot_unrep[0];
  assign capped_early = g_harness[CappedLane].slot_early[0];
  assign capped_fault = g_harness[CappedLane].slot_fault[0];
  assign capped_row   = g_harness[CappedLane].slot_row[0];
  assign capped_col   = g_harness[CappedLane].slot_col[0];

  // FAILURE COLLECTION
  logic          [      GroupW-1:0] group;
  abr_cmd_t                         cmd;
  abr_fail_sum_t [     NumMems-1:0] sums;
  abr_fail_rec_t [MemsPerGroup-1:0] recs;

  abr_fail_collect u_collect (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .group_i(group),
      .cmd_i  (cmd),
      .sum_i  (sums),
      .rec_o  (recs)
  );

  // RUN STATE
  string test_name;
  int    errors;
  int    checks;
  string first_error;
  int    cycle;
  int    worst_cycles;

  function automatic void error(input string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR %s", text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) error(text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  task automatic tick(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // SHAPE FACTS
  function automatic int rows_of(input abr_shape_e s);
    return int'(shape_rows(s));
  endfunction

  function automatic int bits_of(input abr_shape_e s);
    return int'(shape_bits(s));
  endfunction

  function automatic int mem_of(input abr_shape_e s);
    case (s)
      ShapeTag:  return 0;
      ShapeDbuf: return FirstDbufMem;
      default:   return FirstTrkMem;
    endcase
  endfunction

  // RECORD DRIVERS
  task automatic send_report(input int sel, input bit en, input int addr, input int block = 0);
    abr_fail_sum_t summary;
    summary         = '0;
    summary.fail    = en;
    summary.lo      = BitW'(addr);
    summary.hi[0]   = addr[8];
    summary.hi[2:1] = 2'(block);
    rec             = '0;
    rec.valid       = 1'b1;
    rec.report      = 1'b1;
    rec.test        = 1'b1;
    rec.mem         = MemW'(mem_of(shape));
    rec.row         = RowW'(sel);
    rec.sum         = summary;
    tick();
    rec = '0;
  endtask

  task automatic send_rec(input int row, input int col, input int lo, input int hi, input bit multi,
                          input bit test = 1'b1);
    abr_fail_sum_t summary;
    summary.fail  = 1'b1;
    summary.multi = multi;
    summary.lo    = BitW'(lo);
    summary.hi    = BitW'(hi);
    rec           = '0;
    rec.valid     = 1'b1;
    rec.test      = test;
    rec.mem       = MemW'(mem_of(shape));
    rec.row       = RowW'(row);
    rec.col       = ColW'(col);
    rec.sum       = summary;
    tick();
    rec = '0;
  endtask

  task automatic do_clear(input abr_shape_e s);
    shape = s;
    clear = 1'b1;
    tick();
    clear = 1'b0;
    for (int k = 0; k < 8; k++) send_report(k, 1'b0, 0);
  endtask

  task automatic do_restart();
    restart = 1'b1;
    tick();
    restart = 1'b0;
  endtask

  task automatic do_commit();
    commit = 1'b1;
    tick();
    commit = 1'b0;
  endtask

  // FAULT MAP
  // Failing bits per physical word, keyed by row * 4 + column select, and the logical
  // cells a repair must cover.
  logic [MaxPhysBits-1:0] word_fail[int];
  int                     cell_row [$];
  int                     cell_bit [$];

  task automatic map_reset();
    word_fail.delete();
    cell_row.delete();
    cell_bit.delete();
  endtask

  task automatic map_add(input int row, input int col, input int bit_pos);
    int key;
    key = row * 4 + col;
    if (!word_fail.exists(key)) word_fail[key] = '0;
    word_fail[key][bit_pos] = 1'b1;
    if (row < rows_of(shape) && bit_pos < bits_of(shape)) begin
      cell_row.push_back(row);
      cell_bit.push_back(bit_pos);
    end
  endtask

  task automatic send_word(input int row, input int col, input bit test = 1'b1);
    logic [MaxPhysBits-1:0] word;
    int                     lo;
    int                     hi;
    int                     count;
    word  = word_fail[row*4+col];
    lo    = -1;
    hi    = -1;
    count = 0;
    for (int b = 0; b < MaxPhysBits; b++) begin
      if (word[b]) begin
        if (lo < 0) lo = b;
        hi = b;
        count++;
      end
    end
    send_rec(row, col, lo, hi, count > 2, test);
  endtask

  // One read element over the physical rows in either order. A passing read is an idle
  // cycle, so failing reads of neighbouring addresses arrive back to back.
  task automatic read_element(input bit fast_col, input int phys_rows);
    int row;
    int col;
    for (int p = 0; p < 4 * phys_rows; p++) begin
      if (fast_col) begin
        row = p / 4;
        col = p % 4;
      end else begin
        row = p % phys_rows;
        col = p / phys_rows;
      end
      if (word_fail.exists(row * 4 + col)) send_word(row, col);
      else tick();
    end
  endtask

  // ANALYSIS
  logic                          got_unrep;
  logic                          got_early;
  logic                          got_fault;
  abr_row_rep_t [MaxLocRows-1:0] got_row;
  abr_col_rep_t [MaxLocCols-1:0] got_col;
  logic                          capped_seen;
  logic                          capped_got_unrep;
  int                            capped_cycles;

  // No search runs while no analysis does
  function automatic void expect_search_idle();
    check(search_busy_all == '0, $sformatf("search busy %b before the analysis", search_busy_all));
  endfunction

  task automatic run_analysis();
    int cycles;
    tick(2);
    expect_search_idle();
    analyze = 1'b1;
    tick();
    analyze     = 1'b0;
    cycles      = 1;
    capped_seen = 1'b0;
    while (!done && cycles < DoneTimeout) begin
      if (capped_done && !capped_seen) begin
        capped_seen      = 1'b1;
        capped_got_unrep = capped_unrep;
        capped_cycles    = cycles;
      end
      tick();
      cycles++;
    end
    if (!done) begin
      error($sformatf("no done_o within %0d cycles of analyze_i", DoneTimeout));
      return;
    end
    if (capped_done && !capped_seen) begin
      capped_seen      = 1'b1;
      capped_got_unrep = capped_unrep;
      capped_cycles    = cycles;
    end
    if (cycles > worst_cycles) worst_cycles = cycles;
    check(cycles <= int'(AnalysisCap), $sformatf("analysis took %0d cycles", cycles));
    got_unrep = unrep;
    got_early = early;
    got_fault = fault;
    got_row   = new_row;
    got_col   = new_col;
    tick();
  endtask

  // CHECKS
  function automatic void expect_verdict(input bit exp_unrep, input bit exp_early);
    check(got_unrep === exp_unrep, $sformatf("unrep_o %0b, expected %0b", got_unrep, exp_unrep));
    check(got_early === exp_early, $sformatf("early_o %0b, expected %0b", got_early, exp_early));
    check(!got_unrep || (got_row == '0 && got_col == '0), "spares reported with a verdict");
  endfunction

  function automatic void expect_row(input int spare, input bit en, input int row = 0);
    check(got_row[spare].en === en && (!en || int'(got_row[spare].row) == row), $sformatf(
          "spare row %0d: en %0b row %0d, expected en %0b row %0d",
          spare,
          got_row[spare].en,
          got_row[spare].row,
          en,
          row
          ));
  endfunction

  function automatic void expect_col(input int spare, input bit en, input int bit_pos = 0);
    check(got_col[spare].en === en && (!en || int'(got_col[spare].bit_pos) == bit_pos), $sformatf(
          "spare column %0d: en %0b bit %0d, expected en %0b bit %0d",
          spare,
          got_col[spare].en,
          got_col[spare].bit_pos,
          en,
          bit_pos
          ));
  endfunction

  // Two spare columns on bits a and b in either order
  function automatic void expect_col_pair(input int a, input int b);
    bit straight;
    bit crossed;
    straight = got_col[0].en && got_col[1].en && int'(got_col[0].bit_pos) == a &&
        int'(got_col[1].bit_pos) == b;
    crossed = got_col[0].en && got_col[1].en && int'(got_col[0].bit_pos) == b &&
        int'(got_col[1].bit_pos) == a;
    check(straight || crossed, $sformatf(
          "spare columns %0b:%0d %0b:%0d, expected bits %0d and %0d",
          got_col[0].en,
          got_col[0].bit_pos,
          got_col[1].en,
          got_col[1].bit_pos,
          a,
          b
          ));
  endfunction

  // Every logical faulty cell of the map lies on a reported spare.
  function automatic void expect_covered();
    for (int i = 0; i < cell_row.size(); i++) begin
      bit covered;
      covered = 1'b0;
      for (int s = 0; s < MaxLocRows; s++) begin
        if (got_row[s].en && int'(got_row[s].row) == cell_row[i]) covered = 1'b1;
      end
      for (int s = 0; s < MaxLocCols; s++) begin
        if (got_col[s].en && int'(got_col[s].bit_pos) == cell_bit[i]) covered = 1'b1;
      end
      check(covered, $sformatf("cell row %0d bit %0d left uncovered", cell_row[i], cell_bit[i]));
    end
  endfunction

  // DIRECTED TESTS
  task automatic test_back_to_back();
    do_clear(ShapeDbuf);
    map_reset();
    map_add(1, 0, 5);
    map_add(2, 0, 6);
    map_add(1, 1, 7);
    map_add(2, 1, 5);
    send_word(1, 0);
    send_word(2, 0);
    send_word(1, 1);
    send_word(2, 1);
    run_analysis();
    // Three columns for two spare columns: row 1, first in the search, takes spare row 0.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 1);
    expect_row(1, 1'b0);
    expect_col_pair(5, 6);
    expect_covered();

    // A column reaching three rows in consecutive cycles becomes must-repair.
    do_clear(ShapeDbuf);
    map_reset();
    map_add(10, 0, 20);
    map_add(11, 0, 20);
    map_add(12, 0, 20);
    map_add(30, 0, 40);
    map_add(31, 0, 41);
    for (int r = 10; r <= 12; r++) send_word(r, 0);
    send_word(30, 0);
    send_word(31, 0);
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 30);
    expect_row(1, 1'b0);
    expect_col_pair(20, 41);
    expect_covered();
  endtask

  task automatic test_bitline(input bit fast_col);
    do_clear(ShapeDbuf);
    map_reset();
    // Bit line 9 stuck through every physical row, spare rows included
    for (int r = 0; r < DbufPhysRows; r++) begin
      if (fast_col) for (int c = 0; c < 4; c++) map_add(r, c, 9);
      else map_add(r, 2, 9);
    end
    map_add(50, fast_col ? 1 : 0, 100);
    read_element(fast_col, DbufPhysRows);
    check(!early, "early verdict on a bit line and one cell");
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b0);
    expect_col_pair(9, 100);
    expect_covered();
  endtask

  task automatic test_tag_three_words(input bit extra_rows);
    do_clear(ShapeTag);
    map_reset();
    map_add(37, 0, 3);
    map_add(37, 1, 20);
    map_add(37, 2, 61);
    if (extra_rows) begin
      map_add(100, 0, 5);
      map_add(200, 0, 6);
      map_add(300, 0, 7);
    end
    read_element(1'b1, TagPhysRows);
    run_analysis();
    if (!extra_rows) begin
      // One local column cannot take two of the three bits, so row 37 is must-repair.
      expect_verdict(1'b0, 1'b0);
      expect_row(0, 1'b1, 37);
      expect_row(1, 1'b0);
      expect_col(0, 1'b0);
      expect_covered();
    end else begin
      expect_verdict(1'b1, 1'b0);
    end
  endtask

  task automatic test_overflow();
    do_clear(ShapeDbuf);
    for (int r = 0; r < BitmapDepth; r++) send_rec(10 + r, 0, 10 + r, 10 + r, 1'b0);
    tick(4);
    check(!early && !unrep, "early verdict with the bitmap not yet full");
    send_rec(10 + BitmapDepth, 0, 10 + BitmapDepth, 10 + BitmapDepth, 1'b0);
    tick(4);
    check(early && unrep, "no early verdict within four cycles of the overflowing row");
    run_analysis();
    expect_verdict(1'b1, 1'b1);

    // Three must-repair rows against two spare rows
    do_clear(ShapeDbuf);
    send_rec(5, 0, 1, 9, 1'b1);
    send_rec(6, 0, 1, 9, 1'b1);
    tick(4);
    check(!early, "early verdict with two must-repair rows");
    send_rec(7, 0, 1, 9, 1'b1);
    tick(4);
    check(early && unrep, "no early verdict for three must-repair rows");
    run_analysis();
    expect_verdict(1'b1, 1'b1);

    // Column 9 on three rows is folded out, leaving room for six more rows.
    do_clear(ShapeDbuf);
    for (int r = 0; r < 3; r++) send_rec(r, 0, 9, 9, 1'b0);
    for (int r = 0; r < BitmapDepth - 2; r++) send_rec(20 + r, 0, 20 + r, 20 + r, 1'b0);
    tick(4);
    check(!early, "early verdict although the bitmap fits after folding");
    run_analysis();
    expect_verdict(1'b1, 1'b0);
  endtask

  task automatic test_defective_spare_row();
    do_clear(ShapeDbuf);
    map_reset();
    for (int b = 60; b <= 63; b++) map_add(7, 0, b);
    map_add(DbufRows, 1, 50);
    read_element(1'b0, DbufPhysRows);
    run_analysis();
    // Spare row 0 would need a spare column for bit 50, spare row 1 needs none.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b1, 7);
    expect_col(0, 1'b0);
    expect_col(1, 1'b0);
    expect_covered();
  endtask

  task automatic test_spare_defects();
    do_clear(ShapeDbuf);
    map_reset();
    // Slot 0 (bit 144) stuck on every physical row, spare row 0 defective, row 20
    // must-repair, and column 33 failing on rows 5 and 6.
    for (int r = 0; r < DbufPhysRows; r++) map_add(r, 0, DbufBits);
    for (int b = 10; b <= 40; b++) map_add(DbufRows, 0, b);
    for (int b = 30; b <= 35; b++) map_add(20, 1, b);
    map_add(5, 2, 33);
    map_add(6, 2, 33);
    read_element(1'b0, DbufPhysRows);
    run_analysis();
    // Spare column 0 is rejected by the slot and spare row 0 by its own failures.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b1, 20);
    expect_col(0, 1'b0);
    expect_col(1, 1'b1, 33);
    expect_covered();
  endtask

  task automatic test_slot_on_must_row();
    do_clear(ShapeDbuf);
    map_reset();
    map_add(20, 0, 70);
    map_add(20, 0, DbufBits);
    for (int b = 3; b <= 60; b += 19) map_add(20, 1, b);
    map_add(5, 2, 33);
    map_add(6, 2, 33);
    map_add(7, 2, 40);
    map_add(8, 2, 40);
    send_word(20, 0);
    send_word(20, 1);
    send_word(5, 2);
    send_word(6, 2);
    send_word(7, 2);
    send_word(8, 2);
    run_analysis();
    // The slot failed only on must-repair row 20, so both spare columns stay usable.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 20);
    expect_row(1, 1'b0);
    expect_col_pair(33, 40);
    expect_covered();
  endtask

  task automatic test_dbuf_bitline_spares();
    do_clear(ShapeDbuf);
    map_reset();
    for (int r = 0; r < DbufPhysRows; r++) map_add(r, 0, 7);
    for (int b = 30; b <= 32; b++) map_add(20, 3, b);
    read_element(1'b1, DbufPhysRows);
    run_analysis();
    // Column 7 goes to a spare column, which also clears spare row 0 for row 20.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 20);
    expect_row(1, 1'b0);
    expect_col(0, 1'b1, 7);
    expect_col(1, 1'b0);
    expect_covered();
  endtask

  task automatic test_tag_wordline_slots();
    do_clear(ShapeTag);
    map_reset();
    map_add(37, 1, 79);
    map_add(37, 1, TagBits);
    for (int c = 0; c < 4; c += 2) for (int b = 0; b < TagPhysBits; b++) map_add(37, c, b);
    for (int b = 0; b < TagPhysBits; b++) map_add(37, 3, b);
    map_add(100, 0, 5);
    map_add(200, 0, 5);
    map_add(300, 0, 5);
    send_word(37, 0);
    send_word(37, 1);
    send_word(37, 2);
    send_word(37, 3);
    send_word(100, 0);
    send_word(200, 0);
    send_word(300, 0);
    run_analysis();
    // The slot failures lie on must-repair row 37, so the local column takes bit 5.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 37);
    expect_row(1, 1'b0);
    expect_col(0, 1'b1, 5);
    expect_covered();
  endtask

  task automatic test_reported_spares();
    do_clear(ShapeDbuf);
    send_report(int'(RptLocRow0), 1'b1, 5);
    send_report(int'(RptLocCol0), 1'b1, 9);
    map_reset();
    for (int b = 30; b <= 35; b++) map_add(20, 1, b);
    map_add(30, 0, 40);
    map_add(31, 0, 40);
    send_word(20, 1);
    send_word(30, 0);
    send_word(31, 0);
    run_analysis();
    // Spares in use are skipped: one free row leaves column 40 must-repair.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b1, 20);
    expect_col(0, 1'b0);
    expect_col(1, 1'b1, 40);
    expect_covered();
  endtask

  task automatic test_retest();
    do_clear(ShapeDbuf);
    send_rec(10, 0, 1, 40, 1'b1);
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 10);
    do_commit();

    // Row 10 now on spare row 0 fails at bit 60: one spare column is enough.
    do_restart();
    send_rec(10, 1, 60, 60, 1'b0, 1'b0);
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b0);
    expect_col(0, 1'b1, 60);
    expect_col(1, 1'b0);
    check(got_fault, "fault_o low after a retest failure");
    do_commit();

    // Only higher-priority spares may re-repair row 10 and bit 60.
    do_restart();
    send_rec(10, 2, 2, 50, 1'b1, 1'b0);
    send_rec(11, 0, 60, 60, 1'b0, 1'b0);
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b1, 10);
    expect_col(0, 1'b0);
    expect_col(1, 1'b1, 60);
    do_commit();

    // Row 10 on the last local spare row cannot be repaired again.
    do_restart();
    send_rec(10, 3, 2, 50, 1'b1, 1'b0);
    tick(4);
    check(early, "no early verdict for a must-repair row on the last spare row");
    run_analysis();
    expect_verdict(1'b1, 1'b1);
  endtask

  task automatic test_reset_mid_traffic();
    do_clear(ShapeDbuf);
    for (int r = 0; r < 3; r++) send_rec(40 + r, 0, 1, 30, 1'b1);
    // Core reset while records stream in
    rec       = '0;
    rec.valid = 1'b1;
    rec.test  = 1'b1;
    rec.row   = RowW'(60);
    rec.sum   = '{fail: 1'b1, multi: 1'b1, hi: 30, lo: 1};
    rst_n     = 1'b0;
    tick(2);
    check(!busy && !done && !unrep && !early && !fault && new_row == '0 && new_col == '0,
          "analyzer outputs not idle in reset");
    rec   = '0;
    rst_n = 1'b1;

    // First cycle after reset: a new pass on a tracker
    do_clear(ShapeTrk);
    map_reset();
    map_add(9, 0, 17);
    send_word(9, 0);
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b0);
    expect_row(1, 1'b0);
    expect_col(0, 1'b1, 17);
    expect_col(1, 1'b0);
    expect_covered();

    // A clear during the search abandons it without done_o.
    map_reset();
    map_add(1, 0, 10);
    map_add(1, 0, 11);
    map_add(2, 0, 12);
    map_add(2, 0, 13);
    map_add(3, 0, 14);
    do_clear(ShapeDbuf);
    send_word(1, 0);
    send_word(2, 0);
    send_word(3, 0);
    tick(2);
    analyze = 1'b1;
    tick();
    analyze = 1'b0;
    tick(4);
    clear = 1'b1;
    tick();
    clear = 1'b0;
    for (int c = 0; c < 40; c++) begin
      check(!done, "done_o after a clear abandoned the analysis");
      tick();
    end
    check(!busy && !unrep, "analyzer not idle after the clear");
  endtask

  task automatic test_no_fault();
    do_clear(ShapeTrk);
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    check(!got_fault, "fault_o set without failures");
    check(got_row == '0 && got_col == '0, "spares reported without failures");
  endtask

  task automatic test_cap();
    do_clear(ShapeDbuf);
    map_reset();
    map_add(1, 0, 10);
    map_add(1, 0, 11);
    map_add(2, 0, 12);
    map_add(2, 0, 13);
    map_add(3, 0, 14);
    send_word(1, 0);
    send_word(2, 0);
    send_word(3, 0);
    run_analysis();
    // Only the pair of rows 1 and 2 leaves few enough columns.
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 1);
    expect_row(1, 1'b1, 2);
    expect_col(0, 1'b1, 14);
    expect_covered();
    check(capped_seen, "capped analyzer gave no done_o");
    if (capped_seen) begin
      check(capped_got_unrep, "capped analyzer reported a repair");
      check(capped_cycles <= int'(ShortCap), $sformatf(
            "capped analyzer took %0d cycles against %0d", capped_cycles, ShortCap));
    end
  endtask

  // FAILURE COLLECTION
  // A command issued in cycle t has its summaries driven RecLat - 1 cycles later, and its
  // records must appear in the cycle after that.
  typedef struct {
    abr_cmd_t                         cmd;
    abr_fail_sum_t [MemsPerGroup-1:0] summary;
  } collect_item_t;

  task automatic test_collect();
    localparam int Cycles = 400;
    localparam int Lag = int'(RecLat) - 1;
    collect_item_t items   [Cycles];
    int            checked;
    group = GroupW'(FirstDbufGroup + 1);
    tick(2);
    checked = 0;
    for (int t = 0; t < Cycles; t++) begin
      items[t].cmd = '0;
      if (t < Cycles - Lag - 8) begin
        items[t].cmd.valid = 1'b1;
        items[t].cmd.op    = (t % 37 == 5) ? OpReport : ((t % 3 == 2) ? OpWrite : OpRead);
        items[t].cmd.test  = 1'(t % 2);
        items[t].cmd.row   = RowW'($urandom_range(0, DbufPhysRows - 1));
        items[t].cmd.col   = ColW'($urandom_range(0, 3));
      end
      for (int s = 0; s < MemsPerGroup; s++) begin
        items[t].summary[s] = '0;
        if (items[t].cmd.valid && items[t].cmd.op == OpRead && ($urandom_range(
                0, 2
            ) == 0 || t % 11 == 0)) begin
          items[t].summary[s].fail  = 1'b1;
          items[t].summary[s].lo    = BitW'($urandom_range(0, 100));
          items[t].summary[s].hi    = items[t].summary[s].lo + BitW'($urandom_range(0, 40));
          items[t].summary[s].multi = items[t].summary[s].hi > items[t].summary[s].lo + 1;
        end else if (items[t].cmd.valid && items[t].cmd.op == OpReport) begin
          items[t].summary[s].fail = 1'(s % 2);
          items[t].summary[s].lo   = BitW'(s * 7);
        end
      end
      cmd = items[t].cmd;

      // Other groups fail all the time and must never reach the lane.
      for (int i = 0; i < NumMems; i++) sums[i] = '{fail: 1'b1, multi: 1'b0, hi: 1, lo: 1};
      for (int s = 0; s < MemsPerGroup; s++) begin
        sums[int'(group)*MemsPerGroup+s] = (t >= Lag) ? items[t-Lag].summary[s] : '0;
      end
      tick();

      if (t >= Lag) begin
        for (int s = 0; s < MemsPerGroup; s++) begin
          bit            exp_valid;
          bit            exp_report;
          collect_item_t old;
          old        = items[t-Lag];
          exp_report = old.cmd.valid && old.cmd.op == OpReport;
          exp_valid  = old.summary[s].fail || exp_report;
          check(recs[s].valid === exp_valid, $sformatf(
                "cycle %0d slot %0d: record valid %0b, expected %0b", t, s, recs[s].valid, exp_valid
                ));
          if (recs[s].valid === exp_valid && exp_valid) begin
            check(
                recs[s].report === exp_report && recs[s].row === old.cmd.row &&
                  recs[s].col === old.cmd.col && recs[s].test === old.cmd.test &&
                  recs[s].sum === old.summary[s] &&
                  int'(recs[s].mem) == int'(group) * MemsPerGroup + s,
                $sformatf("cycle %0d slot %0d: record fields differ", t, s));
            checked++;
          end
        end
      end
    end
    cmd  = '0;
    sums = '0;
    check(checked >= 200, $sformatf("only %0d records checked", checked));
  endtask

  // RANDOM MAPS AGAINST AN EXHAUSTIVE ALLOCATOR
  // Small maps on a few rows and bits, so rows and columns interact. With at most eight
  // cells neither table can overflow, and the analyzer must match the allocator exactly.
  function automatic bit exhaustive_repairable(input abr_shape_e s);
    int rows [$];
    int cols;
    cols = int'(shape_loc_cols(s));
    foreach (cell_row[i]) if (!(cell_row[i] inside {rows})) rows.push_back(cell_row[i]);
    for (int a = -1; a < rows.size(); a++) begin
      for (int b = a; b < rows.size(); b++) begin
        int bits[$];
        if (b == a && a >= 0) continue;
        foreach (cell_row[i]) begin
          if ((a >= 0 && cell_row[i] == rows[a]) || (b >= 0 && cell_row[i] == rows[b])) continue;
          if (!(cell_bit[i] inside {bits})) bits.push_back(cell_bit[i]);
        end
        if (bits.size() <= cols) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic test_random();
    int maps;
    int repaired;
    int repairable;
    if (!$value$plusargs("MAPS=%d", maps)) maps = 300;
    repaired   = 0;
    repairable = 0;
    for (int m = 0; m < maps; m++) begin
      abr_shape_e s;
      int row_pool[5], bit_pool[5];
      int cells;
      int order;
      bit oracle;
      s = abr_shape_e'(m % 3);
      do_clear(s);
      map_reset();
      foreach (row_pool[i]) row_pool[i] = $urandom_range(0, rows_of(s) - 1);
      foreach (bit_pool[i]) bit_pool[i] = $urandom_range(0, bits_of(s) - 1);
      cells = $urandom_range(1, 8);
      for (int c = 0; c < cells; c++) begin
        map_add(row_pool[$urandom_range(0, 4)], $urandom_range(0, 3), bit_pool[$urandom_range(0, 4
                )]);
      end
      order = $urandom_range(0, 1);
      for (int p = 0; p < 4 * rows_of(s); p++) begin
        int row;
        int col;
        row = (order != 0) ? p / 4 : p % rows_of(s);
        col = (order != 0) ? p % 4 : p / rows_of(s);
        if (word_fail.exists(row * 4 + col)) begin
          send_word(row, col);
          if ($urandom_range(0, 3) == 0) tick();
        end
      end
      run_analysis();
      oracle = exhaustive_repairable(s);
      if (oracle) repairable++;
      if (!got_unrep) begin
        repaired++;
        expect_covered();
        for (int j = int'(shape_loc_cols(s)); j < MaxLocCols; j++) begin
          check(!got_col[j].en, $sformatf("map %0d: absent spare column %0d", m, j));
        end
      end
      check(got_unrep != oracle, $sformatf(
            "map %0d shape %0d cells %0d: unrep_o %0b, exhaustive allocator %0s",
            m,
            s,
            cells,
            got_unrep,
            oracle ? "repairs" : "rejects"
            ));
      if (errors > 10) break;
    end
    $display("random: %0d maps, %0d repairable, %0d repaired, worst analysis %0d cycles", maps,
             repairable, repaired, worst_cycles);
  endtask

  // RANDOM MAPS WITH SPARE DEFECTS
  // No exact allocator covers the spare rules, so every reported repair is checked
  // against the physical array instead: spare rows and columns in use must be sound where
  // they are read.
  function automatic void expect_sound_spares(input abr_shape_e s);
    int rows;
    int bits;
    rows = rows_of(s);
    bits = bits_of(s);
    foreach (word_fail[key]) begin
      int row;
      row = key / 4;
      for (int b = 0; b < MaxPhysBits; b++) begin
        if (!word_fail[key][b]) continue;
        // A spare row in use reads its logical bits and the slots of spare columns in use.
        for (int i = 0; i < MaxLocRows; i++) begin
          if (got_row[i].en && row == rows + i) begin
            bit covered;
            covered = 1'b0;
            for (int j = 0; j < MaxLocCols; j++) begin
              if (got_col[j].en && int'(got_col[j].bit_pos) == b) covered = 1'b1;
              if (got_col[j].en) begin
                check(b != bits + j, $sformatf(
                      "spare row %0d and spare column %0d meet on a bad cell", i, j));
              end
            end
            if (b < bits) check(covered, $sformatf("spare row %0d used with bad bit %0d", i, b));
          end
        end
        // A spare column in use is read on every logical row not moved to a spare row.
        for (int j = 0; j < MaxLocCols; j++) begin
          if (got_col[j].en && b == bits + j && row < rows) begin
            bit moved;
            moved = 1'b0;
            for (int i = 0; i < MaxLocRows; i++) begin
              if (got_row[i].en && int'(got_row[i].row) == row) moved = 1'b1;
            end
            check(moved, $sformatf("spare column %0d used with a bad cell on row %0d", j, row));
          end
        end
      end
    end
  endfunction

  task automatic test_random_spares();
    int maps;
    int repaired;
    if (!$value$plusargs("MAPS=%d", maps)) maps = 300;
    repaired = 0;
    for (int m = 0; m < maps; m++) begin
      abr_shape_e s;
      int row_pool[6], bit_pool[6];
      int cells;
      int rows;
      int bits;
      int slots;
      s     = abr_shape_e'(m % 3);
      rows  = rows_of(s);
      bits  = bits_of(s);
      slots = int'(shape_loc_cols(s));
      do_clear(s);
      map_reset();
      foreach (row_pool[i]) row_pool[i] = (i < 4) ? $urandom_range(0, rows - 1) : rows + i - 4;
      foreach (bit_pool[i]) bit_pool[i] = (i < 4) ? $urandom_range(0, bits - 1) : bits + i - 4;
      if (slots < 2) bit_pool[5] = bit_pool[0];
      cells = $urandom_range(1, 7);
      for (int c = 0; c < cells; c++) begin
        map_add(row_pool[$urandom_range(0, 5)], $urandom_range(0, 3), bit_pool[$urandom_range(0, 5
                )]);
      end
      for (int p = 0; p < 4 * (rows + MaxLocRows); p++) begin
        int row;
        int col;
        row = p / 4;
        col = p % 4;
        if (word_fail.exists(row * 4 + col)) send_word(row, col);
      end
      run_analysis();
      if (!got_unrep) begin
        repaired++;
        expect_covered();
        expect_sound_spares(s);
        for (int j = slots; j < MaxLocCols; j++) begin
          check(!got_col[j].en, $sformatf("map %0d: absent spare column %0d", m, j));
        end
      end
      if (errors > 10) break;
    end
    $display("random_spares: %0d maps, %0d repaired, worst analysis %0d cycles", maps, repaired,
             worst_cycles);
    check(repaired >= maps / 4, $sformatf("only %0d of %0d maps repaired", repaired, maps));
  endtask


  // TAG-GROUP CASES
  // Failing bits per block and physical word, and the logical cells a repair must cover
  logic         [MaxPhysBits-1:0]                                   grp_word       [int];
  int                                                               grp_cell_block [$];
  int                                                               grp_cell_row   [$];
  int                                                               grp_cell_bit   [$];
  logic         [            1:0][MemsPerGroup-1:0]                 grp_got_unrep;
  logic         [            1:0][MemsPerGroup-1:0]                 grp_got_early;
  abr_row_rep_t [            1:0][MemsPerGroup-1:0][MaxLocRows-1:0] grp_got_row;
  abr_col_rep_t [            1:0][MemsPerGroup-1:0][MaxLocCols-1:0] grp_got_col;
  abr_row_rep_t [            1:0][     GlbRows-1:0]                 grp_got_glb;
  abr_com_rep_t [            1:0][     ComCols-1:0]                 grp_got_com;
  logic         [            1:0]                                   grp_got_ok;
  logic         [            1:0]                                   grp_got_capped;
  int                                                               grp_cycles;

  // Spares the C solver may use, defective common slots and the record kind
  int                                                               grp_glb_free;
  int                                                               grp_com_free;
  int                                                               grp_loc_rows;
  int                                                               grp_loc_cols;
  int                                                               grp_bad_block  [$];
  int                                                               grp_bad_slot   [$];
  bit                                                               grp_test_rec;

  task automatic grp_report(input int sel, input bit en, input int addr, input int block);
    abr_fail_sum_t summary;
    summary         = '0;
    summary.fail    = en;
    summary.lo      = BitW'(addr);
    summary.hi[0]   = addr[8];
    summary.hi[2:1] = 2'(block);
    for (int b = 0; b < MemsPerGroup; b++) begin
      grp_rec[b]        = '0;
      grp_rec[b].valid  = 1'b1;
      grp_rec[b].report = 1'b1;
      grp_rec[b].test   = 1'b1;
      grp_rec[b].mem    = MemW'(b);
      grp_rec[b].row    = RowW'(sel);
      grp_rec[b].sum    = summary;
    end
    tick();
    grp_rec = '0;
  endtask

  // Clear with every spare unused except one used global row or common column
  task automatic grp_clear(input int used_sel = -1, input int used_addr = 0,
                           input int used_block = 0, input abr_shape_e s = ShapeTag);
    shape     = ShapeTag;
    grp_shape = s;
    clear     = 1'b1;
    tick();
    clear = 1'b0;
    for (int k = 0; k < 8; k++)
      grp_report(k, k == used_sel, (k == used_sel) ? used_addr : 0,
                 (k == used_sel) ? used_block : 0);
    grp_run      = '1;
    grp_whole    = 1'b1;
    grp_test_rec = 1'b1;
    grp_glb_free = int'(GlbRows);
    grp_com_free = int'(ComCols);
    grp_loc_rows = int'(MaxLocRows);
    grp_loc_cols = int'(shape_loc_cols(s));
    grp_bad_block.delete();
    grp_bad_slot.delete();
    grp_word.delete();
    grp_cell_block.delete();
    grp_cell_row.delete();
    grp_cell_bit.delete();
  endtask

  task automatic grp_add(input int block, input int row, input int col, input int bit_pos);
    int key;
    key = (block * 1024 + row) * 4 + col;
    if (!grp_word.exists(key)) grp_word[key] = '0;
    grp_word[key][bit_pos] = 1'b1;
    if (row < rows_of(grp_shape) && bit_pos < bits_of(grp_shape)) begin
      grp_cell_block.push_back(block);
      grp_cell_row.push_back(row);
      grp_cell_bit.push_back(bit_pos);
    end
  endtask

  // A word line failing at every bit of a block, spare slots included
  task automatic grp_add_line(input int block, input int row);
    for (int b = 0; b < int'(shape_phys_bits(grp_shape)); b++) grp_add(block, row, 0, b);
  endtask

  // Every failing word as a record to its own slot, in ascending address order
  task automatic grp_send();
    foreach (grp_word[key]) begin
      logic          [MaxPhysBits-1:0] word;
      abr_fail_sum_t                   summary;
      int                              block;
      int                              lo;
      int                              hi;
      int                              count;
      block = key / 4096;
      word  = grp_word[key];
      lo    = -1;
      hi    = -1;
      count = 0;
      for (int b = 0; b < MaxPhysBits; b++) begin
        if (word[b]) begin
          if (lo < 0) lo = b;
          hi = b;
          count++;
        end
      end
      summary.fail         = 1'b1;
      summary.multi        = count > 2;
      summary.lo           = BitW'(lo);
      summary.hi           = BitW'(hi);
      grp_rec              = '0;
      grp_rec[block].valid = 1'b1;
      grp_rec[block].test  = grp_test_rec;
      grp_rec[block].mem   = MemW'(block);
      grp_rec[block].row   = RowW'((key / 4) % 1024);
      grp_rec[block].col   = ColW'(key % 4);
      grp_rec[block].sum   = summary;
      tick();
    end
    grp_rec = '0;
  endtask

  task automatic grp_analysis(input logic [MemsPerGroup-1:0] run);
    logic [1:0][MemsPerGroup-1:0] seen;
    grp_run   = run;
    grp_whole = run == '1;
    tick(2);
    expect_search_idle();
    grp_analyze = 1'b1;
    tick();
    grp_analyze   = 1'b0;
    grp_cycles    = 1;
    seen          = '0;
    grp_got_unrep = '0;
    grp_got_early = '0;
    grp_got_row   = '0;
    grp_got_col   = '0;
    while ((seen[0] & run) != run || (seen[1] & run) != run) begin
      for (int h = 0; h < 2; h++) begin
        check((grp_done[h] & ~run) == '0, $sformatf(
              "slots %b outside the run %b reported done", grp_done[h], run));
        for (int b = 0; b < MemsPerGroup; b++) begin
          if (grp_done[h][b] && !seen[h][b]) begin
            seen[h][b]          = 1'b1;
            grp_got_unrep[h][b] = grp_unrep[h][b];
            grp_got_early[h][b] = grp_early[h][b];
            grp_got_row[h][b]   = grp_row[h][b];
            grp_got_col[h][b]   = grp_col[h][b];
            grp_got_glb[h]      = grp_glb[h];
            grp_got_com[h]      = grp_com[h];
            grp_got_ok[h]       = grp_ok[h];
            grp_got_capped[h]   = grp_capped[h];
            if (h == 0 && grp_cycles > worst_cycles) worst_cycles = grp_cycles;
          end
        end
      end
      if (grp_cycles > int'(DoneTimeout)) begin
        error($sformatf("group slots done %b %b within %0d cycles", seen[1], seen[0], DoneTimeout));
        return;
      end
      tick();
      grp_cycles++;
    end
    check(worst_cycles <= int'(AnalysisCap), $sformatf("analysis took %0d cycles", worst_cycles));
  endtask

  // Every faulty cell of a block in the run is on a spare the harness assigned
  function automatic void grp_expect_covered(input int h, input logic [MemsPerGroup-1:0] run);
    foreach (grp_cell_row[i]) begin
      int b;
      bit covered;
      b = grp_cell_block[i];
      if (!run[b]) continue;
      covered = 1'b0;
      for (int g = 0; g < GlbRows; g++) begin
        if (grp_got_glb[h][g].en && int'(grp_got_glb[h][g].row) == grp_cell_row[i]) covered = 1;
      end
      for (int r = 0; r < MaxLocRows; r++) begin
        if (grp_got_row[h][b][r].en && int'(grp_got_row[h][b][r].row) == grp_cell_row[i])
          covered = 1;
      end
      if (grp_got_col[h][b][0].en && int'(grp_got_col[h][b][0].bit_pos) == grp_cell_bit[i])
        covered = 1;
      for (int c = 0; c < ComCols; c++) begin
        if (grp_got_com[h][c].en && int'(grp_got_com[h][c].block) == b &&
            int'(grp_got_com[h][c].bit_pos) == grp_cell_bit[i])
          covered = 1;
      end
      check(covered, $sformatf(
            "block %0d cell (%0d, %0d) left uncovered", b, grp_cell_row[i], grp_cell_bit[i]));
    end
  endfunction

  function automatic void grp_expect(input bit exp_ok, input logic [MemsPerGroup-1:0] exp_unrep,
                                     input logic [MemsPerGroup-1:0] exp_early);
    check(grp_got_ok[0] === exp_ok, $sformatf(
          "allocation ok %0b, expected %0b", grp_got_ok[0], exp_ok));
    check((grp_got_unrep[0] & grp_run) === exp_unrep, $sformatf(
          "unrep_o %b, expected %b", grp_got_unrep[0] & grp_run, exp_unrep));
    check((grp_got_early[0] & grp_run) === exp_early, $sformatf(
          "early_o %b, expected %b", grp_got_early[0] & grp_run, exp_early));
    if (exp_ok) grp_expect_covered(0, grp_run);
    check(grp_got_ok[0] || (grp_got_glb[0] == '0 && grp_got_com[0] == '0),
          "group spares reported without an allocation");
    // The short cap never allows an allocation of a failing group
    check(!grp_got_ok[1] || grp_fault[1] == '0, "allocation beyond the short cycle cap");
    check(grp_got_ok[1] || grp_fault[1] == '0 || grp_got_capped[1] || grp_got_early[1] != '0,
          "short-cap allocation failed without reaching its cap");
    check(grp_fault[1] != '0 || (grp_got_unrep[1] & grp_run) == '0,
          "fault-free group refused under the short cap");
  endfunction

  function automatic void grp_expect_glb(input int spare, input bit en, input int row = 0);
    check(grp_got_glb[0][spare].en === en && (!en || int'(grp_got_glb[0][spare].row) == row),
          $sformatf(
          "global row %0d: en %0b row %0d, expected en %0b row %0d",
          spare,
          grp_got_glb[0][spare].en,
          grp_got_glb[0][spare].row,
          en,
          row
          ));
  endfunction

  function automatic void grp_expect_com(input int spare, input bit en, input int block = 0,
                                         input int bit_pos = 0);
    check(
        grp_got_com[0][spare].en === en &&
          (!en || (int'(grp_got_com[0][spare].block) == block &&
                   int'(grp_got_com[0][spare].bit_pos) == bit_pos)),
        $sformatf(
        "common column %0d: en %0b block %0d bit %0d, expected en %0b block %0d bit %0d",
        spare,
        grp_got_com[0][spare].en,
        grp_got_com[0][spare].block,
        grp_got_com[0][spare].bit_pos,
        en,
        block,
        bit_pos
        ));
  endfunction

  // Word line 77 fails in every block, and every block has two more bad word lines, so
  // the local rows take the block's own lines and a global row takes 77.
  task automatic test_group_global_row();
    grp_clear();
    for (int b = 0; b < MemsPerGroup; b++) begin
      grp_add_line(b, 77);
      grp_add_line(b, 100 + b);
      grp_add_line(b, 200 + b);
    end
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b1, 77);
    grp_expect_glb(1, 1'b0);
    grp_expect_com(0, 1'b0);
    grp_expect_com(1, 1'b0);

    // A word line failing in two blocks goes to a global row although local rows are free
    grp_clear();
    grp_add_line(0, 90);
    grp_add_line(2, 90);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b1, 90);
    grp_expect_glb(1, 1'b0);
    check(grp_got_row[0][0] == '0 && grp_got_row[0][2] == '0, "local row taken for line 90");
  endtask

  // Word lines 300 and 301 fail in every block, and every block has two bad word lines of
  // its own. Four full lines per block leave one repair: both global rows on the shared
  // lines and the local rows on the block's own lines.
  task automatic test_group_two_global_lines();
    grp_clear();
    for (int b = 0; b < MemsPerGroup; b++) begin
      grp_add_line(b, 300);
      grp_add_line(b, 301);
      grp_add_line(b, 310 + b);
      grp_add_line(b, 320 + b);
    end
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    check(
        grp_got_glb[0][0].en && grp_got_glb[0][1].en &&
          (int'(grp_got_glb[0][0].row) + int'(grp_got_glb[0][1].row) == 601) &&
          grp_got_glb[0][0].row != grp_got_glb[0][1].row,
        $sformatf(
        "global rows en %0b %0b on %0d %0d, expected lines 300 and 301",
        grp_got_glb[0][0].en,
        grp_got_glb[0][1].en,
        grp_got_glb[0][0].row,
        grp_got_glb[0][1].row
        ));
    grp_expect_com(0, 1'b0);
    grp_expect_com(1, 1'b0);
  endtask

  // The same map with block 3 out of the run: no global row, so three bad lines in a
  // block are unrepairable, and the early verdict says so before the analysis.
  task automatic test_group_partial();
    grp_clear();
    for (int b = 0; b < MemsPerGroup - 1; b++) begin
      grp_add_line(b, 77);
      grp_add_line(b, 100 + b);
      grp_add_line(b, 200 + b);
    end
    grp_run   = 4'b0111;
    grp_whole = 1'b0;
    grp_send();
    grp_analysis(4'b0111);
    grp_expect(1'b0, 4'b0111, 4'b0111);

    // Common columns stay allocatable: three bad bit lines in block 1
    grp_clear();
    grp_run   = 4'b0111;
    grp_whole = 1'b0;
    for (int r = 0; r < 5; r++) begin
      grp_add(1, 10 + r, 0, 5);
      grp_add(1, 20 + r, 1, 9);
      grp_add(1, 30 + r, 2, 12);
    end
    grp_send();
    grp_analysis(4'b0111);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b0);
    grp_expect_glb(1, 1'b0);
    check(grp_got_col[0][1][0].en, "local column of block 1 not used");
    check(grp_got_com[0][0].en && grp_got_com[0][1].en, "both common columns expected");
  endtask

  // Three bad bit lines in block 2: the local column and both common columns
  task automatic test_group_common();
    grp_clear();
    for (int r = 0; r < 5; r++) begin
      grp_add(2, 10 + r, 0, 5);
      grp_add(2, 20 + r, 1, 9);
      grp_add(2, 30 + r, 2, 12);
    end
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b0);
    grp_expect_glb(1, 1'b0);
    grp_expect_com(0, 1'b1, 2, 9);
    grp_expect_com(1, 1'b1, 2, 12);
    check(grp_got_col[0][2][0].en && grp_got_col[0][2][0].bit_pos == BitW'(5),
          "local column of block 2 not on bit 5");
  endtask

  // A word line failing at every bit and slot in all four blocks goes to a global row, and
  // its slot failures leave both common columns usable for two bad bit lines of block 0.
  task automatic test_group_wordline_commons();
    grp_clear();
    for (int b = 0; b < MemsPerGroup; b++) grp_add_line(b, 300);
    for (int b = 0; b < MemsPerGroup; b++) begin
      grp_add_line(b, 310 + b);
      grp_add_line(b, 320 + b);
    end
    for (int r = 0; r < 5; r++) begin
      grp_add(0, 10 + r, 0, 5);
      grp_add(0, 20 + r, 1, 9);
      grp_add(0, 30 + r, 2, 12);
    end
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b1, 300);
    check(grp_got_com[0][0].en && grp_got_com[0][1].en, "both common columns expected");
  endtask

  // Word line 40 is on global row 0 and fails again in block 1: only global row 1 may
  // take it, since three failing bits rule out columns.
  task automatic test_group_used_global();
    grp_clear(RptGlbRow0, 40, 0);
    grp_add(1, 40, 2, 3);
    grp_add(1, 40, 2, 30);
    grp_add(1, 40, 2, 60);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b0);
    grp_expect_glb(1, 1'b1, 40);
    for (int r = 0; r < MaxLocRows; r++) begin
      check(!grp_got_row[0][1][r].en, "local row taken for a line on global row 0");
    end

    // With global row 1 in use as well, nothing may take it, which the early verdict sees
    grp_clear(RptGlbRow0, 40, 0);
    grp_report(RptGlbRow1, 1'b1, 41, 0);
    grp_add(1, 40, 2, 3);
    grp_add(1, 40, 2, 30);
    grp_add(1, 40, 2, 60);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b0, 4'b0010, 4'b0010);
  endtask

  // Bit 33 of block 2 is on common column 0 and fails on five rows: only common column 1
  // may take it.
  task automatic test_group_used_common();
    grp_clear(RptComCol0, 33, 2);
    for (int r = 0; r < 5; r++) grp_add(2, 50 + r, r % 4, 33);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_com(0, 1'b0);
    grp_expect_com(1, 1'b1, 2, 33);
    check(!grp_got_col[0][2][0].en, "local column taken for a bit on common column 0");
  endtask

  // Five single-bit faults of block 0 on five rows and five bits need two local rows, the
  // local column and both common columns, or global rows as extra rows. Scoring every
  // global choice visits many row sets of block 0, which the one deadline allows.
  task automatic test_group_five_singles_deadline();
    grp_clear();
    for (int i = 0; i < 5; i++) grp_add(0, 10 + 10 * i, i % 4, 3 + 10 * i);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
  endtask

  // A fault-free group passes under both deadlines, and a failing one is refused under
  // the short deadline.
  task automatic test_group_cap();
    grp_clear();
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    check(!grp_got_capped[0], "fault-free group reached the default cap");
    grp_clear();
    grp_add(0, 5, 0, 7);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    check(grp_got_capped[1] && grp_got_unrep[1][0] === 1'b1,
          "failing group under the short cap not refused at the cap");
    check(grp_got_unrep[1][3:1] == '0, "fault-free block refused under the short cap");
  endtask

  // Bit 5 fails on three rows, so it takes the only column spare. Rows 40, 50 and 60
  // then fail at one other bit each, and no column is left for them: three must-repair
  // rows against two spare rows give the verdict before the March ends.
  task automatic test_early_other_kind();
    do_clear(ShapeTag);
    send_rec(10, 0, 5, 5, 1'b0);
    send_rec(20, 0, 5, 5, 1'b0);
    send_rec(30, 0, 5, 5, 1'b0);
    send_rec(40, 0, 7, 7, 1'b0);
    send_rec(50, 0, 8, 8, 1'b0);
    send_rec(60, 0, 9, 9, 1'b0);
    tick(3);
    check(early, "no early verdict with three must-repair rows and two spare rows");
    run_analysis();
    expect_verdict(1'b1, 1'b1);

    // One row fewer is repairable, and no verdict comes early
    do_clear(ShapeTag);
    send_rec(10, 0, 5, 5, 1'b0);
    send_rec(20, 0, 5, 5, 1'b0);
    send_rec(30, 0, 5, 5, 1'b0);
    send_rec(40, 0, 7, 7, 1'b0);
    send_rec(50, 0, 8, 8, 1'b0);
    tick(3);
    check(!early, "early verdict on a repairable map");
    run_analysis();
    expect_verdict(1'b0, 1'b0);
    expect_row(0, 1'b1, 40);
    expect_row(1, 1'b1, 50);
    expect_col(0, 1'b1, 5);
  endtask

  // A direct read of spare row 0 fails at bit 30. The restart of a retest forgets the
  // column table, so spare row 0 stays usable only if a spare column in use for this block
  // serves bit 30. A must-repair row of the retest then takes spare row 0, and otherwise
  // spare row 1.
  task automatic test_restart_spare_row_kept();
    for (int c = 0; c < 6; c++) begin
      int sel;
      int addr;
      int block;
      int errors_before;
      bit usable;
      case (c)
        0: {sel, addr, block, usable} = {int'(RptComCol0), 32'd30, 32'd0, 1'b1};
        1: {sel, addr, block, usable} = {int'(RptComCol1), 32'd30, 32'd0, 1'b1};
        2: {sel, addr, block, usable} = {int'(RptComCol0), 32'd31, 32'd0, 1'b0};
        3: {sel, addr, block, usable} = {int'(RptComCol0), 32'd30, 32'd1, 1'b0};
        4: {sel, addr, block, usable} = {int'(RptLocCol0), 32'd30, 32'd0, 1'b1};
        default: {sel, addr, block, usable} = {-32'd1, 32'd0, 32'd0, 1'b0};
      endcase
      errors_before = errors;
      do_clear(ShapeTag);
      if (sel >= 0) send_report(sel, 1'b1, addr, block);
      send_rec(TagRows, 0, 30, 30, 1'b0);
      run_analysis();
      expect_verdict(1'b0, 1'b0);
      expect_row(0, 1'b0);
      expect_row(1, 1'b0);
      expect_col(0, 1'b0);
      do_commit();

      do_restart();
      send_rec(100, 0, 3, 60, 1'b1, 1'b0);
      run_analysis();
      expect_verdict(1'b0, 1'b0);
      expect_row(0, usable, 100);
      expect_row(1, !usable, 100);
      expect_col(0, 1'b0);
      if (errors != errors_before) begin
        error($sformatf(
              "case %0d: spare selection %0d on bit %0d for block %0d", c, sel, addr, block));
      end
    end
  endtask

  // C MODEL
  // The exhaustive group solver of the C reference model judges the tag-group maps and
  // checks every repair against the listed cells and the free spares.
  import "DPI-C" abr_dpi_group_clear = function void grp_dpi_clear();
  import "DPI-C" abr_dpi_group_cell = function int grp_dpi_cell(
    input int block,
    input int row,
    input int bit_pos);
  import "DPI-C" abr_dpi_group_com_bad = function int grp_dpi_com_bad(
    input int block,
    input int slot);
  import "DPI-C" abr_dpi_group_solve = function int grp_dpi_solve(
    input int glb_free,
    input int com_free,
    input int loc_rows,
    input int loc_cols);
  import "DPI-C" abr_dpi_group_got_clear = function void grp_dpi_got_clear();
  import "DPI-C" abr_dpi_group_got_glb = function void grp_dpi_got_glb(input int row);
  import "DPI-C" abr_dpi_group_got_row = function void grp_dpi_got_row(
    input int block,
    input int row);
  import "DPI-C" abr_dpi_group_got_col = function void grp_dpi_got_col(
    input int block,
    input int bit_pos);
  import "DPI-C" abr_dpi_group_got_com = function void grp_dpi_got_com(
    input int slot,
    input int block,
    input int bit_pos);
  import "DPI-C" abr_dpi_group_check = function int grp_dpi_check(
    input int glb_free,
    input int com_free,
    input int loc_rows,
    input int loc_cols);

  // Clear with spares in use at addresses no map reaches: global row 0, common column 0
  // serving one block, and local row 0 and the local column of every block
  task automatic grp_clear_used(input bit glb0, input bit com0, input int com_block, input bit row0,
                                input bit col0);
    grp_clear();
    if (glb0) grp_report(int'(RptGlbRow0), 1'b1, 500, 0);
    if (com0) grp_report(int'(RptComCol0), 1'b1, 79, com_block);
    if (row0) grp_report(int'(RptLocRow0), 1'b1, 501, 0);
    if (col0) grp_report(int'(RptLocCol0), 1'b1, 78, 0);
    grp_glb_free = glb0 ? 1 : 2;
    grp_com_free = com0 ? 1 : 2;
    grp_loc_rows = row0 ? 1 : 2;
    grp_loc_cols = col0 ? 0 : 1;
  endtask

  // Common slot c of a block fails on a row with no other failure
  task automatic grp_add_bad_slot(input int block, input int row, input int slot);
    grp_add(block, row, 0, TagBits + 1 + slot);
    grp_bad_block.push_back(block);
    grp_bad_slot.push_back(slot);
  endtask

  // A bit line of a block: one bit failing on consecutive rows
  task automatic grp_add_bitline(input int block, input int bit_pos, input int first_row,
                                 input int rows);
    for (int r = 0; r < rows; r++) grp_add(block, first_row + r, r % 4, bit_pos);
  endtask

  // A word line failing at four bits of one word, so the row must take a row spare
  task automatic grp_add_row4(input int block, input int row, input int first_bit);
    for (int k = 0; k < 4; k++) grp_add(block, row, 0, (first_bit + 19 * k) % TagBits);
  endtask

  function automatic logic [MemsPerGroup-1:0] grp_faulty();
    grp_faulty = '0;
    foreach (grp_word[key]) grp_faulty[key/4096] = 1'b1;
  endfunction

  // The C model's answer for the blocks in the run: 1 repairable, 0 not, -1 too large
  function automatic int grp_model();
    grp_dpi_clear();
    foreach (grp_cell_row[i]) begin
      if (!grp_run[grp_cell_block[i]]) continue;
      if (grp_dpi_cell(grp_cell_block[i], grp_cell_row[i], grp_cell_bit[i]) != 0) begin
        error("C solver refused a cell");
      end
    end
    foreach (grp_bad_block[i]) begin
      if (grp_dpi_com_bad(grp_bad_block[i], grp_bad_slot[i]) != 0) begin
        error("C solver refused a defective slot");
      end
    end
    return grp_dpi_solve(
        (grp_run == '1) ? grp_glb_free : 0, grp_com_free, grp_loc_rows, grp_loc_cols
    );
  endfunction

  // The short-deadline lane refuses every failing block once its deadline is reached, and
  // short of it gives the answer of the default lane
  function automatic void grp_expect_short(input string what);
    if (grp_got_capped[1]) begin
      check(!grp_got_ok[1], $sformatf("%s: allocation at the short deadline", what));
      check((grp_got_unrep[1] & grp_run) == (grp_faulty() & grp_run), $sformatf(
            "%s: unrep_o %b at the short deadline, failing blocks %b",
            what,
            grp_got_unrep[1] & grp_run,
            grp_faulty() & grp_run
            ));
    end else begin
      check(
          grp_got_ok[1] == grp_got_ok[0] &&
            (grp_got_unrep[1] & grp_run) == (grp_got_unrep[0] & grp_run),
          $sformatf("%s: the short-deadline lane differs short of its deadline", what));
    end
    check(grp_got_ok[1] || (grp_got_glb[1] == '0 && grp_got_com[1] == '0), $sformatf(
          "%s: group spares of the short-deadline lane without an allocation", what));
  endfunction

  // The default-deadline lane against the C model: a repair covers every listed cell with
  // free and sound spares, a map the model rejects is never repaired, and a refused group
  // marks each failing block. With want at 0 or 1 the model and the design must both give
  // it. Returns the model's answer.
  function automatic int grp_expect_model(input string what, input int want = -1);
    int                      model;
    int                      rule;
    int                      glb;
    logic [MemsPerGroup-1:0] faulty;
    faulty = grp_faulty() & grp_run;
    glb    = (grp_run == '1) ? grp_glb_free : 0;
    model  = grp_model();
    if (model < 0) begin
      error($sformatf("%s: map too large for the C solver", what));
      return model;
    end
    if (want >= 0 && model != want)
      error($sformatf(
            "%s: C model %0s the map, so it misses its case", what, model ? "repairs" : "rejects"));
    if (want >= 0)
      check(grp_got_ok[0] == want[0], $sformatf(
            "%s: allocation ok %0b unrep %b early %b, C model %0s",
            what,
            grp_got_ok[0],
            grp_got_unrep[0] & grp_run,
            grp_got_early[0] & grp_run,
            model ? "repairs" : "rejects"
            ));
    for (int b = 0; b < MemsPerGroup; b++) begin
      if (!grp_run[b])
        check((!grp_done[0][b] && !grp_unrep[0][b] && grp_row[0][b] == '0 && grp_col[0][b] == '0),
              $sformatf("%s: block %0d outside the run reports a result", what, b));
    end
    if (grp_got_ok[0]) begin
      grp_dpi_got_clear();
      for (int g = 0; g < GlbRows; g++) begin
        if (grp_got_glb[0][g].en) grp_dpi_got_glb(int'(grp_got_glb[0][g].row));
      end
      for (int b = 0; b < MemsPerGroup; b++) begin
        for (int r = 0; r < MaxLocRows; r++) begin
          if (grp_got_row[0][b][r].en) grp_dpi_got_row(b, int'(grp_got_row[0][b][r].row));
        end
        for (int j = 0; j < MaxLocCols; j++) begin
          if (grp_got_col[0][b][j].en) grp_dpi_got_col(b, int'(grp_got_col[0][b][j].bit_pos));
        end
      end
      for (int c = 0; c < ComCols; c++) begin
        if (grp_got_com[0][c].en)
          grp_dpi_got_com(c, int'(grp_got_com[0][c].block), int'(grp_got_com[0][c].bit_pos));
      end
      rule = grp_dpi_check(glb, grp_com_free, grp_loc_rows, grp_loc_cols);
      check(rule == 0, $sformatf("%s: C model check of the repair gives %0d", what, rule));
      if (rule != 0) begin
        $display("free: global %0d common %0d local rows %0d columns %0d run %b", glb,
                 grp_com_free, grp_loc_rows, grp_loc_cols, grp_run);
        $display("global %p common %p", grp_got_glb[0], grp_got_com[0]);
        for (int b = 0; b < MemsPerGroup; b++)
        $display("block %0d rows %p cols %p", b, grp_got_row[0][b], grp_got_col[0][b]);
        foreach (grp_cell_row[i])
        $display("cell %0d %0d %0d", grp_cell_block[i], grp_cell_row[i], grp_cell_bit[i]);
      end
      check(model != 0, $sformatf("%s: repair of a map the C model rejects", what));
      check((grp_got_unrep[0] & grp_run) == '0, $sformatf(
            "%s: unrep_o %b with the allocation ok", what, grp_got_unrep[0] & grp_run));
    end else begin
      check((grp_got_unrep[0] & grp_run) == faulty, $sformatf(
            "%s: unrep_o %b, failing blocks %b", what, grp_got_unrep[0] & grp_run, faulty));
      check(grp_got_glb[0] == '0 && grp_got_com[0] == '0, $sformatf(
            "%s: group spares reported without an allocation", what));
    end
    grp_expect_short(what);
    return model;
  endfunction

  // RANDOM TAG GROUPS AGAINST THE C MODEL
  // Single cells, words with four bad bits, word lines shared by blocks, bit lines and
  // defective common slots, with spares already in use and partial runs. A word never has
  // exactly three bad bits and a bit line comes before the other rows of its block, so
  // neither the failing-bit summary nor the bitmap depth loses a map, and the rate of the
  // specification applies.
  task automatic test_group_random();
    int maps;
    int repairable;
    int repaired;
    int lines_seen;
    if (!$value$plusargs("MAPS=%d", maps)) maps = 200;
    repairable = 0;
    repaired   = 0;
    lines_seen = 0;
    for (int m = 0; m < maps; m++) begin
      int shared[3], own[MemsPerGroup][3], bits[6], features, model;
      logic [MemsPerGroup-1:0] run;
      bit                      glb0;
      bit                      com0;
      bit                      row0;
      bit                      col0;
      bit                      shared_used;
      glb0 = $urandom_range(0, 5) == 0;
      com0 = $urandom_range(0, 5) == 0;
      row0 = $urandom_range(0, 7) == 0;
      col0 = $urandom_range(0, 7) == 0;
      grp_clear_used(glb0, com0, $urandom_range(0, 3), row0, col0);
      run       = ($urandom_range(0, 4) == 0) ? 4'($urandom_range(1, 14)) : 4'hF;
      grp_run   = run;
      grp_whole = run == '1;
      foreach (shared[i]) shared[i] = $urandom_range(100, 479);
      foreach (own[b, i]) own[b][i] = $urandom_range(100, 479);
      foreach (bits[i]) bits[i] = $urandom_range(0, 77);
      features    = $urandom_range(2, 9);
      shared_used = 1'b0;
      for (int f = 0; f < features; f++) begin
        int kind;
        int b;
        int row;
        int col;
        do b = $urandom_range(0, 3); while (!run[b]);
        kind = $urandom_range(0, 11);
        row = ($urandom_range(0, 2) == 0) ? shared[$urandom_range(0, 2)] :
            own[b][$urandom_range(0, 2)];
        col = $urandom_range(0, 3);
        case (kind)
          0, 1, 2, 3: grp_add(b, row, col, bits[$urandom_range(0, 5)]);
          4, 5, 6: begin
            int first;
            int count;
            int width;
            first = $urandom_range(0, 3);
            count = $urandom_range(2, 4);
            width = $urandom_range(0, 1);
            row   = shared[$urandom_range(0, 2)];
            for (int k = 0; k < count; k++) begin
              int blk;
              blk = (first + k) % 4;
              if (!run[blk]) continue;
              if (width != 0) grp_add_row4(blk, row, bits[0]);
              else grp_add(blk, row, col, bits[$urandom_range(0, 5)]);
            end
            shared_used = 1'b1;
          end
          7: grp_add_row4(b, row, bits[$urandom_range(0, 5)]);
          8, 9: grp_add_bitline(b, bits[$urandom_range(0, 5)], 10 * f, 5);
          10: grp_add_bad_slot(b, 90 + f, $urandom_range(0, 1));
          default: begin
            grp_add(b, row, col, bits[$urandom_range(0, 5)]);
            grp_add(b, row, col, bits[$urandom_range(0, 5)]);
          end
        endcase
      end
      grp_fix_three_bits();
      // A block with more rows than the bitmap holds is drawn again
      if (grp_rows_over()) begin
        m--;
        continue;
      end
      if (shared_used) lines_seen++;
      grp_send();
      grp_analysis(run);
      model = grp_expect_model($sformatf("map %0d", m));
      if (model == 1) begin
        repairable++;
        if (grp_got_ok[0]) repaired++;
        else begin
          $display("map %0d run %b: C model repairs, the design refuses (unrep %b early %b)", m,
                   run, grp_got_unrep[0] & run, grp_got_early[0] & run);
        end
      end
      if (errors > 10) break;
    end
    $display("group_random: %0d maps, %0d with shared lines, %0d repairable, %0d repaired", maps,
             lines_seen, repairable, repaired);
    check(repairable >= maps / 4, $sformatf(
          "only %0d of %0d maps repairable, the maps miss their purpose", repairable, maps));
    check(repaired * 100 >= repairable * 98, $sformatf(
          "%0d of %0d repairable maps repaired, under 98%%", repaired, repairable));
  endtask

  // A block of the map with more failing rows outside its bit lines than bitmap entries
  function automatic bit grp_rows_over();
    for (int b = 0; b < MemsPerGroup; b++) begin
      int rows[$];
      foreach (grp_cell_row[i]) begin
        if (grp_cell_block[i] == b && grp_cell_row[i] >= 100 && !(grp_cell_row[i] inside {rows}))
          rows.push_back(grp_cell_row[i]);
      end
      if (rows.size() > BitmapDepth) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A word with exactly three bad logical bits gets a fourth
  task automatic grp_fix_three_bits();
    foreach (grp_word[key]) begin
      int count;
      int block;
      int row;
      count = 0;
      for (int b = 0; b < TagBits; b++) count += int'(grp_word[key][b]);
      if (count != 3) continue;
      block = key / 4096;
      row   = (key / 4) % 1024;
      for (int b = 0; b < TagBits; b++) begin
        if (!grp_word[key][b]) begin
          grp_add(block, row, key % 4, b);
          break;
        end
      end
    end
  endtask

  // Partial runs small enough that the short-deadline lane reaches the common-column
  // choice too: block 2 alone beside common column 0 of block 0 takes common column 1,
  // blocks 1 and 2 with a common column each share them when slot 0 is defective in one
  // of them and not when it is defective in both, and block 1 alone takes both.
  task automatic test_group_partial_commons();
    for (int c = 0; c < 4; c++) begin
      logic [MemsPerGroup-1:0] run;
      if (c == 0) grp_clear_used(1'b0, 1'b1, 0, 1'b0, 1'b0);
      else grp_clear();
      case (c)
        0: run = 4'b0100;
        1, 2: run = 4'b0110;
        default: run = 4'b0010;
      endcase
      grp_run   = run;
      grp_whole = run == '1;
      for (int b = 0; b < MemsPerGroup; b++) begin
        if (!run[b]) continue;
        grp_add_bitline(b, 9 + b, 10, 3);
        grp_add_bitline(b, 61 + b, 20, 3);
        if (c == 3) grp_add_bitline(b, 30, 30, 3);
      end
      if (c >= 1 && c <= 2) grp_add_bad_slot(1, 300, 0);
      if (c == 2) grp_add_bad_slot(2, 310, 0);
      grp_send();
      grp_analysis(run);
      void'(grp_expect_model($sformatf("partial run %b, case %0d", run, c), (c == 2) ? 0 : 1));
      case (c)
        0: begin
          grp_expect_com(0, 1'b0);
          check(grp_got_com[0][1].en && grp_got_com[0][1].block == 2,
                "common column 1 not with block 2");
        end
        1: begin
          check(
              grp_got_com[0][0].en && grp_got_com[0][0].block == 2 &&
                grp_got_com[0][1].en && grp_got_com[0][1].block == 1,
              "common column 0 not with block 2 and common column 1 not with block 1");
        end
        3: begin
          check(
              grp_got_com[0][0].en && grp_got_com[0][0].block == 1 &&
                grp_got_com[0][1].en && grp_got_com[0][1].block == 1,
              "both common columns expected for block 1");
        end
        default: ;
      endcase
      check(grp_got_glb[0] == '0, "global row taken in a partial run");
    end
  endtask

  // LOCAL GROUPS ON THE GROUP LANES
  // Exhaustive local answer for one block: two spare rows and the shape's spare columns
  function automatic bit grp_local_repairable(input int block);
    int rows[$];
    foreach (grp_cell_row[i]) begin
      if (grp_cell_block[i] == block && !(grp_cell_row[i] inside {rows}))
        rows.push_back(grp_cell_row[i]);
    end
    for (int a = -1; a < rows.size(); a++) begin
      for (int b = a; b < rows.size(); b++) begin
        int bits[$];
        if (b == a && a >= 0) continue;
        foreach (grp_cell_row[i]) begin
          if (grp_cell_block[i] != block) continue;
          if ((a >= 0 && grp_cell_row[i] == rows[a]) || (b >= 0 && grp_cell_row[i] == rows[b]))
            continue;
          if (!(grp_cell_bit[i] inside {bits})) bits.push_back(grp_cell_bit[i]);
        end
        if (bits.size() <= grp_loc_cols) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Each cell of the block lies on a local spare of lane h
  function automatic bit grp_local_covered(input int h, input int block);
    foreach (grp_cell_row[i]) begin
      bit covered;
      if (grp_cell_block[i] != block) continue;
      covered = 1'b0;
      for (int r = 0; r < MaxLocRows; r++) begin
        if (grp_got_row[h][block][r].en && int'(grp_got_row[h][block][r].row) == grp_cell_row[i])
          covered = 1'b1;
      end
      for (int j = 0; j < grp_loc_cols; j++) begin
        if (grp_got_col[h][block][j].en &&
            int'(grp_got_col[h][block][j].bit_pos) == grp_cell_bit[i])
          covered = 1'b1;
      end
      if (!covered) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Data-buffer and tracker groups on the group lanes run the local search of each slot in
  // turn: clean, overflowing (early verdict), small random and five single cells on five
  // rows and bits, with slots left out of the run. The short deadline ends the analysis in
  // the middle of a search, and then every failing slot is unrepairable.
  task automatic test_group_local_slots();
    int rounds;
    int capped_rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
    capped_rounds = 0;
    for (int n = 0; n < rounds; n++) begin
      abr_shape_e                    s;
      logic       [MemsPerGroup-1:0] run;
      logic       [MemsPerGroup-1:0] early_want;
      int                            kind       [MemsPerGroup];
      s = (n % 2 == 0) ? ShapeDbuf : ShapeTrk;
      grp_clear(-1, 0, 0, s);
      run = (n < 4) ? 4'hF : 4'($urandom_range(1, 15));
      if (n == 2) run = 4'b1011;
      grp_run    = run;
      grp_whole  = run == '1;
      early_want = '0;
      for (int b = 0; b < MemsPerGroup; b++) begin
        kind[b] = (n < 4) ? (b + n) % 4 : $urandom_range(0, 3);
        // Every slot of one round overflows, so the analysis ends without a search
        if (n == 3) kind[b] = 1;
        if (!run[b]) continue;
        case (kind[b])
          0: ;
          1: begin
            for (int r = 0; r <= BitmapDepth; r++) grp_add(b, 10 + 7 * r, r % 4, 3 + 11 * r);
            early_want[b] = 1'b1;
          end
          2: begin
            int row_pool[5], bit_pool[5];
            foreach (row_pool[i]) row_pool[i] = $urandom_range(0, rows_of(s) - 1);
            foreach (bit_pool[i]) bit_pool[i] = $urandom_range(0, bits_of(s) - 1);
            for (int c = $urandom_range(1, 6); c > 0; c--)
            grp_add(b, row_pool[$urandom_range(0, 4)], $urandom_range(0, 3),
                    bit_pool[$urandom_range(0, 4)]);
          end
          default: for (int r = 0; r < 5; r++) grp_add(b, 20 + 9 * r, r % 4, 5 + 13 * r);
        endcase
      end
      grp_send();
      grp_analysis(run);
      check(grp_got_ok == '0 && grp_got_glb == '0 && grp_got_com == '0, $sformatf(
            "round %0d: group spares for a %0s group", n, s.name()));
      for (int b = 0; b < MemsPerGroup; b++) begin
        bit faulty;
        bit want_unrep;
        if (!run[b]) continue;
        faulty     = grp_faulty() [b];
        want_unrep = early_want[b] || !grp_local_repairable(b);
        check(grp_got_unrep[0][b] === want_unrep && grp_got_early[0][b] === early_want[b],
              $sformatf(
              "round %0d slot %0d kind %0d: unrep %0b early %0b, expected %0b %0b",
              n,
              b,
              kind[b],
              grp_got_unrep[0][b],
              grp_got_early[0][b],
              want_unrep,
              early_want[b]
              ));
        check(grp_got_unrep[0][b] || grp_local_covered(0, b), $sformatf(
              "round %0d slot %0d: a cell left uncovered", n, b));
        check(!grp_got_unrep[0][b] || (grp_got_row[0][b] == '0 && grp_got_col[0][b] == '0),
              $sformatf("round %0d slot %0d: spares reported with a verdict", n, b));
        for (int j = grp_loc_cols; j < MaxLocCols; j++) begin
          check(!grp_got_col[0][b][j].en, $sformatf(
                "round %0d slot %0d: absent spare column %0d", n, b, j));
        end

        // The short deadline
        if (grp_got_capped[1]) begin
          check(
              grp_got_unrep[1][b] === faulty && grp_got_row[1][b] == '0 && grp_got_col[1][b] == '0,
              $sformatf(
              "round %0d slot %0d: unrep %0b after the short deadline, failing %0b",
              n,
              b,
              grp_got_unrep[1][b],
              faulty
              ));
        end else begin
          check(
              grp_got_unrep[1][b] === grp_got_unrep[0][b] &&
                grp_got_row[1][b] == grp_got_row[0][b] && grp_got_col[1][b] == grp_got_col[0][b],
              $sformatf("round %0d slot %0d: lanes differ below the short deadline", n, b));
        end
      end
      if (grp_got_capped[1]) capped_rounds++;
      check(!grp_got_capped[0], $sformatf("round %0d: default deadline reached", n));
      if (errors > 10) break;
    end
    check(capped_rounds != 0, "the short deadline was never reached");
  endtask

  // DIRECTED GROUP CASES AGAINST THE C MODEL
  // A block with three bad word lines of its own takes a global row as an extra row, a
  // block with four takes both, and two blocks with three each take one each.
  task automatic test_group_extra_rows();
    grp_clear();
    for (int k = 0; k < 3; k++) grp_add_row4(1, 100 + 50 * k, 7 + k);
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("three lines in block 1", 1));
    check(grp_got_glb[0][0].en != grp_got_glb[0][1].en,
          "one global row expected for three lines of block 1");

    grp_clear();
    for (int k = 0; k < 4; k++) grp_add_row4(2, 60 + 70 * k, 3 + k);
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("four lines in block 2", 1));
    check(grp_got_glb[0][0].en && grp_got_glb[0][1].en,
          "both global rows expected for four lines of block 2");

    grp_clear();
    for (int k = 0; k < 3; k++) begin
      grp_add_row4(0, 20 + 40 * k, 11 + k);
      grp_add_row4(3, 30 + 40 * k, 15 + k);
    end
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("three lines in blocks 0 and 3", 1));

    // Six single cells of block 3 fill its bitmap, so the line walk probes its last entry
    grp_clear();
    for (int k = 0; k < BitmapDepth; k++) grp_add(3, 100 + 20 * k, k % 4, 3 + 7 * k);
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("six single cells in block 3", 1));

    // A fifth line is one too many
    grp_clear();
    for (int k = 0; k < 5; k++) grp_add_row4(2, 60 + 70 * k, 3 + k);
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("five lines in block 2", 0));
    check(grp_got_early[0] == 4'b0100, "no early verdict for five must-repair rows");
  endtask

  // Blocks 1 and 2 each need a common column besides the local one. With slot 0
  // defective in block 1, block 2 takes common column 0 and block 1 common column 1. With
  // slot 0 defective in both only one common column serves them.
  task automatic test_group_common_slots();
    for (int c = 0; c < 3; c++) begin
      grp_clear();
      for (int b = 1; b <= 2; b++) begin
        grp_add_bitline(b, 6 + b, 10, 5);
        grp_add_bitline(b, 40 + b, 20, 5);
      end
      if (c >= 1) grp_add_bad_slot(1, 300, 0);
      if (c == 2) grp_add_bad_slot(2, 310, 0);
      grp_send();
      grp_analysis('1);
      void'(grp_expect_model($sformatf("common slots, case %0d", c), (c == 2) ? 0 : 1));
      if (c == 1)
        check(
            grp_got_com[0][0].en && grp_got_com[0][0].block == 2 && grp_got_com[0][1].en &&
              grp_got_com[0][1].block == 1,
            "common column 0 not with block 2 and common column 1 not with block 1");
      if (c == 2) check(grp_got_early[0] == '0, "early verdict although each block fits alone");
    end
  endtask

  // Every local column is in use. Word lines 100, 200 and 300 fail in blocks 0 and 1, and
  // blocks 0, 1 and 2 each have a bit line five rows long, so they need three common
  // columns. Every pair, single line and the empty choice is tried before the verdict.
  // Then only blocks 0 and 1 have one, and the group fits.
  task automatic test_group_no_fit();
    for (int c = 0; c < 2; c++) begin
      grp_clear_used(1'b0, 1'b0, 0, 1'b0, 1'b1);
      for (int b = 0; b <= 2; b++) begin
        if (c == 1 && b == 2) continue;
        grp_add_bitline(b, 3 + b, 10, 5);
      end
      for (int b = 0; b <= 1; b++) begin
        for (int k = 1; k <= 3; k++) grp_add_row4(b, 100 * k, 40 + k);
      end
      grp_send();
      grp_analysis('1);
      void'(grp_expect_model($sformatf("three lines, %0d blocks need a common column", 3 - c), c));
      check(grp_got_early[0] == '0, "early verdict on a map the search must decide");
    end
  endtask

  // Lines 100 and 200 fail in blocks 0 and 1, line 300 in blocks 2 and 3, which have two
  // bad lines of their own. The first pair of lines leaves line 300 to local rows that
  // blocks 2 and 3 do not have, so a later choice must take line 300.
  task automatic test_group_choice_later();
    grp_clear();
    for (int b = 0; b <= 1; b++) begin
      grp_add_row4(b, 100, 5);
      grp_add_row4(b, 200, 6);
    end
    for (int b = 2; b <= 3; b++) begin
      grp_add_row4(b, 300, 7);
      grp_add_row4(b, 40 + b, 8);
      grp_add_row4(b, 50 + b, 9);
    end
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("line 300 on a global row", 1));
    check(
        (grp_got_glb[0][0].en && grp_got_glb[0][0].row == 300) ||
              (grp_got_glb[0][1].en && grp_got_glb[0][1].row == 300),
        "line 300 not on a global row");
  endtask

  // Back-to-back analyses with commits: word line 77 of every block takes global row 0,
  // and bit lines 5 and 9 of block 2 the local column and common column 0. In the retest line 77 fails again in block 1, which only global row
  // 1 may take, and the bit on common column 0 fails again, which only common column 1
  // may take. Then line 77 fails in block 3 on global row 1, and nothing may take it.
  task automatic test_group_retest_reuse();
    int held;
    grp_clear();
    for (int b = 0; b < MemsPerGroup; b++) grp_add_line(b, 77);
    grp_add_bitline(2, 5, 10, 5);
    grp_add_bitline(2, 9, 20, 5);
    grp_send();
    grp_analysis('1);
    void'(grp_expect_model("first pass", 1));
    grp_expect_glb(0, 1'b1, 77);
    grp_expect_glb(1, 1'b0);
    grp_expect_com(1, 1'b0);
    held = int'(grp_got_com[0][0].bit_pos);
    check(grp_got_com[0][0].en && grp_got_com[0][0].block == 2 && (held inside {5, 9}),
          "common column 0 not on bit 5 or 9 of block 2");
    do_commit();

    do_restart();
    grp_word.delete();
    grp_cell_block.delete();
    grp_cell_row.delete();
    grp_cell_bit.delete();
    grp_test_rec = 1'b0;
    grp_add_row4(1, 77, 20);
    for (int r = 0; r < 5; r++) grp_add(2, 300 + 10 * r, r % 4, held);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b1, '0, '0);
    grp_expect_glb(0, 1'b0);
    grp_expect_glb(1, 1'b1, 77);
    grp_expect_com(0, 1'b0);
    grp_expect_com(1, 1'b1, 2, held);
    check(grp_got_row[0][1] == '0 && grp_got_col[0][2] == '0, "local spare taken for a re-repair");
    do_commit();

    do_restart();
    grp_word.delete();
    grp_cell_block.delete();
    grp_cell_row.delete();
    grp_cell_bit.delete();
    grp_add_row4(3, 77, 30);
    grp_send();
    grp_analysis('1);
    grp_expect(1'b0, 4'b1000, 4'b1000);
  endtask

  // A direct read of unused global row 0 in block 2 fails at a logical bit, so the group
  // has global row 1 alone for line 77. A failure there at the slot of common column 0
  // only keeps global row 0 and takes common column 0 from block 2.
  task automatic test_group_bad_global_row();
    for (int c = 0; c < 2; c++) begin
      grp_clear();
      for (int b = 0; b < MemsPerGroup; b++) grp_add_line(b, 77);
      if (c == 0) begin
        grp_add(2, TagRows + 2, 1, 10);
        grp_glb_free = 1;
      end else begin
        grp_add(2, TagRows + 2, 1, TagBits + 1);
        grp_bad_block.push_back(2);
        grp_bad_slot.push_back(0);
        grp_add_bitline(2, 5, 10, 5);
        grp_add_bitline(2, 9, 20, 5);
      end
      grp_send();
      grp_analysis('1);
      void'(grp_expect_model($sformatf("global row 0 read fails, case %0d", c), 1));
      grp_expect_glb(0, c == 1, 77);
      grp_expect_glb(1, c == 0, 77);
      if (c == 1) grp_expect_com(0, 1'b0);
    end
  endtask

  // MAIN
  initial begin
    clear        = 1'b0;
    restart      = 1'b0;
    analyze      = 1'b0;
    commit       = 1'b0;
    shape        = ShapeTag;
    rec          = '0;
    grp_rec      = '0;
    grp_shape    = ShapeTag;
    grp_run      = '0;
    grp_whole    = 1'b0;
    grp_analyze  = 1'b0;
    group        = '0;
    cmd          = '0;
    sums         = '0;
    errors       = 0;
    checks       = 0;
    cycle        = 0;
    worst_cycles = 0;
    rst_n        = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "back_to_back";
    tick(4);
    rst_n = 1'b1;
    tick(2);

    case (test_name)
      "back_to_back":                test_back_to_back();
      "bitline_fast_row":            test_bitline(1'b0);
      "bitline_fast_col":            test_bitline(1'b1);
      "tag_three_words":             test_tag_three_words(1'b0);
      "tag_three_words_rows":        test_tag_three_words(1'b1);
      "bitmap_overflow":             test_overflow();
      "spare_defects":               test_spare_defects();
      "defective_spare_row":         test_defective_spare_row();
      "slot_on_must_row":            test_slot_on_must_row();
      "dbuf_bitline_spares":         test_dbuf_bitline_spares();
      "tag_wordline_slots":          test_tag_wordline_slots();
      "reported_spares":             test_reported_spares();
      "retest":                      test_retest();
      "no_fault":                    test_no_fault();
      "reset_mid_traffic":           test_reset_mid_traffic();
      "cap":                         test_cap();
      "collect":                     test_collect();
      "random":                      test_random();
      "random_spares":               test_random_spares();
      "group_global_row":            test_group_global_row();
      "group_two_global_lines":      test_group_two_global_lines();
      "group_partial":               test_group_partial();
      "group_common":                test_group_common();
      "group_wordline_commons":      test_group_wordline_commons();
      "group_used_global":           test_group_used_global();
      "group_used_common":           test_group_used_common();
      "group_cap":                   test_group_cap();
      "group_five_singles_deadline": test_group_five_singles_deadline();
      "early_other_kind":            test_early_other_kind();
      "restart_spare_row_kept":      test_restart_spare_row_kept();
      "group_random":                test_group_random();
      "group_local_slots":           test_group_local_slots();
      "group_extra_rows":            test_group_extra_rows();
      "group_common_slots":          test_group_common_slots();
      "group_no_fit":                test_group_no_fit();
      "group_choice_later":          test_group_choice_later();
      "group_retest_reuse":          test_group_retest_reuse();
      "group_bad_global_row":        test_group_bad_global_row();
      "group_partial_commons":       test_group_partial_commons();
      default: begin
        $display("TEST FAILED %s: unknown test", test_name);
        $fatal(1);
      end
    endcase

    tick(4);
    $display("%s: worst analysis %0d cycles", test_name, worst_cycles);
    $display("%s: %0d checks", test_name, checks);
    `ABR_VERDICT
  end

endmodule
