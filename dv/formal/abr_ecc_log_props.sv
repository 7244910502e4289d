// Proof harness of the ECC log table: records counted once, locations unique.
module abr_ecc_log_props
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter int unsigned NumEntries = 4
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             rec_valid_i,
    input abr_ecc_rec_t                     rec_i,
    input logic                             ready_i,
    input abr_ecc_ctrl_t                    ctrl_i,
    input abr_ecc_cmd_t                     cmd_i,
    input logic          [        MemW-1:0] mem_sel_i,
    input logic                             rep_gnt_i,
    input abr_ecc_step_e                    step_i,
    input logic                             feed_start_i,
    input logic                             spare_valid_i,
    input abr_rep_rec_t                     spare_i,
    input logic                             end_i,
    input logic                             end_abandon_i,
    input logic          [MemsPerGroup-1:0] end_unrep_i
);

  // UNIT COPIES
  // The unit shows one entry at a time, so one copy per entry shows the whole
  // table. The copies share every input but the entry select.
  abr_ecc_entry_t  [NumEntries-1:0] entry;
  logic            [NumEntries-1:0] rec_ready;
  abr_ecc_status_t [NumEntries-1:0] status;
  logic            [NumEntries-1:0] rep_req;
  logic            [NumEntries-1:0] busy;

  for (genvar i = 0; i < NumEntries; i++) begin : g_copy
    /* verilator lint_off PINCONNECTEMPTY */
    abr_ecc_log #(
        .NumEntries(NumEntries)
    ) u_dut (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rec_valid_i  (rec_valid_i),
        .rec_ready_o  (rec_ready[i]),
        .rec_i        (rec_i),
        .ready_i      (ready_i),
        .ctrl_i       (ctrl_i),
        .cmd_i        (cmd_i),
        .entry_sel_i  (EccIndexW'(i)),
        .entry_o      (entry[i]),
        .mem_sel_i    (mem_sel_i),
        .mem_spares_o (),
        .status_o     (status[i]),
        .event_o      (),
        .rep_req_o    (rep_req[i]),
        .rep_group_o  (),
        .rep_gnt_i    (rep_gnt_i),
        .busy_o       (busy[i]),
        .step_i       (step_i),
        .feed_start_i (feed_start_i),
        .feed_o       (),
        .feed_done_o  (),
        .spare_valid_i(spare_valid_i),
        .spare_i      (spare_i),
        .end_i        (end_i),
        .end_abandon_i(end_abandon_i),
        .end_unrep_i  (end_unrep_i)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ENVIRONMENT
  // The owner grants only a requested repair, and sends spares of the group
  // under repair and the end only while it is busy. It abandons only a repair
  // that has sent no spare. Software writes a threshold of 1 to 15 and
  // commands an existing entry.
  //
  // Records and spares take their fields from a few values, so that they meet
  // on cells, words, rows and columns within the depth of the proof: memories
  // 0 and 1 (tag group 0), 4 (group 1), 33 (a data buffer) and 48 (out of
  // range); word addresses 0, 1 and 4 (two column selects of row 0, and row 1)
  // and 0x200 (out of range for the data buffer); bits 0, 1 and 100 (out of
  // range for a tag bank).
  logic                    started_q = 1'b0;
  logic                    spared_q;
  logic                    spare_ok;
  logic       [GroupW-1:0] group;
  abr_shape_e              shape;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spared_q <= 1'b0;
    else if (end_i) spared_q <= 1'b0;
    else if (spare_valid_i) spared_q <= 1'b1;
  end

  assign group = status[0].group;

  logic rec_small;
  logic spare_small;

  assign rec_small = (rec_i.mem inside {6'd0, 6'd1, 6'd4, 6'd33, 6'd48}) &&
      (rec_i.addr inside {11'h000, 11'h001, 11'h004, 11'h200}) &&
      (rec_i.bit_pos inside {8'd0, 8'd1, 8'd100});
  assign spare_small = spare_i.kind inside {RepLocRow, RepGlbRow} ? spare_i.addr <= 9'd1 :
      spare_i.addr inside {9'd0, 9'd1, 9'd100};

  always_comb begin
    shape = mem_shape(spare_i.target);
    unique case (spare_i.kind)
      RepLocRow:
      spare_ok = spare_i.target < MemW'(NumMems) && spare_i.target[MemW-1:2] == group &&
          RowW'(spare_i.addr) < shape_rows(shape);
      RepLocCol:
      spare_ok = spare_i.target < MemW'(NumMems) && spare_i.target[MemW-1:2] == group &&
          BitW'(spare_i.addr) < shape_bits(shape) && spare_i.addr < LogRowW'(MaxLogBits);
      RepGlbRow: spare_ok = spare_i.target == MemW'(group) && group < GroupW'(NumTagGroups);
      default:
      spare_ok = spare_i.target == MemW'(group) && group < GroupW'(NumTagGroups) &&
          spare_i.addr < LogRowW'(TagBits);
    endcase
  end

  InitialReset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  GrantRequested :
  assume property (@(posedge clk_i) !rep_gnt_i || rep_req[0]);
  OutcomeBusy :
  assume property (@(posedge clk_i) !(spare_valid_i || end_i || feed_start_i) || busy[0]);
  SpareOfGroup :
  assume property (@(posedge clk_i) !spare_valid_i || spare_ok);
  AbandonUnspared :
  assume property (@(posedge clk_i) !(end_i && end_abandon_i && (spared_q || spare_valid_i)));
  RecordsSmall :
  assume property (@(posedge clk_i) rec_small);
  SparesSmall :
  assume property (@(posedge clk_i) spare_small);
  ThresholdLegal :
  assume property (@(posedge clk_i) ctrl_i.threshold != '0);
  IndexLegal :
  assume property (@(posedge clk_i) !cmd_i.valid || cmd_i.index < EccIndexW'(NumEntries));

  // RECORD PIPELINE
  // A record taken at an edge is handled in the next cycle and shows at the
  // edge after. The table of the cycle before that edge is kept beside it.
  logic                                 took_q;
  abr_ecc_rec_t                         took_rec_q;
  abr_ecc_cmd_t                         cmd_q;
  logic                                 handled_q;
  logic                                 alone_q;
  logic                                 clear_q;
  abr_ecc_rec_t                         handled_rec_q;
  abr_ecc_entry_t [     NumEntries-1:0] table_q;
  logic           [EccRecordCountW-1:0] taken_q;
  logic           [EccRecordCountW-1:0] dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q        <= 1'b0;
      took_rec_q    <= '0;
      cmd_q         <= '0;
      handled_q     <= 1'b0;
      alone_q       <= 1'b0;
      clear_q       <= 1'b0;
      handled_rec_q <= '0;
      table_q       <= '0;
      taken_q       <= '0;
      dropped_q     <= '0;
    end else begin
      took_q        <= rec_valid_i && rec_ready[0];
      took_rec_q    <= rec_i;
      cmd_q         <= cmd_i;
      handled_q     <= took_q;
      alone_q       <= took_q && !cmd_q.valid && !rep_gnt_i && !spare_valid_i && !end_i;
      clear_q       <= cmd_q.valid && cmd_q.op == EccCmdClear;
      handled_rec_q <= took_rec_q;
      table_q       <= entry;
      taken_q       <= status[0].taken;
      dropped_q     <= status[0].dropped;
    end
  end

  // CHECKS
  function automatic logic same_place(input abr_ecc_entry_t a, input abr_ecc_entry_t b);
    return a.slot.kind == b.slot.kind && a.slot.mem == b.slot.mem &&
        a.slot.addr == b.slot.addr && a.slot.bit_pos == b.slot.bit_pos;
  endfunction

  // The record falls on the location of the entry, or inside it
  function automatic logic covers(input abr_ecc_entry_t e, input abr_ecc_rec_t r);
    logic [LogRowW-1:0] row;
    row = r.addr[EccAddrW-1:2];
    unique case (e.slot.kind)
      LocCell:
      return !r.uncorr && e.slot.mem == r.mem && e.slot.addr == r.addr &&
          e.slot.bit_pos == r.bit_pos;
      LocWord: return r.uncorr && e.slot.mem == r.mem && e.slot.addr == r.addr;
      LocLocalRow: return e.slot.mem == r.mem && e.slot.addr[EccAddrW-1:2] == row;
      LocGlobalRow:
      return e.slot.mem[MemW-1:2] == r.mem[MemW-1:2] && e.slot.addr[EccAddrW-1:2] == row;
      LocColumn: return !r.uncorr && e.slot.mem == r.mem && e.slot.bit_pos == r.bit_pos;
      default: return e.slot.mem == r.mem;
    endcase
  endfunction

  logic unique_ok;
  logic counted_ok;
  logic taken_ok;
  logic copies_ok;
  int   counted;
  int   changed;
  logic saturated;
  logic replaced;
  logic dropped_rise;
  logic dropped_same;

  always_comb begin
    unique_ok = 1'b1;
    for (int i = 0; i < NumEntries; i++) begin
      for (int j = i + 1; j < NumEntries; j++) begin
        if (entry[i].state != EntFree && entry[j].state != EntFree && same_place(
                entry[i], entry[j]
            ))
          unique_ok = 1'b0;
      end
    end
  end

  always_comb begin
    logic kept;
    logic made;
    logic raised;
    counted   = 0;
    changed   = 0;
    saturated = 1'b0;
    replaced  = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      kept = table_q[i].state != EntFree && same_place(table_q[i], entry[i]);
      made = entry[i].state != EntFree && entry[i].slot.count == EccCountW'(1) &&
          covers(entry[i], handled_rec_q) &&
          (table_q[i].state == EntFree || !same_place(table_q[i], entry[i]));
      raised = kept && entry[i].slot.count == table_q[i].slot.count + EccCountW'(1) &&
          covers(entry[i], handled_rec_q);
      if (table_q[i] != entry[i]) changed = changed + 1;
      if (made || raised) counted = counted + 1;
      if (made && table_q[i].state != EntFree) replaced = 1'b1;
      if (kept && table_q[i] == entry[i] && table_q[i].slot.count == '1 && covers(
              table_q[i], handled_rec_q
          ))
        saturated = 1'b1;
    end
    // A drop cannot show in a saturated count
    dropped_rise = status[0].dropped == dropped_q + EccRecordCountW'(1) ||
        (dropped_q == '1 && status[0].dropped == '1);
    dropped_same = status[0].dropped == dropped_q;
    counted_ok = !alone_q ||
        (dropped_rise && counted == 0 && changed == 0) ||
        (dropped_same && counted == 1 && changed == 1) ||
        (dropped_same && counted == 0 && changed == 0 && saturated);
  end

  // Every taken record counts once in TAKEN, after a clear acting before it
  assign taken_ok = status[0].taken ==
      (clear_q ? EccRecordCountW'(0) : taken_q) + EccRecordCountW'(handled_q);

  always_comb begin
    copies_ok = 1'b1;
    for (int i = 1; i < NumEntries; i++) begin
      if (status[i] != status[0] || rec_ready[i] != rec_ready[0] || rep_req[i] != rep_req[0] ||
          busy[i] != busy[0])
        copies_ok = 1'b0;
    end
  end

  // PROPERTIES
  // The copies are checked apart from the table, since each check is cheaper
  // to take deeper alone.
`ifdef ABR_ECC_LOG_COPIES
  CopiesAgree :
  assert property (@(posedge clk_i) !rst_ni || copies_ok);
`else
  UniqueLocations :
  assert property (@(posedge clk_i) !rst_ni || unique_ok);
  RecordCountedOnce :
  assert property (@(posedge clk_i) !rst_ni || counted_ok);
  RecordTakenOnce :
  assert property (@(posedge clk_i) !rst_ni || taken_ok);
`endif

  // COVER
  // A full table drops and replaces, an entry absorbs, a memory goes unrepairable
  logic all_live;
  logic any_scrub_rise;
  logic any_unrep;

  always_comb begin
    all_live       = 1'b1;
    any_scrub_rise = 1'b0;
    any_unrep      = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (entry[i].state == EntFree) all_live = 1'b0;
      if (entry[i].state == EntUnrep) any_unrep = 1'b1;
      if (alone_q && entry[i].state == EntScrub && table_q[i].state == EntScrub &&
          entry[i].slot.count != table_q[i].slot.count)
        any_scrub_rise = 1'b1;
    end
  end

  FullDrop :
  cover property (@(posedge clk_i) rst_ni && all_live && alone_q && dropped_rise);
  Replacement :
  cover property (@(posedge clk_i) rst_ni && alone_q && replaced && counted_ok);
  Absorbed :
  cover property (@(posedge clk_i) rst_ni && any_scrub_rise);
  Unrepairable :
  cover property (@(posedge clk_i) rst_ni && any_unrep);

endmodule
