// Formal harness for sj_egress
module sj_egress_fv
  import sj_pkg::*;
#(
    parameter  int Mode         = 0,
    parameter  int Pick         = 0,
    parameter  int Lanes        = 1,
    localparam int NumCtx       = 4,
    localparam int BeatBytes    = Lanes * BlockW / 8,
    localparam int BlockBytes   = BlockW / 8,
    localparam int CreditW      = $clog2(Lanes + 1),
    localparam int OwedW        = $clog2(EgressDepth + 2 * Lanes + 1),
    localparam int HdrSlots     = 16,
    localparam int HdrPtrW      = $clog2(HdrSlots),
    localparam int SeqW         = 8,
    localparam int TotalW       = 16,
    localparam int MaxHeldBytes = (EgressDepth + 4 * Lanes) * BlockBytes,
    localparam int LaneW        = (Lanes > 1) ? $clog2(Lanes) : 1,
    localparam int BeatIndexW   = $clog2(BeatBytes)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic       [ Lanes-1:0] seq_eg_valid,
    input seq_piece_t [ Lanes-1:0] seq_eg_piece,
    input logic                    cts_eg_valid,
    input out_piece_t              cts_eg_piece,
    input logic                    ctx_eg_hdr_valid,
    input eg_hdr_t                 ctx_eg_hdr,
    input logic                    cts_seq_credit,
    input logic                    cts_seq_recomb_valid,
    input logic                    seq_cts_recomb_ready,
    input logic       [BlockW-1:0] cts_seq_recomb_block,
    input logic                    cts_seq_recomb_fail,
    input logic                    m_tready,
    input logic                    pick,
    input logic       [ LaneW-1:0] pick_lane,
    input logic       [       3:0] pick_byte,
    input logic       [       7:0] pick_value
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

  // Runs from reset in modes 0 and 1. The step modes start anywhere and
  // stay out of reset, because a reset state is the base run's first state.
  always_comb begin
    if (start_q && Mode <= 1) begin
      assume (!rst_n);
    end
    if (Mode >= 2) begin
      assume (rst_n);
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
      .cts_eg_valid     (cts_eg_valid),
      .cts_eg_piece     (cts_eg_piece),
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

  // Credits, asserted through the contract
  logic [OwedW-1:0] owed;

  sj_credit_contract #(
      .Lanes(Lanes)
  ) u_credit_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_eg_valid (seq_eg_valid),
      .seq_eg_piece (seq_eg_piece),
      .cts_eg_valid (cts_eg_valid),
      .eg_seq_credit(eg_seq_credit),
      .credit_owed  (owed)
  );

  // Neighbours' contracts, assumed. The stealing unit's recombined block and
  // held-block credit are free inputs here, constrained only by its contract,
  // because the sequencer's credit bound counts that credit.
  logic cm_waiting;

  sj_piece_contract #(
      .Assume     (1'b1),
      .Lanes      (Lanes),
      .NumCtx     (NumCtx),
      .PlaceW     (4),
      .PieceCountW(4)
  ) u_piece_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_cts_valid (seq_eg_valid),
      .seq_cts_piece (seq_eg_piece),
      .eg_seq_credit (eg_seq_credit),
      .cts_seq_credit(cts_seq_credit),
      .track_valid   (1'b0),
      .track_ctx     ('0),
      .track_piece   ('0),
      .track_offset  ('0),
      .track_plain   ('0),
      .piece_place   (),
      .piece_index   (),
      .piece_held    (),
      .outstanding   ()
  );

  sj_recomb_contract #(
      .Assume(1'b1),
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_recomb_contract (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_cts_valid       (seq_eg_valid),
      .seq_cts_piece       (seq_eg_piece),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .cts_seq_credit      (cts_seq_credit),
      .recomb_waiting      ()
  );

  sj_cm_contract #(
      .Assume(1'b1),
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_cm_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_cts_valid(seq_eg_valid),
      .seq_cts_piece(seq_eg_piece),
      .cts_eg_valid (cts_eg_valid),
      .cts_eg_piece (cts_eg_piece),
      .cm_waiting   (cm_waiting)
  );

  // The planner's chunk inputs are not seen here, so only the port rules of
  // the header contract apply
  sj_eg_hdr_contract #(
      .Assume(1'b1),
      .Chunks(1'b0)
  ) u_eg_hdr_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_valid     (ctx_eg_hdr_valid),
      .hdr_ready     (eg_ctx_hdr_ready),
      .hdr           (ctx_eg_hdr),
      .chunk_begin   (1'b0),
      .chunk_done    (1'b0),
      .chunk_ctx     ('0),
      .chunk_eg_bytes('0),
      .chunk_io_end  (1'b0),
      .chunk_hdr_late(1'b0),
      .chunks_open   ('0)
  );

  // Pieces egress keeps. A recombined block C_{m-1} is a whole block that
  // never ends its chunk, and C_m is a piece on its own. At one lane C_m comes
  // in the free cycle after C_{m-1}, and at several it rides on the last lane
  // beside C_{m-1}, failed with it.
  logic       [Lanes-1:0] kept;
  out_piece_t [Lanes-1:0] kept_piece;
  logic       [Lanes-1:0] kept_cm;
  logic                   recomb_in;

  assign recomb_in = seq_eg_valid[0] && seq_eg_piece[0].recomb;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      kept[lane] = seq_eg_valid[lane] && !seq_eg_piece[lane].hold && !seq_eg_piece[lane].tail;
      kept_cm[lane] = 1'b0;
      kept_piece[lane].data = seq_eg_piece[lane].data;
      kept_piece[lane].bytes = seq_eg_piece[lane].recomb ? PieceBytesW'(BlockBytes)
          : seq_eg_piece[lane].bytes;
      kept_piece[lane].ctx = seq_eg_piece[lane].ctx;
      kept_piece[lane].fail = seq_eg_piece[lane].fail;
      kept_piece[lane].chunk_last = seq_eg_piece[lane].chunk_last && !seq_eg_piece[lane].recomb;
    end
    if (Lanes == 1) begin
      if (cts_eg_valid) begin
        kept[0] = 1'b1;
        kept_cm[0] = 1'b1;
        kept_piece[0] = cts_eg_piece;
      end
    end else if (recomb_in) begin
      kept[Lanes-1] = cts_eg_valid;
      kept_cm[Lanes-1] = cts_eg_valid;
      kept_piece[Lanes-1] = cts_eg_piece;
      if (seq_eg_piece[0].fail) begin
        kept_piece[Lanes-1].fail = 1'b1;
        kept_piece[Lanes-1].data = '0;
      end
    end
  end

  // The one-lane helpers take the pieces under these names
  logic       piece_in;
  logic       cm_in;
  out_piece_t piece;

  assign piece_in = kept[0];
  assign cm_in = kept_cm[0];
  assign piece = kept_piece[0];

  // Headers by chunk number, from the chunk contract's shadow, whose slots
  // keep their header after its chunk is in. A slot is reused only after
  // HdrSlots newer headers, which the helpers show no live chunk can be. The
  // pieces of a stealing chunk may come before its header, and the contract
  // keeps the byte count of such a chunk once it has had all its pieces.
  eg_hdr_t              hdr_mem_q   [HdrSlots];
  logic    [  SeqW-1:0] hdr_wr_q;
  logic    [  SeqW-1:0] hdr_count;
  eg_hdr_t              hdr_head;
  logic                 hdr_push;
  logic                 chunk_in;
  logic    [TotalW-1:0] in_offset_q;
  logic    [TotalW-1:0] in_sum;
  logic    [  SeqW-1:0] in_chunk_q;

  logic    [ Lanes:0][  SeqW-1:0] lane_chunk;
  logic    [ Lanes:0][TotalW-1:0] lane_offset;
  logic    [TotalW-1:0]           in_bytes;

  assign hdr_push  = ctx_eg_hdr_valid && eg_ctx_hdr_ready;
  assign hdr_count = hdr_wr_q - in_chunk_q;
  assign hdr_head  = hdr_mem_q[in_chunk_q[HdrPtrW-1:0]];
  assign chunk_in  = piece_in && piece.chunk_last;
  assign in_sum    = in_offset_q + TotalW'(piece.bytes);

  // Chunk number and offset of each lane's piece
  always_comb begin
    lane_chunk[0] = in_chunk_q;
    lane_offset[0] = in_offset_q;
    in_bytes = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_chunk[lane+1] = lane_chunk[lane];
      lane_offset[lane+1] = lane_offset[lane];
      if (kept[lane]) begin
        lane_chunk[lane+1] = lane_chunk[lane] + SeqW'(kept_piece[lane].chunk_last);
        lane_offset[lane+1] = kept_piece[lane].chunk_last ? '0
            : lane_offset[lane] + TotalW'(kept_piece[lane].bytes);
        in_bytes = in_bytes + TotalW'(kept_piece[lane].bytes);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_q    <= '0;
      in_offset_q <= '0;
      in_chunk_q  <= '0;
    end else begin
      if (hdr_push) begin
        hdr_wr_q <= hdr_wr_q + 1'b1;
      end
      in_offset_q <= lane_offset[Lanes];
      in_chunk_q  <= lane_chunk[Lanes];
    end
  end

  // Chunk framing of the pieces against the headers. No unit proof asserts
  // this contract, only the top-level builds do.
  logic [HdrPtrW:0] chunks_open;
  logic [HdrPtrW:0] chunks_early;
  logic [ChunkBytesW:0] chunk_offset;

  sj_eg_chunk_contract #(
      .Assume(1'b1),
      .Lanes (Lanes),
      .Depth (HdrSlots)
  ) u_eg_chunk_contract (
      .clk         (clk),
      .rst_n       (rst_n),
      .hdr_valid   (ctx_eg_hdr_valid),
      .hdr_ready   (eg_ctx_hdr_ready),
      .hdr         (ctx_eg_hdr),
      .seq_eg_valid(seq_eg_valid),
      .seq_eg_piece(seq_eg_piece),
      .cts_eg_valid(cts_eg_valid),
      .cts_eg_piece(cts_eg_piece),
      .chunks_open (chunks_open),
      .chunks_early(chunks_early),
      .chunk_offset(chunk_offset)
  );

  always_comb begin
    for (int i = 0; i < HdrSlots; i++) begin
      hdr_mem_q[i] = u_eg_chunk_contract.hdr_q[i];
    end
  end

  // Output position: chunk number and byte offset of the beat
  logic              beat_out;
  logic [  SeqW-1:0] out_chunk_q;
  logic [TotalW-1:0] out_offset_q;
  logic [TotalW-1:0] beat_bytes;
  logic [TotalW-1:0] in_total_q;
  logic [TotalW-1:0] out_total_q;

  logic [TotalW-1:0] held_bytes;

  assign beat_out = m_tvalid && m_tready;
  assign held_bytes = in_total_q - out_total_q;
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
      in_total_q <= in_total_q + in_bytes;
    end
  end

  // Tracked byte
  logic                 pick_now;
  logic                 tracking_q;
  logic                 chunk_known_q;
  logic    [  SeqW-1:0] track_chunk_q;
  logic    [TotalW-1:0] track_offset_q;
  logic    [       7:0] track_value_q;
  logic    [       7:0] track_raw_q;
  logic                 track_fail_q;
  eg_hdr_t              track_hdr_q;
  logic                 track_late_q;
  logic                 track_cm_q;
  logic                 track_ram_q;
  logic    [TotalW-1:0] beat_index;
  logic    [       7:0] beat_byte;
  logic                 in_track_chunk;
  logic                 track_in_beat;
  logic                 track_pair_q;
  logic    [ LaneW-1:0] pick_at;

  assign pick_at = (Lanes == 1) ? '0 : pick_lane;
  assign pick_now = pick && kept[pick_at] && !tracking_q && !chunk_known_q && rst_n
      && (PieceBytesW'(pick_byte) < kept_piece[pick_at].bytes);
  assign in_track_chunk = chunk_known_q && beat_out && (out_chunk_q == track_chunk_q);
  assign beat_index = track_offset_q - out_offset_q;
  assign beat_byte = m_tdata[8*beat_index[BeatIndexW-1:0]+:8];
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
      track_chunk_q  <= lane_chunk[pick_at];
      track_offset_q <= lane_offset[pick_at] + TotalW'(pick_byte);
      track_value_q  <= kept_piece[pick_at].fail ? 8'h00 : pick_value;
      track_raw_q    <= kept_piece[pick_at].fail ? 8'h00 : pick_value;
      track_fail_q   <= kept_piece[pick_at].fail;
      track_hdr_q    <= (hdr_push && hdr_wr_q == lane_chunk[pick_at]) ? ctx_eg_hdr :
                        hdr_mem_q[lane_chunk[pick_at][HdrPtrW-1:0]];
      track_late_q   <= (lane_chunk[pick_at] - out_chunk_q) >= (hdr_wr_q - out_chunk_q);
      track_cm_q     <= kept_cm[pick_at];
      track_ram_q    <= !dut.u_buf.bypass;
      track_pair_q   <= (&kept) && !recomb_in;
    end else if (chunk_known_q && hdr_push && hdr_wr_q == track_chunk_q) begin
      track_hdr_q <= ctx_eg_hdr;
    end
  end

  // Egress never looks at piece data, so one nonzero byte among zeros stands
  // for any data. This keeps the byte shifters small for the solver. A
  // failed piece carries zeros by the contracts, so a failed tracked byte is
  // zero from the input on.
  always_comb begin
    if (rst_n) begin
      assume (pick_value != '0);
      for (int lane = 0; lane < Lanes; lane++) begin
        assume (!kept[lane] || kept_piece[lane].data
            == ((pick_now && (LaneW'(lane) == pick_at) && !kept_piece[lane].fail) ?
            BlockW'(pick_value) << {pick_byte, 3'b000} : '0));
      end
    end
  end

  // Output handshake held while stalled
  logic                               stalled_q;
  logic [Lanes*BlockW+ChunkBytesW+CtxW+2:0] word_q;
  logic [Lanes*BlockW+ChunkBytesW+CtxW+2:0] word;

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
      if (Mode == 0 || Mode == 1 || Mode == 4) begin
        // Chunk framing, order and sideband
        byte_not_skipped :
        assert (!(tracking_q && in_track_chunk && track_offset_q < out_offset_q));
        byte_not_lost : assert (!tracking_q || !in_track_chunk || !m_tlast || track_in_beat);
        no_beat_before_pieces : assert (held_bytes <= TotalW'(MaxHeldBytes));
        last_on_count :
        assert (!in_track_chunk || m_tlast == (out_offset_q + TotalW'(BeatBytes) >= TotalW'(track_hdr_q.bytes)));
        own_ctx : assert (!in_track_chunk || m_tuser_ctx == track_hdr_q.ctx);
        own_bytes : assert (!in_track_chunk || m_tuser_bytes == track_hdr_q.bytes);
        own_io_end : assert (!in_track_chunk || m_tuser_io_end == track_hdr_q.io_end);
        credits_back_when_drained : assert (out_total_q != in_total_q || owed == '0);

        // Data
        byte_in_place : assert (!track_in_beat || beat_byte == track_value_q);
        failed_byte_flagged : assert (!track_in_beat || !track_fail_q || m_tuser_error);
        tail_zero : assert (!(m_tvalid && m_tlast) || (m_tdata & ~tail_mask) == '0);
        held_while_stalled : assert (!stalled_q || (m_tvalid && word == word_q));
      end
    end
  end

  // The helpers take one piece a cycle, so they run at one lane only
  if (Lanes == 1) begin : g_helpers
    // Induction helpers. The shadow follows every piece from the input to the
    // packer's group stage and every beat from the packer to the port, each by
    // chunk number and byte offset, and ties the unit's storage to it. The
    // shadow moves on the unit's own pops, but every property above is stated
    // on the ports only.
    localparam int ShadowDepth = EgressDepth;
    localparam int ShadowPtrW = $clog2(ShadowDepth);
    localparam int ShadowCountW = $clog2(ShadowDepth + 1);
    localparam int Window = 4 * Lanes;
    localparam int StoredW = BlockW + PieceBytesW + 2;
    localparam int BeatWordW = BlockW + 2 + CtxW + ChunkBytesW + 1;

    typedef struct packed {
      logic [SeqW-1:0]        chunk;
      logic [TotalW-1:0]      offset;
      logic [TotalW-1:0]      total;
      logic [PieceBytesW-1:0] bytes;
      logic                   fail;
      logic                   last;
    } place_t;

    typedef struct packed {
      logic [SeqW-1:0]   chunk;
      logic [TotalW-1:0] offset;
    } spot_t;

    function automatic spot_t after_piece(input place_t place);
      after_piece.chunk  = place.chunk + SeqW'(place.last);
      after_piece.offset = place.last ? '0 : place.offset + TotalW'(place.bytes);
    endfunction

    // Piece and beat images, with the tracked byte where its place says
    function automatic logic [BlockW-1:0] image(
        input logic [SeqW-1:0] chunk, input logic [TotalW-1:0] offset, input logic [TotalW-1:0] span,
        input logic [7:0] value, input logic active, input logic [SeqW-1:0] at_chunk,
        input logic [TotalW-1:0] at_offset);
      logic [TotalW-1:0] index;
      index = at_offset - offset;
      if (active && at_chunk == chunk && at_offset >= offset && index < span) begin
        return BlockW'(value) << {index[3:0], 3'b000};
      end
      return '0;
    endfunction

    function automatic logic holds(
        input logic [SeqW-1:0] chunk, input logic [TotalW-1:0] offset, input logic [TotalW-1:0] span,
        input logic active, input logic [SeqW-1:0] at_chunk, input logic [TotalW-1:0] at_offset);
      return active && at_chunk == chunk && at_offset >= offset && (at_offset - offset) < span;
    endfunction

    // Pieces between the input and the group stage
    place_t                    shadow_q       [ShadowDepth];
    logic   [  ShadowPtrW-1:0] shadow_rd_q;
    logic   [  ShadowPtrW-1:0] shadow_wr_q;
    logic   [ShadowCountW-1:0] shadow_count_q;
    logic                      unit_pop;
    place_t                    group_place_q;
    logic   [        SeqW-1:0] pack_chunk_q;
    logic   [      TotalW-1:0] pack_offset_q;
    logic                      beat_sent;

    assign unit_pop  = dut.pop_count != '0;
    assign beat_sent = dut.beat_valid && dut.beat_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_rd_q    <= '0;
        shadow_wr_q    <= '0;
        shadow_count_q <= '0;
        pack_chunk_q   <= '0;
        pack_offset_q  <= '0;
      end else begin
        if (piece_in) begin
          shadow_wr_q <= shadow_wr_q + 1'b1;
        end
        if (unit_pop) begin
          shadow_rd_q <= shadow_rd_q + 1'b1;
        end
        shadow_count_q <= shadow_count_q + ShadowCountW'(piece_in) - ShadowCountW'(unit_pop);
        if (beat_sent) begin
          pack_chunk_q  <= dut.hdr_pop ? pack_chunk_q + 1'b1 : pack_chunk_q;
          pack_offset_q <= dut.hdr_pop ? '0 : pack_offset_q + TotalW'(BeatBytes);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (piece_in) begin
        shadow_q[shadow_wr_q] <= '{
            chunk: in_chunk_q,
            offset: in_offset_q,
            total: in_total_q,
            bytes: piece.bytes,
            fail: piece.fail,
            last: piece.chunk_last
        };
      end
      if (dut.u_pack.group_load) begin
        group_place_q <= shadow_q[shadow_rd_q];
      end
    end

    // Where the packer takes its next piece
    spot_t acc_next;
    spot_t head_spot;
    logic group_valid;
    logic flush;
    logic [TotalW-1:0] acc_bytes;

    assign group_valid = dut.u_pack.group_valid_q;
    assign flush = dut.u_pack.flush_q;
    assign acc_bytes = TotalW'(dut.u_pack.acc_bytes_q);
    assign acc_next.chunk = flush ? pack_chunk_q + 1'b1 : pack_chunk_q;
    assign acc_next.offset = flush ? '0 : pack_offset_q + acc_bytes;
    assign head_spot = group_valid ? after_piece(group_place_q) : acc_next;

    // Stream totals of the next byte into the beat stage and into the group
    logic [TotalW-1:0] acc_total;
    logic [TotalW-1:0] head_total;

    // Buffer counts. The helpers let pointers wrap at their width, so the
    // depths here must be powers of two.
    localparam int SlotW = $clog2(EgressDepth);
    localparam int WinPtrW = $clog2(Window);
    localparam int FifoPtrW = $clog2(EgressHeaderDepth);

    if ((EgressDepth != (1 << SlotW)) || (EgressHeaderDepth != (1 << FifoPtrW))) begin : g_bad_depth
      $error("sj_egress_fv needs power-of-two buffer and header depths");
    end

    localparam int HeldW = ShadowCountW + 2;

    logic [HeldW-1:0] win_count;
    logic [HeldW-1:0] read_count;
    logic [HeldW-1:0] ram_count;

    assign win_count  = HeldW'(dut.u_buf.win_count_q);
    assign read_count = HeldW'(dut.u_buf.read_count_q);
    assign ram_count  = HeldW'(dut.u_buf.ram_count_q);

    // Shadow slot by slot. A slot is live when it lies within the count from
    // the read pointer, and linked when the next slot is live too. Checking each
    // slot in place, rather than the k-th oldest piece, keeps the solver off
    // the rotating index.
    logic   [ShadowDepth-1:0] live;
    logic   [ShadowDepth-1:0] piece_chain_ok;
    logic   [ShadowDepth-1:0] piece_bytes_ok;
    logic   [ShadowDepth-1:0] piece_hdr_ok;
    logic   [ShadowDepth-1:0] piece_early_ok;
    place_t                   head_place;
    place_t                   last_place;

    assign head_place = shadow_q[shadow_rd_q];
    assign last_place = shadow_q[shadow_wr_q-1'b1];

    always_comb begin
      for (int j = 0; j < ShadowDepth; j++) begin
        logic [ShadowPtrW-1:0] index;
        place_t place;
        place_t next;
        spot_t after;
        logic [TotalW-1:0] stop;
        logic known;
        logic [TotalW-1:0] bound;
        index = ShadowPtrW'(j) - shadow_rd_q;
        place = shadow_q[j];
        next = shadow_q[(j+1)%ShadowDepth];
        after = after_piece(place);
        live[j] = ShadowCountW'(index) < shadow_count_q;
        piece_chain_ok[j] = !(ShadowCountW'(index) + 1'b1 < shadow_count_q)
            || (next.chunk == after.chunk && next.offset == after.offset
                && next.total == place.total + TotalW'(place.bytes));
        piece_bytes_ok[j] = !live[j] || (place.bytes != '0 && place.bytes <= PieceBytesW'(BlockBytes));
        stop = place.offset + TotalW'(place.bytes);
        known = (place.chunk - out_chunk_q) < (hdr_wr_q - out_chunk_q);
        bound = known ? TotalW'(hdr_mem_q[place.chunk[HdrPtrW-1:0]].bytes) :
            TotalW'(u_eg_chunk_contract.early_q[place.chunk[HdrPtrW-1:0]].bytes);
        piece_hdr_ok[j] = !live[j] || ((in_chunk_q - place.chunk) <= SeqW'(ShadowPtrW'(shadow_wr_q - ShadowPtrW'(j) - 1'b1)) + 1'b1
            && (place.chunk - out_chunk_q) <= (in_chunk_q - out_chunk_q)
            && (!known || (place.last ? stop == bound : stop < bound)));
        piece_early_ok[j] = !live[j] || known || ((place.chunk == in_chunk_q) ?
            (!place.last && stop <= in_offset_q) : (place.last ? stop == bound : stop < bound));
      end
    end

    // Ends of the shadow: the oldest piece follows the group stage, and the
    // input follows the newest piece
    spot_t last_after;
    logic  ends_ok;

    assign last_after = after_piece(last_place);
    assign ends_ok = (shadow_count_q == '0) ? (head_spot == spot_t
  '{chunk: in_chunk_q, offset: in_offset_q}
        && head_total == in_total_q) :
            (head_place.chunk == head_spot.chunk && head_place.offset == head_spot.offset &&
             head_place.total == head_total && last_after == spot_t
  '{chunk: in_chunk_q, offset: in_offset_q}
        && last_place.total + TotalW'(last_place.bytes) == in_total_q);

    // Unit storage location by location, against the shadow slot it holds
    function automatic logic [StoredW-1:0] stored_image(
        input place_t place, input logic [7:0] value, input logic active,
        input logic [SeqW-1:0] at_chunk, input logic [TotalW-1:0] at_offset);
      return {
        image(place.chunk, place.offset, TotalW'(place.bytes), value, active, at_chunk, at_offset),
        place.bytes,
        place.fail,
        place.last
      };
    endfunction

    function automatic logic fail_agrees(input place_t place, input logic active,
                                         input logic [SeqW-1:0] at_chunk,
                                         input logic [TotalW-1:0] at_offset, input logic fail);
      return !holds(place.chunk, place.offset, TotalW'(place.bytes), active, at_chunk, at_offset) ||
          place.fail == fail;
    endfunction

    logic [Window-1:0] window_ok;
    logic [Window-1:0] window_data_ok;
    logic [EgressDepth-1:0] ram_ok;
    logic [EgressDepth-1:0] ram_data_ok;
    logic read_ok;
    logic read_data_ok;
    place_t read_place;
    logic [Window+EgressDepth:0] piece_store_ok;
    logic [StoredW-1:0] slot_images[ShadowDepth];
    logic [ShadowDepth-1:0] slot_fail_ok;

    // Word each shadow slot stands for, so that a word moving from RAM to
    // window is compared with the same term in both states
    always_comb begin
      for (int j = 0; j < ShadowDepth; j++) begin
        slot_images[j] =
            stored_image(shadow_q[j], track_raw_q, tracking_q, track_chunk_q, track_offset_q);
        slot_fail_ok[j] = !live[j] ||
            fail_agrees(shadow_q[j], tracking_q, track_chunk_q, track_offset_q, track_fail_q);
      end
    end

    always_comb begin
      for (int w = 0; w < Window; w++) begin
        logic [WinPtrW-1:0] index;
        place_t place;
        logic [StoredW-1:0] word;
        index = WinPtrW'(w) - dut.u_buf.win_head_q;
        place = shadow_q[shadow_rd_q+ShadowPtrW'(index)];
        word = dut.u_buf.win_q[w];
        window_ok[w] = HeldW'(index) >= win_count
            || (word[PieceBytesW+1:2] == place.bytes && word[0] == place.last);
        window_data_ok[w] = HeldW'(index) >= win_count
            || word == slot_images[shadow_rd_q+ShadowPtrW'(index)];
      end
      read_place = shadow_q[shadow_rd_q+ShadowPtrW'(win_count)];
      read_ok = read_count == '0 || (dut.u_buf.bank_rd_data[0][PieceBytesW+1:2] == read_place.bytes
          && dut.u_buf.bank_rd_data[0][0] == read_place.last);
      read_data_ok = read_count == '0
          || dut.u_buf.bank_rd_data[0] == slot_images[shadow_rd_q+ShadowPtrW'(win_count)];
      for (int r = 0; r < EgressDepth; r++) begin
        logic [SlotW-1:0] index;
        place_t place;
        logic [StoredW-1:0] word;
        index = SlotW'(r) - dut.u_buf.ram_rd_ptr_q;
        place = shadow_q[shadow_rd_q+ShadowPtrW'(win_count)+ShadowPtrW'(read_count)+ShadowPtrW'(index)];
        word = dut.u_buf.g_bank[0].u_ram.mem_q[r];
        ram_ok[r] = HeldW'(index) >= ram_count
            || (word[PieceBytesW+1:2] == place.bytes && word[0] == place.last);
        ram_data_ok[r] = HeldW'(index) >= ram_count
            || word == slot_images[shadow_rd_q+ShadowPtrW'(win_count)+ShadowPtrW'(read_count)+ShadowPtrW'(index)];
      end
    end

    assign piece_store_ok = {window_ok, ram_ok, read_ok};

    // Group stage
    logic    [BlockBytes-1:0] group_keep;
    logic                     group_ok;
    logic                     group_data_ok;
    eg_hdr_t                  group_hdr;

    assign group_hdr = hdr_mem_q[group_place_q.chunk[HdrPtrW-1:0]];

    // A group may wait for its chunk's header, as a piece may
    logic              group_known;
    logic [TotalW-1:0] group_stop;
    logic [TotalW-1:0] group_bound;

    assign group_known = (group_place_q.chunk - out_chunk_q) < (hdr_wr_q - out_chunk_q);
    assign group_stop  = group_place_q.offset + TotalW'(group_place_q.bytes);
    assign group_bound = group_known ? TotalW'(group_hdr.bytes) :
        TotalW'(u_eg_chunk_contract.early_q[group_place_q.chunk[HdrPtrW-1:0]].bytes);

    always_comb begin
      for (int i = 0; i < BlockBytes; i++) begin
        group_keep[i] = i < 32'(group_place_q.bytes);
      end
    end

    assign group_ok = !group_valid || (
        group_place_q.chunk == acc_next.chunk && group_place_q.offset == acc_next.offset
        && group_place_q.total == acc_total
        && 32'(dut.u_pack.group_bytes_q) == 32'(group_place_q.bytes)
        && dut.u_pack.group_last_q == group_place_q.last
        && group_place_q.bytes != '0 && group_place_q.bytes <= PieceBytesW'(BlockBytes)
        && (group_place_q.chunk - out_chunk_q) <= (in_chunk_q - out_chunk_q)
        && ((!group_known && group_place_q.chunk == in_chunk_q) ?
            (!group_place_q.last && group_stop <= in_offset_q) :
            (group_place_q.last ? group_stop == group_bound : group_stop < group_bound)));

    assign group_data_ok = !group_valid || (dut.u_pack.group_data_q == image(
        group_place_q.chunk,
        group_place_q.offset,
        TotalW'(group_place_q.bytes),
        track_value_q,
        tracking_q,
        track_chunk_q,
        track_offset_q
    ) && dut.u_pack.group_fail_q == (group_place_q.fail ? group_keep : '0) && (!holds(
        group_place_q.chunk,
        group_place_q.offset,
        TotalW'(group_place_q.bytes),
        tracking_q,
        track_chunk_q,
        track_offset_q
    ) || group_place_q.fail == track_fail_q));

    // Beat stage and header queue
    eg_hdr_t                     pack_hdr;
    logic                        pack_ok;
    logic        [BeatBytes-1:0] acc_ok;
    logic                        fifo_ok;
    int unsigned                 fifo_count;

    assign pack_hdr = hdr_mem_q[pack_chunk_q[HdrPtrW-1:0]];
    assign fifo_count = 32'(dut.u_hdr_fifo.count_q);

    assign pack_ok = pack_offset_q[3:0] == '0
        && (flush ? (pack_chunk_q != hdr_wr_q && acc_bytes != '0
                     && pack_offset_q + acc_bytes == TotalW'(pack_hdr.bytes)) :
            (pack_chunk_q == hdr_wr_q ? (pack_offset_q == '0 && acc_bytes == '0) :
             pack_offset_q + acc_bytes < TotalW'(pack_hdr.bytes)));

    always_comb begin
      for (int i = 0; i < BeatBytes; i++) begin
        acc_ok[i] = (TotalW'(i) >= acc_bytes) || (dut.u_pack.acc_data_q[8*i+:8] == (holds(
          pack_chunk_q,
          pack_offset_q + TotalW'(i),
          TotalW'(1),
          tracking_q,
          track_chunk_q,
          track_offset_q
        ) ? track_value_q : 8'h00) && (!holds(
          pack_chunk_q,
          pack_offset_q + TotalW'(i),
          TotalW'(1),
          tracking_q,
          track_chunk_q,
          track_offset_q
        ) || dut.u_pack.acc_fail_q[i] == track_fail_q));
      end
    end

    always_comb begin
      fifo_ok = fifo_count <= EgressHeaderDepth && fifo_count == 32'(SeqW'(hdr_wr_q - pack_chunk_q))
          && dut.u_hdr_fifo.wr_ptr_q == dut.u_hdr_fifo.rd_ptr_q + FifoPtrW'(fifo_count);
      for (int i = 0; i < EgressHeaderDepth; i++) begin
        if (i < fifo_count && dut.u_hdr_fifo.mem_q[dut.u_hdr_fifo.rd_ptr_q+FifoPtrW'(i)]
            != hdr_mem_q[pack_chunk_q[HdrPtrW-1:0]+HdrPtrW'(i)]) begin
          fifo_ok = 1'b0;
        end
      end
    end

    // Every header kept has bytes
    logic headers_ok;

    always_comb begin
      headers_ok = 1'b1;
      for (int i = 0; i < HdrSlots; i++) begin
        if (SeqW'(i) < hdr_wr_q - out_chunk_q && hdr_mem_q[out_chunk_q[HdrPtrW-1:0]+HdrPtrW'(i)].bytes == '0) begin
          headers_ok = 1'b0;
        end
      end
    end

    // Output skid, main entry at the port and the skid entry behind it
    logic [BeatWordW-1:0] skid_words[2];
    logic [1:0] skid_valid;
    spot_t beat_spots[3];
    logic [1:0] beat_ok;
    logic [1:0] beat_data_ok;
    logic [TotalW-1:0] skid_bytes;

    assign skid_valid = {dut.u_skid.skid_valid_q, dut.u_skid.main_valid_q};
    assign skid_words[0] = dut.u_skid.main_data_q;
    assign skid_words[1] = dut.u_skid.skid_data_q;
    assign beat_spots[0] = '{chunk: out_chunk_q, offset: out_offset_q};

    always_comb begin
      skid_bytes = '0;
      for (int b = 0; b < 2; b++) begin
        eg_hdr_t hdr;
        logic [TotalW-1:0] left;
        logic [TotalW-1:0] span;
        hdr = hdr_mem_q[beat_spots[b].chunk[HdrPtrW-1:0]];
        left = TotalW'(hdr.bytes) - beat_spots[b].offset;
        span = (left > TotalW'(BeatBytes)) ? TotalW'(BeatBytes) : left;
        beat_spots[b+1].chunk = beat_spots[b].chunk + SeqW'(left <= TotalW'(BeatBytes));
        beat_spots[b+1].offset = (left <= TotalW'(BeatBytes)) ? '0 : beat_spots[b].offset + TotalW'(BeatBytes);
        beat_ok[b] = !skid_valid[b] || (
            beat_spots[b].offset[3:0] == '0 && beat_spots[b].offset < TotalW'(hdr.bytes)
            && (beat_spots[b].chunk - out_chunk_q) < (hdr_wr_q - out_chunk_q)
            && skid_words[b][BeatWordW-BlockW-1:0] == {
                left <= TotalW'(BeatBytes),
                skid_words[b][BeatWordW-BlockW-2],
                hdr.ctx,
                hdr.bytes,
                hdr.io_end});
        beat_data_ok[b] = !skid_valid[b] || (skid_words[b][BeatWordW-1-:BlockW] == image(
          beat_spots[b].chunk,
          beat_spots[b].offset,
          span,
          track_value_q,
          tracking_q,
          track_chunk_q,
          track_offset_q
        ) && (!(track_fail_q && holds(
          beat_spots[b].chunk, beat_spots[b].offset, span, tracking_q, track_chunk_q, track_offset_q
        )) || skid_words[b][BeatWordW-BlockW-2]));
        if (skid_valid[b]) begin
          skid_bytes = skid_bytes + span;
        end
      end
    end

    // Stream totals, continued
    assign acc_total  = out_total_q + skid_bytes + acc_bytes;
    assign head_total = group_valid ? group_place_q.total + TotalW'(group_place_q.bytes) : acc_total;

    // The frame helpers hold whatever the data. A data task assumes them,
    // which is sound because the frame task proves them.
    logic frame_ok;
    logic data_ok;

    // Whether the headers taken reach the input's chunk, and the tracked
    // byte's chunk
    logic in_covered;
    logic track_known;

    assign in_covered  = (in_chunk_q - out_chunk_q) <= (hdr_wr_q - out_chunk_q);
    assign track_known = (track_chunk_q - out_chunk_q) < (hdr_wr_q - out_chunk_q);

    localparam int FrameParts = 19;
    logic [FrameParts-1:0] frame_parts;

    assign frame_parts[0] = ram_count <= HeldW'(EgressDepth) && dut.u_buf.ram_wr_ptr_q == dut.u_buf.ram_rd_ptr_q + SlotW'(ram_count)
        && win_count + read_count <= HeldW'(Window) && dut.u_buf.win_tail_q == dut.u_buf.win_head_q + WinPtrW'(win_count)
        && win_count + read_count + ram_count == HeldW'(shadow_count_q)
        && shadow_wr_q == shadow_rd_q + ShadowPtrW'(shadow_count_q) && dut.u_buf.read_bank_q == '0;
    assign frame_parts[1] = piece_store_ok == '1;
    assign frame_parts[2] = piece_chain_ok == '1;
    assign frame_parts[3] = piece_bytes_ok == '1;
    assign frame_parts[4] = piece_hdr_ok == '1;
    assign frame_parts[5] = ends_ok;
    assign frame_parts[6] = group_ok;
    assign frame_parts[7] = pack_ok;
    assign frame_parts[8] = fifo_ok;
    assign frame_parts[9] = headers_ok;
    assign frame_parts[10] = beat_ok == '1 && (skid_valid[0] || !skid_valid[1]);
    assign frame_parts[11] = beat_spots[32'(skid_valid[0])+32'(skid_valid[1])] == spot_t'{
            chunk: pack_chunk_q,
            offset: pack_offset_q
        };
    assign frame_parts[12] = (pack_chunk_q - out_chunk_q) <= (in_chunk_q - out_chunk_q)
        && (pack_chunk_q - out_chunk_q) <= (hdr_wr_q - out_chunk_q)
        && (hdr_wr_q - out_chunk_q) <= SeqW'(EgressHeaderDepth + 2)
        && (in_chunk_q - out_chunk_q) <= (hdr_wr_q - out_chunk_q) + SeqW'(HdrSlots - 1)
        && (!in_covered || hdr_count <= SeqW'(EgressHeaderDepth));
    assign frame_parts[13] = !tracking_q || (chunk_known_q && (track_chunk_q != out_chunk_q || track_offset_q >= out_offset_q)
        && (track_chunk_q - out_chunk_q) <= (in_chunk_q - out_chunk_q)
        && (track_chunk_q != in_chunk_q || track_offset_q < in_offset_q));
    assign frame_parts[14] = !chunk_known_q || ((track_chunk_q - out_chunk_q) <= (in_chunk_q - out_chunk_q)
        && (track_known ?
            (track_hdr_q == hdr_mem_q[track_chunk_q[HdrPtrW-1:0]]
             && track_offset_q < TotalW'(track_hdr_q.bytes)) :
            (tracking_q && (track_chunk_q == in_chunk_q || track_offset_q
                < TotalW'(u_eg_chunk_contract.early_q[track_chunk_q[HdrPtrW-1:0]].bytes))))
        && (tracking_q || (track_chunk_q == out_chunk_q && track_offset_q < out_offset_q)));
    assign frame_parts[15] = 32'(owed) == 32'(shadow_count_q) + 32'(dut.u_buf.credit_q) && (dut.u_buf.credit_q == '0 || group_valid);
    // Contract shadow state against the credits owed. The sequencer's bound
    // counts held blocks until the stealing unit's credit and a tail until its
    // C_m arrives, and egress counts neither.
    assign frame_parts[16] = 32'(u_piece_contract.outstanding_q) == 32'(owed)
        + 32'(u_recomb_contract.hold_prev_q) + 32'(cm_waiting || u_cm_contract.due_q)
        && u_piece_contract.due_q == cm_waiting
        && !(u_cm_contract.due_q && (cm_waiting || u_recomb_contract.hold_prev_q))
        && u_piece_contract.recomb_q == u_cm_contract.due_q
        && (!(cm_waiting || u_cm_contract.due_q) || (u_cm_contract.expect_bytes_q != '0
            && u_cm_contract.expect_bytes_q < PieceBytesW'(BlockBytes)));
    assign frame_parts[17] = u_eg_chunk_contract.wr_ptr_q == hdr_wr_q[HdrPtrW-1:0]
        && u_eg_chunk_contract.rd_ptr_q == in_chunk_q[HdrPtrW-1:0]
        && 32'(chunks_open) == (in_covered ? 32'(hdr_count) : 0)
        && 32'(chunks_early) == (in_covered ? 0 : 32'(SeqW'(in_chunk_q - hdr_wr_q)))
        && 32'(chunk_offset) == 32'(in_offset_q);
    assign frame_parts[18] = piece_early_ok == '1;
    assign frame_ok = &frame_parts;

    localparam int DataParts = 8;
    logic [DataParts-1:0] data_parts;

    assign data_parts[0] = window_data_ok == '1 && read_data_ok;
    assign data_parts[1] = ram_data_ok == '1;
    assign data_parts[2] = slot_fail_ok == '1;
    assign data_parts[3] = group_data_ok;
    assign data_parts[4] = acc_ok == '1;
    assign data_parts[5] = beat_data_ok == '1;
    assign data_parts[6] = !tracking_q
        || (track_value_q == track_raw_q && (track_fail_q == (track_raw_q == '0)));
    assign data_parts[7] = !stalled_q || (m_tvalid && word == word_q);
    assign data_ok = &data_parts;

    // Helper modes. Mode 0 asserts every helper from reset, which is the base
    // of the induction. Mode 2 shows one frame helper in the step from any
    // state that meets the frame helpers, and mode 3 one data helper from any
    // state that meets all helpers, with the frame helpers assumed in the next
    // state too because mode 2 proves them. Mode 4 shows the port properties
    // in any state that meets the helpers. Mode 1 runs the port properties
    // alone, for the cover and the control copy.
    always_comb begin
      if (rst_n) begin
        case (Mode)
          0: begin
            frame_helpers : assert (frame_ok);
            data_helpers : assert (data_ok);
          end
          2: begin
            if (start_q) begin
              assume (frame_ok);
            end else begin
              frame_step : assert (frame_parts[Pick%FrameParts]);
            end
          end
          3: begin
            assume (frame_ok);
            if (start_q) begin
              assume (data_ok);
            end else begin
              data_step : assert (data_parts[Pick%DataParts]);
            end
          end
          4: begin
            assume (frame_ok && data_ok);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Contexts of the last two chunks out, for the interleaving cover
  logic [CtxW-1:0] prev_ctx_q;
  logic [CtxW-1:0] prev2_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ctx_q  <= '0;
      prev2_ctx_q <= '0;
    end else if (beat_out && m_tlast) begin
      prev_ctx_q  <= m_tuser_ctx;
      prev2_ctx_q <= prev_ctx_q;
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      tracked_byte_out : cover (track_in_beat && m_tlast && out_offset_q != '0);
      tracked_failed_out : cover (track_in_beat && track_fail_q && out_chunk_q != '0);
      stalled_beat : cover (stalled_q && track_in_beat);
      ram_piece_out : cover (track_in_beat && track_ram_q);
      late_header_out : cover (track_in_beat && track_late_q && out_chunk_q != '0);
      cm_interleaved_out :
      cover (track_in_beat && track_cm_q && out_chunk_q >= SeqW'(2)
          && prev_ctx_q != track_hdr_q.ctx && prev2_ctx_q == track_hdr_q.ctx);
      hard_case_out :
      cover (track_in_beat && track_cm_q && track_ram_q && out_chunk_q >= SeqW'(2)
          && prev_ctx_q != track_hdr_q.ctx && prev2_ctx_q == track_hdr_q.ctx);
      if (Lanes > 1) begin
        pair_byte_out : cover (track_in_beat && track_pair_q && !track_fail_q);
        cm_byte_out : cover (track_in_beat && track_cm_q && !track_fail_q);
      end
    end
  end

endmodule
