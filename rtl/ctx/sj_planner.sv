// Chunk planner of one direction. A header is taken into the read stage while
// its plan record is read from the record buffer, classified against the
// context bits, and then moves to the hold stage or straight into the cut
// stage. The cut stage sends one segment per cycle, queueing a unit's tweak
// request in the cycle it queues that unit's tq_pop segment, and writes the
// advanced record back with the chunk's last segment. Held records take that
// write-back when it hits their context, so back-to-back chunks of one context
// cost no cycle. An I/O whose units have a tail gets one segment per unit with
// the stealing flags. A chunk of such an I/O that runs past its unit's end
// needs the chunk end modulo the unit size for its egress count, so its header
// is worked out beside the chunk's segments and queued after its first one.
module sj_planner
  import sj_pkg::*;
#(
    parameter  int   NumCtx = 64,
    parameter  dir_e Dir    = DirEnc,
    localparam int   IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    // Chunk headers
    input  logic       ing_ctx_hdr_valid,
    output logic       ctx_ing_hdr_ready,
    input  chunk_hdr_t ing_ctx_hdr,

    // Plan segments, offered from flops and qualified in sj_top
    output logic ctx_ing_seg_offer,
    output logic ctx_ing_seg_hdr_wait,
    input  logic ing_ctx_seg_ready,
    output seg_t ctx_ing_seg,

    // Egress chunk headers
    output logic    ctx_eg_hdr_valid,
    input  logic    eg_ctx_hdr_ready,
    output eg_hdr_t ctx_eg_hdr,

    // Unit tweak requests
    output logic       ctx_twk_req_valid,
    input  logic       twk_ctx_req_ready,
    output tweak_req_t ctx_twk_req,

    // Context bits
    input logic [NumCtx-1:0] intake_plan_busy,
    input logic [NumCtx-1:0] intake_plan_dir,
    input logic [NumCtx-1:0] intake_plan_pending,

    // Plan record of an accepted descriptor
    input  logic                 intake_plan_wr_valid,
    output logic                 plan_intake_wr_ready,
    input  logic      [CtxW-1:0] intake_plan_wr_ctx,
    input  plan_rec_t            intake_plan_wr_rec,

    // Error reports
    output logic     ctx_reg_err_valid,
    output err_rpt_t ctx_reg_err
);

  localparam int RecW = $bits(plan_rec_t);
  localparam int SegEntryW = $bits(seg_t) + 1;
  localparam int IoHighW = IoBytesW - ChunkBytesW;

  typedef enum logic [1:0] {
    KindIdle = 2'd0,
    KindBad  = 2'd1,
    KindPlan = 2'd2
  } kind_e;

  // Segment queue entry. needs_hdr marks a chunk's first segment whose egress
  // header was queued with it.
  typedef struct packed {
    logic needs_hdr;
    seg_t seg;
  } seg_entry_t;

  // Egress header queue entry. late marks the header of a stealing chunk that
  // runs past its unit's end, queued after the chunk's first segment.
  typedef struct packed {
    logic    late;
    eg_hdr_t hdr;
  } eg_entry_t;

  localparam int EgEntryW = $bits(eg_entry_t);

  // Read stage
  logic read_valid_q;
  chunk_hdr_t hdr_read_q;

  // Hold stage
  logic hold_valid_q;
  logic [CtxW-1:0] ctx_hold_q;
  logic [ChunkBytesW-1:0] bytes_hold_q;
  kind_e kind_hold_q;
  err_code_e code_hold_q;
  plan_rec_t rec_hold_q;
  logic max_hold_q;

  // Cut stage
  logic cut_valid_q;
  logic first_cut_q;
  logic wrap_cut_q;
  logic ends_cut_q;
  kind_e kind_cut_q;
  err_code_e code_cut_q;
  logic [CtxW-1:0] ctx_cut_q;
  logic [ChunkBytesW-1:0] bytes_cut_q;
  logic [ChunkBytesW-1:0] rem_cut_q;
  plan_rec_t rec_cut_q;
  logic max_cut_q;
  logic split_cut_q;
  logic steal_cut_q;
  logic eg_nonzero_q;

  // Record buffer
  logic rec_wr_valid;
  logic rec_wr_ready;
  logic [CtxW-1:0] rec_wr_ctx;
  plan_rec_t rec_wr_data;
  plan_rec_t rec_rd_data;
  logic hdr_fire;
  logic read_move;

  // The buffer's snoop port shows intake writes too, which held chunks must
  // not take, so only the write-back below is forwarded.
  /* verilator lint_off UNUSEDSIGNAL */
  logic rec_snoop_valid;
  logic [CtxW-1:0] rec_snoop_ctx;
  logic [RecW-1:0] rec_snoop_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header intake. A header the read stage cannot take waits in the skid
  // entry, so header ready leaves a flop and never waits for the context
  // lookup behind read_go.
  logic hdr_valid;
  logic hdr_take;
  chunk_hdr_t hdr_in;

  sj_ready_skid #(
      .Width($bits(chunk_hdr_t))
  ) u_hdr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ing_ctx_hdr_valid),
      .in_ready (ctx_ing_hdr_ready),
      .in_data  (ing_ctx_hdr),
      .out_valid(hdr_valid),
      .out_ready(hdr_take),
      .out_data (hdr_in)
  );

  // The read context comes from the header port through the skid bypass,
  // behind the input's hold buffers, so the buffer registers its compare and
  // picks the entry in the next cycle. The large layout missed setup from
  // ing_ctx_hdr to the buffer's select with the select in the read cycle.
  sj_rec_wbuf #(
      .Width        (RecW),
      .NumCtx       (NumCtx),
      .Entries      (2),
      .LateHitSelect(1'b1)
  ) u_plan_rec (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (rec_wr_valid),
      .wr_ready   (rec_wr_ready),
      .wr_ctx     (rec_wr_ctx),
      .wr_data    (rec_wr_data),
      .rd_en      (hdr_fire),
      .rd_ctx     (hdr_in.ctx),
      .rd_data    (rec_rd_data),
      .rd_consume (read_move),
      .snoop_valid(rec_snoop_valid),
      .snoop_ctx  (rec_snoop_ctx),
      .snoop_data (rec_snoop_data)
  );

  // Classification in the read stage
  logic read_in_range;
  logic [IndexW-1:0] read_index;
  logic read_busy;
  logic read_same_dir;
  logic read_setup;
  logic read_go;
  kind_e read_kind;
  err_code_e read_code;

  assign read_in_range = 32'(hdr_read_q.ctx) < NumCtx;
  assign read_index = hdr_read_q.ctx[IndexW-1:0];
  assign read_busy = read_in_range && intake_plan_busy[read_index];
  assign read_same_dir = dir_e'(intake_plan_dir[read_index]) == Dir;
  assign read_setup = intake_plan_pending[read_index] ||
                      (intake_plan_wr_valid && intake_plan_wr_ctx == hdr_read_q.ctx);
  assign read_go = !(read_busy && read_same_dir && read_setup);

  always_comb begin
    read_kind = KindPlan;
    read_code = ErrNone;
    if (!read_busy) begin
      read_kind = KindIdle;
      read_code = ErrIdleChunk;
    end else if (!read_same_dir) begin
      read_kind = KindIdle;
      read_code = ErrWrongDir;
    end else if (hdr_read_q.bad) begin
      read_kind = KindBad;
    end
  end

  // Stage moves. A new header only enters while the hold stage is empty, and
  // the cut stage loads the next chunk only once a stealing chunk's egress
  // header is queued, so headers stay in chunk order.
  logic cut_done;
  logic wb_fire;
  logic cut_free;
  logic cut_load;
  logic read_to_cut;
  logic read_to_hold;
  logic late_hdr;
  logic count_busy;
  logic count_take;

  assign cut_free = (!cut_valid_q || cut_done) && (!count_busy || count_take);
  // Skip one load while an intake write waits behind a write-back, so the
  // next cycle leaves the write port to intake.
  assign cut_load = cut_free && !(intake_plan_wr_valid && wb_fire) &&
                    (hold_valid_q || (read_valid_q && read_go));
  assign read_to_cut = cut_load && !hold_valid_q;
  assign read_move = read_valid_q && read_go && (!hold_valid_q || cut_load);
  assign read_to_hold = read_move && !read_to_cut;

  assign hdr_take = !read_valid_q || (read_go && !hold_valid_q);
  assign hdr_fire = hdr_valid && hdr_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      if (hdr_fire || read_move) begin
        read_valid_q <= hdr_fire;
      end
      if (read_to_hold || cut_load) begin
        hold_valid_q <= read_to_hold;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_fire) begin
      hdr_read_q <= hdr_in;
    end
  end

  // Write-back forwarding into the read and hold stages. Each stage keeps a
  // flag for N = 2^64 - 1 beside its record, so the wrap check never waits
  // for a 64-bit AND behind the write-back muxes.
  plan_rec_t wb_rec;
  logic wb_max;
  logic read_hit;
  logic hold_hit;
  plan_rec_t read_rec;
  plan_rec_t hold_rec;
  logic read_max;
  logic hold_max;

  assign read_hit = wb_fire && ctx_cut_q == hdr_read_q.ctx;
  assign hold_hit = wb_fire && ctx_cut_q == ctx_hold_q;
  assign read_rec = read_hit ? wb_rec : rec_rd_data;
  assign hold_rec = hold_hit ? wb_rec : rec_hold_q;
  assign read_max = read_hit ? wb_max : &rec_rd_data.unit;
  assign hold_max = hold_hit ? wb_max : max_hold_q;

  always_ff @(posedge clk) begin
    if (read_to_hold) begin
      ctx_hold_q   <= hdr_read_q.ctx;
      bytes_hold_q <= hdr_read_q.bytes;
      kind_hold_q  <= read_kind;
      code_hold_q  <= read_code;
      rec_hold_q   <= read_rec;
      max_hold_q   <= read_max;
    end else if (hold_valid_q) begin
      rec_hold_q <= hold_rec;
      max_hold_q <= hold_max;
    end
  end

  // Chunk checks, valid in the chunk's first cycle
  logic [IoBytesW-1:0] io_left;
  logic left_small;
  logic chunk_ended;
  logic chunk_overrun;
  logic chunk_ends;
  logic ends;
  plan_mode_e mode;

  assign io_left = rec_cut_q.io_left;
  assign left_small = io_left[IoBytesW-1:ChunkBytesW] == IoHighW'(0);
  assign chunk_ended = io_left == '0;
  assign chunk_overrun = left_small && (bytes_cut_q > io_left[ChunkBytesW-1:0]);
  assign chunk_ends = left_small && (bytes_cut_q == io_left[ChunkBytesW-1:0]);
  assign ends = first_cut_q ? chunk_ends : ends_cut_q;

  always_comb begin
    if (kind_cut_q == KindIdle) begin
      mode = ModeIdle;
    end else if (kind_cut_q == KindBad) begin
      mode = ModeBad;
    end else if (!first_cut_q) begin
      if (split_cut_q) begin
        mode = ModeOverrun;
      end else begin
        mode = (wrap_cut_q && !rec_cut_q.steal) ? ModeWrap : ModeCut;
      end
    end else if (chunk_ended) begin
      mode = ModeEnded;
    end else if (chunk_overrun) begin
      mode = ModeOverrun;
    end else if (rec_cut_q.failed && !rec_cut_q.steal) begin
      mode = ModeFailed;
    end else begin
      mode = ModeCut;
    end
  end

  // Segment and write-back for each mode
  logic [UnitBytesW-1:0] unit_left;
  logic in_unit;
  logic exact;
  logic [ChunkBytesW-1:0] spill;
  logic reach;
  logic next_max;
  logic past_held;
  logic held_here;
  logic split_now;
  logic pieces_two;
  logic idle_like;
  logic seg_last;
  logic needs_wb;
  logic err_now;
  err_code_e err_code;
  seg_t seg;
  plan_rec_t mid_rec;
  logic [ChunkBytesW-1:0] open_plus;
  logic [ChunkBytesW-1:0] eg_bytes;
  logic eg_io_end;
  logic needs_hdr;
  logic hdr_due;
  logic eg_nonzero;

  assign idle_like = mode == ModeIdle || mode == ModeBad || mode == ModeEnded;
  assign unit_left = rec_cut_q.unit_left;

  sj_planner_seg u_seg (
      .mode       (mode),
      .first_cut_q(first_cut_q),
      .ends       (ends),
      .idle_like  (idle_like),
      .eg_nonzero (eg_nonzero),
      .ctx_cut_q  (ctx_cut_q),
      .code_cut_q (code_cut_q),
      .bytes_cut_q(bytes_cut_q),
      .rem_cut_q  (rem_cut_q),
      .io_left    (io_left),
      .unit_left  (unit_left),
      .rec_cut_q  (rec_cut_q),
      .max_cut_q  (max_cut_q),
      .in_unit    (in_unit),
      .exact      (exact),
      .spill      (spill),
      .reach      (reach),
      .next_max   (next_max),
      .past_held  (past_held),
      .held_here  (held_here),
      .split_now  (split_now),
      .pieces_two (pieces_two),
      .open_plus  (open_plus),
      .seg        (seg),
      .needs_wb   (needs_wb),
      .err_now    (err_now),
      .err_code   (err_code),
      .wb_rec     (wb_rec),
      .wb_max     (wb_max),
      .mid_rec    (mid_rec)
  );

  assign seg_last  = seg.chunk_last;

  // Egress header of the chunk. A stealing chunk that is cut normally and
  // runs past its unit's end queues its first segment at once and its header
  // when the count is done. Every other chunk queues its header with its
  // first segment. A chunk right behind a short one would otherwise wait for
  // that count and miss the 40-cycle latency.
  assign late_hdr  = first_cut_q && steal_cut_q && mode == ModeCut && !in_unit;
  assign eg_io_end = !idle_like && (mode == ModeOverrun || chunk_ends);

  // Count of a stealing chunk inside its unit. It ends at its last whole
  // block less a block held for the tail, or takes every byte and a block
  // held earlier when it ends the unit. The count is nonzero when the chunk
  // ends the unit or completes a block past the held one, which the segment
  // logic already knows without waiting for open_plus, so push_ready does not
  // wait for the subtraction.
  logic [ChunkBytesW-1:0] unit_count;
  logic unit_count_nonzero;

  assign unit_count = exact ? open_plus + (past_held ? ChunkBytesW'(16) : '0) :
      {open_plus[ChunkBytesW-1:4], 4'b0000} - (held_here ? ChunkBytesW'(16) : '0);
  assign unit_count_nonzero = exact || (held_here ? pieces_two : reach);

  always_comb begin
    if (idle_like) begin
      eg_bytes = bytes_cut_q;
    end else if (mode == ModeOverrun) begin
      eg_bytes = open_plus + (split_now ? ChunkBytesW'(16) : '0);
    end else if (steal_cut_q) begin
      eg_bytes = unit_count;
    end else if (chunk_ends) begin
      eg_bytes = open_plus;
    end else begin
      eg_bytes = {open_plus[ChunkBytesW-1:4], 4'b0000};
    end
  end

  // The count is nonzero when the chunk ends its I/O or completes a block.
  // In the first cycle rem_cut_q is the chunk's byte count, so reach tells
  // the second without waiting for open_plus. A stealing chunk's segments
  // take out_last from their own place and never read eg_nonzero.
  always_comb begin
    if (idle_like) begin
      hdr_due = bytes_cut_q != '0;
    end else if (mode == ModeOverrun) begin
      hdr_due = 1'b1;
    end else if (steal_cut_q) begin
      hdr_due = in_unit && unit_count_nonzero;
    end else if (chunk_ends) begin
      hdr_due = 1'b1;
    end else begin
      hdr_due = reach;
    end
  end
  assign needs_hdr  = first_cut_q && hdr_due;
  assign eg_nonzero = first_cut_q ? hdr_due : eg_nonzero_q;

  // Output queues
  logic seg_in_ready;
  logic eg_in_ready;
  logic push_ready;
  logic push;
  logic twk_req_valid;
  logic twk_req_ready;
  tweak_req_t twk_req;
  // Queue fill levels are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] seg_count;
  logic [1:0] eg_count;
  /* verilator lint_on UNUSEDSIGNAL */
  seg_entry_t seg_in;
  seg_entry_t seg_head;
  logic seg_head_valid;
  logic seg_pop;
  logic eg_pop;

  assign push_ready = cut_valid_q && seg_in_ready && (!needs_hdr || eg_in_ready) &&
                      (!(seg_last && needs_wb) || rec_wr_ready);
  assign twk_req_valid = push_ready && seg.tq_pop;
  assign push = push_ready && (!seg.tq_pop || twk_req_ready);
  assign cut_done = push && seg_last;
  assign wb_fire = cut_done && needs_wb;

  // Egress count of a stealing chunk
  logic count_load;
  logic count_start;
  logic count_valid;
  logic [ChunkBytesW-1:0] count_bytes;
  logic count_io_end;
  logic late_push;

  assign count_load  = cut_valid_q && first_cut_q;
  assign count_start = push && late_hdr;

  sj_planner_count u_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .count_load  (count_load),
      .count_start (count_start),
      .open_plus   (open_plus),
      .io_end      (eg_io_end),
      .spill       (spill),
      .past_held   (past_held),
      .unit_bytes  (rec_cut_q.unit_bytes),
      .count_busy  (count_busy),
      .count_valid (count_valid),
      .count_bytes (count_bytes),
      .count_io_end(count_io_end),
      .count_take  (count_take)
  );

  // A late header is queued only when its count is nonzero
  assign late_push  = count_valid && count_bytes != '0;
  assign count_take = count_valid && (count_bytes == '0 || eg_in_ready);

  always_comb begin
    twk_req.first = 1'b0;
    twk_req.dir   = Dir;
    twk_req.ctx   = ctx_cut_q;
    twk_req.ns    = rec_cut_q.ns;
    twk_req.epoch = rec_cut_q.epoch;
    twk_req.unit  = rec_cut_q.unit;
    twk_req.block = '0;
    twk_req.fail  = 1'b0;
  end

  // The request leaves through a skid buffer, because push_ready takes most
  // of a cycle and the tweak generator's arbiter sits behind the port. Its
  // segment waits in the segment queue for the request to leave.
  sj_skid #(
      .Width($bits(tweak_req_t))
  ) u_twk_req_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (twk_req_valid),
      .in_ready (twk_req_ready),
      .in_data  (twk_req),
      .out_valid(ctx_twk_req_valid),
      .out_ready(twk_ctx_req_ready),
      .out_data (ctx_twk_req)
  );

  assign seg_in.needs_hdr = needs_hdr;
  assign seg_in.seg = seg;

  // Three entries, because a tq_pop segment waits at least two cycles for its
  // tweak request credit and the port must still take one a cycle. The head
  // stays in one place, so the segment port leaves flops.
  sj_head_fifo #(
      .Width(SegEntryW),
      .Depth(3)
  ) u_seg_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (seg_in_ready),
      .in_data  (seg_in),
      .out_valid(seg_head_valid),
      .out_ready(seg_pop),
      .out_data (seg_head),
      .count    (seg_count)
  );

  // The egress header leaves entry 0 of a head FIFO with no read multiplexer
  // behind it, because the large layout missed timing on ctx_eg_hdr after
  // the clock tree. A late header never meets a first segment's header in
  // one cycle, because the next chunk loads only once the count is taken.
  eg_entry_t eg_in;
  eg_entry_t eg_head;

  always_comb begin
    eg_in.late = count_valid;
    eg_in.hdr.ctx = ctx_cut_q;
    if (count_valid) begin
      eg_in.hdr.bytes  = count_bytes;
      eg_in.hdr.io_end = count_io_end;
    end else begin
      eg_in.hdr.bytes  = eg_bytes;
      eg_in.hdr.io_end = eg_io_end;
    end
  end

  sj_head_fifo #(
      .Width(EgEntryW),
      .Depth(2)
  ) u_eg_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((push && needs_hdr) || late_push),
      .in_ready (eg_in_ready),
      .in_data  (eg_in),
      .out_valid(ctx_eg_hdr_valid),
      .out_ready(eg_ctx_hdr_ready),
      .out_data (eg_head),
      .count    (eg_count)
  );

  assign ctx_eg_hdr = eg_head.hdr;

  // A chunk's first segment leaves no earlier than its egress header, and a
  // tq_pop segment after its tweak request has left. The credits count
  // headers and requests that left ahead of their segment. A segment that
  // still waits for its header is offered with hdr_wait, and sj_top lets it
  // through in the cycle the header is taken, so the egress handshake never
  // reaches a port of this unit. A late header belongs to an earlier chunk,
  // so it earns no credit, and a waiting segment is not offered while one is
  // at the head.
  logic [1:0] hdr_credit_q;
  logic [1:0] twk_credit_q;
  logic seg_hdr_ok;
  logic seg_twk_ok;
  logic seg_valid;
  logic twk_pop;
  logic eg_pop_own;
  logic late_ahead;

  assign eg_pop = ctx_eg_hdr_valid && eg_ctx_hdr_ready;
  assign eg_pop_own = eg_pop && !eg_head.late;
  assign late_ahead = ctx_eg_hdr_valid && eg_head.late;
  assign twk_pop = ctx_twk_req_valid && twk_ctx_req_ready;
  assign seg_twk_ok = !seg_head.seg.tq_pop || twk_credit_q != '0;
  assign seg_hdr_ok = !ctx_ing_seg_hdr_wait || eg_pop;
  assign ctx_ing_seg_offer = seg_head_valid && seg_twk_ok && !(ctx_ing_seg_hdr_wait && late_ahead);
  assign ctx_ing_seg_hdr_wait = seg_head_valid && seg_head.needs_hdr && hdr_credit_q == '0;
  assign seg_valid = ctx_ing_seg_offer && seg_hdr_ok;
  assign ctx_ing_seg = seg_head.seg;
  assign seg_pop = seg_valid && ing_ctx_seg_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_credit_q <= '0;
      twk_credit_q <= '0;
    end else begin
      if (eg_pop_own != (seg_pop && seg_head.needs_hdr)) begin
        hdr_credit_q <= eg_pop_own ? hdr_credit_q + 1'b1 : hdr_credit_q - 1'b1;
      end
      if (twk_pop != (seg_pop && seg_head.seg.tq_pop)) begin
        twk_credit_q <= twk_pop ? twk_credit_q + 1'b1 : twk_credit_q - 1'b1;
      end
    end
  end

  // Cut stage registers
  kind_e kind_load;
  err_code_e code_load;
  logic [CtxW-1:0] ctx_load;
  logic [ChunkBytesW-1:0] bytes_load;
  plan_rec_t rec_load;
  logic max_load;

  assign kind_load  = hold_valid_q ? kind_hold_q : read_kind;
  assign code_load  = hold_valid_q ? code_hold_q : read_code;
  assign ctx_load   = hold_valid_q ? ctx_hold_q : hdr_read_q.ctx;
  assign bytes_load = hold_valid_q ? bytes_hold_q : hdr_read_q.bytes;
  assign rec_load   = hold_valid_q ? hold_rec : read_rec;
  assign max_load   = hold_valid_q ? hold_max : read_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q <= 1'b0;
      first_cut_q <= 1'b0;
      wrap_cut_q  <= 1'b0;
      ends_cut_q  <= 1'b0;
      split_cut_q <= 1'b0;
      steal_cut_q <= 1'b0;
      kind_cut_q  <= KindIdle;
    end else if (cut_load) begin
      cut_valid_q <= 1'b1;
      first_cut_q <= 1'b1;
      wrap_cut_q  <= 1'b0;
      ends_cut_q  <= 1'b0;
      split_cut_q <= 1'b0;
      steal_cut_q <= kind_load == KindPlan && rec_load.steal;
      kind_cut_q  <= kind_load;
    end else if (cut_done) begin
      cut_valid_q <= 1'b0;
    end else if (push) begin
      first_cut_q <= 1'b0;
      wrap_cut_q  <= max_cut_q;
      ends_cut_q  <= ends;
      split_cut_q <= mode == ModeOverrun;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_load) begin
      code_cut_q  <= code_load;
      ctx_cut_q   <= ctx_load;
      bytes_cut_q <= bytes_load;
      rem_cut_q   <= bytes_load;
      rec_cut_q   <= rec_load;
      max_cut_q   <= max_load;
    end else if (push && !seg_last) begin
      rem_cut_q <= spill;
      rec_cut_q <= mid_rec;
      max_cut_q <= next_max;
    end
    if (push && first_cut_q) begin
      eg_nonzero_q <= hdr_due;
    end
  end

  // Record writes, the write-back first
  assign rec_wr_valid = wb_fire || intake_plan_wr_valid;
  assign rec_wr_ctx = wb_fire ? ctx_cut_q : intake_plan_wr_ctx;
  assign rec_wr_data = wb_fire ? wb_rec : intake_plan_wr_rec;
  assign plan_intake_wr_ready = rec_wr_ready && !wb_fire;

  // Errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_reg_err_valid <= 1'b0;
      ctx_reg_err       <= '0;
    end else begin
      ctx_reg_err_valid <= push && err_now;
      if (push && err_now) begin
        ctx_reg_err.ctx  <= ctx_cut_q;
        ctx_reg_err.code <= err_code;
      end
    end
  end

endmodule
