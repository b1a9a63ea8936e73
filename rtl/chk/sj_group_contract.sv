// Piece group contract, repacker to sequencer
`include "sj_contract.svh"

module sj_group_contract
  import sj_pkg::*;
#(
    parameter  bit Assume = 1'b0,
    parameter  int Lanes  = 1,
    parameter  int NumCtx = 64,
    parameter  int PlaceW = 16,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic               ing_seq_valid,
    input logic               seq_ing_ready,
    input group_t             ing_seq_group,
    input logic   [Lanes-1:0] ing_seq_lane_valid,
    input piece_t [Lanes-1:0] ing_seq_piece,

    // Place of each lane's first byte in its context's stream, or in the
    // context's stream of idle chunks for an idle group
    output logic [Lanes-1:0][PlaceW-1:0] piece_place,
    output logic                         group_tracked
);

  logic              take;
  logic [IndexW-1:0] ctx;

  assign take = ing_seq_valid && seq_ing_ready;
  assign ctx = IndexW'(ing_seq_group.ctx);
  assign group_tracked = 32'(ing_seq_group.ctx) < NumCtx;

  // Stalled group
  logic               stalled_q;
  group_t             stalled_group_q;
  logic   [Lanes-1:0] stalled_lane_valid_q;
  piece_t [Lanes-1:0] stalled_piece_q;
  logic               held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= ing_seq_valid && !seq_ing_ready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_group_q      <= ing_seq_group;
    stalled_lane_valid_q <= ing_seq_lane_valid;
    stalled_piece_q      <= ing_seq_piece;
  end

  assign held = ing_seq_valid && ing_seq_group == stalled_group_q
      && ing_seq_lane_valid == stalled_lane_valid_q && ing_seq_piece == stalled_piece_q;

  // Per-context stream place and open held block
  logic [NumCtx-1:0][PlaceW-1:0] place_q;
  logic [NumCtx-1:0][PlaceW-1:0] idle_place_q;
  logic [PlaceW-1:0]             group_place;
  logic [NumCtx-1:0]             hold_open_q;
  logic [PlaceW-1:0]             group_bytes;
  logic                          hold_open;
  logic                          hold_open_end;
  logic                          lanes_ok;
  logic                          pieces_ok;
  logic                          pairs_ok;

  always_comb begin
    group_bytes = '0;
    lanes_ok = ing_seq_lane_valid[0];
    pieces_ok = 1'b1;
    pairs_ok = 1'b1;
    group_place = ing_seq_group.idle ? idle_place_q[ctx] : place_q[ctx];
    hold_open = group_tracked && hold_open_q[ctx];
    for (int i = 0; i < Lanes; i++) begin
      piece_place[i] = group_place + group_bytes;
      if (ing_seq_lane_valid[i]) begin
        group_bytes = group_bytes + PlaceW'(ing_seq_piece[i].bytes);
        if (ing_seq_piece[i].bytes == '0 || ing_seq_piece[i].bytes > PieceBytesW'(16)
            || (ing_seq_piece[i].hold && ing_seq_piece[i].bytes != PieceBytesW'(16))
            || (ing_seq_piece[i].tail && ing_seq_piece[i].bytes == PieceBytesW'(16))
            || (ing_seq_piece[i].hold && ing_seq_piece[i].tail)) begin
          pieces_ok = 1'b0;
        end
        if (ing_seq_piece[i].bytes != PieceBytesW'(16) && i + 1 < Lanes
            && ing_seq_lane_valid[(i+1)%Lanes]) begin
          pieces_ok = 1'b0;
        end
        if (group_tracked && !ing_seq_group.idle && (hold_open != ing_seq_piece[i].tail)) begin
          pairs_ok = 1'b0;
        end
        hold_open = ing_seq_piece[i].hold;
      end
      if (i > 0 && ing_seq_lane_valid[i] && !ing_seq_lane_valid[(i+Lanes-1)%Lanes]) begin
        lanes_ok = 1'b0;
      end
    end
    hold_open_end = hold_open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q      <= '0;
      idle_place_q <= '0;
      hold_open_q  <= '0;
    end else if (take && group_tracked) begin
      if (ing_seq_group.idle) begin
        idle_place_q[ctx] <= idle_place_q[ctx] + group_bytes;
      end else begin
        place_q[ctx]     <= place_q[ctx] + group_bytes;
        hold_open_q[ctx] <= hold_open_end;
      end
    end
  end

  // Chunk framing: groups of one chunk are contiguous, one context, with at
  // most one out_last, followed only by a held block
  logic            in_chunk_q;
  logic [CtxW-1:0] chunk_ctx_q;
  logic            out_seen_q;
  logic            out_seen;
  logic            out_seen_end;
  logic            chunk_ok;
  logic            out_ok;

  always_comb begin
    chunk_ok = ing_seq_group.chunk_first == !in_chunk_q
        && (ing_seq_group.chunk_first || ing_seq_group.ctx == chunk_ctx_q);
    out_ok = 1'b1;
    out_seen = in_chunk_q && out_seen_q;
    for (int i = 0; i < Lanes; i++) begin
      if (ing_seq_lane_valid[i]) begin
        if ((out_seen && !ing_seq_piece[i].hold)
            || (ing_seq_piece[i].out_last && (out_seen || ing_seq_piece[i].hold))) begin
          out_ok = 1'b0;
        end
        out_seen = out_seen || ing_seq_piece[i].out_last;
      end
    end
    out_seen_end = out_seen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chunk_q  <= 1'b0;
      chunk_ctx_q <= '0;
      out_seen_q  <= 1'b0;
    end else if (take) begin
      in_chunk_q  <= !ing_seq_group.chunk_last;
      chunk_ctx_q <= ing_seq_group.ctx;
      out_seen_q  <= out_seen_end;
    end
  end

  // Idle groups
  logic idle_ok;

  always_comb begin
    idle_ok = 1'b1;
    for (int i = 0; i < Lanes; i++) begin
      if (ing_seq_group.idle && ing_seq_lane_valid[i]
          && (ing_seq_piece[i].hold || ing_seq_piece[i].tail)) begin
        idle_ok = 1'b0;
      end
    end
  end

  // Properties
  `SJ_CONTRACT(group_held_while_stalled, !stalled_q || held)
  `SJ_CONTRACT(group_ctx_in_range, !ing_seq_valid || group_tracked || ing_seq_group.idle)
  `SJ_CONTRACT(group_lanes_from_zero, !ing_seq_valid || lanes_ok)
  `SJ_CONTRACT(group_piece_sizes, !ing_seq_valid || pieces_ok)
  `SJ_CONTRACT(group_hold_meets_tail, !ing_seq_valid || pairs_ok)
  `SJ_CONTRACT(group_chunk_framing, !ing_seq_valid || chunk_ok)
  `SJ_CONTRACT(group_out_last_once, !ing_seq_valid || out_ok)
  `SJ_CONTRACT(group_idle_no_pair, !ing_seq_valid || idle_ok)

endmodule
