// Shapes, test command and result records of the ROM and CAM tests.
package abr_romcam_pkg;

  import abr_pkg::*;

  // A build without the feature instantiates no unit that reads most of them
  /* verilator lint_off UNUSEDPARAM */

  // SHAPES
  localparam int unsigned RomWords = 1024;
  localparam int unsigned RomAddrW = 10;
  localparam int unsigned RomBits = 64;
  localparam int unsigned RomRows = 256;  // fakeram7 rows, four words a row
  localparam int unsigned RomMux = 4;
  localparam int unsigned CamEntries = 64;
  localparam int unsigned CamEntryW = 6;
  localparam int unsigned CamBits = 48;
  localparam int unsigned CamWordBits = CamBits + 1;  // valid bit on top
  localparam int unsigned RcInstW = 3;

  // MACRO TIMING
  localparam int unsigned RomReadLat = 1;
  localparam int unsigned CamReadLat = 1;
  localparam int unsigned CamSearchLat = 1;
  // A search sees every write issued at least this many cycles before it
  localparam int unsigned CamWriteSearchGap = 1;

  // MISR
  // x^64 + x^63 + x^61 + x^60 + 1, Fibonacci form, seeded with all ones
  localparam int unsigned MisrW = RomBits;
  localparam logic [MisrW-1:0] MisrTaps = 64'hD800_0000_0000_0000;
  localparam logic [MisrW-1:0] MisrSeed = '1;

  // SEQUENCE SIZES
  localparam int unsigned RomReads = 2 * RomWords;
  localparam int unsigned CamOps = 1699;
  localparam int unsigned CamChecks = 803;
  localparam int unsigned RcCountW = 8;  // saturating fail count
  localparam int unsigned RcElemW = 3;
  localparam logic [RcElemW-1:0] RcLastMarchElem = RcElemW'(5);  // March C- elements 0 to 5
  /* verilator lint_on UNUSEDPARAM */

  // PHASES
  typedef enum logic [2:0] {
    RcPhaseRomSig      = 3'd0,  // ROM final signature check
    RcPhaseMarchSolid  = 3'd1,  // March C-, solid background
    RcPhaseMarchCheck  = 3'd2,  // March C-, checkerboard background
    RcPhaseSearchZeros = 3'd3,
    RcPhaseSearchOnes  = 3'd4,
    RcPhaseOneHot      = 3'd5,  // P(e) written and searched
    RcPhaseInvalid     = 3'd6
  } abr_rc_phase_e;

  // TEST COMMAND
  // One command register serves both shapes. The CAM entry sits in the low
  // bits of the address, and write data and search key share one field.
  typedef struct packed {
    logic                rom_rd;
    logic                cam_we;
    logic                cam_rd;
    logic                cam_search;
    logic [RomAddrW-1:0] addr;
    logic [CamBits-1:0]  data;
    logic                valid;       // valid bit of a CAM write
  } abr_rc_cmd_t;

  // FIRST FAILING CHECK
  typedef struct packed {
    logic                 valid;
    logic [RcInstW-1:0]   inst;
    abr_rc_phase_e        phase;
    logic [RcElemW-1:0]   elem;   // March element, or 1 for single-bit searches
    logic [CamEntryW-1:0] index;  // entry read or searched, or the inverted bit
    logic [CamEntryW-1:0] pos;    // lowest differing bit or entry
  } abr_rc_first_t;

  // SEQUENCER STATES
  typedef enum logic [1:0] {
    RcIdle,
    RcRun,   // the command register holds an operation of the instance
    RcWait,  // its last operation at the macro
    RcEnd    // its last check, then the next instance
  } abr_rc_state_e;

  // INSTANCE HELPERS
  function automatic logic rc_is_rom(input logic [RcInstW-1:0] inst);
    return inst < RcInstW'(NumRoms);
  endfunction

endpackage
