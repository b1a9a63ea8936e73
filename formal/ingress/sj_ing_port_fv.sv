// Formal harness for the ingress port and chunk buffer at one lane, wired as
// in sj_ingress, with the repacker's pops and the tweak generator's bubble
// requests left free: every accepted beat, and
// every zero beat filled in after an early tlast, reaches the window once and
// in order with its failed and chunk-end bits, and every chunk's header
// reaches the planner once and in order with its own context
module sj_ing_port_fv
  import sj_pkg::*;
#(
    localparam int Lanes     = 1,
    localparam int BeatW     = Lanes * BlockW,
    localparam int BeatBytes = BeatW / 8,
    localparam int BeatShift = $clog2(BeatBytes),
    localparam int BeatsW    = ChunkBytesW - BeatShift + 1,
    localparam int HeldW     = 9,
    localparam int HdrHeldW  = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_tvalid,
    input logic [      BeatW-1:0] s_tdata,
    input logic                   s_tlast,
    input logic [       CtxW-1:0] s_tuser_ctx,
    input logic [ChunkBytesW-1:0] s_tuser_bytes,
    input logic                   ctx_ing_hdr_ready,
    input logic [            1:0] rpk_cbuf_pop,
    input logic                   twk_ing_bubble,
    input logic                   pick,
    input logic                   pick_fill,
    input logic [     BeatsW-1:0] pick_offset,
    input logic [      BeatW-1:0] pick_value,
    input logic                   pick_chunk
);

  logic                              s_tready;
  logic                              ing_ctx_hdr_valid;
  chunk_hdr_t                        ing_ctx_hdr;
  logic                              ing_reg_err_valid;
  err_rpt_t                          ing_reg_err;
  logic                              cbuf_port_space;
  logic                              port_cbuf_reserve;
  logic                              port_cbuf_valid;
  logic       [BeatW-1:0]            port_cbuf_data;
  logic                              port_cbuf_failed;
  logic                              port_cbuf_last;
  logic       [      1:0]            cbuf_rpk_count;
  logic       [      1:0][BeatW-1:0] cbuf_rpk_data;
  logic       [      1:0]            cbuf_rpk_failed;
  logic       [      1:0]            cbuf_rpk_last;
  logic                              start_q = 1'b1;

  // Reset in the first cycle, and the repacker pops only what the window holds
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
    assume (rpk_cbuf_pop <= cbuf_rpk_count && rpk_cbuf_pop != 2'd3);
  end

  sj_ing_port #(
      .Lanes    (Lanes),
      .TweakSlot(1'b1)
  ) u_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tvalid         (s_tvalid),
      .s_tready         (s_tready),
      .s_tdata          (s_tdata),
      .s_tlast          (s_tlast),
      .s_tuser_ctx      (s_tuser_ctx),
      .s_tuser_bytes    (s_tuser_bytes),
      .twk_ing_bubble   (twk_ing_bubble),
      .cbuf_port_space  (cbuf_port_space),
      .port_cbuf_reserve(port_cbuf_reserve),
      .port_cbuf_valid  (port_cbuf_valid),
      .port_cbuf_data   (port_cbuf_data),
      .port_cbuf_failed (port_cbuf_failed),
      .port_cbuf_last   (port_cbuf_last),
      .ing_ctx_hdr_valid(ing_ctx_hdr_valid),
      .ctx_ing_hdr_ready(ctx_ing_hdr_ready),
      .ing_ctx_hdr      (ing_ctx_hdr),
      .ing_reg_err_valid(ing_reg_err_valid),
      .ing_reg_err      (ing_reg_err)
  );

  sj_ing_cbuf #(
      .Lanes(Lanes)
  ) u_cbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_cbuf_reserve(port_cbuf_reserve),
      .cbuf_port_space  (cbuf_port_space),
      .port_cbuf_valid  (port_cbuf_valid),
      .port_cbuf_data   (port_cbuf_data),
      .port_cbuf_failed (port_cbuf_failed),
      .port_cbuf_last   (port_cbuf_last),
      .cbuf_rpk_count   (cbuf_rpk_count),
      .cbuf_rpk_data    (cbuf_rpk_data),
      .cbuf_rpk_failed  (cbuf_rpk_failed),
      .cbuf_rpk_last    (cbuf_rpk_last),
      .rpk_cbuf_pop     (rpk_cbuf_pop)
  );

  // Chunks as the interface specification frames them
  logic                   accept;
  logic                   in_chunk_q;
  logic [     BeatsW-1:0] beats_left_q;
  logic [       CtxW-1:0] chunk_ctx_q;
  logic [ChunkBytesW-1:0] chunk_bytes_q;
  logic                   first;
  logic                   bad;
  logic [     BeatsW-1:0] chunk_beats;
  logic [     BeatsW-1:0] beats_left;
  logic                   last_by_count;
  logic                   early_last;
  logic                   beat_failed;
  logic [     BeatsW-1:0] fills;

  assign accept = s_tvalid && s_tready;
  assign first = !in_chunk_q;
  assign bad = (s_tuser_bytes == '0) || (s_tuser_bytes > ChunkBytesW'(MaxChunkBytes));
  assign chunk_beats = bad ? BeatsW'(1) : BeatsW'((32'(s_tuser_bytes) + BeatBytes - 1) / BeatBytes);
  assign beats_left = first ? chunk_beats : beats_left_q;
  assign last_by_count = (beats_left == BeatsW'(1));
  assign early_last = s_tlast && !last_by_count;
  assign fills = beats_left - 1'b1;
  assign beat_failed = (first && bad) || early_last || (!s_tlast && last_by_count && !(first && bad))
      || (!first && (s_tuser_ctx != chunk_ctx_q || s_tuser_bytes != chunk_bytes_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chunk_q    <= 1'b0;
      beats_left_q  <= '0;
      chunk_ctx_q   <= '0;
      chunk_bytes_q <= '0;
    end else if (accept) begin
      in_chunk_q   <= !(last_by_count || early_last);
      beats_left_q <= beats_left - 1'b1;
      if (first) begin
        chunk_ctx_q   <= s_tuser_ctx;
        chunk_bytes_q <= s_tuser_bytes;
      end
    end
  end

  // Beats given a place in the stream and not yet popped, the fill beats
  // among them not yet put in, and the tracked beat's place from the head
  logic [HeldW-1:0] held_q;
  logic [HeldW-1:0] waiting_q;
  logic [HeldW-1:0] entered;
  logic [HeldW-1:0] placed_count;

  assign placed_count = accept ? HeldW'(1) + (early_last ? HeldW'(fills) : '0) : '0;
  assign entered = held_q - waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      waiting_q <= '0;
    end else begin
      held_q    <= held_q + placed_count - HeldW'(rpk_cbuf_pop);
      waiting_q <= waiting_q + placed_count - HeldW'(port_cbuf_reserve);
    end
  end

  // Tracked beat, an accepted one or one of the fill beats after it
  logic             pick_now;
  logic             pick_fill_now;
  logic             tracking_q;
  logic [HeldW-1:0] track_ahead_q;
  logic [BeatW-1:0] track_data_q;
  logic             track_failed_q;
  logic             track_last_q;
  logic             track_pop;

  assign pick_now = pick && accept && !tracking_q;
  assign pick_fill_now = pick_now && pick_fill && early_last && (pick_offset < fills);
  assign track_pop = tracking_q && (track_ahead_q < HeldW'(rpk_cbuf_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      track_ahead_q <= '0;
    end else if (pick_now) begin
      tracking_q <= 1'b1;
      track_ahead_q <= held_q - HeldW'(rpk_cbuf_pop) + (pick_fill_now ? HeldW'(1) + HeldW'(pick_offset) : '0);
    end else if (track_pop) begin
      tracking_q <= 1'b0;
    end else begin
      track_ahead_q <= track_ahead_q - HeldW'(rpk_cbuf_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pick_now) begin
      if (pick_fill_now) begin
        track_data_q   <= '0;
        track_failed_q <= 1'b1;
        track_last_q   <= (pick_offset == fills - 1'b1);
      end else begin
        track_data_q   <= s_tdata;
        track_failed_q <= beat_failed;
        track_last_q   <= last_by_count;
      end
    end
  end

  // The port and buffer never look at beat data, so one nonzero beat among
  // zero beats stands for any data
  always_comb begin
    if (rst_n) begin
      assume (pick_value != '0);
      assume (s_tdata == ((pick_now && !pick_fill_now) ? pick_value : '0));
    end
  end

  // Chunk headers
  logic                      hdr_out;
  logic       [HdrHeldW-1:0] hdr_held_count_q;
  logic                      hdr_pick_now;
  logic                      hdr_tracking_q;
  logic       [HdrHeldW-1:0] hdr_ahead_q;
  chunk_hdr_t                hdr_expect_q;
  logic                      hdr_stalled_q;
  chunk_hdr_t                hdr_stalled_value_q;
  logic                      hdr_track_out;

  assign hdr_out = ing_ctx_hdr_valid && ctx_ing_hdr_ready;
  assign hdr_pick_now = pick_chunk && accept && first && !hdr_tracking_q;
  assign hdr_track_out = hdr_tracking_q && hdr_out && (hdr_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_held_count_q <= '0;
      hdr_tracking_q   <= 1'b0;
      hdr_ahead_q      <= '0;
      hdr_stalled_q    <= 1'b0;
    end else begin
      hdr_held_count_q <= hdr_held_count_q + HdrHeldW'(accept && first) - HdrHeldW'(hdr_out);
      if (hdr_pick_now) begin
        hdr_tracking_q <= 1'b1;
        hdr_ahead_q    <= hdr_held_count_q - HdrHeldW'(hdr_out);
      end else if (hdr_track_out) begin
        hdr_tracking_q <= 1'b0;
      end else begin
        hdr_ahead_q <= hdr_ahead_q - HdrHeldW'(hdr_out);
      end
      hdr_stalled_q <= ing_ctx_hdr_valid && !ctx_ing_hdr_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_pick_now) begin
      hdr_expect_q.ctx   <= s_tuser_ctx;
      hdr_expect_q.bytes <= bad ? ChunkBytesW'(BeatBytes) : s_tuser_bytes;
      hdr_expect_q.bad   <= bad;
    end
    hdr_stalled_value_q <= ing_ctx_hdr;
  end

  always_comb begin
    if (rst_n) begin
      // Beats to the repacker
      beat_in_place : assert (!track_pop || cbuf_rpk_data[track_ahead_q[0]] == track_data_q);
      beat_failed_bit : assert (!track_pop || cbuf_rpk_failed[track_ahead_q[0]] == track_failed_q);
      beat_last_bit : assert (!track_pop || cbuf_rpk_last[track_ahead_q[0]] == track_last_q);
      beat_not_lost : assert (!tracking_q || track_ahead_q < held_q);
      pop_after_entry : assert (HeldW'(rpk_cbuf_pop) <= entered);
      fill_before_next_beat : assert (!s_tready || waiting_q == '0);
      nothing_enters_in_bubble : assert (!u_port.bubble_q || !port_cbuf_reserve);
      fill_only_when_owed : assert (accept || !port_cbuf_reserve || waiting_q != '0);

      // Headers to the planner
      header_in_place : assert (!hdr_track_out || ing_ctx_hdr == hdr_expect_q);
      header_not_lost : assert (!hdr_tracking_q || hdr_ahead_q < hdr_held_count_q);
      header_after_beat : assert (!hdr_out || hdr_held_count_q != '0);
      header_held_while_stalled :
      assert (!hdr_stalled_q || (ing_ctx_hdr_valid && ing_ctx_hdr == hdr_stalled_value_q));
    end
  end

  // Induction helpers: where every part of the port and buffer stands
  // against the stream, and where the tracked beat and header are stored
  localparam int WordW = BeatW + 2;
  localparam int RamW = $clog2(ChunkBufBeats);

  logic [WordW-1:0] track_word;
  logic [HeldW-1:0] ram_ahead;
  logic [ RamW-1:0] ram_slot;
  logic             track_stored;
  logic [      1:0] hdr_slot;
  logic             hdr_stored;

  assign track_word = {track_last_q, track_failed_q, track_data_q};
  assign ram_ahead  = track_ahead_q - HeldW'(u_cbuf.window_count_q) - HeldW'(u_cbuf.read_pending_q);
  assign ram_slot   = u_cbuf.rd_ptr_q + RamW'(ram_ahead);
  assign hdr_slot   = u_port.u_hdr_queue.rd_ptr_q + 2'(hdr_ahead_q);

  always_comb begin
    if (track_ahead_q < HeldW'(u_cbuf.window_count_q)) begin
      track_stored = u_cbuf.window_q[track_ahead_q[1:0]] == track_word;
    end else if (track_ahead_q == HeldW'(u_cbuf.window_count_q) && u_cbuf.read_pending_q) begin
      track_stored = u_cbuf.u_ram.rd_data == track_word;
    end else if (ram_ahead < HeldW'(u_cbuf.ram_count_q)) begin
      track_stored = u_cbuf.u_ram.mem_q[ram_slot] == track_word;
    end else if (track_ahead_q < entered) begin
      track_stored = port_cbuf_valid && (track_ahead_q == entered - 1'b1)
          && {port_cbuf_last, port_cbuf_failed, port_cbuf_data} == track_word;
    end else begin
      track_stored = track_word == {track_ahead_q == held_q - 1'b1, 1'b1, BeatW'(0)};
    end

    if (hdr_ahead_q < HdrHeldW'(u_port.hdrq_count)) begin
      hdr_stored = u_port.u_hdr_queue.mem_q[hdr_slot] == hdr_expect_q;
    end else begin
      hdr_stored = u_port.hdr_valid_q && u_port.hdr_q == hdr_expect_q
          && hdr_ahead_q == HdrHeldW'(u_port.hdrq_count);
    end
  end

  always_comb begin
    if (rst_n) begin
      buffer_counts :
      assert (32'(u_cbuf.occupancy_q) == 32'(entered)
          && 32'(u_cbuf.occupancy_q) == 32'(port_cbuf_valid) + 32'(u_cbuf.ram_count_q)
             + 32'(u_cbuf.read_pending_q) + 32'(u_cbuf.window_count_q));
      buffer_pointers :
      assert (u_cbuf.ram_count_q <= 7'(ChunkBufBeats)
          && RamW'(u_cbuf.wr_ptr_q - u_cbuf.rd_ptr_q) == RamW'(u_cbuf.ram_count_q));
      window_room : assert (32'(u_cbuf.window_count_q) + 32'(u_cbuf.read_pending_q) <= 3);
      chunk_beats_left :
      assert (!in_chunk_q || (beats_left_q != '0 && 32'(beats_left_q) < MaxChunkBytes / BeatBytes));
      port_chunk :
      assert (u_port.in_chunk_q == in_chunk_q
          && (!in_chunk_q || (u_port.beats_left_q == beats_left_q
              && u_port.chunk_ctx_q == chunk_ctx_q && u_port.chunk_bytes_q == chunk_bytes_q)));
      port_filling :
      assert (u_port.filling_q == (waiting_q != '0)
          && (!u_port.filling_q || (!in_chunk_q && 32'(u_port.beats_left_q) == 32'(waiting_q))));
      headers_held :
      assert (32'(hdr_held_count_q) <= HeaderQueueDepth
          && 32'(hdr_held_count_q) == 32'(u_port.hdrq_count) + 32'(u_port.hdr_valid_q)
          && 2'(u_port.u_hdr_queue.rd_ptr_q + 2'(u_port.hdrq_count)) == u_port.u_hdr_queue.wr_ptr_q);
      tracked_stored : assert (!tracking_q || track_stored);
      header_stored : assert (!hdr_tracking_q || hdr_stored);
    end
  end

  // Contracts of the header port and the window, asserted
  logic [$clog2(HeaderQueueDepth+1)-1:0] hdr_pending;

  sj_hdr_contract #(
      .Assume(1'b0),
      .Lanes (Lanes)
  ) u_hdr_contract (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tvalid         (s_tvalid),
      .s_tready         (s_tready),
      .s_tlast          (s_tlast),
      .s_tuser_ctx      (s_tuser_ctx),
      .s_tuser_bytes    (s_tuser_bytes),
      .ing_ctx_hdr_valid(ing_ctx_hdr_valid),
      .ctx_ing_hdr_ready(ctx_ing_hdr_ready),
      .ing_ctx_hdr      (ing_ctx_hdr),
      .hdr_pending      (hdr_pending)
  );

  sj_window_contract #(
      .Assume(1'b0),
      .Lanes (Lanes)
  ) u_window_contract (
      .clk            (clk),
      .rst_n          (rst_n),
      .cbuf_rpk_count (cbuf_rpk_count),
      .cbuf_rpk_data  (cbuf_rpk_data),
      .cbuf_rpk_failed(cbuf_rpk_failed),
      .cbuf_rpk_last  (cbuf_rpk_last),
      .rpk_cbuf_pop   (rpk_cbuf_pop)
  );

  // Induction helpers for the contracts: the owed headers are the ones in the
  // header queue and register, and the window shadow is the window itself
  logic owed_stored;
  logic window_stored;

  always_comb begin
    owed_stored = 32'(hdr_pending) == 32'(hdr_held_count_q)
        && u_hdr_contract.in_chunk_q == in_chunk_q
        && (!in_chunk_q || u_hdr_contract.beats_left_q == beats_left_q)
        && 2'(u_hdr_contract.owed_wr_q - u_hdr_contract.owed_rd_q) == 2'(hdr_pending);
    for (int i = 0; i < HeaderQueueDepth; i++) begin
      if (32'(i) < 32'(u_port.hdrq_count)) begin
        if (u_hdr_contract.owed_q[2'(u_hdr_contract.owed_rd_q+2'(i))]
            != u_port.u_hdr_queue.mem_q[2'(u_port.u_hdr_queue.rd_ptr_q+2'(i))]) begin
          owed_stored = 1'b0;
        end
      end else if (32'(i) < 32'(hdr_pending)) begin
        if (u_hdr_contract.owed_q[2'(u_hdr_contract.owed_rd_q+2'(i))] != u_port.hdr_q) begin
          owed_stored = 1'b0;
        end
      end
    end

    for (int i = 0; i < HeaderQueueDepth; i++) begin
      if (u_hdr_contract.owed_q[i].bytes == '0
          || u_hdr_contract.owed_q[i].bytes > ChunkBytesW'(MaxChunkBytes)
          || (u_hdr_contract.owed_q[i].bad && u_hdr_contract.owed_q[i].bytes != ChunkBytesW'(BeatBytes))) begin
        if (2'(2'(i) - u_hdr_contract.owed_rd_q) < 2'(hdr_pending) || hdr_pending == 3'd4) begin
          owed_stored = 1'b0;
        end
      end
    end

    window_stored = u_window_contract.kept_q <= u_cbuf.window_count_q;
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < u_window_contract.kept_q && 32'(i) + 32'(u_window_contract.pop_q) < 2) begin
        if (u_window_contract.shown_q[32'(i)+32'(u_window_contract.pop_q)]
            != {u_cbuf.window_q[i].data, u_cbuf.window_q[i].failed, u_cbuf.window_q[i].last}) begin
          window_stored = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      owed_headers_stored : assert (owed_stored);
      window_shadow_stored : assert (window_stored);
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      fill_beat_popped : cover (track_pop && track_failed_q && track_data_q == '0 && track_last_q);
      beat_through_ram : cover (track_pop && track_data_q != '0 && u_cbuf.read_pending_q);
      port_closed_by_headers : cover (!s_tready && !in_chunk_q && u_port.hdrq_count == 3'd4);
      fill_held_by_bubble : cover (u_port.bubble_q && u_port.filling_q && cbuf_port_space);
      header_popped : cover (hdr_track_out && hdr_held_count_q > HdrHeldW'(2));
    end
  end

endmodule
