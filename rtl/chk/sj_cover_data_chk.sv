// Data path cover points of the test plan, taken at the interfaces between the
// units inside sj_top. Verilator merges the covers of a generate loop into one
// point, so every value of a range gets its own cover line below.
module sj_cover_data_chk
  import sj_pkg::*;
#(
    parameter  int Lanes     = 1,
    parameter  int NumCtx    = 64,
    parameter  int NumErrSrc = 8,
    localparam int IndexW    = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    // Chunk headers and plan segments
    input logic       [1:0] ing_ctx_hdr_valid,
    input logic       [1:0] ctx_ing_hdr_ready,
    input chunk_hdr_t [1:0] ing_ctx_hdr,
    input logic       [1:0] ctx_ing_seg_valid,
    input logic       [1:0] ing_ctx_seg_ready,
    input seg_t       [1:0] ctx_ing_seg,

    // Finished pieces and steal record reads
    input logic       [1:0][Lanes-1:0] seq_cts_valid,
    input seq_piece_t [1:0][Lanes-1:0] seq_cts_piece,
    input logic                        enc_steal_read,
    input logic                        enc_steal_hit,
    input logic                        dec_steal_read,
    input logic                        dec_steal_hit,

    // Tweak requests
    input logic       [2:0] ctx_twk_req_valid,
    input logic       [2:0] twk_ctx_req_ready,
    input tweak_req_t [2:0] ctx_twk_req,

    // Lane inputs
    input logic      [Lanes-1:0] enc_lane_valid,
    input logic      [Lanes-1:0] enc_lane_key256,
    input lane_tag_t [Lanes-1:0] enc_lane_tag,
    input logic      [Lanes-1:0] dec_lane_valid,
    input logic      [Lanes-1:0] dec_lane_key256,
    input lane_tag_t [Lanes-1:0] dec_lane_tag,

    // Error reports and egress
    input logic     [NumErrSrc-1:0]           err_valid,
    input err_rpt_t [NumErrSrc-1:0]           err_rpt,
    input logic     [          1:0]           out_tvalid,
    input logic     [          1:0]           out_tready,
    input logic     [          1:0][CtxW-1:0] out_tuser_ctx,
    input logic     [          1:0]           out_tuser_error
);

  localparam int FirstReq = 2;
  localparam int NumCodes = 1 << ErrCodeW;
  localparam int BlockBytes = BlockW / 8;
  localparam logic [BlockIdxW-1:0] LastBlock = '1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Per-direction events
  logic [           1:0]                 seg_fire;
  logic [           1:0]                 seg_clean;
  logic [           1:0]                 last_seg_valid_q;
  logic [           1:0][      CtxW-1:0] last_seg_ctx_q;
  logic [           1:0][BlockBytes-1:0] tail_length_hit;
  logic [           1:0]                 tail_own_chunk;
  logic [           1:0]                 tail_after_other;
  logic [           1:0]                 tail_forwarded;
  logic [           1:0]                 tail_into_next;
  logic [           1:0][BlockBytes-1:0] chunk_end_dir;
  logic [BlockBytes-1:0]                 chunk_end_hit;
  logic [           1:0]                 chunk_shortest;
  logic [           1:0]                 chunk_longest;
  logic [           1:0][  NumCodes-1:0] error_hit;

  // Last code reported for every context
  logic [  ErrCodeW-1:0]                 code_q           [NumCtx];

  for (genvar dir = 0; dir < 2; dir++) begin : g_dir
    seg_t       seg;
    chunk_hdr_t hdr;
    logic       hdr_fire;

    assign seg = ctx_ing_seg[dir];
    assign seg_fire[dir] = ctx_ing_seg_valid[dir] && ing_ctx_seg_ready[dir];
    assign seg_clean[dir] = seg_fire[dir] && !seg.idle && !seg.fail;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_seg_valid_q[dir] <= 1'b0;
        last_seg_ctx_q[dir]   <= '0;
      end else if (seg_fire[dir]) begin
        last_seg_valid_q[dir] <= 1'b1;
        last_seg_ctx_q[dir]   <= seg.ctx;
      end
    end

    // Tails as they leave the lanes
    always_comb begin
      tail_length_hit[dir] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (seq_cts_valid[dir][lane] && seq_cts_piece[dir][lane].tail &&
            !seq_cts_piece[dir][lane].fail) begin
          tail_length_hit[dir][seq_cts_piece[dir][lane].bytes[3:0]] = 1'b1;
        end
      end
    end

    // Tails whose held block came in an earlier chunk
    assign tail_own_chunk[dir] = seg_clean[dir] && seg.tail && !seg.hold && seg.chunk_first &&
        seg.chunk_last && (seg.open_bytes == '0);
    assign tail_after_other[dir] = seg_clean[dir] && seg.tail && !seg.hold && seg.chunk_first &&
        last_seg_valid_q[dir] && (last_seg_ctx_q[dir] != seg.ctx);

    // A chunk that goes on past a tail
    assign tail_into_next[dir] = seg_clean[dir] && seg.tail && !seg.chunk_last;

    // Chunk ends that leave bytes for the next chunk of the I/O
    logic       chunk_end;
    logic [3:0] chunk_end_offset;

    assign chunk_end = seg_clean[dir] && seg.chunk_last && !seg.flush;
    assign chunk_end_offset = seg.open_bytes + seg.seg_bytes[3:0];
    for (genvar offset = 0; offset < BlockBytes; offset++) begin : g_offset
      assign chunk_end_dir[dir][offset] = chunk_end && (chunk_end_offset == 4'(offset));
    end

    assign hdr = ing_ctx_hdr[dir];
    assign hdr_fire = ing_ctx_hdr_valid[dir] && ctx_ing_hdr_ready[dir] && !hdr.bad;
    assign chunk_shortest[dir] = hdr_fire && (hdr.bytes == ChunkBytesW'(1));
    assign chunk_longest[dir] = hdr_fire && (hdr.bytes == ChunkBytesW'(MaxChunkBytes));

    // Failed egress beats with the code of their context
    logic                error_seen;
    logic [ErrCodeW-1:0] error_code;

    assign error_seen = out_tvalid[dir] && out_tready[dir] && out_tuser_error[dir] &&
        (int'(out_tuser_ctx[dir]) < NumCtx);
    assign error_code = code_q[out_tuser_ctx[dir][IndexW-1:0]];
    for (genvar code = 0; code < NumCodes; code++) begin : g_code
      assign error_hit[dir][code] = error_seen && (error_code == ErrCodeW'(code));
    end
  end

  // A tail that finds its held block in the steal record's write buffer
  assign tail_forwarded[DirEnc] = enc_steal_read && enc_steal_hit;
  assign tail_forwarded[DirDec] = dec_steal_read && dec_steal_hit;

  assign chunk_end_hit = chunk_end_dir[DirEnc] | chunk_end_dir[DirDec];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        code_q[ctx] <= '0;
      end
    end else begin
      for (int source = 0; source < NumErrSrc; source++) begin
        if (err_valid[source] && (int'(err_rpt[source].ctx) < NumCtx)) begin
          code_q[err_rpt[source].ctx[IndexW-1:0]] <= err_rpt[source].code;
        end
      end
    end
  end

  // Starting blocks of I/Os that start clean
  logic first_req;
  logic [BlockIdxW-1:0] first_block;

  assign first_req = ctx_twk_req_valid[FirstReq] && twk_ctx_req_ready[FirstReq] &&
      ctx_twk_req[FirstReq].first && !ctx_twk_req[FirstReq].fail;
  assign first_block = ctx_twk_req[FirstReq].block;

  // verilog_format: off
  // Tail lengths, write direction
  enc_tail_1  : cover property (tail_length_hit[DirEnc][1]);
  enc_tail_2  : cover property (tail_length_hit[DirEnc][2]);
  enc_tail_3  : cover property (tail_length_hit[DirEnc][3]);
  enc_tail_4  : cover property (tail_length_hit[DirEnc][4]);
  enc_tail_5  : cover property (tail_length_hit[DirEnc][5]);
  enc_tail_6  : cover property (tail_length_hit[DirEnc][6]);
  enc_tail_7  : cover property (tail_length_hit[DirEnc][7]);
  enc_tail_8  : cover property (tail_length_hit[DirEnc][8]);
  enc_tail_9  : cover property (tail_length_hit[DirEnc][9]);
  enc_tail_10 : cover property (tail_length_hit[DirEnc][10]);
  enc_tail_11 : cover property (tail_length_hit[DirEnc][11]);
  enc_tail_12 : cover property (tail_length_hit[DirEnc][12]);
  enc_tail_13 : cover property (tail_length_hit[DirEnc][13]);
  enc_tail_14 : cover property (tail_length_hit[DirEnc][14]);
  enc_tail_15 : cover property (tail_length_hit[DirEnc][15]);

  // Tail lengths, read direction
  dec_tail_1  : cover property (tail_length_hit[DirDec][1]);
  dec_tail_2  : cover property (tail_length_hit[DirDec][2]);
  dec_tail_3  : cover property (tail_length_hit[DirDec][3]);
  dec_tail_4  : cover property (tail_length_hit[DirDec][4]);
  dec_tail_5  : cover property (tail_length_hit[DirDec][5]);
  dec_tail_6  : cover property (tail_length_hit[DirDec][6]);
  dec_tail_7  : cover property (tail_length_hit[DirDec][7]);
  dec_tail_8  : cover property (tail_length_hit[DirDec][8]);
  dec_tail_9  : cover property (tail_length_hit[DirDec][9]);
  dec_tail_10 : cover property (tail_length_hit[DirDec][10]);
  dec_tail_11 : cover property (tail_length_hit[DirDec][11]);
  dec_tail_12 : cover property (tail_length_hit[DirDec][12]);
  dec_tail_13 : cover property (tail_length_hit[DirDec][13]);
  dec_tail_14 : cover property (tail_length_hit[DirDec][14]);
  dec_tail_15 : cover property (tail_length_hit[DirDec][15]);

  // Where tails meet their held blocks
  enc_tail_own_chunk   : cover property (tail_own_chunk[DirEnc]);
  dec_tail_own_chunk   : cover property (tail_own_chunk[DirDec]);
  enc_tail_after_other : cover property (tail_after_other[DirEnc]);
  dec_tail_after_other : cover property (tail_after_other[DirDec]);
  enc_tail_forwarded   : cover property (tail_forwarded[DirEnc]);
  dec_tail_forwarded   : cover property (tail_forwarded[DirDec]);

  // Chunk ends inside a block, either direction
  chunk_end_0  : cover property (chunk_end_hit[0]);
  chunk_end_1  : cover property (chunk_end_hit[1]);
  chunk_end_2  : cover property (chunk_end_hit[2]);
  chunk_end_3  : cover property (chunk_end_hit[3]);
  chunk_end_4  : cover property (chunk_end_hit[4]);
  chunk_end_5  : cover property (chunk_end_hit[5]);
  chunk_end_6  : cover property (chunk_end_hit[6]);
  chunk_end_7  : cover property (chunk_end_hit[7]);
  chunk_end_8  : cover property (chunk_end_hit[8]);
  chunk_end_9  : cover property (chunk_end_hit[9]);
  chunk_end_10 : cover property (chunk_end_hit[10]);
  chunk_end_11 : cover property (chunk_end_hit[11]);
  chunk_end_12 : cover property (chunk_end_hit[12]);
  chunk_end_13 : cover property (chunk_end_hit[13]);
  chunk_end_14 : cover property (chunk_end_hit[14]);
  chunk_end_15 : cover property (chunk_end_hit[15]);

  // Chunk sizes
  chunk_shortest_seen : cover property (|chunk_shortest);
  chunk_longest_seen  : cover property (|chunk_longest);
  tail_into_next_unit : cover property (|tail_into_next);

  // Starting block
  first_block_zero : cover property (first_req && first_block == '0);
  first_block_mid  : cover property (first_req && first_block != '0 && first_block != LastBlock);
  first_block_last : cover property (first_req && first_block == LastBlock);

  // Key size on each lane. The lane checker cannot tell the two lanes of a
  // direction apart, so the large build's lanes are told apart here.
  logic [Lanes-1:0] enc_lane_data;
  logic [Lanes-1:0] dec_lane_data;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_data
    assign enc_lane_data[lane] = enc_lane_valid[lane] && !enc_lane_tag[lane].fail &&
        !enc_lane_tag[lane].tail && !enc_lane_tag[lane].tweak;
    assign dec_lane_data[lane] = dec_lane_valid[lane] && !dec_lane_tag[lane].fail &&
        !dec_lane_tag[lane].tail && !dec_lane_tag[lane].tweak;
  end

  lane0_enc_aes128 : cover property (enc_lane_data[0] && !enc_lane_key256[0]);
  lane0_enc_aes256 : cover property (enc_lane_data[0] && enc_lane_key256[0]);
  lane0_dec_aes128 : cover property (dec_lane_data[0] && !dec_lane_key256[0]);
  lane0_dec_aes256 : cover property (dec_lane_data[0] && dec_lane_key256[0]);

  if (Lanes > 1) begin : g_second_lane
    lane1_enc_aes128 : cover property (enc_lane_data[1] && !enc_lane_key256[1]);
    lane1_enc_aes256 : cover property (enc_lane_data[1] && enc_lane_key256[1]);
    lane1_dec_aes128 : cover property (dec_lane_data[1] && !dec_lane_key256[1]);
    lane1_dec_aes256 : cover property (dec_lane_data[1] && dec_lane_key256[1]);
  end

  // Error codes on failed egress beats, write direction
  enc_error_1  : cover property (error_hit[DirEnc][ErrNsDisabled]);
  enc_error_2  : cover property (error_hit[DirEnc][ErrBlockRange]);
  enc_error_3  : cover property (error_hit[DirEnc][ErrStealSplit]);
  enc_error_4  : cover property (error_hit[DirEnc][ErrUnitRange]);
  enc_error_5  : cover property (error_hit[DirEnc][ErrUnaligned]);
  enc_error_7  : cover property (error_hit[DirEnc][ErrIdleChunk]);
  enc_error_8  : cover property (error_hit[DirEnc][ErrWrongDir]);
  enc_error_9  : cover property (error_hit[DirEnc][ErrOverrun]);
  enc_error_10 : cover property (error_hit[DirEnc][ErrFraming]);
  enc_error_11 : cover property (error_hit[DirEnc][ErrScope]);
  enc_error_12 : cover property (error_hit[DirEnc][ErrEpoch]);
  enc_error_13 : cover property (error_hit[DirEnc][ErrSlot]);
  enc_error_15 : cover property (error_hit[DirEnc][ErrUnitWrap]);

  // Error codes on failed egress beats, read direction
  dec_error_1  : cover property (error_hit[DirDec][ErrNsDisabled]);
  dec_error_2  : cover property (error_hit[DirDec][ErrBlockRange]);
  dec_error_3  : cover property (error_hit[DirDec][ErrStealSplit]);
  dec_error_4  : cover property (error_hit[DirDec][ErrUnitRange]);
  dec_error_5  : cover property (error_hit[DirDec][ErrUnaligned]);
  dec_error_7  : cover property (error_hit[DirDec][ErrIdleChunk]);
  dec_error_8  : cover property (error_hit[DirDec][ErrWrongDir]);
  dec_error_9  : cover property (error_hit[DirDec][ErrOverrun]);
  dec_error_10 : cover property (error_hit[DirDec][ErrFraming]);
  dec_error_11 : cover property (error_hit[DirDec][ErrScope]);
  dec_error_12 : cover property (error_hit[DirDec][ErrEpoch]);
  dec_error_13 : cover property (error_hit[DirDec][ErrSlot]);
  dec_error_15 : cover property (error_hit[DirDec][ErrUnitWrap]);
  // verilog_format: on

endmodule

bind sj_top sj_cover_data_chk #(
    .Lanes    (Lanes),
    .NumCtx   (NumCtx),
    .NumErrSrc(NumErrSrc)
) u_cover_data_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_ctx_hdr_valid(ing_ctx_hdr_valid),
    .ctx_ing_hdr_ready(ctx_ing_hdr_ready),
    .ing_ctx_hdr      (ing_ctx_hdr),
    .ctx_ing_seg_valid(ctx_ing_seg_valid),
    .ing_ctx_seg_ready(ing_ctx_seg_ready),
    .ctx_ing_seg      (ctx_ing_seg),
    .seq_cts_valid    (seq_cts_valid),
    .seq_cts_piece    (seq_cts_piece),
    .enc_steal_read   (g_dir[DirEnc].u_cts.tail_fire),
    .enc_steal_hit    (g_dir[DirEnc].u_cts.u_steal_rec.g_priority_hit.read_hit),
    .dec_steal_read   (g_dir[DirDec].u_cts.tail_fire),
    .dec_steal_hit    (g_dir[DirDec].u_cts.u_steal_rec.g_priority_hit.read_hit),
    .ctx_twk_req_valid(ctx_twk_req_valid),
    .twk_ctx_req_ready(twk_ctx_req_ready),
    .ctx_twk_req      (ctx_twk_req),
    .enc_lane_valid   (g_dir[DirEnc].seq_lane_valid),
    .enc_lane_key256  (g_dir[DirEnc].seq_lane_key256),
    .enc_lane_tag     (g_dir[DirEnc].seq_lane_tag),
    .dec_lane_valid   (g_dir[DirDec].seq_lane_valid),
    .dec_lane_key256  (g_dir[DirDec].seq_lane_key256),
    .dec_lane_tag     (g_dir[DirDec].seq_lane_tag),
    .err_valid        (err_valid),
    .err_rpt          (err_rpt),
    .out_tvalid       (out_tvalid),
    .out_tready       (out_tready),
    .out_tuser_ctx    (out_tuser_ctx),
    .out_tuser_error  (out_tuser_error)
);
