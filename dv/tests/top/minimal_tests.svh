// Tests of the single-lane build without the optional units

// DISPATCH
// The family runs tests of the other families on this build under names of
// its own. Its build alone calls this dispatch, so the shared build carries
// none of it.
task automatic minimal_dispatch(input string name, output bit found);
  found = 1'b1;
  if (NumLanes != 1 || HasSelftest || HasFuseProg || HasDump) begin
    tb_fatal($sformatf("%s runs on the single-lane build without the optional units", name));
    return;
  end
  case (name)
    "opt_minimal": periph_opt_smoke();
    "opt_minimal_powerup": opt_fuse_powerup();
    "minimal_march_retention_pause": march_dispatch("march_retention_pause", found);
    "minimal_march_chk_trk": march_dispatch("march_chk_trk", found);
    "minimal_march_stop": march_dispatch("march_stop", found);
    "minimal_march_cm_trk": march_dispatch("march_cm_trk", found);
    "minimal_repair_refused": repair_refused();
    "minimal_repair_early_verdict": repair_early_verdict();
    "minimal_repair_modes": repair_modes();
    "minimal_repair_budget_3": repair_budget(3);
    "minimal_repair_bitline_fast_col": repair_bitline_order(1'b1);
    "minimal_repair_stuck_slot_spare_rows": repair_stuck_slot_spare_rows();
    "minimal_repair_same_cycle": repair_same_cycle();
    "minimal_group_wordline_common_free": group_test(GroupWordLineCommonFree);
    "minimal_regs_ucode_during_run": regs_ucode_during_run();
    "minimal_march_stop_reports": march_dispatch("march_stop_reports", found);
    "minimal_repair_second_pass": repair_second_pass();
    "minimal_repair_stop_in_analysis": repair_stop_in_analysis();
    default: found = 1'b0;
  endcase
endtask
