// FUSE MACRO MODEL
// A word read is answered in the next cycle only, and every other cycle
// drives a random word so that a late sample is caught. A program strobe must last
// FUSE_PULSE cycles with address and data stable, and it blows its bits when
// it falls. A strobe cut by a core reset blows the first fuse_cut_share
// sixteenths of its set bits, counted from bit 0. Bits in fuse_weak never blow.
localparam int unsigned FusePulseReset = 2000;

logic [31:0] fuse_mem[FuseWords];
logic [31:0] fuse_weak[FuseWords];
int unsigned fuse_pulse_cycles = FusePulseReset;  // FUSE_PULSE as programmed
int unsigned fuse_pulse_len = 0;
logic [6:0] fuse_prog_addr;
logic [31:0] fuse_prog_data;
int unsigned fuse_pulses = 0;  // strobes ended, cut ones included
int unsigned fuse_read_count = 0;
longint unsigned fuse_last_read = 0;  // cycle of the last read strobe
bit fuse_prog_allowed = 1'b0;  // a program command is in progress
int unsigned fuse_cut_share = 8;
int fuse_log_addr[$];  // address of every strobe

// Reset cut: when fuse_cut_pulse is not zero, the core reset is asserted half
// way through that strobe, counted from fuse_cut_base
int unsigned fuse_cut_pulse = 0;
int unsigned fuse_cut_base = 0;
bit fuse_cut_fire = 1'b0;
bit fuse_cut_done = 1'b0;
int fuse_cut_addr = -1;
bit fuse_cutting = 1'b0;

initial begin
  for (int w = 0; w < FuseWords; w++) begin
    fuse_mem[w]  = '0;
    fuse_weak[w] = '0;
  end
end

function automatic logic [31:0] fuse_partial(input logic [31:0] data);
  int unsigned set_bits, keep, seen;
  logic [31:0] kept;
  set_bits = $countones(data);
  keep     = set_bits * fuse_cut_share / 16;
  kept     = '0;
  seen     = 0;
  for (int b = 0; b < 32; b++) begin
    if (data[b] && seen < keep) begin
      kept[b] = 1'b1;
      seen++;
    end
  end
  return kept;
endfunction

// Outputs from the random initial state are ignored before the first edge
// has applied the reset.
always @(posedge clk) begin
  // Read port
  if (fuse_rd === 1'b1 && cycle != 0) begin
    if (!rst_n) tb_error($sformatf("fuse read of word %0d while the core is in reset", fuse_addr));
    if (fuse_prog === 1'b1) tb_error("fuse read and program strobe in the same cycle");
    fuse_rdata      <= fuse_mem[fuse_addr];
    fuse_read_count <= fuse_read_count + 1;
    fuse_last_read = cycle;
  end else begin
    fuse_rdata <= $urandom;
  end

  // Program port
  if (fuse_prog === 1'b1 && cycle != 0) begin
    if (!rst_n) tb_error("fuse program strobe while the core is in reset");
    if (fuse_pulse_len == 0) begin
      fuse_prog_addr = fuse_addr;
      fuse_prog_data = fuse_wdata;
      if (!fuse_prog_allowed)
        tb_error($sformatf("fuse program strobe at word %0d with no program command", fuse_addr));
      if (fuse_mem[fuse_addr] != '0)
        tb_error($sformatf(
                 "fuse word %0d programmed again (holds 0x%08h)", fuse_addr, fuse_mem[fuse_addr]));
    end else if (fuse_addr != fuse_prog_addr || fuse_wdata != fuse_prog_data) begin
      tb_error($sformatf(
               "fuse address or data moved during the strobe of word %0d (0x%08h to %0d 0x%08h)",
               fuse_prog_addr,
               fuse_prog_data,
               fuse_addr,
               fuse_wdata
               ));
    end
    fuse_pulse_len++;
    if (fuse_cut_pulse != 0 && !fuse_cut_done && fuse_pulses + 1 - fuse_cut_base == fuse_cut_pulse &&
        fuse_pulse_len == (fuse_pulse_cycles + 1) / 2) begin
      fuse_cut_done = 1'b1;
      fuse_cut_addr = int'(fuse_prog_addr);
      fuse_cut_fire = 1'b1;
    end
  end else if (fuse_pulse_len != 0) begin
    logic [31:0] blown;
    if (!rst_n || fuse_cutting) begin
      blown = fuse_partial(fuse_prog_data);
      tb_info($sformatf(
              "fuse strobe of word %0d cut after %0d cycles, 0x%08h of 0x%08h blown",
              fuse_prog_addr,
              fuse_pulse_len,
              blown & ~fuse_weak[fuse_prog_addr],
              fuse_prog_data
              ));
    end else if (fuse_pulse_len < fuse_pulse_cycles) begin
      tb_error($sformatf(
               "fuse strobe of word %0d lasted %0d cycles, FUSE_PULSE is %0d",
               fuse_prog_addr,
               fuse_pulse_len,
               fuse_pulse_cycles
               ));
      blown = '0;
    end else begin
      if (fuse_pulse_len != fuse_pulse_cycles)
        tb_error($sformatf(
                 "fuse strobe of word %0d lasted %0d cycles, FUSE_PULSE is %0d",
                 fuse_prog_addr,
                 fuse_pulse_len,
                 fuse_pulse_cycles
                 ));
      blown = fuse_prog_data;
    end
    fuse_mem[fuse_prog_addr] = fuse_mem[fuse_prog_addr] | (blown & ~fuse_weak[fuse_prog_addr]);
    fuse_log_addr.push_back(int'(fuse_prog_addr));
    fuse_pulses++;
    fuse_pulse_len = 0;
  end

  // FUSE_PULSE returns to its reset value with the core
  if (!rst_n) fuse_pulse_cycles = FusePulseReset;
end

// Reset cut
initial begin
  forever begin
    wait (fuse_cut_fire);
    fuse_cutting = 1'b1;
    #0.6;
    rst_n = 1'b0;
    tb_info($sformatf("core reset cut into the strobe of fuse word %0d", fuse_cut_addr));
    repeat (8) @(posedge clk);
    @(negedge clk);
    #0.3;
    rst_n         = 1'b1;
    fuse_cut_fire = 1'b0;
    fuse_cutting  = 1'b0;
  end
end

// Power-up measurement: rising edges from the release of rst_ni to the edge
// that raises repair_loaded_o
longint unsigned fuse_release_cycle = 0;
longint unsigned fuse_loaded_cycle = 0;
logic            fuse_loaded_q = 1'b0;

always @(posedge rst_n) fuse_release_cycle = cycle;

always @(negedge clk) begin
  if (repair_loaded === 1'b1 && !fuse_loaded_q) fuse_loaded_cycle = cycle;
  fuse_loaded_q <= (repair_loaded === 1'b1);
end
