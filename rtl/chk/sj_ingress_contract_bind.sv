// Ingress contracts, asserted in both directions of the top builds

// Chunk headers
bind sj_top sj_hdr_contract #(
    .Lanes(Lanes)
) u_enc_hdr_contract (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_tvalid         (in_tvalid[DirEnc]),
    .s_tready         (in_tready[DirEnc]),
    .s_tlast          (in_tlast[DirEnc]),
    .s_tuser_ctx      (in_tuser_ctx[DirEnc]),
    .s_tuser_bytes    (in_tuser_bytes[DirEnc]),
    .ing_ctx_hdr_valid(ing_ctx_hdr_valid[DirEnc]),
    .ctx_ing_hdr_ready(ctx_ing_hdr_ready[DirEnc]),
    .ing_ctx_hdr      (ing_ctx_hdr[DirEnc]),
    .hdr_pending      ()
);

bind sj_top sj_hdr_contract #(
    .Lanes(Lanes)
) u_dec_hdr_contract (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_tvalid         (in_tvalid[DirDec]),
    .s_tready         (in_tready[DirDec]),
    .s_tlast          (in_tlast[DirDec]),
    .s_tuser_ctx      (in_tuser_ctx[DirDec]),
    .s_tuser_bytes    (in_tuser_bytes[DirDec]),
    .ing_ctx_hdr_valid(ing_ctx_hdr_valid[DirDec]),
    .ctx_ing_hdr_ready(ctx_ing_hdr_ready[DirDec]),
    .ing_ctx_hdr      (ing_ctx_hdr[DirDec]),
    .hdr_pending      ()
);

// Chunk buffer window, inside each direction's ingress
bind sj_ingress sj_window_contract #(
    .Lanes(Lanes)
) u_window_contract (
    .clk            (clk),
    .rst_n          (rst_n),
    .cbuf_rpk_count (cbuf_rpk_count),
    .cbuf_rpk_data  (cbuf_rpk_data),
    .cbuf_rpk_failed(cbuf_rpk_failed),
    .cbuf_rpk_last  (cbuf_rpk_last),
    .rpk_cbuf_pop   (rpk_cbuf_pop)
);

// Piece groups
bind sj_top sj_group_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_enc_group_contract (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_seq_valid     (ing_seq_valid[DirEnc]),
    .seq_ing_ready     (seq_ing_ready[DirEnc]),
    .ing_seq_group     (ing_seq_group[DirEnc]),
    .ing_seq_lane_valid(ing_seq_lane_valid[DirEnc]),
    .ing_seq_piece     (ing_seq_piece[DirEnc]),
    .piece_place       (),
    .group_tracked     ()
);

bind sj_top sj_group_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_dec_group_contract (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_seq_valid     (ing_seq_valid[DirDec]),
    .seq_ing_ready     (seq_ing_ready[DirDec]),
    .ing_seq_group     (ing_seq_group[DirDec]),
    .ing_seq_lane_valid(ing_seq_lane_valid[DirDec]),
    .ing_seq_piece     (ing_seq_piece[DirDec]),
    .piece_place       (),
    .group_tracked     ()
);
