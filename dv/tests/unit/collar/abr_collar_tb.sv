// Unit testbench of the collar, the group repair register and the repair chain through them.
`include "abr_verdict.svh"

module abr_collar_tb #(
    parameter bit HasCopy = 1'b1  // collars with the copy path
);
  import abr_pkg::*;

  import "DPI-C" function void abr_dpi_mem_fill(
    input int mem,
    input int mode,
    input int seed
  );
  import "DPI-C" function void abr_dpi_fault_clear(input int mem);
  import "DPI-C" function int abr_dpi_fault_stuck(
    input int mem,
    input int row,
    input int col,
    input int bit_pos,
    input int value
  );
  import "DPI-C" function int abr_dpi_peek(
    input int mem,
    input int row,
    input int col,
    input int bit_pos
  );
  import "DPI-C" function longint abr_dpi_access_count(input int mem);
  import "DPI-C" function void abr_dpi_poke(
    input int mem,
    input int row,
    input int col,
    input int bit_pos,
    input int value
  );

  // DEVICES
  // Device 0 is tag bank 5 (group 1, block 1), device 1 is data buffer 33.
  localparam int NumDev = 2;
  localparam int TagMem = 5;
  localparam int TagGroup = 1;
  localparam int DbufMem = 33;
  localparam int DevMem[NumDev] = '{TagMem, DbufMem};
  localparam int DevRows[NumDev] = '{512, 128};
  localparam int DevPhysRows[NumDev] = '{516, 130};
  localparam int DevBits[NumDev] = '{80, 144};
  localparam int DevPhysBits[NumDev] = '{83, 146};
  localparam int TagChainLen = 2 * 11 + 9;
  localparam int DbufChainLen = 2 * 9 + 2 * 10;

  logic clk = 1'b0;
  logic rst_pin_n = 1'b1;  // rst_ni of the chip
  logic rst_n;
  logic rst_macro_n;

  always #5 clk = ~clk;

  // The collars take their resets from the chip's synchronizer
  abr_reset_sync u_reset_sync (
      .clk_i       (clk),
      .rst_ni      (rst_pin_n),
      .rst_no      (rst_n),
      .rst_macro_no(rst_macro_n)
  );

  logic          [ NumDev-1:0] fn_en;
  logic          [ NumDev-1:0] fn_we;
  logic          [       10:0] tag_addr;
  logic          [        8:0] dbuf_addr;
  logic          [       79:0] tag_wdata;
  logic          [      143:0] dbuf_wdata;
  logic          [       79:0] tag_rdata;
  logic          [      143:0] dbuf_rdata;
  logic          [ NumDev-1:0] test_mode;
  logic          [ NumDev-1:0] sel;
  abr_cmd_t                    cmd;
  abr_fail_sum_t [ NumDev-1:0] sum;
  abr_bus_req_t                bus;
  abr_bus_req_t                bus_in;  // broadcast seen by the targets
  logic                        bus_mode;  // broadcast from the arbiter
  abr_bus_rsp_t  [        2:0] rsp;
  abr_row_rep_t  [GlbRows-1:0] glb_row;
  abr_com_rep_t  [ComCols-1:0] com_col;
  logic                        chain_en;
  logic                        chain_si;
  logic          [        2:0] chain_so;

  abr_collar #(
      .Shape  (ShapeTag),
      .HasCopy(HasCopy)
  ) u_tag (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_macro_ni(rst_macro_n),
      .mem_i       (MemW'(TagMem)),
      .fn_en_i     (fn_en[0]),
      .fn_we_i     (fn_we[0]),
      .fn_addr_i   (tag_addr),
      .fn_wdata_i  (tag_wdata),
      .fn_rdata_o  (tag_rdata),
      .test_mode_i (test_mode[0]),
      .sel_i       (sel[0]),
      .cmd_i       (cmd),
      .sum_o       (sum[0]),
      .bus_i       (bus_in),
      .rsp_o       (rsp[0]),
      .glb_row_i   (glb_row),
      .com_col_i   (com_col),
      .chain_en_i  (chain_en),
      .chain_si_i  (chain_si),
      .chain_so_o  (chain_so[0])
  );

  abr_collar #(
      .Shape  (ShapeDbuf),
      .HasCopy(HasCopy)
  ) u_dbuf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_macro_ni(rst_macro_n),
      .mem_i       (MemW'(DbufMem)),
      .fn_en_i     (fn_en[1]),
      .fn_we_i     (fn_we[1]),
      .fn_addr_i   (dbuf_addr),
      .fn_wdata_i  (dbuf_wdata),
      .fn_rdata_o  (dbuf_rdata),
      .test_mode_i (test_mode[1]),
      .sel_i       (sel[1]),
      .cmd_i       (cmd),
      .sum_o       (sum[1]),
      .bus_i       (bus_in),
      .rsp_o       (rsp[1]),
      .glb_row_i   ('0),
      .com_col_i   ('0),
      .chain_en_i  (chain_en),
      .chain_si_i  (chain_so[0]),
      .chain_so_o  (chain_so[1])
  );

  abr_group_repair u_group (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_macro_ni(rst_macro_n),
      .group_i     (GroupW'(TagGroup)),
      .bus_i       (bus_in),
      .rsp_o       (rsp[2]),
      .glb_row_o   (glb_row),
      .com_col_o   (com_col),
      .chain_en_i  (chain_en),
      .chain_si_i  (chain_so[1]),
      .chain_so_o  (chain_so[2])
  );

  // REPAIR BUS
  localparam int NumSources = 4;

  abr_bus_req_t [NumSources-1:0] src_req;
  logic         [NumSources-1:0] src_gnt;
  abr_bus_req_t                  bus_out;
  logic         [NumSources-1:0] src_rsp_valid;
  abr_bus_rsp_t                  bus_rsp;
  logic                          lock;

  abr_repair_bus #(
      .NumSources(NumSources),
      .NumTargets(3)
  ) u_bus (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (src_req),
      .gnt_o      (src_gnt),
      .bus_o      (bus_out),
      .rsp_i      (rsp),
      .rsp_valid_o(src_rsp_valid),
      .rsp_o      (bus_rsp),
      .lock_i     (lock)
  );

  assign bus_in = bus_mode ? bus_out : bus;

  // The chain runs tag bank, data buffer, then group register
  logic chain_out;
  assign chain_out = chain_so[2];

  // MACRO PINS
  // The pins of each array model as {enable, write, row, column, data}, and a
  // count of their changes that also sees a change undone in the same step
  localparam int PinDataW = 146;
  localparam int PinW = 2 + RowW + ColW + PinDataW;

  logic [NumDev-1:0][PinW-1:0] pins;
  int                          pin_changes[NumDev] = '{0, 0};

  assign pins[0] = {
    u_tag.u_ram.en_i,
    u_tag.u_ram.we_i,
    u_tag.u_ram.row_i,
    u_tag.u_ram.col_i,
    PinDataW'(u_tag.u_ram.wdata_i)
  };
  assign pins[1] = {
    u_dbuf.u_ram.en_i,
    u_dbuf.u_ram.we_i,
    u_dbuf.u_ram.row_i,
    u_dbuf.u_ram.col_i,
    PinDataW'(u_dbuf.u_ram.wdata_i)
  };

  always @(pins[0]) pin_changes[0]++;
  always @(pins[1]) pin_changes[1]++;

  // REFERENCE STATE
  // Spare state as the specification defines it. Rows are listed in rising
  // priority: local 0, local 1, global 0, global 1. Slots likewise.
  // The fused flag and the address of a free spare carry no meaning.
  typedef struct {
    bit en;
    bit fused;
    int addr;
    int block;
  } spare_t;

  spare_t loc_row[NumDev][2];
  spare_t loc_col[NumDev][2];
  spare_t grp_row[2];
  spare_t grp_col[2];

  bit cell_val[int];  // cells written through the collar
  int stuck[int];  // stuck-at value per cell
  string first_error = "";
  int errors = 0;
  int checks = 0;
  int cycle;
  int fail_summaries;  // failing summaries expected and seen

  function automatic int cell_key(int dev, int row, int col, int bit_pos);
    return ((dev * 1024 + row) * 4 + col) * 256 + bit_pos;
  endfunction

  `ABR_FAIL_AT_TIME
  `ABR_CHECK

  function automatic int spare_rows(int dev);
    return dev == 0 ? 4 : 2;
  endfunction

  function automatic spare_t row_spare(int dev, int index);
    if (index < 2) return loc_row[dev][index];
    return grp_row[index-2];
  endfunction

  // Slot s of a device, with the common columns seen by block 1 only
  function automatic bit slot_used(int dev, int slot);
    if (dev == 1) return loc_col[dev][slot].en;
    if (slot == 0) return loc_col[dev][0].en;
    return grp_col[slot-1].en && grp_col[slot-1].block == TagMem % 4;
  endfunction

  function automatic int slot_addr(int dev, int slot);
    if (dev == 1 || slot == 0) return loc_col[dev][slot].addr;
    return grp_col[slot-1].addr;
  endfunction

  // A copy read can leave one spare row or slot out (skip)
  function automatic int served_row(int dev, int row, int skip = -1);
    int phys = row;
    for (int i = 0; i < spare_rows(dev); i++) begin
      spare_t spare = row_spare(dev, i);
      if (spare.en && spare.addr == row && i != skip) phys = DevRows[dev] + i;
    end
    return phys;
  endfunction

  // Physical position that serves a logical bit
  function automatic int served_bit(int dev, int bit_pos, int skip = -1);
    int phys = bit_pos;
    for (int s = 0; s < DevPhysBits[dev] - DevBits[dev]; s++) begin
      if (slot_used(dev, s) && slot_addr(dev, s) == bit_pos && s != skip) phys = DevBits[dev] + s;
    end
    return phys;
  endfunction

  function automatic bit background(abr_bg_e bg, int row, int col, int bit_pos);
    case (bg)
      BgSolid:   return 1'b0;
      BgChecker: return 1'(row ^ col ^ bit_pos);
      BgRowStr:  return 1'(row);
      default:   return 1'(col ^ bit_pos);
    endcase
  endfunction

  function automatic bit cell_read(int dev, int row, int col, int bit_pos);
    int key = cell_key(dev, row, col, bit_pos);
    if (stuck.exists(key)) return 1'(stuck[key]);
    if (cell_val.exists(key)) return cell_val[key];
    return 1'b0;
  endfunction

  function automatic void cell_write(int dev, int row, int col, int bit_pos, bit value);
    cell_val[cell_key(dev, row, col, bit_pos)] = value;
  endfunction

  // A write puts a logical bit into its normal cell and into every enabled
  // slot that names it
  function automatic void write_bit(int dev, int row, int col, int bit_pos, bit value);
    cell_write(dev, row, col, bit_pos, value);
    for (int s = 0; s < DevPhysBits[dev] - DevBits[dev]; s++) begin
      if (slot_used(dev, s) && slot_addr(dev, s) == bit_pos) begin
        cell_write(dev, row, col, DevBits[dev] + s, value);
      end
    end
  endfunction

  function automatic void inject_stuck(int dev, int row, int col, int bit_pos, int value);
    void'(abr_dpi_fault_stuck(DevMem[dev], row, col, bit_pos, value));
    stuck[cell_key(dev, row, col, bit_pos)] = value;
  endfunction

  // Physical row of a test operation, or -1 when it is dropped
  function automatic int test_row(int dev, abr_cmd_t op);
    int row = int'(op.row);
    if (row < DevRows[dev]) return served_row(dev, row);
    if (!op.test || row >= DevPhysRows[dev]) return -1;
    if (row_spare(dev, row - DevRows[dev]).en) return -1;
    return row;
  endfunction

  function automatic abr_fail_sum_t report(int dev, int code, output abr_fail_sum_t care);
    abr_fail_sum_t res = '0;
    spare_t        spare = '{0, 0, 0, 0};
    case (code)
      0, 1: spare = loc_row[dev][code];
      2: spare = loc_col[dev][0];
      3: if (dev == 1) spare = loc_col[dev][1];
      4, 5: if (dev == 0) spare = grp_row[code-4];
      default: if (dev == 0) spare = grp_col[code-6];
    endcase
    res.fail = spare.en;
    res.lo   = BitW'(spare.addr);
    res.hi   = BitW'((spare.block << 1) | (spare.addr >> 8));
    care     = '1;
    if (!spare.en) begin
      care.lo = '0;
      care.hi = '0;
    end
    return res;
  endfunction

  // COPY OPERATIONS
  // A copy read takes the logical word through the steering, with the named
  // spare left out, and compares the unused slots only in a test pass. The
  // copy write after it writes that word through the full steering, and the
  // unused slots take the write's background.
  bit copy_word[NumDev][144];

  function automatic int skip_row_index(int dev, abr_cmd_t op);
    if (!op.skip) return -1;
    case (op.skip_spare)
      RptLocRow0: return 0;
      RptLocRow1: return 1;
      RptGlbRow0: return dev == 0 ? 2 : -1;
      RptGlbRow1: return dev == 0 ? 3 : -1;
      default:    return -1;
    endcase
  endfunction

  function automatic int skip_slot_index(int dev, abr_cmd_t op);
    if (!op.skip) return -1;
    case (op.skip_spare)
      RptLocCol0: return 0;
      RptLocCol1: return dev == 1 ? 1 : -1;
      RptComCol0: return dev == 0 ? 1 : -1;
      RptComCol1: return dev == 0 ? 2 : -1;
      default:    return -1;
    endcase
  endfunction

  function automatic abr_fail_sum_t expect_copy(int dev, abr_cmd_t op);
    abr_fail_sum_t res = '0;
    int            col = int'(op.col);
    int            row;
    int            fails              [$];
    if (op.op == OpRead) begin
      row = served_row(dev, int'(op.row), skip_row_index(dev, op));
      for (int k = 0; k < DevBits[dev]; k++) begin
        copy_word[dev][k] = cell_read(dev, row, col, served_bit(dev, k, skip_slot_index(dev, op)));
      end
    end else begin
      row = served_row(dev, int'(op.row));
      for (int k = 0; k < DevBits[dev]; k++) write_bit(dev, row, col, k, copy_word[dev][k]);
    end
    for (int s = 0; s < DevPhysBits[dev] - DevBits[dev]; s++) begin
      int slot = DevBits[dev] + s;
      bit value = background(op.bg, int'(op.row), col, slot) ^ op.pol;
      if (slot_used(dev, s)) continue;
      if (op.op == OpWrite) cell_write(dev, row, col, slot, value);
      else if (op.test && cell_read(dev, row, col, slot) != value) fails.push_back(slot);
    end
    if (fails.size() > 0) begin
      res.fail  = 1'b1;
      res.lo    = BitW'(fails[0]);
      res.hi    = BitW'(fails[fails.size()-1]);
      res.multi = fails.size() > 2;
    end
    return res;
  endfunction

  // Expected summary of one command at one device, applying its writes
  function automatic abr_fail_sum_t expect_cmd(int dev, abr_cmd_t op, output abr_fail_sum_t care);
    abr_fail_sum_t res = '0;
    int            row;
    int            col = int'(op.col);
    int            fails              [$];
    care = '1;
    if (!op.valid) return res;
    if (op.op == OpReport) return report(dev, int'(op.row[2:0]), care);
    if (op.copy) return expect_copy(dev, op);
    row = test_row(dev, op);
    if (row < 0) return res;
    for (int k = 0; k < DevBits[dev]; k++) begin
      bit value = background(op.bg, int'(op.row), col, k) ^ op.pol;
      if (op.op == OpWrite) begin
        write_bit(dev, row, col, k, value);
      end else if (cell_read(dev, row, col, served_bit(dev, k)) != value) begin
        fails.push_back(k);
      end
    end
    for (int s = 0; s < DevPhysBits[dev] - DevBits[dev]; s++) begin
      int slot = DevBits[dev] + s;
      bit value = background(op.bg, int'(op.row), col, slot) ^ op.pol;
      if (slot_used(dev, s)) continue;
      if (op.op == OpWrite) cell_write(dev, row, col, slot, value);
      else if (op.test && cell_read(dev, row, col, slot) != value) fails.push_back(slot);
    end
    if (fails.size() > 0) begin
      res.fail  = 1'b1;
      res.lo    = BitW'(fails[0]);
      res.hi    = BitW'(fails[fails.size()-1]);
      res.multi = fails.size() > 2;
    end
    return res;
  endfunction

  // DRIVERS
  abr_fail_sum_t expected     [int][NumDev];
  abr_fail_sum_t expected_care[int][NumDev];  // bits that carry meaning

  task automatic idle_inputs();
    fn_en    = '0;
    fn_we    = '0;
    cmd      = '0;
    bus      = '0;
    lock     = 1'b0;
    chain_en = 1'b0;
    chain_si = 1'b0;
  endtask

  // Inputs change at the falling edge. A summary is due CollarLat cycles
  // after the command, and every cycle's summary is checked.
  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    if (expected.exists(cycle - CollarLat)) begin
      for (int d = 0; d < NumDev; d++) begin
        if (expected[cycle-CollarLat][d].fail && sum[d].fail) fail_summaries++;
        check((sum[d] & expected_care[cycle-CollarLat][d]) == expected[cycle-CollarLat][d],
              $sformatf(
              "dev %0d summary of cycle %0d: got %p, expected %p",
              d,
              cycle - CollarLat,
              sum[d],
              expected[cycle-CollarLat][d]
              ));
      end
      expected.delete(cycle - CollarLat);
      expected_care.delete(cycle - CollarLat);
    end else begin
      for (int d = 0; d < NumDev; d++) begin
        check(sum[d] == '0, $sformatf("dev %0d summary without a command: %p", d, sum[d]));
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic issue(abr_cmd_t op);
    abr_cmd_t local_op;
    cmd = op;
    for (int d = 0; d < NumDev; d++) begin
      local_op           = op;
      local_op.valid     = op.valid && sel[d];
      expected[cycle][d] = expect_cmd(d, local_op, expected_care[cycle][d]);
      expected[cycle][d] &= expected_care[cycle][d];
    end
    step();
  endtask

  task automatic drain();
    repeat (CollarLat + 1) step();
  endtask

  // Answers of the three targets to one broadcast, the answer bits that carry
  // meaning, and the write or mark it makes
  function automatic void model_bus(abr_bus_req_t req, output abr_bus_rsp_t want[3],
                                    output abr_bus_rsp_t care[3]);
    int            owner = -1;
    int            spare = int'(req.rec.spare);
    int            addr = int'(req.rec.addr);
    spare_t        state = '{0, 0, 0, 0};
    bit            absent;
    bit            in_range = 1'b0;
    bit            refuse;
    abr_rep_kind_e kind = req.rec.kind;
    if ((kind == RepLocRow || kind == RepLocCol) && req.rec.target == TagMem) owner = 0;
    if ((kind == RepLocRow || kind == RepLocCol) && req.rec.target == DbufMem) owner = 1;
    if ((kind == RepGlbRow || kind == RepComCol) && req.rec.target == TagGroup) owner = 2;
    absent = owner == 0 && kind == RepLocCol && spare == 1;
    if (owner >= 0 && !absent) begin
      case (kind)
        RepLocRow: state = loc_row[owner][spare];
        RepLocCol: state = loc_col[owner][spare];
        RepGlbRow: state = grp_row[spare];
        default:   state = grp_col[spare];
      endcase
    end
    if (owner >= 0) begin
      in_range = (kind == RepLocRow || kind == RepGlbRow) ? addr < DevRows[owner%2] :
          addr < DevBits[owner%2];
    end
    refuse = absent || (req.op == BusWrite && (state.en || !in_range)) ||
        (req.op == BusMark && (!state.en || state.fused));
    for (int t = 0; t < 3; t++) begin
      want[t] = '0;
      care[t] = '1;
      if (t == owner && req.valid) begin
        want[t].hit    = 1'b1;
        want[t].refuse = refuse;
        want[t].en     = state.en;
        want[t].fused  = state.en && state.fused;
        want[t].addr   = state.en ? LogRowW'(state.addr) : '0;
        want[t].block  = kind == RepComCol ? BlockW'(state.block) : '0;
        if (!state.en) begin
          care[t].fused = 1'b0;
          care[t].addr  = '0;
        end
      end
    end
    if (req.valid && owner >= 0 && !refuse && req.op inside {BusWrite, BusMark}) begin
      if (req.op == BusWrite) state = '{1, req.fused, addr, int'(req.rec.block)};
      else state.fused = 1'b1;
      case (kind)
        RepLocRow: loc_row[owner][spare] = state;
        RepLocCol: loc_col[owner][spare] = state;
        RepGlbRow: grp_row[spare] = state;
        default:   grp_col[spare] = state;
      endcase
    end
  endfunction

  // One repair-bus broadcast, checked against the refusal rules
  task automatic bus_send(abr_bus_op_e op, abr_rep_kind_e kind, int target, int spare, int block,
                          int addr, bit fused = 1'b0);
    abr_bus_rsp_t want[3];
    abr_bus_rsp_t care[3];
    bus.valid      = 1'b1;
    bus.op         = op;
    bus.fused      = fused;
    bus.rec.kind   = kind;
    bus.rec.target = MemW'(target);
    bus.rec.spare  = 1'(spare);
    bus.rec.block  = BlockW'(block);
    bus.rec.addr   = LogRowW'(addr);
    #1;
    model_bus(bus, want, care);
    for (int t = 0; t < 3; t++) begin
      check((rsp[t] & care[t]) == want[t], $sformatf(
            "answer of target %0d to %s kind %0d spare %0d addr %0d: %p, expected %p",
            t,
            op.name(),
            kind,
            spare,
            addr,
            rsp[t],
            want[t]
            ));
    end
    step();
  endtask

  task automatic reset_all();
    idle_inputs();
    test_mode = '0;
    sel       = '0;
    bus_mode  = 1'b0;
    src_req   = '0;
    rst_pin_n = 1'b0;
    foreach (loc_row[d, i]) loc_row[d][i] = '{0, 0, 0, 0};
    foreach (loc_col[d, i]) loc_col[d][i] = '{0, 0, 0, 0};
    foreach (grp_row[i]) grp_row[i] = '{0, 0, 0, 0};
    foreach (grp_col[i]) grp_col[i] = '{0, 0, 0, 0};
    cell_val.delete();
    stuck.delete();
    for (int d = 0; d < NumDev; d++) begin
      abr_dpi_fault_clear(DevMem[d]);
      abr_dpi_mem_fill(DevMem[d], 0, 0);
    end
    repeat (3) @(negedge clk);
    rst_pin_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Spares used by several tests. Global row 1 and local row 0 both hold row 6,
  // so the global row serves it. Common column 1 of block 1 overrides local
  // column 0 on bit 5, and common column 0 belongs to block 2, which leaves an
  // odd slot unused. Each used spare row differs in parity from the row it
  // serves, so the row stripe tells them apart.
  task automatic program_spares();
    bus_send(BusWrite, RepLocRow, TagMem, 0, 0, 6);
    bus_send(BusWrite, RepLocRow, TagMem, 1, 0, 20);
    bus_send(BusWrite, RepGlbRow, TagGroup, 1, 0, 6);
    bus_send(BusWrite, RepLocCol, TagMem, 0, 0, 5);
    bus_send(BusWrite, RepComCol, TagGroup, 1, 1, 5);
    bus_send(BusWrite, RepComCol, TagGroup, 0, 2, 9);
    bus_send(BusWrite, RepLocRow, DbufMem, 1, 0, 100);
    bus_send(BusWrite, RepLocCol, DbufMem, 1, 0, 143);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 143);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 17);
  endtask

  // TESTS
  task automatic test_refuse();
    // row and bit out of range on free spares
    bus_send(BusWrite, RepLocCol, TagMem, 0, 0, 80);
    bus_send(BusWrite, RepComCol, TagGroup, 1, 3, 80);
    bus_send(BusWrite, RepLocCol, DbufMem, 1, 0, 144);
    bus_send(BusWrite, RepLocRow, DbufMem, 0, 0, 128);
    program_spares();
    // enabled spare, absent spare, unknown target
    bus_send(BusWrite, RepLocRow, TagMem, 0, 0, 9);
    bus_send(BusWrite, RepLocCol, TagMem, 1, 0, 3);
    bus_send(BusWrite, RepGlbRow, TagGroup, 1, 0, 3);
    bus_send(BusWrite, RepLocRow, 6, 0, 0, 3);
    bus_send(BusWrite, RepGlbRow, 9, 0, 0, 3);
    bus_send(BusQuery, RepLocCol, TagMem, 1, 0, 0);
    // good edge values
    bus_send(BusWrite, RepLocRow, DbufMem, 0, 0, 127);
    bus_send(BusWrite, RepGlbRow, TagGroup, 0, 0, 511);
    // queries of every spare
    for (int s = 0; s < 2; s++) begin
      bus_send(BusQuery, RepLocRow, TagMem, s, 0, 0);
      bus_send(BusQuery, RepLocRow, DbufMem, s, 0, 0);
      bus_send(BusQuery, RepLocCol, DbufMem, s, 0, 0);
      bus_send(BusQuery, RepGlbRow, TagGroup, s, 0, 0);
      bus_send(BusQuery, RepComCol, TagGroup, s, 0, 0);
    end
    bus_send(BusQuery, RepLocCol, TagMem, 0, 0, 0);
    // report commands
    sel       = '1;
    test_mode = '1;
    for (int code = 0; code < 8; code++) begin
      abr_cmd_t op = '0;
      op.valid = 1'b1;
      op.op    = OpReport;
      op.row   = RowW'(code);
      issue(op);
    end
    drain();
  endtask

  task automatic func_write(int dev, int addr, logic [143:0] data);
    int row = addr / 4;
    int col = addr % 4;
    int phys = served_row(dev, row);
    fn_en[dev] = 1'b1;
    fn_we[dev] = 1'b1;
    if (dev == 0) begin
      tag_addr  = 11'(addr);
      tag_wdata = data[79:0];
    end else begin
      dbuf_addr  = 9'(addr);
      dbuf_wdata = data;
    end
    for (int k = 0; k < DevBits[dev]; k++) write_bit(dev, phys, col, k, data[k]);
    step();
  endtask

  // Read through the functional port and check the data and the cells behind it
  task automatic func_read(int dev, int addr, bit blocked);
    int           row = addr / 4;
    int           col = addr % 4;
    int           phys = served_row(dev, row);
    logic [143:0] want = '0;
    logic [143:0] got;
    fn_en[dev] = 1'b1;
    fn_we[dev] = 1'b0;
    if (dev == 0) tag_addr = 11'(addr);
    else dbuf_addr = 9'(addr);
    for (int k = 0; k < DevBits[dev]; k++) begin
      want[k] = cell_read(dev, phys, col, served_bit(dev, k));
      if (!stuck.exists(cell_key(dev, phys, col, served_bit(dev, k)))) begin
        check(
            abr_dpi_peek(DevMem[dev], phys, col, served_bit(dev, k)) == int'(want[k]), $sformatf(
            "dev %0d cell (%0d, %0d, %0d) holds the wrong value", dev, phys, col, served_bit(dev, k)
            ));
      end
    end
    step();
    got = dev == 0 ? 144'(tag_rdata) : dbuf_rdata;
    if (blocked) want = '0;
    check(got == want, $sformatf("dev %0d read of word %0d: %h, expected %h", dev, addr, got, want
          ));
  endtask

  task automatic test_functional();
    int           addrs[$];
    logic [143:0] data;
    program_spares();
    // words on spare-served rows and plain rows
    addrs = '{0, 1, 6 * 4, 6 * 4 + 3, 20 * 4 + 2, 100 * 4 + 1, 100 * 4 + 3, 33, 511 * 4 + 3};
    foreach (addrs[i]) begin
      for (int d = 0; d < NumDev; d++) begin
        data = {$urandom, $urandom, $urandom, $urandom, $urandom};
        func_write(d, addrs[i] % (DevRows[d] * 4), data);
      end
    end
    foreach (addrs[i]) begin
      for (int d = 0; d < NumDev; d++) func_read(d, addrs[i] % (DevRows[d] * 4), 1'b0);
    end
    // a memory under test drops functional access and reads zero
    test_mode = 2'b01;
    begin
      longint count_before = abr_dpi_access_count(TagMem);
      func_write(1, 5, '1);
      fn_en[0]  = 1'b1;
      fn_we[0]  = 1'b1;
      tag_addr  = 11'd5;
      tag_wdata = '1;
      step();
      check(abr_dpi_access_count(TagMem) == count_before,
            "functional access reached a memory under test");
      func_read(0, 5, 1'b1);
    end
    test_mode = '0;
    func_read(0, 5, 1'b0);
    func_read(1, 5, 1'b0);
  endtask

  // CORE RESET BETWEEN EDGES
  // Every cell of a device's array against the reference
  task automatic check_array(int dev, string what);
    int wrong = 0;
    int first_row = -1;
    int first_col = -1;
    int first_bit = -1;
    for (int row = 0; row < DevPhysRows[dev]; row++) begin
      for (int col = 0; col < 4; col++) begin
        for (int k = 0; k < DevPhysBits[dev]; k++) begin
          if (abr_dpi_peek(DevMem[dev], row, col, k) != int'(cell_read(dev, row, col, k))) begin
            if (wrong == 0) begin
              first_row = row;
              first_col = col;
              first_bit = k;
            end
            wrong++;
          end
        end
      end
    end
    check(wrong == 0, $sformatf(
          "%s: dev %0d has %0d wrong cells, the first at (%0d, %0d, %0d)",
          what,
          dev,
          wrong,
          first_row,
          first_col,
          first_bit
          ));
  endtask

  task automatic present(int dev, bit write, int addr, logic [143:0] data);
    fn_en[dev] = 1'b1;
    fn_we[dev] = write;
    if (dev == 0) begin
      tag_addr  = 11'(addr);
      tag_wdata = data[79:0];
    end else begin
      dbuf_addr  = 9'(addr);
      dbuf_wdata = data;
    end
  endtask

  // rst_ni falls 0.4 of a period after a rising edge while each collar is
  // given a functional write to a row that a spare row serves (spare is an
  // index in the row priority list). The macro pins must hold from the fall
  // to the next edge, which carries the write out in full. Accesses in reset
  // are dropped, the spares are free after it, and the arrays hold exactly
  // what the bench wrote.
  task automatic reset_in_write(int served[NumDev], int spare[NumDev]);
    int                write_addr[NumDev];
    int                phys      [NumDev];
    int                row_words [     $];
    logic   [   143:0] data      [NumDev];
    logic   [   143:0] late      [NumDev];
    logic   [PinW-1:0] held      [NumDev];
    int                changes   [NumDev];
    longint            accesses  [NumDev];
    for (int d = 0; d < NumDev; d++) begin
      words_of_rows('{served[d] - 1, served[d], served[d] + 1}, row_words);
      func_fill(d, row_words);
    end
    if (spare[0] < 2) bus_send(BusWrite, RepLocRow, TagMem, spare[0], 0, served[0]);
    else bus_send(BusWrite, RepGlbRow, TagGroup, spare[0] - 2, 0, served[0]);
    bus_send(BusWrite, RepLocRow, DbufMem, spare[1], 0, served[1]);
    for (int d = 0; d < NumDev; d++) begin
      words_of_rows('{served[d]}, row_words);
      func_fill(d, row_words);
      write_addr[d] = served[d] * 4 + 1 + d;
      phys[d]       = served_row(d, served[d]);
      data[d]       = {$urandom, $urandom, $urandom, $urandom, $urandom};
      late[d]       = {$urandom, $urandom, $urandom, $urandom, $urandom};
      check(phys[d] == DevRows[d] + spare[d], $sformatf(
            "dev %0d row %0d not on its spare", d, served[d]));
    end

    // the write is offered just after an edge
    @(posedge clk);
    #1;
    for (int d = 0; d < NumDev; d++) present(d, 1'b1, write_addr[d], data[d]);
    #3;
    for (int d = 0; d < NumDev; d++) begin
      held[d]    = pins[d];
      changes[d] = pin_changes[d];
      check(
          held[d][PinW-1-:2] == 2'b11 &&
            int'(held[d][PinDataW+ColW+:RowW]) == phys[d] &&
            int'(held[d][PinDataW+:ColW]) == write_addr[d] % 4 &&
            ((144'(held[d]) ^ data[d]) & ('1 >> (144 - DevBits[d]))) == '0,
          $sformatf(
          "dev %0d macro pins %h before the reset, expected a write of %h to (%0d, %0d)",
          d,
          held[d],
          data[d],
          phys[d],
          write_addr[d] % 4
          ));
    end
    rst_pin_n = 1'b0;
    #1;
    check(!rst_n, "core reset not asserted with rst_ni");
    check(tag_rdata == '0 && dbuf_rdata == '0, "read data not zero in reset");
    #4;
    for (int d = 0; d < NumDev; d++) begin
      check(pins[d] == held[d] && pin_changes[d] == changes[d], $sformatf(
            "dev %0d macro pins changed %0d times between the fall of rst_ni and the edge: %h, held %h",
            d,
            pin_changes[d] - changes[d],
            pins[d],
            held[d]
            ));
    end

    // the edge takes the write, and the spares are free from here
    for (int d = 0; d < NumDev; d++) begin
      for (int k = 0; k < DevBits[d]; k++) write_bit(d, phys[d], write_addr[d] % 4, k, data[d][k]);
    end
    foreach (loc_row[d, i]) loc_row[d][i] = '{0, 0, 0, 0};
    foreach (loc_col[d, i]) loc_col[d][i] = '{0, 0, 0, 0};
    foreach (grp_row[i]) grp_row[i] = '{0, 0, 0, 0};
    foreach (grp_col[i]) grp_col[i] = '{0, 0, 0, 0};
    @(posedge clk);
    #1;
    check(!rst_macro_n, "macro reset not asserted at the first edge");
    for (int d = 0; d < NumDev; d++) accesses[d] = abr_dpi_access_count(DevMem[d]);

    // writes and reads offered in reset
    for (int c = 0; c < 4; c++) begin
      for (int d = 0; d < NumDev; d++) present(d, c % 2 == 0, (served[d] + 1) * 4 + c, late[d]);
      #1;
      for (int d = 0; d < NumDev; d++) begin
        check(!pins[d][PinW-1], $sformatf("dev %0d macro enabled in reset", d));
      end
      check(tag_rdata == '0 && dbuf_rdata == '0, "read data not zero in reset");
      @(posedge clk);
      #1;
    end
    idle_inputs();
    @(negedge clk);
    rst_pin_n = 1'b1;
    repeat (2) @(negedge clk);
    check(rst_n && rst_macro_n, "resets not released");
    for (int d = 0; d < NumDev; d++) begin
      check(abr_dpi_access_count(DevMem[d]) == accesses[d], $sformatf("dev %0d accessed in reset", d
            ));
    end

    // a read in the first cycle after the release finds the row's own cells
    func_read(0, write_addr[0], 1'b0);
    func_read(1, write_addr[1], 1'b0);
    for (int d = 0; d < NumDev; d++) check_array(d, "after the reset");
    bus_send(BusQuery, spare[0] < 2 ? RepLocRow : RepGlbRow, spare[0] < 2 ? TagMem : TagGroup,
             spare[0] % 2, 0, 0);
    bus_send(BusQuery, RepLocRow, DbufMem, spare[1], 0, 0);
  endtask

  // Local rows of both collars, then a global row of the tag bank's group
  task automatic test_reset_write();
    reset_in_write('{6, 100}, '{0, 1});
    reset_in_write('{40, 50}, '{3, 0});
  endtask

  // Write then read every address of a row list in each background and
  // polarity. A test pass covers the spare rows and slots, a retest does not.
  task automatic run_pass(bit test, int rows[$]);
    abr_cmd_t op;
    for (int bg = 0; bg < 4; bg++) begin
      for (int pol = 0; pol < 2; pol++) begin
        for (int phase = 0; phase < 2; phase++) begin
          foreach (rows[i]) begin
            for (int col = 0; col < 4; col++) begin
              op       = '0;
              op.valid = 1'b1;
              op.op    = phase == 0 ? OpWrite : OpRead;
              op.test  = test;
              op.row   = RowW'(rows[i]);
              op.col   = ColW'(col);
              op.pol   = 1'(pol);
              op.bg    = abr_bg_e'(bg);
              issue(op);
            end
          end
        end
      end
    end
    drain();
  endtask

  task automatic inject_faults();
    // tag: plain cell, unused global row, unused common slot, shadowed local
    // slot, served and replaced cells of row 6, three and two bits in a word
    inject_stuck(0, 3, 1, 12, 1);
    inject_stuck(0, 514, 2, 40, 1);
    inject_stuck(0, 9, 0, 81, 1);
    inject_stuck(0, 11, 0, 80, 1);
    inject_stuck(0, 515, 0, 0, 1);
    inject_stuck(0, 6, 0, 1, 1);
    inject_stuck(0, 30, 3, 2, 1);
    inject_stuck(0, 30, 3, 3, 1);
    inject_stuck(0, 30, 3, 4, 1);
    inject_stuck(0, 31, 0, 10, 1);
    inject_stuck(0, 31, 0, 70, 0);
    // data buffer: enabled spare row, unused spare row, shadowed slot, replaced
    // bit and the slot that serves it
    inject_stuck(1, 129, 0, 3, 1);
    inject_stuck(1, 128, 1, 100, 1);
    inject_stuck(1, 4, 0, 144, 1);
    inject_stuck(1, 5, 1, 143, 1);
    inject_stuck(1, 6, 2, 145, 0);
  endtask

  task automatic test_march(bit retest);
    int rows[$] = '{
        0,
        3,
        4,
        5,
        6,
        7,
        9,
        11,
        20,
        30,
        31,
        100,
        126,
        127,
        128,
        129,
        130,
        131,
        511,
        512,
        513,
        514,
        515,
        516
    };
    program_spares();
    inject_faults();
    sel       = '1;
    test_mode = '1;
    run_pass(!retest, rows);
    // the data buffer sits this pass out
    sel = 2'b01;
    begin
      longint count_before = abr_dpi_access_count(DbufMem);
      run_pass(!retest, '{5, 6, 128});
      check(abr_dpi_access_count(DbufMem) == count_before, "unselected memory was accessed");
    end
  endtask

  // Shift the whole chain with recirculation, check the bit order against the
  // register layout, then load a new image and check that it steers. Bits
  // that carry no meaning (fused flag and address of a free spare) are masked.
  int group_chain_len;  // measured, with or without fused flags

  function automatic void push_field(ref bit stream[$], ref bit care[$], input spare_t spare,
                                     input bit has_fused, input int value, input int width);
    stream.push_back(spare.en);
    care.push_back(1'b1);
    if (has_fused) begin
      stream.push_back(spare.fused);
      care.push_back(spare.en);
    end
    for (int b = width - 1; b >= 0; b--) begin
      stream.push_back(1'(value >> b));
      care.push_back(spare.en);
    end
  endfunction

  function automatic void image(ref bit stream[$], ref bit care[$]);
    bit group_fused = group_chain_len == 44;
    stream.delete();
    care.delete();
    // group register: global rows, then common columns with their block
    for (int j = 0; j < 2; j++)
    push_field(stream, care, grp_row[j], group_fused, grp_row[j].addr, 9);
    for (int j = 0; j < 2; j++) begin
      push_field(stream, care, grp_col[j], group_fused, (grp_col[j].block << 7) | grp_col[j].addr,
                 9);
    end
    // data buffer: 7-bit rows, 8-bit columns
    for (int i = 0; i < 2; i++)
    push_field(stream, care, loc_row[1][i], 1'b1, loc_row[1][i].addr, 7);
    for (int i = 0; i < 2; i++)
    push_field(stream, care, loc_col[1][i], 1'b1, loc_col[1][i].addr, 8);
    // tag bank: 9-bit rows, one 7-bit column
    for (int i = 0; i < 2; i++)
    push_field(stream, care, loc_row[0][i], 1'b1, loc_row[0][i].addr, 9);
    push_field(stream, care, loc_col[0][0], 1'b1, loc_col[0][0].addr, 7);
  endfunction

  // The chain is flushed with zeros and a single one is sent through it, so
  // its length is the number of shifts until the one comes out. This clears
  // every spare.
  task automatic measure_chain();
    int length = 0;
    for (int i = 0; i < 200; i++) begin
      chain_en = 1'b1;
      step();
    end
    chain_en = 1'b1;
    chain_si = 1'b1;
    step();
    do begin
      chain_en = 1'b1;
      #1;
      length++;
      if (chain_out) break;
      step();
    end while (length < 200);
    step();
    group_chain_len = length - TagChainLen - DbufChainLen;
    check(group_chain_len == 40 || group_chain_len == 44, $sformatf(
          "chain length %0d, collars %0d and %0d", length, TagChainLen, DbufChainLen));
    for (int i = 0; i < length; i++) begin
      chain_en = 1'b1;
      step();
    end
  endtask

  // Shifts the chain by its length, recirculating, and returns what came out
  task automatic chain_readout(output bit got[$]);
    got.delete();
    for (int i = 0; i < TagChainLen + DbufChainLen + group_chain_len; i++) begin
      chain_en = 1'b1;
      chain_si = chain_out;
      #1;
      got.push_back(chain_out);
      step();
    end
  endtask

  task automatic chain_load(input bit data[$]);
    foreach (data[i]) begin
      chain_en = 1'b1;
      chain_si = data[i];
      step();
    end
  endtask

  function automatic void check_image(bit got[$], bit want[$], bit care[$], string what);
    bit same = got.size() == want.size();
    for (int i = 0; same && i < want.size(); i++) begin
      if (care[i] && got[i] != want[i]) same = 1'b0;
    end
    check(same, $sformatf("%s %p, expected %p under care %p", what, got, want, care));
  endfunction

  task automatic test_chain();
    bit want[$];
    bit care[$];
    bit got [$];
    measure_chain();
    program_spares();
    image(want, care);
    chain_readout(got);
    check_image(got, want, care, "chain readout");
    // the recirculated image still steers and answers queries
    bus_send(BusQuery, RepGlbRow, TagGroup, 1, 0, 0);
    bus_send(BusQuery, RepLocCol, DbufMem, 0, 0, 0);
    bus_send(BusQuery, RepLocRow, TagMem, 1, 0, 0);
    func_write(0, 6 * 4 + 1, 144'h1234_5678_9abc_def0_1357);
    func_read(0, 6 * 4 + 1, 1'b0);
    // load an image with data buffer local row 0 on row 55 and nothing else
    foreach (loc_row[d, i]) loc_row[d][i] = '{0, 0, 0, 0};
    foreach (loc_col[d, i]) loc_col[d][i] = '{0, 0, 0, 0};
    foreach (grp_row[i]) grp_row[i] = '{0, 0, 0, 0};
    foreach (grp_col[i]) grp_col[i] = '{0, 0, 0, 0};
    loc_row[1][0] = '{1, 1, 55, 0};
    image(want, care);
    chain_load(want);
    for (int s = 0; s < 2; s++) begin
      bus_send(BusQuery, RepLocRow, DbufMem, s, 0, 0);
      bus_send(BusQuery, RepLocRow, TagMem, s, 0, 0);
      bus_send(BusQuery, RepGlbRow, TagGroup, s, 0, 0);
    end
    func_write(1, 55 * 4 + 2, '1);
    func_read(1, 55 * 4 + 2, 1'b0);
  endtask

  // Fused flags: writes from the fuse store, marks of enabled spares, refusal
  // of marks on free, fused and absent spares, and the flags in queries, in
  // reports and on the chain.
  task automatic test_fused();
    bit want[$];
    bit care[$];
    bit got [$];
    measure_chain();
    bus_send(BusMark, RepLocRow, TagMem, 0, 0, 6);
    bus_send(BusMark, RepLocCol, TagMem, 1, 0, 3);
    bus_send(BusWrite, RepLocRow, TagMem, 0, 0, 6, 1'b1);
    bus_send(BusWrite, RepLocRow, TagMem, 1, 0, 20);
    bus_send(BusWrite, RepLocCol, TagMem, 0, 0, 5, 1'b1);
    bus_send(BusWrite, RepLocRow, DbufMem, 1, 0, 100);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 17, 1'b1);
    bus_send(BusWrite, RepLocCol, DbufMem, 1, 0, 143);
    // a fused spare is still refused a second write, fused or not
    bus_send(BusWrite, RepLocRow, TagMem, 0, 0, 7, 1'b1);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 18);
    // marks: free, enabled, already fused, absent
    bus_send(BusMark, RepLocRow, DbufMem, 0, 0, 0);
    bus_send(BusMark, RepLocRow, TagMem, 1, 0, 20);
    bus_send(BusMark, RepLocRow, TagMem, 1, 0, 20);
    bus_send(BusMark, RepLocRow, TagMem, 0, 0, 6);
    bus_send(BusMark, RepLocCol, DbufMem, 1, 0, 143);
    bus_send(BusMark, RepLocCol, TagMem, 1, 0, 0);
    for (int s = 0; s < 2; s++) begin
      bus_send(BusQuery, RepLocRow, TagMem, s, 0, 0);
      bus_send(BusQuery, RepLocRow, DbufMem, s, 0, 0);
      bus_send(BusQuery, RepLocCol, DbufMem, s, 0, 0);
    end
    bus_send(BusQuery, RepLocCol, TagMem, 0, 0, 0);
    // marked spares steer as before
    func_write(0, 20 * 4 + 3, 144'h5a5a_0f0f_3c3c_9696_a5a5);
    func_read(0, 20 * 4 + 3, 1'b0);
    func_write(1, 100 * 4, {$urandom, $urandom, $urandom, $urandom, $urandom});
    func_read(1, 100 * 4, 1'b0);
    // the fused flags on the chain, and loaded back from it
    image(want, care);
    chain_readout(got);
    check_image(got, want, care, "chain readout with fused flags");
    foreach (loc_row[d, i]) loc_row[d][i] = '{0, 0, 0, 0};
    foreach (loc_col[d, i]) loc_col[d][i] = '{0, 0, 0, 0};
    loc_row[0][1] = '{1, 1, 300, 0};
    loc_col[0][0] = '{1, 0, 79, 0};
    loc_col[1][1] = '{1, 1, 0, 0};
    loc_row[1][0] = '{1, 0, 127, 0};
    image(want, care);
    chain_load(want);
    for (int s = 0; s < 2; s++) begin
      bus_send(BusQuery, RepLocRow, TagMem, s, 0, 0);
      bus_send(BusQuery, RepLocRow, DbufMem, s, 0, 0);
      bus_send(BusQuery, RepLocCol, DbufMem, s, 0, 0);
    end
    bus_send(BusQuery, RepLocCol, TagMem, 0, 0, 0);
    bus_send(BusMark, RepLocRow, DbufMem, 0, 0, 127);
    bus_send(BusMark, RepLocCol, TagMem, 0, 0, 79);
    bus_send(BusMark, RepLocRow, TagMem, 1, 0, 300);
    bus_send(BusMark, RepLocRow, TagMem, 0, 0, 0);
    // reports still read enable and address
    sel       = '1;
    test_mode = '1;
    for (int code = 0; code < 4; code++) begin
      abr_cmd_t op = '0;
      op.valid = 1'b1;
      op.op    = OpReport;
      op.row   = RowW'(code);
      issue(op);
    end
    drain();
  endtask

  // Marks on the global rows and common columns of the group register: free,
  // enabled, written fused and marked twice, with the flags in queries and on
  // the chain.
  task automatic test_group_fused();
    bit want[$];
    bit care[$];
    bit got [$];
    measure_chain();
    bus_send(BusMark, RepGlbRow, TagGroup, 0, 0, 0);
    bus_send(BusMark, RepComCol, TagGroup, 1, 2, 0);
    bus_send(BusWrite, RepGlbRow, TagGroup, 0, 0, 33);
    bus_send(BusWrite, RepGlbRow, TagGroup, 1, 0, 500, 1'b1);
    bus_send(BusWrite, RepComCol, TagGroup, 0, 3, 71);
    bus_send(BusWrite, RepComCol, TagGroup, 1, 1, 2, 1'b1);
    bus_send(BusMark, RepGlbRow, TagGroup, 0, 0, 0);
    bus_send(BusMark, RepGlbRow, TagGroup, 0, 0, 0);
    bus_send(BusMark, RepGlbRow, TagGroup, 1, 0, 0);
    bus_send(BusMark, RepComCol, TagGroup, 1, 0, 0);
    bus_send(BusMark, RepComCol, TagGroup, 0, 0, 0);
    bus_send(BusMark, RepComCol, TagGroup, 0, 0, 0);
    // a marked spare keeps its address against a second write
    bus_send(BusWrite, RepGlbRow, TagGroup, 0, 0, 34);
    bus_send(BusWrite, RepComCol, TagGroup, 0, 1, 70, 1'b1);
    for (int s = 0; s < 2; s++) begin
      bus_send(BusQuery, RepGlbRow, TagGroup, s, 0, 0);
      bus_send(BusQuery, RepComCol, TagGroup, s, 0, 0);
    end
    image(want, care);
    chain_readout(got);
    check_image(got, want, care, "chain readout with fused group spares");
  endtask

  // Four sources send random records through the arbiter while the lock comes
  // and goes. Every record must be broadcast once, in order per source, the
  // cycle after its grant, and answered to its own source a cycle later.
  task automatic test_bus();
    abr_bus_req_t pending      [NumSources] [$];
    abr_bus_req_t sent         [         $];
    int           sent_src     [         $];
    abr_bus_rsp_t answers      [         $];
    abr_bus_rsp_t answer_care  [         $];
    int           answer_src   [         $];
    int           grants = 0;
    int           answered = 0;
    abr_bus_rsp_t want         [         3];
    abr_bus_rsp_t care         [         3];
    abr_bus_rsp_t want_all;
    abr_bus_req_t req;
    bus_mode = 1'b1;
    for (int s = 0; s < NumSources; s++) begin
      for (int n = 0; n < 40; n++) begin
        req          = '0;
        req.valid    = 1'b1;
        req.rec.kind = abr_rep_kind_e'($urandom_range(0, 3));
        // Marks and fused writes go to the collars only. The group register's
        // fused flag is outside this bench.
        case ($urandom_range(
            0, 5
        ))
          0: req.op = BusQuery;
          1: req.op = req.rec.kind inside {RepLocRow, RepLocCol} ? BusMark : BusQuery;
          default: req.op = BusWrite;
        endcase
        req.fused = req.op == BusWrite && req.rec.kind inside {RepLocRow, RepLocCol} &&
            $urandom_range(0, 1) == 1;
        req.rec.target = MemW'(req.rec.kind inside {RepGlbRow, RepComCol} ?
                               ($urandom_range(0, 5) == 0 ? 2 : TagGroup) :
                               ($urandom_range(0, 1) ? TagMem : DbufMem));
        req.rec.spare = 1'($urandom_range(0, 1));
        req.rec.block = BlockW'($urandom_range(0, 3));
        req.rec.addr = LogRowW'($urandom_range(0, 160));
        pending[s].push_back(req);
      end
    end
    for (int c = 0; c < 2000 && answered < NumSources * 40; c++) begin
      // sources present their next record, and hold it until granted
      for (int s = 0; s < NumSources; s++) begin
        if (!src_req[s].valid && pending[s].size() > 0 && $urandom_range(0, 2) != 0) begin
          src_req[s] = pending[s].pop_front();
        end
      end
      lock = $urandom_range(0, 9) == 0;
      #1;
      // broadcast of the grant one cycle back and answer of two cycles back
      if (sent.size() > 0 && sent_src[0] < 0) begin
        void'(sent.pop_front());
        void'(sent_src.pop_front());
      end
      if (sent.size() > 0) begin
        check(bus_out == sent[0], $sformatf("broadcast %p, expected %p", bus_out, sent[0]));
        model_bus(sent[0], want, care);
        want_all        = want[0] | want[1] | want[2];
        want_all.refuse = want_all.refuse || !want_all.hit;
        answers.push_back(want_all);
        answer_care.push_back(care[0] & care[1] & care[2]);
        answer_src.push_back(sent_src[0]);
        void'(sent.pop_front());
        void'(sent_src.pop_front());
      end else begin
        check(!bus_out.valid, "broadcast without a grant");
        answers.push_back('0);
        answer_care.push_back('1);
        answer_src.push_back(-1);
      end
      if (answers.size() > 1) begin
        for (int s = 0; s < NumSources; s++) begin
          check(src_rsp_valid[s] == (answer_src[0] == s), $sformatf(
                "answer valid %b, expected source %0d", src_rsp_valid, answer_src[0]));
        end
        if (answer_src[0] >= 0) begin
          check((bus_rsp & answer_care[0]) == answers[0], $sformatf(
                "answer %p, expected %p", bus_rsp, answers[0]));
          answered++;
        end
        void'(answers.pop_front());
        void'(answer_care.pop_front());
        void'(answer_src.pop_front());
      end
      check($countones(src_gnt) <= 1 && !(lock && src_gnt != '0),
            "grant not one-hot or under lock");
      sent.push_back('0);
      sent_src.push_back(-1);
      for (int s = 0; s < NumSources; s++) begin
        if (src_gnt[s]) begin
          check(src_req[s].valid, "grant without a request");
          sent[sent.size()-1]     = src_req[s];
          sent_src[sent.size()-1] = s;
          grants++;
        end
      end
      step();
      for (int s = 0; s < NumSources; s++) begin
        if (sent_src[sent.size()-1] == s) src_req[s] = '0;
      end
    end
    check(answered == NumSources * 40, $sformatf(
          "%0d of %0d records answered", answered, NumSources * 40));
  endtask


  // COPY TESTS
  // Cell contents set behind the collar, in the model and in the reference
  function automatic void poke(int dev, int row, int col, int bit_pos, bit value);
    abr_dpi_poke(DevMem[dev], row, col, bit_pos, int'(value));
    cell_write(dev, row, col, bit_pos, value);
  endfunction

  // Logical word as the functional port reads it, from the reference
  function automatic logic [143:0] logical_word(int dev, int addr);
    logic [143:0] word = '0;
    int           phys = served_row(dev, addr / 4);
    for (int k = 0; k < DevBits[dev]; k++) begin
      word[k] = cell_read(dev, phys, addr % 4, served_bit(dev, k));
    end
    return word;
  endfunction

  // Functional read that must return a word saved earlier
  task automatic func_expect(int dev, int addr, logic [143:0] want, string what);
    logic [143:0] got;
    fn_en[dev] = 1'b1;
    fn_we[dev] = 1'b0;
    if (dev == 0) tag_addr = 11'(addr);
    else dbuf_addr = 9'(addr);
    step();
    got = dev == 0 ? 144'(tag_rdata) : dbuf_rdata;
    check(got == want, $sformatf(
          "%s: dev %0d word %0d reads %h, expected %h", what, dev, addr, got, want));
  endtask

  task automatic func_fill(int dev, int addrs[$]);
    foreach (addrs[i]) begin
      func_write(dev, addrs[i], {$urandom, $urandom, $urandom, $urandom, $urandom});
    end
  endtask

  function automatic abr_cmd_t copy_cmd(bit write, int addr, bit test, bit pol, int skip);
    abr_cmd_t op = '0;
    op.valid = 1'b1;
    op.op    = write ? OpWrite : OpRead;
    op.copy  = 1'b1;
    op.test  = test;
    op.row   = RowW'(addr / 4);
    op.col   = ColW'(addr % 4);
    op.pol   = pol;
    op.bg    = BgSolid;
    if (skip >= 0) begin
      op.skip       = 1'b1;
      op.skip_spare = abr_report_e'(skip);
    end
    return op;
  endfunction

  // One word read and written back, two cycles
  task automatic copy_pair(int addr, bit read_test, bit read_pol, bit write_pol, int skip = -1);
    issue(copy_cmd(1'b0, addr, read_test, read_pol, skip));
    issue(copy_cmd(1'b1, addr, 1'b0, write_pol, -1));
  endtask

  // The three read-and-write-back sweeps of the spare test
  task automatic copy_sweeps(int addrs[$]);
    for (int sweep = 0; sweep < 3; sweep++) begin
      foreach (addrs[i]) copy_pair(addrs[i], sweep != 0, sweep == 2, sweep == 1);
    end
    drain();
  endtask

  function automatic void words_of_rows(int rows[$], ref int addrs[$]);
    addrs.delete();
    foreach (rows[i]) for (int col = 0; col < 4; col++) addrs.push_back(rows[i] * 4 + col);
  endfunction

  // The sweeps keep every logical word as it was read, faulty cells included,
  // with spares in use, and compare only the unused slots.
  task automatic test_copy_keep();
    int           rows [     $] = '{0, 3, 5, 6, 9, 11, 20, 30, 31, 100, 127};
    int           addrs[     $];
    logic [143:0] saved[NumDev]                                              [int];
    program_spares();
    words_of_rows(rows, addrs);
    for (int d = 0; d < NumDev; d++) func_fill(d, addrs);
    inject_faults();
    // logical bits, a used spare row and a used slot that read wrong
    inject_stuck(0, 513, 1, 60, !cell_read(0, 513, 1, 60));
    inject_stuck(0, 100, 3, 79, !cell_read(0, 100, 3, 79));
    inject_stuck(0, 127, 2, 82, !cell_read(0, 127, 2, 82));
    inject_stuck(1, 101, 0, 0, !cell_read(1, 101, 0, 0));
    inject_stuck(1, 30, 2, 145, !cell_read(1, 30, 2, 145));
    foreach (addrs[i])
      for (int d = 0; d < NumDev; d++) saved[d][addrs[i]] = logical_word(d, addrs[i]);
    sel            = '1;
    test_mode      = '1;
    fail_summaries = 0;
    copy_sweeps(addrs);
    check(fail_summaries > 0, "no unused slot failed in the sweeps");
    test_mode = '0;
    foreach (addrs[i]) begin
      for (int d = 0; d < NumDev; d++) begin
        func_expect(d, addrs[i], saved[d][addrs[i]], "after the sweeps");
        func_read(d, addrs[i], 1'b0);
      end
    end
  endtask

  // Stuck cells in unused slots, one, two and three in a word, are found by
  // the sweeps. Stuck logical cells are never compared.
  task automatic test_copy_slots();
    int rows [$] = '{1, 2, 7, 40, 64, 126};
    int addrs[$];
    bus_send(BusWrite, RepLocCol, DbufMem, 1, 0, 9);
    words_of_rows(rows, addrs);
    for (int d = 0; d < NumDev; d++) func_fill(d, addrs);
    inject_stuck(0, 1, 0, 80, 1);
    inject_stuck(0, 2, 1, 82, 0);
    inject_stuck(0, 7, 2, 80, 1);
    inject_stuck(0, 7, 2, 82, 1);
    inject_stuck(0, 40, 3, 80, 0);
    inject_stuck(0, 40, 3, 81, 0);
    inject_stuck(0, 40, 3, 82, 0);
    inject_stuck(0, 64, 0, 3, 1);
    inject_stuck(0, 64, 0, 4, 0);
    inject_stuck(1, 2, 2, 144, 1);
    inject_stuck(1, 126, 1, 144, 0);
    inject_stuck(1, 126, 1, 9, 0);
    inject_stuck(1, 40, 0, 145, 1);
    sel            = '1;
    test_mode      = '1;
    fail_summaries = 0;
    copy_sweeps(addrs);
    // six words hold a slot that reads wrong in one of the two compared sweeps
    check(fail_summaries == 6, $sformatf("%0d failing sweep reads, expected 6", fail_summaries));
    test_mode = '0;
    foreach (addrs[i]) for (int d = 0; d < NumDev; d++) func_read(d, addrs[i], 1'b0);
  endtask

  // Migration of the words of one new spare: copy read with the spare left
  // out, copy write through the full steering. The new spare's cells hold
  // garbage first, so only a migration makes the words read as before.
  task automatic migrate(int dev, int skip, int addrs[$]);
    sel       = dev == 0 ? 2'b01 : 2'b10;
    test_mode = '1;
    foreach (addrs[i]) copy_pair(addrs[i], 1'b0, 1'b0, 1'b0, skip);
    drain();
    test_mode = '0;
    sel       = '0;
  endtask

  task automatic garbage_row(int dev, int phys);
    for (int col = 0; col < 4; col++) begin
      for (int k = 0; k < DevPhysBits[dev]; k++) poke(dev, phys, col, k, 1'($urandom));
    end
  endtask

  task automatic garbage_slot(int dev, int slot);
    for (int row = 0; row < DevPhysRows[dev]; row++) begin
      for (int col = 0; col < 4; col++) poke(dev, row, col, slot, 1'($urandom));
    end
  endtask

  task automatic check_words(int dev, int addrs[$], logic [143:0] saved[int], string what);
    foreach (addrs[i]) func_expect(dev, addrs[i], saved[addrs[i]], what);
  endtask

  task automatic test_copy_migrate();
    int           all_words[NumDev] [$];
    int           row_words[     $];
    logic [143:0] saved    [NumDev] [int];
    for (int d = 0; d < NumDev; d++) begin
      for (int a = 0; a < DevRows[d] * 4; a++) all_words[d].push_back(a);
      func_fill(d, all_words[d]);
    end
    // faulty cells in the words that move: they are copied as read
    inject_stuck(0, 10, 2, 7, !cell_read(0, 10, 2, 7));
    inject_stuck(0, 40, 0, 79, !cell_read(0, 40, 0, 79));
    inject_stuck(1, 50, 3, 77, !cell_read(1, 50, 3, 77));
    inject_stuck(1, 99, 1, 77, !cell_read(1, 99, 1, 77));
    inject_stuck(0, 300, 1, 33, !cell_read(0, 300, 1, 33));
    foreach (all_words[d, i]) saved[d][all_words[d][i]] = logical_word(d, all_words[d][i]);

    // local row of the tag bank
    garbage_row(0, 512);
    bus_send(BusWrite, RepLocRow, TagMem, 0, 0, 10);
    words_of_rows('{10}, row_words);
    migrate(0, int'(RptLocRow0), row_words);
    check_words(0, row_words, saved[0], "local row 0 migrated");
    // global row, and a skip of a free spare that changes nothing
    garbage_row(0, 514);
    bus_send(BusWrite, RepGlbRow, TagGroup, 0, 0, 40);
    words_of_rows('{40}, row_words);
    migrate(0, int'(RptGlbRow0), row_words);
    check_words(0, row_words, saved[0], "global row 0 migrated");
    words_of_rows('{41}, row_words);
    migrate(0, int'(RptLocRow1), row_words);
    check_words(0, row_words, saved[0], "free local row 1 skipped");
    // local row of the data buffer
    garbage_row(1, 128);
    bus_send(BusWrite, RepLocRow, DbufMem, 0, 0, 50);
    words_of_rows('{50}, row_words);
    migrate(1, int'(RptLocRow0), row_words);
    check_words(1, row_words, saved[1], "data buffer local row 0 migrated");
    // local columns, every word of the memory
    garbage_slot(1, 144);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 77);
    migrate(1, int'(RptLocCol0), all_words[1]);
    check_words(1, all_words[1], saved[1], "data buffer local column 0 migrated");
    garbage_slot(0, 80);
    bus_send(BusWrite, RepLocCol, TagMem, 0, 0, 33);
    migrate(0, int'(RptLocCol0), all_words[0]);
    check_words(0, all_words[0], saved[0], "tag local column migrated");
    foreach (all_words[d, i]) func_read(d, all_words[d][i], 1'b0);
  endtask

  // A new spare that replaces an older one takes the data from the older
  // spare. The normal cells hold older data or read wrong, so a read that
  // leaves out both spares, or neither, is caught.
  task automatic test_copy_rerepair();
    int           row_words[     $];
    int           all_words[NumDev] [$];
    logic [143:0] saved    [NumDev] [int];
    for (int d = 0; d < NumDev; d++) begin
      for (int a = 0; a < DevRows[d] * 4; a++) all_words[d].push_back(a);
    end
    // tag row 10: local row 0 and then global row 1
    words_of_rows('{10}, row_words);
    func_fill(0, row_words);
    garbage_row(0, 512);
    bus_send(BusWrite, RepLocRow, TagMem, 0, 0, 10);
    migrate(0, int'(RptLocRow0), row_words);
    func_fill(0, row_words);
    foreach (row_words[i]) saved[0][row_words[i]] = logical_word(0, row_words[i]);
    garbage_row(0, 515);
    bus_send(BusWrite, RepGlbRow, TagGroup, 1, 0, 10);
    migrate(0, int'(RptGlbRow1), row_words);
    check_words(0, row_words, saved[0], "global row 1 over local row 0");
    // data buffer row 60: local row 0 and then local row 1
    words_of_rows('{60}, row_words);
    func_fill(1, row_words);
    garbage_row(1, 128);
    bus_send(BusWrite, RepLocRow, DbufMem, 0, 0, 60);
    migrate(1, int'(RptLocRow0), row_words);
    func_fill(1, row_words);
    foreach (row_words[i]) saved[1][row_words[i]] = logical_word(1, row_words[i]);
    garbage_row(1, 129);
    bus_send(BusWrite, RepLocRow, DbufMem, 1, 0, 60);
    migrate(1, int'(RptLocRow1), row_words);
    check_words(1, row_words, saved[1], "local row 1 over local row 0");
    // data buffer bit 77: local column 0, then stuck normal cells, then local
    // column 1
    func_fill(1, all_words[1]);
    garbage_slot(1, 144);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 77);
    migrate(1, int'(RptLocCol0), all_words[1]);
    func_fill(1, all_words[1]);
    for (int a = 0; a < 512; a += 37) begin
      inject_stuck(1, a / 4, a % 4, 77, !cell_read(1, a / 4, a % 4, 144));
    end
    foreach (all_words[1][i]) saved[1][all_words[1][i]] = logical_word(1, all_words[1][i]);
    garbage_slot(1, 145);
    bus_send(BusWrite, RepLocCol, DbufMem, 1, 0, 77);
    migrate(1, int'(RptLocCol1), all_words[1]);
    check_words(1, all_words[1], saved[1], "local column 1 over local column 0");
    // tag bit 33: local column 0, then common column 1 of this block
    func_fill(0, all_words[0]);
    garbage_slot(0, 80);
    bus_send(BusWrite, RepLocCol, TagMem, 0, 0, 33);
    migrate(0, int'(RptLocCol0), all_words[0]);
    func_fill(0, all_words[0]);
    for (int a = 0; a < 2048; a += 101) begin
      inject_stuck(0, a / 4, a % 4, 33, !cell_read(0, a / 4, a % 4, 80));
    end
    foreach (all_words[0][i]) saved[0][all_words[0][i]] = logical_word(0, all_words[0][i]);
    garbage_slot(0, 82);
    bus_send(BusWrite, RepComCol, TagGroup, 1, TagMem % 4, 33);
    migrate(0, int'(RptComCol1), all_words[0]);
    check_words(0, all_words[0], saved[0], "common column 1 over local column 0");
    foreach (all_words[d, i]) func_read(d, all_words[d][i], 1'b0);
  endtask

  // Every physical cell of the words, spare slots included, holds what the
  // reference wrote, unless it is stuck
  task automatic check_cells(int dev, int addrs[$], string what);
    foreach (addrs[i]) begin
      int phys = served_row(dev, addrs[i] / 4);
      int col = addrs[i] % 4;
      for (int k = 0; k < DevPhysBits[dev]; k++) begin
        if (stuck.exists(cell_key(dev, phys, col, k))) continue;
        check(abr_dpi_peek(DevMem[dev], phys, col, k) == int'(cell_read(dev, phys, col, k)),
              $sformatf(
              "%s: dev %0d cell (%0d, %0d, %0d) holds the wrong value", what, dev, phys, col, k));
      end
    end
  endtask

  // Spares stacked on one bit: a copy write puts the steered bit into the
  // normal cell and into every slot that names the bit, serving or not. A
  // migration that then leaves out the serving slot reads the slot below it.
  task automatic test_copy_stacked();
    int           rows [     $] = '{0, 1, 17, 64, 127};
    int           addrs[     $];
    logic [143:0] saved[NumDev]                        [int];
    words_of_rows(rows, addrs);
    for (int d = 0; d < NumDev; d++) func_fill(d, addrs);
    bus_send(BusWrite, RepLocCol, DbufMem, 0, 0, 77);
    bus_send(BusWrite, RepLocCol, DbufMem, 1, 0, 77);
    bus_send(BusWrite, RepLocCol, TagMem, 0, 0, 33);
    bus_send(BusWrite, RepComCol, TagGroup, 0, TagMem % 4, 33);
    bus_send(BusWrite, RepComCol, TagGroup, 1, TagMem % 4, 33);
    garbage_slot(1, 144);
    garbage_slot(1, 145);
    garbage_slot(0, 80);
    garbage_slot(0, 81);
    garbage_slot(0, 82);
    foreach (addrs[i])
      for (int d = 0; d < NumDev; d++) saved[d][addrs[i]] = logical_word(d, addrs[i]);
    sel       = '1;
    test_mode = '1;
    copy_sweeps(addrs);
    test_mode = '0;
    sel       = '0;
    for (int d = 0; d < NumDev; d++) check_cells(d, addrs, "after the sweeps");
    migrate(1, int'(RptLocCol1), addrs);
    check_words(1, addrs, saved[1], "local column 1 left out");
    migrate(0, int'(RptComCol1), addrs);
    check_words(0, addrs, saved[0], "common column 1 left out");
    for (int d = 0; d < NumDev; d++) check_cells(d, addrs, "after the migrations");
  endtask

  // HARNESS
  // Collars without the copy path run every other test, listed with the
  // prefix collar_nocopy_ in place of collar_.
  localparam string NoCopyPrefix = "collar_nocopy_";

  function automatic string bench_test(string test_name);
    int n = NoCopyPrefix.len();
    if (HasCopy) return test_name;
    if (test_name.len() <= n || test_name.substr(0, n - 1) != NoCopyPrefix) return "";
    test_name = {"collar_", test_name.substr(n, test_name.len() - 1)};
    return test_name.substr(0, 11) == "collar_copy_" ? "" : test_name;
  endfunction

  initial begin
    string test_name;
    idle_inputs();
    test_mode  = '0;
    sel        = '0;
    tag_addr   = '0;
    dbuf_addr  = '0;
    tag_wdata  = '0;
    dbuf_wdata = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "collar_march";
    // The reset starts high and falls before the first clock edge, so the
    // synchronizer's asynchronous reset sees an edge whatever its random start.
    #1;
    reset_all();
    @(negedge clk);
    case (bench_test(
        test_name
    ))
      "collar_refuse": test_refuse();
      "collar_functional": test_functional();
      "collar_reset_write": test_reset_write();
      "collar_march": test_march(1'b0);
      "collar_retest": test_march(1'b1);
      "collar_chain": test_chain();
      "collar_fused": test_fused();
      "collar_bus": test_bus();
      "collar_group_fused": test_group_fused();
      "collar_copy_keep": test_copy_keep();
      "collar_copy_slots": test_copy_slots();
      "collar_copy_migrate": test_copy_migrate();
      "collar_copy_rerepair": test_copy_rerepair();
      "collar_copy_stacked": test_copy_stacked();
      default: begin
        $display("TEST FAILED %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    `ABR_VERDICT
  end

  initial begin
    #10ms;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
