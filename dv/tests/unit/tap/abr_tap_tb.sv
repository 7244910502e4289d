// Unit testbench of the TAP and its bridge against a register-block stand-in.
`include "abr_verdict.svh"

module abr_tap_tb;
  timeunit 1ns; timeprecision 1ps;

  // SPECIFIED VALUES
  // Typed from the specification, not taken from the design's package
  localparam logic [31:0] SpecIdcode = 32'h0AB1_5001;
  localparam logic [3:0] SpecIrCapture = 4'b0001;
  localparam logic [3:0] CodeIdcode = 4'b0001;
  localparam logic [3:0] CodeRegacc = 4'b0010;
  localparam logic [3:0] CodeBypass = 4'b1111;
  localparam int RegaccBits = 45;
  localparam int CompletionEdges = 3;

  // Stand-in register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrScratch = 12'h010;
  localparam logic [11:0] AddrConst = 12'h014;
  localparam logic [31:0] IdValue = 32'hAB15_0100;
  localparam logic [31:0] ConstValue = 32'h5A5A_0F0F;

  localparam int WatchdogNs = 20_000_000;

  // CLOCKS AND RESETS
  logic    clk = 1'b0;
  logic    tck = 1'b0;
  logic    rst_ni = 1'b1;
  logic    trst_ni = 1'b1;
  logic    rst_n;
  logic    tap_rst_n;
  realtime tck_phase;

  initial begin
    tck_phase = 0.05 * real'($urandom_range(0, 399));
    fork
      forever #1.25 clk = ~clk;
      begin
        #(tck_phase);
        forever #10 tck = ~tck;
      end
    join
  end

  /* verilator lint_off PINCONNECTEMPTY */
  abr_reset_sync u_core_reset_sync (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .rst_no      (rst_n),
      .rst_macro_no()
  );

  abr_reset_sync u_tap_reset_sync (
      .clk_i       (tck),
      .rst_ni      (trst_ni),
      .rst_no      (tap_rst_n),
      .rst_macro_no()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DUT
  logic                             tms = 1'b1;
  logic                             tdi = 1'b0;
  logic                             tdo;
  logic                             tdo_en;
  logic                             tap_reset;
  logic                             launch;
  abr_tap_pkg::abr_tap_req_t        request;
  logic                             busy;
  logic                             done;
  logic                             error;
  logic                      [31:0] rdata;
  logic                             reg_req;
  logic                             reg_we;
  logic                      [11:0] reg_addr;
  logic                      [31:0] reg_wdata;
  logic                             reg_done;
  logic                      [31:0] reg_rdata;
  logic                             reg_err;

  abr_tap u_tap (
      .tck_i   (tck),
      .rst_ni  (tap_rst_n),
      .tms_i   (tms),
      .tdi_i   (tdi),
      .tdo_o   (tdo),
      .tdo_en_o(tdo_en),
      .reset_o (tap_reset),
      .launch_o(launch),
      .req_o   (request),
      .busy_i  (busy),
      .done_i  (done),
      .error_i (error),
      .rdata_i (rdata)
  );

  abr_tap_bridge u_bridge (
      .tck_i      (tck),
      .tap_rst_ni (tap_rst_n),
      .tap_reset_i(tap_reset),
      .launch_i   (launch),
      .req_i      (request),
      .busy_o     (busy),
      .done_o     (done),
      .error_o    (error),
      .rdata_o    (rdata),
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reg_req_o  (reg_req),
      .reg_we_o   (reg_we),
      .reg_addr_o (reg_addr),
      .reg_wdata_o(reg_wdata),
      .reg_done_i (reg_done),
      .reg_rdata_i(reg_rdata),
      .reg_err_i  (reg_err)
  );

  // CHECKS
  string test_name = "";
  string first_error = "";
  int    errors = 0;
  int    checks = 0;
  int    access_checks = 0;
  int    monitor_checks = 0;

  function automatic void fail(input string reason);
    errors++;
    if (first_error == "") first_error = $sformatf("%s (at %0t)", reason, $realtime);
    if (errors <= 20) $display("ERROR at %0t: %s", $realtime, reason);
  endfunction

  `ABR_CHECK
  `ABR_ACCESS_CHECK
  `ABR_MONITOR_CHECK
  `ABR_ABORT

  initial begin
    #(WatchdogNs * 1ns);
    abort("watchdog expired");
  end

  // REGISTER BLOCK STAND-IN
  // Serves a request pulse in its cycle, or in the next one when a random APB
  // access phase takes the cycle, as the register block does.
  bit             collisions = 1'b1;
  logic           apb_cycle = 1'b0;
  logic           met_q;  // request met an APB cycle
  logic           took_q;
  logic           held_we_q;
  logic    [11:0] held_addr_q;
  logic    [31:0] held_wdata_q;
  logic    [31:0] scratch_q;
  logic           take;
  logic           acc_we;
  logic    [11:0] acc_addr;
  logic    [31:0] acc_wdata;
  int             executed = 0;
  realtime        last_exec_time = 0;
  logic    [31:0] last_exec_wdata;
  logic           last_exec_we;

  always @(posedge clk) begin
    apb_cycle <= collisions && !apb_cycle && ($urandom_range(0, 2) == 0);
  end

  // The register block keeps no copy of a request, so the bridge must hold it
  // and its fields over an APB cycle.
  assign take      = reg_req && !apb_cycle;
  assign acc_we    = reg_we;
  assign acc_addr  = reg_addr;
  assign acc_wdata = reg_wdata;
  assign reg_done  = take;

  always_comb begin
    reg_rdata = '0;
    reg_err   = 1'b0;
    unique case (acc_addr)
      AddrId: begin
        reg_rdata = IdValue;
        reg_err   = acc_we;
      end
      AddrScratch: reg_rdata = scratch_q;
      AddrConst: begin
        reg_rdata = ConstValue;
        reg_err   = acc_we;
      end
      default: reg_err = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_q        <= 1'b0;
      took_q       <= 1'b0;
      held_we_q    <= 1'b0;
      held_addr_q  <= '0;
      held_wdata_q <= '0;
      scratch_q    <= '0;
    end else begin
      if (met_q) begin
        monitor_check(reg_req, "request dropped after meeting an APB cycle");
        monitor_check({reg_we, reg_addr, reg_wdata} === {held_we_q, held_addr_q, held_wdata_q},
                      "request fields changed after meeting an APB cycle");
      end
      if (took_q) monitor_check(!reg_req, "request still up after its answer");
      met_q        <= reg_req && apb_cycle;
      took_q       <= take;
      held_we_q    <= reg_we;
      held_addr_q  <= reg_addr;
      held_wdata_q <= reg_wdata;
      if (take && acc_we && !reg_err) scratch_q <= acc_wdata;
      if (take) begin
        executed        <= executed + 1;
        last_exec_time  <= $realtime;
        last_exec_wdata <= acc_wdata;
        last_exec_we    <= acc_we;
      end
    end
  end

  // Every request field is stable while the request is served
  always @(posedge clk) begin
    if (rst_n && take) begin
      monitor_check(!$isunknown({reg_we, reg_addr, reg_wdata}),
                    "unknown request fields at the register port");
    end
  end

  // TDO TIMING
  // tdo_o and tdo_en_o change only on a falling edge of TCK or in a TAP reset
  realtime last_fall = -1.0;

  always @(negedge tck) last_fall = $realtime;

  always @(tdo or tdo_en) begin
    if ($realtime > 0 && tap_rst_n) begin
      monitor_check($realtime == last_fall,
                    "tdo_o or tdo_en_o changed away from a falling edge of TCK");
    end
    if (tdo_en === 1'b0) monitor_check(tdo === 1'b0, "tdo_o high while tdo_en_o is low");
  end

  // COMPLETION BOUND
  // At 50 MHz TCK and 400 MHz core an access completes by the third rising
  // edge after the one that leaves Update-DR, when no reset meets it.
  bit check_completion = 1'b1;
  int edges_since_launch = -1;

  always @(posedge tck) begin
    if (launch) begin
      edges_since_launch <= 0;
    end else if (edges_since_launch >= 0) begin
      if (!busy || edges_since_launch == CompletionEdges) begin
        if (check_completion) monitor_check(!busy, "access not complete by the third TCK edge");
        edges_since_launch <= -1;
      end else begin
        edges_since_launch <= edges_since_launch + 1;
      end
    end
  end

  // TAP DRIVER
  // Inputs change on the falling edge, tdo_o is sampled on the rising edge.
  bit      at_select = 1'b0;  // controller in Select-DR-Scan, else Run-Test/Idle
  realtime launch_time;

  task automatic clock_tap(input logic tms_value, input logic tdi_value, output logic tdo_value,
                           output logic tdo_en_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value    = tdo;
    tdo_en_value = tdo_en;
  endtask

  task automatic clock_tms(input logic tms_value);
    logic unused_tdo;
    logic unused_en;
    clock_tap(tms_value, 1'b0, unused_tdo, unused_en);
  endtask

  // From Test-Logic-Reset, with the two edges of the trst_ni synchronizer
  task automatic enter_idle();
    clock_tms(1'b1);
    clock_tms(1'b1);
    clock_tms(1'b0);
    at_select = 1'b0;
  endtask

  task automatic tms_reset();
    repeat (5) clock_tms(1'b1);
    clock_tms(1'b0);
    at_select = 1'b0;
  endtask

  task automatic trst_reset();
    #1;
    trst_ni = 1'b0;
    #7;
    trst_ni = 1'b1;
    @(posedge tck);
    enter_idle();
  endtask

  // One IR or DR scan from Run-Test/Idle or Select-DR-Scan. It ends after the
  // edge that leaves Update with idle cycles in Run-Test/Idle, or with idle < 0
  // right after that edge in Run-Test/Idle.
  task automatic scan(input bit ir, input int bits, input logic [63:0] data_in,
                      output logic [63:0] data_out, input int idle);
    logic out_bit;
    logic en;
    data_out = '0;
    if (!at_select) clock_tms(1'b1);
    if (ir) clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tap(1'b0, 1'b0, out_bit, en);
    access_check(en === 1'b0, "tdo_en_o high in Capture");
    for (int i = 0; i < bits; i++) begin
      clock_tap(i == bits - 1, data_in[i], out_bit, en);
      access_check(en === 1'b1, $sformatf("tdo_en_o low at shift bit %0d", i));
      data_out[i] = out_bit;
    end
    clock_tap(1'b1, 1'b0, out_bit, en);
    access_check(en === 1'b0, "tdo_en_o high in Exit1");
    if (idle == 0) begin
      clock_tms(1'b1);
      at_select = 1'b1;
    end else begin
      clock_tms(1'b0);
      at_select = 1'b0;
      repeat (idle - 1) clock_tms(1'b0);
    end
    if (!ir) launch_time = $realtime;
  endtask

  task automatic ir_scan(input logic [3:0] code);
    logic [63:0] out;
    scan(1'b1, 4, 64'(code), out, 1);
    access_check(out[3:0] === SpecIrCapture, $sformatf("Capture-IR gave %b", out[3:0]));
  endtask

  // REGISTER ACCESS
  typedef struct {
    logic        done;
    logic        error;
    logic        busy;
    logic [31:0] data;
  } answer_t;

  task automatic regacc(input logic write, input logic [11:0] addr, input logic [31:0] data,
                        input int idle, output answer_t answer);
    logic [63:0] out;
    scan(1'b0, RegaccBits, 64'({data, addr, write}), out, idle);
    access_check(out[12:3] === '0, $sformatf("REGACC bits 12:3 captured %h", out[12:3]));
    answer.done  = out[0];
    answer.error = out[1];
    answer.busy  = out[2];
    answer.data  = out[44:13];
  endtask

  task automatic expect_answer(input answer_t answer, input logic done_value,
                               input logic error_value, input logic busy_value,
                               input logic [31:0] data_value, input string what);
    check(
        answer.done === done_value && answer.error === error_value &&
          answer.busy === busy_value && answer.data === data_value,
        $sformatf(
        "%s: done %b error %b busy %b data %h, expected %b %b %b %h",
        what,
        answer.done,
        answer.error,
        answer.busy,
        answer.data,
        done_value,
        error_value,
        busy_value,
        data_value
        ));
  endtask

  // Launches one access and returns its answer, collected by a read of ID.
  task automatic access (input logic write, input logic [11:0] addr, input logic [31:0] data,
                         output answer_t answer);
    answer_t previous;
    regacc(write, addr, data, 2, previous);
    access_check(!previous.busy, "access still busy after two idle cycles");
    regacc(1'b0, AddrId, '0, 2, answer);
  endtask

  task automatic check_idle_core(input string what);
    int start_count;
    start_count = executed;
    repeat (40) @(posedge clk);
    check(executed == start_count, $sformatf("%s: core side served a stray access", what));
    check(reg_req === 1'b0, $sformatf("%s: core side requests while idle", what));
  endtask

  // TESTS
  task automatic test_idcode();
    logic [63:0] in;
    logic [63:0] out;

    // Selected by trst_ni
    in = {$urandom, $urandom};
    scan(1'b0, 64, in, out, 1);
    check(out[31:0] === SpecIdcode, $sformatf("IDCODE after trst_ni %h", out[31:0]));
    check(out[63:32] === in[31:0], "IDCODE register is not 32 bits long");

    // Instruction register length and capture value
    in = 64'h0000_0000_0000_00F1;
    scan(1'b1, 8, in, out, 1);
    check(out[3:0] === SpecIrCapture, $sformatf("Capture-IR gave %b", out[3:0]));
    check(out[7:4] === 4'h1, "instruction register is not 4 bits long");
    scan(1'b0, 32, '0, out, 1);
    check(out[31:0] === 32'd0, "BYPASS not selected by code 1111");

    // Selected by the five-TMS-high reset
    tms_reset();
    scan(1'b0, 32, '0, out, 1);
    check(out[31:0] === SpecIdcode, "IDCODE after the five-TMS reset");

    // Selected by its code, read twice with no idle
    ir_scan(CodeBypass);
    ir_scan(CodeIdcode);
    scan(1'b0, 32, '0, out, 0);
    check(out[31:0] === SpecIdcode, "IDCODE by its code");
    scan(1'b0, 32, '0, out, 1);
    check(out[31:0] === SpecIdcode, "IDCODE recaptured");
  endtask

  task automatic test_bypass();
    logic [ 3:0] codes[8] = '{CodeBypass, 4'h0, 4'h3, 4'h4, 4'h7, 4'h8, 4'hA, 4'hE};
    logic [63:0] in;
    logic [63:0] out;
    foreach (codes[i]) begin
      ir_scan(codes[i]);
      in = {$urandom, $urandom};
      scan(1'b0, 24, in, out, i % 2);
      check(out[0] === 1'b0, $sformatf("BYPASS with code %h did not capture 0", codes[i]));
      check(out[23:1] === in[22:0], $sformatf("code %h is not a one-bit BYPASS", codes[i]));
    end
  endtask

  task automatic test_write_read();
    answer_t        answer;
    logic    [31:0] value;
    logic    [31:0] dropped;
    int             start_count;

    ir_scan(CodeRegacc);

    // Nothing launched since the TAP reset
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b0, 1'b0, 1'b0, '0, "first capture");
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b1, 1'b0, 1'b0, IdValue, "read of ID");

    for (int i = 0; i < 40; i++) begin
      value = $urandom;
      regacc(1'b1, AddrScratch, value, 2, answer);
      regacc(1'b0, AddrScratch, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, '0, "write answer");
      regacc(1'b0, AddrConst, '0, 2 + i % 3, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, value, "read back");
      regacc(1'b1, AddrId, $urandom, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, ConstValue, "read of a constant");
      regacc(1'b0, AddrScratch | 12'h1, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b1, 1'b0, '0, "write to a read-only register");
      regacc(1'b1, 12'h100, $urandom, 2, answer);
      expect_answer(answer, 1'b1, 1'b1, 1'b0, '0, "unaligned read");
      regacc(1'b0, AddrScratch, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b1, 1'b0, '0, "unmapped write");
      regacc(1'b0, AddrScratch, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, value, "read after refused writes");
    end

    // The shortest path captures busy and the request of that scan is dropped
    value   = $urandom;
    dropped = ~value;
    regacc(1'b1, AddrScratch, value, 0, answer);
    start_count = executed;
    regacc(1'b1, AddrScratch, dropped, 2, answer);
    expect_answer(answer, 1'b0, 1'b0, 1'b1, '0, "capture straight after Update-DR");
    check(executed == start_count + 1, "a scan that captured busy launched its request");
    regacc(1'b0, AddrScratch, '0, 2, answer);
    expect_answer(answer, 1'b1, 1'b0, 1'b0, '0, "answer of the write behind the dropped one");
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b1, 1'b0, 1'b0, value, "dropped write changed the register");

    // Polling with the same request until busy is captured as 0
    regacc(1'b1, AddrScratch, dropped, 0, answer);
    expect_answer(answer, 1'b1, 1'b0, 1'b0, IdValue, "read of ID before polling");
    do begin
      regacc(1'b0, AddrScratch, '0, 0, answer);
    end while (answer.busy);
    expect_answer(answer, 1'b1, 1'b0, 1'b0, '0, "polled write answer");
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b0, 1'b0, 1'b1, '0, "capture straight after the polled read");
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b1, 1'b0, 1'b0, dropped, "polled read");
    check(executed == start_count + 6, $sformatf("%0d accesses served", executed - start_count));

    // A TAP reset clears the answer
    tms_reset();
    ir_scan(CodeRegacc);
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b0, 1'b0, 1'b0, '0, "capture after the five-TMS reset");
  endtask

  // trst_ni or the five-TMS reset right after the launch of a write
  task automatic test_trst();
    answer_t        answer;
    logic    [31:0] value;
    logic    [31:0] previous;
    int             start_count;
    realtime        delay;

    check_completion = 1'b0;
    previous         = '0;
    for (int i = 0; i < 64; i++) begin
      ir_scan(CodeRegacc);
      value       = $urandom;
      start_count = executed;
      delay       = 0.25 * i;
      regacc(1'b1, AddrScratch, value, -1, answer);
      if (i % 8 == 7) begin
        repeat (5) clock_tms(1'b1);
        check(!answer.busy, "busy before the launch");
        check(done === 1'b0 && busy === 1'b0, "TAP side not cleared by the five-TMS reset");
        clock_tms(1'b0);
        at_select = 1'b0;
      end else begin
        #(delay);
        trst_ni = 1'b0;
        #3;
        check(done === 1'b0 && busy === 1'b0, "TAP side not cleared by trst_ni");
        check(tdo_en === 1'b0, "tdo_en_o high while trst_ni is low");
        trst_ni = 1'b1;
        @(posedge tck);
        enter_idle();
      end
      check_idle_core("after the TAP reset");
      check(executed <= start_count + 1, "write served twice");
      if (executed == start_count + 1) begin
        check(last_exec_we === 1'b1 && last_exec_wdata === value,
              "core side served something other than the write");
      end
      if (executed == start_count + 1) previous = value;

      // The answer is lost, the register shows whether the write was served
      ir_scan(CodeRegacc);
      regacc(1'b0, AddrScratch, '0, 2, answer);
      expect_answer(answer, 1'b0, 1'b0, 1'b0, '0, "capture after the TAP reset");
      regacc(1'b0, AddrId, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, previous, "register after the TAP reset");
      if (i == 0)
        check(executed == start_count + 2, "write served although trst_ni met its launch");
    end
  endtask

  // Five TMS ones from the edge that leaves Update-DR, so the controller is in
  // Test-Logic-Reset while the access may still be pending. The answer is lost,
  // the core side serves the access at most once and then stays idle, and a
  // write stands only when it was served.
  task automatic test_tms_reset_pending();
    answer_t        answer;
    logic    [31:0] value;
    logic    [31:0] previous;
    int             start_count;
    int             pending_seen;

    check_completion = 1'b0;
    previous         = '0;
    pending_seen     = 0;
    for (int i = 0; i < 48; i++) begin
      bit write;
      write = (i % 3) != 2;
      ir_scan(CodeRegacc);
      value       = $urandom;
      start_count = executed;
      regacc(write, AddrScratch, value, 0, answer);
      check(!answer.busy, "busy before the launch");
      clock_tms(1'b1);  // Select-IR-Scan
      clock_tms(1'b1);  // Test-Logic-Reset
      if (busy === 1'b1) pending_seen++;
      clock_tms(1'b1);
      clock_tms(1'b1);
      check(done === 1'b0 && busy === 1'b0 && error === 1'b0,
            "TAP side not cleared by the five-TMS reset");
      clock_tms(1'b0);
      at_select = 1'b0;
      check_idle_core("after the five-TMS reset");
      check(executed <= start_count + 1, "access served twice");
      if (executed == start_count + 1) begin
        check(last_exec_we === write && (!write || last_exec_wdata === value),
              "core side served something other than the access");
      end
      if (executed == start_count + 1 && write) previous = value;

      // IDCODE is selected, the answer is lost, and the scratch register shows
      // whether the write was served
      begin
        logic [63:0] out;
        scan(1'b0, 32, '0, out, 1);
        check(out[31:0] === SpecIdcode, $sformatf("IDCODE after the reset: %h", out[31:0]));
      end
      ir_scan(CodeRegacc);
      regacc(1'b0, AddrScratch, '0, 2, answer);
      expect_answer(answer, 1'b0, 1'b0, 1'b0, '0, "capture after the five-TMS reset");
      regacc(1'b0, AddrId, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, previous, "register after the five-TMS reset");
    end
    $display("REGACC still busy in Test-Logic-Reset in %0d of 48 accesses", pending_seen);
  endtask

  // rst_ni in the middle of a write, held low over a whole access, and
  // released in the edges just before a launch
  task automatic test_core_reset();
    answer_t        answer;
    logic    [31:0] value;
    int             start_count;
    realtime        delay;
    realtime        width;
    realtime        reset_time;
    int             served;

    ir_scan(CodeRegacc);
    access (1'b1, AddrScratch, 32'h1234_5678, answer);

    // Pulses of three widths at a sweep of delays after the launch
    check_completion = 1'b0;
    for (int i = 0; i < 72; i++) begin
      value       = $urandom;
      start_count = executed;
      delay       = 0.5 * (i % 24);
      width       = (i < 24) ? 3.0 : (i < 48) ? 30.0 : 200.0;
      regacc(1'b1, AddrScratch, value, -1, answer);
      #(delay);
      reset_time = $realtime;
      rst_ni     = 1'b0;
      #(width);
      rst_ni = 1'b1;
      repeat (6) clock_tms(1'b0);
      served = executed - start_count;
      check(served <= 1, "write served twice");
      if (served == 1) check(last_exec_time <= reset_time, "write served after the core reset");
      regacc(1'b0, AddrScratch, '0, 2, answer);
      check(answer.done === 1'b1 && answer.busy === 1'b0, "write met a core reset, no answer");
      if (answer.error) check(answer.data === '0, "error answer with data");
      if (!answer.error) check(served != 0, "no error although the write was not served");
      if (answer.error && width > 100.0 && delay < 1.0) begin
        check(served == 0, "write served although a long core reset met its launch");
      end
      regacc(1'b0, AddrId, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, '0, "register after the core reset");
      check(executed == start_count + served + 2, "accesses after the core reset not served");
    end

    // A whole access while rst_ni is low
    rst_ni      = 1'b0;
    start_count = executed;
    regacc(1'b1, AddrScratch, 32'hFFFF_0000, 2, answer);
    regacc(1'b0, AddrScratch, '0, 2, answer);
    expect_answer(answer, 1'b1, 1'b1, 1'b0, '0, "write while rst_ni is low");
    regacc(1'b0, AddrId, '0, 2, answer);
    expect_answer(answer, 1'b1, 1'b1, 1'b0, '0, "read while rst_ni is low");
    check(executed == start_count, "access served while rst_ni is low");

    // rst_ni rising just before the launch edge: the first two edges give an
    // error, the fourth and later are served
    check_completion = 1'b1;
    for (int edges_before = 1; edges_before <= 6; edges_before++) begin
      rst_ni = 1'b0;
      repeat (4) clock_tms(1'b0);
      start_count = executed;
      fork
        regacc(1'b0, AddrConst, '0, 2, answer);
        begin
          // A scan from Run-Test/Idle leaves Update-DR on its 50th edge
          repeat (50 - edges_before) @(posedge tck);
          #1;
          rst_ni = 1'b1;
        end
      join
      regacc(1'b0, AddrId, '0, 2, answer);
      if (edges_before <= 2) begin
        expect_answer(answer, 1'b1, 1'b1, 1'b0, '0, "launch on the first two edges after rst_ni");
        check(executed == start_count + 1, "access served although it was answered with an error");
      end else if (edges_before >= 4) begin
        expect_answer(answer, 1'b1, 1'b0, 1'b0, ConstValue, "launch on a later edge");
      end else begin
        check(answer.done === 1'b1 && answer.busy === 1'b0,
              "launch on the third edge after rst_ni, no answer");
      end
    end
  endtask

  // Scans that leave Shift for Pause and come back. A pause follows the shift
  // edge of every bit index set in pause_after, and pause_at_end adds one
  // between the last bit and Update, so Exit2 is left both ways. TDI toggles
  // while paused and must not reach the register.
  task automatic paused_scan(input bit ir, input int bits, input logic [63:0] data_in,
                             input logic [63:0] pause_after, input bit pause_at_end,
                             output logic [63:0] data_out);
    logic out_bit;
    logic en;
    data_out = '0;
    if (!at_select) clock_tms(1'b1);
    if (ir) clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tap(1'b0, 1'b0, out_bit, en);
    for (int i = 0; i < bits; i++) begin
      bit last;
      bit leave;
      last  = i == bits - 1;
      leave = last || pause_after[i];
      clock_tap(leave, data_in[i], out_bit, en);
      check(en === 1'b1, $sformatf("tdo_en_o low at shift bit %0d", i));
      data_out[i] = out_bit;
      if (leave && (!last || pause_at_end)) begin
        int cycles;
        cycles = 1 + (i % 4);
        clock_tap(1'b0, $urandom_range(0, 1), out_bit, en);
        check(en === 1'b0, $sformatf("tdo_en_o high in Exit1 after bit %0d", i));
        repeat (cycles) begin
          clock_tap(1'b0, $urandom_range(0, 1), out_bit, en);
          check(en === 1'b0, $sformatf("tdo_en_o high in Pause after bit %0d", i));
        end
        clock_tap(1'b1, $urandom_range(0, 1), out_bit, en);
        check(en === 1'b0, $sformatf("tdo_en_o high in Pause after bit %0d", i));
        // Exit2 goes back to Shift, or to Update after the last bit
        clock_tap(last, $urandom_range(0, 1), out_bit, en);
        check(en === 1'b0, $sformatf("tdo_en_o high in Exit2 after bit %0d", i));
      end else if (last) begin
        clock_tap(1'b1, 1'b0, out_bit, en);
        check(en === 1'b0, "tdo_en_o high in Exit1");
      end
    end
    clock_tms(1'b0);
    at_select = 1'b0;
    if (!ir) launch_time = $realtime;
  endtask

  task automatic test_pause();
    answer_t        answer;
    logic    [63:0] in;
    logic    [63:0] out;
    logic    [31:0] value;
    int             start_count;

    // BYPASS, then IDCODE through an instruction scan paused in its middle
    ir_scan(CodeBypass);
    paused_scan(1'b1, 4, 64'(CodeIdcode), 64'b0010, 1'b0, out);
    check(out[3:0] === SpecIrCapture, $sformatf("paused Capture-IR gave %b", out[3:0]));
    in = {$urandom, $urandom};
    paused_scan(1'b0, 40, in, 64'h0000_0000_8010_0080, 1'b1, out);
    check(out[31:0] === SpecIdcode, $sformatf("paused IDCODE scan gave %h", out[31:0]));
    check(out[39:32] === in[7:0], "paused IDCODE scan lost or added a bit");

    // Pauses after every instruction bit and before Update-IR
    paused_scan(1'b1, 4, 64'(CodeBypass), 64'b0111, 1'b1, out);
    check(out[3:0] === SpecIrCapture, $sformatf("paused Capture-IR gave %b", out[3:0]));
    in = {$urandom, $urandom};
    paused_scan(1'b0, 16, in, 64'b0001_0000_0001, 1'b0, out);
    check(out[0] === 1'b0, "BYPASS after a paused instruction scan did not capture 0");
    check(out[15:1] === in[14:0], "paused BYPASS scan is not one bit long");

    // A REGACC write paused in its data and before Update-DR launches once, at
    // Update-DR, with the bits shifted around the pauses
    ir_scan(CodeRegacc);
    for (int i = 0; i < 8; i++) begin
      value       = $urandom;
      start_count = executed;
      paused_scan(1'b0, RegaccBits, 64'({value, AddrScratch, 1'b1}), 64'(1) << (3 + 5 * i), 1'b1,
                  out);
      check(executed == start_count, "access served before its scan ended");
      repeat (2) clock_tms(1'b0);
      check(executed == start_count + 1, "paused write not served exactly once");
      regacc(1'b0, AddrConst, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, '0, "answer of the paused write");
      paused_scan(1'b0, RegaccBits, 64'({32'h0, AddrId, 1'b0}), 64'(1) << (12 + 4 * i), 1'b0, out);
      check(out[2:0] === 3'b001 && out[44:13] === ConstValue, $sformatf(
            "paused capture of the read of a constant: %h", out[44:0]));
      repeat (2) clock_tms(1'b0);
      regacc(1'b0, AddrId, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, IdValue, "read of ID launched by a paused scan");
      regacc(1'b0, AddrScratch, '0, 2, answer);
      regacc(1'b0, AddrId, '0, 2, answer);
      expect_answer(answer, 1'b1, 1'b0, 1'b0, value, "register written by a paused scan");
    end
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      abort("no +TEST given");
    end
    // Resets fall after time zero so that every flop sees an edge
    #0.5;
    rst_ni  = 1'b0;
    trst_ni = 1'b0;
    #(2.0 + 0.01 * real'($urandom_range(0, 999)));
    rst_ni  = 1'b1;
    trst_ni = 1'b1;
    repeat (4) @(posedge tck);
    trst_reset();
    case (test_name)
      "tap_unit_idcode": test_idcode();
      "tap_unit_bypass": test_bypass();
      "tap_unit_write_read": test_write_read();
      "tap_unit_trst_access": test_trst();
      "tap_unit_core_reset_access": test_core_reset();
      "tap_unit_tms_reset_pending": test_tms_reset_pending();
      "tap_unit_pause": test_pause();
      default: abort("unknown test");
    endcase
    repeat (4) @(posedge tck);
    $display("%0d checks of the test, %0d by the access tasks, %0d by the cycle monitors", checks,
             access_checks, monitor_checks);
    $display("%0d errors", errors);
    `ABR_VERDICT
  end

endmodule
