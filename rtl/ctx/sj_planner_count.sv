// Egress byte count of a stealing chunk that runs past its first unit's end,
// worked out beside the chunk's later segments from the place of its first
// one. We find where the chunk ends in its last unit (pos) by reducing the
// bytes past the first unit's end with a greedy shift-subtract, at most eight
// steps because a unit has at least 17 bytes. The count is open + c less the
// bytes left open at pos, less a held block whose tail is not complete, plus
// one held earlier whose tail is.
module sj_planner_count
  import sj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // First segment of the chunk, on offer and pushed in this cycle
    input logic                   count_load,
    input logic                   count_start,
    input logic [ChunkBytesW-1:0] open_plus,
    input logic                   io_end,
    input logic [ChunkBytesW-1:0] spill,
    input logic                   past_held,

    // The cut stage keeps the chunk's record until the count is taken
    input logic [UnitBytesW-1:0] unit_bytes,

    // Count
    output logic                   count_busy,
    output logic                   count_valid,
    output logic [ChunkBytesW-1:0] count_bytes,
    output logic                   count_io_end,
    input  logic                   count_take
);

  typedef enum logic [1:0] {
    CountIdle   = 2'd0,
    CountDivide = 2'd1,
    CountSum    = 2'd2
  } count_e;

  count_e count_q;
  logic past_held_q;
  logic io_end_q;
  logic [ChunkBytesW-1:0] open_plus_q;
  logic [ChunkBytesW-1:0] pos_q;
  logic [7:0][UnitBytesW+7:0] div_step;
  logic div_hit;
  logic [ChunkBytesW-1:0] div_sub;
  logic count_minus;

  assign count_busy   = count_q != CountIdle;
  assign count_valid  = count_q == CountSum;
  assign count_io_end = io_end_q;

  // Greedy shift-subtract step
  always_comb begin
    div_hit = 1'b0;
    div_sub = '0;
    for (int k = 0; k < 8; k++) begin
      div_step[k] = (UnitBytesW + 8)'(unit_bytes) << k;
      if (div_step[k] <= (UnitBytesW + 8)'(pos_q)) begin
        div_hit = 1'b1;
        div_sub = div_step[k][ChunkBytesW-1:0];
      end
    end
  end

  // Count from the position
  assign count_minus = UnitBytesW'(pos_q) >= {unit_bytes[UnitBytesW-1:4], 4'b0000};
  assign count_bytes = open_plus_q - ChunkBytesW'(pos_q[3:0]) -
                       (count_minus ? ChunkBytesW'(16) : '0) +
                       (past_held_q ? ChunkBytesW'(16) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= CountIdle;
    end else if (count_start) begin
      count_q <= CountDivide;
    end else begin
      unique case (count_q)
        CountDivide: begin
          if (!div_hit) begin
            count_q <= CountSum;
          end
        end
        // The count waits here until the planner has queued its header
        CountSum: begin
          if (count_take) begin
            count_q <= CountIdle;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // The place loads while the first segment is on offer, so that push does
  // not fan out to these flops. Only the state waits for the push.
  always_ff @(posedge clk) begin
    if (count_load) begin
      past_held_q <= past_held;
      io_end_q    <= io_end;
      open_plus_q <= open_plus;
      pos_q       <= spill;
    end else if (count_q == CountDivide && div_hit) begin
      pos_q <= pos_q - div_sub;
    end
  end

endmodule
