// Chunk header contract, ingress to planner
`include "sj_contract.svh"

module sj_hdr_contract
  import sj_pkg::*;
#(
    parameter  bit Assume    = 1'b0,
    parameter  int Lanes     = 1,
    localparam int BeatBytes = Lanes * BlockW / 8,
    localparam int BeatsW    = ChunkBytesW - $clog2(BeatBytes) + 1,
    localparam int Depth     = HeaderQueueDepth,
    localparam int CountW    = $clog2(Depth + 1),
    localparam int IndexW    = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_tvalid,
    input logic                   s_tready,
    input logic                   s_tlast,
    input logic [       CtxW-1:0] s_tuser_ctx,
    input logic [ChunkBytesW-1:0] s_tuser_bytes,

    input logic       ing_ctx_hdr_valid,
    input logic       ctx_ing_hdr_ready,
    input chunk_hdr_t ing_ctx_hdr,

    output logic [CountW-1:0] hdr_pending
);

  // Chunk framing at the stream port
  logic                    accept;
  logic                    first;
  logic                    bad;
  logic       [BeatsW-1:0] beats_left;
  logic                    chunk_end;
  logic                    in_chunk_q;
  logic       [BeatsW-1:0] beats_left_q;
  chunk_hdr_t              port_hdr;

  assign accept = s_tvalid && s_tready;
  assign first = !in_chunk_q;
  assign bad = (s_tuser_bytes == '0) || (s_tuser_bytes > ChunkBytesW'(MaxChunkBytes));
  assign beats_left = !first ? beats_left_q : bad ? BeatsW'(1) :
      BeatsW'((32'(s_tuser_bytes) + BeatBytes - 1) / BeatBytes);
  assign chunk_end = s_tlast || beats_left == BeatsW'(1);

  assign port_hdr.ctx = s_tuser_ctx;
  assign port_hdr.bytes = bad ? ChunkBytesW'(BeatBytes) : s_tuser_bytes;
  assign port_hdr.bad = bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chunk_q   <= 1'b0;
      beats_left_q <= '0;
    end else if (accept) begin
      in_chunk_q   <= !chunk_end;
      beats_left_q <= beats_left - 1'b1;
    end
  end

  // Headers owed, oldest first
  chunk_hdr_t              owed_q        [Depth];
  logic       [IndexW-1:0] owed_rd_q;
  logic       [IndexW-1:0] owed_wr_q;
  logic       [CountW-1:0] owed_count_q;
  logic                    hdr_take;
  logic                    chunk_start;
  logic                    stalled_q;
  chunk_hdr_t              stalled_hdr_q;

  assign hdr_take = ing_ctx_hdr_valid && ctx_ing_hdr_ready;
  assign chunk_start = accept && first;
  assign hdr_pending = owed_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_rd_q    <= '0;
      owed_wr_q    <= '0;
      owed_count_q <= '0;
      stalled_q    <= 1'b0;
    end else begin
      if (chunk_start) begin
        owed_wr_q <= owed_wr_q + 1'b1;
      end
      if (hdr_take) begin
        owed_rd_q <= owed_rd_q + 1'b1;
      end
      owed_count_q <= owed_count_q + CountW'(chunk_start) - CountW'(hdr_take);
      stalled_q <= ing_ctx_hdr_valid && !ctx_ing_hdr_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_start) begin
      owed_q[owed_wr_q] <= port_hdr;
    end
    stalled_hdr_q <= ing_ctx_hdr;
  end

  // Properties
  `SJ_CONTRACT(hdr_after_its_chunk, !hdr_take || owed_count_q != '0)
  `SJ_CONTRACT(hdr_in_chunk_order, !hdr_take || ing_ctx_hdr == owed_q[owed_rd_q])
  `SJ_CONTRACT(hdr_owed_bound, 32'(owed_count_q) + 32'(chunk_start) <= Depth)
  `SJ_CONTRACT(hdr_held_while_stalled,
               !stalled_q || (ing_ctx_hdr_valid && ing_ctx_hdr == stalled_hdr_q))
  `SJ_CONTRACT(
      hdr_bad_is_one_beat,
      !ing_ctx_hdr_valid || !ing_ctx_hdr.bad || ing_ctx_hdr.bytes == ChunkBytesW'(BeatBytes))
  `SJ_CONTRACT(
      hdr_bytes_in_range,
      !ing_ctx_hdr_valid || (ing_ctx_hdr.bytes != '0 && ing_ctx_hdr.bytes <= ChunkBytesW'(MaxChunkBytes)))

endmodule
