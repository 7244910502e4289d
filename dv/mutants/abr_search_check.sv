// Proof harness of the lane search from an accepted candidate to the end of its check.
module abr_search_check
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
#(
    parameter bit FromReset = 1'b0  // prove the start of the check from reset instead
) (
    input logic                clk_i,
    input logic                start_i,
    input logic                abort_i,
    input logic                score_i,
    input logic                final_i,
    input logic                probe_clear_i,
    input logic                probe_load_i,
    input logic                probe_add_i,
    input logic [ LogRowW-1:0] probe_row_i,
    input logic [EntryIdW-1:0] walk_entry_i
);

  localparam int unsigned Search = 1;
  localparam int unsigned Check = 3;
  localparam int unsigned CountW = EntryIdW + 1;

  // STIMULUS
  // The allocator holds the slot, its bitmap and the grant for the whole search, and a
  // lane is a group lane or a local lane for good. They are registers without a reset, so
  // they take any value at the start and keep it.
  abr_slot_view_t  [MemsPerGroup-1:0] view;
  logic            [      BlockW-1:0] slot;
  logic            [             1:0] loc_cols;
  logic                               group;
  abr_search_cmd_t                    grant;

  always_ff @(posedge clk_i) begin
    view     <= view;
    slot     <= slot;
    loc_cols <= loc_cols;
    group    <= group;
    grant    <= grant;
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  abr_search_cmd_t                     cmd;
  abr_search_rsp_t                     rsp;
  abr_row_rep_t    [   MaxLocRows-1:0] new_row;
  abr_col_rep_t    [   MaxLocCols-1:0] new_col;
  logic            [ColTableDepth-1:0] sol_cols;
  logic                                busy;

  always_comb begin
    cmd             = '0;
    cmd.extra       = grant.extra;
    cmd.com         = grant.com;
    cmd.com_top     = grant.com_top;
    cmd.walk_entry  = walk_entry_i;
    cmd.score       = score_i;
    cmd.final_run   = final_i;
    cmd.probe_clear = probe_clear_i;
    cmd.probe_load  = probe_load_i;
    cmd.probe_add   = probe_add_i;
    cmd.probe_row   = probe_row_i;
  end

  abr_analyzer_search u_search (
      .clk_i     (clk_i),
      .rst_ni    (!(FromReset && first_q)),
      .start_i   (start_i),
      .abort_i   (abort_i),
      .loc_cols_i(loc_cols),
      .slot_i    (slot),
      .view_i    (view),
      .busy_o    (busy),
      .new_row_o (new_row),
      .new_col_o (new_col),
      .sol_cols_o(sol_cols),
      .group_i   (group),
      .cmd_i     (cmd),
      .rsp_o     (rsp)
  );

  // BITMAP
  // What the merge keeps: rows and column positions distinct, a valid entry that is not
  // must-repair on one to EntryCols columns of the table that are not must-repair, a
  // must-repair entry on none, priorities of the enumeration, and the failing columns of a
  // spare row in the table. A tag slot has one local column.
  abr_view_entry_t [  BitmapDepth-1:0] entries;
  abr_view_col_t   [ColTableDepth-1:0] columns;
  logic                                bitmap_ok;

  always_comb begin
    entries   = view[slot].entries;
    columns   = view[slot].cols;
    bitmap_ok = group ? (loc_cols == 2'd1) : (loc_cols == 2'd1 || loc_cols == 2'd2);
    for (int unsigned a = 0; a < BitmapDepth; a++) begin
      logic [ColIdW:0] held;
      held = '0;
      for (int unsigned k = 0; k < ColTableDepth; k++) held += (ColIdW + 1)'(entries[a].cols[k]);
      for (int unsigned b = a + 1; b < BitmapDepth; b++) begin
        if (entries[a].valid && entries[b].valid && entries[a].row == entries[b].row)
          bitmap_ok = 1'b0;
      end
      if (entries[a].valid && !entries[a].must && entries[a].cols == '0) bitmap_ok = 1'b0;
      if (entries[a].valid && entries[a].must && entries[a].cols != '0) bitmap_ok = 1'b0;
      if (held > (ColIdW + 1)'(EntryCols)) bitmap_ok = 1'b0;
      if (entries[a].prio > PrioNone) bitmap_ok = 1'b0;
      for (int unsigned k = 0; k < ColTableDepth; k++) begin
        if (entries[a].valid && entries[a].cols[k] && (!columns[k].valid || columns[k].must))
          bitmap_ok = 1'b0;
      end
    end
    for (int unsigned a = 0; a < ColTableDepth; a++) begin
      if (columns[a].prio > PrioNone) bitmap_ok = 1'b0;
      for (int unsigned b = a + 1; b < ColTableDepth; b++) begin
        if (columns[a].valid && columns[b].valid && columns[a].pos == columns[b].pos)
          bitmap_ok = 1'b0;
      end
      for (int unsigned i = 0; i < MaxLocRows; i++) begin
        if (view[slot].defect.row_cols[i][a] && !columns[a].valid) bitmap_ok = 1'b0;
      end
    end
  end

  // ACCEPTED CANDIDATE
  // The proof starts in the search at a candidate it accepts. A local candidate is the
  // must-repair entries and free entries, as many as the rows it counts. A group
  // candidate is the must-repair entries off the chosen global lines and eligible
  // entries, the exclusion holds only entries a probe can hit, and a local lane has none.
  logic [BitmapDepth-1:0] cand, extra_rows;
  logic [CountW-1:0] cand_count;
  logic              cand_ok;

  always_comb begin
    cand       = u_search.cand_q;
    cand_count = '0;
    for (int unsigned e = 0; e < BitmapDepth; e++) cand_count += CountW'(cand[e]);
    if (group) begin
      extra_rows = cand & ~u_search.must_eff;
      cand_ok = ((u_search.must_eff & ~cand) == '0) && ((extra_rows & ~u_search.ent_elig) == '0) &&
          ((u_search.excl_q & ~u_search.ent_row_ok) == '0);
    end else begin
      extra_rows = cand & ~u_search.ent_must;
      cand_ok = ((u_search.ent_must & ~cand) == '0) &&
          ((extra_rows & ~u_search.ent_free_row) == '0) && (u_search.excl_q == '0) &&
          (cand_count == CountW'(u_search.cand_rows_q)) &&
          (cand_count <= CountW'(u_search.rows_avail));
    end
  end

  // ENVIRONMENT
  // The allocator starts a local search, or scores, finishes and probes in a group lane,
  // only while the search is idle, and walks only stored entries.
  logic idle;

  assign idle = u_search.state_q == 3'd0;

  always_comb begin
    assume (bitmap_ok);
    assume ((grant.extra <= 2'(GlbRows)) && (grant.com <= 2'(ComCols)) &&
            (!grant.com_top || grant.com != '0));
    assume (!start_i || (idle && !group));
    assume (!(score_i || final_i || probe_clear_i || probe_load_i || probe_add_i) || (idle && group));
    assume (walk_entry_i < EntryIdW'(BitmapDepth));
  end

  // START OF THE CHECK
  // Either proved from reset or taken as the first state of the check.
  logic start_ok;

  assign start_ok = (u_search.state_q != Search) || ((u_search.grp_q == group) &&
      (!u_search.cand_valid_q || cand_ok) && (u_search.new_row_q == '0) &&
      (u_search.new_col_q == '0) && (u_search.grp_ext_q == '0) && (u_search.grp_cols_q == '0));

  if (FromReset) begin : g_start
    // Helpers: enumeration counters on stored entries, pairs in ascending order
    always_comb begin
      if (!first_q) begin
        assert (start_ok);
        assert (group || u_search.excl_q == '0);
        assert ((u_search.excl_q & ~u_search.ent_row_ok) == '0);
        assert (u_search.first_q < EntryIdW'(BitmapDepth));
        assert (u_search.second_q < EntryIdW'(BitmapDepth));
        assert (u_search.extra_q != 2'd2 || u_search.first_q < u_search.second_q);
        cover (u_search.state_q == Search && u_search.ev_valid_q && u_search.eval_ok && group);
        cover (u_search.state_q == Search && u_search.ev_valid_q && u_search.eval_ok && !group);
      end
    end
  end else begin : g_check
    always_comb begin
      assume (!start_i && !abort_i && !score_i && !final_i);
      assume (!probe_clear_i && !probe_load_i && !probe_add_i);
      // The evaluation stage holds what the candidate register gives for its candidate,
      // so the candidate register is taken to hold the same one.
      if (first_q) begin
        assume (u_search.state_q == Search);
        assume (u_search.cand_valid_q);
        assume (start_ok);
        assume (u_search.ev_valid_q);
        assume (u_search.ev_cand_q == u_search.cand_q);
        assume (u_search.ev_base_q == u_search.base_cols);
        assume (u_search.ev_use_q == u_search.use_a);
        assume (u_search.ev_a_ok_q == u_search.rows_a_ok);
        assume (u_search.ev_b_ok_q == u_search.rows_b_ok);
        assume (u_search.ev_shape_q == u_search.grp_shape);
        assume (u_search.ev_x_q == u_search.grp_x);
        assume (u_search.eval_ok);
      end
    end
  end

  // CHECK
  // A column that an entry left without a spare row needs is on a spare column, so the
  // needed columns never decide the check.
  logic needed_here;

  assign needed_here = u_search.state_q == Check && !u_search.walk_rows &&
      u_search.walk_col.valid && u_search.needed_q[u_search.walk_col_id];

  always_comb begin
    if (!FromReset && !first_q) assert (!needed_here || u_search.col_covered);
    if (!FromReset && !first_q) cover (needed_here && group);
    if (!FromReset && !first_q) cover (needed_here && !group);
  end

endmodule
