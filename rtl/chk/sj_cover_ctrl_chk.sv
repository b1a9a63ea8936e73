// Control cover points of the block: slot and namespace commands that meet
// their own traffic, egress backpressure at its limits and reset with work
// inside the units. A slot has data in flight when one of the three key ports
// read it, or a tweak queue head held a unit of it, in the last ZeroizeDrain
// cycles. A namespace has data in flight when an I/O of it has taken its first
// ingress beat and its context is not yet free.
module sj_cover_ctrl_chk
  import sj_pkg::*;
#(
    parameter int NumSlots = 32,
    parameter int NumCtx = 64,
    parameter int NumNs = 8
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic  [1:0]           in_tvalid,
    input logic  [1:0]           in_tready,
    input logic  [1:0][CtxW-1:0] in_tuser_ctx,
    input logic  [1:0]           out_tvalid,
    input logic  [1:0]           out_tready,
    input logic                  desc_valid,
    input logic                  desc_ready,
    input desc_t                 desc,
    input logic                  psel,

    // Slot commands and key reads
    input logic                                reg_km_load_start,
    input load_cmd_t                           reg_km_load_cmd,
    input logic                                km_reg_load_done,
    input load_result_e                        km_reg_load_result,
    input logic                                reg_km_zero_start,
    input logic         [SlotW-1:0]            reg_km_zero_slot,
    input logic         [      1:0]            seq_km_rd,
    input logic         [      1:0][SlotW-1:0] seq_km_slot,
    input logic                                twk_km_rd,
    input logic         [SlotW-1:0]            twk_km_slot,
    input logic         [      1:0]            twk_seq_tq_valid,
    input tweak_ent_t   [      1:0]            twk_seq_tq,

    // Namespace commands
    input logic                       reg_scope_commit,
    input logic                       reg_scope_disable,
    input logic           [  NsW-1:0] reg_scope_ns,
    input logic                       scope_reg_done,
    input commit_result_e             scope_reg_result,
    input logic           [NumNs-1:0] scope_seq_enable,

    // Context free and unit occupancy
    input logic [1:0]           eg_ctx_free_valid,
    input logic [1:0][CtxW-1:0] eg_ctx_free_ctx,
    input logic [1:0]           ingress_holds,
    input logic [1:0]           planner_holds,
    input logic [1:0]           cts_holds,
    input logic [1:0][    31:0] egress_pieces,
    input logic [1:0][    31:0] tweak_queue_count
);

  localparam int Sources = 5;
  localparam int SlotWindow = ZeroizeDrain;
  localparam int NsIndexW = (NumNs > 1) ? $clog2(NumNs) : 1;
  localparam int CtxIndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int SlotIndexW = (NumSlots > 1) ? $clog2(NumSlots) : 1;

  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
  } sighting_t;

  // Slots seen in the last SlotWindow cycles. A unit that fails on its slot
  // reads no key in the sequencer, so the queue heads stand in for it there.
  sighting_t [Sources-1:0] seen_now;
  sighting_t [SlotWindow-1:0][Sources-1:0] seen_q;

  assign seen_now[0] = '{valid: seq_km_rd[DirEnc], slot: seq_km_slot[DirEnc]};
  assign seen_now[1] = '{valid: seq_km_rd[DirDec], slot: seq_km_slot[DirDec]};
  assign seen_now[2] = '{valid: twk_km_rd, slot: twk_km_slot};
  assign seen_now[3] = '{valid: twk_seq_tq_valid[DirEnc], slot: twk_seq_tq[DirEnc].slot};
  assign seen_now[4] = '{valid: twk_seq_tq_valid[DirDec], slot: twk_seq_tq[DirDec].slot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      seen_q <= {seen_q[SlotWindow-2:0], seen_now};
    end
  end

  function automatic logic slot_in_flight(input logic [SlotW-1:0] slot);
    slot_in_flight = 1'b0;
    for (int source = 0; source < Sources; source++) begin
      slot_in_flight |= seen_now[source].valid && (seen_now[source].slot == slot);
      for (int age = 0; age < SlotWindow; age++) begin
        slot_in_flight |= seen_q[age][source].valid && (seen_q[age][source].slot == slot);
      end
    end
  endfunction

  // Load, from its command to its result
  logic                load_run_q;
  logic [   SlotW-1:0] load_slot_q;
  logic                load_met_q;
  logic                load_met;
  logic [NumSlots-1:0] loaded_q;
  logic                load_index_ok;

  assign load_met = load_met_q || slot_in_flight(load_slot_q);
  assign load_index_ok = int'(load_slot_q) < NumSlots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_run_q  <= 1'b0;
      load_slot_q <= '0;
      load_met_q  <= 1'b0;
      loaded_q    <= '0;
    end else begin
      if (reg_km_load_start) begin
        load_run_q  <= 1'b1;
        load_slot_q <= reg_km_load_cmd.slot;
        load_met_q  <= slot_in_flight(reg_km_load_cmd.slot);
      end else if (km_reg_load_done) begin
        load_run_q <= 1'b0;
        load_met_q <= 1'b0;
      end else if (load_run_q) begin
        load_met_q <= load_met;
      end
      if (km_reg_load_done && km_reg_load_result == LoadOk && load_index_ok) begin
        loaded_q[load_slot_q[SlotIndexW-1:0]] <= 1'b1;
      end
    end
  end

  // Slot commands with data of the slot in flight
  logic load_ends_met;
  logic load_first;

  assign load_ends_met = km_reg_load_done && load_run_q && load_met;
  assign load_first = load_index_ok && !loaded_q[load_slot_q[SlotIndexW-1:0]];

  slot_load_ok_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    load_ends_met && km_reg_load_result == LoadOk && load_first);

  slot_load_integrity_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    load_ends_met && km_reg_load_result == LoadIntegrity);

  slot_load_same_keys_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    load_ends_met && km_reg_load_result == LoadSameKeys);

  slot_load_size_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    load_ends_met && km_reg_load_result == LoadSize);

  slot_zeroize_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) reg_km_zero_start && slot_in_flight(
      reg_km_zero_slot
  ));

  slot_reload_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    load_ends_met && km_reg_load_result == LoadOk && !load_first);

  // Accepted I/Os, until their context is freed
  logic [   NumCtx-1:0]          io_busy_q;
  logic [   NumCtx-1:0]          io_dir_q;
  logic [   NumCtx-1:0]          io_started_q;
  logic [   NumCtx-1:0]          io_disabled_q;
  logic [   NumCtx-1:0][NsW-1:0] io_ns_q;
  logic [   NumCtx-1:0]          io_freed;
  logic                          desc_take;
  logic [CtxIndexW-1:0]          desc_index;
  logic                          desc_ns_enabled;

  always_comb begin
    io_freed = '0;
    for (int dir = 0; dir < 2; dir++) begin
      if (eg_ctx_free_valid[dir] && int'(eg_ctx_free_ctx[dir]) < NumCtx) begin
        io_freed[eg_ctx_free_ctx[dir][CtxIndexW-1:0]] = 1'b1;
      end
    end
  end

  assign desc_index = desc.ctx[CtxIndexW-1:0];
  assign desc_take = desc_valid && desc_ready && int'(desc.ctx) < NumCtx && desc.bytes != '0 &&
      (!io_busy_q[desc_index] || io_freed[desc_index]);
  assign desc_ns_enabled = int'(desc.ns) < NumNs && scope_seq_enable[desc.ns[NsIndexW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_busy_q     <= '0;
      io_dir_q      <= '0;
      io_started_q  <= '0;
      io_disabled_q <= '0;
      io_ns_q       <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (io_freed[c]) begin
          io_busy_q[c] <= 1'b0;
        end
        for (int dir = 0; dir < 2; dir++) begin
          if (in_tvalid[dir] && in_tready[dir] && int'(in_tuser_ctx[dir]) == c &&
              io_busy_q[c] && io_dir_q[c] == 1'(dir)) begin
            io_started_q[c] <= 1'b1;
          end
        end
      end
      if (desc_take) begin
        io_busy_q[desc_index]     <= 1'b1;
        io_dir_q[desc_index]      <= desc.dir;
        io_started_q[desc_index]  <= 1'b0;
        io_disabled_q[desc_index] <= !desc_ns_enabled;
        io_ns_q[desc_index]       <= desc.ns;
      end
    end
  end

  // Namespace command, from its write to its result
  logic           ns_disable_q;
  logic [NsW-1:0] ns_cmd_q;
  logic           ns_live_enabled;
  logic           ns_live_disabled;
  logic           ns_done_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_disable_q <= 1'b0;
      ns_cmd_q     <= '0;
    end else if (reg_scope_commit || reg_scope_disable) begin
      ns_disable_q <= reg_scope_disable;
      ns_cmd_q     <= reg_scope_ns;
    end
  end

  always_comb begin
    ns_live_enabled  = 1'b0;
    ns_live_disabled = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (io_busy_q[c] && io_started_q[c] && io_ns_q[c] == ns_cmd_q) begin
        ns_live_enabled |= !io_disabled_q[c];
        ns_live_disabled |= io_disabled_q[c];
      end
    end
  end

  assign ns_done_ok = scope_reg_done && scope_reg_result == CommitOk;

  // Namespace commands with data of the namespace in flight
  ns_commit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    ns_done_ok && !ns_disable_q && ns_live_disabled);

  ns_recommit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    ns_done_ok && !ns_disable_q && ns_live_enabled);

  ns_disable_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
    ns_done_ok && ns_disable_q && ns_live_enabled);

  // Egress backpressure at its limits
  logic [1:0] stalled;
  logic [1:0] egress_full;
  logic [1:0] tweak_queue_full;

  for (genvar dir = 0; dir < 2; dir++) begin : g_limit
    assign stalled[dir] = out_tvalid[dir] && !out_tready[dir];
    assign egress_full[dir] = egress_pieces[dir] == 32'(EgressDepth);
    assign tweak_queue_full[dir] = tweak_queue_count[dir] == 32'(TweakQueueDepth);
  end

  stall_egress_full :
  cover property (@(posedge clk) disable iff (!rst_n) |(stalled & egress_full));

  stall_tweak_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) |(stalled & tweak_queue_full));

  stall_every_context_open :
  cover property (@(posedge clk) disable iff (!rst_n) (stalled != '0) && (&io_busy_q));

  // Reset with work inside each unit. These sample the last cycle before
  // reset, so they cannot be disabled by it.
  reset_ingress_holds :
  cover property (@(posedge clk) rst_n && (ingress_holds != '0) ##1 !rst_n);

  reset_planner_holds :
  cover property (@(posedge clk) rst_n && (planner_holds != '0) ##1 !rst_n);

  reset_cts_holds :
  cover property (@(posedge clk) rst_n && (cts_holds != '0) ##1 !rst_n);

  reset_egress_holds :
  cover property (@(posedge clk) rst_n && (egress_pieces != '0 || out_tvalid != '0) ##1 !rst_n);

  // Transfers in the first cycle after reset
  first_cycle_apb :
  cover property (@(posedge clk) !rst_n ##1 rst_n && psel);

  first_cycle_desc :
  cover property (@(posedge clk) !rst_n ##1 rst_n && desc_valid);

  first_cycle_beat :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (in_tvalid & in_tready) != '0);

endmodule

bind sj_top sj_cover_ctrl_chk #(
    .NumSlots(NumSlots),
    .NumCtx  (NumCtx),
    .NumNs   (NumNs)
) u_cover_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_tvalid(in_tvalid),
    .in_tready(in_tready),
    .in_tuser_ctx(in_tuser_ctx),
    .out_tvalid(out_tvalid),
    .out_tready(out_tready),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc(desc),
    .psel(psel),
    .reg_km_load_start(reg_km_load_start),
    .reg_km_load_cmd(reg_km_load_cmd),
    .km_reg_load_done(km_reg_load_done),
    .km_reg_load_result(km_reg_load_result),
    .reg_km_zero_start(reg_km_zero_start),
    .reg_km_zero_slot(reg_km_zero_slot),
    .seq_km_rd(seq_km_rd),
    .seq_km_slot(seq_km_slot),
    .twk_km_rd(twk_km_rd),
    .twk_km_slot(twk_km_slot),
    .twk_seq_tq_valid(twk_seq_tq_valid),
    .twk_seq_tq(twk_seq_tq),
    .reg_scope_commit(reg_scope_commit),
    .reg_scope_disable(reg_scope_disable),
    .reg_scope_ns(reg_scope_ns),
    .scope_reg_done(scope_reg_done),
    .scope_reg_result(scope_reg_result),
    .scope_seq_enable(scope_seq_enable),
    .eg_ctx_free_valid(eg_ctx_free_valid),
    .eg_ctx_free_ctx(eg_ctx_free_ctx),
    .ingress_holds({
      g_dir[1].u_ingress.u_cbuf.occupancy_q != '0 || ing_seq_valid[1],
      g_dir[0].u_ingress.u_cbuf.occupancy_q != '0 || ing_seq_valid[0]
    }),
    .planner_holds({
      u_ctx.g_planner[1].u_planner.read_valid_q || u_ctx.g_planner[1].u_planner.hold_valid_q
          || u_ctx.g_planner[1].u_planner.cut_valid_q || ctx_ing_seg_offer[1],
      u_ctx.g_planner[0].u_planner.read_valid_q || u_ctx.g_planner[0].u_planner.hold_valid_q
          || u_ctx.g_planner[0].u_planner.cut_valid_q || ctx_ing_seg_offer[0]
    }),
    .cts_holds({
      g_dir[1].u_cts.held_q != '0 || g_dir[1].u_cts.offer_valid_q,
      g_dir[0].u_cts.held_q != '0 || g_dir[0].u_cts.offer_valid_q
    }),
    .egress_pieces({
      32'(g_dir[1].u_egress.u_buf.ram_count_q) + 32'(g_dir[1].u_egress.u_buf.read_count_q)
          + 32'(g_dir[1].u_egress.u_buf.win_count_q),
      32'(g_dir[0].u_egress.u_buf.ram_count_q) + 32'(g_dir[0].u_egress.u_buf.read_count_q)
          + 32'(g_dir[0].u_egress.u_buf.win_count_q)
    }),
    .tweak_queue_count({32'(u_tweak_gen.tq_count[1]), 32'(u_tweak_gen.tq_count[0])})
);
