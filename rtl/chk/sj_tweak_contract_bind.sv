// Tweak generator contracts, one per direction of sj_top
bind sj_top sj_tweak_contract #(
    .Dir      (1'b0),
    .TweakSlot(Lanes == 1)
) u_enc_tweak_contract (
    .*,
    .grant            (u_tweak_gen.grant),
    .twk_seq_tq_valid (twk_seq_tq_valid[0]),
    .seq_twk_tq_ready (seq_twk_tq_ready[0]),
    .twk_seq_tq       (twk_seq_tq[0]),
    .unit_outstanding (),
    .first_outstanding()
);

bind sj_top sj_tweak_contract #(
    .Dir      (1'b1),
    .TweakSlot(Lanes == 1)
) u_dec_tweak_contract (
    .*,
    .grant            (u_tweak_gen.grant),
    .twk_seq_tq_valid (twk_seq_tq_valid[1]),
    .seq_twk_tq_ready (seq_twk_tq_ready[1]),
    .twk_seq_tq       (twk_seq_tq[1]),
    .unit_outstanding (),
    .first_outstanding()
);
