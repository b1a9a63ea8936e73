// Descriptor intake and the per-context busy, direction and setup-pending bits.
// We copy a waiting descriptor in without a handshake, look up its namespace,
// register its entry, and run the checks over three cycles (64-bit range
// compares split in halves).
// For a unit size that is not a multiple of 16 we first reduce the I/O end
// modulo the unit size, one bit a cycle. desc_ready is a flop that rises only
// once the checks are done and the first-tweak and record registers are free,
// so the handshake either refuses the descriptor or accepts it into those
// registers, and no descriptor output depends on a port input.
module sj_ctx_intake
  import sj_pkg::*;
#(
    parameter  int NumCtx = 64,
    parameter  int NumNs  = 8,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    // Descriptors
    input  logic  desc_valid,
    output logic  desc_ready,
    input  desc_t desc,

    // Namespace lookup, answered from a register one cycle later. The scope
    // fields are the resolver's own business.
    output logic      [NsW-1:0] ctx_scope_ns,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ns_entry_t           scope_ctx_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // First-tweak request
    output logic       ctx_twk_req_valid,
    input  logic       twk_ctx_req_ready,
    output tweak_req_t ctx_twk_req,

    // Setup done and context free
    input logic                      twk_ctx_setup_done,
    input logic [CtxW-1:0]           twk_ctx_setup_ctx,
    input logic [     1:0]           eg_ctx_free_valid,
    input logic [     1:0][CtxW-1:0] eg_ctx_free_ctx,

    // Context bits for the planners and registers
    output logic [NumCtx-1:0] intake_plan_busy,
    output logic [NumCtx-1:0] intake_plan_dir,
    output logic [NumCtx-1:0] intake_plan_pending,

    // Plan record of an accepted descriptor, one port per direction
    output logic      [     1:0] intake_plan_wr_valid,
    input  logic      [     1:0] plan_intake_wr_ready,
    output logic      [CtxW-1:0] intake_plan_wr_ctx,
    output plan_rec_t            intake_plan_wr_rec,

    // Refusals and failed descriptors
    output logic                ctx_reg_refuse_valid,
    output refuse_e             ctx_reg_refuse_cause,
    output logic     [CtxW-1:0] ctx_reg_refuse_ctx,
    output logic                ctx_reg_err_valid,
    output err_rpt_t            ctx_reg_err
);

  localparam int HalfW = UnitW / 2;

  localparam int EndW = IoBytesW + 1;
  localparam int RemW = UnitBytesW + 1;
  localparam int StepW = $clog2(EndW + 1);

  typedef enum logic [2:0] {
    IntakeIdle    = 3'd0,
    IntakeLook    = 3'd1,
    IntakeCompare = 3'd2,
    IntakeDivide  = 3'd3,
    IntakeEnd     = 3'd4,
    IntakeDecide  = 3'd5,
    IntakeOffer   = 3'd6,
    IntakeEntry   = 3'd7
  } intake_state_e;

  intake_state_e state_q;

  // Descriptor and the fields of its namespace entry that the checks use
  typedef struct packed {
    logic                  enable;
    logic [UnitBytesW-1:0] unit_bytes;
    logic [UnitW-1:0]      first_unit;
    logic [UnitW-1:0]      last_unit;
    logic [EpochW-1:0]     epoch;
  } entry_t;

  desc_t desc_q;
  entry_t entry_q;

  // First compare stage
  logic range_bad_cmp_q;
  logic zero_cmp_q;
  logic ns_bad_cmp_q;
  logic block_bad_cmp_q;
  logic unaligned_cmp_q;
  logic below_low_cmp_q;
  logic below_high_cmp_q;
  logic first_high_eq_cmp_q;
  logic above_low_cmp_q;
  logic above_high_cmp_q;
  logic last_high_eq_cmp_q;
  logic [UnitBytesW-1:0] unit_left_cmp_q;
  logic tailed_cmp_q;

  // I/O end modulo the unit size: end_q shifts out the dividend 16 * j +
  // bytes - 1 from the top while rem_q keeps the running remainder
  logic [EndW-1:0] end_q;
  logic [UnitBytesW-1:0] rem_q;
  logic [StepW-1:0] step_q;
  logic [IoBytesW-1:0] bytes_less_q;
  logic [UnitBytesW-1:0] unit_last_q;
  logic [UnitBytesW-1:0] held_last_q;
  logic split_end_q;
  logic unaligned_end_q;

  // Decision stage
  logic range_bad_dec_q;
  logic zero_dec_q;
  err_code_e code_dec_q;
  plan_rec_t rec_dec_q;
  tweak_req_t req_dec_q;
  logic ready_q;

  // First-tweak request register
  logic req_valid_q;
  tweak_req_t req_q;
  logic req_taken;

  // Record write register
  logic wr_valid_q;
  dir_e wr_dir_q;
  logic [CtxW-1:0] wr_ctx_q;
  plan_rec_t wr_rec_q;

  logic [NumCtx-1:0] busy_q;
  logic [NumCtx-1:0] dir_q;
  logic [NumCtx-1:0] pending_q;

  logic entry_tailed;
  logic [UnitW-1:0] entry_first;
  logic [UnitW-1:0] entry_last;
  logic offer;
  logic [IndexW-1:0] desc_index;
  logic freed_now;
  logic busy_now;
  logic refuse;
  refuse_e refuse_cause;
  logic desc_fire;
  logic accept;
  logic wr_taken;
  logic below_first;
  logic above_last;
  logic split;
  logic unaligned;
  err_code_e code;
  logic [RemW-1:0] rem_shift;
  logic [RemW-1:0] rem_sub;
  logic [UnitBytesW-1:0] rem_end;

  assign ctx_scope_ns = desc_q.ns;
  assign entry_tailed = entry_q.unit_bytes[3:0] != '0;
  assign entry_first = entry_q.first_unit;
  assign entry_last = entry_q.last_unit;

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IntakeIdle;
    end else begin
      unique case (state_q)
        IntakeIdle: begin
          if (desc_valid) begin
            state_q <= IntakeLook;
          end
        end
        IntakeLook:    state_q <= IntakeEntry;
        IntakeEntry:   state_q <= IntakeCompare;
        IntakeCompare: state_q <= entry_tailed ? IntakeDivide : IntakeDecide;
        IntakeDivide: begin
          if (step_q == '0) begin
            state_q <= IntakeEnd;
          end
        end
        IntakeEnd:     state_q <= IntakeDecide;
        IntakeDecide:  state_q <= IntakeOffer;
        IntakeOffer: begin
          if (desc_fire) begin
            state_q <= IntakeIdle;
          end
        end
        default: state_q <= IntakeIdle;
      endcase
    end
  end

  // Copy and lookup. We copy the descriptor port in every idle cycle, so the
  // copy's enable comes from the state flop alone (desc_valid fanning out to
  // it cost setup at layout). The resolver registers the entry of desc_q.ns
  // at the end of IntakeLook, and we register it again in IntakeEntry before
  // any compare. Every check of a descriptor uses that one entry sample.
  always_ff @(posedge clk) begin
    if (state_q == IntakeIdle) begin
      desc_q <= desc;
    end
    if (state_q == IntakeEntry) begin
      entry_q.enable     <= scope_ctx_entry.enable;
      entry_q.unit_bytes <= scope_ctx_entry.unit_bytes;
      entry_q.first_unit <= scope_ctx_entry.first_unit;
      entry_q.last_unit  <= scope_ctx_entry.last_unit;
      entry_q.epoch      <= scope_ctx_entry.epoch;
    end
  end

  // Half-width compares
  always_ff @(posedge clk) begin
    if (state_q == IntakeCompare) begin
      range_bad_cmp_q     <= 32'(desc_q.ctx) >= NumCtx;
      zero_cmp_q          <= desc_q.bytes == '0;
      ns_bad_cmp_q        <= (32'(desc_q.ns) >= NumNs) || !entry_q.enable;
      block_bad_cmp_q     <= {1'b0, desc_q.block, 4'b0000} >= entry_q.unit_bytes;
      unaligned_cmp_q     <= desc_q.bytes[3:0] != '0;
      tailed_cmp_q        <= entry_tailed;
      below_low_cmp_q     <= desc_q.unit[HalfW-1:0] < entry_first[HalfW-1:0];
      below_high_cmp_q    <= desc_q.unit[UnitW-1:HalfW] < entry_first[UnitW-1:HalfW];
      first_high_eq_cmp_q <= desc_q.unit[UnitW-1:HalfW] == entry_first[UnitW-1:HalfW];
      above_low_cmp_q     <= desc_q.unit[HalfW-1:0] > entry_last[HalfW-1:0];
      above_high_cmp_q    <= desc_q.unit[UnitW-1:HalfW] > entry_last[UnitW-1:HalfW];
      last_high_eq_cmp_q  <= desc_q.unit[UnitW-1:HalfW] == entry_last[UnitW-1:HalfW];
      unit_left_cmp_q     <= entry_q.unit_bytes - {desc_q.block, 4'b0000};
    end
  end

  // Remainder of 16 * j + bytes - 1, one compare-subtract a cycle. A
  // remainder below the unit size fits RemW bits after the shift.
  assign rem_shift = {rem_q, end_q[EndW-1]};
  assign rem_sub = rem_shift - RemW'(entry_q.unit_bytes);

  always_ff @(posedge clk) begin
    if (state_q == IntakeLook) begin
      bytes_less_q <= desc_q.bytes - 1'b1;
    end
    if (state_q == IntakeCompare) begin
      unit_last_q <= entry_q.unit_bytes - 1'b1;
      held_last_q <= {entry_q.unit_bytes[UnitBytesW-1:4], 4'b0000} - 1'b1;
      end_q  <= EndW'({desc_q.block, 4'b0000}) + EndW'(bytes_less_q);
      rem_q  <= '0;
      step_q <= StepW'(EndW - 1);
    end else if (state_q == IntakeDivide) begin
      end_q  <= {end_q[EndW-2:0], 1'b0};
      rem_q  <= rem_sub[RemW-1] ? rem_shift[UnitBytesW-1:0] : rem_sub[UnitBytesW-1:0];
      step_q <= step_q - 1'b1;
    end
  end

  // With r = e - 1, the end splits a pair when 16 * m - 1 <= r < u - 1, and
  // is unaligned when r + 1 is neither a multiple of 16 nor u
  assign rem_end = rem_q;

  always_ff @(posedge clk) begin
    if (state_q == IntakeEnd) begin
      split_end_q     <= rem_end != unit_last_q && rem_end >= held_last_q;
      unaligned_end_q <= rem_end[3:0] != 4'hf && rem_end != unit_last_q;
    end
  end

  // Error code, first failing check wins. The start splits a pair when fewer
  // than 16 bytes of its unit are left.
  assign below_first = below_high_cmp_q || (first_high_eq_cmp_q && below_low_cmp_q);
  assign above_last  = above_high_cmp_q || (last_high_eq_cmp_q && above_low_cmp_q);
  assign split = tailed_cmp_q &&
                 (unit_left_cmp_q[UnitBytesW-1:4] == '0 || split_end_q);
  assign unaligned = tailed_cmp_q ? unaligned_end_q : unaligned_cmp_q;

  always_comb begin
    if (ns_bad_cmp_q) begin
      code = ErrNsDisabled;
    end else if (block_bad_cmp_q) begin
      code = ErrBlockRange;
    end else if (split) begin
      code = ErrStealSplit;
    end else if (below_first || above_last) begin
      code = ErrUnitRange;
    end else if (unaligned) begin
      code = ErrUnaligned;
    end else begin
      code = ErrNone;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == IntakeDecide) begin
      range_bad_dec_q      <= range_bad_cmp_q;
      zero_dec_q           <= zero_cmp_q;
      code_dec_q           <= code;

      rec_dec_q.failed     <= code != ErrNone;
      rec_dec_q.ns         <= desc_q.ns;
      rec_dec_q.epoch      <= entry_q.epoch;
      rec_dec_q.unit_bytes <= entry_q.unit_bytes;
      rec_dec_q.unit       <= desc_q.unit;
      rec_dec_q.block      <= desc_q.block;
      rec_dec_q.open_bytes <= '0;
      rec_dec_q.io_left    <= desc_q.bytes;
      rec_dec_q.unit_left  <= unit_left_cmp_q;
      rec_dec_q.unit_begun <= 1'b0;
      rec_dec_q.io_first   <= 1'b1;
      rec_dec_q.steal      <= tailed_cmp_q && code == ErrNone;

      req_dec_q.first      <= 1'b1;
      req_dec_q.dir        <= desc_q.dir;
      req_dec_q.ctx        <= desc_q.ctx;
      req_dec_q.ns         <= desc_q.ns;
      req_dec_q.epoch      <= entry_q.epoch;
      req_dec_q.unit       <= desc_q.unit;
      req_dec_q.block      <= desc_q.block;
      req_dec_q.fail       <= code != ErrNone;
    end
  end

  // Handshake. A free in this very cycle already counts, so a descriptor that
  // meets the last egress beat of its context's I/O is accepted. desc_valid
  // stays high once shown, so ready_q alone completes the handshake.
  assign offer = state_q == IntakeOffer;
  assign desc_index = desc_q.ctx[IndexW-1:0];
  assign freed_now = (eg_ctx_free_valid[0] && eg_ctx_free_ctx[0] == desc_q.ctx) ||
                     (eg_ctx_free_valid[1] && eg_ctx_free_ctx[1] == desc_q.ctx);
  assign busy_now = !range_bad_dec_q && busy_q[desc_index] && !freed_now;
  assign refuse = range_bad_dec_q || busy_now || zero_dec_q;

  always_comb begin
    if (range_bad_dec_q) begin
      refuse_cause = RefuseCtxId;
    end else if (busy_now) begin
      refuse_cause = RefuseBusy;
    end else begin
      refuse_cause = RefuseZero;
    end
  end

  assign desc_ready = ready_q;
  assign desc_fire = desc_valid && ready_q;
  assign accept = desc_fire && !refuse;
  assign req_taken = req_valid_q && twk_ctx_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (state_q == IntakeDecide || (offer && !desc_fire)) &&
                 (!wr_valid_q || wr_taken) && (!req_valid_q || req_taken);
    end
  end

  // First-tweak request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (accept) begin
      req_valid_q <= 1'b1;
    end else if (req_taken) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      req_q <= req_dec_q;
    end
  end

  assign ctx_twk_req_valid = req_valid_q;
  assign ctx_twk_req = req_q;

  // Context bits, an accept wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= '0;
      dir_q     <= '0;
      pending_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        for (int port = 0; port < 2; port++) begin
          if (eg_ctx_free_valid[port] && 32'(eg_ctx_free_ctx[port]) == ctx) begin
            busy_q[ctx] <= 1'b0;
          end
        end
        if (twk_ctx_setup_done && 32'(twk_ctx_setup_ctx) == ctx) begin
          pending_q[ctx] <= 1'b0;
        end
        if (accept && 32'(desc_index) == ctx) begin
          busy_q[ctx]    <= 1'b1;
          dir_q[ctx]     <= desc_q.dir;
          pending_q[ctx] <= 1'b1;
        end
      end
    end
  end

  assign intake_plan_busy    = busy_q;
  assign intake_plan_dir     = dir_q;
  assign intake_plan_pending = pending_q;

  // Record write register
  assign wr_taken            = wr_valid_q && plan_intake_wr_ready[wr_dir_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_dir_q   <= DirEnc;
      wr_ctx_q   <= '0;
    end else if (accept) begin
      wr_valid_q <= 1'b1;
      wr_dir_q   <= desc_q.dir;
      wr_ctx_q   <= desc_q.ctx;
    end else if (wr_taken) begin
      wr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      wr_rec_q <= rec_dec_q;
    end
  end

  assign intake_plan_wr_valid[DirEnc] = wr_valid_q && wr_dir_q == DirEnc;
  assign intake_plan_wr_valid[DirDec] = wr_valid_q && wr_dir_q == DirDec;
  assign intake_plan_wr_ctx = wr_ctx_q;
  assign intake_plan_wr_rec = wr_rec_q;

  // Reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_reg_refuse_valid <= 1'b0;
      ctx_reg_refuse_cause <= RefuseNone;
      ctx_reg_refuse_ctx   <= '0;
      ctx_reg_err_valid    <= 1'b0;
      ctx_reg_err          <= '0;
    end else begin
      ctx_reg_refuse_valid <= desc_fire && refuse;
      ctx_reg_err_valid    <= accept && code_dec_q != ErrNone;
      if (desc_fire) begin
        ctx_reg_refuse_cause <= refuse_cause;
        ctx_reg_refuse_ctx   <= desc_q.ctx;
        ctx_reg_err.ctx      <= desc_q.ctx;
        ctx_reg_err.code     <= code_dec_q;
      end
    end
  end

endmodule
