// Descriptor handshake and context bit checks for sj_ctx
module sj_ctx_chk
  import sj_pkg::*;
#(
    parameter int NumCtx = 64
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              desc_valid,
    input logic                              desc_ready,
    input desc_t                             desc,
    input logic       [       2:0]           ctx_twk_req_valid,
    input logic       [       2:0]           twk_ctx_req_ready,
    input tweak_req_t [       2:0]           ctx_twk_req,
    input logic                              ctx_reg_refuse_valid,
    input logic       [       1:0]           eg_ctx_free_valid,
    input logic       [       1:0][CtxW-1:0] eg_ctx_free_ctx,
    input logic       [NumCtx-1:0]           intake_plan_busy,
    input logic       [       1:0]           intake_plan_wr_valid,
    input plan_rec_t                         intake_plan_wr_rec
);

  logic desc_fire;
  logic first_fire;
  logic [NumCtx-1:0] freed;
  logic [NumCtx-1:0] accepted;
  logic [NumCtx-1:0] busy_prev_q;
  logic [NumCtx-1:0] freed_prev_q;
  logic [NumCtx-1:0] accepted_prev_q;
  desc_t desc_taken_q;

  assign desc_fire  = desc_valid && desc_ready;
  assign first_fire = ctx_twk_req_valid[2] && twk_ctx_req_ready[2];

  always_comb begin
    freed    = '0;
    accepted = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      for (int port = 0; port < 2; port++) begin
        if (eg_ctx_free_valid[port] && 32'(eg_ctx_free_ctx[port]) == ctx) begin
          freed[ctx] = 1'b1;
        end
      end
      if (desc_fire && 32'(desc.ctx) == ctx) begin
        accepted[ctx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_fire) begin
      desc_taken_q <= desc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_prev_q     <= '0;
      freed_prev_q    <= '0;
      accepted_prev_q <= '0;
    end else begin
      busy_prev_q     <= intake_plan_busy;
      freed_prev_q    <= freed;
      accepted_prev_q <= accepted;
    end
  end

  desc_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !desc_ready);

  first_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_twk_req_valid[2] && !twk_ctx_req_ready[2] |=>
      ctx_twk_req_valid[2] && $stable(
      ctx_twk_req[2]
  ));

  first_req_is_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_twk_req_valid[2] |-> ctx_twk_req[2].first && ctx_twk_req[2].ctx == desc_taken_q.ctx &&
      ctx_twk_req[2].dir == desc_taken_q.dir && ctx_twk_req[2].unit == desc_taken_q.unit &&
      ctx_twk_req[2].block == desc_taken_q.block);

  // A healthy I/O is planned from its starting block, with the rest of the
  // first unit left and that unit's tweak taken from the tweak record
  plan_starts_at_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_plan_wr_valid != '0 && !intake_plan_wr_rec.failed |->
      {1'b0, intake_plan_wr_rec.block} < intake_plan_wr_rec.unit_bytes[UnitBytesW-1:4] &&
      intake_plan_wr_rec.unit_left ==
        intake_plan_wr_rec.unit_bytes - {intake_plan_wr_rec.block, 4'b0000} &&
      intake_plan_wr_rec.io_first && !intake_plan_wr_rec.unit_begun &&
      intake_plan_wr_rec.open_bytes == '0);

  // Every descriptor handshake is either refused or raises its first tweak
  // request in the next cycle, and desc_ready waits for the request to leave
  first_req_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(ctx_twk_req_valid[2]) |-> $past(desc_fire));

  refused_or_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_fire |=> ctx_reg_refuse_valid != ctx_twk_req_valid[2]);

  one_request_per_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) first_fire |=> !ctx_twk_req_valid[2]);

  ready_waits_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> !ctx_twk_req_valid[2]);

  busy_clears_only_on_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy_prev_q & ~intake_plan_busy & ~freed_prev_q) == '0);

  busy_sets_only_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~busy_prev_q & intake_plan_busy & ~accepted_prev_q) == '0);

endmodule

bind sj_ctx sj_ctx_chk #(.NumCtx(NumCtx)) u_ctx_chk (.*);
