// Idle multiplier for the order proof, whose I/Os all start at block 0
module sj_gf128_mul
  import sj_pkg::*;
#(
    parameter int DigitW = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [BlockW-1:0] a,
    input  logic [BlockW-1:0] b,
    output logic              busy,
    output logic              done,
    output logic [BlockW-1:0] product
);

  // The cut is sound only while no jump runs, so we prove that it never starts
  always_comb begin
    if (rst_n) begin
      jump_unused : assert (!start);
    end
  end

  assign busy    = 1'b0;
  assign done    = 1'b0;
  assign product = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, a, b, DigitW};

endmodule
