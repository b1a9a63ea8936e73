// Byte scoreboard for sj_egress: every byte of every piece leaves once, in
// order, in its own chunk with that chunk's header, failed bytes as zeros
// with the error flag, and all credits are back once everything has left
module sj_egress_order_chk
  import sj_pkg::*;
#(
    parameter  int Lanes   = 1,
    localparam int BeatW   = Lanes * BlockW,
    localparam int CreditW = $clog2(Lanes + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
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
    input logic                         m_tuser_io_end
);

  localparam int BeatBytes = BeatW / 8;
  localparam int BlockBytes = BlockW / 8;
  localparam int ByteSlots = 4096;
  localparam int ByteW = $clog2(ByteSlots);
  localparam int HdrSlots = 64;
  localparam int HdrW = $clog2(HdrSlots);
  localparam int TotalW = 32;
  localparam int OwedW = $clog2(EgressDepth + Lanes + 1);

  // Bytes taken in, with their failed flag
  logic [        8:0] byte_q      [ByteSlots];
  logic [  ByteW-1:0] byte_wr_q;
  logic [  ByteW-1:0] byte_rd_q;
  logic [ TotalW-1:0] in_total_q;
  logic [ TotalW-1:0] out_total_q;
  logic [  OwedW-1:0] owed_q;
  logic [ TotalW-1:0] in_bytes;
  logic [CreditW-1:0] in_pieces;

  always_comb begin
    in_bytes  = '0;
    in_pieces = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (merge_valid[lane]) begin
        in_bytes  = in_bytes + TotalW'(merge_piece[lane].bytes);
        in_pieces = in_pieces + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [ByteW-1:0] slot;
    slot = byte_wr_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (merge_valid[lane]) begin
        for (int i = 0; i < BlockBytes; i++) begin
          if (PieceBytesW'(i) < merge_piece[lane].bytes) begin
            byte_q[slot] <= {
              merge_piece[lane].fail,
              merge_piece[lane].fail ? 8'h00 : merge_piece[lane].data[8*i+:8]
            };
            slot = slot + 1'b1;
          end
        end
      end
    end
  end

  // Headers in the order egress takes them
  eg_hdr_t              hdr_q        [HdrSlots];
  logic    [  HdrW-1:0] hdr_wr_q;
  logic    [  HdrW-1:0] hdr_rd_q;
  logic    [TotalW-1:0] out_offset_q;
  logic                 beat_out;
  logic    [TotalW-1:0] beat_bytes;
  logic                 beat_wrong;
  logic                 beat_error;
  eg_hdr_t              hdr_head;

  assign beat_out = m_tvalid && m_tready;
  assign hdr_head = hdr_q[hdr_rd_q];
  assign beat_bytes = (TotalW'(m_tuser_bytes) - out_offset_q > TotalW'(BeatBytes)) ?
      TotalW'(BeatBytes) : TotalW'(m_tuser_bytes) - out_offset_q;

  always_comb begin
    beat_wrong = 1'b0;
    beat_error = 1'b0;
    for (int i = 0; i < BeatBytes; i++) begin
      if (TotalW'(i) < beat_bytes) begin
        beat_error = beat_error || byte_q[byte_rd_q+ByteW'(i)][8];
        if (m_tdata[8*i+:8] != byte_q[byte_rd_q+ByteW'(i)][7:0]) begin
          beat_wrong = 1'b1;
        end
      end else if (m_tdata[8*i+:8] != 8'h00) begin
        beat_wrong = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_wr_q    <= '0;
      byte_rd_q    <= '0;
      in_total_q   <= '0;
      out_total_q  <= '0;
      owed_q       <= '0;
      hdr_wr_q     <= '0;
      hdr_rd_q     <= '0;
      out_offset_q <= '0;
    end else begin
      byte_wr_q  <= byte_wr_q + ByteW'(in_bytes);
      in_total_q <= in_total_q + in_bytes;
      owed_q     <= owed_q + OwedW'(in_pieces) - OwedW'(eg_seq_credit);
      if (ctx_eg_hdr_valid && eg_ctx_hdr_ready) begin
        hdr_wr_q <= hdr_wr_q + 1'b1;
      end
      if (beat_out) begin
        byte_rd_q    <= byte_rd_q + ByteW'(beat_bytes);
        out_total_q  <= out_total_q + beat_bytes;
        out_offset_q <= m_tlast ? '0 : out_offset_q + TotalW'(BeatBytes);
        if (m_tlast) begin
          hdr_rd_q <= hdr_rd_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_eg_hdr_valid && eg_ctx_hdr_ready) begin
      hdr_q[hdr_wr_q] <= ctx_eg_hdr;
    end
  end

  beat_matches_pieces :
  assert property (@(posedge clk) disable iff (!rst_n) beat_out |-> !beat_wrong);

  beat_within_pieces :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out |-> out_total_q + beat_bytes <= in_total_q);

  error_on_failed_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) beat_out |-> m_tuser_error == beat_error);

  beat_carries_own_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out |-> hdr_wr_q != hdr_rd_q && m_tuser_ctx == hdr_head.ctx
      && m_tuser_bytes == hdr_head.bytes && m_tuser_io_end == hdr_head.io_end);

  last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out |-> m_tlast == (out_offset_q + TotalW'(BeatBytes) >= TotalW'(m_tuser_bytes)));

  credits_back_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) out_total_q == in_total_q |-> owed_q == '0);

endmodule

bind sj_egress sj_egress_order_chk #(.Lanes(Lanes)) u_egress_order_chk (.*);
