// Proof harness of the repair chain controller on a short chain of its own.
module abr_repair_chain_props (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        read_i,
    input logic        load_i,
    input logic        data_rd_i,
    input logic        data_wr_i,
    input logic [31:0] wdata_i,
    input logic        bus_idle_i
);

  localparam int unsigned ChainBits = 64;
  localparam int unsigned TimeoutCycles = 4;
  localparam int unsigned WordW = 32;
  localparam int unsigned CountW = $clog2(ChainBits + 1) + 1;

  logic [WordW-1:0] data;
  logic             busy;
  logic             word;
  logic             loading;
  logic             failed;
  logic             lock;
  logic             rebroadcast;
  logic             chain_en;
  logic             chain_si;
  logic             chain_so;

  abr_repair_chain #(
      .ChainBits    (ChainBits),
      .TimeoutCycles(TimeoutCycles)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (read_i),
      .load_i       (load_i),
      .data_rd_i    (data_rd_i),
      .data_wr_i    (data_wr_i),
      .wdata_i      (wdata_i),
      .data_o       (data),
      .busy_o       (busy),
      .word_o       (word),
      .loading_o    (loading),
      .failed_o     (failed),
      .bus_idle_i   (bus_idle_i),
      .lock_o       (lock),
      .rebroadcast_o(rebroadcast),
      .chain_en_o   (chain_en),
      .chain_si_o   (chain_si),
      .chain_so_i   (chain_so)
  );

  // CHAIN MODEL
  // Image bit k sits at chain_q[ChainBits-1-k], so bit 0 leaves first.
  logic [ChainBits-1:0] chain_q;

  always_ff @(posedge clk_i) begin
    if (chain_en) chain_q <= {chain_q[ChainBits-2:0], chain_si};
  end

  assign chain_so = chain_q[ChainBits-1];

  // The proof starts in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // ENVIRONMENT
  // The register block sends a command only to an idle controller, never
  // both at once.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (read_i || load_i) assume (!busy && !(read_i && load_i));
  end

  // REFERENCE
  // Image at a readout command, image built from the words of a load (word 0
  // ends at the top, bit 0 first), and shifts since the command or since the
  // zero fill began.
  logic [ChainBits-1:0] snap_q;
  logic [ChainBits-1:0] expect_q;
  logic [   CountW-1:0] shifts_q;
  logic                 reading_q;
  logic                 clearing_q;
  logic                 take_word;
  logic                 command;

  logic [WordW-1:0] wdata_reversed;

  always_comb begin
    for (int j = 0; j < WordW; j++) wdata_reversed[WordW-1-j] = wdata_i[j];
  end

  assign command   = read_i || load_i;
  assign take_word = busy && loading && word && data_wr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifts_q   <= '0;
      reading_q  <= 1'b0;
      clearing_q <= 1'b0;
    end else begin
      if (command) begin
        shifts_q   <= '0;
          reading_q  <= read_i;
        clearing_q <= 1'b0;
      end else if (busy && loading && failed && !clearing_q) begin
        shifts_q   <= CountW'(chain_en);
        clearing_q <= 1'b1;
      end else if (chain_en) begin
        shifts_q <= shifts_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (command) snap_q <= chain_q;
    if (take_word) expect_q <= {expect_q[ChainBits-WordW-1:0], wdata_reversed};
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && $past(rst_ni)) begin
      // Never more than the chain length per pass
      assert (shifts_q <= CountW'(ChainBits));

      // A readout only rotates the image, so it ends where it began
      if ($past(busy) && !busy && reading_q) begin
        assert (shifts_q == CountW'(ChainBits));
        assert (chain_q == snap_q);
      end

      // A completed load leaves exactly its words, an abandoned one zeros
      if ($past(busy) && !busy && !reading_q && !failed) begin
        assert (shifts_q == CountW'(ChainBits));
        assert (chain_q == expect_q);
      end
      if (rebroadcast) begin
        assert (clearing_q && shifts_q == CountW'(ChainBits));
        assert (chain_q == '0);
      end

      // Every kind of ending is reachable
      cover ($past(busy) && !busy && reading_q && !failed);
      cover ($past(busy) && !busy && reading_q && failed);
      cover ($past(busy) && !busy && !reading_q && !failed);
      cover (rebroadcast);
    end
  end

endmodule
