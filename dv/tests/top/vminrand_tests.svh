// Random Vmin sweeps against the C model

// C MODEL
import "DPI-C" abr_dpi_fault_weak = function int vminrand_dpi_fault_weak(
  input int mem,
  input int row,
  input int col,
  input int bit_pos,
  input int threshold,
  input int value);
import "DPI-C" abr_vmin_model_reset = function void vminrand_dpi_reset();
import "DPI-C" abr_vmin_model_spare = function int vminrand_dpi_spare(
  input int kind,
  input int target,
  input int spare,
  input int block,
  input int addr);
import "DPI-C" abr_vmin_model_sweep = function int vminrand_dpi_sweep(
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
import "DPI-C" abr_vmin_model_entry = function void vminrand_dpi_entry(
  input  int mem,
  output int state,
  output int level);
import "DPI-C" abr_vmin_model_count = function int vminrand_dpi_count();
import "DPI-C" abr_vmin_model_levels = function int vminrand_dpi_levels(input int index);
import "DPI-C" abr_vmin_model_level_count = function int vminrand_dpi_level_count();
import "DPI-C" abr_vmin_model_last_level = function int vminrand_dpi_last_level();
import "DPI-C" abr_vmin_model_summary = function void vminrand_dpi_summary(
  output bit [NumMems-1:0] done,
  output bit [NumMems-1:0] fail);
import "DPI-C" abr_vmin_model_mem_status = function int vminrand_dpi_mem_status(input int mem);
import "DPI-C" abr_vmin_model_run_set = function void vminrand_dpi_run_set(
  input  int               index,
  output bit [NumMems-1:0] mems);
import "DPI-C" abr_dpi_access_count = function longint vminrand_dpi_access_count(input int mem);

localparam int unsigned VminrandIrqVmin = abr_reg_pkg::IrqStatusVminDoneLsb;
localparam int unsigned VminrandOutcomeDone = 1;

// Cycles a level may spend beyond the regulator's settling and return and the
// March run at the array ports. The specification's own waits are the
// synchronizer twice (4), the run start (1), the commit wait (2) and the
// nominal wait after the fall (19, hidden by a return of 19 or more), so the
// rest is the run's start and end latency in the scheduler and lanes.
localparam int unsigned VminrandOverheadBound = 200;
// Group launch figures of the specification, in core cycles, with an
// operation counted where it reaches the array. A group also takes its
// analysis between its last operation and its finish.
localparam int unsigned VminrandStartToDecision = 1;
localparam int unsigned VminrandDecisionToOp = 8;
localparam int unsigned VminrandPassToPass = 5;
localparam int unsigned VminrandOpToFinish = 8;
localparam int unsigned VminrandFinishToFree = 1;
// Cost of a group launch beyond its March operations, used only to keep a
// drawn sweep within the test's cycle budget: the figures above and a
// typical analysis. No check uses it.
localparam int unsigned VminrandLaunchEstimate = 128;
// Memories of the second sweep of the figures test, at BUDGET 2: a tag group
// in two passes, two data buffers of different groups that run side by side
// once the tag group is done, and three trackers in two passes
localparam logic [NumMems-1:0] VminrandBudgetTwoMems = (NumMems'(4'hF) << 12) |
    (NumMems'(1) << 33) | (NumMems'(1) << 38) | (NumMems'(4'hB) << 44);

// RANDOM STREAM
// A generator of the test's own, seeded from its name or from +VMINRAND_SEED,
// so that its stream does not depend on what else the build draws.
int unsigned vminrand_rng = 1;

function automatic void vminrand_seed(input string name);
  int unsigned seed;
  seed = 32'h811C_9DC5;
  foreach (name[i]) seed = (seed ^ 32'(name[i])) * 32'h0100_0193;
  void'($value$plusargs("VMINRAND_SEED=%d", seed));
  vminrand_rng = seed == 0 ? 1 : seed;
  $display("vminrand: seed %0d", seed);
endfunction

// Xorshift, 32 bits
function automatic int unsigned vminrand_random();
  vminrand_rng ^= vminrand_rng << 13;
  vminrand_rng ^= vminrand_rng >> 17;
  vminrand_rng ^= vminrand_rng << 5;
  return vminrand_rng;
endfunction

function automatic int vminrand_below(input int unsigned limit);
  return limit == 0 ? 0 : int'(vminrand_random() % limit);
endfunction

function automatic bit vminrand_chance(input int unsigned percent);
  return vminrand_random() % 100 < percent;
endfunction

// TEST SETTINGS
typedef struct {
  int unsigned     sweeps;
  int unsigned     repairs;     // records written before the first sweep
  int unsigned     weak_max;    // weak cells per memory at most
  int unsigned     en_rate;     // percent of memories in MEM_EN
  int unsigned     levels_max;
  bit              march_ss;    // March SS as well as March C-
  int unsigned     bg_max;      // backgrounds per run at most
  bit              delays;      // random regulator delays
  bit              figures;     // every memory, March C-, BUDGET 8, 4 levels
  longint unsigned cycles;      // longest sweep drawn, as the scheduler runs it
  int unsigned     abandons;    // 0 none, 1 half the sweeps from a deck of kinds, 2 each by chance
} vminrand_cfg_t;

typedef struct {
  int                 first;
  int                 last;
  int                 step;
  int                 timeout;
  int                 algo;
  int                 fast_col;
  int                 complement;
  int                 bg_mask;
  int                 budget;
  int                 levels;      // levels without an early end
  logic [NumMems-1:0] mem_en;
} vminrand_sweep_t;

// SPARES IN USE
// Records accepted by the bus, and the logical rows and bits they replace
typedef struct {
  bit en;
  int block;
  int addr;
} vminrand_spare_t;

vminrand_spare_t vminrand_loc_rows                 [     NumMems] [2];
vminrand_spare_t vminrand_loc_cols                 [     NumMems] [2];
vminrand_spare_t vminrand_glb_rows                 [NumTagGroups] [2];
vminrand_spare_t vminrand_com_cols                 [NumTagGroups] [2];
int              vminrand_rows_replaced            [     NumMems] [$];
int              vminrand_bits_replaced            [     NumMems] [$];

// Figures and reached cases
int unsigned     vminrand_count_records = 0;
int unsigned     vminrand_count_refused = 0;
int unsigned     vminrand_count_weak = 0;
int unsigned     vminrand_count_spare_row_weak = 0;
int unsigned     vminrand_count_slot_weak = 0;
int unsigned     vminrand_count_replaced_weak = 0;
int unsigned     vminrand_count_levels = 0;
int unsigned     vminrand_count_failed = 0;
int unsigned     vminrand_count_failed_first = 0;
int unsigned     vminrand_count_early = 0;
int unsigned     vminrand_overhead_max = 0;
longint unsigned vminrand_overhead_sum = 0;
int unsigned     vminrand_overhead_count = 0;
int unsigned     vminrand_run_beyond_max = 0;

// ARRAY ACTIVITY
// First and last cycle of array accesses in each level, counted from the
// rising request of the level.
bit              vminrand_watch = 1'b0;
int unsigned     vminrand_rise_base = 0;
longint unsigned vminrand_first_access             [           $];
longint unsigned vminrand_last_access              [           $];
longint unsigned vminrand_access_total = 0;
longint unsigned vminrand_end_cycle = 0;

always @(posedge clk) begin
  if (vminrand_watch) begin
    longint unsigned total;
    int              level;
    total = 0;
    for (int m = 0; m < tb_mems; m++) total += longint'(vminrand_dpi_access_count(m));
    level = reg_rise_cycles.size() - vminrand_rise_base - 1;
    if (total != vminrand_access_total && level >= 0) begin
      while (vminrand_first_access.size() <= level) begin
        vminrand_first_access.push_back(cycle);
        vminrand_last_access.push_back(cycle);
      end
      vminrand_last_access[level] = cycle;
    end
    vminrand_access_total = total;
    if (irq === 1'b1 && vminrand_end_cycle == 0) vminrand_end_cycle = cycle;
  end
end

// REPAIRS
function automatic abr_rep_kind_e vminrand_kind(input int kind);
  case (kind)
    0: return RepLocRow;
    1: return RepLocCol;
    2: return RepGlbRow;
    default: return RepComCol;
  endcase
endfunction

function automatic void vminrand_note_spare(input int kind, input int target, input int spare,
                                            input int block, input int addr);
  vminrand_spare_t entry;
  entry.en    = 1'b1;
  entry.block = block;
  entry.addr  = addr;
  case (kind)
    0: begin
      vminrand_loc_rows[target][spare] = entry;
      vminrand_rows_replaced[target].push_back(addr);
    end
    1: begin
      vminrand_loc_cols[target][spare] = entry;
      vminrand_bits_replaced[target].push_back(addr);
    end
    2: begin
      vminrand_glb_rows[target][spare] = entry;
      for (int b = 0; b < MemsPerGroup; b++)
      vminrand_rows_replaced[target*MemsPerGroup+b].push_back(addr);
    end
    default: begin
      vminrand_com_cols[target][spare] = entry;
      vminrand_bits_replaced[target*MemsPerGroup+block].push_back(addr);
    end
  endcase
endfunction

// Soft repair records over REP_WR, each told to the model. A few name a spare
// that is in use or absent, and the bus must refuse exactly those.
task automatic vminrand_repairs(input int unsigned count);
  for (int i = 0; i < count; i++) begin
    int kind, target, spare, block, addr, expected;
    logic [31:0] status;
    int          pick;
    pick  = vminrand_below(100);
    kind  = pick < 40 ? 0 : pick < 65 ? 1 : pick < 85 ? 2 : 3;
    spare = vminrand_below(2);
    block = vminrand_below(MemsPerGroup);
    if (kind < 2) begin
      target = vminrand_below(NumMems);
      // A tag bank has one local column
      if (kind == 1 && target < int'(NumTagMems) && !vminrand_chance(10)) spare = 0;
      addr = vminrand_below(kind == 0 ? mem_rows(target) : mem_bits(target));
    end else begin
      target = vminrand_chance(5) ? int'(NumTagGroups) + vminrand_below(4) :
          vminrand_below(NumTagGroups);
      addr = vminrand_below(kind == 2 ? mem_rows(0) : mem_bits(0));
    end
    expected = vminrand_dpi_spare(kind, target, spare, block, addr);
    repair_write_record(repair_rec(vminrand_kind(kind), target, spare, block, addr), status);
    vminrand_count_records++;
    if (tb_mismatch(status[1] != (expected != 0)))
      tb_error($sformatf(
               "vminrand: record kind %0d target %0d spare %0d block %0d addr %0d %s, the model %s",
               kind,
               target,
               spare,
               block,
               addr,
               status[1] ? "refused" : "accepted",
               expected != 0 ? "refuses it" : "accepts it"
               ));
    if (expected == 0) vminrand_note_spare(kind, target, spare, block, addr);
    else vminrand_count_refused++;
  end
endtask

// Every spare reads back as written, so no sweep wrote a repair register
task automatic vminrand_check_spares();
  for (int m = 0; m < tb_mems; m++) begin
    for (int s = 0; s < 2; s++) begin
      for (int kind = 0; kind < 2; kind++) begin
        vminrand_spare_t        want;
        logic            [31:0] status;
        if (kind == 1 && m < int'(NumTagMems) && s == 1) continue;
        want = kind == 0 ? vminrand_loc_rows[m][s] : vminrand_loc_cols[m][s];
        repair_query(repair_rec(vminrand_kind(kind), m, s, 0, 0), status);
        if (tb_mismatch(status[3] != want.en || (want.en && int'(status[24:16]) != want.addr)))
          tb_error($sformatf(
                   "vminrand: mem %0d %s %0d reads enable %0d addr %0d, expected %0d %0d",
                   m,
                   kind == 0 ? "local row" : "local column",
                   s,
                   status[3],
                   status[24:16],
                   want.en,
                   want.addr
                   ));
      end
    end
  end
  for (int g = 0; g < int'(NumTagGroups); g++) begin
    for (int s = 0; s < 2; s++) begin
      for (int kind = 2; kind < 4; kind++) begin
        vminrand_spare_t        want;
        logic            [31:0] status;
        want = kind == 2 ? vminrand_glb_rows[g][s] : vminrand_com_cols[g][s];
        repair_query(repair_rec(vminrand_kind(kind), g, s, 0, 0), status);
        if (tb_mismatch(
                status[3] != want.en ||
                (want.en && (int'(status[24:16]) != want.addr ||
                             (kind == 3 && int'(status[5:4]) != want.block)))
            ))
          tb_error($sformatf(
                   "vminrand: group %0d %s %0d reads enable %0d addr %0d, expected %0d %0d",
                   g,
                   kind == 2 ? "global row" : "common column",
                   s,
                   status[3],
                   status[24:16],
                   want.en,
                   want.addr
                   ));
      end
    end
  end
endtask

// WEAK CELLS
// Thresholds mostly fall among the levels of the sweep, a few above its first
// level or below its last. Positions: normal cells, unused or used spare rows
// and column slots, and normal rows and bits that a spare replaces.
function automatic void vminrand_weak_map(input vminrand_cfg_t cfg, input vminrand_sweep_t sweep,
                                          input bit early);
  tb_dpi_fault_clear(-1);
  for (int m = 0; m < tb_mems; m++) begin
    int count;
    count = vminrand_chance(35) ? 0 : 1 + vminrand_below(cfg.weak_max);
    for (int i = 0; i < count; i++) begin
      int row, col, bit_pos, threshold, place, low, high;
      row     = vminrand_below(mem_rows(m));
      col     = vminrand_below(ColMux);
      bit_pos = vminrand_below(mem_bits(m));
      place   = vminrand_below(100);
      if (place < 15) begin
        row = int'(mem_rows(m)) + vminrand_below(march_phys_rows(m) - int'(mem_rows(m)));
        vminrand_count_spare_row_weak++;
      end else if (place < 30) begin
        bit_pos = int'(mem_bits(m)) + vminrand_below(march_phys_bits(m) - int'(mem_bits(m)));
        vminrand_count_slot_weak++;
      end else if (place < 40 && vminrand_rows_replaced[m].size() != 0) begin
        row = vminrand_rows_replaced[m][vminrand_below(vminrand_rows_replaced[m].size())];
        vminrand_count_replaced_weak++;
      end else if (place < 50 && vminrand_bits_replaced[m].size() != 0) begin
        bit_pos = vminrand_bits_replaced[m][vminrand_below(vminrand_bits_replaced[m].size())];
        vminrand_count_replaced_weak++;
      end
      low       = sweep.last > 2 ? sweep.last - 2 : 0;
      high      = sweep.first + 2 > 64 ? 64 : sweep.first + 2;
      threshold = vminrand_chance(15) ? vminrand_below(65) : low + vminrand_below(high - low + 1);
      if (vminrand_dpi_fault_weak(m, row, col, bit_pos, threshold, vminrand_below(2)) != 0)
        tb_error($sformatf("vminrand: weak cell mem %0d row %0d bit %0d refused", m, row, bit_pos));
      vminrand_count_weak++;
    end

    // For an early end, every memory of the sweep gets a weak normal cell,
    // in a row and bit no spare replaces, that fails before the last level
    if (early && sweep.mem_en[m]) begin
      int row, bit_pos, threshold;
      do row = vminrand_below(mem_rows(m)); while (row inside {vminrand_rows_replaced[m]});
      do bit_pos = vminrand_below(mem_bits(m)); while (bit_pos inside {vminrand_bits_replaced[m]});
      threshold = sweep.first - sweep.step * (sweep.levels - 2) + 1;
      threshold += vminrand_below(sweep.first + 2 - threshold);
      void'(vminrand_dpi_fault_weak(
          m, row, vminrand_below(ColMux), bit_pos, threshold, vminrand_below(2)
      ));
    end
  end
endfunction

// SETTINGS
function automatic int vminrand_clog2(input longint unsigned value);
  int bits;
  bits = 0;
  while ((longint'(1) << bits) < value) bits++;
  return bits;
endfunction

function automatic vminrand_sweep_t vminrand_draw(input vminrand_cfg_t cfg, input bit early,
                                                  output int levels);
  vminrand_sweep_t sweep;
  int lowest, slowest;
  levels     = cfg.figures ? 4 : 1 + vminrand_below(cfg.levels_max);
  sweep.step = 1 + vminrand_below(cfg.figures ? 4 : 12);
  if (early && levels < 3) levels = 3;
  while (sweep.step * (levels - 1) > 63) sweep.step--;
  sweep.levels = levels;
  sweep.first = sweep.step * (levels - 1) + vminrand_below(64 - sweep.step * (levels - 1));
  lowest = sweep.first - sweep.step * (levels - 1);
  // A last level below the lowest visited one, or level 0 with a borrow
  sweep.last = lowest - vminrand_below((sweep.step - 1 < lowest ? sweep.step - 1 : lowest) + 1);
  sweep.algo = cfg.march_ss && vminrand_chance(40) ? 1 : 0;
  sweep.fast_col = cfg.figures ? 0 : vminrand_below(2);
  sweep.complement = cfg.figures ? 0 : vminrand_below(2);
  sweep.bg_mask = 0;
  while (sweep.bg_mask == 0 || $countones(
      sweep.bg_mask
  ) > cfg.bg_max)
  sweep.bg_mask = cfg.figures ? 1 : vminrand_below(16);
  sweep.budget = cfg.figures ? 8 : 1 + vminrand_below(12);
  sweep.mem_en = '0;
  while (sweep.mem_en == '0)
  for (int m = 0; m < tb_mems; m++) sweep.mem_en[m] = cfg.figures || vminrand_chance(cfg.en_rate);

  // Regulator delays, and a time-out that the slowest of them never reaches
  reg_defaults();
  if (cfg.delays) begin
    reg_settle = 3 + vminrand_below(300);
    reg_leave  = vminrand_below(reg_settle < 10 ? reg_settle + 1 : 11);
    reg_return = 1 + vminrand_below(120);
  end
  slowest = reg_settle > reg_return ? reg_settle : reg_return;
  if (slowest < int'(RegNominalWait)) slowest = RegNominalWait;
  sweep.timeout = vminrand_clog2(longint'(slowest + 16)) + (cfg.figures ? 0 : vminrand_below(3));
  if (sweep.timeout < 5) sweep.timeout = 5;
  return sweep;
endfunction

// March operations of one logical-space run of a memory, from the built-in
// programs: 10 per word for March C- and 22 for March SS, per background
function automatic longint unsigned vminrand_run_ops(input int mem, input vminrand_sweep_t sweep);
  return longint'(mem_words(mem)) * (sweep.algo == 1 ? 22 : 10) * $countones(sweep.bg_mask);
endfunction

// Shortest level run by the scheduler's rule with no launch cost: groups in
// ascending order, each launched when a lane is free and min(memories,
// BUDGET) fits in what the budget leaves, in passes of at most BUDGET
function automatic longint unsigned vminrand_ideal_run(input vminrand_sweep_t sweep,
                                                       input logic [NumMems-1:0] mems);
  longint unsigned lane_end [TbLanes];
  int              lane_size[TbLanes];
  longint unsigned now, finish;
  foreach (lane_end[l]) begin
    lane_end[l]  = 0;
    lane_size[l] = 0;
  end
  now    = 0;
  finish = 0;
  for (int g = 0; g < int'(NumGroups); g++) begin
    int count, size, passes, lane;
    count = $countones(mems[g*MemsPerGroup+:MemsPerGroup]);
    if (count == 0) continue;
    size   = count < sweep.budget ? count : sweep.budget;
    passes = (count + sweep.budget - 1) / sweep.budget;
    forever begin
      int              used;
      longint unsigned next;
      used = 0;
      lane = -1;
      next = '1;
      foreach (lane_end[l]) begin
        if (lane_size[l] != 0 && lane_end[l] <= now) lane_size[l] = 0;
        used += lane_size[l];
        if (lane_size[l] == 0 && lane < 0) lane = l;
        if (lane_size[l] != 0 && lane_end[l] < next) next = lane_end[l];
      end
      if (lane >= 0 && used + size <= sweep.budget) break;
      now = next;
    end
    lane_size[lane] = size;
    lane_end[lane]  = now + longint'(passes) * vminrand_run_ops(g * MemsPerGroup, sweep);
    if (lane_end[lane] > finish) finish = lane_end[lane];
  end
  return finish;
endfunction

// Cycles of a sweep with every level run on every memory of MEM_EN
function automatic longint unsigned vminrand_cost(input vminrand_sweep_t sweep, input int levels);
  int launches;
  launches = 0;
  for (int g = 0; g < int'(NumGroups); g++)
  launches += ($countones(
      sweep.mem_en[g*MemsPerGroup+:MemsPerGroup]
  ) + sweep.budget - 1) / sweep.budget;
  return longint'(levels) * (vminrand_ideal_run(
      sweep, sweep.mem_en
  ) + longint'(launches) * VminrandLaunchEstimate + reg_settle + reg_return +
      VminrandOverheadBound);
endfunction

// First and last March operation of a level's run, in cycles from its start,
// by the scheduler's rule and the group launch figures of the specification,
// with the analysis of every group taking the given cycles. Groups are
// decided in ascending order, one per cycle, and a group without memories of
// the run takes its cycle too.
function automatic void vminrand_spec_run(
    input vminrand_sweep_t sweep, input logic [NumMems-1:0] mems,
    input int unsigned analysis_cycles, output longint unsigned first_op,
    output longint unsigned last_op);
  longint unsigned free_at  [TbLanes];
  int              size_of  [TbLanes];
  longint unsigned decide;
  bit              launched;
  foreach (free_at[l]) begin
    free_at[l] = 0;
    size_of[l] = 0;
  end
  decide   = VminrandStartToDecision;
  launched = 1'b0;
  first_op = 0;
  last_op  = 0;
  for (int g = 0; g < int'(NumGroups); g++) begin
    int count, size, passes, lane;
    longint unsigned ops, op;
    count = $countones(mems[g*MemsPerGroup+:MemsPerGroup]);
    if (count == 0) begin
      decide++;
      continue;
    end
    size   = count < sweep.budget ? count : sweep.budget;
    passes = (count + size - 1) / size;
    // First cycle with a free lane and room in the budget
    forever begin
      int              used;
      longint unsigned next;
      used = 0;
      lane = -1;
      next = '1;
      foreach (free_at[l]) begin
        if (free_at[l] > decide) begin
          used += size_of[l];
          if (free_at[l] < next) next = free_at[l];
        end else if (lane < 0) begin
          lane = l;
        end
      end
      if (lane >= 0 && used + size <= sweep.budget) break;
      decide = next;
    end
    ops = vminrand_run_ops(g * MemsPerGroup, sweep);
    op  = decide + VminrandDecisionToOp;
    if (!launched) first_op = op;
    launched = 1'b1;
    op += longint'(passes) * ops + longint'(passes - 1) * (VminrandPassToPass - 1) - 1;
    if (op > last_op) last_op = op;
    free_at[lane] = op + VminrandOpToFinish + analysis_cycles + VminrandFinishToFree;
    size_of[lane] = size;
    decide++;
  end
endfunction

// A sweep over the test's cycle budget loses whole groups of MEM_EN, tag
// groups first, and is drawn again when one group alone is still over it
function automatic vminrand_sweep_t vminrand_settings(input vminrand_cfg_t cfg, input bit early);
  vminrand_sweep_t sweep;
  for (int tries = 0; tries < 1000; tries++) begin
    int levels;
    sweep = vminrand_draw(cfg, early, levels);
    if (cfg.figures) break;
    while (vminrand_cost(
        sweep, levels
    ) > cfg.cycles) begin
      int groups[$], tags[$], pick;
      for (int g = 0; g < int'(NumGroups); g++) begin
        if (sweep.mem_en[g*MemsPerGroup+:MemsPerGroup] == '0) continue;
        groups.push_back(g);
        if (g < int'(NumTagGroups)) tags.push_back(g);
      end
      if (groups.size() < 2) break;
      pick = tags.size() != 0 ? tags[vminrand_below(tags.size())] :
          groups[vminrand_below(groups.size())];
      sweep.mem_en[pick*MemsPerGroup+:MemsPerGroup] = '0;
    end
    if (vminrand_cost(sweep, levels) <= cfg.cycles) break;
  end
  return sweep;
endfunction

// ONE SWEEP
task automatic vminrand_sweep(input vminrand_cfg_t cfg, input vminrand_sweep_t sweep,
                              input int unsigned index);
  logic [31:0] data, ctrl;
  logic [NumMems-1:0] done, fail, want_done, want_fail;
  int outcome, count, level_count, last_level, levels_seen, acks_seen;
  int unsigned rise_base, ack_base, fall_base, nominal_base, level_base;
  longint unsigned start_cycle, limit, waited, wait_start, run_bound, ideal_total;
  longint unsigned ideal_runs    [$];
  int unsigned     level_analysis[$];
  longint unsigned spec_runs     [$];
  int unsigned     falls_seen;
  string           what;
  what = $sformatf(
      "vminrand sweep %0d (%0d/%0d/%0d, algo %0d, bg %0h, budget %0d)",
      index,
      sweep.first,
      sweep.last,
      sweep.step,
      sweep.algo,
      sweep.bg_mask,
      sweep.budget
  );

  // Prediction
  outcome = vminrand_dpi_sweep(
      sweep.mem_en,
      sweep.first,
      sweep.last,
      sweep.step,
      sweep.algo,
      sweep.fast_col,
      sweep.complement,
      sweep.bg_mask,
      -1,
      0
  );
  count = vminrand_dpi_count();
  level_count = vminrand_dpi_level_count();
  last_level = vminrand_dpi_last_level();
  vminrand_dpi_summary(want_done, want_fail);
  if (outcome != int'(VminrandOutcomeDone))
    tb_error($sformatf("%s: model outcome %0d", what, outcome));
  $display("%s: %0d levels from %0d, %0d memories, settle %0d return %0d", what, level_count,
           sweep.first, $countones(sweep.mem_en), reg_settle, reg_return);

  // Run settings and the start
  quiesce(1'b1);
  run_setup(ModeTest, 1, sweep.budget, abr_algo_e'(sweep.algo), sweep.mem_en,
            (32'(sweep.bg_mask) << 4) | (32'(sweep.complement) << 1) | 32'(sweep.fast_col));
  reg_write(RegIrqStatus, 32'hFFFF_FFFF);
  reg_write(RegIrqEnable, 32'h1 << VminrandIrqVmin);
  waited = 0;
  do begin
    reg_read(abr_reg_pkg::VminStatusAddr, data);
    waited++;
  end while (!data[abr_reg_pkg::VminStatusNominalLsb] && waited < 1000);
  if (tb_mismatch(!data[abr_reg_pkg::VminStatusNominalLsb]))
    tb_error($sformatf("%s: supply never nominal", what));

  rise_base          = reg_rise_cycles.size();
  ack_base           = reg_ack_cycles.size();
  fall_base          = reg_fall_cycles.size();
  nominal_base       = reg_nominal_cycles.size();
  level_base         = reg_levels.size();
  vminrand_rise_base = rise_base;
  vminrand_first_access.delete();
  vminrand_last_access.delete();
  vminrand_end_cycle = 0;
  vminrand_watch = 1'b1;
  ctrl = (32'h1 << abr_reg_pkg::VminCtrlStartLsb) |
      (32'(sweep.timeout) << abr_reg_pkg::VminCtrlTimeoutLsb) |
      (32'(sweep.step) << abr_reg_pkg::VminCtrlStepLsb) |
      (32'(sweep.last) << abr_reg_pkg::VminCtrlLastLsb) | 32'(sweep.first);
  reg_write(abr_reg_pkg::VminCtrlAddr, ctrl);
  start_cycle = apb_rsp_cycle;
  reg_read(abr_reg_pkg::VminStatusAddr, data);
  tb_check(data[abr_reg_pkg::VminStatusBusyLsb] === 1'b1, $sformatf(
           "%s: VMIN_STATUS.BUSY low after the start", what));
  reg_expect(RegStatus, 32'h1, 32'h1, $sformatf("%s: STATUS.BUSY during the sweep", what));

  // End of the sweep
  ideal_total = 0;
  for (int i = 0; i < level_count; i++) begin
    bit [NumMems-1:0] mems;
    vminrand_dpi_run_set(i, mems);
    ideal_runs.push_back(vminrand_ideal_run(sweep, mems));
    ideal_total += ideal_runs[i];
  end
  limit = 4 * (ideal_total + longint'(level_count) * (reg_settle + reg_return + 2000)) + 20_000;
  if (watchdog_limit < cycle + 2 * limit) watchdog_limit = cycle + 2 * limit;
  // ANALYSIS_CYCLES of each level is read as its request falls: the run has
  // ended by then, and the next run clears the register at least the nominal
  // wait later.
  wait_start = cycle;
  falls_seen = reg_fall_cycles.size();
  forever begin
    for (int c = 0; c < 200 && reg_fall_cycles.size() == falls_seen; c++) tb_idle(1);
    if (reg_fall_cycles.size() != falls_seen) begin
      falls_seen = reg_fall_cycles.size();
      reg_read(abr_reg_pkg::AnalysisCyclesAddr, data);
      level_analysis.push_back(data[15:0]);
    end
    reg_read(RegIrqStatus, data);
    if (data[VminrandIrqVmin]) break;
    if (cycle - wait_start > limit) begin
      tb_error($sformatf("%s: IRQ_STATUS.VMIN_DONE not set within %0d cycles", what, limit));
      break;
    end
  end
  // The read can see VMIN_DONE in the cycle irq_o rises, and the watch samples
  // irq_o at the next edge, so it stays armed for two more edges
  tb_idle(2);
  vminrand_watch = 1'b0;
  reg_wait_nominal();

  // Status and log against the model
  reg_read(abr_reg_pkg::VminStatusAddr, data);
  tb_check(data[abr_reg_pkg::VminStatusBusyLsb] === 1'b0, $sformatf("%s: BUSY after the end", what
           ));
  tb_check(data[abr_reg_pkg::VminStatusStepLsb+:abr_reg_pkg::VminStatusStepWidth] == 0, $sformatf(
           "%s: STEP %0d after the end", what, data[6:4]));
  tb_check(
      int'(data[abr_reg_pkg::VminStatusOutcomeLsb+:abr_reg_pkg::VminStatusOutcomeWidth]) == outcome,
      $sformatf("%s: OUTCOME %0d, expected %0d", what, data[10:8], outcome));
  tb_check(int'(data[abr_reg_pkg::VminStatusCountLsb+:abr_reg_pkg::VminStatusCountWidth]) == count,
           $sformatf("%s: COUNT %0d, expected %0d", what, data[30:24], count));
  tb_check(
      int'(data[abr_reg_pkg::VminStatusLevelLsb+:abr_reg_pkg::VminStatusLevelWidth]) == last_level,
      $sformatf("%s: LEVEL %0d, expected %0d", what, data[21:16], last_level));
  reg_expect(RegStatus, 32'h0, 32'h1, $sformatf("%s: STATUS.BUSY after the sweep", what));

  levels_seen = reg_levels.size() - level_base;
  tb_check(levels_seen == level_count, $sformatf(
           "%s: %0d levels requested, expected %0d", what, levels_seen, level_count));
  for (int i = 0; i < levels_seen && i < level_count; i++)
    tb_check(reg_levels[level_base+i] == vminrand_dpi_levels(i), $sformatf(
             "%s: level %0d requested as %0d, expected %0d",
             what,
             i,
             reg_levels[level_base+i],
             vminrand_dpi_levels(
                 i
             )
             ));

  for (int m = 0; m < tb_mems; m++) begin
    int state, level;
    abr_mem_info_t info;
    vminrand_dpi_entry(m, state, level);
    if (state == 2) vminrand_count_failed++;
    if (state == 3) vminrand_count_failed_first++;
    reg_write(RegMemSel, 32'(m));
    reg_read(abr_reg_pkg::VminLogAddr, data);
    if (tb_mismatch(int'(data[1:0]) != state || int'(data[13:8]) != level))
      tb_error($sformatf(
               "%s: VMIN_LOG of mem %0d is state %0d level %0d, expected %0d %0d",
               what,
               m,
               data[1:0],
               data[13:8],
               state,
               level
               ));
    reg_read(RegMemStatus, data);
    if (tb_mismatch(int'(data[2:0]) != vminrand_dpi_mem_status(m)))
      tb_error($sformatf(
               "%s: MEM_STATUS of mem %0d is %0d after the last level, expected %0d",
               what,
               m,
               data[2:0],
               vminrand_dpi_mem_status(
                   m
               )
               ));
  end
  run_summary(done, fail);
  tb_check(done == want_done, $sformatf("%s: DONE %012h, expected %012h", what, done, want_done));
  tb_check(fail == want_fail, $sformatf("%s: FAIL %012h, expected %012h", what, fail, want_fail));
  vminrand_count_levels += level_count;
  if (level_count < int'(($unsigned(sweep.first - sweep.last)) / sweep.step) + 1)
    vminrand_count_early++;

  // Cycles of each level beyond the regulator and the March run: from the
  // acknowledge to the first array access, from the last access to the
  // falling request, and from the return to nominal to the next request
  acks_seen = reg_ack_cycles.size() - ack_base;
  if (tb_mismatch(
          acks_seen != level_count || reg_fall_cycles.size() - fall_base != level_count ||
          reg_nominal_cycles.size() - nominal_base != level_count ||
          vminrand_first_access.size() != level_count || level_analysis.size() != level_count
      )) begin
    tb_error($sformatf(
             "%s: %0d acknowledges, %0d falls, %0d returns, %0d runs and %0d analysis figures seen for %0d levels",
             what,
             acks_seen,
             reg_fall_cycles.size() - fall_base,
             reg_nominal_cycles.size() - nominal_base,
             vminrand_first_access.size(),
             level_analysis.size(),
             level_count
             ));
  end else begin
    for (int i = 0; i < level_count; i++) begin
      longint unsigned to_run, to_fall, to_rise, run, back, overhead, bound;
      longint unsigned first_op, last_op, spec_run, spec_least;
      bit    [NumMems-1:0] mems;
      string               after;
      // The run against the specification's launch figures, with the longest
      // analysis of the level for every group and with none
      vminrand_dpi_run_set(i, mems);
      vminrand_spec_run(sweep, mems, level_analysis[i], first_op, last_op);
      spec_run = last_op - first_op + 1;
      vminrand_spec_run(sweep, mems, 0, first_op, last_op);
      spec_least = last_op - first_op + 1;
      spec_runs.push_back(spec_run);
      after = i + 1 < level_count ? "nominal to next request" : "nominal to the end";
      to_run = vminrand_first_access[i] - reg_ack_cycles[ack_base+i];
      to_fall = reg_fall_cycles[fall_base+i] - vminrand_last_access[i] - 1;
      run = vminrand_last_access[i] - vminrand_first_access[i] + 1;
      back = reg_nominal_cycles[nominal_base+i] - reg_fall_cycles[fall_base+i];
      to_rise = i + 1 < level_count ? reg_rise_cycles[rise_base+i+1] -
          reg_nominal_cycles[nominal_base+i] : vminrand_end_cycle - reg_nominal_cycles[nominal_base+i];
      tb_info($sformatf(
              "%s: level %0d acknowledge to run %0d, run %0d (March %0d, specification %0d to %0d with analysis %0d), run to fall %0d, %s %0d",
              what,
              i,
              to_run,
              run,
              ideal_runs[i],
              spec_least,
              spec_run,
              level_analysis[i],
              to_fall,
              after,
              to_rise
              ));
      if (run - ideal_runs[i] > vminrand_run_beyond_max)
        vminrand_run_beyond_max = int'(run - ideal_runs[i]);
      if (run > spec_run || run < spec_least)
        tb_error($sformatf(
                 "%s: level %0d run takes %0d cycles, the launch figures give %0d to %0d (analysis %0d)",
                 what,
                 i,
                 run,
                 spec_least,
                 spec_run,
                 level_analysis[i]
                 ));
      if (i + 1 == level_count) continue;
      overhead = to_run + to_fall + to_rise;
      bound    = VminrandOverheadBound + (back < RegNominalWait ? RegNominalWait - back : 0);
      if (overhead > bound)
        tb_error($sformatf(
                 "%s: level %0d spends %0d cycles beyond the regulator and its run, bound %0d",
                 what,
                 i,
                 overhead,
                 bound
                 ));
      if (overhead > vminrand_overhead_max) vminrand_overhead_max = int'(overhead);
      vminrand_overhead_sum += overhead;
      vminrand_overhead_count++;
    end
  end

  // Length of the whole sweep, from the start write to the interrupt
  run_bound = VminrandOverheadBound;
  for (int i = 0; i < spec_runs.size(); i++)
    run_bound += spec_runs[i] + reg_settle + reg_return + VminrandOverheadBound + RegNominalWait;
  if (cfg.figures) begin
    $display("FIGURE vmin_sweep_cycles_%0d_levels %0d", level_count,
             vminrand_end_cycle - start_cycle);
    $display("vminrand: the sweep's bound is %0d cycles, its runs' March operations %0d",
             run_bound, ideal_total);
  end
  if (vminrand_end_cycle == 0 || vminrand_end_cycle - start_cycle > run_bound)
    tb_error($sformatf(
             "%s: the sweep took %0d cycles, bound %0d",
             what,
             vminrand_end_cycle - start_cycle,
             run_bound
             ));
  reg_write(RegIrqStatus, 32'hFFFF_FFFF);
  reg_write(RegIrqEnable, 32'h0);
endtask

// ABANDONED SWEEPS
// One event per sweep, placed by the regulator's stamps and the array
// activity of the level, and the expected commits taken from the
// specification's table for the step it hit.
typedef enum int {
  AbandonStopRise,
  AbandonStopRun,
  AbandonStopCommit,
  AbandonStopReturn,
  AbandonDropRun,
  AbandonDropCommit,
  AbandonNoAck,
  AbandonHeld,
  AbandonKinds
} vminrand_abandon_e;

// Where the DONE and FAIL summaries come from after the sweep
typedef enum int {
  SummaryCommitted,  // run of the last committed level, from the model
  SummaryBefore,     // no run in the sweep, as before its start
  SummaryStopped     // whole groups of the stopped level run
} vminrand_summary_e;

localparam int VminrandStopped = 2;
localparam int VminrandTimeout = 3;
localparam int VminrandLost = 4;
// An event this close to the falling request may meet the commit itself
localparam int unsigned VminrandCommitMargin = 6;
// Cycles from the supply becoming nominal to VMIN_STATUS.NOMINAL read high
localparam int unsigned VminrandNominalSlack = 8;

int unsigned       vminrand_abandon_seen        [AbandonKinds];
int unsigned       vminrand_count_abandoned = 0;
int unsigned       vminrand_count_missed = 0;
int unsigned       vminrand_count_boundary = 0;
int unsigned       vminrand_count_after = 0;
vminrand_abandon_e vminrand_deck                [           $];

function automatic vminrand_abandon_e vminrand_deal();
  if (vminrand_deck.size() == 0) begin
    for (int k = 0; k < int'(AbandonKinds); k++) vminrand_deck.push_back(vminrand_abandon_e'(k));
    for (int i = vminrand_deck.size() - 1; i > 0; i--) begin
      int                j;
      vminrand_abandon_e held;
      j                = vminrand_below(i + 1);
      held             = vminrand_deck[i];
      vminrand_deck[i] = vminrand_deck[j];
      vminrand_deck[j] = held;
    end
  end
  return vminrand_deck.pop_front();
endfunction

// Regulator delays that leave room for the event, and a time-out that still
// covers every level the event does not hit
function automatic void vminrand_abandon_regulator(input vminrand_abandon_e kind,
                                                   inout vminrand_sweep_t sweep);
  int slowest, exponent;
  if (kind == AbandonStopRise && reg_settle < 80) begin
    reg_settle = 80 + vminrand_below(200);
    reg_leave  = vminrand_below(11);
  end
  if (kind == AbandonHeld) begin
    reg_settle = 3 + vminrand_below(40);
    reg_leave  = vminrand_below(reg_settle < 10 ? reg_settle + 1 : 11);
    reg_return = 1 + vminrand_below(40);
  end
  slowest = reg_settle > reg_return ? reg_settle : reg_return;
  if (slowest < int'(RegNominalWait)) slowest = RegNominalWait;
  exponent = vminrand_clog2(longint'(slowest + 16));
  if (exponent < 5) exponent = 5;
  if (kind == AbandonHeld) sweep.timeout = exponent + vminrand_below(2);
  else if (sweep.timeout < exponent) sweep.timeout = exponent;
endfunction

task automatic vminrand_stop(input string what, output longint unsigned at);
  bit err;
  apb_write(RegCmd, 32'h2, err);
  at = apb_rsp_cycle;
  tb_check(!err, $sformatf("%s: CMD.STOP refused", what));
endtask

task automatic vminrand_expect_step(input int step, input string what);
  logic [31:0] data;
  reg_read(abr_reg_pkg::VminStatusAddr, data);
  tb_check(int'(data[abr_reg_pkg::VminStatusStepLsb+:abr_reg_pkg::VminStatusStepWidth]) == step,
           $sformatf(
           "%s: VMIN_STATUS.STEP %0d before the event, %0d expected",
           what,
           data[abr_reg_pkg::VminStatusStepLsb+:abr_reg_pkg::VminStatusStepWidth],
           step
           ));
endtask

// VMIN_STATUS.NOMINAL from the sweep's end until it reads high. It must not
// read high before the synchronized acknowledge is low and the 19-cycle
// wait has passed, and must follow soon after both.
task automatic vminrand_check_nominal(input string what);
  logic [31:0] data;
  longint unsigned first_poll, first_high, lower;
  int unsigned polls;
  first_poll = 0;
  first_high = 0;
  polls      = 0;
  while (first_high == 0 && polls < 20_000) begin
    reg_read(abr_reg_pkg::VminStatusAddr, data);
    if (first_poll == 0) first_poll = apb_rsp_cycle;
    if (data[abr_reg_pkg::VminStatusNominalLsb]) first_high = apb_rsp_cycle;
    polls++;
  end
  reg_wait_nominal();
  if (tb_mismatch(first_high == 0)) begin
    tb_error($sformatf("%s: VMIN_STATUS.NOMINAL never read high", what));
    return;
  end
  lower = reg_nominal_cycle + RegSyncDepth + 1;
  if (reg_fall_cycle + RegNominalWait > lower) lower = reg_fall_cycle + RegNominalWait;
  tb_check(first_high >= lower, $sformatf(
           "%s: VMIN_STATUS.NOMINAL read high in cycle %0d, the acknowledge fell at %0d and the request at %0d",
           what,
           first_high,
           reg_nominal_cycle,
           reg_fall_cycle
           ));
  tb_check(first_high <= lower + VminrandNominalSlack || first_high == first_poll, $sformatf(
           "%s: VMIN_STATUS.NOMINAL read high in cycle %0d, the supply was nominal from %0d",
           what,
           first_high,
           lower
           ));
endtask

// DONE, FAIL and MEM_STATUS after a run stopped at level index level: only
// whole groups of the run's memories finished, each with its verdict at the
// level, and with mid_run at least one group did not
task automatic vminrand_check_stopped_run(input logic [NumMems-1:0] run_set,
                                          input logic [NumMems-1:0] level_fail, input bit mid_run,
                                          input string what);
  logic [NumMems-1:0] done, fail;
  run_summary(done, fail);
  tb_check((done & ~run_set) == '0, $sformatf(
           "%s: DONE %012h outside the level's memories %012h", what, done, run_set));
  for (int g = 0; g < int'(NumGroups); g++) begin
    logic [MemsPerGroup-1:0] part;
    part = done[g*MemsPerGroup+:MemsPerGroup];
    tb_check(part == '0 || part == run_set[g*MemsPerGroup+:MemsPerGroup], $sformatf(
             "%s: group %0d partly done (%0h of %0h)",
             what,
             g,
             part,
             run_set[g*MemsPerGroup+:MemsPerGroup]
             ));
  end
  tb_check(
      fail == (done & level_fail), $sformatf(
      "%s: FAIL %012h, DONE %012h with the level's failures %012h", what, fail, done, level_fail));
  if (mid_run)
    tb_check(done != run_set, $sformatf(
             "%s: every group of the stopped run done (%012h)", what, done));
  for (int m = 0; m < tb_mems; m++) begin
    logic [31:0] data;
    int          want;
    want = !done[m] ? 0 : level_fail[m] ? 5 : 1;
    reg_write(RegMemSel, 32'(m));
    reg_read(RegMemStatus, data);
    if (tb_mismatch(int'(data[2:0]) != want))
      tb_error($sformatf(
               "%s: MEM_STATUS of mem %0d is %0d after the stopped run, expected %0d",
               what,
               m,
               data[2:0],
               want
               ));
  end
endtask

task automatic vminrand_abandon_sweep(input vminrand_cfg_t cfg, input vminrand_sweep_t sweep_in,
                                      input int unsigned index, input vminrand_abandon_e kind_in);
  vminrand_sweep_t   sweep;
  vminrand_abandon_e kind;
  vminrand_summary_e summary;
  logic [31:0] data, status_before;
  logic [NumMems-1:0] done_before, fail_before, run_set, level_fail, done, fail;
  int mem_status_before[NumMems];
  int natural, level, commits, abandon, outcome, requests, requested, drop_after;
  int candidates[$];
  int unsigned rise_base, ack_base, fall_base, level_base, nominal_mark;
  longint unsigned limit, deadline, event_cycle, drop_cycle, ideal;
  bit missed, boundary, mid_run, repeat_span;
  int alt_commits, alt_abandon, alt_requests;
  string what;
  sweep = sweep_in;
  kind  = kind_in;
  vminrand_abandon_regulator(kind, sweep);

  // Natural sweep, then the level of the event
  natural = 0;
  if (vminrand_dpi_sweep(
          sweep.mem_en,
          sweep.first,
          sweep.last,
          sweep.step,
          sweep.algo,
          sweep.fast_col,
          sweep.complement,
          sweep.bg_mask,
          -1,
          0
      ) == int'(VminrandOutcomeDone))
    natural = vminrand_dpi_level_count();
  if (natural == 0) begin
    tb_error($sformatf("vminrand sweep %0d: the model predicts no level", index));
    return;
  end
  level       = vminrand_below(natural);

  // A drop at the commit is placed from the previous level's run of the same
  // memories where there is one, else after the level's array accesses stop
  repeat_span = 1'b0;
  if (kind inside {AbandonStopCommit, AbandonDropCommit}) begin
    for (int i = 1; i < natural; i++) begin
      logic [NumMems-1:0] previous, current;
      vminrand_dpi_run_set(i - 1, previous);
      vminrand_dpi_run_set(i, current);
      if (previous == current) candidates.push_back(i);
    end
    if (candidates.size() != 0) begin
      level       = candidates[vminrand_below(candidates.size())];
      repeat_span = 1'b1;
    end
  end
  vminrand_dpi_run_set(level, run_set);
  ideal = vminrand_ideal_run(sweep, run_set);
  what = $sformatf(
      "vminrand sweep %0d (%0d/%0d/%0d, timeout %0d, %s at level %0d of %0d)",
      index,
      sweep.first,
      sweep.last,
      sweep.step,
      sweep.timeout,
      kind.name(),
      level,
      natural
  );
  $display("%s: %0d memories, settle %0d return %0d", what, $countones(sweep.mem_en), reg_settle,
           reg_return);

  // Run settings, and the summaries a sweep without a run leaves
  quiesce(1'b1);
  run_setup(ModeTest, 1, sweep.budget, abr_algo_e'(sweep.algo), sweep.mem_en,
            (32'(sweep.bg_mask) << 4) | (32'(sweep.complement) << 1) | 32'(sweep.fast_col));
  if (level == 0 && kind inside {AbandonStopRise, AbandonNoAck}) begin
    run_summary(done_before, fail_before);
    reg_read(RegStatus, status_before);
    for (int m = 0; m < tb_mems; m++) begin
      reg_write(RegMemSel, 32'(m));
      reg_read(RegMemStatus, data);
      mem_status_before[m] = int'(data[2:0]);
    end
  end
  reg_write(RegIrqStatus, 32'hFFFF_FFFF);
  reg_write(RegIrqEnable, 32'h1 << VminrandIrqVmin);
  reg_expect(abr_reg_pkg::VminStatusAddr, 32'h2, 32'h3, $sformatf(
             "%s: VMIN_STATUS.NOMINAL before the start", what));

  // Start
  rise_base          = reg_rise_cycles.size();
  ack_base           = reg_ack_cycles.size();
  fall_base          = reg_fall_cycles.size();
  level_base         = reg_levels.size();
  vminrand_rise_base = rise_base;
  vminrand_first_access.delete();
  vminrand_last_access.delete();
  vminrand_end_cycle = 0;
  vminrand_watch     = 1'b1;
  if (kind == AbandonNoAck && level == 0) reg_no_ack = 1'b1;
  reg_write(abr_reg_pkg::VminCtrlAddr,
            (32'h1 << abr_reg_pkg::VminCtrlStartLsb) |
                (32'(sweep.timeout) << abr_reg_pkg::VminCtrlTimeoutLsb) |
                (32'(sweep.step) << abr_reg_pkg::VminCtrlStepLsb) |
                (32'(sweep.last) << abr_reg_pkg::VminCtrlLastLsb) | 32'(sweep.first));
  limit = 4 * longint'(level + 1) *
      (vminrand_ideal_run(sweep, sweep.mem_en) + reg_settle + reg_return + 2000) +
      4 * (longint'(1) << sweep.timeout) + 20_000;
  if (kind inside {AbandonStopCommit, AbandonDropCommit})
    limit += 4 * longint'(natural) * (vminrand_ideal_run(sweep, sweep.mem_en) + reg_settle + 2000);
  deadline = cycle + limit;
  if (watchdog_limit < cycle + 2 * limit) watchdog_limit = cycle + 2 * limit;

  // EVENT
  event_cycle  = 0;
  drop_cycle   = 0;
  drop_after   = -1;
  nominal_mark = 0;
  case (kind)
    AbandonStopRise: begin
      while (reg_rise_cycles.size() <= rise_base + level && cycle < deadline) @(posedge clk);
      vminrand_expect_step(1, what);
      tb_idle(vminrand_below(reg_settle - 40));
      vminrand_stop(what, event_cycle);
      tb_check(reg_ack_cycles.size() == ack_base + level, $sformatf(
               "%s: the acknowledge rose before the stop", what));
    end
    AbandonStopRun, AbandonStopCommit, AbandonDropRun, AbandonDropCommit: begin
      while (vminrand_first_access.size() <= level && cycle < deadline) @(posedge clk);
      if (kind == AbandonStopCommit) begin
        longint unsigned stop_at;
        if (repeat_span) begin
          stop_at = vminrand_first_access[level] + reg_fall_cycles[fall_base+level-1] -
              vminrand_first_access[level-1] - 3 - vminrand_below(12);
        end else begin
          while (cycle < vminrand_last_access[level] + 4 && cycle < deadline) @(posedge clk);
          stop_at = cycle + vminrand_below(40);
        end
        // The access phase ends about two cycles after the write is issued
        while (cycle + 2 < stop_at && cycle < deadline) @(posedge clk);
        vminrand_stop(what, event_cycle);
      end else if (kind == AbandonStopRun) begin
        vminrand_expect_step(2, what);
        tb_idle(vminrand_below(int'(ideal / 2)));
        vminrand_stop(what, event_cycle);
      end else if (kind == AbandonDropRun) begin
        drop_after = int'(cycle - reg_ack_cycles[ack_base+level]) + 1 +
            vminrand_below(int'(ideal / 2));
        nominal_mark = reg_nominal_cycles.size();
        reg_drop_after = drop_after;
      end else if (repeat_span) begin
        longint unsigned span, drop_at;
        span           = reg_fall_cycles[fall_base+level-1] - vminrand_first_access[level-1];
        drop_at        = vminrand_first_access[level] + span - 3 - vminrand_below(12);
        drop_after     = int'(drop_at - reg_ack_cycles[ack_base+level]);
        nominal_mark   = reg_nominal_cycles.size();
        reg_drop_after = drop_after;
      end else begin
        while (cycle < vminrand_last_access[level] + 4 && cycle < deadline) @(posedge clk);
        drop_after     = int'(cycle - reg_ack_cycles[ack_base+level]) + vminrand_below(40);
        nominal_mark   = reg_nominal_cycles.size();
        reg_drop_after = drop_after;
      end
    end
    AbandonStopReturn: begin
      while (reg_fall_cycles.size() <= fall_base + level && cycle < deadline) @(posedge clk);
      vminrand_expect_step(4, what);
      tb_idle(vminrand_below(6));
      vminrand_stop(what, event_cycle);
      tb_check(event_cycle + 1 < reg_fall_cycles[fall_base+level] + RegNominalWait, $sformatf(
               "%s: the stop came %0d cycles after the fall, past the nominal wait",
               what,
               event_cycle - reg_fall_cycles[fall_base+level]
               ));
    end
    AbandonNoAck: begin
      if (level > 0) begin
        while (reg_ack_cycles.size() < ack_base + level && cycle < deadline) @(posedge clk);
        reg_no_ack = 1'b1;
      end
    end
    default: begin
      while (reg_ack_cycles.size() <= ack_base + level && cycle < deadline) @(posedge clk);
      reg_hold_after_fall = (1 << sweep.timeout) + 4 + vminrand_below(120);
    end
  endcase

  if (cycle >= deadline) begin
    tb_error($sformatf("%s: the level of the event was never reached", what));
    reg_defaults();
    return;
  end

  // End of the sweep. A drop still armed when the level's request falls
  // came too late, and is disarmed before the next level.
  missed = 1'b0;
  while (vminrand_end_cycle == 0 && cycle < deadline) begin
    @(posedge clk);
    if (reg_drop_after >= 0 && reg_fall_cycles.size() > fall_base + level) begin
      reg_drop_after = -1;
      missed         = 1'b1;
    end
  end
  vminrand_watch = 1'b0;
  // The regulator stamps the drop as its acknowledge returns to nominal
  if (kind inside {AbandonDropRun, AbandonDropCommit} && !missed &&
      reg_nominal_cycles.size() > nominal_mark)
    drop_cycle = reg_nominal_cycles[nominal_mark];
  if (vminrand_end_cycle == 0) begin
    tb_error($sformatf("%s: IRQ_STATUS.VMIN_DONE not seen within %0d cycles", what, limit));
    reg_defaults();
    return;
  end

  // Step the event hit, from the port stamps, and the commits that the
  // specification's table gives for it
  requests     = level + 1;
  commits      = level;
  boundary     = 1'b0;
  alt_commits  = 0;
  alt_abandon  = 0;
  alt_requests = 0;
  mid_run      = 1'b0;
  summary      = level == 0 ? SummaryBefore : SummaryCommitted;
  case (kind)
    AbandonStopRise: begin
      abandon = VminrandStopped;
      tb_check(
          reg_fall_cycles.size() > fall_base + level &&
                   reg_fall_cycles[fall_base+level] <= event_cycle + 4,
          $sformatf("%s: the request did not fall at once after the stop", what));
    end
    AbandonStopRun, AbandonDropRun: begin
      abandon = kind == AbandonStopRun ? VminrandStopped : VminrandLost;
      summary = SummaryStopped;
      mid_run = 1'b1;
      if (kind == AbandonDropRun) event_cycle = drop_cycle;
      tb_check(
          !missed && vminrand_last_access.size() > level &&
                   vminrand_last_access[level] > event_cycle,
          $sformatf("%s: the event at %0d did not meet the level's run", what, event_cycle));
    end
    AbandonDropCommit: begin
      abandon = VminrandLost;
      summary = SummaryStopped;
      if (missed) begin
        // The request fell first: the level was committed and the sweep ran on
        vminrand_count_missed++;
        if (cfg.abandons == 1) vminrand_deck.push_front(AbandonDropCommit);
        commits  = -1;
        requests = natural;
        summary  = SummaryCommitted;
      end else if (reg_fall_cycles.size() > fall_base + level &&
                   drop_cycle + VminrandCommitMargin > reg_fall_cycles[fall_base+level]) begin
        boundary     = 1'b1;
        alt_commits  = -1;
        alt_abandon  = 0;
        alt_requests = natural;
        vminrand_count_boundary++;
      end
    end
    AbandonStopCommit: begin
      longint unsigned fall;
      // A stop counts from the cycle after its access phase
      abandon = VminrandStopped;
      summary = SummaryStopped;
      fall    = reg_fall_cycles[fall_base+level];
      if (event_cycle + 1 > fall) begin
        commits = level + 1;
        summary = SummaryCommitted;
      end else if (event_cycle + 1 + VminrandCommitMargin > fall) begin
        boundary     = 1'b1;
        alt_commits  = level + 1;
        alt_abandon  = VminrandStopped;
        alt_requests = level + 1;
        vminrand_count_boundary++;
      end
    end
    AbandonStopReturn: begin
      abandon = VminrandStopped;
      commits = level + 1;
      summary = SummaryCommitted;
    end
    AbandonNoAck: begin
      longint unsigned held;
      abandon = VminrandTimeout;
      held = reg_fall_cycles.size() > fall_base + level ?
          reg_fall_cycles[fall_base+level] - reg_rise_cycles[rise_base+level] : 0;
      tb_check(held >= (longint'(1) << sweep.timeout) && held <= (longint'(1) << sweep.timeout) + 1,
               $sformatf(
               "%s: request held %0d cycles without an acknowledge, 2^%0d expected",
               what,
               held,
               sweep.timeout
               ));
    end
    default: begin
      longint unsigned after;
      abandon = VminrandTimeout;
      commits = level + 1;
      summary = SummaryCommitted;
      after = reg_fall_cycles.size() > fall_base + level ?
          vminrand_end_cycle - reg_fall_cycles[fall_base+level] : 0;
      tb_check(
          after >= (longint'(1) << sweep.timeout) && after <= (longint'(1) << sweep.timeout) + 3,
          $sformatf(
          "%s: the sweep ended %0d cycles after the request fell, 2^%0d expected",
          what,
          after,
          sweep.timeout
          ));
    end
  endcase
  if (!missed) vminrand_abandon_seen[kind]++;

  // Failures of the stopped level: the model's summary with that level
  // committed
  level_fail = '0;
  if (summary == SummaryStopped) begin
    logic [NumMems-1:0] level_done;
    void'(vminrand_dpi_sweep(
        sweep.mem_en,
        sweep.first,
        sweep.last,
        sweep.step,
        sweep.algo,
        sweep.fast_col,
        sweep.complement,
        sweep.bg_mask,
        level + 1,
        abandon
    ));
    vminrand_dpi_summary(level_done, level_fail);
    tb_check(level_done == run_set, $sformatf("%s: the model's run of the level differs", what));
  end

  // Prediction of the abandoned sweep
  outcome = vminrand_dpi_sweep(
      sweep.mem_en,
      sweep.first,
      sweep.last,
      sweep.step,
      sweep.algo,
      sweep.fast_col,
      sweep.complement,
      sweep.bg_mask,
      commits,
      abandon
  );
  requested = reg_levels.size() - level_base;

  // An event that met the commit cycle itself may go either way. The
  // directed commit-boundary test pins that cycle, and here the sweep must
  // match one of the two outcomes whole, the one whose count VMIN_STATUS
  // shows.
  if (boundary) begin
    reg_read(abr_reg_pkg::VminStatusAddr, data);
    if (int'(data[abr_reg_pkg::VminStatusCountLsb+:abr_reg_pkg::VminStatusCountWidth]) !=
        vminrand_dpi_count()) begin
      commits = alt_commits;
      abandon = alt_abandon;
      requests = alt_requests;
      summary = SummaryCommitted;
      outcome = vminrand_dpi_sweep(
          sweep.mem_en,
          sweep.first,
          sweep.last,
          sweep.step,
          sweep.algo,
          sweep.fast_col,
          sweep.complement,
          sweep.bg_mask,
          commits,
          abandon
      );
    end
    $display(
        "%s: the event %0d cycles before the fall met the commit, the level %s", what,
        reg_fall_cycles[fall_base+level] - (kind == AbandonStopCommit ? event_cycle + 1 : drop_cycle),
        summary == SummaryCommitted ? "kept" : "discarded");
  end

  // Status
  reg_read(abr_reg_pkg::VminStatusAddr, data);
  tb_check(data[abr_reg_pkg::VminStatusBusyLsb] === 1'b0, $sformatf("%s: BUSY after the end", what
           ));
  tb_check(data[abr_reg_pkg::VminStatusStepLsb+:abr_reg_pkg::VminStatusStepWidth] == 0, $sformatf(
           "%s: STEP %0d after the end", what, data[6:4]));
  tb_check(
      int'(data[abr_reg_pkg::VminStatusOutcomeLsb+:abr_reg_pkg::VminStatusOutcomeWidth]) == outcome,
      $sformatf("%s: OUTCOME %0d, expected %0d", what, data[10:8], outcome));
  tb_check(
      int'(data[abr_reg_pkg::VminStatusCountLsb+:abr_reg_pkg::VminStatusCountWidth]) ==
               vminrand_dpi_count(),
      $sformatf("%s: COUNT %0d, expected %0d", what, data[30:24], vminrand_dpi_count()));
  tb_check(
      int'(data[abr_reg_pkg::VminStatusLevelLsb+:abr_reg_pkg::VminStatusLevelWidth]) ==
               vminrand_dpi_levels(
      requests - 1), $sformatf(
      "%s: LEVEL %0d, expected %0d", what, data[21:16], vminrand_dpi_levels(requests - 1)));
  reg_expect(RegStatus, 32'h0, 32'h1, $sformatf("%s: STATUS.BUSY after the sweep", what));
  tb_check(requested == requests, $sformatf(
           "%s: %0d levels requested, expected %0d", what, requested, requests));
  for (int i = 0; i < requested && i < requests; i++)
    tb_check(reg_levels[level_base+i] == vminrand_dpi_levels(i), $sformatf(
             "%s: level %0d requested as %0d, expected %0d",
             what,
             i,
             reg_levels[level_base+i],
             vminrand_dpi_levels(
                 i
             )
             ));

  // Log
  for (int m = 0; m < tb_mems; m++) begin
    int state, entry_level;
    vminrand_dpi_entry(m, state, entry_level);
    if (state == 2) vminrand_count_failed++;
    if (state == 3) vminrand_count_failed_first++;
    reg_write(RegMemSel, 32'(m));
    reg_read(abr_reg_pkg::VminLogAddr, data);
    if (tb_mismatch(int'(data[1:0]) != state || int'(data[13:8]) != entry_level))
      tb_error($sformatf(
               "%s: VMIN_LOG of mem %0d is state %0d level %0d, expected %0d %0d",
               what,
               m,
               data[1:0],
               data[13:8],
               state,
               entry_level
               ));
  end

  // Summaries and STATUS.STOPPED
  reg_read(RegStatus, data);
  case (summary)
    SummaryStopped: begin
      vminrand_check_stopped_run(run_set, level_fail, mid_run, what);
      if (mid_run)
        tb_check(data[StatusStopped], $sformatf("%s: STATUS.STOPPED low after the run stopped", what
                 ));
    end
    SummaryBefore: begin
      run_summary(done, fail);
      tb_check(
          done == done_before && fail == fail_before && data[StatusStopped] == status_before[
               StatusStopped],
          $sformatf(
          "%s: DONE %012h FAIL %012h STOPPED %0d, as before the sweep %012h %012h %0d expected",
          what,
          done,
          fail,
          data[StatusStopped],
          done_before,
          fail_before,
          status_before[StatusStopped]
          ));
      for (int m = 0; m < tb_mems; m++) begin
        reg_write(RegMemSel, 32'(m));
        reg_read(RegMemStatus, data);
        if (tb_mismatch(int'(data[2:0]) != mem_status_before[m]))
          tb_error($sformatf(
                   "%s: MEM_STATUS of mem %0d is %0d, %0d before the sweep expected",
                   what,
                   m,
                   data[2:0],
                   mem_status_before[m]
                   ));
      end
    end
    default: begin
      logic [NumMems-1:0] want_done, want_fail;
      tb_check(!data[StatusStopped], $sformatf(
               "%s: STATUS.STOPPED set after a run that ended normally", what));
      vminrand_dpi_summary(want_done, want_fail);
      run_summary(done, fail);
      tb_check(done == want_done, $sformatf("%s: DONE %012h, expected %012h", what, done, want_done
               ));
      tb_check(fail == want_fail, $sformatf("%s: FAIL %012h, expected %012h", what, fail, want_fail
               ));
      for (int m = 0; m < tb_mems; m++) begin
        reg_write(RegMemSel, 32'(m));
        reg_read(RegMemStatus, data);
        if (tb_mismatch(int'(data[2:0]) != vminrand_dpi_mem_status(m)))
          tb_error($sformatf(
                   "%s: MEM_STATUS of mem %0d is %0d, expected %0d",
                   what,
                   m,
                   data[2:0],
                   vminrand_dpi_mem_status(
                       m
                   )
                   ));
      end
    end
  endcase
  reg_expect(RegIrqStatus, 32'h1 << VminrandIrqVmin, 32'h1 << VminrandIrqVmin, $sformatf(
             "%s: IRQ_STATUS.VMIN_DONE", what));

  // Back to nominal
  vminrand_check_nominal(what);
  reg_no_ack          = 1'b0;
  reg_drop_after      = -1;
  reg_hold_after_fall = 0;
  if (commits >= 0) vminrand_count_abandoned++;
  vminrand_count_levels += requests;
  reg_write(RegIrqStatus, 32'hFFFF_FFFF);
  reg_write(RegIrqEnable, 32'h0);
endtask

// WHOLE TEST
task automatic vminrand_test(input string name, input vminrand_cfg_t cfg);
  bit abandon_at[$];
  vminrand_seed(name);
  foreach (vminrand_abandon_seen[k]) vminrand_abandon_seen[k] = 0;
  vminrand_deck.delete();
  wait_loaded();
  vminrand_dpi_reset();
  tb_dpi_fault_clear(-1);
  for (int m = 0; m < NumMems; m++) begin
    vminrand_rows_replaced[m].delete();
    vminrand_bits_replaced[m].delete();
    for (int s = 0; s < 2; s++) begin
      vminrand_loc_rows[m][s] = '{1'b0, 0, 0};
      vminrand_loc_cols[m][s] = '{1'b0, 0, 0};
    end
  end
  for (int g = 0; g < int'(NumTagGroups); g++) begin
    for (int s = 0; s < 2; s++) begin
      vminrand_glb_rows[g][s] = '{1'b0, 0, 0};
      vminrand_com_cols[g][s] = '{1'b0, 0, 0};
    end
  end
  quiesce(1'b1);
  vminrand_repairs(cfg.repairs);

  // Sweeps to abandon, never the last one, so that a sweep after an
  // abandoned one runs to its end
  abandon_at.delete();
  for (int s = 0; s < cfg.sweeps; s++)
    abandon_at.push_back(cfg.abandons == 2 && s + 1 < cfg.sweeps && vminrand_chance(50));
  if (cfg.abandons == 1) begin
    int slots[$];
    for (int s = 0; s + 1 < cfg.sweeps; s++) slots.push_back(s);
    for (int n = 0; n < cfg.sweeps / 2 && slots.size() != 0; n++) begin
      int pick;
      pick                    = vminrand_below(slots.size());
      abandon_at[slots[pick]] = 1'b1;
      slots.delete(pick);
    end
  end

  for (int s = 0; s < cfg.sweeps; s++) begin
    vminrand_sweep_t sweep;
    bit              early;
    early = !cfg.figures && s + 1 == cfg.sweeps;
    sweep = vminrand_settings(cfg, early);
    if (cfg.figures && s == 1) begin
      sweep.budget = 2;
      sweep.mem_en = VminrandBudgetTwoMems;
      sweep.last   = sweep.first - sweep.step;
      sweep.levels = 2;
    end
    vminrand_weak_map(cfg, sweep, early);
    if (abandon_at[s])
      vminrand_abandon_sweep(
          cfg, sweep, s, cfg.abandons == 1 ? vminrand_deal() : vminrand_abandon_e'(vminrand_below(
          int'(AbandonKinds))));
    else vminrand_sweep(cfg, sweep, s);
    if (s > 0 && abandon_at[s-1] && !abandon_at[s]) vminrand_count_after++;
    if (s + 1 < cfg.sweeps) vminrand_repairs(cfg.repairs / 2);
  end

  quiesce(1'b1);
  vminrand_check_spares();
  reg_defaults();
  if (vminrand_overhead_count != 0) begin
    $display("FIGURE vmin_level_overhead_max %0d", vminrand_overhead_max);
    $display("FIGURE vmin_level_overhead_mean %0d",
             vminrand_overhead_sum / vminrand_overhead_count);
  end
  $display("FIGURE vmin_run_beyond_march_max %0d", vminrand_run_beyond_max);
  $display(
      "vminrand: %0d records (%0d refused), %0d weak cells (%0d in spare rows, %0d in slots, %0d replaced)",
      vminrand_count_records, vminrand_count_refused, vminrand_count_weak,
      vminrand_count_spare_row_weak, vminrand_count_slot_weak, vminrand_count_replaced_weak);
  $display("vminrand: %0d levels, %0d logged failed, %0d failed at the first level, %0d early ends",
           vminrand_count_levels, vminrand_count_failed, vminrand_count_failed_first,
           vminrand_count_early);
  if (vminrand_count_failed == 0 || vminrand_count_failed_first == 0 ||
      (!cfg.figures && vminrand_count_early == 0))
    tb_error("vminrand: no failed memory, no memory failed at the first level or no early end");
  if (cfg.abandons != 0) begin
    string kinds;
    kinds = "";
    for (int k = 0; k < int'(AbandonKinds); k++) begin
      vminrand_abandon_e kind;
      kind  = vminrand_abandon_e'(k);
      kinds = {kinds, $sformatf(" %s %0d", kind.name(), vminrand_abandon_seen[k])};
    end
    $display("vminrand: %0d sweeps abandoned,%s", vminrand_count_abandoned, kinds);
    $display(
        "vminrand: %0d drops missed the level, %0d met the commit cycle, %0d sweeps ran to the end after an abandoned one",
        vminrand_count_missed, vminrand_count_boundary, vminrand_count_after);
    if (vminrand_count_abandoned == 0 || vminrand_count_after == 0)
      tb_error("vminrand: no sweep abandoned, or none ran to its end after an abandoned one");
    if (cfg.abandons == 1)
      for (int k = 0; k < int'(AbandonKinds); k++) begin
        vminrand_abandon_e kind;
        kind = vminrand_abandon_e'(k);
        if (vminrand_abandon_seen[k] == 0)
          tb_error($sformatf("vminrand: no sweep abandoned by %s", kind.name()));
      end
  end
endtask

task automatic vminrand_dispatch(input string name, output bit found);
  vminrand_cfg_t cfg;
  found          = 1'b1;
  cfg.sweeps     = 4;
  cfg.repairs    = 24;
  cfg.weak_max   = 3;
  cfg.en_rate    = 30;
  cfg.levels_max = 5;
  cfg.march_ss   = 1'b1;
  cfg.bg_max     = 2;
  cfg.delays     = 1'b1;
  cfg.figures    = 1'b0;
  cfg.cycles     = 100_000;
  cfg.abandons   = 0;
  case (name)
    // Mixed settings, a third of the memories in each sweep
    "vminrand_mixed": ;
    // Many spares in use, weak cells in them and in what they replace
    "vminrand_spares": begin
      cfg.sweeps   = 3;
      cfg.repairs  = 60;
      cfg.weak_max = 4;
      cfg.en_rate  = 20;
      cfg.march_ss = 1'b0;
      cfg.cycles   = 130_000;
    end
    // Every memory, March C-, BUDGET 8, 4 levels, default regulator, then
    // two levels at BUDGET 2 on nine memories, which run in passes and wait
    // for the budget
    "vminrand_figures": begin
      cfg.sweeps  = 2;
      cfg.repairs = 16;
      cfg.delays  = 1'b0;
      cfg.figures = 1'b1;
    end
    // Half the sweeps abandoned, each kind of event at least once, small
    // sweeps on March C-
    "vminrand_abandon": begin
      cfg.sweeps   = 18;
      cfg.repairs  = 16;
      cfg.en_rate  = 15;
      cfg.march_ss = 1'b0;
      cfg.cycles   = 25_000;
      cfg.abandons = 1;
    end
    // Each sweep abandoned by chance, with a random kind of event
    "vminrand_abandon_mixed": begin
      cfg.sweeps   = 10;
      cfg.en_rate  = 25;
      cfg.cycles   = 50_000;
      cfg.abandons = 2;
    end
    default: found = 1'b0;
  endcase
  if (found) vminrand_test(name, cfg);
endtask
