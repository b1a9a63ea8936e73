// Port-level invariants of sj_top
module sj_top_chk
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    localparam int BeatW = Lanes * BlockW,
    localparam int BeatBytes = BeatW / 8,
    localparam int BeatBytesW = $clog2(BeatBytes)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enc_in_tready,
    input logic                   dec_in_tready,
    input logic                   enc_out_tvalid,
    input logic                   enc_out_tready,
    input logic [      BeatW-1:0] enc_out_tdata,
    input logic                   enc_out_tlast,
    input logic [       CtxW-1:0] enc_out_tuser_ctx,
    input logic [ChunkBytesW-1:0] enc_out_tuser_bytes,
    input logic                   enc_out_tuser_error,
    input logic                   enc_out_tuser_io_end,
    input logic                   dec_out_tvalid,
    input logic                   dec_out_tready,
    input logic [      BeatW-1:0] dec_out_tdata,
    input logic                   dec_out_tlast,
    input logic [       CtxW-1:0] dec_out_tuser_ctx,
    input logic [ChunkBytesW-1:0] dec_out_tuser_bytes,
    input logic                   dec_out_tuser_error,
    input logic                   dec_out_tuser_io_end,
    input logic                   desc_ready,
    input logic                   psel,
    input logic                   penable,
    input logic                   pready,
    input logic                   irq
);

  // Largest egress chunk: 4096 new bytes, 15 open ones and a held block
  localparam int MaxEgressBytes = MaxChunkBytes + 2 * (BlockW / 8) - 1;

  typedef struct packed {
    logic [CtxW-1:0]        ctx;
    logic [ChunkBytesW-1:0] bytes;
    logic                   io_end;
  } side_t;

  // Nothing is accepted and nothing is offered in reset. The reset is sampled as data here on
  // purpose, which the lint rule for mixed reset use does not know.
  /* verilator lint_off SYNCASYNCNET */
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
    !enc_in_tready && !dec_in_tready && !desc_ready && !pready &&
    !enc_out_tvalid && !dec_out_tvalid && !irq);
  /* verilator lint_on SYNCASYNCNET */

  // Both data ports accept in the first cycle after reset
  ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> enc_in_tready && dec_in_tready);

  // Every APB access has exactly one wait state
  apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && $past(psel && !penable) |-> !pready);
  apb_ready_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && $past(psel && penable && !pready) |-> pready);

  // Checks of one egress stream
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

  // Encrypt egress
  logic                               enc_out_fire;
  logic  [BeatW+CtxW+ChunkBytesW+2:0] enc_out_beat;
  logic                               enc_in_chunk_q;
  side_t                              enc_side_q;
  logic  [             ChunkBytesW:0] enc_beat_q;

  assign enc_out_fire = enc_out_tvalid && enc_out_tready;
  assign enc_out_beat = {
    enc_out_tdata,
    enc_out_tlast,
    enc_out_tuser_ctx,
    enc_out_tuser_bytes,
    enc_out_tuser_error,
    enc_out_tuser_io_end
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_chunk_q <= 1'b0;
      enc_side_q     <= '0;
      enc_beat_q     <= '0;
    end else if (enc_out_fire) begin
      enc_in_chunk_q <= !enc_out_tlast;
      enc_side_q     <= {enc_out_tuser_ctx, enc_out_tuser_bytes, enc_out_tuser_io_end};
      enc_beat_q     <= enc_out_tlast ? '0 : enc_beat_q + 1'b1;
    end
  end

  enc_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_tvalid && !enc_out_tready |=> enc_out_tvalid && $stable(
      enc_out_beat
  ));

  enc_out_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_tvalid |-> enc_out_tuser_bytes != '0 &&
    int'(enc_out_tuser_bytes) <= MaxEgressBytes);

  enc_out_side_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_tvalid && enc_in_chunk_q |->
    enc_side_q == {enc_out_tuser_ctx, enc_out_tuser_bytes, enc_out_tuser_io_end});

  enc_out_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_tvalid |-> enc_out_tlast == (enc_beat_q + 1'b1 == beats_of(
      enc_out_tuser_bytes
  )));

  enc_out_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_tvalid && enc_out_tlast |-> tail_zero(
      enc_out_tdata, enc_out_tuser_bytes
  ));

  // A failed piece never carries plaintext. Failures run to the end of their chunk, so every
  // beat after one with the error flag is failed whole. The first such beat can start with
  // good bytes, because a tail shifts pieces against the beats, so sj_top_fail_chk checks it
  // from the piece layout.
  logic enc_err_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_err_seen_q <= 1'b0;
    end else if (enc_out_fire) begin
      enc_err_seen_q <= !enc_out_tlast && (enc_err_seen_q || enc_out_tuser_error);
    end
  end

  enc_out_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_tvalid && enc_err_seen_q |-> enc_out_tuser_error && enc_out_tdata == '0);

  // Decrypt egress
  logic                               dec_out_fire;
  logic  [BeatW+CtxW+ChunkBytesW+2:0] dec_out_beat;
  logic                               dec_in_chunk_q;
  side_t                              dec_side_q;
  logic  [             ChunkBytesW:0] dec_beat_q;

  assign dec_out_fire = dec_out_tvalid && dec_out_tready;
  assign dec_out_beat = {
    dec_out_tdata,
    dec_out_tlast,
    dec_out_tuser_ctx,
    dec_out_tuser_bytes,
    dec_out_tuser_error,
    dec_out_tuser_io_end
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_in_chunk_q <= 1'b0;
      dec_side_q     <= '0;
      dec_beat_q     <= '0;
    end else if (dec_out_fire) begin
      dec_in_chunk_q <= !dec_out_tlast;
      dec_side_q     <= {dec_out_tuser_ctx, dec_out_tuser_bytes, dec_out_tuser_io_end};
      dec_beat_q     <= dec_out_tlast ? '0 : dec_beat_q + 1'b1;
    end
  end

  dec_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_tvalid && !dec_out_tready |=> dec_out_tvalid && $stable(
      dec_out_beat
  ));

  dec_out_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_tvalid |-> dec_out_tuser_bytes != '0 &&
    int'(dec_out_tuser_bytes) <= MaxEgressBytes);

  dec_out_side_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_tvalid && dec_in_chunk_q |->
    dec_side_q == {dec_out_tuser_ctx, dec_out_tuser_bytes, dec_out_tuser_io_end});

  dec_out_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_tvalid |-> dec_out_tlast == (dec_beat_q + 1'b1 == beats_of(
      dec_out_tuser_bytes
  )));

  dec_out_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_tvalid && dec_out_tlast |-> tail_zero(
      dec_out_tdata, dec_out_tuser_bytes
  ));

  logic dec_err_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_err_seen_q <= 1'b0;
    end else if (dec_out_fire) begin
      dec_err_seen_q <= !dec_out_tlast && (dec_err_seen_q || dec_out_tuser_error);
    end
  end

  dec_out_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_tvalid && dec_err_seen_q |-> dec_out_tuser_error && dec_out_tdata == '0);

endmodule

bind sj_top sj_top_chk #(.Lanes(Lanes)) u_top_chk (.*);
