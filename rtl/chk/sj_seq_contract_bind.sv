// Sequencer contracts in both directions of sj_top
bind sj_top sj_lane_contract #(
    .Lanes(Lanes)
) u_enc_lane_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_lane_valid(g_dir[0].lane_in_valid),
    .seq_lane_tag  (g_dir[0].lane_in_tag),
    .lane_seq_valid(g_dir[0].lane_seq_valid),
    .lane_seq_tag  (g_dir[0].lane_seq_tag)
);

bind sj_top sj_lane_contract #(
    .Lanes(Lanes)
) u_dec_lane_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_lane_valid(g_dir[1].lane_in_valid),
    .seq_lane_tag  (g_dir[1].lane_in_tag),
    .lane_seq_valid(g_dir[1].lane_seq_valid),
    .lane_seq_tag  (g_dir[1].lane_seq_tag)
);

// No cipher model runs here, so the tracked byte is left off
bind sj_top sj_piece_contract #(
    .Lanes  (Lanes),
    .NumCtx (NumCtx),
    .Decrypt(1'b0)
) u_enc_piece_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_cts_valid (seq_cts_valid[0]),
    .seq_cts_piece (seq_cts_piece[0]),
    .eg_seq_credit (eg_seq_credit[0]),
    .cts_seq_credit(cts_seq_credit[0]),
    .track_valid   (1'b0),
    .track_ctx     ('0),
    .track_piece   ('0),
    .track_offset  ('0),
    .track_plain   ('0),
    .piece_place   (),
    .piece_index   (),
    .piece_held    (),
    .outstanding   ()
);

bind sj_top sj_piece_contract #(
    .Lanes  (Lanes),
    .NumCtx (NumCtx),
    .Decrypt(1'b1)
) u_dec_piece_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_cts_valid (seq_cts_valid[1]),
    .seq_cts_piece (seq_cts_piece[1]),
    .eg_seq_credit (eg_seq_credit[1]),
    .cts_seq_credit(cts_seq_credit[1]),
    .track_valid   (1'b0),
    .track_ctx     ('0),
    .track_piece   ('0),
    .track_offset  ('0),
    .track_plain   ('0),
    .piece_place   (),
    .piece_index   (),
    .piece_held    (),
    .outstanding   ()
);

bind sj_top sj_recomb_issue_contract #(
    .Lanes(Lanes)
) u_enc_recomb_issue_contract (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cts_seq_recomb_valid(cts_seq_recomb_valid[0]),
    .seq_cts_recomb_ready(seq_cts_recomb_ready[0]),
    .cts_seq_recomb_fail (cts_seq_recomb_fail[0]),
    .seq_cts_valid       (seq_cts_valid[0]),
    .seq_cts_piece       (seq_cts_piece[0]),
    .recomb_taken        ()
);

bind sj_top sj_recomb_issue_contract #(
    .Lanes(Lanes)
) u_dec_recomb_issue_contract (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cts_seq_recomb_valid(cts_seq_recomb_valid[1]),
    .seq_cts_recomb_ready(seq_cts_recomb_ready[1]),
    .cts_seq_recomb_fail (cts_seq_recomb_fail[1]),
    .seq_cts_valid       (seq_cts_valid[1]),
    .seq_cts_piece       (seq_cts_piece[1]),
    .recomb_taken        ()
);
