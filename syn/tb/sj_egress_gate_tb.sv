// Gate-level reset check of sj_egress. The netlist starts from unknown state
// with unknown data inputs, and every control output must be known from the
// second cycle of reset on. One 16-byte chunk then goes through, so a netlist
// that does not clock cannot pass.
`timescale 1ns / 10ps
module sj_egress_gate_tb;
  import sj_pkg::*;

  localparam int Lanes = `SJ_LANES;
  localparam int BeatW = Lanes * BlockW;
  localparam int CreditW = $clog2(Lanes + 1);
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 16;
  localparam int DrainCycles = 100;
  localparam logic [CtxW-1:0] Ctx = 8'h2a;
  localparam logic [BlockW-1:0] Pattern = 128'h0f1e2d3c_4b5a6978_8796a5b4_c3d2e1f0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Lanes-1:0] seq_eg_valid = '0;
  logic [Lanes*$bits(seq_piece_t)-1:0] seq_eg_piece = 'x;
  logic cts_eg_valid = 1'b0;
  logic [$bits(out_piece_t)-1:0] cts_eg_piece = 'x;
  logic [CreditW-1:0] eg_seq_credit;
  logic ctx_eg_hdr_valid = 1'b0;
  logic eg_ctx_hdr_ready;
  logic [$bits(eg_hdr_t)-1:0] ctx_eg_hdr = 'x;
  logic m_tvalid;
  logic m_tready = 1'b0;
  logic [BeatW-1:0] m_tdata;
  logic m_tlast;
  logic [CtxW-1:0] m_tuser_ctx;
  logic [ChunkBytesW-1:0] m_tuser_bytes;
  logic m_tuser_error;
  logic m_tuser_io_end;
  logic eg_ctx_free_valid;
  logic [CtxW-1:0] eg_ctx_free_ctx;

  sj_egress u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_eg_valid     (seq_eg_valid),
      .seq_eg_piece     (seq_eg_piece),
      .eg_seq_credit    (eg_seq_credit),
      .cts_eg_valid     (cts_eg_valid),
      .cts_eg_piece     (cts_eg_piece),
      .ctx_eg_hdr_valid (ctx_eg_hdr_valid),
      .eg_ctx_hdr_ready (eg_ctx_hdr_ready),
      .ctx_eg_hdr       (ctx_eg_hdr),
      .m_tvalid         (m_tvalid),
      .m_tready         (m_tready),
      .m_tdata          (m_tdata),
      .m_tlast          (m_tlast),
      .m_tuser_ctx      (m_tuser_ctx),
      .m_tuser_bytes    (m_tuser_bytes),
      .m_tuser_error    (m_tuser_error),
      .m_tuser_io_end   (m_tuser_io_end),
      .eg_ctx_free_valid(eg_ctx_free_valid),
      .eg_ctx_free_ctx  (eg_ctx_free_ctx)
  );

  always #1 clk = !clk;

  // Control outputs, sampled away from the clock edge
  logic [CreditW+2:0] control;
  assign control = {eg_seq_credit, eg_ctx_hdr_ready, m_tvalid, eg_ctx_free_valid};

  int checks = 0;
  int beats = 0;
  int frees = 0;
  int credits = 0;
  seq_piece_t piece;
  eg_hdr_t header;

  task automatic fail(string message);
    $display("FAIL sj_egress_gate: %s at %0t ns", message, $time);
    $fatal(1);
  endtask

  initial begin
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(negedge clk);
      m_tready = 1'($urandom);
    end

    // One chunk of one full piece that ends its I/O
    m_tready = 1'b1;
    header.ctx = Ctx;
    header.bytes = ChunkBytesW'(16);
    header.io_end = 1'b1;
    ctx_eg_hdr_valid = 1'b1;
    ctx_eg_hdr = header;
    do @(posedge clk); while (!eg_ctx_hdr_ready);
    @(negedge clk);
    ctx_eg_hdr_valid = 1'b0;
    ctx_eg_hdr = 'x;
    piece.data = Pattern;
    piece.bytes = PieceBytesW'(16);
    piece.ctx = Ctx;
    piece.fail = 1'b0;
    piece.chunk_last = 1'b1;
    piece.hold = 1'b0;
    piece.tail = 1'b0;
    piece.recomb = 1'b0;
    seq_eg_valid = Lanes'(1);
    seq_eg_piece = '0;
    seq_eg_piece[$bits(seq_piece_t)-1:0] = piece;
    @(negedge clk);
    seq_eg_valid = '0;
    seq_eg_piece = 'x;
    repeat (DrainCycles) @(negedge clk);

    if (beats != 1) fail($sformatf("%0d beats left egress", beats));
    if (frees != 1) fail($sformatf("%0d context frees", frees));
    if (credits != 1) fail($sformatf("%0d credits returned", credits));
    $display("PASS sj_egress_gate (%0d checks)", checks);
    $finish;
  end

  // Output beats, frees and credits
  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      beats++;
      checks++;
      if (m_tdata[BlockW-1:0] !== Pattern || m_tuser_ctx !== Ctx || m_tlast !== 1'b1 ||
          m_tuser_bytes !== ChunkBytesW'(16) || m_tuser_error !== 1'b0 ||
          m_tuser_io_end !== 1'b1) begin
        fail("beat does not match the piece sent");
      end
    end
    if (rst_n && eg_ctx_free_valid) begin
      frees++;
      checks++;
      if (eg_ctx_free_ctx !== Ctx) fail("freed the wrong context");
    end
    if (rst_n) begin
      credits += int'(eg_seq_credit);
    end
  end

  always @(negedge clk) begin
    if ($time > 2) begin
      checks++;
      if ($isunknown(control)) begin
        fail($sformatf("control outputs %b, reset %b", control, rst_n));
      end
    end
  end

endmodule
