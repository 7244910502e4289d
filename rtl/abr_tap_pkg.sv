// TAP controller states, instruction codes and register-access fields.
package abr_tap_pkg;

  // Every field position is listed even where only the testbench reads it
  /* verilator lint_off UNUSEDPARAM */

  // CONTROLLER STATES
  // The encoding suggested by IEEE 1149.1
  typedef enum logic [3:0] {
    TapExit2Dr        = 4'h0,
    TapExit1Dr        = 4'h1,
    TapShiftDr        = 4'h2,
    TapPauseDr        = 4'h3,
    TapSelectIrScan   = 4'h4,
    TapUpdateDr       = 4'h5,
    TapCaptureDr      = 4'h6,
    TapSelectDrScan   = 4'h7,
    TapExit2Ir        = 4'h8,
    TapExit1Ir        = 4'h9,
    TapShiftIr        = 4'hA,
    TapPauseIr        = 4'hB,
    TapRunTestIdle    = 4'hC,
    TapUpdateIr       = 4'hD,
    TapCaptureIr      = 4'hE,
    TapTestLogicReset = 4'hF
  } abr_tap_state_e;

  // INSTRUCTIONS
  localparam int unsigned IrW = 4;
  localparam logic [IrW-1:0] IrCapture = 4'b0001;
  localparam logic [IrW-1:0] IrIdcode = 4'b0001;
  localparam logic [IrW-1:0] IrRegacc = 4'b0010;
  localparam logic [IrW-1:0] IrBypass = 4'b1111;

  // DATA REGISTERS
  localparam int unsigned IdcodeW = 32;
  localparam logic [IdcodeW-1:0] IdcodeDefault = 32'h0AB1_5001;
  localparam int unsigned RegaccW = 45;
  localparam int unsigned TapAddrW = 12;
  localparam int unsigned TapDataW = 32;

  // Register-access request as shifted in, write flag in bit 0
  typedef struct packed {
    logic [TapDataW-1:0] wdata;
    logic [TapAddrW-1:0] addr;
    logic                write;
  } abr_tap_req_t;

  // Register-access answer as loaded by Capture-DR
  localparam int unsigned RegaccDoneBit = 0;
  localparam int unsigned RegaccErrorBit = 1;
  localparam int unsigned RegaccBusyBit = 2;
  localparam int unsigned RegaccDataLsb = 13;

  /* verilator lint_on UNUSEDPARAM */

endpackage
