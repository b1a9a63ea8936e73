// sj_head_fifo keeps the handshake and order of sj_fifo
bind sj_head_fifo sj_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (.*);

bind sj_head_fifo sj_fifo_order_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_order_chk (.*);
