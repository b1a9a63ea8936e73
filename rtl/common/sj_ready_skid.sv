// One-entry skid buffer that registers ready only. A beat passes straight
// through while the entry is empty, and a beat the output does not take waits
// in the entry, so in_ready never depends on out_ready in the same cycle.
module sj_ready_skid #(
    parameter int Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  logic             held_valid_q;
  logic [Width-1:0] held_data_q;

  assign in_ready  = !held_valid_q;
  assign out_valid = held_valid_q || in_valid;
  assign out_data  = held_valid_q ? held_data_q : in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !held_valid_q) begin
      held_data_q <= in_data;
    end
  end

endmodule
