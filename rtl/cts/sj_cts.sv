// Ciphertext stealing of one direction, beside the sequencer. A held block is
// parked in the steal record of its context, and its tail reads it back so
// that we can offer the recombined block (tail bytes, then the held block's
// last 16 - b bytes) to the sequencer. We keep C_m, the held block's first b
// bytes, and hand it to egress, which places it right after the recombined
// block. Ordinary pieces go from the sequencer straight to egress.
module sj_cts
  import sj_pkg::*;
#(
    parameter  int Lanes  = 1,
    parameter  int NumCtx = 64,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    // Finished pieces from the sequencer
    input logic       [Lanes-1:0] seq_cts_valid,
    input seq_piece_t [Lanes-1:0] seq_cts_piece,

    // Recombined block back to the sequencer
    output logic              cts_seq_recomb_valid,
    input  logic              seq_cts_recomb_ready,
    output logic [BlockW-1:0] cts_seq_recomb_block,
    output logic              cts_seq_recomb_fail,
    output logic              cts_seq_credit,

    // C_m to egress
    output logic       cts_eg_valid,
    output out_piece_t cts_eg_piece
);

  localparam int RecW = $bits(steal_rec_t);
  localparam int Bytes = BlockW / 8;

  // Held block and tail of this cycle. A group holds at most one of each,
  // and a tail beside a held block is always on the lane after it.
  logic hold_fire;
  logic [CtxW-1:0] hold_ctx;
  steal_rec_t hold_rec;
  logic tail_fire;
  logic [CtxW-1:0] tail_ctx;
  logic [BlockW-1:0] tail_data;
  logic [PieceBytesW-1:0] tail_bytes;
  logic tail_fail;
  logic tail_chunk_last;
  logic recomb_fire;
  logic recomb_fail;

  always_comb begin
    hold_fire = 1'b0;
    hold_ctx = '0;
    hold_rec = '0;
    tail_fire = 1'b0;
    tail_ctx = '0;
    tail_data = '0;
    tail_bytes = '0;
    tail_fail = 1'b0;
    tail_chunk_last = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].hold) begin
        hold_fire = 1'b1;
        hold_ctx = seq_cts_piece[lane].ctx;
        hold_rec.data = seq_cts_piece[lane].data;
        hold_rec.fail = seq_cts_piece[lane].fail;
      end
      if (seq_cts_valid[lane] && seq_cts_piece[lane].tail) begin
        tail_fire = 1'b1;
        tail_ctx = seq_cts_piece[lane].ctx;
        tail_data = seq_cts_piece[lane].data;
        tail_bytes = seq_cts_piece[lane].bytes;
        tail_fail = seq_cts_piece[lane].fail;
        tail_chunk_last = seq_cts_piece[lane].chunk_last;
      end
    end
    recomb_fire = seq_cts_valid[0] && seq_cts_piece[0].recomb;
    recomb_fail = seq_cts_piece[0].fail;
  end

  // Held block credit. We return it a cycle late from a flop, which keeps the
  // sequencer's pieces off any port-to-port path through this unit.
  logic credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= hold_fire;
    end
  end

  assign cts_seq_credit = credit_q;

  // Contexts with a parked block. A tail that finds none fails its pair, which
  // is what a reset leaves behind.
  logic [NumCtx-1:0] held_q;
  logic tail_found;

  assign tail_found = held_q[tail_ctx[IndexW-1:0]] || (hold_fire && (hold_ctx == tail_ctx));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (hold_fire || tail_fire) begin
      for (int index = 0; index < NumCtx; index++) begin
        if (tail_fire && (tail_ctx[IndexW-1:0] == IndexW'(index))) begin
          held_q[index] <= 1'b0;
        end else if (hold_fire && (hold_ctx[IndexW-1:0] == IndexW'(index))) begin
          held_q[index] <= 1'b1;
        end
      end
    end
  end

  // Steal record
  logic read_q;
  logic read_found_q;
  logic [BlockW-1:0] read_tail_q;
  logic [PieceBytesW-1:0] read_bytes_q;
  logic read_fail_q;
  logic read_chunk_last_q;
  logic [CtxW-1:0] read_ctx_q;
  logic [RecW-1:0] rec_rd_bits;
  steal_rec_t held;
  logic unused_wr_ready;
  logic unused_snoop_valid;
  logic [CtxW-1:0] unused_snoop_ctx;
  logic [RecW-1:0] unused_snoop_data;

  sj_rec_wbuf #(
      .Width  (RecW),
      .NumCtx (NumCtx),
      .Entries(2)
  ) u_steal_rec (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (hold_fire),
      .wr_ready   (unused_wr_ready),
      .wr_ctx     (hold_ctx),
      .wr_data    (hold_rec),
      .rd_en      (tail_fire),
      .rd_ctx     (tail_ctx),
      .rd_data    (rec_rd_bits),
      .rd_consume (read_q),
      .snoop_valid(unused_snoop_valid),
      .snoop_ctx  (unused_snoop_ctx),
      .snoop_data (unused_snoop_data)
  );

  assign held = steal_rec_t'(rec_rd_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= tail_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_fire) begin
      read_found_q <= tail_found;
      read_tail_q <= tail_data;
      read_bytes_q <= tail_bytes;
      read_fail_q <= tail_fail;
      read_chunk_last_q <= tail_chunk_last;
      read_ctx_q <= tail_ctx;
    end
  end

  // Recombined block and C_m
  logic join_fail;
  logic [BlockW-1:0] join_block;
  logic [BlockW-1:0] join_front;

  assign join_fail = !read_found_q || held.fail || read_fail_q;

  always_comb begin
    join_block = '0;
    join_front = '0;
    for (int index = 0; index < Bytes; index++) begin
      if (PieceBytesW'(index) < read_bytes_q) begin
        join_block[8*index+:8] = read_tail_q[8*index+:8];
        join_front[8*index+:8] = held.data[8*index+:8];
      end else begin
        join_block[8*index+:8] = held.data[8*index+:8];
      end
    end
  end

  logic offer_valid_q;
  logic [BlockW-1:0] offer_block_q;
  logic offer_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (read_q) begin
      offer_valid_q <= 1'b1;
    end else if (seq_cts_recomb_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  // A failed pair offers zeros, so no tail plaintext rides the offer
  always_ff @(posedge clk) begin
    if (read_q) begin
      offer_block_q <= join_fail ? '0 : join_block;
      offer_fail_q  <= join_fail;
    end
  end

  assign cts_seq_recomb_valid = offer_valid_q;
  assign cts_seq_recomb_block = offer_block_q;
  assign cts_seq_recomb_fail  = offer_fail_q;

  // C_m waits for its recombined block. In the small build it leaves in the
  // cycle after C_{m-1}, which the sequencer keeps free. In the large build
  // egress takes it beside C_{m-1} and adds the recombined block's fail flag,
  // so here the flag is only set once C_{m-1} has gone.
  logic front_valid_q;
  logic [BlockW-1:0] front_data_q;
  logic [PieceBytesW-1:0] front_bytes_q;
  logic front_chunk_last_q;
  logic [CtxW-1:0] front_ctx_q;
  logic front_send_q;
  logic front_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= 1'b0;
      front_send_q  <= 1'b0;
      front_fail_q  <= 1'b0;
    end else begin
      if (read_q) begin
        front_valid_q <= 1'b1;
      end else if (recomb_fire) begin
        front_valid_q <= 1'b0;
      end
      front_send_q <= (Lanes == 1) && recomb_fire && front_valid_q;
      if (read_q) begin
        front_fail_q <= 1'b0;
      end else if (recomb_fire) begin
        front_fail_q <= recomb_fail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      front_data_q       <= join_front;
      front_bytes_q      <= read_bytes_q;
      front_chunk_last_q <= read_chunk_last_q;
      front_ctx_q        <= read_ctx_q;
    end
  end

  // Egress
  assign cts_eg_valid = (Lanes == 1) ? front_send_q : front_valid_q;
  assign cts_eg_piece.data = front_fail_q ? '0 : front_data_q;
  assign cts_eg_piece.bytes = front_bytes_q;
  assign cts_eg_piece.ctx = front_ctx_q;
  assign cts_eg_piece.fail = front_fail_q;
  assign cts_eg_piece.chunk_last = front_chunk_last_q;

endmodule
