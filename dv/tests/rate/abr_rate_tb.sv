// Repair-rate bench: clustered fault maps driven straight into the analyzers of a lane.
`include "abr_verdict.svh"

module abr_rate_tb
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
;
  // C MODEL
  import "DPI-C" function int abr_rate_load(
    input int shape,
    input int index
  );
  import "DPI-C" function void abr_rate_record(
    input  int index,
    output int row,
    output int col,
    output int lo,
    output int hi,
    output int multi
  );
  import "DPI-C" function void abr_rate_limit(input int cells);
  import "DPI-C" function int abr_rate_seed();
  import "DPI-C" function int abr_rate_cells();
  import "DPI-C" function int abr_rate_repairable();
  import "DPI-C" function int abr_rate_check(
    input int row_en,
    input int row0,
    input int row1,
    input int col_en,
    input int col0,
    input int col1
  );
  import "DPI-C" function void abr_rate_describe();
  import "DPI-C" function int abr_rate_group_load(input int index);
  import "DPI-C" function int abr_rate_group_records(input int block);
  import "DPI-C" function void abr_rate_group_record(
    input  int block,
    input  int index,
    output int row,
    output int col,
    output int lo,
    output int hi,
    output int multi
  );
  import "DPI-C" function void abr_rate_group_local(
    input int block,
    input int row_en,
    input int row0,
    input int row1,
    input int col_en,
    input int col0
  );
  import "DPI-C" function int abr_rate_group_check(
    input int glb_en,
    input int glb0,
    input int glb1,
    input int com_en,
    input int com_block0,
    input int com_bit0,
    input int com_block1,
    input int com_bit1
  );
  import "DPI-C" function void abr_rate_group_describe();

  localparam int unsigned DefaultMaps = 10000;
  localparam int unsigned TargetPermille = 980;
  localparam int unsigned DoneTimeout = 4 * AnalysisCap;
  localparam int unsigned MaxDescribed = 8;
  localparam int unsigned MaxRecs = 5 * 48;  // read elements times cells, as the C model
  localparam int unsigned TargetCycles = 2000;  // the specification's analysis limit

  // DUT
  // The four bitmap slots, the search and the allocator of a lane. Slot 0 alone serves
  // the local-spare tests, and a tag group or a four-map local group uses all four slots.
  logic                                             clk;
  logic                                             rst_n;
  logic                                             clear;
  abr_shape_e                                       shape;
  logic                                             restart;
  logic                                             group_mode;
  logic                                             quad_mode;
  logic                                             all_slots;
  abr_fail_rec_t [MemsPerGroup-1:0]                 slot_rec;
  logic                                             analyze;
  logic          [MemsPerGroup-1:0]                 slot_run;
  logic          [MemsPerGroup-1:0]                 slot_busy;
  logic          [MemsPerGroup-1:0]                 slot_done;
  logic          [MemsPerGroup-1:0]                 slot_unrep;
  logic          [MemsPerGroup-1:0]                 slot_early;
  logic          [MemsPerGroup-1:0]                 slot_fault;
  abr_row_rep_t  [MemsPerGroup-1:0][MaxLocRows-1:0] slot_row;
  abr_col_rep_t  [MemsPerGroup-1:0][MaxLocCols-1:0] slot_col;
  logic                                             commit;
  logic                                             search_busy;
  logic                                             alloc_busy;
  logic                                             alloc_done;
  logic                                             alloc_ok;
  logic                                             alloc_capped;
  abr_row_rep_t  [     GlbRows-1:0]                 glb_row;
  abr_com_rep_t  [     ComCols-1:0]                 com_col;

  assign all_slots = group_mode || quad_mode;
  assign slot_run  = all_slots ? '1 : 4'b0001;

  abr_lane_analysis u_analysis (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .shape_i       (shape),
      .group_i       (group_mode),
      .whole_i       (group_mode),
      .strict_i      (1'b0),
      .clear_i       ({MemsPerGroup{clear}}),
      .restart_i     ({MemsPerGroup{restart}}),
      .rec_i         (slot_rec),
      .analyze_i     (slot_run & {MemsPerGroup{analyze}}),
      .commit_i      ({MemsPerGroup{commit}}),
      .busy_o        (slot_busy),
      .done_o        (slot_done),
      .unrep_o       (slot_unrep),
      .early_o       (slot_early),
      .fault_o       (slot_fault),
      .new_row_o     (slot_row),
      .new_col_o     (slot_col),
      .start_i       (analyze),
      .run_i         (slot_run),
      .alloc_busy_o  (alloc_busy),
      .alloc_done_o  (alloc_done),
      .alloc_ok_o    (alloc_ok),
      .alloc_capped_o(alloc_capped),
      .glb_row_o     (glb_row),
      .com_col_o     (com_col),
      .search_busy_o (search_busy)
  );

  abr_fail_rec_t [MemsPerGroup-1:0] group_rec;

  // Slot 0 views of the local-spare tests
  abr_fail_rec_t                    rec;
  logic                             busy;
  logic                             done;
  logic                             unrep;
  logic                             early;
  logic                             fault;
  abr_row_rep_t  [  MaxLocRows-1:0] new_row;
  abr_col_rep_t  [  MaxLocCols-1:0] new_col;

  always_comb begin
    slot_rec = '0;
    if (!all_slots) slot_rec[0] = rec;
    else slot_rec = group_rec;
  end
  assign busy    = slot_busy[0];
  assign done    = all_slots ? (slot_done != '0) : slot_done[0];
  assign unrep   = all_slots ? (slot_unrep != '0) : slot_unrep[0];
  assign early   = all_slots ? (slot_early != '0) : slot_early[0];
  assign fault   = all_slots ? (slot_fault != '0) : slot_fault[0];
  assign new_row = slot_row[0];
  assign new_col = slot_col[0];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SPURIOUS DONE
  logic awaiting_done;
  int   stray_done;

  always @(negedge clk) begin
    if (rst_n && done && !awaiting_done) stray_done++;
  end

  // RUN STATE
  string test_name;
  int    shape_code;
  int    num_maps;
  int    maps_run;
  int    first_map;
  bit    gaps;
  bit    trace;
  int    cell_limit;
  int    errors;
  int    checks;
  int    repairable_maps;
  int    repaired_maps;
  int    early_maps;
  int    missed_maps;
  int    described;
  int    worst_cycles;
  int    worst_seed;
  int    worst_index;
  string worst_seeds;
  int    total_cycles;
  string first_error;

  function automatic void error(input string text);
    if (errors == 0) first_error = text;
    errors++;
    if (errors <= 20) $display("ERROR %s", text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) error(text);
  endfunction

  function automatic abr_fail_rec_t report_rec(input int index);
    abr_fail_rec_t value;
    value        = '0;
    value.valid  = 1'b1;
    value.report = 1'b1;
    value.test   = 1'b1;
    value.mem    = mem_base();
    value.row    = RowW'(index);
    return value;
  endfunction

  function automatic logic [MemW-1:0] mem_base();
    case (shape_code)
      0:       return MemW'(0);
      1:       return MemW'(FirstDbufMem);
      default: return MemW'(FirstTrkMem);
    endcase
  endfunction

  // ONE MAP
  task automatic run_map(input int index);
    int                             num_recs;
    int                             row;
    int                             col;
    int                             lo;
    int                             hi;
    int                             multi;
    int                             cycles;
    abr_fail_sum_t                  summary;
    int                             seed;
    int                             cells;
    int                             exhaustive;
    logic                           got_unrep;
    logic                           got_early;
    logic                           got_fault;
    logic                           got_capped;
    abr_row_rep_t  [MaxLocRows-1:0] got_row;
    abr_col_rep_t  [MaxLocCols-1:0] got_col;

    num_recs   = abr_rate_load(shape_code, index);
    seed       = abr_rate_seed();
    cells      = abr_rate_cells();
    exhaustive = abr_rate_repairable();

    // Clear and spare-state reports, every spare unused
    clear      = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    for (int k = 0; k < 8; k++) begin
      rec = report_rec(k);
      @(negedge clk);
    end

    // Nothing recorded yet, so no verdict may be left from the last map
    check(!fault, $sformatf("seed %0d: fault_o set before any failure record", seed));
    check(!early, $sformatf("seed %0d: early_o set before any failure record", seed));

    // Failure records back to back
    for (int k = 0; k < num_recs; k++) begin
      abr_rate_record(k, row, col, lo, hi, multi);
      rec           = '0;
      rec.valid     = 1'b1;
      rec.test      = 1'b1;
      rec.mem       = mem_base();
      rec.row       = RowW'(row);
      rec.col       = ColW'(col);
      summary.fail  = 1'b1;
      summary.multi = multi[0];
      summary.hi    = BitW'(hi);
      summary.lo    = BitW'(lo);
      rec.sum       = summary;
      @(negedge clk);
      if (gaps) begin
        rec = '0;
        repeat ($urandom_range(2)) @(negedge clk);
      end
    end
    rec           = '0;

    // Analysis
    analyze       = 1'b1;
    awaiting_done = 1'b1;
    cycles        = 0;
    @(negedge clk);
    analyze = 1'b0;
    cycles  = 1;
    while (!done && cycles < DoneTimeout) begin
      @(negedge clk);
      cycles++;
    end
    if (!done) begin
      error($sformatf("seed %0d: no done_o within %0d cycles of analyze_i", seed, DoneTimeout));
      abr_rate_describe();
      awaiting_done = 1'b0;
      return;
    end
    got_unrep  = unrep;
    got_early  = early;
    got_fault  = fault;
    got_capped = alloc_capped;
    got_row    = new_row;
    got_col    = new_col;
    @(negedge clk);
    awaiting_done = 1'b0;
    check(unrep == got_unrep && new_row == got_row && new_col == got_col, $sformatf(
          "seed %0d: result changed in the cycle after done_o", seed));

    if (trace)
      $display(
          "map seed %0d cells %0d exhaustive %0d unrep %0d early %0d cycles %0d",
          seed,
          cells,
          exhaustive,
          got_unrep,
          got_early,
          cycles
      );
    total_cycles += cycles;
    if (cycles > worst_cycles) begin
      worst_cycles = cycles;
      worst_seed   = seed;
    end

    // Result checks
    check_map(seed, cells, exhaustive, num_recs, got_unrep, got_early, got_fault, got_capped,
              got_row, got_col, "");
  endtask

  // RESULT OF ONE MAP
  // The map in the C model is the one the result belongs to.
  task automatic check_map(input int seed, input int cells, input int exhaustive,
                           input int num_recs, input logic got_unrep, input logic got_early,
                           input logic got_fault, input logic got_capped,
                           input abr_row_rep_t [MaxLocRows-1:0] got_row,
                           input abr_col_rep_t [MaxLocCols-1:0] got_col, input string where);
    int row_en;
    int col_en;
    int uncovered;

    check(got_fault, $sformatf("seed %0d: fault_o low after %0d failure records", seed, num_recs));
    if (got_early) early_maps++;
    if (got_early) check(got_unrep, $sformatf("seed %0d: early_o set but a repair reported", seed));
    if (exhaustive != 0) repairable_maps++;

    if (!got_unrep) begin
      row_en = 0;
      col_en = 0;
      for (int i = 0; i < MaxLocRows; i++) begin
        if (got_row[i].en) begin
          row_en |= 1 << i;
          check(int'(got_row[i].row) < int'(shape_rows(shape)), $sformatf(
                "seed %0d: spare row %0d given row %0d outside the logical rows",
                seed,
                i,
                got_row[i].row
                ));
        end
      end
      for (int i = 0; i < MaxLocCols; i++) begin
        if (got_col[i].en) begin
          col_en |= 1 << i;
          check(i < int'(shape_loc_cols(shape)), $sformatf(
                "seed %0d: absent spare column %0d enabled", seed, i));
          check(got_col[i].bit_pos < shape_bits(shape), $sformatf(
                "seed %0d: spare column %0d given bit %0d outside the logical bits",
                seed,
                i,
                got_col[i].bit_pos
                ));
        end
      end
      uncovered = abr_rate_check(
          row_en,
          int'(got_row[0].row),
          int'(got_row[1].row),
          col_en,
          int'(got_col[0].bit_pos),
          int'(got_col[1].bit_pos)
      );
      check(uncovered == 0, $sformatf(
            "seed %0d cells %0d: repair leaves %0d faulty cells uncovered", seed, cells, uncovered
            ));
      if (uncovered != 0) begin
        $display("  rows en %b %0d %0d, columns en %b %0d %0d", row_en[1:0], got_row[0].row,
                 got_row[1].row, col_en[1:0], got_col[0].bit_pos, got_col[1].bit_pos);
        abr_rate_describe();
      end else begin
        check(exhaustive != 0, $sformatf(
              "seed %0d: covering repair on a map the exhaustive solver rejects", seed));
        if (exhaustive == 0) abr_rate_describe();
        else repaired_maps++;
      end
    end else if (exhaustive != 0) begin
      missed_maps++;
      if (got_early) $display("miss seed %0d cells %0d%s early", seed, cells, where);
      else if (got_capped) $display("miss seed %0d cells %0d%s deadline", seed, cells, where);
      else $display("miss seed %0d cells %0d%s", seed, cells, where);
      if (described < MaxDescribed) begin
        abr_rate_describe();
        described++;
      end
    end
  endtask


  // ONE LOCAL-ONLY GROUP
  // Four consecutive maps of the shape, one per slot, analyzed as one group as a
  // lane does. Each slot's result is checked against its own map.
  abr_fail_rec_t quad_rec[MemsPerGroup][MaxRecs];

  task automatic run_quad(input int index);
    int                                               num_recs   [MemsPerGroup];
    int                                               seed       [MemsPerGroup];
    int                                               cells      [MemsPerGroup];
    int                                               exhaustive [MemsPerGroup];
    int                                               done_at    [MemsPerGroup];
    int                                               most;
    int                                               cycles;
    int                                               row;
    int                                               col;
    int                                               lo;
    int                                               hi;
    int                                               multi;
    logic          [MemsPerGroup-1:0]                 seen;
    logic          [MemsPerGroup-1:0]                 got_unrep;
    logic          [MemsPerGroup-1:0]                 got_early;
    logic          [MemsPerGroup-1:0]                 got_fault;
    logic                                             got_capped;
    abr_row_rep_t  [MemsPerGroup-1:0][MaxLocRows-1:0] got_row;
    abr_col_rep_t  [MemsPerGroup-1:0][MaxLocCols-1:0] got_col;
    abr_fail_sum_t                                    summary;

    // Records of the four maps from the C model
    most = 0;
    for (int s = 0; s < MemsPerGroup; s++) begin
      num_recs[s]   = abr_rate_load(shape_code, index + s);
      seed[s]       = abr_rate_seed();
      cells[s]      = abr_rate_cells();
      exhaustive[s] = abr_rate_repairable();
      if (num_recs[s] < 0 || num_recs[s] > int'(MaxRecs)) begin
        error($sformatf("seed %0d: %0d records from the C model", seed[s], num_recs[s]));
        return;
      end
      if (num_recs[s] > most) most = num_recs[s];
      for (int k = 0; k < num_recs[s]; k++) begin
        abr_rate_record(k, row, col, lo, hi, multi);
        quad_rec[s][k]       = '0;
        quad_rec[s][k].valid = 1'b1;
        quad_rec[s][k].test  = 1'b1;
        quad_rec[s][k].mem   = mem_base() + MemW'(s);
        quad_rec[s][k].row   = RowW'(row);
        quad_rec[s][k].col   = ColW'(col);
        summary.fail         = 1'b1;
        summary.multi        = multi[0];
        summary.hi           = BitW'(hi);
        summary.lo           = BitW'(lo);
        quad_rec[s][k].sum   = summary;
      end
    end

    // Clear and spare-state reports, every spare unused
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    for (int k = 0; k < 8; k++) begin
      for (int s = 0; s < MemsPerGroup; s++) begin
        group_rec[s]     = report_rec(k);
        group_rec[s].mem = mem_base() + MemW'(s);
      end
      @(negedge clk);
    end
    check(!fault, $sformatf("seed %0d: fault_o set before any failure record", seed[0]));
    check(!early, $sformatf("seed %0d: early_o set before any failure record", seed[0]));

    // Every map's records in its own slot, all slots in step
    for (int k = 0; k < most; k++) begin
      for (int s = 0; s < MemsPerGroup; s++) begin
        group_rec[s] = (k < num_recs[s]) ? quad_rec[s][k] : '0;
      end
      @(negedge clk);
    end
    group_rec     = '0;

    // Analysis until every slot is done, each result taken as its slot finishes
    analyze       = 1'b1;
    awaiting_done = 1'b1;
    @(negedge clk);
    analyze = 1'b0;
    cycles  = 1;
    seen    = '0;
    while (1) begin
      for (int s = 0; s < MemsPerGroup; s++) begin
        if (slot_done[s] && !seen[s]) begin
          seen[s]      = 1'b1;
          done_at[s]   = cycles;
          got_unrep[s] = slot_unrep[s];
          got_early[s] = slot_early[s];
          got_fault[s] = slot_fault[s];
          got_row[s]   = slot_row[s];
          got_col[s]   = slot_col[s];
        end
      end
      if (seen == '1 || cycles >= DoneTimeout) break;
      @(negedge clk);
      cycles++;
    end
    if (seen != '1) begin
      error($sformatf(
            "seeds %0d %0d %0d %0d: slots %b done within %0d cycles",
            seed[0],
            seed[1],
            seed[2],
            seed[3],
            seen,
            DoneTimeout
            ));
      awaiting_done = 1'b0;
      return;
    end
    got_capped = alloc_capped;

    // Every slot keeps its result until the commit
    @(negedge clk);
    awaiting_done = 1'b0;
    for (int s = 0; s < MemsPerGroup; s++) begin
      check(slot_unrep[s] == got_unrep[s] && slot_row[s] == got_row[s] && slot_col[s] == got_col[s],
            $sformatf("seed %0d: slot %0d result changed after its done_o", seed[s], s));
    end

    if (trace)
      $display(
          "group seeds %0d %0d %0d %0d unrep %b early %b capped %0d done %0d %0d %0d %0d",
          seed[0],
          seed[1],
          seed[2],
          seed[3],
          got_unrep,
          got_early,
          got_capped,
          done_at[0],
          done_at[1],
          done_at[2],
          done_at[3]
      );
    total_cycles += cycles;
    if (cycles > worst_cycles) begin
      worst_cycles = cycles;
      worst_seed   = seed[0];
      worst_index  = index;
      worst_seeds  = $sformatf("%0d %0d %0d %0d", seed[0], seed[1], seed[2], seed[3]);
    end

    // Each slot against its own map, reloaded in the C model
    for (int s = 0; s < MemsPerGroup; s++) begin
      void'(abr_rate_load(shape_code, index + s));
      if (abr_rate_seed() != seed[s])
        error($sformatf("seed %0d: reload gave another map", seed[s]));
      check_map(seed[s], cells[s], exhaustive[s], num_recs[s], got_unrep[s], got_early[s],
                got_fault[s], got_capped, got_row[s], got_col[s], $sformatf(" slot %0d", s));
    end
  endtask

  // ONE TAG-GROUP MAP
  task automatic run_group_map(input int index);
    int                               num_recs   [MemsPerGroup];
    int                               most;
    int                               cycles;
    int                               row;
    int                               col;
    int                               lo;
    int                               hi;
    int                               multi;
    int                               seed;
    int                               cells;
    int                               exhaustive;
    int                               uncovered;
    int                               glb_en;
    int                               com_en;
    logic          [MemsPerGroup-1:0] seen;
    logic          [MemsPerGroup-1:0] got_unrep;
    logic          [MemsPerGroup-1:0] got_early;
    logic                             got_ok;
    logic                             got_capped;
    abr_fail_sum_t                    summary;
    string                            note;

    void'(abr_rate_group_load(index));
    seed       = abr_rate_seed();
    cells      = abr_rate_cells();
    exhaustive = abr_rate_repairable();
    most       = 0;
    for (int b = 0; b < MemsPerGroup; b++) begin
      num_recs[b] = abr_rate_group_records(b);
      if (num_recs[b] > most) most = num_recs[b];
    end

    // Clear and spare-state reports, every spare unused
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    for (int k = 0; k < 8; k++) begin
      for (int b = 0; b < MemsPerGroup; b++) begin
        group_rec[b]     = report_rec(k);
        group_rec[b].mem = MemW'(b);
      end
      @(negedge clk);
    end
    check(!fault, $sformatf("seed %0d: fault_o set before any failure record", seed));
    check(!early, $sformatf("seed %0d: early_o set before any failure record", seed));

    // Every block's records in its own slot, all slots in step
    for (int k = 0; k < most; k++) begin
      for (int b = 0; b < MemsPerGroup; b++) begin
        group_rec[b] = '0;
        if (k < num_recs[b]) begin
          abr_rate_group_record(b, k, row, col, lo, hi, multi);
          group_rec[b].valid = 1'b1;
          group_rec[b].test  = 1'b1;
          group_rec[b].mem   = MemW'(b);
          group_rec[b].row   = RowW'(row);
          group_rec[b].col   = ColW'(col);
          summary.fail       = 1'b1;
          summary.multi      = multi[0];
          summary.hi         = BitW'(hi);
          summary.lo         = BitW'(lo);
          group_rec[b].sum   = summary;
        end
      end
      @(negedge clk);
    end
    group_rec     = '0;

    // Analysis until every slot is done
    analyze       = 1'b1;
    awaiting_done = 1'b1;
    @(negedge clk);
    analyze = 1'b0;
    cycles  = 1;
    seen    = slot_done;
    while (seen != '1 && cycles < DoneTimeout) begin
      @(negedge clk);
      cycles++;
      seen |= slot_done;
    end
    if (seen != '1) begin
      error($sformatf("seed %0d: slots %b done within %0d cycles", seed, seen, DoneTimeout));
      abr_rate_group_describe();
      awaiting_done = 1'b0;
      return;
    end
    got_unrep  = slot_unrep;
    got_early  = slot_early;
    got_ok     = alloc_ok;
    got_capped = alloc_capped;
    @(negedge clk);
    awaiting_done = 1'b0;

    if (trace)
      $display(
          "map seed %0d cells %0d exhaustive %0d unrep %b early %b ok %0d capped %0d cycles %0d",
          seed,
          cells,
          exhaustive,
          got_unrep,
          got_early,
          got_ok,
          got_capped,
          cycles
      );
    total_cycles += cycles;
    if (cycles > worst_cycles) begin
      worst_cycles = cycles;
      worst_seed   = seed;
    end
    if (got_early != '0) early_maps++;
    if (exhaustive != 0) repairable_maps++;
    if (got_ok)
      check(got_unrep == '0, $sformatf(
            "seed %0d: allocation ok but blocks %b unrepairable", seed, got_unrep));
    if (!got_ok && slot_fault != '0)
      check(got_unrep != '0, $sformatf("seed %0d: no allocation but no block unrepairable", seed));

    if (got_ok) begin
      for (int b = 0; b < MemsPerGroup; b++) begin
        int row_en;
        int col_en;
        row_en = 0;
        col_en = 0;
        for (int i = 0; i < MaxLocRows; i++) begin
          if (slot_row[b][i].en) begin
            row_en |= 1 << i;
            check(int'(slot_row[b][i].row) < int'(TagRows), $sformatf(
                  "seed %0d: block %0d local row %0d outside", seed, b, i));
          end
        end
        if (slot_col[b][0].en) col_en = 1;
        check(!slot_col[b][1].en, $sformatf("seed %0d: block %0d absent column 1", seed, b));
        if (slot_col[b][0].en)
          check(slot_col[b][0].bit_pos < BitW'(TagBits), $sformatf(
                "seed %0d: block %0d local column outside", seed, b));
        abr_rate_group_local(b, row_en, int'(slot_row[b][0].row), int'(slot_row[b][1].row), col_en,
                             int'(slot_col[b][0].bit_pos));
      end
      glb_en = 0;
      com_en = 0;
      for (int g = 0; g < GlbRows; g++) begin
        if (glb_row[g].en) begin
          glb_en |= 1 << g;
          check(int'(glb_row[g].row) < int'(TagRows), $sformatf(
                "seed %0d: global row %0d outside", seed, g));
        end
      end
      for (int c = 0; c < ComCols; c++) begin
        if (com_col[c].en) begin
          com_en |= 1 << c;
          check(com_col[c].bit_pos < BitW'(TagBits), $sformatf(
                "seed %0d: common column %0d outside", seed, c));
        end
      end
      uncovered = abr_rate_group_check(
          glb_en,
          int'(glb_row[0].row),
          int'(glb_row[1].row),
          com_en,
          int'(com_col[0].block),
          int'(com_col[0].bit_pos),
          int'(com_col[1].block),
          int'(com_col[1].bit_pos)
      );
      check(uncovered == 0, $sformatf(
            "seed %0d cells %0d: repair leaves %0d faulty cells uncovered", seed, cells, uncovered
            ));
      if (uncovered != 0) begin
        for (int b = 0; b < MemsPerGroup; b++) begin
          $display("  block %0d rows %0d:%0d %0d:%0d column %0d:%0d", b, slot_row[b][0].en,
                   slot_row[b][0].row, slot_row[b][1].en, slot_row[b][1].row, slot_col[b][0].en,
                   slot_col[b][0].bit_pos);
        end
        $display("  global rows %0d:%0d %0d:%0d, common %0d:b%0d:%0d %0d:b%0d:%0d", glb_row[0].en,
                 glb_row[0].row, glb_row[1].en, glb_row[1].row, com_col[0].en, com_col[0].block,
                 com_col[0].bit_pos, com_col[1].en, com_col[1].block, com_col[1].bit_pos);
        abr_rate_group_describe();
      end else begin
        check(exhaustive != 0, $sformatf(
              "seed %0d: covering repair on a map the exhaustive solver rejects", seed));
        if (exhaustive == 0) abr_rate_group_describe();
        else repaired_maps++;
      end
    end else if (exhaustive != 0) begin
      missed_maps++;
      note = "";
      if (got_early != '0) note = {note, " early"};
      if (got_capped) note = {note, " deadline"};
      $display("miss seed %0d cells %0d%s", seed, cells, note);
      if (described < MaxDescribed) begin
        abr_rate_group_describe();
        described++;
      end
    end
  endtask

  // MAIN
  initial begin
    int permille;

    clear           = 1'b0;
    restart         = 1'b0;
    analyze         = 1'b0;
    commit          = 1'b0;
    rec             = '0;
    group_rec       = '0;
    group_mode      = 1'b0;
    quad_mode       = 1'b0;
    shape           = ShapeTag;
    rst_n           = 1'b0;
    awaiting_done   = 1'b0;
    stray_done      = 0;
    errors          = 0;
    checks          = 0;
    repairable_maps = 0;
    repaired_maps   = 0;
    early_maps      = 0;
    missed_maps     = 0;
    described       = 0;
    worst_cycles    = 0;
    maps_run        = 0;
    worst_seed      = 0;
    worst_index     = 0;
    worst_seeds     = "";
    total_cycles    = 0;
    first_error     = "";

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rate_dbuf";
    if (!$value$plusargs("MAPS=%d", num_maps)) num_maps = DefaultMaps;
    if (!$value$plusargs("FIRST=%d", first_map)) first_map = 0;
    gaps  = $test$plusargs("GAPS");
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("CELLS=%d", cell_limit)) abr_rate_limit(cell_limit);
    case (test_name)
      "rate_tag_local": shape_code = 0;
      "rate_tag_group": begin
        shape_code = 0;
        group_mode = 1'b1;
      end
      "rate_dbuf":      shape_code = 1;
      "rate_trk":       shape_code = 2;
      "rate_tag_local_group4": begin
        shape_code = 0;
        quad_mode  = 1'b1;
      end
      "rate_dbuf_group4": begin
        shape_code = 1;
        quad_mode  = 1'b1;
      end
      "rate_trk_group4": begin
        shape_code = 2;
        quad_mode  = 1'b1;
      end
      default: begin
        $display("TEST FAILED %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    shape = abr_shape_e'(shape_code);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (quad_mode && num_maps % MemsPerGroup != 0) begin
      $display("TEST FAILED %s: %0d maps do not make groups of four", test_name, num_maps);
      $fatal(1);
    end
    while (maps_run < num_maps && errors <= 50) begin
      if (quad_mode) begin
        run_quad(first_map + maps_run);
        maps_run += MemsPerGroup;
      end else begin
        if (group_mode) run_group_map(first_map + maps_run);
        else run_map(first_map + maps_run);
        maps_run++;
      end
    end

    // Summary
    permille = (repairable_maps != 0) ? (1000 * repaired_maps) / repairable_maps : 1000;
    $display(
        "%s: %0d maps, exhaustive repairs %0d, analyzer repairs %0d (%0d.%02d%%), misses %0d, early verdicts %0d",
        test_name, maps_run, repairable_maps, repaired_maps,
        (repairable_maps != 0) ? (10000 * repaired_maps) / repairable_maps / 100 : 100,
        (repairable_maps != 0) ? (10000 * repaired_maps) / repairable_maps % 100 : 0, missed_maps,
        early_maps);
    // A lane drains the record pipeline for RecLat + 1 cycles after the last element and
    // starts the analysis in the next cycle.
    if (quad_mode) begin
      $display("%s: %0d groups of four, worst %0d cycles after the last element against %0d",
               test_name, maps_run / MemsPerGroup, worst_cycles + int'(RecLat) + 2, TargetCycles);
      $display("%s: worst group maps %0d to %0d (seeds %s), mean %0d", test_name, worst_index,
               worst_index + MemsPerGroup - 1, worst_seeds,
               (maps_run != 0) ? MemsPerGroup * total_cycles / maps_run + int'(RecLat) + 2 : 0);
    end else begin
      $display(
          "%s: worst analysis %0d cycles after the last element (seed %0d) against %0d, mean %0d",
          test_name, worst_cycles + int'(RecLat) + 2, worst_seed, TargetCycles,
          (maps_run != 0) ? total_cycles / maps_run + int'(RecLat) + 2 : 0);
    end

    check(stray_done == 0, $sformatf("done_o pulsed %0d times without analyze_i", stray_done));
    check(1000 * repaired_maps >= TargetPermille * repairable_maps, $sformatf(
          "repair rate %0d.%0d%% below 98%% of the exhaustive repairs", permille / 10, permille % 10
          ));
    check(worst_cycles + int'(RecLat) + 2 <= int'(TargetCycles), $sformatf(
          "analysis took %0d cycles after the last element, over %0d",
          worst_cycles + int'(RecLat) + 2,
          TargetCycles
          ));

    $display("%s: %0d checks", test_name, checks);
    `ABR_VERDICT
  end

endmodule
