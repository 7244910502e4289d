// Per-group command registers that pass the serving lane's command to the group's collars.
`include "abr_assert.svh"

module abr_group_cmd
  import abr_pkg::*;
#(
    parameter int unsigned NumLanes = 2
) (
    input  logic                                clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  abr_cmd_t [ NumLanes-1:0]            lane_cmd_i,
    input  logic     [NumGroups-1:0]            active_i,
    input  logic     [NumGroups-1:0][LaneW-1:0] lane_i,
    output abr_cmd_t [NumGroups-1:0]            cmd_o
);

  abr_cmd_t [NumGroups-1:0] cmd_d;
  abr_cmd_t [NumGroups-1:0] cmd_q;

  always_comb begin
    cmd_d = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int l = 0; l < NumLanes; l++) begin
        if (active_i[g] && lane_i[g] == LaneW'(l)) begin
          cmd_d[g] = lane_cmd_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign cmd_o = cmd_q;

  // ASSERTIONS
  for (genvar g = 0; g < NumGroups; g++) begin : g_check
    `ABR_ASSERT(LaneExists_A, active_i[g] |-> int'(lane_i[g]) < NumLanes)
    `ABR_ASSERT(IdleIsZero_A, !active_i[g] |=> cmd_o[g] == '0)
  end

endmodule
