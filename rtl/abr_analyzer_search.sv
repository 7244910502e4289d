// Sequential local-spare allocation over the stored bitmap, with a check of the result.
`include "abr_assert.svh"

module abr_analyzer_search
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
(
    input  logic                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                start_i,
    input  logic                                abort_i,
    input  logic            [  SpareCountW-1:0] loc_cols_i,
    // Slot multiplexer
    input  logic            [       BlockW-1:0] slot_i,
    input  abr_slot_view_t  [ MemsPerGroup-1:0] view_i,
    output logic                                busy_o,
    output abr_row_rep_t    [   MaxLocRows-1:0] new_row_o,
    output abr_col_rep_t    [   MaxLocCols-1:0] new_col_o,
    output logic            [ColTableDepth-1:0] sol_cols_o,
    // Group allocation
    input  logic                                group_i,
    input  abr_search_cmd_t                     cmd_i,
    output abr_search_rsp_t                     rsp_o
);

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
  abr_search_state_e                     state_d;
  abr_search_state_e                     state_q;

  // SLOT MULTIPLEXER
  // The allocator holds the slot for a whole search, and a slot takes no record while
  // it is read.
  abr_slot_view_t                        view;
  logic              [   MaxLocRows-1:0] row_used;
  logic              [   MaxLocCols-1:0] col_used;
  abr_spare_defect_t                     defect;
  abr_view_entry_t   [  BitmapDepth-1:0] entries;
  abr_view_col_t     [ColTableDepth-1:0] columns;

  always_comb begin
    view     = view_i[slot_i];
    row_used = view.row_used;
    col_used = view.col_used;
    defect   = view.defect;
    entries  = view.entries;
    columns  = view.cols;
  end

  // FIXED INPUTS OF THE SEARCH
  logic [  BitmapDepth-1:0] ent_valid;
  logic [  BitmapDepth-1:0] ent_must;
  logic [  BitmapDepth-1:0] ent_free_row;
  logic [  BitmapDepth-1:0] ent_high;
  logic [  BitmapDepth-1:0] ent_none;
  logic [  BitmapDepth-1:0] ent_group;
  logic [  BitmapDepth-1:0] ent_top;
  logic [  BitmapDepth-1:0] ent_row_ok;
  logic [  BitmapDepth-1:0] ent_elig;
  logic [  BitmapDepth-1:0] must_eff;
  logic [ColTableDepth-1:0] col_must;
  logic [ColTableDepth-1:0] col_any;
  logic [ColTableDepth-1:0] col_high;
  logic [ColTableDepth-1:0] col_none;
  logic [ColTableDepth-1:0] col_other;
  logic [ColTableDepth-1:0] col_top;
  logic [ColTableDepth-1:0] col_dead;
  logic [  BitmapDepth-1:0] excl_d;  // entries on the global rows of the choice
  logic [  BitmapDepth-1:0] excl_q;
  logic                     grp_q;
  logic                     score_q;
  logic [              1:0] grp_use;  // local spare rows of a group candidate
  logic                     grp_fit;
  logic [   MaxLocRows-1:0] row_avail;
  logic [              1:0] rows_avail;
  logic [       EntryIdW:0] must_count;

  always_comb begin
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      ent_valid[e] = entries[e].valid;
      ent_must[e] = entries[e].valid && entries[e].must;
      ent_high[e] = entries[e].prio == PrioHigh;
      ent_none[e] = entries[e].prio >= PrioGroup;
      ent_group[e] = entries[e].prio == PrioGroup;
      ent_top[e] = entries[e].prio == PrioTop;
      ent_row_ok[e] = entries[e].valid && entries[e].prio <= PrioTop;
      ent_free_row[e] = entries[e].valid && !entries[e].must && !ent_none[e];
      ent_elig[e]     = entries[e].valid && !entries[e].must && !excl_q[e] &&
                        entries[e].prio <= PrioGroup;
    end
    must_eff = ent_must & ~excl_q;
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      col_must[k]  = columns[k].valid && columns[k].must;
      col_any[k]   = columns[k].prio == PrioAny;
      col_high[k]  = columns[k].prio == PrioHigh;
      col_none[k]  = columns[k].prio >= PrioGroup;
      col_other[k] = columns[k].prio == PrioHigh || columns[k].prio == PrioGroup;
      col_top[k]   = columns[k].prio == PrioTop;
      col_dead[k]  = columns[k].prio == PrioNone;
    end
    rows_avail = '0;
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      row_avail[i] = !row_used[i] && !defect.row_bad[i];
      rows_avail += 2'(row_avail[i]);
    end
    must_count = count_entries(ent_must);
  end

  // CANDIDATE ENUMERATION
  // Candidates come in order of extra rows beyond the must-repair rows (none, one entry,
  // then pairs), entries in ascending index, one per cycle.
  logic [            1:0] extra_d;
  logic [            1:0] extra_q;
  logic [   EntryIdW-1:0] first_d;
  logic [   EntryIdW-1:0] first_q;
  logic [   EntryIdW-1:0] second_d;
  logic [   EntryIdW-1:0] second_q;
  logic                   enum_last;
  logic                   enum_end;
  logic                   cand_valid_d;
  logic                   cand_valid_q;
  logic [BitmapDepth-1:0] cand_d;
  logic [BitmapDepth-1:0] cand_q;
  logic [            1:0] cand_rows_d;
  logic [            1:0] cand_rows_q;
  logic [  BitmapDepth:0] mask_d;  // group sweep over every set of eligible entries
  logic [  BitmapDepth:0] mask_q;
  logic [  BitmapDepth:0] mask_next;

  always_comb begin
    mask_d       = mask_q;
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
    // The next set of eligible entries in ascending order, with the carry past the last
    mask_next = {1'b0, mask_q[BitmapDepth-1:0] | ~ent_elig} + (BitmapDepth + 1)'(1);
    enum_end = ((EntryIdW + 1)'(must_count) + (EntryIdW + 1)'(extra_q)) >
               (EntryIdW + 1)'(rows_avail);
    if (grp_q) enum_end = mask_q[BitmapDepth];

    if (state_q == StSearch && grp_q && !enum_end) begin
      cand_valid_d = (mask_q[BitmapDepth-1:0] & ~ent_elig) == '0;
      cand_d       = must_eff | mask_q[BitmapDepth-1:0];
      mask_d       = {mask_next[BitmapDepth], mask_next[BitmapDepth-1:0] & ent_elig};
    end else if (state_q == StSearch && !enum_end) begin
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
    logic        [ColTableDepth-1:0] cols;
    logic        [   MaxLocRows-1:0] rejected;
    logic        [       CountW-1:0] n_any;
    logic        [       CountW-1:0] n_high;
    abr_option_t                     result;
    cols = base;
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      if (use_rows[i]) cols |= defect.row_cols[i];
    end
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      rejected[i] = !use_rows[i] && !row_used[i] &&
                    (defect.row_bad[i] || ((defect.row_cols[i] & ~cols) != '0));
    end
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      result.col_avail[j] = (2'(j) < loc_cols_i) && !col_used[j] && !defect.col_bad[j];
      for (int unsigned i = 0; i < MaxLocRows; i++) begin
        if (defect.row_slot[i][j] && !rejected[i]) result.col_avail[j] = 1'b0;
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

  // The candidate's base columns and spare rows are registered, and the options are
  // evaluated a cycle later while the next candidate is prepared.
  logic        [ColTableDepth-1:0] base_cols;
  logic        [       EntryIdW:0] cand_high;
  logic                            cand_none;
  logic                            rows_a_ok;
  logic                            rows_b_ok;
  logic        [   MaxLocRows-1:0] use_a;
  logic        [       EntryIdW:0] grp_x;
  logic                            grp_shape;

  // Evaluation stage
  logic                            ev_valid_q;
  logic                            ev_a_ok_q;
  logic                            ev_b_ok_q;
  logic                            ev_shape_q;
  logic        [  BitmapDepth-1:0] ev_cand_q;
  logic        [ColTableDepth-1:0] ev_base_q;
  logic        [   MaxLocRows-1:0] ev_use_q;
  logic        [       EntryIdW:0] ev_x_q;

  abr_option_t                     opt_a;
  abr_option_t                     opt_b;
  logic                            eval_ok;
  logic        [   MaxLocRows-1:0] eval_use;
  logic        [ColTableDepth-1:0] eval_cols;
  logic        [   MaxLocCols-1:0] eval_avail;

  always_comb begin
    base_cols = col_must;
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      if (ent_valid[e] && !cand_q[e] && !excl_q[e]) base_cols |= entries[e].cols;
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
    if (grp_q) use_a = grp_use;
  end

  always_comb begin
    opt_a   = eval_option(ev_base_q, ev_use_q);
    opt_b   = eval_option(ev_base_q, 2'b10);

    eval_ok = ev_valid_q && ((ev_a_ok_q && opt_a.ok) || (ev_b_ok_q && opt_b.ok));
    if (grp_q) eval_ok = ev_valid_q && !score_q && grp_fit;
    eval_use   = ev_use_q;
    eval_cols  = opt_a.cols;
    eval_avail = opt_a.col_avail;
    if (!grp_q && ev_b_ok_q && opt_b.ok &&
        (!(ev_a_ok_q && opt_a.ok) || (opt_b.cols_used < opt_a.cols_used))) begin
      eval_use   = 2'b10;
      eval_cols  = opt_b.cols;
      eval_avail = opt_b.col_avail;
    end
  end

  // GROUP CANDIDATE
  // A candidate row set splits into local rows and extra rows, which the allocator serves
  // with global rows. Entries on group spares never take a local row, and entries on local
  // row 0 take local row 1 only. What the local column cannot take is counted as common
  // columns; a column on common column 0 needs common column 1.
  localparam int unsigned KeyW = NeedW + 1;

  logic [EntryIdW:0] grp_rows;
  logic [EntryIdW:0] grp_group;
  logic [EntryIdW:0] grp_high;
  logic [EntryIdW:0] grp_loc;
  logic [EntryIdW:0] grp_loc_any;
  logic [EntryIdW:0] grp_local;
  logic [CountW-1:0] grp_any;
  logic [CountW-1:0] grp_other;
  logic [CountW-1:0] grp_top_cols;
  logic [CountW-1:0] grp_need_raw;
  logic [ NeedW-1:0] grp_need;
  logic              grp_top;
  logic              grp_valid;
  logic [  KeyW-1:0] grp_key;

  function automatic logic [EntryIdW:0] min_entries(input logic [EntryIdW:0] a,
                                                    input logic [EntryIdW:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    grp_rows    = count_entries(cand_q);
    grp_group   = count_entries(cand_q & ent_group);
    grp_high    = count_entries(cand_q & ent_high);
    grp_loc     = grp_rows - grp_group;
    grp_loc_any = grp_loc - grp_high;
    case (row_avail)
      2'b11: begin
        grp_local =
            min_entries(min_entries(grp_loc, (EntryIdW + 1)'(2)), grp_loc_any + (EntryIdW + 1)'(1));
      end
      2'b10:   grp_local = min_entries(grp_loc, (EntryIdW + 1)'(1));
      2'b01:   grp_local = min_entries(grp_loc_any, (EntryIdW + 1)'(1));
      default: grp_local = '0;
    endcase
    grp_x = grp_rows - grp_local;
    if (grp_local == (EntryIdW + 1)'(2)) grp_use = 2'b11;
    else if (grp_local == (EntryIdW + 1)'(1)) begin
      grp_use = (row_avail[0] && grp_loc_any != '0) ? 2'b01 : 2'b10;
    end else grp_use = 2'b00;
    grp_shape = (cand_q & (ent_top | (ent_none & ~ent_group))) == '0;
  end

  always_comb begin
    grp_any = count_ones(opt_a.cols & col_any);
    grp_other = count_ones(opt_a.cols & col_other);
    grp_top_cols = count_ones(opt_a.cols & col_top);
    grp_need_raw = grp_other + grp_top_cols +
                   ((grp_any > CountW'(opt_a.col_avail[0])) ?
                    grp_any - CountW'(opt_a.col_avail[0]) : '0);
    grp_need = (grp_need_raw > CountW'(2)) ? NeedW'(3) : NeedW'(grp_need_raw);
    grp_top = grp_top_cols != '0;
    grp_valid    = ev_shape_q && ((opt_a.cols & col_dead) == '0) &&
                   (grp_top_cols <= CountW'(1)) && (ev_x_q <= (EntryIdW + 1)'(cmd_i.extra)) &&
                   (grp_need != NeedW'(3));
    grp_fit = grp_valid && (grp_need <= cmd_i.com) && (!grp_top || cmd_i.com_top);
    grp_key = {grp_need, grp_top};
  end

  // Fewest common columns for each count of extra rows, kept over a scoring sweep
  logic [ExtraLevels-1:0][KeyW-1:0] best_d;
  logic [ExtraLevels-1:0][KeyW-1:0] best_q;

  always_comb begin
    best_d = best_q;
    if (state_q == StIdle && group_i && cmd_i.score) best_d = '1;
    else if (state_q == StSearch && score_q && ev_valid_q && grp_valid) begin
      for (int unsigned x = 0; x < ExtraLevels; x++) begin
        if (ev_x_q <= (EntryIdW + 1)'(x) && grp_key < best_q[x]) best_d[x] = grp_key;
      end
    end
  end

  // Probe of the allocator: entries on one word line
  logic [BitmapDepth-1:0] probe_hit;

  always_comb begin
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      probe_hit[e] = ent_row_ok[e] && (entries[e].row == cmd_i.probe_row);
    end
    excl_d = excl_q;
    if (!group_i) excl_d = '0;
    else if (cmd_i.probe_clear) excl_d = '0;
    else if (cmd_i.probe_load) excl_d = probe_hit;
    else if (cmd_i.probe_add) excl_d = excl_q | probe_hit;
  end

  // SOLUTION
  logic                     sol_found_d;
  logic                     sol_found_q;
  logic [  BitmapDepth-1:0] sol_rows_d;
  logic [  BitmapDepth-1:0] sol_rows_q;
  logic [   MaxLocRows-1:0] sol_use_d;
  logic [   MaxLocRows-1:0] sol_use_q;
  logic [ColTableDepth-1:0] sol_cols_d;
  logic [ColTableDepth-1:0] sol_cols_q;
  logic [   MaxLocCols-1:0] sol_avail_d;
  logic [   MaxLocCols-1:0] sol_avail_q;

  // WALK
  // Walks every stored entry and then every column of the table, first to assign the
  // spares and then to check the assignment.
  localparam int unsigned WalkW = $clog2(BitmapDepth + ColTableDepth);
  logic            [   WalkW-1:0] walk_d;
  logic            [   WalkW-1:0] walk_q;
  logic                           walk_last;
  logic                           walk_rows;
  abr_view_entry_t                walk_ent;
  abr_view_col_t                  walk_col;
  logic            [  ColIdW-1:0] walk_col_id;
  logic            [EntryIdW-1:0] walk_entry;

  always_comb begin
    walk_rows   = walk_q < WalkW'(BitmapDepth);
    walk_col_id = ColIdW'(walk_q - WalkW'(BitmapDepth));
    // The allocator walks the entries while the slot is idle.
    walk_entry  = (state_q == StIdle) ? cmd_i.walk_entry : walk_q[EntryIdW-1:0];
    walk_ent    = entries[walk_entry];
    walk_col    = columns[walk_col_id];
    walk_last   = walk_q == WalkW'(BitmapDepth + ColTableDepth - 1);
  end

  // SPARE ASSIGNMENT
  // The solution's entries and columns take spares in index order, lower spares first
  // unless priority demands the higher one. In a group analysis an entry on local row 0
  // takes local row 1 ahead of the others, the others fill the local rows from spare 0,
  // and the rest are extra rows. The local column takes the first column that any spare
  // may serve, and the rest go to common columns.
  abr_row_rep_t   [MaxLocRows-1:0] new_row_d;
  abr_row_rep_t   [MaxLocRows-1:0] new_row_q;
  abr_col_rep_t   [MaxLocCols-1:0] new_col_d;
  abr_col_rep_t   [MaxLocCols-1:0] new_col_q;
  abr_row_rep_t   [   GlbRows-1:0] grp_ext_d;
  abr_row_rep_t   [   GlbRows-1:0] grp_ext_q;
  abr_group_col_t [   ComCols-1:0] grp_cols_d;
  abr_group_col_t [   ComCols-1:0] grp_cols_q;
  logic                            high_first;
  logic                            pick_row;
  logic                            pick_col;
  logic                            walk_high;
  logic                            walk_any;
  logic                            row_slot;
  logic                            col_slot;

  always_comb begin
    new_row_d  = new_row_q;
    new_col_d  = new_col_q;
    grp_ext_d  = grp_ext_q;
    grp_cols_d = grp_cols_q;
    high_first = sol_use_q[1] && ((sol_rows_q & ent_high) != '0);
    pick_row   = state_q == StAssign && walk_rows && sol_rows_q[walk_q[EntryIdW-1:0]];
    pick_col   = state_q == StAssign && !walk_rows && sol_cols_q[walk_col_id];
    walk_high  = walk_ent.prio == PrioHigh;
    walk_any   = walk_ent.prio == PrioAny;

    // A lone row takes the spare the candidate chose. Of two, the first takes row 1 when
    // it may not use row 0, and the second takes the other row.
    row_slot   = sol_use_q[1] && (!sol_use_q[0] || walk_high);
    if (new_row_q[0].en || new_row_q[1].en) row_slot = new_row_q[0].en;
    // With spare column 0 unusable at most one column is taken.
    col_slot = (walk_col.prio == PrioHigh) || !sol_avail_q[0];
    if (new_col_q[0].en || new_col_q[1].en) col_slot = new_col_q[0].en;

    if (pick_row && !grp_q) begin
      new_row_d[row_slot] = '{en: 1'b1, row: walk_ent.row};
    end else if (pick_row) begin
      if (walk_high && sol_use_q[1] && !new_row_q[1].en) begin
        new_row_d[1] = '{en: 1'b1, row: walk_ent.row};
      end else if (walk_any && sol_use_q[0] && !new_row_q[0].en) begin
        new_row_d[0] = '{en: 1'b1, row: walk_ent.row};
      end else if (walk_any && sol_use_q[1] && !high_first && !new_row_q[1].en) begin
        new_row_d[1] = '{en: 1'b1, row: walk_ent.row};
      end else if (!grp_ext_q[0].en) begin
        grp_ext_d[0] = '{en: 1'b1, row: walk_ent.row};
      end else if (!grp_ext_q[1].en) begin
        grp_ext_d[1] = '{en: 1'b1, row: walk_ent.row};
      end
    end

    if (pick_col && !grp_q) begin
      new_col_d[col_slot] = '{en: 1'b1, bit_pos: walk_col.pos};
    end else if (pick_col) begin
      if (walk_col.prio == PrioAny && sol_avail_q[0] && !new_col_q[0].en) begin
        new_col_d[0] = '{en: 1'b1, bit_pos: walk_col.pos};
      end else if (!grp_cols_q[0].en) begin
        grp_cols_d[0] = '{en: 1'b1, top: walk_col.prio == PrioTop, pos: walk_col.pos};
      end else if (!grp_cols_q[1].en) begin
        grp_cols_d[1] = '{en: 1'b1, top: walk_col.prio == PrioTop, pos: walk_col.pos};
      end
    end
  end

  // CHECK
  // Walks every stored entry and then every column of the table against the assigned
  // addresses, independently of how the candidate was scored.
  logic [ColTableDepth-1:0] needed_d;
  logic [ColTableDepth-1:0] needed_q;
  logic                     check_fail_d;
  logic                     check_fail_q;
  logic                     row_covered;
  logic                     col_required;
  logic                     col_covered;
  logic                     static_ok;
  logic                     twice;
  logic [   MaxLocRows-1:0] row_match;
  logic [      GlbRows-1:0] ext_match;
  logic [   MaxLocCols-1:0] col_match;
  logic [      ComCols-1:0] com_match;
  localparam int unsigned MatchW = MaxLocRows + GlbRows;
  logic [MatchW-1:0] walk_hits;

  always_comb begin
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      row_match[s] = new_row_q[s].en && (new_row_q[s].row == walk_ent.row);
    end
    for (int unsigned g = 0; g < GlbRows; g++) begin
      ext_match[g] = grp_q && grp_ext_q[g].en && (grp_ext_q[g].row == walk_ent.row);
    end
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      col_match[j] = new_col_q[j].en && (new_col_q[j].bit_pos == walk_col.pos);
    end
    for (int unsigned c = 0; c < ComCols; c++) begin
      com_match[c] = grp_q && grp_cols_q[c].en && (grp_cols_q[c].pos == walk_col.pos);
    end

    row_covered = 1'b0;
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      if (row_match[s] && (walk_ent.prio == PrioAny || (walk_ent.prio == PrioHigh && s >= 1))) begin
        row_covered = 1'b1;
      end
    end
    if (grp_q && excl_q[walk_q[EntryIdW-1:0]]) row_covered = 1'b1;
    if (ext_match != '0 && walk_ent.prio <= PrioGroup) row_covered = 1'b1;
    col_required = walk_col.valid && (needed_q[walk_col_id] || walk_col.must);
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      if (new_row_q[s].en && defect.row_cols[s][walk_col_id]) col_required = 1'b1;
    end
    col_covered = 1'b0;
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      if (col_match[j] && (walk_col.prio == PrioAny || (walk_col.prio == PrioHigh && j >= 1))) begin
        col_covered = 1'b1;
      end
    end
    for (int unsigned c = 0; c < ComCols; c++) begin
      if (com_match[c] &&
          (walk_col.prio <= PrioGroup || (walk_col.prio == PrioTop && grp_cols_q[c].top))) begin
        col_covered = 1'b1;
      end
    end

    // Spares taken must be free, sound and distinct. Every spare taken lands on a stored
    // row or column, so two spares on one address show as two hits in the walk.
    if (walk_rows) begin
      walk_hits = {row_match, ext_match};
      twice     = walk_ent.valid;
    end else begin
      walk_hits = {col_match, com_match};
      twice     = walk_col.valid;
    end
    twice     = twice && ((walk_hits & (walk_hits - MatchW'(1))) != '0);
    static_ok = !twice;
    for (int unsigned s = 0; s < MaxLocRows; s++) begin
      if (new_row_q[s].en && !row_avail[s]) static_ok = 1'b0;
      for (int unsigned j = 0; j < MaxLocCols; j++) begin
        if (new_row_q[s].en && new_col_q[j].en && defect.row_slot[s][j]) static_ok = 1'b0;
      end
    end
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      if (new_col_q[j].en && ((2'(j) >= loc_cols_i) || col_used[j] || defect.col_bad[j])) begin
        static_ok = 1'b0;
      end
    end

    walk_d       = walk_q;
    needed_d     = needed_q;
    check_fail_d = check_fail_q;
    if (state_q == StSearch) begin
      walk_d = '0;
    end else if (state_q == StAssign) begin
      walk_d       = walk_last ? '0 : walk_q + WalkW'(1);
      needed_d     = '0;
      check_fail_d = 1'b0;
    end else if (state_q == StCheck) begin
      walk_d = walk_q + WalkW'(1);
      if (walk_rows) begin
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
        if (start_i || (group_i && (cmd_i.score || cmd_i.final_run))) begin
          state_d     = StSearch;
          sol_found_d = 1'b0;
        end
      end
      StSearch: begin
        if (eval_ok) begin
          state_d     = StAssign;
          sol_found_d = 1'b1;
          sol_rows_d  = ev_cand_q;
          sol_use_d   = eval_use;
          sol_cols_d  = eval_cols;
          sol_avail_d = eval_avail;
        end else if (enum_end && !cand_valid_q && !ev_valid_q) begin
          state_d = StDone;
        end
      end
      StAssign: if (walk_last) state_d = StCheck;
      StCheck:  if (walk_last) state_d = StDone;
      default:  state_d = StIdle;
    endcase

    if (abort_i) state_d = StIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      grp_q        <= 1'b0;
      score_q      <= 1'b0;
      excl_q       <= '0;
      mask_q       <= '0;
      best_q       <= '1;
      extra_q      <= '0;
      first_q      <= '0;
      second_q     <= EntryIdW'(1);
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
      cand_rows_q  <= '0;
      ev_valid_q   <= 1'b0;
      ev_cand_q    <= '0;
      ev_base_q    <= '0;
      ev_use_q     <= '0;
      ev_a_ok_q    <= 1'b0;
      ev_b_ok_q    <= 1'b0;
      ev_shape_q   <= 1'b0;
      ev_x_q       <= '0;
      sol_found_q  <= 1'b0;
      sol_rows_q   <= '0;
      sol_use_q    <= '0;
      sol_cols_q   <= '0;
      sol_avail_q  <= '0;
      new_row_q    <= '0;
      new_col_q    <= '0;
      grp_ext_q    <= '0;
      grp_cols_q   <= '0;
      walk_q       <= '0;
      needed_q     <= '0;
      check_fail_q <= 1'b0;
    end else begin
      state_q <= state_d;
      excl_q  <= excl_d;
      best_q  <= best_d;
      if (state_q == StIdle && (start_i || (group_i && (cmd_i.score || cmd_i.final_run)))) begin
        grp_q   <= group_i && !start_i;
        score_q <= group_i && cmd_i.score;
      end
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
        mask_q       <= mask_d;
        ev_valid_q   <= cand_valid_q;
        ev_cand_q    <= cand_q;
        ev_base_q    <= base_cols;
        ev_use_q     <= use_a;
        ev_a_ok_q    <= rows_a_ok;
        ev_b_ok_q    <= rows_b_ok;
        ev_shape_q   <= grp_shape;
        ev_x_q       <= grp_x;
      end else begin
        extra_q      <= '0;
        first_q      <= '0;
        second_q     <= EntryIdW'(1);
        mask_q       <= '0;
        cand_valid_q <= 1'b0;
        ev_valid_q   <= 1'b0;
      end
      if (state_q == StIdle && (start_i || (group_i && (cmd_i.score || cmd_i.final_run)))) begin
        new_row_q  <= '0;
        new_col_q  <= '0;
        grp_ext_q  <= '0;
        grp_cols_q <= '0;
      end else begin
        new_row_q  <= new_row_d;
        new_col_q  <= new_col_d;
        grp_ext_q  <= grp_ext_d;
        grp_cols_q <= grp_cols_d;
      end
    end
  end

  assign busy_o     = state_q != StIdle;
  assign new_row_o  = new_row_q;
  assign new_col_o  = new_col_q;
  assign sol_cols_o = sol_cols_q;

  always_comb begin
    rsp_o           = '0;
    rsp_o.done      = state_q == StDone;
    rsp_o.found     = sol_found_q && !check_fail_q;
    rsp_o.probe_hit = probe_hit != '0;
    rsp_o.probe_top = (probe_hit & ent_top) != '0;
    rsp_o.walk_ok   = walk_ent.valid && walk_ent.prio <= PrioTop;
    rsp_o.walk_top  = walk_ent.prio == PrioTop;
    rsp_o.walk_row  = walk_ent.row;
    rsp_o.ext_row   = grp_ext_q;
    rsp_o.grp_col   = grp_cols_q;
    for (int unsigned x = 0; x < ExtraLevels; x++) begin
      rsp_o.need[x]     = best_q[x][KeyW-1:1];
      rsp_o.need_top[x] = best_q[x][0];
    end
  end

  // ASSERTIONS
  `ABR_ASSERT(SolutionCoversFailures_A, rsp_o.done && sol_found_q |-> !check_fail_q)
  `ABR_ASSERT(
      NoSpareRowTwice_A,
      rsp_o.done && rsp_o.found |-> !(new_row_q[0].en && new_row_q[1].en && new_row_q[0].row == new_row_q[1].row))
  `ABR_ASSERT(NoUsedSpareRowTaken_A,
              rsp_o.done && rsp_o.found |-> (({new_row_q[1].en, new_row_q[0].en} & row_used) == '0))
  `ABR_ASSERT(NoUsedSpareColTaken_A,
              rsp_o.done && rsp_o.found |-> (({new_col_q[1].en, new_col_q[0].en} & col_used) == '0))
  `ABR_ASSERT(CandidateHoldsMustRows_A, cand_valid_q |-> ((cand_q & must_eff) == must_eff))
  `ABR_ASSERT(EvaluatedHoldsMustRows_A, ev_valid_q |-> ((ev_cand_q & must_eff) == must_eff))
  `ABR_ASSERT(GroupSetsEligible_A,
              state_q == StSearch && grp_q |-> (mask_q[BitmapDepth-1:0] & ~ent_elig) == '0)
  `ABR_ASSERT(StartOnlyWhenIdle_A, start_i |-> state_q == StIdle)
  `ABR_ASSERT(GroupStartOnlyWhenIdle_A,
              group_i && (cmd_i.score || cmd_i.final_run) |-> state_q == StIdle)
  `ABR_ASSERT(NoProbeWhileSearching_A,
              cmd_i.probe_clear || cmd_i.probe_load || cmd_i.probe_add |-> state_q == StIdle)
  `ABR_ASSERT(SlotHeldInSearch_A, state_q != StIdle && !abort_i |=> $stable(slot_i)
                                  || state_q == StIdle)
  `ABR_ASSERT(BitmapHeldInSearch_A, state_q != StIdle && !abort_i |=> $stable(view)
                                    || state_q == StIdle)

endmodule
