// Sequential local-spare allocation over the stored bitmap, with a check of the result.
module abr_analyzer_search
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
(
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  start_i,
    input  logic                                  abort_i,
    input  logic              [              1:0] loc_cols_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the in-use flags limit the search
    input  abr_spare_state_t                      spare_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  abr_spare_defect_t                     defect_i,
    input  abr_row_entry_t    [  BitmapDepth-1:0] entries_i,
    input  abr_col_entry_t    [ColTableDepth-1:0] cols_i,
    output logic                                  busy_o,
    output logic                                  done_o,
    output logic                                  found_o,
    output abr_row_rep_t      [   MaxLocRows-1:0] new_row_o,
    output abr_col_rep_t      [   MaxLocCols-1:0] new_col_o
);

`ifndef ABR_ASSERT
  `define ABR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`endif

  localparam int unsigned CountW = ColIdW + 1;

  // HELPERS
  function automatic logic [CountW-1:0] count_ones(input logic [ColTableDepth-1:0] vec);
    count_ones = '0;
    for (int unsigned i = 0; i < ColTableDepth; i++) count_ones += CountW'(vec[i]);
  endfunction

  function automatic logic [EntryIdW:0] count_entries(input logic [BitmapDepth-1:0] vec);
    count_entries = '0;
    for (int unsigned i = 0; i < BitmapDepth; i++) count_entries += (EntryIdW + 1)'(vec[i]);
  endfunction

  // STATES
  typedef enum logic [2:0] {
    StIdle,
    StSearch,
    StAssign,
    StCheck,
    StDone
  } abr_search_state_e;

  abr_search_state_e state_d, state_q;

  // FIXED INPUTS OF THE SEARCH
  logic [BitmapDepth-1:0] ent_valid, ent_must, ent_free_row, ent_high, ent_none;
  logic [ColTableDepth-1:0] col_must, col_any, col_high, col_none;
  logic [MaxLocRows-1:0] row_avail;
  logic [           1:0] rows_avail;
  logic [    EntryIdW:0] must_count;

  always_comb begin
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      ent_valid[e]    = entries_i[e].valid;
      ent_must[e]     = entries_i[e].valid && entries_i[e].must;
      ent_high[e]     = entries_i[e].prio == PrioHigh;
      ent_none[e]     = entries_i[e].prio == PrioNone;
      ent_free_row[e] = entries_i[e].valid && !entries_i[e].must && !ent_none[e];
    end
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      col_must[k] = cols_i[k].valid && cols_i[k].must;
      col_any[k]  = cols_i[k].prio == PrioAny;
      col_high[k] = cols_i[k].prio == PrioHigh;
      col_none[k] = cols_i[k].prio == PrioNone;
    end
    rows_avail = '0;
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      row_avail[i] = !spare_i.row_used[i] && !defect_i.row_bad[i];
      rows_avail += 2'(row_avail[i]);
    end
    must_count = count_entries(ent_must);
  end

  // CANDIDATE ENUMERATION
  // Candidates come in order of extra rows beyond the must-repair rows (none, one entry,
  // then pairs), entries in ascending index, one per cycle.
  logic [1:0] extra_d, extra_q;
  logic [EntryIdW-1:0] first_d, first_q, second_d, second_q;
  logic enum_last, enum_end;
  logic cand_valid_d, cand_valid_q;
  logic [BitmapDepth-1:0] cand_d, cand_q;
  logic [1:0] cand_rows_d, cand_rows_q;

  always_comb begin
    extra_d      = extra_q;
    first_d      = first_q;
    second_d     = second_q;
    cand_valid_d = 1'b0;
    cand_d       = ent_must;
    cand_rows_d  = 2'(must_count) + extra_q;
    enum_last    = 1'b0;

    case (extra_q)
      2'd0: enum_last = 1'b1;
      2'd1: enum_last = (first_q == EntryIdW'(BitmapDepth - 1));
      default: begin
        enum_last = (first_q == EntryIdW'(BitmapDepth - 2)) &&
                    (second_q == EntryIdW'(BitmapDepth - 1));
      end
    endcase
    enum_end = ((EntryIdW + 1)'(must_count) + (EntryIdW + 1)'(extra_q)) >
               (EntryIdW + 1)'(rows_avail);

    if (state_q == StSearch && !enum_end) begin
      cand_valid_d = 1'b1;
      if (extra_q >= 2'd1) begin
        cand_d[first_q] = 1'b1;
        if (!ent_free_row[first_q]) cand_valid_d = 1'b0;
      end
      if (extra_q == 2'd2) begin
        cand_d[second_q] = 1'b1;
        if (!ent_free_row[second_q]) cand_valid_d = 1'b0;
      end

      if (enum_last) begin
        extra_d  = extra_q + 2'd1;
        first_d  = '0;
        second_d = EntryIdW'(1);
      end else if (extra_q == 2'd1) begin
        first_d = first_q + EntryIdW'(1);
      end else if (second_q == EntryIdW'(BitmapDepth - 1)) begin
        first_d  = first_q + EntryIdW'(1);
        second_d = first_q + EntryIdW'(2);
      end else begin
        second_d = second_q + EntryIdW'(1);
      end
    end
  end

  // CANDIDATE EVALUATION
  // Rows outside the candidate leave their columns to the spare columns: their one-hot
  // identifiers are ORed with the must-repair columns and counted. A spare row taken by
  // the candidate adds its own failing columns, and a spare row not taken is rejected
  // unless its failing columns are all covered anyway.
  typedef struct packed {
    logic                     ok;
    logic [CountW-1:0]        cols_used;
    logic [ColTableDepth-1:0] cols;
    logic [MaxLocCols-1:0]    col_avail;
  } abr_option_t;

  function automatic abr_option_t eval_option(input logic [ColTableDepth-1:0] base,
                                              input logic [MaxLocRows-1:0] use_rows);
    logic [ColTableDepth-1:0] cols;
    logic [   MaxLocRows-1:0] rejected;
    logic [CountW-1:0] n_any, n_high;
    abr_option_t result;
    cols = base;
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      if (use_rows[i]) cols |= defect_i.row_cols[i];
    end
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      rejected[i] = !use_rows[i] && !spare_i.row_used[i] &&
                    (defect_i.row_bad[i] || ((defect_i.row_cols[i] & ~cols) != '0));
    end
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      result.col_avail[j] = (2'(j) < loc_cols_i) && !spare_i.col_used[j] && !defect_i.col_bad[j];
      for (int unsigned i = 0; i < MaxLocRows; i++) begin
        if (defect_i.row_slot[i][j] && !rejected[i]) result.col_avail[j] = 1'b0;
      end
    end
    n_any = count_ones(cols & col_any);
    n_high = count_ones(cols & col_high);
    result.ok        = ((cols & col_none) == '0) &&
                       (n_high <= CountW'(result.col_avail[1])) &&
                       (n_any <= CountW'(result.col_avail[0]) +
                                 CountW'(result.col_avail[1] && (n_high == '0)));
    result.cols = cols;
    result.cols_used = n_any + n_high;
    return result;
  endfunction

  logic [ColTableDepth-1:0] base_cols;
  logic [       EntryIdW:0] cand_high;
  logic cand_none, rows_a_ok, rows_b_ok;
  logic [MaxLocRows-1:0] use_a;
  abr_option_t opt_a, opt_b;
  logic eval_ok_d, eval_ok_q, eval_valid_q;
  logic [BitmapDepth-1:0] eval_rows_q;
  logic [MaxLocRows-1:0] eval_use_d, eval_use_q;
  logic [ColTableDepth-1:0] eval_cols_d, eval_cols_q;
  logic [MaxLocCols-1:0] eval_avail_d, eval_avail_q;

  always_comb begin
    base_cols = col_must;
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      if (ent_valid[e] && !cand_q[e]) base_cols |= entries_i[e].cols;
    end
    cand_high = count_entries(cand_q & ent_high);
    cand_none = (cand_q & ent_none) != '0;

    // Option a takes the lowest spare rows, option b spare row 1 alone.
    case (cand_rows_q)
      2'd0:    use_a = 2'b00;
      2'd1:    use_a = 2'b01;
      default: use_a = 2'b11;
    endcase
    rows_a_ok = !cand_none && ((use_a & ~row_avail) == '0) &&
                ((cand_rows_q == 2'd1) ? (cand_high == '0) : (cand_high <= (EntryIdW + 1)'(1)));
    rows_b_ok = !cand_none && (cand_rows_q == 2'd1) && row_avail[1];
    opt_a = eval_option(base_cols, use_a);
    opt_b = eval_option(base_cols, 2'b10);

    eval_ok_d = cand_valid_q && ((rows_a_ok && opt_a.ok) || (rows_b_ok && opt_b.ok));
    eval_use_d = use_a;
    eval_cols_d = opt_a.cols;
    eval_avail_d = opt_a.col_avail;
    if (rows_b_ok && opt_b.ok && (!(rows_a_ok && opt_a.ok) || (opt_b.cols_used < opt_a.cols_used)))
    begin
      eval_use_d   = 2'b10;
      eval_cols_d  = opt_b.cols;
      eval_avail_d = opt_b.col_avail;
    end
  end

  // SOLUTION
  logic sol_found_d, sol_found_q;
  logic [BitmapDepth-1:0] sol_rows_d, sol_rows_q;
  logic [MaxLocRows-1:0] sol_use_d, sol_use_q;
  logic [ColTableDepth-1:0] sol_cols_d, sol_cols_q;
  logic [MaxLocCols-1:0] sol_avail_d, sol_avail_q;

  // Spare assignment, lower spares first unless priority demands the higher one
  abr_row_rep_t [MaxLocRows-1:0] new_row_d, new_row_q;
  abr_col_rep_t [MaxLocCols-1:0] new_col_d, new_col_q;
  logic [LogRowW-1:0] row_lo, row_hi;
  logic [BitW-1:0] col_lo, col_hi;
  logic row_lo_high, col_lo_high;
  logic [       1:0] sol_row_count;
  logic [CountW-1:0] sol_col_count;

  always_comb begin
    row_lo      = '0;
    row_hi      = '0;
    col_lo      = '0;
    col_hi      = '0;
    row_lo_high = 1'b0;
    col_lo_high = 1'b0;
    for (int i = BitmapDepth - 1; i >= 0; i--) begin
      if (sol_rows_q[i]) begin
        row_lo      = entries_i[i].row;
        row_lo_high = ent_high[i];
      end
    end
    for (int i = 0; i < BitmapDepth; i++) if (sol_rows_q[i]) row_hi = entries_i[i].row;
    for (int i = ColTableDepth - 1; i >= 0; i--) begin
      if (sol_cols_q[i]) begin
        col_lo      = cols_i[i].pos;
        col_lo_high = col_high[i];
      end
    end
    for (int i = 0; i < ColTableDepth; i++) if (sol_cols_q[i]) col_hi = cols_i[i].pos;
    sol_row_count = 2'(count_entries(sol_rows_q));
    sol_col_count = count_ones(sol_cols_q);

    new_row_d     = '0;
    if (sol_row_count == 2'd1) begin
      new_row_d[sol_use_q[1]] = '{en: 1'b1, row: row_lo};
    end else if (sol_row_count == 2'd2) begin
      if (row_lo_high) begin
        new_row_d[0] = '{en: 1'b1, row: row_hi};
        new_row_d[1] = '{en: 1'b1, row: row_lo};
      end else begin
        new_row_d[0] = '{en: 1'b1, row: row_lo};
        new_row_d[1] = '{en: 1'b1, row: row_hi};
      end
    end

    new_col_d = '0;
    if (sol_col_count == CountW'(1)) begin
      if (col_lo_high || !sol_avail_q[0]) begin
        new_col_d[1] = '{en: 1'b1, bit_pos: col_lo};
      end else begin
        new_col_d[0] = '{en: 1'b1, bit_pos: col_lo};
      end
    end else if (sol_col_count == CountW'(2)) begin
      if (col_lo_high) begin
        new_col_d[0] = '{en: 1'b1, bit_pos: col_hi};
        new_col_d[1] = '{en: 1'b1, bit_pos: col_lo};
      end else begin
        new_col_d[0] = '{en: 1'b1, bit_pos: col_lo};
        new_col_d[1] = '{en: 1'b1, bit_pos: col_hi};
      end
    end
  end

  // CHECK
  // Walks every stored entry and then every column of the table against the assigned
  // addresses, independently of how the candidate was scored.
  localparam int unsigned WalkW = $clog2(BitmapDepth + ColTableDepth);
  logic [WalkW-1:0] walk_d, walk_q;
  logic [ColTableDepth-1:0] needed_d, needed_q;
  logic check_fail_d, check_fail_q;
  logic           walk_last;
  /* verilator lint_off UNUSEDSIGNAL */  // slot marks and row counts play no part in coverage
  abr_row_entry_t walk_ent;
  abr_col_entry_t walk_col;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_covered, col_required, col_covered, static_ok;

  logic [ColIdW-1:0] walk_col_id;

  always_comb begin
    walk_col_id = ColIdW'(walk_q - WalkW'(BitmapDepth));
    walk_ent    = entries_i[walk_q[EntryIdW-1:0]];
    walk_col    = cols_i[walk_col_id];
    row_covered = 1'b0;
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      if (new_row_q[s].en && (new_row_q[s].row == walk_ent.row) &&
          (walk_ent.prio == PrioAny || (walk_ent.prio == PrioHigh && s >= 1))) begin
        row_covered = 1'b1;
      end
    end
    col_required = walk_col.valid && (needed_q[walk_col_id] || walk_col.must);
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      if (new_row_q[s].en && defect_i.row_cols[s][walk_col_id]) col_required = 1'b1;
    end
    col_covered = 1'b0;
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      if (new_col_q[j].en && (new_col_q[j].bit_pos == walk_col.pos) &&
          (walk_col.prio == PrioAny || (walk_col.prio == PrioHigh && j >= 1))) begin
        col_covered = 1'b1;
      end
    end

    // Spares taken must be free, sound and distinct.
    static_ok = 1'b1;
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      if (new_row_q[s].en && !row_avail[s]) static_ok = 1'b0;
      for (int unsigned j = 0; j < MaxLocCols; j++) begin
        if (new_row_q[s].en && new_col_q[j].en && defect_i.row_slot[s][j]) static_ok = 1'b0;
      end
    end
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      if (new_col_q[j].en && ((2'(j) >= loc_cols_i) || spare_i.col_used[j] ||
                              defect_i.col_bad[j])) begin
        static_ok = 1'b0;
      end
    end
    if (new_row_q[0].en && new_row_q[1].en && (new_row_q[0].row == new_row_q[1].row)) begin
      static_ok = 1'b0;
    end
    if (new_col_q[0].en && new_col_q[1].en && (new_col_q[0].bit_pos == new_col_q[1].bit_pos)) begin
      static_ok = 1'b0;
    end

    walk_last    = walk_q == WalkW'(BitmapDepth + ColTableDepth - 1);
    walk_d       = walk_q;
    needed_d     = needed_q;
    check_fail_d = check_fail_q;
    if (state_q == StAssign) begin
      walk_d       = '0;
      needed_d     = '0;
      check_fail_d = 1'b0;
    end else if (state_q == StCheck) begin
      walk_d = walk_q + WalkW'(1);
      if (walk_q < WalkW'(BitmapDepth)) begin
        if (walk_ent.valid && !row_covered) begin
          needed_d = needed_q | walk_ent.cols;
          if (walk_ent.must) check_fail_d = 1'b1;
        end
      end else if (col_required && !col_covered) begin
        check_fail_d = 1'b1;
      end
      if (!static_ok) check_fail_d = 1'b1;
    end
  end

  // CONTROL
  always_comb begin
    state_d     = state_q;
    sol_found_d = sol_found_q;
    sol_rows_d  = sol_rows_q;
    sol_use_d   = sol_use_q;
    sol_cols_d  = sol_cols_q;
    sol_avail_d = sol_avail_q;

    case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d     = StSearch;
          sol_found_d = 1'b0;
        end
      end
      StSearch: begin
        if (eval_valid_q && eval_ok_q) begin
          state_d     = StAssign;
          sol_found_d = 1'b1;
          sol_rows_d  = eval_rows_q;
          sol_use_d   = eval_use_q;
          sol_cols_d  = eval_cols_q;
          sol_avail_d = eval_avail_q;
        end else if (enum_end && !cand_valid_q && !eval_valid_q) begin
          state_d = StDone;
        end
      end
      StAssign: state_d = StCheck;
      StCheck:  if (walk_last) state_d = StDone;
      default:  state_d = StIdle;
    endcase

    if (abort_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      extra_q      <= '0;
      first_q      <= '0;
      second_q     <= EntryIdW'(1);
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
      cand_rows_q  <= '0;
      eval_valid_q <= 1'b0;
      eval_ok_q    <= 1'b0;
      eval_rows_q  <= '0;
      eval_use_q   <= '0;
      eval_cols_q  <= '0;
      eval_avail_q <= '0;
      sol_found_q  <= 1'b0;
      sol_rows_q   <= '0;
      sol_use_q    <= '0;
      sol_cols_q   <= '0;
      sol_avail_q  <= '0;
      new_row_q    <= '0;
      new_col_q    <= '0;
      walk_q       <= '0;
      needed_q     <= '0;
      check_fail_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      sol_found_q  <= sol_found_d;
      sol_rows_q   <= sol_rows_d;
      sol_use_q    <= sol_use_d;
      sol_cols_q   <= sol_cols_d;
      sol_avail_q  <= sol_avail_d;
      walk_q       <= walk_d;
      needed_q     <= needed_d;
      check_fail_q <= check_fail_d;
      if (state_q == StSearch && state_d == StSearch) begin
        extra_q      <= extra_d;
        first_q      <= first_d;
        second_q     <= second_d;
        cand_valid_q <= cand_valid_d;
        cand_q       <= cand_d;
        cand_rows_q  <= cand_rows_d;
        eval_valid_q <= cand_valid_q;
        eval_ok_q    <= eval_ok_d;
        eval_rows_q  <= cand_q;
        eval_use_q   <= eval_use_d;
        eval_cols_q  <= eval_cols_d;
        eval_avail_q <= eval_avail_d;
      end else begin
        extra_q      <= '0;
        first_q      <= '0;
        second_q     <= EntryIdW'(1);
        cand_valid_q <= 1'b0;
        eval_valid_q <= 1'b0;
      end
      if (state_q == StIdle && start_i) begin
        new_row_q <= '0;
        new_col_q <= '0;
      end else if (state_q == StAssign) begin
        new_row_q <= new_row_d;
        new_col_q <= new_col_d;
      end
    end
  end

  assign busy_o    = state_q != StIdle;
  assign done_o    = state_q == StDone;
  assign found_o   = sol_found_q && !check_fail_q;
  assign new_row_o = new_row_q;
  assign new_col_o = new_col_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  `ABR_ASSERT(SolutionCoversFailures, done_o && sol_found_q |-> !check_fail_q)
  `ABR_ASSERT(
      NoSpareRowTwice,
      done_o && found_o |-> !(new_row_q[0].en && new_row_q[1].en && new_row_q[0].row == new_row_q[1].row))
  `ABR_ASSERT(NoUsedSpareRowTaken,
              done_o && found_o |-> (({new_row_q[1].en, new_row_q[0].en} & spare_i.row_used) == '0))
  `ABR_ASSERT(NoUsedSpareColTaken,
              done_o && found_o |-> (({new_col_q[1].en, new_col_q[0].en} & spare_i.col_used) == '0))
  `ABR_ASSERT(CandidateHoldsMustRows, cand_valid_q |-> ((cand_q & ent_must) == ent_must))
  `ABR_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == StIdle)
`endif

endmodule
