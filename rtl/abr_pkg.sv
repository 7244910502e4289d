// Shared shapes, records and encodings of the self-test and repair subsystem.
package abr_pkg;

  // Every shape constant is listed even where no unit reads it yet
  /* verilator lint_off UNUSEDPARAM */

  // TOP-LEVEL COUNTS
  localparam int unsigned NumMems = 48;
  localparam int unsigned NumGroups = 12;
  localparam int unsigned NumTagGroups = 8;
  localparam int unsigned MemsPerGroup = 4;
  localparam int unsigned NumTagMems = 32;
  localparam int unsigned NumDbufMems = 8;
  localparam int unsigned NumTrkMems = 8;
  localparam int unsigned NumRoms = 2;  // ROM and CAM instances, numbered apart
  localparam int unsigned NumCams = 4;
  localparam int unsigned NumRcInsts = NumRoms + NumCams;
  localparam int unsigned FirstDbufMem = 32;
  localparam int unsigned FirstTrkMem = 40;
  localparam int unsigned FirstDbufGroup = 8;
  localparam int unsigned FirstTrkGroup = 10;
  localparam int unsigned MaxLanes = 4;

  // IDENTIFIER WIDTHS
  localparam int unsigned MemW = 6;
  localparam int unsigned GroupW = 4;
  localparam int unsigned BlockW = 2;
  localparam int unsigned LaneW = 2;

  // TOP-LEVEL PORT WIDTHS
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = 4;  // one strobe per byte
  localparam int unsigned ApbProtW = 3;
  localparam int unsigned FuseMacroAddrW = 7;  // 128 words
  localparam int unsigned FuseMacroDataW = 32;
  localparam int unsigned FuseCountW = 8;  // fuse words appended, records stored
  localparam int unsigned CycleCountW = 16;  // power-up, analysis and program-pulse cycles
  localparam int unsigned ChainWordW = 32;  // chain image word at the register block
  localparam int unsigned LaunchSizeW = 3;  // memories of one group launched, 0 to 4

  // ARRAY GEOMETRY
  localparam int unsigned ColMux = 4;
  localparam int unsigned ColW = 2;  // column multiplexer select
  localparam int unsigned RowW = 10;  // physical word line, spare rows included
  localparam int unsigned LogRowW = 9;  // logical word line
  localparam int unsigned BitW = 8;  // physical bit position, spare slots included
  localparam int unsigned MaxPhysBits = 146;
  localparam int unsigned MaxLogBits = 144;
  localparam int unsigned MaxPhysRows = 516;

  // Tag bank: 512 x 4 x 80, 2 local rows, 1 local column, 2 global rows, 2 common columns
  localparam int unsigned TagRows = 512;
  localparam int unsigned TagBits = 80;
  localparam int unsigned TagAddrW = 11;
  localparam int unsigned TagLocRows = 2;
  localparam int unsigned TagLocCols = 1;
  localparam int unsigned TagGlbRows = 2;
  localparam int unsigned TagComCols = 2;
  localparam int unsigned TagPhysRows = 516;
  localparam int unsigned TagPhysBits = 83;

  // Data buffer: 128 x 4 x 144, 2 local rows, 2 local columns
  localparam int unsigned DbufRows = 128;
  localparam int unsigned DbufBits = 144;
  localparam int unsigned DbufAddrW = 9;
  localparam int unsigned DbufLocRows = 2;
  localparam int unsigned DbufLocCols = 2;
  localparam int unsigned DbufPhysRows = 130;
  localparam int unsigned DbufPhysBits = 146;

  // Tracker: 64 x 4 x 96, 2 local rows, 2 local columns
  localparam int unsigned TrkRows = 64;
  localparam int unsigned TrkBits = 96;
  localparam int unsigned TrkAddrW = 8;
  localparam int unsigned TrkLocRows = 2;
  localparam int unsigned TrkLocCols = 2;
  localparam int unsigned TrkPhysRows = 66;
  localparam int unsigned TrkPhysBits = 98;

  // Largest spare counts of any shape
  localparam int unsigned MaxLocRows = 2;
  localparam int unsigned MaxLocCols = 2;
  localparam int unsigned GlbRows = 2;
  localparam int unsigned ComCols = 2;
  localparam int unsigned NewSpareW = 3;  // spares one run enables in one memory

  // PIPELINE LATENCIES
  // Cycles from the lane engine's registered command to the per-group command
  // register output, from a collar's command input to its failure summary, and
  // from the engine command to the failure record at the lane.
  localparam int unsigned GroupCmdLat = 1;
  localparam int unsigned RamLatMax = 1;
  localparam int unsigned CollarLat = 2 + RamLatMax;
  localparam int unsigned RecLat = GroupCmdLat + CollarLat + 1;

  // ANALYZER SIZES
  localparam int unsigned BitmapDepth = 6;  // row entries, from the bitmap-sizing sweep
  localparam int unsigned ColTableDepth = 8;  // distinct failing columns
  localparam int unsigned EntryCols = 3;  // column identifiers per row entry
  localparam int unsigned AnalysisCap = 2000;  // cycles from the last element to the solution

  // MICROCODE
  localparam int unsigned MaxElemOps = 6;
  localparam int unsigned UcodeProgDepth = 16;  // programmable elements
  localparam int unsigned UcodeAddrW = 4;
  localparam int unsigned RetentionW = 24;

  /* verilator lint_on UNUSEDPARAM */

  // SHAPES
  typedef enum logic [1:0] {
    ShapeTag  = 2'd0,
    ShapeDbuf = 2'd1,
    ShapeTrk  = 2'd2
  } abr_shape_e;

  // MARCH ENCODINGS
  typedef enum logic [1:0] {
    OpRead   = 2'd0,
    OpWrite  = 2'd1,
    OpReport = 2'd2,  // spare-state query, row[2:0] selects the spare
    OpNone   = 2'd3
  } abr_op_e;

  typedef enum logic [1:0] {
    BgSolid   = 2'd0,
    BgChecker = 2'd1,
    BgRowStr  = 2'd2,
    BgColStr  = 2'd3
  } abr_bg_e;

  typedef enum logic [1:0] {
    DirUp     = 2'd0,
    DirDown   = 2'd1,
    DirEither = 2'd2
  } abr_dir_e;

  typedef enum logic [2:0] {
    AlgoMarchCm   = 3'd0,
    AlgoMarchSs   = 3'd1,
    AlgoChecker   = 3'd2,
    AlgoRetention = 3'd3,
    AlgoProgram   = 3'd4
  } abr_algo_e;

  // Spare selected by a report command
  typedef enum logic [2:0] {
    RptLocRow0 = 3'd0,
    RptLocRow1 = 3'd1,
    RptLocCol0 = 3'd2,
    RptLocCol1 = 3'd3,
    RptGlbRow0 = 3'd4,
    RptGlbRow1 = 3'd5,
    RptComCol0 = 3'd6,
    RptComCol1 = 3'd7
  } abr_report_e;

  // One March operation (rw = 1 writes) and its data polarity
  typedef struct packed {
    logic write;
    logic pol;
  } abr_uop_t;

  // Microcode element, 20 bits (UC_DATA spreads it over 21 with bit 12 unused)
  typedef struct packed {
    logic                      last;     // final element of the program
    logic                      pause;    // retention wait before the element
    logic                      chk;      // checkerboard data whatever the background
    abr_dir_e                  dir;
    logic [2:0]                num_ops;  // 1 to 6
    abr_uop_t [MaxElemOps-1:0] ops;      // ops[0] issues first
  } abr_elem_t;

  // Command broadcast from a lane to the collars of a group. A copy read is a
  // read with copy set, which can leave one spare out of the read steering, and
  // a copy write in the next cycle writes back the word that it read.
  typedef struct packed {
    logic            valid;
    abr_op_e         op;
    logic            test;        // 1 test pass with spares, 0 retest of the logical space
    logic            copy;        // copy read or copy write
    logic            skip;        // copy read: leave skip_spare out of the read steering
    abr_report_e     skip_spare;
    logic [RowW-1:0] row;
    logic [ColW-1:0] col;
    logic            pol;
    abr_bg_e         bg;
  } abr_cmd_t;

  // Failing-bit summary of one read, 18 bits
  typedef struct packed {
    logic            fail;
    logic            multi;  // more than two failing bits
    logic [BitW-1:0] hi;
    logic [BitW-1:0] lo;
  } abr_fail_sum_t;

  // Failure record presented to an analyzer
  typedef struct packed {
    logic            valid;   // a failing read or a spare report
    logic            report;  // spare-state report, sum carries the state
    logic            test;
    logic [MemW-1:0] mem;
    logic [RowW-1:0] row;
    logic [ColW-1:0] col;
    abr_fail_sum_t   sum;
  } abr_fail_rec_t;

  // REPAIR RECORDS
  typedef enum logic [1:0] {
    RepLocRow = 2'd0,
    RepLocCol = 2'd1,
    RepGlbRow = 2'd2,
    RepComCol = 2'd3
  } abr_rep_kind_e;

  // Repair record, 20 bits, the same on the bus, in the fuses and at APB
  typedef struct packed {
    abr_rep_kind_e      kind;
    logic [MemW-1:0]    target;  // memory for local spares, tag group otherwise
    logic               spare;
    logic [BlockW-1:0]  block;   // common column only
    logic [LogRowW-1:0] addr;    // logical row, or logical bit
  } abr_rep_rec_t;

  localparam int unsigned RepRecW = $bits(abr_rep_rec_t);

  // A write enables a free spare, a query reads one, and a mark sets the fused
  // flag of an enabled spare once its record is programmed.
  typedef enum logic [1:0] {
    BusWrite = 2'd0,
    BusQuery = 2'd1,
    BusMark  = 2'd2
  } abr_bus_op_e;

  // Repair-bus broadcast
  typedef struct packed {
    logic         valid;
    abr_bus_op_e  op;
    logic         fused;  // write only: the record comes from the fuse store
    abr_rep_rec_t rec;
  } abr_bus_req_t;

  // Answer of one repair register to a broadcast
  typedef struct packed {
    logic               hit;     // the record targets this register
    logic               refuse;  // write to an enabled or absent spare, mark of a free one
    logic               en;      // query answer
    logic               fused;   // query answer: the spare's record is in the fuse store
    logic [BlockW-1:0]  block;
    logic [LogRowW-1:0] addr;
  } abr_bus_rsp_t;

  // Soft-repair register state
  typedef struct packed {
    logic               en;
    logic [LogRowW-1:0] row;
  } abr_row_rep_t;

  typedef struct packed {
    logic            en;
    logic [BitW-1:0] bit_pos;
  } abr_col_rep_t;

  typedef struct packed {
    logic              en;
    logic [BlockW-1:0] block;
    logic [BitW-1:0]   bit_pos;
  } abr_com_rep_t;

  // RUN CONTROL
  typedef enum logic [1:0] {
    ModeTest    = 2'd0,
    ModeAnalyze = 2'd1,
    ModeRepair  = 2'd2
  } abr_mode_e;

  typedef enum logic [2:0] {
    StNotRun     = 3'd0,
    StPass       = 3'd1,
    StRepaired   = 3'd2,
    StUnrepair   = 3'd3,
    StRetestFail = 3'd4,
    StFail       = 3'd5,  // test-only mode saw failures
    StRepairable = 3'd6,  // analyze mode found a solution
    StRunning    = 3'd7
  } abr_mem_status_e;

  // Run settings sampled at start (budget is read live)
  typedef struct packed {
    abr_mode_e             mode;
    logic [1:0]            passes;
    logic [MemW-1:0]       budget;
    abr_algo_e             algo;
    logic                  fast_col;
    logic                  complement;
    logic [3:0]            bg_mask;
    logic [RetentionW-1:0] retention;
    logic [NumMems-1:0]    mem_en;
    logic                  logical;     // test only over the logical space, a Vmin sweep level
    logic [NumRcInsts-1:0] rc_en;       // ROM and CAM instances of group 12
  } abr_run_cfg_t;

  // Per-memory status readout
  typedef struct packed {
    abr_mem_status_e      state;
    logic                 early;
    logic [1:0]           passes;
    logic [NewSpareW-1:0] new_rows;
    logic [NewSpareW-1:0] new_cols;
  } abr_mem_info_t;

  // SHAPE FUNCTIONS
  function automatic abr_shape_e mem_shape(input logic [MemW-1:0] mem);
    if (mem < MemW'(FirstDbufMem)) return ShapeTag;
    if (mem < MemW'(FirstTrkMem)) return ShapeDbuf;
    return ShapeTrk;
  endfunction

  function automatic abr_shape_e group_shape(input logic [GroupW-1:0] group);
    if (group < GroupW'(FirstDbufGroup)) return ShapeTag;
    if (group < GroupW'(FirstTrkGroup)) return ShapeDbuf;
    return ShapeTrk;
  endfunction

  function automatic logic [RowW-1:0] shape_rows(input abr_shape_e shape);
    case (shape)
      ShapeTag:  return RowW'(TagRows);
      ShapeDbuf: return RowW'(DbufRows);
      default:   return RowW'(TrkRows);
    endcase
  endfunction

  function automatic logic [RowW-1:0] shape_phys_rows(input abr_shape_e shape);
    case (shape)
      ShapeTag:  return RowW'(TagPhysRows);
      ShapeDbuf: return RowW'(DbufPhysRows);
      default:   return RowW'(TrkPhysRows);
    endcase
  endfunction

  function automatic logic [BitW-1:0] shape_bits(input abr_shape_e shape);
    case (shape)
      ShapeTag:  return BitW'(TagBits);
      ShapeDbuf: return BitW'(DbufBits);
      default:   return BitW'(TrkBits);
    endcase
  endfunction

  function automatic logic [BitW-1:0] shape_phys_bits(input abr_shape_e shape);
    case (shape)
      ShapeTag:  return BitW'(TagPhysBits);
      ShapeDbuf: return BitW'(DbufPhysBits);
      default:   return BitW'(TrkPhysBits);
    endcase
  endfunction

  function automatic logic [1:0] shape_loc_cols(input abr_shape_e shape);
    return (shape == ShapeTag) ? 2'(TagLocCols) : 2'(MaxLocCols);
  endfunction

  // Only the parity of row, column select and bit sets the pattern
  /* verilator lint_off UNUSEDSIGNAL */
  // Expected cell value of a background at a word line, column select and bit
  function automatic logic bg_value(input abr_bg_e bg, input logic [RowW-1:0] row,
                                    input logic [ColW-1:0] col, input logic [BitW-1:0] bit_pos);
    case (bg)
      BgChecker: return row[0] ^ col[0] ^ bit_pos[0];
      BgRowStr:  return row[0];
      BgColStr:  return col[0] ^ bit_pos[0];
      default:   return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SELF-TEST AND DUMP
  localparam int unsigned DumpDepth = 2;  // dump FIFO records
  localparam int unsigned DumpLevelW = 2;
  localparam int unsigned QuiesceTimeout = 4096;  // cycles from request to acknowledge
  localparam int unsigned SelftestPasses = 3;

  // Self-test and in-system test status, IST_STATUS order
  typedef struct packed {
    logic fail;           // a memory of the in-system test ended neither pass nor repaired
    logic stopped;
    logic timeout;
    logic done;           // every enabled group finished
    logic selftest_fail;
    logic selftest_done;
    logic busy;
  } abr_ist_status_t;

  // Dump record of one failing read, DUMP_DATA order below the valid bit
  typedef struct packed {
    logic            test;
    logic            multi;
    logic [ColW-1:0] col;
    logic [RowW-1:0] row;
    logic [BitW-1:0] hi;
    logic [BitW-1:0] lo;
  } abr_dump_rec_t;

  // UNIT WIDTHS
  localparam int unsigned NumOpsW = 3;  // operations of one element
  localparam int unsigned BgMaskW = 4;  // one enable per background

  // UNIT STATES
  // March engine
  typedef enum logic [2:0] {
    EngIdle,
    EngLoad,
    EngReport,
    EngPause,
    EngOps,
    EngFlush
  } abr_eng_state_e;

  // Fuse controller sequencer, pass and record field
  typedef enum logic [3:0] {
    FuseStart,    // one idle cycle before a read
    FuseRead,     // fuse_rd_o high, data in the next cycle
    FuseCheck,
    FuseCrc,      // one nibble per cycle
    FusePack,     // one stream bit per cycle
    FusePad,
    FuseTrailer,
    FuseQuery,
    FuseAnswer,
    FuseFit,
    FusePulse,
    FuseIdle
  } abr_fuse_state_e;

  typedef enum logic [2:0] {
    PassWalk,    // headers and CRC
    PassDecode,  // records of a checked insertion
    PassCount,   // size of the new insertion
    PassWrite,
    PassVerify,
    PassMark
  } abr_fuse_pass_e;

  typedef enum logic [2:0] {
    FieldKind,
    FieldTarget,
    FieldSpare,
    FieldBlock,
    FieldAddr,
    FieldDone
  } abr_fuse_field_e;

  // Self-test sequencer
  // Bit 2 of the state is the in-system quiesce request, so the request leaves
  // a flop and never glitches on its way to the home node.
  typedef enum logic [2:0] {
    SeqPowerup  = 3'b000,
    SeqSelftest = 3'b001,
    SeqIdle     = 3'b010,
    SeqQuiesce  = 3'b100,
    SeqRun      = 3'b101
  } abr_selftest_state_e;

  // Walk programs of a lane's run-time repair: spare report, spare test that
  // keeps the data, and migration of the words of one new spare
  typedef enum logic [1:0] {
    WalkReport,
    WalkSpareTest,
    WalkMigrate
  } abr_walk_prog_e;

  // Log walker of a run-time repair
  typedef enum logic [2:0] {
    WalkerIdle,
    WalkerReport,
    WalkerMarch,    // March C- on the spare rows
    WalkerSweep,    // read-and-write-back sweeps
    WalkerMigrate,  // copy of one new spare's words
    WalkerEnd       // last command on cmd_o
  } abr_walk_state_e;

  // Repair chain
  typedef enum logic [2:0] {
    ChainIdle,
    ChainLock,   // wait for the last broadcast to land
    ChainShift,  // one word
    ChainWait,   // software reads or writes CHAIN_DATA
    ChainDrain,  // abandoned readout, recirculate the rest
    ChainClear,  // abandoned load, shift a full image of zeros
    ChainHand    // ask the fuse controller to broadcast again
  } abr_chain_state_e;

endpackage
