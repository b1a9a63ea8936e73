// Top-level test of a build's netlist (Icarus) or RTL (Verilator).
// The design starts from unknown state with unknown data inputs, and every
// control output must be known from the second cycle of reset on. We then
// unwrap one XTS-AES-128 key into slot 0 and send one chunk each way, and
// compare the egress with the OpenSSL values of sj_top_gate_vectors.cpp.
`timescale 1ns / 10ps
module sj_top_gate_tb
  import sj_pkg::*;
#(
    parameter int Lanes    = 1,
    parameter int NumSlots = 32,
    parameter int NumCtx   = 64,
    parameter int NumNs    = 8,
    parameter bit Netlist  = 1'b0
);
  localparam int BeatW = Lanes * BlockW;
  localparam int BeatBytes = BeatW / 8;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 8;
  localparam int PollLimit = 4000;
  localparam int EgressLimit = 400;

  // Vector file layout, one byte per line
  localparam int KekBytes = 32;
  localparam int WrapBytes = 40;
  localparam int ChunkBytes = 32;
  localparam int KekAt = 0;
  localparam int WrapAt = KekAt + KekBytes;
  localparam int EncUnitAt = WrapAt + WrapBytes;
  localparam int EncInAt = EncUnitAt + 8;
  localparam int EncOutAt = EncInAt + ChunkBytes;
  localparam int DecUnitAt = EncOutAt + ChunkBytes;
  localparam int DecInAt = DecUnitAt + 8;
  localparam int DecOutAt = DecInAt + ChunkBytes;
  localparam int VectorBytes = DecOutAt + ChunkBytes;

  // Registers
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h014;
  localparam logic [ApbAddrW-1:0] RegNsSel = 12'h020;
  localparam logic [ApbAddrW-1:0] RegNsCfg = 12'h024;
  localparam logic [ApbAddrW-1:0] RegNsUnit = 12'h028;
  localparam logic [ApbAddrW-1:0] RegNsFirstLo = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegNsFirstHi = 12'h030;
  localparam logic [ApbAddrW-1:0] RegNsLastLo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegNsLastHi = 12'h038;
  localparam logic [ApbAddrW-1:0] RegNsCmd = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegKeyWrap0 = 12'h080;
  localparam logic [ApbAddrW-1:0] RegKeyLen = 12'h0C8;
  localparam logic [ApbAddrW-1:0] RegSlotCmd = 12'h0CC;
  localparam logic [ApbAddrW-1:0] RegLoadStatus = 12'h0D0;
  localparam logic [ApbAddrW-1:0] RegSlotSel = 12'h0D8;
  localparam logic [ApbAddrW-1:0] RegSlotState = 12'h0DC;
  localparam logic [ApbAddrW-1:0] RegCtxSel = 12'h100;
  localparam logic [ApbAddrW-1:0] RegCtxState = 12'h104;

  // Namespace 0: linear, one key (slot 0) for units 0 to 0xFFFF of 32 bytes
  localparam logic [31:0] NsCfg = {2'b0, 6'd43, 4'b0, 4'd0, 8'd0, 6'b0, 1'b1, 1'b0};
  localparam logic [31:0] NsUnitBytes = 32'd32;
  localparam logic [31:0] NsLast = 32'h0000_FFFF;
  localparam logic [7:0] Slot = 8'd0;
  localparam logic [31:0] SlotLoad = 32'h0000_1000;
  localparam logic [CtxW-1:0] EncCtx = 8'd3;
  localparam logic [CtxW-1:0] DecCtx = 8'd5;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  logic enc_in_tvalid = 1'b0;
  logic enc_in_tready;
  logic [BeatW-1:0] enc_in_tdata = 'x;
  logic enc_in_tlast = 1'bx;
  logic [CtxW-1:0] enc_in_tuser_ctx = 'x;
  logic [ChunkBytesW-1:0] enc_in_tuser_bytes = 'x;
  logic enc_out_tvalid;
  logic enc_out_tready = 1'b0;
  logic [BeatW-1:0] enc_out_tdata;
  logic enc_out_tlast;
  logic [CtxW-1:0] enc_out_tuser_ctx;
  logic [ChunkBytesW-1:0] enc_out_tuser_bytes;
  logic enc_out_tuser_error;
  logic enc_out_tuser_io_end;

  logic dec_in_tvalid = 1'b0;
  logic dec_in_tready;
  logic [BeatW-1:0] dec_in_tdata = 'x;
  logic dec_in_tlast = 1'bx;
  logic [CtxW-1:0] dec_in_tuser_ctx = 'x;
  logic [ChunkBytesW-1:0] dec_in_tuser_bytes = 'x;
  logic dec_out_tvalid;
  logic dec_out_tready = 1'b0;
  logic [BeatW-1:0] dec_out_tdata;
  logic dec_out_tlast;
  logic [CtxW-1:0] dec_out_tuser_ctx;
  logic [ChunkBytesW-1:0] dec_out_tuser_bytes;
  logic dec_out_tuser_error;
  logic dec_out_tuser_io_end;

  logic desc_valid = 1'b0;
  logic desc_ready;
  logic [CtxW-1:0] desc_ctx = 'x;
  logic [NsW-1:0] desc_ns = 'x;
  logic desc_dir = 1'bx;
  logic [UnitW-1:0] desc_unit = 'x;
  logic [BlockIdxW-1:0] desc_block = 'x;
  logic [IoBytesW-1:0] desc_bytes = 'x;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'bx;
  logic [ApbAddrW-1:0] paddr = 'x;
  logic [ApbDataW-1:0] pwdata = 'x;
  logic [ApbDataW/8-1:0] pstrb = 'x;
  logic [2:0] pprot = 'x;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  logic [KeyW-1:0] rot_kek = 'x;
  logic rot_kek_valid = 1'b0;
  logic irq;

  // A netlist has its build's parameters fixed by synthesis
  if (Netlist) begin : g_netlist
    sj_top u_dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .enc_in_tvalid       (enc_in_tvalid),
        .enc_in_tready       (enc_in_tready),
        .enc_in_tdata        (enc_in_tdata),
        .enc_in_tlast        (enc_in_tlast),
        .enc_in_tuser_ctx    (enc_in_tuser_ctx),
        .enc_in_tuser_bytes  (enc_in_tuser_bytes),
        .enc_out_tvalid      (enc_out_tvalid),
        .enc_out_tready      (enc_out_tready),
        .enc_out_tdata       (enc_out_tdata),
        .enc_out_tlast       (enc_out_tlast),
        .enc_out_tuser_ctx   (enc_out_tuser_ctx),
        .enc_out_tuser_bytes (enc_out_tuser_bytes),
        .enc_out_tuser_error (enc_out_tuser_error),
        .enc_out_tuser_io_end(enc_out_tuser_io_end),
        .dec_in_tvalid       (dec_in_tvalid),
        .dec_in_tready       (dec_in_tready),
        .dec_in_tdata        (dec_in_tdata),
        .dec_in_tlast        (dec_in_tlast),
        .dec_in_tuser_ctx    (dec_in_tuser_ctx),
        .dec_in_tuser_bytes  (dec_in_tuser_bytes),
        .dec_out_tvalid      (dec_out_tvalid),
        .dec_out_tready      (dec_out_tready),
        .dec_out_tdata       (dec_out_tdata),
        .dec_out_tlast       (dec_out_tlast),
        .dec_out_tuser_ctx   (dec_out_tuser_ctx),
        .dec_out_tuser_bytes (dec_out_tuser_bytes),
        .dec_out_tuser_error (dec_out_tuser_error),
        .dec_out_tuser_io_end(dec_out_tuser_io_end),
        .desc_valid          (desc_valid),
        .desc_ready          (desc_ready),
        .desc_ctx            (desc_ctx),
        .desc_ns             (desc_ns),
        .desc_dir            (desc_dir),
        .desc_unit           (desc_unit),
        .desc_block          (desc_block),
        .desc_bytes          (desc_bytes),
        .psel                (psel),
        .penable             (penable),
        .pwrite              (pwrite),
        .paddr               (paddr),
        .pwdata              (pwdata),
        .pstrb               (pstrb),
        .pprot               (pprot),
        .prdata              (prdata),
        .pready              (pready),
        .pslverr             (pslverr),
        .rot_kek             (rot_kek),
        .rot_kek_valid       (rot_kek_valid),
        .irq                 (irq)
    );
  end else begin : g_rtl
    sj_top #(
        .Lanes   (Lanes),
        .NumSlots(NumSlots),
        .NumCtx  (NumCtx),
        .NumNs   (NumNs)
    ) u_dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .enc_in_tvalid       (enc_in_tvalid),
        .enc_in_tready       (enc_in_tready),
        .enc_in_tdata        (enc_in_tdata),
        .enc_in_tlast        (enc_in_tlast),
        .enc_in_tuser_ctx    (enc_in_tuser_ctx),
        .enc_in_tuser_bytes  (enc_in_tuser_bytes),
        .enc_out_tvalid      (enc_out_tvalid),
        .enc_out_tready      (enc_out_tready),
        .enc_out_tdata       (enc_out_tdata),
        .enc_out_tlast       (enc_out_tlast),
        .enc_out_tuser_ctx   (enc_out_tuser_ctx),
        .enc_out_tuser_bytes (enc_out_tuser_bytes),
        .enc_out_tuser_error (enc_out_tuser_error),
        .enc_out_tuser_io_end(enc_out_tuser_io_end),
        .dec_in_tvalid       (dec_in_tvalid),
        .dec_in_tready       (dec_in_tready),
        .dec_in_tdata        (dec_in_tdata),
        .dec_in_tlast        (dec_in_tlast),
        .dec_in_tuser_ctx    (dec_in_tuser_ctx),
        .dec_in_tuser_bytes  (dec_in_tuser_bytes),
        .dec_out_tvalid      (dec_out_tvalid),
        .dec_out_tready      (dec_out_tready),
        .dec_out_tdata       (dec_out_tdata),
        .dec_out_tlast       (dec_out_tlast),
        .dec_out_tuser_ctx   (dec_out_tuser_ctx),
        .dec_out_tuser_bytes (dec_out_tuser_bytes),
        .dec_out_tuser_error (dec_out_tuser_error),
        .dec_out_tuser_io_end(dec_out_tuser_io_end),
        .desc_valid          (desc_valid),
        .desc_ready          (desc_ready),
        .desc_ctx            (desc_ctx),
        .desc_ns             (desc_ns),
        .desc_dir            (desc_dir),
        .desc_unit           (desc_unit),
        .desc_block          (desc_block),
        .desc_bytes          (desc_bytes),
        .psel                (psel),
        .penable             (penable),
        .pwrite              (pwrite),
        .paddr               (paddr),
        .pwdata              (pwdata),
        .pstrb               (pstrb),
        .pprot               (pprot),
        .prdata              (prdata),
        .pready              (pready),
        .pslverr             (pslverr),
        .rot_kek             (rot_kek),
        .rot_kek_valid       (rot_kek_valid),
        .irq                 (irq)
    );
  end

  always #1 clk = !clk;

  logic [7:0] vectors[VectorBytes];
  logic [7:0] control;
  logic [6:0] reset_low;
  assign control = {
    enc_in_tready, dec_in_tready, enc_out_tvalid, dec_out_tvalid, desc_ready, pready, pslverr, irq
  };
  assign reset_low = {
    enc_in_tready, dec_in_tready, enc_out_tvalid, dec_out_tvalid, desc_ready, pready, irq
  };

  int checks = 0;
  int cycles = 0;
  bit no_reset = 1'b0;
  bit in_reset = 1'b0;
  logic [BeatW-1:0] enc_beats[$];
  logic [BeatW-1:0] dec_beats[$];
  logic [ApbDataW-1:0] read_data;
  logic read_error;

  task automatic fail(string message);
    $display("FAIL sj_top_gate: %s at cycle %0d", message, cycles);
    $fatal(1);
  endtask

  // Inputs change at the falling edge and are sampled half a cycle later,
  // ahead of the rising edge that takes them
  task automatic drive_point();
    @(negedge clk);
  endtask

  task automatic sample_point();
    @(negedge clk);
    #0.5;
  endtask

  function automatic logic [BeatW-1:0] vector_beat(int at);
    logic [BeatW-1:0] beat;
    for (int i = 0; i < BeatBytes; i++) beat[8*i+:8] = vectors[at+i];
    return beat;
  endfunction

  function automatic logic [UnitW-1:0] vector_unit(int at);
    logic [UnitW-1:0] unit;
    for (int i = 0; i < 8; i++) unit[8*i+:8] = vectors[at+i];
    return unit;
  endfunction

  // APB transfer with its one wait state
  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] data);
    int waited;
    drive_point();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 'x;
    pstrb = write ? 4'hF : 4'h0;
    pprot = 3'b000;
    drive_point();
    penable = 1'b1;
    waited  = 0;
    forever begin
      #0.5;
      if (pready === 1'b1) break;
      if (++waited > 4) fail($sformatf("APB access to 0x%03x never completed", addr));
      drive_point();
    end
    if (waited != 1) fail($sformatf("APB access to 0x%03x took %0d wait states", addr, waited));
    read_data  = prdata;
    read_error = pslverr;
    drive_point();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  endtask

  task automatic write_reg(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    apb(1'b1, addr, data);
    checks++;
    if (read_error !== 1'b0) fail($sformatf("write to 0x%03x answered pslverr", addr));
  endtask

  task automatic read_reg(input logic [ApbAddrW-1:0] addr);
    apb(1'b0, addr, 'x);
    checks++;
    if (read_error !== 1'b0) fail($sformatf("read of 0x%03x answered pslverr", addr));
  endtask

  task automatic poll(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] mask,
                      input logic [ApbDataW-1:0] value, input string what);
    int start;
    start = cycles;
    forever begin
      read_reg(addr);
      if ((read_data & mask) === value) break;
      if (cycles - start > PollLimit) fail($sformatf("timeout waiting for %s", what));
    end
  endtask

  task automatic expect_field(input logic [ApbDataW-1:0] seen, input logic [ApbDataW-1:0] want,
                              input string what);
    checks++;
    if (seen !== want) fail($sformatf("%s is %0h, expected %0h", what, seen, want));
  endtask

  task automatic post_descriptor(input logic [CtxW-1:0] ctx, input logic dir,
                                 input logic [UnitW-1:0] unit);
    int waited;
    drive_point();
    desc_valid = 1'b1;
    desc_ctx = ctx;
    desc_ns = '0;
    desc_dir = dir;
    desc_unit = unit;
    desc_block = '0;
    desc_bytes = IoBytesW'(ChunkBytes);
    waited = 0;
    forever begin
      #0.5;
      if (desc_ready === 1'b1) break;
      if (++waited > PollLimit) fail("descriptor never taken");
      drive_point();
    end
    drive_point();
    desc_valid = 1'b0;
    desc_ctx = 'x;
    desc_ns = 'x;
    desc_dir = 1'bx;
    desc_unit = 'x;
    desc_block = 'x;
    desc_bytes = 'x;
  endtask

  // One chunk of ChunkBytes, a beat per cycle when ready
  task automatic send_chunk(input logic dir, input logic [CtxW-1:0] ctx, input int at);
    int beat;
    int waited;
    beat   = 0;
    waited = 0;
    drive_point();
    while (beat < ChunkBytes / BeatBytes) begin
      if (dir == 1'b0) begin
        enc_in_tvalid = 1'b1;
        enc_in_tdata = vector_beat(at + beat * BeatBytes);
        enc_in_tlast = beat == ChunkBytes / BeatBytes - 1;
        enc_in_tuser_ctx = ctx;
        enc_in_tuser_bytes = ChunkBytesW'(ChunkBytes);
      end else begin
        dec_in_tvalid = 1'b1;
        dec_in_tdata = vector_beat(at + beat * BeatBytes);
        dec_in_tlast = beat == ChunkBytes / BeatBytes - 1;
        dec_in_tuser_ctx = ctx;
        dec_in_tuser_bytes = ChunkBytesW'(ChunkBytes);
      end
      #0.5;
      if ((dir == 1'b0 ? enc_in_tready : dec_in_tready) === 1'b1) beat++;
      else if (++waited > PollLimit) fail("ingress beat never taken");
      drive_point();
    end
    enc_in_tvalid = 1'b0;
    enc_in_tdata = 'x;
    enc_in_tlast = 1'bx;
    enc_in_tuser_ctx = 'x;
    enc_in_tuser_bytes = 'x;
    dec_in_tvalid = 1'b0;
    dec_in_tdata = 'x;
    dec_in_tlast = 1'bx;
    dec_in_tuser_ctx = 'x;
    dec_in_tuser_bytes = 'x;
  endtask

  task automatic check_egress(input logic dir, input int at);
    int waited;
    waited = 0;
    while ((dir == 1'b0 ? enc_beats.size() : dec_beats.size()) < ChunkBytes / BeatBytes) begin
      if (++waited > EgressLimit)
        fail($sformatf("%s egress chunk never left", dir ? "dec" : "enc"));
      sample_point();
    end
    for (int i = 0; i < ChunkBytes / BeatBytes; i++) begin
      logic [BeatW-1:0] seen;
      logic [BeatW-1:0] want;
      seen = dir == 1'b0 ? enc_beats.pop_front() : dec_beats.pop_front();
      want = vector_beat(at + i * BeatBytes);
      checks++;
      if (seen !== want) begin
        fail($sformatf("%s beat %0d is %h, expected %h", dir ? "dec" : "enc", i, seen, want));
      end
    end
  endtask

  // Sequence
  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) fail("no +vectors=FILE");
    $readmemh(path, vectors);
    for (int i = 0; i < VectorBytes; i++) begin
      if ($isunknown(vectors[i])) fail($sformatf("vector file %s is short", path));
    end
    no_reset = $test$plusargs("no_reset");

    // Reset from unknown state, released at a falling edge
    #0.25;
    if (no_reset) rst_n = 1'b1;
    else rst_n = 1'b0;
    in_reset = !no_reset;
    repeat (ResetCycles) drive_point();
    rst_n = 1'b1;
    in_reset = 1'b0;
    enc_out_tready = 1'b1;
    dec_out_tready = 1'b1;
    rot_kek = '0;
    for (int i = 0; i < KekBytes; i++) rot_kek[8*i+:8] = vectors[KekAt+i];
    rot_kek_valid = 1'b1;
    repeat (IdleCycles) drive_point();

    poll(RegStatus, 32'h3, 32'h3, "STATUS.km_ready");
    write_reg(RegIrqEnable, 32'h1F);

    // Namespace 0
    write_reg(RegNsSel, 32'd0);
    write_reg(RegNsCfg, NsCfg);
    write_reg(RegNsUnit, NsUnitBytes);
    write_reg(RegNsFirstLo, 32'd0);
    write_reg(RegNsFirstHi, 32'd0);
    write_reg(RegNsLastLo, NsLast);
    write_reg(RegNsLastHi, 32'd0);
    write_reg(RegNsCmd, 32'd1);
    poll(RegNsCmd, 32'h1, 32'h0, "the namespace commit");
    expect_field((read_data >> 4) & 32'h7, 32'd1, "commit result");

    // Unwrap the key into the slot
    for (int w = 0; w < WrapBytes / 4; w++) begin
      logic [31:0] word;
      for (int b = 0; b < 4; b++) word[8*b+:8] = vectors[WrapAt+4*w+b];
      write_reg(RegKeyWrap0 + ApbAddrW'(4 * w), word);
    end
    write_reg(RegKeyLen, 32'(WrapBytes));
    write_reg(RegSlotCmd, SlotLoad | 32'(Slot));
    poll(RegLoadStatus, 32'h1, 32'h0, "the key load");
    expect_field((read_data >> 4) & 32'hF, 32'd1, "load result");
    expect_field((read_data >> 8) & 32'hFF, 32'(Slot), "load slot");
    write_reg(RegSlotSel, 32'(Slot));
    read_reg(RegSlotState);
    expect_field(read_data & 32'h7, 32'h1, "slot state");

    // One chunk each way
    post_descriptor(EncCtx, 1'b0, vector_unit(EncUnitAt));
    send_chunk(1'b0, EncCtx, EncInAt);
    check_egress(1'b0, EncOutAt);
    post_descriptor(DecCtx, 1'b1, vector_unit(DecUnitAt));
    send_chunk(1'b1, DecCtx, DecInAt);
    check_egress(1'b1, DecOutAt);

    // Both I/Os ended without an error
    repeat (4) drive_point();
    read_reg(RegIrqStatus);
    expect_field(read_data & 32'h3, 32'h0, "context and descriptor error interrupts");
    write_reg(RegCtxSel, 32'(EncCtx));
    read_reg(RegCtxState);
    expect_field(read_data & 32'h1F05, 32'h0, "encrypt context state");
    write_reg(RegCtxSel, 32'(DecCtx));
    read_reg(RegCtxState);
    expect_field(read_data & 32'h1F05, 32'h0, "decrypt context state");
    $display("PASS sj_top_gate (%0d checks, %0d cycles)", checks, cycles);
    $finish;
  end

  // Control outputs known from the second cycle of reset, low while in reset
  always @(negedge clk) begin
    #0.5;
    cycles++;
    if ($time > 2) begin
      checks++;
      if ($isunknown(control)) begin
        fail($sformatf("control outputs %b, reset %b", control, rst_n));
      end
      if (in_reset && reset_low !== '0) fail($sformatf("control outputs %b in reset", control));
    end
  end

  // Egress beats, with their sideband. They are taken a little ahead of the
  // other samples, so the waiting loop sees a beat in the cycle it arrives.
  always @(negedge clk) begin
    #0.4;
    if (rst_n === 1'b1 && enc_out_tvalid === 1'b1 && enc_out_tready === 1'b1) begin
      checks++;
      if (enc_out_tuser_ctx !== EncCtx || enc_out_tuser_bytes !== ChunkBytesW'(ChunkBytes) ||
          enc_out_tuser_error !== 1'b0 || enc_out_tuser_io_end !== 1'b1 ||
          enc_out_tlast !== (enc_beats.size() == ChunkBytes / BeatBytes - 1)) begin
        fail("enc egress sideband does not match the chunk");
      end
      enc_beats.push_back(enc_out_tdata);
    end
    if (rst_n === 1'b1 && dec_out_tvalid === 1'b1 && dec_out_tready === 1'b1) begin
      checks++;
      if (dec_out_tuser_ctx !== DecCtx || dec_out_tuser_bytes !== ChunkBytesW'(ChunkBytes) ||
          dec_out_tuser_error !== 1'b0 || dec_out_tuser_io_end !== 1'b1 ||
          dec_out_tlast !== (dec_beats.size() == ChunkBytes / BeatBytes - 1)) begin
        fail("dec egress sideband does not match the chunk");
      end
      dec_beats.push_back(dec_out_tdata);
    end
  end

endmodule
