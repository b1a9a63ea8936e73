// Formal harness of the tweak generator with the resolver, the key manager,
// the lane and the jump cut to free values, built as in the small build, where
// each encryption takes the write lane in a bubble of the write port
module sj_tweak_gen_fv
  import sj_pkg::*;
#(
    parameter  bit Helpers  = 1'b1,
    localparam bit TweakSlot = 1'b1,
    localparam int SlotDelay = TweakSlot ? TweakSlotDelay : 0,
    localparam int NumCtx   = 4,
    localparam int DataW    = 8,
    localparam int FieldW   = 2,
    localparam int JumpTagW = $bits(dir_e) + CtxW + SlotW + GenW + 1 + NsW + EpochW
) (
    input logic clk,
    input logic rst_n,

    // Requests, with narrowed fields
    input logic [2:0]             ctx_twk_req_valid,
    input logic [2:0]             req_first,
    input logic [2:0]             req_dir,
    input logic [2:0][FieldW-1:0] req_ctx,
    input logic [2:0][FieldW-1:0] req_ns,
    input logic [2:0][FieldW-1:0] req_epoch,
    input logic [2:0][FieldW-1:0] req_unit,
    input logic [2:0][FieldW-1:0] req_block,
    input logic [2:0]             req_fail,

    input logic                scope_fail,
    input logic [ErrCodeW-1:0] scope_code,
    input logic [  FieldW-1:0] scope_slot,

    input logic              key_valid,
    input logic              key_closing,
    input logic              key_size,
    input logic [FieldW-1:0] key_gen,
    input logic [ DataW-1:0] key_word,

    input logic [DataW-1:0] lane_result,

    input logic             jump_finish,
    input logic [DataW-1:0] jump_product,

    input logic [1:0] seq_twk_tq_ready,
    input logic [1:0] seq_twk_init_ready
);

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
  end

  // Every value the generator only moves is narrowed to a few low bits. It
  // never branches on them, so a wrong route shows in the low bits as well.
  tweak_req_t [2:0] ctx_twk_req;
  scope_rsp_t       scope_twk_rsp;
  key_rsp_t         km_twk_key;

  always_comb begin
    for (int requester = 0; requester < 3; requester++) begin
      ctx_twk_req[requester].first = req_first[requester];
      ctx_twk_req[requester].dir = dir_e'(req_dir[requester]);
      ctx_twk_req[requester].ctx = CtxW'(req_ctx[requester]);
      ctx_twk_req[requester].ns = NsW'(req_ns[requester]);
      ctx_twk_req[requester].epoch = EpochW'(req_epoch[requester]);
      ctx_twk_req[requester].unit = UnitW'(req_unit[requester]);
      ctx_twk_req[requester].block = BlockIdxW'(req_block[requester]);
      ctx_twk_req[requester].fail = req_fail[requester];
    end
    scope_twk_rsp.fail = scope_fail;
    scope_twk_rsp.code = scope_code;
    scope_twk_rsp.slot = SlotW'(scope_slot);
    km_twk_key.key = KeyW'(key_word);
    km_twk_key.valid = key_valid;
    km_twk_key.closing = key_closing;
    km_twk_key.key256 = key_size;
    km_twk_key.gen = GenW'(key_gen);
  end

  logic       [          2:0] twk_ctx_req_ready;
  logic                       twk_scope_valid;
  scope_req_t                 twk_scope_req;
  logic                       scope_twk_valid;
  logic                       twk_km_rd;
  logic       [    SlotW-1:0] twk_km_slot;
  logic                       twk_seq_lane_valid;
  logic       [   BlockW-1:0] twk_seq_lane_block;
  logic       [     KeyW-1:0] twk_seq_lane_key;
  logic                       twk_seq_lane_key256;
  logic                       seq_twk_lane_valid;
  logic       [   BlockW-1:0] seq_twk_lane_block;
  logic                       twk_ing_bubble;

  logic                       twk_jump_valid;
  logic                       jump_twk_ready;
  logic       [   BlockW-1:0] twk_jump_tweak;
  logic       [BlockIdxW-1:0] twk_jump_block;
  logic       [ JumpTagW-1:0] twk_jump_tag;
  logic                       jump_twk_valid;
  logic                       twk_jump_ready;
  logic       [   BlockW-1:0] jump_twk_tweak;
  logic       [ JumpTagW-1:0] jump_twk_tag;

  logic       [          1:0] twk_seq_tq_valid;
  tweak_ent_t [          1:0] twk_seq_tq;
  logic       [          1:0] twk_seq_init_valid;
  logic       [     CtxW-1:0] twk_seq_init_ctx;
  tweak_rec_t                 twk_seq_init_rec;
  logic                       twk_ctx_setup_done;
  logic       [     CtxW-1:0] twk_ctx_setup_ctx;
  logic                       twk_reg_err_valid;
  err_rpt_t                   twk_reg_err;

  sj_tweak_gen #(
      .NumCtx   (NumCtx),
      .TweakSlot(TweakSlot)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx_twk_req_valid  (ctx_twk_req_valid),
      .twk_ctx_req_ready  (twk_ctx_req_ready),
      .ctx_twk_req        (ctx_twk_req),
      .twk_scope_valid    (twk_scope_valid),
      .twk_scope_req      (twk_scope_req),
      .scope_twk_valid    (scope_twk_valid),
      .scope_twk_rsp      (scope_twk_rsp),
      .twk_km_rd          (twk_km_rd),
      .twk_km_slot        (twk_km_slot),
      .km_twk_key         (km_twk_key),
      .twk_seq_lane_valid (twk_seq_lane_valid),
      .twk_seq_lane_block (twk_seq_lane_block),
      .twk_seq_lane_key   (twk_seq_lane_key),
      .twk_seq_lane_key256(twk_seq_lane_key256),
      .seq_twk_lane_valid (seq_twk_lane_valid),
      .seq_twk_lane_block (seq_twk_lane_block),
      .twk_ing_bubble     (twk_ing_bubble),
      .twk_jump_valid     (twk_jump_valid),
      .jump_twk_ready     (jump_twk_ready),
      .twk_jump_tweak     (twk_jump_tweak),
      .twk_jump_block     (twk_jump_block),
      .twk_jump_tag       (twk_jump_tag),
      .jump_twk_valid     (jump_twk_valid),
      .twk_jump_ready     (twk_jump_ready),
      .jump_twk_tweak     (jump_twk_tweak),
      .jump_twk_tag       (jump_twk_tag),
      .twk_seq_tq_valid   (twk_seq_tq_valid),
      .seq_twk_tq_ready   (seq_twk_tq_ready),
      .twk_seq_tq         (twk_seq_tq),
      .twk_seq_init_valid (twk_seq_init_valid),
      .seq_twk_init_ready (seq_twk_init_ready),
      .twk_seq_init_ctx   (twk_seq_init_ctx),
      .twk_seq_init_rec   (twk_seq_init_rec),
      .twk_ctx_setup_done (twk_ctx_setup_done),
      .twk_ctx_setup_ctx  (twk_ctx_setup_ctx),
      .twk_reg_err_valid  (twk_reg_err_valid),
      .twk_reg_err        (twk_reg_err)
  );

  // Requesters hold a request until it is taken
  logic       [2:0] req_wait_q;
  tweak_req_t [2:0] req_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= '0;
    end else begin
      req_wait_q <= ctx_twk_req_valid & ~twk_ctx_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    req_held_q <= ctx_twk_req;
  end

  always_comb begin
    if (rst_n) begin
      for (int requester = 0; requester < 3; requester++) begin
        if (req_wait_q[requester]) begin
          assume (ctx_twk_req_valid[requester]);
          assume (ctx_twk_req[requester] == req_held_q[requester]);
        end
      end
      assume (!ctx_twk_req[0].first && (ctx_twk_req[0].dir == DirEnc));
      assume (!ctx_twk_req[1].first && (ctx_twk_req[1].dir == DirDec));
      assume (ctx_twk_req[2].first);
    end
  end

  // Resolver answers after ScopeLatency, the lane after LaneLatency
  logic [ScopeLatency-1:0] scope_delay_q;
  logic [ LaneLatency-1:0] lane_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_delay_q <= '0;
      lane_delay_q  <= '0;
    end else begin
      scope_delay_q <= {scope_delay_q[ScopeLatency-2:0], twk_scope_valid};
      lane_delay_q  <= {lane_delay_q[LaneLatency-2:0], twk_seq_lane_valid};
    end
  end

  assign scope_twk_valid = scope_delay_q[ScopeLatency-1];
  assign seq_twk_lane_valid = lane_delay_q[LaneLatency-1];
  assign seq_twk_lane_block = BlockW'(lane_result);

  // Jump, one request at a time, product back with its tag after any delay
  logic                busy_q;
  logic                done_q;
  logic [  BlockW-1:0] product_q;
  logic [JumpTagW-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (twk_jump_valid && jump_twk_ready) begin
        busy_q <= 1'b1;
      end else if (done_q && twk_jump_ready) begin
        busy_q <= 1'b0;
        done_q <= 1'b0;
      end else if (busy_q && !done_q && jump_finish) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (twk_jump_valid && jump_twk_ready) begin
      tag_q <= twk_jump_tag;
    end
    if (busy_q && !done_q && jump_finish) begin
      product_q <= BlockW'(jump_product);
    end
  end

  assign jump_twk_ready = !busy_q;
  assign jump_twk_valid = done_q;
  assign jump_twk_tweak = product_q;
  assign jump_twk_tag   = tag_q;

  // The contract of each direction
  for (genvar dir = 0; dir < 2; dir++) begin : g_dir
    sj_tweak_contract #(
        .Dir      (dir[0]),
        .TweakSlot(TweakSlot)
    ) u_contract (
        .clk                (clk),
        .rst_n              (rst_n),
        .ctx_twk_req_valid  (ctx_twk_req_valid),
        .twk_ctx_req_ready  (twk_ctx_req_ready),
        .ctx_twk_req        (ctx_twk_req),
        .grant              (dut.grant),
        .twk_scope_valid    (twk_scope_valid),
        .twk_scope_req      (twk_scope_req),
        .scope_twk_valid    (scope_twk_valid),
        .scope_twk_rsp      (scope_twk_rsp),
        .twk_km_rd          (twk_km_rd),
        .twk_km_slot        (twk_km_slot),
        .km_twk_key         (km_twk_key),
        .twk_seq_lane_valid (twk_seq_lane_valid),
        .twk_seq_lane_block (twk_seq_lane_block),
        .twk_seq_lane_key   (twk_seq_lane_key),
        .twk_seq_lane_key256(twk_seq_lane_key256),
        .seq_twk_lane_valid (seq_twk_lane_valid),
        .seq_twk_lane_block (seq_twk_lane_block),
        .twk_jump_valid     (twk_jump_valid),
        .jump_twk_ready     (jump_twk_ready),
        .twk_jump_tweak     (twk_jump_tweak),
        .twk_jump_block     (twk_jump_block),
        .twk_jump_tag       (twk_jump_tag),
        .jump_twk_valid     (jump_twk_valid),
        .twk_jump_ready     (twk_jump_ready),
        .jump_twk_tweak     (jump_twk_tweak),
        .jump_twk_tag       (jump_twk_tag),
        .twk_seq_tq_valid   (twk_seq_tq_valid[dir]),
        .seq_twk_tq_ready   (seq_twk_tq_ready[dir]),
        .twk_seq_tq         (twk_seq_tq[dir]),
        .twk_seq_init_valid (twk_seq_init_valid),
        .seq_twk_init_ready (seq_twk_init_ready),
        .twk_seq_init_ctx   (twk_seq_init_ctx),
        .twk_seq_init_rec   (twk_seq_init_rec),
        .unit_outstanding   (),
        .first_outstanding  ()
    );
  end

  // Helpers for the induction. They tie every entry that can wait in the
  // generator (request skids, tweak queues, first-tweak and block queues,
  // record skid, jump) to the contract's rings. Pipeline stages need none,
  // because the induction is deeper than the pipeline.
  typedef struct packed {
    dir_e                dir;
    logic [CtxW-1:0]     ctx;
    logic [ErrCodeW-1:0] code;
    tweak_rec_t          rec;
  } first_ent_t;

  localparam int UnitRingW = $clog2(TweakQueueDepth + 2);
  localparam int FirstRingW = $clog2(FirstTweakDepth + 2);
  localparam int QueuePtrW = $clog2(TweakQueueDepth);
  localparam int FirstPtrW = $clog2(FirstTweakDepth);
  localparam int ResultAt = SlotDelay + ScopeLatency + 4 + LaneLatency;
  localparam int Slots = 3 + FirstTweakDepth;

  function automatic int count_marks(input logic [ResultAt:1][2:0] stage, input int last,
                                     input int mark);
    int total = 0;
    for (int at = 1; at <= ResultAt; at++) begin
      if (at <= last && stage[at][mark]) begin
        total++;
      end
    end
    return total;
  endfunction

  // Shared first-tweak slots in write order: record skid, its second entry,
  // the jump, then the first-tweak queue from its head
  logic       [    Slots-1:0]                 slot_valid;
  dir_e       [    Slots-1:0]                 slot_dir;
  first_ent_t [    Slots-1:0]                 slot_data;
  logic       [    Slots-1:0][ BlockIdxW-1:0] slot_block;
  logic       [    Slots-1:0]                 slot_jump;
  logic       [    Slots-1:0][FirstRingW-1:0] slot_index;
  logic       [          1:0][  FirstRingW:0] slot_seen;
  logic       [FirstPtrW-1:0]                 first_ptr;
  logic       [FirstPtrW-1:0]                 block_ptr;
  logic       [          1:0]                 held_first;

  always_comb begin
    slot_valid = '0;
    slot_dir = '0;
    slot_data = '0;
    slot_block = '0;
    slot_jump = '0;
    slot_valid[0] = dut.u_record_skid.main_valid_q;
    slot_data[0] = dut.u_record_skid.main_data_q;
    slot_valid[1] = dut.u_record_skid.skid_valid_q;
    slot_data[1] = dut.u_record_skid.skid_data_q;
    slot_valid[2] = busy_q;
    slot_dir[2] = dir_e'(tag_q[JumpTagW-1]);
    for (int entry = 0; entry < FirstTweakDepth; entry++) begin
      first_ptr = dut.u_first_queue.rd_ptr_q + FirstPtrW'(entry);
      block_ptr = dut.u_block_queue.rd_ptr_q + FirstPtrW'(entry);
      slot_valid[3+entry] = FirstPtrW'(entry) < dut.u_first_queue.count_q;
      if (entry == 0) begin
        slot_data[3+entry]  = dut.first_head;
        slot_block[3+entry] = dut.block_head;
        slot_jump[3+entry]  = dut.block_head_jump;
      end else begin
        slot_data[3+entry] = (dut.u_first_queue.late_valid_q && (dut.u_first_queue.late_ptr_q == first_ptr)) ?
            dut.stage_first : dut.u_first_queue.mem_q[first_ptr];
        {slot_jump[3+entry], slot_block[3+entry]} =
            (dut.u_block_queue.late_valid_q && (dut.u_block_queue.late_ptr_q == block_ptr)) ?
            {dut.block_jump_q, dut.block_q} : dut.u_block_queue.mem_q[block_ptr];
      end
    end
    slot_dir[0] = slot_data[0].dir;
    slot_dir[1] = slot_data[1].dir;
    for (int slot = 3; slot < Slots; slot++) begin
      slot_dir[slot] = slot_data[slot].dir;
    end

    slot_seen = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_index[slot] = '0;
      if (slot_valid[slot]) begin
        slot_index[slot] = FirstRingW'(slot_seen[slot_dir[slot]]);
        slot_seen[slot_dir[slot]] = slot_seen[slot_dir[slot]] + 1'b1;
      end
    end

    held_first = '0;
    if (dut.g_request[2].u_request_skid.held_valid_q) begin
      held_first[dut.req[2].dir] = 1'b1;
    end
  end

  if (Helpers) begin : g_helpers
    for (genvar dir = 0; dir < 2; dir++) begin : g_dir_helper
      logic [UnitRingW-1:0] unit_granted;
      logic [FirstRingW-1:0] first_granted;
      logic [QueuePtrW-1:0] queue_ptr;
      logic [UnitRingW-1:0] ring_index;
      logic [FirstRingW-1:0] first_index;
      tweak_ent_t queue_entry;
      tweak_ent_t expected;
      first_ent_t first_expected;
      logic [JumpTagW-1:0] tag_expected;

      assign unit_granted = g_dir[dir].u_contract.unit_wr_q - UnitRingW'(g_dir[dir].u_contract.unit_held_q);
      assign first_granted = g_dir[dir].u_contract.first_wr_q - FirstRingW'(held_first[dir]);

      always_comb begin
        if (rst_n) begin
          // Request skid and reservation
          assert (dut.g_request[dir].u_request_skid.held_valid_q == g_dir[dir].u_contract.unit_held_q);
          if (g_dir[dir].u_contract.unit_held_q) begin
            ring_index = g_dir[dir].u_contract.unit_wr_q - 1'b1;
            assert (dut.req[dir].ctx == g_dir[dir].u_contract.unit_ring_q[ring_index].ctx);
            assert (dut.req[dir].ns == g_dir[dir].u_contract.unit_ring_q[ring_index].ns);
            assert (dut.req[dir].epoch == g_dir[dir].u_contract.unit_ring_q[ring_index].epoch);
            assert (dut.req[dir].unit == g_dir[dir].u_contract.unit_ring_q[ring_index].unit);
            assert (dut.req[dir].fail == g_dir[dir].u_contract.unit_ring_q[ring_index].prefail);
          end
          assert (int'(dut.reserve_q[dir]) == int'(g_dir[dir].u_contract.unit_count_q) - int'(g_dir[dir].u_contract.unit_held_q));
          assert (UnitRingW'(g_dir[dir].u_contract.unit_wr_q - g_dir[dir].u_contract.unit_rd_q) ==
                  UnitRingW'(g_dir[dir].u_contract.unit_count_q));

          // Tweak queue pointers
          assert (dut.g_tweak_queue[dir].u_tweak_queue.count_q <= 3'(TweakQueueDepth));
          assert (QueuePtrW'(dut.g_tweak_queue[dir].u_tweak_queue.wr_ptr_q -
                             dut.g_tweak_queue[dir].u_tweak_queue.rd_ptr_q) ==
                  QueuePtrW'(dut.g_tweak_queue[dir].u_tweak_queue.count_q));
          assert (!dut.g_tweak_queue[dir].u_tweak_queue.late_valid_q ||
                  ((dut.g_tweak_queue[dir].u_tweak_queue.late_ptr_q ==
                    dut.g_tweak_queue[dir].u_tweak_queue.wr_ptr_q - 1'b1) &&
                   (dut.g_tweak_queue[dir].u_tweak_queue.count_q != '0)));
          assert ((dut.g_tweak_queue[dir].u_tweak_queue.count_q == '0) || (dut.g_tweak_queue[dir].u_tweak_queue.head_late_q ==
 (dut.g_tweak_queue[dir].u_tweak_queue.late_valid_q &&
                   (dut.g_tweak_queue[dir].u_tweak_queue.late_ptr_q ==
                    dut.g_tweak_queue[dir].u_tweak_queue.rd_ptr_q))));

          // Unit ring stages
          assert (int'(g_dir[dir].u_contract.unit_count_q) == int'(dut.g_tweak_queue[dir].u_tweak_queue.count_q) +
                  count_marks(
              g_dir[dir].u_contract.stage_q, ResultAt, 0
          ) + int'(g_dir[dir].u_contract.unit_held_q));
          assert (g_dir[dir].u_contract.unit_scope_q == unit_granted - UnitRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, SlotDelay + 1, 0
          )));
          assert (g_dir[dir].u_contract.unit_key_q == unit_granted - UnitRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, SlotDelay + ScopeLatency + 3, 0
          )));
          assert (g_dir[dir].u_contract.unit_lane_q == unit_granted - UnitRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, SlotDelay + ScopeLatency + 4, 0
          )));
          assert (g_dir[dir].u_contract.unit_result_q == unit_granted - UnitRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, ResultAt, 0
          )));

          // Tweak queue against the ring
          assert (UnitRingW'(g_dir[dir].u_contract.unit_result_q - g_dir[dir].u_contract.unit_rd_q) ==
                  UnitRingW'(dut.g_tweak_queue[dir].u_tweak_queue.count_q));
          for (int entry = 0; entry < TweakQueueDepth; entry++) begin
            if (entry < dut.g_tweak_queue[dir].u_tweak_queue.count_q) begin
              ring_index = g_dir[dir].u_contract.unit_rd_q + UnitRingW'(entry);
              queue_ptr  = dut.g_tweak_queue[dir].u_tweak_queue.rd_ptr_q + QueuePtrW'(entry);
              if (entry == 0) begin
                queue_entry = twk_seq_tq[dir];
              end else if (dut.g_tweak_queue[dir].u_tweak_queue.late_valid_q &&
                           (dut.g_tweak_queue[dir].u_tweak_queue.late_ptr_q == queue_ptr)) begin
                queue_entry = dut.stage_entry;
              end else begin
                queue_entry = dut.g_tweak_queue[dir].u_tweak_queue.mem_q[queue_ptr];
              end
              expected.tweak = g_dir[dir].u_contract.unit_ring_q[ring_index].fail ? '0 :
                  g_dir[dir].u_contract.unit_ring_q[ring_index].tweak;
              expected.slot = g_dir[dir].u_contract.unit_ring_q[ring_index].slot;
              expected.gen = g_dir[dir].u_contract.unit_ring_q[ring_index].gen;
              expected.key256 = g_dir[dir].u_contract.unit_ring_q[ring_index].key256;
              expected.fail = g_dir[dir].u_contract.unit_ring_q[ring_index].fail;
              expected.code = g_dir[dir].u_contract.unit_ring_q[ring_index].code;
              expected.ctx = g_dir[dir].u_contract.unit_ring_q[ring_index].ctx;
              expected.unit = g_dir[dir].u_contract.unit_ring_q[ring_index].unit;
              assert (g_dir[dir].u_contract.unit_ring_q[ring_index].done);
              assert (queue_entry == expected);
            end
          end

          // First-tweak ring stages
          assert (int'(g_dir[dir].u_contract.first_count_q) == int'(slot_seen[dir]) + count_marks(
              g_dir[dir].u_contract.stage_q, ResultAt, 1
          ) + int'(held_first[dir]));
          assert (g_dir[dir].u_contract.first_scope_q == first_granted - FirstRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, SlotDelay + 1, 1
          )));
          assert (g_dir[dir].u_contract.first_key_q == first_granted - FirstRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, SlotDelay + ScopeLatency + 3, 1
          )));
          assert (g_dir[dir].u_contract.first_lane_q == first_granted - FirstRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, SlotDelay + ScopeLatency + 4, 1
          )));
          assert (g_dir[dir].u_contract.first_result_q == first_granted - FirstRingW'(count_marks(
              g_dir[dir].u_contract.stage_q, ResultAt, 1
          )));
          assert (FirstRingW'(g_dir[dir].u_contract.first_wr_q - g_dir[dir].u_contract.first_rd_q) ==
                  FirstRingW'(g_dir[dir].u_contract.first_count_q));
          assert (FirstRingW'(g_dir[dir].u_contract.first_result_q - g_dir[dir].u_contract.first_rd_q) ==
                  FirstRingW'(slot_seen[dir]));
          if (held_first[dir]) begin
            first_index = g_dir[dir].u_contract.first_wr_q - 1'b1;
            assert (dut.req[2].ctx == g_dir[dir].u_contract.first_ring_q[first_index].job.ctx);
            assert (dut.req[2].ns == g_dir[dir].u_contract.first_ring_q[first_index].job.ns);
            assert (dut.req[2].epoch == g_dir[dir].u_contract.first_ring_q[first_index].job.epoch);
            assert (dut.req[2].unit == g_dir[dir].u_contract.first_ring_q[first_index].job.unit);
            assert (dut.req[2].fail == g_dir[dir].u_contract.first_ring_q[first_index].job.prefail);
            assert (dut.req[2].block == g_dir[dir].u_contract.first_ring_q[first_index].block);
          end

          // Entries still in the pipeline or a request skid have no result yet
          for (int offset = 0; offset < (1 << FirstRingW); offset++) begin
            if (FirstRingW'(offset) < FirstRingW'(g_dir[dir].u_contract.first_wr_q -
                                                  g_dir[dir].u_contract.first_result_q)) begin
              first_index = g_dir[dir].u_contract.first_result_q + FirstRingW'(offset);
              assert (!g_dir[dir].u_contract.first_ring_q[first_index].job.done);
              assert (!g_dir[dir].u_contract.first_ring_q[first_index].sent);
              assert (!g_dir[dir].u_contract.first_ring_q[first_index].returned);
            end
          end
          for (int offset = 0; offset < (1 << UnitRingW); offset++) begin
            if (UnitRingW'(offset) < UnitRingW'(g_dir[dir].u_contract.unit_wr_q -
                                                g_dir[dir].u_contract.unit_result_q)) begin
              ring_index = g_dir[dir].u_contract.unit_result_q + UnitRingW'(offset);
              assert (!g_dir[dir].u_contract.unit_ring_q[ring_index].done);
            end
          end

          // Waiting first tweaks against the ring
          for (int slot = 0; slot < Slots; slot++) begin
            if (slot_valid[slot] && (slot_dir[slot] == dir_e'(dir))) begin
              first_index = g_dir[dir].u_contract.first_rd_q + slot_index[slot];
              first_expected.dir = dir_e'(dir);
              first_expected.ctx = g_dir[dir].u_contract.first_ring_q[first_index].job.ctx;
              first_expected.code = g_dir[dir].u_contract.first_ring_q[first_index].job.code;
              first_expected.rec.tweak = g_dir[dir].u_contract.first_ring_q[first_index].job.fail ? '0 :
                  g_dir[dir].u_contract.first_ring_q[first_index].job.tweak;
              first_expected.rec.slot = g_dir[dir].u_contract.first_ring_q[first_index].job.slot;
              first_expected.rec.gen = g_dir[dir].u_contract.first_ring_q[first_index].job.gen;
              first_expected.rec.key256 = g_dir[dir].u_contract.first_ring_q[first_index].job.key256;
              first_expected.rec.failed = g_dir[dir].u_contract.first_ring_q[first_index].job.fail;
              first_expected.rec.ns = g_dir[dir].u_contract.first_ring_q[first_index].job.ns;
              first_expected.rec.epoch = g_dir[dir].u_contract.first_ring_q[first_index].job.epoch;
              tag_expected = {
                dir_e'(dir),
                first_expected.ctx,
                first_expected.rec.slot,
                first_expected.rec.gen,
                first_expected.rec.key256,
                first_expected.rec.ns,
                first_expected.rec.epoch
              };
              assert (g_dir[dir].u_contract.first_ring_q[first_index].job.done);
              if (slot < 2) begin
                // Record skid: a jumped entry carries its product
                assert (g_dir[dir].u_contract.first_ring_q[first_index].sent ==
                        (!first_expected.rec.failed && (g_dir[dir].u_contract.first_ring_q[first_index].block != '0)));
                assert (g_dir[dir].u_contract.first_ring_q[first_index].returned ==
                        g_dir[dir].u_contract.first_ring_q[first_index].sent);
                if (g_dir[dir].u_contract.first_ring_q[first_index].sent) begin
                  first_expected.rec.tweak = g_dir[dir].u_contract.first_ring_q[first_index].jumped_tweak;
                end
                assert (slot_data[slot].ctx == first_expected.ctx);
                assert (slot_data[slot].rec == first_expected.rec);
              end else if (slot == 2) begin
                // In the jump
                assert (g_dir[dir].u_contract.first_ring_q[first_index].sent);
                assert (!g_dir[dir].u_contract.first_ring_q[first_index].returned);
                assert (tag_q == tag_expected);
                assert (!first_expected.rec.failed);
                assert (g_dir[dir].u_contract.first_ring_q[first_index].block != '0);
              end else begin
                // First-tweak queue and its starting block
                assert (!g_dir[dir].u_contract.first_ring_q[first_index].sent);
                assert (!g_dir[dir].u_contract.first_ring_q[first_index].returned);
                assert (slot_data[slot] == first_expected);
                assert (slot_block[slot] == g_dir[dir].u_contract.first_ring_q[first_index].block);
                assert (slot_jump[slot] == (slot_block[slot] != '0));
              end
            end
          end
        end
      end
    end

    // Shared state
    always_comb begin
      if (rst_n) begin
        assert (dut.priority_q < 2'd3);
        assert (dut.reserve_q[0] <= 3'(TweakQueueDepth));
        assert (dut.reserve_q[1] <= 3'(TweakQueueDepth));
        assert (dut.reserve_q[2] <= 3'(FirstTweakDepth));
        assert (dut.g_request[2].u_request_skid.held_valid_q == g_dir[0].u_contract.intake_held_q);
        assert (dut.g_request[2].u_request_skid.held_valid_q == g_dir[1].u_contract.intake_held_q);
        if (dut.g_request[2].u_request_skid.held_valid_q) begin
          assert (dut.req[2].dir == g_dir[0].u_contract.intake_held_dir_q);
          assert (dut.req[2].dir == g_dir[1].u_contract.intake_held_dir_q);
        end
        for (int at = 1; at <= ResultAt; at++) begin
          assert (g_dir[0].u_contract.stage_q[at][2] == g_dir[1].u_contract.stage_q[at][2]);
          assert (!(g_dir[0].u_contract.stage_q[at][1] && g_dir[1].u_contract.stage_q[at][1]));
        end
        assert (int'(dut.reserve_q[2]) == int'(g_dir[0].u_contract.first_count_q) +
                int'(g_dir[1].u_contract.first_count_q) - int'(dut.g_request[2].u_request_skid.held_valid_q));

        // Pipeline valid bits
        assert (dut.job_valid_q == g_dir[0].u_contract.stage_q[1][2]);
        for (int stage = 0; stage < SlotDelay; stage++) begin
          assert (dut.g_slot.delay_valid_q[stage] == g_dir[0].u_contract.stage_q[stage+2][2]);
        end
        for (int stage = 0; stage < ScopeLatency + 1; stage++) begin
          assert (dut.wait_valid_q[stage] == g_dir[0].u_contract.stage_q[SlotDelay+stage+2][2]);
        end
        assert (dut.key_valid_q == g_dir[0].u_contract.stage_q[SlotDelay+ScopeLatency+3][2]);
        for (int stage = 0; stage <= LaneLatency; stage++) begin
          assert (dut.result_valid_q[stage] == g_dir[0].u_contract.stage_q[SlotDelay+ScopeLatency+4+stage][2]);
        end
        assert (6'(dut.table_wr_ptr_q - dut.table_rd_ptr_q) == 6'(dut.result_valid_q[LaneLatency-1:1] != '0));

        // Queues
        assert (dut.u_first_queue.count_q <= 2'(FirstTweakDepth));
        assert (FirstPtrW'(dut.u_first_queue.wr_ptr_q - dut.u_first_queue.rd_ptr_q) ==
                FirstPtrW'(dut.u_first_queue.count_q));
        assert (!dut.u_first_queue.late_valid_q ||
                ((dut.u_first_queue.late_ptr_q == dut.u_first_queue.wr_ptr_q - 1'b1) &&
                 (dut.u_first_queue.count_q != '0)));
        assert ((dut.u_first_queue.count_q == '0) || (dut.u_first_queue.head_late_q ==
 (dut.u_first_queue.late_valid_q && (dut.u_first_queue.late_ptr_q == dut.u_first_queue.rd_ptr_q))));
        assert (dut.u_block_queue.count_q <= 2'(FirstTweakDepth));
        assert (FirstPtrW'(dut.u_block_queue.wr_ptr_q - dut.u_block_queue.rd_ptr_q) ==
                FirstPtrW'(dut.u_block_queue.count_q));
        assert (!dut.u_block_queue.late_valid_q ||
                ((dut.u_block_queue.late_ptr_q == dut.u_block_queue.wr_ptr_q - 1'b1) &&
                 (dut.u_block_queue.count_q != '0)));
        assert ((dut.u_block_queue.count_q == '0) || (dut.u_block_queue.head_late_q ==
 (dut.u_block_queue.late_valid_q && (dut.u_block_queue.late_ptr_q == dut.u_block_queue.rd_ptr_q))));
        assert (dut.u_block_queue.rd_ptr_q == dut.u_first_queue.rd_ptr_q);
        assert (int'(dut.u_block_queue.count_q) == int'(dut.u_first_queue.count_q) + count_marks(
            g_dir[0].u_contract.stage_q, ResultAt, 1
        ) + count_marks(
            g_dir[1].u_contract.stage_q, ResultAt, 1
        ));
        assert (!dut.u_record_skid.skid_valid_q || dut.u_record_skid.main_valid_q);
        assert (!done_q || busy_q);
      end
    end
  end

  // Write port bubble. Every job that goes to the resolver asked for one in
  // the cycle after its grant, and every encryption enters the lane exactly
  // IngressIssueCycles after the port closed for it, which is a cycle after
  // our request.
  logic [IngressIssueCycles:0] bubble_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_past_q <= '0;
    end else begin
      bubble_past_q <= {bubble_past_q[IngressIssueCycles-1:0], twk_ing_bubble};
    end
  end

  always_comb begin
    if (rst_n) begin
      bubble_before_scope : assert (twk_scope_valid == bubble_past_q[SlotDelay-1]);
      bubble_before_lane : assert (!twk_seq_lane_valid || bubble_past_q[IngressIssueCycles]);
    end
  end

  // Reachability: in the write direction a context's next unit leaves after
  // another context's unit, and in the same run a jumped first tweak has been
  // written
  logic             unit_pop;
  logic             jumped_write;
  logic             first_seen_q;
  logic             other_seen_q;
  logic             jumped_seen_q;
  logic [ CtxW-1:0] first_ctx_q;
  logic [UnitW-1:0] first_unit_q;

  assign unit_pop = twk_seq_tq_valid[0] && seq_twk_tq_ready[0] && !twk_seq_tq[0].fail;
  assign jumped_write = twk_seq_init_valid[0] && seq_twk_init_ready[0] && g_dir[0].u_contract.first_head_jumped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q  <= 1'b0;
      other_seen_q  <= 1'b0;
      jumped_seen_q <= 1'b0;
    end else begin
      if (unit_pop && !first_seen_q) begin
        first_seen_q <= 1'b1;
      end
      if (unit_pop && first_seen_q && (twk_seq_tq[0].ctx != first_ctx_q)) begin
        other_seen_q <= 1'b1;
      end
      if (jumped_write) begin
        jumped_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit_pop && !first_seen_q) begin
      first_ctx_q  <= twk_seq_tq[0].ctx;
      first_unit_q <= twk_seq_tq[0].unit;
    end
  end

  always_comb begin
    if (rst_n) begin
      next_unit_after_other :
      cover (unit_pop && other_seen_q && jumped_seen_q && (twk_seq_tq[0].ctx == first_ctx_q) &&
             (twk_seq_tq[0].unit == first_unit_q + 1'b1));
      jumped_read_record :
      cover (twk_seq_init_valid[1] && seq_twk_init_ready[1] && g_dir[1].u_contract.first_head_jumped);
    end
  end

endmodule
