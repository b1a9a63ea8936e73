// Contract of the tweak generator's results for one direction, sj_tweak_gen
// to sj_xts_seq. We follow every request from its grant along the fixed
// pipeline (scope, K_T read, lane) and predict each tweak queue entry and
// each first-tweak record, including the jump for a start above block 0.
`include "sj_contract.svh"

module sj_tweak_contract
  import sj_pkg::*;
#(
    parameter  bit Assume     = 1'b0,
    parameter  bit Dir        = 1'b0,
    parameter  bit TweakSlot  = 1'b0,
    localparam int JumpTagW   = $bits(dir_e) + CtxW + SlotW + GenW + 1 + NsW + EpochW,
    localparam int UnitRingW  = $clog2(TweakQueueDepth + 2),
    localparam int FirstRingW = $clog2(FirstTweakDepth + 2)
) (
    input logic clk,
    input logic rst_n,

    input logic       [2:0] ctx_twk_req_valid,
    input logic       [2:0] twk_ctx_req_ready,
    input tweak_req_t [2:0] ctx_twk_req,

    // Grant of each requester inside the generator, the cycle a request
    // enters the pipeline
    input logic [2:0] grant,

    input logic       twk_scope_valid,
    input scope_req_t twk_scope_req,
    input logic       scope_twk_valid,
    input scope_rsp_t scope_twk_rsp,

    input logic                 twk_km_rd,
    input logic     [SlotW-1:0] twk_km_slot,
    input key_rsp_t             km_twk_key,

    input logic              twk_seq_lane_valid,
    input logic [BlockW-1:0] twk_seq_lane_block,
    input logic [  KeyW-1:0] twk_seq_lane_key,
    input logic              twk_seq_lane_key256,
    input logic              seq_twk_lane_valid,
    input logic [BlockW-1:0] seq_twk_lane_block,

    input logic                 twk_jump_valid,
    input logic                 jump_twk_ready,
    input logic [   BlockW-1:0] twk_jump_tweak,
    input logic [BlockIdxW-1:0] twk_jump_block,
    input logic [ JumpTagW-1:0] twk_jump_tag,
    input logic                 jump_twk_valid,
    input logic                 twk_jump_ready,
    input logic [   BlockW-1:0] jump_twk_tweak,
    input logic [ JumpTagW-1:0] jump_twk_tag,

    input logic       twk_seq_tq_valid,
    input logic       seq_twk_tq_ready,
    input tweak_ent_t twk_seq_tq,

    input logic       [     1:0] twk_seq_init_valid,
    input logic       [     1:0] seq_twk_init_ready,
    input logic       [CtxW-1:0] twk_seq_init_ctx,
    input tweak_rec_t            twk_seq_init_rec,

    // Requests of this direction's planner whose entry has not left, and
    // first tweaks of this direction not yet written
    output logic [ UnitRingW:0] unit_outstanding,
    output logic [FirstRingW:0] first_outstanding
);

  localparam int DirIndex = int'(Dir);
  localparam int UnitDepth = 1 << UnitRingW;
  localparam int FirstDepth = 1 << FirstRingW;
  // The small build's jobs wait ahead of the resolver for the write port's
  // bubble
  localparam int ScopeAt = 1 + (TweakSlot ? TweakSlotDelay : 0);
  localparam int KeyAt = ScopeAt + ScopeLatency + 2;
  localparam int LaneAt = KeyAt + 1;
  localparam int ResultAt = LaneAt + LaneLatency;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [NsW-1:0]      ns;
    logic [EpochW-1:0]   epoch;
    logic [UnitW-1:0]    unit;
    logic                prefail;
    logic                fail;
    logic [ErrCodeW-1:0] code;
    logic [SlotW-1:0]    slot;
    logic [GenW-1:0]     gen;
    logic                key256;
    logic [BlockW-1:0]   tweak;
    logic                done;
  } job_t;

  // First tweaks also carry their start, and the jump's product once it is
  // back
  typedef struct packed {
    job_t                 job;
    logic [BlockIdxW-1:0] block;
    logic                 sent;
    logic                 returned;
    logic [BlockW-1:0]    jumped_tweak;
  } first_t;

  localparam int UnitMark = 0;
  localparam int FirstMark = 1;
  localparam int AnyMark = 2;

  // Intake requests wait in one skid for both directions, so the grant's
  // direction is that of the waiting request or of the one taken now
  logic intake_held_q;
  dir_e intake_held_dir_q;
  logic first_take_any;
  dir_e grant_dir;
  logic first_take;

  assign first_take_any = ctx_twk_req_valid[2] && twk_ctx_req_ready[2];
  assign first_take = first_take_any && (ctx_twk_req[2].dir == dir_e'(Dir));
  assign grant_dir = intake_held_q ? intake_held_dir_q : ctx_twk_req[2].dir;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_held_q <= 1'b0;
    end else if (intake_held_q) begin
      intake_held_q <= !grant[2];
    end else begin
      intake_held_q <= first_take_any && !grant[2];
    end
  end

  always_ff @(posedge clk) begin
    if (first_take_any && !intake_held_q) begin
      intake_held_dir_q <= ctx_twk_req[2].dir;
    end
  end

  // Where each grant is along the pipeline
  logic [2:0] mark;
  logic [ResultAt:1][2:0] stage_q;

  assign mark = {grant != '0, grant[2] && (grant_dir == dir_e'(Dir)), grant[DirIndex]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[ResultAt-1:1], mark};
    end
  end

  // Scope answer and key response of the job in each stage. One grant a
  // cycle puts at most one job in each stage.
  logic                scope_answered_q;
  logic                scope_fail_q;
  logic [ErrCodeW-1:0] scope_code_q;
  logic [   SlotW-1:0] scope_slot_q;
  logic                read_q;
  logic [    KeyW-1:0] key_q;
  logic                key256_q;
  logic                scope_answered_kept_q;
  logic                scope_fail_kept_q;
  logic [ErrCodeW-1:0] scope_code_kept_q;
  logic [   SlotW-1:0] scope_slot_kept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_answered_q <= 1'b0;
      read_q <= 1'b0;
      scope_answered_kept_q <= 1'b0;
    end else begin
      scope_answered_q <= scope_twk_valid;
      read_q <= scope_answered_q && !scope_fail_q;
      scope_answered_kept_q <= scope_answered_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scope_twk_valid) begin
      scope_fail_q <= scope_twk_rsp.fail;
      scope_code_q <= scope_twk_rsp.code;
      scope_slot_q <= scope_twk_rsp.slot;
    end
    scope_fail_kept_q <= scope_fail_q;
    scope_code_kept_q <= scope_code_q;
    scope_slot_kept_q <= scope_slot_q;
    key_q <= km_twk_key.key;
    key256_q <= km_twk_key.key256;
  end

  // Rings of this direction's unit requests and first-tweak requests
  job_t                    unit_ring_q    [ UnitDepth];
  logic   [ UnitRingW-1:0] unit_wr_q;
  logic   [ UnitRingW-1:0] unit_scope_q;
  logic   [ UnitRingW-1:0] unit_key_q;
  logic   [ UnitRingW-1:0] unit_lane_q;
  logic   [ UnitRingW-1:0] unit_result_q;
  logic   [ UnitRingW-1:0] unit_rd_q;
  logic   [   UnitRingW:0] unit_count_q;
  logic                    unit_held_q;

  first_t                  first_ring_q   [FirstDepth];
  logic   [FirstRingW-1:0] first_wr_q;
  logic   [FirstRingW-1:0] first_scope_q;
  logic   [FirstRingW-1:0] first_key_q;
  logic   [FirstRingW-1:0] first_lane_q;
  logic   [FirstRingW-1:0] first_result_q;
  logic   [FirstRingW-1:0] first_rd_q;
  logic   [  FirstRingW:0] first_count_q;

  logic                    unit_take;
  logic                    unit_pop;
  logic                    record_write;
  logic                    jump_take;
  logic                    jump_back;

  assign unit_take = ctx_twk_req_valid[DirIndex] && twk_ctx_req_ready[DirIndex];
  assign unit_pop = twk_seq_tq_valid && seq_twk_tq_ready;
  assign record_write = twk_seq_init_valid[DirIndex] && seq_twk_init_ready[DirIndex];
  assign jump_take = twk_jump_valid && jump_twk_ready && (twk_jump_tag[JumpTagW-1] == Dir);
  assign jump_back = jump_twk_valid && twk_jump_ready && (jump_twk_tag[JumpTagW-1] == Dir);

  // Job in each stage
  job_t scope_job;
  job_t key_job;
  job_t lane_job;
  logic scope_mine;
  logic key_mine;
  logic lane_mine;

  always_comb begin
    scope_job = stage_q[ScopeAt][FirstMark] ? first_ring_q[first_scope_q].job : unit_ring_q[unit_scope_q];
    scope_mine = stage_q[ScopeAt][UnitMark] || stage_q[ScopeAt][FirstMark];
    key_job = stage_q[KeyAt][FirstMark] ? first_ring_q[first_key_q].job : unit_ring_q[unit_key_q];
    key_mine = stage_q[KeyAt][UnitMark] || stage_q[KeyAt][FirstMark];
    lane_job = stage_q[LaneAt][FirstMark] ? first_ring_q[first_lane_q].job : unit_ring_q[unit_lane_q];
    lane_mine = stage_q[LaneAt][UnitMark] || stage_q[LaneAt][FirstMark];
  end

  // Expected result at the key stage, from the request, the scope answer
  // and the key response
  logic                expect_fail;
  logic [ErrCodeW-1:0] expect_code;
  logic [   SlotW-1:0] expect_slot;
  logic [    GenW-1:0] expect_gen;
  logic                expect_key256;
  logic                key_bad;
  logic                scope_failed;

  always_comb begin
    scope_failed = scope_answered_kept_q && scope_fail_kept_q;
    key_bad = read_q && (!km_twk_key.valid || km_twk_key.closing);
    expect_fail = key_job.prefail || scope_failed || key_bad;
    if (key_job.prefail) begin
      expect_code = ErrNone;
    end else if (scope_failed) begin
      expect_code = scope_code_kept_q;
    end else if (key_bad) begin
      expect_code = ErrSlot;
    end else begin
      expect_code = ErrNone;
    end
    expect_slot = scope_answered_kept_q ? scope_slot_kept_q : '0;
    expect_gen = read_q ? km_twk_key.gen : '0;
    expect_key256 = read_q && km_twk_key.key256;
  end

  logic cipher_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cipher_q <= 1'b0;
    end else begin
      cipher_q <= key_mine && !expect_fail;
    end
  end

  // Ring updates
  job_t   unit_new;
  first_t first_new;

  always_comb begin
    unit_new = '0;
    unit_new.ctx = ctx_twk_req[DirIndex].ctx;
    unit_new.ns = ctx_twk_req[DirIndex].ns;
    unit_new.epoch = ctx_twk_req[DirIndex].epoch;
    unit_new.unit = ctx_twk_req[DirIndex].unit;
    unit_new.prefail = ctx_twk_req[DirIndex].fail;

    first_new = '0;
    first_new.job.ctx = ctx_twk_req[2].ctx;
    first_new.job.ns = ctx_twk_req[2].ns;
    first_new.job.epoch = ctx_twk_req[2].epoch;
    first_new.job.unit = ctx_twk_req[2].unit;
    first_new.job.prefail = ctx_twk_req[2].fail;
    first_new.block = ctx_twk_req[2].block;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_wr_q <= '0;
      unit_scope_q <= '0;
      unit_key_q <= '0;
      unit_lane_q <= '0;
      unit_result_q <= '0;
      unit_rd_q <= '0;
      unit_count_q <= '0;
      unit_held_q <= 1'b0;
    end else begin
      unit_wr_q <= unit_wr_q + UnitRingW'(unit_take);
      unit_scope_q <= unit_scope_q + UnitRingW'(stage_q[ScopeAt][UnitMark]);
      unit_key_q <= unit_key_q + UnitRingW'(stage_q[KeyAt][UnitMark]);
      unit_lane_q <= unit_lane_q + UnitRingW'(stage_q[LaneAt][UnitMark]);
      unit_result_q <= unit_result_q + UnitRingW'(stage_q[ResultAt][UnitMark]);
      unit_rd_q <= unit_rd_q + UnitRingW'(unit_pop);
      unit_count_q <= unit_count_q + (UnitRingW + 1)'(unit_take) - (UnitRingW + 1)'(unit_pop);
      unit_held_q <= (unit_held_q || unit_take) && !grant[DirIndex];
    end
  end

  always_ff @(posedge clk) begin
    if (unit_take) begin
      unit_ring_q[unit_wr_q] <= unit_new;
    end
    if (stage_q[KeyAt][UnitMark]) begin
      unit_ring_q[unit_key_q].fail <= expect_fail;
      unit_ring_q[unit_key_q].code <= expect_code;
      unit_ring_q[unit_key_q].slot <= expect_slot;
      unit_ring_q[unit_key_q].gen <= expect_gen;
      unit_ring_q[unit_key_q].key256 <= expect_key256;
    end
    if (stage_q[ResultAt][UnitMark]) begin
      unit_ring_q[unit_result_q].tweak <= seq_twk_lane_valid ? seq_twk_lane_block : '0;
      unit_ring_q[unit_result_q].done  <= 1'b1;
    end
  end

  // Starts above block 0 take the jump one at a time in request order, so
  // each handshake belongs to the oldest first tweak still due there
  logic   [FirstRingW-1:0] jump_index;
  logic                    jump_found;
  logic   [FirstRingW-1:0] back_index;
  logic                    back_found;
  logic   [FirstRingW-1:0] slot_index;
  first_t                  candidate;

  always_comb begin
    jump_index = '0;
    jump_found = 1'b0;
    back_index = '0;
    back_found = 1'b0;
    for (int offset = FirstDepth - 1; offset >= 0; offset--) begin
      slot_index = first_rd_q + FirstRingW'(offset);
      candidate  = first_ring_q[slot_index];
      if ((FirstRingW + 1)'(offset) < first_count_q) begin
        if (!candidate.sent && candidate.job.done && !candidate.job.fail && (candidate.block != '0)) begin
          jump_index = slot_index;
          jump_found = 1'b1;
        end
        if (candidate.sent && !candidate.returned) begin
          back_index = slot_index;
          back_found = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wr_q <= '0;
      first_scope_q <= '0;
      first_key_q <= '0;
      first_lane_q <= '0;
      first_result_q <= '0;
      first_rd_q <= '0;
      first_count_q <= '0;
    end else begin
      first_wr_q <= first_wr_q + FirstRingW'(first_take);
      first_scope_q <= first_scope_q + FirstRingW'(stage_q[ScopeAt][FirstMark]);
      first_key_q <= first_key_q + FirstRingW'(stage_q[KeyAt][FirstMark]);
      first_lane_q <= first_lane_q + FirstRingW'(stage_q[LaneAt][FirstMark]);
      first_result_q <= first_result_q + FirstRingW'(stage_q[ResultAt][FirstMark]);
      first_rd_q <= first_rd_q + FirstRingW'(record_write);
      first_count_q <= first_count_q + (FirstRingW + 1)'(first_take) - (FirstRingW + 1)'(record_write);
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      first_ring_q[first_wr_q] <= first_new;
    end
    if (stage_q[KeyAt][FirstMark]) begin
      first_ring_q[first_key_q].job.fail <= expect_fail;
      first_ring_q[first_key_q].job.code <= expect_code;
      first_ring_q[first_key_q].job.slot <= expect_slot;
      first_ring_q[first_key_q].job.gen <= expect_gen;
      first_ring_q[first_key_q].job.key256 <= expect_key256;
    end
    if (stage_q[ResultAt][FirstMark]) begin
      first_ring_q[first_result_q].job.tweak <= seq_twk_lane_valid ? seq_twk_lane_block : '0;
      first_ring_q[first_result_q].job.done  <= 1'b1;
    end
    if (jump_take) begin
      first_ring_q[jump_index].sent <= 1'b1;
    end
    if (jump_back) begin
      first_ring_q[back_index].returned <= 1'b1;
      first_ring_q[back_index].jumped_tweak <= jump_twk_tweak;
    end
  end

  assign unit_outstanding  = unit_count_q;
  assign first_outstanding = first_count_q;

  // Grants take waiting requests in order, and a requester has no more
  // outstanding than its skid and the reserved queue entries hold
  `SJ_CONTRACT(one_grant, (grant & (grant - 1'b1)) == '0)
  `SJ_CONTRACT(unit_grant_has_request, !grant[DirIndex] || unit_held_q || unit_take)
  `SJ_CONTRACT(first_grant_has_request, !grant[2] || intake_held_q || first_take_any)
  `SJ_CONTRACT(unit_outstanding_bound, unit_count_q <= (UnitRingW + 1)'(TweakQueueDepth + 1))
  `SJ_CONTRACT(first_outstanding_bound, first_count_q <= (FirstRingW + 1)'(FirstTweakDepth + 1))

  // Scope request, key read and lane input of this direction's jobs
  scope_req_t scope_expect;
  logic       scope_due;

  assign scope_expect = '{ns: scope_job.ns, epoch: scope_job.epoch, unit: scope_job.unit};
  assign scope_due = scope_mine && !scope_job.prefail;

  `SJ_CONTRACT(scope_request_in_step, !scope_mine || (twk_scope_valid == scope_due))
  `SJ_CONTRACT(scope_request_of_job, !scope_due || (twk_scope_req == scope_expect))
  `SJ_CONTRACT(scope_request_needs_job, !twk_scope_valid || stage_q[ScopeAt][AnyMark])
  `SJ_CONTRACT(key_read_after_answer, twk_km_rd == (scope_answered_q && !scope_fail_q))
  `SJ_CONTRACT(key_read_slot, !twk_km_rd || (twk_km_slot == scope_slot_q))
  `SJ_CONTRACT(lane_in_step, !lane_mine || (twk_seq_lane_valid == cipher_q))
  `SJ_CONTRACT(lane_needs_job, !twk_seq_lane_valid || stage_q[LaneAt][AnyMark])
  `SJ_CONTRACT(lane_block_is_unit,
               !(lane_mine && twk_seq_lane_valid) || (twk_seq_lane_block == BlockW'(lane_job.unit)))
  `SJ_CONTRACT(
      lane_key_is_read_key,
      !(lane_mine && twk_seq_lane_valid) || ((twk_seq_lane_key == key_q) && (twk_seq_lane_key256 == key256_q)))

  // Tweak queue entries in request order, each with its own unit's result
  job_t       unit_head;
  tweak_ent_t unit_expect;

  assign unit_head = unit_ring_q[unit_rd_q];

  always_comb begin
    unit_expect.tweak = unit_head.fail ? '0 : unit_head.tweak;
    unit_expect.slot = unit_head.slot;
    unit_expect.gen = unit_head.gen;
    unit_expect.key256 = unit_head.key256;
    unit_expect.fail = unit_head.fail;
    unit_expect.code = unit_head.code;
    unit_expect.ctx = unit_head.ctx;
    unit_expect.unit = unit_head.unit;
  end

  `SJ_CONTRACT(unit_tweak_has_result, !twk_seq_tq_valid || ((unit_count_q != '0) && unit_head.done))
  `SJ_CONTRACT(
      unit_tweak_of_request,
      !twk_seq_tq_valid || ((twk_seq_tq.ctx == unit_expect.ctx) && (twk_seq_tq.unit == unit_expect.unit)))
  `SJ_CONTRACT(unit_tweak_value, !twk_seq_tq_valid || (twk_seq_tq.tweak == unit_expect.tweak))
  `SJ_CONTRACT(
      unit_tweak_key,
      !twk_seq_tq_valid || ((twk_seq_tq.slot == unit_expect.slot) && (twk_seq_tq.gen == unit_expect.gen) && (twk_seq_tq.key256 == unit_expect.key256)))
  `SJ_CONTRACT(
      unit_tweak_fail,
      !twk_seq_tq_valid || ((twk_seq_tq.fail == unit_expect.fail) && (twk_seq_tq.code == unit_expect.code)))

  // Jump requests carry the lane's result and the start block
  first_t                jump_entry;
  logic   [JumpTagW-1:0] jump_tag_expect;
  logic                  jump_offered;

  assign jump_entry = first_ring_q[jump_index];
  assign jump_offered = twk_jump_valid && (twk_jump_tag[JumpTagW-1] == Dir);
  assign jump_tag_expect = {
    dir_e'(Dir),
    jump_entry.job.ctx,
    jump_entry.job.slot,
    jump_entry.job.gen,
    jump_entry.job.key256,
    jump_entry.job.ns,
    jump_entry.job.epoch
  };

  `SJ_CONTRACT(jump_has_first_tweak, !jump_offered || jump_found)
  `SJ_CONTRACT(
      jump_of_first_tweak,
      !jump_offered || ((twk_jump_tweak == jump_entry.job.tweak) && (twk_jump_block == jump_entry.block) && (twk_jump_tag == jump_tag_expect)))
  `SJ_CONTRACT(jump_product_has_request,
               !(jump_twk_valid && (jump_twk_tag[JumpTagW-1] == Dir)) || back_found)

  // First tweaks reach the record of their direction in request order
  first_t     first_head;
  tweak_rec_t record_expect;
  logic       first_head_jumped;
  logic       record_offered;

  assign first_head = first_ring_q[first_rd_q];
  assign first_head_jumped = !first_head.job.fail && (first_head.block != '0);
  assign record_offered = twk_seq_init_valid[DirIndex];

  always_comb begin
    if (first_head.job.fail) begin
      record_expect.tweak = '0;
    end else if (first_head_jumped) begin
      record_expect.tweak = first_head.jumped_tweak;
    end else begin
      record_expect.tweak = first_head.job.tweak;
    end
    record_expect.slot = first_head.job.slot;
    record_expect.gen = first_head.job.gen;
    record_expect.key256 = first_head.job.key256;
    record_expect.failed = first_head.job.fail;
    record_expect.ns = first_head.job.ns;
    record_expect.epoch = first_head.job.epoch;
  end

  `SJ_CONTRACT(record_to_one_direction, twk_seq_init_valid != 2'b11)
  `SJ_CONTRACT(
      record_has_first_tweak,
      !record_offered || ((first_count_q != '0) && first_head.job.done && (!first_head_jumped || first_head.returned)))
  `SJ_CONTRACT(record_of_request, !record_offered || (twk_seq_init_ctx == first_head.job.ctx))
  `SJ_CONTRACT(record_value, !record_offered || (twk_seq_init_rec == record_expect))

endmodule
