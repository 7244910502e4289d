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
import "DPI-C" function longint abr_dpi_access_count(input int mem);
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
  input  int index,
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

// Both strings stay strings, where a ternary of two literals would pad them
function automatic string march_choose(input bit first, input string a, input string b);
  return first ? a : b;
endfunction

function automatic string march_cfg_text(input march_cfg_t cfg);
  return $sformatf(
      "algo %0d %s%s bg 0x%0h retention %0d",
      cfg.algo,
      march_choose(
          cfg.fast_col, "fast-column", "fast-row"
      ),
      march_choose(
          cfg.complement, " complement", ""
      ),
      cfg.bg,
      cfg.retention
  );
endfunction

function automatic string march_fault_text(input int mem);
  string text;
  text = "";
  foreach (march_faults[mem][i])
  text = {text, march_choose(i == 0, "", "; "), march_faults[mem][i]};
  return march_choose(text == "", "no fault", text);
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
          march_note(mem, abr_dpi_fault_stuck(mem, row, col, bit_pos, int'(fault_class)), $sformatf(
                     "SA%0d (%0d,%0d,%0d)", fault_class, row, col, bit_pos));
        else
          march_note(
              mem, abr_dpi_fault_transition(mem, row, col, bit_pos, int'(fault_class == 2)),
              $sformatf(
              "TF%s (%0d,%0d,%0d)", march_choose(fault_class == 2, "up", "down"), row, col, bit_pos
              ));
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
          if (vrow == row && vcol == col && vbit == bit_pos)
            vbit = (vbit + 1) % march_phys_bits(mem);
        end
        trigger = int'($urandom % 2);
        value   = int'($urandom % 2);
        if (fault_class == 4) trigger = 1;
        if (fault_class == 5) trigger = 0;
        march_note(mem, abr_dpi_fault_coupling(
                   mem,
                   (fault_class < 6) ? 0 : int'(fault_class) - 5,
                   row,
                   col,
                   bit_pos,
                   trigger,
                   vrow,
                   vcol,
                   vbit,
                   value
                   ), $sformatf(
                   "CF%s aggr (%0d,%0d,%0d) trig %0d vict (%0d,%0d,%0d) val %0d",
                   march_choose(
                       fault_class < 6, "in", march_choose(fault_class == 6, "id", "st")
                   ),
                   row,
                   col,
                   bit_pos,
                   trigger,
                   vrow,
                   vcol,
                   vbit,
                   value
                   ));
      end
    end
    8, 9, 10: begin
      row   = int'($urandom % march_phys_rows(mem));
      vrow  = (row + 1 + int'($urandom % (march_phys_rows(mem) - 1))) % march_phys_rows(mem);
      value = int'($urandom % 2);
      march_note(
          mem, abr_dpi_fault_decoder(mem, 0, int'(fault_class) - 8, row, vrow, value), $sformatf(
          "row decoder kind %0d from %0d to %0d value %0d", fault_class - 8, row, vrow, value));
    end
    default: begin
      col   = int'($urandom % ColMux);
      vcol  = (col + 1 + int'($urandom % (ColMux - 1))) % ColMux;
      value = int'($urandom % 2);
      march_note(
          mem, abr_dpi_fault_decoder(mem, 1, int'(fault_class) - 11, col, vcol, value), $sformatf(
          "column decoder kind %0d from %0d to %0d value %0d", fault_class - 11, col, vcol, value));
    end
  endcase
endfunction

// PREDICTION
function automatic int march_predict(input int mem, input march_cfg_t cfg, input bit test);
  int count;
  int group;
  abr_dpi_march_clear_spares();
  for (int i = 0; i < 2; i++) begin
    void'(abr_dpi_march_row_spare(
        0, i, int'(march_loc_row[mem][i].en), march_loc_row[mem][i].addr
    ));
    void'(abr_dpi_march_col_spare(
        0, i, int'(march_loc_col[mem][i].en), 0, march_loc_col[mem][i].addr
    ));
  end
  if (mem < NumTagMems) begin
    group = mem / MemsPerGroup;
    for (int i = 0; i < 2; i++) begin
      void'(abr_dpi_march_row_spare(
          1, i, int'(march_glb_row[group][i].en), march_glb_row[group][i].addr
      ));
      void'(abr_dpi_march_col_spare(
          1,
          i,
          int'(march_com_col[group][i].en),
          march_com_col[group][i].block,
          march_com_col[group][i].addr
      ));
    end
  end
  foreach (march_program[i]) abr_dpi_march_program(i, int'(march_program[i]));

  count = abr_dpi_march_predict(
      mem,
      int'(cfg.algo),
      int'(cfg.fast_col),
      int'(cfg.complement),
      int'(cfg.bg),
      int'(cfg.retention),
      int'(test)
  );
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
  tb_error($sformatf(
           "mem %0d: no placement of %s that %s detects",
           mem,
           march_class_names[fault_class],
           march_cfg_text(
               cfg
           )
           ));
endfunction

// REPAIR REGISTERS
typedef struct {
  abr_rep_kind_e kind;
  int            target;
  int            spare;
  int            block;
  int            addr;
} march_repair_t;

march_repair_t march_repairs[$];

function automatic void march_add_repair(input abr_rep_kind_e kind, input int target,
                                         input int spare, input int block, input int addr);
  march_repairs.push_back('{kind, target, spare, block, addr});
  case (kind)
    RepLocRow: march_loc_row[target][spare] = '{1'b1, addr, 0};
    RepLocCol: march_loc_col[target][spare] = '{1'b1, addr, 0};
    RepGlbRow: march_glb_row[target][spare] = '{1'b1, addr, 0};
    default:   march_com_col[target][spare] = '{1'b1, addr, block};
  endcase
endfunction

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

task automatic march_write_repairs();
  logic [31:0] data;
  foreach (march_repairs[r]) begin
    abr_rep_rec_t rec;
    rec.kind   = march_repairs[r].kind;
    rec.target = MemW'(march_repairs[r].target);
    rec.spare  = march_repairs[r].spare[0];
    rec.block  = BlockW'(march_repairs[r].block);
    rec.addr   = LogRowW'(march_repairs[r].addr);
    march_open_access();
    reg_write(RegRepWr, 32'(rec));
    for (int i = 0; i < 100; i++) begin
      reg_read(RegRepStatus, data);
      if (!data[0]) break;
    end
    if (tb_mismatch(data[0])) tb_error($sformatf("repair record 0x%05h still busy", rec));
    if (tb_mismatch(data[1])) tb_error($sformatf("repair record 0x%05h refused", rec));
  end
  march_repairs.delete();
endtask

// Report record expected from a collar for spare index which
function automatic abr_fail_sum_t march_report_sum(input int mem, input int which);
  march_spare_t  spare;
  abr_fail_sum_t sum;
  bit            tag;
  tag   = mem < NumTagMems;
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
    sum.lo   = BitW'(spare.addr);
    sum.hi   = BitW'({spare.block[1:0], spare.addr[8]});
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
  run_setup(ModeTest, 1, cfg.budget, cfg.algo, mems, {
            24'd0, cfg.bg, 2'd0, cfg.complement, cfg.fast_col});
  reg_write(RegRetention, cfg.retention);
  march_open_access();
  rec_log.delete();
  run_start(err);
  if (tb_mismatch(err)) tb_error("CMD.START refused");
endtask

// Compare the records of every memory in mems with the prediction. When
// same_pass is set the four memories of a group ran together and must show
// the same record timing.
function automatic void march_compare(input string what, input march_cfg_t cfg,
                                      input logic [NumMems-1:0] mems, input bit same_pass,
                                      input bit contents);
  march_rec_t      seen      [NumMems] [$];
  longint unsigned seen_cycle[NumMems] [$];
  int              reports   [NumMems];

  // sort the log per memory
  for (int m = 0; m < NumMems; m++) reports[m] = 0;
  foreach (rec_log[i]) begin
    abr_fail_rec_t rec;
    int            m;
    rec = rec_log[i].rec;
    m   = int'(rec.mem);
    if (tb_mismatch(m >= NumMems || m % MemsPerGroup != rec_log[i].slot)) begin
      tb_error($sformatf("%s: record of mem %0d in slot %0d", what, m, rec_log[i].slot));
      continue;
    end
    if (tb_mismatch(!mems[m])) begin
      tb_error($sformatf("%s: record for mem %0d, which is not enabled", what, m));
      continue;
    end
    if (rec.report) begin
      abr_fail_sum_t want;
      int            which;
      which = reports[m] % 8;
      want  = march_report_sum(m, which);
      if (tb_mismatch(int'(rec.row) != which || rec.sum !== want))
        tb_error($sformatf(
                 "%s: mem %0d report %0d expected row %0d sum %05h, seen row %0d sum %05h",
                 what,
                 m,
                 reports[m],
                 which,
                 want,
                 rec.row,
                 rec.sum
                 ));
      reports[m]++;
      continue;
    end
    begin
      march_rec_t    entry;
      abr_fail_sum_t summary;
      summary     = rec.sum;
      entry.row   = int'(rec.row);
      entry.col   = int'(rec.col);
      entry.test  = int'(rec.test);
      entry.lo    = int'(summary.lo);
      entry.hi    = int'(summary.hi);
      entry.multi = int'(summary.multi);
      entry.cycle = 0;
      entry.elem  = 0;
      if (tb_mismatch(!summary.fail))
        tb_error(
            $sformatf(
            "%s: mem %0d record without its fail bit (row %0d col %0d)", what, m, rec.row, rec.col
            ));
      seen[m].push_back(entry);
      seen_cycle[m].push_back(rec_log[i].cycle);
    end
  end

  for (int m = 0; m < NumMems; m++) begin
    int count;
    if (!mems[m]) continue;
    if (tb_mismatch(reports[m] != 8))
      tb_error($sformatf("%s: mem %0d gave %0d report records, expected 8", what, m, reports[m]));
    count = (seen[m].size() < march_pred[m].size()) ? seen[m].size() : march_pred[m].size();
    for (int i = 0; i < count; i++) begin
      march_rec_t want, got;
      want = march_pred[m][i];
      got  = seen[m][i];
      if (tb_mismatch(
              got.row != want.row || got.col != want.col || got.test != want.test ||
              got.lo != want.lo || got.hi != want.hi || got.multi != want.multi
          )) begin
        tb_error($sformatf(
                 {
                   "%s: mem %0d record %0d expected row %0d col %0d test %0d lo %0d ",
                   "hi %0d multi %0d (element %0d), seen row %0d col %0d test %0d ",
                   "lo %0d hi %0d multi %0d; %s; faults: %s"
                 },
                 what,
                 m,
                 i,
                 want.row,
                 want.col,
                 want.test,
                 want.lo,
                 want.hi,
                 want.multi,
                 want.elem,
                 got.row,
                 got.col,
                 got.test,
                 got.lo,
                 got.hi,
                 got.multi,
                 march_cfg_text(
                     cfg
                 ),
                 march_fault_text(
                     m
                 )
                 ));
        break;
      end
      // Records keep the engine's cycle spacing, pauses included
      if (i == 0) begin
        march_rec_offset[m] = int'(seen_cycle[m][0]) - want.cycle;
      end else if (tb_mismatch(int'(seen_cycle[m][i]) - want.cycle != march_rec_offset[m])) begin
        tb_error($sformatf(
                 {
                   "%s: mem %0d record %0d (row %0d col %0d element %0d) at cycle ",
                   "%0d, expected %0d from the first record's timing; %s"
                 },
                 what,
                 m,
                 i,
                 want.row,
                 want.col,
                 want.elem,
                 seen_cycle[m][i],
                 march_rec_offset[m] + want.cycle,
                 march_cfg_text(
                     cfg
                 )
                 ));
        break;
      end
    end
    if (tb_mismatch(seen[m].size() != march_pred[m].size())) begin
      string next;
      next = "";
      if (seen[m].size() > count)
        next = $sformatf(
            ", first extra row %0d col %0d lo %0d",
            seen[m][count].row,
            seen[m][count].col,
            seen[m][count].lo
        );
      else
        next = $sformatf(
            ", first missing row %0d col %0d lo %0d element %0d",
            march_pred[m][count].row,
            march_pred[m][count].col,
            march_pred[m][count].lo,
            march_pred[m][count].elem
        );
      tb_error($sformatf(
               "%s: mem %0d gave %0d records, expected %0d%s; %s; faults: %s",
               what,
               m,
               seen[m].size(),
               march_pred[m].size(),
               next,
               march_cfg_text(
                   cfg
               ),
               march_fault_text(
                   m
               )
               ));
    end
    if (tb_mismatch(contents && abr_dpi_march_state_diff(m) != 0))
      tb_error($sformatf(
               "%s: mem %0d array contents differ from the prediction in %0d cells; %s",
               what,
               m,
               abr_dpi_march_state_diff(
                   m
               ),
               march_cfg_text(
                   cfg
               )
               ));
  end

  // Memories of a group that ran together fail in the same cycles
  if (same_pass) begin
    for (int m = 0; m < NumMems; m++) begin
      int first;
      first = m - m % MemsPerGroup;
      for (int f = first; f < m; f++) begin
        if (tb_mismatch(
                mems[f] && mems[m] && march_pred[f].size() != 0 && march_pred[m].size() != 0 &&
                seen[f].size() != 0 && seen[m].size() != 0 &&
                march_rec_offset[f] != march_rec_offset[m]
            )) begin
          tb_error($sformatf(
                   "%s: mems %0d and %0d of one group are %0d cycles apart",
                   what,
                   f,
                   m,
                   march_rec_offset[m] - march_rec_offset[f]
                   ));
          break;
        end
      end
    end
  end

  if (tb_mismatch(abr_dpi_bad_accesses() != 0))
    tb_error($sformatf(
             "%s: %0d array accesses outside the physical rows", what, abr_dpi_bad_accesses()));
  for (int m = 0; m < NumMems; m++)
  if (mems[m])
    tb_info($sformatf("%s: mem %0d %0d records compared", what, m, march_pred[m].size()));
endfunction

// A test-only run ends every memory in pass or fail, and a stopped group in
// not run with STATUS.STOPPED set.
task automatic march_status(input string what, input logic [NumMems-1:0] mems, input bit stopped);
  logic [NumMems-1:0] done, fail;
  logic            [31:0] data;
  abr_mem_info_t          info;
  abr_mem_status_e        want;
  run_summary(done, fail);
  for (int m = 0; m < NumMems; m++) begin
    if (tb_mismatch(done[m] !== (mems[m] && !stopped)))
      tb_error($sformatf("%s: DONE of mem %0d is %0b", what, m, done[m]));
    if (tb_mismatch(mems[m] && !stopped && fail[m] !== (march_pred[m].size() != 0)))
      tb_error($sformatf(
               "%s: FAIL of mem %0d is %0b with %0d predicted records",
               what,
               m,
               fail[m],
               march_pred[m].size()
               ));
  end
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m] || (!stopped && m % 5 != 0)) continue;
    mem_status(m, info);
    want = stopped ? StNotRun : (march_pred[m].size() != 0) ? StFail : StPass;
    if (tb_mismatch(info.state != want))
      tb_error($sformatf("%s: mem %0d state %0d, expected %0d", what, m, info.state, want));
  end
  reg_read(RegStatus, data);
  if (tb_mismatch(data[StatusStopped] !== stopped))
    tb_error($sformatf("%s: STATUS.STOPPED is %0b", what, data[StatusStopped]));
endtask

function automatic logic [NumMems-1:0] march_group_mask(input int group);
  return NumMems'(4'hF) << (group * MemsPerGroup);
endfunction

function automatic march_cfg_t march_default_cfg(input abr_algo_e algo);
  march_cfg_t cfg;
  cfg.algo       = algo;
  cfg.fast_col   = 1'b0;
  cfg.complement = 1'b0;
  cfg.bg         = 4'b0001;
  cfg.retention  = 40;
  cfg.budget     = 8;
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

// TESTS
// Each test is a list of runs. A setup function injects the faults and picks
// the settings of one run, and a check function adds what the run needs
// beyond the record comparison.
typedef enum {
  MarchFaultClasses,
  MarchAll,
  MarchSameCycle,
  MarchProgram,
  MarchRetention,
  MarchStop,
  MarchSteering
} march_test_e;

// Fault classes per algorithm and shape. Four runs cover both orders with and
// without complement over the four backgrounds, one at a time for the large tag
// banks and in sets for the others. Each memory of the group gets one fault
// class per run, so the fourteen classes all appear in every shape.
function automatic void march_classes_setup(input int run, input abr_algo_e algo, input int group,
                                            output march_cfg_t cfg);
  logic [3:0] bgs    [4] = '{4'b0011, 4'b0100, 4'b1000, 4'b1101};
  logic [3:0] tag_bgs[4] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000};
  cfg            = march_default_cfg(algo);
  cfg.fast_col   = run[0];
  cfg.complement = run[1];
  cfg.bg         = (group < int'(NumTagGroups)) ? tag_bgs[run] : bgs[run];
  cfg.retention  = 30 + run * 7;
  for (int slot = 0; slot < MemsPerGroup; slot++)
  march_inject_detected(group * MemsPerGroup + slot, (run * MemsPerGroup + slot) % MarchClasses,
                        cfg);
endfunction

// Every memory, lightly: one stuck cell each and all twelve groups
int march_last_read_mems[3] = '{0, 33, 47};

function automatic void march_all_setup(output march_cfg_t cfg);
  cfg    = march_default_cfg(AlgoMarchCm);
  cfg.bg = 4'b0010;
  for (int m = 0; m < NumMems; m++) begin
    int row, col, bit_pos;
    march_pick_cell(m, row, col, bit_pos);
    march_note(m, abr_dpi_fault_stuck(m, row, col, bit_pos, m % 2), $sformatf(
               "SA%0d (%0d,%0d,%0d)", m % 2, row, col, bit_pos));
  end

  // The last read of the run fails in one memory per shape, so the final
  // records must still arrive after the engine is done.
  foreach (march_last_read_mems[i]) begin
    int m;
    m = march_last_read_mems[i];
    march_note(m, abr_dpi_fault_stuck(m, march_phys_rows(m) - 1, ColMux - 1, 0, 1), $sformatf(
               "SA1 at the last word (%0d,3,0)", march_phys_rows(m) - 1));
  end
endfunction

// All four memories of a group in one cycle. A dead column select fails every
// read of that column in the four memories at once, and identical stuck cells
// add single-bit records in the same cycles.
function automatic void march_same_cycle_setup(output march_cfg_t cfg);
  cfg            = march_default_cfg(AlgoMarchSs);
  cfg.complement = 1'b1;
  cfg.budget     = 4;
  for (int group = 1; group < NumGroups; group += 9) begin
    for (int slot = 0; slot < MemsPerGroup; slot++) begin
      int m;
      m = group * MemsPerGroup + slot;
      march_note(m, abr_dpi_fault_decoder(m, 1, 2, 2, 0, 1), "column 2 selects nothing");
      march_note(m, abr_dpi_fault_stuck(m, 7, 1, 3, 1), "SA1 (7,1,3)");
      march_note(m, abr_dpi_fault_stuck(m, 7, 3, 40, 0), "SA0 (7,3,40)");
    end
  end
endfunction

function automatic void march_same_cycle_check(input string name);
  for (int group = 1; group < NumGroups; group += 9) begin
    int first;
    first = group * MemsPerGroup;
    for (int slot = 1; slot < MemsPerGroup; slot++)
    if (tb_mismatch(
            march_pred[first+slot].size() != march_pred[first].size() ||
            march_rec_offset[first+slot] != march_rec_offset[first]
        ))
      tb_error($sformatf(
               "%s: group %0d slot %0d records not in the cycles of slot 0", name, group, slot));
  end
endfunction

// Programmed algorithm. Element encodings exercise the either and reserved
// directions, the clamped operation counts, checkerboard data and a pause. The
// second program has no last element and must end after element 15.
function automatic logic [20:0] march_elem(input bit last, input bit pause, input bit chk,
                                           input int dir, input int num_ops, input string ops);
  logic [20:0] word;
  int          op;
  word = {last, pause, chk, 2'(dir), 3'(num_ops), 13'd0};
  op   = 0;
  for (int i = 0; i + 1 < ops.len(); i += 3) begin
    word[2*op+1] = ops[i] == "w";
    word[2*op]   = ops[i+1] == "1";
    op++;
  end
  return word;
endfunction

function automatic void march_program_setup(input int run, output march_cfg_t cfg,
                                            output logic [NumMems-1:0] mems);
  int first;
  cfg = march_default_cfg(AlgoProgram);
  march_program.delete();
  if (run == 0) begin
    cfg.bg        = 4'b0101;
    cfg.retention = 25;
    march_program.push_back(march_elem(0, 0, 0, 2, 1, "w1"));
    march_program.push_back(march_elem(0, 0, 0, 0, 4, "r1 w0 r0 w0"));
    march_program.push_back(march_elem(0, 1, 0, 1, 3, "r0 w1 r1"));
    march_program.push_back(march_elem(0, 0, 0, 3, 0, "r1"));
    march_program.push_back(march_elem(0, 0, 1, 0, 2, "w0 r0"));
    march_program.push_back(march_elem(0, 0, 1, 1, 7, "r0 w1 r1 w1 r1 w0"));
    march_program.push_back(march_elem(1, 0, 1, 2, 1, "r0"));
    mems = march_group_mask(9);
  end else begin
    march_program.push_back(march_elem(0, 0, 0, 0, 1, "w0"));
    for (int e = 1; e < UcodeProgDepth; e++)
    march_program.push_back(march_elem(0, 0, 0, e % 3, 2, march_choose(e % 2 == 1, "r0 w1", "r1 w0")
                            ));
    mems = march_group_mask(11);
  end
  first = (run == 0) ? 36 : 44;
  for (int slot = 0; slot < MemsPerGroup; slot++)
  march_inject_detected(first + slot, (slot * 3 + run * 5 + 1) % MarchClasses, cfg);
endfunction

// Retention pause. Stuck cells at the first address give one record at the
// start of each read element, so the gap between the two records is the
// length of element 1 plus the pause.
function automatic void march_retention_setup(input int run, output march_cfg_t cfg);
  cfg           = march_default_cfg(AlgoRetention);
  cfg.retention = (run == 0) ? 137 : 1000;
  march_note(40, abr_dpi_fault_stuck(40, 0, 0, 9, 1), "SA1 (0,0,9)");
  march_note(40, abr_dpi_fault_stuck(40, 0, 0, 10, 0), "SA0 (0,0,10)");
endfunction

function automatic void march_retention_check(input string name, input march_cfg_t cfg);
  int     words;
  int     firsts;
  longint measured;
  if (march_pred[40].size() != 2) begin
    tb_error($sformatf(
             "%s: expected two records per run, predicted %0d", name, march_pred[40].size()));
    return;
  end
  firsts   = 0;
  measured = 0;
  foreach (rec_log[i]) begin
    if (rec_log[i].rec.mem != 40 || rec_log[i].rec.report) continue;
    measured = (firsts == 0) ? -longint'(rec_log[i].cycle) : measured + longint'(rec_log[i].cycle);
    firsts++;
  end

  // element 1 reads and writes every word
  words = march_phys_rows(40) * ColMux;
  measured -= 2 * words;
  if (tb_mismatch(firsts != 2 || measured != longint'(cfg.retention)))
    tb_error($sformatf(
             "%s: pause measured %0d cycles over %0d records, RETENTION is %0d",
             name,
             measured,
             firsts,
             cfg.retention
             ));
  tb_info($sformatf("%s: pause measured %0d cycles", name, measured));
endfunction

// Stop at an element boundary. A word at the start, the middle and the end of
// the address range holds a stuck-at 0 and a stuck-at 1 cell, so every read
// element fails at its first, middle and last word. The stop goes in at the
// middle record of element 3, so the run must finish that element and report
// nothing from element 4.
localparam int unsigned MarchStopElem = 3;

function automatic void march_stop_setup(output march_cfg_t cfg);
  cfg    = march_default_cfg(AlgoMarchCm);
  cfg.bg = 4'b0011;
  march_note(20, abr_dpi_fault_stuck(20, 0, 0, 5, 0), "SA0 (0,0,5)");
  march_note(20, abr_dpi_fault_stuck(20, 0, 0, 6, 1), "SA1 (0,0,6)");
  march_note(20, abr_dpi_fault_stuck(20, 258, 1, 40, 0), "SA0 (258,1,40)");
  march_note(20, abr_dpi_fault_stuck(20, 258, 1, 81, 1), "SA1 (258,1,81)");
  march_note(20, abr_dpi_fault_stuck(20, 515, 3, 1, 0), "SA0 (515,3,1)");
  march_note(20, abr_dpi_fault_stuck(20, 515, 3, 82, 1), "SA1 (515,3,82)");
endfunction

// March C- operations per word in elements 0 to 3, each reaching the array
function automatic longint march_stop_accesses();
  return longint'(march_phys_rows(20) * ColMux * (1 + 2 + 2 + 2));
endfunction

// Records of mem 20 to wait for before the stop
function automatic int march_stop_point();
  foreach (march_pred[20][i])
  if (march_pred[20][i].elem == MarchStopElem && march_pred[20][i].row == 258) return i + 1;
  return -1;
endfunction

function automatic int march_seen(input int mem);
  int count;
  count = 0;
  foreach (rec_log[i]) if (rec_log[i].rec.mem == mem && !rec_log[i].rec.report) count++;
  return count;
endfunction

// Only the records up to the boundary are kept in the prediction; the array
// contents after a stop are not compared.
function automatic void march_stop_trim(input string name);
  int kept;
  kept = 0;
  foreach (march_pred[20][i]) if (march_pred[20][i].elem <= MarchStopElem) kept++;
  if (kept >= march_pred[20].size() || march_pred[20][kept].elem != MarchStopElem + 1)
    tb_error($sformatf(
             "%s: no record predicted at the start of element %0d", name, MarchStopElem + 1));
  while (march_pred[20].size() > kept) void'(march_pred[20].pop_back());
endfunction

// Steering. Spares enabled over REP_WR serve their logical addresses in the
// test pass. Faults in used spare cells fail at the logical row and bit they
// serve, faults in the replaced normal cells are never seen, and operations on
// a used spare row are dropped.
function automatic void march_steering_setup(output march_cfg_t cfg);
  cfg          = march_default_cfg(AlgoMarchCm);
  cfg.bg       = 4'b1010;
  cfg.fast_col = 1'b1;

  // tag group 3 (mems 12 to 15); row 100 of every block is on global row 0
  march_add_repair(RepLocRow, 12, 0, 0, 100);
  march_add_repair(RepGlbRow, 3, 0, 0, 100);
  march_add_repair(RepGlbRow, 3, 1, 0, 200);
  march_add_repair(RepLocCol, 12, 0, 0, 17);
  march_add_repair(RepComCol, 3, 0, 1, 60);
  march_add_repair(RepComCol, 3, 1, 2, 5);
  march_add_repair(RepLocRow, 15, 1, 0, 511);
  march_add_repair(RepLocCol, 15, 0, 0, 79);
  march_note(12, abr_dpi_fault_stuck(12, 514, 1, 30, 1), "SA1 global row 0 (514,1,30)");
  march_note(12, abr_dpi_fault_stuck(12, 512, 2, 31, 0), "SA0 shadowed local row 0 (512,2,31)");
  march_note(12, abr_dpi_fault_stuck(12, 100, 0, 32, 1), "SA1 replaced row (100,0,32)");
  march_note(12, abr_dpi_fault_stuck(12, 40, 3, 80, 1), "SA1 local column slot (40,3,80)");
  march_note(12, abr_dpi_fault_stuck(12, 41, 3, 17, 0), "SA0 replaced bit (41,3,17)");
  march_note(12, abr_dpi_fault_transition(12, 515, 2, 17, 1), "TFup global row 1 (515,2,17)");
  march_note(13, abr_dpi_fault_stuck(13, 300, 1, 81, 0), "SA0 common column 0 slot (300,1,81)");
  march_note(13, abr_dpi_fault_stuck(13, 301, 1, 80, 1), "SA1 unused local slot (301,1,80)");
  march_note(13, abr_dpi_fault_stuck(13, 515, 0, 7, 0), "SA0 global row 1 (515,0,7)");
  march_note(14, abr_dpi_fault_stuck(14, 513, 0, 82, 1), "SA1 spare row, common slot (513,0,82)");
  march_note(14, abr_dpi_fault_stuck(14, 10, 2, 81, 1), "SA1 common 0 slot of block 1 (10,2,81)");
  march_note(14, abr_dpi_fault_coupling(14, 0, 201, 1, 3, 1, 514, 1, 3, 0),
             "CFin aggr (201,1,3) vict global row 0 (514,1,3)");
  march_note(15, abr_dpi_fault_stuck(15, 513, 3, 79, 0),
             "SA0 local row 1, replaced bit (513,3,79)");
  march_note(15, abr_dpi_fault_stuck(15, 513, 3, 80, 1), "SA1 local row 1, local slot (513,3,80)");
  march_note(15, abr_dpi_fault_stuck(15, 511, 1, 5, 1), "SA1 replaced row (511,1,5)");

  // data buffer group 9 (mems 36 to 39)
  march_add_repair(RepLocRow, 36, 0, 0, 3);
  march_add_repair(RepLocRow, 36, 1, 0, 127);
  march_add_repair(RepLocCol, 36, 0, 0, 0);
  march_add_repair(RepLocCol, 36, 1, 0, 143);
  march_add_repair(RepLocCol, 38, 1, 0, 70);
  march_note(36, abr_dpi_fault_stuck(36, 128, 0, 144, 1), "SA1 local row 0 slot 0 (128,0,144)");
  march_note(36, abr_dpi_fault_stuck(36, 129, 3, 2, 0), "SA0 local row 1 (129,3,2)");
  march_note(36, abr_dpi_fault_decoder(36, 0, 2, 3, 0, 1), "replaced row 3 selects nothing");
  march_note(37, abr_dpi_fault_stuck(37, 129, 1, 145, 0), "SA0 unused row and slot (129,1,145)");
  march_note(38, abr_dpi_fault_stuck(38, 60, 2, 145, 1), "SA1 local slot 1 (60,2,145)");
  march_note(38, abr_dpi_fault_stuck(38, 61, 2, 70, 0), "SA0 replaced bit (61,2,70)");
  march_note(39, abr_dpi_fault_transition(39, 128, 1, 144, 0), "TFdown unused corner (128,1,144)");
endfunction

// The model itself must place the steered faults at logical addresses
function automatic void march_steering_check(input string name);
  bit found_global, found_common, found_local_col;
  found_global    = 1'b0;
  found_common    = 1'b0;
  found_local_col = 1'b0;
  foreach (march_pred[12][i]) begin
    if (march_pred[12][i].row == 100 && march_pred[12][i].lo == 30) found_global = 1'b1;
    if (march_pred[12][i].row == 40 && march_pred[12][i].lo == 17) found_local_col = 1'b1;
  end
  foreach (march_pred[13][i])
  if (march_pred[13][i].row == 300 && march_pred[13][i].lo == 60) found_common = 1'b1;
  tb_check(found_global && found_common && found_local_col, $sformatf(
           "%s: prediction lacks a steered failure (%0b%0b%0b)",
           name,
           found_global,
           found_common,
           found_local_col
           ));
endfunction

function automatic void march_setup(input march_test_e test, input int run, input abr_algo_e algo,
                                    input int group, output march_cfg_t cfg,
                                    output logic [NumMems-1:0] mems);
  abr_dpi_fault_clear(-1);
  for (int m = 0; m < NumMems; m++) march_faults[m].delete();
  mems = (group >= 0) ? march_group_mask(group) : '0;
  case (test)
    MarchFaultClasses: march_classes_setup(run, algo, group, cfg);
    MarchAll: begin
      march_all_setup(cfg);
      mems = '1;
    end
    MarchSameCycle: begin
      march_same_cycle_setup(cfg);
      mems = march_group_mask(1) | march_group_mask(10);
    end
    MarchProgram: march_program_setup(run, cfg, mems);
    MarchRetention: begin
      march_retention_setup(run, cfg);
      mems = march_group_mask(10);
    end
    MarchStop: begin
      march_stop_setup(cfg);
      mems = march_group_mask(5);
    end
    default: begin
      march_steering_setup(cfg);
      mems = march_group_mask(3) | march_group_mask(9);
    end
  endcase
endfunction

// STOP AT THE OPENING REPORTS
// A stop is sent a few cycles after the engine of the tracker group starts,
// one more cycle in each run, so that it lands in the load cycle, in the
// report commands and at last in the first element, which then completes. The reports always complete, the
// March ends at an element boundary, and the group is left not run.
task automatic march_stop_reports();
  localparam int unsigned Group = 10;
  logic        [NumMems-1:0] mems;
  march_cfg_t                cfg;
  longint                    accesses_at[MemsPerGroup];
  longint                    last_done;
  longint                    bounds     [           $];
  longint                    words;
  int unsigned               starts;
  int                        waited;
  int                        in_reports;

  march_reset_spares();
  march_clear_all();
  march_program.delete();
  abr_dpi_mem_fill(-1, 2, 32'h5A);
  wait_loaded();
  mems       = march_group_mask(Group);
  cfg        = march_default_cfg(AlgoMarchCm);
  cfg.budget = 8;

  // March C- words written or read up to the end of each element but the last
  words      = longint'(march_phys_rows(Group * MemsPerGroup) * ColMux);
  bounds     = '{0, words, 3 * words, 5 * words, 7 * words, 9 * words};
  last_done  = 0;
  in_reports = 0;

  // The sweep ends with the first stop that lets element 0 run
  for (int delay = 0; delay < 40 && last_done == 0; delay++) begin
    string what;
    int    reports[MemsPerGroup];
    what = $sformatf("stop %0d cycles after the engine start", delay);
    for (int b = 0; b < MemsPerGroup; b++) begin
      accesses_at[b] = abr_dpi_access_count(Group * MemsPerGroup + b);
      reports[b]     = 0;
    end
    starts = eng_starts;
    march_start(cfg, mems);
    waited = 0;
    while (eng_starts == starts && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (eng_starts == starts) tb_fatal($sformatf("%s: no engine started", what));
    repeat (delay) @(posedge clk);
    reg_write(RegCmd, 32'h2);
    run_wait();

    foreach (rec_log[i]) begin
      abr_fail_rec_t rec;
      int            b;
      rec = rec_log[i].rec;
      b   = int'(rec.mem) - Group * MemsPerGroup;
      if (tb_mismatch(b < 0 || b >= MemsPerGroup)) begin
        tb_error($sformatf("%s: record of memory %0d", what, rec.mem));
        continue;
      end
      if (tb_mismatch(!rec.report)) begin
        tb_error($sformatf("%s: failure record of fault-free memory %0d", what, rec.mem));
        continue;
      end
      if (tb_mismatch(
              int'(rec.row) != reports[b] % 8 || rec.sum !== march_report_sum(
                  int'(rec.mem), reports[b] % 8)
          ))
        tb_error($sformatf(
                 "%s: memory %0d report %0d is row %0d sum %05h",
                 what,
                 rec.mem,
                 reports[b],
                 rec.row,
                 rec.sum
                 ));
      reports[b]++;
    end

    for (int b = 0; b < MemsPerGroup; b++) begin
      longint done;
      done = abr_dpi_access_count(Group * MemsPerGroup + b) - accesses_at[b];
      if (tb_mismatch(reports[b] != 0 && reports[b] != 8))
        tb_error($sformatf("%s: memory %0d gave %0d of its 8 reports", what, b, reports[b]));
      if (tb_mismatch(done > 0 && reports[b] != 8))
        tb_error($sformatf("%s: memory %0d accessed without its reports", what, b));
      if (tb_mismatch(!(done inside {bounds})))
        tb_error($sformatf(
                 "%s: memory %0d stopped after %0d accesses, not at an element end", what, b, done
                 ));
      if (tb_mismatch(b == 0 && done < last_done))
        tb_error($sformatf(
                 "%s: %0d accesses, fewer than the %0d of an earlier stop", what, done, last_done));
      if (b == 0) begin
        last_done = done;
        if (reports[b] == 8 && done == 0) in_reports++;
      end
    end
    march_status(what, mems, 1'b1);
  end
  tb_info($sformatf(
          "%0d stops ended the run after the reports and before the first element", in_reports));
  tb_check(
      last_done == words, $sformatf(
      "a stop 40 cycles into the run ended it after %0d accesses, not after element 0", last_done));
endtask

// DISPATCH
// Every task with timing is called from one place, because Verilator inlines
// tasks into the dispatching process and each call site adds to its size.
task automatic march_dispatch(input string name, output bit found);
  march_test_e test;
  abr_algo_e   algo;
  int          group;
  int          runs;
  int unsigned seed;
  found = 1'b1;
  test  = MarchFaultClasses;
  algo  = AlgoMarchCm;
  group = -1;
  runs  = 1;
  seed  = 0;
  case (name)
    "march_cm_tag": begin
      algo  = AlgoMarchCm;
      group = 0;
      seed  = 32'h101;
    end
    "march_cm_dbuf": begin
      algo  = AlgoMarchCm;
      group = 8;
      seed  = 32'h102;
    end
    "march_cm_trk": begin
      algo  = AlgoMarchCm;
      group = 10;
      seed  = 32'h103;
    end
    "march_ss_tag": begin
      algo  = AlgoMarchSs;
      group = 2;
      seed  = 32'h201;
    end
    "march_ss_dbuf": begin
      algo  = AlgoMarchSs;
      group = 9;
      seed  = 32'h202;
    end
    "march_ss_trk": begin
      algo  = AlgoMarchSs;
      group = 11;
      seed  = 32'h203;
    end
    "march_chk_tag": begin
      algo  = AlgoChecker;
      group = 4;
      seed  = 32'h301;
    end
    "march_chk_dbuf": begin
      algo  = AlgoChecker;
      group = 8;
      seed  = 32'h302;
    end
    "march_chk_trk": begin
      algo  = AlgoChecker;
      group = 10;
      seed  = 32'h303;
    end
    "march_ret_tag": begin
      algo  = AlgoRetention;
      group = 6;
      seed  = 32'h401;
    end
    "march_ret_dbuf": begin
      algo  = AlgoRetention;
      group = 9;
      seed  = 32'h402;
    end
    "march_ret_trk": begin
      algo  = AlgoRetention;
      group = 11;
      seed  = 32'h403;
    end
    "march_all_mems": begin
      test = MarchAll;
      seed = 32'h41;
    end
    "march_same_cycle": begin
      test = MarchSameCycle;
      seed = 32'h51;
    end
    "march_program": begin
      test = MarchProgram;
      runs = 2;
      seed = 32'h61;
    end
    "march_retention_pause": begin
      test = MarchRetention;
      runs = 2;
      seed = 32'h71;
    end
    "march_stop": begin
      test = MarchStop;
      seed = 32'h81;
    end
    "march_steering": begin
      test = MarchSteering;
      seed = 32'h91;
    end
    "march_stop_reports": begin
      march_stop_reports();
      return;
    end
    default: found = 1'b0;
  endcase
  if (!found) return;
  if (test == MarchFaultClasses) runs = 4;

  void'($urandom(seed));
  march_reset_spares();
  march_clear_all();
  march_program.delete();
  march_repairs.delete();
  abr_dpi_mem_fill(-1, 2, int'(seed));
  wait_loaded();

  for (int run = 0; run < runs; run++) begin
    march_cfg_t               cfg;
    logic       [NumMems-1:0] mems;
    string                    what;
    int                       stop_at;
    longint                   accesses;
    what = (runs > 1) ? $sformatf("%s run %0d", name, run) : name;
    march_setup(test, run, algo, group, cfg, mems);
    march_write_repairs();
    for (int m = 0; m < NumMems; m++) if (mems[m]) void'(march_predict(m, cfg, 1'b1));
    accesses = abr_dpi_access_count(20);
    march_start(cfg, mems);

    if (test == MarchStop) begin
      stop_at = march_stop_point();
      for (int waited = 0; waited < 200000 && march_seen(20) < stop_at; waited++) @(posedge clk);
      if (tb_mismatch(stop_at < 0 || march_seen(20) != stop_at))
        tb_error($sformatf(
                 "%s: %0d records seen when waiting for %0d", what, march_seen(20), stop_at));
      reg_write(RegCmd, 32'h2);
    end

    run_wait();
    if (test == MarchStop) begin
      march_stop_trim(what);
      accesses = abr_dpi_access_count(20) - accesses;
      if (tb_mismatch(accesses != march_stop_accesses()))
        tb_error($sformatf(
                 "%s: %0d array accesses, %0d up to the end of element %0d",
                 what,
                 accesses,
                 march_stop_accesses(),
                 MarchStopElem
                 ));
    end
    march_compare(what, cfg, mems, cfg.budget >= MemsPerGroup, test != MarchStop);
    march_status(what, mems, test == MarchStop);
    if (test == MarchSameCycle) march_same_cycle_check(what);
    if (test == MarchRetention) march_retention_check(what, cfg);
    if (test == MarchSteering) march_steering_check(what);
  end
endtask
