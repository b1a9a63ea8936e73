// Egress credits returned to the sequencer
module sj_credit_contract
  import sj_pkg::*;
#(
    parameter  bit Assume  = 1'b0,
    parameter  int Lanes   = 1,
    localparam int CreditW = $clog2(Lanes + 1),
    localparam int OwedW   = $clog2(EgressDepth + 2 * Lanes + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic       [  Lanes-1:0] seq_eg_valid,
    input seq_piece_t [  Lanes-1:0] seq_eg_piece,
    input logic                     cts_eg_valid,
    input logic       [CreditW-1:0] eg_seq_credit,

    output logic [OwedW-1:0] credit_owed
);

  `include "sj_contract.svh"

  logic [Lanes-1:0] kept;
  logic [CreditW:0] taken;
  logic [OwedW-1:0] owed_q;

  // Pieces the egress keeps. Held blocks and tails stay in the stealing
  // unit. C_m takes lane 0 in the small build, and in the large build the
  // last lane beside a recombined block on lane 0, as the merge does.
  always_comb begin
    kept = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      kept[lane] = seq_eg_valid[lane] && !seq_eg_piece[lane].hold && !seq_eg_piece[lane].tail;
    end
    if (Lanes == 1) begin
      kept[0] = kept[0] || cts_eg_valid;
    end else if (seq_eg_valid[0] && seq_eg_piece[0].recomb) begin
      kept[Lanes-1] = cts_eg_valid;
    end
    taken = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      taken = taken + (CreditW + 1)'(kept[lane]);
    end
  end

  // Credits owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(taken) - OwedW'(eg_seq_credit);
    end
  end

  assign credit_owed = owed_q;

  // A credit comes back no earlier than the cycle after its piece arrived
  `SJ_CONTRACT(credit_within_lanes, 32'(eg_seq_credit) <= Lanes)
  `SJ_CONTRACT(credit_after_piece, 32'(eg_seq_credit) <= 32'(owed_q))

endmodule
