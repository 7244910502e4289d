// Collar steering: spare rows onto the macro row and column slots onto the write and read data.
`include "abr_assert.svh"

module abr_collar_steer
  import abr_pkg::*;
#(
    parameter abr_shape_e Shape = ShapeTag,
    parameter bit HasCopy = 1'b1,  // copy write data and the copy read's skip
    localparam int unsigned Rows = int'(shape_rows(Shape)),
    localparam int unsigned Bits = int'(shape_bits(Shape)),
    localparam int unsigned PhysBits = int'(shape_phys_bits(Shape)),
    localparam int unsigned RowAW = $clog2(Rows),
    localparam int unsigned BitAW = $clog2(Bits),
    localparam int unsigned LocRows = MaxLocRows,
    localparam int unsigned LocCols = int'(shape_loc_cols(Shape)),
    localparam int unsigned SpareRows = int'(shape_phys_rows(Shape)) - Rows,
    localparam int unsigned Slots = PhysBits - Bits
) (
    // Clock and reset of the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    // Spare state
    input  logic         [   BlockW-1:0]            block_i,
    input  logic         [  LocRows-1:0]            loc_row_en_i,
    input  logic         [  LocRows-1:0][RowAW-1:0] loc_row_addr_i,
    input  logic         [  LocCols-1:0]            loc_col_en_i,
    input  logic         [  LocCols-1:0][BitAW-1:0] loc_col_addr_i,
    input  abr_row_rep_t [  GlbRows-1:0]            glb_row_i,
    input  abr_com_rep_t [  ComCols-1:0]            com_col_i,
    output logic         [SpareRows-1:0]            row_en_o,
    output logic         [    Slots-1:0]            slot_en_o,
    // Row steering
    input  logic         [    RowAW-1:0]            log_row_i,
    input  logic         [SpareRows-1:0]            skip_row_i,
    output logic         [     RowW-1:0]            steered_row_o,
    // Write gather
    input  logic                                    test_mode_i,
    input  logic                                    copy_data_i,
    input  logic         [          1:0]            exp_i,
    input  logic         [     Bits-1:0]            plain_wdata_i,   // zero in a copy write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [     Bits-1:0]            word_wdata_i,    // slot write check only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [    Slots-1:0]            slot_wdata_o,
    // Read steering, in the read-data stage
    input  logic         [    Slots-1:0]            skip_slot_i,
    input  logic         [ PhysBits-1:0]            ram_rdata_i,
    output logic         [     Bits-1:0]            word_rdata_o
);

  localparam bit IsTag = (Shape == ShapeTag);
  localparam int unsigned Bytes = (Bits + 7) / 8;
  localparam int unsigned ByteW = BitW - 3;

  // SPARE STATE
  // Spare rows rise in priority with their index: local 0, local 1, global 0,
  // global 1. Column slots likewise: local 0, then local 1 or common 0, common 1.
  logic [SpareRows-1:0]            row_en;
  logic [SpareRows-1:0][RowAW-1:0] row_addr;
  logic [    Slots-1:0]            slot_en;
  logic [    Slots-1:0][ BitW-1:0] slot_bit;

  for (genvar i = 0; i < LocRows; i++) begin : g_row_loc
    assign row_en[i]   = loc_row_en_i[i];
    assign row_addr[i] = loc_row_addr_i[i];
  end

  for (genvar c = 0; c < LocCols; c++) begin : g_slot_loc
    assign slot_en[c]  = loc_col_en_i[c];
    assign slot_bit[c] = BitW'(loc_col_addr_i[c]);
  end

  if (IsTag) begin : g_group_spares
    for (genvar j = 0; j < GlbRows; j++) begin : g_glb
      assign row_en[LocRows+j]   = glb_row_i[j].en;
      assign row_addr[LocRows+j] = glb_row_i[j].row[RowAW-1:0];
    end
    for (genvar j = 0; j < ComCols; j++) begin : g_com
      assign slot_en[LocCols+j]  = com_col_i[j].en && com_col_i[j].block == block_i;
      assign slot_bit[LocCols+j] = com_col_i[j].bit_pos;
    end
  end else begin : g_no_group_spares
    // Group repair state is tied off outside tag banks.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_group;
    assign unused_group = ^{block_i, glb_row_i, com_col_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign row_en_o  = row_en;
  assign slot_en_o = slot_en;

  // A slot further up that names the same bit takes over. The slot that a
  // copy read leaves out serves nothing in its read-data stage.
  logic [Slots-1:0]            slot_read_en;
  logic [Slots-1:0][Slots-1:0] slot_same;  // slot pairs that name one bit
  logic [Slots-1:0]            slot_serve;

  assign slot_read_en = slot_en & ~skip_slot_i;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int t = 0; t < Slots; t++) begin
        slot_same[s][t] = slot_bit[t] == slot_bit[s];
      end
    end
    for (int s = 0; s < Slots; s++) begin
      slot_serve[s] = slot_read_en[s];
      for (int t = s + 1; t < Slots; t++) begin
        if (slot_read_en[t] && slot_same[s][t]) begin
          slot_serve[s] = 1'b0;
        end
      end
    end
  end

  // Slot predecode
  // A slot's bit position splits into a byte select and a lane within the
  // byte. The write gather uses the lanes of every slot, the read steering
  // only those of serving slots. A position past the logical bits selects no
  // byte and so steers nothing.
  logic [Slots-1:0][Bytes-1:0] slot_byte;
  logic [Slots-1:0][      7:0] slot_lane;
  logic [Slots-1:0][      7:0] serve_lane;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int h = 0; h < Bytes; h++) begin
        slot_byte[s][h] = slot_bit[s][BitW-1:3] == ByteW'(h);
      end
      for (int j = 0; j < 8; j++) begin
        slot_lane[s][j]  = slot_bit[s][2:0] == 3'(j);
        serve_lane[s][j] = slot_lane[s][j] && slot_serve[s];
      end
    end
  end

  // ROW STEERING
  always_comb begin
    steered_row_o = RowW'(log_row_i);
    for (int i = 0; i < SpareRows; i++) begin
      if (row_en[i] && !skip_row_i[i] && row_addr[i] == log_row_i) begin
        steered_row_o = RowW'(Rows + i);
      end
    end
  end

  // WRITE GATHER
  // Gathering the steered word would put the read steering and the write
  // gather in series between the macro's read and write pins, which the
  // mapper pays for in area. The gather of a copy write takes the unsteered
  // word instead, and a slot whose bit is served takes the serving slot's
  // read bit, which is what the steering would give that bit. A test write
  // gives a slot the background of its bit directly.
  logic [ Bits-1:0]      gather_wdata;  // word that the gather picks from
  logic [Slots-1:0]      slot_fixed;  // slot data not from the gather
  logic [Slots-1:0]      slot_fixed_data;
  logic [Slots-1:0][7:0] lane_wdata;

  if (HasCopy) begin : g_copy_data
    assign gather_wdata = plain_wdata_i | (ram_rdata_i[Bits-1:0] & {Bits{copy_data_i}});

    always_comb begin
      for (int s = 0; s < Slots; s++) begin
        if (copy_data_i) begin
          slot_fixed[s]      = slot_bit[s] < BitW'(Bits) && |(slot_same[s] & slot_serve);
          slot_fixed_data[s] = |(slot_same[s] & slot_serve & ram_rdata_i[PhysBits-1:Bits]);
        end else begin
          slot_fixed[s]      = test_mode_i;
          slot_fixed_data[s] = slot_bit[s] < BitW'(Bits) && exp_i[slot_bit[s][0]];
        end
      end
    end
  end else begin : g_no_copy_data
    // Without the option a slot always takes its data from the gather.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_copy;
    assign unused_copy     = ^{test_mode_i, copy_data_i};
    /* verilator lint_on UNUSEDSIGNAL */

    assign gather_wdata    = plain_wdata_i;
    assign slot_fixed      = '0;
    assign slot_fixed_data = '0;
  end

  // An enabled slot takes the bit it names, gathered per lane over the bytes
  // and then over the lanes. An unused slot gets the test background of its
  // own position, which is harmless in functional use.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      lane_wdata[s] = '0;
      for (int h = 0; h < Bytes; h++) begin
        for (int j = 0; j < 8; j++) begin
          if (8 * h + j < Bits) begin
            lane_wdata[s][j] = lane_wdata[s][j] | (slot_byte[s][h] & gather_wdata[8*h+j]);
          end
        end
      end
      if (!slot_en[s]) begin
        slot_wdata_o[s] = exp_i[s%2];
      end else if (slot_fixed[s]) begin
        slot_wdata_o[s] = slot_fixed_data[s];
      end else begin
        slot_wdata_o[s] = |(slot_lane[s] & lane_wdata[s]);
      end
    end
  end

  // READ STEERING
  // A serving slot's read data sets or clears the bit it names. Its value is
  // spread over its lane, and each logical bit takes it where the slot's byte
  // select is set.
  logic [Slots-1:0][7:0] lane_one;
  logic [Slots-1:0][7:0] lane_zero;
  logic [ Bits-1:0]      steer_one;
  logic [ Bits-1:0]      steer_zero;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      lane_one[s]  = serve_lane[s] & {8{ram_rdata_i[Bits+s]}};
      lane_zero[s] = serve_lane[s] & {8{!ram_rdata_i[Bits+s]}};
    end
    for (int k = 0; k < Bits; k++) begin
      steer_one[k]  = 1'b0;
      steer_zero[k] = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        steer_one[k]  = steer_one[k] | (slot_byte[s][k/8] & lane_one[s][k%8]);
        steer_zero[k] = steer_zero[k] | (slot_byte[s][k/8] & lane_zero[s][k%8]);
      end
    end
  end

  assign word_rdata_o = (ram_rdata_i[Bits-1:0] | steer_one) & ~steer_zero;

  // ASSERTIONS
  function automatic logic serve_overlap(input logic [Slots-1:0][Bytes-1:0] byte_sel,
                                         input logic [Slots-1:0][7:0] lane_sel);
    for (int s = 0; s < Slots; s++) begin
      for (int t = s + 1; t < Slots; t++) begin
        if (|(byte_sel[s] & byte_sel[t]) && |(lane_sel[s] & lane_sel[t])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  `ABR_ASSERT(ServingSlotsDisjoint_A, !serve_overlap(slot_byte, serve_lane))

  // Every enabled slot writes the word's bit it names, whichever path its
  // data takes, and a slot past the logical bits writes zero.
`ifndef ABR_SYNTH
  logic slot_wdata_ok;

  always_comb begin
    slot_wdata_ok = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (slot_en[s] && slot_bit[s] < BitW'(Bits)) begin
        if (slot_wdata_o[s] != word_wdata_i[slot_bit[s][BitAW-1:0]]) slot_wdata_ok = 1'b0;
      end else if (slot_en[s] && slot_wdata_o[s]) begin
        slot_wdata_ok = 1'b0;
      end
    end
  end
`endif

  `ABR_ASSERT(SlotWritesItsBit_A, slot_wdata_ok)

  // Copy operations
  if (HasCopy) begin : g_copy_check
    `ABR_ASSERT(PlainWordZeroInCopy_A, copy_data_i |-> plain_wdata_i == '0)

    // A copy write takes a served slot's data from exactly one serving slot
    for (genvar s = 0; s < Slots; s++) begin : g_copy_source_check
      `ABR_ASSERT(CopySlotOneSource_A, $onehot0(slot_same[s] & slot_serve))
    end

    // A skip of a free spare changes nothing
`ifndef ABR_SYNTH
    logic [ RowW-1:0] full_row;
    logic [Slots-1:0] full_serve;

    always_comb begin
      full_row = RowW'(log_row_i);
      for (int i = 0; i < SpareRows; i++) begin
        if (row_en[i] && row_addr[i] == log_row_i) full_row = RowW'(Rows + i);
      end
      for (int s = 0; s < Slots; s++) begin
        full_serve[s] = slot_en[s];
        for (int t = s + 1; t < Slots; t++) begin
          if (slot_en[t] && slot_bit[t] == slot_bit[s]) full_serve[s] = 1'b0;
        end
      end
    end
`endif

    `ABR_ASSERT(SkipFreeRowNoEffect_A, (skip_row_i & row_en) == '0 |-> steered_row_o == full_row)
    `ABR_ASSERT(SkipFreeSlotNoEffect_A, (skip_slot_i & slot_en) == '0 |-> slot_serve == full_serve)
  end

endmodule
