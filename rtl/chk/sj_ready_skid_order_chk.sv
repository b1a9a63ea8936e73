// Reference entry for sj_ready_skid: every beat leaves once, in order, unchanged
module sj_ready_skid_order_chk #(
    parameter int Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [Width-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data
);

  logic [      1:0] held_q;
  logic [Width-1:0] held_data_q;
  logic             push;
  logic             pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !pop) begin
      held_data_q <= in_data;
    end
  end

  occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= 2'd1);

  ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held_q == '0));

  valid_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_q != '0 || in_valid));

  held_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n) held_q != '0 |-> out_data == held_data_q);

endmodule

bind sj_ready_skid sj_ready_skid_order_chk #(.Width(Width)) u_ready_skid_order_chk (.*);
