// TAP with its own reset synchronizer on TCK and the bridge into the core clock.
module abr_tap_unit
  import abr_tap_pkg::*;
(
    // TCK domain
    input  logic                tck_i,
    input  logic                trst_ni,
    input  logic                tms_i,
    input  logic                tdi_i,
    output logic                tdo_o,
    output logic                tdo_en_o,
    // Core domain
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                reg_req_o,
    output logic                reg_we_o,
    output logic [TapAddrW-1:0] reg_addr_o,
    output logic [TapDataW-1:0] reg_wdata_o,
    input  logic                reg_done_i,
    input  logic [TapDataW-1:0] reg_rdata_i,
    input  logic                reg_err_i
);

  // TAP RESET
  logic tap_rst_n;

  // The TAP drives no macro, so its reset has no macro side
  /* verilator lint_off PINCONNECTEMPTY */
  abr_reset_sync u_tap_reset_sync (
      .clk_i       (tck_i),
      .rst_ni      (trst_ni),
      .rst_no      (tap_rst_n),
      .rst_macro_no()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TAP CONTROLLER
  // The bridge is the only path between the TCK domain and the core clock.
  logic                        tap_reset;
  logic                        tap_launch;
  abr_tap_req_t                tap_request;
  logic                        tap_busy;
  logic                        answer_done;
  logic                        answer_error;
  logic         [TapDataW-1:0] answer_rdata;

  abr_tap u_tap (
      .tck_i   (tck_i),
      .rst_ni  (tap_rst_n),
      .tms_i   (tms_i),
      .tdi_i   (tdi_i),
      .tdo_o   (tdo_o),
      .tdo_en_o(tdo_en_o),
      .reset_o (tap_reset),
      .launch_o(tap_launch),
      .req_o   (tap_request),
      .busy_i  (tap_busy),
      .done_i  (answer_done),
      .error_i (answer_error),
      .rdata_i (answer_rdata)
  );

  // BRIDGE
  abr_tap_bridge u_tap_bridge (
      .tck_i      (tck_i),
      .tap_rst_ni (tap_rst_n),
      .tap_reset_i(tap_reset),
      .launch_i   (tap_launch),
      .req_i      (tap_request),
      .busy_o     (tap_busy),
      .done_o     (answer_done),
      .error_o    (answer_error),
      .rdata_o    (answer_rdata),
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_o  (reg_req_o),
      .reg_we_o   (reg_we_o),
      .reg_addr_o (reg_addr_o),
      .reg_wdata_o(reg_wdata_o),
      .reg_done_i (reg_done_i),
      .reg_rdata_i(reg_rdata_i),
      .reg_err_i  (reg_err_i)
  );

endmodule
