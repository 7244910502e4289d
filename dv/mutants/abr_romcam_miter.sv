// Miter of the ROM and CAM sequencer against its mutated copy, which the configuration below takes from the mutant library.
module abr_romcam_miter
  import abr_pkg::*;
  import abr_romcam_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   rst_macro_ni,
    input logic                                   start_i,
    input logic [NumRcInsts-1:0]                  en_i,
    input logic                                   stop_i,
    input logic                                   clear_i,
    input logic [   NumRoms-1:0][    RomBits-1:0] rom_rdata_i,
    input logic [   NumCams-1:0][CamWordBits-1:0] cam_rdata_i,
    input logic [   NumCams-1:0][ CamEntries-1:0] cam_match_i
);

  // COPIES
  logic                           gold_busy;
  logic                           mutant_busy;
  logic                           gold_done;
  logic                           mutant_done;
  logic          [NumRcInsts-1:0] gold_inst_done;
  logic          [NumRcInsts-1:0] mutant_inst_done;
  logic          [NumRcInsts-1:0] gold_inst_fail;
  logic          [NumRcInsts-1:0] mutant_inst_fail;
  abr_rc_first_t                  gold_first;
  abr_rc_first_t                  mutant_first;
  logic          [  RcCountW-1:0] gold_count;
  logic          [  RcCountW-1:0] mutant_count;
  logic          [     MisrW-1:0] gold_sig;
  logic          [     MisrW-1:0] mutant_sig;
  logic                           gold_sig_valid;
  logic                           mutant_sig_valid;
  logic                           gold_sig_rom;
  logic                           mutant_sig_rom;
  logic          [NumRcInsts-1:0] gold_test;
  logic          [NumRcInsts-1:0] mutant_test;
  abr_rc_cmd_t                    gold_cmd;
  abr_rc_cmd_t                    mutant_cmd;

  abr_romcam u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_macro_ni(rst_macro_ni),
      .start_i     (start_i),
      .en_i        (en_i),
      .stop_i      (stop_i),
      .clear_i     (clear_i),
      .busy_o      (gold_busy),
      .done_o      (gold_done),
      .inst_done_o (gold_inst_done),
      .inst_fail_o (gold_inst_fail),
      .first_o     (gold_first),
      .count_o     (gold_count),
      .sig_o       (gold_sig),
      .sig_valid_o (gold_sig_valid),
      .sig_rom_o   (gold_sig_rom),
      .test_o      (gold_test),
      .cmd_o       (gold_cmd),
      .rom_rdata_i (rom_rdata_i),
      .cam_rdata_i (cam_rdata_i),
      .cam_match_i (cam_match_i)
  );

  abr_romcam u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_macro_ni(rst_macro_ni),
      .start_i     (start_i),
      .en_i        (en_i),
      .stop_i      (stop_i),
      .clear_i     (clear_i),
      .busy_o      (mutant_busy),
      .done_o      (mutant_done),
      .inst_done_o (mutant_inst_done),
      .inst_fail_o (mutant_inst_fail),
      .first_o     (mutant_first),
      .count_o     (mutant_count),
      .sig_o       (mutant_sig),
      .sig_valid_o (mutant_sig_valid),
      .sig_rom_o   (mutant_sig_rom),
      .test_o      (mutant_test),
      .cmd_o       (mutant_cmd),
      .rom_rdata_i (rom_rdata_i),
      .cam_rdata_i (cam_rdata_i),
      .cam_match_i (cam_match_i)
  );

  // ENVIRONMENT
  // Both copies start in both resets and share every input. After the first
  // cycle the two resets are free, which includes the order in which the chip
  // asserts and releases them. The registers without a reset start alike in
  // both, so only the mutated line can set the copies apart.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (!rst_macro_ni);
      assume (u_gold.cmd_q == u_mutant.cmd_q);
      assume (u_gold.phase_b_q == u_mutant.phase_b_q);
      assume (u_gold.elem_b_q == u_mutant.elem_b_q);
      assume (u_gold.index_b_q == u_mutant.index_b_q);
      assume (u_gold.phase_c_q == u_mutant.phase_c_q);
      assume (u_gold.elem_c_q == u_mutant.elem_c_q);
      assume (u_gold.index_c_q == u_mutant.index_c_q);
      assume (u_gold.ret_q == u_mutant.ret_q);
      assume (u_gold.misr_q == u_mutant.misr_q);
      assume (u_gold.first_q == u_mutant.first_q);
    end
  end

  // OUTPUTS
  always_comb begin
    assert (gold_busy == mutant_busy);
    assert (gold_done == mutant_done);
    assert (gold_inst_done == mutant_inst_done);
    assert (gold_inst_fail == mutant_inst_fail);
    assert (gold_first == mutant_first);
    assert (gold_count == mutant_count);
    assert (gold_sig == mutant_sig);
    assert (gold_sig_valid == mutant_sig_valid);
    assert (gold_sig_rom == mutant_sig_rom);
    assert (gold_test == mutant_test);
    assert (gold_cmd == mutant_cmd);
  end

  // STATE
  // Every register of the two copies agrees, except the cut flag while the
  // sequencer is idle, since every load clears it. The phase never holds the
  // unused eighth code, which only the default arm of the phase case decodes.
  always_comb begin
    assert (u_gold.phase_q != abr_rc_phase_e'(3'd7));
    assert (u_gold.state_q == u_mutant.state_q);
    assert (u_gold.phase_q == u_mutant.phase_q);
    assert (u_gold.elem_q == u_mutant.elem_q);
    assert (u_gold.slot_q == u_mutant.slot_q);
    assert (u_gold.cursor_q == u_mutant.cursor_q);
    assert (u_gold.test_q == u_mutant.test_q);
    assert (u_gold.pend_q == u_mutant.pend_q);
    assert (u_gold.stop_q == u_mutant.stop_q);
    assert (u_gold.cut_q == u_mutant.cut_q || u_gold.state_q == RcIdle);
    assert (u_gold.done_q == u_mutant.done_q);
    assert (u_gold.cmd_q == u_mutant.cmd_q);
    assert (u_gold.issue_q == u_mutant.issue_q);
    assert (u_gold.ret_b_q == u_mutant.ret_b_q);
    assert (u_gold.check_b_q == u_mutant.check_b_q);
    assert (u_gold.phase_b_q == u_mutant.phase_b_q);
    assert (u_gold.elem_b_q == u_mutant.elem_b_q);
    assert (u_gold.index_b_q == u_mutant.index_b_q);
    assert (u_gold.ret_c_q == u_mutant.ret_c_q);
    assert (u_gold.check_c_q == u_mutant.check_c_q);
    assert (u_gold.phase_c_q == u_mutant.phase_c_q);
    assert (u_gold.elem_c_q == u_mutant.elem_c_q);
    assert (u_gold.index_c_q == u_mutant.index_c_q);
    assert (u_gold.ret_q == u_mutant.ret_q);
    assert (u_gold.misr_q == u_mutant.misr_q);
    assert (u_gold.failed_q == u_mutant.failed_q);
    assert (u_gold.inst_done_q == u_mutant.inst_done_q);
    assert (u_gold.inst_fail_q == u_mutant.inst_fail_q);
    assert (u_gold.first_q == u_mutant.first_q);
    assert (u_gold.first_valid_q == u_mutant.first_valid_q);
    assert (u_gold.fail_count_q == u_mutant.fail_count_q);
    assert (u_gold.sig_valid_q == u_mutant.sig_valid_q);
    assert (u_gold.sig_rom_q == u_mutant.sig_rom_q);
  end

endmodule

// verilog_format: off
config abr_romcam_miter_cfg;
  design work.abr_romcam_miter;
  instance abr_romcam_miter.u_mutant use mutant.abr_romcam;
endconfig
// verilog_format: on
