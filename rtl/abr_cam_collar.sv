// Test multiplexer in front of one CAM.
module abr_cam_collar
  import abr_romcam_pkg::*;
#(
    parameter bit HasRomCam = 1'b1
) (
    input  logic                        test_i,
    input  abr_rc_cmd_t                 cmd_i,
    // Functional port
    input  logic                        fn_we_i,
    input  logic        [CamEntryW-1:0] fn_wentry_i,
    input  logic        [  CamBits-1:0] fn_wdata_i,
    input  logic                        fn_wvalid_i,
    input  logic                        fn_search_i,
    input  logic        [  CamBits-1:0] fn_key_i,
    // Macro
    output logic                        ram_we_o,
    output logic        [CamEntryW-1:0] ram_wentry_o,
    output logic        [  CamBits-1:0] ram_wdata_o,
    output logic                        ram_wvalid_o,
    output logic                        ram_re_o,
    output logic        [CamEntryW-1:0] ram_rentry_o,
    output logic                        ram_search_o,
    output logic        [  CamBits-1:0] ram_key_o
);

  if (HasRomCam) begin : g_mux
    assign ram_we_o     = test_i ? cmd_i.cam_we : fn_we_i;
    assign ram_wentry_o = test_i ? cmd_i.addr[CamEntryW-1:0] : fn_wentry_i;
    assign ram_wdata_o  = test_i ? cmd_i.data : fn_wdata_i;
    assign ram_wvalid_o = test_i ? cmd_i.valid : fn_wvalid_i;
    assign ram_search_o = test_i ? cmd_i.cam_search : fn_search_i;
    assign ram_key_o    = test_i ? cmd_i.data : fn_key_i;

    // Only the test reads, so the read entry needs no multiplexer
    assign ram_re_o     = test_i && cmd_i.cam_rd;
    assign ram_rentry_o = cmd_i.addr[CamEntryW-1:0];

    /* verilator lint_off UNUSEDSIGNAL */
    // ROM fields of the shared command
    logic unused_cmd;
    assign unused_cmd = ^{cmd_i.rom_rd, cmd_i.addr[RomAddrW-1:CamEntryW]};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_wire
    assign ram_we_o     = fn_we_i;
    assign ram_wentry_o = fn_wentry_i;
    assign ram_wdata_o  = fn_wdata_i;
    assign ram_wvalid_o = fn_wvalid_i;
    assign ram_search_o = fn_search_i;
    assign ram_key_o    = fn_key_i;
    assign ram_re_o     = 1'b0;
    assign ram_rentry_o = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_test;
    assign unused_test = ^{test_i, cmd_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
