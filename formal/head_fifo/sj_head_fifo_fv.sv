// Formal harness for sj_head_fifo: order, no loss or duplication, exact occupancy
module sj_head_fifo_fv #(
    parameter  int Depth  = 4,
    parameter  int Width  = 2,
    localparam int CountW = $clog2(Depth + 1),
    localparam int HeldW  = $clog2(Depth + 2)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [Width-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic              in_ready;
  logic              out_valid;
  logic [ Width-1:0] out_data;
  logic [CountW-1:0] count;
  logic [ HeldW-1:0] held;
  logic              tracking;
  logic [ HeldW-1:0] ahead;
  logic [ Width-1:0] tracked;
  logic              tracked_pop;
  logic              stalled_q;
  logic [ Width-1:0] stalled_data_q;
  logic              start_q = 1'b1;

  // Reset in the first cycle
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
  end

  sj_head_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  sj_track_fv #(
      .Lanes   (1),
      .Width   (Width),
      .Capacity(Depth)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_count (in_valid && in_ready),
      .push_data  (in_data),
      .pop_count  (out_valid && out_ready),
      .pop_data   (out_data),
      .pick       (pick),
      .pick_lane  (1'b0),
      .held       (held),
      .tracking   (tracking),
      .ahead      (ahead),
      .tracked    (tracked),
      .tracked_pop(tracked_pop)
  );

  // Occupancy as seen at the ports
  always_comb begin
    if (rst_n) begin
      count_exact : assert (HeldW'(count) == held);
      ready_until_full : assert (in_ready == (held < HeldW'(Depth)));
      valid_when_held : assert (out_valid == (held != '0));
    end
  end

  // Output held while stalled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_data_q <= out_data;
  end

  always_comb begin
    if (rst_n) begin
      output_held_while_stalled : assert (!stalled_q || (out_valid && out_data == stalled_data_q));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      full_with_tracked : cover (tracking && held == HeldW'(Depth));
      tracked_leaves_when_full : cover (tracked_pop && in_valid && held == HeldW'(Depth));
      stalled_when_full : cover (stalled_q && held == HeldW'(Depth));
    end
  end

endmodule
