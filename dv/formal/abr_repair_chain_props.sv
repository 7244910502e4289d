// Proof harness of the repair chain controller on a short chain of its own.
module abr_repair_chain_props #(
    parameter int unsigned ChainBits = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        read_i,
    input logic        load_i,
    input logic        data_rd_i,
    input logic        data_wr_i,
    input logic [31:0] wdata_i,
    input logic        bus_idle_i
);

  localparam int unsigned TimeoutCycles = 4;
  localparam int unsigned WordW = 32;
  localparam int unsigned CountW = $clog2(ChainBits + 1) + 1;
  localparam int unsigned PosW = $clog2(ChainBits + 1);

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
  // Image at a readout command, the word a load is shifting in, and shifts
  // since the command or since the zero fill began.
  logic [ChainBits-1:0] snap_q;
  logic [    WordW-1:0] pending_q;
  logic [   CountW-1:0] shifts_q;
  logic                 reading_q;
  logic                 clearing_q;
  logic                 command;
  logic                 take_word;
  logic                 load_shift;

  assign command    = read_i || load_i;
  assign take_word  = busy && loading && word && data_wr_i;
  assign load_shift = chain_en && loading && !failed;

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
    if (take_word) pending_q <= wdata_i;
    else if (load_shift) pending_q <= {chain_so, pending_q[WordW-1:1]};
  end

  function automatic logic [ChainBits-1:0] rotate(input logic [ChainBits-1:0] image,
                                                  input logic [CountW-1:0] amount);
    return (image << amount) | (image >> (CountW'(ChainBits) - amount));
  endfunction

  function automatic logic [ChainBits-1:0] low_bits(input logic [CountW-1:0] amount);
    return (ChainBits)'((65'd1 << amount) - 65'd1);
  endfunction

  // Controller states, in the order of their declaration
  logic lock_state;
  logic shift_state;
  logic drain_state;
  logic clear_state;
  logic hand_state;

  assign lock_state  = u_dut.state_q == 3'd1;
  assign shift_state = u_dut.state_q == 3'd2;
  assign drain_state = u_dut.state_q == 3'd4;
  assign clear_state = u_dut.state_q == 3'd5;
  assign hand_state  = u_dut.state_q == 3'd6;

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni && $past(rst_ni)) begin
      // Never more than the chain length in one pass, and a pass ends after
      // exactly the chain length
      assert (shifts_q <= CountW'(ChainBits));
      if ($past(busy) && !busy && (reading_q || !failed)) assert (shifts_q == CountW'(ChainBits));
      if (rebroadcast) assert (clearing_q && shifts_q == CountW'(ChainBits));

      // A readout only rotates the image, so it ends where it began
      if (busy && reading_q) assert (chain_q == rotate(snap_q, shifts_q));
      if ($past(busy) && !busy && reading_q) assert (chain_q == snap_q);

      // A load shifts in the words written, bit 0 first, and an abandoned
      // load fills the chain with zeros
      if (load_shift) assert (chain_si == pending_q[0]);
      if (busy && clearing_q) assert ((chain_q & low_bits(shifts_q)) == '0);
      if (rebroadcast) assert (chain_q == '0);

      // Inductive strengthening: the controller's count and word agree with
      // the reference
      if (busy && (reading_q || !failed || clearing_q)) begin
        assert (u_dut.position_q == PosW'(shifts_q));
      end
      if (load_shift) assert (u_dut.data_q == pending_q);
      if (busy) assert (loading == !reading_q);
      if (clearing_q) assert (failed && !reading_q);
      if (lock_state) assert (shifts_q == '0 && !failed);
      if (busy && loading && failed) assert (clear_state || hand_state);
      if (busy && loading && failed && !clearing_q) assert (u_dut.position_q == '0 && clear_state);
      if (busy && reading_q && failed) assert (drain_state);
      if (drain_state || clear_state) assert (failed);
      if (hand_state) assert (clearing_q);
      if (shift_state || word) assert (shifts_q < CountW'(ChainBits) || (word && reading_q));
      if (word) assert (shifts_q[4:0] == '0 && (loading || shifts_q != '0));
      assert (u_dut.state_q <= 3'd6);

      // Every kind of ending is reachable
      cover ($past(busy) && !busy && reading_q && !failed);
      cover ($past(busy) && !busy && reading_q && failed);
      cover ($past(busy) && !busy && !reading_q && !failed);
      cover (rebroadcast);
    end
  end

endmodule
