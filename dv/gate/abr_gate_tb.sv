// Gate-level test of the synthesized abr_top from unknown state, in Icarus Verilog.
`include "abr_gate_regs.svh"

module abr_gate_tb #(
    parameter FuseHex   = "fuse.hex",
    parameter ExpectHex = "expect.hex",
    parameter RepairHex = "repair.hex",
    parameter EccHex    = "ecc.hex",
    parameter VminHex   = "vmin.hex",
    parameter RomHex    = "rom.hex",
    parameter RomcamHex = "romcam.hex",
    parameter MaxCycles = 200000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int NumTag = 32;
  localparam int NumDbuf = 8;
  localparam int NumTrk = 8;
  localparam int FirstDbuf = 32;
  localparam int FirstTrk = 40;
  localparam int TagBits = 80;
  localparam int DbufBits = 144;
  localparam int TrkBits = 96;
  localparam int TagAddrW = 11;
  localparam int DbufAddrW = 9;
  localparam int TrkAddrW = 8;
  localparam int NumRom = 2;
  localparam int NumCam = 4;
  localparam int RomBits = 64;
  localparam int RomAddrW = 10;
  localparam int CamBits = 48;
  localparam int CamEntryW = 6;
  localparam int CamEntries = 64;
  localparam int FuseWords = 128;
  localparam int MaxQueries = 32;  // room in the expectation file
  localparam int PowerupLimit = 8000;
  localparam int AnalysisLimit = 2000;
  localparam int RunTimeout = 40000;
  localparam int BusyReadDelay = 100;  // cycles from a start into the first element
  localparam int IdCode = 32'h0AB1_5001;
  localparam int ChainWords = 60;
  localparam int ChainPolls = 64;  // CHAIN_STATUS reads for one word
  localparam int ProgramPolls = 2000;  // FUSE_STATUS reads for one programming
  localparam int FusePulse = 4;  // program strobe width of the test
  localparam int ResetCycles = 8;

  // REPAIR FILE
  // Word offsets in the file that the C model writes for the bench's repair
  localparam int RepFault = 0;
  localparam int RepChain = 3;
  localparam int RepMask = RepChain + ChainWords;
  localparam int RepProgStatus = RepMask + ChainWords;
  localparam int RepPulses = RepProgStatus + 1;
  localparam int RepRecords = RepProgStatus + 2;
  localparam int RepStart = RepProgStatus + 3;
  localparam int RepLen = RepProgStatus + 4;
  localparam int RepStore = RepProgStatus + 5;
  localparam int RepWalkStatus = RepStore + FuseWords;
  localparam int RepNumQueries = RepWalkStatus + 1;
  localparam int RepQueries = RepWalkStatus + 2;
  localparam int RepQueryWords = 7;
  localparam int RepWords = RepQueries + RepQueryWords * MaxQueries;

  // Spare states of the repair file, per query
  localparam int AfterRepair = 0;
  localparam int AfterProgram = 1;
  localparam int AfterPowerup = 2;

  // REGACC request and answer
  localparam int RegaccBits = 45;
  localparam logic [3:0] RegaccIr = 4'b0010;

  // Memory states of MEM_STATUS
  localparam int StateNotRun = 0;
  localparam int StatePass = 1;
  localparam int StateRepaired = 2;

  // Repair record kinds
  localparam int KindLocRow = 0;
  localparam int KindLocCol = 1;

  // TEST MEMORIES
  // Trackers 40 to 43 form test group 10. The fault goes into tracker 42.
  localparam logic [31:0] GroupEn1 = 32'h0000_0F00;
  localparam logic [31:0] FaultEn1 = 32'h0000_0400;
  localparam int FaultMem = 42;
  localparam int FaultRow = 21;
  localparam int FaultCol = 2;
  localparam int FaultBit = 50;
  localparam int ProbeBit = 51;

  // RUN-TIME REPAIR
  // The home node's ECC corrects a stuck-at-1 cell of tracker 40 and reports
  // it. The other row's word moves only when a column takes the cell.
  localparam int CellMem = 40;
  localparam int CellRow = 37;
  localparam int CellCol = 3;
  localparam int CellBit = 61;
  localparam int CellProbeBit = 62;
  localparam int OtherRow = 12;
  localparam int CellGroupBase = CellMem / 4 * 4;
  localparam int RepairStartLimit = 200;  // cycles from AUTO to the quiesce request
  localparam int RepairTimeout = 20000;

  // ECC FILE
  // Word offsets in the file that the C model writes for the run-time repair
  localparam int EccCell = 0;
  localparam int EccThreshold = 3;
  localparam int EccRecords = 4;
  localparam int EccCounting = 5;
  localparam int EccConfirmed = 10;
  localparam int EccCauses = 15;
  localparam int EccBusyStatus = 16;
  localparam int EccBusyRecord = 18;
  localparam int EccMinSpares = 21;
  localparam int EccNumOutcomes = 22;
  localparam int EccOutcomes = 23;
  localparam int MaxOutcomes = 4;
  localparam int OutcomeWords = 53;
  localparam int EccWords = EccOutcomes + OutcomeWords * MaxOutcomes;

  // Word offsets inside one outcome
  localparam int OutQueries = 0;
  localparam int OutEntries = 12;
  localparam int OutCounts = 28;  // ECC_COUNT0, ECC_COUNT1, ECC_STATUS, causes
  localparam int OutMemSpares = 32;
  localparam int OutScrub = 36;
  localparam int OutReleased = 37;
  localparam int NumEntries = 8;
  localparam logic [31:0] IrqAll = 32'h1FF;

  // VMIN FILE
  // Word offsets in the file that the C model writes for the sweep
  localparam int VminMemEn = 0;
  localparam int VminCtrl = 2;
  localparam int VminAlgo = 3;
  localparam int VminRunopt = 4;
  localparam int VminNumWeak = 5;
  localparam int VminWeak = 6;
  localparam int WeakWords = 6;
  localparam int MaxWeak = 2;
  localparam int VminNumLevels = VminWeak + WeakWords * MaxWeak;
  localparam int VminLevels = VminNumLevels + 1;
  localparam int MaxLevels = 8;
  localparam int VminStatus = VminLevels + MaxLevels;
  localparam int VminSummary = VminStatus + 1;  // DONE0, DONE1, FAIL0, FAIL1
  localparam int VminNumMems = VminSummary + 4;
  localparam int VminMems = VminNumMems + 1;
  localparam int MaxVminMems = 4;
  localparam int VminWords = VminMems + 3 * MaxVminMems;
  localparam int SweepTimeout = 20000;
  localparam int VminSettings = `ABR_VMIN_CTRL_FIRST_MASK | `ABR_VMIN_CTRL_LAST_MASK |
      `ABR_VMIN_CTRL_STEP_MASK | `ABR_VMIN_CTRL_TIMEOUT_MASK;

  // SUPPLY REGULATOR
  localparam int SettleCycles = 24;
  localparam int ReturnCycles = 12;  // inside the 16-cycle response bound
  localparam int LevelNominal = 64;  // above every level code
  localparam int NominalWait = 19;
  localparam int RegNominal = 0;
  localparam int RegSettle = 1;
  localparam int RegHeld = 2;
  localparam int RegReturn = 3;

  // ROM AND CAM FILE
  // Word offsets in the file that the C model writes for group 12
  localparam int RomWords = 1024;
  localparam int RcRomFault = 0;
  localparam int RcCamFault = 3;
  localparam int RcNumReads = 8;
  localparam int RcReads = 9;
  localparam int RcReadWords = 4;
  localparam int RcMaxReads = 8;
  localparam int RcRomRun = RcReads + RcReadWords * RcMaxReads;
  localparam int RcRunWords = 6;  // RC_EN, RC_STATUS, RC_FIRST, RC_COUNT, RC_SIG0, RC_SIG1
  localparam int RcCamRun = RcRomRun + RcRunWords;
  localparam int RcMatches = RcCamRun + RcRunWords;
  localparam int RcWords = RcMatches + 2 * NumCam;

  // Fault kinds of the C model and of the CAM macro model's hook
  localparam int ModelCamCell = 4;
  localparam int ModelCamMatch = 5;
  localparam int ModelCamMismatch = 6;
  localparam int ModelCamLine0 = 7;
  localparam int ModelCamLine1 = 8;
  localparam int ModelCamValid = 10;
  localparam int HookCell = 1;
  localparam int HookCompare = 2;
  localparam int HookLine = 3;
  localparam int CamValidBit = 48;

  // PORTS
  // No port or bench variable that reaches the design has an initial value.
  logic                         clk_i;
  logic                         rst_ni;
  logic                         psel_i;
  logic                         penable_i;
  logic                         pwrite_i;
  logic [                 11:0] paddr_i;
  logic [                 31:0] pwdata_i;
  logic [                  3:0] pstrb_i;
  logic [                  2:0] pprot_i;
  wire                          pready_o;
  wire  [                 31:0] prdata_o;
  wire                          pslverr_o;
  logic                         tck_i;
  logic                         trst_ni;
  logic                         tms_i;
  logic                         tdi_i;
  wire                          tdo_o;
  wire                          tdo_en_o;
  wire  [                  6:0] fuse_addr_o;
  wire                          fuse_rd_o;
  wire                          fuse_prog_o;
  wire  [                 31:0] fuse_wdata_o;
  logic [                 31:0] fuse_rdata_i;
  wire                          quiesce_req_o;
  logic                         quiesce_ack_i;
  logic                         selftest_strap_i;
  wire                          ready_o;
  wire                          repair_loaded_o;
  wire                          irq_o;
  logic                         ecc_valid_i;
  wire                          ecc_ready_o;
  logic [                  5:0] ecc_mem_i;
  logic [                 10:0] ecc_addr_i;
  logic [                  7:0] ecc_bit_i;
  logic                         ecc_uncorr_i;
  logic [           NumRom-1:0] rom_en_i;
  logic [  NumRom*RomAddrW-1:0] rom_addr_i;
  wire  [   NumRom*RomBits-1:0] rom_rdata_o;
  logic [           NumCam-1:0] cam_we_i;
  logic [ NumCam*CamEntryW-1:0] cam_wentry_i;
  logic [   NumCam*CamBits-1:0] cam_wdata_i;
  logic [           NumCam-1:0] cam_wvalid_i;
  logic [           NumCam-1:0] cam_search_i;
  logic [   NumCam*CamBits-1:0] cam_key_i;
  wire  [NumCam*CamEntries-1:0] cam_match_o;

  wire                          supply_req_o;
  wire  [                  5:0] supply_level_o;
  logic                         supply_ack_i;
  logic [           NumTag-1:0] tag_en_i;
  logic [           NumTag-1:0] tag_we_i;
  logic [  NumTag*TagAddrW-1:0] tag_addr_i;
  logic [   NumTag*TagBits-1:0] tag_wdata_i;
  wire  [   NumTag*TagBits-1:0] tag_rdata_o;
  logic [          NumDbuf-1:0] dbuf_en_i;
  logic [          NumDbuf-1:0] dbuf_we_i;
  logic [NumDbuf*DbufAddrW-1:0] dbuf_addr_i;
  logic [ NumDbuf*DbufBits-1:0] dbuf_wdata_i;
  wire  [ NumDbuf*DbufBits-1:0] dbuf_rdata_o;
  logic [           NumTrk-1:0] trk_en_i;
  logic [           NumTrk-1:0] trk_we_i;
  logic [  NumTrk*TrkAddrW-1:0] trk_addr_i;
  logic [   NumTrk*TrkBits-1:0] trk_wdata_i;
  wire  [   NumTrk*TrkBits-1:0] trk_rdata_o;

  abr_top dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .tck_i           (tck_i),
      .trst_ni         (trst_ni),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tdo_en_o        (tdo_en_o),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_rd_o       (fuse_rd_o),
      .fuse_prog_o     (fuse_prog_o),
      .fuse_wdata_o    (fuse_wdata_o),
      .fuse_rdata_i    (fuse_rdata_i),
      .quiesce_req_o   (quiesce_req_o),
      .quiesce_ack_i   (quiesce_ack_i),
      .selftest_strap_i(selftest_strap_i),
      .ready_o         (ready_o),
      .repair_loaded_o (repair_loaded_o),
      .irq_o           (irq_o),
      .ecc_valid_i     (ecc_valid_i),
      .ecc_ready_o     (ecc_ready_o),
      .ecc_mem_i       (ecc_mem_i),
      .ecc_addr_i      (ecc_addr_i),
      .ecc_bit_i       (ecc_bit_i),
      .ecc_uncorr_i    (ecc_uncorr_i),
      .rom_en_i        (rom_en_i),
      .rom_addr_i      (rom_addr_i),
      .rom_rdata_o     (rom_rdata_o),
      .cam_we_i        (cam_we_i),
      .cam_wentry_i    (cam_wentry_i),
      .cam_wdata_i     (cam_wdata_i),
      .cam_wvalid_i    (cam_wvalid_i),
      .cam_search_i    (cam_search_i),
      .cam_key_i       (cam_key_i),
      .cam_match_o     (cam_match_o),
      .supply_req_o    (supply_req_o),
      .supply_level_o  (supply_level_o),
      .supply_ack_i    (supply_ack_i),
      .tag_en_i        (tag_en_i),
      .tag_we_i        (tag_we_i),
      .tag_addr_i      (tag_addr_i),
      .tag_wdata_i     (tag_wdata_i),
      .tag_rdata_o     (tag_rdata_o),
      .dbuf_en_i       (dbuf_en_i),
      .dbuf_we_i       (dbuf_we_i),
      .dbuf_addr_i     (dbuf_addr_i),
      .dbuf_wdata_i    (dbuf_wdata_i),
      .dbuf_rdata_o    (dbuf_rdata_o),
      .trk_en_i        (trk_en_i),
      .trk_we_i        (trk_we_i),
      .trk_addr_i      (trk_addr_i),
      .trk_wdata_i     (trk_wdata_i),
      .trk_rdata_o     (trk_rdata_o)
  );

  // C MODEL EXPECTATIONS
  logic [31:0] repair_words[  RepWords];
  logic [31:0] ecc_words   [  EccWords];
  logic [31:0] vmin_words  [ VminWords];
  logic [31:0] romcam_words[   RcWords];
  logic [63:0] rom_image   [2*RomWords];

  // CHECK TALLY
  int          passed;
  int          failed;
  int          cycle;

  task automatic check(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
    $fflush();
  endtask

  task automatic note(input string text);
    $display("gate: %s", text);
    $fflush();
  endtask

  task automatic finish_run;
    note($sformatf("%0d cycles, %0t", cycle, $time));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gate: %0d checks failed", failed);
    $finish;
  endtask

  // CLOCKS
  // Every input, the clocks included, is unknown for the first nanoseconds.
  // Inputs change 0.5 ns after a core clock edge, and outputs are read at the
  // falling edge, so no read races an edge.

  initial begin
    #4;
    clk_i = 1'b0;
    forever #1.25 clk_i = ~clk_i;
  end

  initial begin
    #3;
    tck_i = 1'b0;
    forever #10 tck_i = ~tck_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle >= MaxCycles) begin
      check("watchdog", 1'b0, $sformatf("no end after %0d cycles", MaxCycles));
      finish_run();
    end
  end

  // FUSE MACRO
  // A read strobe answers the next cycle only, and every other cycle drives
  // unknown data. A program strobe blows its bits when it falls, and its
  // width, address and data are checked.
  logic [31:0] fuse_mem       [FuseWords];
  int          fuse_reads;
  int          fuse_strobes;
  int          fuse_pulse;
  logic [ 6:0] fuse_prog_addr;
  logic [31:0] fuse_prog_data;
  int          fuse_width;
  int          fuse_width_bad;
  int          fuse_unstable;

  always @(posedge clk_i) begin
    if (fuse_rd_o === 1'b1) begin
      fuse_rdata_i <= fuse_mem[fuse_addr_o];
      fuse_reads   <= fuse_reads + 1;
    end else begin
      fuse_rdata_i <= 'x;
    end

    if (fuse_prog_o === 1'b1) begin
      if (fuse_pulse == 0) begin
        fuse_prog_addr = fuse_addr_o;
        fuse_prog_data = fuse_wdata_o;
      end else if (fuse_addr_o !== fuse_prog_addr || fuse_wdata_o !== fuse_prog_data) begin
        fuse_unstable++;
      end
      fuse_pulse++;
    end else if (fuse_pulse != 0) begin
      fuse_mem[fuse_prog_addr] = fuse_mem[fuse_prog_addr] | fuse_prog_data;
      fuse_strobes++;
      if (fuse_pulse != fuse_width) fuse_width_bad++;
      fuse_pulse = 0;
    end
  end

  // HOME NODE QUIESCE
  // The acknowledge follows the request one cycle later.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) quiesce_ack_i <= 1'b0;
    else if (rst_ni === 1'b1) quiesce_ack_i <= quiesce_req_o;
  end

  // SUPPLY REGULATOR
  // The level is sampled at the rising request. The supply reaches it
  // SettleCycles later, when the acknowledge rises, and is back at nominal
  // ReturnCycles after the request falls, when the acknowledge falls. A
  // request withdrawn while the supply moves is acknowledged at once. The
  // acknowledge changes 0.3 ns after a falling edge, away from the core clock
  // edges, as an asynchronous input may.
  int         reg_state;
  int         reg_timer;
  logic       reg_req_q;
  logic [5:0] reg_level;
  int         supply_present;  // level the memories see
  int         reg_requests;
  int         reg_seen                                                                 [MaxLevels];
  int         reg_level_moves;  // level changes or unknown level with the request high
  int         reg_rise_acked;  // rises with the acknowledge high
  int         reg_rise_early;  // rises within the nominal wait
  int         reg_fall_cycle;
  int         reg_min_gap;

  always @(negedge clk_i) begin
    if (supply_req_o === 1'b1 && reg_req_q !== 1'b1) begin
      if (supply_ack_i !== 1'b0 || reg_state != RegNominal) reg_rise_acked++;
      if (cycle - reg_fall_cycle < NominalWait) reg_rise_early++;
      if (cycle - reg_fall_cycle < reg_min_gap) reg_min_gap = cycle - reg_fall_cycle;
      if ($isunknown(supply_level_o)) reg_level_moves++;
      if (reg_requests < MaxLevels) reg_seen[reg_requests] = supply_level_o;
      reg_requests++;
      reg_level = supply_level_o;
      reg_state = RegSettle;
      reg_timer = SettleCycles;
    end else if (supply_req_o === 1'b1 && supply_level_o !== reg_level) begin
      reg_level_moves++;
    end

    if (supply_req_o !== 1'b1 && reg_req_q === 1'b1) begin
      reg_fall_cycle = cycle;
      if (reg_state == RegSettle) supply_ack_i <= #0.3 1'b1;
      reg_state = RegReturn;
      reg_timer = ReturnCycles;
    end
    reg_req_q = supply_req_o;

    case (reg_state)
      RegSettle: begin
        reg_timer--;
        if (reg_timer == 0) begin
          supply_present = reg_level;
          supply_ack_i <= #0.3 1'b1;
          reg_state = RegHeld;
        end
      end
      RegReturn: begin
        reg_timer--;
        if (reg_timer == 0) begin
          supply_present = LevelNominal;
          supply_ack_i <= #0.3 1'b0;
          reg_state = RegNominal;
        end
      end
      default: ;
    endcase
  end

  // UNKNOWN OUTPUT MONITOR
  // From the reset release on, every control output is known at every
  // falling edge of the core clock, the TAP outputs included.
  localparam int NumCtrl = 13;
  string ctrl_name      [NumCtrl];
  int    ctrl_unknown   [NumCtrl];
  int    ctrl_first     [NumCtrl];
  bit    monitor_on;
  int    ready_mismatch;
  int    tdo_mismatch;
  int    supply_high;
  bit    sweep_window;

  // Run-time repair window: quiesce requests, their cycles, and samples with
  // ecc_ready_o low or any control output unknown
  bit    repair_window;
  logic  qreq_last;
  int    qreq_rises;
  int    qreq_cycles;
  int    ecc_stalls;
  int    window_unknown;

  initial begin
    ctrl_name[0]  = "pready_o";
    ctrl_name[1]  = "pslverr_o";
    ctrl_name[2]  = "fuse_rd_o";
    ctrl_name[3]  = "fuse_prog_o";
    ctrl_name[4]  = "fuse_addr_o";
    ctrl_name[5]  = "quiesce_req_o";
    ctrl_name[6]  = "ready_o";
    ctrl_name[7]  = "repair_loaded_o";
    ctrl_name[8]  = "irq_o";
    ctrl_name[9]  = "tdo_en_o";
    ctrl_name[10] = "tdo_o";
    ctrl_name[11] = "ecc_ready_o";
    ctrl_name[12] = "supply_req_o";
  end

  function automatic bit unknown_ctrl(input int index);
    case (index)
      0: return $isunknown(pready_o);
      1: return $isunknown(pslverr_o);
      2: return $isunknown(fuse_rd_o);
      3: return $isunknown(fuse_prog_o);
      4: return $isunknown(fuse_addr_o);
      5: return $isunknown(quiesce_req_o);
      6: return $isunknown(ready_o);
      7: return $isunknown(repair_loaded_o);
      8: return $isunknown(irq_o);
      9: return $isunknown(tdo_en_o);
      10: return $isunknown(tdo_o);
      11: return $isunknown(ecc_ready_o);
      default: return $isunknown(supply_req_o);
    endcase
  endfunction

  always @(negedge clk_i) begin
    if (monitor_on) begin
      for (int i = 0; i < NumCtrl; i++) begin
        if (unknown_ctrl(i)) begin
          if (ctrl_unknown[i] == 0) ctrl_first[i] = cycle;
          ctrl_unknown[i]++;
        end
      end
      // The strap is low, so ready follows repair-loaded
      if (ready_o !== repair_loaded_o) ready_mismatch++;
      if (tdo_en_o === 1'b0 && tdo_o !== 1'b0) tdo_mismatch++;
    end
    if (monitor_on && !sweep_window && supply_req_o !== 1'b0) supply_high++;
    if (repair_window) begin
      for (int i = 0; i < NumCtrl; i++) if (unknown_ctrl(i)) window_unknown++;
      if (ecc_ready_o !== 1'b1) ecc_stalls++;
      if (quiesce_req_o === 1'b1 && qreq_last !== 1'b1) qreq_rises++;
      if (quiesce_req_o === 1'b1) qreq_cycles++;
    end
    qreq_last = quiesce_req_o;
  end

  // RAM HOOKS
  // Every fakeram7 instance of the netlist gets a write probe and a stuck-bit
  // hook, generated from the netlist into abr_gate_rams.svh with NumRams.
  localparam int MaxHits = 16;
  bit          probe_on;
  int          probe_phase;
  int          hit_count   [2];
  int          hit_ram     [2] [MaxHits];
  int          hit_addr    [2] [MaxHits];
  logic [38:0] hit_data    [2] [MaxHits];
  bit          fault_on;
  int          fault_ram;
  int          fault_addr;
  int          fault_bit;

  task automatic probe_hit(input int ram, input int addr, input logic [38:0] data);
    if (probe_on && hit_count[probe_phase] < MaxHits) begin
      hit_ram[probe_phase][hit_count[probe_phase]]  = ram;
      hit_addr[probe_phase][hit_count[probe_phase]] = addr;
      hit_data[probe_phase][hit_count[probe_phase]] = data;
      hit_count[probe_phase]++;
    end
  endtask

  // Weak cells: a read of the macro word returns the value in the cell's bit
  // while the supply is below the threshold
  bit   weak_on;
  int   weak_count;
  int   weak_ram      [MaxWeak];
  int   weak_addr     [MaxWeak];
  int   weak_bit      [MaxWeak];
  logic weak_value    [MaxWeak];
  int   weak_threshold[MaxWeak];

  function automatic int weak_cell(input int ram, input int addr);
    for (int w = 0; w < weak_count; w++)
    if (weak_ram[w] == ram && weak_addr[w] == addr && supply_present < weak_threshold[w]) return w;
    return -1;
  endfunction

  `include "abr_gate_rams.svh"

  // APB
  // Read data must be known unless the caller allows unknown bits
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input bit any_rdata, output logic [31:0] rdata, output logic err);
    @(posedge clk_i);
    #0.5;
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = addr;
    pwdata_i  = write ? wdata : 'x;
    pstrb_i   = write ? 4'hF : 'x;
    @(posedge clk_i);
    #0.5;
    penable_i = 1'b1;
    #1.8;
    if (pready_o !== 1'b1)
      check($sformatf("pready in the access phase at 0x%03h", addr), 1'b0, $sformatf(
            "pready_o %b", pready_o));
    rdata = prdata_o;
    err   = pslverr_o;
    if (!write && !any_rdata && $isunknown(rdata))
      check($sformatf("prdata known at 0x%03h", addr), 1'b0, $sformatf("prdata_o %h", rdata));
    @(posedge clk_i);
    #0.5;
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 'x;
    paddr_i   = 'x;
    pwdata_i  = 'x;
    pstrb_i   = 'x;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, 1'b0, rdata, err);
    if (err !== expect_err)
      check($sformatf("write 0x%08h to 0x%03h", data, addr), 1'b0, $sformatf(
            "pslverr_o %b, expected %b", err, expect_err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 'x, 1'b0, data, err);
    if (err !== 1'b0)
      check($sformatf("read of 0x%03h", addr), 1'b0, $sformatf("pslverr_o %b", err));
  endtask

  task automatic expect_reg(input string name, input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] data;
    apb_read(addr, data);
    check(name, (data & mask) === (value & mask), $sformatf(
          "0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value, mask));
  endtask

  task automatic mem_status(input int mem, output logic [31:0] status);
    apb_write(`ABR_MEM_SEL_OFFSET, mem, 1'b0);
    apb_read(`ABR_MEM_STATUS_OFFSET, status);
  endtask

  // Query one spare through REP_SEL, polling REP_STATUS until the answer
  task automatic query(input logic [19:0] rec, output logic [31:0] status);
    apb_write(`ABR_REP_SEL_OFFSET, rec, 1'b0);
    for (int i = 0; i < 64; i++) begin
      apb_read(`ABR_REP_STATUS_OFFSET, status);
      if (status[`ABR_REP_STATUS_BUSY_SHIFT] === 1'b0) return;
      if ($isunknown(status[`ABR_REP_STATUS_BUSY_SHIFT])) break;
    end
    check($sformatf("query 0x%05h answered", rec), 1'b0, $sformatf(
          "REP_STATUS.BUSY reads %b after the last poll", status[`ABR_REP_STATUS_BUSY_SHIFT]));
  endtask

  // Run to its end: the interrupt on DONE rises, then STATUS.BUSY is low. A
  // tracker named by busy_mem is read through its functional port while its
  // group is under test, which gives zero.
  task automatic run_and_wait(input string name, input int busy_mem);
    logic [31:0] data;
    int          start;
    apb_write(`ABR_IRQ_STATUS_OFFSET, 32'hF, 1'b0);
    apb_write(`ABR_IRQ_ENABLE_OFFSET, `ABR_IRQ_STATUS_DONE_MASK, 1'b0);
    @(negedge clk_i);
    check({name, " irq_o low before the start"}, irq_o === 1'b0, $sformatf("irq_o %b", irq_o));
    apb_write(`ABR_CMD_OFFSET, `ABR_CMD_START_MASK, 1'b0);
    start = cycle;
    if (busy_mem >= FirstTrk) begin
      logic [TrkBits-1:0] seen;
      repeat (BusyReadDelay) @(negedge clk_i);
      trk_read(busy_mem, 0, seen);
      check($sformatf("%s functional read of memory %0d under test is zero", name, busy_mem),
            seen === '0, $sformatf("read %h", seen));
    end
    while (irq_o !== 1'b1 && cycle - start < RunTimeout) @(negedge clk_i);
    check({name, " ends with the interrupt"}, irq_o === 1'b1, $sformatf(
          "no interrupt %0d cycles after the start", RunTimeout));
    note($sformatf("%s took %0d cycles", name, cycle - start));
    expect_reg({name, " STATUS idle"}, `ABR_STATUS_OFFSET, 0,
               `ABR_STATUS_BUSY_MASK | `ABR_STATUS_STOPPED_MASK);
    expect_reg({name, " IRQ_STATUS.DONE"}, `ABR_IRQ_STATUS_OFFSET, `ABR_IRQ_STATUS_DONE_MASK,
               `ABR_IRQ_STATUS_DONE_MASK | `ABR_IRQ_STATUS_UNREP_MASK);
    apb_write(`ABR_IRQ_STATUS_OFFSET, `ABR_IRQ_STATUS_DONE_MASK, 1'b0);
    @(negedge clk_i);
    check({name, " irq_o falls on the clear"}, irq_o === 1'b0, $sformatf("irq_o %b", irq_o));
  endtask

  // Spares of the repair file against one of its spare states: one target's
  // alone, or every one but a target's (-1 names none)
  task automatic check_queries(input string name, input int state, input int only_target,
                               input int skip_target);
    for (int q = 0; q < repair_words[RepNumQueries]; q++) begin
      logic [31:0] status, value, mask;
      logic [19:0] rec;
      rec   = repair_words[RepQueries+RepQueryWords*q][19:0];
      value = repair_words[RepQueries+RepQueryWords*q+1+2*state];
      mask  = repair_words[RepQueries+RepQueryWords*q+2+2*state];
      if (only_target >= 0 && int'(rec[17:12]) != only_target) continue;
      if (int'(rec[17:12]) == skip_target) continue;
      query(rec, status);
      check($sformatf("REP_SEL query 0x%05h %s", rec, name), (status & mask) === (value & mask),
            $sformatf("REP_STATUS 0x%08h, expected 0x%08h under mask 0x%08h", status, value, mask));
    end
  endtask

  // Poll a status register until the bits of mask read zero, or unknown
  task automatic poll_clear(input logic [11:0] addr, input logic [31:0] mask, input int polls,
                            output logic [31:0] data);
    for (int i = 0; i < polls; i++) begin
      apb_read(addr, data);
      if ((data & mask) === 0 || $isunknown(data & mask)) return;
    end
  endtask

  // Final state of one memory, and its new spares when asked for
  task automatic expect_state(input string name, input int mem, input int state);
    logic [31:0] status;
    mem_status(mem, status);
    check($sformatf("%s memory %0d state %0d", name, mem, state),
          status[`ABR_MEM_STATUS_STATE_SHIFT+:3] === 3'(state), $sformatf(
          "MEM_STATUS 0x%08h", status));
  endtask

  // TAP
  // TMS and TDI change on the falling edge of TCK, TDO is read on the rising edge.
  task automatic tap_step(input logic tms, input logic tdi, output logic tdo, output logic tdo_en);
    @(negedge tck_i);
    #0.1;
    tms_i = tms;
    tdi_i = tdi;
    @(posedge tck_i);
    tdo    = tdo_o;
    tdo_en = tdo_en_o;
  endtask

  task automatic tap_idcode;
    logic [31:0] id;
    logic tdo, tdo_en;
    bit en_ok;
    en_ok = 1'b1;
    // Test-Logic-Reset, Run-Test/Idle, Select-DR, Capture-DR, Shift-DR
    tap_step(1'b1, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    tap_step(1'b1, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    for (int i = 0; i < 32; i++) begin
      tap_step(i == 31, 1'b0, tdo, tdo_en);
      id[i] = tdo;
      if (tdo_en !== 1'b1) en_ok = 1'b0;
    end
    // Update-DR, Run-Test/Idle
    tap_step(1'b1, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    check("TAP IDCODE", id === IdCode, $sformatf("0x%08h, expected 0x%08h", id, IdCode));
    check("TAP tdo_en_o high in Shift-DR", en_ok, "tdo_en_o low during a shift");
    check("TAP tdo_en_o low in Run-Test/Idle", tdo_en === 1'b0, $sformatf("tdo_en_o %b", tdo_en));
  endtask

  // REGACC read from Run-Test/Idle: an IR scan, a scan that launches the read
  // and a scan two Run-Test/Idle cycles later that captures its answer
  task automatic tap_regacc_read(input logic [11:0] addr, input logic [31:0] value);
    logic [RegaccBits-1:0] request, idle, first, answer;
    logic [3:0] ir;
    logic tdo, tdo_en;
    request = {32'd0, addr, 1'b0};
    idle    = {32'd0, 12'(`ABR_ID_OFFSET), 1'b0};
    // Select-DR, Select-IR, Capture-IR, Shift-IR
    tap_step(1'b1, 1'b0, tdo, tdo_en);
    tap_step(1'b1, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    for (int i = 0; i < 4; i++) begin
      tap_step(i == 3, RegaccIr[i], tdo, tdo_en);
      ir[i] = tdo;
    end
    // Update-IR, Run-Test/Idle
    tap_step(1'b1, 1'b0, tdo, tdo_en);
    tap_step(1'b0, 1'b0, tdo, tdo_en);
    check("TAP Capture-IR loads 0001", ir === 4'b0001, $sformatf("shifted out %b", ir));
    for (int scan = 0; scan < 2; scan++) begin
      // Select-DR, Capture-DR, Shift-DR
      tap_step(1'b1, 1'b0, tdo, tdo_en);
      tap_step(1'b0, 1'b0, tdo, tdo_en);
      tap_step(1'b0, 1'b0, tdo, tdo_en);
      for (int i = 0; i < RegaccBits; i++) begin
        tap_step(i == RegaccBits - 1, scan == 0 ? request[i] : idle[i], tdo, tdo_en);
        answer[i] = tdo;
      end
      // Update-DR, Run-Test/Idle twice
      tap_step(1'b1, 1'b0, tdo, tdo_en);
      tap_step(1'b0, 1'b0, tdo, tdo_en);
      tap_step(1'b0, 1'b0, tdo, tdo_en);
      if (scan == 0) first = answer;
    end
    check("TAP REGACC captures no access before the first", first === '0, $sformatf(
          "captured 0x%012h", first));
    check($sformatf("TAP REGACC read of 0x%03h", addr), answer === {value, 10'd0, 1'b0, 1'b0, 1'b1},
          $sformatf(
          "captured 0x%012h: done %b error %b busy %b data 0x%08h, expected 0x%08h",
          answer,
          answer[0],
          answer[1],
          answer[2],
          answer[44:13],
          value
          ));
  endtask

  // FUNCTIONAL PORTS
  function automatic logic [DbufBits-1:0] pattern(input int mem, input int salt);
    logic [DbufBits-1:0] value;
    logic [        31:0] state;
    state = 32'h9E37_79B9 * (mem + 1) + 32'h85EB_CA6B * (salt + 1);
    for (int i = 0; i < DbufBits; i += 16) begin
      state        = state * 32'd1664525 + 32'd1013904223;
      value[i+:16] = state[31:16];
    end
    return value;
  endfunction

  function automatic int count_unknown(input logic [NumTag*TagBits-1:0] value);
    int count;
    count = 0;
    for (int i = 0; i < NumTag * TagBits; i++) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  // One word per memory: rows that fused spares serve where the image has them
  function automatic int word_addr(input int mem);
    int row;
    if (mem < FirstDbuf) begin
      row = mem == 5 ? 300 : mem == 9 ? 123 : (mem * 37 + 11) % 512;
    end else if (mem < FirstTrk) begin
      row = (mem * 13 + 3) % 128;
    end else begin
      row = mem == 41 ? 17 : (mem * 7 + 1) % 64;
    end
    return row * 4 + mem % 4;
  endfunction

  task automatic func_idle;
    tag_en_i     = '0;
    tag_we_i     = '0;
    tag_addr_i   = 'x;
    tag_wdata_i  = 'x;
    dbuf_en_i    = '0;
    dbuf_we_i    = '0;
    dbuf_addr_i  = 'x;
    dbuf_wdata_i = 'x;
    trk_en_i     = '0;
    trk_we_i     = '0;
    trk_addr_i   = 'x;
    trk_wdata_i  = 'x;
    rom_en_i     = '0;
    rom_addr_i   = 'x;
    cam_we_i     = '0;
    cam_wentry_i = 'x;
    cam_wdata_i  = 'x;
    cam_wvalid_i = 'x;
    cam_search_i = '0;
    cam_key_i    = 'x;
  endtask

  // One access to every memory at once
  task automatic func_all(input bit write, input int salt);
    @(posedge clk_i);
    #0.5;
    tag_en_i  = '1;
    tag_we_i  = {NumTag{write}};
    dbuf_en_i = '1;
    dbuf_we_i = {NumDbuf{write}};
    trk_en_i  = '1;
    trk_we_i  = {NumTrk{write}};
    for (int m = 0; m < NumTag; m++) begin
      tag_addr_i[m*TagAddrW+:TagAddrW] = word_addr(m);
      if (write) tag_wdata_i[m*TagBits+:TagBits] = pattern(m, salt);
    end
    for (int m = 0; m < NumDbuf; m++) begin
      dbuf_addr_i[m*DbufAddrW+:DbufAddrW] = word_addr(FirstDbuf + m);
      if (write) dbuf_wdata_i[m*DbufBits+:DbufBits] = pattern(FirstDbuf + m, salt);
    end
    for (int m = 0; m < NumTrk; m++) begin
      trk_addr_i[m*TrkAddrW+:TrkAddrW] = word_addr(FirstTrk + m);
      if (write) trk_wdata_i[m*TrkBits+:TrkBits] = pattern(FirstTrk + m, salt);
    end
    @(posedge clk_i);
    #0.5;
    func_idle();
  endtask

  // Write every memory, read it back the next cycle, and check the read data
  // in the cycle after the read and once more a cycle later (it holds)
  task automatic func_check(input string name, input int salt);
    int    bad;
    string first;
    bad   = 0;
    first = "";
    func_all(1'b1, salt);
    func_all(1'b0, salt);
    for (int hold = 0; hold < 2; hold++) begin
      @(negedge clk_i);
      for (int m = 0; m < 48; m++) begin
        logic [DbufBits-1:0] seen, want;
        if (m < FirstDbuf) begin
          seen = tag_rdata_o[m*TagBits+:TagBits];
          want = TagBits'(pattern(m, salt));
        end else if (m < FirstTrk) begin
          seen = dbuf_rdata_o[(m-FirstDbuf)*DbufBits+:DbufBits];
          want = pattern(m, salt);
        end else begin
          seen = trk_rdata_o[(m-FirstTrk)*TrkBits+:TrkBits];
          want = TrkBits'(pattern(m, salt));
        end
        if (seen !== want) begin
          if (bad == 0)
            first = $sformatf(
                "memory %0d word %0d reads %h, wrote %h", m, word_addr(m), seen, want
            );
          bad++;
        end
      end
    end
    check(name, bad == 0, $sformatf("%0d mismatches, first %s", bad, first));
  endtask

  // One tracker access, all other ports idle
  task automatic trk_access(input int mem, input bit write, input int addr,
                            input logic [TrkBits-1:0] data);
    @(posedge clk_i);
    #0.5;
    trk_en_i[mem-FirstTrk]                        = 1'b1;
    trk_we_i[mem-FirstTrk]                        = write;
    trk_addr_i[(mem-FirstTrk)*TrkAddrW+:TrkAddrW] = addr;
    trk_wdata_i[(mem-FirstTrk)*TrkBits+:TrkBits]  = write ? data : 'x;
    @(posedge clk_i);
    #0.5;
    func_idle();
  endtask

  task automatic trk_read(input int mem, input int addr, output logic [TrkBits-1:0] data);
    trk_access(mem, 1'b0, addr, 'x);
    @(negedge clk_i);
    data = trk_rdata_o[(mem-FirstTrk)*TrkBits+:TrkBits];
  endtask

  // ECC LOG PORT
  // The fields are unknown whenever no record is offered
  task automatic ecc_idle;
    ecc_valid_i  = 1'b0;
    ecc_mem_i    = 'x;
    ecc_addr_i   = 'x;
    ecc_bit_i    = 'x;
    ecc_uncorr_i = 'x;
  endtask

  // Corrected records for one cell, one a cycle, each taken at the edge that
  // ends its cycle
  task automatic ecc_send(input string name, input int mem, input int addr, input int bit_pos,
                          input int count);
    int stalls;
    stalls = 0;
    for (int i = 0; i < count; i++) begin
      @(posedge clk_i);
      #0.5;
      ecc_valid_i  = 1'b1;
      ecc_mem_i    = 6'(mem);
      ecc_addr_i   = 11'(addr);
      ecc_bit_i    = 8'(bit_pos);
      ecc_uncorr_i = 1'b0;
      #1.8;
      if (ecc_ready_o !== 1'b1) stalls++;
    end
    @(posedge clk_i);
    #0.5;
    ecc_idle();
    check({name, " taken with ecc_ready_o high"}, stalls == 0, $sformatf(
          "ecc_ready_o not high at %0d of %0d records", stalls, count));
  endtask

  task automatic expect_entry(input string name, input int index, input logic [31:0] word0,
                              input logic [31:0] word1);
    logic [31:0] seen0, seen1;
    apb_write(`ABR_ECC_SEL_OFFSET, index, 1'b0);
    apb_read(`ABR_ECC_ENTRY0_OFFSET, seen0);
    apb_read(`ABR_ECC_ENTRY1_OFFSET, seen1);
    check($sformatf("%s ECC entry %0d", name, index), seen0 === word0 && seen1 === word1, $sformatf(
          "ECC_ENTRY0 0x%08h ECC_ENTRY1 0x%08h, expected 0x%08h 0x%08h", seen0, seen1, word0, word1
          ));
  endtask

  task automatic expect_ecc_counts(input string name, input logic [31:0] count0,
                                   input logic [31:0] count1, input logic [31:0] status);
    expect_reg({name, " ECC_COUNT0"}, `ABR_ECC_COUNT0_OFFSET, count0, '1);
    expect_reg({name, " ECC_COUNT1"}, `ABR_ECC_COUNT1_OFFSET, count1, '1);
    expect_reg({name, " ECC_STATUS"}, `ABR_ECC_STATUS_OFFSET, status, '1);
  endtask

  // The words of the cell's row and one word of another row, as written
  function automatic logic [TrkBits-1:0] cell_word(input int col);
    logic [TrkBits-1:0] value;
    value = TrkBits'(pattern(CellMem, 10 + col));
    if (col == CellCol) value[CellBit] = 1'b0;
    return value;
  endfunction

  function automatic logic [TrkBits-1:0] other_word();
    return TrkBits'(pattern(CellMem, 20));
  endfunction

  // FAULT PLACEMENT
  // The macro cell of one logical bit of a tracker is found through the
  // functional port: the word is written with the bit alone set, then with
  // another bit alone set, and the one macro bit that follows the first write
  // only is the cell.
  task automatic find_cell(input int mem, input int addr, input int bit_pos, input int probe_bit,
                           output bit found, output int ram, output int ram_addr,
                           output int ram_bit);
    int count;
    trk_access(mem, 1'b1, addr, '0);
    hit_count[0] = 0;
    hit_count[1] = 0;
    probe_on     = 1'b1;
    probe_phase  = 0;
    trk_access(mem, 1'b1, addr, TrkBits'(1) << bit_pos);
    probe_phase = 1;
    trk_access(mem, 1'b1, addr, TrkBits'(1) << probe_bit);
    @(posedge clk_i);
    probe_on = 1'b0;
    count    = 0;
    for (int h = 0; h < hit_count[0]; h++) begin
      for (int b = 0; b < 39; b++) begin
        if (hit_data[0][h][b] === 1'b1) begin
          bit also;
          also = 1'b0;
          for (int g = 0; g < hit_count[1]; g++)
          if (hit_ram[1][g] == hit_ram[0][h] && hit_addr[1][g] == hit_addr[0][h] &&
                hit_data[1][g][b] === 1'b1)
            also = 1'b1;
          if (!also) begin
            ram      = hit_ram[0][h];
            ram_addr = hit_addr[0][h];
            ram_bit  = b;
            count++;
          end
        end
      end
    end
    $display(
        "gate: logical bit %0d of memory %0d word %0d is macro %0d word %0d bit %0d (%0d candidates, %0d macro writes)",
        bit_pos, mem, addr, ram, ram_addr, ram_bit, count, hit_count[0]);
    found = count == 1;
  endtask

  // ROM AND CAM PORTS
  // The ROM macros are loaded with the model's images before the reset, as
  // the mask would fix them. A macro row holds consecutive words side by
  // side, the lowest address in the lowest bits.
  localparam int RomRowWords = RomRowBits / RomBits;

  task automatic rom_load;
    logic [RomRowBits-1:0] row;
    for (int r = 0; r < NumRomMacros; r++) begin
      for (int i = 0; i < RomRows; i++) begin
        for (int w = 0; w < RomRowWords; w++)
        row[w*RomBits+:RomBits] = rom_image[r*RomWords+i*RomRowWords+w];
        rom_put(r, i, row);
      end
    end
  endtask

  // A cell read inverted is a stored bit inverted, since the ROM is never written
  task automatic rom_flip(input int rom, input int addr, input int bit_pos);
    logic [RomRowBits-1:0] row;
    row                                     = rom_get(rom, addr / RomRowWords);
    row[(addr%RomRowWords)*RomBits+bit_pos] = ~row[(addr%RomRowWords)*RomBits+bit_pos];
    rom_put(rom, addr / RomRowWords, row);
  endtask

  task automatic rom_read(input int rom, input int addr, output logic [RomBits-1:0] data);
    @(posedge clk_i);
    #0.5;
    rom_en_i[rom]                      = 1'b1;
    rom_addr_i[rom*RomAddrW+:RomAddrW] = RomAddrW'(addr);
    @(posedge clk_i);
    #0.5;
    func_idle();
    @(negedge clk_i);
    data = rom_rdata_o[rom*RomBits+:RomBits];
  endtask

  // One write to the same entry of every CAM
  task automatic cam_write_all(input int entry, input logic [CamBits-1:0] data, input logic valid);
    @(posedge clk_i);
    #0.5;
    cam_we_i     = '1;
    cam_wvalid_i = {NumCam{valid}};
    for (int c = 0; c < NumCam; c++) begin
      cam_wentry_i[c*CamEntryW+:CamEntryW] = CamEntryW'(entry);
      cam_wdata_i[c*CamBits+:CamBits]      = data;
    end
    @(posedge clk_i);
    #0.5;
    func_idle();
  endtask

  // One search of every CAM, the match vectors read in the next cycle
  task automatic cam_search_all(input logic [CamBits-1:0] key,
                                output logic [NumCam*CamEntries-1:0] match);
    @(posedge clk_i);
    #0.5;
    cam_search_i = '1;
    for (int c = 0; c < NumCam; c++) cam_key_i[c*CamBits+:CamBits] = key;
    @(posedge clk_i);
    #0.5;
    func_idle();
    @(negedge clk_i);
    match = cam_match_o;
  endtask

  // RC_* registers after a run against the model's words at base
  task automatic expect_rc(input string name, input int base);
    expect_reg({name, " RC_EN"}, `ABR_RC_EN_OFFSET, romcam_words[base], '1);
    expect_reg({name, " RC_STATUS"}, `ABR_RC_STATUS_OFFSET, romcam_words[base+1], '1);
    expect_reg({name, " RC_FIRST"}, `ABR_RC_FIRST_OFFSET, romcam_words[base+2], '1);
    expect_reg({name, " RC_COUNT"}, `ABR_RC_COUNT_OFFSET, romcam_words[base+3], '1);
    expect_reg({name, " RC_SIG0"}, `ABR_RC_SIG0_OFFSET, romcam_words[base+4], '1);
    expect_reg({name, " RC_SIG1"}, `ABR_RC_SIG1_OFFSET, romcam_words[base+5], '1);
  endtask

  // One group 12 run of the instances the model's words at base enable, with
  // no SRAM
  task automatic romcam_run(input string name, input int base);
    apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT), 1'b0);
    apb_write(`ABR_MEM_EN0_OFFSET, 0, 1'b0);
    apb_write(`ABR_MEM_EN1_OFFSET, 0, 1'b0);
    apb_write(`ABR_RC_EN_OFFSET, romcam_words[base], 1'b0);
    run_and_wait(name, -1);
    expect_rc(name, base);
  endtask

  // TEST
  logic [31:0] data;
  logic [31:0] expect_words  [3+3*MaxQueries];
  logic [31:0] chain_seen    [    ChainWords];
  int          release_cycle;
  int          start_cycle;
  int          loaded_cycle;

  initial begin
    passed         = 0;
    failed         = 0;
    cycle          = 0;
    fuse_reads     = 0;
    fuse_strobes   = 0;
    fuse_pulse     = 0;
    fuse_width     = 0;
    fuse_width_bad = 0;
    fuse_unstable  = 0;
    monitor_on     = 1'b0;
    probe_on       = 1'b0;
    fault_on       = 1'b0;
    ready_mismatch = 0;
    tdo_mismatch   = 0;
    supply_high    = 0;
    sweep_window   = 1'b0;
    repair_window  = 1'b0;
    weak_on        = 1'b0;
    weak_count     = 0;
    reg_state      = RegNominal;
    reg_req_q      = 1'b0;
    supply_present = LevelNominal;
    reg_requests   = 0;
    reg_fall_cycle = 0;
    reg_min_gap    = MaxCycles;
    for (int i = 0; i < NumCtrl; i++) ctrl_unknown[i] = 0;
    $readmemh(FuseHex, fuse_mem);
    $readmemh(ExpectHex, expect_words);
    $readmemh(RepairHex, repair_words);
    $readmemh(EccHex, ecc_words);
    $readmemh(VminHex, vmin_words);
    $readmemh(RomcamHex, romcam_words);
    $readmemh(RomHex, rom_image);
    rom_load();
    check("repair file names the bench's fault",
          repair_words[RepFault] == FaultMem && repair_words[RepFault+1] == FaultRow &&
              repair_words[RepFault+2] == FaultBit && repair_words[RepNumQueries] <= MaxQueries,
          $sformatf(
          "memory %0d row %0d bit %0d, %0d queries",
          repair_words[RepFault],
          repair_words[RepFault+1],
          repair_words[RepFault+2],
          repair_words[RepNumQueries]
          ));
    check("ECC file names the bench's cell",
          ecc_words[EccCell] == CellMem && ecc_words[EccCell+1] == CellRow * 4 + CellCol &&
              ecc_words[EccCell+2] == CellBit && ecc_words[EccNumOutcomes] >= 1 &&
              ecc_words[EccNumOutcomes] <= MaxOutcomes,
          $sformatf(
          "memory %0d word %0d bit %0d, %0d outcomes",
          ecc_words[EccCell],
          ecc_words[EccCell+1],
          ecc_words[EccCell+2],
          ecc_words[EccNumOutcomes]
          ));

    check("Vmin file within the bench's room",
          vmin_words[VminNumWeak] <= MaxWeak && vmin_words[VminNumLevels] >= 1 &&
              vmin_words[VminNumLevels] <= MaxLevels && vmin_words[VminNumMems] <= MaxVminMems,
          $sformatf(
          "%0d weak cells, %0d levels, %0d memories",
          vmin_words[VminNumWeak],
          vmin_words[VminNumLevels],
          vmin_words[VminNumMems]
          ));

    check("ROM and CAM file and macros within the bench's room",
          romcam_words[RcNumReads] <= RcMaxReads && NumRomMacros == NumRom &&
              NumCamMacros == NumCam && RomRowBits % RomBits == 0 &&
              RomRows * RomRowWords == RomWords && romcam_words[RcRomFault] < NumRom &&
              romcam_words[RcCamFault] >= NumRom && romcam_words[RcCamFault] < NumRom + NumCam,
          $sformatf(
          "%0d port reads, %0d ROM and %0d CAM macros, ROM rows of %0d x %0d bits",
          romcam_words[RcNumReads],
          NumRomMacros,
          NumCamMacros,
          RomRows,
          RomRowBits
          ));

    // RESET FROM UNKNOWN STATE
    #8;
    rst_ni           = 1'b0;
    trst_ni          = 1'b0;
    tms_i            = 1'b1;
    tdi_i            = 1'b0;
    psel_i           = 1'b0;
    penable_i        = 1'b0;
    selftest_strap_i = 1'b0;
    // The regulator starts at nominal
    supply_ack_i     = 1'b0;
    func_idle();
    ecc_idle();
    repeat (20) @(posedge clk_i);
    @(negedge clk_i);
    note($sformatf("%0d fakeram7 instances", NumRams));
    begin
      int unknown;
      unknown = 0;
      for (int i = 0; i < NumCtrl; i++)
      if (unknown_ctrl(i)) begin
        unknown++;
        note($sformatf("%s unknown in reset", ctrl_name[i]));
      end
      check("control outputs known in reset", unknown == 0, $sformatf("%0d unknown", unknown));
    end
    check("pready_o low in reset", pready_o === 1'b0, $sformatf("pready_o %b", pready_o));
    check("read data zero in reset",
          tag_rdata_o === '0 && dbuf_rdata_o === '0 && trk_rdata_o === '0,
          "a functional read-data port is not zero");
    check("repair_loaded_o and ready_o low in reset", repair_loaded_o === 1'b0 && ready_o === 1'b0,
          $sformatf("repair_loaded_o %b ready_o %b", repair_loaded_o, ready_o));
    check("ecc_ready_o low in reset", ecc_ready_o === 1'b0, $sformatf("ecc_ready_o %b", ecc_ready_o
          ));

    // RELEASE
    @(posedge clk_i);
    #0.7;
    rst_ni        = 1'b1;
    trst_ni       = 1'b1;
    release_cycle = cycle;
    monitor_on    = 1'b1;

    // POWER-UP
    while (repair_loaded_o !== 1'b1 && cycle - release_cycle < PowerupLimit) @(negedge clk_i);
    loaded_cycle = cycle;
    check("repair_loaded_o rises within 8,000 cycles", repair_loaded_o === 1'b1, $sformatf(
          "low %0d cycles after the release", PowerupLimit));
    check("ready_o rises with repair_loaded_o", ready_o === 1'b1, $sformatf("ready_o %b", ready_o));
    note($sformatf(
         "repair_loaded_o rose %0d cycles after the release, %0d fuse reads",
         loaded_cycle - release_cycle,
         fuse_reads
         ));
    // Read data before the first read after a reset is not specified
    note($sformatf(
         "read-data bits unknown before the first read: tag %0d, dbuf %0d, trk %0d",
         count_unknown(
             tag_rdata_o
         ),
         count_unknown(
             dbuf_rdata_o
         ),
         count_unknown(
             trk_rdata_o
         )
         ));

    // REGISTERS AFTER POWER-UP
    expect_reg("ID", `ABR_ID_OFFSET, `ABR_ID_RESET, '1);
    expect_reg("FEATURE", `ABR_FEATURE_OFFSET,
               `ABR_FEATURE_RESET | 2 | `ABR_FEATURE_SELFTEST_MASK | `ABR_FEATURE_FUSE_PROG_MASK |
                   `ABR_FEATURE_DUMP_MASK | `ABR_FEATURE_ECC_MASK | `ABR_FEATURE_VMIN_MASK |
                   `ABR_FEATURE_ROMCAM_MASK,
               '1);
    expect_reg("STATUS loaded and ready", `ABR_STATUS_OFFSET,
               `ABR_STATUS_LOADED_MASK | `ABR_STATUS_READY_MASK, '1);
    expect_reg("CTRL reset", `ABR_CTRL_OFFSET, `ABR_CTRL_RESET, '1);
    expect_reg("BUDGET reset", `ABR_BUDGET_OFFSET, `ABR_BUDGET_RESET, '1);
    expect_reg("RUNOPT reset", `ABR_RUNOPT_OFFSET, `ABR_RUNOPT_RESET, '1);
    expect_reg("RETENTION reset", `ABR_RETENTION_OFFSET, `ABR_RETENTION_RESET, '1);
    expect_reg("MEM_EN0 reset", `ABR_MEM_EN0_OFFSET, `ABR_MEM_EN0_RESET, '1);
    expect_reg("MEM_EN1 reset", `ABR_MEM_EN1_OFFSET, `ABR_MEM_EN1_RESET, '1);
    expect_reg("DONE1 reset", `ABR_DONE1_OFFSET, 0, '1);
    expect_reg("FAIL1 reset", `ABR_FAIL1_OFFSET, 0, '1);
    expect_reg("FUSE_PULSE reset", `ABR_FUSE_PULSE_OFFSET, `ABR_FUSE_PULSE_RESET, '1);
    expect_reg("CHAIN_STATUS reset", `ABR_CHAIN_STATUS_OFFSET, 0, '1);
    expect_reg("DUMP_STATUS reset", `ABR_DUMP_STATUS_OFFSET, 0, '1);
    expect_reg("IST_STATUS reset", `ABR_IST_STATUS_OFFSET, 0, '1);
    expect_reg("IRQ_STATUS.LOADED after power-up", `ABR_IRQ_STATUS_OFFSET,
               `ABR_IRQ_STATUS_LOADED_MASK, '1);
    check("irq_o low with no cause enabled", irq_o === 1'b0, $sformatf("irq_o %b", irq_o));
    expect_reg("FUSE_STATUS records and append pointer", `ABR_FUSE_STATUS_OFFSET,
               (expect_words[0] << `ABR_FUSE_STATUS_RECORDS_SHIFT) |
                   (expect_words[1] << `ABR_FUSE_STATUS_APPEND_SHIFT),
               '1);
    apb_read(`ABR_POWERUP_CYCLES_OFFSET, data);
    check("POWERUP_CYCLES within 8,000", data > 0 && data <= PowerupLimit, $sformatf(
          "POWERUP_CYCLES %0d", data));
    note($sformatf("POWERUP_CYCLES %0d", data));

    // TAP
    tap_idcode();

    // FUSED SPARES
    // Queries need the access open, so software quiesce takes the memories.
    apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT), 1'b0);
    repeat (4) @(negedge clk_i);
    check("quiesce_req_o follows CTRL.SWQ", quiesce_req_o === 1'b1, $sformatf(
          "quiesce_req_o %b", quiesce_req_o));
    expect_reg("STATUS open under quiesce", `ABR_STATUS_OFFSET,
               `ABR_STATUS_OPEN_MASK | `ABR_STATUS_QREQ_MASK | `ABR_STATUS_QACK_MASK,
               `ABR_STATUS_OPEN_MASK | `ABR_STATUS_QREQ_MASK | `ABR_STATUS_QACK_MASK);
    for (int q = 0; q < expect_words[2]; q++) begin
      logic [31:0] status;
      query(expect_words[3+3*q][19:0], status);
      check($sformatf("REP_SEL query 0x%05h", expect_words[3+3*q][19:0]),
            (status & expect_words[5+3*q]) === (expect_words[4+3*q] & expect_words[5+3*q]),
            $sformatf(
            "REP_STATUS 0x%08h, expected 0x%08h under mask 0x%08h",
            status,
            expect_words[4+3*q],
            expect_words[5+3*q]
            ));
    end

    // FUNCTIONAL PORTS THROUGH THE FUSED STEERING
    func_check("functional write and read of every memory", 1);

    // MARCH C- ON TRACKERS 40 TO 43, TEST ONLY
    apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT) | 0, 1'b0);
    apb_write(`ABR_MEM_EN0_OFFSET, 0, 1'b0);
    apb_write(`ABR_MEM_EN1_OFFSET, GroupEn1, 1'b0);
    apb_write(`ABR_ALGO_OFFSET, 0, 1'b0);
    // The TAP reads FUSE_STATUS while the test runs
    fork
      run_and_wait("March C- test", 40);
      tap_regacc_read(`ABR_FUSE_STATUS_OFFSET,
                      (expect_words[0] << `ABR_FUSE_STATUS_RECORDS_SHIFT) |
                      (expect_words[1] << `ABR_FUSE_STATUS_APPEND_SHIFT));
    join
    expect_reg("March C- test DONE0", `ABR_DONE0_OFFSET, 0, '1);
    expect_reg("March C- test DONE1", `ABR_DONE1_OFFSET, GroupEn1, '1);
    expect_reg("March C- test FAIL0", `ABR_FAIL0_OFFSET, 0, '1);
    expect_reg("March C- test FAIL1", `ABR_FAIL1_OFFSET, 0, '1);
    for (int m = 40; m < 44; m++) expect_state("March C- test", m, StatePass);
    expect_state("March C- test", 39, StateNotRun);
    expect_state("March C- test", 44, StateNotRun);

    // STUCK BIT IN TRACKER 42
    begin
      bit                 found;
      logic [TrkBits-1:0] seen;
      find_cell(FaultMem, FaultRow * 4 + FaultCol, FaultBit, ProbeBit, found, fault_ram, fault_addr,
                fault_bit);
      check("macro cell of the fault bit found", found, "no single macro bit follows the bit");
      if (found) begin
        fault_on = 1'b1;
        @(posedge clk_i);
        trk_access(FaultMem, 1'b1, FaultRow * 4 + FaultCol, '0);
        trk_read(FaultMem, FaultRow * 4 + FaultCol, seen);
        check("stuck bit seen at the functional port", seen === TrkBits'(1) << FaultBit, $sformatf(
              "read %h", seen));
      end
    end

    // MARCH C- IN REPAIR MODE
    apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT) | 2, 1'b0);
    apb_write(`ABR_MEM_EN1_OFFSET, GroupEn1, 1'b0);
    run_and_wait("March C- repair", 41);
    expect_reg("March C- repair DONE1", `ABR_DONE1_OFFSET, GroupEn1, '1);
    expect_reg("March C- repair FAIL1", `ABR_FAIL1_OFFSET, 0, '1);
    expect_state("March C- repair", 40, StatePass);
    expect_state("March C- repair", 41, StatePass);
    expect_state("March C- repair", 43, StatePass);
    expect_state("March C- repair", FaultMem, StateRepaired);
    begin
      logic [31:0] status;
      int rows, cols, covering, fused;
      mem_status(FaultMem, status);
      rows = status[`ABR_MEM_STATUS_NEW_ROWS_SHIFT+:2];
      cols = status[`ABR_MEM_STATUS_NEW_COLS_SHIFT+:2];
      check("March C- repair one pass", status[`ABR_MEM_STATUS_PASSES_SHIFT+:2] === 2'd1, $sformatf(
            "MEM_STATUS 0x%08h", status));
      check("March C- repair new spares counted",
            rows + cols >= 1 && !status[`ABR_MEM_STATUS_EARLY_SHIFT], $sformatf(
            "MEM_STATUS 0x%08h", status));
      apb_read(`ABR_ANALYSIS_CYCLES_OFFSET, data);
      check("ANALYSIS_CYCLES within 2,000", data <= AnalysisLimit, $sformatf(
            "ANALYSIS_CYCLES %0d", data));
      note($sformatf("ANALYSIS_CYCLES %0d", data));
      // The new spares, not fused, one of them serving the stuck cell
      covering = 0;
      fused    = 0;
      for (int kind = KindLocRow; kind <= KindLocCol; kind++) begin
        for (int spare = 0; spare < 2; spare++) begin
          query({2'(kind), 6'(FaultMem), 1'(spare), 2'd0, 9'd0}, status);
          if (status[`ABR_REP_STATUS_EN_SHIFT] === 1'b1) begin
            note($sformatf(
                 "memory %0d %s spare %0d serves %0d, fused %b",
                 FaultMem,
                 kind == KindLocRow ? "row" : "column",
                 spare,
                 status[`ABR_REP_STATUS_ADDR_SHIFT+:9],
                 status[`ABR_REP_STATUS_FUSED_SHIFT]
                 ));
            if (status[`ABR_REP_STATUS_FUSED_SHIFT] !== 1'b0) fused++;
            if (status[`ABR_REP_STATUS_ADDR_SHIFT+:9] == (kind == KindLocRow ? FaultRow : FaultBit))
              covering++;
          end
        end
      end
      check("new spares not fused", fused == 0, $sformatf("%0d fused", fused));
      check("a new spare serves the stuck cell", covering >= 1,
            "no enabled spare of the memory names its row or bit");
    end
    // Every other spare is as the fuses left it
    for (int q = 0; q < expect_words[2]; q++) begin
      logic [31:0] status;
      if (expect_words[3+3*q][17:12] == FaultMem) continue;
      query(expect_words[3+3*q][19:0], status);
      check($sformatf("REP_SEL query 0x%05h after the repair", expect_words[3+3*q][19:0]),
            (status & expect_words[5+3*q]) === (expect_words[4+3*q] & expect_words[5+3*q]),
            $sformatf(
            "REP_STATUS 0x%08h, expected 0x%08h under mask 0x%08h",
            status,
            expect_words[4+3*q],
            expect_words[5+3*q]
            ));
    end

    // The fault memory's spares as the model allocates them
    check_queries("after the repair", AfterRepair, FaultMem, -1);

    // RETEST
    begin
      logic [TrkBits-1:0] seen;
      trk_access(FaultMem, 1'b1, FaultRow * 4 + FaultCol, '0);
      trk_read(FaultMem, FaultRow * 4 + FaultCol, seen);
      check("stuck bit repaired at the functional port", seen === '0, $sformatf("read %h", seen));
    end
    apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT) | 0, 1'b0);
    apb_write(`ABR_MEM_EN1_OFFSET, FaultEn1, 1'b0);
    run_and_wait("March C- retest", -1);
    expect_reg("March C- retest DONE1", `ABR_DONE1_OFFSET, FaultEn1, '1);
    expect_reg("March C- retest FAIL1", `ABR_FAIL1_OFFSET, 0, '1);
    expect_state("March C- retest", FaultMem, StatePass);

    // REPAIR CHAIN READOUT
    // The image is checked against the model's spare state after the repair.
    begin
      logic [31:0] status;
      logic        err;
      int words, bad, errors, unknown;
      string first;
      errors  = 0;
      unknown = 0;
      apb_write(`ABR_IRQ_STATUS_OFFSET, 32'hF, 1'b0);
      apb_write(`ABR_CHAIN_CTRL_OFFSET, `ABR_CHAIN_CTRL_READ_MASK, 1'b0);
      start_cycle = cycle;
      @(negedge clk_i);
      check("repair_loaded_o low during the chain readout", repair_loaded_o === 1'b0, $sformatf(
            "repair_loaded_o %b", repair_loaded_o));
      words = 0;
      for (int w = 0; w < ChainWords; w++) begin
        for (int i = 0; i < ChainPolls; i++) begin
          apb_read(`ABR_CHAIN_STATUS_OFFSET, status);
          if (status[`ABR_CHAIN_STATUS_WORD_SHIFT] === 1'b1) break;
        end
        if (status[`ABR_CHAIN_STATUS_WORD_SHIFT] !== 1'b1) break;
        // The fused flag and address of a free spare carry no meaning and
        // have no reset, so they may read unknown. The mask leaves them out.
        apb(1'b0, `ABR_CHAIN_DATA_OFFSET, 'x, 1'b1, chain_seen[w], err);
        if (err !== 1'b0) errors++;
        words++;
      end
      poll_clear(`ABR_CHAIN_STATUS_OFFSET, `ABR_CHAIN_STATUS_BUSY_MASK, ChainPolls, status);
      note($sformatf("chain readout took %0d cycles", cycle - start_cycle));
      check("chain readout offers 60 words", words == ChainWords, $sformatf(
            "CHAIN_STATUS.WORD low for %0d reads after word %0d", ChainPolls, words));
      check("CHAIN_STATUS clear after the readout", status === 0, $sformatf(
            "CHAIN_STATUS 0x%08h", status));
      bad   = 0;
      first = "";
      for (int w = 0; w < words; w++) begin
        logic [31:0] want, mask, seen;
        want = repair_words[RepChain+w];
        mask = repair_words[RepMask+w];
        // Icarus misreads a bit select of an array word, so the word is copied
        seen = chain_seen[w];
        for (int i = 0; i < 32; i++) if ($isunknown(seen[i])) unknown++;
        if ((chain_seen[w] & mask) !== (want & mask)) begin
          if (bad == 0)
            first = $sformatf(
                "word %0d reads 0x%08h, expected 0x%08h under mask 0x%08h",
                w,
                chain_seen[w],
                want,
                mask
            );
          bad++;
        end
      end
      check("chain image after the repair", words == ChainWords && bad == 0, $sformatf(
            "%0d words of %0d differ, first %s", bad, words, first));
      check("CHAIN_DATA reads without pslverr_o", errors == 0, $sformatf(
            "%0d reads raised it", errors));
      note($sformatf("%0d image bits unknown, all outside the mask when the image checks", unknown
           ));
      @(negedge clk_i);
      check("repair_loaded_o high after the readout", repair_loaded_o === 1'b1, $sformatf(
            "repair_loaded_o %b", repair_loaded_o));
      expect_reg("IRQ_STATUS.LOADED after the readout", `ABR_IRQ_STATUS_OFFSET,
                 `ABR_IRQ_STATUS_LOADED_MASK, `ABR_IRQ_STATUS_LOADED_MASK);
    end

    // FUSE PROGRAMMING
    // The store is checked word by word against the model's programming.
    begin
      logic  [31:0] status;
      int           bad;
      string        first;
      check("no fuse program strobe before the command", fuse_strobes == 0 && fuse_pulse == 0,
            $sformatf("%0d strobes", fuse_strobes));
      apb_write(`ABR_FUSE_PULSE_OFFSET, FusePulse, 1'b0);
      fuse_width = FusePulse;
      apb_write(`ABR_FUSE_CTRL_OFFSET, `ABR_FUSE_CTRL_PROGRAM_MASK, 1'b0);
      start_cycle = cycle;
      poll_clear(`ABR_FUSE_STATUS_OFFSET, `ABR_FUSE_STATUS_BUSY_MASK, ProgramPolls, status);
      note($sformatf(
           "programming of %0d records at word %0d, %0d words, took %0d cycles",
           repair_words[RepRecords],
           repair_words[RepStart],
           repair_words[RepLen],
           cycle - start_cycle
           ));
      check("FUSE_STATUS after programming", status === repair_words[RepProgStatus], $sformatf(
            "0x%08h, expected 0x%08h", status, repair_words[RepProgStatus]));
      check("program strobes", fuse_strobes == repair_words[RepPulses] && fuse_pulse == 0,
            $sformatf("%0d strobes, expected %0d", fuse_strobes, repair_words[RepPulses]));
      check("program strobes of FUSE_PULSE cycles", fuse_width_bad == 0, $sformatf(
            "%0d strobes of another width", fuse_width_bad));
      check("fuse address and data held with the strobe", fuse_unstable == 0, $sformatf(
            "changed at %0d strobe cycles", fuse_unstable));
      bad   = 0;
      first = "";
      for (int i = 0; i < FuseWords; i++) begin
        if (fuse_mem[i] !== repair_words[RepStore+i]) begin
          if (bad == 0)
            first = $sformatf(
                "word %0d holds 0x%08h, expected 0x%08h", i, fuse_mem[i], repair_words[RepStore+i]
            );
          bad++;
        end
      end
      check("fuse store after programming", bad == 0, $sformatf(
            "%0d words differ, first %s", bad, first));
      check_queries("after programming", AfterProgram, FaultMem, -1);
    end

    // SECOND POWER-UP
    // A core reset with the stuck bit still in place. The broadcast of the
    // programmed store restores the repair, and a March C- retest passes.
    @(posedge clk_i);
    #0.5;
    rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk_i);
    check("repair_loaded_o, ready_o and ecc_ready_o low in the second reset",
          repair_loaded_o === 1'b0 && ready_o === 1'b0 && ecc_ready_o === 1'b0, $sformatf(
          "repair_loaded_o %b ready_o %b ecc_ready_o %b", repair_loaded_o, ready_o, ecc_ready_o));
    @(posedge clk_i);
    #0.7;
    rst_ni        = 1'b1;
    release_cycle = cycle;
    while (repair_loaded_o !== 1'b1 && cycle - release_cycle < PowerupLimit) @(negedge clk_i);
    check("repair_loaded_o rises again within 8,000 cycles", repair_loaded_o === 1'b1, $sformatf(
          "low %0d cycles after the release", PowerupLimit));
    note($sformatf("second power-up took %0d cycles", cycle - release_cycle));
    expect_reg("FUSE_STATUS after the second power-up", `ABR_FUSE_STATUS_OFFSET,
               repair_words[RepWalkStatus], '1);
    apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT), 1'b0);
    repeat (4) @(negedge clk_i);
    check_queries("after the second power-up", AfterPowerup, -1, -1);
    begin
      logic [TrkBits-1:0] seen;
      trk_access(FaultMem, 1'b1, FaultRow * 4 + FaultCol, '0);
      trk_read(FaultMem, FaultRow * 4 + FaultCol, seen);
      check("stuck bit repaired after the second power-up", seen === '0, $sformatf("read %h", seen
            ));
    end
    apb_write(`ABR_MEM_EN0_OFFSET, 0, 1'b0);
    apb_write(`ABR_MEM_EN1_OFFSET, FaultEn1, 1'b0);
    run_and_wait("March C- after the second power-up", -1);
    expect_reg("March C- after the second power-up DONE0", `ABR_DONE0_OFFSET, 0, '1);
    expect_reg("March C- after the second power-up DONE1", `ABR_DONE1_OFFSET, FaultEn1, '1);
    expect_reg("March C- after the second power-up FAIL1", `ABR_FAIL1_OFFSET, 0, '1);
    expect_state("March C- after the second power-up", FaultMem, StatePass);

    // RUN-TIME REPAIR FROM THE ECC LOG
    // The home node takes the memories back. Its ECC corrects a stuck-at-1
    // cell of tracker 40 and reports it until the threshold confirms the cell,
    // and automatic repair then takes test group 10 under quiesce.
    begin
      logic [TrkBits-1:0] seen, want;
      logic [31:0] status, causes, threshold, value, mask, done_before, fail_before, status_before;
      logic [31:0] mem_before  [4];
      logic [31:0] spare_status[4];
      logic [19:0] rec;
      logic        err;
      bit          found;
      int ram, ram_addr, ram_bit, addr, location, outcome, base, bad;
      string first;
      addr      = CellRow * 4 + CellCol;
      threshold = ecc_words[EccThreshold];
      apb_write(`ABR_CTRL_OFFSET, 1 << `ABR_CTRL_PASSES_SHIFT, 1'b0);
      poll_clear(`ABR_STATUS_OFFSET, `ABR_STATUS_QACK_MASK, 16, status);
      check("STATUS.QACK falls after the quiesce", (status & `ABR_STATUS_QACK_MASK) === 0,
            $sformatf("STATUS 0x%08h", status));
      expect_reg("ECC_CTRL after the second power-up", `ABR_ECC_CTRL_OFFSET, `ABR_ECC_CTRL_RESET,
                 '1);
      expect_ecc_counts("ECC log after the second power-up", 0, 0, 0);

      // Stuck cell under known words
      find_cell(CellMem, addr, CellBit, CellProbeBit, found, ram, ram_addr, ram_bit);
      check("macro cell of the reported bit found", found, "no single macro bit follows the bit");
      for (int col = 0; col < 4; col++)
      trk_access(CellMem, 1'b1, CellRow * 4 + col, cell_word(col));
      trk_access(CellMem, 1'b1, OtherRow * 4 + 1, other_word());
      if (found) begin
        fault_ram  = ram;
        fault_addr = ram_addr;
        fault_bit  = ram_bit;
      end
      @(posedge clk_i);
      want          = cell_word(CellCol);
      want[CellBit] = 1'b1;
      trk_read(CellMem, addr, seen);
      check("stuck cell of tracker 40 seen at the functional port", seen === want, $sformatf(
            "read %h, expected %h", seen, want));

      // Records below the threshold, then the one that confirms
      apb_write(`ABR_IRQ_STATUS_OFFSET, IrqAll, 1'b0);
      apb_write(`ABR_IRQ_ENABLE_OFFSET, 0, 1'b0);
      apb_write(`ABR_ECC_CTRL_OFFSET,
                `ABR_ECC_CTRL_LOG_EN_MASK | (threshold << `ABR_ECC_CTRL_THRESHOLD_SHIFT), 1'b0);
      ecc_send("records below the threshold", CellMem, addr, CellBit, ecc_words[EccRecords] - 1);
      repeat (4) @(negedge clk_i);
      expect_entry("below the threshold", 0, ecc_words[EccCounting], ecc_words[EccCounting+1]);
      expect_ecc_counts("below the threshold", ecc_words[EccCounting+2], ecc_words[EccCounting+3],
                        ecc_words[EccCounting+4]);
      ecc_send("confirming record", CellMem, addr, CellBit, 1);
      repeat (4) @(negedge clk_i);
      expect_entry("confirmed", 0, ecc_words[EccConfirmed], ecc_words[EccConfirmed+1]);
      expect_ecc_counts("confirmed", ecc_words[EccConfirmed+2], ecc_words[EccConfirmed+3],
                        ecc_words[EccConfirmed+4]);
      expect_reg("IRQ_STATUS after the confirmation", `ABR_IRQ_STATUS_OFFSET, ecc_words[EccCauses],
                 IrqAll);
      check("no quiesce request with automatic repair off", quiesce_req_o === 1'b0, $sformatf(
            "quiesce_req_o %b", quiesce_req_o));

      // A run-time repair keeps every run result
      for (int m = 0; m < 4; m++) mem_status(CellGroupBase + m, mem_before[m]);
      apb_read(`ABR_DONE1_OFFSET, done_before);
      apb_read(`ABR_FAIL1_OFFSET, fail_before);
      apb_read(`ABR_STATUS_OFFSET, status_before);

      // AUTOMATIC REPAIR
      apb_write(`ABR_IRQ_ENABLE_OFFSET,
                `ABR_IRQ_STATUS_ECC_DONE_MASK | `ABR_IRQ_STATUS_ECC_UNREP_MASK |
                    `ABR_IRQ_STATUS_ECC_ABANDONED_MASK,
                1'b0);
      @(negedge clk_i);
      check("irq_o low before the run-time repair", irq_o === 1'b0, $sformatf("irq_o %b", irq_o));
      qreq_rises     = 0;
      qreq_cycles    = 0;
      ecc_stalls     = 0;
      window_unknown = 0;
      repair_window  = 1'b1;
      apb_write(`ABR_ECC_CTRL_OFFSET,
                `ABR_ECC_CTRL_LOG_EN_MASK | `ABR_ECC_CTRL_AUTO_MASK |
                    (threshold << `ABR_ECC_CTRL_THRESHOLD_SHIFT),
                1'b0);
      start_cycle = cycle;
      while (quiesce_req_o !== 1'b1 && cycle - start_cycle < RepairStartLimit) @(negedge clk_i);
      check("quiesce_req_o rises for the run-time repair", quiesce_req_o === 1'b1, $sformatf(
            "low %0d cycles after ECC_CTRL.AUTO was set", cycle - start_cycle));
      note($sformatf(
           "quiesce_req_o rose %0d cycles after ECC_CTRL.AUTO was set", cycle - start_cycle));

      // During the repair
      ecc_send("record of the group under repair", ecc_words[EccBusyRecord],
               ecc_words[EccBusyRecord+1], ecc_words[EccBusyRecord+2], 1);
      expect_reg("STATUS busy and not open during the run-time repair", `ABR_STATUS_OFFSET,
                 `ABR_STATUS_BUSY_MASK | `ABR_STATUS_QREQ_MASK,
                 `ABR_STATUS_BUSY_MASK | `ABR_STATUS_QREQ_MASK | `ABR_STATUS_OPEN_MASK);
      apb_read(`ABR_ECC_STATUS_OFFSET, status);
      value = ecc_words[EccBusyStatus];
      mask  = ecc_words[EccBusyStatus+1];
      check("ECC_STATUS during the run-time repair",
            (status & mask) === (value & mask) && status[`ABR_ECC_STATUS_STEP_SHIFT+:3] >= 3'd2 &&
                status[`ABR_ECC_STATUS_STEP_SHIFT+:3] <= 3'd5,
            $sformatf(
            "0x%08h, expected 0x%08h under mask 0x%08h and STEP 2 to 5", status, value, mask));
      apb(1'b1, `ABR_CMD_OFFSET, `ABR_CMD_START_MASK, 1'b0, status, err);
      check("CMD.START refused during the run-time repair", err === 1'b1, $sformatf(
            "pslverr_o %b", err));

      // End
      while (irq_o !== 1'b1 && cycle - start_cycle < RepairTimeout) @(negedge clk_i);
      check("run-time repair ends with the interrupt", irq_o === 1'b1, $sformatf(
            "no interrupt %0d cycles after ECC_CTRL.AUTO was set", RepairTimeout));
      check("quiesce_req_o low at the end of the run-time repair", quiesce_req_o === 1'b0,
            $sformatf("quiesce_req_o %b", quiesce_req_o));
      note($sformatf(
           "run-time repair took %0d cycles from ECC_CTRL.AUTO to the interrupt, quiesce_req_o high for %0d",
           cycle - start_cycle,
           qreq_cycles
           ));
      repeat (4) @(negedge clk_i);
      repair_window = 1'b0;
      check("one quiesce request for the run-time repair", qreq_rises == 1, $sformatf(
            "%0d rising edges", qreq_rises));
      check("ecc_ready_o high through the run-time repair", ecc_stalls == 0, $sformatf(
            "low or unknown at %0d falling edges", ecc_stalls));
      check("control outputs known through the run-time repair", window_unknown == 0, $sformatf(
            "%0d unknown samples", window_unknown));
      apb_read(`ABR_IRQ_STATUS_OFFSET, causes);
      apb_write(`ABR_IRQ_STATUS_OFFSET, IrqAll, 1'b0);
      @(negedge clk_i);
      check("irq_o falls on the clear of the ECC causes", irq_o === 1'b0, $sformatf(
            "irq_o %b", irq_o));

      // New spare against the outcomes that the model accepts
      poll_clear(`ABR_STATUS_OFFSET, `ABR_STATUS_QACK_MASK, 16, status);
      apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT), 1'b0);
      repeat (4) @(negedge clk_i);
      for (int q = 0; q < 4; q++) begin
        value = ecc_words[EccOutcomes+OutQueries+3*q];
        rec   = value[19:0];
        query(rec, spare_status[q]);
      end
      outcome = -1;
      for (int o = 0; o < ecc_words[EccNumOutcomes]; o++) begin
        bit match;
        match = 1'b1;
        base  = EccOutcomes + OutcomeWords * o;
        for (int q = 0; q < 4; q++) begin
          value = ecc_words[base+OutQueries+3*q+1];
          mask  = ecc_words[base+OutQueries+3*q+2];
          if ((spare_status[q] & mask) !== (value & mask)) match = 1'b0;
        end
        if (match && outcome < 0) outcome = o;
      end
      check("new spare of tracker 40 is one that the model accepts", outcome >= 0, $sformatf(
            "REP_STATUS of local rows 0 and 1 and local columns 0 and 1: 0x%08h 0x%08h 0x%08h 0x%08h",
            spare_status[0],
            spare_status[1],
            spare_status[2],
            spare_status[3]
            ));
      for (int q = 0; q < 4; q++) begin
        status = spare_status[q];
        if ((status & (`ABR_REP_STATUS_EN_MASK | `ABR_REP_STATUS_FUSED_MASK)) ===
            `ABR_REP_STATUS_EN_MASK)
          note($sformatf(
               "memory %0d %s spare %0d serves %0d, not fused",
               CellMem,
               q < 2 ? "row" : "column",
               q % 2,
               status[`ABR_REP_STATUS_ADDR_SHIFT+:9]
               ));
      end
      note($sformatf(
           "the model takes %0d new spare in each of %0d outcomes",
           ecc_words[EccMinSpares],
           ecc_words[EccNumOutcomes]
           ));
      if (outcome < 0) outcome = 0;
      base = EccOutcomes + OutcomeWords * outcome;
      check_queries("after the run-time repair", AfterPowerup, -1, CellMem);
      apb_write(`ABR_CTRL_OFFSET, 1 << `ABR_CTRL_PASSES_SHIFT, 1'b0);

      // Log, counts and causes of that outcome
      for (int i = 0; i < NumEntries; i++)
      expect_entry("after the run-time repair", i, ecc_words[base+OutEntries+2*i],
                   ecc_words[base+OutEntries+2*i+1]);
      expect_ecc_counts("after the run-time repair", ecc_words[base+OutCounts],
                        ecc_words[base+OutCounts+1], ecc_words[base+OutCounts+2]);
      check("IRQ_STATUS after the run-time repair",
            (causes & IrqAll) === ecc_words[base+OutCounts+3], $sformatf(
            "0x%08h, expected 0x%08h", causes, ecc_words[base+OutCounts+3]));
      for (int m = 0; m < 4; m++) begin
        apb_write(`ABR_MEM_SEL_OFFSET, CellGroupBase + m, 1'b0);
        expect_reg($sformatf("ECC_MEM of memory %0d", CellGroupBase + m), `ABR_ECC_MEM_OFFSET,
                   ecc_words[base+OutMemSpares+m], '1);
        apb_read(`ABR_MEM_STATUS_OFFSET, status);
        check($sformatf("MEM_STATUS of memory %0d kept", CellGroupBase + m),
              status === mem_before[m], $sformatf("0x%08h, 0x%08h before", status, mem_before[m]));
      end
      expect_reg("DONE1 kept", `ABR_DONE1_OFFSET, done_before, '1);
      expect_reg("FAIL1 kept", `ABR_FAIL1_OFFSET, fail_before, '1);
      expect_reg("STATUS.STOPPED kept", `ABR_STATUS_OFFSET, status_before,
                 `ABR_STATUS_STOPPED_MASK);

      // Words after the migration, the stuck bit copied as it was read
      bad   = 0;
      first = "";
      for (int word = 0; word < 5; word++) begin
        location = word < 4 ? CellRow * 4 + word : OtherRow * 4 + 1;
        want     = word < 4 ? cell_word(word) : other_word();
        if (word == CellCol) want[CellBit] = 1'b1;
        trk_read(CellMem, location, seen);
        if (seen !== want) begin
          if (bad == 0) first = $sformatf("word %0d reads %h, expected %h", location, seen, want);
          bad++;
        end
      end
      check("tracker 40 words kept through the run-time repair", bad == 0, $sformatf(
            "%0d words differ, first %s", bad, first));

      // Scrub and release
      trk_access(CellMem, 1'b1, addr, cell_word(CellCol));
      trk_read(CellMem, addr, seen);
      check("reported cell served by the new spare after the scrub", seen === cell_word(CellCol),
            $sformatf("read %h, expected %h", seen, cell_word(CellCol)));
      value = ecc_words[base+OutScrub];
      apb_write(`ABR_ECC_CMD_OFFSET,
                `ABR_ECC_CMD_RELEASE_MASK | (value << `ABR_ECC_CMD_INDEX_SHIFT), 1'b0);
      repeat (2) @(negedge clk_i);
      for (int i = 0; i < NumEntries; i++)
      expect_entry("after the release", i, ecc_words[base+OutReleased+2*i],
                   ecc_words[base+OutReleased+2*i+1]);
    end

    // VMIN SWEEP
    // Weak cells go into the trackers of the C model's sweep, each found
    // through the functional port and checked to read its value only below
    // its threshold. The sweep then runs under the quiesce against the
    // bench's regulator.
    begin
      logic [TrkBits-1:0] seen, want;
      logic [31:0] status, word;
      logic err;
      bit   found;
      int mem, addr, bit_pos, ram, ram_addr, ram_bit, start, levels, bad;
      string first;
      for (int w = 0; w < vmin_words[VminNumWeak]; w++) begin
        mem     = vmin_words[VminWeak+WeakWords*w];
        addr    = vmin_words[VminWeak+WeakWords*w+1] * 4 + vmin_words[VminWeak+WeakWords*w+2];
        bit_pos = vmin_words[VminWeak+WeakWords*w+3];
        find_cell(mem, addr, bit_pos, bit_pos + 1, found, ram, ram_addr, ram_bit);
        check($sformatf("macro cell of the weak bit of memory %0d found", mem), found,
              "no single macro bit follows the bit");
        weak_ram[w]       = found ? ram : -1;
        weak_addr[w]      = ram_addr;
        weak_bit[w]       = ram_bit;
        weak_value[w]     = vmin_words[VminWeak+WeakWords*w+5][0];
        weak_threshold[w] = vmin_words[VminWeak+WeakWords*w+4];
      end
      weak_count = vmin_words[VminNumWeak];
      weak_on    = 1'b1;

      // The hook alone, with the bench's supply moved and the design at nominal
      for (int w = 0; w < weak_count; w++) begin
        mem           = vmin_words[VminWeak+WeakWords*w];
        addr          = vmin_words[VminWeak+WeakWords*w+1] * 4 + vmin_words[VminWeak+WeakWords*w+2];
        bit_pos       = vmin_words[VminWeak+WeakWords*w+3];
        want          = TrkBits'(pattern(mem, 30));
        want[bit_pos] = ~weak_value[w];
        trk_access(mem, 1'b1, addr, want);
        supply_present = weak_threshold[w];
        trk_read(mem, addr, seen);
        check($sformatf("weak cell of memory %0d good at its threshold", mem), seen === want,
              $sformatf("read %h, expected %h", seen, want));
        supply_present = weak_threshold[w] - 1;
        trk_read(mem, addr, seen);
        want[bit_pos] = weak_value[w];
        check($sformatf("weak cell of memory %0d reads %0d below its threshold", mem, weak_value[w]
              ), seen === want, $sformatf("read %h, expected %h", seen, want));
        supply_present = LevelNominal;
      end

      // Start under the quiesce
      apb_write(`ABR_IRQ_STATUS_OFFSET, IrqAll | `ABR_IRQ_STATUS_VMIN_DONE_MASK, 1'b0);
      apb_write(`ABR_IRQ_ENABLE_OFFSET, `ABR_IRQ_STATUS_VMIN_DONE_MASK, 1'b0);
      apb_write(`ABR_CTRL_OFFSET, `ABR_CTRL_SWQ_MASK | (1 << `ABR_CTRL_PASSES_SHIFT), 1'b0);
      for (int i = 0; i < 16; i++) begin
        apb_read(`ABR_STATUS_OFFSET, status);
        if (status[`ABR_STATUS_OPEN_SHIFT] === 1'b1) break;
      end
      check("STATUS.OPEN before the sweep", status[`ABR_STATUS_OPEN_SHIFT] === 1'b1, $sformatf(
            "STATUS 0x%08h", status));
      apb_write(`ABR_MEM_EN0_OFFSET, vmin_words[VminMemEn], 1'b0);
      apb_write(`ABR_MEM_EN1_OFFSET, vmin_words[VminMemEn+1], 1'b0);
      apb_write(`ABR_ALGO_OFFSET, vmin_words[VminAlgo], 1'b0);
      apb_write(`ABR_RUNOPT_OFFSET, vmin_words[VminRunopt], 1'b0);
      expect_reg(
          "VMIN_STATUS nominal and idle before the sweep", `ABR_VMIN_STATUS_OFFSET,
          `ABR_VMIN_STATUS_NOMINAL_MASK,
          `ABR_VMIN_STATUS_NOMINAL_MASK | `ABR_VMIN_STATUS_BUSY_MASK | `ABR_VMIN_STATUS_STEP_MASK);
      @(negedge clk_i);
      check("irq_o low before the sweep", irq_o === 1'b0, $sformatf("irq_o %b", irq_o));
      reg_requests    = 0;
      reg_level_moves = 0;
      reg_rise_acked  = 0;
      reg_rise_early  = 0;
      sweep_window    = 1'b1;
      apb(1'b1, `ABR_VMIN_CTRL_OFFSET, vmin_words[VminCtrl] | `ABR_VMIN_CTRL_START_MASK, 1'b0, word,
          err);
      start = cycle;
      check("VMIN_CTRL.START accepted under the quiesce", err === 1'b0, $sformatf(
            "pslverr_o %b", err));
      expect_reg("VMIN_STATUS busy after the start", `ABR_VMIN_STATUS_OFFSET,
                 `ABR_VMIN_STATUS_BUSY_MASK,
                 `ABR_VMIN_STATUS_BUSY_MASK | `ABR_VMIN_STATUS_OUTCOME_MASK);

      // End
      while (irq_o !== 1'b1 && cycle - start < SweepTimeout) @(negedge clk_i);
      check("sweep ends with the interrupt", irq_o === 1'b1, $sformatf(
            "no interrupt %0d cycles after the start", SweepTimeout));
      note($sformatf(
           "sweep took %0d cycles, %0d level requests, shortest request low time %0d cycles",
           cycle - start,
           reg_requests,
           reg_min_gap
           ));
      expect_reg("VMIN_STATUS after the sweep", `ABR_VMIN_STATUS_OFFSET, vmin_words[VminStatus],
                 '1);
      expect_reg(
          "IRQ_STATUS.VMIN_DONE and DONE after the sweep", `ABR_IRQ_STATUS_OFFSET,
          `ABR_IRQ_STATUS_VMIN_DONE_MASK | `ABR_IRQ_STATUS_DONE_MASK,
          `ABR_IRQ_STATUS_VMIN_DONE_MASK | `ABR_IRQ_STATUS_DONE_MASK | `ABR_IRQ_STATUS_UNREP_MASK);
      expect_reg("sweep DONE0", `ABR_DONE0_OFFSET, vmin_words[VminSummary], '1);
      expect_reg("sweep DONE1", `ABR_DONE1_OFFSET, vmin_words[VminSummary+1], '1);
      expect_reg("sweep FAIL0", `ABR_FAIL0_OFFSET, vmin_words[VminSummary+2], '1);
      expect_reg("sweep FAIL1", `ABR_FAIL1_OFFSET, vmin_words[VminSummary+3], '1);
      for (int m = 0; m < vmin_words[VminNumMems]; m++) begin
        mem = vmin_words[VminMems+3*m];
        apb_write(`ABR_MEM_SEL_OFFSET, mem, 1'b0);
        expect_reg($sformatf("VMIN_LOG of memory %0d", mem), `ABR_VMIN_LOG_OFFSET,
                   vmin_words[VminMems+3*m+1], '1);
        apb_read(`ABR_MEM_STATUS_OFFSET, status);
        check($sformatf("sweep MEM_STATUS of memory %0d state %0d", mem, vmin_words[VminMems+3*m+2]
              ), status[`ABR_MEM_STATUS_STATE_SHIFT+:3] === 3'(vmin_words[VminMems+3*m+2]),
              $sformatf("MEM_STATUS 0x%08h", status));
      end
      expect_reg("VMIN_CTRL keeps the settings", `ABR_VMIN_CTRL_OFFSET, vmin_words[VminCtrl],
                 VminSettings);

      // Regulator side
      levels = vmin_words[VminNumLevels];
      bad    = 0;
      first  = "";
      for (int i = 0; i < levels && i < reg_requests && i < MaxLevels; i++) begin
        if (reg_seen[i] != vmin_words[VminLevels+i]) begin
          if (bad == 0)
            first = $sformatf(
                "request %0d at level %0d, expected %0d", i, reg_seen[i], vmin_words[VminLevels+i]
            );
          bad++;
        end
      end
      check("levels requested as the model sweeps", reg_requests == levels && bad == 0, $sformatf(
            "%0d requests, %0d expected, %0d levels differ, first %s",
            reg_requests,
            levels,
            bad,
            first
            ));
      check("supply_level_o stable and known while supply_req_o is high", reg_level_moves == 0,
            $sformatf("changed or unknown at %0d falling edges", reg_level_moves));
      check("supply_req_o never rises with the acknowledge high", reg_rise_acked == 0, $sformatf(
            "%0d rises", reg_rise_acked));
      check("supply_req_o rises only after the nominal wait", reg_rise_early == 0, $sformatf(
            "%0d rises within %0d cycles of the fall, shortest %0d",
            reg_rise_early,
            NominalWait,
            reg_min_gap
            ));
      check("supply_req_o low and the supply nominal after the sweep",
            supply_req_o === 1'b0 && supply_ack_i === 1'b0 && supply_present == LevelNominal,
            $sformatf(
            "supply_req_o %b supply_ack_i %b level %0d", supply_req_o, supply_ack_i, supply_present
            ));
      apb_write(`ABR_IRQ_STATUS_OFFSET, IrqAll | `ABR_IRQ_STATUS_VMIN_DONE_MASK, 1'b0);
      @(negedge clk_i);
      check("irq_o falls on the clear of VMIN_DONE", irq_o === 1'b0, $sformatf("irq_o %b", irq_o));
      sweep_window = 1'b0;
      weak_on      = 1'b0;
    end

    // ROM SIGNATURE AND CAM TESTS
    // The ROM and CAM faults of the model are placed, the ROMs are read and
    // every CAM entry is written invalid at the functional ports. One run
    // then tests both ROMs and a second run CAMs 2 and 3, each against the
    // model's registers. The second run leaves the ROM signature as it is.
    begin
      logic [          RomBits-1:0] seen;
      logic [NumCam*CamEntries-1:0] match;
      int rom, addr, inst, kind, hook, value, bad;
      string first;
      rom_flip(romcam_words[RcRomFault], romcam_words[RcRomFault+1], romcam_words[RcRomFault+2]);
      inst  = romcam_words[RcCamFault];
      kind  = romcam_words[RcCamFault+1];
      value = romcam_words[RcCamFault+4];
      case (kind)
        ModelCamCell, ModelCamValid: hook = HookCell;
        ModelCamMatch, ModelCamMismatch: hook = HookCompare;
        ModelCamLine0, ModelCamLine1: hook = HookLine;
        default: hook = 0;
      endcase
      if (kind == ModelCamMatch) value = 1;
      if (kind == ModelCamMismatch || kind == ModelCamLine0) value = 0;
      if (kind == ModelCamLine1) value = 1;
      check("CAM fault of the model has a hook", hook != 0, $sformatf("model fault kind %0d", kind
            ));
      cam_hook(inst - NumRom, hook, romcam_words[RcCamFault+2],
               kind == ModelCamValid ? CamValidBit : romcam_words[RcCamFault+3], value[0]);
      note($sformatf(
           "ROM %0d word %0d bit %0d inverted, CAM %0d entry %0d model fault %0d bit %0d value %0d",
           romcam_words[RcRomFault],
           romcam_words[RcRomFault+1],
           romcam_words[RcRomFault+2],
           inst,
           romcam_words[RcCamFault+2],
           kind,
           romcam_words[RcCamFault+3],
           romcam_words[RcCamFault+4]
           ));

      // ROM port
      for (int r = 0; r < romcam_words[RcNumReads]; r++) begin
        rom  = romcam_words[RcReads+RcReadWords*r];
        addr = romcam_words[RcReads+RcReadWords*r+1];
        rom_read(rom, addr, seen);
        check($sformatf("ROM %0d port read of word %0d", rom, addr),
              seen === {romcam_words[RcReads+RcReadWords*r+3], romcam_words[RcReads+RcReadWords*r+2]},
              $sformatf(
              "read %h, expected %h",
              seen,
              {
                romcam_words[RcReads+RcReadWords*r+3], romcam_words[RcReads+RcReadWords*r+2]
              }
              ));
      end
      repeat (3) @(negedge clk_i);
      check("ROM port holds its last read", rom_rdata_o[rom*RomBits+:RomBits] === seen, $sformatf(
            "reads %h, %h before", rom_rdata_o[rom*RomBits+:RomBits], seen));

      // CAM port: every entry written invalid, which never matches, then a
      // write seen by the next search
      for (int e = 0; e < CamEntries; e++) cam_write_all(e, '0, 1'b0);
      cam_search_all('0, match);
      check("no CAM entry matches after the clear at the port", match === '0, $sformatf(
            "match vectors %h", match));
      cam_write_all(5, 48'h5A5A_0F0F_1234, 1'b1);
      cam_search_all(48'h5A5A_0F0F_1234, match);
      bad = 0;
      for (int c = 0; c < NumCam; c++)
      if (match[c*CamEntries+:CamEntries] !== CamEntries'(1) << 5) bad++;
      check("CAM port write seen by the next search", bad == 0, $sformatf("match vectors %h", match
            ));
      cam_write_all(5, '0, 1'b0);
      cam_search_all(48'h5A5A_0F0F_1234, match);
      check("CAM port invalid write seen by the next search", match === '0, $sformatf(
            "match vectors %h", match));

      // ROM run
      romcam_run("ROM signature test", RcRomRun);

      // CAM run
      romcam_run("CAM test", RcCamRun);

      // Tested CAMs end with every entry invalid
      cam_search_all('0, match);
      bad   = 0;
      first = "";
      for (int c = 0; c < NumCam; c++) begin
        if (match[c*CamEntries+:CamEntries] !== {romcam_words[RcMatches+2*c+1], romcam_words[RcMatches+2*c]}) begin
          if (bad == 0)
            first = $sformatf(
                "CAM %0d matches %h, expected %h",
                c + NumRom,
                match[c*CamEntries+:CamEntries],
                {
                  romcam_words[RcMatches+2*c+1], romcam_words[RcMatches+2*c]
                }
            );
          bad++;
        end
      end
      check("CAM port search of zero after the runs", bad == 0, first);
      expect_reg("STATUS after group 12", `ABR_STATUS_OFFSET, 0,
                 `ABR_STATUS_BUSY_MASK | `ABR_STATUS_STOPPED_MASK);
    end

    // OUTPUTS OVER THE WHOLE TEST
    apb_write(`ABR_CTRL_OFFSET, 1 << `ABR_CTRL_PASSES_SHIFT, 1'b0);
    repeat (8) @(negedge clk_i);
    monitor_on = 1'b0;
    for (int i = 0; i < NumCtrl; i++)
    check({ctrl_name[i], " known after the reset release"}, ctrl_unknown[i] == 0, $sformatf(
          "unknown at %0d falling edges, first in cycle %0d", ctrl_unknown[i], ctrl_first[i]));
    check("ready_o follows repair_loaded_o", ready_mismatch == 0, $sformatf(
          "differs at %0d falling edges", ready_mismatch));
    check("tdo_o low while tdo_en_o is low", tdo_mismatch == 0, $sformatf(
          "high at %0d falling edges", tdo_mismatch));
    check("supply_req_o low outside the sweep", supply_high == 0, $sformatf(
          "high or unknown at %0d falling edges", supply_high));
    check("no fuse program strobe after programming",
          fuse_strobes == repair_words[RepPulses] && fuse_pulse == 0, $sformatf(
          "%0d strobes, %0d from programming", fuse_strobes, repair_words[RepPulses]));
    finish_run();
  end

endmodule
