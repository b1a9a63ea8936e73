// Handshake checks for sj_ready_skid
module sj_ready_skid_chk #(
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

  output_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  passes_through_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready |-> out_valid && out_data == in_data);

  // A beat taken and not passed on is the next one out
  taken_beat_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready && !out_ready |=> !in_ready && out_valid && out_data == $past(
      in_data
  ));

  empty_after_output_takes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |=> in_ready);

endmodule

bind sj_ready_skid sj_ready_skid_chk #(.Width(Width)) u_ready_skid_chk (.*);
