// Microcode store of the built-in programs and the programmable elements, read by every lane.
`include "abr_assert.svh"

module abr_ucode_store
  import abr_pkg::*;
#(
    parameter int unsigned NumPorts = 2
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  abr_algo_e                                  algo_i,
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

  // PROGRAMMABLE ELEMENTS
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

  // READ PORT
  // One multiplexer reads the elements for the register block and for every lane. The
  // register block reads the element at its address from rdata_q, which follows every
  // write. When the address changes, the port serves the register block in that cycle,
  // so a read right after a UC_ADDR write already sees the element. Otherwise the lanes
  // take the port in turn, one per cycle, and a cycle taken by the register block delays
  // the turn without skipping it. An engine needs the element after its current one only
  // at the end of the current one, at least 256 cycles after it starts, so a turn every
  // few cycles is enough even when UC_ADDR changes every other cycle. The turn holds
  // while no engine runs.
  logic      [UcodeAddrW-1:0] addr_seen_q;
  abr_elem_t                  rdata_q;
  logic                       reg_turn;
  logic      [     LaneW-1:0] turn_q;
  logic      [UcodeAddrW-1:0] fetch_addr;
  logic      [UcodeAddrW-1:0] port_addr;
  abr_elem_t                  port_elem;

  assign reg_turn = (addr_i != addr_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (reg_turn || !lock_i) begin
      turn_q <= turn_q;
    end else if (turn_q == LaneW'(NumPorts - 1)) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_grant
    assign fetch_grant_o[p] = !reg_turn && (turn_q == LaneW'(p));
  end

  always_comb begin
    fetch_addr = fetch_addr_i[0];
    for (int unsigned p = 1; p < NumPorts; p++) begin
      if (turn_q == LaneW'(p)) fetch_addr = fetch_addr_i[p];
    end
  end

  assign port_addr = reg_turn ? addr_i : fetch_addr;
  assign port_elem = elem_q[port_addr];

  // Both reset to zero like UC_ADDR and the elements.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_seen_q <= '0;
      rdata_q     <= '0;
    end else begin
      addr_seen_q <= addr_i;
      if (write) begin
        rdata_q <= wdata_i;
      end else if (reg_turn) begin
        rdata_q <= port_elem;
      end
    end
  end

  assign rdata_o = reg_turn ? port_elem : rdata_q;

  // BUILT-IN PROGRAMS
  // Selections 5 to 7 are refused by the register block and run the programmable area.
  abr_elem_t rom_elem;
  abr_elem_t rom_first;

  abr_ucode_rom u_rom (
      .algo_i(algo_i),
      .addr_i(fetch_addr),
      .elem_o(rom_elem)
  );

  abr_ucode_rom u_rom_first (
      .algo_i(algo_i),
      .addr_i('0),
      .elem_o(rom_first)
  );

  assign fetch_elem_o = algo_i[2] ? port_elem : rom_elem;
  assign first_o      = algo_i[2] ? elem_q[0] : rom_first;

  // ASSERTIONS
  `ABR_ASSERT(HeldWhileLocked_A, lock_i |=> $stable(elem_q))
  `ABR_ASSERT(ReadBack_A, rdata_o == elem_q[addr_i])
  `ABR_ASSERT(AtMostOneGrant_A, $onehot0(fetch_grant_o))
  `ABR_ASSERT(TurnInRange_A, int'(turn_q) < int'(NumPorts))
  `ABR_ASSERT(TurnHeldUnlocked_A, !lock_i |=> $stable(turn_q))

  // Built-in programs
  // The program table is combinational, so its elements are checked here.
  `ABR_ASSERT(
      BuiltInOpsInRange_A,
      rom_elem.num_ops inside {[3'd1 : 3'(MaxElemOps)]} && rom_first.num_ops inside {[3'd1 : 3'(MaxElemOps)]})
  `ABR_ASSERT(BuiltInFirstNotLast_A, !algo_i[2] |-> !rom_first.last)

endmodule
