// Contract of the recombined pieces against the offer they were taken from
`include "sj_contract.svh"

module sj_recomb_issue_contract
  import sj_pkg::*;
#(
    parameter bit Assume = 1'b0,
    parameter int Lanes  = 1
) (
    input logic clk,
    input logic rst_n,

    input logic cts_seq_recomb_valid,
    input logic seq_cts_recomb_ready,
    input logic cts_seq_recomb_fail,

    input logic       [Lanes-1:0] seq_cts_valid,
    input seq_piece_t [Lanes-1:0] seq_cts_piece,

    output logic recomb_taken
);

  logic handshake;
  logic recomb_out;
  logic recomb_fail;
  logic taken_q;
  logic taken_fail_q;

  assign handshake = cts_seq_recomb_valid && seq_cts_recomb_ready;

  always_comb begin
    recomb_out  = 1'b0;
    recomb_fail = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].recomb) begin
        recomb_out  = 1'b1;
        recomb_fail = seq_cts_piece[lane].fail;
      end
    end
  end

  // Offer taken, recombined piece still to leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      taken_fail_q <= 1'b0;
    end else if (handshake) begin
      taken_q <= 1'b1;
      taken_fail_q <= cts_seq_recomb_fail;
    end else if (recomb_out) begin
      taken_q <= 1'b0;
    end
  end

  assign recomb_taken = taken_q;

  `SJ_CONTRACT(recomb_after_handshake, !recomb_out || taken_q)
  `SJ_CONTRACT(one_handshake_per_recomb, !handshake || !taken_q)
  `SJ_CONTRACT(recomb_fail_kept, !recomb_out || recomb_fail || !taken_fail_q)

endmodule
