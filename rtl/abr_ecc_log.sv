// ECC error log and its side of the run-time repair, around the fault-location table.
`include "abr_assert.svh"

module abr_ecc_log
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter int unsigned NumEntries = EccEntries
) (
    input  logic                               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // ECC error log port
    input  logic                               rec_valid_i,
    output logic                               rec_ready_o,
    input  abr_ecc_rec_t                       rec_i,
    input  logic                               ready_i,
    // Register block
    input  abr_ecc_ctrl_t                      ctrl_i,
    input  abr_ecc_cmd_t                       cmd_i,
    input  logic            [   EccIndexW-1:0] entry_sel_i,
    output abr_ecc_entry_t                     entry_o,
    input  logic            [        MemW-1:0] mem_sel_i,
    output logic            [EccMemSpareW-1:0] mem_spares_o,
    output abr_ecc_status_t                    status_o,
    output abr_ecc_event_t                     event_o,
    // Run-time repair owner
    output logic                               rep_req_o,
    output logic            [      GroupW-1:0] rep_group_o,
    input  logic                               rep_gnt_i,
    output logic                               busy_o,
    input  abr_ecc_step_e                      step_i,
    input  logic                               feed_start_i,
    output abr_fail_rec_t                      feed_o,
    output logic                               feed_done_o,
    input  logic                               spare_valid_i,
    // Which spare of its kind does not change what it replaces
    /* verilator lint_off UNUSEDSIGNAL */
    input  abr_rep_rec_t                       spare_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               end_i,
    input  logic                               end_abandon_i,
    input  logic            [MemsPerGroup-1:0] end_unrep_i
);

  localparam int unsigned IndexW = (NumEntries > 1) ? $clog2(NumEntries) : 1;
  localparam int unsigned PtrW = $clog2(NumEntries + 1);
  localparam int unsigned RowLsb = ColW;

  // PORT STAGE
  // The record is registered with the ready output as it was when it was
  // taken, and a command from the register block is registered beside it.
  logic                         ready_q;
  logic                         rec_valid_q;
  logic                         rec_ready_q;
  abr_ecc_rec_t                 rec_q;
  logic                         cmd_valid_q;
  abr_ecc_op_e                  cmd_op_q;
  logic         [EccIndexW-1:0] cmd_index_q;

  assign rec_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      rec_valid_q <= 1'b0;
      rec_ready_q <= 1'b0;
      cmd_valid_q <= 1'b0;
    end else begin
      ready_q     <= 1'b1;
      rec_valid_q <= rec_valid_i && ready_q;
      rec_ready_q <= ready_i;
      cmd_valid_q <= cmd_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q       <= rec_i;
    cmd_op_q    <= cmd_i.op;
    cmd_index_q <= cmd_i.index;
  end

  // REPAIR START
  logic              busy_q;
  logic              busy_d;
  logic [GroupW-1:0] group_q;
  logic [GroupW-1:0] group_d;
  logic              pending_q;
  logic              pending_d;
  logic              held_q;
  logic              held_d;
  logic [GroupW-1:0] oldest_group;
  logic              any_confirmed;
  logic              waiting;
  logic              start;

  always_comb begin
    rep_req_o   = !busy_q && ready_i && any_confirmed &&
                  ((ctrl_i.auto_repair && !held_q) || pending_q);
    rep_group_o = busy_q ? group_q : oldest_group;
    start = rep_gnt_i && rep_req_o;
  end

  // COMMAND
  logic cmd_repair;
  logic cmd_clear;

  always_comb begin
    cmd_repair = cmd_valid_q && cmd_op_q == EccCmdRepair;
    cmd_clear  = cmd_valid_q && cmd_op_q == EccCmdClear;
  end

  // END OF THE REPAIR
  logic end_outcome;
  logic end_abandon;

  assign end_outcome = end_i && busy_q && !end_abandon_i;
  assign end_abandon = end_i && busy_q && end_abandon_i;

  // TABLE
  abr_ecc_state_e [NumEntries-1:0] state;
  abr_ecc_slot_t  [NumEntries-1:0] slot;
  logic                            rec_lost;
  logic                            rec_full;
  logic                            rec_confirm;

  abr_ecc_table #(
      .NumEntries(NumEntries)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid_q),
      .ready_i        (rec_ready_q),
      .rec_i          (rec_q),
      .log_en_i       (ctrl_i.log_en),
      .threshold_i    (ctrl_i.threshold),
      .cmd_valid_i    (cmd_valid_q),
      .cmd_op_i       (cmd_op_q),
      .cmd_index_i    (cmd_index_q),
      .cmd_clear_i    (cmd_clear),
      .rec_lost_o     (rec_lost),
      .rec_full_o     (rec_full),
      .rec_confirm_o  (rec_confirm),
      .any_confirmed_o(any_confirmed),
      .waiting_o      (waiting),
      .oldest_group_o (oldest_group),
      .start_i        (start),
      .busy_i         (busy_q),
      .group_i        (group_q),
      .repair_group_i (rep_group_o),
      .spare_valid_i  (spare_valid_i),
      .spare_i        (spare_i),
      .outcome_i      (end_outcome),
      .abandon_i      (end_abandon),
      .unrep_i        (end_unrep_i),
      .state_o        (state),
      .slot_o         (slot)
  );

  // REPAIR STATE
  always_comb begin
    busy_d    = busy_q;
    group_d   = group_q;
    pending_d = pending_q;
    held_d    = held_q;

    if (start) begin
      busy_d    = 1'b1;
      group_d   = oldest_group;
      pending_d = 1'b0;
    end
    if (cmd_repair) begin
      held_d = 1'b0;
      if (waiting) pending_d = 1'b1;
    end
    if (cmd_clear) begin
      pending_d = 1'b0;
      held_d    = 1'b0;
    end
    if (end_i && busy_q) busy_d = 1'b0;
    if (end_abandon) held_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      group_q   <= '0;
      pending_q <= 1'b0;
      held_q    <= 1'b0;
    end else begin
      busy_q    <= busy_d;
      group_q   <= group_d;
      pending_q <= pending_d;
      held_q    <= held_d;
    end
  end

  // COUNTS
  logic [EccRecordCountW-1:0]                   taken_q;
  logic [EccRecordCountW-1:0]                   dropped_q;
  logic [ EccEventCountW-1:0]                   confirmed_q;
  logic [ EccEventCountW-1:0]                   repairs_q;
  logic [ EccEventCountW-1:0]                   unrep_q;
  logic [   EccEventCountW:0]                   unrep_sum;
  logic [        NumMems-1:0][EccMemSpareW-1:0] spares_q;

  always_comb begin
    unrep_sum = {1'b0, unrep_q};
    for (int b = 0; b < MemsPerGroup; b++) begin
      unrep_sum += (EccEventCountW + 1)'(end_outcome && end_unrep_i[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      dropped_q   <= '0;
      confirmed_q <= '0;
      repairs_q   <= '0;
      unrep_q     <= '0;
    end else begin
      if (cmd_clear) begin
        taken_q     <= EccRecordCountW'(rec_valid_q);
        dropped_q   <= EccRecordCountW'(rec_lost);
        confirmed_q <= EccEventCountW'(rec_confirm);
      end else begin
        if (rec_valid_q && taken_q != '1) taken_q <= taken_q + 1'b1;
        if (rec_lost && dropped_q != '1) dropped_q <= dropped_q + 1'b1;
        if (rec_confirm && confirmed_q != '1) confirmed_q <= confirmed_q + 1'b1;
      end
      if (end_outcome && repairs_q != '1) repairs_q <= repairs_q + 1'b1;
      unrep_q <= unrep_sum[EccEventCountW] ? '1 : unrep_sum[EccEventCountW-1:0];
    end
  end

  // Spares per memory, a global row counting in each block
  logic [NumMems-1:0] serves;

  always_comb begin
    for (int m = 0; m < NumMems; m++) begin
      unique case (spare_i.kind)
        RepLocRow, RepLocCol: serves[m] = spare_i.target == MemW'(m);
        RepGlbRow:            serves[m] = spare_i.target[GroupW-1:0] == m[MemW-1:BlockW];
        default:              serves[m] = {spare_i.target[GroupW-1:0], spare_i.block} == MemW'(m);
      endcase
      serves[m] = serves[m] && spare_valid_i && busy_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spares_q <= '0;
    end else begin
      for (int m = 0; m < NumMems; m++) begin
        if (serves[m] && spares_q[m] != '1) spares_q[m] <= spares_q[m] + 1'b1;
      end
    end
  end

  // LOG RECORDS TO THE LANE
  // Entry i goes out in the (i + 1)th cycle after the lane asks, so every
  // in-repair entry is fed once in index order.
  logic                       feeding_q;
  logic                       feed_done_q;
  logic          [  PtrW-1:0] feed_ptr_q;
  logic          [IndexW-1:0] feed_index;
  logic                       feed_load;
  abr_fail_rec_t              feed_q;
  abr_fail_rec_t              feed_d;
  abr_fail_sum_t              feed_sum;

  always_comb begin
    feed_sum       = '0;
    feed_sum.fail  = 1'b1;
    feed_sum.multi = slot[feed_index].kind == LocWord;
    feed_sum.hi    = slot[feed_index].bit_pos;
    feed_sum.lo    = slot[feed_index].bit_pos;
  end

  always_comb begin
    feed_index   = feed_start_i ? '0 : feed_ptr_q[IndexW-1:0];
    feed_load    = feed_start_i || (feeding_q && feed_ptr_q != PtrW'(NumEntries));

    feed_d       = '0;
    feed_d.valid = feed_load && state[feed_index] == EntRepair;
    feed_d.row   = RowW'(slot[feed_index].addr[EccAddrW-1:RowLsb]);
    feed_d.col   = slot[feed_index].addr[ColW-1:0];
    feed_d.sum   = feed_sum;
    feed_d.mem   = slot[feed_index].mem;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feeding_q   <= 1'b0;
      feed_done_q <= 1'b0;
      feed_ptr_q  <= '0;
      feed_q      <= '0;
    end else begin
      feed_done_q <= feeding_q && !feed_load;
      feed_q      <= feed_d;
      if (feed_start_i) begin
        feeding_q  <= 1'b1;
        feed_ptr_q <= PtrW'(1);
      end else if (feed_load) begin
        feed_ptr_q <= feed_ptr_q + 1'b1;
      end else begin
        feeding_q <= 1'b0;
      end
    end
  end

  assign feed_o      = feed_q;
  assign feed_done_o = feed_done_q;

  // OUTPUTS
  always_comb begin
    entry_o = '0;
    if ({1'b0, entry_sel_i} < (EccIndexW + 1)'(NumEntries) && state[entry_sel_i] != EntFree) begin
      entry_o.state = state[entry_sel_i];
      entry_o.slot  = slot[entry_sel_i];
    end
  end

  assign mem_spares_o = (mem_sel_i < MemW'(NumMems)) ? spares_q[mem_sel_i] : '0;

  always_comb begin
    status_o           = '0;
    status_o.busy      = busy_q;
    status_o.due       = rep_req_o;
    status_o.held      = held_q;
    status_o.pending   = pending_q;
    status_o.step      = busy_q ? step_i : (rep_req_o ? EccStepDue : EccStepIdle);
    status_o.group     = rep_group_o;
    status_o.taken     = taken_q;
    status_o.dropped   = dropped_q;
    status_o.confirmed = confirmed_q;
    status_o.repairs   = repairs_q;
    status_o.unrep     = unrep_q;
  end

  assign event_o.confirmed = rec_confirm;
  assign event_o.full      = rec_full;
  assign event_o.done      = end_outcome;
  assign event_o.unrep     = end_outcome && |end_unrep_i;
  assign event_o.abandoned = end_abandon;
  assign busy_o            = busy_q;

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic spare_seen_q;
  logic fed_q;
  logic repair_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_seen_q <= 1'b0;
      fed_q        <= 1'b0;
    end else if (start) begin
      spare_seen_q <= 1'b0;
      fed_q        <= 1'b0;
    end else begin
      if (spare_valid_i && busy_q) spare_seen_q <= 1'b1;
      if (feed_start_i) fed_q <= 1'b1;
    end
  end

  always_comb begin
    repair_entry = 1'b0;
    for (int i = 0; i < NumEntries; i++) begin
      if (state[i] == EntRepair) repair_entry = 1'b1;
    end
  end

  // Repair hand-off
  `ABR_ASSERT(GrantOnRequest_A, rep_gnt_i |-> rep_req_o)
  `ABR_ASSERT(RequestIdle_A, rep_req_o |-> !busy_q && ready_i)
  `ABR_ASSERT(RepairHasEntry_A, busy_q && !end_i |-> repair_entry || spare_seen_q)
  `ABR_ASSERT(FeedWhileBusy_A, feed_start_i |-> busy_q && !feeding_q)
  `ABR_ASSERT(FedFromRepair_A, feed_o.valid |-> busy_q)
  `ABR_ASSERT(SpareWhileBusy_A, spare_valid_i |-> busy_q && !end_i)
  `ABR_ASSERT(EndWhileBusy_A, end_i |-> busy_q)
  `ABR_ASSERT(AbandonWithoutSpare_A,
              end_i && end_abandon_i |-> !spare_seen_q && !spare_valid_i && end_unrep_i == '0)
  `ABR_ASSERT(FeedOnce_A, feed_start_i |-> !fed_q)
  `ABR_ASSERT(BusyFromGrant_A, start |=> busy_o)
  `ABR_ASSERT(IdleAfterEnd_A, end_i |=> !busy_o)
  `ABR_ASSERT(
      SpareInGroup_A,
      spare_valid_i && (spare_i.kind == RepLocRow || spare_i.kind == RepLocCol) |-> spare_i.target[MemW-1:BlockW] == group_q)

  // ECC log port
  `ABR_ASSERT(ReadyStaysHigh_A, rec_ready_o |=> rec_ready_o)
  `ABR_ASSERT(TakenOnlyWhenReady_A, rec_valid_i && !rec_ready_o |=> !rec_valid_q)
  `ABR_ASSERT(TakenCounted_A, rec_valid_q && !cmd_clear && taken_q != '1 |=> taken_q == $past
                              (taken_q) + 1'b1)
`endif

endmodule
