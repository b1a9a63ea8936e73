// Chunk framing of the pieces egress keeps, against the egress headers. The
// kept pieces, split at chunk_last, must be the chunks of the headers taken,
// in header order, each with its header's context and byte count. No unit
// drives both sides, so only the top-level builds assert it.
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
    // this cycle's header, and the byte offset of the next piece in the
    // oldest of those chunks
    output logic [ CountW-1:0] chunks_open,
    output logic [OffsetW-1:0] chunk_offset
);

  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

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

  // Headers taken
  eg_hdr_t               hdr_q    [Depth];
  logic    [   PtrW-1:0] wr_ptr_q;
  logic    [   PtrW-1:0] rd_ptr_q;
  logic    [ CountW-1:0] count_q;
  logic    [OffsetW-1:0] offset_q;
  logic                  hdr_fire;

  assign hdr_fire = hdr_valid && hdr_ready;

  // Each kept piece against the chunk it falls in
  logic    [  Lanes-1:0]              after_header;
  logic    [  Lanes-1:0]              own_ctx;
  logic    [  Lanes-1:0]              on_count;
  logic    [ CountW-1:0]              ended;
  logic    [OffsetW-1:0]              offset;
  logic    [  Lanes-1:0][OffsetW-1:0] sum;
  eg_hdr_t [  Lanes-1:0]              head;

  always_comb begin
    ended  = '0;
    offset = offset_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      head[lane] = hdr_q[rd_ptr_q+PtrW'(ended)];
      sum[lane] = offset + OffsetW'(piece[lane].bytes);
      after_header[lane] = !kept[lane] || count_q > ended;
      own_ctx[lane] = !kept[lane] || piece[lane].ctx == head[lane].ctx;
      on_count[lane] = !kept[lane] || (piece[lane].chunk_last ?
          sum[lane] == OffsetW'(head[lane].bytes) : sum[lane] < OffsetW'(head[lane].bytes));
      if (kept[lane]) begin
        if (piece[lane].chunk_last) begin
          ended  = ended + 1'b1;
          offset = '0;
        end else begin
          offset = sum[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      offset_q <= '0;
    end else begin
      if (hdr_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_q + PtrW'(ended);
      count_q  <= count_q + CountW'(hdr_fire) - ended;
      offset_q <= offset;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      hdr_q[wr_ptr_q] <= hdr;
    end
  end

  assign chunks_open  = count_q;
  assign chunk_offset = offset_q;

  // The shadow holds Depth headers, which must cover every header egress
  // can take ahead of its chunk's pieces
  `SJ_CONTRACT(eg_chunk_depth, !hdr_fire || count_q < CountW'(Depth))

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    `SJ_CONTRACT(eg_chunk_after_header, after_header[lane])
    `SJ_CONTRACT(eg_chunk_own_ctx, own_ctx[lane])
    `SJ_CONTRACT(eg_chunk_on_count, on_count[lane])
  end

endmodule
