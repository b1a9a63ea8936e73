// Checks for sj_repack: byte accounting per chunk and the planner's contract
module sj_repack_chk
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    localparam int BeatW = Lanes * BlockW,
    localparam int BeatBytes = BeatW / 8,
    localparam int ShiftW = $clog2(BeatBytes),
    localparam int LenW = ShiftW + 1,
    localparam int LeftW = ChunkBytesW + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ctx_ing_seg_valid,
    input seg_t                                ctx_ing_seg,
    input logic                                ing_ctx_seg_ready,
    input logic                                seg_in_valid,
    input logic                                next_valid_q,
    input logic                                p_valid_q,
    input seg_t                                seg_in,
    input logic                                seg_take,
    input logic                                fire,
    input logic                                final_group,
    input logic                                chunk_end,
    input logic                                first_group_q,
    input logic                                emits,
    input logic                                carry_piece,
    input logic   [Lanes-1:0]                  lane_emit,
    input logic   [Lanes-1:0]                  lane_part,
    input logic   [Lanes-1:0][PieceBytesW-1:0] lane_len,
    input logic   [      1:0]                  need,
    input logic   [      1:0]                  cbuf_rpk_count,
    input logic                                ing_seq_valid,
    input logic                                seq_ing_ready,
    input group_t                              ing_seq_group,
    input logic   [Lanes-1:0]                  ing_seq_lane_valid,
    input piece_t [Lanes-1:0]                  ing_seq_piece
);

  logic seg_load;
  logic [LeftW-1:0] in_total;
  logic [LeftW-1:0] port_total;
  logic [LeftW-1:0] group_out;
  logic [LeftW-1:0] seg_total_q;
  logic [LeftW+3:0] chunk_in_q;
  logic [LeftW+3:0] chunk_out_q;
  logic unit_begin_q;

  assign seg_load = seg_take && seg_in_valid;
  assign in_total = LeftW'(seg_in.seg_bytes) + (seg_in.chunk_first ? LeftW'(seg_in.open_bytes) : '0);
  assign port_total = LeftW'(ctx_ing_seg.seg_bytes)
      + (ctx_ing_seg.chunk_first ? LeftW'(ctx_ing_seg.open_bytes) : '0);

  always_comb begin
    group_out = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (lane_emit[i] || (lane_part[i] && carry_piece)) begin
        group_out = group_out + LeftW'(lane_len[i]);
      end
    end
  end

  // Stream bytes in and out of each chunk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_total_q  <= '0;
      chunk_in_q   <= '0;
      chunk_out_q  <= '0;
      unit_begin_q <= 1'b0;
    end else begin
      if (fire) begin
        if (chunk_end) begin
          chunk_in_q  <= '0;
          chunk_out_q <= '0;
        end else begin
          chunk_in_q  <= chunk_in_q + (final_group ? (LeftW + 4)'(seg_total_q) : '0);
          chunk_out_q <= chunk_out_q + (LeftW + 4)'(group_out);
        end
      end
      if (seg_load) begin
        seg_total_q  <= in_total;
        unit_begin_q <= seg_in.unit_begin || seg_in.tq_pop;
      end
    end
  end

  chunk_bytes_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && chunk_end |->
      chunk_in_q + (LeftW + 4)'(seg_total_q) == chunk_out_q + (LeftW + 4)'(group_out));

  fire_has_its_beats :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> cbuf_rpk_count >= need);

  unit_start_emits :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && first_group_q && unit_begin_q |-> emits);

  // Planner contract at the input
  open_bytes_only_at_chunk_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_ing_seg_valid && !ctx_ing_seg.chunk_first |-> ctx_ing_seg.open_bytes == '0);

  inner_segment_ends_on_a_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_ing_seg_valid && !ctx_ing_seg.chunk_last && !ctx_ing_seg.flush |-> port_total[3:0] == '0);

  // A segment waits in the next register only behind a busy one
  next_only_behind_busy :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> p_valid_q);

  segment_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_ing_seg_valid && !ing_ctx_seg_ready |=> ctx_ing_seg_valid && $stable(
      ctx_ing_seg
  ));

  // Output
  group_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_seq_valid && !seq_ing_ready |=> ing_seq_valid && $stable(
      ing_seq_group
  ) && $stable(
      ing_seq_lane_valid
  ) && $stable(
      ing_seq_piece
  ));

  // Stealing flags on pieces
  logic out_seen_q;
  logic [(1 << CtxW)-1:0] held_q;
  logic group_fire;
  logic [Lanes-1:0] lane_out;

  assign group_fire = ing_seq_valid && seq_ing_ready;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_out[i] = ing_seq_lane_valid[i] && ing_seq_piece[i].out_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seen_q <= 1'b0;
      held_q     <= '0;
    end else if (group_fire) begin
      out_seen_q <= !ing_seq_group.chunk_last && (out_seen_q || lane_out != '0);
      for (int i = 0; i < Lanes; i++) begin
        if (ing_seq_lane_valid[i] && ing_seq_piece[i].tail) begin
          held_q[ing_seq_group.ctx] <= 1'b0;
        end else if (ing_seq_lane_valid[i] && ing_seq_piece[i].hold) begin
          held_q[ing_seq_group.ctx] <= 1'b1;
        end
      end
    end
  end

  out_last_once_per_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_fire |-> !(out_seen_q && lane_out != '0) && $onehot0(lane_out));

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    hold_on_full_piece :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_fire && ing_seq_lane_valid[i] && ing_seq_piece[i].hold |->
        ing_seq_piece[i].bytes == PieceBytesW'(16) && !ing_seq_piece[i].tail);

    tail_on_short_piece :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_fire && ing_seq_lane_valid[i] && ing_seq_piece[i].tail |->
        ing_seq_piece[i].bytes != '0 && ing_seq_piece[i].bytes < PieceBytesW'(16));
  end

  tail_before_next_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_fire && held_q[ing_seq_group.ctx] && !ing_seq_group.idle |-> !ing_seq_group.unit_begin);

  lanes_fill_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_seq_valid |-> ing_seq_lane_valid[0]
      && ((ing_seq_lane_valid + 1'b1) & ing_seq_lane_valid) == '0);

endmodule

bind sj_repack sj_repack_chk #(.Lanes(Lanes)) u_repack_chk (.*);
