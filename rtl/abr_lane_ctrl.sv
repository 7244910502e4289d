// Lane sequencing of one group: test, analysis, soft repair and retest, or a run-time repair.
`include "abr_assert.svh"

module abr_lane_ctrl
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
  import abr_ecc_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Scheduler
    input  logic                                                launch_i,
    input  logic           [  MemsPerGroup-1:0]                 en_i,
    input  logic           [     PassSizeW-1:0]                 size_i,
    input  abr_mode_e                                           mode_i,
    input  logic           [   RepairPassW-1:0]                 passes_i,
    input  logic                                                logical_i,
    input  logic                                                stop_i,
    input  logic           [          MemW-1:0]                 mem_base_i,
    output logic                                                busy_o,
    output logic                                                finish_o,
    output logic                                                abort_o,
    output logic           [  MemsPerGroup-1:0]                 sel_o,
    output logic           [  MemsPerGroup-1:0]                 wr_o,
    output abr_mem_info_t  [  MemsPerGroup-1:0]                 info_o,
    output logic                                                unrep_o,
    output logic                                                ana_valid_o,
    output logic           [AnalysisCycleW-1:0]                 ana_cycles_o,
    // March engine
    output logic                                                eng_start_o,
    output logic                                                eng_test_o,
    output logic                                                eng_report_o,
    output logic                                                eng_stop_o,
    input  logic                                                eng_busy_i,
    input  logic                                                eng_done_i,
    // Analyzers
    output logic           [  MemsPerGroup-1:0]                 an_clear_o,
    output logic           [  MemsPerGroup-1:0]                 an_restart_o,
    output logic           [  MemsPerGroup-1:0]                 an_analyze_o,
    output logic           [  MemsPerGroup-1:0]                 an_commit_o,
    input  logic           [  MemsPerGroup-1:0]                 an_done_i,
    input  logic           [  MemsPerGroup-1:0]                 an_unrep_i,
    input  logic           [  MemsPerGroup-1:0]                 an_early_i,
    input  logic           [  MemsPerGroup-1:0]                 an_fault_i,
    input  abr_row_rep_t   [  MemsPerGroup-1:0][MaxLocRows-1:0] an_new_row_i,
    input  abr_col_rep_t   [  MemsPerGroup-1:0][MaxLocCols-1:0] an_new_col_i,
    // Lane allocator, which also runs the local searches
    output logic                                                group_o,
    output logic                                                whole_o,
    output logic                                                alloc_start_o,
    input  abr_row_rep_t   [       GlbRows-1:0]                 glb_row_i,
    input  abr_com_rep_t   [       ComCols-1:0]                 com_col_i,
    // Repair bus source
    output abr_bus_req_t                                        bus_req_o,
    input  logic                                                bus_gnt_i,
    input  logic                                                bus_rsp_valid_i,
    input  abr_bus_rsp_t                                        bus_rsp_i,
    // Run-time repair from the ECC log
    input  logic                                                log_i,
    output logic                                                log_o,
    output logic                                                log_feed_o,
    output logic                                                log_take_o,
    input  logic                                                log_rec_done_i,
    output abr_ecc_step_e                                       log_step_o,
    output logic                                                log_spare_o,
    output abr_rep_rec_t                                        log_spare_rec_o,
    output logic           [  MemsPerGroup-1:0]                 log_unrep_o,
    // Walker
    output logic                                                walk_start_o,
    output abr_walk_prog_e                                      walk_prog_o,
    output abr_rep_rec_t                                        walk_spare_o,
    output logic                                                walk_stop_o,
    input  logic                                                walk_busy_i,
    input  logic                                                walk_done_i,
    input  logic           [  MemsPerGroup-1:0]                 walk_sel_i
);

  localparam int unsigned SparesPerMem = MaxLocRows + MaxLocCols;
  localparam int unsigned LocPend = MemsPerGroup * SparesPerMem;
  localparam int unsigned NumPend = LocPend + GlbRows + ComCols;
  localparam int unsigned PickW = $clog2(NumPend);
  localparam int unsigned SpareW = $clog2(SparesPerMem);  // spare field of a local index
  localparam int unsigned DrainW = $clog2(RecLat + 1);
  localparam int unsigned OutW = 2;

  // First n set bits of a slot mask, the memories of one pass
  function automatic logic [MemsPerGroup-1:0] first_slots(input logic [MemsPerGroup-1:0] mask,
                                                          input logic [PassSizeW-1:0] n);
    logic [PassSizeW-1:0] taken;
    first_slots = '0;
    taken       = '0;
    for (int s = 0; s < MemsPerGroup; s++) begin
      if (mask[s] && taken < n) begin
        first_slots[s] = 1'b1;
        taken += 1'b1;
      end
    end
  endfunction

  function automatic logic [NewSpareW-1:0] sat_add(input logic [NewSpareW-1:0] a,
                                                   input logic [NewSpareW-1:0] b);
    logic [NewSpareW:0] sum;
    sum = (NewSpareW + 1)'(a) + (NewSpareW + 1)'(b);
    return sum[NewSpareW] ? '1 : sum[NewSpareW-1:0];
  endfunction

  abr_lane_state_e                      state_d;
  abr_lane_state_e                      state_q;
  logic            [  MemsPerGroup-1:0] en_d;
  logic            [  MemsPerGroup-1:0] en_q;
  logic            [     PassSizeW-1:0] size_d;
  logic            [     PassSizeW-1:0] size_q;
  logic            [  MemsPerGroup-1:0] todo_d;  // slots not yet run in this phase
  logic            [  MemsPerGroup-1:0] todo_q;
  logic            [  MemsPerGroup-1:0] run_d;  // slots of this phase
  logic            [  MemsPerGroup-1:0] run_q;
  logic            [  MemsPerGroup-1:0] sel_d;
  logic            [  MemsPerGroup-1:0] sel_q;
  logic            [  MemsPerGroup-1:0] done_seen_d;
  logic            [  MemsPerGroup-1:0] done_seen_q;
  logic                                 test_d;
  logic                                 test_q;
  logic            [   RepairPassW-1:0] round_d;  // repair passes done
  logic            [   RepairPassW-1:0] round_q;
  logic                                 busy_seen_d;
  logic                                 busy_seen_q;
  logic                                 eng_stop_d;
  logic                                 eng_stop_q;
  logic            [        DrainW-1:0] drain_d;
  logic            [        DrainW-1:0] drain_q;
  logic            [AnalysisCycleW-1:0] ana_cnt_d;
  logic            [AnalysisCycleW-1:0] ana_cnt_q;
  logic                                 ana_valid_d;
  logic                                 ana_valid_q;
  logic            [       NumPend-1:0] pend_d;
  logic            [       NumPend-1:0] pend_q;
  logic            [          OutW-1:0] out_d;  // records awaiting an answer
  logic            [          OutW-1:0] out_q;
  abr_mem_info_t   [  MemsPerGroup-1:0] info_d;
  abr_mem_info_t   [  MemsPerGroup-1:0] info_q;
  logic            [  MemsPerGroup-1:0] wr_d;
  logic            [  MemsPerGroup-1:0] wr_q;
  logic                                 unrep_d;
  logic                                 unrep_q;
  logic                                 log_d;  // run-time repair of the whole group
  logic                                 log_q;
  abr_ecc_step_e                        step_d;
  abr_ecc_step_e                        step_q;
  abr_walk_prog_e                       prog_d;
  abr_walk_prog_e                       prog_q;
  abr_rep_rec_t                         spare_d;  // spare of the migration
  abr_rep_rec_t                         spare_q;
  logic                                 stopped_d;  // stop seen before the first spare
  logic                                 stopped_q;
  logic                                 sent_d;  // a spare went on the bus
  logic                                 sent_q;
  logic            [  MemsPerGroup-1:0] log_unrep_d;
  logic            [  MemsPerGroup-1:0] log_unrep_q;

  // REPAIR RECORD OF THE LOWEST PENDING SPARE
  logic            [         PickW-1:0] pick;
  abr_rep_rec_t                         pick_rec;

  always_comb begin
    pick = '0;
    for (int p = NumPend - 1; p >= 0; p--) begin
      if (pend_q[p]) pick = PickW'(p);
    end
  end

  // Local records of blocks 0 to 3, then global rows, then common columns. The index
  // splits into memory and spare fields, since a memory has a power of two spares.
  always_comb begin
    automatic int slot = int'(pick[PickW-1:SpareW]);
    automatic int spare = int'(pick[SpareW-1:0]);
    automatic int group_spare = int'(pick) - LocPend;
    pick_rec        = '0;
    pick_rec.target = mem_base_i | MemW'(slot);
    if (int'(pick) >= LocPend + GlbRows) begin
      pick_rec.kind   = RepComCol;
      pick_rec.target = MemW'(mem_base_i[MemW-1:BlockW]);
      pick_rec.spare  = 1'(group_spare - GlbRows);
      pick_rec.block  = com_col_i[group_spare-GlbRows].block;
      pick_rec.addr   = LogRowW'(com_col_i[group_spare-GlbRows].bit_pos);
    end else if (int'(pick) >= LocPend) begin
      pick_rec.kind   = RepGlbRow;
      pick_rec.target = MemW'(mem_base_i[MemW-1:BlockW]);
      pick_rec.spare  = 1'(group_spare);
      pick_rec.addr   = glb_row_i[group_spare].row;
    end else if (spare < MaxLocRows) begin
      pick_rec.kind  = RepLocRow;
      pick_rec.spare = spare[0];
      pick_rec.addr  = an_new_row_i[slot][spare].row;
    end else begin
      pick_rec.kind  = RepLocCol;
      pick_rec.spare = 1'(spare - MaxLocRows);
      pick_rec.addr  = LogRowW'(an_new_col_i[slot][spare-MaxLocRows].bit_pos);
    end
  end

  // A run-time repair migrates each spare before it sends the next, so its window is
  // one record.
  logic send_open;
  logic granted;

  assign send_open = !log_q || out_q == '0;
  assign granted = bus_req_o.valid && bus_gnt_i;
  assign bus_req_o = '{
          valid: state_q == LcSend && send_open && pend_q != '0,
          op: BusWrite,
          fused: 1'b0,
          rec: pick_rec
      };

  // SEQUENCER
  logic       eng_end;
  logic       is_tag;
  logic [1:0] glb_new;

  assign is_tag  = mem_base_i < MemW'(FirstDbufMem);
  assign glb_new = 2'(glb_row_i[0].en) + 2'(glb_row_i[1].en);
  logic [MemsPerGroup-1:0] early_unrep;

  assign eng_end     = eng_done_i || (busy_seen_q && !eng_busy_i);
  assign early_unrep = (mode_i != ModeTest) ? an_unrep_i & an_early_i : '0;

  // A stop counts in log mode until the first spare is sent, and it is kept, so a spare
  // test that the stop has cut short is never followed by an analysis.
  logic log_stop;
  assign log_stop = log_q && step_q != EccStepMigrate && (stop_i || stopped_q);

  always_comb begin
    state_d     = state_q;
    en_d        = en_q;
    size_d      = size_q;
    todo_d      = todo_q;
    run_d       = run_q;
    sel_d       = sel_q;
    done_seen_d = done_seen_q;
    test_d      = test_q;
    round_d     = round_q;
    busy_seen_d = busy_seen_q;
    eng_stop_d  = eng_stop_q;
    drain_d     = drain_q;
    ana_cnt_d   = ana_cnt_q;
    ana_valid_d = 1'b0;
    pend_d      = pend_q;
    out_d       = out_q;
    info_d      = info_q;
    wr_d        = '0;
    unrep_d     = 1'b0;
    log_d       = log_q;
    step_d      = step_q;
    prog_d      = prog_q;
    spare_d     = spare_q;
    stopped_d   = stopped_q || log_stop;
    sent_d      = sent_q;
    log_unrep_d = log_unrep_q;

    unique case (state_q)
      LcIdle: begin
        if (launch_i) begin
          log_d       = log_i;
          step_d      = log_i ? EccStepSpareTest : EccStepIdle;
          prog_d      = WalkReport;
          stopped_d   = 1'b0;
          sent_d      = 1'b0;
          log_unrep_d = '0;
          en_d        = en_i;
          size_d      = size_i;
          todo_d      = en_i;
          run_d       = en_i;
          test_d      = log_i || !logical_i;
          round_d     = '0;
          if (!log_i) begin
            for (int s = 0; s < MemsPerGroup; s++) begin
              info_d[s] = '0;
              if (en_i[s]) info_d[s].state = StRunning;
            end
          end
          state_d = LcClear;
        end
      end

      LcClear: state_d = log_q ? LcLogStart : LcLaunch;

      LcRestart: state_d = LcLaunch;

      LcLaunch: begin
        if (stop_i) begin
          drain_d = DrainW'(RecLat);
          state_d = LcDrain;
        end else begin
          sel_d       = first_slots(todo_q, size_q);
          todo_d      = todo_q & ~sel_d;
          busy_seen_d = 1'b0;
          eng_stop_d  = 1'b0;
          state_d     = LcMarch;
        end
      end

      LcMarch: begin
        busy_seen_d = busy_seen_q | eng_busy_i;

        // Early verdicts show at once, and a pass whose memories are all
        // unrepairable ends at the next element boundary.
        for (int s = 0; s < MemsPerGroup; s++) begin
          if (sel_q[s] && early_unrep[s] && info_q[s].state != StUnrepair) begin
            info_d[s].state  = StUnrepair;
            info_d[s].early  = 1'b1;
            info_d[s].passes = round_q;
            wr_d[s]          = 1'b1;
            unrep_d          = 1'b1;
          end
        end
        if (stop_i || (sel_q & ~early_unrep) == '0) eng_stop_d = 1'b1;

        if (eng_end) begin
          sel_d = '0;
          if (todo_q != '0 && !stop_i) begin
            state_d = LcLaunch;
          end else begin
            drain_d = DrainW'(RecLat);
            state_d = LcDrain;
          end
        end
      end

      // The group stays selected until the last records are in, even on a
      // stop, so the failure collection delivers every one of them.
      LcDrain: begin
        drain_d = drain_q - 1'b1;
        if (drain_q == '0) begin
          if (!log_q) state_d = stop_i ? LcAbort : LcAnalyze;
          else begin
            sel_d = '0;
            if (prog_q == WalkMigrate) state_d = (pend_q != '0) ? LcSend : LcFinish;
            else if (log_stop) state_d = LcAbort;
            else begin
              step_d  = EccStepAnalysis;
              state_d = LcLogFeed;
            end
          end
        end
      end

      LcAnalyze: begin
        done_seen_d = '0;
        ana_cnt_d   = '0;
        state_d     = LcWait;
      end

      // The analysis is bounded by its deadline, so a stop waits for it.
      LcWait: begin
        done_seen_d = done_seen_q | an_done_i;
        if (ana_cnt_q != '1) ana_cnt_d = ana_cnt_q + 1'b1;
        if ((run_q & ~done_seen_d) == '0) begin
          ana_valid_d = 1'b1;
          state_d     = LcDecide;
        end
      end

      // A run-time repair keeps the status of the last run and decides in repair mode,
      // whatever the run settings hold. A test-only run decides on its failures alone,
      // also when it covers the logical space only.
      LcDecide: begin
        todo_d = '0;
        pend_d = '0;
        out_d  = '0;
        for (int s = 0; s < MemsPerGroup; s++) begin
          if (run_q[s] && log_q) begin
            todo_d[s] = an_fault_i[s] && !an_unrep_i[s];
          end else if (run_q[s]) begin
            wr_d[s] = 1'b1;
            if (mode_i == ModeTest) begin
              info_d[s].state = an_fault_i[s] ? StFail : StPass;
            end else if (test_q) begin
              if (an_unrep_i[s]) info_d[s].state = StUnrepair;
              else if (!an_fault_i[s]) info_d[s].state = StPass;
              else if (mode_i == ModeAnalyze) info_d[s].state = StRepairable;
              else todo_d[s] = 1'b1;
            end else begin
              info_d[s].passes = round_q;
              if (!an_fault_i[s]) info_d[s].state = StRepaired;
              else if (round_q >= passes_i) info_d[s].state = StRetestFail;
              else if (an_unrep_i[s]) info_d[s].state = StUnrepair;
              else todo_d[s] = 1'b1;
            end
            if (info_d[s].state == StUnrepair) begin
              if (an_early_i[s]) info_d[s].early = 1'b1;
              if (info_q[s].state != StUnrepair) unrep_d = 1'b1;
            end
          end
        end

        // Spares of the memories that go on to repair. A global row serves every block of
        // the analysis, and a common column the block it names.
        if (is_tag && todo_d != '0) begin
          for (int g = 0; g < GlbRows; g++) pend_d[LocPend+g] = glb_row_i[g].en;
          for (int c = 0; c < ComCols; c++) pend_d[LocPend+GlbRows+c] = com_col_i[c].en;
        end
        for (int s = 0; s < MemsPerGroup; s++) begin
          if (todo_d[s]) begin
            for (int r = 0; r < MaxLocRows; r++) pend_d[s*SparesPerMem+r] = an_new_row_i[s][r].en;
            for (int c = 0; c < MaxLocCols; c++) begin
              pend_d[s*SparesPerMem+MaxLocRows+c] = an_new_col_i[s][c].en;
            end
          end
        end

        // New spare counts
        if (!log_q) begin
          for (int s = 0; s < MemsPerGroup; s++) begin
            if (is_tag && todo_d != '0 && run_q[s]) begin
              info_d[s].new_rows = sat_add(info_d[s].new_rows, NewSpareW'(glb_new));
            end
            for (int c = 0; c < ComCols; c++) begin
              if (is_tag && todo_d[s] && com_col_i[c].en && com_col_i[c].block == BlockW'(s)) begin
                info_d[s].new_cols = sat_add(info_d[s].new_cols, NewSpareW'(1));
              end
            end
            for (int r = 0; r < MaxLocRows; r++) begin
              if (todo_d[s] && an_new_row_i[s][r].en) begin
                info_d[s].new_rows = sat_add(info_d[s].new_rows, NewSpareW'(1));
              end
            end
            for (int c = 0; c < MaxLocCols; c++) begin
              if (todo_d[s] && an_new_col_i[s][c].en) begin
                info_d[s].new_cols = sat_add(info_d[s].new_cols, NewSpareW'(1));
              end
            end
          end
        end

        run_d = todo_d;
        if (log_q) begin
          // Every memory stays in the analysis, and the spares go out one at a time.
          run_d       = run_q;
          log_unrep_d = run_q & an_unrep_i;
          if (log_stop) state_d = LcAbort;
          else if (pend_d == '0) state_d = LcFinish;
          else begin
            step_d  = EccStepMigrate;
            state_d = LcSend;
          end
        end else if (todo_d == '0) state_d = LcFinish;
        else if (stop_i) state_d = LcAbort;
        else begin
          round_d = round_q + 1'b1;
          state_d = LcSend;
        end
      end

      // Every answer is back before the retest, so the steering is settled. In log mode
      // the answer to each spare starts its migration.
      LcSend: begin
        if (granted) pend_d[pick] = 1'b0;
        out_d = out_q + OutW'(granted) - OutW'(bus_rsp_valid_i);
        if (log_q) begin
          if (granted) begin
            spare_d = pick_rec;
            sent_d  = 1'b1;
          end
          if (bus_rsp_valid_i) begin
            prog_d  = WalkMigrate;
            state_d = LcLogStart;
          end
        end else if (pend_q == '0 && out_d == '0) state_d = LcCommit;
      end

      LcCommit: begin
        todo_d  = run_q;
        test_d  = 1'b0;
        state_d = LcRestart;
      end

      LcFinish: state_d = LcIdle;

      LcAbort: state_d = LcIdle;

      // RUN-TIME REPAIR
      LcLogStart: state_d = LcLogWalk;

      // The select follows the walker and is kept through the drain, so the last command
      // reaches the collars with it.
      LcLogWalk: begin
        if (walk_busy_i) sel_d = walk_sel_i;
        if (walk_done_i) begin
          if (prog_q == WalkReport && !log_stop) begin
            prog_d  = WalkSpareTest;
            state_d = LcLogStart;
          end else begin
            drain_d = DrainW'(RecLat);
            state_d = LcDrain;
          end
        end
      end

      LcLogFeed: state_d = LcLogTake;

      LcLogTake: if (log_rec_done_i) state_d = LcAnalyze;

      default: state_d = LcIdle;
    endcase

    if (state_q == LcFinish || state_q == LcAbort) begin
      log_d  = 1'b0;
      step_d = EccStepIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= LcIdle;
      en_q        <= '0;
      size_q      <= '0;
      todo_q      <= '0;
      run_q       <= '0;
      sel_q       <= '0;
      done_seen_q <= '0;
      test_q      <= 1'b0;
      round_q     <= '0;
      busy_seen_q <= 1'b0;
      eng_stop_q  <= 1'b0;
      drain_q     <= '0;
      ana_cnt_q   <= '0;
      ana_valid_q <= 1'b0;
      pend_q      <= '0;
      out_q       <= '0;
      info_q      <= '0;
      wr_q        <= '0;
      unrep_q     <= 1'b0;
      log_q       <= 1'b0;
      step_q      <= EccStepIdle;
      prog_q      <= WalkReport;
      spare_q     <= '0;
      stopped_q   <= 1'b0;
      sent_q      <= 1'b0;
      log_unrep_q <= '0;
    end else begin
      state_q     <= state_d;
      en_q        <= en_d;
      size_q      <= size_d;
      todo_q      <= todo_d;
      run_q       <= run_d;
      sel_q       <= sel_d;
      done_seen_q <= done_seen_d;
      test_q      <= test_d;
      round_q     <= round_d;
      busy_seen_q <= busy_seen_d;
      eng_stop_q  <= eng_stop_d;
      drain_q     <= drain_d;
      ana_cnt_q   <= ana_cnt_d;
      ana_valid_q <= ana_valid_d;
      pend_q      <= pend_d;
      out_q       <= out_d;
      info_q      <= info_d;
      wr_q        <= wr_d;
      unrep_q     <= unrep_d;
      log_q       <= log_d;
      step_q      <= step_d;
      prog_q      <= prog_d;
      spare_q     <= spare_d;
      stopped_q   <= stopped_d;
      sent_q      <= sent_d;
      log_unrep_q <= log_unrep_d;
    end
  end

  // OUTPUTS
  assign busy_o          = state_q != LcIdle;
  assign finish_o        = state_q == LcFinish;
  assign abort_o         = state_q == LcAbort;
  assign sel_o           = sel_q;
  assign wr_o            = wr_q;
  assign info_o          = info_q;
  assign unrep_o         = unrep_q;
  assign ana_valid_o     = ana_valid_q;
  assign ana_cycles_o    = ana_cnt_q;

  assign eng_start_o     = state_q == LcLaunch && !stop_i;
  assign eng_test_o      = test_q;
  assign eng_report_o    = test_q;
  assign eng_stop_o      = eng_stop_q;

  assign an_clear_o      = (state_q == LcClear) ? '1 : '0;
  assign an_restart_o    = (state_q == LcRestart) ? run_q : '0;
  assign an_analyze_o    = (state_q == LcAnalyze) ? run_q : '0;
  assign an_commit_o     = (state_q == LcCommit) ? run_q : '0;

  assign group_o         = is_tag;
  assign whole_o         = run_q == '1;
  assign alloc_start_o   = state_q == LcAnalyze;

  assign log_o           = log_q;
  assign log_feed_o      = state_q == LcLogFeed;
  assign log_take_o      = state_q == LcLogTake;
  assign log_step_o      = step_q;
  assign log_spare_o     = log_q && granted;
  assign log_spare_rec_o = pick_rec;
  assign log_unrep_o     = (state_q == LcFinish && log_q) ? log_unrep_q : '0;

  assign walk_start_o    = state_q == LcLogStart;
  assign walk_prog_o     = prog_q;
  assign walk_spare_o    = spare_q;
  assign walk_stop_o     = log_stop;

  /* verilator lint_off UNUSED */
  // Query fields of the bus answer, which only the register block uses, and
  // the refusal, which only an assertion checks
  logic unused;
  assign unused = ^{bus_rsp_i.hit, bus_rsp_i.refuse, bus_rsp_i.en, bus_rsp_i.fused, bus_rsp_i.block,
                    bus_rsp_i.addr};
  /* verilator lint_on UNUSED */

  // ASSERTIONS
  if (SparesPerMem != 2 ** SpareW) begin : g_spares_check
    $error("the pending index needs a power of two spares per memory");
  end

  `ABR_ASSERT(LaunchWhenIdle_A, launch_i |-> state_q == LcIdle)
  `ABR_ASSERT(PassSize_A, launch_i |-> size_i != '0 && size_i <= PassSizeW'(MemsPerGroup))
  `ABR_ASSERT(ReqHeld_A, bus_req_o.valid && !bus_gnt_i |=> bus_req_o.valid && $stable(bus_req_o.rec
                                                                                         ))
  `ABR_ASSERT(RepairAccepted_A, bus_rsp_valid_i |-> !bus_rsp_i.refuse)
  `ABR_ASSERT(AnswerExpected_A, bus_rsp_valid_i |-> state_q == LcSend && out_q != '0)
  `ABR_ASSERT(SelWithinGroup_A, (sel_q & ~en_q) == '0)
  `ABR_ASSERT(PassNotEmpty_A, state_q == LcLaunch |-> todo_q != '0)
  `ABR_ASSERT(StartIdleEngine_A, eng_start_o |-> !eng_busy_i)
  `ABR_ASSERT(AnalyzerDoneExpected_A, an_done_i != '0 |-> state_q == LcWait)

  // Repair records and retest
  `ABR_ASSERT(RetestAfterAnswers_A, state_q == LcCommit |-> pend_q == '0 && out_q == '0)
  `ABR_ASSERT(TwoAnswersOutstanding_A, out_q <= OutW'(2))
  `ABR_ASSERT(
      SelectOnlyInMarch_A,
      sel_q != '0 |-> state_q == LcMarch || (log_q && (state_q == LcLogStart || state_q == LcLogWalk || state_q == LcDrain)))

  // Run-time repair
  `ABR_ASSERT(LogWholeGroup_A, launch_i && log_i |-> en_i == '1)
  `ABR_ASSERT(LogNoEngine_A, log_q |-> !eng_start_o)
  `ABR_ASSERT(LogQuiet_A, log_q |-> wr_o == '0 && !unrep_o)
  `ABR_ASSERT(LogNoSendAfterStop_A, log_q && bus_req_o.valid |-> !stopped_q)
  `ABR_ASSERT(LogOneSpareAtATime_A, log_spare_o |-> !walk_busy_i)
  `ABR_ASSERT(WalkStartIdle_A, walk_start_o |-> !walk_busy_i)
  `ABR_ASSERT(LogAbandonBeforeSpare_A, abort_o && log_q |-> !sent_q)
  `ABR_ASSERT(LogStepWhileBusy_A, log_q == (step_q != EccStepIdle) && (!log_q || busy_o))
  `ABR_ASSERT(LogFeedOnce_A, log_feed_o |=> !log_feed_o)
  `ABR_ASSERT(LogOneAnswerAtATime_A, log_q |-> out_q <= OutW'(1))

  // Test-only run over the logical space, a Vmin sweep level
  `ABR_ASSERT(LogicalTestOnly_A, launch_i && logical_i && !log_i |-> mode_i == ModeTest)
  `ABR_ASSERT(LogicalNoRequest_A, logical_i && !log_q |-> !bus_req_o.valid)
  `ABR_ASSERT(LogicalPassNoSpares_A, logical_i && eng_start_o |-> !test_q)

endmodule
