// The scope resolver holds the committed namespace table in flops and turns
// (namespace, epoch, N) into a key slot for every tweak request. A commit runs
// its checks in a small sequential datapath over about 70 cycles, dividing by
// shift-subtract one bit per cycle, and writes the entry with a new epoch only
// when every check passes. Resolution is a four-stage pipeline that samples
// the entry in the request cycle, compares N with the range in 32-bit halves
// and reduces N mod m with a tree of modular adders.
module sj_scope
  import sj_pkg::*;
#(
    parameter int NumSlots = 32,
    parameter int NumNs = 8
) (
    input logic clk,
    input logic rst_n,

    // Commit and disable from the register file
    input  logic                     reg_scope_commit,
    input  logic                     reg_scope_disable,
    input  logic           [NsW-1:0] reg_scope_ns,
    input  ns_stage_t                reg_scope_stage,
    output logic                     scope_reg_busy,
    output logic                     scope_reg_done,
    output commit_result_e           scope_reg_result,
    output ns_entry_t                scope_reg_entry,

    // Entry lookup for descriptor intake
    input  logic      [NsW-1:0] ctx_scope_ns,
    output ns_entry_t           scope_ctx_entry,

    // Enable and epoch of every namespace for the unit-start check
    output logic [NumNs-1:0]             scope_seq_enable,
    output logic [NumNs-1:0][EpochW-1:0] scope_seq_epoch,

    // Per-unit resolution, ScopeLatency cycles
    input  logic       twk_scope_valid,
    input  scope_req_t twk_scope_req,
    output logic       scope_twk_valid,
    output scope_rsp_t scope_twk_rsp
);

  localparam int IdxW = (NumNs > 1) ? $clog2(NumNs) : 1;
  localparam int HalfW = UnitW / 2;
  localparam int ModW = 5;
  localparam int ResW = 4;
  localparam int NumMod = 16;
  localparam int StepW = $clog2(UnitW);
  localparam int UnitBlocksW = UnitBytesW - 4;
  localparam int LimitLowExp = 36;
  localparam int LimitHighExp = 44;

  // floor(2^44 / unit blocks) needs 45 bits
  localparam int QuotW = LimitHighExp + 1;
  localparam int QuotLowW = QuotW / 2;
  localparam int MinUnitBytes = 16;
  localparam int MaxUnitBytes = 1 << 24;

  localparam logic [NsW:0] NumNsWide = (NsW + 1)'(NumNs);
  localparam logic [SlotW:0] NumSlotsWide = (SlotW + 1)'(NumSlots);

  if (ScopeLatency != 4) begin : g_latency_check
    $error("sj_scope is built for a four-stage resolution pipeline");
  end

  // 2^k mod m for every modulus, indexed by m - 1
  typedef logic [NumMod-1:0][UnitW-1:0][ResW-1:0] residue_table_t;

  function automatic residue_table_t residue_table();
    residue_table_t table_value;
    int residue;
    for (int mod_m1 = 0; mod_m1 < NumMod; mod_m1++) begin
      residue = (mod_m1 == 0) ? 0 : 1;
      for (int bit_index = 0; bit_index < UnitW; bit_index++) begin
        table_value[mod_m1][bit_index] = ResW'(residue);
        residue = 2 * residue;
        if (residue > mod_m1) begin
          residue = residue - (mod_m1 + 1);
        end
      end
    end
    return table_value;
  endfunction

  localparam residue_table_t Residue = residue_table();

  function automatic logic [ResW-1:0] mod_add(
      input logic [ResW-1:0] left, input logic [ResW-1:0] right, input logic [ModW-1:0] modulus);
    logic [ModW-1:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    if (sum >= modulus) begin
      sum = sum - modulus;
    end
    return sum[ResW-1:0];
  endfunction

  function automatic logic ns_in_range(input logic [NsW-1:0] ns);
    return {1'b0, ns} < NumNsWide;
  endfunction

  // Namespace table
  ns_entry_t table_q[NumNs];
  ns_entry_t table_next;
  logic [NumNs-1:0] table_write;

  function automatic ns_entry_t entry_at(input logic [NsW-1:0] ns);
    ns_entry_t entry;
    entry = '0;
    if (ns_in_range(ns)) begin
      entry = table_q[IdxW'(ns)];
    end
    return entry;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ns = 0; ns < NumNs; ns++) begin
        table_q[ns] <= '0;
      end
    end else begin
      for (int ns = 0; ns < NumNs; ns++) begin
        if (table_write[ns]) begin
          table_q[ns] <= table_next;
        end
      end
    end
  end

  // Lookups answer one cycle after the namespace. The register keeps these
  // ports off any port-to-port path, which the half-cycle port budgets of
  // the layout cannot meet. Reset to zero reads as disabled.
  ns_entry_t reg_entry_q;
  ns_entry_t ctx_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_entry_q <= '0;
      ctx_entry_q <= '0;
    end else begin
      reg_entry_q <= entry_at(reg_scope_ns);
      ctx_entry_q <= entry_at(ctx_scope_ns);
    end
  end

  assign scope_reg_entry = reg_entry_q;
  assign scope_ctx_entry = ctx_entry_q;

  always_comb begin
    for (int ns = 0; ns < NumNs; ns++) begin
      scope_seq_enable[ns] = table_q[ns].enable;
      scope_seq_epoch[ns]  = table_q[ns].epoch;
    end
  end

  // Commit and disable

  typedef enum logic [2:0] {
    CmdIdle,
    CmdLow,
    CmdHigh,
    CmdSelect,
    CmdDivide,
    CmdCompare,
    CmdFinish
  } cmd_state_e;

  cmd_state_e                       cmd_state_q;
  logic                             cmd_disable_q;
  logic           [        NsW-1:0] cmd_ns_q;
  ns_stage_t                        cmd_stage_q;
  logic           [      StepW-1:0] cmd_step_q;
  logic                             done_q;
  commit_result_e                   result_q;

  logic                             cmd_start;
  logic                             cmd_last_step;

  // Range and key-index differences, low half first
  logic           [      UnitW-1:0] range_diff_q;
  logic                             range_borrow_q;
  logic           [      UnitW-1:0] key_diff_q;
  logic                             key_borrow_q;
  logic                             span_low_greater_q;
  logic                             span_greater_q;
  logic                             range_bad_q;
  logic                             slots_bad_q;

  // Dividers: (last - first) / m and 2^limit / unit blocks, a tail counting
  // as a block
  logic           [UnitBlocksW-1:0] unit_blocks_q;
  logic           [      UnitW-1:0] work_q;
  logic           [       ResW-1:0] rot_rem_q;
  logic           [UnitBlocksW-1:0] limit_rem_q;
  logic           [      QuotW-1:0] limit_quot_q;
  logic                             limit_above_q;
  logic                             limit_high_greater_q;
  logic                             limit_high_equal_q;
  logic                             limit_low_not_less_q;

  logic           [      UnitW-1:0] first_key;
  logic           [      UnitW-1:0] last_key;
  logic           [      UnitW-1:0] key_mask;
  logic           [      UnitW-1:0] span_first;
  logic           [      UnitW-1:0] span_last;
  logic           [      UnitW-1:0] linear_units_m1;
  logic           [       ModW-1:0] cmd_modulus;
  logic           [      StepW-1:0] bit_index;
  logic                             limit_bit;
  logic           [       ModW-1:0] rot_trial;
  logic                             rot_take;
  logic           [  UnitBlocksW:0] limit_trial;
  logic                             limit_take;
  logic           [        HalfW:0] diff_low;
  logic           [        HalfW:0] diff_high;
  logic           [        HalfW:0] key_low;
  logic           [      HalfW-1:0] key_high;
  logic           [        SlotW:0] slot_reach;

  ns_entry_t                        cmd_entry;
  logic                             index_bad;
  logic                             enabled_bad;
  logic                             size_bad;
  logic                             limit_bad;
  commit_result_e                   cmd_result;

  assign scope_reg_busy = (cmd_state_q != CmdIdle);
  assign scope_reg_done = done_q;
  assign scope_reg_result = result_q;

  assign cmd_start = (cmd_state_q == CmdIdle) && (reg_scope_commit || reg_scope_disable);
  assign cmd_last_step = (cmd_step_q == StepW'(UnitW - 1));

  // Staged operands
  always_comb begin
    first_key = cmd_stage_q.first_unit >> cmd_stage_q.shift;
    last_key = cmd_stage_q.last_unit >> cmd_stage_q.shift;
    key_mask = ~({UnitW{1'b1}} << cmd_stage_q.shift);
    span_first = ~cmd_stage_q.first_unit & key_mask;
    span_last = cmd_stage_q.last_unit & key_mask;
    cmd_modulus = {1'b0, cmd_stage_q.modulus_m1} + 1'b1;

    diff_low = {1'b0, cmd_stage_q.last_unit[HalfW-1:0]} - {1'b0, cmd_stage_q.first_unit[HalfW-1:0]};
    diff_high = {1'b0, cmd_stage_q.last_unit[UnitW-1:HalfW]} -
        {1'b0, cmd_stage_q.first_unit[UnitW-1:HalfW]} - {{HalfW{1'b0}}, range_borrow_q};
    key_low = {1'b0, last_key[HalfW-1:0]} - {1'b0, first_key[HalfW-1:0]};
    key_high = last_key[UnitW-1:HalfW] - first_key[UnitW-1:HalfW] - {{(HalfW - 1) {1'b0}}, key_borrow_q};
  end

  // Units that share one key, minus one. Inside one key index that is the
  // whole range, across exactly two it is the larger of the two partial
  // spans, and across more it is the full 2^s.
  always_comb begin
    if (key_diff_q == '0) begin
      linear_units_m1 = range_diff_q;
    end else if (key_diff_q == UnitW'(1)) begin
      linear_units_m1 = span_greater_q ? span_first : span_last;
    end else begin
      linear_units_m1 = key_mask;
    end

    if (cmd_stage_q.rotate) begin
      slot_reach = {1'b0, cmd_stage_q.base} + {{(SlotW + 1 - 4) {1'b0}}, cmd_stage_q.modulus_m1};
    end else begin
      slot_reach = {1'b0, cmd_stage_q.base} + {1'b0, key_diff_q[SlotW-1:0]};
    end
  end

  // One quotient bit of each divider per step
  always_comb begin
    bit_index = ~cmd_step_q;
    limit_bit = (bit_index == (cmd_stage_q.limit44 ? StepW'(LimitHighExp) : StepW'(LimitLowExp)));

    rot_trial = {rot_rem_q, work_q[UnitW-1]};
    rot_take = (rot_trial >= cmd_modulus);

    limit_trial = {limit_rem_q, limit_bit};
    limit_take = (limit_trial >= {1'b0, unit_blocks_q});
  end

  // Result in check order
  always_comb begin
    cmd_entry = entry_at(cmd_ns_q);
    index_bad = !ns_in_range(cmd_ns_q);
    enabled_bad = cmd_entry.enable;
    size_bad = (cmd_stage_q.unit_bytes < UnitBytesW'(MinUnitBytes)) ||
        (cmd_stage_q.unit_bytes > UnitBytesW'(MaxUnitBytes));
    limit_bad = limit_above_q || limit_high_greater_q ||
        (limit_high_equal_q && limit_low_not_less_q);

    if (index_bad) begin
      cmd_result = CommitIndex;
    end else if (cmd_disable_q) begin
      cmd_result = CommitOk;
    end else if (enabled_bad) begin
      cmd_result = CommitEnabled;
    end else if (size_bad) begin
      cmd_result = CommitUnitSize;
    end else if (range_bad_q) begin
      cmd_result = CommitRange;
    end else if (slots_bad_q) begin
      cmd_result = CommitSlots;
    end else if (limit_bad) begin
      cmd_result = CommitLimit;
    end else begin
      cmd_result = CommitOk;
    end
  end

  // Table write at the end of a command
  always_comb begin
    table_write = '0;
    table_next  = cmd_entry;
    if (cmd_state_q == CmdFinish && cmd_result == CommitOk) begin
      table_write[IdxW'(cmd_ns_q)] = 1'b1;
      if (cmd_disable_q) begin
        table_next.enable = 1'b0;
      end else begin
        table_next.enable = 1'b1;
        table_next.rotate = cmd_stage_q.rotate;
        table_next.limit44 = cmd_stage_q.limit44;
        table_next.base = cmd_stage_q.base;
        table_next.modulus_m1 = cmd_stage_q.modulus_m1;
        table_next.shift = cmd_stage_q.shift;
        table_next.unit_bytes = cmd_stage_q.unit_bytes;
        table_next.first_unit = cmd_stage_q.first_unit;
        table_next.last_unit = cmd_stage_q.last_unit;
        table_next.epoch = cmd_entry.epoch + 1'b1;
      end
    end
  end

  // Command sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CmdIdle;
      cmd_disable_q <= 1'b0;
      cmd_ns_q <= '0;
      cmd_step_q <= '0;
      done_q <= 1'b0;
      result_q <= CommitNone;
    end else begin
      done_q <= (cmd_state_q == CmdFinish);
      if (cmd_state_q == CmdFinish) begin
        result_q <= cmd_result;
      end

      if (cmd_start) begin
        cmd_disable_q <= !reg_scope_commit;
        cmd_ns_q <= reg_scope_ns;
      end

      if (cmd_state_q == CmdDivide) begin
        cmd_step_q <= cmd_step_q + 1'b1;
      end else begin
        cmd_step_q <= '0;
      end

      unique case (cmd_state_q)
        CmdIdle: begin
          if (cmd_start) begin
            cmd_state_q <= reg_scope_commit ? CmdLow : CmdFinish;
          end
        end
        CmdLow: cmd_state_q <= CmdHigh;
        CmdHigh: cmd_state_q <= CmdSelect;
        CmdSelect: cmd_state_q <= CmdDivide;
        CmdDivide: begin
          if (cmd_last_step) begin
            cmd_state_q <= CmdCompare;
          end
        end
        CmdCompare: cmd_state_q <= CmdFinish;
        CmdFinish: cmd_state_q <= CmdIdle;
        default: cmd_state_q <= CmdIdle;
      endcase
    end
  end

  // Commit datapath
  always_ff @(posedge clk) begin
    if (cmd_start && reg_scope_commit) begin
      cmd_stage_q <= reg_scope_stage;
    end

    if (cmd_state_q == CmdLow) begin
      range_diff_q[HalfW-1:0] <= diff_low[HalfW-1:0];
      range_borrow_q <= diff_low[HalfW];
      key_diff_q[HalfW-1:0] <= key_low[HalfW-1:0];
      key_borrow_q <= key_low[HalfW];
      span_low_greater_q <= (span_first[HalfW-1:0] > span_last[HalfW-1:0]);
      // A tail counts as a whole block
      unit_blocks_q <= cmd_stage_q.unit_bytes[UnitBytesW-1:4]
          + UnitBlocksW'(cmd_stage_q.unit_bytes[3:0] != '0);
    end

    if (cmd_state_q == CmdHigh) begin
      range_diff_q[UnitW-1:HalfW] <= diff_high[HalfW-1:0];
      range_bad_q <= diff_high[HalfW];
      key_diff_q[UnitW-1:HalfW] <= key_high;
      span_greater_q <= (span_first[UnitW-1:HalfW] > span_last[UnitW-1:HalfW]) ||
          ((span_first[UnitW-1:HalfW] == span_last[UnitW-1:HalfW]) && span_low_greater_q);
    end

    if (cmd_state_q == CmdSelect) begin
      work_q <= cmd_stage_q.rotate ? range_diff_q : linear_units_m1;
      slots_bad_q <= (slot_reach >= NumSlotsWide) ||
          (!cmd_stage_q.rotate && (key_diff_q[UnitW-1:SlotW] != '0));
      rot_rem_q <= '0;
      limit_rem_q <= '0;
      limit_quot_q <= '0;
    end

    if (cmd_state_q == CmdDivide) begin
      if (cmd_stage_q.rotate) begin
        rot_rem_q <= rot_take ? ResW'(rot_trial - cmd_modulus) : rot_trial[ResW-1:0];
        work_q <= {work_q[UnitW-2:0], rot_take};
      end
      limit_rem_q <= limit_take ? UnitBlocksW'(limit_trial - {1'b0, unit_blocks_q}) :
          limit_trial[UnitBlocksW-1:0];
      limit_quot_q <= {limit_quot_q[QuotW-2:0], limit_take};
    end

    // Fail when units per key minus one reaches floor(2^limit / unit blocks)
    if (cmd_state_q == CmdCompare) begin
      limit_above_q <= (work_q[UnitW-1:QuotW] != '0);
      limit_high_greater_q <= (work_q[QuotW-1:QuotLowW] > limit_quot_q[QuotW-1:QuotLowW]);
      limit_high_equal_q <= (work_q[QuotW-1:QuotLowW] == limit_quot_q[QuotW-1:QuotLowW]);
      limit_low_not_less_q <= (work_q[QuotLowW-1:0] >= limit_quot_q[QuotLowW-1:0]);
    end
  end

  // Resolution

  typedef struct packed {
    logic             rotate;
    logic [SlotW-1:0] base;
    logic [3:0]       modulus_m1;
    logic [5:0]       shift;
    logic [UnitW-1:0] first_unit;
    logic [UnitW-1:0] last_unit;
  } scope_view_t;

  localparam int Level2 = UnitW / 4;
  localparam int Level4 = UnitW / 16;

  function automatic scope_view_t view_at(input logic [NsW-1:0] ns);
    scope_view_t view;
    view = '0;
    if (ns_in_range(ns)) begin
      view.rotate = table_q[IdxW'(ns)].rotate;
      view.base = table_q[IdxW'(ns)].base;
      view.modulus_m1 = table_q[IdxW'(ns)].modulus_m1;
      view.shift = table_q[IdxW'(ns)].shift;
      view.first_unit = table_q[IdxW'(ns)].first_unit;
      view.last_unit = table_q[IdxW'(ns)].last_unit;
    end
    return view;
  endfunction

  scope_view_t                        res_view;
  logic                               res_enable;
  logic        [EpochW-1:0]           res_epoch;

  logic                               res_valid_s1;
  logic                               res_ns_bad_s1;
  logic                               res_epoch_bad_s1;
  logic        [ UnitW-1:0]           res_unit_s1;
  scope_view_t                        res_view_s1;

  logic                               res_valid_s2;
  logic                               res_ns_bad_s2;
  logic                               res_epoch_bad_s2;
  logic                               res_rotate_s2;
  logic        [ SlotW-1:0]           res_base_s2;
  logic        [  ModW-1:0]           res_modulus_s2;
  logic        [ SlotW-1:0]           res_slot_linear_s2;
  logic                               res_below_low_s2;
  logic                               res_below_high_s2;
  logic                               res_first_equal_s2;
  logic                               res_above_low_s2;
  logic                               res_above_high_s2;
  logic                               res_last_equal_s2;
  logic        [Level2-1:0][ResW-1:0] res_residue_s2;

  logic                               res_valid_s3;
  logic                               res_ns_bad_s3;
  logic                               res_epoch_bad_s3;
  logic                               res_range_bad_s3;
  logic                               res_rotate_s3;
  logic        [ SlotW-1:0]           res_base_s3;
  logic        [  ModW-1:0]           res_modulus_s3;
  logic        [ SlotW-1:0]           res_slot_linear_s3;
  logic        [Level4-1:0][ResW-1:0] res_residue_s3;

  logic                               res_valid_s4;
  scope_rsp_t                         res_rsp_s4;

  logic        [ SlotW-1:0]           res_unit_key;
  logic        [ SlotW-1:0]           res_first_key;
  logic        [  ModW-1:0]           res_modulus;
  logic        [Level2-1:0][ResW-1:0] res_residue_level2;
  logic        [Level4-1:0][ResW-1:0] res_residue_level4;
  logic        [  ResW-1:0]           res_residue;
  logic        [ SlotW-1:0]           res_slot;
  logic                               res_fail;
  err_code_e                          res_code;

  assign res_view = view_at(twk_scope_req.ns);
  assign res_enable = ns_in_range(twk_scope_req.ns) && scope_seq_enable[IdxW'(twk_scope_req.ns)];
  assign res_epoch = scope_seq_epoch[IdxW'(twk_scope_req.ns)];

  assign scope_twk_valid = res_valid_s4;
  assign scope_twk_rsp = res_rsp_s4;

  // Valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s1 <= 1'b0;
      res_valid_s2 <= 1'b0;
      res_valid_s3 <= 1'b0;
      res_valid_s4 <= 1'b0;
    end else begin
      res_valid_s1 <= twk_scope_valid;
      res_valid_s2 <= res_valid_s1;
      res_valid_s3 <= res_valid_s2;
      res_valid_s4 <= res_valid_s3;
    end
  end

  // Stage 1: entry sampled in the request cycle
  always_ff @(posedge clk) begin
    if (twk_scope_valid) begin
      res_ns_bad_s1 <= !res_enable;
      res_epoch_bad_s1 <= (twk_scope_req.epoch != res_epoch);
      res_unit_s1 <= twk_scope_req.unit;
      res_view_s1 <= res_view;
    end
  end

  // Stage 2: half compares, linear slot, first two residue levels. Only the
  // low byte of each key index is needed because a committed entry keeps
  // every in-range slot below NumSlots.
  always_comb begin
    res_unit_key  = SlotW'(res_unit_s1 >> res_view_s1.shift);
    res_first_key = SlotW'(res_view_s1.first_unit >> res_view_s1.shift);
    res_modulus   = {1'b0, res_view_s1.modulus_m1} + 1'b1;
    for (int pair = 0; pair < Level2; pair++) begin
      res_residue_level2[pair] = mod_add(
        mod_add(
          res_unit_s1[4*pair] ? Residue[res_view_s1.modulus_m1][4*pair] : '0,
          res_unit_s1[4*pair+1] ? Residue[res_view_s1.modulus_m1][4*pair+1] : '0,
          res_modulus
        ),
        mod_add(
          res_unit_s1[4*pair+2] ? Residue[res_view_s1.modulus_m1][4*pair+2] : '0,
          res_unit_s1[4*pair+3] ? Residue[res_view_s1.modulus_m1][4*pair+3] : '0,
          res_modulus
        ),
        res_modulus
      );
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_s1) begin
      res_ns_bad_s2 <= res_ns_bad_s1;
      res_epoch_bad_s2 <= res_epoch_bad_s1;
      res_rotate_s2 <= res_view_s1.rotate;
      res_base_s2 <= res_view_s1.base;
      res_modulus_s2 <= res_modulus;
      res_slot_linear_s2 <= res_view_s1.base + res_unit_key - res_first_key;
      res_below_low_s2 <= (res_unit_s1[HalfW-1:0] < res_view_s1.first_unit[HalfW-1:0]);
      res_below_high_s2 <= (res_unit_s1[UnitW-1:HalfW] < res_view_s1.first_unit[UnitW-1:HalfW]);
      res_first_equal_s2 <= (res_unit_s1[UnitW-1:HalfW] == res_view_s1.first_unit[UnitW-1:HalfW]);
      res_above_low_s2 <= (res_unit_s1[HalfW-1:0] > res_view_s1.last_unit[HalfW-1:0]);
      res_above_high_s2 <= (res_unit_s1[UnitW-1:HalfW] > res_view_s1.last_unit[UnitW-1:HalfW]);
      res_last_equal_s2 <= (res_unit_s1[UnitW-1:HalfW] == res_view_s1.last_unit[UnitW-1:HalfW]);
      res_residue_s2 <= res_residue_level2;
    end
  end

  // Stage 3: range verdict, next two residue levels
  always_comb begin
    for (int pair = 0; pair < Level4; pair++) begin
      res_residue_level4[pair] = mod_add(
        mod_add(
          res_residue_s2[4*pair], res_residue_s2[4*pair+1], res_modulus_s2
        ),
        mod_add(
          res_residue_s2[4*pair+2], res_residue_s2[4*pair+3], res_modulus_s2
        ),
        res_modulus_s2
      );
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_s2) begin
      res_ns_bad_s3 <= res_ns_bad_s2;
      res_epoch_bad_s3 <= res_epoch_bad_s2;
      res_range_bad_s3 <= res_below_high_s2 || (res_first_equal_s2 && res_below_low_s2) ||
          res_above_high_s2 || (res_last_equal_s2 && res_above_low_s2);
      res_rotate_s3 <= res_rotate_s2;
      res_base_s3 <= res_base_s2;
      res_modulus_s3 <= res_modulus_s2;
      res_slot_linear_s3 <= res_slot_linear_s2;
      res_residue_s3 <= res_residue_level4;
    end
  end

  // Stage 4: last residue levels, slot and error code
  always_comb begin
    res_residue = mod_add(
      mod_add(
        res_residue_s3[0], res_residue_s3[1], res_modulus_s3
      ),
      mod_add(
        res_residue_s3[2], res_residue_s3[3], res_modulus_s3
      ),
      res_modulus_s3
    );
    res_slot = res_rotate_s3 ? res_base_s3 + SlotW'(res_residue) : res_slot_linear_s3;

    res_fail = res_ns_bad_s3 || res_epoch_bad_s3 || res_range_bad_s3;
    if (res_ns_bad_s3) begin
      res_code = ErrNsDisabled;
    end else if (res_epoch_bad_s3) begin
      res_code = ErrEpoch;
    end else if (res_range_bad_s3) begin
      res_code = ErrScope;
    end else begin
      res_code = ErrNone;
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_s3) begin
      res_rsp_s4.slot <= res_slot;
      res_rsp_s4.fail <= res_fail;
      res_rsp_s4.code <= res_code;
    end
  end

endmodule
