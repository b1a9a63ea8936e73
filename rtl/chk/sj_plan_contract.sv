// Plan record and context bit contract, descriptor intake to both planners
`include "sj_contract.svh"

module sj_plan_contract
  import sj_pkg::*;
#(
    parameter  bit Assume = 1'b0,
    parameter  int NumCtx = 64,
    parameter  int NumNs  = 8,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int EndW   = IoBytesW + 1,
    localparam int ModW   = (EndW > UnitBytesW) ? EndW : UnitBytesW
) (
    input logic clk,
    input logic rst_n,

    input logic  desc_valid,
    input logic  desc_ready,
    input desc_t desc,

    input logic      [NsW-1:0] ctx_scope_ns,
    input ns_entry_t           scope_ctx_entry,

    input logic                      twk_ctx_setup_done,
    input logic [CtxW-1:0]           twk_ctx_setup_ctx,
    input logic [     1:0]           eg_ctx_free_valid,
    input logic [     1:0][CtxW-1:0] eg_ctx_free_ctx,

    input logic [NumCtx-1:0] intake_plan_busy,
    input logic [NumCtx-1:0] intake_plan_dir,
    input logic [NumCtx-1:0] intake_plan_pending,

    input logic      [     1:0] intake_plan_wr_valid,
    input logic      [     1:0] plan_intake_wr_ready,
    input logic      [CtxW-1:0] intake_plan_wr_ctx,
    input plan_rec_t            intake_plan_wr_rec,

    // Cycles the descriptor on the port has waited (saturating at 3), the
    // entry its checks use, the record it would get, and the write owed
    output logic      [     1:0] desc_age,
    output ns_entry_t            entry_seen,
    output plan_rec_t            rec_expected,
    output logic                 write_owed,
    output dir_e                 write_dir,
    output logic      [CtxW-1:0] write_ctx,
    output plan_rec_t            write_rec
);

  // Descriptor wait and entry sample. Intake shows the namespace from the
  // descriptor's second cycle and the resolver answers a cycle later, so the
  // checks use the entry on the port in the third cycle.
  logic desc_fire;
  logic [1:0] age_q;
  ns_entry_t entry_q;

  assign desc_fire = desc_valid && desc_ready;
  assign desc_age = age_q;
  assign entry_seen = (age_q == 2'd2) ? scope_ctx_entry : entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (desc_valid && !desc_ready) begin
      age_q <= (age_q == 2'd3) ? age_q : age_q + 1'b1;
    end else begin
      age_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (age_q == 2'd2) begin
      entry_q <= scope_ctx_entry;
    end
  end

  // Descriptor checks, with the end in its last unit as 1 + (16 j + bytes - 1) mod u
  logic [UnitBytesW-1:0] unit_bytes;
  logic [UnitBytesW-1:0] start_at;
  logic [UnitBytesW-1:0] held_at;
  logic tailed;
  logic [ModW-1:0] span_less;
  logic [ModW-1:0] divisor;
  logic [ModW-1:0] end_at;
  logic scope_bad;
  logic block_bad;
  logic start_split;
  logic end_split;
  logic unaligned;
  logic checks_fail;

  assign unit_bytes = entry_seen.unit_bytes;
  assign start_at = {1'b0, desc.block, 4'b0000};
  assign held_at = {unit_bytes[UnitBytesW-1:4], 4'b0000};
  assign tailed = unit_bytes[3:0] != '0;
  assign span_less = ModW'(start_at) + ModW'(desc.bytes) - 1'b1;
  assign divisor = tailed ? ModW'(unit_bytes) : ModW'(1);
  assign end_at = span_less % divisor + 1'b1;

  assign scope_bad = 32'(desc.ns) >= NumNs || !entry_seen.enable ||
                     desc.unit < entry_seen.first_unit || desc.unit > entry_seen.last_unit;
  assign block_bad = start_at >= unit_bytes;
  assign start_split = tailed && unit_bytes - start_at < UnitBytesW'(16);
  assign end_split = tailed && end_at >= ModW'(held_at) && end_at < ModW'(unit_bytes);
  assign unaligned = tailed ? end_at[3:0] != '0 && end_at != ModW'(unit_bytes) :
                              desc.bytes[3:0] != '0;
  assign checks_fail = scope_bad || block_bad || start_split || end_split || unaligned;

  always_comb begin
    rec_expected            = '0;
    rec_expected.failed     = checks_fail;
    rec_expected.ns         = desc.ns;
    rec_expected.epoch      = entry_seen.epoch;
    rec_expected.unit_bytes = unit_bytes;
    rec_expected.unit       = desc.unit;
    rec_expected.block      = desc.block;
    rec_expected.io_left    = desc.bytes;
    rec_expected.unit_left  = unit_bytes - start_at;
    rec_expected.io_first   = 1'b1;
    rec_expected.steal      = tailed && !checks_fail;
  end

  // Acceptance, where a free in the handshake cycle counts
  logic [NumCtx-1:0] freed;
  logic [NumCtx-1:0] set_up;
  logic [IndexW-1:0] desc_index;
  logic in_range;
  logic accept;

  always_comb begin
    freed  = '0;
    set_up = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      for (int port = 0; port < 2; port++) begin
        if (eg_ctx_free_valid[port] && 32'(eg_ctx_free_ctx[port]) == ctx) begin
          freed[ctx] = 1'b1;
        end
      end
      if (twk_ctx_setup_done && 32'(twk_ctx_setup_ctx) == ctx) begin
        set_up[ctx] = 1'b1;
      end
    end
  end

  assign desc_index = desc.ctx[IndexW-1:0];
  assign in_range = 32'(desc.ctx) < NumCtx;
  assign accept = desc_fire && in_range && desc.bytes != '0 &&
                  !(intake_plan_busy[desc_index] && !freed[desc_index]);

  // Context bits
  logic [NumCtx-1:0] busy_q;
  logic [NumCtx-1:0] dir_q;
  logic [NumCtx-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= '0;
      dir_q     <= '0;
      pending_q <= '0;
    end else begin
      busy_q    <= busy_q & ~freed;
      pending_q <= pending_q & ~set_up;
      if (accept) begin
        busy_q[desc_index]    <= 1'b1;
        dir_q[desc_index]     <= desc.dir;
        pending_q[desc_index] <= 1'b1;
      end
    end
  end

  // Record write owed
  logic owed_q;
  dir_e owed_dir_q;
  logic [CtxW-1:0] owed_ctx_q;
  plan_rec_t owed_rec_q;
  logic [1:0] owed_port;
  logic write_taken;

  assign owed_port = owed_q ? (owed_dir_q == DirDec ? 2'b10 : 2'b01) : 2'b00;
  assign write_taken = (intake_plan_wr_valid & plan_intake_wr_ready) != '0;
  assign write_owed = owed_q;
  assign write_dir = owed_dir_q;
  assign write_ctx = owed_ctx_q;
  assign write_rec = owed_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else if (accept) begin
      owed_q <= 1'b1;
    end else if (write_taken) begin
      owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      owed_dir_q <= desc.dir;
      owed_ctx_q <= desc.ctx;
      owed_rec_q <= rec_expected;
    end
  end

  // Properties
  `SJ_CONTRACT(plan_lookup_ns, age_q == 2'd0 || ctx_scope_ns == desc.ns)
  `SJ_CONTRACT(plan_checks_before_handshake, !desc_fire || age_q == 2'd3)
  `SJ_CONTRACT(plan_busy_bits, intake_plan_busy == busy_q)
  `SJ_CONTRACT(plan_dir_bits, intake_plan_dir == dir_q)
  `SJ_CONTRACT(plan_pending_bits, intake_plan_pending == pending_q)
  `SJ_CONTRACT(plan_write_owed, intake_plan_wr_valid == owed_port)
  `SJ_CONTRACT(plan_write_one_at_a_time, !accept || !owed_q || write_taken)
  `SJ_CONTRACT(plan_write_ctx, !owed_q || intake_plan_wr_ctx == owed_ctx_q)
  `SJ_CONTRACT(plan_rec_of_desc,
               !owed_q || (intake_plan_wr_rec.ns == owed_rec_q.ns &&
                           intake_plan_wr_rec.unit == owed_rec_q.unit &&
                           intake_plan_wr_rec.block == owed_rec_q.block &&
                           intake_plan_wr_rec.io_left == owed_rec_q.io_left))
  `SJ_CONTRACT(plan_rec_of_entry,
               !owed_q || (intake_plan_wr_rec.unit_bytes == owed_rec_q.unit_bytes &&
                           intake_plan_wr_rec.epoch == owed_rec_q.epoch))
  `SJ_CONTRACT(plan_rec_start,
               !owed_q || (intake_plan_wr_rec.unit_left == owed_rec_q.unit_left &&
                           intake_plan_wr_rec.open_bytes == '0 &&
                           !intake_plan_wr_rec.unit_begun && intake_plan_wr_rec.io_first))
  `SJ_CONTRACT(plan_rec_failed, !owed_q || intake_plan_wr_rec.failed == owed_rec_q.failed)
  `SJ_CONTRACT(plan_rec_steal, !owed_q || intake_plan_wr_rec.steal == owed_rec_q.steal)

endmodule
