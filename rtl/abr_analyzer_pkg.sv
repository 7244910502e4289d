// Internal records and tables of the local-spare analyzer.
package abr_analyzer_pkg;
  import abr_pkg::*;

  // SIZES
  localparam int unsigned EntryIdW = $clog2(BitmapDepth);
  localparam int unsigned ColIdW = $clog2(ColTableDepth);
  localparam int unsigned RowCountW = 3;  // failing rows per column, saturating
  localparam int unsigned CapW = $clog2(AnalysisCap + 1);

  // Lowest spare index that may still serve an address: 0, 1, or none
  typedef enum logic [1:0] {
    PrioAny  = 2'd0,
    PrioHigh = 2'd1,
    PrioNone = 2'd2
  } abr_prio_e;

  // Decoded failure record in the merge pipeline
  typedef struct packed {
    logic                  valid;
    logic                  spare;      // direct access to an unused local spare row
    logic                  spare_idx;
    logic [LogRowW-1:0]    row;
    abr_prio_e             row_prio;
    logic                  multi;
    logic                  lo_fail;    // lo is a failing logical bit
    logic                  hi_fail;    // hi is a second failing logical bit
    logic [BitW-1:0]       lo;
    logic [BitW-1:0]       hi;
    abr_prio_e             lo_prio;
    abr_prio_e             hi_prio;
    logic [MaxLocCols-1:0] slot;       // failing unused local column slots
  } abr_merge_rec_t;

  // Row entry of the 1-D bitmap
  typedef struct packed {
    logic                     valid;
    logic [LogRowW-1:0]       row;
    logic [ColTableDepth-1:0] cols;   // one-hot column identifiers, at most EntryCols
    logic                     must;
    abr_prio_e                prio;
    logic [MaxLocCols-1:0]    slot;   // slot failures seen on this row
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
  } abr_spare_state_t;

  // Defects of unused local spares
  typedef struct packed {
    logic [MaxLocRows-1:0]                    row_bad;   // rejected whatever the solution
    logic [MaxLocRows-1:0][ColTableDepth-1:0] row_cols;  // failing columns of a spare row
    logic [MaxLocRows-1:0][MaxLocCols-1:0]    row_slot;  // failing slots of a spare row
    logic [MaxLocCols-1:0]                    col_bad;
  } abr_spare_defect_t;

endpackage
