// Register-access bridge from the TCK domain into the core clock and back.
`include "abr_assert.svh"

module abr_tap_bridge
  import abr_tap_pkg::*;
(
    // TCK domain
    input  logic                        tck_i,
    // The assertions sample the resets in disable iff, which Verilator counts as
    // a synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        tap_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        tap_reset_i,
    input  logic                        launch_i,
    input  abr_tap_req_t                req_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic                        error_o,
    output logic         [TapDataW-1:0] rdata_o,
    // Core domain
    input  logic                        clk_i,
    // Also carried to the TCK domain as the core's up flag
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                        reg_req_o,
    output logic                        reg_we_o,
    output logic         [TapAddrW-1:0] reg_addr_o,
    output logic         [TapDataW-1:0] reg_wdata_o,
    input  logic                        reg_done_i,
    input  logic         [TapDataW-1:0] reg_rdata_i,
    input  logic                        reg_err_i
);

  // TCK SIDE
  // A four-phase handshake. The request stays high until the core answers or
  // is seen in reset, and a new request waits until the last answer has fallen.
  // An access launched while the core is seen in reset is answered at once with
  // an error, and no request is raised while the core is seen in reset, so an
  // access answered with an error is never served after the reset.
  abr_tap_req_t hold_q;  // qualified by request_q
  logic         pending_q;
  logic         request_q;
  logic         done_q;
  logic         error_q;
  logic         ack_sync;
  logic         core_up_sync;
  logic         ack_q;
  logic         fault_q;
  logic         answer_err_q;
  logic         answer_error;

  // CDC: the core's answer level into TCK. It resets high so that after a TAP
  // reset no request is raised before an answer still up from an abandoned
  // access has been seen to fall.
  abr_sync2 #(
      .ResetValue(1'b1)
  ) u_sync_ack (
      .clk_i (tck_i),
      .rst_ni(tap_rst_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  // CDC: the core's synchronized reset, low while the core is in reset
  abr_sync2 u_sync_core_up (
      .clk_i (tck_i),
      .rst_ni(tap_rst_ni),
      .d_i   (rst_ni),
      .q_o   (core_up_sync)
  );

  // CDC: the answer's error flags are read only while ack_sync is high, when
  // the core holds them.
  assign answer_error = answer_err_q | fault_q;

  always_ff @(posedge tck_i) begin
    if (launch_i) begin
      hold_q <= req_i;
    end
  end

  always_ff @(posedge tck_i or negedge tap_rst_ni) begin
    if (!tap_rst_ni) begin
      pending_q <= 1'b0;
      request_q <= 1'b0;
      done_q    <= 1'b0;
      error_q   <= 1'b0;
    end else if (tap_reset_i) begin
      pending_q <= 1'b0;
      request_q <= 1'b0;
      done_q    <= 1'b0;
      error_q   <= 1'b0;
    end else if (launch_i) begin
      pending_q <= core_up_sync;
      request_q <= core_up_sync && !ack_sync;
      done_q    <= !core_up_sync;
      error_q   <= !core_up_sync;
    end else if (pending_q && !core_up_sync) begin
      pending_q <= 1'b0;
      request_q <= 1'b0;
      done_q    <= 1'b1;
      error_q   <= 1'b1;
    end else if (request_q && ack_sync) begin
      pending_q <= 1'b0;
      request_q <= 1'b0;
      done_q    <= 1'b1;
      error_q   <= answer_error;
    end else if (pending_q && !ack_sync) begin
      request_q <= 1'b1;
    end
  end

  assign busy_o  = pending_q;
  assign done_o  = done_q;
  assign error_o = error_q;

  // CDC: the read data is held by the core from its answer until the next
  // request, and done_q rises only after the answer was seen.
  logic [TapDataW-1:0] answer_rdata_q;

  assign rdata_o = answer_rdata_q & {TapDataW{done_q & !error_q & !hold_q.write}};

  // CORE SIDE
  // A request found high when the core leaves reset was raised before the
  // reset, so it is answered with the fault flag instead of being served.
  logic request_sync;
  logic armed;
  logic seen_q;
  logic issue;
  logic owed;

  // CDC: the request level into the core clock
  abr_sync2 u_sync_request (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (request_q),
      .q_o   (request_sync)
  );

  // High once request_sync shows the request rather than its reset value
  abr_sync2 u_sync_armed (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (armed)
  );

  assign issue = request_sync && !seen_q;

  // A request that met an APB access phase is seen but not yet acknowledged in
  // the next cycle, and stays up for that cycle even if a TAP reset has already
  // dropped request_sync, so the register block always serves it.
  assign owed  = seen_q && !ack_q && !fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q  <= 1'b1;
      ack_q   <= 1'b0;
      fault_q <= 1'b1;
    end else begin
      if (armed) begin
        seen_q <= request_sync;
      end
      // The register block answers in the cycle of the request or, behind an
      // APB access, in the next one, when seen_q is already set.
      ack_q <= request_sync && (seen_q || reg_done_i);
      if (issue) begin
        fault_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_done_i) begin
      answer_rdata_q <= reg_rdata_i;
      answer_err_q   <= reg_err_i;
    end
  end

  // CDC: the request fields are held by the TCK side from the launch until
  // the answer, so they are stable whenever request_sync is high.
  assign reg_req_o   = issue || owed;
  assign reg_we_o    = hold_q.write;
  assign reg_addr_o  = hold_q.addr;
  assign reg_wdata_o = hold_q.wdata;

  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT_CLK(LaunchIdle_A, tck_i, tap_rst_ni, launch_i |-> !pending_q)
  `ABR_ASSERT_CLK(RequestPending_A, tck_i, tap_rst_ni, request_q |-> pending_q)
  `ABR_ASSERT_CLK(RequestHeld_A, tck_i, tap_rst_ni,
                  request_q && !ack_sync && !tap_reset_i && core_up_sync |=> request_q && $stable
                  (hold_q))
  `ABR_ASSERT_CLK(DoneIdle_A, tck_i, tap_rst_ni, done_q |-> !pending_q)
  `ABR_ASSERT(IssueArmed_A, issue |-> armed)
  `ABR_ASSERT(AnswerInTime_A, issue && !reg_done_i |=> reg_done_i)
  `ABR_ASSERT(DoneRequested_A, reg_done_i |-> reg_req_o)
  `ABR_ASSERT(OwedOnce_A, owed |-> $past(issue) && !$past(reg_done_i))
  `ABR_ASSERT(AckRequested_A, ack_q |-> $past(request_sync))
  /* verilator lint_on SYNCASYNCNET */

  // Four-phase handshake
  // A new request waits for the last answer to fall, the core holds its
  // answer while the request stays up and drops it once the request falls,
  // and the request fields hold while the core sees the request.
  /* verilator lint_off SYNCASYNCNET */
  `ABR_ASSERT_CLK(RequestAfterAnswerFell_A, tck_i, tap_rst_ni, $rose(request_q) |-> !$past(ack_sync
                                                                                              ))
  `ABR_ASSERT(AnswerHeldWhileRequested_A, ack_q && request_sync |=> ack_q)
  `ABR_ASSERT(AnswerFallsAfterRequest_A, ack_q && !request_sync |=> !ack_q)
  `ABR_ASSERT(NoAccessWhileAnswered_A, ack_q |-> !reg_req_o)
  `ABR_ASSERT(FieldsHeldWhileRequested_A, request_sync |=> !request_sync || $stable
                                          ({reg_we_o, reg_addr_o, reg_wdata_o}))
  /* verilator lint_on SYNCASYNCNET */

endmodule
