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
    input  logic      [  NumPorts-1:0][UcodeAddrW-1:0] fetch_addr_i,
    output abr_elem_t [  NumPorts-1:0]                 fetch_elem_o
);

`ifndef ABR_ASSERT
  `define ABR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`endif

  // STORE
  // The elements carry no reset. An element not written since reset has its valid bit
  // low and reads as zero, the reset value of UC_DATA.
  abr_elem_t [UcodeProgDepth-1:0] elem_q;
  logic      [UcodeProgDepth-1:0] valid_q;
  logic                           write;

  // A running engine reads the store, so a write then is dropped.
  assign write = we_i && !lock_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (write) begin
      valid_q[addr_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      elem_q[addr_i] <= wdata_i;
    end
  end

  // READ PORTS
  assign rdata_o = valid_q[addr_i] ? elem_q[addr_i] : '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign fetch_elem_o[p] = valid_q[fetch_addr_i[p]] ? elem_q[fetch_addr_i[p]] : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  `ABR_ASSERT(HeldWhileLocked, lock_i |=> $stable(elem_q) && $stable(valid_q))
  `ABR_ASSERT(WriteReadBack, write ##1 addr_i == $past(addr_i) |-> rdata_o == $past(wdata_i))
`endif

endmodule
