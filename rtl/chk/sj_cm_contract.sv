// C_m, stealing unit to egress
module sj_cm_contract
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

    input logic       cts_eg_valid,
    input out_piece_t cts_eg_piece,

    output logic cm_waiting
);

  `include "sj_contract.svh"

  localparam int Bytes = BlockW / 8;

  // Tail and recombined block of this cycle, and the tail's parked block
  logic tail_seen;
  seq_piece_t tail_piece;
  logic found;
  logic [BlockW-1:0] found_data;
  logic found_fail;
  logic recomb_seen;

  sj_parked_shadow #(
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_parked (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_cts_valid(seq_cts_valid),
      .seq_cts_piece(seq_cts_piece),
      .hold_seen    (),
      .tail_seen    (tail_seen),
      .tail_piece   (tail_piece),
      .found        (found),
      .found_data   (found_data),
      .found_fail   (found_fail)
  );

  assign recomb_seen = seq_cts_valid[0] && seq_cts_piece[0].recomb;

  // Expected C_m of this cycle's tail
  logic [BlockW-1:0] front;

  always_comb begin
    front = '0;
    for (int index = 0; index < Bytes; index++) begin
      if (PieceBytesW'(index) < tail_piece.bytes) begin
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
      expect_bytes_q      <= tail_piece.bytes;
      expect_ctx_q        <= tail_piece.ctx;
      expect_chunk_last_q <= tail_piece.chunk_last;
      expect_fail_q       <= !found || found_fail || tail_piece.fail;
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
