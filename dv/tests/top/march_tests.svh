// March detection tests

// C MODEL
import "DPI-C" function void abr_dpi_mem_fill(
  input int mem,
  input int mode,
  input int seed
);
import "DPI-C" function void abr_dpi_fault_clear(input int mem);
import "DPI-C" function int abr_dpi_fault_stuck(
  input int mem,
  input int row,
  input int col,
  input int bit_pos,
  input int value
);
import "DPI-C" function int abr_dpi_fault_transition(
  input int mem,
  input int row,
  input int col,
  input int bit_pos,
  input int rising
);
import "DPI-C" function int abr_dpi_fault_coupling(
  input int mem,
  input int kind,
  input int aggr_row,
  input int aggr_col,
  input int aggr_bit,
  input int trigger,
  input int vict_row,
  input int vict_col,
  input int vict_bit,
  input int value
);
import "DPI-C" function int abr_dpi_fault_decoder(
  input int mem,
  input int col_select,
  input int kind,
  input int from,
  input int to,
  input int value
);
import "DPI-C" function int abr_dpi_bad_accesses();
import "DPI-C" function void abr_dpi_march_clear_spares();
import "DPI-C" function int abr_dpi_march_row_spare(
  input int global_spare,
  input int index,
  input int enable,
  input int row
);
import "DPI-C" function int abr_dpi_march_col_spare(
  input int common,
  input int index,
  input int enable,
  input int block,
  input int bit_pos
);
import "DPI-C" function void abr_dpi_march_program(
  input int index,
  input int elem
);
import "DPI-C" function int abr_dpi_march_predict(
  input int mem,
  input int algo,
  input int fast_col,
  input int complement,
  input int bg_mask,
  input int retention,
  input int test
);
import "DPI-C" function void abr_dpi_march_record(
  input int index,
  output int row,
  output int col,
  output int test,
  output int lo,
  output int hi,
  output int multi,
  output int cycle,
  output int elem
);
import "DPI-C" function int abr_dpi_march_cycles();
import "DPI-C" function int abr_dpi_march_state_diff(input int mem);

// RUN SETTINGS AND EXPECTED RECORDS
typedef struct {
  abr_algo_e   algo;
  bit          fast_col;
  bit          complement;
  logic [3:0]  bg;
  int unsigned retention;
  int unsigned budget;
} march_cfg_t;

typedef struct {
  int row;
  int col;
  int test;
  int lo;
  int hi;
  int multi;
  int cycle;
  int elem;
} march_rec_t;

typedef struct {
  bit en;
  int addr;
  int block;
} march_spare_t;

march_rec_t march_pred[NumMems][$];
march_spare_t march_loc_row[NumMems][2];
march_spare_t march_loc_col[NumMems][2];
march_spare_t march_glb_row[NumTagGroups][2];
march_spare_t march_com_col[NumTagGroups][2];
string march_faults[NumMems][$];
logic [20:0] march_program[$];
int march_rec_offset[NumMems];

function automatic int march_phys_rows(input int mem);
  return int'(shape_phys_rows(mem_shape(MemW'(mem))));
endfunction

function automatic int march_phys_bits(input int mem);
  return int'(shape_phys_bits(mem_shape(MemW'(mem))));
endfunction

function automatic string march_cfg_text(input march_cfg_t cfg);
  return $sformatf("algo %0d %s%s bg 0x%0h retention %0d", cfg.algo,
                   cfg.fast_col ? "fast-column" : "fast-row", cfg.complement ? " complement" : "",
                   cfg.bg, cfg.retention);
endfunction

function automatic string march_fault_text(input int mem);
  string text;
  text = "";
  foreach (march_faults[mem][i]) text = {text, (i == 0) ? "" : "; ", march_faults[mem][i]};
  return (text == "") ? "no fault" : text;
endfunction

function automatic void march_clear_all();
  abr_dpi_fault_clear(-1);
  for (int m = 0; m < NumMems; m++) begin
    march_faults[m].delete();
    march_pred[m].delete();
  end
endfunction

// FAULT INJECTION
localparam int unsigned MarchClasses = 14;
string march_class_names[MarchClasses] = '{
    "stuck-at 0",
    "stuck-at 1",
    "transition up",
    "transition down",
    "inversion coupling up",
    "inversion coupling down",
    "idempotent coupling",
    "state coupling",
    "row decoder also",
    "row decoder instead",
    "row decoder none",
    "column decoder also",
    "column decoder instead",
    "column decoder none"
};

// A quarter of the cells land in spare rows and a quarter in spare slots
function automatic void march_pick_cell(input int mem, output int row, output int col,
                                        output int bit_pos);
  int rows;
  int bits;
  rows = int'(mem_rows(mem));
  bits = int'(mem_bits(mem));
  row = ($urandom % 4 == 0) ? rows + int'($urandom % (march_phys_rows(mem) - rows)) :
      int'($urandom % rows);
  col = int'($urandom % ColMux);
  bit_pos = ($urandom % 4 == 0) ? bits + int'($urandom % (march_phys_bits(mem) - bits)) :
      int'($urandom % bits);
endfunction

function automatic void march_note(input int mem, input int status, input string text);
  march_faults[mem].push_back(text);
  if (status != 0) tb_error($sformatf("mem %0d: C model refused fault %s", mem, text));
endfunction

function automatic void march_inject(input int mem, input int unsigned fault_class);
  int row, col, bit_pos;
  int vrow, vcol, vbit;
  int trigger, value;
  case (fault_class)
    0, 1, 2, 3: begin
      for (int i = 0; i < 3; i++) begin
        march_pick_cell(mem, row, col, bit_pos);
        if (fault_class < 2)
          march_note(mem, abr_dpi_fault_stuck(mem, row, col, bit_pos, int'(fault_class)),
                     $sformatf("SA%0d (%0d,%0d,%0d)", fault_class, row, col, bit_pos));
        else
          march_note(mem, abr_dpi_fault_transition(mem, row, col, bit_pos, int'(fault_class == 2)),
                     $sformatf("TF%s (%0d,%0d,%0d)", (fault_class == 2) ? "up" : "down", row, col,
                               bit_pos));
      end
    end
    4, 5, 6, 7: begin
      for (int i = 0; i < 2; i++) begin
        march_pick_cell(mem, row, col, bit_pos);
        // Half of the pairs share a word, the rest are random cells
        if ($urandom % 2 == 0) begin
          vrow = row;
          vcol = col;
          vbit = (bit_pos + 1 + int'($urandom % 5)) % march_phys_bits(mem);
        end else begin
          march_pick_cell(mem, vrow, vcol, vbit);
          if (vrow == row && vcol == col && vbit == bit_pos) vbit = (vbit + 1) % march_phys_bits(mem);
        end
        trigger = int'($urandom % 2);
        value = int'($urandom % 2);
        if (fault_class == 4) trigger = 1;
        if (fault_class == 5) trigger = 0;
        march_note(mem, abr_dpi_fault_coupling(mem, (fault_class < 6) ? 0 : int'(fault_class) - 5,
                                               row, col, bit_pos, trigger, vrow, vcol, vbit, value),
                   $sformatf("CF%s aggr (%0d,%0d,%0d) trig %0d vict (%0d,%0d,%0d) val %0d",
                             (fault_class < 6) ? "in" : (fault_class == 6) ? "id" : "st", row, col,
                             bit_pos, trigger, vrow, vcol, vbit, value));
      end
    end
    8, 9, 10: begin
      row = int'($urandom % march_phys_rows(mem));
      vrow = (row + 1 + int'($urandom % (march_phys_rows(mem) - 1))) % march_phys_rows(mem);
      value = int'($urandom % 2);
      march_note(mem, abr_dpi_fault_decoder(mem, 0, int'(fault_class) - 8, row, vrow, value),
                 $sformatf("row decoder kind %0d from %0d to %0d value %0d", fault_class - 8, row,
                           vrow, value));
    end
    default: begin
      col = int'($urandom % ColMux);
      vcol = (col + 1 + int'($urandom % (ColMux - 1))) % ColMux;
      value = int'($urandom % 2);
      march_note(mem, abr_dpi_fault_decoder(mem, 1, int'(fault_class) - 11, col, vcol, value),
                 $sformatf("column decoder kind %0d from %0d to %0d value %0d", fault_class - 11,
                           col, vcol, value));
    end
  endcase
endfunction

// PREDICTION
function automatic int march_predict(input int mem, input march_cfg_t cfg, input bit test);
  int count;
  int group;
  abr_dpi_march_clear_spares();
  for (int i = 0; i < 2; i++) begin
    void'(abr_dpi_march_row_spare(0, i, int'(march_loc_row[mem][i].en), march_loc_row[mem][i].addr
          ));
    void'(abr_dpi_march_col_spare(0, i, int'(march_loc_col[mem][i].en), 0,
                                  march_loc_col[mem][i].addr));
  end
  if (mem < NumTagMems) begin
    group = mem / MemsPerGroup;
    for (int i = 0; i < 2; i++) begin
      void'(abr_dpi_march_row_spare(1, i, int'(march_glb_row[group][i].en),
                                    march_glb_row[group][i].addr));
      void'(abr_dpi_march_col_spare(1, i, int'(march_com_col[group][i].en),
                                    march_com_col[group][i].block, march_com_col[group][i].addr));
    end
  end
  foreach (march_program[i]) abr_dpi_march_program(i, int'(march_program[i]));

  count = abr_dpi_march_predict(mem, int'(cfg.algo), int'(cfg.fast_col), int'(cfg.complement),
                                int'(cfg.bg), int'(cfg.retention), int'(test));
  march_pred[mem].delete();
  for (int i = 0; i < count; i++) begin
    march_rec_t rec;
    abr_dpi_march_record(i, rec.row, rec.col, rec.test, rec.lo, rec.hi, rec.multi, rec.cycle,
                         rec.elem);
    march_pred[mem].push_back(rec);
  end
  return count;
endfunction

// Inject one class, moving the sites until the algorithm is predicted to see them
function automatic void march_inject_detected(input int mem, input int unsigned fault_class,
                                              input march_cfg_t cfg);
  for (int attempt = 0; attempt < 12; attempt++) begin
    abr_dpi_fault_clear(mem);
    march_faults[mem].delete();
    march_inject(mem, fault_class);
    if (march_predict(mem, cfg, 1'b1) != 0) return;
  end
  tb_error($sformatf("mem %0d: no placement of %s that %s detects", mem,
                     march_class_names[fault_class], march_cfg_text(cfg)));
endfunction

// REPAIR REGISTERS
task automatic march_open_access();
  logic [31:0] data;
  reg_read(RegCtrl, data);
  reg_write(RegCtrl, data | 32'h100);
  for (int i = 0; i < 200; i++) begin
    reg_read(RegStatus, data);
    if (data[StatusOpen]) return;
  end
  tb_fatal("STATUS.OPEN not set with CTRL.SWQ and the quiesce acknowledge");
endtask

task automatic march_repair(input abr_rep_kind_e kind, input int target, input int spare,
                            input int block, input int addr);
  abr_rep_rec_t rec;
  logic [31:0] data;
  rec.kind = kind;
  rec.target = MemW'(target);
  rec.spare = spare[0];
  rec.block = BlockW'(block);
  rec.addr = LogRowW'(addr);
  march_open_access();
  reg_write(RegRepWr, 32'(rec));
  for (int i = 0; i < 100; i++) begin
    reg_read(RegRepStatus, data);
    if (!data[0]) break;
  end
  if (data[0]) tb_error($sformatf("repair record 0x%05h still busy", rec));
  if (data[1]) tb_error($sformatf("repair record 0x%05h refused", rec));
  case (kind)
    RepLocRow: march_loc_row[target][spare] = '{1'b1, addr, 0};
    RepLocCol: march_loc_col[target][spare] = '{1'b1, addr, 0};
    RepGlbRow: march_glb_row[target][spare] = '{1'b1, addr, 0};
    default:   march_com_col[target][spare] = '{1'b1, addr, block};
  endcase
endtask

// Report record expected from a collar for spare index which
function automatic abr_fail_sum_t march_report_sum(input int mem, input int which);
  march_spare_t spare;
  abr_fail_sum_t sum;
  bit tag;
  tag = mem < NumTagMems;
  spare = '{1'b0, 0, 0};
  case (which)
    0, 1: spare = march_loc_row[mem][which];
    2: spare = march_loc_col[mem][0];
    3: if (!tag) spare = march_loc_col[mem][1];
    4, 5: if (tag) spare = march_glb_row[mem/MemsPerGroup][which-4];
    default: if (tag) spare = march_com_col[mem/MemsPerGroup][which-6];
  endcase
  sum = '0;
  if (spare.en) begin
    sum.fail = 1'b1;
    sum.lo = BitW'(spare.addr);
    sum.hi = BitW'({spare.block[1:0], spare.addr[8]});
  end
  return sum;
endfunction

// RUN AND COMPARE
task automatic march_start(input march_cfg_t cfg, input logic [NumMems-1:0] mems);
  bit err;
  if (cfg.algo == AlgoProgram) begin
    foreach (march_program[i]) begin
      reg_write(RegUcAddr, 32'(i));
      reg_write(RegUcData, 32'(march_program[i]));
    end
  end
  run_setup(ModeTest, 1, cfg.budget, cfg.algo, mems,
            {24'd0, cfg.bg, 2'd0, cfg.complement, cfg.fast_col});
  reg_write(RegRetention, cfg.retention);
  march_open_access();
  rec_log.delete();
  run_start(err);
  if (err) tb_error("CMD.START refused");
endtask

// Compare the records of every memory in mems with the prediction. When
// same_pass is set the four memories of a group ran together and must show
// the same record timing.
task automatic march_check(input string what, input march_cfg_t cfg,
                           input logic [NumMems-1:0] mems, input bit same_pass = 1'b1);
  march_rec_t seen[NumMems][$];
  longint unsigned seen_cycle[NumMems][$];
  int reports[NumMems];
  logic [NumMems-1:0] done, fail;
  int errors_before;
  errors_before = int'(error_count);

  // sort the log per memory
  for (int m = 0; m < NumMems; m++) reports[m] = 0;
  foreach (rec_log[i]) begin
    abr_fail_rec_t rec;
    int m;
    rec = rec_log[i].rec;
    m = int'(rec.mem);
    if (m >= NumMems || m % MemsPerGroup != rec_log[i].slot) begin
      tb_error($sformatf("%s: record of mem %0d in slot %0d", what, m, rec_log[i].slot));
      continue;
    end
    if (!mems[m]) begin
      tb_error($sformatf("%s: record for mem %0d, which is not enabled", what, m));
      continue;
    end
    if (rec.report) begin
      abr_fail_sum_t want;
      int which;
      which = reports[m] % 8;
      want = march_report_sum(m, which);
      if (int'(rec.row) != which || rec.sum !== want)
        tb_error($sformatf(
                 "%s: mem %0d report %0d expected row %0d sum %05h, seen row %0d sum %05h",
                 what, m, reports[m], which, want, rec.row, rec.sum));
      reports[m]++;
      continue;
    end
    begin
      march_rec_t entry;
      entry.row = int'(rec.row);
      entry.col = int'(rec.col);
      entry.test = int'(rec.test);
      entry.lo = int'(rec.sum.lo);
      entry.hi = int'(rec.sum.hi);
      entry.multi = int'(rec.sum.multi);
      entry.cycle = 0;
      entry.elem = 0;
      if (!rec.sum.fail)
        tb_error($sformatf("%s: mem %0d record without its fail bit (row %0d col %0d)", what, m,
                           rec.row, rec.col));
      seen[m].push_back(entry);
      seen_cycle[m].push_back(rec_log[i].cycle);
    end
  end

  for (int m = 0; m < NumMems; m++) begin
    int count;
    if (!mems[m]) continue;
    if (reports[m] != 8)
      tb_error($sformatf("%s: mem %0d gave %0d report records, expected 8", what, m, reports[m]));
    count = (seen[m].size() < march_pred[m].size()) ? seen[m].size() : march_pred[m].size();
    for (int i = 0; i < count; i++) begin
      march_rec_t want, got;
      want = march_pred[m][i];
      got  = seen[m][i];
      if (got.row != want.row || got.col != want.col || got.test != want.test ||
          got.lo != want.lo || got.hi != want.hi || got.multi != want.multi) begin
        tb_error($sformatf({"%s: mem %0d record %0d expected row %0d col %0d test %0d lo %0d ",
                            "hi %0d multi %0d (element %0d), seen row %0d col %0d test %0d ",
                            "lo %0d hi %0d multi %0d; %s; faults: %s"}, what, m, i, want.row,
                           want.col, want.test, want.lo, want.hi, want.multi, want.elem, got.row,
                           got.col, got.test, got.lo, got.hi, got.multi, march_cfg_text(cfg),
                           march_fault_text(m)));
        break;
      end
      // Records keep the engine's cycle spacing, pauses included
      if (i == 0) begin
        march_rec_offset[m] = int'(seen_cycle[m][0]) - want.cycle;
      end else if (int'(seen_cycle[m][i]) - want.cycle != march_rec_offset[m]) begin
        tb_error($sformatf({"%s: mem %0d record %0d (row %0d col %0d element %0d) at cycle ",
                            "%0d, expected %0d from the first record's timing; %s"}, what, m, i,
                           want.row, want.col, want.elem, seen_cycle[m][i],
                           march_rec_offset[m] + want.cycle, march_cfg_text(cfg)));
        break;
      end
    end
    if (seen[m].size() != march_pred[m].size()) begin
      string next;
      next = "";
      if (seen[m].size() > count)
        next = $sformatf(", first extra row %0d col %0d lo %0d", seen[m][count].row,
                         seen[m][count].col, seen[m][count].lo);
      else
        next = $sformatf(", first missing row %0d col %0d lo %0d element %0d",
                         march_pred[m][count].row, march_pred[m][count].col,
                         march_pred[m][count].lo, march_pred[m][count].elem);
      tb_error($sformatf("%s: mem %0d gave %0d records, expected %0d%s; %s; faults: %s", what, m,
                         seen[m].size(), march_pred[m].size(), next, march_cfg_text(cfg),
                         march_fault_text(m)));
    end
    if (abr_dpi_march_state_diff(m) != 0)
      tb_error($sformatf("%s: mem %0d array contents differ from the prediction in %0d cells; %s",
                         what, m, abr_dpi_march_state_diff(m), march_cfg_text(cfg)));
  end

  // Memories of a group that ran together fail in the same cycles
  if (same_pass) begin
    for (int m = 0; m < NumMems; m++) begin
      int first;
      first = m - m % MemsPerGroup;
      for (int f = first; f < m; f++) begin
        if (mems[f] && mems[m] && march_pred[f].size() != 0 && march_pred[m].size() != 0 &&
            seen[f].size() != 0 && seen[m].size() != 0 &&
            march_rec_offset[f] != march_rec_offset[m]) begin
          tb_error($sformatf("%s: mems %0d and %0d of one group are %0d cycles apart", what, f, m,
                             march_rec_offset[m] - march_rec_offset[f]));
          break;
        end
      end
    end
  end

  // Summary and status
  run_summary(done, fail);
  for (int m = 0; m < NumMems; m++) begin
    if (done[m] !== mems[m]) tb_error($sformatf("%s: DONE of mem %0d is %0b", what, m, done[m]));
    if (mems[m] && fail[m] !== (march_pred[m].size() != 0))
      tb_error($sformatf("%s: FAIL of mem %0d is %0b with %0d predicted records", what, m, fail[m],
                         march_pred[m].size()));
  end
  if (abr_dpi_bad_accesses() != 0)
    tb_error($sformatf("%s: %0d array accesses outside the physical rows", what,
                       abr_dpi_bad_accesses()));
  tb_info($sformatf("%s: checked, %0d new errors", what, int'(error_count) - errors_before));
endtask

task automatic march_run(input string what, input march_cfg_t cfg,
                         input logic [NumMems-1:0] mems);
  for (int m = 0; m < NumMems; m++) if (mems[m]) void'(march_predict(m, cfg, 1'b1));
  march_start(cfg, mems);
  run_wait();
  march_check(what, cfg, mems, cfg.budget >= MemsPerGroup);
endtask

function automatic logic [NumMems-1:0] march_group_mask(input int group);
  return NumMems'(4'hF) << (group * MemsPerGroup);
endfunction

function automatic march_cfg_t march_default_cfg(input abr_algo_e algo);
  march_cfg_t cfg;
  cfg.algo = algo;
  cfg.fast_col = 1'b0;
  cfg.complement = 1'b0;
  cfg.bg = 4'b0001;
  cfg.retention = 40;
  cfg.budget = 8;
  return cfg;
endfunction

function automatic void march_reset_spares();
  for (int m = 0; m < NumMems; m++) begin
    march_loc_row[m] = '{default: '{1'b0, 0, 0}};
    march_loc_col[m] = '{default: '{1'b0, 0, 0}};
  end
  for (int g = 0; g < NumTagGroups; g++) begin
    march_glb_row[g] = '{default: '{1'b0, 0, 0}};
    march_com_col[g] = '{default: '{1'b0, 0, 0}};
  end
endfunction

task automatic march_begin(input int unsigned seed);
  void'($urandom(seed));
  march_reset_spares();
  march_clear_all();
  march_program.delete();
  abr_dpi_mem_fill(-1, 2, int'(seed));
  wait_loaded();
endtask

// FAULT CLASSES PER ALGORITHM AND SHAPE
// Four runs cover both orders with and without complement over four
// background sets. Each memory of the group gets one fault class per run,
// so the fourteen classes all appear in every shape.
task automatic march_classes(input string name, input abr_algo_e algo, input int group,
                             input int unsigned seed);
  logic [3:0] bgs[4] = '{4'b0011, 4'b0100, 4'b1000, 4'b1101};
  march_begin(seed);
  for (int run = 0; run < 4; run++) begin
    march_cfg_t cfg;
    cfg = march_default_cfg(algo);
    cfg.fast_col = run[0];
    cfg.complement = run[1];
    cfg.bg = bgs[run];
    cfg.retention = 30 + run * 7;
    abr_dpi_fault_clear(-1);
    for (int slot = 0; slot < MemsPerGroup; slot++)
      march_inject_detected(group * MemsPerGroup + slot, (run * MemsPerGroup + slot) % MarchClasses,
                            cfg);
    march_run($sformatf("%s run %0d", name, run), cfg, march_group_mask(group));
  end
endtask

// EVERY MEMORY, LIGHTLY
task automatic march_all(input string name);
  march_cfg_t cfg;
  march_begin(32'h41);
  cfg = march_default_cfg(AlgoMarchCm);
  cfg.bg = 4'b0010;
  for (int m = 0; m < NumMems; m++) begin
    int row, col, bit_pos;
    march_pick_cell(m, row, col, bit_pos);
    march_note(m, abr_dpi_fault_stuck(m, row, col, bit_pos, m % 2),
               $sformatf("SA%0d (%0d,%0d,%0d)", m % 2, row, col, bit_pos));
  end
  march_run(name, cfg, '1);
endtask

// ALL FOUR MEMORIES OF A GROUP IN ONE CYCLE
// A dead column select fails every read of that column in the four memories
// at once, and identical stuck cells add single-bit records in the same cycle.
task automatic march_same_cycle(input string name);
  march_cfg_t cfg;
  march_begin(32'h51);
  cfg = march_default_cfg(AlgoMarchSs);
  cfg.complement = 1'b1;
  cfg.budget = 4;
  for (int group = 1; group < NumGroups; group += 9) begin
    for (int slot = 0; slot < MemsPerGroup; slot++) begin
      int m;
      m = group * MemsPerGroup + slot;
      march_note(m, abr_dpi_fault_decoder(m, 1, 2, 2, 0, 1), "column 2 selects nothing");
      march_note(m, abr_dpi_fault_stuck(m, 7, 1, 3, 1), "SA1 (7,1,3)");
      march_note(m, abr_dpi_fault_stuck(m, 7, 3, 40, 0), "SA0 (7,3,40)");
    end
  end
  march_run(name, cfg, march_group_mask(1) | march_group_mask(10));

  // every record of the group in one cycle for all four memories
  for (int group = 1; group < NumGroups; group += 9) begin
    int first;
    first = group * MemsPerGroup;
    for (int slot = 1; slot < MemsPerGroup; slot++)
      if (march_rec_offset[first+slot] != march_rec_offset[first])
        tb_error($sformatf("%s: group %0d slot %0d records not in the cycle of slot 0", name,
                           group, slot));
  end
endtask

// PROGRAMMED ALGORITHM
// Element encodings exercise the either and reserved directions, the
// clamped operation counts, checkerboard data and a pause.
function automatic logic [20:0] march_elem(input bit last, input bit pause, input bit chk,
                                           input int dir, input int num_ops, input string ops);
  logic [20:0] word;
  int op;
  word = {last, pause, chk, 2'(dir), 3'(num_ops), 13'd0};
  op = 0;
  for (int i = 0; i + 1 < ops.len(); i += 3) begin
    word[2*op+1] = ops[i] == "w";
    word[2*op]   = ops[i+1] == "1";
    op++;
  end
  return word;
endfunction

task automatic march_programmed(input string name);
  march_cfg_t cfg;
  march_begin(32'h61);
  cfg = march_default_cfg(AlgoProgram);
  cfg.bg = 4'b0101;
  cfg.retention = 25;
  march_program.push_back(march_elem(0, 0, 0, 2, 1, "w1"));
  march_program.push_back(march_elem(0, 0, 0, 0, 4, "r1 w0 r0 w0"));
  march_program.push_back(march_elem(0, 1, 0, 1, 3, "r0 w1 r1"));
  march_program.push_back(march_elem(0, 0, 0, 3, 0, "r1"));
  march_program.push_back(march_elem(0, 0, 1, 0, 2, "w0 r0"));
  march_program.push_back(march_elem(0, 0, 1, 1, 7, "r0 w1 r1 w1 r1 w0"));
  march_program.push_back(march_elem(1, 0, 1, 2, 1, "r0"));
  for (int slot = 0; slot < MemsPerGroup; slot++)
    march_inject_detected(36 + slot, (slot * 3 + 1) % MarchClasses, cfg);
  march_run({name, " dbuf"}, cfg, march_group_mask(9));

  // Without a last element the program ends after element 15
  march_program.delete();
  march_program.push_back(march_elem(0, 0, 0, 0, 1, "w0"));
  for (int e = 1; e < UcodeProgDepth; e++)
    march_program.push_back(march_elem(0, 0, 0, e % 3, 2, e % 2 ? "r0 w1" : "r1 w0"));
  cfg.bg = 4'b0001;
  abr_dpi_fault_clear(-1);
  for (int slot = 0; slot < MemsPerGroup; slot++) begin
    march_faults[44+slot].delete();
    march_inject_detected(44 + slot, (slot * 5 + 2) % MarchClasses, cfg);
  end
  march_run({name, " trk"}, cfg, march_group_mask(11));
endtask

// RETENTION PAUSE
// Stuck cells at the first address of each read element give one record at
// the start of each element, so the gap between them is the element length
// plus the pause.
task automatic march_retention(input string name);
  int unsigned pauses[2] = '{137, 1000};
  march_begin(32'h71);
  for (int run = 0; run < 2; run++) begin
    march_cfg_t cfg;
    int words;
    longint measured;
    cfg = march_default_cfg(AlgoRetention);
    cfg.retention = pauses[run];
    abr_dpi_fault_clear(40);
    march_faults[40].delete();
    march_note(40, abr_dpi_fault_stuck(40, 0, 0, 9, 1), "SA1 (0,0,9)");
    march_note(40, abr_dpi_fault_stuck(40, 0, 0, 10, 0), "SA0 (0,0,10)");
    march_run($sformatf("%s %0d", name, cfg.retention), cfg, march_group_mask(10));
    if (march_pred[40].size() != 2) begin
      tb_error($sformatf("%s: expected two records per run, predicted %0d", name,
                         march_pred[40].size()));
      continue;
    end

    // element 1 reads and writes every word, so the next read follows after 2W cycles
    words = march_phys_rows(40) * ColMux;
    measured = -1;
    foreach (rec_log[i]) begin
      if (rec_log[i].rec.mem != 40 || rec_log[i].rec.report) continue;
      if (measured < 0) measured = -longint'(rec_log[i].cycle);
      else measured += longint'(rec_log[i].cycle);
    end
    measured -= 2 * words;
    if (measured != longint'(cfg.retention))
      tb_error($sformatf("%s: pause measured %0d cycles, RETENTION is %0d", name, measured,
                         cfg.retention));
    tb_info($sformatf("%s: pause measured %0d cycles", name, measured));
  end
endtask

// STOP AT AN ELEMENT BOUNDARY
// A word at the start, the middle and the end of the address range holds a
// stuck-at 0 and a stuck-at 1 cell, so every read element fails at its first,
// middle and last word. The stop goes in at the middle record of element 3;
// the run must finish that element and report nothing from element 4.
task automatic march_stop(input string name);
  march_cfg_t cfg;
  logic [31:0] data;
  logic [NumMems-1:0] done, fail;
  int stop_elem;
  int seen;
  int kept;
  int stop_at;
  abr_mem_info_t info;
  march_begin(32'h81);
  cfg = march_default_cfg(AlgoMarchCm);
  cfg.bg = 4'b0011;
  march_note(20, abr_dpi_fault_stuck(20, 0, 0, 5, 0), "SA0 (0,0,5)");
  march_note(20, abr_dpi_fault_stuck(20, 0, 0, 6, 1), "SA1 (0,0,6)");
  march_note(20, abr_dpi_fault_stuck(20, 258, 1, 40, 0), "SA0 (258,1,40)");
  march_note(20, abr_dpi_fault_stuck(20, 258, 1, 81, 1), "SA1 (258,1,81)");
  march_note(20, abr_dpi_fault_stuck(20, 515, 3, 1, 0), "SA0 (515,3,1)");
  march_note(20, abr_dpi_fault_stuck(20, 515, 3, 82, 1), "SA1 (515,3,82)");
  for (int m = 20; m < 24; m++) void'(march_predict(m, cfg, 1'b1));
  stop_elem = 3;
  stop_at = -1;
  foreach (march_pred[20][i])
    if (stop_at < 0 && march_pred[20][i].elem == stop_elem && march_pred[20][i].row == 258)
      stop_at = i + 1;
  if (stop_at < 0) tb_fatal($sformatf("%s: no middle record predicted in element 3", name));
  march_start(cfg, march_group_mask(5));

  for (int waited = 0; waited < 200000; waited++) begin
    @(posedge clk);
    seen = 0;
    foreach (rec_log[i]) if (rec_log[i].rec.mem == 20 && !rec_log[i].rec.report) seen++;
    if (seen >= stop_at) break;
  end
  if (seen != stop_at)
    tb_error($sformatf("%s: %0d records seen when waiting for %0d", name, seen, stop_at));
  reg_write(RegCmd, 32'h2);
  run_wait();

  // keep the predicted records up to the end of the element the stop met
  kept = 0;
  foreach (march_pred[20][i]) if (march_pred[20][i].elem <= stop_elem) kept++;
  if (kept >= march_pred[20].size() || march_pred[20][kept].elem != stop_elem + 1)
    tb_error($sformatf("%s: no record predicted at the start of element %0d", name, stop_elem + 1));

  // contents stop being comparable at the boundary, so only records and status are checked
  begin
    int count;
    count = 0;
    foreach (rec_log[i]) begin
      abr_fail_rec_t rec;
      rec = rec_log[i].rec;
      if (rec.mem != 20 || rec.report) continue;
      if (count >= kept) begin
        tb_error($sformatf("%s: record row %0d col %0d lo %0d after the element boundary", name,
                           rec.row, rec.col, rec.sum.lo));
        break;
      end
      if (int'(rec.row) != march_pred[20][count].row || int'(rec.col) != march_pred[20][count].col ||
          int'(rec.sum.lo) != march_pred[20][count].lo) begin
        tb_error($sformatf("%s: record %0d expected row %0d col %0d lo %0d, seen %0d %0d %0d", name,
                           count, march_pred[20][count].row, march_pred[20][count].col,
                           march_pred[20][count].lo, rec.row, rec.col, rec.sum.lo));
        break;
      end
      count++;
    end
    if (count < kept)
      tb_error($sformatf("%s: %0d records before the boundary, expected %0d", name, count, kept));
  end
  reg_read(RegStatus, data);
  tb_check(data[StatusStopped], $sformatf("%s: STATUS.STOPPED not set", name));
  run_summary(done, fail);
  tb_check(done[23:20] == 4'h0, $sformatf("%s: DONE set for the stopped group", name));
  for (int m = 20; m < 24; m++) begin
    mem_status(m, info);
    tb_check(info.state == StNotRun, $sformatf("%s: mem %0d state %0d after the stop, expected not run",
                                               name, m, info.state));
  end
endtask

// STEERING
// Spares enabled over REP_WR serve their logical addresses in the test pass.
// Faults in used spare cells fail at the logical row and bit they serve,
// faults in the replaced normal cells are never seen, and operations on a
// used spare row are dropped.
task automatic march_steering(input string name);
  march_cfg_t cfg;
  march_begin(32'h91);
  cfg = march_default_cfg(AlgoMarchCm);
  cfg.bg = 4'b1010;
  cfg.fast_col = 1'b1;

  // tag group 3 (mems 12 to 15)
  march_repair(RepLocRow, 12, 0, 0, 100);
  march_repair(RepGlbRow, 3, 0, 0, 100);
  march_repair(RepGlbRow, 3, 1, 0, 200);
  march_repair(RepLocCol, 12, 0, 0, 17);
  march_repair(RepComCol, 3, 0, 1, 60);
  march_repair(RepComCol, 3, 1, 2, 5);
  march_repair(RepLocRow, 15, 1, 0, 511);
  march_repair(RepLocCol, 15, 0, 0, 79);

  // row 100 of mem 12 is on global 0, above local 0
  march_note(12, abr_dpi_fault_stuck(12, 514, 1, 30, 1), "SA1 global row 0 (514,1,30)");
  march_note(12, abr_dpi_fault_stuck(12, 512, 2, 31, 0), "SA0 shadowed local row 0 (512,2,31)");
  march_note(12, abr_dpi_fault_stuck(12, 100, 0, 32, 1), "SA1 replaced row (100,0,32)");
  march_note(12, abr_dpi_fault_stuck(12, 40, 3, 80, 1), "SA1 local column slot (40,3,80)");
  march_note(12, abr_dpi_fault_stuck(12, 41, 3, 17, 0), "SA0 replaced bit (41,3,17)");
  march_note(12, abr_dpi_fault_transition(12, 515, 2, 17, 1), "TFup global row 1 slot (515,2,17)");
  march_note(13, abr_dpi_fault_stuck(13, 300, 1, 81, 0), "SA0 common column 0 slot (300,1,81)");
  march_note(13, abr_dpi_fault_stuck(13, 301, 1, 80, 1), "SA1 unused local slot (301,1,80)");
  march_note(13, abr_dpi_fault_stuck(13, 515, 0, 7, 0), "SA0 global row 1 (515,0,7)");
  march_note(14, abr_dpi_fault_stuck(14, 513, 0, 82, 1), "SA1 spare row, common slot (513,0,82)");
  march_note(14, abr_dpi_fault_stuck(14, 10, 2, 81, 1), "SA1 common 0 slot of block 1 (10,2,81)");
  march_note(14, abr_dpi_fault_coupling(14, 0, 201, 1, 3, 1, 514, 1, 3, 0),
             "CFin aggr (201,1,3) vict global row 0 (514,1,3)");
  march_note(15, abr_dpi_fault_stuck(15, 513, 3, 79, 0), "SA0 local row 1 at replaced bit (513,3,79)");
  march_note(15, abr_dpi_fault_stuck(15, 513, 3, 80, 1), "SA1 local row 1 at local slot (513,3,80)");
  march_note(15, abr_dpi_fault_stuck(15, 511, 1, 5, 1), "SA1 replaced row (511,1,5)");

  // data buffer group 9 (mems 36 to 39)
  march_repair(RepLocRow, 36, 0, 0, 3);
  march_repair(RepLocRow, 36, 1, 0, 127);
  march_repair(RepLocCol, 36, 0, 0, 0);
  march_repair(RepLocCol, 36, 1, 0, 143);
  march_repair(RepLocCol, 38, 1, 0, 70);
  march_note(36, abr_dpi_fault_stuck(36, 128, 0, 144, 1), "SA1 local row 0 slot 0 (128,0,144)");
  march_note(36, abr_dpi_fault_stuck(36, 129, 3, 2, 0), "SA0 local row 1 (129,3,2)");
  march_note(36, abr_dpi_fault_decoder(36, 0, 2, 3, 0, 1), "replaced row 3 selects nothing");
  march_note(37, abr_dpi_fault_stuck(37, 129, 1, 145, 0), "SA0 unused row and slot (129,1,145)");
  march_note(38, abr_dpi_fault_stuck(38, 60, 2, 145, 1), "SA1 local slot 1 (60,2,145)");
  march_note(38, abr_dpi_fault_stuck(38, 61, 2, 70, 0), "SA0 replaced bit (61,2,70)");
  march_note(39, abr_dpi_fault_transition(39, 128, 1, 144, 0), "TFdown unused corner (128,1,144)");

  march_run(name, cfg, march_group_mask(3) | march_group_mask(9));

  // the steered faults must show at logical addresses
  begin
    bit found_global, found_common, found_local_col;
    found_global = 1'b0;
    found_common = 1'b0;
    found_local_col = 1'b0;
    foreach (march_pred[12][i]) begin
      if (march_pred[12][i].row == 100 && march_pred[12][i].lo == 30) found_global = 1'b1;
      if (march_pred[12][i].row == 40 && march_pred[12][i].lo == 17) found_local_col = 1'b1;
    end
    foreach (march_pred[13][i]) if (march_pred[13][i].row == 300 && march_pred[13][i].lo == 60)
      found_common = 1'b1;
    tb_check(found_global && found_common && found_local_col,
             $sformatf("%s: prediction lacks a steered failure (%0b%0b%0b)", name, found_global,
                       found_common, found_local_col));
  end
endtask

// DISPATCH
task automatic march_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "march_cm_tag":         march_classes(name, AlgoMarchCm, 0, 32'h101);
    "march_cm_dbuf":        march_classes(name, AlgoMarchCm, 8, 32'h102);
    "march_cm_trk":         march_classes(name, AlgoMarchCm, 10, 32'h103);
    "march_ss_tag":         march_classes(name, AlgoMarchSs, 2, 32'h201);
    "march_ss_dbuf":        march_classes(name, AlgoMarchSs, 9, 32'h202);
    "march_ss_trk":         march_classes(name, AlgoMarchSs, 11, 32'h203);
    "march_chk_tag":        march_classes(name, AlgoChecker, 4, 32'h301);
    "march_chk_dbuf":       march_classes(name, AlgoChecker, 8, 32'h302);
    "march_chk_trk":        march_classes(name, AlgoChecker, 10, 32'h303);
    "march_ret_tag":        march_classes(name, AlgoRetention, 6, 32'h401);
    "march_ret_dbuf":       march_classes(name, AlgoRetention, 9, 32'h402);
    "march_ret_trk":        march_classes(name, AlgoRetention, 11, 32'h403);
    "march_all_mems":       march_all(name);
    "march_same_cycle":     march_same_cycle(name);
    "march_program":        march_programmed(name);
    "march_retention_pause": march_retention(name);
    "march_stop":           march_stop(name);
    "march_steering":       march_steering(name);
    default:                found = 1'b0;
  endcase
endtask
