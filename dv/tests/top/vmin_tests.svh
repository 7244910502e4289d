// Directed Vmin sweep tests, expected values from the C sweep model

// C MODEL
import "DPI-C" abr_dpi_fault_weak = function int vmin_dpi_fault_weak(
  input int mem,
  input int row,
  input int col,
  input int bit_pos,
  input int threshold,
  input int value);
import "DPI-C" abr_vmin_model_reset = function void vmin_dpi_reset();
import "DPI-C" abr_vmin_model_spare = function int vmin_dpi_spare(
  input int kind,
  input int target,
  input int spare,
  input int block,
  input int addr);
import "DPI-C" abr_vmin_model_fails = function int vmin_dpi_fails(
  input int mem,
  input int level,
  input int algo,
  input int fast_col,
  input int complement,
  input int bg_mask);
import "DPI-C" abr_vmin_model_sweep = function int vmin_dpi_sweep(
  input bit [NumMems-1:0] mem_en,
  input int               first,
  input int               last,
  input int               step,
  input int               algo,
  input int               fast_col,
  input int               complement,
  input int               bg_mask,
  input int               commits,
  input int               abandon);
import "DPI-C" abr_vmin_model_entry = function void vmin_dpi_entry(
  input  int mem,
  output int state,
  output int level);
import "DPI-C" abr_vmin_model_count = function int vmin_dpi_count();
import "DPI-C" abr_vmin_model_levels = function int vmin_dpi_levels(input int index);
import "DPI-C" abr_vmin_model_level_count = function int vmin_dpi_level_count();
import "DPI-C" abr_vmin_model_summary = function void vmin_dpi_summary(
  output bit [NumMems-1:0] done,
  output bit [NumMems-1:0] fail);
import "DPI-C" abr_vmin_model_mem_status = function int vmin_dpi_mem_status(input int mem);

// REGISTER FIELDS
localparam int unsigned VminIrqDone = 9;
localparam int unsigned VminFeatureBit = 20;
localparam int unsigned VminStartBit = 31;
localparam int unsigned VminStBusy = 0;
localparam int unsigned VminStNominal = 1;
localparam logic [31:0] VminIrqBoth = (32'h1 << VminIrqDone) | 32'h1;

// Outcomes of VMIN_STATUS.OUTCOME
localparam int VminDone = 1;
localparam int VminStopped = 2;
localparam int VminTimeout = 3;
localparam int VminLost = 4;

localparam longint unsigned VminSweepLimit = 1_500_000;

// Settings of one sweep and of the runs of its levels
typedef struct {
  logic [NumMems-1:0] mems;
  int                 first;
  int                 last;
  int                 step;
  int                 timeout;
  abr_algo_e          algo;
  bit                 fast_col;
  bit                 complement;
  int                 bg;
  int                 budget;
} vmin_cfg_t;

typedef struct {
  int busy;
  int nominal;
  int step;
  int outcome;
  int level;
  int count;
} vmin_status_t;

// Regulator observations at the last start
int unsigned     vmin_rise_mark = 0;
int unsigned     vmin_ack_mark = 0;
int unsigned     vmin_fall_mark = 0;
longint unsigned vmin_end_cycle = 0;

// Edge after which irq_o was first seen high while the watch is armed
bit              vmin_irq_watch = 1'b0;
longint unsigned vmin_irq_edge = 0;

always @(negedge clk)
  if (vmin_irq_watch && vmin_irq_edge == 0 && irq === 1'b1)
    vmin_irq_edge = cycle - 1;

// First collar command after the watch is armed
bit              vmin_active_watch = 1'b0;
longint unsigned vmin_first_active = 0;

always @(posedge clk)
  if (vmin_active_watch && vmin_first_active == 0 && |collar_active)
    vmin_first_active = cycle;

// Regulator port of a build without the sweep
bit vmin_port_watch = 1'b0;

always @(posedge clk)
  if (tb_monitor_mismatch(
          vmin_port_watch && rst_n && (supply_req !== 1'b0 || supply_level !== 6'd0)
      ))
    tb_error(
        $sformatf(
        "supply_req_o %b supply_level_o %0d in a build without the sweep", supply_req, supply_level
        ));

// HELPERS
function automatic vmin_cfg_t vmin_cfg(input logic [NumMems-1:0] mems, input int first,
                                       input int last, input int step);
  vmin_cfg_t cfg;
  cfg.mems       = mems;
  cfg.first      = first;
  cfg.last       = last;
  cfg.step       = step;
  cfg.timeout    = 10;
  cfg.algo       = AlgoChecker;
  cfg.fast_col   = 1'b0;
  cfg.complement = 1'b0;
  cfg.bg         = 1;
  cfg.budget     = 8;
  return cfg;
endfunction

function automatic logic [NumMems-1:0] vmin_mem(input int mem);
  return NumMems'(1) << mem;
endfunction

function automatic logic [31:0] vmin_word(input vmin_cfg_t cfg, input bit start);
  return (32'(start) << VminStartBit) | (32'(cfg.timeout & 'h1F) << 24) |
      (32'(cfg.step & 'h3F) << 16) | (32'(cfg.last & 'h3F) << 8) | 32'(cfg.first & 'h3F);
endfunction

function automatic logic [31:0] vmin_runopt(input vmin_cfg_t cfg);
  return (32'(cfg.bg) << 4) | (32'(cfg.complement) << 1) | 32'(cfg.fast_col);
endfunction

function automatic vmin_status_t vmin_decode(input logic [31:0] data);
  vmin_status_t status;
  status.busy    = int'(data[0]);
  status.nominal = int'(data[1]);
  status.step    = int'(data[6:4]);
  status.outcome = int'(data[10:8]);
  status.level   = int'(data[21:16]);
  status.count   = int'(data[30:24]);
  return status;
endfunction

task automatic vmin_status(output vmin_status_t status);
  logic [31:0] data;
  reg_read(RegsVminStatus, data);
  status = vmin_decode(data);
endtask

// Fresh state: no fault, no spare in the sweep model, a well-behaved
// regulator and the home node quiesced
task automatic vmin_begin();
  repair_clear_faults();
  vmin_dpi_reset();
  reg_defaults();
  wait_loaded();
  quiesce(1'b1);
endtask

function automatic void vmin_weak(input int mem, input int row, input int col, input int bit_pos,
                                  input int threshold, input int value);
  if (vmin_dpi_fault_weak(mem, row, col, bit_pos, threshold, value) != 0)
    tb_error($sformatf("weak cell refused: mem %0d row %0d col %0d bit %0d", mem, row, col, bit_pos
             ));
endfunction

// A spare put in use over REP_WR and in the sweep model
task automatic vmin_use_spare(input abr_rep_kind_e kind, input int target, input int spare,
                              input int block, input int addr);
  logic [31:0] status;
  int          rc;
  repair_write_record(repair_rec(kind, target, spare, block, addr), status);
  tb_check(!status[1], $sformatf(
           "record kind %0d target %0d spare %0d addr %0d refused", kind, target, spare, addr));
  rc = vmin_dpi_spare(int'(kind), target, spare, block, addr);
  tb_check(
      rc == 0, $sformatf(
      "sweep model refuses the spare kind %0d target %0d spare %0d: %0d", kind, target, spare, rc));
endtask

// The premise of a test: the model sees mem fail, or pass, at level
function automatic void vmin_premise(input vmin_cfg_t cfg, input int mem, input int level,
                                     input bit fails);
  int seen;
  seen = vmin_dpi_fails(mem, level, int'(cfg.algo), cfg.fast_col, cfg.complement, cfg.bg);
  tb_check(seen == int'(fails), $sformatf(
           "test premise: the C model has memory %0d %s at level %0d",
           mem,
           seen != 0 ? "failing" : "passing",
           level
           ));
endfunction

// Settings of the runs, then VMIN_CTRL with START; err is its PSLVERR
task automatic vmin_launch(input vmin_cfg_t cfg, output bit err);
  run_setup(ModeTest, 1, cfg.budget, cfg.algo, cfg.mems, vmin_runopt(cfg));
  reg_write(RegIrqStatus, VminIrqBoth);
  vmin_rise_mark = reg_levels.size();
  vmin_ack_mark  = reg_ack_cycles.size();
  vmin_fall_mark = reg_fall_cycles.size();
  apb_write(RegsVminCtrl, vmin_word(cfg, 1'b1), err);
endtask

// A start that must be accepted, and the busy status from the next access
task automatic vmin_start(input vmin_cfg_t cfg, input string what, input bit check_busy = 1'b1);
  logic [31:0] data;
  bit          err;
  vmin_launch(cfg, err);
  if (err) begin
    tb_fatal({what, ": VMIN_CTRL.START refused"});
    return;
  end
  if (!check_busy) return;
  reg_read(RegsVminStatus, data);
  tb_check(data[VminStBusy] && data[10:8] == 0, $sformatf(
           "%s: VMIN_STATUS 0x%08h after the start, BUSY without an outcome expected", what, data));
  reg_read(RegStatus, data);
  tb_check(data[StatusBusy] && !data[StatusOpen], $sformatf(
           "%s: STATUS 0x%02h during the sweep, BUSY without OPEN expected", what, data[7:0]));
endtask

// Wait for IRQ_STATUS.VMIN_DONE, then clear it and DONE
task automatic vmin_wait_end(input string what, input longint unsigned limit = VminSweepLimit);
  logic            [31:0] data;
  longint unsigned        start;
  start = cycle;
  forever begin
    tb_idle(50);
    reg_read(RegIrqStatus, data);
    if (data[VminIrqDone]) break;
    if (cycle - start > limit) begin
      reg_read(RegsVminStatus, data);
      tb_fatal($sformatf(
               "%s: sweep did not end within %0d cycles, VMIN_STATUS 0x%08h", what, limit, data));
      break;
    end
  end
  vmin_end_cycle = cycle;
  reg_write(RegIrqStatus, VminIrqBoth);
endtask

task automatic vmin_wait_step(input int step, input string what,
                              input longint unsigned limit = 200_000);
  vmin_status_t    status;
  longint unsigned start;
  start = cycle;
  forever begin
    vmin_status(status);
    if (status.step == step) break;
    if (cycle - start > limit) begin
      tb_fatal($sformatf("%s: VMIN_STATUS.STEP never read %0d", what, step));
      break;
    end
  end
endtask

// Regulator events of the sweep in progress, counted from its start
task automatic vmin_wait_rises(input int unsigned count, input string what);
  longint unsigned start;
  start = cycle;
  while (reg_levels.size() < vmin_rise_mark + count) begin
    @(posedge clk);
    if (cycle - start > VminSweepLimit) begin
      tb_fatal($sformatf(
               "%s: %0d requests seen, %0d awaited", what, reg_levels.size() - vmin_rise_mark, count
               ));
      break;
    end
  end
endtask

task automatic vmin_wait_acks(input int unsigned count, input string what);
  longint unsigned start;
  start = cycle;
  while (reg_ack_cycles.size() < vmin_ack_mark + count) begin
    @(posedge clk);
    if (cycle - start > VminSweepLimit) begin
      tb_fatal($sformatf(
               "%s: %0d acknowledges seen, %0d awaited",
               what,
               reg_ack_cycles.size() - vmin_ack_mark,
               count
               ));
      break;
    end
  end
endtask

task automatic vmin_wait_falls(input int unsigned count, input string what);
  longint unsigned start;
  start = cycle;
  while (reg_fall_cycles.size() < vmin_fall_mark + count) begin
    @(posedge clk);
    if (cycle - start > VminSweepLimit) begin
      tb_fatal($sformatf(
               "%s: %0d falling requests seen, %0d awaited",
               what,
               reg_fall_cycles.size() - vmin_fall_mark,
               count
               ));
      break;
    end
  end
endtask

// Every VMIN_LOG entry against the model, and MEM_STATUS with it
task automatic vmin_check_log(input bit with_status, input string what);
  int unsigned shown;
  shown = 0;
  for (int m = 0; m < NumMems; m++) begin
    int state, level, status_want;
    logic [31:0] entry, want, mem_state;
    vmin_dpi_entry(m, state, level);
    want = (32'(level) << 8) | 32'(state);
    reg_write(RegMemSel, 32'(m));
    reg_read(RegsVminLog, entry);
    if (tb_mismatch(entry != want)) begin
      shown++;
      if (shown <= 6)
        tb_error($sformatf(
                 "%s: VMIN_LOG of memory %0d is state %0d level %0d, C model state %0d level %0d",
                 what,
                 m,
                 entry[1:0],
                 entry[13:8],
                 state,
                 level
                 ));
    end
    if (with_status) begin
      status_want = vmin_dpi_mem_status(m);
      reg_read(RegMemStatus, mem_state);
      if (tb_mismatch(int'(mem_state[2:0]) != status_want)) begin
        shown++;
        if (shown <= 6)
          tb_error($sformatf(
                   "%s: MEM_STATUS.STATE of memory %0d is %0d, C model %0d",
                   what,
                   m,
                   mem_state[2:0],
                   status_want
                   ));
      end
    end
  end
  if (shown > 6) tb_error($sformatf("%s: %0d log entries or states differ", what, shown));
endtask

// The sweep that has just ended against the model. commits is -1 for a
// natural end, else the levels committed before the abandon with outcome
// abandon. requests is the number of levels requested, -1 for the model's
// natural count. The summaries are checked when no run started after the
// last committed level.
task automatic vmin_check(input vmin_cfg_t cfg, input int commits, input int abandon,
                          input int requests, input bit summary_valid, input string what);
  int                  outcome;
  int                  requested;
  logic         [31:0] data;
  vmin_status_t        status;
  outcome = vmin_dpi_sweep(
      cfg.mems,
      cfg.first,
      cfg.last,
      cfg.step,
      int'(cfg.algo),
      cfg.fast_col,
      cfg.complement,
      cfg.bg,
      commits,
      abandon
  );
  if (outcome < 0) begin
    tb_error({what, ": the C model refuses the settings"});
    return;
  end
  if (requests < 0) requests = vmin_dpi_level_count();

  // Levels requested, in order
  requested = reg_levels.size() - vmin_rise_mark;
  tb_check(requested == requests, $sformatf(
           "%s: %0d levels requested, %0d expected", what, requested, requests));
  for (int i = 0; i < requested; i++)
    tb_check(reg_levels[vmin_rise_mark+i] == vmin_dpi_levels(i), $sformatf(
             "%s: request %0d at level %0d, C model level %0d",
             what,
             i,
             reg_levels[vmin_rise_mark+i],
             vmin_dpi_levels(
                 i
             )
             ));

  // Status
  reg_read(RegsVminStatus, data);
  status = vmin_decode(data);
  tb_check(
      status.busy == 0 && status.step == 0 && status.outcome == outcome &&
               status.count == vmin_dpi_count(),
      $sformatf(
      "%s: VMIN_STATUS 0x%08h (busy %0d step %0d outcome %0d count %0d), C model outcome %0d count %0d",
      what,
      data,
      status.busy,
      status.step,
      status.outcome,
      status.count,
      outcome,
      vmin_dpi_count()
      ));
  if (requested > 0)
    tb_check(
        status.level == reg_levels[$], $sformatf(
        "%s: VMIN_STATUS.LEVEL %0d, last level requested %0d", what, status.level, reg_levels[$]));
  reg_read(RegStatus, data);
  tb_check(!data[StatusBusy], $sformatf("%s: STATUS.BUSY after the sweep", what));

  // Log, per-memory status and summaries
  begin
    string levels;
    levels = "";
    for (int i = 0; i < requested; i++)
    levels = {levels, $sformatf(" %0d", reg_levels[vmin_rise_mark+i])};
    $display("VMIN_SWEEP %s: levels%s, outcome %0d, %0d committed", what, levels, status.outcome,
             status.count);
  end
  vmin_check_log(summary_valid, what);
  if (summary_valid) begin
    bit [NumMems-1:0] done_want, fail_want;
    logic [NumMems-1:0] done, fail;
    vmin_dpi_summary(done_want, fail_want);
    run_summary(done, fail);
    tb_check(done == done_want && fail == fail_want, $sformatf(
             "%s: DONE 0x%012h FAIL 0x%012h, C model 0x%012h and 0x%012h",
             what,
             done,
             fail,
             done_want,
             fail_want
             ));
  end
endtask

// A whole sweep that must end naturally
task automatic vmin_sweep(input vmin_cfg_t cfg, input string what);
  vmin_start(cfg, what);
  vmin_wait_end(what);
  vmin_check(cfg, -1, 0, -1, 1'b1, what);
endtask

// REP_STATUS of every spare that can serve the memories, by query
task automatic vmin_spare_states(input logic [NumMems-1:0] mems, output logic [31:0] states[$]);
  states.delete();
  for (int m = 0; m < NumMems; m++) begin
    logic [31:0] status;
    if (!mems[m]) continue;
    for (int s = 0; s < 2; s++) begin
      repair_query(repair_rec(RepLocRow, m, s, 0, 0), status);
      states.push_back(status);
      if (m < NumTagMems && s == 1) continue;
      repair_query(repair_rec(RepLocCol, m, s, 0, 0), status);
      states.push_back(status);
    end
    if (m < NumTagMems && m % MemsPerGroup == 0) begin
      for (int s = 0; s < 2; s++) begin
        repair_query(repair_rec(RepGlbRow, m / MemsPerGroup, s, 0, 0), status);
        states.push_back(status);
        repair_query(repair_rec(RepComCol, m / MemsPerGroup, s, 0, 0), status);
        states.push_back(status);
      end
    end
  end
endtask

// A sweep that must leave every repair register as it was
task automatic vmin_sweep_keeps_spares(input vmin_cfg_t cfg, input string what);
  logic [31:0] old_states[$], new_states[$];
  vmin_spare_states(cfg.mems, old_states);
  vmin_sweep(cfg, what);
  vmin_spare_states(cfg.mems, new_states);
  tb_check(new_states == old_states, {what, ": a repair register changed in the sweep"});
endtask

// A write that must be refused and leave the register as it was
task automatic vmin_refused_write(input logic [11:0] addr, input logic [31:0] data,
                                  input string what, input logic [3:0] strb = 4'hF);
  logic [31:0] old_value, new_value;
  bit err;
  reg_read(addr, old_value);
  apb_write(addr, data, err, strb);
  tb_check(err, $sformatf("%s: write 0x%08h to 0x%03h accepted", what, data, addr));
  reg_read(addr, new_value);
  tb_check(
      new_value == old_value, $sformatf(
      "%s: refused write changed 0x%03h from 0x%08h to 0x%08h", what, addr, old_value, new_value));
endtask

task automatic vmin_accepted_write(input logic [11:0] addr, input logic [31:0] data,
                                   input logic [31:0] want, input string what);
  bit err;
  apb_write(addr, data, err);
  tb_check(!err, $sformatf("%s: write 0x%08h to 0x%03h refused", what, data, addr));
  reg_expect(addr, want, 32'hFFFF_FFFF, what);
endtask

// No request rises for a while after a refused start
task automatic vmin_expect_no_request(input string what);
  int unsigned rises;
  rises = reg_levels.size();
  tb_idle(60);
  tb_check(reg_levels.size() == rises && supply_req === 1'b0, {
           what, ": a level was requested after a refused start"});
endtask

// Commands refused while a sweep is in progress, each leaving its state
task automatic vmin_refuse_all(input string what);
  logic [31:0] data, rep_before, uc_before, fuse_before;
  bit err;
  reg_read(RegStatus, data);
  tb_check(data[StatusBusy] && !data[StatusOpen], $sformatf(
           "%s: STATUS 0x%02h, BUSY without OPEN expected", what, data[7:0]));
  reg_read(RegRepStatus, rep_before);
  reg_read(RegFuseStatus, fuse_before);
  vmin_refused_write(RegsVminCtrl, 32'h0A05_0A14, {what, ": VMIN_CTRL settings"});
  vmin_refused_write(RegsVminCtrl, 32'h8A05_0A14, {what, ": VMIN_CTRL.START"});
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, {what, ": CMD.START accepted"});
  apb_write(RegDumpCtrl, (32'd40 << 8) | 32'h1, err);
  tb_check(err, {what, ": DUMP_CTRL.START accepted"});
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(err, {what, ": IST_CTRL.START accepted"});
  apb_write(RegRepWr, 32'(repair_rec(RepLocRow, 2, 0, 0, 9)), err);
  tb_check(err, {what, ": REP_WR accepted"});
  apb_write(RegRepSel, 32'(repair_rec(RepLocRow, 2, 0, 0, 0)), err);
  tb_check(err, {what, ": REP_SEL accepted"});
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(err, {what, ": CHAIN_CTRL.READ accepted"});
  apb_write(RegChainCtrl, 32'h2, err);
  tb_check(err, {what, ": CHAIN_CTRL.LOAD accepted"});
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, {what, ": FUSE_CTRL.PROGRAM accepted"});
  reg_write(RegUcAddr, 32'h3);
  reg_read(RegUcData, uc_before);
  vmin_refused_write(RegUcData, uc_before ^ 32'h0000_2003, {what, ": UC_DATA"});
  vmin_refused_write(RegMemEn0, 32'h0000_0001, {what, ": MEM_EN0"});
  vmin_refused_write(RegMemEn1, 32'h0000_8000, {what, ": MEM_EN1"});
  tb_idle(10);
  reg_expect(RegRepStatus, rep_before, 32'hFFFF_FFFF, {what, ": REP_STATUS after refused records"});
  reg_expect(RegFuseStatus, fuse_before | 32'h10, 32'hFFFF_FFFF, {
             what, ": FUSE_STATUS with REFUSED set and nothing else changed"});
  reg_expect(RegChainStatus, 32'h0, 32'h1, {what, ": CHAIN_STATUS.BUSY"});
  reg_expect(RegDumpStatus, 32'h0, 32'h100, {what, ": DUMP_STATUS.BUSY"});
  reg_expect(RegIstStatus, 32'h0, 32'h1, {what, ": IST_STATUS.BUSY"});
endtask

// March and copy requests refused while the supply is not nominal, with no
// sweep in progress and the access open
task automatic vmin_refuse_unsupplied(input string what);
  logic [31:0] data;
  bit          err;
  reg_read(RegStatus, data);
  tb_check(!data[StatusBusy] && data[StatusOpen], $sformatf(
           "%s: STATUS 0x%02h, OPEN without BUSY expected", what, data[7:0]));
  reg_expect(RegsVminStatus, 32'h0, 32'h3, {what, ": VMIN_STATUS.NOMINAL and BUSY"});
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, {what, ": CMD.START accepted"});
  apb_write(RegDumpCtrl, (32'd40 << 8) | 32'h1, err);
  tb_check(err, {what, ": DUMP_CTRL.START accepted"});
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(err, {what, ": IST_CTRL.START accepted"});
  vmin_refused_write(RegsVminCtrl, 32'h8A05_0A14, {what, ": VMIN_CTRL.START"});
  vmin_accepted_write(RegsVminCtrl, 32'h0A02_0519, 32'h0A02_0519, {what, ": VMIN_CTRL settings"});
  vmin_refused_write(RegsVminCtrl, 32'h8A05_0A14, {what, ": VMIN_CTRL.START after new settings"});
  tb_idle(10);
  reg_read(RegStatus, data);
  tb_check(!data[StatusBusy], {what, ": STATUS.BUSY after refused starts"});
  reg_expect(RegDumpStatus, 32'h0, 32'h100, {what, ": DUMP_STATUS.BUSY"});
  reg_expect(RegIstStatus, 32'h0, 32'h1, {what, ": IST_STATUS.BUSY"});
  vmin_expect_no_request(what);
endtask

// Requests that only move records, and settings, accepted with the access
// open and nothing busy. With full set the fuse family's models follow the
// spares and check the chain image and the programming; otherwise only the
// acceptance is checked, for a test whose run-time repair enabled spares
// that those models do not hold.
task automatic vmin_accept_records(input bit full, input string what);
  abr_rep_rec_t        rec;
  logic         [31:0] status;
  rec = repair_rec(RepLocRow, 2, 0, 0, 9);
  if (full) fuse_soft(rec);
  else repair_write_record(rec, status);
  repair_query(rec, status);
  tb_check(status[RepStValid] && status[RepStEn] && status[24:16] == 9, $sformatf(
           "%s: REP_SEL query of the new spare gave REP_STATUS 0x%08h", what, status));
  chain_readout({what, ": readout"});
  if (full) begin
    chain_check_image({what, ": readout"});
    fuse_program_check({what, ": fuse programming"});
  end else begin
    fuse_program_cmd(status, {what, ": fuse programming"});
    tb_check(!status[FuseStRefused], $sformatf(
             "%s: FUSE_STATUS 0x%08h after FUSE_CTRL.PROGRAM", what, status));
  end
  reg_write(RegUcAddr, 32'h3);
  vmin_accepted_write(RegUcData, 32'h00_4009, 32'h00_4009, {what, ": UC_DATA"});
  vmin_accepted_write(RegMemEn0, 32'h0000_0001, 32'h0000_0001, {what, ": MEM_EN0"});
  vmin_accepted_write(RegMemEn1, 32'h0000_8000, 32'h0000_8000, {what, ": MEM_EN1"});
  vmin_accepted_write(RegBudget, 32'd5, 32'd5, {what, ": BUDGET"});
  reg_write(RegBudget, 32'd8);
endtask

// Every start accepted on tracker 47, with the supply nominal, the access
// open and nothing busy
task automatic vmin_accept_all(input string what);
  vmin_cfg_t               cfg;
  logic      [NumMems-1:0] mem47;
  logic      [       31:0] data;
  bit                      err;
  mem47 = vmin_mem(47);
  reg_expect(RegsVminStatus, 32'h2, 32'h3, {what, ": VMIN_STATUS.NOMINAL without BUSY"});

  // CMD.START
  run_setup(ModeTest, 1, 8, AlgoChecker, mem47);
  reg_write(RegIrqStatus, 32'hF);
  run_start(err);
  tb_check(!err, {what, ": CMD.START refused"});
  if (!err) run_wait(200_000);
  fn_forget(mem47);

  // DUMP_CTRL.START
  apb_write(RegDumpCtrl, (32'd47 << 8) | 32'h1, err);
  tb_check(!err, {what, ": DUMP_CTRL.START refused"});
  for (int n = 0; n < 400 && !err; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  reg_expect(RegDumpStatus, 32'h0, 32'h100, {what, ": DUMP_STATUS.BUSY after the dump"});
  reg_write(RegIrqStatus, 32'hF);

  // IST_CTRL.START under CTRL.SWQ
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, {what, ": IST_CTRL.START refused"});
  if (!err) begin
    periph_ist_wait(200_000, data);
    tb_check(data[6:0] == 7'h08, $sformatf("%s: IST_STATUS 0x%02h after the test", what, data[6:0]
             ));
  end
  fn_forget(mem47);
  reg_write(RegIrqStatus, 32'hF);

  // VMIN_CTRL.START
  cfg = vmin_cfg(mem47, 12, 12, 1);
  vmin_sweep(cfg, {what, ": sweep of tracker 47"});
  fn_forget(mem47);
endtask

// A confirmed corrected-error entry of tracker 45, read twice by the home node
task automatic vmin_ecc_entry(input string what);
  int unsigned addr;
  addr = ecc_word(20, 1);
  hn_break(45, addr, 7);
  hn_allow(45, addr, 7);
  ecc_read_expect(45, addr, 1, {what, ", first read"});
  hn_flush();
  ecc_read_expect(45, addr, 1, {what, ", second read"});
  hn_flush();
  ecc_expect_entry(0, EntConfirmed, LocCell, 2, 45, addr, 7, {what, ", confirmed"});
endtask

// A commanded run-time repair that must wait: due, not busy, no quiesce
task automatic vmin_expect_repair_waits(input string what);
  int unsigned        step;
  logic        [31:0] status;
  ecc_step(step, status);
  tb_check(step == 1 && status[EccStDue] && !status[EccStBusy], $sformatf(
           "%s: ECC_STATUS 0x%08h, due and waiting expected", what, status));
  tb_check(quiesce_req === 1'b0, {what, ": quiesce_req_o high while the repair waits"});
endtask

// Core reset with an APB read of VMIN_STATUS in the first cycle after it ends
task automatic vmin_core_reset(input string what);
  logic [31:0] data;
  bit          err;
  bit          first_open;
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  #0.1;
  tb_check(supply_req === 1'b0, {what, ": supply_req_o high as the core reset is asserted"});
  tb_swq = 1'b0;
  tb_idle(6);
  fork
    begin
      tb_idle(3);
      @(negedge clk);
      #0.3;
      rst_n = 1'b1;
    end
    apb_read(RegsVminStatus, data, err);
    begin
      @(posedge rst_n);
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      first_open = psel && penable;
    end
  join
  tb_check(first_open, {what, ": the read was not in its access phase when pready_o rose"});
  tb_check(!err && data == 32'h0, $sformatf(
           "%s: VMIN_STATUS 0x%08h err %0d in the first cycle after the reset, zero expected",
           what,
           data,
           err
           ));
endtask

// TESTS

// One weak cell in a tag bank and one in another block of its group
task automatic vmin_weak_tag();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg      = vmin_cfg(repair_group_mask(2), 40, 10, 5);
  cfg.algo = AlgoMarchCm;
  vmin_weak(9, 100, 1, 33, 28, 1);
  vmin_weak(10, 400, 3, 79, 12, 0);
  vmin_premise(cfg, 9, 25, 1'b1);
  vmin_premise(cfg, 9, 30, 1'b0);
  vmin_sweep_keeps_spares(cfg, "tag weak cells");
  quiesce(1'b0);
endtask

// Data buffers in fast-column order with complement over two backgrounds,
// and a weak cell in a memory outside MEM_EN
task automatic vmin_weak_dbuf();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg            = vmin_cfg(vmin_mem(33) | vmin_mem(34), 50, 30, 4);
  cfg.algo       = AlgoMarchCm;
  cfg.fast_col   = 1'b1;
  cfg.complement = 1'b1;
  cfg.bg         = 3;
  vmin_weak(33, 77, 2, 140, 45, 0);
  vmin_weak(34, 3, 0, 0, 31, 1);
  vmin_weak(35, 20, 1, 5, 63, 1);
  vmin_premise(cfg, 33, 42, 1'b1);
  vmin_premise(cfg, 34, 30, 1'b1);
  vmin_sweep_keeps_spares(cfg, "data-buffer weak cells");
  quiesce(1'b0);
endtask

// Both tracker groups over the whole level range
task automatic vmin_weak_trk();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10) | repair_group_mask(11), 63, 0, 9);
  vmin_weak(41, 17, 2, 50, 50, 1);
  vmin_weak(46, TrkRows - 1, 3, TrkBits - 1, 1, 0);
  vmin_premise(cfg, 41, 45, 1'b1);
  vmin_premise(cfg, 46, 0, 1'b1);
  vmin_sweep_keeps_spares(cfg, "tracker weak cells");
  quiesce(1'b0);
endtask

// Weak cells in a row and a bit that spares replace have no effect, and a
// weak cell elsewhere in the group still sets its memory's level
task automatic vmin_spare_replaced();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10), 40, 20, 10);
  vmin_use_spare(RepLocRow, 40, 0, 0, 10);
  vmin_weak(40, 10, 2, 30, 60, 1);
  vmin_use_spare(RepLocCol, 41, 1, 0, 20);
  vmin_weak(41, 5, 1, 20, 60, 0);
  vmin_weak(42, 11, 0, 30, 35, 1);
  vmin_premise(cfg, 40, 20, 1'b0);
  vmin_premise(cfg, 41, 20, 1'b0);
  vmin_premise(cfg, 42, 30, 1'b1);
  vmin_sweep_keeps_spares(cfg, "replaced cells");
  quiesce(1'b0);
endtask

// Weak cells in spare rows and spare columns in use set the level of the
// memory they serve; a spare row overridden by a higher one does not
task automatic vmin_spare_in_use();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(11) | vmin_mem(34), 45, 15, 5);
  vmin_use_spare(RepLocRow, 44, 1, 0, 33);
  vmin_weak(44, TrkRows + 1, 0, 7, 35, 1);
  vmin_use_spare(RepLocCol, 45, 0, 0, 50);
  vmin_weak(45, 12, 3, TrkBits, 25, 0);
  vmin_use_spare(RepLocRow, 46, 0, 0, 3);
  vmin_use_spare(RepLocRow, 46, 1, 0, 3);
  vmin_weak(46, TrkRows, 1, 9, 60, 1);
  vmin_weak(46, TrkRows + 1, 2, 9, 22, 0);
  vmin_use_spare(RepLocCol, 34, 1, 0, 143);
  vmin_weak(34, 50, 2, DbufBits + 1, 22, 1);
  vmin_premise(cfg, 44, 30, 1'b1);
  vmin_premise(cfg, 45, 20, 1'b1);
  vmin_premise(cfg, 46, 25, 1'b0);
  vmin_premise(cfg, 46, 20, 1'b1);
  vmin_premise(cfg, 34, 20, 1'b1);
  vmin_sweep_keeps_spares(cfg, "spares in use");
  quiesce(1'b0);
endtask

// Weak cells in unused spare rows and column slots never set a level
task automatic vmin_spare_unused();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10) | vmin_mem(36), 50, 30, 10);
  vmin_weak(40, TrkRows, 0, 3, 63, 1);
  vmin_weak(40, TrkRows + 1, 3, 90, 63, 0);
  vmin_weak(41, 30, 1, TrkBits, 63, 1);
  vmin_weak(41, 31, 2, TrkBits + 1, 63, 0);
  vmin_weak(36, DbufRows + 1, 2, 77, 63, 1);
  vmin_weak(36, 60, 0, DbufBits, 63, 0);
  vmin_weak(43, 2, 2, 2, 33, 1);
  vmin_premise(cfg, 40, 30, 1'b0);
  vmin_premise(cfg, 41, 30, 1'b0);
  vmin_premise(cfg, 36, 30, 1'b0);
  vmin_premise(cfg, 43, 30, 1'b1);
  vmin_sweep_keeps_spares(cfg, "unused spares");
  quiesce(1'b0);
endtask

// Tag group 5 with global row 0 on row 200 and common column 0 for block 3:
// their cells set levels, the replaced row and the unused global row do not
task automatic vmin_tag_global();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(5), 40, 20, 8);
  vmin_use_spare(RepGlbRow, 5, 0, 0, 200);
  vmin_use_spare(RepComCol, 5, 0, 3, 44);
  vmin_weak(21, TagRows + 2, 2, 10, 33, 1);
  vmin_weak(22, 200, 1, 60, 63, 1);
  vmin_weak(23, 300, 0, TagBits + 1, 27, 0);
  vmin_weak(20, TagRows + 3, 1, 5, 63, 1);
  vmin_premise(cfg, 21, 32, 1'b1);
  vmin_premise(cfg, 22, 24, 1'b0);
  vmin_premise(cfg, 23, 24, 1'b1);
  vmin_premise(cfg, 20, 24, 1'b0);
  vmin_sweep_keeps_spares(cfg, "tag group with a global row");
  quiesce(1'b0);
endtask

// A memory failing at the first level is left out of every later level
task automatic vmin_fail_first();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10), 30, 10, 10);
  vmin_weak(41, 40, 0, 60, 40, 1);
  vmin_weak(42, 8, 3, 12, 15, 0);
  vmin_premise(cfg, 41, 30, 1'b1);
  vmin_sweep(cfg, "failing at the first level");
  quiesce(1'b0);
endtask

// Every memory passes every level: weak cells below the last level only
task automatic vmin_all_pass();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(9) | repair_group_mask(11), 25, 10, 5);
  vmin_weak(37, 9, 1, 100, 5, 1);
  vmin_weak(45, 9, 2, 10, 10, 0);
  vmin_premise(cfg, 37, 10, 1'b0);
  vmin_premise(cfg, 45, 10, 1'b0);
  vmin_sweep(cfg, "every memory passing");
  quiesce(1'b0);
endtask

// The sweep ends early at the level at which every memory still in it fails
task automatic vmin_early_end();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10), 60, 0, 5);
  vmin_weak(40, 4, 0, 4, 50, 1);
  vmin_weak(41, 5, 1, 5, 45, 1);
  vmin_weak(42, 6, 2, 6, 45, 0);
  vmin_weak(43, 7, 3, 7, 45, 1);
  vmin_premise(cfg, 40, 45, 1'b1);
  vmin_premise(cfg, 43, 40, 1'b1);
  void'(vmin_dpi_sweep(cfg.mems, cfg.first, cfg.last, cfg.step, int'(cfg.algo), 0, 0, 1, -1, 0));
  tb_check(
      vmin_dpi_level_count() < 13, $sformatf(
      "test premise: the C model requests %0d levels, an early end expected", vmin_dpi_level_count()
      ));
  vmin_sweep(cfg, "early end");
  quiesce(1'b0);
endtask

// All four memories of a group fail at one level in the same cycle, while
// a memory of the other tracker group goes on
task automatic vmin_group_fail();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10) | vmin_mem(44), 40, 20, 5);
  for (int m = 40; m < 44; m++) vmin_weak(m, 20, 1, 40, 30, 1);
  vmin_weak(44, 21, 2, 41, 10, 1);
  vmin_premise(cfg, 40, 25, 1'b1);
  vmin_premise(cfg, 44, 20, 1'b0);
  vmin_sweep(cfg, "whole group failing");
  quiesce(1'b0);
endtask

// Design review finding 33: steps that do not divide the range down to
// level 0 end with a borrow and never request a level above FIRST
task automatic vmin_step_borrow();
  vmin_cfg_t cfg;
  int        settings[3][3];
  vmin_begin();
  vmin_weak(40, 30, 2, 44, 2, 1);
  settings = '{'{5, 0, 2}, '{4, 0, 2}, '{1, 0, 63}};
  foreach (settings[i]) begin
    string what;
    what = $sformatf("FIRST %0d LAST %0d STEP %0d", settings[i][0], settings[i][1], settings[i][2]);
    cfg = vmin_cfg(vmin_mem(40) | vmin_mem(41), settings[i][0], settings[i][1], settings[i][2]);
    vmin_sweep(cfg, what);
    for (int r = vmin_rise_mark; r < reg_levels.size(); r++)
    tb_check(reg_levels[r] <= cfg.first, $sformatf(
             "%s: level %0d requested above FIRST", what, reg_levels[r]));
  end
  quiesce(1'b0);
endtask

// A step larger than the range runs FIRST alone, or FIRST and one more
task automatic vmin_step_large();
  vmin_cfg_t cfg;
  int        settings[3][3];
  vmin_begin();
  vmin_weak(41, 30, 2, 44, 40, 0);
  settings = '{'{30, 10, 25}, '{63, 0, 63}, '{20, 19, 2}};
  foreach (settings[i]) begin
    cfg = vmin_cfg(vmin_mem(40) | vmin_mem(41), settings[i][0], settings[i][1], settings[i][2]);
    vmin_sweep(cfg, $sformatf(
               "FIRST %0d LAST %0d STEP %0d", settings[i][0], settings[i][1], settings[i][2]));
  end
  quiesce(1'b0);
endtask

// FIRST equal to LAST: one level, at 17 and at 0
task automatic vmin_first_last();
  vmin_cfg_t cfg;
  vmin_begin();
  vmin_weak(40, 33, 0, 1, 20, 1);
  cfg = vmin_cfg(vmin_mem(40) | vmin_mem(41), 17, 17, 1);
  vmin_premise(cfg, 40, 17, 1'b1);
  vmin_sweep(cfg, "FIRST and LAST 17");
  cfg = vmin_cfg(vmin_mem(40) | vmin_mem(41), 0, 0, 5);
  vmin_sweep(cfg, "FIRST and LAST 0");
  quiesce(1'b0);
endtask

// A sweep with no memory enabled requests no level and ends at once
task automatic vmin_no_memories();
  vmin_cfg_t    cfg;
  vmin_status_t status;
  int           kept;
  vmin_begin();
  cfg = vmin_cfg('0, 30, 10, 10);
  vmin_start(cfg, "no memory", 1'b0);
  vmin_wait_end("no memory", 20_000);
  vmin_check(cfg, -1, 0, 0, 1'b0, "no memory");
  tb_check(vmin_dpi_level_count() == 0, "test premise: the C model requests a level");
  cfg = vmin_cfg(vmin_mem(42), 30, 11, 10);
  vmin_sweep(cfg, "sweep after one with no memory");
  vmin_status(status);
  kept = status.level;

  // An empty sweep leaves VMIN_STATUS.LEVEL as the last sweep left it
  cfg  = vmin_cfg('0, 50, 40, 5);
  vmin_start(cfg, "second sweep with no memory", 1'b0);
  vmin_wait_end("second sweep with no memory", 20_000);
  vmin_check(cfg, -1, 0, 0, 1'b0, "second sweep with no memory");
  vmin_status(status);
  tb_check(
      kept != 0 && status.level == kept, $sformatf(
      "VMIN_STATUS.LEVEL %0d after a sweep with no memory, %0d kept expected", status.level, kept));
  quiesce(1'b0);
endtask

// Refused settings of every field, the whole-write rule, and refused starts
task automatic vmin_refused();
  vmin_cfg_t               cfg;
  logic      [NumMems-1:0] mems;
  vmin_begin();
  reg_expect(RegsVminCtrl, RegsVminCtrlReset, 32'hFFFF_FFFF, "VMIN_CTRL reset value");
  reg_expect(RegsVminStatus, 32'h2, 32'hFFFF_FFFF, "VMIN_STATUS at rest");

  // Each field's refused values, and the values next to them
  vmin_refused_write(RegsVminCtrl, 32'h1000_003F, "STEP 0");
  vmin_refused_write(RegsVminCtrl, 32'h0001_003F, "TIMEOUT 0");
  vmin_refused_write(RegsVminCtrl, 32'h0401_003F, "TIMEOUT 4");
  vmin_refused_write(RegsVminCtrl, 32'h1A01_003F, "TIMEOUT 26");
  vmin_refused_write(RegsVminCtrl, 32'h1F01_003F, "TIMEOUT 31");
  vmin_refused_write(RegsVminCtrl, 32'h1001_0B0A, "LAST 11 above FIRST 10");
  vmin_refused_write(RegsVminCtrl, 32'h1001_3F00, "LAST 63 above FIRST 0");
  vmin_accepted_write(RegsVminCtrl, 32'h0501_003F, 32'h0501_003F, "TIMEOUT 5");
  vmin_accepted_write(RegsVminCtrl, 32'h1901_003F, 32'h1901_003F, "TIMEOUT 25");
  vmin_accepted_write(RegsVminCtrl, 32'h1001_0A0A, 32'h1001_0A0A, "FIRST equal to LAST");
  vmin_accepted_write(RegsVminCtrl, 32'h103F_0A0A, 32'h103F_0A0A, "STEP 63");

  // A write is checked as a whole against its own fields
  vmin_accepted_write(RegsVminCtrl, 32'h1001_050A, 32'h1001_050A, "FIRST 10 LAST 5");
  vmin_accepted_write(RegsVminCtrl, 32'h1001_0203, 32'h1001_0203, "FIRST 3 LAST 2 over LAST 5");
  vmin_refused_write(RegsVminCtrl, 32'h1000_141E, "FIRST 30 LAST 20 with STEP 0");
  vmin_refused_write(RegsVminCtrl, 32'h0201_141E, "FIRST 30 LAST 20 with TIMEOUT 2");
  vmin_accepted_write(RegsVminCtrl, 32'h1001_141E, 32'h1001_141E, "FIRST 30 LAST 20 over FIRST 3");
  vmin_refused_write(RegsVminCtrl, 32'h1002_0A14, "a write with a strobe cleared", 4'h7);
  vmin_refused_write(RegsVminStatus, 32'h0, "write to VMIN_STATUS");
  vmin_refused_write(RegsVminLog, 32'h0, "write to VMIN_LOG");

  // Starts refused with the access not open and with refused settings
  mems = vmin_mem(40);
  cfg  = vmin_cfg(mems, 20, 10, 10);
  run_setup(ModeTest, 1, 8, AlgoChecker, mems);
  quiesce(1'b0);
  vmin_refused_write(RegsVminCtrl, vmin_word(cfg, 1'b1), "START with the access not open");
  vmin_expect_no_request("START with the access not open");
  quiesce(1'b1);
  cfg.step = 0;
  vmin_refused_write(RegsVminCtrl, vmin_word(cfg, 1'b1), "START with STEP 0");
  cfg.step    = 10;
  cfg.timeout = 3;
  vmin_refused_write(RegsVminCtrl, vmin_word(cfg, 1'b1), "START with TIMEOUT 3");
  cfg.timeout = 10;
  cfg.last    = 21;
  vmin_refused_write(RegsVminCtrl, vmin_word(cfg, 1'b1), "START with LAST above FIRST");
  vmin_expect_no_request("START with refused settings");
  reg_expect(RegsVminStatus, 32'h2, 32'hFFFF_FFFF, "VMIN_STATUS after refused starts");

  // An accepted start keeps its settings, reads START as zero, and refuses
  // every VMIN_CTRL write until the sweep ends
  cfg.last   = 10;
  reg_settle = 300;
  vmin_start(cfg, "accepted start");
  reg_expect(RegsVminCtrl, vmin_word(cfg, 1'b0), 32'hFFFF_FFFF, "VMIN_CTRL after the start");
  vmin_refused_write(RegsVminCtrl, 32'h1001_0A14, "settings during the sweep");
  vmin_refused_write(RegsVminCtrl, vmin_word(cfg, 1'b1), "START during the sweep");
  vmin_wait_end("accepted start");
  vmin_check(cfg, -1, 0, -1, 1'b1, "accepted start");
  quiesce(1'b0);
endtask

// Time-out at the rise: no acknowledge at the first level, then none at the
// second level after a committed first one
task automatic vmin_timeout_rise();
  vmin_cfg_t       cfg;
  longint unsigned hold;
  vmin_begin();
  cfg         = vmin_cfg(repair_group_mask(10), 30, 10, 10);
  cfg.timeout = 8;
  vmin_weak(41, 10, 1, 1, 25, 1);

  reg_no_ack = 1'b1;
  vmin_start(cfg, "no acknowledge at the first level");
  vmin_wait_end("no acknowledge at the first level");
  hold = reg_fall_cycle - reg_rise_cycle;
  tb_check(hold >= 256 && hold <= 257, $sformatf(
           "no acknowledge: request held %0d cycles, 2^8 expected", hold));
  tb_check(reg_state == RegulatorNominal, "sweep ended before the regulator was nominal again");
  vmin_check(cfg, 0, VminTimeout, 1, 1'b0, "no acknowledge at the first level");
  reg_no_ack = 1'b0;
  reg_wait_nominal();
  tb_idle(40);

  vmin_start(cfg, "no acknowledge at the second level");
  vmin_wait_acks(1, "no acknowledge at the second level");
  reg_no_ack = 1'b1;
  vmin_wait_end("no acknowledge at the second level");
  hold = reg_fall_cycle - reg_rise_cycle;
  tb_check(hold >= 256 && hold <= 257, $sformatf(
           "no acknowledge at the second level: request held %0d cycles", hold));
  vmin_check(cfg, 1, VminTimeout, 2, 1'b1, "no acknowledge at the second level");
  reg_no_ack = 1'b0;
  reg_wait_nominal();
  quiesce(1'b0);
endtask

// Time-out at the fall: the acknowledge stays high after the second level,
// the sweep ends at once with both levels kept, and the supply is not
// nominal until the acknowledge falls
task automatic vmin_timeout_fall();
  vmin_cfg_t       cfg;
  vmin_status_t    status;
  longint unsigned wait_cycles;
  vmin_begin();
  cfg         = vmin_cfg(repair_group_mask(10), 30, 0, 10);
  cfg.timeout = 7;
  vmin_weak(41, 10, 1, 1, 25, 1);
  reg_write(RegIrqEnable, 32'h1 << VminIrqDone);
  vmin_irq_edge  = 0;
  vmin_irq_watch = 1'b1;
  vmin_start(cfg, "acknowledge held");
  vmin_wait_rises(2, "acknowledge held");
  reg_hold_after_fall = -1;
  vmin_wait_end("acknowledge held");
  vmin_irq_watch = 1'b0;
  wait_cycles    = vmin_irq_edge - reg_fall_cycle;
  tb_check(wait_cycles >= 128 && wait_cycles <= 130, $sformatf(
           "acknowledge held: the sweep ended %0d cycles after the request fell, 2^7 expected",
           wait_cycles
           ));
  vmin_check(cfg, 2, VminTimeout, 2, 1'b1, "acknowledge held");
  vmin_status(status);
  tb_check(status.nominal == 0, "acknowledge held: VMIN_STATUS.NOMINAL set");
  tb_check(reg_state == RegulatorHolding, "acknowledge held: the regulator is not holding");
  reg_release();
  reg_wait_nominal();
  reg_hold_after_fall = 0;
  tb_idle(25);
  vmin_status(status);
  tb_check(status.nominal == 1, "VMIN_STATUS.NOMINAL clear after the acknowledge fell");
  vmin_sweep(cfg, "sweep after the held acknowledge");
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// Design review finding 29: a slow regulator answers a withdrawn request at
// its response bound. The sweep that waits for the late acknowledge ends only
// at nominal, and after a sweep whose return times out first no start is
// taken before the late acknowledge has fallen.
task automatic vmin_late_answer();
  vmin_cfg_t                     cfg;
  logic            [NumMems-1:0] g10;
  longint unsigned               accepted;
  bit                            err;
  g10 = repair_group_mask(10);
  vmin_begin();
  vmin_weak(42, 3, 3, 3, 25, 1);

  // The return waits for the late acknowledge
  cfg                 = vmin_cfg(g10, 30, 10, 10);
  cfg.timeout         = 7;
  reg_settle          = 1000;
  reg_withdraw_answer = RegResponseBound;
  reg_return          = 60;
  reg_write(RegIrqEnable, 32'h1 << VminIrqDone);
  vmin_irq_edge  = 0;
  vmin_irq_watch = 1'b1;
  vmin_start(cfg, "late answer, long time-out");
  vmin_wait_end("late answer, long time-out");
  vmin_irq_watch = 1'b0;
  tb_check(reg_ack_cycle == reg_fall_cycle + RegResponseBound, $sformatf(
           "late answer: acknowledge at %0d, request fell at %0d", reg_ack_cycle, reg_fall_cycle));
  tb_check(vmin_irq_edge > reg_nominal_cycle + RegSyncDepth, $sformatf(
           "late answer: the sweep ended in cycle %0d, the acknowledge fell at %0d",
           vmin_irq_edge,
           reg_nominal_cycle
           ));
  vmin_check(cfg, 0, VminTimeout, 1, 1'b0, "late answer, long time-out");
  reg_defaults();
  vmin_sweep(cfg, "sweep after the late answer");

  // The return times out before the late acknowledge is seen. No sweep and
  // no run starts until it has fallen.
  for (int kind = 0; kind < 2; kind++) begin
    string     what;
    vmin_cfg_t next;
    what = "CMD.START after the late answer";
    if (kind == 0) what = "VMIN_CTRL.START after the late answer";
    next                = cfg;
    cfg.timeout         = 5;
    reg_settle          = 1000;
    reg_withdraw_answer = RegResponseBound;
    reg_return          = 200;
    vmin_start(cfg, what);
    vmin_wait_falls(1, what);
    accepted = 0;
    for (int n = 0; n < 400 && accepted == 0; n++) begin
      if (reg_state == RegulatorReturning) reg_settle = 40;
      vmin_rise_mark = reg_levels.size();
      if (kind == 0) apb_write(RegsVminCtrl, vmin_word(next, 1'b1), err);
      else apb_write(RegCmd, 32'h1, err);
      if (!err) accepted = apb_rsp_cycle;
    end
    tb_check(accepted != 0, {what, ": never accepted"});
    tb_check(
        accepted >= reg_nominal_cycle + RegSyncDepth + 1 &&
                 reg_nominal_cycle > reg_ack_cycle && reg_ack_cycle > reg_fall_cycles[vmin_fall_mark],
        $sformatf(
        "%s: accepted in cycle %0d, the late acknowledge rose at %0d and fell at %0d",
        what,
        accepted,
        reg_ack_cycle,
        reg_nominal_cycle
        ));
    reg_return = 30;
    if (kind == 0) begin
      reg_write(RegIrqStatus, VminIrqBoth);
      vmin_wait_end(what);
      vmin_check(next, -1, 0, -1, 1'b1, what);
    end else begin
      run_wait(200_000);
      fn_forget(g10);
      reg_wait_nominal();
      tb_idle(25);
    end
    cfg = next;
  end
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// Every request of the specification's table during a sweep: starts,
// records, chain, fuse, microcode and enables refused, BUDGET and CTRL.SWQ
// accepted, ECC records taken and a run-time repair waiting for the end
task automatic vmin_requests_sweep();
  vmin_cfg_t               cfg;
  logic      [       31:0] data;
  logic      [NumMems-1:0] g11;
  bit                      err;
  g11 = repair_group_mask(11);
  fuse_start("requests during a sweep");
  quiesce(1'b0);
  ecc_setup(g11);
  vmin_dpi_reset();
  reg_defaults();
  vmin_ecc_entry("requests during a sweep");

  quiesce(1'b1);
  cfg         = vmin_cfg(repair_group_mask(10), 40, 20, 10);
  cfg.timeout = 13;
  vmin_weak(42, 5, 1, 3, 35, 1);
  reg_settle = 3000;
  reg_write(RegIrqEnable, 32'h1 << VminIrqDone);
  vmin_irq_edge  = 0;
  vmin_irq_watch = 1'b1;
  vmin_start(cfg, "requests during a sweep");

  // Step 1
  vmin_refuse_all("sweep in step 1");
  vmin_accepted_write(RegBudget, 32'd4, 32'd4, "BUDGET during the sweep");
  reg_write(RegBudget, 32'd8);
  quiesce(1'b0);
  ecc_cmd(EccCmdRepairBit);
  hn_report(33, ecc_word(9, 2), 4, 1'b0);
  hn_flush();
  ecc_expect_counts(3, 0, 1, 0, 0, "ECC record during the sweep");
  tb_idle(100);
  vmin_expect_repair_waits("sweep in step 1");
  reg_settle = 40;

  // Step 2
  vmin_wait_step(2, "requests during a sweep");
  quiesce(1'b1);
  vmin_refuse_all("sweep in step 2");
  quiesce(1'b0);
  vmin_expect_repair_waits("sweep in step 2");

  // The repair starts after the sweep's end
  vmin_wait_end("requests during a sweep");
  vmin_irq_watch = 1'b0;
  ecc_wait_end(data, "run-time repair after the sweep");
  tb_check(data[IrqEccDone] && !data[IrqEccAbandoned], $sformatf(
           "run-time repair after the sweep: IRQ_STATUS 0x%08h", data));
  tb_check(hn_qreq_rise > vmin_irq_edge, $sformatf(
           "run-time repair quiesced the home node in cycle %0d, the sweep ended in %0d",
           hn_qreq_rise,
           vmin_irq_edge
           ));
  hn_check(g11, "data after the run-time repair");
  vmin_check(cfg, -1, 0, -1, 1'b0, "requests during a sweep");
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegIrqStatus, 32'h3FF);

  // Every start goes ahead once the sweep is over
  quiesce(1'b1);
  vmin_accept_records(1'b0, "after the sweep");
  vmin_accept_all("after the sweep");
  quiesce(1'b0);
endtask

// Design review finding 30: the acknowledge stays high after the request
// falls. The sweep ends with the time-out and BUSY low, every request that
// runs a March is refused and a run-time repair waits while the supply is not
// nominal, record, chain and fuse requests go ahead, and once the
// acknowledge falls every start does.
task automatic vmin_ack_held();
  vmin_cfg_t                  cfg;
  logic         [       31:0] data;
  logic         [NumMems-1:0] g11;
  vmin_status_t               status;
  g11 = repair_group_mask(11);
  fuse_start("acknowledge held");
  quiesce(1'b0);
  ecc_setup(g11);
  vmin_dpi_reset();
  reg_defaults();
  vmin_ecc_entry("acknowledge held");

  quiesce(1'b1);
  cfg         = vmin_cfg(repair_group_mask(10), 30, 10, 10);
  cfg.timeout = 9;
  vmin_weak(41, 10, 1, 1, 25, 1);
  vmin_start(cfg, "acknowledge held");
  vmin_wait_rises(2, "acknowledge held");
  reg_hold_after_fall = -1;
  vmin_wait_end("acknowledge held");
  vmin_check(cfg, 2, VminTimeout, 2, 1'b1, "acknowledge held");
  vmin_status(status);
  tb_check(status.nominal == 0 && status.busy == 0, $sformatf(
           "acknowledge held: NOMINAL %0d BUSY %0d", status.nominal, status.busy));

  // Supply not nominal
  vmin_refuse_unsupplied("acknowledge held");
  vmin_accept_records(1'b1, "acknowledge held");
  quiesce(1'b0);
  ecc_cmd(EccCmdRepairBit);
  tb_idle(200);
  vmin_expect_repair_waits("acknowledge held");

  // The acknowledge falls: the repair goes ahead, then every start
  reg_release();
  reg_wait_nominal();
  reg_hold_after_fall = 0;
  ecc_wait_end(data, "run-time repair after the acknowledge fell");
  tb_check(data[IrqEccDone] && !data[IrqEccAbandoned], $sformatf(
           "run-time repair after the acknowledge fell: IRQ_STATUS 0x%08h", data));
  tb_check(hn_qreq_rise > reg_nominal_cycle + RegSyncDepth, $sformatf(
           "run-time repair quiesced the home node in cycle %0d, the acknowledge fell at %0d",
           hn_qreq_rise,
           reg_nominal_cycle
           ));
  hn_check(g11, "data after the run-time repair");
  reg_write(RegIrqStatus, 32'h3FF);
  quiesce(1'b1);
  vmin_accept_all("acknowledge fallen");
  quiesce(1'b0);
endtask

// A budget smaller than a group runs each level in passes, and a budget
// written in mid-sweep applies from the next group launch
task automatic vmin_budget();
  vmin_cfg_t cfg;
  bit        err;
  vmin_begin();
  cfg        = vmin_cfg(repair_group_mask(10), 40, 20, 5);
  cfg.budget = 1;
  vmin_weak(40, 12, 0, 70, 33, 1);
  vmin_weak(42, 13, 1, 71, 23, 0);
  active_max   = 0;
  active_limit = 1;
  vmin_start(cfg, "budget 1");
  vmin_wait_rises(1, "budget 1");
  vmin_wait_step(2, "budget 1");
  tb_idle(300);
  apb_write(RegBudget, 32'd3, err);
  tb_check(!err, "BUDGET write refused during the sweep");
  tb_check(active_max == 1, $sformatf("%0d memories active at once under budget 1", active_max));
  active_limit = 3;
  active_max   = 0;
  vmin_wait_end("budget change");
  vmin_check(cfg, -1, 0, -1, 1'b1, "budget change");
  tb_check(active_max == 3, $sformatf(
           "%0d memories active at once after the budget went to 3", active_max));
  active_limit = 0;
  reg_write(RegBudget, 32'd8);
  quiesce(1'b0);
endtask

// CMD.STOP in step 1 (over the TAP), in step 2, and in step 4 after a
// commit, of a middle level and of the last level
task automatic vmin_stop_steps();
  vmin_cfg_t           cfg;
  logic         [31:0] data;
  vmin_status_t        status;
  int                  levels;
  bit                  err;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10), 30, 0, 10);
  vmin_weak(41, 9, 2, 19, 25, 1);
  void'(vmin_dpi_sweep(cfg.mems, cfg.first, cfg.last, cfg.step, int'(cfg.algo), 0, 0, 1, -1, 0));
  levels      = vmin_dpi_level_count();
  cfg.timeout = 13;
  reg_settle  = 3000;
  reg_return  = 300;

  // Step 1 of the second level
  vmin_start(cfg, "stop in step 1");
  vmin_wait_rises(2, "stop in step 1");
  tb_idle(40);
  vmin_status(status);
  tb_check(status.step == 1, $sformatf("stop in step 1: VMIN_STATUS.STEP %0d", status.step));
  tap_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP over the TAP refused");
  vmin_wait_end("stop in step 1");
  vmin_check(cfg, 1, VminStopped, 2, 1'b1, "stop in step 1");
  reg_wait_nominal();
  tb_idle(25);

  // Step 2 of the third level
  vmin_start(cfg, "stop in step 2");
  vmin_wait_rises(3, "stop in step 2");
  vmin_wait_step(2, "stop in step 2");
  tb_idle(200);
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused in step 2");
  vmin_wait_end("stop in step 2");
  vmin_check(cfg, 2, VminStopped, 3, 1'b0, "stop in step 2");
  reg_expect(RegStatus, 32'h80, 32'h81, "STATUS.STOPPED after a stop in step 2");
  reg_wait_nominal();
  tb_idle(25);

  // Step 4 after the commit of the second level
  vmin_start(cfg, "stop in step 4");
  vmin_wait_falls(2, "stop in step 4");
  tb_idle(40);
  vmin_status(status);
  tb_check(status.step == 4, $sformatf("stop in step 4: VMIN_STATUS.STEP %0d", status.step));
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused in step 4");
  vmin_wait_end("stop in step 4");
  vmin_check(cfg, 2, VminStopped, 2, 1'b1, "stop in step 4");
  reg_expect(RegStatus, 32'h00, 32'h81, "STATUS.STOPPED after a stop in step 4");
  reg_wait_nominal();
  tb_idle(25);

  // Step 4 of the last level keeps every level
  vmin_start(cfg, "stop in the last step 4");
  vmin_wait_falls(levels, "stop in the last step 4");
  tb_idle(40);
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused in the last step 4");
  vmin_wait_end("stop in the last step 4");
  vmin_check(cfg, levels, VminStopped, levels, 1'b1, "stop in the last step 4");
  reg_wait_nominal();
  tb_idle(25);

  // A stop with no sweep in progress changes nothing
  reg_read(RegsVminStatus, data);
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused with no sweep");
  tb_idle(10);
  reg_expect(RegsVminStatus, data, 32'hFFFF_FFFF, "VMIN_STATUS after a stop with no sweep");
  quiesce(1'b0);
endtask

// The acknowledge falls in mid-run of the first level and of the third: the
// run stops, the level is discarded and the sweep ends with supply lost
task automatic vmin_ack_drop();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10), 30, 0, 10);
  vmin_weak(41, 9, 2, 19, 25, 1);

  reg_drop_after = 400;
  vmin_start(cfg, "drop at the first level");
  vmin_wait_end("drop at the first level");
  vmin_check(cfg, 0, VminLost, 1, 1'b0, "drop at the first level");
  reg_expect(RegStatus, 32'h80, 32'h81, "STATUS.STOPPED after a drop in mid-run");
  reg_wait_nominal();
  tb_idle(25);

  vmin_start(cfg, "drop at the third level");
  vmin_wait_rises(3, "drop at the third level");
  reg_drop_after = 400;
  vmin_wait_end("drop at the third level");
  vmin_check(cfg, 2, VminLost, 3, 1'b0, "drop at the third level");
  reg_expect(RegStatus, 32'h80, 32'h81, "STATUS.STOPPED after a drop at the third level");
  reg_drop_after = -1;
  reg_wait_nominal();
  quiesce(1'b0);
endtask

// Design review finding 32: CMD.STOP and a falling acknowledge moved cycle
// by cycle across the commit of the second level. A stop seen up to and
// including the commit cycle discards the level and a later one keeps it. A
// stop is seen in the cycle after its access phase, as the run-time repair
// sees one, and the acknowledge through the two-flop synchronizer, so the
// last discarding drop reaches the port two edges before the access phase of
// the last discarding stop ends. Both boundaries are found by the log and
// compared with each other and with the end of the run, which irq_o shows
// with IRQ_ENABLE.DONE.
task automatic vmin_commit_boundary();
  vmin_cfg_t       cfg;
  longint unsigned delta;
  int              stop_last_discard;
  int              drop_last_discard;
  bit              stop_kept_seen;
  bit              drop_kept_seen;
  bit              order_ok;
  vmin_begin();
  cfg = vmin_cfg(vmin_mem(40), 20, 10, 10);
  reg_write(RegIrqEnable, 32'h1);

  // Reference: the end of the second level's run after its acknowledge
  vmin_start(cfg, "reference");
  vmin_wait_falls(1, "reference");
  reg_write(RegIrqStatus, 32'h1);
  vmin_irq_edge  = 0;
  vmin_irq_watch = 1'b1;
  vmin_wait_acks(2, "reference");
  while (vmin_irq_edge == 0) @(posedge clk);
  vmin_irq_watch = 1'b0;
  delta          = vmin_irq_edge - reg_ack_cycles[$];
  vmin_wait_end("reference");
  vmin_check(cfg, -1, 0, -1, 1'b1, "reference");

  // Stops, at edges counted from the one after which irq_o rose
  stop_last_discard = -100;
  stop_kept_seen    = 1'b0;
  order_ok          = 1'b1;
  for (int offset = -5; offset <= 6; offset++) begin
    string           what;
    longint unsigned when;
    vmin_status_t    status;
    bit              err;
    what = $sformatf("stop at offset %0d", offset);
    reg_wait_nominal();
    tb_idle(25);
    vmin_start(cfg, what, 1'b0);
    vmin_wait_falls(1, what);
    vmin_wait_acks(2, what);
    when = reg_ack_cycles[$] + delta + longint'(offset);
    while (cycle + 2 < when) @(negedge clk);
    apb_write(RegCmd, 32'h2, err);
    tb_check(!err && apb_rsp_cycle == when, $sformatf(
             "%s: CMD.STOP ended at edge %0d for %0d, error %0d", what, apb_rsp_cycle, when, err));
    vmin_wait_end(what);
    vmin_status(status);
    if (status.count == 2) begin
      stop_kept_seen = 1'b1;
      vmin_check(cfg, 2, VminStopped, 2, 1'b1, what);
    end else begin
      if (stop_kept_seen) order_ok = 1'b0;
      stop_last_discard = offset;
      vmin_check(cfg, 1, VminStopped, 2, 1'b0, what);
    end
  end

  // Drops, at the edge at which the regulator drives the acknowledge low
  drop_last_discard = -100;
  drop_kept_seen    = 1'b0;
  for (int offset = -8; offset <= 2; offset++) begin
    string        what;
    vmin_status_t status;
    int unsigned  nominal_mark;
    int           drop_offset;
    what = $sformatf("drop at offset %0d", offset);
    reg_wait_nominal();
    tb_idle(25);
    vmin_start(cfg, what, 1'b0);
    vmin_wait_rises(2, what);
    nominal_mark   = reg_nominal_cycles.size();
    reg_drop_after = int'(delta) + offset;
    vmin_wait_end(what);
    if (reg_drop_after >= 0) begin
      // The request fell first, so the regulator never dropped
      tb_check(offset > 0, {what, ": the acknowledge did not drop while the request was high"});
      reg_drop_after = -1;
      continue;
    end
    drop_offset = int'(reg_nominal_cycles[nominal_mark] - reg_ack_cycles[$]) - int'(delta);
    tb_check(drop_offset == offset, $sformatf(
             "%s: the acknowledge dropped at offset %0d", what, drop_offset));
    vmin_status(status);
    if (status.count == 2) begin
      drop_kept_seen = 1'b1;
      vmin_check(cfg, -1, 0, -1, 1'b1, what);
    end else begin
      if (drop_kept_seen) order_ok = 1'b0;
      drop_last_discard = drop_offset;
      vmin_check(cfg, 1, VminLost, 2, 1'b0, what);
    end
  end

  $display(
      "VMIN_COMMIT run end %0d cycles after the acknowledge, last discarding stop %0d, last discarding drop %0d",
      delta, stop_last_discard, drop_last_discard);
  tb_check(order_ok, "a later stop or drop discarded a level that an earlier one kept");
  tb_check(stop_last_discard > -5 && stop_kept_seen,
           "the stop boundary is outside the swept range");
  tb_check(drop_last_discard > -8 && drop_kept_seen,
           "the drop boundary is outside the swept range");
  tb_check(stop_last_discard == drop_last_discard + 2, $sformatf(
           "last discarding stop at offset %0d, last discarding drop at %0d, 2 apart expected",
           stop_last_discard,
           drop_last_discard
           ));
  // irq_o may show IRQ_STATUS.DONE at the run's end or one cycle later
  tb_check(stop_last_discard inside {0, 1}, $sformatf(
           "last discarding stop %0d edges after the run's end shows on irq_o, 0 or 1 expected",
           stop_last_discard
           ));
  reg_write(RegIrqEnable, 32'h0);
  quiesce(1'b0);
endtask

// Design review finding 31: a core reset in each step with a slow regulator.
// The request falls as the reset is asserted, the first access after it is
// served, the log is clear, no start is taken and the self-test touches no
// memory before the supply is nominal again, and a clean sweep follows. A
// fifth pass resets in step 2 again and stops the self-test while it waits
// for the supply, so it ends with no memory tested.
task automatic vmin_reset_steps();
  vmin_cfg_t cfg;
  vmin_begin();
  cfg = vmin_cfg(repair_group_mask(10), 30, 10, 10);
  vmin_weak(41, 9, 2, 19, 25, 1);
  for (int pass = 1; pass <= 5; pass++) begin
    int                     step;
    string                  what;
    logic            [31:0] data;
    vmin_status_t           status;
    longint unsigned        accepted;
    bit                     err;
    step = pass == 5 ? 2 : pass;
    what = $sformatf("core reset in step %0d", step);
    if (pass == 5) what = {what, ", self-test stopped"};
    reg_defaults();
    reg_settle = step == 1 ? 400 : 40;
    reg_return = 3000;
    if (step == 3) reg_write(RegIrqEnable, 32'h1);
    vmin_start(cfg, what);
    case (step)
      1: begin
        vmin_wait_rises(1, what);
        tb_idle(100);
      end
      2: begin
        vmin_wait_acks(1, what);
        tb_idle(300);
      end
      3: begin
        vmin_wait_acks(1, what);
        @(negedge clk);
        while (irq !== 1'b1) @(negedge clk);
      end
      default: vmin_wait_falls(1, what);
    endcase
    selftest_strap = step == 2;
    vmin_core_reset(what);
    active_seen       = '0;
    vmin_first_active = 0;
    vmin_active_watch = 1'b1;
    fn_forget('1);
    wait_loaded();
    for (int m = 0; m < NumMems; m++) begin
      reg_write(RegMemSel, 32'(m));
      reg_expect(RegsVminLog, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: VMIN_LOG of memory %0d", what, m
                 ));
    end
    vmin_status(status);
    tb_check(status.count == 0 && status.outcome == 0 && status.busy == 0, $sformatf(
             "%s: VMIN_STATUS count %0d outcome %0d busy %0d after the reset",
             what,
             status.count,
             status.outcome,
             status.busy
             ));
    tb_check(reg_state != RegulatorNominal, {what, ": the regulator is already nominal"});

    if (pass == 5) begin
      // A stop while the self-test waits ends it with no memory tested
      reg_read(RegStatus, data);
      tb_check(data[StatusBusy] && ready === 1'b0, $sformatf(
               "%s: STATUS 0x%02h ready_o %b while the self-test waits", what, data[7:0], ready));
      apb_write(RegCmd, 32'h2, err);
      tb_check(!err, {what, ": CMD.STOP refused while the self-test waits"});
      reg_wait_nominal();
      tb_idle(500);
      for (int n = 0; n < 200 && ready !== 1'b1; n++) tb_idle(10);
      tb_check(ready === 1'b1, {what, ": ready_o low after the stopped self-test"});
      tb_check(vmin_first_active == 0, $sformatf(
               "%s: a memory was tested in cycle %0d after the stop", what, vmin_first_active));
      reg_expect(RegIstStatus, 32'h6, 32'h7F, {what, ": IST_STATUS"});
      reg_expect(RegIrqStatus, 32'h1, 32'h1, {what, ": IRQ_STATUS.DONE"});
      selftest_strap = 1'b0;
    end else if (step == 2) begin
      // The self-test waits for the supply, and ready_o with it
      while (reg_state != RegulatorNominal) begin
        tb_idle(20);
        tb_check(ready === 1'b0, {what, ": ready_o high before the supply is nominal"});
        reg_read(RegStatus, data);
        tb_check(data[StatusBusy], {what, ": STATUS.BUSY low while the self-test waits"});
      end
      for (int n = 0; n < 400 && vmin_first_active == 0; n++) tb_idle(10);
      tb_check(vmin_first_active > reg_nominal_cycle + RegSyncDepth, $sformatf(
               "%s: self-test touched a memory in cycle %0d, the acknowledge fell at %0d",
               what,
               vmin_first_active,
               reg_nominal_cycle
               ));
      apb_write(RegCmd, 32'h2, err);
      tb_check(!err, {what, ": CMD.STOP refused during the self-test"});
      for (int n = 0; n < 2000 && ready !== 1'b1; n++) tb_idle(50);
      tb_check(ready === 1'b1, {what, ": ready_o low after the stopped self-test"});
      selftest_strap = 1'b0;
      fn_forget('1);
    end else begin
      // No run is taken before the supply is nominal
      quiesce(1'b1);
      run_setup(ModeTest, 1, 8, AlgoChecker, vmin_mem(47));
      accepted = 0;
      for (int n = 0; n < 4000 && accepted == 0; n++) begin
        apb_write(RegCmd, 32'h1, err);
        if (!err) accepted = apb_rsp_cycle;
      end
      tb_check(
          accepted != 0 && reg_state == RegulatorNominal &&
                   accepted >= reg_nominal_cycle + RegSyncDepth + 1,
          $sformatf(
          "%s: CMD.START accepted in cycle %0d, the acknowledge fell at %0d",
          what,
          accepted,
          reg_nominal_cycle
          ));
      tb_check(vmin_first_active == 0 || vmin_first_active > accepted, {
               what, ": a memory was tested before the start"});
      if (accepted != 0) run_wait(200_000);
      fn_forget(vmin_mem(47));
    end
    vmin_active_watch = 1'b0;
    reg_write(RegIrqEnable, 32'h0);
    reg_write(RegIrqStatus, 32'h3FF);

    // A clean sweep
    reg_wait_nominal();
    reg_defaults();
    tb_idle(25);
    quiesce(1'b1);
    vmin_sweep(cfg, {what, ", clean sweep after it"});
  end
  quiesce(1'b0);
endtask

// A TAP reset in mid-sweep: the sweep goes on, and the TAP serves VMIN_STATUS
task automatic vmin_tap_reset();
  vmin_cfg_t        cfg;
  logic      [31:0] data;
  bit               err;
  vmin_begin();
  cfg      = vmin_cfg(repair_group_mask(10), 30, 0, 10);
  cfg.algo = AlgoMarchCm;
  vmin_weak(41, 9, 2, 19, 25, 1);
  tap_trst();
  vmin_start(cfg, "TAP reset");
  vmin_wait_rises(2, "TAP reset");
  vmin_wait_step(2, "TAP reset");
  tap_read(RegsVminStatus, data, err);
  tb_check(!err && data[VminStBusy] && data[6:4] != 3'd0, $sformatf(
           "VMIN_STATUS 0x%08h over the TAP in mid-sweep, error %0d", data, err));
  tap_trst();
  reg_expect(RegsVminStatus, 32'h1, 32'h1, "VMIN_STATUS.BUSY after trst_ni");
  tap_tms_reset();
  reg_expect(RegsVminStatus, 32'h1, 32'h1, "VMIN_STATUS.BUSY after the five-TMS reset");
  tap_read(RegsVminStatus, data, err);
  tb_check(!err && data[VminStBusy], $sformatf(
           "VMIN_STATUS 0x%08h over the TAP after its reset, error %0d", data, err));
  vmin_wait_end("TAP reset");
  vmin_check(cfg, -1, 0, -1, 1'b1, "TAP reset");
  quiesce(1'b0);
endtask

// Build without the sweep: VMIN_CTRL refused, the sweep registers zero, the
// request low, FEATURE.VMIN zero, and starts taken whatever supply_ack_i is
task automatic vmin_no_option();
  logic [NumMems-1:0] mem47;
  logic [       31:0] data;
  bit                 err;
  if (HasVmin) tb_fatal("vmin_no_option runs on the build without the sweep");
  mem47 = vmin_mem(47);
  repair_clear_faults();
  vmin_port_watch = 1'b1;
  wait_loaded();
  reg_expect(RegFeature, periph_feature(), 32'hFFFF_FFFF, "FEATURE without the sweep");
  reg_expect(RegFeature, 32'h0, 32'h1 << VminFeatureBit, "FEATURE.VMIN without the sweep");
  quiesce(1'b1);
  vmin_refused_write(RegsVminCtrl, RegsVminCtrlReset, "VMIN_CTRL settings without the sweep");
  vmin_refused_write(RegsVminCtrl, 32'h8A01_0A14, "VMIN_CTRL.START without the sweep");
  reg_expect(RegsVminStatus, 32'h0, 32'hFFFF_FFFF, "VMIN_STATUS without the sweep");
  for (int m = 0; m < NumMems; m += 7) begin
    reg_write(RegMemSel, 32'(m));
    reg_expect(RegsVminLog, 32'h0, 32'hFFFF_FFFF, $sformatf(
               "VMIN_LOG of memory %0d without the sweep", m));
  end
  reg_write(RegIrqStatus, 32'h1 << VminIrqDone);
  reg_expect(RegIrqStatus, 32'h0, 32'h1 << VminIrqDone, "IRQ_STATUS.VMIN_DONE without the sweep");

  // An acknowledge that the build ignores
  supply_ack = 1'b1;
  tb_idle(40);
  reg_expect(RegsVminStatus, 32'h0, 32'hFFFF_FFFF, "VMIN_STATUS with supply_ack_i high");
  vmin_accepted_write(RegMemEn0, 32'h0, 32'h0, "MEM_EN0 without the sweep");
  vmin_accepted_write(RegMemEn1, 32'(mem47[47:32]), 32'(mem47[47:32]), "MEM_EN1 without the sweep");
  run_setup(ModeTest, 1, 8, AlgoChecker, mem47);
  reg_write(RegIrqStatus, 32'hF);
  run_start(err);
  tb_check(!err, "CMD.START refused with supply_ack_i high");
  if (!err) run_wait(200_000);
  apb_write(RegDumpCtrl, (32'd47 << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START refused with supply_ack_i high");
  for (int n = 0; n < 400 && !err; n++) begin
    tb_idle(50);
    reg_read(RegDumpStatus, data);
    if (!data[8]) break;
  end
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused with supply_ack_i high");
  if (!err) periph_ist_wait(200_000, data);
  fn_forget(mem47);
  supply_ack      = 1'b0;
  vmin_port_watch = 1'b0;
  quiesce(1'b0);
endtask

// DISPATCH
task automatic vmin_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "vmin_weak_tag":        vmin_weak_tag();
    "vmin_weak_dbuf":       vmin_weak_dbuf();
    "vmin_weak_trk":        vmin_weak_trk();
    "vmin_spare_replaced":  vmin_spare_replaced();
    "vmin_spare_in_use":    vmin_spare_in_use();
    "vmin_spare_unused":    vmin_spare_unused();
    "vmin_tag_global":      vmin_tag_global();
    "vmin_fail_first":      vmin_fail_first();
    "vmin_all_pass":        vmin_all_pass();
    "vmin_early_end":       vmin_early_end();
    "vmin_group_fail":      vmin_group_fail();
    "vmin_step_borrow":     vmin_step_borrow();
    "vmin_step_large":      vmin_step_large();
    "vmin_first_last":      vmin_first_last();
    "vmin_no_memories":     vmin_no_memories();
    "vmin_refused":         vmin_refused();
    "vmin_timeout_rise":    vmin_timeout_rise();
    "vmin_timeout_fall":    vmin_timeout_fall();
    "vmin_late_answer":     vmin_late_answer();
    "vmin_requests_sweep":  vmin_requests_sweep();
    "vmin_ack_held":        vmin_ack_held();
    "vmin_budget":          vmin_budget();
    "vmin_stop_steps":      vmin_stop_steps();
    "vmin_ack_drop":        vmin_ack_drop();
    "vmin_commit_boundary": vmin_commit_boundary();
    "vmin_reset_steps":     vmin_reset_steps();
    "vmin_tap_reset":       vmin_tap_reset();
    default:                found = 1'b0;
  endcase
endtask
