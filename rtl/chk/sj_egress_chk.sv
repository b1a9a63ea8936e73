// Port checks for sj_egress
module sj_egress_chk
  import sj_pkg::*;
#(
    parameter  int Lanes   = 1,
    localparam int BeatW   = Lanes * BlockW,
    localparam int CreditW = $clog2(Lanes + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic       [      Lanes-1:0] seq_eg_valid,
    input seq_piece_t [      Lanes-1:0] seq_eg_piece,
    input logic                         cts_eg_valid,
    input out_piece_t                   cts_eg_piece,
    input logic       [      Lanes-1:0] merge_valid,
    input out_piece_t [      Lanes-1:0] merge_piece,
    input logic       [    CreditW-1:0] eg_seq_credit,
    input logic                         ctx_eg_hdr_valid,
    input logic                         eg_ctx_hdr_ready,
    input eg_hdr_t                      ctx_eg_hdr,
    input logic                         m_tvalid,
    input logic                         m_tready,
    input logic       [      BeatW-1:0] m_tdata,
    input logic                         m_tlast,
    input logic       [       CtxW-1:0] m_tuser_ctx,
    input logic       [ChunkBytesW-1:0] m_tuser_bytes,
    input logic                         m_tuser_error,
    input logic                         m_tuser_io_end,
    input logic                         eg_ctx_free_valid,
    input logic       [       CtxW-1:0] eg_ctx_free_ctx,
    input logic       [    CreditW-1:0] pop_count,
    input logic                         hdr_valid,
    input eg_hdr_t                      hdr_head,
    input logic                         group_load,
    input logic                         group_take
);

  localparam int HdrPtrW = $clog2(EgressHeaderDepth);
  localparam int HdrCountW = $clog2(EgressHeaderDepth + 1);
  localparam int CreditCountW = $clog2(EgressDepth + Lanes + 1);
  localparam int SumW = ChunkBytesW + 1;

  // Ports closed in reset. The flag is set by reset and clears at the first
  // edge after it, so rst_n is not sampled as a synchronous signal.
  logic in_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  m_tvalid_low_in_reset :
  assert property (@(posedge clk) in_reset_q |-> !m_tvalid);

  hdr_ready_low_in_reset :
  assert property (@(posedge clk) in_reset_q |-> !eg_ctx_hdr_ready);

  // Output handshake
  logic [BeatW+ChunkBytesW+CtxW+2:0] out_word;
  logic [BeatW+ChunkBytesW+CtxW+2:0] stalled_word_q;
  logic                              stalled_q;

  assign out_word = {m_tdata, m_tlast, m_tuser_ctx, m_tuser_bytes, m_tuser_error, m_tuser_io_end};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= m_tvalid && !m_tready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_word_q <= out_word;
  end

  beat_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    stalled_q |-> m_tvalid && (out_word == stalled_word_q));

  // Sideband constant over an output chunk
  logic                   out_mid_chunk_q;
  logic [       CtxW-1:0] out_ctx_q;
  logic [ChunkBytesW-1:0] out_bytes_q;
  logic                   out_io_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mid_chunk_q <= 1'b0;
      out_ctx_q       <= '0;
      out_bytes_q     <= '0;
      out_io_end_q    <= 1'b0;
    end else if (m_tvalid && m_tready) begin
      out_mid_chunk_q <= !m_tlast;
      out_ctx_q       <= m_tuser_ctx;
      out_bytes_q     <= m_tuser_bytes;
      out_io_end_q    <= m_tuser_io_end;
    end
  end

  sideband_constant_over_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && out_mid_chunk_q |-> m_tuser_ctx == out_ctx_q && m_tuser_bytes == out_bytes_q &&
      m_tuser_io_end == out_io_end_q);

  // Context free follows an accepted I/O-end beat by one cycle
  logic            io_end_accepted;
  logic            io_end_q;
  logic [CtxW-1:0] io_end_ctx_q;

  assign io_end_accepted = m_tvalid && m_tready && m_tlast && m_tuser_io_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_end_q <= 1'b0;
    end else begin
      io_end_q <= io_end_accepted;
    end
  end

  always_ff @(posedge clk) begin
    io_end_ctx_q <= m_tuser_ctx;
  end

  free_after_io_end :
  assert property (@(posedge clk) disable iff (!rst_n) eg_ctx_free_valid == io_end_q);

  free_carries_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
    io_end_q |-> eg_ctx_free_ctx == io_end_ctx_q);

  // C_m needs a free slot: the last lane beside C_{m-1} in the large build,
  // and a cycle without sequencer pieces in the small build
  if (Lanes > 1) begin : g_front_lane
    front_lane_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_eg_valid[0] && seq_eg_piece[0].recomb |-> !seq_eg_valid[Lanes-1] && cts_eg_valid);

    failed_front_is_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_eg_valid[0] && seq_eg_piece[0].recomb && merge_piece[Lanes-1].fail
          |-> merge_piece[Lanes-1].data == '0);
  end else begin : g_front_cycle
    front_cycle_free :
    assert property (@(posedge clk) disable iff (!rst_n) cts_eg_valid |-> !seq_eg_valid[0]);
  end

  // Credits: a piece is credited after it arrives, and the sequencer never
  // has more than EgressDepth pieces outstanding
  logic [CreditCountW-1:0] received;
  logic [CreditCountW-1:0] outstanding_q;

  always_comb begin
    received = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      received = received + CreditCountW'(merge_valid[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + received - CreditCountW'(eg_seq_credit);
    end
  end

  credit_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
    CreditCountW'(eg_seq_credit) <= outstanding_q);

  credits_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_q + received <= CreditCountW'(EgressDepth));

  // Pieces in buffer order, as the merge packs them from index 0
  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [PieceBytesW-1:0] bytes;
    logic                   last;
  } shadow_t;

  localparam int ShadowPtrW = $clog2(EgressDepth + Lanes) + 1;
  localparam int ShadowDepth = 1 << ShadowPtrW;

  shadow_t                  shadow_q       [ShadowDepth];
  logic    [ShadowPtrW-1:0] shadow_wr_q;
  logic    [ShadowPtrW-1:0] shadow_rd_q;
  logic    [  ShadowPtrW:0] shadow_count_q;
  logic    [   CreditW-1:0] in_count;

  always_comb begin
    in_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      in_count = in_count + CreditW'(merge_valid[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
    end else begin
      shadow_wr_q <= shadow_wr_q + ShadowPtrW'(in_count);
      shadow_rd_q <= shadow_rd_q + ShadowPtrW'(pop_count);
      shadow_count_q <= shadow_count_q + (ShadowPtrW + 1)'(in_count) - (ShadowPtrW + 1)'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    logic [ShadowPtrW-1:0] slot;
    slot = shadow_wr_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (merge_valid[lane]) begin
        shadow_q[slot] <= '{
            ctx: merge_piece[lane].ctx,
            bytes: merge_piece[lane].bytes,
            last: merge_piece[lane].chunk_last
        };
        slot = slot + 1'b1;
      end
    end
  end

  pop_within_pieces :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ShadowPtrW + 1)'(pop_count) <= shadow_count_q);

  // The group the packer takes, summed from the shadow
  logic            group_valid_q;
  logic [CtxW-1:0] group_ctx_q;
  logic            group_mixed_q;
  logic [SumW-1:0] group_bytes_q;
  logic            group_last_q;
  logic [CtxW-1:0] take_ctx;
  logic            take_mixed;
  logic [SumW-1:0] take_bytes;
  logic            take_last;

  always_comb begin
    shadow_t piece;
    take_ctx   = shadow_q[shadow_rd_q].ctx;
    take_mixed = 1'b0;
    take_bytes = '0;
    take_last  = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      piece = shadow_q[shadow_rd_q+ShadowPtrW'(i)];
      if (CreditW'(i) < pop_count) begin
        take_mixed = take_mixed || piece.ctx != take_ctx || take_last;
        take_bytes = take_bytes + SumW'(piece.bytes);
        take_last  = piece.last;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else if (group_load) begin
      group_valid_q <= pop_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (group_load) begin
      group_ctx_q   <= take_ctx;
      group_mixed_q <= take_mixed;
      group_bytes_q <= take_bytes;
      group_last_q  <= take_last;
    end
  end

  // Own copy of the header queue, popped where the packer ends a chunk. A
  // piece of a stealing chunk may reach egress before its header, so the
  // pieces are checked against the header where the packer joins them.
  eg_hdr_t                 hdr_mem_q   [EgressHeaderDepth];
  logic    [  HdrPtrW-1:0] hdr_wr_q;
  logic    [  HdrPtrW-1:0] hdr_rd_q;
  logic    [HdrCountW-1:0] hdr_count_q;
  logic                    hdr_push;
  logic                    group_used;
  logic                    chunk_used;
  logic    [     SumW-1:0] chunk_sum_q;
  logic    [     SumW-1:0] chunk_sum;
  eg_hdr_t                 own_head;

  assign hdr_push   = ctx_eg_hdr_valid && eg_ctx_hdr_ready;
  assign group_used = group_valid_q && group_take;
  assign chunk_used = group_used && group_last_q;
  assign own_head   = hdr_mem_q[hdr_rd_q];
  assign chunk_sum  = chunk_sum_q + group_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_q    <= '0;
      hdr_rd_q    <= '0;
      hdr_count_q <= '0;
      chunk_sum_q <= '0;
    end else begin
      if (hdr_push) begin
        hdr_wr_q <= hdr_wr_q + 1'b1;
      end
      if (chunk_used) begin
        hdr_rd_q <= hdr_rd_q + 1'b1;
      end
      hdr_count_q <= hdr_count_q + HdrCountW'(hdr_push) - HdrCountW'(chunk_used);
      if (group_used) begin
        chunk_sum_q <= group_last_q ? '0 : chunk_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_push) begin
      hdr_mem_q[hdr_wr_q] <= ctx_eg_hdr;
    end
  end

  header_copy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_push |-> hdr_count_q < HdrCountW'(EgressHeaderDepth));

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    piece_bytes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid[lane] |-> merge_piece[lane].bytes inside {[1 : BlockW / 8]});
  end

  group_of_one_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) group_used |-> !group_mixed_q);

  piece_after_its_header :
  assert property (@(posedge clk) disable iff (!rst_n) group_used |-> hdr_count_q != '0);

  packer_uses_its_header :
  assert property (@(posedge clk) disable iff (!rst_n) group_used |-> hdr_valid && hdr_head == own_head);

  piece_ctx_matches_header :
  assert property (@(posedge clk) disable iff (!rst_n) group_used |-> group_ctx_q == own_head.ctx);

  chunk_bytes_within_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_used && !group_last_q |-> chunk_sum < SumW'(own_head.bytes));

  chunk_bytes_match_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_used && group_last_q |-> chunk_sum == SumW'(own_head.bytes));

endmodule

bind sj_egress sj_egress_chk #(
    .Lanes(Lanes)
) u_egress_chk (
    .*,
    .group_load(u_pack.group_load),
    .group_take(u_pack.group_take)
);
