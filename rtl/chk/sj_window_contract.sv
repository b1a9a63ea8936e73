// Chunk buffer window contract, chunk buffer to repacker
`include "sj_contract.svh"

module sj_window_contract
  import sj_pkg::*;
#(
    parameter  bit Assume = 1'b0,
    parameter  int Lanes  = 1,
    localparam int BeatW  = Lanes * BlockW
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]            cbuf_rpk_count,
    input logic [1:0][BeatW-1:0] cbuf_rpk_data,
    input logic [1:0]            cbuf_rpk_failed,
    input logic [1:0]            cbuf_rpk_last,
    input logic [1:0]            rpk_cbuf_pop
);

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic             failed;
    logic             last;
  } beat_t;

  beat_t [1:0] shown;
  beat_t [1:0] shown_q;
  logic  [1:0] kept_q;
  logic  [1:0] pop_q;
  logic  [1:0] shift_ok;

  for (genvar i = 0; i < 2; i++) begin : g_shown
    assign shown[i] = '{
            data: cbuf_rpk_data[i],
            failed: cbuf_rpk_failed[i],
            last: cbuf_rpk_last[i]
        };
  end

  // Beats left in the window after this cycle's pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= '0;
      pop_q  <= '0;
    end else begin
      kept_q <= (rpk_cbuf_pop <= cbuf_rpk_count) ? cbuf_rpk_count - rpk_cbuf_pop : '0;
      pop_q  <= rpk_cbuf_pop;
    end
  end

  always_ff @(posedge clk) begin
    shown_q <= shown;
  end

  // A beat that stays moves down by the number popped, unchanged
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      shift_ok[i] = 1'b1;
      if (2'(i) < kept_q && 32'(i) + 32'(pop_q) < 2) begin
        shift_ok[i] = shown[i] == shown_q[32'(i)+32'(pop_q)];
      end
    end
  end

  // Properties
  `SJ_CONTRACT(window_keeps_unpopped, cbuf_rpk_count >= kept_q)
  `SJ_CONTRACT(window_shifts_in_order, shift_ok == 2'b11)

endmodule
