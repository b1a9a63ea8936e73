// Stealing unit contracts, bound to the unit under test
bind sj_cts sj_recomb_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_recomb_contract (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_cts_valid       (seq_cts_valid),
    .seq_cts_piece       (seq_cts_piece),
    .cts_seq_recomb_valid(cts_seq_recomb_valid),
    .seq_cts_recomb_ready(seq_cts_recomb_ready),
    .cts_seq_recomb_block(cts_seq_recomb_block),
    .cts_seq_recomb_fail (cts_seq_recomb_fail),
    .cts_seq_credit      (cts_seq_credit),
    .recomb_waiting      ()
);

bind sj_cts sj_cm_contract #(
    .Lanes (Lanes),
    .NumCtx(NumCtx)
) u_cm_contract (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_cts_valid(seq_cts_valid),
    .seq_cts_piece(seq_cts_piece),
    .cts_eg_valid (cts_eg_valid),
    .cts_eg_piece (cts_eg_piece),
    .cm_waiting   ()
);
