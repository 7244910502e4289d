// Global-row and common-column allocation over the four analyzer slots of a tag group.
`include "abr_assert.svh"

module abr_group_allocator
  import abr_pkg::*;
  import abr_analyzer_pkg::*;
#(
    parameter int unsigned CapCycles = AnalysisCap
) (
    input  logic                               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               clear_i,         // abandon the analysis
    input  logic                               start_i,
    input  logic                               group_i,         // tag group with group spares
    input  logic            [MemsPerGroup-1:0] run_i,           // blocks in the analysis
    input  abr_alloc_rsp_t  [MemsPerGroup-1:0] rsp_i,
    output abr_alloc_cmd_t  [MemsPerGroup-1:0] cmd_o,
    // Lane search
    output logic            [      BlockW-1:0] slot_o,
    output logic                               search_start_o,
    output logic                               search_abort_o,
    output abr_search_cmd_t                    search_cmd_o,
    input  abr_search_rsp_t                    search_i,
    output logic                               busy_o,
    output logic                               done_o,
    output logic                               ok_o,
    output logic                               capped_o,
    output abr_row_rep_t    [     GlbRows-1:0] glb_row_o,       // new global rows while ok_o
    output abr_com_rep_t    [     ComCols-1:0] com_col_o        // new common columns while ok_o
);

  // The deadline counts from the start, which the lane gives a fixed time after the last
  // element, and is taken early enough that the slots finish inside the analysis budget.
  localparam int unsigned CapMargin = RecLat + 8;
  localparam int unsigned CapLast = (CapCycles > CapMargin) ? CapCycles - CapMargin : 0;
  localparam int unsigned CycW = $clog2(AnalysisCap + 1) + 2;
  localparam int unsigned Lines = 4;  // word lines a global row may take
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned Vectors = 15;  // ways to hand at most two extra rows to the blocks
  localparam int unsigned VectorW = $clog2(Vectors + 1);

  abr_alloc_state_e                    state_d;
  abr_alloc_state_e                    state_q;
  logic             [        CycW-1:0] cycles_q;
  logic             [MemsPerGroup-1:0] run_q;
  logic             [MemsPerGroup-1:0] left_d;
  logic             [MemsPerGroup-1:0] left_q;
  logic             [MemsPerGroup-1:0] found_d;
  logic             [MemsPerGroup-1:0] found_q;
  logic                                group_q;
  logic                                final_q;
  logic                                ok_d;
  logic                                ok_q;
  logic                                capped_d;
  logic                                capped_q;

  // Slot the search serves: the lowest block left in this round, registered so that the
  // slot multiplexer is driven from a flop
  logic             [      BlockW-1:0] cur_q;
  logic             [      BlockW-1:0] cur_d;

  always_comb begin
    cur_d = '0;
    for (int b = MemsPerGroup - 1; b >= 0; b--) begin
      if (left_d[b]) cur_d = BlockW'(b);
    end
  end

  // GROUP SPARES
  logic [     GlbRows-1:0]              glb_free;
  logic [     ComCols-1:0]              com_free;
  logic [MemsPerGroup-1:0][ComCols-1:0] com_ok;  // common column sound in the block
  logic [             1:0]              glb_count;
  logic                                 whole;
  logic                                 all_ready;
  logic                                 any_early;

  always_comb begin
    logic [GlbRows-1:0] used;
    logic [GlbRows-1:0] bad;
    logic [ComCols-1:0] com_used;
    used      = '0;
    bad       = '0;
    com_used  = '0;
    all_ready = 1'b1;
    any_early = 1'b0;
    for (int unsigned b = 0; b < MemsPerGroup; b++) begin
      if (run_q[b]) begin
        used |= rsp_i[b].spare.glb_used;
        bad |= rsp_i[b].spare.glb_bad;
        com_used |= rsp_i[b].spare.com_used;
        if (!rsp_i[b].ready && !rsp_i[b].early) all_ready = 1'b0;
        if (rsp_i[b].early) any_early = 1'b1;
      end
      com_ok[b] = ~rsp_i[b].spare.com_bad;
    end
    whole     = run_q == '1;
    glb_free  = whole ? ~used & ~bad : '0;
    com_free  = ~com_used;
    glb_count = 2'(glb_free[0]) + 2'(glb_free[1]);
  end

  // LINE LIST
  // Word lines that fail in two or more blocks, or that a global row 0 already serves,
  // gathered by walking every entry of every block and probing the later blocks with it.
  // A line first met in its lowest block sees every other block, so the later probes
  // give its full count.
  logic [   Lines-1:0]              line_valid_q;
  logic [   Lines-1:0]              line_top_q;
  logic [   Lines-1:0][LogRowW-1:0] line_row_q;
  logic [  BlockW-1:0]              walk_block_q;
  logic [EntryIdW-1:0]              walk_entry_q;
  logic                             walk_last;
  logic                             walk_end_q;
  logic [    BlockW:0]              probe_block_q;
  logic                             probe_valid_q;
  logic                             probe_top_q;
  logic [ LogRowW-1:0]              probe_row_q;
  logic [         2:0]              probe_hits_q;
  logic [         2:0]              probe_hits;
  logic                             probe_top;
  logic                             probe_known;
  logic                             add_line;
  logic [   Lines-1:0]              line_free_first;

  always_comb begin
    probe_hits  = probe_hits_q;
    probe_top   = probe_top_q;
    probe_known = 1'b0;
    for (int unsigned i = 0; i < Lines; i++) begin
      if (line_valid_q[i] && line_row_q[i] == probe_row_q) probe_known = 1'b1;
    end
    line_free_first = '0;
    for (int i = Lines - 1; i >= 0; i--) begin
      if (!line_valid_q[i]) line_free_first = Lines'(1) << i;
    end
    add_line = state_q == AlWalkProbe && probe_block_q[BlockW] && probe_valid_q &&
               !probe_known && (line_free_first != '0) &&
               ((probe_hits >= 3'd2) || (probe_top && glb_free[1])) && !(probe_top && !glb_free[1]);
    walk_last = (walk_block_q == BlockW'(MemsPerGroup - 1)) &&
                (walk_entry_q == EntryIdW'(BitmapDepth - 1));
  end

  // GLOBAL CHOICE
  // Each pair of listed lines, then each line, then none, so that a word line failing in
  // several blocks goes to one global row when it fits. A line on global row 0 needs
  // global row 1.
  logic [      1:0] choice_size_q;
  logic [LineW-1:0] choice_a_q;
  logic [LineW-1:0] choice_b_q;
  logic [  LineW:0] line_count;
  logic             choice_ok;
  logic             choice_last;
  logic [      1:0] choice_first;
  logic [      1:0] extra_max;

  always_comb begin
    line_count = '0;
    for (int unsigned i = 0; i < Lines; i++) line_count += (LineW + 1)'(line_valid_q[i]);
    choice_ok = (choice_size_q <= glb_count) &&
                !(choice_size_q == 2'd2 && line_top_q[choice_a_q] && line_top_q[choice_b_q]);
    extra_max = (glb_count > choice_size_q) ? glb_count - choice_size_q : '0;
    choice_last = choice_size_q == 2'd0;
    if (line_count >= (LineW + 1)'(2) && glb_count == 2'd2) choice_first = 2'd2;
    else if (line_count != '0 && glb_count != '0) choice_first = 2'd1;
    else choice_first = 2'd0;
  end

  // EXTRA ROWS AND COMMON COLUMNS
  // Vector v hands extra rows to the blocks: 0 none, 1 to 4 one row to a block, 5 to 8 two
  // rows to a block, 9 to 14 one row each to a pair of blocks. The blocks' common-column
  // needs for it are then matched to the free common columns.
  logic [     VectorW-1:0]                             vector_q;
  logic [MemsPerGroup-1:0][            1:0]            vec_extra;
  logic [MemsPerGroup-1:0][      NeedW-1:0]            vec_need;
  logic [MemsPerGroup-1:0]                             vec_top;
  logic                                                vec_fit;
  // Scores of the blocks for the current choice
  logic [MemsPerGroup-1:0][ExtraLevels-1:0][NeedW-1:0] need_q;
  logic [MemsPerGroup-1:0][ExtraLevels-1:0]            need_top_q;
  logic [     ComCols-1:0]                             vec_com_en;
  logic [     ComCols-1:0][     BlockW-1:0]            vec_com_block;

  function automatic logic [MemsPerGroup-1:0][1:0] vector_extra(input logic [VectorW-1:0] v);
    vector_extra = '0;
    if (v >= VectorW'(1) && v <= VectorW'(4)) vector_extra[v-VectorW'(1)] = 2'd1;
    else if (v >= VectorW'(5) && v <= VectorW'(8)) vector_extra[v-VectorW'(5)] = 2'd2;
    else begin
      case (v)
        VectorW'(9): vector_extra = {2'd0, 2'd0, 2'd1, 2'd1};
        VectorW'(10): vector_extra = {2'd0, 2'd1, 2'd0, 2'd1};
        VectorW'(11): vector_extra = {2'd1, 2'd0, 2'd0, 2'd1};
        VectorW'(12): vector_extra = {2'd0, 2'd1, 2'd1, 2'd0};
        VectorW'(13): vector_extra = {2'd1, 2'd0, 2'd1, 2'd0};
        VectorW'(14): vector_extra = {2'd1, 2'd1, 2'd0, 2'd0};
        default: ;
      endcase
    end
  endfunction

  always_comb begin
    logic [       2:0] extra_sum;
    logic [       2:0] need_sum;
    logic [BlockW-1:0] first_block;
    logic [BlockW-1:0] second_block;
    logic              have_first;
    logic              have_second;
    logic              too_many;
    logic              extra_ok;
    vec_extra = vector_extra(vector_q);
    extra_sum = '0;
    need_sum  = '0;
    extra_ok  = 1'b1;
    for (int unsigned b = 0; b < MemsPerGroup; b++) begin
      extra_sum += 3'(vec_extra[b]);
      if (vec_extra[b] != '0 && !run_q[b]) extra_ok = 1'b0;
      vec_need[b] = run_q[b] ? need_q[b][vec_extra[b]] : '0;
      vec_top[b]  = run_q[b] && need_top_q[b][vec_extra[b]];
      if (vec_need[b] == NeedW'(3)) extra_ok = 1'b0;
      need_sum += 3'(vec_need[b]);
    end
    if (extra_sum > 3'(extra_max)) extra_ok = 1'b0;

    first_block  = '0;
    second_block = '0;
    have_first   = 1'b0;
    have_second  = 1'b0;
    too_many     = 1'b0;
    for (int unsigned b = 0; b < MemsPerGroup; b++) begin
      if (vec_need[b] != '0 && vec_need[b] != NeedW'(3)) begin
        if (!have_first) begin
          first_block = BlockW'(b);
          have_first  = 1'b1;
        end else if (!have_second) begin
          second_block = BlockW'(b);
          have_second  = 1'b1;
        end else too_many = 1'b1;
      end
    end

    vec_fit       = 1'b0;
    vec_com_en    = '0;
    vec_com_block = '0;
    if (!have_first) begin
      vec_fit = 1'b1;
    end else if (!have_second && vec_need[first_block] == NeedW'(2)) begin
      vec_fit       = com_free[0] && com_free[1] && com_ok[first_block] == '1;
      vec_com_en    = 2'b11;
      vec_com_block = {first_block, first_block};
    end else if (!have_second) begin
      vec_com_block = {first_block, first_block};
      if (!vec_top[first_block] && com_free[0] && com_ok[first_block][0]) begin
        vec_fit    = 1'b1;
        vec_com_en = 2'b01;
      end else if (com_free[1] && com_ok[first_block][1]) begin
        vec_fit    = 1'b1;
        vec_com_en = 2'b10;
      end
    end else if (!too_many && vec_need[first_block] == NeedW'(1) &&
                 vec_need[second_block] == NeedW'(1) && com_free == '1) begin
      vec_com_en = 2'b11;
      if (!vec_top[first_block] && com_ok[first_block][0] && com_ok[second_block][1]) begin
        vec_fit       = 1'b1;
        vec_com_block = {second_block, first_block};
      end else if (!vec_top[second_block] && com_ok[second_block][0] &&
                   com_ok[first_block][1]) begin
        vec_fit       = 1'b1;
        vec_com_block = {first_block, second_block};
      end
    end
    vec_fit = vec_fit && extra_ok && choice_ok && (need_sum <= 3'd2);
  end

  // Decision handed to the final sweeps
  logic [MemsPerGroup-1:0][       1:0] sel_extra_q;
  logic [     ComCols-1:0]             sel_com_en_q;
  logic [     ComCols-1:0][BlockW-1:0] sel_com_block_q;

  // CONTROL
  logic                                vector_last;
  logic                                capped;
  logic                                search_done;
  logic                                judge_ok;
  logic                                assign_ok;
  logic                                assign_ok_q;

  always_comb begin
    search_done = search_i.done;
    vector_last = vector_q == VectorW'(Vectors - 1);
    capped      = cycles_q >= CycW'(CapLast);
  end

  always_comb begin
    state_d  = state_q;
    left_d   = left_q;
    found_d  = found_q;
    ok_d     = ok_q;
    capped_d = capped_q;
    judge_ok = assign_ok_q;

    case (state_q)
      AlIdle: ;
      AlWait: begin
        left_d = run_q;
        if (!group_q && all_ready) begin
          for (int unsigned b = 0; b < MemsPerGroup; b++) begin
            if (rsp_i[b].early) left_d[b] = 1'b0;
          end
          state_d = (left_d == '0) ? AlDone : AlLocal;
        end else if (any_early && all_ready) state_d = AlDone;
        else if (all_ready) state_d = (glb_count == '0) ? AlProbe : AlWalk;
      end

      // Local-only analysis: every slot in turn
      AlLocal: state_d = AlLocalWait;
      AlLocalWait: begin
        if (search_done) begin
          found_d[cur_q] = search_i.found;
          left_d[cur_q]  = 1'b0;
          state_d        = (left_d == '0) ? AlDone : AlLocal;
        end
      end

      // Line list: an entry read in one state, then probed in each later block
      AlWalk: begin
        if (run_q[walk_block_q] && search_i.walk_ok) state_d = AlWalkProbe;
        else if (walk_last) state_d = AlWalkEnd;
      end
      AlWalkProbe: begin
        if (probe_block_q[BlockW]) state_d = walk_end_q ? AlWalkEnd : AlWalk;
      end
      AlWalkEnd: state_d = AlChoose;
      AlChoose:  state_d = AlProbe;

      // Each choice: score every block, then try the vectors with a final sweep per block
      AlProbe: begin
        left_d  = run_q;
        state_d = choice_ok ? AlLoad : AlNext;
      end
      AlLoad:  state_d = AlStart;
      AlStart: state_d = AlSearchWait;
      AlSearchWait: begin
        if (search_done) begin
          left_d[cur_q] = 1'b0;
          if (final_q && !search_i.found) state_d = AlJudge;
          else if (left_d != '0) state_d = AlLoad;
          else state_d = final_q ? AlJudge : AlCombine;
        end
      end
      AlCombine: begin
        if (vec_fit) state_d = AlFinal;
        else if (vector_last) state_d = AlNext;
      end
      AlFinal: begin
        left_d  = run_q;
        state_d = AlLoad;
      end
      AlJudge: begin
        if (judge_ok) begin
          ok_d    = 1'b1;
          state_d = AlDone;
        end else if (vector_last) state_d = AlNext;
        else state_d = AlCombine;
      end
      AlNext:  state_d = choice_last ? AlDone : AlProbe;
      default: state_d = AlIdle;
    endcase

    if (state_q != AlIdle && state_q != AlDone && capped) begin
      state_d  = AlDone;
      ok_d     = 1'b0;
      capped_d = 1'b1;
    end
    if (start_i) begin
      state_d  = AlWait;
      found_d  = '0;
      ok_d     = 1'b0;
      capped_d = 1'b0;
    end
    if (clear_i) begin
      state_d  = AlIdle;
      ok_d     = 1'b0;
      capped_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= AlIdle;
      cur_q           <= '0;
      cycles_q        <= '0;
      run_q           <= '0;
      group_q         <= 1'b0;
      final_q         <= 1'b0;
      left_q          <= '0;
      found_q         <= '0;
      ok_q            <= 1'b0;
      capped_q        <= 1'b0;
      line_valid_q    <= '0;
      line_top_q      <= '0;
      walk_block_q    <= '0;
      walk_entry_q    <= '0;
      walk_end_q      <= 1'b0;
      probe_block_q   <= '0;
      probe_valid_q   <= 1'b0;
      probe_top_q     <= 1'b0;
      probe_hits_q    <= '0;
      choice_size_q   <= '0;
      choice_a_q      <= '0;
      choice_b_q      <= '0;
      vector_q        <= '0;
      sel_extra_q     <= '0;
      sel_com_en_q    <= '0;
      sel_com_block_q <= '0;
    end else begin
      state_q  <= state_d;
      cur_q    <= cur_d;
      left_q   <= left_d;
      found_q  <= found_d;
      ok_q     <= ok_d;
      capped_q <= capped_d;
      if (start_i) begin
        cycles_q      <= '0;
        run_q         <= run_i;
        group_q       <= group_i;
        line_valid_q  <= '0;
        line_top_q    <= '0;
        walk_block_q  <= '0;
        walk_entry_q  <= '0;
        walk_end_q    <= 1'b0;
        probe_valid_q <= 1'b0;
        choice_size_q <= '0;
        choice_a_q    <= '0;
        choice_b_q    <= '0;
        vector_q      <= '0;
        sel_extra_q   <= '0;
        sel_com_en_q  <= '0;
      end else if (state_q != AlIdle && state_q != AlDone && !(&cycles_q)) begin
        cycles_q <= cycles_q + CycW'(1);
      end

      // Walk: the entry read here is probed in the later blocks
      if (state_q == AlWalk) begin
        probe_valid_q <= run_q[walk_block_q] && search_i.walk_ok;
        probe_top_q   <= search_i.walk_top;
        probe_hits_q  <= 3'd1;
        probe_block_q <= (BlockW + 1)'(walk_block_q) + (BlockW + 1)'(1);
        walk_end_q    <= walk_last;
        if (walk_entry_q == EntryIdW'(BitmapDepth - 1)) begin
          walk_entry_q <= '0;
          walk_block_q <= walk_block_q + BlockW'(1);
        end else begin
          walk_entry_q <= walk_entry_q + EntryIdW'(1);
        end
      end
      if (state_q == AlWalkProbe && !probe_block_q[BlockW]) begin
        probe_hits_q  <= probe_hits_q + 3'(run_q[probe_block_q[BlockW-1:0]] && search_i.probe_hit);
        probe_top_q   <= probe_top_q || (run_q[probe_block_q[BlockW-1:0]] && search_i.probe_top);
        probe_block_q <= probe_block_q + (BlockW + 1)'(1);
      end
      if (add_line) begin
        for (int unsigned i = 0; i < Lines; i++) begin
          if (line_free_first[i]) begin
            line_valid_q[i] <= 1'b1;
            line_top_q[i]   <= probe_top;
          end
        end
      end

      if (state_q == AlProbe) final_q <= 1'b0;
      if (state_q == AlFinal) final_q <= 1'b1;

      if (state_q == AlCombine) begin
        if (vec_fit) begin
          sel_extra_q     <= vec_extra;
          sel_com_en_q    <= vec_com_en;
          sel_com_block_q <= vec_com_block;
        end
        if (!vec_fit) vector_q <= vector_last ? '0 : vector_q + VectorW'(1);
      end
      if (state_q == AlJudge && state_d == AlCombine) vector_q <= vector_q + VectorW'(1);
      if (state_q == AlJudge && state_d == AlNext) vector_q <= '0;

      if (state_q == AlChoose) begin
        choice_size_q <= choice_first;
        choice_a_q    <= '0;
        choice_b_q    <= LineW'(1);
      end
      if (state_q == AlNext) begin
        case (choice_size_q)
          2'd2: begin
            if ((LineW + 1)'(choice_b_q) + (LineW + 1)'(1) < line_count) begin
              choice_b_q <= choice_b_q + LineW'(1);
            end else if ((LineW + 1)'(choice_a_q) + (LineW + 1)'(2) < line_count) begin
              choice_a_q <= choice_a_q + LineW'(1);
              choice_b_q <= choice_a_q + LineW'(2);
            end else begin
              choice_size_q <= 2'd1;
              choice_a_q    <= '0;
            end
          end
          2'd1: begin
            if ((LineW + 1)'(choice_a_q) + (LineW + 1)'(1) < line_count) begin
              choice_a_q <= choice_a_q + LineW'(1);
            end else begin
              choice_size_q <= 2'd0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Rows need no reset, they are read only while valid
  always_ff @(posedge clk_i) begin
    if (state_q == AlWalk) probe_row_q <= search_i.walk_row;
    for (int unsigned i = 0; i < Lines; i++) begin
      if (add_line && line_free_first[i]) line_row_q[i] <= probe_row_q;
    end
  end

  // Scores are read only for blocks in the run, once every block has one
  always_ff @(posedge clk_i) begin
    if (state_q == AlSearchWait && !final_q && search_done) begin
      need_q[cur_q]     <= search_i.need;
      need_top_q[cur_q] <= search_i.need_top;
    end
  end

  // ASSIGNMENT
  // Built in steps, so no path runs from the choice through every block. Entering the
  // final sweeps, the chosen lines take global rows, a line on global row 0 global row 1,
  // the others lowest free spare first. As each block's final sweep ends, its extra rows
  // take global rows in the same way, two blocks asking for one word line sharing a
  // global row, and the common columns the decision gives it take its columns; a block
  // with two takes its column on common 0 with common 1.
  abr_row_rep_t [GlbRows-1:0] glb_row;
  abr_row_rep_t [GlbRows-1:0] glb_row_q;
  abr_com_rep_t [ComCols-1:0] com_col;
  abr_com_rep_t [ComCols-1:0] com_col_q;

  function automatic logic row_taken(input abr_row_rep_t [GlbRows-1:0] rows,
                                     input logic [LogRowW-1:0] row);
    return (rows[0].en && rows[0].row == row) || (rows[1].en && rows[1].row == row);
  endfunction

  always_comb begin
    logic           [LogRowW-1:0] want_row;
    logic                         want;
    logic                         two;
    logic                         has_com;
    abr_group_col_t [ComCols-1:0] cols;
    two       = sel_com_en_q == 2'b11 && sel_com_block_q[0] == sel_com_block_q[1];
    cols      = search_i.grp_col;
    want_row  = '0;
    want      = 1'b0;
    has_com   = 1'b0;
    assign_ok = assign_ok_q;
    glb_row   = glb_row_q;
    com_col   = com_col_q;

    if (state_q == AlFinal) begin
      assign_ok = 1'b1;
      glb_row   = '0;
      com_col   = '0;

      // A chosen line on global row 0
      for (int unsigned w = 0; w < 2; w++) begin
        want_row = line_row_q[(w==0)?choice_a_q : choice_b_q];
        want     = (choice_size_q > 2'(w)) && line_top_q[(w==0)?choice_a_q : choice_b_q];
        if (want) begin
          if (glb_free[1] && !glb_row[1].en) glb_row[1] = '{en: 1'b1, row: want_row};
          else assign_ok = 1'b0;
        end
      end

      // Other chosen lines
      for (int unsigned w = 0; w < 2; w++) begin
        want_row = line_row_q[(w==0)?choice_a_q : choice_b_q];
        want     = (choice_size_q > 2'(w)) && !line_top_q[(w==0)?choice_a_q : choice_b_q];
        if (want) begin
          if (glb_free[0] && !glb_row[0].en) glb_row[0] = '{en: 1'b1, row: want_row};
          else if (glb_free[1] && !glb_row[1].en) glb_row[1] = '{en: 1'b1, row: want_row};
          else assign_ok = 1'b0;
        end
      end
    end else if (state_q == AlSearchWait && final_q && search_done) begin
      // Extra rows of this block
      for (int unsigned g = 0; g < GlbRows; g++) begin
        want_row = search_i.ext_row[g].row;
        want     = search_i.ext_row[g].en && !row_taken(glb_row, want_row);
        if (want) begin
          if (glb_free[0] && !glb_row[0].en) glb_row[0] = '{en: 1'b1, row: want_row};
          else if (glb_free[1] && !glb_row[1].en) glb_row[1] = '{en: 1'b1, row: want_row};
          else assign_ok = 1'b0;
        end
      end

      // Common columns given to this block
      has_com = 1'b0;
      for (int unsigned c = 0; c < ComCols; c++) begin
        if (sel_com_en_q[c] && sel_com_block_q[c] == cur_q) begin
          has_com          = 1'b1;
          com_col[c].en    = 1'b1;
          com_col[c].block = cur_q;
          if (two) begin
            // The column on common 0 goes to common 1
            com_col[c].bit_pos = (cols[0].top == (c == 1)) ? cols[0].pos : cols[1].pos;
            if (cols[0].top && cols[1].top) assign_ok = 1'b0;
            if (!cols[0].en || !cols[1].en) assign_ok = 1'b0;
          end else begin
            com_col[c].bit_pos = cols[0].pos;
            if (!cols[0].en || cols[1].en || (cols[0].top && c == 0)) assign_ok = 1'b0;
          end
          if (!com_free[c] || !com_ok[cur_q][c]) assign_ok = 1'b0;
        end
      end
      if (cols[0].en && !has_com) assign_ok = 1'b0;
      if (!search_i.found) assign_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_row_q   <= '0;
      com_col_q   <= '0;
      assign_ok_q <= 1'b0;
    end else begin
      glb_row_q   <= glb_row;
      com_col_q   <= com_col;
      assign_ok_q <= assign_ok;
    end
  end

  // COMMANDS
  always_comb begin
    slot_o = cur_q;
    if (state_q == AlWalk) slot_o = walk_block_q;
    if (state_q == AlWalkProbe) slot_o = probe_block_q[BlockW-1:0];

    search_start_o = state_q == AlLocal;
    search_abort_o = (state_d == AlDone && capped_d && !capped_q) || (clear_i && state_q != AlIdle);
    search_cmd_o = '0;
    search_cmd_o.probe_clear = state_q == AlLoad && choice_size_q == 2'd0;
    search_cmd_o.probe_load = state_q == AlLoad && choice_size_q != 2'd0;
    search_cmd_o.probe_add = state_q == AlStart && choice_size_q == 2'd2;
    search_cmd_o.probe_row   = (state_q == AlStart) ? line_row_q[choice_b_q] :
                               (state_q == AlLoad) ? line_row_q[choice_a_q] : probe_row_q;
    search_cmd_o.walk_entry = walk_entry_q;
    search_cmd_o.score = state_q == AlStart && !final_q;
    search_cmd_o.final_run = state_q == AlStart && final_q;
    search_cmd_o.extra = final_q ? sel_extra_q[cur_q] : extra_max;
    search_cmd_o.com         = 2'(sel_com_en_q[0] && sel_com_block_q[0] == cur_q) +
                               2'(sel_com_en_q[1] && sel_com_block_q[1] == cur_q);
    search_cmd_o.com_top = sel_com_en_q[1] && sel_com_block_q[1] == cur_q;

    for (int unsigned b = 0; b < MemsPerGroup; b++) begin
      cmd_o[b] = '0;
      cmd_o[b].load = search_done && cur_q == BlockW'(b) &&
                      ((state_q == AlLocalWait) || (state_q == AlSearchWait && final_q));
      cmd_o[b].done = state_q == AlDone;
      cmd_o[b].ok = !capped_q && (group_q ? ok_q : found_q[b]);
    end
  end

  // OUTPUTS
  assign busy_o    = state_q != AlIdle;
  assign done_o    = state_q == AlDone;
  assign ok_o      = ok_q;
  assign capped_o  = capped_q;
  assign glb_row_o = ok_q ? glb_row_q : '0;
  assign com_col_o = ok_q ? com_col_q : '0;

  // ASSERTIONS
  `ABR_ASSERT(StartWhenIdle_A, start_i |-> state_q == AlIdle || state_q == AlDone)
  // Spare state changes once the lane commits, so the choice is checked when it is made
  `ABR_ASSERT(NoGlobalRowForPartialGroup_A, done_o && ok_q |-> whole || glb_row_o == '0)
  `ABR_ASSERT(NoUsedGlobalRowTaken_A,
              done_o && ok_q |-> ({glb_row_o[1].en, glb_row_o[0].en} & ~glb_free) == '0)
  `ABR_ASSERT(NoUsedCommonTaken_A,
              done_o && ok_q |-> ({com_col_o[1].en, com_col_o[0].en} & ~com_free) == '0)
  `ABR_ASSERT(
      DistinctGlobalRows_A,
      done_o && ok_q && glb_row_o[0].en && glb_row_o[1].en |-> glb_row_o[0].row != glb_row_o[1].row)
  `ABR_ASSERT(WithinDeadline_A, done_o |-> cycles_q <= CycW'(CapCycles))
  `ABR_ASSERT(SearchSlotInRun_A,
              search_start_o || search_cmd_o.score || search_cmd_o.final_run |-> run_q[slot_o])
  `ABR_ASSERT(LocalOnlyWithoutGroupSpares_A, done_o && !group_q |-> !ok_q)

  // A slot is searched only once its merge has drained
  `ABR_ASSERT(
      SearchDrainedSlot_A,
      search_start_o || search_cmd_o.score || search_cmd_o.final_run |-> rsp_i[slot_o].ready)

endmodule
