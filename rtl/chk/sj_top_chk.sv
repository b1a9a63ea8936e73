// Port-level invariants of sj_top
module sj_top_chk
  import sj_pkg::*;
#(
    parameter int Lanes = 1,
    localparam int BeatW = Lanes * BlockW
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enc_in_tready,
    input logic                   dec_in_tready,
    input logic                   enc_out_tvalid,
    input logic                   enc_out_tready,
    input logic [      BeatW-1:0] enc_out_tdata,
    input logic                   enc_out_tlast,
    input logic [       CtxW-1:0] enc_out_tuser_ctx,
    input logic [ChunkBytesW-1:0] enc_out_tuser_bytes,
    input logic                   enc_out_tuser_error,
    input logic                   enc_out_tuser_io_end,
    input logic                   dec_out_tvalid,
    input logic                   dec_out_tready,
    input logic [      BeatW-1:0] dec_out_tdata,
    input logic                   dec_out_tlast,
    input logic [       CtxW-1:0] dec_out_tuser_ctx,
    input logic [ChunkBytesW-1:0] dec_out_tuser_bytes,
    input logic                   dec_out_tuser_error,
    input logic                   dec_out_tuser_io_end,
    input logic                   desc_ready,
    input logic                   psel,
    input logic                   penable,
    input logic                   pready,
    input logic                   irq
);

  // Nothing is accepted and nothing is offered in reset. The reset is sampled as data here on
  // purpose, which the lint rule for mixed reset use does not know.
  /* verilator lint_off SYNCASYNCNET */
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
    !enc_in_tready && !dec_in_tready && !desc_ready && !pready &&
    !enc_out_tvalid && !dec_out_tvalid && !irq);
  /* verilator lint_on SYNCASYNCNET */

  // Both data ports accept in the first cycle after reset
  ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> enc_in_tready && dec_in_tready);

  // Every APB access has exactly one wait state
  apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && $past(psel && !penable) |-> !pready);
  apb_ready_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && $past(psel && penable && !pready) |-> pready);

  // Egress streams
  sj_top_out_chk #(
      .Lanes(Lanes)
  ) u_enc_out_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_tvalid      (enc_out_tvalid),
      .out_tready      (enc_out_tready),
      .out_tdata       (enc_out_tdata),
      .out_tlast       (enc_out_tlast),
      .out_tuser_ctx   (enc_out_tuser_ctx),
      .out_tuser_bytes (enc_out_tuser_bytes),
      .out_tuser_error (enc_out_tuser_error),
      .out_tuser_io_end(enc_out_tuser_io_end)
  );

  sj_top_out_chk #(
      .Lanes(Lanes)
  ) u_dec_out_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_tvalid      (dec_out_tvalid),
      .out_tready      (dec_out_tready),
      .out_tdata       (dec_out_tdata),
      .out_tlast       (dec_out_tlast),
      .out_tuser_ctx   (dec_out_tuser_ctx),
      .out_tuser_bytes (dec_out_tuser_bytes),
      .out_tuser_error (dec_out_tuser_error),
      .out_tuser_io_end(dec_out_tuser_io_end)
  );

endmodule

bind sj_top sj_top_chk #(.Lanes(Lanes)) u_top_chk (.*);
