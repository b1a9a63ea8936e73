// Contract of the finished pieces, sj_xts_seq to sj_cts and sj_egress
`include "sj_contract.svh"

module sj_piece_contract
  import sj_pkg::*;
#(
    parameter bit Assume = 1'b0,
    parameter int Lanes = 1,
    parameter int NumCtx = 64,
    parameter bit Decrypt = 1'b0,
    parameter int PlaceW = IoBytesW,
    parameter int PieceCountW = 16,
    localparam int CreditW = $clog2(Lanes + 1),
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int CountW = $clog2(EgressDepth + 1) + 2
) (
    input logic clk,
    input logic rst_n,

    input logic       [  Lanes-1:0] seq_cts_valid,
    input seq_piece_t [  Lanes-1:0] seq_cts_piece,
    input logic       [CreditW-1:0] eg_seq_credit,
    input logic                     cts_seq_credit,

    // One plaintext byte picked by a proof harness, as byte track_offset of
    // piece track_piece of its context. Simulation ties track_valid low,
    // because only a cipher model makes the check exact.
    input logic                   track_valid,
    input logic [       CtxW-1:0] track_ctx,
    input logic [PieceCountW-1:0] track_piece,
    input logic [            3:0] track_offset,
    input logic [            7:0] track_plain,

    // Place in its context's stream of each piece's byte 0, and its number
    // there. A recombined block gets those of its held block.
    output logic [ Lanes-1:0][     PlaceW-1:0] piece_place,
    output logic [ Lanes-1:0][PieceCountW-1:0] piece_index,
    output logic [ Lanes-1:0]                  piece_held,
    output logic [CountW-1:0]                  outstanding
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

  logic [NumCtx-1:0][PlaceW-1:0] place_q;
  logic [NumCtx-1:0][PieceCountW-1:0] count_q;
  logic [NumCtx-1:0] held_q;
  logic due_q;
  logic [CtxW-1:0] due_ctx_q;
  logic [PlaceW-1:0] tail_place_q;
  logic [PieceBytesW-1:0] tail_bytes_q;
  logic [PieceCountW-1:0] tail_index_q;
  logic recomb_q;
  logic [CountW-1:0] outstanding_q;

  logic [Lanes-1:0][IndexW-1:0] index;
  logic [Lanes-1:0] known;
  logic [Lanes-1:0] tail_at;
  logic [Lanes-1:0] plain_seen;
  logic [NumCtx-1:0][PlaceW-1:0] place_d;
  logic [NumCtx-1:0][PieceCountW-1:0] count_d;
  logic [NumCtx-1:0] held_d;
  logic [CountW-1:0] sent;
  logic [CountW-1:0] returned;
  logic tail_now;
  logic [CtxW-1:0] tail_ctx;
  logic [PlaceW-1:0] tail_place;
  logic [PieceBytesW-1:0] tail_bytes;
  logic [PieceCountW-1:0] tail_index;

  // Places and stealing state, lane by lane
  always_comb begin
    place_d = place_q;
    count_d = count_q;
    held_d = held_q;
    tail_now = 1'b0;
    tail_ctx = '0;
    tail_place = '0;
    tail_bytes = '0;
    tail_index = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      index[lane] = IndexW'(seq_cts_piece[lane].ctx);
      known[lane] = seq_cts_valid[lane] && (int'(seq_cts_piece[lane].ctx) < NumCtx);
      piece_held[lane] = held_d[index[lane]];
      piece_place[lane] = place_d[index[lane]];
      piece_index[lane] = count_d[index[lane]];
      if (seq_cts_valid[lane] && seq_cts_piece[lane].recomb) begin
        piece_place[lane] = tail_place_q - PlaceW'(BlockW / 8);
        piece_index[lane] = tail_index_q - 1'b1;
      end
      if (known[lane] && !seq_cts_piece[lane].recomb) begin
        place_d[index[lane]] = place_d[index[lane]] + PlaceW'(seq_cts_piece[lane].bytes);
        count_d[index[lane]] = count_d[index[lane]] + 1'b1;
      end
      if (known[lane] && seq_cts_piece[lane].hold) begin
        held_d[index[lane]] = 1'b1;
      end
      if (known[lane] && seq_cts_piece[lane].tail) begin
        held_d[index[lane]] = 1'b0;
        tail_now = 1'b1;
        tail_ctx = seq_cts_piece[lane].ctx;
        tail_place = piece_place[lane];
        tail_bytes = seq_cts_piece[lane].bytes;
        tail_index = piece_index[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q <= '0;
      count_q <= '0;
      held_q <= '0;
      due_q <= 1'b0;
      due_ctx_q <= '0;
      tail_place_q <= '0;
      tail_bytes_q <= '0;
      tail_index_q <= '0;
      recomb_q <= 1'b0;
    end else begin
      place_q  <= place_d;
      count_q  <= count_d;
      held_q   <= held_d;
      recomb_q <= seq_cts_valid[0] && seq_cts_piece[0].recomb;
      if (tail_now) begin
        due_q <= 1'b1;
        due_ctx_q <= tail_ctx;
        tail_place_q <= tail_place;
        tail_bytes_q <= tail_bytes;
        tail_index_q <= tail_index;
      end else if (seq_cts_valid[0] && seq_cts_piece[0].recomb) begin
        due_q <= 1'b0;
      end
    end
  end

  // Credits. Pieces sent and not yet returned, counting this cycle's pieces
  // but not this cycle's returns.
  always_comb begin
    sent = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      sent = sent + CountW'(seq_cts_valid[lane]);
    end
    returned = CountW'(eg_seq_credit) + CountW'(cts_seq_credit);
  end

  assign outstanding = outstanding_q + sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + sent - returned;
    end
  end

  `SJ_CONTRACT(credit_bound, outstanding <= CountW'(EgressDepth))

  function automatic logic [7:0] byte_at(input logic [BlockW-1:0] data, input logic [3:0] pick);
    byte_at = '0;
    for (int index = 0; index < BlockW / 8; index++) begin
      if (pick == 4'(index)) begin
        byte_at = data[8*index+:8];
      end
    end
  endfunction

  // Unit-level form of no plaintext. Every piece but a tail carries a lane
  // output or zeros, so the picked byte never leaves with its own value. A
  // recombined block holds the tail's first bytes and the rest of the held
  // block.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic picked;
      picked = 1'b0;
      if (seq_cts_piece[lane].recomb) begin
        picked = (PieceBytesW'(track_offset) < tail_bytes_q) ? (track_piece == tail_index_q)
            : (track_piece == piece_index[lane]);
      end else begin
        picked = (track_piece == piece_index[lane])
            && (PieceBytesW'(track_offset) < seq_cts_piece[lane].bytes);
      end
      plain_seen[lane] = track_valid && seq_cts_valid[lane] && picked
          && (seq_cts_piece[lane].ctx == track_ctx) && !seq_cts_piece[lane].tail
          && !seq_cts_piece[lane].fail
          && (byte_at(seq_cts_piece[lane].data, track_offset) == track_plain);
    end
  end

  // Piece by piece
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic valid;
    seq_piece_t piece;

    assign valid = seq_cts_valid[lane];
    assign piece = seq_cts_piece[lane];
    assign tail_at[lane] = valid && piece.tail;

    // A chunk for a context out of range passes as failed pieces under its
    // own number
    `SJ_CONTRACT(
        unknown_ctx_fails,
        !valid || known[lane] || (piece.fail && !(piece.hold || piece.tail || piece.recomb)))
    `SJ_CONTRACT(bytes_in_range, !valid || ((piece.bytes != '0) && (piece.bytes <= FullBytes)))
    `SJ_CONTRACT(one_kind, !valid || ((32'(piece.hold) + 32'(piece.tail) + 32'(piece.recomb)) <= 1))
    `SJ_CONTRACT(hold_full, !valid || !(piece.hold || piece.recomb) || (piece.bytes == FullBytes))
    `SJ_CONTRACT(tail_short, !valid || !piece.tail || (piece.bytes != FullBytes))
    `SJ_CONTRACT(short_fails, !valid || piece.tail || (piece.bytes == FullBytes) || piece.fail)
    `SJ_CONTRACT(fail_is_zero, !valid || !piece.fail || (piece.data == '0))
    `SJ_CONTRACT(hold_not_last, !valid || !(piece.hold || piece.recomb) || !piece.chunk_last)

    // Held block, tail, then recombined block. A chunk of the context that
    // fails its framing can pass between a held block and its tail, as
    // failed pieces.
    `SJ_CONTRACT(hold_once, !known[lane] || !piece.hold || !piece_held[lane])
    `SJ_CONTRACT(tail_after_hold, !known[lane] || !piece.tail || piece_held[lane])
    `SJ_CONTRACT(hold_meets_tail, !known[lane] || piece.tail || piece.recomb || piece.fail || !piece_held[lane])
    `SJ_CONTRACT(recomb_after_tail, !valid || !piece.recomb || (due_q && (piece.ctx == due_ctx_q)))
    `SJ_CONTRACT(nothing_before_recomb, !valid || !due_q || piece.recomb)

    if (!Decrypt) begin : g_write
      `SJ_CONTRACT(no_plaintext, !plain_seen[lane])
    end

    if (lane == 0) begin : g_first
      if (Lanes == 1) begin : g_gap
        `SJ_CONTRACT(recomb_gap, !valid || !recomb_q)
      end
    end else begin : g_other
      `SJ_CONTRACT(lanes_fill, !valid || seq_cts_valid[lane-1])
      `SJ_CONTRACT(one_ctx, !valid || (piece.ctx == seq_cts_piece[0].ctx))
      `SJ_CONTRACT(recomb_alone, !valid || !(seq_cts_valid[0] && seq_cts_piece[0].recomb))
      `SJ_CONTRACT(recomb_lane_zero, !valid || !piece.recomb)
      `SJ_CONTRACT(tail_ends_group, !valid || !tail_at[lane-1])
    end
  end

endmodule
