// Repair chain controller: recirculating readout and image load through CHAIN_DATA.
`include "abr_assert.svh"

module abr_repair_chain
  import abr_pkg::*;
#(
    parameter  int unsigned ChainBits     = 1920,
    parameter  int unsigned TimeoutCycles = 4096,
    localparam int unsigned WordW         = abr_reg_pkg::ChainDataDataWidth
) (
    input  logic             clk_i,
    // The assertions sample the reset in disable iff, which Verilator counts as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register block
    input  logic             read_i,
    input  logic             load_i,
    input  logic             data_rd_i,
    input  logic             data_wr_i,
    input  logic [WordW-1:0] wdata_i,
    output logic [WordW-1:0] data_o,
    output logic             busy_o,
    output logic             word_o,
    output logic             loading_o,
    output logic             failed_o,
    // Repair bus and fuse controller
    input  logic             bus_idle_i,
    output logic             lock_o,
    output logic             rebroadcast_o,
    // Chain
    output logic             chain_en_o,
    output logic             chain_si_o,
    input  logic             chain_so_i
);

  localparam int unsigned PosW = $clog2(ChainBits + 1);
  localparam int unsigned TimerW = $clog2(TimeoutCycles);


  abr_chain_state_e              state_q;
  abr_chain_state_e              state_d;
  logic                          load_q;
  logic             [  PosW-1:0] position_q;  // bits shifted in this pass
  logic             [  PosW-1:0] position_d;
  logic             [TimerW-1:0] timer_q;
  logic             [TimerW-1:0] timer_d;
  logic             [ WordW-1:0] data_q;
  logic             [ WordW-1:0] data_d;
  logic                          failed_q;
  logic                          failed_d;
  logic                          word_end;
  logic                          chain_end;

  assign word_end  = position_q[$clog2(WordW)-1:0] == '1;
  assign chain_end = position_q == PosW'(ChainBits - 1);

  // SEQUENCER
  always_comb begin
    state_d    = state_q;
    position_d = position_q;
    timer_d    = '0;
    data_d     = data_q;
    failed_d   = failed_q;

    unique case (state_q)
      ChainIdle: begin
        if (read_i || load_i) begin
          position_d = '0;
          failed_d   = 1'b0;
          state_d    = ChainLock;
        end
      end

      ChainLock: if (bus_idle_i) state_d = load_q ? ChainWait : ChainShift;

      ChainShift: begin
        data_d     = {chain_so_i, data_q[WordW-1:1]};
        position_d = position_q + 1'b1;
        if (word_end) begin
          state_d = (load_q && chain_end) ? ChainIdle : ChainWait;
        end
      end

      ChainWait: begin
        timer_d = timer_q + 1'b1;
        if (load_q && data_wr_i) begin
          data_d  = wdata_i;
          state_d = ChainShift;
        end else if (!load_q && data_rd_i) begin
          state_d = (position_q == PosW'(ChainBits)) ? ChainIdle : ChainShift;
        end else if (timer_q == TimerW'(TimeoutCycles - 1)) begin
          failed_d = 1'b1;
          if (load_q) begin
            position_d = '0;
            state_d    = ChainClear;
          end else begin
            state_d = (position_q == PosW'(ChainBits)) ? ChainIdle : ChainDrain;
          end
        end
      end

      ChainDrain: begin
        position_d = position_q + 1'b1;
        if (chain_end) state_d = ChainIdle;
      end

      ChainClear: begin
        position_d = position_q + 1'b1;
        if (chain_end) state_d = ChainHand;
      end

      default: state_d = ChainIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ChainIdle;
      load_q     <= 1'b0;
      position_q <= '0;
      timer_q    <= '0;
      failed_q   <= 1'b0;
    end else begin
      state_q    <= state_d;
      position_q <= position_d;
      timer_q    <= timer_d;
      failed_q   <= failed_d;
      if (state_q == ChainIdle && (read_i || load_i)) load_q <= load_i;
    end
  end

  // CHAIN_DATA holds no state outside an operation
  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  // OUTPUTS
  assign chain_en_o = state_q == ChainShift || state_q == ChainDrain || state_q == ChainClear;
  always_comb begin
    unique case (state_q)
      ChainClear: chain_si_o = 1'b0;
      ChainShift: chain_si_o = load_q ? data_q[0] : chain_so_i;
      default: chain_si_o = chain_so_i;
    endcase
  end

  assign data_o        = data_q;
  assign busy_o        = state_q != ChainIdle;
  assign word_o        = state_q == ChainWait;
  assign loading_o     = load_q;
  assign failed_o      = failed_q;
  assign lock_o        = busy_o;
  assign rebroadcast_o = state_q == ChainHand;

  // ASSERTIONS
  `ABR_ASSERT(CommandWhenIdle_A, read_i || load_i |-> state_q == ChainIdle && !(read_i && load_i))
  `ABR_ASSERT(PositionInChain_A, position_q <= PosW'(ChainBits))
  `ABR_ASSERT(ReadoutRecirculates_A, chain_en_o && !load_q |-> chain_si_o == chain_so_i)
  `ABR_ASSERT(ShiftOnlyLocked_A, chain_en_o |-> lock_o)

`ifndef ABR_SYNTH
  // Shifts since the command or since the start of the zero fill, counted
  // apart from the sequencer
  logic [PosW:0] shifts_q;
  logic          clear_start;
  logic          pass_end;

  assign clear_start = state_q == ChainWait && state_d == ChainClear;
  assign pass_end    = (busy_o && state_d == ChainIdle) || clear_start || state_q == ChainHand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifts_q <= '0;
    end else if ((state_q == ChainIdle && (read_i || load_i)) || clear_start) begin
      shifts_q <= '0;
    end else if (chain_en_o) begin
      shifts_q <= shifts_q + 1'b1;
    end
  end

  // A pass ends after exactly the chain length, except a load abandoned for its
  // zero fill, which then shifts exactly the chain length of zeros.
  `ABR_ASSERT(ShiftsInChain_A, shifts_q <= (PosW + 1)'(ChainBits))
  `ABR_ASSERT(
      ExactLength_A,
      pass_end && !clear_start |-> shifts_q + (PosW + 1)'(chain_en_o) == (PosW + 1)'(ChainBits))
  `ABR_ASSERT(ZeroFill_A, state_q == ChainClear |-> !chain_si_o)
`endif

  // Bus lock and data handshake
  `ABR_ASSERT(ShiftOnIdleBus_A, chain_en_o |-> bus_idle_i)
  `ABR_ASSERT(LoadWordWhenWaiting_A, data_wr_i |-> word_o && load_q)
  `ABR_ASSERT(RebroadcastPulse_A, rebroadcast_o |=> !rebroadcast_o && !busy_o)

endmodule
