// Run-time repair from the ECC error log, seen at the ports and registers

// REGISTER FIELDS
localparam int unsigned EccStBusy = 0;
localparam int unsigned EccStDue = 1;
localparam int unsigned EccStHeld = 2;
localparam int unsigned EccStPending = 3;
localparam int unsigned IrqEccConfirmed = 4;
localparam int unsigned IrqEccFull = 5;
localparam int unsigned IrqEccDone = 6;
localparam int unsigned IrqEccUnrep = 7;
localparam int unsigned IrqEccAbandoned = 8;
localparam logic [31:0] IrqEccAll = 32'h1F0;
localparam int unsigned FeatureEcc = 7;
localparam logic [31:0] EccCtrlReset = 32'h0000_0201;
localparam int unsigned EccQuiesceTimeout = 4096;
localparam int unsigned EccRepairLimit = 400_000;

// Memories of the tests, one per shape
localparam int unsigned EccTagMem = 9;
localparam int unsigned EccDbufMem = 33;
localparam int unsigned EccTrkMem = 41;

int unsigned ecc_qreq_seen = 0;  // quiesce requests since the last ecc_mark_quiesce

// Access phases counted from the cycle whose closing edge takes a confirming
// record, with automatic repair on and nothing else busy. The table shows the
// record from the second edge, so the repair is due and granted in cycle
// c + 2, the cycle after the grant is c + 3 and the request rises in c + 4.
localparam int unsigned EccGrantOffset = 2;
localparam int unsigned EccPendingOffset = 3;
localparam int unsigned EccRequestOffset = 4;

// STATUS.BUSY is sampled from the register block's busy input, because no APB
// access phase can fall in the cycle right after another one
bit              ecc_busy_watch = 1'b0;
longint unsigned ecc_busy_cycles       [$];

always @(negedge clk)
  if (ecc_busy_watch && dut.u_regs.busy_i === 1'b1)
    ecc_busy_cycles.push_back(cycle);

// HELPERS
function automatic int unsigned ecc_group(input int unsigned mem);
  return mem / MemsPerGroup;
endfunction

function automatic logic [NumMems-1:0] ecc_group_mems(input int unsigned mem);
  return repair_group_mask(int'(ecc_group(mem)));
endfunction

function automatic string ecc_shape_name(input int unsigned mem);
  if (mem < FirstDbufMem) return "tag";
  if (mem < FirstTrkMem) return "data buffer";
  return "tracker";
endfunction

function automatic int unsigned ecc_word(input int unsigned row, input int unsigned col);
  return row * ColMux + col;
endfunction

function automatic void ecc_mark_quiesce();
  ecc_qreq_seen = hn_qreq_holds.size();
endfunction

function automatic int unsigned ecc_new_requests();
  return hn_qreq_holds.size() - ecc_qreq_seen + (quiesce_req === 1'b1 ? 1 : 0);
endfunction

task automatic ecc_ctrl(input bit auto_repair, input int unsigned threshold);
  reg_write(RegEccCtrl, (32'(threshold) << 8) | (32'(auto_repair) << 1) | 32'h1);
endtask

task automatic ecc_cmd(input int unsigned bit_pos, input int unsigned index = 0);
  reg_write(RegEccCmd, (32'(index) << 8) | (32'h1 << bit_pos));
endtask

task automatic ecc_step(output int unsigned step, output logic [31:0] status);
  reg_read(RegEccStatus, status);
  step = status[6:4];
endtask

// Poll ECC_STATUS until STEP reads step
task automatic ecc_wait_step(input int unsigned step, input string what, output bit seen,
                             input longint unsigned limit = 60_000);
  longint unsigned        start;
  int unsigned            now;
  logic            [31:0] status;
  start = cycle;
  seen  = 1'b0;
  forever begin
    ecc_step(now, status);
    if (now == step) begin
      seen = 1'b1;
      break;
    end
    if (cycle - start > limit) break;
  end
  if (tb_mismatch(!seen)) tb_error($sformatf("%s: ECC_STATUS.STEP never read %0d", what, step));
endtask

task automatic ecc_expect_entry(input int unsigned index, input int unsigned state,
                                input int unsigned kind, input int unsigned count,
                                input int unsigned mem, input int unsigned addr,
                                input int unsigned bit_pos, input string what);
  hn_entry_t entry;
  hn_entry(index, entry);
  if (tb_mismatch(
          entry.state != state || entry.kind != kind || entry.count != count || entry.mem != mem ||
          entry.addr != addr || entry.bit_pos != bit_pos
      ))
    tb_error($sformatf(
             "%s: entry %0d is state %0d kind %0d count %0d mem %0d addr %0d bit %0d, expected %0d %0d %0d %0d %0d %0d",
             what,
             index,
             entry.state,
             entry.kind,
             entry.count,
             entry.mem,
             entry.addr,
             entry.bit_pos,
             state,
             kind,
             count,
             mem,
             addr,
             bit_pos
             ));
endtask

task automatic ecc_expect_free(input int unsigned index, input string what);
  ecc_expect_entry(index, EntFree, 0, 0, 0, 0, 0, what);
endtask

// Entries from first on are free
task automatic ecc_expect_free_from(input int unsigned first, input string what);
  for (int unsigned i = first; i < HnEntries; i++) ecc_expect_free(i, what);
endtask

// ECC_COUNT0 and ECC_COUNT1, a negative value not checked
task automatic ecc_expect_counts(input int taken, input int dropped, input int confirmed,
                                 input int repairs, input int unrep, input string what);
  logic [31:0] c0, c1;
  reg_read(RegEccCount0, c0);
  reg_read(RegEccCount1, c1);
  if (tb_mismatch(
          (taken >= 0 && int'(c0[15:0]) != taken) || (dropped >= 0 && int'(c0[31:16]) != dropped) ||
          (confirmed >= 0 && int'(c1[7:0]) != confirmed) ||
          (repairs >= 0 && int'(c1[15:8]) != repairs) || (unrep >= 0 && int'(c1[23:16]) != unrep)
      ))
    tb_error($sformatf(
             "%s: TAKEN %0d DROPPED %0d CONFIRMED %0d REPAIRS %0d UNREP %0d, expected %0d %0d %0d %0d %0d (-1 not checked)",
             what,
             c0[15:0],
             c0[31:16],
             c1[7:0],
             c1[15:8],
             c1[23:16],
             taken,
             dropped,
             confirmed,
             repairs,
             unrep
             ));
endtask

task automatic ecc_mem_spares(input int unsigned mem, output int unsigned spares);
  logic [31:0] data;
  reg_write(RegMemSel, 32'(mem));
  reg_read(RegEccMem, data);
  spares = data[2:0];
endtask

task automatic ecc_expect_mem_spares(input int unsigned mem, input int unsigned expected,
                                     input string what);
  int unsigned spares;
  ecc_mem_spares(mem, spares);
  tb_check(spares == expected, $sformatf(
           "%s: ECC_MEM.SPARES of memory %0d is %0d, expected %0d", what, mem, spares, expected));
endtask

function automatic string fused_mark(input logic [31:0] status);
  if (status[RepStFused]) return "f";
  return "";
endfunction

// The spares that serve mem, read with REP_SEL queries under CTRL.SWQ, as
// text in the order local rows, local columns, global rows, common columns.
// A fused spare carries an f. Common columns of other blocks are left out.
task automatic ecc_spare_text(input int unsigned mem, output string text);
  logic [31:0] status;
  text = "";
  quiesce(1'b1);
  for (int s = 0; s < MaxLocRows; s++) begin
    repair_query(repair_rec(RepLocRow, mem, s, 0, 0), status);
    if (status[RepStValid] && status[RepStEn])
      text = {text, $sformatf(" L%0dr=%0d%s", s, status[24:16], fused_mark(status))};
  end
  for (int s = 0; s < (mem < NumTagMems ? TagLocCols : MaxLocCols); s++) begin
    repair_query(repair_rec(RepLocCol, mem, s, 0, 0), status);
    if (status[RepStValid] && status[RepStEn])
      text = {text, $sformatf(" L%0dc=%0d%s", s, status[24:16], fused_mark(status))};
  end
  if (mem < NumTagMems) begin
    for (int s = 0; s < GlbRows; s++) begin
      repair_query(repair_rec(RepGlbRow, mem / MemsPerGroup, s, 0, 0), status);
      if (status[RepStValid] && status[RepStEn])
        text = {text, $sformatf(" G%0dr=%0d%s", s, status[24:16], fused_mark(status))};
    end
    for (int s = 0; s < ComCols; s++) begin
      repair_query(repair_rec(RepComCol, mem / MemsPerGroup, s, 0, 0), status);
      if (status[RepStValid] && status[RepStEn] && int'(status[5:4]) == int'(mem % MemsPerGroup))
        text = {text, $sformatf(" C%0dc=%0d%s", s, status[24:16], fused_mark(status))};
    end
  end
  quiesce(1'b0);
  if (text == "") text = "none";
  else text = text.substr(1, text.len() - 1);
endtask

task automatic ecc_expect_spares(input int unsigned mem, input string expected, input string what);
  string text;
  ecc_spare_text(mem, text);
  tb_check(text == expected, $sformatf(
           "%s: spares of memory %0d are '%s', expected '%s'", what, mem, text, expected));
endtask

// ECC_CMD.REPAIR, or nothing with automatic repair, then wait for the end.
// IRQ_STATUS.ECC_DONE or ECC_ABANDONED ends the wait, and both are cleared
// before the start.
task automatic ecc_wait_end(output logic [31:0] irq_status, input string what,
                            input longint unsigned limit = EccRepairLimit);
  longint unsigned        start;
  logic            [31:0] status;
  start = cycle;
  forever begin
    tb_idle(40);
    reg_read(RegIrqStatus, irq_status);
    if (irq_status[IrqEccDone] || irq_status[IrqEccAbandoned]) break;
    if (cycle - start > limit) begin
      reg_read(RegEccStatus, status);
      tb_fatal($sformatf(
               "%s: run-time repair did not end within %0d cycles, ECC_STATUS 0x%08h",
               what,
               limit,
               status
               ));
      break;
    end
  end
  reg_read(RegEccStatus, status);
  tb_check(!status[EccStBusy] && status[6:4] < 3'd2, $sformatf(
           "%s: ECC_STATUS 0x%08h after the end of the repair", what, status));
  tb_check(quiesce_req === 1'b0, $sformatf("%s: quiesce_req_o high after the repair", what));
endtask

task automatic ecc_repair(input string what, output logic [31:0] irq_status,
                          input bit by_command = 1'b1);
  reg_write(RegIrqStatus, IrqEccAll);
  if (by_command) ecc_cmd(EccCmdRepairBit);
  ecc_wait_end(irq_status, what);
endtask

// A repair that must end with its outcome and no unrepairable memory
task automatic ecc_repair_done(input string what, input bit by_command = 1'b1);
  logic [31:0] irq_status;
  ecc_repair(what, irq_status, by_command);
  tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned] && !irq_status[IrqEccUnrep],
           $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_DONE alone", what, irq_status));
endtask

function automatic longint unsigned ecc_last_hold();
  if (hn_qreq_holds.size() == 0) return 0;
  return hn_qreq_holds[$];
endfunction

// The hold of the last quiesce request, so called before any CTRL.SWQ use
function automatic void ecc_figure(input int unsigned mem, input string kind,
                                   input longint unsigned hold);
  $display("QUIESCE_HOLD %s %s: %0d cycles, %0.1f us at 400 MHz", ecc_shape_name(mem), kind, hold,
           real'(hold) * 2.5 / 1000.0);
endfunction

// Fresh start: faults cleared, broadcast done, the memories filled
task automatic ecc_setup(input logic [NumMems-1:0] fill);
  repair_clear_faults();
  hn_set_ack(HnAckNormal);
  hn_ack_delay = 4;
  wait_loaded();
  hn_fill(fill);
endtask

// One word read as the ECC must give the expected number of wrong bits
task automatic ecc_read_expect(input int unsigned mem, input int unsigned addr, input int expected,
                               input string what);
  int errors;
  hn_read_ecc(mem, addr, errors);
  tb_check(errors == expected, $sformatf(
           "%s: mem %0d addr 0x%0h read with %0d wrong bits, expected %0d",
           what,
           mem,
           addr,
           errors,
           expected
           ));
endtask

// Two wrong bits in one word, read once: one uncorrectable record
task automatic ecc_word_fault(input int unsigned mem, input int unsigned addr,
                              input int unsigned bit_a, input int unsigned bit_b,
                              input string what);
  hn_break(mem, addr, bit_a);
  hn_break(mem, addr, bit_b);
  hn_allow(mem, addr, bit_a);
  hn_allow(mem, addr, bit_b);
  ecc_read_expect(mem, addr, 2, what);
  hn_flush();
endtask

// Bit bit_pos wrong in the given rows, one corrected record each
task automatic ecc_bitline_fault(input int unsigned mem, input int unsigned bit_pos,
                                 input int unsigned rows[$], input string what);
  foreach (rows[i]) begin
    int unsigned addr;
    addr = ecc_word(rows[i], i % ColMux);
    hn_break(mem, addr, bit_pos);
    hn_allow(mem, addr, bit_pos);
    ecc_read_expect(mem, addr, 1, what);
  end
  hn_flush();
endtask

// One uncorrectable record, then an APB write whose access phase is offset
// cycles after the cycle that takes the record. The record is queued at a
// falling edge, goes out at the next rising edge and is taken at the one
// after, and the APB driver starts the setup phase at the first rising edge
// after the request.
task automatic ecc_record_and_write(input int unsigned mem, input int unsigned addr,
                                    input int unsigned offset, input logic [11:0] reg_addr,
                                    input logic [31:0] data, output bit err,
                                    output longint unsigned taken, input string what);
  int unsigned logged;
  hn_flush();
  logged = hn_rec_log.size();
  @(negedge clk);
  hn_report(mem, addr, 0, 1'b1);
  repeat (offset - 1) @(negedge clk);
  apb_write(reg_addr, data, err);
  taken = hn_rec_log.size() > logged ? hn_rec_log[logged].cycle : 0;
  tb_check(hn_rec_log.size() == logged + 1 && apb_rsp_cycle == taken + offset, $sformatf(
           "%s: access phase in cycle %0d and record taken in cycle %0d, wanted %0d apart",
           what,
           apb_rsp_cycle,
           taken,
           offset
           ));
endtask

// STATUS.BUSY high in the one cycle expected since the watch started
function automatic void ecc_expect_busy_once(input longint unsigned expected, input string what);
  string seen;
  seen = "";
  foreach (ecc_busy_cycles[i]) seen = {seen, $sformatf(" %0d", ecc_busy_cycles[i])};
  if (seen == "") seen = " none";
  tb_check(ecc_busy_cycles.size() == 1 && ecc_busy_cycles[0] == expected, $sformatf(
           "%s: STATUS.BUSY high in cycles%s, expected in %0d alone", what, seen, expected));
endfunction

// The last quiesce request rose in cycle first and was the only one
function automatic void ecc_expect_request(input longint unsigned first, input string what);
  tb_check(ecc_new_requests() == 1 && hn_qreq_rise == first, $sformatf(
           "%s: %0d quiesce requests, the last rising in cycle %0d, expected one in %0d",
           what,
           ecc_new_requests(),
           hn_qreq_rise,
           first
           ));
endfunction

// TESTS

// A cell fails twice: confirmed at the default threshold, repaired by a
// local row or column, data kept, scrubbed and released
task automatic ecc_cell(input int unsigned mem);
  logic [NumMems-1:0] mems;
  int unsigned row, col, addr, bit_pos, scrubbed;
  logic [31:0] data;
  string what, text, as_row, as_col;
  longint unsigned hold;
  mems    = ecc_group_mems(mem);
  row     = mem_rows(mem) / 2 + 3;
  col     = 2;
  addr    = ecc_word(row, col);
  bit_pos = mem_bits(mem) - 5;
  what    = $sformatf("%s cell", ecc_shape_name(mem));
  ecc_setup(mems);
  reg_expect(RegFeature, 32'h1 << FeatureEcc, 32'h1 << FeatureEcc, "FEATURE.ECC");
  reg_expect(RegEccCtrl, EccCtrlReset, 32'h0000_0F03, "ECC_CTRL after reset");
  reg_write(RegIrqStatus, IrqEccAll);
  hn_break(mem, addr, bit_pos);
  hn_allow(mem, addr, bit_pos);

  // First record counts, the second confirms
  ecc_read_expect(mem, addr, 1, {what, ", first read"});
  hn_flush();
  ecc_expect_entry(0, EntCounting, LocCell, 1, mem, addr, bit_pos, {what, ", first record"});
  ecc_expect_free_from(1, {what, ", first record"});
  reg_expect(RegIrqStatus, 32'h0, 32'h1 << IrqEccConfirmed, {what, ": ECC_CONFIRMED after one"});
  ecc_read_expect(mem, addr, 1, {what, ", second read"});
  hn_flush();
  ecc_expect_entry(0, EntConfirmed, LocCell, 2, mem, addr, bit_pos, {what, ", second record"});
  reg_expect(RegIrqStatus, 32'h1 << IrqEccConfirmed, 32'h1 << IrqEccConfirmed, {
             what, ": ECC_CONFIRMED"});
  ecc_expect_counts(2, 0, 1, 0, 0, {what, ", confirmed"});
  reg_expect(RegEccStatus, 32'(ecc_group(mem)) << 8, 32'h0000_0F7F, {
             what, ": ECC_STATUS with AUTO clear"});

  // Repair by command
  ecc_mark_quiesce();
  ecc_repair_done(what);
  hold = ecc_last_hold();
  tb_check(ecc_new_requests() == 1, $sformatf(
           "%s: %0d quiesce requests for one repair", what, ecc_new_requests()));
  ecc_expect_counts(2, 0, 1, 1, 0, {what, ", repaired"});
  ecc_expect_mem_spares(mem, 1, what);
  ecc_spare_text(mem, text);
  as_row = $sformatf("L0r=%0d", row);
  as_col = $sformatf("L0c=%0d", bit_pos);
  if (text == as_row) begin
    ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", row spare"});
    ecc_figure(mem, "local row", hold);
  end else if (text == as_col) begin
    ecc_expect_entry(0, EntScrub, LocColumn, 0, mem, 0, bit_pos, {what, ", column spare"});
    ecc_figure(mem, "local column", hold);
  end else begin
    tb_error($sformatf("%s: spares '%s', expected '%s' or '%s'", what, text, as_row, as_col));
  end
  ecc_expect_free_from(1, {what, ", repaired"});
  hn_check(mems, {what, ", after the repair"});

  // Scrub and release
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed, expected 1", what, scrubbed));
  ecc_expect_free_from(0, {what, ", released"});
  hn_check(mems, {what, ", after the scrub"});
  ecc_read_expect(mem, addr, 0, {what, ", read after the scrub"});
  hn_flush();
  ecc_expect_counts(2, 0, 1, 1, 0, {what, ", end"});
endtask

// One uncorrectable record is confirmed at once and takes local row 0
task automatic ecc_row(input int unsigned mem);
  logic [NumMems-1:0] mems;
  int unsigned row, addr, scrubbed;
  string what;
  mems = ecc_group_mems(mem);
  row  = mem_rows(mem) - 7;
  addr = ecc_word(row, 1);
  what = $sformatf("%s word", ecc_shape_name(mem));
  ecc_setup(mems);
  ecc_ctrl(1'b0, 15);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_word_fault(mem, addr, 4, mem_bits(mem) - 1, what);
  ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, addr, 0, {what, ", record"});
  ecc_expect_counts(1, 0, 1, 0, 0, {what, ", confirmed"});
  ecc_repair_done(what);
  ecc_figure(mem, "local row", ecc_last_hold());
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), what);
  ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", repaired"});
  ecc_expect_free_from(1, {what, ", repaired"});
  ecc_expect_mem_spares(mem, 1, what);
  for (int m = 0; m < NumMems; m++)
    if (mems[m] && m != int'(mem)) ecc_expect_mem_spares(m, 0, what);
  hn_check(mems, {what, ", after the repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// One bit fails in more rows than row spares can take
task automatic ecc_column(input int unsigned mem);
  logic [NumMems-1:0] mems;
  int unsigned bit_pos, scrubbed, count;
  int unsigned rows[$];
  string what, text;
  mems    = ecc_group_mems(mem);
  bit_pos = 17;
  count   = mem < NumTagMems ? 5 : 3;
  for (int i = 0; i < int'(count); i++) rows.push_back(5 + 9 * i);
  what = $sformatf("%s bit line", ecc_shape_name(mem));
  ecc_setup(mems);
  ecc_ctrl(1'b0, 1);
  ecc_bitline_fault(mem, bit_pos, rows, what);
  foreach (rows[i])
    ecc_expect_entry(i, EntConfirmed, LocCell, 1, mem, ecc_word(rows[i], i % ColMux), bit_pos, {
                     what, ", records"});
  ecc_repair_done(what);
  ecc_figure(mem, mem < NumTagMems ? "column" : "local column", ecc_last_hold());
  ecc_spare_text(mem, text);
  if (mem < NumTagMems)
    tb_check(text == $sformatf("L0c=%0d", bit_pos) || text == $sformatf("C0c=%0d", bit_pos),
             $sformatf("%s: spares '%s', expected one column on bit %0d", what, text, bit_pos));
  else
    tb_check(text == $sformatf("L0c=%0d", bit_pos), $sformatf(
             "%s: spares '%s', expected 'L0c=%0d'", what, text, bit_pos));
  ecc_expect_entry(0, EntScrub, LocColumn, 0, mem, 0, bit_pos, {what, ", repaired"});
  ecc_expect_free_from(1, {what, ", repaired"});
  ecc_expect_mem_spares(mem, 1, what);
  hn_check(mems, {what, ", after the repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// A single record stays below the threshold: no repair, even with AUTO
task automatic ecc_below_threshold();
  int unsigned mem, addr;
  logic  [31:0] status;
  string        what;
  mem  = 42;
  addr = ecc_word(30, 3);
  what = "below threshold";
  ecc_setup(ecc_group_mems(mem));
  ecc_ctrl(1'b1, 2);
  hn_break(mem, addr, 60);
  hn_allow(mem, addr, 60);
  ecc_mark_quiesce();
  ecc_read_expect(mem, addr, 1, what);
  hn_flush();
  ecc_expect_entry(0, EntCounting, LocCell, 1, mem, addr, 60, what);
  tb_idle(3000);
  reg_expect(RegEccStatus, 32'h0, 32'h0000_007F, {what, ": ECC_STATUS"});
  tb_check(ecc_new_requests() == 0, $sformatf("%s: quiesce requested", what));
  ecc_cmd(EccCmdRepairBit);
  tb_idle(200);
  reg_expect(RegEccStatus, 32'h0, 32'h0000_007F, {what, ": ECC_STATUS after ECC_CMD.REPAIR"});
  tb_check(ecc_new_requests() == 0, $sformatf("%s: quiesce requested by the command", what));
  ecc_expect_spares(mem, "none", what);
  ecc_expect_mem_spares(mem, 0, what);
  ecc_expect_counts(1, 0, 0, 0, 0, what);
  hn_check(ecc_group_mems(mem), {what, ", data"});

  // The second record confirms it and AUTO starts the repair
  ecc_read_expect(mem, addr, 1, {what, ", second read"});
  hn_flush();
  ecc_repair_done({what, ", second record"}, 1'b0);
  ecc_expect_counts(2, 0, 1, 1, 0, {what, ", second record"});
  ecc_expect_mem_spares(mem, 1, {what, ", second record"});
endtask

// Eight counting entries, replacement of the least recently hit, rule 3
// drops, then every entry confirmed and new records dropped with ECC_FULL
task automatic ecc_full_table();
  hn_cell_t cells[$];
  int unsigned taken, dropped;
  string what;
  what = "full table";
  repair_clear_faults();
  wait_loaded();
  ecc_ctrl(1'b0, 3);
  reg_write(RegIrqStatus, IrqEccAll);
  for (int i = 0; i < 12; i++) cells.push_back('{(5 * i) % NumMems, 7 * i + 1, i});
  taken = 0;
  for (int i = 0; i < 8; i++) hn_report(cells[i].mem, cells[i].addr, cells[i].bit_pos, 1'b0);
  hn_flush();
  taken += 8;
  for (int i = 0; i < 8; i++)
    ecc_expect_entry(i, EntCounting, LocCell, 1, cells[i].mem, cells[i].addr, cells[i].bit_pos, {
                     what, ", eight records"});

  // Hits on cells 0 and 1 leave cell 2, then cell 3, least recently hit
  hn_report(cells[0].mem, cells[0].addr, cells[0].bit_pos, 1'b0);
  hn_report(cells[1].mem, cells[1].addr, cells[1].bit_pos, 1'b0);
  hn_report(cells[8].mem, cells[8].addr, cells[8].bit_pos, 1'b0);
  hn_report(cells[9].mem, cells[9].addr, cells[9].bit_pos, 1'b0);
  hn_flush();
  taken += 4;
  ecc_expect_entry(0, EntCounting, LocCell, 2, cells[0].mem, cells[0].addr, cells[0].bit_pos, {
                   what, ", hit"});
  ecc_expect_entry(2, EntCounting, LocCell, 1, cells[8].mem, cells[8].addr, cells[8].bit_pos, {
                   what, ", first replacement"});
  ecc_expect_entry(3, EntCounting, LocCell, 1, cells[9].mem, cells[9].addr, cells[9].bit_pos, {
                   what, ", second replacement"});
  ecc_expect_counts(taken, 0, 0, 0, 0, {what, ", replaced"});

  // Out of range: memory 48, a data-buffer row bit, tracker bit 96
  hn_report(48, 0, 0, 1'b0);
  hn_report(33, 11'h200, 0, 1'b1);
  hn_report(45, 4, 96, 1'b0);
  hn_flush();
  taken += 3;
  dropped = 3;
  reg_expect(RegIrqStatus, 32'h0, 32'h1 << IrqEccFull, {what, ": ECC_FULL after range drops"});
  ecc_expect_counts(taken, dropped, 0, 0, 0, {what, ", out of range"});

  // Confirm every live entry: cells 0, 1 once more, the others twice
  for (int i = 0; i < 8; i++) begin
    hn_cell_t picked;
    int       hits;
    picked = (i == 2) ? cells[8] : (i == 3) ? cells[9] : cells[i];
    hits   = (i < 2) ? 1 : 2;
    for (int h = 0; h < hits; h++) hn_report(picked.mem, picked.addr, picked.bit_pos, 1'b0);
    taken += hits;
  end
  hn_flush();
  for (int i = 0; i < 8; i++) begin
    hn_cell_t picked;
    picked = (i == 2) ? cells[8] : (i == 3) ? cells[9] : cells[i];
    ecc_expect_entry(i, EntConfirmed, LocCell, 3, picked.mem, picked.addr, picked.bit_pos, {
                     what, ", confirmed"});
  end
  ecc_expect_counts(taken, dropped, 8, 0, 0, {what, ", all confirmed"});
  reg_expect(RegEccStatus, 32'h0, 32'h0000_007F, {what, ": no repair with AUTO clear"});

  // A new cell and a new word are dropped, a hit still counts
  hn_report(cells[10].mem, cells[10].addr, cells[10].bit_pos, 1'b0);
  hn_report(cells[11].mem, cells[11].addr, 0, 1'b1);
  hn_report(cells[4].mem, cells[4].addr, cells[4].bit_pos, 1'b0);
  hn_flush();
  taken += 3;
  dropped += 2;
  reg_expect(RegIrqStatus, 32'h1 << IrqEccFull, 32'h1 << IrqEccFull, {what, ": ECC_FULL"});
  ecc_expect_entry(4, EntConfirmed, LocCell, 4, cells[4].mem, cells[4].addr, cells[4].bit_pos, {
                   what, ", hit in the full table"});
  ecc_expect_counts(taken, dropped, 8, 0, 0, {what, ", full"});

  // Clear frees every entry and zeroes the counts
  ecc_cmd(EccCmdClearBit);
  ecc_expect_free_from(0, {what, ", cleared"});
  ecc_expect_counts(0, 0, 0, 0, 0, {what, ", cleared"});
endtask

// A fault on local row 0 already in use: local row 1 takes the row, and the
// words come from the old spare row, not from the normal row
task automatic ecc_used_spare();
  logic [NumMems-1:0] mems;
  logic [       31:0] status;
  int unsigned mem, row, addr, scrubbed;
  string what;
  mem  = 42;
  row  = 20;
  addr = ecc_word(row, 1);
  what = "fault on a used spare row";
  mems = ecc_group_mems(mem);
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  repair_write_record(repair_rec(RepLocRow, mem, 0, 0, row), status);
  tb_check(!status[1], {what, ": REP_WR of local row 0 refused"});
  quiesce(1'b0);
  hn_fill(mems);

  // The normal row also fails, so a copy from it would show
  hn_break_phys(mem, row, 2, 7, ecc_word(row, 2), 7);
  hn_break_phys(mem, row, 1, 8, addr, 8);
  hn_break_phys(mem, TrkRows, 1, 3, addr, 3);
  hn_break_phys(mem, TrkRows, 1, 50, addr, 50);
  hn_allow(mem, addr, 3);
  hn_allow(mem, addr, 50);
  ecc_ctrl(1'b0, 2);
  ecc_read_expect(mem, ecc_word(row, 2), 0, {what, ", normal row not read"});
  ecc_read_expect(mem, addr, 2, what);
  hn_flush();
  ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, addr, 0, what);
  ecc_repair_done(what);
  ecc_expect_spares(mem, $sformatf("L0r=%0d L1r=%0d", row, row), what);
  ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", repaired"});
  ecc_expect_mem_spares(mem, 1, what);
  hn_check(mems, {what, ", after the repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// Word line 300 fails in all four blocks of tag group 3: global row 0
task automatic ecc_tag_wordline();
  logic [NumMems-1:0] mems;
  int unsigned group, row, addr, scrubbed;
  string what;
  group = 3;
  row   = 300;
  addr  = ecc_word(row, 2);
  what  = "tag word line";
  mems  = repair_group_mask(group);
  ecc_setup(mems);
  ecc_ctrl(1'b0, 2);
  for (int b = 0; b < MemsPerGroup; b++)
    ecc_word_fault(MemsPerGroup * group + b, addr, 10 + b, 70 - b, what);
  for (int b = 0; b < MemsPerGroup; b++)
    ecc_expect_entry(b, EntConfirmed, LocWord, 1, MemsPerGroup * group + b, addr, 0, {
                     what, ", records"});
  ecc_repair_done(what);
  ecc_figure(MemsPerGroup * group, "global row", ecc_last_hold());
  for (int b = 0; b < MemsPerGroup; b++) begin
    ecc_expect_spares(MemsPerGroup * group + b, $sformatf("G0r=%0d", row), what);
    ecc_expect_mem_spares(MemsPerGroup * group + b, 1, what);
  end
  ecc_expect_entry(0, EntScrub, LocGlobalRow, 0, MemsPerGroup * group, ColMux * row, 0, {
                   what, ", repaired"});
  ecc_expect_free_from(1, {what, ", repaired"});
  hn_check(mems, {what, ", after the repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// Block 1 of tag group 4 has its local column in use, so a bit line takes
// common column 0 for that block
task automatic ecc_common_column();
  logic [NumMems-1:0] mems;
  logic [       31:0] status;
  int unsigned mem, bit_pos, scrubbed;
  int unsigned rows [$];
  string       what;
  mem     = 17;
  bit_pos = 12;
  rows    = '{3, 40, 77, 150, 402};
  what    = "common column";
  mems    = ecc_group_mems(mem);
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  repair_write_record(repair_rec(RepLocCol, mem, 0, 0, 70), status);
  tb_check(!status[1], {what, ": REP_WR of the local column refused"});
  quiesce(1'b0);
  hn_fill(mems);
  ecc_ctrl(1'b0, 1);
  ecc_bitline_fault(mem, bit_pos, rows, what);
  ecc_repair_done(what);
  ecc_figure(mem, "common column", ecc_last_hold());
  ecc_expect_spares(mem, $sformatf("L0c=70 C0c=%0d", bit_pos), what);
  ecc_expect_entry(0, EntScrub, LocColumn, 0, mem, 0, bit_pos, {what, ", repaired"});
  ecc_expect_free_from(1, {what, ", repaired"});
  ecc_expect_mem_spares(mem, 1, what);
  hn_check(mems, {what, ", after the repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// Design review finding 24: the same uncorrectable record after the repair
// is absorbed by the scrub-pending row and uses no further spare. After the
// scrub and release a new fault there is repaired again.
task automatic ecc_scrub_uncorrectable();
  logic [NumMems-1:0] mems;
  int unsigned mem, row, addr, scrubbed;
  string what;
  mem  = EccTagMem;
  row  = 100;
  addr = ecc_word(row, 1);
  what = "scrub of an uncorrectable word";
  mems = ecc_group_mems(mem);
  ecc_setup(mems);
  ecc_ctrl(1'b1, 2);
  ecc_word_fault(mem, addr, 5, 60, what);
  ecc_repair_done({what, ", first repair"}, 1'b0);
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), {what, ", first repair"});
  ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", first repair"});

  // The copied bits are reported again and absorbed
  ecc_mark_quiesce();
  for (int i = 0; i < 3; i++) begin
    ecc_read_expect(mem, addr, 2, {what, ", read before the scrub"});
    hn_flush();
  end
  hn_report(mem, ecc_word(row, 3), 77, 1'b0);
  hn_flush();
  ecc_expect_entry(0, EntScrub, LocLocalRow, 4, mem, ColMux * row, 0, {what, ", absorbed"});
  ecc_expect_free_from(1, {what, ", absorbed"});
  tb_idle(2000);
  tb_check(ecc_new_requests() == 0, $sformatf(
           "%s: %0d repairs started by absorbed records", what, ecc_new_requests()));
  ecc_expect_counts(5, 0, 1, 1, 0, {what, ", absorbed"});
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), {what, ", absorbed"});
  ecc_expect_mem_spares(mem, 1, {what, ", absorbed"});

  // Scrub, release, the word reads clean
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  ecc_expect_free_from(0, {what, ", released"});
  ecc_read_expect(mem, addr, 0, {what, ", read after the scrub"});
  hn_check(mems, {what, ", after the scrub"});

  // A new fault in the spare row takes local row 1
  hn_break_phys(mem, TagRows, 1, 9, addr, 9);
  hn_break_phys(mem, TagRows, 1, 33, addr, 33);
  hn_allow(mem, addr, 9);
  hn_allow(mem, addr, 33);
  ecc_read_expect(mem, addr, 2, {what, ", new fault"});
  hn_flush();
  ecc_repair_done({what, ", second repair"}, 1'b0);
  ecc_expect_spares(mem, $sformatf("L0r=%0d L1r=%0d", row, row), {what, ", second repair"});
  ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", second repair"});
  ecc_expect_mem_spares(mem, 2, {what, ", second repair"});
  ecc_expect_counts(6, 0, 2, 2, 0, {what, ", second repair"});
  hn_check(mems, {what, ", after the second repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  hn_check(mems, {what, ", after the second scrub"});
endtask

// Design review finding 25: tracker 44 with a defective free spare row 0
// and a defective free column slot 0. The repair takes local row 1 and
// local column 1, and every word keeps its data.
task automatic ecc_spare_test_defects();
  logic [NumMems-1:0] mems;
  int unsigned mem, word_addr, bit_pos, scrubbed;
  int unsigned rows [$];
  string       what;
  mem       = 44;
  word_addr = ecc_word(20, 0);
  bit_pos   = 7;
  rows      = '{30, 31, 32};
  what      = "defective free spares";
  mems      = ecc_group_mems(mem);
  ecc_setup(mems);
  if (tb_dpi_fault_stuck(
          mem, TrkRows, 1, 10, 1
      ) != 0 || tb_dpi_fault_stuck(
          mem, 5, 2, TrkBits, 1
      ) != 0)
    tb_error({what, ": fault injection in the spares refused"});
  ecc_ctrl(1'b0, 1);
  ecc_word_fault(mem, word_addr, 3, 40, what);
  ecc_bitline_fault(mem, bit_pos, rows, what);
  ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, word_addr, 0, {what, ", records"});
  ecc_repair_done(what);
  ecc_expect_spares(mem, $sformatf("L1r=20 L1c=%0d", bit_pos), what);
  ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * 20, 0, {what, ", row entry"});
  ecc_expect_entry(1, EntScrub, LocColumn, 0, mem, 0, bit_pos, {what, ", column entry"});
  ecc_expect_free_from(2, {what, ", repaired"});
  ecc_expect_mem_spares(mem, 2, what);
  hn_check(mems, {what, ", after the repair"});
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 2, $sformatf("%s: %0d entries scrubbed, expected 2", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// Design review finding 26: tracker 40 has every spare in use and a bit line
// fails. One unrepairable entry absorbs its records, and a new fault in
// another memory is still repaired.
task automatic ecc_unrep_bitline();
  logic [NumMems-1:0] mems;
  logic [31:0] status, irq_status;
  int unsigned mem, other, scrubbed;
  int unsigned rows [$];
  string       what;
  mem   = 40;
  other = 34;
  what  = "exhausted memory";
  mems  = ecc_group_mems(mem) | ecc_group_mems(other);
  repair_clear_faults();
  wait_loaded();
  quiesce(1'b1);
  repair_write_record(repair_rec(RepLocRow, mem, 0, 0, 60), status);
  repair_write_record(repair_rec(RepLocRow, mem, 1, 0, 61), status);
  repair_write_record(repair_rec(RepLocCol, mem, 0, 0, 90), status);
  repair_write_record(repair_rec(RepLocCol, mem, 1, 0, 91), status);
  quiesce(1'b0);
  ecc_expect_spares(mem, "L0r=60 L1r=61 L0c=90 L1c=91", {what, ", spares written"});
  hn_fill(mems);
  ecc_ctrl(1'b0, 1);
  for (int r = 0; r < 12; r++) rows.push_back(r);
  for (int i = 0; i < 12; i++) begin
    hn_break(mem, ecc_word(rows[i], i % ColMux), 5);
    hn_allow(mem, ecc_word(rows[i], i % ColMux), 5);
  end
  for (int i = 0; i < 3; i++) ecc_read_expect(mem, ecc_word(rows[i], i % ColMux), 1, what);
  hn_flush();
  ecc_repair(what, irq_status);
  tb_check(irq_status[IrqEccDone] && irq_status[IrqEccUnrep] && !irq_status[IrqEccAbandoned],
           $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_DONE and ECC_UNREP", what, irq_status));
  ecc_expect_entry(0, EntUnrep, LocMemory, 0, mem, 0, 0, {what, ", unrepairable"});
  ecc_expect_free_from(1, {what, ", unrepairable"});
  ecc_expect_counts(3, 0, 3, 1, 1, {what, ", unrepairable"});
  ecc_expect_mem_spares(mem, 0, what);
  ecc_expect_spares(mem, "L0r=60 L1r=61 L0c=90 L1c=91", {what, ", unrepairable"});

  // Every further word of the bit line is absorbed
  for (int i = 3; i < 12; i++) ecc_read_expect(mem, ecc_word(rows[i], i % ColMux), 1, what);
  hn_flush();
  ecc_expect_entry(0, EntUnrep, LocMemory, 9, mem, 0, 0, {what, ", absorbed"});
  ecc_expect_free_from(1, {what, ", absorbed"});
  reg_expect(RegIrqStatus, 32'h0, 32'h1 << IrqEccFull, {what, ": ECC_FULL"});

  // A data buffer word still gets a spare
  ecc_word_fault(other, ecc_word(50, 3), 0, 143, {what, ", other memory"});
  ecc_expect_entry(1, EntConfirmed, LocWord, 1, other, ecc_word(50, 3), 0, {what, ", other memory"
                   });
  ecc_repair_done({what, ", other memory"});
  ecc_expect_spares(other, "L0r=50", {what, ", other memory"});
  ecc_expect_entry(1, EntScrub, LocLocalRow, 0, other, ColMux * 50, 0, {what, ", other memory"});
  ecc_expect_counts(13, 0, 4, 2, 1, {what, ", other memory"});
  hn_check(mems, {what, ", after the repairs"});

  // Unblock frees the memory's entry
  ecc_cmd(EccCmdUnblockBit, 0);
  ecc_expect_free(0, {what, ", unblocked"});
  hn_allow_clear();
  for (int i = 0; i < 12; i++) hn_allow(mem, ecc_word(rows[i], i % ColMux), 5);
  hn_scrub(scrubbed);
  tb_check(scrubbed == 1, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});
endtask

// Design review finding 27: records offered from the core reset on, through
// the power-up broadcast, are dropped and start no repair, and the fused
// repairs stand. Repair starts once ready_o is high.
task automatic ecc_records_after_reset();
  logic            [NumMems-1:0] mems;
  abr_rep_rec_t                  fused  [$];
  longint unsigned               cycles;
  int unsigned reg_cycles, mem, addr, early, late, first_taken;
  bit    offering;
  string what;
  mem  = EccTrkMem;
  addr = ecc_word(20, 0);
  what = "records after a core reset";
  mems = ecc_group_mems(mem);
  repair_clear_faults();
  fuse_start({what, ", empty store"});
  fused = '{repair_rec(RepLocRow, mem, 0, 0, 7), repair_rec(RepLocCol, EccDbufMem, 0, 0, 3)};
  quiesce(1'b1);
  fuse_soft_set(fused);
  quiesce(1'b0);
  fuse_program_check({what, ", program"});
  hn_fill(mems);
  hn_break(mem, addr, 2);
  hn_break(mem, addr, 9);
  hn_allow(mem, addr, 2);
  hn_allow(mem, addr, 9);

  // Offer a record in every cycle from the reset until ready_o rises
  hn_rec_log.delete();
  ecc_mark_quiesce();
  fuse_model_from_store();
  void'(fuse_dpi_walk());
  offering = 1'b1;
  fork
    fuse_powerup(cycles, reg_cycles);
    begin
      wait (!rst_n);
      while (offering) begin
        if (hn_queue.size() < 2) hn_report(mem, addr, 0, 1'b1);
        @(posedge clk);
        if (rst_n && ready === 1'b1) offering = 1'b0;
        if (tb_mismatch(rst_n && quiesce_req === 1'b1))
          tb_error({what, ": quiesce requested before ready_o"});
      end
    end
  join
  hn_flush();
  early       = 0;
  late        = 0;
  first_taken = 0;
  foreach (hn_rec_log[i]) begin
    if (hn_rec_log[i].ready) late++;
    else early++;
    if (i == 0) first_taken = int'(hn_rec_log[i].cycle - fuse_release_cycle);
  end
  tb_check(early > 100, $sformatf("%s: only %0d records taken before ready_o", what, early));
  tb_check(first_taken >= 1 && first_taken <= 6, $sformatf(
           "%s: first record taken %0d cycles after the release", what, first_taken));
  tb_info($sformatf("%s: %0d records dropped, %0d taken with ready_o high", what, early, late));
  ecc_expect_counts(early + late, early, late != 0 ? 1 : 0, 0, 0, {what, ", counts"});
  if (late != 0)
    ecc_expect_entry(0, EntConfirmed, LocWord, late > 15 ? 15 : late, mem, addr, 0, {
                     what, ", record with ready_o high"});
  else ecc_expect_free(0, {what, ", nothing kept"});
  ecc_expect_free_from(1, {what, ", nothing else kept"});
  tb_check(ecc_new_requests() == 0, $sformatf("%s: quiesce requested during the broadcast", what));
  fuse_broadcast_check({what, ", fused repairs"});
  quiesce(1'b0);

  // The run-time repair after ready_o avoids the fused spare
  if (late == 0) begin
    ecc_read_expect(mem, addr, 2, {what, ", read after ready_o"});
    hn_flush();
  end
  ecc_repair_done({what, ", repair"});
  ecc_expect_spares(mem, "L0r=7f L1r=20", {what, ", repair"});
  ecc_expect_spares(EccDbufMem, "L0c=3f", {what, ", other fused spare"});
  hn_check(mems, {what, ", after the repair"});
endtask

// Every start command of another owner is refused while a run-time repair
// runs, and the repair goes on
task automatic ecc_refused_commands();
  logic [NumMems-1:0] mems;
  logic [31:0] data, ist_before;
  int unsigned mem, row, addr;
  bit seen, err;
  string        what;
  logic  [11:0] cmd_addr[$];
  logic  [31:0] cmd_data[$];
  string        cmd_name[$];
  mem  = 5;
  row  = 200;
  addr = ecc_word(row, 0);
  what = "commands during a run-time repair";
  mems = ecc_group_mems(mem);
  ecc_setup(mems);
  ecc_ctrl(1'b0, 2);
  ecc_word_fault(mem, addr, 1, 2, what);
  reg_write(RegIrqStatus, 32'h1FF);
  reg_read(RegIstStatus, ist_before);
  ecc_cmd(EccCmdRepairBit);
  ecc_wait_step(3, what, seen);
  if (!seen) return;
  reg_read(RegStatus, data);
  tb_check(data[StatusBusy] && !data[StatusOpen], $sformatf(
           "%s: STATUS 0x%08h, expected BUSY and not OPEN", what, data));
  cmd_addr = '{
      RegCmd,
      RegIstCtrl,
      RegDumpCtrl,
      RegChainCtrl,
      RegChainCtrl,
      RegRepWr,
      RegRepSel,
      RegFuseCtrl,
      RegUcData
  };
  cmd_data = '{
      32'h1,
      32'h1,
      32'h1,
      32'h1,
      32'h2,
      32'(repair_rec(RepLocRow, 30, 0, 0, 5)),
      32'(repair_rec(RepLocRow, 30, 0, 0, 0)),
      32'h1,
      32'h0
  };
  cmd_name = '{
      "CMD.START",
      "IST_CTRL.START",
      "DUMP_CTRL.START",
      "CHAIN_CTRL.READ",
      "CHAIN_CTRL.LOAD",
      "REP_WR",
      "REP_SEL",
      "FUSE_CTRL.PROGRAM",
      "UC_DATA"
  };
  foreach (cmd_addr[i]) begin
    apb_write(cmd_addr[i], cmd_data[i], err);
    tb_check(err, $sformatf("%s: %s accepted", what, cmd_name[i]));
  end
  reg_read(RegFuseStatus, data);
  tb_check(data[FuseStRefused], $sformatf("%s: FUSE_STATUS.REFUSED not set", what));
  reg_read(RegEccStatus, data);
  tb_check(data[EccStBusy] && data[6:4] == 3'd3, $sformatf(
           "%s: ECC_STATUS 0x%08h after the refused commands", what, data));
  ecc_wait_end(data, what);
  tb_check(data[IrqEccDone] && !data[IrqEccAbandoned], $sformatf(
           "%s: IRQ_STATUS 0x%08h, expected ECC_DONE", what, data));
  tb_check(!data[IrqDone] && !data[IrqRefused], $sformatf(
           "%s: IRQ_STATUS 0x%08h, a run or record cause set", what, data));
  reg_expect(RegIstStatus, ist_before, 32'hFFFF_FFFF, {what, ": IST_STATUS"});
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), what);
  ecc_expect_spares(30, "none", {what, ", refused record"});
  hn_check(mems, {what, ", after the repair"});
endtask

// No acknowledge: the request falls exactly 4,096 cycles after it rose, the
// repair is abandoned and HELD stops automatic repair until a command
task automatic ecc_quiesce_timeout();
  logic [NumMems-1:0] mems;
  logic [       31:0] irq_status;
  int unsigned mem, addr;
  string what;
  mem  = 43;
  addr = ecc_word(11, 2);
  what = "quiesce time-out";
  mems = ecc_group_mems(mem);
  ecc_setup(mems);
  hn_set_ack(HnAckNever);
  ecc_ctrl(1'b1, 2);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_mark_quiesce();
  ecc_word_fault(mem, addr, 6, 66, what);
  ecc_wait_end(irq_status, what);
  tb_check(irq_status[IrqEccAbandoned] && !irq_status[IrqEccDone], $sformatf(
           "%s: IRQ_STATUS 0x%08h, expected ECC_ABANDONED", what, irq_status));
  tb_check(ecc_new_requests() == 1 && ecc_last_hold() == EccQuiesceTimeout, $sformatf(
           "%s: %0d requests, the last held %0d cycles, expected one of %0d",
           what,
           ecc_new_requests(),
           ecc_last_hold(),
           EccQuiesceTimeout
           ));
  reg_expect(RegEccStatus, 32'h1 << EccStHeld, 32'h0000_007F, {what, ": ECC_STATUS.HELD"});
  ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, addr, 0, {what, ", entry back"});
  ecc_expect_counts(1, 0, 1, 0, 0, what);

  // HELD keeps automatic repair off
  hn_set_ack(HnAckNormal);
  ecc_mark_quiesce();
  tb_idle(6000);
  tb_check(ecc_new_requests() == 0, $sformatf("%s: repair restarted while HELD", what));
  ecc_expect_spares(mem, "none", {what, ", abandoned"});
  hn_check(mems, {what, ", abandoned"});

  // The command clears HELD and repairs
  ecc_repair_done({what, ", repair command"});
  reg_expect(RegEccStatus, 32'h0, 32'h0000_007F, {what, ": ECC_STATUS after the command"});
  ecc_expect_spares(mem, "L0r=11", {what, ", repair command"});
  ecc_expect_counts(1, 0, 1, 1, 0, {what, ", repair command"});
endtask

// Setup of the step tests: tag block 1 of group 6 with bit 33 failing in
// five rows, which needs a column, so step 5 migrates every word
localparam int unsigned EccStepMem = 25;
localparam int unsigned EccStepBit = 33;

function automatic void ecc_step_rows(output int unsigned rows[$]);
  rows = '{2, 99, 180, 311, 508};
endfunction

task automatic ecc_step_records(input string what);
  int unsigned rows[$];
  ecc_step_rows(rows);
  ecc_ctrl(1'b0, 1);
  foreach (rows[i]) ecc_read_expect(EccStepMem, ecc_word(rows[i], i % ColMux), 1, what);
  hn_flush();
  ecc_expect_counts(5, 0, 5, 0, 0, {what, ", records"});
endtask

task automatic ecc_step_setup(input string what);
  int unsigned rows[$];
  ecc_step_rows(rows);
  ecc_setup(ecc_group_mems(EccStepMem));
  foreach (rows[i]) begin
    hn_break(EccStepMem, ecc_word(rows[i], i % ColMux), EccStepBit);
    hn_allow(EccStepMem, ecc_word(rows[i], i % ColMux), EccStepBit);
  end
endtask

// Core reset with quiesce_req_o checked as it is asserted
task automatic ecc_core_reset(input string what);
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  #0.1;
  tb_check(quiesce_req === 1'b0, $sformatf("%s: quiesce_req_o high in reset", what));
  repeat (8) @(posedge clk);
  @(negedge clk);
  #0.3;
  rst_n  = 1'b1;
  tb_swq = 1'b0;
  wait_loaded();
endtask

// Place the repair in step: 1 waits under CTRL.SWQ, 2 waits for a late
// acknowledge, 3 to 5 are polled
task automatic ecc_enter_step(input int unsigned step, input string what, output bit seen);
  hn_ack_delay = (step == 2) ? 1500 : 4;
  if (step == 1) quiesce(1'b1);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_cmd(EccCmdRepairBit);
  ecc_wait_step(step, what, seen);
endtask

task automatic ecc_reset_steps();
  logic  [NumMems-1:0] mems;
  string               what;
  bit                  seen;
  mems = ecc_group_mems(EccStepMem);
  ecc_step_setup("reset in each step");
  for (int step = 1; step <= 5; step++) begin
    what = $sformatf("core reset in step %0d", step);
    ecc_step_records(what);
    ecc_enter_step(step, what, seen);
    ecc_core_reset(what);
    hn_ack_delay = 4;
    ecc_expect_free_from(0, what);
    ecc_expect_counts(0, 0, 0, 0, 0, what);
    reg_expect(RegEccStatus, 32'h0, 32'hFFFF_FFFF, {what, ": ECC_STATUS"});
    reg_expect(RegEccCtrl, EccCtrlReset, 32'h0000_0F03, {what, ": ECC_CTRL"});
    ecc_expect_mem_spares(EccStepMem, 0, what);
    ecc_expect_spares(EccStepMem, "none", what);
    hn_check(mems, {what, ", data"});
  end

  // A repair after the last reset completes
  what = "repair after the resets";
  ecc_step_records(what);
  ecc_repair_done(what);
  ecc_expect_entry(0, EntScrub, LocColumn, 0, EccStepMem, 0, EccStepBit, what);
  hn_check(mems, {what, ", data"});
endtask

// CMD.STOP in each step: ignored while due, abandons in steps 2 to 4, and
// has no effect in step 5
task automatic ecc_stop_steps();
  logic [NumMems-1:0] mems;
  logic [31:0] irq_status, status;
  int unsigned rows [$];
  string       what;
  bit          seen;
  mems = ecc_group_mems(EccStepMem);
  ecc_step_rows(rows);
  ecc_step_setup("stop in each step");
  for (int step = 1; step <= 5; step++) begin
    longint unsigned stop_cycle, fall_cycle;
    what = $sformatf("CMD.STOP in step %0d", step);
    if (step > 1) ecc_core_reset(what);
    ecc_step_records(what);
    ecc_mark_quiesce();
    ecc_enter_step(step, what, seen);
    if (!seen) continue;
    reg_write(RegCmd, 32'h2);
    stop_cycle = cycle;
    if (step == 1) begin
      tb_idle(50);
      reg_expect(RegEccStatus, (32'h1 << EccStDue) | (32'h1 << EccStPending) | (32'h1 << 4),
                 32'h0000_007F, {what, ": ECC_STATUS still due"});
      quiesce(1'b0);
    end
    ecc_wait_end(irq_status, what);
    fall_cycle   = hn_qreq_rise + ecc_last_hold();
    hn_ack_delay = 4;
    if (step == 1 || step == 5) begin
      tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned], $sformatf(
               "%s: IRQ_STATUS 0x%08h, expected ECC_DONE", what, irq_status));
      ecc_expect_entry(0, EntScrub, LocColumn, 0, EccStepMem, 0, EccStepBit, what);
      ecc_expect_free_from(1, what);
      ecc_expect_mem_spares(EccStepMem, 1, what);
      ecc_expect_counts(5, 0, 5, 1, 0, what);
    end else begin
      tb_check(irq_status[IrqEccAbandoned] && !irq_status[IrqEccDone], $sformatf(
               "%s: IRQ_STATUS 0x%08h, expected ECC_ABANDONED", what, irq_status));
      reg_expect(RegEccStatus, 32'h1 << EccStHeld, 32'h0000_007F, {what, ": ECC_STATUS.HELD"});
      foreach (rows[i])
      ecc_expect_entry(i, EntConfirmed, LocCell, 1, EccStepMem, ecc_word(rows[i], i % ColMux),
                       EccStepBit, {what, ", entries back"});
      ecc_expect_mem_spares(EccStepMem, 0, what);
      ecc_expect_spares(EccStepMem, "none", what);
      ecc_expect_counts(5, 0, 5, 0, 0, what);
      if (step == 2)
        tb_check(fall_cycle <= stop_cycle + 3, $sformatf(
                 "%s: quiesce_req_o fell %0d cycles after the stop", what, fall_cycle - stop_cycle
                 ));
    end
    hn_check(mems, {what, ", data"});
  end
endtask

// The acknowledge falls in step 3 (abandoned, data kept) and in step 5
// (the repair completes)
task automatic ecc_ack_drop();
  logic  [NumMems-1:0] mems;
  logic  [       31:0] irq_status;
  string               what;
  bit                  seen;
  mems = ecc_group_mems(EccStepMem);
  ecc_step_setup("acknowledge dropped");
  what = "acknowledge dropped in step 3";
  ecc_step_records(what);
  hn_drop_after = 300;
  hn_set_ack(HnAckDrop);
  ecc_repair(what, irq_status);
  tb_check(irq_status[IrqEccAbandoned] && !irq_status[IrqEccDone], $sformatf(
           "%s: IRQ_STATUS 0x%08h, expected ECC_ABANDONED", what, irq_status));
  reg_expect(RegEccStatus, 32'h1 << EccStHeld, 32'h0000_007F, {what, ": ECC_STATUS.HELD"});
  ecc_expect_spares(EccStepMem, "none", what);
  hn_check(mems, {what, ", data"});

  what = "acknowledge dropped in step 5";
  hn_set_ack(HnAckNormal);
  tb_idle(20);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_cmd(EccCmdRepairBit);
  ecc_wait_step(5, what, seen);
  hn_ack_enable = 1'b0;
  ecc_wait_end(irq_status, what);
  hn_set_ack(HnAckNormal);
  tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned], $sformatf(
           "%s: IRQ_STATUS 0x%08h, expected ECC_DONE", what, irq_status));
  ecc_expect_entry(0, EntScrub, LocColumn, 0, EccStepMem, 0, EccStepBit, what);
  hn_check(mems, {what, ", data"});
endtask

// Records taken in consecutive cycles around the start: the one handled in
// the grant cycle is kept, the one handled in the cycle after it, where the
// repair starts, is dropped as during the repair, and a record of another
// group is kept
task automatic ecc_start_records();
  logic [NumMems-1:0] mems;
  logic [       31:0] irq_status;
  int unsigned mem, other, outside, row, addr, cell_addr, outside_addr;
  longint unsigned taken;
  string           what;
  mem          = 41;
  other        = 42;
  outside      = EccDbufMem;
  row          = 30;
  addr         = ecc_word(row, 1);
  cell_addr    = ecc_word(40, 2);
  outside_addr = ecc_word(7, 0);
  what         = "records at the start";
  mems         = ecc_group_mems(mem);
  ecc_setup(mems);
  ecc_ctrl(1'b1, 2);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_mark_quiesce();

  // The word confirms at once, the same cell follows twice, then another group
  hn_rec_log.delete();
  @(negedge clk);
  hn_report(mem, addr, 0, 1'b1);
  hn_report(other, cell_addr, 17, 1'b0);
  hn_report(other, cell_addr, 17, 1'b0);
  hn_report(outside, outside_addr, 3, 1'b0);
  hn_flush();
  tb_check(hn_rec_log.size() == 4, $sformatf("%s: %0d records taken", what, hn_rec_log.size()));
  foreach (hn_rec_log[i])
    if (tb_mismatch(hn_rec_log[i].cycle != hn_rec_log[0].cycle + i))
      tb_error($sformatf(
               "%s: record %0d taken in cycle %0d, the first in %0d",
               what,
               i,
               hn_rec_log[i].cycle,
               hn_rec_log[0].cycle
               ));
  taken = hn_rec_log[0].cycle;

  ecc_wait_end(irq_status, what);
  tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned] && !irq_status[IrqEccFull],
           $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_DONE alone", what, irq_status));
  ecc_expect_request(taken + EccRequestOffset, what);
  ecc_expect_counts(4, 1, 1, 1, 0, what);
  ecc_expect_entry(0, EntScrub, LocLocalRow, 0, mem, ColMux * row, 0, {what, ", repaired word"});
  ecc_expect_entry(1, EntCounting, LocCell, 1, other, cell_addr, 17, {
                   what, ", record of the grant cycle"});
  ecc_expect_entry(2, EntCounting, LocCell, 1, outside, outside_addr, 3, {
                   what, ", record of another group"});
  ecc_expect_free_from(3, what);
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), what);
  ecc_expect_spares(other, "none", what);
  hn_check(mems, {what, ", after the repair"});
endtask

// FUSE_CTRL.PROGRAM accepted in the grant cycle wins: the repair waits with
// STEP 1 while the fuse controller is busy and starts after it
task automatic ecc_grant_command();
  logic [NumMems-1:0] mems;
  logic [31:0] data, irq_status;
  int unsigned mem, row, addr, busy_polls;
  longint unsigned taken, last_busy;
  bit    err;
  string what;
  mem  = 43;
  row  = 37;
  addr = ecc_word(row, 3);
  what = "FUSE_CTRL.PROGRAM in the grant cycle";
  mems = ecc_group_mems(mem);
  ecc_setup(mems);
  ecc_ctrl(1'b1, 2);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_mark_quiesce();
  ecc_busy_cycles.delete();
  ecc_busy_watch = 1'b1;
  ecc_record_and_write(mem, addr, EccGrantOffset, RegFuseCtrl, 32'h1, err, taken, what);
  tb_check(!err, {what, ": refused"});

  // Due and waiting while the program command runs
  busy_polls = 0;
  last_busy  = 0;
  forever begin
    reg_read(RegFuseStatus, data);
    if (!data[FuseStBusy]) break;
    busy_polls++;
    last_busy = apb_rsp_cycle;
    if (busy_polls == 1) begin
      reg_expect(RegEccStatus, (32'h1 << EccStDue) | (32'h1 << 4), 32'h0000_007F, {
                 what, ": ECC_STATUS while the fuse controller is busy"});
      tb_check(quiesce_req === 1'b0, {what, ": quiesce_req_o high while the fuse controller is busy"
               });
    end
    if (busy_polls > 20_000) begin
      tb_error({what, ": FUSE_STATUS.BUSY did not fall"});
      break;
    end
  end
  tb_check(busy_polls != 0, {what, ": FUSE_STATUS.BUSY never read high"});
  tb_check(!data[FuseStRefused], $sformatf("%s: FUSE_STATUS 0x%08h after the command", what, data));

  ecc_wait_end(irq_status, what);
  ecc_busy_watch = 1'b0;
  tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned], $sformatf(
           "%s: IRQ_STATUS 0x%08h, expected ECC_DONE", what, irq_status));
  tb_check(ecc_new_requests() == 1 && hn_qreq_rise > last_busy, $sformatf(
           "%s: %0d requests, the last rising in cycle %0d, the fuse controller busy until %0d",
           what,
           ecc_new_requests(),
           hn_qreq_rise,
           last_busy
           ));
  tb_check(ecc_busy_cycles.size() != 0 && ecc_busy_cycles[0] == hn_qreq_rise - 1, $sformatf(
           "%s: STATUS.BUSY first high in cycle %0d, the request rising in %0d",
           what,
           ecc_busy_cycles.size() != 0 ? ecc_busy_cycles[0] : 0,
           hn_qreq_rise
           ));
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), what);
  hn_check(mems, {what, ", after the repair"});
endtask

// Start commands in the cycle after the grant are refused and the repair
// starts on time. CMD.START is also refused by the handshake rules, while
// IST_CTRL.START and FUSE_CTRL.PROGRAM do not depend on the handshake.
task automatic ecc_pending_commands();
  logic [NumMems-1:0] mems;
  logic [31:0] irq_status, ist_before, data;
  logic        [11:0] cmd_addr[$];
  string              cmd_name[$];
  int unsigned        mem_of  [$];
  int unsigned row, addr;
  longint unsigned taken;
  bit              err;
  string           what;
  cmd_addr = '{RegCmd, RegIstCtrl, RegFuseCtrl};
  cmd_name = '{"CMD.START", "IST_CTRL.START", "FUSE_CTRL.PROGRAM"};
  mem_of   = '{44, 45, 47};
  mems     = ecc_group_mems(44);
  ecc_setup(mems);
  ecc_ctrl(1'b1, 2);
  reg_read(RegIstStatus, ist_before);
  foreach (cmd_addr[i]) begin
    what = $sformatf("%s in the cycle after the grant", cmd_name[i]);
    row  = 12 + i;
    addr = ecc_word(row, 2);
    reg_write(RegIrqStatus, 32'h1FF);
    ecc_mark_quiesce();
    ecc_record_and_write(mem_of[i], addr, EccPendingOffset, cmd_addr[i], 32'h1, err, taken, what);
    tb_check(err, {what, ": accepted"});
    ecc_wait_end(irq_status, what);
    tb_check(
        irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned] && !irq_status[IrqDone] &&
             !irq_status[IrqRefused],
        $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_DONE alone", what, irq_status));
    ecc_expect_request(taken + EccRequestOffset, what);
    reg_expect(RegIstStatus, ist_before, 32'hFFFF_FFFF, {what, ": IST_STATUS"});
    if (cmd_addr[i] == RegFuseCtrl) begin
      reg_read(RegFuseStatus, data);
      tb_check(data[FuseStRefused] && !data[FuseStBusy], $sformatf(
               "%s: FUSE_STATUS 0x%08h, expected REFUSED", what, data));
    end
    ecc_expect_spares(mem_of[i], $sformatf("L0r=%0d", row), what);
  end
  ecc_expect_counts(3, 0, 3, 3, 0, "start commands in the cycle after the grant");
  hn_check(mems, "start commands in the cycle after the grant, data");
endtask

// ECC_CTRL.AUTO cleared or CTRL.SWQ set by a write in the grant cycle: no
// start, and STATUS.BUSY high in the cycle after the grant alone. Without
// AUTO the entry waits for a command, and under CTRL.SWQ the repair stays
// due and starts once the handshake is free.
task automatic ecc_grant_control();
  logic [NumMems-1:0] mems;
  logic [31:0] irq_status, ctrl;
  int unsigned group, mem, row, addr;
  longint unsigned taken;
  bit              err;
  string           what;
  mem   = 40;
  group = ecc_group(mem);
  mems  = ecc_group_mems(mem);
  ecc_setup(mems);

  // AUTO cleared
  what = "ECC_CTRL.AUTO cleared in the grant cycle";
  row  = 50;
  addr = ecc_word(row, 0);
  ecc_ctrl(1'b1, 2);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_mark_quiesce();
  ecc_busy_cycles.delete();
  ecc_busy_watch = 1'b1;
  ecc_record_and_write(mem, addr, EccGrantOffset, RegEccCtrl, EccCtrlReset, err, taken, what);
  tb_check(!err, {what, ": refused"});
  tb_idle(3000);
  ecc_busy_watch = 1'b0;
  ecc_expect_busy_once(taken + EccPendingOffset, what);
  tb_check(ecc_new_requests() == 0, $sformatf("%s: quiesce requested", what));
  reg_expect(RegEccStatus, 32'(group) << 8, 32'h0000_0F7F, {what, ": ECC_STATUS"});
  reg_expect(RegStatus, 32'h0, 32'h1 << StatusBusy, {what, ": STATUS.BUSY"});
  ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, addr, 0, what);
  ecc_expect_counts(1, 0, 1, 0, 0, what);
  ecc_expect_spares(mem, "none", what);
  ecc_repair_done({what, ", repair command"});
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), {what, ", repair command"});

  // CTRL.SWQ set
  what = "CTRL.SWQ set in the grant cycle";
  mem  = 42;
  row  = 60;
  addr = ecc_word(row, 3);
  ecc_ctrl(1'b1, 2);
  reg_read(RegCtrl, ctrl);
  reg_write(RegIrqStatus, IrqEccAll);
  ecc_mark_quiesce();
  ecc_busy_cycles.delete();
  ecc_busy_watch = 1'b1;
  tb_swq         = 1'b1;
  ecc_record_and_write(mem, addr, EccGrantOffset, RegCtrl, ctrl | 32'h100, err, taken, what);
  tb_check(!err, {what, ": refused"});
  tb_idle(200);
  ecc_busy_watch = 1'b0;
  ecc_expect_busy_once(taken + EccPendingOffset, what);
  reg_expect(RegEccStatus, (32'(group) << 8) | (32'h1 << EccStDue) | (32'h1 << 4), 32'h0000_0F7F, {
             what, ": ECC_STATUS due under CTRL.SWQ"});
  reg_expect(RegStatus, (32'h1 << StatusQreq) | (32'h1 << StatusQack),
             (32'h1 << StatusBusy) | (32'h1 << StatusQreq) | (32'h1 << StatusQack), {
             what, ": STATUS under CTRL.SWQ"});
  tb_check(ecc_new_requests() == 1, $sformatf(
           "%s: %0d quiesce requests under CTRL.SWQ, expected its own", what, ecc_new_requests()));
  ecc_expect_entry(1, EntConfirmed, LocWord, 1, mem, addr, 0, what);
  quiesce(1'b0);
  ecc_wait_end(irq_status, what);
  tb_check(irq_status[IrqEccDone] && !irq_status[IrqEccAbandoned], $sformatf(
           "%s: IRQ_STATUS 0x%08h, expected ECC_DONE", what, irq_status));
  tb_check(ecc_new_requests() == 2, $sformatf(
           "%s: %0d quiesce requests, expected CTRL.SWQ and the repair", what, ecc_new_requests()));
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), what);
  ecc_expect_counts(2, 0, 2, 2, 0, what);
  hn_check(mems, {what, ", data"});
endtask

// CMD.STOP in the cycle after the grant: the repair starts, sees the stop in
// its first cycle of step 1 and is abandoned, so the request is high for one
// cycle
task automatic ecc_pending_stop();
  logic [NumMems-1:0] mems;
  logic [       31:0] irq_status;
  int unsigned mem, row, addr;
  longint unsigned taken;
  bit              err;
  string           what;
  mem  = 42;
  row  = 49;
  addr = ecc_word(row, 1);
  what = "CMD.STOP in the cycle after the grant";
  mems = ecc_group_mems(mem);
  ecc_setup(mems);
  ecc_ctrl(1'b1, 2);
  reg_write(RegIrqStatus, 32'h1FF);
  ecc_mark_quiesce();
  ecc_record_and_write(mem, addr, EccPendingOffset, RegCmd, 32'h2, err, taken, what);
  tb_check(!err, {what, ": refused"});
  ecc_wait_end(irq_status, what);
  tb_check(irq_status[IrqEccAbandoned] && !irq_status[IrqEccDone] && !irq_status[IrqDone],
           $sformatf("%s: IRQ_STATUS 0x%08h, expected ECC_ABANDONED", what, irq_status));
  ecc_expect_request(taken + EccRequestOffset, what);
  tb_check(ecc_last_hold() == 1, $sformatf(
           "%s: quiesce_req_o high for %0d cycles, expected 1", what, ecc_last_hold()));
  reg_expect(RegEccStatus, (32'(ecc_group(mem)) << 8) | (32'h1 << EccStHeld), 32'h0000_0F7F, {
             what, ": ECC_STATUS.HELD"});
  reg_expect(RegStatus, 32'h0, (32'h1 << StatusBusy) | (32'h1 << StatusStopped), {what, ": STATUS"
             });
  ecc_expect_entry(0, EntConfirmed, LocWord, 1, mem, addr, 0, {what, ", entry back"});
  ecc_expect_free_from(1, what);
  ecc_expect_counts(1, 0, 1, 0, 0, what);
  ecc_expect_mem_spares(mem, 0, what);
  ecc_expect_spares(mem, "none", what);
  hn_check(mems, {what, ", data"});

  // The command clears HELD and repairs
  ecc_repair_done({what, ", repair command"});
  reg_expect(RegEccStatus, 32'h0, 32'h0000_007F, {what, ": ECC_STATUS after the command"});
  ecc_expect_spares(mem, $sformatf("L0r=%0d", row), {what, ", repair command"});
  ecc_expect_counts(1, 0, 1, 1, 0, {what, ", repair command"});
endtask

// Run-time repairs programmed with FUSE_CTRL.PROGRAM come back at power-up,
// and a test-mode run then finds no failure
task automatic ecc_fuse_powerup();
  logic [NumMems-1:0] mems, done, fail;
  int unsigned rows[$];
  int unsigned scrubbed, records;
  string what;
  what = "run-time repairs in the fuses";
  mems = ecc_group_mems(42) | ecc_group_mems(35);
  repair_clear_faults();
  fuse_start({what, ", empty store"});
  quiesce(1'b0);
  hn_fill(mems);
  ecc_ctrl(1'b0, 1);
  ecc_word_fault(42, ecc_word(33, 2), 8, 80, what);
  ecc_repair_done({what, ", tracker row"});
  rows = '{10, 11, 12};
  ecc_bitline_fault(35, 100, rows, what);
  ecc_repair_done({what, ", data buffer column"});
  ecc_expect_spares(42, "L0r=33", what);
  ecc_expect_spares(35, "L0c=100", what);
  hn_allow_clear();
  hn_scrub(scrubbed);
  tb_check(scrubbed == 2, $sformatf("%s: %0d entries scrubbed", what, scrubbed));
  hn_check(mems, {what, ", after the scrub"});

  // The C model holds the same soft repairs, fused clear
  void'(fuse_dpi_spare_write(int'(repair_rec(RepLocRow, 42, 0, 0, 33)), 0));
  void'(fuse_dpi_spare_write(int'(repair_rec(RepLocCol, 35, 0, 0, 100)), 0));
  fuse_check_spares({what, ", before programming"});
  fuse_program_check({what, ", program"});
  fuse_powerup_check({what, ", power-up"});
  ecc_expect_spares(42, "L0r=33f", {what, ", power-up"});
  ecc_expect_spares(35, "L0c=100f", {what, ", power-up"});
  ecc_expect_free_from(0, {what, ", log after power-up"});
  hn_check(mems, {what, ", after power-up"});

  // Retest in test mode
  repair_run(mems, ModeTest, 4);
  hn_forget(mems);
  run_summary(done, fail);
  tb_check(done == mems && fail == '0, $sformatf(
           "%s: retest DONE 0x%012h FAIL 0x%012h", what, done, fail));
  records = 0;
  foreach (rec_log[i]) if (!rec_log[i].rec.report) records++;
  tb_check(records == 0, $sformatf("%s: %0d failure records in the retest", what, records));
endtask

// Build without the option: records taken and discarded, nothing counted,
// no repair, ECC control writes refused
task automatic ecc_no_option();
  logic  [11:0] regs [$];
  bit           err;
  string        what;
  what = "build without the ECC log";
  if (HasEccLog) begin
    tb_fatal($sformatf("%s runs on the build with HasEccLog at 0", test_name));
    return;
  end
  wait_loaded();
  reg_expect(RegFeature, 32'h0, 32'h1 << FeatureEcc, {what, ": FEATURE.ECC"});
  apb_write(RegEccCtrl, 32'h0000_0103, err);
  tb_check(err, {what, ": ECC_CTRL write accepted"});
  for (int b = 0; b < 4; b++) begin
    apb_write(RegEccCmd, 32'h1 << b, err);
    tb_check(err, $sformatf("%s: ECC_CMD bit %0d accepted", what, b));
  end

  // Records in consecutive cycles, each taken at once
  ecc_mark_quiesce();
  hn_rec_log.delete();
  for (int i = 0; i < 40; i++) hn_report(40 + i % 8, ecc_word(i, 0), 0, 1'b1);
  for (int i = 0; i < 40; i++) hn_report(i % 32, ecc_word(i, 1), i % 80, 1'b0);
  hn_flush();
  tb_check(hn_rec_log.size() == 80, $sformatf("%s: %0d records taken", what, hn_rec_log.size()));
  foreach (hn_rec_log[i])
    if (tb_mismatch(i > 0 && hn_rec_log[i].cycle != hn_rec_log[i-1].cycle + 1))
      tb_error(
          $sformatf(
          "%s: record %0d waited %0d cycles", what, i, hn_rec_log[i].cycle - hn_rec_log[i-1].cycle
          ));
  tb_idle(3000);
  tb_check(ecc_new_requests() == 0, $sformatf("%s: quiesce requested", what));
  regs = '{
      RegEccCmd,
      RegEccStatus,
      RegEccCount0,
      RegEccCount1,
      RegEccSel,
      RegEccEntry0,
      RegEccEntry1,
      RegEccMem
  };
  foreach (regs[i])
    reg_expect(regs[i], 32'h0, 32'hFFFF_FFFF, $sformatf("%s: ECC register 0x%03h", what, regs[i]));
  reg_expect(RegIrqStatus, 32'h0, IrqEccAll, {what, ": ECC causes"});

  // ecc_ready_o is high from the release on, before the broadcast ends
  tb_reset(8);
  tb_idle(6);
  tb_check(
      ecc_ready === 1'b1 && repair_loaded !== 1'b1, $sformatf(
      "%s: ecc_ready_o %b with repair_loaded_o %b after the release", what, ecc_ready, repair_loaded
      ));
  wait_loaded();
endtask

// DISPATCH
task automatic ecc_dispatch(input string name, output bit found);
  found = 1'b1;
  if (!HasEccLog) begin
    found = 1'b0;
    return;
  end
  case (name)
    "ecc_cell_tag":            ecc_cell(EccTagMem);
    "ecc_cell_dbuf":           ecc_cell(EccDbufMem);
    "ecc_cell_trk":            ecc_cell(EccTrkMem);
    "ecc_row_tag":             ecc_row(EccTagMem);
    "ecc_row_dbuf":            ecc_row(EccDbufMem);
    "ecc_row_trk":             ecc_row(EccTrkMem);
    "ecc_column_tag":          ecc_column(EccTagMem);
    "ecc_column_dbuf":         ecc_column(EccDbufMem);
    "ecc_column_trk":          ecc_column(EccTrkMem);
    "ecc_below_threshold":     ecc_below_threshold();
    "ecc_full_table":          ecc_full_table();
    "ecc_used_spare":          ecc_used_spare();
    "ecc_tag_wordline":        ecc_tag_wordline();
    "ecc_common_column":       ecc_common_column();
    "ecc_scrub_uncorrectable": ecc_scrub_uncorrectable();
    "ecc_spare_test_defects":  ecc_spare_test_defects();
    "ecc_unrep_bitline":       ecc_unrep_bitline();
    "ecc_records_after_reset": ecc_records_after_reset();
    "ecc_refused_commands":    ecc_refused_commands();
    "ecc_quiesce_timeout":     ecc_quiesce_timeout();
    "ecc_reset_steps":         ecc_reset_steps();
    "ecc_stop_steps":          ecc_stop_steps();
    "ecc_ack_drop":            ecc_ack_drop();
    "ecc_start_records":       ecc_start_records();
    "ecc_grant_command":       ecc_grant_command();
    "ecc_pending_commands":    ecc_pending_commands();
    "ecc_grant_control":       ecc_grant_control();
    "ecc_pending_stop":        ecc_pending_stop();
    "ecc_fuse_powerup":        ecc_fuse_powerup();
    default:                   found = 1'b0;
  endcase
endtask
