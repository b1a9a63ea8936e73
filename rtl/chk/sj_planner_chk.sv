// Handshake, segment and ordering checks for sj_planner
module sj_planner_chk
  import sj_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ing_ctx_hdr_valid,
    input logic                        ctx_ing_hdr_ready,
    input chunk_hdr_t                  ing_ctx_hdr,
    input logic                        seg_valid,
    input logic                        ing_ctx_seg_ready,
    input seg_t                        ctx_ing_seg,
    input logic                        ctx_eg_hdr_valid,
    input logic                        eg_ctx_hdr_ready,
    input eg_hdr_t                     ctx_eg_hdr,
    input logic                        ctx_twk_req_valid,
    input logic                        twk_ctx_req_ready,
    input tweak_req_t                  ctx_twk_req,
    input logic                        push,
    input logic                        cutting,
    input seg_t                        seg,
    input logic       [UnitBytesW-1:0] unit_left,
    input logic       [           1:0] hdr_credit_q,
    input logic       [           1:0] twk_credit_q,
    input logic       [           1:0] seg_count,
    input logic                        needs_hdr,
    input logic                        count_load,
    input logic                        count_start,
    input logic                        count_busy,
    input logic                        count_valid
);

  localparam int QueueDepth = 8;
  localparam int QueuePtrW = $clog2(QueueDepth);
  localparam int SumW = ChunkBytesW + 1;

  logic hdr_fire;
  logic seg_fire;
  logic twk_fire;

  assign hdr_fire = ing_ctx_hdr_valid && ctx_ing_hdr_ready;
  assign seg_fire = seg_valid && ing_ctx_seg_ready;
  assign twk_fire = ctx_twk_req_valid && twk_ctx_req_ready;

  // Handshakes
  seg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_valid && !ing_ctx_seg_ready |=> seg_valid && $stable(
      ctx_ing_seg
  ));

  eg_hdr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_eg_hdr_valid && !eg_ctx_hdr_ready |=> ctx_eg_hdr_valid && $stable(
      ctx_eg_hdr
  ));

  twk_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_twk_req_valid && !twk_ctx_req_ready |=> ctx_twk_req_valid && $stable(
      ctx_twk_req
  ));

  // Header byte counts in chunk order, and the running segment sum
  logic [ChunkBytesW-1:0] bytes_q[QueueDepth];
  logic [QueuePtrW-1:0] wr_ptr_q;
  logic [QueuePtrW-1:0] rd_ptr_q;
  logic [QueuePtrW:0] count_q;
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] sum_now;

  assign sum_now = sum_q + SumW'(ctx_ing_seg.seg_bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      sum_q    <= '0;
    end else begin
      if (hdr_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (seg_fire && ctx_ing_seg.chunk_last) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (QueuePtrW + 1)'(hdr_fire) -
                 (QueuePtrW + 1)'(seg_fire && ctx_ing_seg.chunk_last);
      if (seg_fire) begin
        sum_q <= ctx_ing_seg.chunk_last ? '0 : sum_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      bytes_q[wr_ptr_q] <= ing_ctx_hdr.bytes;
    end
  end

  chunks_in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_q < (QueuePtrW + 1)'(QueueDepth));

  segment_has_a_header :
  assert property (@(posedge clk) disable iff (!rst_n) seg_fire |-> count_q != '0);

  chunk_first_opens_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire |-> ctx_ing_seg.chunk_first == (sum_q == '0));

  segments_add_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.chunk_last |-> sum_now == SumW'(bytes_q[rd_ptr_q]));

  no_empty_segment :
  assert property (@(posedge clk) disable iff (!rst_n) seg_fire |-> ctx_ing_seg.seg_bytes != '0);

  // One unit start per segment: past its unit's end a segment carries fewer
  // bytes than a block, and it pops a tweak only where a unit begins
  one_unit_per_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && cutting |-> UnitBytesW'(seg.seg_bytes) <= unit_left + UnitBytesW'(15));

  pop_only_at_unit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.tq_pop |-> ctx_ing_seg.unit_begin && !ctx_ing_seg.fail);

  idle_segment_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.idle |->
      ctx_ing_seg.chunk_first && ctx_ing_seg.chunk_last && ctx_ing_seg.flush &&
      ctx_ing_seg.fail && !ctx_ing_seg.unit_begin && ctx_ing_seg.open_bytes == '0);

  // A unit's tweak is requested before its tq_pop segment leaves
  logic [4:0] owed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 5'(twk_fire) - 5'(seg_fire && ctx_ing_seg.tq_pop);
    end
  end

  tweak_requested_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.tq_pop |-> owed_q != '0);

  tweak_matches_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    twk_fire |-> !ctx_twk_req.first && ctx_twk_req.block == '0 && !ctx_twk_req.fail);

  // Every credit belongs to a segment still in the segment queue
  header_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_credit_q <= seg_count);

  tweak_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) twk_credit_q <= seg_count);

  // A stealing chunk's count is ready within ten cycles of its first
  // segment, and its header never meets a first segment's header
  logic [3:0] count_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_age_q <= '0;
    end else if (count_start) begin
      count_age_q <= '0;
    end else if (count_busy && !count_valid && count_age_q != '1) begin
      count_age_q <= count_age_q + 1'b1;
    end
  end

  count_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_busy && !count_valid |-> count_age_q < 4'd9);

  count_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) count_load |-> !count_busy);

  late_header_alone :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> !(push && needs_hdr));

  eg_bytes_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_eg_hdr_valid |-> ctx_eg_hdr.bytes != '0);

  // Stealing flags
  logic out_seen_q;
  logic [(1 << CtxW)-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seen_q <= 1'b0;
      held_q     <= '0;
    end else if (seg_fire) begin
      out_seen_q <= !ctx_ing_seg.chunk_last && (out_seen_q || ctx_ing_seg.out_last);
      if (ctx_ing_seg.tail) begin
        held_q[ctx_ing_seg.ctx] <= 1'b0;
      end else if (ctx_ing_seg.hold) begin
        held_q[ctx_ing_seg.ctx] <= 1'b1;
      end
    end
  end

  out_last_once_per_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.out_last |-> !out_seen_q);

  tail_is_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.tail |-> ctx_ing_seg.flush);

  stealing_not_on_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.idle |-> !ctx_ing_seg.hold && !ctx_ing_seg.tail);

  last_piece_at_chunk_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && ctx_ing_seg.chunk_last && !ctx_ing_seg.last_piece |->
      !ctx_ing_seg.flush && !ctx_ing_seg.unit_begin && !ctx_ing_seg.hold);

  tail_before_next_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && held_q[ctx_ing_seg.ctx] && !ctx_ing_seg.idle |-> !ctx_ing_seg.unit_begin);

  held_has_no_second_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_fire && held_q[ctx_ing_seg.ctx] && !ctx_ing_seg.idle |-> !ctx_ing_seg.hold);

endmodule

bind sj_planner sj_planner_chk u_planner_chk (
    .*,
    .cutting(mode == ModeCut)
);
