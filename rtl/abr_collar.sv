// Memory collar of one SRAM: test multiplexer, compare, soft-repair register and copy path.
`include "abr_assert.svh"

module abr_collar
  import abr_pkg::*;
#(
    parameter abr_shape_e Shape = ShapeTag,
    parameter bit HasCopy = 1'b1,  // copy read and copy write of the run-time repair
    localparam int unsigned Rows = int'(shape_rows(Shape)),
    localparam int unsigned PhysRows = int'(shape_phys_rows(Shape)),
    localparam int unsigned Bits = int'(shape_bits(Shape)),
    localparam int unsigned PhysBits = int'(shape_phys_bits(Shape)),
    localparam int unsigned AddrW = $clog2(Rows) + ColW
) (
    input  logic                        clk_i,
    // The core reset only zeroes the functional read data and disables the
    // assertions, which Verilator counts as synchronous uses of a reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Every register here resets on the macro reset, because the registers
    // drive macro pins and these must not change between clock edges. The
    // functional enable is gated with it for the same reason.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_macro_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [   MemW-1:0] mem_i,
    // Functional port
    input  logic                        fn_en_i,
    input  logic                        fn_we_i,
    input  logic          [  AddrW-1:0] fn_addr_i,
    input  logic          [   Bits-1:0] fn_wdata_i,
    output logic          [   Bits-1:0] fn_rdata_o,
    // Test port
    input  logic                        test_mode_i,
    input  logic                        sel_i,
    input  abr_cmd_t                    cmd_i,
    output abr_fail_sum_t               sum_o,
    // Repair bus and group repair state
    input  abr_bus_req_t                bus_i,
    output abr_bus_rsp_t                rsp_o,
    input  abr_row_rep_t  [GlbRows-1:0] glb_row_i,
    input  abr_com_rep_t  [ComCols-1:0] com_col_i,
    // Repair chain
    input  logic                        chain_en_i,
    input  logic                        chain_si_i,
    output logic                        chain_so_o
);

  localparam bit IsTag = (Shape == ShapeTag);
  localparam int unsigned RowAW = $clog2(Rows);
  localparam int unsigned BitAW = $clog2(Bits);
  localparam int unsigned LocRows = MaxLocRows;
  localparam int unsigned LocCols = int'(shape_loc_cols(Shape));
  localparam int unsigned SpareRows = PhysRows - Rows;  // local, then global
  localparam int unsigned Slots = PhysBits - Bits;  // local, then common
  localparam int unsigned Spares = 8;  // report codes, abr_report_e

  // The macro answers one cycle after the access. Alignment stages pad the
  // summary so that every shape delivers it CollarLat cycles after cmd_i.
  localparam int unsigned RamLat = 1;
  localparam int unsigned AlignStages = CollarLat - 2 - RamLat;

  // Soft-repair register as one shift vector. Fields from the top: local row 0,
  // local row 1, local column 0, local column 1 (data buffers and trackers),
  // each as its enable, its fused flag and its address from the MSB down. The
  // chain shifts towards the top, so chain_so_o first carries the enable of
  // local row 0 and chain_si_i enters at the LSB of the last column address.
  localparam int unsigned RowFieldW = 2 + RowAW;
  localparam int unsigned ColFieldW = 2 + BitAW;
  localparam int unsigned RepW = LocRows * RowFieldW + LocCols * ColFieldW;

  function automatic int unsigned row_lsb(input int unsigned spare);
    return LocCols * ColFieldW + (LocRows - 1 - spare) * RowFieldW;
  endfunction

  function automatic int unsigned col_lsb(input int unsigned spare);
    return (LocCols - 1 - spare) * ColFieldW;
  endfunction

  // Enables are control state and are reset. Fused flags and addresses count
  // only under their enable and are not.
  function automatic logic [RepW-1:0] enable_positions();
    logic [RepW-1:0] positions = '0;
    for (int unsigned i = 0; i < LocRows; i++) positions[row_lsb(i)+RowFieldW-1] = 1'b1;
    for (int unsigned c = 0; c < LocCols; c++) positions[col_lsb(c)+ColFieldW-1] = 1'b1;
    return positions;
  endfunction

  localparam logic [RepW-1:0] EnableBits = enable_positions();

  // Compare stage, where a report reads the spare view
  logic                          stg_read_q;
  logic                          stg_report_q;
  logic [        2:0]            stg_arg_q;  // {test, odd, even expected bits}, or the report code
  logic                          stg_copy_q;  // copy read, 0 without HasCopy
  logic [  Slots-1:0]            stg_skip_q;  // slot a copy read leaves out

  // REPAIR REGISTER
  logic [   RepW-1:0]            rep_q;
  logic [   RepW-1:0]            rep_d;
  logic [LocRows-1:0]            loc_row_en;
  logic [LocRows-1:0]            loc_row_fused;
  logic [LocRows-1:0][RowAW-1:0] loc_row_addr;
  logic [LocCols-1:0]            loc_col_en;
  logic [LocCols-1:0]            loc_col_fused;
  logic [LocCols-1:0][BitAW-1:0] loc_col_addr;

  for (genvar i = 0; i < LocRows; i++) begin : g_loc_row
    assign loc_row_en[i]    = rep_q[row_lsb(i)+RowAW+1];
    assign loc_row_fused[i] = rep_q[row_lsb(i)+RowAW];
    assign loc_row_addr[i]  = rep_q[row_lsb(i)+:RowAW];
  end

  for (genvar c = 0; c < LocCols; c++) begin : g_loc_col
    assign loc_col_en[c]    = rep_q[col_lsb(c)+BitAW+1];
    assign loc_col_fused[c] = rep_q[col_lsb(c)+BitAW];
    assign loc_col_addr[c]  = rep_q[col_lsb(c)+:BitAW];
  end

  // Spares in use, from the steering
  logic [SpareRows-1:0] row_en;
  logic [    Slots-1:0] slot_en;

  // Spare view
  // Every spare as {enable, block, address} in abr_report_e order. The bus
  // query and the report command read spare state through this one
  // multiplexer. Absent spares read as zero. Addresses and fused flags are
  // not reset, so the selected spare's are cleared unless it is enabled.
  localparam int unsigned ViewW = 1 + BlockW + LogRowW;

  logic [Spares-1:0][ViewW-1:0] view;
  logic [Spares-1:0]            view_fused;

  always_comb begin
    view       = '0;
    view_fused = '0;
    for (int i = 0; i < LocRows; i++) begin
      view[int'(RptLocRow0)+i]       = {loc_row_en[i], BlockW'(0), LogRowW'(loc_row_addr[i])};
      view_fused[int'(RptLocRow0)+i] = loc_row_fused[i];
    end
    for (int c = 0; c < LocCols; c++) begin
      view[int'(RptLocCol0)+c]       = {loc_col_en[c], BlockW'(0), LogRowW'(loc_col_addr[c])};
      view_fused[int'(RptLocCol0)+c] = loc_col_fused[c];
    end
    if (IsTag) begin
      for (int j = 0; j < GlbRows; j++) begin
        view[int'(RptGlbRow0)+j] = {glb_row_i[j].en, BlockW'(0), glb_row_i[j].row};
      end
      for (int j = 0; j < ComCols; j++) begin
        view[int'(RptComCol0)+j] = {
          com_col_i[j].en, com_col_i[j].block, LogRowW'(com_col_i[j].bit_pos)
        };
      end
    end
  end

  // Bus decode
  logic                      bus_row;
  logic                      bus_col;
  logic                      bus_hit;
  logic                      bus_absent;
  logic                      bus_range_ok;
  logic                      bus_update;
  logic [$clog2(Spares)-1:0] view_code;
  logic [         ViewW-1:0] view_sel;
  logic [         ViewW-2:0] view_addr;  // block and address
  logic                      view_sel_fused;
  logic                      spare_en;
  logic                      spare_fused;

  assign bus_row        = bus_i.rec.kind == RepLocRow;
  assign bus_col        = bus_i.rec.kind == RepLocCol;
  assign bus_hit        = bus_i.valid && (bus_row || bus_col) && bus_i.rec.target == mem_i;
  assign bus_absent     = bus_col && int'(bus_i.rec.spare) >= LocCols;

  // A report in the compare stage and a bus record for this memory never meet,
  // since reports open a group and records reach a memory only between runs or
  // after its own lane's March.
  assign view_code      = stg_report_q ? stg_arg_q : {1'b0, bus_col, bus_i.rec.spare};
  assign view_sel       = view[view_code];
  assign view_sel_fused = view_fused[view_code];
  assign spare_en       = view_sel[ViewW-1];
  assign spare_fused    = spare_en && view_sel_fused;
  assign view_addr      = view_sel[ViewW-2:0] & {(ViewW - 1) {spare_en}};

  // One bit wider, since the tag bank uses the whole 9-bit row range
  assign bus_range_ok   = {1'b0, bus_i.rec.addr} < (LogRowW + 1)'(bus_row ? Rows : Bits);

  always_comb begin
    rsp_o = '0;
    rsp_o.hit = bus_hit;
    rsp_o.en = bus_hit && spare_en;
    rsp_o.fused = bus_hit && spare_fused;
    rsp_o.addr = bus_hit ? view_addr[LogRowW-1:0] : '0;
    rsp_o.refuse = bus_hit && (bus_absent ||
                               (bus_i.op == BusWrite && (spare_en || !bus_range_ok)) ||
                               (bus_i.op == BusMark && (!spare_en || spare_fused)));
  end

  assign bus_update = bus_hit && (bus_i.op == BusWrite || bus_i.op == BusMark) && !rsp_o.refuse;

  always_comb begin
    rep_d = rep_q;
    if (chain_en_i) begin
      rep_d = {rep_q[RepW-2:0], chain_si_i};
    end else if (bus_update) begin
      for (int i = 0; i < LocRows; i++) begin
        if (bus_row && bus_i.rec.spare == 1'(i)) begin
          if (bus_i.op == BusMark) begin
            rep_d[row_lsb(i)+RowAW] = 1'b1;
          end else begin
            rep_d[row_lsb(i)+:RowFieldW] = {1'b1, bus_i.fused, bus_i.rec.addr[RowAW-1:0]};
          end
        end
      end
      for (int c = 0; c < LocCols; c++) begin
        if (bus_col && bus_i.rec.spare == 1'(c)) begin
          if (bus_i.op == BusMark) begin
            rep_d[col_lsb(c)+BitAW] = 1'b1;
          end else begin
            rep_d[col_lsb(c)+:ColFieldW] = {1'b1, bus_i.fused, bus_i.rec.addr[BitAW-1:0]};
          end
        end
      end
    end
  end

  for (genvar b = 0; b < RepW; b++) begin : g_rep
    logic bit_q;

    if (EnableBits[b]) begin : g_enable
      always_ff @(posedge clk_i or negedge rst_macro_ni) begin
        if (!rst_macro_ni) begin
          bit_q <= 1'b0;
        end else begin
          bit_q <= rep_d[b];
        end
      end
    end else begin : g_data
      always_ff @(posedge clk_i) begin
        bit_q <= rep_d[b];
      end
    end

    assign rep_q[b] = bit_q;
  end

  assign chain_so_o = rep_q[RepW-1];

  // COMMAND REGISTER (T2)
  // The background is reduced to the expected value of even and odd bits.
  localparam logic [Bits-1:0] EvenBits = {(Bits / 2) {2'b01}};

  function automatic logic [Bits-1:0] exp_word(input logic [1:0] exp);
    return ({Bits{exp[0]}} & EvenBits) | ({Bits{exp[1]}} & ~EvenBits);
  endfunction

  logic            acc_q;  // read or write of a selected memory
  logic            rpt_q;  // report of a selected memory
  logic            we_q;
  logic            test_q;
  logic [RowW-1:0] row_q;
  logic [ColW-1:0] col_q;
  logic [     1:0] exp_q;  // odd and even expected bit

  always_ff @(posedge clk_i or negedge rst_macro_ni) begin
    if (!rst_macro_ni) begin
      acc_q <= 1'b0;
      rpt_q <= 1'b0;
    end else begin
      acc_q <= cmd_i.valid && sel_i && (cmd_i.op == OpRead || cmd_i.op == OpWrite);
      rpt_q <= cmd_i.valid && sel_i && cmd_i.op == OpReport;
    end
  end

  // Operation fields, qualified by acc_q and rpt_q
  always_ff @(posedge clk_i) begin
    we_q     <= cmd_i.op == OpWrite;
    test_q   <= cmd_i.test;
    row_q    <= cmd_i.row;
    col_q    <= cmd_i.col;
    exp_q[0] <= bg_value(cmd_i.bg, cmd_i.row, cmd_i.col, BitW'(0)) ^ cmd_i.pol;
    exp_q[1] <= bg_value(cmd_i.bg, cmd_i.row, cmd_i.col, BitW'(1)) ^ cmd_i.pol;
  end

  logic cmd_spare_row;
  logic cmd_direct;
  logic cmd_run;

  assign cmd_spare_row = row_q >= RowW'(Rows);

  // Test pass: a spare row is accessed directly only while unused. Retest never
  // leaves the logical rows.
  always_comb begin
    cmd_direct = 1'b0;
    for (int i = 0; i < SpareRows; i++) begin
      if (row_q == RowW'(Rows + i) && !row_en[i]) begin
        cmd_direct = test_q;
      end
    end
  end

  assign cmd_run = acc_q && test_mode_i && (!cmd_spare_row || cmd_direct);

  // COPY OPERATIONS
  // A copy read leaves the named spare out of the read steering. Its spare row
  // is left out here, its slot in the read-data stage.
  logic                 copy_data;  // copy write data in a write
  logic [SpareRows-1:0] skip_row;

  if (HasCopy) begin : g_copy
    logic                    copy_q;
    logic                    skip_q;  // copy read only
    abr_report_e             skip_spare_q;
    logic                    copy_read;
    logic        [Slots-1:0] skip_slot;

    // Qualified by acc_q
    always_ff @(posedge clk_i) begin
      copy_q       <= cmd_i.copy;
      skip_q       <= cmd_i.skip;
      skip_spare_q <= cmd_i.skip_spare;
    end

    assign copy_read = cmd_run && !we_q && copy_q;
    assign copy_data = test_mode_i && copy_q;

    always_comb begin
      skip_row  = '0;
      skip_slot = '0;
      for (int i = 0; i < LocRows; i++) begin
        skip_row[i] = skip_spare_q == abr_report_e'(int'(RptLocRow0) + i);
      end
      for (int c = 0; c < LocCols; c++) begin
        skip_slot[c] = skip_spare_q == abr_report_e'(int'(RptLocCol0) + c);
      end
      if (IsTag) begin
        for (int j = 0; j < GlbRows; j++) begin
          skip_row[LocRows+j]  = skip_spare_q == abr_report_e'(int'(RptGlbRow0) + j);
          skip_slot[LocCols+j] = skip_spare_q == abr_report_e'(int'(RptComCol0) + j);
        end
      end
      skip_row  = skip_row & {SpareRows{copy_read && skip_q}};
      skip_slot = skip_slot & {Slots{copy_read && skip_q}};
    end

    // Read-data stage
    always_ff @(posedge clk_i or negedge rst_macro_ni) begin
      if (!rst_macro_ni) begin
        stg_copy_q <= 1'b0;
        stg_skip_q <= '0;
      end else begin
        stg_copy_q <= copy_read;
        stg_skip_q <= skip_slot;
      end
    end
  end else begin : g_no_copy
    // Without the option no unit issues a copy command, so the copy fields are
    // unused by design. An assertion below checks that none arrives.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_copy;
    assign unused_copy = ^{cmd_i.copy, cmd_i.skip, cmd_i.skip_spare};
    /* verilator lint_on UNUSEDSIGNAL */

    assign copy_data   = 1'b0;
    assign skip_row    = '0;
    assign stg_copy_q  = 1'b0;
    assign stg_skip_q  = '0;
  end

  // MACRO ACCESS
  logic                ram_en;
  logic                ram_we;
  logic [    RowW-1:0] ram_row;
  logic [    ColW-1:0] ram_col;
  logic [   RowAW-1:0] log_row;
  logic [    RowW-1:0] steered_row;
  logic [    Bits-1:0] word_wdata;
  logic [    Bits-1:0] word_rdata;
  logic [    Bits-1:0] test_wdata;
  logic [    Bits-1:0] plain_wdata;  // functional or test write data
  logic [   Slots-1:0] slot_wdata;
  logic [PhysBits-1:0] ram_rdata;

  assign log_row     = test_mode_i ? row_q[RowAW-1:0] : fn_addr_i[AddrW-1:ColW];
  assign ram_en      = test_mode_i ? cmd_run : fn_en_i && rst_macro_ni;
  assign ram_we      = test_mode_i ? we_q : fn_we_i;
  assign ram_row     = test_mode_i && cmd_spare_row ? row_q : steered_row;
  assign ram_col     = test_mode_i ? col_q : fn_addr_i[ColW-1:0];

  // A copy write takes the steered read data of the copy read before it,
  // straight from the macro output. Write data counts only in a write, so the
  // copy flag alone selects it. A copy write has neither functional data nor
  // a background, so its plain word is zero and the copy data is ORed in.
  assign test_wdata  = exp_word(exp_q & {2{test_mode_i && !copy_data}});
  assign plain_wdata = (fn_wdata_i & {Bits{!test_mode_i}}) | test_wdata;
  assign word_wdata  = plain_wdata | (word_rdata & {Bits{copy_data}});

  abr_ram #(
      .Shape(Shape)
  ) u_ram (
      .clk_i  (clk_i),
      .mem_i  (mem_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .row_i  (ram_row),
      .col_i  (ram_col),
      .wdata_i({slot_wdata, word_wdata}),
      .rdata_o(ram_rdata)
  );

  // STEERING
  abr_collar_steer #(
      .Shape  (Shape),
      .HasCopy(HasCopy)
  ) u_steer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block_i       (mem_i[BlockW-1:0]),
      .loc_row_en_i  (loc_row_en),
      .loc_row_addr_i(loc_row_addr),
      .loc_col_en_i  (loc_col_en),
      .loc_col_addr_i(loc_col_addr),
      .glb_row_i     (glb_row_i),
      .com_col_i     (com_col_i),
      .row_en_o      (row_en),
      .slot_en_o     (slot_en),
      .log_row_i     (log_row),
      .skip_row_i    (skip_row),
      .steered_row_o (steered_row),
      .test_mode_i   (test_mode_i),
      .copy_data_i   (copy_data),
      .exp_i         (exp_q),
      .plain_wdata_i (plain_wdata),
      .word_wdata_i  (word_wdata),
      .slot_wdata_o  (slot_wdata),
      .skip_slot_i   (stg_skip_q),
      .ram_rdata_i   (ram_rdata),
      .word_rdata_o  (word_rdata)
  );

  // The gate follows the test mode of the cycle the data is shown in, not that
  // of the read.
  assign fn_rdata_o = word_rdata & {Bits{!test_mode_i && rst_ni}};

  // COMPARE STAGE (T3)
  // One read or report in flight
  always_ff @(posedge clk_i or negedge rst_macro_ni) begin
    if (!rst_macro_ni) begin
      stg_read_q   <= 1'b0;
      stg_report_q <= 1'b0;
    end else begin
      stg_read_q   <= cmd_run && !we_q;
      stg_report_q <= rpt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stg_arg_q <= rpt_q ? row_q[2:0] : {test_q, exp_q};
  end

  // Unused slots are compared in a test pass only
  logic [Slots-1:0] slot_fail;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_fail[s] = stg_arg_q[2] && !slot_en[s] && (ram_rdata[Bits+s] ^ stg_arg_q[s%2]);
    end
  end

  // A copy read compares the unused slots only, which needs no mask on the
  // logical bits of the tree.
  abr_fail_sum_t slot_sum;

  if (HasCopy) begin : g_copy_sum
    always_comb begin
      slot_sum       = '0;
      slot_sum.fail  = |slot_fail;
      slot_sum.multi = Slots > 2 && &slot_fail;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (slot_fail[s]) slot_sum.lo = BitW'(Bits + s);
      end
      for (int s = 0; s < Slots; s++) begin
        if (slot_fail[s]) slot_sum.hi = BitW'(Bits + s);
      end
    end
  end else begin : g_no_copy_sum
    assign slot_sum = '0;
  end

  abr_fail_sum_t cmp_sum;

  abr_collar_cmp #(
      .Width(PhysBits)
  ) u_cmp (
      .fail_i({slot_fail, word_rdata ^ exp_word(stg_arg_q[1:0])}),
      .sum_o (cmp_sum)
  );

  // Spare report
  abr_fail_sum_t rpt_sum;

  always_comb begin
    rpt_sum      = '0;
    rpt_sum.fail = spare_en;
    rpt_sum.hi   = BitW'(view_addr[ViewW-2:LogRowW-1]);
    rpt_sum.lo   = view_addr[BitW-1:0];
  end

  // SUMMARY REGISTER (T4)
  abr_fail_sum_t sum_d;
  abr_fail_sum_t sum_q;

  always_comb begin
    sum_d = '0;
    if (stg_read_q && stg_copy_q) begin
      sum_d = slot_sum;
    end else if (stg_read_q) begin
      sum_d = cmp_sum;
    end else if (stg_report_q) begin
      sum_d = rpt_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_macro_ni) begin
    if (!rst_macro_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  // Alignment
  if (AlignStages == 0) begin : g_no_align
    assign sum_o = sum_q;
  end else begin : g_align
    abr_fail_sum_t [AlignStages-1:0] align_q;

    always_ff @(posedge clk_i or negedge rst_macro_ni) begin
      if (!rst_macro_ni) begin
        align_q <= '0;
      end else begin
        align_q[0] <= sum_q;
        for (int i = 1; i < AlignStages; i++) begin
          align_q[i] <= align_q[i-1];
        end
      end
    end

    assign sum_o = align_q[AlignStages-1];
  end

  // ASSERTIONS
  `ABR_ASSERT(FunctionalBlocked_A, test_mode_i |-> ram_en == cmd_run)
  `ABR_ASSERT(TestNeedsTestMode_A,
              cmd_i.valid && sel_i && (cmd_i.op == OpRead || cmd_i.op == OpWrite) |=> test_mode_i)
  `ABR_ASSERT(SummaryOnlyOnRead_A, !(stg_read_q || stg_report_q) |-> sum_d == '0)
  `ABR_ASSERT(ReportNeverMulti_A, stg_report_q |-> !sum_d.multi)
  `ABR_ASSERT(NoChainDuringBus_A, !(chain_en_i && bus_hit))
  `ABR_ASSERT(NoReportDuringBus_A, !(stg_report_q && bus_hit))

  for (genvar i = 0; i < LocRows; i++) begin : g_row_check
    `ABR_ASSERT(RowSpareKept_A,
                loc_row_en[i] && !chain_en_i |=> loc_row_en[i] && $stable(loc_row_addr[i]))
    `ABR_ASSERT(RowFusedKept_A,
                loc_row_en[i] && loc_row_fused[i] && !chain_en_i |=> loc_row_fused[i])
  end

  for (genvar c = 0; c < LocCols; c++) begin : g_col_check
    `ABR_ASSERT(ColSpareKept_A,
                loc_col_en[c] && !chain_en_i |=> loc_col_en[c] && $stable(loc_col_addr[c]))
    `ABR_ASSERT(ColFusedKept_A,
                loc_col_en[c] && loc_col_fused[c] && !chain_en_i |=> loc_col_fused[c])
  end

  // Repair register and bus answer
  `ABR_ASSERT(RepairFromBusOrChain_A, !bus_update && !chain_en_i |=> $stable(rep_q))
  `ABR_ASSERT(AbsentSpareRefused_A, bus_hit && bus_absent |-> rsp_o.refuse)
  `ABR_ASSERT(EnabledSpareWriteRefused_A,
              bus_hit && bus_i.op == BusWrite && spare_en |-> rsp_o.refuse)
  `ABR_ASSERT(
      OutOfRangeWriteRefused_A,
      bus_hit && bus_i.op == BusWrite && {1'b0, bus_i.rec.addr} >= (LogRowW + 1)'(bus_row ? Rows : Bits) |-> rsp_o.refuse)
  `ABR_ASSERT(FreeSpareMarkRefused_A, bus_hit && bus_i.op == BusMark && !spare_en |-> rsp_o.refuse)

  for (genvar i = 0; i < LocRows; i++) begin : g_row_write_check
    `ABR_ASSERT(RowWriteEnables_A,
                bus_update && bus_row && bus_i.op == BusWrite && bus_i.rec.spare == 1'(i) |=>
                loc_row_en[i] && loc_row_fused[i] == $past(
                    bus_i.fused
                ) && loc_row_addr[i] == $past(
                    bus_i.rec.addr[RowAW-1:0]
                ))
    `ABR_ASSERT(RowMarkFuses_A,
                bus_update && bus_row && bus_i.op == BusMark && bus_i.rec.spare == 1'(i) |=>
                loc_row_en[i] && loc_row_fused[i])
  end

  for (genvar c = 0; c < LocCols; c++) begin : g_col_write_check
    `ABR_ASSERT(ColWriteEnables_A,
                bus_update && bus_col && bus_i.op == BusWrite && bus_i.rec.spare == 1'(c) |=>
                loc_col_en[c] && loc_col_fused[c] == $past(
                    bus_i.fused
                ) && loc_col_addr[c] == $past(
                    bus_i.rec.addr[BitAW-1:0]
                ))
    `ABR_ASSERT(ColMarkFuses_A,
                bus_update && bus_col && bus_i.op == BusMark && bus_i.rec.spare == 1'(c) |=>
                loc_col_en[c] && loc_col_fused[c])
  end

  // Macro port
  // The RAM wrapper has no reset of its own, so its port is checked here.
  `ABR_ASSERT(RamRowInRange_A, ram_en |-> ram_row < RowW'(PhysRows))
  `ABR_ASSERT(TestModeReadsZero_A, test_mode_i |-> fn_rdata_o == '0)
  `ABR_ASSERT(SummaryAtCollarLat_A,
              sum_o.fail |-> $past
              (cmd_i.valid && sel_i && (cmd_i.op == OpRead || cmd_i.op == OpReport), CollarLat))

  for (genvar i = 0; i < SpareRows; i++) begin : g_drop_check
    `ABR_ASSERT(UsedSpareRowDropped_A,
                test_mode_i && acc_q && row_q == RowW'(Rows + i) && row_en[i] |-> !ram_en)
  end

  // Copy operations
  if (HasCopy) begin : g_copy_check
    `ABR_ASSERT(CopyReadOrWrite_A, cmd_i.valid && cmd_i.copy |-> cmd_i.op inside {OpRead, OpWrite})
    `ABR_ASSERT(CopyLogicalRow_A, cmd_i.valid && sel_i && cmd_i.copy |-> cmd_i.row < RowW'(Rows))
    `ABR_ASSERT(CopyWriteFollowsRead_A,
                cmd_i.valid && sel_i && cmd_i.op == OpWrite && cmd_i.copy |-> $past(
                    cmd_i.valid && sel_i && cmd_i.op == OpRead && cmd_i.copy
                ))
    `ABR_ASSERT(CopyWriteAfterRun_A, cmd_run && we_q && copy_data |-> stg_copy_q)
    `ABR_ASSERT(CopyWriteData_A, cmd_run && we_q && copy_data |-> word_wdata == word_rdata)
    `ABR_ASSERT(CopyReadSlotsOnly_A, stg_copy_q && sum_d.fail |-> sum_d.lo >= BitW'(Bits))
    `ABR_ASSERT(CopyReadRetestQuiet_A, stg_copy_q && !stg_arg_q[2] |-> sum_d == '0)
    `ABR_ASSERT(SkipOnCopyRead_A, stg_skip_q != '0 |-> stg_copy_q && $onehot(stg_skip_q))
  end else begin : g_no_copy_check
    `ABR_ASSERT(NoCopyCommand_A, cmd_i.valid |-> !cmd_i.copy)
  end

  // Compare tree
  // The tree is combinational, so its summary is checked against the failing
  // bits it was given here, where there is a clock.
`ifndef ABR_SYNTH
  logic [PhysBits-1:0] cmp_fail;

  assign cmp_fail = {slot_fail, word_rdata ^ exp_word(stg_arg_q[1:0])};
`endif

  `ABR_ASSERT(CompareAnyBit_A, cmp_sum.fail == (cmp_fail != '0))
  `ABR_ASSERT(CompareQuiet_A, !cmp_sum.fail |-> cmp_sum == '0)
  `ABR_ASSERT(
      CompareLowest_A,
      cmp_sum.fail |-> ((cmp_fail >> cmp_sum.lo) << cmp_sum.lo) == cmp_fail && ((cmp_fail >> cmp_sum.lo) & PhysBits'(1)) != '0)
  `ABR_ASSERT(CompareHighest_A, cmp_sum.fail |-> (cmp_fail >> cmp_sum.hi) == PhysBits'(1))
  `ABR_ASSERT(CompareMulti_A, cmp_sum.multi == ($countones(cmp_fail) > 2))

endmodule
