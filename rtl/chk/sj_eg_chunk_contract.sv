// Chunk framing of the pieces egress keeps, against the egress headers. The
// kept pieces, split at chunk_last, must be the chunks of the headers taken,
// in header order, each with its header's context and byte count. Pieces of
// a stealing chunk may come before its header, so a piece whose header was
// taken in an earlier cycle is checked on arrival, and the pieces that came
// first are checked when their header is taken. No unit drives both sides,
// so only the top-level builds assert it.
`include "sj_contract.svh"

module sj_eg_chunk_contract
  import sj_pkg::*;
#(
    parameter  bit Assume  = 1'b0,
    parameter  int Lanes   = 1,
    parameter  int Depth   = 2 * EgressHeaderDepth,
    localparam int PtrW    = $clog2(Depth),
    localparam int CountW  = PtrW + 1,
    localparam int OffsetW = ChunkBytesW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic    hdr_valid,
    input logic    hdr_ready,
    input eg_hdr_t hdr,

    input logic       [Lanes-1:0] seq_eg_valid,
    input seq_piece_t [Lanes-1:0] seq_eg_piece,
    input logic                   cts_eg_valid,
    input out_piece_t             cts_eg_piece,

    // Headers taken whose chunk has not had all its pieces, not counting
    // this cycle's header, chunks that had all their pieces before their
    // header was taken, and the byte offset of the next piece in the oldest
    // chunk that has not had all its pieces
    output logic [ CountW-1:0] chunks_open,
    output logic [ CountW-1:0] chunks_early,
    output logic [OffsetW-1:0] chunk_offset
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);
  localparam int NetW = CountW + 2;

  if (Depth != (1 << PtrW)) begin : g_bad_depth
    $error("sj_eg_chunk_contract needs a power-of-two depth");
  end

  // Pieces egress keeps, lane by lane, as the merge places them
  logic       [Lanes-1:0] kept;
  out_piece_t [Lanes-1:0] piece;
  logic                   recomb;

  assign recomb = seq_eg_valid[0] && seq_eg_piece[0].recomb;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      kept[lane] = seq_eg_valid[lane] && !seq_eg_piece[lane].hold && !seq_eg_piece[lane].tail;
      piece[lane].data = '0;
      piece[lane].bytes = seq_eg_piece[lane].recomb ? FullBytes : seq_eg_piece[lane].bytes;
      piece[lane].ctx = seq_eg_piece[lane].ctx;
      piece[lane].fail = seq_eg_piece[lane].fail;
      piece[lane].chunk_last = seq_eg_piece[lane].chunk_last && !seq_eg_piece[lane].recomb;
    end
    if (Lanes == 1) begin
      if (cts_eg_valid) begin
        kept[0]  = 1'b1;
        piece[0] = cts_eg_piece;
      end
    end else if (recomb) begin
      kept[Lanes-1]  = cts_eg_valid;
      piece[Lanes-1] = cts_eg_piece;
    end
  end

  // A chunk that has had all its pieces before its header
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic [OffsetW-1:0] bytes;
  } early_t;

  // Headers and early chunks by chunk number, the next header's number at
  // wr_ptr_q and the chunk of the next piece at rd_ptr_q
  eg_hdr_t               hdr_q         [Depth];
  early_t                early_q       [Depth];
  logic    [   PtrW-1:0] wr_ptr_q;
  logic    [   PtrW-1:0] rd_ptr_q;
  logic    [ CountW-1:0] count_q;
  logic    [ CountW-1:0] early_count_q;
  logic    [OffsetW-1:0] offset_q;
  logic    [   CtxW-1:0] ctx_q;
  logic                  hdr_fire;

  assign hdr_fire = hdr_valid && hdr_ready;

  // Each kept piece against the chunk it falls in
  logic    [  Lanes-1:0]              known;
  logic    [  Lanes-1:0]              own_ctx;
  logic    [  Lanes-1:0]              on_count;
  logic    [  Lanes-1:0]              early_end;
  early_t  [  Lanes-1:0]              early_rec;
  logic    [  Lanes-1:0][   PtrW-1:0] slot;
  logic    [ CountW-1:0]              ended;
  logic    [OffsetW-1:0]              offset;
  logic    [   CtxW-1:0]              ctx;
  logic    [  Lanes-1:0][OffsetW-1:0] sum;
  eg_hdr_t [  Lanes-1:0]              head;

  always_comb begin
    ended  = '0;
    offset = offset_q;
    ctx    = ctx_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      slot[lane] = rd_ptr_q + PtrW'(ended);
      head[lane] = hdr_q[slot[lane]];
      known[lane] = count_q > ended;
      sum[lane] = offset + OffsetW'(piece[lane].bytes);
      own_ctx[lane] = !kept[lane] || (known[lane] ? piece[lane].ctx == head[lane].ctx :
          (offset == '0 || piece[lane].ctx == ctx));
      on_count[lane] = !kept[lane] || !known[lane] || (piece[lane].chunk_last ?
          sum[lane] == OffsetW'(head[lane].bytes) : sum[lane] < OffsetW'(head[lane].bytes));
      early_end[lane] = kept[lane] && piece[lane].chunk_last && !known[lane];
      early_rec[lane] = '{ctx: (offset == '0) ? piece[lane].ctx : ctx, bytes: sum[lane]};
      if (kept[lane]) begin
        if (offset == '0) begin
          ctx = piece[lane].ctx;
        end
        if (piece[lane].chunk_last) begin
          ended  = ended + 1'b1;
          offset = '0;
        end else begin
          offset = sum[lane];
        end
      end
    end
  end

  // A header taken against the pieces of its chunk that came first: a chunk
  // that ended in an earlier cycle or in this one, or the part of it so far
  logic header_ok;

  always_comb begin
    header_ok = 1'b1;
    if (early_count_q != '0) begin
      header_ok = hdr.ctx == early_q[wr_ptr_q].ctx &&
                  OffsetW'(hdr.bytes) == early_q[wr_ptr_q].bytes;
    end else if (ended > count_q) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (early_end[lane] && slot[lane] == wr_ptr_q) begin
          header_ok = hdr.ctx == early_rec[lane].ctx && OffsetW'(hdr.bytes) == early_rec[lane].bytes;
        end
      end
    end else if (ended == count_q && offset != '0) begin
      header_ok = hdr.ctx == ctx && OffsetW'(hdr.bytes) > offset;
    end
  end

  // Headers ahead of their chunk, or chunks ahead of their header
  logic signed [NetW-1:0] net;

  assign net = NetW'(count_q) - NetW'(early_count_q) + NetW'(hdr_fire) - NetW'(ended);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      count_q       <= '0;
      early_count_q <= '0;
      offset_q      <= '0;
      ctx_q         <= '0;
    end else begin
      if (hdr_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q      <= rd_ptr_q + PtrW'(ended);
      count_q       <= (net > 0) ? CountW'(net) : '0;
      early_count_q <= (net < 0) ? CountW'(-net) : '0;
      offset_q      <= offset;
      ctx_q         <= ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      hdr_q[wr_ptr_q] <= hdr;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (early_end[lane]) begin
        early_q[slot[lane]] <= early_rec[lane];
      end
    end
  end

  assign chunks_open  = count_q;
  assign chunks_early = early_count_q;
  assign chunk_offset = offset_q;

  // The shadow holds Depth headers and Depth early chunks, which must cover
  // every header egress can take ahead of its chunk's pieces and every
  // stealing chunk whose pieces come first
  `SJ_CONTRACT(eg_chunk_depth, !hdr_fire || count_q < CountW'(Depth))
  `SJ_CONTRACT(eg_chunk_early_depth, NetW'(early_count_q) + NetW'(ended) < NetW'(Depth))
  `SJ_CONTRACT(eg_chunk_header_matches, !hdr_fire || header_ok)

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    `SJ_CONTRACT(eg_chunk_own_ctx, own_ctx[lane])
    `SJ_CONTRACT(eg_chunk_on_count, on_count[lane])
  end

endmodule
