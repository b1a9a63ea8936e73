// Flop FIFO that keeps its oldest entry in entry 0, so the output leaves
// flops with no read multiplexer. Entries move down one place on a pop, and
// a push lands behind the last entry that stays.
module sj_head_fifo #(
    parameter  int Width  = 8,
    parameter  int Depth  = 4,
    localparam int CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ Width-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  logic [ Width-1:0] mem_q  [Depth];
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] stay;
  logic              push;
  logic              pop;

  assign in_ready  = (count_q != CountW'(Depth));
  assign out_valid = (count_q != '0);
  assign out_data  = mem_q[0];
  assign count     = count_q;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign stay      = count_q - CountW'(pop);

  // Fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (push && stay == CountW'(i)) begin
        mem_q[i] <= in_data;
      end else if (pop) begin
        mem_q[i] <= mem_q[(i < Depth - 1) ? i + 1 : i];
      end
    end
  end

endmodule
