// Random run-time repair from the ECC error log against the C model

// C MODEL
import "DPI-C" abr_ecclog_reset = function void eccrand_dpi_log_reset(input int entries);
import "DPI-C" abr_ecclog_ctrl = function void eccrand_dpi_ctrl(
  input int log_en,
  input int auto_en,
  input int threshold);
import "DPI-C" abr_ecclog_edge = function void eccrand_dpi_edge(
  input int start,
  input int cmd_valid,
  input int cmd,
  input int cmd_index,
  input int rec_valid,
  input int rec_ready,
  input int mem,
  input int addr,
  input int bit_pos,
  input int uncorr,
  input int spare_valid,
  input int spare_kind,
  input int spare_target,
  input int spare_block,
  input int spare_addr,
  input int end_repair,
  input int end_abandon,
  input int end_unrep);
import "DPI-C" abr_ecclog_due = function int eccrand_dpi_due(input int ready);
import "DPI-C" abr_ecclog_group = function int eccrand_dpi_group();
import "DPI-C" abr_ecclog_busy = function int eccrand_dpi_busy();
import "DPI-C" abr_ecclog_held = function int eccrand_dpi_held();
import "DPI-C" abr_ecclog_pending = function int eccrand_dpi_pending();
import "DPI-C" abr_ecclog_events = function int eccrand_dpi_events();
import "DPI-C" abr_ecclog_outcome = function int eccrand_dpi_outcome();
import "DPI-C" abr_ecclog_entry = function void eccrand_dpi_entry(
  input  int index,
  output int state,
  output int kind,
  output int count,
  output int mem,
  output int addr,
  output int bit_pos);
import "DPI-C" abr_ecclog_counts = function void eccrand_dpi_counts(
  output int taken,
  output int dropped,
  output int confirmed,
  output int repairs,
  output int unrep);
import "DPI-C" abr_ecclog_spares = function int eccrand_dpi_mem_spares(input int mem);
import "DPI-C" abr_ecclog_probe = function int eccrand_dpi_probe(
  input  int rec_ready,
  input  int mem,
  input  int addr,
  input  int bit_pos,
  input  int uncorr,
  output int entry);
import "DPI-C" abr_eccrep_reset = function void eccrand_dpi_rep_reset();
import "DPI-C" abr_eccrep_set = function int eccrand_dpi_set(
  input int kind,
  input int target,
  input int index,
  input int block,
  input int addr,
  input int en);
import "DPI-C" abr_eccrep_defect = function int eccrand_dpi_defect(
  input int kind,
  input int target,
  input int index,
  input int block);
import "DPI-C" abr_eccrep_predict = function int eccrand_dpi_predict(input int group);
import "DPI-C" abr_eccrep_predicted_spares = function int eccrand_dpi_predicted_spares();
import "DPI-C" abr_eccrep_failing = function int eccrand_dpi_failing();
import "DPI-C" abr_eccrep_on_used = function int eccrand_dpi_on_used();
import "DPI-C" abr_eccrep_got_clear = function void eccrand_dpi_got_clear();
import "DPI-C" abr_eccrep_got = function void eccrand_dpi_got(
  input int kind,
  input int target,
  input int index,
  input int block,
  input int addr);
import "DPI-C" abr_eccrep_check = function int eccrand_dpi_check();
import "DPI-C" abr_eccrep_check_detail = function int eccrand_dpi_check_detail();
import "DPI-C" abr_eccrep_commit = function int eccrand_dpi_commit();
import "DPI-C" abr_eccrep_describe = function void eccrand_dpi_describe();

// Record outcomes of the model, by the rule that handled them
localparam int unsigned EccrandRecRange = 3;
localparam int unsigned EccrandRecInRepair = 4;
localparam int unsigned EccrandRecAbsorbed = 5;
localparam int unsigned EccrandRecHit = 6;
localparam int unsigned EccrandRecNew = 7;
localparam int unsigned EccrandRecReplaced = 8;
localparam int unsigned EccrandRecFull = 9;
localparam int unsigned EccrandRecDisabled = 2;

// A record of the group under repair is sent only this long after the start,
// well inside the shortest spare test, so it is dropped whatever the end time.
localparam int unsigned EccrandGroupRecWindow = 1000;
localparam int unsigned EccrandDueLimit = 200;

// RANDOM STREAM
// The test draws from a generator of its own, seeded from its name or from
// +ECCRAND_SEED, so that its stream does not depend on what else the build
// draws from $urandom.
int unsigned eccrand_rng = 1;

function automatic void eccrand_seed(input string name);
  int unsigned seed;
  seed = 32'h811C_9DC5;
  foreach (name[i]) seed = (seed ^ 32'(name[i])) * 32'h0100_0193;
  void'($value$plusargs("ECCRAND_SEED=%d", seed));
  eccrand_rng = seed == 0 ? 1 : seed;
  tb_info($sformatf("eccrand: seed %0d", seed));
endfunction

// Xorshift, 32 bits
function automatic int unsigned eccrand_random();
  eccrand_rng ^= eccrand_rng << 13;
  eccrand_rng ^= eccrand_rng >> 17;
  eccrand_rng ^= eccrand_rng << 5;
  return eccrand_rng;
endfunction

function automatic logic [MaxLogBits-1:0] eccrand_word(input int mem);
  logic [MaxLogBits-1:0] word;
  for (int k = 0; k < MaxLogBits; k += 32) word[k+:32] = eccrand_random();
  return word & mem_mask(mem);
endfunction

// SPARE SLOTS OF A GROUP
// Tag group: per block local rows 0 and 1 and the local column, then global
// rows 0 and 1 and common columns 0 and 1. Data-buffer and tracker group: per
// block local rows 0 and 1 and local columns 0 and 1.
localparam int unsigned EccrandSlots = 16;

typedef struct {
  bit en;
  int addr;
  int block;
} eccrand_spare_t;

eccrand_spare_t eccrand_known[NumGroups][EccrandSlots];

function automatic bit eccrand_is_tag(input int group);
  return group < int'(NumTagGroups);
endfunction

function automatic int eccrand_rows(input int mem);
  return int'(mem_rows(mem));
endfunction

function automatic abr_rep_rec_t eccrand_slot_rec(input int group, input int slot, input int block,
                                                  input int addr);
  if (eccrand_is_tag(group)) begin
    if (slot < 12) begin
      if (slot % 3 == 2) return repair_rec(RepLocCol, group * 4 + slot / 3, 0, 0, addr);
      return repair_rec(RepLocRow, group * 4 + slot / 3, slot % 3, 0, addr);
    end
    if (slot < 14) return repair_rec(RepGlbRow, group, slot - 12, 0, addr);
    return repair_rec(RepComCol, group, slot - 14, block, addr);
  end
  if (slot % 4 < 2) return repair_rec(RepLocRow, group * 4 + slot / 4, slot % 4, 0, addr);
  return repair_rec(RepLocCol, group * 4 + slot / 4, slot % 4 - 2, 0, addr);
endfunction

// TEST SETTINGS
typedef struct {
  string                what;
  logic [NumGroups-1:0] groups;
  int unsigned          repairs;       // repairs with an outcome to reach
  int unsigned          auto_rate;     // percent of control writes with AUTO set
  int unsigned          command_rate;  // percent of actions that are commands
  int unsigned          abandon_rate;  // percent of repairs followed by one abandoned
  int unsigned          defects;       // spare defects injected
  int unsigned          used;          // spares enabled over REP_WR before the log starts
  int unsigned          uncorr_rate;   // percent of hot records that are uncorrectable
  bit                   need_shared;   // a global row and a common column must be reached
} eccrand_cfg_t;

// STATE
bit                     eccrand_on = 1'b0;
bit                     eccrand_active = 1'b0;  // a run-time repair is in progress at the ports
bit                     eccrand_end_pending = 1'b0;
longint unsigned        eccrand_start_cycle = 0;
longint unsigned        eccrand_end_cycle = 0;
longint unsigned        eccrand_stop_cycle = 0;
int                     eccrand_group = -1;
int                     eccrand_unrep_predicted = 0;
int                     eccrand_abandon = 0;  // 0 none, 1 by time-out, 2 by CMD.STOP
int                     eccrand_abandoned = 0;  // the kind of an abandon whose checks are due
longint unsigned        eccrand_abandon_held = 0;
longint unsigned        eccrand_abandon_stop = 0;
int                     eccrand_due_cycles = 0;
bit                     eccrand_due_reported = 1'b0;
logic            [31:0] eccrand_irq_expect = '0;

// Figures and reached cases
int unsigned            eccrand_count_repairs = 0;
int unsigned            eccrand_count_spares = 0;
int unsigned            eccrand_count_unrep = 0;
int unsigned            eccrand_count_steered = 0;
int unsigned            eccrand_count_on_used = 0;
int unsigned            eccrand_count_timeout = 0;
int unsigned            eccrand_count_stop = 0;
int unsigned            eccrand_count_group_drops = 0;
int unsigned            eccrand_count_full = 0;
int unsigned            eccrand_count_absorbed = 0;
int unsigned            eccrand_count_replaced = 0;
int unsigned            eccrand_count_glb = 0;
int unsigned            eccrand_count_com = 0;
int unsigned            eccrand_count_records = 0;
int unsigned            eccrand_count_releases = 0;
int unsigned            eccrand_count_clears = 0;
int unsigned            eccrand_count_compares = 0;
int unsigned            eccrand_count_data = 0;
longint unsigned        eccrand_feed_cycle = 0;
bit                     eccrand_feed_seen = 1'b0;
int                     eccrand_analysis                                                        [$];
int                     eccrand_analysis_reported                                               [$];

// MODEL STEPPING
// Everything that acts at one edge is known one cycle after it: a record
// taken at edge X and a command or control write whose access phase ends at
// X act at X + 1, and the start of a repair is the edge at which
// quiesce_req_o rises with CTRL.SWQ low. The end of a repair is the edge at
// which the request falls. Its outcome is applied once the new spares are
// read back, and the edges that follow it wait until then.
typedef struct {
  bit          rec;
  int          mem;
  int          addr;
  int          bit_pos;
  bit          uncorr;
  bit          rec_ready;
  bit          cmd;
  int          cmd_code;
  int          cmd_index;
  bit          ctrl;
  logic [31:0] ctrl_data;
  bit          qreq;
} eccrand_cap_t;

typedef struct {
  bit           start;
  eccrand_cap_t cap;
} eccrand_edge_t;

eccrand_edge_t eccrand_queue[$];

function automatic eccrand_cap_t eccrand_capture();
  eccrand_cap_t cap;
  cap.rec       = ecc_valid === 1'b1 && ecc_ready === 1'b1;
  cap.mem       = int'(ecc_mem);
  cap.addr      = int'(ecc_addr);
  cap.bit_pos   = int'(ecc_bit);
  cap.uncorr    = ecc_uncorr;
  cap.rec_ready = ready === 1'b1;
  cap.cmd       = 1'b0;
  cap.ctrl      = 1'b0;
  cap.cmd_code  = 0;
  cap.cmd_index = 0;
  cap.ctrl_data = '0;
  if (psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0) begin
    if (paddr == RegEccCtrl) begin
      cap.ctrl      = 1'b1;
      cap.ctrl_data = pwdata;
    end
    if (paddr == RegEccCmd && pwdata[3:0] != 4'h0) begin
      cap.cmd       = 1'b1;
      cap.cmd_index = int'(pwdata[10:8]);
      for (int b = 0; b < 4; b++) if (pwdata[b]) cap.cmd_code = b;
    end
  end
  cap.qreq = quiesce_req === 1'b1;
  return cap;
endfunction

function automatic void eccrand_apply(input eccrand_edge_t edge_in);
  eccrand_cap_t cap;
  int           outcome;
  cap = edge_in.cap;
  if (cap.ctrl)
    eccrand_dpi_ctrl(int'(cap.ctrl_data[0]), int'(cap.ctrl_data[1]), int'(cap.ctrl_data[11:8]));
  if (edge_in.start) begin
    if (tb_monitor_mismatch(eccrand_dpi_due(1) == 0))
      tb_error("eccrand: a run-time repair started while the model has none due");
  end
  eccrand_dpi_edge(int'(edge_in.start), int'(cap.cmd), cap.cmd_code, cap.cmd_index, int'(cap.rec),
                   int'(cap.rec_ready), cap.mem, cap.addr, cap.bit_pos, int'(cap.uncorr), 0, 0, 0,
                   0, 0, 0, 0, 0);
  eccrand_irq_expect |= 32'(eccrand_dpi_events()) << IrqEccConfirmed;
  outcome = eccrand_dpi_outcome();
  if (cap.rec) eccrand_count_records++;
  if (outcome == EccrandRecInRepair) eccrand_count_group_drops++;
  if (outcome == EccrandRecFull) eccrand_count_full++;
  if (outcome == EccrandRecAbsorbed) eccrand_count_absorbed++;
  if (outcome == EccrandRecReplaced) eccrand_count_replaced++;
  if (edge_in.start) begin
    if (tb_monitor_mismatch(eccrand_dpi_busy() == 0)) begin
      tb_error("eccrand: a run-time repair started with no confirmed entry in the model");
    end else begin
      eccrand_group           = eccrand_dpi_group();
      eccrand_unrep_predicted = eccrand_dpi_predict(eccrand_group);
      eccrand_count_on_used += eccrand_dpi_on_used();
    end
  end
endfunction

eccrand_cap_t eccrand_cap_d1;
eccrand_cap_t eccrand_cap_d2;
bit           eccrand_pipe_full = 1'b0;

always @(posedge clk) begin
  if (eccrand_on) begin
    eccrand_cap_t  now;
    eccrand_edge_t step;
    bit qreq_before, qreq_after;
    now = eccrand_capture();
    if (eccrand_pipe_full) begin
      // Edge of the previous posedge
      qreq_before = eccrand_cap_d1.qreq;
      qreq_after  = now.qreq;
      step.cap    = eccrand_cap_d2;
      step.start  = !qreq_before && qreq_after && !tb_swq && !eccrand_active;
      if (step.start) begin
        eccrand_active      = 1'b1;
        eccrand_start_cycle = cycle;
        eccrand_feed_seen   = 1'b0;
      end
      if (eccrand_end_pending) begin
        if (tb_monitor_mismatch(step.start))
          tb_error("eccrand: a repair started before the last one was read back");
        eccrand_queue.push_back(step);
      end else begin
        while (eccrand_queue.size() != 0) eccrand_apply(eccrand_queue.pop_front());
        eccrand_apply(step);
      end
      if (qreq_before && !qreq_after && eccrand_active && !step.start) begin
        eccrand_active    = 1'b0;
        eccrand_end_cycle = cycle;
        if (eccrand_abandon != 0) begin
          // An abandon has its outcome at once, and the next repair may start
          // in the following cycles, so the acknowledge returns now
          eccrand_dpi_edge(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0);
          eccrand_irq_expect |= 32'(eccrand_dpi_events()) << IrqEccConfirmed;
          eccrand_abandoned    = eccrand_abandon;
          eccrand_abandon      = 0;
          eccrand_abandon_held = eccrand_end_cycle - eccrand_start_cycle;
          eccrand_abandon_stop = eccrand_stop_cycle;
          eccrand_stop_cycle   = 0;
          hn_ack_mode          = HnAckNormal;
          hn_ack_enable        = 1'b1;
        end else begin
          eccrand_end_pending = 1'b1;
        end
      end
    end
    eccrand_cap_d2    = eccrand_cap_d1;
    eccrand_cap_d1    = now;
    eccrand_pipe_full = 1'b1;

    // A due repair starts once nothing else owns the lanes and the handshake
    if (!eccrand_end_pending && !eccrand_active && eccrand_dpi_due(
            int'(ready === 1'b1)
        ) != 0 && !tb_swq && quiesce_req === 1'b0 && quiesce_ack === 1'b0) begin
      eccrand_due_cycles++;
      if (eccrand_due_cycles > EccrandDueLimit && !eccrand_due_reported) begin
        eccrand_due_reported = 1'b1;
        tb_error($sformatf(
                 "eccrand: a repair of group %0d is due and free to start, none started in %0d cycles",
                 eccrand_dpi_group(),
                 EccrandDueLimit
                 ));
      end
    end else begin
      eccrand_due_cycles = 0;
    end
  end
end

// ANALYSIS FIGURE
// No port or register shows the time from the last log record to the
// solution, so a probe on lane 0 takes it: the last valid record of the log
// feed, and the lane's analysis report.
always @(posedge clk) begin
  if (eccrand_on && eccrand_active) begin
    if (dut.u_test_lanes.g_lane[0].u_lane.log_rec_i.valid === 1'b1) begin
      eccrand_feed_cycle = cycle;
      eccrand_feed_seen  = 1'b1;
    end
    if (dut.u_test_lanes.g_lane[0].u_lane.ana_valid_o === 1'b1 && eccrand_feed_seen) begin
      eccrand_analysis.push_back(int'(cycle - eccrand_feed_cycle));
      eccrand_analysis_reported.push_back(int'(dut.u_test_lanes.g_lane[0].u_lane.ana_cycles_o));
      eccrand_feed_seen = 1'b0;
    end
  end
end

// PORT ACTIONS
task automatic eccrand_wait_applied();
  int unsigned waited;
  waited = 0;
  while (hn_queue.size() != 0 || ecc_valid === 1'b1) begin
    @(posedge clk);
    waited++;
    if (waited > 1000) begin
      tb_fatal("eccrand: a record was not taken within 1,000 cycles");
      break;
    end
  end
  // Taken at edge X, applied to the model at the posedge after X + 1
  tb_idle(3);
endtask

task automatic eccrand_send(input int mem, input int addr, input int bit_pos, input bit uncorr);
  hn_report(mem, addr, bit_pos, uncorr);
  eccrand_wait_applied();
endtask

// A record is sent during a repair only when the spares and the end, whose
// edges are not seen at the ports, cannot change how it is handled: its own
// group's records are dropped early in the repair, and another group's
// record may not land on or next to an entry of the group that the outcome
// can free.
function automatic bit eccrand_safe(input int mem, input int addr, input int bit_pos,
                                    input bit uncorr);
  int outcome, entry, first_group_entry;
  if (!eccrand_active && eccrand_dpi_busy() == 0) return 1'b1;
  if (mem >= int'(NumMems)) return 1'b1;
  if (mem / 4 == eccrand_group)
    return eccrand_abandon == 0 && cycle - eccrand_start_cycle < EccrandGroupRecWindow;
  outcome = eccrand_dpi_probe(1, mem, addr, bit_pos, int'(uncorr), entry);
  if (outcome == EccrandRecRange || outcome == EccrandRecDisabled || outcome == EccrandRecAbsorbed ||
      outcome == EccrandRecHit)
    return 1'b1;
  if (outcome != EccrandRecNew) return 1'b0;
  first_group_entry = HnEntries;
  for (int i = int'(HnEntries) - 1; i >= 0; i--) begin
    int state, kind, count, emem, eaddr, ebit;
    eccrand_dpi_entry(i, state, kind, count, emem, eaddr, ebit);
    if (state != EntFree && emem / 4 == eccrand_group) first_group_entry = i;
  end
  return entry < first_group_entry;
endfunction

// CHECKS AGAINST THE MODEL
task automatic eccrand_compare(input string what);
  logic [31:0] data;
  int taken, dropped, confirmed, repairs, unrep;
  int due;
  eccrand_count_compares++;
  for (int i = 0; i < int'(HnEntries); i++) begin
    hn_entry_t seen;
    int state, kind, count, mem, addr, bit_pos;
    eccrand_dpi_entry(i, state, kind, count, mem, addr, bit_pos);
    hn_entry(i, seen);
    if (tb_mismatch(
            seen.state != state || seen.kind != kind || seen.count != count || seen.mem != mem ||
            seen.addr != addr || seen.bit_pos != bit_pos
        ))
      tb_error($sformatf(
               "%s: entry %0d reads state %0d kind %0d count %0d mem %0d addr 0x%0h bit %0d, model %0d %0d %0d %0d 0x%0h %0d",
               what,
               i,
               seen.state,
               seen.kind,
               seen.count,
               seen.mem,
               seen.addr,
               seen.bit_pos,
               state,
               kind,
               count,
               mem,
               addr,
               bit_pos
               ));
  end
  eccrand_dpi_counts(taken, dropped, confirmed, repairs, unrep);
  reg_expect(RegEccCount0, (32'(dropped) << 16) | 32'(taken), 32'hFFFF_FFFF, {what, ": ECC_COUNT0"
             });
  reg_expect(RegEccCount1, (32'(unrep) << 16) | (32'(repairs) << 8) | 32'(confirmed), 32'h00FF_FFFF,
             {what, ": ECC_COUNT1"});
  due = eccrand_dpi_due(1);
  reg_expect(RegEccStatus,
             (32'(eccrand_dpi_group()) << 8) | (32'(due) << 4) |
             (32'(eccrand_dpi_pending()) << EccStPending) | (32'(eccrand_dpi_held()) << EccStHeld) |
             (32'(due) << EccStDue),
             32'h0000_0F7F, {what, ": ECC_STATUS"});
  for (int m = 0; m < int'(NumMems); m++) begin
    reg_write(RegMemSel, 32'(m));
    reg_expect(RegEccMem, 32'(eccrand_dpi_mem_spares(m)), 32'h7, $sformatf(
               "%s: ECC_MEM of memory %0d", what, m));
  end
  reg_read(RegIrqStatus, data);
  if (tb_mismatch((data & IrqEccAll) !== (eccrand_irq_expect & IrqEccAll)))
    tb_error($sformatf(
             "%s: IRQ_STATUS ECC causes 0x%03h, model 0x%03h",
             what,
             data & IrqEccAll,
             eccrand_irq_expect & IrqEccAll
             ));
  reg_write(RegIrqStatus, IrqEccAll);
  eccrand_irq_expect = '0;
endtask

// Every shadowed word of the group through the functional port. The bench
// holds the request, so it reads past the home node's own quiesce rule,
// which is safe while no test owns the memories.
task automatic eccrand_data_check(input int group, input string what);
  int unsigned wrong, checked;
  wrong   = 0;
  checked = 0;
  for (int m = group * 4; m < group * 4 + 4; m++) begin
    for (int a = 0; a < int'(mem_words(m)); a++) begin
      logic [MaxLogBits-1:0] data;
      if (!hn_shadow.exists(fn_key(m, a))) continue;
      fn_access(m, 1'b0, a, '0, data);
      checked++;
      if (tb_mismatch((data & mem_mask(m)) !== hn_shadow[fn_key(m, a)])) begin
        wrong++;
        if (wrong <= 3)
          tb_error($sformatf(
                   "%s: mem %0d addr 0x%0h reads 0x%0h, written 0x%0h",
                   what,
                   m,
                   a,
                   data & mem_mask(
                       m
                   ),
                   hn_shadow[fn_key(
                       m, a
                   )]
                   ));
      end
    end
  end
  eccrand_count_data += checked;
  // Cold records also start repairs in groups without written words
  if (checked == 0 && group inside {eccrand_group_list})
    tb_error($sformatf("%s: no written word to check", what));
endtask

// SPARE STATE
task automatic eccrand_read_spares(input int group, input string what, output int news);
  news = 0;
  eccrand_dpi_got_clear();
  for (int slot = 0; slot < int'(EccrandSlots); slot++) begin
    abr_rep_rec_t          rec;
    logic           [31:0] status;
    eccrand_spare_t        now;
    rec = eccrand_slot_rec(group, slot, 0, 0);
    repair_query(rec, status);
    if (tb_mismatch(!status[2])) begin
      tb_error($sformatf("%s: REP_SEL query 0x%05h found no spare", what, rec));
      continue;
    end
    now.en    = status[3];
    now.addr  = int'(status[24:16]);
    now.block = rec.kind == RepComCol ? int'(status[5:4]) : 0;
    if (eccrand_known[group][slot].en) begin
      if (tb_mismatch(
              !now.en || now.addr != eccrand_known[group][slot].addr ||
              now.block != eccrand_known[group][slot].block
          ))
        tb_error($sformatf(
                 "%s: spare 0x%05h in use at %0d (block %0d) now reads enable %0d at %0d (block %0d)",
                 what,
                 rec,
                 eccrand_known[group][slot].addr,
                 eccrand_known[group][slot].block,
                 now.en,
                 now.addr,
                 now.block
                 ));
    end else if (now.en) begin
      news++;
      eccrand_dpi_got(int'(rec.kind), int'(rec.target), int'(rec.spare), now.block, now.addr);
      if (rec.kind == RepGlbRow) eccrand_count_glb++;
      if (rec.kind == RepComCol) eccrand_count_com++;
      eccrand_known[group][slot] = now;
    end
  end
endtask

// The next repair sees no acknowledge, and is abandoned by the time-out or
// by CMD.STOP in its quiesce step
task automatic eccrand_arm_abandon(input int unsigned rate);
  if (eccrand_abandon != 0 || rate == 0) return;
  // The second and fourth repairs are followed by one of each kind
  if (eccrand_count_repairs == 2 && eccrand_count_timeout == 0) eccrand_abandon = 1;
  else if (eccrand_count_repairs == 4 && eccrand_count_stop == 0) eccrand_abandon = 2;
  else if ((eccrand_random() % 100) < rate) eccrand_abandon = 1 + int'(eccrand_random() % 2);
  else return;
  hn_set_ack(HnAckNever);
  tb_info($sformatf(
          "eccrand: the next repair is abandoned by %s",
          eccrand_abandon == 1 ? "the time-out" : "CMD.STOP"
          ));
endtask

// END OF AN ABANDONED REPAIR
function automatic void eccrand_abandon_check(input string what);
  if (eccrand_abandoned == 1) begin
    eccrand_count_timeout++;
    tb_check(eccrand_abandon_held == EccQuiesceTimeout, $sformatf(
             "%s: quiesce request held %0d cycles without acknowledge, expected %0d",
             what,
             eccrand_abandon_held,
             EccQuiesceTimeout
             ));
  end else begin
    eccrand_count_stop++;
    tb_check(eccrand_abandon_stop != 0 && eccrand_end_cycle - eccrand_abandon_stop <= 2, $sformatf(
             "%s: request fell %0d cycles after CMD.STOP in the quiesce step",
             what,
             eccrand_end_cycle - eccrand_abandon_stop
             ));
  end
  tb_info($sformatf("%s: repair abandoned after %0d cycles", what, eccrand_abandon_held));
  eccrand_abandoned = 0;
endfunction

// QUIESCE AFTER A REPAIR
// CTRL.SWQ rises first, so no repair can start while the home node's held
// acknowledge falls and rises again for the software request.
task automatic eccrand_requiesce();
  logic        [31:0] data;
  int unsigned        waited;
  tb_swq = 1'b1;
  reg_read(RegCtrl, data);
  data[8] = 1'b1;
  reg_write(RegCtrl, data);
  hn_ack_enable = 1'b0;
  hn_ack_hold   = 1'b0;
  waited        = 0;
  do begin
    reg_read(RegStatus, data);
    waited++;
  end while (data[StatusQack] && waited < 200);
  tb_check(!data[StatusQack], "eccrand: the held acknowledge did not fall");
  hn_ack_enable = 1'b1;
  waited        = 0;
  do begin
    reg_read(RegStatus, data);
    waited++;
  end while (!data[StatusOpen] && waited < 200);
  tb_check(data[StatusOpen], "eccrand: STATUS.OPEN low after the acknowledge rose again");
endtask

// END OF A REPAIR
task automatic eccrand_finish(input string what, input int unsigned abandon_rate);
  int rc, news, events;
  string text;
  text = $sformatf("%s: repair %0d of group %0d", what, eccrand_count_repairs + 1, eccrand_group);
  tb_info($sformatf("%s ended after %0d cycles", text, eccrand_end_cycle - eccrand_start_cycle));

  // The acknowledge is held, so nothing starts while the spares are read.
  // It belongs to the repair's request and counts for CTRL.SWQ only once it
  // has been seen low, so it drops under CTRL.SWQ and rises again.
  eccrand_requiesce();
  eccrand_read_spares(eccrand_group, text, news);
  rc = eccrand_dpi_check();
  if (tb_mismatch(rc != 0)) begin
    tb_error(
        $sformatf(
        "%s: the spares fail the model's check %0d at %0d", text, rc, eccrand_dpi_check_detail()));
    eccrand_dpi_describe();
  end else if (verbose) begin
    eccrand_dpi_describe();
  end
  events = eccrand_dpi_commit();
  eccrand_irq_expect |= 32'(events) << IrqEccConfirmed;
  eccrand_count_repairs++;
  eccrand_count_spares += news;
  eccrand_count_unrep += $countones(eccrand_unrep_predicted);
  eccrand_end_pending = 1'b0;
  tb_idle(4);
  eccrand_compare(text);
  eccrand_data_check(eccrand_group, text);
  hn_ack_hold = 1'b0;
  quiesce(1'b0);
  hn_ack_hold = 1'b1;
  eccrand_arm_abandon(abandon_rate);
endtask

// SETUP
typedef struct {
  int mem;
  int addr;
  int bit_pos;
  bit uncorr;
} eccrand_loc_t;

int eccrand_rows_of   [NumGroups] [$];  // hot rows of each group, shared by its blocks
int eccrand_bits_of   [  NumMems] [$];  // hot bits of each memory
int eccrand_group_list[        $];

function automatic int eccrand_pick_mem();
  int group;
  group = eccrand_group_list[eccrand_random()%eccrand_group_list.size()];
  return group * 4 + int'(eccrand_random() % 4);
endfunction

function automatic eccrand_loc_t eccrand_hot(input int uncorr_rate);
  eccrand_loc_t loc;
  int           group;
  loc.mem = eccrand_pick_mem();
  group = loc.mem / 4;
  loc.addr    = eccrand_rows_of[group][eccrand_random()%eccrand_rows_of[group].size()] * 4 +
      int'(eccrand_random() % 4);
  loc.bit_pos = eccrand_bits_of[loc.mem][eccrand_random()%eccrand_bits_of[loc.mem].size()];
  loc.uncorr = (eccrand_random() % 100) < uncorr_rate;
  return loc;
endfunction

function automatic eccrand_loc_t eccrand_cold();
  eccrand_loc_t loc;
  loc.mem     = int'(eccrand_random() % NumMems);
  loc.addr    = int'(eccrand_random() % (mem_rows(loc.mem) - 1)) * 4 + int'(eccrand_random() % 4);
  loc.bit_pos = int'(eccrand_random() % mem_bits(loc.mem));
  loc.uncorr  = (eccrand_random() % 8) == 0;
  return loc;
endfunction

function automatic eccrand_loc_t eccrand_out_of_range();
  eccrand_loc_t loc;
  loc = eccrand_cold();
  case (eccrand_random() % 3)
    0: loc.mem = int'(NumMems) + int'(eccrand_random() % 16);
    1: begin
      loc.mem  = int'(FirstDbufMem) + int'(eccrand_random() % (NumDbufMems + NumTrkMems));
      loc.addr = int'(eccrand_random() % 2048);
      if (loc.addr < int'(mem_words(loc.mem))) loc.addr += int'(mem_words(loc.mem));
    end
    default: begin
      loc.bit_pos = int'(mem_bits(loc.mem)) + int'(eccrand_random() % (256 - mem_bits(loc.mem)));
      loc.uncorr  = 1'b0;
    end
  endcase
  return loc;
endfunction

// New hot rows and bits, so later repairs reach new lines
function automatic void eccrand_choose_lines(input int group);
  int rows;
  rows = eccrand_rows(group * 4);
  eccrand_rows_of[group].delete();
  for (int i = 0; i < 4; i++) eccrand_rows_of[group].push_back(int'(eccrand_random() % (rows - 1)));
  for (int m = group * 4; m < group * 4 + 4; m++) begin
    eccrand_bits_of[m].delete();
    for (int i = 0; i < 3; i++) eccrand_bits_of[m].push_back(int'(eccrand_random() % mem_bits(m)));
  end
endfunction

function automatic int eccrand_slot_of(input int group, input int kind, input int index,
                                       input int block);
  if (!eccrand_is_tag(group)) return block * 4 + (kind == RepLocCol ? 2 : 0) + index;
  case (kind)
    RepLocRow: return block * 3 + index;
    RepLocCol: return block * 3 + 2;
    RepGlbRow: return 12 + index;
    default:   return 14 + index;
  endcase
endfunction

// A defect in an unused spare that the spare test finds. Column slots fail
// in the last logical row, which no record names, so no failing row of a
// repair covers them. A spare in use gets no defect, since it holds data.
task automatic eccrand_defect(input int group);
  int block, mem, rows, bits, kind, index, prow, pbit, col, rc;
  block = int'(eccrand_random() % 4);
  mem   = group * 4 + block;
  rows  = eccrand_rows(mem);
  bits  = int'(mem_bits(mem));
  col   = int'(eccrand_random() % 4);
  kind  = int'(eccrand_random() % (eccrand_is_tag(group) ? 4 : 2));
  index = int'(eccrand_random() % 2);
  if (eccrand_is_tag(group) && kind == RepLocCol) index = 0;
  if (eccrand_known[group][eccrand_slot_of(group, kind, index, block)].en) return;
  case (kind)
    RepLocRow: begin
      prow = rows + index;
      pbit = int'(eccrand_random() % bits);
    end
    RepGlbRow: begin
      prow = rows + 2 + index;
      pbit = int'(eccrand_random() % bits);
    end
    RepLocCol: begin
      prow = rows - 1;
      pbit = bits + index;
    end
    default: begin
      prow = rows - 1;
      pbit = bits + 1 + index;
    end
  endcase
  rc = tb_dpi_fault_stuck(mem, prow, col, pbit, int'(eccrand_random() % 2));
  tb_check(rc == 0, $sformatf("eccrand: defect at mem %0d row %0d bit %0d refused", mem, prow, pbit
           ));
  rc = eccrand_dpi_defect(kind, (kind == RepGlbRow || kind == RepComCol) ? group : mem, index,
                          block);
  tb_check(rc == 0, "eccrand: the model refused a spare defect");
  tb_info($sformatf(
          "eccrand: defect kind %0d index %0d of mem %0d at row %0d col %0d bit %0d",
          kind,
          index,
          mem,
          prow,
          col,
          pbit
          ));
endtask

// A spare in use before the log starts, on a hot line so that records land
// on it
task automatic eccrand_use_spare(input int group);
  int slot, block, addr, news;
  abr_rep_rec_t        rec;
  logic         [31:0] status;
  slot = int'(eccrand_random() % EccrandSlots);
  if (eccrand_known[group][slot].en) return;
  if (eccrand_is_tag(group) && slot >= 14) block = int'(eccrand_random() % 4);
  else if (eccrand_is_tag(group)) block = slot < 12 ? slot / 3 : 0;
  else block = slot / 4;
  rec = eccrand_slot_rec(group, slot, block, 0);
  if (rec.kind == RepLocRow || rec.kind == RepGlbRow)
    addr = eccrand_rows_of[group][eccrand_random()%eccrand_rows_of[group].size()];
  else
    addr = eccrand_bits_of[group*4+block][eccrand_random()%eccrand_bits_of[group*4+block].size()];
  rec.addr = LogRowW'(addr);
  repair_write_record(rec, status);
  if (tb_mismatch(status[1])) begin
    tb_error($sformatf("eccrand: REP_WR of free spare 0x%05h refused", rec));
    return;
  end
  eccrand_known[group][slot].en    = 1'b1;
  eccrand_known[group][slot].addr  = addr;
  eccrand_known[group][slot].block = rec.kind == RepComCol ? block : 0;
  tb_check(eccrand_dpi_set(int'(rec.kind), int'(rec.target), int'(rec.spare), block, addr, 1) == 0,
           "eccrand: the model refused a spare in use");
endtask

// ACTIONS
task automatic eccrand_record(input eccrand_cfg_t cfg);
  eccrand_loc_t loc;
  int           pick;
  pick = int'(eccrand_random() % 100);
  if (pick < 80) loc = eccrand_hot(cfg.uncorr_rate);
  else if (pick < 96) loc = eccrand_cold();
  else loc = eccrand_out_of_range();
  if (!eccrand_safe(loc.mem, loc.addr, loc.bit_pos, loc.uncorr)) return;
  eccrand_send(loc.mem, loc.addr, loc.bit_pos, loc.uncorr);
endtask

task automatic eccrand_control(input eccrand_cfg_t cfg);
  int threshold;
  bit auto_on, log_on;
  if (eccrand_random() % 8 == 0) threshold = 1 + int'(eccrand_random() % 15);
  else threshold = 1 + int'(eccrand_random() % 3);
  auto_on = (eccrand_random() % 100) < cfg.auto_rate;
  log_on  = (eccrand_random() % 10) != 0;
  reg_write(RegEccCtrl, (32'(threshold) << 8) | (32'(auto_on) << 1) | 32'(log_on));
  tb_idle(4);
endtask

task automatic eccrand_command();
  int pick, index;
  pick  = int'(eccrand_random() % 100);
  index = int'(eccrand_random() % HnEntries);
  // A release or unblock mostly names an entry that it frees
  for (int i = 0; i < int'(HnEntries) && (eccrand_random() % 4) != 0; i++) begin
    int state, kind, count, mem, addr, bit_pos;
    eccrand_dpi_entry(i, state, kind, count, mem, addr, bit_pos);
    if ((pick < 45 && state == EntScrub) || (pick >= 45 && pick < 60 && state == EntUnrep))
      index = i;
  end
  // The outcome of a repair in progress reaches the model only at its end, so
  // no release or unblock may then name an entry of the group under repair
  if (pick < 60 && eccrand_dpi_busy() != 0) begin
    int state, kind, count, mem, addr, bit_pos;
    eccrand_dpi_entry(index, state, kind, count, mem, addr, bit_pos);
    if (state != EntFree && mem / 4 == eccrand_dpi_group()) return;
  end
  if (pick < 45) begin
    ecc_cmd(EccCmdReleaseBit, index);
    eccrand_count_releases++;
  end else if (pick < 60) begin
    ecc_cmd(EccCmdUnblockBit, index);
  end else if (pick < 95) begin
    ecc_cmd(EccCmdRepairBit);
  end else begin
    ecc_cmd(EccCmdClearBit);
    eccrand_count_clears++;
  end
  // Applied to the model two edges after the access phase
  tb_idle(4);
endtask

// Wait while a repair is due and has not started, so no record meets a start
task automatic eccrand_settle();
  int unsigned waited;
  waited = 0;
  while (!eccrand_end_pending && !eccrand_active && eccrand_dpi_due(
      1
  ) != 0 && waited < 400) begin
    @(posedge clk);
    waited++;
  end
endtask

// Let every repair in progress or due end
task automatic eccrand_drain(input string what, input longint unsigned limit);
  while ((eccrand_active || eccrand_end_pending || eccrand_dpi_due(
      1
  ) != 0) && cycle < limit && error_count < 20) begin
    if (eccrand_abandoned != 0) eccrand_abandon_check(what);
    if (eccrand_end_pending) eccrand_finish(what, 0);
    else tb_idle(50);
  end
  if (eccrand_abandoned != 0) eccrand_abandon_check(what);
endtask

function automatic int eccrand_entries_in(input int state_wanted);
  int found;
  found = 0;
  for (int i = 0; i < int'(HnEntries); i++) begin
    int state, kind, count, mem, addr, bit_pos;
    eccrand_dpi_entry(i, state, kind, count, mem, addr, bit_pos);
    if (state == state_wanted) found++;
  end
  return found;
endfunction

// STEERED REPAIRS
// After the random phase the tests steer repairs by command instead of
// waiting for chance. The confirmed entries left by the random phase are
// repaired first and the scrub-pending entries released, so the steered
// records take entries of their own and the repair takes their group alone.
task automatic eccrand_steer_prepare(input string text, input int mem, input int need,
                                     input int threshold, input longint unsigned limit);
  // Logging on, automatic repair off
  reg_write(RegEccCtrl, (32'(threshold) << 8) | 32'h1);
  tb_idle(4);

  // Confirmed entries repaired by command
  while (eccrand_entries_in(
      EntConfirmed
  ) != 0 && cycle < limit && error_count < 20) begin
    ecc_cmd(EccCmdRepairBit);
    tb_idle(4);
    eccrand_drain(text, limit);
  end

  // Scrub-pending entries released, the memory unblocked
  for (int i = 0; i < int'(HnEntries); i++) begin
    int state, kind, count, emem, addr, bit_pos;
    eccrand_dpi_entry(i, state, kind, count, emem, addr, bit_pos);
    if (state == EntScrub) begin
      ecc_cmd(EccCmdReleaseBit, i);
      tb_idle(4);
    end else if (state == EntUnrep && emem == mem) begin
      ecc_cmd(EccCmdUnblockBit, i);
      tb_idle(4);
    end
  end

  // Room for the records among free and counting entries
  for (int i = 0; i < int'(HnEntries); i++) begin
    int state, kind, count, emem, addr, bit_pos;
    if (eccrand_entries_in(EntFree) + eccrand_entries_in(EntCounting) >= need) break;
    eccrand_dpi_entry(i, state, kind, count, emem, addr, bit_pos);
    if (state == EntUnrep) begin
      ecc_cmd(EccCmdUnblockBit, i);
      tb_idle(4);
    end
  end
endtask

// Records on distinct rows of one memory, each a new confirmed entry: words
// for a negative bit, else cells at that bit
task automatic eccrand_steer_send(input string text, input int mem, input int lines,
                                  input int bit_pos);
  int rows_used[$];
  int tries, confirmed;
  tries = 0;
  while (rows_used.size() < lines && tries < 1000) begin
    int row, addr, outcome, entry;
    tries++;
    row = int'(eccrand_random() % (eccrand_rows(mem) - 1));
    if (row inside {rows_used}) continue;
    addr    = row * 4 + int'(eccrand_random() % 4);
    outcome = eccrand_dpi_probe(1, mem, addr, bit_pos < 0 ? 0 : bit_pos, int'(bit_pos < 0), entry);
    if (outcome != EccrandRecNew && outcome != EccrandRecReplaced) continue;
    eccrand_send(mem, addr, bit_pos < 0 ? 0 : bit_pos, bit_pos < 0);
    rows_used.push_back(row);
  end
  confirmed = 0;
  for (int i = 0; i < int'(HnEntries); i++) begin
    int state, kind, count, emem, addr, ebit;
    eccrand_dpi_entry(i, state, kind, count, emem, addr, ebit);
    if (state == EntConfirmed && emem == mem &&
        (bit_pos < 0 ? kind == LocWord : kind == LocCell && ebit == bit_pos))
      confirmed++;
  end
  tb_check(confirmed == lines && eccrand_entries_in(EntConfirmed) == lines, $sformatf(
           "%s: %0d confirmed entries of the memory and %0d in all, %0d wanted",
           text,
           confirmed,
           eccrand_entries_in(
               EntConfirmed
           ),
           lines
           ));
endtask

task automatic eccrand_steer_repair(input string text, input int group,
                                    input longint unsigned limit);
  eccrand_group           = -1;
  eccrand_unrep_predicted = 0;
  ecc_cmd(EccCmdRepairBit);
  tb_idle(4);
  eccrand_drain(text, limit);
  tb_check(eccrand_group == group, $sformatf("%s: the repair took group %0d", text, eccrand_group));
endtask

// One memory run out of row spares: uncorrectable words on more distinct
// rows than it has row spares (two in a data buffer or tracker, two local and
// two global rows for a tag block). Its verdict comes from the model, and the
// design must agree.
task automatic eccrand_exhaust(input string what);
  int groups[$];
  int group, block, mem, words;
  longint unsigned limit;
  string           text;
  foreach (eccrand_group_list[i])
    if (!eccrand_is_tag(eccrand_group_list[i])) groups.push_back(eccrand_group_list[i]);
  if (groups.size() == 0) groups = eccrand_group_list;
  group = groups[eccrand_random()%groups.size()];
  block = int'(eccrand_random() % 4);
  mem   = group * 4 + block;
  words = eccrand_is_tag(group) ? 5 : 3;
  text  = $sformatf("%s: exhaustion of memory %0d", what, mem);
  limit = cycle + 400_000;

  eccrand_steer_prepare(text, mem, words, 2, limit);
  eccrand_steer_send(text, mem, words, -1);
  eccrand_steer_repair(text, group, limit);
  tb_check(eccrand_unrep_predicted[block], $sformatf(
           "%s: the model finds blocks 0x%0h unrepairable", text, eccrand_unrep_predicted));
  eccrand_count_steered = $countones(eccrand_unrep_predicted);
endtask

// A global row and a common column of a tag group, where the random phase
// reached none. Three words on distinct rows of one block take both local
// rows and a global row while they are free. Five cells at one bit on
// distinct rows need a column: the local column takes the bit first, and the
// same cells again need a spare that outranks it, a common column. A target
// whose spares are in use or defective gives another outcome, so the next
// attempt takes another.
task automatic eccrand_steer_shared(input string what);
  int groups[$];
  int group, block, mem, bit_pos;
  longint unsigned limit;
  string           text;
  foreach (eccrand_group_list[i])
    if (eccrand_is_tag(eccrand_group_list[i])) groups.push_back(eccrand_group_list[i]);
  if (groups.size() == 0) return;
  limit = cycle + 800_000;

  for (int attempt = 0; attempt < 4 && eccrand_count_glb == 0 && error_count < 20; attempt++) begin
    group = groups[eccrand_random()%groups.size()];
    mem   = group * 4 + int'(eccrand_random() % 4);
    text  = $sformatf("%s: global row for memory %0d", what, mem);
    eccrand_steer_prepare(text, mem, 3, 2, limit);
    eccrand_steer_send(text, mem, 3, -1);
    eccrand_steer_repair(text, group, limit);
  end

  for (int attempt = 0; attempt < 6 && eccrand_count_com == 0 && error_count < 20; attempt++) begin
    if (attempt % 2 == 0) begin
      group   = groups[eccrand_random()%groups.size()];
      mem     = group * 4 + int'(eccrand_random() % 4);
      bit_pos = int'(eccrand_random() % mem_bits(mem));
    end
    text = $sformatf("%s: common column for memory %0d at bit %0d", what, mem, bit_pos);
    eccrand_steer_prepare(text, mem, 5, 1, limit);
    eccrand_steer_send(text, mem, 5, bit_pos);
    eccrand_steer_repair(text, group, limit);
  end
endtask

// THE TEST
task automatic eccrand_test(input eccrand_cfg_t cfg);
  longint unsigned limit;
  int unsigned     actions;
  string           what;
  what = cfg.what;

  eccrand_seed(what);
  wait_loaded();
  eccrand_dpi_log_reset(int'(HnEntries));
  eccrand_dpi_rep_reset();
  foreach (eccrand_known[g, s]) eccrand_known[g][s] = '{1'b0, 0, 0};
  eccrand_group_list.delete();
  for (int g = 0; g < int'(NumGroups); g++) begin
    if (!cfg.groups[g]) continue;
    eccrand_group_list.push_back(g);
    eccrand_choose_lines(g);
  end

  // Spares in use and spare defects, then the words the home node keeps
  quiesce(1'b1);
  for (int i = 0; i < int'(cfg.used); i++)
    eccrand_use_spare(eccrand_group_list[eccrand_random()%eccrand_group_list.size()]);
  for (int i = 0; i < int'(cfg.defects); i++)
    eccrand_defect(eccrand_group_list[eccrand_random()%eccrand_group_list.size()]);
  quiesce(1'b0);
  foreach (eccrand_group_list[i]) begin
    int g;
    g = eccrand_group_list[i];
    for (int m = g * 4; m < g * 4 + 4; m++) begin
      foreach (eccrand_rows_of[g][r])
      for (int c = 0; c < 4; c++) hn_write(m, eccrand_rows_of[g][r] * 4 + c, eccrand_word(m));
      for (int k = 0; k < 6; k++)
      hn_write(m, int'(eccrand_random() % mem_words(m)), eccrand_word(m));
    end
  end

  eccrand_on = 1'b1;
  tb_idle(4);
  eccrand_compare({what, ": start"});
  hn_ack_hold = 1'b1;

  limit       = cycle + 3_000_000;
  actions     = 0;
  while (eccrand_count_repairs < cfg.repairs && cycle < limit && error_count < 20) begin
    int pick;
    if (eccrand_abandoned != 0) eccrand_abandon_check(what);
    if (eccrand_end_pending) begin
      eccrand_finish(what, cfg.abandon_rate);
      if ((eccrand_random() % 4) == 0)
        eccrand_choose_lines(eccrand_group_list[eccrand_random()%eccrand_group_list.size()]);
      continue;
    end
    eccrand_settle();
    if (eccrand_end_pending) continue;

    // CMD.STOP in the quiesce step of a repair chosen to be abandoned
    if (eccrand_active && eccrand_abandon == 2 && eccrand_stop_cycle == 0 &&
        cycle - eccrand_start_cycle > 20 + (eccrand_random() % 200)) begin
      reg_write(RegCmd, 32'h2);
      eccrand_stop_cycle = apb_rsp_cycle;
      continue;
    end

    pick = int'(eccrand_random() % 100);
    actions++;
    if (pick < 70) begin
      eccrand_record(cfg);
    end else if (pick < 70 + int'(cfg.command_rate)) begin
      eccrand_command();
    end else if (pick < 82) begin
      eccrand_control(cfg);
    end else if (pick < 88) begin
      // Compare under the bench's own quiesce while nothing is due
      if (!eccrand_active && eccrand_dpi_busy() == 0 && eccrand_dpi_due(
              1
          ) == 0 && eccrand_abandon == 0) begin
        hn_ack_hold = 1'b0;
        quiesce(1'b1);
        tb_idle(4);
        eccrand_compare($sformatf("%s: after %0d actions", what, actions));
        quiesce(1'b0);
        hn_ack_hold = 1'b1;
      end
    end else begin
      tb_idle(1 + (eccrand_random() % 60));
    end
  end

  // Let a repair in progress or due end
  if (eccrand_abandon != 0 && !eccrand_active) begin
    eccrand_abandon = 0;
    hn_set_ack(HnAckNormal);
  end
  eccrand_drain(what, limit + 400_000);
  if (cfg.need_shared) eccrand_steer_shared(what);
  eccrand_exhaust(what);
  hn_ack_hold = 1'b0;
  quiesce(1'b1);
  tb_idle(4);
  eccrand_compare({what, ": end"});
  foreach (eccrand_group_list[i]) eccrand_data_check(eccrand_group_list[i], {what, ": end"});
  quiesce(1'b0);
  eccrand_on = 1'b0;

  // REACHED CASES AND FIGURES
  $display(
      "eccrand %s: %0d records, %0d repairs with %0d new spares (%0d global rows, %0d common columns), %0d unrepairable memories (%0d of them in the steered exhaustion), %0d locations on spares in use",
      what, eccrand_count_records, eccrand_count_repairs, eccrand_count_spares, eccrand_count_glb,
      eccrand_count_com, eccrand_count_unrep, eccrand_count_steered, eccrand_count_on_used);
  $display(
      "eccrand %s: abandoned %0d by time-out and %0d by CMD.STOP; records dropped in a repair %0d, full %0d, absorbed %0d, replaced %0d; %0d releases, %0d clears; %0d compares, %0d words read back",
      what, eccrand_count_timeout, eccrand_count_stop, eccrand_count_group_drops,
      eccrand_count_full, eccrand_count_absorbed, eccrand_count_replaced, eccrand_count_releases,
      eccrand_count_clears, eccrand_count_compares, eccrand_count_data);
  begin
    int worst, worst_reported;
    worst          = 0;
    worst_reported = 0;
    foreach (eccrand_analysis[i]) if (eccrand_analysis[i] > worst) worst = eccrand_analysis[i];
    foreach (eccrand_analysis_reported[i])
    if (eccrand_analysis_reported[i] > worst_reported)
      worst_reported = eccrand_analysis_reported[i];
    $display(
        "FIGURE %s run-time analysis: worst %0d cycles from the last log record to the solution over %0d analyses (target 2,000; lane 0 probe, the lane reported %0d)",
        what, worst, eccrand_analysis.size(), worst_reported);
    tb_check(eccrand_analysis.size() != 0, {what, ": no analysis seen by the probe"});
    tb_check(worst <= 2000, $sformatf("%s: an analysis took %0d cycles, above 2,000", what, worst));
  end
  tb_check(eccrand_count_repairs >= cfg.repairs, $sformatf(
           "%s: %0d repairs with an outcome, %0d wanted", what, eccrand_count_repairs, cfg.repairs
           ));
  tb_check(eccrand_count_spares != 0, {what, ": no repair enabled a spare"});
  tb_check(eccrand_count_unrep != 0, {what, ": no memory found unrepairable"});
  tb_check(eccrand_count_on_used != 0, {what, ": no location on a spare in use"});
  tb_check(eccrand_count_group_drops != 0, {what, ": no record dropped for its group's repair"});
  tb_check(eccrand_count_absorbed != 0, {what, ": no record absorbed"});
  if (cfg.abandon_rate != 0)
    tb_check(eccrand_count_timeout != 0 && eccrand_count_stop != 0, $sformatf(
             "%s: abandons %0d by time-out and %0d by stop, both wanted",
             what,
             eccrand_count_timeout,
             eccrand_count_stop
             ));
  if (cfg.need_shared)
    tb_check(eccrand_count_glb != 0 && eccrand_count_com != 0, $sformatf(
             "%s: %0d global rows and %0d common columns, both wanted",
             what,
             eccrand_count_glb,
             eccrand_count_com
             ));
endtask

// DISPATCH
task automatic eccrand_dispatch(input string name, output bit found);
  eccrand_cfg_t cfg;
  found            = 1'b1;
  cfg.what         = name;
  cfg.auto_rate    = 60;
  cfg.command_rate = 6;
  cfg.abandon_rate = 12;
  cfg.defects      = 4;
  cfg.used         = 4;
  cfg.uncorr_rate  = 15;
  cfg.need_shared  = 1'b0;
  case (name)
    // Two tag groups, a data-buffer group and a tracker group
    "eccrand_mixed": begin
      cfg.groups  = 12'b1001_0010_0100;
      cfg.repairs = 24;
    end
    // Repairs mostly by command, more spares in use
    "eccrand_command": begin
      cfg.groups    = 12'b0110_1000_0001;
      cfg.repairs   = 20;
      cfg.auto_rate = 15;
      cfg.used      = 8;
    end
    // Tag groups only, shared spares, defects and word lines across blocks
    "eccrand_tag": begin
      cfg.groups      = 12'b0000_0101_1000;
      cfg.repairs     = 16;
      cfg.defects     = 6;
      cfg.uncorr_rate = 30;
      cfg.need_shared = 1'b1;
    end
    default: found = 1'b0;
  endcase
  if (found) eccrand_test(cfg);
endtask
