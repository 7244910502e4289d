// Unit testbench of the fuse controller against its own store encoder and spare table.
`include "abr_verdict.svh"

module abr_fuse_tb;
  timeunit 1ns; timeprecision 1ps;
  import abr_pkg::*;

  localparam int unsigned FuseWords = 128;
  localparam int unsigned PowerupTarget = 8000;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned Pulse = 3;

  // CLOCK AND RESET
  // The reset falls after time zero so that it is seen as an edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic         [ 6:0] fuse_addr;
  logic                fuse_rd;
  logic                fuse_prog;
  logic         [31:0] fuse_wdata;
  logic         [31:0] fuse_rdata;
  abr_bus_req_t        bus_req;
  logic                bus_gnt;
  logic                bus_rsp_valid;
  abr_bus_rsp_t        bus_rsp;
  logic                program_cmd = 1'b0;
  logic                rebroadcast = 1'b0;
  logic                loaded;
  logic                busy;
  logic                full;
  logic                retry;
  logic                vfail;
  logic         [ 7:0] append;
  logic         [ 7:0] records;
  logic         [15:0] powerup_cycles;

  abr_fuse_ctrl #(
      .HasFuseProg(1'b1)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fuse_addr_o     (fuse_addr),
      .fuse_rd_o       (fuse_rd),
      .fuse_prog_o     (fuse_prog),
      .fuse_wdata_o    (fuse_wdata),
      .fuse_rdata_i    (fuse_rdata),
      .bus_req_o       (bus_req),
      .bus_gnt_i       (bus_gnt),
      .bus_rsp_valid_i (bus_rsp_valid),
      .bus_rsp_i       (bus_rsp),
      .program_i       (program_cmd),
      .pulse_cycles_i  (16'(Pulse)),
      .rebroadcast_i   (rebroadcast),
      .loaded_o        (loaded),
      .busy_o          (busy),
      .full_o          (full),
      .header_retry_o  (retry),
      .verify_fail_o   (vfail),
      .append_o        (append),
      .records_o       (records),
      .powerup_cycles_o(powerup_cycles)
  );

  // RESULT REPORTING
  // A failure ends the test at once, so a later check never reads a broken state.
  string       test_name = "";
  string       first_error = "";
  int          errors = 0;
  int          checks = 0;
  int          monitor_checks = 0;
  int unsigned cycle = 0;

  `ABR_FAIL_AT_ONCE
  `ABR_CHECK
  `ABR_MONITOR_CHECK

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");
  end

  // FUSE MACRO MODEL
  // A bit marked stuck low never blows. A word is blown when its strobe falls, and
  // the strobe must hold its address and data for exactly Pulse cycles.
  logic [31:0] store           [FuseWords];
  logic [31:0] stuck_low       [FuseWords];
  int          prog_cycles = 0;
  int          prog_words = 0;
  logic [ 6:0] prog_addr;
  logic [31:0] prog_data;
  int          reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_cycles <= 0;
    end else begin
      if (fuse_rd) begin
        fuse_rdata <= store[fuse_addr];
        reads      <= reads + 1;
      end
      if (fuse_prog) begin
        monitor_check(!fuse_rd, "read and program strobes together");
        if (prog_cycles != 0) begin
          monitor_check(fuse_addr === prog_addr && fuse_wdata === prog_data,
                        "address or data moved under the program strobe");
        end
        prog_cycles <= prog_cycles + 1;
        prog_addr   <= fuse_addr;
        prog_data   <= fuse_wdata;
      end else if (prog_cycles != 0) begin
        monitor_check(prog_cycles == Pulse, $sformatf("program strobe of %0d cycles", prog_cycles));
        store[prog_addr] <= store[prog_addr] | (prog_data & ~stuck_low[prog_addr]);
        prog_words       <= prog_words + 1;
        prog_cycles      <= 0;
      end
    end
  end

  // SPARE TABLE AND REPAIR BUS MODEL
  // Grants after a random wait, broadcasts in the next cycle and answers one
  // cycle later, with the refusal rules of the repair registers.
  typedef struct {
    bit         en;
    bit         fused;
    logic [1:0] block;
    logic [8:0] addr;
  } spare_t;

  spare_t       spares                                                [4] [NumMems][2];
  abr_bus_req_t writes                                                [$];
  int           marks = 0;
  int           bus_wait = 0;
  logic         gnt_q = 1'b0;
  abr_bus_req_t bcast_q = '0;
  logic         rsp_valid_q = 1'b0;
  abr_bus_rsp_t rsp_q = '0;
  bit           bus_slow = 1'b0;
  int           bus_wait_max = 3;  // longest grant wait of a slow bus

  function automatic bit spare_exists(input abr_rep_rec_t rec);
    if (rec.kind == RepLocRow) return rec.target < NumMems;
    if (rec.kind == RepLocCol) return rec.target < NumMems && (rec.spare == 0 || rec.target >= 32);
    return rec.target < NumTagGroups;
  endfunction

  function automatic int addr_limit(input abr_rep_rec_t rec);
    abr_shape_e shape = mem_shape(rec.target);
    if (rec.kind == RepGlbRow) return TagRows;
    if (rec.kind == RepComCol) return TagBits;
    if (rec.kind == RepLocRow) return int'(shape_rows(shape));
    return int'(shape_bits(shape));
  endfunction

  assign bus_gnt       = gnt_q;
  assign bus_rsp_valid = rsp_valid_q;
  assign bus_rsp       = rsp_q;

  always @(posedge clk or negedge rst_n) begin
    abr_rep_rec_t rec;
    abr_bus_rsp_t answer;
    spare_t       s;
    if (!rst_n) begin
      gnt_q       <= 1'b0;
      bcast_q     <= '0;
      rsp_valid_q <= 1'b0;
      bus_wait    <= 0;
    end else begin
      gnt_q       <= 1'b0;
      bcast_q     <= '0;
      rsp_valid_q <= 1'b0;
      if (bus_req.valid && !gnt_q) begin
        if (bus_wait == 0) begin
          gnt_q    <= 1'b1;
          bus_wait <= bus_slow ? $urandom_range(0, bus_wait_max) : 0;
        end else begin
          bus_wait <= bus_wait - 1;
        end
      end
      if (gnt_q) bcast_q <= bus_req;
      if (bcast_q.valid) begin
        rec    = bcast_q.rec;
        answer = '0;
        rsp_valid_q <= 1'b1;
        if (spare_exists(rec)) begin
          s            = spares[rec.kind][rec.target][rec.spare];
          answer.hit   = 1'b1;
          answer.en    = s.en;
          answer.fused = s.fused;
          answer.block = s.block;
          answer.addr  = s.addr;
          unique case (bcast_q.op)
            BusWrite: begin
              answer.refuse = s.en || int'(rec.addr) >= addr_limit(rec);
              writes.push_back(bcast_q);
              if (!answer.refuse) begin
                spares[rec.kind][rec.target][rec.spare] = '{
                    1'b1,
                    bcast_q.fused,
                    (rec.kind == RepComCol) ? rec.block : 2'b00,
                    rec.addr
                };
              end
            end
            BusMark: begin
              answer.refuse = !s.en || s.fused;
              if (!answer.refuse) begin
                spares[rec.kind][rec.target][rec.spare].fused = 1'b1;
                marks++;
              end
            end
            default: ;
          endcase
        end else begin
          answer.refuse = 1'b1;
          if (bcast_q.op == BusWrite) writes.push_back(bcast_q);
        end
        rsp_q <= answer;
      end
    end
  end

  // STORE ENCODER
  // Written from the interface specification, apart from the design.
  function automatic int addr_width(input abr_rep_rec_t rec);
    if (rec.kind == RepGlbRow) return 9;
    if (rec.kind == RepComCol) return 7;
    if (rec.target < 32) return rec.kind == RepLocRow ? 9 : 7;
    if (rec.target < 40) return rec.kind == RepLocRow ? 7 : 8;
    return rec.kind == RepLocRow ? 6 : 7;
  endfunction

  function automatic void put_bits(ref bit stream[$], input int value, input int width);
    for (int b = 0; b < width; b++) stream.push_back(1'((value >> b) & 1));
  endfunction

  function automatic void put_record(ref bit stream[$], input abr_rep_rec_t rec);
    bit group_kind = rec.kind == RepGlbRow || rec.kind == RepComCol;
    put_bits(stream, int'(rec.kind), 2);
    put_bits(stream, int'(rec.target), group_kind ? 3 : 6);
    put_bits(stream, int'(rec.spare), 1);
    if (rec.kind == RepComCol) put_bits(stream, int'(rec.block), 2);
    put_bits(stream, int'(rec.addr), addr_width(rec));
  endfunction

  function automatic logic [15:0] crc_word(input logic [15:0] crc, input logic [31:0] word);
    for (int b = 31; b >= 0; b--) begin
      bit top = crc[15] ^ word[b];
      crc = {crc[14:0], 1'b0};
      if (top) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  // Words of one insertion holding the records in order
  function automatic void encode(input abr_rep_rec_t recs[$], output logic [31:0] words[$]);
    bit          stream         [$];
    logic [31:0] word;
    logic [15:0] crc = 16'hFFFF;
    int          payload;
    int          length;
    foreach (recs[i]) put_record(stream, recs[i]);
    payload = (stream.size() + 31) / 32;
    if (payload == 0) payload = 1;
    length = payload + 2;
    words.delete();
    words.push_back({~8'(recs.size()), 8'(recs.size()), ~8'(length), 8'(length)});
    for (int w = 0; w < payload; w++) begin
      word = '0;
      for (int b = 0; b < 32; b++) if (w * 32 + b < stream.size()) word[b] = stream[w*32+b];
      words.push_back(word);
    end
    foreach (words[i]) crc = crc_word(crc, words[i]);
    words.push_back({8'hA5, 8'h00, crc});
  endfunction

  function automatic abr_rep_rec_t make(input abr_rep_kind_e kind, input int target,
                                        input int spare, input int block, input int addr);
    abr_rep_rec_t rec = '0;
    rec.kind   = kind;
    rec.target = MemW'(target);
    rec.spare  = 1'(spare);
    rec.block  = (kind == RepComCol) ? BlockW'(block) : '0;
    rec.addr   = LogRowW'(addr);
    return rec;
  endfunction

  // A random record for an existing spare with an address in range
  function automatic abr_rep_rec_t random_record();
    abr_rep_kind_e kind = abr_rep_kind_e'($urandom_range(0, 3));
    abr_rep_rec_t rec;
    int target = (kind inside {RepLocRow, RepLocCol}) ? $urandom_range(
        0, 47
    ) : $urandom_range(
        0, 7
    );
    int spare = $urandom_range(0, 1);
    if (kind == RepLocCol && target < 32) spare = 0;
    rec      = make(kind, target, spare, $urandom_range(0, 3), 0);
    rec.addr = LogRowW'($urandom_range(0, addr_limit(rec) - 1));
    return rec;
  endfunction

  function automatic void place(input int at, input logic [31:0] words[$]);
    foreach (words[i]) store[at+i] = words[i];
  endfunction

  // SEQUENCING HELPERS
  task automatic power_up();
    int waited = 0;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    writes.delete();
    foreach (spares[k, t, s]) spares[k][t][s] = '{1'b0, 1'b0, 2'b00, 9'h000};
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    while (!loaded) begin
      @(posedge clk);
      if (++waited > 20000) fail("repair-loaded never rose");
    end
    check(powerup_cycles <= PowerupTarget, $sformatf("power-up took %0d cycles", powerup_cycles));
    // Let the last broadcast land
    repeat (4) @(posedge clk);
  endtask

  task automatic run_program();
    int waited = 0;
    @(posedge clk);
    #1;
    program_cmd = 1'b1;
    @(posedge clk);
    #1;
    program_cmd = 1'b0;
    while (busy) begin
      @(posedge clk);
      if (++waited > 200000) fail("programming never ended");
    end
  endtask

  // Every broadcast record, in order, must be the expected one, sent as a fused write
  task automatic expect_writes(input abr_rep_rec_t want[$]);
    check(writes.size() == want.size(), $sformatf(
          "%0d records broadcast, expected %0d", writes.size(), want.size()));
    foreach (want[i]) begin
      check(writes[i].op === BusWrite && writes[i].fused && writes[i].rec === want[i], $sformatf(
            "record %0d broadcast as op %0d fused %b rec 0x%05x, expected 0x%05x",
            i,
            writes[i].op,
            writes[i].fused,
            writes[i].rec,
            want[i]
            ));
    end
  endtask

  task automatic expect_status(input int want_append, input bit want_full, input bit want_retry,
                               input bit want_vfail);
    check(
        append === 8'(want_append) && full === want_full && retry === want_retry &&
          vfail === want_vfail,
        $sformatf(
        "append %0d full %b retry %b vfail %b, expected %0d %b %b %b",
        append,
        full,
        retry,
        vfail,
        want_append,
        want_full,
        want_retry,
        want_vfail
        ));
  endtask

  task automatic clear_store();
    foreach (store[i]) begin
      store[i]     = '0;
      stuck_low[i] = '0;
    end
  endtask

  // TESTS
  // Good insertions around a blank word, a broken header, a bad trailer and a
  // stray blown word.
  task automatic test_walk();
    abr_rep_rec_t        first[$];
    abr_rep_rec_t        third[$];
    abr_rep_rec_t        bad  [$];
    abr_rep_rec_t        want [$];
    logic         [31:0] words[$];
    clear_store();
    for (int i = 0; i < 9; i++) first.push_back(random_record());
    for (int i = 0; i < 5; i++) bad.push_back(random_record());
    for (int i = 0; i < 12; i++) third.push_back(random_record());
    encode(first, words);
    place(0, words);
    store[words.size()+1] = 32'h1234_5678;  // complements fail
    encode(bad, words);
    words[words.size()-1] ^= 32'h0000_0100;  // CRC off by one bit
    place(first.size() / 2 + 10, words);
    encode(third, words);
    place(40, words);
    store[100] = 32'h0000_0040;  // stray blown word, no header
    want       = {first, third};
    power_up();
    expect_writes(want);
    expect_status(101, 1'b0, 1'b0, 1'b0);
    check(records === 8'(want.size()), $sformatf("RECORDS %0d", records));
    check(reads >= 128 - 50, $sformatf("only %0d words read", reads));
  endtask

  // A store full of records, the most decode work there can be
  task automatic test_powerup_full();
    abr_rep_rec_t        recs  [$];
    logic         [31:0] words [$];
    bit                  stream[$];
    clear_store();
    // Local rows of tag banks are the longest records that still fill the store
    do begin
      abr_rep_rec_t rec = make(
          RepLocRow, $urandom_range(0, 31), $urandom_range(0, 1), 0, $urandom_range(0, 511)
      );
      stream.delete();
      foreach (recs[i]) put_record(stream, recs[i]);
      put_record(stream, rec);
      if (stream.size() > 126 * 32 || recs.size() == 255) break;
      recs.push_back(rec);
    end while (1);
    encode(recs, words);
    place(0, words);
    power_up();
    expect_writes(recs);
    $display("power-up of a full store (%0d words, %0d records): %0d cycles", words.size(),
             recs.size(), powerup_cycles);
    // Many short insertions
    clear_store();
    recs.delete();
    for (int at = 0; at + 3 <= FuseWords; at += 3) begin
      abr_rep_rec_t one[$];
      one.push_back(random_record());
      encode(one, words);
      place(at, words);
      recs.push_back(one[0]);
    end
    power_up();
    expect_writes(recs);
    $display("power-up of %0d three-word insertions: %0d cycles", recs.size(), powerup_cycles);
    // A blank store
    clear_store();
    power_up();
    recs.delete();
    expect_writes(recs);
    expect_status(0, 1'b0, 1'b0, 1'b0);
    $display("power-up of a blank store: %0d cycles", powerup_cycles);
  endtask

  // Enable spares, program, check the words and marks, power up again; three rounds
  task automatic test_round_trip();
    abr_rep_rec_t        fused_recs[$];
    abr_rep_rec_t        round     [$];
    logic         [31:0] words     [$];
    int                  at = 0;
    clear_store();
    power_up();
    for (int r = 0; r < 3; r++) begin
      round.delete();
      // New spares in enumeration order, none fused yet
      for (int n = 0; n < 6 + 4 * r; n++) begin
        abr_rep_rec_t rec = random_record();
        spare_t       s = spares[rec.kind][rec.target][rec.spare];
        if (!s.en) spares[rec.kind][rec.target][rec.spare] = '{1'b1, 1'b0, rec.block, rec.addr};
      end
      foreach (spares[k, t, s]) begin
        if (spares[k][t][s].en && !spares[k][t][s].fused) begin
          round.push_back(make(abr_rep_kind_e'(k), t, s, spares[k][t][s].block, spares[k][t][s].addr
                          ));
        end
      end
      marks = 0;
      run_program();
      encode(round, words);
      foreach (words[i]) begin
        check(store[at+i] === words[i], $sformatf(
              "round %0d word %0d is 0x%08x, expected 0x%08x", r, at + i, store[at+i], words[i]));
      end
      at += words.size();
      expect_status(at, 1'b0, 1'b0, 1'b0);
      check(marks == round.size(), $sformatf("%0d marks for %0d records", marks, round.size()));
      fused_recs = {fused_recs, round};
      // Power-up brings back every round so far
      power_up();
      expect_writes(fused_recs);
      foreach (fused_recs[i]) begin
        abr_rep_rec_t rec = fused_recs[i];
        check(spares[rec.kind][rec.target][rec.spare].fused, "spare not fused after power-up");
      end
    end
    // Nothing new to program writes nothing
    begin
      int words_before = prog_words;
      run_program();
      check(prog_words == words_before, "programming with no new spare wrote words");
    end
  endtask

  // A header bit that never blows, a payload bit that never blows, a full store
  task automatic test_errors();
    abr_rep_rec_t        recs      [$];
    abr_rep_rec_t        want      [$];
    logic         [31:0] words     [$];
    int                  first_end;
    clear_store();
    power_up();
    spares[RepLocRow][33][1] = '{1'b1, 1'b0, 2'b00, 9'd100};
    spares[RepComCol][6][0]  = '{1'b1, 1'b0, 2'b10, 9'd79};
    recs.push_back(make(RepLocRow, 33, 1, 0, 100));
    recs.push_back(make(RepComCol, 6, 0, 2, 79));
    encode(recs, words);
    stuck_low[0] = words[0] & ~(words[0] - 1);  // lowest set bit of the header
    run_program();
    first_end = 1 + words.size();
    expect_status(first_end, 1'b0, 1'b1, 1'b0);
    foreach (words[i]) check(store[1+i] === words[i], "insertion after a header retry");
    power_up();
    expect_writes(recs);

    // Payload bit that never blows: verify fails and nothing is marked
    spares[RepLocCol][40][1] = '{1'b1, 1'b0, 2'b00, 9'd95};
    recs.delete();
    recs.push_back(make(RepLocCol, 40, 1, 0, 95));
    encode(recs, words);
    stuck_low[first_end+1] = words[1];
    marks                  = 0;
    run_program();
    expect_status(first_end + words.size(), 1'b0, 1'b0, 1'b1);
    check(marks == 0 && !spares[RepLocCol][40][1].fused, "spare marked after a failed verify");
    power_up();
    want.push_back(make(RepLocRow, 33, 1, 0, 100));
    want.push_back(make(RepComCol, 6, 0, 2, 79));
    expect_writes(want);

    // No room: nothing written
    store[120] = 32'h0000_0001;
    power_up();
    expect_status(121, 1'b0, 1'b0, 1'b0);
    for (int i = 0; i < 40; i++) spares[RepLocRow][i][0] = '{1'b1, 1'b0, 2'b00, 9'(i)};
    begin
      int words_before = prog_words;
      run_program();
      check(prog_words == words_before, "a full store was written");
      expect_status(121, 1'b1, 1'b0, 1'b0);
    end
  endtask

  // SPEC WALK
  // The power-up walk of the interface written again apart from the design:
  // the records broadcast in order and the append pointer.
  function automatic int target_width(input abr_rep_kind_e kind);
    return (kind inside {RepLocRow, RepLocCol}) ? 6 : 3;
  endfunction

  function automatic int take_bits(ref bit stream[$], ref int pos, input int width, ref bit ok);
    int value = 0;
    for (int b = 0; b < width; b++) begin
      if (pos >= stream.size()) begin
        ok = 1'b0;
        return 0;
      end
      value |= int'(stream[pos]) << b;
      pos++;
    end
    return value;
  endfunction

  function automatic void spec_walk(output abr_rep_rec_t recs[$], output int append_ptr);
    int w = 0;
    recs.delete();
    append_ptr = 0;
    while (w < FuseWords) begin
      logic [31:0] head = store[w];
      int          len = int'(head[7:0]);
      int          count = int'(head[23:16]);
      bit          good;
      good = head[15:8] == ~head[7:0] && head[31:24] == ~head[23:16] && len >= 3 &&
          w + len <= FuseWords;
      if (!good) begin
        if (head != '0) append_ptr = w + 1;
        w++;
        continue;
      end
      append_ptr = w + len;
      begin
        logic [15:0] crc = 16'hFFFF;
        logic [31:0] trailer = store[w+len-1];
        for (int i = 0; i < len - 1; i++) crc = crc_word(crc, store[w+i]);
        if (trailer[15:0] == crc && trailer[31:24] == 8'hA5) begin
          bit stream  [$];
          int pos = 0;
          for (int i = 1; i < len - 1; i++)
          for (int b = 0; b < 32; b++) stream.push_back(store[w+i][b]);
          for (int n = 0; n < count; n++) begin
            abr_rep_rec_t rec = '0;
            bit           ok = 1'b1;
            rec.kind   = abr_rep_kind_e'(take_bits(stream, pos, 2, ok));
            rec.target = MemW'(take_bits(stream, pos, target_width(rec.kind), ok));
            rec.spare  = 1'(take_bits(stream, pos, 1, ok));
            if (rec.kind == RepComCol) rec.block = BlockW'(take_bits(stream, pos, 2, ok));
            rec.addr = LogRowW'(take_bits(stream, pos, addr_width(rec), ok));
            if (!ok) break;
            recs.push_back(rec);
          end
        end
      end
      w += len;
    end
  endfunction

  // Insertion with its header count replaced and its trailer made again with
  // the signature and the unchecked byte given
  function automatic void edit(ref logic [31:0] words[$], input int count,
                               input logic [7:0] signature, input logic [7:0] spare_byte);
    logic [15:0] crc = 16'hFFFF;
    if (count >= 0) words[0][31:16] = {~8'(count), 8'(count)};
    for (int i = 0; i < words.size() - 1; i++) crc = crc_word(crc, words[i]);
    words[words.size()-1] = {signature, spare_byte, crc};
  endfunction

  task automatic expect_walk(input string what);
    abr_rep_rec_t want        [$];
    int           want_append;
    spec_walk(want, want_append);
    power_up();
    expect_writes(want);
    expect_status(want_append, 1'b0, 1'b0, 1'b0);
    check(records === 8'(want.size() > 255 ? 255 : want.size()), $sformatf(
          "%s: RECORDS %0d, expected %0d", what, records, want.size()));
  endtask

  // Headers that fail, insertions with no record, counts above and below the
  // records of the payload, local records above memory 47, trailers that fail
  // on the signature alone or end at word 127, and a walk ended by a word at 127
  task automatic test_corners();
    logic         [31:0] words[$];
    abr_rep_rec_t        recs [$];
    int                  at;
    for (int layout = 0; layout < 4; layout++) begin
      clear_store();
      at          = 1;
      store[at++] = {8'hFE, 8'h01, 8'hFD, 8'h02};  // length 2
      store[at++] = {8'hFE, 8'h01, 8'hFB, 8'h05};  // length complement
      store[at++] = {8'hFF, 8'h01, 8'hFA, 8'h05};  // count complement
      recs.delete();
      encode(recs, words);  // no record
      place(at, words);
      at += words.size();
      recs = '{
          make(RepLocRow, 5, 0, 0, 100),
          make(RepLocCol, 33, 1, 0, 140),
          make(RepGlbRow, 3, 1, 0, 77)
      };
      encode(recs, words);
      edit(words, 4 + 3 * layout, 8'hA5, 8'h00);
      place(at, words);
      at += words.size();
      recs = '{
          make(RepLocRow, 50, 1, 0, 3),
          make(RepLocCol, 63, 0, 0, 101),
          make(RepLocRow, 48, 0, 0, 63),
          make(RepLocRow, 44, 0, 0, 9),
          make(RepComCol, 2, 0, 1, 66),
          make(RepLocCol, 38, 1, 0, 7)
      };
      encode(recs, words);
      place(at, words);
      at += words.size();
      recs = '{make(RepLocRow, 6, 1, 0, 200), make(RepLocRow, 7, 0, 0, 201)};
      encode(recs, words);
      edit(words, 1, 8'hA5, 8'h00);
      place(at, words);
      at += words.size();
      recs = '{make(RepLocRow, 8, 0, 0, 5)};
      encode(recs, words);
      edit(words, -1, 8'hA4, 8'h00);  // CRC good, signature not
      place(at, words);
      at += words.size();
      recs = '{make(RepLocCol, 41, 0, 0, 90)};
      encode(recs, words);
      edit(words, -1, 8'hA5, 8'h3C);  // unchecked byte set
      place(at, words);
      at += words.size();
      store[at] = {8'hFF, 8'h00, ~8'(FuseWords - at + 1), 8'(FuseWords - at + 1)};  // too long
      at++;
      if (layout == 1) begin
        store[FuseWords-1] = 32'h8000_0000;
      end else if (layout == 2) begin
        recs = '{make(RepLocRow, 12, 1, 0, 12)};
        encode(recs, words);
        words[words.size()-1] ^= 32'h0000_0001;  // CRC off by one bit
        place(FuseWords - words.size(), words);
      end else if (layout == 3) begin
        recs = '{make(RepLocRow, 13, 1, 0, 13), make(RepGlbRow, 1, 0, 0, 1)};
        encode(recs, words);
        place(FuseWords - words.size(), words);
      end
      expect_walk($sformatf("layout %0d", layout));
    end

    // A rebroadcast walks the store again from word 0
    rebroadcast = 1'b1;
    @(posedge clk);
    #1;
    rebroadcast = 1'b0;
    writes.delete();
    foreach (spares[k, t, s]) spares[k][t][s] = '{1'b0, 1'b0, 2'b00, 9'h000};
    begin
      abr_rep_rec_t want        [$];
      int           want_append;
      int           waited = 0;
      spec_walk(want, want_append);
      @(posedge clk);
      while (!loaded) begin
        @(posedge clk);
        if (++waited > 20000) fail("repair-loaded never rose after a rebroadcast");
      end
      repeat (4) @(posedge clk);
      expect_writes(want);
      expect_status(want_append, 1'b0, 1'b0, 1'b0);
    end

    // Records that end on a word boundary: no padding before the trailer
    begin
      int start;
      clear_store();
      power_up();
      recs = '{
          make(RepLocCol, 33, 0, 0, 1),
          make(RepLocCol, 34, 1, 0, 143),
          make(RepGlbRow, 1, 0, 0, 300),
          make(RepComCol, 2, 1, 3, 44)
      };
      foreach (recs[i])
      spares[recs[i].kind][recs[i].target][recs[i].spare] = '{
          1'b1,
          1'b0,
          recs[i].block,
          recs[i].addr
      };
      marks = 0;
      run_program();
      encode(recs, words);
      if (words.size() != 4) fail($sformatf("%0d words for 64 record bits", words.size()));
      foreach (words[i]) begin
        check(store[i] === words[i], $sformatf(
              "boundary insertion word %0d is 0x%08x, expected 0x%08x", i, store[i], words[i]));
      end
      expect_status(words.size(), 1'b0, 1'b0, 1'b0);
      check(marks == recs.size(), $sformatf("%0d marks for %0d records", marks, recs.size()));
    end

    // A bus that grants late holds the decode, and nothing is lost or reordered
    bus_slow     = 1'b1;
    bus_wait_max = 40;
    expect_walk("slow bus");
    bus_slow     = 1'b0;
    bus_wait_max = 3;

    // More than 255 records in one walk: RECORDS saturates
    clear_store();
    at = 0;
    for (int part = 0; part < 2; part++) begin
      recs.delete();
      for (int i = 0; i < (part == 0 ? 200 : 60); i++)
      recs.push_back(make(RepGlbRow, i % 8, (i / 8) % 2, 0, i));
      encode(recs, words);
      place(at, words);
      at += words.size();
    end
    if (at > FuseWords) fail($sformatf("%0d words do not fit the store", at));
    expect_walk("260 records");
  endtask

  // Core reset at points of a program command, then a power-up: the store
  // keeps every earlier insertion, and the walk goes past the broken one.
  task automatic test_reset_program();
    abr_rep_rec_t        recs  [ $];
    logic         [31:0] words [ $];
    int                  delays[10] = '{1, 40, 300, 1000, 1500, 1700, 1800, 1900, 2100, 2500};
    for (int point = 0; point < 10; point++) begin
      abr_rep_rec_t want        [$];
      int           want_append;
      clear_store();
      recs = '{make(RepLocRow, 3, 0, 0, 30), make(RepComCol, 0, 1, 2, 9)};
      encode(recs, words);
      place(0, words);
      power_up();
      for (int i = 0; i < 12; i++) begin
        abr_rep_rec_t rec = random_record();
        if (!spares[rec.kind][rec.target][rec.spare].en)
          spares[rec.kind][rec.target][rec.spare] = '{1'b1, 1'b0, rec.block, rec.addr};
      end
      @(posedge clk);
      #1;
      program_cmd = 1'b1;
      @(posedge clk);
      #1;
      program_cmd = 1'b0;
      // A strobe cut by the reset blows nothing in this macro model
      repeat (delays[point]) @(posedge clk);
      #1;
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      for (int w = 0; w < words.size(); w++) begin
        check(store[w] === words[w], $sformatf("point %0d: first insertion changed", point));
      end
      spec_walk(want, want_append);
      power_up();
      expect_writes(want);
      check(append === 8'(want_append), $sformatf(
            "point %0d: append %0d, expected %0d", point, append, want_append));
      for (int i = 0; i < recs.size(); i++) begin
        check(writes[i].rec === recs[i], $sformatf("point %0d: first insertion lost", point));
      end
    end
  endtask

  // SEQUENCE
  initial begin
    #1;
    rst_n = 1'b0;
    clear_store();
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      fail("no +TEST given");
    end
    case (test_name)
      "fuse_unit_walk": test_walk();
      "fuse_unit_powerup": test_powerup_full();
      "fuse_unit_round_trip": test_round_trip();
      "fuse_unit_errors": test_errors();
      "fuse_unit_corners": test_corners();
      "fuse_unit_reset_program": test_reset_program();
      default: fail("unknown test");
    endcase
    repeat (5) @(posedge clk);
    $display("%s: %0d checks of the test, %0d by the cycle monitors", test_name, checks,
             monitor_checks);
    `ABR_VERDICT
  end

endmodule
