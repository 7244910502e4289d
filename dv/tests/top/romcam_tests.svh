// ROM signature and CAM tests, expected values from the C ROM and CAM model

// C MODEL
import "DPI-C" abr_rc_reset = function void rc_dpi_reset();
import "DPI-C" abr_rc_rom_load = function void rc_dpi_rom_load(
  input int              inst,
  input longint unsigned seed);
import "DPI-C" abr_rc_rom_word = function longint unsigned rc_dpi_rom_word(
  input int inst,
  input int addr);
import "DPI-C" abr_rc_rom_poke = function void rc_dpi_rom_poke(
  input int              inst,
  input int              addr,
  input longint unsigned data);
import "DPI-C" abr_rc_rom_signature = function longint unsigned rc_dpi_rom_signature(
  input int inst);
import "DPI-C" abr_rc_cam_fill = function void rc_dpi_cam_fill(
  input int inst,
  input int mode,
  input int seed);
import "DPI-C" abr_rc_cam_peek = function longint unsigned rc_dpi_cam_peek(
  input int inst,
  input int entry);
import "DPI-C" abr_rc_rom_expect = function longint unsigned rc_dpi_rom_expect(
  input int inst,
  input int addr);
import "DPI-C" abr_rc_cam_expect_search = function longint unsigned rc_dpi_cam_expect_search(
  input int              inst,
  input longint unsigned key);
import "DPI-C" abr_rc_fault_clear = function void rc_dpi_fault_clear(input int inst);
import "DPI-C" abr_rc_fault_add = function int rc_dpi_fault_add(
  input int inst,
  input int kind,
  input int where,
  input int other,
  input int value);
import "DPI-C" abr_rc_run_begin = function void rc_dpi_run_begin();
import "DPI-C" abr_rc_predict = function int rc_dpi_predict(
  input int en,
  input int stop_inst,
  input int stop_ops);
import "DPI-C" abr_rc_run_end = function void rc_dpi_run_end();
import "DPI-C" abr_rc_core_reset = function void rc_dpi_core_reset();
import "DPI-C" abr_rc_pred_status = function int rc_dpi_pred_status(input int inst);
import "DPI-C" abr_rc_pred_first = function void rc_dpi_pred_first(
  output int valid,
  output int inst,
  output int phase,
  output int elem,
  output int index,
  output int pos);
import "DPI-C" abr_rc_pred_count = function int rc_dpi_pred_count();
import "DPI-C" abr_rc_pred_sig = function void rc_dpi_pred_sig(
  output int              valid,
  output int              rom,
  output longint unsigned sig);
import "DPI-C" abr_rc_pred_ops = function int rc_dpi_pred_ops();
import "DPI-C" abr_rc_pred_op = function void rc_dpi_pred_op(
  input  int              index,
  output int              inst,
  output int              kind,
  output int              addr,
  output longint unsigned data,
  output int              valid);
import "DPI-C" abr_rc_trace_len = function int rc_dpi_trace_len();
import "DPI-C" abr_rc_trace_op = function void rc_dpi_trace_op(
  input  int              index,
  output int              inst,
  output int              kind,
  output int              addr,
  output longint unsigned data,
  output int              valid);
import "DPI-C" abr_rc_trace_result = function longint unsigned rc_dpi_trace_result(input int index);
import "DPI-C" abr_rc_trace_diff = function int rc_dpi_trace_diff();
import "DPI-C" abr_rc_trace_outside = function int rc_dpi_trace_outside(input int en);
import "DPI-C" abr_rc_trace_stop = function void rc_dpi_trace_stop(
  input  int en,
  output int stop_inst,
  output int stop_ops);
import "DPI-C" abr_rc_pred_cam = function longint unsigned rc_dpi_pred_cam(
  input int inst,
  input int entry);
import "DPI-C" abr_rc_pattern = function longint unsigned rc_dpi_pattern(input int entry);

// REGISTERS
localparam logic [11:0] RcRegEn = 12'h110;
localparam logic [11:0] RcRegStatus = 12'h114;
localparam logic [11:0] RcRegFirst = 12'h118;
localparam logic [11:0] RcRegCount = 12'h11C;
localparam logic [11:0] RcRegSig0 = 12'h120;
localparam logic [11:0] RcRegSig1 = 12'h124;
localparam int unsigned RcFeatureBit = 21;
localparam int unsigned RcStatusBusy = 16;
localparam int unsigned RcStatusSigValid = 24;
localparam int unsigned RcStatusSigRom = 25;

// SEQUENCES
localparam int RcAll = 'h3F;
localparam int RcRoms = 'h03;
localparam int RcCams = 'h3C;
localparam int unsigned RcRomOps = 2048;
localparam int unsigned RcCamOps = 1699;
// The last check of an instance is judged two cycles after its last operation
localparam int unsigned RcCheckLat = 2;
// First operation of each CAM phase, phase 1 to 6, and the end
localparam int unsigned RcPhaseStart[8] = '{0, 0, 640, 1280, 1393, 1506, 1634, 1699};
localparam longint unsigned RcValidBit = 64'h1_0000_0000_0000;

// The register block and the scheduler carry CMD.STOP to the unit in a few
// cycles, which the specification leaves open. A stop must take effect
// within this many cycles of its write.
localparam int unsigned RcStopSlack = 8;

// Group 12 rows of the group launch table, and the SRAM rows that a run
// beside it needs. An operation counts in the cycle in which it is presented
// to the array, and the monitors stamp it after the edge that carries it
// out, one cycle later.
localparam int unsigned RcStampLag = 1;
localparam int unsigned RcStartToDecision = 1;  // plus one for each group passed over
localparam int unsigned RcDecisionToOp = 2;
localparam int unsigned RcOpToNext = 3;
localparam int unsigned RcOpToFinish = 3;
localparam int unsigned RcFinishToIdle = 2;
localparam int unsigned RcFinishToIrq = 3;
localparam int unsigned RcSramDecisionToOp = 16;  // a test pass
localparam int unsigned RcSramOpToFinish = 8;  // plus the analysis
localparam int unsigned RcSramFinishToFree = 1;
localparam int unsigned RcCleanupOps = 64;
localparam logic [31:0] RcStatusResult = 32'h0001_3F3F;  // DONE, FAIL and BUSY

// Fault kinds of the C model
localparam int RcFaultRomFlip = 0;
localparam int RcFaultRomOutput = 1;
localparam int RcFaultRomAlias = 2;
localparam int RcFaultRomStale = 3;
localparam int RcFaultCamCell = 4;
localparam int RcFaultCamCmpMatch = 5;
localparam int RcFaultCamCmpMismatch = 6;
localparam int RcFaultCamLine0 = 7;
localparam int RcFaultCamLine1 = 8;
localparam int RcFaultCamShort = 9;
localparam int RcFaultCamValid = 10;
localparam int RcFaultCamWrite = 11;

// OPERATION MONITOR
// Every array access reaches the C model at a clock edge. The monitor stamps
// each with the cycle count after that edge and keeps the trace index of each
// instance's accesses.
longint unsigned rc_op_cycle[$];
int rc_inst_index[NumRcInsts][$];
bit rc_port_watch = 1'b0;  // functional outputs against every read and search
bit rc_single_watch = 1'b1;  // at most one access in a cycle
// The monitors start with the first run of a test. Before the first reset
// edge the arrays can see accesses from the random initial state.
bit rc_armed = 1'b0;
int unsigned rc_budget = 0;  // memories under test at once, 0 for no check
int unsigned rc_sram_active_q = 0;
longint unsigned rc_sram_first[NumMems];
longint unsigned rc_sram_last[NumMems];
longint unsigned rc_start_cycle = 0;
longint unsigned rc_ready_rise = 0;
longint unsigned rc_loaded_rise = 0;
logic rc_ready_q = 1'b0;
logic rc_loaded_q = 1'b0;
int unsigned rc_port_shown = 0;

// SRAM array accesses, from the C model's access counts and stamped as the
// ROM and CAM accesses are
bit rc_array_watch = 1'b0;
longint rc_array_count[NumMems];
longint unsigned rc_array_first[NumMems];
longint unsigned rc_array_last[NumMems];

always @(negedge clk) begin
  if (rc_array_watch) begin
    for (int m = 0; m < tb_mems; m++) begin
      longint count;
      count = abr_dpi_access_count(m);
      if (count != rc_array_count[m]) begin
        if (rc_array_first[m] == 0) rc_array_first[m] = cycle - RcStampLag;
        rc_array_last[m]  = cycle - RcStampLag;
        rc_array_count[m] = count;
      end
    end
  end
end

always @(posedge clk) begin
  rc_sram_active_q <= $countones(collar_active);
  for (int m = 0; m < tb_mems; m++) begin
    if (collar_active[m]) begin
      if (rc_sram_first[m] == 0) rc_sram_first[m] <= cycle;
      rc_sram_last[m] <= cycle;
    end
  end
  rc_ready_q  <= ready;
  rc_loaded_q <= repair_loaded;
  if (ready === 1'b1 && rc_ready_q !== 1'b1 && rc_ready_rise == 0) rc_ready_rise <= cycle;
  if (repair_loaded === 1'b1 && rc_loaded_q !== 1'b1 && rc_loaded_rise == 0)
    rc_loaded_rise <= cycle;
end

always @(negedge clk) begin
  int len, added;
  len   = rc_dpi_trace_len();
  added = len - rc_op_cycle.size();
  for (int k = rc_op_cycle.size(); k < len; k++) begin
    int inst, kind, addr, valid;
    longint unsigned data;
    rc_op_cycle.push_back(cycle);
    rc_dpi_trace_op(k, inst, kind, addr, data, valid);
    if (inst >= 0 && inst < NumRcInsts) rc_inst_index[inst].push_back(k);
    if (rc_port_watch) rc_port_check(k, inst, kind);
  end
  if (rc_armed && rc_single_watch && tb_monitor_mismatch(added > 1))
    tb_error($sformatf("%0d ROM and CAM accesses in one cycle", added));
  if (rc_armed && rc_budget != 0 && added != 0 && tb_monitor_mismatch(
          rc_sram_active_q + 1 > rc_budget
      ))
    tb_error(
        $sformatf(
        "group 12 under test beside %0d memories with a budget of %0d", rc_sram_active_q, rc_budget
        ));
end

// The functional outputs show what the macro returned, in the cycle after
function automatic void rc_port_check(input int index, input int inst, input int kind);
  logic [63:0] seen, want;
  if (kind == 0) seen = rc_fn_rom_rdata(inst);
  else if (kind == 3) seen = rc_fn_cam_match(inst);
  else return;
  want = rc_dpi_trace_result(index);
  if (tb_monitor_mismatch(seen !== want)) begin
    rc_port_shown++;
    if (rc_port_shown <= 5)
      tb_error($sformatf(
               "instance %0d %s output 0x%016h after access %0d, the macro returned 0x%016h",
               inst,
               kind == 0 ? "ROM read" : "match",
               seen,
               index,
               want
               ));
  end
endfunction

// HELPERS
function automatic string rc_inst_name(input int inst);
  return inst < NumRoms ? $sformatf("ROM %0d", inst) : $sformatf("CAM %0d", inst);
endfunction

function automatic int unsigned rc_len(input int inst);
  return inst < NumRoms ? RcRomOps : RcCamOps;
endfunction

function automatic int rc_ops_of(input int inst);
  return rc_inst_index[inst].size();
endfunction

// Cycle stamp of an instance's n-th access
function automatic longint unsigned rc_cycle_of(input int inst, input int n);
  if (n < 0 || n >= rc_inst_index[inst].size()) return 0;
  return rc_op_cycle[rc_inst_index[inst][n]];
endfunction

function automatic void rc_fault(input int inst, input int kind, input int where, input int other,
                                 input int value);
  if (rc_dpi_fault_add(inst, kind, where, other, value) != 0)
    tb_error($sformatf(
             "fault injection refused: instance %0d kind %0d at %0d, %0d, value %0d",
             inst,
             kind,
             where,
             other,
             value
             ));
endfunction

// A run about to start: the model snapshots the arrays, the monitor restarts
function automatic void rc_begin();
  rc_armed = 1'b1;
  rc_dpi_run_begin();
  rc_op_cycle.delete();
  foreach (rc_inst_index[i]) rc_inst_index[i].delete();
  for (int m = 0; m < NumMems; m++) begin
    rc_sram_first[m]  = 0;
    rc_sram_last[m]   = 0;
    rc_array_first[m] = 0;
    rc_array_last[m]  = 0;
    rc_array_count[m] = abr_dpi_access_count(m);
  end
endfunction

// Fresh state: the model's default arrays, no fault, the home node quiesced
task automatic rc_setup();
  rc_dpi_reset();
  repair_clear_faults();
  rc_begin();
  wait_loaded();
  quiesce(1'b1);
endtask

// EXPECTED REGISTERS
function automatic logic [31:0] rc_want_status();
  logic [31:0] want;
  int valid, rom;
  longint unsigned sig;
  want = '0;
  for (int i = 0; i < NumRcInsts; i++) begin
    int status;
    status    = rc_dpi_pred_status(i);
    want[i]   = status != 0;
    want[8+i] = status == 2;
  end
  rc_dpi_pred_sig(valid, rom, sig);
  want[RcStatusSigValid] = valid != 0;
  want[RcStatusSigRom]   = valid != 0 && rom == 1;
  return want;
endfunction

function automatic logic [31:0] rc_want_first();
  int valid, inst, phase, elem, index, pos;
  rc_dpi_pred_first(valid, inst, phase, elem, index, pos);
  if (valid == 0) return '0;
  return (32'h1 << 31) | (32'(pos) << 24) | (32'(index) << 16) | (32'(elem) << 8) |
      (32'(phase) << 4) | 32'(inst);
endfunction

function automatic logic [63:0] rc_want_sig();
  int valid, rom;
  longint unsigned sig;
  rc_dpi_pred_sig(valid, rom, sig);
  return valid != 0 ? sig : '0;
endfunction

// Every RC_* register against the last prediction, the run over
task automatic rc_check_regs(input string what, input bit busy = 1'b0);
  logic [31:0] want_status;
  logic [63:0] want_sig;
  want_status               = rc_want_status();
  want_status[RcStatusBusy] = busy;
  want_sig                  = rc_want_sig();
  reg_expect(RcRegStatus, want_status, 32'hFFFF_FFFF, {what, ": RC_STATUS"});
  reg_expect(RcRegFirst, rc_want_first(), 32'hFFFF_FFFF, {what, ": RC_FIRST"});
  reg_expect(RcRegCount, 32'(rc_dpi_pred_count()), 32'hFFFF_FFFF, {what, ": RC_COUNT"});
  reg_expect(RcRegSig0, want_sig[31:0], 32'hFFFF_FFFF, {what, ": RC_SIG0"});
  reg_expect(RcRegSig1, want_sig[63:32], 32'hFFFF_FFFF, {what, ": RC_SIG1"});
endtask

// Every register of the section reads zero
task automatic rc_expect_zero(input string what, input bit with_en = 1'b1);
  if (with_en) reg_expect(RcRegEn, '0, 32'hFFFF_FFFF, {what, ": RC_EN"});
  reg_expect(RcRegStatus, '0, 32'hFFFF_FFFF, {what, ": RC_STATUS"});
  reg_expect(RcRegFirst, '0, 32'hFFFF_FFFF, {what, ": RC_FIRST"});
  reg_expect(RcRegCount, '0, 32'hFFFF_FFFF, {what, ": RC_COUNT"});
  reg_expect(RcRegSig0, '0, 32'hFFFF_FFFF, {what, ": RC_SIG0"});
  reg_expect(RcRegSig1, '0, 32'hFFFF_FFFF, {what, ": RC_SIG1"});
endtask

function automatic string rc_op_text(input int inst, input int kind, input int addr,
                                     input longint unsigned data, input int valid);
  string names[4] = '{"read", "write", "read", "search"};
  if (inst < 0) return "nothing";
  if (kind == 0) return $sformatf("ROM %0d read of 0x%03h", inst, addr);
  if (kind == 3) return $sformatf("CAM %0d search of 0x%012h", inst, data);
  if (kind == 1)
    return $sformatf("CAM %0d write of entry %0d, 0x%012h valid %0d", inst, addr, data, valid);
  return $sformatf("CAM %0d %s of entry %0d", inst, names[kind], addr);
endfunction

// The run's accesses against the prediction, operation by operation
function automatic void rc_check_trace(input int en, input string what);
  int diff;
  diff = rc_dpi_trace_diff();
  if (tb_mismatch(diff != -1)) begin
    int inst, kind, addr, valid, seen_index, count;
    longint unsigned data;
    string want_text, seen_text;
    rc_dpi_pred_op(diff, inst, kind, addr, data, valid);
    want_text  = rc_op_text(inst, kind, addr, data, valid);
    // the diff-th access of the run's instances in the trace
    seen_index = -1;
    count      = 0;
    for (int k = 0; k < rc_op_cycle.size(); k++) begin
      rc_dpi_trace_op(k, inst, kind, addr, data, valid);
      if (!en[inst]) continue;
      if (count == diff) begin
        seen_index = k;
        break;
      end
      count++;
    end
    if (seen_index >= 0) begin
      rc_dpi_trace_op(seen_index, inst, kind, addr, data, valid);
      seen_text = $sformatf("%s in cycle %0d", rc_op_text(inst, kind, addr, data, valid),
                            rc_op_cycle[seen_index]);
    end else begin
      seen_text = "no access";
    end
    tb_error($sformatf(
             "%s: access %0d of group 12 is %s, the C model predicts %s (%0d accesses, %0d predicted)",
             what,
             diff,
             seen_text,
             want_text,
             count + (seen_index >= 0 ? 1 : 0),
             rc_dpi_pred_ops()
             ));
  end
endfunction

// No idle cycle between an instance's operations, its stop clean-up aside
function automatic void rc_check_pacing(input int inst, input int ops, input string what);
  int              gaps;
  longint unsigned first;
  if (ops <= 1 || rc_ops_of(inst) < ops) return;
  gaps  = 0;
  first = rc_cycle_of(inst, 0);
  for (int n = 1; n < ops; n++) if (rc_cycle_of(inst, n) != rc_cycle_of(inst, n - 1) + 1) gaps++;
  tb_check(gaps == 0, $sformatf(
           "%s: %s issued %0d operations with %0d gaps, cycles %0d to %0d",
           what,
           rc_inst_name(
               inst
           ),
           ops,
           gaps,
           first,
           rc_cycle_of(
               inst, ops - 1
           )
           ));
endfunction

// The run that has just ended against the model: its stop point read back
// from the trace, the trace, the pacing and the registers. stop_cycle is the
// cycle of a CMD.STOP write, 0 for none.
task automatic rc_check_run(input int en, input string what, input longint unsigned stop_cycle,
                            output int stop_inst, output int stop_ops);
  rc_dpi_trace_stop(en, stop_inst, stop_ops);
  if (stop_cycle == 0)
    tb_check(stop_inst == -1, $sformatf(
             "%s: the accesses end in %s after %0d operations, a whole group expected",
             what,
             stop_inst >= 0 ? rc_inst_name(
                 stop_inst
             ) : "",
             stop_ops
             ));
  if (rc_dpi_predict(en, stop_inst, stop_ops) < 0) begin
    tb_error(
        $sformatf(
        "%s: the C model refuses enable 0x%02h stop %0d after %0d", what, en, stop_inst, stop_ops));
    return;
  end
  rc_check_trace(en, what);
  for (int i = 0; i < NumRcInsts; i++) begin
    if (!en[i]) continue;
    rc_check_pacing(i, i == stop_inst ? stop_ops : int'(rc_len(i)), what);
  end

  // A stop takes effect at the next check boundary
  if (stop_cycle != 0 && stop_inst >= 0 && stop_ops > 0)
    tb_check(rc_cycle_of(stop_inst, stop_ops - 1) <= stop_cycle + RcStopSlack, $sformatf(
             "%s: CMD.STOP written in cycle %0d, %s issued its operation %0d in cycle %0d",
             what,
             stop_cycle,
             rc_inst_name(
                 stop_inst
             ),
             stop_ops - 1,
             rc_cycle_of(
                 stop_inst, stop_ops - 1
             )
             ));
  // The CAMs of the run hold what the model's replay left
  for (int i = NumRoms; i < NumRcInsts; i++) begin
    int differ;
    if (!en[i]) continue;
    differ = 0;
    for (int e = 0; e < abr_romcam_pkg::CamEntries; e++)
    if (rc_dpi_cam_peek(i, e) != rc_dpi_pred_cam(i, e)) differ++;
    tb_check(differ == 0, $sformatf(
             "%s: %0d entries of CAM %0d differ from the model's replay", what, differ, i));
  end
  rc_check_regs(what);
  rc_dpi_run_end();
endtask

// SRAM memories of a fault-free test-only run all pass
task automatic rc_check_srams(input logic [NumMems-1:0] mems, input string what);
  logic [NumMems-1:0] done, fail;
  run_summary(done, fail);
  tb_check(done == mems && fail == '0, $sformatf(
           "%s: DONE 0x%012h FAIL 0x%012h, 0x%012h passing expected", what, done, fail, mems));
endtask

// A run of CMD.START with MEM_EN mems and RC_EN en
task automatic rc_launch(input int en, input logic [NumMems-1:0] mems, input int unsigned budget,
                         input string what);
  bit err;
  rc_begin();
  run_setup(ModeTest, 1, budget, AlgoMarchCm, mems);
  reg_write(RcRegEn, 32'(en));
  reg_write(RegIrqStatus, 32'h1);
  apb_write(RegCmd, 32'h1, err);
  rc_start_cycle = apb_rsp_cycle;
  if (err) tb_fatal({what, ": CMD.START refused"});
endtask

task automatic rc_run(input int en, input logic [NumMems-1:0] mems, input int unsigned budget,
                      input string what);
  int stop_inst, stop_ops;
  rc_launch(en, mems, budget, what);
  run_wait(1_000_000);
  rc_check_run(en, what, 0, stop_inst, stop_ops);
  if (mems != '0) rc_check_srams(mems, what);
endtask

// Wait until an instance has issued ops operations, then write CMD.STOP
task automatic rc_stop_at(input int inst, input int unsigned ops, input string what,
                          output longint unsigned stop_cycle);
  longint unsigned start;
  bit              err;
  start = cycle;
  while (rc_ops_of(
      inst
  ) < ops) begin
    @(negedge clk);
    if (cycle - start > 400_000) begin
      tb_fatal($sformatf("%s: %s never reached operation %0d", what, rc_inst_name(inst), ops));
      break;
    end
  end
  apb_write(RegCmd, 32'h2, err);
  stop_cycle = apb_rsp_cycle;
  tb_check(!err, {what, ": CMD.STOP refused during group 12"});
endtask

task automatic rc_wait_ops(input int inst, input int unsigned ops, input string what);
  longint unsigned start;
  start = cycle;
  while (rc_ops_of(
      inst
  ) < ops) begin
    @(negedge clk);
    if (cycle - start > 400_000) begin
      tb_fatal($sformatf("%s: %s never reached operation %0d", what, rc_inst_name(inst), ops));
      break;
    end
  end
endtask

// A run of CMD.START with the settings as they stand
task automatic rc_restart(input string what);
  bit err;
  rc_begin();
  reg_write(RegIrqStatus, 32'h1);
  apb_write(RegCmd, 32'h1, err);
  rc_start_cycle = apb_rsp_cycle;
  if (err) tb_fatal({what, ": CMD.START refused"});
endtask

// LAUNCH FIGURES
// Cycle in which an instance's n-th access was presented to its array
function automatic longint unsigned rc_op_at(input int inst, input int n);
  if (n < 0 || n >= rc_ops_of(inst)) return 0;
  return rc_cycle_of(inst, n) - RcStampLag;
endfunction

// Launch decision of group 12 when no SRAM group of the run waits: every
// SRAM group, launched or passed over, takes one decision cycle
function automatic longint unsigned rc_decision_at(input longint unsigned start_access);
  return start_access + 1 + RcStartToDecision + NumGroups;
endfunction

// Group 12 by the launch figures from its decision, every instance whole
typedef struct {
  longint unsigned decision;
  longint unsigned first[NumRcInsts];
  longint unsigned last[NumRcInsts];
  int              final_inst;
  longint unsigned finish;
} rc_plan_t;

function automatic rc_plan_t rc_plan(input int en, input longint unsigned decision);
  rc_plan_t        plan;
  longint unsigned at;
  plan.decision   = decision;
  plan.final_inst = -1;
  at              = decision + RcDecisionToOp;
  for (int i = 0; i < NumRcInsts; i++) begin
    plan.first[i] = 0;
    plan.last[i]  = 0;
    if (!en[i]) continue;
    plan.first[i]   = at;
    plan.last[i]    = at + rc_len(i) - 1;
    at              = plan.last[i] + RcOpToNext;
    plan.final_inst = i;
  end
  plan.finish = plan.final_inst >= 0 ? plan.last[plan.final_inst] + RcOpToFinish : 0;
  return plan;
endfunction

// DONE and FAIL of the instances of en up to upto from the last prediction,
// with BUSY
function automatic logic [31:0] rc_status_through(input int en, input int upto, input bit busy);
  logic [31:0] want;
  want = '0;
  for (int i = 0; i <= upto && i < NumRcInsts; i++) begin
    int status;
    if (!en[i]) continue;
    status    = rc_dpi_pred_status(i);
    want[i]   = status != 0;
    want[8+i] = status == 2;
  end
  want[RcStatusBusy] = busy;
  return want;
endfunction

// Register reads placed in given cycles. The bench's APB driver opens the
// setup phase at the edge after a request, so a request made in cycle t - 2
// is read in the access phase of cycle t, and reads are at least three
// cycles apart.
typedef struct {
  longint unsigned at;
  logic [11:0]     addr;
  logic [31:0]     mask;
  logic [31:0]     want;
  string           what;
} rc_probe_t;

rc_probe_t rc_probes[$];

function automatic void rc_probe(input longint unsigned at, input logic [11:0] addr,
                                 input logic [31:0] mask, input logic [31:0] want,
                                 input string what);
  rc_probe_t probe;
  probe.at   = at;
  probe.addr = addr;
  probe.mask = mask;
  probe.want = want;
  probe.what = what;
  for (int i = 0; i < rc_probes.size(); i++) begin
    if (rc_probes[i].at > at) begin
      rc_probes.insert(i, probe);
      return;
    end
  end
  rc_probes.push_back(probe);
endfunction

task automatic rc_probe_reads(input string what);
  foreach (rc_probes[i]) begin
    logic      [31:0] data;
    rc_probe_t        probe;
    bit               on_time;
    probe = rc_probes[i];
    reg_read_at(probe.addr, probe.at, data, on_time);
    if (!on_time) tb_error($sformatf("%s: %s, no read in cycle %0d", what, probe.what, probe.at));
    else if (tb_mismatch((data & probe.mask) !== (probe.want & probe.mask)))
      tb_error($sformatf(
               "%s: %s, register 0x%03h read 0x%08h in cycle %0d, expected 0x%08h (mask 0x%08h)",
               what,
               probe.what,
               probe.addr,
               data,
               probe.at,
               probe.want,
               probe.mask
               ));
  end
  rc_probes.delete();
endtask

// FUNCTIONAL CHECKS
// Expected values from the C model's arrays as they stand before the access
task automatic rc_check_rom_read(input int inst, input int addr, input string what);
  logic [63:0] want, seen;
  want = rc_dpi_rom_expect(inst, addr);
  rc_fn_rom_read(inst, addr, seen);
  if (tb_mismatch(seen !== want))
    tb_error($sformatf(
             "%s: ROM %0d port read of 0x%03h gave 0x%016h, the model 0x%016h",
             what,
             inst,
             addr,
             seen,
             want
             ));
endtask

task automatic rc_check_search(input int inst, input logic [47:0] key, input string what,
                               output logic [63:0] seen);
  logic [63:0] want;
  want = rc_dpi_cam_expect_search(inst, key);
  rc_fn_cam_search(inst, key, seen);
  if (tb_mismatch(seen !== want))
    tb_error($sformatf(
             "%s: CAM %0d port search of 0x%012h gave 0x%016h, the model 0x%016h",
             what,
             inst,
             key,
             seen,
             want
             ));
endtask

// Every entry of a CAM invalid: the model's array state, and no match at the
// port for the backgrounds and patterns the sequence used
task automatic rc_check_invalid(input int inst, input string what);
  logic [47:0] keys          [$];
  int          valid_entries;
  int          matched;
  valid_entries = 0;
  for (int e = 0; e < abr_romcam_pkg::CamEntries; e++)
    if ((rc_dpi_cam_peek(inst, e) & RcValidBit) != 0) valid_entries++;
  tb_check(valid_entries == 0, $sformatf(
           "%s: CAM %0d holds %0d valid entries in the model", what, inst, valid_entries));
  keys = '{48'h0, 48'hFFFF_FFFF_FFFF, 48'hAAAA_AAAA_AAAA, 48'h5555_5555_5555};
  for (int e = 0; e < abr_romcam_pkg::CamEntries; e++) keys.push_back(48'(rc_dpi_pattern(e)));
  matched = 0;
  foreach (keys[k]) begin
    logic [63:0] seen;
    rc_check_search(inst, keys[k], what, seen);
    if (seen != 0) matched++;
  end
  tb_check(matched == 0, $sformatf(
           "%s: %0d of %0d searches of CAM %0d matched an entry", what, matched, keys.size(), inst
           ));
endtask

// TESTS

// Every instance fault-free, then runs of a few instances and of none
task automatic romcam_rom_pass();
  int stop_inst, stop_ops;
  rc_setup();
  rc_expect_zero("after reset");
  rc_run(RcAll, '0, 8, "fault-free run of all six");
  reg_expect(RcRegEn, 32'(RcAll), 32'hFFFF_FFFF, "RC_EN after the run");
  tb_check(rc_dpi_trace_outside(RcAll) == 0, "accesses outside group 12");
  rc_run('h21, '0, 8, "ROM 0 and CAM 5");
  rc_run('h12, '0, 8, "ROM 1 and CAM 4");

  // A run with nothing enabled clears the status and tests nothing
  rc_launch(0, '0, 8, "nothing enabled");
  run_wait(50_000);
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "nothing enabled: %0d ROM and CAM accesses", rc_dpi_trace_len()));
  rc_check_run(0, "nothing enabled", 0, stop_inst, stop_ops);
  quiesce(1'b0);
endtask

// Each ROM fault kind in each ROM, at both ends of the address and bit ranges
task automatic romcam_rom_faults();
  int cases[][5] = '{
      '{0, RcFaultRomFlip, 0, 0, 0},
      '{1, RcFaultRomFlip, 1023, 63, 0},
      '{1, RcFaultRomOutput, 0, 0, 1},
      '{0, RcFaultRomOutput, 0, 63, 0},
      '{0, RcFaultRomAlias, 0, 1023, 0},
      '{1, RcFaultRomAlias, 1023, 0, 0},
      '{1, RcFaultRomStale, 0, 0, 0},
      '{0, RcFaultRomStale, 1023, 0, 0},
      '{0, RcFaultRomStale, 512, 0, 0}
  };
  logic [63:0] other_sig;
  rc_setup();
  foreach (cases[c]) begin
    string what;
    what = $sformatf(
        "%s fault kind %0d at %0d, %0d",
        rc_inst_name(
            cases[c][0]
        ),
        cases[c][1],
        cases[c][2],
        cases[c][3]
    );
    rc_dpi_fault_clear(-1);
    rc_fault(cases[c][0], cases[c][1], cases[c][2], cases[c][3], cases[c][4]);
    rc_run(RcRoms, '0, 8, what);
    tb_check(rc_dpi_pred_status(cases[c][0]) == 2, {what, ": the C model misses the fault"});
  end

  // A changed image fails against RomSignature, and its signature stays
  // readable for a check against the new image
  rc_dpi_fault_clear(-1);
  rc_dpi_rom_load(0, 64'h0123_4567_89AB_CDEF);
  rc_run('h01, '0, 8, "ROM 0 with another image");
  other_sig = rc_dpi_rom_signature(0);
  reg_expect(RcRegSig0, other_sig[31:0], 32'hFFFF_FFFF, "signature of the other image, low half");
  reg_expect(RcRegSig1, other_sig[63:32], 32'hFFFF_FFFF, "signature of the other image, high half");
  quiesce(1'b0);
endtask

// Each CAM fault kind in each CAM, indices and positions at both ends, and a
// count that saturates
task automatic romcam_cam_faults();
  int cases[][5] = '{
      '{2, RcFaultCamCell, 0, 0, 1},
      '{3, RcFaultCamCell, 63, 47, 0},
      '{4, RcFaultCamCmpMatch, 63, 47, 0},
      '{5, RcFaultCamCmpMatch, 0, 0, 0},
      '{2, RcFaultCamCmpMismatch, 31, 20, 0},
      '{3, RcFaultCamLine0, 63, 0, 0},
      '{4, RcFaultCamLine1, 0, 0, 1},
      '{5, RcFaultCamLine1, 63, 0, 1},
      '{2, RcFaultCamShort, 62, 63, 0},
      '{3, RcFaultCamShort, 0, 1, 0},
      '{4, RcFaultCamValid, 63, 0, 0},
      '{5, RcFaultCamValid, 0, 0, 1},
      '{2, RcFaultCamWrite, 0, 63, 0},
      '{5, RcFaultCamWrite, 40, 41, 0}
  };
  rc_setup();
  foreach (cases[c]) begin
    string what;
    what = $sformatf(
        "%s fault kind %0d at %0d, %0d",
        rc_inst_name(
            cases[c][0]
        ),
        cases[c][1],
        cases[c][2],
        cases[c][3]
    );
    rc_dpi_fault_clear(-1);
    rc_fault(cases[c][0], cases[c][1], cases[c][2], cases[c][3], cases[c][4]);
    rc_run(RcCams, '0, 8, what);
    tb_check(rc_dpi_pred_status(cases[c][0]) == 2, {what, ": the C model misses the fault"});
  end

  // Bit 0 stuck at 1 in every entry of one CAM fails over 255 checks
  rc_dpi_fault_clear(-1);
  for (int e = 0; e < 64; e++) rc_fault(4, RcFaultCamCell, e, 0, 1);
  rc_run('h10, '0, 8, "CAM 4 with bit 0 stuck at 1 in every entry");
  tb_check(rc_dpi_pred_count() == 255, "test premise: the count does not saturate");
  quiesce(1'b0);
endtask

// Failures in several instances: RC_FIRST keeps the first in test order
task automatic romcam_first_over_instances();
  rc_setup();
  rc_fault(1, RcFaultRomFlip, 300, 17, 0);
  rc_fault(3, RcFaultCamLine0, 5, 0, 0);
  rc_fault(5, RcFaultCamCell, 60, 30, 1);
  rc_run(RcAll, '0, 8, "failures in ROM 1, CAM 3 and CAM 5");
  rc_run(RcCams, '0, 8, "failures in CAM 3 and CAM 5");
  rc_run('h21, '0, 8, "ROM 0 passing before CAM 5 failing");
  quiesce(1'b0);
endtask

// Functional ports: not under test, in reset, under test, and held after
task automatic romcam_functional();
  logic [63:0] seen;
  int stop_inst, stop_ops;
  int functional;
  rc_setup();
  rc_fault(1, RcFaultRomStale, 9, 0, 0);
  rc_fault(3, RcFaultCamLine1, 33, 0, 1);
  // Functional accesses share cycles with each other and with the test
  rc_single_watch = 1'b0;

  // Not under test, against the macro
  for (int n = 0; n < 40; n++) rc_check_rom_read(n % 2, $urandom_range(1023), "idle port");
  rc_check_rom_read(1, 8, "before the stale address");
  rc_check_rom_read(1, 9, "stale address");
  rc_check_rom_read(0, 1023, "last address");
  for (int k = 2; k < 6; k++) begin
    rc_fn_cam_write(k, 7, 48'h1234_5678_9ABC, 1'b1);
    rc_check_search(k, 48'h1234_5678_9ABC, "search after a write", seen);
    tb_check(seen[7] === 1'b1, $sformatf("CAM %0d entry 7 written at the port not matched", k));
    rc_fn_cam_write(k, 7, 48'h1234_5678_9ABC, 1'b0);
    rc_check_search(k, 48'h1234_5678_9ABC, "search after an invalid write", seen);
  end

  // A write and a search in the same cycle: the search sees the old entry
  rc_fn_cam_write_search(2, 9, 48'hCAFE_0000_0009, 1'b1, 48'hCAFE_0000_0009, seen);
  tb_check(seen[9] === 1'b0, "a search saw a write of the same cycle");
  rc_check_search(2, 48'hCAFE_0000_0009, "search in the cycle after the write", seen);
  tb_check(seen[9] === 1'b1, "a search missed the write of the cycle before");

  // In core reset the ports reach the macros
  fork
    tb_reset(40);
    begin
      tb_idle(4);
      rc_check_rom_read(0, 77, "core reset");
      rc_fn_cam_write(4, 12, 48'h0000_0BAD_F00D, 1'b1);
      rc_check_search(4, 48'h0000_0BAD_F00D, "core reset", seen);
      tb_check(seen[12] === 1'b1, "CAM 4 write in core reset not seen");
    end
  join
  rc_dpi_core_reset();
  wait_loaded();
  quiesce(1'b1);

  // Under test: the outputs follow the test, functional inputs are lost
  rc_port_watch = 1'b1;
  rc_launch('h0A, '0, 8, "ROM 1 and CAM 3 under test");
  functional = 0;
  rc_wait_ops(1, 100, "ROM 1 under test");
  for (int n = 0; n < 20; n++) begin
    rc_fn_rom_read(1, 5, seen);
    rc_fn_rom_read(0, n, seen);
    functional++;
  end
  tb_check(rc_ops_of(1) < int'(RcRomOps), "test premise: ROM 1 ended before the port reads");
  rc_wait_ops(3, 1400, "CAM 3 under test");
  for (int n = 0; n < 10; n++) begin
    rc_fn_cam_write(3, n, 48'hFFFF_0000_FFFF, 1'b1);
    rc_fn_cam_search(3, 48'hFFFF_0000_FFFF, seen);
    rc_fn_cam_search(2, 48'h0, seen);
    functional++;
  end
  tb_check(rc_ops_of(3) < int'(RcCamOps), "test premise: CAM 3 ended before the port accesses");
  run_wait(200_000);
  rc_port_watch = 1'b0;
  tb_check(rc_dpi_trace_outside('h0A) == functional, $sformatf(
           "%0d accesses to ROM 0 and CAM 2 during the run, %0d made",
           rc_dpi_trace_outside(
               'h0A
           ),
           functional
           ));
  rc_check_run('h0A, "functional accesses during the run", 0, stop_inst, stop_ops);

  // The outputs hold the test's last read and match vector
  tb_idle(10);
  seen = rc_fn_rom_rdata(1);
  tb_check(seen === rc_dpi_rom_word(1, 0), $sformatf(
           "ROM 1 output 0x%016h after its test, the word at address 0 expected", seen));
  seen = rc_fn_cam_match(3);
  tb_check(seen === 64'h1 << 33, $sformatf(
           "CAM 3 match 0x%016h after its test, line 33 stuck at 1 expected", seen));
  quiesce(1'b0);
endtask

// Group 12 alone, ROMs then CAMs, at budgets 1 and 8
task automatic romcam_group_alone();
  int unsigned budgets[2] = '{1, 8};
  rc_setup();
  rc_fault(0, RcFaultRomOutput, 0, 12, 1);
  rc_fault(4, RcFaultCamShort, 10, 11, 0);
  foreach (budgets[b]) begin
    int unsigned budget;
    budget    = budgets[b];
    rc_budget = budget;
    rc_run(RcRoms, '0, budget, $sformatf("ROMs alone at budget %0d", budget));
    rc_run(RcCams, '0, budget, $sformatf("CAMs alone at budget %0d", budget));
    rc_run(RcAll, '0, budget, $sformatf("all six alone at budget %0d", budget));
  end
  rc_budget = 0;
  quiesce(1'b0);
endtask

// Group 12 beside SRAM groups: launched after them, charged one memory
task automatic romcam_budget();
  int unsigned budgets[4] = '{1, 4, 5, 8};
  logic [NumMems-1:0] dbuf, trk;
  dbuf = repair_group_mask(8);
  trk  = repair_group_mask(10);
  rc_setup();
  rc_fault(5, RcFaultCamCmpMatch, 3, 3, 0);
  rc_array_watch = 1'b1;
  foreach (budgets[b]) begin
    int unsigned        budget;
    string              what;
    logic        [31:0] data;
    logic        [31:0] analysis_cycles;
    longint unsigned dbuf_last, trk_last, rc_first, trk_array_last, want;
    bit busy_then_running;
    int stop_inst, stop_ops;
    budget    = budgets[b];
    what      = $sformatf("budget %0d", budget);
    rc_budget = budget;
    rc_launch(RcAll, b < 3 ? trk : (dbuf | trk), budget, what);

    // Poll RC_STATUS.BUSY, then the state of memory 40 after it
    busy_then_running = 1'b0;
    reg_write(RegMemSel, 32'd40);
    for (int n = 0; n < 20000; n++) begin
      reg_read(RcRegStatus, data);
      if (data[RcStatusBusy]) begin
        logic [31:0] state;
        reg_read(RegMemStatus, state);
        if (state[2:0] == 3'd7) busy_then_running = 1'b1;
      end
      reg_read(RegIrqStatus, data);
      if (data[IrqDone]) break;
    end
    run_wait(1_000_000);
    rc_check_run(RcAll, what, 0, stop_inst, stop_ops);
    rc_check_srams(b < 3 ? trk : (dbuf | trk), what);

    dbuf_last = 0;
    trk_last  = 0;
    for (int m = 0; m < 4; m++) begin
      if (rc_sram_last[32+m] > dbuf_last) dbuf_last = rc_sram_last[32+m];
      if (rc_sram_last[40+m] > trk_last) trk_last = rc_sram_last[40+m];
    end
    rc_first = rc_cycle_of(0, 0);
    $display("%s: trackers tested up to cycle %0d, data buffers up to %0d, group 12 from %0d",
             what, trk_last, dbuf_last, rc_first);

    // With the trackers alone, group 12 is launched in its decision cycle
    // when a memory is left over, and in the cycle after their finish when
    // none is. ANALYSIS_CYCLES holds only the longer analysis of two groups,
    // so the run with the data buffers is checked by order alone.
    reg_read(RegAnalysisCycles, analysis_cycles);
    trk_array_last = 0;
    for (int m = 40; m < 44; m++)
    if (rc_array_last[m] > trk_array_last) trk_array_last = rc_array_last[m];
    want = 0;
    if (budget == 5) want = rc_decision_at(rc_start_cycle) + RcDecisionToOp;
    else if (budget < 5)
      want = trk_array_last + RcSramOpToFinish + analysis_cycles[15:0] + RcSramFinishToFree +
          RcDecisionToOp;
    if (want != 0)
      tb_check(rc_op_at(0, 0) == want, $sformatf(
               "%s: ROM 0 started %0d cycles after the CMD.START access, the trackers ended at %0d with analysis %0d, the figures give %0d",
               what,
               rc_op_at(
                   0, 0
               ) - rc_start_cycle,
               trk_array_last - rc_start_cycle,
               analysis_cycles[15:0],
               want - rc_start_cycle
               ));
    case (budget)
      1, 4: begin
        // Trackers charge min(4, budget), so nothing is left for group 12
        tb_check(rc_first > trk_last, $sformatf(
                 "%s: group 12 started in cycle %0d, the trackers were tested up to %0d",
                 what,
                 rc_first,
                 trk_last
                 ));
        tb_check(!busy_then_running, {what, ": memory 40 running after RC_STATUS.BUSY was seen"});
      end
      5: begin
        tb_check(rc_first < trk_last, $sformatf(
                 "%s: group 12 started in cycle %0d, after the trackers (%0d), one memory was free",
                 what,
                 rc_first,
                 trk_last
                 ));
        tb_check(busy_then_running, {what, ": RC_STATUS.BUSY never seen before memory 40 ended"});
      end
      default: begin
        // Two groups of four fill the budget, so group 12 waits for one of them
        tb_check(rc_first > trk_last && rc_first < dbuf_last, $sformatf(
                 "%s: group 12 started in cycle %0d, trackers tested up to %0d, data buffers up to %0d",
                 what,
                 rc_first,
                 trk_last,
                 dbuf_last
                 ));
      end
    endcase
    fn_forget(dbuf | trk);
  end
  rc_budget      = 0;
  rc_array_watch = 1'b0;
  quiesce(1'b0);
endtask

// The self-test tests every instance; a failing ROM and CAM set SELFTEST_FAIL
task automatic romcam_selftest();
  int stop_inst, stop_ops;
  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");
  rc_dpi_reset();
  repair_clear_faults();
  rc_fault(1, RcFaultRomAlias, 100, 101, 0);
  rc_fault(2, RcFaultCamLine0, 50, 0, 0);

  // Power up again with the faults in place
  rc_begin();
  rc_dpi_core_reset();
  rc_ready_rise  = 0;
  rc_loaded_rise = 0;
  tb_reset(8);
  rc_ready_rise  = 0;
  rc_loaded_rise = 0;
  for (int n = 0; n < 30000 && ready !== 1'b1; n++) tb_idle(100);
  tb_check(ready === 1'b1, "ready_o did not rise after the self-test");
  tb_idle(4);
  tb_check(rc_ops_of(0) != 0 && rc_cycle_of(0, 0) > rc_loaded_rise, $sformatf(
           "first ROM access in cycle %0d, broadcast done in %0d", rc_cycle_of(0, 0), rc_loaded_rise
           ));
  // Group 12 is the last group to finish, and ready_o rises with IRQ_STATUS.DONE
  tb_check(rc_ready_rise == rc_op_at(5, int'(RcCamOps) - 1) + RcOpToFinish + RcFinishToIrq,
           $sformatf(
           "ready_o rose in cycle %0d, CAM 5 issued its last operation in %0d, %0d cycles before expected",
           rc_ready_rise,
           rc_op_at(
               5, int'(RcCamOps) - 1
           ),
           RcOpToFinish + RcFinishToIrq
           ));
  rc_check_run(RcAll, "self-test", 0, stop_inst, stop_ops);
  reg_expect(RegIstStatus, 32'h6, 32'h7F, "IST_STATUS after a self-test with failing instances");
  rc_check_srams('1, "self-test");
  for (int k = 3; k < 6; k++) rc_check_invalid(k, "after the self-test");

  // The same self-test without faults passes
  rc_dpi_fault_clear(-1);
  rc_begin();
  rc_dpi_core_reset();
  tb_reset(8);
  for (int n = 0; n < 30000 && ready !== 1'b1; n++) tb_idle(100);
  tb_check(ready === 1'b1, "ready_o did not rise after the clean self-test");
  rc_check_run(RcAll, "clean self-test", 0, stop_inst, stop_ops);
  reg_expect(RegIstStatus, 32'h2, 32'h7F, "IST_STATUS after a clean self-test");
endtask

// In-system test with the CAMs, then with the ROMs alone
task automatic romcam_ist();
  logic [31:0] status;
  int stop_inst, stop_ops;
  bit err;
  rc_setup();
  quiesce(1'b0);
  reg_write(RegAlgo, 32'(AlgoMarchCm));
  reg_write(RegBudget, 32'd8);

  // CAMs beside the trackers, CAM 4 failing
  rc_fault(4, RcFaultCamCmpMismatch, 17, 40, 0);
  rc_begin();
  reg_write(RcRegEn, 32'(RcCams));
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'(repair_group_mask(10) >> 32));
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused");
  periph_ist_wait(2_000_000, status);
  tb_check(status[6:0] == 7'h48, $sformatf(
           "IST_STATUS 0x%02h after a test with a failing CAM, DONE and FAIL expected", status[6:0]
           ));
  rc_check_run(RcCams, "in-system test of the CAMs", 0, stop_inst, stop_ops);
  rc_check_srams(repair_group_mask(10), "in-system test of the CAMs");
  tb_check(rc_dpi_trace_outside(RcCams) == 0, "a ROM accessed by a test of the CAMs");
  quiesce(1'b1);
  for (int k = 2; k < 6; k++) if (k != 4) rc_check_invalid(k, "after the in-system test");
  quiesce(1'b0);
  fn_forget(repair_group_mask(10));

  // ROMs alone with MEM_EN zero, ROM 0 failing, then passing
  rc_dpi_fault_clear(-1);
  rc_fault(0, RcFaultRomFlip, 1, 1, 0);
  for (int pass = 0; pass < 2; pass++) begin
    string what;
    what = pass == 0 ? "in-system test of the ROMs, ROM 0 failing" : "in-system test of the ROMs";
    if (pass == 1) rc_dpi_fault_clear(-1);
    rc_begin();
    reg_write(RcRegEn, 32'(RcRoms));
    reg_write(RegMemEn1, 32'h0);
    reg_write(RegIrqStatus, 32'hF);
    apb_write(RegIstCtrl, 32'h1, err);
    tb_check(!err, {what, ": IST_CTRL.START refused"});
    periph_ist_wait(2_000_000, status);
    tb_check(status[6:0] == (pass == 0 ? 7'h48 : 7'h08), $sformatf(
             "%s: IST_STATUS 0x%02h", what, status[6:0]));
    rc_check_run(RcRoms, what, 0, stop_inst, stop_ops);
  end
endtask

// A run-time repair, a sweep and a dump never launch group 12
task automatic romcam_no_sweep_dump_repair();
  vmin_cfg_t        cfg;
  logic      [31:0] data;
  bit               err;
  rc_setup();
  rc_fault(3, RcFaultCamCell, 1, 1, 1);
  rc_run(RcAll, '0, 8, "run before the repair, sweep and dump");

  // Run-time repair of a tracker word, RC_EN all ones
  quiesce(1'b0);
  ecc_setup(ecc_group_mems(EccTrkMem));
  ecc_ctrl(1'b0, 15);
  reg_write(RegIrqStatus, IrqEccAll);
  rc_begin();
  ecc_word_fault(EccTrkMem, ecc_word(20, 1), 4, 90, "run-time repair with RC_EN set");
  ecc_repair_done("run-time repair with RC_EN set");
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "a run-time repair made %0d ROM and CAM accesses", rc_dpi_trace_len()));
  rc_check_regs("after the run-time repair");

  // Sweep of the trackers
  quiesce(1'b1);
  vmin_dpi_reset();
  reg_defaults();
  cfg = vmin_cfg(repair_group_mask(10), 30, 20, 10);
  rc_begin();
  vmin_start(cfg, "sweep with RC_EN set");
  vmin_wait_end("sweep with RC_EN set");
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "a sweep made %0d ROM and CAM accesses", rc_dpi_trace_len()));
  rc_check_regs("after the sweep");
  fn_forget(repair_group_mask(10));

  // Dump of memory 41
  rc_begin();
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegDumpCtrl, (32'd41 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START refused");
  for (int n = 0; n < 2000; n++) begin
    apb_read(RegDumpData, data, err);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  tb_check(!data[8], "the dump did not end");
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "a dump made %0d ROM and CAM accesses", rc_dpi_trace_len()));
  rc_check_regs("after the dump");
  reg_expect(RcRegEn, 32'(RcAll), 32'hFFFF_FFFF, "RC_EN after the repair, sweep and dump");
  fn_forget(repair_group_mask(10));
  quiesce(1'b0);
endtask

// Review case 36: a sweep with MEM_EN zero ends at once, whatever RC_EN holds
task automatic romcam_sweep_mem_en_zero();
  vmin_cfg_t cfg;
  rc_setup();
  rc_run('h05, '0, 8, "run before the sweep");
  vmin_dpi_reset();
  reg_defaults();
  cfg = vmin_cfg('0, 30, 10, 10);
  rc_begin();
  reg_write(RcRegEn, 32'(RcAll));
  vmin_start(cfg, "sweep with MEM_EN zero and RC_EN all ones", 1'b0);
  vmin_wait_end("sweep with MEM_EN zero and RC_EN all ones", 20_000);
  vmin_check(cfg, -1, 0, 0, 1'b0, "sweep with MEM_EN zero and RC_EN all ones");
  tb_check(vmin_dpi_level_count() == 0, "test premise: the C model requests a level");
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "the sweep made %0d ROM and CAM accesses", rc_dpi_trace_len()));
  rc_check_regs("after the sweep with MEM_EN zero");
  reg_expect(RcRegEn, 32'(RcAll), 32'hFFFF_FFFF, "RC_EN after the sweep");
  quiesce(1'b0);
endtask

// Review case 37: every entry invalid after a full sequence
task automatic romcam_cam_invalid_after_full();
  rc_setup();
  for (int k = 2; k < 6; k++) rc_dpi_cam_fill(k, 1, 0);
  rc_run(RcCams, '0, 8, "full sequence from all-valid CAMs");
  for (int k = 2; k < 6; k++) rc_check_invalid(k, "after the full sequence");
  for (int k = 2; k < 6; k++) rc_dpi_cam_fill(k, 2, 7 + k);
  rc_run(RcAll, '0, 8, "full sequence from random CAMs");
  for (int k = 2; k < 6; k++) rc_check_invalid(k, "after the second full sequence");
  quiesce(1'b0);
endtask

// Review case 37: a stop in each CAM phase leaves every entry invalid
task automatic romcam_stop_each_cam_phase();
  rc_setup();
  for (int phase = 1; phase <= 6; phase++) begin
    int              inst;
    int unsigned     target;
    longint unsigned stop_cycle;
    int stop_inst, stop_ops;
    string what;
    inst   = 2 + (phase % 4);
    target = (RcPhaseStart[phase] + RcPhaseStart[phase+1]) / 2 - RcStopSlack;
    what   = $sformatf("stop of CAM %0d in phase %0d", inst, phase);
    rc_dpi_cam_fill(inst, 1, 0);
    if (phase == 3) rc_fault(inst, RcFaultCamCell, 8, 5, 1);
    rc_launch(RcCams, '0, 8, what);
    rc_stop_at(inst, target, what, stop_cycle);
    run_wait(200_000);
    rc_check_run(RcCams, what, stop_cycle, stop_inst, stop_ops);
    tb_check(
        stop_inst == inst && stop_ops >= int'(RcPhaseStart[phase]) &&
                 stop_ops < int'(RcPhaseStart[phase+1]),
        $sformatf(
        "%s: the stop took effect after operation %0d of %s",
        what,
        stop_ops,
        rc_inst_name(
            stop_inst
        )
        ));
    reg_expect(RegStatus, 32'h1 << StatusStopped, 32'h1 << StatusStopped, {what, ": STATUS.STOPPED"
               });
    if (phase == 3) rc_dpi_fault_clear(-1);
    rc_check_invalid(inst, what);
  end
  quiesce(1'b0);
endtask

// Stops: before the launch, in each ROM pass, near an instance's last
// operation, during a clean-up, and around the launch
task automatic romcam_stop();
  longint unsigned stop_cycle;
  int stop_inst, stop_ops;
  bit err;
  int outcomes[3];
  rc_setup();
  rc_fault(0, RcFaultRomStale, 3, 0, 0);

  // Before the launch, during an SRAM group at budget 4
  rc_launch(RcAll, repair_group_mask(10), 4, "stop before the launch");
  for (int n = 0; n < 1000 && rc_sram_first[40] == 0; n++) tb_idle(10);
  apb_write(RegCmd, 32'h2, err);
  stop_cycle = apb_rsp_cycle;
  tb_check(!err, "stop before the launch: CMD.STOP refused");
  run_wait(400_000);
  tb_check(rc_dpi_trace_len() == 0, "stop before the launch: group 12 ran");
  rc_check_run(RcAll, "stop before the launch", stop_cycle, stop_inst, stop_ops);
  fn_forget(repair_group_mask(10));

  // Each ROM pass
  for (int p = 0; p < 2; p++) begin
    string what;
    what = $sformatf("stop of ROM 0 in its %s pass", p == 0 ? "ascending" : "descending");
    rc_launch(RcAll, '0, 8, what);
    rc_stop_at(0, p == 0 ? 500 : 1500, what, stop_cycle);
    run_wait(200_000);
    rc_check_run(RcAll, what, stop_cycle, stop_inst, stop_ops);
    tb_check(stop_inst == 0 && stop_ops < int'(RcRomOps) && (stop_ops >= 1024) == (p == 1),
             $sformatf("%s: stopped after operation %0d of instance %0d", what, stop_ops, stop_inst
             ));
    reg_expect(RcRegStatus, 32'h0, 32'h1 << RcStatusSigValid, {what, ": SIG_VALID"});
  end

  // Near the last operation of CAM 2: either it ends with its status, or it
  // is stopped and cleaned up, each against the model
  outcomes = '{0, 0, 0};
  for (int lead = 0; lead < 12; lead++) begin
    string what;
    what = $sformatf("stop %0d operations before the end of CAM 2", lead);
    rc_launch(RcCams, '0, 8, what);
    rc_stop_at(2, RcCamOps - lead - 4, what, stop_cycle);
    run_wait(200_000);
    rc_check_run(RcCams, what, stop_cycle, stop_inst, stop_ops);
    if (stop_inst == 2) outcomes[0]++;
    else if (stop_inst == 3 && stop_ops == 0) outcomes[1]++;
    else outcomes[2]++;
    tb_check(stop_inst >= 2, $sformatf("%s: the stop reached %s", what, rc_inst_name(stop_inst)));
  end
  $display("stops near the end of CAM 2: %0d stopped CAM 2, %0d let it end, %0d later",
           outcomes[0], outcomes[1], outcomes[2]);
  tb_check(outcomes[0] != 0 && outcomes[1] + outcomes[2] != 0, $sformatf(
           "stops near the end of CAM 2 never %s", outcomes[0] == 0 ? "stopped it" : "let it end"));

  // A second stop during the clean-up changes nothing
  rc_launch(RcCams, '0, 8, "second stop in the clean-up");
  rc_stop_at(3, 900, "second stop in the clean-up", stop_cycle);
  rc_wait_ops(3, 930, "second stop in the clean-up");
  apb_write(RegCmd, 32'h2, err);
  run_wait(200_000);
  rc_check_run(RcCams, "second stop in the clean-up", stop_cycle, stop_inst, stop_ops);

  // Around the launch of a run of group 12 alone
  outcomes = '{0, 0, 0};
  for (int delay = 0; delay < 24; delay += 2) begin
    string what;
    what = $sformatf("stop %0d cycles after CMD.START", delay);
    rc_launch(RcAll, '0, 8, what);
    tb_idle(delay);
    apb_write(RegCmd, 32'h2, err);
    stop_cycle = apb_rsp_cycle;
    tb_check(!err, {what, ": CMD.STOP refused"});
    run_wait(200_000);
    rc_check_run(RcAll, what, stop_cycle, stop_inst, stop_ops);
    if (rc_dpi_trace_len() == 0) outcomes[0]++;
    else outcomes[1]++;
  end
  $display("stops around the launch: %0d before any access, %0d after", outcomes[0], outcomes[1]);
  tb_check(outcomes[0] != 0 && outcomes[1] != 0, $sformatf(
           "stops around the launch: %0d before any access, %0d after, both expected",
           outcomes[0],
           outcomes[1]
           ));
  quiesce(1'b0);
endtask

// Review case 38: SIG_VALID, SIG_ROM and the signature
task automatic romcam_signature_valid_flag();
  longint unsigned stop_cycle;
  int stop_inst, stop_ops;
  logic [31:0] data;
  rc_setup();
  rc_expect_zero("after reset");

  // A full test of ROM 1, then of ROM 0 with a fault
  rc_run('h02, '0, 8, "ROM 1");
  reg_expect(RcRegStatus, (32'h1 << RcStatusSigValid) | (32'h1 << RcStatusSigRom) | 32'h2,
             32'hFFFF_FFFF, "RC_STATUS after ROM 1");
  reg_expect(RcRegSig0, TbRomSignature[1][31:0], 32'hFFFF_FFFF, "RC_SIG0 after ROM 1");
  reg_expect(RcRegSig1, TbRomSignature[1][63:32], 32'hFFFF_FFFF, "RC_SIG1 after ROM 1");
  rc_fault(0, RcFaultRomOutput, 0, 2, 1);
  rc_run('h01, '0, 8, "ROM 0 failing");

  // A later run without ROMs keeps it
  rc_run('h30, '0, 8, "CAMs 4 and 5 after the ROMs");
  reg_expect(RcRegStatus, 32'h1 << RcStatusSigValid, 32'h3 << RcStatusSigValid,
             "SIG_VALID and SIG_ROM kept by a run without ROMs");

  // Cleared while a ROM test runs
  rc_launch('h02, '0, 8, "ROM 1 in progress");
  rc_wait_ops(1, 300, "ROM 1 in progress");
  reg_read(RcRegStatus, data);
  tb_check(data[RcStatusBusy] && !data[RcStatusSigValid] && !data[RcStatusSigRom], $sformatf(
           "RC_STATUS 0x%08h while ROM 1 is tested, BUSY without SIG_VALID expected", data));
  reg_expect(RcRegSig0, '0, 32'hFFFF_FFFF, "RC_SIG0 while ROM 1 is tested");
  reg_expect(RcRegSig1, '0, 32'hFFFF_FFFF, "RC_SIG1 while ROM 1 is tested");
  run_wait(200_000);
  rc_check_run('h02, "ROM 1 in progress", 0, stop_inst, stop_ops);

  // A stopped ROM leaves it clear
  rc_launch('h01, '0, 8, "ROM 0 stopped");
  rc_stop_at(0, 1000, "ROM 0 stopped", stop_cycle);
  run_wait(200_000);
  rc_check_run('h01, "ROM 0 stopped", stop_cycle, stop_inst, stop_ops);
  reg_expect(RcRegStatus, 32'h0, 32'h3 << RcStatusSigValid, "SIG_VALID after a stopped ROM");

  // A full test, then a core reset in mid-test clears it
  rc_run('h01, '0, 8, "ROM 0 before the reset");
  reg_expect(RcRegStatus, 32'h1 << RcStatusSigValid, 32'h3 << RcStatusSigValid,
             "SIG_VALID of ROM 0");
  rc_launch('h03, '0, 8, "core reset in ROM 1");
  rc_wait_ops(1, 700, "core reset in ROM 1");
  rc_core_reset("core reset in ROM 1", RcRegSig0);
  rc_expect_zero("after the core reset in ROM 1");
  quiesce(1'b1);
  rc_run('h03, '0, 8, "both ROMs after the reset");
  quiesce(1'b0);
endtask

// A core reset with a read of reg in flight, which completes in the first
// cycle after the reset
task automatic rc_core_reset(input string what, input logic [11:0] reg_addr);
  logic            [31:0] data;
  bit                     err;
  bit                     first_open;
  int                     len;
  longint unsigned        reset_cycle;
  @(posedge clk);
  #0.6;
  rst_n       = 1'b0;
  reset_cycle = cycle;
  tb_swq      = 1'b0;
  tb_idle(6);
  fork
    begin
      tb_idle(3);
      @(negedge clk);
      #0.3;
      rst_n = 1'b1;
    end
    apb_read(reg_addr, data, err);
    begin
      @(posedge rst_n);
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      first_open = psel && penable;
    end
  join
  tb_check(first_open, {what, ": the read was not in its access phase when pready_o rose"});
  tb_check(!err && data == 32'h0, $sformatf(
           "%s: register 0x%03h reads 0x%08h err %0d in the first cycle after the reset",
           what,
           reg_addr,
           data,
           err
           ));
  rc_dpi_core_reset();
  fn_forget('1);
  len = rc_dpi_trace_len();
  wait_loaded();
  tb_idle(200);
  tb_check(rc_dpi_trace_len() == len, $sformatf(
           "%s: %0d ROM and CAM accesses after the reset", what, rc_dpi_trace_len() - len));
  // The operation presented as the reset falls still reaches its macro, at
  // the edge that opens the next cycle
  tb_check(len == 0 || rc_op_cycle[len-1] <= reset_cycle + 1, $sformatf(
           "%s: an access in cycle %0d, the reset came in cycle %0d",
           what,
           len == 0 ? 0 : rc_op_cycle[len-1],
           reset_cycle
           ));
endtask

// Core resets in a ROM, in a CAM and in a clean-up, each followed by the
// functional ports and a clean run
task automatic romcam_reset();
  longint unsigned        stop_cycle;
  logic            [63:0] seen;
  rc_setup();
  rc_fault(2, RcFaultCamLine0, 2, 0, 0);
  for (int step = 0; step < 3; step++) begin
    string what;
    what = step == 0 ? "core reset in ROM 0" : step == 1 ? "core reset in CAM 3" :
        "core reset in the clean-up of CAM 4";
    rc_launch(RcAll, '0, 8, what);
    case (step)
      0: rc_wait_ops(0, 1000, what);
      1: rc_wait_ops(3, 800, what);
      default: begin
        rc_stop_at(4, 900, what, stop_cycle);
        rc_wait_ops(4, 930, what);
      end
    endcase
    rc_core_reset(what, step == 1 ? RcRegStatus : RcRegFirst);
    rc_expect_zero(what);
    reg_expect(RegStatus, 32'h0, 32'h1, {what, ": STATUS.BUSY"});

    // The collars are back on the functional side
    rc_check_rom_read(0, 600, what);
    rc_fn_cam_write(3, 20, 48'h5A5A_0000_0014, 1'b1);
    rc_check_search(3, 48'h5A5A_0000_0014, what, seen);
    tb_check(seen[20] === 1'b1, {what, ": CAM 3 write at the port not seen"});

    quiesce(1'b1);
    rc_run(RcAll, '0, 8, {what, ", clean run after it"});
  end
  quiesce(1'b0);
endtask

// A TAP reset in mid-run touches nothing
task automatic romcam_tap_reset();
  logic [31:0] data;
  int stop_inst, stop_ops;
  bit err;
  rc_setup();
  rc_fault(5, RcFaultCamWrite, 7, 6, 0);
  rc_launch(RcAll, '0, 8, "TAP reset");
  rc_wait_ops(1, 200, "TAP reset");
  tap_trst();
  rc_wait_ops(3, 200, "TAP reset");
  tap_tms_reset();
  tap_read(RcRegStatus, data, err);
  tb_check(!err && data[RcStatusBusy] && data[1:0] == 2'b11, $sformatf(
           "RC_STATUS 0x%08h over the TAP after its reset, error %0d", data, err));
  run_wait(200_000);
  rc_check_run(RcAll, "TAP reset", 0, stop_inst, stop_ops);
  quiesce(1'b0);
endtask

// Meetings of the specification's table not covered elsewhere
task automatic romcam_requests();
  logic [31:0] data;
  int stop_inst, stop_ops;
  bit        err;
  vmin_cfg_t cfg;
  rc_setup();

  // RC_EN written during a run takes effect at the next start
  rc_launch('h0C, '0, 8, "RC_EN written during the run");
  rc_wait_ops(2, 100, "RC_EN written during the run");
  reg_write(RcRegEn, 32'h30);
  reg_expect(RcRegEn, 32'h30, 32'hFFFF_FFFF, "RC_EN written during the run");

  // Every start refused while group 12 runs, and BUDGET accepted
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, "CMD.START accepted while group 12 runs");
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(err, "IST_CTRL.START accepted while group 12 runs");
  apb_write(RegDumpCtrl, (32'd40 << 8) | 32'h1, err);
  tb_check(err, "DUMP_CTRL.START accepted while group 12 runs");
  cfg = vmin_cfg(repair_group_mask(10), 30, 20, 10);
  apb_write(RegsVminCtrl, vmin_word(cfg, 1'b1), err);
  tb_check(err, "VMIN_CTRL.START accepted while group 12 runs");
  apb_write(RegBudget, 32'd3, err);
  tb_check(!err, "BUDGET refused while group 12 runs");
  rc_wait_ops(3, 100, "RC_STATUS while CAM 3 runs");
  reg_read(RcRegStatus, data);
  tb_check(data[RcStatusBusy] && data[2] && !data[3], $sformatf(
           "RC_STATUS 0x%08h while CAM 3 runs: BUSY and CAM 2 done expected", data));
  run_wait(200_000);
  rc_check_run('h0C, "RC_EN written during the run", 0, stop_inst, stop_ops);

  // The next start takes the value written
  rc_begin();
  reg_write(RegIrqStatus, 32'h1);
  apb_write(RegCmd, 32'h1, err);
  tb_check(!err, "CMD.START refused after the run");
  run_wait(200_000);
  rc_check_run('h30, "the run after RC_EN was written", 0, stop_inst, stop_ops);

  // MEM_EN and RC_EN both zero: a run that tests nothing
  rc_launch(0, '0, 8, "a run of nothing");
  run_wait(20_000);
  rc_check_run(0, "a run of nothing", 0, stop_inst, stop_ops);
  quiesce(1'b0);
endtask

// Build without the option
task automatic romcam_no_option();
  logic [63:0] seen;
  bit          err;
  if (HasRomCam) tb_fatal("romcam_no_option runs on the build without the ROM and CAM tests");
  rc_setup();
  reg_expect(RegFeature, 32'h0, 32'h1 << RcFeatureBit, "FEATURE.ROMCAM without the option");
  apb_write(RcRegEn, 32'h3F, err);
  tb_check(err, "RC_EN write accepted without the option");
  rc_expect_zero("without the option");

  // A run never launches group 12
  rc_begin();
  run_setup(ModeTest, 1, 8, AlgoMarchCm, repair_group_mask(11));
  reg_write(RegIrqStatus, 32'h1);
  apb_write(RegCmd, 32'h1, err);
  tb_check(!err, "CMD.START refused without the option");
  run_wait(400_000);
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "%0d ROM and CAM accesses in a run without the option", rc_dpi_trace_len()));
  rc_check_srams(repair_group_mask(11), "run without the option");
  rc_expect_zero("after a run without the option");
  fn_forget(repair_group_mask(11));

  // The functional ports reach the macros
  rc_fault(0, RcFaultRomFlip, 44, 4, 0);
  for (int n = 0; n < 8; n++) rc_check_rom_read(n % 2, 40 + n, "without the option");
  for (int k = 2; k < 6; k++) begin
    rc_fn_cam_write(k, 63 - k, 48'h8000_0000_0001, 1'b1);
    rc_check_search(k, 48'h8000_0000_0001, "without the option", seen);
    tb_check(seen[63-k] === 1'b1, $sformatf("CAM %0d port write not seen without the option", k));
  end
  quiesce(1'b0);
endtask

// Random enables, faults and stops on fixed seeds
task automatic romcam_random();
  int kinds_rom[4] = '{RcFaultRomFlip, RcFaultRomOutput, RcFaultRomAlias, RcFaultRomStale};
  int runs;
  runs = 24;
  void'($value$plusargs("RC_RUNS=%d", runs));
  void'($urandom(3114));
  rc_setup();
  for (int r = 0; r < runs; r++) begin
    int en;
    int faults;
    int stop_inst, stop_ops;
    longint unsigned stop_cycle;
    string           what;
    bit              stop;
    en     = $urandom_range(1, RcAll);
    faults = $urandom_range(0, 3);
    rc_dpi_fault_clear(-1);
    if ($urandom_range(3) == 0)
      for (int k = 2; k < 6; k++) rc_dpi_cam_fill(k, $urandom_range(2), $urandom);
    for (int f = 0; f < faults; f++) begin
      int inst, kind, where, other, value;
      inst  = $urandom_range(NumRcInsts - 1);
      value = $urandom_range(1);
      if (inst < NumRoms) begin
        kind = kinds_rom[$urandom_range(3)];
        where = $urandom_range(1023);
        other = kind == RcFaultRomAlias ? (where + $urandom_range(1, 1023)) % 1024 :
            $urandom_range(63);
      end else begin
        kind = $urandom_range(RcFaultCamCell, RcFaultCamWrite);
        where = $urandom_range(kind == RcFaultCamShort ? 62 : 63);
        other = kind == RcFaultCamWrite ? (where + $urandom_range(1, 63)) % 64 :
            kind == RcFaultCamShort ? where + 1 : $urandom_range(47);
        if (kind == RcFaultCamLine1) value = 1;
        if (kind == RcFaultCamLine0) value = 0;
      end
      rc_fault(inst, kind, where, other, value);
    end
    stop = $urandom_range(2) == 0;
    what = $sformatf("random run %0d, enable 0x%02h, %0d faults%s", r, en, faults,
                     stop ? ", stopped" : "");
    rc_launch(en, '0, $urandom_range(1, 8), what);
    stop_cycle = 0;
    if (stop) begin
      int inst, ops;
      // A random operation of a random enabled instance
      do inst = $urandom_range(NumRcInsts - 1); while (!en[inst]);
      ops = $urandom_range(1, rc_len(inst) - 1);
      rc_stop_at(inst, ops, what, stop_cycle);
    end
    run_wait(400_000);
    rc_check_run(en, what, stop_cycle, stop_inst, stop_ops);
    if (verbose) $display("%s: count %0d", what, rc_dpi_pred_count());
  end
  quiesce(1'b0);
endtask

// RUN END AND QUIESCE REQUEST AT THE PORTS
// Both are sampled at the falling edge, so their cycle stamps compare
// directly.
logic            rc_irq_q = 1'b0;
logic            rc_qreq_q = 1'b0;
longint unsigned rc_irq_rise = 0;
longint unsigned rc_qreq_rise = 0;
int unsigned     rc_qreq_rises = 0;

always @(negedge clk) begin
  if (irq === 1'b1 && rc_irq_q !== 1'b1) rc_irq_rise = cycle;
  if (quiesce_req === 1'b1 && rc_qreq_q !== 1'b1) begin
    rc_qreq_rise = cycle;
    rc_qreq_rises++;
  end
  rc_irq_q  = irq;
  rc_qreq_q = quiesce_req;
end

// Wait for IRQ_STATUS.DONE without asking for STATUS.BUSY low, since a
// repair that waited for the run is granted as the run ends
task automatic rc_wait_done(input string what, input longint unsigned limit = 200_000);
  logic            [31:0] data;
  longint unsigned        start;
  start = cycle;
  forever begin
    tb_idle(50);
    reg_read(RegIrqStatus, data);
    if (data[IrqDone]) break;
    if (cycle - start > limit) begin
      tb_fatal($sformatf("%s: the run did not end within %0d cycles", what, limit));
      break;
    end
  end
endtask

// A run-time repair that falls due while group 12 runs, once by AUTO during
// the descending pass of ROM 1 and once by ECC_CMD.REPAIR during the search
// phase of CAM 4. It waits with STEP 1 until the run ends, then repairs the
// tracker word with local row 0, and the run's ROM and CAM results stand.
task automatic romcam_repair_waits();
  int unsigned               mems_used[2] = '{EccTrkMem, EccTrkMem + 1};
  logic        [NumMems-1:0] mems;
  mems = ecc_group_mems(EccTrkMem);
  rc_setup();
  quiesce(1'b0);
  ecc_setup(mems);
  reg_write(RegIrqEnable, 32'h1 << IrqDone);
  for (int moment = 0; moment < 2; moment++) begin
    int unsigned mem, row, addr, scrubbed, group;
    int inst, ops, stop_inst, stop_ops;
    logic [31:0] want_status, irq_status;
    longint unsigned confirmed_cycle;
    string           what;
    mem = mems_used[moment];
    group = ecc_group(mem);
    row = 13 + 30 * moment;
    addr = ecc_word(row, moment + 1);
    inst = moment == 0 ? 1 : 4;
    ops = moment == 0 ? 1300 : int'(RcPhaseStart[3]) + 20;
    what = $sformatf(
        "run-time repair due in %s, %s",
        rc_inst_name(
            inst
        ),
        moment == 0 ? string'("descending pass, AUTO") : string'("search phase, ECC_CMD.REPAIR")
    );
    rc_dpi_fault_clear(-1);
    rc_fault(0, RcFaultRomFlip, 700, 9, 0);
    rc_fault(3, RcFaultCamCmpMismatch, 12, 30, 0);
    ecc_ctrl(moment == 0, 15);
    reg_write(RegIrqStatus, IrqEccAll | 32'h1);

    // Group 12 alone, the home node released once it runs
    quiesce(1'b1);
    rc_launch(RcAll, '0, 8, what);
    rc_wait_ops(inst, ops, what);
    quiesce(1'b0);
    rc_qreq_rises = 0;
    rc_irq_rise   = 0;
    ecc_mark_quiesce();
    ecc_word_fault(mem, addr, 3, mem_bits(mem) - 2, what);
    ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, addr, 0, {what, ", record"});
    if (moment == 1) ecc_cmd(EccCmdRepairBit);
    confirmed_cycle = cycle;

    // Due and waiting while the run goes on
    want_status     = (32'(group) << 8) | (32'h1 << EccStDue) | (32'h1 << 4);
    if (moment == 1) want_status |= 32'h1 << EccStPending;
    reg_expect(RegEccStatus, want_status, 32'h0000_0F7F, {what, ": ECC_STATUS during the run"});
    reg_expect(RcRegStatus, 32'h1 << RcStatusBusy, 32'h1 << RcStatusBusy, {
               what, ": RC_STATUS.BUSY after the repair fell due"});
    tb_idle(500);
    reg_expect(RegEccStatus, want_status, 32'h0000_0F7F, {what, ": ECC_STATUS 500 cycles later"});
    tb_check(rc_ops_of(5) < int'(RcCamOps), $sformatf(
             "%s: test premise, group 12 ended before cycle %0d", what, cycle));
    rc_wait_done(what);

    // The request of the repair rises only after the run's end. The grant
    // falls in the first cycle with STATUS.BUSY low, two cycles after the
    // finish of the last group, and the request two cycles after the grant,
    // so one cycle after irq_o rises with DONE.
    tb_check(rc_qreq_rises == 1 && rc_qreq_rise == rc_irq_rise + 1, $sformatf(
             "%s: %0d quiesce requests after the record, the last rising in cycle %0d, irq_o rose with DONE in %0d",
             what,
             rc_qreq_rises,
             rc_qreq_rise,
             rc_irq_rise
             ));
    tb_check(rc_qreq_rise > rc_cycle_of(5, int'(RcCamOps) - 1) + RcCheckLat, $sformatf(
             "%s: quiesce_req_o rose in cycle %0d, the last check of CAM 5 in %0d",
             what,
             rc_qreq_rise,
             rc_cycle_of(
                 5, int'(RcCamOps) - 1
             ) + RcCheckLat
             ));
    tb_check(rc_irq_rise == rc_op_at(5, int'(RcCamOps) - 1) + RcOpToFinish + RcFinishToIrq,
             $sformatf(
             "%s: irq_o rose %0d cycles after the last operation of CAM 5, the figures give %0d",
             what,
             rc_irq_rise - rc_op_at(
                 5, int'(RcCamOps) - 1
             ),
             RcOpToFinish + RcFinishToIrq
             ));
    tb_check(rc_irq_rise > confirmed_cycle, $sformatf(
             "%s: the run ended in cycle %0d, before the repair fell due in %0d",
             what,
             rc_irq_rise,
             confirmed_cycle
             ));
    $display("%s: due from cycle %0d, irq_o rose with DONE in %0d, quiesce_req_o in %0d", what,
             confirmed_cycle, rc_irq_rise, rc_qreq_rise);
    reg_write(RegIrqStatus, 32'h1);

    // The repair then runs as any other
    ecc_wait_end(irq_status, what);
    tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned] && !irq_status[IrqEccUnrep],
             $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_DONE alone", what, irq_status));
    tb_check(!irq_status[IrqDone], $sformatf(
             "%s: IRQ_STATUS.DONE set again by the run-time repair", what));
    ecc_expect_spares(mem, $sformatf("L0r=%0d", row), what);
    ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", repaired"});
    ecc_expect_free_from(1, {what, ", repaired"});
    ecc_expect_mem_spares(mem, 1, what);
    ecc_expect_counts(-1, 0, moment + 1, moment + 1, 0, what);
    hn_check(mems, {what, ", after the repair"});
    hn_allow_clear();
    hn_scrub(scrubbed);
    tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
    hn_check(mems, {what, ", after the scrub"});

    // Group 12 ran whole, and the repair left its results alone
    rc_check_run(RcAll, what, 0, stop_inst, stop_ops);
    tb_check(rc_dpi_pred_status(0) == 2 && rc_dpi_pred_status(3) == 2, {
             what, ": test premise, the C model passes ROM 0 or CAM 3"});
  end
  reg_write(RegIrqEnable, 32'h0);
endtask

// End of the ROM pass or CAM phase that holds operation ops
function automatic int rc_part_end(input int inst, input int ops);
  if (inst < NumRoms) return ops < int'(RcRomOps) / 2 ? int'(RcRomOps) / 2 : int'(RcRomOps);
  for (int phase = 1; phase <= 6; phase++)
  if (ops < int'(RcPhaseStart[phase+1])) return int'(RcPhaseStart[phase+1]);
  return int'(RcCamOps);
endfunction

// A falling acknowledge of an in-system test that tests the ROMs and CAMs
// alone, in each ROM pass, near the end of ROM 0 and in each CAM phase. It
// acts as CMD.STOP and the test ends stopped, with FAIL when an instance
// reads failed.
task automatic romcam_ist_ack_drop();
  // instance, operations issued before the drop, RC_EN, fault: none (0), in
  // the stopped instance before the drop (1), in an earlier instance (2)
  int cases[][4] = '{
      '{0, 500, RcAll, 0},
      '{1, 1500, RcAll, 2},
      '{0, 2046, RcAll, 0},
      '{3, 312, RcCams, 1},
      '{4, 960, RcCams, 2},
      '{5, 1336, RcCams, 1},
      '{2, 1449, RcAll, 2},
      '{3, 1560, RcCams, 1},
      '{4, 1658, RcCams, 0}
  };
  logic [31:0] status;
  bit err;
  rc_setup();
  quiesce(1'b0);
  reg_write(RegAlgo, 32'(AlgoMarchCm));
  reg_write(RegBudget, 32'd8);
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'h0);
  foreach (cases[c]) begin
    int inst, ops, en, fault, stop_inst, stop_ops, failing;
    longint unsigned       drop_cycle;
    logic            [6:0] want_ist;
    string                 what;
    inst  = cases[c][0];
    ops   = cases[c][1];
    en    = cases[c][2];
    fault = cases[c][3];
    what  = $sformatf("acknowledge falling after operation %0d of %s", ops, rc_inst_name(inst));
    rc_dpi_fault_clear(-1);
    if (inst >= NumRoms) rc_dpi_cam_fill(inst, 1, 0);
    if (fault == 1) rc_fault(inst, RcFaultCamCell, 0, 0, 1);
    if (fault == 2 && inst - 1 < NumRoms) rc_fault(inst - 1, RcFaultRomStale, 200, 0, 0);
    if (fault == 2 && inst - 1 >= NumRoms) rc_fault(inst - 1, RcFaultCamLine0, 44, 0, 0);

    rc_begin();
    reg_write(RcRegEn, 32'(en));
    reg_write(RegIrqStatus, 32'hF);
    apb_write(RegIstCtrl, 32'h1, err);
    tb_check(!err, {what, ": IST_CTRL.START refused"});
    rc_wait_ops(inst, ops, what);
    hn_ack_enable = 1'b0;
    // The acknowledge falls at the next edge and passes two flops
    drop_cycle    = cycle + 3;
    periph_ist_wait(200_000, status);
    hn_ack_enable = 1'b1;
    rc_check_run(en, what, drop_cycle, stop_inst, stop_ops);

    $display("%s: the stop reached %s after %0d operations, IST_STATUS 0x%02h", what,
             stop_inst >= 0 ? rc_inst_name(stop_inst) : "no instance", stop_ops, status[6:0]);

    // Where the stop took effect
    if (inst == 0 && ops == 2046)
      tb_check(
          stop_inst == 0 || stop_inst == 1, $sformatf(
          "%s: the stop reached %s after %0d operations", what, rc_inst_name(stop_inst), stop_ops));
    else
      tb_check(stop_inst == inst && stop_ops >= ops && stop_ops < rc_part_end(inst, ops), $sformatf(
               "%s: the stop took effect after operation %0d of %s",
               what,
               stop_ops,
               stop_inst >= 0 ? rc_inst_name(
                   stop_inst
               ) : "no instance"
               ));
    if (fault == 1)
      tb_check(rc_dpi_pred_status(inst) == 2, {
               what, ": test premise, the stopped CAM does not read failed in the C model"});
    if (inst < NumRoms && stop_inst == inst)
      reg_expect(RcRegStatus, 32'h0, 32'h3 << RcStatusSigValid, {what, ": SIG_VALID and SIG_ROM"});

    // The in-system test ends stopped, with FAIL for a failing instance
    failing = 0;
    for (int i = 0; i < NumRcInsts; i++) if (rc_dpi_pred_status(i) == 2) failing++;
    want_ist = (7'h1 << IstStopped) | (failing != 0 ? 7'h1 << IstFail : 7'h0);
    tb_check(status[6:0] == want_ist, $sformatf(
             "%s: IST_STATUS 0x%02h, expected 0x%02h (%0d instances failing)",
             what,
             status[6:0],
             want_ist,
             failing
             ));
    reg_expect(RegStatus, 32'h1 << StatusStopped, (32'h1 << StatusStopped) | 32'h1, {
               what, ": STATUS.STOPPED"});
    reg_expect(RegIrqStatus, 32'h1, 32'h1, {what, ": IRQ_STATUS.DONE"});
    tb_check(quiesce_req === 1'b0, {what, ": quiesce_req_o high after the test"});
    if (inst >= NumRoms && stop_inst == inst) begin
      rc_dpi_fault_clear(-1);
      rc_check_invalid(inst, what);
    end
    tb_idle(20);
  end
endtask

// Group 12 under other run settings, which do not change it. The RC_*
// registers read while CAM 3 runs show the ROMs and CAM 2 alone, and a
// later run with RC_EN zero clears the failures of the one before.
task automatic romcam_run_settings();
  abr_mode_e        modes  [2] = '{ModeAnalyze, ModeRepair};
  abr_algo_e        algos  [2] = '{AlgoMarchSs, AlgoRetention};
  logic      [31:0] runopts[2] = '{32'hF3, 32'h23};
  int stop_inst, stop_ops;
  rc_setup();
  rc_fault(1, RcFaultRomOutput, 0, 33, 1);
  rc_fault(2, RcFaultCamCell, 5, 7, 1);
  rc_fault(4, RcFaultCamLine1, 9, 0, 1);
  for (int s = 0; s < 2; s++) begin
    logic  [31:0] want_status;
    logic  [63:0] want_sig;
    string        what;
    bit           err;
    what = $sformatf(
        "group 12 with MODE %0d, PASSES %0d, ALGO %0d and RUNOPT 0x%02h",
        modes[s],
        s + 2,
        algos[s],
        runopts[s]
    );
    rc_begin();
    run_setup(modes[s], s + 2, 8, algos[s], '0, runopts[s]);
    reg_write(RegRetention, 32'h40);
    reg_write(RcRegEn, 32'(RcAll));
    reg_write(RegIrqStatus, 32'h1);
    apb_write(RegCmd, 32'h1, err);
    rc_start_cycle = apb_rsp_cycle;
    tb_check(!err, {what, ": CMD.START refused"});

    // The results so far, from the C model's run of the first three
    rc_wait_ops(3, 300, what);
    if (rc_dpi_predict('h07, -1, 0) < 0) tb_error({what, ": the C model refuses enable 0x07"});
    want_status               = rc_want_status();
    want_status[RcStatusBusy] = 1'b1;
    want_sig                  = rc_want_sig();
    reg_expect(RcRegStatus, want_status, 32'hFFFF_FFFF, {what, ": RC_STATUS while CAM 3 runs"});
    reg_expect(RcRegFirst, rc_want_first(), 32'hFFFF_FFFF, {what, ": RC_FIRST while CAM 3 runs"});
    reg_expect(RcRegCount, 32'(rc_dpi_pred_count()), 32'hFFFF_FFFF, {
               what, ": RC_COUNT while CAM 3 runs"});
    reg_expect(RcRegSig0, want_sig[31:0], 32'hFFFF_FFFF, {what, ": RC_SIG0 while CAM 3 runs"});
    reg_expect(RcRegSig1, want_sig[63:32], 32'hFFFF_FFFF, {what, ": RC_SIG1 while CAM 3 runs"});
    tb_check(rc_ops_of(3) < int'(RcCamOps), {what, ": test premise, CAM 3 ended before the reads"});
    tb_check(rc_dpi_pred_count() != 0, {what, ": test premise, no failure before CAM 3"});

    run_wait(400_000);
    rc_check_run(RcAll, what, 0, stop_inst, stop_ops);
  end

  // RC_EN zero clears the status, the first failure and the count
  tb_check(rc_dpi_pred_count() != 0, "test premise, the C model finds no failure in the last run");
  rc_launch(0, '0, 8, "RC_EN zero after a failing run");
  run_wait(50_000);
  rc_check_run(0, "RC_EN zero after a failing run", 0, stop_inst, stop_ops);
  reg_expect(RcRegCount, 32'h0, 32'hFFFF_FFFF, "RC_COUNT after the run with RC_EN zero");
  quiesce(1'b0);
endtask

// In-system tests of the ROMs and CAMs that end without a run leave every
// RC_* register as it was, and CMD.STOP during group 12 ends one stopped
task automatic romcam_ist_stops();
  logic            [31:0] status;
  longint unsigned        stop_cycle;
  int stop_inst, stop_ops;
  bit err;
  rc_setup();
  rc_fault(0, RcFaultRomFlip, 3, 3, 1);
  rc_fault(5, RcFaultCamCmpMatch, 30, 2, 0);
  rc_run(RcAll, '0, 8, "failing run before the in-system tests");
  quiesce(1'b0);
  reg_write(RegMemEn0, 32'h0);
  reg_write(RegMemEn1, 32'h0);
  reg_write(RcRegEn, 32'(RcAll));

  // Stopped while waiting, then timed out
  for (int how = 0; how < 2; how++) begin
    string what;
    if (how == 0) what = "in-system test stopped while waiting";
    else what = "in-system test timed out";
    hn_ack_enable = 1'b0;
    rc_begin();
    reg_write(RegIrqStatus, 32'hF);
    apb_write(RegIstCtrl, 32'h1, err);
    tb_check(!err, {what, ": IST_CTRL.START refused"});
    if (how == 0) begin
      tb_idle(300);
      apb_write(RegCmd, 32'h2, err);
      tb_check(!err, {what, ": CMD.STOP refused"});
    end
    periph_ist_wait(20_000, status);
    hn_ack_enable = 1'b1;
    tb_check(status[6:0] == (how == 0 ? 7'h1 << IstStopped : 7'h1 << IstTimeout), $sformatf(
             "%s: IST_STATUS 0x%02h", what, status[6:0]));
    tb_check(rc_dpi_trace_len() == 0, $sformatf(
             "%s: %0d ROM and CAM accesses", what, rc_dpi_trace_len()));
    rc_check_regs(what);
    tb_idle(20);
  end

  // CMD.STOP in phase 2 of CAM 3, CAM 2 failing before it
  rc_dpi_fault_clear(-1);
  rc_fault(2, RcFaultCamValid, 50, 0, 1);
  rc_begin();
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "CMD.STOP of an in-system test: IST_CTRL.START refused");
  rc_stop_at(3, 900, "CMD.STOP of an in-system test", stop_cycle);
  periph_ist_wait(200_000, status);
  rc_check_run(RcAll, "CMD.STOP of an in-system test", stop_cycle, stop_inst, stop_ops);
  tb_check(stop_inst == 3 && stop_ops >= 900 && stop_ops < int'(RcPhaseStart[3]), $sformatf(
           "CMD.STOP of an in-system test: stopped after operation %0d of instance %0d",
           stop_ops,
           stop_inst
           ));
  tb_check(rc_dpi_pred_status(2) == 2, "test premise, the C model passes CAM 2");
  tb_check(
      status[6:0] == ((7'h1 << IstStopped) | (7'h1 << IstFail)), $sformatf(
      "CMD.STOP of an in-system test: IST_STATUS 0x%02h, STOPPED and FAIL expected", status[6:0]));
endtask

// GROUP LAUNCH FIGURES
// One run of group 12 checked against the launch figures. A read takes three
// cycles, so the reads on the two sides of a change go into different runs:
// variant 0 reads the cycle before each change and STATUS two cycles after
// the finish, variant 1 the cycle of each change and IRQ_STATUS, and
// variant 2 STATUS one cycle after the finish. Every run checks each
// instance's operations and the rise of irq_o to the cycle.
task automatic rc_figures_run(input int en, input logic [NumMems-1:0] mems,
                              input int unsigned budget, input int variant, input string what,
                              output rc_plan_t plan);
  int stop_inst, stop_ops;
  rc_irq_rise = 0;
  rc_launch(en, mems, budget, what);
  if (rc_dpi_predict(en, -1, 0) < 0) tb_error({what, ": the C model refuses the enables"});
  plan = rc_plan(en, rc_decision_at(rc_start_cycle));

  // Reads around each change
  case (variant)
    0: begin
      rc_probe(plan.decision + RcDecisionToOp - 1, RcRegStatus, RcStatusResult, '0,
               "RC_STATUS one cycle after the launch decision");
      for (int i = 0; i < NumRcInsts; i++)
      if (en[i])
        rc_probe(plan.last[i] + RcOpToNext - 1, RcRegStatus, RcStatusResult, rc_status_through(
                 en, i - 1, 1'b1), $sformatf(
                 "RC_STATUS two cycles after the last operation of %s", rc_inst_name(i)));
      rc_probe(plan.finish + RcFinishToIdle, RegStatus, 32'h1 << StatusBusy, '0,
               "STATUS two cycles after the finish");
    end
    1: begin
      rc_probe(plan.decision + RcDecisionToOp, RcRegStatus, RcStatusResult, 32'h1 << RcStatusBusy,
               "RC_STATUS two cycles after the launch decision");
      for (int i = 0; i < NumRcInsts; i++)
      if (en[i])
        rc_probe(plan.last[i] + RcOpToNext, RcRegStatus, RcStatusResult, rc_status_through(
                 en, i, i != plan.final_inst), $sformatf(
                 "RC_STATUS three cycles after the last operation of %s", rc_inst_name(i)));
      rc_probe(plan.finish + RcFinishToIrq, RegIrqStatus, 32'h1 << IrqDone, 32'h1 << IrqDone,
               "IRQ_STATUS three cycles after the finish");
    end
    default:
    rc_probe(plan.finish + RcFinishToIdle - 1, RegStatus, 32'h1 << StatusBusy, 32'h1 << StatusBusy,
             "STATUS one cycle after the finish");
  endcase
  rc_probe_reads(what);
  run_wait(200_000);
  rc_check_run(en, what, 0, stop_inst, stop_ops);

  // Operations and irq_o
  for (int i = 0; i < NumRcInsts; i++) begin
    longint unsigned first, last;
    if (!en[i]) continue;
    first = rc_op_at(i, 0);
    last  = rc_op_at(i, int'(rc_len(i)) - 1);
    tb_check(first == plan.first[i] && last == plan.last[i], $sformatf(
             "%s: %s issued in cycles %0d to %0d after the CMD.START access, the figures give %0d to %0d",
             what,
             rc_inst_name(
                 i
             ),
             first - rc_start_cycle,
             last - rc_start_cycle,
             plan.first[i] - rc_start_cycle,
             plan.last[i] - rc_start_cycle
             ));
  end
  tb_check(rc_irq_rise == plan.finish + RcFinishToIrq, $sformatf(
           "%s: irq_o rose %0d cycles after the CMD.START access, the figures give %0d",
           what,
           rc_irq_rise - rc_start_cycle,
           plan.finish + RcFinishToIrq - rc_start_cycle
           ));
  if (variant == 0) begin
    string spans;
    spans = "";
    for (int i = 0; i < NumRcInsts; i++)
    if (en[i])
      spans = {
        spans,
        $sformatf(
            ", %s %0d to %0d",
            rc_inst_name(
                i
            ),
            rc_op_at(
                i, 0
            ) - rc_start_cycle,
            rc_op_at(
                i, int'(rc_len(i)) - 1
            ) - rc_start_cycle
        )
      };
    $display("%s: cycles after the CMD.START access%s, irq_o %0d", what, spans,
             rc_irq_rise - rc_start_cycle);
  end
endtask

// Group 12 alone: the ROMs, two CAMs, and a ROM and a CAM with instances
// passed over between them, each with a failing instance
task automatic romcam_figures();
  int    configs[3] = '{RcRoms, 'h18, 'h21};
  string names  [3] = '{"ROMs", "CAMs 3 and 4", "ROM 0 and CAM 5"};
  rc_setup();
  rc_fault(0, RcFaultRomStale, 600, 0, 0);
  rc_fault(4, RcFaultCamLine1, 20, 0, 1);
  rc_fault(5, RcFaultCamCmpMismatch, 7, 3, 0);
  reg_write(RegIrqEnable, 32'h1 << IrqDone);
  foreach (configs[c]) begin
    for (int variant = 0; variant < 3; variant++) begin
      rc_plan_t plan;
      rc_figures_run(configs[c], '0, 8, variant, $sformatf(
                     "figures, %s, reads %0d", names[c], variant), plan);
    end
  end
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// Group 12 beside the trackers at budget 8: the trackers are the first group
// launched, after ten groups passed over, and group 12 is decided after group
// 11 and ends last
task automatic romcam_figures_srams();
  logic [NumMems-1:0] trk;
  trk = repair_group_mask(10);
  rc_setup();
  rc_fault(1, RcFaultRomFlip, 1000, 40, 0);
  rc_array_watch = 1'b1;
  rc_budget      = 8;
  reg_write(RegIrqEnable, 32'h1 << IrqDone);
  for (int variant = 0; variant < 3; variant++) begin
    rc_plan_t        plan;
    logic     [31:0] analysis_cycles;
    longint unsigned trk_first, trk_last, want;
    string what;
    what = $sformatf("figures beside the trackers, reads %0d", variant);
    rc_figures_run('h0A, trk, 8, variant, what, plan);
    rc_check_srams(trk, what);
    reg_read(RegAnalysisCycles, analysis_cycles);
    trk_first = '1;
    trk_last  = 0;
    for (int m = 40; m < 44; m++) begin
      if (rc_array_first[m] != 0 && rc_array_first[m] < trk_first) trk_first = rc_array_first[m];
      if (rc_array_last[m] > trk_last) trk_last = rc_array_last[m];
    end
    want = rc_start_cycle + 1 + RcStartToDecision + 10 + RcSramDecisionToOp;
    tb_check(trk_first == want, $sformatf(
             "%s: first tracker operation %0d cycles after the CMD.START access, the figures give %0d",
             what,
             trk_first - rc_start_cycle,
             want - rc_start_cycle
             ));
    tb_check(trk_last + RcSramOpToFinish + analysis_cycles[15:0] < plan.finish, $sformatf(
             "%s: test premise, the trackers finish in cycle %0d, after group 12 in %0d",
             what,
             trk_last + RcSramOpToFinish + analysis_cycles[15:0],
             plan.finish
             ));
    if (variant == 0)
      $display(
          "%s: trackers from %0d to %0d, analysis %0d",
          what,
          trk_first - rc_start_cycle,
          trk_last - rc_start_cycle,
          analysis_cycles[15:0]
      );
    fn_forget(trk);
  end
  reg_write(RegIrqEnable, 32'h0);
  rc_budget      = 0;
  rc_array_watch = 1'b0;
  quiesce(1'b0);
endtask

// BUDGET WRITTEN WHILE GROUP 12 RUNS
// CAM 2 beside trackers 40 and 41 at budget 3, with BUDGET 1 written while
// both run: CAM 2 keeps its charge and the trackers their pass of two. The
// next run launches with budget 1, so the trackers run one at a time and
// group 12 is launched in the cycle after their finish. BUDGET 3 written
// while CAM 2 runs alone puts the third run back beside them. Checkerboard
// keeps the passes short.
task automatic romcam_budget_write();
  logic [NumMems-1:0] trk;
  int stop_inst, stop_ops;
  trk = NumMems'(2'b11) << 40;
  rc_setup();
  rc_fault(2, RcFaultCamLine0, 40, 0, 0);
  rc_array_watch = 1'b1;
  run_setup(ModeTest, 1, 3, AlgoChecker, trk);
  reg_write(RcRegEn, 32'h04);
  for (int r = 0; r < 3; r++) begin
    int unsigned budget;
    longint unsigned write_cycle, trk_last, rc_first, want;
    logic  [31:0] analysis_cycles;
    string        what;
    bit           err;
    budget       = r == 1 ? 1 : 3;
    what         = $sformatf("budget write, run %0d at budget %0d", r, budget);
    rc_budget    = budget;
    active_limit = budget == 1 ? 1 : 2;
    rc_restart(what);
    reg_expect(RegBudget, 32'(budget), 32'h3F, {what, ": BUDGET at the start"});

    // BUDGET 1, then 3, written once CAM 2 has issued 200 operations
    write_cycle = 0;
    if (r < 2) begin
      rc_wait_ops(2, 200, what);
      apb_write(RegBudget, r == 0 ? 32'd1 : 32'd3, err);
      write_cycle = apb_rsp_cycle;
      tb_check(!err, {what, ": BUDGET refused while group 12 runs"});
    end
    run_wait(200_000);
    rc_check_run('h04, what, 0, stop_inst, stop_ops);
    rc_check_srams(trk, what);

    // Group 12 launched by the budget of its launch
    reg_read(RegAnalysisCycles, analysis_cycles);
    trk_last = rc_array_last[40] > rc_array_last[41] ? rc_array_last[40] : rc_array_last[41];
    rc_first = rc_op_at(2, 0);
    if (budget == 1)
      want = trk_last + RcSramOpToFinish + analysis_cycles[15:0] + RcSramFinishToFree + RcDecisionToOp;
    else want = rc_decision_at(rc_start_cycle) + RcDecisionToOp;
    tb_check(rc_first == want, $sformatf(
             "%s: CAM 2 started %0d cycles after the CMD.START access, the trackers ended at %0d with analysis %0d, the figures give %0d",
             what,
             rc_first - rc_start_cycle,
             trk_last - rc_start_cycle,
             analysis_cycles[15:0],
             want - rc_start_cycle
             ));
    if (budget == 1)
      tb_check(rc_array_last[40] < rc_array_first[41] || rc_array_last[41] < rc_array_first[40],
               $sformatf(
               "%s: trackers tested in cycles %0d to %0d and %0d to %0d, one at a time expected",
               what,
               rc_array_first[40] - rc_start_cycle,
               rc_array_last[40] - rc_start_cycle,
               rc_array_first[41] - rc_start_cycle,
               rc_array_last[41] - rc_start_cycle
               ));
    else
      tb_check(rc_first < rc_array_last[40] && rc_first < rc_array_last[41], $sformatf(
               "%s: CAM 2 started in cycle %0d, not beside the trackers", what, rc_first));

    // The write left the trackers and CAM 2 running as launched
    if (r == 0)
      tb_check(
          rc_array_last[40] > write_cycle && rc_array_last[41] > write_cycle &&
                   rc_first < write_cycle,
          $sformatf(
          "%s: test premise, BUDGET written in cycle %0d, trackers tested up to %0d and %0d, CAM 2 from %0d",
          what,
          write_cycle,
          rc_array_last[40],
          rc_array_last[41],
          rc_first
          ));
    if (r == 1)
      tb_check(write_cycle > trk_last && write_cycle > rc_first, $sformatf(
               "%s: test premise, BUDGET written in cycle %0d, trackers tested up to %0d, CAM 2 from %0d",
               what,
               write_cycle,
               trk_last,
               rc_first
               ));
    $display("%s: CAM 2 from %0d, trackers up to %0d, analysis %0d, BUDGET written in %0d", what,
             rc_first - rc_start_cycle, trk_last - rc_start_cycle, analysis_cycles[15:0],
             write_cycle == 0 ? 0 : write_cycle - rc_start_cycle);
    fn_forget(trk);
  end
  rc_budget      = 0;
  active_limit   = 0;
  rc_array_watch = 1'b0;
  quiesce(1'b0);
endtask

// RC_EN written in the level run of a Vmin sweep is accepted, the sweep
// tests no ROM or CAM and leaves every RC_* register, and the next
// CMD.START tests the instances written
task automatic romcam_rc_en_sweep();
  vmin_cfg_t           cfg;
  vmin_status_t        status;
  logic         [31:0] data;
  int stop_inst, stop_ops;
  bit err;
  rc_setup();
  rc_fault(1, RcFaultRomFlip, 5, 5, 1);
  rc_run('h02, '0, 8, "ROM 1 before the sweep");

  // The sweep, with RC_EN written in its first level run
  vmin_dpi_reset();
  reg_defaults();
  cfg = vmin_cfg(repair_group_mask(10), 30, 20, 10);
  rc_begin();
  vmin_start(cfg, "RC_EN written during a sweep");
  vmin_wait_step(2, "RC_EN written during a sweep");
  apb_write(RcRegEn, 32'h30, err);
  tb_check(!err, "RC_EN write refused during a sweep");
  vmin_status(status);
  tb_check(
      status.busy == 1 && status.step == 2, $sformatf(
      "test premise, VMIN_STATUS busy %0d step %0d after the RC_EN write", status.busy, status.step
      ));
  reg_expect(RcRegEn, 32'h30, 32'hFFFF_FFFF, "RC_EN written during a sweep");
  vmin_wait_end("RC_EN written during a sweep");
  vmin_check(cfg, -1, 0, -1, 1'b1, "RC_EN written during a sweep");
  tb_check(rc_dpi_trace_len() == 0, $sformatf(
           "the sweep made %0d ROM and CAM accesses", rc_dpi_trace_len()));
  rc_check_regs("after the sweep with RC_EN written");
  reg_expect(RcRegEn, 32'h30, 32'hFFFF_FFFF, "RC_EN after the sweep");
  fn_forget(repair_group_mask(10));

  // The next start tests CAMs 4 and 5
  rc_begin();
  run_setup(ModeTest, 1, 8, AlgoMarchCm, '0);
  reg_write(RegIrqStatus, 32'h1);
  apb_write(RegCmd, 32'h1, err);
  tb_check(!err, "CMD.START refused after the sweep");
  run_wait(200_000);
  rc_check_run('h30, "the run after the sweep", 0, stop_inst, stop_ops);
  reg_read(RcRegStatus, data);
  tb_check(data[5:0] == 6'h30, $sformatf(
           "RC_STATUS 0x%08h after the run, CAMs 4 and 5 done alone expected", data));
  quiesce(1'b0);
endtask

// RC_STATUS during the cleanup of a stopped CAM. CAM 2 fails in phase 1 and
// is stopped in the searches of phase 3. Through its 64 cleanup writes the
// registers show BUSY, the CAM not yet done and its first failure and count,
// and three cycles after the last write its failure and BUSY low, each read
// on both sides of its cycle as in the figures test.
task automatic romcam_cleanup_busy();
  rc_setup();
  reg_write(RegIrqEnable, 32'h1 << IrqDone);
  for (int variant = 0; variant < 3; variant++) begin
    longint unsigned stop_cycle, clean_first, clean_last, finish, mid;
    int stop_inst, stop_ops, clean_index, scanned;
    string what;
    what = $sformatf("cleanup of a stopped CAM 2, reads %0d", variant);
    rc_dpi_fault_clear(-1);
    rc_fault(2, RcFaultCamCell, 8, 5, 1);
    rc_irq_rise = 0;
    rc_launch('h0C, '0, 8, what);
    rc_stop_at(2, RcPhaseStart[3] + 70, what, stop_cycle);

    // The cleanup opens with the first write of an invalid entry after the stop
    clean_index = -1;
    scanned     = rc_ops_of(2);
    while (clean_index < 0) begin
      @(negedge clk);
      for (int n = scanned; n < rc_ops_of(2) && clean_index < 0; n++) begin
        int inst, kind, addr, valid;
        longint unsigned data;
        rc_dpi_trace_op(rc_inst_index[2][n], inst, kind, addr, data, valid);
        if (kind == 1 && valid == 0) clean_index = n;
      end
      scanned = rc_ops_of(2);
      if (cycle > stop_cycle + 1000) begin
        tb_fatal({what, ": no cleanup write seen"});
        break;
      end
    end
    clean_first = rc_op_at(2, clean_index);
    clean_last  = clean_first + RcCleanupOps - 1;
    finish      = clean_last + RcOpToFinish;
    mid         = clean_first + 24;
    if (rc_dpi_predict('h0C, 2, clean_index) < 0)
      tb_error({what, ": the C model refuses the stop"});
    tb_check(rc_dpi_pred_status(2) == 2, {what, ": test premise, CAM 2 passes in the C model"});

    // Reads in the cleanup, then around its end
    rc_probe(mid, RcRegStatus, RcStatusResult, 32'h1 << RcStatusBusy, "RC_STATUS in the cleanup");
    rc_probe(mid + 3, RcRegFirst, 32'hFFFF_FFFF, rc_want_first(), "RC_FIRST in the cleanup");
    rc_probe(mid + 6, RcRegCount, 32'hFFFF_FFFF, 32'(rc_dpi_pred_count()),
             "RC_COUNT in the cleanup");
    case (variant)
      0: begin
        rc_probe(finish - 1, RcRegStatus, RcStatusResult, 32'h1 << RcStatusBusy,
                 "RC_STATUS two cycles after the last cleanup write");
        rc_probe(finish + RcFinishToIdle, RegStatus, 32'h1 << StatusBusy, '0,
                 "STATUS two cycles after the finish");
      end
      1: begin
        rc_probe(finish, RcRegStatus, RcStatusResult, rc_status_through('h0C, NumRcInsts, 1'b0),
                 "RC_STATUS three cycles after the last cleanup write");
        rc_probe(finish + RcFinishToIrq, RegIrqStatus, 32'h1 << IrqDone, 32'h1 << IrqDone,
                 "IRQ_STATUS three cycles after the finish");
      end
      default:
      rc_probe(finish + RcFinishToIdle - 1, RegStatus, 32'h1 << StatusBusy, 32'h1 << StatusBusy,
               "STATUS one cycle after the finish");
    endcase
    rc_probe_reads(what);
    run_wait(200_000);
    rc_check_run('h0C, what, stop_cycle, stop_inst, stop_ops);

    // The cleanup's writes, one a cycle, end the group
    tb_check(stop_inst == 2 && stop_ops == clean_index && rc_ops_of(2
             ) == clean_index + RcCleanupOps && rc_op_at(2, rc_ops_of(2) - 1) == clean_last,
             $sformatf(
             "%s: stop after %0d operations, cleanup from operation %0d in cycle %0d, %0d operations ending in cycle %0d, %0d writes in 64 cycles expected",
             what,
             stop_ops,
             clean_index,
             clean_first,
             rc_ops_of(
                 2
             ),
             rc_op_at(
                 2, rc_ops_of(2) - 1
             ),
             RcCleanupOps
             ));
    tb_check(rc_ops_of(3) == 0, $sformatf("%s: CAM 3 issued %0d operations", what, rc_ops_of(3)));
    tb_check(rc_irq_rise == finish + RcFinishToIrq, $sformatf(
             "%s: irq_o rose %0d cycles after the last cleanup write, the figures give %0d",
             what,
             rc_irq_rise - clean_last,
             RcOpToFinish + RcFinishToIrq
             ));
    reg_expect(RegStatus, 32'h1 << StatusStopped, 32'h1 << StatusStopped, {what, ": STATUS.STOPPED"
               });
  end
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// CMD.STOP in the power-on self-test while group 12 runs. Every SRAM group
// has ended by then. CAM 3 is stopped in phase 2 and cleaned up, the
// instances before it pass, the later ones read not run, and the self-test
// ends done and failed with ready_o three cycles after the group's finish.
task automatic romcam_selftest_stop();
  longint unsigned stop_cycle, finish, sram_last;
  logic [NumMems-1:0] done, fail;
  int stop_inst, stop_ops;
  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");
  rc_dpi_reset();
  repair_clear_faults();
  rc_begin();
  rc_dpi_core_reset();
  tb_reset(8);
  rc_ready_rise  = 0;
  rc_loaded_rise = 0;
  rc_stop_at(3, 900, "CMD.STOP in the self-test", stop_cycle);
  for (int n = 0; n < 30000 && ready !== 1'b1; n++) tb_idle(100);
  tb_check(ready === 1'b1, "ready_o did not rise after the stopped self-test");
  tb_idle(4);
  rc_check_run(RcAll, "CMD.STOP in the self-test", stop_cycle, stop_inst, stop_ops);
  tb_check(stop_inst == 3 && stop_ops >= 900 && stop_ops < int'(RcPhaseStart[3]), $sformatf(
           "CMD.STOP in the self-test: stopped after operation %0d of %s",
           stop_ops,
           stop_inst >= 0 ? rc_inst_name(
               stop_inst
           ) : "no instance"
           ));
  for (int i = 0; i < NumRcInsts; i++)
    tb_check(rc_dpi_pred_status(i) == (i < 3 ? 1 : 0), $sformatf(
             "CMD.STOP in the self-test: test premise, %s status %0d in the C model",
             rc_inst_name(
                 i
             ),
             rc_dpi_pred_status(
                 i
             )
             ));

  // Every SRAM group had ended, and the self-test ends done, failed and stopped
  sram_last = 0;
  for (int m = 0; m < NumMems; m++) if (rc_sram_last[m] > sram_last) sram_last = rc_sram_last[m];
  tb_check(sram_last < stop_cycle, $sformatf(
           "CMD.STOP in the self-test: test premise, SRAM tested up to cycle %0d, stop in %0d",
           sram_last,
           stop_cycle
           ));
  run_summary(done, fail);
  tb_check(done == '1 && fail == '0, $sformatf(
           "CMD.STOP in the self-test: DONE 0x%012h FAIL 0x%012h, every memory passing expected",
           done,
           fail
           ));
  reg_expect(RegIstStatus, (32'h1 << IstSelftestDone) | (32'h1 << IstSelftestFail), 32'h7F,
             "IST_STATUS after a stopped self-test");
  reg_expect(RegStatus, 32'h1 << StatusStopped, (32'h1 << StatusStopped) | 32'h1,
             "STATUS after a stopped self-test");
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after a stopped self-test");

  // ready_o rises with IRQ_STATUS.DONE, three cycles after the last cleanup write
  finish = rc_op_at(3, rc_ops_of(3) - 1) + RcOpToFinish;
  tb_check(rc_ready_rise == finish + RcFinishToIrq, $sformatf(
           "CMD.STOP in the self-test: ready_o rose in cycle %0d, the last cleanup write in %0d, %0d cycles after it expected",
           rc_ready_rise,
           finish - RcOpToFinish,
           RcOpToFinish + RcFinishToIrq
           ));
  rc_check_invalid(3, "after the stopped self-test");
endtask

// DISPATCH
task automatic romcam_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "romcam_rom_pass":               romcam_rom_pass();
    "romcam_rom_faults":             romcam_rom_faults();
    "romcam_cam_faults":             romcam_cam_faults();
    "romcam_first_over_instances":   romcam_first_over_instances();
    "romcam_functional":             romcam_functional();
    "romcam_group_alone":            romcam_group_alone();
    "romcam_budget":                 romcam_budget();
    "romcam_selftest":               romcam_selftest();
    "romcam_ist":                    romcam_ist();
    "romcam_no_sweep_dump_repair":   romcam_no_sweep_dump_repair();
    "romcam_sweep_mem_en_zero":      romcam_sweep_mem_en_zero();
    "romcam_cam_invalid_after_full": romcam_cam_invalid_after_full();
    "romcam_stop_each_cam_phase":    romcam_stop_each_cam_phase();
    "romcam_stop":                   romcam_stop();
    "romcam_signature_valid_flag":   romcam_signature_valid_flag();
    "romcam_reset":                  romcam_reset();
    "romcam_tap_reset":              romcam_tap_reset();
    "romcam_requests":               romcam_requests();
    "romcam_random":                 romcam_random();
    "romcam_figures":                romcam_figures();
    "romcam_repair_waits":           romcam_repair_waits();
    "romcam_ist_ack_drop":           romcam_ist_ack_drop();
    "romcam_run_settings":           romcam_run_settings();
    "romcam_ist_stops":              romcam_ist_stops();
    "romcam_figures_srams":          romcam_figures_srams();
    "romcam_budget_write":           romcam_budget_write();
    "romcam_rc_en_sweep":            romcam_rc_en_sweep();
    "romcam_cleanup_busy":           romcam_cleanup_busy();
    "romcam_selftest_stop":          romcam_selftest_stop();
    default:                         found = 1'b0;
  endcase
endtask
