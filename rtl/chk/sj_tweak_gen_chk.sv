// Checks for sj_tweak_gen
module sj_tweak_gen_chk
  import sj_pkg::*;
#(
    parameter bit TweakSlot = 1'b0,
    localparam int ReserveW = $clog2(TweakQueueDepth + 1),
    localparam int QueueCountW = $clog2(TweakQueueDepth + 1),
    localparam int FirstCountW = $clog2(FirstTweakDepth + 1)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic       [            2:0]                  ctx_twk_req_valid,
    input logic       [            2:0]                  twk_ctx_req_ready,
    input tweak_req_t [            2:0]                  ctx_twk_req,
    input logic       [            2:0]                  req_valid,
    input tweak_req_t [            2:0]                  req,
    input logic       [            2:0]                  grant,
    input logic                                          scope_twk_valid,
    input scope_rsp_t                                    scope_twk_rsp,
    input logic                                          twk_km_rd,
    input logic       [      SlotW-1:0]                  twk_km_slot,
    input logic                                          twk_seq_lane_valid,
    input logic                                          twk_ing_bubble,
    input logic                                          scope_wait_valid,
    input logic                                          scope_wait_prefail,
    input logic                                          wait_valid,
    input logic                                          wait_prefail,
    input logic       [            2:0][   ReserveW-1:0] reserve_q,
    input logic       [            1:0]                  tq_push,
    input logic       [            1:0]                  tq_in_ready,
    input logic       [            1:0][QueueCountW-1:0] tq_count,
    input logic                                          first_push,
    input logic                                          first_in_ready,
    input logic       [FirstCountW-1:0]                  first_count,
    input logic                                          lane_out_valid,
    input logic       [            5:0]                  table_wr_ptr_q,
    input logic       [            5:0]                  table_rd_ptr_q,
    input logic                                          out_valid,
    input logic                                          out_result_cipher,
    input logic       [            1:0]                  out_result_dest,
    input logic       [       CtxW-1:0]                  out_result_ctx,
    input logic       [      UnitW-1:0]                  out_result_unit,
    input logic       [            1:0]                  twk_seq_init_valid,
    input logic       [            1:0]                  seq_twk_init_ready,
    input logic       [       CtxW-1:0]                  twk_seq_init_ctx,
    input tweak_rec_t                                    twk_seq_init_rec,
    input logic                                          twk_ctx_setup_done,
    input logic       [       CtxW-1:0]                  twk_ctx_setup_ctx,
    input logic                                          twk_reg_err_valid,
    input err_rpt_t                                      twk_reg_err,
    input logic                                          record_write,
    input logic       [   ErrCodeW-1:0]                  record_code,
    input logic                                          first_valid,
    input logic                                          first_pop,
    input logic                                          block_valid,
    input logic                                          block_in_ready,
    input logic       [FirstCountW-1:0]                  block_count,
    input logic                                          head_direct,
    input logic                                          jump_in_ready,
    input logic                                          jump_out_valid,
    input logic                                          record_in_ready
);

  localparam int RingDepth = 32;
  localparam int RingW = $clog2(RingDepth);
  localparam int TagW = 2 + CtxW + UnitW;

  // Requester contract
  for (genvar requester = 0; requester < 3; requester++) begin : g_requester
    request_held_until_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_twk_req_valid[requester] && !twk_ctx_req_ready[requester] |=>
        ctx_twk_req_valid[requester] && $stable(
        ctx_twk_req[requester]
    ));
  end

  // Grant over the request skids
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req_valid) == '0);

  encrypt_planner_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_twk_req_valid[0] |-> !ctx_twk_req[0].first && ctx_twk_req[0].dir == DirEnc);

  decrypt_planner_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_twk_req_valid[1] |-> !ctx_twk_req[1].first && ctx_twk_req[1].dir == DirDec);

  intake_first_tweaks :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_twk_req_valid[2] |-> ctx_twk_req[2].first);

  // Reservations
  for (genvar dir = 0; dir < 2; dir++) begin : g_queue
    queue_reservation_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      reserve_q[dir] <= ReserveW'(TweakQueueDepth));

    queue_within_reservation :
    assert property (@(posedge clk) disable iff (!rst_n)
      QueueCountW'(tq_count[dir]) <= reserve_q[dir]);

    queue_never_overflows :
    assert property (@(posedge clk) disable iff (!rst_n) tq_push[dir] |-> tq_in_ready[dir]);
  end

  first_reservation_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_q[2] <= ReserveW'(FirstTweakDepth));

  first_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) ReserveW'(first_count) <= reserve_q[2]);

  first_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) first_push |-> first_in_ready);

  write_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_write == ((twk_seq_init_valid & seq_twk_init_ready) != '0));

  // Last cycle's write and resolver response
  logic                written_q;
  logic [    CtxW-1:0] written_ctx_q;
  logic                report_q;
  logic [ErrCodeW-1:0] report_code_q;
  logic                read_q;
  logic [   SlotW-1:0] read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
      report_q  <= 1'b0;
      read_q    <= 1'b0;
    end else begin
      written_q <= record_write;
      report_q  <= record_write && twk_seq_init_rec.failed && (record_code != ErrNone);
      read_q    <= scope_twk_valid && !scope_twk_rsp.fail;
    end
  end

  always_ff @(posedge clk) begin
    written_ctx_q <= twk_seq_init_ctx;
    report_code_q <= record_code;
    read_slot_q   <= scope_twk_rsp.slot;
  end

  setup_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) twk_ctx_setup_done == written_q);

  setup_ctx_is_record_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
    twk_ctx_setup_done |-> twk_ctx_setup_ctx == written_ctx_q);

  error_report_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) twk_reg_err_valid == report_q);

  error_report_names_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    twk_reg_err_valid |-> twk_reg_err.ctx == written_ctx_q && twk_reg_err.code == report_code_q);

  // Starting blocks and the jump
  block_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) grant[2] |-> block_in_ready);

  block_queue_follows_first_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    (block_valid || !first_valid) && block_count >= first_count);

  one_record_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(head_direct && (jump_out_valid || !jump_in_ready)));

  record_to_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(twk_seq_init_valid));

  failed_record_has_no_tweak :
  assert property (@(posedge clk) disable iff (!rst_n)
    twk_seq_init_valid != '0 && twk_seq_init_rec.failed |-> twk_seq_init_rec.tweak == '0);

  jump_product_waits_for_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
    jump_out_valid && !record_in_ready |=> jump_out_valid);

  first_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) first_pop |-> first_valid);

  // Pipeline timing
  scope_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    scope_twk_valid == (scope_wait_valid && !scope_wait_prefail));

  key_read_after_scope :
  assert property (@(posedge clk) disable iff (!rst_n) twk_km_rd == read_q);

  key_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) twk_km_rd |-> twk_km_slot == read_slot_q);

  key_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) twk_km_rd |-> wait_valid && !wait_prefail);

  // Every tweak encryption of the small build has its bubble at the write
  // port, one cycle after our request, and the large build asks for none
  if (TweakSlot) begin : g_bubble
    lane_after_bubble :
    assert property (@(posedge clk) disable iff (!rst_n) twk_seq_lane_valid |-> $past(
        twk_ing_bubble, IngressIssueCycles + 1
    ));
  end else begin : g_no_bubble
    no_bubble :
    assert property (@(posedge clk) disable iff (!rst_n) !twk_ing_bubble);
  end

  // A result is read back LaneLatency - 1 cycles after it is written
  table_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    6'(table_wr_ptr_q - table_rd_ptr_q) <= 6'(LaneLatency));

  lane_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_out_valid == (out_valid && out_result_cipher));

  // Results leave in grant order
  logic [ TagW-1:0] ring_q    [RingDepth];
  logic [RingW-1:0] ring_wr_q;
  logic [RingW-1:0] ring_rd_q;
  logic [ TagW-1:0] grant_tag;

  always_comb begin
    grant_tag = '0;
    for (int requester = 0; requester < 3; requester++) begin
      if (grant[requester]) begin
        grant_tag = {2'(requester), req[requester].ctx, req[requester].unit};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
    end else begin
      if (grant != '0) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (out_valid) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant != '0) begin
      ring_q[ring_wr_q] <= grant_tag;
    end
  end

  result_in_request_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> ring_q[ring_rd_q] == {out_result_dest, out_result_ctx, out_result_unit});

  in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    RingW'(ring_wr_q - ring_rd_q) <= RingW'(2 * TweakQueueDepth + FirstTweakDepth));

  // Records are written in the order intake was granted, whether or not they
  // went through the jump
  localparam int FirstRingDepth = 8;
  localparam int FirstRingW = $clog2(FirstRingDepth);
  localparam int FirstTagW = CtxW + NsW + EpochW;

  logic [ FirstTagW-1:0] first_ring_q    [FirstRingDepth];
  logic [FirstRingW-1:0] first_ring_wr_q;
  logic [FirstRingW-1:0] first_ring_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_ring_wr_q <= '0;
      first_ring_rd_q <= '0;
    end else begin
      if (grant[2]) begin
        first_ring_wr_q <= first_ring_wr_q + 1'b1;
      end
      if (record_write) begin
        first_ring_rd_q <= first_ring_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant[2]) begin
      first_ring_q[first_ring_wr_q] <= {req[2].ctx, req[2].ns, req[2].epoch};
    end
  end

  record_in_request_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_write |-> first_ring_q[first_ring_rd_q] ==
      {twk_seq_init_ctx, twk_seq_init_rec.ns, twk_seq_init_rec.epoch});

  first_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    FirstRingW'(first_ring_wr_q - first_ring_rd_q) <= FirstRingW'(FirstTweakDepth));

endmodule

bind sj_tweak_gen sj_tweak_gen_chk #(
    .TweakSlot(TweakSlot)
) u_tweak_gen_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctx_twk_req_valid (ctx_twk_req_valid),
    .twk_ctx_req_ready (twk_ctx_req_ready),
    .ctx_twk_req       (ctx_twk_req),
    .req_valid         (req_valid),
    .req               (req),
    .grant             (grant),
    .scope_twk_valid   (scope_twk_valid),
    .scope_twk_rsp     (scope_twk_rsp),
    .twk_km_rd         (twk_km_rd),
    .twk_km_slot       (twk_km_slot),
    .twk_seq_lane_valid(twk_seq_lane_valid),
    .twk_ing_bubble    (twk_ing_bubble),
    .scope_wait_valid  (wait_valid_q[ScopeLatency-1]),
    .scope_wait_prefail(wait_job_q[ScopeLatency-1].prefail),
    .wait_valid        (wait_valid),
    .wait_prefail      (wait_job.prefail),
    .reserve_q         (reserve_q),
    .tq_push           (tq_push),
    .tq_in_ready       (tq_in_ready),
    .tq_count          (tq_count),
    .first_push        (first_push),
    .first_in_ready    (first_in_ready),
    .first_count       (first_count),
    .lane_out_valid    (lane_out_valid),
    .table_wr_ptr_q    (table_wr_ptr_q),
    .table_rd_ptr_q    (table_rd_ptr_q),
    .out_valid         (out_valid),
    .out_result_cipher (out_result.cipher),
    .out_result_dest   (out_result.job.dest),
    .out_result_ctx    (out_result.job.ctx),
    .out_result_unit   (out_result.job.unit),
    .twk_seq_init_valid(twk_seq_init_valid),
    .seq_twk_init_ready(seq_twk_init_ready),
    .twk_seq_init_ctx  (twk_seq_init_ctx),
    .twk_seq_init_rec  (twk_seq_init_rec),
    .twk_ctx_setup_done(twk_ctx_setup_done),
    .twk_ctx_setup_ctx (twk_ctx_setup_ctx),
    .twk_reg_err_valid (twk_reg_err_valid),
    .twk_reg_err       (twk_reg_err),
    .record_write      (record_write),
    .record_code       (record.code),
    .first_valid       (first_valid),
    .first_pop         (first_pop),
    .block_valid       (block_valid),
    .block_in_ready    (block_in_ready),
    .block_count       (block_count),
    .head_direct       (head_direct),
    .jump_in_ready     (jump_in_ready),
    .jump_out_valid    (jump_out_valid),
    .record_in_ready   (record_in_ready)
);
