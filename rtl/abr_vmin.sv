// Vmin sweep sequencer, regulator handshake and per-memory log.
`include "abr_assert.svh"

module abr_vmin
  import abr_pkg::*;
  import abr_vmin_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register block
    input  abr_vmin_ctrl_t                    ctrl_i,
    input  logic                              start_i,
    input  logic                              stop_i,
    input  logic             [   NumMems-1:0] mem_en_i,
    input  logic             [      MemW-1:0] mem_sel_i,
    output abr_vmin_entry_t                   entry_o,
    output abr_vmin_status_t                  status_o,
    output logic                              done_o,
    output logic                              busy_o,
    output logic                              nominal_o,
    // Scheduler, through the start multiplexer
    output logic                              run_start_o,
    output logic                              run_stop_o,
    output logic             [   NumMems-1:0] run_mem_en_o,
    input  logic                              run_done_i,
    input  logic                              run_stopped_i,
    input  logic             [   NumMems-1:0] mem_done_i,
    input  logic             [   NumMems-1:0] mem_fail_i,
    // Regulator
    output logic                              req_o,
    output logic             [VminLevelW-1:0] level_o,
    input  logic                              ack_i
);

  // IDLE BODY
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rst_ni, ctrl_i, start_i, stop_i, mem_en_i, mem_sel_i, run_done_i,
                    run_stopped_i, mem_done_i, mem_fail_i, ack_i};
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_o = '0;
  assign status_o = '{nominal: 1'b1, step: VminStepIdle, outcome: VminOutNone, default: '0};
  assign done_o = 1'b0;
  assign busy_o = 1'b0;
  assign nominal_o = 1'b1;
  assign run_start_o = 1'b0;
  assign run_stop_o = 1'b0;
  assign run_mem_en_o = '0;
  assign req_o = 1'b0;
  assign level_o = '0;

endmodule
