// Flop FIFO whose write data comes one cycle after its push. The push and
// the count work as in sj_fifo, the entry is stored on the next cycle, and
// the head is kept in a register of its own so that out_data leaves a flop.
// A head that was pushed last cycle is taken from in_data instead.
module sj_tweak_queue #(
    parameter  int Width  = 8,
    parameter  int Depth  = 4,
    localparam int PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ Width-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ Width-1:0] out_data,
    output logic [CountW-1:0] count
);

  logic [ Width-1:0] mem_q        [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              late_valid_q;
  logic [  PtrW-1:0] late_ptr_q;
  logic [ Width-1:0] head_q;
  logic              head_late_q;
  logic [  PtrW-1:0] second_ptr;
  logic [ Width-1:0] second_data;
  logic              push;
  logic              pop;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      next_ptr = '0;
    end else begin
      next_ptr = ptr + 1'b1;
    end
  endfunction

  assign in_ready  = (count_q != CountW'(Depth));
  assign out_valid = (count_q != '0);
  assign count     = count_q;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      late_valid_q <= 1'b0;
      late_ptr_q   <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
      late_valid_q <= push;
      if (push) begin
        late_ptr_q <= wr_ptr_q;
      end
    end
  end

  // The head select has no reset, because the asynchronous reset flop is too
  // slow for its path through out_data to the ports. It loads in every cycle,
  // and the push that makes the queue non-empty sets it, so no value from
  // before that push is ever used.
  always_ff @(posedge clk) begin
    head_late_q <= push && (count_q == CountW'(pop));
  end

  // Storage
  always_ff @(posedge clk) begin
    if (late_valid_q) begin
      mem_q[late_ptr_q] <= in_data;
    end
  end

  // Head register. The entry behind the head may be the one being stored
  // this cycle, so it is taken from in_data in that case.
  assign second_ptr  = next_ptr(rd_ptr_q);
  assign second_data = (late_valid_q && (late_ptr_q == second_ptr)) ? in_data : mem_q[second_ptr];
  assign out_data    = head_late_q ? in_data : head_q;

  always_ff @(posedge clk) begin
    head_q <= pop ? second_data : out_data;
  end

endmodule
