// Repacker: turns plan segments and chunk beats into groups of up to Lanes
// pieces. We hold one segment and walk it one group of Lanes*16 stream bytes
// per cycle, where the stream is the carry record's open bytes followed by
// the chunk. Each group is one funnel shift of the two oldest buffer beats by
// a byte offset that changes only between segments, with the carry bytes laid
// over the front of a chunk's first group. A partial last piece becomes a
// short piece on flush and is written back to the carry record otherwise. The
// stealing flags of a segment land on its last full piece (hold), its short
// piece (tail) and the piece that ends the chunk's egress (out_last).
module sj_repack
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    parameter int NumCtx = 64,
    localparam int BeatW = Lanes * BlockW,
    localparam int BeatBytes = BeatW / 8,
    localparam int ShiftW = $clog2(BeatBytes),
    localparam int LenW = ShiftW + 1,
    localparam int LeftW = ChunkBytesW + 1,
    localparam int GroupW = $bits(group_t) + Lanes + Lanes * $bits(piece_t)
) (
    input logic clk,
    input logic rst_n,

    input  logic ctx_ing_seg_valid,
    output logic ing_ctx_seg_ready,
    input  seg_t ctx_ing_seg,

    input  logic [1:0]            cbuf_rpk_count,
    input  logic [1:0][BeatW-1:0] cbuf_rpk_data,
    input  logic [1:0]            cbuf_rpk_failed,
    output logic [1:0]            rpk_cbuf_pop,

    output logic               ing_seq_valid,
    input  logic               seq_ing_ready,
    output group_t             ing_seq_group,
    output logic   [Lanes-1:0] ing_seq_lane_valid,
    output piece_t [Lanes-1:0] ing_seq_piece
);

  localparam logic [LeftW-1:0] BeatLeft = LeftW'(BeatBytes);
  localparam logic [LenW:0] BeatSpan = (LenW + 1)'(BeatBytes);
  localparam int CarryFailBit = BlockW - 1;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic             chunk_first;
    logic             chunk_last;
    logic             flush;
    logic             hold;
    logic             tail;
    logic             out_last;
    logic             last_piece;
    logic             unit_begin;
    logic             tq_pop;
    logic [UnitW-1:0] unit;
    logic             fail;
    logic             idle;
  } flags_t;

  typedef struct packed {
    group_t             group;
    logic [Lanes-1:0]   lane_valid;
    piece_t [Lanes-1:0] piece;
  } out_t;

  // Segment in progress
  logic p_valid_q;
  flags_t seg_q;
  logic [LeftW-1:0] left_q;
  logic [ShiftW-1:0] shift_q;
  logic carry_front_q;
  logic [OpenBytesW-1:0] open_q;
  logic first_group_q;
  logic no_record_q;

  // Group of this cycle
  logic final_group;
  logic [LenW-1:0] len;
  logic [LenW:0] span;
  logic [1:0] need;
  logic [1:0] pops;
  logic chunk_end;
  logic last_emit;
  logic [Lanes-1:0][PieceBytesW-1:0] lane_len;
  logic [Lanes-1:0] lane_full;
  logic [Lanes-1:0] lane_part;
  logic [Lanes-1:0] lane_emit;
  logic [Lanes-1:0] lane_fail;
  logic [Lanes-1:0] lane_last_full;
  logic [Lanes-1:0] lane_prev_full;
  logic [Lanes-1:0] lane_short;
  logic [Lanes-1:0] lane_ends;
  logic [Lanes-1:0] lane_out_last;
  logic emits;
  logic carry_piece;
  logic fire;
  logic seg_take;
  logic next_valid_q;
  seg_t next_q;
  logic seg_in_valid;
  seg_t seg_in;

  // Data of this cycle
  logic [BeatW-1:0] beat_lo;
  logic [BeatW-1:0] beat_hi;
  logic fail_lo;
  logic fail_hi;
  logic [BeatW-1:0] shifted;
  logic [BeatW-1:0] stream;
  logic [BlockW-1:0] carry_rd;
  logic [BlockW-1:0] carry_open;
  logic [BeatW-1:0] carry_beat;
  logic [BlockW-1:0] carry_wr;

  logic carry_rd_en;
  logic carry_wr_valid;
  logic carry_wr_ready;

  out_t out_in;
  out_t out_q;
  logic out_in_ready;

  // Group size and beat use
  assign final_group = left_q <= BeatLeft;
  assign len = final_group ? left_q[LenW-1:0] : LenW'(BeatBytes);
  assign span = (LenW + 1)'(shift_q) + (LenW + 1)'(len);
  assign chunk_end = seg_q.chunk_last && final_group;

  always_comb begin
    if (span > BeatSpan) begin
      need = 2'd2;
    end else if (span != '0) begin
      need = 2'd1;
    end else begin
      need = 2'd0;
    end
    if (carry_front_q) begin
      need = need - 1'b1;
    end

    if (chunk_end) begin
      pops = need;
    end else begin
      pops = (span >= BeatSpan) ? 2'd1 : 2'd0;
      if (carry_front_q) begin
        pops = pops - 1'b1;
      end
    end
  end

  // Pieces of the group
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_full[i] = len >= LenW'(16 * (i + 1));
      lane_part[i] = len > LenW'(16 * i) && !lane_full[i];
      if (lane_full[i]) begin
        lane_len[i] = PieceBytesW'(16);
      end else if (lane_part[i]) begin
        lane_len[i] = PieceBytesW'(len - LenW'(16 * i));
      end else begin
        lane_len[i] = '0;
      end
      lane_emit[i] = lane_full[i] || (lane_part[i] && seg_q.flush);
    end
  end

  // Where each piece sits in its segment, from the bytes left before it
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_last_full[i] = lane_full[i] && left_q < LeftW'(16 * (i + 2));
      lane_prev_full[i] = lane_full[i] && left_q >= LeftW'(16 * (i + 2)) &&
                          left_q < LeftW'(16 * (i + 3));
      lane_short[i] = lane_part[i] && seg_q.flush;
      lane_ends[i] = lane_short[i] ||
          (lane_last_full[i] && (!seg_q.flush || left_q == LeftW'(16 * (i + 1))));
      if (seg_q.tail) begin
        lane_out_last[i] = seg_q.out_last && lane_short[i];
      end else if (seg_q.hold) begin
        lane_out_last[i] = seg_q.out_last && lane_prev_full[i];
      end else begin
        lane_out_last[i] = seg_q.out_last && lane_ends[i];
      end
    end
  end

  assign emits = |lane_emit;
  assign carry_piece = |lane_part && !seg_q.flush && seg_q.chunk_last;

  // The next group holds only carry bytes, so this one carries chunk_last
  assign last_emit = final_group
      || (!seg_q.flush && left_q > BeatLeft && left_q < BeatLeft + LeftW'(16));

  // Handshakes
  assign fire = p_valid_q && cbuf_rpk_count >= need && (!emits || out_in_ready)
      && (!carry_piece || carry_wr_ready);
  assign seg_take = rst_n && (!p_valid_q || (fire && final_group));

  // The port takes a segment whenever the next-segment register is empty, so
  // its ready comes from a flop. A segment that arrives while the current one
  // is busy waits there, and one that arrives when the current one ends goes
  // straight into the segment state.
  assign ing_ctx_seg_ready = rst_n && !next_valid_q;
  assign seg_in_valid = next_valid_q || ctx_ing_seg_valid;
  assign seg_in = next_valid_q ? next_q : ctx_ing_seg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else begin
      next_valid_q <= seg_in_valid && !seg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!next_valid_q && ctx_ing_seg_valid && !seg_take) begin
      next_q <= ctx_ing_seg;
    end
  end

  assign rpk_cbuf_pop = fire ? pops : 2'd0;

  // Segment state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q     <= 1'b0;
      seg_q         <= '0;
      left_q        <= '0;
      shift_q       <= '0;
      carry_front_q <= 1'b0;
      open_q        <= '0;
      first_group_q <= 1'b0;
      no_record_q   <= 1'b0;
    end else begin
      if (seg_take) begin
        p_valid_q <= seg_in_valid;
      end
      if (seg_take && seg_in_valid) begin
        seg_q.ctx         <= seg_in.ctx;
        seg_q.chunk_first <= seg_in.chunk_first;
        seg_q.chunk_last  <= seg_in.chunk_last;
        seg_q.flush       <= seg_in.flush;
        seg_q.hold        <= seg_in.hold;
        seg_q.tail        <= seg_in.tail;
        seg_q.out_last    <= seg_in.out_last;
        seg_q.last_piece  <= seg_in.last_piece;
        seg_q.unit_begin  <= seg_in.unit_begin;
        seg_q.tq_pop      <= seg_in.tq_pop;
        seg_q.unit        <= seg_in.unit;
        seg_q.fail        <= seg_in.fail;
        seg_q.idle        <= seg_in.idle;
        first_group_q     <= 1'b1;
        no_record_q       <= seg_in.idle || 32'(seg_in.ctx) >= NumCtx;
        if (seg_in.chunk_first) begin
          left_q    <= LeftW'(seg_in.open_bytes) + LeftW'(seg_in.seg_bytes);
          shift_q   <= ShiftW'(BeatBytes - 32'(seg_in.open_bytes));
          carry_front_q <= seg_in.open_bytes != '0;
          open_q    <= seg_in.open_bytes;
        end else begin
          left_q    <= LeftW'(seg_in.seg_bytes);
          shift_q   <= fire ? span[ShiftW-1:0] : shift_q;
          carry_front_q <= 1'b0;
          open_q    <= '0;
        end
      end else if (fire) begin
        left_q        <= final_group ? '0 : left_q - BeatLeft;
        shift_q       <= span[ShiftW-1:0];
        carry_front_q <= 1'b0;
        first_group_q <= 1'b0;
      end
    end
  end

  // Stream bytes of the group. A chunk's first group with open bytes takes
  // the window head as its upper beat and the carry for the bytes below.
  assign beat_lo = cbuf_rpk_data[0];
  assign beat_hi = carry_front_q ? cbuf_rpk_data[0] : cbuf_rpk_data[1];
  assign shifted = BeatW'({beat_hi, beat_lo} >> {shift_q, 3'b000});
  assign carry_open = no_record_q ? '0 : carry_rd;
  assign carry_beat = BeatW'(carry_open);
  assign fail_lo = carry_front_q ? carry_open[CarryFailBit] : cbuf_rpk_failed[0];
  assign fail_hi = carry_front_q ? cbuf_rpk_failed[0] : cbuf_rpk_failed[1];

  always_comb begin
    for (int j = 0; j < BeatBytes; j++) begin
      if (j >= 32'(len)) begin
        stream[8*j+:8] = '0;
      end else if (carry_front_q && j < 32'(open_q)) begin
        stream[8*j+:8] = carry_beat[8*j+:8];
      end else begin
        stream[8*j+:8] = shifted[8*j+:8];
      end
    end
  end

  // A piece fails when any of its bytes came from a failed beat
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_fail[i] = lane_len[i] != '0
          && ((32'(shift_q) + 16 * i < BeatBytes && fail_lo)
           || (32'(shift_q) + 16 * i + 32'(lane_len[i]) > BeatBytes && fail_hi));
    end
  end

  // Carry record write, failed flag in the unused top byte
  always_comb begin
    carry_wr = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (lane_part[i]) begin
        carry_wr = stream[BlockW*i+:BlockW];
        carry_wr[CarryFailBit] = lane_fail[i];
      end
    end
  end

  assign carry_rd_en = seg_take && seg_in_valid && seg_in.chunk_first && !seg_in.idle;
  assign carry_wr_valid = fire && carry_piece && !no_record_q;

  // The repacker is the only writer, so the snoop port stays open
  /* verilator lint_off PINCONNECTEMPTY */
  sj_rec_wbuf #(
      .Width (BlockW),
      .NumCtx(NumCtx)
  ) u_carry (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (carry_wr_valid),
      .wr_ready   (carry_wr_ready),
      .wr_ctx     (seg_q.ctx),
      .wr_data    (carry_wr),
      .rd_en      (carry_rd_en),
      .rd_ctx     (seg_in.ctx),
      .rd_data    (carry_rd),
      .rd_consume (fire && first_group_q && seg_q.chunk_first),
      .snoop_valid(),
      .snoop_ctx  (),
      .snoop_data ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Output group
  always_comb begin
    out_in.group.ctx         = seg_q.ctx;
    out_in.group.chunk_first = seg_q.chunk_first && first_group_q;
    out_in.group.chunk_last  = seg_q.last_piece && last_emit;
    out_in.group.unit_begin  = seg_q.unit_begin && first_group_q;
    out_in.group.tq_pop      = seg_q.tq_pop && first_group_q;
    out_in.group.unit        = seg_q.unit;
    out_in.group.fail        = seg_q.fail;
    out_in.group.idle        = seg_q.idle;
    out_in.lane_valid        = lane_emit;
    for (int i = 0; i < Lanes; i++) begin
      out_in.piece[i].data = stream[BlockW*i+:BlockW];
      out_in.piece[i].bytes = lane_emit[i] ? lane_len[i] : '0;
      out_in.piece[i].fail = lane_fail[i];
      out_in.piece[i].hold = seg_q.hold && lane_last_full[i];
      out_in.piece[i].tail = seg_q.tail && lane_short[i];
      out_in.piece[i].out_last = lane_out_last[i];
    end
  end

  sj_skid #(
      .Width(GroupW)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire && emits),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(ing_seq_valid),
      .out_ready(seq_ing_ready),
      .out_data (out_q)
  );

  assign ing_seq_group      = out_q.group;
  assign ing_seq_lane_valid = out_q.lane_valid;
  assign ing_seq_piece      = out_q.piece;

endmodule
