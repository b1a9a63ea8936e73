// AXI4-Stream slave of one direction with the framing checks, the ingress
// register and the chunk header queue. Every accepted beat is registered with
// its failed and chunk-end bits and written into the chunk buffer in the next
// cycle. The first beat of a chunk also registers its header, which goes to
// the planner directly when the header queue is empty. After an early tlast
// we insert the missing beats as failed zero beats with s_tready low, so the
// chunk always holds the beats its byte count declares. With TweakSlot set we
// also close for one cycle whenever the tweak generator asks for a bubble.
module sj_ing_port
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    parameter bit TweakSlot = 1'b0,
    localparam int BeatW = Lanes * BlockW,
    localparam int BeatBytes = BeatW / 8,
    localparam int BeatShift = $clog2(BeatBytes),
    localparam int BeatCountW = ChunkBytesW - BeatShift + 1,
    localparam int HdrCountW = $clog2(HeaderQueueDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_tvalid,
    output logic                   s_tready,
    input  logic [      BeatW-1:0] s_tdata,
    input  logic                   s_tlast,
    input  logic [       CtxW-1:0] s_tuser_ctx,
    input  logic [ChunkBytesW-1:0] s_tuser_bytes,

    // Bubble request from the tweak generator, used when TweakSlot is set
    input logic twk_ing_bubble,

    // Chunk buffer space and the registered beat
    input  logic             cbuf_port_space,
    output logic             port_cbuf_reserve,
    output logic             port_cbuf_valid,
    output logic [BeatW-1:0] port_cbuf_data,
    output logic             port_cbuf_failed,
    output logic             port_cbuf_last,

    output logic       ing_ctx_hdr_valid,
    input  logic       ctx_ing_hdr_ready,
    output chunk_hdr_t ing_ctx_hdr,

    output logic     ing_reg_err_valid,
    output err_rpt_t ing_reg_err
);

  localparam logic [ChunkBytesW-1:0] MaxBytes = ChunkBytesW'(MaxChunkBytes);

  // Chunk state
  logic in_chunk_q;
  logic [CtxW-1:0] chunk_ctx_q;
  logic [ChunkBytesW-1:0] chunk_bytes_q;
  logic [BeatCountW-1:0] beats_left_q;
  logic reported_q;
  logic filling_q;
  logic bubble_q;

  // Ingress register
  logic beat_valid_q;
  logic [BeatW-1:0] beat_data_q;
  logic beat_failed_q;
  logic beat_last_q;

  logic hdr_valid_q;
  chunk_hdr_t hdr_q;

  logic err_valid_q;
  logic [CtxW-1:0] err_ctx_q;

  // Header queue
  logic hdrq_in_valid;
  // Unused here because s_tready already counts the headers. The bound
  // checker reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic hdrq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hdrq_out_valid;
  logic hdrq_out_ready;
  chunk_hdr_t hdrq_out;
  logic [HdrCountW-1:0] hdrq_count;
  logic hdr_room;

  logic accept;
  logic fill;
  logic first;
  logic bad;
  logic [BeatCountW-1:0] first_beats_left;
  logic expect_last;
  logic side_changed;
  logic early_last;
  logic missing_last;
  logic beat_failed;
  logic chunk_end;
  logic framing_error;

  // Tweak bubble. The request leaves a flop of the generator and lands in
  // ours, so s_tready still depends on our own flops alone.
  if (TweakSlot) begin : g_bubble
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bubble_q <= 1'b0;
      end else begin
        bubble_q <= twk_ing_bubble;
      end
    end
  end else begin : g_no_bubble
    logic unused_bubble;
    assign bubble_q = 1'b0;
    assign unused_bubble = twk_ing_bubble;
  end

  // Acceptance
  assign hdr_room = (HdrCountW'(hdr_valid_q) + hdrq_count) < HdrCountW'(HeaderQueueDepth);
  // The port is closed while rst_n is low and open in the first cycle after
  // it, so the reset input gates s_tready directly
  assign s_tready = rst_n && !filling_q && !bubble_q && cbuf_port_space && (in_chunk_q || hdr_room);
  assign accept = s_tvalid && s_tready;
  // A zero beat inserted in the bubble would meet the tweak encryption at
  // lane 0 just like a taken beat, so the fill waits as well
  assign fill = filling_q && !bubble_q && cbuf_port_space;
  assign port_cbuf_reserve = accept || fill;

  // Framing checks of the beat at the port
  assign first = !in_chunk_q;
  assign bad = (s_tuser_bytes == '0) || (s_tuser_bytes > MaxBytes);
  assign first_beats_left = BeatCountW'((s_tuser_bytes - 1'b1) >> BeatShift);
  assign expect_last = first ? (bad || first_beats_left == '0) : (beats_left_q == BeatCountW'(1));
  assign side_changed = !first && (s_tuser_ctx != chunk_ctx_q || s_tuser_bytes != chunk_bytes_q);
  assign early_last = s_tlast && !expect_last;
  assign missing_last = !s_tlast && expect_last && !(first && bad);
  assign beat_failed = (first && bad) || early_last || missing_last || side_changed;
  assign chunk_end = expect_last || s_tlast;
  assign framing_error = accept && beat_failed && (first || !reported_q);

  // Chunk tracking and zero fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chunk_q    <= 1'b0;
      chunk_ctx_q   <= '0;
      chunk_bytes_q <= '0;
      beats_left_q  <= '0;
      reported_q    <= 1'b0;
      filling_q     <= 1'b0;
    end else begin
      if (accept) begin
        if (first) begin
          chunk_ctx_q   <= s_tuser_ctx;
          chunk_bytes_q <= s_tuser_bytes;
        end
        in_chunk_q <= !chunk_end;
        beats_left_q <= first ? (bad ? '0 : first_beats_left) : beats_left_q - 1'b1;
        reported_q <= first ? beat_failed : reported_q || beat_failed;
        filling_q <= early_last;
      end else if (fill) begin
        beats_left_q <= beats_left_q - 1'b1;
        filling_q <= beats_left_q != BeatCountW'(1);
      end
    end
  end

  // Ingress register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      hdr_valid_q  <= 1'b0;
      err_valid_q  <= 1'b0;
    end else begin
      beat_valid_q <= accept || fill;
      hdr_valid_q  <= accept && first;
      err_valid_q  <= framing_error;
    end
  end

  always_ff @(posedge clk) begin
    if (accept || fill) begin
      beat_data_q   <= fill ? '0 : s_tdata;
      beat_failed_q <= fill || beat_failed;
      beat_last_q   <= fill ? (beats_left_q == BeatCountW'(1)) : expect_last;
    end
    if (accept && first) begin
      hdr_q.ctx   <= s_tuser_ctx;
      hdr_q.bytes <= bad ? ChunkBytesW'(BeatBytes) : s_tuser_bytes;
      hdr_q.bad   <= bad;
    end
    if (framing_error) begin
      err_ctx_q <= first ? s_tuser_ctx : chunk_ctx_q;
    end
  end

  assign port_cbuf_valid = beat_valid_q;
  assign port_cbuf_data = beat_data_q;
  assign port_cbuf_failed = beat_failed_q;
  assign port_cbuf_last = beat_last_q;

  assign ing_reg_err_valid = err_valid_q;
  assign ing_reg_err.ctx = err_ctx_q;
  assign ing_reg_err.code = ErrFraming;

  // Header queue, bypassed when empty
  assign ing_ctx_hdr_valid = hdrq_out_valid || hdr_valid_q;
  assign ing_ctx_hdr = hdrq_out_valid ? hdrq_out : hdr_q;
  assign hdrq_out_ready = ctx_ing_hdr_ready;
  assign hdrq_in_valid = hdr_valid_q && (hdrq_out_valid || !ctx_ing_hdr_ready);

  sj_fifo #(
      .Width($bits(chunk_hdr_t)),
      .Depth(HeaderQueueDepth)
  ) u_hdr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdrq_in_valid),
      .in_ready (hdrq_in_ready),
      .in_data  (hdr_q),
      .out_valid(hdrq_out_valid),
      .out_ready(hdrq_out_ready),
      .out_data (hdrq_out),
      .count    (hdrq_count)
  );

endmodule
