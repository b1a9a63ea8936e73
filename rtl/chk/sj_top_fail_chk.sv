// Failed pieces at the ports of sj_top. We follow every I/O from its descriptor and the
// namespace commits seen on APB, so we know where its pieces start inside each egress beat, and
// we match egress bytes to ingress bytes by counting them per context and direction. The first
// beat of a chunk with the error flag must then be zero from the start of its last piece, and
// every chunk of an I/O after its first failure must be failed whole. Where the ports leave the
// piece layout open, only the bytes that are failed under every layout are checked.
module sj_top_fail_chk
  import sj_pkg::*;
#(
    parameter  int Lanes  = 1,
    parameter  int NumCtx = 64,
    parameter  int NumNs  = 8,
    localparam int BeatW  = Lanes * BlockW
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enc_in_tvalid,
    input logic                   enc_in_tready,
    input logic                   enc_in_tlast,
    input logic [       CtxW-1:0] enc_in_tuser_ctx,
    input logic [ChunkBytesW-1:0] enc_in_tuser_bytes,
    input logic                   enc_out_tvalid,
    input logic                   enc_out_tready,
    input logic [      BeatW-1:0] enc_out_tdata,
    input logic                   enc_out_tlast,
    input logic [       CtxW-1:0] enc_out_tuser_ctx,
    input logic [ChunkBytesW-1:0] enc_out_tuser_bytes,
    input logic                   enc_out_tuser_error,
    input logic                   enc_out_tuser_io_end,
    input logic                   dec_in_tvalid,
    input logic                   dec_in_tready,
    input logic                   dec_in_tlast,
    input logic [       CtxW-1:0] dec_in_tuser_ctx,
    input logic [ChunkBytesW-1:0] dec_in_tuser_bytes,
    input logic                   dec_out_tvalid,
    input logic                   dec_out_tready,
    input logic [      BeatW-1:0] dec_out_tdata,
    input logic                   dec_out_tlast,
    input logic [       CtxW-1:0] dec_out_tuser_ctx,
    input logic [ChunkBytesW-1:0] dec_out_tuser_bytes,
    input logic                   dec_out_tuser_error,
    input logic                   dec_out_tuser_io_end,
    input logic                   desc_valid,
    input logic                   desc_ready,
    input logic [       CtxW-1:0] desc_ctx,
    input logic [        NsW-1:0] desc_ns,
    input logic                   desc_dir,
    input logic [  BlockIdxW-1:0] desc_block,
    input logic [   IoBytesW-1:0] desc_bytes,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [   ApbAddrW-1:0] paddr,
    input logic [   ApbDataW-1:0] pwdata,
    input logic [ ApbDataW/8-1:0] pstrb,
    input logic [   ApbDataW-1:0] prdata,
    input logic                   pready,
    input logic                   pslverr
);

  localparam int BeatBytes = BeatW / 8;
  localparam int BeatBytesW = $clog2(BeatBytes);
  localparam int NumNsIds = 1 << NsW;
  localparam int NumIds = 1 << CtxW;
  localparam int TotalW = 40;
  localparam int BeatIdxW = ChunkBytesW + 1;
  localparam int UsedW = BeatBytesW + 1;
  localparam int BlockBytes = BlockW / 8;
  localparam int MinUnitBytes = 16;
  localparam int MaxUnitBytes = 1 << 24;
  localparam logic [ApbAddrW-1:0] NsSelAddr = ApbAddrW'('h020);
  localparam logic [ApbAddrW-1:0] NsUnitAddr = ApbAddrW'('h028);
  localparam logic [ApbAddrW-1:0] NsCmdAddr = ApbAddrW'('h03C);

  typedef enum logic [1:0] {
    CmdNone,
    CmdCommit,
    CmdDisable,
    CmdBoth
  } ns_cmd_e;

  // Piece layout
  function automatic logic [BeatBytes-1:0] last_piece(input logic [UnitBytesW-1:0] offset,
                                                      input logic [UnitBytesW-1:0] unit,
                                                      input logic [UsedW-1:0] used);
    logic [UnitBytesW-1:0] position;
    logic [UnitBytesW-1:0] pair_start;
    int start;
    position = offset;
    pair_start = {unit[UnitBytesW-1:4], 4'd0} - UnitBytesW'(BlockBytes);
    start = 0;
    for (int i = 0; i < BeatBytes; i++) begin
      if (i < int'(used) && position[3:0] == 4'd0 && position <= pair_start) start = i;
      position = (position + 1'b1 == unit) ? '0 : position + 1'b1;
    end
    for (int i = 0; i < BeatBytes; i++) last_piece[i] = i >= start;
  endfunction

  function automatic logic [UnitBytesW-1:0] advance(input logic [UnitBytesW-1:0] offset,
                                                    input logic [UnitBytesW-1:0] unit,
                                                    input logic [UsedW-1:0] used);
    logic [UnitBytesW-1:0] sum;
    sum = offset + UnitBytesW'(used);
    if (sum >= unit) sum = sum - unit;
    if (sum >= unit) sum = sum - unit;
    advance = sum;
  endfunction

  // Bytes failed under any layout: the top byte of a beat, and the last block of a chunk,
  // because a piece is never shorter than a block unless the whole chunk failed
  function automatic logic [BeatBytes-1:0] sure_bytes(input logic last,
                                                      input logic [BeatIdxW-1:0] beat_start,
                                                      input logic [ChunkBytesW-1:0] bytes);
    for (int i = 0; i < BeatBytes; i++) begin
      sure_bytes[i] = last ? int'(beat_start) + i + BlockBytes >= int'(bytes) : i == BeatBytes - 1;
    end
  endfunction

  function automatic logic zero_under(input logic [BeatW-1:0] data,
                                      input logic [BeatBytes-1:0] mask);
    zero_under = 1'b1;
    for (int i = 0; i < BeatBytes; i++) begin
      if (mask[i] && data[8*i+:8] != 8'd0) zero_under = 1'b0;
    end
  endfunction

  function automatic logic unit_in_range(input logic [UnitBytesW-1:0] unit);
    unit_in_range = int'(unit) >= MinUnitBytes && int'(unit) <= MaxUnitBytes;
  endfunction

  // Namespace staging registers
  logic                  apb_write;
  logic                  apb_read;
  logic [       NsW-1:0] sel_q;
  logic                  sel_known_q;
  logic [UnitBytesW-1:0] unit_stage_q;
  logic [           3:0] unit_stage_known_q;
  logic                  unit_write;

  assign apb_write  = psel && penable && pready && !pslverr && pwrite;
  assign apb_read   = psel && penable && pready && !pslverr && !pwrite;
  assign unit_write = apb_write && paddr == NsUnitAddr && pstrb != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q              <= '0;
      sel_known_q        <= 1'b0;
      unit_stage_q       <= '0;
      unit_stage_known_q <= '0;
    end else if (apb_write) begin
      if (paddr == NsSelAddr && pstrb[0]) begin
        sel_q       <= pwdata[NsW-1:0];
        sel_known_q <= 1'b1;
      end
      if (paddr == NsUnitAddr) begin
        for (int k = 0; k < 4; k++) begin
          if (pstrb[k]) begin
            for (int b = 8 * k; b < 8 * k + 8 && b < UnitBytesW; b++) unit_stage_q[b] <= pwdata[b];
            unit_stage_known_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // Namespace commands. A command counts as finished when NS_CMD reads not busy, which gives
  // its result, or when the next command is taken.
  logic                  cmd_write;
  logic                  cmd_read_done;
  logic                  cmd_resolve;
  ns_cmd_e               cmd_new;
  logic                  cmd_pending_q;
  ns_cmd_e               cmd_kind_q;
  logic [       NsW-1:0] cmd_ns_q;
  logic                  cmd_ns_known_q;
  logic [UnitBytesW-1:0] cmd_unit_q;
  logic                  cmd_unit_known_q;

  assign cmd_write = apb_write && paddr == NsCmdAddr;
  assign cmd_read_done = apb_read && paddr == NsCmdAddr && !prdata[0];
  assign cmd_resolve = cmd_pending_q && (cmd_write || cmd_read_done);
  assign cmd_new = ns_cmd_e'(pwdata[1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q    <= 1'b0;
      cmd_kind_q       <= CmdNone;
      cmd_ns_q         <= '0;
      cmd_ns_known_q   <= 1'b0;
      cmd_unit_q       <= '0;
      cmd_unit_known_q <= 1'b0;
    end else if (cmd_write) begin
      cmd_pending_q    <= 1'b1;
      cmd_kind_q       <= cmd_new;
      cmd_ns_q         <= sel_q;
      cmd_ns_known_q   <= sel_known_q;
      cmd_unit_q       <= unit_stage_q;
      cmd_unit_known_q <= &unit_stage_known_q;
    end else begin
      if (cmd_read_done) cmd_pending_q <= 1'b0;
      if (unit_write) cmd_unit_known_q <= 1'b0;
    end
  end

  // Namespace entries as an I/O would take them in. Exact means every I/O that does not fail at
  // its descriptor uses that unit size, and off means the entry is surely disabled.
  logic [UnitBytesW-1:0] ns_unit_q [NumNsIds];
  logic                  ns_exact_q[NumNsIds];
  logic                  ns_off_q  [NumNsIds];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NumNsIds; n++) begin
        ns_unit_q[n]  <= UnitBytesW'(MinUnitBytes);
        ns_exact_q[n] <= 1'b1;
        ns_off_q[n]   <= 1'b1;
      end
    end else if (cmd_resolve) begin
      for (int n = 0; n < NumNs; n++) begin
        if (!cmd_ns_known_q || cmd_ns_q == NsW'(n)) begin
          if (cmd_kind_q == CmdBoth || (cmd_kind_q == CmdCommit && !cmd_ns_known_q)) begin
            ns_exact_q[n] <= 1'b0;
            ns_off_q[n]   <= 1'b0;
          end else if (cmd_kind_q == CmdDisable && cmd_ns_known_q) begin
            ns_exact_q[n] <= 1'b1;
            ns_off_q[n]   <= 1'b1;
          end else if (cmd_kind_q == CmdCommit) begin
            // A commit that surely failed leaves the entry, and one that may have failed on a
            // disabled entry leaves it disabled, where every I/O fails and any size will do
            if (cmd_read_done ? commit_result_e'(prdata[6:4]) == CommitOk :
                !cmd_unit_known_q || unit_in_range(cmd_unit_q)) begin
              if (cmd_read_done || ns_off_q[n]) begin
                ns_unit_q[n]  <= cmd_unit_q;
                ns_exact_q[n] <= cmd_unit_known_q;
                ns_off_q[n]   <= 1'b0;
              end else if (!cmd_unit_known_q || cmd_unit_q != ns_unit_q[n]) begin
                ns_exact_q[n] <= 1'b0;
                ns_off_q[n]   <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // Descriptors. Intake reads the entry some cycles before the handshake, so a descriptor that
  // meets a command on its namespace while it waits may see either entry.
  logic desc_fire;
  logic desc_ns_busy;
  logic desc_dirty_q;

  assign desc_fire = desc_valid && desc_ready;
  assign desc_ns_busy = (cmd_pending_q && (!cmd_ns_known_q || cmd_ns_q == desc_ns)) ||
      (cmd_write && (!sel_known_q || sel_q == desc_ns));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_dirty_q <= 1'b0;
    end else if (desc_fire) begin
      desc_dirty_q <= 1'b0;
    end else if (desc_valid && desc_ns_busy) begin
      desc_dirty_q <= 1'b1;
    end
  end

  // Port signals per direction, 0 encrypt and 1 decrypt
  logic [1:0]                  in_fire;
  logic [1:0]                  in_last;
  logic [1:0][       CtxW-1:0] in_ctx;
  logic [1:0][ChunkBytesW-1:0] in_bytes;
  logic [1:0]                  out_valid;
  logic [1:0]                  out_fire;
  logic [1:0][      BeatW-1:0] out_data;
  logic [1:0]                  out_last;
  logic [1:0][       CtxW-1:0] out_ctx;
  logic [1:0][ChunkBytesW-1:0] out_bytes;
  logic [1:0]                  out_error;
  logic [1:0]                  out_io_end;

  assign in_fire    = {dec_in_tvalid && dec_in_tready, enc_in_tvalid && enc_in_tready};
  assign in_last    = {dec_in_tlast, enc_in_tlast};
  assign in_ctx     = {dec_in_tuser_ctx, enc_in_tuser_ctx};
  assign in_bytes   = {dec_in_tuser_bytes, enc_in_tuser_bytes};
  assign out_valid  = {dec_out_tvalid, enc_out_tvalid};
  assign out_fire   = {dec_out_tvalid && dec_out_tready, enc_out_tvalid && enc_out_tready};
  assign out_data   = {dec_out_tdata, enc_out_tdata};
  assign out_last   = {dec_out_tlast, enc_out_tlast};
  assign out_ctx    = {dec_out_tuser_ctx, enc_out_tuser_ctx};
  assign out_bytes  = {dec_out_tuser_bytes, enc_out_tuser_bytes};
  assign out_error  = {dec_out_tuser_error, enc_out_tuser_error};
  assign out_io_end = {dec_out_tuser_io_end, enc_out_tuser_io_end};

  // I/O records per context. An I/O starts at ingress with the first chunk after its
  // handshake, and its egress bytes start where its ingress bytes did in the context's count.
  logic                  io_busy_q    [NumIds];
  logic                  io_dir_q     [NumIds];
  logic                  io_started_q [NumIds];
  logic [    TotalW-1:0] io_start_q   [NumIds];
  logic                  io_exact_q   [NumIds];
  logic                  io_failed_q  [NumIds];
  logic                  io_no_cross_q[NumIds];
  logic [UnitBytesW-1:0] io_unit_q    [NumIds];
  logic [UnitBytesW-1:0] io_offset_q  [NumIds];
  logic [    TotalW-1:0] in_total_q   [2][NumIds];
  logic [    TotalW-1:0] out_total_q  [2][NumIds];

  // Ingress framing
  logic [1:0]                  in_chunk_q;
  logic [1:0][ChunkBytesW-1:0] in_beats_left_q;
  logic [1:0][ChunkBytesW-1:0] in_beats_left;
  logic [1:0]                  in_first;
  logic [1:0]                  in_bad;
  logic [1:0][ChunkBytesW-1:0] in_count;
  logic [1:0]                  in_tracked;

  // Egress beats
  logic [1:0]                  out_chunk_q;
  logic [1:0][   BeatIdxW-1:0] out_beat_q;
  logic [1:0]                  out_err_seen_q;
  logic [1:0]                  out_io_q;
  logic [1:0]                  out_tracked;
  logic [1:0]                  out_io;
  logic [1:0][   BeatIdxW-1:0] out_beat_start;
  logic [1:0][      UsedW-1:0] out_used;
  logic [1:0][  BeatBytes-1:0] out_used_mask;
  logic [1:0]                  out_cross;
  logic [1:0]                  out_exact;
  logic [1:0][  BeatBytes-1:0] out_piece_mask;
  logic [1:0][  BeatBytes-1:0] out_zero_mask;

  for (genvar dir = 0; dir < 2; dir++) begin : g_dir
    logic [     CtxW-1:0] out_id;
    logic [ BeatIdxW-1:0] out_left;
    logic [BeatBytes-1:0] out_sure_mask;

    assign in_bad[dir] = in_bytes[dir] == '0 || int'(in_bytes[dir]) > MaxChunkBytes;
    assign in_count[dir] = in_bad[dir] ? ChunkBytesW'(BeatBytes) : in_bytes[dir];
    assign in_beats_left[dir] = in_chunk_q[dir] ? in_beats_left_q[dir] :
        ChunkBytesW'((BeatIdxW'(in_count[dir]) + BeatIdxW'(BeatBytes - 1)) >> BeatBytesW);
    assign in_first[dir] = in_fire[dir] && !in_chunk_q[dir];
    assign in_tracked[dir] = int'(in_ctx[dir]) < NumCtx;

    // Egress chunk of the running I/O or a stray
    assign out_id = out_ctx[dir];
    assign out_tracked[dir] = int'(out_id) < NumCtx;
    assign out_io[dir] = out_chunk_q[dir] ? out_io_q[dir] :
        out_tracked[dir] && io_busy_q[out_id] && io_dir_q[out_id] == 1'(dir) &&
        io_started_q[out_id] && out_total_q[dir][out_id] >= io_start_q[out_id];

    // Bytes of this beat that must be zero
    assign out_beat_start[dir] = out_beat_q[dir] << BeatBytesW;
    assign out_left = BeatIdxW'(out_bytes[dir]) - out_beat_start[dir];
    assign out_used[dir] = out_left > BeatIdxW'(BeatBytes) ? UsedW'(BeatBytes) : UsedW'(out_left);
    for (genvar i = 0; i < BeatBytes; i++) begin : g_byte
      assign out_used_mask[dir][i] = i < int'(out_used[dir]);
    end
    assign out_cross[dir] = out_io[dir] && io_failed_q[out_id] && !io_no_cross_q[out_id];
    assign out_exact[dir] = out_io[dir] && io_exact_q[out_id];
    assign out_piece_mask[dir] = out_exact[dir] ?
        last_piece(io_offset_q[out_id], io_unit_q[out_id], out_used[dir]) : '0;
    assign out_sure_mask = sure_bytes(out_last[dir], out_beat_start[dir], out_bytes[dir]);
    assign out_zero_mask[dir] = out_used_mask[dir] &
        (out_cross[dir] ? '1 : out_piece_mask[dir] | out_sure_mask);

    // The first beat with the error flag is failed from the start of its last piece, or whole
    // once an earlier chunk of its I/O has failed
    first_error_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[dir] && out_error[dir] && !out_err_seen_q[dir] |->
      zero_under(out_data[dir], out_zero_mask[dir]));

    failed_io_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[dir] && out_cross[dir] |-> out_error[dir]);

    failed_span_inside_beat :
    cover property (@(posedge clk) disable iff (!rst_n)
      out_valid[dir] && out_error[dir] && !out_err_seen_q[dir] && out_exact[dir] &&
      !out_cross[dir] && !out_piece_mask[dir][0]);
  end

  // Descriptor intake as the ports show it
  logic                  desc_take;
  logic [UnitBytesW-1:0] desc_unit_bytes;
  logic [UnitBytesW-1:0] desc_start;
  logic                  desc_quiet;
  logic                  desc_exact;

  assign desc_take = desc_fire && int'(desc_ctx) < NumCtx && desc_bytes != '0 &&
      !io_busy_q[desc_ctx];
  assign desc_unit_bytes = ns_unit_q[desc_ns];
  assign desc_start = UnitBytesW'({desc_block, 4'd0});
  assign desc_quiet = in_total_q[desc_dir][desc_ctx] == out_total_q[desc_dir][desc_ctx] &&
      !(in_first[desc_dir] && in_ctx[desc_dir] == desc_ctx);
  assign desc_exact = ns_exact_q[desc_ns] && !desc_dirty_q && !desc_ns_busy && desc_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumIds; c++) begin
        io_busy_q[c]     <= 1'b0;
        io_dir_q[c]      <= 1'b0;
        io_started_q[c]  <= 1'b0;
        io_start_q[c]    <= '0;
        io_exact_q[c]    <= 1'b0;
        io_failed_q[c]   <= 1'b0;
        io_no_cross_q[c] <= 1'b0;
        io_unit_q[c]     <= UnitBytesW'(MinUnitBytes);
        io_offset_q[c]   <= '0;
        for (int d = 0; d < 2; d++) begin
          in_total_q[d][c]  <= '0;
          out_total_q[d][c] <= '0;
        end
      end
      in_chunk_q      <= '0;
      in_beats_left_q <= '0;
      out_chunk_q     <= '0;
      out_beat_q      <= '0;
      out_err_seen_q  <= '0;
      out_io_q        <= '0;
    end else begin
      // New I/O. Strays still on their way out, or a chunk in the handshake cycle, may be
      // taken as its first chunk, which moves its pieces.
      if (desc_take) begin
        io_busy_q[desc_ctx]     <= 1'b1;
        io_dir_q[desc_ctx]      <= desc_dir;
        io_started_q[desc_ctx]  <= 1'b0;
        io_exact_q[desc_ctx]    <= desc_exact;
        io_failed_q[desc_ctx]   <= 1'b0;
        io_no_cross_q[desc_ctx] <= 1'b0;
        io_unit_q[desc_ctx]     <= desc_unit_bytes;
        io_offset_q[desc_ctx]   <= desc_start < desc_unit_bytes ? desc_start : '0;
      end

      for (int d = 0; d < 2; d++) begin
        // Ingress chunks. A chunk with a bad count is one beat that fails the I/O from there
        // on, and the bytes held before it may leave after it.
        if (in_fire[d]) begin
          in_chunk_q[d]      <= !in_last[d] && in_beats_left[d] != ChunkBytesW'(1);
          in_beats_left_q[d] <= in_beats_left[d] - 1'b1;
          if (in_first[d] && in_tracked[d]) begin
            in_total_q[d][in_ctx[d]] <= in_total_q[d][in_ctx[d]] + TotalW'(in_count[d]);
            if (io_busy_q[in_ctx[d]] && io_dir_q[in_ctx[d]] == 1'(d)) begin
              if (!io_started_q[in_ctx[d]]) begin
                io_started_q[in_ctx[d]] <= 1'b1;
                io_start_q[in_ctx[d]]   <= in_total_q[d][in_ctx[d]];
              end
              if (in_bad[d]) begin
                io_exact_q[in_ctx[d]]    <= 1'b0;
                io_no_cross_q[in_ctx[d]] <= io_no_cross_q[in_ctx[d]] || !io_failed_q[in_ctx[d]];
              end
            end
          end
        end

        // Egress beats
        if (out_fire[d]) begin
          out_chunk_q[d]    <= !out_last[d];
          out_beat_q[d]     <= out_last[d] ? '0 : out_beat_q[d] + 1'b1;
          out_err_seen_q[d] <= !out_last[d] && (out_err_seen_q[d] || out_error[d]);
          out_io_q[d]       <= out_io[d];
          if (out_tracked[d]) begin
            out_total_q[d][out_ctx[d]] <= out_total_q[d][out_ctx[d]] + TotalW'(out_used[d]);
            if (out_io[d]) begin
              io_offset_q[out_ctx[d]] <=
                  advance(io_offset_q[out_ctx[d]], io_unit_q[out_ctx[d]], out_used[d]);
              if (out_error[d]) io_failed_q[out_ctx[d]] <= 1'b1;
            end
            if (out_last[d] && out_io_end[d] && io_busy_q[out_ctx[d]] &&
                io_dir_q[out_ctx[d]] == 1'(d)) begin
              io_busy_q[out_ctx[d]] <= 1'b0;
            end
          end
        end
      end
    end
  end

endmodule

bind sj_top sj_top_fail_chk #(
    .Lanes (Lanes),
    .NumCtx(NumCtx),
    .NumNs (NumNs)
) u_top_fail_chk (.*);
