// Checks for sj_ing_port
module sj_ing_port_chk
  import sj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_tready,
    input logic filling_q,
    input logic bubble_q,
    input logic fill,
    input logic accept,
    input logic hdrq_in_valid,
    input logic hdrq_in_ready,
    input logic ing_reg_err_valid,
    input logic beat_valid_q,
    input logic port_cbuf_reserve
);

  header_queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) hdrq_in_valid |-> hdrq_in_ready);

  port_closed_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n) filling_q |-> !s_tready);

  port_closed_in_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) bubble_q |-> !port_cbuf_reserve);

  fill_and_accept_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill && accept));

  every_reserve_registers_a_beat :
  assert property (@(posedge clk) disable iff (!rst_n) port_cbuf_reserve |=> beat_valid_q);

  error_follows_a_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ing_reg_err_valid |-> $past(accept));

endmodule

bind sj_ing_port sj_ing_port_chk u_ing_port_chk (.*);
