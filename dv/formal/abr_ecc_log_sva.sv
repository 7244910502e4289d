// ECC log table properties of the proof and their invariants, bound into every simulation.
`include "abr_assert.svh"

module abr_ecc_log_sva
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter int unsigned NumEntries = EccEntries
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             rec_valid_i,
    input logic                                             rec_ready_o,
    input logic                                             spare_valid_i,
    input logic                                             end_i,
    input abr_ecc_status_t                                  status_o,
    input logic                                             rec_valid_q,
    input abr_ecc_rec_t                                     rec_q,
    input logic                                             cmd_valid_q,
    input abr_ecc_op_e                                      cmd_op_q,
    input logic                                             start,
    input logic                                             busy_q,
    input logic            [    GroupW-1:0]                 group_q,
    input abr_ecc_state_e  [NumEntries-1:0]                 state_q,
    input abr_ecc_state_e  [NumEntries-1:0]                 state_d,
    input abr_ecc_slot_t   [NumEntries-1:0]                 slot_q,
    input abr_ecc_slot_t   [NumEntries-1:0]                 slot_d,
    input logic            [NumEntries-1:0][NumEntries-1:0] older
);

  // Entry as the readout shows it, all zero when free
  function automatic abr_ecc_entry_t view(input abr_ecc_state_e state, input abr_ecc_slot_t slot);
    view = '0;
    if (state != EntFree) view = '{state: state, slot: slot};
  endfunction

  function automatic logic same_place(input abr_ecc_entry_t a, input abr_ecc_entry_t b);
    return a.slot.kind == b.slot.kind && a.slot.mem == b.slot.mem &&
        a.slot.addr == b.slot.addr && a.slot.bit_pos == b.slot.bit_pos;
  endfunction

  // The record falls on the location of the entry, or inside it
  function automatic logic covers(input abr_ecc_entry_t e, input abr_ecc_rec_t r);
    logic [LogRowW-1:0] row;
    row    = r.addr[EccAddrW-1:ColW];
    covers = 1'b0;
    unique case (e.slot.kind)
      LocCell:
      covers = !r.uncorr && e.slot.mem == r.mem && e.slot.addr == r.addr &&
          e.slot.bit_pos == r.bit_pos;
      LocWord: covers = r.uncorr && e.slot.mem == r.mem && e.slot.addr == r.addr;
      LocLocalRow: covers = e.slot.mem == r.mem && e.slot.addr[EccAddrW-1:ColW] == row;
      LocGlobalRow:
      covers = e.slot.mem[MemW-1:BlockW] == r.mem[MemW-1:BlockW] &&
          e.slot.addr[EccAddrW-1:ColW] == row;
      LocColumn: covers = !r.uncorr && e.slot.mem == r.mem && e.slot.bit_pos == r.bit_pos;
      LocMemory: covers = e.slot.mem == r.mem;
      default: covers = 1'b0;
    endcase
  endfunction

  // TABLE NOW AND AFTER THE EDGE
  abr_ecc_entry_t [NumEntries-1:0] now;
  abr_ecc_entry_t [NumEntries-1:0] next;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      now[i]  = view(state_q[i], slot_q[i]);
      next[i] = view(state_d[i], slot_d[i]);
    end
  end

  // UNIQUE LOCATIONS
  logic unique_ok;

  always_comb begin
    unique_ok = 1'b1;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (now[i].state != EntFree && now[j].state != EntFree && same_place(now[i], now[j])) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  // RECORD COUNTED ONCE
  // A record handled in a cycle without command, grant, spare or end either
  // changes exactly one entry, which it made or whose count it raised, or
  // changes nothing. Then DROPPED rises at the edge, unless the record fell
  // on an entry whose count is saturated.
  logic alone;
  logic one_count;
  logic no_change;
  logic saturated;
  logic replaced;
  logic absorbed;

  always_comb begin
    int unsigned counted;
    int unsigned changed;
    logic        kept;
    logic        made;
    logic        raised;
    alone = rec_valid_q && !cmd_valid_q && !start && !(spare_valid_i && busy_q) &&
        !(end_i && busy_q);
    counted = 0;
    changed = 0;
    saturated = 1'b0;
    replaced = 1'b0;
    absorbed = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      kept = now[i].state != EntFree && next[i].state != EntFree && same_place(now[i], next[i]);
      made = next[i].state != EntFree && next[i].slot.count == EccCountW'(1) &&
          covers(next[i], rec_q) && (now[i].state == EntFree || !same_place(now[i], next[i]));
      raised = kept && {1'b0, next[i].slot.count} == {1'b0, now[i].slot.count} + 1'b1 &&
          covers(next[i], rec_q);
      if (now[i] != next[i]) changed++;
      if (made || raised) counted++;
      if (made && now[i].state != EntFree) replaced = 1'b1;
      if (raised && now[i].state == EntScrub) absorbed = 1'b1;
      if (kept && now[i] == next[i] && now[i].slot.count == '1 && covers(now[i], rec_q)) begin
        saturated = 1'b1;
      end
    end
    one_count = counted == 1 && changed == 1;
    no_change = counted == 0 && changed == 0;
  end

  logic                       alone_q;
  logic                       one_count_q;
  logic                       no_change_q;
  logic                       saturated_q;
  logic [EccRecordCountW-1:0] dropped_q;
  logic                       dropped_rise;
  logic                       dropped_same;
  logic                       counted_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alone_q     <= 1'b0;
      one_count_q <= 1'b0;
      no_change_q <= 1'b0;
      saturated_q <= 1'b0;
      dropped_q   <= '0;
    end else begin
      alone_q     <= alone;
      one_count_q <= one_count;
      no_change_q <= no_change;
      saturated_q <= saturated;
      dropped_q   <= status_o.dropped;
    end
  end

  assign dropped_rise = status_o.dropped == dropped_q + 1'b1 ||
      (dropped_q == '1 && status_o.dropped == '1);
  assign dropped_same = status_o.dropped == dropped_q;
  assign counted_ok = !alone_q || (no_change_q && dropped_rise) || (one_count_q && dropped_same) ||
      (no_change_q && saturated_q && dropped_same);

  // RECORD TAKEN ONCE
  // Every record taken at the port counts once in TAKEN, after a clear acting
  // before it, and TAKEN saturates.
  logic                       took_q;
  logic                       handled_q;
  logic                       clear_q;
  logic [EccRecordCountW-1:0] taken_q;
  logic [  EccRecordCountW:0] taken_sum;
  logic                       taken_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q    <= 1'b0;
      handled_q <= 1'b0;
      clear_q   <= 1'b0;
      taken_q   <= '0;
    end else begin
      took_q    <= rec_valid_i && rec_ready_o;
      handled_q <= took_q;
      clear_q   <= cmd_valid_q && cmd_op_q == EccCmdClear;
      taken_q   <= status_o.taken;
    end
  end

  assign taken_sum = {1'b0, clear_q ? '0 : taken_q} + handled_q;
  assign taken_ok = status_o.taken == (taken_sum[EccRecordCountW] ? '1 : taken_sum[EccRecordCountW-1:0]);

  // INVARIANTS
  // They hold in every reachable state and make the properties inductive.
  logic legal_ok;
  logic order_ok;
  logic repair_ok;

  always_comb begin
    legal_ok  = 1'b1;
    repair_ok = 1'b1;
    for (int i = 0; i < NumEntries; i++) begin
      unique case (state_q[i])
        EntFree: ;
        EntCount: legal_ok &= slot_q[i].kind inside {LocCell, LocWord} && slot_q[i].count != '1;
        EntConfirmed, EntRepair: legal_ok &= slot_q[i].kind inside {LocCell, LocWord};
        EntScrub: legal_ok &= slot_q[i].kind inside {LocLocalRow, LocGlobalRow, LocColumn};
        EntUnrep: legal_ok &= slot_q[i].kind == LocMemory;
        default: legal_ok = 1'b0;
      endcase
      if (state_q[i] == EntRepair && !(busy_q && slot_q[i].mem[MemW-1:BlockW] == group_q)) begin
        repair_ok = 1'b0;
      end
    end
  end

  // No cell or word entry lies inside a scrub-pending or unrepairable entry
  logic inside_ok;

  always_comb begin
    abr_ecc_rec_t place;
    inside_ok = 1'b1;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = 0; j < NumEntries; j++) begin
        place = '{
            mem: slot_q[j].mem,
            addr: slot_q[j].addr,
            bit_pos: slot_q[j].bit_pos,
            uncorr: slot_q[j].kind == LocWord
        };
        if (state_q[i] inside {EntScrub, EntUnrep} &&
            state_q[j] inside {EntCount, EntConfirmed, EntRepair}) begin
          if (covers(now[i], place)) inside_ok = 1'b0;
        end
      end
    end
  end

  // The touch order is a total order
  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = 0; j < NumEntries; j++) begin
        for (int k = 0; k < NumEntries; k++) begin
          if (older[i][j] && older[j][k] && !older[i][k]) order_ok = 1'b0;
        end
      end
    end
  end

`ifdef ABR_SYNTH
  // Proof form, one clocked expression each
  UniqueLocations :
  assert property (@(posedge clk_i) !rst_ni || unique_ok);
  RecordCountedOnce :
  assert property (@(posedge clk_i) !rst_ni || counted_ok);
  RecordTakenOnce :
  assert property (@(posedge clk_i) !rst_ni || taken_ok);
  EntryLegal :
  assert property (@(posedge clk_i) !rst_ni || legal_ok);
  TouchOrder :
  assert property (@(posedge clk_i) !rst_ni || order_ok);
  RepairInGroup :
  assert property (@(posedge clk_i) !rst_ni || repair_ok);
  TakenStage :
  assert property (@(posedge clk_i) !rst_ni || took_q == rec_valid_q);
  NothingInside :
  assert property (@(posedge clk_i) !rst_ni || inside_ok);

  // A full table drops and replaces, an entry absorbs, a memory goes unrepairable
  logic all_live;
  logic any_unrep;

  always_comb begin
    all_live  = 1'b1;
    any_unrep = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (state_q[i] == EntFree) all_live = 1'b0;
      if (state_q[i] == EntUnrep) any_unrep = 1'b1;
    end
  end

  FullDrop :
  cover property (@(posedge clk_i) rst_ni && all_live && alone && no_change && !saturated);
  Replacement :
  cover property (@(posedge clk_i) rst_ni && alone && replaced && one_count);
  Absorbed :
  cover property (@(posedge clk_i) rst_ni && alone && absorbed && one_count);
  Unrepairable :
  cover property (@(posedge clk_i) rst_ni && any_unrep);
`else
  `ABR_ASSERT(UniqueLocations_A, unique_ok)
  `ABR_ASSERT(RecordCountedOnce_A, counted_ok)
  `ABR_ASSERT(RecordTakenOnce_A, taken_ok)
  `ABR_ASSERT(EntryLegal_A, legal_ok)
  `ABR_ASSERT(TouchOrder_A, order_ok)
  `ABR_ASSERT(RepairInGroup_A, repair_ok)
  `ABR_ASSERT(TakenStage_A, took_q == rec_valid_q)
  `ABR_ASSERT(NothingInside_A, inside_ok)
`endif

endmodule

bind abr_ecc_log abr_ecc_log_sva #(
    .NumEntries(NumEntries)
) u_log_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rec_valid_i  (rec_valid_i),
    .rec_ready_o  (rec_ready_o),
    .spare_valid_i(spare_valid_i),
    .end_i        (end_i),
    .status_o     (status_o),
    .rec_valid_q  (rec_valid_q),
    .rec_q        (rec_q),
    .cmd_valid_q  (cmd_valid_q),
    .cmd_op_q     (cmd_op_q),
    .start        (start),
    .busy_q       (busy_q),
    .group_q      (group_q),
    .state_q      (u_table.state_q),
    .state_d      (u_table.state_d),
    .slot_q       (u_table.slot_q),
    .slot_d       (u_table.slot_d),
    .older        (u_table.older)
);
