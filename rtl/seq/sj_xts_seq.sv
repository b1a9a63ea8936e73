// XTS lane sequencer of one direction. Stage 0 takes a group from its ready
// skid with its credits and tweak queue entry, stage 1 settles the unit state,
// reads the key and XORs the tweak in, and stage 2 issues into the lanes in
// sj_top, which take the key straight from the key manager. The tweak and the
// key check ride a delay line beside each lane and are applied at its output,
// and a unit's tail passes as an empty marker ahead of its recombined block.
module sj_xts_seq
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    parameter int NumCtx = 64,
    parameter int NumNs = 8,
    parameter bit Decrypt = 1'b0,
    parameter bit TweakSlot = 1'b0,
    localparam int CreditW = $clog2(Lanes + 1)
) (
    input logic clk,
    input logic rst_n,

    // Piece groups from the repacker
    input  logic               ing_seq_valid,
    output logic               seq_ing_ready,
    input  group_t             ing_seq_group,
    input  logic   [Lanes-1:0] ing_seq_lane_valid,
    input  piece_t [Lanes-1:0] ing_seq_piece,

    // Tweak queue
    input  logic       twk_seq_tq_valid,
    output logic       seq_twk_tq_ready,
    input  tweak_ent_t twk_seq_tq,

    // Tweak record initialisation
    input  logic                  twk_seq_init_valid,
    output logic                  seq_twk_init_ready,
    input  logic       [CtxW-1:0] twk_seq_init_ctx,
    input  tweak_rec_t            twk_seq_init_rec,

    // Key read, answered in the next cycle at the lane inputs
    output logic                 seq_km_rd,
    output logic     [SlotW-1:0] seq_km_slot,
    input  key_rsp_t             km_seq_key,

    // Namespace state for the unit-start check
    input logic [NumNs-1:0]             scope_seq_enable,
    input logic [NumNs-1:0][EpochW-1:0] scope_seq_epoch,

    // A tweak encryption takes lane 0 in this cycle, used when TweakSlot is set
    input logic twk_seq_lane_valid,

    // Lane requests and results
    output logic      [Lanes-1:0]             seq_lane_valid,
    output logic      [Lanes-1:0][BlockW-1:0] seq_lane_block,
    output logic      [Lanes-1:0]             seq_lane_key256,
    output lane_tag_t [Lanes-1:0]             seq_lane_tag,
    input  logic      [Lanes-1:0]             lane_seq_valid,
    input  logic      [Lanes-1:0][BlockW-1:0] lane_seq_block,
    input  lane_tag_t [Lanes-1:0]             lane_seq_tag,

    // Finished pieces, recombined blocks and returned credits
    output logic       [  Lanes-1:0] seq_cts_valid,
    output seq_piece_t [  Lanes-1:0] seq_cts_piece,
    input  logic                     cts_seq_recomb_valid,
    output logic                     seq_cts_recomb_ready,
    input  logic       [ BlockW-1:0] cts_seq_recomb_block,
    input  logic                     cts_seq_recomb_fail,
    input  logic                     cts_seq_credit,
    input  logic       [CreditW-1:0] eg_seq_credit,

    // Unit failures
    output logic     seq_reg_err_valid,
    output err_rpt_t seq_reg_err
);

  localparam int CreditCountW = $clog2(EgressDepth + 1);
  localparam int NsIndexW = (NumNs > 1) ? $clog2(NumNs) : 1;
  localparam int RecW = $bits(tweak_rec_t);
  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

  // Queue entry fields kept for stage 1
  typedef struct packed {
    logic [BlockW-1:0]   tweak;
    logic [SlotW-1:0]    slot;
    logic [GenW-1:0]     gen;
    logic                key256;
    logic                fail;
    logic [ErrCodeW-1:0] code;
  } entry_t;

  typedef struct packed {
    group_t             group;
    logic [Lanes-1:0]   lane_valid;
    piece_t [Lanes-1:0] piece;
  } ingress_beat_t;

  typedef struct packed {
    group_t             group;
    logic [Lanes-1:0]   lane_valid;
    piece_t [Lanes-1:0] piece;
    entry_t             entry;
  } stage1_t;

  typedef struct packed {
    logic [BlockW-1:0]      block;
    logic [BlockW-1:0]      tweak;
    logic [PieceBytesW-1:0] bytes;
    logic                   fail;
    logic                   chunk_last;
    logic                   hold;
    logic                   tail;
  } lane_issue_t;

  typedef struct packed {
    logic [CtxW-1:0]         ctx;
    logic                    idle;
    logic                    write_back;
    logic [Lanes-1:0]        lane_valid;
    lane_issue_t [Lanes-1:0] lane;
    logic                    key_need;
    logic                    has_tail;
    logic [SlotW-1:0]        slot;
    logic [GenW-1:0]         gen;
    logic                    key256;
    logic                    report;
    logic [ErrCodeW-1:0]     code;
    tweak_rec_t              rec;
  } stage2_t;

  logic live_q;
  logic advance;
  logic accept;
  logic [CreditW-1:0] piece_count;
  logic credit_ok;
  logic tweak_ok;
  logic [CreditCountW-1:0] credit_q;

  logic beat_in_ready;
  logic beat_valid;
  ingress_beat_t beat_in;
  ingress_beat_t beat;
  logic entry_in_ready;
  logic entry_valid;
  logic entry_take;
  tweak_ent_t entry_head;

  logic s1_valid_q;
  stage1_t s1_q;
  logic s2_valid_q;
  stage2_t s2_q;
  stage2_t s2_d;

  tweak_rec_t unit_q;
  tweak_rec_t rec_rd_data;
  tweak_rec_t rec_out;
  tweak_rec_t chunk_rec;
  tweak_rec_t base_rec;
  tweak_rec_t unit_rec;
  logic [RecW-1:0] rec_rd_bits;
  logic rec_wr_ready;
  logic unused_entry_id;
  logic unused_snoop_valid;
  logic [CtxW-1:0] unused_snoop_ctx;
  logic [RecW-1:0] unused_snoop_data;
  logic write_back_now;

  logic s2_same_ctx;
  logic key_ok;
  logic s2_key_fail;
  logic key_fail_forward;
  logic ns_in_range;
  logic [NsIndexW-1:0] ns_index;
  logic scope_ok;
  logic base_failed_raw;
  logic pre_fail_raw;
  logic pre_fail;
  logic entry_fail;
  logic scope_fail;
  logic unit_fail;
  logic sticky_fail;
  logic key_read_raw;
  logic [Lanes-1:0] lane_fail;
  logic [Lanes-1:0] lane_fail_raw;
  logic [Lanes:0][BlockW-1:0] lane_tweak;
  logic [BlockW-1:0] next_tweak;
  logic [CreditW-1:0] s1_count;

  logic lane_taken;
  logic key_rd_q;
  logic [SlotW-1:0] key_slot_q;
  logic s2_key_here;
  logic issue_plan;
  logic s1_read;
  logic s2_read;
  logic side_read;

  logic [Lanes-1:0] issue_valid;
  logic [Lanes-1:0] issue_tail;
  logic [Lanes-1:0] issue_fail;
  logic [Lanes-1:0][BlockW-1:0] issue_tweak;
  logic [Lanes-1:0][BlockW-1:0] issue_block;
  logic [Lanes-1:0][BlockW-1:0] lane_out_tweak;
  logic [Lanes-1:0] lane_out_key_fail;

  logic [Lanes-1:0] eg_valid_q;
  seq_piece_t [Lanes-1:0] eg_piece_q;

  // Stealing state
  logic [CtxW-1:0] unit_ctx_q;
  logic [Lanes-1:0] s1_hold;
  logic s1_any_hold;
  logic [Lanes-1:0][BlockW-1:0] piece_tweak;
  logic tail_issue;
  logic wait_q;
  logic gap_q;
  logic recomb_fail_q;
  logic recomb_plan;
  logic recomb_take;
  logic recomb_key_fail;
  logic recomb_key_bad;
  logic recomb_piece_fail;
  logic [BlockW-1:0] recomb_pre_q;
  logic [CtxW-1:0] side_ctx_q;
  tweak_rec_t side_rec_q;
  logic unused_side_rec;
  logic [BlockW-1:0] side_tail_q;
  tweak_rec_t side_fail_rec;
  logic s2_poison;
  logic [Lanes-1:0] line_in_valid;
  logic [Lanes-1:0][BlockW-1:0] line_in_tweak;
  logic [Lanes-1:0] line_in_key_fail;
  logic err_valid_q;
  err_rpt_t err_q;
  logic s2_report;
  err_rpt_t s2_err;

  // Out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Ingress and tweak queue skids. Both readies come from flops, so neither
  // neighbour sees our stalls or its own valid in the same cycle.
  assign beat_in.group = ing_seq_group;
  assign beat_in.lane_valid = ing_seq_lane_valid;
  assign beat_in.piece = ing_seq_piece;

  sj_ready_skid #(
      .Width($bits(ingress_beat_t))
  ) u_beat_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (live_q && ing_seq_valid),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(accept),
      .out_data (beat)
  );

  assign seq_ing_ready = live_q && beat_in_ready;

  sj_ready_skid #(
      .Width($bits(tweak_ent_t))
  ) u_entry_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (live_q && twk_seq_tq_valid),
      .in_ready (entry_in_ready),
      .in_data  (twk_seq_tq),
      .out_valid(entry_valid),
      .out_ready(entry_take),
      .out_data (entry_head)
  );

  assign seq_twk_tq_ready = live_q && entry_in_ready;

  // The entry's context and unit are checked against the group by the checker
  assign unused_entry_id = ^{entry_head.ctx, entry_head.unit};

  // Stage 0: credits and the tweak queue decide the take. A tweak encryption
  // on lane 0 holds the whole pipeline for that cycle, and so do a tail
  // waiting for its recombined block, the cycle after a recombined block on
  // one lane, and the cycle after one that failed its key check, in which we
  // write the failure into the tweak record.
  assign lane_taken = TweakSlot && twk_seq_lane_valid;
  assign advance = s2_valid_q ? (issue_plan && !lane_taken) : !recomb_fail_q;

  always_comb begin
    piece_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      piece_count = piece_count + CreditW'(beat.lane_valid[lane]);
    end
  end

  // While a tail waits we keep one credit back for its recombined block
  assign credit_ok = credit_q >= CreditCountW'(piece_count) + CreditCountW'(wait_q);
  assign tweak_ok = !beat.group.tq_pop || entry_valid;
  assign accept = beat_valid && advance && credit_ok && tweak_ok;
  assign entry_take = accept && beat.group.tq_pop;

  // Egress credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditCountW'(EgressDepth);
    end else if (accept || recomb_take || cts_seq_credit || (eg_seq_credit != '0)) begin
      credit_q <= credit_q - (accept ? CreditCountW'(piece_count) : '0)
          - CreditCountW'(recomb_take) + CreditCountW'(eg_seq_credit)
          + CreditCountW'(cts_seq_credit);
    end
  end

  // Stage 1 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_q.group      <= beat.group;
      s1_q.lane_valid <= beat.lane_valid;
      s1_q.piece      <= beat.piece;
    end
    if (entry_take) begin
      s1_q.entry.tweak  <= entry_head.tweak;
      s1_q.entry.slot   <= entry_head.slot;
      s1_q.entry.gen    <= entry_head.gen;
      s1_q.entry.key256 <= entry_head.key256;
      s1_q.entry.fail   <= entry_head.fail;
      s1_q.entry.code   <= entry_head.code;
    end
  end

  // Tweak record. Our chunk-end writes and recombined-block failures go ahead
  // of the generator's initial writes, one write a cycle, so the buffer never
  // refuses ours. The generator is held off for as long as a chunk end waits
  // in stage 2, because whether it issues in this cycle is not known in time.
  assign write_back_now = advance && s2_valid_q && s2_q.write_back;
  assign seq_twk_init_ready = live_q && rec_wr_ready && !(s2_valid_q && s2_q.write_back)
      && !recomb_fail_q;
  assign rec_rd_data = tweak_rec_t'(rec_rd_bits);

  sj_rec_wbuf #(
      .Width  (RecW),
      .NumCtx (NumCtx),
      .Entries(2)
  ) u_tweak_rec (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (write_back_now || recomb_fail_q || (live_q && twk_seq_init_valid)),
      .wr_ready   (rec_wr_ready),
      .wr_ctx     (write_back_now ? s2_q.ctx : (recomb_fail_q ? side_ctx_q : twk_seq_init_ctx)),
      .wr_data    (write_back_now ? rec_out : (recomb_fail_q ? side_fail_rec : twk_seq_init_rec)),
      .rd_en      (accept && beat.group.chunk_first && !beat.group.idle),
      .rd_ctx     (beat.group.ctx),
      .rd_data    (rec_rd_bits),
      .rd_consume (advance && s1_valid_q && s1_q.group.chunk_first && !s1_q.group.idle),
      .snoop_valid(unused_snoop_valid),
      .snoop_ctx  (unused_snoop_ctx),
      .snoop_data (unused_snoop_data)
  );

  // Stage 2 key check
  assign key_ok = km_seq_key.valid && !km_seq_key.closing && (km_seq_key.gen == s2_q.gen)
      && (km_seq_key.key256 == s2_q.key256);
  assign s2_key_fail = advance && s2_valid_q && s2_q.key_need && !key_ok;

  always_comb begin
    rec_out = s2_q.rec;
    rec_out.failed = s2_q.rec.failed || s2_key_fail;
  end

  // Stage 1 unit state. The chunk's record write in stage 2 lands in the
  // buffer only this cycle, after our read, so we take it from stage 2.
  assign s2_same_ctx = s2_valid_q && !s2_q.idle && (s2_q.ctx == s1_q.group.ctx);
  assign key_fail_forward = s2_key_fail && s2_same_ctx;
  assign chunk_rec = (s2_same_ctx && s2_q.write_back) ? rec_out : rec_rd_data;

  always_comb begin
    base_rec = s1_q.group.chunk_first ? chunk_rec : unit_q;
    unit_rec = base_rec;
    if (s1_q.group.tq_pop) begin
      unit_rec.tweak  = s1_q.entry.tweak;
      unit_rec.slot   = s1_q.entry.slot;
      unit_rec.gen    = s1_q.entry.gen;
      unit_rec.key256 = s1_q.entry.key256;
    end
  end

  // Namespace check at a unit start
  assign ns_in_range = int'(base_rec.ns) < NumNs;
  assign ns_index = NsIndexW'(base_rec.ns);
  assign scope_ok = ns_in_range && scope_seq_enable[ns_index]
      && (scope_seq_epoch[ns_index] == base_rec.epoch);

  // Failures. A framing failure on one piece carries on to the pieces behind
  // it. The raw flags leave out this cycle's key check and feed the key read.
  assign base_failed_raw = s1_q.group.chunk_first
      ? ((s2_same_ctx && s2_q.write_back) ? s2_q.rec.failed : rec_rd_data.failed) : unit_q.failed;
  assign pre_fail_raw = base_failed_raw || s1_q.group.fail;
  assign pre_fail = base_rec.failed || s1_q.group.fail || key_fail_forward;
  assign entry_fail = s1_q.group.tq_pop && s1_q.entry.fail;
  assign scope_fail = s1_q.group.unit_begin && !scope_ok;
  assign unit_fail = pre_fail || entry_fail || scope_fail;

  // A unit's tail is the only short piece that may pass
  always_comb begin
    logic running;
    logic running_raw;
    logic short;
    running = unit_fail || s1_q.group.idle;
    running_raw = pre_fail_raw || entry_fail || s1_q.group.idle;
    sticky_fail = unit_fail;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (s1_q.lane_valid[lane] && s1_q.piece[lane].fail) begin
        running = 1'b1;
        running_raw = 1'b1;
        sticky_fail = 1'b1;
      end
      short = (s1_q.piece[lane].bytes != FullBytes) && !s1_q.piece[lane].tail;
      lane_fail[lane] = running || short;
      lane_fail_raw[lane] = running_raw || short;
    end
  end

  // The key read leaves out the scope check and the key check of stage 2,
  // which come from ports, so it may fetch a key that a failed unit does not
  // use. A tail needs no key.
  always_comb begin
    key_read_raw = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      key_read_raw = key_read_raw || (s1_q.lane_valid[lane] && !lane_fail_raw[lane]
          && !s1_q.piece[lane].tail);
    end
  end

  // Tweak per lane, and the running tweak after this group
  assign lane_tweak[0] = unit_rec.tweak;
  for (genvar lane = 1; lane <= Lanes; lane++) begin : g_double
    assign lane_tweak[lane] = xts_double(lane_tweak[lane-1]);
  end

  // In the decrypt direction a held block takes the tweak one past its own
  // and does not advance the running tweak, so a tail beside it takes its
  // position's tweak.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      s1_hold[lane] = Decrypt && s1_q.lane_valid[lane] && s1_q.piece[lane].hold;
    end
    s1_any_hold = |s1_hold;
    for (int lane = 0; lane < Lanes; lane++) begin
      piece_tweak[lane] = lane_tweak[lane];
      if (s1_hold[lane]) begin
        piece_tweak[lane] = lane_tweak[lane+1];
      end else if ((lane > 0) && s1_hold[(lane+Lanes-1)%Lanes]) begin
        piece_tweak[lane] = lane_tweak[(lane+Lanes-1)%Lanes];
      end
    end
  end

  always_comb begin
    s1_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      s1_count = s1_count + CreditW'(s1_q.lane_valid[lane]);
    end
    s1_count   = s1_count - CreditW'(s1_any_hold);
    next_tweak = lane_tweak[0];
    for (int lane = 1; lane <= Lanes; lane++) begin
      if (s1_count == CreditW'(lane)) begin
        next_tweak = lane_tweak[lane];
      end
    end
  end

  // Stage 2 contents
  always_comb begin
    s2_d.ctx = s1_q.group.ctx;
    s2_d.idle = s1_q.group.idle;
    s2_d.write_back = s1_q.group.chunk_last && !s1_q.group.idle;
    s2_d.lane_valid = s1_q.lane_valid;
    s2_d.key_need = 1'b0;
    s2_d.has_tail = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      s2_d.lane[lane].block = s1_q.piece[lane].data ^ (s1_q.piece[lane].tail ? '0 : piece_tweak[lane]);
      if (lane_fail[lane]) begin
        s2_d.lane[lane].block = '0;
      end
      s2_d.lane[lane].tweak = piece_tweak[lane];
      s2_d.lane[lane].bytes = s1_q.piece[lane].bytes;
      s2_d.lane[lane].fail = lane_fail[lane];
      s2_d.lane[lane].chunk_last = s1_q.lane_valid[lane] && s1_q.piece[lane].out_last;
      s2_d.lane[lane].hold = s1_q.piece[lane].hold;
      s2_d.lane[lane].tail = s1_q.piece[lane].tail;
      s2_d.key_need = s2_d.key_need || (s1_q.lane_valid[lane] && !lane_fail[lane]
          && !s1_q.piece[lane].tail);
      s2_d.has_tail = s2_d.has_tail || (s1_q.lane_valid[lane] && s1_q.piece[lane].tail);
    end
    s2_d.slot = unit_rec.slot;
    s2_d.gen = unit_rec.gen;
    s2_d.key256 = unit_rec.key256;
    s2_d.report = !s1_q.group.idle && !pre_fail && (entry_fail || scope_fail);
    s2_d.code = entry_fail ? s1_q.entry.code : ErrEpoch;
    s2_d.rec = unit_rec;
    s2_d.rec.tweak = next_tweak;
    s2_d.rec.failed = sticky_fail;
  end

  // Running unit state. A key failure in stage 2 reaches the state here when
  // no later group of the same I/O has passed stage 1 yet, and so does a
  // failed recombined block when the state is still its I/O's.
  always_ff @(posedge clk) begin
    if (advance && s1_valid_q && !s1_q.group.idle) begin
      unit_q <= s2_d.rec;
      unit_ctx_q <= s1_q.group.ctx;
    end else if (s2_key_fail || (recomb_fail_q && (unit_ctx_q == side_ctx_q))) begin
      unit_q.failed <= 1'b1;
    end
  end

  // Stage 2 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // A group of the same I/O that reached stage 2 before its recombined block
  // failed is failed where it waits
  assign s2_poison = recomb_fail_q && s2_valid_q && !s2_q.idle && (s2_q.ctx == side_ctx_q);

  always_ff @(posedge clk) begin
    if (advance && s1_valid_q) begin
      s2_q <= s2_d;
    end else if (s2_poison) begin
      s2_q.key_need <= 1'b0;
      s2_q.report <= 1'b0;
      s2_q.rec.failed <= 1'b1;
      for (int lane = 0; lane < Lanes; lane++) begin
        s2_q.lane[lane].fail  <= 1'b1;
        s2_q.lane[lane].block <= '0;
      end
    end
  end

  // Key reads. The key answers at the lane inputs one cycle after its read,
  // so stage 2 issues only when last cycle's read was of its slot. We decide
  // the read from flops alone and assume that a planned issue goes ahead. A
  // tweak encryption that takes the lane instead can cost a second cycle,
  // when the group behind needs another slot and stage 2 reads its key again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_rd_q <= 1'b0;
    end else begin
      key_rd_q <= seq_km_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_km_rd) begin
      key_slot_q <= seq_km_slot;
    end
  end

  assign s2_key_here = key_rd_q && (key_slot_q == s2_q.slot);
  assign issue_plan = s2_valid_q && !wait_q && !gap_q && !recomb_fail_q
      && (s2_key_here || !s2_q.key_need);

  // While a tail waits we read its unit's key in every cycle, so that it is
  // there when the recombined block arrives. Only a recombined block that
  // cannot lose the lane lets the read go to stage 2 in its own cycle.
  assign side_read = wait_q && !(!TweakSlot && recomb_plan);
  assign s1_read = !side_read && s1_valid_q && !s1_q.group.idle && key_read_raw
      && (!s2_valid_q || issue_plan) && !recomb_fail_q;
  assign s2_read = !side_read && !s1_read && s2_valid_q && s2_q.key_need;
  assign seq_km_rd = side_read || s1_read || s2_read;
  assign seq_km_slot = side_read ? side_rec_q.slot : (s1_read ? unit_rec.slot : s2_q.slot);

  // Tail and recombined block
  assign tail_issue = advance && s2_valid_q && s2_q.has_tail;

  // The recombined block's key check reads the rest of the side record
  assign unused_side_rec = ^{side_rec_q.gen, side_rec_q.failed, side_rec_q.ns, side_rec_q.epoch};

  sj_seq_steal #(
      .Lanes(Lanes)
  ) u_steal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tail_issue          (tail_issue),
      .issue_ctx           (s2_q.ctx),
      .issue_rec           (s2_q.rec),
      .issue_tail          (issue_tail),
      .issue_fail          (issue_fail),
      .issue_tweak         (issue_tweak),
      .issue_block         (issue_block),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .credit_free         (credit_q != '0),
      .key_here            (key_rd_q && (key_slot_q == side_rec_q.slot)),
      .lane_taken          (lane_taken),
      .km_seq_key          (km_seq_key),
      .wait_q              (wait_q),
      .gap_q               (gap_q),
      .recomb_plan         (recomb_plan),
      .recomb_take         (recomb_take),
      .recomb_key_fail     (recomb_key_fail),
      .recomb_key_bad      (recomb_key_bad),
      .recomb_piece_fail   (recomb_piece_fail),
      .recomb_fail_q       (recomb_fail_q),
      .recomb_pre_q        (recomb_pre_q),
      .side_ctx_q          (side_ctx_q),
      .side_rec_q          (side_rec_q),
      .side_fail_rec       (side_fail_rec),
      .side_tail_q         (side_tail_q)
  );

  // Lane requests, from flops only. In the small build's write direction a
  // tweak encryption takes lane 0 ahead of us in sj_top, and then nothing of
  // ours counts as issued. A tail enters as an empty marker.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic recomb_here;

    assign recomb_here = (lane == 0) && recomb_plan;
    assign issue_valid[lane] = advance && s2_valid_q && s2_q.lane_valid[lane];
    assign issue_tail[lane] = s2_q.lane_valid[lane] && s2_q.lane[lane].tail;
    assign issue_fail[lane] = s2_q.lane[lane].fail || s2_key_fail;
    assign issue_tweak[lane] = s2_q.lane[lane].tweak;
    assign issue_block[lane] = s2_q.lane[lane].block;
    assign line_in_valid[lane] = issue_valid[lane] || ((lane == 0) && recomb_take);
    assign line_in_tweak[lane] = ((lane == 0) && recomb_take) ? side_rec_q.tweak
        : s2_q.lane[lane].tweak;
    assign line_in_key_fail[lane] = ((lane == 0) && recomb_take) ? recomb_key_bad : s2_key_fail;

    always_comb begin
      seq_lane_valid[lane] = issue_plan && s2_q.lane_valid[lane];
      seq_lane_block[lane] = s2_q.lane[lane].tail ? '0 : s2_q.lane[lane].block;
      seq_lane_key256[lane] = s2_q.key256;
      seq_lane_tag[lane].ctx = s2_q.ctx;
      seq_lane_tag[lane].bytes = s2_q.lane[lane].bytes;
      seq_lane_tag[lane].fail = s2_q.lane[lane].fail;
      seq_lane_tag[lane].chunk_last = s2_q.lane[lane].chunk_last;
      seq_lane_tag[lane].hold = s2_q.lane[lane].hold;
      seq_lane_tag[lane].tail = s2_q.lane[lane].tail;
      seq_lane_tag[lane].recomb = 1'b0;
      seq_lane_tag[lane].tweak = 1'b0;
      if (recomb_here) begin
        seq_lane_valid[lane] = 1'b1;
        seq_lane_block[lane] = recomb_piece_fail ? '0 : recomb_pre_q;
        seq_lane_key256[lane] = side_rec_q.key256;
        seq_lane_tag[lane] = '0;
        seq_lane_tag[lane].ctx = side_ctx_q;
        seq_lane_tag[lane].bytes = FullBytes;
        seq_lane_tag[lane].fail = recomb_piece_fail;
        seq_lane_tag[lane].recomb = 1'b1;
      end
    end

    // Tweak and key check delay line beside the lane
    logic [LaneLatency-1:0] line_valid_q;
    logic [BlockW-1:0] line_tweak_q[LaneLatency];
    logic [LaneLatency-1:0] line_key_fail_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q <= '0;
      end else begin
        line_valid_q <= {line_valid_q[LaneLatency-2:0], line_in_valid[lane]};
      end
    end

    always_ff @(posedge clk) begin
      if (line_in_valid[lane]) begin
        line_tweak_q[0] <= line_in_tweak[lane];
        line_key_fail_q[0] <= line_in_key_fail[lane];
      end
      for (int stage = 1; stage < LaneLatency; stage++) begin
        if (line_valid_q[stage-1]) begin
          line_tweak_q[stage] <= line_tweak_q[stage-1];
          line_key_fail_q[stage] <= line_key_fail_q[stage-1];
        end
      end
    end

    assign lane_out_tweak[lane] = line_tweak_q[LaneLatency-1];
    assign lane_out_key_fail[lane] = line_key_fail_q[LaneLatency-1];

    // Post-XOR. A tail marker picks its bytes up from the side register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eg_valid_q[lane] <= 1'b0;
      end else begin
        eg_valid_q[lane] <= lane_seq_valid[lane] && !lane_seq_tag[lane].tweak;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_seq_valid[lane] && !lane_seq_tag[lane].tweak) begin
        eg_piece_q[lane].data <= (lane_seq_tag[lane].fail || lane_out_key_fail[lane]) ? '0
            : (lane_seq_tag[lane].tail ? side_tail_q
            : (lane_seq_block[lane] ^ lane_out_tweak[lane]));
        eg_piece_q[lane].bytes <= lane_seq_tag[lane].bytes;
        eg_piece_q[lane].ctx <= lane_seq_tag[lane].ctx;
        eg_piece_q[lane].fail <= lane_seq_tag[lane].fail || lane_out_key_fail[lane];
        eg_piece_q[lane].chunk_last <= lane_seq_tag[lane].chunk_last;
        eg_piece_q[lane].hold <= lane_seq_tag[lane].hold;
        eg_piece_q[lane].tail <= lane_seq_tag[lane].tail;
        eg_piece_q[lane].recomb <= lane_seq_tag[lane].recomb;
      end
    end
  end

  assign seq_cts_valid = eg_valid_q;
  assign seq_cts_piece = eg_piece_q;

  // One report for the first failure of an I/O that we find ourselves. A
  // recombined block is taken only in a cycle without issue.
  assign s2_report = (advance && s2_valid_q && (s2_q.report || s2_key_fail)) || recomb_key_fail;
  assign s2_err.ctx = recomb_key_fail ? side_ctx_q : s2_q.ctx;
  assign s2_err.code = (s2_q.report && !recomb_key_fail) ? s2_q.code : ErrSlot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= s2_report;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_report) begin
      err_q <= s2_err;
    end
  end

  assign seq_reg_err_valid = err_valid_q;
  assign seq_reg_err = err_q;

endmodule
