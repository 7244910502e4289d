// Merge pipeline of the local analyzer: 1-D bitmap, column table and spare defects.
`include "abr_assert.svh"

module abr_analyzer_merge
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,
    input logic restart_i,
    input logic strict_i,  // run-time repair, every failure of a free spare rejects it
    input logic [SpareCountW-1:0] loc_cols_i,  // local spare columns of the shape
    input logic [SpareCountW-1:0] grp_rows_i,  // free global rows this block may use
    input logic [SpareCountW-1:0] grp_cols_i,  // free common columns
    /* verilator lint_off UNUSEDSIGNAL */  // row addresses are used in the record decode
    input abr_spare_state_t spare_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input abr_merge_rec_t rec_i,
    input logic [SlotW-1:0] slot_reject_i,  // slots failing on a global row
    input logic [ColTableDepth-1:0] repaired_i,  // columns the committed repair serves
    output logic busy_o,
    output logic early_o,
    output abr_row_entry_t [BitmapDepth-1:0] entries_o,
    output abr_col_entry_t [ColTableDepth-1:0] cols_o,
    output abr_spare_defect_t defect_o
);


  // HELPERS
  function automatic logic [BitmapDepth-1:0] first_entry(input logic [BitmapDepth-1:0] vec);
    first_entry = '0;
    for (int i = BitmapDepth - 1; i >= 0; i--) begin
      if (vec[i]) first_entry = BitmapDepth'(1) << i;
    end
  endfunction

  function automatic logic [ColTableDepth-1:0] first_col(input logic [ColTableDepth-1:0] vec);
    first_col = '0;
    for (int i = ColTableDepth - 1; i >= 0; i--) begin
      if (vec[i]) first_col = ColTableDepth'(1) << i;
    end
  endfunction

  function automatic logic [ColIdW:0] count_cols(input logic [ColTableDepth-1:0] vec);
    count_cols = '0;
    for (int unsigned i = 0; i < ColTableDepth; i++) count_cols += (ColIdW + 1)'(vec[i]);
  endfunction

  function automatic logic [EntryIdW:0] count_entries(input logic [BitmapDepth-1:0] vec);
    count_entries = '0;
    for (int unsigned i = 0; i < BitmapDepth; i++) count_entries += (EntryIdW + 1)'(vec[i]);
  endfunction

  // STATE
  // Entry and column fields other than the valid bits are qualified by them and have no
  // reset or clear.
  abr_row_entry_t    [  BitmapDepth-1:0] ent_d;
  abr_row_entry_t    [  BitmapDepth-1:0] ent_q;
  abr_col_entry_t    [ColTableDepth-1:0] col_d;
  abr_col_entry_t    [ColTableDepth-1:0] col_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the valid bits are kept apart
  abr_row_entry_t    [  BitmapDepth-1:0] ent_data_q;
  abr_col_entry_t    [ColTableDepth-1:0] col_data_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [  BitmapDepth-1:0] ent_valid_q;
  logic              [ColTableDepth-1:0] col_valid_q;
  abr_spare_defect_t                     defect_d;
  abr_spare_defect_t                     defect_q;
  logic                                  early_d;
  logic                                  early_q;
  logic              [ColTableDepth-1:0] col_full_d;  // one more failing row makes it must-repair
  logic              [ColTableDepth-1:0] col_full_q;

  // SPARE LIMITS
  // Free spares that could still take a must-repair row or column, group spares included.
  // Defects found later only lower these, so a mark set against the larger figure stays
  // valid.
  localparam int unsigned FreeW = 3;

  logic [ FreeW-1:0] rows_free;
  logic [ FreeW-1:0] cols_free;
  logic [       1:0] row_limit_d;
  logic [       1:0] row_limit_q;
  logic [ FreeW-1:0] row_room_d;  // rows a column may still fail on
  logic [ FreeW-1:0] row_room_q;
  logic [EntryIdW:0] must_rows_q;
  logic [EntryIdW:0] must_rows_d;
  logic [  ColIdW:0] must_cols_q;
  logic [  ColIdW:0] must_cols_d;

  always_comb begin
    rows_free = FreeW'(grp_rows_i);
    cols_free = FreeW'(grp_cols_i);
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      rows_free += FreeW'(!spare_i.row_used[i] && !defect_q.row_bad[i]);
    end
    for (int unsigned j = 0; j < MaxLocCols; j++) begin
      cols_free += FreeW'((2'(j) < loc_cols_i) && !spare_i.col_used[j] && !defect_q.col_bad[j]);
    end
  end

  // DECODED RECORD
  // The record is registered once after its decode and looked up and merged in the next
  // cycle against the tables as the record ahead of it left them, so no lookup result is
  // forwarded.
  logic           rec_valid_q;
  abr_merge_rec_t rec_q;
  abr_merge_rec_t rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rec_valid_q <= 1'b0;
    else if (clear_i || restart_i) rec_valid_q <= 1'b0;
    else rec_valid_q <= rec_i.valid;
  end

  // Qualified by the valid bit
  always_ff @(posedge clk_i) rec_q <= rec_i;

  always_comb begin
    rec       = rec_q;
    rec.valid = rec_valid_q;
  end

  // STAGE 2: LOOKUP AND MERGE
  logic      [  BitmapDepth-1:0] row_hit;
  logic      [ColTableDepth-1:0] lo_hit;
  logic      [ColTableDepth-1:0] hi_hit;

  logic                          normal;
  logic                          spare_rec;
  logic                          spare_idx;
  logic      [  BitmapDepth-1:0] ent_known;
  logic      [  BitmapDepth-1:0] ent_free;
  logic      [  BitmapDepth-1:0] ent_target;
  logic                          ent_found;
  logic                          cur_live;
  logic                          was_must;
  logic                          cur_must;
  logic      [ColTableDepth-1:0] cur_cols;
  logic      [        SlotW-1:0] cur_slot;
  abr_prio_e                     cur_prio;
  logic                          want_cols;
  logic      [ColTableDepth-1:0] lo_known;
  logic      [ColTableDepth-1:0] hi_known;
  logic      [ColTableDepth-1:0] col_free;
  logic      [ColTableDepth-1:0] free_first;
  logic      [ColTableDepth-1:0] free_second;
  logic                          lo_new;
  logic                          hi_new;
  logic                          lo_ok;
  logic                          hi_ok;
  logic                          col_full;
  logic      [ColTableDepth-1:0] lo_id;
  logic      [ColTableDepth-1:0] hi_id;
  logic      [ColTableDepth-1:0] rec_cols;
  logic      [ColTableDepth-1:0] old_cols;
  logic      [ColTableDepth-1:0] count_inc;
  logic      [ColTableDepth-1:0] col_alloc;
  logic      [ColTableDepth-1:0] col_must_q;
  logic      [ColTableDepth-1:0] col_must_new;
  logic      [ColTableDepth-1:0] row_cols_new;
  logic      [ColTableDepth-1:0] live_new;
  logic                          lo_in_row;
  logic                          hi_in_row;
  logic                          lo_is_must;
  logic                          hi_is_must;
  logic                          lo_is_full;
  logic                          hi_is_full;
  logic                          lo_inc;
  logic                          hi_inc;
  logic                          lo_must;
  logic                          hi_must;
  logic                          row_over;
  logic                          fixed_must;
  logic      [ColTableDepth-1:0] count_dec;
  logic      [    RowCountW-1:0] col_rows_new [ColTableDepth];
  logic                          becomes_must;
  logic                          must_now;
  logic                          need_entry;
  logic                          keep_slot;
  logic                          overflow;
  logic      [        SlotW-1:0] slot_reject;

  always_comb begin
    normal    = rec.valid && !rec.spare;
    spare_rec = rec.valid && rec.spare;
    spare_idx = rec.spare_idx;

    // Lookup
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      row_hit[e] = ent_q[e].valid && !rec.spare && (ent_q[e].row == rec.row);
    end
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      lo_hit[k] = col_q[k].valid && rec.lo_fail && (col_q[k].pos == rec.lo);
      hi_hit[k] = col_q[k].valid && rec.hi_fail && (col_q[k].pos == rec.hi);
    end

    // Entry of the row
    ent_known = row_hit;
    ent_found = normal && (ent_known != '0);
    cur_must  = 1'b0;
    cur_cols  = '0;
    cur_slot  = '0;
    cur_prio  = PrioAny;
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      if (ent_known[e]) begin
        cur_must = ent_q[e].must;
        cur_cols = ent_q[e].cols;
        cur_slot = ent_q[e].slot;
        cur_prio = ent_q[e].prio;
      end
    end
    cur_live = ent_found;
    was_must = cur_live && cur_must;
    old_cols = cur_live ? cur_cols : '0;

    // Column identifiers, allocating new ones in the table
    want_cols = rec.valid && !rec.multi &&
                (rec.spare ? !defect_q.row_bad[spare_idx] && !strict_i : !was_must);
    lo_known = lo_hit;
    hi_known = hi_hit;
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      col_free[k]   = !col_q[k].valid;
      col_must_q[k] = col_q[k].valid && col_q[k].must;
    end
    free_first   = first_col(col_free);
    free_second  = first_col(col_free & ~free_first);
    lo_new       = want_cols && rec.lo_fail && (lo_known == '0);
    hi_new       = want_cols && rec.hi_fail && (hi_known == '0);
    lo_id        = lo_new ? free_first : lo_known;
    hi_id        = hi_new ? (lo_new ? free_second : free_first) : hi_known;
    lo_ok        = want_cols && rec.lo_fail && (lo_id != '0);
    hi_ok        = want_cols && rec.hi_fail && (hi_id != '0);
    col_full     = (want_cols && rec.lo_fail && !lo_ok) || (want_cols && rec.hi_fail && !hi_ok);
    rec_cols     = (lo_ok ? lo_id : '0) | (hi_ok ? hi_id : '0);
    col_alloc    = (lo_new && lo_ok ? lo_id : '0) | (hi_new && hi_ok ? hi_id : '0);

    // Failing-row counts and must-repair columns. Only the record's own two columns can
    // change, so their flags are selected once and the row check works on two bits.
    lo_in_row    = (old_cols & lo_known) != '0;
    hi_in_row    = (old_cols & hi_known) != '0;
    lo_is_must   = (col_must_q & lo_known) != '0;
    hi_is_must   = (col_must_q & hi_known) != '0;
    lo_is_full   = lo_new ? (row_room_q == '0) : ((col_full_q & lo_known) != '0);
    hi_is_full   = hi_new ? (row_room_q == '0) : ((col_full_q & hi_known) != '0);
    fixed_must   = normal && !was_must && (rec.multi || col_full);
    lo_inc       = normal && lo_ok && !lo_in_row && !lo_is_must && !fixed_must;
    hi_inc       = normal && hi_ok && !hi_in_row && !hi_is_must && !fixed_must;
    lo_must      = lo_inc && lo_is_full;
    hi_must      = hi_inc && hi_is_full;
    col_must_new = (lo_must ? lo_id : '0) | (hi_must ? hi_id : '0);
    live_new     = (lo_inc && !lo_must ? lo_id : '0) | (hi_inc && !hi_must ? hi_id : '0);
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      col_rows_new[k] = col_alloc[k] ? RowCountW'(1) :
                        (&col_q[k].rows) ? col_q[k].rows : col_q[k].rows + RowCountW'(1);
    end

    // Must-repair row. Entries never hold a must-repair column, so the old columns
    // all stay.
    row_over = count_cols(old_cols) + (ColIdW + 1)'(lo_inc && !lo_must) +
        (ColIdW + 1)'(hi_inc && !hi_must) > (ColIdW + 1)'(row_limit_q);
    becomes_must = normal && !was_must && (rec.multi || col_full || row_over);
    must_now = was_must || becomes_must;

    // A row that turns must-repair leaves the counts of its columns, and columns that it
    // only reaches in this record are not counted.
    count_inc = (lo_inc && (lo_must || !becomes_must) ? lo_id : '0) |
                (hi_inc && (hi_must || !becomes_must) ? hi_id : '0);
    count_dec = becomes_must ? old_cols : '0;
    row_cols_new = must_now ? '0 : (old_cols | live_new);
    need_entry = normal && (must_now || (row_cols_new != '0));

    // Entry slot
    for (int unsigned e = 0; e < BitmapDepth; e++) ent_free[e] = !ent_q[e].valid;
    ent_target  = ent_found ? ent_known : first_entry(ent_free);
    overflow    = need_entry && (ent_target == '0);
    keep_slot   = need_entry && !must_now && !overflow;

    // A slot failure on a row that keeps no entry rejects the column at once.
    slot_reject = (normal && !must_now && !keep_slot) ? rec.slot : '0;
  end

  // Next state of the bitmap, the column table and the defects
  always_comb begin
    ent_d    = ent_q;
    col_d    = col_q;
    defect_d = defect_q;
    early_d  = early_q;

    if (rec.valid) begin
      for (int unsigned k = 0; k < ColTableDepth; k++) begin
        if (col_alloc[k]) begin
          col_d[k].valid = 1'b1;
          col_d[k].pos   = lo_id[k] && lo_new ? rec.lo : rec.hi;
          col_d[k].prio  = lo_id[k] && lo_new ? rec.lo_prio : rec.hi_prio;
          col_d[k].rows  = '0;
          col_d[k].must  = 1'b0;
        end
        if (count_inc[k]) col_d[k].rows = col_rows_new[k];
        if (count_dec[k] && !(&col_q[k].rows) && col_q[k].rows != '0) begin
          col_d[k].rows = col_q[k].rows - RowCountW'(1);
        end
        if (col_must_new[k]) col_d[k].must = 1'b1;
      end

      // Fold must-repair columns out of every entry
      for (int unsigned e = 0; e < BitmapDepth; e++) begin
        ent_d[e].cols = ent_q[e].cols & ~col_must_new;
        if (ent_q[e].valid && !ent_q[e].must && (ent_d[e].cols == '0) &&
            !(normal && !overflow && ent_target[e])) begin
          ent_d[e].valid = 1'b0;
          defect_d.col_bad |= ent_q[e].slot;
        end
      end

      if (normal && !overflow) begin
        for (int unsigned e = 0; e < BitmapDepth; e++) begin
          if (ent_target[e]) begin
            ent_d[e].valid = need_entry;
            ent_d[e].row   = rec.row;
            ent_d[e].cols  = row_cols_new;
            ent_d[e].must  = must_now;
            ent_d[e].prio  = cur_live ? cur_prio : rec.row_prio;
            ent_d[e].slot  = keep_slot ? ((cur_live ? cur_slot : '0) | rec.slot) : '0;
            if (!need_entry && cur_live && !cur_must) defect_d.col_bad |= cur_slot;
          end
        end
      end
      defect_d.col_bad |= slot_reject;

      if (spare_rec && !defect_q.row_bad[spare_idx]) begin
        if (rec.multi || col_full || strict_i) defect_d.row_bad[spare_idx] = 1'b1;
        defect_d.row_cols[spare_idx] = defect_q.row_cols[spare_idx] | rec_cols;
        defect_d.row_slot[spare_idx] = defect_q.row_slot[spare_idx] | rec.slot;
      end

      // A run-time repair migrates data into its spares, so a free spare that failed is
      // rejected outright. No spare column or spare row excuses its failures.
      if (strict_i) defect_d.col_bad |= rec.slot;
      if (overflow) early_d = 1'b1;
    end
    defect_d.col_bad |= slot_reject_i;

    // Must-repair counts beyond the spares that can take them, or a must-repair line that
    // no free spare may serve
    if ((must_rows_q > (EntryIdW + 1)'(rows_free)) || (must_cols_q > (ColIdW + 1)'(cols_free))) begin
      early_d = 1'b1;
    end
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      if (ent_q[e].valid && ent_q[e].must && ((ent_q[e].prio == PrioNone) ||
                                               (ent_q[e].prio >= PrioGroup && grp_rows_i == '0))) begin
        early_d = 1'b1;
      end
    end
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      if (col_q[k].valid && col_q[k].must && ((col_q[k].prio == PrioNone) ||
                                               (col_q[k].prio >= PrioGroup && grp_cols_i == '0))) begin
        early_d = 1'b1;
      end
    end
  end

  // The limits run on the next state, off the merge path. A line of the other kind becoming
  // must-repair, or a spare row rejected, in this cycle lowers a limit one cycle late, which
  // only delays a mark. Must-repair lines of the other kind take their spares first.
  always_comb begin
    logic [  BitmapDepth-1:0] must_ent;
    logic [ColTableDepth-1:0] must_col;
    logic [        FreeW-1:0] cols_left;
    for (int unsigned e = 0; e < BitmapDepth; e++) must_ent[e] = ent_d[e].valid && ent_d[e].must;
    for (int unsigned k = 0; k < ColTableDepth; k++) must_col[k] = col_d[k].valid && col_d[k].must;
    must_rows_d = count_entries(must_ent);
    must_cols_d = count_cols(must_col);
    row_room_d  = ((EntryIdW + 1)'(rows_free) > must_rows_d) ?
                  FreeW'((EntryIdW + 1)'(rows_free) - must_rows_d) : '0;
    cols_left   = ((ColIdW + 1)'(cols_free) > must_cols_d) ?
                  FreeW'((ColIdW + 1)'(cols_free) - must_cols_d) : '0;
    row_limit_d = (cols_left > FreeW'(EntryCols)) ? 2'(EntryCols) : 2'(cols_left);
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      col_full_d[k] = col_d[k].rows >= RowCountW'(row_room_d);
    end
  end

  // RESTART
  // A spare row whose failing columns are not all on spare columns in use is rejected for
  // good, because the column table that names them is forgotten. Slot failures on rows
  // that did not end must-repair reject their columns for the same reason.
  logic              [ColTableDepth-1:0] col_served;
  abr_spare_defect_t                     defect_kept;

  always_comb begin
    // A column stored with a priority was already on a spare column in use, and the
    // committed repair adds the columns of the solution.
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      col_served[k] = col_q[k].valid && ((col_q[k].prio != PrioAny) || repaired_i[k]);
    end
    defect_kept          = defect_o;
    defect_kept.row_cols = '0;
    for (int unsigned i = 0; i < MaxLocRows; i++) begin
      if ((defect_q.row_cols[i] & ~col_served) != '0) defect_kept.row_bad[i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      col_valid_q <= '0;
      must_rows_q <= '0;
      must_cols_q <= '0;
      defect_q    <= '0;
      early_q     <= 1'b0;
      row_limit_q <= 2'(EntryCols);
      row_room_q  <= '1;
    end else if (clear_i || restart_i) begin
      ent_valid_q <= '0;
      col_valid_q <= '0;
      must_rows_q <= '0;
      must_cols_q <= '0;
      defect_q    <= clear_i ? '0 : defect_kept;
      early_q     <= 1'b0;
      row_limit_q <= 2'(EntryCols);
      row_room_q  <= '1;
    end else begin
      for (int unsigned e = 0; e < BitmapDepth; e++) ent_valid_q[e] <= ent_d[e].valid;
      for (int unsigned k = 0; k < ColTableDepth; k++) col_valid_q[k] <= col_d[k].valid;
      must_rows_q <= must_rows_d;
      must_cols_q <= must_cols_d;
      defect_q    <= defect_d;
      early_q     <= early_d;
      row_limit_q <= row_limit_d;
      row_room_q  <= row_room_d;
    end
  end

  // Qualified by the valid bits
  always_ff @(posedge clk_i) begin
    ent_data_q <= ent_d;
    col_data_q <= col_d;
    col_full_q <= col_full_d;
  end

  always_comb begin
    ent_q = ent_data_q;
    col_q = col_data_q;
    for (int unsigned e = 0; e < BitmapDepth; e++) ent_q[e].valid = ent_valid_q[e];
    for (int unsigned k = 0; k < ColTableDepth; k++) col_q[k].valid = col_valid_q[k];
  end

  // OUTPUTS
  always_comb begin
    defect_o = defect_q;
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      if (ent_q[e].valid && !ent_q[e].must) defect_o.col_bad |= ent_q[e].slot;
    end
  end

  assign busy_o    = rec.valid;
  assign early_o   = early_q;
  assign entries_o = ent_q;
  assign cols_o    = col_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic unique_rows;
  logic unique_cols;
  logic counts_ok;
  logic entries_ok;

  always_comb begin
    unique_rows = 1'b1;
    unique_cols = 1'b1;
    counts_ok   = 1'b1;
    entries_ok  = 1'b1;
    for (int unsigned a = 0; a < BitmapDepth; a++) begin
      for (int unsigned b = a + 1; b < BitmapDepth; b++) begin
        if (ent_q[a].valid && ent_q[b].valid && (ent_q[a].row == ent_q[b].row)) unique_rows = 1'b0;
      end
    end
    for (int unsigned a = 0; a < ColTableDepth; a++) begin
      for (int unsigned b = a + 1; b < ColTableDepth; b++) begin
        if (col_q[a].valid && col_q[b].valid && (col_q[a].pos == col_q[b].pos)) unique_cols = 1'b0;
      end
    end
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      logic [RowCountW:0] holders;
      holders = '0;
      for (int unsigned e = 0; e < BitmapDepth; e++) begin
        holders += (RowCountW + 1)'(ent_q[e].valid && ent_q[e].cols[k]);
      end
      if (holders != '0 && (!col_q[k].valid || col_q[k].must)) counts_ok = 1'b0;
      if (!(&col_q[k].rows) && (holders > (RowCountW + 1)'(col_q[k].rows))) counts_ok = 1'b0;
    end
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      if (ent_q[e].valid && !ent_q[e].must && (ent_q[e].cols == '0)) entries_ok = 1'b0;
      if (ent_q[e].valid && ent_q[e].must && (ent_q[e].cols != '0)) entries_ok = 1'b0;
      if (ent_q[e].valid && (count_cols(ent_q[e].cols) > (ColIdW + 1)'(EntryCols))) begin
        entries_ok = 1'b0;
      end
    end
  end

  `ABR_ASSERT(NoTwoEntriesOneRow_A, unique_rows)
  `ABR_ASSERT(NoTwoColumnsOnePos_A, unique_cols)
  `ABR_ASSERT(ColumnCountsConsistent_A, counts_ok)
  `ABR_ASSERT(EntriesWellFormed_A, entries_ok)
  `ABR_ASSERT(OneHotEntryTarget_A, $onehot0(ent_target))
  `ABR_ASSERT(OneHotColumnIds_A, $onehot0(lo_id) && $onehot0(hi_id))
  `ABR_ASSERT(DistinctColumnsOfRecord_A, !(lo_ok && hi_ok && (lo_id == hi_id)))

  // Strict rule of a run-time repair
  `ABR_ASSERT(StrictSpareRowRejected_A, strict_i && spare_rec |-> defect_d.row_bad[spare_idx])
  `ABR_ASSERT(StrictSlotRejected_A, strict_i && rec.valid |-> (rec.slot & ~defect_d.col_bad) == '0)
  `ABR_ASSERT(StrictNoSpareColumns_A, strict_i && spare_rec |-> col_alloc == '0 && rec_cols == '0)
`endif

endmodule
