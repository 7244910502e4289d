// Test multiplexer in front of one ROM.
module abr_rom_collar
  import abr_romcam_pkg::*;
#(
    parameter bit HasRomCam = 1'b1
) (
    input  logic                       test_i,
    input  abr_rc_cmd_t                cmd_i,
    // Functional port
    input  logic                       fn_en_i,
    input  logic        [RomAddrW-1:0] fn_addr_i,
    // Macro
    output logic                       ram_en_o,
    output logic        [RomAddrW-1:0] ram_addr_o
);

  if (HasRomCam) begin : g_mux
    assign ram_en_o   = test_i ? cmd_i.rom_rd : fn_en_i;
    assign ram_addr_o = test_i ? cmd_i.addr : fn_addr_i;

    /* verilator lint_off UNUSEDSIGNAL */
    // CAM fields of the shared command
    logic unused_cmd;
    assign unused_cmd = ^{cmd_i.cam_we, cmd_i.cam_rd, cmd_i.cam_search, cmd_i.data, cmd_i.valid};
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_wire
    assign ram_en_o   = fn_en_i;
    assign ram_addr_o = fn_addr_i;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_test;
    assign unused_test = ^{test_i, cmd_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
