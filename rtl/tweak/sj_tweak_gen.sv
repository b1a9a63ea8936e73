// The tweak generator computes E_KT(N) for every data unit in one fixed-latency
// pipeline: round-robin grant, scope resolution, K_T read, then one AES
// encryption of {0, N}. A grant is given only when the destination queue has
// an unreserved entry, so results never wait and the pipeline never stalls.
// Unit tweaks land in the tweak queue of their direction, first tweaks in the
// first-tweak queue. A first tweak with a starting block j above 0 is then
// multiplied by alpha^j in the jump, and every first tweak is written into the
// tweak record in request order. The lane and the jump sit beside us in sj_top.
// With TweakSlot set (small build) the encryption takes lane 0 of the write
// direction in a one-cycle bubble that we ask the write port for.
module sj_tweak_gen
  import sj_pkg::*;
#(
    parameter  int NumCtx    = 64,
    parameter  bit TweakSlot = 1'b0,
    localparam int JumpTagW  = $bits(dir_e) + CtxW + SlotW + GenW + 1 + NsW + EpochW
) (
    input logic clk,
    input logic rst_n,

    // Requests: encrypt planner, decrypt planner, intake
    input  logic       [2:0] ctx_twk_req_valid,
    output logic       [2:0] twk_ctx_req_ready,
    input  tweak_req_t [2:0] ctx_twk_req,

    // Scope resolution
    output logic       twk_scope_valid,
    output scope_req_t twk_scope_req,
    input  logic       scope_twk_valid,
    input  scope_rsp_t scope_twk_rsp,

    // K_T read
    output logic                 twk_km_rd,
    output logic     [SlotW-1:0] twk_km_slot,
    input  key_rsp_t             km_twk_key,

    // Encryption of N, in the write lane's slot or in a lane of our own
    output logic              twk_seq_lane_valid,
    output logic [BlockW-1:0] twk_seq_lane_block,
    output logic [  KeyW-1:0] twk_seq_lane_key,
    output logic              twk_seq_lane_key256,
    input  logic              seq_twk_lane_valid,
    input  logic [BlockW-1:0] seq_twk_lane_block,

    // Write port bubble, used when TweakSlot is set
    output logic twk_ing_bubble,

    // Alpha jump
    output logic                 twk_jump_valid,
    input  logic                 jump_twk_ready,
    output logic [   BlockW-1:0] twk_jump_tweak,
    output logic [BlockIdxW-1:0] twk_jump_block,
    output logic [ JumpTagW-1:0] twk_jump_tag,
    input  logic                 jump_twk_valid,
    output logic                 twk_jump_ready,
    input  logic [   BlockW-1:0] jump_twk_tweak,
    input  logic [ JumpTagW-1:0] jump_twk_tag,

    // Tweak queues, one per direction
    output logic       [1:0] twk_seq_tq_valid,
    input  logic       [1:0] seq_twk_tq_ready,
    output tweak_ent_t [1:0] twk_seq_tq,

    // First tweak into the tweak record of the descriptor's direction
    output logic       [     1:0] twk_seq_init_valid,
    input  logic       [     1:0] seq_twk_init_ready,
    output logic       [CtxW-1:0] twk_seq_init_ctx,
    output tweak_rec_t            twk_seq_init_rec,
    output logic                  twk_ctx_setup_done,
    output logic       [CtxW-1:0] twk_ctx_setup_ctx,

    // First tweaks that failed on their scope or slot
    output logic     twk_reg_err_valid,
    output err_rpt_t twk_reg_err
);

  localparam int NumReq = 3;
  localparam int ReqW = 2;
  localparam logic [ReqW-1:0] ReqFirst = 2'd2;
  localparam int ReserveW = $clog2(TweakQueueDepth + 1);
  localparam int QueueCountW = $clog2(TweakQueueDepth + 1);
  localparam int FirstCountW = $clog2(FirstTweakDepth + 1);

  if (NumCtx > (1 << CtxW)) begin : g_ctx_check
    $error("NumCtx does not fit the context field");
  end

  if (FirstTweakDepth > TweakQueueDepth) begin : g_depth_check
    $error("the reservation counters are sized for the tweak queues");
  end

  // What a request carries down the pipeline. dest is the requester, which
  // also names the queue that holds its reservation.
  typedef struct packed {
    logic [ReqW-1:0]   dest;
    logic              prefail;
    dir_e              dir;
    logic [CtxW-1:0]   ctx;
    logic [NsW-1:0]    ns;
    logic [EpochW-1:0] epoch;
    logic [UnitW-1:0]  unit;
  } job_t;

  typedef struct packed {
    job_t                job;
    logic                cipher;
    logic                fail;
    logic [ErrCodeW-1:0] code;
    logic [SlotW-1:0]    slot;
    logic [GenW-1:0]     gen;
    logic                key256;
  } result_t;

  typedef struct packed {
    dir_e                dir;
    logic [CtxW-1:0]     ctx;
    logic [ErrCodeW-1:0] code;
    tweak_rec_t          rec;
  } first_ent_t;

  // What rides through the jump beside the tweak. A jumped record is never
  // failed.
  typedef struct packed {
    dir_e              dir;
    logic [CtxW-1:0]   ctx;
    logic [SlotW-1:0]  slot;
    logic [GenW-1:0]   gen;
    logic              key256;
    logic [NsW-1:0]    ns;
    logic [EpochW-1:0] epoch;
  } jump_tag_t;

  function automatic logic [ReserveW-1:0] depth_of(input int requester);
    return (requester == int'(ReqFirst)) ? ReserveW'(FirstTweakDepth) : ReserveW'(TweakQueueDepth);
  endfunction

  // Request skids. Every requester lands in a one-entry skid, so the port
  // ready is the skid's empty flag and never waits for the arbiter. An empty
  // skid passes its request straight to the arbiter, which costs no cycle.
  logic       [NumReq-1:0] req_valid;
  tweak_req_t [NumReq-1:0] req;
  logic       [NumReq-1:0] grant;

  for (genvar requester = 0; requester < NumReq; requester++) begin : g_request
    sj_ready_skid #(
        .Width($bits(tweak_req_t))
    ) u_request_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ctx_twk_req_valid[requester]),
        .in_ready (twk_ctx_req_ready[requester]),
        .in_data  (ctx_twk_req[requester]),
        .out_valid(req_valid[requester]),
        .out_ready(grant[requester]),
        .out_data (req[requester])
    );
  end

  // Grant

  logic [NumReq-1:0][ReserveW-1:0] reserve_q;
  logic [NumReq-1:0]               room;
  logic [NumReq-1:0]               eligible;
  logic [NumReq-1:0]               release_entry;
  logic [  ReqW-1:0]               priority_q;
  logic [  ReqW-1:0]               grant_index;
  logic [    ReqW:0]               candidate;

  always_comb begin
    for (int requester = 0; requester < NumReq; requester++) begin
      room[requester] = reserve_q[requester] < depth_of(requester);
    end
    eligible = req_valid & room;

    // Round robin, starting from the requester after the last grant
    grant = '0;
    grant_index = '0;
    for (int offset = 0; offset < NumReq; offset++) begin
      candidate = {1'b0, priority_q} + (ReqW + 1)'(offset);
      if (candidate >= (ReqW + 1)'(NumReq)) begin
        candidate = candidate - (ReqW + 1)'(NumReq);
      end
      if (eligible[candidate[ReqW-1:0]] && (grant == '0)) begin
        grant[candidate[ReqW-1:0]] = 1'b1;
        grant_index = candidate[ReqW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '0;
      reserve_q  <= '0;
    end else begin
      if (grant != '0) begin
        priority_q <= (grant_index == ReqW'(NumReq - 1)) ? '0 : grant_index + 1'b1;
      end
      for (int requester = 0; requester < NumReq; requester++) begin
        if (grant[requester] != release_entry[requester]) begin
          reserve_q[requester] <= grant[requester] ? reserve_q[requester] + 1'b1 :
              reserve_q[requester] - 1'b1;
        end
      end
    end
  end

  // Scope resolution

  logic job_valid_q;
  job_t job_q;
  tweak_req_t granted_req;

  assign granted_req = req[grant_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else begin
      job_valid_q <= (grant != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (grant != '0) begin
      job_q.dest <= grant_index;
      job_q.prefail <= granted_req.fail;
      job_q.dir <= granted_req.dir;
      job_q.ctx <= granted_req.ctx;
      job_q.ns <= granted_req.ns;
      job_q.epoch <= granted_req.epoch;
      job_q.unit <= granted_req.unit;
    end
  end

  // Write port bubble (small build). We ask for it in the grant cycle and
  // the port registers the request, and the job then waits TweakSlotDelay
  // cycles ahead of the resolver, so that it reaches lane 0 exactly
  // IngressIssueCycles after the bubble. A beat taken before the bubble has
  // been issued by then and one taken after it comes after us. A job that
  // fails on its scope or slot leaves its bubble unused.
  logic ask_valid;
  job_t ask_job;

  if (TweakSlot) begin : g_slot
    logic                      bubble_q;
    logic [TweakSlotDelay-1:0] delay_valid_q;
    job_t                      delay_job_q   [TweakSlotDelay];

    if (TweakSlotDelay < 1) begin : g_delay_check
      $error("the write port's bubble comes too late for the tweak pipeline");
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bubble_q      <= 1'b0;
        delay_valid_q <= '0;
      end else begin
        bubble_q <= (grant != '0) && !granted_req.fail;
        delay_valid_q[0] <= job_valid_q;
        for (int stage = 1; stage < TweakSlotDelay; stage++) begin
          delay_valid_q[stage] <= delay_valid_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      delay_job_q[0] <= job_q;
      for (int stage = 1; stage < TweakSlotDelay; stage++) begin
        delay_job_q[stage] <= delay_job_q[stage-1];
      end
    end

    assign twk_ing_bubble = bubble_q;
    assign ask_valid = delay_valid_q[TweakSlotDelay-1];
    assign ask_job = delay_job_q[TweakSlotDelay-1];
  end else begin : g_no_slot
    assign twk_ing_bubble = 1'b0;
    assign ask_valid = job_valid_q;
    assign ask_job = job_q;
  end

  // A request that arrives failed skips the scope, the key and the cipher
  assign twk_scope_valid = ask_valid && !ask_job.prefail;
  assign twk_scope_req.ns = ask_job.ns;
  assign twk_scope_req.epoch = ask_job.epoch;
  assign twk_scope_req.unit = ask_job.unit;

  // Jobs wait beside the resolver and its response register
  localparam int WaitDepth = ScopeLatency + 1;

  logic [WaitDepth-1:0] wait_valid_q;
  job_t                 wait_job_q   [WaitDepth];
  logic                 wait_valid;
  job_t                 wait_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
    end else begin
      wait_valid_q <= {wait_valid_q[WaitDepth-2:0], ask_valid};
    end
  end

  always_ff @(posedge clk) begin
    wait_job_q[0] <= ask_job;
    for (int stage = 1; stage < WaitDepth; stage++) begin
      wait_job_q[stage] <= wait_job_q[stage-1];
    end
  end

  assign wait_valid = wait_valid_q[WaitDepth-1];
  assign wait_job   = wait_job_q[WaitDepth-1];

  // Scope response register. We register the response before it becomes the
  // K_T read, because every unit is laid out with half a cycle at each port
  // and a path from port to port through logic would have no time left.
  logic                scope_valid_q;
  logic                scope_fail_q;
  logic [ErrCodeW-1:0] scope_code_q;
  logic [   SlotW-1:0] scope_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_valid_q <= 1'b0;
    end else begin
      scope_valid_q <= scope_twk_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scope_twk_valid) begin
      scope_fail_q <= scope_twk_rsp.fail;
      scope_code_q <= scope_twk_rsp.code;
      scope_slot_q <= scope_twk_rsp.slot;
    end
  end

  // K_T read

  logic                   key_valid_q;
  job_t                   key_job_q;
  logic                   key_read_q;
  logic                   key_scope_fail_q;
  logic    [ErrCodeW-1:0] key_scope_code_q;
  logic    [   SlotW-1:0] key_slot_q;

  logic                   key_slot_bad;
  logic                   key_fail;
  logic                   key_cipher;
  result_t                key_result;

  assign twk_km_rd   = scope_valid_q && !scope_fail_q;
  assign twk_km_slot = scope_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
      key_read_q  <= 1'b0;
    end else begin
      key_valid_q <= wait_valid;
      key_read_q  <= twk_km_rd;
    end
  end

  always_ff @(posedge clk) begin
    key_job_q <= wait_job;
    key_scope_fail_q <= scope_valid_q && scope_fail_q;
    key_scope_code_q <= scope_code_q;
    key_slot_q <= scope_valid_q ? scope_slot_q : '0;
  end

  always_comb begin
    key_slot_bad = key_read_q && (!km_twk_key.valid || km_twk_key.closing);
    key_fail = key_job_q.prefail || key_scope_fail_q || key_slot_bad;
    key_cipher = key_valid_q && !key_fail;

    key_result.job = key_job_q;
    key_result.cipher = key_cipher;
    key_result.fail = key_fail;
    if (key_job_q.prefail) begin
      key_result.code = ErrNone;
    end else if (key_scope_fail_q) begin
      key_result.code = key_scope_code_q;
    end else if (key_slot_bad) begin
      key_result.code = ErrSlot;
    end else begin
      key_result.code = ErrNone;
    end
    key_result.slot = key_slot_q;
    key_result.gen = key_read_q ? km_twk_key.gen : '0;
    key_result.key256 = key_read_q && km_twk_key.key256;
  end

  // E_KT(N)

  logic              lane_valid_q;
  logic [BlockW-1:0] lane_block_q;
  logic [  KeyW-1:0] lane_key_q;
  logic              lane_key256_q;
  logic              lane_out_valid;
  logic [BlockW-1:0] lane_out_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= key_cipher;
    end
  end

  // The key register is cleared when unused so that K_T does not stay
  // behind after the slot is zeroized.
  always_ff @(posedge clk) begin
    lane_block_q <= {{(BlockW - UnitW) {1'b0}}, key_job_q.unit};
    lane_key_q <= key_cipher ? km_twk_key.key : '0;
    lane_key256_q <= km_twk_key.key256;
  end

  assign twk_seq_lane_valid = lane_valid_q;
  assign twk_seq_lane_block = lane_block_q;
  assign twk_seq_lane_key = lane_key_q;
  assign twk_seq_lane_key256 = lane_key256_q;
  assign lane_out_valid = seq_twk_lane_valid;
  assign lane_out_block = seq_twk_lane_block;

  // Results wait in a table beside the lane. Only the valid bit runs through
  // flops. Each result is written once, one cycle after the key read, and
  // read back one cycle before the lane returns its tweak.
  localparam int TableDepth = 64;
  localparam int TablePtrW = $clog2(TableDepth);

  logic    [LaneLatency:0] result_valid_q;
  result_t                 result_q;
  logic    [TablePtrW-1:0] table_wr_ptr_q;
  logic    [TablePtrW-1:0] table_rd_ptr_q;
  logic                    table_read;
  logic                    out_valid;
  result_t                 out_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      result_valid_q <= {result_valid_q[LaneLatency-1:0], key_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid_q) begin
      result_q <= key_result;
    end
  end

  assign table_read = result_valid_q[LaneLatency-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wr_ptr_q <= '0;
      table_rd_ptr_q <= '0;
    end else begin
      if (result_valid_q[0]) begin
        table_wr_ptr_q <= table_wr_ptr_q + 1'b1;
      end
      if (table_read) begin
        table_rd_ptr_q <= table_rd_ptr_q + 1'b1;
      end
    end
  end

  // At most 28 entries are in use. We take 64 so that the table maps onto
  // the register-file macros instead of flops.
  sj_ram_1r1w #(
      .Depth(TableDepth),
      .Width($bits(result_t))
  ) u_result_table (
      .clk    (clk),
      .wr_en  (result_valid_q[0]),
      .wr_addr(table_wr_ptr_q),
      .wr_data(result_q),
      .rd_en  (table_read),
      .rd_addr(table_rd_ptr_q),
      .rd_data(out_result)
  );

  assign out_valid = result_valid_q[LaneLatency];

  // Queue entry staging. The lane's tweak and the table word are registered
  // here and written into the queues a cycle after the push, so that the
  // lane's port reaches one register instead of every queue entry.
  logic    [BlockW-1:0] stage_tweak_q;
  result_t              stage_result_q;

  always_ff @(posedge clk) begin
    if (out_valid) begin
      stage_tweak_q  <= out_result.cipher ? lane_out_block : '0;
      stage_result_q <= out_result;
    end
  end

  // Queues

  tweak_ent_t                                    stage_entry;
  first_ent_t                                    stage_first;
  logic       [            1:0]                  tq_push;
  logic       [            1:0]                  tq_in_ready;
  logic       [            1:0][QueueCountW-1:0] tq_count;
  logic                                          first_push;
  logic                                          first_in_ready;
  logic                                          first_valid;
  logic                                          first_pop;
  first_ent_t                                    first_head;
  logic       [FirstCountW-1:0]                  first_count;

  always_comb begin
    for (int dir = 0; dir < 2; dir++) begin
      tq_push[dir] = out_valid && (out_result.job.dest == ReqW'(dir));
    end
    first_push = out_valid && (out_result.job.dest == ReqFirst);

    stage_entry.tweak = stage_tweak_q;
    stage_entry.slot = stage_result_q.slot;
    stage_entry.gen = stage_result_q.gen;
    stage_entry.key256 = stage_result_q.key256;
    stage_entry.fail = stage_result_q.fail;
    stage_entry.code = stage_result_q.code;
    stage_entry.ctx = stage_result_q.job.ctx;
    stage_entry.unit = stage_result_q.job.unit;

    stage_first.dir = stage_result_q.job.dir;
    stage_first.ctx = stage_result_q.job.ctx;
    stage_first.code = stage_result_q.code;
    stage_first.rec.tweak = stage_tweak_q;
    stage_first.rec.slot = stage_result_q.slot;
    stage_first.rec.gen = stage_result_q.gen;
    stage_first.rec.key256 = stage_result_q.key256;
    stage_first.rec.failed = stage_result_q.fail;
    stage_first.rec.ns = stage_result_q.job.ns;
    stage_first.rec.epoch = stage_result_q.job.epoch;
  end

  for (genvar dir = 0; dir < 2; dir++) begin : g_tweak_queue
    sj_tweak_queue #(
        .Width($bits(tweak_ent_t)),
        .Depth(TweakQueueDepth)
    ) u_tweak_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tq_push[dir]),
        .in_ready (tq_in_ready[dir]),
        .in_data  (stage_entry),
        .out_valid(twk_seq_tq_valid[dir]),
        .out_ready(seq_twk_tq_ready[dir]),
        .out_data (twk_seq_tq[dir]),
        .count    (tq_count[dir])
    );

    assign release_entry[dir] = twk_seq_tq_valid[dir] && seq_twk_tq_ready[dir];
  end

  sj_tweak_queue #(
      .Width($bits(first_ent_t)),
      .Depth(FirstTweakDepth)
  ) u_first_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_push),
      .in_ready (first_in_ready),
      .in_data  (stage_first),
      .out_valid(first_valid),
      .out_ready(first_pop),
      .out_data (first_head),
      .count    (first_count)
  );

  // Starting blocks of the first requests in grant order. The first-tweak
  // reservation bounds this queue as well, and it pops with the first-tweak
  // queue, so its head always belongs to that queue's head. We register the
  // block at the grant with a flag for j above 0, so that the jump's valid
  // does not wait for a compare of the queue head.
  logic [  BlockIdxW-1:0] block_q;
  logic                   block_jump_q;
  logic [  BlockIdxW-1:0] block_head;
  logic                   block_head_jump;
  logic                   block_valid;
  logic                   block_in_ready;
  logic [FirstCountW-1:0] block_count;

  always_ff @(posedge clk) begin
    if (grant[ReqFirst]) begin
      block_q <= req[ReqFirst].block;
      block_jump_q <= (req[ReqFirst].block != '0);
    end
  end

  sj_tweak_queue #(
      .Width(BlockIdxW + 1),
      .Depth(FirstTweakDepth)
  ) u_block_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant[ReqFirst]),
      .in_ready (block_in_ready),
      .in_data  ({block_jump_q, block_q}),
      .out_valid(block_valid),
      .out_ready(first_pop),
      .out_data ({block_head_jump, block_head}),
      .count    (block_count)
  );

  // Alpha jump. Failed entries and starts at block 0 go straight to the
  // record, but only while the jump is idle, so records keep request order.
  logic                    head_jump;
  logic                    head_direct;
  logic                    jump_in_valid;
  logic                    jump_in_ready;
  jump_tag_t               jump_in_tag;
  logic                    jump_out_valid;
  logic                    jump_out_ready;
  logic       [BlockW-1:0] jump_out_tweak;
  jump_tag_t               jump_out_tag;
  logic                    record_in_valid;
  logic                    record_in_ready;
  first_ent_t              record_in;

  assign head_jump = !first_head.rec.failed && block_head_jump;
  assign jump_in_valid = first_valid && head_jump;
  assign head_direct = first_valid && !head_jump && jump_in_ready && record_in_ready;

  always_comb begin
    jump_in_tag.dir    = first_head.dir;
    jump_in_tag.ctx    = first_head.ctx;
    jump_in_tag.slot   = first_head.rec.slot;
    jump_in_tag.gen    = first_head.rec.gen;
    jump_in_tag.key256 = first_head.rec.key256;
    jump_in_tag.ns     = first_head.rec.ns;
    jump_in_tag.epoch  = first_head.rec.epoch;
  end

  if ($bits(jump_tag_t) != JumpTagW) begin : g_jump_tag_check
    $error("JumpTagW does not match the jump tag");
  end

  assign twk_jump_valid = jump_in_valid;
  assign jump_in_ready  = jump_twk_ready;
  assign twk_jump_tweak = first_head.rec.tweak;
  assign twk_jump_block = block_head;
  assign twk_jump_tag   = jump_in_tag;
  assign jump_out_valid = jump_twk_valid;
  assign twk_jump_ready = jump_out_ready;
  assign jump_out_tweak = jump_twk_tweak;
  assign jump_out_tag   = jump_tag_t'(jump_twk_tag);

  // Record source, the jump's product or the queue head
  always_comb begin
    if (jump_out_valid) begin
      record_in.dir        = jump_out_tag.dir;
      record_in.ctx        = jump_out_tag.ctx;
      record_in.code       = ErrNone;
      record_in.rec.tweak  = jump_out_tweak;
      record_in.rec.slot   = jump_out_tag.slot;
      record_in.rec.gen    = jump_out_tag.gen;
      record_in.rec.key256 = jump_out_tag.key256;
      record_in.rec.failed = 1'b0;
      record_in.rec.ns     = jump_out_tag.ns;
      record_in.rec.epoch  = jump_out_tag.epoch;
    end else begin
      record_in = first_head;
    end

    record_in_valid = jump_out_valid || head_direct;
    jump_out_ready = record_in_ready;
    first_pop = (jump_in_valid && jump_in_ready) || head_direct;
  end

  // Record skid. The record port, the setup done and the error report all
  // leave from flops, and the jump's ready is the skid's free flag, so
  // neither the jump's result nor the sequencer's ready reaches a port.
  logic       record_valid;
  logic       record_write;
  first_ent_t record;

  sj_skid #(
      .Width($bits(first_ent_t))
  ) u_record_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_in_valid),
      .in_ready (record_in_ready),
      .in_data  (record_in),
      .out_valid(record_valid),
      .out_ready(seq_twk_init_ready[record.dir]),
      .out_data (record)
  );

  // First tweak into the tweak record of its direction
  always_comb begin
    twk_seq_init_valid = '0;
    twk_seq_init_valid[record.dir] = record_valid;
    record_write = record_valid && seq_twk_init_ready[record.dir];
  end

  assign twk_seq_init_ctx = record.ctx;
  assign twk_seq_init_rec = record.rec;

  // The reservation covers a first tweak until its record is written
  assign release_entry[ReqFirst] = record_write;

  // Setup done and the error report follow the write by one cycle. A first
  // tweak that failed on its scope or slot reports here, because the
  // sequencer finds its record already failed and reports nothing. Failures
  // from intake carry no code and were reported there.
  logic                setup_done_q;
  logic [    CtxW-1:0] setup_ctx_q;
  logic                err_valid_q;
  logic [ErrCodeW-1:0] err_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_done_q <= 1'b0;
      err_valid_q  <= 1'b0;
    end else begin
      setup_done_q <= record_write;
      err_valid_q  <= record_write && record.rec.failed && (record.code != ErrNone);
    end
  end

  always_ff @(posedge clk) begin
    if (record_write) begin
      setup_ctx_q <= record.ctx;
      err_code_q  <= record.code;
    end
  end

  assign twk_ctx_setup_done = setup_done_q;
  assign twk_ctx_setup_ctx = setup_ctx_q;
  assign twk_reg_err_valid = err_valid_q;
  assign twk_reg_err.ctx = setup_ctx_q;
  assign twk_reg_err.code = err_code_q;

  // Only the checker reads these. The requester already names the queue,
  // the reservation keeps every queue from overflowing, and a lane result
  // is due at a fixed cycle whether or not its valid is looked at.
  logic unused_checked;
  assign unused_checked = ^{
    granted_req.first,
    granted_req.block,
    lane_out_valid,
    stage_result_q.cipher,
    stage_result_q.job.dest,
    stage_result_q.job.prefail,
    tq_in_ready,
    tq_count,
    first_in_ready,
    first_count,
    block_valid,
    block_in_ready,
    block_count
  };

endmodule
