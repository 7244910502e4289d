// Tag-group allocation tests

// C MODEL
import "DPI-C" abr_dpi_fault_io_stuck = function int group_dpi_io_stuck(
  input int mem,
  input int bit_pos,
  input int value);
import "DPI-C" abr_dpi_group_clear = function void group_dpi_clear();
import "DPI-C" abr_dpi_group_cell = function int group_dpi_cell(
  input int block,
  input int row,
  input int bit_pos);
import "DPI-C" abr_dpi_group_solve = function int group_dpi_solve(
  input int glb_free,
  input int com_free,
  input int loc_rows,
  input int loc_cols);
import "DPI-C" abr_dpi_group_spares = function int group_dpi_spares();
import "DPI-C" abr_dpi_group_glb_rows = function int group_dpi_glb_rows();
import "DPI-C" abr_dpi_group_com_bad = function int group_dpi_com_bad(
  input int block,
  input int slot);
import "DPI-C" abr_dpi_group_got_clear = function void group_dpi_got_clear();
import "DPI-C" abr_dpi_group_got_glb = function void group_dpi_got_glb(input int row);
import "DPI-C" abr_dpi_group_got_row = function void group_dpi_got_row(
  input int block,
  input int row);
import "DPI-C" abr_dpi_group_got_col = function void group_dpi_got_col(
  input int block,
  input int bit_pos);
import "DPI-C" abr_dpi_group_got_com = function void group_dpi_got_com(
  input int slot,
  input int block,
  input int bit_pos);
import "DPI-C" abr_dpi_group_check = function int group_dpi_check(
  input int glb_free,
  input int com_free,
  input int loc_rows,
  input int loc_cols);

// Bit that common column 0 of block 0 serves before the run
localparam int GroupHeldBit = 33;

// GroupCap of the abr_top instance, 2000 unless the build overrides it
localparam int unsigned GroupCapBuilt = GroupCap;
// Every tag-group allocation with a failing block takes longer than this
localparam int unsigned GroupCapShort = 64;

// SPARE STATE OF A TAG GROUP
typedef struct {
  bit en;
  int addr;
  int block;
} group_spare_t;

typedef struct {
  group_spare_t loc_row[MemsPerGroup][TagLocRows];
  group_spare_t loc_col[MemsPerGroup];
  group_spare_t glb_row[TagGlbRows];
  group_spare_t com_col[TagComCols];
} group_state_t;

group_state_t group_before;
group_state_t group_after;

// RUN DESCRIPTION
// A setup function fills one of these for every run of a test, the common
// flow runs it, and the check functions compare the outcome.
typedef enum {
  GroupWordLineGlobal,
  GroupSameCycleAll,
  GroupUsedGlobal,
  GroupUsedCommon,
  GroupWordLineCommonFree,
  GroupPartialNoGlobal,
  GroupCycleCap,
  GroupBlock0FiveSingles,
  GroupOneBlockNextCommon,
  GroupCommonSlot0Bad,
  GroupCapOneBlock
} group_test_e;

typedef struct {
  string              what;
  int                 group;
  logic [NumMems-1:0] mems;
  abr_algo_e          algo;
  logic [31:0]        runopt;
  bit                 records;    // compare the test records with the C model
  bit                 live_data;  // data in the blocks outside the run must survive it
  int                 glb_free;
  int                 com_free;
  int                 loc_rows;
  int                 loc_cols;
} group_run_t;

typedef struct {
  int block;
  int row;
  int bit_pos;
} group_cell_t;

typedef struct {
  int block;
  int slot;
} group_slot_t;

group_run_t group_cfg;
group_cell_t group_cells[$];  // logical failures the run must cover
group_slot_t group_bad_slots[$];  // common-column slots defective in a block
abr_rep_rec_t group_preload[$];  // spares enabled over REP_WR before the run
int group_c_result;
int group_c_spares;
int group_c_glb;
abr_mem_status_e group_want[MemsPerGroup];
logic [NumMems-1:0] group_done;
logic [NumMems-1:0] group_fail;
abr_mem_info_t group_info[MemsPerGroup];
int unsigned group_analysis;
int group_live_rows[$];
logic [MaxLogBits-1:0] group_live_data[MemsPerGroup][$];

// FAULTS
// Word line selecting nothing, so every bit of every physical position reads one
function automatic void group_word_line(input int mem, input int row);
  int rc;
  rc = tb_dpi_fault_decoder(mem, 0, 2, row, 0, 1);
  if (rc != 0) tb_error($sformatf("word-line fault refused: mem %0d row %0d", mem, row));
  for (int k = 0; k < int'(TagBits); k++) group_cell(mem % MemsPerGroup, row, k);
  repair_faulty[mem] = 1'b1;
  if (!(row inside {fn_hot_rows[mem]})) fn_hot_rows[mem].push_back(row);
endfunction

// Output bit stuck on every word, rows and spare rows alike
function automatic void group_io_stuck(input int mem, input int bit_pos, input int value);
  if (group_dpi_io_stuck(mem, bit_pos, value) != 0)
    tb_error($sformatf("stuck output refused: mem %0d bit %0d", mem, bit_pos));
  for (int r = 0; r < int'(TagRows); r++) group_cell(mem % MemsPerGroup, r, bit_pos);
  repair_faulty[mem] = 1'b1;
endfunction

// Logical stuck cell, listed for the solver when it lies in the logical space
function automatic void group_stuck(input int mem, input int row, input int col, input int bit_pos,
                                    input int value);
  repair_stuck(mem, row, col, bit_pos, value);
  if (row < int'(TagRows) && bit_pos < int'(TagBits)) group_cell(mem % MemsPerGroup, row, bit_pos);
endfunction

function automatic void group_cell(input int block, input int row, input int bit_pos);
  foreach (group_cells[i])
  if (group_cells[i].block == block && group_cells[i].row == row &&
        group_cells[i].bit_pos == bit_pos)
    return;
  group_cells.push_back('{block, row, bit_pos});
endfunction

// Exhaustive solver over the listed cells with the given free group spares,
// with or without the defective common-column slots
function automatic int group_model_solve(input int glb_free, input int com_free,
                                         input bit bad_slots);
  group_dpi_clear();
  foreach (group_cells[i])
  if (group_dpi_cell(group_cells[i].block, group_cells[i].row, group_cells[i].bit_pos) != 0)
    tb_error("C solver refused a cell");
  if (bad_slots)
    foreach (group_bad_slots[i])
    if (group_dpi_com_bad(group_bad_slots[i].block, group_bad_slots[i].slot) != 0)
      tb_error("C solver refused a defective slot");
  return group_dpi_solve(glb_free, com_free, group_cfg.loc_rows, group_cfg.loc_cols);
endfunction

// Exhaustive solution for the listed cells and the spares the run may use
function automatic void group_solve();
  group_c_result = group_model_solve(group_cfg.glb_free, group_cfg.com_free, 1'b1);
  if (group_c_result < 0) tb_error($sformatf("%s: map too large for the C solver", group_cfg.what));
  group_c_spares = group_dpi_spares();
  group_c_glb    = group_dpi_glb_rows();
  for (int b = 0; b < MemsPerGroup; b++) begin
    int m;
    m             = group_cfg.group * MemsPerGroup + b;
    group_want[b] = !repair_faulty[m] ? StPass : (group_c_result == 1) ? StRepaired : StUnrepair;
  end
endfunction

// Start of a run: the faults of the previous run stay, its records go
function automatic void group_new_run(input string what, input int group, input int blocks);
  group_cfg.what  = what;
  group_cfg.group = group;
  group_cfg.mems  = '0;
  for (int b = 0; b < MemsPerGroup; b++) if (blocks[b]) group_cfg.mems[group*MemsPerGroup+b] = 1'b1;
  group_cfg.algo      = AlgoMarchCm;
  group_cfg.runopt    = 32'h10;
  group_cfg.records   = 1'b0;
  group_cfg.live_data = 1'b0;
  group_cfg.glb_free  = int'(TagGlbRows);
  group_cfg.com_free  = int'(TagComCols);
  group_cfg.loc_rows  = int'(TagLocRows);
  group_cfg.loc_cols  = int'(TagLocCols);
  group_cells.delete();
  group_bad_slots.delete();
  group_preload.delete();
  repair_faulty      = '0;
  repair_check_cells = 1'b1;
endfunction

// SETUP
function automatic void group_setup(input group_test_e test, input int run);
  case (test)
    // One word line dead in all four blocks of group 2
    GroupWordLineGlobal: begin
      group_new_run("word line 137", 2, 4'hF);
      for (int m = 8; m < 12; m++) group_word_line(m, 137);
      repair_check_cells = 1'b0;
    end

    // Stuck outputs in every block fail every read of the r0 elements in the
    // four blocks at once. Blocks 0 and 1 need a common column each.
    GroupSameCycleAll: begin
      int io_mem[6] = '{12, 12, 13, 13, 14, 15};
      int io_bit[6] = '{3, 50, 17, 79, 40, 66};
      group_new_run("stuck outputs", 3, 4'hF);
      foreach (io_mem[i]) group_io_stuck(io_mem[i], io_bit[i], 1);
      repair_check_cells = 1'b0;
      group_cfg.records  = 1'b1;
      group_cfg.algo     = AlgoProgram;
      march_program.delete();
      march_program.push_back(march_elem(0, 0, 0, 2, 1, "w0"));
      march_program.push_back(march_elem(0, 0, 0, 0, 1, "r0"));
      march_program.push_back(march_elem(0, 0, 0, 1, 2, "r0 w1"));
      march_program.push_back(march_elem(1, 0, 0, 2, 1, "r1"));
      march_reset_spares();
      for (int m = 12; m < 16; m++) void'(march_predict(m, group_march_cfg(), 1'b1));
    end

    // With every local row already in use, word line 221 goes to global row
    // 0. Then global row 0 fails in block 1 at four bits of one word, which
    // only global row 1 can take.
    GroupUsedGlobal: begin
      if (run == 0) begin
        group_new_run("word line 221 with the local rows in use", 4, 4'hF);
        for (int m = 16; m < 20; m++) begin
          group_word_line(m, 221);
          for (int s = 0; s < TagLocRows; s++)
          group_preload.push_back(repair_rec(RepLocRow, m, s, 0, 400 + s));
        end
        repair_check_cells = 1'b0;
        group_cfg.loc_rows = 0;
      end else begin
        group_new_run("global row 0 fails again", 4, 4'hF);
        for (int k = 0; k < 4; k++) begin
          repair_stuck(17, int'(TagRows) + 2, 2, 4 + 16 * k, 1);
          group_cell(1, 221, 4 + 16 * k);
        end
        if (!(221 inside {fn_hot_rows[17]})) fn_hot_rows[17].push_back(221);
        repair_check_cells = 1'b0;
        // Local rows rank below global row 0 and the only column is taken
        group_cfg.glb_free = 1;
        group_cfg.loc_rows = 0;
      end
    end

    // Bits 9 and 61 of block 2 fail in five rows each, so they take the
    // local column and common column 0. Then the slot of common column 0
    // fails in five other rows, which only common column 1 can take. The
    // rows of a bit are read one after the other, so a bit turns must-repair
    // before its rows fill the bitmap.
    GroupUsedCommon: begin
      if (run == 0) begin
        group_new_run("bit lines 9 and 61", 5, 4'hF);
        for (int r = 0; r < 5; r++) begin
          group_stuck(22, 30 + r, 0, 9, 1);
          group_stuck(22, 40 + r, 1, 61, 1);
        end
      end else begin
        int served;
        served = group_after.com_col[0].addr;
        group_new_run("common column 0 fails again", 5, 4'hF);
        for (int r = 0; r < 5; r++) begin
          repair_stuck(22, 300 + 10 * r, r % ColMux, int'(TagBits) + 1, 1);
          group_cell(2, 300 + 10 * r, served);
        end
        repair_check_cells = 1'b0;
        group_cfg.com_free = 1;
        group_cfg.loc_cols = 0;
      end
    end

    // Word line 77 fails at every physical bit, spare slots included, while
    // block 3 needs the local column and both common columns. The rows of a
    // bit are read one after the other, as above.
    GroupWordLineCommonFree: begin
      int bits[3] = '{12, 45, 70};
      group_new_run("word line 77 and three bit lines", 6, 4'hF);
      for (int m = 24; m < 28; m++) group_word_line(m, 77);
      foreach (bits[i])
      for (int r = 0; r < 5; r++) group_stuck(27, 100 + 10 * i + r, 0, bits[i], 1);
      repair_check_cells = 1'b0;
    end

    // Block 1 of group 7 has three rows with four bad bits in one word. Alone
    // it is unrepairable, with the whole group a global row takes one row.
    GroupPartialNoGlobal: begin
      int rows[3] = '{60, 260, 460};
      if (run == 0) begin
        group_new_run("block 1 alone", 7, 4'h2);
        group_cfg.glb_free  = 0;
        group_cfg.live_data = 1'b1;
        group_live_rows     = '{60, 260, 460};
        foreach (rows[i]) for (int k = 0; k < 4; k++) group_stuck(29, rows[i], i, 10 + 17 * k, 1);
      end else begin
        group_new_run("whole group", 7, 4'hF);
        foreach (rows[i]) for (int k = 0; k < 4; k++) group_cell(1, rows[i], 10 + 17 * k);
        repair_faulty[29] = 1'b1;
      end
    end

    // Block 0 of group 1 fails at five single cells on five rows and five
    // bits, with the other blocks clean. Every spare kind is free.
    GroupBlock0FiveSingles: begin
      int rows[5] = '{20, 130, 245, 370, 490};
      int bits[5] = '{3, 19, 42, 58, 77};
      group_new_run("five single cells in block 0", 1, 4'hF);
      foreach (rows[i]) group_stuck(4, rows[i], i % ColMux, bits[i], i % 2);
    end

    // Block 0 of group 3 holds common column 0 from a record write. Block 2
    // runs alone with bit lines 9 and 61 five rows long, which its two local
    // rows cannot take, so one goes to the local column and the other needs
    // a common column. Only common column 1 is free.
    // The same run under a cycle cap of 64
    GroupOneBlockNextCommon, GroupCapOneBlock: begin
      group_new_run("block 2 alone beside common column 0 of block 0", 3, 4'h4);
      group_preload.push_back(repair_rec(RepComCol, 3, 0, 0, GroupHeldBit));
      group_cfg.glb_free  = 0;
      group_cfg.com_free  = 1;
      group_cfg.live_data = 1'b1;
      group_live_rows     = '{30, 44, 300};
      for (int r = 0; r < 5; r++) begin
        group_stuck(14, 30 + r, 0, 9, 1);
        group_stuck(14, 40 + r, 1, 61, 0);
      end
      tb_check(group_model_solve(0, 0, 1'b1) == 0,
               "C model repairs block 2 without a common column, so the map misses its case");
    end

    // The slot of common column 0 fails in blocks 2 and 3 of group 4, on
    // rows with no other failure. Each block has a bit line five rows long
    // and three single cells on three rows, so besides its local column and
    // local rows it needs one common column or one extra row. Counting alone
    // gives the two common columns, but only common column 1 is sound in
    // either block, so one block at least takes a leftover global row.
    GroupCommonSlot0Bad: begin
      group_new_run("common slot 0 defective in blocks 2 and 3", 4, 4'hF);
      for (int r = 0; r < 5; r++) begin
        group_stuck(18, 30 + r, 0, 9, 1);
        group_stuck(19, 50 + r, 0, 44, 1);
      end
      for (int r = 0; r < 3; r++) begin
        group_stuck(18, 100 + 100 * r, r, 20 + r, 1);
        group_stuck(19, 150 + 100 * r, r + 1, 25 + r, 0);
      end
      repair_stuck(18, 400, 0, int'(TagBits) + 1, 1);
      repair_stuck(18, 460, 2, int'(TagBits) + 1, 0);
      repair_stuck(19, 410, 1, int'(TagBits) + 1, 1);
      repair_stuck(19, 470, 3, int'(TagBits) + 1, 0);
      group_bad_slots.push_back('{2, 0});
      group_bad_slots.push_back('{3, 0});
      tb_check(group_model_solve(0, int'(TagComCols), 1'b0) == 1,
               "C model needs more than the two common columns when slot 0 is sound");
      tb_check(group_model_solve(0, int'(TagComCols), 1'b1) == 0,
               "C model repairs without a global row although slot 0 is defective");
    end

    // Three word lines fail in blocks 0 to 2 at four bits each, so the
    // allocation has to try global rows. Block 3 has no failure.
    default: begin
      group_new_run("three lines in three blocks", 0, 4'hF);
      for (int b = 0; b < 3; b++)
      for (int l = 0; l < 3; l++)
      for (int k = 0; k < 4; k++) group_stuck(b, 11 * (l + 1), l, 5 + b + 19 * k, 1);
    end
  endcase
  group_solve();
endfunction

function automatic march_cfg_t group_march_cfg();
  march_cfg_t cfg;
  cfg            = march_default_cfg(group_cfg.algo);
  cfg.fast_col   = group_cfg.runopt[0];
  cfg.complement = group_cfg.runopt[1];
  cfg.bg         = group_cfg.runopt[7:4];
  return cfg;
endfunction

// Runs of each test
function automatic int group_runs(input group_test_e test);
  return (test == GroupUsedGlobal || test == GroupUsedCommon || test == GroupPartialNoGlobal) ? 2 :
      1;
endfunction

// READBACK
task automatic group_read_state(input int group, output group_state_t state);
  quiesce(1'b1);
  for (int b = 0; b < MemsPerGroup; b++) begin
    for (int s = 0; s < TagLocRows; s++)
    group_query(repair_rec(RepLocRow, group * MemsPerGroup + b, s, 0, 0), state.loc_row[b][s]);
    group_query(repair_rec(RepLocCol, group * MemsPerGroup + b, 0, 0, 0), state.loc_col[b]);
  end
  for (int s = 0; s < TagGlbRows; s++)
    group_query(repair_rec(RepGlbRow, group, s, 0, 0), state.glb_row[s]);
  for (int s = 0; s < TagComCols; s++)
    group_query(repair_rec(RepComCol, group, s, 0, 0), state.com_col[s]);
endtask

task automatic group_query(input abr_rep_rec_t rec, output group_spare_t spare);
  logic [31:0] status;
  repair_query(rec, status);
  if (tb_mismatch(!status[2])) tb_error($sformatf("REP_SEL query 0x%05h found no spare", rec));
  spare.en    = status[3];
  spare.addr  = int'(status[24:16]);
  spare.block = int'(status[5:4]);
endtask

// CHECKS
function automatic bit group_is_new(input group_spare_t was, input group_spare_t now);
  return now.en && !was.en;
endfunction

function automatic string group_spares_text(input group_state_t state);
  string text;
  text = "";
  for (int s = 0; s < TagGlbRows; s++)
  if (state.glb_row[s].en) text = {text, $sformatf(" global%0d=row%0d", s, state.glb_row[s].addr)};
  for (int s = 0; s < TagComCols; s++)
  if (state.com_col[s].en)
    text = {
      text,
      $sformatf(" common%0d=block%0d/bit%0d", s, state.com_col[s].block, state.com_col[s].addr)
    };
  for (int b = 0; b < MemsPerGroup; b++) begin
    for (int s = 0; s < TagLocRows; s++)
    if (state.loc_row[b][s].en)
      text = {text, $sformatf(" block%0d.row%0d=%0d", b, s, state.loc_row[b][s].addr)};
    if (state.loc_col[b].en)
      text = {text, $sformatf(" block%0d.col=%0d", b, state.loc_col[b].addr)};
  end
  return (text == "") ? " none" : text;
endfunction

// Spares enabled by the run, per kind
function automatic void group_new_counts(output int glb, output int com, output int loc_rows,
                                         output int loc_cols);
  glb      = 0;
  com      = 0;
  loc_rows = 0;
  loc_cols = 0;
  for (int s = 0; s < TagGlbRows; s++)
  if (group_is_new(group_before.glb_row[s], group_after.glb_row[s])) glb++;
  for (int s = 0; s < TagComCols; s++)
  if (group_is_new(group_before.com_col[s], group_after.com_col[s])) com++;
  for (int b = 0; b < MemsPerGroup; b++) begin
    for (int s = 0; s < TagLocRows; s++)
    if (group_is_new(group_before.loc_row[b][s], group_after.loc_row[b][s])) loc_rows++;
    if (group_is_new(group_before.loc_col[b], group_after.loc_col[b])) loc_cols++;
  end
endfunction

// A spare that was enabled stays as it was
function automatic bit group_changed(input group_spare_t was, input group_spare_t now);
  return was.en && (!now.en || now.addr != was.addr || now.block != was.block);
endfunction

function automatic void group_check_kept(input string what);
  for (int s = 0; s < TagGlbRows; s++)
  if (tb_mismatch(group_changed(group_before.glb_row[s], group_after.glb_row[s])))
    tb_error($sformatf("%s: global row %0d changed", what, s));
  for (int s = 0; s < TagComCols; s++)
  if (tb_mismatch(group_changed(group_before.com_col[s], group_after.com_col[s])))
    tb_error($sformatf("%s: common column %0d changed", what, s));
  for (int b = 0; b < MemsPerGroup; b++) begin
    for (int s = 0; s < TagLocRows; s++)
    if (tb_mismatch(group_changed(group_before.loc_row[b][s], group_after.loc_row[b][s])))
      tb_error($sformatf("%s: local row %0d of block %0d changed", what, s, b));
    if (tb_mismatch(group_changed(group_before.loc_col[b], group_after.loc_col[b])))
      tb_error($sformatf("%s: local column of block %0d changed", what, b));
  end
endfunction

// Every listed failure is served by a spare that the run enabled
function automatic void group_check_cover(input string what);
  foreach (group_cells[i]) begin
    int b, row, bit_pos;
    bit covered;
    b       = group_cells[i].block;
    row     = group_cells[i].row;
    bit_pos = group_cells[i].bit_pos;
    covered = 1'b0;
    for (int s = 0; s < TagGlbRows; s++)
    if (group_is_new(
            group_before.glb_row[s], group_after.glb_row[s]
        ) && group_after.glb_row[s].addr == row)
      covered = 1'b1;
    for (int s = 0; s < TagComCols; s++)
    if (group_is_new(
            group_before.com_col[s], group_after.com_col[s]
        ) && group_after.com_col[s].block == b && group_after.com_col[s].addr == bit_pos)
      covered = 1'b1;
    for (int s = 0; s < TagLocRows; s++)
    if (group_is_new(
            group_before.loc_row[b][s], group_after.loc_row[b][s]
        ) && group_after.loc_row[b][s].addr == row)
      covered = 1'b1;
    if (group_is_new(
            group_before.loc_col[b], group_after.loc_col[b]
        ) && group_after.loc_col[b].addr == bit_pos)
      covered = 1'b1;
    if (tb_mismatch(!covered)) begin
      tb_error($sformatf(
               "%s: block %0d row %0d bit %0d served by no new spare; spares:%s",
               what,
               b,
               row,
               bit_pos,
               group_spares_text(
                   group_after
               )
               ));
      return;
    end
  end
endfunction

// States, DONE, FAIL, spare counts in MEM_STATUS and the analysis time
function automatic void group_check_status(input string what);
  logic [NumMems-1:0] want_fail;
  bit                 any_fault;
  want_fail = '0;
  any_fault = 1'b0;
  for (int b = 0; b < MemsPerGroup; b++) begin
    int m;
    int rows, cols;
    m = group_cfg.group * MemsPerGroup + b;
    if (!group_cfg.mems[m]) continue;
    if (repair_faulty[m]) any_fault = 1'b1;
    if (group_want[b] != StPass && group_want[b] != StRepaired) want_fail[m] = 1'b1;
    if (tb_mismatch(group_info[b].state != group_want[b]))
      tb_error($sformatf(
               "%s: memory %0d state %0d, expected %0d (C model: %s); spares:%s",
               what,
               m,
               group_info[b].state,
               group_want[b],
               (group_c_result == 1) ? $sformatf(
                   "repairable with %0d spares, %0d global rows", group_c_spares, group_c_glb
               ) : "unrepairable",
               group_spares_text(
                   group_after
               )
               ));
    rows = 0;
    cols = 0;
    for (int s = 0; s < TagGlbRows; s++)
    if (group_is_new(group_before.glb_row[s], group_after.glb_row[s])) rows++;
    for (int s = 0; s < TagLocRows; s++)
    if (group_is_new(group_before.loc_row[b][s], group_after.loc_row[b][s])) rows++;
    for (int s = 0; s < TagComCols; s++)
    if (group_is_new(
            group_before.com_col[s], group_after.com_col[s]
        ) && group_after.com_col[s].block == b)
      cols++;
    if (group_is_new(group_before.loc_col[b], group_after.loc_col[b])) cols++;
    if (tb_mismatch(int'(group_info[b].new_rows) != rows || int'(group_info[b].new_cols) != cols))
      tb_error($sformatf(
               "%s: memory %0d MEM_STATUS counts %0d rows %0d columns, the run enabled %0d and %0d",
               what,
               m,
               group_info[b].new_rows,
               group_info[b].new_cols,
               rows,
               cols
               ));
  end
  tb_check(group_done == group_cfg.mems, $sformatf(
           "%s: DONE 0x%012h, expected 0x%012h", what, group_done, group_cfg.mems));
  tb_check(group_fail == want_fail, $sformatf(
           "%s: FAIL 0x%012h, expected 0x%012h", what, group_fail, want_fail));
  tb_check(group_analysis <= AnalysisCap, $sformatf(
           "%s: ANALYSIS_CYCLES %0d over %0d", what, group_analysis, AnalysisCap));
  tb_check(!any_fault || group_analysis != 0, $sformatf(
           "%s: ANALYSIS_CYCLES zero after a run with failures", what));
endfunction

// Nothing is enabled when the spares do not fit
function automatic void group_check_nothing(input string what);
  int glb, com, loc_rows, loc_cols;
  group_new_counts(glb, com, loc_rows, loc_cols);
  tb_check(
      glb + com + loc_rows + loc_cols == 0, $sformatf(
      "%s: spares enabled although the group does not fit:%s", what, group_spares_text(group_after)
      ));
endfunction

// Test records of every memory against the C model: same records in the same
// order, one slot per memory, the four memories in the same cycles
function automatic void group_check_model_records(input string what);
  march_rec_t      seen      [MemsPerGroup]     [$];
  longint unsigned seen_cycle[MemsPerGroup]     [$];
  int              offset    [MemsPerGroup];
  int              four_seen;
  int              four_want;
  int              want_hits [int];
  int              seen_hits [longint unsigned];
  int              longest;
  int              run;
  longint unsigned last;
  int              first;
  first = group_cfg.group * MemsPerGroup;
  foreach (rec_log[i]) begin
    abr_fail_rec_t rec;
    abr_fail_sum_t summary;
    march_rec_t    entry;
    int            b;
    rec     = rec_log[i].rec;
    summary = rec.sum;
    if (rec.report || !rec.test) continue;
    b = int'(rec.mem) - first;
    if (tb_mismatch(b < 0 || b >= int'(MemsPerGroup) || rec_log[i].slot != b)) begin
      tb_error($sformatf("%s: record of memory %0d in slot %0d", what, rec.mem, rec_log[i].slot));
      continue;
    end
    entry.row   = int'(rec.row);
    entry.col   = int'(rec.col);
    entry.test  = int'(rec.test);
    entry.lo    = int'(summary.lo);
    entry.hi    = int'(summary.hi);
    entry.multi = int'(summary.multi);
    seen[b].push_back(entry);
    seen_cycle[b].push_back(rec_log[i].cycle);
  end

  for (int b = 0; b < MemsPerGroup; b++) begin
    int count;
    offset[b] = 0;
    count = (seen[b].size() < march_pred[first+b].size()) ? seen[b].size() :
        march_pred[first+b].size();
    for (int i = 0; i < count; i++) begin
      march_rec_t want, got;
      want = march_pred[first+b][i];
      got  = seen[b][i];
      if (tb_mismatch(
              got.row != want.row || got.col != want.col || got.lo != want.lo ||
              got.hi != want.hi || got.multi != want.multi
          )) begin
        tb_error($sformatf(
                 "%s: memory %0d record %0d expected row %0d col %0d lo %0d hi %0d multi %0d, seen row %0d col %0d lo %0d hi %0d multi %0d",
                 what,
                 first + b,
                 i,
                 want.row,
                 want.col,
                 want.lo,
                 want.hi,
                 want.multi,
                 got.row,
                 got.col,
                 got.lo,
                 got.hi,
                 got.multi
                 ));
        break;
      end
      if (i == 0) offset[b] = int'(seen_cycle[b][0]) - want.cycle;
      else if (tb_mismatch(int'(seen_cycle[b][i]) - want.cycle != offset[b])) begin
        tb_error($sformatf(
                 "%s: memory %0d record %0d (row %0d col %0d) at cycle %0d, expected %0d",
                 what,
                 first + b,
                 i,
                 want.row,
                 want.col,
                 seen_cycle[b][i],
                 offset[b] + want.cycle
                 ));
        break;
      end
    end
    if (tb_mismatch(seen[b].size() != march_pred[first+b].size()))
      tb_error($sformatf(
               "%s: memory %0d gave %0d test records, the C model predicts %0d",
               what,
               first + b,
               seen[b].size(),
               march_pred[first+b].size()
               ));
    if (tb_mismatch(offset[b] != offset[0]))
      tb_error($sformatf(
               "%s: memory %0d records %0d cycles from those of memory %0d",
               what,
               first + b,
               offset[b] - offset[0],
               first
               ));
  end

  // Cycles with a record in all four memories, predicted and seen
  four_want = 0;
  four_seen = 0;
  for (int b = 0; b < MemsPerGroup; b++) begin
    foreach (march_pred[first+b][i]) want_hits[march_pred[first+b][i].cycle]++;
    foreach (seen_cycle[b][i]) seen_hits[seen_cycle[b][i]]++;
  end
  foreach (want_hits[c]) if (want_hits[c] == MemsPerGroup) four_want++;
  longest = 0;
  run     = 0;
  last    = 0;
  foreach (seen_hits[c]) begin
    if (seen_hits[c] != MemsPerGroup) continue;
    four_seen++;
    run  = (c == last + 1) ? run + 1 : 1;
    last = c;
    if (run > longest) longest = run;
  end
  tb_info($sformatf(
          "%s: %0d test records compared, %0d cycles with four records, longest stretch %0d",
          what,
          seen[0].size() + seen[1].size() + seen[2].size() + seen[3].size(),
          four_seen,
          longest
          ));
  tb_check(four_seen == four_want, $sformatf(
           "%s: %0d cycles with four records, the C model predicts %0d", what, four_seen, four_want
           ));
  tb_check(longest >= int'(TagPhysRows * ColMux), $sformatf(
           "%s: longest stretch of cycles with four records %0d, a whole element is %0d",
           what,
           longest,
           TagPhysRows * ColMux
           ));
endfunction

// The spares the run enabled, against the C model's rules: within the free
// spares, no slot twice, no defective slot, every listed cell covered
function automatic void group_check_model_alloc(input string what);
  int rc;
  group_dpi_got_clear();
  for (int s = 0; s < TagGlbRows; s++)
  if (group_is_new(group_before.glb_row[s], group_after.glb_row[s]))
    group_dpi_got_glb(group_after.glb_row[s].addr);
  for (int s = 0; s < TagComCols; s++)
  if (group_is_new(group_before.com_col[s], group_after.com_col[s]))
    group_dpi_got_com(s, group_after.com_col[s].block, group_after.com_col[s].addr);
  for (int b = 0; b < MemsPerGroup; b++) begin
    for (int s = 0; s < TagLocRows; s++)
    if (group_is_new(group_before.loc_row[b][s], group_after.loc_row[b][s]))
      group_dpi_got_row(b, group_after.loc_row[b][s].addr);
    if (group_is_new(group_before.loc_col[b], group_after.loc_col[b]))
      group_dpi_got_col(b, group_after.loc_col[b].addr);
  end
  rc = group_dpi_check(group_cfg.glb_free, group_cfg.com_free, group_cfg.loc_rows,
                       group_cfg.loc_cols);
  tb_check(rc == 0, $sformatf(
           "%s: C model refuses the assignment (%s), spares:%s",
           what,
           (rc > 0) ? $sformatf(
               "%0d listed cells uncovered", rc
           ) : (rc == -1) ? "more global rows than free" : (rc == -2) ?
               "more local spares than free" : (rc == -3) ?
               "common column in a slot that was not free" : (rc == -4) ? "common slot twice" :
               (rc == -5) ? "common column in a slot defective in its block" : "bad block",
           group_spares_text(
               group_after
           )
           ));
endfunction

// Outcome of one run, test by test
function automatic void group_check(input group_test_e test, input int run);
  string what;
  int glb, com, loc_rows, loc_cols;
  what = $sformatf("%s (run %0d)", group_cfg.what, run);
  group_new_counts(glb, com, loc_rows, loc_cols);
  group_check_status(what);
  repair_check_records(group_cfg.mems, what);
  group_check_kept(what);
  if (group_cfg.records) group_check_model_records(what);
  if (group_c_result == 1 && !(test inside {GroupCycleCap, GroupCapOneBlock}))
    group_check_cover(what);
  // Analysis time and assignment, printed in every run
  if (test inside {GroupBlock0FiveSingles, GroupOneBlockNextCommon, GroupCommonSlot0Bad})
    $display(
        "[%0d] %s: ANALYSIS_CYCLES %0d against the %0d of the specification, enabled:%s",
        cycle,
        what,
        group_analysis,
        AnalysisCap,
        group_spares_text(
            group_after
        )
    );

  case (test)
    // One global row, the lowest, and nothing else
    GroupWordLineGlobal: begin
      tb_check(group_c_spares == 1 && group_c_glb == 1,
               "C model does not repair with one global row");
      tb_check(
          group_after.glb_row[0].en && group_after.glb_row[0].addr == 137 && glb == 1 &&
                   com + loc_rows + loc_cols == 0,
          $sformatf(
          "%s: expected global row 0 on row 137 and no other spare (C model: one global row), enabled:%s",
          what,
          group_spares_text(
              group_after
          )
          ));
    end

    GroupUsedGlobal: begin
      if (run == 0)
        tb_check(
            group_after.glb_row[0].en && group_after.glb_row[0].addr == 221 && glb == 1 &&
                     com + loc_rows + loc_cols == 0,
            $sformatf(
            "%s: expected global row 0 on row 221 and no other spare, enabled:%s",
            what,
            group_spares_text(
                group_after
            )
            ));
      else
        tb_check(
            group_c_glb == 1 && group_after.glb_row[1].en &&
                     group_after.glb_row[1].addr == 221 && glb == 1 &&
                     com + loc_rows + loc_cols == 0,
            $sformatf(
            "%s: expected global row 1 on row 221 over global row 0 and no other spare (C model: %0d global rows), enabled:%s",
            what,
            group_c_glb,
            group_spares_text(
                group_after
            )
            ));
    end

    GroupUsedCommon: begin
      if (run == 0)
        tb_check(
            group_after.loc_col[2].en && group_after.com_col[0].en &&
                     group_after.com_col[0].block == 2 && com == 1 && loc_cols == 1 &&
                     glb + loc_rows == 0,
            $sformatf(
            "%s: expected the local column of block 2 and common column 0 for block 2, enabled:%s",
            what,
            group_spares_text(
                group_after
            )
            ));
      else
        tb_check(
            group_after.com_col[1].en && group_after.com_col[1].block == 2 &&
                     group_after.com_col[1].addr == group_before.com_col[0].addr && com == 1 &&
                     glb + loc_rows + loc_cols == 0,
            $sformatf(
            "%s: expected common column 1 for block 2 on bit %0d over common column 0 and no other spare, enabled:%s",
            what,
            group_before.com_col[0].addr,
            group_spares_text(
                group_after
            )
            ));
    end

    // A slot failure on a word line that goes to a spare row rejects no column
    GroupWordLineCommonFree: begin
      tb_check(
          group_after.loc_col[3].en && group_after.com_col[0].en &&
              group_after.com_col[0].block == 3 && group_after.com_col[1].en &&
              group_after.com_col[1].block == 3,
          $sformatf(
          "%s: expected the local column and both common columns for block 3, enabled:%s",
          what,
          group_spares_text(
              group_after
          )
          ));
    end

    GroupPartialNoGlobal: begin
      if (run == 0) begin
        tb_check(!group_after.glb_row[0].en && !group_after.glb_row[1].en, $sformatf(
                 "%s: a run of one tag block enabled a global row:%s",
                 what,
                 group_spares_text(
                     group_after
                 )
                 ));
        group_check_nothing(what);
      end else begin
        tb_check(glb >= 1, $sformatf(
                 "%s: the whole group needs a global row, enabled:%s",
                 what,
                 group_spares_text(
                     group_after
                 )
                 ));
        tb_check(group_after.glb_row[0].en, $sformatf(
                 "%s: global row 0 must be taken before global row 1", what));
      end
    end

    GroupCycleCap: begin
      if (GroupCapBuilt <= GroupCapShort) begin
        for (int b = 0; b < MemsPerGroup; b++)
        if (tb_mismatch(
                group_cfg.mems[group_cfg.group*MemsPerGroup+b] &&
                repair_faulty[group_cfg.group*MemsPerGroup+b] && group_info[b].early
            ))
          tb_error($sformatf("%s: block %0d ended with EARLY set at the cycle cap", what, b));
        group_check_nothing(what);
      end else begin
        tb_check(group_analysis > GroupCapShort, $sformatf(
                 "%s: ANALYSIS_CYCLES %0d, the allocation takes more than %0d",
                 what,
                 group_analysis,
                 GroupCapShort
                 ));
        tb_error($sformatf(
                 {
                   "%s: GroupCap is not reached: abr_top is built with GroupCap at %0d, above the ",
                   "allocation's 1,200 cycles, and the cap shows only in a build with GroupCap ",
                   "at %0d or less (the map was %s, ANALYSIS_CYCLES %0d)"
                 },
                 what,
                 GroupCapBuilt,
                 GroupCapShort,
                 march_choose(
                     group_info[0].state == StRepaired, "repaired", "not repaired"
                 ),
                 group_analysis
                 ));
      end
    end

    // One failing block under GroupCap 64: unrepairable without EARLY and nothing
    // enabled if its allocation reaches the cap, else the C model's repair;
    // common column 0 of block 0 kept either way
    GroupCapOneBlock: begin
      tb_check(GroupCapBuilt <= GroupCapShort, $sformatf(
               "%s: runs on a build with GroupCap at %0d or less, this one has %0d",
               what,
               GroupCapShort,
               GroupCapBuilt
               ));
      tb_check(group_c_result == 1, "C model does not repair block 2 with common column 1");
      if (group_analysis >= GroupCapBuilt) begin
        tb_check(group_info[2].state == StUnrepair && !group_info[2].early, $sformatf(
                 "%s: memory 14 state %0d EARLY %0b ANALYSIS_CYCLES %0d with GroupCap %0d, expected unrepairable without EARLY",
                 what,
                 group_info[2].state,
                 group_info[2].early,
                 group_analysis,
                 GroupCapBuilt
                 ));
        group_check_nothing(what);
      end else begin
        // Under the cap: the C model's repair, common column 1 to block 2
        group_check_model_alloc(what);
        group_check_cover(what);
        tb_check(
            group_info[2].state == StRepaired && group_after.com_col[1].en &&
                group_after.com_col[1].block == 2 && group_after.com_col[1].addr inside {9, 61},
            $sformatf(
            "%s: memory 14 state %0d ANALYSIS_CYCLES %0d under GroupCap %0d, expected repaired with common column 1 on bit 9 or 61, enabled:%s",
            what,
            group_info[2].state,
            group_analysis,
            GroupCapBuilt,
            group_spares_text(
                group_after
            )
            ));
      end
      tb_check(
          group_after.com_col[0].en && group_after.com_col[0].block == 0 &&
              group_after.com_col[0].addr == GroupHeldBit,
          $sformatf(
          "%s: common column 0 must stay with block 0 on bit %0d, enabled:%s",
          what,
          GroupHeldBit,
          group_spares_text(
              group_after
          )
          ));
    end

    GroupBlock0FiveSingles: begin
      tb_check(group_c_result == 1, "C model does not repair five single cells in one block");
      group_check_model_alloc(what);
      tb_check(group_info[0].state == StRepaired, $sformatf(
               "%s: block 0 state %0d, expected repaired", what, group_info[0].state));
      tb_check(group_analysis <= AnalysisCap, $sformatf(
               "%s: ANALYSIS_CYCLES %0d over %0d", what, group_analysis, AnalysisCap));
    end

    GroupOneBlockNextCommon: begin
      tb_check(group_c_result == 1, "C model does not repair block 2 with common column 1");
      group_check_model_alloc(what);
      tb_check(
          group_after.com_col[1].en && group_after.com_col[1].block == 2 &&
              group_after.com_col[1].addr inside {9, 61} && com == 1,
          $sformatf(
          "%s: expected common column 1 for block 2 on bit 9 or 61, enabled:%s",
          what,
          group_spares_text(
              group_after
          )
          ));
      tb_check(
          group_after.com_col[0].en && group_after.com_col[0].block == 0 &&
              group_after.com_col[0].addr == GroupHeldBit,
          $sformatf(
          "%s: common column 0 must stay with block 0 on bit %0d, enabled:%s",
          what,
          GroupHeldBit,
          group_spares_text(
              group_after
          )
          ));
      tb_check(
          glb == 0, $sformatf(
          "%s: a run of one tag block enabled a global row:%s", what, group_spares_text(group_after)
          ));
      tb_check(group_info[2].state == StRepaired && group_info[2].new_cols == 2, $sformatf(
               "%s: MEM_STATUS of memory 14 state %0d NEW_COLS %0d, expected repaired with 2",
               what,
               group_info[2].state,
               group_info[2].new_cols
               ));
      for (int b = 0; b < MemsPerGroup; b++)
      if (b != 2)
        tb_check(group_info[b].state == StNotRun, $sformatf(
                 "%s: block %0d outside the run in state %0d", what, b, group_info[b].state));
    end

    GroupCommonSlot0Bad: begin
      tb_check(group_c_result == 1,
               "C model does not repair the map with slot 0 defective in blocks 2 and 3");
      group_check_model_alloc(what);
      for (int b = 2; b < MemsPerGroup; b++)
      tb_check(group_info[b].state == StRepaired, $sformatf(
               "%s: block %0d state %0d, expected repaired", what, b, group_info[b].state));
      tb_check(!(group_after.com_col[0].en && group_after.com_col[0].block inside {2, 3}),
               $sformatf(
               "%s: common column 0 given to block %0d, where its slot is defective, enabled:%s",
               what,
               group_after.com_col[0].block,
               group_spares_text(
                   group_after
               )
               ));
      tb_check(glb >= 1, $sformatf(
               "%s: no global row enabled, which the C model needs with slot 0 defective, enabled:%s",
               what,
               group_spares_text(
                   group_after
               )
               ));
    end

    default: ;
  endcase
endfunction

// Cap builds: every failing block ends unrepairable and a clean block passes
function automatic void group_cap_want();
  if (GroupCapBuilt > GroupCapShort) return;
  for (int b = 0; b < MemsPerGroup; b++)
  if (repair_faulty[group_cfg.group*MemsPerGroup+b]) group_want[b] = StUnrepair;
endfunction

// COMMON FLOW
task automatic group_test(input group_test_e test);
  repair_clear_faults();
  wait_loaded();
  for (int run = 0; run < group_runs(test); run++) begin
    group_setup(test, run);
    if (test == GroupCycleCap) group_cap_want();
    tb_info($sformatf(
            "%s: %0d cells listed, C model %0d with %0d spares",
            group_cfg.what,
            group_cells.size(),
            group_c_result,
            group_c_spares
            ));

    // Programmed elements
    if (group_cfg.algo == AlgoProgram) begin
      quiesce(1'b1);
      foreach (march_program[i]) begin
        reg_write(RegUcAddr, 32'(i));
        reg_write(RegUcData, 32'(march_program[i]));
      end
    end

    // Spares in use before the run, enabled before any live data is written
    // since a spare enabled later would read a slot that holds none
    if (group_preload.size() != 0) begin
      quiesce(1'b1);
      foreach (group_preload[i]) begin
        logic [31:0] status;
        repair_write_record(group_preload[i], status);
        if (tb_mismatch(status[1]))
          tb_error($sformatf("REP_WR record 0x%05h refused", group_preload[i]));
      end
    end

    // Live data in the blocks of the group outside the run
    if (group_cfg.live_data) begin
      quiesce(1'b0);
      for (int b = 0; b < MemsPerGroup; b++) begin
        int m;
        m = group_cfg.group * MemsPerGroup + b;
        group_live_data[b].delete();
        if (group_cfg.mems[m]) continue;
        foreach (group_live_rows[r]) begin
          for (int c = 0; c < ColMux; c++) begin
            logic [MaxLogBits-1:0] word, seen;
            word = fn_random_word(m);
            fn_access(m, 1'b1, group_live_rows[r] * ColMux + c, word, seen);
            group_live_data[b].push_back(word);
          end
        end
      end
    end

    group_read_state(group_cfg.group, group_before);
    repair_run(group_cfg.mems, ModeRepair, 8, group_cfg.runopt, group_cfg.algo);

    // Outcome
    run_summary(group_done, group_fail);
    for (int b = 0; b < MemsPerGroup; b++)
    mem_status(group_cfg.group * MemsPerGroup + b, group_info[b]);
    begin
      logic [31:0] data;
      reg_read(RegAnalysisCycles, data);
      group_analysis = int'(data[15:0]);
    end
    // A partial run reaches the cap or not by its own length
    if (test == GroupCapOneBlock && group_analysis >= GroupCapBuilt) group_cap_want();
    group_read_state(group_cfg.group, group_after);
    group_check(test, run);

    if (group_cfg.live_data) begin
      quiesce(1'b0);
      for (int b = 0; b < MemsPerGroup; b++) begin
        int m;
        m = group_cfg.group * MemsPerGroup + b;
        foreach (group_live_data[b][i]) begin
          logic [MaxLogBits-1:0] seen;
          int                    addr;
          addr = group_live_rows[i/ColMux] * ColMux + i % ColMux;
          fn_access(m, 1'b0, addr, '0, seen);
          if (tb_mismatch(seen !== group_live_data[b][i]))
            tb_error($sformatf(
                     "%s: memory %0d outside the run lost its data at address 0x%0h: wrote 0x%0h, read 0x%0h",
                     group_cfg.what,
                     m,
                     addr,
                     group_live_data[b][i],
                     seen
                     ));
        end
      end
    end

    // Home-node traffic through the memories that must work
    begin
      logic [NumMems-1:0] working;
      working = '0;
      for (int b = 0; b < MemsPerGroup; b++)
      if (group_want[b] == StPass || group_want[b] == StRepaired)
        working[group_cfg.group*MemsPerGroup+b] = group_cfg.mems[group_cfg.group*MemsPerGroup+b];
      if (working != '0) repair_traffic(working, 1500, group_cfg.what);
    end
    if (run + 1 < group_runs(test) && error_count != 0)
      tb_fatal($sformatf("%s: the next run needs this outcome, stopping", group_cfg.what));
  end
endtask

// DISPATCH
task automatic group_dispatch(input string name, output bit found);
  group_test_e test;
  found = 1'b1;
  case (name)
    "group_wordline_global":           test = GroupWordLineGlobal;
    "group_same_cycle_all":            test = GroupSameCycleAll;
    "group_used_global_refault":       test = GroupUsedGlobal;
    "group_used_common_refault":       test = GroupUsedCommon;
    "group_wordline_common_free":      test = GroupWordLineCommonFree;
    "group_partial_no_global":         test = GroupPartialNoGlobal;
    "group_cycle_cap":                 test = GroupCycleCap;
    "group_block0_five_singles":       test = GroupBlock0FiveSingles;
    "group_one_block_next_common":     test = GroupOneBlockNextCommon;
    "group_common_slot0_defective":    test = GroupCommonSlot0Bad;
    "group_cap_one_block":             test = GroupCapOneBlock;
    // Maps of the default build on a build whose one lane serves every group
    "group_one_lane_slot0_defective":  test = GroupCommonSlot0Bad;
    "group_one_lane_wordline_commons": test = GroupWordLineCommonFree;
    "group_one_lane_used_global":      test = GroupUsedGlobal;
    default:                           found = 1'b0;
  endcase
  if (found && name.substr(0, 13) == "group_one_lane" && NumLanes != 1)
    tb_error($sformatf("%s runs on a one-lane build, this one has %0d lanes", name, NumLanes));
  if (found) group_test(test);
endtask
