// C_m, stealing unit to egress
module sj_cm_contract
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

    input logic       cts_eg_valid,
    input out_piece_t cts_eg_piece,

    output logic cm_waiting
);

  `include "sj_contract.svh"

  localparam int Bytes = BlockW / 8;

  // Held block, tail and recombined block of this cycle
  logic hold_seen;
  logic [LaneW-1:0] hold_lane;
  logic [IndexW-1:0] hold_index;
  logic [BlockW-1:0] hold_data;
  logic hold_fail;
  logic tail_seen;
  logic [LaneW-1:0] tail_lane;
  logic [IndexW-1:0] tail_index;
  logic [CtxW-1:0] tail_ctx;
  logic [PieceBytesW-1:0] tail_bytes;
  logic tail_fail;
  logic tail_chunk_last;
  logic recomb_seen;

  always_comb begin
    hold_seen = 1'b0;
    hold_lane = '0;
    hold_index = '0;
    hold_data = '0;
    hold_fail = 1'b0;
    tail_seen = 1'b0;
    tail_lane = '0;
    tail_index = '0;
    tail_ctx = '0;
    tail_bytes = '0;
    tail_fail = 1'b0;
    tail_chunk_last = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].hold) begin
        hold_seen  = 1'b1;
        hold_lane  = LaneW'(lane);
        hold_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        hold_data  = seq_cts_piece[lane].data;
        hold_fail  = seq_cts_piece[lane].fail;
      end
      if (seq_cts_valid[lane] && seq_cts_piece[lane].tail) begin
        tail_seen = 1'b1;
        tail_lane = LaneW'(lane);
        tail_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        tail_ctx = seq_cts_piece[lane].ctx;
        tail_bytes = seq_cts_piece[lane].bytes;
        tail_fail = seq_cts_piece[lane].fail;
        tail_chunk_last = seq_cts_piece[lane].chunk_last;
      end
    end
    recomb_seen = seq_cts_valid[0] && seq_cts_piece[0].recomb;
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

  // Expected C_m of this cycle's tail
  logic found;
  logic [BlockW-1:0] found_data;
  logic found_fail;
  logic [BlockW-1:0] front;

  always_comb begin
    found = held_valid_q[tail_index];
    found_data = held_data_q[tail_index];
    found_fail = held_fail_q[tail_index];
    if (hold_before_tail) begin
      found = 1'b1;
      found_data = hold_data;
      found_fail = hold_fail;
    end

    front = '0;
    for (int index = 0; index < Bytes; index++) begin
      if (PieceBytesW'(index) < tail_bytes) begin
        front[8*index+:8] = found_data[8*index+:8];
      end
    end
  end

  // Pair out between its tail and its recombined block
  logic waiting_q;
  logic [BlockW-1:0] expect_data_q;
  logic [PieceBytesW-1:0] expect_bytes_q;
  logic [CtxW-1:0] expect_ctx_q;
  logic expect_chunk_last_q;
  logic expect_fail_q;
  logic expect_found_q;
  logic recomb_done;
  logic due_q;
  logic due_fail_q;

  assign recomb_done = recomb_seen && waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      due_q <= 1'b0;
    end else begin
      if (tail_seen) begin
        waiting_q <= 1'b1;
      end else if (recomb_done) begin
        waiting_q <= 1'b0;
      end
      due_q <= recomb_done;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_seen) begin
      expect_data_q       <= front;
      expect_bytes_q      <= tail_bytes;
      expect_ctx_q        <= tail_ctx;
      expect_chunk_last_q <= tail_chunk_last;
      expect_fail_q       <= !found || found_fail || tail_fail;
      expect_found_q      <= found;
    end
    due_fail_q <= seq_cts_piece[0].fail;
  end

  assign cm_waiting = waiting_q;

  // Properties common to both builds
  logic fields_match;

  assign fields_match = cts_eg_piece.ctx == expect_ctx_q && cts_eg_piece.bytes == expect_bytes_q
      && cts_eg_piece.chunk_last == expect_chunk_last_q;

  `SJ_CONTRACT(cm_failed_is_zero, !cts_eg_valid || !cts_eg_piece.fail || cts_eg_piece.data == '0)

  // A tail that found no held block, which only a reset leaves behind, has
  // no data to check. Its offer failed, and so must its recombined block.
  if (Lanes == 1) begin : g_small
    // C_m alone in the cycle after its recombined block, failed with it
    `SJ_CONTRACT(cm_after_recomb, cts_eg_valid == due_q)
    `SJ_CONTRACT(cm_fields, !cts_eg_valid || fields_match)
    `SJ_CONTRACT(cm_fail_with_recomb, !cts_eg_valid || cts_eg_piece.fail == due_fail_q)
    `SJ_CONTRACT(
        cm_data,
        !cts_eg_valid || cts_eg_piece.fail || !expect_found_q || cts_eg_piece.data == expect_data_q)
  end else begin : g_large
    // C_m waits for its recombined block and rides beside it. Egress adds the
    // recombined block's fail flag.
    logic merged_fail;

    assign merged_fail = cts_eg_piece.fail || seq_cts_piece[0].fail;

    `SJ_CONTRACT(cm_while_waiting, !cts_eg_valid || waiting_q)
    `SJ_CONTRACT(cm_beside_recomb, !recomb_done || cts_eg_valid)
    `SJ_CONTRACT(cm_fields, !recomb_done || fields_match)
    `SJ_CONTRACT(
        cm_data,
        !recomb_done || merged_fail || !expect_found_q || cts_eg_piece.data == expect_data_q)
  end

endmodule
