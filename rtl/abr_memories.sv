// The SRAM, ROM and CAM collars with the SRAM group command and group repair registers.
`include "abr_assert.svh"

module abr_memories
  import abr_pkg::*;
  import abr_romcam_pkg::*;
#(
    parameter int unsigned NumLanes  = 2,
    parameter bit          HasEccLog = 1'b1,
    parameter bit          HasRomCam = 1'b1
) (
    input  logic                                                      clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Reset of the collars and group repair registers, asserted at a clock edge
    input  logic                                                      rst_macro_ni,
    // Tag banks
    input  logic          [          NumTagMems-1:0]                  tag_en_i,
    input  logic          [          NumTagMems-1:0]                  tag_we_i,
    input  logic          [          NumTagMems-1:0][   TagAddrW-1:0] tag_addr_i,
    input  logic          [          NumTagMems-1:0][    TagBits-1:0] tag_wdata_i,
    output logic          [          NumTagMems-1:0][    TagBits-1:0] tag_rdata_o,
    // Data buffers
    input  logic          [         NumDbufMems-1:0]                  dbuf_en_i,
    input  logic          [         NumDbufMems-1:0]                  dbuf_we_i,
    input  logic          [         NumDbufMems-1:0][  DbufAddrW-1:0] dbuf_addr_i,
    input  logic          [         NumDbufMems-1:0][   DbufBits-1:0] dbuf_wdata_i,
    output logic          [         NumDbufMems-1:0][   DbufBits-1:0] dbuf_rdata_o,
    // Trackers
    input  logic          [          NumTrkMems-1:0]                  trk_en_i,
    input  logic          [          NumTrkMems-1:0]                  trk_we_i,
    input  logic          [          NumTrkMems-1:0][   TrkAddrW-1:0] trk_addr_i,
    input  logic          [          NumTrkMems-1:0][    TrkBits-1:0] trk_wdata_i,
    output logic          [          NumTrkMems-1:0][    TrkBits-1:0] trk_rdata_o,
    // ROMs, whose read data also returns to the test
    input  logic          [             NumRoms-1:0]                  rom_en_i,
    input  logic          [             NumRoms-1:0][   RomAddrW-1:0] rom_addr_i,
    output logic          [             NumRoms-1:0][    RomBits-1:0] rom_rdata_o,
    // CAMs, whose match vector also returns to the test
    input  logic          [             NumCams-1:0]                  cam_we_i,
    input  logic          [             NumCams-1:0][  CamEntryW-1:0] cam_wentry_i,
    input  logic          [             NumCams-1:0][    CamBits-1:0] cam_wdata_i,
    input  logic          [             NumCams-1:0]                  cam_wvalid_i,
    input  logic          [             NumCams-1:0]                  cam_search_i,
    input  logic          [             NumCams-1:0][    CamBits-1:0] cam_key_i,
    output logic          [             NumCams-1:0][ CamEntries-1:0] cam_match_o,
    // ROM and CAM tests
    input  logic          [          NumRcInsts-1:0]                  rc_test_i,
    input  abr_rc_cmd_t                                               rc_cmd_i,
    output logic          [             NumCams-1:0][CamWordBits-1:0] rc_cam_rdata_o,
    // Scheduler
    input  logic          [             NumMems-1:0]                  test_mode_i,
    input  logic          [             NumMems-1:0]                  sel_i,
    input  logic          [           NumGroups-1:0]                  group_active_i,
    input  logic          [           NumGroups-1:0][      LaneW-1:0] group_lane_i,
    // Lanes
    input  abr_cmd_t      [            NumLanes-1:0]                  lane_cmd_i,
    output abr_fail_sum_t [             NumMems-1:0]                  sum_o,
    // Repair bus and chain
    input  abr_bus_req_t                                              bus_i,
    output abr_bus_rsp_t  [NumMems+NumTagGroups-1:0]                  rsp_o,
    input  logic                                                      chain_en_i,
    input  logic                                                      chain_si_i,
    output logic                                                      chain_so_o
);

  localparam int unsigned NumTargets = NumMems + NumTagGroups;

  abr_cmd_t     [   NumGroups-1:0]              group_cmd;
  abr_row_rep_t [NumTagGroups-1:0][GlbRows-1:0] glb_row;
  abr_com_rep_t [NumTagGroups-1:0][ComCols-1:0] com_col;

  // Image order is collar 0 first and group register 7 last. Register r shifts
  // into link r, so link 0 is the chain end and link NumTargets its input.
  logic         [    NumTargets:0]              chain;

  assign chain[NumTargets] = chain_si_i;
  assign chain_so_o        = chain[0];

  // GROUP COMMAND REGISTERS
  abr_group_cmd #(
      .NumLanes(NumLanes)
  ) u_group_cmd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lane_cmd_i(lane_cmd_i),
      .active_i  (group_active_i),
      .lane_i    (group_lane_i),
      .cmd_o     (group_cmd)
  );

  // GROUP REPAIR REGISTERS
  for (genvar g = 0; g < NumTagGroups; g++) begin : g_group
    abr_group_repair u_group_repair (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rst_macro_ni(rst_macro_ni),
        .group_i     (GroupW'(g)),
        .bus_i       (bus_i),
        .rsp_o       (rsp_o[NumMems+g]),
        .glb_row_o   (glb_row[g]),
        .com_col_o   (com_col[g]),
        .chain_en_i  (chain_en_i),
        .chain_si_i  (chain[NumMems+g+1]),
        .chain_so_o  (chain[NumMems+g])
    );
  end

  // TAG BANKS
  for (genvar i = 0; i < NumTagMems; i++) begin : g_tag
    abr_collar #(
        .Shape  (ShapeTag),
        .HasCopy(HasEccLog)
    ) u_collar (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rst_macro_ni(rst_macro_ni),
        .mem_i       (MemW'(i)),
        .fn_en_i     (tag_en_i[i]),
        .fn_we_i     (tag_we_i[i]),
        .fn_addr_i   (tag_addr_i[i]),
        .fn_wdata_i  (tag_wdata_i[i]),
        .fn_rdata_o  (tag_rdata_o[i]),
        .test_mode_i (test_mode_i[i]),
        .sel_i       (sel_i[i]),
        .cmd_i       (group_cmd[i/MemsPerGroup]),
        .sum_o       (sum_o[i]),
        .bus_i       (bus_i),
        .rsp_o       (rsp_o[i]),
        .glb_row_i   (glb_row[i/MemsPerGroup]),
        .com_col_i   (com_col[i/MemsPerGroup]),
        .chain_en_i  (chain_en_i),
        .chain_si_i  (chain[i+1]),
        .chain_so_o  (chain[i])
    );
  end

  // DATA BUFFERS
  for (genvar i = 0; i < NumDbufMems; i++) begin : g_dbuf
    localparam int unsigned Mem = FirstDbufMem + i;

    abr_collar #(
        .Shape  (ShapeDbuf),
        .HasCopy(HasEccLog)
    ) u_collar (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rst_macro_ni(rst_macro_ni),
        .mem_i       (MemW'(Mem)),
        .fn_en_i     (dbuf_en_i[i]),
        .fn_we_i     (dbuf_we_i[i]),
        .fn_addr_i   (dbuf_addr_i[i]),
        .fn_wdata_i  (dbuf_wdata_i[i]),
        .fn_rdata_o  (dbuf_rdata_o[i]),
        .test_mode_i (test_mode_i[Mem]),
        .sel_i       (sel_i[Mem]),
        .cmd_i       (group_cmd[Mem/MemsPerGroup]),
        .sum_o       (sum_o[Mem]),
        .bus_i       (bus_i),
        .rsp_o       (rsp_o[Mem]),
        .glb_row_i   ('0),
        .com_col_i   ('0),
        .chain_en_i  (chain_en_i),
        .chain_si_i  (chain[Mem+1]),
        .chain_so_o  (chain[Mem])
    );
  end

  // TRACKERS
  for (genvar i = 0; i < NumTrkMems; i++) begin : g_trk
    localparam int unsigned Mem = FirstTrkMem + i;

    abr_collar #(
        .Shape  (ShapeTrk),
        .HasCopy(HasEccLog)
    ) u_collar (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rst_macro_ni(rst_macro_ni),
        .mem_i       (MemW'(Mem)),
        .fn_en_i     (trk_en_i[i]),
        .fn_we_i     (trk_we_i[i]),
        .fn_addr_i   (trk_addr_i[i]),
        .fn_wdata_i  (trk_wdata_i[i]),
        .fn_rdata_o  (trk_rdata_o[i]),
        .test_mode_i (test_mode_i[Mem]),
        .sel_i       (sel_i[Mem]),
        .cmd_i       (group_cmd[Mem/MemsPerGroup]),
        .sum_o       (sum_o[Mem]),
        .bus_i       (bus_i),
        .rsp_o       (rsp_o[Mem]),
        .glb_row_i   ('0),
        .com_col_i   ('0),
        .chain_en_i  (chain_en_i),
        .chain_si_i  (chain[Mem+1]),
        .chain_so_o  (chain[Mem])
    );
  end

  // ROMS
  for (genvar r = 0; r < NumRoms; r++) begin : g_rom
    logic                ram_en;
    logic [RomAddrW-1:0] ram_addr;

    abr_rom_collar #(
        .HasRomCam(HasRomCam)
    ) u_collar (
        .test_i    (rc_test_i[r]),
        .cmd_i     (rc_cmd_i),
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

  // CAMS
  for (genvar c = 0; c < NumCams; c++) begin : g_cam
    logic                 ram_we;
    logic [CamEntryW-1:0] ram_wentry;
    logic [  CamBits-1:0] ram_wdata;
    logic                 ram_wvalid;
    logic                 ram_re;
    logic [CamEntryW-1:0] ram_rentry;
    logic                 ram_search;
    logic [  CamBits-1:0] ram_key;

    abr_cam_collar #(
        .HasRomCam(HasRomCam)
    ) u_collar (
        .test_i      (rc_test_i[NumRoms+c]),
        .cmd_i       (rc_cmd_i),
        .fn_we_i     (cam_we_i[c]),
        .fn_wentry_i (cam_wentry_i[c]),
        .fn_wdata_i  (cam_wdata_i[c]),
        .fn_wvalid_i (cam_wvalid_i[c]),
        .fn_search_i (cam_search_i[c]),
        .fn_key_i    (cam_key_i[c]),
        .ram_we_o    (ram_we),
        .ram_wentry_o(ram_wentry),
        .ram_wdata_o (ram_wdata),
        .ram_wvalid_o(ram_wvalid),
        .ram_re_o    (ram_re),
        .ram_rentry_o(ram_rentry),
        .ram_search_o(ram_search),
        .ram_key_o   (ram_key)
    );

    abr_cam_ram #(
        .Inst(NumRoms + c)
    ) u_ram (
        .clk_i   (clk_i),
        .we_i    (ram_we),
        .wentry_i(ram_wentry),
        .wdata_i (ram_wdata),
        .wvalid_i(ram_wvalid),
        .re_i    (ram_re),
        .rentry_i(ram_rentry),
        .rdata_o (rc_cam_rdata_o[c]),
        .search_i(ram_search),
        .key_i   (ram_key),
        .match_o (cam_match_o[c])
    );
  end

  // ASSERTIONS
  // Every record names one spare of one register, and registers answer only
  // the broadcast.
`ifndef ABR_SYNTH
  logic [NumTargets-1:0] tgt_hit;

  for (genvar t = 0; t < NumTargets; t++) begin : g_hit
    assign tgt_hit[t] = rsp_o[t].hit;
  end
`endif

  `ABR_ASSERT(OneTargetHit_A, $onehot0(tgt_hit))
  `ABR_ASSERT(HitOnlyOnBroadcast_A, tgt_hit != '0 |-> bus_i.valid)

  // One ROM or CAM under test at a time, and a test operation only to it
  `ABR_ASSERT(OneRcUnderTest_A, $onehot0(rc_test_i))
  `ABR_ASSERT(
      RcCmdUnderTest_A,
      rc_cmd_i.rom_rd || rc_cmd_i.cam_we || rc_cmd_i.cam_rd || rc_cmd_i.cam_search |-> rc_test_i != '0)

endmodule
