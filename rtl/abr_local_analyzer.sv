// Local-spare redundancy analyzer of one memory slot of a lane.
`include "abr_assert.svh"

module abr_local_analyzer
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
(
    input  logic                               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               clear_i,
    input  abr_shape_e                         shape_i,
    input  logic                               restart_i,
    input  logic                               strict_i,     // run-time repair rules
    /* verilator lint_off UNUSEDSIGNAL */  // spares cover all four words, so col is not needed
    input  abr_fail_rec_t                      rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               analyze_i,
    output logic                               busy_o,
    output logic                               done_o,
    output logic                               unrep_o,
    output logic                               early_o,
    output logic                               fault_o,
    output abr_row_rep_t   [   MaxLocRows-1:0] new_row_o,
    output abr_col_rep_t   [   MaxLocCols-1:0] new_col_o,
    input  logic                               commit_i,
    // Lane allocator and search
    input  logic           [       BlockW-1:0] block_i,
    input  logic                               group_i,      // tag group, group spares counted
    input  logic                               whole_i,      // all four blocks are in the analysis
    input  abr_alloc_cmd_t                     alloc_cmd_i,
    output abr_alloc_rsp_t                     alloc_rsp_o,
    output abr_slot_view_t                     view_o,
    input  abr_row_rep_t   [   MaxLocRows-1:0] sol_row_i,    // result of the lane search
    input  abr_col_rep_t   [   MaxLocCols-1:0] sol_col_i,
    input  logic           [ColTableDepth-1:0] sol_cols_i,
    input  abr_row_rep_t   [      GlbRows-1:0] grp_row_i,    // group spares to mark used at commit
    input  abr_com_rep_t   [      ComCols-1:0] grp_col_i
);

  // SHAPE
  abr_shape_e                   shape_q;
  logic       [       RowW-1:0] rows;
  logic       [       BitW-1:0] bits;
  logic       [SpareCountW-1:0] loc_cols;
  logic       [            1:0] slots;
  logic                         is_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shape_q <= ShapeTag;
    else if (clear_i) shape_q <= shape_i;
  end

  assign rows     = shape_rows(shape_q);
  assign bits     = shape_bits(shape_q);
  assign loc_cols = shape_loc_cols(shape_q);
  assign is_tag   = shape_q == ShapeTag;
  assign slots    = is_tag ? 2'(1 + ComCols) : loc_cols;

  // CONTROL STATES
  abr_analyzer_state_e                  state_d;
  abr_analyzer_state_e                  state_q;

  // SPARE STATE
  abr_spare_state_t                     spare_d;
  abr_spare_state_t                     spare_q;
  abr_row_rep_t        [MaxLocRows-1:0] result_row;
  abr_col_rep_t        [MaxLocCols-1:0] result_col;

  abr_fail_sum_t                        rec_sum;
  logic                                 report;
  logic                [   LogRowW-1:0] report_addr;
  abr_report_e                          report_sel;

  assign rec_sum     = rec_i.sum;
  assign report      = rec_i.valid && rec_i.report;
  assign report_addr = {rec_sum.hi[0], rec_sum.lo};
  assign report_sel  = abr_report_e'(rec_i.row[2:0]);

  always_comb begin
    spare_d = spare_q;
    if (report) begin
      case (report_sel)
        RptLocRow0, RptLocRow1: begin
          spare_d.row_used[report_sel[0]] = rec_sum.fail;
          spare_d.row_addr[report_sel[0]] = report_addr;
        end
        RptLocCol0, RptLocCol1: begin
          spare_d.col_used[report_sel[0]] = rec_sum.fail;
          spare_d.col_addr[report_sel[0]] = report_addr[BitW-1:0];
        end
        RptGlbRow0, RptGlbRow1: begin
          spare_d.glb_used[report_sel[0]] = rec_sum.fail && is_tag;
          spare_d.glb_addr[report_sel[0]] = report_addr;
        end
        default: begin
          spare_d.com_used[report_sel[0]] = rec_sum.fail && is_tag &&
                                            (rec_sum.hi[2:1] == rec_i.mem[BlockW-1:0]);
          spare_d.com_any[report_sel[0]] = rec_sum.fail && is_tag;
          spare_d.com_addr[report_sel[0]] = report_addr[BitW-1:0];
        end
      endcase
    end
    if (commit_i) begin
      for (int unsigned spare = 0; spare < MaxLocRows; spare++) begin
        if (result_row[spare].en) begin
          spare_d.row_used[spare] = 1'b1;
          spare_d.row_addr[spare] = result_row[spare].row;
        end
      end
      for (int unsigned j = 0; j < MaxLocCols; j++) begin
        if (result_col[j].en) begin
          spare_d.col_used[j] = 1'b1;
          spare_d.col_addr[j] = result_col[j].bit_pos;
        end
      end
      for (int unsigned g = 0; g < GlbRows; g++) begin
        if (grp_row_i[g].en) begin
          spare_d.glb_used[g] = 1'b1;
          spare_d.glb_addr[g] = grp_row_i[g].row;
        end
      end
      for (int unsigned c = 0; c < ComCols; c++) begin
        if (grp_col_i[c].en) begin
          spare_d.com_any[c] = 1'b1;
          if (grp_col_i[c].block == block_i) begin
            spare_d.com_used[c] = 1'b1;
            spare_d.com_addr[c] = grp_col_i[c].bit_pos;
          end
        end
      end
    end
  end

  // Spare addresses are qualified by the in-use flags and have no reset or clear.
  /* verilator lint_off UNUSEDSIGNAL */  // the in-use flags are kept apart
  abr_spare_state_t                  spare_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [MaxLocRows-1:0] row_used_q;
  logic             [MaxLocCols-1:0] col_used_q;
  logic             [   GlbRows-1:0] glb_used_q;
  logic             [   ComCols-1:0] com_used_q;
  logic             [   ComCols-1:0] com_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_used_q <= '0;
      col_used_q <= '0;
      glb_used_q <= '0;
      com_used_q <= '0;
      com_any_q  <= '0;
    end else if (clear_i) begin
      row_used_q <= '0;
      col_used_q <= '0;
      glb_used_q <= '0;
      com_used_q <= '0;
      com_any_q  <= '0;
    end else begin
      row_used_q <= spare_d.row_used;
      col_used_q <= spare_d.col_used;
      glb_used_q <= spare_d.glb_used;
      com_used_q <= spare_d.com_used;
      com_any_q  <= spare_d.com_any;
    end
  end

  always_ff @(posedge clk_i) spare_addr_q <= spare_d;

  always_comb begin
    spare_q          = spare_addr_q;
    spare_q.row_used = row_used_q;
    spare_q.col_used = col_used_q;
    spare_q.glb_used = glb_used_q;
    spare_q.com_used = com_used_q;
    spare_q.com_any  = com_any_q;
  end

  // RECORD DECODE
  // The highest-priority spare already serving an address decides which spares may
  // re-repair it. The checks run in rising priority, so the last match decides.
  function automatic abr_prio_e row_prio(input logic [LogRowW-1:0] row);
    row_prio = PrioAny;
    if (spare_q.row_used[0] && spare_q.row_addr[0] == row) row_prio = PrioHigh;
    if (spare_q.row_used[1] && spare_q.row_addr[1] == row) row_prio = PrioGroup;
    if (spare_q.glb_used[0] && spare_q.glb_addr[0] == row) row_prio = PrioTop;
    if (spare_q.glb_used[1] && spare_q.glb_addr[1] == row) row_prio = PrioNone;
  endfunction

  function automatic abr_prio_e col_prio(input logic [BitW-1:0] pos);
    col_prio = PrioAny;
    if (spare_q.col_used[0] && spare_q.col_addr[0] == pos) col_prio = is_tag ? PrioGroup : PrioHigh;
    if (spare_q.col_used[1] && spare_q.col_addr[1] == pos) col_prio = PrioGroup;
    if (spare_q.com_used[0] && spare_q.com_addr[0] == pos) col_prio = PrioTop;
    if (spare_q.com_used[1] && spare_q.com_addr[1] == pos) col_prio = PrioNone;
  endfunction

  logic                    accept;
  logic                    failing;
  logic                    row_normal;
  logic                    row_spare;
  logic                    spare_idx;
  logic                    spare_free;
  logic                    lo_logical;
  logic                    hi_logical;
  // Failing bits counted from the first slot, negative at a logical bit
  logic           [BitW:0] lo_off;
  logic           [BitW:0] hi_off;
  abr_merge_rec_t          merge_rec;

  always_comb begin
    accept              = state_q == StCollect && !clear_i && !restart_i;
    failing             = rec_i.valid && !rec_i.report && rec_sum.fail;
    row_normal          = rec_i.row < rows;
    spare_idx           = rec_i.row == rows + RowW'(1);
    row_spare           = rec_i.test && ((rec_i.row == rows) || spare_idx);
    spare_free          = !spare_q.row_used[spare_idx];
    lo_off              = {1'b0, rec_sum.lo} - {1'b0, bits};
    hi_off              = {1'b0, rec_sum.hi} - {1'b0, bits};
    lo_logical          = lo_off[BitW];
    hi_logical          = hi_off[BitW];

    merge_rec           = '0;
    merge_rec.valid     = accept && failing && (row_normal || (row_spare && spare_free));
    merge_rec.spare     = !row_normal;
    merge_rec.spare_idx = spare_idx;
    merge_rec.row       = rec_i.row[LogRowW-1:0];
    merge_rec.row_prio  = row_prio(rec_i.row[LogRowW-1:0]);
    // A copy read of the spare test compares only the slots, so in a run-time repair a
    // test record of a logical row with more than two failing bits has every slot failing.
    merge_rec.multi     = rec_sum.multi && !(strict_i && rec_i.test && row_normal);
    merge_rec.lo_fail   = lo_logical;
    merge_rec.hi_fail   = hi_logical && (rec_sum.hi != rec_sum.lo);
    merge_rec.lo        = rec_sum.lo;
    merge_rec.hi        = rec_sum.hi;
    merge_rec.lo_prio   = col_prio(rec_sum.lo);
    merge_rec.hi_prio   = col_prio(rec_sum.hi);
    for (int unsigned j = 0; j < SlotW; j++) begin
      merge_rec.slot[j] = rec_i.test && (2'(j) < slots) &&
                          (rec_sum.multi ? (strict_i && row_normal) :
                           ((lo_off == (BitW + 1)'(j)) || (hi_off == (BitW + 1)'(j))));
    end
  end

  logic                                  merge_busy;
  logic                                  early;
  logic              [ColTableDepth-1:0] repaired;
  abr_row_entry_t    [  BitmapDepth-1:0] entries;
  abr_col_entry_t    [ColTableDepth-1:0] col_table;
  abr_spare_defect_t                     defect;

  // GLOBAL SPARE ROWS
  // A direct read of an unused global row that fails at a logical bit makes the row unusable
  // in the group. Failures at slots only reject those slots, so a bad slot column does not
  // take both global rows with it. A run-time repair rejects the row and its failing slots
  // on any failure.
  logic              [      GlbRows-1:0] glb_bad_d;
  logic              [      GlbRows-1:0] glb_bad_q;
  logic              [        SlotW-1:0] glb_slot_bad;
  logic                                  glb_read;
  logic                                  glb_idx;

  always_comb begin
    glb_idx = rec_i.row[0];
    glb_read     = accept && failing && is_tag && rec_i.test &&
                   (rec_i.row[RowW-1:1] == rows[RowW-1:1] + (RowW - 1)'(1)) &&
                   !spare_q.glb_used[glb_idx];
    glb_bad_d = glb_bad_q;
    glb_slot_bad = '0;
    if (glb_read && (lo_logical || strict_i)) glb_bad_d[glb_idx] = 1'b1;
    if (glb_read && !lo_logical) begin
      for (int unsigned j = 0; j < SlotW; j++) begin
        glb_slot_bad[j] = (lo_off <= (BitW + 1)'(j)) && !hi_logical && (hi_off >= (BitW + 1)'(j));
      end
    end
    if (glb_read && strict_i) glb_slot_bad |= merge_rec.slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) glb_bad_q <= '0;
    else if (clear_i) glb_bad_q <= '0;
    else glb_bad_q <= glb_bad_d;
  end

  // Group spares the must-repair limits and the early verdict count
  logic [SpareCountW-1:0] grp_rows;
  logic [SpareCountW-1:0] grp_cols;

  always_comb begin
    grp_rows = '0;
    grp_cols = '0;
    for (int unsigned g = 0; g < GlbRows; g++) begin
      grp_rows += 2'(group_i && whole_i && !spare_q.glb_used[g] && !glb_bad_q[g]);
    end
    for (int unsigned c = 0; c < ComCols; c++) begin
      grp_cols += 2'(group_i && !spare_q.com_any[c] && !defect.col_bad[1+c]);
    end
  end

  // MERGE PIPELINE

  abr_analyzer_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .restart_i    (restart_i),
      .strict_i     (strict_i),
      .loc_cols_i   (loc_cols),
      .grp_rows_i   (grp_rows),
      .grp_cols_i   (grp_cols),
      .spare_i      (spare_q),
      .rec_i        (merge_rec),
      .slot_reject_i(glb_slot_bad),
      .repaired_i   (repaired),
      .busy_o       (merge_busy),
      .early_o      (early),
      .entries_o    (entries),
      .cols_o       (col_table),
      .defect_o     (defect)
  );

  // SEARCH VIEW
  always_comb begin
    view_o          = '0;
    view_o.row_used = spare_q.row_used;
    view_o.col_used = spare_q.col_used;
    view_o.defect   = defect;
    for (int unsigned e = 0; e < BitmapDepth; e++) begin
      view_o.entries[e] = '{
          valid: entries[e].valid,
          row: entries[e].row,
          cols: entries[e].cols,
          must: entries[e].must,
          prio: entries[e].prio
      };
    end
    for (int unsigned k = 0; k < ColTableDepth; k++) begin
      view_o.cols[k] = '{
          valid: col_table[k].valid,
          pos: col_table[k].pos,
          must: col_table[k].must,
          prio: col_table[k].prio
      };
    end
  end

  always_comb begin
    alloc_rsp_o                = '0;
    alloc_rsp_o.ready          = state_q == StReady;
    alloc_rsp_o.early          = early;
    alloc_rsp_o.spare.glb_used = spare_q.glb_used;
    alloc_rsp_o.spare.glb_bad  = glb_bad_q;
    alloc_rsp_o.spare.com_used = spare_q.com_any;
    for (int unsigned c = 0; c < ComCols; c++) begin
      alloc_rsp_o.spare.com_bad[c] = defect.col_bad[1+c] | defect.row_slot[0][1+c] |
                                     defect.row_slot[1][1+c];
    end
  end

  // RESULT
  // The lane search leaves its result with the slot it searched. It is qualified by the
  // verdict and needs no reset.
  abr_row_rep_t [   MaxLocRows-1:0] sol_row_q;
  abr_col_rep_t [   MaxLocCols-1:0] sol_col_q;
  logic         [ColTableDepth-1:0] sol_cols_q;

  always_ff @(posedge clk_i) begin
    if (alloc_cmd_i.load && state_q == StReady) begin
      sol_row_q  <= sol_row_i;
      sol_col_q  <= sol_col_i;
      sol_cols_q <= sol_cols_i;
    end
  end

  // CONTROL
  logic fault_d;
  logic fault_q;
  logic done_d;
  logic done_q;
  logic unrep_d;
  logic unrep_q;
  logic result_d;  // the search result is the repair to report
  logic result_q;

  always_comb begin
    state_d  = state_q;
    done_d   = 1'b0;
    unrep_d  = unrep_q;
    result_d = result_q;

    case (state_q)
      StCollect: begin
        if (analyze_i) begin
          state_d  = StDrain;
          unrep_d  = 1'b0;
          result_d = 1'b0;
        end
      end
      StDrain: if (!merge_busy) state_d = StReady;
      StReady: ;
      default: begin
        state_d = StCollect;
        done_d  = 1'b1;
      end
    endcase

    // The allocator ends every analysis, also at its deadline while a slot drains.
    if (alloc_cmd_i.done && (state_q == StDrain || state_q == StReady)) begin
      state_d  = StFinish;
      unrep_d  = !alloc_cmd_i.ok && fault_q;
      result_d = alloc_cmd_i.ok;
    end

    if (clear_i || restart_i) begin
      state_d  = StCollect;
      done_d   = 1'b0;
      unrep_d  = 1'b0;
      result_d = 1'b0;
    end
  end

  always_comb begin
    fault_d = fault_q || (accept && failing);
    if (clear_i || restart_i) fault_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StCollect;
      done_q   <= 1'b0;
      unrep_q  <= 1'b0;
      fault_q  <= 1'b0;
      result_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      done_q   <= done_d;
      unrep_q  <= unrep_d;
      fault_q  <= fault_d;
      result_q <= result_d;
    end
  end

  // OUTPUTS
  assign busy_o     = state_q != StCollect;
  assign done_o     = done_q;
  assign unrep_o    = unrep_q || early;
  assign early_o    = early;
  assign fault_o    = fault_q;
  assign result_row = result_q ? sol_row_q : '0;
  assign result_col = result_q ? sol_col_q : '0;
  assign repaired   = result_q ? sol_cols_q : '0;
  assign new_row_o  = result_row;
  assign new_col_o  = result_col;

  // ASSERTIONS
  `ABR_ASSERT(
      NoRecordWhileAnalyzing_A,
      rec_i.valid && !rec_i.report && rec_sum.fail |-> state_q == StCollect || clear_i || restart_i)
  `ABR_ASSERT(DoneOnlyAfterAnalysis_A, done_o |-> $past(state_q == StFinish))
  `ABR_ASSERT(NoRepairWithVerdict_A, unrep_q |-> (result_row == '0 && result_col == '0))
  `ABR_ASSERT(LoadOnlyWhenReady_A, alloc_cmd_i.load |-> state_q == StReady || clear_i || restart_i)
  `ABR_ASSERT(
      NoSpareTakenTwice_A,
      done_o && !unrep_o |-> (({result_row[1].en, result_row[0].en} & spare_q.row_used) == '0) && (({result_col[1].en, result_col[0].en} & spare_q.col_used) == '0))

  `ABR_ASSERT(StrictGlobalRowRejected_A, strict_i && glb_read |-> glb_bad_d[glb_idx])

  // Analysis handshake
  `ABR_ASSERT(DonePulse_A, done_o |=> !done_o)
  `ABR_ASSERT(AnalyzeWhileCollecting_A,
              analyze_i && !clear_i && !restart_i |-> state_q == StCollect)

endmodule
