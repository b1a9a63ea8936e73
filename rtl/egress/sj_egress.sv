// Egress of one direction. The sequencer's finished pieces and the stealing
// unit's C_m are merged, packed from lane 0 and queued in the egress buffer, and the packer joins them into beats of the egress
// chunk at the head of the header queue. Each beat leaves through a skid
// buffer with the header's sideband, and every piece the packer takes returns
// one credit to the sequencer.
module sj_egress
  import sj_pkg::*;
#(
    parameter  int Lanes   = 1,
    localparam int BeatW   = Lanes * BlockW,
    localparam int CreditW = $clog2(Lanes + 1)
) (
    input logic clk,
    input logic rst_n,

    // Finished pieces and returned credits
    input  logic       [  Lanes-1:0] seq_eg_valid,
    input  seq_piece_t [  Lanes-1:0] seq_eg_piece,
    output logic       [CreditW-1:0] eg_seq_credit,

    // C_m from the stealing unit
    input logic       cts_eg_valid,
    input out_piece_t cts_eg_piece,

    // Egress chunk headers from the planner
    input  logic    ctx_eg_hdr_valid,
    output logic    eg_ctx_hdr_ready,
    input  eg_hdr_t ctx_eg_hdr,

    // AXI4-Stream master
    output logic                   m_tvalid,
    input  logic                   m_tready,
    output logic [      BeatW-1:0] m_tdata,
    output logic                   m_tlast,
    output logic [       CtxW-1:0] m_tuser_ctx,
    output logic [ChunkBytesW-1:0] m_tuser_bytes,
    output logic                   m_tuser_error,
    output logic                   m_tuser_io_end,

    // Context freed by an accepted I/O-end beat
    output logic            eg_ctx_free_valid,
    output logic [CtxW-1:0] eg_ctx_free_ctx
);

  typedef struct packed {
    logic [BlockW-1:0]      data;
    logic [PieceBytesW-1:0] bytes;
    logic                   fail;
    logic                   chunk_last;
  } stored_piece_t;

  typedef struct packed {
    logic [BeatW-1:0]       data;
    logic                   last;
    logic                   error;
    logic [CtxW-1:0]        ctx;
    logic [ChunkBytesW-1:0] bytes;
    logic                   io_end;
  } beat_t;

  localparam int StoredW = $bits(stored_piece_t);
  localparam int BeatWordW = $bits(beat_t);
  localparam int HdrCountW = $clog2(EgressHeaderDepth + 1);

  logic                                           run_q;
  logic          [    Lanes-1:0]                  merge_valid;
  out_piece_t    [    Lanes-1:0]                  merge_piece;
  logic                                           hdr_in_ready;
  logic                                           hdr_valid;
  logic                                           hdr_pop;
  eg_hdr_t                                        hdr_head;
  logic          [HdrCountW-1:0]                  unused_hdr_count;
  logic          [    Lanes-1:0][       CtxW-1:0] unused_piece_ctx;
  logic          [  CreditW-1:0]                  in_count;
  stored_piece_t [    Lanes-1:0]                  in_pieces;
  logic          [    Lanes-1:0]                  head_valid;
  stored_piece_t [    Lanes-1:0]                  head_pieces;
  logic          [    Lanes-1:0][     BlockW-1:0] head_data;
  logic          [    Lanes-1:0][PieceBytesW-1:0] head_bytes;
  logic          [    Lanes-1:0]                  head_fail;
  logic          [    Lanes-1:0]                  head_last;
  logic          [  CreditW-1:0]                  pop_count;
  logic                                           beat_valid;
  logic                                           beat_ready;
  beat_t                                          beat_in;
  beat_t                                          beat_out;
  logic                                           free_valid_q;
  logic          [     CtxW-1:0]                  free_ctx_q;
  logic                                           io_end_accepted;

  // The header port stays closed during reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Header queue
  sj_fifo #(
      .Width($bits(eg_hdr_t)),
      .Depth(EgressHeaderDepth)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_eg_hdr_valid && run_q),
      .in_ready (hdr_in_ready),
      .in_data  (ctx_eg_hdr),
      .out_valid(hdr_valid),
      .out_ready(hdr_pop),
      .out_data (hdr_head),
      .count    (unused_hdr_count)
  );

  assign eg_ctx_hdr_ready = run_q && hdr_in_ready;

  // Sequencer pieces and C_m
  sj_egress_merge #(
      .Lanes(Lanes)
  ) u_merge (
      .seq_eg_valid(seq_eg_valid),
      .seq_eg_piece(seq_eg_piece),
      .cts_eg_valid(cts_eg_valid),
      .cts_eg_piece(cts_eg_piece),
      .merge_valid (merge_valid),
      .merge_piece (merge_piece)
  );

  // Pack arriving pieces from index 0. Piece contexts are only compared with
  // the header, by the bound checker.
  always_comb begin
    in_count  = '0;
    in_pieces = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      unused_piece_ctx[lane] = merge_piece[lane].ctx;
      for (int slot = 0; slot < Lanes; slot++) begin
        if (merge_valid[lane] && (in_count == CreditW'(slot))) begin
          in_pieces[slot] = '{
              data: merge_piece[lane].data,
              bytes: merge_piece[lane].bytes,
              fail: merge_piece[lane].fail,
              chunk_last: merge_piece[lane].chunk_last
          };
        end
      end
      in_count = in_count + CreditW'(merge_valid[lane]);
    end
  end

  // Egress buffer
  sj_egress_buf #(
      .Lanes(Lanes),
      .Depth(EgressDepth),
      .Width(StoredW)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_count  (in_count),
      .in_data   (in_pieces),
      .head_valid(head_valid),
      .head_data (head_pieces),
      .pop_count (pop_count),
      .credit    (eg_seq_credit)
  );

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      head_data[lane]  = head_pieces[lane].data;
      head_bytes[lane] = head_pieces[lane].bytes;
      head_fail[lane]  = head_pieces[lane].fail;
      head_last[lane]  = head_pieces[lane].chunk_last;
    end
  end

  // Packer
  sj_egress_pack #(
      .Lanes(Lanes)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(head_valid),
      .head_data (head_data),
      .head_bytes(head_bytes),
      .head_fail (head_fail),
      .head_last (head_last),
      .pop_count (pop_count),
      .hdr_valid (hdr_valid),
      .hdr_pop   (hdr_pop),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data (beat_in.data),
      .beat_last (beat_in.last),
      .beat_error(beat_in.error)
  );

  assign beat_in.ctx    = hdr_head.ctx;
  assign beat_in.bytes  = hdr_head.bytes;
  assign beat_in.io_end = hdr_head.io_end;

  // Output register
  sj_skid #(
      .Width(BeatWordW)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat_in),
      .out_valid(m_tvalid),
      .out_ready(m_tready),
      .out_data (beat_out)
  );

  assign m_tdata         = beat_out.data;
  assign m_tlast         = beat_out.last;
  assign m_tuser_ctx     = beat_out.ctx;
  assign m_tuser_bytes   = beat_out.bytes;
  assign m_tuser_error   = beat_out.error;
  assign m_tuser_io_end  = beat_out.io_end;

  // Context free, one cycle after the I/O-end beat is accepted
  assign io_end_accepted = m_tvalid && m_tready && m_tlast && m_tuser_io_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_ctx_q   <= '0;
    end else begin
      free_valid_q <= io_end_accepted;
      if (io_end_accepted) begin
        free_ctx_q <= m_tuser_ctx;
      end
    end
  end

  assign eg_ctx_free_valid = free_valid_q;
  assign eg_ctx_free_ctx   = free_ctx_q;

endmodule
