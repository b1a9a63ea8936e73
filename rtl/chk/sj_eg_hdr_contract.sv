// Contract of the egress chunk header port (ctx_eg_hdr). Every chunk whose
// egress byte count is nonzero gets exactly one header, in chunk order, with
// the chunk's context, count and io_end. A chunk's header is taken no later
// than its first segment, except for a stealing chunk, whose header may
// follow. Once such a header has been owed for LateCycles cycles since the
// chunk's first segment, the port offers a header until it is taken. The
// chunk inputs come from the segment contract, which follows each context's
// place in its I/O.
`include "sj_contract.svh"

module sj_eg_hdr_contract
  import sj_pkg::*;
#(
    parameter  bit Assume     = 1'b0,
    parameter  bit Chunks     = 1'b1,
    parameter  int ChunkDepth = 8,
    parameter  int LateCycles = 10,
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
    input logic                 chunk_hdr_late,
    input logic [ChunkCntW-1:0] chunks_open
);

  localparam int PtrW = (ChunkDepth > 1) ? $clog2(ChunkDepth) : 1;
  localparam int AgeW = $clog2(LateCycles + 1);

  // A queue entry is a header taken ahead of its chunk or, while owed_q is
  // set, a stealing chunk that has ended without its header. Headers come in
  // chunk order, so the queue never holds both.
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [EgBytesW-1:0] bytes;
    logic                io_end;
    logic [AgeW-1:0]     age;
  } entry_t;

  logic hdr_fire;
  logic due;

  assign hdr_fire = hdr_valid && hdr_ready;
  assign due = chunk_done && chunk_eg_bytes != '0;

  entry_t queue_q[ChunkDepth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [ChunkCntW-1:0] count_q;
  logic owed_q;
  logic [AgeW-1:0] age_q;
  logic ready_at_begin_q;
  entry_t head;
  logic ahead;
  logic owed;
  logic hdr_here;
  logic [ChunkCntW-1:0] ahead_now;
  logic ready_at_begin;
  logic [AgeW-1:0] chunk_age;
  logic match_chunk;
  logic match_owed;

  assign head = queue_q[rd_ptr_q];
  assign ahead = !owed_q && count_q != '0;
  assign owed = owed_q && count_q != '0;
  assign hdr_here = ahead || (count_q == '0 && hdr_fire);
  assign ahead_now = (owed_q ? '0 : count_q) + ChunkCntW'(hdr_fire && !owed);
  assign ready_at_begin = chunk_begin ? ahead_now != '0 : ready_at_begin_q;
  assign chunk_age = chunk_begin ? '0 : age_q;

  // The chunk that is done against the header it finds, and a header taken
  // late against the oldest chunk that owes one
  always_comb begin
    eg_hdr_t found;
    found = ahead ? eg_hdr_t
'{ctx: head.ctx, bytes: ChunkBytesW'(head.bytes), io_end: head.io_end}
    : hdr;
    match_chunk = found.ctx == chunk_ctx && EgBytesW'(found.bytes) == chunk_eg_bytes &&
                  found.io_end == chunk_io_end;
    match_owed = hdr.ctx == head.ctx && EgBytesW'(hdr.bytes) == head.bytes &&
                 hdr.io_end == head.io_end;
  end

  // Port rules
  logic wait_q;
  eg_hdr_t hdr_wait_q;

  `SJ_CONTRACT(eg_hdr_held, !wait_q || (hdr_valid && hdr == hdr_wait_q))
  `SJ_CONTRACT(eg_hdr_nonzero, !hdr_valid || hdr.bytes != '0)

  // One header per chunk with egress bytes, in chunk order. A receiver
  // without the segment contract beside it sets Chunks to 0 and keeps the
  // port rules only.
  if (Chunks) begin : g_chunks
    `SJ_CONTRACT(eg_hdr_before_chunk, !due || chunk_hdr_late || ready_at_begin)
    `SJ_CONTRACT(eg_hdr_of_chunk, !due || (hdr_here ? match_chunk : chunk_hdr_late))
    `SJ_CONTRACT(eg_hdr_of_late_chunk, !(hdr_fire && owed) || match_owed)
    `SJ_CONTRACT(eg_hdr_no_extra, ahead_now <= chunks_open)
    `SJ_CONTRACT(eg_hdr_owed_bound,
                 !(due && !hdr_here) || (owed && hdr_fire) || count_q < ChunkCntW'(ChunkDepth))
    `SJ_CONTRACT(eg_hdr_late_offered, !(owed && head.age >= AgeW'(LateCycles)) || hdr_valid)
  end

  // Queue moves
  logic push_hdr;
  logic push_chunk;
  logic pop;

  assign push_hdr   = hdr_fire && !owed && !(count_q == '0 && due);
  assign push_chunk = due && !hdr_here;
  assign pop        = (due && ahead) || (hdr_fire && owed);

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
      owed_q           <= 1'b0;
      age_q            <= '0;
      ready_at_begin_q <= 1'b0;
    end else begin
      if (push_hdr || push_chunk) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + ChunkCntW'(push_hdr || push_chunk) - ChunkCntW'(pop);
      if (push_chunk) begin
        owed_q <= 1'b1;
      end else if (push_hdr) begin
        owed_q <= 1'b0;
      end
      if (chunk_begin || age_q != AgeW'(LateCycles)) begin
        age_q <= chunk_age + 1'b1;
      end
      if (chunk_begin) begin
        ready_at_begin_q <= ahead_now != '0;
      end
    end
  end

  // Ages of owed chunks stop at LateCycles, which is all the rule needs
  always_ff @(posedge clk) begin
    for (int i = 0; i < ChunkDepth; i++) begin
      if ((push_hdr || push_chunk) && wr_ptr_q == PtrW'(i)) begin
        queue_q[i] <= '{
            ctx: push_hdr ? hdr.ctx : chunk_ctx,
            bytes: push_hdr ? EgBytesW'(hdr.bytes) : chunk_eg_bytes,
            io_end: push_hdr ? hdr.io_end : chunk_io_end,
            age: (chunk_age == AgeW'(LateCycles)) ? chunk_age : chunk_age + 1'b1
        };
      end else if (queue_q[i].age != AgeW'(LateCycles)) begin
        queue_q[i].age <= queue_q[i].age + 1'b1;
      end
    end
  end

endmodule
