// Segment builder of the planner's cut stage. We cut the chunk at its unit
// ends, fold bytes of the next unit that complete no block into the current
// segment, and set the stealing flags for a unit with a tail. Beside the
// segment we work out the record to write back with the chunk's last segment
// and the one the next segment of the chunk starts from.
module sj_planner_seg
  import sj_pkg::*;
(
    // Cut stage
    input plan_mode_e                   mode,
    input logic                         first_cut_q,
    input logic                         ends,
    input logic                         idle_like,
    input logic                         eg_nonzero,
    input logic       [       CtxW-1:0] ctx_cut_q,
    input err_code_e                    code_cut_q,
    input logic       [ChunkBytesW-1:0] bytes_cut_q,
    input logic       [ChunkBytesW-1:0] rem_cut_q,
    input logic       [   IoBytesW-1:0] io_left,
    input logic       [ UnitBytesW-1:0] unit_left,
    input plan_rec_t                    rec_cut_q,
    input logic                         max_cut_q,

    // Position in the unit
    output logic                   in_unit,
    output logic                   exact,
    output logic [ChunkBytesW-1:0] spill,
    output logic                   reach,
    output logic                   next_max,
    output logic                   past_held,
    output logic                   held_here,
    output logic                   split_now,
    output logic                   pieces_two,
    output logic [ChunkBytesW-1:0] open_plus,

    // Segment and records
    output seg_t      seg,
    output logic      needs_wb,
    output logic      err_now,
    output err_code_e err_code,
    output plan_rec_t wb_rec,
    output logic      wb_max,
    output plan_rec_t mid_rec
);

  localparam int HalfW = UnitW / 2;
  localparam int UnitBlocksW = UnitBytesW - 4;
  localparam int LeftHighW = UnitBytesW - ChunkBytesW;

  // Cutting at unit ends. Bytes of the next unit that do not complete a block
  // before the chunk ends are folded into the current segment.
  logic left_high;
  logic fold;
  logic unit_begin;
  logic at_max;
  logic below_max;
  logic wrap_now;
  logic [UnitW-1:0] unit_inc;
  logic [UnitW-1:0] unit_next;
  logic [UnitBlocksW-1:0] unit_blocks_less;
  logic [4:0] open_sum;

  assign left_high = unit_left[UnitBytesW-1:ChunkBytesW] != LeftHighW'(0);
  assign in_unit = left_high || (unit_left[ChunkBytesW-1:0] >= rem_cut_q);
  assign exact = !left_high && (unit_left[ChunkBytesW-1:0] == rem_cut_q);
  assign spill = rem_cut_q - unit_left[ChunkBytesW-1:0];
  assign fold = !in_unit && (spill[ChunkBytesW-1:4] == '0);
  assign open_sum = {1'b0, rec_cut_q.open_bytes} + {1'b0, rem_cut_q[3:0]};
  assign reach = (rem_cut_q[ChunkBytesW-1:4] != '0) || open_sum[4];
  assign unit_begin = !rec_cut_q.unit_begun && (!in_unit || reach);
  assign at_max = max_cut_q;
  assign below_max = (&rec_cut_q.unit[UnitW-1:1]) && !rec_cut_q.unit[0];
  assign next_max = at_max || below_max;
  assign wrap_now = at_max && (!in_unit || (exact && !ends));

  // N + 1 as two 32-bit halves, the upper one selected by the lower carry
  assign unit_inc[HalfW-1:0] = rec_cut_q.unit[HalfW-1:0] + 1'b1;
  assign unit_inc[UnitW-1:HalfW] = (&rec_cut_q.unit[HalfW-1:0]) ?
                                   rec_cut_q.unit[UnitW-1:HalfW] + 1'b1 :
                                   rec_cut_q.unit[UnitW-1:HalfW];
  assign unit_next = at_max ? rec_cut_q.unit : unit_inc;
  assign unit_blocks_less = rec_cut_q.unit_bytes[UnitBytesW-1:4] - 1'b1;

  // Stealing. A unit with a tail never folds, so bytes of the next unit that
  // complete no block go into a carry-only segment after the tail.
  logic steal;
  logic [3:0] tail_bytes;
  logic seg_end;
  logic [ChunkBytesW:0] rem_tail;
  logic small_unit;
  logic spill_block;
  logic next_bare;
  logic fold_plain;

  assign steal = rec_cut_q.steal;
  assign tail_bytes = rec_cut_q.unit_bytes[3:0];
  assign past_held = !left_high && unit_left[ChunkBytesW-1:0] <= ChunkBytesW'(tail_bytes);
  assign seg_end = !in_unit || exact;
  assign rem_tail = {1'b0, rem_cut_q} + (ChunkBytesW + 1)'(tail_bytes);
  assign held_here = !past_held &&
      (seg_end || (!left_high && {1'b0, unit_left[ChunkBytesW-1:0]} <= rem_tail));
  assign small_unit = rec_cut_q.unit_bytes[UnitBytesW-1:5] == '0;
  assign spill_block = spill[ChunkBytesW-1:4] != '0;
  assign next_bare = !spill_block || (small_unit && spill[ChunkBytesW-1:5] == '0 &&
                                      spill[4:0] < rec_cut_q.unit_bytes[4:0]);
  assign pieces_two = (rem_cut_q[ChunkBytesW-1:5] != '0) ||
                      (6'(rec_cut_q.open_bytes) + 6'(rem_cut_q[4:0]) >= 6'd32);
  assign fold_plain = fold && !steal;
  assign split_now = first_cut_q && steal && past_held;

  // Segment and write-back for each mode
  assign open_plus = ChunkBytesW'(rec_cut_q.open_bytes) + bytes_cut_q;

  always_comb begin
    seg             = '0;
    seg.ctx         = ctx_cut_q;
    seg.chunk_first = first_cut_q;
    seg.chunk_last  = 1'b1;
    seg.seg_bytes   = rem_cut_q;
    seg.fail        = 1'b1;
    seg.idle        = idle_like;
    seg.last_piece  = 1'b1;
    seg.out_last    = eg_nonzero;
    wb_rec          = rec_cut_q;
    wb_max          = at_max;
    wb_rec.io_left  = io_left - IoBytesW'(bytes_cut_q);
    mid_rec         = rec_cut_q;
    needs_wb        = 1'b1;
    err_now         = 1'b0;
    err_code        = code_cut_q;

    unique case (mode)
      ModeIdle: begin
        seg.flush = 1'b1;
        needs_wb  = 1'b0;
        err_now   = code_cut_q != ErrNone;
      end
      ModeBad: begin
        seg.flush     = 1'b1;
        wb_rec        = rec_cut_q;
        wb_rec.failed = 1'b1;
      end
      ModeEnded: begin
        seg.flush = 1'b1;
        needs_wb  = 1'b0;
        err_now   = 1'b1;
        err_code  = ErrIdleChunk;
      end
      ModeOverrun: begin
        seg.open_bytes    = rec_cut_q.open_bytes;
        seg.flush         = 1'b1;
        seg.unit          = rec_cut_q.unit;
        wb_rec.failed     = 1'b1;
        wb_rec.io_left    = '0;
        wb_rec.open_bytes = '0;
        err_now           = 1'b1;
        err_code          = ErrOverrun;
        // A held block first gets its tail, so the pair recombines and
        // leaves failed, and the rest of the chunk follows
        if (split_now) begin
          seg.chunk_last = 1'b0;
          seg.last_piece = 1'b0;
          seg.out_last   = 1'b0;
          seg.seg_bytes  = unit_left[ChunkBytesW-1:0];
          seg.tail       = 1'b1;
          err_now        = 1'b0;
        end
        mid_rec.open_bytes = '0;
      end
      ModeFailed: begin
        seg.open_bytes    = rec_cut_q.open_bytes;
        seg.flush         = ends;
        seg.unit          = rec_cut_q.unit;
        wb_rec.open_bytes = ends ? '0 : open_plus[3:0];
      end
      ModeWrap: begin
        seg.flush         = ends;
        seg.unit          = rec_cut_q.unit;
        wb_rec.failed     = 1'b1;
        wb_rec.open_bytes = ends ? '0 : rem_cut_q[3:0];
      end
      default: begin
        seg.chunk_last = in_unit || fold_plain;
        seg.open_bytes = rec_cut_q.open_bytes;
        seg.seg_bytes  = (in_unit || fold_plain) ? rem_cut_q : unit_left[ChunkBytesW-1:0];
        seg.flush      = (in_unit || fold_plain) && ends;
        seg.unit_begin = unit_begin;
        seg.tq_pop     = unit_begin && !rec_cut_q.io_first && !rec_cut_q.failed;
        seg.unit       = rec_cut_q.unit;
        seg.fail       = rec_cut_q.failed;
        seg.last_piece = seg.chunk_last;
        seg.out_last   = seg.chunk_last && eg_nonzero;
        err_now        = wrap_now && !rec_cut_q.failed;
        err_code       = ErrUnitWrap;

        if (steal) begin
          seg.flush      = seg_end || ends;
          seg.hold       = held_here;
          seg.tail       = seg_end;
          seg.last_piece = in_unit ? (exact || reach || first_cut_q) : !spill_block;
          if (in_unit) begin
            seg.out_last = exact || (held_here ? pieces_two : reach);
          end else begin
            seg.out_last = next_bare;
          end
        end

        if (exact || fold_plain) begin
          wb_rec.unit       = unit_next;
          wb_max            = next_max;
          wb_rec.block      = '0;
          wb_rec.unit_begun = 1'b0;
          wb_rec.io_first   = 1'b0;
          wb_rec.unit_left  = exact ? rec_cut_q.unit_bytes : {unit_blocks_less, -spill[3:0]};
          wb_rec.open_bytes = exact ? '0 : spill[3:0];
          wb_rec.failed     = rec_cut_q.failed || wrap_now;
        end else begin
          wb_rec.unit_left  = unit_left - UnitBytesW'(rem_cut_q);
          wb_rec.unit_begun = rec_cut_q.unit_begun || unit_begin;
          wb_rec.io_first   = rec_cut_q.io_first && !unit_begin;
          wb_rec.open_bytes = open_sum[3:0];
        end

        mid_rec.unit       = unit_next;
        mid_rec.block      = '0;
        mid_rec.unit_left  = rec_cut_q.unit_bytes;
        mid_rec.unit_begun = 1'b0;
        mid_rec.io_first   = 1'b0;
        mid_rec.open_bytes = '0;
        mid_rec.failed     = rec_cut_q.failed || wrap_now;
      end
    endcase
  end

endmodule
