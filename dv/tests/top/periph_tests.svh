// TAP, reset, self-test, in-system test, dump and build-option tests

localparam logic [31:0] PeriphIdValue = 32'hAB15_0100;
localparam int unsigned PeriphIstTimeout = 4096;
localparam int unsigned PeriphIstAckTaken = 4093;

// REGISTER-BLOCK PORT MONITOR
// Requests at the register block's TAP port, by the core cycle in which they
// arrive, and APB access phases. The bridge holds a request until it is
// answered, so a request is logged in its first cycle at the port.
typedef struct {
  longint unsigned cycle;
  bit              write;
  logic [11:0]     addr;
  logic [31:0]     data;
  bit              loaded;
} periph_access_t;

periph_access_t periph_tap_log          [$];
periph_access_t periph_apb_log          [$];
bit             periph_log_on = 1'b0;
bit             periph_tap_req_q = 1'b0;

always @(posedge clk) begin
  periph_tap_req_q <= dut.u_regs.tap_req_i === 1'b1;
  if (periph_log_on) begin
    if (dut.u_regs.tap_req_i === 1'b1 && !periph_tap_req_q)
      periph_tap_log.push_back('{cycle, dut.u_regs.tap_we_i, dut.u_regs.tap_addr_i,
                               dut.u_regs.tap_wdata_i, repair_loaded === 1'b1});
    if (psel && penable && pready)
      periph_apb_log.push_back('{cycle, pwrite, paddr, pwrite ? pwdata : prdata,
                               repair_loaded === 1'b1});
  end
end

function automatic void periph_log_start();
  periph_tap_log.delete();
  periph_apb_log.delete();
  periph_log_on = 1'b1;
endfunction

// EDGE MONITOR
// Cycle of the first rise and the last fall of the home-node signals since
// periph_edges_clear, sampled at the falling clock edge as the APB driver
// samples its response; zero when not seen
longint unsigned pe_ready_rise, pe_ready_fall, pe_loaded_rise;
longint unsigned pe_qreq_rise, pe_qreq_fall, pe_qack_rise, pe_qack_fall;
longint unsigned pe_first_active, pe_last_active;
longint unsigned pe_overlap, pe_fn_accesses;
int unsigned pe_qreq_rises;
bit          pe_fuse_prog;
bit pe_ready_q, pe_loaded_q, pe_qreq_q, pe_qack_q;
bit pe_ready_follows = 1'b0;  // ready_o high only with repair_loaded_o high

function automatic void periph_edges_clear();
  pe_ready_rise   = 0;
  pe_ready_fall   = 0;
  pe_loaded_rise  = 0;
  pe_qreq_rise    = 0;
  pe_qreq_fall    = 0;
  pe_qack_rise    = 0;
  pe_qack_fall    = 0;
  pe_first_active = 0;
  pe_last_active  = 0;
  pe_overlap      = 0;
  pe_fn_accesses  = 0;
  pe_qreq_rises   = 0;
  pe_fuse_prog    = 1'b0;
  pe_ready_q      = ready === 1'b1;
  pe_loaded_q     = repair_loaded === 1'b1;
  pe_qreq_q       = quiesce_req === 1'b1;
  pe_qack_q       = quiesce_ack === 1'b1;
endfunction

always @(negedge clk) begin
  bit ready_now, loaded_now, qreq_now, qack_now;
  ready_now  = ready === 1'b1;
  loaded_now = repair_loaded === 1'b1;
  qreq_now   = quiesce_req === 1'b1;
  qack_now   = quiesce_ack === 1'b1;
  if (ready_now && !pe_ready_q && pe_ready_rise == 0) pe_ready_rise = cycle;
  if (!ready_now && pe_ready_q) pe_ready_fall = cycle;
  if (loaded_now && !pe_loaded_q && pe_loaded_rise == 0) pe_loaded_rise = cycle;
  if (qreq_now && !pe_qreq_q) begin
    if (pe_qreq_rise == 0) pe_qreq_rise = cycle;
    pe_qreq_rises++;
  end
  if (!qreq_now && pe_qreq_q) pe_qreq_fall = cycle;
  if (qack_now && !pe_qack_q && pe_qack_rise == 0) pe_qack_rise = cycle;
  if (!qack_now && pe_qack_q) pe_qack_fall = cycle;
  pe_ready_q  = ready_now;
  pe_loaded_q = loaded_now;
  pe_qreq_q   = qreq_now;
  pe_qack_q   = qack_now;
  if (|collar_active) begin
    if (pe_first_active == 0) pe_first_active = cycle;
    pe_last_active = cycle;
    if (|fn_en) pe_overlap++;
  end
  if (|fn_en) pe_fn_accesses++;
  if (fuse_prog === 1'b1) pe_fuse_prog = 1'b1;
  if (tb_monitor_mismatch(pe_ready_follows && rst_n && ready_now && !loaded_now))
    tb_error("ready_o high with repair_loaded_o low");
end

// HELPERS
function automatic logic [31:0] periph_feature();
  return 32'(NumLanes) | (32'(HasSelftest) << 4) | (32'(HasFuseProg) << 5) |
      (32'(HasDump) << 6) | (32'(HasEccLog) << 7) | (32'(NumMems) << 8) | (32'(NumGroups) << 16) |
      (32'(HasVmin) << 20) | (32'(HasRomCam) << 21);
endfunction

// Registers of the map, with the read-write bits the specification gives
typedef struct {
  logic [11:0] addr;
  string       name;
  logic [31:0] values[$];  // legal values to write and read back
  logic [31:0] mask;       // bits that read back
  logic [31:0] restore;
} periph_rw_t;

function automatic void periph_map(output logic [11:0] addrs[$]);
  addrs = '{
      RegId,
      RegFeature,
      RegCmd,
      RegCtrl,
      RegStatus,
      RegBudget,
      RegAlgo,
      RegRunopt,
      RegRetention,
      RegUcAddr,
      RegUcData,
      RegMemEn0,
      RegMemEn1,
      RegDone0,
      RegDone1,
      RegFail0,
      RegFail1,
      RegMemSel,
      RegMemStatus,
      RegRepWr,
      RegRepSel,
      RegRepStatus,
      RegIrqStatus,
      RegIrqEnable,
      RegPowerupCycles,
      RegAnalysisCycles,
      RegFuseCtrl,
      RegFuseStatus,
      RegFusePulse,
      RegChainCtrl,
      RegChainData,
      RegChainStatus,
      RegDumpCtrl,
      RegDumpData,
      RegDumpStatus,
      RegIstCtrl,
      RegIstStatus,
      RegEccCtrl,
      RegEccCmd,
      RegEccStatus,
      RegEccCount0,
      RegEccCount1,
      RegEccSel,
      RegEccEntry0,
      RegEccEntry1,
      RegEccMem,
      RegsVminCtrl,
      RegsVminStatus,
      RegsVminLog
  };
endfunction

function automatic void periph_rw_table(output periph_rw_t entries[$]);
  entries = '{
      '{RegCtrl, "CTRL", '{32'h010, 32'h121, 32'h032, 32'h011}, 32'h133, 32'h012},
      '{RegBudget, "BUDGET", '{32'd1, 32'd48, 32'd21, 32'd42}, 32'h3F, 32'd8},
      '{RegAlgo, "ALGO", '{32'd4, 32'd1, 32'd2, 32'd3, 32'd0}, 32'h7, 32'd0},
      '{RegRunopt, "RUNOPT", '{32'hF3, 32'h10, 32'h51, 32'hA2}, 32'hF3, 32'h10},
      '{
          RegRetention,
          "RETENTION",
          '{32'hFFFF_FFFF, 32'h0, 32'h55_5555, 32'hAA_AAAA},
          32'hFF_FFFF,
          32'h1000
      },
      '{RegUcAddr, "UC_ADDR", '{32'hF, 32'h0, 32'h5, 32'hA}, 32'hF, 32'h0},
      '{RegUcData, "UC_DATA", '{32'h1F_EFFF, 32'h0, 32'h15_5555, 32'h0A_AAAA}, 32'h1F_EFFF, 32'h0},
      '{RegMemEn0, "MEM_EN0", '{32'h0, 32'hFFFF_FFFF, 32'h5555_AAAA}, 32'hFFFF_FFFF, 32'hFFFF_FFFF},
      '{RegMemEn1, "MEM_EN1", '{32'h0, 32'hFFFF, 32'hA5A5}, 32'hFFFF, 32'hFFFF},
      '{RegMemSel, "MEM_SEL", '{32'd47, 32'd0, 32'd21, 32'd42}, 32'h3F, 32'd0},
      '{RegIrqEnable, "IRQ_ENABLE", '{32'h3FF, 32'h0, 32'h155, 32'h2AA}, 32'h3FF, 32'h0},
      '{RegFusePulse, "FUSE_PULSE", '{32'hFFFF, 32'h1, 32'h5555, 32'hAAAA}, 32'hFFFF, 32'd2000},
      '{RegDumpCtrl, "DUMP_CTRL", '{32'd47 << 8, 32'd21 << 8, 32'd0}, 32'h3F00, 32'h0},
      '{
          RegsVminCtrl,
          "VMIN_CTRL",
          '{32'h193F_3F3F, 32'h0501_0000, 32'h1515_152A, 32'h0A2A_0A2A},
          RegsVminCtrlRw,
          RegsVminCtrlReset
      }
  };
endfunction

typedef struct {
  logic [11:0] addr;
  logic [31:0] data;
  string       what;
} periph_refused_t;

// Spare state of every memory and tag group, by query
typedef logic [24:0] periph_spare_t;

typedef struct {
  periph_spare_t loc_row[NumMems][2];
  periph_spare_t loc_col[NumMems][2];
  periph_spare_t glb_row[NumTagGroups][2];
  periph_spare_t com_col[NumTagGroups][2];
} periph_spares_t;

task automatic periph_query(input abr_rep_kind_e kind, input int target, input int spare,
                            output periph_spare_t state);
  logic [31:0] status;
  repair_query(repair_rec(kind, target, spare, 0, 0), status);
  tb_info($sformatf(
          "query kind %0d target %0d spare %0d: REP_STATUS 0x%08h", kind, target, spare, status));
  state = {status[24:16], 12'd0, status[5:2]};
endtask

task automatic periph_snapshot(output periph_spares_t spares);
  for (int m = 0; m < int'(tb_mems); m++) begin
    for (int s = 0; s < 2; s++) begin
      periph_query(RepLocRow, m, s, spares.loc_row[m][s]);
      if (m < NumTagMems && s == 1) spares.loc_col[m][s] = '0;
      else periph_query(RepLocCol, m, s, spares.loc_col[m][s]);
    end
  end
  for (int g = 0; g < NumTagGroups; g++) begin
    for (int s = 0; s < 2; s++) begin
      periph_query(RepGlbRow, g, s, spares.glb_row[g][s]);
      periph_query(RepComCol, g, s, spares.com_col[g][s]);
    end
  end
endtask

function automatic bit periph_enabled(input periph_spare_t state, input int addr);
  // bit 0 valid, bit 1 enabled, address in bits 24:16
  return state[0] && state[1] && int'(state[24:16]) == addr;
endfunction

// Every injected cell of the logical space of mems is served by an enabled spare
function automatic void periph_check_covered(input periph_spares_t spares,
                                             input logic [NumMems-1:0] mems, input string what);
  foreach (repair_cells[i]) begin
    int m, g;
    bit covered;
    m = repair_cells[i].mem;
    if (!mems[m] || repair_cells[i].row >= int'(mem_rows(
            m
        )) || repair_cells[i].bit_pos >= int'(mem_bits(
            m
        )))
      continue;
    covered = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (periph_enabled(spares.loc_row[m][s], repair_cells[i].row)) covered = 1'b1;
      if (periph_enabled(spares.loc_col[m][s], repair_cells[i].bit_pos)) covered = 1'b1;
      if (m < NumTagMems) begin
        g = m / MemsPerGroup;
        if (periph_enabled(spares.glb_row[g][s], repair_cells[i].row)) covered = 1'b1;
        if (periph_enabled(
                spares.com_col[g][s], repair_cells[i].bit_pos
            ) && int'(spares.com_col[g][s][3:2]) == m % MemsPerGroup)
          covered = 1'b1;
      end
    end
    if (tb_mismatch(!covered))
      tb_error($sformatf(
               "%s: memory %0d cell row %0d col %0d bit %0d served by no spare",
               what,
               m,
               repair_cells[i].row,
               repair_cells[i].col,
               repair_cells[i].bit_pos
               ));
  end
endfunction

function automatic void periph_compare_spares(
    input periph_spares_t old_state, input periph_spares_t after, input logic [NumMems-1:0] mems,
    input logic [NumTagGroups-1:0] groups, input string what);
  for (int m = 0; m < NumMems; m++) begin
    if (!mems[m]) continue;
    for (int s = 0; s < 2; s++) begin
      if (tb_mismatch(after.loc_row[m][s] !== old_state.loc_row[m][s]))
        tb_error($sformatf(
                 "%s: memory %0d local row %0d changed from 0x%07h to 0x%07h",
                 what,
                 m,
                 s,
                 old_state.loc_row[m][s],
                 after.loc_row[m][s]
                 ));
      if (tb_mismatch(after.loc_col[m][s] !== old_state.loc_col[m][s]))
        tb_error($sformatf(
                 "%s: memory %0d local column %0d changed from 0x%07h to 0x%07h",
                 what,
                 m,
                 s,
                 old_state.loc_col[m][s],
                 after.loc_col[m][s]
                 ));
    end
  end
  for (int g = 0; g < NumTagGroups; g++) begin
    if (!groups[g]) continue;
    for (int s = 0; s < 2; s++) begin
      if (tb_mismatch(after.glb_row[g][s] !== old_state.glb_row[g][s]))
        tb_error($sformatf(
                 "%s: tag group %0d global row %0d changed from 0x%07h to 0x%07h",
                 what,
                 g,
                 s,
                 old_state.glb_row[g][s],
                 after.glb_row[g][s]
                 ));
      if (tb_mismatch(after.com_col[g][s] !== old_state.com_col[g][s]))
        tb_error($sformatf(
                 "%s: tag group %0d common column %0d changed from 0x%07h to 0x%07h",
                 what,
                 g,
                 s,
                 old_state.com_col[g][s],
                 after.com_col[g][s]
                 ));
    end
  end
endfunction

task automatic periph_ist_wait(input longint unsigned limit, output logic [31:0] status);
  longint unsigned start;
  start = cycle;
  forever begin
    tb_idle(100);
    reg_read(RegIstStatus, status);
    if (!status[IstBusy]) break;
    if (cycle - start > limit) begin
      tb_fatal($sformatf("IST_STATUS.BUSY still high after %0d cycles", limit));
      break;
    end
  end
endtask

// TAP TESTS
task automatic periph_tap_idcode();
  logic [TapMaxBits-1:0] out;
  logic [          31:0] id;
  logic                  unused;

  // IDCODE is selected after trst_ni; the first scan starts in the first
  // cycle the controller may leave Test-Logic-Reset, and TMS high on the two
  // held edges is ignored
  @(negedge tck);
  #3;
  tap_trst_now(3);
  tap_step(1'b0, 1'b0, unused);
  tap_step(1'b1, 1'b0, unused);
  tap_dr_scan(32, TapMaxBits'(32'h1234_5678), out);
  tb_check(out[31:0] === TapIdcode, $sformatf(
           "first DR scan after trst_ni read 0x%08h, expected IDCODE 0x%08h", out[31:0], TapIdcode
           ));

  // The code comes out first, then the bits shifted in
  tap_dr_scan(64, {64'd0, 32'hC3A5_0F96, 32'h5A5A_A5A5}, out);
  tb_check(out[31:0] === TapIdcode && out[63:32] === 32'h5A5A_A5A5, $sformatf(
           "IDCODE 64-bit scan read 0x%016h", out[63:0]));
  tap_dr_scan(32, '0, out);
  tb_check(out[31:0] === TapIdcode, $sformatf("IDCODE after an Update-DR: 0x%08h", out[31:0]));

  // Selected explicitly after another instruction
  tap_select(TapIrBypass);
  tap_select(TapIrIdcode);
  tap_dr_scan(32, '1, out);
  tb_check(out[31:0] === TapIdcode, $sformatf("IDCODE by instruction: 0x%08h", out[31:0]));

  // Five edges with TMS high from Shift-DR of BYPASS select IDCODE again
  tap_select(TapIrBypass);
  tap_step(1'b1, 1'b0, unused);
  tap_step(1'b0, 1'b0, unused);
  tap_step(1'b0, 1'b0, unused);
  tap_step(1'b0, 1'b1, unused);
  tap_tms_reset();
  tap_dr_scan(32, '0, out);
  tb_check(out[31:0] === TapIdcode, $sformatf("IDCODE after a TMS reset: 0x%08h", out[31:0]));

  // Part number is the part code of ID, bit 0 is one
  wait_loaded();
  reg_read(RegId, id);
  tb_check(out[27:12] === id[31:16] && out[0] === 1'b1, $sformatf(
           "IDCODE 0x%08h against ID 0x%08h", out[31:0], id));
endtask

task automatic periph_tap_bypass();
  logic [TapMaxBits-1:0] out;
  logic [TapMaxBits-1:0] pattern;
  tap_trst();
  for (int code = 0; code < 16; code++) begin
    if (4'(code) inside {TapIrIdcode, TapIrRegacc}) continue;
    tap_select(4'(code));
    pattern = {$urandom, $urandom};
    tap_dr_scan(41, pattern, out);
    tb_check(out[0] === 1'b0, $sformatf("code %b: BYPASS captured %b", 4'(code), out[0]));
    tb_check(out[40:1] === pattern[39:0], $sformatf(
             "code %b: BYPASS shifted 0x%010h, sent 0x%010h", 4'(code), out[40:1], pattern[39:0]));
    tap_dr_scan(1, TapMaxBits'(1), out);
    tb_check(out[0] === 1'b0, $sformatf("code %b: one-bit BYPASS scan read %b", 4'(code), out[0]));
  end
  // A TAP reset selects IDCODE, not the last BYPASS
  tap_tms_reset();
  tap_dr_scan(32, '0, out);
  tb_check(out[31:0] === TapIdcode, $sformatf("IDCODE after BYPASS and reset: 0x%08h", out[31:0]));
endtask

task automatic periph_tap_all_registers();
  logic        [11:0] addrs  [$];
  logic        [11:0] probe  [$];
  periph_rw_t         entries[$];
  tap_answer_t        answer;
  logic [31:0] apb_data, tap_data;
  bit apb_err, tap_err;

  wait_loaded();
  tap_trst();

  // The first REGACC capture after a TAP reset holds no answer
  tap_regacc_scan(tap_request(1'b0, RegId, 32'h0), answer);
  tb_check(!answer.done && !answer.error && !answer.busy && answer.rdata == 0, $sformatf(
           "first REGACC capture after a TAP reset: %s", tap_answer_text(answer)));
  tap_collect(answer);
  tb_check(!answer.error && answer.rdata == PeriphIdValue, $sformatf(
           "REGACC read of ID: %s", tap_answer_text(answer)));

  // Every word of the map and beyond, misaligned addresses too
  periph_map(addrs);
  for (int a = 0; a < 'h100; a += 4) probe.push_back(12'(a));
  for (int a = 'h100; a < 'h1000; a += 'h40) probe.push_back(12'(a));
  probe.push_back(12'h104);
  probe.push_back(12'h108);
  probe.push_back(12'h10C);
  probe.push_back(12'hFFC);
  probe.push_back(12'h001);
  probe.push_back(12'h002);
  probe.push_back(12'h013);
  probe.push_back(12'h0A6);
  foreach (probe[i]) begin
    bit mapped;
    mapped = probe[i] inside {addrs};
    apb_read(probe[i], apb_data, apb_err);
    tap_read(probe[i], tap_data, tap_err);
    tb_check(tap_err == !mapped, $sformatf(
             "TAP read of 0x%03h: error %0d, the address is %s",
             probe[i],
             tap_err,
             mapped ? "mapped" : "outside the map"
             ));
    tb_check(apb_err == tap_err, $sformatf(
             "0x%03h: PSLVERR %0d, TAP error %0d", probe[i], apb_err, tap_err));
    if (!tap_err)
      tb_check(tap_data === apb_data, $sformatf(
               "0x%03h: APB read 0x%08h, TAP read 0x%08h", probe[i], apb_data, tap_data));
  end

  // Writes through the TAP read back over APB and the TAP
  periph_rw_table(entries);
  foreach (entries[i]) begin
    foreach (entries[i].values[v]) begin
      logic [31:0] value;
      value = entries[i].values[v];
      tap_write(entries[i].addr, value, tap_err);
      tb_check(!tap_err, $sformatf("TAP write 0x%08h to %s refused", value, entries[i].name));
      apb_read(entries[i].addr, apb_data, apb_err);
      tb_check(!apb_err && apb_data === (value & entries[i].mask), $sformatf(
               "%s written 0x%08h over the TAP, APB reads 0x%08h", entries[i].name, value, apb_data
               ));
      tap_read(entries[i].addr, tap_data, tap_err);
      tb_check(!tap_err && tap_data === apb_data, $sformatf(
               "%s: TAP reads 0x%08h, APB 0x%08h", entries[i].name, tap_data, apb_data));
    end
    tap_write(entries[i].addr, entries[i].restore, tap_err);
  end

  // REP_SEL sends a query, so it needs the access open
  quiesce(1'b1);
  begin
    logic [31:0] queries[3];
    queries = '{
        32'(repair_rec(RepLocRow, 40, 1, 0, 0)),
        32'(repair_rec(RepGlbRow, 3, 0, 0, 0)),
        32'(repair_rec(RepComCol, 7, 1, 2, 0))
    };
    foreach (queries[q]) begin
      tap_write(RegRepSel, queries[q], tap_err);
      tb_check(!tap_err, $sformatf("TAP write 0x%05h to REP_SEL refused", queries[q]));
      do reg_read(RegRepStatus, apb_data); while (apb_data[0]);
      reg_expect(RegRepSel, queries[q], 32'hFFFF_FFFF, "REP_SEL written over the TAP");
    end
  end

  // CHAIN_DATA takes a word only while a load waits, so the TAP writes a whole
  // image: two spares from the C model, read back over APB, then freed again
  // by a load of zeros.
  begin
    logic [31:0] image[ChainWords];
    bit          ok;
    fuse_dpi_spare_clear();
    void'(fuse_dpi_spare_write(int'(repair_rec(RepLocRow, 21, 1, 0, 300)), 0));
    void'(fuse_dpi_spare_write(int'(repair_rec(RepComCol, 5, 0, 3, 61)), 1));
    for (int i = 0; i < ChainWords; i++) image[i] = 32'(fuse_dpi_chain_word(i));
    tap_write(RegChainCtrl, 32'h2, tap_err);
    tb_check(!tap_err, "TAP CHAIN_CTRL.LOAD refused");
    ok = !tap_err;
    for (int i = 0; i < ChainWords && ok; i++) begin
      chain_wait_word($sformatf("load over the TAP, word %0d", i), ok);
      if (!ok) break;
      tap_write(RegChainData, image[i], tap_err);
      tb_check(!tap_err, $sformatf("TAP write of CHAIN_DATA word %0d refused during a load", i));
    end
    chain_wait_idle("load over the TAP", 2000);
    reg_expect(RegChainStatus, 32'h0, 32'h7, "CHAIN_STATUS after a load over the TAP");
    chain_readout("readout of the image loaded over the TAP");
    chain_check_image("readout of the image loaded over the TAP");
    fuse_dpi_spare_clear();
    for (int i = 0; i < ChainWords; i++) image[i] = '0;
    chain_load_words(image, ChainWords, "load of zeros");
    chain_wait_idle("load of zeros", 2000);
  end
  quiesce(1'b0);

  // Write-one-to-clear and commands
  reg_expect(RegIrqStatus, 32'h8, 32'hF, "IRQ_STATUS.LOADED before the TAP clear");
  tap_write(RegIrqStatus, 32'h8, tap_err);
  tb_check(!tap_err, "TAP write to IRQ_STATUS refused");
  reg_expect(RegIrqStatus, 32'h0, 32'hF, "IRQ_STATUS.LOADED cleared over the TAP");
  tap_write(RegCmd, 32'h2, tap_err);
  tb_check(!tap_err, "CMD.STOP while idle over the TAP refused");

  // Refusals are the same as over APB and change nothing
  begin
    periph_refused_t refusals[$];
    refusals = '{
        '{RegId, 32'h0, "write to ID"},
        '{RegStatus, 32'hFF, "write to STATUS"},
        '{RegBudget, 32'h0, "BUDGET 0"},
        '{RegBudget, 32'd49, "BUDGET 49"},
        '{RegCtrl, 32'h013, "CTRL.MODE 3"},
        '{RegCtrl, 32'h002, "CTRL.PASSES 0"},
        '{RegAlgo, 32'd5, "ALGO 5"},
        '{RegRunopt, 32'h0, "RUNOPT.BG 0"},
        '{RegMemSel, 32'd48, "MEM_SEL 48"},
        '{RegFusePulse, 32'h0, "FUSE_PULSE 0"},
        '{RegChainData, 32'h5555_AAAA, "CHAIN_DATA write with no load waiting"},
        '{RegCmd, 32'h3, "CMD START with STOP"},
        '{RegsVminCtrl, 32'h1000_003F, "VMIN_CTRL.STEP 0"},
        '{RegsVminCtrl, 32'h0301_003F, "VMIN_CTRL.TIMEOUT 3"},
        '{RegsVminCtrl, 32'h1001_0A05, "VMIN_CTRL.LAST above FIRST"},
        '{RegsVminStatus, 32'h0, "write to VMIN_STATUS"},
        '{12'h0E4, 32'h1, "write outside the map"},
        '{12'h016, 32'h1, "misaligned write"}
    };
    foreach (refusals[i]) begin
      logic [31:0] old_value;
      apb_read(refusals[i].addr & 12'hFFC, old_value, apb_err);
      tap_write(refusals[i].addr, refusals[i].data, tap_err);
      tb_check(tap_err, $sformatf("TAP %s not refused", refusals[i].what));
      apb_read(refusals[i].addr & 12'hFFC, apb_data, apb_err);
      if (refusals[i].addr != RegStatus)
        tb_check(apb_data === old_value, $sformatf(
                 "TAP %s changed 0x%03h from 0x%08h to 0x%08h",
                 refusals[i].what,
                 refusals[i].addr & 12'hFFC,
                 old_value,
                 apb_data
                 ));
    end
  end

  // A scan on the shortest path from Update-DR captures busy, and its request
  // is dropped while the access in flight completes
  begin
    logic [TapMaxBits-1:0] captured;
    // Two idle cycles let the read launched by the last answer complete
    tap_select(TapIrRegacc);
    tap_idle(2);
    tap_dr_shift(TapRegaccLen, tap_request(1'b1, RegRetention, 32'h0000_0111), captured);
    answer = tap_answer(captured);
    tb_check(!answer.busy, "REGACC busy before the dropped-request case");
    tap_dr_shift(TapRegaccLen, tap_request(1'b1, RegRetention, 32'h0000_0222), captured);
    tap_dr_leave();
    answer = tap_answer(captured);
  end
  tb_check(answer.busy && !answer.done, $sformatf(
           "shortest path after Update-DR captured %s, expected busy", tap_answer_text(answer)));
  tap_collect(answer);
  tb_check(answer.done && !answer.error, $sformatf(
           "answer of the RETENTION write: %s", tap_answer_text(answer)));
  tb_idle(40);
  reg_expect(RegRetention, 32'h111, 32'hFFFF_FFFF, "RETENTION after a request dropped while busy");
  reg_write(RegRetention, 32'h1000);
endtask

// A full repair run started and read over the TAP only
task automatic periph_tap_repair_run();
  logic        [NumMems-1:0] mems;
  logic        [       31:0] data;
  int unsigned               apb_before;
  void'($urandom(33));
  repair_clear_faults();
  mems = repair_group_mask(3) | repair_group_mask(8) | repair_group_mask(10);
  for (int m = 0; m < NumMems; m++) if (mems[m]) repair_random_faults(m);
  repair_stuck(13, 37, 0, 3, 1);
  repair_stuck(34, 77, 1, 140, 1);
  repair_stuck(41, 12, 1, 30, 1);
  tap_trst();
  periph_log_start();
  reg_via_tap = 1'b1;

  // Wait for the broadcast through STATUS
  for (int i = 0; i < 100; i++) begin
    reg_read(RegStatus, data);
    if (data[StatusLoaded]) break;
  end
  tb_check(data[StatusLoaded], "STATUS.LOADED over the TAP");

  quiesce(1'b1);
  run_setup(ModeRepair, 1, 8, AlgoMarchCm, mems);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  reg_write(RegCmd, 32'h1);
  run_wait(3_000_000);
  fn_forget(mems);
  repair_expect_repaired(mems, "run over the TAP");
  repair_check_records(mems, "run over the TAP");
  repair_check_spares(mems, "run over the TAP");
  tb_check(periph_apb_log.size() == 0, $sformatf(
           "%0d APB accesses during a run over the TAP", periph_apb_log.size()));
  tb_check(periph_tap_log.size() > 50, $sformatf(
           "only %0d TAP accesses reached the register block", periph_tap_log.size()));
  repair_traffic(mems, 1500, "run over the TAP");
  reg_via_tap = 1'b0;
endtask

// APB and TAP meet on RETENTION in one cycle: APB first, TAP next. kind 0
// writes on both sides, 1 a TAP read against an APB write, 2 an APB read
// against a TAP write. The APB access is moved cycle by cycle over the TAP's.
// The APB side runs in a process of its own, started by an event, so the test
// needs no fork beside the TAP launch.
event               periph_same_go;
bit                 periph_same_busy = 1'b0;
bit                 periph_same_read;
int unsigned        periph_same_offset;
logic        [31:0] periph_same_wdata;
logic        [31:0] periph_same_rdata;
bit                 periph_same_err;

initial begin
  forever begin
    @(periph_same_go);
    @(tap_launched);
    tb_idle(periph_same_offset);
    if (periph_same_read) apb_read(RegRetention, periph_same_rdata, periph_same_err);
    else apb_write(RegRetention, periph_same_wdata, periph_same_err);
    periph_same_busy = 1'b0;
  end
end

task automatic periph_same_cycle_at(input int kind, input int k, inout int unsigned met);
  string names[3] = '{"TAP write, APB write", "TAP read, APB write", "TAP write, APB read"};
  begin
    logic [31:0] old_value, tap_value, apb_value, final_value, apb_rdata;
    tap_answer_t answer;
    bit          apb_err;
    int tap_idx, apb_idx;
    longint unsigned tap_cycle, apb_cycle;
    old_value = 32'h100 + 32'(k);
    tap_value = 32'hA000 + 32'(k);
    apb_value = 32'hB000 + 32'(k);
    reg_write(RegRetention, old_value);
    tap_select(TapIrRegacc);
    tap_idle(2);
    periph_log_start();
    periph_same_read   = kind == 2;
    periph_same_offset = k;
    periph_same_wdata  = apb_value;
    periph_same_busy   = 1'b1;
    ->periph_same_go;
    tap_launch(kind != 1, RegRetention, tap_value, answer);
    wait (!periph_same_busy);
    apb_rdata = periph_same_rdata;
    apb_err   = periph_same_err;
    tap_collect(answer);
    tb_idle(20);
    periph_log_on = 1'b0;
    tap_idx       = -1;
    apb_idx       = -1;
    foreach (periph_tap_log[i]) if (periph_tap_log[i].addr == RegRetention) tap_idx = i;
    foreach (periph_apb_log[i]) if (periph_apb_log[i].addr == RegRetention) apb_idx = i;
    if (tb_mismatch(tap_idx < 0 || apb_idx < 0)) begin
      tb_error($sformatf(
               "%s offset %0d: the register block saw TAP %0d, APB %0d accesses",
               names[kind],
               k,
               tap_idx + 1,
               apb_idx + 1
               ));
      return;
    end
    tap_cycle = periph_tap_log[tap_idx].cycle;
    apb_cycle = periph_apb_log[apb_idx].cycle;
    if (tap_cycle == apb_cycle) met++;
    tb_check(answer.done && !answer.error && !apb_err, $sformatf(
             "%s offset %0d: TAP %s, PSLVERR %0d", names[kind], k, tap_answer_text(answer), apb_err
             ));
    reg_read(RegRetention, final_value);
    case (kind)
      0: begin
        logic [31:0] want;
        want = (apb_cycle <= tap_cycle) ? tap_value : apb_value;
        tb_check(final_value == want, $sformatf(
                 "%s, APB in cycle %0d, TAP in %0d: RETENTION 0x%06h, expected 0x%06h",
                 names[kind],
                 apb_cycle,
                 tap_cycle,
                 final_value,
                 want
                 ));
      end
      1: begin
        logic [31:0] want;
        want = (apb_cycle <= tap_cycle) ? apb_value : old_value;
        tb_check(answer.rdata == want && final_value == apb_value, $sformatf(
                 "%s, APB in cycle %0d, TAP in %0d: TAP read 0x%06h, expected 0x%06h, final 0x%06h",
                 names[kind],
                 apb_cycle,
                 tap_cycle,
                 answer.rdata,
                 want,
                 final_value
                 ));
      end
      default: begin
        logic [31:0] want;
        want = (tap_cycle < apb_cycle) ? tap_value : old_value;
        tb_check(apb_rdata == want && final_value == tap_value, $sformatf(
                 "%s, APB in cycle %0d, TAP in %0d: APB read 0x%06h, expected 0x%06h, final 0x%06h",
                 names[kind],
                 apb_cycle,
                 tap_cycle,
                 apb_rdata,
                 want,
                 final_value
                 ));
      end
    endcase
  end
endtask

task automatic periph_apb_tap_same_cycle();
  int unsigned met;
  wait_loaded();
  tap_trst();
  for (int kind = 0; kind < 3; kind++) begin
    met = 0;
    for (int k = 0; k < 16; k++) periph_same_cycle_at(kind, k, met);
    tb_check(met >= 1, $sformatf(
             "case %0d: no offset put the APB and TAP accesses in the same cycle", kind));
    tb_info($sformatf("case %0d: %0d offsets met in one cycle", kind, met));
  end
  reg_write(RegRetention, 32'h1000);
endtask

// Starts over both ports in the first cycles after reset are
// refused until the broadcast is done, then accepted
task automatic periph_tap_start_during_broadcast();
  logic        [TapMaxBits-1:0] captured;
  tap_answer_t                  answer;
  bit err, covered;
  int          used;
  logic [31:0] data;
  logic [NumMems-1:0] done, fail;

  repair_clear_faults();
  repair_stuck(40, 30, 1, 8, 1);
  wait_loaded();
  tap_trst();
  tap_select(TapIrRegacc);

  // Core reset; meanwhile the TAP start is shifted and parked in Pause-DR
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  tap_dr_shift(TapRegaccLen, tap_request(1'b1, RegCmd, 32'h1), captured, 1'b1);
  @(negedge clk);
  #0.3;
  rst_n = 1'b1;
  periph_log_start();
  rec_log.delete();
  fork
    begin
      // Launched at the fourth rising TCK edge after the release
      @(posedge tck);
      tap_dr_resume();
      tap_dr_leave();
      tap_collect(answer);
      tb_check(answer.done && answer.error, $sformatf(
               "TAP start before the broadcast: %s, expected refused", tap_answer_text(answer)));
    end
    begin
      tb_idle(6);
      apb_write(RegCmd, 32'h1, err);
      tb_check(err, "APB start right after reset accepted");
      tb_swq = 1'b1;
      run_setup(ModeRepair, 1, 8, AlgoMarchCm, repair_group_mask(10));
      apb_write(RegCmd, 32'h1, err);
      tb_check(err, "APB start before the broadcast accepted");
    end
  join
  foreach (periph_tap_log[i])
    if (periph_tap_log[i].addr == RegCmd)
      tb_check(!periph_tap_log[i].loaded,
               "test too late: the TAP start reached the register block after the broadcast");
  foreach (periph_apb_log[i])
    if (periph_apb_log[i].addr == RegCmd)
      tb_check(!periph_apb_log[i].loaded,
               "test too late: an APB start reached the register block after the broadcast");
  tb_check(rec_log.size() == 0, "records seen after refused starts");
  reg_expect(RegStatus, 32'h0, 32'h1, "STATUS.BUSY after refused starts");

  // Accepted over the TAP once the broadcast is done
  wait_loaded();
  reg_write(RegIrqStatus, 32'hF);
  for (int i = 0; i < 200; i++) begin
    reg_read(RegStatus, data);
    if (data[StatusOpen]) break;
  end
  tap_write(RegCmd, 32'h1, err);
  tb_check(!err, "TAP start after the broadcast refused");
  run_wait();
  repair_expect_repaired(repair_group_mask(10), "start over the TAP");
  repair_check_records(repair_group_mask(10), "start over the TAP");
  quiesce(1'b1);
  repair_covered(40, 30, 8, covered, used);
  tb_check(covered && used == 1, $sformatf(
           "memory 40: cell (30, 8) covered %0d with %0d spares enabled", covered, used));

  // And over APB
  apb_write(RegCmd, 32'h1, err);
  tb_check(!err, "APB start after the broadcast refused");
  run_wait();
  run_summary(done, fail);
  tb_check(done == repair_group_mask(10) && fail == '0, $sformatf(
           "second run: DONE 0x%012h FAIL 0x%012h", done, fail));
  quiesce(1'b0);
endtask

// RESET TESTS
// trst_ni at points of a TAP write; the write stands exactly when the register
// block took it, and the TAP works from the first cycle it leaves reset
task automatic periph_reset_trst_mid_write();
  int unsigned                  delays   [8] = '{0, 1, 2, 4, 6, 9, 14, 40};
  logic        [TapMaxBits-1:0] captured;
  tap_answer_t                  answer;
  logic        [          31:0] data;
  bit                           err;

  wait_loaded();
  tap_trst();
  for (int point = 0; point < 9; point++) begin
    logic [31:0] old_value, new_value;
    int taken;
    old_value = 32'h0300 + 32'(point);
    new_value = 32'h0C00 + 32'(point);
    reg_write(RegRetention, old_value);
    tap_select(TapIrRegacc);
    tap_idle(2);
    periph_log_start();
    if (point == 0) begin
      // In Shift-DR, before anything is launched
      logic                  unused;
      logic [TapMaxBits-1:0] request;
      request = tap_request(1'b1, RegRetention, new_value);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      for (int i = 0; i < 20; i++) tap_step(1'b0, request[i], unused);
      #2;
      tap_trst_now(2);
    end else begin
      tap_dr_shift(TapRegaccLen, tap_request(1'b1, RegRetention, new_value), captured);
      tap_dr_leave();
      repeat (delays[point-1]) @(posedge clk);
      #0.4;
      tap_trst_now(2);
    end

    // APB is served while the TAP is in reset
    apb_read(RegId, data, err);
    tb_check(!err && data == PeriphIdValue, $sformatf(
             "point %0d: APB read of ID with the TAP in reset: 0x%08h err %0d", point, data, err));

    // First cycle out of reset: IDCODE selected, then REGACC with no answer
    begin
      logic unused;
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);
    end
    tap_dr_scan(32, '0, captured);
    tb_check(captured[31:0] === TapIdcode, $sformatf(
             "point %0d: first scan after trst_ni read 0x%08h", point, captured[31:0]));
    tap_regacc_scan(tap_request(1'b0, RegRetention, 32'h0), answer);
    tb_check(!answer.done && !answer.busy && !answer.error, $sformatf(
             "point %0d: first REGACC capture after trst_ni: %s", point, tap_answer_text(answer)));
    tap_collect(answer);
    tb_idle(20);
    periph_log_on = 1'b0;

    taken         = 0;
    foreach (periph_tap_log[i])
    if (periph_tap_log[i].write && periph_tap_log[i].addr == RegRetention) taken++;
    reg_read(RegRetention, data);
    tb_check(taken <= 1, $sformatf(
             "point %0d: the write reached the register block %0d times", point, taken));
    tb_check(data == (taken != 0 ? new_value : old_value), $sformatf(
             "point %0d: RETENTION 0x%06h with the write taken %0d times (old 0x%06h, new 0x%06h)",
             point,
             data,
             taken,
             old_value,
             new_value
             ));
    tb_check(answer.done && !answer.error && answer.rdata == data, $sformatf(
             "point %0d: TAP read after the reset %s, APB reads 0x%06h",
             point,
             tap_answer_text(
                 answer
             ),
             data
             ));
    if (point == 0) tb_check(taken == 0, "a write cut in Shift-DR reached the register block");
    if (point == 8) tb_check(taken == 1, "a completed write did not reach the register block");
  end
  reg_write(RegRetention, 32'h1000);
endtask

// Five TMS ones while a REGACC access is pending. The reset starts at the
// edge that leaves Update-DR or after some Run-Test/Idle cycles, for a write
// and for a read. The answer is never captured, the core side finishes the
// access only if it has taken it, and it serves the next access normally.
task automatic periph_reset_tms_mid_access();
  logic        [TapMaxBits-1:0] captured;
  tap_answer_t                  answer;
  logic        [          31:0] data;
  bit                           err;

  wait_loaded();
  tap_trst();
  for (int point = 0; point < 8; point++) begin
    logic [31:0] old_value, new_value;
    int unsigned idle_cycles;
    bit          write;
    int          taken;
    idle_cycles = point / 2;
    write       = (point % 2) == 0;
    old_value   = 32'h0500 + 32'(point);
    new_value   = 32'h0A00 + 32'(point);
    reg_write(RegRetention, old_value);
    tap_select(TapIrRegacc);
    tap_idle(2);
    periph_log_start();
    tap_dr_shift(TapRegaccLen, tap_request(write, RegRetention, new_value), captured);
    answer = tap_answer(captured);
    tb_check(!answer.busy, $sformatf("point %0d: REGACC busy before the launch", point));
    if (idle_cycles != 0) tap_steps_tms(1'b0, idle_cycles);
    tap_tms_reset();

    // APB is served while the TAP sits in Test-Logic-Reset
    apb_read(RegId, data, err);
    tb_check(!err && data == PeriphIdValue, $sformatf(
             "point %0d: APB read of ID with the TAP in reset: 0x%08h err %0d", point, data, err));

    // IDCODE selected, then REGACC captures no access since the reset
    tap_dr_scan(32, '0, captured);
    tb_check(captured[31:0] === TapIdcode, $sformatf(
             "point %0d: first scan after the TMS reset read 0x%08h", point, captured[31:0]));
    tap_regacc_scan(tap_request(1'b0, RegRetention, 32'h0), answer);
    tb_check(
        !answer.done && !answer.busy && !answer.error && answer.rdata == '0, $sformatf(
        "point %0d: first REGACC capture after the TMS reset: %s", point, tap_answer_text(answer)));
    tap_collect(answer);
    tb_idle(20);
    periph_log_on = 1'b0;

    // The abandoned access reached the register block at most once, and only
    // then took effect
    taken         = 0;
    foreach (periph_tap_log[i])
    if (periph_tap_log[i].addr == RegRetention && periph_tap_log[i].write) taken++;
    reg_read(RegRetention, data);
    tb_check(taken <= (write ? 1 : 0), $sformatf(
             "point %0d: %0d TAP writes reached the register block", point, taken));
    if (write) begin
      tb_check(data == (taken != 0 ? new_value : old_value), $sformatf(
               "point %0d: RETENTION 0x%06h with the write taken %0d times (old 0x%06h, new 0x%06h)",
               point,
               data,
               taken,
               old_value,
               new_value
               ));
      // Two Run-Test/Idle cycles put Test-Logic-Reset past the third edge after
      // Update-DR, by which the access has completed
      if (idle_cycles >= 2)
        tb_check(taken == 1 && data == new_value, $sformatf(
                 "point %0d: write completed before the TMS reset did not stand", point));
    end else begin
      tb_check(data == old_value, $sformatf(
               "point %0d: RETENTION 0x%06h after an abandoned read, expected 0x%06h",
               point,
               data,
               old_value
               ));
    end

    // The core side is idle again: the read launched by the first scan is answered
    tb_check(answer.done && !answer.error && answer.rdata == data, $sformatf(
             "point %0d: TAP read after the TMS reset %s, APB reads 0x%06h",
             point,
             tap_answer_text(
                 answer
             ),
             data
             ));
    tap_write(RegRetention, old_value ^ 32'h0000_0F0F, err);
    tb_check(!err, $sformatf("point %0d: TAP write after the TMS reset refused", point));
    reg_expect(RegRetention, old_value ^ 32'h0000_0F0F, 32'hFFFF_FFFF, $sformatf(
               "point %0d: TAP write after the TMS reset", point));
  end
  reg_write(RegRetention, 32'h1000);
endtask

// rst_ni during TAP accesses: error answers, and the register back at reset
task automatic periph_reset_core_mid_tap();
  logic        [TapMaxBits-1:0] captured;
  tap_answer_t                  answer;
  logic        [          31:0] data;
  bit err, first_open;

  wait_loaded();
  tap_trst();
  tap_write(RegRetention, 32'h0012_3456, err);
  tb_check(!err, "TAP write before the resets refused");
  reg_expect(RegRetention, 32'h0012_3456, 32'hFFFF_FFFF, "RETENTION written over the TAP");

  // Reset one core cycle after the launch: error, register at reset value
  tap_launch(1'b1, RegRetention, 32'h0065_4321, answer);
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  tb_idle(10);
  @(negedge clk);
  #0.3;
  rst_n = 1'b1;
  tap_idle(6);
  tap_collect(answer);
  tb_check(answer.done && answer.error && answer.rdata == 0, $sformatf(
           "TAP write meeting a core reset: %s, expected done and error", tap_answer_text(answer)));
  wait_loaded();
  reg_expect(RegRetention, 32'h1000, 32'hFFFF_FFFF, "RETENTION after a write met a core reset");
  tap_read(RegRetention, data, err);
  tb_check(!err && data == 32'h1000, $sformatf("TAP read after the reset: 0x%08h err %0d", data, err
           ));

  // An answer that reached the TAP before the reset is kept
  tap_launch(1'b0, RegId, 32'h0, answer);
  tap_idle(4);
  tb_reset(10);
  tap_collect(answer);
  tb_check(answer.done && !answer.error && answer.rdata == PeriphIdValue, $sformatf(
           "TAP read completed before a core reset: %s", tap_answer_text(answer)));

  // Launched while rst_ni is low
  @(posedge clk);
  #0.6;
  rst_n = 1'b0;
  tap_launch(1'b0, RegId, 32'h0, answer);
  tap_collect(answer);
  tb_check(answer.done && answer.error && answer.rdata == 0, $sformatf(
           "TAP read launched in core reset: %s", tap_answer_text(answer)));

  // Launched at the first rising TCK edge after the release: error; APB in
  // its access phase when pready_o rises is served
  tap_idle(2);
  tap_dr_shift(TapRegaccLen, tap_request(1'b0, RegBudget, 32'h0), captured);
  fork
    begin
      @(negedge tck);
      #6;
      rst_n = 1'b1;
    end
    begin
      tap_dr_leave();
      tap_collect(answer);
      tb_check(
          answer.done && answer.error, $sformatf(
          "TAP read launched at the first edge after the core reset: %s", tap_answer_text(answer)));
    end
    begin
      apb_read(RegBudget, data, err);
      tb_check(first_open && !err && data == 32'd8, $sformatf(
               "first APB read after reset: BUDGET 0x%08h err %0d in access phase %0d",
               data,
               err,
               first_open
               ));
    end
    begin
      first_open = 1'b0;
      @(posedge rst_n);
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      first_open = psel && penable;
    end
  join

  // Launched at the third edge or later: served normally
  tap_launch(1'b0, RegBudget, 32'h0, answer);
  tap_collect(answer);
  tb_check(answer.done && !answer.error && answer.rdata == 32'd8, $sformatf(
           "TAP read of BUDGET after the reset: %s", tap_answer_text(answer)));
  wait_loaded();
endtask

// rst_ni during APB accesses with TAP and functional traffic: the waiting
// access is served after the release, and the state is the reset state
task automatic periph_reset_core_mid_apb();
  logic        [31:0] data;
  tap_answer_t        answer;
  bit                 err;

  repair_clear_faults();
  wait_loaded();
  tap_trst();
  fn_clear_stats();
  fn_rate             = 60;
  fn_need_ready       = 1'b0;
  fn_during_reset     = 1'b1;
  fn_check_reset_zero = 1'b1;
  fn_enable           = 1'b1;
  tb_idle(500);

  for (int phase = 0; phase < 3; phase++) begin
    bit          first_open;
    logic [31:0] value;
    value = 32'h0040_0000 + 32'(phase);
    reg_write(RegBudget, 32'd5);
    fork
      begin
        // phase 0 and 2: write RETENTION, phase 1: read BUDGET
        if (phase == 1) apb_read(RegBudget, data, err);
        else apb_write(RegRetention, value, err);
      end
      begin
        // Reset in the setup phase (phase 0, 1) or the access phase (phase 2)
        wait (psel === 1'b1);
        if (phase == 2) @(posedge clk);
        #0.5;
        rst_n = 1'b0;
        tb_idle(7);
        @(negedge clk);
        #0.3;
        rst_n = 1'b1;
      end
      begin
        first_open = 1'b0;
        @(negedge rst_n);
        @(posedge rst_n);
        @(negedge clk);
        while (pready !== 1'b1) @(negedge clk);
        first_open = psel && penable;
      end
    join
    tb_check(first_open && !err, $sformatf(
             "phase %0d: the access met by the reset was not served when pready_o rose (err %0d)",
             phase,
             err
             ));
    if (phase == 1)
      tb_check(data == 32'd8, $sformatf("phase 1: BUDGET read after reset 0x%08h, expected 8", data
               ));
    else
      reg_expect(RegRetention, value, 32'hFFFF_FFFF, $sformatf(
                 "phase %0d: RETENTION written by the access met by the reset", phase));
    reg_expect(RegBudget, 32'd8, 32'hFFFF_FFFF, $sformatf("phase %0d: BUDGET after reset", phase));
    // The TAP is untouched and serves the core once it is up
    tap_read(RegCtrl, data, err);
    tb_check(!err && data == 32'h12, $sformatf(
             "phase %0d: TAP read of CTRL after the core reset 0x%08h err %0d", phase, data, err));
    wait_loaded();
    tb_idle(300);
  end
  tb_check(fn_zero_checks > 0, "no read data checked in reset");
  fn_enable           = 1'b0;
  fn_during_reset     = 1'b0;
  fn_check_reset_zero = 1'b0;
  fn_need_ready       = 1'b1;
  tb_idle(4);
  tb_check(fn_min_checked(RepairAllMems) >= 20, $sformatf(
           "only %0d functional reads checked", fn_min_checked(RepairAllMems)));
endtask

// SELF-TEST
task automatic periph_selftest_strap_faults();
  int                 picks    [7] = '{2, 13, 30, 33, 38, 41, 46};
  logic [NumMems-1:0] all_mems;
  logic [       31:0] data;
  bit err, busy_seen, refusals_done;

  if (selftest_strap !== 1'b1) tb_fatal("the strap is low; this test runs with +STRAP=1");
  void'($urandom(12));
  all_mems = RepairAllMems;
  repair_clear_faults();
  foreach (picks[i]) repair_random_faults(picks[i]);
  repair_stuck(5, 200, 1, 79, 1);
  repair_stuck(36, 100, 2, 0, 0);
  repair_stuck(44, 63, 3, 95, 1);
  tb_check(
      (repair_faulty & 48'h0000_FFFF_FFFF) != 0 && (repair_faulty & 48'h00FF_0000_0000) != 0 &&
               (repair_faulty & 48'hFF00_0000_0000) != 0,
      "faults missing from a shape");

  // Power up again with the faults in place
  periph_edges_clear();
  rec_log.delete();
  active_seen = '0;
  tb_reset(8);
  periph_edges_clear();
  tb_idle(12);
  reg_read(RegStatus, data);
  tb_check(data[StatusBusy] && !data[StatusReady], $sformatf(
           "STATUS 0x%02h right after reset with the strap set, expected BUSY", data[7:0]));

  busy_seen     = 1'b0;
  refusals_done = 1'b0;
  forever begin
    logic [31:0] ist, irq_status;
    bit ready_at_read;
    reg_read(RegIstStatus, ist);
    ready_at_read = pe_ready_rise != 0 && apb_rsp_cycle >= pe_ready_rise;
    tb_check(ist[IstSelftestDone] == ready_at_read, $sformatf(
             "IST_STATUS.SELFTEST_DONE %0b at cycle %0d, ready_o rose at %0d",
             ist[IstSelftestDone],
             apb_rsp_cycle,
             pe_ready_rise
             ));
    reg_read(RegIrqStatus, irq_status);
    ready_at_read = pe_ready_rise != 0 && apb_rsp_cycle >= pe_ready_rise;
    tb_check(irq_status[IrqDone] == ready_at_read, $sformatf(
             "IRQ_STATUS.DONE %0b at cycle %0d, ready_o rose at %0d",
             irq_status[IrqDone],
             apb_rsp_cycle,
             pe_ready_rise
             ));
    if (ready === 1'b1) break;
    reg_read(RegStatus, data);
    if (data[StatusBusy]) busy_seen = 1'b1;
    else tb_error($sformatf("STATUS.BUSY low during the self-test at cycle %0d", apb_rsp_cycle));
    if (!refusals_done && pe_first_active != 0) begin
      refusals_done = 1'b1;
      apb_write(RegCmd, 32'h1, err);
      tb_check(err, "CMD.START accepted during the self-test");
      apb_write(RegDumpCtrl, (32'd40 << 8) | 32'h1, err);
      tb_check(err, "DUMP_CTRL.START accepted during the self-test");
      apb_write(RegIstCtrl, 32'h1, err);
      tb_check(err, "IST_CTRL.START accepted during the self-test");
    end
    if (cycle > 3_000_000) begin
      tb_fatal("ready_o did not rise within 3,000,000 cycles with the strap set");
      break;
    end
    tb_idle(pe_first_active != 0 ? 150 : 20);
  end
  tb_check(busy_seen && refusals_done, "self-test never seen running");
  tb_check(pe_loaded_rise != 0 && pe_first_active > pe_loaded_rise, $sformatf(
           "first test command at cycle %0d, broadcast done at %0d", pe_first_active, pe_loaded_rise
           ));
  tb_check(pe_ready_rise > pe_last_active, $sformatf(
           "ready_o rose at cycle %0d, last test command at %0d", pe_ready_rise, pe_last_active));
  tb_check(!pe_fuse_prog, "fuse_prog_o pulsed during the self-test");
  tb_check(active_seen == all_mems, $sformatf(
           "memories never tested by the self-test: 0x%012h", ~active_seen));
  reg_expect(RegIstStatus, 32'h2, 32'h7F, "IST_STATUS after a repairable self-test");
  reg_expect(RegStatus, 32'h6, 32'h7, "STATUS after the self-test");

  // Repaired in the soft registers, then correct data at the functional ports
  repair_expect_repaired(all_mems, "self-test");
  repair_check_records(all_mems, "self-test");
  repair_check_spares(all_mems, "self-test");
  tb_check(fuse_pulses == 0, "fuse words programmed by the self-test");
  repair_traffic(all_mems, 3000, "self-test");
  tb_check(ready === 1'b1, "ready_o fell after the self-test");
endtask

task automatic periph_selftest_strap_low();
  logic [31:0] data;
  if (selftest_strap !== 1'b0) tb_fatal("the strap is set; this test runs with it low");
  pe_ready_follows = 1'b1;
  periph_edges_clear();
  active_seen = '0;
  tb_reset(8);
  periph_edges_clear();
  wait_loaded();
  tb_idle(4);
  tb_check(pe_loaded_rise != 0 && pe_ready_rise == pe_loaded_rise, $sformatf(
           "ready_o rose at cycle %0d, repair_loaded_o at %0d", pe_ready_rise, pe_loaded_rise));
  tb_idle(3000);
  tb_check(active_seen == '0, $sformatf("memories tested with the strap low: 0x%012h", active_seen
           ));
  reg_expect(RegStatus, 32'h6, 32'h7, "STATUS with the strap low");
  reg_expect(RegIstStatus, 32'h0, 32'h7F, "IST_STATUS with the strap low");
  reg_expect(RegIrqStatus, 32'h8, 32'hF, "IRQ_STATUS with the strap low");

  // A strap raised after the broadcast is ignored
  selftest_strap = 1'b1;
  tb_idle(4000);
  tb_check(active_seen == '0, "a strap raised after the broadcast started a test");
  tb_check(ready === 1'b1, "ready_o fell when the strap rose after the broadcast");
  reg_expect(RegIstStatus, 32'h0, 32'h7F, "IST_STATUS with the strap raised late");
  reg_expect(RegStatus, 32'h0, 32'h1, "STATUS.BUSY with the strap raised late");
  selftest_strap = 1'b0;

  // ready_o falls with the core reset and rises with repair_loaded_o again
  periph_edges_clear();
  tb_reset(8);
  tb_check(pe_ready_fall != 0, "ready_o did not fall in reset");
  periph_edges_clear();
  wait_loaded();
  tb_idle(4);
  tb_check(pe_loaded_rise != 0 && pe_ready_rise == pe_loaded_rise, $sformatf(
           "after a second reset ready_o rose at cycle %0d, repair_loaded_o at %0d",
           pe_ready_rise,
           pe_loaded_rise
           ));
  tb_check(active_seen == '0, "memories tested after the second reset");
  pe_ready_follows = 1'b0;
endtask

// IN-SYSTEM TEST
task automatic periph_ist_quiesce();
  logic [NumMems-1:0] sel, others;
  periph_spares_t old_state, after;
  longint unsigned access_before[NumMems];
  logic [31:0] status, data;
  longint unsigned start_cycle;
  bit              err;

  // Group 10, and memories 8 and 33 without the rest of their groups
  sel    = repair_group_mask(10) | (NumMems'(1) << 8) | (NumMems'(1) << 33);
  others = ~sel;
  repair_clear_faults();
  repair_stuck(8, 100, 2, 40, 1);
  repair_stuck(8, 101, 0, 41, 0);
  repair_stuck(33, 60, 3, 143, 1);
  repair_stuck(41, 12, 1, 30, 1);
  repair_stuck(43, 50, 2, 7, 0);
  repair_stuck(43, 51, 2, 7, 0);
  repair_stuck(43, 52, 2, 7, 1);
  wait_loaded();

  // Repairs in place before the test, inside and outside the selection
  quiesce(1'b1);
  begin
    abr_rep_rec_t records[5];
    records = '{
        repair_rec(RepLocRow, 42, 0, 0, 7),
        repair_rec(RepLocRow, 9, 0, 0, 55),
        repair_rec(RepLocCol, 34, 1, 0, 17),
        repair_rec(RepLocRow, 44, 1, 0, 3),
        repair_rec(RepLocCol, 11, 0, 0, 66)
    };
    foreach (records[i]) begin
      repair_write_record(records[i], status);
      tb_check(!status[1], $sformatf("record 0x%05h refused", records[i]));
    end
  end
  periph_snapshot(old_state);

  // The home node fills the memories left out; the selected ones hold the
  // injected faults and lose their contents anyway
  quiesce(1'b0);
  fn_clear_stats();
  fn_allow  = others;
  fn_rate   = 60;
  fn_enable = 1'b1;
  tb_idle(2000);

  // Test-only mode in CTRL is overridden by the in-system test
  reg_write(RegCtrl, 32'h010);
  reg_write(RegMemEn0, sel[31:0]);
  reg_write(RegMemEn1, 32'(sel[47:32]));
  reg_write(RegAlgo, 32'(AlgoMarchCm));
  reg_write(RegRunopt, 32'h10);
  reg_write(RegBudget, 32'd8);
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  active_seen = '0;
  periph_edges_clear();
  fork
    begin
      apb_write(RegIstCtrl, 32'h1, err);
      start_cycle = apb_rsp_cycle;
      tb_check(!err, "IST_CTRL.START refused with the home node running");
    end
    begin
      // The home node stops at the request; count array accesses from there
      wait (quiesce_req === 1'b1);
      tb_idle(2);
      for (int m = 0; m < NumMems; m++) access_before[m] = abr_dpi_access_count(m);
      fn_enable = 1'b0;
    end
  join
  periph_ist_wait(2_000_000, status);

  // Handshake order
  tb_check(
      pe_qreq_rise > start_cycle && pe_qreq_rise <= start_cycle + 3, $sformatf(
      "quiesce_req_o rose at cycle %0d, the start was written at %0d", pe_qreq_rise, start_cycle));
  tb_check(pe_qack_rise > pe_qreq_rise, "acknowledge before the request");
  tb_check(pe_first_active > pe_qack_rise + 1, $sformatf(
           "first test command at cycle %0d, acknowledge at %0d", pe_first_active, pe_qack_rise));
  tb_check(pe_qreq_fall > pe_last_active, $sformatf(
           "quiesce_req_o fell at cycle %0d, last test command at %0d", pe_qreq_fall, pe_last_active
           ));
  tb_check(pe_qreq_rises == 1, $sformatf("quiesce_req_o rose %0d times", pe_qreq_rises));
  tb_check(pe_overlap == 0, $sformatf(
           "%0d cycles with home-node traffic and a memory under test", pe_overlap));
  tb_check(active_seen == sel, $sformatf(
           "memories tested 0x%012h, selected 0x%012h", active_seen, sel));
  for (int m = 0; m < NumMems; m++)
    if (tb_mismatch(others[m] && abr_dpi_access_count(m) != access_before[m]))
      tb_error($sformatf(
               "memory %0d outside the selection accessed %0d times during the test",
               m,
               abr_dpi_access_count(
                   m
               ) - access_before[m]
               ));

  // Outcome
  tb_check(status[6:0] == 7'h08, $sformatf("IST_STATUS 0x%02h, expected DONE only", status[6:0]));
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after the in-system test");
  repair_expect_repaired(sel, "in-system test");
  repair_check_records(sel, "in-system test");

  // Steering outside the selection unchanged, repairs inside kept and added
  quiesce(1'b1);
  periph_snapshot(after);
  periph_compare_spares(old_state, after, others, 8'hFF, "in-system test");
  for (int s = 0; s < 2; s++) begin
    tb_check(
        after.glb_row[2][s] == old_state.glb_row[2][s] &&
                 after.com_col[2][s] == old_state.com_col[2][s],
        $sformatf("tag group 2 group spare %0d changed by a test of memory 8 alone", s));
  end
  tb_check(periph_enabled(after.loc_row[42][0], 7),
           "repair of memory 42 in place before the test lost");
  periph_check_covered(after, sel, "in-system test");

  // The home node restores its data; the memories left out kept theirs
  fn_forget(sel);
  repair_traffic(RepairAllMems, 3000, "after the in-system test");
  reg_write(RegCtrl, 32'h012);
endtask

// Previous run whose summaries a test without a run must leave alone
task automatic periph_ist_prior_run(output logic [NumMems-1:0] done,
                                    output logic [NumMems-1:0] fail, output abr_mem_info_t info);
  repair_clear_faults();
  repair_stuck(45, 20, 1, 9, 1);
  wait_loaded();
  repair_run(repair_group_mask(11), ModeTest, 8);
  quiesce(1'b0);
  run_summary(done, fail);
  mem_status(45, info);
  tb_check(done == repair_group_mask(11) && fail == NumMems'(1) << 45, $sformatf(
           "prior test-only run: DONE 0x%012h FAIL 0x%012h", done, fail));
endtask

task automatic periph_ist_start(input logic [NumMems-1:0] sel);
  bit err;
  reg_write(RegMemEn0, sel[31:0]);
  reg_write(RegMemEn1, 32'(sel[47:32]));
  reg_write(RegIrqStatus, 32'hF);
  rec_log.delete();
  active_seen = '0;
  periph_edges_clear();
  apb_write(RegIstCtrl, 32'h1, err);
  tb_check(!err, "IST_CTRL.START refused");
endtask

task automatic periph_ist_timeout();
  logic [NumMems-1:0] done0, fail0, done, fail;
  abr_mem_info_t info0, info;
  logic            [31:0] status;
  longint unsigned        offset;

  periph_ist_prior_run(done0, fail0, info0);

  // No acknowledge
  hn_ack_enable = 1'b0;
  periph_ist_start(repair_group_mask(10));
  periph_ist_wait(100_000, status);
  tb_check(pe_qreq_rise != 0 && pe_qreq_fall - pe_qreq_rise == PeriphIstTimeout, $sformatf(
           "quiesce_req_o high from cycle %0d to %0d, expected %0d cycles",
           pe_qreq_rise,
           pe_qreq_fall,
           PeriphIstTimeout
           ));
  tb_check(active_seen == '0, $sformatf("memories tested without acknowledge: 0x%012h", active_seen
           ));
  tb_check(status[6:0] == 7'h10, $sformatf("IST_STATUS 0x%02h, expected TIMEOUT only", status[6:0]
           ));
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after the time-out");
  run_summary(done, fail);
  mem_status(45, info);
  tb_check(done == done0 && fail == fail0 && info == info0, $sformatf(
           "summaries changed by a timed-out test: DONE 0x%012h FAIL 0x%012h state %0d",
           done,
           fail,
           info.state
           ));

  // Measure the model's acknowledge delay, then acknowledge 4,093 cycles
  // after the request: the test runs
  hn_ack_enable = 1'b1;
  hn_ack_delay  = 4;
  periph_ist_start(repair_group_mask(10));
  periph_ist_wait(1_000_000, status);
  tb_check(status[6:0] == 7'h08, $sformatf(
           "IST_STATUS 0x%02h with a prompt acknowledge", status[6:0]));
  offset       = pe_qack_rise - pe_qreq_rise - hn_ack_delay;
  hn_ack_delay = PeriphIstAckTaken - int'(offset);
  periph_ist_start(repair_group_mask(10));
  periph_ist_wait(1_000_000, status);
  tb_check(pe_qack_rise - pe_qreq_rise == PeriphIstAckTaken, $sformatf(
           "acknowledge %0d cycles after the request, meant %0d",
           pe_qack_rise - pe_qreq_rise,
           PeriphIstAckTaken
           ));
  tb_check(status[6:0] == 7'h08, $sformatf(
           "IST_STATUS 0x%02h with the acknowledge %0d cycles after the request",
           status[6:0],
           PeriphIstAckTaken
           ));
  tb_check(active_seen == repair_group_mask(10), "late acknowledge: group 10 not tested");
  hn_ack_delay = 4;
endtask

task automatic periph_ist_stop();
  logic [NumMems-1:0] done0, fail0, done, fail, mems;
  abr_mem_info_t info0, info;
  logic [31:0] status;
  bit          err;

  periph_ist_prior_run(done0, fail0, info0);
  mems = repair_group_mask(8) | repair_group_mask(9) | repair_group_mask(10) |
      repair_group_mask(11);
  reg_write(RegBudget, 32'd4);

  // Stop while waiting for the acknowledge
  hn_ack_enable = 1'b0;
  periph_ist_start(mems);
  tb_idle(300);
  apb_write(RegCmd, 32'h2, err);
  tb_check(!err, "CMD.STOP refused while the in-system test waits");
  periph_ist_wait(10_000, status);
  tb_check(
      pe_qreq_fall != 0 && pe_qreq_fall < pe_qreq_rise + 400, $sformatf(
      "quiesce_req_o from cycle %0d to %0d after a stop while waiting", pe_qreq_rise, pe_qreq_fall
      ));
  tb_check(active_seen == '0, "memories tested after a stop while waiting");
  tb_check(status[6:0] == 7'h20, $sformatf("IST_STATUS 0x%02h, expected STOPPED only", status[6:0]
           ));
  reg_expect(RegIrqStatus, 32'h1, 32'h1, "IRQ_STATUS.DONE after a stop while waiting");
  run_summary(done, fail);
  tb_check(done == done0 && fail == fail0, "summaries changed by a test stopped while waiting");
  hn_ack_enable = 1'b1;
  tb_idle(20);

  // CMD.STOP, and then a falling acknowledge, once the first group is done
  for (int how = 0; how < 2; how++) begin
    logic [31:0] done1;
    periph_ist_start(mems);
    forever begin
      tb_idle(200);
      reg_read(RegDone1, done1);
      if (done1[3:0] == 4'hF) break;
      reg_read(RegIstStatus, status);
      if (tb_mismatch(!status[IstBusy])) begin
        tb_error($sformatf(
                 "stop %0d: in-system test not running before its first group was done", how));
        break;
      end
    end
    if (how == 0) begin
      apb_write(RegCmd, 32'h2, err);
      tb_check(!err, "CMD.STOP refused during the in-system test");
    end else begin
      hn_ack_enable = 1'b0;
    end
    periph_ist_wait(1_000_000, status);
    tb_check(status[6:0] == 7'h20, $sformatf(
             "stop %0d: IST_STATUS 0x%02h, expected STOPPED only", how, status[6:0]));
    tb_check(pe_qreq_fall > pe_last_active, $sformatf(
             "stop %0d: quiesce_req_o fell at cycle %0d, last test command at %0d",
             how,
             pe_qreq_fall,
             pe_last_active
             ));
    reg_expect(RegStatus, 32'h80, 32'h81, $sformatf("stop %0d: STATUS.STOPPED", how));
    run_summary(done, fail);
    tb_check(done[35:32] == 4'hF && done[47:44] == 4'h0 && fail == '0, $sformatf(
             "stop %0d: DONE 0x%012h FAIL 0x%012h", how, done, fail));
    for (int m = 44; m < 48; m++) begin
      mem_status(m, info);
      tb_check(info.state == StNotRun, $sformatf(
               "stop %0d: memory %0d state %0d, expected not run", how, m, info.state));
    end
    hn_ack_enable = 1'b1;
    tb_idle(50);
  end
  reg_write(RegBudget, 32'd8);
endtask

// DUMP
task automatic periph_dump_records();
  localparam int unsigned Mem = 45;
  localparam int unsigned ReadGap = 1000;
  march_cfg_t        cfg;
  logic       [31:0] words[$];
  logic [31:0] data, level;
  int unsigned expected, max_level;
  longint unsigned start, duration;
  bit            err;
  abr_mem_info_t info;
  logic [NumMems-1:0] done, fail;

  wait_loaded();
  march_clear_all();
  march_reset_spares();
  march_program.delete();
  repair_clear_faults();
  repair_stuck(Mem, 3, 1, 10, 1);
  repair_stuck(Mem, 20, 2, 95, 0);
  repair_stuck(Mem, 40, 0, 5, 1);
  repair_stuck(Mem, 40, 0, 6, 0);
  repair_stuck(Mem, 40, 0, 70, 1);
  repair_stuck(Mem, TrkRows, 3, 50, 1);
  repair_stuck(Mem, 10, 1, TrkBits + 1, 0);
  cfg      = march_default_cfg(AlgoMarchCm);
  expected = march_predict(Mem, cfg, 1'b1);
  tb_check(expected > 8, $sformatf("only %0d records predicted", expected));

  quiesce(1'b1);
  reg_write(RegAlgo, 32'(AlgoMarchCm));
  reg_write(RegRunopt, 32'h10);
  reg_write(RegIrqStatus, 32'hF);
  active_seen = '0;
  start       = cycle;
  apb_write(RegDumpCtrl, (32'(Mem) << 8) | 32'h1, err);
  tb_check(!err, "DUMP_CTRL.START refused with the access open");

  // Slow reads, every third one through the TAP
  max_level = 0;
  duration  = 0;
  for (int n = 0; n < 2 * int'(expected) + 40; n++) begin
    logic [31:0] word;
    bit          busy;
    tb_idle(ReadGap);
    reg_read(RegDumpStatus, level);
    busy = level[8];
    if (level[7:0] > max_level) max_level = level[7:0];
    if (!busy && duration == 0) duration = cycle - start;
    if (n % 3 == 2) begin
      tap_read(RegDumpData, word, err);
      tb_check(!err, "DUMP_DATA read over the TAP refused");
    end else begin
      reg_read(RegDumpData, word);
    end
    if (word[31]) words.push_back(word);
    else tb_check(word == 0, $sformatf("DUMP_DATA 0x%08h without VALID", word));
    if (!busy && level[7:0] == 0 && !word[31]) break;
  end
  tb_check(duration != 0, "dump still busy after the reads");

  // Records against the prediction
  tb_check(words.size() == expected, $sformatf(
           "%0d dump records, %0d predicted", words.size(), expected));
  foreach (words[i]) begin
    march_rec_t        want;
    logic       [31:0] exp_word;
    if (i >= expected) break;
    want = march_pred[Mem][i];
    exp_word = {
      1'b1,
      1'b0,
      1'(want.test),
      1'(want.multi),
      2'(want.col),
      10'(want.row),
      8'(want.hi),
      8'(want.lo)
    };
    if (tb_mismatch(words[i] !== exp_word)) begin
      tb_error($sformatf(
               "dump record %0d 0x%08h, predicted 0x%08h (row %0d col %0d lo %0d hi %0d multi %0d)",
               i,
               words[i],
               exp_word,
               want.row,
               want.col,
               want.lo,
               want.hi,
               want.multi
               ));
      break;
    end
  end

  // The engine was held: slower than at speed, never more than the FIFO
  tb_check(duration > longint'(abr_dpi_march_cycles()) + ReadGap, $sformatf(
           "dump took %0d cycles, the March alone %0d", duration, abr_dpi_march_cycles()));
  tb_check(max_level <= 4, $sformatf("DUMP_STATUS.LEVEL reached %0d", max_level));
  tb_check(active_seen == NumMems'(1) << Mem, $sformatf(
           "memories tested by the dump: 0x%012h", active_seen));

  // Status of a test-only run of the memory
  mem_status(Mem, info);
  tb_check(info.state == StFail, $sformatf("memory %0d state %0d after the dump", Mem, info.state));
  run_summary(done, fail);
  tb_check(done == NumMems'(1) << Mem && fail == NumMems'(1) << Mem, $sformatf(
           "DONE 0x%012h FAIL 0x%012h after the dump", done, fail));
  reg_expect(RegDumpStatus, 32'h0, 32'h1FF, "DUMP_STATUS after the dump");
  reg_expect(RegDumpData, 32'h0, 32'hFFFF_FFFF, "DUMP_DATA with the FIFO empty");
  quiesce(1'b0);
endtask

// BUILD OPTIONS
task automatic periph_opt_smoke();
  logic [NumMems-1:0] mems;
  logic [       31:0] data;
  bit                 err;

  // The list line names the build
  if (test_name != (NumLanes == 1 && !HasSelftest && !HasFuseProg && !HasDump ? "opt_minimal" :
                    NumLanes == 2 && !HasSelftest && HasFuseProg && HasDump ? "opt_no_selftest" :
                    NumLanes == 2 && HasSelftest && !HasFuseProg && HasDump ? "opt_no_fuseprog" :
                    NumLanes == 2 && HasSelftest && HasFuseProg && !HasDump ? "opt_no_dump" : "none"))
    tb_fatal($sformatf(
             "%s runs on a build with NumLanes %0d HasSelftest %0d HasFuseProg %0d HasDump %0d",
             test_name,
             NumLanes,
             HasSelftest,
             HasFuseProg,
             HasDump
             ));
  pe_ready_follows = !HasSelftest;
  wait_loaded();
  if (!HasSelftest)
    tb_check(ready === 1'b1, $sformatf(
             "ready_o low after the broadcast in a build without the self-test (strap %0b)",
             selftest_strap
             ));
  reg_expect(RegFeature, periph_feature(), 32'hFFFF_FFFF, "FEATURE of this build");
  tb_info($sformatf(
          "build NumLanes %0d HasSelftest %0d HasFuseProg %0d HasDump %0d",
          NumLanes,
          HasSelftest,
          HasFuseProg,
          HasDump
          ));

  // Commands of the units left out are refused with the access open
  quiesce(1'b1);
  if (!HasSelftest) begin
    apb_write(RegIstCtrl, 32'h1, err);
    tb_check(err, "IST_CTRL.START accepted in a build without the self-test");
    reg_expect(RegIstStatus, 32'h0, 32'hFFFF_FFFF, "IST_STATUS without the self-test");
    tb_check(quiesce_req === 1'b1, "quiesce_req_o does not follow CTRL.SWQ");
  end
  if (!HasFuseProg) begin
    apb_write(RegFuseCtrl, 32'h1, err);
    tb_check(err, "FUSE_CTRL.PROGRAM accepted in a build without fuse programming");
    reg_expect(RegFuseStatus, 32'h10, 32'h1F, "FUSE_STATUS.REFUSED set, BUSY and errors clear");
    tb_idle(100);
    tb_check(fuse_pulses == 0 && fuse_prog !== 1'b1, "fuse programmed without fuse programming");
  end
  if (!HasDump) begin
    apb_write(RegDumpCtrl, (32'd40 << 8) | 32'h1, err);
    tb_check(err, "DUMP_CTRL.START accepted in a build without the dump");
    apb_write(RegDumpCtrl, 32'd40 << 8, err);
    tb_check(err, "DUMP_CTRL.INDEX write accepted in a build without the dump");
    reg_expect(RegDumpStatus, 32'h0, 32'hFFFF_FFFF, "DUMP_STATUS without the dump");
    reg_expect(RegDumpData, 32'h0, 32'hFFFF_FFFF, "DUMP_DATA without the dump");
  end
  quiesce(1'b0);
  if (!HasSelftest) tb_check(quiesce_req === 1'b0, "quiesce_req_o high with CTRL.SWQ clear");

  // A short repair run on this build
  repair_clear_faults();
  repair_stuck(41, 12, 1, 30, 1);
  repair_stuck(43, 50, 2, 7, 0);
  repair_stuck(6, 300, 3, 42, 1);
  mems = repair_group_mask(1) | repair_group_mask(10);
  repair_run(mems, ModeRepair, 8);
  repair_expect_repaired(mems, "build option run");
  repair_check_records(mems, "build option run");
  repair_check_spares(mems, "build option run");
  repair_traffic(mems, 1500, "build option run");
  pe_ready_follows = 1'b0;
endtask

// The power-up read and broadcast of a build without fuse programming, which
// the specification leaves unchanged: a full store of the largest record mix,
// then a store whose walk skips a word that is no header, a header whose
// complement fails and an insertion whose trailer fails. Every result comes
// from the C model's walk. A program command is refused, blows nothing and
// leaves the store, the append pointer and the record count as they were.
task automatic opt_fuse_powerup();
  abr_rep_rec_t        recs   [$];
  logic         [31:0] words  [$];
  logic         [31:0] prior;
  logic         [31:0] status;
  bit                  err;
  int                  built;
  int                  pos;

  if (HasFuseProg) tb_fatal($sformatf("%s runs on a build without fuse programming", test_name));

  // Full store
  fuse_dpi_reset();
  tb_check(fuse_dpi_selftest() == 0, "fuse C model self-check");
  built = fuse_dpi_build_full(3);
  tb_check(built > 0, "C model could not build the full store");
  fuse_store_from_model();
  fuse_powerup_check("full store without fuse programming");
  tb_check(fuse_dpi_walk() == built, $sformatf(
           "full store: C model walk broadcasts %0d of %0d records", fuse_dpi_walk(), built));

  // Refused program command
  reg_read(RegFuseStatus, prior);
  apb_write(RegFuseCtrl, 32'h1, err);
  tb_check(err, "FUSE_CTRL.PROGRAM accepted in a build without fuse programming");
  tb_idle(200);
  tb_check(fuse_pulses == 0 && fuse_prog !== 1'b1,
           "fuse strobe in a build without fuse programming");
  fuse_compare_store("store after a refused program command");
  reg_read(RegFuseStatus, status);
  tb_check(status == (prior | 32'h1 << FuseStRefused), $sformatf(
           "FUSE_STATUS 0x%08h after a refused program command, 0x%08h first", status, prior));

  // Store with skipped words
  fuse_dpi_reset();
  pos = 1;  // word 0 blank
  fuse_dpi_poke(pos++, int'(32'hDEAD_BEEF));
  fuse_dpi_poke(pos++, int'({8'hFF, 8'h01, 8'hFA, 8'h05}));
  recs = '{repair_rec(RepLocRow, 8, 0, 0, 5), repair_rec(RepComCol, 5, 1, 3, 11)};
  fuse_insertion(recs, -1, 8'hA5, 8'h00, words);
  words[words.size()-1] = words[words.size()-1] ^ 32'h1;
  fuse_poke_words(pos, words);
  fuse_set_a(recs);
  fuse_insertion(recs, -1, 8'hA5, 8'h00, words);
  fuse_poke_words(pos, words);
  fuse_set_b(recs);
  fuse_insertion(recs, -1, 8'hA5, 8'h00, words);
  fuse_poke_words(pos, words);
  fuse_store_from_model();
  fuse_powerup_check("skipped words without fuse programming");
  tb_check(fuse_dpi_walk() == 13, $sformatf(
           "skipped words: C model walk broadcasts %0d records, 13 expected", fuse_dpi_walk()));
  tb_check(fuse_pulses == 0, $sformatf("%0d fuse strobes without fuse programming", fuse_pulses));
endtask

// DISPATCH
task automatic periph_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tap_idcode": periph_tap_idcode();
    "tap_bypass": periph_tap_bypass();
    "tap_all_registers": periph_tap_all_registers();
    "tap_repair_run": periph_tap_repair_run();
    "reset_trst_mid_write": periph_reset_trst_mid_write();
    "reset_core_mid_tap": periph_reset_core_mid_tap();
    "reset_tms_mid_access": periph_reset_tms_mid_access();
    "reset_core_mid_apb": periph_reset_core_mid_apb();
    "apb_tap_same_cycle": periph_apb_tap_same_cycle();
    "tap_start_during_broadcast": periph_tap_start_during_broadcast();
    "selftest_strap_faults": periph_selftest_strap_faults();
    "selftest_strap_low": periph_selftest_strap_low();
    "ist_quiesce": periph_ist_quiesce();
    "ist_timeout": periph_ist_timeout();
    "ist_stop": periph_ist_stop();
    "dump_records": periph_dump_records();
    default: found = 1'b0;
  endcase
endtask

task automatic options_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "opt_no_selftest", "opt_no_fuseprog", "opt_no_dump": periph_opt_smoke();
    "opt_no_fuseprog_powerup": opt_fuse_powerup();
    "ecc_no_option": ecc_no_option();
    "vmin_no_option": vmin_no_option();
    "romcam_no_option": romcam_no_option();
    default: found = 1'b0;
  endcase
endtask
