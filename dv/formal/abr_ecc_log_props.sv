// Proof harness of the ECC log table: records counted once, locations unique.
module abr_ecc_log_props
  import abr_pkg::*;
  import abr_ecc_pkg::*;
#(
    parameter int unsigned NumEntries = EccEntries
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             rec_valid_i,
    input abr_ecc_rec_t                     rec_i,
    input logic                             ready_i,
    input abr_ecc_ctrl_t                    ctrl_i,
    input abr_ecc_cmd_t                     cmd_i,
    input logic          [   EccIndexW-1:0] entry_sel_i,
    input logic          [        MemW-1:0] mem_sel_i,
    input logic                             rep_gnt_i,
    input abr_ecc_step_e                    step_i,
    input logic                             feed_start_i,
    input logic                             spare_valid_i,
    input abr_rep_rec_t                     spare_i,
    input logic                             end_i,
    input logic                             end_abandon_i,
    input logic          [MemsPerGroup-1:0] end_unrep_i
);

  // UNIT
  // The properties and their invariants are bound into the unit
  // (abr_ecc_log_sva), where they read the table directly.
  abr_ecc_status_t status;
  logic            rep_req;
  logic            busy;

  /* verilator lint_off PINCONNECTEMPTY */
  abr_ecc_log #(
      .NumEntries(NumEntries)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rec_valid_i  (rec_valid_i),
      .rec_ready_o  (),
      .rec_i        (rec_i),
      .ready_i      (ready_i),
      .ctrl_i       (ctrl_i),
      .cmd_i        (cmd_i),
      .entry_sel_i  (entry_sel_i),
      .entry_o      (),
      .mem_sel_i    (mem_sel_i),
      .mem_spares_o (),
      .status_o     (status),
      .event_o      (),
      .rep_req_o    (rep_req),
      .rep_group_o  (),
      .rep_gnt_i    (rep_gnt_i),
      .busy_o       (busy),
      .step_i       (step_i),
      .feed_start_i (feed_start_i),
      .feed_o       (),
      .feed_done_o  (),
      .spare_valid_i(spare_valid_i),
      .spare_i      (spare_i),
      .end_i        (end_i),
      .end_abandon_i(end_abandon_i),
      .end_unrep_i  (end_unrep_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  // The owner grants only a requested repair, and sends spares of the group
  // under repair, the feed start and the end only while it is busy, a spare
  // never with the end. It abandons only a repair that has sent no spare.
  // Software writes a threshold of 1 to 15 and commands an existing entry.
  //
  // For the cover run, records and spares take their fields from a few values,
  // so that they meet on cells, words, rows and columns within its depth:
  // memories 0 and 1 (tag group 0), 4 (group 1), 33 (a data buffer) and 48
  // (out of range); word addresses 0, 1 and 4 (two column selects of row 0,
  // and row 1) and 0x200 (out of range for the data buffer); bits 0, 1 and
  // 100 (out of range for a tag bank). The proof takes every value.
  logic                    started_q = 1'b0;
  logic                    spared_q;
  logic                    spare_ok;
  logic       [GroupW-1:0] group;
  abr_shape_e              shape;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spared_q <= 1'b0;
    else if (end_i) spared_q <= 1'b0;
    else if (spare_valid_i) spared_q <= 1'b1;
  end

  assign group = status.group;

  logic rec_small;
  logic spare_small;

  assign rec_small = (rec_i.mem inside {6'd0, 6'd1, 6'd4, 6'd33, 6'd48}) &&
      (rec_i.addr inside {11'h000, 11'h001, 11'h004, 11'h200}) &&
      (rec_i.bit_pos inside {8'd0, 8'd1, 8'd100});
  assign spare_small = spare_i.kind inside {RepLocRow, RepGlbRow} ? spare_i.addr <= 9'd1 :
      spare_i.addr inside {9'd0, 9'd1, 9'd100};

  always_comb begin
    shape = mem_shape(spare_i.target);
    unique case (spare_i.kind)
      RepLocRow:
      spare_ok = spare_i.target < MemW'(NumMems) && spare_i.target[MemW-1:2] == group &&
          RowW'(spare_i.addr) < shape_rows(shape);
      RepLocCol:
      spare_ok = spare_i.target < MemW'(NumMems) && spare_i.target[MemW-1:2] == group &&
          BitW'(spare_i.addr) < shape_bits(shape) && spare_i.addr < LogRowW'(MaxLogBits);
      RepGlbRow: spare_ok = spare_i.target == MemW'(group) && group < GroupW'(NumTagGroups);
      default:
      spare_ok = spare_i.target == MemW'(group) && group < GroupW'(NumTagGroups) &&
          spare_i.addr < LogRowW'(TagBits);
    endcase
  end

  InitialReset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  GrantRequested :
  assume property (@(posedge clk_i) !rep_gnt_i || rep_req);
  OutcomeBusy :
  assume property (@(posedge clk_i) !(spare_valid_i || end_i || feed_start_i) || busy);
  SpareBeforeEnd :
  assume property (@(posedge clk_i) !(spare_valid_i && end_i));
  SpareOfGroup :
  assume property (@(posedge clk_i) !spare_valid_i || spare_ok);
  AbandonUnspared :
  assume property (@(posedge clk_i) !(end_i && end_abandon_i && (spared_q || spare_valid_i)));
`ifdef ABR_ECC_LOG_SMALL
  RecordsSmall :
  assume property (@(posedge clk_i) rec_small);
  SparesSmall :
  assume property (@(posedge clk_i) spare_small);
`endif  ThresholdLegal :
  assume property (@(posedge clk_i) ctrl_i.threshold != '0);
  IndexLegal :
  assume property (@(posedge clk_i) !cmd_i.valid || cmd_i.index < EccIndexW'(NumEntries));

endmodule
