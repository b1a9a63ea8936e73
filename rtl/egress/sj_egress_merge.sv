// Egress group from the sequencer's pieces and the stealing unit's C_m
module sj_egress_merge
  import sj_pkg::*;
#(
    parameter int Lanes = 1
) (
    input logic       [Lanes-1:0] seq_eg_valid,
    input seq_piece_t [Lanes-1:0] seq_eg_piece,
    input logic                   cts_eg_valid,
    input out_piece_t             cts_eg_piece,

    output logic       [Lanes-1:0] merge_valid,
    output out_piece_t [Lanes-1:0] merge_piece
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

  logic recomb;
  logic front_fail;

  assign recomb = seq_eg_valid[0] && seq_eg_piece[0].recomb;
  assign front_fail = cts_eg_piece.fail || seq_eg_piece[0].fail;

  always_comb begin
    // Held blocks and tails stay in the stealing unit
    for (int lane = 0; lane < Lanes; lane++) begin
      merge_valid[lane] = seq_eg_valid[lane] && !seq_eg_piece[lane].hold
          && !seq_eg_piece[lane].tail;
      merge_piece[lane].data = seq_eg_piece[lane].data;
      merge_piece[lane].bytes = seq_eg_piece[lane].bytes;
      merge_piece[lane].ctx = seq_eg_piece[lane].ctx;
      merge_piece[lane].fail = seq_eg_piece[lane].fail;
      merge_piece[lane].chunk_last = seq_eg_piece[lane].chunk_last && !seq_eg_piece[lane].recomb;
    end

    // C_{m-1} is a whole block, and in the large build C_m rides on the last
    // lane, which the sequencer keeps free in that cycle
    if (recomb) begin
      merge_piece[0].bytes = FullBytes;
      if (Lanes > 1) begin
        merge_valid[Lanes-1] = cts_eg_valid;
        merge_piece[Lanes-1] = cts_eg_piece;
        merge_piece[Lanes-1].fail = front_fail;
        if (front_fail) begin
          merge_piece[Lanes-1].data = '0;
        end
      end
    end

    // In the small build C_m takes the free cycle after C_{m-1}
    if ((Lanes == 1) && cts_eg_valid) begin
      merge_valid[0] = 1'b1;
      merge_piece[0] = cts_eg_piece;
    end
  end

endmodule
