// Ciphertext-stealing side of the XTS sequencer. When stage 2 issues a unit's
// tail we keep its bytes, context and unit record in one side register. The
// recombined block that comes back for it waits in a register of its own, and
// is planned into lane 0 in the cycle after a read of its key when a credit
// is free. A key failure on it is held for one cycle so that the sequencer
// can write it into the record.
module sj_seq_steal
  import sj_pkg::*;
#(
    parameter int Lanes = 1
) (
    input logic clk,
    input logic rst_n,

    // Tail issue from stage 2
    input logic                                tail_issue,
    input logic       [  CtxW-1:0]             issue_ctx,
    input tweak_rec_t                          issue_rec,
    input logic       [ Lanes-1:0]             issue_tail,
    input logic       [ Lanes-1:0]             issue_fail,
    input logic       [ Lanes-1:0][BlockW-1:0] issue_tweak,
    input logic       [BlockW-1:0]             issue_tail_block,

    // Recombined block from the stealing unit
    input  logic                  cts_seq_recomb_valid,
    output logic                  seq_cts_recomb_ready,
    input  logic     [BlockW-1:0] cts_seq_recomb_block,
    input  logic                  cts_seq_recomb_fail,
    input  logic                  credit_free_d,
    input  logic                  key_read,
    input  logic     [ SlotW-1:0] key_slot,
    input  logic                  lane_taken,
    input  key_rsp_t              km_seq_key,

    // Take of the recombined block
    output logic              wait_q,
    output logic              wait_d,
    output logic              gap_d,
    output logic              recomb_plan_d,
    output logic              recomb_take,
    output logic              recomb_key_fail,
    output logic              recomb_key_bad,
    output logic              recomb_fail_q,
    output logic [BlockW-1:0] recomb_pre_d,
    output logic              recomb_piece_fail_d,

    // Side register
    output logic       [  CtxW-1:0] side_ctx_q,
    output tweak_rec_t              side_rec_q,
    output tweak_rec_t              side_fail_rec,
    output logic       [BlockW-1:0] side_tail_q
);

  logic recomb_held_q;
  logic recomb_held_d;
  logic recomb_plan_q;
  logic recomb_acked_q;
  logic recomb_cts_fail_q;
  logic [BlockW-1:0] recomb_pre_q;
  logic recomb_in;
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
          side_tail_q <= issue_fail[lane] ? '0 : issue_tail_block;
        end
      end
    end
  end

  always_comb begin
    side_fail_rec = side_rec_q;
    side_fail_rec.failed = 1'b1;
  end

  // Recombined block register. We copy the offer in the first cycle it is
  // valid and raise ready from the register in the next, which the stealing
  // unit allows because an offer stays unchanged until its handshake. So the
  // ready comes from a flop and is still never high without a valid.
  assign recomb_in = wait_q && !recomb_held_q && cts_seq_recomb_valid;
  assign seq_cts_recomb_ready = recomb_held_q && !recomb_acked_q;

  // A failed pair enters as a zero block
  assign recomb_pre_d = !recomb_in ? recomb_pre_q
      : (cts_seq_recomb_fail ? '0 : (cts_seq_recomb_block ^ side_rec_q.tweak));
  assign recomb_piece_fail_d = recomb_in ? cts_seq_recomb_fail : recomb_cts_fail_q;

  always_ff @(posedge clk) begin
    if (recomb_in) begin
      recomb_pre_q <= recomb_pre_d;
      recomb_cts_fail_q <= cts_seq_recomb_fail;
    end
  end

  // Take. The plan for the next cycle needs the block held then, this
  // cycle's key read of the side slot and a free credit. A held block implies
  // a waiting tail, so the side record cannot change under the compare. A
  // tweak encryption on lane 0 puts the take itself off by a cycle.
  assign recomb_held_d = recomb_in || (recomb_held_q && !recomb_take);
  assign recomb_plan_d = recomb_held_d && key_read && (key_slot == side_rec_q.slot)
      && credit_free_d;
  assign recomb_take = recomb_plan_q && !lane_taken;
  assign recomb_key_bad = !km_seq_key.valid || km_seq_key.closing
      || (km_seq_key.gen != side_rec_q.gen) || (km_seq_key.key256 != side_rec_q.key256);
  assign recomb_key_fail = recomb_take && !recomb_cts_fail_q && recomb_key_bad;

  // The key itself goes straight into the lane
  assign unused_key = ^km_seq_key.key;

  assign wait_d = tail_issue || (wait_q && !recomb_take);
  assign gap_d = (Lanes == 1) && recomb_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      recomb_held_q <= 1'b0;
      recomb_plan_q <= 1'b0;
      recomb_acked_q <= 1'b0;
      recomb_fail_q <= 1'b0;
    end else begin
      wait_q <= wait_d;
      recomb_held_q <= recomb_held_d;
      recomb_plan_q <= recomb_plan_d;
      if (recomb_take) begin
        recomb_acked_q <= 1'b0;
      end else if (seq_cts_recomb_ready) begin
        recomb_acked_q <= 1'b1;
      end
      recomb_fail_q <= recomb_key_fail;
    end
  end

endmodule
