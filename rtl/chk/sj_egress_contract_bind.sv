// Egress contracts of both directions
bind sj_top sj_credit_contract #(
    .Lanes(Lanes)
) u_credit_contract_enc (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_eg_valid (seq_cts_valid[0]),
    .seq_eg_piece (seq_cts_piece[0]),
    .cts_eg_valid (cts_eg_valid[0]),
    .eg_seq_credit(eg_seq_credit[0]),
    .credit_owed  ()
);

bind sj_top sj_credit_contract #(
    .Lanes(Lanes)
) u_credit_contract_dec (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_eg_valid (seq_cts_valid[1]),
    .seq_eg_piece (seq_cts_piece[1]),
    .cts_eg_valid (cts_eg_valid[1]),
    .eg_seq_credit(eg_seq_credit[1]),
    .credit_owed  ()
);

bind sj_top sj_eg_chunk_contract #(
    .Lanes(Lanes)
) u_eg_chunk_contract_enc (
    .clk         (clk),
    .rst_n       (rst_n),
    .hdr_valid   (ctx_eg_hdr_valid[0]),
    .hdr_ready   (eg_ctx_hdr_ready[0]),
    .hdr         (ctx_eg_hdr[0]),
    .seq_eg_valid(seq_cts_valid[0]),
    .seq_eg_piece(seq_cts_piece[0]),
    .cts_eg_valid(cts_eg_valid[0]),
    .cts_eg_piece(cts_eg_piece[0]),
    .chunks_open (),
    .chunks_early(),
    .chunk_offset()
);

bind sj_top sj_eg_chunk_contract #(
    .Lanes(Lanes)
) u_eg_chunk_contract_dec (
    .clk         (clk),
    .rst_n       (rst_n),
    .hdr_valid   (ctx_eg_hdr_valid[1]),
    .hdr_ready   (eg_ctx_hdr_ready[1]),
    .hdr         (ctx_eg_hdr[1]),
    .seq_eg_valid(seq_cts_valid[1]),
    .seq_eg_piece(seq_cts_piece[1]),
    .cts_eg_valid(cts_eg_valid[1]),
    .cts_eg_piece(cts_eg_piece[1]),
    .chunks_open (),
    .chunks_early(),
    .chunk_offset()
);
