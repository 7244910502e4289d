// Fuse store, power-up broadcast and repair chain tests

// C MODEL
import "DPI-C" abr_dpi_fuse_reset = function void fuse_dpi_reset();
import "DPI-C" abr_dpi_fuse_poke = function void fuse_dpi_poke(
  input int addr,
  input int value);
import "DPI-C" abr_dpi_fuse_peek = function int fuse_dpi_peek(input int addr);
import "DPI-C" abr_dpi_fuse_weak = function void fuse_dpi_weak(
  input int addr,
  input int mask);
import "DPI-C" abr_dpi_fuse_walk = function int fuse_dpi_walk();
import "DPI-C" abr_dpi_fuse_append = function int fuse_dpi_append();
import "DPI-C" abr_dpi_fuse_skipped = function int fuse_dpi_skipped();
import "DPI-C" abr_dpi_fuse_insertions = function int fuse_dpi_insertions();
import "DPI-C" abr_dpi_fuse_insertion = function void fuse_dpi_insertion(
  input  int index,
  output int start,
  output int len,
  output int trailer_ok,
  output int num_recs);
import "DPI-C" abr_dpi_fuse_enc_clear = function void fuse_dpi_enc_clear();
import "DPI-C" abr_dpi_fuse_enc_add = function void fuse_dpi_enc_add(input int rec);
import "DPI-C" abr_dpi_fuse_enc_build = function int fuse_dpi_enc_build();
import "DPI-C" abr_dpi_fuse_enc_word = function int fuse_dpi_enc_word(input int index);
import "DPI-C" abr_dpi_fuse_build_full = function int fuse_dpi_build_full(input int seed);
import "DPI-C" abr_dpi_fuse_program = function int fuse_dpi_program(
  output int full,
  output int header_retry,
  output int verify_fail,
  output int start,
  output int len);
import "DPI-C" abr_dpi_fuse_selftest = function int fuse_dpi_selftest();
import "DPI-C" abr_dpi_spare_clear = function void fuse_dpi_spare_clear();
import "DPI-C" abr_dpi_spare_write = function int fuse_dpi_spare_write(
  input int rec,
  input int fused);
import "DPI-C" abr_dpi_spare_query = function int fuse_dpi_spare_query(
  input  int rec,
  output int en,
  output int fused,
  output int block,
  output int addr);
import "DPI-C" abr_dpi_spare_enabled = function int fuse_dpi_spare_enabled();
import "DPI-C" abr_dpi_chain_word = function int fuse_dpi_chain_word(input int index);
import "DPI-C" abr_dpi_chain_mask = function int fuse_dpi_chain_mask(input int index);
import "DPI-C" abr_dpi_chain_set_word = function void fuse_dpi_chain_set_word(
  input int index,
  input int value);
import "DPI-C" abr_dpi_chain_apply = function void fuse_dpi_chain_apply();

// REGISTER FIELDS
localparam int unsigned FuseStBusy = 0;
localparam int unsigned FuseStVerifyFail = 1;
localparam int unsigned FuseStFull = 2;
localparam int unsigned FuseStHeaderRetry = 3;
localparam int unsigned FuseStRefused = 4;
localparam int unsigned FuseStAppendLsb = 8;
localparam int unsigned FuseStRecordsLsb = 16;
localparam int unsigned RepStValid = 2;
localparam int unsigned RepStEn = 3;
localparam int unsigned RepStFused = 6;
localparam int unsigned ChainStBusy = 0;
localparam int unsigned ChainStFailed = 1;
localparam int unsigned ChainStWord = 2;

localparam int unsigned ChainWords = 60;
localparam int unsigned ChainTimeout = 4096;
localparam int unsigned PowerupTarget = 8000;
localparam int unsigned FuseTestPulse = 37;

// STORE AND MODEL
function automatic int unsigned fuse_status_append(input logic [31:0] status);
  return int'(status[FuseStAppendLsb+:8]);
endfunction

function automatic void fuse_store_clear();
  for (int w = 0; w < FuseWords; w++) begin
    fuse_mem[w]  = '0;
    fuse_weak[w] = '0;
  end
endfunction

// The C model's store into the macro model
function automatic void fuse_store_from_model();
  for (int w = 0; w < FuseWords; w++) fuse_mem[w] = 32'(fuse_dpi_peek(w));
endfunction

// The macro model's store into the C model, weak bits kept apart
function automatic void fuse_model_from_store();
  for (int w = 0; w < FuseWords; w++) fuse_dpi_poke(w, int'(fuse_mem[w]));
endfunction

function automatic void fuse_compare_store(input string what);
  int unsigned shown;
  shown = 0;
  for (int w = 0; w < FuseWords; w++) begin
    logic [31:0] expected;
    expected = 32'(fuse_dpi_peek(w));
    if (tb_mismatch(fuse_mem[w] !== expected)) begin
      shown++;
      if (shown <= 6)
        tb_error($sformatf(
                 "%s: fuse word %0d holds 0x%08h, C model 0x%08h", what, w, fuse_mem[w], expected));
    end
  end
endfunction

// Every spare of the subsystem, as query records
abr_rep_rec_t fuse_spares[$];

function automatic void fuse_spare_list();
  if (fuse_spares.size() != 0) return;
  for (int m = 0; m < NumMems; m++)
  for (int s = 0; s < 2; s++) fuse_spares.push_back(repair_rec(RepLocRow, m, s, 0, 0));
  for (int m = 0; m < NumMems; m++)
  for (int s = 0; s < (m < NumTagMems ? 1 : 2); s++)
  fuse_spares.push_back(repair_rec(RepLocCol, m, s, 0, 0));
  for (int g = 0; g < NumTagGroups; g++)
  for (int s = 0; s < 2; s++) fuse_spares.push_back(repair_rec(RepGlbRow, g, s, 0, 0));
  for (int g = 0; g < NumTagGroups; g++)
  for (int s = 0; s < 2; s++) fuse_spares.push_back(repair_rec(RepComCol, g, s, 0, 0));
endfunction

function automatic string fuse_rec_text(input abr_rep_rec_t rec);
  string kinds[4] = '{"local row", "local column", "global row", "common column"};
  if (rec.kind == RepComCol)
    return $sformatf(
        "%s %0d of %0d (block %0d, bit %0d)",
        kinds[rec.kind],
        rec.spare,
        rec.target,
        rec.block,
        rec.addr
    );
  return $sformatf("%s %0d of %0d (%0d)", kinds[rec.kind], rec.spare, rec.target, rec.addr);
endfunction

// Every spare queried over REP_SEL against the C model's spare state: the
// enable and the fused flag always (a free spare reads as not fused), the
// address and block of an enabled spare.
task automatic fuse_check_spares(input string what);
  int unsigned shown;
  fuse_spare_list();
  quiesce(1'b1);
  shown = 0;
  foreach (fuse_spares[i]) begin
    logic [31:0] status;
    int en, fused, block, addr, exists;
    string problem;
    exists = fuse_dpi_spare_query(int'(fuse_spares[i]), en, fused, block, addr);
    repair_query(fuse_spares[i], status);
    problem = "";
    if (!status[RepStValid]) problem = "query not valid";
    else if (status[RepStEn] != 1'(en)) problem = $sformatf("enable %0d", status[RepStEn]);
    else if (status[RepStFused] != (en != 0 && fused != 0))
      problem = $sformatf("fused %0d", status[RepStFused]);
    else if (en != 0 && int'(status[24:16]) != addr)
      problem = $sformatf("address %0d", status[24:16]);
    else if (en != 0 && fuse_spares[i].kind == RepComCol && int'(status[5:4]) != block)
      problem = $sformatf("block %0d", status[5:4]);
    if (exists == 0) problem = "C model has no such spare";
    if (tb_mismatch(problem != "")) begin
      shown++;
      if (shown <= 8)
        tb_error($sformatf(
                 "%s: %s: %s, C model enable %0d fused %0d block %0d address %0d",
                 what,
                 fuse_rec_text(
                     fuse_spares[i]
                 ),
                 problem,
                 en,
                 fused,
                 block,
                 addr
                 ));
    end
  end
  if (shown > 8) tb_error($sformatf("%s: %0d spares differ from the C model", what, shown));
endtask

// One record written over REP_WR and into the C model as a soft repair
task automatic fuse_soft(input abr_rep_rec_t rec);
  logic [31:0] status;
  int          refused;
  repair_write_record(rec, status);
  refused = fuse_dpi_spare_write(int'(rec), 0);
  if (tb_mismatch(status[1] != 1'(refused)))
    tb_error($sformatf(
             "REP_WR %s: refused %0d, C model refused %0d", fuse_rec_text(rec), status[1], refused
             ));
endtask

// FUSE_PULSE, kept by the macro model to check every strobe
task automatic fuse_set_pulse(input int unsigned cycles);
  reg_write(RegFusePulse, 32'(cycles));
  fuse_pulse_cycles = cycles;
endtask

// Reset, release and broadcast. cycles counts rising edges from the release
// of rst_ni to the one that raises repair_loaded_o.
task automatic fuse_powerup(output longint unsigned cycles, output int unsigned reg_cycles);
  logic [31:0] data;
  tb_swq = 1'b0;
  tb_reset(8);
  wait_loaded(3 * PowerupTarget);
  cycles = fuse_loaded_cycle - fuse_release_cycle;
  reg_read(RegPowerupCycles, data);
  reg_cycles = int'(data[15:0]);
endtask

// Power-up predicted by the C model from the macro model's store, then
// FUSE_STATUS and every spare checked against it
task automatic fuse_powerup_check(input string what);
  longint unsigned cycles;
  int unsigned     reg_cycles;
  fuse_model_from_store();
  void'(fuse_dpi_walk());
  fuse_powerup(cycles, reg_cycles);
  fuse_broadcast_check(what);
endtask

// Checks of the broadcast that has just ended against the C model's walk
task automatic fuse_broadcast_check(input string what);
  longint unsigned        cycles;
  int                     records;
  logic            [31:0] status;
  records = fuse_dpi_walk();
  cycles  = fuse_loaded_cycle - fuse_release_cycle;
  tb_check(
      cycles <= PowerupTarget, $sformatf(
      "%s: repair_loaded_o %0d cycles after reset release, target %0d", what, cycles, PowerupTarget
      ));
  reg_read(RegFuseStatus, status);
  tb_check(status[FuseStBusy] == 0, $sformatf("%s: FUSE_STATUS.BUSY after the broadcast", what));
  tb_check(
      fuse_status_append(status) == fuse_dpi_append(), $sformatf(
      "%s: FUSE_STATUS.APPEND %0d, C model %0d", what, fuse_status_append(status), fuse_dpi_append()
      ));
  tb_check(int'(status[FuseStRecordsLsb+:8]) == (records > 255 ? 255 : records), $sformatf(
           "%s: FUSE_STATUS.RECORDS %0d, C model broadcasts %0d",
           what,
           status[FuseStRecordsLsb+:8],
           records
           ));
  fuse_check_spares(what);
endtask

// The C model's prediction of one FUSE_CTRL.PROGRAM
int fuse_exp_records;
int fuse_exp_full;
int fuse_exp_retry;
int fuse_exp_verify;
int fuse_exp_start;
int fuse_exp_len;
int fuse_exp_append_before;

function automatic void fuse_predict_program();
  fuse_exp_append_before = fuse_dpi_append();
  fuse_exp_records = fuse_dpi_program(fuse_exp_full, fuse_exp_retry, fuse_exp_verify,
                                      fuse_exp_start, fuse_exp_len);
endfunction

// FUSE_CTRL.PROGRAM and wait for FUSE_STATUS.BUSY to fall
task automatic fuse_program_cmd(output logic [31:0] status, input string what);
  bit              err;
  longint unsigned start;
  fuse_prog_allowed = 1'b1;
  fuse_log_addr.delete();
  apb_write(RegFuseCtrl, 32'h1, err);
  if (tb_mismatch(err)) tb_error($sformatf("%s: FUSE_CTRL.PROGRAM refused", what));
  start = cycle;
  forever begin
    reg_read(RegFuseStatus, status);
    if (!status[FuseStBusy]) break;
    if (cycle - start > 300 * (longint'(fuse_pulse_cycles) + 20)) begin
      tb_fatal($sformatf("%s: FUSE_STATUS.BUSY still set after %0d cycles", what, cycle - start));
      break;
    end
    tb_idle(20);
  end
  fuse_prog_allowed = 1'b0;
endtask

// Programming predicted by the C model and checked word by word, strobe by
// strobe and in FUSE_STATUS
task automatic fuse_program_check(input string what);
  logic [31:0] status;
  int          expected_addr[$];
  fuse_predict_program();
  fuse_program_cmd(status, what);
  tb_info($sformatf(
          "%s: %0d records, start %0d length %0d, full %0d, header retries %0d, verify fail %0d",
          what,
          fuse_exp_records,
          fuse_exp_start,
          fuse_exp_len,
          fuse_exp_full,
          fuse_exp_retry,
          fuse_exp_verify
          ));
  tb_check(status[FuseStFull] == 1'(fuse_exp_full), $sformatf(
           "%s: FUSE_STATUS.FULL %0d, C model %0d", what, status[FuseStFull], fuse_exp_full));
  tb_check(!status[FuseStRefused], $sformatf(
           "%s: FUSE_STATUS.REFUSED after an accepted command", what));
  tb_check(status[FuseStHeaderRetry] == (fuse_exp_retry != 0), $sformatf(
           "%s: FUSE_STATUS.HEADER_RETRY %0d, C model retries %0d",
           what,
           status[FuseStHeaderRetry],
           fuse_exp_retry
           ));
  tb_check(status[FuseStVerifyFail] == 1'(fuse_exp_verify), $sformatf(
           "%s: FUSE_STATUS.VERIFY_FAIL %0d, C model %0d",
           what,
           status[FuseStVerifyFail],
           fuse_exp_verify
           ));
  tb_check(
      fuse_status_append(status) == fuse_dpi_append(), $sformatf(
      "%s: FUSE_STATUS.APPEND %0d, C model %0d", what, fuse_status_append(status), fuse_dpi_append()
      ));

  // Strobes: each header try, then the payload and trailer in address order.
  // A command that ends full after header tries has written those headers only.
  for (int a = 0; a < fuse_exp_retry; a++) expected_addr.push_back(fuse_exp_append_before + a);
  if (fuse_exp_records != 0 && !fuse_exp_full)
    for (int i = 0; i < fuse_exp_len; i++) expected_addr.push_back(fuse_exp_start + i);
  if (tb_mismatch(fuse_log_addr != expected_addr))
    tb_error($sformatf(
             "%s: %0d strobes at %p, C model expects %0d at %p",
             what,
             fuse_log_addr.size(),
             fuse_log_addr,
             expected_addr.size(),
             expected_addr
             ));
  fuse_compare_store(what);
  if (fuse_exp_records != 0 && !fuse_exp_full && !fuse_exp_verify) fuse_check_marked(what);
endtask

// After a clean verify every programmed spare is fused, so a second command
// finds nothing to program and writes nothing
task automatic fuse_check_marked(input string what);
  logic [31:0] status;
  int full, retry, verify, start, len, records, append;
  append  = fuse_dpi_append();
  records = fuse_dpi_program(full, retry, verify, start, len);
  if (records != 0)
    tb_error($sformatf("%s: C model has %0d spares left to program", what, records));
  fuse_program_cmd(status, {what, ", second command"});
  if (tb_mismatch(fuse_log_addr.size() != 0))
    tb_error($sformatf(
             "%s: a second program command wrote %0d words at %p, so the insertion's spares were not all marked fused",
             what,
             fuse_log_addr.size(),
             fuse_log_addr
             ));
  tb_check(fuse_status_append(status) == append && !status[FuseStFull], $sformatf(
           "%s: FUSE_STATUS 0x%08h after a command with nothing to program", what, status));
  fuse_compare_store({what, ", second command"});
endtask

// Insertion of the records as programming orders them, by the C model's
// encoder; the words are read back with fuse_dpi_enc_word
function automatic int fuse_encode(input abr_rep_rec_t recs[$]);
  fuse_spare_list();
  fuse_dpi_enc_clear();
  foreach (fuse_spares[i]) begin
    foreach (recs[k]) begin
      if (recs[k].kind == fuse_spares[i].kind && recs[k].target == fuse_spares[i].target &&
          recs[k].spare == fuse_spares[i].spare)
        fuse_dpi_enc_add(int'(recs[k]));
    end
  end
  return fuse_dpi_enc_build();
endfunction

// Fresh store, empty soft state and a power-up that broadcasts the store
task automatic fuse_start(input string what);
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
  fuse_store_from_model();
  fuse_powerup_check(what);
  fuse_set_pulse(FuseTestPulse);
endtask

// SOFT RECORD SETS
// Spares that are free after fuse_start, across every kind and shape
function automatic void fuse_set_a(output abr_rep_rec_t recs[$]);
  recs = '{
      repair_rec(RepLocRow, 2, 0, 0, 17),
      repair_rec(RepLocCol, 2, 0, 0, 79),
      repair_rec(RepLocRow, 35, 1, 0, 127),
      repair_rec(RepLocCol, 43, 1, 0, 95),
      repair_rec(RepGlbRow, 6, 0, 0, 400),
      repair_rec(RepComCol, 1, 1, 3, 12)
  };
endfunction

function automatic void fuse_set_b(output abr_rep_rec_t recs[$]);
  recs = '{
      repair_rec(RepLocRow, 2, 1, 0, 300),
      repair_rec(RepLocRow, 20, 0, 0, 5),
      repair_rec(RepLocCol, 36, 0, 0, 143),
      repair_rec(RepLocCol, 36, 1, 0, 0),
      repair_rec(RepLocRow, 47, 1, 0, 63),
      repair_rec(RepGlbRow, 0, 1, 0, 511),
      repair_rec(RepComCol, 7, 0, 0, 79)
  };
endfunction

function automatic void fuse_set_c(output abr_rep_rec_t recs[$]);
  recs = '{
      repair_rec(RepLocRow, 11, 0, 0, 256),
      repair_rec(RepLocCol, 40, 0, 0, 48),
      repair_rec(RepComCol, 4, 0, 2, 1)
  };
endfunction

task automatic fuse_soft_set(input abr_rep_rec_t recs[$]);
  foreach (recs[i]) fuse_soft(recs[i]);
endtask

// TESTS

// Largest record mix in a full store: every spare once, then the narrowest
// records repeated until no insertion fits
task automatic fuse_powerup_full();
  longint unsigned cycles;
  int unsigned     reg_cycles;
  int records, built;
  logic [31:0] status;
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
  built = fuse_dpi_build_full(3);
  tb_check(built > 0, "C model could not build the full store");
  fuse_store_from_model();
  records = fuse_dpi_walk();
  tb_check(records == built && fuse_dpi_append() == FuseWords, $sformatf(
           "full store: C model walk broadcasts %0d of %0d records, append %0d",
           records,
           built,
           fuse_dpi_append()
           ));
  tb_check(fuse_dpi_spare_enabled() == fuse_spares_total(), $sformatf(
           "full store: %0d spares enabled by the C model, %0d exist",
           fuse_dpi_spare_enabled(),
           fuse_spares_total()
           ));

  fuse_powerup(cycles, reg_cycles);
  $display(
      "POWERUP full store (%0d records in %0d insertions): %0d cycles from reset release, POWERUP_CYCLES %0d, target %0d",
      records, fuse_dpi_insertions(), cycles, reg_cycles, PowerupTarget);
  tb_check(cycles <= PowerupTarget, $sformatf(
           "power-up took %0d cycles from reset release, target %0d", cycles, PowerupTarget));
  tb_check(reg_cycles != 0 && reg_cycles <= PowerupTarget, $sformatf(
           "POWERUP_CYCLES %0d, target %0d", reg_cycles, PowerupTarget));
  tb_check(reg_cycles <= cycles + 1 && cycles <= reg_cycles + 4, $sformatf(
           "POWERUP_CYCLES %0d against %0d cycles seen from the reset release", reg_cycles, cycles
           ));

  reg_read(RegFuseStatus, status);
  tb_check(int'(status[FuseStRecordsLsb+:8]) == (records > 255 ? 255 : records), $sformatf(
           "FUSE_STATUS.RECORDS %0d, C model broadcasts %0d", status[FuseStRecordsLsb+:8], records
           ));
  tb_check(fuse_status_append(status) == FuseWords, $sformatf(
           "FUSE_STATUS.APPEND %0d of a full store", fuse_status_append(status)));
  reg_expect(RegStatus, 32'h2, 32'h2, "STATUS.LOADED after the broadcast");
  fuse_check_spares("full store");
endtask

function automatic int fuse_spares_total();
  fuse_spare_list();
  return fuse_spares.size();
endfunction

// Round trip over three insertions with lane repairs
typedef struct {
  abr_rep_kind_e kind;
  int            target;
  int            addr;
} fuse_need_t;

// Enabled local spares of the memories that the C model does not hold yet
// must be exactly the needed repairs; each is then added to the C model
task automatic fuse_absorb(input logic [NumMems-1:0] mems, input fuse_need_t needs[$],
                           input string what);
  bit matched[$];
  fuse_spare_list();
  foreach (needs[i]) matched.push_back(1'b0);
  foreach (fuse_spares[i]) begin
    logic [31:0] status;
    int en, fused, block, addr;
    abr_rep_rec_t rec;
    bit           found;
    rec = fuse_spares[i];
    if (rec.kind >= RepGlbRow || !mems[rec.target]) continue;
    void'(fuse_dpi_spare_query(int'(rec), en, fused, block, addr));
    repair_query(rec, status);
    if (en != 0) begin
      if (tb_mismatch(!status[RepStEn] || int'(status[24:16]) != addr))
        tb_error($sformatf(
                 "%s: %s lost its repair of %0d (enable %0d address %0d)",
                 what,
                 fuse_rec_text(
                     rec
                 ),
                 addr,
                 status[RepStEn],
                 status[24:16]
                 ));
      continue;
    end
    if (!status[RepStEn]) continue;
    rec.addr = LogRowW'(status[24:16]);
    found    = 1'b0;
    foreach (needs[n]) begin
      if (!matched[n] && needs[n].kind == rec.kind && needs[n].target == rec.target &&
          needs[n].addr == rec.addr) begin
        matched[n] = 1'b1;
        found      = 1'b1;
        break;
      end
    end
    if (tb_mismatch(!found))
      tb_error($sformatf("%s: %s enabled but not needed", what, fuse_rec_text(rec)));
    if (fuse_dpi_spare_write(int'(rec), 0) != 0)
      tb_error($sformatf("%s: C model refused %s", what, fuse_rec_text(rec)));
  end
  foreach (needs[n])
    if (tb_mismatch(!matched[n]))
      tb_error($sformatf(
               "%s: no spare of kind %0d on %0d serves %0d",
               what,
               needs[n].kind,
               needs[n].target,
               needs[n].addr
               ));
endtask

// One repair session: run, states, new spares and programming
task automatic fuse_session(input logic [NumMems-1:0] groups, input logic [NumMems-1:0] faulty,
                            input fuse_need_t needs[$], input string what);
  logic [NumMems-1:0] done, fail;
  abr_mem_info_t info;
  repair_run(groups, ModeRepair, 8);
  run_summary(done, fail);
  tb_check(done == groups && fail == '0, $sformatf(
           "%s: DONE 0x%012h FAIL 0x%012h, run of 0x%012h", what, done, fail, groups));
  for (int m = 0; m < NumMems; m++) begin
    if (!groups[m]) continue;
    mem_status(m, info);
    if (tb_mismatch(info.state != (faulty[m] ? StRepaired : StPass)))
      tb_error($sformatf(
               "%s: memory %0d state %0d, expected %0d",
               what,
               m,
               info.state,
               faulty[m] ? StRepaired : StPass
               ));
  end
  foreach (rec_log[i])
    if (tb_mismatch(!rec_log[i].rec.report && !rec_log[i].rec.test))
      tb_error(
          $sformatf(
          "%s: retest failure on memory %0d row %0d", what, rec_log[i].rec.mem, rec_log[i].rec.row
          ));
  quiesce(1'b1);
  fuse_absorb(groups, needs, what);
  fuse_program_check(what);
  fuse_check_spares(what);
endtask

function automatic fuse_need_t fuse_need(input abr_rep_kind_e kind, input int target,
                                         input int addr);
  fuse_need_t need;
  need.kind   = kind;
  need.target = target;
  need.addr   = addr;
  return need;
endfunction

task automatic fuse_round_trip();
  fuse_need_t needs[$];
  logic [NumMems-1:0] faulty, groups, all_groups, done, fail;
  abr_mem_info_t info;
  int            retest_fails;

  repair_clear_faults();
  fuse_start("round trip, empty store");
  fuse_set_pulse(FusePulseReset);
  all_groups = '0;

  // First insertion: must-repair rows and columns on every shape
  for (int b = 0; b < 3; b++) repair_stuck(40, 10, 1, 5 + 36 * b, b % 2);
  repair_stuck(41, 3, 0, 12, 1);
  repair_stuck(41, 20, 2, 12, 0);
  repair_stuck(41, 45, 3, 12, 1);
  for (int b = 0; b < 3; b++) repair_stuck(33, 100, 2, 1 + 69 * b, 1);
  for (int b = 0; b < 3; b++) repair_stuck(5, 300, 3, 2 + 38 * b, 0);
  repair_stuck(6, 11, 0, 70, 1);
  repair_stuck(6, 222, 1, 70, 0);
  repair_stuck(6, 433, 2, 70, 1);
  needs = '{
      fuse_need(RepLocRow, 40, 10),
      fuse_need(RepLocCol, 41, 12),
      fuse_need(RepLocRow, 33, 100),
      fuse_need(RepLocRow, 5, 300),
      fuse_need(RepLocCol, 6, 70)
  };
  faulty = NumMems'(1) << 40 | NumMems'(1) << 41 | NumMems'(1) << 33 | NumMems'(1) << 5 |
      NumMems'(1) << 6;
  groups = repair_group_mask(1) | repair_group_mask(8) | repair_group_mask(10);
  all_groups |= groups;
  wait_loaded();
  fuse_session(groups, faulty, needs, "first insertion");

  // Second insertion: a stuck cell in the used column slot of memory 6 shows
  // at bit 70 of row 200 and needs a spare row, since the tag bank has one
  // local column
  repair_stuck(6, 200, 1, TagBits, 1);
  for (int b = 0; b < 3; b++) repair_stuck(42, 33, 0, 50 * b - (b == 2 ? 5 : 0), 1);
  repair_stuck(40, 1, 0, 60, 1);
  repair_stuck(40, 2, 1, 60, 0);
  repair_stuck(40, 3, 3, 60, 1);
  needs = '{
      fuse_need(RepLocRow, 6, 200),
      fuse_need(RepLocRow, 42, 33),
      fuse_need(RepLocCol, 40, 60)
  };
  faulty = NumMems'(1) << 6 | NumMems'(1) << 42 | NumMems'(1) << 40;
  groups = repair_group_mask(1) | repair_group_mask(10);
  all_groups |= groups;
  fuse_session(groups, faulty, needs, "second insertion");

  // Third insertion
  repair_stuck(34, 5, 0, 143, 1);
  repair_stuck(34, 6, 1, 143, 0);
  repair_stuck(34, 7, 2, 143, 1);
  for (int b = 1; b < 4; b++) repair_stuck(46, 63, 3, b, 0);
  for (int b = 1; b < 4; b++) repair_stuck(33, 17, 0, 10 * b, 1);
  for (int b = 0; b < 3; b++) repair_stuck(0, 511, 0, b, 1);
  needs = '{
      fuse_need(RepLocCol, 34, 143),
      fuse_need(RepLocRow, 46, 63),
      fuse_need(RepLocRow, 33, 17),
      fuse_need(RepLocRow, 0, 511)
  };
  faulty = NumMems'(1) << 34 | NumMems'(1) << 46 | NumMems'(1) << 33 | NumMems'(1) << 0;
  groups = repair_group_mask(0) | repair_group_mask(8) | repair_group_mask(11);
  all_groups |= groups;
  fuse_session(groups, faulty, needs, "third insertion");
  tb_check(fuse_dpi_spare_enabled() == 12, $sformatf(
           "C model holds %0d spares after three insertions, 12 expected", fuse_dpi_spare_enabled()
           ));

  // Core reset: the broadcast restores all three insertions
  fuse_powerup_check("after three insertions");
  tb_check(fuse_dpi_insertions() == 3 && fuse_dpi_spare_enabled() == 12, $sformatf(
           "store holds %0d insertions and %0d spares, expected 3 and 12",
           fuse_dpi_insertions(),
           fuse_dpi_spare_enabled()
           ));
  for (int i = 0; i < fuse_dpi_insertions(); i++) begin
    int start, len, trailer_ok, num_recs;
    fuse_dpi_insertion(i, start, len, trailer_ok, num_recs);
    tb_check(trailer_ok == 1, $sformatf("insertion %0d at word %0d does not check", i, start));
  end

  // A second March on all 48 memories sees no failure
  repair_run(RepairAllMems, ModeTest, 8);
  run_summary(done, fail);
  tb_check(done == RepairAllMems && fail == '0, $sformatf(
           "March after the power-up: DONE 0x%012h FAIL 0x%012h", done, fail));
  retest_fails = 0;
  foreach (rec_log[i]) if (!rec_log[i].rec.report) retest_fails++;
  tb_check(retest_fails == 0, $sformatf(
           "%0d failing reads in the March after the power-up", retest_fails));
  for (int m = 0; m < NumMems; m++) begin
    mem_status(m, info);
    if (tb_mismatch(info.state != StPass))
      tb_error($sformatf("memory %0d state %0d after the power-up March", m, info.state));
  end

  // Home-node data through the restored steering
  repair_traffic(all_groups, 3000, "after three insertions");
endtask

// Core reset cut into the header (word 1), a payload word (word 2) or the
// trailer (word L) of the second insertion
task automatic fuse_reset_case(input int which);
  abr_rep_rec_t set_a[$], set_b[$], set_c[$];
  string names[3] = '{"header", "payload", "trailer"};
  int len, cut, start, skipped;
  longint unsigned waited;
  string           what;
  what = $sformatf("reset in %s", names[which]);
  fuse_set_a(set_a);
  fuse_set_b(set_b);
  fuse_set_c(set_c);
  fuse_start(what);
  fuse_soft_set(set_a);
  fuse_program_check({what, ", first insertion"});

  // The second insertion as the C model encodes it
  fuse_soft_set(set_b);
  len = fuse_encode(set_b);
  tb_check(len >= 4, $sformatf(
           "%s: second insertion of %0d words has no middle payload word", what, len));
  start             = fuse_dpi_append();
  cut               = (which == 0) ? 1 : (which == 1) ? 2 : len;

  fuse_cut_base     = fuse_pulses;
  fuse_cut_pulse    = cut;
  fuse_cut_done     = 1'b0;
  fuse_prog_allowed = 1'b1;
  fuse_log_addr.delete();
  reg_write(RegFuseCtrl, 32'h1);
  waited = 0;
  while (!fuse_cut_done && waited < 200 * (fuse_pulse_cycles + 20)) begin
    tb_idle(10);
    waited += 10;
  end
  if (!fuse_cut_done) tb_fatal($sformatf("%s: strobe %0d never came", what, cut));
  wait (rst_n === 1'b1 && !fuse_cut_fire);
  fuse_cut_pulse    = 0;
  fuse_prog_allowed = 1'b0;
  tb_swq            = 1'b0;
  tb_check(fuse_cut_addr == start + cut - 1, $sformatf(
           "%s: the reset cut word %0d, the C model puts this strobe at word %0d",
           what,
           fuse_cut_addr,
           start + cut - 1
           ));

  // Words written before the cut are whole, the cut one is partial, the rest blank
  for (int i = 0; i < len; i++) begin
    logic [31:0] expected;
    expected = 32'(fuse_dpi_enc_word(i));
    if (i == cut - 1) expected = fuse_partial(expected);
    else if (i > cut - 1) expected = '0;
    tb_check(fuse_mem[start+i] == expected, $sformatf(
             "%s: word %0d of the broken insertion holds 0x%08h, expected 0x%08h",
             what,
             start + i,
             fuse_mem[start+i],
             expected
             ));
  end

  // The broken insertion is skipped and the first one restored
  wait_loaded();
  fuse_model_from_store();
  void'(fuse_dpi_walk());
  skipped = fuse_dpi_skipped();
  if (which == 0)
    tb_check(skipped == 1 && fuse_dpi_insertions() == 1 && fuse_dpi_append() == start + 1,
             $sformatf(
             "%s: C model skips %0d words and sees %0d insertions, append %0d",
             what,
             skipped,
             fuse_dpi_insertions(),
             fuse_dpi_append()
             ));
  else
    tb_check(fuse_dpi_insertions() == 2 && fuse_dpi_append() == start + len, $sformatf(
             "%s: C model sees %0d insertions, append %0d",
             what,
             fuse_dpi_insertions(),
             fuse_dpi_append()
             ));
  for (int i = 1; i < fuse_dpi_insertions(); i++) begin
    int ins_start, ins_len, trailer_ok, num_recs;
    fuse_dpi_insertion(i, ins_start, ins_len, trailer_ok, num_recs);
    tb_check(trailer_ok == 0, $sformatf("%s: broken insertion at %0d checks", what, ins_start));
  end
  fuse_broadcast_check({what, ", power-up after the cut"});

  // The repairs are found again and appended after the broken insertion
  quiesce(1'b1);
  fuse_set_pulse(FuseTestPulse);
  fuse_soft_set(set_b);
  fuse_soft_set(set_c);
  fuse_program_check({what, ", insertion after the cut"});
  tb_check(
      fuse_exp_start == fuse_dpi_append() - fuse_exp_len &&
               fuse_exp_start == (which == 0 ? start + 1 : start + len),
      $sformatf("%s: new insertion at word %0d", what, fuse_exp_start));
  fuse_powerup_check({what, ", final power-up"});
  tb_check(fuse_dpi_spare_enabled() == set_a.size() + set_b.size() + set_c.size(), $sformatf(
           "%s: %0d spares restored, expected %0d",
           what,
           fuse_dpi_spare_enabled(),
           set_a.size() + set_b.size() + set_c.size()
           ));
endtask

// A header bit that fails to blow: the header is tried again at the next word
task automatic fuse_header_stuck();
  abr_rep_rec_t set_a[$], set_b[$], set_c[$];
  int start, len, bit_pos;
  logic [31:0] header;
  fuse_set_a(set_a);
  fuse_set_b(set_b);
  fuse_set_c(set_c);
  fuse_start("header stuck");
  fuse_soft_set(set_a);
  fuse_program_check("header stuck, first insertion");

  fuse_soft_set(set_b);
  len     = fuse_encode(set_b);
  header  = 32'(fuse_dpi_enc_word(0));
  start   = fuse_dpi_append();
  bit_pos = 0;
  while (!header[bit_pos]) bit_pos++;
  fuse_weak[start] = 32'h1 << bit_pos;
  fuse_dpi_weak(start, int'(32'h1 << bit_pos));
  fuse_program_check("header stuck, second insertion");
  tb_check(fuse_exp_retry == 1 && fuse_exp_start == start + 1 && fuse_exp_len == len, $sformatf(
           "C model: %0d header retries, start %0d length %0d",
           fuse_exp_retry,
           fuse_exp_start,
           fuse_exp_len
           ));
  fuse_check_spares("header stuck, after programming");

  fuse_powerup_check("header stuck, power-up");
  tb_check(fuse_dpi_skipped() == 1, $sformatf(
           "C model skipped %0d words, the broken header only expected", fuse_dpi_skipped()));

  quiesce(1'b1);
  fuse_set_pulse(FuseTestPulse);
  fuse_soft_set(set_c);
  fuse_program_check("header stuck, third insertion");
  tb_check(fuse_exp_start == start + 1 + len, $sformatf(
           "third insertion at word %0d, expected %0d", fuse_exp_start, start + 1 + len));
  fuse_powerup_check("header stuck, final power-up");
endtask

// A payload bit that fails to blow: verify fails, nothing is marked fused,
// and the next command writes the same records after the failed insertion
task automatic fuse_payload_stuck();
  abr_rep_rec_t set_a[$], set_b[$];
  int start, len, bit_pos;
  logic [31:0] payload;
  fuse_set_a(set_a);
  fuse_set_b(set_b);
  fuse_start("payload stuck");
  fuse_soft_set(set_a);
  fuse_program_check("payload stuck, first insertion");

  fuse_soft_set(set_b);
  len     = fuse_encode(set_b);
  payload = 32'(fuse_dpi_enc_word(2));
  start   = fuse_dpi_append();
  bit_pos = 31;
  while (!payload[bit_pos]) bit_pos--;
  fuse_weak[start+2] = 32'h1 << bit_pos;
  fuse_dpi_weak(start + 2, int'(32'h1 << bit_pos));
  fuse_program_check("payload stuck, failing insertion");
  tb_check(fuse_exp_verify == 1 && fuse_exp_start == start, "C model: verify failure expected");
  fuse_check_spares("payload stuck, nothing marked");

  fuse_program_check("payload stuck, insertion again");
  tb_check(fuse_exp_verify == 0 && fuse_exp_start == start + len, $sformatf(
           "C model: second try at word %0d verify fail %0d", fuse_exp_start, fuse_exp_verify));
  fuse_check_spares("payload stuck, marked after the second try");

  fuse_powerup_check("payload stuck, power-up");
  tb_check(fuse_dpi_insertions() == 3 && fuse_dpi_spare_enabled() == set_a.size() + set_b.size(),
           $sformatf(
           "C model: %0d insertions, %0d spares", fuse_dpi_insertions(), fuse_dpi_spare_enabled()));
endtask

// No room for the insertion: nothing written, FULL set, nothing marked
task automatic fuse_store_full();
  abr_rep_rec_t fill[$], set_c[$];
  logic [31:0] status;
  int pos, len;
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");

  // Two insertions as full of global-row repeats as their lengths allow leave
  // three words, and the repeats are refused on the bus
  pos = 0;
  for (int part = 0; part < 2; part++) begin
    int target_len;
    target_len = (part == 0) ? 100 : FuseWords - 3 - 100;
    fill.delete();
    forever begin
      fill.push_back(repair_rec(
                     RepGlbRow,
                     fill.size() % NumTagGroups,
                     (fill.size() / 8) % 2,
                     0,
                     (fill.size() * 7) % TagRows
                     ));
      len = fuse_encode(fill);
      if (len > target_len || fill.size() > 255) begin
        void'(fill.pop_back());
        len = fuse_encode(fill);
        break;
      end
    end
    for (int i = 0; i < len; i++) fuse_dpi_poke(pos + i, fuse_dpi_enc_word(i));
    pos += len;
  end
  fuse_store_from_model();
  fuse_powerup_check("store with three words left");
  tb_check(fuse_dpi_append() == FuseWords - 3, $sformatf(
           "C model append %0d, 125 expected", fuse_dpi_append()));
  quiesce(1'b1);
  fuse_set_pulse(FuseTestPulse);

  // Nothing to program: the command ends without a strobe and without FULL
  fuse_program_check("no unfused spare");
  tb_check(fuse_exp_records == 0, "C model found spares to program");

  fuse_set_c(set_c);
  fuse_soft_set(set_c);
  fuse_program_check("insertion that does not fit");
  tb_check(fuse_exp_full == 1, "C model: the insertion fits");
  reg_read(RegFuseStatus, status);
  tb_check(status[FuseStFull] && !status[FuseStBusy], $sformatf(
           "FUSE_STATUS 0x%08h after a command that does not fit", status));
  fuse_check_spares("store full, nothing marked");
  fuse_powerup_check("store full, power-up");
endtask

// FUSE_CTRL.PROGRAM refused while the broadcast, a run, the fuse controller
// itself or a chain operation is busy. Each refusal sets FUSE_STATUS.REFUSED
// and the next accepted command clears it.
task automatic fuse_prog_busy();
  abr_rep_rec_t        set_a  [$];
  abr_rep_rec_t        queried[2];
  logic         [31:0] status;
  bit                  err;
  fuse_set_a(set_a);
  fuse_start("program refused");

  // Before the power-up broadcast is done
  tb_reset(8);
  tb_idle(6);
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(repair_loaded === 1'b0, "test too late, the broadcast was already done");
  tb_check(err, "FUSE_CTRL.PROGRAM before the power-up broadcast accepted");
  wait_loaded();
  reg_expect(RegFuseStatus, 32'h1 << FuseStRefused, 32'h1 << FuseStRefused,
             "FUSE_STATUS.REFUSED after the broadcast");

  // An accepted command with no spare to program clears it
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(!err, "FUSE_CTRL.PROGRAM refused after the broadcast");
  do begin
    tb_idle(20);
    reg_read(RegFuseStatus, status);
  end while (status[FuseStBusy]);
  tb_check(!status[FuseStRefused], "FUSE_STATUS.REFUSED after an accepted command");
  quiesce(1'b1);
  fuse_set_pulse(FuseTestPulse);
  fuse_soft_set(set_a);

  // While a lane runs
  run_setup(ModeTest, 1, 8, AlgoMarchCm, repair_group_mask(10));
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegCmd, 32'h1);
  tb_idle(50);
  reg_expect(RegStatus, 32'h1, 32'h1, "STATUS.BUSY during the run");
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, "FUSE_CTRL.PROGRAM accepted while a lane runs");
  reg_read(RegFuseStatus, status);
  tb_check(!status[FuseStBusy], "FUSE_STATUS.BUSY after a refused command");
  tb_check(status[FuseStRefused], "FUSE_STATUS.REFUSED clear after a command refused in a run");
  run_wait(500_000);
  fn_forget(repair_group_mask(10));
  tb_check(fuse_pulses == 0, $sformatf("%0d fuse strobes after refused commands", fuse_pulses));
  fuse_compare_store("program refused while a lane runs");

  // While the fuse controller programs: a second command, a record write and
  // a chain command are refused
  fuse_predict_program();
  fuse_prog_allowed = 1'b1;
  fuse_log_addr.delete();
  reg_write(RegFuseCtrl, 32'h1);
  tb_idle(5);
  reg_expect(RegFuseStatus, 32'h1, 32'h1 | 32'h1 << FuseStRefused,
             "FUSE_STATUS.BUSY set and REFUSED cleared by the accepted command");
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, "second FUSE_CTRL.PROGRAM accepted while programming");
  reg_expect(RegFuseStatus, 32'h1 << FuseStRefused, 32'h1 << FuseStRefused,
             "FUSE_STATUS.REFUSED after a command refused while programming");
  apb_write(RegRepWr, 32'(repair_rec(RepLocRow, 44, 0, 0, 9)), err);
  tb_check(err, "REP_WR accepted while programming");
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(err, "CHAIN_CTRL.READ accepted while programming");
  do begin
    tb_idle(20);
    reg_read(RegFuseStatus, status);
  end while (status[FuseStBusy]);
  fuse_prog_allowed = 1'b0;
  fuse_compare_store("programming with refused commands");
  tb_check(fuse_log_addr.size() == fuse_exp_len, $sformatf(
           "%0d strobes, C model expects %0d", fuse_log_addr.size(), fuse_exp_len));
  fuse_check_spares("programming with refused commands");

  // A programmed spare reads fused, a spare enabled over REP_WR does not
  fuse_soft(repair_rec(RepLocRow, 44, 0, 0, 9));
  queried = '{set_a[0], repair_rec(RepLocRow, 44, 0, 0, 0)};
  foreach (queried[i]) begin
    repair_query(queried[i], status);
    tb_check(status[RepStValid] && status[RepStEn] && status[RepStFused] == (i == 0), $sformatf(
             "%s: REP_STATUS 0x%08h, expected enabled and %s",
             fuse_rec_text(
                 queried[i]
             ),
             status,
             i == 0 ? "fused" : "not fused"
             ));
  end

  // During a chain readout
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(!err, "CHAIN_CTRL.READ refused with the access open");
  tb_idle(10);
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, "FUSE_CTRL.PROGRAM accepted during a chain readout");
  chain_drain("program refused");
  tb_check(fuse_pulses == fuse_exp_len, "fuse strobes after a refused command");
  fuse_program_check("program after the refusals");
  fuse_powerup_check("program refused, power-up");
endtask

// STORE CORNERS
// CRC-16/CCITT-FALSE over whole words, most significant byte first, written
// from the store format for insertions whose header or trailer a test edits
function automatic logic [15:0] fuse_crc16(input logic [31:0] words[$], input int count);
  logic [15:0] crc;
  crc = 16'hFFFF;
  for (int w = 0; w < count; w++) begin
    for (int b = 3; b >= 0; b--) begin
      crc ^= {words[w][8*b+:8], 8'h00};
      for (int k = 0; k < 8; k++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
  end
  return crc;
endfunction

// Insertion of the records in the given order by the C model's encoder. A
// count of zero or more replaces N in the header, and the trailer is made
// again with the signature and the unchecked byte given.
function automatic void fuse_insertion(input abr_rep_rec_t recs[$], input int count,
                                       input logic [7:0] signature, input logic [7:0] spare_byte,
                                       output logic [31:0] words[$]);
  int len;
  fuse_dpi_enc_clear();
  foreach (recs[i]) fuse_dpi_enc_add(int'(recs[i]));
  len = fuse_dpi_enc_build();
  words.delete();
  for (int i = 0; i < len; i++) words.push_back(32'(fuse_dpi_enc_word(i)));
  if (len < 3) return;
  if (count >= 0) words[0][31:16] = {~8'(count), 8'(count)};
  words[len-1] = {signature, spare_byte, fuse_crc16(words, len - 1)};
endfunction

// Insertion of L words with no record: header, zero payload, trailer
function automatic void fuse_empty_insertion(input int len, output logic [31:0] words[$]);
  words.delete();
  words.push_back({8'hFF, 8'h00, ~8'(len), 8'(len)});
  for (int i = 1; i < len - 1; i++) words.push_back(32'h0);
  words.push_back({8'hA5, 8'h00, fuse_crc16(words, len - 1)});
endfunction

function automatic void fuse_poke_words(inout int pos, input logic [31:0] words[$]);
  foreach (words[i]) fuse_dpi_poke(pos + i, int'(words[i]));
  pos += words.size();
endfunction

// Words that are not good headers, insertions whose trailer does not check,
// an insertion with no record, headers whose count is above or below the
// records of the payload, and local records naming memories above 47, each
// followed by records that must still decode. Every power-up is checked
// against the C model's walk, then a program command appends after the store.
task automatic fuse_walk_corners();
  abr_rep_rec_t        recs     [$];
  abr_rep_rec_t        set_c    [$];
  logic         [31:0] words    [$];
  int                  pos;
  int                  pos_last;

  for (int phase = 0; phase < 3; phase++) begin
    string what;
    what = $sformatf("walk corners, store %0d", phase);
    fuse_dpi_reset();
    tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
    pos = 1;  // word 0 blank

    // Nonblank words that are not good headers: garbage, a length below 3,
    // complements that do not check, and a header whose count complement fails
    fuse_dpi_poke(pos++, int'(32'hDEAD_BEEF));
    fuse_dpi_poke(pos++, int'({8'hFE, 8'h01, 8'hFD, 8'h02}));
    fuse_dpi_poke(pos++, int'({8'hFE, 8'h01, 8'hFB, 8'h05}));
    fuse_dpi_poke(pos++, int'({8'hFF, 8'h01, 8'hFA, 8'h05}));

    // No record, trailer checks
    fuse_empty_insertion(3 + phase, words);
    fuse_poke_words(pos, words);

    // N above the records of the payload
    recs = '{
        repair_rec(RepLocRow, 5, 0, 0, 100),
        repair_rec(RepLocCol, 33, 1, 0, 140),
        repair_rec(RepGlbRow, 3, 1, 0, 77)
    };
    fuse_insertion(recs, 9, 8'hA5, 8'h00, words);
    fuse_poke_words(pos, words);

    // Local records above memory 47, then records behind them
    recs = '{
        repair_rec(RepLocRow, 50, 1, 0, 3),
        repair_rec(RepLocCol, 63, 0, 0, 101),
        repair_rec(RepLocRow, 48, 0, 0, 63),
        repair_rec(RepLocRow, 44, 0, 0, 9),
        repair_rec(RepComCol, 2, 0, 1, 66),
        repair_rec(RepLocCol, 38, 1, 0, 7)
    };
    fuse_insertion(recs, -1, 8'hA5, 8'h00, words);
    fuse_poke_words(pos, words);

    // N below the records of the payload
    recs = '{
        repair_rec(RepLocRow, 6, 1, 0, 200),
        repair_rec(RepLocRow, 7, 0, 0, 201),
        repair_rec(RepLocRow, 9, 0, 0, 202)
    };
    fuse_insertion(recs, 1, 8'hA5, 8'h00, words);
    fuse_poke_words(pos, words);

    // Good CRC under a wrong signature, then a wrong CRC
    recs = '{repair_rec(RepLocRow, 8, 0, 0, 5), repair_rec(RepComCol, 5, 1, 3, 11)};
    fuse_insertion(recs, -1, 8'hA4, 8'h00, words);
    fuse_poke_words(pos, words);
    fuse_insertion(recs, -1, 8'hA5, 8'h00, words);
    pos_last        = words.size() - 1;
    words[pos_last] = words[pos_last] ^ 32'h1;
    fuse_poke_words(pos, words);

    // Unchecked trailer byte set
    recs = '{repair_rec(RepLocCol, 41, 0, 0, 90), repair_rec(RepGlbRow, 7, 0, 0, 511)};
    fuse_insertion(recs, -1, 8'hA5, 8'h5A, words);
    fuse_poke_words(pos, words);

    // A header that does not fit before word 128
    fuse_dpi_poke(pos, int'({8'hFF, 8'h00, ~8'(FuseWords - pos + 1), 8'(FuseWords - pos + 1)}));
    pos++;

    // Store end: open (0), a last word that is not a header (1), or an
    // insertion whose trailer fails ending at word 127 (2)
    if (phase == 1) begin
      fuse_dpi_poke(FuseWords - 1, 32'h0000_0100);
    end else if (phase == 2) begin
      recs = '{repair_rec(RepLocRow, 12, 1, 0, 12)};
      fuse_insertion(recs, -1, 8'h5A, 8'h00, words);
      pos = FuseWords - words.size();
      fuse_poke_words(pos, words);
    end

    fuse_store_from_model();
    fuse_powerup_check(what);

    // Programming goes after the walk's append pointer, or finds the store full
    quiesce(1'b1);
    fuse_set_pulse(FuseTestPulse);
    fuse_set_c(set_c);
    fuse_soft_set(set_c);
    fuse_program_check({what, ", program"});
    tb_check(fuse_exp_full == (phase != 0), $sformatf("%s: C model full %0d", what, fuse_exp_full));
    fuse_powerup_check({what, ", power-up after the program command"});
  end
endtask

// More than 255 records in one power-up, narrow global-row records that
// repeat the 16 global spares: FUSE_STATUS.RECORDS saturates at 255, and the
// broadcast still ends within the power-up target
task automatic fuse_records_saturate();
  abr_rep_rec_t        recs [$];
  logic         [31:0] words[$];
  int                  pos;
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
  pos = 0;
  for (int part = 0; part < 2; part++) begin
    recs.delete();
    for (int i = 0; i < (part == 0 ? 200 : 60); i++)
    recs.push_back(repair_rec(
                   RepGlbRow, (i + part) % NumTagGroups, (i / 8) % 2, 0, (37 * i + part) % TagRows
                   ));
    fuse_insertion(recs, -1, 8'hA5, 8'h00, words);
    fuse_poke_words(pos, words);
  end
  tb_check(pos <= FuseWords, $sformatf("%0d words do not fit the store", pos));
  fuse_store_from_model();
  fuse_powerup_check("more than 255 records");
  tb_check(fuse_dpi_walk() == 260, $sformatf(
           "C model broadcasts %0d records, 260 expected", fuse_dpi_walk()));
  reg_expect(RegFuseStatus, 32'hFF << FuseStRecordsLsb, 32'hFF << FuseStRecordsLsb,
             "FUSE_STATUS.RECORDS after 260 records");
endtask

// A header bit that never blows with too few words left: the retry one word
// on no longer fits, so the command ends with HEADER_RETRY and FULL
task automatic fuse_retry_full();
  abr_rep_rec_t        set_c  [$];
  logic         [31:0] words  [$];
  logic         [31:0] status;
  int len, pos, bit_pos;

  fuse_set_c(set_c);
  len = fuse_encode(set_c);
  for (int round = 0; round < 2; round++) begin
    string what;
    what = $sformatf("header retry into a full store, %0d words spare", round);
    fuse_dpi_reset();
    tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");

    // Empty insertions up to len + round words before the end
    pos = 0;
    while (pos < FuseWords - len - round) begin
      int rest, chunk;
      rest  = FuseWords - len - round - pos;
      chunk = rest > 100 ? 100 : rest;
      if (rest - chunk != 0 && rest - chunk < 3) chunk = rest - 3;
      if (chunk >= 3) begin
        fuse_empty_insertion(chunk, words);
        fuse_poke_words(pos, words);
      end else begin
        fuse_dpi_poke(pos, 32'h0000_0001);
        pos++;
      end
    end
    fuse_store_from_model();
    fuse_powerup_check(what);
    tb_check(fuse_dpi_append() == FuseWords - len - round, $sformatf(
             "%s: C model append %0d", what, fuse_dpi_append()));

    // Header bits that never blow at the append pointer and, in round 1, at
    // the word after it too
    quiesce(1'b1);
    fuse_set_pulse(FuseTestPulse);
    fuse_soft_set(set_c);
    pos     = fuse_dpi_append();
    bit_pos = 0;
    begin
      logic [31:0] header;
      header = {~8'(set_c.size()), 8'(set_c.size()), ~8'(len), 8'(len)};
      while (!header[bit_pos]) bit_pos++;
      for (int w = 0; w <= round; w++) begin
        fuse_weak[pos+w] = 32'h1 << bit_pos;
        fuse_dpi_weak(pos + w, int'(32'h1 << bit_pos));
      end
    end
    fuse_program_check(what);
    tb_check(fuse_exp_full == 1 && fuse_exp_retry == round + 1, $sformatf(
             "%s: C model full %0d after %0d header retries", what, fuse_exp_full, fuse_exp_retry));
    reg_read(RegFuseStatus, status);
    tb_check(status[FuseStFull] && status[FuseStHeaderRetry] && !status[FuseStVerifyFail],
             $sformatf("%s: FUSE_STATUS 0x%08h", what, status));
    fuse_check_spares({what, ", nothing marked"});
    fuse_powerup_check({what, ", power-up"});
  end
endtask

// A trailer bit that never blows: verify fails at the last word, nothing is
// marked, the power-up skips the insertion by its length, and the next
// command writes the records again behind it
task automatic fuse_trailer_stuck();
  abr_rep_rec_t set_a[$], set_b[$];
  int start, len, bit_pos;
  logic [31:0] trailer;
  fuse_set_a(set_a);
  fuse_set_b(set_b);
  fuse_start("trailer stuck");
  fuse_soft_set(set_a);
  fuse_program_check("trailer stuck, first insertion");

  fuse_soft_set(set_b);
  len     = fuse_encode(set_b);
  trailer = 32'(fuse_dpi_enc_word(len - 1));
  start   = fuse_dpi_append();
  bit_pos = 0;
  while (!trailer[bit_pos]) bit_pos++;
  fuse_weak[start+len-1] = 32'h1 << bit_pos;
  fuse_dpi_weak(start + len - 1, int'(32'h1 << bit_pos));
  fuse_program_check("trailer stuck, failing insertion");
  tb_check(fuse_exp_verify == 1 && fuse_exp_start == start, "C model: verify failure expected");
  fuse_check_spares("trailer stuck, nothing marked");

  fuse_powerup_check("trailer stuck, power-up");
  quiesce(1'b1);
  fuse_set_pulse(FuseTestPulse);
  fuse_soft_set(set_b);
  fuse_program_check("trailer stuck, insertion again");
  tb_check(fuse_exp_verify == 0 && fuse_exp_start == start + len, $sformatf(
           "C model: second try at word %0d verify fail %0d", fuse_exp_start, fuse_exp_verify));
  fuse_powerup_check("trailer stuck, final power-up");
  tb_check(fuse_dpi_spare_enabled() == set_a.size() + set_b.size(), $sformatf(
           "trailer stuck: %0d spares restored, expected %0d",
           fuse_dpi_spare_enabled(),
           set_a.size() + set_b.size()
           ));
endtask

// Core reset at points of a program command where no strobe is cut: while the
// spares are counted, between strobes, during the read-back and while the
// spares are marked. The power-up restores what the store holds, as the C
// model walks it, and a later command appends behind it.
task automatic fuse_reset_phases();
  abr_rep_rec_t set_a[$], set_b[$];
  // Cycles after the command (points 0 to 2), after the end of the header
  // strobe (3), after the last strobe (4 to 7)
  int unsigned delays[8] = '{3, 150, 400, 1, 2, 30, 200, 900};
  fuse_set_a(set_a);
  fuse_set_b(set_b);
  for (int point = 0; point < 8; point++) begin
    string           what;
    int              len;
    int              base;
    int              written;
    longint unsigned waited;
    what = $sformatf("reset in programming, point %0d", point);
    fuse_start(what);
    fuse_soft_set(set_a);
    fuse_program_check({what, ", first insertion"});
    fuse_soft_set(set_b);
    len               = fuse_encode(set_b);
    base              = fuse_pulses;
    fuse_prog_allowed = 1'b1;
    reg_write(RegFuseCtrl, 32'h1);
    waited = 0;
    if (point >= 3) begin
      int target;
      target = (point == 3) ? 1 : len;
      while (fuse_pulses - base < target && waited < 100 * (fuse_pulse_cycles + 40)) begin
        @(posedge clk);
        waited++;
      end
      tb_check(fuse_pulses - base == target, $sformatf(
               "%s: %0d strobes seen, %0d expected", what, fuse_pulses - base, target));
    end
    tb_idle(delays[point]);
    // A strobe in progress is cut by the reset, which loses its insertion too
    written = (fuse_pulse_len == 0) ? fuse_pulses - base : -1;
    tb_reset(8);
    fuse_prog_allowed = 1'b0;
    wait_loaded();
    fuse_model_from_store();
    void'(fuse_dpi_walk());
    fuse_broadcast_check({what, ", power-up"});
    if (tb_mismatch(fuse_dpi_insertions() == 0))
      tb_error($sformatf("%s: first insertion lost", what));
    for (int i = 0; i < fuse_dpi_insertions(); i++) begin
      int ins_start, ins_len, trailer_ok, num_recs;
      fuse_dpi_insertion(i, ins_start, ins_len, trailer_ok, num_recs);
      if (i == 0)
        tb_check(trailer_ok != 0 && num_recs == set_a.size(), $sformatf(
                 "%s: first insertion lost (trailer %0d, %0d records)", what, trailer_ok, num_recs
                 ));
    end
    tb_check(fuse_dpi_spare_enabled() == set_a.size() + (written == len ? set_b.size() : 0),
             $sformatf(
             "%s: %0d spares restored with %0d of %0d words written",
             what,
             fuse_dpi_spare_enabled(),
             written,
             len
             ));

    // The lost soft repairs are written again and appended
    quiesce(1'b1);
    fuse_set_pulse(FuseTestPulse);
    fuse_soft_set(set_b);
    fuse_program_check({what, ", insertion after the reset"});
    fuse_powerup_check({what, ", final power-up"});
    tb_check(fuse_dpi_spare_enabled() == set_a.size() + set_b.size(), $sformatf(
             "%s: %0d spares after the final power-up", what, fuse_dpi_spare_enabled()));
  end
endtask

// CHAIN HELPERS
// From a chain command until CHAIN_STATUS.BUSY falls, ready_o and
// repair_loaded_o must be low. The monitor notes the first cycle either is
// high, and every status read that still shows BUSY after it is an error.
logic [31:0] chain_seen[ChainWords];
bit chain_active = 1'b0;
longint unsigned chain_rise = 0;
bit chain_hold_till_loaded = 1'b0;  // ready_o low until repair_loaded_o rises

always @(posedge clk) begin
  if (chain_active && rst_n && chain_rise == 0 && (ready === 1'b1 || repair_loaded === 1'b1))
    chain_rise = cycle;
  if (chain_hold_till_loaded && repair_loaded === 1'b1) chain_hold_till_loaded = 1'b0;
  if (tb_monitor_mismatch(chain_hold_till_loaded && ready === 1'b1))
    tb_error("ready_o high before the broadcast after an abandoned load ended");
end

task automatic chain_begin();
  tb_idle(2);
  chain_rise   = 0;
  chain_active = 1'b1;
endtask

function automatic void chain_check_low(input bit busy, input string what);
  if (tb_mismatch(chain_active && chain_rise != 0 && busy && chain_rise + 2 < cycle))
    tb_error($sformatf(
             "%s: ready_o or repair_loaded_o high from cycle %0d while the chain operation runs",
             what,
             chain_rise
             ));
endfunction

task automatic chain_wait_word(input string what, output bit ok);
  logic        [31:0] status;
  int unsigned        polls;
  polls = 0;
  ok    = 1'b0;
  forever begin
    reg_read(RegChainStatus, status);
    chain_check_low(1'b1, what);
    if (status[ChainStWord]) begin
      ok = 1'b1;
      break;
    end
    polls++;
    if (polls > 400) begin
      tb_error($sformatf("%s: CHAIN_STATUS.WORD never set (0x%08h)", what, status));
      break;
    end
  end
endtask

task automatic chain_wait_idle(input string what, input int unsigned limit);
  logic            [31:0] status;
  longint unsigned        start;
  start = cycle;
  forever begin
    reg_read(RegChainStatus, status);
    chain_check_low(status[ChainStBusy], what);
    if (!status[ChainStBusy]) break;
    if (cycle - start > limit) begin
      tb_error($sformatf("%s: CHAIN_STATUS.BUSY still set after %0d cycles", what, cycle - start));
      break;
    end
  end
  chain_active = 1'b0;
endtask

// Readout into chain_seen
task automatic chain_readout(input string what);
  bit err, ok;
  for (int i = 0; i < ChainWords; i++) chain_seen[i] = '0;
  apb_write(RegChainCtrl, 32'h1, err);
  if (tb_mismatch(err)) begin
    tb_error($sformatf("%s: CHAIN_CTRL.READ refused", what));
    return;
  end
  chain_begin();
  for (int i = 0; i < ChainWords; i++) begin
    chain_wait_word($sformatf("%s, word %0d", what, i), ok);
    if (!ok) break;
    reg_read(RegChainData, chain_seen[i]);
  end
  chain_wait_idle(what, 2000);
endtask

// Read out whatever words a running readout still offers
task automatic chain_drain(input string what);
  logic [31:0] status, data;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(RegChainStatus, status);
    if (!status[ChainStBusy]) break;
    if (status[ChainStWord]) reg_read(RegChainData, data);
    if (cycle - start > 20000) begin
      tb_error($sformatf("%s: chain readout did not end", what));
      break;
    end
  end
endtask

// Readout compared with the C model's image, meaningful bits only
task automatic chain_check_image(input string what);
  int unsigned shown;
  shown = 0;
  for (int i = 0; i < ChainWords; i++) begin
    logic [31:0] expected, mask;
    expected = 32'(fuse_dpi_chain_word(i));
    mask     = 32'(fuse_dpi_chain_mask(i));
    if (tb_mismatch((chain_seen[i] & mask) != (expected & mask))) begin
      shown++;
      if (shown <= 6)
        tb_error($sformatf(
                 "%s: image word %0d 0x%08h, C model 0x%08h under mask 0x%08h",
                 what,
                 i,
                 chain_seen[i],
                 expected,
                 mask
                 ));
    end
  end
endtask

// Load of the first count words of image
task automatic chain_load_words(input logic [31:0] image[ChainWords], input int count,
                                input string what);
  bit err, ok;
  apb_write(RegChainCtrl, 32'h2, err);
  if (tb_mismatch(err)) begin
    tb_error($sformatf("%s: CHAIN_CTRL.LOAD refused", what));
    return;
  end
  chain_begin();
  for (int i = 0; i < count; i++) begin
    chain_wait_word($sformatf("%s, word %0d", what, i), ok);
    if (!ok) break;
    apb_write(RegChainData, image[i], err);
    if (tb_mismatch(err)) tb_error($sformatf("%s: CHAIN_DATA word %0d refused", what, i));
  end
endtask

// Soft and fused records for the chain tests, on spares of every kind
function automatic void chain_set(output abr_rep_rec_t recs[$]);
  recs = '{
      repair_rec(RepLocRow, 0, 0, 0, 257),
      repair_rec(RepLocCol, 31, 0, 0, 64),
      repair_rec(RepLocRow, 32, 1, 0, 100),
      repair_rec(RepLocCol, 39, 1, 0, 129),
      repair_rec(RepLocRow, 40, 0, 0, 33),
      repair_rec(RepLocCol, 47, 1, 0, 95),
      repair_rec(RepGlbRow, 0, 0, 0, 1),
      repair_rec(RepComCol, 7, 1, 2, 79)
  };
endfunction

// Fuse store holding one insertion of recs, broadcast at power-up
task automatic chain_start_with_fuses(input abr_rep_rec_t recs[$], input string what);
  int len;
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
  len = fuse_encode(recs);
  for (int i = 0; i < len; i++) fuse_dpi_poke(i, fuse_dpi_enc_word(i));
  fuse_store_from_model();
  fuse_powerup_check(what);
  quiesce(1'b1);
endtask

// CHAIN TESTS

// Readout of fused and soft repairs, twice, then a readout left waiting
task automatic chain_readout_test();
  abr_rep_rec_t fused[$], soft_recs[$];
  logic [31:0] first[ChainWords], status;
  fused = '{
      repair_rec(RepLocRow, 3, 1, 0, 44),
      repair_rec(RepLocCol, 36, 0, 0, 7),
      repair_rec(RepComCol, 2, 0, 1, 40),
      repair_rec(RepGlbRow, 5, 1, 0, 222)
  };
  chain_set(soft_recs);
  chain_start_with_fuses(fused, "chain readout");
  fuse_soft_set(soft_recs);
  reg_write(RegIrqStatus, 32'hF);

  chain_readout("first readout");
  chain_check_image("first readout");
  first = chain_seen;
  reg_expect(RegChainStatus, 32'h0, 32'h7, "CHAIN_STATUS after a readout");
  reg_expect(RegStatus, 32'h2, 32'h2, "STATUS.LOADED after a readout");
  reg_expect(RegIrqStatus, 32'h8, 32'h8, "IRQ_STATUS.LOADED after a readout");
  fuse_check_spares("after a readout");

  chain_readout("second readout");
  for (int i = 0; i < ChainWords; i++)
    tb_check(chain_seen[i] == first[i], $sformatf(
             "second readout word %0d 0x%08h, first 0x%08h", i, chain_seen[i], first[i]));

  // A word left unread: the readout finishes alone and sets FAILED
  begin
    bit err, ok;
    apb_write(RegChainCtrl, 32'h1, err);
    tb_check(!err, "third readout refused");
    for (int i = 0; i < 10 && !err; i++) begin
      chain_wait_word("third readout", ok);
      reg_read(RegChainData, chain_seen[i]);
    end
    tb_idle(ChainTimeout - 100);
    reg_expect(RegChainStatus, 32'h5, 32'h5, "CHAIN_STATUS before an unread word times out");
    chain_wait_idle("readout left waiting", 2 * ChainWords * 32 + 500);
    reg_read(RegChainStatus, status);
    tb_check(!status[ChainStBusy] && status[ChainStFailed] && !status[ChainStWord], $sformatf(
             "CHAIN_STATUS 0x%08h after an unread word timed out", status));
  end
  fuse_check_spares("after a timed-out readout");
  chain_readout("readout after the time-out");
  for (int i = 0; i < ChainWords; i++)
    tb_check(chain_seen[i] == first[i], $sformatf(
             "readout after the time-out word %0d 0x%08h, first 0x%08h", i, chain_seen[i], first[i]
             ));
  reg_expect(RegChainStatus, 32'h0, 32'h2, "CHAIN_STATUS.FAILED cleared by the next command");

  // Only the last word left unread: the image has gone round, so the time-out
  // ends the readout at once with FAILED set
  begin
    bit err, ok;
    apb_write(RegChainCtrl, 32'h1, err);
    tb_check(!err, "readout with its last word unread refused");
    for (int i = 0; i < ChainWords && !err; i++) begin
      chain_wait_word("readout with its last word unread", ok);
      if (!ok) break;
      if (i < ChainWords - 1) reg_read(RegChainData, chain_seen[i]);
    end
    tb_idle(ChainTimeout - 100);
    reg_expect(RegChainStatus, 32'h5, 32'h5, "CHAIN_STATUS while the last word waits");
    chain_wait_idle("readout with its last word unread", 500);
    reg_read(RegChainStatus, status);
    tb_check(!status[ChainStBusy] && status[ChainStFailed] && !status[ChainStWord], $sformatf(
             "CHAIN_STATUS 0x%08h after the last word timed out", status));
    reg_read(RegChainData, status);
    tb_check(status == '0, $sformatf("CHAIN_DATA 0x%08h after the readout ended", status));
  end
  fuse_check_spares("after the last word timed out");
  chain_readout("readout after the last word timed out");
  for (int i = 0; i < ChainWords; i++)
    tb_check(chain_seen[i] == first[i], $sformatf(
             "readout after the last word timed out, word %0d 0x%08h, first 0x%08h",
             i,
             chain_seen[i],
             first[i]
             ));
endtask

// A known image loaded steers the home node's data
task automatic chain_load_test();
  abr_rep_rec_t        recs [         $];
  logic         [31:0] image[ChainWords];
  bit ok, err;
  repair_clear_faults();
  fuse_start("chain load");
  quiesce(1'b1);
  tb_dpi_mem_fill(-1, 0, 0);

  // Spares of the image, some with the fused flag
  recs = '{
      repair_rec(RepLocRow, 9, 1, 0, 200),
      repair_rec(RepLocCol, 9, 0, 0, 33),
      repair_rec(RepLocRow, 34, 0, 0, 77),
      repair_rec(RepLocCol, 34, 1, 0, 5),
      repair_rec(RepLocRow, 45, 0, 0, 63),
      repair_rec(RepLocCol, 45, 1, 0, 0),
      repair_rec(RepGlbRow, 3, 0, 0, 77),
      repair_rec(RepComCol, 2, 1, 1, 40)
  };
  fuse_dpi_spare_clear();
  foreach (recs[i]) void'(fuse_dpi_spare_write(int'(recs[i]), i % 2));
  for (int i = 0; i < ChainWords; i++) image[i] = 32'(fuse_dpi_chain_word(i));

  // Faults each spare hides
  repair_stuck(9, 200, 0, 11, 1);
  repair_stuck(9, 200, 3, 60, 0);
  repair_stuck(9, 401, 2, 33, 1);
  repair_stuck(9, 10, 1, 40, 1);
  repair_stuck(34, 77, 1, 140, 1);
  repair_stuck(34, 12, 0, 5, 1);
  repair_stuck(34, 99, 2, 5, 1);
  repair_stuck(45, 63, 3, 95, 1);
  repair_stuck(45, 0, 0, 0, 1);
  repair_stuck(13, 77, 2, 7, 1);
  repair_stuck(14, 77, 0, 70, 1);

  quiesce(1'b0);
  repair_word_check(34, 12 * ColMux, '0, ok);
  tb_check(!ok, "stuck bit of memory 34 row 12 not visible before the load");
  quiesce(1'b1);

  apb_write(RegChainData, 32'h1234, err);
  tb_check(err, "CHAIN_DATA write with no load waiting accepted");
  chain_load_words(image, ChainWords, "load");
  chain_wait_idle("load", 2000);
  reg_expect(RegChainStatus, 32'h0, 32'h7, "CHAIN_STATUS after the load");
  fuse_check_spares("after the load");
  chain_readout("readout of the loaded image");
  chain_check_image("readout of the loaded image");

  quiesce(1'b0);
  repair_word_check(34, 12 * ColMux, '0, ok);
  tb_check(ok, "memory 34 bit 5 not steered to its spare column by the load");
  repair_word_check(9, 10 * ColMux + 1, '0, ok);
  tb_check(ok, "memory 9 bit 40 not steered to common column 1 by the load");
  repair_word_check(13, 77 * ColMux + 2, '0, ok);
  tb_check(ok, "memory 13 row 77 not steered to global row 0 by the load");
  repair_traffic(NumMems'(1) << 9 | NumMems'(1) << 34 | NumMems'(1) << 45 | repair_group_mask(3),
                 4000, "loaded image");
endtask

// A load that stops after 20 words is abandoned: zeros shifted, the fuses
// broadcast again, FAILED set, ready_o low until the broadcast ends
task automatic chain_load_abandon();
  abr_rep_rec_t fused[$], soft_recs[$];
  logic [31:0] image[ChainWords], status;
  longint unsigned last_word, idle_at;
  int unsigned reads_before;
  fused = '{
      repair_rec(RepLocRow, 8, 0, 0, 99),
      repair_rec(RepLocCol, 38, 1, 0, 140),
      repair_rec(RepGlbRow, 4, 0, 0, 3)
  };
  chain_set(soft_recs);
  chain_start_with_fuses(fused, "abandoned load");
  fuse_soft_set(soft_recs);
  reg_write(RegIrqStatus, 32'hF);

  // Every spare enabled in the image that never completes
  for (int i = 0; i < ChainWords; i++) image[i] = 32'hFFFF_FFFF;
  reads_before           = fuse_read_count;
  chain_hold_till_loaded = 1'b1;
  chain_load_words(image, 20, "abandoned load");
  last_word = cycle;
  chain_wait_idle("abandoned load", ChainTimeout + 4000);
  idle_at = cycle;
  tb_check(idle_at - last_word >= ChainTimeout, $sformatf(
           "load abandoned %0d cycles after its last word, time-out %0d",
           idle_at - last_word,
           ChainTimeout
           ));
  reg_read(RegChainStatus, status);
  tb_check(status[ChainStFailed] && !status[ChainStWord], $sformatf(
           "CHAIN_STATUS 0x%08h after an abandoned load", status));
  wait_loaded(PowerupTarget + 2000);
  tb_check(!chain_hold_till_loaded, "repair_loaded_o did not rise after the abandoned load");
  tb_check(fuse_read_count - reads_before >= fuse_dpi_append(), $sformatf(
           "%0d fuse reads after the abandoned load, the store has %0d words in use",
           fuse_read_count - reads_before,
           fuse_dpi_append()
           ));
  tb_check(fuse_loaded_cycle > fuse_last_read, $sformatf(
           "repair_loaded_o rose at cycle %0d, before the last fuse read at %0d",
           fuse_loaded_cycle,
           fuse_last_read
           ));
  reg_expect(RegIrqStatus, 32'h8, 32'h8, "IRQ_STATUS.LOADED after the broadcast again");

  // Only the fused repairs are back
  void'(fuse_dpi_walk());
  fuse_check_spares("after the abandoned load");
  chain_readout("readout after the abandoned load");
  chain_check_image("readout after the abandoned load");
  reg_expect(RegChainStatus, 32'h0, 32'h2, "CHAIN_STATUS.FAILED cleared by the next command");
endtask

// Chain commands refused while the home node runs unquiesced, a lane runs,
// the broadcast is not done, or another chain operation runs
task automatic chain_refused_busy();
  abr_rep_rec_t        soft_recs[$];
  logic         [31:0] status;
  bit                  err;
  chain_set(soft_recs);
  fuse_start("chain refused");
  quiesce(1'b1);
  fuse_soft_set(soft_recs);

  // Home node released and not quiesced
  quiesce(1'b0);
  tb_check(ready === 1'b1, "ready_o low with the repairs loaded");
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(err, "CHAIN_CTRL.READ accepted with the home node running");
  apb_write(RegChainCtrl, 32'h2, err);
  tb_check(err, "CHAIN_CTRL.LOAD accepted with the home node running");
  reg_expect(RegChainStatus, 32'h0, 32'h1, "CHAIN_STATUS.BUSY after refused commands");

  // A lane runs
  quiesce(1'b1);
  run_setup(ModeTest, 1, 8, AlgoMarchCm, repair_group_mask(11));
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegCmd, 32'h1);
  tb_idle(50);
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(err, "CHAIN_CTRL.READ accepted while a lane runs");
  apb_write(RegChainCtrl, 32'h2, err);
  tb_check(err, "CHAIN_CTRL.LOAD accepted while a lane runs");
  reg_expect(RegChainStatus, 32'h0, 32'h1, "CHAIN_STATUS.BUSY after commands refused in a run");
  run_wait(500_000);
  fn_forget(repair_group_mask(11));

  // Both commands at once
  apb_write(RegChainCtrl, 32'h3, err);
  tb_check(err, "CHAIN_CTRL with READ and LOAD accepted");

  // Another chain operation runs: commands, record writes and starts refused
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(!err, "CHAIN_CTRL.READ refused with the access open");
  tb_idle(5);
  reg_expect(RegChainStatus, 32'h1, 32'h1, "CHAIN_STATUS.BUSY during a readout");
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(err, "CHAIN_CTRL.READ accepted during a readout");
  apb_write(RegChainCtrl, 32'h2, err);
  tb_check(err, "CHAIN_CTRL.LOAD accepted during a readout");
  apb_write(RegRepWr, 32'(repair_rec(RepLocRow, 44, 0, 0, 9)), err);
  tb_check(err, "REP_WR accepted during a readout");
  apb_write(RegCmd, 32'h1, err);
  tb_check(err, "CMD.START accepted during a readout");
  apb_write(RegChainData, 32'h0, err);
  tb_check(err, "CHAIN_DATA write accepted during a readout");
  chain_drain("readout with refused commands");
  fuse_check_spares("after refused commands");

  // Before the power-up broadcast is done
  tb_reset(8);
  tb_idle(6);
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(repair_loaded === 1'b0, "test too late, the broadcast was already done");
  tb_check(err, "CHAIN_CTRL.READ accepted before the power-up broadcast");
  wait_loaded();

  // Accepted once idle and quiesced, and the image is the fused state
  tb_swq = 1'b0;
  quiesce(1'b1);
  void'(fuse_dpi_walk());
  chain_readout("readout once open");
  chain_check_image("readout once open");
  reg_read(RegChainStatus, status);
  tb_check(!status[ChainStFailed], "CHAIN_STATUS.FAILED after a clean readout");
endtask

// DISPATCH
task automatic fuse_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "fuse_powerup_full":     fuse_powerup_full();
    "fuse_round_trip":       fuse_round_trip();
    "fuse_reset_header":     fuse_reset_case(0);
    "fuse_reset_payload":    fuse_reset_case(1);
    "fuse_reset_trailer":    fuse_reset_case(2);
    "fuse_header_stuck":     fuse_header_stuck();
    "fuse_payload_stuck":    fuse_payload_stuck();
    "fuse_store_full":       fuse_store_full();
    "fuse_prog_busy":        fuse_prog_busy();
    "fuse_walk_corners":     fuse_walk_corners();
    "fuse_retry_full":       fuse_retry_full();
    "fuse_records_saturate": fuse_records_saturate();
    "fuse_trailer_stuck":    fuse_trailer_stuck();
    "fuse_reset_phases":     fuse_reset_phases();
    "chain_readout":         chain_readout_test();
    "chain_load":            chain_load_test();
    "chain_load_abandon":    chain_load_abandon();
    "chain_refused_busy":    chain_refused_busy();
    default:                 found = 1'b0;
  endcase
endtask
