// Unit testbench of the repair chain controller on a full-length chain model.
`include "abr_verdict.svh"

module abr_chain_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ChainBits = 1920;
  localparam int unsigned Words = ChainBits / 32;
  localparam int unsigned Timeout = 4096;
  localparam int unsigned WatchdogCycles = 400000;

  // CLOCK AND RESET
  // The reset falls after time zero so that it is seen as an edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic        read_cmd = 1'b0;
  logic        load_cmd = 1'b0;
  logic        data_rd = 1'b0;
  logic        data_wr = 1'b0;
  logic [31:0] wdata = '0;
  logic [31:0] data;
  logic        busy;
  logic        word;
  logic        loading;
  logic        failed;
  logic        bus_idle = 1'b1;
  logic        lock;
  logic        rebroadcast;
  logic        chain_en;
  logic        chain_si;
  logic        chain_so;

  abr_repair_chain #(
      .ChainBits    (ChainBits),
      .TimeoutCycles(Timeout)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .read_i       (read_cmd),
      .load_i       (load_cmd),
      .data_rd_i    (data_rd),
      .data_wr_i    (data_wr),
      .wdata_i      (wdata),
      .data_o       (data),
      .busy_o       (busy),
      .word_o       (word),
      .loading_o    (loading),
      .failed_o     (failed),
      .bus_idle_i   (bus_idle),
      .lock_o       (lock),
      .rebroadcast_o(rebroadcast),
      .chain_en_o   (chain_en),
      .chain_si_o   (chain_si),
      .chain_so_i   (chain_so)
  );

  // CHAIN MODEL
  // Image bit k sits at chain[ChainBits-1-k], so bit 0 leaves first.
  logic [ChainBits-1:0] chain;
  int                   shifts = 0;
  int                   rebroadcasts = 0;

  assign chain_so = chain[ChainBits-1];

  always @(posedge clk) begin
    if (rst_n && chain_en) begin
      chain  <= {chain[ChainBits-2:0], chain_si};
      shifts <= shifts + 1;
      monitor_check(lock, "chain shifts without the bus lock");
    end
    if (rst_n && rebroadcast) rebroadcasts <= rebroadcasts + 1;
  end

  // CHECKS
  string       test_name = "";
  string       first_error = "";
  int          errors = 0;
  int          checks = 0;
  int          monitor_checks = 0;
  int unsigned cycle = 0;

  `ABR_FAIL_AT_CYCLE
  `ABR_CHECK
  `ABR_MONITOR_CHECK
  `ABR_ABORT

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) abort("cycle watchdog expired");
  end

  // HELPERS
  function automatic logic [31:0] image_word(input logic [ChainBits-1:0] image, input int w);
    logic [31:0] value;
    for (int j = 0; j < 32; j++) value[j] = image[ChainBits-1-(w*32+j)];
    return value;
  endfunction

  function automatic logic [ChainBits-1:0] random_image();
    logic [ChainBits-1:0] image;
    for (int w = 0; w < ChainBits / 32; w++) image[w*32+:32] = $urandom();
    return image;
  endfunction

  task automatic command(ref logic signal);
    @(posedge clk);
    #1;
    signal = 1'b1;
    @(posedge clk);
    #1;
    signal = 1'b0;
  endtask

  task automatic wait_word();
    int waited = 0;
    while (!word) begin
      @(posedge clk);
      #1;
      if (++waited > 100) abort("no word within 100 cycles");
    end
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    while (busy) begin
      @(posedge clk);
      #1;
      if (++waited > limit) abort("operation did not end");
    end
  endtask

  // One CHAIN_DATA read strobe
  task automatic read_strobe();
    data_rd = 1'b1;
    @(posedge clk);
    #1;
    data_rd = 1'b0;
  endtask

  // Read the whole image, waiting a random number of cycles before each word
  task automatic readout(output logic [31:0] words[$]);
    words.delete();
    command(read_cmd);
    for (int w = 0; w < Words; w++) begin
      wait_word();
      repeat ($urandom_range(0, 6)) @(posedge clk);
      #1;
      words.push_back(data);
      read_strobe();
    end
    wait_idle(10);
  endtask

  task automatic load(input logic [ChainBits-1:0] image, input int stop_after);
    command(load_cmd);
    for (int w = 0; w < Words && w < stop_after; w++) begin
      wait_word();
      repeat ($urandom_range(0, 6)) @(posedge clk);
      #1;
      wdata   = image_word(image, w);
      data_wr = 1'b1;
      @(posedge clk);
      #1;
      data_wr = 1'b0;
    end
  endtask

  // TESTS
  task automatic test_readout();
    logic [ChainBits-1:0] image = random_image();
    logic [         31:0] words                  [$];
    chain    = image;
    // A broadcast still in flight holds the first shift back
    bus_idle = 1'b0;
    command(read_cmd);
    repeat (5) @(posedge clk);
    check(shifts == 0, "shifted before the bus was idle");
    bus_idle = 1'b1;
    for (int w = 0; w < Words; w++) begin
      wait_word();
      check(data === image_word(image, w), $sformatf("readout word %0d", w));
      read_strobe();
    end
    wait_idle(10);
    check(chain === image && shifts == ChainBits, "readout changed the image");
    // Again with random read gaps
    shifts = 0;
    readout(words);
    foreach (words[w]) check(words[w] === image_word(image, w), "second readout");
    check(chain === image && shifts == ChainBits && !failed, "second readout changed the image");
  endtask

  task automatic test_load();
    logic [ChainBits-1:0] image = random_image();
    logic [         31:0] words                  [$];
    chain = random_image();
    load(image, Words);
    wait_idle(100);
    check(chain === image && shifts == ChainBits && !failed, "load left another image");
    shifts = 0;
    readout(words);
    foreach (words[w]) check(words[w] === image_word(image, w), "readout after a load");
  endtask

  // A load abandoned after 20 words clears the chain and asks for the broadcast
  task automatic test_abandon();
    logic [ChainBits-1:0] image = random_image();
    chain = random_image();
    load(image, 20);
    wait_idle(Timeout + ChainBits + 100);
    check(chain === '0 && failed && rebroadcasts == 1, "abandoned load");
    check(shifts == 20 * 32 + ChainBits, $sformatf("%0d shifts", shifts));
    // A readout whose reader stops finishes its recirculation alone
    chain  = image;
    shifts = 0;
    command(read_cmd);
    wait_word();
    read_strobe();
    wait_idle(Timeout + ChainBits + 100);
    check(chain === image && shifts == ChainBits && failed && rebroadcasts == 1,
          "abandoned readout");
  endtask

  // A reader that stops before the last word leaves the whole image shifted
  // round, so the time-out offers no further word and moves nothing
  task automatic test_abandon_last();
    logic [ChainBits-1:0] image = random_image();
    int                   waited = 0;
    chain = image;
    command(read_cmd);
    for (int w = 0; w < Words - 1; w++) begin
      wait_word();
      check(data === image_word(image, w), $sformatf("readout word %0d", w));
      read_strobe();
    end
    wait_word();
    check(data === image_word(image, Words - 1), "last readout word");
    check(shifts == ChainBits, $sformatf("%0d shifts when the last word waits", shifts));
    while (busy) begin
      @(posedge clk);
      #1;
      if (waited > Timeout + 2) check(!word, "last word still offered after the time-out");
      if (++waited > Timeout + 100) abort("readout did not end after the time-out");
    end
    check(waited >= Timeout - 2, $sformatf("readout ended %0d cycles after the last word", waited));
    check(failed, "FAILED clear after an abandoned readout");
    check(!word, "word offered after the readout ended");
    check(chain === image && shifts == ChainBits, "abandoned readout changed the image");
    check(rebroadcasts == 0, "abandoned readout asked for a broadcast");
    // A read now returns zero and moves nothing
    read_strobe();
    repeat (40) @(posedge clk);
    #1;
    check(!busy && shifts == ChainBits && chain === image,
          "a read after the readout moved the chain");
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "none";
      abort("no +TEST given");
    end
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    case (test_name)
      "chain_unit_readout": test_readout();
      "chain_unit_load": test_load();
      "chain_unit_abandon": test_abandon();
      "chain_unit_abandon_last": test_abandon_last();
      default: abort("unknown test");
    endcase
    repeat (5) @(posedge clk);
    $display("%0d checks of the test, %0d by the cycle monitors, %0d errors", checks,
             monitor_checks, errors);
    `ABR_VERDICT
  end

endmodule
