// HOME-NODE MODEL WITH ECC
// The home node keeps a shadow copy of every word it writes through the
// functional ports and checks each of its reads against it as its ECC would.
// A read that differs from the shadow in one logical bit is corrected: the
// corrected word is written back first, then a corrected record (memory,
// address, bit) goes out on the ECC error log port. A read that differs in
// more bits gives an uncorrectable record and no write-back. Records wait in
// a queue and are offered one per cycle.
//
// The model never accesses the memories while quiesce_req_o or its own
// acknowledge is high, nor while the core is in reset or ready_o is low. It
// answers the quiesce request through the bench's acknowledge process:
//
//   hn_set_ack(HnAckNormal)   acknowledge hn_ack_delay cycles after the request
//   hn_set_ack(HnAckNever)    never acknowledge
//   hn_set_ack(HnAckDrop)     acknowledge, then drop it hn_drop_after cycles
//                             later while the request is still high
//
// Tasks and functions:
//   hn_write(mem, addr, data)          write one word, shadow updated
//   hn_read(mem, addr, data)           read one word, no ECC action
//   hn_read_ecc(mem, addr, errors)     read one word as the ECC, errors = bits wrong
//   hn_fill(mems)                      write every word of the memories with random data
//   hn_report(mem, addr, bit, uncorr)  queue one record as given (no read)
//   hn_flush(limit)                    wait until every queued record is taken
//   hn_break(mem, addr, bit)           stuck-at fault on a normal cell, at the
//                                      opposite of its shadow value
//   hn_break_phys(mem, prow, col, pbit, addr, bit)  the same on any physical cell,
//                                      with the logical word and bit it serves
//   hn_allow(mem, addr, bit)           a cell that hn_check lets differ
//   hn_allow_clear()                   empty the list of such cells
//   hn_check(mems, what)               read every shadowed word of the memories
//                                      and compare it with the shadow
//   hn_entry(index, entry)             ECC_SEL and ECC_ENTRY0/1 of one entry
//   hn_scrub(count)                    rewrite every word of each scrub-pending
//                                      entry from the shadow, then ECC_CMD.RELEASE it
//   hn_forget(mems)                    drop the shadow of memories a March overwrote
//
// Monitors: hn_rec_log holds every record taken, with ready_o at the edge that
// took it. hn_qreq_holds holds the length in cycles of every quiesce request.
//
// The model's accesses go through the bench's direct access path, outside
// fn_shadow, so the bench's random traffic (fn_enable) must stay off or away
// from the memories the model uses.

typedef enum int {
  HnAckNormal,
  HnAckNever,
  HnAckDrop
} hn_ack_mode_e;

typedef struct {
  int unsigned mem;
  int unsigned addr;
  int unsigned bit_pos;
  bit          uncorr;
} hn_rec_t;

typedef struct {
  hn_rec_t         rec;
  longint unsigned cycle;
  bit              ready;  // ready_o at the edge that took it
} hn_taken_t;

typedef struct {
  int unsigned state;
  int unsigned kind;
  int unsigned count;
  int unsigned mem;
  int unsigned addr;
  int unsigned bit_pos;
} hn_entry_t;

typedef struct {
  int unsigned mem;
  int unsigned addr;
  int unsigned bit_pos;
} hn_cell_t;

// ECC REGISTERS
localparam logic [11:0] RegEccCtrl = 12'h0C0;
localparam logic [11:0] RegEccCmd = 12'h0C4;
localparam logic [11:0] RegEccStatus = 12'h0C8;
localparam logic [11:0] RegEccCount0 = 12'h0CC;
localparam logic [11:0] RegEccCount1 = 12'h0D0;
localparam logic [11:0] RegEccSel = 12'h0D4;
localparam logic [11:0] RegEccEntry0 = 12'h0D8;
localparam logic [11:0] RegEccEntry1 = 12'h0DC;
localparam logic [11:0] RegEccMem = 12'h0E0;

localparam int unsigned HnEntries = 8;
localparam int unsigned EccCmdRepairBit = 0;
localparam int unsigned EccCmdClearBit = 1;
localparam int unsigned EccCmdReleaseBit = 2;
localparam int unsigned EccCmdUnblockBit = 3;

// Entry states and location kinds
localparam int unsigned EntFree = 0;
localparam int unsigned EntCounting = 1;
localparam int unsigned EntConfirmed = 2;
localparam int unsigned EntInRepair = 3;
localparam int unsigned EntScrub = 4;
localparam int unsigned EntUnrep = 5;
localparam int unsigned LocCell = 0;
localparam int unsigned LocWord = 1;
localparam int unsigned LocLocalRow = 2;
localparam int unsigned LocGlobalRow = 3;
localparam int unsigned LocColumn = 4;
localparam int unsigned LocMemory = 5;

// CONFIGURATION AND STATE
hn_ack_mode_e                     hn_ack_mode = HnAckNormal;
int unsigned                      hn_drop_after = 20;
logic            [MaxLogBits-1:0] hn_shadow                                                  [int];
hn_rec_t                          hn_queue                                                   [$];
hn_taken_t                        hn_rec_log                                                 [$];
hn_cell_t                         hn_allowed                                                 [$];
longint unsigned                  hn_qreq_rise = 0;
longint unsigned                  hn_qreq_holds                                              [$];
bit                               hn_qreq_q = 1'b0;
longint unsigned                  hn_ready_rise = 0;  // cycle at which ecc_ready_o last rose

// ECC PORT DRIVER
// A record is taken at an edge with ecc_valid_i and ecc_ready_o both high.
// The next one is presented after that edge.
always @(posedge clk) begin
  bit taken;
  taken = ecc_valid && ecc_ready === 1'b1;
  if (taken && hn_queue.size() != 0) begin
    hn_rec_log.push_back('{hn_queue[0], cycle, ready === 1'b1});
    void'(hn_queue.pop_front());
  end
  if (hn_queue.size() != 0) begin
    ecc_valid  <= 1'b1;
    ecc_mem    <= MemW'(hn_queue[0].mem);
    ecc_addr   <= 11'(hn_queue[0].addr);
    ecc_bit    <= 8'(hn_queue[0].bit_pos);
    ecc_uncorr <= hn_queue[0].uncorr;
  end else begin
    ecc_valid <= 1'b0;
  end
end

// Port rules that hold in every test. Outputs from the random initial state
// are ignored before the first edge has applied the reset.
bit hn_ready_q = 1'b0;
always @(posedge clk) begin
  if (!rst_n && cycle != 0 && ecc_ready !== 1'b0)
    tb_error("ecc_ready_o high while the core is in reset");
  if (rst_n && hn_ready_q && ecc_ready !== 1'b1) tb_error("ecc_ready_o fell outside a core reset");
  if (ecc_ready === 1'b1 && !hn_ready_q) hn_ready_rise = cycle;
  hn_ready_q <= ecc_ready === 1'b1 && rst_n;
end

// QUIESCE
always @(posedge clk) begin
  bit req_now;
  req_now = quiesce_req === 1'b1;
  if (req_now && !hn_qreq_q) hn_qreq_rise = cycle;
  if (!req_now && hn_qreq_q) hn_qreq_holds.push_back(cycle - hn_qreq_rise);
  hn_qreq_q <= req_now;
end

// The acknowledge process of the bench answers while hn_ack_enable is set.
// Only the drop mode acts here, so families that set hn_ack_enable directly
// keep control of it.
task automatic hn_set_ack(input hn_ack_mode_e mode);
  hn_ack_mode   = mode;
  hn_ack_enable = mode != HnAckNever;
endtask

initial begin
  forever begin
    @(posedge clk);
    if (hn_ack_mode == HnAckDrop && quiesce_ack && quiesce_req === 1'b1) begin
      repeat (hn_drop_after) @(posedge clk);
      hn_ack_enable = 1'b0;
      while (quiesce_req === 1'b1) @(posedge clk);
      hn_ack_enable = hn_ack_mode != HnAckNever;
    end
  end
end

// FUNCTIONAL ACCESSES
task automatic hn_wait_free();
  while (!(rst_n && ready === 1'b1 && !hn_quiet && !fn_direct_req)) @(posedge clk);
endtask

task automatic hn_write(input int unsigned mem, input int unsigned addr,
                        input logic [MaxLogBits-1:0] data);
  hn_wait_free();
  fn_direct_mem   = mem;
  fn_direct_we    = 1'b1;
  fn_direct_addr  = addr;
  fn_direct_wdata = data & mem_mask(mem);
  fn_direct_req   = 1'b1;
  wait (!fn_direct_req);
  hn_shadow[fn_key(mem, addr)] = data & mem_mask(mem);
endtask

task automatic hn_read(input int unsigned mem, input int unsigned addr,
                       output logic [MaxLogBits-1:0] data);
  hn_wait_free();
  fn_direct_mem  = mem;
  fn_direct_we   = 1'b0;
  fn_direct_addr = addr;
  fn_direct_req  = 1'b1;
  wait (!fn_direct_req);
  @(posedge clk);
  @(negedge clk);
  data = fn_rdata(mem) & mem_mask(mem);
endtask

task automatic hn_read_ecc(input int unsigned mem, input int unsigned addr, output int errors);
  logic [MaxLogBits-1:0] data, diff;
  int key;
  key    = fn_key(mem, addr);
  errors = 0;
  if (!hn_shadow.exists(key)) begin
    tb_error($sformatf("home node: ECC read of mem %0d addr 0x%0h, never written", mem, addr));
    return;
  end
  hn_read(mem, addr, data);
  diff   = (data ^ hn_shadow[key]) & mem_mask(mem);
  errors = $countones(diff);
  if (errors == 1) begin
    int unsigned bit_pos;
    for (int b = 0; b < MaxLogBits; b++) if (diff[b]) bit_pos = b;
    hn_write(mem, addr, hn_shadow[key]);
    hn_report(mem, addr, bit_pos, 1'b0);
  end else if (errors > 1) begin
    hn_report(mem, addr, 0, 1'b1);
  end
endtask

function automatic logic [MaxLogBits-1:0] hn_random_word(input int unsigned mem);
  logic [MaxLogBits-1:0] word;
  for (int k = 0; k < MaxLogBits; k += 32) word[k+:32] = $urandom;
  return word & mem_mask(mem);
endfunction

task automatic hn_fill(input logic [NumMems-1:0] mems);
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m]) continue;
    for (int a = 0; a < int'(mem_words(m)); a++) hn_write(m, a, hn_random_word(m));
  end
endtask

function automatic void hn_forget(input logic [NumMems-1:0] mems);
  for (int m = 0; m < NumMems; m++)
  if (mems[m]) for (int a = 0; a < int'(mem_words(m)); a++) hn_shadow.delete(fn_key(m, a));
endfunction

function automatic bit hn_shadow_bit(input int unsigned mem, input int unsigned addr,
                                     input int unsigned bit_pos);
  int key;
  key = fn_key(mem, addr);
  if (!hn_shadow.exists(key)) begin
    tb_error($sformatf("home node: no shadow of mem %0d addr 0x%0h", mem, addr));
    return 1'b0;
  end
  return hn_shadow[key][bit_pos];
endfunction

// ECC PORT
function automatic void hn_report(input int unsigned mem, input int unsigned addr,
                                  input int unsigned bit_pos, input bit uncorr);
  hn_queue.push_back('{mem, addr, bit_pos, uncorr});
endfunction

task automatic hn_flush(input int unsigned limit = 20000);
  int unsigned waited;
  waited = 0;
  while (hn_queue.size() != 0 || ecc_valid) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      tb_fatal($sformatf("home node: %0d records not taken in %0d cycles", hn_queue.size(), limit));
      break;
    end
  end
  // The table shows a record from the second edge after it was taken
  tb_idle(3);
endtask

// FAULTS
function automatic void hn_break_phys(input int unsigned mem, input int unsigned prow,
                                      input int unsigned col, input int unsigned pbit,
                                      input int unsigned addr, input int unsigned bit_pos);
  int rc;
  rc = tb_dpi_fault_stuck(mem, prow, col, pbit, !hn_shadow_bit(mem, addr, bit_pos));
  if (rc != 0)
    tb_error($sformatf(
             "home node: fault refused at mem %0d row %0d col %0d bit %0d", mem, prow, col, pbit));
endfunction

function automatic void hn_break(input int unsigned mem, input int unsigned addr,
                                 input int unsigned bit_pos);
  hn_break_phys(mem, addr / ColMux, addr % ColMux, bit_pos, addr, bit_pos);
endfunction

// CHECK
function automatic void hn_allow(input int unsigned mem, input int unsigned addr,
                                 input int unsigned bit_pos);
  hn_allowed.push_back('{mem, addr, bit_pos});
endfunction

function automatic void hn_allow_clear();
  hn_allowed.delete();
endfunction

function automatic logic [MaxLogBits-1:0] hn_allowed_mask(input int unsigned mem,
                                                          input int unsigned addr);
  logic [MaxLogBits-1:0] mask;
  mask = '0;
  foreach (hn_allowed[i])
  if (hn_allowed[i].mem == mem && hn_allowed[i].addr == addr) mask[hn_allowed[i].bit_pos] = 1'b1;
  return mask;
endfunction

task automatic hn_check(input logic [NumMems-1:0] mems, input string what);
  int unsigned checked, wrong;
  checked = 0;
  wrong   = 0;
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m]) continue;
    for (int a = 0; a < int'(mem_words(m)); a++) begin
      logic [MaxLogBits-1:0] data, diff;
      int key;
      key = fn_key(m, a);
      if (!hn_shadow.exists(key)) continue;
      hn_read(m, a, data);
      checked++;
      diff = (data ^ hn_shadow[key]) & ~hn_allowed_mask(m, a);
      if (tb_mismatch(diff != '0)) begin
        wrong++;
        if (wrong <= 4)
          tb_error($sformatf(
                   "%s: mem %0d addr 0x%0h reads 0x%0h, shadow 0x%0h, differs at 0x%0h",
                   what,
                   m,
                   a,
                   data,
                   hn_shadow[key],
                   diff
                   ));
      end
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d words differ from the shadow", what, wrong));
  if (checked == 0) tb_error($sformatf("%s: no shadowed word to check", what));
  tb_info($sformatf("%s: %0d words checked, %0d wrong", what, checked, wrong));
endtask

// TABLE AND SCRUB
task automatic hn_entry(input int unsigned index, output hn_entry_t entry);
  logic [31:0] e0, e1;
  reg_write(RegEccSel, 32'(index));
  reg_read(RegEccEntry0, e0);
  reg_read(RegEccEntry1, e1);
  entry.state   = e0[2:0];
  entry.kind    = e0[6:4];
  entry.count   = e0[11:8];
  entry.mem     = e0[21:16];
  entry.addr    = e1[10:0];
  entry.bit_pos = e1[23:16];
endtask

task automatic hn_scrub(output int unsigned count);
  count = 0;
  for (int i = 0; i < HnEntries; i++) begin
    hn_entry_t entry;
    int unsigned first_mem, last_mem, first_addr, last_addr;
    hn_entry(i, entry);
    if (entry.state != EntScrub) continue;
    first_mem = entry.mem;
    last_mem  = entry.mem;
    case (entry.kind)
      LocLocalRow: begin
        first_addr = entry.addr;
        last_addr  = entry.addr + ColMux - 1;
      end
      LocGlobalRow: begin
        first_addr = entry.addr;
        last_addr  = entry.addr + ColMux - 1;
        last_mem   = entry.mem + MemsPerGroup - 1;
      end
      LocColumn: begin
        first_addr = 0;
        last_addr  = mem_words(entry.mem) - 1;
      end
      default: begin
        tb_error($sformatf("home node: scrub-pending entry %0d of kind %0d", i, entry.kind));
        continue;
      end
    endcase
    for (int m = first_mem; m <= last_mem; m++)
    for (int a = first_addr; a <= last_addr; a++)
    if (hn_shadow.exists(fn_key(m, a))) hn_write(m, a, hn_shadow[fn_key(m, a)]);
    reg_write(RegEccCmd, (32'(i) << 8) | (32'h1 << EccCmdReleaseBit));
    count++;
  end
endtask
