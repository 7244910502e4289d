// Records, entries and register fields of the ECC error log.
package abr_ecc_pkg;

  import abr_pkg::*;

  // SIZES
  // A build without the log instantiates no unit that reads them
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned EccEntries = 8;
  localparam int unsigned EccIndexW = 3;
  localparam int unsigned EccAddrW = TagAddrW;  // widest word address {row, column select}
  localparam int unsigned EccCountW = 4;  // entry count, saturating
  localparam int unsigned EccRecordCountW = 16;  // records taken and dropped
  localparam int unsigned EccEventCountW = 8;  // confirmations, repairs, unrepairable memories
  localparam int unsigned EccMemSpareW = 3;  // run-time spares per memory
  /* verilator lint_on UNUSEDPARAM */

  // ERROR LOG RECORD
  typedef struct packed {
    logic [MemW-1:0]     mem;
    logic [EccAddrW-1:0] addr;
    logic [BitW-1:0]     bit_pos;
    logic                uncorr;   // detected, bit unknown
  } abr_ecc_rec_t;

  // TABLE ENTRIES
  typedef enum logic [2:0] {
    EntFree      = 3'd0,
    EntCount     = 3'd1,
    EntConfirmed = 3'd2,
    EntRepair    = 3'd3,
    EntScrub     = 3'd4,
    EntUnrep     = 3'd5
  } abr_ecc_state_e;

  typedef enum logic [2:0] {
    LocCell      = 3'd0,
    LocWord      = 3'd1,
    LocLocalRow  = 3'd2,
    LocGlobalRow = 3'd3,
    LocColumn    = 3'd4,
    LocMemory    = 3'd5
  } abr_ecc_kind_e;

  // Location and count of an entry, qualified by its state
  typedef struct packed {
    abr_ecc_kind_e        kind;
    logic [EccCountW-1:0] count;
    logic [MemW-1:0]      mem;      // first memory of the group for a global row
    logic [EccAddrW-1:0]  addr;     // four times the row for a row
    logic [BitW-1:0]      bit_pos;  // cell and column only
  } abr_ecc_slot_t;

  // Entry readout, ECC_ENTRY0 and ECC_ENTRY1
  typedef struct packed {
    abr_ecc_state_e state;
    abr_ecc_slot_t  slot;
  } abr_ecc_entry_t;

  // REGISTER FIELDS
  typedef struct packed {
    logic                 log_en;
    logic                 auto_repair;
    logic [EccCountW-1:0] threshold;    // 1 to 15
  } abr_ecc_ctrl_t;

  typedef enum logic [1:0] {
    EccCmdRepair  = 2'd0,
    EccCmdClear   = 2'd1,
    EccCmdRelease = 2'd2,
    EccCmdUnblock = 2'd3
  } abr_ecc_op_e;

  // An accepted ECC_CMD write
  typedef struct packed {
    logic                 valid;
    abr_ecc_op_e          op;
    logic [EccIndexW-1:0] index;
  } abr_ecc_cmd_t;

  typedef enum logic [2:0] {
    EccStepIdle      = 3'd0,
    EccStepDue       = 3'd1,
    EccStepQuiesce   = 3'd2,
    EccStepSpareTest = 3'd3,
    EccStepAnalysis  = 3'd4,
    EccStepMigrate   = 3'd5
  } abr_ecc_step_e;

  // ECC_STATUS, ECC_COUNT0 and ECC_COUNT1
  typedef struct packed {
    logic                       busy;
    logic                       due;
    logic                       held;
    logic                       pending;
    abr_ecc_step_e              step;
    logic [GroupW-1:0]          group;
    logic [EccRecordCountW-1:0] taken;
    logic [EccRecordCountW-1:0] dropped;
    logic [EccEventCountW-1:0]  confirmed;
    logic [EccEventCountW-1:0]  repairs;
    logic [EccEventCountW-1:0]  unrep;
  } abr_ecc_status_t;

  // Interrupt causes, IRQ_STATUS order from bit 4
  typedef struct packed {
    logic abandoned;
    logic unrep;
    logic done;
    logic full;
    logic confirmed;
  } abr_ecc_event_t;

endpackage
