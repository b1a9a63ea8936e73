// Formal harness for sj_ready_skid: order, no loss or duplication, ready from state
module sj_ready_skid_fv #(
    parameter int Width = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [Width-1:0] in_data,
    input logic             out_ready
);

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;
  logic             push;
  logic             pop;
  logic [      1:0] held_q;
  logic [Width-1:0] held_data_q;
  logic             stalled_q;
  logic [Width-1:0] stalled_data_q;
  logic             start_q = 1'b1;

  // Reset in the first cycle
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
  end

  sj_ready_skid #(
      .Width(Width)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Beats held, and the value of the one that waits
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

  // Ready follows the shadow count alone, so it cannot see this cycle's
  // out_ready or in_valid.
  always_comb begin
    if (rst_n) begin
      occupancy_bound : assert (held_q <= 2'd1);
      ready_when_empty : assert (in_ready == (held_q == '0));
      valid_with_beat : assert (out_valid == (held_q != '0 || in_valid));
      passes_through_when_empty : assert (!(held_q == '0 && in_valid) || out_data == in_data);
      held_beat_first : assert (held_q == '0 || out_data == held_data_q);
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
      beat_passes_through : cover (held_q == '0 && in_valid && out_ready);
      beat_waits_while_stalled : cover (stalled_q && held_q != '0 && in_valid);
      held_beat_leaves : cover (held_q != '0 && in_valid && out_ready);
    end
  end

endmodule
