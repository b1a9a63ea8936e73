// Recombined block and held-block credit, stealing unit to sequencer
module sj_recomb_contract
  import sj_pkg::*;
#(
    parameter bit Assume = 1'b0,
    parameter int Lanes  = 1,
    parameter int NumCtx = 64
) (
    input logic clk,
    input logic rst_n,

    input logic       [Lanes-1:0] seq_cts_valid,
    input seq_piece_t [Lanes-1:0] seq_cts_piece,

    input logic              cts_seq_recomb_valid,
    input logic              seq_cts_recomb_ready,
    input logic [BlockW-1:0] cts_seq_recomb_block,
    input logic              cts_seq_recomb_fail,
    input logic              cts_seq_credit,

    output logic recomb_waiting
);

  `include "sj_contract.svh"

  localparam int Bytes = BlockW / 8;

  // Held block and tail of this cycle, and the tail's parked block
  logic hold_seen;
  logic tail_seen;
  seq_piece_t tail_piece;
  logic found;
  logic [BlockW-1:0] found_data;
  logic found_fail;

  sj_parked_shadow #(
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_parked (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_cts_valid(seq_cts_valid),
      .seq_cts_piece(seq_cts_piece),
      .hold_seen    (hold_seen),
      .tail_seen    (tail_seen),
      .tail_piece   (tail_piece),
      .found        (found),
      .found_data   (found_data),
      .found_fail   (found_fail)
  );

  // Expected offer of this cycle's tail
  logic pair_fail;
  logic [BlockW-1:0] joined;

  always_comb begin
    pair_fail = !found || found_fail || tail_piece.fail;

    joined = '0;
    for (int index = 0; index < Bytes; index++) begin
      if (PieceBytesW'(index) < tail_piece.bytes) begin
        joined[8*index+:8] = tail_piece.data[8*index+:8];
      end else begin
        joined[8*index+:8] = found_data[8*index+:8];
      end
    end
  end

  // Tail waiting for its handshake
  logic waiting_q;
  logic [1:0] age_q;
  logic [BlockW-1:0] expect_block_q;
  logic expect_fail_q;
  logic handshake;

  assign handshake = cts_seq_recomb_valid && seq_cts_recomb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      age_q <= '0;
    end else begin
      if (tail_seen) begin
        waiting_q <= 1'b1;
        age_q <= 2'd1;
      end else begin
        if (handshake) begin
          waiting_q <= 1'b0;
        end
        if (age_q != 2'd3) begin
          age_q <= age_q + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail_seen) begin
      expect_block_q <= pair_fail ? '0 : joined;
      expect_fail_q  <= pair_fail;
    end
  end

  assign recomb_waiting = waiting_q;

  // Offer of the last cycle, for the stall check
  logic stalled_q;
  logic [BlockW-1:0] stalled_block_q;
  logic stalled_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= cts_seq_recomb_valid && !seq_cts_recomb_ready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_block_q <= cts_seq_recomb_block;
    stalled_fail_q  <= cts_seq_recomb_fail;
  end

  // Credit of the last cycle's hold
  logic hold_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_prev_q <= 1'b0;
    end else begin
      hold_prev_q <= hold_seen;
    end
  end

  // Properties
  `SJ_CONTRACT(recomb_after_tail, !cts_seq_recomb_valid || waiting_q)
  `SJ_CONTRACT(recomb_in_time, !(waiting_q && age_q >= 2'd2) || cts_seq_recomb_valid)
  `SJ_CONTRACT(recomb_block_joined, !cts_seq_recomb_valid || cts_seq_recomb_block == expect_block_q)
  `SJ_CONTRACT(recomb_fail_joined, !cts_seq_recomb_valid || cts_seq_recomb_fail == expect_fail_q)
  `SJ_CONTRACT(
      recomb_held_while_stalled,
      !stalled_q || (cts_seq_recomb_valid && cts_seq_recomb_block == stalled_block_q && cts_seq_recomb_fail == stalled_fail_q))
  `SJ_CONTRACT(credit_after_hold, cts_seq_credit == hold_prev_q)

endmodule
