// Proof harness of the search check: a column that only an uncovered entry needs is covered.
module abr_search_check_props
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
#(
    parameter int unsigned WalkW = $clog2(BitmapDepth + ColTableDepth)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  start_i,
    input logic                                  group_i,
    input abr_search_cmd_t                       cmd_i,
    input logic              [              1:0] loc_cols_i,
    input logic              [       BlockW-1:0] slot_i,
    input logic              [   MaxLocRows-1:0] row_used,
    input logic              [   MaxLocCols-1:0] col_used,
    input abr_spare_defect_t                     defect_i,
    input abr_view_entry_t   [  BitmapDepth-1:0] entries_i,
    input abr_view_col_t     [ColTableDepth-1:0] cols_i,
    input logic              [              2:0] state_q,
    input logic                                  grp_q,
    input logic                                  cand_valid_q,
    input logic              [              1:0] extra_q,
    input logic              [     EntryIdW-1:0] first_q,
    input logic              [     EntryIdW-1:0] second_q,
    input logic              [    BitmapDepth:0] mask_q,
    input logic              [        WalkW-1:0] walk_q,
    input logic              [       ColIdW-1:0] walk_col_id,
    input abr_view_col_t                         walk_col,
    input logic              [ColTableDepth-1:0] needed_q,
    input logic                                  col_covered,
    input logic                                  assigned       // any spare taken by the solution
);

  localparam logic [2:0] StSearch = 3'd1;
  localparam logic [2:0] StCheck = 3'd3;

  // BITMAP
  // The slot and its bitmap are held for the whole search, as the allocator keeps the
  // slot and the slot takes no record while it is searched
  typedef struct packed {
    logic [1:0]                        loc_cols;
    logic [BlockW-1:0]                 slot;
    logic [MaxLocRows-1:0]             row_used;
    logic [MaxLocCols-1:0]             col_used;
    abr_spare_defect_t                 defect;
    abr_view_entry_t [BitmapDepth-1:0] entries;
    abr_view_col_t [ColTableDepth-1:0] cols;
  } abr_search_bitmap_t;

  abr_search_bitmap_t bitmap, bitmap_q;
  logic first_cycle_q = 1'b1;

  assign bitmap = '{
          loc_cols: loc_cols_i,
          slot: slot_i,
          row_used: row_used,
          col_used: col_used,
          defect: defect_i,
          entries: entries_i,
          cols: cols_i
      };

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    bitmap_q      <= bitmap;
  end

  // The merge keeps rows and column positions distinct and gives every line a priority of
  // the enumeration. An entry that is not must-repair
  // holds one to EntryCols columns of the table that are not must-repair, a must-repair
  // entry none, and a spare row's failing columns are in the table.
  logic bitmap_ok;

  always_comb begin
    bitmap_ok = (loc_cols_i == 2'd1) || (loc_cols_i == 2'd2);
    for (int unsigned a = 0; a < BitmapDepth; a++) begin
      logic [ColIdW:0] held;
      held = '0;
      for (int unsigned k = 0; k < ColTableDepth; k++) held += (ColIdW + 1)'(entries_i[a].cols[k]);
      for (int unsigned b = a + 1; b < BitmapDepth; b++) begin
        if (entries_i[a].valid && entries_i[b].valid && entries_i[a].row == entries_i[b].row)
          bitmap_ok = 1'b0;
      end
      if (entries_i[a].valid && !entries_i[a].must && entries_i[a].cols == '0) bitmap_ok = 1'b0;
      if (entries_i[a].valid && entries_i[a].must && entries_i[a].cols != '0) bitmap_ok = 1'b0;
      if (held > (ColIdW + 1)'(EntryCols)) bitmap_ok = 1'b0;
      if (entries_i[a].prio > PrioNone) bitmap_ok = 1'b0;
      for (int unsigned k = 0; k < ColTableDepth; k++) begin
        if (entries_i[a].valid && entries_i[a].cols[k] && (!cols_i[k].valid || cols_i[k].must))
          bitmap_ok = 1'b0;
      end
    end
    for (int unsigned a = 0; a < ColTableDepth; a++) begin
      if (cols_i[a].prio > PrioNone) bitmap_ok = 1'b0;
      for (int unsigned b = a + 1; b < ColTableDepth; b++) begin
        if (cols_i[a].valid && cols_i[b].valid && cols_i[a].pos == cols_i[b].pos) bitmap_ok = 1'b0;
      end
      for (int unsigned i = 0; i < MaxLocRows; i++) begin
        if (defect_i.row_cols[i][a] && !cols_i[a].valid) bitmap_ok = 1'b0;
      end
    end
    if (grp_q && loc_cols_i != 2'd1) bitmap_ok = 1'b0;
  end

  // SEARCH IN PROGRESS
  // The proof starts in the search with nothing evaluated or assigned yet and the
  // candidate counters anywhere they can be, so the first candidate it evaluates may be
  // any candidate.
  logic enum_ok;

  always_comb begin
    enum_ok = (extra_q <= 2'd2) && (first_q < EntryIdW'(BitmapDepth)) &&
        (second_q < EntryIdW'(BitmapDepth)) && (mask_q <= (BitmapDepth + 1)'(1 << BitmapDepth));
    if (extra_q == 2'd2 && second_q <= first_q) enum_ok = 1'b0;
  end

  // ENVIRONMENT
  // Only the allocator drives a group search, no search starts and no probe comes while
  // one runs, and a grant stays within the group's global rows and common columns.
  logic probes, grant_ok;

  assign probes = cmd_i.probe_clear || cmd_i.probe_load || cmd_i.probe_add;
  assign grant_ok = (cmd_i.extra <= 2'(GlbRows)) && (cmd_i.com <= 2'(ComCols)) &&
      (!cmd_i.com_top || cmd_i.com != '0);

  StartInSearch :
  assume property (@(posedge clk_i)
      !first_cycle_q || (state_q == StSearch && !cand_valid_q && !assigned && enum_ok));
  NoReset :
  assume property (@(posedge clk_i) rst_ni);
  HeldBitmap :
  assume property (@(posedge clk_i) first_cycle_q || bitmap == bitmap_q);
  LegalBitmap :
  assume property (@(posedge clk_i) bitmap_ok);
  GroupOwner :
  assume property (@(posedge clk_i) group_i == grp_q);
  NoNewSearch :
  assume property (@(posedge clk_i) !start_i && !cmd_i.score && !cmd_i.final_run && !probes);
  LegalGrant :
  assume property (@(posedge clk_i) grant_ok);

  // A column that an entry left without a spare row needs is on a spare column
  NeededCovered :
  assert property (@(posedge clk_i) !(state_q == StCheck && walk_q >= $bits(
      walk_q
  )'(BitmapDepth) && walk_col.valid && needed_q[walk_col_id]) || col_covered);

  // The check is reached with a needed column
  NeededReached :
  cover property (@(posedge clk_i) state_q == StCheck && walk_q >= $bits(
      walk_q
  )'(BitmapDepth) && walk_col.valid && needed_q[walk_col_id]);

endmodule

bind abr_analyzer_search abr_search_check_props u_check_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .group_i     (group_i),
    .cmd_i       (cmd_i),
    .loc_cols_i  (loc_cols_i),
    .slot_i      (slot_i),
    .row_used    (row_used),
    .col_used    (col_used),
    .defect_i    (defect),
    .entries_i   (entries),
    .cols_i      (columns),
    .state_q     (state_q),
    .grp_q       (grp_q),
    .cand_valid_q(cand_valid_q),
    .extra_q     (extra_q),
    .first_q     (first_q),
    .second_q    (second_q),
    .mask_q      (mask_q),
    .walk_q      (walk_q),
    .walk_col_id (walk_col_id),
    .walk_col    (walk_col),
    .needed_q    (needed_q),
    .col_covered (col_covered),
    .assigned    ((new_row_q != '0) || (new_col_q != '0) || (grp_ext_q != '0) || (grp_cols_q != '0))
);
