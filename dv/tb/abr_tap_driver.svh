// TAP DRIVER
// TMS and TDI change on the falling edge of TCK, so the TAP samples them on
// the next rising edge. TDO changes on the falling edge and is sampled here on
// the rising edge. The driver follows the controller state itself and checks
// tdo_en_o and tdo_o against it at every edge it drives. A single process runs
// every operation, so the tasks that callers inline stay small.

typedef enum int {
  TapReset,
  TapIdle,
  TapSelectDr,
  TapCaptureDr,
  TapShiftDr,
  TapExit1Dr,
  TapPauseDr,
  TapExit2Dr,
  TapUpdateDr,
  TapSelectIr,
  TapCaptureIr,
  TapShiftIr,
  TapExit1Ir,
  TapPauseIr,
  TapExit2Ir,
  TapUpdateIr
} tap_state_e;

localparam int unsigned TapMaxBits = 128;
localparam int unsigned TapIrLen = 4;
localparam logic [3:0] TapIrCapture = 4'b0001;
localparam logic [3:0] TapIrIdcode = 4'b0001;
localparam logic [3:0] TapIrRegacc = 4'b0010;
localparam logic [3:0] TapIrBypass = 4'b1111;
localparam logic [31:0] TapIdcode = 32'h0AB1_5001;
localparam int unsigned TapRegaccLen = 45;
// The TAP leaves Test-Logic-Reset only at the third rising edge after trst_ni
localparam int unsigned TapTrstHold = 2;

tap_state_e tap_state = TapReset;
bit tap_known = 1'b0;  // tap_state follows the controller
int unsigned tap_hold = 0;
logic [3:0] tap_ir = TapIrIdcode;
longint unsigned tap_steps = 0;
bit tap_strict = 1'b1;  // an answer must be done after two idle cycles
event tap_launched;
longint unsigned tap_launch_cycle = 0;
longint unsigned tap_scans = 0;

function automatic tap_state_e tap_next(input tap_state_e state, input bit tms_value);
  case (state)
    TapReset:     return tms_value ? TapReset : TapIdle;
    TapIdle:      return tms_value ? TapSelectDr : TapIdle;
    TapSelectDr:  return tms_value ? TapSelectIr : TapCaptureDr;
    TapCaptureDr: return tms_value ? TapExit1Dr : TapShiftDr;
    TapShiftDr:   return tms_value ? TapExit1Dr : TapShiftDr;
    TapExit1Dr:   return tms_value ? TapUpdateDr : TapPauseDr;
    TapPauseDr:   return tms_value ? TapExit2Dr : TapPauseDr;
    TapExit2Dr:   return tms_value ? TapUpdateDr : TapShiftDr;
    TapUpdateDr:  return tms_value ? TapSelectDr : TapIdle;
    TapSelectIr:  return tms_value ? TapReset : TapCaptureIr;
    TapCaptureIr: return tms_value ? TapExit1Ir : TapShiftIr;
    TapShiftIr:   return tms_value ? TapExit1Ir : TapShiftIr;
    TapExit1Ir:   return tms_value ? TapUpdateIr : TapPauseIr;
    TapPauseIr:   return tms_value ? TapExit2Ir : TapPauseIr;
    TapExit2Ir:   return tms_value ? TapUpdateIr : TapShiftIr;
    default:      return tms_value ? TapSelectDr : TapIdle;
  endcase
endfunction

// A TAP that breaks the protocol ends the test after a few messages rather
// than at the watchdog
int unsigned tap_errors = 0;

function automatic void tap_error(input string msg);
  tap_errors++;
  if (tap_errors <= 4) tb_error(msg);
  if (tap_errors == 64) tb_fatal("64 TAP protocol errors");
endfunction

// One TCK cycle: drive at the falling edge, sample at the rising edge
task automatic tap_do_step(input bit tms_value, input bit tdi_value, output logic tdo_value);
  tap_state_e prior;
  @(negedge tck);
  tms = tms_value;
  tdi = tdi_value;
  @(posedge tck);
  tdo_value = tdo;
  tap_steps++;
  prior = tap_state;
  if (tap_known && trst_n) begin
    bit shifting;
    shifting = prior inside {TapShiftDr, TapShiftIr};
    if (tdo_en !== shifting)
      tap_error($sformatf("tdo_en_o is %b in TAP state %s", tdo_en, prior.name()));
    if (tdo_en === 1'b0 && tdo !== 1'b0)
      tap_error($sformatf("tdo_o is %b with tdo_en_o low in TAP state %s", tdo, prior.name()));
  end
  if (!trst_n) begin
    tap_state = TapReset;
  end else if (tap_hold != 0) begin
    tap_hold--;
    tap_state = TapReset;
  end else begin
    tap_state = tap_next(prior, tms_value);
  end
  if (tap_state == TapReset) tap_ir = TapIrIdcode;
  if (prior == TapUpdateDr && trst_n) begin
    tap_launch_cycle = cycle;
    ->tap_launched;
  end
endtask

// Shift len bits, first bit first, leaving the shift state on the last bit
task automatic tap_do_shift(input int unsigned len, input logic [TapMaxBits-1:0] data_in,
                            output logic [TapMaxBits-1:0] data_out);
  data_out = '0;
  for (int unsigned i = 0; i < len; i++) begin
    logic seen;
    tap_do_step(i == len - 1, data_in[i], seen);
    data_out[i] = seen;
  end
endtask

task automatic tap_do_idle();
  logic unused;
  if (!tap_known) begin
    for (int i = 0; i < 5; i++) tap_do_step(1'b1, 1'b0, unused);
    tap_state = TapReset;
    tap_known = 1'b1;
    tap_ir    = TapIrIdcode;
  end
  while (tap_state != TapIdle) begin
    bit tms_value;
    tms_value = tap_state inside {TapCaptureDr, TapExit1Dr, TapExit2Dr, TapCaptureIr, TapExit1Ir,
                                  TapExit2Ir, TapShiftDr, TapShiftIr, TapPauseDr, TapPauseIr};
    tap_do_step(tms_value, 1'b0, unused);
  end
endtask

// Instruction scan from Run-Test/Idle to Run-Test/Idle; the captured value
// must be the fixed pattern
task automatic tap_do_ir(input logic [3:0] ir, output logic [3:0] captured);
  logic                  unused;
  logic [TapMaxBits-1:0] out;
  tap_do_idle();
  tap_do_step(1'b1, 1'b0, unused);  // Select-DR-Scan
  tap_do_step(1'b1, 1'b0, unused);  // Select-IR-Scan
  tap_do_step(1'b0, 1'b0, unused);  // Capture-IR
  tap_do_step(1'b0, 1'b0, unused);  // Shift-IR
  tap_do_shift(TapIrLen, TapMaxBits'(ir), out);  // Exit1-IR
  tap_do_step(1'b1, 1'b0, unused);  // Update-IR
  tap_do_step(1'b0, 1'b0, unused);  // Run-Test/Idle
  captured = out[3:0];
  if (captured !== TapIrCapture)
    tap_error($sformatf("Capture-IR loaded %b, expected %b", captured, TapIrCapture));
  tap_ir = ir;
endtask

// Data scan entered from Run-Test/Idle, or from Update-DR on the shortest
// path; ends in Run-Test/Idle (0), Update-DR (1) or Pause-DR (2)
task automatic tap_do_dr(input int unsigned len, input logic [TapMaxBits-1:0] data_in,
                         output logic [TapMaxBits-1:0] data_out, input int stop);
  logic unused;
  if (tap_state != TapUpdateDr) tap_do_idle();
  tap_do_step(1'b1, 1'b0, unused);  // Select-DR-Scan
  tap_do_step(1'b0, 1'b0, unused);  // Capture-DR
  tap_do_step(1'b0, 1'b0, unused);  // Shift-DR
  tap_do_shift(len, data_in, data_out);  // Exit1-DR
  tap_scans++;
  tap_do_step(stop == 2 ? 1'b0 : 1'b1, 1'b0, unused);  // Pause-DR or Update-DR
  if (stop == 0) tap_do_step(1'b0, 1'b0, unused);  // Run-Test/Idle
endtask

// REGISTER ACCESS
typedef struct {
  bit          done;
  bit          error;
  bit          busy;
  logic [9:0]  zero;
  logic [31:0] rdata;
} tap_answer_t;

function automatic logic [TapMaxBits-1:0] tap_request(input bit write, input logic [11:0] addr,
                                                      input logic [31:0] wdata);
  return TapMaxBits'({wdata, addr, write});
endfunction

function automatic tap_answer_t tap_answer(input logic [TapMaxBits-1:0] captured);
  tap_answer_t answer;
  answer.done  = captured[0];
  answer.error = captured[1];
  answer.busy  = captured[2];
  answer.zero  = captured[12:3];
  answer.rdata = captured[44:13];
  return answer;
endfunction

function automatic string tap_answer_text(input tap_answer_t answer);
  return $sformatf(
      "done %0b error %0b busy %0b data 0x%08h",
      answer.done,
      answer.error,
      answer.busy,
      answer.rdata
  );
endfunction

// One REGACC scan that ends in Run-Test/Idle
task automatic tap_do_regacc(input logic [TapMaxBits-1:0] request, output tap_answer_t answer);
  logic [TapMaxBits-1:0] captured;
  logic [           3:0] ir_captured;
  if (!tap_known || tap_state != TapIdle || tap_ir != TapIrRegacc)
    tap_do_ir(TapIrRegacc, ir_captured);
  tap_do_dr(TapRegaccLen, request, captured, 0);
  answer = tap_answer(captured);
  if (answer.zero !== '0 || ^captured[44:0] === 1'bx)
    tap_error($sformatf("REGACC captured 0x%012h with bits 12:3 not zero or unknown", captured));
endtask

// Launch a request, repeating the scan while it captures busy
task automatic tap_do_launch(input logic [TapMaxBits-1:0] request, output tap_answer_t previous);
  int unsigned tries;
  tries = 0;
  forever begin
    tap_do_regacc(request, previous);
    if (!previous.busy) break;
    tries++;
    if (tries > 20) begin
      tb_error("REGACC stayed busy for 20 scans");
      break;
    end
  end
endtask

// Collect the answer of the access in flight: a second idle cycle, then a
// scan that launches a harmless read of ID
task automatic tap_do_collect(output tap_answer_t answer);
  int unsigned tries;
  logic        unused;
  tap_do_step(1'b0, 1'b0, unused);
  tries = 0;
  forever begin
    tap_do_regacc(tap_request(1'b0, RegId, 32'h0), answer);
    if (!answer.busy) break;
    if (tap_strict && tries == 0)
      tb_error("REGACC captured busy after two cycles in Run-Test/Idle");
    tries++;
    if (tries > 20) begin
      tb_error("REGACC stayed busy for 20 scans");
      break;
    end
  end
  if (!answer.done) tap_error($sformatf("REGACC answer without done: %s", tap_answer_text(answer)));
  if (answer.error && answer.rdata !== '0)
    tb_error($sformatf("REGACC error answer with data: %s", tap_answer_text(answer)));
endtask

// SERVER
typedef enum int {
  TapOpStep,
  TapOpIdle,
  TapOpIr,
  TapOpDr,
  TapOpRegacc,
  TapOpLaunch,
  TapOpCollect,
  TapOpAccess
} tap_op_e;

bit tap_pending = 1'b0;
tap_op_e tap_op;
bit tap_op_tms;
int unsigned tap_op_count;
int unsigned tap_op_len;
int tap_op_stop;
logic [TapMaxBits-1:0] tap_op_data;
logic [TapMaxBits-1:0] tap_rsp_data;
tap_answer_t tap_rsp_answer;

initial begin
  forever begin
    logic [3:0] ir_captured;
    wait (tap_pending);
    case (tap_op)
      TapOpStep: begin
        for (int unsigned i = 0; i < tap_op_count; i++) begin
          logic seen;
          tap_do_step(tap_op_tms, i < TapMaxBits ? tap_op_data[i%TapMaxBits] : 1'b0, seen);
          if (i < TapMaxBits) tap_rsp_data[i%TapMaxBits] = seen;
        end
      end
      TapOpIdle: tap_do_idle();
      TapOpIr: begin
        tap_do_ir(tap_op_data[3:0], ir_captured);
        tap_rsp_data = TapMaxBits'(ir_captured);
      end
      TapOpDr: tap_do_dr(tap_op_len, tap_op_data, tap_rsp_data, tap_op_stop);
      TapOpRegacc: tap_do_regacc(tap_op_data, tap_rsp_answer);
      TapOpLaunch: tap_do_launch(tap_op_data, tap_rsp_answer);
      TapOpCollect: tap_do_collect(tap_rsp_answer);
      default: begin
        tap_do_launch(tap_op_data, tap_rsp_answer);
        tap_do_collect(tap_rsp_answer);
        if (tap_op_data[0] && !tap_rsp_answer.error && tap_rsp_answer.rdata !== '0)
          tb_error(
              $sformatf(
              "REGACC write to 0x%03h answered data 0x%08h", tap_op_data[12:1], tap_rsp_answer.rdata
              ));
      end
    endcase
    tap_pending = 1'b0;
  end
end

task automatic tap_run(input tap_op_e op);
  tap_op      = op;
  tap_pending = 1'b1;
  wait (!tap_pending);
endtask

// CALLER TASKS
// tap_step(tms, tdi, tdo)          one TCK cycle
// tap_steps_tms(tms, count)        count cycles with TDI low
// tap_tms_reset()                  five cycles with TMS high
// tap_trst_now(cycles) / tap_trst() trst_ni pulse; tap_trst also spends the held edges
// tap_to_idle() / tap_idle(cycles)  reach Run-Test/Idle, stay there
// tap_ir_scan(ir, captured), tap_select(ir)
// tap_dr_shift(len, in, out, pause) scan to Update-DR (or Pause-DR)
// tap_dr_resume()                   Pause-DR to Update-DR
// tap_dr_leave()                    the edge that leaves Update-DR for Run-Test/Idle
// tap_dr_scan(len, in, out)         whole data scan
// tap_regacc_scan(request, answer)  one REGACC scan
// tap_launch(write, addr, data, previous), tap_collect(answer)
// tap_access / tap_write / tap_read  whole register access
task automatic tap_step(input bit tms_value, input bit tdi_value, output logic tdo_value);
  tap_op_tms   = tms_value;
  tap_op_count = 1;
  tap_op_data  = TapMaxBits'(tdi_value);
  tap_run(TapOpStep);
  tdo_value = tap_rsp_data[0];
endtask

task automatic tap_steps_tms(input bit tms_value, input int unsigned count);
  tap_op_tms   = tms_value;
  tap_op_count = count;
  tap_op_data  = '0;
  tap_run(TapOpStep);
endtask

task automatic tap_tms_reset();
  tap_steps_tms(1'b1, 5);
  tap_state = TapReset;
  tap_known = 1'b1;
  tap_ir    = TapIrIdcode;
endtask

// trst_ni low from now for tck_cycles falling edges, released a little after
// a falling edge; the held edges are left to the caller
task automatic tap_trst_now(input int unsigned tck_cycles = 2);
  trst_n = 1'b0;
  repeat (tck_cycles) @(negedge tck);
  #3;
  trst_n    = 1'b1;
  tap_state = TapReset;
  tap_known = 1'b1;
  tap_hold  = TapTrstHold;
  tap_ir    = TapIrIdcode;
endtask

task automatic tap_trst(input int unsigned tck_cycles = 2);
  @(negedge tck);
  #3;
  tap_trst_now(tck_cycles);
  tap_steps_tms(1'b1, TapTrstHold);
endtask

task automatic tap_to_idle();
  tap_run(TapOpIdle);
endtask

task automatic tap_idle(input int unsigned cycles);
  tap_to_idle();
  tap_steps_tms(1'b0, cycles);
endtask

task automatic tap_ir_scan(input logic [3:0] ir, output logic [3:0] captured);
  tap_op_data = TapMaxBits'(ir);
  tap_run(TapOpIr);
  captured = tap_rsp_data[3:0];
endtask

task automatic tap_select(input logic [3:0] ir);
  logic [3:0] captured;
  if (!tap_known || tap_state != TapIdle || tap_ir != ir) tap_ir_scan(ir, captured);
endtask

task automatic tap_dr_shift(input int unsigned len, input logic [TapMaxBits-1:0] data_in,
                            output logic [TapMaxBits-1:0] data_out, input bit pause = 1'b0);
  tap_op_len  = len;
  tap_op_data = data_in;
  tap_op_stop = pause ? 2 : 1;
  tap_run(TapOpDr);
  data_out = tap_rsp_data;
endtask

task automatic tap_dr_resume();
  tap_steps_tms(1'b1, 2);
endtask

task automatic tap_dr_leave();
  tap_steps_tms(1'b0, 1);
endtask

task automatic tap_dr_scan(input int unsigned len, input logic [TapMaxBits-1:0] data_in,
                           output logic [TapMaxBits-1:0] data_out);
  tap_op_len  = len;
  tap_op_data = data_in;
  tap_op_stop = 0;
  tap_run(TapOpDr);
  data_out = tap_rsp_data;
endtask

task automatic tap_regacc_scan(input logic [TapMaxBits-1:0] request, output tap_answer_t answer);
  tap_op_data = request;
  tap_run(TapOpRegacc);
  answer = tap_rsp_answer;
endtask

task automatic tap_launch(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output tap_answer_t previous);
  tap_op_data = tap_request(write, addr, wdata);
  tap_run(TapOpLaunch);
  previous = tap_rsp_answer;
endtask

task automatic tap_collect(output tap_answer_t answer);
  tap_run(TapOpCollect);
  answer = tap_rsp_answer;
endtask

task automatic tap_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err);
  tap_op_data = tap_request(write, addr, wdata);
  tap_run(TapOpAccess);
  rdata = tap_rsp_answer.rdata;
  err   = tap_rsp_answer.error;
endtask

task automatic tap_write(input logic [11:0] addr, input logic [31:0] data, output bit err);
  logic [31:0] unused;
  tap_access(1'b1, addr, data, unused, err);
endtask

task automatic tap_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
  tap_access(1'b0, addr, 32'h0, data, err);
endtask
