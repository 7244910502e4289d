// Programmable March elements, written from the register block and read by every lane's engine.
module abr_ucode_store
  import abr_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                       lock_i,
    input  logic                                       we_i,
    input  logic      [UcodeAddrW-1:0]                 addr_i,
    input  abr_elem_t                                  wdata_i,
    output abr_elem_t                                  rdata_o,
    output abr_elem_t                                  first_o,
    input  logic      [  NumPorts-1:0][UcodeAddrW-1:0] fetch_addr_i,
    output logic      [  NumPorts-1:0]                 fetch_grant_o,
    output abr_elem_t                                  fetch_elem_o
);

`ifndef ABR_ASSERT
  `define ABR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`endif

  // STORE
  abr_elem_t [UcodeProgDepth-1:0] elem_q;
  logic                           write;

  // A running engine reads the store, so a write then is dropped.
  assign write = we_i && !lock_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q <= '0;
    end else if (write) begin
      elem_q[addr_i] <= wdata_i;
    end
  end

  // REGISTER PORT
  assign rdata_o = elem_q[addr_i];

  // FETCH PORT
  // The lanes take the fetch port in turn, one per cycle. An engine needs the element
  // after its current one only at the end of the current one, at least 256 cycles after
  // it starts, so a turn every NumPorts cycles is enough. The first element of a program
  // is wired out directly, so a start never waits for a turn.
  logic [LaneW-1:0] turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (turn_q == LaneW'(NumPorts - 1)) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_grant
    assign fetch_grant_o[p] = (turn_q == LaneW'(p));
  end

  logic [UcodeAddrW-1:0] fetch_addr;

  always_comb begin
    fetch_addr = fetch_addr_i[0];
    for (int unsigned p = 1; p < NumPorts; p++) begin
      if (fetch_grant_o[p]) fetch_addr = fetch_addr_i[p];
    end
  end

  assign fetch_elem_o = elem_q[fetch_addr];
  assign first_o      = elem_q[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  `ABR_ASSERT(HeldWhileLocked, lock_i |=> $stable(elem_q))
  `ABR_ASSERT(WriteReadBack, write ##1 addr_i == $past(addr_i) |-> rdata_o == $past(wdata_i))
  `ABR_ASSERT(OneGrant, $onehot(fetch_grant_o))
  `ABR_ASSERT(TurnInRange, int'(turn_q) < int'(NumPorts))
`endif

endmodule
