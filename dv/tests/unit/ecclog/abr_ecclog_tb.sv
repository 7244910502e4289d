// Unit testbench of the ECC error log table against the C model of the log.
`include "abr_verdict.svh"

module abr_ecclog_tb;
  timeunit 1ns; timeprecision 1ps;
  import abr_pkg::*;
  import abr_ecc_pkg::*;

  localparam int unsigned Entries = EccEntries;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned RandomRecords = 40000;

  // C MODEL
  import "DPI-C" function void abr_ecclog_reset(input int entries);
  import "DPI-C" function void abr_ecclog_ctrl(
    input int log_en,
    input int auto_en,
    input int threshold
  );
  import "DPI-C" function void abr_ecclog_edge(
    input int start,
    input int cmd_valid,
    input int cmd,
    input int cmd_index,
    input int rec_valid,
    input int rec_ready,
    input int mem,
    input int addr,
    input int bit_pos,
    input int uncorr,
    input int spare_valid,
    input int spare_kind,
    input int spare_target,
    input int spare_block,
    input int spare_addr,
    input int end_valid,
    input int end_abandon,
    input int end_unrep
  );
  import "DPI-C" function int abr_ecclog_due(input int ready);
  import "DPI-C" function int abr_ecclog_group();
  import "DPI-C" function int abr_ecclog_busy();
  import "DPI-C" function int abr_ecclog_held();
  import "DPI-C" function int abr_ecclog_pending();
  import "DPI-C" function int abr_ecclog_events();
  import "DPI-C" function int abr_ecclog_outcome();
  import "DPI-C" function int abr_ecclog_outcome_entry();
  import "DPI-C" function void abr_ecclog_entry(
    input  int index,
    output int state,
    output int kind,
    output int count,
    output int mem,
    output int addr,
    output int bit_pos
  );
  import "DPI-C" function void abr_ecclog_counts(
    output int taken,
    output int dropped,
    output int confirmed,
    output int repairs,
    output int unrep
  );
  import "DPI-C" function int abr_ecclog_spares(input int mem);

  // Record outcomes of the model
  localparam int RecNone = 0;
  localparam int RecNotReady = 1;
  localparam int RecDisabled = 2;
  localparam int RecRange = 3;
  localparam int RecInRepair = 4;
  localparam int RecAbsorbed = 5;
  localparam int RecHit = 6;
  localparam int RecNew = 7;
  localparam int RecReplaced = 8;
  localparam int RecFull = 9;
  localparam int NumOutcomes = 10;

  // CLOCK AND RESET
  // The reset falls after time zero so that it is seen as an edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic                               rec_valid = 1'b0;
  logic                               rec_ready;
  abr_ecc_rec_t                       rec = '0;
  logic                               ready_top = 1'b1;
  abr_ecc_ctrl_t                      ctrl;
  abr_ecc_cmd_t                       cmd = '0;
  logic            [   EccIndexW-1:0] entry_sel = '0;
  abr_ecc_entry_t                     entry;
  logic            [        MemW-1:0] mem_sel = '0;
  logic            [EccMemSpareW-1:0] mem_spares;
  abr_ecc_status_t                    status;
  abr_ecc_event_t                     events;
  logic                               rep_req;
  logic            [      GroupW-1:0] rep_group;
  logic                               rep_gnt = 1'b0;
  logic                               busy;
  abr_ecc_step_e                      step = EccStepIdle;
  logic                               feed_start = 1'b0;
  abr_fail_rec_t                      feed;
  logic                               feed_done;
  logic                               spare_valid = 1'b0;
  abr_rep_rec_t                       spare = '0;
  logic                               end_valid = 1'b0;
  logic                               end_abandon = 1'b0;
  logic            [MemsPerGroup-1:0] end_unrep = '0;

  abr_ecc_log #(
      .NumEntries(Entries)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rec_valid_i  (rec_valid),
      .rec_ready_o  (rec_ready),
      .rec_i        (rec),
      .ready_i      (ready_top),
      .ctrl_i       (ctrl),
      .cmd_i        (cmd),
      .entry_sel_i  (entry_sel),
      .entry_o      (entry),
      .mem_sel_i    (mem_sel),
      .mem_spares_o (mem_spares),
      .status_o     (status),
      .event_o      (events),
      .rep_req_o    (rep_req),
      .rep_group_o  (rep_group),
      .rep_gnt_i    (rep_gnt),
      .busy_o       (busy),
      .step_i       (step),
      .feed_start_i (feed_start),
      .feed_o       (feed),
      .feed_done_o  (feed_done),
      .spare_valid_i(spare_valid),
      .spare_i      (spare),
      .end_i        (end_valid),
      .end_abandon_i(end_abandon),
      .end_unrep_i  (end_unrep)
  );

  initial begin
    ctrl             = '0;
    ctrl.log_en      = 1'b1;
    ctrl.threshold   = 4'd2;
    ctrl.auto_repair = 1'b0;
  end

  // CHECKS
  // Scenario checks on the model and the bench's own rules call fail() alone,
  // so they fail a test but are not counted as checks of the design. The
  // model comparison of every cycle counts apart from the test's own checks.
  string       test_name = "";
  string       first_error = "";
  int          errors = 0;
  longint      checks = 0;
  longint      monitor_checks = 0;
  int unsigned cycle = 0;

  `ABR_FAIL_AT_CYCLE
  `ABR_CHECK
  `ABR_MONITOR_CHECK
  `ABR_ABORT

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) abort("cycle watchdog expired");
  end

  // MODEL VIEW
  typedef struct {
    int state;
    int kind;
    int count;
    int mem;
    int addr;
    int bit_pos;
  } model_entry_t;

  function automatic model_entry_t model_entry(input int index);
    model_entry_t e;
    abr_ecclog_entry(index, e.state, e.kind, e.count, e.mem, e.addr, e.bit_pos);
    return e;
  endfunction

  function automatic abr_ecc_entry_t expected_entry(input int index);
    model_entry_t   e = model_entry(index);
    abr_ecc_entry_t want = '0;
    want.state        = abr_ecc_state_e'(e.state);
    want.slot.kind    = abr_ecc_kind_e'(e.kind);
    want.slot.count   = EccCountW'(e.count);
    want.slot.mem     = MemW'(e.mem);
    want.slot.addr    = EccAddrW'(e.addr);
    want.slot.bit_pos = BitW'(e.bit_pos);
    return want;
  endfunction

  function automatic string entry_text(input abr_ecc_entry_t e);
    return $sformatf(
        "state %0d kind %0d count %0d mem %0d addr 0x%03x bit %0d",
        e.state,
        e.slot.kind,
        e.slot.count,
        e.slot.mem,
        e.slot.addr,
        e.slot.bit_pos
    );
  endfunction

  // Entry of the model in a state, lowest first, or -1
  function automatic int find_state(input int state, input int from = 0);
    for (int i = from; i < int'(Entries); i++) if (model_entry(i).state == state) return i;
    return -1;
  endfunction

  function automatic int count_state(input int state);
    int n = 0;
    for (int i = 0; i < int'(Entries); i++) if (model_entry(i).state == state) n++;
    return n;
  endfunction

  // MODEL CHECK
  // Inputs change 1 ns after a rising edge, so every output is checked at the
  // falling edge. The entry and spare readouts are swept in that half cycle.
  // The edge that follows is then applied to the model, whose causes are the
  // event outputs of this cycle.
  abr_ecc_entry_t seen[Entries];
  abr_ecc_entry_t seen_prev[Entries];
  logic [EccMemSpareW-1:0] seen_spares[NumMems];
  logic released_q = 1'b0;
  logic taken_q = 1'b0;
  abr_ecc_rec_t taken_rec_q = '0;
  logic taken_ready_q = 1'b0;
  abr_ecc_cmd_t cmd_q = '0;
  int feed_at = -1;  // cycles since feed_start, or -1
  int outcomes[NumOutcomes];
  int confirmations = 0;
  int event_counts[5] = '{0, 0, 0, 0, 0};
  int records_taken = 0;
  int unsigned ready_low_cycles = 0;
  bit model_ready = 1'b0;
  int last_outcome = RecNone;
  int last_outcome_entry = -1;
  int prev_dropped = 0;
  bit record_alone = 1'b0;
  bit record_alone_q = 1'b0;
  abr_ecc_rec_t alone_rec;
  abr_ecc_rec_t alone_rec_q;

  // ecc_ready_o rises at the first edge after the reset release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_q <= 1'b0;
    else released_q <= 1'b1;
  end

  task automatic check_table();
    for (int i = 0; i < int'(Entries); i++) begin
      abr_ecc_entry_t want = expected_entry(i);
      monitor_check(seen[i] === want, $sformatf(
                    "entry %0d reads %s, expected %s", i, entry_text(seen[i]), entry_text(want)));
    end
    for (int m = 0; m < int'(NumMems); m++) begin
      monitor_check(seen_spares[m] === EccMemSpareW'(abr_ecclog_spares(m)), $sformatf(
                    "memory %0d spares %0d, expected %0d", m, seen_spares[m], abr_ecclog_spares(m)
                    ));
    end
  endtask

  function automatic string status_text(input abr_ecc_status_t st);
    return $sformatf(
        "busy %b due %b held %b pending %b step %0d group %0d counts %0d %0d %0d %0d %0d",
        st.busy,
        st.due,
        st.held,
        st.pending,
        st.step,
        st.group,
        st.taken,
        st.dropped,
        st.confirmed,
        st.repairs,
        st.unrep
    );
  endfunction

  task automatic check_status();
    int              taken;
    int              dropped;
    int              confirmed;
    int              repairs;
    int              unrep;
    bit              due = abr_ecclog_due(int'(ready_top)) != 0;
    bit              model_busy = abr_ecclog_busy() != 0;
    abr_ecc_status_t want = '0;
    abr_ecclog_counts(taken, dropped, confirmed, repairs, unrep);
    want.busy      = model_busy;
    want.due       = due;
    want.held      = abr_ecclog_held() != 0;
    want.pending   = abr_ecclog_pending() != 0;
    want.step      = model_busy ? step : (due ? EccStepDue : EccStepIdle);
    want.group     = GroupW'(abr_ecclog_group());
    want.taken     = EccRecordCountW'(taken);
    want.dropped   = EccRecordCountW'(dropped);
    want.confirmed = EccEventCountW'(confirmed);
    want.repairs   = EccEventCountW'(repairs);
    want.unrep     = EccEventCountW'(unrep);
    monitor_check(status === want, $sformatf(
                  "status %s, expected %s", status_text(status), status_text(want)));
    monitor_check(busy === want.busy, $sformatf("busy_o %b, expected %b", busy, want.busy));
    monitor_check(rep_req === due, $sformatf("rep_req_o %b, expected %b", rep_req, due));
    if (due) begin
      monitor_check(rep_group === want.group, $sformatf(
                    "rep_group_o %0d, expected %0d", rep_group, want.group));
    end
  endtask

  // Entry i of the table streams in cycle feed_start + 1 + i, then the done flag
  task automatic check_feed();
    abr_fail_rec_t want = '0;
    bit            want_done = feed_at == int'(Entries) + 1;
    if (feed_at >= 1 && feed_at <= int'(Entries)) begin
      model_entry_t e = model_entry(feed_at - 1);
      if (e.state == 3) begin
        abr_fail_sum_t bits = '0;
        bits.fail = 1'b1;
        if (e.kind == 1) begin
          bits.multi = 1'b1;
        end else begin
          bits.lo = BitW'(e.bit_pos);
          bits.hi = BitW'(e.bit_pos);
        end
        want = '{
            valid: 1'b1,
            report: 1'b0,
            test: 1'b0,
            mem: MemW'(e.mem),
            row: RowW'(e.addr >> 2),
            col: ColW'(e.addr & 3),
            sum: bits
        };
      end
    end
    monitor_check(feed.valid === want.valid && (!want.valid || feed === want), $sformatf(
                  "feed record 0x%0x, expected 0x%0x (feed cycle %0d)", feed, want, feed_at));
    monitor_check(feed_done === want_done, $sformatf(
                  "feed_done_o %b, expected %b", feed_done, want_done));
  endtask

  task automatic check_events();
    int             ev = abr_ecclog_events();
    abr_ecc_event_t want;
    want.confirmed = ev[0];
    want.full      = ev[1];
    want.done      = ev[2];
    want.unrep     = ev[3];
    want.abandoned = ev[4];
    monitor_check(events === want, $sformatf("event_o %05b, expected %05b", events, want));
  endtask

  // Apply the coming edge to the model
  task automatic model_edge();
    bit record_now = taken_q;
    bit other_now = rep_gnt || cmd_q.valid || spare_valid || end_valid;
    int before_busy = abr_ecclog_busy();
    if (rep_gnt && !abr_ecclog_due(int'(ready_top))) fail("the bench granted a repair not due");
    if ((spare_valid || end_valid) && !before_busy) fail("the bench sent an outcome while idle");
    abr_ecclog_edge(int'(rep_gnt), int'(cmd_q.valid), int'(cmd_q.op), int'(cmd_q.index),
                    int'(taken_q), int'(taken_ready_q), int'(taken_rec_q.mem),
                    int'(taken_rec_q.addr), int'(taken_rec_q.bit_pos), int'(taken_rec_q.uncorr),
                    int'(spare_valid), int'(spare.kind), int'(spare.target), int'(spare.block),
                    int'(spare.addr), int'(end_valid), int'(end_abandon), int'(end_unrep));
    if (record_now) begin
      last_outcome       = abr_ecclog_outcome();
      last_outcome_entry = abr_ecclog_outcome_entry();
      outcomes[last_outcome]++;
    end
    for (int e = 0; e < 5; e++) if (abr_ecclog_events() & (1 << e)) event_counts[e]++;
    if (abr_ecclog_events() & 1) confirmations++;
    record_alone = record_now && !other_now;
    alone_rec    = taken_rec_q;
  endtask

  always begin
    @(negedge clk);
    if (!rst_n) begin
      abr_ecclog_reset(Entries);
      model_ready    = 1'b1;
      taken_q        = 1'b0;
      cmd_q          = '0;
      feed_at        = -1;
      record_alone   = 1'b0;
      record_alone_q = 1'b0;
      prev_dropped   = 0;
      monitor_check(rec_ready === 1'b0, "ecc ready high in reset");
      foreach (seen[i]) seen[i] = '0;
    end else if (model_ready) begin
      monitor_check(rec_ready === released_q, $sformatf(
                    "ecc ready %b, expected %b after the reset release", rec_ready, released_q));
      seen_prev = seen;
      for (int i = 0; i < int'(Entries); i++) begin
        entry_sel = EccIndexW'(i);
        #0.05;
        seen[i] = entry;
      end
      for (int m = 0; m < int'(NumMems); m++) begin
        mem_sel = MemW'(m);
        #0.02;
        seen_spares[m] = mem_spares;
      end
      abr_ecclog_ctrl(int'(ctrl.log_en), int'(ctrl.auto_repair), int'(ctrl.threshold));
      check_table();
      check_status();
      check_feed();
      record_alone_q = record_alone;
      alone_rec_q    = alone_rec;
      model_edge();
      check_events();
      if (feed_start) feed_at = 0;
      if (feed_at >= 0) feed_at = feed_at > int'(Entries) ? -1 : feed_at + 1;
      taken_q       = rec_valid && rec_ready;
      taken_rec_q   = rec;
      taken_ready_q = ready_top;
      cmd_q         = cmd;
      if (taken_q) records_taken++;
    end
  end

  // TABLE PROPERTIES
  // The two properties of the proof, on the table swept in every cycle:
  // no two live entries name one location, and a record handled alone at an
  // edge is counted in exactly one entry or as dropped, nothing else changing.
  function automatic bit same_place(input abr_ecc_entry_t a, input abr_ecc_entry_t b);
    return a.slot.kind == b.slot.kind && a.slot.mem == b.slot.mem && a.slot.addr == b.slot.addr &&
        a.slot.bit_pos == b.slot.bit_pos;
  endfunction

  function automatic bit table_unique(input abr_ecc_entry_t t[Entries]);
    for (int i = 0; i < int'(Entries); i++) begin
      for (int j = i + 1; j < int'(Entries); j++) begin
        if (t[i].state != EntFree && t[j].state != EntFree && same_place(t[i], t[j])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The record falls on the location of the entry, or inside it
  function automatic bit covers(input abr_ecc_entry_t e, input abr_ecc_rec_t r);
    logic [LogRowW-1:0] row = LogRowW'(r.addr >> 2);
    unique case (e.slot.kind)
      LocCell:
      return !r.uncorr && e.slot.mem == r.mem && e.slot.addr == r.addr &&
          e.slot.bit_pos == r.bit_pos;
      LocWord: return r.uncorr && e.slot.mem == r.mem && e.slot.addr == r.addr;
      LocLocalRow: return e.slot.mem == r.mem && LogRowW'(e.slot.addr >> 2) == row;
      LocGlobalRow:
      return e.slot.mem[MemW-1:2] == r.mem[MemW-1:2] && LogRowW'(e.slot.addr >> 2) == row;
      LocColumn: return !r.uncorr && e.slot.mem == r.mem && e.slot.bit_pos == r.bit_pos;
      default: return e.slot.mem == r.mem;
    endcase
  endfunction

  function automatic bit counted_once(
      input abr_ecc_entry_t old_table[Entries], input abr_ecc_entry_t new_table[Entries],
      input abr_ecc_rec_t r, input int dropped_rise, input bit dropped_full);
    int counted = 0;
    int changed = 0;
    bit saturated = 1'b0;
    for (int i = 0; i < int'(Entries); i++) begin
      abr_ecc_entry_t was = old_table[i];
      abr_ecc_entry_t now = new_table[i];
      bit             kept = was.state != EntFree && same_place(was, now);
      bit             made = now.state != EntFree && now.slot.count == 1 && !kept && covers(now, r);
      bit             raised = kept && now.slot.count == was.slot.count + 1 && covers(now, r);
      if (was != now) changed++;
      if (made || raised) counted++;
      if (kept && was == now && was.slot.count == 4'd15 && covers(was, r)) saturated = 1'b1;
    end
    // A drop cannot show in a saturated count
    if (dropped_rise == 1 || (dropped_full && counted == 0 && changed == 0)) begin
      return counted == 0 && changed == 0;
    end
    if (dropped_rise != 0) return 1'b0;
    if (counted == 1) return changed == 1;
    return counted == 0 && changed == 0 && saturated;
  endfunction

  bit unique_ok = 1'b1;
  bit counted_ok = 1'b1;

  always @(negedge clk) begin
    int dropped_now;
    #4.5;
    if (rst_n && model_ready) begin
      dropped_now = int'(status.dropped);
      // Counted here, where the two properties are evaluated. A failure is
      // recorded by the assertions below.
      unique_ok   = table_unique(seen);
      monitor_checks++;
      counted_ok = !record_alone_q || counted_once(
          seen_prev, seen, alone_rec_q, dropped_now - prev_dropped, prev_dropped == 65535);
      if (record_alone_q) monitor_checks++;
      prev_dropped = dropped_now;
    end
  end

  UniqueLocations :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ok)
  else fail("two live entries name one location");

  RecordCountedOnce :
  assert property (@(posedge clk) disable iff (!rst_n) counted_ok)
  else fail("a record was not counted in exactly one entry or as dropped");

  // Port handshake
  ReadyInReset :
  assert property (@(posedge clk) !rst_n |-> !rec_ready)
  else fail("ecc ready high in reset");

  BusyFromGrant :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> $past(rep_gnt))
  else fail("busy rose without a grant");

  FeedDoneOnce :
  assert property (@(posedge clk) disable iff (!rst_n) feed_done |=> !feed_done)
  else fail("feed done held for two cycles");

  // DRIVING
  // Tests set the inputs of a cycle and call tick(), which passes the edge and
  // drops every one-cycle input.
  task automatic tick(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      rec_valid   = 1'b0;
      cmd         = '0;
      rep_gnt     = 1'b0;
      feed_start  = 1'b0;
      spare_valid = 1'b0;
      end_valid   = 1'b0;
      end_abandon = 1'b0;
      end_unrep   = '0;
    end
  endtask

  task automatic reset_dut(input int cycles = 3);
    @(posedge clk);
    #1;
    rst_n       = 1'b0;
    rec_valid   = 1'b0;
    rep_gnt     = 1'b0;
    feed_start  = 1'b0;
    spare_valid = 1'b0;
    end_valid   = 1'b0;
    cmd         = '0;
    step        = EccStepIdle;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic set_ctrl(input bit log_en, input bit auto_repair, input int threshold);
    ctrl.log_en      = log_en;
    ctrl.auto_repair = auto_repair;
    ctrl.threshold   = EccCountW'(threshold);
  endtask

  function automatic abr_ecc_rec_t make_rec(input int mem, input int addr, input int bit_pos,
                                            input bit uncorr = 1'b0);
    abr_ecc_rec_t r;
    r.mem     = MemW'(mem);
    r.addr    = EccAddrW'(addr);
    r.bit_pos = BitW'(bit_pos);
    r.uncorr  = uncorr;
    return r;
  endfunction

  // Offer one record in this cycle, taken at the coming edge. DROPPED as the
  // record is offered is the count it adds to, zero under a CLEAR of the same
  // cycle, which acts first.
  int dropped_before = 0;

  task automatic put(input abr_ecc_rec_t r);
    rec_valid      = 1'b1;
    rec            = r;
    dropped_before = cmd.valid && cmd.op == EccCmdClear ? 0 : int'(status.dropped);
  endtask

  // One record, then the cycles until the model shows its effect
  task automatic send(input int mem, input int addr, input int bit_pos, input bit uncorr = 1'b0);
    wait_ready();
    put(make_rec(mem, addr, bit_pos, uncorr));
    tick(2);
  endtask

  task automatic wait_ready();
    int waited = 0;
    while (rec_ready !== 1'b1) begin
      tick();
      if (++waited > 10) abort("ecc ready stayed low");
    end
  endtask

  // A command in this cycle, acting at the edge after the next
  task automatic put_cmd(input abr_ecc_op_e op, input int index = 0);
    cmd.valid = 1'b1;
    cmd.op    = op;
    cmd.index = EccIndexW'(index);
    if (op == EccCmdClear && rec_valid) dropped_before = 0;
  endtask

  task automatic command(input abr_ecc_op_e op, input int index = 0);
    put_cmd(op, index);
    tick(2);
  endtask

  // The design's entry now, on the bench's own select. The model check sweeps
  // the select only at the falling edge.
  task automatic read_entry(input int index, output abr_ecc_entry_t e);
    entry_sel = EccIndexW'(index);
    #0.05;
    e = entry;
  endtask

  task automatic count_design_state(input int state, output int n);
    n = 0;
    for (int i = 0; i < int'(Entries); i++) begin
      abr_ecc_entry_t e;
      read_entry(i, e);
      if (int'(e.state) == state) n++;
    end
  endtask

  // Scenario checks: the stimulus reached the case the test is about. Each
  // then checks the design for the same case, as the specification gives it.
  task automatic expect_outcome(input int outcome, input string what);
    bit drop = outcome inside {RecNotReady, RecDisabled, RecRange, RecInRepair, RecFull};
    int want;
    if (last_outcome != outcome) begin
      fail($sformatf(
           "%s: the model handled the record by rule %0d, the test needs %0d",
           what,
           last_outcome,
           outcome
           ));
    end
    want = dropped_before + (drop ? 1 : 0);
    if (want > 65535) want = 65535;
    check(int'(status.dropped) == want, $sformatf(
          "%s: DROPPED %0d after the record, %0d before it, and the record is %s",
          what,
          status.dropped,
          dropped_before,
          drop ? "dropped" : "kept"
          ));
  endtask

  task automatic expect_state(input int index, input int state, input string what);
    abr_ecc_entry_t e;
    if (model_entry(index).state != state) begin
      fail($sformatf(
           "%s: model entry %0d in state %0d, the test needs %0d",
           what,
           index,
           model_entry(
               index
           ).state,
           state
           ));
    end
    read_entry(index, e);
    check(int'(e.state) == state, $sformatf(
          "%s: entry %0d in state %0d, expected %0d", what, index, e.state, state));
  endtask

  // Every entry and spare count read back on the bench's own selects, against the model
  task automatic expect_model_table(input string what);
    for (int i = 0; i < int'(Entries); i++) begin
      abr_ecc_entry_t e;
      abr_ecc_entry_t want = expected_entry(i);
      read_entry(i, e);
      check(e === want, $sformatf(
            "%s: entry %0d reads %s, model %s", what, i, entry_text(e), entry_text(want)));
    end
    for (int m = 0; m < int'(NumMems); m++) begin
      mem_sel = MemW'(m);
      #0.02;
      check(mem_spares === EccMemSpareW'(abr_ecclog_spares(m)), $sformatf(
            "%s: memory %0d spares %0d, model %0d", what, m, mem_spares, abr_ecclog_spares(m)));
    end
  endtask

  task automatic expect_count(input int state, input int count, input string what);
    int n;
    if (count_state(state) != count) begin
      fail($sformatf(
           "%s: %0d model entries in state %0d, the test needs %0d",
           what,
           count_state(
               state
           ),
           state,
           count
           ));
    end
    count_design_state(state, n);
    check(n == count, $sformatf("%s: %0d entries in state %0d, expected %0d", what, n, state, count
          ));
  endtask

  // REPAIR OWNER
  function automatic abr_rep_rec_t make_spare(input abr_rep_kind_e kind, input int target,
                                              input int addr, input int block = 0);
    abr_rep_rec_t s = '0;
    s.kind   = kind;
    s.target = MemW'(target);
    s.addr   = LogRowW'(addr);
    s.block  = BlockW'(block);
    return s;
  endfunction

  task automatic grant();
    int waited = 0;
    #0.2;
    while (rep_req !== 1'b1) begin
      tick();
      #0.2;
      if (++waited > 20) abort("no run-time repair became due");
    end
    rep_gnt = 1'b1;
    tick();
  endtask

  task automatic set_step(input abr_ecc_step_e s, input int cycles);
    step = s;
    tick(cycles);
  endtask

  // Steps up to the log records, then the feed of every entry
  task automatic steps_to_feed();
    set_step(EccStepQuiesce, 3);
    set_step(EccStepSpareTest, 4);
    step       = EccStepAnalysis;
    feed_start = 1'b1;
    tick(int'(Entries) + 3);
  endtask

  // Spares one per cycle, then the end with the unrepairable memories
  task automatic finish(input abr_rep_rec_t spares[$], input logic [3:0] unrep);
    step = EccStepMigrate;
    tick();
    foreach (spares[i]) begin
      spare_valid = 1'b1;
      spare       = spares[i];
      tick();
      if (abr_ecclog_busy() == 0) fail("the repair ended before its spares");
    end
    end_valid = 1'b1;
    end_unrep = unrep;
    tick();
    step = EccStepIdle;
    tick();
  endtask

  task automatic repair(input abr_rep_rec_t spares[$], input logic [3:0] unrep = '0);
    grant();
    steps_to_feed();
    finish(spares, unrep);
  endtask

  task automatic abandon(input abr_ecc_step_e at);
    grant();
    set_step(EccStepQuiesce, 2);
    if (at != EccStepQuiesce) set_step(EccStepSpareTest, 2);
    if (at == EccStepAnalysis) begin
      step       = EccStepAnalysis;
      feed_start = 1'b1;
      tick(int'(Entries) + 3);
    end
    end_valid   = 1'b1;
    end_abandon = 1'b1;
    tick();
    step = EccStepIdle;
    tick();
  endtask

  // TESTS
  // A cell that fails again reaches the threshold and is confirmed
  task automatic test_confirm();
    send(5, 11'h123, 17);
    expect_outcome(RecNew, "first record");
    expect_state(0, 1, "first record");
    send(5, 11'h123, 17);
    expect_outcome(RecHit, "second record");
    expect_state(0, 2, "second record");
    if (confirmations != 1) fail("the second record did not confirm the cell");
    send(5, 11'h123, 17);
    expect_outcome(RecHit, "hit on a confirmed cell");
    // No request without automatic repair, one with it
    tick(2);
    set_ctrl(1'b1, 1'b1, 2);
    tick(3);
    set_ctrl(1'b1, 1'b0, 3);
    // Threshold 3 on a tracker cell, with another cell of the word between
    send(44, 11'h0f3, 95);
    send(44, 11'h0f3, 94);
    send(44, 11'h0f3, 95);
    expect_state(1, 1, "two hits at threshold 3");
    send(44, 11'h0f3, 95);
    expect_state(1, 2, "three hits at threshold 3");
    tick(4);
  endtask

  // One record and records of distinct cells stay below the threshold
  task automatic test_below();
    set_ctrl(1'b1, 1'b1, 2);
    send(33, 11'h1ff, 143);
    expect_outcome(RecNew, "single record");
    expect_state(0, 1, "single record");
    for (int b = 0; b < 4; b++) send(33, 11'h1ff, 100 + b);
    send(34, 11'h1ff, 143);
    send(33, 11'h1fe, 143);
    if (confirmations != 0) fail("a record below the threshold confirmed an entry");
    expect_count(1, 7, "seven distinct cells should be counting");
    tick(6);
  endtask

  // An uncorrectable record is confirmed at once, and hits only its word entry
  task automatic test_uncorrectable();
    set_ctrl(1'b1, 1'b0, 15);
    send(20, 11'h5a5, 250, 1'b1);
    expect_outcome(RecNew, "uncorrectable record");
    expect_state(0, 2, "uncorrectable record at threshold 15");
    send(20, 11'h5a5, 3);
    expect_outcome(RecNew, "corrected record in the word");
    send(20, 11'h5a5, 7, 1'b1);
    expect_outcome(RecHit, "second uncorrectable record");
    send(20, 11'h5a4, 0, 1'b1);
    expect_outcome(RecNew, "uncorrectable record of the next word");
    set_ctrl(1'b1, 1'b1, 15);
    tick(3);
    check(rep_req === 1'b1, "no request for a confirmed word");
    tick(3);
  endtask

  // Threshold 1 and 15, a lowered and a raised threshold, count saturation
  task automatic test_threshold();
    set_ctrl(1'b1, 1'b0, 1);
    send(1, 11'h010, 0);
    expect_state(0, 2, "threshold 1");
    set_ctrl(1'b1, 1'b0, 15);
    for (int i = 0; i < 14; i++) send(40, 11'h0ab, 50);
    expect_state(1, 1, "14 hits at threshold 15");
    send(40, 11'h0ab, 50);
    expect_state(1, 2, "15 hits at threshold 15");
    for (int i = 0; i < 5; i++) send(40, 11'h0ab, 50);
    if (model_entry(1).count != 15) fail("the count should saturate at 15");
    // Lowered threshold: the count already above it confirms at the next hit only
    for (int i = 0; i < 5; i++) send(36, 11'h001, 9);
    set_ctrl(1'b1, 1'b0, 3);
    tick(3);
    expect_state(2, 1, "lowered threshold before the next hit");
    send(36, 11'h001, 9);
    expect_state(2, 2, "lowered threshold at the next hit");
    // Raised threshold keeps a confirmed entry
    set_ctrl(1'b1, 1'b0, 15);
    send(36, 11'h001, 9);
    expect_state(2, 2, "raised threshold");
    // The threshold of the cycle in which the record reaches the table
    set_ctrl(1'b1, 1'b0, 15);
    send(37, 11'h001, 9);
    wait_ready();
    put(make_rec(37, 11'h001, 9));
    tick();
    set_ctrl(1'b1, 1'b0, 2);
    tick(2);
    expect_state(3, 2, "threshold written as the record reaches the table");
    tick(3);
  endtask

  // A full table replaces the least recently hit counting entry, then drops
  task automatic test_full();
    set_ctrl(1'b1, 1'b0, 4);
    for (int i = 0; i < int'(Entries); i++) send(i * 4, 11'h100 + i, i);
    // Touch order now 0..7; hits move 0 and 2 to the end
    send(0, 11'h100, 0);
    send(8, 11'h102, 2);
    send(47, 11'h0ff, 1);
    expect_outcome(RecReplaced, "ninth location");
    if (last_outcome_entry != 1) fail("the ninth location should replace entry 1");
    send(46, 11'h0fe, 1);
    expect_outcome(RecReplaced, "tenth location");
    // Confirmed entries are never replaced and their hits do not touch
    for (int i = 0; i < int'(Entries); i++) begin
      model_entry_t e = model_entry(i);
      repeat (4) send(e.mem, e.addr, e.bit_pos);
    end
    expect_count(2, int'(Entries), "every entry should be confirmed");
    send(45, 11'h001, 1);
    expect_outcome(RecFull, "record into a confirmed table");
    send(45, 11'h001, 0, 1'b1);
    expect_outcome(RecFull, "uncorrectable record into a confirmed table");
    // Hits on confirmed entries are still counted
    send(int'(model_entry(3).mem), model_entry(3).addr, model_entry(3).bit_pos);
    expect_outcome(RecHit, "hit in a full table");
    tick(4);
  endtask

  // Records before ready, with logging off and out of range are dropped
  task automatic test_dropped();
    ready_top = 1'b0;
    for (int i = 0; i < 6; i++) send(i, 11'h010, 1, i[0]);
    expect_outcome(RecNotReady, "record before ready");
    // ready falls and rises between records taken back to back
    for (int i = 0; i < 12; i++) begin
      wait_ready();
      put(make_rec(3, 11'h020, 2));
      ready_top = i[1];
      tick();
    end
    ready_top = 1'b1;
    tick(3);
    set_ctrl(1'b0, 1'b1, 1);
    send(2, 11'h030, 3);
    expect_outcome(RecDisabled, "record with logging off");
    set_ctrl(1'b1, 1'b1, 1);
    tick(2);
    send(48, 11'h000, 0);
    expect_outcome(RecRange, "memory 48");
    send(63, 11'h000, 0, 1'b1);
    expect_outcome(RecRange, "memory 63");
    send(32, 11'h200, 0);
    expect_outcome(RecRange, "data-buffer address bit 9");
    send(40, 11'h100, 0, 1'b1);
    expect_outcome(RecRange, "tracker address bit 8");
    send(31, 11'h7ff, 80);
    expect_outcome(RecRange, "tag bit 80");
    send(39, 11'h1ff, 144);
    expect_outcome(RecRange, "data-buffer bit 144");
    send(47, 11'h0ff, 96);
    expect_outcome(RecRange, "tracker bit 96");
    send(47, 11'h0ff, 95);
    expect_outcome(RecNew, "tracker bit 95");
    send(39, 11'h1ff, 255, 1'b1);
    expect_outcome(RecNew, "uncorrectable record with bit 255");
    tick(4);
  endtask

  // Confirmed cells and words of a group, repaired by the given spares
  task automatic scrub_case(input abr_rep_rec_t spares[$], input string what);
    repair(spares, '0);
    if (abr_ecclog_busy() != 0) fail({what, ": the repair did not end"});
  endtask

  // A local row: records inside are absorbed, entries inside freed, release frees it
  task automatic test_scrub_local_row();
    int scrub;
    set_ctrl(1'b1, 1'b0, 2);
    // Confirmed cell and word on row 0x21 of memory 6, a counting cell of the row,
    // a confirmed cell on another row and a counting cell of memory 7
    repeat (2) send(6, 11'h21 << 2 | 1, 40);
    send(6, 11'h21 << 2 | 3, 0, 1'b1);
    send(6, 11'h21 << 2 | 2, 41);
    repeat (2) send(6, 11'h30 << 2, 41);
    send(7, 11'h21 << 2 | 1, 40);
    send(12, 11'h21 << 2 | 1, 40);
    command(EccCmdRepair);
    repair('{make_spare(RepLocRow, 6, 'h21)});
    scrub = find_state(4);
    if (scrub < 0 || count_state(4) != 1) fail("one local row should be scrub pending");
    if (model_entry(scrub).kind != 2) fail("the scrub-pending entry should be a local row");
    // Every record inside is absorbed and counted, uncorrectable ones too
    for (int c = 0; c < 4; c++) send(6, 11'h21 << 2 | c, 10 * c);
    send(6, 11'h21 << 2, 0, 1'b1);
    expect_outcome(RecAbsorbed, "uncorrectable record in the row");
    send(7, 11'h21 << 2 | 1, 40);
    expect_outcome(RecHit, "record of the same row in the next memory");
    send(6, 11'h22 << 2, 40);
    expect_outcome(RecNew, "record of the next row");
    // Release of another entry has no effect, of the scrub-pending one frees it
    command(EccCmdRelease, scrub == 0 ? 1 : 0);
    command(EccCmdUnblock, scrub);
    expect_state(scrub, 4, "unblock of a scrub-pending entry");
    command(EccCmdRelease, scrub);
    expect_state(scrub, 0, "release");
    send(6, 11'h21 << 2 | 1, 40);
    expect_outcome(RecNew, "record after the release");
    tick(4);
  endtask

  // A global row covers the row in all four blocks of the tag group
  task automatic test_scrub_global_row();
    int scrub;
    set_ctrl(1'b1, 1'b1, 2);
    // A local row of block 3 first, then a word line failing in blocks 0 and 1
    repeat (2) send(11, 11'h155 << 2, 5);
    repair('{make_spare(RepLocRow, 11, 'h155)});
    expect_count(4, 1, "the local row should be scrub pending");
    set_ctrl(1'b1, 1'b0, 2);
    send(9, 11'h155 << 2 | 2, 0, 1'b1);
    send(8, 11'h155 << 2 | 1, 66);
    send(8, 11'h155 << 2 | 1, 66);
    send(10, 11'h155 << 2 | 3, 7);
    send(10, 11'h154 << 2 | 3, 7);
    send(12, 11'h155 << 2, 7);
    set_ctrl(1'b1, 1'b1, 2);
    repair('{make_spare(RepGlbRow, 2, 'h155)});
    set_ctrl(1'b1, 1'b0, 2);
    scrub = find_state(4);
    if (scrub < 0 || count_state(4) != 1) fail("one global row should be scrub pending");
    if (model_entry(scrub).kind != 3 || model_entry(scrub).mem != 8) begin
      fail("the scrub-pending entry should be the global row of group 2");
    end
    for (int m = 8; m < 12; m++) begin
      send(m, 11'h155 << 2 | (m & 3), m);
      expect_outcome(RecAbsorbed, $sformatf("record of block %0d in the row", m - 8));
    end
    send(12, 11'h155 << 2, 7);
    expect_outcome(RecHit, "record of the same row in group 3");
    send(10, 11'h154 << 2 | 3, 7);
    expect_outcome(RecHit, "record of the next row");
    command(EccCmdRelease, scrub);
    send(9, 11'h155 << 2 | 2, 0, 1'b1);
    expect_outcome(RecNew, "record after the release");
    tick(4);
  endtask

  // A local column of a tracker and a common column of a tag block
  task automatic test_scrub_column();
    int scrub;
    set_ctrl(1'b1, 1'b0, 2);
    repeat (2) send(41, 11'h011, 90);
    send(41, 11'h0f2, 90);
    send(41, 11'h011, 0, 1'b1);
    send(42, 11'h011, 90);
    repeat (2) send(2, 11'h3c1, 17);
    send(2, 11'h022, 17);
    command(EccCmdRepair);
    repair('{make_spare(RepLocCol, 41, 90)});
    scrub = find_state(4);
    if (scrub < 0 || model_entry(scrub).kind != 4) fail("the local column should be scrub pending");
    send(41, 11'h0ff, 90);
    expect_outcome(RecAbsorbed, "record on the column");
    send(41, 11'h0ff, 89);
    expect_outcome(RecNew, "record on the next bit");
    send(41, 11'h011, 0, 1'b1);
    expect_outcome(RecNew, "uncorrectable record, a word is not inside a column");
    send(42, 11'h011, 90);
    expect_outcome(RecHit, "record of the bit in the next memory");
    // Common column of block 2 in tag group 0
    command(EccCmdRepair);
    repair('{make_spare(RepComCol, 0, 17, 2)});
    expect_count(4, 2, "the common column should be scrub pending too");
    send(2, 11'h7ff, 17);
    expect_outcome(RecAbsorbed, "record on the common column");
    send(3, 11'h7ff, 17);
    expect_outcome(RecNew, "record of the bit in block 3");
    command(EccCmdRelease, scrub);
    send(41, 11'h0ff, 90);
    expect_outcome(RecNew, "record after the release");
    tick(4);
  endtask

  // An unrepairable memory keeps one entry that absorbs its records
  task automatic test_unrepairable();
    int unrep;
    set_ctrl(1'b1, 1'b0, 2);
    // A scrub-pending local row of memory 37 from an earlier repair
    repeat (2) send(37, 11'h004, 3);
    command(EccCmdRepair);
    repair('{make_spare(RepLocRow, 37, 1)});
    repeat (2) send(37, 11'h0f0, 3);
    send(37, 11'h0f1, 0, 1'b1);
    send(37, 11'h033, 8);
    repeat (2) send(38, 11'h0f0, 3);
    send(45, 11'h001, 1);
    command(EccCmdRepair);
    repair('{}, 4'b0010);
    unrep = find_state(5);
    if (unrep < 0 || count_state(5) != 1) fail("memory 37 should have one unrepairable entry");
    for (int i = 0; i < int'(Entries); i++) begin
      if (model_entry(i).mem == 37 && i != unrep && model_entry(i).state != 0) begin
        fail("every other entry of memory 37 should be free");
      end
    end
    send(37, 11'h1ff, 143);
    expect_outcome(RecAbsorbed, "record of the unrepairable memory");
    send(37, 11'h000, 0, 1'b1);
    expect_outcome(RecAbsorbed, "uncorrectable record of the unrepairable memory");
    repeat (20) send(37, 11'h0f0, 3);
    if (model_entry(unrep).count != 15) fail("the unrepairable count should saturate");
    send(38, 11'h0f0, 3);
    expect_outcome(RecNew, "record of memory 38");
    command(EccCmdRelease, unrep);
    expect_state(unrep, 5, "release of an unrepairable entry");
    command(EccCmdUnblock, unrep);
    expect_state(unrep, 0, "unblock");
    send(37, 11'h1ff, 143);
    expect_outcome(RecNew, "record after the unblock");
    tick(4);
  endtask

  // The clear command frees every entry outside a repair and zeroes the counts
  task automatic test_clear();
    set_ctrl(1'b1, 1'b0, 2);
    repeat (2) send(16, 11'h040, 1);
    command(EccCmdRepair);
    repair('{make_spare(RepLocCol, 16, 1)});
    repeat (2) send(20, 11'h041, 2);
    send(21, 11'h041, 2);
    send(50, 11'h041, 2);
    repeat (2) send(24, 11'h044, 2);
    command(EccCmdRepair);
    abandon(EccStepQuiesce);
    if (abr_ecclog_held() == 0) fail("the abandoned repair should hold automatic repair");
    command(EccCmdRepair);
    command(EccCmdClear);
    expect_count(0, int'(Entries), "the clear should free every entry");
    // A clear during a repair keeps the entries of the group
    repeat (2) send(20, 11'h041, 2);
    send(21, 11'h041, 2);
    send(28, 11'h041, 2);
    command(EccCmdRepair);
    grant();
    set_step(EccStepQuiesce, 2);
    command(EccCmdClear);
    if (count_state(3) == 0) fail("the clear should keep the entries in the repair");
    steps_to_feed();
    finish('{make_spare(RepLocRow, 20, 'h10)}, '0);
    tick(4);
  endtask

  // One record per cycle with ready high throughout
  task automatic test_back_to_back();
    set_ctrl(1'b1, 1'b0, 3);
    wait_ready();
    for (int i = 0; i < 600; i++) begin
      int mem = $urandom_range(0, 11);
      put(make_rec(mem, $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, 15) == 0));
      tick();
      check(rec_ready === 1'b1, "ecc ready fell between records");
    end
    check(records_taken >= 600, "a record offered with ready high was not taken");
    tick(4);
  endtask

  // A record meeting a command, a control write, a start and an outcome
  task automatic test_same_cycle();
    int scrub;
    set_ctrl(1'b1, 1'b0, 2);
    // Clear and a record
    send(1, 11'h001, 1);
    put_cmd(EccCmdClear);
    put(make_rec(1, 11'h001, 1));
    tick(2);
    expect_outcome(RecNew, "record with the clear");
    // Repair command and the record that confirms the only entry
    put_cmd(EccCmdRepair);
    put(make_rec(1, 11'h001, 1));
    tick(2);
    if (abr_ecclog_pending() != 0) fail("the command should not see the confirmation");
    // Repair command with another confirmed entry, and a grant with a record of the group
    command(EccCmdRepair);
    if (abr_ecclog_pending() == 0) fail("the repair command should be pending");
    put(make_rec(2, 11'h002, 2));
    tick();
    #0.2;
    rep_gnt = 1'b1;
    tick();
    expect_outcome(RecInRepair, "record of the group in the start cycle");
    // Repair command during the repair with no confirmed entry outside the group
    command(EccCmdRepair);
    if (abr_ecclog_pending() != 0) fail("no confirmed entry remains outside the group");
    steps_to_feed();
    // A record in the cycle of a spare and in the cycle of the end
    step = EccStepMigrate;
    put(make_rec(5, 11'h010, 3));
    tick();
    spare_valid = 1'b1;
    spare       = make_spare(RepLocRow, 1, 0);
    put(make_rec(6, 11'h010, 3));
    tick();
    end_valid = 1'b1;
    tick();
    step = EccStepIdle;
    tick(2);
    scrub = find_state(4);
    if (scrub < 0) fail("the spare should leave a scrub-pending row");
    // Release and a record inside that entry, which may take it again
    put_cmd(EccCmdRelease, scrub);
    put(make_rec(1, 11'h002, 9));
    tick(2);
    expect_outcome(RecNew, "record inside a released entry");
    // Unblock and a record inside the unrepairable entry
    repeat (2) send(41, 11'h003, 3);
    command(EccCmdRepair);
    repair('{}, 4'b0010);
    if (find_state(5) < 0) fail("memory 41 should be unrepairable");
    put_cmd(EccCmdUnblock, find_state(5));
    put(make_rec(41, 11'h010, 4));
    tick(2);
    expect_outcome(RecNew, "record inside an unblocked entry");
    // Logging turned off in the cycle the record reaches the table
    wait_ready();
    put(make_rec(30, 11'h010, 4));
    tick();
    set_ctrl(1'b0, 1'b0, 2);
    tick();
    set_ctrl(1'b1, 1'b0, 2);
    tick();
    expect_outcome(RecDisabled, "record with logging off as it reaches the table");
    // A full table at a start: no entry of the group is replaced for the record
    command(EccCmdClear);
    set_ctrl(1'b1, 1'b0, 15);
    send(4, 11'h001, 0, 1'b1);
    for (int i = 1; i < int'(Entries); i++) send(4 + (i & 3), 11'h010 + i, i);
    command(EccCmdRepair);
    put(make_rec(30, 11'h030, 0));
    tick();
    #0.2;
    rep_gnt = 1'b1;
    tick();
    expect_outcome(RecFull, "record of another group at a start in a full table");
    steps_to_feed();
    finish('{make_spare(RepLocRow, 4, 0)}, '0);
    tick(4);
  endtask

  // Core resets in mid-traffic and in each step, a record in the first cycle after
  task automatic test_reset();
    set_ctrl(1'b1, 1'b1, 2);
    for (int point = 0; point < 6; point++) begin
      for (int i = 0; i < 10 + point; i++) send(i & 3, 11'h010 + (i & 1), 3);
      if (point == 1) begin
        grant();
        set_step(EccStepQuiesce, 2);
      end else if (point == 2) begin
        grant();
        step       = EccStepAnalysis;
        feed_start = 1'b1;
        tick(3);
      end else if (point == 3) begin
        grant();
        set_step(EccStepMigrate, 1);
        spare_valid = 1'b1;
        spare       = make_spare(RepLocRow, abr_ecclog_group() * 4, 4);
        tick();
      end else if (point == 4) begin
        // Reset with a record taken at the last edge before it
        wait_ready();
        put(make_rec(9, 11'h001, 1));
      end
      reset_dut(point + 1);
      // A record in the first cycle after the release is not taken
      put(make_rec(3, 11'h004, 4));
      check(rec_ready === 1'b0, "ecc ready high in the first cycle after the reset");
      tick();
      put(make_rec(3, 11'h004, 4));
      ready_top = point[0];
      tick();
      ready_top = 1'b1;
      tick(2);
      expect_outcome(point[0] ? RecNew : RecNotReady, "record in the second cycle after the reset");
    end
    tick(4);
  endtask

  // The feed of the in-repair entries, outcome marking and an abandoned repair
  task automatic test_handoff();
    int first;
    set_ctrl(1'b1, 1'b0, 2);
    // Entries of group 5 spread over the table, with other entries between
    send(20, 11'h100, 1);
    repeat (2) send(21, 11'h101, 2);
    send(22, 11'h102, 0, 1'b1);
    repeat (2) send(30, 11'h103, 3);
    repeat (2) send(23, 11'h104, 4);
    send(23, 11'h105, 5);
    repeat (2) send(22, 11'h104, 79);
    // Abandoned in each step, the entries keep their order
    command(EccCmdRepair);
    first = abr_ecclog_group();
    abandon(EccStepQuiesce);
    if (abr_ecclog_group() != first) fail("the abandon should keep the oldest entry");
    set_ctrl(1'b1, 1'b1, 2);
    tick(3);
    check(rep_req === 1'b0, "held automatic repair should not request");
    command(EccCmdRepair);
    abandon(EccStepSpareTest);
    command(EccCmdRepair);
    abandon(EccStepAnalysis);
    set_ctrl(1'b1, 1'b0, 2);
    command(EccCmdRepair);
    // Two spares over one cell: the row takes it, the column finds none
    repair('{make_spare(RepLocRow, 21, 'h101 >> 2), make_spare(RepLocCol, 21, 2),
           make_spare(RepLocCol, 23, 4), make_spare(RepLocCol, 22, 79)});
    expect_count(4, 3, "three spares should leave scrub-pending entries");
    // Group 7 next: the entry of memory 30 is confirmed
    command(EccCmdRepair);
    repair('{make_spare(RepGlbRow, 7, 'h103 >> 2)});
    tick(4);
  endtask

  // Every count up to its saturation, then a clear
  task automatic test_saturation();
    int taken;
    int dropped;
    int confirmed;
    int repairs;
    int unrep;
    set_ctrl(1'b1, 1'b0, 1);
    for (int round = 0; round < 90; round++) begin
      for (int i = 0; i < int'(Entries); i++) send(i & 3, 11'h010 + i, round & 63);
      command(EccCmdRepair);
      repair('{make_spare(RepLocRow, 0, 4)}, 4'b1110);
      expect_count(5, 3, "three memories should be unrepairable");
      for (int i = 0; i < int'(Entries); i++) begin
        if (model_entry(i).state == 4) command(EccCmdRelease, i);
        if (model_entry(i).state == 5) command(EccCmdUnblock, i);
      end
    end
    ready_top = 1'b0;
    wait_ready();
    for (int i = 0; i < 65600; i++) begin
      put(make_rec(i & 63, i & 2047, i & 255, i[8]));
      tick();
    end
    ready_top = 1'b1;
    tick(3);
    abr_ecclog_counts(taken, dropped, confirmed, repairs, unrep);
    if (taken != 65535 || dropped != 65535 || confirmed != 255 || unrep != 255) begin
      fail("the record, confirmation and unrepairable counts should be saturated");
    end
    check(
        status.taken == '1 && status.dropped == '1 && status.confirmed == '1 && status.unrep == '1,
        $sformatf("counts not saturated: %s", status_text(status)));
    if (abr_ecclog_spares(0) != 7) fail("the spare count of memory 0 should be saturated");
    command(EccCmdClear);
    tick(3);
  endtask

  // RANDOM TEST
  // Records over a set of hot locations and the whole address space, with
  // random commands, control changes, ready, repairs and outcomes.
  abr_ecc_rec_t hot[$];

  function automatic int mem_rows(input int mem);
    return int'(shape_rows(mem_shape(MemW'(mem))));
  endfunction

  function automatic int mem_bits(input int mem);
    return int'(shape_bits(mem_shape(MemW'(mem))));
  endfunction

  function automatic abr_ecc_rec_t random_rec();
    abr_ecc_rec_t r;
    int           pick = $urandom_range(0, 99);
    int           mem;
    if (pick < 55) begin
      r = hot[$urandom_range(0, hot.size()-1)];
      // A neighbour in the same row or bit now and then
      if ($urandom_range(0, 3) == 0) r.addr[1:0] = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 5) == 0) r.uncorr = ~r.uncorr;
      return r;
    end
    if (pick < 97) begin
      mem = $urandom_range(0, NumMems - 1);
      return make_rec(
          mem,
          $urandom_range(
              0, mem_rows(mem) * 4 - 1
          ),
          $urandom_range(
              0, mem_bits(mem) - 1
          ),
          $urandom_range(
              0, 19) == 0
      );
    end
    return make_rec(
        $urandom_range(0, 63), $urandom_range(0, 2047), $urandom_range(0, 255), $urandom_range(0, 1)
    );
  endfunction

  // A spare over an in-repair entry of the group, or anywhere in the group
  function automatic abr_rep_rec_t random_spare(input int group);
    int list    [$];
    int mem;
    int addr;
    int bit_pos;
    bit word;
    for (int i = 0; i < int'(Entries); i++) if (model_entry(i).state == 3) list.push_back(i);
    if (list.size() != 0 && $urandom_range(0, 5) != 0) begin
      model_entry_t e = model_entry(list[$urandom_range(0, list.size()-1)]);
      mem     = e.mem;
      addr    = e.addr;
      bit_pos = e.bit_pos;
      word    = e.kind == 1;
    end else begin
      mem     = group * 4 + $urandom_range(0, 3);
      addr    = $urandom_range(0, mem_rows(mem) * 4 - 1);
      bit_pos = $urandom_range(0, mem_bits(mem) - 1);
      word    = 1'b0;
    end
    case ($urandom_range(
        0, word ? 1 : 3
    ))
      0: return make_spare(RepLocRow, mem, addr >> 2);
      1:
      return group < 8 ? make_spare(
          RepGlbRow, group, addr >> 2
      ) : make_spare(
          RepLocRow, mem, addr >> 2
      );
      2: return make_spare(RepLocCol, mem, bit_pos);
      default:
      return group < 8 ? make_spare(
          RepComCol, group, bit_pos, mem & 3
      ) : make_spare(
          RepLocCol, mem, bit_pos
      );
    endcase
  endfunction

  // The owner's side of one repair, one call per cycle
  typedef enum {
    OwnIdle,
    OwnQuiesce,
    OwnSpareTest,
    OwnFeed,
    OwnAnalysis,
    OwnMigrate,
    OwnEnd
  } owner_e;

  owner_e             own = OwnIdle;
  int                 own_wait = 0;
  bit                 own_abandon = 1'b0;
  abr_rep_rec_t       own_spares         [$];
  logic         [3:0] own_unrep;

  task automatic owner_cycle();
    #0.2;
    case (own)
      OwnIdle: begin
        step = EccStepIdle;
        if (rep_req === 1'b1 && $urandom_range(0, 1) == 0) begin
          rep_gnt     = 1'b1;
          own         = OwnQuiesce;
          own_wait    = $urandom_range(0, 5);
          own_abandon = $urandom_range(0, 15) == 0;
        end
      end
      OwnQuiesce, OwnSpareTest: begin
        step = own == OwnQuiesce ? EccStepQuiesce : EccStepSpareTest;
        if (own_wait-- == 0) begin
          if (own_abandon && $urandom_range(0, 1) == 0) begin
            end_valid   = 1'b1;
            end_abandon = 1'b1;
            own         = OwnEnd;
          end else begin
            own      = own == OwnQuiesce ? OwnSpareTest : OwnFeed;
            own_wait = $urandom_range(0, 6);
          end
        end
      end
      OwnFeed: begin
        step       = EccStepAnalysis;
        feed_start = 1'b1;
        own        = OwnAnalysis;
        own_wait   = int'(Entries) + 1 + $urandom_range(0, 8);
      end
      OwnAnalysis: begin
        step = EccStepAnalysis;
        if (own_wait-- == 0) begin
          if (own_abandon) begin
            end_valid   = 1'b1;
            end_abandon = 1'b1;
            own         = OwnEnd;
          end else begin
            int         group = abr_ecclog_group();
            logic [3:0] spared = '0;
            own_spares.delete();
            repeat ($urandom_range(
                0, 3
            )) begin
              abr_rep_rec_t s = random_spare(group);
              own_spares.push_back(s);
              if (s.kind inside {RepGlbRow}) spared = '1;
              else if (s.kind == RepComCol) spared[s.block] = 1'b1;
              else spared[s.target[1:0]] = 1'b1;
            end
            // A memory with a new spare is never unrepairable, and one without
            // an in-repair entry seldom
            own_unrep = '0;
            for (int i = 0; i < int'(Entries); i++) begin
              model_entry_t e = model_entry(i);
              if (e.state == 3 && !spared[e.mem&3] && $urandom_range(0, 2) == 0) begin
                own_unrep[e.mem&3] = 1'b1;
              end
            end
            for (int b = 0; b < 4; b++) begin
              if (!spared[b] && $urandom_range(0, 19) == 0) own_unrep[b] = 1'b1;
            end
            own      = OwnMigrate;
            own_wait = $urandom_range(0, 3);
          end
        end
      end
      OwnMigrate: begin
        step = EccStepMigrate;
        if (own_wait > 0) begin
          own_wait--;
        end else if (own_spares.size() != 0) begin
          spare_valid = 1'b1;
          spare       = own_spares.pop_front();
          own_wait    = $urandom_range(0, 4);
        end else begin
          end_valid = 1'b1;
          end_unrep = own_unrep;
          own       = OwnEnd;
        end
      end
      default: begin
        step = EccStepIdle;
        own  = OwnIdle;
      end
    endcase
  endtask

  task automatic test_random();
    int last_reset = 0;
    int resets = 0;
    for (int i = 0; i < 28; i++) begin
      int mem = $urandom_range(0, NumMems - 1);
      hot.push_back(make_rec(
                    mem,
                    $urandom_range(
                        0, mem_rows(mem) * 4 - 1
                    ),
                    $urandom_range(
                        0, mem_bits(mem) - 1
                    ),
                    $urandom_range(
                        0, 7) == 0
                    ));
    end
    // A few hot cells share rows and bits
    for (int i = 0; i < 6; i++) begin
      abr_ecc_rec_t r = hot[i];
      r.addr[1:0] = ~r.addr[1:0];
      hot.push_back(r);
      r          = hot[i];
      r.mem[1:0] = ~r.mem[1:0];
      if (r.mem < 32) hot.push_back(r);
    end
    set_ctrl(1'b1, 1'b1, 2);
    while (records_taken < int'(RandomRecords)) begin
      int pick = $urandom_range(0, 999);
      // Control and ready first, since the owner grants on the request they set
      if (pick < 4) begin
        set_ctrl($urandom_range(0, 19) != 0, $urandom_range(0, 5) != 0, $urandom_range(0, 1
                 ) == 0 ? $urandom_range(1, 15) : $urandom_range(2, 4));
      end else if (pick < 6) begin
        ready_top = ~ready_top;
      end else if (!ready_top && pick < 30) begin
        ready_top = 1'b1;
      end
      owner_cycle();
      // Record traffic in bursts
      if ((cycle / 200) % 3 != 2 ? $urandom_range(0, 1) == 0 : $urandom_range(0, 9) == 0) begin
        put(random_rec());
      end
      if ($urandom_range(0, 99) < 5) begin
        int          which = $urandom_range(0, 19);
        abr_ecc_op_e op;
        int          index = $urandom_range(0, Entries - 1);
        if (which < 5) op = EccCmdRepair;
        else if (which < 6) op = EccCmdClear;
        else if (which < 15) op = EccCmdRelease;
        else op = EccCmdUnblock;
        if (op == EccCmdRelease && find_state(4) >= 0 && $urandom_range(0, 4) != 0) begin
          index = find_state(4, $urandom_range(0, 1) ? 0 : find_state(4) + 1);
          if (index < 0) index = find_state(4);
        end
        if (op == EccCmdUnblock && find_state(5) >= 0 && $urandom_range(0, 4) != 0) begin
          index = find_state(5);
        end
        put_cmd(op, index);
      end
      // A core reset now and then, in any step
      if (records_taken - last_reset > 9000 && $urandom_range(0, 499) == 0) begin
        last_reset = records_taken;
        resets++;
        reset_dut($urandom_range(1, 4));
        own = OwnIdle;
        own_spares.delete();
        set_ctrl(1'b1, 1'b1, 2);
        continue;
      end
      tick();
    end
    tick(4);
    expect_model_table("end of the random run");
    $display("random: %0d records, %0d new, %0d hits, %0d replaced, %0d absorbed, %0d full",
             records_taken, outcomes[RecNew], outcomes[RecHit], outcomes[RecReplaced],
             outcomes[RecAbsorbed], outcomes[RecFull]);
    $display("random: %0d dropped in a repair, %0d out of range, %0d before ready, %0d off",
             outcomes[RecInRepair], outcomes[RecRange], outcomes[RecNotReady],
             outcomes[RecDisabled]);
    $display("random: %0d confirmations, %0d repairs, %0d unrepairable, %0d abandoned, %0d resets",
             confirmations, event_counts[2], event_counts[3], event_counts[4], resets);
    foreach (event_counts[e]) begin
      if (event_counts[e] == 0) fail($sformatf("the random test never raised cause %0d", e));
    end
    for (int o = RecNotReady; o < NumOutcomes; o++) begin
      if (outcomes[o] == 0) fail($sformatf("the random records never reached rule outcome %0d", o));
    end
    if (resets == 0) fail("the random test had no core reset");
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      abort("no +TEST given");
    end
    foreach (outcomes[o]) outcomes[o] = 0;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tick(2);
    case (test_name)
      "ecclog_confirm": test_confirm();
      "ecclog_below_threshold": test_below();
      "ecclog_uncorrectable": test_uncorrectable();
      "ecclog_threshold": test_threshold();
      "ecclog_full_table": test_full();
      "ecclog_dropped": test_dropped();
      "ecclog_scrub_local_row": test_scrub_local_row();
      "ecclog_scrub_global_row": test_scrub_global_row();
      "ecclog_scrub_column": test_scrub_column();
      "ecclog_unrepairable": test_unrepairable();
      "ecclog_clear": test_clear();
      "ecclog_back_to_back": test_back_to_back();
      "ecclog_same_cycle": test_same_cycle();
      "ecclog_reset": test_reset();
      "ecclog_handoff": test_handoff();
      "ecclog_saturation": test_saturation();
      "ecclog_random": test_random();
      default: abort("unknown test");
    endcase
    $display("%0d checks of the test, %0d by the cycle monitors, %0d errors", checks,
             monitor_checks, errors);
    `ABR_VERDICT
  end

endmodule

// Table properties of the formal proof, bound into the unit
`include "../../../formal/abr_ecc_log_sva.sv"
