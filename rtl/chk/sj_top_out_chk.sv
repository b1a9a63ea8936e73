// Rules of one egress stream of sj_top
module sj_top_out_chk
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    localparam int BeatW = Lanes * BlockW,
    localparam int BeatBytes = BeatW / 8,
    localparam int BeatBytesW = $clog2(BeatBytes)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_tvalid,
    input logic                   out_tready,
    input logic [      BeatW-1:0] out_tdata,
    input logic                   out_tlast,
    input logic [       CtxW-1:0] out_tuser_ctx,
    input logic [ChunkBytesW-1:0] out_tuser_bytes,
    input logic                   out_tuser_error,
    input logic                   out_tuser_io_end
);

  // Largest egress chunk: 4096 new bytes, 15 open ones and a held block
  localparam int MaxEgressBytes = MaxChunkBytes + 2 * (BlockW / 8) - 1;

  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [ChunkBytesW-1:0] bytes;
    logic                   io_end;
  } side_t;

  function automatic logic tail_zero(input logic [BeatW-1:0] data,
                                     input logic [ChunkBytesW-1:0] bytes);
    logic [BeatBytesW-1:0] used;
    used = bytes[BeatBytesW-1:0];
    tail_zero = 1'b1;
    for (int i = 0; i < BeatBytes; i++) begin
      if (used != '0 && i >= int'(used) && data[8*i+:8] != 8'd0) tail_zero = 1'b0;
    end
  endfunction

  function automatic logic [ChunkBytesW:0] beats_of(input logic [ChunkBytesW-1:0] bytes);
    beats_of = ({1'b0, bytes} + (ChunkBytesW + 1)'(BeatBytes - 1)) >> BeatBytesW;
  endfunction

  // Chunk tracking
  logic                               out_fire;
  logic  [BeatW+CtxW+ChunkBytesW+2:0] out_beat;
  logic                               in_chunk_q;
  side_t                              side_q;
  logic  [             ChunkBytesW:0] beat_q;

  assign out_fire = out_tvalid && out_tready;
  assign out_beat = {
    out_tdata, out_tlast, out_tuser_ctx, out_tuser_bytes, out_tuser_error, out_tuser_io_end
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chunk_q <= 1'b0;
      side_q     <= '0;
      beat_q     <= '0;
    end else if (out_fire) begin
      in_chunk_q <= !out_tlast;
      side_q     <= {out_tuser_ctx, out_tuser_bytes, out_tuser_io_end};
      beat_q     <= out_tlast ? '0 : beat_q + 1'b1;
    end
  end

  // Framing
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_beat
  ));

  out_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid |-> out_tuser_bytes != '0 && int'(out_tuser_bytes) <= MaxEgressBytes);

  out_side_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && in_chunk_q |-> side_q == {out_tuser_ctx, out_tuser_bytes, out_tuser_io_end});

  out_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid |-> out_tlast == (beat_q + 1'b1 == beats_of(
      out_tuser_bytes
  )));

  out_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && out_tlast |-> tail_zero(
      out_tdata, out_tuser_bytes
  ));

  // A failed piece never carries plaintext. Failures run to the end of their chunk, so every
  // beat after one with the error flag is failed whole. The first such beat can start with
  // good bytes, because a tail shifts pieces against the beats, so sj_top_fail_chk checks it
  // from the piece layout.
  logic err_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_seen_q <= 1'b0;
    end else if (out_fire) begin
      err_seen_q <= !out_tlast && (err_seen_q || out_tuser_error);
    end
  end

  out_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_tvalid && err_seen_q |-> out_tuser_error && out_tdata == '0);

endmodule
