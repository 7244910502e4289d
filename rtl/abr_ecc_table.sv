// Fault-location table of the ECC error log, with its lookup and replacement.
`include "abr_assert.svh"

module abr_ecc_table
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter int unsigned NumEntries = EccEntries
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Record and command from the port stage
    input  logic                              rec_valid_i,
    input  logic                              ready_i,
    input  abr_ecc_rec_t                      rec_i,
    input  logic                              log_en_i,
    input  logic           [   EccCountW-1:0] threshold_i,
    input  logic                              cmd_valid_i,
    input  abr_ecc_op_e                       cmd_op_i,
    input  logic           [   EccIndexW-1:0] cmd_index_i,
    input  logic                              cmd_clear_i,
    output logic                              rec_lost_o,
    output logic                              rec_full_o,
    output logic                              rec_confirm_o,
    // Repair
    output logic                              any_confirmed_o,
    output logic                              waiting_o,
    output logic           [      GroupW-1:0] oldest_group_o,
    input  logic                              start_i,
    input  logic                              busy_i,
    input  logic           [      GroupW-1:0] group_i,
    input  logic           [      GroupW-1:0] repair_group_i,
    input  logic                              spare_valid_i,
    // Which spare of its kind does not change what it replaces
    /* verilator lint_off UNUSEDSIGNAL */
    input  abr_rep_rec_t                      spare_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              outcome_i,
    input  logic                              abandon_i,
    input  logic           [MemsPerGroup-1:0] unrep_i,
    // Entries
    output abr_ecc_state_e [  NumEntries-1:0] state_o,
    output abr_ecc_slot_t  [  NumEntries-1:0] slot_o
);

  localparam int unsigned IndexW = (NumEntries > 1) ? $clog2(NumEntries) : 1;
  localparam int unsigned PairW = NumEntries * (NumEntries - 1) / 2;
  localparam int unsigned RowLsb = ColW;

  typedef logic [NumEntries-1:0] entry_mask_t;

  // Lowest set bit of an entry mask
  function automatic logic [IndexW-1:0] lowest(input entry_mask_t mask);
    lowest = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (mask[i]) lowest = IndexW'(i);
    end
  endfunction

  // Bit of the order matrix for entries i < j, set when i was touched before j
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    int unsigned index;
    index = 0;
    for (int unsigned k = 0; k < i; k++) index += NumEntries - 1 - k;
    return index + j - i - 1;
  endfunction

  // Entries in the repair
  function automatic entry_mask_t repair_mask(input abr_ecc_state_e [NumEntries-1:0] states);
    for (int i = 0; i < NumEntries; i++) repair_mask[i] = states[i] == EntRepair;
  endfunction

  // TABLE STATE
  abr_ecc_state_e [NumEntries-1:0]                 state_q;
  abr_ecc_state_e [NumEntries-1:0]                 state_d;
  abr_ecc_slot_t  [NumEntries-1:0]                 slot_q;
  abr_ecc_slot_t  [NumEntries-1:0]                 slot_d;
  logic           [     PairW-1:0]                 order_q;
  logic           [     PairW-1:0]                 order_d;

  // ORDER OF TOUCHES
  logic           [NumEntries-1:0][NumEntries-1:0] older;  // older[i][j]: i touched before j

  for (genvar i = 0; i < NumEntries; i++) begin : g_older_row
    for (genvar j = 0; j < NumEntries; j++) begin : g_older_col
      if (i < j) begin : g_below
        assign older[i][j] = order_q[pair_index(i, j)];
      end else if (i > j) begin : g_above
        assign older[i][j] = !order_q[pair_index(j, i)];
      end else begin : g_self
        assign older[i][j] = 1'b1;
      end
    end
  end

  // Oldest entry of a mask, by touch order
  function automatic entry_mask_t oldest(input entry_mask_t mask,
                                         input logic [NumEntries-1:0][NumEntries-1:0] order);
    for (int i = 0; i < NumEntries; i++) begin
      oldest[i] = mask[i];
      for (int j = 0; j < NumEntries; j++) begin
        if (mask[j] && !order[i][j]) oldest[i] = 1'b0;
      end
    end
  endfunction

  // REPAIR CONTEXT
  // A grant starts the repair in this cycle, so the record and the command
  // that act in it already see the group as under repair.
  entry_mask_t live;
  entry_mask_t confirmed;
  entry_mask_t oldest_confirmed;
  entry_mask_t in_group;
  entry_mask_t in_repair;
  logic        repairing;

  always_comb begin
    oldest_group_o = '0;
    for (int i = 0; i < NumEntries; i++) begin
      live[i]      = state_q[i] != EntFree;
      confirmed[i] = state_q[i] == EntConfirmed;
    end
    oldest_confirmed = oldest(confirmed, older);
    for (int i = 0; i < NumEntries; i++) begin
      if (oldest_confirmed[i]) oldest_group_o |= slot_q[i].mem[MemW-1:BlockW];
    end
    any_confirmed_o = |confirmed;

    repairing       = busy_i || start_i;

    for (int i = 0; i < NumEntries; i++) begin
      in_group[i]  = live[i] && slot_q[i].mem[MemW-1:BlockW] == repair_group_i;
      in_repair[i] = repairing && in_group[i];
    end
  end

  // START AND COMMAND
  abr_ecc_state_e [NumEntries-1:0] state_started;
  abr_ecc_state_e [NumEntries-1:0] state_cmd;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      state_started[i] = (start_i && in_group[i] && confirmed[i]) ? EntRepair : state_q[i];
      state_cmd[i]     = state_started[i];
      if (cmd_clear_i && !in_repair[i]) state_cmd[i] = EntFree;
      if (cmd_valid_i && cmd_index_i == EccIndexW'(i)) begin
        if (cmd_op_i == EccCmdRelease && state_started[i] == EntScrub) state_cmd[i] = EntFree;
        if (cmd_op_i == EccCmdUnblock && state_started[i] == EntUnrep) state_cmd[i] = EntFree;
      end
    end
  end

  // A confirmed entry that this start leaves for a later repair
  always_comb begin
    waiting_o = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (state_started[i] == EntConfirmed) waiting_o = 1'b1;
    end
  end

  // RECORD LOOKUP
  abr_shape_e                  rec_shape;
  logic        [  LogRowW-1:0] rec_row;
  logic                        rec_in_range;
  logic                        rec_drop;
  logic                        rec_full;
  logic                        rec_lost;
  logic                        rec_absorb;
  logic                        rec_hit;
  logic                        rec_alloc;
  logic                        rec_confirm;
  entry_mask_t                 covers;
  entry_mask_t                 hit_mask;
  entry_mask_t                 free;
  entry_mask_t                 replaceable;
  entry_mask_t                 victim;
  logic        [   IndexW-1:0] raise_index;
  logic        [   IndexW-1:0] alloc_index;
  logic        [EccCountW-1:0] raise_count;

  always_comb begin
    rec_shape    = mem_shape(rec_i.mem);
    rec_row      = rec_i.addr[EccAddrW-1:RowLsb];

    rec_in_range = rec_i.mem < MemW'(NumMems);
    if (rec_shape == ShapeDbuf && rec_i.addr[EccAddrW-1:DbufAddrW] != '0) rec_in_range = 1'b0;
    if (rec_shape == ShapeTrk && rec_i.addr[EccAddrW-1:TrkAddrW] != '0) rec_in_range = 1'b0;
    if (!rec_i.uncorr && rec_i.bit_pos >= shape_bits(rec_shape)) rec_in_range = 1'b0;

    for (int i = 0; i < NumEntries; i++) begin
      logic same_mem;
      logic same_group;
      logic same_row;
      same_mem   = slot_q[i].mem == rec_i.mem;
      same_group = slot_q[i].mem[MemW-1:BlockW] == rec_i.mem[MemW-1:BlockW];
      same_row   = slot_q[i].addr[EccAddrW-1:RowLsb] == rec_row;

      covers[i]  = 1'b0;
      if (state_cmd[i] == EntScrub || state_cmd[i] == EntUnrep) begin
        unique case (slot_q[i].kind)
          LocLocalRow:  covers[i] = same_mem && same_row;
          LocGlobalRow: covers[i] = same_group && same_row;
          LocColumn:    covers[i] = same_mem && !rec_i.uncorr && slot_q[i].bit_pos == rec_i.bit_pos;
          LocMemory:    covers[i] = same_mem;
          default:      covers[i] = 1'b0;
        endcase
      end

      hit_mask[i] = (state_cmd[i] == EntCount || state_cmd[i] == EntConfirmed ||
                    state_cmd[i] == EntRepair) && same_mem &&
                   slot_q[i].addr == rec_i.addr &&
                   (rec_i.uncorr ? slot_q[i].kind == LocWord :
                                   slot_q[i].kind == LocCell && slot_q[i].bit_pos == rec_i.bit_pos);

      free[i] = state_cmd[i] == EntFree;
      replaceable[i] = state_cmd[i] == EntCount && !in_repair[i];
    end
    victim = oldest(replaceable, older);

    rec_drop = !ready_i || !log_en_i || !rec_in_range ||
               (repairing && rec_i.mem[MemW-1:BlockW] == repair_group_i);

    rec_absorb = rec_valid_i && !rec_drop && |covers;
    rec_hit = rec_valid_i && !rec_drop && !(|covers) && |hit_mask;
    rec_alloc = rec_valid_i && !rec_drop && !(|covers) && !(|hit_mask) && (|free || |replaceable);
    rec_full     = rec_valid_i && !rec_drop && !(|covers) && !(|hit_mask) &&
                   !(|free) && !(|replaceable);

    rec_lost = (rec_valid_i && rec_drop) || rec_full;

    // An absorbed record and a hit never meet, so one index and one
    // saturating increment serve both.
    raise_index = (|covers) ? lowest(covers) : lowest(hit_mask);
    alloc_index = (|free) ? lowest(free) : lowest(victim);

    raise_count = slot_q[raise_index].count;
    if (raise_count != '1) raise_count = raise_count + 1'b1;

    rec_confirm = (rec_hit && state_cmd[raise_index] == EntCount &&
                   raise_count >= threshold_i) ||
                  (rec_alloc && (rec_i.uncorr || threshold_i <= EccCountW'(1)));
  end

  assign rec_lost_o    = rec_lost;
  assign rec_full_o    = rec_full;
  assign rec_confirm_o = rec_confirm;

  // SPARE COVERAGE
  abr_ecc_slot_t spare_slot;
  entry_mask_t   spare_inside;
  entry_mask_t   spare_taker;

  always_comb begin
    spare_slot      = '0;
    spare_slot.kind = LocColumn;
    spare_slot.mem  = spare_i.target;
    unique case (spare_i.kind)
      RepLocRow: begin
        spare_slot.kind = LocLocalRow;
        spare_slot.addr = {spare_i.addr, ColW'(0)};
      end
      RepLocCol: begin
        spare_slot.bit_pos = spare_i.addr[BitW-1:0];
      end
      RepGlbRow: begin
        spare_slot.kind = LocGlobalRow;
        spare_slot.mem  = {spare_i.target[GroupW-1:0], BlockW'(0)};
        spare_slot.addr = {spare_i.addr, ColW'(0)};
      end
      default: begin
        spare_slot.mem     = {spare_i.target[GroupW-1:0], spare_i.block};
        spare_slot.bit_pos = spare_i.addr[BitW-1:0];
      end
    endcase

    for (int i = 0; i < NumEntries; i++) begin
      logic same_mem;
      logic same_group;
      logic same_row;
      same_mem   = slot_q[i].mem == spare_slot.mem;
      same_group = slot_q[i].mem[MemW-1:BlockW] == spare_slot.mem[MemW-1:BlockW];
      same_row   = slot_q[i].addr[EccAddrW-1:RowLsb] == spare_slot.addr[EccAddrW-1:RowLsb];
      unique case (spare_slot.kind)
        LocLocalRow:
        spare_inside[i] = same_mem && same_row &&
                          (slot_q[i].kind == LocCell || slot_q[i].kind == LocWord ||
                           slot_q[i].kind == LocLocalRow);
        LocGlobalRow:
        spare_inside[i] = same_group && same_row &&
                          (slot_q[i].kind == LocCell || slot_q[i].kind == LocWord ||
                           slot_q[i].kind == LocLocalRow || slot_q[i].kind == LocGlobalRow);
        default:
        spare_inside[i] = same_mem && slot_q[i].bit_pos == spare_slot.bit_pos &&
                          (slot_q[i].kind == LocCell || slot_q[i].kind == LocColumn);
      endcase
      spare_inside[i] = spare_valid_i && busy_i && state_cmd[i] != EntFree && spare_inside[i];
    end
    spare_taker = '0;
    spare_taker[lowest(spare_inside&repair_mask(state_cmd))] =
        |(spare_inside & repair_mask(state_cmd));
  end

  // END OF THE REPAIR
  // Each memory found unrepairable keeps its lowest-indexed entry of the
  // repair, which covers the whole memory, and frees the rest of its entries
  // apart from a global row, which also serves the other blocks.
  entry_mask_t                              end_keep;
  entry_mask_t                              end_free;
  logic        [MemsPerGroup-1:0][MemW-1:0] end_mem;

  always_comb begin
    end_keep = '0;
    end_free = '0;
    for (int b = 0; b < MemsPerGroup; b++) begin
      entry_mask_t of_mem;
      entry_mask_t repair_of_mem;
      end_mem[b] = {group_i, BlockW'(b)};
      for (int i = 0; i < NumEntries; i++) begin
        of_mem[i] = state_cmd[i] != EntFree && slot_q[i].mem == end_mem[b] &&
                    slot_q[i].kind != LocGlobalRow;
        repair_of_mem[i] = of_mem[i] && state_cmd[i] == EntRepair;
      end
      if (outcome_i && unrep_i[b] && |repair_of_mem) begin
        end_keep[lowest(repair_of_mem)] = 1'b1;
        end_free |= of_mem;
      end
    end
    end_free &= ~end_keep;
  end

  // NEXT TABLE
  // The start and the outcome touch only entries of the group under repair,
  // and the record only entries outside it, so neither overrides the other.
  logic              touch;
  logic [IndexW-1:0] touch_index;

  always_comb begin
    state_d     = state_cmd;
    slot_d      = slot_q;
    touch       = 1'b0;
    touch_index = alloc_index;

    // Record
    if (rec_absorb || rec_hit) slot_d[raise_index].count = raise_count;
    if (rec_hit && state_cmd[raise_index] == EntCount) begin
      touch       = 1'b1;
      touch_index = raise_index;
      if (rec_confirm) state_d[raise_index] = EntConfirmed;
    end
    if (rec_alloc) begin
      touch                       = 1'b1;
      state_d[alloc_index]        = rec_confirm ? EntConfirmed : EntCount;
      slot_d[alloc_index].kind    = rec_i.uncorr ? LocWord : LocCell;
      slot_d[alloc_index].count   = EccCountW'(1);
      slot_d[alloc_index].mem     = rec_i.mem;
      slot_d[alloc_index].addr    = rec_i.addr;
      slot_d[alloc_index].bit_pos = rec_i.uncorr ? '0 : rec_i.bit_pos;
    end

    // Spare enabled by the repair
    for (int i = 0; i < NumEntries; i++) begin
      if (spare_taker[i]) begin
        state_d[i] = EntScrub;
        slot_d[i]  = spare_slot;
      end else if (spare_inside[i]) begin
        state_d[i] = EntFree;
      end
    end

    // End of the repair
    for (int i = 0; i < NumEntries; i++) begin
      if (end_keep[i]) begin
        state_d[i] = EntUnrep;
        slot_d[i]  = '{kind: LocMemory, count: '0, mem: slot_q[i].mem, addr: '0, bit_pos: '0};
      end else if (end_free[i] || (outcome_i && state_cmd[i] == EntRepair)) begin
        state_d[i] = EntFree;
      end else if (abandon_i && state_cmd[i] == EntRepair) begin
        state_d[i] = EntConfirmed;
      end
    end
  end

  // The touched entry becomes the most recent
  always_comb begin
    int unsigned pair;
    order_d = order_q;
    pair    = 0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (touch && touch_index == IndexW'(i)) order_d[pair] = 1'b0;
        if (touch && touch_index == IndexW'(j)) order_d[pair] = 1'b1;
        pair++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumEntries{EntFree}};
      order_q <= '0;
    end else begin
      state_q <= state_d;
      order_q <= order_d;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  assign state_o = state_q;
  assign slot_o  = slot_q;

  // ASSERTIONS
`ifndef ABR_SYNTH
  entry_mask_t rec_write;
  entry_mask_t rec_raise;
  entry_mask_t out_write;
  entry_mask_t remade;
  entry_mask_t touch_kept;
  logic        duplicate;

  always_comb begin
    rec_raise = '0;
    if (rec_absorb || rec_hit) rec_raise[raise_index] = 1'b1;
    rec_write = rec_raise;
    if (rec_alloc) rec_write[alloc_index] = 1'b1;
    out_write = spare_taker | spare_inside | end_keep | end_free;
    if (outcome_i || abandon_i) out_write |= repair_mask(state_cmd);
    remade = spare_taker | end_keep;
    if (rec_alloc) remade[alloc_index] = 1'b1;
  end

  // Touch order after this edge. An entry keeps its touch time when it is
  // not touched and keeps its place against every entry not touched.
  logic [NumEntries-1:0][NumEntries-1:0] older_next;

  for (genvar i = 0; i < NumEntries; i++) begin : g_next_row
    for (genvar j = 0; j < NumEntries; j++) begin : g_next_col
      if (i < j) begin : g_below
        assign older_next[i][j] = order_d[pair_index(i, j)];
      end else if (i > j) begin : g_above
        assign older_next[i][j] = !order_d[pair_index(j, i)];
      end else begin : g_self
        assign older_next[i][j] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      touch_kept[i] = !(touch && touch_index == IndexW'(i));
      for (int j = 0; j < NumEntries; j++) begin
        if (!(touch && touch_index == IndexW'(j)) && older_next[i][j] != older[i][j]) begin
          touch_kept[i] = 1'b0;
        end
      end
    end
  end

  // No two live entries name the same location. Locations are stored in one
  // form per kind, so equal fields mean the same location.
  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (live[i] && live[j] && slot_q[i].kind == slot_q[j].kind &&
            slot_q[i].mem == slot_q[j].mem && slot_q[i].addr == slot_q[j].addr &&
            slot_q[i].bit_pos == slot_q[j].bit_pos) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  `ABR_ASSERT(UniqueLocation_A, !duplicate)
  `ABR_ASSERT(OneMatch_A, $onehot0(hit_mask))
  `ABR_ASSERT(RecordOnce_A, rec_valid_i |-> $onehot({rec_lost, rec_absorb, rec_hit, rec_alloc}))
  `ABR_ASSERT(RecordOutsideRepair_A, (rec_write & out_write) == '0)
  `ABR_ASSERT(NoRecordIntoRepair_A, (rec_write & in_repair & ~free) == '0)

  for (genvar i = 0; i < NumEntries; i++) begin : g_entry_assert
    `ABR_ASSERT(CountRises_A, rec_raise[i] |-> slot_d[i].count >= slot_q[i].count)
    `ABR_ASSERT(CountSaturates_A, rec_raise[i] && slot_q[i].count == '1 |-> slot_d[i].count == '1)
    `ABR_ASSERT(KindFitsState_A,
                state_q[i] inside {EntCount, EntConfirmed, EntRepair} |->
                slot_q[i].kind inside {LocCell, LocWord})
    `ABR_ASSERT(
        ScrubKind_A,
        state_q[i] == EntScrub |-> slot_q[i].kind inside {LocLocalRow, LocGlobalRow, LocColumn})
    `ABR_ASSERT(UnrepKind_A, state_q[i] == EntUnrep |-> slot_q[i].kind == LocMemory)
    `ABR_ASSERT(RepairOnlyWhileBusy_A, state_q[i] == EntRepair |-> busy_i)

    // A count moves by one at most and never wraps, unless the entry is made anew
    `ABR_ASSERT(CountNoWrap_A,
                !remade[i] |->
                slot_d[i].count >= slot_q[i].count &&
                slot_d[i].count - slot_q[i].count <= EccCountW'(1))
    `ABR_ASSERT(CountingBelowSaturation_A, state_q[i] == EntCount |-> slot_q[i].count != '1)
    `ABR_ASSERT(RepairFromConfirmed_A,
                state_d[i] == EntRepair |->
                state_q[i] == EntRepair || (start_i && state_q[i] == EntConfirmed))

    // An abandoned repair returns each of its entries to confirmed, unchanged
    `ABR_ASSERT(AbandonConfirms_A,
                abandon_i && state_cmd[i] == EntRepair |->
                state_d[i] == EntConfirmed && slot_d[i] == slot_q[i] && touch_kept[i])
  end

  // Repair hand-off
  `ABR_ASSERT(StartFromConfirmed_A, start_i |-> |(confirmed & in_group))
  `ABR_ASSERT(RepairUntouched_A, touch |-> !in_repair[touch_index] || free[touch_index])
`endif

endmodule
