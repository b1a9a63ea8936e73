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

    // A tweak encryption takes lane 0 in this cycle, and a write port bubble
    // makes room for one, both used when TweakSlot is set
    input logic twk_seq_lane_valid,
    input logic twk_seq_bubble,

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
  localparam logic [PieceBytesW-1:0] FullBytes = PieceBytesW'(BlockW / 8);

  typedef struct packed {
    group_t             group;
    logic [Lanes-1:0]   lane_valid;
    piece_t [Lanes-1:0] piece;
  } ingress_beat_t;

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
    logic                    key_wait;
    logic                    has_tail;
    logic [BlockW-1:0]       tail_block;
    logic [SlotW-1:0]        slot;
    logic [GenW-1:0]         gen;
    logic                    key256;
    logic                    report;
    logic [ErrCodeW-1:0]     code;
    tweak_rec_t              rec;
  } stage2_t;

  typedef struct packed {
    logic [BlockW-1:0] block;
    logic              key256;
    lane_tag_t         tag;
  } lane_req_t;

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
  logic s1_key_wait_q;
  logic s2_valid_q;
  stage2_t s2_q;
  stage2_t s2_d;
  stage2_t s2_next;

  logic rec_rd_en;
  logic [SlotW-1:0] slot_copy_rd;

  logic key_ok;
  logic s2_key_fail;
  logic beat_key_wait;

  logic lane_taken;
  logic slot_next;
  logic issue_plan_q;
  logic [Lanes-1:0] lane_valid_q;
  lane_req_t lane0_req_d;
  lane_req_t lane0_req_q;
  logic km_rd_q;
  logic km_from_copy_q;
  logic [SlotW-1:0] km_slot_q;

  // Next-cycle plan
  logic load_s2;
  logic s1_valid_d;
  logic s2_valid_d;
  logic s1_key_wait_d;
  logic s2_key_wait_d;
  logic [Lanes-1:0] s2_lane_valid_d;
  logic [SlotW-1:0] s1_slot_d;
  logic s1_slot_copy_d;
  logic [SlotW-1:0] s2_slot_d;
  logic [SlotW-1:0] side_slot_d;
  logic s2_key_here_d;
  logic issue_plan_d;
  logic side_read_d;
  logic s1_read_d;
  logic s2_read_d;
  logic km_rd_d;
  logic km_from_copy_d;
  logic [SlotW-1:0] km_slot_d;
  logic credit_free_d;
  logic wait_d;
  logic gap_d;
  logic recomb_plan_d;

  logic [Lanes-1:0] issue_valid;
  logic [Lanes-1:0] issue_tail;
  logic [Lanes-1:0] issue_fail;
  logic [Lanes-1:0][BlockW-1:0] issue_tweak;

  logic [Lanes-1:0] eg_valid_q;
  seq_piece_t [Lanes-1:0] eg_piece_q;

  // Stealing state
  logic tail_issue;
  logic wait_q;
  logic recomb_fail_q;
  logic recomb_take;
  logic recomb_key_fail;
  logic recomb_key_bad;
  logic [BlockW-1:0] recomb_pre_d;
  logic recomb_piece_fail_d;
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

  // Stage 0: credits and the tweak queue decide the take. A tweak encryption
  // on lane 0 holds the whole pipeline for that cycle, and so do a tail
  // waiting for its recombined block, the cycle after a recombined block on
  // one lane, and the cycle after one that failed its key check, in which we
  // write the failure into the tweak record.
  assign lane_taken = TweakSlot && twk_seq_lane_valid;
  assign advance = s2_valid_q ? (issue_plan_q && !lane_taken) : !recomb_fail_q;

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
  assign rec_rd_en = accept && beat.group.chunk_first && !beat.group.idle;

  // Whether the group will want a key. This leaves out the record's failed
  // bit, the scope check and the key check, which are known too late, so a
  // unit that has failed on one of them may still read and wait for its key.
  always_comb begin
    logic running;
    running = beat.group.idle || beat.group.fail || (beat.group.tq_pop && entry_head.fail);
    beat_key_wait = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (beat.lane_valid[lane] && beat.piece[lane].fail) begin
        running = 1'b1;
      end
      if (beat.lane_valid[lane] && !running && !beat.piece[lane].tail
          && (beat.piece[lane].bytes == FullBytes)) begin
        beat_key_wait = 1'b1;
      end
    end
  end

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

  // Stage 1 valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= accept;
    end
  end

  // Stage 2 key check
  assign key_ok = km_seq_key.valid && !km_seq_key.closing && (km_seq_key.gen == s2_q.gen)
      && (km_seq_key.key256 == s2_q.key256);
  assign s2_key_fail = advance && s2_valid_q && s2_q.key_need && !key_ok;

  // Stage 1 unit state, tweak record and stage 2 contents
  sj_seq_unit #(
      .Lanes   (Lanes),
      .NumCtx  (NumCtx),
      .NumNs   (NumNs),
      .Decrypt (Decrypt),
      .stage2_t(stage2_t)
  ) u_unit (
      .clk               (clk),
      .rst_n             (rst_n),
      .live_q            (live_q),
      .advance           (advance),
      .s1_valid_q        (s1_valid_q),
      .s2_valid_q        (s2_valid_q),
      .s2_ctx_q          (s2_q.ctx),
      .s2_idle_q         (s2_q.idle),
      .s2_write_back_q   (s2_q.write_back),
      .s2_rec_q          (s2_q.rec),
      .s2_key_fail       (s2_key_fail),
      .accept            (accept),
      .beat_group        (beat.group),
      .beat_lane_valid   (beat.lane_valid),
      .beat_piece        (beat.piece),
      .beat_key_wait     (beat_key_wait),
      .entry_head        (entry_head),
      .rec_rd_en         (rec_rd_en),
      .twk_seq_init_valid(twk_seq_init_valid),
      .seq_twk_init_ready(seq_twk_init_ready),
      .twk_seq_init_ctx  (twk_seq_init_ctx),
      .twk_seq_init_rec  (twk_seq_init_rec),
      .scope_seq_enable  (scope_seq_enable),
      .scope_seq_epoch   (scope_seq_epoch),
      .recomb_fail_q     (recomb_fail_q),
      .side_ctx_q        (side_ctx_q),
      .side_fail_rec     (side_fail_rec),
      .s1_key_wait_q     (s1_key_wait_q),
      .s2_d              (s2_d),
      .s1_slot_d         (s1_slot_d),
      .s1_slot_copy_d    (s1_slot_copy_d),
      .slot_copy_rd      (slot_copy_rd)
  );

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

  always_comb begin
    s2_next = s2_q;
    if (load_s2) begin
      s2_next = s2_d;
    end else if (s2_poison) begin
      s2_next.key_need = 1'b0;
      s2_next.key_wait = 1'b0;
      s2_next.report = 1'b0;
      s2_next.rec.failed = 1'b1;
      for (int lane = 0; lane < Lanes; lane++) begin
        s2_next.lane[lane].fail  = 1'b1;
        s2_next.lane[lane].block = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2 || s2_poison) begin
      s2_q <= s2_next;
    end
  end

  // Key reads and lane requests are planned a cycle ahead from next-state
  // logic and leave from flops, to keep the unit's output paths short. The
  // key answers at the lane inputs one cycle after its read, so stage 2
  // issues only when last cycle's read was of its slot. We assume that a
  // planned issue goes ahead. A tweak encryption that takes the lane instead,
  // without the bubble ahead of it that the generator always asks for, can
  // cost a second cycle, when the group behind needs another slot and stage
  // 2 reads its key again.
  assign load_s2 = advance && s1_valid_q;
  assign s1_valid_d = advance ? accept : s1_valid_q;
  assign s2_valid_d = advance ? s1_valid_q : s2_valid_q;
  assign s1_key_wait_d = accept ? beat_key_wait : s1_key_wait_q;
  assign s2_key_wait_d = s2_next.key_wait;
  assign s2_lane_valid_d = s2_next.lane_valid;
  assign s2_slot_d = s2_next.slot;

  // Both compares run beside the load decision, which depends on a port
  assign s2_key_here_d = km_rd_q && (load_s2 ? (seq_km_slot == s2_d.slot)
      : (seq_km_slot == s2_q.slot));

  // Tweak slot ahead. A bubble asked for at the write port in cycle t leaves
  // lane 0 to a tweak encryption in cycle t + 1 + IngressIssueCycles, and we
  // plan no issue into that cycle. A group that would have issued there runs
  // at least a cycle ahead of the latency target, which the wait costs it,
  // whereas losing the lane after a planned issue could cost it two.
  // Groups at the target have a free cycle there, made by the bubble.
  if (TweakSlot) begin : g_slot_next
    logic [IngressIssueCycles-1:0] bubble_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bubble_q <= '0;
      end else begin
        bubble_q <= {bubble_q[IngressIssueCycles-2:0], twk_seq_bubble};
      end
    end

    assign slot_next = bubble_q[IngressIssueCycles-1];
  end else begin : g_no_slot_next
    logic unused_bubble;
    assign slot_next = 1'b0;
    assign unused_bubble = twk_seq_bubble;
  end

  // A recombined block is only held while its tail waits, and then stage 0
  // keeps a credit back for it, so a credit is free next cycle exactly when
  // one is held or returned now
  assign credit_free_d = (credit_q != '0) || (eg_seq_credit != '0) || cts_seq_credit;

  assign issue_plan_d = s2_valid_d && !wait_d && !gap_d && !recomb_key_fail && !slot_next
      && (s2_key_here_d || !s2_key_wait_d);

  // While a tail waits we read its unit's key in every cycle, so that it is
  // there when the recombined block arrives. Only a recombined block that
  // cannot lose the lane lets the read go to stage 2 in its own cycle.
  assign side_slot_d = tail_issue ? s2_q.rec.slot : side_rec_q.slot;
  assign side_read_d = wait_d && !(!TweakSlot && recomb_plan_d);
  assign s1_read_d = !side_read_d && s1_valid_d && s1_key_wait_d
      && (!s2_valid_d || issue_plan_d) && !recomb_key_fail;
  assign s2_read_d = !side_read_d && !s1_read_d && s2_valid_d && s2_key_wait_d;
  assign km_rd_d = side_read_d || s1_read_d || s2_read_d;
  assign km_from_copy_d = !side_read_d && s1_read_d && s1_slot_copy_d;
  assign km_slot_d = side_read_d ? side_slot_d : (s1_read_d ? s1_slot_d : s2_slot_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_plan_q <= 1'b0;
      lane_valid_q <= '0;
      km_rd_q <= 1'b0;
      km_from_copy_q <= 1'b0;
    end else begin
      issue_plan_q <= issue_plan_d;
      for (int lane = 0; lane < Lanes; lane++) begin
        lane_valid_q[lane] <= (issue_plan_d && s2_lane_valid_d[lane])
            || ((lane == 0) && recomb_plan_d);
      end
      km_rd_q <= km_rd_d;
      km_from_copy_q <= km_from_copy_d;
    end
  end

  always_ff @(posedge clk) begin
    if (km_rd_d) begin
      km_slot_q <= km_slot_d;
    end
  end

  // Lane 0 request register. Lane 0 chooses between stage 2 and the
  // recombined block, so it gets a copy of its request of its own, loaded
  // with next cycle's choice, to keep that select off the output ports.
  always_comb begin
    lane0_req_d.block = s2_next.lane[0].block;
    lane0_req_d.key256 = s2_next.key256;
    lane0_req_d.tag = '0;
    lane0_req_d.tag.ctx = s2_next.ctx;
    lane0_req_d.tag.bytes = s2_next.lane[0].bytes;
    lane0_req_d.tag.fail = s2_next.lane[0].fail;
    lane0_req_d.tag.chunk_last = s2_next.lane[0].chunk_last;
    lane0_req_d.tag.hold = s2_next.lane[0].hold;
    lane0_req_d.tag.tail = s2_next.lane[0].tail;
    if (recomb_plan_d) begin
      lane0_req_d.block = recomb_pre_d;
      lane0_req_d.key256 = side_rec_q.key256;
      lane0_req_d.tag.ctx = side_ctx_q;
      lane0_req_d.tag.bytes = FullBytes;
      lane0_req_d.tag.fail = recomb_piece_fail_d;
      lane0_req_d.tag.chunk_last = 1'b0;
      lane0_req_d.tag.hold = 1'b0;
      lane0_req_d.tag.tail = 1'b0;
      lane0_req_d.tag.recomb = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    lane0_req_q <= lane0_req_d;
  end

  assign seq_km_rd = km_rd_q;
  assign seq_km_slot = km_from_copy_q ? slot_copy_rd : km_slot_q;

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
      .issue_tail_block    (s2_q.tail_block),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .credit_free_d       (credit_free_d),
      .key_read            (km_rd_q),
      .key_slot            (seq_km_slot),
      .lane_taken          (lane_taken),
      .km_seq_key          (km_seq_key),
      .wait_q              (wait_q),
      .wait_d              (wait_d),
      .gap_d               (gap_d),
      .recomb_plan_d       (recomb_plan_d),
      .recomb_take         (recomb_take),
      .recomb_key_fail     (recomb_key_fail),
      .recomb_key_bad      (recomb_key_bad),
      .recomb_fail_q       (recomb_fail_q),
      .recomb_pre_d        (recomb_pre_d),
      .recomb_piece_fail_d (recomb_piece_fail_d),
      .side_ctx_q          (side_ctx_q),
      .side_rec_q          (side_rec_q),
      .side_fail_rec       (side_fail_rec),
      .side_tail_q         (side_tail_q)
  );

  // Lane requests, all from flops. In the small build's write direction a
  // tweak encryption takes lane 0 ahead of us in sj_top, and then nothing of
  // ours counts as issued. A tail enters as an empty marker.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign issue_valid[lane] = advance && s2_valid_q && s2_q.lane_valid[lane];
    assign issue_tail[lane] = s2_q.lane_valid[lane] && s2_q.lane[lane].tail;
    assign issue_fail[lane] = s2_q.lane[lane].fail || s2_key_fail;
    assign issue_tweak[lane] = s2_q.lane[lane].tweak;
    assign line_in_valid[lane] = issue_valid[lane] || ((lane == 0) && recomb_take);
    assign line_in_tweak[lane] = ((lane == 0) && recomb_take) ? side_rec_q.tweak
        : s2_q.lane[lane].tweak;
    assign line_in_key_fail[lane] = ((lane == 0) && recomb_take) ? recomb_key_bad : s2_key_fail;

    assign seq_lane_valid[lane] = lane_valid_q[lane];

    if (lane == 0) begin : g_first
      assign seq_lane_block[lane] = lane0_req_q.block;
      assign seq_lane_key256[lane] = lane0_req_q.key256;
      assign seq_lane_tag[lane] = lane0_req_q.tag;
    end else begin : g_other
      always_comb begin
        seq_lane_block[lane] = s2_q.lane[lane].block;
        seq_lane_key256[lane] = s2_q.key256;
        seq_lane_tag[lane] = '0;
        seq_lane_tag[lane].ctx = s2_q.ctx;
        seq_lane_tag[lane].bytes = s2_q.lane[lane].bytes;
        seq_lane_tag[lane].fail = s2_q.lane[lane].fail;
        seq_lane_tag[lane].chunk_last = s2_q.lane[lane].chunk_last;
        seq_lane_tag[lane].hold = s2_q.lane[lane].hold;
        seq_lane_tag[lane].tail = s2_q.lane[lane].tail;
      end
    end
  end

  sj_seq_exit #(
      .Lanes(Lanes)
  ) u_exit (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_in_valid   (line_in_valid),
      .line_in_tweak   (line_in_tweak),
      .line_in_key_fail(line_in_key_fail),
      .lane_seq_valid  (lane_seq_valid),
      .lane_seq_block  (lane_seq_block),
      .lane_seq_tag    (lane_seq_tag),
      .side_tail_q     (side_tail_q),
      .eg_valid_q      (eg_valid_q),
      .eg_piece_q      (eg_piece_q)
  );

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
