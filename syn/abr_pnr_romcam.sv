// Layout unit of the ROM and CAM test sequencer, the ROM collars with their macros and the CAM collars.
module abr_pnr_romcam
  import abr_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter logic [NumRoms-1:0][RomBits-1:0] RomSignature = '0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            rst_macro_ni,
    // Scheduler and register block
    input  logic                                            start_i,
    input  logic          [NumRcInsts-1:0]                  en_i,
    input  logic                                            stop_i,
    input  logic                                            clear_i,
    output logic                                            busy_o,
    output logic                                            done_o,
    output logic          [NumRcInsts-1:0]                  inst_done_o,
    output logic          [NumRcInsts-1:0]                  inst_fail_o,
    output abr_rc_first_t                                   first_o,
    output logic          [  RcCountW-1:0]                  count_o,
    output logic          [     MisrW-1:0]                  sig_o,
    output logic                                            sig_valid_o,
    output logic                                            sig_rom_o,
    // ROM functional ports
    input  logic          [   NumRoms-1:0]                  rom_en_i,
    input  logic          [   NumRoms-1:0][   RomAddrW-1:0] rom_addr_i,
    output logic          [   NumRoms-1:0][    RomBits-1:0] rom_rdata_o,
    // CAM functional ports
    input  logic          [   NumCams-1:0]                  cam_we_i,
    input  logic          [   NumCams-1:0][  CamEntryW-1:0] cam_wentry_i,
    input  logic          [   NumCams-1:0][    CamBits-1:0] cam_wdata_i,
    input  logic          [   NumCams-1:0]                  cam_wvalid_i,
    input  logic          [   NumCams-1:0]                  cam_search_i,
    input  logic          [   NumCams-1:0][    CamBits-1:0] cam_key_i,
    // CAM macros, outside the unit
    output logic          [   NumCams-1:0]                  cam_ram_we_o,
    output logic          [   NumCams-1:0][  CamEntryW-1:0] cam_ram_wentry_o,
    output logic          [   NumCams-1:0][    CamBits-1:0] cam_ram_wdata_o,
    output logic          [   NumCams-1:0]                  cam_ram_wvalid_o,
    output logic          [   NumCams-1:0]                  cam_ram_re_o,
    output logic          [   NumCams-1:0][  CamEntryW-1:0] cam_ram_rentry_o,
    output logic          [   NumCams-1:0]                  cam_ram_search_o,
    output logic          [   NumCams-1:0][    CamBits-1:0] cam_ram_key_o,
    input  logic          [   NumCams-1:0][CamWordBits-1:0] cam_ram_rdata_i,
    input  logic          [   NumCams-1:0][ CamEntries-1:0] cam_ram_match_i
);

  logic        [NumRcInsts-1:0] test;
  abr_rc_cmd_t                  cmd;

  // SEQUENCER
  abr_romcam #(
      .RomSignature(RomSignature)
  ) u_romcam (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_macro_ni(rst_macro_ni),
      .start_i     (start_i),
      .en_i        (en_i),
      .stop_i      (stop_i),
      .clear_i     (clear_i),
      .busy_o      (busy_o),
      .done_o      (done_o),
      .inst_done_o (inst_done_o),
      .inst_fail_o (inst_fail_o),
      .first_o     (first_o),
      .count_o     (count_o),
      .sig_o       (sig_o),
      .sig_valid_o (sig_valid_o),
      .sig_rom_o   (sig_rom_o),
      .test_o      (test),
      .cmd_o       (cmd),
      .rom_rdata_i (rom_rdata_o),
      .cam_rdata_i (cam_ram_rdata_i),
      .cam_match_i (cam_ram_match_i)
  );

  // ROMS
  for (genvar r = 0; r < NumRoms; r++) begin : g_rom
    logic                ram_en;
    logic [RomAddrW-1:0] ram_addr;

    abr_rom_collar u_collar (
        .test_i    (test[r]),
        .cmd_i     (cmd),
        .fn_en_i   (rom_en_i[r]),
        .fn_addr_i (rom_addr_i[r]),
        .ram_en_o  (ram_en),
        .ram_addr_o(ram_addr)
    );

    abr_rom_ram #(
        .Inst(r)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .addr_i (ram_addr),
        .rdata_o(rom_rdata_o[r])
    );
  end

  // CAM COLLARS
  for (genvar c = 0; c < NumCams; c++) begin : g_cam
    abr_cam_collar u_collar (
        .test_i      (test[NumRoms+c]),
        .cmd_i       (cmd),
        .fn_we_i     (cam_we_i[c]),
        .fn_wentry_i (cam_wentry_i[c]),
        .fn_wdata_i  (cam_wdata_i[c]),
        .fn_wvalid_i (cam_wvalid_i[c]),
        .fn_search_i (cam_search_i[c]),
        .fn_key_i    (cam_key_i[c]),
        .ram_we_o    (cam_ram_we_o[c]),
        .ram_wentry_o(cam_ram_wentry_o[c]),
        .ram_wdata_o (cam_ram_wdata_o[c]),
        .ram_wvalid_o(cam_ram_wvalid_o[c]),
        .ram_re_o    (cam_ram_re_o[c]),
        .ram_rentry_o(cam_ram_rentry_o[c]),
        .ram_search_o(cam_ram_search_o[c]),
        .ram_key_o   (cam_ram_key_o[c])
    );
  end

endmodule
