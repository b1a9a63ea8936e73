// Ciphertext-stealing side of the XTS sequencer. When stage 2 issues a unit's
// tail we keep its bytes, context and unit record in one side register and
// wait for the recombined block from the stealing unit. We read the block's
// key in the cycle before we take it, take it only with a free egress credit,
// and hold a key failure on it for one cycle so the sequencer can write it
// into the tweak record.
module sj_seq_steal
  import sj_pkg::*;
#(
    parameter int Lanes = 1
) (
    input logic clk,
    input logic rst_n,

    // Tail issue from stage 2
    input logic                               tail_issue,
    input logic       [ CtxW-1:0]             issue_ctx,
    input tweak_rec_t                         issue_rec,
    input logic       [Lanes-1:0]             issue_tail,
    input logic       [Lanes-1:0]             issue_fail,
    input logic       [Lanes-1:0][BlockW-1:0] issue_tweak,
    input logic       [Lanes-1:0][BlockW-1:0] issue_block,

    // Recombined block from the stealing unit
    input logic                  cts_seq_recomb_valid,
    input logic     [BlockW-1:0] cts_seq_recomb_block,
    input logic                  cts_seq_recomb_fail,
    input logic                  credit_free,
    input logic                  tweak_busy,
    input key_rsp_t              km_seq_key,

    // Take and key read of the recombined block
    output logic              wait_q,
    output logic              gap_q,
    output logic              recomb_rd,
    output logic              recomb_take,
    output logic              recomb_key_fail,
    output logic              recomb_piece_fail,
    output logic              recomb_fail_q,
    output logic [BlockW-1:0] recomb_pre_q,

    // Side register
    output logic       [  CtxW-1:0] side_ctx_q,
    output tweak_rec_t              side_rec_q,
    output tweak_rec_t              side_fail_rec,
    output logic       [BlockW-1:0] side_tail_q
);

  logic recomb_rd_q;
  logic recomb_key_ok;
  logic unused_key;

  // Tail side register. Only one tail is out at a time, so one register
  // keeps its bytes for the lane exit and its unit's key for the recombined
  // block.
  always_ff @(posedge clk) begin
    if (tail_issue) begin
      side_ctx_q <= issue_ctx;
      side_rec_q <= issue_rec;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (issue_tail[lane]) begin
          side_rec_q.tweak <= issue_tweak[lane];
          side_tail_q <= issue_fail[lane] ? '0 : issue_block[lane];
        end
      end
    end
  end

  always_comb begin
    side_fail_rec = side_rec_q;
    side_fail_rec.failed = 1'b1;
  end

  // Recombined block. A tweak request on lane 0 or a missing credit puts the
  // take off by a cycle.
  assign recomb_take = wait_q && cts_seq_recomb_valid && recomb_rd_q && credit_free && !tweak_busy;
  assign recomb_rd = wait_q && cts_seq_recomb_valid && !recomb_take;
  assign recomb_key_ok = km_seq_key.valid && !km_seq_key.closing
      && (km_seq_key.gen == side_rec_q.gen) && (km_seq_key.key256 == side_rec_q.key256);
  assign recomb_key_fail = recomb_take && !cts_seq_recomb_fail && !recomb_key_ok;
  assign recomb_piece_fail = cts_seq_recomb_fail || !recomb_key_ok;

  // The key itself goes straight into the lane
  assign unused_key = ^km_seq_key.key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      gap_q <= 1'b0;
      recomb_rd_q <= 1'b0;
      recomb_fail_q <= 1'b0;
    end else begin
      if (tail_issue) begin
        wait_q <= 1'b1;
      end else if (recomb_take) begin
        wait_q <= 1'b0;
      end
      gap_q <= (Lanes == 1) && recomb_take;
      recomb_rd_q <= recomb_rd;
      recomb_fail_q <= recomb_key_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (recomb_rd) begin
      recomb_pre_q <= cts_seq_recomb_block ^ side_rec_q.tweak;
    end
  end

endmodule
