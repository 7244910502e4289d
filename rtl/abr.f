+incdir+rtl
rtl/abr_pkg.sv
rtl/abr_reg_pkg.sv
rtl/abr_analyzer_pkg.sv
rtl/abr_tap_pkg.sv
rtl/abr_ecc_pkg.sv
rtl/abr_vmin_pkg.sv
rtl/abr_romcam_pkg.sv
rtl/abr_reset_sync.sv
rtl/abr_sync2.sv
rtl/abr_ram.sv
rtl/abr_collar_cmp.sv
rtl/abr_collar_steer.sv
rtl/abr_collar.sv
rtl/abr_group_repair.sv
rtl/abr_group_cmd.sv
rtl/abr_rom_ram.sv
rtl/abr_cam_ram.sv
rtl/abr_rom_collar.sv
rtl/abr_cam_collar.sv
rtl/abr_memories.sv
rtl/abr_repair_bus.sv
rtl/abr_ucode_rom.sv
rtl/abr_ucode_store.sv
rtl/abr_march_engine.sv
rtl/abr_fail_collect.sv
rtl/abr_analyzer_merge.sv
rtl/abr_analyzer_search.sv
rtl/abr_local_analyzer.sv
rtl/abr_group_allocator.sv
rtl/abr_lane_analysis.sv
rtl/abr_lane_ctrl.sv
rtl/abr_log_walk.sv
rtl/abr_lane.sv
rtl/abr_scheduler.sv
rtl/abr_test_lanes.sv
rtl/abr_fuse_ctrl.sv
rtl/abr_selftest.sv
rtl/abr_dump.sv
rtl/abr_ecc_table.sv
rtl/abr_ecc_log.sv
rtl/abr_ecc_seq.sv
rtl/abr_ecc_unit.sv
rtl/abr_vmin.sv
rtl/abr_run_ctrl.sv
rtl/abr_repair_chain.sv
rtl/abr_apb_regs.sv
rtl/abr_tap.sv
rtl/abr_tap_bridge.sv
rtl/abr_tap_unit.sv
rtl/abr_romcam.sv
rtl/abr_top.sv
