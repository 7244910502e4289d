// Bitmap dump: failure records of one memory into a FIFO, with engine hold.
`include "abr_assert.svh"

module abr_dump
  import abr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Register block
    input  logic                             start_i,
    input  logic          [      BlockW-1:0] slot_i,
    input  logic                             pop_i,
    output abr_dump_rec_t                    head_o,
    output logic          [  DumpLevelW-1:0] level_o,
    output logic                             busy_o,
    // Scheduler and lane 0
    input  logic                             run_done_i,
    // Only the operation of the command is counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  abr_cmd_t                         cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  abr_fail_rec_t [MemsPerGroup-1:0] rec_i,
    output logic                             hold_o
);

  localparam int unsigned PtrW = $clog2(DumpDepth);
  localparam int unsigned FlightW = $clog2(DumpDepth + RecLat + 2);  // level and reads in flight

  // RECORD OF THE DUMPED MEMORY
  // Row, column select and the test flag come from the aligned command, so
  // they are the same in every slot and only the summary is selected.
  abr_fail_sum_t slot_sum;
  abr_dump_rec_t push_rec;
  logic          push;

  assign slot_sum       = rec_i[slot_i].sum;
  assign push           = busy_o && slot_sum.fail && !rec_i[slot_i].report;

  assign push_rec.test  = rec_i[0].test;
  assign push_rec.multi = slot_sum.multi;
  assign push_rec.col   = rec_i[0].col;
  assign push_rec.row   = rec_i[0].row;
  assign push_rec.hi    = slot_sum.hi;
  assign push_rec.lo    = slot_sum.lo;

  // FIFO
  abr_dump_rec_t [ DumpDepth-1:0] fifo_q;
  logic          [      PtrW-1:0] wr_ptr_q;
  logic          [      PtrW-1:0] rd_ptr_q;
  logic          [DumpLevelW-1:0] level_q;
  logic                           busy_q;
  logic                           pop;

  // A start empties the FIFO, and the register block never pops in that cycle.
  assign pop = pop_i && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
      busy_q   <= 1'b0;
    end else if (start_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
      busy_q   <= 1'b1;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      level_q <= level_q + DumpLevelW'(push) - DumpLevelW'(pop);
      if (run_done_i) busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) fifo_q[wr_ptr_q] <= push_rec;
  end

  // ENGINE HOLD
  // A read issued now has its record at the lane RecLat cycles later. The
  // engine may issue the next operation only while the FIFO has a free word for
  // every read still in flight and for that operation, so nothing is dropped
  // even when no word is read.
  logic [ RecLat-1:0] read_q;  // reads of the last RecLat cycles
  logic               read_now;
  logic [FlightW-1:0] flight;

  assign read_now = cmd_i.valid && cmd_i.op == OpRead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= '0;
    else read_q <= {read_q[RecLat-2:0], read_now};
  end

  always_comb begin
    flight = FlightW'(read_now);
    for (int i = 0; i < RecLat; i++) flight += FlightW'(read_q[i]);
  end

  assign hold_o  = busy_q && (FlightW'(level_q) + flight >= FlightW'(DumpDepth));

  assign head_o  = fifo_q[rd_ptr_q];
  assign level_o = level_q;
  assign busy_o  = busy_q;

  // ASSERTIONS
  `ABR_ASSERT(NoOverflow_A, push |-> level_q < DumpLevelW'(DumpDepth) || pop)
  `ABR_ASSERT(NoUnderflow_A, pop_i |-> level_q != '0)
  `ABR_ASSERT(LevelBounded_A, level_q <= DumpLevelW'(DumpDepth))
  `ABR_ASSERT(RoomForFlight_A, busy_q |-> FlightW'(level_q) + flight <= FlightW'(DumpDepth))
  `ABR_ASSERT(HoldSilent_A, hold_o |=> !cmd_i.valid)
  `ABR_ASSERT(NoStartWhileBusy_A, start_i |-> !busy_q)
  `ABR_ASSERT(
      SameAddress_A,
      busy_q |-> rec_i[slot_i].row == rec_i[0].row && rec_i[slot_i].col == rec_i[0].col && rec_i[slot_i].test == rec_i[0].test)

  // A start empties the FIFO and raises busy in the next cycle
  `ABR_ASSERT(StartEmpties_A, start_i |=> level_q == '0 && busy_q)

endmodule
