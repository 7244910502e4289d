// Behavioural model of the CAM macro for the gate-level test, with a fault hook.
module abr_cam_macro (
  input             clk,
  input             we_in,
  input      [ 5:0] waddr_in,
  input      [47:0] wd_in,
  input             wvalid_in,
  input             re_in,
  input      [ 5:0] raddr_in,
  output reg [48:0] rd_out,
  input             search_in,
  input      [47:0] key_in,
  output reg [63:0] match_out
);

  localparam Entries = 64;
  localparam DataBits = 48;
  localparam ValidBit = 48;

  // FAULT HOOK
  // The testbench sets these: a storage cell stuck at fault_value (bit 48 is
  // the valid cell), the compare cell of a data bit stuck at match (value 1)
  // or mismatch (value 0), or a match line stuck at fault_value.
  localparam FaultNone = 0;
  localparam FaultCell = 1;
  localparam FaultCompare = 2;
  localparam FaultLine = 3;

  integer fault_kind;
  integer fault_entry;
  integer fault_bit;
  reg     fault_value;

  initial fault_kind = FaultNone;

  reg [48:0] mem[0:Entries-1];

  // STORED WORD, stuck cell applied
  function [48:0] stored;
    input integer entry;
    begin
      stored = mem[entry];
      if (fault_kind == FaultCell && fault_entry == entry) stored[fault_bit] = fault_value;
    end
  endfunction

  // MATCH LINES
  // An entry matches when it is valid and every data bit equals the key.
  function [63:0] lines;
    input [47:0] key;
    integer entry;
    reg [48:0] word;
    reg [47:0] differ;
    begin
      for (entry = 0; entry < Entries; entry = entry + 1) begin
        word   = stored(entry);
        differ = word[DataBits-1:0] ^ key;
        if (fault_kind == FaultCompare && fault_entry == entry) differ[fault_bit] = ~fault_value;
        lines[entry] = word[ValidBit] & ~|differ;
        if (fault_kind == FaultLine && fault_entry == entry) lines[entry] = fault_value;
      end
    end
  endfunction

  // A search and a read see the array before the write of their own cycle.
  // An unknown enable or write entry makes what it could reach unknown.
  integer entry;

  always @(posedge clk) begin
    case (search_in)
      1'b0: ;
      1'b1: match_out <= lines(key_in);
      default: match_out <= {Entries{1'bx}};
    endcase

    case (re_in)
      1'b0: ;
      1'b1: rd_out <= stored(raddr_in);
      default: rd_out <= {49{1'bx}};
    endcase

    if (we_in !== 1'b0) begin
      if (we_in === 1'b1 && ^waddr_in !== 1'bx) begin
        mem[waddr_in] <= {wvalid_in, wd_in};
      end else if (^waddr_in !== 1'bx) begin
        mem[waddr_in] <= {49{1'bx}};
      end else begin
        for (entry = 0; entry < Entries; entry = entry + 1) mem[entry] <= {49{1'bx}};
      end
    end
  end

endmodule
