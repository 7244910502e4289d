module abr_tb
  import abr_pkg::*;
#(
    // Build options of the design under test, set with -G for a bench variant
    parameter int unsigned NumLanes    = 2,
    parameter bit          HasSelftest = 1'b1,
    parameter bit          HasFuseProg = 1'b1,
    parameter bit          HasDump     = 1'b1,
    parameter bit          HasEccLog   = 1'b1,
    parameter bit          HasVmin     = 1'b1,
    parameter bit          HasRomCam   = 1'b1,
    parameter int unsigned GroupCap    = 2000
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned TbLanes = NumLanes;
  localparam int unsigned FuseWords = 128;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegFeature = 12'h004;
  localparam logic [11:0] RegCmd = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegBudget = 12'h014;
  localparam logic [11:0] RegAlgo = 12'h018;
  localparam logic [11:0] RegRunopt = 12'h01C;
  localparam logic [11:0] RegRetention = 12'h020;
  localparam logic [11:0] RegUcAddr = 12'h024;
  localparam logic [11:0] RegUcData = 12'h028;
  localparam logic [11:0] RegMemEn0 = 12'h030;
  localparam logic [11:0] RegMemEn1 = 12'h034;
  localparam logic [11:0] RegDone0 = 12'h040;
  localparam logic [11:0] RegDone1 = 12'h044;
  localparam logic [11:0] RegFail0 = 12'h048;
  localparam logic [11:0] RegFail1 = 12'h04C;
  localparam logic [11:0] RegMemSel = 12'h050;
  localparam logic [11:0] RegMemStatus = 12'h054;
  localparam logic [11:0] RegRepWr = 12'h060;
  localparam logic [11:0] RegRepSel = 12'h064;
  localparam logic [11:0] RegRepStatus = 12'h068;
  localparam logic [11:0] RegIrqStatus = 12'h070;
  localparam logic [11:0] RegIrqEnable = 12'h074;
  localparam logic [11:0] RegPowerupCycles = 12'h078;
  localparam logic [11:0] RegAnalysisCycles = 12'h07C;
  localparam logic [11:0] RegFuseCtrl = 12'h080;
  localparam logic [11:0] RegFuseStatus = 12'h084;
  localparam logic [11:0] RegFusePulse = 12'h088;
  localparam logic [11:0] RegChainCtrl = 12'h090;
  localparam logic [11:0] RegChainData = 12'h094;
  localparam logic [11:0] RegChainStatus = 12'h098;
  localparam logic [11:0] RegDumpCtrl = 12'h0A0;
  localparam logic [11:0] RegDumpData = 12'h0A4;
  localparam logic [11:0] RegDumpStatus = 12'h0A8;
  localparam logic [11:0] RegIstCtrl = 12'h0B0;
  localparam logic [11:0] RegIstStatus = 12'h0B4;

  // STATUS BITS
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusLoaded = 1;
  localparam int unsigned StatusReady = 2;
  localparam int unsigned StatusQreq = 3;
  localparam int unsigned StatusQack = 4;
  localparam int unsigned StatusOpen = 5;
  localparam int unsigned StatusRecBusy = 6;
  localparam int unsigned StatusStopped = 7;

  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqRefused = 1;
  localparam int unsigned IrqUnrep = 2;
  localparam int unsigned IrqLoaded = 3;

  localparam int unsigned IstBusy = 0;
  localparam int unsigned IstSelftestDone = 1;
  localparam int unsigned IstSelftestFail = 2;
  localparam int unsigned IstDone = 3;
  localparam int unsigned IstTimeout = 4;
  localparam int unsigned IstStopped = 5;
  localparam int unsigned IstFail = 6;

  // CLOCKS
  logic clk = 1'b0;
  logic tck = 1'b0;
  always #1.25 clk = ~clk;
  always #10 tck = ~tck;

  // DUT SIGNALS
  logic               rst_n = 1'b1;
  logic               psel = 1'b0;
  logic               penable = 1'b0;
  logic               pwrite = 1'b0;
  logic [11:0]        paddr = '0;
  logic [31:0]        pwdata = '0;
  logic [ 3:0]        pstrb = '0;
  logic [ 2:0]        pprot = '0;
  logic               pready;
  logic [31:0]        prdata;
  logic               pslverr;
  logic               trst_n = 1'b1;
  logic               tms = 1'b1;
  logic               tdi = 1'b0;
  logic               tdo;
  logic               tdo_en;
  logic [ 6:0]        fuse_addr;
  logic               fuse_rd;
  logic               fuse_prog;
  logic [31:0]        fuse_wdata;
  logic [31:0]        fuse_rdata = '0;
  logic               quiesce_req;
  logic               quiesce_ack = 1'b0;
  logic               selftest_strap = 1'b0;
  logic               ready;
  logic               repair_loaded;
  logic               irq;
  logic               ecc_valid = 1'b0;
  logic               ecc_ready;
  logic [ 5:0]        ecc_mem = '0;
  logic [10:0]        ecc_addr = '0;
  logic [ 7:0]        ecc_bit = '0;
  logic               ecc_uncorr = 1'b0;
  logic               supply_req;
  logic [ 5:0]        supply_level;
  logic               supply_ack = 1'b0;

  logic [31:0]        tag_en;
  logic [31:0]        tag_we;
  logic [31:0][ 10:0] tag_addr;
  logic [31:0][ 79:0] tag_wdata;
  logic [31:0][ 79:0] tag_rdata;
  logic [ 7:0]        dbuf_en;
  logic [ 7:0]        dbuf_we;
  logic [ 7:0][  8:0] dbuf_addr;
  logic [ 7:0][143:0] dbuf_wdata;
  logic [ 7:0][143:0] dbuf_rdata;
  logic [ 7:0]        trk_en;
  logic [ 7:0]        trk_we;
  logic [ 7:0][  7:0] trk_addr;
  logic [ 7:0][ 95:0] trk_wdata;
  logic [ 7:0][ 95:0] trk_rdata;

  // Signatures of the fault-free ROM images
  `include "abr_rom_signature.svh"

  // ROM and CAM functional ports
  logic [NumRoms-1:0][   abr_romcam_pkg::RomBits-1:0] rom_rdata;
  logic [NumCams-1:0][abr_romcam_pkg::CamEntries-1:0] cam_match;

  `include "abr_rc_port.svh"

abr_top #(
      .NumLanes    (NumLanes),
      .HasSelftest (HasSelftest),
      .HasFuseProg (HasFuseProg),
      .HasDump     (HasDump),
      .HasEccLog   (HasEccLog),
      .HasVmin     (HasVmin),
      .HasRomCam   (HasRomCam),
      .GroupCap    (GroupCap),
      .RomSignature(TbRomSignature)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .tck_i           (tck),
      .trst_ni         (trst_n),
      .tms_i           (tms),
      .tdi_i           (tdi),
      .tdo_o           (tdo),
      .tdo_en_o        (tdo_en),
      .fuse_addr_o     (fuse_addr),
      .fuse_rd_o       (fuse_rd),
      .fuse_prog_o     (fuse_prog),
      .fuse_wdata_o    (fuse_wdata),
      .fuse_rdata_i    (fuse_rdata),
      .quiesce_req_o   (quiesce_req),
      .quiesce_ack_i   (quiesce_ack),
      .selftest_strap_i(selftest_strap),
      .ready_o         (ready),
      .repair_loaded_o (repair_loaded),
      .irq_o           (irq),
      .ecc_valid_i     (ecc_valid),
      .ecc_ready_o     (ecc_ready),
      .ecc_mem_i       (ecc_mem),
      .ecc_addr_i      (ecc_addr),
      .ecc_bit_i       (ecc_bit),
      .ecc_uncorr_i    (ecc_uncorr),
      .rom_en_i        (rc_fn_rom_en),
      .rom_addr_i      (rc_fn_rom_addr),
      .rom_rdata_o     (rom_rdata),
      .cam_we_i        (rc_fn_cam_we),
      .cam_wentry_i    (rc_fn_cam_wentry),
      .cam_wdata_i     (rc_fn_cam_wdata),
      .cam_wvalid_i    (rc_fn_cam_wvalid),
      .cam_search_i    (rc_fn_cam_find),
      .cam_key_i       (rc_fn_cam_key),
      .cam_match_o     (cam_match),
      .supply_req_o    (supply_req),
      .supply_level_o  (supply_level),
      .supply_ack_i    (supply_ack),
      .tag_en_i        (tag_en),
      .tag_we_i        (tag_we),
      .tag_addr_i      (tag_addr),
      .tag_wdata_i     (tag_wdata),
      .tag_rdata_o     (tag_rdata),
      .dbuf_en_i       (dbuf_en),
      .dbuf_we_i       (dbuf_we),
      .dbuf_addr_i     (dbuf_addr),
      .dbuf_wdata_i    (dbuf_wdata),
      .dbuf_rdata_o    (dbuf_rdata),
      .trk_en_i        (trk_en),
      .trk_we_i        (trk_we),
      .trk_addr_i      (trk_addr),
      .trk_wdata_i     (trk_wdata),
      .trk_rdata_o     (trk_rdata)
  );

  // VERDICT AND WATCHDOG
  string           test_name = "";
  int unsigned     error_count = 0;
  string           first_error = "";
  bit              verdict_given = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 4_000_000;
  bit              verbose = 1'b0;

  // Comparisons are counted by kind. A test passes only with no error and at
  // least one check of its own. Those of the bench's access tasks and of the
  // cycle monitors are shown apart and never satisfy that rule.
  longint unsigned check_count = 0;
  longint unsigned access_check_count = 0;
  longint unsigned monitor_check_count = 0;

  function automatic void tb_verdict();
    if (verdict_given) return;
    verdict_given = 1'b1;
    $display("%s: %0d checks of the test, %0d by the access tasks, %0d by the cycle monitors",
             test_name, check_count, access_check_count, monitor_check_count);
    if (error_count == 0 && check_count != 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      if (error_count == 0) first_error = "nothing checked";
      $display("TEST FAILED %s: %s", test_name, first_error);
      $fatal(1, "%0d errors, %0d checks of the test", error_count, check_count);
    end
  endfunction

  function automatic void tb_error(input string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // CHECKS
  function automatic void tb_check(input bit ok, input string msg);
    check_count++;
    if (!ok) tb_error(msg);
  endfunction

  // A comparison written as the condition of its own error, counted
  function automatic bit tb_mismatch(input bit differs);
    check_count++;
    return differs;
  endfunction

  function automatic bit tb_access_mismatch(input bit differs);
    access_check_count++;
    return differs;
  endfunction

  function automatic bit tb_monitor_mismatch(input bit differs);
    monitor_check_count++;
    return differs;
  endfunction

  function automatic void tb_fatal(input string msg);
    tb_error(msg);
    tb_verdict();
  endfunction

  function automatic void tb_info(input string msg);
    if (verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit && !verdict_given)
      tb_fatal($sformatf("watchdog after %0d cycles", cycle));
  end

  // MEMORY GEOMETRY
  function automatic int unsigned mem_rows(input int unsigned mem);
    return int'(shape_rows(mem_shape(MemW'(mem))));
  endfunction

  function automatic int unsigned mem_bits(input int unsigned mem);
    return int'(shape_bits(mem_shape(MemW'(mem))));
  endfunction

  function automatic int unsigned mem_words(input int unsigned mem);
    return mem_rows(mem) * ColMux;
  endfunction

  function automatic logic [MaxLogBits-1:0] mem_mask(input int unsigned mem);
    return (MaxLogBits'(1) << mem_bits(mem)) - 1;
  endfunction

  // C MODEL
  // Imported under testbench names so that test families may import the same
  // functions under their own names.
  import "DPI-C" abr_dpi_mem_fill = function void tb_dpi_mem_fill(
    input int mem,
    input int mode,
    input int seed);
  import "DPI-C" abr_dpi_fault_clear = function void tb_dpi_fault_clear(input int mem);
  import "DPI-C" abr_dpi_fault_count = function int tb_dpi_fault_count(input int mem);
  import "DPI-C" abr_dpi_fault_stuck = function int tb_dpi_fault_stuck(
    input int mem,
    input int row,
    input int col,
    input int bit_pos,
    input int value);
  import "DPI-C" abr_dpi_fault_decoder = function int tb_dpi_fault_decoder(
    input int mem,
    input int col_select,
    input int kind,
    input int from,
    input int to,
    input int value);
  import "DPI-C" abr_dpi_bad_accesses = function int tb_dpi_bad_accesses();

  `include "abr_fuse_macro.svh"

  // HOME NODE
  // The home node uses the memories once ready_o is high, stops its traffic as
  // soon as it sees the quiesce request and acknowledges hn_ack_delay cycles later.
  // With hn_ack_hold set it keeps acknowledging after the request falls, until
  // the first edge after the hold is cleared.
  int unsigned hn_ack_delay = 4;
  bit          hn_ack_enable = 1'b1;
  bit          hn_ack_hold = 1'b0;
  int unsigned hn_ack_count = 0;
  logic        hn_quiet;

  assign hn_quiet = quiesce_req | quiesce_ack;

  always @(posedge clk) begin
    if (quiesce_req && hn_ack_enable) begin
      if (hn_ack_count >= hn_ack_delay) quiesce_ack <= 1'b1;
      else hn_ack_count <= hn_ack_count + 1;
    end else if (hn_ack_hold && quiesce_ack) begin
      hn_ack_count <= 0;
    end else begin
      hn_ack_count <= 0;
      quiesce_ack  <= 1'b0;
    end
  end

  // FUNCTIONAL PORTS
  // One access per memory and cycle, driven after a rising edge and sampled
  // at the next one. Writes go into a shadow copy keyed by {memory, address};
  // a read of a shadowed word is checked in the following cycle.
  bit fn_enable = 1'b0;
  bit fn_need_ready = 1'b1;
  logic [NumMems-1:0] fn_allow = '1;
  int unsigned fn_rate = 50;
  int unsigned fn_hot_rate = 50;
  int fn_hot_rows[NumMems][$];
  logic [MaxLogBits-1:0] fn_shadow[int];
  int fn_written[NumMems][$];
  longint unsigned fn_reads_checked[NumMems];
  longint unsigned fn_writes_done[NumMems];
  longint unsigned fn_errors = 0;
  logic [NumMems-1:0] fn_mem_errors = '0;
  bit fn_quiet = 1'b0;  // count mismatches without failing
  longint unsigned fn_zero_checks = 0;
  // Loops over memories run to a variable bound so the compiler keeps them rolled.
  int unsigned tb_mems = NumMems;

  logic [NumMems-1:0] fn_en;
  logic [NumMems-1:0] fn_we;
  logic [10:0] fn_addr[NumMems];
  logic [MaxLogBits-1:0] fn_wdata[NumMems];
  logic [NumMems-1:0] fn_chk;
  logic [MaxLogBits-1:0] fn_expect[NumMems];
  logic core_up_q = 1'b0;

  initial begin
    fn_en  = '0;
    fn_we  = '0;
    fn_chk = '0;
    for (int m = 0; m < NumMems; m++) begin
      fn_addr[m]          = '0;
      fn_wdata[m]         = '0;
      fn_expect[m]        = '0;
      fn_reads_checked[m] = 0;
      fn_writes_done[m]   = 0;
    end
  end

  for (genvar m = 0; m < NumTagMems; m++) begin : g_fn_tag
    assign tag_en[m]    = fn_en[m];
    assign tag_we[m]    = fn_we[m];
    assign tag_addr[m]  = fn_addr[m][TagAddrW-1:0];
    assign tag_wdata[m] = fn_wdata[m][TagBits-1:0];
  end
  for (genvar m = 0; m < NumDbufMems; m++) begin : g_fn_dbuf
    assign dbuf_en[m]    = fn_en[FirstDbufMem+m];
    assign dbuf_we[m]    = fn_we[FirstDbufMem+m];
    assign dbuf_addr[m]  = fn_addr[FirstDbufMem+m][DbufAddrW-1:0];
    assign dbuf_wdata[m] = fn_wdata[FirstDbufMem+m][DbufBits-1:0];
  end
  for (genvar m = 0; m < NumTrkMems; m++) begin : g_fn_trk
    assign trk_en[m]    = fn_en[FirstTrkMem+m];
    assign trk_we[m]    = fn_we[FirstTrkMem+m];
    assign trk_addr[m]  = fn_addr[FirstTrkMem+m][TrkAddrW-1:0];
    assign trk_wdata[m] = fn_wdata[FirstTrkMem+m][TrkBits-1:0];
  end

  function automatic logic [MaxLogBits-1:0] fn_rdata(input int unsigned mem);
    if (mem < FirstDbufMem) return MaxLogBits'(tag_rdata[mem]);
    if (mem < FirstTrkMem) return MaxLogBits'(dbuf_rdata[mem-FirstDbufMem]);
    return MaxLogBits'(trk_rdata[mem-FirstTrkMem]);
  endfunction

  function automatic int fn_key(input int unsigned mem, input int unsigned addr);
    return int'(mem * 4096 + addr);
  endfunction

  function automatic logic [MaxLogBits-1:0] fn_random_word(input int unsigned mem);
    logic [MaxLogBits-1:0] word;
    for (int k = 0; k < MaxLogBits; k += 32) word[k+:32] = $urandom;
    return word & mem_mask(mem);
  endfunction

  function automatic int unsigned fn_pick_addr(input int unsigned mem);
    int unsigned row;
    if (fn_hot_rows[mem].size() != 0 && ($urandom % 100) < fn_hot_rate)
      row = fn_hot_rows[mem][$urandom%fn_hot_rows[mem].size()];
    else row = $urandom % mem_rows(mem);
    return row * ColMux + ($urandom % ColMux);
  endfunction

  // Direct accesses bypass the shadow copy
  bit                           fn_direct_req = 1'b0;
  int unsigned                  fn_direct_mem;
  bit                           fn_direct_we;
  int unsigned                  fn_direct_addr;
  logic        [MaxLogBits-1:0] fn_direct_wdata;
  logic        [   NumMems-1:0] fn_is_direct = '0;
  bit                           fn_during_reset = 1'b0;
  bit                           fn_check_reset_zero = 1'b0;

  // Outcome of every direct access, kept while fn_direct_trace is set
  typedef enum int {
    FnDropped,
    FnCarried,
    FnUnsure
  } fn_outcome_e;

  typedef struct {
    int unsigned           mem;
    bit                    we;
    int unsigned           addr;
    logic [MaxLogBits-1:0] wdata;
    fn_outcome_e           outcome;
    longint unsigned       cycle;
    bit                    in_reset;  // rst_ni low at the edge
  } fn_direct_t;

  typedef fn_direct_t fn_direct_log_t[$];

  bit             fn_direct_trace = 1'b0;
  fn_direct_log_t fn_direct_log;

  // RESET RULE
  // An access sampled at an edge is carried out when reset is released and
  // the core was up in the previous cycle. The first edge that samples rst_ni
  // low still carries out the access of its cycle when the edge before it
  // carried out accesses. A read there returns zero, since the core is in
  // reset. Later edges drop every access until the release. One sampled while
  // the synchronized release is still in progress may or may not be carried
  // out, so its address leaves the shadow copy.
  bit             fn_rst_edge_q = 1'b0;  // rst_ni at the last edge
  bit             fn_served_q = 1'b0;
  bit             fn_unsure_q = 1'b0;
  bit             fn_chk_in_reset = 1'b0;  // the checks of this cycle expect zero in reset

  always @(posedge clk) begin
    bit served, unsure, first_in_reset;
    first_in_reset = !rst_n && fn_rst_edge_q;
    served         = (rst_n && core_up_q) || (first_in_reset && fn_served_q);
    unsure         = (rst_n && !core_up_q) || (first_in_reset && fn_unsure_q);
    fn_rst_edge_q  = rst_n;
    fn_served_q    = served;
    fn_unsure_q    = unsure;
    fn_chk_in_reset <= first_in_reset;
    fn_chk          <= '0;
    for (int m = 0; m < tb_mems; m++) begin
      int key;
      key = fn_key(m, 32'(fn_addr[m]));
      if (fn_en[m] && fn_is_direct[m] && fn_direct_trace)
        fn_direct_log.push_back('{m, fn_we[m], int'(fn_addr[m]), fn_wdata[m],
                                served ? FnCarried : unsure ? FnUnsure : FnDropped, cycle, !rst_n});
      if (fn_en[m] && !fn_is_direct[m] && fn_we[m] && (served || unsure)) begin
        if (served) begin
          if (!fn_shadow.exists(key)) fn_written[m].push_back(int'(fn_addr[m]));
          fn_shadow[key] = fn_wdata[m];
          fn_writes_done[m]++;
        end else if (fn_shadow.exists(key)) begin
          fn_shadow.delete(key);
        end
      end else if (fn_en[m] && !fn_is_direct[m] && served && first_in_reset) begin
        fn_chk[m]    <= 1'b1;
        fn_expect[m] <= '0;
      end else if (fn_en[m] && !fn_is_direct[m] && served && fn_shadow.exists(key)) begin
        fn_chk[m]    <= 1'b1;
        fn_expect[m] <= fn_shadow[key];
      end
    end

    fn_is_direct <= '0;
    for (int m = 0; m < tb_mems; m++) begin
      bit go;
      go = fn_enable && fn_allow[m] && (rst_n || fn_during_reset) && !hn_quiet &&
           (ready || !fn_need_ready || !rst_n) && ($urandom % 100) < fn_rate;
      fn_en[m] <= go;
      fn_we[m] <= 1'b0;
      if (go) begin
        if (fn_written[m].size() != 0 && $urandom % 2 == 1) begin
          if (fn_hot_rows[m].size() != 0 && ($urandom % 100) < fn_hot_rate) begin
            int unsigned addr;
            addr = fn_pick_addr(m);
            if (fn_shadow.exists(fn_key(m, addr))) fn_addr[m] <= 11'(addr);
            else fn_addr[m] <= 11'(fn_written[m][$urandom%fn_written[m].size()]);
          end else begin
            fn_addr[m] <= 11'(fn_written[m][$urandom%fn_written[m].size()]);
          end
        end else begin
          fn_we[m]    <= 1'b1;
          fn_addr[m]  <= 11'(fn_pick_addr(m));
          fn_wdata[m] <= fn_random_word(m);
        end
      end
    end
    if (fn_direct_req) begin
      fn_en[fn_direct_mem]        <= 1'b1;
      fn_we[fn_direct_mem]        <= fn_direct_we;
      fn_addr[fn_direct_mem]      <= 11'(fn_direct_addr);
      fn_wdata[fn_direct_mem]     <= fn_direct_wdata & mem_mask(fn_direct_mem);
      fn_is_direct[fn_direct_mem] <= 1'b1;
      fn_direct_req = 1'b0;
    end
  end

  always @(negedge clk) begin
    core_up_q <= rst_n && pready;
    for (int m = 0; m < tb_mems; m++) begin
      if (fn_chk[m] && (fn_chk_in_reset ? !rst_n : rst_n)) begin
        fn_reads_checked[m]++;
        if (tb_monitor_mismatch(fn_rdata(m) !== fn_expect[m])) begin
          fn_errors++;
          fn_mem_errors[m] = 1'b1;
          if (!fn_quiet) fn_report_mismatch(m);
        end
      end
      if (fn_check_reset_zero && !rst_n) begin
        fn_zero_checks++;
        if (tb_monitor_mismatch(fn_rdata(m) !== '0))
          tb_error($sformatf(
                   "functional read data of mem %0d not zero in reset: 0x%0h", m, fn_rdata(m)));
      end
    end
  end

  function automatic void fn_report_mismatch(input int unsigned mem);
    string text;
    text = $sformatf("functional read mem %0d addr 0x%0h: expected 0x%0h", mem, fn_addr_seen(mem),
                     fn_expect[mem]);
    tb_error($sformatf("%s, seen 0x%0h", text, fn_rdata(mem)));
  endfunction

  // Direct access, presented in the cycle after the next rising edge
  function automatic void fn_request(input int unsigned mem, input bit we, input int unsigned addr,
                                     input logic [MaxLogBits-1:0] wdata);
    fn_direct_mem   = mem;
    fn_direct_we    = we;
    fn_direct_addr  = addr;
    fn_direct_wdata = wdata;
    fn_direct_req   = 1'b1;
  endfunction

  // One access outside the shadow copy, read data returned for reads
  task automatic fn_access(input int unsigned mem, input bit we, input int unsigned addr,
                           input logic [MaxLogBits-1:0] wdata, output logic [MaxLogBits-1:0] rdata);
    fn_request(mem, we, addr, wdata);
    wait (!fn_direct_req);
    @(posedge clk);
    @(negedge clk);
    rdata = fn_rdata(mem);
  endtask

  // One direct access presented in cycle at, that is sampled at the edge
  // that ends the cycle. The task returns once the request is made, so calls
  // for consecutive cycles present an access in every cycle.
  task automatic fn_present_at(input int unsigned mem, input bit we, input int unsigned addr,
                               input logic [MaxLogBits-1:0] wdata, input longint unsigned at);
    @(negedge clk);
    while (cycle + 1 < at) @(negedge clk);
    if (cycle + 1 != at || fn_direct_req) begin
      tb_error(
          $sformatf(
          "access to mem %0d not presentable in cycle %0d, requested in cycle %0d", mem, at, cycle
          ));
      return;
    end
    fn_request(mem, we, addr, wdata);
  endtask

  // Address of the read being checked, kept for messages
  logic [10:0] fn_addr_q[NumMems];
  always @(posedge clk) for (int m = 0; m < tb_mems; m++) fn_addr_q[m] <= fn_addr[m];

  function automatic int unsigned fn_addr_seen(input int unsigned mem);
    return int'(fn_addr_q[mem]);
  endfunction

  // Forget the shadow of memories whose contents a March destroyed
  function automatic void fn_forget(input logic [NumMems-1:0] mems);
    for (int m = 0; m < NumMems; m++) begin
      if (mems[m]) begin
        foreach (fn_written[m][i]) fn_shadow.delete(fn_key(m, fn_written[m][i]));
        fn_written[m].delete();
      end
    end
  endfunction

  function automatic void fn_clear_stats();
    for (int m = 0; m < NumMems; m++) begin
      fn_reads_checked[m] = 0;
      fn_writes_done[m]   = 0;
    end
    fn_errors      = 0;
    fn_zero_checks = 0;
    fn_mem_errors  = '0;
  endfunction

  function automatic longint unsigned fn_min_checked(input logic [NumMems-1:0] mems);
    longint unsigned least;
    least = '1;
    for (int m = 0; m < NumMems; m++)
    if (mems[m] && fn_reads_checked[m] < least) least = fn_reads_checked[m];
    return least;
  endfunction

  // RECORD MONITOR
  typedef struct {
    longint unsigned cycle;
    int              lane;
    int              slot;
    abr_fail_rec_t   rec;
  } tb_rec_t;

  tb_rec_t rec_log          [$];
  bit      rec_trace = 1'b0;

  for (genvar l = 0; l < TbLanes; l++) begin : g_rec_mon
    always @(posedge clk) begin
      for (int s = 0; s < MemsPerGroup; s++) begin
        abr_fail_rec_t rec;
        rec = dut.u_test_lanes.g_lane[l].u_lane.u_fail_collect.rec_o[s];
        if (rec.valid) begin
          tb_rec_t entry;
          entry.cycle = cycle;
          entry.lane  = l;
          entry.slot  = s;
          entry.rec   = rec;
          rec_log.push_back(entry);
          if (rec_trace)
            $display(
                "[%0d] REC lane %0d slot %0d mem %0d %s%s row %0d col %0d sum %0h",
                cycle,
                l,
                s,
                rec.mem,
                rec.report ? "report " : "",
                rec.test ? "test" : "retest",
                rec.row,
                rec.col,
                rec.sum
            );
        end
      end
    end
  end

  // ENGINE ACTIVITY
  // Starts and ends of the March engines of every lane, so a test can place a
  // stop or a new fault in a chosen phase of a run.
  int unsigned eng_starts = 0;
  int unsigned eng_ends = 0;

  for (genvar l = 0; l < TbLanes; l++) begin : g_eng_mon
    bit busy_q = 1'b0;
    always @(posedge clk) begin
      bit busy_now;
      busy_now = dut.u_test_lanes.g_lane[l].u_lane.u_engine.busy_o === 1'b1;
      if (busy_now && !busy_q) eng_starts++;
      if (!busy_now && busy_q) eng_ends++;
      busy_q <= busy_now;
    end
  end

  // COLLAR ACTIVITY
  // A memory is active in a cycle when its collar receives a command while
  // selected. The count of active memories is checked against active_limit.
  logic        [NumMems-1:0] collar_active;
  int unsigned               active_limit = 0;
  logic        [NumMems-1:0] active_mask = '1;
  int unsigned               active_max = 0;
  logic        [NumMems-1:0] active_seen = '0;

  for (genvar m = 0; m < NumTagMems; m++) begin : g_act_tag
    assign collar_active[m] = dut.u_memories.g_tag[m].u_collar.sel_i &
        dut.u_memories.g_tag[m].u_collar.cmd_i.valid;
  end
  for (genvar m = 0; m < NumDbufMems; m++) begin : g_act_dbuf
    assign collar_active[FirstDbufMem+m] = dut.u_memories.g_dbuf[m].u_collar.sel_i &
        dut.u_memories.g_dbuf[m].u_collar.cmd_i.valid;
  end
  for (genvar m = 0; m < NumTrkMems; m++) begin : g_act_trk
    assign collar_active[FirstTrkMem+m] = dut.u_memories.g_trk[m].u_collar.sel_i &
        dut.u_memories.g_trk[m].u_collar.cmd_i.valid;
  end

  always @(posedge clk) begin
    int unsigned count;
    count = $countones(collar_active & active_mask);
    if (count > active_max) active_max <= count;
    active_seen <= active_seen | collar_active;
    if (active_limit != 0 && tb_monitor_mismatch(count > active_limit))
      tb_error(
          $sformatf(
          "%0d memories active at once, limit %0d (mask %012h)", count, active_limit, collar_active
          ));
  end

  // MACRO PINS IN A RESET WINDOW
  // The array models judge their pins from every fall of rst_ni to the next
  // rising edge. Each window judged counts as a check and each move found is
  // an error.
  int unsigned pin_windows_seen = 0;

  always @(rst_n) abr_pin_watch_pkg::core_rst_n = rst_n;

  always @(negedge clk) begin
    monitor_check_count += abr_pin_watch_pkg::windows - pin_windows_seen;
    pin_windows_seen = abr_pin_watch_pkg::windows;
    while (abr_pin_watch_pkg::moves.size() != 0)
    tb_error($sformatf("macro pin in a reset window, %s", abr_pin_watch_pkg::moves.pop_front()));
  end

  bit          tb_swq = 1'b0;
  int unsigned apb_waits = 0;

  // TASKS
  // tb_reset(cycles)          assert rst_ni mid-cycle, hold, release at a falling edge
  // tb_idle(cycles)           wait rising edges
  // apb_write(addr, data, err[, strb])   one APB4 write, err = PSLVERR
  // apb_read(addr, data, err)             one APB4 read
  // reg_write(addr, data) / reg_read(addr, data)   expect no PSLVERR
  // reg_expect(addr, value, mask, what)   read and compare masked
  // wait_loaded(limit)         wait for repair_loaded_o
  // mem_status(mem, info)      MEM_SEL then MEM_STATUS
  // quiesce(on)               CTRL.SWQ (mode and passes kept), wait for STATUS.QACK to follow
  // run_setup(mode, passes, budget, algo, mems)  program a run, CTRL.SWQ from tb_swq
  // run_start(err)             CMD.START
  // run_wait(limit)            wait for IRQ_STATUS.DONE and STATUS.BUSY low, clear DONE
  // run_summary(done, fail)    DONE and FAIL vectors

  task automatic tb_idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic tb_reset(input int unsigned cycles = 8);
    @(posedge clk);
    #0.6;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    #0.3;
    rst_n = 1'b1;
  endtask

  // A single driver process runs every APB transfer, so the tasks that
  // callers inline stay small.
  bit                     apb_pending = 1'b0;
  bit                     apb_req_write;
  logic            [11:0] apb_req_addr;
  logic            [31:0] apb_req_wdata;
  logic            [ 3:0] apb_req_strb;
  logic            [31:0] apb_rsp_data;
  bit                     apb_rsp_err;
  // Cycle count at the falling edge where the response was sampled
  longint unsigned        apb_rsp_cycle;

  initial begin
    forever begin
      int unsigned waits;
      wait (apb_pending);
      @(posedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= apb_req_write;
      paddr   <= apb_req_addr;
      pwdata  <= apb_req_write ? apb_req_wdata : 32'h0;
      pstrb   <= apb_req_write ? apb_req_strb : 4'h0;
      @(posedge clk);
      penable <= 1'b1;
      waits = 0;
      forever begin
        @(negedge clk);
        if (pready) break;
        waits++;
        if (waits > 1000) tb_fatal($sformatf("APB access to 0x%03h never completed", apb_req_addr));
        @(posedge clk);
      end
      apb_rsp_data  = prdata;
      apb_rsp_err   = pslverr;
      apb_rsp_cycle = cycle;
      apb_waits     = waits;
      @(posedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      apb_pending = 1'b0;
    end
  end

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    apb_req_write = 1'b1;
    apb_req_addr  = addr;
    apb_req_wdata = data;
    apb_req_strb  = strb;
    apb_pending   = 1'b1;
    wait (!apb_pending);
    err = apb_rsp_err;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_req_write = 1'b0;
    apb_req_addr  = addr;
    apb_pending   = 1'b1;
    wait (!apb_pending);
    data = apb_rsp_data;
    err  = apb_rsp_err;
  endtask

  // SELF-TEST READY MONITOR
  // With the strap set at a core release and held until the broadcast has
  // ended, no APB read before the first rise of ready_o shows SELFTEST_DONE,
  // SELFTEST_FAIL or IRQ_STATUS.DONE, SELFTEST_DONE reads set from the rise
  // on, and DONE reads set in the cycle of the rise. irq_o follows the same
  // rule while IRQ_ENABLE, as written over APB, enables no cause but DONE.
  // A TCK edge with TMS low may begin a TAP write of IRQ_ENABLE, so it turns
  // the irq_o check off until the next release. Each rule reports its first
  // mismatch after a release.
  bit                    ready_mon_on = 1'b0;
  logic                  ready_mon_strap;
  logic            [9:0] ready_mon_irq_enable;
  bit                    ready_mon_tap_moved;
  logic            [2:0] ready_mon_reported;  // irq_o, IST_STATUS, IRQ_STATUS
  longint unsigned       ready_mon_release;
  longint unsigned       ready_mon_loaded_rise;
  longint unsigned       ready_mon_rise;
  longint unsigned       ready_mon_irq_rise;

  function automatic void ready_mon_report(input int unsigned rule, input string seen);
    if (ready_mon_reported[rule]) return;
    ready_mon_reported[rule] = 1'b1;
    tb_error(
        $sformatf(
        "%s with the strap set, ready_o rising in cycle %0d (0 for not yet)", seen, ready_mon_rise
        ));
  endfunction

  always @(negedge rst_n) ready_mon_on = 1'b0;

  always @(posedge rst_n) begin
    ready_mon_on          = selftest_strap === 1'b1;
    ready_mon_strap       = selftest_strap;
    ready_mon_irq_enable  = '0;
    ready_mon_tap_moved   = 1'b0;
    ready_mon_reported    = '0;
    ready_mon_release     = cycle;
    ready_mon_loaded_rise = 0;
    ready_mon_rise        = 0;
    ready_mon_irq_rise    = 0;
  end

  always @(posedge tck) if (trst_n === 1'b1 && tms !== 1'b1) ready_mon_tap_moved = 1'b1;

  always @(negedge clk) begin
    bit read_done, write_done, done_read, pending, at_rise;
    bit irq_watched, irq_wrong, ist_wrong, done_wrong;
    if (repair_loaded === 1'b1 && ready_mon_loaded_rise == 0) ready_mon_loaded_rise = cycle;
    if (selftest_strap !== ready_mon_strap &&
        (ready_mon_loaded_rise == 0 || cycle <= ready_mon_loaded_rise + 2))
      ready_mon_on = 1'b0;

    if (ready_mon_on && rst_n === 1'b1) begin
      if (ready === 1'b1 && ready_mon_rise == 0) ready_mon_rise = cycle;
      if (irq === 1'b1 && ready_mon_irq_rise == 0) ready_mon_irq_rise = cycle;
      pending = ready_mon_rise == 0;
      at_rise = ready_mon_rise == cycle;
      read_done = psel && penable && pready === 1'b1 && !pwrite && pslverr === 1'b0;
      write_done = psel && penable && pready === 1'b1 && pwrite && pslverr === 1'b0;

      // irq_o
      irq_watched = !ready_mon_tap_moved && (ready_mon_irq_enable & ~10'(1 << IrqDone)) == 0;
      irq_wrong = pending ? irq !== 1'b0 :
          HasSelftest && ready_mon_irq_enable[IrqDone] && irq !== 1'b1;
      if (irq_watched && (pending || at_rise) && tb_monitor_mismatch(irq_wrong))
        ready_mon_report(0, $sformatf("irq_o %b, IRQ_ENABLE 0x%03h", irq, ready_mon_irq_enable));

      // IST_STATUS and IRQ_STATUS reads
      ist_wrong = pending ? prdata[IstSelftestFail:IstSelftestDone] !== '0 :
          HasSelftest && prdata[IstSelftestDone] !== 1'b1;
      if (read_done && paddr == RegIstStatus && tb_monitor_mismatch(ist_wrong))
        ready_mon_report(1, $sformatf("IST_STATUS 0x%02h", prdata[7:0]));
      done_wrong = pending ? prdata[IrqDone] !== 1'b0 : HasSelftest && prdata[IrqDone] !== 1'b1;
      done_read  = read_done && paddr == RegIrqStatus && (pending || at_rise);
      if (done_read && tb_monitor_mismatch(done_wrong))
        ready_mon_report(2, $sformatf("IRQ_STATUS 0x%03h", prdata[9:0]));

      // IRQ_ENABLE, live from the next cycle
      if (write_done && paddr == RegIrqEnable) ready_mon_irq_enable = pwdata[9:0];
    end
  end

  // With reg_via_tap set these go through the TAP register access instead
  bit reg_via_tap = 1'b0;

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    if (reg_via_tap) tap_write(addr, data, err);
    else apb_write(addr, data, err);
    if (tb_access_mismatch(err))
      tb_error(
          $sformatf(
          "write 0x%08h to 0x%03h got %s", data, addr, reg_via_tap ? "the TAP error" : "PSLVERR"));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    if (reg_via_tap) tap_read(addr, data, err);
    else apb_read(addr, data, err);
    if (tb_access_mismatch(err))
      tb_error($sformatf("read of 0x%03h got %s", addr, reg_via_tap ? "the TAP error" : "PSLVERR"));
  endtask

  // A read with its access phase in cycle at, asked for at least two cycles
  // ahead. Asked too late, it is not made and on_time is low.
  task automatic reg_read_at(input logic [11:0] addr, input longint unsigned at,
                             output logic [31:0] data, output bit on_time);
    data    = 'x;
    on_time = 1'b0;
    @(negedge clk);
    while (cycle + 2 < at) @(negedge clk);
    if (cycle + 2 > at) return;
    reg_read(addr, data);
    on_time = apb_rsp_cycle == at;
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (tb_mismatch((data & mask) !== (value & mask)))
      tb_error($sformatf(
               "%s: register 0x%03h expected 0x%08h (mask 0x%08h), seen 0x%08h",
               what,
               addr,
               value,
               mask,
               data
               ));
  endtask

  task automatic wait_loaded(input int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (!(repair_loaded === 1'b1)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        tb_fatal($sformatf("repair_loaded_o not set within %0d cycles", limit));
        break;
      end
    end
    @(posedge clk);
  endtask

  task automatic mem_status(input int unsigned mem, output abr_mem_info_t info);
    logic [31:0] data;
    reg_write(RegMemSel, 32'(mem));
    reg_read(RegMemStatus, data);
    info.state    = abr_mem_status_e'(data[2:0]);
    info.early    = data[4];
    info.passes   = data[9:8];
    info.new_rows = data[14:12];
    info.new_cols = data[18:16];
  endtask

  task automatic run_setup(input abr_mode_e mode, input int unsigned passes,
                           input int unsigned budget, input abr_algo_e algo,
                           input logic [NumMems-1:0] mems, input logic [31:0] runopt = 32'h10);
    reg_write(RegCtrl, (32'(tb_swq) << 8) | (32'(passes) << 4) | 32'(mode));
    reg_write(RegBudget, 32'(budget));
    reg_write(RegAlgo, 32'(algo));
    reg_write(RegRunopt, runopt);
    reg_write(RegMemEn0, mems[31:0]);
    reg_write(RegMemEn1, 32'(mems[47:32]));
  endtask

  task automatic quiesce(input bit on, input int unsigned limit = 200);
    logic        [31:0] data;
    int unsigned        waited;
    tb_swq = on;
    reg_read(RegCtrl, data);
    data[8] = on;
    reg_write(RegCtrl, data);
    waited = 0;
    forever begin
      reg_read(RegStatus, data);
      if (data[StatusQack] == on) break;
      waited++;
      if (waited > limit) begin
        tb_error($sformatf("STATUS.QACK did not follow CTRL.SWQ = %0d", on));
        break;
      end
    end
  endtask

  task automatic run_start(output bit err);
    apb_write(RegCmd, 32'h1, err);
  endtask

  task automatic run_wait(input longint unsigned limit = 2_000_000);
    logic            [31:0] data;
    longint unsigned        start;
    start = cycle;
    forever begin
      tb_idle(200);
      reg_read(RegIrqStatus, data);
      if (data[IrqDone]) break;
      if (cycle - start > limit) begin
        tb_fatal($sformatf("run did not end within %0d cycles", limit));
        break;
      end
    end
    reg_read(RegStatus, data);
    if (tb_access_mismatch(data[StatusBusy]))
      tb_error($sformatf("STATUS.BUSY set after the run: STATUS reads 0x%08h", data));
    reg_write(RegIrqStatus, 32'h1);
  endtask

  task automatic run_summary(output logic [NumMems-1:0] done, output logic [NumMems-1:0] fail);
    logic [31:0] d0, d1, f0, f1;
    reg_read(RegDone0, d0);
    reg_read(RegDone1, d1);
    reg_read(RegFail0, f0);
    reg_read(RegFail1, f1);
    done = {d1[15:0], d0};
    fail = {f1[15:0], f0};
  endtask

  // TAP DRIVER
  `include "abr_tap_driver.svh"

  // HOME NODE WITH ECC
  `include "abr_home_node.svh"

  // SUPPLY REGULATOR
  `include "abr_regulator.svh"

  // TEST FAMILIES
  `include "march_tests.svh"
  `include "regs_tests.svh"
  `include "fuse_tests.svh"
  `include "repair_tests.svh"
  `include "group_tests.svh"
  `include "periph_tests.svh"
  `include "minimal_tests.svh"
  `include "spec_tests.svh"
  `include "ecc_tests.svh"
  `include "eccrand_tests.svh"
  `include "vmin_tests.svh"
  `include "vminrand_tests.svh"
  `include "romcam_tests.svh"

`ifndef ABR_TB_FAMILY_DISPATCH
  // FAMILY PROCESSES
  // Every task a test calls is inlined into the process that calls it, so each
  // family is asked from a process of its own, in turn. Its code then lands in
  // a generated file of its own, and the files compile in parallel.
  localparam int unsigned NumFamilies = 13;
  int unsigned family_turn = 0;
  bit          family_found = 1'b0;

  `define ABR_TB_FAMILY(Turn, Dispatch) \
  initial begin \
    bit found; \
    wait (family_turn == Turn); \
    Dispatch(test_name, found); \
    family_found = found; \
    family_turn  = found ? NumFamilies + 1 : Turn + 1; \
  end

  `ABR_TB_FAMILY(1, march_dispatch)
  `ABR_TB_FAMILY(2, regs_dispatch)
  `ABR_TB_FAMILY(3, fuse_dispatch)
  `ABR_TB_FAMILY(4, repair_dispatch)
  `ABR_TB_FAMILY(5, group_dispatch)
  `ABR_TB_FAMILY(6, periph_dispatch)
  `ABR_TB_FAMILY(7, options_dispatch)
  `ABR_TB_FAMILY(8, spec_dispatch)
  `ABR_TB_FAMILY(9, ecc_dispatch)
  `ABR_TB_FAMILY(10, eccrand_dispatch)
  `ABR_TB_FAMILY(11, vmin_dispatch)
  `ABR_TB_FAMILY(12, vminrand_dispatch)
  `ABR_TB_FAMILY(13, romcam_dispatch)
  `undef ABR_TB_FAMILY
`endif

  // DISPATCH
  initial begin
    bit found;
    $timeformat(-9, 3, " ns", 0);
    if ($test$plusargs("VERBOSE")) verbose = 1'b1;
    if ($test$plusargs("REC_TRACE")) rec_trace = 1'b1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    void'($value$plusargs("STRAP=%d", selftest_strap));
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      tb_fatal("no +TEST=<name> given");
    end

    // Both resets start high and fall before the first clock edge, so the
    // asynchronous reset of every flop sees an edge whatever its random start.
    #0.2;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    tb_reset(8);
    trst_n = 1'b1;

    // A build for one family calls only that family's dispatch
    found  = 1'b0;
`ifdef ABR_TB_FAMILY_DISPATCH
    `ABR_TB_FAMILY_DISPATCH(test_name, found);
`else
    family_turn = 1;
    wait (family_turn > NumFamilies);
    found = family_found;
`endif
    if (!found) tb_error($sformatf("no test family knows %s", test_name));
    tb_verdict();
  end

  final
    if (!verdict_given) $display("TEST FAILED %s: simulation ended without a verdict", test_name);

endmodule
