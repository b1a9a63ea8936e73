// Recombined block and held-block credit, stealing unit to sequencer
module sj_recomb_contract
  import sj_pkg::*;
#(
    parameter  bit Assume = 1'b0,
    parameter  int Lanes  = 1,
    parameter  int NumCtx = 64,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int LaneW  = (Lanes > 1) ? $clog2(Lanes) : 1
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

  // Held block and tail of this cycle
  logic hold_seen;
  logic [LaneW-1:0] hold_lane;
  logic [IndexW-1:0] hold_index;
  logic [BlockW-1:0] hold_data;
  logic hold_fail;
  logic tail_seen;
  logic [LaneW-1:0] tail_lane;
  logic [IndexW-1:0] tail_index;
  logic [BlockW-1:0] tail_data;
  logic [PieceBytesW-1:0] tail_bytes;
  logic tail_fail;

  always_comb begin
    hold_seen  = 1'b0;
    hold_lane  = '0;
    hold_index = '0;
    hold_data  = '0;
    hold_fail  = 1'b0;
    tail_seen  = 1'b0;
    tail_lane  = '0;
    tail_index = '0;
    tail_data  = '0;
    tail_bytes = '0;
    tail_fail  = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].hold) begin
        hold_seen  = 1'b1;
        hold_lane  = LaneW'(lane);
        hold_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        hold_data  = seq_cts_piece[lane].data;
        hold_fail  = seq_cts_piece[lane].fail;
      end
      if (seq_cts_valid[lane] && seq_cts_piece[lane].tail) begin
        tail_seen  = 1'b1;
        tail_lane  = LaneW'(lane);
        tail_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        tail_data  = seq_cts_piece[lane].data;
        tail_bytes = seq_cts_piece[lane].bytes;
        tail_fail  = seq_cts_piece[lane].fail;
      end
    end
  end

  // Parked held blocks in stream order. A hold on an earlier lane of the
  // tail's own group belongs to that tail.
  logic [NumCtx-1:0] held_valid_q;
  logic [NumCtx-1:0][BlockW-1:0] held_data_q;
  logic [NumCtx-1:0] held_fail_q;
  logic hold_before_tail;
  logic hold_after_tail;

  assign hold_before_tail = hold_seen && tail_seen && (hold_index == tail_index)
      && (hold_lane < tail_lane);
  assign hold_after_tail = hold_seen && !hold_before_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      if (tail_seen) begin
        held_valid_q[tail_index] <= 1'b0;
      end
      if (hold_after_tail) begin
        held_valid_q[hold_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_after_tail) begin
      held_data_q[hold_index] <= hold_data;
      held_fail_q[hold_index] <= hold_fail;
    end
  end

  // Expected offer of this cycle's tail
  logic found;
  logic [BlockW-1:0] found_data;
  logic found_fail;
  logic pair_fail;
  logic [BlockW-1:0] joined;

  always_comb begin
    found = held_valid_q[tail_index];
    found_data = held_data_q[tail_index];
    found_fail = held_fail_q[tail_index];
    if (hold_before_tail) begin
      found = 1'b1;
      found_data = hold_data;
      found_fail = hold_fail;
    end
    pair_fail = !found || found_fail || tail_fail;

    joined = '0;
    for (int index = 0; index < Bytes; index++) begin
      if (PieceBytesW'(index) < tail_bytes) begin
        joined[8*index+:8] = tail_data[8*index+:8];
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
