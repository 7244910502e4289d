// IEEE 1149.1 TAP controller with BYPASS, IDCODE and the register-access data register.
`include "abr_assert.svh"

module abr_tap
  import abr_tap_pkg::*;
#(
    parameter logic [IdcodeW-1:0] IdCode = IdcodeDefault
) (
    input  logic                        tck_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        tms_i,
    input  logic                        tdi_i,
    output logic                        tdo_o,
    output logic                        tdo_en_o,
    // Register access
    output logic                        reset_o,
    output logic                        launch_o,
    output abr_tap_req_t                req_o,
    input  logic                        busy_i,
    input  logic                        done_i,
    input  logic                        error_i,
    input  logic         [TapDataW-1:0] rdata_i
);

  // CONTROLLER
  // Kept in its 4-bit encoding, since a one-hot recoding costs twelve
  // resettable flops
  abr_tap_state_e state_d;
  (* fsm_encoding = "none" *)abr_tap_state_e state_q;

  always_comb begin
    unique case (state_q)
      TapTestLogicReset: state_d = tms_i ? TapTestLogicReset : TapRunTestIdle;
      TapRunTestIdle:    state_d = tms_i ? TapSelectDrScan : TapRunTestIdle;
      TapSelectDrScan:   state_d = tms_i ? TapSelectIrScan : TapCaptureDr;
      TapCaptureDr:      state_d = tms_i ? TapExit1Dr : TapShiftDr;
      TapShiftDr:        state_d = tms_i ? TapExit1Dr : TapShiftDr;
      TapExit1Dr:        state_d = tms_i ? TapUpdateDr : TapPauseDr;
      TapPauseDr:        state_d = tms_i ? TapExit2Dr : TapPauseDr;
      TapExit2Dr:        state_d = tms_i ? TapUpdateDr : TapShiftDr;
      TapUpdateDr:       state_d = tms_i ? TapSelectDrScan : TapRunTestIdle;
      TapSelectIrScan:   state_d = tms_i ? TapTestLogicReset : TapCaptureIr;
      TapCaptureIr:      state_d = tms_i ? TapExit1Ir : TapShiftIr;
      TapShiftIr:        state_d = tms_i ? TapExit1Ir : TapShiftIr;
      TapExit1Ir:        state_d = tms_i ? TapUpdateIr : TapPauseIr;
      TapPauseIr:        state_d = tms_i ? TapExit2Ir : TapPauseIr;
      TapExit2Ir:        state_d = tms_i ? TapUpdateIr : TapShiftIr;
      TapUpdateIr:       state_d = tms_i ? TapSelectDrScan : TapRunTestIdle;
      default:           state_d = TapTestLogicReset;
    endcase
  end

  // INSTRUCTION DECODE
  logic [IrW-1:0] ir_q;
  logic           sel_idcode;
  logic           sel_regacc;
  logic           sel_bypass;

  assign sel_idcode = ir_q == IrIdcode;
  assign sel_regacc = ir_q == IrRegacc;
  assign sel_bypass = !sel_idcode && !sel_regacc;

  // SHIFT REGISTER
  // One register serves every scan. The instruction shifts through bits 3:0,
  // IDCODE through bits 31:0, BYPASS through bit 0 and REGACC through all 45
  // bits, so each scan only moves the point where tdi_i enters.
  logic [RegaccW-1:0] shift_d;
  logic [RegaccW-1:0] shift_q;
  logic [RegaccW-1:0] capture;
  logic               busy_capture_q;  // busy flag of this scan's Capture-DR

  always_comb begin
    capture = '0;
    if (state_q == TapCaptureIr) begin
      capture[IrW-1:0] = IrCapture;
    end else if (sel_idcode) begin
      capture[IdcodeW-1:0] = IdCode;
    end else if (sel_regacc) begin
      capture[RegaccDoneBit]           = done_i;
      capture[RegaccErrorBit]          = error_i;
      capture[RegaccBusyBit]           = busy_i;
      capture[RegaccDataLsb+:TapDataW] = rdata_i;
    end
  end

  always_comb begin
    shift_d = shift_q;
    unique case (state_q)
      TapCaptureIr, TapCaptureDr: shift_d = capture;
      TapShiftIr, TapShiftDr: begin
        shift_d = {tdi_i, shift_q[RegaccW-1:1]};
        if (state_q == TapShiftIr) begin
          shift_d[IrW-1] = tdi_i;
        end else if (sel_idcode) begin
          shift_d[IdcodeW-1] = tdi_i;
        end else if (sel_bypass) begin
          shift_d[0] = tdi_i;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge tck_i) begin
    shift_q <= shift_d;
  end

  // CONTROL STATE
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= TapTestLogicReset;
      ir_q           <= IrIdcode;
      busy_capture_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == TapTestLogicReset) begin
        ir_q <= IrIdcode;
      end else if (state_q == TapUpdateIr) begin
        ir_q <= shift_q[IrW-1:0];
      end
      if (state_q == TapCaptureDr && sel_regacc) begin
        busy_capture_q <= busy_i;
      end
    end
  end

  // TEST DATA OUT
  // Changes on the falling edge, half a cycle after the shift
  logic tdo_q;
  logic tdo_en_q;

  always_ff @(negedge tck_i) begin
    tdo_q <= shift_q[0];
  end

  always_ff @(negedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= state_q == TapShiftIr || state_q == TapShiftDr;
    end
  end

  assign tdo_o    = tdo_q & tdo_en_q;
  assign tdo_en_o = tdo_en_q;

  // REGISTER ACCESS
  // A scan that captured busy launches nothing, so software can tell from the
  // captured flags alone whether its request was taken.
  assign reset_o  = state_q == TapTestLogicReset;
  assign launch_o = state_q == TapUpdateDr && sel_regacc && !busy_capture_q;
  assign req_o    = shift_q;

  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT_CLK(LaunchIdle_A, tck_i, rst_ni, launch_o |-> !busy_i)
  `ABR_ASSERT_CLK(BusyNotDone_A, tck_i, rst_ni, busy_i |-> !done_i && !error_i)
  `ABR_ASSERT_CLK(ErrorDone_A, tck_i, rst_ni, error_i |-> done_i)
  `ABR_ASSERT_CLK(ResetIdle_A, tck_i, rst_ni, reset_o |=> !busy_i && !done_i)
  `ABR_ASSERT_CLK(StateKnown_A, tck_i, rst_ni, !$isunknown({state_q, ir_q, tdo_en_q}))
  /* verilator lint_on SYNCASYNCNET */

  // Controller
  // Five rising edges with tms_i high reach Test-Logic-Reset from any state.
`ifndef ABR_SYNTH
  localparam int unsigned ResetEdges = 5;
  localparam int unsigned EdgeCountW = $clog2(ResetEdges + 1);

  logic [EdgeCountW-1:0] tms_high_q;  // edges with tms_i high in a row, saturating

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tms_high_q <= '0;
    end else if (!tms_i) begin
      tms_high_q <= '0;
    end else if (tms_high_q != EdgeCountW'(ResetEdges)) begin
      tms_high_q <= tms_high_q + 1'b1;
    end
  end
`endif

  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT_CLK(FiveTmsReset_A, tck_i, rst_ni,
                  tms_high_q == EdgeCountW'(ResetEdges) |-> state_q == TapTestLogicReset)
  `ABR_ASSERT_CLK(ResetSelectsIdcode_A, tck_i, rst_ni,
                  state_q == TapTestLogicReset |=> ir_q == IrIdcode)
  `ABR_ASSERT_CLK(CaptureIrLoads_A, tck_i, rst_ni,
                  state_q == TapCaptureIr |=> shift_q[IrW-1:0] == IrCapture)
  `ABR_ASSERT_CLK(LaunchFromUpdateDr_A, tck_i, rst_ni,
                  launch_o |-> state_q == TapUpdateDr && ir_q == IrRegacc)
  `ABR_ASSERT_CLK(TdoLowWhenDisabled_A, tck_i, rst_ni, !tdo_en_o |-> !tdo_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
