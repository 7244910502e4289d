// Command walker of a lane's run-time repair: spare reports, spare test and migration.
`include "abr_assert.svh"

module abr_log_walk
  import abr_pkg::*;
(
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  abr_shape_e                        shape_i,
    input  logic           [        MemW-1:0] mem_base_i,
    input  logic                              start_i,
    input  abr_walk_prog_e                    prog_i,
    input  abr_rep_rec_t                      spare_i,
    input  logic                              stop_i,
    output logic                              busy_o,
    output logic                              done_o,
    output abr_cmd_t                          cmd_o,
    output logic           [MemsPerGroup-1:0] sel_o
);

  localparam int unsigned WordW = LogRowW + ColW;  // logical word of the largest shape
  localparam int unsigned PhaseW = 3;  // March element or sweep
  localparam int unsigned SpareWordW = 4;  // spare-row word of the largest shape
  localparam int unsigned ReportW = 3;
  localparam logic [PhaseW-1:0] LastElem = PhaseW'(5);
  localparam logic [PhaseW-1:0] LastSweep = PhaseW'(2);

  // STATE
  abr_walk_state_e                    state_q;
  abr_walk_state_e                    state_d;
  logic            [      PhaseW-1:0] phase_q;
  logic            [      PhaseW-1:0] phase_d;
  logic                               op_q;  // second operation at the address
  logic                               op_d;
  logic            [       WordW-1:0] word_q;
  logic            [       WordW-1:0] word_d;
  logic                               stop_q;
  logic                               stop_d;
  logic                               done_q;
  logic                               done_d;
  abr_cmd_t                           cmd_q;
  abr_cmd_t                           cmd_d;
  logic            [MemsPerGroup-1:0] sel_q;
  logic            [MemsPerGroup-1:0] sel_d;

  // Walk settings, taken at start
  abr_shape_e                         shape_q;
  abr_rep_kind_e                      kind_q;
  logic                               spare_q;
  logic            [     LogRowW-1:0] row_q;

  // SETTINGS
  // The first command is formed in the start cycle, so the settings come
  // straight from the inputs while the walker is idle.
  logic                               idle;
  abr_shape_e                         shape;
  abr_rep_kind_e                      kind;
  logic                               spare;
  logic            [     LogRowW-1:0] spare_row;
  logic                               is_tag;
  logic            [     LogRowW-1:0] last_row;
  logic            [       WordW-1:0] last_word;
  logic            [  SpareWordW-1:0] last_spare_word;
  logic                               row_kind;

  assign idle            = state_q == WalkerIdle;
  assign shape           = idle ? shape_i : shape_q;
  assign kind            = idle ? spare_i.kind : kind_q;
  assign spare           = idle ? spare_i.spare : spare_q;
  assign spare_row       = idle ? spare_i.addr : row_q;

  assign is_tag          = shape == ShapeTag;
  assign last_row        = LogRowW'(shape_rows(shape) - 1'b1);
  assign last_word       = {last_row, ColW'(ColMux - 1)};
  assign last_spare_word = is_tag ? SpareWordW'(15) : SpareWordW'(7);
  assign row_kind        = kind == RepLocRow || kind == RepGlbRow;

  // Position of the command formed in this cycle
  abr_walk_state_e pos;

  always_comb begin
    pos = state_q;
    if (idle && start_i) begin
      unique case (prog_i)
        WalkReport:    pos = WalkerReport;
        WalkSpareTest: pos = WalkerMarch;
        default:       pos = WalkerMigrate;
      endcase
    end
  end

  // MARCH C- ON THE SPARE ROWS
  // Elements up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0) in
  // fast-row order. The spare words are a power of two, so the down order is
  // the inverted word count.
  logic                  march_single;  // one operation per address
  logic                  march_down;
  logic                  march_write;
  logic                  march_pol;
  logic [SpareWordW-1:0] march_word;
  logic [      RowW-1:0] march_row;
  logic [      ColW-1:0] march_col;

  always_comb begin
    march_single = phase_q == '0 || phase_q == LastElem;
    march_down   = phase_q == PhaseW'(3) || phase_q == PhaseW'(4);
    march_write  = phase_q == '0 || op_q;
    if (op_q) march_pol = phase_q == PhaseW'(1) || phase_q == PhaseW'(3);
    else march_pol = phase_q == PhaseW'(2) || phase_q == PhaseW'(4);

    march_word = word_q[SpareWordW-1:0];
    if (march_down) march_word = ~march_word & last_spare_word;

    if (is_tag) begin
      march_row = shape_rows(shape) + RowW'(march_word[1:0]);
      march_col = march_word[3:2];
    end else begin
      march_row = shape_rows(shape) + RowW'(march_word[0]);
      march_col = march_word[2:1];
    end
  end

  // MIGRATION SELECT
  // Local spares select their memory, a global row the whole group and a
  // common column the block it serves.
  logic [        MemW-1:0] mem_offset;
  logic                    mem_hit;
  logic                    group_hit;
  logic [MemsPerGroup-1:0] migrate_sel;

  assign mem_offset = spare_i.target - mem_base_i;
  assign mem_hit    = mem_offset < MemW'(MemsPerGroup);
  assign group_hit  = spare_i.target == MemW'(mem_base_i[MemW-1:BlockW]);

  always_comb begin
    migrate_sel = '0;
    unique case (spare_i.kind)
      RepLocRow, RepLocCol: migrate_sel[mem_offset[BlockW-1:0]] = mem_hit;
      RepGlbRow:            migrate_sel = {MemsPerGroup{group_hit}};
      default:              migrate_sel[spare_i.block] = group_hit;
    endcase
  end

  // SEQUENCER
  logic stop_seen;
  logic test_word_end;  // last command of a word in the spare test

  // A stop kept from the last walk's end cycle must not reach a new start
  assign stop_seen = stop_i || (stop_q && !idle);
  assign test_word_end = pos == WalkerMarch && (march_single || op_q) || pos == WalkerSweep && op_q;

  always_comb begin
    state_d = pos;
    phase_d = phase_q;
    op_d    = op_q;
    word_d  = word_q;
    done_d  = 1'b0;
    cmd_d   = '0;
    stop_d  = !idle && stop_seen;
    sel_d   = sel_q;

    if (idle && start_i) begin
      sel_d = prog_i == WalkMigrate ? migrate_sel : '1;
    end

    unique case (pos)
      WalkerReport: begin
        cmd_d.valid = 1'b1;
        cmd_d.op    = OpReport;
        cmd_d.test  = 1'b1;
        cmd_d.row   = RowW'(word_q[ReportW-1:0]);
        word_d      = word_q + 1'b1;
        if (word_q[ReportW-1:0] == '1) begin
          state_d = WalkerEnd;
          word_d  = '0;
        end
      end

      WalkerMarch: begin
        cmd_d.valid = 1'b1;
        cmd_d.op    = march_write ? OpWrite : OpRead;
        cmd_d.test  = 1'b1;
        cmd_d.row   = march_row;
        cmd_d.col   = march_col;
        cmd_d.pol   = march_pol;
        op_d        = !(march_single || op_q);
        if (march_single || op_q) begin
          word_d = word_q + 1'b1;
          if (word_q[SpareWordW-1:0] == last_spare_word) begin
            word_d  = '0;
            phase_d = phase_q + 1'b1;
            if (phase_q == LastElem) begin
              state_d = WalkerSweep;
              phase_d = '0;
            end
          end
        end
      end

      // Copy read, then copy write of the same word
      WalkerSweep: begin
        cmd_d.valid = 1'b1;
        cmd_d.op    = op_q ? OpWrite : OpRead;
        cmd_d.test  = !op_q && phase_q != '0;
        cmd_d.copy  = 1'b1;
        cmd_d.row   = RowW'(word_q[WordW-1:ColW]);
        cmd_d.col   = word_q[ColW-1:0];
        cmd_d.pol   = op_q ? phase_q == PhaseW'(1) : phase_q == LastSweep;
        op_d        = !op_q;
        if (op_q) begin
          word_d = word_q + 1'b1;
          if (word_q == last_word) begin
            word_d  = '0;
            phase_d = phase_q + 1'b1;
            if (phase_q == LastSweep) begin
              state_d = WalkerEnd;
              phase_d = '0;
            end
          end
        end
      end

      // The spare code of a report is the record's kind and spare index
      WalkerMigrate: begin
        cmd_d.valid      = 1'b1;
        cmd_d.op         = op_q ? OpWrite : OpRead;
        cmd_d.copy       = 1'b1;
        cmd_d.skip       = !op_q;
        cmd_d.skip_spare = op_q ? RptLocRow0 : abr_report_e'({kind, spare});
        cmd_d.row        = row_kind ? RowW'(spare_row) : RowW'(word_q[WordW-1:ColW]);
        cmd_d.col        = word_q[ColW-1:0];
        op_d             = !op_q;
        if (op_q) begin
          word_d = word_q + 1'b1;
          if (row_kind ? word_q[ColW-1:0] == '1 : word_q == last_word) begin
            state_d = WalkerEnd;
            word_d  = '0;
          end
        end
      end

      WalkerEnd: begin
        state_d = WalkerIdle;
        done_d  = 1'b1;
      end

      default: ;
    endcase

    // A stop ends the spare test at the end of a word
    if (stop_seen && test_word_end) begin
      state_d = WalkerEnd;
      phase_d = '0;
      word_d  = '0;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkerIdle;
      phase_q <= '0;
      op_q    <= 1'b0;
      word_q  <= '0;
      stop_q  <= 1'b0;
      done_q  <= 1'b0;
      cmd_q   <= '0;
      sel_q   <= '0;
      shape_q <= ShapeTag;
      kind_q  <= RepLocRow;
      spare_q <= 1'b0;
      row_q   <= '0;
    end else begin
      state_q <= state_d;
      phase_q <= phase_d;
      op_q    <= op_d;
      word_q  <= word_d;
      stop_q  <= stop_d;
      done_q  <= done_d;
      cmd_q   <= cmd_d;
      sel_q   <= sel_d;
      shape_q <= shape;
      kind_q  <= kind;
      spare_q <= spare;
      row_q   <= spare_row;
    end
  end

  assign busy_o = !idle;
  assign done_o = done_q;
  assign cmd_o  = cmd_q;
  assign sel_o  = sel_q;

  // ASSERTIONS
  `ABR_ASSERT(StartIdle_A, start_i |-> !busy_o)
  `ABR_ASSERT(CommandWhileBusy_A, cmd_o.valid == busy_o)
  `ABR_ASSERT(DonePulse_A, done_o |=> !done_o)
  `ABR_ASSERT(DoneAfterEnd_A, done_o == $past(state_q == WalkerEnd))
  `ABR_ASSERT(SelectSteady_A, busy_o && $past(busy_o) |-> $stable(sel_o))
  `ABR_ASSERT(MigrateSelects_A, state_q == WalkerMigrate |-> sel_o != '0)
  `ABR_ASSERT(IdleCountersZero_A, idle |-> word_q == '0 && phase_q == '0 && !op_q)
  `ABR_ASSERT(SettingsHeld_A, busy_o && $past(busy_o) |-> $stable({shape_q, kind_q, spare_q, row_q}
                                                                     ))
  `ABR_ASSERT(
      CopyWriteFollows_A,
      cmd_o.valid && cmd_o.copy && cmd_o.op == OpRead |=> cmd_o.valid && cmd_o.copy && cmd_o.op == OpWrite && $stable
      ({cmd_o.row, cmd_o.col}))
  `ABR_ASSERT(CopyWritePreceded_A, cmd_o.valid && cmd_o.copy && cmd_o.op == OpWrite |-> $past
                                   (cmd_o.valid && cmd_o.copy && cmd_o.op == OpRead))
  `ABR_ASSERT(SkipOnCopyRead_A, cmd_o.skip |-> cmd_o.copy && cmd_o.op == OpRead)
  `ABR_ASSERT(CopyLogicalRow_A, cmd_o.valid && cmd_o.copy |-> cmd_o.row < shape_rows(shape_q))
  `ABR_ASSERT(RowInRange_A, cmd_o.valid && cmd_o.op != OpReport |-> cmd_o.row < shape_phys_rows(
                            shape_q))
  `ABR_ASSERT(OutputsKnown_A, !$isunknown({cmd_o, busy_o, done_o, sel_o}))

endmodule
