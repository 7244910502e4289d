// Fuse controller: power-up walk and broadcast of the fuse store, append-only programming.
`include "abr_assert.svh"

module abr_fuse_ctrl
  import abr_pkg::*;
#(
    parameter bit HasFuseProg = 1'b1,
    localparam int unsigned PtrW = FuseMacroAddrW + 1,  // word pointer, 0 to 128
    localparam int unsigned CountW = 8,  // header length and record count
    localparam int unsigned PulseW = abr_reg_pkg::FusePulseCyclesWidth,
    localparam int unsigned CyclesW = abr_reg_pkg::PowerupCyclesCyclesWidth
) (
    input  logic                              clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Fuse macro
    output logic         [FuseMacroAddrW-1:0] fuse_addr_o,
    output logic                              fuse_rd_o,
    output logic                              fuse_prog_o,
    output logic         [FuseMacroDataW-1:0] fuse_wdata_o,
    input  logic         [FuseMacroDataW-1:0] fuse_rdata_i,
    // Repair bus source
    output abr_bus_req_t                      bus_req_o,
    input  logic                              bus_gnt_i,
    input  logic                              bus_rsp_valid_i,
    input  abr_bus_rsp_t                      bus_rsp_i,
    // Commands
    input  logic                              program_i,
    input  logic         [        PulseW-1:0] pulse_cycles_i,
    input  logic                              rebroadcast_i,
    // Status
    output logic                              loaded_o,
    output logic                              busy_o,
    output logic                              full_o,
    output logic                              header_retry_o,
    output logic                              verify_fail_o,
    output logic         [          PtrW-1:0] append_o,
    output logic         [        CountW-1:0] records_o,
    output logic         [       CyclesW-1:0] powerup_cycles_o
);

  localparam int unsigned FuseWords = 128;
  localparam int unsigned WordW = FuseMacroDataW;
  localparam int unsigned BitPosW = $clog2(WordW);
  localparam int unsigned NibbleSteps = WordW / 4;
  localparam int unsigned MinLength = 3;
  localparam logic [7:0] Signature = 8'hA5;
  localparam logic [15:0] CrcInit = 16'hFFFF;
  localparam logic [15:0] CrcPoly = 16'h1021;

  // Record fields in the stream
  localparam int unsigned GroupIdW = $clog2(NumTagGroups);
  localparam int unsigned FieldCountW = 4;
  localparam int unsigned RecIndexW = $clog2(RepRecW);
  localparam int unsigned AddrLsb = 0;
  localparam int unsigned BlockLsb = AddrLsb + LogRowW;
  localparam int unsigned SpareLsb = BlockLsb + BlockW;
  localparam int unsigned TargetLsb = SpareLsb + 1;
  localparam int unsigned KindLsb = TargetLsb + MemW;

  // FUNCTIONS
  function automatic logic [15:0] crc_nibble(input logic [15:0] crc, input logic [3:0] nibble);
    logic [15:0] value;
    logic        feedback;
    value = crc;
    for (int i = 3; i >= 0; i--) begin
      feedback = value[15] ^ nibble[i];
      value    = {value[14:0], 1'b0} ^ (feedback ? CrcPoly : 16'h0000);
    end
    return value;
  endfunction

  function automatic logic is_local(input abr_rep_kind_e kind);
    return kind == RepLocRow || kind == RepLocCol;
  endfunction

  // Case items assign a result instead of returning, so coverage counts each item
  function automatic logic [FieldCountW-1:0] addr_width(input abr_rep_kind_e kind,
                                                        input logic [MemW-1:0] target);
    abr_shape_e                   shape;
    logic       [FieldCountW-1:0] width;
    shape = mem_shape(target);
    unique case (kind)
      RepLocRow: begin
        unique case (shape)
          ShapeTag:  width = FieldCountW'($clog2(TagRows));
          ShapeDbuf: width = FieldCountW'($clog2(DbufRows));
          default:   width = FieldCountW'($clog2(TrkRows));
        endcase
      end
      RepLocCol: begin
        unique case (shape)
          ShapeTag:  width = FieldCountW'($clog2(TagBits));
          ShapeDbuf: width = FieldCountW'($clog2(DbufBits));
          default:   width = FieldCountW'($clog2(TrkBits));
        endcase
      end
      RepGlbRow: width = FieldCountW'($clog2(TagRows));
      default:   width = FieldCountW'($clog2(TagBits));
    endcase
    return width;
  endfunction

  function automatic logic [FieldCountW-1:0] field_width(
      input abr_fuse_field_e field, input abr_rep_kind_e kind, input logic [MemW-1:0] target);
    logic [FieldCountW-1:0] width;
    unique case (field)
      FieldKind:   width = FieldCountW'(2);
      FieldTarget: width = is_local(kind) ? FieldCountW'(MemW) : FieldCountW'(GroupIdW);
      FieldSpare:  width = FieldCountW'(1);
      FieldBlock:  width = FieldCountW'(BlockW);
      default:     width = addr_width(kind, target);
    endcase
    return width;
  endfunction

  function automatic logic [RecIndexW-1:0] field_lsb(input abr_fuse_field_e field);
    logic [RecIndexW-1:0] lsb;
    unique case (field)
      FieldKind:   lsb = RecIndexW'(KindLsb);
      FieldTarget: lsb = RecIndexW'(TargetLsb);
      FieldSpare:  lsb = RecIndexW'(SpareLsb);
      FieldBlock:  lsb = RecIndexW'(BlockLsb);
      default:     lsb = RecIndexW'(AddrLsb);
    endcase
    return lsb;
  endfunction

  function automatic logic [WordW-1:0] header_word(input logic [CountW-1:0] length,
                                                   input logic [CountW-1:0] records);
    return {~records, records, ~length, length};
  endfunction

  // STATE
  abr_fuse_state_e                      state_q;
  abr_fuse_state_e                      state_d;
  abr_fuse_pass_e                       pass_q;
  abr_fuse_pass_e                       pass_d;
  logic            [FuseMacroAddrW-1:0] addr_q;
  logic            [FuseMacroAddrW-1:0] addr_d;
  logic                                 rd_q;
  logic                                 prog_q;
  logic            [         WordW-1:0] word_q;
  logic            [         WordW-1:0] word_d;
  logic            [              15:0] crc_q;
  logic            [              15:0] crc_d;
  logic            [          PtrW-1:0] start_q;  // header of the insertion
  logic            [          PtrW-1:0] start_d;
  logic            [          PtrW-1:0] end_q;  // one past its trailer
  logic            [          PtrW-1:0] end_d;
  logic            [          PtrW-1:0] append_q;
  logic            [          PtrW-1:0] append_d;
  logic            [        CountW-1:0] nrec_q;
  logic            [        CountW-1:0] nrec_d;
  logic            [        CountW-1:0] records_q;
  logic            [        CountW-1:0] records_d;
  logic            [       BitPosW-1:0] bitpos_q;
  logic            [       BitPosW-1:0] bitpos_d;
  abr_fuse_field_e                      field_q;
  abr_fuse_field_e                      field_d;
  logic            [   FieldCountW-1:0] count_q;
  logic            [   FieldCountW-1:0] count_d;
  abr_rep_rec_t                         rec_q;
  abr_rep_rec_t                         rec_d;
  logic                                 req_q;
  logic                                 req_d;
  logic                                 req_write_q;  // decoded record, sent as a fused write
  logic                                 last_q;  // every spare has been visited
  logic                                 last_d;
  logic            [        PulseW-1:0] pulse_q;
  logic            [        PulseW-1:0] pulse_d;
  logic                                 loaded_q;
  logic                                 loaded_d;
  logic                                 powered_q;
  logic            [       CyclesW-1:0] cycles_q;
  logic                                 full_q;
  logic                                 full_d;
  logic                                 retry_q;
  logic                                 retry_d;
  logic                                 vfail_q;
  logic                                 vfail_d;

  // WORD CHECKS
  logic            [        CountW-1:0] head_length;
  logic            [        CountW-1:0] head_records;
  logic                                 head_good;
  logic            [          PtrW-1:0] head_end;
  logic                                 trailer_good;
  logic            [FuseMacroAddrW-1:0] trailer_addr;
  logic                                 at_header;
  logic                                 at_trailer;
  logic                                 mismatch;

  assign head_length = fuse_rdata_i[7:0];
  assign head_records = fuse_rdata_i[23:16];
  assign head_end = start_q + PtrW'(head_length);
  assign head_good = head_length == ~fuse_rdata_i[15:8] && head_records == ~fuse_rdata_i[31:24] &&
      head_length >= CountW'(MinLength) && {1'b0, start_q} + (PtrW + 1)'(head_length) <=
      (PtrW + 1)'(FuseWords);
  assign trailer_good = fuse_rdata_i[15:0] == crc_q && fuse_rdata_i[31:24] == Signature;
  assign trailer_addr = FuseMacroAddrW'(end_q - 1'b1);
  assign at_header = addr_q == FuseMacroAddrW'(start_q);
  assign at_trailer = addr_q == trailer_addr;
  assign mismatch = fuse_rdata_i != word_q;

  // FIELD SEQUENCER
  logic            [FieldCountW-1:0] width;
  logic                              field_end;
  logic                              rec_end;
  abr_fuse_field_e                   field_next;
  logic            [  RecIndexW-1:0] rec_index;
  logic                              pack_bit;

  assign width     = field_width(field_q, rec_q.kind, rec_q.target);
  assign field_end = count_q == width - 1'b1;
  assign rec_end   = field_end && field_q == FieldAddr;
  assign rec_index = field_lsb(field_q) + RecIndexW'(count_q);
  assign pack_bit  = rec_q[rec_index];

  always_comb begin
    unique case (field_q)
      FieldKind:   field_next = FieldTarget;
      FieldTarget: field_next = FieldSpare;
      FieldSpare:  field_next = (rec_q.kind == RepComCol) ? FieldBlock : FieldAddr;
      FieldBlock:  field_next = FieldAddr;
      default:     field_next = FieldDone;
    endcase
  end

  // SPARE ENUMERATION
  // Local spares of memories 0 to 47, then global and common spares of groups
  // 0 to 7, in the record kind order. Absent spares answer as free.
  logic            index_last;
  logic [MemW-1:0] target_last;

  assign target_last = is_local(rec_q.kind) ? MemW'(NumMems - 1) : MemW'(NumTagGroups - 1);
  assign index_last  = rec_q.kind == RepComCol && rec_q.target == target_last && rec_q.spare;

  // SEQUENCER
  always_comb begin
    state_d   = state_q;
    pass_d    = pass_q;
    addr_d    = addr_q;
    word_d    = word_q;
    crc_d     = crc_q;
    start_d   = start_q;
    end_d     = end_q;
    append_d  = append_q;
    nrec_d    = nrec_q;
    records_d = records_q;
    bitpos_d  = bitpos_q;
    field_d   = field_q;
    count_d   = count_q;
    rec_d     = rec_q;
    req_d     = req_q && !bus_gnt_i;
    last_d    = last_q;
    pulse_d   = pulse_q;
    loaded_d  = loaded_q;
    full_d    = full_q;
    retry_d   = retry_q;
    vfail_d   = vfail_q;

    unique case (state_q)
      FuseStart: state_d = FuseRead;

      FuseRead: state_d = FuseCheck;

      FuseCheck: begin
        unique case (pass_q)
          PassWalk: begin
            if (at_header) begin
              if (head_good) begin
                end_d    = head_end;
                append_d = head_end;
                nrec_d   = head_records;
                word_d   = fuse_rdata_i;
                crc_d    = CrcInit;
                bitpos_d = '0;
                state_d  = FuseCrc;
              end else begin
                if (fuse_rdata_i != '0) append_d = start_q + 1'b1;
                start_d = start_q + 1'b1;
                addr_d  = addr_q + 1'b1;
                state_d = (start_q == PtrW'(FuseWords - 1)) ? FuseIdle : FuseRead;
              end
            end else if (at_trailer) begin
              if (trailer_good && nrec_q != '0) begin
                pass_d   = PassDecode;
                addr_d   = FuseMacroAddrW'(start_q + 1'b1);
                bitpos_d = '0;
                field_d  = FieldKind;
                count_d  = '0;
                state_d  = FuseRead;
              end else begin
                start_d = end_q;
                addr_d  = FuseMacroAddrW'(end_q);
                state_d = end_q[FuseMacroAddrW] ? FuseIdle : FuseRead;
              end
            end else begin
              word_d  = fuse_rdata_i;
              state_d = FuseCrc;
            end
          end

          PassDecode: begin
            word_d  = fuse_rdata_i;
            state_d = FusePack;
          end

          // Header read-back before anything behind it is written
          PassWrite: begin
            if (mismatch) begin
              retry_d  = 1'b1;
              append_d = append_q + 1'b1;
              end_d    = end_q + 1'b1;
              state_d  = FuseFit;
            end else begin
              append_d = end_q;
              state_d  = FuseCrc;
            end
          end

          default: begin
            vfail_d = vfail_q || mismatch;
            if (!at_trailer) begin
              state_d = FuseCrc;
            end else if (vfail_d) begin
              state_d = FuseIdle;
            end else begin
              pass_d                                  = PassMark;
              last_d                                  = 1'b0;
              {rec_d.kind, rec_d.target, rec_d.spare} = '0;
              req_d                                   = 1'b1;
              state_d                                 = FuseQuery;
            end
          end
        endcase
      end

      FuseCrc: begin
        crc_d    = crc_nibble(crc_q, word_q[WordW-1-:4]);
        word_d   = {word_q[WordW-5:0], word_q[WordW-1-:4]};
        bitpos_d = bitpos_q + 1'b1;
        if (bitpos_q == BitPosW'(NibbleSteps - 1)) begin
          bitpos_d = '0;
          addr_d   = addr_q + 1'b1;
          if (pass_q == PassWalk) begin
            state_d = FuseRead;
          end else if (at_header) begin
            {rec_d.kind, rec_d.target, rec_d.spare} = '0;
            req_d                                   = 1'b1;
            state_d                                 = FuseQuery;
          end else begin
            state_d = last_q ? FuseTrailer : FusePack;
          end
        end
      end

      FusePack: begin
        if (pass_q == PassDecode) begin
          // A pending record holds the bus request, so the next one waits
          if (!req_q || bus_gnt_i) begin
            word_d   = {1'b0, word_q[WordW-1:1]};
            bitpos_d = bitpos_q + 1'b1;
            if (field_q == FieldKind && count_q == '0) rec_d = '0;
            rec_d[rec_index] = word_q[0];
            count_d          = field_end ? '0 : count_q + 1'b1;
            field_d          = field_end ? field_next : field_q;
            if (rec_end) begin
              field_d   = FieldKind;
              req_d     = 1'b1;
              nrec_d    = nrec_q - 1'b1;
              records_d = (records_q == '1) ? records_q : records_q + 1'b1;
            end
            if ((rec_end && nrec_q == CountW'(1)) ||
                (bitpos_q == '1 && addr_q + 1'b1 == trailer_addr)) begin
              // Insertion done, or payload ended inside a record
              pass_d  = PassWalk;
              start_d = end_q;
              addr_d  = FuseMacroAddrW'(end_q);
              state_d = end_q[FuseMacroAddrW] ? FuseIdle : FuseRead;
            end else if (bitpos_q == '1) begin
              addr_d  = addr_q + 1'b1;
              state_d = FuseRead;
            end
          end
        end else if (field_q == FieldDone) begin
          if (!index_last) begin
            {rec_d.kind, rec_d.target, rec_d.spare} = '0;
            rec_d.spare                             = !rec_q.spare;
            rec_d.target                            = rec_q.target + MemW'(rec_q.spare);
            rec_d.kind                              = rec_q.kind;
            if (rec_q.spare && rec_q.target == target_last) begin
              rec_d.target = '0;
              rec_d.kind   = abr_rep_kind_e'(rec_q.kind + 1'b1);
            end
            req_d   = 1'b1;
            state_d = FuseQuery;
          end else if (pass_q == PassCount) begin
            // Partial last word and trailer
            end_d   = end_q + PtrW'(bitpos_q != '0) + 1'b1;
            state_d = (nrec_q == '0) ? FuseIdle : FuseFit;
          end else begin
            last_d  = 1'b1;
            state_d = (bitpos_q != '0) ? FusePad : FuseTrailer;
          end
        end else begin
          word_d   = {pack_bit, word_q[WordW-1:1]};
          bitpos_d = bitpos_q + 1'b1;
          count_d  = field_end ? '0 : count_q + 1'b1;
          field_d  = field_end ? field_next : field_q;
          if (bitpos_q == '1) begin
            unique case (pass_q)
              PassCount: end_d = end_q + 1'b1;
              PassWrite: begin
                pulse_d = pulse_cycles_i - 1'b1;
                state_d = FusePulse;
              end
              default:   state_d = FuseRead;
            endcase
          end
        end
      end

      FusePad: begin
        word_d   = {1'b0, word_q[WordW-1:1]};
        bitpos_d = bitpos_q + 1'b1;
        if (bitpos_q == '1) begin
          pulse_d = pulse_cycles_i - 1'b1;
          state_d = (pass_q == PassWrite) ? FusePulse : FuseRead;
        end
      end

      FuseTrailer: begin
        word_d  = {Signature, 8'h00, crc_q};
        pulse_d = pulse_cycles_i - 1'b1;
        state_d = (pass_q == PassWrite) ? FusePulse : FuseRead;
      end

      FuseQuery: if (bus_gnt_i) state_d = FuseAnswer;

      FuseAnswer: begin
        if (bus_rsp_valid_i) begin
          field_d = FieldDone;
          if (pass_q != PassMark && bus_rsp_i.en && !bus_rsp_i.fused) begin
            rec_d.block = bus_rsp_i.block;
            rec_d.addr  = bus_rsp_i.addr;
            field_d     = FieldKind;
            count_d     = '0;
            if (pass_q == PassCount) nrec_d = nrec_q + 1'b1;
          end
          if (pass_q == PassMark && index_last) state_d = FuseIdle;
          else state_d = FusePack;
        end
      end

      FuseFit: begin
        if (end_q > PtrW'(FuseWords)) begin
          full_d  = 1'b1;
          state_d = FuseIdle;
        end else begin
          pass_d   = PassWrite;
          start_d  = append_q;
          addr_d   = FuseMacroAddrW'(append_q);
          word_d   = header_word(end_q - append_q, nrec_q);
          crc_d    = CrcInit;
          bitpos_d = '0;
          last_d   = 1'b0;
          pulse_d  = pulse_cycles_i - 1'b1;
          state_d  = FusePulse;
        end
      end

      FusePulse: begin
        pulse_d = pulse_q - 1'b1;
        if (pulse_q == '0) begin
          // The macro blows the word as the strobe falls, so the read-back
          // waits one cycle
          if (at_header) begin
            state_d = FuseStart;
          end else if (at_trailer) begin
            // Verify from the header on
            pass_d   = PassVerify;
            addr_d   = FuseMacroAddrW'(start_q);
            word_d   = header_word(end_q - start_q, nrec_q);
            crc_d    = CrcInit;
            bitpos_d = '0;
            last_d   = 1'b0;
            state_d  = FuseRead;
          end else begin
            state_d = FuseCrc;
          end
        end
      end

      default: begin
        if (!loaded_q) begin
          loaded_d = !req_q;
        end else if (rebroadcast_i) begin
          pass_d    = PassWalk;
          start_d   = '0;
          addr_d    = '0;
          append_d  = '0;
          records_d = '0;
          loaded_d  = 1'b0;
          state_d   = FuseRead;
        end else if (program_i && HasFuseProg) begin
          pass_d                                  = PassCount;
          end_d                                   = append_q + 1'b1;
          nrec_d                                  = '0;
          bitpos_d                                = '0;
          last_d                                  = 1'b0;
          full_d                                  = 1'b0;
          retry_d                                 = 1'b0;
          vfail_d                                 = 1'b0;
          {rec_d.kind, rec_d.target, rec_d.spare} = '0;
          req_d                                   = 1'b1;
          state_d                                 = FuseQuery;
        end
      end
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FuseStart;
      pass_q      <= PassWalk;
      addr_q      <= '0;
      rd_q        <= 1'b0;
      prog_q      <= 1'b0;
      start_q     <= '0;
      end_q       <= '0;
      append_q    <= '0;
      nrec_q      <= '0;
      records_q   <= '0;
      bitpos_q    <= '0;
      field_q     <= FieldKind;
      count_q     <= '0;
      req_q       <= 1'b0;
      req_write_q <= 1'b0;
      last_q      <= 1'b0;
      loaded_q    <= 1'b0;
      powered_q   <= 1'b0;
      cycles_q    <= '0;
      full_q      <= 1'b0;
      retry_q     <= 1'b0;
      vfail_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      pass_q    <= pass_d;
      addr_q    <= addr_d;
      rd_q      <= state_d == FuseRead;
      prog_q    <= state_d == FusePulse;
      start_q   <= start_d;
      end_q     <= end_d;
      append_q  <= append_d;
      nrec_q    <= nrec_d;
      records_q <= records_d;
      bitpos_q  <= bitpos_d;
      field_q   <= field_d;
      count_q   <= count_d;
      req_q     <= req_d;
      // A new request takes its operation from the pass
      if (req_d && !(req_q && !bus_gnt_i)) req_write_q <= pass_q == PassDecode;
      last_q    <= last_d;
      loaded_q  <= loaded_d;
      powered_q <= powered_q || loaded_d;
      if (!powered_q && cycles_q != '1) cycles_q <= cycles_q + 1'b1;
      full_q  <= full_d;
      retry_q <= retry_d;
      vfail_q <= vfail_d;
    end
  end

  // Word, CRC, record and pulse count are loaded before every use, and reset
  // so that no unknown reaches the strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      crc_q   <= '0;
      rec_q   <= '0;
      pulse_q <= '0;
    end else begin
      word_q  <= word_d;
      crc_q   <= crc_d;
      rec_q   <= rec_d;
      pulse_q <= pulse_d;
    end
  end

  // OUTPUTS
  assign fuse_addr_o = addr_q;
  assign fuse_rd_o = rd_q;
  assign fuse_prog_o = prog_q;
  assign fuse_wdata_o = word_q;
  assign bus_req_o = '{
          valid: req_q,
          op: req_write_q ? BusWrite : (pass_q == PassMark) ? BusMark : BusQuery,
          fused: req_write_q,
          rec: rec_q
      };
  assign loaded_o = loaded_q;
  assign busy_o = state_q != FuseIdle || !loaded_q;
  assign full_o = full_q;
  assign header_retry_o = retry_q;
  assign verify_fail_o = vfail_q;
  assign append_o = append_q;
  assign records_o = records_q;
  assign powerup_cycles_o = cycles_q;

  /* verilator lint_off UNUSED */
  // A query answer is read for its enable, fused flag and fields alone
  logic unused;
  assign unused = ^{bus_rsp_i.hit, bus_rsp_i.refuse};
  /* verilator lint_on UNUSED */

  // ASSERTIONS
  `ABR_ASSERT(ReadOrProgram_A, !(fuse_rd_o && fuse_prog_o))
  `ABR_ASSERT(ProgramHeld_A, fuse_prog_o && $past(fuse_prog_o) |-> $stable(fuse_addr_o) && $stable
                             (fuse_wdata_o))
  if (HasFuseProg) begin : g_prog_check
    `ABR_ASSERT(ProgramLoaded_A, fuse_prog_o |-> loaded_o)
  end else begin : g_no_prog_check
    `ABR_ASSERT(NoProgram_A, !fuse_prog_o)
  end
  `ABR_ASSERT(RequestHeld_A, bus_req_o.valid && !bus_gnt_i |=> bus_req_o.valid && $stable(bus_req_o
                                                                                             ))
  `ABR_ASSERT(AppendInStore_A, append_q <= PtrW'(FuseWords))
  `ABR_ASSERT(LoadedNoRequest_A, loaded_o && !$past(loaded_o) |-> !bus_req_o.valid)
  `ABR_ASSERT(
      AnswerExpected_A,
      bus_rsp_valid_i && pass_q inside {PassCount, PassWrite, PassVerify, PassMark} |-> state_q == FuseAnswer)

  // Fuse macro strobes
  // A read strobe lasts one cycle, a program strobe exactly the pulse count
  // loaded as it rises, and every program strobe lands past the one before,
  // since the store is append-only.
`ifndef ABR_SYNTH
  logic [        PulseW-1:0] prog_len_q;  // cycles of the program strobe so far
  logic [        PulseW-1:0] prog_want_q;  // pulse count as the strobe rose
  logic                      prog_seen_q;
  logic [FuseMacroAddrW-1:0] prog_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_len_q  <= '0;
      prog_seen_q <= 1'b0;
      prog_last_q <= '0;
    end else begin
      prog_len_q <= fuse_prog_o ? prog_len_q + 1'b1 : '0;
      // A new walk may find the last strobed word blank and append there again
      if (fuse_prog_o) begin
        prog_seen_q <= 1'b1;
        prog_last_q <= fuse_addr_o;
      end else if (rebroadcast_i) begin
        prog_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!fuse_prog_o) prog_want_q <= pulse_cycles_i;
  end
`endif

  `ABR_ASSERT(ReadStrobeOneCycle_A, fuse_rd_o |=> !fuse_rd_o)
  `ABR_ASSERT(ProgramPulseLength_A, $fell(fuse_prog_o) |-> prog_len_q == prog_want_q)
  `ABR_ASSERT(ProgramAppendOnly_A, $rose(fuse_prog_o) && prog_seen_q |-> fuse_addr_o > prog_last_q)
  `ABR_ASSERT(LoadedFallsOnRebroadcast_A, $fell(loaded_o) |-> $past(rebroadcast_i) || rebroadcast_i)

endmodule
