// ROM signature and CAM test sequencer with its MISR and checker.
`include "abr_assert.svh"

module abr_romcam
  import abr_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter logic [NumRoms-1:0][RomBits-1:0] RomSignature = '0
) (
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                            rst_macro_ni,
    // Scheduler and register block
    input  logic                                            start_i,
    input  logic          [NumRcInsts-1:0]                  en_i,
    input  logic                                            stop_i,
    input  logic                                            clear_i,
    output logic                                            busy_o,
    output logic                                            done_o,
    output logic          [NumRcInsts-1:0]                  inst_done_o,
    output logic          [NumRcInsts-1:0]                  inst_fail_o,
    output abr_rc_first_t                                   first_o,
    output logic          [  RcCountW-1:0]                  count_o,
    output logic          [     MisrW-1:0]                  sig_o,
    output logic                                            sig_valid_o,
    output logic                                            sig_rom_o,
    // Collars
    output logic          [NumRcInsts-1:0]                  test_o,
    output abr_rc_cmd_t                                     cmd_o,
    input  logic          [   NumRoms-1:0][    RomBits-1:0] rom_rdata_i,
    input  logic          [   NumCams-1:0][CamWordBits-1:0] cam_rdata_i,
    input  logic          [   NumCams-1:0][ CamEntries-1:0] cam_match_i
);

  localparam int unsigned RetW = RomBits;  // widest answer: ROM word, match vector
  localparam int unsigned PosW = $clog2(RetW);
  localparam int unsigned ElemW = RcElemW;
  localparam int unsigned LastKeyBit = CamBits - 1;

  // Lowest set bit, as a tree of pairs. Level l merges pairs of the level
  // below in place, and the right half of a pair adds bit l to its position.
  function automatic logic [PosW-1:0] lowest_set(input logic [RetW-1:0] bits);
    logic [RetW-1:0]           any;
    logic [RetW-1:0][PosW-1:0] low;
    any = bits;
    low = '0;
    for (int l = 0; l < PosW; l++) begin
      for (int n = 0; n < (RetW >> (l + 1)); n++) begin
        low[n] = any[2*n] ? low[2*n] : low[2*n+1] | PosW'(1 << l);
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return low[0];
  endfunction

  // SEQUENCE POSITION
  // The position describes the operation in the command register. A step is
  // one pass over the entries or addresses, or one search. The cursor counts
  // up, and a descending pass complements it.
  abr_rc_state_e                  state_q;
  abr_rc_state_e                  state_d;
  abr_rc_phase_e                  phase_q;
  abr_rc_phase_e                  phase_d;
  abr_rc_phase_e                  phase_next;
  logic          [     ElemW-1:0] elem_q;
  logic          [     ElemW-1:0] elem_d;
  logic          [     ElemW-1:0] elem_next;
  logic                           slot_q;  // the write of a pair, or a write pass
  logic                           slot_d;
  logic                           slot_next;
  logic          [  RomAddrW-1:0] cursor_q;
  logic          [  RomAddrW-1:0] cursor_d;
  logic          [  RomAddrW-1:0] cursor_next;

  // RUN CONTROL
  logic          [NumRcInsts-1:0] test_q;
  logic          [NumRcInsts-1:0] test_d;
  logic          [NumRcInsts-1:0] pend_q;  // enabled and not yet started
  logic          [NumRcInsts-1:0] pend_d;
  logic                           stop_q;
  logic                           stop_d;
  logic                           cut_q;  // the instance ended before its last operation
  logic                           cut_d;
  logic                           failed_q;  // a check of the instance failed
  logic                           done_q;
  logic                           done_d;

  logic          [NumRcInsts-1:0] candidates;
  logic          [NumRcInsts-1:0] next_test;
  logic                           next_rom;
  logic                           load;
  logic                           issue;
  logic                           inst_end;
  logic                           rom;
  logic                           cursor_full;
  logic                           step_end;
  logic                           inst_last;

  // COMMAND
  // The register is read only behind its issue bit, which alone is reset.
  abr_rc_cmd_t                    cmd_q;
  abr_rc_cmd_t                    cmd_d;
  abr_rc_cmd_t                    cmd;  // the operation at the collars
  logic                           issue_q;

  // RETURN PIPELINE
  // Stage B is the cycle of the macro answer, stage C the cycle of the
  // compare and the fold.
  logic                           ret_b_q;  // a read or search at the macro
  logic                           check_b_q;
  abr_rc_phase_e                  phase_b_q;
  logic          [     ElemW-1:0] elem_b_q;
  logic          [ CamEntryW-1:0] index_b_q;
  logic                           ret_c_q;
  logic                           check_c_q;
  abr_rc_phase_e                  phase_c_q;
  logic          [     ElemW-1:0] elem_c_q;
  logic          [ CamEntryW-1:0] index_c_q;
  logic          [      RetW-1:0] ret_q;
  logic          [      RetW-1:0] ret_d;

  // MISR AND CHECKER
  logic          [     MisrW-1:0] misr_q;
  logic          [     MisrW-1:0] misr_fold;
  logic                           sig_check;
  logic                           fold;
  logic          [      RetW-1:0] observed;
  logic          [      RetW-1:0] expected;
  logic          [      RetW-1:0] diff;
  logic                           fail;
  logic          [   RcInstW-1:0] inst;

  // RESULTS
  logic          [NumRcInsts-1:0] inst_done_q;
  logic          [NumRcInsts-1:0] inst_fail_q;
  abr_rc_first_t                  first_q;
  logic                           first_valid_q;
  logic          [  RcCountW-1:0] fail_count_q;
  logic                           sig_valid_q;
  logic                           sig_rom_q;

  assign rom         = phase_q == RcPhaseRomSig;
  assign cursor_full = rom ? &cursor_q : &cursor_q[CamEntryW-1:0];

  // NEXT POSITION
  logic pair;  // March elements 1 to 4 read and then write each entry
  logic advance;

  assign pair = phase_q inside {RcPhaseMarchSolid, RcPhaseMarchCheck} && elem_q != '0 &&
      elem_q != RcLastMarchElem;

  always_comb begin
    phase_next = phase_q;
    elem_next  = elem_q;
    slot_next  = pair ? !slot_q : slot_q;
    advance    = !pair || slot_q;
    step_end   = cursor_full && advance;
    inst_last  = 1'b0;

    unique case (phase_q)
      RcPhaseRomSig: begin
        if (step_end) begin
          elem_next = ElemW'(1);
          inst_last = elem_q[0];
        end
      end

      RcPhaseMarchSolid, RcPhaseMarchCheck: begin
        if (step_end) begin
          slot_next = 1'b0;
          elem_next = elem_q + 1'b1;
          if (elem_q == RcLastMarchElem) begin
            phase_next = abr_rc_phase_e'(phase_q + 1'b1);
            elem_next  = '0;
            slot_next  = 1'b1;
          end
        end
      end

      // Write pass, all-match search, then one search per key bit
      RcPhaseSearchZeros, RcPhaseSearchOnes: begin
        if (!slot_q) step_end = !elem_q[0] || cursor_q[CamEntryW-1:0] == CamEntryW'(LastKeyBit);
        if (step_end) begin
          slot_next = 1'b0;
          if (!slot_q) begin
            elem_next = ElemW'(1);
            if (elem_q[0]) begin
              phase_next = abr_rc_phase_e'(phase_q + 1'b1);
              elem_next  = '0;
              slot_next  = 1'b1;
            end
          end
        end
      end

      RcPhaseOneHot: begin
        if (step_end) begin
          slot_next = 1'b0;
          if (!slot_q) begin
            phase_next = RcPhaseInvalid;
            slot_next  = 1'b1;
          end
        end
      end

      // After a stop the write pass alone runs, as the cleanup
      RcPhaseInvalid: begin
        if (!slot_q) step_end = 1'b1;
        if (step_end) begin
          slot_next = 1'b0;
          inst_last = !slot_q || stop_q;
        end
      end

      default: inst_last = 1'b1;
    endcase

    cursor_next = step_end ? '0 : cursor_q + RomAddrW'(advance);
  end

  // SEQUENCER
  // A stop takes effect in the cycle it is seen: the operation in the command
  // register goes out and is checked, and no other follows. A stopped CAM then
  // writes every entry invalid. A stop with the start runs nothing.
  assign candidates = state_q == RcIdle ? en_i : pend_q;
  assign next_test  = candidates & ~(candidates - 1'b1);
  assign next_rom   = |next_test[NumRoms-1:0];

  always_comb begin
    state_d  = state_q;
    phase_d  = phase_q;
    elem_d   = elem_q;
    slot_d   = slot_q;
    cursor_d = cursor_q;
    cut_d    = cut_q;
    done_d   = 1'b0;
    load     = 1'b0;
    issue    = 1'b0;
    inst_end = 1'b0;

    unique case (state_q)
      RcIdle: begin
        if (start_i) begin
          load   = |en_i && !stop_i;
          done_d = !load;
        end
      end

      RcRun: begin
        if (inst_last) begin
          state_d = RcWait;
        end else if (stop_i && !stop_q) begin
          cut_d = 1'b1;
          if (rom) begin
            state_d = RcWait;
          end else begin
            issue    = 1'b1;
            phase_d  = RcPhaseInvalid;
            elem_d   = '0;
            slot_d   = 1'b1;
            cursor_d = '0;
          end
        end else begin
          issue    = 1'b1;
          phase_d  = phase_next;
          elem_d   = elem_next;
          slot_d   = slot_next;
          cursor_d = cursor_next;
        end
      end

      RcWait: state_d = RcEnd;

      RcEnd: begin
        inst_end = 1'b1;
        load     = !stop_i && !stop_q && |pend_q;
        done_d   = !load;
        if (!load) state_d = RcIdle;
      end

      default: state_d = RcIdle;
    endcase

    if (load) begin
      state_d  = RcRun;
      issue    = 1'b1;
      cut_d    = 1'b0;
      phase_d  = next_rom ? RcPhaseRomSig : RcPhaseMarchSolid;
      elem_d   = '0;
      slot_d   = !next_rom;
      cursor_d = '0;
    end
  end

  assign test_d = load ? next_test : (state_d == RcIdle ? '0 : test_q);
  assign pend_d = load ? candidates & ~next_test : pend_q;
  assign stop_d = state_q != RcIdle && state_d != RcIdle && (stop_q || stop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RcIdle;
      pend_q  <= '0;
      stop_q  <= 1'b0;
      cut_q   <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      pend_q  <= pend_d;
      stop_q  <= stop_d;
      cut_q   <= cut_d;
      done_q  <= done_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= RcPhaseRomSig;
      elem_q   <= '0;
      slot_q   <= 1'b0;
      cursor_q <= '0;
    end else begin
      phase_q  <= phase_d;
      elem_q   <= elem_d;
      slot_q   <= slot_d;
      cursor_q <= cursor_d;
    end
  end

  // COMMAND
  // Write data and key share one field. March words carry the valid bit as
  // bit 48, so it follows the even data bits.
  logic                 rom_op;
  logic                 march_op;
  logic                 search_op;
  logic                 down_op;
  logic                 invert_op;
  logic                 checker_op;
  logic                 flip_op;
  logic                 even_op;
  logic                 odd_op;
  logic [CamEntryW-1:0] entry_op;

  always_comb begin
    rom_op     = phase_d == RcPhaseRomSig;
    march_op   = phase_d inside {RcPhaseMarchSolid, RcPhaseMarchCheck};
    search_op  = phase_d inside {RcPhaseSearchZeros, RcPhaseSearchOnes};
    down_op    = rom_op ? elem_d[0] : march_op && (elem_d == ElemW'(3) || elem_d == ElemW'(4));
    invert_op  = !(elem_d[0] ^ slot_d);
    checker_op = phase_d == RcPhaseMarchCheck;
    flip_op    = search_op && !slot_d && elem_d[0];
    entry_op   = cursor_d[CamEntryW-1:0] ^ {CamEntryW{down_op}};

    even_op    = 1'b0;
    odd_op     = 1'b0;
    if (march_op) begin
      even_op = invert_op ^ (checker_op && entry_op[0]);
      odd_op  = invert_op ^ (checker_op && !entry_op[0]);
    end else if (search_op) begin
      even_op = phase_d == RcPhaseSearchOnes;
      odd_op  = even_op;
    end

    cmd_d.rom_rd = rom_op;
    cmd_d.cam_we = !rom_op && slot_d;
    cmd_d.cam_rd = march_op && !slot_d;
    cmd_d.cam_search = !rom_op && !march_op && !slot_d;
    cmd_d.addr = {
      cursor_d[RomAddrW-1:CamEntryW] ^ {(RomAddrW - CamEntryW) {down_op && rom_op}}, entry_op
    };
    cmd_d.valid = march_op ? even_op : phase_d != RcPhaseInvalid;

    // P(e) repeats the entry bits, inverted in every other group of six
    for (int i = 0; i < CamBits; i++) begin
      if (phase_d == RcPhaseOneHot) begin
        cmd_d.data[i] = cursor_d[i%CamEntryW] ^ ((i / CamEntryW) % 2 == 1);
      end else begin
        cmd_d.data[i] = (i % 2 == 1) ? odd_op : even_op;
      end
      cmd_d.data[i] = cmd_d.data[i] ^ (flip_op && cursor_d[CamEntryW-1:0] == CamEntryW'(i));
    end
  end

  // The collar selects and the command strobes take the macro reset, because
  // they reach the ROM and CAM macro pins through plain multiplexers, and
  // those pins must not change between clock edges. The operation presented
  // when rst_ni falls therefore completes at the next edge.
  always_ff @(posedge clk_i or negedge rst_macro_ni) begin
    if (!rst_macro_ni) begin
      test_q  <= '0;
      issue_q <= 1'b0;
    end else begin
      test_q  <= test_d;
      issue_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_q <= cmd_d;
  end

  always_comb begin
    cmd            = cmd_q;
    cmd.rom_rd     = issue_q && cmd_q.rom_rd;
    cmd.cam_we     = issue_q && cmd_q.cam_we;
    cmd.cam_rd     = issue_q && cmd_q.cam_rd;
    cmd.cam_search = issue_q && cmd_q.cam_search;
  end

  // RETURN PIPELINE
  // Only a ROM's last read is checked. Every other ROM read is folded only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_b_q   <= 1'b0;
      check_b_q <= 1'b0;
      ret_c_q   <= 1'b0;
      check_c_q <= 1'b0;
    end else begin
      ret_b_q   <= cmd.rom_rd || cmd.cam_rd || cmd.cam_search;
      check_b_q <= cmd.cam_rd || cmd.cam_search || (cmd.rom_rd && inst_last);
      ret_c_q   <= ret_b_q;
      check_c_q <= check_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    phase_b_q <= phase_q;
    elem_b_q  <= elem_q;
    index_b_q <= cmd.addr[CamEntryW-1:0];
    phase_c_q <= phase_b_q;
    elem_c_q  <= elem_b_q;
    index_c_q <= index_b_q;
  end

  // Return select
  // The instance is held until its last answer is registered, and the March
  // phases read words while the others search.
  logic march_b;

  assign march_b = phase_b_q inside {RcPhaseMarchSolid, RcPhaseMarchCheck};

  always_comb begin
    ret_d = '0;
    for (int r = 0; r < NumRoms; r++) begin
      if (test_q[r]) ret_d = ret_d | rom_rdata_i[r];
    end
    for (int c = 0; c < NumCams; c++) begin
      if (test_q[NumRoms+c]) begin
        ret_d = ret_d | (march_b ? RetW'(cam_rdata_i[c]) : RetW'(cam_match_i[c]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ret_q <= ret_d;
  end

  // MISR
  // The seed wins over the last fold of the ROM before, which ends in the same
  // cycle.
  assign fold      = ret_c_q && phase_c_q == RcPhaseRomSig;
  assign misr_fold = {misr_q[MisrW-2:0], ^(misr_q & MisrTaps)} ^ ret_q;

  always_ff @(posedge clk_i) begin
    if (load && next_rom) begin
      misr_q <= MisrSeed;
    end else if (fold) begin
      misr_q <= misr_fold;
    end
  end

  // CHECKER
  // March reads expect the background or its inverse, B(e)[i] = (i + e) mod 2
  // on the checkerboard. The search phases expect every line, none or line e.
  logic            invert_c;
  logic            checker_c;
  logic [RetW-1:0] signature;

  always_comb begin
    inst = '0;
    for (int i = 0; i < NumRcInsts; i++) begin
      if (test_q[i]) inst = inst | RcInstW'(i);
    end
  end

  always_comb begin
    signature = '0;
    for (int r = 0; r < NumRoms; r++) begin
      if (test_q[r]) signature = signature | RomSignature[r];
    end
  end

  assign sig_check = phase_c_q == RcPhaseRomSig;
  assign invert_c  = !elem_c_q[0];
  assign checker_c = phase_c_q == RcPhaseMarchCheck;

  always_comb begin
    expected = '0;
    unique case (phase_c_q)
      RcPhaseRomSig: expected = signature;
      RcPhaseMarchSolid, RcPhaseMarchCheck: begin
        for (int i = 0; i < CamWordBits; i++) begin
          expected[i] = invert_c ^ (checker_c && (index_c_q[0] ^ (i % 2 == 1)));
        end
      end
      RcPhaseSearchZeros, RcPhaseSearchOnes: expected = elem_c_q[0] ? '0 : '1;
      RcPhaseOneHot: expected[index_c_q] = 1'b1;
      default: expected = '0;
    endcase
  end

  assign observed = sig_check ? misr_fold : ret_q;
  assign diff     = observed ^ expected;
  assign fail     = check_c_q && |diff;

  // RESULTS
  // A start clears the results of the run before. A stopped instance shows
  // done only if one of its checks failed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q      <= 1'b0;
      inst_done_q   <= '0;
      inst_fail_q   <= '0;
      first_valid_q <= 1'b0;
      fail_count_q  <= '0;
      sig_valid_q   <= 1'b0;
      sig_rom_q     <= 1'b0;
    end else begin
      failed_q <= !load && (failed_q || fail);

      if (clear_i) begin
        inst_done_q <= '0;
        inst_fail_q <= '0;
      end else if (inst_end) begin
        if (!cut_q || failed_q || fail) inst_done_q <= inst_done_q | test_q;
        if (failed_q || fail) inst_fail_q <= inst_fail_q | test_q;
      end

      if (clear_i) begin
        first_valid_q <= 1'b0;
      end else if (fail) begin
        first_valid_q <= 1'b1;
      end

      if (clear_i) begin
        fail_count_q <= '0;
      end else if (fail && fail_count_q != '1) begin
        fail_count_q <= fail_count_q + 1'b1;
      end

      if (load && next_rom) begin
        sig_valid_q <= 1'b0;
      end else if (check_c_q && sig_check) begin
        sig_valid_q <= 1'b1;
        sig_rom_q   <= inst[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fail && !first_valid_q) begin
      first_q.valid <= 1'b1;
      first_q.inst  <= inst;
      first_q.phase <= phase_c_q;
      first_q.elem  <= sig_check ? '0 : elem_c_q;
      first_q.index <= index_c_q;
      first_q.pos   <= lowest_set(diff);
    end
  end

  // OUTPUTS
  assign busy_o      = state_q != RcIdle;
  assign done_o      = done_q;
  assign test_o      = test_q;
  assign cmd_o       = cmd;
  assign inst_done_o = inst_done_q;
  assign inst_fail_o = inst_fail_q;
  assign first_o     = first_valid_q ? first_q : '0;
  assign count_o     = fail_count_q;
  assign sig_o       = misr_q;
  assign sig_valid_o = sig_valid_q;
  assign sig_rom_o   = sig_rom_q;

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic                  cam_test;
  logic                  any_op;
  logic [CamEntries-1:0] live_q;  // entries whose last write left them valid

  assign cam_test = |test_q[NumRcInsts-1:NumRoms];
  assign any_op   = cmd.rom_rd || cmd.cam_we || cmd.cam_rd || cmd.cam_search;

  // Every entry counts as live until the CAM writes it
  always_ff @(posedge clk_i) begin
    if (state_q == RcIdle || state_q == RcEnd) begin
      live_q <= '1;
    end else if (cmd.cam_we) begin
      live_q[cmd.addr[CamEntryW-1:0]] <= cmd.valid;
    end
  end
`endif

  // Selection and command
  `ABR_ASSERT(OneUnderTest_A, $onehot0(test_q))
  `ABR_ASSERT(TestOnlyBusy_A, test_q != '0 |-> busy_o)
  `ABR_ASSERT(OneOperation_A, $onehot0({cmd.rom_rd, cmd.cam_we, cmd.cam_rd, cmd.cam_search}))
  `ABR_ASSERT(RomOpToRom_A, cmd.rom_rd |-> |test_q[NumRoms-1:0])
  `ABR_ASSERT(CamOpToCam_A, cmd.cam_we || cmd.cam_rd || cmd.cam_search |-> cam_test)
  `ABR_ASSERT(SelectHeldInFlight_A, test_q != $past(test_q) |-> $past
                                    (state_q == RcIdle || state_q == RcEnd) && !ret_b_q && !ret_c_q)
  `ABR_ASSERT(OnlyCleanupAfterStop_A,
              stop_q && any_op |-> cmd.cam_we && !cmd.valid && cmd.data == '0)
  `ABR_ASSERT(CamEndsInvalid_A, state_q == RcEnd && cam_test |-> live_q == '0)

  // MISR and signature
  `ABR_ASSERT(MisrSeeded_A,
              cmd.rom_rd && elem_q == '0 && cursor_q == '0 |-> misr_q == MisrSeed && !sig_valid_q)
  `ABR_ASSERT(FoldOnlyRom_A, fold |-> |test_q[NumRoms-1:0])
  `ABR_ASSERT(SigValidAtRomEnd_A, $rose(sig_valid_q) |-> $past(check_c_q && sig_check))

  // Results
  `ABR_ASSERT(CountSaturates_A, fail_count_q == '1 && !clear_i |=> fail_count_q == '1)
  `ABR_ASSERT(CountSteps_A, fail_count_q != $past(fail_count_q) |-> $past(clear_i)
                            ? fail_count_q == '0 : $past(fail) && fail_count_q == $past
                            (fail_count_q) + 1'b1)
  `ABR_ASSERT(StatusAtEnd_A, inst_done_q != $past(inst_done_q) |-> $past(inst_end || clear_i))
  `ABR_ASSERT(FailIsDone_A, (inst_fail_q & ~inst_done_q) == '0)

  // Scheduler
  `ABR_ASSERT(StartWhenIdle_A, start_i |-> !busy_o)
  `ABR_ASSERT(DoneWhenIdle_A, done_o |-> !busy_o)

endmodule
