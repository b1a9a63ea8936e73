// Stealing unit contracts of both directions in the top level
bind sj_top sj_recomb_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_enc_recomb_contract (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_cts_valid       (seq_cts_valid[DirEnc]),
    .seq_cts_piece       (seq_cts_piece[DirEnc]),
    .cts_seq_recomb_valid(cts_seq_recomb_valid[DirEnc]),
    .seq_cts_recomb_ready(seq_cts_recomb_ready[DirEnc]),
    .cts_seq_recomb_block(cts_seq_recomb_block[DirEnc]),
    .cts_seq_recomb_fail (cts_seq_recomb_fail[DirEnc]),
    .cts_seq_credit      (cts_seq_credit[DirEnc]),
    .recomb_waiting      ()
);

bind sj_top sj_recomb_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_dec_recomb_contract (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_cts_valid       (seq_cts_valid[DirDec]),
    .seq_cts_piece       (seq_cts_piece[DirDec]),
    .cts_seq_recomb_valid(cts_seq_recomb_valid[DirDec]),
    .seq_cts_recomb_ready(seq_cts_recomb_ready[DirDec]),
    .cts_seq_recomb_block(cts_seq_recomb_block[DirDec]),
    .cts_seq_recomb_fail (cts_seq_recomb_fail[DirDec]),
    .cts_seq_credit      (cts_seq_credit[DirDec]),
    .recomb_waiting      ()
);

bind sj_top sj_cm_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_enc_cm_contract (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_cts_valid(seq_cts_valid[DirEnc]),
    .seq_cts_piece(seq_cts_piece[DirEnc]),
    .cts_eg_valid (cts_eg_valid[DirEnc]),
    .cts_eg_piece (cts_eg_piece[DirEnc]),
    .cm_waiting   ()
);

bind sj_top sj_cm_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_dec_cm_contract (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_cts_valid(seq_cts_valid[DirDec]),
    .seq_cts_piece(seq_cts_piece[DirDec]),
    .cts_eg_valid (cts_eg_valid[DirDec]),
    .cts_eg_piece (cts_eg_piece[DirDec]),
    .cm_waiting   ()
);
