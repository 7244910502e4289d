// Round-robin arbiter and registered broadcast of repair records to every repair register.
`include "abr_assert.svh"

module abr_repair_bus
  import abr_pkg::*;
#(
    parameter int unsigned NumSources = 4,
    parameter int unsigned NumTargets = NumMems + NumTagGroups
) (
    input  logic                          clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  abr_bus_req_t [NumSources-1:0] req_i,
    output logic         [NumSources-1:0] gnt_o,
    output abr_bus_req_t                  bus_o,
    input  abr_bus_rsp_t [NumTargets-1:0] rsp_i,
    output logic         [NumSources-1:0] rsp_valid_o,
    output abr_bus_rsp_t                  rsp_o,
    input  logic                          lock_i
);

  localparam int unsigned SrcW = (NumSources > 1) ? $clog2(NumSources) : 1;

  // ARBITER
  // The search starts one past the source granted last, so every requester is
  // reached within NumSources grants. Both terms of the sum are at most
  // NumSources, so one subtraction wraps it.
  logic [NumSources-1:0] req_valid;
  logic [      SrcW-1:0] last_q;
  logic [      SrcW-1:0] pick;
  logic                  pick_valid;

  for (genvar s = 0; s < NumSources; s++) begin : g_req
    assign req_valid[s] = req_i[s].valid;
  end

  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    for (int step = NumSources; step >= 1; step--) begin
      logic [SrcW:0] source;
      source = (SrcW + 1)'(last_q) + (SrcW + 1)'(step);
      if (source >= (SrcW + 1)'(NumSources)) begin
        source -= (SrcW + 1)'(NumSources);
      end
      if (req_valid[source[SrcW-1:0]]) begin
        pick       = source[SrcW-1:0];
        pick_valid = !lock_i;
      end
    end
  end

  always_comb begin
    gnt_o = '0;
    if (pick_valid) begin
      gnt_o[pick] = 1'b1;
    end
  end

  // BROADCAST
  abr_bus_req_t            bus_q;
  logic         [SrcW-1:0] bus_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q    <= '0;
      bus_q     <= '0;
      bus_src_q <= '0;
    end else begin
      bus_q.valid <= pick_valid;
      if (pick_valid) begin
        last_q    <= pick;
        bus_q     <= req_i[pick];
        bus_src_q <= pick;
      end
    end
  end

  assign bus_o = bus_q;

  // ANSWER
  abr_bus_rsp_t                  rsp_any;
  abr_bus_rsp_t                  rsp_q;
  logic         [NumSources-1:0] rsp_valid_q;

  always_comb begin
    rsp_any = '0;
    for (int t = 0; t < NumTargets; t++) begin
      rsp_any = rsp_any | rsp_i[t];
    end
    rsp_any.refuse = rsp_any.refuse || !rsp_any.hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q       <= '0;
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (bus_q.valid) begin
        rsp_q                  <= rsp_any;
        rsp_valid_q[bus_src_q] <= 1'b1;
      end
    end
  end

  assign rsp_o       = rsp_q;
  assign rsp_valid_o = rsp_valid_q;

  // ASSERTIONS
  `ABR_ASSERT(GrantOneHot_A, $onehot0(gnt_o))
  `ABR_ASSERT(GrantToRequester_A, (gnt_o & ~req_valid) == '0)
  `ABR_ASSERT(NoGrantWhileLocked_A, lock_i |-> gnt_o == '0)
  `ABR_ASSERT(AnswerAfterBroadcast_A, bus_q.valid |=> $onehot(rsp_valid_o))
  `ABR_ASSERT(AnswerOnlyAfterBroadcast_A, !bus_q.valid |=> rsp_valid_o == '0)

  for (genvar s = 0; s < NumSources; s++) begin : g_check
    `ABR_ASSERT(RequestHeld_A, req_i[s].valid && !gnt_o[s] |=> req_i[s].valid && $stable(req_i[s]))
  end

`ifndef ABR_SYNTH
  // Unlocked cycles a request has waited, for the fairness bound
  logic [NumSources-1:0][SrcW:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (!req_i[s].valid || gnt_o[s]) begin
          wait_q[s] <= '0;
        end else if (!lock_i) begin
          wait_q[s] <= wait_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_fair
    `ABR_ASSERT(GrantWithinSources_A, int'(wait_q[s]) < NumSources)
  end
`endif

  // Answers
  // A granted record is answered to its source two cycles after the grant.
  for (genvar s = 0; s < NumSources; s++) begin : g_answer_check
    `ABR_ASSERT(AnswerAfterGrant_A, gnt_o[s] |-> ##2 rsp_valid_o[s])
    `ABR_ASSERT(AnswerOnlyToGrantee_A, rsp_valid_o[s] |-> $past(gnt_o[s], 2))
  end

endmodule
