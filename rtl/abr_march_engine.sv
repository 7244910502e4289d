// March engine of one test lane, one operation per cycle from microcode.
`include "abr_assert.svh"

module abr_march_engine
  import abr_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  abr_shape_e                    shape_i,
    input  logic                          test_i,
    input  logic                          report_i,
    input  abr_run_cfg_t                  cfg_i,
    input  logic                          stop_i,
    input  logic                          hold_i,
    output logic         [UcodeAddrW-1:0] fetch_addr_o,
    input  logic                          fetch_grant_i,
    input  abr_elem_t                     fetch_elem_i,
    input  abr_elem_t                     first_elem_i,
    output abr_cmd_t                      cmd_o,
    output logic                          busy_o,
    output logic                          done_o,
    output logic                          stopped_o
);

  localparam int unsigned ReportW = 3;
  localparam int unsigned OpW = 3;
  localparam logic [UcodeAddrW-1:0] LastProgElem = UcodeAddrW'(UcodeProgDepth - 1);

  // STATE
  abr_eng_state_e                  state_q;
  abr_eng_state_e                  state_d;
  logic                            stop_q;  // stop request waiting for a boundary
  logic                            stop_d;
  logic                            stopped_q;
  logic                            stopped_d;
  logic                            done_q;
  logic                            done_d;
  abr_cmd_t                        cmd_q;
  abr_cmd_t                        cmd_d;

  // Lane settings
  logic                            test_q;
  logic                            test_d;
  logic                            report_q;
  logic                            report_d;
  abr_shape_e                      shape_q;
  abr_shape_e                      shape_d;

  // Element sequencing
  logic           [UcodeAddrW-1:0] pc_q;
  logic           [UcodeAddrW-1:0] pc_d;
  abr_elem_t                       cur_q;
  abr_elem_t                       cur_d;
  abr_elem_t                       next_q;  // element that follows cur_q
  abr_bg_e                         bg_q;
  abr_bg_e                         bg_d;
  logic           [   ReportW-1:0] report_idx_q;
  logic           [   ReportW-1:0] report_idx_d;
  logic           [RetentionW-1:0] pause_cnt_q;
  logic           [RetentionW-1:0] pause_cnt_d;

  // Address and operation counters
  logic           [       OpW-1:0] op_q;
  logic           [       OpW-1:0] op_d;
  logic                            op_last_q;
  logic                            op_last_d;
  logic                            half_q;  // issue the complement address
  logic                            half_d;
  logic           [      RowW-1:0] row_q;
  logic           [      RowW-1:0] row_d;
  logic           [      RowW-1:0] row_mirror_q;  // rows_max - row_q
  logic           [      RowW-1:0] row_mirror_d;
  logic           [      ColW-1:0] col_q;
  logic           [      ColW-1:0] col_d;
  logic                            inner_last_q;
  logic                            inner_last_d;
  logic                            outer_last_q;
  logic                            outer_last_d;

  // Run settings
  // The scheduler samples the settings at start and holds them until every lane is idle,
  // so the engines of all lanes read them live.
  logic                            fast_col;
  logic                            complement;
  logic           [   BgMaskW-1:0] bg_mask;
  logic                            pause_en;  // retention is not zero

  assign fast_col   = cfg_i.fast_col;
  assign complement = cfg_i.complement;
  assign bg_mask    = (cfg_i.bg_mask == '0) ? BgMaskW'(1) : cfg_i.bg_mask;
  assign pause_en   = (cfg_i.retention != '0);

  // CONFIGURATION HELPERS
  // Case items assign a result instead of returning, so coverage counts each item
  function automatic logic [OpW-1:0] last_op(input logic [NumOpsW-1:0] num_ops);
    logic [OpW-1:0] last;
    unique case (num_ops)
      3'd0, 3'd1: last = OpW'(0);
      3'd7: last = OpW'(MaxElemOps - 1);
      default: last = OpW'(num_ops - 3'd1);
    endcase
    return last;
  endfunction

  function automatic abr_uop_t elem_op(input abr_uop_t [MaxElemOps-1:0] ops,
                                       input logic [OpW-1:0] idx);
    abr_uop_t op;
    unique case (idx)
      3'd0: op = ops[0];
      3'd1: op = ops[1];
      3'd2: op = ops[2];
      3'd3: op = ops[3];
      3'd4: op = ops[4];
      default: op = ops[5];
    endcase
    return op;
  endfunction

  // An empty list is never passed, so the column stripe needs no test of its own bit.
  function automatic abr_bg_e lowest_bg(input logic [BgMaskW-2:0] mask);
    abr_bg_e bg;
    if (mask[0]) bg = BgSolid;
    else if (mask[1]) bg = BgChecker;
    else if (mask[2]) bg = BgRowStr;
    else bg = BgColStr;
    return bg;
  endfunction

  // MICROCODE FETCH
  // The store's fetch port comes round to this lane every few cycles, and next_q takes
  // the element at next_pc on every turn. An element lasts far longer than a round, so
  // next_q is current by the end of the element. The first element comes straight from
  // the store.
  abr_elem_t                  fetch_elem;
  logic      [UcodeAddrW-1:0] next_pc;
  logic                       cur_final;

  assign cur_final    = cur_q.last || (pc_q == LastProgElem);
  assign next_pc      = cur_final ? '0 : pc_q + 1'b1;
  assign fetch_addr_o = next_pc;
  assign fetch_elem   = (state_q == EngLoad) ? first_elem_i : next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (fetch_grant_i) begin
      next_q <= fetch_elem_i;
    end
  end

  // BACKGROUND LIST
  logic [BgMaskW-1:0] bg_above;
  logic               bg_last;

  assign bg_above = bg_mask & (~BgMaskW'(1) << bg_q);
  assign bg_last  = (bg_above == '0);

  // RUN GEOMETRY
  // The inner counter is the row in fast-row order and the column select in fast-column
  // order, and the outer counter is the other one. Every limit is a constant selected by
  // static run settings, so no subtractor sits behind the counters. The row counter runs
  // with its mirror image, and the column select's mirror is its complement.
  function automatic logic [5*RowW-1:0] row_limits(input int unsigned rows);
    return {
      RowW'(rows - 1), RowW'(rows - 2), RowW'(rows / 2), RowW'(rows / 2 - 1), RowW'(rows / 2 - 2)
    };
  endfunction

  logic [  RowW-1:0] rows_max;
  logic [  RowW-1:0] rows_pen;
  logic [  RowW-1:0] half_rows;
  logic [  RowW-1:0] half_max;
  logic [  RowW-1:0] half_pen;
  logic [  RowW-1:0] inner_pen;  // last inner value, minus one
  logic [  RowW-1:0] outer_max;
  logic [  RowW-1:0] outer_pen;  // outer_max - 1
  logic [  RowW-1:0] up_outer_pen;  // last outer value of an up element, minus one
  logic [  RowW-1:0] down_outer_start;
  logic [  RowW-1:0] down_mirror_start;  // outer_max - down_outer_start

  logic [5*RowW-1:0] limits;

  always_comb begin
    unique case (shape_q)
      ShapeTag:  limits = test_q ? row_limits(TagPhysRows) : row_limits(TagRows);
      ShapeDbuf: limits = test_q ? row_limits(DbufPhysRows) : row_limits(DbufRows);
      default:   limits = test_q ? row_limits(TrkPhysRows) : row_limits(TrkRows);
    endcase
  end

  assign {rows_max, rows_pen, half_rows, half_max, half_pen} = limits;
  assign inner_pen = fast_col ? RowW'(ColMux - 2) : rows_pen;
  assign outer_max = fast_col ? rows_max : RowW'(ColMux - 1);
  assign outer_pen = fast_col ? rows_pen : RowW'(ColMux - 2);

  // Complement order splits the words in halves. The up elements walk the lower half and
  // the down elements the upper half, each address followed by its mirror image.
  always_comb begin
    if (!complement) begin
      up_outer_pen      = outer_pen;
      down_outer_start  = '0;
      down_mirror_start = outer_max;
    end else if (fast_col) begin
      up_outer_pen      = half_pen;
      down_outer_start  = half_rows;
      down_mirror_start = half_max;
    end else begin
      up_outer_pen      = RowW'(ColMux / 2 - 2);
      down_outer_start  = RowW'(ColMux / 2);
      down_mirror_start = RowW'(ColMux / 2 - 1);
    end
  end

  // ISSUE
  logic                cur_down;
  logic                elem_end;
  logic                elem_start;
  abr_uop_t            cur_op;
  logic     [RowW-1:0] inner;
  logic     [RowW-1:0] outer;
  logic     [RowW-1:0] row_addr;
  logic     [ColW-1:0] col_addr;

  assign cur_down   = (cur_q.dir == DirDown);
  assign elem_end   = op_last_q && (half_q || !complement) && inner_last_q && outer_last_q;
  assign elem_start = (state_q == EngLoad) || (state_q == EngOps && !hold_i && elem_end);
  assign cur_op     = elem_op(cur_q.ops, op_q);
  assign inner      = fast_col ? RowW'(col_q) : row_q;
  assign outer      = fast_col ? row_q : RowW'(col_q);
  assign row_addr   = half_q ? row_mirror_q : row_q;
  assign col_addr   = half_q ? ColW'(ColMux - 1) - col_q : col_q;

  always_comb begin
    state_d      = state_q;
    stop_d       = stop_q;
    stopped_d    = stopped_q;
    done_d       = 1'b0;
    cmd_d        = '0;

    test_d       = test_q;
    report_d     = report_q;
    shape_d      = shape_q;

    pc_d         = pc_q;
    cur_d        = cur_q;
    bg_d         = bg_q;
    report_idx_d = report_idx_q;
    pause_cnt_d  = pause_cnt_q;

    op_d         = op_q;
    op_last_d    = op_last_q;
    half_d       = half_q;
    row_d        = row_q;
    row_mirror_d = row_mirror_q;
    col_d        = col_q;
    inner_last_d = inner_last_q;
    outer_last_d = outer_last_q;

    // A stop is kept until the next boundary, which is the end of an element or of the
    // reports, any pause cycle, or the load cycle before the first element.
    if (state_q != EngIdle) begin
      stop_d = stop_q || stop_i;
    end

    unique case (state_q)
      EngIdle: begin
        if (start_i) begin
          state_d   = EngLoad;
          stop_d    = 1'b0;
          stopped_d = 1'b0;
          test_d    = test_i;
          report_d  = report_i;
          bg_d      = lowest_bg(bg_mask[BgMaskW-2:0]);
          shape_d   = shape_i;
        end
      end

      EngLoad: begin
        pc_d  = '0;
        cur_d = fetch_elem;
        if (stop_d) begin
          state_d   = EngFlush;
          stopped_d = 1'b1;
        end else if (report_q) begin
          state_d      = EngReport;
          report_idx_d = '0;
        end else if (fetch_elem.pause && pause_en) begin
          state_d     = EngPause;
          pause_cnt_d = cfg_i.retention;
        end else begin
          state_d = EngOps;
        end
      end

      EngReport: begin
        if (!hold_i) begin
          cmd_d.valid  = 1'b1;
          cmd_d.op     = OpReport;
          cmd_d.test   = test_q;
          cmd_d.row    = RowW'(report_idx_q);
          report_idx_d = report_idx_q + 1'b1;
          if (report_idx_q == '1) begin
            if (stop_d) begin
              state_d   = EngFlush;
              stopped_d = 1'b1;
            end else if (cur_q.pause && pause_en) begin
              state_d     = EngPause;
              pause_cnt_d = cfg_i.retention;
            end else begin
              state_d = EngOps;
            end
          end
        end
      end

      // A pause leaves exactly retention idle cycles on cmd_o, and hold stops the count.
      EngPause: begin
        if (stop_d) begin
          state_d   = EngFlush;
          stopped_d = 1'b1;
        end else if (!hold_i) begin
          pause_cnt_d = pause_cnt_q - 1'b1;
          if (pause_cnt_q == RetentionW'(1)) begin
            state_d = EngOps;
          end
        end
      end

      EngOps: begin
        if (!hold_i) begin
          cmd_d.valid = 1'b1;
          cmd_d.op    = cur_op.write ? OpWrite : OpRead;
          cmd_d.test  = test_q;
          cmd_d.row   = row_addr;
          cmd_d.col   = col_addr;
          cmd_d.pol   = cur_op.pol;
          cmd_d.bg    = cur_q.chk ? BgChecker : bg_q;

          if (!op_last_q) begin
            op_d      = op_q + 1'b1;
            op_last_d = (op_q + 1'b1 == last_op(cur_q.num_ops));
          end else begin
            op_d      = '0;
            op_last_d = (last_op(cur_q.num_ops) == '0);
            if (complement) begin
              half_d = !half_q;
            end
          end

          // Next address
          if (op_last_q && (half_q || !complement) && !elem_end) begin
            if (inner_last_q) begin
              inner_last_d = 1'b0;
              outer_last_d = (outer == (cur_down ? outer_pen : up_outer_pen));
              if (fast_col) begin
                row_d        = row_q + 1'b1;
                row_mirror_d = row_mirror_q - 1'b1;
                col_d        = '0;
              end else begin
                row_d        = '0;
                row_mirror_d = rows_max;
                col_d        = col_q + 1'b1;
              end
            end else begin
              inner_last_d = (inner == inner_pen);
              if (fast_col) begin
                col_d = col_q + 1'b1;
              end else begin
                row_d        = row_q + 1'b1;
                row_mirror_d = row_mirror_q - 1'b1;
              end
            end
          end

          // Next element
          if (elem_end) begin
            if (cur_final && bg_last) begin
              state_d = EngFlush;
            end else if (stop_d) begin
              state_d   = EngFlush;
              stopped_d = 1'b1;
            end else begin
              pc_d  = next_pc;
              cur_d = fetch_elem;
              if (cur_final) begin
                bg_d = lowest_bg(bg_above[BgMaskW-2:0]);
              end
              if (fetch_elem.pause && pause_en) begin
                state_d     = EngPause;
                pause_cnt_d = cfg_i.retention;
              end
            end
          end
        end
      end

      EngFlush: begin
        state_d = EngIdle;
        done_d  = 1'b1;
      end

      default: state_d = EngIdle;
    endcase

    // Element start
    if (elem_start) begin
      op_d         = '0;
      op_last_d    = (last_op(cur_d.num_ops) == '0);
      half_d       = (cur_d.dir == DirDown) && !complement;
      inner_last_d = 1'b0;
      outer_last_d = 1'b0;
      row_d        = '0;
      row_mirror_d = rows_max;
      col_d        = '0;
      if (cur_d.dir == DirDown && fast_col) begin
        row_d        = down_outer_start;
        row_mirror_d = down_mirror_start;
      end else if (cur_d.dir == DirDown) begin
        col_d = down_outer_start[ColW-1:0];
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= EngIdle;
      stop_q    <= 1'b0;
      stopped_q <= 1'b0;
      done_q    <= 1'b0;
      cmd_q     <= '0;
    end else begin
      state_q   <= state_d;
      stop_q    <= stop_d;
      stopped_q <= stopped_d;
      done_q    <= done_d;
      cmd_q     <= cmd_d;
    end
  end

  // Run settings, element and counters are loaded at start and in the load
  // cycle. They reset all the same, so that no unknown reaches the store.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q       <= 1'b0;
      shape_q      <= ShapeTag;
      report_q     <= 1'b0;
      pc_q         <= '0;
      cur_q        <= '0;
      bg_q         <= BgSolid;
      report_idx_q <= '0;
      pause_cnt_q  <= '0;
      op_q         <= '0;
      op_last_q    <= 1'b0;
      half_q       <= 1'b0;
      row_q        <= '0;
      row_mirror_q <= '0;
      col_q        <= '0;
      inner_last_q <= 1'b0;
      outer_last_q <= 1'b0;
    end else begin
      test_q       <= test_d;
      shape_q      <= shape_d;
      report_q     <= report_d;
      pc_q         <= pc_d;
      cur_q        <= cur_d;
      bg_q         <= bg_d;
      report_idx_q <= report_idx_d;
      pause_cnt_q  <= pause_cnt_d;
      op_q         <= op_d;
      op_last_q    <= op_last_d;
      half_q       <= half_d;
      row_q        <= row_d;
      row_mirror_q <= row_mirror_d;
      col_q        <= col_d;
      inner_last_q <= inner_last_d;
      outer_last_q <= outer_last_d;
    end
  end

  assign cmd_o     = cmd_q;
  assign busy_o    = (state_q != EngIdle);
  assign done_o    = done_q;
  assign stopped_o = stopped_q;

  // Mode, passes, budget and enables belong to the scheduler, the algorithm to the store.
  // The lane control turns a logical run into a retest pass through test_i.
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.mode, cfg_i.passes, cfg_i.budget, cfg_i.mem_en, cfg_i.algo,
                        cfg_i.logical, cfg_i.rc_en};

  // ASSERTIONS
  // Assertions sample the asynchronous reset in disable iff, which is not a flop.
  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT(IdleSilent_A, !busy_o |-> !cmd_o.valid)
  `ABR_ASSERT(HoldSilent_A, hold_i |=> !cmd_o.valid)
  `ABR_ASSERT(PauseSilent_A, state_q == EngPause |=> !cmd_o.valid)
  `ABR_ASSERT(NoBubble_A, (state_q == EngOps || state_q == EngReport) && !hold_i |=> cmd_o.valid)
  `ABR_ASSERT(RowInRange_A, cmd_o.valid && cmd_o.op != OpReport |-> cmd_o.row <= rows_max)
  `ABR_ASSERT(ReportRow_A, cmd_o.valid && cmd_o.op == OpReport |-> cmd_o.row < RowW'(8))
  `ABR_ASSERT(OpKnown_A, cmd_o.valid |-> cmd_o.op != OpNone)
  `ABR_ASSERT(MirrorRow_A, state_q == EngOps |-> row_q + row_mirror_q == rows_max)
  `ABR_ASSERT(DonePulse_A, done_o |=> !done_o)
  `ABR_ASSERT(DoneIdle_A, done_o |-> !busy_o)
  `ABR_ASSERT(SettingsHeld_A, busy_o |-> $stable({cfg_i.algo, cfg_i.fast_col, cfg_i.complement,
                                                  cfg_i.bg_mask, cfg_i.retention}))
  `ABR_ASSERT(OutputsKnown_A, !$isunknown({cmd_o, busy_o, done_o, stopped_o}))

`ifndef ABR_SYNTH
  // The element after the current one is fetched before the current one ends
  logic next_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_fresh_q <= 1'b0;
    end else if (elem_start) begin
      next_fresh_q <= 1'b0;
    end else if (fetch_grant_i) begin
      next_fresh_q <= 1'b1;
    end
  end

  `ABR_ASSERT(NextFetched_A, state_q == EngOps && elem_end |-> next_fresh_q)
`endif
  /* verilator lint_on SYNCASYNCNET */

  // Start and retest range
  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT(StartTaken_A, start_i && !busy_o |=> busy_o)
  `ABR_ASSERT(ReportsFirst_A, cmd_o.valid && cmd_o.op == OpReport |-> $past(state_q == EngReport))
  `ABR_ASSERT(RetestLogicalRows_A,
              cmd_o.valid && cmd_o.op != OpReport && !cmd_o.test |-> cmd_o.row < shape_rows(shape_q
              ))
  /* verilator lint_on SYNCASYNCNET */

endmodule
