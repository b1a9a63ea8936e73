// Stealing unit and the egress merge that completes its output, with every
// struct field brought out flat, two lanes wide whatever the build
module tb_cts
  import sj_pkg::*;
#(
    parameter int Lanes  = 1,
    parameter int NumCtx = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]                  in_valid,
    input logic [1:0][     BlockW-1:0] in_data,
    input logic [1:0][PieceBytesW-1:0] in_bytes,
    input logic [1:0][       CtxW-1:0] in_ctx,
    input logic [1:0]                  in_fail,
    input logic [1:0]                  in_chunk_last,
    input logic [1:0]                  in_hold,
    input logic [1:0]                  in_tail,
    input logic [1:0]                  in_recomb,

    output logic              recomb_valid,
    input  logic              recomb_ready,
    output logic [BlockW-1:0] recomb_block,
    output logic              recomb_fail,
    output logic              credit,

    output logic [1:0]                  eg_valid,
    output logic [1:0][     BlockW-1:0] eg_data,
    output logic [1:0][PieceBytesW-1:0] eg_bytes,
    output logic [1:0][       CtxW-1:0] eg_ctx,
    output logic [1:0]                  eg_fail,
    output logic [1:0]                  eg_chunk_last
);

  logic       [Lanes-1:0] seq_valid;
  seq_piece_t [Lanes-1:0] seq_piece;
  logic                   front_valid;
  out_piece_t             front_piece;
  logic       [Lanes-1:0] out_valid;
  out_piece_t [Lanes-1:0] out_piece;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign seq_valid[lane] = in_valid[lane];
    assign seq_piece[lane].data = in_data[lane];
    assign seq_piece[lane].bytes = in_bytes[lane];
    assign seq_piece[lane].ctx = in_ctx[lane];
    assign seq_piece[lane].fail = in_fail[lane];
    assign seq_piece[lane].chunk_last = in_chunk_last[lane];
    assign seq_piece[lane].hold = in_hold[lane];
    assign seq_piece[lane].tail = in_tail[lane];
    assign seq_piece[lane].recomb = in_recomb[lane];
    assign eg_valid[lane] = out_valid[lane];
    assign eg_data[lane] = out_piece[lane].data;
    assign eg_bytes[lane] = out_piece[lane].bytes;
    assign eg_ctx[lane] = out_piece[lane].ctx;
    assign eg_fail[lane] = out_piece[lane].fail;
    assign eg_chunk_last[lane] = out_piece[lane].chunk_last;
  end

  for (genvar lane = Lanes; lane < 2; lane++) begin : g_absent
    assign eg_valid[lane] = 1'b0;
    assign eg_data[lane] = '0;
    assign eg_bytes[lane] = '0;
    assign eg_ctx[lane] = '0;
    assign eg_fail[lane] = 1'b0;
    assign eg_chunk_last[lane] = 1'b0;
  end

  sj_cts #(
      .Lanes (Lanes),
      .NumCtx(NumCtx)
  ) u_cts (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_cts_valid       (seq_valid),
      .seq_cts_piece       (seq_piece),
      .cts_seq_recomb_valid(recomb_valid),
      .seq_cts_recomb_ready(recomb_ready),
      .cts_seq_recomb_block(recomb_block),
      .cts_seq_recomb_fail (recomb_fail),
      .cts_seq_credit      (credit),
      .cts_eg_valid        (front_valid),
      .cts_eg_piece        (front_piece)
  );

  sj_egress_merge #(
      .Lanes(Lanes)
  ) u_merge (
      .seq_eg_valid(seq_valid),
      .seq_eg_piece(seq_piece),
      .cts_eg_valid(front_valid),
      .cts_eg_piece(front_piece),
      .merge_valid (out_valid),
      .merge_piece (out_piece)
  );

endmodule
