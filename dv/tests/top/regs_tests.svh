// Register tests over APB

// REGISTER TABLE
typedef struct {
  logic [11:0] addr;
  string       name;
  logic [31:0] reset;  // value once the empty fuse store is loaded, strap low
  logic [31:0] rw;     // read-write bits
  bit          ro;     // a write is refused
} regs_entry_t;

// Two lanes, self-test, fuse programming, dump, ECC log and Vmin sweep built
localparam logic [31:0] RegsFeatureDefault = 32'h003C_30F2;
localparam logic [31:0] RegsIdValue = 32'hAB15_0100;

// Vmin sweep registers, also used by the families included after this one
localparam logic [11:0] RegsVminCtrl = 12'h100;
localparam logic [11:0] RegsVminStatus = 12'h104;
localparam logic [11:0] RegsVminLog = 12'h108;
localparam logic [31:0] RegsVminCtrlReset = 32'h1001_003F;
localparam logic [31:0] RegsVminCtrlRw = 32'h1F3F_3F3F;

function automatic void regs_table(output regs_entry_t entries[$]);
  entries = '{
      '{RegId, "ID", RegsIdValue, 32'h0, 1'b1},
      '{RegFeature, "FEATURE", RegsFeatureDefault, 32'h0, 1'b1},
      '{RegCmd, "CMD", 32'h0, 32'h0, 1'b0},
      '{RegCtrl, "CTRL", 32'h12, 32'h133, 1'b0},
      '{RegStatus, "STATUS", 32'h6, 32'h0, 1'b1},
      '{RegBudget, "BUDGET", 32'h8, 32'h3F, 1'b0},
      '{RegAlgo, "ALGO", 32'h0, 32'h7, 1'b0},
      '{RegRunopt, "RUNOPT", 32'h10, 32'hF3, 1'b0},
      '{RegRetention, "RETENTION", 32'h1000, 32'hFF_FFFF, 1'b0},
      '{RegUcAddr, "UC_ADDR", 32'h0, 32'hF, 1'b0},
      '{RegUcData, "UC_DATA", 32'h0, 32'h1F_EFFF, 1'b0},
      '{RegMemEn0, "MEM_EN0", 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b0},
      '{RegMemEn1, "MEM_EN1", 32'hFFFF, 32'hFFFF, 1'b0},
      '{RegDone0, "DONE0", 32'h0, 32'h0, 1'b1},
      '{RegDone1, "DONE1", 32'h0, 32'h0, 1'b1},
      '{RegFail0, "FAIL0", 32'h0, 32'h0, 1'b1},
      '{RegFail1, "FAIL1", 32'h0, 32'h0, 1'b1},
      '{RegMemSel, "MEM_SEL", 32'h0, 32'h3F, 1'b0},
      '{RegMemStatus, "MEM_STATUS", 32'h0, 32'h0, 1'b1},
      '{RegRepWr, "REP_WR", 32'h0, 32'h0, 1'b0},
      '{RegRepSel, "REP_SEL", 32'h0, 32'hF_FFFF, 1'b0},
      '{RegRepStatus, "REP_STATUS", 32'h0, 32'h0, 1'b1},
      '{RegIrqStatus, "IRQ_STATUS", 32'h8, 32'h0, 1'b0},
      '{RegIrqEnable, "IRQ_ENABLE", 32'h0, 32'h3FF, 1'b0},
      '{RegAnalysisCycles, "ANALYSIS_CYCLES", 32'h0, 32'h0, 1'b1},
      '{RegFuseCtrl, "FUSE_CTRL", 32'h0, 32'h0, 1'b0},
      '{RegFuseStatus, "FUSE_STATUS", 32'h0, 32'h0, 1'b1},
      '{RegFusePulse, "FUSE_PULSE", 32'd2000, 32'hFFFF, 1'b0},
      '{RegChainCtrl, "CHAIN_CTRL", 32'h0, 32'h0, 1'b0},
      // CHAIN_DATA takes a write only while a chain load waits for a word
      '{
          RegChainData,
          "CHAIN_DATA",
          32'h0,
          32'h0,
          1'b1
      },
      '{RegChainStatus, "CHAIN_STATUS", 32'h0, 32'h0, 1'b1},
      '{RegDumpCtrl, "DUMP_CTRL", 32'h0, 32'h0, 1'b0},
      '{RegDumpData, "DUMP_DATA", 32'h0, 32'h0, 1'b1},
      '{RegDumpStatus, "DUMP_STATUS", 32'h0, 32'h0, 1'b1},
      '{RegIstCtrl, "IST_CTRL", 32'h0, 32'h0, 1'b0},
      '{RegIstStatus, "IST_STATUS", 32'h0, 32'h0, 1'b1},
      // The supply is nominal once the wait after the reset release is over
      '{
          RegsVminCtrl,
          "VMIN_CTRL",
          RegsVminCtrlReset,
          RegsVminCtrlRw,
          1'b0
      },
      '{RegsVminStatus, "VMIN_STATUS", 32'h2, 32'h0, 1'b1},
      '{RegsVminLog, "VMIN_LOG", 32'h0, 32'h0, 1'b1}
  };
endfunction

// HELPERS
task automatic regs_expect_err(input logic [11:0] addr, input logic [31:0] data,
                               input bit err_expected, input string what,
                               input logic [3:0] strb = 4'hF);
  bit err;
  apb_write(addr, data, err, strb);
  if (tb_mismatch(err != err_expected))
    tb_error($sformatf(
             "%s: write 0x%08h to 0x%03h strobe %h, PSLVERR expected %0d, seen %0d",
             what,
             data,
             addr,
             strb,
             err_expected,
             err
             ));
endtask

task automatic regs_read_expect_err(input logic [11:0] addr, input bit err_expected,
                                    input string what);
  bit          err;
  logic [31:0] data;
  apb_read(addr, data, err);
  if (tb_mismatch(err != err_expected))
    tb_error($sformatf(
             "%s: read of 0x%03h, PSLVERR expected %0d, seen %0d", what, addr, err_expected, err));
endtask

// Writes the refused value and checks that the register kept its value
task automatic regs_refused(input logic [11:0] addr, input logic [31:0] data, input string what,
                            input logic [3:0] strb = 4'hF);
  logic [31:0] old_value, new_value;
  reg_read(addr, old_value);
  regs_expect_err(addr, data, 1'b1, what, strb);
  reg_read(addr, new_value);
  if (tb_mismatch(new_value !== old_value))
    tb_error(
        $sformatf(
        "%s: refused write changed 0x%03h from 0x%08h to 0x%08h", what, addr, old_value, new_value
        ));
endtask

task automatic regs_status(output logic [31:0] status);
  reg_read(RegStatus, status);
endtask

// Short run on tracker group 10 used by the tests that need a busy subsystem
task automatic regs_short_run_setup(input abr_algo_e algo);
  run_setup(ModeTest, 1, 8, algo, NumMems'(48'hF) << FirstTrkMem);
endtask

// TESTS
task automatic regs_reset_values();
  regs_entry_t        entries[$];
  logic        [31:0] data;

  // Before the power-up broadcast
  // QACK reads 1 until the low acknowledge has passed its synchronizer, which
  // spec_quiesce_reset_low checks by the cycle
  reg_expect(RegStatus, 32'h0, 32'hEF, "STATUS right after reset");
  reg_expect(RegIrqStatus, 32'h0, 32'hF, "IRQ_STATUS right after reset");
  tb_check(ready === 1'b0 && repair_loaded === 1'b0 && irq === 1'b0 && quiesce_req === 1'b0,
           "ready_o, repair_loaded_o, irq_o and quiesce_req_o low right after reset");

  wait_loaded();
  tb_idle(4);
  regs_table(entries);
  foreach (entries[i])
    reg_expect(entries[i].addr, entries[i].reset, 32'hFFFF_FFFF, {entries[i].name, " reset value"});

  reg_read(RegPowerupCycles, data);
  tb_check(data[15:0] != 0 && data[15:0] <= 8000, $sformatf(
           "POWERUP_CYCLES %0d not within 1 to 8000", data[15:0]));
  tb_check(ready === 1'b1, "ready_o follows repair_loaded_o with the strap low");
  tb_check(irq === 1'b0, "irq_o low with IRQ_ENABLE zero");

  // Every access completes without wait states
  reg_read(RegId, data);
  tb_check(apb_waits == 0, $sformatf("APB read took %0d wait states", apb_waits));
  reg_write(RegBudget, 32'd9);
  tb_check(apb_waits == 0, $sformatf("APB write took %0d wait states", apb_waits));
endtask

task automatic regs_access();
  regs_entry_t        entries [$];
  logic        [31:0] patterns[4];
  logic        [31:0] data;
  wait_loaded();
  regs_table(entries);

  // Plain read-write fields
  foreach (entries[i]) begin
    logic [31:0] rw;
    rw = entries[i].rw;
    if (entries[i].ro || rw == 0) continue;
    if (entries[i].addr inside {RegCtrl, RegBudget, RegAlgo, RegRunopt, RegMemSel, RegRepSel,
                              RegDumpCtrl, RegFusePulse, RegsVminCtrl})
      continue;
    patterns = '{rw, 32'h0, rw & 32'h5555_5555, rw & 32'hAAAA_AAAA};
    foreach (patterns[p]) begin
      reg_write(entries[i].addr, patterns[p]);
      reg_expect(entries[i].addr, patterns[p], 32'hFFFF_FFFF, {entries[i].name, " read back"});
    end
    reg_write(entries[i].addr, entries[i].reset);
  end

  // Unnamed bits read as zero and ignore writes
  foreach (entries[i]) begin
    if (!(entries[i].addr inside {RegRetention, RegUcAddr, RegUcData, RegMemEn1, RegIrqEnable,
                                  RegFusePulse}))
      continue;
    reg_write(entries[i].addr, 32'hFFFF_FFFF);
    reg_expect(entries[i].addr, entries[i].rw, 32'hFFFF_FFFF, {entries[i].name, " unnamed bits"});
    reg_write(entries[i].addr, entries[i].reset);
  end

  // Fields with refused values, legal patterns only
  foreach (patterns[p]) begin
    logic [31:0] value;
    value = {23'd0, 1'(p), 2'd0, 2'(p % 3 + 1), 2'd0, 2'(p % 3)};
    reg_write(RegCtrl, value);
    reg_expect(RegCtrl, value, 32'hFFFF_FFFF, "CTRL read back");
  end
  reg_write(RegCtrl, 32'h12);
  quiesce(1'b0);
  foreach (patterns[p]) begin
    logic [31:0] value;
    value = (p == 0) ? 32'd1 : (p == 1) ? 32'd48 : (p == 2) ? 32'd21 : 32'd42;
    reg_write(RegBudget, value);
    reg_expect(RegBudget, value, 32'hFFFF_FFFF, "BUDGET read back");
  end
  foreach (patterns[p]) begin
    logic [31:0] value;
    value = (p == 0) ? 32'd1 : (p == 1) ? 32'hFFFF : (p == 2) ? 32'h5555 : 32'hAAAA;
    reg_write(RegFusePulse, value);
    reg_expect(RegFusePulse, value, 32'hFFFF_FFFF, "FUSE_PULSE read back");
  end
  reg_write(RegFusePulse, 32'd2000);
  for (int a = 0; a <= 4; a++) begin
    reg_write(RegAlgo, 32'(a));
    reg_expect(RegAlgo, 32'(a), 32'hFFFF_FFFF, "ALGO read back");
  end
  for (int v = 1; v < 16; v += 3) begin
    logic [31:0] value;
    value = {24'd0, 4'(v), 2'd0, 2'(v)};
    reg_write(RegRunopt, value);
    reg_expect(RegRunopt, value, 32'hFFFF_FFFF, "RUNOPT read back");
  end
  foreach (patterns[p]) begin
    logic [31:0] value;
    value = (p == 0) ? 32'd47 : (p == 1) ? 32'd0 : (p == 2) ? 32'd21 : 32'd42;
    reg_write(RegMemSel, value);
    reg_expect(RegMemSel, value, 32'hFFFF_FFFF, "MEM_SEL read back");
  end
  foreach (patterns[p]) begin
    logic [31:0] value;
    value = (p == 0) ? 32'hFFFF : (p == 1) ? 32'd1 : (p == 2) ? 32'h5555 : 32'hAAAA;
    reg_write(RegFusePulse, value);
    reg_expect(RegFusePulse, value, 32'hFFFF_FFFF, "FUSE_PULSE read back");
  end
  reg_write(RegFusePulse, 32'd2000);

  // VMIN_CTRL with legal settings only, and its unnamed bits
  foreach (patterns[p]) begin
    logic [31:0] value;
    value = (p == 0) ? 32'h193F_3F3F : (p == 1) ? 32'h0501_0000 : (p == 2) ? 32'h1515_152A :
        32'h0A2A_0A2A;
    reg_write(RegsVminCtrl, value);
    reg_expect(RegsVminCtrl, value, 32'hFFFF_FFFF, "VMIN_CTRL read back");
  end
  reg_write(RegsVminCtrl, 32'h6501_C0C0);
  reg_expect(RegsVminCtrl, 32'h0501_0000, 32'hFFFF_FFFF, "VMIN_CTRL unnamed bits");
  reg_write(RegsVminCtrl, RegsVminCtrlReset);

  // Microcode store: every element keeps its own word
  for (int e = 0; e < UcodeProgDepth; e++) begin
    reg_write(RegUcAddr, 32'(e));
    reg_write(RegUcData, 32'h1F_EFFF & (32'h0012_3457 * (e + 1)));
  end
  for (int e = 0; e < UcodeProgDepth; e++) begin
    reg_write(RegUcAddr, 32'(e));
    reg_expect(RegUcData, 32'h1F_EFFF & (32'h0012_3457 * (e + 1)), 32'hFFFF_FFFF, $sformatf(
               "UC_DATA element %0d", e));
  end

  // Read-only registers refuse writes and keep their value
  foreach (entries[i]) begin
    if (!entries[i].ro) continue;
    regs_refused(entries[i].addr, ~entries[i].reset, {entries[i].name, " write to read-only"});
  end

  // Write-only and write-one registers read as zero
  reg_expect(RegCmd, 32'h0, 32'hFFFF_FFFF, "CMD reads zero");
  reg_expect(RegRepWr, 32'h0, 32'hFFFF_FFFF, "REP_WR reads zero");
  reg_expect(RegFuseCtrl, 32'h0, 32'hFFFF_FFFF, "FUSE_CTRL reads zero");
  reg_expect(RegChainCtrl, 32'h0, 32'hFFFF_FFFF, "CHAIN_CTRL reads zero");
  reg_expect(RegIstCtrl, 32'h0, 32'hFFFF_FFFF, "IST_CTRL reads zero");

  // Write-one-to-clear interrupt causes and the interrupt output
  reg_expect(RegIrqStatus, 32'h8, 32'hF, "IRQ_STATUS.LOADED after power-up");
  tb_check(irq === 1'b0, "irq_o low while IRQ_ENABLE is zero");
  reg_write(RegIrqEnable, 32'h7);
  tb_idle(2);
  tb_check(irq === 1'b0, "irq_o low with LOADED not enabled");
  reg_write(RegIrqEnable, 32'h8);
  tb_idle(2);
  tb_check(irq === 1'b1, "irq_o high with LOADED enabled");
  reg_write(RegIrqStatus, 32'h7);
  reg_expect(RegIrqStatus, 32'h8, 32'hF, "IRQ_STATUS after writing ones to clear causes");
  reg_write(RegIrqStatus, 32'h0);
  reg_expect(RegIrqStatus, 32'h8, 32'hF, "IRQ_STATUS after writing zero");
  reg_write(RegIrqStatus, 32'h8);
  reg_expect(RegIrqStatus, 32'h0, 32'hF, "IRQ_STATUS.LOADED cleared by writing one");
  tb_idle(2);
  tb_check(irq === 1'b0, "irq_o low after the cause is cleared");
  reg_write(RegIrqEnable, 32'h0);

  // Quiesce request follows CTRL.SWQ
  reg_write(RegCtrl, 32'h112);
  tb_idle(2);
  tb_check(quiesce_req === 1'b1, "quiesce_req_o follows CTRL.SWQ set");
  reg_write(RegCtrl, 32'h012);
  tb_idle(2);
  tb_check(quiesce_req === 1'b0, "quiesce_req_o follows CTRL.SWQ clear");
  reg_read(RegStatus, data);
endtask

task automatic regs_pslverr();
  wait_loaded();

  // Addresses outside the map or not word aligned
  for (int i = 0; i < 15; i++) begin
    logic [11:0] addr;
    addr = (i == 0) ? 12'h02C : (i == 1) ? 12'h038 : (i == 2) ? 12'h03C : (i == 3) ? 12'h058 :
           (i == 4) ? 12'h05C : (i == 5) ? 12'h06C : (i == 6) ? 12'h08C : (i == 7) ? 12'h09C :
           (i == 8) ? 12'h0AC : (i == 9) ? 12'h0B8 : (i == 10) ? 12'h0BC : (i == 11) ? 12'h0E4 :
           (i == 12) ? 12'h10C : (i == 13) ? 12'h800 : 12'hFFC;
    regs_read_expect_err(addr, 1'b1, "read outside the map");
    regs_expect_err(addr, 32'h1, 1'b1, "write outside the map");
  end
  for (int i = 0; i < 6; i++) begin
    logic [11:0] addr;
    addr = (i == 0) ? 12'h001 : (i == 1) ? 12'h002 : (i == 2) ? 12'h003 : (i == 3) ? 12'h015 :
           (i == 4) ? 12'h016 : 12'h017;
    regs_read_expect_err(addr, 1'b1, "unaligned read");
    regs_expect_err(addr, 32'h1, 1'b1, "unaligned write");
  end
  reg_expect(RegBudget, 32'h8, 32'hFFFF_FFFF, "BUDGET after unaligned writes");
  reg_expect(RegId, RegsIdValue, 32'hFFFF_FFFF, "ID after refused writes");

  // Strobes
  regs_refused(RegBudget, 32'd12, "BUDGET write with strobe 0xE", 4'hE);
  regs_refused(RegBudget, 32'd12, "BUDGET write with strobe 0x1", 4'h1);
  regs_refused(RegMemEn0, 32'h0, "MEM_EN0 write with strobe 0x0", 4'h0);

  // Refused values
  regs_refused(RegCtrl, 32'h13, "CTRL.MODE 3");
  regs_refused(RegCtrl, 32'h02, "CTRL.PASSES 0");
  regs_refused(RegBudget, 32'd0, "BUDGET 0");
  regs_refused(RegBudget, 32'd49, "BUDGET 49");
  regs_refused(RegBudget, 32'd63, "BUDGET 63");
  for (int a = 5; a < 8; a++) regs_refused(RegAlgo, 32'(a), $sformatf("ALGO.SEL %0d", a));
  regs_refused(RegRunopt, 32'h03, "RUNOPT.BG 0");
  regs_refused(RegMemSel, 32'd48, "MEM_SEL 48");
  regs_refused(RegMemSel, 32'd63, "MEM_SEL 63");

  // Start and stop in one write, start and record access while not open
  quiesce(1'b1);
  regs_refused(RegCmd, 32'h1, "CMD.START with strobe 0x7", 4'h7);
  reg_expect(RegStatus, 32'h0, 32'h1, "no run after a start with a strobe cleared");
  regs_refused(RegCmd, 32'h3, "CMD.START and CMD.STOP together");
  reg_expect(RegStatus, 32'h0, 32'h1, "no run after START and STOP together");
  regs_refused(RegChainCtrl, 32'h3, "CHAIN_CTRL.READ and LOAD together");
  reg_expect(RegChainStatus, 32'h0, 32'h1, "no chain operation after READ and LOAD together");
  regs_refused(RegFusePulse, 32'h0, "FUSE_PULSE 0");
  quiesce(1'b0);
  reg_expect(RegStatus, 32'h0, 32'h1 << StatusOpen, "STATUS.OPEN with the home node released");
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START while not open");
  regs_expect_err(RegRepWr, 32'h0, 1'b1, "REP_WR while not open");
  regs_expect_err(RegRepSel, 32'h0, 1'b1, "REP_SEL while not open");
  reg_expect(RegStatus, 32'h0, 32'h41, "no run and no record after refused commands");

  // Chain commands need the access open, FUSE_PULSE refuses 0, and a program
  // command with no spare to program ends without writing
  regs_expect_err(RegChainCtrl, 32'h1, 1'b1, "CHAIN_CTRL.READ while not open");
  regs_expect_err(RegChainCtrl, 32'h2, 1'b1, "CHAIN_CTRL.LOAD while not open");
  regs_refused(RegFusePulse, 32'h0, "FUSE_PULSE 0");
  regs_expect_err(RegChainData, 32'h0, 1'b1, "CHAIN_DATA write with no load waiting");
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b0, "FUSE_CTRL.PROGRAM with nothing to program");
  begin
    logic        [31:0] status;
    int unsigned        polls;
    polls = 0;
    do begin
      reg_read(RegFuseStatus, status);
      polls++;
    end while (status[0] && polls < 2000);
    tb_check(status[3:0] == 4'h0, $sformatf(
             "FUSE_STATUS 0x%08h after a program command with nothing to program", status));
  end

  reg_expect(RegChainStatus, 32'h0, 32'hFFFF_FFFF, "CHAIN_STATUS after a refused command");

  // Dump commands while not open or out of range
  regs_expect_err(RegDumpCtrl, 32'h0101, 1'b1, "DUMP_CTRL.START while not open");
  regs_expect_err(RegDumpCtrl, 32'h3000, 1'b1, "DUMP_CTRL.INDEX 48");
  reg_expect(RegDumpCtrl, 32'h0, 32'hFFFF_FFFF, "DUMP_CTRL after refused writes");
  reg_expect(RegDumpStatus, 32'h0, 32'hFFFF_FFFF, "DUMP_STATUS after refused writes");

  // Commands while busy
  quiesce(1'b1);
  regs_short_run_setup(AlgoMarchSs);
  regs_expect_err(RegCmd, 32'h1, 1'b0, "CMD.START when open");
  reg_expect(RegStatus, 32'h1, 32'h1, "STATUS.BUSY after start");
  reg_write(RegUcAddr, 32'h3);
  regs_refused(RegUcData, 32'h2234, "UC_DATA write while busy");
  regs_expect_err(RegRepWr, 32'h0, 1'b1, "REP_WR while busy");
  regs_expect_err(RegRepSel, 32'h0, 1'b1, "REP_SEL while busy");
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START while busy");
  regs_expect_err(RegDumpCtrl, 32'h0101, 1'b1, "DUMP_CTRL.START while busy");
  regs_expect_err(RegIstCtrl, 32'h1, 1'b1, "IST_CTRL.START while busy");
  reg_expect(RegIstStatus, 32'h0, 32'h1, "IST_STATUS.BUSY after a refused command");
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b1, "FUSE_CTRL.PROGRAM while busy");
  regs_expect_err(RegChainCtrl, 32'h1, 1'b1, "CHAIN_CTRL.READ while busy");
  run_wait(200_000);
  reg_write(RegUcAddr, 32'h3);
  regs_expect_err(RegUcData, 32'h2234, 1'b0, "UC_DATA write after the run");
  reg_expect(RegUcData, 32'h2234, 32'hFFFF_FFFF, "UC_DATA after the run");
  quiesce(1'b0);
endtask

// Access phase already waiting while the core is in reset, completed in the
// first cycle after the synchronized release
task automatic regs_first_access();
  logic [31:0] data;
  bit          err;
  bit          first_open;

  wait_loaded();
  reg_write(RegBudget, 32'd5);
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  tb_idle(6);
  tb_check(pready === 1'b0, "pready_o low in reset");

  fork
    begin
      tb_idle(3);
      @(negedge clk);
      #0.3;
      rst_n = 1'b1;
    end
    apb_read(RegBudget, data, err);
    begin
      @(posedge rst_n);
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      first_open = psel && penable;
    end
  join
  tb_check(first_open, "the read was not in its access phase when pready_o rose");
  tb_check(!err && data == 32'd8, $sformatf(
           "first read after reset: BUDGET 0x%08h err %0d, expected reset value 8", data, err));

  // First write after a second reset
  tb_reset(5);
  apb_write(RegRetention, 32'h00AB_CDEF, err);
  tb_check(!err, "first write after reset got PSLVERR");
  reg_expect(RegRetention, 32'h00AB_CDEF, 32'hFFFF_FFFF, "first write after reset");
  reg_expect(RegId, RegsIdValue, 32'hFFFF_FFFF, "ID after the first write");
  wait_loaded();
endtask

// Reset asserted while the APB master keeps writing
task automatic regs_reset_traffic();
  logic            [31:0] last_value;
  longint unsigned        last_done;
  longint unsigned reset_cycle, release_cycle;
  bit          stop_traffic;
  logic [31:0] data;

  wait_loaded();
  stop_traffic = 1'b0;
  last_value   = 32'h1000;
  last_done    = 0;
  fork
    begin
      int unsigned n;
      n = 0;
      while (!stop_traffic) begin
        bit          err;
        logic [31:0] value;
        value = 32'h0010_0000 + n;
        apb_write(RegRetention, value, err);
        if (!err) begin
          last_value = value;
          last_done  = cycle;
        end
        apb_read(RegBudget, data, err);
        n++;
      end
    end
    begin
      tb_idle(57);
      #0.3;
      rst_n       = 1'b0;
      reset_cycle = cycle;
      #0.1;
      tb_check(pready === 1'b0, "pready_o low at once when reset is asserted");
      tb_idle(10);
      @(negedge clk);
      #0.3;
      rst_n         = 1'b1;
      release_cycle = cycle;
      tb_idle(20);
      stop_traffic = 1'b1;
    end
  join

  // A write that completed before the reset is lost, one that completed after it holds
  if (last_done > release_cycle)
    reg_expect(RegRetention, last_value, 32'hFFFF_FFFF, "RETENTION written after reset");
  else reg_expect(RegRetention, 32'h1000, 32'hFFFF_FFFF, "RETENTION reset under traffic");
  tb_check(last_done > release_cycle, "no write completed after the release");
  reg_expect(RegBudget, 32'h8, 32'hFFFF_FFFF, "BUDGET after reset under traffic");
  reg_expect(RegStatus, 32'h0, 32'h1, "STATUS.BUSY after reset");
  wait_loaded();
  reg_expect(RegStatus, 32'h6, 32'hFF, "STATUS after reset and power-up");
endtask

task automatic regs_start_gate();
  logic [31:0] data;
  bit          err;

  // Right after reset the broadcast is not done
  tb_check(repair_loaded === 1'b0, "repair_loaded_o low right after reset");
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START before the power-up broadcast");
  regs_expect_err(RegRepWr, 32'h0, 1'b1, "REP_WR before the power-up broadcast");
  reg_read(RegStatus, data);
  tb_check(data[StatusBusy] == 0 && data[StatusLoaded] == 0 && data[StatusOpen] == 0, $sformatf(
           "STATUS 0x%02h before the broadcast, BUSY, LOADED and OPEN expected low", data[7:0]));

  // Accepted once loaded, before the home node uses the memories the access
  // is open only while ready_o is low, so quiesce first
  wait_loaded();
  reg_read(RegStatus, data);
  tb_check(data[StatusLoaded] == 1, "STATUS.LOADED after repair_loaded_o");
  quiesce(1'b1);
  reg_expect(RegStatus, 32'h1 << StatusOpen, 32'h1 << StatusOpen, "STATUS.OPEN once quiesced");
  regs_short_run_setup(AlgoMarchCm);
  apb_write(RegCmd, 32'h1, err);
  tb_check(!err, "CMD.START after the power-up broadcast refused");
  reg_expect(RegStatus, 32'h1, 32'h21, "STATUS.BUSY set and OPEN low after start");
  run_wait(200_000);
  begin
    logic [NumMems-1:0] done, fail;
    run_summary(done, fail);
    tb_check(done == NumMems'(48'hF) << FirstTrkMem, $sformatf(
             "DONE 0x%012h after the run of group 10", done));
  end
  quiesce(1'b0);
endtask

task automatic regs_start_busy();
  logic [NumMems-1:0] done, fail;
  logic          [31:0] data;
  abr_mem_info_t        info;

  wait_loaded();
  quiesce(1'b1);
  regs_short_run_setup(AlgoMarchSs);
  reg_write(RegCmd, 32'h1);
  tb_idle(100);
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START while busy");
  reg_write(RegAlgo, 32'h2);
  reg_write(RegBudget, 32'h3);
  reg_expect(RegStatus, 32'h1, 32'h21, "run goes on after a refused start");
  run_wait(200_000);
  run_summary(done, fail);
  tb_check(done == NumMems'(48'hF) << FirstTrkMem, $sformatf("DONE 0x%012h after the run", done));
  tb_check(fail == '0, $sformatf("FAIL 0x%012h after a fault-free run", fail));
  for (int m = FirstTrkMem; m < FirstTrkMem + 4; m++) begin
    mem_status(m, info);
    tb_check(info.state == StPass, $sformatf("memory %0d state %0d, expected pass", m, info.state));
  end
  mem_status(0, info);
  tb_check(info.state == StNotRun, $sformatf("memory 0 state %0d, expected not run", info.state));
  reg_expect(RegStatus, 32'h0, 32'h81, "STATUS.BUSY and STOPPED after a normal end");

  // Stop in mid-run ends at an element boundary and leaves the group not run
  reg_write(RegAlgo, 32'h1);
  reg_write(RegBudget, 32'h8);
  reg_write(RegCmd, 32'h1);
  tb_idle(300);
  reg_write(RegCmd, 32'h2);
  run_wait(200_000);
  reg_read(RegStatus, data);
  tb_check(data[StatusStopped] == 1, "STATUS.STOPPED after CMD.STOP");
  run_summary(done, fail);
  tb_check(done == '0, $sformatf("DONE 0x%012h after a stopped run, expected none", done));
  mem_status(FirstTrkMem, info);
  tb_check(info.state == StNotRun, $sformatf(
           "memory %0d state %0d after stop, expected not run", FirstTrkMem, info.state));
  quiesce(1'b0);
endtask

task automatic regs_stop_idle();
  logic [NumMems-1:0] done, fail;
  bit err;

  wait_loaded();
  reg_write(RegIrqStatus, 32'hF);
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP while idle got PSLVERR");
  tb_idle(50);
  reg_expect(RegStatus, 32'h0, 32'h81, "STATUS.BUSY and STOPPED after STOP while idle");
  reg_expect(RegIrqStatus, 32'h0, 32'hF, "IRQ_STATUS after STOP while idle");

  // A later run is not cut short by the ignored stop
  quiesce(1'b1);
  regs_short_run_setup(AlgoMarchCm);
  reg_write(RegCmd, 32'h1);
  run_wait(200_000);
  reg_expect(RegStatus, 32'h0, 32'h81, "STATUS.STOPPED after a run that followed an idle STOP");
  run_summary(done, fail);
  tb_check(done == NumMems'(48'hF) << FirstTrkMem, $sformatf("DONE 0x%012h", done));
  quiesce(1'b0);
endtask

task automatic regs_quiesce();
  bit          err;
  logic [31:0] data;

  wait_loaded();
  regs_short_run_setup(AlgoMarchCm);
  fn_enable = 1'b1;
  tb_idle(200);

  // Released home node without quiesce
  reg_read(RegStatus, data);
  tb_check(data[StatusReady] == 1 && data[StatusOpen] == 0, $sformatf(
           "STATUS 0x%02h with the home node released, READY and not OPEN", data[7:0]));
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START with the home node released, no quiesce");

  // Request held without an acknowledge
  hn_ack_enable = 1'b0;
  reg_write(RegCtrl, 32'h112);
  tb_idle(50);
  tb_check(quiesce_req === 1'b1, "quiesce_req_o after CTRL.SWQ");
  reg_read(RegStatus, data);
  tb_check(data[StatusQreq] == 1 && data[StatusQack] == 0 && data[StatusOpen] == 0, $sformatf(
           "STATUS 0x%02h while quiesce is requested and not acknowledged", data[7:0]));
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START before the quiesce acknowledge");
  reg_expect(RegStatus, 32'h0, 32'h1, "no run after the refused start");

  // Acknowledge opens the access
  hn_ack_enable = 1'b1;
  tb_idle(20);
  reg_read(RegStatus, data);
  tb_check(data[StatusQack] == 1 && data[StatusOpen] == 1, $sformatf(
           "STATUS 0x%02h after the acknowledge, QACK and OPEN expected", data[7:0]));
  apb_write(RegCmd, 32'h1, err);
  tb_check(!err, "CMD.START after the quiesce acknowledge refused");
  run_wait(200_000);
  fn_forget(NumMems'(48'hF) << FirstTrkMem);

  // Release and traffic again
  reg_write(RegCtrl, 32'h012);
  tb_idle(20);
  tb_check(quiesce_req === 1'b0 && quiesce_ack === 1'b0, "quiesce released");
  fn_clear_stats();
  tb_idle(400);
  tb_check(fn_min_checked('1) > 0, "functional traffic after release");
  fn_enable = 1'b0;
endtask

// Refusals of the commands that are not start: before the power-up broadcast,
// while the fuse controller programs, during a chain readout and in a run, the
// in-system start against a home node that still acknowledges, and the rules
// of FUSE_STATUS.REFUSED. Every access is repeated with PPROT values, which
// the register block ignores.
task automatic regs_refusals();
  logic        [31:0] data;
  bit                 err;
  tap_answer_t        answer;

  // Before the power-up broadcast
  tb_check(repair_loaded === 1'b0, "repair_loaded_o high right after reset");
  regs_expect_err(RegIstCtrl, 32'h1, 1'b1, "IST_CTRL.START before the broadcast");
  regs_expect_err(RegDumpCtrl, 32'h0201, 1'b1, "DUMP_CTRL.START before the broadcast");
  regs_expect_err(RegChainCtrl, 32'h2, 1'b1, "CHAIN_CTRL.LOAD before the broadcast");
  regs_expect_err(RegRepSel, 32'h0, 1'b1, "REP_SEL before the broadcast");
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b1, "FUSE_CTRL.PROGRAM before the broadcast");
  tb_check(repair_loaded === 1'b0, "test too late, the broadcast was already done");
  reg_expect(RegFuseStatus, 32'h1 << 4, 32'h1 << 4, "FUSE_STATUS.REFUSED in the broadcast");
  reg_expect(RegIstStatus, 32'h0, 32'hFFFF_FFFF, "IST_STATUS after a refused start");
  reg_expect(RegDumpStatus, 32'h0, 32'hFFFF_FFFF, "DUMP_STATUS after a refused start");
  wait_loaded();
  reg_expect(RegChainStatus, 32'h0, 32'hFFFF_FFFF, "CHAIN_STATUS after a refused load");

  // FUSE_STATUS.REFUSED follows only FUSE_CTRL writes with PROGRAM set
  regs_expect_err(RegFuseCtrl, 32'h0, 1'b0, "FUSE_CTRL write with PROGRAM clear");
  regs_expect_err(RegFuseCtrl + 12'h1, 32'h1, 1'b1, "unaligned FUSE_CTRL write");
  regs_read_expect_err(RegFuseCtrl, 1'b0, "FUSE_CTRL read");
  reg_expect(RegFuseStatus, 32'h1 << 4, 32'h1F, "FUSE_STATUS.REFUSED kept by other accesses");
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b0, "FUSE_CTRL.PROGRAM with nothing to program");
  reg_expect(RegFuseStatus, 32'h0, 32'h1 << 4, "FUSE_STATUS.REFUSED after an accepted command");
  do reg_read(RegFuseStatus, data); while (data[0]);
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b1, "FUSE_CTRL.PROGRAM with strobe 0xD", 4'hD);
  reg_expect(RegFuseStatus, 32'h1 << 4, 32'h1F, "FUSE_STATUS.REFUSED after a cleared strobe");
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b0, "FUSE_CTRL.PROGRAM accepted again");
  do reg_read(RegFuseStatus, data); while (data[0]);
  tb_check(data[4:0] == 5'h0, $sformatf("FUSE_STATUS 0x%08h after an accepted command", data));

  // In-system start while the home node still acknowledges with SWQ low
  force quiesce_ack = 1'b1;
  tb_idle(4);
  reg_expect(RegStatus, 32'h1 << StatusQack, 32'h1 << StatusQack, "STATUS.QACK held");
  regs_expect_err(RegIstCtrl, 32'h0, 1'b0, "IST_CTRL write with START clear");
  regs_expect_err(RegIstCtrl, 32'h1, 1'b1, "IST_CTRL.START with QACK high and SWQ low");
  tb_idle(4);
  reg_expect(RegIstStatus, 32'h0, 32'h1, "IST_STATUS.BUSY after a refused start");
  reg_expect(RegStatus, 32'h0, 32'h9, "STATUS.BUSY and QREQ after a refused start");
  tb_check(quiesce_req === 1'b0, "quiesce_req_o after a refused in-system start");
  release quiesce_ack;
  tb_idle(4);

  // While the fuse controller programs a spare enabled over REP_WR
  quiesce(1'b1);
  reg_write(RegRepWr, 32'(repair_rec(RepLocRow, 45, 1, 0, 33)));
  do reg_read(RegRepStatus, data); while (data[0]);
  tb_check(!data[1], "REP_WR of a free spare refused");
  fuse_prog_allowed = 1'b1;
  regs_expect_err(RegFuseCtrl, 32'h1, 1'b0, "FUSE_CTRL.PROGRAM with a spare to program");
  reg_expect(RegFuseStatus, 32'h1, 32'h1, "FUSE_STATUS.BUSY while programming");
  regs_expect_err(RegIstCtrl, 32'h1, 1'b1, "IST_CTRL.START while programming");
  regs_expect_err(RegDumpCtrl, 32'h0101, 1'b1, "DUMP_CTRL.START while programming");
  regs_expect_err(RegChainCtrl, 32'h2, 1'b1, "CHAIN_CTRL.LOAD while programming");
  regs_expect_err(RegRepSel, 32'h0, 1'b1, "REP_SEL while programming");
  regs_expect_err(RegCmd, 32'h1, 1'b1, "CMD.START while programming");
  tap_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, "FUSE_CTRL.PROGRAM over the TAP while programming accepted");
  reg_expect(RegFuseStatus, 32'h11, 32'h11, "FUSE_STATUS after a TAP command refused");
  reg_expect(RegStatus, 32'h0, 32'h1 | 32'h1 << StatusOpen,
             "STATUS.BUSY and OPEN while programming");
  do begin
    tb_idle(200);
    reg_read(RegFuseStatus, data);
  end while (data[0]);
  fuse_prog_allowed = 1'b0;
  tb_check(data[4:1] == 4'h1 << 3, $sformatf("FUSE_STATUS 0x%08h after programming", data));

  // During a chain readout
  apb_write(RegChainCtrl, 32'h1, err);
  tb_check(!err, "CHAIN_CTRL.READ refused with the access open");
  regs_expect_err(RegIstCtrl, 32'h1, 1'b1, "IST_CTRL.START during a readout");
  regs_expect_err(RegDumpCtrl, 32'h0101, 1'b1, "DUMP_CTRL.START during a readout");
  regs_expect_err(RegChainCtrl, 32'h1, 1'b1, "CHAIN_CTRL.READ during a readout");
  regs_expect_err(RegRepWr, 32'h0, 1'b1, "REP_WR during a readout");
  regs_expect_err(RegChainData, 32'h0, 1'b1, "CHAIN_DATA write during a readout");
  chain_drain("regs refusals");

  // In a run: DUMP_CTRL refuses a new INDEX, with START clear too
  reg_write(RegDumpCtrl, 32'h0500);
  regs_short_run_setup(AlgoMarchCm);
  reg_write(RegCmd, 32'h1);
  reg_expect(RegStatus, 32'h1, 32'h1, "STATUS.BUSY in the run");
  regs_refused(RegDumpCtrl, 32'h0700, "DUMP_CTRL.INDEX while busy");
  regs_expect_err(RegIstCtrl, 32'h1, 1'b1, "IST_CTRL.START while busy");
  regs_expect_err(RegChainCtrl, 32'h2, 1'b1, "CHAIN_CTRL.LOAD while busy");
  regs_expect_err(RegRepSel, 32'h0, 1'b1, "REP_SEL while busy");
  run_wait(200_000);
  reg_expect(RegDumpCtrl, 32'h0500, 32'hFFFF_FFFF, "DUMP_CTRL.INDEX after the run");
  fn_forget(NumMems'(48'hF) << FirstTrkMem);

  // PPROT is ignored
  for (int prot = 0; prot < 8; prot++) begin
    pprot = 3'(prot);
    reg_write(RegRetention, 32'h0040_0000 + 32'(prot));
    reg_expect(RegRetention, 32'h0040_0000 + 32'(prot), 32'hFFFF_FFFF, $sformatf(
               "RETENTION written with PPROT %0d", prot));
    regs_read_expect_err(12'h0E4, 1'b1, $sformatf("read outside the map with PPROT %0d", prot));
    regs_refused(RegBudget, 32'd0, $sformatf("BUDGET 0 with PPROT %0d", prot));
    regs_refused(RegId, 32'h0, $sformatf("ID write with PPROT %0d", prot));
  end
  pprot = '0;
  reg_write(RegRetention, 32'h1000);
  quiesce(1'b0);
endtask

// March C- written into the programmed area and run on tracker group 10 with
// a stuck cell in memory 41, while UC_ADDR moves and UC_DATA is read over APB
// and the TAP. Every read returns the element at UC_ADDR, writes of UC_DATA
// are refused, and the run ends as the program says: memory 41 fails, the
// others pass.
task automatic regs_ucode_during_run();
  logic [20:0] elements[6] = '{
      21'h022002,
      21'h00400C,
      21'h004009,
      21'h01400C,
      21'h014009,
      21'h122000
  };
  logic [NumMems-1:0] done, fail;
  abr_mem_info_t        info;
  logic          [31:0] data;
  bit                   err;
  int unsigned          reads;

  wait_loaded();
  for (int e = 0; e < UcodeProgDepth; e++) begin
    reg_write(RegUcAddr, 32'(e));
    reg_write(RegUcData, e < 6 ? 32'(elements[e]) : 32'(21'h0F_E000 | e));
  end
  if (tb_dpi_fault_stuck(41, 10, 2, 5, 0) != 0) tb_error("fault injection in memory 41 refused");
  quiesce(1'b1);
  run_setup(ModeTest, 1, 8, AlgoProgram, NumMems'(48'hF) << FirstTrkMem, 32'h30);
  reg_write(RegIrqStatus, 32'hF);
  reg_write(RegCmd, 32'h1);

  reads = 0;
  forever begin
    logic        [31:0] status;
    int unsigned        e;
    e = reads % UcodeProgDepth;
    reg_write(RegUcAddr, 32'(e));
    reg_read(RegUcData, data);
    tb_check(data == (e < 6 ? 32'(elements[e]) : 32'(21'h0F_E000 | e)), $sformatf(
             "UC_DATA element %0d read 0x%06h during the run", e, data));
    if (reads % 5 == 0) begin
      apb_write(RegUcData, 32'h0, err);
      tb_check(err, "UC_DATA write accepted during the run");
    end
    if (reads % 11 == 3) begin
      tap_write(RegUcAddr, 32'((e + 3) % UcodeProgDepth), err);
      tb_check(!err, "UC_ADDR write over the TAP refused");
      tap_read(RegUcData, data, err);
      tb_check(
          !err && data == ((e + 3) % UcodeProgDepth < 6 ? 32'(elements[(e+3)%UcodeProgDepth]) :
                                32'(21'h0F_E000 | ((e + 3) % UcodeProgDepth))),
          $sformatf("UC_DATA over the TAP read 0x%06h during the run", data));
    end
    reads++;
    reg_read(RegIrqStatus, status);
    if (status[IrqDone] || reads > 20000) break;
  end
  tb_check(reads > 20, $sformatf("only %0d UC_DATA reads during the run", reads));
  reg_write(RegIrqStatus, 32'h1);
  run_summary(done, fail);
  tb_check(done == NumMems'(48'hF) << FirstTrkMem, $sformatf("DONE 0x%012h after the run", done));
  tb_check(fail == NumMems'(1) << 41, $sformatf("FAIL 0x%012h, memory 41 only expected", fail));
  for (int m = FirstTrkMem; m < FirstTrkMem + 4; m++) begin
    mem_status(m, info);
    tb_check(info.state == (m == 41 ? StFail : StPass), $sformatf(
             "memory %0d state %0d after the programmed run", m, info.state));
  end

  // The store kept every element
  for (int e = 0; e < UcodeProgDepth; e++) begin
    reg_write(RegUcAddr, 32'(e));
    reg_expect(RegUcData, e < 6 ? 32'(elements[e]) : 32'(21'h0F_E000 | e), 32'hFFFF_FFFF, $sformatf(
               "UC_DATA element %0d after the run", e));
  end

  // The same program with a pause before its first element, in repair mode:
  // the stuck cell is repaired and the retest passes
  reg_write(RegUcAddr, 32'h0);
  reg_write(RegUcData, 32'(elements[0]) | 32'h8_0000);
  reg_write(RegRetention, 32'd50);
  run_setup(ModeRepair, 1, 8, AlgoProgram, NumMems'(48'hF) << FirstTrkMem, 32'h30);
  reg_write(RegCmd, 32'h1);
  run_wait(500_000);
  run_summary(done, fail);
  tb_check(done == NumMems'(48'hF) << FirstTrkMem && fail == '0, $sformatf(
           "DONE 0x%012h FAIL 0x%012h after the repair run", done, fail));
  for (int m = FirstTrkMem; m < FirstTrkMem + 4; m++) begin
    mem_status(m, info);
    tb_check(info.state == (m == 41 ? StRepaired : StPass), $sformatf(
             "memory %0d state %0d after the repair run with a paused first element", m, info.state
             ));
  end
  reg_write(RegRetention, 32'h1000);
  tb_dpi_fault_clear(41);
  fn_forget(NumMems'(48'hF) << FirstTrkMem);
  quiesce(1'b0);
endtask

// DISPATCH
task automatic regs_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "regs_reset_values":     regs_reset_values();
    "regs_access":           regs_access();
    "regs_pslverr":          regs_pslverr();
    "regs_first_access":     regs_first_access();
    "regs_reset_traffic":    regs_reset_traffic();
    "regs_start_gate":       regs_start_gate();
    "regs_start_busy":       regs_start_busy();
    "regs_stop_idle":        regs_stop_idle();
    "regs_quiesce":          regs_quiesce();
    "regs_refusals":         regs_refusals();
    "regs_ucode_during_run": regs_ucode_during_run();
    default:                 found = 1'b0;
  endcase
endtask
