// Egress byte count of a chunk of a stealing I/O, worked out over a few
// cycles before the chunk's first segment. We find where the chunk ends in its
// last unit (pos) by reducing the bytes past the first unit's end with a
// greedy shift-subtract, at most eight steps because a unit has at least 17
// bytes. The count is open + c less the bytes left open at pos, less a held
// block whose tail is not complete, plus one held earlier whose tail is.
module sj_planner_count
  import sj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cut stage
    input logic                   cut_load,
    input logic                   prep_needed,
    input logic [ UnitBytesW-1:0] unit_bytes,
    input logic [ChunkBytesW-1:0] open_plus,

    // Position of the chunk's first segment in its unit
    input logic                   in_unit,
    input logic                   exact,
    input logic [ChunkBytesW-1:0] spill,
    input logic                   past_held,
    input logic                   held_here,

    // Count
    output logic                   prep_busy,
    output logic [ChunkBytesW-1:0] eg_prep_q
);

  typedef enum logic [1:0] {
    PrepStart  = 2'd0,
    PrepDivide = 2'd1,
    PrepSum    = 2'd2,
    PrepDone   = 2'd3
  } prep_e;

  prep_e prep_q;
  logic short_prep_q;
  logic whole_prep_q;
  logic [ChunkBytesW-1:0] pos_prep_q;
  logic [7:0][UnitBytesW+7:0] div_step;
  logic div_hit;
  logic [ChunkBytesW-1:0] div_sub;
  logic [3:0] pos_low;
  logic prep_minus;
  logic prep_plus;
  logic [ChunkBytesW-1:0] eg_steal;

  assign prep_busy = prep_needed && prep_q != PrepDone;

  // Greedy shift-subtract step
  always_comb begin
    div_hit = 1'b0;
    div_sub = '0;
    for (int k = 0; k < 8; k++) begin
      div_step[k] = (UnitBytesW + 8)'(unit_bytes) << k;
      if (div_step[k] <= (UnitBytesW + 8)'(pos_prep_q)) begin
        div_hit = 1'b1;
        div_sub = div_step[k][ChunkBytesW-1:0];
      end
    end
  end

  // Count from the position
  assign pos_low = short_prep_q ? open_plus[3:0] : (whole_prep_q ? 4'd0 : pos_prep_q[3:0]);
  assign prep_minus = short_prep_q ? held_here :
      (!whole_prep_q && UnitBytesW'(pos_prep_q) >= {unit_bytes[UnitBytesW-1:4], 4'b0000});
  assign prep_plus = !short_prep_q && past_held;
  assign eg_steal = open_plus - ChunkBytesW'(pos_low) - (prep_minus ? ChunkBytesW'(16) : '0) +
                    (prep_plus ? ChunkBytesW'(16) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_q <= PrepDone;
    end else if (cut_load) begin
      prep_q <= PrepStart;
    end else if (prep_busy) begin
      unique case (prep_q)
        PrepStart:  prep_q <= in_unit ? PrepSum : PrepDivide;
        PrepDivide: prep_q <= div_hit ? PrepDivide : PrepSum;
        default:    prep_q <= PrepDone;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (prep_busy) begin
      unique case (prep_q)
        PrepStart: begin
          short_prep_q <= in_unit && !exact;
          whole_prep_q <= exact;
          pos_prep_q   <= spill;
        end
        PrepDivide: begin
          if (div_hit) begin
            pos_prep_q <= pos_prep_q - div_sub;
          end
        end
        default: begin
          eg_prep_q <= eg_steal;
        end
      endcase
    end
  end

endmodule
