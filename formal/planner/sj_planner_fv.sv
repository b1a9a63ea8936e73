// Encrypt planner at four contexts, with headers under the ingress header
// contract and plan records under the intake rules
module sj_planner_fv
  import sj_pkg::*;
#(
    localparam int NumCtx     = 4,
    localparam int IndexW     = $clog2(NumCtx),
    localparam int ChunkDepth = 8,
    localparam int ChunkCntW  = $clog2(ChunkDepth) + 1,
    localparam int EgBytesW   = ChunkBytesW + 1,
    localparam int MaxIo      = 128
) (
    input logic clk,
    input logic rst_n,

    // Stream port of ingress, seen only by the header contract
    input logic                   s_tvalid,
    input logic                   s_tready,
    input logic                   s_tlast,
    input logic [       CtxW-1:0] s_tuser_ctx,
    input logic [ChunkBytesW-1:0] s_tuser_bytes,

    // Chunk headers
    input logic       hdr_valid,
    input chunk_hdr_t hdr,

    // Ready of the segment, egress header and tweak request ports
    input logic seg_ready,
    input logic eg_ready,
    input logic twk_ready,

    // Descriptor accepted by intake, with the layout of its I/O
    input logic                  accept,
    input logic [    IndexW-1:0] accept_ctx,
    input dir_e                  accept_dir,
    input logic                  accept_pending,
    input logic                  accept_failed,
    input logic [UnitBytesW-1:0] accept_unit_bytes,
    input logic [           1:0] accept_block,
    input logic [  IoBytesW-1:0] accept_bytes,
    input logic [           7:0] accept_unit,
    input logic [           2:0] accept_units,
    input logic [           5:0] accept_end,

    // First tweak written, and the I/O end beat leaving egress
    input logic              setup_done,
    input logic [IndexW-1:0] setup_ctx,
    input logic              free,
    input logic [IndexW-1:0] free_ctx
);

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // Headers as ingress sends them
  logic hdr_ready;

  sj_hdr_contract #(
      .Assume(1'b1),
      .Lanes (1)
  ) u_hdr_contract (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tvalid         (s_tvalid),
      .s_tready         (s_tready),
      .s_tlast          (s_tlast),
      .s_tuser_ctx      (s_tuser_ctx),
      .s_tuser_bytes    (s_tuser_bytes),
      .ing_ctx_hdr_valid(hdr_valid),
      .ctx_ing_hdr_ready(hdr_ready),
      .ing_ctx_hdr      (hdr),
      .hdr_pending      ()
  );

  // Intake: context bits and the plan record of an accepted descriptor. The
  // record waits in one register until the planner takes it, as in intake.
  logic [NumCtx-1:0] busy_q;
  logic [NumCtx-1:0] dir_q;
  logic [NumCtx-1:0] pending_q;
  logic wr_valid_q;
  logic [CtxW-1:0] wr_ctx_q;
  plan_rec_t wr_rec_q;
  logic wr_ready;
  logic [NumCtx-1:0] io_open;
  logic accept_fire;
  plan_rec_t rec;
  logic tailed;
  logic [UnitBytesW-1:0] held_at;
  logic [UnitBytesW-1:0] io_span;

  assign accept_fire = accept && !busy_q[accept_ctx] && !wr_valid_q;
  assign tailed = accept_unit_bytes[3:0] != '0;
  assign held_at = {accept_unit_bytes[UnitBytesW-1:4], 4'b0000};
  assign io_span = UnitBytesW'({accept_block, 4'b0000}) + UnitBytesW'(accept_bytes);

  // Intake refuses a layout that splits a stealing pair or ends off a block,
  // so a record that has not failed ends on a block boundary before its last
  // unit's held block, or at the unit's end
  always_comb begin
    if (accept) begin
      assume (accept_unit_bytes >= UnitBytesW'(16) && accept_unit_bytes <= UnitBytesW'(48));
      assume (accept_bytes != '0 && accept_bytes <= IoBytesW'(MaxIo));
      if (!accept_failed) begin
        assume (UnitBytesW'({accept_block, 4'b0000}) + UnitBytesW'(16) <= accept_unit_bytes);
        assume (io_span == (accept_units[0] ? accept_unit_bytes : '0) +
                           (accept_units[1] ? accept_unit_bytes << 1 : '0) +
                           (accept_units[2] ? accept_unit_bytes << 2 : '0) +
                           UnitBytesW'(accept_end));
        assume (accept_end != '0 && UnitBytesW'(accept_end) <= accept_unit_bytes);
        if (tailed) begin
          assume (UnitBytesW'(accept_end) == accept_unit_bytes ||
                  (accept_end[3:0] == '0 && UnitBytesW'(accept_end) < held_at));
        end else begin
          assume (accept_end[3:0] == '0);
        end
      end
    end
  end

  always_comb begin
    rec            = '0;
    rec.failed     = accept_failed;
    rec.unit_bytes = accept_unit_bytes;
    rec.unit       = UnitW'(accept_unit);
    rec.block      = BlockIdxW'(accept_block);
    rec.io_left    = accept_bytes;
    rec.unit_left  = accept_unit_bytes - UnitBytesW'({accept_block, 4'b0000});
    rec.io_first   = 1'b1;
    rec.steal      = tailed && !accept_failed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      dir_q      <= '0;
      pending_q  <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      if (setup_done) begin
        pending_q[setup_ctx] <= 1'b0;
      end
      // The other direction frees at will, this one once its I/O has ended
      if (free && busy_q[free_ctx] &&
          (dir_q[free_ctx] || (!io_open[free_ctx] &&
                               !(wr_valid_q && wr_ctx_q == CtxW'(free_ctx))))) begin
        busy_q[free_ctx]    <= 1'b0;
        pending_q[free_ctx] <= 1'b0;
      end
      if (accept_fire) begin
        busy_q[accept_ctx]    <= 1'b1;
        dir_q[accept_ctx]     <= accept_dir;
        pending_q[accept_ctx] <= accept_pending;
      end
      if (accept_fire && accept_dir == DirEnc) begin
        wr_valid_q <= 1'b1;
      end else if (wr_ready) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_fire) begin
      wr_ctx_q <= CtxW'(accept_ctx);
      wr_rec_q <= rec;
    end
  end

  // Planner
  logic seg_offer;
  logic seg_hdr_wait;
  logic seg_valid;
  seg_t seg;
  logic eg_valid;
  eg_hdr_t eg_hdr;
  logic twk_valid;
  tweak_req_t twk_req;
  logic err_valid;
  err_rpt_t err;

  sj_planner #(
      .NumCtx(NumCtx),
      .Dir   (DirEnc)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_ctx_hdr_valid   (hdr_valid),
      .ctx_ing_hdr_ready   (hdr_ready),
      .ing_ctx_hdr         (hdr),
      .ctx_ing_seg_offer   (seg_offer),
      .ctx_ing_seg_hdr_wait(seg_hdr_wait),
      .ing_ctx_seg_ready   (seg_ready),
      .ctx_ing_seg         (seg),
      .ctx_eg_hdr_valid    (eg_valid),
      .eg_ctx_hdr_ready    (eg_ready),
      .ctx_eg_hdr          (eg_hdr),
      .ctx_twk_req_valid   (twk_valid),
      .twk_ctx_req_ready   (twk_ready),
      .ctx_twk_req         (twk_req),
      .intake_plan_busy    (busy_q),
      .intake_plan_dir     (dir_q),
      .intake_plan_pending (pending_q),
      .intake_plan_wr_valid(wr_valid_q),
      .plan_intake_wr_ready(wr_ready),
      .intake_plan_wr_ctx  (wr_ctx_q),
      .intake_plan_wr_rec  (wr_rec_q),
      .ctx_reg_err_valid   (err_valid),
      .ctx_reg_err         (err)
  );

  // A segment that waits for its egress header leaves once the header is
  // taken, as in sj_top
  assign seg_valid = seg_offer && (!seg_hdr_wait || (eg_valid && eg_ready));

  // Contracts
  logic chunk_begin;
  logic chunk_done;
  logic [CtxW-1:0] chunk_ctx;
  logic [EgBytesW-1:0] chunk_eg_bytes;
  logic chunk_io_end;
  logic chunk_hdr_late;
  logic [ChunkCntW-1:0] chunks_open;

  sj_seg_contract #(
      .Assume    (1'b0),
      .NumCtx    (NumCtx),
      .ChunkDepth(ChunkDepth)
  ) u_seg_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_valid     (hdr_valid),
      .hdr_ready     (hdr_ready),
      .hdr           (hdr),
      .start_valid   (wr_valid_q),
      .start_ready   (wr_ready),
      .start_ctx     (wr_ctx_q),
      .start_rec     (wr_rec_q),
      .seg_valid     (seg_valid),
      .seg_ready     (seg_ready),
      .seg           (seg),
      .chunk_begin   (chunk_begin),
      .chunk_done    (chunk_done),
      .chunk_ctx     (chunk_ctx),
      .chunk_eg_bytes(chunk_eg_bytes),
      .chunk_io_end  (chunk_io_end),
      .chunk_hdr_late(chunk_hdr_late),
      .chunks_open   (chunks_open),
      .io_open       (io_open)
  );

  sj_eg_hdr_contract #(
      .Assume    (1'b0),
      .ChunkDepth(ChunkDepth)
  ) u_eg_hdr_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .hdr_valid     (eg_valid),
      .hdr_ready     (eg_ready),
      .hdr           (eg_hdr),
      .chunk_begin   (chunk_begin),
      .chunk_done    (chunk_done),
      .chunk_ctx     (chunk_ctx),
      .chunk_eg_bytes(chunk_eg_bytes),
      .chunk_io_end  (chunk_io_end),
      .chunk_hdr_late(chunk_hdr_late),
      .chunks_open   (chunks_open)
  );

  // Hard case: a chunk with a held block but not its tail, then a chunk of
  // another context, then the first context's chunk with nothing but the tail
  logic seg_fire;
  logic [1:0] stage_q;
  logic [CtxW-1:0] held_ctx_q;
  logic tail_alone;

  assign seg_fire = seg_valid && seg_ready;
  assign tail_alone = seg.ctx == held_ctx_q && seg.chunk_first && seg.chunk_last && seg.tail &&
                      !seg.hold && !seg.fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (seg_fire) begin
      unique case (stage_q)
        2'd0: begin
          if (seg.hold && !seg.tail && !seg.fail) begin
            stage_q <= 2'd1;
          end
        end
        2'd1: begin
          if (seg.chunk_first && !seg.idle && seg.ctx != held_ctx_q) begin
            stage_q <= 2'd2;
          end
        end
        2'd2: begin
          if (tail_alone) begin
            stage_q <= 2'd3;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seg_fire && stage_q == 2'd0) begin
      held_ctx_q <= seg.ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tail_after_other : cover (stage_q == 2'd3);
      tail_leaves : cover (seg_fire && stage_q == 2'd2 && tail_alone);
      held_block : cover (stage_q == 2'd1);
      two_units : cover (seg_fire && !seg.chunk_last && !seg.tail && !seg.idle);
      overrun_split : cover (seg_fire && seg.tail && seg.fail && !seg.chunk_last);
      tq_pop_seg : cover (seg_fire && seg.tq_pop);
      io_end_hdr : cover (eg_valid && eg_ready && eg_hdr.io_end);
      late_hdr : cover (eg_valid && eg_ready && u_eg_hdr_contract.owed);
    end
  end

endmodule
