// Built-in March programs of the microcode store.
module abr_ucode_rom
  import abr_pkg::*;
(
    input  abr_algo_e                  algo_i,
    input  logic      [UcodeAddrW-1:0] addr_i,
    output abr_elem_t                  elem_o
);

  // OPERATION CODES
  localparam abr_uop_t R0 = '{write: 1'b0, pol: 1'b0};
  localparam abr_uop_t R1 = '{write: 1'b0, pol: 1'b1};
  localparam abr_uop_t W0 = '{write: 1'b1, pol: 1'b0};
  localparam abr_uop_t W1 = '{write: 1'b1, pol: 1'b1};
  localparam abr_uop_t Nil = '{write: 1'b0, pol: 1'b0};

  // Operation lists are written as packed arrays, so operation 0 is the rightmost.
  function automatic abr_elem_t element(input abr_dir_e dir, input logic [NumOpsW-1:0] num_ops,
                                        input abr_uop_t [MaxElemOps-1:0] ops, input logic chk,
                                        input logic pause, input logic last);
    element         = '0;
    element.last    = last;
    element.pause   = pause;
    element.chk     = chk;
    element.dir     = dir;
    element.num_ops = num_ops;
    element.ops     = ops;
  endfunction

  // PROGRAM TABLE
  always_comb begin
    elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, R0}, 1'b0, 1'b0, 1'b1);
    unique case (algo_i)
      AlgoMarchCm: begin
        unique case (addr_i)
          4'd0: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, W0}, 1'b0, 1'b0, 1'b0);
          4'd1: elem_o = element(DirUp, 3'd2, {Nil, Nil, Nil, Nil, W1, R0}, 1'b0, 1'b0, 1'b0);
          4'd2: elem_o = element(DirUp, 3'd2, {Nil, Nil, Nil, Nil, W0, R1}, 1'b0, 1'b0, 1'b0);
          4'd3: elem_o = element(DirDown, 3'd2, {Nil, Nil, Nil, Nil, W1, R0}, 1'b0, 1'b0, 1'b0);
          4'd4: elem_o = element(DirDown, 3'd2, {Nil, Nil, Nil, Nil, W0, R1}, 1'b0, 1'b0, 1'b0);
          4'd5: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, R0}, 1'b0, 1'b0, 1'b1);
          default: ;
        endcase
      end
      AlgoMarchSs: begin
        unique case (addr_i)
          4'd0: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, W0}, 1'b0, 1'b0, 1'b0);
          4'd1: elem_o = element(DirUp, 3'd5, {Nil, W1, R0, W0, R0, R0}, 1'b0, 1'b0, 1'b0);
          4'd2: elem_o = element(DirUp, 3'd5, {Nil, W0, R1, W1, R1, R1}, 1'b0, 1'b0, 1'b0);
          4'd3: elem_o = element(DirDown, 3'd5, {Nil, W1, R0, W0, R0, R0}, 1'b0, 1'b0, 1'b0);
          4'd4: elem_o = element(DirDown, 3'd5, {Nil, W0, R1, W1, R1, R1}, 1'b0, 1'b0, 1'b0);
          4'd5: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, R0}, 1'b0, 1'b0, 1'b1);
          default: ;
        endcase
      end
      AlgoChecker: begin
        unique case (addr_i)
          4'd0: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, W0}, 1'b1, 1'b0, 1'b0);
          4'd1: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, R0}, 1'b1, 1'b0, 1'b0);
          4'd2: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, W1}, 1'b1, 1'b0, 1'b0);
          4'd3: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, R1}, 1'b1, 1'b0, 1'b1);
          default: ;
        endcase
      end
      AlgoRetention: begin
        unique case (addr_i)
          4'd0: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, W0}, 1'b0, 1'b0, 1'b0);
          4'd1: elem_o = element(DirEither, 3'd2, {Nil, Nil, Nil, Nil, W1, R0}, 1'b0, 1'b1, 1'b0);
          4'd2: elem_o = element(DirEither, 3'd1, {Nil, Nil, Nil, Nil, Nil, R1}, 1'b0, 1'b1, 1'b1);
          default: ;
        endcase
      end
      default: ;
    endcase
  end

endmodule
