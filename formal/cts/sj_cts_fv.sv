// Formal harness for sj_cts against its recombined-block and C_m contracts
module sj_cts_fv
  import sj_pkg::*;
#(
    parameter  int Lanes   = 1,
    parameter  int NumCtx  = 4,
    parameter  bit Helpers = 1'b1,
    localparam int IndexW  = $clog2(NumCtx),
    localparam int CreditW = $clog2(Lanes + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic       [  Lanes-1:0] seq_cts_valid,
    input seq_piece_t [  Lanes-1:0] seq_cts_piece,
    input logic                     seq_cts_recomb_ready,
    input logic       [CreditW-1:0] eg_seq_credit
);

  logic                    cts_seq_recomb_valid;
  logic       [BlockW-1:0] cts_seq_recomb_block;
  logic                    cts_seq_recomb_fail;
  logic                    cts_seq_credit;
  logic                    cts_eg_valid;
  out_piece_t              cts_eg_piece;
  logic                    recomb_waiting;
  logic                    cm_waiting;
  logic                    start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  sj_cts #(
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_cts_valid       (seq_cts_valid),
      .seq_cts_piece       (seq_cts_piece),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .cts_seq_credit      (cts_seq_credit),
      .cts_eg_valid        (cts_eg_valid),
      .cts_eg_piece        (cts_eg_piece)
  );

  sj_recomb_contract #(
      .Assume(1'b0),
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_recomb_contract (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_cts_valid       (seq_cts_valid),
      .seq_cts_piece       (seq_cts_piece),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_block(cts_seq_recomb_block),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .cts_seq_credit      (cts_seq_credit),
      .recomb_waiting      (recomb_waiting)
  );

  sj_cm_contract #(
      .Assume(1'b0),
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_cm_contract (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_cts_valid(seq_cts_valid),
      .seq_cts_piece(seq_cts_piece),
      .cts_eg_valid (cts_eg_valid),
      .cts_eg_piece (cts_eg_piece),
      .cm_waiting   (cm_waiting)
  );

  // Pieces of this cycle
  logic [Lanes-1:0] lane_hold;
  logic [Lanes-1:0] lane_tail;
  logic hold_seen;
  logic [IndexW-1:0] hold_index;
  logic [CtxW-1:0] hold_ctx;
  logic hold_fail;
  logic tail_seen;
  logic [IndexW-1:0] tail_index;
  logic [CtxW-1:0] tail_ctx;
  logic tail_fail;
  logic tail_chunk_last;
  logic recomb_seen;
  logic handshake;

  always_comb begin
    hold_seen = 1'b0;
    hold_index = '0;
    hold_ctx = '0;
    hold_fail = 1'b0;
    tail_seen = 1'b0;
    tail_index = '0;
    tail_ctx = '0;
    tail_fail = 1'b0;
    tail_chunk_last = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_hold[lane] = seq_cts_valid[lane] && seq_cts_piece[lane].hold;
      lane_tail[lane] = seq_cts_valid[lane] && seq_cts_piece[lane].tail;
      if (lane_hold[lane]) begin
        hold_seen  = 1'b1;
        hold_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        hold_ctx   = seq_cts_piece[lane].ctx;
        hold_fail  = seq_cts_piece[lane].fail;
      end
      if (lane_tail[lane]) begin
        tail_seen = 1'b1;
        tail_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        tail_ctx = seq_cts_piece[lane].ctx;
        tail_fail = seq_cts_piece[lane].fail;
        tail_chunk_last = seq_cts_piece[lane].chunk_last;
      end
    end
    recomb_seen = seq_cts_valid[0] && seq_cts_piece[0].recomb;
  end

  assign handshake = cts_seq_recomb_valid && seq_cts_recomb_ready;

  // Stealing pairs as the harness sees them, for the helpers and covers
  typedef enum logic [1:0] {
    PairIdle,
    PairTail,
    PairTaken
  } pair_e;

  logic [NumCtx-1:0] parked_q;
  pair_e pair_q;
  logic [CtxW-1:0] pair_ctx_q;
  logic pair_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_q <= '0;
      pair_q   <= PairIdle;
    end else begin
      if (tail_seen) begin
        parked_q[tail_index] <= 1'b0;
      end
      if (hold_seen && !(tail_seen && tail_index == hold_index)) begin
        parked_q[hold_index] <= 1'b1;
      end
      case (pair_q)
        PairIdle: if (tail_seen) pair_q <= PairTail;
        PairTail: if (handshake) pair_q <= PairTaken;
        default:  if (recomb_seen) pair_q <= PairIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (tail_seen) begin
      pair_ctx_q <= tail_ctx;
    end
    if (handshake) begin
      pair_fail_q <= cts_seq_recomb_fail;
    end
  end

  // Finished pieces as the sequencer sends them. Egress credits are free, so
  // the credit bound never holds a piece back.
  sj_piece_contract #(
      .Assume     (1'b1),
      .Lanes      (Lanes),
      .NumCtx     (NumCtx),
      .PlaceW     (4),
      .PieceCountW(4)
  ) u_piece_contract (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_cts_valid (seq_cts_valid),
      .seq_cts_piece (seq_cts_piece),
      .eg_seq_credit (eg_seq_credit),
      .cts_seq_credit(cts_seq_credit),
      .track_valid   (1'b0),
      .track_ctx     ('0),
      .track_piece   ('0),
      .track_offset  ('0),
      .track_plain   ('0),
      .piece_place   (),
      .piece_index   (),
      .piece_held    (),
      .outstanding   ()
  );

  sj_recomb_issue_contract #(
      .Assume(1'b1),
      .Lanes (Lanes)
  ) u_recomb_issue_contract (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cts_seq_recomb_valid(cts_seq_recomb_valid),
      .seq_cts_recomb_ready(seq_cts_recomb_ready),
      .cts_seq_recomb_fail (cts_seq_recomb_fail),
      .seq_cts_valid       (seq_cts_valid),
      .seq_cts_piece       (seq_cts_piece),
      .recomb_taken        ()
  );

  // Reset in the first cycle
  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
  end

  // Helpers for induction. They tie the unit's flops to the contracts'
  // shadow state: the parked bits and the newest steal record of every
  // parked context, and each stage of the one pair out.
  localparam int RecW = $bits(steal_rec_t);

  logic [NumCtx-1:0][RecW-1:0] newest;
  logic [NumCtx-1:0] record_ok;
  logic [1:0] age;
  logic read_stage;
  logic [BlockW-1:0] offered;

  always_comb begin
    for (int index = 0; index < NumCtx; index++) begin
      newest[index] = dut.u_steal_rec.u_ram.mem_q[index];
      if (dut.u_steal_rec.entry_valid_q[0]
          && dut.u_steal_rec.entry_index_q[0] == IndexW'(index)) begin
        newest[index] = dut.u_steal_rec.entry_data_q[0];
      end
      record_ok[index] = !u_recomb_contract.u_parked.held_valid_q[index]
          || newest[index] == {u_recomb_contract.u_parked.held_data_q[index],
                               u_recomb_contract.u_parked.held_fail_q[index]};
    end
    age = u_recomb_contract.age_q;
    read_stage = recomb_waiting && age == 2'd1;
    offered = dut.join_fail ? '0 : dut.join_block;
  end

  // The control tasks leave them out, so that each bug has to show in a
  // contract property
  if (Helpers) begin : g_helpers
    always_comb begin
      if (rst_n) begin
        // Parked blocks and the steal record
        assert (dut.held_q == u_recomb_contract.u_parked.held_valid_q);
        assert (parked_q == u_recomb_contract.u_parked.held_valid_q);
        assert (u_cm_contract.u_parked.held_valid_q == u_recomb_contract.u_parked.held_valid_q);
        for (int index = 0; index < NumCtx; index++) begin
          if (u_recomb_contract.u_parked.held_valid_q[index]) begin
            assert (u_cm_contract.u_parked.held_data_q[index]
                == u_recomb_contract.u_parked.held_data_q[index]
                && u_cm_contract.u_parked.held_fail_q[index]
                == u_recomb_contract.u_parked.held_fail_q[index]);
          end
        end
        assert (record_ok == '1);
        assert (!dut.u_steal_rec.entry_valid_q[1]);
        assert (dut.credit_q == u_recomb_contract.hold_prev_q);

        // Sequencer contracts against the harness
        assert (u_piece_contract.held_q == parked_q);
        assert (u_piece_contract.due_q == (pair_q != PairIdle));
        assert (!u_piece_contract.due_q || u_piece_contract.due_ctx_q == pair_ctx_q);
        assert (u_recomb_issue_contract.taken_q == (pair_q == PairTaken));
        assert (pair_q != PairTaken || u_recomb_issue_contract.taken_fail_q == pair_fail_q);

        // Pair stages
        assert ((pair_q == PairTail) == recomb_waiting);
        assert ((pair_q != PairIdle) == cm_waiting);
        assert (pair_q != 2'd3);
        assert (!recomb_waiting || age != 2'd0);
        assert (dut.read_q == read_stage);
        assert (dut.offer_valid_q == (recomb_waiting && age >= 2'd2));
        assert (dut.front_valid_q == (cm_waiting && !read_stage));
        assert (!dut.front_valid_q || !dut.front_fail_q);
        assert (dut.front_send_q == ((Lanes == 1) && u_cm_contract.due_q));
        assert (!dut.front_send_q || (pair_q == PairIdle
          && dut.front_fail_q == u_cm_contract.due_fail_q));
        if (cm_waiting || dut.front_send_q) begin
          assert (u_cm_contract.expect_fail_q == u_recomb_contract.expect_fail_q
            && u_cm_contract.expect_ctx_q == pair_ctx_q);
        end
        if (pair_q == PairTaken) begin
          assert (pair_fail_q == u_recomb_contract.expect_fail_q);
        end
        if (dut.read_q) begin
          assert (dut.join_fail == u_recomb_contract.expect_fail_q);
          assert (offered == u_recomb_contract.expect_block_q);
          assert (dut.join_fail || dut.join_front == u_cm_contract.expect_data_q);
          assert (dut.read_bytes_q == u_cm_contract.expect_bytes_q
            && dut.read_ctx_q == u_cm_contract.expect_ctx_q
            && dut.read_chunk_last_q == u_cm_contract.expect_chunk_last_q);
        end
        if (dut.front_valid_q || dut.front_send_q) begin
          assert (u_cm_contract.expect_fail_q || dut.front_data_q == u_cm_contract.expect_data_q);
          assert (dut.front_bytes_q == u_cm_contract.expect_bytes_q
            && dut.front_ctx_q == u_cm_contract.expect_ctx_q
            && dut.front_chunk_last_q == u_cm_contract.expect_chunk_last_q);
        end
      end
    end
  end

  // A failed pair leaves a failed C_m, given that the sequencer fails the
  // recombined block of a failed offer
  logic pair_out_failed;

  always_comb begin
    if (Lanes == 1) begin
      pair_out_failed = !cts_eg_valid || !u_cm_contract.expect_fail_q || cts_eg_piece.fail;
    end else begin
      pair_out_failed = !(recomb_seen && cm_waiting) || !u_cm_contract.expect_fail_q
          || cts_eg_piece.fail || seq_cts_piece[0].fail;
    end
    if (rst_n) begin
      failed_pair_fails_cm : assert (pair_out_failed);
    end
  end

  // Hard case: a held block waits while another context's chunk ends, then
  // its tail comes in a chunk of its own and the recombined block and C_m
  // leave
  logic [2:0] stage_q;
  logic [CtxW-1:0] stage_ctx_q;
  logic other_pair_q;
  logic other_chunk;
  logic cm_out;

  assign cm_out = cts_eg_valid && ((Lanes == 1) || recomb_seen);

  always_comb begin
    other_chunk = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].ctx != stage_ctx_q
          && seq_cts_piece[lane].chunk_last && !seq_cts_piece[lane].hold
          && !seq_cts_piece[lane].tail && !seq_cts_piece[lane].recomb) begin
        other_chunk = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      other_pair_q <= 1'b0;
    end else begin
      case (stage_q)
        3'd0: begin
          if (hold_seen && !tail_seen && !hold_fail) begin
            stage_q <= 3'd1;
          end
        end
        3'd1: begin
          if (tail_seen && tail_ctx == stage_ctx_q) begin
            stage_q <= '0;
          end else if (other_chunk) begin
            stage_q <= 3'd2;
          end
        end
        3'd2: begin
          if (tail_seen && tail_ctx == stage_ctx_q && tail_chunk_last && !tail_fail) begin
            stage_q <= 3'd3;
          end
        end
        3'd3: begin
          if (handshake && cts_seq_recomb_block != '0) begin
            stage_q <= 3'd4;
          end
        end
        default: begin
        end
      endcase
      if (stage_q != '0 && cm_out && cts_eg_piece.ctx != stage_ctx_q) begin
        other_pair_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q == '0 && hold_seen) begin
      stage_ctx_q <= hold_ctx;
    end
  end

  always_comb begin
    if (rst_n) begin
      wait_across_chunk :
      cover (stage_q == 3'd4 && cm_out && !cts_eg_piece.fail && cts_eg_piece.ctx == stage_ctx_q);
      wait_across_pair :
      cover (stage_q == 3'd4 && cm_out && !cts_eg_piece.fail
          && cts_eg_piece.data != '0 && other_pair_q);
      failed_pair_out :
      cover (cm_out && u_cm_contract.expect_fail_q
          && (cts_eg_piece.fail || ((Lanes > 1) && seq_cts_piece[0].fail)));
      credit_back : cover (cts_seq_credit && stage_q == 3'd1);
    end
  end

  // Two lanes: a held block and its tail in one group
  if (Lanes > 1) begin : g_one_group
    logic same_group_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        same_group_q <= 1'b0;
      end else if (tail_seen) begin
        same_group_q <= hold_seen && !hold_fail && !tail_fail;
      end
    end

    always_comb begin
      if (rst_n) begin
        pair_in_one_group :
        cover (same_group_q && cm_out && !cts_eg_piece.fail && !seq_cts_piece[0].fail
            && cts_eg_piece.data != '0);
      end
    end
  end

endmodule
