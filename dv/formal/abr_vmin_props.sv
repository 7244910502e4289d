// Proof harness of the Vmin sweep: regulator handshake and commit.
module abr_vmin_props
  import abr_pkg::*;
  import abr_vmin_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input abr_vmin_ctrl_t               ctrl_i,
    input logic                         start_i,
    input logic                         stop_i,
    input logic           [NumMems-1:0] mem_en_i,
    input logic           [   MemW-1:0] mem_sel_i,
    input logic                         run_done_i,
    input logic                         run_stopped_i,
    input logic           [NumMems-1:0] mem_done_i,
    input logic           [NumMems-1:0] mem_fail_i,
    input logic                         ack_i
);

  // UNIT
  // The properties and their invariants are bound into the unit
  // (abr_vmin_sva). Every input is free: the settings may change in any
  // cycle, the scheduler may end a run at any time and the acknowledge may
  // do anything, so the properties hold whatever the regulator does.
  /* verilator lint_off PINCONNECTEMPTY */
  abr_vmin u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl_i),
      .start_i      (start_i),
      .stop_i       (stop_i),
      .mem_en_i     (mem_en_i),
      .mem_sel_i    (mem_sel_i),
      .entry_o      (),
      .status_o     (),
      .done_o       (),
      .busy_o       (),
      .nominal_o    (),
      .run_start_o  (),
      .run_stop_o   (),
      .run_mem_en_o (),
      .run_done_i   (run_done_i),
      .run_stopped_i(run_stopped_i),
      .mem_done_i   (mem_done_i),
      .mem_fail_i   (mem_fail_i),
      .req_o        (),
      .level_o      (),
      .ack_i        (ack_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  // The proof starts in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  InitialReset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

endmodule
