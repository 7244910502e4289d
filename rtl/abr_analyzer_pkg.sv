// Internal records and tables of the local-spare analyzer.
`include "abr_assert.svh"

package abr_analyzer_pkg;
  import abr_pkg::*;

  // SIZES
  localparam int unsigned EntryIdW = $clog2(BitmapDepth);
  localparam int unsigned ColIdW = $clog2(ColTableDepth);
  localparam int unsigned RowCountW = 3;  // failing rows per column, saturating
  localparam int unsigned SlotW = 3;  // spare column slots, physical bits past the logical ones
  localparam int unsigned NeedW = 2;  // common columns a block needs, 3 for none that fits
  localparam int unsigned ExtraLevels = GlbRows + 1;
  localparam int unsigned SpareCountW = 2;  // spares of one kind, 0 to 2
  localparam int unsigned PassSizeW = 3;  // memories of one pass, 1 to 4
  localparam int unsigned RepairPassW = 2;  // repair passes of a run
  localparam int unsigned AnalysisCycleW = 16;  // analysis cycle count, saturating

  // Lowest spare that may still serve an address, after the spare serving it now. Rows rank
  // local 0, local 1, global 0, global 1; tag columns local 0, common 0, common 1.
  typedef enum logic [2:0] {
    PrioAny   = 3'd0,  // every spare
    PrioHigh  = 3'd1,  // local spare 1 and up
    PrioGroup = 3'd2,  // group spares only
    PrioTop   = 3'd3,  // global row 1 or common column 1 only
    PrioNone  = 3'd4   // no spare of this kind
  } abr_prio_e;

  // Decoded failure record in the merge pipeline
  typedef struct packed {
    logic               valid;
    logic               spare;      // direct access to an unused local spare row
    logic               spare_idx;
    logic [LogRowW-1:0] row;
    abr_prio_e          row_prio;
    logic               multi;
    logic               lo_fail;    // lo is a failing logical bit
    logic               hi_fail;    // hi is a second failing logical bit
    logic [BitW-1:0]    lo;
    logic [BitW-1:0]    hi;
    abr_prio_e          lo_prio;
    abr_prio_e          hi_prio;
    logic [SlotW-1:0]   slot;       // failing unused column slots
  } abr_merge_rec_t;

  // Row entry of the 1-D bitmap
  typedef struct packed {
    logic                     valid;
    logic [LogRowW-1:0]       row;
    logic [ColTableDepth-1:0] cols;   // one-hot column identifiers, at most EntryCols
    logic                     must;
    abr_prio_e                prio;
    logic [SlotW-1:0]         slot;   // slot failures seen on this row
  } abr_row_entry_t;

  // Column table entry
  typedef struct packed {
    logic                 valid;
    logic [BitW-1:0]      pos;
    logic [RowCountW-1:0] rows;   // distinct failing rows outside must-repair rows
    logic                 must;
    abr_prio_e            prio;
  } abr_col_entry_t;

  // Spares in use, from report records and commits
  typedef struct packed {
    logic [MaxLocRows-1:0]              row_used;
    logic [MaxLocRows-1:0][LogRowW-1:0] row_addr;
    logic [MaxLocCols-1:0]              col_used;
    logic [MaxLocCols-1:0][BitW-1:0]    col_addr;
    logic [GlbRows-1:0]                 glb_used;
    logic [GlbRows-1:0][LogRowW-1:0]    glb_addr;
    logic [ComCols-1:0]                 com_used;  // enabled for this block
    logic [ComCols-1:0][BitW-1:0]       com_addr;
    logic [ComCols-1:0]                 com_any;   // enabled for any block of the group
  } abr_spare_state_t;

  // Defects of unused local spares
  typedef struct packed {
    logic [MaxLocRows-1:0]                    row_bad;   // rejected whatever the solution
    logic [MaxLocRows-1:0][ColTableDepth-1:0] row_cols;  // failing columns of a spare row
    logic [MaxLocRows-1:0][SlotW-1:0]         row_slot;  // failing slots of a spare row
    logic [SlotW-1:0]                         col_bad;   // by slot: tag common columns at 1, 2
  } abr_spare_defect_t;

  // GROUP ALLOCATION
  // Group spares seen from one block
  typedef struct packed {
    logic [GlbRows-1:0] glb_used;
    logic [GlbRows-1:0] glb_bad;   // unused global row failing in this block
    logic [ComCols-1:0] com_used;  // enabled for any block
    logic [ComCols-1:0] com_bad;   // not usable in this block
  } abr_group_spare_t;

  // Column a block hands to the group
  typedef struct packed {
    logic            en;
    logic            top;  // only common column 1 may take it
    logic [BitW-1:0] pos;
  } abr_group_col_t;

  // Allocator to one analyzer slot
  typedef struct packed {
    logic load;  // take the search result of this slot
    logic done;  // analysis verdict
    logic ok;
  } abr_alloc_cmd_t;

  // One analyzer slot to the allocator
  typedef struct packed {
    logic             ready;  // drained and waiting for the allocator
    logic             early;
    abr_group_spare_t spare;
  } abr_alloc_rsp_t;

  // SEARCH
  // Row entry and column as the search reads them
  typedef struct packed {
    logic                     valid;
    logic [LogRowW-1:0]       row;
    logic [ColTableDepth-1:0] cols;
    logic                     must;
    abr_prio_e                prio;
  } abr_view_entry_t;

  typedef struct packed {
    logic            valid;
    logic [BitW-1:0] pos;
    logic            must;
    abr_prio_e       prio;
  } abr_view_col_t;

  // Bitmap, column table and spare state of one slot
  typedef struct packed {
    logic [MaxLocRows-1:0]             row_used;
    logic [MaxLocCols-1:0]             col_used;
    abr_spare_defect_t                 defect;
    abr_view_entry_t [BitmapDepth-1:0] entries;
    abr_view_col_t [ColTableDepth-1:0] cols;
  } abr_slot_view_t;

  // Allocator to the search
  typedef struct packed {
    logic                probe_clear;  // no entry is covered by a global row
    logic                probe_load;   // entries on probe_row become covered by global rows
    logic                probe_add;
    logic [LogRowW-1:0]  probe_row;
    logic [EntryIdW-1:0] walk_entry;
    logic                score;        // start a scoring sweep
    logic                final_run;    // start the final sweep
    logic [1:0]          extra;        // extra rows: most for scoring, granted for the final sweep
    logic [1:0]          com;          // common columns granted
    logic                com_top;      // common column 1 is among them
  } abr_search_cmd_t;

  // Search to the allocator
  typedef struct packed {
    logic                              done;
    logic                              found;
    logic                              probe_hit;
    logic                              probe_top;
    logic                              walk_ok;
    logic                              walk_top;
    logic [LogRowW-1:0]                walk_row;
    logic [ExtraLevels-1:0][NeedW-1:0] need;       // common columns needed per extra row count
    logic [ExtraLevels-1:0]            need_top;
    abr_row_rep_t [GlbRows-1:0]        ext_row;
    abr_group_col_t [ComCols-1:0]      grp_col;
  } abr_search_rsp_t;

  // CONTROL STATES
  // Local analyzer slot
  typedef enum logic [1:0] {
    StCollect,
    StDrain,
    StReady,
    StFinish
  } abr_analyzer_state_e;

  // Lane search
  typedef enum logic [2:0] {
    StIdle,
    StSearch,
    StAssign,
    StCheck,
    StDone
  } abr_search_state_e;

  // Group allocator
  typedef enum logic [4:0] {
    AlIdle,
    AlWait,
    AlLocal,
    AlLocalWait,
    AlWalk,
    AlWalkProbe,
    AlWalkEnd,
    AlChoose,
    AlProbe,
    AlLoad,
    AlStart,
    AlSearchWait,
    AlCombine,
    AlFinal,
    AlJudge,
    AlNext,
    AlDone
  } abr_alloc_state_e;

  // Lane control, with the log mode of a run-time repair at the end
  typedef enum logic [4:0] {
    LcIdle,
    LcClear,
    LcLaunch,
    LcMarch,
    LcDrain,
    LcAnalyze,
    LcWait,
    LcDecide,
    LcSend,
    LcCommit,
    LcRestart,
    LcFinish,
    LcAbort,
    LcLogStart,  // start a walk
    LcLogWalk,   // walk running
    LcLogFeed,   // ask the ECC log for its records
    LcLogTake    // log records into the slots
  } abr_lane_state_e;

endpackage
