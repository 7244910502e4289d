// Settings, status and log entries of the Vmin sweep.
package abr_vmin_pkg;

  import abr_pkg::*;

  // SIZES AND TIMING
  // A build without the sweep instantiates no unit that reads them
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned VminLevelW = 6;  // regulator level code
  localparam int unsigned VminCountW = $clog2(2 ** VminLevelW + 1);  // levels committed, 0 to 64
  localparam int unsigned VminExpW = 5;  // settle time-out exponent
  localparam int unsigned VminExpMax = 25;
  localparam int unsigned VminTimerW = VminExpMax + 1;
  // The regulator answers a withdrawn request within this many core cycles
  localparam int unsigned VminResponseBound = 16;
  // Supply-nominal wait after a falling request or a reset release: the
  // response bound, the acknowledge synchronizer and one cycle of margin
  localparam int unsigned VminNominalWait = VminResponseBound + 3;
  localparam int unsigned VminNominalW = $clog2(VminNominalWait + 1);
  localparam int unsigned VminCommitWait = 2;  // acknowledge synchronizer depth
  /* verilator lint_on UNUSEDPARAM */

  // LOG ENTRY
  typedef enum logic [1:0] {
    VminNotRun    = 2'd0,
    VminPassed    = 2'd1,  // passed every level run, level is the lowest
    VminFailed    = 2'd2,  // level is the lowest passing one
    VminFailFirst = 2'd3   // failed at the first level, level is the first
  } abr_vmin_state_e;

  typedef struct packed {
    abr_vmin_state_e       state;
    logic [VminLevelW-1:0] level;  // zero when the state is not run
  } abr_vmin_entry_t;

  // SWEEP STATE
  typedef enum logic [2:0] {
    VminStepIdle   = 3'd0,
    VminStepRise   = 3'd1,  // request high, waiting for the acknowledge
    VminStepRun    = 3'd2,  // the level's run
    VminStepCommit = 3'd3,  // synchronizer wait before the commit
    VminStepFall   = 3'd4   // request low, waiting for a nominal supply
  } abr_vmin_step_e;

  typedef enum logic [2:0] {
    VminOutNone    = 3'd0,
    VminOutDone    = 3'd1,
    VminOutStopped = 3'd2,
    VminOutTimeout = 3'd3,
    VminOutLost    = 3'd4
  } abr_vmin_outcome_e;

  // REGISTER FIELDS
  typedef struct packed {
    logic [VminLevelW-1:0] first;
    logic [VminLevelW-1:0] last;
    logic [VminLevelW-1:0] step;
    logic [VminExpW-1:0]   timeout;  // exponent of the settle time-out
  } abr_vmin_ctrl_t;

  typedef struct packed {
    logic                  busy;
    logic                  nominal;
    abr_vmin_step_e        step;
    abr_vmin_outcome_e     outcome;
    logic [VminLevelW-1:0] level;
    logic [VminCountW-1:0] count;
  } abr_vmin_status_t;

endpackage
