// Run control: group launch under the power budget and per-memory status.
`include "abr_assert.svh"

module abr_scheduler
  import abr_pkg::*;
#(
    parameter int unsigned NumLanes = 2,
    localparam int unsigned CyclesW = abr_reg_pkg::AnalysisCyclesCyclesWidth  // analysis cycle count
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               rst_macro_ni,
    // Register block
    input  logic                                               start_i,
    input  logic                                               stop_i,
    input  abr_run_cfg_t                                       cfg_i,
    input  logic          [        MemW-1:0]                   mem_sel_i,
    output abr_run_cfg_t                                       run_cfg_o,
    output logic                                               busy_o,
    output logic                                               stopped_o,
    output logic                                               run_done_o,
    output logic                                               unrep_o,
    output logic          [     NumMems-1:0]                   done_o,
    output logic          [     NumMems-1:0]                   fail_o,
    output abr_mem_info_t                                      mem_info_o,
    output logic          [     CyclesW-1:0]                   analysis_cycles_o,
    // Collars and group command registers
    output logic          [     NumMems-1:0]                   test_mode_o,
    output logic          [     NumMems-1:0]                   sel_o,
    output logic          [   NumGroups-1:0]                   group_active_o,
    output logic          [   NumGroups-1:0][       LaneW-1:0] group_lane_o,
    // Lanes
    output logic          [    NumLanes-1:0]                   launch_o,
    output logic          [MemsPerGroup-1:0]                   launch_en_o,
    output logic          [ LaunchSizeW-1:0]                   launch_size_o,
    output logic                                               lane_stop_o,
    output logic          [    NumLanes-1:0][      GroupW-1:0] lane_group_o,
    input  logic          [    NumLanes-1:0]                   lane_busy_i,
    input  logic          [    NumLanes-1:0]                   lane_finish_i,
    input  logic          [    NumLanes-1:0]                   lane_abort_i,
    input  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_sel_i,
    input  logic          [    NumLanes-1:0][MemsPerGroup-1:0] lane_wr_i,
    input  abr_mem_info_t [    NumLanes-1:0][MemsPerGroup-1:0] lane_info_i,
    input  logic          [    NumLanes-1:0]                   lane_unrep_i,
    input  logic          [    NumLanes-1:0]                   lane_ana_valid_i,
    input  logic          [    NumLanes-1:0][     CyclesW-1:0] lane_ana_cycles_i,
    // Run-time repair
    input  logic                                               ecc_launch_i,
    input  logic          [      GroupW-1:0]                   ecc_group_i,
    input  logic                                               ecc_stop_i,
    output logic                                               lane_log_o,
    // ROM and CAM tests, group 12
    output logic                                               rc_start_o,
    output logic          [  NumRcInsts-1:0]                   rc_en_o,
    output logic                                               rc_stop_o,
    // Read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                               rc_busy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               rc_done_i
);

  localparam int unsigned SizeW = LaunchSizeW;

  localparam abr_mem_info_t RunningInfo = '{state: StRunning, default: '0};

  // RUN STATE
  logic                                         busy_q;
  logic                                         stop_q;
  logic                                         stopped_q;
  logic                                         run_done_q;
  logic                                         unrep_q;
  abr_run_cfg_t                                 cfg_q;
  logic          [      GroupW-1:0]             next_q;
  logic          [   NumGroups-1:0]             active_q;
  logic          [   NumGroups-1:0][ LaneW-1:0] group_lane_q;
  logic          [    NumLanes-1:0][GroupW-1:0] lane_group_q;
  logic          [    NumLanes-1:0][ SizeW-1:0] lane_need_q;
  logic          [    NumLanes-1:0]             launch_q;
  logic          [MemsPerGroup-1:0]             launch_en_q;
  logic          [       SizeW-1:0]             launch_size_q;
  abr_mem_info_t [     NumMems-1:0]             info_q;
  logic          [     NumMems-1:0]             done_q;
  logic          [     CyclesW-1:0]             ana_max_q;
  logic                                         log_q;  // lane 0 runs a run-time repair
  logic                                         rc_start_q;
  logic                                         rc_active_q;  // group 12 holds its budget charge

  // LAUNCH DECISION
  logic                                         more_groups;
  logic          [MemsPerGroup-1:0]             group_en;
  logic          [       SizeW-1:0]             en_count;
  logic          [        MemW-1:0]             budget;
  logic          [        MemW-1:0]             used;
  logic          [        MemW-1:0]             headroom;
  logic          [       SizeW-1:0]             need;
  logic          [    NumLanes-1:0]             lane_free;
  logic          [       LaneW-1:0]             free_lane;
  logic                                         any_free;
  logic                                         skip;
  logic                                         launch;
  logic                                         lanes_idle;
  logic                                         rc_next;
  logic                                         rc_launch;
  logic                                         run_end;

  assign more_groups = next_q < GroupW'(NumGroups);
  assign group_en    = more_groups ? cfg_q.mem_en[next_q*MemsPerGroup+:MemsPerGroup] : '0;
  assign budget      = cfg_i.budget;

  always_comb begin
    en_count = '0;
    for (int s = 0; s < MemsPerGroup; s++) en_count += SizeW'(group_en[s]);
  end

  always_comb begin
    used = MemW'(rc_active_q);
    for (int l = 0; l < NumLanes; l++) used += MemW'(lane_need_q[l]);
  end

  assign headroom = (budget > used) ? budget - used : '0;
  assign need     = (MemW'(en_count) > budget) ? SizeW'(budget) : en_count;

  always_comb begin
    lane_free = '0;
    free_lane = '0;
    any_free  = 1'b0;
    for (int l = 0; l < NumLanes; l++) lane_free[l] = lane_need_q[l] == '0 && !lane_busy_i[l];
    lane_free[0] &= !log_q;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (lane_free[l]) begin
        free_lane = LaneW'(l);
        any_free  = 1'b1;
      end
    end
  end

  // A stop in the same cycle wins over a launch.
  assign skip = busy_q && more_groups && en_count == '0;
  assign launch = busy_q && !stop_q && !stop_i && more_groups && en_count != '0 &&
                  MemW'(need) <= headroom && any_free;

  // GROUP 12
  // The ROM and CAM tests follow the SRAM groups when the run enables any.
  // They take one memory of the budget and no lane, and a stop in the same
  // cycle wins here too.
  assign rc_next = next_q == GroupW'(NumGroups) && cfg_q.rc_en != '0;
  assign rc_launch = busy_q && !stop_q && !stop_i && rc_next && headroom != '0;

  assign lanes_idle = lane_need_q == '0 && lane_busy_i == '0;
  assign run_end = busy_q && (stop_q || !(more_groups || rc_next)) && lanes_idle &&
                   launch_q == '0 && !rc_active_q;

  // GROUP AND LANE OWNERSHIP
  // A lane in log mode owns its group, but what it reports leaves the run's
  // status, summaries and figures alone.
  logic [NumGroups-1:0][NumLanes-1:0] owner;
  logic [NumGroups-1:0]               group_finish;
  logic [NumGroups-1:0]               group_abort;
  logic [NumGroups-1:0]               group_log;
  logic [ NumLanes-1:0]               run_lane;

  assign run_lane = ~NumLanes'(log_q);

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_finish[g] = 1'b0;
      group_abort[g]  = 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        owner[g][l] = active_q[g] && group_lane_q[g] == LaneW'(l);
        group_finish[g] |= owner[g][l] && lane_finish_i[l];
        group_abort[g] |= owner[g][l] && lane_abort_i[l];
      end
      group_log[g] = log_q && owner[g][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      stop_q        <= 1'b0;
      stopped_q     <= 1'b0;
      run_done_q    <= 1'b0;
      next_q        <= '0;
      lane_group_q  <= '0;
      lane_need_q   <= '0;
      launch_q      <= '0;
      launch_en_q   <= '0;
      launch_size_q <= '0;
      rc_start_q    <= 1'b0;
      rc_active_q   <= 1'b0;
    end else begin
      run_done_q <= run_end;
      launch_q   <= '0;
      rc_start_q <= rc_launch;

      if (start_i && !busy_q) begin
        busy_q    <= 1'b1;
        stop_q    <= 1'b0;
        stopped_q <= 1'b0;
        next_q    <= '0;
      end

      if (busy_q && stop_i) stop_q <= 1'b1;

      if (skip) next_q <= next_q + 1'b1;

      if (rc_launch) begin
        next_q      <= next_q + 1'b1;
        rc_active_q <= 1'b1;
      end
      if (rc_done_i) rc_active_q <= 1'b0;

      if (launch) begin
        next_q                  <= next_q + 1'b1;
        lane_group_q[free_lane] <= next_q;
        lane_need_q[free_lane]  <= need;
        launch_en_q             <= group_en;
        launch_size_q           <= need;
      end

      // The whole group goes to lane 0, which every run leaves idle.
      if (ecc_launch_i) begin
        lane_group_q[0] <= ecc_group_i;
        launch_q[0]     <= 1'b1;
        launch_en_q     <= '1;
        launch_size_q   <= SizeW'(MemsPerGroup);
      end

      for (int l = 0; l < NumLanes; l++) begin
        if (launch && free_lane == LaneW'(l)) launch_q[l] <= 1'b1;
        if (lane_finish_i[l] || lane_abort_i[l]) lane_need_q[l] <= '0;
      end

      if (run_end) begin
        busy_q    <= 1'b0;
        stopped_q <= stop_q;
      end
    end
  end

  // MACRO SELECT STATE
  // These flops take the macro reset, because test_mode_o switches the
  // collars' macro multiplexers, which must not change between clock edges.
  // That reset is asserted at the first edge after rst_ni falls, when the
  // logic that drives these flops is already in reset, so they hold at that
  // edge and clear just after it.
  always_ff @(posedge clk_i or negedge rst_macro_ni) begin
    if (!rst_macro_ni) begin
      cfg_q        <= '0;
      active_q     <= '0;
      group_lane_q <= '0;
      log_q        <= 1'b0;
    end else begin
      if (start_i && !busy_q) cfg_q <= cfg_i;

      if (launch) begin
        active_q[next_q]     <= 1'b1;
        group_lane_q[next_q] <= free_lane;
      end

      if (ecc_launch_i) begin
        log_q                     <= 1'b1;
        active_q[ecc_group_i]     <= 1'b1;
        group_lane_q[ecc_group_i] <= '0;
      end
      if (log_q && (lane_finish_i[0] || lane_abort_i[0])) log_q <= 1'b0;

      for (int g = 0; g < NumGroups; g++) begin
        if (group_finish[g] || group_abort[g]) active_q[g] <= 1'b0;
      end
    end
  end

  // PER-MEMORY STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
      done_q <= '0;
    end else if (start_i && !busy_q) begin
      info_q <= '0;
      done_q <= '0;
    end else begin
      for (int m = 0; m < NumMems; m++) begin
        // A log-mode lane leaves the status of the last run
        if (group_abort[m/MemsPerGroup] && !group_log[m/MemsPerGroup]) begin
          info_q[m] <= '0;
          done_q[m] <= 1'b0;
        end else if (!group_log[m/MemsPerGroup]) begin
          for (int l = 0; l < NumLanes; l++) begin
            if (owner[m/MemsPerGroup][l] && lane_wr_i[l][m%MemsPerGroup]) begin
              info_q[m] <= lane_info_i[l][m%MemsPerGroup];
            end
          end
          if (group_finish[m/MemsPerGroup] && cfg_q.mem_en[m]) done_q[m] <= 1'b1;
          if (launch && next_q == GroupW'(m / MemsPerGroup) && group_en[m%MemsPerGroup]) begin
            info_q[m] <= RunningInfo;
          end
        end
      end
    end
  end

  // RUN EVENTS
  logic [CyclesW-1:0] ana_max;

  always_comb begin
    ana_max = ana_max_q;
    for (int l = 0; l < NumLanes; l++) begin
      if (run_lane[l] && lane_ana_valid_i[l] && lane_ana_cycles_i[l] > ana_max) begin
        ana_max = lane_ana_cycles_i[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrep_q   <= 1'b0;
      ana_max_q <= '0;
    end else begin
      unrep_q <= |(lane_unrep_i & run_lane);
      if (start_i && !busy_q) ana_max_q <= '0;
      else ana_max_q <= ana_max;
    end
  end

  // OUTPUTS
  for (genvar m = 0; m < NumMems; m++) begin : g_mem
    localparam int unsigned Group = m / MemsPerGroup;
    localparam int unsigned Slot = m % MemsPerGroup;

    logic [NumLanes-1:0] lane_sel;

    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      assign lane_sel[l] = owner[Group][l] && lane_sel_i[l][Slot];
    end

    assign test_mode_o[m] = active_q[Group] && (cfg_q.mem_en[m] || group_log[Group]);
    assign sel_o[m]       = |lane_sel;
    assign fail_o[m]      = done_q[m] && !(info_q[m].state inside {StPass, StRepaired});
  end

  assign mem_info_o        = (mem_sel_i < MemW'(NumMems)) ? info_q[mem_sel_i] : '0;
  assign run_cfg_o         = cfg_q;
  assign busy_o            = busy_q;
  assign stopped_o         = stopped_q;
  assign run_done_o        = run_done_q;
  assign unrep_o           = unrep_q;
  assign done_o            = done_q;
  assign analysis_cycles_o = ana_max_q;
  assign group_active_o    = active_q;
  assign group_lane_o      = group_lane_q;
  assign launch_o          = launch_q;
  assign launch_en_o       = launch_en_q;
  assign launch_size_o     = launch_size_q;
  assign lane_stop_o       = (stop_q && busy_q) || ecc_stop_i;
  assign lane_log_o        = log_q;
  assign rc_start_o        = rc_start_q;
  assign rc_en_o           = cfg_q.rc_en;
  assign rc_stop_o         = stop_q && busy_q;

  // An idle lane parks on the lowest group that no lane runs, so its failure
  // collection sees only zero summaries and never repeats the records of the
  // owning lane. A group launched from the park has no command for several
  // cycles, by which time the idle lanes have moved on.
  logic [GroupW-1:0] park;

  always_comb begin
    park = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (!active_q[g]) park = GroupW'(g);
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_group
    assign lane_group_o[l] = (lane_need_q[l] != '0 || (l == 0 && log_q)) ? lane_group_q[l] : park;
  end

  // ASSERTIONS
`ifndef ABR_SYNTH
  logic [NumGroups-1:0] launched_q;
  logic                 rc_launched_q;
  logic [       MemW:0] used_after;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) launched_q <= '0;
    else if (start_i && !busy_q) launched_q <= '0;
    else if (launch) launched_q[next_q] <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rc_launched_q <= 1'b0;
    else if (start_i && !busy_q) rc_launched_q <= 1'b0;
    else if (rc_launch) rc_launched_q <= 1'b1;
  end

  assign used_after = {1'b0, used} + (MemW + 1)'(need);
`endif

  `ABR_ASSERT(NoStartWhileBusy_A, start_i |-> !busy_q)
  `ABR_ASSERT(BudgetNonZero_A, launch |-> budget != '0)
  `ABR_ASSERT(BudgetFits_A, launch |-> used_after <= (MemW + 1)'(budget))
  `ABR_ASSERT(NeedInRange_A, launch |-> need != '0 && need <= SizeW'(MemsPerGroup))
  `ABR_ASSERT(LaunchOnce_A, launch |-> !launched_q[next_q])
  `ABR_ASSERT(LaunchFreeLane_A, launch_q != '0 |-> $onehot(launch_q))
  `ABR_ASSERT(
      FinishOwned_A,
      (lane_finish_i | lane_abort_i) == '0 || ((lane_finish_i | lane_abort_i) & ~lane_busy_i) == '0)
  `ABR_ASSERT(ParkIdle_A, !active_q[park])
  `ABR_ASSERT(UsedBounded_A, used <= MemW'(NumLanes * MemsPerGroup + 1))

  for (genvar g = 0; g < NumGroups; g++) begin : g_group_check
    `ABR_ASSERT(OneLanePerGroup_A, $onehot0(owner[g]))
    `ABR_ASSERT(ActiveHasLane_A, active_q[g] |-> launched_q[g] || group_log[g])
  end

  for (genvar a = 0; a < NumLanes; a++) begin : g_lane_check
    for (genvar b = a + 1; b < NumLanes; b++) begin : g_pair
      `ABR_ASSERT(
          DistinctGroups_A,
          lane_need_q[a] != '0 && lane_need_q[b] != '0 |-> lane_group_q[a] != lane_group_q[b])
    end
    `ABR_ASSERT(WriteWhileOwned_A, lane_wr_i[a] != '0 |-> lane_busy_i[a])
  end

  // Launch, selection and summaries
  `ABR_ASSERT(StopBeatsLaunch_A, stop_i |-> !launch)
  `ABR_ASSERT(LaunchSizeInEnables_A,
              launch_q != '0 |-> launch_size_o != '0 && int'(launch_size_o) <= $countones
              (launch_en_o))
  `ABR_ASSERT(SelectedInTestMode_A, (sel_o & ~test_mode_o) == '0)
  `ABR_ASSERT(TestModeWhileBusy_A, test_mode_o != '0 |-> busy_q || log_q)
  `ABR_ASSERT(DoneOnlyEnabled_A, (done_o & ~cfg_q.mem_en) == '0)
  `ABR_ASSERT(RunDonePulse_A, run_done_o |=> !run_done_o)

  // Group 12 handshake
  `ABR_ASSERT(RcLaunchAfterSram_A, rc_launch |-> !more_groups && !launch && !skip)
  `ABR_ASSERT(RcBudgetFits_A, rc_launch |-> MemW'(1) + used <= budget)
  `ABR_ASSERT(RcLaunchOnce_A, rc_launch |-> !rc_launched_q)
  `ABR_ASSERT(RcStartEnabled_A, rc_start_o |-> rc_en_o != '0 && rc_active_q)
  `ABR_ASSERT(RcStartIdle_A, rc_start_o |-> !rc_busy_i && !rc_done_i)
  `ABR_ASSERT(RcBusyCharged_A, rc_busy_i |-> rc_active_q)
  `ABR_ASSERT(RcDoneCharged_A, rc_done_i |-> rc_active_q && !rc_busy_i && !rc_start_o)
  `ABR_ASSERT(RcEndsBeforeRun_A, run_done_o |-> !rc_busy_i && !rc_active_q)
  `ABR_ASSERT(RcNotInLog_A, rc_active_q |-> !log_q)
  `ABR_ASSERT(RcStopBeatsLaunch_A, stop_i || stop_q |-> !rc_launch)

  // Run-time repair
  `ABR_ASSERT(LogLaunchIdle_A, ecc_launch_i |-> !busy_q && !start_i && !log_q && active_q == '0)
  `ABR_ASSERT(LogLaunchLanesIdle_A, ecc_launch_i |-> lane_need_q == '0 && lane_busy_i == '0)
  `ABR_ASSERT(NoRunDuringLog_A, log_q |-> !busy_q && !start_i)
  `ABR_ASSERT(LogLaneAlone_A, log_q |-> (lane_busy_i & ~NumLanes'(1)) == '0 && $onehot(active_q))
  `ABR_ASSERT(LogWholeGroup_A,
              log_q |-> test_mode_o[lane_group_q[0]*MemsPerGroup+:MemsPerGroup] == '1)

endmodule
