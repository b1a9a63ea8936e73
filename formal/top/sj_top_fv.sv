// Top-level proof harness at NumCtx = 4 and NumSlots = 2 with the cipher cut.
// A byte picked at random on either ingress port must leave its egress port
// once, under its own context and at the place in its context's stream that
// XTS with ciphertext stealing gives it, as its cut ciphertext or as zero with
// the error flag. A zeroize must be done within MaxZeroize cycles of its command.
module sj_top_fv
  import sj_pkg::*;
  import sj_fv_pkg::*;
#(
    parameter  int CheckOrder   = 1,
    parameter  int CheckZeroize = 1,
    parameter  int PresetScope  = 1,
    parameter  int MaxEnvBytes  = 64,
    parameter  int MaxIoBytes   = 128,
    parameter  int MaxUnitBytes = 48,
    parameter  int LastUnit     = 255,
    parameter  int Dirs         = 3,
    parameter  int MaxZeroize   = 96,
    localparam int Lanes        = 1,
    localparam int NumSlots     = 2,
    localparam int NumCtx       = 4,
    localparam int NumNs        = 2,
    localparam int BeatW        = Lanes * BlockW,
    localparam int BeatBytes    = BeatW / 8,
    localparam int BlockBytes   = BlockW / 8,
    localparam int OffW         = 16,
    localparam int CtxIndexW    = $clog2(NumCtx),
    localparam int NsIndexW     = $clog2(NumNs)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]                  host_tvalid,
    input logic [1:0]                  in_tlast,
    input logic [1:0][       CtxW-1:0] in_tuser_ctx,
    input logic [1:0][ChunkBytesW-1:0] in_tuser_bytes,
    input logic [1:0]                  out_tready,

    input logic                desc_valid,
    input logic [    CtxW-1:0] desc_ctx,
    input logic [     NsW-1:0] desc_ns,
    input logic                desc_dir,
    input logic [   UnitW-1:0] desc_unit,
    input logic [IoBytesW-1:0] desc_bytes,

    input logic [KeyW-1:0] rot_kek,
    input logic            rot_kek_valid,

    input logic      [NumNs-1:0][UnitBytesW-1:0] cfg_unit_bytes,
    input logic      [NumNs-1:0]                 cfg_ns_enable,
    input ns_stage_t [NumNs-1:0]                 cfg_ns_stage,
    input logic      [NumNs-1:0][    EpochW-1:0] cfg_ns_epoch,

    input logic       pick,
    input logic       pick_dec,
    input logic [3:0] pick_byte,
    input logic [7:0] pick_value
);

  logic                                 start_q = 1'b1;
  logic [         1:0]                  in_tvalid;
  logic [         1:0]                  in_tready;
  logic [         1:0][      BeatW-1:0] in_tdata;
  logic [         1:0]                  out_tvalid;
  logic [         1:0][      BeatW-1:0] out_tdata;
  logic [         1:0]                  out_tlast;
  logic [         1:0][       CtxW-1:0] out_tuser_ctx;
  logic [         1:0][ChunkBytesW-1:0] out_tuser_bytes;
  logic [         1:0]                  out_tuser_error;
  logic [         1:0]                  out_tuser_io_end;
  logic                                 desc_ready;
  logic [ApbDataW-1:0]                  prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 irq;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !start_q);
  end

  // Traffic on the directions that Dirs selects
  assign in_tvalid = host_tvalid & 2'(Dirs);

  sj_top #(
      .Lanes   (Lanes),
      .NumSlots(NumSlots),
      .NumCtx  (NumCtx),
      .NumNs   (NumNs)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enc_in_tvalid       (in_tvalid[DirEnc]),
      .enc_in_tready       (in_tready[DirEnc]),
      .enc_in_tdata        (in_tdata[DirEnc]),
      .enc_in_tlast        (in_tlast[DirEnc]),
      .enc_in_tuser_ctx    (in_tuser_ctx[DirEnc]),
      .enc_in_tuser_bytes  (in_tuser_bytes[DirEnc]),
      .enc_out_tvalid      (out_tvalid[DirEnc]),
      .enc_out_tready      (out_tready[DirEnc]),
      .enc_out_tdata       (out_tdata[DirEnc]),
      .enc_out_tlast       (out_tlast[DirEnc]),
      .enc_out_tuser_ctx   (out_tuser_ctx[DirEnc]),
      .enc_out_tuser_bytes (out_tuser_bytes[DirEnc]),
      .enc_out_tuser_error (out_tuser_error[DirEnc]),
      .enc_out_tuser_io_end(out_tuser_io_end[DirEnc]),
      .dec_in_tvalid       (in_tvalid[DirDec]),
      .dec_in_tready       (in_tready[DirDec]),
      .dec_in_tdata        (in_tdata[DirDec]),
      .dec_in_tlast        (in_tlast[DirDec]),
      .dec_in_tuser_ctx    (in_tuser_ctx[DirDec]),
      .dec_in_tuser_bytes  (in_tuser_bytes[DirDec]),
      .dec_out_tvalid      (out_tvalid[DirDec]),
      .dec_out_tready      (out_tready[DirDec]),
      .dec_out_tdata       (out_tdata[DirDec]),
      .dec_out_tlast       (out_tlast[DirDec]),
      .dec_out_tuser_ctx   (out_tuser_ctx[DirDec]),
      .dec_out_tuser_bytes (out_tuser_bytes[DirDec]),
      .dec_out_tuser_error (out_tuser_error[DirDec]),
      .dec_out_tuser_io_end(out_tuser_io_end[DirDec]),
      .desc_valid          (desc_valid),
      .desc_ready          (desc_ready),
      .desc_ctx            (desc_ctx),
      .desc_ns             (desc_ns),
      .desc_dir            (desc_dir),
      .desc_unit           (desc_unit),
      .desc_block          ('0),
      .desc_bytes          (desc_bytes),
      .psel                (1'b0),
      .penable             (1'b0),
      .pwrite              (1'b0),
      .paddr               ('0),
      .pwdata              ('0),
      .pstrb               ('0),
      .pprot               ('0),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .rot_kek             (rot_kek),
      .rot_kek_valid       (rot_kek_valid),
      .irq                 (irq)
  );

  // Namespace unit sizes, fixed at reset for the order proof so that we know
  // every unit's layout
  logic [NumNs-1:0][UnitBytesW-1:0] unit_bytes_q;

  always_ff @(posedge clk) begin
    if (start_q) begin
      unit_bytes_q <= cfg_unit_bytes;
    end
  end

  always_comb begin
    for (int ns = 0; ns < NumNs; ns++) begin
      assume (cfg_unit_bytes[ns] >= UnitBytesW'(BlockBytes)
              && 32'(cfg_unit_bytes[ns]) <= MaxUnitBytes);
    end
    if (CheckOrder != 0 && PresetScope == 0 && rst_n) begin
      assume (!dut.reg_scope_commit
              || (dut.reg_scope_stage.unit_bytes == unit_bytes_q[NsIndexW'(dut.reg_scope_ns)]
                  && dut.reg_scope_stage.first_unit == '0
                  && dut.reg_scope_stage.last_unit == UnitW'(LastUnit)));
      assume (!dut.reg_scope_disable);
    end
  end

  // Preset namespace table. The script cuts the resolver's table flops, and we
  // hold them at an entry that a commit would have accepted, so no trace pays
  // the 70 cycles of a commit. There are no namespace commands at all then.
  if (CheckOrder != 0 && PresetScope != 0) begin : g_preset
    ns_entry_t [NumNs-1:0] preset_in;
    ns_entry_t [NumNs-1:0] preset_q;
    ns_entry_t [NumNs-1:0] preset;

    always_comb begin
      for (int ns = 0; ns < NumNs; ns++) begin
        preset_in[ns]            = '0;
        preset_in[ns].enable     = cfg_ns_enable[ns];
        preset_in[ns].rotate     = cfg_ns_stage[ns].rotate;
        preset_in[ns].limit44    = cfg_ns_stage[ns].limit44;
        preset_in[ns].base       = cfg_ns_stage[ns].base;
        preset_in[ns].modulus_m1 = cfg_ns_stage[ns].modulus_m1;
        preset_in[ns].shift      = cfg_ns_stage[ns].shift;
        preset_in[ns].unit_bytes = cfg_unit_bytes[ns];
        preset_in[ns].first_unit = '0;
        preset_in[ns].last_unit  = UnitW'(LastUnit);
        preset_in[ns].epoch      = cfg_ns_epoch[ns];
      end
      preset = start_q ? preset_in : preset_q;
    end

    always_ff @(posedge clk) begin
      if (start_q) begin
        preset_q <= preset_in;
      end
    end

    // Every slot an entry reaches is below NumSlots, the one check of a
    // commit that these unit ranges can fail
    always_comb begin
      for (int ns = 0; ns < NumNs; ns++) begin
        if (start_q) begin
          if (cfg_ns_stage[ns].rotate) begin
            assume (32'(cfg_ns_stage[ns].base) + 32'(cfg_ns_stage[ns].modulus_m1) < NumSlots);
          end else begin
            assume (32'(cfg_ns_stage[ns].base) + (LastUnit >> cfg_ns_stage[ns].shift) < NumSlots);
          end
        end
        assume (dut.u_scope.table_q[ns] == preset[ns]);
      end
      assume (!dut.reg_scope_commit && !dut.reg_scope_disable);
    end
  end

  // Host side: framed chunks of up to MaxEnvBytes on contexts in range. For the
  // order proof the host also sends one descriptor per I/O on a free context,
  // starting at block 0, and then chunks that stay inside the I/O.
  logic [1:0]                  accept;
  logic [1:0]                  chunk_first;
  logic [1:0]                  in_chunk_q;
  logic [1:0][ChunkBytesW-1:0] in_offset_q;
  logic [1:0][       CtxW-1:0] chunk_ctx_q;
  logic [1:0][ChunkBytesW-1:0] chunk_bytes_q;
  logic [1:0][       OffW-1:0] chunk_start_q;
  logic [1:0][ChunkBytesW-1:0] chunk_bytes;
  logic [1:0][ChunkBytesW-1:0] chunk_offset;
  logic [1:0][       OffW-1:0] in_beat_bytes;
  logic [1:0]                  last_by_count;
  logic [1:0][  CtxIndexW-1:0] in_ctx;

  logic                                 desc_take;
  logic [  CtxIndexW-1:0]               desc_index;
  logic [1:0]                           io_done;
  logic [     NumCtx-1:0]               busy_q;
  logic [     NumCtx-1:0]               io_dir_q;
  logic [     NumCtx-1:0]               io_fail_q;
  logic [     NumCtx-1:0][    OffW-1:0] io_left_q;
  logic [     NumCtx-1:0][UnitBytesW-1:0] io_unit_q;
  logic [     NumCtx-1:0][UnitBytesW-1:0] unit_offset_q;
  logic [1:0][NumCtx-1:0]               mixed_q;

  // Stream offsets of every context on both sides
  logic [1:0][     NumCtx-1:0][OffW-1:0] in_stream_q;
  logic [1:0][     NumCtx-1:0][OffW-1:0] out_stream_q;
  logic [1:0][ChunkBytesW-1:0]           out_offset_q;
  logic [1:0]                            beat_out;
  logic [1:0][       OffW-1:0]           out_beat_bytes;
  logic [1:0][  CtxIndexW-1:0]           out_ctx;

  assign desc_take  = desc_valid && desc_ready;
  assign desc_index = CtxIndexW'(desc_ctx);

  for (genvar dir = 0; dir < 2; dir++) begin : g_host
    assign accept[dir] = in_tvalid[dir] && in_tready[dir];
    assign chunk_first[dir] = in_tvalid[dir] && !in_chunk_q[dir];
    assign chunk_bytes[dir] = in_chunk_q[dir] ? chunk_bytes_q[dir] : in_tuser_bytes[dir];
    assign chunk_offset[dir] = in_chunk_q[dir] ? in_offset_q[dir] : '0;
    assign in_beat_bytes[dir] = (chunk_bytes[dir] - chunk_offset[dir] > ChunkBytesW'(BeatBytes)) ?
        OffW'(BeatBytes) : OffW'(chunk_bytes[dir] - chunk_offset[dir]);
    assign last_by_count[dir] = (chunk_bytes[dir] - chunk_offset[dir] <= ChunkBytesW'(BeatBytes));
    assign in_ctx[dir] = CtxIndexW'(in_chunk_q[dir] ? chunk_ctx_q[dir] : in_tuser_ctx[dir]);
    assign io_done[dir] = beat_out[dir] && out_tlast[dir] && out_tuser_io_end[dir];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_chunk_q[dir]    <= 1'b0;
        in_offset_q[dir]   <= '0;
        chunk_ctx_q[dir]   <= '0;
        chunk_bytes_q[dir] <= '0;
        chunk_start_q[dir] <= '0;
      end else if (accept[dir]) begin
        in_chunk_q[dir]  <= !last_by_count[dir];
        in_offset_q[dir] <= chunk_offset[dir] + ChunkBytesW'(BeatBytes);
        if (!in_chunk_q[dir]) begin
          chunk_ctx_q[dir]   <= in_tuser_ctx[dir];
          chunk_bytes_q[dir] <= in_tuser_bytes[dir];
          chunk_start_q[dir] <= in_stream_q[dir][in_ctx[dir]];
        end
      end
    end

    always_comb begin
      if (rst_n && in_tvalid[dir]) begin
        assume (32'(in_tuser_ctx[dir]) < NumCtx);
        assume (in_tuser_bytes[dir] != '0 && 32'(in_tuser_bytes[dir]) <= MaxEnvBytes);
        assume (!in_chunk_q[dir] || (in_tuser_ctx[dir] == chunk_ctx_q[dir]
                                     && in_tuser_bytes[dir] == chunk_bytes_q[dir]));
        assume (in_tlast[dir] == last_by_count[dir]);
      end
      if (CheckOrder != 0 && rst_n && chunk_first[dir]) begin
        assume (busy_q[in_ctx[dir]] && io_dir_q[in_ctx[dir]] == dir);
        assume (OffW'(in_tuser_bytes[dir]) <= io_left_q[in_ctx[dir]]);
      end
    end
  end

  // A descriptor holds until its handshake
  logic                desc_on;
  logic                desc_wait_q;
  logic [    CtxW-1:0] desc_ctx_q;
  logic [     NsW-1:0] desc_ns_q;
  logic                desc_dir_q;
  logic [   UnitW-1:0] desc_unit_q;
  logic [IoBytesW-1:0] desc_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wait_q <= 1'b0;
    end else begin
      desc_wait_q <= desc_valid && !desc_ready;
    end
  end

  always_ff @(posedge clk) begin
    desc_ctx_q   <= desc_ctx;
    desc_ns_q    <= desc_ns;
    desc_dir_q   <= desc_dir;
    desc_unit_q  <= desc_unit;
    desc_bytes_q <= desc_bytes;
  end

  always_comb begin
    if (CheckOrder != 0 && rst_n && desc_valid && !desc_on) begin
      assume (!dut.reg_scope_commit);
    end
    if (CheckOrder != 0 && rst_n && desc_wait_q) begin
      assume (desc_valid && desc_ctx == desc_ctx_q && desc_ns == desc_ns_q
              && desc_dir == desc_dir_q && desc_unit == desc_unit_q
              && desc_bytes == desc_bytes_q);
    end
    if (rst_n && desc_valid) begin
      assume (32'(desc_ctx) < NumCtx);
      if (CheckOrder != 0) begin
        assume (!busy_q[desc_index]);
        assume (desc_bytes != '0 && 32'(desc_bytes) <= MaxIoBytes);
        assume (32'(desc_ns) < NumNs);
        assume (desc_on || !dut.scope_reg_busy);
        assume (Dirs[desc_dir]);
        assume (desc_unit <= UnitW'(LastUnit));
      end
    end
  end

  // An I/O fails as a whole and holds no block when its namespace is off, or
  // when it ends inside a unit's held block or tail or off a block boundary.
  // No commit may start while a descriptor of an off namespace waits, so the
  // namespace stays off until its checks are done. The loop finds where the
  // I/O ends in its last unit.
  logic [UnitBytesW-1:0] desc_unit_bytes;
  logic [  IoBytesW-1:0] desc_end;
  logic [UnitBytesW-1:0] desc_full;
  logic                  desc_fail;

  assign desc_on = dut.scope_seq_enable[NsIndexW'(desc_ns)];
  assign desc_unit_bytes = unit_bytes_q[NsIndexW'(desc_ns)];
  assign desc_full = {desc_unit_bytes[UnitBytesW-1:4], 4'b0000};

  always_comb begin
    desc_end = desc_bytes;
    for (int step = 0; step < MaxIoBytes / BlockBytes; step++) begin
      if (desc_end > IoBytesW'(desc_unit_bytes)) begin
        desc_end = desc_end - IoBytesW'(desc_unit_bytes);
      end
    end
    desc_fail = !desc_on || ((desc_end != IoBytesW'(desc_unit_bytes))
        && (desc_end[3:0] != '0 || desc_end >= IoBytesW'(desc_full)));
  end

  // Every context's I/O as the host sees it. A context is busy from its
  // descriptor until the last beat of its last egress chunk.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= '0;
      io_dir_q      <= '0;
      io_fail_q     <= '0;
      io_left_q     <= '0;
      io_unit_q     <= '0;
      unit_offset_q <= '0;
      mixed_q       <= '0;
    end else begin
      for (int dir = 0; dir < 2; dir++) begin
        if (io_done[dir]) begin
          busy_q[out_ctx[dir]] <= 1'b0;
        end
        if (accept[dir] && !in_chunk_q[dir]) begin
          io_left_q[in_ctx[dir]] <= io_left_q[in_ctx[dir]] - OffW'(in_tuser_bytes[dir]);
          for (int ctx = 0; ctx < NumCtx; ctx++) begin
            if (ctx != 32'(in_ctx[dir]) && busy_q[ctx] && io_dir_q[ctx] == dir) begin
              mixed_q[dir][ctx] <= 1'b1;
            end
          end
        end
        if (accept[dir]) begin
          unit_offset_q[in_ctx[dir]] <= unit_next(unit_offset_q[in_ctx[dir]],
                                                  UnitBytesW'(in_beat_bytes[dir]),
                                                  io_unit_q[in_ctx[dir]]);
        end
      end
      if (desc_take) begin
        busy_q[desc_index]        <= 1'b1;
        io_dir_q[desc_index]      <= desc_dir;
        io_fail_q[desc_index]     <= desc_fail;
        io_left_q[desc_index]     <= OffW'(desc_bytes);
        io_unit_q[desc_index]     <= desc_unit_bytes;
        unit_offset_q[desc_index] <= '0;
        mixed_q[0][desc_index]    <= 1'b0;
        mixed_q[1][desc_index]    <= 1'b0;
      end
    end
  end

  function automatic logic [UnitBytesW-1:0] unit_next(logic [UnitBytesW-1:0] offset,
                                                      logic [UnitBytesW-1:0] step,
                                                      logic [UnitBytesW-1:0] unit);
    logic [UnitBytesW-1:0] sum;
    sum = offset + step;
    return (sum >= unit) ? sum - unit : sum;
  endfunction

  for (genvar dir = 0; dir < 2; dir++) begin : g_stream
    assign out_ctx[dir] = CtxIndexW'(out_tuser_ctx[dir]);
    assign beat_out[dir] = out_tvalid[dir] && out_tready[dir];
    assign out_beat_bytes[dir] =
        (out_tuser_bytes[dir] - out_offset_q[dir] > ChunkBytesW'(BeatBytes)) ?
        OffW'(BeatBytes) : OffW'(out_tuser_bytes[dir] - out_offset_q[dir]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_stream_q[dir]  <= '0;
        out_stream_q[dir] <= '0;
        out_offset_q[dir] <= '0;
      end else begin
        if (accept[dir]) begin
          in_stream_q[dir][in_ctx[dir]] <= in_stream_q[dir][in_ctx[dir]] + in_beat_bytes[dir];
        end
        if (beat_out[dir]) begin
          out_stream_q[dir][out_ctx[dir]] <= out_stream_q[dir][out_ctx[dir]] + out_beat_bytes[dir];
          out_offset_q[dir] <= out_tlast[dir] ? '0 : out_offset_q[dir] + ChunkBytesW'(BeatBytes);
        end
      end
    end
  end

  // Tracked byte. The data path never branches on data, so one nonzero byte
  // among zero bytes stands for any data. With the cut cipher every pass XORs
  // a constant, so the tweaks cancel and we know where the byte must leave and
  // with what value. In a unit with a tail, the first tail-size bytes of the
  // last full block leave a block later, the rest of that block passes the
  // lane twice, and the tail leaves a block earlier through the recombined
  // pass only.
  logic                  pick_dir;
  logic                  pick_now;
  logic [ CtxIndexW-1:0] pick_ctx;
  logic [      OffW-1:0] pick_offset;
  logic [UnitBytesW-1:0] pick_unit;
  logic [UnitBytesW-1:0] pick_in_unit;
  logic [UnitBytesW-1:0] pick_sum;
  logic [UnitBytesW-1:0] pick_full;
  logic [UnitBytesW-1:0] pick_tail;
  logic [UnitBytesW-1:0] pick_last;
  logic [      OffW-1:0] pick_unit_start;
  logic [      OffW-1:0] pick_chunk_start;
  logic                  pick_steal;
  logic                  pick_fail;
  logic [      OffW-1:0] pick_dest;
  logic [           7:0] pick_mask;
  logic                  pick_tail_byte;

  logic                  tracking_q;
  logic                  track_dir_q;
  logic [ CtxIndexW-1:0] track_ctx_q;
  logic [      OffW-1:0] track_offset_q;
  logic [           7:0] track_value_q;
  logic [           7:0] track_expect_q;
  logic                  track_must_fail_q;
  logic                  track_tail_q;
  logic                  track_own_chunk_q;
  logic                  track_hit;
  logic [      OffW-1:0] track_index;
  logic [           7:0] track_byte;

  assign pick_dir = pick_dec;
  assign pick_now = pick && accept[pick_dir] && !tracking_q
      && (OffW'(pick_byte) < in_beat_bytes[pick_dir]);
  assign pick_ctx = in_ctx[pick_dir];
  assign pick_offset = in_stream_q[pick_dir][pick_ctx] + OffW'(pick_byte);
  assign pick_unit = io_unit_q[pick_ctx];
  assign pick_sum = unit_offset_q[pick_ctx] + UnitBytesW'(pick_byte);
  assign pick_in_unit = (pick_sum >= pick_unit) ? pick_sum - pick_unit : pick_sum;
  assign pick_full = {pick_unit[UnitBytesW-1:4], 4'b0000};
  assign pick_tail = {{(UnitBytesW - 4) {1'b0}}, pick_unit[3:0]};
  assign pick_last = pick_full - UnitBytesW'(BlockBytes);
  assign pick_unit_start = pick_offset - OffW'(pick_in_unit);
  assign pick_chunk_start = in_chunk_q[pick_dir] ? chunk_start_q[pick_dir]
                                                 : in_stream_q[pick_dir][pick_ctx];
  assign pick_steal = (pick_tail != '0) && (pick_in_unit >= pick_last);
  assign pick_fail = io_fail_q[pick_ctx];
  assign pick_tail_byte = pick_steal && !pick_fail && (pick_in_unit >= pick_full);

  always_comb begin
    pick_dest = pick_offset;
    pick_mask = MaskByte;
    if (pick_steal && !pick_fail) begin
      if (pick_in_unit < pick_last + pick_tail) begin
        pick_dest = pick_offset + OffW'(BlockBytes);
      end else if (pick_in_unit < pick_full) begin
        pick_mask = MaskByte ^ RecombMaskByte;
      end else begin
        pick_dest = pick_offset - OffW'(BlockBytes);
        pick_mask = RecombMaskByte;
      end
    end
  end

  for (genvar dir = 0; dir < 2; dir++) begin : g_data
    assign in_tdata[dir] = (pick_now && pick_dir == dir) ?
        BeatW'(pick_value) << {pick_byte, 3'b000} : '0;
  end

  assign track_index = track_offset_q - out_stream_q[track_dir_q][track_ctx_q];
  assign track_byte = out_tdata[track_dir_q][8*track_index[3:0]+:8];
  assign track_hit = tracking_q && beat_out[track_dir_q] && (out_ctx[track_dir_q] == track_ctx_q)
      && (track_offset_q >= out_stream_q[track_dir_q][track_ctx_q])
      && (track_index < out_beat_bytes[track_dir_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (pick_now) begin
      tracking_q <= 1'b1;
    end else if (track_hit) begin
      tracking_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_now) begin
      track_dir_q       <= pick_dir;
      track_ctx_q       <= pick_ctx;
      track_offset_q    <= pick_dest;
      track_value_q     <= pick_value;
      track_expect_q    <= pick_value ^ pick_mask;
      track_must_fail_q <= pick_fail;
      track_tail_q      <= pick_tail_byte;
      track_own_chunk_q <= pick_chunk_start >= pick_unit_start + OffW'(pick_full);
    end
  end

  // Zeroize commands and their completion
  logic       zero_waiting_q;
  logic [7:0] zero_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_waiting_q <= 1'b0;
      zero_age_q     <= '0;
    end else if (dut.reg_km_zero_start) begin
      zero_waiting_q <= 1'b1;
      zero_age_q     <= 8'd1;
    end else if (dut.km_reg_zero_done) begin
      zero_waiting_q <= 1'b0;
    end else if (zero_waiting_q && zero_age_q != '1) begin
      zero_age_q <= zero_age_q + 1'b1;
    end
  end

  // Properties
  if (CheckOrder != 0) begin : g_order
    always_comb begin
      if (rst_n) begin
        byte_in_place :
        assert (!track_hit || (out_tuser_error[track_dir_q] ? track_byte == 8'h00
            : (!track_must_fail_q && track_byte == track_expect_q)));
        enc_no_plaintext :
        assert (!(track_hit && track_dir_q == DirEnc && track_value_q != '0)
            || track_byte != track_value_q);
        byte_not_skipped :
        assert (!tracking_q || out_stream_q[track_dir_q][track_ctx_q] <= track_offset_q);
        enc_within_stream :
        assert (!beat_out[DirEnc] || (32'(out_tuser_ctx[DirEnc]) < NumCtx
            && out_stream_q[DirEnc][out_ctx[DirEnc]] + out_beat_bytes[DirEnc]
               <= in_stream_q[DirEnc][out_ctx[DirEnc]]));
        dec_within_stream :
        assert (!beat_out[DirDec] || (32'(out_tuser_ctx[DirDec]) < NumCtx
            && out_stream_q[DirDec][out_ctx[DirDec]] + out_beat_bytes[DirDec]
               <= in_stream_q[DirDec][out_ctx[DirDec]]));
      end
    end
  end

  if (CheckZeroize != 0) begin : g_zeroize
    always_comb begin
      if (rst_n) begin
        zeroize_in_time : assert (!zero_waiting_q || zero_age_q <= 8'(MaxZeroize));
      end
    end
  end

  // Reachability. The interleaved tail needs two I/Os of different contexts
  // interleaved in one direction, one of them with its tail in a chunk of its own.
  if (CheckOrder != 0) begin : g_order_cover
    always_comb begin
      if (rst_n) begin
        namespace_on : cover (dut.scope_seq_enable != '0);
        slot_loaded : cover (dut.km_reg_load_done && dut.km_reg_load_result == LoadOk);
        io_accepted : cover (desc_take && !desc_fail);
        failed_byte_out : cover (track_hit && out_tuser_error[track_dir_q] && track_must_fail_q);
        enc_beat_out : cover (beat_out[DirEnc] && !out_tuser_error[DirEnc]);
        dec_beat_out : cover (beat_out[DirDec] && !out_tuser_error[DirDec]);
        enc_byte_out : cover (track_hit && track_dir_q == DirEnc && !out_tuser_error[DirEnc]);
        dec_byte_out : cover (track_hit && track_dir_q == DirDec && !out_tuser_error[DirDec]);
        tail_byte_out : cover (track_hit && track_tail_q && !out_tuser_error[track_dir_q]);
        interleaved_tail_out :
        cover (track_hit && track_tail_q && track_own_chunk_q && !out_tuser_error[track_dir_q]
               && mixed_q[track_dir_q][track_ctx_q]);
      end
    end
  end

  if (CheckZeroize != 0) begin : g_zeroize_cover
    always_comb begin
      if (rst_n) begin
        zeroize_done : cover (zero_waiting_q && dut.km_reg_zero_done);
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{prdata, pready, pslverr, irq};

endmodule
