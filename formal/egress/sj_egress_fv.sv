// Formal harness for sj_egress at one lane: every byte of every piece leaves
// once, in order, in its own chunk with that chunk's sideband, and every piece
// taken returns its credit
module sj_egress_fv
  import sj_pkg::*;
#(
    localparam int Lanes      = 1,
    localparam int BeatBytes  = Lanes * BlockW / 8,
    localparam int BlockBytes = BlockW / 8,
    localparam int CreditW    = $clog2(Lanes + 1),
    localparam int OwedW      = $clog2(EgressDepth + Lanes + 1),
    localparam int HdrPtrW    = $clog2(EgressHeaderDepth),
    localparam int HdrCountW  = $clog2(EgressHeaderDepth + 1),
    localparam int SeqW       = 8,
    localparam int TotalW     = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             seq_eg_valid,
    input seq_piece_t       seq_eg_piece,
    input logic             ctx_eg_hdr_valid,
    input eg_hdr_t          ctx_eg_hdr,
    input logic             m_tready,
    input logic             pick,
    input logic       [3:0] pick_byte,
    input logic       [7:0] pick_value
);

  logic [     CreditW-1:0] eg_seq_credit;
  logic                    eg_ctx_hdr_ready;
  logic                    m_tvalid;
  logic [Lanes*BlockW-1:0] m_tdata;
  logic                    m_tlast;
  logic [        CtxW-1:0] m_tuser_ctx;
  logic [ ChunkBytesW-1:0] m_tuser_bytes;
  logic                    m_tuser_error;
  logic                    m_tuser_io_end;
  logic                    eg_ctx_free_valid;
  logic [        CtxW-1:0] eg_ctx_free_ctx;
  logic                    start_q = 1'b1;

  // Reset in the first cycle
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
  end

  sj_egress #(
      .Lanes(Lanes)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_eg_valid     (seq_eg_valid),
      .seq_eg_piece     (seq_eg_piece),
      .eg_seq_credit    (eg_seq_credit),
      .cts_eg_valid     (1'b0),
      .cts_eg_piece     ('0),
      .ctx_eg_hdr_valid (ctx_eg_hdr_valid),
      .eg_ctx_hdr_ready (eg_ctx_hdr_ready),
      .ctx_eg_hdr       (ctx_eg_hdr),
      .m_tvalid         (m_tvalid),
      .m_tready         (m_tready),
      .m_tdata          (m_tdata),
      .m_tlast          (m_tlast),
      .m_tuser_ctx      (m_tuser_ctx),
      .m_tuser_bytes    (m_tuser_bytes),
      .m_tuser_error    (m_tuser_error),
      .m_tuser_io_end   (m_tuser_io_end),
      .eg_ctx_free_valid(eg_ctx_free_valid),
      .eg_ctx_free_ctx  (eg_ctx_free_ctx)
  );

  // Headers sent and not yet completed by pieces, as the planner keeps them
  eg_hdr_t                 hdr_mem_q   [EgressHeaderDepth];
  logic    [  HdrPtrW-1:0] hdr_wr_q;
  logic    [  HdrPtrW-1:0] hdr_rd_q;
  logic    [HdrCountW-1:0] hdr_count_q;
  eg_hdr_t                 hdr_head;
  logic                    hdr_push;
  logic                    piece_in;
  logic                    chunk_in;
  logic    [   TotalW-1:0] in_offset_q;
  logic    [   TotalW-1:0] in_sum;
  logic    [     SeqW-1:0] in_chunk_q;
  logic    [    OwedW-1:0] owed_q;

  assign hdr_push = ctx_eg_hdr_valid && eg_ctx_hdr_ready;
  assign hdr_head = hdr_mem_q[hdr_rd_q];
  assign piece_in = seq_eg_valid;
  assign chunk_in = piece_in && seq_eg_piece.chunk_last;
  assign in_sum   = in_offset_q + TotalW'(seq_eg_piece.bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_q    <= '0;
      hdr_rd_q    <= '0;
      hdr_count_q <= '0;
      in_offset_q <= '0;
      in_chunk_q  <= '0;
      owed_q      <= '0;
    end else begin
      if (hdr_push) begin
        hdr_wr_q <= hdr_wr_q + 1'b1;
      end
      if (chunk_in) begin
        hdr_rd_q <= hdr_rd_q + 1'b1;
      end
      hdr_count_q <= hdr_count_q + HdrCountW'(hdr_push) - HdrCountW'(chunk_in);
      if (piece_in) begin
        in_offset_q <= chunk_in ? '0 : in_sum;
      end
      if (chunk_in) begin
        in_chunk_q <= in_chunk_q + 1'b1;
      end
      owed_q <= owed_q + OwedW'(piece_in) - OwedW'(eg_seq_credit);
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_push) begin
      hdr_mem_q[hdr_wr_q] <= ctx_eg_hdr;
    end
  end

  // Planner and sequencer side of the contract
  always_comb begin
    if (rst_n) begin
      assume (!ctx_eg_hdr_valid || ctx_eg_hdr.bytes != '0);
      assume (!piece_in || hdr_count_q != '0);
      assume (!piece_in || (seq_eg_piece.bytes != '0 && seq_eg_piece.bytes <= PieceBytesW'(BlockBytes)));
      assume (!piece_in || seq_eg_piece.ctx == hdr_head.ctx);
      assume (!piece_in || !(seq_eg_piece.hold || seq_eg_piece.tail || seq_eg_piece.recomb));
      assume (!piece_in || !seq_eg_piece.chunk_last || in_sum == TotalW'(hdr_head.bytes));
      assume (!piece_in || seq_eg_piece.chunk_last || in_sum < TotalW'(hdr_head.bytes));
      assume (32'(owed_q) + 32'(piece_in) <= EgressDepth);
    end
  end

  // Output position: chunk number and byte offset of the beat
  logic              beat_out;
  logic [  SeqW-1:0] out_chunk_q;
  logic [TotalW-1:0] out_offset_q;
  logic [TotalW-1:0] beat_bytes;
  logic [TotalW-1:0] in_total_q;
  logic [TotalW-1:0] out_total_q;

  assign beat_out = m_tvalid && m_tready;
  assign beat_bytes = (TotalW'(m_tuser_bytes) - out_offset_q > TotalW'(BeatBytes)) ?
      TotalW'(BeatBytes) : TotalW'(m_tuser_bytes) - out_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_chunk_q  <= '0;
      out_offset_q <= '0;
      in_total_q   <= '0;
      out_total_q  <= '0;
    end else begin
      if (beat_out) begin
        out_chunk_q  <= m_tlast ? out_chunk_q + 1'b1 : out_chunk_q;
        out_offset_q <= m_tlast ? '0 : out_offset_q + TotalW'(BeatBytes);
        out_total_q  <= out_total_q + beat_bytes;
      end
      if (piece_in) begin
        in_total_q <= in_total_q + TotalW'(seq_eg_piece.bytes);
      end
    end
  end

  // Tracked byte
  logic                 pick_now;
  logic                 tracking_q;
  logic                 chunk_known_q;
  logic    [  SeqW-1:0] track_chunk_q;
  logic    [TotalW-1:0] track_offset_q;
  logic    [       7:0] track_value_q;
  logic                 track_fail_q;
  eg_hdr_t              track_hdr_q;
  logic    [TotalW-1:0] beat_index;
  logic    [       7:0] beat_byte;
  logic                 in_track_chunk;
  logic                 track_in_beat;

  assign pick_now = pick && piece_in && !tracking_q && !chunk_known_q && rst_n
      && (PieceBytesW'(pick_byte) < seq_eg_piece.bytes);
  assign in_track_chunk = chunk_known_q && beat_out && (out_chunk_q == track_chunk_q);
  assign beat_index = track_offset_q - out_offset_q;
  assign beat_byte = m_tdata[8*beat_index[3:0]+:8];
  assign track_in_beat = tracking_q && in_track_chunk && (track_offset_q >= out_offset_q)
      && (beat_index < TotalW'(BeatBytes));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      chunk_known_q <= 1'b0;
    end else begin
      if (pick_now) begin
        tracking_q    <= 1'b1;
        chunk_known_q <= 1'b1;
      end else begin
        if (track_in_beat) begin
          tracking_q <= 1'b0;
        end
        if (in_track_chunk && m_tlast) begin
          chunk_known_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_now) begin
      track_chunk_q  <= in_chunk_q;
      track_offset_q <= in_offset_q + TotalW'(pick_byte);
      track_value_q  <= seq_eg_piece.fail ? 8'h00 : pick_value;
      track_fail_q   <= seq_eg_piece.fail;
      track_hdr_q    <= hdr_head;
    end
  end

  // Egress never looks at piece data, so one nonzero byte among zeros stands
  // for any data. This keeps the byte shifters small for the solver.
  always_comb begin
    if (rst_n) begin
      assume (pick_value != '0);
      assume (!piece_in || seq_eg_piece.data == (pick_now ? BlockW'(pick_value) << {pick_byte, 3'b000} : '0));
    end
  end

  // Output handshake held while stalled
  logic                               stalled_q;
  logic [BlockW+ChunkBytesW+CtxW+2:0] word_q;
  logic [BlockW+ChunkBytesW+CtxW+2:0] word;

  assign word = {m_tdata, m_tlast, m_tuser_ctx, m_tuser_bytes, m_tuser_error, m_tuser_io_end};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= m_tvalid && !m_tready;
    end
  end

  always_ff @(posedge clk) begin
    word_q <= word;
  end

  // Zeros past the chunk end in its last beat
  logic [BeatBytes-1:0] tail_keep;
  logic [Lanes*BlockW-1:0] tail_mask;

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      tail_keep[i] = TotalW'(i) < beat_bytes;
      tail_mask[8*i+:8] = {8{tail_keep[i]}};
    end
  end

  always_comb begin
    if (rst_n) begin
      // Data and order
      byte_in_place : assert (!track_in_beat || beat_byte == track_value_q);
      failed_byte_flagged : assert (!track_in_beat || !track_fail_q || m_tuser_error);
      byte_not_skipped : assert (!(tracking_q && in_track_chunk && track_offset_q < out_offset_q));
      byte_not_lost : assert (!tracking_q || !in_track_chunk || !m_tlast || track_in_beat);
      no_beat_before_pieces : assert (out_total_q <= in_total_q);

      // Chunk framing and sideband
      last_on_count :
      assert (!in_track_chunk || m_tlast == (out_offset_q + TotalW'(BeatBytes) >= TotalW'(track_hdr_q.bytes)));
      own_ctx : assert (!in_track_chunk || m_tuser_ctx == track_hdr_q.ctx);
      own_bytes : assert (!in_track_chunk || m_tuser_bytes == track_hdr_q.bytes);
      own_io_end : assert (!in_track_chunk || m_tuser_io_end == track_hdr_q.io_end);
      tail_zero : assert (!(m_tvalid && m_tlast) || (m_tdata & ~tail_mask) == '0);
      held_while_stalled : assert (!stalled_q || (m_tvalid && word == word_q));

      // Credits
      credit_after_piece : assert (32'(eg_seq_credit) <= 32'(owed_q));
      credits_back_when_drained : assert (out_total_q != in_total_q || owed_q == '0);
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      tracked_byte_out : cover (track_in_beat && m_tlast && out_offset_q != '0);
      tracked_failed_out : cover (track_in_beat && track_fail_q && out_chunk_q != '0);
      stalled_beat : cover (stalled_q && track_in_beat);
    end
  end

endmodule
