// Shadow of the parked held blocks, for the stealing unit's contracts
module sj_parked_shadow
  import sj_pkg::*;
#(
    parameter  int Lanes  = 1,
    parameter  int NumCtx = 64,
    localparam int IndexW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int LaneW  = (Lanes > 1) ? $clog2(Lanes) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic       [Lanes-1:0] seq_cts_valid,
    input seq_piece_t [Lanes-1:0] seq_cts_piece,

    output logic                    hold_seen,
    output logic                    tail_seen,
    output seq_piece_t              tail_piece,
    output logic                    found,
    output logic       [BlockW-1:0] found_data,
    output logic                    found_fail
);

  // Held block and tail of this cycle
  logic [LaneW-1:0] hold_lane;
  logic [IndexW-1:0] hold_index;
  logic [BlockW-1:0] hold_data;
  logic hold_fail;
  logic [LaneW-1:0] tail_lane;
  logic [IndexW-1:0] tail_index;

  always_comb begin
    hold_seen  = 1'b0;
    hold_lane  = '0;
    hold_index = '0;
    hold_data  = '0;
    hold_fail  = 1'b0;
    tail_seen  = 1'b0;
    tail_lane  = '0;
    tail_index = '0;
    tail_piece = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (seq_cts_valid[lane] && seq_cts_piece[lane].hold) begin
        hold_seen  = 1'b1;
        hold_lane  = LaneW'(lane);
        hold_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        hold_data  = seq_cts_piece[lane].data;
        hold_fail  = seq_cts_piece[lane].fail;
      end
      if (seq_cts_valid[lane] && seq_cts_piece[lane].tail) begin
        tail_seen  = 1'b1;
        tail_lane  = LaneW'(lane);
        tail_index = seq_cts_piece[lane].ctx[IndexW-1:0];
        tail_piece = seq_cts_piece[lane];
      end
    end
  end

  // Parked held blocks in stream order. A hold on an earlier lane of the
  // tail's own group belongs to that tail.
  logic [NumCtx-1:0] held_valid_q;
  logic [NumCtx-1:0][BlockW-1:0] held_data_q;
  logic [NumCtx-1:0] held_fail_q;
  logic hold_before_tail;
  logic hold_after_tail;

  assign hold_before_tail = hold_seen && tail_seen && (hold_index == tail_index)
      && (hold_lane < tail_lane);
  assign hold_after_tail = hold_seen && !hold_before_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      if (tail_seen) begin
        held_valid_q[tail_index] <= 1'b0;
      end
      if (hold_after_tail) begin
        held_valid_q[hold_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_after_tail) begin
      held_data_q[hold_index] <= hold_data;
      held_fail_q[hold_index] <= hold_fail;
    end
  end

  // Parked block of this cycle's tail
  always_comb begin
    found = held_valid_q[tail_index];
    found_data = held_data_q[tail_index];
    found_fail = held_fail_q[tail_index];
    if (hold_before_tail) begin
      found = 1'b1;
      found_data = hold_data;
      found_fail = hold_fail;
    end
  end

endmodule
