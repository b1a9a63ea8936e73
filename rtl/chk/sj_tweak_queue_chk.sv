// Checks for sj_tweak_queue against a plain FIFO of its pushed entries
module sj_tweak_queue_chk #(
    parameter  int Width  = 8,
    parameter  int Depth  = 4,
    localparam int CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ Width-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ Width-1:0] out_data,
    input logic [CountW-1:0] count
);

  localparam int RingW = $clog2(Depth) + 1;

  logic [Width-1:0] ring_q        [1 << RingW];
  logic [RingW-1:0] ring_wr_q;
  logic [RingW-1:0] ring_rd_q;
  logic             pushed_q;
  logic [RingW-1:0] pushed_slot_q;
  logic [Width-1:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
      pushed_q  <= 1'b0;
    end else begin
      pushed_q <= in_valid && in_ready;
      if (in_valid && in_ready) begin
        ring_wr_q     <= ring_wr_q + 1'b1;
        pushed_slot_q <= ring_wr_q;
      end
      if (out_valid && out_ready) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pushed_q) begin
      ring_q[pushed_slot_q] <= in_data;
    end
  end

  // The data of last cycle's push is in_data until the ring has it
  assign expected = (pushed_q && (ring_rd_q == pushed_slot_q)) ? in_data : ring_q[ring_rd_q];

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));

  empty_means_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) == !out_valid);

  count_matches_entries :
  assert property (@(posedge clk) disable iff (!rst_n) RingW'(ring_wr_q - ring_rd_q) == RingW'(count));

  head_is_oldest_entry :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == expected);

endmodule

bind sj_tweak_queue sj_tweak_queue_chk #(
    .Width(Width),
    .Depth(Depth)
) u_tweak_queue_chk (.*);
