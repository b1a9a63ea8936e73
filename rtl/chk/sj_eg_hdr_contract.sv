// Contract of the egress chunk header port (ctx_eg_hdr). Every chunk whose
// egress byte count is nonzero gets exactly one header, taken no later than
// the chunk's first segment, with the chunk's context, count and io_end. The
// chunk inputs come from the segment contract, which follows each context's
// place in its I/O.
`include "sj_contract.svh"

module sj_eg_hdr_contract
  import sj_pkg::*;
#(
    parameter  bit Assume     = 1'b0,
    parameter  bit Chunks     = 1'b1,
    parameter  int ChunkDepth = 8,
    localparam int ChunkCntW  = $clog2(ChunkDepth) + 1,
    localparam int EgBytesW   = ChunkBytesW + 1
) (
    input logic clk,
    input logic rst_n,

    // Egress headers
    input logic    hdr_valid,
    input logic    hdr_ready,
    input eg_hdr_t hdr,

    // Chunks as the segment contract sees them
    input logic                 chunk_begin,
    input logic                 chunk_done,
    input logic [     CtxW-1:0] chunk_ctx,
    input logic [ EgBytesW-1:0] chunk_eg_bytes,
    input logic                 chunk_io_end,
    input logic [ChunkCntW-1:0] chunks_open
);

  localparam int PtrW = (ChunkDepth > 1) ? $clog2(ChunkDepth) : 1;

  logic hdr_fire;

  assign hdr_fire = hdr_valid && hdr_ready;

  // Headers taken and not yet matched with their chunk
  eg_hdr_t taken_q[ChunkDepth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [ChunkCntW-1:0] count_q;
  logic [ChunkCntW-1:0] count_now;
  eg_hdr_t head;
  logic ready_at_begin_q;
  logic ready_at_begin;
  logic due;
  logic match;

  assign count_now = count_q + ChunkCntW'(hdr_fire);
  assign head = (count_q == '0) ? hdr : taken_q[rd_ptr_q];
  assign ready_at_begin = chunk_begin ? count_now != '0 : ready_at_begin_q;
  assign due = chunk_done && chunk_eg_bytes != '0;
  assign match = head.ctx == chunk_ctx && EgBytesW'(head.bytes) == chunk_eg_bytes &&
                 head.io_end == chunk_io_end;

  // Port rules
  logic wait_q;
  eg_hdr_t hdr_wait_q;

  `SJ_CONTRACT(eg_hdr_held, !wait_q || (hdr_valid && hdr == hdr_wait_q))
  `SJ_CONTRACT(eg_hdr_nonzero, !hdr_valid || hdr.bytes != '0)

  // One header per chunk with egress bytes, in chunk order, before the
  // chunk's first segment. A receiver without the segment contract beside
  // it sets Chunks to 0 and keeps the port rules only.
  if (Chunks) begin : g_chunks
    `SJ_CONTRACT(eg_hdr_before_chunk, !due || ready_at_begin)
    `SJ_CONTRACT(eg_hdr_of_chunk, !due || (count_now != '0 && match))
    `SJ_CONTRACT(eg_hdr_no_extra, count_now <= chunks_open)
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= hdr_valid && !hdr_ready;
    end
  end

  always_ff @(posedge clk) begin
    hdr_wait_q <= hdr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q         <= '0;
      rd_ptr_q         <= '0;
      count_q          <= '0;
      ready_at_begin_q <= 1'b0;
    end else begin
      if (hdr_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (due) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_now - ChunkCntW'(due);
      if (chunk_begin) begin
        ready_at_begin_q <= count_now != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      taken_q[wr_ptr_q] <= hdr;
    end
  end

endmodule
