// Fuse controller: power-up read of the fuse store and repair-loaded status.
`ifndef ABR_ASSERT
`ifdef ABR_SYNTH
`define ABR_ASSERT(name, prop)
`else
`define ABR_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif
`endif

module abr_fuse_ctrl
  import abr_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // Fuse macro
    output logic         [ 6:0] fuse_addr_o,
    output logic                fuse_rd_o,
    output logic                fuse_prog_o,
    output logic         [31:0] fuse_wdata_o,
    input  logic         [31:0] fuse_rdata_i,
    // Repair bus source
    output abr_bus_req_t        bus_req_o,
    input  logic                bus_gnt_i,
    input  logic                bus_rsp_valid_i,
    input  abr_bus_rsp_t        bus_rsp_i,
    // Status
    output logic                loaded_o,
    output logic                busy_o,
    output logic         [15:0] powerup_cycles_o
);

  localparam int unsigned FuseWords = 128;
  localparam int unsigned FuseAddrW = 7;

  typedef enum logic [1:0] {
    PhRead,
    PhLast,
    PhData,
    PhLoaded
  } phase_e;

  phase_e phase_d, phase_q;
  logic [FuseAddrW-1:0] next_d, next_q;
  logic [FuseAddrW-1:0] addr_d, addr_q;
  logic rd_d, rd_q;
  logic [15:0] cycles_d, cycles_q;

  // POWER-UP READ
  always_comb begin
    phase_d = phase_q;
    next_d  = next_q;
    addr_d  = addr_q;
    rd_d    = 1'b0;

    unique case (phase_q)
      PhRead: begin
        rd_d   = 1'b1;
        addr_d = next_q;
        next_d = next_q + 1'b1;
        if (next_q == FuseAddrW'(FuseWords - 1)) phase_d = PhLast;
      end
      PhLast:  phase_d = PhData;
      PhData:  phase_d = PhLoaded;
      default: ;
    endcase
  end

  // POWER-UP CYCLE COUNT
  always_comb begin
    cycles_d = cycles_q;
    if (phase_q != PhLoaded && cycles_q != '1) cycles_d = cycles_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PhRead;
      next_q   <= '0;
      addr_q   <= '0;
      rd_q     <= 1'b0;
      cycles_q <= '0;
    end else begin
      phase_q  <= phase_d;
      next_q   <= next_d;
      addr_q   <= addr_d;
      rd_q     <= rd_d;
      cycles_q <= cycles_d;
    end
  end

  assign fuse_addr_o      = addr_q;
  assign fuse_rd_o        = rd_q;
  assign loaded_o         = phase_q == PhLoaded;
  assign busy_o           = phase_q != PhLoaded;
  assign powerup_cycles_o = cycles_q;

  // Record decode, broadcast and programming are not built, so the words read
  // are dropped and the bus request stays idle.
  assign fuse_prog_o      = 1'b0;
  assign fuse_wdata_o     = '0;
  assign bus_req_o        = '0;

  /* verilator lint_off UNUSED */
  // Inputs of the decode and broadcast path, which is not built yet
  logic unused;
  assign unused = ^{fuse_rdata_i, bus_gnt_i, bus_rsp_valid_i, bus_rsp_i};
  /* verilator lint_on UNUSED */

  // ASSERTIONS
  `ABR_ASSERT(ReadOrder_A, fuse_rd_o |=> !fuse_rd_o || fuse_addr_o == $past(fuse_addr_o) + 1'b1)
  `ABR_ASSERT(ReadOnlyBeforeLoaded_A, fuse_rd_o |-> !loaded_o)
  `ABR_ASSERT(NoProgram_A, !fuse_prog_o)
  `ABR_ASSERT(NoBusRequest_A, !bus_req_o.valid)

endmodule
