// Formal harness for sj_rec_wbuf: a read sees the newest write to its context
module sj_rec_wbuf_fv
  import sj_pkg::*;
#(
    parameter  int Entries       = 2,
    parameter  bit LateHitSelect = 1'b0,
    parameter  int NumCtx        = 4,
    parameter  int Width         = 4,
    localparam int IndexW        = $clog2(NumCtx)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic [ CtxW-1:0] wr_ctx,
    input logic [Width-1:0] wr_data,
    input logic             rd_en,
    input logic [ CtxW-1:0] rd_ctx,
    input logic             rd_consume
);

  logic              wr_ready;
  logic [ Width-1:0] rd_data;
  logic              snoop_valid;
  logic [  CtxW-1:0] snoop_ctx;
  logic [ Width-1:0] snoop_data;
  logic              wr_fire;
  logic [IndexW-1:0] wr_index;
  logic [IndexW-1:0] rd_index;
  logic              start_q = 1'b1;

  // Reset in the first cycle, contexts in range
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_n);
    end
    assume (32'(wr_ctx) < NumCtx);
    assume (32'(rd_ctx) < NumCtx);
  end

  sj_rec_wbuf #(
      .Width        (Width),
      .NumCtx       (NumCtx),
      .Entries      (Entries),
      .LateHitSelect(LateHitSelect)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_ctx     (wr_ctx),
      .wr_data    (wr_data),
      .rd_en      (rd_en),
      .rd_ctx     (rd_ctx),
      .rd_data    (rd_data),
      .rd_consume (rd_consume),
      .snoop_valid(snoop_valid),
      .snoop_ctx  (snoop_ctx),
      .snoop_data (snoop_data)
  );

  assign wr_fire  = wr_valid && wr_ready;
  assign wr_index = IndexW'(wr_ctx);
  assign rd_index = IndexW'(rd_ctx);

  // Shadow of every record, and which have been written since reset
  logic [ Width-1:0] shadow_q     [NumCtx];
  logic [NumCtx-1:0] written_q;
  logic              held_q;
  logic              known_q;
  logic [IndexW-1:0] held_index_q;
  logic [ Width-1:0] expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (wr_fire) begin
      written_q[wr_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      shadow_q[wr_index] <= wr_data;
    end
  end

  // Expected read result, following later writes while it is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      known_q      <= 1'b0;
      held_index_q <= '0;
    end else if (rd_en) begin
      held_q       <= 1'b1;
      known_q      <= written_q[rd_index] || (wr_fire && wr_index == rd_index);
      held_index_q <= rd_index;
    end else if (rd_consume) begin
      held_q  <= 1'b0;
      known_q <= 1'b0;
    end else if (held_q && wr_fire && wr_index == held_index_q) begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      expect_q <= (wr_fire && wr_index == rd_index) ? wr_data : shadow_q[rd_index];
    end else if (held_q && wr_fire && wr_index == held_index_q) begin
      expect_q <= wr_data;
    end
  end

  always_comb begin
    if (rst_n) begin
      write_never_waits : assert (wr_ready);
      read_sees_newest : assert (!known_q || rd_data == expect_q);
      snoop_repeats_write :
      assert (snoop_valid == wr_fire && (!wr_fire || (snoop_ctx == wr_ctx && snoop_data == wr_data)));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      read_hits_buffer : cover (rd_en && dut.entry_valid_q[0] && dut.entry_index_q[0] == rd_index);
      read_meets_two_writes :
      cover (rd_en && dut.entry_valid_q[0] && dut.entry_index_q[0] == rd_index && wr_fire &&
             wr_index == rd_index);
      held_read_follows_write :
      cover (known_q && held_q && !rd_en && wr_fire && wr_index == held_index_q);
    end
  end

endmodule
