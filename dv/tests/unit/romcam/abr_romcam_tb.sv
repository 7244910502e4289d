// Unit testbench of the ROM and CAM test unit with its collars and arrays, against the C model.
`include "abr_verdict.svh"

module abr_romcam_tb;
  timeunit 1ns; timeprecision 1ps;
  import abr_pkg::*;
  import abr_romcam_pkg::*;

  `include "abr_rom_signature.svh"

  // Overridden for the build with RomSignature at zero
  parameter logic [NumRoms-1:0][RomBits-1:0] RomSignature = TbRomSignature;

  localparam int unsigned WatchdogCycles = 60_000_000;
  localparam int unsigned RandomRuns = 3000;
  localparam int unsigned RandomSeed = 5309;
  localparam int unsigned CheckLat = 3;  // last operation to its status, and to the end
  localparam int unsigned IdleGap = 2;  // idle cycles between two instances
  localparam int unsigned Tail = 6;  // cycles watched after a group ends
  localparam int unsigned CleanupOps = CamEntries;
  localparam int unsigned CountMax = 255;
  localparam int AllInsts = 'h3F;
  localparam int Roms = 'h03;
  localparam int Cams = 'h3C;
  // First operation of each CAM phase, phase 1 to 6, and the end
  localparam int unsigned PhaseStart[8] = '{0, 0, 640, 1280, 1393, 1506, 1634, 1699};

  // C MODEL
  import "DPI-C" function void abr_rc_reset();
  import "DPI-C" function longint unsigned abr_rc_rom_seed(input int inst);
  import "DPI-C" function void abr_rc_rom_load(
    input int              inst,
    input longint unsigned seed
  );
  import "DPI-C" function void abr_rc_rom_poke(
    input int              inst,
    input int              addr,
    input longint unsigned data
  );
  import "DPI-C" function longint unsigned abr_rc_rom_word(
    input int inst,
    input int addr
  );
  import "DPI-C" function longint unsigned abr_rc_rom_signature(input int inst);
  import "DPI-C" function void abr_rc_set_expected_signature(
    input int              inst,
    input longint unsigned sig
  );
  import "DPI-C" function longint unsigned abr_rc_rom_expect(
    input int inst,
    input int addr
  );
  import "DPI-C" function void abr_rc_cam_fill(
    input int inst,
    input int mode,
    input int seed
  );
  import "DPI-C" function longint unsigned abr_rc_cam_peek(
    input int inst,
    input int entry
  );
  import "DPI-C" function longint unsigned abr_rc_cam_expect_search(
    input int              inst,
    input longint unsigned key
  );
  import "DPI-C" function void abr_rc_fault_clear(input int inst);
  import "DPI-C" function int abr_rc_fault_add(
    input int inst,
    input int kind,
    input int where,
    input int other,
    input int value
  );
  import "DPI-C" function int abr_rc_fault_classes(input int inst);
  import "DPI-C" function int abr_rc_bad_accesses();
  import "DPI-C" function void abr_rc_run_begin();
  import "DPI-C" function int abr_rc_predict(
    input int en,
    input int stop_inst,
    input int stop_ops
  );
  import "DPI-C" function void abr_rc_run_end();
  import "DPI-C" function void abr_rc_core_reset();
  import "DPI-C" function int abr_rc_pred_status(input int inst);
  import "DPI-C" function void abr_rc_pred_first(
    output int valid,
    output int inst,
    output int phase,
    output int elem,
    output int index,
    output int pos
  );
  import "DPI-C" function int abr_rc_pred_count();
  import "DPI-C" function void abr_rc_pred_sig(
    output int              valid,
    output int              rom,
    output longint unsigned sig
  );
  import "DPI-C" function int abr_rc_pred_ops();
  import "DPI-C" function void abr_rc_pred_op(
    input  int              index,
    output int              inst,
    output int              kind,
    output int              addr,
    output longint unsigned data,
    output int              valid
  );
  import "DPI-C" function longint unsigned abr_rc_pred_cam(
    input int inst,
    input int entry
  );
  import "DPI-C" function int abr_rc_trace_len();
  import "DPI-C" function void abr_rc_trace_op(
    input  int              index,
    output int              inst,
    output int              kind,
    output int              addr,
    output longint unsigned data,
    output int              valid
  );
  import "DPI-C" function longint unsigned abr_rc_trace_result(input int index);
  import "DPI-C" function int abr_rc_trace_diff();
  import "DPI-C" function void abr_rc_trace_stop(
    input  int en,
    output int stop_inst,
    output int stop_ops
  );
  import "DPI-C" function longint unsigned abr_rc_pattern(input int entry);

  // Operation kinds, status codes and fault kinds of the model
  localparam int OpRomRead = 0;
  localparam int OpCamWrite = 1;
  localparam int OpCamRead = 2;
  localparam int OpCamSearch = 3;
  localparam int StatusNotRun = 0;
  localparam int StatusFailed = 2;
  localparam int FaultRomFlip = 0;
  localparam int FaultRomOutput = 1;
  localparam int FaultRomAlias = 2;
  localparam int FaultRomStale = 3;
  localparam int FaultCamCell = 4;
  localparam int FaultCamCmpMatch = 5;
  localparam int FaultCamCmpMismatch = 6;
  localparam int FaultCamLine0 = 7;
  localparam int FaultCamLine1 = 8;
  localparam int FaultCamShort = 9;
  localparam int FaultCamValid = 10;
  localparam int FaultCamWrite = 11;
  localparam longint unsigned ValidBit = 64'h1_0000_0000_0000;

  // CLOCK AND RESET
  // The reset falls after time zero so that it is seen as an edge. The unit
  // takes the core and macro resets of the chip's synchronizer.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic core_rst_n;
  logic macro_rst_n;

  always #5 clk = ~clk;

  abr_reset_sync u_reset_sync (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_no      (core_rst_n),
      .rst_macro_no(macro_rst_n)
  );

  // DUT
  logic                                            start = 1'b0;
  logic          [NumRcInsts-1:0]                  en = '0;
  logic                                            stop = 1'b0;
  logic                                            clear = 1'b0;
  logic                                            busy;
  logic                                            done;
  logic          [NumRcInsts-1:0]                  inst_done;
  logic          [NumRcInsts-1:0]                  inst_fail;
  abr_rc_first_t                                   first;
  logic          [  RcCountW-1:0]                  count;
  logic          [     MisrW-1:0]                  sig;
  logic                                            sig_valid;
  logic                                            sig_rom;
  logic          [NumRcInsts-1:0]                  test;
  abr_rc_cmd_t                                     cmd;
  logic          [   NumRoms-1:0][    RomBits-1:0] rom_rdata;
  logic          [   NumCams-1:0][CamWordBits-1:0] cam_rdata;
  logic          [   NumCams-1:0][ CamEntries-1:0] cam_match;

  // Functional ports of the home node
  logic          [   NumRoms-1:0]                  fn_rom_en = '0;
  logic          [   NumRoms-1:0][   RomAddrW-1:0] fn_rom_addr = '0;
  logic          [   NumCams-1:0]                  fn_cam_we = '0;
  logic          [   NumCams-1:0][  CamEntryW-1:0] fn_cam_wentry = '0;
  logic          [   NumCams-1:0][    CamBits-1:0] fn_cam_wdata = '0;
  logic          [   NumCams-1:0]                  fn_cam_wvalid = '0;
  logic          [   NumCams-1:0]                  fn_cam_find = '0;
  logic          [   NumCams-1:0][    CamBits-1:0] fn_cam_key = '0;

  abr_romcam #(
      .RomSignature(RomSignature)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (core_rst_n),
      .rst_macro_ni(macro_rst_n),
      .start_i     (start),
      .en_i        (en),
      .stop_i      (stop),
      .clear_i     (clear),
      .busy_o      (busy),
      .done_o      (done),
      .inst_done_o (inst_done),
      .inst_fail_o (inst_fail),
      .first_o     (first),
      .count_o     (count),
      .sig_o       (sig),
      .sig_valid_o (sig_valid),
      .sig_rom_o   (sig_rom),
      .test_o      (test),
      .cmd_o       (cmd),
      .rom_rdata_i (rom_rdata),
      .cam_rdata_i (cam_rdata),
      .cam_match_i (cam_match)
  );

  // MACRO PINS AT A RESET
  // The pins of the macro under test must hold from the fall of rst_n to the
  // next rising edge. The first change after pin_from is stamped.
  int      pin_inst = -1;
  realtime pin_from = 0;
  realtime pin_change = -1;

  function automatic void pin_seen(input int inst);
    if (inst == pin_inst && pin_change < 0 && $realtime >= pin_from) pin_change = $realtime;
  endfunction

  for (genvar r = 0; r < NumRoms; r++) begin : g_rom
    logic                ram_en;
    logic [RomAddrW-1:0] ram_addr;

    abr_rom_collar u_collar (
        .test_i    (test[r]),
        .cmd_i     (cmd),
        .fn_en_i   (fn_rom_en[r]),
        .fn_addr_i (fn_rom_addr[r]),
        .ram_en_o  (ram_en),
        .ram_addr_o(ram_addr)
    );

    abr_rom_ram #(
        .Inst(r)
    ) u_ram (
        .clk_i  (clk),
        .en_i   (ram_en),
        .addr_i (ram_addr),
        .rdata_o(rom_rdata[r])
    );

    always @(test[r] or ram_en or ram_addr) pin_seen(r);
  end

  for (genvar p = 0; p < NumCams; p++) begin : g_cam
    logic                 ram_we;
    logic [CamEntryW-1:0] ram_wentry;
    logic [  CamBits-1:0] ram_wdata;
    logic                 ram_wvalid;
    logic                 ram_re;
    logic [CamEntryW-1:0] ram_rentry;
    logic                 ram_search;
    logic [  CamBits-1:0] ram_key;

    abr_cam_collar u_collar (
        .test_i      (test[NumRoms+p]),
        .cmd_i       (cmd),
        .fn_we_i     (fn_cam_we[p]),
        .fn_wentry_i (fn_cam_wentry[p]),
        .fn_wdata_i  (fn_cam_wdata[p]),
        .fn_wvalid_i (fn_cam_wvalid[p]),
        .fn_search_i (fn_cam_find[p]),
        .fn_key_i    (fn_cam_key[p]),
        .ram_we_o    (ram_we),
        .ram_wentry_o(ram_wentry),
        .ram_wdata_o (ram_wdata),
        .ram_wvalid_o(ram_wvalid),
        .ram_re_o    (ram_re),
        .ram_rentry_o(ram_rentry),
        .ram_search_o(ram_search),
        .ram_key_o   (ram_key)
    );

    abr_cam_ram #(
        .Inst(NumRoms + p)
    ) u_ram (
        .clk_i   (clk),
        .we_i    (ram_we),
        .wentry_i(ram_wentry),
        .wdata_i (ram_wdata),
        .wvalid_i(ram_wvalid),
        .re_i    (ram_re),
        .rentry_i(ram_rentry),
        .rdata_o (cam_rdata[p]),
        .search_i(ram_search),
        .key_i   (ram_key),
        .match_o (cam_match[p])
    );

    always @(test[NumRoms+p] or ram_we or ram_wentry or ram_wdata or ram_wvalid or ram_re or
             ram_rentry or ram_search or ram_key) begin
      pin_seen(NumRoms + p);
    end
  end

  // CHECKS
  // Premises about the model or the stimulus call fail() alone, and the
  // every-cycle monitors count apart from the test's own checks.
  string       test_name = "";
  string       first_error = "";
  int          errors = 0;
  longint      checks = 0;
  longint      monitor_checks = 0;
  int unsigned cycle = 0;
  int          verbose = 0;

  `ABR_FAIL_AT_CYCLE
  `ABR_CHECK
  `ABR_MONITOR_CHECK
  `ABR_ABORT

  // The message of a monitor check is formatted only when it fails
  `define RC_MONITOR(ok, text) begin if (ok) monitor_checks++; else monitor_check(1'b0, text); end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) abort("cycle watchdog expired");
  end

  function automatic bit chance(input int one_in);
    return $urandom_range(one_in - 1) == 0;
  endfunction

  function automatic int unsigned inst_len(input int inst);
    return inst < int'(NumRoms) ? RomReads : CamOps;
  endfunction

  function automatic string inst_name(input int inst);
    return inst < int'(NumRoms) ? $sformatf("ROM %0d", inst) : $sformatf("CAM %0d", inst);
  endfunction

  function automatic string first_text(input abr_rc_first_t f);
    if (!f.valid) return "none";
    return $sformatf(
        "instance %0d phase %0d element %0d index %0d position %0d",
        f.inst,
        f.phase,
        f.elem,
        f.index,
        f.pos
    );
  endfunction

  function automatic bit first_equal(input abr_rc_first_t seen, input abr_rc_first_t want);
    if (!want.valid) return seen.valid === 1'b0;
    return seen === want;
  endfunction

  function automatic void fault(input int inst, input int kind, input int where, input int other,
                                input int value);
    if (abr_rc_fault_add(inst, kind, where, other, value) != 0)
      fail($sformatf(
           "fault refused by the model: instance %0d kind %0d at %0d, %0d", inst, kind, where, other
           ));
  endfunction

  // PREDICTIONS
  typedef struct {
    logic [NumRcInsts-1:0] done;
    logic [NumRcInsts-1:0] fail;
    abr_rc_first_t         first;
    int                    count;
    bit                    sig_valid;
    bit                    sig_rom;
    logic [MisrW-1:0]      sig;
  } pred_t;

  // Results of the model's last prediction
  function automatic pred_t pred_take();
    pred_t p;
    int valid, inst, phase, elem, index, pos, rom;
    longint unsigned signature;
    p.done = '0;
    p.fail = '0;
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      int status;
      status    = abr_rc_pred_status(i);
      p.done[i] = status != StatusNotRun;
      p.fail[i] = status == StatusFailed;
    end
    abr_rc_pred_first(valid, inst, phase, elem, index, pos);
    p.first = '0;
    if (valid != 0) begin
      p.first.valid = 1'b1;
      p.first.inst  = RcInstW'(inst);
      p.first.phase = abr_rc_phase_e'(3'(phase));
      p.first.elem  = 3'(elem);
      p.first.index = CamEntryW'(index);
      p.first.pos   = CamEntryW'(pos);
    end
    p.count = abr_rc_pred_count();
    abr_rc_pred_sig(valid, rom, signature);
    p.sig_valid = valid != 0;
    p.sig_rom   = rom == 1;
    p.sig       = signature;
    return p;
  endfunction

  // PLAN OF A RUN
  // Cycle of operation k of an instance in an unstopped run launched in cycle s
  function automatic longint plan_cycle(input int en_mask, input longint s, input int inst,
                                        input int k);
    longint c = s + 1;
    for (int i = 0; i < inst; i++) if (en_mask[i]) c += longint'(inst_len(i) + IdleGap);
    return c + k;
  endfunction

  // Operations of that run up to cycle c, cleanups aside
  function automatic int plan_issued(input int en_mask, input longint s, input longint c);
    int n = 0;
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      longint f;
      if (!en_mask[i]) continue;
      f = plan_cycle(en_mask, s, i, 0);
      if (c >= f) n += (c - f + 1 >= longint'(inst_len(i))) ? int'(inst_len(i)) : int'(c - f + 1);
    end
    return n;
  endfunction

  // Stop point after a number of operations
  function automatic void split_issued(input int en_mask, input int total, output int stop_inst,
                                       output int stop_ops);
    stop_inst = -1;
    stop_ops  = 0;
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      if (!en_mask[i]) continue;
      if (total < int'(inst_len(i))) begin
        stop_inst = i;
        stop_ops  = total;
        return;
      end
      total -= int'(inst_len(i));
    end
  endfunction

  function automatic int issued_of(input int en_mask, input int stop_inst, input int stop_ops);
    int n = 0;
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      if (!en_mask[i]) continue;
      if (i == stop_inst) return n + stop_ops;
      n += int'(inst_len(i));
    end
    return n;
  endfunction

  // OPERATION MONITOR
  // Each access is stamped with the cycle that its clock edge ends. An access
  // of an instance of the run in progress is taken as the unit's, and any
  // other must be one that the port driver made.
  longint op_cycle[$];
  int     op_inst [$];
  // Fixed arrays, because Verilator copies a whole queue that is pushed
  // through an array index
  localparam int unsigned MaxInstOps = RomReads + CleanupOps;
  int          inst_index        [NumRcInsts] [MaxInstOps];
  int          inst_ops          [NumRcInsts];
  int          run_en = 0;
  int          unit_ops_now = 0;
  bit          touched           [NumRcInsts];
  bit          read_touched      [   NumCams];
  logic [63:0] out_last          [NumRcInsts];
  logic [63:0] read_last         [   NumCams];
  bit          hold_armed = 1'b0;

  typedef struct {
    int              kind;
    int              addr;
    longint unsigned data;
    int              valid;
    longint          at;
  } fn_op_t;

  fn_op_t fn_expect                                                           [NumRcInsts][$];
  int     fn_served = 0;  // accesses the driver made that must reach an array
  int     fn_dropped = 0;  // accesses made to an instance under test

  function automatic logic [63:0] out_of(input int inst);
    return inst < int'(NumRoms) ? 64'(rom_rdata[inst]) : 64'(cam_match[inst-NumRoms]);
  endfunction

  function automatic void fn_match(input int index, input int inst, input int kind, input int addr,
                                   input longint unsigned data, input int valid);
    fn_op_t want;
    if (fn_expect[inst].size() == 0) begin
      monitor_check(1'b0, $sformatf(
                    "%s: access kind %0d at %0d in cycle %0d made by neither the unit nor the home node",
                    inst_name(
                        inst
                    ),
                    kind,
                    addr,
                    op_cycle[index]
                    ));
      return;
    end
    want = fn_expect[inst].pop_front();
    `RC_MONITOR(
        want.kind == kind && want.addr == addr && want.data == data && want.valid == valid &&
            want.at == op_cycle[index],
        $sformatf(
        "%s: functional access kind %0d at %0d data 0x%012h valid %0d in cycle %0d reached the array as kind %0d at %0d data 0x%012h valid %0d in cycle %0d",
        inst_name(
            inst
        ),
        want.kind,
        want.addr,
        want.data,
        want.valid,
        want.at,
        kind,
        addr,
        data,
        valid,
        op_cycle[index]
        ))
  endfunction

  // New trace entries, any time after the edge that made them
  function automatic void sync_trace();
    int len;
    len = abr_rc_trace_len();
    for (int k = op_cycle.size(); k < len; k++) begin
      int inst, kind, addr, valid;
      longint unsigned data;
      logic [63:0] result, seen;
      abr_rc_trace_op(k, inst, kind, addr, data, valid);
      op_cycle.push_back(longint'(cycle) - 1);
      op_inst.push_back(inst);
      if (inst < 0 || inst >= int'(NumRcInsts)) begin
        fail($sformatf("trace entry %0d is lost or out of range", k));
        continue;
      end
      if (inst_ops[inst] < int'(MaxInstOps)) inst_index[inst][inst_ops[inst]] = k;
      else if (run_en[inst])
        fail($sformatf("%s: more than %0d accesses in the run", inst_name(inst), MaxInstOps));
      inst_ops[inst]++;
      if (run_en[inst]) unit_ops_now++;
      else fn_match(k, inst, kind, addr, data, valid);

      // Outputs against the array's return
      result = abr_rc_trace_result(k);
      if (kind == OpRomRead || kind == OpCamSearch) begin
        seen          = out_of(inst);
        touched[inst] = 1'b1;
      end else if (kind == OpCamRead) begin
        seen                       = 64'(cam_rdata[inst-NumRoms]);
        read_touched[inst-NumRoms] = 1'b1;
      end else begin
        continue;
      end
      `RC_MONITOR(seen === result, $sformatf(
                  "%s %s output 0x%016h after access %0d, the array returned 0x%016h",
                  inst_name(
                      inst
                  ),
                  kind == OpRomRead ? "read" : kind == OpCamRead ? "test read" : "match",
                  seen,
                  k,
                  result
                  ))
    end
  endfunction

  // PER-CYCLE RECORD
  typedef struct packed {
    logic [31:0]           cycle;
    logic                  busy;
    logic                  done;
    logic [NumRcInsts-1:0] inst_done;
    logic [NumRcInsts-1:0] inst_fail;
    abr_rc_first_t         first;
    logic [RcCountW-1:0]   count;
    logic [MisrW-1:0]      sig;
    logic                  sig_valid;
    logic                  sig_rom;
    logic [NumRcInsts-1:0] test;
  } snap_t;

  snap_t snaps            [$];
  bit    recording = 1'b0;

  always @(negedge clk) begin
    sync_trace();

    // One operation, one instance
    if (run_en != 0)
      `RC_MONITOR(unit_ops_now <= 1, $sformatf(
                  "%0d operations of the unit reached the arrays in one cycle", unit_ops_now))
    unit_ops_now = 0;
    `RC_MONITOR($onehot0(test), $sformatf("test_o 0x%02h is not one-hot", test))

    // Outputs held between reads
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      if (hold_armed && !touched[i])
        `RC_MONITOR(out_of(i) === out_last[i], $sformatf(
                    "%s output changed to 0x%016h from 0x%016h with no read or search",
                    inst_name(
                        i
                    ),
                    out_of(
                        i
                    ),
                    out_last[i]
                    ))
      out_last[i] = out_of(i);
      touched[i]  = 1'b0;
    end
    for (int p = 0; p < int'(NumCams); p++) begin
      if (hold_armed && !read_touched[p])
        `RC_MONITOR(64'(cam_rdata[p]) === read_last[p], $sformatf(
                    "CAM %0d read port changed with no read", p + NumRoms))
      read_last[p]    = 64'(cam_rdata[p]);
      read_touched[p] = 1'b0;
    end
    hold_armed = 1'b1;

    if (recording)
      snaps.push_back(snap_t
'{
                          cycle: 32'(cycle),
                          busy: busy,
                          done: done,
                          inst_done: inst_done,
                          inst_fail: inst_fail,
                          first: first,
                          count: count,
                          sig: sig,
                          sig_valid: sig_valid,
                          sig_rom: sig_rom,
                          test: test
                      });
  end

  // FUNCTIONAL-PORT DRIVER
  // Tests set the controls 1 ns after a rising edge and the driver drives the
  // ports at 2 ns, so a test's change applies in the same cycle. An access to
  // an instance of fn_ignored, the one under test, must never reach its array.
  bit                   fn_on = 1'b0;
  int                   fn_mask = 0;
  int                   fn_ignored = 0;
  int                   fn_rate = 3;
  logic [  CamBits-1:0] fn_pool        [NumCams] [4];
  logic [  NumRoms-1:0] req_rom = '0;
  logic [ RomAddrW-1:0] req_rom_addr   [NumRoms];
  logic [  NumCams-1:0] req_write = '0;
  logic [CamEntryW-1:0] req_entry      [NumCams];
  logic [  CamBits-1:0] req_data       [NumCams];
  logic                 req_valid      [NumCams];
  logic [  NumCams-1:0] req_find = '0;
  logic [  CamBits-1:0] req_key        [NumCams];

  function automatic void fn_note(input int inst, input int kind, input int addr,
                                  input longint unsigned data, input int valid);
    if (fn_ignored[inst]) begin
      fn_dropped++;
      return;
    end
    fn_expect[inst].push_back('{kind: kind, addr: addr, data: data, valid: valid, at: cycle});
    fn_served++;
  endfunction

  function automatic logic [CamBits-1:0] fn_value(input int port);
    return chance(2) ? fn_pool[port][$urandom_range(3)] : {$urandom, $urandom};
  endfunction

  always @(posedge clk) begin
    #2;
    if (!start) en = NumRcInsts'($urandom);
    fn_rom_en   = '0;
    fn_cam_we   = '0;
    fn_cam_find = '0;
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      bit random;
      random = fn_on && fn_mask[i] && $urandom_range(fn_rate - 1) == 0;
      if (i < int'(NumRoms)) begin
        if (!(random || req_rom[i])) continue;
        fn_rom_en[i]   = 1'b1;
        fn_rom_addr[i] = req_rom[i] ? req_rom_addr[i] : RomAddrW'($urandom);
        fn_note(i, OpRomRead, int'(fn_rom_addr[i]), 0, 0);
      end else begin
        int p;
        int kind;  // 0 write, 1 search, 2 both
        p    = i - NumRoms;
        kind = random ? int'($urandom_range(2)) : 3;
        // The array model searches before it writes
        if (kind == 1 || kind == 2 || req_find[p]) begin
          fn_cam_find[p] = 1'b1;
          fn_cam_key[p]  = req_find[p] ? req_key[p] : fn_value(p);
          fn_note(i, OpCamSearch, 0, 64'(fn_cam_key[p]), 0);
        end
        if (kind == 0 || kind == 2 || req_write[p]) begin
          fn_cam_we[p]     = 1'b1;
          fn_cam_wentry[p] = req_write[p] ? req_entry[p] : CamEntryW'($urandom);
          fn_cam_wdata[p]  = req_write[p] ? req_data[p] : fn_value(p);
          fn_cam_wvalid[p] = req_write[p] ? req_valid[p] : 1'($urandom);
          fn_note(i, OpCamWrite, int'(fn_cam_wentry[p]), 64'(fn_cam_wdata[p]),
                  int'(fn_cam_wvalid[p]));
        end
      end
    end
    req_rom   = '0;
    req_write = '0;
    req_find  = '0;
  end

  // STEPPING
  // Tests run 1 ns after each rising edge
  task automatic tick(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_cycle(input longint c, input string what);
    if (longint'(cycle) > c)
      fail($sformatf("%s: cycle %0d wanted, already in cycle %0d", what, c, cycle));
    while (longint'(cycle) < c) tick();
  endtask

  // Directed port accesses
  task automatic fn_rom_read(input int inst, input int addr, output logic [63:0] data);
    req_rom[inst]      = 1'b1;
    req_rom_addr[inst] = RomAddrW'(addr);
    tick();
    data = 64'(rom_rdata[inst]);
  endtask

  task automatic fn_cam_write(input int inst, input int entry, input logic [CamBits-1:0] data,
                              input bit valid);
    int p = inst - NumRoms;
    req_write[p] = 1'b1;
    req_entry[p] = CamEntryW'(entry);
    req_data[p]  = data;
    req_valid[p] = valid;
    tick();
  endtask

  task automatic fn_cam_search(input int inst, input logic [CamBits-1:0] key,
                               output logic [63:0] match);
    int p = inst - NumRoms;
    req_find[p] = 1'b1;
    req_key[p]  = key;
    tick();
    match = 64'(cam_match[p]);
  endtask

  // Port accesses against the model
  task automatic port_search(input int inst, input logic [CamBits-1:0] key, input string what,
                             output logic [63:0] seen);
    logic [63:0] want;
    want = abr_rc_cam_expect_search(inst, 64'(key));
    fn_cam_search(inst, key, seen);
    check(seen === want, $sformatf(
          "%s: %s port search of 0x%012h gave 0x%016h, the model 0x%016h",
          what,
          inst_name(
              inst
          ),
          key,
          seen,
          want
          ));
  endtask

  task automatic port_read(input int inst, input int addr, input string what);
    logic [63:0] want, seen;
    want = abr_rc_rom_expect(inst, addr);
    fn_rom_read(inst, addr, seen);
    check(seen === want, $sformatf(
          "%s: %s port read of 0x%03h gave 0x%016h, the model 0x%016h",
          what,
          inst_name(
              inst
          ),
          addr,
          seen,
          want
          ));
  endtask

  // Every CAM entry invalid, in the array and at the port
  task automatic check_invalid(input int inst, input string what);
    logic [CamBits-1:0] keys[$];
    int valid_entries, matched;
    valid_entries = 0;
    for (int e = 0; e < int'(CamEntries); e++)
      if ((abr_rc_cam_peek(inst, e) & ValidBit) != 0) valid_entries++;
    check(valid_entries == 0, $sformatf(
          "%s: %s holds %0d valid entries", what, inst_name(inst), valid_entries));
    keys = '{48'h0, 48'hFFFF_FFFF_FFFF, 48'hAAAA_AAAA_AAAA, 48'h5555_5555_5555};
    for (int e = 0; e < int'(CamEntries); e++) keys.push_back(CamBits'(abr_rc_pattern(e)));
    matched = 0;
    foreach (keys[k]) begin
      logic [63:0] seen;
      port_search(inst, keys[k], what, seen);
      if (seen != 0) matched++;
    end
    check(matched == 0, $sformatf(
          "%s: %0d of %0d searches of %s matched", what, matched, keys.size(), inst_name(inst)));
  endtask

  // RUN CONTROL
  longint run_clear_cycle = -1;
  longint run_start_cycle = -1;
  longint run_stop_cycle = -1;
  longint run_reset_cycle = -1;
  int stop_latency[2] = '{0, 0};  // stops that took one more operation or not
  int done_offset[2] = '{0, 0};  // done_o in the last busy cycle or the first idle one

  task automatic begin_run(input int en_mask);
    service(SvcSync, "");
    abr_rc_run_begin();
    op_cycle.delete();
    op_inst.delete();
    foreach (inst_ops[i]) inst_ops[i] = 0;
    snaps.delete();
    run_en          = en_mask;
    fn_mask         = fn_mask & ~en_mask;
    recording       = 1'b1;
    run_clear_cycle = -1;
    run_start_cycle = -1;
    run_stop_cycle  = -1;
    run_reset_cycle = -1;
  endtask

  // Clear, then the launch after gap cycles (the launch alone for 0)
  task automatic launch(input int en_mask, input int gap = 3);
    begin_run(en_mask);
    if (gap > 0) begin
      clear           = 1'b1;
      run_clear_cycle = cycle;
      tick();
      clear = 1'b0;
      if (gap > 1) tick(gap - 1);
    end
    start           = 1'b1;
    en              = NumRcInsts'(en_mask);
    run_start_cycle = cycle;
    tick();
    start = 1'b0;
  endtask

  task automatic stop_at(input longint c, input bit level, input string what);
    wait_cycle(c, what);
    stop           = 1'b1;
    run_stop_cycle = cycle;
    if (!level) begin
      tick();
      stop = 1'b0;
    end
  endtask

  // End of the group, where a held stop falls
  task automatic wait_end(input string what);
    longint limit;
    limit = longint'(cycle) + 20_000;
    while (!(busy === 1'b0 && longint'(cycle) > run_start_cycle + 1)) begin
      if (longint'(cycle) > limit) abort({what, ": group 12 did not end"});
      tick();
    end
    stop = 1'b0;
    tick(Tail);
  endtask

  // RUN ANALYSIS
  int            a_order    [         $];
  longint        a_first_op [NumRcInsts];
  longint        a_last_op  [NumRcInsts];
  longint        a_end      [NumRcInsts];
  bit            a_ended    [NumRcInsts];
  int            a_seq_ops  [NumRcInsts];
  pred_t         a_init;
  pred_t         a_after    [NumRcInsts];
  pred_t         a_final;
  int            a_own      [NumRcInsts] [MaxInstOps];
  abr_rc_first_t a_own_first[NumRcInsts];

  function automatic longint stamp(input int inst, input int k);
    return op_cycle[inst_index[inst][k]];
  endfunction

  // Failing checks of one instance alone
  function automatic int own_count(input int inst, input int ops);
    if (ops >= int'(inst_len(inst))) void'(abr_rc_predict(1 << inst, -1, 0));
    else void'(abr_rc_predict(1 << inst, inst, ops));
    return abr_rc_pred_count();
  endfunction

  // The count never falls, so an interval with equal counts at both ends is
  // filled without asking the model
  function automatic void own_table(input int inst, input int n);
    int lo_stack[$], hi_stack[$];
    for (int k = 0; k <= n; k++) a_own[inst][k] = 0;
    a_own[inst][n]    = own_count(inst, n);
    a_own_first[inst] = pred_take().first;
    if (a_own[inst][n] == 0) return;
    lo_stack.push_back(0);
    hi_stack.push_back(n);
    while (lo_stack.size() != 0) begin
      int lo, hi, mid;
      lo = lo_stack.pop_back();
      hi = hi_stack.pop_back();
      if (hi - lo <= 1) continue;
      if (a_own[inst][lo] == a_own[inst][hi]) begin
        for (int k = lo + 1; k < hi; k++) a_own[inst][k] = a_own[inst][lo];
        continue;
      end
      mid              = (lo + hi) / 2;
      a_own[inst][mid] = own_count(inst, mid);
      lo_stack.push_back(lo);
      hi_stack.push_back(mid);
      lo_stack.push_back(mid);
      hi_stack.push_back(hi);
    end
  endfunction

  // cut is the cycle of a core reset, 0 for none
  function automatic void analyse(input int en_mask, input int stop_inst, input int stop_ops,
                                  input longint cut);
    void'(abr_rc_predict(0, -1, 0));
    a_init = pred_take();
    a_order.delete();
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      int n;
      bit complete;
      a_ended[i]   = 1'b0;
      a_seq_ops[i] = 0;
      n            = inst_ops[i] < int'(MaxInstOps) ? inst_ops[i] : int'(MaxInstOps);
      if (!en_mask[i] || n == 0) continue;
      a_order.push_back(i);
      a_seq_ops[i]  = i == stop_inst ? stop_ops : (n < int'(inst_len(i)) ? n : int'(inst_len(i)));
      a_first_op[i] = stamp(i, 0);
      a_last_op[i]  = stamp(i, n - 1);
      a_end[i]      = a_last_op[i] + CheckLat;
      if (i == stop_inst) complete = i < int'(NumRoms) ? 1'b1 : n == stop_ops + int'(CleanupOps);
      else complete = n == int'(inst_len(i));
      a_ended[i] = complete && (cut == 0 || a_end[i] <= cut - 1);
      if (a_ended[i]) begin
        void'(abr_rc_predict(
            en_mask & ((2 << i) - 1), i == stop_inst ? i : -1, i == stop_inst ? stop_ops : 0
        ));
        a_after[i] = pred_take();
      end
      if (i >= int'(NumRoms)) own_table(i, a_seq_ops[i]);
    end
  endfunction

  // First cycle after the group, or 0 while it still runs at the cut
  function automatic longint group_end(input int en_mask, input int stop_inst, input int stop_ops);
    longint e = 0;
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      if (!en_mask[i]) continue;
      if (stop_inst >= 0 && (i > stop_inst || (i == stop_inst && stop_ops == 0))) break;
      if (!a_ended[i]) return 0;
      e = a_end[i];
    end
    return e;
  endfunction

  // Operations on the plan
  function automatic void check_plan(input int en_mask, input int stop_inst, input int stop_ops,
                                     input string what);
    int    off_plan = 0;
    int    gaps = 0;
    int    wrong_test = 0;
    string shown = "";
    foreach (a_order[q]) begin
      int i = a_order[q];
      for (int k = 0; k < a_seq_ops[i] && k < inst_ops[i]; k++) begin
        longint want;
        want = plan_cycle(en_mask, run_start_cycle, i, k);
        if (stamp(i, k) != want) begin
          if (off_plan == 0)
            shown = $sformatf(
                "%s operation %0d in cycle %0d, planned for %0d (start in %0d)",
                inst_name(
                    i
                ),
                k,
                stamp(
                    i, k
                ),
                want,
                run_start_cycle
            );
          off_plan++;
        end
      end
      for (int k = a_seq_ops[i] + 1; k < inst_ops[i] && k < int'(MaxInstOps); k++)
      if (stamp(i, k) != stamp(i, k - 1) + 1) gaps++;

      // Instance under test
      for (int k = 0; k < inst_ops[i] && k < int'(MaxInstOps); k++) begin
        longint at;
        at = stamp(i, k) - longint'(snaps[0].cycle);
        if (at < 0 || at >= snaps.size() || snaps[at].test !== NumRcInsts'(1 << i)) wrong_test++;
      end
    end
    check(wrong_test == 0, $sformatf(
          "%s: test_o did not name the instance in %0d cycles of its operations", what, wrong_test
          ));
    check(off_plan == 0, $sformatf(
          "%s: %0d operations off the plan of one a cycle from the cycle after the start and %0d idle cycles between instances, first %s",
          what,
          off_plan,
          IdleGap,
          shown
          ));
    if (stop_inst >= int'(NumRoms) && stop_ops > 0)
      check(gaps == 0, $sformatf("%s: %0d idle cycles inside the cleanup", what, gaps));
  endfunction

  // Outputs of every recorded cycle from w0 to w1 against the predictions.
  // end_cycle is the first cycle after the group, 0 for a run cut by a reset.
  function automatic void check_window(input string what, input longint w0, input longint w1,
                                       input longint end_cycle);
    int bad[7];
    string shown[7];
    string names[7] = '{"busy_o", "test_o", "status", "count_o", "first_o", "signature", "done_o"};
    int ptr[NumRcInsts];
    int dones = 0;
    longint done_at = 0;
    foreach (bad[b]) begin
      bad[b]   = 0;
      shown[b] = "";
    end
    foreach (ptr[i]) ptr[i] = 0;

    foreach (snaps[s]) begin
      snap_t  x;
      longint c;
      bit     want_busy;
      logic [NumRcInsts-1:0] want_done, want_fail;
      int            j;
      int            want_count;
      abr_rc_first_t want_first;
      bit            in_rom;
      int            last_rom;
      pred_t         want_sig;
      x = snaps[s];
      c = longint'(x.cycle);
      if (c < w0 || c > w1) continue;

      // Busy and test
      want_busy = c >= run_start_cycle + 1 && (end_cycle == 0 || c < end_cycle);
      if (x.busy !== want_busy) begin
        if (bad[0] == 0) shown[0] = $sformatf("cycle %0d: %b, %b expected", c, x.busy, want_busy);
        bad[0]++;
      end
      if (!want_busy && x.test !== '0) begin
        if (bad[1] == 0) shown[1] = $sformatf("cycle %0d: 0x%02h outside the group", c, x.test);
        bad[1]++;
      end
      if (x.done === 1'b1) begin
        dones++;
        done_at = c;
      end

      // Instance status
      want_done = '0;
      want_fail = '0;
      foreach (a_order[q]) begin
        int i = a_order[q];
        if (a_ended[i] && c >= a_end[i]) begin
          want_done[i] = a_final.done[i];
          want_fail[i] = a_final.fail[i];
        end
      end
      if (x.inst_done !== want_done || x.inst_fail !== want_fail) begin
        if (bad[2] == 0)
          shown[2] = $sformatf(
              "cycle %0d: DONE 0x%02h FAIL 0x%02h, 0x%02h 0x%02h expected",
              c,
              x.inst_done,
              x.inst_fail,
              want_done,
              want_fail
          );
        bad[2]++;
      end

      // Count and first failure, checks of a CAM so far included
      j = -1;
      foreach (a_order[q]) begin
        if (!(a_ended[a_order[q]] && c >= a_end[a_order[q]])) begin
          j = q;
          break;
        end
      end
      if (j < 0) begin
        want_count = a_order.size() == 0 ? a_init.count : a_after[a_order[a_order.size()-1]].count;
        want_first = a_order.size() == 0 ? a_init.first : a_after[a_order[a_order.size()-1]].first;
      end else begin
        pred_t prior;
        int    i;
        i          = a_order[j];
        prior      = j == 0 ? a_init : a_after[a_order[j-1]];
        want_count = prior.count;
        want_first = prior.first;
        if (i >= int'(NumRoms)) begin
          int own;
          while (ptr[i] < a_seq_ops[i] && stamp(i, ptr[i]) + CheckLat <= c) ptr[i]++;
          own        = a_own[i][ptr[i]];
          want_count = prior.count + own > int'(CountMax) ? int'(CountMax) : prior.count + own;
          if (!prior.first.valid && own > 0) want_first = a_own_first[i];
        end
      end
      if (int'(x.count) != want_count) begin
        if (bad[3] == 0)
          shown[3] = $sformatf("cycle %0d: %0d, %0d expected", c, x.count, want_count);
        bad[3]++;
      end
      if (!first_equal(x.first, want_first)) begin
        if (bad[4] == 0)
          shown[4] = $sformatf(
              "cycle %0d: %s, %s expected", c, first_text(x.first), first_text(want_first)
          );
        bad[4]++;
      end

      // Signature
      in_rom   = 1'b0;
      last_rom = -1;
      foreach (a_order[q]) begin
        int i = a_order[q];
        if (i >= int'(NumRoms)) continue;
        if (a_ended[i] && c >= a_end[i]) last_rom = i;
        else if (c >= a_first_op[i]) in_rom = 1'b1;
      end
      want_sig = last_rom >= 0 ? a_after[last_rom] : a_init;
      if (in_rom) want_sig.sig_valid = 1'b0;
      if (x.sig_valid !== want_sig.sig_valid ||
          (want_sig.sig_valid && (x.sig !== want_sig.sig || x.sig_rom !== want_sig.sig_rom))) begin
        if (bad[5] == 0)
          shown[5] = $sformatf(
              "cycle %0d: valid %b ROM %b 0x%016h, valid %b ROM %b 0x%016h expected",
              c,
              x.sig_valid,
              x.sig_rom,
              x.sig,
              want_sig.sig_valid,
              want_sig.sig_rom,
              want_sig.sig
          );
        bad[5]++;
      end
    end

    // One done pulse
    if (end_cycle != 0) begin
      if (dones != 1 || !(done_at == end_cycle - 1 || done_at == end_cycle)) begin
        bad[6]++;
        shown[6] = $sformatf(
            "%0d cycles with done_o, the last in cycle %0d, the group ends in %0d",
            dones,
            done_at,
            end_cycle
        );
      end else begin
        done_offset[done_at-end_cycle+1]++;
      end
    end else if (dones != 0) begin
      bad[6]++;
      shown[6] = $sformatf("done_o in cycle %0d of a group cut by a reset", done_at);
    end

    for (int b = 0; b < 7; b++)
    check(bad[b] == 0, $sformatf(
          "%s: %s wrong in %0d cycles from %0d to %0d, first %s",
          what,
          names[b],
          bad[b],
          w0,
          w1,
          shown[b]
          ));
  endfunction

  // Trace against the replay
  function automatic void check_trace(input string what);
    int diff;
    diff = abr_rc_trace_diff();
    if (diff != -1) begin
      int inst, kind, addr, valid, pos;
      longint unsigned data;
      string want, seen;
      abr_rc_pred_op(diff, inst, kind, addr, data, valid);
      want = $sformatf("instance %0d kind %0d at %0d data 0x%012h valid %0d", inst, kind, addr,
                       data, valid);
      seen = "nothing";
      pos = 0;
      for (int k = 0; k < op_cycle.size(); k++) begin
        if (!run_en[op_inst[k]]) continue;
        if (pos == diff) begin
          abr_rc_trace_op(k, inst, kind, addr, data, valid);
          seen = $sformatf(
              "instance %0d kind %0d at %0d data 0x%012h valid %0d in cycle %0d",
              inst,
              kind,
              addr,
              data,
              valid,
              op_cycle[k]
          );
          break;
        end
        pos++;
      end
      check(1'b0, $sformatf(
            "%s: operation %0d of the unit is %s, the model predicts %s (%0d predicted)",
            what,
            diff,
            seen,
            want,
            abr_rc_pred_ops()
            ));
    end else begin
      check(1'b1, "");
    end
  endfunction

  // Trace against the head of the prediction
  function automatic int prefix_diff();
    int pos = 0;
    for (int k = 0; k < op_cycle.size(); k++) begin
      int inst, kind, addr, valid;
      int want_inst, want_kind, want_addr, want_valid;
      longint unsigned data, want_data;
      if (!run_en[op_inst[k]]) continue;
      abr_rc_trace_op(k, inst, kind, addr, data, valid);
      abr_rc_pred_op(pos, want_inst, want_kind, want_addr, want_data, want_valid);
      if (inst != want_inst || kind != want_kind || addr != want_addr || data != want_data ||
          valid != want_valid)
        return pos;
      pos++;
    end
    return -1;
  endfunction

  // Outputs at the end
  function automatic void check_final(input string what);
    check(inst_done === a_final.done && inst_fail === a_final.fail, $sformatf(
          "%s: DONE 0x%02h FAIL 0x%02h at the end, the model 0x%02h 0x%02h",
          what,
          inst_done,
          inst_fail,
          a_final.done,
          a_final.fail
          ));
    check(first_equal(first, a_final.first), $sformatf(
          "%s: first failure %s at the end, the model %s",
          what,
          first_text(
              first
          ),
          first_text(
              a_final.first
          )
          ));
    check(int'(count) == a_final.count, $sformatf(
          "%s: count %0d at the end, the model %0d", what, count, a_final.count));
    check(
        sig_valid === a_final.sig_valid && (!a_final.sig_valid ||
                                              (sig === a_final.sig && sig_rom === a_final.sig_rom)),
        $sformatf(
        "%s: signature valid %b ROM %b 0x%016h at the end, the model valid %b ROM %b 0x%016h",
        what,
        sig_valid,
        sig_rom,
        sig,
        a_final.sig_valid,
        a_final.sig_rom,
        a_final.sig
        ));
    check(busy === 1'b0 && test === '0, $sformatf(
          "%s: busy_o %b test_o 0x%02h after the group", what, busy, test));
  endfunction

  // CAM contents after the run
  function automatic void check_cams(input string what);
    for (int i = NumRoms; i < int'(NumRcInsts); i++) begin
      int differ, valid_entries;
      if (!a_ended[i]) continue;
      differ        = 0;
      valid_entries = 0;
      for (int e = 0; e < int'(CamEntries); e++) begin
        longint unsigned word;
        word = abr_rc_cam_peek(i, e);
        if (word != abr_rc_pred_cam(i, e)) differ++;
        if ((word & ValidBit) != 0) valid_entries++;
      end
      check(differ == 0, $sformatf(
            "%s: %0d entries of %s differ from the model's replay", what, differ, inst_name(i)));
      if ((abr_rc_fault_classes(i) & ((1 << FaultCamValid) | (1 << FaultCamWrite))) == 0)
        check(valid_entries == 0, $sformatf(
              "%s: %s keeps %0d valid entries after its sequence", what, inst_name(i), valid_entries
              ));
    end
  endfunction

  // A run that has ended: its stop point read back from the trace and
  // checked against the stop cycle, then the trace, the plan, every recorded
  // cycle, the final outputs and the CAM contents against the model.
  function automatic void judge_run(input string what, output int stop_inst, output int stop_ops);
    int     issued;
    longint end_cycle;
    sync_trace();
    abr_rc_trace_stop(run_en, stop_inst, stop_ops);
    if (run_stop_cycle < 0)
      check(stop_inst == -1, $sformatf(
            "%s: the operations end in %s after %0d, a whole group expected",
            what,
            stop_inst >= 0 ? inst_name(
                stop_inst
            ) : "",
            stop_ops
            ));

    analyse(run_en, stop_inst, stop_ops, 0);
    if (abr_rc_predict(run_en, stop_inst, stop_ops) < 0) begin
      fail($sformatf(
           "%s: the model refuses enable 0x%02h stop %0d after %0d",
           what,
           run_en,
           stop_inst,
           stop_ops
           ));
      stop_inst = -2;
    end
    a_final = pred_take();
    check_trace(what);
    check_plan(run_en, stop_inst, stop_ops, what);

    // A stop lets the operation in the command register go out, and at most
    // the one loaded at the edge that sees it
    issued = issued_of(run_en, stop_inst, stop_ops);
    if (run_stop_cycle >= 0) begin
      int lo, hi;
      lo = plan_issued(run_en, run_start_cycle, run_stop_cycle);
      hi = plan_issued(run_en, run_start_cycle, run_stop_cycle + 1);
      check(issued == lo || issued == hi, $sformatf(
            "%s: stop in cycle %0d, %0d operations issued, %0d or %0d expected",
            what,
            run_stop_cycle,
            issued,
            lo,
            hi
            ));
      if (lo != hi && issued == lo) stop_latency[0]++;
      if (lo != hi && issued == hi) stop_latency[1]++;
    end

    end_cycle = group_end(run_en, stop_inst, stop_ops);
    check(end_cycle != 0, {what, ": the group has not ended"});
    check_window(what, run_clear_cycle >= 0 ? run_clear_cycle + 1 : run_start_cycle,
                 longint'(cycle), end_cycle);
    check_final(what);
    check_cams(what);
    if (verbose != 0)
      $display(
          "%s: enable 0x%02h stop %0d after %0d, end in cycle %0d, count %0d, first %s",
          what,
          run_en,
          stop_inst,
          stop_ops,
          end_cycle,
          a_final.count,
          first_text(
              a_final.first
          )
      );
    abr_rc_run_end();
    run_en    = 0;
    recording = 1'b0;
  endfunction

  task automatic check_run(input string what, output int stop_inst, output int stop_ops);
    @(negedge clk);
    #0.5;
    service(SvcRun, what);
    stop_inst = svc_stop_inst;
    stop_ops  = svc_stop_ops;
    tick();
  endtask

  task automatic run_full(input int en_mask, input string what, input int gap = 3);
    int stop_inst, stop_ops;
    launch(en_mask, gap);
    wait_end(what);
    check_run(what, stop_inst, stop_ops);
  endtask

  // One fault of a case table ({instance, kind, index, bit, value}) placed for
  // a full run, which must fail that instance
  task automatic fault_case(input int item[5], input int en_mask, input int gap);
    string what;
    what =
        $sformatf("%s fault kind %0d at %0d, %0d", inst_name(item[0]), item[1], item[2], item[3]);
    fault(item[0], item[1], item[2], item[3], item[4]);
    run_full(en_mask, what, gap);
    if (!a_final.fail[item[0]]) fail({what, ": test premise, the model misses the fault"});
  endtask

  // Outputs in reset. The select holds until the first edge in reset.
  function automatic void check_cleared(input string what, input logic [NumRcInsts-1:0] want_test);
    check(
        busy === 1'b0 && done === 1'b0 && inst_done === '0 && inst_fail === '0 &&
              first.valid === 1'b0 && count === '0 && sig_valid === 1'b0 && test === want_test,
        $sformatf(
        "%s: busy %b done %b DONE 0x%02h FAIL 0x%02h first %b count %0d signature %b test 0x%02h, 0x%02h expected",
        what,
        busy,
        done,
        inst_done,
        inst_fail,
        first.valid,
        count,
        sig_valid,
        test,
        want_test
        ));
  endfunction

  // A run cut by a core reset. The operation presented as the reset falls
  // still reaches its macro, at the edge that ends that cycle.
  function automatic void judge_cut(input string what);
    int unit_ops, lo, hi, matched, stop_inst, stop_ops;
    longint last;
    sync_trace();

    // Operations before the reset
    unit_ops = 0;
    last     = 0;
    for (int k = 0; k < op_cycle.size(); k++) begin
      if (!run_en[op_inst[k]]) continue;
      unit_ops++;
      if (op_cycle[k] > last) last = op_cycle[k];
    end
    check(unit_ops == 0 || last <= run_reset_cycle, $sformatf(
          "%s: an operation in cycle %0d, the reset fell in cycle %0d", what, last, run_reset_cycle
          ));
    matched   = 0;
    stop_inst = -1;
    stop_ops  = 0;
    if (run_stop_cycle >= 0) begin
      lo = plan_issued(run_en, run_start_cycle, run_stop_cycle);
      hi = plan_issued(run_en, run_start_cycle, run_stop_cycle + 1);
      for (int n = lo; n <= hi && matched == 0; n++) begin
        split_issued(run_en, n, stop_inst, stop_ops);
        void'(abr_rc_predict(run_en, stop_inst, stop_ops));
        if (prefix_diff() == -1) matched = 1;
      end
    end else begin
      void'(abr_rc_predict(run_en, -1, 0));
      matched = prefix_diff() == -1;
      check(unit_ops == plan_issued(run_en, run_start_cycle, run_reset_cycle), $sformatf(
            "%s: %0d operations up to the reset in cycle %0d, %0d planned",
            what,
            unit_ops,
            run_reset_cycle,
            plan_issued(
                run_en, run_start_cycle, run_reset_cycle
            )
            ));
    end
    check(matched != 0, $sformatf(
          "%s: the %0d operations before the reset are not the head of the model's sequence",
          what,
          unit_ops
          ));
    analyse(run_en, stop_inst, stop_ops, run_reset_cycle);
    void'(abr_rc_predict(run_en, stop_inst, stop_ops));
    a_final = pred_take();
    check_plan(run_en, stop_inst, stop_ops, what);
    check_window(what, run_clear_cycle >= 0 ? run_clear_cycle + 1 : run_start_cycle,
                 run_reset_cycle - 1, group_end(run_en, stop_inst, stop_ops));
  endfunction

  // A core reset in cycle c of the run in progress, falling fall ns after the
  // test's point in that cycle and held for hold more cycles, with the
  // functional ports in use if fn_in_reset. A restart launches the next run
  // in the first cycle after the synchronized release, without a clear.
  task automatic reset_at(input longint c, input int hold, input bit fn_in_reset,
                          input int restart_en, input string what, input realtime fall = 0);
    int                       saved_mask;
    bit                       saved_on;
    logic    [NumRcInsts-1:0] held_test;
    realtime                  edge_at;
    wait_cycle(c, what);
    #(fall);
    held_test = test;
    pin_inst  = -1;
    for (int i = 0; i < int'(NumRcInsts); i++) if (test[i]) pin_inst = i;
    pin_from        = $realtime;
    pin_change      = -1;
    rst_n           = 1'b0;
    run_reset_cycle = cycle;
    start           = 1'b0;
    clear           = 1'b0;
    stop            = 1'b0;
    #1;
    check_cleared({what, ", as the reset falls"}, held_test);

    // The macro under test up to the next edge
    @(posedge clk);
    edge_at = $realtime;
    #1;
    if (pin_inst >= 0)
      check(pin_change < 0 || pin_change >= edge_at, $sformatf(
            "%s: a pin of %s changed %0.1f ns after the reset fell, before the next edge",
            what,
            inst_name(
                pin_inst
            ),
            pin_change - pin_from
            ));
    pin_inst = -1;
    check_cleared({what, ", after the first edge in reset"}, '0);
    service(SvcCut, what);
    run_en    = 0;
    recording = 1'b0;
    abr_rc_core_reset();

    // Ports in reset
    saved_mask = fn_mask;
    saved_on   = fn_on;
    if (fn_in_reset) begin
      fn_on      = 1'b1;
      fn_mask    = AllInsts;
      fn_ignored = 0;
    end
    repeat (hold) begin
      tick();
      check_cleared({what, ", in reset"}, '0);
    end
    tick();

    // The synchronizer releases the unit at the second edge
    rst_n = 1'b1;
    repeat (2) begin
      check_cleared({what, ", in the release"}, '0);
      tick();
    end

    // Ports in the first cycle after it
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      if (restart_en[i]) continue;
      if (i < int'(NumRoms)) begin
        req_rom[i]      = 1'b1;
        req_rom_addr[i] = RomAddrW'($urandom);
      end else begin
        req_find[i-NumRoms]  = 1'b1;
        req_key[i-NumRoms]   = fn_value(i - NumRoms);
        req_write[i-NumRoms] = 1'b1;
        req_entry[i-NumRoms] = CamEntryW'($urandom);
        req_data[i-NumRoms]  = fn_value(i - NumRoms);
        req_valid[i-NumRoms] = 1'($urandom);
      end
    end
    if (restart_en != 0) begin
      fn_mask = fn_mask & ~restart_en;
      begin_run(restart_en);
      start           = 1'b1;
      en              = NumRcInsts'(restart_en);
      run_start_cycle = cycle;
      tick();
      start = 1'b0;
    end else begin
      tick();
      check_cleared({what, ", after the reset"}, '0);
    end
    fn_mask = saved_mask & ~run_en;
    fn_on   = saved_on;
  endtask

  // JUDGING PROCESS
  // The judging functions are called from this process alone, so that the
  // simulator builds their code once rather than at every call site.
  typedef enum int {
    SvcSync,
    SvcRun,
    SvcCut
  } svc_e;

  svc_e  svc_op;
  string svc_what;
  int    svc_stop_inst;
  int    svc_stop_ops;
  bit    svc_busy = 1'b0;

  initial begin
    forever begin
      wait (svc_busy);
      case (svc_op)
        SvcSync: sync_trace();
        SvcRun:  judge_run(svc_what, svc_stop_inst, svc_stop_ops);
        default: judge_cut(svc_what);
      endcase
      svc_busy = 1'b0;
    end
  end

  task automatic service(input svc_e op, input string what);
    svc_op   = op;
    svc_what = what;
    svc_busy = 1'b1;
    wait (!svc_busy);
  endtask

  // SETUP
  task automatic fresh();
    abr_rc_fault_clear(-1);
    for (int p = 0; p < int'(NumCams); p++)
      for (int v = 0; v < 4; v++) fn_pool[p][v] = {$urandom, $urandom};
  endtask

  // TESTS

  // Every instance fault-free, with the figures of one ROM and one CAM test,
  // then each instance alone and two pairs
  task automatic test_pass();
    int stop_inst, stop_ops;
    fresh();
    for (int i = NumRoms; i < int'(NumRcInsts); i++) abr_rc_cam_fill(i, 1, 0);
    launch(AllInsts, 3);
    wait_end("fault-free run of all six");
    check_run("fault-free run of all six", stop_inst, stop_ops);
    if (a_final.fail != '0 || a_final.done != 6'h3F)
      fail("test premise: the model fails a fault-free instance");

    // Figures
    foreach (a_order[q]) begin
      int     i = a_order[q];
      longint span;
      span = a_last_op[i] - a_first_op[i] + 1;
      check(span == longint'(inst_len(i)) && inst_ops[i] == int'(inst_len(i)), $sformatf(
            "%s issued %0d operations in %0d cycles, %0d expected in as many",
            inst_name(
                i
            ),
            inst_ops[i],
            span,
            inst_len(
                i
            )
            ));
      if (q == 0)
        check(a_first_op[i] == run_start_cycle + 1, $sformatf(
              "first operation in cycle %0d, the launch in %0d", a_first_op[i], run_start_cycle));
      else
        check(a_first_op[i] - a_last_op[a_order[q-1]] - 1 == IdleGap, $sformatf(
              "%0d idle cycles before %s", a_first_op[i] - a_last_op[a_order[q-1]] - 1, inst_name(i)
              ));
      $display(
          "figures: %s issues in cycles %0d to %0d after the launch, %0d cycles, status from %0d",
          inst_name(i), a_first_op[i] - run_start_cycle, a_last_op[i] - run_start_cycle, span,
          a_end[i] - run_start_cycle);
    end
    $display("figures: group of all six from launch cycle %0d to busy_o low after %0d cycles",
             run_start_cycle, a_end[NumRcInsts-1] - run_start_cycle);
    for (int i = NumRoms; i < int'(NumRcInsts); i++) check_invalid(i, "after the fault-free run");

    // Single instances and pairs
    for (int i = 0; i < int'(NumRcInsts); i++) begin
      if (i >= int'(NumRoms)) abr_rc_cam_fill(i, 2, 40 + i);
      run_full(1 << i, $sformatf("%s alone", inst_name(i)), 1 + i);
    end
    run_full('h21, "ROM 0 and CAM 5");
    run_full('h12, "ROM 1 and CAM 4");
  endtask

  // RomSignature left at zero, in its own build: every ROM fails its
  // signature check, the CAMs pass beside them, and the signature is still held
  task automatic test_sig_zero();
    if (RomSignature != '0) fail("test premise: the build's RomSignature is not zero");
    fresh();
    for (int r = 0; r < int'(NumRoms); r++) begin
      abr_rc_set_expected_signature(r, 64'h0);
      if (abr_rc_rom_signature(r) == 0) fail("test premise: a fault-free signature of zero");
    end
    for (int i = NumRoms; i < int'(NumRcInsts); i++) abr_rc_cam_fill(i, 2, 60 + i);
    run_full(AllInsts, "all six with RomSignature at zero");
    if (a_final.fail != NumRcInsts'(Roms) || a_final.done != NumRcInsts'(AllInsts) ||
        a_final.count != int'(NumRoms))
      fail("test premise: the model does not fail exactly the fault-free ROMs");
    check(sig_valid === 1'b1 && sig_rom === 1'b1 && sig === abr_rc_rom_signature(1), $sformatf(
          "signature 0x%016h after ROM 1, its fault-free signature 0x%016h",
          sig,
          abr_rc_rom_signature(
              1
          )
          ));

    // The signature of ROM 1 has its lowest set bit above bit 0
    run_full('h22, "ROM 1 and CAM 5 with RomSignature at zero", 1);
    if (a_final.first.pos == 0) fail("test premise: ROM 1 fails at position 0");
    check(sig_valid === 1'b1 && sig_rom === 1'b1 && sig === abr_rc_rom_signature(1), $sformatf(
          "signature 0x%016h after ROM 1 alone, its fault-free signature 0x%016h",
          sig,
          abr_rc_rom_signature(
              1
          )
          ));
    fault(0, FaultRomFlip, 700, 9, 0);
    fault(3, FaultCamCell, 12, 40, 1);
    run_full('h09, "ROM 0 with a flipped cell and CAM 3 with a stuck cell", 2);
    abr_rc_fault_clear(-1);
    run_full(Cams, "CAMs alone after a failing ROM", 4);
  endtask

  // Each ROM fault kind in each ROM, at both ends of the address and bit ranges
  task automatic test_rom_faults();
    int cases[][5] = '{
        '{0, FaultRomFlip, 0, 0, 0},
        '{1, FaultRomFlip, 1023, 63, 0},
        '{0, FaultRomFlip, 511, 32, 0},
        '{1, FaultRomOutput, 0, 0, 1},
        '{0, FaultRomOutput, 0, 63, 0},
        '{1, FaultRomOutput, 0, 31, 0},
        '{0, FaultRomAlias, 0, 1023, 0},
        '{1, FaultRomAlias, 1023, 0, 0},
        '{0, FaultRomAlias, 600, 601, 0},
        '{1, FaultRomStale, 0, 0, 0},
        '{0, FaultRomStale, 1023, 0, 0},
        '{1, FaultRomStale, 512, 0, 0}
    };
    logic [63:0] other;
    fresh();
    foreach (cases[c]) begin
      abr_rc_fault_clear(-1);
      fault_case(cases[c], Roms, 1 + c % 4);
    end

    // Two faults in one ROM, and both ROMs failing
    abr_rc_fault_clear(-1);
    fault(0, FaultRomFlip, 10, 3, 0);
    fault(0, FaultRomFlip, 900, 3, 0);
    fault(1, FaultRomAlias, 5, 6, 0);
    run_full(Roms, "two flips in ROM 0 and an alias in ROM 1");

    // A changed image fails, and its signature is the model's of the image
    abr_rc_fault_clear(-1);
    abr_rc_rom_load(0, 64'h0123_4567_89AB_CDEF);
    run_full('h01, "ROM 0 with another image");
    other = abr_rc_rom_signature(0);
    check(sig_valid === 1'b1 && sig_rom === 1'b0 && sig === other, $sformatf(
          "signature 0x%016h of the other image, the model 0x%016h", sig, other));
    abr_rc_rom_load(0, abr_rc_rom_seed(0));
    abr_rc_rom_poke(1, 77, abr_rc_rom_word(1, 77) ^ 64'h8000_0000_0000_0000);
    run_full(Roms, "ROM 1 with one word changed");
    abr_rc_rom_load(1, abr_rc_rom_seed(1));
    run_full(Roms, "both images restored");
  endtask

  // Each CAM fault kind, indices and bits at both ends, several faults at
  // once, and a count that saturates
  task automatic test_cam_faults();
    int cases[][5] = '{
        '{2, FaultCamCell, 0, 0, 1},
        '{3, FaultCamCell, 63, 47, 0},
        '{4, FaultCamCell, 31, 24, 1},
        '{4, FaultCamCmpMatch, 63, 47, 0},
        '{5, FaultCamCmpMatch, 0, 0, 0},
        '{2, FaultCamCmpMismatch, 31, 20, 0},
        '{3, FaultCamCmpMismatch, 0, 47, 0},
        '{3, FaultCamLine0, 63, 0, 0},
        '{2, FaultCamLine0, 0, 0, 0},
        '{4, FaultCamLine1, 0, 0, 1},
        '{5, FaultCamLine1, 63, 0, 1},
        '{2, FaultCamShort, 62, 63, 0},
        '{3, FaultCamShort, 0, 1, 0},
        '{4, FaultCamValid, 63, 0, 0},
        '{5, FaultCamValid, 0, 0, 1},
        '{3, FaultCamValid, 17, 0, 1},
        '{2, FaultCamWrite, 0, 63, 0},
        '{5, FaultCamWrite, 40, 41, 0}
    };
    fresh();
    foreach (cases[c]) begin
      abr_rc_fault_clear(-1);
      abr_rc_cam_fill(cases[c][0], c % 3, c);
      fault_case(cases[c], Cams, 1 + c % 5);
    end

    // A chain of shorts and a stuck compare cell in one CAM, a write fault in another
    abr_rc_fault_clear(-1);
    fault(3, FaultCamShort, 10, 11, 0);
    fault(3, FaultCamShort, 11, 12, 0);
    fault(3, FaultCamCmpMatch, 40, 7, 0);
    fault(5, FaultCamWrite, 9, 2, 0);
    run_full(AllInsts, "shorts and a compare cell in CAM 3, a write fault in CAM 5");

    // Bit 0 stuck at 1 in every entry fails far more than 255 checks
    abr_rc_fault_clear(-1);
    for (int e = 0; e < int'(CamEntries); e++) fault(4, FaultCamCell, e, 0, 1);
    run_full('h1C, "CAM 4 with bit 0 stuck at 1 in every entry");
    if (a_final.count != int'(CountMax)) fail("test premise: the count does not saturate");
    fault(2, FaultCamLine1, 5, 0, 1);
    run_full('h1C, "CAM 2 failing before the saturating CAM 4");
  endtask

  // Failures in several instances: the first in test order is kept, the
  // counts add up, the clear of a run start and what it leaves
  task automatic test_first_order();
    fresh();
    fault(1, FaultRomFlip, 300, 17, 0);
    fault(3, FaultCamLine0, 5, 0, 0);
    fault(5, FaultCamCell, 60, 30, 1);
    run_full(AllInsts, "failures in ROM 1, CAM 3 and CAM 5");
    run_full(Cams, "failures in CAM 3 and CAM 5");
    run_full('h21, "ROM 0 passing before CAM 5 failing");
    run_full('h22, "ROM 1 failing before CAM 5 failing");

    // A clear alone, as by a run that never launches the group
    begin_run(0);
    clear           = 1'b1;
    run_clear_cycle = cycle;
    tick();
    clear = 1'b0;
    tick(4);
    void'(abr_rc_predict(0, -1, 0));
    a_final = pred_take();
    check(inst_done === '0 && inst_fail === '0 && first.valid === 1'b0 && count === '0, $sformatf(
          "a clear alone leaves DONE 0x%02h FAIL 0x%02h first %b count %0d",
          inst_done,
          inst_fail,
          first.valid,
          count
          ));
    check(sig_valid === 1'b1 && sig_rom === 1'b1 && sig === a_final.sig && busy === 1'b0, $sformatf(
          "a clear alone changes the signature to valid %b ROM %b 0x%016h, or busy_o %b",
          sig_valid,
          sig_rom,
          sig,
          busy
          ));
    run_en    = 0;
    recording = 1'b0;

    // A run without ROMs keeps the signature of ROM 1
    run_full(Cams, "CAMs after the ROMs");
    check(sig_valid === 1'b1 && sig_rom === 1'b1, "a run without ROMs drops the signature");
  endtask

  // Stops in each pass of a ROM, around its last operation and between
  // instances, as pulses and as levels
  task automatic test_stop_rom();
    int stop_inst, stop_ops;
    int outcomes[3];
    fresh();
    fault(0, FaultRomStale, 3, 0, 0);
    run_full('h02, "ROM 1 before the stops");

    for (int p = 0; p < 4; p++) begin
      string what;
      int inst, op;
      inst = p / 2;
      op = p % 2 == 0 ? 300 + 100 * p : 1024 + 200 * p;
      what = $sformatf("stop of %s in its %s pass", inst_name(inst),
                       p % 2 == 0 ? "ascending" : "descending");
      launch(Roms, 2 + p);
      stop_at(plan_cycle(Roms, run_start_cycle, inst, op), p == 1, what);
      wait_end(what);
      check_run(what, stop_inst, stop_ops);
      if (!(stop_inst == inst && stop_ops < int'(RomReads) && (stop_ops >= int'(RomWords)) == (p % 2 == 1)))
        fail($sformatf("%s: test premise, stopped %0d after %0d", what, stop_inst, stop_ops));
    end

    // From two operations before the last of ROM 0 to the first of ROM 1
    outcomes = '{0, 0, 0};
    for (int d = -3; d <= 4; d++) begin
      string what;
      what = $sformatf("stop %0d cycles after the last operation of ROM 0", d);
      launch(Roms, 2);
      stop_at(plan_cycle(Roms, run_start_cycle, 0, int'(RomReads) - 1) + d, d[0], what);
      wait_end(what);
      check_run(what, stop_inst, stop_ops);
      if (stop_inst == 0) outcomes[0]++;
      else if (stop_inst == 1 && stop_ops == 0) outcomes[1]++;
      else outcomes[2]++;
    end
    $display(
        "stops around the end of ROM 0: %0d stopped it, %0d ended the group, %0d stopped ROM 1",
        outcomes[0], outcomes[1], outcomes[2]);
    if (outcomes[0] == 0 || outcomes[1] == 0 || outcomes[2] == 0)
      fail("test premise: the stops around the end of ROM 0 miss an outcome");

    // A stop while the unit is idle leaves the next run whole
    stop = 1'b1;
    tick();
    stop = 1'b0;
    tick(2);
    run_full(Roms, "run after a stop while idle");
  endtask

  // Stops in each CAM phase, in a cleanup, around the last operation of a
  // CAM and between CAMs
  task automatic test_stop_cam();
    int stop_inst, stop_ops;
    int outcomes[3];
    fresh();
    for (int phase = 1; phase <= 6; phase++) begin
      int inst, op;
      string what;
      inst = 2 + phase % 4;
      op   = int'(PhaseStart[phase] + PhaseStart[phase+1]) / 2;
      what = $sformatf("stop of %s in phase %0d", inst_name(inst), phase);
      abr_rc_fault_clear(-1);
      abr_rc_cam_fill(inst, 1, 0);
      if (phase == 3) fault(inst, FaultCamCell, 8, 5, 1);
      launch(Cams, phase);
      stop_at(plan_cycle(Cams, run_start_cycle, inst, op), phase % 2 == 0, what);
      wait_end(what);
      check_run(what, stop_inst, stop_ops);
      if (!(stop_inst == inst && stop_ops >= int'(PhaseStart[phase]) &&
            stop_ops < int'(PhaseStart[phase+1])))
        fail($sformatf("%s: test premise, stopped %0d after %0d", what, stop_inst, stop_ops));
      abr_rc_fault_clear(-1);
      check_invalid(inst, what);
    end

    // A second stop in the cleanup changes nothing
    begin
      string  what;
      longint c;
      what = "second stop in the cleanup of CAM 3";
      launch(Cams, 2);
      c = plan_cycle(Cams, run_start_cycle, 3, 900);
      stop_at(c, 1'b0, what);
      wait_cycle(c + 30, what);
      stop = 1'b1;
      tick();
      stop = 1'b0;
      wait_end(what);
      check_run(what, stop_inst, stop_ops);
    end

    // From three operations before the last of CAM 2 to the first of CAM 3
    outcomes = '{0, 0, 0};
    for (int d = -3; d <= 4; d++) begin
      string what;
      what = $sformatf("stop %0d cycles after the last operation of CAM 2", d);
      abr_rc_cam_fill(2, 1, 0);
      launch(Cams, 3);
      stop_at(plan_cycle(Cams, run_start_cycle, 2, int'(CamOps) - 1) + d, !d[0], what);
      wait_end(what);
      check_run(what, stop_inst, stop_ops);
      if (stop_inst == 2) outcomes[0]++;
      else if (stop_inst == 3 && stop_ops == 0) outcomes[1]++;
      else outcomes[2]++;
      check_invalid(2, what);
    end
    $display(
        "stops around the end of CAM 2: %0d stopped it, %0d ended the group, %0d stopped CAM 3",
        outcomes[0], outcomes[1], outcomes[2]);
    if (outcomes[0] == 0 || outcomes[1] == 0 || outcomes[2] == 0)
      fail("test premise: the stops around the end of CAM 2 miss an outcome");
  endtask

  // Core resets in each pass of a ROM, then the ports and a launch in the
  // first cycle after the reset
  task automatic test_reset_rom();
    int stop_inst, stop_ops;
    fresh();
    fn_rate = 2;
    run_full('h01, "ROM 0 before the resets");

    launch(Roms, 3);
    reset_at(plan_cycle(Roms, run_start_cycle, 0, 700), 3, 1'b1, 0,
             "reset in the ascending pass of ROM 0");
    port_read(0, 0, "ROM 0 port in the second cycle after the reset");
    port_read(0, 700, "ROM 0 port after the reset");
    port_read(1, 1023, "ROM 1 port after the reset");
    run_full(Roms, "both ROMs after the reset");

    // A launch in the first cycle after the reset
    launch(Roms, 2);
    reset_at(plan_cycle(Roms, run_start_cycle, 1, 1500), 2, 1'b1, Roms,
             "reset in the descending pass of ROM 1");
    wait_end("launch in the first cycle after the reset");
    check_run("launch in the first cycle after the reset", stop_inst, stop_ops);

    // A reset with the ports idle, then both ROMs
    launch('h02, 4);
    reset_at(plan_cycle('h02, run_start_cycle, 1, 20), 1, 1'b0, 0, "reset early in ROM 1");
    run_full(Roms, "both ROMs after the port read");
  endtask

  // Core resets in the March and the searches of a CAM and in a cleanup
  task automatic test_reset_cam();
    int stop_inst, stop_ops;
    fresh();
    fn_rate = 2;
    fault(4, FaultCamLine0, 2, 0, 0);

    launch(Cams, 3);
    reset_at(plan_cycle(Cams, run_start_cycle, 3, 300), 2, 1'b1, Cams,
             "reset in the March of CAM 3");
    wait_end("launch in the first cycle after the reset");
    check_run("launch in the first cycle after the reset", stop_inst, stop_ops);

    launch(AllInsts, 2);
    reset_at(plan_cycle(AllInsts, run_start_cycle, 4, 1350), 3, 1'b1, 0,
             "reset in the searches of CAM 4");
    run_full(AllInsts, "all six after the reset");

    launch(Cams, 2);
    stop_at(plan_cycle(Cams, run_start_cycle, 5, 900), 1'b1, "stop of CAM 5");
    reset_at(plan_cycle(Cams, run_start_cycle, 5, 930), 4, 1'b1, 0,
             "reset in the cleanup of CAM 5");
    begin
      logic [63:0] seen;
      fn_cam_write(3, 20, 48'h5A5A_0000_0014, 1'b1);
      port_search(3, 48'h5A5A_0000_0014, "CAM 3 port after the reset", seen);
      check(seen[20] === 1'b1, "a write at the CAM 3 port after the reset is not seen");
    end
    run_full(Cams, "CAMs after the reset in a cleanup");
    for (int i = NumRoms; i < int'(NumRcInsts); i++)
      check_invalid(i, "after the run after the resets");
  endtask

  // A core reset 0.4 of a period after the edge that presents a March write
  // to CAM 3. The functional port of CAM 3 differs from the write in every
  // field, so a select or strobe that fell with the reset would show at the
  // macro before the next edge. The write lands at that edge.
  task automatic test_reset_write();
    localparam int Inst = 3;
    localparam int Port = Inst - NumRoms;
    int pred_inst, kind, addr, valid, k;
    longint unsigned data, word, entry_before, entry_after;
    longint c;
    fresh();

    // The model's first write of March element 1, one entry past the first
    void'(abr_rc_predict(1 << Inst, -1, 0));
    k = int'(CamEntries) + 2;
    do begin
      k++;
      abr_rc_pred_op(k, pred_inst, kind, addr, data, valid);
    end while (kind != OpCamWrite && k < int'(CamOps));
    word = (valid != 0 ? ValidBit : 0) | data;
    if (kind != OpCamWrite || pred_inst != Inst)
      fail("test premise: the model predicts no write of CAM 3 in March element 1");

    fn_cam_we[Port]     = 1'b0;
    fn_cam_wentry[Port] = ~CamEntryW'(addr);
    fn_cam_wdata[Port]  = ~CamBits'(data);
    fn_cam_wvalid[Port] = valid == 0;
    fn_cam_find[Port]   = 1'b0;
    fn_cam_key[Port]    = ~CamBits'(data);

    launch(1 << Inst, 3);
    c = plan_cycle(1 << Inst, run_start_cycle, Inst, k);
    wait_cycle(c, "write of CAM 3");
    entry_before = abr_rc_cam_peek(Inst, addr);
    if (!(test[Inst] === 1'b1 && g_cam[Port].ram_we === 1'b1 &&
          g_cam[Port].ram_wentry === CamEntryW'(addr) && g_cam[Port].ram_wdata === CamBits'(data) &&
          g_cam[Port].ram_wvalid === (valid != 0)))
      fail($sformatf("test premise: CAM 3 is not given the write of entry %0d in cycle %0d", addr, c
           ));
    if (entry_before == word) fail("test premise: the entry already holds the word of the write");

    reset_at(c, 2, 1'b0, 0, "reset 0.4 of a period into a write of CAM 3", 3.0);
    entry_after = abr_rc_cam_peek(Inst, addr);
    check(entry_after == word, $sformatf(
          "CAM 3 entry %0d holds 0x%013h after the reset, the write of 0x%013h expected",
          addr,
          entry_after,
          word
          ));

    run_full(1 << Inst, "CAM 3 after the reset");
    check_invalid(Inst, "after the run after the reset");
  endtask

  // The ports of instances outside the run are served, those of the
  // instance under test ignored, and the outputs hold the test's last result
  task automatic test_functional();
    int stop_inst, stop_ops;
    logic [63:0] seen;
    fresh();
    fault(1, FaultRomStale, 9, 0, 0);
    fault(3, FaultCamLine1, 33, 0, 1);
    fn_on   = 1'b1;
    fn_rate = 1;
    fn_mask = AllInsts;
    tick(50);

    // A write and a search in one cycle: the search misses the write
    fn_on = 1'b0;
    tick();
    req_write[0] = 1'b1;
    req_entry[0] = 6'd9;
    req_data[0]  = 48'hCAFE_0000_0009;
    req_valid[0] = 1'b1;
    req_find[0]  = 1'b1;
    req_key[0]   = 48'hCAFE_0000_0009;
    tick();
    check(cam_match[0][9] === 1'b0, "a search saw a write of the same cycle");
    port_search(2, 48'hCAFE_0000_0009, "search in the cycle after the write", seen);
    check(seen[9] === 1'b1, "a search missed the write of the cycle before");

    // Every instance outside the run in use in every cycle
    fn_on   = 1'b1;
    fn_mask = AllInsts;
    launch('h0A, 3);
    wait_cycle(plan_cycle('h0A, run_start_cycle, 1, 100), "ROM 1 under test");
    fn_mask    = fn_mask | 'h02;
    fn_ignored = 'h02;
    wait_cycle(plan_cycle('h0A, run_start_cycle, 1, int'(RomReads) - 100), "ROM 1 under test");
    fn_mask    = fn_mask & ~'h02;
    fn_ignored = 0;
    wait_cycle(plan_cycle('h0A, run_start_cycle, 3, 100), "CAM 3 under test");
    fn_mask    = fn_mask | 'h08;
    fn_ignored = 'h08;
    wait_cycle(plan_cycle('h0A, run_start_cycle, 3, int'(CamOps) - 100), "CAM 3 under test");
    fn_mask    = fn_mask & ~'h08;
    fn_ignored = 0;
    wait_end("functional accesses during the run");
    check_run("functional accesses during the run", stop_inst, stop_ops);
    if (fn_dropped == 0) fail("test premise: no access to an instance under test");

    // The outputs keep the test's last read and match vector
    fn_on = 1'b0;
    tick(10);
    seen = 64'(rom_rdata[1]);
    check(seen === abr_rc_rom_word(1, 0), $sformatf(
          "ROM 1 output 0x%016h after its test, the word at address 0 expected", seen));
    seen = 64'(cam_match[1]);
    check(seen === 64'h1 << 33, $sformatf(
          "CAM 3 match 0x%016h after its test, line 33 stuck at 1 expected", seen));

    // Then the port again
    port_read(1, 9, "ROM 1 port at the stale address after the test");
    port_read(1, 10, "ROM 1 port after the test");
    port_search(3, 48'h0, "CAM 3 port after the test", seen);
  endtask

  // Mostly one or two instances, so that runs stay short
  function automatic int random_enables();
    if (chance(3)) return int'($urandom_range(1, AllInsts));
    return (1 << $urandom_range(
        NumRcInsts - 1
    )) | (chance(
        2
    ) ? 1 << $urandom_range(
        NumRcInsts - 1
    ) : 0);
  endfunction

  // Random enables, faults, contents, stops, resets, clears and port traffic
  task automatic test_random();
    int runs;
    int kinds_rom[4] = '{FaultRomFlip, FaultRomOutput, FaultRomAlias, FaultRomStale};
    int tally[8];  // whole, stopped, reset, restarted, clear alone, idle stop, failing, cycles / 1000
    bit running;
    longint began;
    runs = RandomRuns;
    void'($value$plusargs("RC_RUNS=%d", runs));
    void'($urandom(RandomSeed));
    fresh();
    foreach (tally[t]) tally[t] = 0;
    began   = cycle;
    running = 1'b0;
    for (int r = 0; r < runs; r++) begin
      int en_mask, cut, target, stop_inst, stop_ops;
      longint at;
      string  what;

      if (!running) begin
        // Faults and contents
        if (chance(3)) begin
          int faults;
          abr_rc_fault_clear(-1);
          faults = $urandom_range(3);
          for (int f = 0; f < faults; f++) begin
            int inst, kind, where, other, value;
            inst  = $urandom_range(NumRcInsts - 1);
            value = $urandom_range(1);
            if (inst < int'(NumRoms)) begin
              kind = kinds_rom[$urandom_range(3)];
              where = $urandom_range(1023);
              other = kind == FaultRomAlias ? (where + int'($urandom_range(1, 1023))) % 1024 :
                  int'($urandom_range(63));
            end else begin
              kind = $urandom_range(FaultCamCell, FaultCamWrite);
              where = $urandom_range(kind == FaultCamShort ? 62 : 63);
              other = kind == FaultCamWrite ? (where + int'($urandom_range(1, 63))) % 64 :
                  kind == FaultCamShort ? where + 1 : int'($urandom_range(47));
              if (kind == FaultCamLine1) value = 1;
              if (kind == FaultCamLine0) value = 0;
            end
            fault(inst, kind, where, other, value);
          end
        end
        if (chance(5))
          for (int i = NumRoms; i < int'(NumRcInsts); i++)
          abr_rc_cam_fill(i, $urandom_range(2), $urandom);

        // Port traffic, a stop while idle, or a clear alone
        fn_on   = chance(2);
        fn_rate = $urandom_range(1, 4);
        fn_mask = AllInsts;
        if (chance(20)) begin
          stop = 1'b1;
          tick();
          stop = 1'b0;
          tally[5]++;
        end
        if (chance(40)) begin
          begin_run(0);
          clear           = 1'b1;
          run_clear_cycle = cycle;
          tick();
          clear = 1'b0;
          tick(2);
          check(
              inst_done === '0 && inst_fail === '0 && first.valid === 1'b0 && count === '0 &&
                    busy === 1'b0,
              $sformatf(
              "random run %0d: a clear alone leaves DONE 0x%02h FAIL 0x%02h count %0d",
              r,
              inst_done,
              inst_fail,
              count
              ));
          run_en    = 0;
          recording = 1'b0;
          tally[4]++;
        end

        en_mask = random_enables();
        launch(en_mask, $urandom_range(1, 6));
      end else begin
        en_mask = run_en;
      end
      running = 1'b0;

      // Whole, stopped, or reset, mostly in the first instance
      cut     = $urandom_range(9);
      target  = -1;
      for (int i = 0; i < int'(NumRcInsts); i++) begin
        if (en_mask[i] && (target < 0 || chance(3))) target = i;
      end
      at = plan_cycle(en_mask, run_start_cycle, target, $urandom_range(inst_len(target) + 3)) - 1;
      if (at <= longint'(cycle)) at = longint'(cycle) + 1;
      what = $sformatf("random run %0d, enable 0x%02h", r, en_mask);
      if (cut == 0) begin
        wait_end(what);
        check_run(what, stop_inst, stop_ops);
        tally[0]++;
      end else if (cut <= 6) begin
        stop_at(at, chance(2), what);
        wait_end(what);
        check_run(what, stop_inst, stop_ops);
        tally[1]++;
      end else begin
        int restart;
        if (chance(3)) begin
          longint early;
          early = at - longint'($urandom_range(1, 80));
          if (early > longint'(cycle)) stop_at(early, 1'b1, what);
        end
        restart = chance(2) ? random_enables() : 0;
        reset_at(at, $urandom_range(1, 3), chance(2), restart, what);
        running = restart != 0;
        tally[2]++;
        if (restart != 0) tally[3]++;
      end
      if (a_final.fail != '0) tally[6]++;
    end
    if (running) begin
      int stop_inst, stop_ops;
      wait_end("last random run");
      check_run("last random run", stop_inst, stop_ops);
    end
    tally[7] = int'((longint'(cycle) - began) / 1000);
    $display(
        "random: %0d runs, %0d whole, %0d stopped, %0d reset (%0d relaunched at once), %0d clears alone, %0d stops while idle, %0d with a failing instance, %0d thousand cycles",
        runs, tally[0], tally[1], tally[2], tally[3], tally[4], tally[5], tally[6], tally[7]);
    for (int t = 0; t < 7; t++)
      if (tally[t] == 0) fail($sformatf("test premise: random case %0d never drawn", t));
  endtask

  // Every port access reached its array, and no access went astray
  task automatic final_checks();
    int left = 0;
    fn_on = 1'b0;
    tick(3);
    service(SvcSync, "");
    foreach (fn_expect[i]) left += fn_expect[i].size();
    check(left == 0, $sformatf("%0d of %0d port accesses never reached an array", left, fn_served));
    check(abr_rc_bad_accesses() == 0, $sformatf(
          "%0d array accesses out of range", abr_rc_bad_accesses()));
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      abort("no +TEST given");
    end
    void'($value$plusargs("VERBOSE=%d", verbose));
    #1;
    rst_n = 1'b0;

    // The macro reset is a register, so the collars' pins are undefined up to
    // the first edge in reset, and a macro can take one access there. The
    // model starts after that edge.
    @(posedge clk);
    #1;
    abr_rc_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tick(4);
    case (test_name)
      "rc_pass":        test_pass();
      "rc_rom_faults":  test_rom_faults();
      "rc_cam_faults":  test_cam_faults();
      "rc_first_order": test_first_order();
      "rc_stop_rom":    test_stop_rom();
      "rc_stop_cam":    test_stop_cam();
      "rc_reset_rom":   test_reset_rom();
      "rc_reset_cam":   test_reset_cam();
      "rc_reset_write": test_reset_write();
      "rc_functional":  test_functional();
      "rc_random":      test_random();
      "rc_sig_zero":    test_sig_zero();
      default:          abort("unknown test");
    endcase
    final_checks();
    $display(
        "stops that took the next operation: %0d of %0d; done_o in the last busy cycle: %0d of %0d",
        stop_latency[1], stop_latency[0] + stop_latency[1], done_offset[0],
        done_offset[0] + done_offset[1]);
    $display("%0d checks of the test, %0d by the monitors, %0d port accesses served, %0d errors",
             checks, monitor_checks, fn_served, errors);
    `ABR_VERDICT
  end

endmodule

`undef RC_MONITOR
